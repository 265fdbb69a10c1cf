module mft_place
  import mft_pkg::*;
  import mft_place_pkg::*;
#(
    parameter bit          HOT_COLD       = 1'b1,
    parameter int unsigned GROUPS         = NUM_GROUPS,
    parameter int unsigned HOLDERS        = 256,
    parameter int unsigned CLASSIFY_DEPTH = 64
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // host writes and deallocates from the hazard table
    input  logic        i_punit_valid,
    output logic        o_punit_ready,
    input  place_unit_t i_punit,

    // host pacing
    input  logic i_host_hold,
    output logic o_host_placed,
    input  logic i_seq_wait,

    // relocation and metadata slots
    input  logic                           i_reloc_slot_valid,
    output logic                           o_reloc_slot_ready,
    input  stream_slot_t                   i_reloc_slot,
    input  logic                           i_meta_slot_valid,
    output logic                           o_meta_slot_ready,
    input  stream_slot_t                   i_meta_slot,
    output logic                           o_stream_done_valid,
    input  logic                           i_stream_done_ready,
    output stream_done_t                   o_stream_done,
    input  logic         [NUM_STREAMS-1:0] i_seal_req,
    input  logic                           i_reloc_starved,

    // flush
    input  logic i_flush_valid,
    output logic o_flush_ready,
    input  tag_t i_flush,
    output logic o_flush_done_valid,
    input  logic i_flush_done_ready,
    output tag_t o_flush_done,
    output logic o_jforce_valid,
    input  logic i_jforce_ready,
    output seq_t o_jforce_seq,

    // acknowledge and hazard reports
    output logic         o_ack_valid,
    input  logic         i_ack_ready,
    output unit_done_t   o_ack,
    output logic         o_seq_report_valid,
    input  logic         i_seq_report_ready,
    output seq_report_t  o_seq_report,
    output logic         o_prog_report_valid,
    input  logic         i_prog_report_ready,
    output prog_report_t o_prog_report,
    input  logic         i_holder_release_valid,
    output logic         o_holder_release_ready,
    input  holder_t      i_holder_release,

    // failed host slots asking whether they are dropped
    output logic    o_drop_query_valid,
    input  logic    i_drop_query_ready,
    output hz_idx_t o_drop_query_idx,
    input  logic    i_drop_rsp_valid,
    input  logic    i_drop_rsp_drop,
    input  logic    i_drop_free_valid,
    output logic    o_drop_free_ready,
    input  handle_t i_drop_free_handle,

    // host write handles
    output logic    o_hfree_valid,
    input  logic    i_hfree_ready,
    output handle_t o_hfree_handle,

    // classifier lookups
    output logic       o_xreq_valid,
    input  logic       i_xreq_ready,
    output xlate_req_t o_xreq,
    input  logic       i_xrsp_valid,
    input  xlate_rsp_t i_xrsp,

    // block manager
    output logic                 o_sb_alloc_req_valid,
    input  logic                 i_sb_alloc_req_ready,
    output stream_e              o_sb_alloc_req,
    output logic                 o_sb_alloc_replace,
    input  logic                 i_sb_alloc_rsp_valid,
    output logic                 o_sb_alloc_rsp_ready,
    input  sb_t                  i_sb_alloc_rsp,
    output logic                 o_sb_event_valid,
    input  logic                 i_sb_event_ready,
    output logic                 o_sb_event_close,
    output sb_t                  o_sb_event_sb,
    output stream_e              o_sb_event_stream,
    output seq_t                 o_sb_event_stamp,
    output logic                 o_blk_req_valid,
    input  logic                 i_blk_req_ready,
    output sb_t                  o_blk_req_sb,
    output die_id_t              o_blk_req_die,
    input  logic                 i_blk_rsp_valid,
    input  die_blocks_t          i_blk_rsp,
    output logic                 o_sbinfo_req_valid,
    input  logic                 i_sbinfo_req_ready,
    output ppa_t                 o_sbinfo_req,
    input  logic                 i_sbinfo_rsp_valid,
    input  sb_info_t             i_sbinfo_rsp,
    input  logic        [SB_W:0] i_free_count,

    // superblock names from the journal
    output logic o_sb_name_req_valid,
    input  logic i_sb_name_req_ready,
    output sb_t  o_sb_name_req,
    input  logic i_sb_named_valid,
    output logic o_sb_named_ready,
    input  sb_t  i_sb_named,
    input  logic i_sb_named_meta,

    // die scheduler
    output logic        o_prog_job_valid,
    input  logic        i_prog_job_ready,
    output sched_job_t  o_prog_job,
    input  logic        i_prog_done_valid,
    output logic        o_prog_done_ready,
    input  sched_done_t i_prog_done,
    input  logic        i_grp_req_valid,
    output logic        o_grp_req_ready,
    input  group_t      i_grp_req,
    output logic        o_slot_valid,
    input  logic        i_slot_ready,
    output slot_op_t    o_slot,

    // summary staging writes
    output logic        o_mem_wr_req_valid,
    input  logic        i_mem_wr_req_ready,
    output mem_wr_req_t o_mem_wr_req,
    input  logic        i_mem_wr_rsp_valid,
    input  mem_wr_rsp_t i_mem_wr_rsp,

    // sequence numbers
    input  logic i_seq_set_valid,
    input  seq_t i_seq_set,
    output seq_t o_seq_head,
    output seq_t o_slow,

    // program failures to the error handler
    output logic       o_prog_fail_valid,
    input  logic       i_prog_fail_ready,
    output prog_fail_t o_prog_fail,

    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log,

    output logic o_ev_host_slot,
    output logic o_ev_reloc_slot,
    output logic o_ev_pad_slot,
    output logic o_ev_meta_slot
);

  localparam int unsigned SLOT_ADDR_W = $clog2(GROUPS * SLOTS_PER_GROUP);

  // hot/cold decision
  logic host_valid;
  logic host_ready;
  class_unit_t host_unit;
  seq_t seq_head;

  mft_place_classify #(
      .HOT_COLD(HOT_COLD),
      .PENDING (CLASSIFY_DEPTH)
  ) u_classify (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_seq_head        (seq_head),
      .i_punit_valid     (i_punit_valid),
      .o_punit_ready     (o_punit_ready),
      .i_punit           (i_punit),
      .o_unit_valid      (host_valid),
      .i_unit_ready      (host_ready),
      .o_unit            (host_unit),
      .o_xreq_valid      (o_xreq_valid),
      .i_xreq_ready      (i_xreq_ready),
      .o_xreq            (o_xreq),
      .i_xrsp_valid      (i_xrsp_valid),
      .i_xrsp            (i_xrsp),
      .o_sbinfo_req_valid(o_sbinfo_req_valid),
      .i_sbinfo_req_ready(i_sbinfo_req_ready),
      .o_sbinfo_req      (o_sbinfo_req),
      .i_sbinfo_rsp_valid(i_sbinfo_rsp_valid),
      .i_sbinfo_rsp      (i_sbinfo_rsp)
  );

  // streams, groups and sequence numbers
  logic seal_host;
  logic [1:0] seal_pending;
  logic hold_valid;
  logic hold_dealloc;
  fill_t hold_count;
  seq_t hold_seq;
  logic hold_ready;
  holder_t hold_holder;
  logic report_valid;
  logic report_ready;
  report_job_t report_job;
  logic stage_valid;
  logic stage_ready;
  stage_job_t stage_job;
  logic issue_valid;
  logic issue_ready;
  issue_job_t issue_job;
  logic anchor_valid;
  logic anchor_ready;
  logic slot_wr_en;
  logic [SLOT_ADDR_W-1:0] slot_wr_addr;
  place_slot_t slot_wr;
  logic meta_wr_en;
  group_t meta_wr_group;
  group_meta_t meta_wr;
  logic done_release_valid;
  group_release_t done_release;
  logic stage_release_valid;
  logic stage_release_ready;
  group_release_t stage_release;
  open_index_t [NUM_STREAMS-1:0] named_count;

  // re-placed slots of failed groups
  logic replace_valid;
  logic replace_ready;
  replace_slot_t replace;

  mft_place_core #(
      .GROUPS(GROUPS)
  ) u_core (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cfg                (i_cfg),
      .i_host_valid         (host_valid),
      .o_host_ready         (host_ready),
      .i_host_hold          (i_host_hold),
      .o_host_placed        (o_host_placed),
      .i_seq_wait           (i_seq_wait),
      .i_host               (host_unit),
      .i_reloc_valid        (i_reloc_slot_valid),
      .o_reloc_ready        (o_reloc_slot_ready),
      .i_reloc              (i_reloc_slot),
      .i_meta_valid         (i_meta_slot_valid),
      .o_meta_ready         (o_meta_slot_ready),
      .i_meta               (i_meta_slot),
      .i_replace_valid      (replace_valid),
      .o_replace_ready      (replace_ready),
      .i_replace            (replace),
      .i_seal_req           (i_seal_req),
      .i_reloc_starved      (i_reloc_starved),
      .i_seal_host          (seal_host),
      .o_seal_pending       (seal_pending),
      .i_seq_set_valid      (i_seq_set_valid),
      .i_seq_set            (i_seq_set),
      .o_seq_head           (seq_head),
      .o_hold_valid         (hold_valid),
      .o_hold_dealloc       (hold_dealloc),
      .o_hold_count         (hold_count),
      .o_hold_seq           (hold_seq),
      .i_hold_ready         (hold_ready),
      .i_hold_holder        (hold_holder),
      .o_report_valid       (report_valid),
      .i_report_ready       (report_ready),
      .o_report             (report_job),
      .o_stage_valid        (stage_valid),
      .i_stage_ready        (stage_ready),
      .o_stage              (stage_job),
      .o_issue_valid        (issue_valid),
      .i_issue_ready        (issue_ready),
      .o_issue              (issue_job),
      .o_anchor_valid       (anchor_valid),
      .i_anchor_ready       (anchor_ready),
      .o_slot_wr_en         (slot_wr_en),
      .o_slot_wr_addr       (slot_wr_addr),
      .o_slot_wr            (slot_wr),
      .o_meta_wr_en         (meta_wr_en),
      .o_meta_wr_group      (meta_wr_group),
      .o_meta_wr            (meta_wr),
      .i_done_release_valid (done_release_valid),
      .i_done_release       (done_release),
      .i_stage_release_valid(stage_release_valid),
      .o_stage_release_ready(stage_release_ready),
      .i_stage_release      (stage_release),
      .o_ack_valid          (o_ack_valid),
      .i_ack_ready          (i_ack_ready),
      .o_ack                (o_ack),
      .o_sb_alloc_req_valid (o_sb_alloc_req_valid),
      .i_sb_alloc_req_ready (i_sb_alloc_req_ready),
      .o_sb_alloc_req       (o_sb_alloc_req),
      .o_sb_alloc_replace   (o_sb_alloc_replace),
      .i_sb_alloc_rsp_valid (i_sb_alloc_rsp_valid),
      .o_sb_alloc_rsp_ready (o_sb_alloc_rsp_ready),
      .i_sb_alloc_rsp       (i_sb_alloc_rsp),
      .o_sb_event_valid     (o_sb_event_valid),
      .i_sb_event_ready     (i_sb_event_ready),
      .o_sb_event_close     (o_sb_event_close),
      .o_sb_event_sb        (o_sb_event_sb),
      .o_sb_event_stream    (o_sb_event_stream),
      .o_sb_event_stamp     (o_sb_event_stamp),
      .o_sb_name_req_valid  (o_sb_name_req_valid),
      .i_sb_name_req_ready  (i_sb_name_req_ready),
      .o_sb_name_req        (o_sb_name_req),
      .i_sb_named_valid     (i_sb_named_valid),
      .o_sb_named_ready     (o_sb_named_ready),
      .i_sb_named           (i_sb_named),
      .i_sb_named_meta      (i_sb_named_meta),
      .o_named_count        (named_count),
      .i_free_count         (i_free_count),
      .o_blk_req_valid      (o_blk_req_valid),
      .i_blk_req_ready      (i_blk_req_ready),
      .o_blk_req_sb         (o_blk_req_sb),
      .o_blk_req_die        (o_blk_req_die),
      .i_blk_rsp_valid      (i_blk_rsp_valid),
      .i_blk_rsp            (i_blk_rsp)
  );

  assign o_seq_head = seq_head;

  // S_low ring
  mft_place_ring #(
      .ENTRIES(HOLDERS)
  ) u_ring (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_hold_valid   (hold_valid),
      .i_hold_dealloc (hold_dealloc),
      .i_hold_count   (hold_count),
      .i_hold_seq     (hold_seq),
      .o_hold_ready   (hold_ready),
      .o_hold_holder  (hold_holder),
      .i_release_valid(i_holder_release_valid),
      .o_release_ready(o_holder_release_ready),
      .i_release      (i_holder_release),
      .i_seq_head     (seq_head),
      .o_slow         (o_slow)
  );

  mft_place_flush u_flush (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush_valid     (i_flush_valid),
      .o_flush_ready     (o_flush_ready),
      .i_flush           (i_flush),
      .o_flush_done_valid(o_flush_done_valid),
      .i_flush_done_ready(i_flush_done_ready),
      .o_flush_done      (o_flush_done),
      .o_jforce_valid    (o_jforce_valid),
      .i_jforce_ready    (i_jforce_ready),
      .o_jforce_seq      (o_jforce_seq),
      .o_seal_host       (seal_host),
      .i_seal_pending    (seal_pending),
      .i_seq_head        (seq_head),
      .i_slow            (o_slow)
  );

  // sequence reports
  mft_place_report #(
      .GROUPS(GROUPS)
  ) u_report (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_slot_wr_en      (slot_wr_en),
      .i_slot_wr_addr    (slot_wr_addr),
      .i_slot_wr_hz_idx  (slot_wr.aux[HZ_IDX_W-1:0]),
      .i_job_valid       (report_valid),
      .o_job_ready       (report_ready),
      .i_job             (report_job),
      .o_seq_report_valid(o_seq_report_valid),
      .i_seq_report_ready(i_seq_report_ready),
      .o_seq_report      (o_seq_report)
  );

  // summary staging
  logic summary_valid;
  logic summary_ready;
  issue_job_t summary_job;
  logic summary_done_valid;
  logic [1:0] summary_done_stream;
  die_id_t summary_done_die;
  logic stage_log_valid;
  logic stage_log_ready;
  log_entry_t stage_log;

  mft_place_stage #(
      .GROUPS(GROUPS)
  ) u_stage (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cfg                (i_cfg),
      .i_slot_wr_en         (slot_wr_en),
      .i_slot_wr_addr       (slot_wr_addr),
      .i_slot_wr_lba        (slot_wr.kind == 3'(KIND_DATA) ? slot_wr.lba : LBA_NONE),
      .i_job_valid          (stage_valid),
      .o_job_ready          (stage_ready),
      .i_job                (stage_job),
      .o_summary_valid      (summary_valid),
      .i_summary_ready      (summary_ready),
      .o_summary            (summary_job),
      .i_summary_done_valid (summary_done_valid),
      .i_summary_done_stream(summary_done_stream),
      .i_summary_done_die   (summary_done_die),
      .o_release_valid      (stage_release_valid),
      .i_release_ready      (stage_release_ready),
      .o_release            (stage_release),
      .o_mem_wr_req_valid   (o_mem_wr_req_valid),
      .i_mem_wr_req_ready   (i_mem_wr_req_ready),
      .o_mem_wr_req         (o_mem_wr_req),
      .i_mem_wr_rsp_valid   (i_mem_wr_rsp_valid),
      .i_mem_wr_rsp         (i_mem_wr_rsp),
      .o_log_valid          (stage_log_valid),
      .i_log_ready          (stage_log_ready),
      .o_log                (stage_log)
  );

  // program jobs and slot operations
  // completion handler side of the issuer
  logic judged_valid;
  group_t judged_group;
  logic [1:0] judged_stream;
  die_id_t judged_die;
  sb_t judged_sb;
  die_blocks_t judged_blocks;
  logic [PLANES_PER_DIE-1:0] judged_failed;
  logic [PLANES_PER_DIE-1:0] skipped[GROUPS];
  logic cancel_valid;
  logic cancel_ready;
  group_t cancel_group;
  logic done_valid;
  logic done_ready;
  sched_done_t done_in;

  mft_place_issue #(
      .GROUPS(GROUPS)
  ) u_issue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_slot_wr_en    (slot_wr_en),
      .i_slot_wr_addr  (slot_wr_addr),
      .i_slot_wr       (slot_wr),
      .i_meta_wr_en    (meta_wr_en),
      .i_meta_wr_group (meta_wr_group),
      .i_meta_wr       (meta_wr),
      .i_data_valid    (issue_valid),
      .o_data_ready    (issue_ready),
      .i_data          (issue_job),
      .i_anchor_valid  (anchor_valid),
      .o_anchor_ready  (anchor_ready),
      .i_anchor        (issue_job),
      .i_summary_valid (summary_valid),
      .o_summary_ready (summary_ready),
      .i_summary       (summary_job),
      .i_named_count   (named_count),
      .o_prog_job_valid(o_prog_job_valid),
      .i_prog_job_ready(i_prog_job_ready),
      .o_prog_job      (o_prog_job),
      .i_judged_valid  (judged_valid),
      .i_judged_group  (judged_group),
      .i_judged_stream (judged_stream),
      .i_judged_die    (judged_die),
      .i_judged_sb     (judged_sb),
      .i_judged_blocks (judged_blocks),
      .i_judged_failed (judged_failed),
      .o_skipped       (skipped),
      .o_cancel_valid  (cancel_valid),
      .i_cancel_ready  (cancel_ready),
      .o_cancel_group  (cancel_group),
      .i_grp_req_valid (i_grp_req_valid),
      .o_grp_req_ready (o_grp_req_ready),
      .i_grp_req       (i_grp_req),
      .o_slot_valid    (o_slot_valid),
      .i_slot_ready    (i_slot_ready),
      .o_slot          (o_slot)
  );

  // program completions, a group left unprogrammed ahead of the scheduler's
  assign done_valid = cancel_valid || i_prog_done_valid;
  assign cancel_ready = done_ready;
  assign o_prog_done_ready = done_ready && !cancel_valid;

  always_comb begin
    done_in = i_prog_done;
    if (cancel_valid) begin
      done_in = '{
          status: CST_CLEAN,
          bucket: '0,
          plane_mask: '0,
          oob: '0,
          ppa: '0,
          ctx: SCHED_CTX_W'(cancel_group)
      };
    end
  end

  mft_place_done #(
      .GROUPS(GROUPS)
  ) u_done (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cfg                (i_cfg),
      .i_slot_wr_en         (slot_wr_en),
      .i_slot_wr_addr       (slot_wr_addr),
      .i_slot_wr            (slot_wr),
      .i_meta_wr_en         (meta_wr_en),
      .i_meta_wr_group      (meta_wr_group),
      .i_meta_wr            (meta_wr),
      .i_prog_done_valid    (done_valid),
      .o_prog_done_ready    (done_ready),
      .i_prog_done          (done_in),
      .i_skipped            (skipped),
      .o_judged_valid       (judged_valid),
      .o_judged_group       (judged_group),
      .o_judged_stream      (judged_stream),
      .o_judged_die         (judged_die),
      .o_judged_sb          (judged_sb),
      .o_judged_blocks      (judged_blocks),
      .o_judged_failed      (judged_failed),
      .o_prog_report_valid  (o_prog_report_valid),
      .i_prog_report_ready  (i_prog_report_ready),
      .o_prog_report        (o_prog_report),
      .o_hfree_valid        (o_hfree_valid),
      .i_hfree_ready        (i_hfree_ready),
      .o_hfree_handle       (o_hfree_handle),
      .o_stream_done_valid  (o_stream_done_valid),
      .i_stream_done_ready  (i_stream_done_ready),
      .o_stream_done        (o_stream_done),
      .o_release_valid      (done_release_valid),
      .o_release            (done_release),
      .o_summary_done_valid (summary_done_valid),
      .o_summary_done_stream(summary_done_stream),
      .o_summary_done_die   (summary_done_die),
      .o_fail_valid         (o_prog_fail_valid),
      .i_fail_ready         (i_prog_fail_ready),
      .o_fail               (o_prog_fail),
      .o_replace_valid      (replace_valid),
      .i_replace_ready      (replace_ready),
      .o_replace            (replace),
      .o_drop_query_valid   (o_drop_query_valid),
      .i_drop_query_ready   (i_drop_query_ready),
      .o_drop_query_idx     (o_drop_query_idx),
      .i_drop_rsp_valid     (i_drop_rsp_valid),
      .i_drop_rsp_drop      (i_drop_rsp_drop),
      .i_drop_free_valid    (i_drop_free_valid),
      .o_drop_free_ready    (o_drop_free_ready),
      .i_drop_free_handle   (i_drop_free_handle),
      .o_ev_host_slot       (o_ev_host_slot),
      .o_ev_reloc_slot      (o_ev_reloc_slot),
      .o_ev_pad_slot        (o_ev_pad_slot),
      .o_ev_meta_slot       (o_ev_meta_slot)
  );

  // error log
  assign o_log_valid = stage_log_valid;
  assign stage_log_ready = i_log_ready;
  assign o_log = stage_log;

  // checks
  a_log_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_log_valid && !i_log_ready |=> o_log_valid && $stable(
      o_log
  ));
  a_ack_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ack_valid && !i_ack_ready |=> o_ack_valid && $stable(
      o_ack
  ));
  a_seq_report_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seq_report_valid && !i_seq_report_ready |=> o_seq_report_valid && $stable(
      o_seq_report
  ));
  a_prog_report_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_prog_report_valid && !i_prog_report_ready |=> o_prog_report_valid && $stable(
      o_prog_report
  ));
  a_hfree_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hfree_valid && !i_hfree_ready |=> o_hfree_valid && $stable(
      o_hfree_handle
  ));
  a_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot_valid && !i_slot_ready |=> o_slot_valid && $stable(
      o_slot
  ));
  a_event_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sb_event_valid && !i_sb_event_ready |=> o_sb_event_valid &&
      $stable(
      {o_sb_event_close, o_sb_event_sb, o_sb_event_stream, o_sb_event_stamp}
  ));
  a_name_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sb_name_req_valid && !i_sb_name_req_ready |=> o_sb_name_req_valid && $stable(
      o_sb_name_req
  ));
  a_prog_fail_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_prog_fail_valid && !i_prog_fail_ready |=> o_prog_fail_valid && $stable(
      o_prog_fail
  ));
  a_stream_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stream_done_valid && !i_stream_done_ready |=> o_stream_done_valid && $stable(
      o_stream_done
  ));

