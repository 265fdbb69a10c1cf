module mutant_hint (
    input logic [2:0] i_state,
    input logic       i_value
);
  (* keep *) logic hint;

  // AN_ERASE, AN_WRITE, AN_SLOT, AN_PROGRAM and AN_NOTIFY
  assign hint = i_state >= 3'd3 ? i_value : 1'b0;
endmodule

bind mft_journal_anchor mutant_hint u_hint (
    .i_state(state_r),
    .i_value(write_error_r)
);
