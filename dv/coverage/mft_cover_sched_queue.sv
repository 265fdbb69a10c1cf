module mft_cover_sched_queue (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_aged_promoted
);

  c_aged_promoted :
  cover property (@(posedge i_clk) i_rst_n && i_aged_promoted);

endmodule
