// Proof top: every input is free and the first cycle is in reset.
module reloc_formal #(
    parameter  int GC_HANDLES = 2,
    localparam int POOL_W     = $clog2(GC_HANDLES),
    localparam int FILL_W     = $clog2(GC_HANDLES + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              in_running,
    input logic              in_hal_go,
    input logic [       2:0] in_hal_handle,
    input logic              in_live_go,
    input logic              in_live_ctx,
    input logic [       1:0] in_live_lba,
    input logic [       1:0] in_live_ppa,
    input logic              in_job_ready,
    input logic              in_read_go,
    input logic [POOL_W-1:0] in_read_idx,
    input logic              in_read_ok,
    input logic              in_read_lba_match,
    input logic              in_slot_ready,
    input logic              in_done_go,
    input logic [POOL_W-1:0] in_done_idx,
    input logic [       1:0] in_done_ppa,
    input logic              in_cas_ready,
    input logic              in_cas_done_go,
    input logic [POOL_W-1:0] in_cas_done_idx,
    input logic              in_log_ready,
    input logic [       1:0] in_gen_req,
    input logic [       7:0] in_maint_share
);

  logic [5:0] ok;
  logic [FILL_W-1:0] unused_held;
  logic [1:0] unused_marks;
  logic first = 1'b1;

  reloc_harness u_harness (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_running       (in_running),
      .in_hal_go        (in_hal_go),
      .in_hal_handle    (in_hal_handle),
      .in_live_go       (in_live_go),
      .in_live_ctx      (in_live_ctx),
      .in_live_lba      (in_live_lba),
      .in_live_ppa      (in_live_ppa),
      .in_job_ready     (in_job_ready),
      .in_read_go       (in_read_go),
      .in_read_idx      (in_read_idx),
      .in_read_ok       (in_read_ok),
      .in_read_lba_match(in_read_lba_match),
      .in_slot_ready    (in_slot_ready),
      .in_done_go       (in_done_go),
      .in_done_idx      (in_done_idx),
      .in_done_ppa      (in_done_ppa),
      .in_cas_ready     (in_cas_ready),
      .in_cas_done_go   (in_cas_done_go),
      .in_cas_done_idx  (in_cas_done_idx),
      .in_log_ready     (in_log_ready),
      .in_gen_req       (in_gen_req),
      .in_maint_share   (in_maint_share),
      .o_ok             (ok),
      .o_held           (unused_held),
      .o_cover          (unused_marks)
  );

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first);
  end

  always_ff @(posedge clk) begin
    if (rst_n && !first) begin
      assert (ok[0]);
      assert (ok[1]);
      assert (ok[2]);
      assert (ok[3]);
      assert (ok[4]);
      assert (ok[5]);
    end
  end

endmodule
