// The model updates its state in the order of the sampled handshakes, and watches only the
// outputs it checks. Expected erases, spare table entries and pool pushes come from the block
// remap held in the DRAM model, decoded as the specification describes.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
// The model arithmetic mixes int and longint, so width expansion warnings are off.
/* verilator lint_off WIDTHEXPAND */
module rebuild_tb;
  import mft_pkg::*;

  localparam int CYCLE_LIMIT = 1500000;
  localparam int SPARE_SLOTS = 32;
  localparam int FIRST_SPARE = BLOCKS_PER_PLANE - SPARE_SLOTS;
  localparam int READ_QUOTA = 32;
  localparam int WINDOW = 64;
  localparam logic [AXI_ADDR_W-1:0] REGION_BASE = 40'h12_3456_7000;
  localparam int REMAP_PAGE = 40;

  logic clk;
  logic rst_n;
  mft_cfg_t cfg;
  logic running;
  logic format_start;
  logic format_done;
  logic rebuild_start;
  logic rebuild_done;
  logic fatal;
  logic rd_valid;
  logic rd_ready;
  mem_rd_req_t rd_req;
  logic rd_rsp_valid;
  mem_rd_rsp_t rd_rsp;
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
  logic init_done;
  logic push_valid;
  logic push_ready;
  sb_t push;
  logic restore_valid;
  logic restore_ready;
  sb_restore_t restore;
  logic spare_valid;
  logic [DIE_ID_W+PLANE_W-1:0] spare_plane;
  logic [4:0] spare_index;
  logic spare_used;
  sb_t spare_sb;
  logic recount_valid;
  logic recount_ready;
  logic recount_wanted;
  logic xreq_valid;
  logic xreq_ready;
  xlate_req_t xreq;
  logic xrsp_valid;
  xlate_rsp_t xrsp;
  logic log_valid;
  logic log_ready;
  log_entry_t log_entry;
  logic report_valid;
  logic report_ready;
  erase_report_t report;
  logic repair_busy;
  logic spare_busy;
  logic anchor_format_valid;
  logic anchor_gen_done;
  logic anchor_fail;

  mft_rebuild #(
      .SPARE_SLOTS(SPARE_SLOTS)
  ) u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_cfg                (cfg),
      .i_running            (running),
      .i_format_start       (format_start),
      .o_format_done        (format_done),
      .i_rebuild_start      (rebuild_start),
      .o_rebuild_done       (rebuild_done),
      .o_fatal              (fatal),
      .o_mem_rd_req_valid   (rd_valid),
      .i_mem_rd_req_ready   (rd_ready),
      .o_mem_rd_req         (rd_req),
      .i_mem_rd_rsp_valid   (rd_rsp_valid),
      .i_mem_rd_rsp         (rd_rsp),
      .o_mem_wr_req_valid   (wr_valid),
      .i_mem_wr_req_ready   (wr_ready),
      .o_mem_wr_req         (wr_req),
      .i_mem_wr_rsp_valid   (rsp_valid),
      .i_mem_wr_rsp         (rsp),
      .o_job_valid          (job_valid),
      .i_job_ready          (job_ready),
      .o_job                (job),
      .i_done_valid         (done_valid),
      .o_done_ready         (done_ready),
      .i_done               (done),
      .i_init_done          (init_done),
      .o_free_push_valid    (push_valid),
      .i_free_push_ready    (push_ready),
      .o_free_push          (push),
      .o_spare_wr_valid     (spare_valid),
      .o_spare_wr_plane     (spare_plane),
      .o_spare_wr_index     (spare_index),
      .o_spare_wr_used      (spare_used),
      .o_spare_wr_sb        (spare_sb),
      .o_report_valid       (report_valid),
      .i_report_ready       (report_ready),
      .o_report             (report),
      .i_repair_busy        (repair_busy),
      .o_spare_busy         (spare_busy),
      .o_recount_start_valid(recount_valid),
      .i_recount_start_ready(recount_ready),
      .i_recount_wanted     (recount_wanted),
      .i_recount_done       (1'b0),
      .o_xreq_valid         (xreq_valid),
      .i_xreq_ready         (xreq_ready),
      .o_xreq               (xreq),
      .i_xrsp_valid         (xrsp_valid),
      .i_xrsp               (xrsp),
      .o_restore_valid      (restore_valid),
      .i_restore_ready      (restore_ready),
      .o_restore            (restore),
      .o_seq_set_valid      (),
      .o_seq_set            (),
      .i_seq_head           ('0),
      .o_anchor_format_valid(anchor_format_valid),
      .i_anchor_fail        (anchor_fail),
      .o_jrestart_valid     (),
      .o_jrestart_oldest    (),
      .o_jrestart_raise     (),
      .o_jrestart_floor     (),
      .o_anchor_load_valid  (),
      .o_anchor_load        (),
      .o_anchor_gen_valid   (),
      .i_anchor_gen_ready   (1'b0),
      .o_anchor_gen_generation(),
      .o_anchor_gen_page    (),
      .i_anchor_gen_done    (anchor_gen_done),
      .o_gen_valid          (),
      .i_gen_ready          (1'b0),
      .o_gen                (),
      .o_hold_end_valid     (),
      .i_hold_end_ready     (1'b0),
      .o_log_valid          (log_valid),
      .i_log_ready          (log_ready),
      .o_log                (log_entry)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors;
  longint cycle;

  // environment knobs
  int fail_rate;
  int geo_spares;
  int bad_spare_pct;
  int bad_spares_seen[int];
  bit inject_write_error;
  int read_error_beat;
  int job_ready_pct;
  int read_delay;
  int xrsp_delay;
  int xrsp_slow_pct;
  int anchor_delay;
  bit anchor_refuse;
  longint stray_anchor_cycle;

  // block remap in the DRAM model, 16 bits per (superblock, plane)
  logic [15:0] remap[int];

  // format books
  longint beats_seen[longint];
  int reads_out;
  int remap_reads[longint];
  bit bad_beat[longint];
  int unsigned job_q[$];
  int unsigned job_ctx_q[$];
  longint job_due[$];
  sched_done_t done_q[$];
  int unsigned jobs_seen[int unsigned];
  int unsigned job_order[$];
  int job_sb_order[$];
  longint first_job_cycle;
  longint last_job_cycle;
  int erased[int];
  bit failed_sb[int];
  int pushed[int];
  int restored[int];
  int spares_seen[int];
  int fail_logs;
  int failed_erases;
  erase_report_t failure_q[$];
  bit retired_sb[int];
  int repair_left;
  bit busy_before;
  longint last_spare_cycle;
  int fatal_logs;
  int dones;
  int fatals;
  longint rsp_due[$];
  bit rsp_error[$];
  longint rd_rsp_due[$];
  mem_rd_req_t rd_rsp_req[$];
  bit init_seen_low;

  // the journal's anchor: the first record after FORMAT, answered after a delay
  int anchor_starts;
  longint anchor_due;
  bit anchor_answered;

  // walk books
  longint walk_issued;
  bit walk_answered[longint];
  longint walk_low;
  longint walk_lba_q[$];
  longint walk_due_q[$];
  int walk_max_ahead;
  int walk_starts;
  bit start_offered;
  bit start_taken;
  bit start_allowed;
  longint walk_first_cycle;
  longint walk_last_cycle;

  function automatic longint delay(input int unsigned n);
    int unsigned r;
    r = (n == 0) ? 0 : $urandom % n;
    return longint'(r);
  endfunction

  task automatic fail(input string msg);
    errors++;
    if (errors < 30) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  function automatic int plane_of(input int channel, input int die, input int plane);
    return (channel * DIES_PER_CHANNEL + die) * PLANES_PER_DIE + plane;
  endfunction

  function automatic int key_of(input int sb, input int p);
    return sb * NUM_PLANES + p;
  endfunction

  function automatic logic [15:0] remap_entry(input int sb, input int p);
    return remap.exists(key_of(sb, p)) ? remap[key_of(sb, p)] : 16'(sb);
  endfunction

  // entry decode: the superblock's own block, a spare block, or nothing
  function automatic int block_of(input int sb, input logic [15:0] e);
    if (int'(e) == sb) return sb;
    if (int'(e) >= FIRST_SPARE && int'(e) < BLOCKS_PER_PLANE) return int'(e);
    return -1;
  endfunction

  function automatic bit beat_failed(input int sb, input int p);
    longint addr;
    addr = longint'(REGION_BASE) + 4096 * REMAP_PAGE + 2 * (512 * sb + p);
    return bad_beat.exists(addr / 32);
  endfunction

  function automatic int expected_block(input int sb, input int p);
    if (beat_failed(sb, p)) return -1;
    return block_of(sb, remap_entry(sb, p));
  endfunction

  function automatic int present_blocks(input int sb);
    int n;
    n = 0;
    for (int c = 0; c < int'(cfg.channels); c++)
    for (int d = 0; d < int'(cfg.dies); d++)
    for (int p = 0; p < PLANES_PER_DIE; p++) if (expected_block(sb, plane_of(c, d, p)) >= 0) n++;
    return n;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] remap_beat(input longint addr);
    logic [AXI_DATA_W-1:0] data;
    longint offset;
    offset = addr - longint'(REGION_BASE) - 4096 * REMAP_PAGE;
    for (int i = 0; i < 16; i++) begin
      longint e;
      e = offset / 2 + i;
      data[16*i+:16] = remap_entry(int'(e / 512), int'(e % 512));
    end
    return data;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(CYCLE_LIMIT)) $fatal(1, "cycle limit reached");
    if (rst_n) begin
      // table writes
      if (wr_valid && wr_ready) begin
        longint beat;
        beat = longint'(64'(wr_req.addr) - 64'(cfg.region_base) - 64'({cfg.table_page[27:0], 12'd0})) / 32;
        if (wr_req.data != '1 || wr_req.strb != '1 || wr_req.addr[4:0] != 0)
          fail("table beat is not all ones");
        if (beats_seen.exists(beat)) fail($sformatf("table beat %0d written twice", beat));
        beats_seen[beat] = cycle;
        rsp_due.push_back(cycle + 5 + delay(150));
        rsp_error.push_back(inject_write_error && beats_seen.num() == 3);
      end

      // remap reads, answered out of order
      if (rd_valid && rd_ready) begin
        longint offset;
        longint key;
        offset = longint'(rd_req.addr) - longint'(REGION_BASE) - 4096 * REMAP_PAGE;
        key = longint'(rd_req.addr) / 32;
        if (rd_req.addr[4:0] != 0 || offset < 1024 || (offset >= 1024 * longint'(cfg.superblocks)
            && offset < 1024 * longint'(BLOCKS_PER_PLANE - geo_spares))
            || offset >= 1024 * longint'(BLOCKS_PER_PLANE))
          fail($sformatf("remap read outside superblocks 1 to %0d and the spare rows: %h",
                         cfg.superblocks - 1, rd_req.addr));
        if ((offset % 1024) / 64 >= longint'(cfg.channels)
            || (cfg.dies <= 4 && (offset % 64) >= 32))
          fail($sformatf("remap read of planes not in use: %h", rd_req.addr));
        if (remap_reads.exists(key)) fail($sformatf("remap beat %h read twice", rd_req.addr));
        remap_reads[key] = 1;
        reads_out++;
        rd_rsp_due.push_back(cycle + 2 + delay(read_delay));
        rd_rsp_req.push_back(rd_req);
      end

      // erase jobs, in the order of the model's plane walk
      if (job_valid && job_ready) begin
        int unsigned key;
        key = job.ppa;
        if (job.op != NOP_ERASE || job.cls != CLS_ERASE || job.ppa.page != 0 || job.ppa.slot != 0)
          fail($sformatf("erase job malformed: %p", job));
        if (!init_done) fail("erase job before the block manager's table is cleared");
        if (jobs_seen.exists(key)) fail($sformatf("block %h erased twice", key));
        jobs_seen[key] = 1;
        if (job_order.size() == 0) fail($sformatf("erase job %h not expected", key));
        else if (job_order[0] != key || int'(job.ctx) != job_sb_order[0])
          fail($sformatf("erase job %h of superblock %0d, expected %h of %0d next", key, job.ctx,
                         job_order[0], job_sb_order[0]));
        if (job_order.size() != 0) begin
          void'(job_order.pop_front());
          void'(job_sb_order.pop_front());
        end
        if (first_job_cycle < 0) first_job_cycle = cycle;
        last_job_cycle = cycle;
        job_q.push_back(key);
        job_ctx_q.push_back(job.ctx);
        job_due.push_back(cycle + 1 + delay(40));
      end

      // erase completions, counted per superblock through the block of each plane
      if (done_valid && done_ready) begin
        ppa_t ppa;
        int sb;
        ppa = done.ppa;
        sb = -1;
        for (int s = 1; s < int'(cfg.superblocks); s++) begin
          if (expected_block(s, plane_of(int'(ppa.channel), int'(ppa.die), int'(ppa.plane)))
              == int'(ppa.block)) begin
            sb = s;
          end
        end
        void'(done_q.pop_front());
        if (sb < 0) fail($sformatf("completion of block %h names no superblock", done.ppa));
        else begin
          erased[sb]++;
          if (done.status != CST_CLEAN) begin
            failed_sb[sb] = 1'b1;
            failed_erases++;
            failure_q.push_back('{
                retire: 1'b0,
                sb: sb_t'(sb),
                plane: {ppa.channel, ppa.die, ppa.plane},
                erased: 1'b0
            });
          end
        end
      end

      // free pool
      if (push_valid && push_ready) begin
        int sb;
        sb = int'(push);
        if (pushed.exists(sb)) fail($sformatf("superblock %0d pushed twice", sb));
        pushed[sb] = 1;
        if (!erased.exists(sb) || erased[sb] != present_blocks(sb)) begin
          fail($sformatf("superblock %0d pushed after %0d of %0d erases", sb,
                         erased.exists(sb) ? erased[sb] : 0, present_blocks(sb)));
        end
        if (present_blocks(sb) == 0) fail($sformatf("superblock %0d pushed without blocks", sb));
        if (failed_sb.exists(sb))
          fail($sformatf("superblock %0d pushed despite a failed erase", sb));
      end

      // a superblock without a block is set retired instead
      if (restore_valid && restore_ready) begin
        int sb;
        sb = int'(restore.sb);
        if (restored.exists(sb)) fail($sformatf("superblock %0d restored twice", sb));
        restored[sb] = 1;
        if (present_blocks(sb) != 0)
          fail($sformatf("superblock %0d with %0d blocks set retired", sb, present_blocks(sb)));
        if (restore.state != 3'd7) fail($sformatf("superblock %0d restored in state %0d", sb,
                                                  restore.state));
      end

      // Each failed erase is reported to the error handler in completion order, and its
      // superblock is retired after its last erase and its last failure. Done waits until the
      // error handler, played here by a busy time after each report, has finished.
      if (report_valid && report_ready) begin
        int sb;
        sb = int'(report.sb);
        if (!report.retire) begin
          if (failure_q.size() == 0) fail("failure report without a failed erase");
          else if (report != failure_q[0])
            fail($sformatf("failure report %p, expected %p", report, failure_q[0]));
          else void'(failure_q.pop_front());
        end else begin
          if (!failed_sb.exists(sb)) fail($sformatf("superblock %0d retired without a failure", sb));
          if (retired_sb.exists(sb)) fail($sformatf("superblock %0d retired twice", sb));
          if (!erased.exists(sb) || erased[sb] != present_blocks(sb))
            fail($sformatf("superblock %0d retired before its last erase", sb));
          foreach (failure_q[k])
          if (int'(failure_q[k].sb) == sb) fail($sformatf("superblock %0d retired ahead of a failure", sb));
          retired_sb[sb] = 1'b1;
        end
        repair_left = 1 + int'($urandom % 300);
      end else if (repair_left > 0) begin
        repair_left--;
      end
      if (format_done && busy_before) fail("format done while the error handler was busy");
      busy_before = repair_busy;

      // the error handler is held from the spare map until the last spare table write has had
      // three cycles to land
      if (rst_n && !spare_busy && last_spare_cycle >= 0 && cycle - last_spare_cycle < 4)
        fail("spare hold released right after a spare table write");
      if (spare_valid) last_spare_cycle = cycle;

      // reverse spare table writes
      if (spare_valid) begin
        int p;
        int block;
        p = int'(spare_plane);
        block = BLOCKS_PER_PLANE - 1 - int'(spare_index);
        if (!init_done) fail("spare table write during the block manager's clearing sweep");
        if (!spare_used) fail("spare table write without the used bit");
        // a factory-bad spare, whose own row holds 0xFFFF, is written as used by superblock 0
        if (int'(spare_sb) == 0) begin
          if (int'(spare_index) >= geo_spares || remap_entry(block, p) != 16'hFFFF
              || beat_failed(block, p))
            fail($sformatf("spare table write plane %0d index %0d for a spare not marked bad", p,
                           spare_index));
          else if (bad_spares_seen.exists(key_of(block, p)))
            fail($sformatf("bad spare plane %0d index %0d written twice", p, spare_index));
          else bad_spares_seen[key_of(block, p)] = 1;
        end else if (int'(spare_sb) >= int'(cfg.superblocks)
            || expected_block(int'(spare_sb), p) != block || block == int'(spare_sb)) begin
          fail($sformatf("spare table write plane %0d index %0d superblock %0d not in the remap",
                         p, spare_index, spare_sb));
        end else if (spares_seen.exists(key_of(int'(spare_sb), p))) begin
          fail($sformatf("spare table write plane %0d superblock %0d repeated", p, spare_sb));
        end else begin
          spares_seen[key_of(int'(spare_sb), p)] = 1;
        end
      end

      // The anchor record starts only when every table write is answered, every erase has
      // completed and been reported, and the error handler is idle. Done follows its answer.
      if (format_done && !anchor_answered) fail("format done before the anchor record completed");
      if (fatal && anchor_starts != 0 && !anchor_answered)
        fail("fatal end before the anchor answered");
      if (anchor_format_valid) begin
        anchor_starts++;
        if (anchor_starts > 1) fail("anchor record started twice in one format");
        if (rsp_due.size() != 0) fail("anchor record started with table writes unanswered");
        if (job_order.size() != 0 || job_q.size() != 0 || done_q.size() != 0)
          fail("anchor record started with erases outstanding");
        if (failure_q.size() != 0 || repair_busy)
          fail("anchor record started while failures were being repaired");
        anchor_due = cycle + 1 + delay(anchor_delay);
      end
      if ((anchor_gen_done || anchor_fail) && cycle != stray_anchor_cycle) begin
        anchor_answered = 1'b1;
      end

      if (log_valid && log_ready) begin
        if (log_entry.code == LOG_ERASE_FAIL && log_entry.source == SRC_REBUILD) fail_logs++;
        else if (log_entry.code == LOG_FATAL && log_entry.source == SRC_REBUILD) fatal_logs++;
        else fail("unexpected log entry");
      end
      if (format_done) dones++;
      if (fatal) fatals++;
      if (!init_done) init_seen_low = 1'b1;

      // sequencer side: erases finish in any order after their delay
      for (int i = 0; i < job_q.size(); i++) begin
        if (job_due[i] <= cycle) begin
          sched_done_t d;
          d = '0;
          d.ctx = job_ctx_q[i];
          d.ppa = ppa_t'(job_q[i]);
          d.status = (int'($urandom % 100) < fail_rate) ? CST_ERASE_FAIL : CST_CLEAN;
          done_q.push_back(d);
          job_q.delete(i);
          job_ctx_q.delete(i);
          job_due.delete(i);
          break;
        end
      end

      // recount start channel: a start is offered only after a wanted recount while running,
      // and stays offered until taken
      if (recount_valid && !start_offered && !start_allowed)
        fail("recount start offered while no recount is wanted");
      if (start_offered && !start_taken && !recount_valid) fail("recount start withdrawn");
      start_offered = recount_valid;
      start_taken = recount_valid && recount_ready;
      start_allowed = running && recount_wanted;
      if (recount_valid && recount_ready) begin
        walk_starts++;
        walk_issued = 0;
        walk_low = 0;
        walk_answered.delete();
        walk_max_ahead = 0;
      end

      // walk lookups: LBA order, within the window above the lowest unanswered LBA
      if (xreq_valid && xreq_ready) begin
        if (xreq.op != XOP_LOOKUP) fail("walk request is not a LOOKUP");
        if (longint'(xreq.lba) != walk_issued)
          fail($sformatf("walk sent LBA %0d, expected %0d", xreq.lba, walk_issued));
        if (longint'(xreq.lba) >= longint'(cfg.max_lba))
          fail($sformatf("walk sent LBA %0d at or above MAX_LBA", xreq.lba));
        if (longint'(xreq.lba) - walk_low >= WINDOW)
          fail($sformatf("walk sent LBA %0d with LBA %0d unanswered", xreq.lba, walk_low));
        if (int'(longint'(xreq.lba) - walk_low) > walk_max_ahead)
          walk_max_ahead = int'(longint'(xreq.lba) - walk_low);
        if (walk_first_cycle < 0) walk_first_cycle = cycle;
        walk_last_cycle = cycle;
        walk_issued = longint'(xreq.lba) + 1;
        walk_lba_q.push_back(longint'(xreq.lba));
        walk_due_q.push_back(cycle + 1 + ((int'($urandom % 100) < xrsp_slow_pct) ?
                                          200 + delay(200) : delay(xrsp_delay)));
      end
      if (xrsp_valid) begin
        walk_answered[longint'(xrsp.cookie)] = 1'b1;
        while (walk_answered.exists(walk_low)) begin
          walk_answered.delete(walk_low);
          walk_low++;
        end
      end
    end
  end

  // drivers between edges
  always @(negedge clk) begin
    wr_ready = ($urandom % 4) != 0;
    job_ready = int'($urandom % 100) < job_ready_pct;
    push_ready = ($urandom % 3) != 0;
    restore_ready = ($urandom % 3) != 0;
    report_ready = ($urandom % 3) != 0;
    repair_busy = repair_left > 0;
    log_ready = ($urandom % 2) != 0;
    anchor_gen_done = 1'b0;
    anchor_fail = 1'b0;
    if (anchor_due >= 0 && anchor_due <= cycle) begin
      anchor_gen_done = !anchor_refuse;
      anchor_fail = anchor_refuse;
      anchor_due = -1;
    end else if (cycle == stray_anchor_cycle) begin
      anchor_gen_done = 1'b1;
    end
    rd_ready = (reads_out < READ_QUOTA) && (($urandom % 4) != 0);
    xreq_ready = ($urandom % 5) != 0;
    rsp_valid = 1'b0;
    rsp = '0;
    if (rsp_due.size() != 0 && rsp_due[0] <= cycle) begin
      rsp_valid = 1'b1;
      rsp.resp  = rsp_error[0] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      void'(rsp_due.pop_front());
      void'(rsp_error.pop_front());
    end
    rd_rsp_valid = 1'b0;
    rd_rsp = mem_rd_rsp_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                            $urandom, $urandom});
    for (int i = 0; i < rd_rsp_due.size(); i++) begin
      if (rd_rsp_due[i] <= cycle) begin
        longint key;
        key = longint'(rd_rsp_req[i].addr) / 32;
        rd_rsp_valid = 1'b1;
        rd_rsp.tag = rd_rsp_req[i].tag;
        if (bad_beat.exists(key)) begin
          rd_rsp.resp = AXI_RESP_SLVERR;
        end else begin
          rd_rsp.resp = AXI_RESP_OKAY;
          rd_rsp.data = remap_beat(longint'(rd_rsp_req[i].addr));
        end
        rd_rsp_due.delete(i);
        rd_rsp_req.delete(i);
        reads_out--;
        break;
      end
    end
    if (done_q.size() != 0 && (done_valid || ($urandom % 2) != 0)) begin
      done_valid = 1'b1;
      done = done_q[0];
    end else begin
      done_valid = 1'b0;
      done = sched_done_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    end
    xrsp_valid = 1'b0;
    xrsp = xlate_rsp_t'({$urandom, $urandom});
    for (int i = 0; i < walk_lba_q.size(); i++) begin
      if (walk_due_q[i] <= cycle) begin
        xrsp_valid = 1'b1;
        xrsp.cookie = 16'(walk_lba_q[i]);
        walk_lba_q.delete(i);
        walk_due_q.delete(i);
        break;
      end
    end
  end

  task automatic clear_books();
    beats_seen.delete();
    remap_reads.delete();
    jobs_seen.delete();
    job_order.delete();
    job_sb_order.delete();
    erased.delete();
    failed_sb.delete();
    pushed.delete();
    restored.delete();
    spares_seen.delete();
    bad_spares_seen.delete();
    fail_logs = 0;
    failed_erases = 0;
    failure_q.delete();
    retired_sb.delete();
    repair_left = 0;
    busy_before = 1'b0;
    last_spare_cycle = -1;
    fatal_logs = 0;
    dones = 0;
    fatals = 0;
    first_job_cycle = -1;
    last_job_cycle = -1;
    init_seen_low = 1'b0;
    anchor_starts = 0;
    anchor_due = -1;
    anchor_answered = 1'b0;
  endtask

  // the plane walk of the specification: superblock, then plane, then die, channel fastest
  task automatic expect_jobs();
    for (int sb = 1; sb < int'(cfg.superblocks); sb++)
    for (int p = 0; p < PLANES_PER_DIE; p++)
    for (int d = 0; d < int'(cfg.dies); d++)
    for (int c = 0; c < int'(cfg.channels); c++) begin
      int block;
      ppa_t ppa;
      block = expected_block(sb, plane_of(c, d, p));
      if (block >= 0) begin
        ppa = '0;
        ppa.channel = CHANNEL_W'(c);
        ppa.die = DIE_W'(d);
        ppa.plane = PLANE_W'(p);
        ppa.block = BLOCK_W'(block);
        job_order.push_back(32'(ppa));
        job_sb_order.push_back(sb);
      end
    end
  endtask

  // a remap with spares, absent planes, stray values and one superblock with no block at all
  task automatic make_remap(input int superblocks, input int spare_pct, input int absent_pct,
                            input int empty_sb);
    bit spare_taken[int];
    remap.delete();
    for (int sb = 1; sb < superblocks; sb++) begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        int r;
        int spare;
        r = int'($urandom % 100);
        spare = FIRST_SPARE + int'($urandom % SPARE_SLOTS);
        if (sb == empty_sb) remap[key_of(sb, p)] = 16'hFFFF;
        else if (r < spare_pct && !spare_taken.exists(p * BLOCKS_PER_PLANE + spare)) begin
          spare_taken[p*BLOCKS_PER_PLANE+spare] = 1'b1;
          remap[key_of(sb, p)] = 16'(spare);
        end else if (r < spare_pct + absent_pct) remap[key_of(sb, p)] = 16'hFFFF;
        else if (r < spare_pct + absent_pct + 2) remap[key_of(sb, p)] = 16'(500 + sb);
        else remap[key_of(sb, p)] = 16'(sb);
      end
    end
    // the rows of the spare blocks: the block itself, or 0xFFFF for a factory-bad spare
    for (int b = BLOCKS_PER_PLANE - geo_spares; b < BLOCKS_PER_PLANE; b++)
    for (int p = 0; p < NUM_PLANES; p++)
    remap[key_of(b, p)] = (int'($urandom % 100) < bad_spare_pct) ? 16'hFFFF : 16'(b);
  endtask

  task automatic run_format(input int channels, input int dies, input int superblocks,
                            input int max_lba, input int init_wait);
    int waited;
    clear_books();
    cfg.channels = 5'(channels);
    cfg.dies = 4'(dies);
    cfg.superblocks = 11'(superblocks);
    cfg.max_lba = 32'(max_lba);
    cfg.region_base = REGION_BASE;
    cfg.table_page = 32'd5;
    cfg.remap_page = 32'(REMAP_PAGE);
    cfg.spares = 10'(geo_spares);
    expect_jobs();
    @(negedge clk);
    init_done = (init_wait == 0);
    format_start = 1'b1;
    @(negedge clk);
    format_start = 1'b0;
    if (init_wait != 0) begin
      repeat (init_wait) @(negedge clk);
      init_done = 1'b1;
    end
    waited = 0;
    while (dones == 0 && fatals == 0 && waited < 400000) begin
      @(negedge clk);
      waited++;
    end
    repeat (200) @(negedge clk);
  endtask

  task automatic check_format(input int channels, input int dies, input int superblocks,
                              input int max_lba);
    int failed_count;
    int empty_count;
    int spares_expected;
    if (beats_seen.num() != (max_lba + 7) / 8) begin
      fail($sformatf("%0d table beats written, expected %0d", beats_seen.num(), (max_lba + 7) / 8));
    end
    for (int b = 0; b < (max_lba + 7) / 8; b++) begin
      if (!beats_seen.exists(longint'(b))) fail($sformatf("table beat %0d not written", b));
    end
    if (job_order.size() != 0) fail($sformatf("%0d expected erases never sent", job_order.size()));
    failed_count = 0;
    empty_count = 0;
    spares_expected = 0;
    for (int sb = 1; sb < superblocks; sb++) begin
      for (int c = 0; c < channels; c++)
      for (int d = 0; d < dies; d++)
      for (int p = 0; p < PLANES_PER_DIE; p++) begin
        int block;
        block = expected_block(sb, plane_of(c, d, p));
        if (block >= 0 && block != sb) begin
          spares_expected++;
          if (!spares_seen.exists(key_of(sb, plane_of(c, d, p))))
            fail($sformatf("no spare table write for superblock %0d plane %0d", sb,
                           plane_of(c, d, p)));
        end
      end
      if (present_blocks(sb) == 0) begin
        empty_count++;
        if (pushed.exists(sb)) fail($sformatf("superblock %0d without blocks pushed", sb));
        if (!restored.exists(sb)) fail($sformatf("superblock %0d without blocks not retired", sb));
      end else if (failed_sb.exists(sb)) begin
        failed_count++;
        if (!retired_sb.exists(sb)) fail($sformatf("superblock %0d never retired", sb));
      end else if (!pushed.exists(sb)) fail($sformatf("superblock %0d never pushed", sb));
    end
    if (spares_seen.num() != spares_expected) fail("spare table write count wrong");
    begin
      int bad_expected;
      bad_expected = 0;
      for (int b = BLOCKS_PER_PLANE - geo_spares; b < BLOCKS_PER_PLANE; b++)
      for (int c = 0; c < channels; c++)
      for (int d = 0; d < dies; d++)
      for (int p = 0; p < PLANES_PER_DIE; p++)
      if (remap_entry(b, plane_of(c, d, p)) == 16'hFFFF && !beat_failed(b, plane_of(c, d, p)))
        bad_expected++;
      if (bad_spares_seen.num() != bad_expected)
        fail($sformatf("%0d bad spares written, expected %0d", bad_spares_seen.num(), bad_expected));
    end
    if (failure_q.size() != 0) fail($sformatf("%0d failed erases never reported", failure_q.size()));
    if (pushed.num() + failed_count + empty_count != superblocks - 1) fail("free pool count wrong");
    if (pushed.exists(0)) fail("superblock 0 pushed");
    $display("format %0dx%0d, %0d superblocks: %0d erases, %0d spare entries, %0d bad spares, %0d pushed",
             channels, dies, superblocks, jobs_seen.num(), spares_seen.num(), bad_spares_seen.num(),
             pushed.num());
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    job_q.delete();
    job_ctx_q.delete();
    job_due.delete();
    done_q.delete();
    rsp_due.delete();
    rsp_error.delete();
    rd_rsp_due.delete();
    rd_rsp_req.delete();
    reads_out = 0;
    walk_lba_q.delete();
    walk_due_q.delete();
    anchor_due = -1;
    rst_n = 1'b1;
  endtask

  // one recount from the wanted level to the last answer
  task automatic run_walk(input int max_lba, input int ready_delay);
    int waited;
    cfg.max_lba = 32'(max_lba);
    walk_first_cycle = -1;
    walk_last_cycle = -1;
    walk_starts = 0;
    walk_issued = -1;
    @(negedge clk);
    recount_wanted = 1'b1;
    repeat (ready_delay) @(negedge clk);
    recount_ready = 1'b1;
    do @(negedge clk); while (walk_starts == 0);
    recount_ready = 1'b0;
    recount_wanted = 1'b0;
    waited = 0;
    while ((walk_low < longint'(max_lba) || walk_lba_q.size() != 0) && waited < 400000) begin
      @(negedge clk);
      waited++;
    end
    repeat (100) @(negedge clk);
    if (walk_starts != 1) fail($sformatf("%0d walk starts for one wanted recount", walk_starts));
    if (walk_issued != longint'(max_lba) || walk_low != longint'(max_lba))
      fail($sformatf("walk sent %0d and saw %0d answered of %0d LBAs", walk_issued, walk_low,
                     max_lba));
    if (walk_first_cycle >= 0)
      $display("walk of %0d LBAs: %0d cycles from first to last lookup, at most %0d above the lowest unanswered",
               max_lba, walk_last_cycle - walk_first_cycle + 1, walk_max_ahead);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    cfg = '0;
    running = 1'b0;
    format_start = 1'b0;
    rebuild_start = 1'b0;
    recount_wanted = 1'b0;
    recount_ready = 1'b0;
    init_done = 1'b1;
    inject_write_error = 1'b0;
    fail_rate = 0;
    job_ready_pct = 67;
    read_delay = 150;
    xrsp_delay = 30;
    xrsp_slow_pct = 0;
    anchor_delay = 400;
    anchor_refuse = 1'b0;
    stray_anchor_cycle = -10;
    reads_out = 0;
    walk_issued = -1;
    walk_low = 0;
    start_offered = 1'b0;
    start_taken = 1'b0;
    start_allowed = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // every block good, no spare rows
    geo_spares = 0;
    bad_spare_pct = 0;
    // with a generation done pulse of the anchor before FORMAT has asked for its record
    make_remap(9, 0, 0, 0);
    stray_anchor_cycle = cycle + 60;
    run_format(2, 3, 9, 1001, 0);
    check_format(2, 3, 9, 1001);
    if (dones != 1 || fatals != 0 || fail_logs != 0) fail("clean format did not end with one done");
    if (anchor_starts != 1) fail("clean format did not start the anchor record");

    // spares, absent planes, stray entries and a superblock with no block, while the block
    // manager still clears its tables, and the rows of six spares of which a quarter are bad
    geo_spares = 6;
    bad_spare_pct = 25;
    make_remap(12, 10, 10, 4);
    run_format(3, 6, 12, 64, 3000);
    check_format(3, 6, 12, 64);
    if (!init_seen_low) fail("the block manager's sweep was not modelled");
    if (dones != 1 || fatals != 0) fail("format with a remap did not end with one done");
    if (anchor_starts != 1) fail("format with a remap did not start the anchor record");

    // erase failures are logged, reported one by one and retire their superblock
    fail_rate = 5;
    make_remap(12, 5, 5, 0);
    run_format(3, 2, 12, 64, 0);
    check_format(3, 2, 12, 64);
    if (dones != 1 || fatals != 0) fail("format with erase failures did not end with one done");
    if (fail_logs == 0 || fail_logs != failed_erases) fail("erase failures not logged one by one");
    if (anchor_starts != 1) fail("format with erase failures did not start the anchor record");
    fail_rate = 0;

    // full width: one erase a cycle once the first superblock is read
    job_ready_pct = 100;
    make_remap(6, 0, 0, 0);
    run_format(16, 8, 6, 8, 0);
    check_format(16, 8, 6, 8);
    if (last_job_cycle - first_job_cycle + 1 > longint'(5 * 512 + 64)) begin
      fail($sformatf("%0d erases took %0d cycles", 5 * 512, last_job_cycle - first_job_cycle + 1));
    end
    job_ready_pct = 67;

    // a failed remap read leaves its planes out and ends with a fatal error
    make_remap(5, 10, 10, 0);
    bad_beat[(longint'(REGION_BASE) + 4096 * REMAP_PAGE + 2 * (512 * 2 + 16)) / 32] = 1'b1;
    run_format(4, 5, 5, 40, 0);
    check_format(4, 5, 5, 40);
    if (dones != 0 || fatals != 1 || fatal_logs != 1)
      fail("remap read error did not end in a fatal error");
    if (anchor_starts != 0) fail("anchor record started after a remap read error");
    bad_beat.delete();

    // a failed table write ends the format with a fatal error
    inject_write_error = 1'b1;
    make_remap(3, 0, 0, 0);
    run_format(1, 1, 3, 40, 0);
    if (dones != 0 || fatals != 1 || fatal_logs != 1)
      fail("table write error did not end in a fatal error");
    if (anchor_starts != 0) fail("anchor record started after a table write error");
    inject_write_error = 1'b0;

    // the remap names no anchor block: the anchor logs the fatal entry, FORMAT ends failed
    anchor_refuse = 1'b1;
    make_remap(4, 0, 0, 0);
    run_format(2, 2, 4, 80, 0);
    check_format(2, 2, 4, 80);
    if (dones != 0 || fatals != 1 || fatal_logs != 0 || anchor_starts != 1)
      fail("an anchor that can not be written did not end FORMAT in a fatal error");
    anchor_refuse = 1'b0;

    // reset in the middle of a format, then a full one
    clear_books();
    make_remap(40, 5, 5, 0);
    cfg.superblocks = 11'd40;
    expect_jobs();
    @(negedge clk);
    format_start = 1'b1;
    @(negedge clk);
    format_start = 1'b0;
    repeat (1500) @(negedge clk);
    do_reset(3);
    make_remap(2, 0, 0, 0);
    run_format(1, 1, 2, 0, 0);
    check_format(1, 1, 2, 0);
    if (dones != 1) fail("format after reset did not end");

    // no recount while the block is not running
    @(negedge clk);
    recount_wanted = 1'b1;
    repeat (50) @(negedge clk);
    if (recount_valid) fail("recount start offered outside the running state");
    recount_wanted = 1'b0;
    running = 1'b1;

    // recount walks: quick answers, answers held back past the window, a slow start handshake
    run_walk(3000, 0);
    if (walk_last_cycle - walk_first_cycle + 1 > 3000 * 5 / 4 + 200)
      fail($sformatf("walk of 3000 LBAs took %0d cycles", walk_last_cycle - walk_first_cycle + 1));
    xrsp_slow_pct = 3;
    run_walk(2500, 7);
    if (walk_max_ahead != WINDOW - 1)
      fail($sformatf("walk reached %0d LBAs above the lowest unanswered one", walk_max_ahead));
    xrsp_slow_pct = 0;
    run_walk(1, 0);
    run_walk(0, 0);
    run_walk(65, 3);

    // reset in the middle of a walk, then a full one
    @(negedge clk);
    cfg.max_lba = 32'd5000;
    recount_wanted = 1'b1;
    recount_ready = 1'b1;
    repeat (300) @(negedge clk);
    recount_wanted = 1'b0;
    recount_ready = 1'b0;
    do_reset(2);
    walk_low = 0;
    run_walk(777, 2);

    if (errors != 0) $fatal(1, "rebuild: FAILED with %0d errors", errors);
    $display("rebuild: PASSED");
    $finish;
  end

endmodule
