module mft_cover_hazard (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_overflow
);

  c_overflow :
  cover property (@(posedge i_clk) i_rst_n && i_overflow);

endmodule
