module mft_cover_xlate_decide (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_attach
);

  c_attach :
  cover property (@(posedge i_clk) i_rst_n && i_attach);

endmodule
