module mft_cover_xlate_decide (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_attach,
    input logic i_displace
);

  c_attach :
  cover property (@(posedge i_clk) i_rst_n && i_attach);
  c_displace :
  cover property (@(posedge i_clk) i_rst_n && i_displace);

endmodule
