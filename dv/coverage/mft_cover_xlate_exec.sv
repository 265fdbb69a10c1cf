module mft_cover_xlate_exec (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dirty_evict,
    input logic i_slverr_waiters
);

  c_dirty_evict :
  cover property (@(posedge i_clk) i_rst_n && i_dirty_evict);
  c_slverr_waiters :
  cover property (@(posedge i_clk) i_rst_n && i_slverr_waiters);

endmodule
