// Runs the proof harness of the hazard table on random choices, so that its ordering rules are
// checked as concurrent assertions. Each episode starts from reset and ends after a random time.
module hazard_order_tb;

  localparam int EPISODES = 3000;
  localparam int UNITS = 4;
  localparam int NUM_ORD = 5;

  logic clk;
  logic rst_n;
  logic in_unit_go;
  logic [1:0] in_unit_op;
  logic in_unit_lba;
  logic in_punit_ready;
  logic in_xlook_ready;
  logic in_xcommit_ready;
  logic in_done_ready;
  logic in_job_ready;
  logic in_holder_ready;
  logic in_seq_go;
  logic [1:0] in_seq_idx;
  logic in_prog_go;
  logic [1:0] in_prog_idx;
  logic in_look_go;
  logic [1:0] in_look_idx;
  logic [1:0] in_look_kind;
  logic in_commit_go;
  logic [1:0] in_commit_idx;
  logic in_drop_go;
  logic [1:0] in_drop_idx;
  logic [7:0] ok;
  logic [2:0] arrivals;
  logic [3:0] updates;
  logic [3:0] marks;
  int mark_count[4];

  hazard_harness #(
      .UNITS  (UNITS),
      .NUM_ORD(NUM_ORD)
  ) u_harness (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_unit_go      (in_unit_go),
      .in_unit_op      (in_unit_op),
      .in_unit_lba     (in_unit_lba),
      .in_punit_ready  (in_punit_ready),
      .in_xlook_ready  (in_xlook_ready),
      .in_xcommit_ready(in_xcommit_ready),
      .in_done_ready   (in_done_ready),
      .in_job_ready    (in_job_ready),
      .in_holder_ready (in_holder_ready),
      .in_seq_go       (in_seq_go),
      .in_seq_idx      (in_seq_idx),
      .in_prog_go      (in_prog_go),
      .in_prog_idx     (in_prog_idx),
      .in_look_go      (in_look_go),
      .in_look_idx     (in_look_idx),
      .in_look_kind    (in_look_kind),
      .in_commit_go    (in_commit_go),
      .in_commit_idx   (in_commit_idx),
      .in_drop_go      (in_drop_go),
      .in_drop_idx     (in_drop_idx),
      .o_ok            (ok),
      .o_arrivals      (arrivals),
      .o_updates       (updates),
      .o_cover         (marks)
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
    in_unit_go       <= rnd(3) != 0;
    in_unit_op       <= 2'(rnd(4));
    in_unit_lba      <= rnd(4) == 0;
    in_punit_ready   <= rnd(3) != 0;
    in_xlook_ready   <= rnd(3) != 0;
    in_xcommit_ready <= rnd(3) != 0;
    in_done_ready    <= rnd(2) != 0;
    in_job_ready     <= rnd(2) != 0;
    in_holder_ready  <= rnd(2) != 0;
    in_seq_go        <= rnd(3) == 0;
    in_seq_idx       <= 2'(rnd(4));
    in_prog_go       <= rnd(3) == 0;
    in_prog_idx      <= 2'(rnd(4));
    in_look_go       <= rnd(3) == 0;
    in_look_idx      <= 2'(rnd(4));
    in_look_kind     <= 2'(rnd(3));
    in_commit_go     <= rnd(3) == 0;
    in_commit_idx    <= 2'(rnd(4));
    in_drop_go       <= rnd(6) == 0;
    in_drop_idx      <= 2'(rnd(4));
  endtask

  int full_episodes;
  int total_updates;
  int bad_cycles;

  initial begin
    int seed;
    int length;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng = 64'hD1B5_4A32_D192_ED03 ^ longint'(seed);
    full_episodes = 0;
    total_updates = 0;
    mark_count = '{0, 0, 0, 0};
    bad_cycles = 0;
    rst_n = 1'b0;
    choose();
    for (int e = 0; e < EPISODES; e++) begin
      rst_n <= 1'b0;
      // Reset is held for two cycles or more, because the simulator of the formal flow does not
      // disable an attempt that starts in a one-cycle reset.
      repeat (2 + rnd(3)) @(posedge clk);
      rst_n <= 1'b1;
      length = 40 + int'(rnd(200));
      for (int c = 0; c < length; c++) begin
        @(posedge clk);
        if (rst_n && ok != '1) begin
          bad_cycles++;
        end
        choose();
      end
      if (32'(arrivals) == NUM_ORD) begin
        full_episodes++;
      end
      total_updates += int'(updates);
      mark_count[0] += int'(marks[0]);
      mark_count[1] += int'(marks[1]);
      mark_count[2] += int'(marks[2]);
      mark_count[3] += int'(marks[3]);
    end
    $display("hazard_order: %0d episodes, %0d with every arrival taken, %0d updates checked",
             EPISODES, full_episodes, total_updates);
    $display("hazard_order: %0d episodes updated one LBA twice, %0d read behind a commit",
             mark_count[0], mark_count[1]);
    $display("hazard_order: %0d episodes dropped a write, %0d released a dropped handle",
             mark_count[2], mark_count[3]);
    if (bad_cycles != 0 || full_episodes == 0 || total_updates == 0 || mark_count[0] == 0 ||
        mark_count[1] == 0 || mark_count[2] == 0 || mark_count[3] == 0) begin
      $fatal(1, "hazard_order: FAILED (%0d cycles broke a rule)", bad_cycles);
    end
    $display("hazard_order: PASSED");
    $finish;
  end

endmodule
