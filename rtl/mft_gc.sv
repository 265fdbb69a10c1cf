module mft_gc
  import mft_pkg::*;
  import mft_place_pkg::*;
  import mft_gc_pkg::*;
#(
    parameter int unsigned GC_HANDLES = 256,
    parameter int unsigned CHECK_TAGS = 64,
    parameter int unsigned BEAT_DEPTH = 16,
    parameter int unsigned OOB_DEPTH  = 8
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,
    input logic     i_running,

    // victims and superblock commands
    output logic        o_victim_req_valid,
    input  logic        i_victim_req_ready,
    output victim_req_t o_victim_req,
    input  logic        i_victim_rsp_valid,
    input  victim_rsp_t i_victim_rsp,
    output logic        o_sb_cmd_valid,
    input  logic        i_sb_cmd_ready,
    output sb_cmd_t     o_sb_cmd,
    input  logic        i_sb_cmd_rsp_valid,
    input  sb_cmd_rsp_t i_sb_cmd_rsp,

    // block lists of the victims
    output logic        o_blk_req_valid,
    input  logic        i_blk_req_ready,
    output sb_t         o_blk_req_sb,
    output die_id_t     o_blk_req_die,
    input  logic        i_blk_rsp_valid,
    input  die_blocks_t i_blk_rsp,

    input logic [SB_W:0] i_free_count,
    input logic          i_recount_busy,

    // translation client
    output logic       o_xreq_valid,
    input  logic       i_xreq_ready,
    output xlate_req_t o_xreq,
    input  logic       i_xrsp_valid,
    input  xlate_rsp_t i_xrsp,

    // scheduler client
    output logic        o_job_valid,
    input  logic        i_job_ready,
    output sched_job_t  o_job,
    input  logic        i_done_valid,
    output logic        o_done_ready,
    input  sched_done_t i_done,

    // staging reads
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,

    // relocation stream
    output logic         o_stream_slot_valid,
    input  logic         i_stream_slot_ready,
    output stream_slot_t o_stream_slot,
    input  logic         i_stream_done_valid,
    output logic         o_stream_done_ready,
    input  stream_done_t i_stream_done,
    output logic         o_seal_reloc,
    output logic         o_reloc_starved,

    // relocation handles
    input  logic    i_hal_valid,
    output logic    o_hal_ready,
    input  handle_t i_hal_handle,

    // read epochs
    output logic o_epoch_flip,
    input  logic i_epoch_drained,

    // journal
    output logic o_jbar_valid,
    input  logic i_jbar_ready,
    input  logic i_jbar_done_valid,
    output logic o_jbar_done_ready,
    input  seq_t i_durable_slow,

    // host pacing
    input  logic i_host_placed,
    output logic o_host_hold,

    // maintenance victims
    input  logic       i_maint_valid,
    output logic       o_maint_ready,
    input  maint_req_t i_maint,

    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log
);

  // per-context wires
  logic [NUM_CTX-1:0] maint_ready;
  logic [NUM_CTX-1:0] vreq_valid;
  logic [NUM_CTX-1:0] vreq_ready;
  victim_req_t [NUM_CTX-1:0] vreq;
  logic [NUM_CTX-1:0] vrsp_valid;
  logic [NUM_CTX-1:0] cmd_valid;
  logic [NUM_CTX-1:0] cmd_ready;
  sb_cmd_t [NUM_CTX-1:0] cmd;
  logic [NUM_CTX-1:0] cmd_rsp_valid;
  logic [NUM_CTX-1:0] jbar_valid;
  logic [NUM_CTX-1:0] jbar_ready;
  logic [NUM_CTX-1:0] jbar_done;
  logic [NUM_CTX-1:0] epoch_req;
  logic [NUM_CTX-1:0] epoch_ack;
  logic [NUM_CTX-1:0] gen_req;
  logic [NUM_CTX-1:0] gen_clear;
  logic [NUM_CTX-1:0] scan_start;
  logic [NUM_CTX-1:0] scan_erase;
  sb_t [NUM_CTX-1:0] victim_sb;
  logic [NUM_CTX-1:0] scan_busy;
  logic [NUM_CTX-1:0] check_idle;
  logic [NUM_CTX-1:0] offer_idle;
  logic [NUM_CTX-1:0] resolve_idle;
  logic [NUM_CTX-1:0] erase_issued;
  logic [NUM_CTX-1:0] erase_done;
  logic [NUM_CTX-1:0] erase_fail;
  logic [NUM_CTX-1:0] seal;
  logic [NUM_CTX-1:0] park_log_valid;
  logic [NUM_CTX-1:0] park_log_ready;
  logic [NUM_CTX-1:0] taken;
  victim_rsp_t [NUM_CTX-1:0] victim;
  logic [NUM_CTX-1:0] active;

  logic [NUM_CTX-1:0] blk_req_valid;
  logic [NUM_CTX-1:0] blk_req_ready;
  sb_t [NUM_CTX-1:0] blk_req_sb;
  die_id_t [NUM_CTX-1:0] blk_req_die;
  logic [NUM_CTX-1:0] blk_rsp_valid;
  logic [NUM_CTX-1:0] scan_job_valid;
  logic [NUM_CTX-1:0] scan_job_ready;
  sched_job_t [NUM_CTX-1:0] scan_job;
  logic [NUM_CTX-1:0] sum_done_valid;
  logic [NUM_CTX-1:0] oob_done_valid;
  logic [NUM_CTX-1:0] mem_req_valid;
  logic [NUM_CTX-1:0] mem_req_ready;
  mem_rd_req_t [NUM_CTX-1:0] mem_req;
  logic [NUM_CTX-1:0] mem_rsp_valid;
  logic [NUM_CTX-1:0] cand_valid;
  logic [NUM_CTX-1:0] cand_ready;
  gc_cand_t [NUM_CTX-1:0] cand;

  // done stage outputs
  logic done_valid_r;
  sched_done_t done_r;
  gc_job_ctx_t done_ctx;
  logic done_take;
  logic done_status_good;
  logic done_crc_good;
  logic [31:0] done_crc;
  logic done_oob_failed;

  // victim contexts and their die walks
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    mft_gc_victim #(
        .CONTEXT(1'(c))
    ) u_victim (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_cfg          (i_cfg),
        .i_running      (i_running),
        .i_free_count   (i_free_count),
        .i_host_placed  (i_host_placed),
        .i_recount_busy (i_recount_busy),
        .i_durable_slow (i_durable_slow),
        .i_maint_valid  (i_maint_valid),
        .o_maint_ready  (maint_ready[c]),
        .i_maint        (i_maint),
        .o_vreq_valid   (vreq_valid[c]),
        .i_vreq_ready   (vreq_ready[c]),
        .o_vreq         (vreq[c]),
        .i_vrsp_valid   (vrsp_valid[c]),
        .i_vrsp         (i_victim_rsp),
        .o_cmd_valid    (cmd_valid[c]),
        .i_cmd_ready    (cmd_ready[c]),
        .o_cmd          (cmd[c]),
        .i_cmd_rsp_valid(cmd_rsp_valid[c]),
        .i_cmd_rsp      (i_sb_cmd_rsp),
        .o_jbar_valid   (jbar_valid[c]),
        .i_jbar_ready   (jbar_ready[c]),
        .i_jbar_done    (jbar_done[c]),
        .o_epoch_req    (epoch_req[c]),
        .i_epoch_ack    (epoch_ack[c]),
        .o_gen_req      (gen_req[c]),
        .i_gen_clear    (gen_clear[c]),
        .o_scan_start   (scan_start[c]),
        .o_scan_erase   (scan_erase[c]),
        .o_sb           (victim_sb[c]),
        .i_scan_busy    (scan_busy[c]),
        .i_check_idle   (check_idle[c]),
        .i_offer_idle   (offer_idle[c]),
        .i_resolve_idle (resolve_idle[c]),
        .i_erase_issued (erase_issued[c]),
        .i_erase_done   (erase_done[c]),
        .i_erase_fail   (erase_fail[c]),
        .o_seal         (seal[c]),
        .o_log_valid    (park_log_valid[c]),
        .i_log_ready    (park_log_ready[c]),
        .o_taken        (taken[c]),
        .o_victim       (victim[c]),
        .o_active       (active[c])
    );

    mft_gc_scan #(
        .CONTEXT   (1'(c)),
        .BEAT_DEPTH(BEAT_DEPTH),
        .OOB_DEPTH (OOB_DEPTH)
    ) u_scan (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_cfg             (i_cfg),
        .i_start           (scan_start[c]),
        .i_erase           (scan_erase[c]),
        .i_sb              (victim_sb[c]),
        .o_busy            (scan_busy[c]),
        .o_erase_issued    (erase_issued[c]),
        .o_blk_req_valid   (blk_req_valid[c]),
        .i_blk_req_ready   (blk_req_ready[c]),
        .o_blk_req_sb      (blk_req_sb[c]),
        .o_blk_req_die     (blk_req_die[c]),
        .i_blk_rsp_valid   (blk_rsp_valid[c]),
        .i_blk_rsp         (i_blk_rsp),
        .o_job_valid       (scan_job_valid[c]),
        .i_job_ready       (scan_job_ready[c]),
        .o_job             (scan_job[c]),
        .i_sum_done_valid  (sum_done_valid[c]),
        .i_sum_done_slot   (done_ctx.index[SUM_W-1:0]),
        .i_sum_done_ok     (done_status_good && done_crc_good && done_r.oob.kind == KIND_SUMMARY),
        .i_oob_done_valid  (oob_done_valid[c]),
        .i_oob_done_ok     (done_status_good && done_crc_good),
        .i_oob_done_failed (done_oob_failed),
        .i_oob_done_attempt(done_ctx.index[OOB_TRY_W-1:0]),
        .i_oob_done        (done_r.oob),
        .i_oob_done_ppa    (done_r.ppa),
        .o_mem_rd_req_valid(mem_req_valid[c]),
        .i_mem_rd_req_ready(mem_req_ready[c]),
        .o_mem_rd_req      (mem_req[c]),
        .i_mem_rd_rsp_valid(mem_rsp_valid[c]),
        .i_mem_rd_rsp      (i_mem_rd_rsp),
        .o_cand_valid      (cand_valid[c]),
        .i_cand_ready      (cand_ready[c]),
        .o_cand            (cand[c])
    );
  end

  assign o_maint_ready = maint_ready[CTX_MAINT];

  // channels shared by both contexts
  mft_gc_share u_share (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_vreq_valid      (vreq_valid),
      .o_vreq_ready      (vreq_ready),
      .i_vreq            (vreq),
      .o_vrsp_valid      (vrsp_valid),
      .i_cmd_valid       (cmd_valid),
      .o_cmd_ready       (cmd_ready),
      .i_cmd             (cmd),
      .o_cmd_rsp_valid   (cmd_rsp_valid),
      .i_blk_valid       (blk_req_valid),
      .o_blk_ready       (blk_req_ready),
      .i_blk_sb          (blk_req_sb),
      .i_blk_die         (blk_req_die),
      .o_blk_rsp_valid   (blk_rsp_valid),
      .i_jbar_valid      (jbar_valid),
      .o_jbar_ready      (jbar_ready),
      .o_jbar_done       (jbar_done),
      .i_epoch_req       (epoch_req),
      .o_epoch_ack       (epoch_ack),
      .o_victim_req_valid(o_victim_req_valid),
      .i_victim_req_ready(i_victim_req_ready),
      .o_victim_req      (o_victim_req),
      .i_victim_rsp_valid(i_victim_rsp_valid),
      .o_sb_cmd_valid    (o_sb_cmd_valid),
      .i_sb_cmd_ready    (i_sb_cmd_ready),
      .o_sb_cmd          (o_sb_cmd),
      .i_sb_cmd_rsp_valid(i_sb_cmd_rsp_valid),
      .o_blk_req_valid   (o_blk_req_valid),
      .i_blk_req_ready   (i_blk_req_ready),
      .o_blk_req_sb      (o_blk_req_sb),
      .o_blk_req_die     (o_blk_req_die),
      .i_blk_rsp_valid   (i_blk_rsp_valid),
      .o_jbar_valid      (o_jbar_valid),
      .i_jbar_ready      (i_jbar_ready),
      .i_jbar_done_valid (i_jbar_done_valid),
      .o_jbar_done_ready (o_jbar_done_ready),
      .o_epoch_flip      (o_epoch_flip),
      .i_epoch_drained   (i_epoch_drained)
  );

  // translation checks
  logic live_valid;
  logic live_ready;
  gc_live_t live;
  logic cas_valid;
  logic cas_ready;
  gc_cas_t cas;
  logic cas_done_valid;
  logic cas_done_ready;
  index_t cas_done_index;

  mft_gc_check #(
      .CHECK_TAGS(CHECK_TAGS),
      .GC_HANDLES(GC_HANDLES)
  ) u_check (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cand_valid    (cand_valid),
      .o_cand_ready    (cand_ready),
      .i_cand          (cand),
      .i_cas_valid     (cas_valid),
      .o_cas_ready     (cas_ready),
      .i_cas           (cas),
      .o_xreq_valid    (o_xreq_valid),
      .i_xreq_ready    (i_xreq_ready),
      .o_xreq          (o_xreq),
      .i_xrsp_valid    (i_xrsp_valid),
      .i_xrsp          (i_xrsp),
      .o_live_valid    (live_valid),
      .i_live_ready    (live_ready),
      .o_live          (live),
      .o_cas_done_valid(cas_done_valid),
      .i_cas_done_ready(cas_done_ready),
      .o_cas_done_index(cas_done_index),
      .o_idle          (check_idle)
  );

  // relocation
  logic reloc_job_valid;
  logic reloc_job_ready;
  sched_job_t reloc_job;
  logic read_done_valid;
  logic policy_offered;
  logic reloc_log_valid;
  logic reloc_log_ready;
  lba_t reloc_log_lba;
  ppa_t reloc_log_ppa;

  mft_gc_reloc #(
      .GC_HANDLES(GC_HANDLES)
  ) u_reloc (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (i_cfg),
      .i_running          (i_running),
      .i_hal_valid        (i_hal_valid),
      .o_hal_ready        (o_hal_ready),
      .i_hal_handle       (i_hal_handle),
      .i_live_valid       (live_valid),
      .o_live_ready       (live_ready),
      .i_live             (live),
      .o_job_valid        (reloc_job_valid),
      .i_job_ready        (reloc_job_ready),
      .o_job              (reloc_job),
      .i_read_done_valid  (read_done_valid),
      .i_read_done_index  (done_ctx.index),
      .i_read_done_ok     (done_status_good && done_crc_good),
      .i_read_done_lba    (done_r.oob.lba),
      .i_read_done_ppa    (done_r.ppa),
      .o_stream_slot_valid(o_stream_slot_valid),
      .i_stream_slot_ready(i_stream_slot_ready),
      .o_stream_slot      (o_stream_slot),
      .o_policy_offered   (policy_offered),
      .o_starved          (o_reloc_starved),
      .i_stream_done_valid(i_stream_done_valid),
      .o_stream_done_ready(o_stream_done_ready),
      .i_stream_done      (i_stream_done),
      .o_cas_valid        (cas_valid),
      .i_cas_ready        (cas_ready),
      .o_cas              (cas),
      .i_cas_done_valid   (cas_done_valid),
      .o_cas_done_ready   (cas_done_ready),
      .i_cas_done_index   (cas_done_index),
      .o_log_valid        (reloc_log_valid),
      .i_log_ready        (reloc_log_ready),
      .o_log_lba          (reloc_log_lba),
      .o_log_ppa          (reloc_log_ppa),
      .i_gen_req          (gen_req),
      .o_gen_clear        (gen_clear),
      .o_offer_idle       (offer_idle),
      .o_resolve_idle     (resolve_idle)
  );

  // pacing of host writes against the policy victim
  mft_gc_pace u_pace (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_free_count    (i_free_count),
      .i_taken         (taken[CTX_POLICY]),
      .i_valid         (i_victim_rsp.valid),
      .i_capacity      (i_victim_rsp.capacity),
      .i_active        (active[CTX_POLICY]),
      .i_host_placed   (i_host_placed),
      .i_policy_offered(policy_offered),
      .o_host_hold     (o_host_hold)
  );

  // scheduler jobs, round robin over both die walks and the relocation reads
  logic [NUM_CTX:0] job_want;
  logic [NUM_CTX:0] job_gnt;
  logic [$clog2(NUM_CTX+1)-1:0] job_idx;
  logic job_room;
  logic job_go;

  assign job_want = {reloc_job_valid, scan_job_valid};
  assign job_go   = job_room && job_want != '0;

  mft_rr_arb #(
      .N(NUM_CTX + 1)
  ) u_job_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (job_want),
      .i_advance(job_go),
      .o_gnt    (job_gnt),
      .o_gnt_idx(job_idx)
  );

  assign scan_job_ready  = job_room ? job_gnt[NUM_CTX-1:0] : '0;
  assign reloc_job_ready = job_room && job_gnt[NUM_CTX];

  mft_fifo #(
      .WIDTH($bits(sched_job_t)),
      .DEPTH(2)
  ) u_job_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(job_go),
      .o_ready(job_room),
      .i_data (job_gnt[NUM_CTX] ? reloc_job : scan_job[job_idx[0]]),
      .o_valid(o_job_valid),
      .i_ready(i_job_ready),
      .o_data (o_job),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // completions, registered and checked once
  logic erase_log_ready;
  logic done_erase;

  assign done_ctx = gc_job_ctx_t'(done_r.ctx);
  assign done_status_good = status_good(done_r.status);
  assign done_crc_good = done_crc == done_r.oob.crc;
  assign done_erase = done_ctx.kind == JOB_ERASE;

  // An OOB of all ones is an erased slot, and any other OOB that fails its CRC is read again.
  assign done_oob_failed = done_r.status == CST_UNCORRECTABLE ||
      (done_status_good && !done_crc_good && done_r.oob != '1);

  assign done_take = done_valid_r && (!done_erase || done_status_good || erase_log_ready);
  assign o_done_ready = !done_valid_r || done_take;

  mft_crc32c #(
      .BYTES(OOB_CRC_BYTES)
  ) u_crc (
      .i_data(done_r.oob[8*OOB_CRC_BYTES-1:0]),
      .o_crc (done_crc)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else if (o_done_ready) begin
      done_valid_r <= i_done_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_done_ready && i_done_valid) begin
      done_r <= i_done;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      sum_done_valid[c] = done_take && done_ctx.kind == JOB_SUMMARY && done_ctx.ctx == 1'(c);
      oob_done_valid[c] = done_take && done_ctx.kind == JOB_OOB && done_ctx.ctx == 1'(c);
      erase_done[c] = done_take && done_erase && done_ctx.ctx == 1'(c);
      erase_fail[c] = erase_done[c] && !done_status_good;
    end
  end

  assign read_done_valid = done_take && done_ctx.kind == JOB_RELOC;

  // staging reads of both contexts
  logic mem_pick_r;
  logic mem_pick;
  logic mem_room;
  logic mem_go;

  assign mem_pick = (mem_req_valid[CTX_MAINT] && mem_pick_r) || !mem_req_valid[CTX_POLICY];
  assign mem_go = mem_room && mem_req_valid != '0;
  assign mem_req_ready[CTX_POLICY] = mem_go && !mem_pick;
  assign mem_req_ready[CTX_MAINT] = mem_go && mem_pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_pick_r <= 1'b0;
    end else if (mem_go) begin
      mem_pick_r <= !mem_pick;
    end
  end

  mft_fifo #(
      .WIDTH($bits(mem_rd_req_t)),
      .DEPTH(2)
  ) u_mem_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mem_go),
      .o_ready(mem_room),
      .i_data (mem_req[mem_pick]),
      .o_valid(o_mem_rd_req_valid),
      .i_ready(i_mem_rd_req_ready),
      .o_data (o_mem_rd_req),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign mem_rsp_valid[CTX_POLICY] = i_mem_rd_rsp_valid &&
      i_mem_rd_rsp.tag[MEM_TAG_W-1] == 1'(CTX_POLICY);
  assign mem_rsp_valid[CTX_MAINT] = i_mem_rd_rsp_valid &&
      i_mem_rd_rsp.tag[MEM_TAG_W-1] == 1'(CTX_MAINT);

  // relocation seal
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_seal_reloc <= 1'b0;
    end else begin
      o_seal_reloc <= seal != '0;
    end
  end

  // error log: erase failures, relocation reads, parked victims, unreadable slots
  logic log_room;
  logic log_push;
  log_entry_t log_in;
  logic erase_log;

  assign erase_log = done_valid_r && done_erase && !done_status_good;
  assign erase_log_ready = log_room;
  assign reloc_log_ready = log_room && !erase_log;
  assign park_log_ready[CTX_POLICY] = log_room && !erase_log && !reloc_log_valid;
  assign park_log_ready[CTX_MAINT] = log_room && !erase_log && !reloc_log_valid &&
      !park_log_valid[CTX_POLICY];
  assign log_push = log_room && (erase_log || reloc_log_valid || park_log_valid != '0);

  always_comb begin
    log_in = '0;
    log_in.source = SRC_GC;
    if (erase_log) begin
      log_in.code = LOG_ERASE_FAIL;
      log_in.ppa  = done_r.ppa;
    end else if (reloc_log_valid) begin
      log_in.code = LOG_RELOC_UNCORRECTABLE;
      log_in.lba  = reloc_log_lba;
      log_in.ppa  = reloc_log_ppa;
    end else begin
      log_in.code = LOG_PARKED;
      log_in.ppa  = 32'(park_log_valid[CTX_POLICY] ? victim[CTX_POLICY].sb : victim[CTX_MAINT].sb);
    end
  end

  mft_fifo #(
      .WIDTH(LOG_W),
      .DEPTH(2)
  ) u_log_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(log_push),
      .o_ready(log_room),
      .i_data (log_in),
      .o_valid(o_log_valid),
      .i_ready(i_log_ready),
      .o_data (o_log),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  logic unused_bits;
  assign unused_bits = ^{done_r, job_idx};

  // checks
  a_done_ours :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_valid_r |->
      done_ctx.reserved >> SB_W == '0 && (done_ctx.kind == JOB_ERASE || done_ctx.reserved == '0));
  a_hold_needs_victim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_host_hold |-> $past(
      active[CTX_POLICY]
  ));

endmodule
