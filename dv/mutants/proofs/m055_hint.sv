module mutant_hint #(
    parameter int W = 1
) (
    input logic         i_valid,
    input logic [W-1:0] i_request
);
  (* keep *) logic [W-1:0] hint;

  // the request as its consumer sees it
  assign hint = i_valid ? i_request : '0;
endmodule

bind mft_wear_count mutant_hint #(
    .W($bits(wr_req_r))
) u_hint (
    .i_valid  (wr_req_valid_r),
    .i_request(wr_req_r)
);
