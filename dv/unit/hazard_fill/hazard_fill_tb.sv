// Fills the hazard table at its default sizes with uncommitted writes of distinct random LBAs.
// Placement answers every place unit with a sequence report and never reports a program, so no
// write commits and every accepted unit keeps its record.
module hazard_fill_tb;
  import mft_pkg::*;

  localparam int GROUP_SLOTS = NUM_GROUPS * SLOTS_PER_GROUP;
  localparam int MAX_UNITS = HZ_UNITS;
  localparam int CLEAR_LIMIT = 200000;
  localparam int CYCLE_LIMIT = 400000;
  localparam int STUCK_LIMIT = 4096;
  localparam int DRAIN_CYCLES = 2000;
  localparam int RESET_CYCLES = 16;

  logic clk;
  logic rst_n;

  logic unit_valid;
  logic unit_ready;
  host_unit_t unit;

  logic punit_valid;
  logic punit_ready;
  place_unit_t punit;

  logic seq_report_valid;
  logic seq_report_ready;
  seq_report_t seq_report;

  logic prog_report_ready;

  logic xlook_valid;
  xlate_req_t xlook;
  logic xcommit_valid;
  xlate_req_t xcommit;

  logic hz_done_valid;
  unit_done_t hz_done;
  logic read_job_valid;
  sched_job_t read_job;
  logic holder_release_valid;
  holder_t holder_release;

  logic epoch_drained;
  logic epoch;
  logic table_full;
  logic log_valid;
  log_entry_t log_entry;

  logic drop_query_ready;
  logic drop_rsp_valid;
  logic drop_rsp_drop;
  logic drop_free_valid;
  handle_t drop_free_handle;

  mft_hazard u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_unit_valid          (unit_valid),
      .o_unit_ready          (unit_ready),
      .i_unit                (unit),
      .o_punit_valid         (punit_valid),
      .i_punit_ready         (punit_ready),
      .o_punit               (punit),
      .i_seq_report_valid    (seq_report_valid),
      .o_seq_report_ready    (seq_report_ready),
      .i_seq_report          (seq_report),
      .i_prog_report_valid   (1'b0),
      .o_prog_report_ready   (prog_report_ready),
      .i_prog_report         ('0),
      .i_drop_query_valid    (1'b0),
      .o_drop_query_ready    (drop_query_ready),
      .i_drop_query_idx      ('0),
      .o_drop_rsp_valid      (drop_rsp_valid),
      .o_drop_rsp_drop       (drop_rsp_drop),
      .o_xlook_valid         (xlook_valid),
      .i_xlook_ready         (1'b1),
      .o_xlook               (xlook),
      .i_xlook_rsp_valid     (1'b0),
      .i_xlook_rsp           ('0),
      .o_xcommit_valid       (xcommit_valid),
      .i_xcommit_ready       (1'b1),
      .o_xcommit             (xcommit),
      .i_xcommit_rsp_valid   (1'b0),
      .i_xcommit_rsp         ('0),
      .o_hz_done_valid       (hz_done_valid),
      .i_hz_done_ready       (1'b1),
      .o_hz_done             (hz_done),
      .o_read_job_valid      (read_job_valid),
      .i_read_job_ready      (1'b1),
      .o_read_job            (read_job),
      .o_holder_release_valid(holder_release_valid),
      .i_holder_release_ready(1'b1),
      .o_holder_release      (holder_release),
      .o_drop_free_valid     (drop_free_valid),
      .i_drop_free_ready     (1'b1),
      .o_drop_free_handle    (drop_free_handle),
      .o_log_valid           (log_valid),
      .i_log_ready           (1'b1),
      .o_log                 (log_entry),
      .i_read_retire_valid   (1'b0),
      .i_read_retire         (1'b0),
      .i_epoch_flip          (1'b0),
      .o_epoch_drained       (epoch_drained),
      .o_epoch               (epoch),
      .o_seq_wait            (),
      .o_table_full          (table_full)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // stimulus
  lba_t lbas[MAX_UNITS];
  int unsigned lba_index[lba_t];
  int unsigned seed;

  function automatic host_unit_t make_unit(int unsigned index);
    host_unit_t value;
    value.op = UOP_WRITE;
    value.fua = 1'b0;
    value.lba = lbas[index];
    value.handle = handle_t'(32'h4000_0000 + index);
    value.tag = tag_t'(index % NUM_TAGS);
    value.offset = COUNT_W'(index / NUM_TAGS);
    return value;
  endfunction

  initial begin
    lba_t candidate;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int unsigned index = 0; index < MAX_UNITS; index++) begin
      do begin
        candidate = $urandom();
      end while (candidate >= LBA_LIMIT || lba_index.exists(
          candidate
      ));
      lbas[index] = candidate;
      lba_index[candidate] = index;
    end
  end

  // scoreboard state
  int cycle;
  int errors;
  bit started;
  bit offering;
  bit finished;
  int unsigned accepted;
  int unsigned placed;
  int unsigned reported;
  int stall_cycles;
  int fill_stall_cycles;
  int first_stall_at;
  int stuck_cycles;
  int drain_cycles;
  int clear_cycles;
  int unexpected;
  int longest_stall;
  int fill_cycles;
  int full_at;
  bit unit_placed[MAX_UNITS];
  bit index_used[hz_idx_t];
  hz_idx_t report_queue[$];
  seq_t next_seq;

  task automatic fail(string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // place unit checks
  task automatic check_punit();
    host_unit_t  sent;
    place_unit_t expected;
    if (!lba_index.exists(punit.lba)) begin
      fail($sformatf("place unit names LBA %08h that was never offered", punit.lba));
      return;
    end
    if (lba_index[punit.lba] >= accepted) begin
      fail($sformatf("place unit for LBA %08h before that unit was accepted", punit.lba));
      return;
    end
    if (unit_placed[lba_index[punit.lba]]) begin
      fail($sformatf("second place unit for LBA %08h", punit.lba));
      return;
    end
    unit_placed[lba_index[punit.lba]] = 1'b1;
    sent = make_unit(lba_index[punit.lba]);
    expected = punit;
    expected.dealloc = sent.op == UOP_DEALLOCATE;
    expected.fua = sent.fua;
    expected.lba = sent.lba;
    expected.handle = sent.handle;
    expected.tag = sent.tag;
    expected.offset = sent.offset;
    if (punit != expected)
      fail($sformatf("place unit for LBA %08h carries the wrong fields", punit.lba));
    if (int'(punit.hz_idx) >= HZ_UNITS)
      fail($sformatf("place unit record %0d is past the table", punit.hz_idx));
    if (index_used.exists(punit.hz_idx))
      fail($sformatf("record %0d given to two uncommitted writes", punit.hz_idx));
    index_used[punit.hz_idx] = 1'b1;
    report_queue.push_back(punit.hz_idx);
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    started = 1'b0;
    offering = 1'b1;
    finished = 1'b0;
    accepted = 0;
    placed = 0;
    reported = 0;
    stall_cycles = 0;
    fill_stall_cycles = 0;
    first_stall_at = -1;
    stuck_cycles = 0;
    drain_cycles = 0;
    clear_cycles = 0;
    unexpected = 0;
    longest_stall = 0;
    fill_cycles = 0;
    full_at = -1;
    next_seq = seq_t'(1);
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
  end

  assign punit_ready = 1'b1;

  // the scoreboard counts with blocking updates inside the clock process
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      unit_valid <= 1'b1;
      unit <= make_unit(0);
      seq_report_valid <= 1'b0;
      seq_report <= '0;
    end else begin
      cycle++;

      // wait for the table clear
      if (!started) begin
        clear_cycles++;
        if (unit_ready) started = 1'b1;
        else if (clear_cycles > CLEAR_LIMIT) $fatal(1, "FAIL: unit channel never became ready");
      end

      // unit channel
      if (unit_valid && unit_ready) begin
        accepted++;
        stuck_cycles = 0;
        if (accepted == MAX_UNITS) offering = 1'b0;
      end else if (unit_valid && started) begin
        stall_cycles++;
        stuck_cycles++;
        if (accepted < GROUP_SLOTS) fill_stall_cycles++;
        if (first_stall_at < 0) first_stall_at = int'(accepted);
        if (offering && stuck_cycles > longest_stall) longest_stall = stuck_cycles;
        if (stuck_cycles >= STUCK_LIMIT) offering = 1'b0;
      end
      if (started && accepted < GROUP_SLOTS) fill_cycles++;
      if (table_full && full_at < 0) full_at = int'(accepted);
      if (log_valid) begin
        errors++;
        $error("log entry code %0h in a run of writes only", log_entry.code);
      end

      // placement side
      if (punit_valid && punit_ready) begin
        placed++;
        check_punit();
      end
      if (seq_report_valid && seq_report_ready) begin
        reported++;
        void'(report_queue.pop_front());
        next_seq = next_seq + seq_t'(1);
      end

      // nothing commits, so nothing else may come out
      if (hz_done_valid) begin
        unexpected++;
        fail($sformatf("done for tag %0d offset %0d with no commit", hz_done.tag, hz_done.offset));
      end
      if (read_job_valid) begin
        unexpected++;
        fail($sformatf("read job for handle %08h with no read offered", read_job.handle));
      end
      if (xlook_valid) begin
        unexpected++;
        fail($sformatf("lookup of LBA %08h with no read offered", xlook.lba));
      end
      if (xcommit_valid) begin
        unexpected++;
        fail($sformatf("mapping change of LBA %08h before its program", xcommit.lba));
      end
      if (holder_release_valid) begin
        unexpected++;
        fail($sformatf("holder %0d released with no commit", holder_release));
      end

      // drive next cycle
      if (accepted < MAX_UNITS) begin
        unit_valid <= 1'b1;
        unit <= make_unit(accepted);
      end else begin
        unit_valid <= 1'b0;
      end
      if (!offering) drain_cycles++;
      seq_report_valid <= report_queue.size() != 0;
      if (report_queue.size() != 0) begin
        seq_report.hz_idx <= report_queue[0];
        seq_report.seq <= next_seq;
        seq_report.holder <= holder_t'(reported / SLOTS_PER_GROUP);
      end

      if (!offering && drain_cycles >= DRAIN_CYCLES && !finished) begin
        finished = 1'b1;
        report();
      end
      if (cycle > CYCLE_LIMIT) $fatal(1, "FAIL: watchdog expired after %0d cycles", cycle);
    end
  end

  /* verilator lint_on BLKSEQ */

  task automatic report();
    int unsigned unplaced = 0;
    $display("table clear took %0d cycles", clear_cycles);
    $display("uncommitted writes accepted: %0d", accepted);
    $display("stall cycles within the first %0d writes: %0d", GROUP_SLOTS, fill_stall_cycles);
    if (first_stall_at < 0) $display("first stall: none up to %0d writes", accepted);
    else $display("first stall after %0d accepted writes", first_stall_at);
    $display("cycles taken by the first %0d writes: %0d", GROUP_SLOTS, fill_cycles);
    $display("stall cycles in the whole run: %0d, longest stall before the stop: %0d cycles",
             stall_cycles, longest_stall);
    if (full_at < 0) $display("table full flag never raised");
    else $display("table full flag first raised after %0d accepted writes", full_at);
    $display("place units %0d, sequence reports %0d", placed, reported);
    for (int unsigned index = 0; index < accepted; index++) begin
      if (!unit_placed[index]) begin
        if (index < GROUP_SLOTS) fail($sformatf("write %0d accepted but never placed", index));
        else unplaced++;
      end
    end
    if (unplaced != 0)
      $display("accepted writes past %0d still unplaced at the stop: %0d", GROUP_SLOTS, unplaced);
    if (reported != placed || report_queue.size() != 0)
      fail($sformatf("%0d sequence reports taken of %0d", reported, placed));
    if (accepted < GROUP_SLOTS)
      fail($sformatf("only %0d of %0d uncommitted writes accepted", accepted, GROUP_SLOTS));
    if (fill_stall_cycles != 0)
      fail($sformatf(
           "%0d stall cycles before %0d uncommitted writes (first after %0d)",
           fill_stall_cycles,
           GROUP_SLOTS,
           first_stall_at
           ));
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: %0d uncommitted writes with random LBAs taken without a stall", GROUP_SLOTS);
    $finish;
  endtask

  // outputs left unchecked
  wire unused = &{1'b0, prog_report_ready, drop_query_ready, drop_rsp_valid, drop_rsp_drop,
                  drop_free_valid, drop_free_handle, epoch_drained, epoch, punit.hot_hint, xlook, xcommit,
                  hz_done.status, read_job, log_entry};

endmodule
