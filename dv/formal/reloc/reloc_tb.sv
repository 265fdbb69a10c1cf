// Runs the proof harness of the relocation stage on random choices, so that its ownership rules
// are checked as concurrent assertions at the pool size of the collector's unit test.
module reloc_tb;

  localparam int EPISODES = 400;
  localparam int GC_HANDLES = 8;
  localparam int POOL_W = $clog2(GC_HANDLES);
  localparam int FILL_W = $clog2(GC_HANDLES + 1);

  logic clk;
  logic rst_n;
  logic in_running;
  logic in_hal_go;
  logic [2:0] in_hal_handle;
  logic in_live_go;
  logic in_live_ctx;
  logic [1:0] in_live_lba;
  logic [1:0] in_live_ppa;
  logic in_job_ready;
  logic in_read_go;
  logic [POOL_W-1:0] in_read_idx;
  logic in_read_ok;
  logic in_read_lba_match;
  logic in_slot_ready;
  logic in_done_go;
  logic [POOL_W-1:0] in_done_idx;
  logic [1:0] in_done_ppa;
  logic in_cas_ready;
  logic in_cas_done_go;
  logic [POOL_W-1:0] in_cas_done_idx;
  logic in_log_ready;
  logic [1:0] in_gen_req;
  logic [7:0] in_maint_share;
  logic [5:0] ok;
  logic [FILL_W-1:0] held;
  logic [1:0] marks;

  reloc_harness #(
      .GC_HANDLES(GC_HANDLES)
  ) u_harness (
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
      .o_held           (held),
      .o_cover          (marks)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  longint unsigned rng;

  function automatic int unsigned rnd(input int unsigned range);
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return int'(rng[47:16] % range);
  endfunction

  task automatic choose();
    in_running        <= rnd(16) != 0;
    in_hal_go         <= rnd(2) != 0;
    in_hal_handle     <= 3'(rnd(8));
    in_live_go        <= rnd(3) != 0;
    in_live_ctx       <= rnd(2) != 0;
    in_live_lba       <= 2'(rnd(4));
    in_live_ppa       <= 2'(rnd(4));
    in_job_ready      <= rnd(3) != 0;
    in_read_go        <= rnd(2) != 0;
    in_read_idx       <= POOL_W'(rnd(GC_HANDLES));
    in_read_ok        <= rnd(6) != 0;
    in_read_lba_match <= rnd(8) != 0;
    in_slot_ready     <= rnd(3) != 0;
    in_done_go        <= rnd(2) != 0;
    in_done_idx       <= POOL_W'(rnd(GC_HANDLES));
    in_done_ppa       <= 2'(rnd(4));
    in_cas_ready      <= rnd(3) != 0;
    in_cas_done_go    <= rnd(2) != 0;
    in_cas_done_idx   <= POOL_W'(rnd(GC_HANDLES));
    in_log_ready      <= rnd(2) != 0;
    in_gen_req        <= 2'(rnd(4));
  endtask

  int bad_cycles;
  int full_cycles;
  int mark_count  [2];

  initial begin
    int seed;
    int length;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    bad_cycles = 0;
    full_cycles = 0;
    mark_count = '{0, 0};
    rst_n = 1'b0;
    choose();
    for (int e = 0; e < EPISODES; e++) begin
      rst_n <= 1'b0;
      in_maint_share <= 8'(rnd(256));
      // Reset is held for two cycles or more, because the simulator of the formal flow does not
      // disable an attempt that starts in a one-cycle reset.
      repeat (2 + rnd(3)) @(posedge clk);
      rst_n <= 1'b1;
      length = 100 + int'(rnd(400));
      for (int c = 0; c < length; c++) begin
        @(posedge clk);
        if (rst_n && ok != '1) begin
          bad_cycles++;
        end
        if (32'(held) == GC_HANDLES) begin
          full_cycles++;
        end
        choose();
      end
      mark_count[0] += int'(marks[0]);
      mark_count[1] += int'(marks[1]);
    end
    $display("reloc: %0d episodes, %0d cycles with every entry out", EPISODES, full_cycles);
    $display("reloc: %0d episodes took an entry again, %0d poisoned an entry", mark_count[0],
             mark_count[1]);
    if (bad_cycles != 0 || full_cycles == 0 || mark_count[0] == 0 || mark_count[1] == 0) begin
      $fatal(1, "reloc: FAILED (%0d cycles broke a rule)", bad_cycles);
    end
    $display("reloc: PASSED");
    $finish;
  end

endmodule
