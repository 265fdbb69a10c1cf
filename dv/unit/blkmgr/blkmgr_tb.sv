// Block manager with its selection trees, against a model of the block remap in DRAM and of the
// superblock table, valid counts and victim choice written from the architecture specification.
module blkmgr_tb;
  import mft_pkg::*;

  localparam int CHANNELS = 2;
  localparam int DIES = 5;
  localparam int PAGES = 9;
  localparam int SUPERBLOCKS = 24;
  localparam int NLBA = 400;
  localparam int SPARE_SLOTS = 32;
  localparam int CFG_SPARES = 8;
  localparam int RESERVE = 2;
  localparam logic [AXI_ADDR_W-1:0] REGION_BASE = 40'h20_0000_0000;
  localparam int REMAP_PAGE = 300;
  localparam int WATCHDOG = 400_000;
  localparam int QUIET = NUM_SUPERBLOCKS + 64;
  localparam int WINDOW = 64;

  logic clk;
  logic rst_n = 1'b0;
  longint unsigned cycle;
  int errors = 0;
  int unsigned seed;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("free %0d push %0d/%0d req %0d pool valid %0d", free_count, free_push_valid,
               free_push_ready, alloc_req, u_dut.u_table.free_out_valid);
      $display("alloc %0d load %0d slots %b leaf %0d upd_ready %0d event %0d/%0d alloc_req %0d/%0d",
               u_dut.u_table.alloc_state_r, u_dut.u_lists.load_state_r, u_dut.u_lists.slot_used_r,
               u_dut.u_table.leaf_count, u_dut.upd_ready, event_valid, event_ready,
               alloc_req_valid, alloc_req_ready);
      $fatal(1, "watchdog: test did not finish");
    end
  end

  // journal events, taken with back-pressure from a generator of their own, so the random
  // sequence of the other stimulus stays as it was
  logic [15:0] jevent_lfsr;

  always @(posedge clk) begin
    if (jevent_lfsr == '0) jevent_lfsr <= 16'hACE1;
    else jevent_lfsr <= {jevent_lfsr[14:0], jevent_lfsr[15] ^ jevent_lfsr[13] ^ jevent_lfsr[12] ^
        jevent_lfsr[10]};
    jevent_ready <= jevent_lfsr[3:0] < 4'd10;
    if (!rst_n) begin
      jevent_want.delete();
    end else if (jevent_valid && jevent_ready) begin
      jevents_seen++;
      if (jevent.rec_type == 4'(JREC_GROWN_BAD) ||
          (jevent.rec_type == 4'(JREC_RETIRED) && jevent.plane != '1)) begin
        if (remap_jevent_want.size() == 0) fail("block event without a remap write");
        else if (jevent != remap_jevent_want.pop_front())
          fail($sformatf(
               "block event type %0d sb %0d plane %0d block %0d absent %0d differs from the model",
               jevent.rec_type,
               jevent.sb,
               jevent.plane,
               jevent.block,
               jevent.absent
               ));
      end else if (jevent_want.size() == 0) fail("journal event without a state change");
      else if (jevent != jevent_want.pop_front())
        fail($sformatf("journal event type %0d sb %0d erases %0d differs from the model",
                       jevent.rec_type, jevent.sb, jevent.erases));
    end
  end

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic logic [511:0] noise();
    logic [511:0] v;
    for (int k = 0; k < 16; k++) v[32*k+:32] = $urandom;
    return v;
  endfunction

  // configuration
  mft_cfg_t cfg;

  initial begin
    cfg = '0;
    cfg.channels = 5'(CHANNELS);
    cfg.dies = 4'(DIES);
    cfg.superblocks = 11'(SUPERBLOCKS);
    cfg.spares = 10'(CFG_SPARES);
    cfg.pages = 11'(PAGES);
    cfg.max_lba = 32'(NLBA);
    cfg.region_base = REGION_BASE;
    cfg.remap_page = 32'(REMAP_PAGE);
    cfg.reserve = 11'(RESERVE);
    cfg.gc_policy = 1'b0;
  end

  // dut signals
  logic remap_wr_valid;
  logic remap_wr_ready;
  remap_wr_t remap_wr;
  logic wr_req_valid;
  logic wr_req_ready;
  mem_wr_req_t wr_req;
  logic wr_rsp_valid;
  mem_wr_rsp_t wr_rsp;
  logic wr_rsp_error;
  longint unsigned wr_rsp_due;
  int remap_writes_done;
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
  stream_e event_stream;
  seq_t event_stamp;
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
  logic jevent_valid;
  logic jevent_ready;
  jevent_t jevent;
  jevent_t jevent_want[$];
  int jevents_seen;
  jevent_t remap_jevent_want[$];
  logic [ERASES_W-1:0] erase_max;
  logic wear_valid;
  sb_t wear_sb;
  logic [ERASES_W-1:0] wear_erases;
  logic mark_valid;
  logic mark_ready;
  sb_t mark_sb;
  logic refresh_valid;
  sb_t refresh_sb;
  logic log_valid;
  log_entry_t log_entry;
  int refresh_seen[$];
  seq_t seq_head;
  logic recount_start_valid;
  logic recount_start_ready;
  logic recount_wanted;
  logic recount_busy;
  logic recount_done;
  logic rd_req_valid;
  logic rd_req_ready;
  mem_rd_req_t rd_req;
  logic rd_rsp_valid;
  mem_rd_rsp_t rd_rsp;
  logic sbinfo_req_valid;
  logic sbinfo_req_ready;
  ppa_t sbinfo_req;
  logic sbinfo_rsp_valid;
  sb_info_t sbinfo_rsp;
  logic free_push_valid;
  logic free_push_ready;
  sb_t free_push;
  logic restore_valid;
  logic restore_ready;
  sb_restore_t restore;
  logic result_valid;
  logic result_ready;
  xlate_result_t result;
  logic spare_wr_valid;
  logic [DIE_ID_W+PLANE_W-1:0] spare_wr_plane;
  logic [$clog2(SPARE_SLOTS)-1:0] spare_wr_index;
  logic spare_wr_used;
  sb_t spare_wr_sb;
  logic [SB_W:0] free_count;
  logic init_done;
  sb_t sb_select;
  logic [16:0] sb_valid;
  logic [19:0] sb_erases;
  logic [2:0] sb_state;
  logic [1:0] sb_stream;
  logic snap_req_valid;
  logic snap_req_ready;
  sb_t snap_req_sb;
  logic snap_rsp_valid;
  sb_snapshot_t snap_rsp;

  mft_blkmgr #(
      .SPARE_SLOTS(SPARE_SLOTS)
  ) u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_cfg                (cfg),
      .i_sb_alloc_req_valid (alloc_req_valid),
      .o_sb_alloc_req_ready (alloc_req_ready),
      .i_sb_alloc_req       (alloc_req),
      .i_sb_alloc_replace   (1'b0),
      .o_sb_alloc_rsp_valid (alloc_rsp_valid),
      .i_sb_alloc_rsp_ready (alloc_rsp_ready),
      .o_sb_alloc_rsp       (alloc_rsp),
      .i_sb_event_valid     (event_valid),
      .o_sb_event_ready     (event_ready),
      .i_sb_event_close     (event_close),
      .i_sb_event_sb        (event_sb),
      .i_sb_event_stream    (event_stream),
      .i_sb_event_stamp     (event_stamp),
      .i_blk_req_valid      (blk_req_valid),
      .o_blk_req_ready      (blk_req_ready),
      .i_blk_req_sb         (blk_req_sb),
      .i_blk_req_die        (blk_req_die),
      .o_blk_rsp_valid      (blk_rsp_valid),
      .o_blk_rsp            (blk_rsp),
      .i_grown_valid        (1'b0),
      .o_grown_ready        (),
      .i_grown              ('0),
      .i_remap_wr_valid     (remap_wr_valid),
      .o_remap_wr_ready     (remap_wr_ready),
      .i_remap_wr           (remap_wr),
      .i_spare_claim_valid  (1'b0),
      .o_spare_claim_ready  (),
      .i_spare_claim_plane  ('0),
      .i_spare_claim_index  ('0),
      .i_spare_claim_sb     ('0),
      .i_spare_query_valid  (1'b0),
      .o_spare_query_ready  (),
      .i_spare_query_plane  ('0),
      .o_spare_query_rsp_valid(),
      .o_spare_query_rsp_found(),
      .o_spare_query_rsp_index(),
      .i_gc_blk_req_valid   (gc_blk_req_valid),
      .o_gc_blk_req_ready   (gc_blk_req_ready),
      .i_gc_blk_req_sb      (gc_blk_req_sb),
      .i_gc_blk_req_die     (gc_blk_req_die),
      .o_gc_blk_rsp_valid   (gc_blk_rsp_valid),
      .o_gc_blk_rsp         (gc_blk_rsp),
      .i_victim_req_valid   (victim_req_valid),
      .o_victim_req_ready   (victim_req_ready),
      .i_victim_req         (victim_req),
      .o_victim_rsp_valid   (victim_rsp_valid),
      .o_victim_rsp         (victim_rsp),
      .i_sb_cmd_valid       (cmd_valid),
      .o_sb_cmd_ready       (cmd_ready),
      .i_sb_cmd             (cmd),
      .o_sb_cmd_rsp_valid   (cmd_rsp_valid),
      .o_sb_cmd_rsp         (cmd_rsp),
      .o_jevent_valid       (jevent_valid),
      .i_jevent_ready       (jevent_ready),
      .o_jevent             (jevent),
      .o_erase_max          (erase_max),
      .i_seq_head           (seq_head),
      .o_wear_valid         (wear_valid),
      .o_wear_sb            (wear_sb),
      .o_wear_erases        (wear_erases),
      .i_mark_valid         (mark_valid),
      .o_mark_ready         (mark_ready),
      .i_mark_sb            (mark_sb),
      .o_refresh_valid      (refresh_valid),
      .o_refresh_sb         (refresh_sb),
      .o_log_valid          (log_valid),
      .i_log_ready          (1'b1),
      .o_log                (log_entry),
      .i_recount_start_valid(recount_start_valid),
      .o_recount_start_ready(recount_start_ready),
      .o_recount_wanted     (recount_wanted),
      .o_recount_busy       (recount_busy),
      .o_recount_done       (recount_done),
      .o_mem_rd_req_valid   (rd_req_valid),
      .i_mem_rd_req_ready   (rd_req_ready),
      .o_mem_rd_req         (rd_req),
      .i_mem_rd_rsp_valid   (rd_rsp_valid),
      .i_mem_rd_rsp         (rd_rsp),
      .o_mem_wr_req_valid   (wr_req_valid),
      .i_mem_wr_req_ready   (wr_req_ready),
      .o_mem_wr_req         (wr_req),
      .i_mem_wr_rsp_valid   (wr_rsp_valid),
      .i_mem_wr_rsp         (wr_rsp),
      .i_sbinfo_req_valid   (sbinfo_req_valid),
      .o_sbinfo_req_ready   (sbinfo_req_ready),
      .i_sbinfo_req         (sbinfo_req),
      .o_sbinfo_rsp_valid   (sbinfo_rsp_valid),
      .o_sbinfo_rsp         (sbinfo_rsp),
      .i_free_push_valid    (free_push_valid),
      .o_free_push_ready    (free_push_ready),
      .i_free_push          (free_push),
      .i_restore_valid      (restore_valid),
      .o_restore_ready      (restore_ready),
      .i_restore            (restore),
      .i_lost_valid         (1'b0),
      .o_lost_ready         (),
      .i_lost_sb            ('0),
      .i_result_valid       (result_valid),
      .o_result_ready       (result_ready),
      .i_result             (result),
      .i_spare_wr_valid     (spare_wr_valid),
      .i_spare_wr_plane     (spare_wr_plane),
      .i_spare_wr_index     (spare_wr_index),
      .i_spare_wr_used      (spare_wr_used),
      .i_spare_wr_sb        (spare_wr_sb),
      .o_free_count         (free_count),
      .o_init_done          (init_done),
      .i_sb_select          (sb_select),
      .o_sb_valid           (sb_valid),
      .o_sb_erases          (sb_erases),
      .o_sb_state           (sb_state),
      .o_sb_stream          (sb_stream),
      .i_snap_req_valid     (snap_req_valid),
      .o_snap_req_ready     (snap_req_ready),
      .i_snap_req_sb        (snap_req_sb),
      .o_snap_rsp_valid     (snap_rsp_valid),
      .o_snap_rsp           (snap_rsp)
  );

  // block remap model: per superblock and plane a good block, a spare, an absent plane, or an
  // entry above the block range, which the block manager treats as absent
  logic [15:0] remap[SUPERBLOCKS][NUM_PLANES];
  bit slverr_beat[SUPERBLOCKS][32];
  int spare_owner[int];

  function automatic bit die_in_use(input int die_id);
    return (die_id >> DIE_W) < CHANNELS && (die_id % (1 << DIE_W)) < DIES;
  endfunction

  function automatic bit plane_present(input int sb, input int p);
    return die_in_use(p / PLANES_PER_DIE) && remap[sb][p][15:10] == '0 && !slverr_beat[sb][p/16];
  endfunction

  function automatic int model_capacity(input int sb);
    int planes;
    planes = 0;
    for (int p = 0; p < NUM_PLANES; p++) if (plane_present(sb, p)) planes++;
    return planes * (PAGES - 3) * SLOTS_PER_PAGE;
  endfunction

  function automatic die_blocks_t model_list(input int sb, input int die_id);
    die_blocks_t l;
    l = '0;
    for (int q = 0; q < PLANES_PER_DIE; q++) begin
      int p;
      p = die_id * PLANES_PER_DIE + q;
      l.plane_mask[q] = plane_present(sb, p);
      l.block[q] = plane_present(sb, p) ? remap[sb][p][9:0] : '0;
    end
    return l;
  endfunction

  task automatic build_remap();
    int next_spare[int];
    for (int sb = 0; sb < SUPERBLOCKS; sb++) begin
      for (int b = 0; b < 32; b++) slverr_beat[sb][b] = 0;
      for (int p = 0; p < NUM_PLANES; p++) begin
        int r;
        r = $urandom % 100;
        if (!die_in_use(p / PLANES_PER_DIE)) remap[sb][p] = 16'($urandom);
        else if (sb == 0 || r < 70) remap[sb][p] = 16'(sb);
        else if (r < 85) begin
          int k;
          if (!next_spare.exists(p)) next_spare[p] = 0;
          k = next_spare[p];
          if (k < CFG_SPARES) begin
            remap[sb][p] = 16'(BLOCKS_PER_PLANE - 1 - k);
            spare_owner[p*SPARE_SLOTS+k] = sb;
            next_spare[p] = k + 1;
          end else begin
            remap[sb][p] = 16'hFFFF;
          end
        end else if (r < 95) remap[sb][p] = 16'hFFFF;
        else remap[sb][p] = 16'h0400 | 16'($urandom % 1024);
      end
    end
    // two beats of one superblock come back with an error, so their planes are absent
    slverr_beat[5][0] = 1;
    slverr_beat[5][3] = 1;
  endtask

  // dram model of the remap reads, with random ready and latency
  mem_rd_req_t rd_q[$];
  longint unsigned rd_due[$];
  int rd_count;
  int log_due[logic [31:0]];
  int logs_seen;

  always @(negedge clk) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      rd_rsp <= noise();
      rd_q.delete();
      rd_due.delete();
    end else begin
      rd_req_ready <= chance(60);
      rd_rsp_valid <= 1'b0;
      rd_rsp <= noise();
      for (int i = 0; i < rd_q.size(); i++) begin
        if (rd_due[i] <= cycle) begin
          longint unsigned offset;
          int sb;
          int beat;
          offset = longint'(rd_q[i].addr) - longint'(REGION_BASE) - 64'(4096 * REMAP_PAGE);
          sb = int'(offset >> 10);
          beat = int'((offset >> 5) % 32);
          rd_rsp_valid <= 1'b1;
          rd_rsp.tag   <= rd_q[i].tag;
          rd_rsp.resp  <= slverr_beat[sb][beat] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          if (slverr_beat[sb][beat]) begin
            if (!log_due.exists(rd_q[i].addr[31:0])) log_due[rd_q[i].addr[31:0]] = 0;
            log_due[rd_q[i].addr[31:0]]++;
          end
          for (int e = 0; e < 16; e++) rd_rsp.data[16*e+:16] <= remap[sb][16*beat+e];
          rd_q.delete(i);
          rd_due.delete(i);
          break;
        end
      end
    end
    #1;
    if (rst_n && rd_req_valid && rd_req_ready) begin
      longint unsigned offset;
      offset = longint'(rd_req.addr) - longint'(REGION_BASE) - 64'(4096 * REMAP_PAGE);
      if (rd_req.addr[4:0] != '0 || offset >= 64'(2 * 512 * SUPERBLOCKS))
        fail($sformatf("remap read at %h outside the remap", rd_req.addr));
      else if (!die_in_use(
              4 * int'((offset >> 5) % 32)
          ) && !die_in_use(
              4 * int'((offset >> 5) % 32) + 3
          ))
        fail($sformatf("remap read of a beat with no die in use at %h", rd_req.addr));
      rd_q.push_back(rd_req);
      rd_due.push_back(cycle + 2 + ($urandom % 60));
      rd_count++;
    end
  end

  // every failed remap beat is logged with its address
  always @(posedge clk) begin
    if (rst_n && log_valid) begin
      logs_seen++;
      if (log_entry.code != LOG_AXI_ERROR || log_entry.source != SRC_BLKMGR)
        fail($sformatf("log entry code %h source %0d", log_entry.code, log_entry.source));
      else if (!log_due.exists(log_entry.ppa) || log_due[log_entry.ppa] == 0)
        fail($sformatf("log entry for %h, which returned no error", log_entry.ppa));
      else log_due[log_entry.ppa]--;
    end
  end

  // block list responses, in request order within four cycles of the request
  typedef struct {
    int sb;
    int die;
    longint unsigned taken;
  } list_req_t;

  list_req_t blk_exp[$];
  list_req_t gc_exp[$];
  int lists_checked;

  always @(negedge clk) begin
    #1;
    if (rst_n) begin
      if (blk_req_valid && blk_req_ready)
        blk_exp.push_back('{sb: int'(blk_req_sb), die: int'(blk_req_die), taken: cycle});
      if (gc_blk_req_valid && gc_blk_req_ready)
        gc_exp.push_back('{sb: int'(gc_blk_req_sb), die: int'(gc_blk_req_die), taken: cycle});
      if (blk_rsp_valid) check_list(blk_exp, blk_rsp, "placement");
      if (gc_blk_rsp_valid) check_list(gc_exp, gc_blk_rsp, "collector");
      foreach (blk_exp[i]) if (cycle - blk_exp[i].taken > 4) fail("placement list late");
      foreach (gc_exp[i]) if (cycle - gc_exp[i].taken > 4) fail("collector list late");
    end
  end

  task automatic check_list(ref list_req_t q[$], input die_blocks_t got, input string port);
    die_blocks_t want;
    if (q.size() == 0) begin
      fail({port, " list without a request"});
      return;
    end
    want = model_list(q[0].sb, q[0].die);
    if (got.plane_mask != want.plane_mask)
      fail($sformatf(
           "%s list of superblock %0d die %0d mask %b, expected %b",
           port,
           q[0].sb,
           q[0].die,
           got.plane_mask,
           want.plane_mask
           ));
    for (int p = 0; p < PLANES_PER_DIE; p++) begin
      if (want.plane_mask[p] && got.block[p] != want.block[p])
        fail($sformatf(
             "%s list of superblock %0d die %0d plane %0d block %0d, expected %0d",
             port,
             q[0].sb,
             q[0].die,
             p,
             got.block[p],
             want.block[p]
             ));
    end
    lists_checked++;
    void'(q.pop_front());
  endtask

  // superblock model
  int m_state[SUPERBLOCKS];
  int m_stream[SUPERBLOCKS];
  int m_erases[SUPERBLOCKS];
  seq_t m_stamp[SUPERBLOCKS];
  seq_t m_open_stamp[SUPERBLOCKS];
  int m_capacity[SUPERBLOCKS];
  int m_live[SUPERBLOCKS];
  int m_pool[$];
  entry_t m_map[NLBA];
  bit spare_written[int];

  function automatic bit is_member(input int sb);
    return (m_state[sb] == SBS_CLOSED || m_state[sb] == SBS_CLOSED_NO_SUM) &&
        m_stream[sb] != STREAM_META && sb != 0;
  endfunction

  // superblock of a mapping entry, from the remap and the reverse spare entries written
  function automatic int entry_sb(input entry_t e);
    ppa_t p;
    int   plane;
    int   idx;
    p = ppa_t'(e);
    if (p.page == PAGE_MARKER) return -1;
    if (int'(p.block) < SUPERBLOCKS) return int'(p.block);
    plane = int'({p.channel, p.die, p.plane});
    idx   = BLOCKS_PER_PLANE - 1 - int'(p.block);
    if (idx >= SPARE_SLOTS) return -1;
    if (!spare_written.exists(plane * SPARE_SLOTS + idx)) return -1;
    return spare_owner[plane*SPARE_SLOTS+idx];
  endfunction

  function automatic int true_count(input int sb);
    int n;
    n = 0;
    for (int l = 0; l < NLBA; l++) if (entry_sb(m_map[l]) == sb) n++;
    return n;
  endfunction

  // a slot of superblock sb on a present plane
  function automatic entry_t slot_entry(input int sb);
    for (int tries = 0; tries < 1000; tries++) begin
      int   p;
      ppa_t a;
      p = $urandom % NUM_PLANES;
      if (plane_present(
              sb, p
          ) && (int'(remap[sb][p]) < SUPERBLOCKS || spare_written.exists(
              p * SPARE_SLOTS + BLOCKS_PER_PLANE - 1 - int'(remap[sb][p])
          ))) begin
        a = '0;
        {a.channel, a.die, a.plane} = 9'(p);
        a.block = remap[sb][p][9:0];
        a.page = 11'($urandom % (PAGES - 3));
        a.slot = 2'($urandom);
        return entry_t'(a);
      end
    end
    return ENTRY_UNMAPPED;
  endfunction

  // result stream driver: records in order, random gaps
  xlate_result_t res_q[$];
  int results_taken;
  bit res_taken;
  bit res_dense;

  always @(negedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result <= noise();
      res_taken = 0;
    end else begin
      if (res_taken) begin
        void'(res_q.pop_front());
        results_taken++;
      end
      if (!result_valid || res_taken) begin
        if (res_q.size() > 0 && (res_dense || chance(80))) begin
          result_valid <= 1'b1;
          result <= res_q[0];
        end else begin
          result_valid <= 1'b0;
          result <= noise();
        end
      end
      #1;
      res_taken = result_valid && result_ready;
    end
  end

  // a change of one lba, applied to both models in stream order
  task automatic record(input int lba, input entry_t new_entry, input bit hide_old);
    xlate_result_t r;
    int old_sb;
    int new_sb;
    r.lba = lba_t'(lba);
    r.old_entry = hide_old ? ENTRY_POISON : m_map[lba];
    r.new_entry = new_entry;
    r.client = 3'(XC_COMMIT);
    r.poisoned = hide_old;
    r.cookie = 16'($urandom);
    r.walk = 1'b0;
    old_sb = entry_sb(r.old_entry);
    new_sb = entry_sb(r.new_entry);
    if (old_sb >= 0) m_live[old_sb]--;
    if (new_sb >= 0) m_live[new_sb]++;
    m_map[lba] = new_entry;
    res_q.push_back(r);
  endtask

  // a walk lookup whose table read answered SLVERR poisons its entry, which then counts nowhere
  task automatic walk_record(input int lba, input bit slverr = 1'b0);
    xlate_result_t r;
    if (slverr) m_map[lba] = ENTRY_POISON;
    r.lba = lba_t'(lba);
    r.old_entry = m_map[lba];
    r.new_entry = m_map[lba];
    r.client = 3'(XC_REBUILD);
    r.poisoned = slverr;
    r.cookie = 16'($urandom);
    r.walk = 1'b1;
    res_q.push_back(r);
  endtask

  // an UPDATE of power-loss replay, which changes the table and leaves the live counts alone
  task automatic rebuild_update(input int lba, input entry_t new_entry);
    xlate_result_t r;
    r = '0;
    r.lba = lba_t'(lba);
    r.old_entry = m_map[lba];
    r.new_entry = new_entry;
    r.client = 3'(XC_REBUILD);
    r.cookie = 16'($urandom);
    m_map[lba] = new_entry;
    res_q.push_back(r);
  endtask

  task automatic drain_results();
    while (res_q.size() > 0) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  // idle drive of every other input
  task automatic idle_inputs();
    snap_req_valid = 1'b0;
    snap_req_sb = noise();
    alloc_req_valid <= 1'b0;
    alloc_req <= stream_e'($urandom);
    alloc_rsp_ready <= 1'b0;
    event_valid <= 1'b0;
    {event_close, event_sb, event_stream, event_stamp} <= noise();
    blk_req_valid <= 1'b0;
    {blk_req_sb, blk_req_die} <= noise();
    gc_blk_req_valid <= 1'b0;
    {gc_blk_req_sb, gc_blk_req_die} <= noise();
    victim_req_valid <= 1'b0;
    victim_req <= noise();
    cmd_valid <= 1'b0;
    cmd <= noise();
    recount_start_valid <= 1'b0;
    sbinfo_req_valid <= 1'b0;
    sbinfo_req <= noise();
    free_push_valid <= 1'b0;
    free_push <= noise();
    mark_valid <= 1'b0;
    mark_sb <= noise();
    restore_valid <= 1'b0;
    restore <= noise();
    spare_wr_valid <= 1'b0;
    {spare_wr_plane, spare_wr_index, spare_wr_used, spare_wr_sb} <= noise();
    remap_wr_valid <= 1'b0;
    remap_wr <= '0;
  endtask

  // DRAM model of the remap entry writes: one beat whose strobe names the entry, answered after
  // a delay, OKAY unless the case asks for SLVERR. Its randomness is a generator of its own, so
  // the random sequence of the other stimulus stays as it was.
  logic [15:0] wr_lfsr;

  always @(negedge clk) begin
    if (wr_lfsr == '0) wr_lfsr <= 16'hB5A3;
    else wr_lfsr <= {wr_lfsr[14:0], wr_lfsr[15] ^ wr_lfsr[13] ^ wr_lfsr[12] ^ wr_lfsr[10]};
    if (!rst_n) begin
      wr_req_ready <= 1'b0;
      wr_rsp_valid <= 1'b0;
      wr_rsp <= '0;
      wr_rsp_due = 0;
    end else begin
      wr_req_ready <= wr_lfsr[1:0] != 2'b00;
      wr_rsp_valid <= 1'b0;
      wr_rsp <= '0;
      if (wr_rsp_due != 0 && wr_rsp_due <= cycle) begin
        wr_rsp_valid <= 1'b1;
        wr_rsp.resp <= wr_rsp_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        wr_rsp_due = 0;
        remap_writes_done++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && wr_req_valid && wr_req_ready) begin
      longint unsigned at;
      at = longint'(REGION_BASE) + 4096 * REMAP_PAGE + 2 * (512 * longint'(remap_wr.sb) +
          longint'(remap_wr.plane));
      if (wr_rsp_due != 0) fail("second remap write before the first is answered");
      if (longint'(wr_req.addr) != (at & ~longint'(31)) ||
          wr_req.strb != AXI_STRB_W'(2'b11) << (at % 32) ||
          wr_req.data[8*(at%32)+:16] != remap_wr.entry)
        fail($sformatf("remap write %h strobe %h, expected the entry %h at %h", wr_req.addr,
                       wr_req.strb, remap_wr.entry, at));
      wr_rsp_due = cycle + 3 + longint'(wr_lfsr[7:2]);
    end
  end

  // One remap entry write on a die not in use, whose entries no list reads, and its journal
  // event once the write is answered OKAY.
  task automatic remap_write(input int sb, input int plane, input logic [15:0] entry,
                             input bit slverr);
    jevent_t e;
    int done_before;
    done_before = remap_writes_done;
    wr_rsp_error = slverr;
    @(negedge clk);
    remap_wr_valid <= 1'b1;
    remap_wr <= '{sb: sb_t'(sb), plane: 9'(plane), entry: entry};
    #1;
    while (!remap_wr_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    remap_wr_valid <= 1'b0;
    e = '0;
    e.sb = sb_t'(sb);
    e.plane = 9'(plane);
    if (entry[15:10] == 6'b100000) begin
      e.rec_type = 4'(JREC_GROWN_BAD);
      e.block = entry[9:0];
    end else begin
      e.rec_type = 4'(JREC_RETIRED);
      e.absent = entry == 16'hFFFF;
      e.block = e.absent ? '0 : entry[9:0];
    end
    if (!slverr) remap_jevent_want.push_back(e);
    while (remap_writes_done == done_before) @(posedge clk);
    remap[sb][plane] = slverr ? remap[sb][plane] : entry;
  endtask

  task automatic reset_models();
    log_due.delete();
    for (int sb = 0; sb < SUPERBLOCKS; sb++) begin
      m_state[sb] = SBS_FREE;
      m_stream[sb] = 0;
      m_erases[sb] = 0;
      m_stamp[sb] = '0;
      m_open_stamp[sb] = '0;
      m_capacity[sb] = 0;
      m_live[sb] = 0;
    end
    for (int l = 0; l < NLBA; l++) m_map[l] = ENTRY_UNMAPPED;
    m_pool.delete();
    res_q.delete();
    blk_exp.delete();
    gc_exp.delete();
    spare_written.delete();
  endtask

  // format: reverse spare entries, then every superblock into the pool
  task automatic format_pool();
    foreach (spare_owner[key]) begin
      @(negedge clk);
      spare_wr_valid <= 1'b1;
      spare_wr_plane <= (DIE_ID_W + PLANE_W)'(key / SPARE_SLOTS);
      spare_wr_index <= 5'(key % SPARE_SLOTS);
      spare_wr_used <= 1'b1;
      spare_wr_sb <= sb_t'(spare_owner[key]);
      spare_written[key] = 1;
    end
    @(negedge clk);
    spare_wr_valid <= 1'b0;
    for (int sb = 1; sb < SUPERBLOCKS; sb++) begin
      if (m_pool.size() > 0 && m_pool[m_pool.size()-1] >= sb) continue;
      @(negedge clk);
      free_push_valid <= 1'b1;
      free_push <= sb_t'(sb);
      #1;
      while (!(free_push_ready)) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
      m_state[sb] = SBS_FREE;
      m_erases[sb]++;
      m_pool.push_back(sb);
      @(negedge clk);
      free_push_valid <= 1'b0;
      free_push <= noise();
    end
  endtask

  task automatic allocate(input stream_e stream, output int sb);
    @(negedge clk);
    alloc_req_valid <= 1'b1;
    alloc_req <= stream;
    #1;
    while (!(alloc_req_ready)) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    if (m_pool.size() == 0) fail("allocation from an empty pool");
    else if ((stream == STREAM_HOT || stream == STREAM_COLD) && m_pool.size() <= RESERVE)
      fail("host allocation at the reserve");
    @(negedge clk);
    alloc_req_valid <= 1'b0;
    alloc_rsp_ready <= 1'b1;
    #1;
    while (!(alloc_rsp_valid)) begin
      @(negedge clk);
      #1;
    end
    sb = int'(alloc_rsp);
    @(posedge clk);
    if (m_pool.size() > 0 && sb != m_pool[0])
      fail($sformatf("allocation gave superblock %0d, pool head is %0d", sb, m_pool[0]));
    if (m_pool.size() > 0) void'(m_pool.pop_front());
    @(negedge clk);
    alloc_rsp_ready <= 1'b0;
  endtask

  task automatic sb_event(input bit close, input int sb, input stream_e stream, input seq_t stamp);
    @(negedge clk);
    event_valid <= 1'b1;
    event_close <= close;
    event_sb <= sb_t'(sb);
    event_stream <= stream;
    event_stamp <= stamp;
    #1;
    while (!(event_ready)) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    if (close) begin
      m_state[sb] = SBS_CLOSED;
      m_stamp[sb] = stamp;
    end else begin
      m_state[sb] = SBS_OPEN;
      m_stream[sb] = stream;
      m_open_stamp[sb] = stamp;
      m_capacity[sb] = model_capacity(sb);
    end
    @(negedge clk);
    event_valid <= 1'b0;
  endtask

  // every die's list of a superblock, back to back on one port
  task automatic request_lists(input int sb, input bit gc);
    for (int d = 0; d < NUM_DIES; d++) begin
      if (!die_in_use(d)) continue;
      @(negedge clk);
      if (gc) begin
        gc_blk_req_valid <= 1'b1;
        gc_blk_req_sb <= sb_t'(sb);
        gc_blk_req_die <= die_id_t'(d);
      end else begin
        blk_req_valid <= 1'b1;
        blk_req_sb <= sb_t'(sb);
        blk_req_die <= die_id_t'(d);
      end
      #1;
      while (!(gc ? gc_blk_req_ready : blk_req_ready)) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
    end
    @(negedge clk);
    if (gc) gc_blk_req_valid <= 1'b0;
    else blk_req_valid <= 1'b0;
    repeat (6) @(posedge clk);
  endtask

  task automatic claim(input victim_kind_e kind, input int named, output victim_rsp_t rsp);
    @(negedge clk);
    victim_req_valid <= 1'b1;
    victim_req.kind <= 2'(kind);
    victim_req.sb <= sb_t'(named);
    #1;
    while (!(victim_req_ready)) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    @(negedge clk);
    victim_req_valid <= 1'b0;
    victim_req <= noise();
    #1;
    while (!(victim_rsp_valid)) begin
      @(negedge clk);
      #1;
    end
    rsp = victim_rsp;
    @(posedge clk);
  endtask

  task automatic check_claim(input victim_kind_e kind, input int named, input int want_sb);
    victim_rsp_t rsp;
    claim(kind, named, rsp);
    if (want_sb < 0) begin
      if (rsp.found)
        fail($sformatf("claim of kind %0d found superblock %0d, expected none", kind, rsp.sb));
      return;
    end
    if (!rsp.found || int'(rsp.sb) != want_sb) begin
      fail($sformatf(
           "claim of kind %0d gave found %0d superblock %0d, expected %0d",
           kind,
           rsp.found,
           rsp.sb,
           want_sb
           ));
      return;
    end
    if (int'(rsp.stream) != m_stream[want_sb]) fail("claim answered the wrong stream");
    if (int'(rsp.valid) != m_live[want_sb])
      fail($sformatf("claim of %0d valid %0d, expected %0d", want_sb, rsp.valid, m_live[want_sb]));
    if (int'(rsp.capacity) != model_capacity(want_sb))
      fail($sformatf(
           "claim of %0d capacity %0d, expected %0d", want_sb, rsp.capacity, model_capacity(want_sb)
           ));
    if (rsp.close_stamp != m_stamp[want_sb]) fail("claim answered the wrong close stamp");
    m_state[want_sb] = SBS_VICTIM;
  endtask

  // victim choice of the model: greedy most free slots, wear lowest erase count
  function automatic int model_free(input int sb);
    return (m_live[sb] >= model_capacity(sb)) ? 0 : model_capacity(sb) - m_live[sb];
  endfunction

  function automatic int model_policy();
    int best;
    best = -1;
    for (int sb = 0; sb < SUPERBLOCKS; sb++)
    if (is_member(sb) && (best < 0 || model_free(sb) > model_free(best))) best = sb;
    return best;
  endfunction

  function automatic int model_wear();
    int best;
    best = -1;
    for (int sb = 0; sb < SUPERBLOCKS; sb++)
    if (is_member(sb) && (best < 0 || m_erases[sb] < m_erases[best])) best = sb;
    return best;
  endfunction

  // refresh marks and the candidates they report
  always @(posedge clk) begin
    if (rst_n && refresh_valid) refresh_seen.push_back(int'(refresh_sb));
  end

  task automatic mark(input int sb);
    @(negedge clk);
    mark_valid <= 1'b1;
    mark_sb <= sb_t'(sb);
    #1;
    while (!(mark_ready)) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    @(negedge clk);
    mark_valid <= 1'b0;
    mark_sb <= noise();
  endtask

  task automatic expect_refresh(input int want, input string step);
    repeat (8) @(posedge clk);
    if (want < 0 && refresh_seen.size() != 0)
      fail($sformatf("%s: candidate %0d reported, expected none", step, refresh_seen[0]));
    if (want >= 0 && (refresh_seen.size() != 1 || refresh_seen[0] != want))
      fail($sformatf(
           "%s: %0d candidates reported, expected superblock %0d", step, refresh_seen.size(), want
           ));
    refresh_seen.delete();
  endtask

  task automatic command(input sb_cmd_e op, input int sb);
    int next_state;
    bit legal;
    @(negedge clk);
    cmd_valid <= 1'b1;
    cmd.op <= 3'(op);
    cmd.sb <= sb_t'(sb);
    #1;
    while (!(cmd_ready)) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    @(negedge clk);
    cmd_valid <= 1'b0;
    cmd <= noise();
    next_state = m_state[sb];
    case (op)
      SBC_ERASING: if (m_state[sb] == SBS_VICTIM) next_state = SBS_ERASING;
      SBC_ERASED: begin
        if (m_state[sb] == SBS_ERASING) begin
          next_state = SBS_FREE;
          m_erases[sb]++;
          m_pool.push_back(sb);
        end
      end
      SBC_PARK: if (m_state[sb] == SBS_VICTIM) next_state = SBS_PARKED;
      SBC_RETIRE:
      if (m_state[sb] == SBS_VICTIM || m_state[sb] == SBS_ERASING) next_state = SBS_RESERVED;
      SBC_RELEASE: if (m_state[sb] == SBS_VICTIM) next_state = SBS_CLOSED;
      default: ;
    endcase
    if (next_state != m_state[sb] && (op == SBC_ERASED || op == SBC_PARK || op == SBC_RETIRE))
    begin
      jevent_t e;
      e = '0;
      e.rec_type = op == SBC_ERASED ? 4'(JREC_ERASE) : op == SBC_PARK ? 4'(JREC_PARKED) :
          4'(JREC_RETIRED);
      e.sb = sb_t'(sb);
      e.erases = ERASES_W'(m_erases[sb]);
      e.plane = op == SBC_RETIRE ? '1 : '0;
      e.block = BLOCK_W'(sb);
      jevent_want.push_back(e);
    end
    m_state[sb] = next_state;
    #1;
    while (!(cmd_rsp_valid)) begin
      @(negedge clk);
      #1;
    end
    if (int'(cmd_rsp.sb) != sb) fail("command answer names another superblock");
    if (int'(cmd_rsp.valid) != m_live[sb])
      fail($sformatf(
           "command %0d on %0d answered valid %0d, expected %0d", op, sb, cmd_rsp.valid, m_live[sb]
           ));
    if (int'(cmd_rsp.erases) != m_erases[sb])
      fail($sformatf(
           "command %0d on %0d answered erases %0d, expected %0d",
           op,
           sb,
           cmd_rsp.erases,
           m_erases[sb]
           ));
    @(posedge clk);
  endtask

  // readout of every superblock against the model at a quiet point
  task automatic check_readout(input string phase, input bit true_counts);
    $display("cycle %0d: readout check after %s", cycle, phase);
    for (int sb = 0; sb < SUPERBLOCKS; sb++) begin
      int want;
      @(negedge clk);
      sb_select = sb_t'(sb);
      repeat (7) @(posedge clk);
      #1;
      want = true_counts ? true_count(sb) : m_live[sb];
      if (int'(sb_valid) != want)
        fail($sformatf("%s: superblock %0d valid %0d, expected %0d", phase, sb, sb_valid, want));
      if (int'(sb_erases) != m_erases[sb])
        fail($sformatf(
             "%s: superblock %0d erases %0d, expected %0d", phase, sb, sb_erases, m_erases[sb]));
      if (int'(sb_state) != m_state[sb])
        fail($sformatf(
             "%s: superblock %0d state %0d, expected %0d", phase, sb, sb_state, m_state[sb]));
    end
  endtask

  // readout under a result stream without gaps, of moves between the given superblocks whose
  // count updates and leaf markers keep the count and table ports busy. Each selection follows
  // one of a moving superblock and must show its own state, erase count and (when it is not
  // moving) valid count within 7 cycles.
  task automatic check_readout_busy(input int sbs[$]);
    $display("cycle %0d: readout check under traffic", cycle);
    for (int i = 0; i < 4000; i++) begin
      int l;
      int sb;
      l  = $urandom % NLBA;
      sb = sbs[$urandom%sbs.size()];
      while (sb == entry_sb(m_map[l])) sb = sbs[$urandom%sbs.size()];
      record(l, slot_entry(sb), 0);
    end
    res_dense = 1;
    repeat (20) @(posedge clk);
    for (int sb = 0; sb < SUPERBLOCKS; sb++) begin
      bit moving;
      moving = 0;
      foreach (sbs[k]) if (sbs[k] == sb) moving = 1;
      @(negedge clk);
      sb_select = sb_t'(sbs[sb%sbs.size()]);
      repeat (7) @(posedge clk);
      @(negedge clk);
      sb_select = sb_t'(sb);
      repeat (7) @(posedge clk);
      #1;
      if (res_q.size() == 0) fail("result stream ran dry during the readout check under traffic");
      if (int'(sb_erases) != m_erases[sb])
        fail($sformatf("under traffic: superblock %0d erases %0d, expected %0d", sb, sb_erases,
                       m_erases[sb]));
      if (int'(sb_state) != m_state[sb])
        fail($sformatf("under traffic: superblock %0d state %0d, expected %0d", sb, sb_state,
                       m_state[sb]));
      if (!moving && int'(sb_valid) != m_live[sb])
        fail($sformatf("under traffic: superblock %0d valid %0d, expected %0d", sb, sb_valid,
                       m_live[sb]));
    end
    res_dense = 0;
    drain_results();
  endtask

  // snapshot reads of every superblock, in order, beside the readout turns
  sb_snapshot_t snap_got[$];

  always @(posedge clk) begin
    if (rst_n && snap_rsp_valid) snap_got.push_back(snap_rsp);
  end

  task automatic check_snapshot(input string phase);
    snap_got.delete();
    for (int sb = 0; sb < SUPERBLOCKS; sb++) begin
      @(negedge clk);
      snap_req_valid = 1'b1;
      snap_req_sb = sb_t'(sb);
      // the readout keeps reading other superblocks meanwhile
      sb_select = sb_t'((sb * 7) % SUPERBLOCKS);
      #1;
      while (!snap_req_ready) begin
        @(negedge clk);
        #1;
      end
    end
    @(negedge clk);
    snap_req_valid = 1'b0;
    repeat (3) @(posedge clk);
    if (snap_got.size() != SUPERBLOCKS) fail($sformatf("%s: %0d snapshot answers", phase, snap_got.size()));
    foreach (snap_got[sb]) begin
      if (int'(snap_got[sb].state) != m_state[sb] || int'(snap_got[sb].erases) != m_erases[sb] ||
          snap_got[sb].close_stamp != m_stamp[sb] || snap_got[sb].open_stamp != m_open_stamp[sb] ||
          (m_state[sb] != SBS_FREE && int'(snap_got[sb].stream) != m_stream[sb])) begin
        fail($sformatf("%s: snapshot of superblock %0d differs from the model", phase, sb));
      end
    end
  endtask

  // fill superblocks with random writes of the lbas below limit
  task automatic write_lbas(input int sbs[$], input int count, input int limit);
    for (int i = 0; i < count; i++) begin
      int sb;
      sb = sbs[$urandom%sbs.size()];
      record($urandom % limit, slot_entry(sb), 0);
    end
  endtask

  // recount walk: lookups in lba order, at most 64 ahead of the lowest unanswered one, answered
  // out of order, with host changes interleaved in application order
  task automatic walk(input int sbs[$], input bit poison_midway, input bit host_changes = 1'b1,
                      input int slverr_percent = 0);
    int next;
    int outstanding[$];
    next = 0;
    while (next < NLBA || outstanding.size() > 0) begin
      int lowest;
      lowest = next;
      foreach (outstanding[i]) if (outstanding[i] < lowest) lowest = outstanding[i];
      if (next < NLBA && next < lowest + WINDOW && chance(60)) begin
        outstanding.push_back(next);
        next++;
      end
      if (outstanding.size() > 0 && chance(50)) begin
        int k;
        k = $urandom % outstanding.size();
        walk_record(outstanding[k], slverr_percent > 0 && chance(slverr_percent));
        outstanding.delete(k);
      end
      if (host_changes && chance(20))
        record($urandom % NLBA, chance(15) ? ENTRY_UNMAPPED : slot_entry(sbs[$urandom%sbs.size()]),
               0);
      // an lba not yet walked, so the shadow still counts it exactly
      if (poison_midway && next == NLBA / 2) begin
        record(next + ($urandom % (NLBA - next)), slot_entry(sbs[0]), 1);
        poison_midway = 0;
      end
      if (res_q.size() > 8) @(posedge clk);
    end
  endtask

  initial begin
    int hot;
    int cold;
    int reloc;
    int meta;
    int next_hot;
    int sbs[$];
    int closed_meta[$];
    int done_pulses;
    victim_rsp_t rsp;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    sb_select = '0;
    seq_head = seq_t'(1000);
    rd_count = 0;
    results_taken = 0;
    lists_checked = 0;
    remap_writes_done = 0;
    wr_rsp_error = 1'b0;
    build_remap();
    reset_models();
    idle_inputs();
    repeat (5) @(posedge clk);

    // requests from the first cycle after reset wait until the tables are cleared
    rst_n = 1'b1;
    @(negedge clk);
    free_push_valid <= 1'b1;
    free_push <= sb_t'(1);
    victim_req_valid <= 1'b1;
    victim_req.kind <= 2'(VR_NAMED);
    victim_req.sb <= sb_t'(3);
    cmd_valid <= 1'b1;
    cmd.op <= 3'(SBC_READ);
    cmd.sb <= sb_t'(2);
    sbinfo_req_valid <= 1'b1;
    sbinfo_req <= '0;
    begin
      bit got_claim;
      bit got_cmd;
      logic [3:0] taken;
      got_claim = 0;
      got_cmd   = 0;
      while (free_push_valid || victim_req_valid || cmd_valid || sbinfo_req_valid ||
             !got_claim || !got_cmd) begin
        #1;
        if (!init_done && (free_push_ready || victim_req_ready || cmd_ready || result_ready ||
                           sbinfo_req_ready || alloc_req_ready || event_ready ||
                           blk_req_ready || gc_blk_req_ready || recount_start_ready))
          fail("a port accepted before the tables were cleared");
        if (victim_rsp_valid) begin
          if (victim_rsp.found) fail("claim of a cleared superblock found it");
          got_claim = 1;
        end
        if (cmd_rsp_valid) begin
          if (cmd_rsp.sb != 2 || cmd_rsp.valid != 0 || cmd_rsp.erases != 0)
            fail("read of a cleared superblock");
          got_cmd = 1;
        end
        if (free_push_valid && free_push_ready) begin
          m_erases[1]++;
          m_pool.push_back(1);
        end
        taken = {
          free_push_valid && free_push_ready,
          victim_req_valid && victim_req_ready,
          cmd_valid && cmd_ready,
          sbinfo_req_valid && sbinfo_req_ready
        };
        @(negedge clk);
        if (taken[3]) free_push_valid <= 1'b0;
        if (taken[2]) victim_req_valid <= 1'b0;
        if (taken[1]) cmd_valid <= 1'b0;
        if (taken[0]) sbinfo_req_valid <= 1'b0;
      end
    end
    idle_inputs();
    if (recount_busy || recount_wanted) fail("recount wanted after reset");

    format_pool();
    repeat (4) @(posedge clk);
    if (int'(free_count) != SUPERBLOCKS - 1)
      fail($sformatf("free count %0d after format, model %0d", free_count, m_pool.size()));
    check_readout("format", 0);

    // streams take superblocks, lists come from the remap
    allocate(STREAM_HOT, hot);
    sb_event(0, hot, STREAM_HOT, seq_t'(10));
    allocate(STREAM_COLD, cold);
    sb_event(0, cold, STREAM_COLD, seq_t'(20));
    allocate(STREAM_RELOC, reloc);
    sb_event(0, reloc, STREAM_RELOC, seq_t'(30));
    allocate(STREAM_META, meta);
    sb_event(0, meta, STREAM_META, seq_t'(40));
    allocate(STREAM_HOT, next_hot);
    sb_event(0, next_hot, STREAM_HOT, seq_t'(50));
    request_lists(hot, 0);
    request_lists(cold, 0);
    request_lists(reloc, 0);
    request_lists(next_hot, 0);
    request_lists(meta, 0);

    // host writes into the open superblocks, with spares among their blocks
    sbs = '{hot, cold, reloc, next_hot};
    write_lbas(sbs, 600, NLBA);
    drain_results();
    check_readout("writes", 0);
    check_snapshot("writes");
    check_readout_busy(sbs);
    check_readout("writes under readout", 0);

    // closed superblocks join the victim set
    sb_event(1, hot, STREAM_HOT, seq_t'(700));
    sb_event(1, cold, STREAM_COLD, seq_t'(710));
    sb_event(1, reloc, STREAM_RELOC, seq_t'(720));
    sb_event(1, meta, STREAM_META, seq_t'(730));

    // named claims: only closed data superblocks
    check_claim(VR_NAMED, next_hot, -1);
    check_claim(VR_NAMED, meta, -1);
    check_claim(VR_NAMED, m_pool[0], -1);
    check_claim(VR_NAMED, 0, -1);
    check_claim(VR_NAMED, cold, cold);
    request_lists(cold, 1);
    fork
      request_lists(cold, 1);
      request_lists(next_hot, 0);
    join
    check_claim(VR_NAMED, cold, -1);

    // commands on the victim, and on superblocks in other states
    command(SBC_READ, cold);
    command(SBC_ERASED, cold);
    command(SBC_RELEASE, hot);
    command(SBC_ERASING, cold);
    command(SBC_PARK, cold);
    command(SBC_RETIRE, next_hot);
    for (int l = 0; l < NLBA; l++) if (entry_sb(m_map[l]) == cold) record(l, ENTRY_UNMAPPED, 0);
    drain_results();
    command(SBC_READ, cold);
    command(SBC_ERASED, cold);
    repeat (4) @(posedge clk);
    if (m_pool[m_pool.size()-1] != cold) fail("erased superblock not at the pool tail");
    if (int'(free_count) != m_pool.size()) fail("free count after an erase");
    if (int'(erase_max) != 2) fail($sformatf("erase max %0d, expected 2", erase_max));

    // policy and wear roots once the trees have settled; the higher-numbered member is emptied so
    // that the most free slots and the lowest number name different superblocks
    for (int l = 0; l < NLBA; l++) if (entry_sb(m_map[l]) == reloc) record(l, ENTRY_UNMAPPED, 0);
    drain_results();
    repeat (QUIET) @(posedge clk);
    if (model_policy() != reloc) fail("test setup: the emptied superblock is not the best victim");
    check_claim(VR_POLICY, 0, model_policy());
    command(SBC_RELEASE, int'(victim_rsp.sb));
    repeat (QUIET) @(posedge clk);
    check_claim(VR_WEAR, 0, model_wear());
    request_lists(int'(victim_rsp.sb), 1);
    command(SBC_PARK, int'(victim_rsp.sb));
    repeat (QUIET) @(posedge clk);
    check_claim(VR_POLICY, 0, model_policy());
    command(SBC_ERASING, int'(victim_rsp.sb));
    command(SBC_RETIRE, int'(victim_rsp.sb));
    repeat (QUIET) @(posedge clk);
    check_claim(VR_POLICY, 0, model_policy());
    check_readout("commands", 0);
    check_snapshot("commands");

    // a poisoned change hides the old copy, and the recount restores exact counts
    allocate(STREAM_HOT, hot);
    sb_event(0, hot, STREAM_HOT, seq_t'(800));
    allocate(STREAM_COLD, cold);
    sb_event(0, cold, STREAM_COLD, seq_t'(810));
    sbs = '{hot, cold};
    write_lbas(sbs, 300, NLBA);
    for (int k = 0; k < 3; k++) begin
      int l;
      l = $urandom % NLBA;
      while (m_map[l] == ENTRY_UNMAPPED) l = $urandom % NLBA;
      record(l, slot_entry(cold), 1);
    end
    drain_results();
    if (!recount_wanted || !recount_busy) fail("poisoned records did not ask for a recount");
    done_pulses = 0;
    fork
      forever begin
        @(negedge clk);
        #1;
        if (recount_done) done_pulses++;
      end
    join_none
    @(negedge clk);
    recount_start_valid <= 1'b1;
    #1;
    while (!(recount_start_ready)) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    @(negedge clk);
    recount_start_valid <= 1'b0;
    @(posedge clk);
    if (recount_wanted || !recount_busy) fail("recount start did not clear wanted");
    walk(sbs, 0);
    drain_results();
    repeat (50) @(posedge clk);
    if (done_pulses != 1) fail($sformatf("%0d recount done pulses, expected 1", done_pulses));
    if (recount_busy) fail("recount still busy after its done pulse");
    for (int sb = 0; sb < SUPERBLOCKS; sb++) m_live[sb] = true_count(sb);
    repeat (2 * SUPERBLOCKS + 20) @(posedge clk);
    check_readout("recount", 1);

    // a second walk, with a poisoned change in its middle, ends wanted again
    sb_event(1, hot, STREAM_HOT, seq_t'(900));
    sb_event(1, cold, STREAM_COLD, seq_t'(910));
    @(negedge clk);
    recount_start_valid <= 1'b1;
    #1;
    while (!(recount_start_ready)) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    @(negedge clk);
    recount_start_valid <= 1'b0;
    walk(sbs, 1);
    drain_results();
    repeat (50) @(posedge clk);
    if (done_pulses != 2) fail($sformatf("%0d recount done pulses, expected 2", done_pulses));
    if (!recount_wanted) fail("poisoned change during a walk did not ask for another recount");
    for (int sb = 0; sb < SUPERBLOCKS; sb++) m_live[sb] = true_count(sb);
    repeat (QUIET) @(posedge clk);
    check_readout("second recount", 1);
    check_claim(VR_POLICY, 0, model_policy());

    // the reserve: metadata takes the pool down to it, relocation goes below it, and a host
    // request waits until pushes lift the pool above it
    closed_meta.delete();
    while (m_pool.size() > RESERVE) begin
      allocate(STREAM_META, meta);
      closed_meta.push_back(meta);
      sb_event(0, meta, STREAM_META, seq_t'(1000));
      sb_event(1, meta, STREAM_META, seq_t'(1001));
    end
    allocate(STREAM_RELOC, reloc);
    sb_event(0, reloc, STREAM_RELOC, seq_t'(1002));
    repeat (4) @(posedge clk);
    if (int'(free_count) != RESERVE - 1) fail("free count below the reserve");
    @(negedge clk);
    alloc_req_valid <= 1'b1;
    alloc_req <= STREAM_COLD;
    for (int c = 0; c < 100; c++) begin
      #1;
      if (alloc_req_ready) fail("host allocation taken at the reserve");
      @(negedge clk);
    end
    for (int k = 0; k < 2; k++) begin
      free_push_valid <= 1'b1;
      free_push <= sb_t'(closed_meta[k]);
      #1;
      while (!free_push_ready) begin
        @(negedge clk);
        #1;
      end
      m_state[closed_meta[k]] = SBS_FREE;
      m_erases[closed_meta[k]]++;
      m_pool.push_back(closed_meta[k]);
      @(negedge clk);
    end
    free_push_valid <= 1'b0;
    free_push <= noise();
    #1;
    while (!alloc_req_ready) begin
      @(negedge clk);
      #1;
    end
    if (m_pool.size() <= RESERVE) fail("test setup: pool not above the reserve");
    @(posedge clk);
    @(negedge clk);
    alloc_req_valid <= 1'b0;
    alloc_rsp_ready <= 1'b1;
    #1;
    while (!alloc_rsp_valid) begin
      @(negedge clk);
      #1;
    end
    if (int'(alloc_rsp) != m_pool[0])
      fail("host allocation above the reserve took another superblock");
    void'(m_pool.pop_front());
    @(posedge clk);
    @(negedge clk);
    alloc_rsp_ready <= 1'b0;
    check_readout("reserve", 0);

    // remap entry writes of every kind, one answered SLVERR, each journaled once it is written
    begin
      int writes;
      writes = 0;
      for (int k = 0; k < 64 && writes < 9; k++) begin
        int p;
        int sb;
        logic [15:0] entry;
        p = $urandom % NUM_PLANES;
        sb = 1 + $urandom % (SUPERBLOCKS - 1);
        if (!die_in_use(p / PLANES_PER_DIE)) begin
          case (writes % 3)
            0: entry = 16'h8000 | 16'($urandom % 1024);
            1: entry = 16'(BLOCKS_PER_PLANE - 1 - $urandom % SPARE_SLOTS);
            default: entry = 16'hFFFF;
          endcase
          remap_write(sb, p, entry, writes == 4);
          writes++;
        end
      end
      if (writes < 9) fail("too few planes of dies not in use for the remap writes");
      repeat (20) @(posedge clk);
      if (remap_jevent_want.size() != 0)
        fail($sformatf("%0d block events missing", remap_jevent_want.size()));
    end

    // reset while a list load is in flight, then a clean allocation
    @(negedge clk);
    alloc_req_valid <= 1'b1;
    alloc_req <= STREAM_RELOC;
    #1;
    while (!(alloc_req_ready)) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    repeat (3) @(posedge clk);
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    reset_models();
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
    format_pool();
    allocate(STREAM_RELOC, reloc);
    sb_event(0, reloc, STREAM_RELOC, seq_t'(5));
    request_lists(reloc, 0);
    check_readout("reset", 0);

    // refresh flags: a marked closed data superblock is reported once, an open one at its close,
    // a released victim again, and free and metadata superblocks never
    begin
      int flag_a;
      int flag_b;
      int flag_free;
      allocate(STREAM_META, meta);
      sb_event(0, meta, STREAM_META, seq_t'(748));
      sb_event(1, meta, STREAM_META, seq_t'(749));
      allocate(STREAM_COLD, flag_a);
      sb_event(0, flag_a, STREAM_COLD, seq_t'(750));
      sb_event(1, flag_a, STREAM_COLD, seq_t'(751));
      allocate(STREAM_HOT, flag_b);
      sb_event(0, flag_b, STREAM_HOT, seq_t'(752));
      refresh_seen.delete();
      mark(flag_a);
      expect_refresh(flag_a, "mark of a closed superblock");
      mark(flag_a);
      expect_refresh(-1, "second mark");
      mark(flag_b);
      expect_refresh(-1, "mark of an open superblock");
      flag_free = m_pool[0];
      mark(flag_free);
      expect_refresh(-1, "mark of a free superblock");
      mark(meta);
      expect_refresh(-1, "mark of a metadata superblock");
      sb_event(1, flag_b, STREAM_HOT, seq_t'(753));
      expect_refresh(flag_b, "close of a marked superblock");
      check_claim(VR_NAMED, flag_a, flag_a);
      expect_refresh(-1, "claim of a marked superblock");
      command(SBC_RELEASE, flag_a);
      expect_refresh(flag_a, "release of a marked victim");
      allocate(STREAM_RELOC, reloc);
      if (reloc != flag_free) fail("test setup: the pool head changed");
      sb_event(0, reloc, STREAM_RELOC, seq_t'(754));
      sb_event(1, reloc, STREAM_RELOC, seq_t'(755));
      expect_refresh(-1, "close of a superblock marked while free");
      repeat (QUIET) @(posedge clk);
      if (!wear_valid || int'(wear_sb) != model_wear() ||
          int'(wear_erases) != m_erases[model_wear()])
        fail($sformatf(
             "wear root %0d/%0d erases %0d, model %0d",
             wear_valid,
             wear_sb,
             wear_erases,
             model_wear()
             ));
    end

    foreach (log_due[a]) if (log_due[a] != 0) fail($sformatf("no log entry for remap beat %h", a));
    if (logs_seen == 0) fail("no failed remap beat was logged");
    repeat (20) @(posedge clk);
    if (jevent_want.size() != 0) fail("journal events missing");
    if (remap_jevent_want.size() != 0) fail("block events missing");
    if (jevents_seen == 0) fail("no journal event seen");
    // a reset as after a power cut, then every superblock restored as rebuild found it: free ones
    // enter the pool in restore order, closed ones can be claimed, parked and retired ones cannot
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    reset_models();
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
    foreach (spare_owner[key]) begin
      @(negedge clk);
      spare_wr_valid <= 1'b1;
      spare_wr_plane <= (DIE_ID_W + PLANE_W)'(key / SPARE_SLOTS);
      spare_wr_index <= 5'(key % SPARE_SLOTS);
      spare_wr_used <= 1'b1;
      spare_wr_sb <= sb_t'(spare_owner[key]);
    end
    @(negedge clk);
    spare_wr_valid <= 1'b0;
    begin
      int closed_sb;
      int parked_sb;
      victim_rsp_t restored_rsp;
      closed_sb = 0;
      parked_sb = 0;
      for (int sb = 1; sb < SUPERBLOCKS; sb++) begin
        int r;
        sb_restore_t e;
        r = $urandom_range(0, 99);
        e = noise();
        e.sb = sb_t'(sb);
        e.state = (r < 40) ? SBS_FREE : (r < 65) ? SBS_CLOSED_NO_SUM : (r < 80) ? SBS_CLOSED :
            (r < 90) ? SBS_PARKED : SBS_RESERVED;
        e.stream = 2'($urandom_range(0, 2));
        e.no_summary = e.state == SBS_CLOSED_NO_SUM;
        e.erases = ERASES_W'($urandom_range(0, 3000));
        e.capacity = slots_t'(model_capacity(sb));
        @(negedge clk);
        restore_valid <= 1'b1;
        restore <= e;
        #1;
        while (!restore_ready) begin
          @(negedge clk);
          #1;
        end
        @(posedge clk);
        m_state[sb] = int'(e.state);
        m_stream[sb] = int'(e.stream);
        m_erases[sb] = int'(e.erases);
        m_stamp[sb] = e.close_stamp;
        m_capacity[sb] = model_capacity(sb);
        if (e.state == SBS_FREE) m_pool.push_back(sb);
        if ((e.state == SBS_CLOSED || e.state == SBS_CLOSED_NO_SUM) && closed_sb == 0) closed_sb = sb;
        if (e.state == SBS_PARKED && parked_sb == 0) parked_sb = sb;
        @(negedge clk);
        restore_valid <= 1'b0;
        restore <= noise();
      end
      check_readout("restore", 0);
      allocate(STREAM_RELOC, reloc);
      if (closed_sb != 0) begin
        claim(VR_NAMED, closed_sb, restored_rsp);
        if (!restored_rsp.found || int'(restored_rsp.stream) != m_stream[closed_sb]
            || restored_rsp.close_stamp != m_stamp[closed_sb]
            || int'(restored_rsp.capacity) != model_capacity(closed_sb))
          fail($sformatf("claim of restored superblock %0d: %p", closed_sb, restored_rsp));
        m_state[closed_sb] = SBS_VICTIM;
      end
      if (parked_sb != 0) begin
        claim(VR_NAMED, parked_sb, restored_rsp);
        if (restored_rsp.found) fail($sformatf("parked superblock %0d claimed after its restore", parked_sb));
      end
      check_readout("restore claims", 0);
    end

    // Replay over a loaded table that was never counted: deltas already in the table, deallocates
    // of unmapped lbas and real changes leave the counts as they are, and the recount sets them.
    begin
      int loaded[$];
      int pulses_before;
      loaded = '{1, 2, 3};
      for (int l = 0; l < NLBA; l++)
        if (chance(70)) m_map[l] = slot_entry(loaded[$urandom%loaded.size()]);
      for (int i = 0; i < 300; i++) begin
        int l;
        l = $urandom % NLBA;
        case ($urandom % 3)
          0: rebuild_update(l, m_map[l]);
          1: rebuild_update(l, ENTRY_UNMAPPED);
          default: rebuild_update(l, slot_entry(loaded[$urandom%loaded.size()]));
        endcase
      end
      drain_results();
      repeat (QUIET) @(posedge clk);
      check_readout("rebuild replay", 0);
      if (recount_busy) fail("rebuild replay asked for a recount");
      pulses_before = done_pulses;
      @(negedge clk);
      recount_start_valid <= 1'b1;
      #1;
      while (!(recount_start_ready)) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
      @(negedge clk);
      recount_start_valid <= 1'b0;
      walk(loaded, 0, 0);
      drain_results();
      repeat (50) @(posedge clk);
      if (done_pulses != pulses_before + 1) fail("no recount done pulse after rebuild");
      for (int sb = 0; sb < SUPERBLOCKS; sb++) m_live[sb] = true_count(sb);
      repeat (QUIET) @(posedge clk);
      check_readout("recount after rebuild", 1);
    end

    // SLVERRs on the table reads of a walk: the walk still ends, the poisoned entries count
    // nowhere, and no further recount is wanted
    begin
      int pulses_before;
      pulses_before = done_pulses;
      @(negedge clk);
      recount_start_valid <= 1'b1;
      #1;
      while (!(recount_start_ready)) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
      @(negedge clk);
      recount_start_valid <= 1'b0;
      walk('{1, 2, 3}, 0, 1, 10);
      drain_results();
      repeat (50) @(posedge clk);
      if (done_pulses != pulses_before + 1) fail("walk with poisoned lookups did not end");
      if (recount_busy) fail("walk with poisoned lookups asked for another recount");
      for (int sb = 0; sb < SUPERBLOCKS; sb++) m_live[sb] = true_count(sb);
      repeat (QUIET) @(posedge clk);
      check_readout("recount with poisoned lookups", 1);
    end

    $display("blkmgr_tb: %0d remap reads, %0d lists checked, %0d results, %0d journal events",
             rd_count, lists_checked, results_taken, jevents_seen);
    if (errors == 0) $display("blkmgr_tb: PASS");
    else $fatal(1, "blkmgr_tb: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
