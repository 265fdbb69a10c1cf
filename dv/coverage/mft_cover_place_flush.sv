module mft_cover_place_flush (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush_empty_ring
);

  c_flush_empty_ring :
  cover property (@(posedge i_clk) i_rst_n && i_flush_empty_ring);

endmodule
