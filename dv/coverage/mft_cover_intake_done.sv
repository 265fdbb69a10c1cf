module mft_cover_intake_done (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_retire_epoch0,
    input logic i_retire_epoch1
);

  c_retire_epoch0 :
  cover property (@(posedge i_clk) i_rst_n && i_retire_epoch0);
  c_retire_epoch1 :
  cover property (@(posedge i_clk) i_rst_n && i_retire_epoch1);

endmodule
