module mft_cover_regs (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_locked_write
);

  c_locked_write :
  cover property (@(posedge i_clk) i_rst_n && i_locked_write);

endmodule