`ifndef SYNTHESIS
  // latest blocks to fail a program since FORMAT or REBUILD
  localparam int unsigned GROWN_KEPT_W = 8;
  localparam int unsigned GROWN_KEPT = 2 ** GROWN_KEPT_W;

  typedef logic [CHANNEL_W+DIE_W+PLANE_W+BLOCK_W-1:0] plane_block_t;

  plane_block_t grown_block_r[GROWN_KEPT];
  logic [GROWN_KEPT-1:0] grown_kept_r;
  logic [GROWN_KEPT_W-1:0] grown_next_r;
  plane_block_t slot_block;
  logic slot_grown;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_seq_set_valid) begin
      grown_kept_r <= '0;
      grown_next_r <= '0;
    end else if (o_prog_fail_valid && i_prog_fail_ready) begin
      for (int p = 0; p < PLANES_PER_DIE; p++) begin
        if (o_prog_fail.plane_mask[p]) begin
          grown_kept_r[grown_next_r+GROWN_KEPT_W'(p)] <= 1'b1;
          grown_block_r[grown_next_r+GROWN_KEPT_W'(p)] <= {
            o_prog_fail.die_id, PLANE_W'(p), o_prog_fail.blocks.block[p]
          };
        end
      end
      grown_next_r <= grown_next_r + GROWN_KEPT_W'(PLANES_PER_DIE);
    end
  end

  function automatic logic grown_block(plane_block_t block);
    logic found;
    found = 1'b0;
    for (int k = 0; k < GROWN_KEPT; k++) begin
      found |= grown_kept_r[k] && grown_block_r[k] == block;
    end
    return found;
  endfunction

  assign slot_block = {o_slot.ppa.channel, o_slot.ppa.die, o_slot.ppa.plane, o_slot.ppa.block};
  assign slot_grown = grown_block(slot_block);

  a_no_grown_program :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot_valid && i_slot_ready |-> !slot_grown);
`endif

endmodule
