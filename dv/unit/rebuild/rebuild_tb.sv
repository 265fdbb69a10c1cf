// the model updates its state in the order of the sampled handshakes, and watches only the
// outputs it checks
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module rebuild_tb;
  import mft_pkg::*;

  localparam int CYCLE_LIMIT = 400000;

  logic clk;
  logic rst_n;
  mft_cfg_t cfg;
  logic format_start;
  logic format_done;
  logic rebuild_start;
  logic rebuild_done;
  logic fatal;
  logic wr_valid;
  logic wr_ready;
  mem_wr_req_t wr_req;
  logic rsp_valid;
  mem_wr_rsp_t rsp;
  logic job_valid;
  logic job_ready;
  sched_job_t job;
  logic done_valid;
  logic done_ready;
  sched_done_t done;
  logic push_valid;
  logic push_ready;
  sb_t push;
  logic log_valid;
  logic log_ready;
  log_entry_t log_entry;

  mft_rebuild u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_format_start    (format_start),
      .o_format_done     (format_done),
      .i_rebuild_start   (rebuild_start),
      .o_rebuild_done    (rebuild_done),
      .o_fatal           (fatal),
      .o_mem_wr_req_valid(wr_valid),
      .i_mem_wr_req_ready(wr_ready),
      .o_mem_wr_req      (wr_req),
      .i_mem_wr_rsp_valid(rsp_valid),
      .i_mem_wr_rsp      (rsp),
      .o_job_valid       (job_valid),
      .i_job_ready       (job_ready),
      .o_job             (job),
      .i_done_valid      (done_valid),
      .o_done_ready      (done_ready),
      .i_done            (done),
      .o_free_push_valid (push_valid),
      .i_free_push_ready (push_ready),
      .o_free_push       (push),
      .o_log_valid       (log_valid),
      .i_log_ready       (log_ready),
      .o_log             (log_entry)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors;
  longint cycle;
  longint beats_seen[longint];
  int unsigned jobs_seen[int unsigned];
  int unsigned job_q[$];
  longint job_due[$];
  sched_done_t done_q[$];
  int unsigned erased[int];
  bit failed_sb[int];
  int pushed[int];
  int fail_logs;
  int failed_erases;
  int fatal_logs;
  int dones;
  int fatals;
  longint rsp_due[$];
  bit rsp_error[$];
  bit inject_axi_error;
  int fail_rate;

  function automatic longint delay(input int unsigned n);
    int unsigned r;
    r = $urandom % n;
    return longint'(r);
  endfunction

  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(CYCLE_LIMIT)) $fatal(1, "cycle limit reached");
    if (rst_n) begin
      if (wr_valid && wr_ready) begin
        longint beat;
        beat = longint'(64'(wr_req.addr) - 64'(cfg.region_base) - 64'({cfg.table_page[27:0], 12'd0})) / 32;
        if (wr_req.data != '1 || wr_req.strb != '1 || wr_req.addr[4:0] != 0)
          fail("table beat is not all ones");
        if (beats_seen.exists(beat)) fail($sformatf("table beat %0d written twice", beat));
        beats_seen[beat] = cycle;
        rsp_due.push_back(cycle + 5 + delay(150));
        rsp_error.push_back(inject_axi_error && beats_seen.num() == 3);
      end
      if (job_valid && job_ready) begin
        int unsigned key;
        key = job.ctx;
        if (job.op != NOP_ERASE || job.cls != CLS_ERASE || job.ctx != SCHED_CTX_W'(job.ppa)
            || job.ppa.page != 0 || job.ppa.slot != 0) begin
          fail($sformatf("erase job malformed: %p", job));
        end
        if (jobs_seen.exists(key)) fail($sformatf("block %h erased twice", key));
        jobs_seen[key] = 1;
        job_q.push_back(key);
        job_due.push_back(cycle + 1 + delay(40));
      end
      if (done_valid && done_ready) begin
        ppa_t ppa;
        ppa = ppa_t'(done.ctx);
        void'(done_q.pop_front());
        erased[int'(ppa.block)]++;
        if (done.status != CST_CLEAN) begin
          failed_sb[int'(ppa.block)] = 1'b1;
          failed_erases++;
        end
      end
      if (push_valid && push_ready) begin
        int sb;
        sb = int'(push);
        if (pushed.exists(sb)) fail($sformatf("superblock %0d pushed twice", sb));
        pushed[sb] = 1;
        if (erased[sb] != int'(cfg.channels) * int'(cfg.dies) * 4) begin
          fail($sformatf("superblock %0d pushed after %0d erases", sb, erased[sb]));
        end
        if (failed_sb.exists(sb))
          fail($sformatf("superblock %0d pushed despite a failed erase", sb));
      end
      if (log_valid && log_ready) begin
        if (log_entry.code == LOG_ERASE_FAIL && log_entry.source == SRC_REBUILD) fail_logs++;
        else if (log_entry.code == LOG_FATAL && log_entry.source == SRC_REBUILD) fatal_logs++;
        else fail("unexpected log entry");
      end
      if (format_done) dones++;
      if (fatal) fatals++;
      // sequencer side: erases finish in any order after their delay
      for (int i = 0; i < job_q.size(); i++) begin
        if (job_due[i] <= cycle) begin
          sched_done_t d;
          d = '0;
          d.ctx = job_q[i];
          d.ppa = ppa_t'(job_q[i]);
          d.status = (int'($urandom % 100) < fail_rate) ? CST_ERASE_FAIL : CST_CLEAN;
          done_q.push_back(d);
          job_q.delete(i);
          job_due.delete(i);
          break;
        end
      end
    end
  end

  always @(negedge clk) begin
    wr_ready = ($urandom % 4) != 0;
    job_ready = ($urandom % 3) != 0;
    push_ready = ($urandom % 3) != 0;
    log_ready = ($urandom % 2) != 0;
    rsp_valid = 1'b0;
    rsp = '0;
    if (rsp_due.size() != 0 && rsp_due[0] <= cycle) begin
      rsp_valid = 1'b1;
      rsp.resp  = rsp_error[0] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      void'(rsp_due.pop_front());
      void'(rsp_error.pop_front());
    end
    if (done_q.size() != 0 && (done_valid || ($urandom % 2) != 0)) begin
      done_valid = 1'b1;
      done = done_q[0];
    end else begin
      done_valid = 1'b0;
      done = sched_done_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    end
  end

  task automatic clear_books();
    beats_seen.delete();
    jobs_seen.delete();
    erased.delete();
    failed_sb.delete();
    pushed.delete();
    fail_logs = 0;
    failed_erases = 0;
    fatal_logs = 0;
    dones = 0;
    fatals = 0;
  endtask

  task automatic run_format(input int channels, input int dies, input int superblocks,
                            input int max_lba);
    int waited;
    clear_books();
    cfg.channels = 5'(channels);
    cfg.dies = 4'(dies);
    cfg.superblocks = 11'(superblocks);
    cfg.max_lba = 32'(max_lba);
    cfg.region_base = 40'h12_3456_7000;
    cfg.table_page = 32'd5;
    @(negedge clk);
    format_start = 1'b1;
    @(negedge clk);
    format_start = 1'b0;
    waited = 0;
    while (dones == 0 && fatals == 0 && waited < 200000) begin
      @(negedge clk);
      waited++;
    end
    repeat (200) @(negedge clk);
  endtask

  task automatic check_format(input int channels, input int dies, input int superblocks,
                              input int max_lba);
    int failed_count;
    if (beats_seen.num() != (max_lba + 7) / 8) begin
      fail($sformatf("%0d table beats written, expected %0d", beats_seen.num(), (max_lba + 7) / 8));
    end
    for (int b = 0; b < (max_lba + 7) / 8; b++) begin
      if (!beats_seen.exists(longint'(b))) fail($sformatf("table beat %0d not written", b));
    end
    if (jobs_seen.num() != (superblocks - 1) * channels * dies * 4) begin
      fail($sformatf(
           "%0d erases, expected %0d", jobs_seen.num(), (superblocks - 1) * channels * dies * 4));
    end
    failed_count = 0;
    for (int sb = 1; sb < superblocks; sb++) begin
      if (failed_sb.exists(sb)) failed_count++;
      else if (!pushed.exists(sb)) fail($sformatf("superblock %0d never pushed", sb));
    end
    if (pushed.num() + failed_count != superblocks - 1) fail("free pool count wrong");
    if (pushed.exists(0)) fail("superblock 0 pushed");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    cfg = '0;
    format_start = 1'b0;
    rebuild_start = 1'b0;
    inject_axi_error = 1'b0;
    fail_rate = 0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // clean format
    run_format(2, 3, 9, 1001);
    check_format(2, 3, 9, 1001);
    if (dones != 1 || fatals != 0 || fail_logs != 0) fail("clean format did not end with one done");

    // erase failures are logged and keep their superblock out of the pool
    fail_rate = 5;
    run_format(3, 2, 12, 64);
    check_format(3, 2, 12, 64);
    if (dones != 1 || fatals != 0) fail("format with erase failures did not end with one done");
    if (fail_logs == 0 || fail_logs != failed_erases) fail("erase failures not logged one by one");
    fail_rate = 0;

    // a failed table write ends the format with a fatal error
    inject_axi_error = 1'b1;
    run_format(1, 1, 3, 40);
    if (dones != 0 || fatals != 1 || fatal_logs != 1)
      fail("table write error did not end in a fatal error");
    inject_axi_error = 1'b0;

    // reset in the middle of a format, then a full one
    clear_books();
    cfg.superblocks = 11'd40;
    @(negedge clk);
    format_start = 1'b1;
    @(negedge clk);
    format_start = 1'b0;
    repeat (1500) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    job_q.delete();
    job_due.delete();
    done_q.delete();
    rsp_due.delete();
    rsp_error.delete();
    run_format(1, 1, 2, 0);
    check_format(1, 1, 2, 0);
    if (dones != 1) fail("format after reset did not end");

    // rebuild is not built: a start ends in a fatal error
    fatals = 0;
    fatal_logs = 0;
    @(negedge clk);
    rebuild_start = 1'b1;
    @(negedge clk);
    rebuild_start = 1'b0;
    repeat (20) @(negedge clk);
    if (fatals != 1 || fatal_logs != 1) fail("rebuild start did not end in a fatal error");

    if (errors != 0) $fatal(1, "rebuild: FAILED with %0d errors", errors);
    $display("rebuild: PASSED");
    $finish;
  end

endmodule
