module mft_cover_place_core (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pad_idle
);

  c_pad_idle :
  cover property (@(posedge i_clk) i_rst_n && i_pad_idle);

endmodule
