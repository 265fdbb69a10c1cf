module mft_journal
  import mft_pkg::*;
  import mft_place_pkg::*;
  import mft_journal_pkg::*;
  import mft_journal_ckpt_pkg::anchor_load_t;
#(
    parameter int unsigned STAGE_DEPTH = 8
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  mft_cfg_t      i_cfg,
    // record sources
    input  logic          i_result_valid,
    output logic          o_result_ready,
    input  xlate_result_t i_result,
    input  logic          i_sb_event_valid,
    output logic          o_sb_event_ready,
    input  logic          i_sb_event_close,
    input  sb_t           i_sb_event_sb,
    input  stream_e       i_sb_event_stream,
    input  seq_t          i_sb_event_stamp,
    input  logic          i_jevent_valid,
    output logic          o_jevent_ready,
    input  jevent_t       i_jevent,

    // superblock naming
    input  logic i_name_req_valid,
    output logic o_name_req_ready,
    input  sb_t  i_name_req,
    output logic o_named_valid,
    input  logic i_named_ready,
    output sb_t  o_named,
    output logic o_named_meta,

    // barriers and forced pages
    input  logic i_jbar_valid,
    output logic o_jbar_ready,
    output logic o_jbar_done_valid,
    input  logic i_jbar_done_ready,
    input  logic i_jforce_valid,
    output logic o_jforce_ready,
    input  seq_t i_jforce_seq,

    // placement state
    input  seq_t i_slow,
    input  seq_t i_seq_head,
    output seq_t o_durable_slow,

    // free pool level
    input logic [SB_W:0] i_free_count,

    // metadata slots
    output logic         o_meta_slot_valid,
    input  logic         i_meta_slot_ready,
    output stream_slot_t o_meta_slot,
    input  logic         i_meta_done_valid,
    output logic         o_meta_done_ready,
    input  stream_done_t i_meta_done,
    output logic         o_seal_meta,

    // format and rebuild
    input  logic                      i_format_done,
    input  logic                      i_anchor_format_valid,
    output logic                      o_anchor_fail,
    input  logic                      i_run,
    input  logic                      i_restart_valid,
    input  jpage_t                    i_restart_oldest,
    input  jpage_t                    i_restart_raise,
    input  seq_t                      i_restart_floor,
    input  logic                      i_anchor_load_valid,
    input  anchor_load_t              i_anchor_load,
    input  logic                      i_anchor_gen_valid,
    output logic                      o_anchor_gen_ready,
    input  logic         [JGEN_W-1:0] i_anchor_gen_generation,
    input  jpage_t                    i_anchor_gen_page,
    output logic                      o_anchor_gen_done,
    input  logic                      i_gen_valid,
    output logic                      o_gen_ready,
    input  jgen_t                     i_gen,
    input  logic                      i_hold_end_valid,
    output logic                      o_hold_end_ready,

    // superblock-table snapshot reads of the block manager
    output logic         o_sbt_req_valid,
    input  logic         i_sbt_req_ready,
    output sb_t          o_sbt_req_sb,
    input  logic         i_sbt_rsp_valid,
    input  sb_snapshot_t i_sbt_rsp,

    // erase jobs of the anchor blocks and truncated superblocks, client SC_JOURNAL
    output logic        o_job_valid,
    input  logic        i_job_ready,
    output sched_job_t  o_job,
    input  logic        i_done_valid,
    output logic        o_done_ready,
    input  sched_done_t i_done,

    // truncated superblocks into the free pool
    output logic o_free_push_valid,
    input  logic i_free_push_ready,
    output sb_t  o_free_push,

    // erase failures and retirements of truncation, to the error handler
    output logic          o_trunc_report_valid,
    input  logic          i_trunc_report_ready,
    output erase_report_t o_trunc_report,

    // remap reads of the anchor sub-module
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,

    // table walks of the checkpoint rounds, client XC_JOURNAL
    output logic       o_xreq_valid,
    input  logic       i_xreq_ready,
    output xlate_req_t o_xreq,
    input  logic       i_xrsp_valid,
    input  xlate_rsp_t i_xrsp,

    // staging, snapshot and anchor writes
    output logic        o_mem_wr_req_valid,
    input  logic        i_mem_wr_req_ready,
    output mem_wr_req_t o_mem_wr_req,
    input  logic        i_mem_wr_rsp_valid,
    input  mem_wr_rsp_t i_mem_wr_rsp,

    // error log
    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log
);

  // between the core and the sub-modules
  logic ckpt_rec_valid;
  logic ckpt_rec_ready;
  jckpt_rec_t ckpt_rec;
  logic ckpt_slot_valid;
  logic ckpt_slot_ready;
  jmeta_slot_t ckpt_slot;
  logic ckpt_want_valid;
  jpage_t ckpt_want_page;
  logic ckpt_done_valid;
  jmeta_done_t ckpt_done;
  logic anchor_slot_valid;
  logic anchor_slot_ready;
  stream_slot_t anchor_slot;
  logic anchor_done_valid;
  stream_done_t anchor_done;
  logic anchor_named_valid;
  sb_t anchor_named;
  logic meta_open_valid;
  sb_t meta_open_sb;
  logic page_durable_valid;
  jmeta_done_t page_durable;
  jpage_t page_open;
  jpage_t durable_pages;
  jpage_t oldest_live;
  seq_t dealloc_floor;
  jpage_t anchor_oldest;
  logic restart_wait_r;
  logic [JGEN_W-1:0] generation;
  logic sub_wr_valid;
  logic sub_wr_ready;
  mem_wr_req_t sub_wr;
  logic sub_wr_rsp_valid;
  mem_wr_rsp_t sub_wr_rsp;
  logic ckpt_mem_valid;
  logic ckpt_mem_ready;
  mem_wr_req_t ckpt_mem;
  logic anchor_mem_valid;
  logic anchor_mem_ready;
  mem_wr_req_t anchor_mem;
  logic core_log_valid;
  logic core_log_ready;
  log_entry_t core_log;
  logic anchor_log_valid;
  logic anchor_log_ready;
  log_entry_t anchor_log;

  // journal core
  mft_journal_core #(
      .STAGE_DEPTH(STAGE_DEPTH)
  ) u_core (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cfg               (i_cfg),
      .i_result_valid      (i_result_valid),
      .o_result_ready      (o_result_ready),
      .i_result            (i_result),
      .i_sb_event_valid    (i_sb_event_valid),
      .o_sb_event_ready    (o_sb_event_ready),
      .i_sb_event_close    (i_sb_event_close),
      .i_sb_event_sb       (i_sb_event_sb),
      .i_sb_event_stream   (i_sb_event_stream),
      .i_sb_event_stamp    (i_sb_event_stamp),
      .i_jevent_valid      (i_jevent_valid),
      .o_jevent_ready      (o_jevent_ready),
      .i_jevent            (i_jevent),
      .i_name_req_valid    (i_name_req_valid),
      .o_name_req_ready    (o_name_req_ready),
      .i_name_req          (i_name_req),
      .o_named_valid       (o_named_valid),
      .i_named_ready       (i_named_ready),
      .o_named             (o_named),
      .o_named_meta        (o_named_meta),
      .i_jbar_valid        (i_jbar_valid),
      .o_jbar_ready        (o_jbar_ready),
      .o_jbar_done_valid   (o_jbar_done_valid),
      .i_jbar_done_ready   (i_jbar_done_ready),
      .i_jforce_valid      (i_jforce_valid),
      .o_jforce_ready      (o_jforce_ready),
      .i_jforce_seq        (i_jforce_seq),
      .i_slow              (i_slow),
      .i_seq_head          (i_seq_head),
      .o_durable_slow      (o_durable_slow),
      .o_dealloc_floor     (dealloc_floor),
      .o_meta_slot_valid   (o_meta_slot_valid),
      .i_meta_slot_ready   (i_meta_slot_ready),
      .o_meta_slot         (o_meta_slot),
      .i_meta_done_valid   (i_meta_done_valid),
      .o_meta_done_ready   (o_meta_done_ready),
      .i_meta_done         (i_meta_done),
      .o_seal_meta         (o_seal_meta),
      .i_gen_valid         (i_gen_valid),
      .o_gen_ready         (o_gen_ready),
      .i_gen               (i_gen),
      .i_hold_end_valid    (i_hold_end_valid),
      .o_hold_end_ready    (o_hold_end_ready),
      .i_ckpt_rec_valid    (ckpt_rec_valid),
      .o_ckpt_rec_ready    (ckpt_rec_ready),
      .i_ckpt_rec          (ckpt_rec),
      .i_ckpt_slot_valid   (ckpt_slot_valid),
      .o_ckpt_slot_ready   (ckpt_slot_ready),
      .i_ckpt_slot         (ckpt_slot),
      .i_ckpt_want_valid   (ckpt_want_valid),
      .i_ckpt_want_page    (ckpt_want_page),
      .o_ckpt_done_valid   (ckpt_done_valid),
      .o_ckpt_done         (ckpt_done),
      .i_anchor_slot_valid (anchor_slot_valid),
      .o_anchor_slot_ready (anchor_slot_ready),
      .i_anchor_slot       (anchor_slot),
      .o_anchor_done_valid (anchor_done_valid),
      .o_anchor_done       (anchor_done),
      .i_anchor_named_valid(anchor_named_valid),
      .i_anchor_named      (anchor_named),
      .o_meta_open_valid   (meta_open_valid),
      .o_meta_open_sb      (meta_open_sb),
      .o_page_durable_valid(page_durable_valid),
      .o_page_durable      (page_durable),
      .o_meta_tap_valid    (),
      .o_meta_tap          (),
      .o_page_sealed       (),
      .o_page_open         (page_open),
      .o_durable_pages     (durable_pages),
      .o_generation        (generation),
      .i_sub_wr_valid      (sub_wr_valid),
      .o_sub_wr_ready      (sub_wr_ready),
      .i_sub_wr            (sub_wr),
      .o_sub_wr_rsp_valid  (sub_wr_rsp_valid),
      .o_sub_wr_rsp        (sub_wr_rsp),
      .o_mem_wr_req_valid  (o_mem_wr_req_valid),
      .i_mem_wr_req_ready  (i_mem_wr_req_ready),
      .o_mem_wr_req        (o_mem_wr_req),
      .i_mem_wr_rsp_valid  (i_mem_wr_rsp_valid),
      .i_mem_wr_rsp        (i_mem_wr_rsp),
      .o_log_valid         (core_log_valid),
      .i_log_ready         (core_log_ready),
      .o_log               (core_log)
  );

  // checkpoint rounds
  mft_journal_ckpt u_ckpt (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_restart_valid   (i_format_done || i_restart_valid),
      .i_restart_rebuild (!i_format_done),
      .i_restart_oldest  (i_format_done ? '0 : i_restart_oldest),
      .i_restart_raise   (i_format_done ? '0 : i_restart_raise),
      .i_restart_floor   (i_restart_floor),
      .i_run             (i_run),
      .i_pool_low        (i_free_count <= i_cfg.reserve),
      .i_open_page       (page_open),
      .i_durable_pages   (durable_pages),
      .i_durable_slow    (o_durable_slow),
      .i_dealloc_floor   (dealloc_floor),
      .o_oldest_live     (oldest_live),
      .o_busy            (),
      .o_seal_want_valid (ckpt_want_valid),
      .o_seal_want_page  (ckpt_want_page),
      .o_rec_valid       (ckpt_rec_valid),
      .i_rec_ready       (ckpt_rec_ready),
      .o_rec             (ckpt_rec),
      .o_xreq_valid      (o_xreq_valid),
      .i_xreq_ready      (i_xreq_ready),
      .o_xreq            (o_xreq),
      .i_xrsp_valid      (i_xrsp_valid),
      .i_xrsp            (i_xrsp),
      .o_slot_valid      (ckpt_slot_valid),
      .i_slot_ready      (ckpt_slot_ready),
      .o_slot            (ckpt_slot),
      .i_slot_done_valid (ckpt_done_valid),
      .i_slot_done       (ckpt_done),
      .o_sbt_req_valid   (o_sbt_req_valid),
      .i_sbt_req_ready   (i_sbt_req_ready),
      .o_sbt_req_sb      (o_sbt_req_sb),
      .i_sbt_rsp_valid   (i_sbt_rsp_valid),
      .i_sbt_rsp         (i_sbt_rsp),
      .o_mem_wr_req_valid(ckpt_mem_valid),
      .i_mem_wr_req_ready(ckpt_mem_ready),
      .o_mem_wr_req      (ckpt_mem),
      .i_mem_wr_rsp_valid(sub_wr_rsp_valid && sub_wr_rsp.tag == 8'h80),
      .i_mem_wr_rsp      (sub_wr_rsp)
  );

  // The checkpoint unit comes out of a power cut with oldest J 0 and takes the replayed J only at
  // the restart, after rebuild's first record. Records and truncation use the J of the rebuild
  // from its load on, so that record never lists a J below the pages still to be replayed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_wait_r <= 1'b0;
    end else if (i_format_done || i_restart_valid) begin
      restart_wait_r <= 1'b0;
    end else if (i_anchor_load_valid && i_anchor_load.kind == mft_journal_ckpt_pkg::LOAD_STATE) begin
      restart_wait_r <= 1'b1;
    end
  end

  assign anchor_oldest = restart_wait_r ? i_restart_oldest : oldest_live;

  // no truncation from a rebuild's load until its hold has ended
  // The superblock states restore every loaded chain superblock late in the rebuild, after which
  // a truncated one would be taken out of the free pool again, so a loaded entry whose own stamp
  // is already at or below J waits for the end of the hold.
  logic trunc_hold_r;
  logic hold_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trunc_hold_r <= 1'b0;
      hold_seen_r  <= 1'b0;
    end else if (i_format_done) begin
      trunc_hold_r <= 1'b0;
      hold_seen_r  <= 1'b0;
    end else if (i_anchor_load_valid && i_anchor_load.kind == mft_journal_ckpt_pkg::LOAD_STATE) begin
      trunc_hold_r <= 1'b1;
      hold_seen_r  <= 1'b0;
    end else if (trunc_hold_r && &dealloc_floor) begin
      hold_seen_r <= 1'b1;
    end else if (hold_seen_r) begin
      trunc_hold_r <= 1'b0;
      hold_seen_r  <= 1'b0;
    end
  end

  // anchor and truncation
  mft_journal_anchor u_anchor (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cfg               (i_cfg),
      .i_format_valid      (i_anchor_format_valid),
      .i_format_generation (generation),
      .i_load_valid        (i_anchor_load_valid),
      .i_load              (i_anchor_load),
      .o_fail              (o_anchor_fail),
      .i_gen_valid         (i_anchor_gen_valid),
      .o_gen_ready         (o_anchor_gen_ready),
      .i_gen_generation    (i_anchor_gen_generation),
      .i_gen_page          (i_anchor_gen_page),
      .o_gen_done          (o_anchor_gen_done),
      .i_meta_open_valid   (meta_open_valid),
      .i_meta_open_sb      (meta_open_sb),
      .o_named_valid       (anchor_named_valid),
      .o_named_sb          (anchor_named),
      .i_trunc_hold        (trunc_hold_r),
      .i_oldest_live       (anchor_oldest),
      .i_open_page         (page_open),
      .i_page_durable_valid(page_durable_valid),
      .i_page_durable      (page_durable),
      .i_ckpt_done_valid   (ckpt_done_valid),
      .i_ckpt_done         (ckpt_done),
      .o_slot_valid        (anchor_slot_valid),
      .i_slot_ready        (anchor_slot_ready),
      .o_slot              (anchor_slot),
      .i_slot_done_valid   (anchor_done_valid),
      .i_slot_done         (anchor_done),
      .o_job_valid         (o_job_valid),
      .i_job_ready         (i_job_ready),
      .o_job               (o_job),
      .i_done_valid        (i_done_valid),
      .o_done_ready        (o_done_ready),
      .i_done              (i_done),
      .o_mem_rd_req_valid  (o_mem_rd_req_valid),
      .i_mem_rd_req_ready  (i_mem_rd_req_ready),
      .o_mem_rd_req        (o_mem_rd_req),
      .i_mem_rd_rsp_valid  (i_mem_rd_rsp_valid),
      .i_mem_rd_rsp        (i_mem_rd_rsp),
      .o_mem_wr_req_valid  (anchor_mem_valid),
      .i_mem_wr_req_ready  (anchor_mem_ready),
      .o_mem_wr_req        (anchor_mem),
      .i_mem_wr_rsp_valid  (sub_wr_rsp_valid && sub_wr_rsp.tag == 8'h81),
      .i_mem_wr_rsp        (sub_wr_rsp),
      .o_free_push_valid   (o_free_push_valid),
      .i_free_push_ready   (i_free_push_ready),
      .o_free_push         (o_free_push),
      .o_report_valid      (o_trunc_report_valid),
      .i_report_ready      (i_trunc_report_ready),
      .o_report            (o_trunc_report),
      .o_log_valid         (anchor_log_valid),
      .i_log_ready         (anchor_log_ready),
      .o_log               (anchor_log),
      .o_busy              ()
  );

  // writes of the sub-modules, the checkpoint first, held while a write waits
  logic sub_pick_anchor;
  logic sub_hold_r;
  logic sub_hold_anchor_r;

  assign sub_pick_anchor = sub_hold_r ? sub_hold_anchor_r : anchor_mem_valid && !ckpt_mem_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sub_hold_r <= 1'b0;
      sub_hold_anchor_r <= 1'b0;
    end else begin
      sub_hold_r <= sub_wr_valid && !sub_wr_ready;
      sub_hold_anchor_r <= sub_pick_anchor;
    end
  end

  assign sub_wr_valid = sub_pick_anchor ? anchor_mem_valid : ckpt_mem_valid;
  assign sub_wr = sub_pick_anchor ? anchor_mem : ckpt_mem;
  assign ckpt_mem_ready = !sub_pick_anchor && sub_wr_ready;
  assign anchor_mem_ready = sub_pick_anchor && sub_wr_ready;

  // error log of the core and the anchor, the anchor first, held while an entry waits
  logic log_pick_anchor;
  logic log_hold_r;
  logic log_hold_anchor_r;

  assign log_pick_anchor = log_hold_r ? log_hold_anchor_r : anchor_log_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_hold_r <= 1'b0;
      log_hold_anchor_r <= 1'b0;
    end else begin
      log_hold_r <= o_log_valid && !i_log_ready;
      log_hold_anchor_r <= log_pick_anchor;
    end
  end

  assign o_log_valid = log_pick_anchor ? anchor_log_valid : core_log_valid;
  assign o_log = log_pick_anchor ? anchor_log : core_log;
  assign anchor_log_ready = log_pick_anchor && i_log_ready;
  assign core_log_ready = !log_pick_anchor && i_log_ready;

  a_sub_wr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sub_wr_valid && !sub_wr_ready |=> sub_wr_valid && $stable(
      sub_wr
  ));
  a_log_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_log_valid && !i_log_ready |=> o_log_valid && $stable(
      o_log
  ));
  a_anchor_oldest_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_format_done && !(i_anchor_load_valid && i_anchor_load.kind == mft_journal_ckpt_pkg::LOAD_STATE) &&
      (!restart_wait_r || i_restart_valid) |=> anchor_oldest >= $past(
      anchor_oldest
  ));

endmodule
