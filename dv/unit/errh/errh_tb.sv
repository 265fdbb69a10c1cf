// Error handler and block manager together: each erase failure of the collector, of FORMAT or of
// journal truncation takes the lowest free spare of its plane, which is erased on the error
// handler's scheduler port and written into the block remap, or leaves the plane absent when no
// spare is left, and the retired superblock returns to the free pool. Checked against a model of
// the remap in DRAM, whose writes become visible only at their response, of the spares of every
// plane, of the free pool order and of the journal events of the remap writes.
module errh_tb;
  import mft_pkg::*;

  localparam int CHANNELS = 2;
  localparam int DIES = 2;
  localparam int PAGES = 9;
  localparam int SUPERBLOCKS = 12;
  localparam int SPARE_SLOTS = 32;
  localparam int SPARES = 3;
  localparam int ROUNDS = 60;
  localparam logic [AXI_ADDR_W-1:0] REGION_BASE = 40'h30_0000_0000;
  localparam int REMAP_PAGE = 77;
  localparam int WATCHDOG = 2_000_000;
  localparam int PLANES_USED = CHANNELS * DIES * PLANES_PER_DIE;

  logic clk;
  logic rst_n = 1'b0;
  longint unsigned cycle;
  int errors = 0;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: test did not finish");
  end

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  mft_cfg_t cfg;

  initial begin
    cfg = '0;
    cfg.channels = 5'(CHANNELS);
    cfg.dies = 4'(DIES);
    cfg.superblocks = 11'(SUPERBLOCKS);
    cfg.spares = 10'(SPARES);
    cfg.pages = 11'(PAGES);
    cfg.max_lba = 32'd64;
    cfg.region_base = REGION_BASE;
    cfg.remap_page = 32'(REMAP_PAGE);
    cfg.reserve = 11'd0;
  end

  // block manager ports
  logic alloc_req_valid;
  logic alloc_req_ready;
  stream_e alloc_req;
  logic alloc_rsp_valid;
  logic alloc_rsp_ready;
  sb_t alloc_rsp;
  logic event_valid;
  logic event_ready;
  logic event_close;
  sb_t event_sb;
  logic blk_req_valid;
  logic blk_req_ready;
  sb_t blk_req_sb;
  die_id_t blk_req_die;
  logic blk_rsp_valid;
  die_blocks_t blk_rsp;
  logic gc_blk_req_valid;
  logic gc_blk_req_ready;
  sb_t gc_blk_req_sb;
  die_id_t gc_blk_req_die;
  logic gc_blk_rsp_valid;
  die_blocks_t gc_blk_rsp;
  logic victim_req_valid;
  logic victim_req_ready;
  victim_req_t victim_req;
  logic victim_rsp_valid;
  victim_rsp_t victim_rsp;
  logic cmd_valid;
  logic cmd_ready;
  sb_cmd_t cmd;
  logic cmd_rsp_valid;
  sb_cmd_rsp_t cmd_rsp;
  logic rd_req_valid;
  logic rd_req_ready;
  mem_rd_req_t rd_req;
  logic rd_rsp_valid;
  mem_rd_rsp_t rd_rsp;
  logic wr_req_valid;
  logic wr_req_ready;
  mem_wr_req_t wr_req;
  logic wr_rsp_valid;
  mem_wr_rsp_t wr_rsp;
  logic free_push_valid;
  logic free_push_ready;
  sb_t free_push;
  logic [SB_W:0] free_count;
  logic init_done;
  logic recount_wanted;
  logic recount_busy;
  logic recount_done;
  logic recount_start_ready;
  logic [ERASES_W-1:0] erase_max;
  logic sbinfo_req_ready;
  logic sbinfo_rsp_valid;
  sb_info_t sbinfo_rsp;
  logic result_ready;
  logic [16:0] sb_valid;
  logic [19:0] sb_erases;
  logic [2:0] sb_state;
  sb_t sb_select;
  logic lost_valid;
  logic lost_ready;
  sb_t lost_sb;
  logic [1:0] sb_stream;

  // error handler ports
  logic grown_valid;
  logic grown_ready;
  grown_bad_t grown;
  logic erase_done_valid;
  sched_done_t erase_done;
  logic retire_valid;
  logic remap_wr_valid;
  logic remap_wr_ready;
  remap_wr_t remap_wr;
  logic errh_push_valid;
  logic errh_push_ready;
  sb_t errh_push;
  logic log_valid;
  log_entry_t log_entry;
  logic format_push_valid;
  sb_t format_push;
  logic spare_query_valid;
  logic spare_query_ready;
  logic [DIE_ID_W+PLANE_W-1:0] spare_query_plane;
  logic spare_rsp_valid;
  logic spare_rsp_found;
  logic [$clog2(SPARE_SLOTS)-1:0] spare_rsp_index;
  logic spare_claim_valid;
  logic spare_claim_ready;
  logic [DIE_ID_W+PLANE_W-1:0] spare_claim_plane;
  logic [$clog2(SPARE_SLOTS)-1:0] spare_claim_index;
  sb_t spare_claim_sb;
  logic job_valid;
  logic job_ready;
  sched_job_t job;
  logic done_valid;
  logic done_ready;
  sched_done_t done;
  logic format_spare_valid;
  logic [DIE_ID_W+PLANE_W-1:0] format_spare_plane;
  logic [$clog2(SPARE_SLOTS)-1:0] format_spare_index;
  logic format_report_valid;
  logic format_report_ready;
  erase_report_t format_report;
  logic trunc_report_valid;
  logic trunc_report_ready;
  erase_report_t trunc_report;
  logic errh_busy;
  logic spare_hold;
  logic jevent_valid;
  logic jevent_ready;
  jevent_t jevent;

  mft_errh u_errh (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_prog_fail_valid      (1'b0),
      .o_prog_fail_ready      (),
      .i_prog_fail            ('0),
      .o_grown_valid          (grown_valid),
      .i_grown_ready          (grown_ready),
      .o_grown                (grown),
      .i_erase_done_valid     (erase_done_valid),
      .i_erase_done           (erase_done),
      .i_retire_valid         (retire_valid),
      .i_retire_sb            (cmd.sb),
      .i_round_valid          (cmd_valid && cmd_ready &&
                               (cmd.op == SBC_ERASING || cmd.op == SBC_ERASED)),
      .i_round_sb             (cmd.sb),
      .i_format_report_valid  (format_report_valid),
      .o_format_report_ready  (format_report_ready),
      .i_format_report        (format_report),
      .i_trunc_report_valid   (trunc_report_valid),
      .o_trunc_report_ready   (trunc_report_ready),
      .i_trunc_report         (trunc_report),
      .o_busy                 (errh_busy),
      .i_spare_hold           (spare_hold),
      .o_remap_wr_valid       (remap_wr_valid),
      .i_remap_wr_ready       (remap_wr_ready),
      .o_remap_wr             (remap_wr),
      .o_free_push_valid      (errh_push_valid),
      .i_free_push_ready      (errh_push_ready),
      .o_free_push            (errh_push),
      .o_lost_valid           (lost_valid),
      .i_lost_ready           (lost_ready),
      .o_lost                 (lost_sb),
      .o_spare_query_valid    (spare_query_valid),
      .i_spare_query_ready    (spare_query_ready),
      .o_spare_query_plane    (spare_query_plane),
      .i_spare_query_rsp_valid(spare_rsp_valid),
      .i_spare_query_rsp_found(spare_rsp_found),
      .i_spare_query_rsp_index(spare_rsp_index),
      .o_spare_claim_valid    (spare_claim_valid),
      .i_spare_claim_ready    (spare_claim_ready),
      .o_spare_claim_plane    (spare_claim_plane),
      .o_spare_claim_index    (spare_claim_index),
      .o_spare_claim_sb       (spare_claim_sb),
      .o_job_valid            (job_valid),
      .i_job_ready            (job_ready),
      .o_job                  (job),
      .i_done_valid           (done_valid),
      .o_done_ready           (done_ready),
      .i_done                 (done),
      .o_log_valid            (log_valid),
      .i_log_ready            (1'b1),
      .o_log                  (log_entry)
  );

  // the top's merge of the free pushes, FORMAT first
  assign free_push_valid = format_push_valid || errh_push_valid;
  assign free_push = format_push_valid ? format_push : errh_push;
  assign errh_push_ready = free_push_ready && !format_push_valid;
  assign retire_valid = cmd_valid && cmd_ready && cmd.op == SBC_RETIRE;

  mft_blkmgr #(
      .SPARE_SLOTS(SPARE_SLOTS)
  ) u_blkmgr (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_cfg                  (cfg),
      .i_sb_alloc_req_valid   (alloc_req_valid),
      .o_sb_alloc_req_ready   (alloc_req_ready),
      .i_sb_alloc_req         (alloc_req),
      .i_sb_alloc_replace     (1'b0),
      .o_sb_alloc_rsp_valid   (alloc_rsp_valid),
      .i_sb_alloc_rsp_ready   (alloc_rsp_ready),
      .o_sb_alloc_rsp         (alloc_rsp),
      .i_sb_event_valid       (event_valid),
      .o_sb_event_ready       (event_ready),
      .i_sb_event_close       (event_close),
      .i_sb_event_sb          (event_sb),
      .i_sb_event_stream      (STREAM_RELOC),
      .i_sb_event_stamp       (seq_t'(cycle)),
      .i_blk_req_valid        (blk_req_valid),
      .o_blk_req_ready        (blk_req_ready),
      .i_blk_req_sb           (blk_req_sb),
      .i_blk_req_die          (blk_req_die),
      .o_blk_rsp_valid        (blk_rsp_valid),
      .o_blk_rsp              (blk_rsp),
      .i_grown_valid          (grown_valid),
      .o_grown_ready          (grown_ready),
      .i_grown                (grown),
      .i_remap_wr_valid       (remap_wr_valid),
      .o_remap_wr_ready       (remap_wr_ready),
      .i_remap_wr             (remap_wr),
      .i_spare_claim_valid    (spare_claim_valid),
      .o_spare_claim_ready    (spare_claim_ready),
      .i_spare_claim_plane    (spare_claim_plane),
      .i_spare_claim_index    (spare_claim_index),
      .i_spare_claim_sb       (spare_claim_sb),
      .i_spare_query_valid    (spare_query_valid),
      .o_spare_query_ready    (spare_query_ready),
      .i_spare_query_plane    (spare_query_plane),
      .o_spare_query_rsp_valid(spare_rsp_valid),
      .o_spare_query_rsp_found(spare_rsp_found),
      .o_spare_query_rsp_index(spare_rsp_index),
      .i_gc_blk_req_valid     (gc_blk_req_valid),
      .o_gc_blk_req_ready     (gc_blk_req_ready),
      .i_gc_blk_req_sb        (gc_blk_req_sb),
      .i_gc_blk_req_die       (gc_blk_req_die),
      .o_gc_blk_rsp_valid     (gc_blk_rsp_valid),
      .o_gc_blk_rsp           (gc_blk_rsp),
      .i_victim_req_valid     (victim_req_valid),
      .o_victim_req_ready     (victim_req_ready),
      .i_victim_req           (victim_req),
      .o_victim_rsp_valid     (victim_rsp_valid),
      .o_victim_rsp           (victim_rsp),
      .i_sb_cmd_valid         (cmd_valid),
      .o_sb_cmd_ready         (cmd_ready),
      .i_sb_cmd               (cmd),
      .o_sb_cmd_rsp_valid     (cmd_rsp_valid),
      .o_sb_cmd_rsp           (cmd_rsp),
      .o_erase_max            (erase_max),
      .i_seq_head             (seq_t'(cycle)),
      .i_recount_start_valid  (1'b0),
      .o_recount_start_ready  (recount_start_ready),
      .o_recount_wanted       (recount_wanted),
      .o_recount_busy         (recount_busy),
      .o_recount_done         (recount_done),
      .o_mem_rd_req_valid     (rd_req_valid),
      .i_mem_rd_req_ready     (rd_req_ready),
      .o_mem_rd_req           (rd_req),
      .i_mem_rd_rsp_valid     (rd_rsp_valid),
      .i_mem_rd_rsp           (rd_rsp),
      .o_mem_wr_req_valid     (wr_req_valid),
      .i_mem_wr_req_ready     (wr_req_ready),
      .o_mem_wr_req           (wr_req),
      .i_mem_wr_rsp_valid     (wr_rsp_valid),
      .i_mem_wr_rsp           (wr_rsp),
      .i_sbinfo_req_valid     (1'b0),
      .o_sbinfo_req_ready     (sbinfo_req_ready),
      .i_sbinfo_req           ('0),
      .o_sbinfo_rsp_valid     (sbinfo_rsp_valid),
      .o_sbinfo_rsp           (sbinfo_rsp),
      .i_free_push_valid      (free_push_valid),
      .o_free_push_ready      (free_push_ready),
      .i_free_push            (free_push),
      .i_result_valid         (1'b0),
      .o_result_ready         (result_ready),
      .i_result               ('0),
      .i_spare_wr_valid       (format_spare_valid),
      .i_spare_wr_plane       (format_spare_plane),
      .i_spare_wr_index       (format_spare_index),
      .i_spare_wr_used        (1'b1),
      .i_spare_wr_sb          ('0),
      .o_free_count           (free_count),
      .o_init_done            (init_done),
      .i_sb_select            (sb_select),
      .o_sb_valid             (sb_valid),
      .o_sb_erases            (sb_erases),
      .o_sb_state             (sb_state),
      .o_sb_stream            (sb_stream),
      .o_jevent_valid         (jevent_valid),
      .i_jevent_ready         (jevent_ready),
      .o_jevent               (jevent),
      .o_wear_valid           (),
      .o_wear_sb              (),
      .o_wear_erases          (),
      .i_mark_valid           ('0),
      .o_mark_ready           (),
      .i_mark_sb              ('0),
      .o_refresh_valid        (),
      .o_refresh_sb           (),
      .o_log_valid            (),
      .i_log_ready            (1'b1),
      .o_log                  (),
      .i_restore_valid        (1'b0),
      .o_restore_ready        (),
      .i_restore              ('0),
      .i_lost_valid           (lost_valid),
      .o_lost_ready           (lost_ready),
      .i_lost_sb              (lost_sb),
      .i_snap_req_valid       (1'b0),
      .o_snap_req_ready       (),
      .i_snap_req_sb          ('0),
      .o_snap_rsp_valid       (),
      .o_snap_rsp             ()
  );

  // block remap in DRAM; a write becomes visible when its response is sent, so a load that does
  // not wait for it reads the old entry
  logic [15:0] dram[SUPERBLOCKS][NUM_PLANES];
  logic [15:0] model[SUPERBLOCKS][NUM_PLANES];
  mem_rd_req_t rd_q[$];
  longint unsigned rd_due[$];
  mem_wr_req_t wr_q[$];
  bit spare_used[NUM_PLANES][SPARES];
  sched_done_t done_q[$];
  longint unsigned done_due[$];
  log_entry_t log_q[$];
  int spare_erases;
  longint unsigned wr_due[$];
  int remap_writes;
  int remap_events;
  int retire_events;

  function automatic longint unsigned remap_offset(input logic [AXI_ADDR_W-1:0] addr);
    return longint'(addr) - longint'(REGION_BASE) - longint'(REMAP_PAGE) * 4096;
  endfunction

  always @(negedge clk) begin
    job_ready <= chance(60);
    jevent_ready <= chance(70);
    done_valid <= 1'b0;
    done <= '0;
    if (done_q.size() > 0 && done_due[0] <= cycle) begin
      done_valid <= 1'b1;
      done <= done_q[0];
      void'(done_q.pop_front());
      void'(done_due.pop_front());
    end
    rd_req_ready <= chance(70);
    wr_req_ready <= chance(40);
    rd_rsp_valid <= 1'b0;
    wr_rsp_valid <= 1'b0;
    rd_rsp <= '0;
    wr_rsp <= '0;
    if (rd_q.size() > 0 && rd_due[0] <= cycle) begin
      longint unsigned offset;
      int sb;
      int first;
      offset = remap_offset(rd_q[0].addr);
      sb = int'(offset / 1024);
      first = int'(offset % 1024) / 2;
      rd_rsp_valid <= 1'b1;
      rd_rsp.tag   <= rd_q[0].tag;
      rd_rsp.resp  <= AXI_RESP_OKAY;
      for (int e = 0; e < 16; e++) rd_rsp.data[16*e+:16] <= dram[sb][first+e];
      void'(rd_q.pop_front());
      void'(rd_due.pop_front());
    end else if (wr_q.size() > 0 && wr_due[0] <= cycle) begin
      longint unsigned offset;
      int sb;
      int first;
      offset = remap_offset(wr_q[0].addr);
      sb = int'(offset / 1024);
      first = int'(offset % 1024) / 2;
      for (int e = 0; e < 16; e++) begin
        if (wr_q[0].strb[2*e+:2] == 2'b11) dram[sb][first+e] = wr_q[0].data[16*e+:16];
        else if (wr_q[0].strb[2*e+:2] != 2'b00) fail("remap write splits an entry");
      end
      wr_rsp_valid <= 1'b1;
      wr_rsp.tag   <= wr_q[0].tag;
      wr_rsp.resp  <= AXI_RESP_OKAY;
      void'(wr_q.pop_front());
      void'(wr_due.pop_front());
    end
  end

  always @(posedge clk) begin
    if (rst_n && rd_req_valid && rd_req_ready) begin
      longint unsigned offset;
      offset = remap_offset(rd_req.addr);
      if (offset >= SUPERBLOCKS * 1024 || offset % 32 != 0)
        fail($sformatf("remap read at %h outside the remap", rd_req.addr));
      rd_q.push_back(rd_req);
      rd_due.push_back(cycle + 10 + ($urandom % 60));
    end
    if (rst_n && wr_req_valid && wr_req_ready) begin
      longint unsigned offset;
      offset = remap_offset(wr_req.addr);
      if (offset >= SUPERBLOCKS * 1024 || offset % 32 != 0)
        fail($sformatf("remap write at %h outside the remap", wr_req.addr));
      if ($countones(wr_req.strb) != 2) fail("remap write of other than one entry");
      wr_q.push_back(wr_req);
      wr_due.push_back(cycle + 20 + ($urandom % 200));
      remap_writes++;
      if ($test$plusargs("trace"))
        $display("%0d remap write %h strb %h", cycle, wr_req.addr, wr_req.strb);
    end
    if ($test$plusargs("trace") && rst_n && remap_wr_valid && remap_wr_ready)
      $display("%0d errh write sb %0d plane %0d", cycle, remap_wr.sb, remap_wr.plane);
    if ($test$plusargs("trace") && rst_n && log_valid)
      $display("%0d log %h", cycle, log_entry);
    if ($test$plusargs("trace") && rst_n && retire_valid)
      $display("%0d retire %0d", cycle, cmd.sb);
    if ($test$plusargs("trace") && rst_n && cmd_valid && cmd_ready)
      $display("%0d command %0d sb %0d", cycle, cmd.op, cmd.sb);
    if ($test$plusargs("trace") && rst_n && free_push_valid && free_push_ready)
      $display("%0d free push %0d", cycle, free_push);
    if ($test$plusargs("trace") && rst_n && rd_req_valid && rd_req_ready)
      $display("%0d remap read %h", cycle, rd_req.addr);
    if ($test$plusargs("trace") && rst_n && erase_done_valid)
      $display("%0d erase done %h status %0d", cycle, erase_done.ppa, erase_done.status);
    if (rst_n && log_valid && log_entry.code == LOG_SB_LOST) begin
      if (log_entry.source != SRC_ERRH || log_entry.lba != '0 || log_entry.ppa != '0)
        fail($sformatf("lost superblock entry %h", log_entry));
      lost_seen.push_back(int'(log_entry.info));
    end else if (rst_n && log_valid) begin
      if (log_q.size() == 0) fail($sformatf("error handler log entry %h without a failed spare erase", log_entry));
      else begin
        if (log_entry != log_q[0])
          fail($sformatf("log entry %h, expected %h", log_entry, log_q[0]));
        void'(log_q.pop_front());
      end
    end
    if (rst_n && job_valid && job_ready) begin
      int plane;
      int sb;
      int index;
      plane = int'({job.ppa.channel, job.ppa.die, job.ppa.plane});
      sb = int'(job.ctx);
      index = 0;
      if ($test$plusargs("trace"))
        $display("%0d spare erase plane %0d block %0d", cycle, plane, job.ppa.block);
      while (index < SPARES && spare_used[plane][index]) index++;
      if (job.op != NOP_ERASE || job.cls != CLS_ERASE || job.ppa.page != '0 || job.ppa.slot != '0)
        fail("error handler job is not an erase of a block");
      else if (index == SPARES)
        fail($sformatf("spare erase on plane %0d with no spare left", plane));
      else if (int'(job.ppa.block) != 1023 - index)
        fail($sformatf(
             "spare erase of block %0d on plane %0d, expected %0d",
             job.ppa.block,
             plane,
             1023 - index
             ));
      else begin
        bit bad;
        spare_used[plane][index] = 1;
        bad = chance(25);
        spare_erases++;
        done_q.push_back('{status: bad ? 3'(CST_ERASE_FAIL) : 3'(CST_CLEAN), bucket: '0,
                         plane_mask: '0, oob: '0, ppa: job.ppa, ctx: job.ctx});
        done_due.push_back(cycle + 5 + ($urandom % 80));
        if (bad)
          log_q.push_back('{code: LOG_ERASE_FAIL, source: SRC_ERRH, info: 20'(sb), lba: '0,
                          ppa: job.ppa});
        else model[sb][plane] = 16'(job.ppa.block);
      end
    end
    if (rst_n && grown_valid) fail("grown bad mark without a program failure");
    if (rst_n && ((trunc_report_valid && trunc_report_ready) ||
                  (format_report_valid && format_report_ready)))
      report_taken = 1;
    if (rst_n && spare_hold && spare_query_valid) fail("spare query while FORMAT holds the spares");

    // Each remap write answered OKAY is journaled with the entry it wrote. Writes of one
    // superblock and plane never overlap here, so the model holds that entry when the event leaves.
    if (rst_n && jevent_valid && jevent_ready) begin
      int plane;
      int sb;
      plane = int'(jevent.plane);
      sb = int'(jevent.sb);
      if (jevent.rec_type == 4'(JREC_RETIRED) && jevent.plane == '1) begin
        retire_events++;
        if (int'(jevent.block) != sb) fail("superblock retirement event names another block");
      end else if (jevent.rec_type == 4'(JREC_RETIRED)) begin
        remap_events++;
        if (sb >= SUPERBLOCKS || plane >= NUM_PLANES) fail("retired block event out of range");
        else if (jevent.absent ? model[sb][plane] != 16'hFFFF || jevent.block != '0 :
                 model[sb][plane] != 16'(jevent.block))
          fail($sformatf(
               "retired block event sb %0d plane %0d block %0d absent %0d, model entry %h",
               sb,
               plane,
               jevent.block,
               jevent.absent,
               model[sb][plane]
               ));
      end else if (jevent.rec_type == 4'(JREC_GROWN_BAD)) begin
        fail("grown bad event without a program failure");
      end else if (jevent.rec_type != 4'(JREC_ERASE) && jevent.rec_type != 4'(JREC_PARKED)) begin
        fail($sformatf("journal event of type %0d", jevent.rec_type));
      end
    end
  end

  // one-cycle handshakes from the sequential flow
  task automatic handshake_alloc(output sb_t sb);
    alloc_req_valid <= 1'b1;
    alloc_req <= STREAM_RELOC;
    do @(posedge clk); while (!alloc_req_ready);
    alloc_req_valid <= 1'b0;
    alloc_rsp_ready <= 1'b1;
    do @(posedge clk); while (!alloc_rsp_valid);
    sb = alloc_rsp;
    alloc_rsp_ready <= 1'b0;
  endtask

  task automatic send_event(input bit close, input sb_t sb);
    event_valid <= 1'b1;
    event_close <= close;
    event_sb <= sb;
    do @(posedge clk); while (!event_ready);
    event_valid <= 1'b0;
  endtask

  task automatic send_cmd(input sb_cmd_e op, input sb_t sb);
    cmd_valid <= 1'b1;
    cmd <= '{op: op, sb: sb};
    do @(posedge clk); while (!cmd_ready);
    cmd_valid <= 1'b0;
    do @(posedge clk); while (!cmd_rsp_valid);
  endtask

  task automatic check_lists(input sb_t sb, input string when);
    for (int d = 0; d < CHANNELS * DIES; d++) begin
      die_id_t die;
      logic [PLANES_PER_DIE-1:0] want;
      die = {4'(d % CHANNELS), 3'(d / CHANNELS)};
      for (int p = 0; p < PLANES_PER_DIE; p++)
      want[p] = model[sb][PLANES_PER_DIE*int'(die)+p][15:10] == '0;
      blk_req_valid <= 1'b1;
      blk_req_sb <= sb;
      blk_req_die <= die;
      do @(posedge clk); while (!blk_req_ready);
      blk_req_valid <= 1'b0;
      do @(posedge clk); while (!blk_rsp_valid);
      for (int p = 0; p < PLANES_PER_DIE; p++)
      if (want[p] && blk_rsp.block[p] != model[sb][PLANES_PER_DIE*int'(die)+p][9:0])
        fail($sformatf(
             "%s: superblock %0d die %0d plane %0d block %0d, expected %0d",
             when,
             sb,
             d,
             p,
             blk_rsp.block[p],
             model[sb][PLANES_PER_DIE*int'(die)+p][9:0]
             ));
      if (blk_rsp.plane_mask != want)
        fail($sformatf(
             "%s: superblock %0d die %0d planes %b, expected %b",
             when,
             sb,
             d,
             blk_rsp.plane_mask,
             want
             ));
    end
  endtask

  int pool[$];
  int failed_blocks;
  int retired;
  int retired_by_report;
  int lost_sbs;

  // one victim: erase completions for every present block, some of them failed, and always the one
  // on fail_plane when that plane is present
  task automatic erase_victim(input sb_t sb, input int fail_plane, input bit fail_all = 0);
    sched_done_t done_drive;
    bit any_failed;
    bit any_good;
    int order[$];
    victim_req_valid <= 1'b1;
    victim_req <= '{kind: 2'(VR_NAMED), sb: sb};
    do @(posedge clk); while (!victim_req_ready);
    victim_req_valid <= 1'b0;
    do @(posedge clk); while (!victim_rsp_valid);
    if (!victim_rsp.found) fail($sformatf("claim of closed superblock %0d failed", sb));
    // the collector's lists keep grown bad planes, whose blocks still hold data to check
    for (int d = 0; d < CHANNELS * DIES; d++) begin
      die_id_t die;
      logic [PLANES_PER_DIE-1:0] want;
      die = {4'(d % CHANNELS), 3'(d / CHANNELS)};
      for (int p = 0; p < PLANES_PER_DIE; p++)
      want[p] = model[sb][PLANES_PER_DIE*int'(die)+p][15:10] == '0 ||
            model[sb][PLANES_PER_DIE*int'(die)+p][15:10] == 6'b100000;
      gc_blk_req_valid <= 1'b1;
      gc_blk_req_sb <= sb;
      gc_blk_req_die <= die;
      do @(posedge clk); while (!gc_blk_req_ready);
      gc_blk_req_valid <= 1'b0;
      do @(posedge clk); while (!gc_blk_rsp_valid);
      if (gc_blk_rsp.plane_mask != want)
        fail($sformatf(
             "claim: superblock %0d die %0d collector planes %b, expected %b",
             sb,
             d,
             gc_blk_rsp.plane_mask,
             want
             ));
    end
    send_cmd(SBC_ERASING, sb);
    for (int p = 0; p < NUM_PLANES; p++)
      if ((p / PLANES_PER_DIE) % 8 < DIES && p / (PLANES_PER_DIE * 8) < CHANNELS &&
          (model[sb][p][15:10] == '0 || model[sb][p][15:10] == 6'b100000))
        order.push_back(p);
    order.shuffle();
    any_failed = 0;
    any_good = 0;
    foreach (order[k]) begin
      int p;
      bit bad;
      p   = order[k];
      bad = chance(12) || p == fail_plane || fail_all;
      repeat ($urandom % 3) @(posedge clk);
      done_drive = '0;
      done_drive.status = bad ? 3'(CST_ERASE_FAIL) : 3'(CST_CLEAN);
      done_drive.ppa = '{
          channel: 4'(p / (PLANES_PER_DIE * 8)),
          die: 3'((p / PLANES_PER_DIE) % 8),
          plane: 2'(p % PLANES_PER_DIE),
          block: model[sb][p][9:0],
          page: '0,
          slot: '0
      };
      done_drive.ctx = {2'd3, 1'b0, 21'(sb), 8'd0};
      @(negedge clk);
      erase_done_valid = 1'b1;
      erase_done = done_drive;
      @(negedge clk);
      erase_done_valid = 1'b0;
      if (bad) begin
        if ($test$plusargs("trace")) $display("%0d model fail sb %0d plane %0d", cycle, sb, p);
        model[sb][p] = 16'hFFFF;
        any_failed   = 1;
        failed_blocks++;
      end else begin
        any_good = 1;
      end
    end
    repeat (2) @(posedge clk);
    if (any_failed) begin
      send_cmd(SBC_RETIRE, sb);
      retired++;
      @(posedge clk);
      while (errh_busy) @(posedge clk);
      settle_retired(sb, any_good);
    end else begin
      send_cmd(SBC_ERASED, sb);
      pool.push_back(int'(sb));
    end
  endtask

  // Once its repairs are done, a retired superblock with a plane left goes back to the pool, and
  // one with none stays out with a single log entry.
  int lost_seen[$];

  task automatic settle_retired(input sb_t sb, input bit any_good);
    int kept;
    kept = int'(any_good);
    for (int p = 0; p < NUM_PLANES; p++)
      if ((p / PLANES_PER_DIE) % 8 < DIES && p / (PLANES_PER_DIE * 8) < CHANNELS)
        kept += model[sb][p][15:10] == '0;
    repeat (4) @(posedge clk);
    if (kept != 0) begin
      pool.push_back(int'(sb));
      foreach (lost_seen[k])
      if (lost_seen[k] == int'(sb)) fail($sformatf("superblock %0d with a block logged lost", sb));
    end else begin
      lost_sbs++;
      if (lost_seen.size() != 1 || lost_seen[0] != int'(sb))
        fail($sformatf("superblock %0d left with no block, lost entries %p", sb, lost_seen));
      sb_select = sb;
      repeat (16) @(posedge clk);
      if (sb_state != 3'(SBS_RESERVED))
        fail($sformatf("superblock %0d left with no block reads state %0d, expected retired", sb,
                       sb_state));
    end
    lost_seen.delete();
  endtask

  function automatic bit spares_gone(input sb_t sb);
    for (int p = 0; p < NUM_PLANES; p++)
      if ((p / PLANES_PER_DIE) % 8 < DIES && p / (PLANES_PER_DIE * 8) < CHANNELS &&
          model[sb][p][15:10] == '0)
        for (int i = 0; i < SPARES; i++) if (!spare_used[p][i]) return 0;
    return 1;
  endfunction

  // Erase failures of FORMAT or truncation on their report channel: each failed plane, then the
  // retirement, after which the error handler alone returns the superblock to the pool.
  // A report stays valid until the monitor has seen it taken, so it is taken exactly once.
  bit report_taken;

  task automatic send_report(input bit trunc, input erase_report_t r);
    @(negedge clk);
    report_taken = 0;
    if (trunc) begin
      trunc_report_valid = 1'b1;
      trunc_report = r;
    end else begin
      format_report_valid = 1'b1;
      format_report = r;
    end
    while (!report_taken) @(negedge clk);
    trunc_report_valid  = 1'b0;
    format_report_valid = 1'b0;
  endtask

  task automatic report_failures(input bit trunc, input sb_t sb, input bit fail_all = 0);
    int order[$];
    int count;
    int spare_erases_before;
    spare_erases_before = spare_erases;
    for (int p = 0; p < NUM_PLANES; p++)
      if ((p / PLANES_PER_DIE) % 8 < DIES && p / (PLANES_PER_DIE * 8) < CHANNELS &&
          model[sb][p][15:10] == '0)
        order.push_back(p);
    order.shuffle();
    count = fail_all ? order.size() : 1 + $urandom % 3;
    // FORMAT's spare table writes may still be on their way while its first reports arrive
    if (!trunc) spare_hold = 1'b1;
    for (int k = 0; k < count && k < order.size(); k++) begin
      send_report(trunc, '{retire: 1'b0, sb: sb, plane: 9'(order[k]), erased: 1'b0});
      model[sb][order[k]] = 16'hFFFF;
      failed_blocks++;
    end
    send_report(trunc, '{retire: 1'b1, sb: sb, plane: '0, erased: count < order.size()});
    retired++;
    retired_by_report++;
    repeat (50) @(posedge clk);
    if (!trunc && spare_erases_before != spare_erases)
      fail("spare erase while FORMAT holds the spares");
    @(negedge clk);
    spare_hold = 1'b0;
    @(posedge clk);
    while (errh_busy) @(posedge clk);
    settle_retired(sb, count < order.size());
  endtask

  initial begin
    sb_t sb;
    int  present;
    int  held[$];
    sb_select = '0;
    alloc_req_valid = 0;
    alloc_rsp_ready = 0;
    event_valid = 0;
    blk_req_valid = 0;
    victim_req_valid = 0;
    gc_blk_req_valid = 0;
    cmd_valid = 0;
    erase_done_valid = 0;
    erase_done = '0;
    format_push_valid = 0;
    format_spare_valid = 0;
    format_report_valid = 0;
    trunc_report_valid = 0;
    spare_hold = 0;
    remap_events = 0;
    retire_events = 0;
    spare_erases = 0;
    remap_writes = 0;
    failed_blocks = 0;
    retired = 0;
    retired_by_report = 0;
    lost_sbs = 0;
    for (int s = 0; s < SUPERBLOCKS; s++) begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        dram[s][p] = chance(5) ? 16'hFFFF : chance(5) ? 16'h8000 | 16'(s) : 16'(s);
        if (p == 0) dram[s][p] = 16'(s);
        model[s][p] = dram[s][p];
      end
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);

    // FORMAT's reverse spare table writes, each slot once and the first two back to back on one
    // plane, since a later write of the same slot would repair a row lost in between
    for (int k = 0; k < 6; k++) begin
      int plane;
      int index;
      plane = (k == 1) ? 0 : PLANES_PER_DIE * ((k % CHANNELS) * 8 + (k / CHANNELS) % DIES) + k % 4;
      if (k == 4) plane = 1;
      index = (k == 1) ? 1 : 0;
      format_spare_valid <= 1'b1;
      format_spare_plane <= 9'(plane);
      format_spare_index <= 5'(index);
      spare_used[plane][index] = 1;
      @(posedge clk);
    end
    format_spare_valid <= 1'b0;

    // FORMAT's failed superblocks, retired to the error handler, then its pushes
    report_failures(1'b0, sb_t'(2));
    report_failures(1'b0, sb_t'(5));
    for (int s = 1; s < SUPERBLOCKS; s++) begin
      if (s == 2 || s == 5) continue;
      format_push_valid <= 1'b1;
      format_push <= sb_t'(s);
      do @(posedge clk); while (!free_push_ready);
      pool.push_back(s);
    end
    format_push_valid <= 1'b0;

    // allocate, close, claim and erase with failures, and see each returning superblock without
    // its failed blocks
    for (int r = 0; r < ROUNDS && pool.size() != 0; r++) begin
      // in the second half one superblock cycles alone, so its next load follows its remap writes
      // at once
      if (r == ROUNDS / 2) begin
        while (pool.size() > 1) begin
          handshake_alloc(sb);
          if (int'(sb) != pool[0])
            fail($sformatf("allocation gave superblock %0d, expected %0d", sb, pool[0]));
          void'(pool.pop_front());
          send_event(1'b0, sb);
          held.push_back(int'(sb));
        end
      end
      handshake_alloc(sb);
      if (pool.size() == 0 || int'(sb) != pool[0])
        fail($sformatf(
             "allocation gave superblock %0d, expected %0d", sb, pool.size() > 0 ? pool[0] : -1));
      void'(pool.pop_front());
      send_event(1'b0, sb);
      check_lists(sb, "after allocation");
      send_event(1'b1, sb);
      // every third round the superblock is truncated as a metadata superblock would be, once
      // the retirements before it have reached the pool, whose order the model keeps
      if (r % 3 == 2) begin
        while (errh_busy) @(posedge clk);
        if (chance(60)) report_failures(1'b1, sb);
        else begin
          format_push_valid <= 1'b1;
          format_push <= sb;
          do @(posedge clk); while (!free_push_ready);
          format_push_valid <= 1'b0;
          pool.push_back(int'(sb));
        end
      end else begin
        // The first victim fails on plane 0, whose spare row FORMAT wrote in two back-to-back
        // cycles, so its spare query needs both writes.
        erase_victim(sb, r == 0 ? 0 : -1);
      end
    end

    // The lone superblock fails every erase until no plane has a spare left. It must then stay
    // out of the pool with one log entry, and no later allocation may give it.
    for (int r = 0; r < 4 * SPARES + 4 && pool.size() != 0; r++) begin
      handshake_alloc(sb);
      if (pool.size() == 0 || int'(sb) != pool[0])
        fail($sformatf(
             "allocation gave superblock %0d, expected %0d", sb, pool.size() > 0 ? pool[0] : -1));
      void'(pool.pop_front());
      send_event(1'b0, sb);
      send_event(1'b1, sb);
      erase_victim(sb, -1, 1'b1);
    end
    if (pool.size() != 0) fail("the superblock failing every erase never ran out of spares");
    repeat (200) @(posedge clk);
    if (free_count != '0) fail($sformatf("free count %0d after the last superblock was lost", free_count));

    // With the spares gone, truncation and then FORMAT see every erase of a superblock fail. Each
    // superblock must read retired, as the collector's does.
    begin
      int bare[$];
      int lost_before;
      foreach (held[k]) if (spares_gone(sb_t'(held[k]))) bare.push_back(held[k]);
      lost_before = lost_sbs;
      if (bare.size() < 2) fail($sformatf("%0d held superblocks without spares, two needed", bare.size()));
      else begin
        report_failures(1'b1, sb_t'(bare[0]), 1'b1);
        report_failures(1'b0, sb_t'(bare[1]), 1'b1);
        if (lost_sbs != lost_before + 2)
          fail($sformatf("%0d of the two superblocks failing every erase lost", lost_sbs - lost_before));
      end
    end

    // every failed block is absent in DRAM, and nothing else changed
    repeat (3000) @(posedge clk);
    present = 0;
    for (int s = 0; s < SUPERBLOCKS; s++) begin
      for (int p = 0; p < PLANES_USED; p++) begin
        if (dram[s][p] != model[s][p])
          fail($sformatf(
               "remap entry of superblock %0d plane %0d is %h, expected %h",
               s,
               p,
               dram[s][p],
               model[s][p]
               ));
        present += model[s][p][15:10] == '0;
      end
    end
    if (remap_writes != failed_blocks)
      fail($sformatf("%0d remap writes for %0d failed blocks", remap_writes, failed_blocks));
    if (remap_events != remap_writes)
      fail($sformatf("%0d retired block events for %0d remap writes", remap_events, remap_writes));
    if (retire_events != retired - retired_by_report)
      fail($sformatf(
           "%0d superblock retirement events for %0d retirements",
           retire_events,
           retired - retired_by_report
           ));
    if (log_q.size() != 0) fail($sformatf("%0d spare erase failures not logged", log_q.size()));
    if (spare_erases == 0) fail("no spare erased");
    if (int'(free_count) != pool.size())
      fail($sformatf("free count %0d, expected %0d", free_count, pool.size()));
    if (failed_blocks == 0 || retired == 0) fail("no erase failure injected");
    $display(
        "errh_tb: %0d rounds, %0d failed blocks, %0d spare erases, %0d retired superblocks, %0d lost, %0d blocks present",
        ROUNDS, failed_blocks, spare_erases, retired, lost_sbs, present);
    if (errors == 0) $display("errh_tb: PASS");
    else $fatal(1, "errh_tb: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
