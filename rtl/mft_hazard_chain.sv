module mft_hazard_chain
  import mft_pkg::*;
  import mft_hazard_pkg::*;
#(
    parameter  int UNITS       = HZ_UNITS,
    parameter  int LOC_W       = 16,
    parameter  int RSP_DEPTH   = 8,
    parameter  int OUT_DEPTH   = 4,
    parameter  int EPOCH_CNT_W = 20,
    localparam int IDX_W       = $clog2(UNITS),
    parameter  int INIT_W      = 16,
    localparam int STATIC_W    = 1 + 2 + 1 + 1 + LBA_W + HANDLE_W + TAG_W + COUNT_W + LOC_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_init_valid,
    input logic [INIT_W-1:0] i_init_index,

    // accepted units
    input  logic                i_new_valid,
    output logic                o_new_ready,
    input  logic [   IDX_W-1:0] i_new_idx,
    input  logic [   IDX_W-1:0] i_new_prev,
    input  logic                i_new_linked,
    input  logic [STATIC_W-1:0] i_new_static,

    // unit records
    output logic                o_static_rd_en,
    output logic [   IDX_W-1:0] o_static_rd_addr,
    input  logic [STATIC_W-1:0] i_static_rd_data,

    // units leaving their chains
    output logic             o_release_valid,
    input  logic             i_release_ready,
    output logic             o_release_check,
    output logic             o_release_write,
    output logic [IDX_W-1:0] o_release_idx,
    output logic             o_release_gen,
    output logic [LOC_W-1:0] o_release_loc,
    input  logic [      2:0] i_release_count,

    output logic        o_punit_valid,
    input  logic        i_punit_ready,
    output place_unit_t o_punit,

    input  logic        i_seq_report_valid,
    output logic        o_seq_report_ready,
    input  seq_report_t i_seq_report,

    input  logic         i_prog_report_valid,
    output logic         o_prog_report_ready,
    input  prog_report_t i_prog_report,

    input  logic             i_drop_query_valid,
    output logic             o_drop_query_ready,
    input  logic [IDX_W-1:0] i_drop_query_idx,
    output logic             o_drop_rsp_valid,
    output logic             o_drop_rsp_drop,

    output logic       o_xlook_valid,
    input  logic       i_xlook_ready,
    output xlate_req_t o_xlook,
    input  logic       i_xlook_rsp_valid,
    input  xlate_rsp_t i_xlook_rsp,

    output logic       o_xcommit_valid,
    input  logic       i_xcommit_ready,
    output xlate_req_t o_xcommit,
    input  logic       i_xcommit_rsp_valid,
    input  xlate_rsp_t i_xcommit_rsp,

    output logic       o_hz_done_valid,
    input  logic       i_hz_done_ready,
    output unit_done_t o_hz_done,

    output logic       o_read_job_valid,
    input  logic       i_read_job_ready,
    output sched_job_t o_read_job,

    output logic    o_holder_release_valid,
    input  logic    i_holder_release_ready,
    output holder_t o_holder_release,

    output logic    o_drop_free_valid,
    input  logic    i_drop_free_ready,
    output handle_t o_drop_free_handle,

    // reads of poisoned lbas
    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log,

    // read epochs
    input  logic i_read_retire_valid,
    input  logic i_read_retire,
    input  logic i_epoch_flip,
    output logic o_epoch_drained,
    output logic o_epoch,

    // writes waiting for an earlier unit's sequence number
    output logic o_seq_wait
);

  localparam int RSP_COUNT_W = $clog2(RSP_DEPTH + 1);
  localparam int IN_DEPTH = 2;

  typedef struct packed {
    entry_t           entry;
    logic             unmapped;
    logic             poison;
    logic             fail;
    logic             epoch;
    logic [IDX_W-1:0] idx;
  } look_rsp_t;

  // inputs
  logic seq_valid;
  logic seq_pop;
  seq_report_t seq_head;
  logic prog_valid;
  logic prog_pop;
  prog_report_t prog_head;
  logic look_rsp_valid;
  logic look_rsp_pop;
  look_rsp_t look_rsp_head;
  look_rsp_t look_rsp_in;
  logic look_rsp_ready;
  logic commit_rsp_valid;
  logic commit_rsp_pop;
  logic [IDX_W-1:0] commit_rsp_head;
  logic commit_rsp_ready;

  logic [$clog2(IN_DEPTH+1)-1:0] unused_seq_in_count;
  logic [$clog2(IN_DEPTH+1)-1:0] unused_prog_in_count;
  logic [RSP_COUNT_W-1:0] unused_look_rsp_count;
  logic [RSP_COUNT_W-1:0] unused_commit_rsp_count;
  logic unused_seq_in_empty;
  logic unused_seq_in_full;
  logic unused_prog_in_empty;
  logic unused_prog_in_full;
  logic unused_look_rsp_empty;
  logic unused_look_rsp_full;
  logic unused_commit_rsp_empty;
  logic unused_commit_rsp_full;

  mft_fifo #(
      .WIDTH($bits(seq_report_t)),
      .DEPTH(IN_DEPTH)
  ) u_seq_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_seq_report_valid),
      .o_ready(o_seq_report_ready),
      .i_data (i_seq_report),
      .o_valid(seq_valid),
      .i_ready(seq_pop),
      .o_data (seq_head),
      .o_count(unused_seq_in_count),
      .o_empty(unused_seq_in_empty),
      .o_full (unused_seq_in_full)
  );

  mft_fifo #(
      .WIDTH($bits(prog_report_t)),
      .DEPTH(IN_DEPTH)
  ) u_prog_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_prog_report_valid),
      .o_ready(o_prog_report_ready),
      .i_data (i_prog_report),
      .o_valid(prog_valid),
      .i_ready(prog_pop),
      .o_data (prog_head),
      .o_count(unused_prog_in_count),
      .o_empty(unused_prog_in_empty),
      .o_full (unused_prog_in_full)
  );

  logic unused_rsp_bits;

  assign unused_rsp_bits = ^{i_xcommit_rsp.old_entry, i_xcommit_rsp.success,
      i_xcommit_rsp.poisoned, i_xcommit_rsp.cookie[XL_COOKIE_W-1:IDX_W], seq_head.seq[SEQ_W-1:SEQ_LOW_W],
      i_xlook_rsp.cookie[XL_COOKIE_W-2:IDX_W]};

  logic drop_valid;
  logic drop_pop;
  logic [IDX_W-1:0] drop_head;
  logic [$clog2(IN_DEPTH+1)-1:0] unused_drop_in_count;
  logic unused_drop_in_empty;
  logic unused_drop_in_full;

  mft_fifo #(
      .WIDTH(IDX_W),
      .DEPTH(IN_DEPTH)
  ) u_drop_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_drop_query_valid),
      .o_ready(o_drop_query_ready),
      .i_data (i_drop_query_idx),
      .o_valid(drop_valid),
      .i_ready(drop_pop),
      .o_data (drop_head),
      .o_count(unused_drop_in_count),
      .o_empty(unused_drop_in_empty),
      .o_full (unused_drop_in_full)
  );

  // marker entries are decoded on the way in to keep the pipeline short
  // A LOOKUP without success met an AXI error other than SLVERR, and its POISON is no poison.
  always_comb begin
    look_rsp_in.entry = i_xlook_rsp.old_entry;
    look_rsp_in.unmapped = i_xlook_rsp.success && i_xlook_rsp.old_entry == ENTRY_UNMAPPED;
    look_rsp_in.poison = i_xlook_rsp.success &&
        (i_xlook_rsp.old_entry == ENTRY_POISON || i_xlook_rsp.poisoned);
    look_rsp_in.fail = !i_xlook_rsp.success;
    look_rsp_in.epoch = i_xlook_rsp.cookie[XL_COOKIE_W-1];
    look_rsp_in.idx = i_xlook_rsp.cookie[IDX_W-1:0];
  end

  mft_fifo #(
      .WIDTH($bits(look_rsp_t)),
      .DEPTH(RSP_DEPTH)
  ) u_look_rsp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_xlook_rsp_valid),
      .o_ready(look_rsp_ready),
      .i_data (look_rsp_in),
      .o_valid(look_rsp_valid),
      .i_ready(look_rsp_pop),
      .o_data (look_rsp_head),
      .o_count(unused_look_rsp_count),
      .o_empty(unused_look_rsp_empty),
      .o_full (unused_look_rsp_full)
  );

  mft_fifo #(
      .WIDTH(IDX_W),
      .DEPTH(RSP_DEPTH)
  ) u_commit_rsp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_xcommit_rsp_valid),
      .o_ready(commit_rsp_ready),
      .i_data (i_xcommit_rsp.cookie[IDX_W-1:0]),
      .o_valid(commit_rsp_valid),
      .i_ready(commit_rsp_pop),
      .o_data (commit_rsp_head),
      .o_count(unused_commit_rsp_count),
      .o_empty(unused_commit_rsp_empty),
      .o_full (unused_commit_rsp_full)
  );

  // first stage: event choice and record reads
  logic                     defer_punit_valid;
  logic                     defer_punit_pop;
  logic      [   IDX_W-1:0] defer_punit_idx;
  logic                     defer_look_valid;
  logic                     defer_look_pop;
  logic      [   IDX_W-1:0] defer_look_idx;
  logic                     defer_update_valid;
  logic                     defer_update_pop;
  logic      [   IDX_W-1:0] defer_update_idx;
  logic                     follow_push;
  logic      [   IDX_W-1:0] follow_idx;
  logic      [         2:0] follow_tokens;
  logic                     follow_pred_valid;
  logic      [   IDX_W-1:0] follow_pred_idx;
  logic                     wake_push;
  logic      [   IDX_W-1:0] wake_idx;
  logic                     ev_pred_valid;
  logic      [   IDX_W-1:0] ev_pred_idx;
  logic                     room_done;
  logic                     room_job;
  logic                     room_holder;
  logic                     room_free;
  logic                     emit_punit_ok;
  logic                     emit_look_ok;
  logic                     emit_update_ok;
  logic                     rd_en;
  logic      [   IDX_W-1:0] rd_idx;
  chain_ev_e                ev_kind;
  logic      [   IDX_W-1:0] ev_ridx;
  logic      [         2:0] ev_tokens;
  holder_t                  ev_holder;
  entry_t                   ev_entry;
  logic                     ev_unmapped;
  logic                     ev_poison;
  logic                     ev_fail;
  logic                     ev_epoch;
  logic                     ev_fast;
  logic                     rec_hold;
  logic      [   IDX_W-1:0] ev_new_idx;
  logic      [STATIC_W-1:0] ev_new_static;

  mft_hazard_chain_pick #(
      .UNITS   (UNITS),
      .STATIC_W(STATIC_W)
  ) u_pick (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_init_valid        (i_init_valid),
      .i_new_valid         (i_new_valid),
      .o_new_ready         (o_new_ready),
      .i_new_idx           (i_new_idx),
      .i_new_prev          (i_new_prev),
      .i_new_linked        (i_new_linked),
      .i_new_static        (i_new_static),
      .i_seq_valid         (seq_valid),
      .o_seq_pop           (seq_pop),
      .i_seq_idx           (seq_head.hz_idx[IDX_W-1:0]),
      .i_seq_holder        (seq_head.holder),
      .i_seq_low           (seq_head.seq[SEQ_LOW_W-1:0]),
      .i_prog_valid        (prog_valid),
      .o_prog_pop          (prog_pop),
      .i_prog_idx          (prog_head.hz_idx[IDX_W-1:0]),
      .i_prog_ppa          (prog_head.ppa),
      .i_look_rsp_valid    (look_rsp_valid),
      .o_look_rsp_pop      (look_rsp_pop),
      .i_look_rsp_idx      (look_rsp_head.idx),
      .i_look_rsp_entry    (look_rsp_head.entry),
      .i_look_rsp_unmapped (look_rsp_head.unmapped),
      .i_look_rsp_poison   (look_rsp_head.poison),
      .i_look_rsp_fail     (look_rsp_head.fail),
      .i_look_rsp_epoch    (look_rsp_head.epoch),
      .i_commit_rsp_valid  (commit_rsp_valid),
      .o_commit_rsp_pop    (commit_rsp_pop),
      .i_commit_rsp_idx    (commit_rsp_head),
      .i_drop_valid        (drop_valid),
      .o_drop_pop          (drop_pop),
      .i_drop_idx          (drop_head),
      .i_defer_punit_valid (defer_punit_valid),
      .o_defer_punit_pop   (defer_punit_pop),
      .i_defer_punit_idx   (defer_punit_idx),
      .i_defer_look_valid  (defer_look_valid),
      .o_defer_look_pop    (defer_look_pop),
      .i_defer_look_idx    (defer_look_idx),
      .i_defer_update_valid(defer_update_valid),
      .o_defer_update_pop  (defer_update_pop),
      .i_defer_update_idx  (defer_update_idx),
      .i_follow_push       (follow_push),
      .i_follow_idx        (follow_idx),
      .i_follow_tokens     (follow_tokens),
      .i_follow_pred_valid (follow_pred_valid),
      .i_follow_pred_idx   (follow_pred_idx),
      .i_wake_push         (wake_push),
      .i_wake_idx          (wake_idx),
      .i_release_count     (i_release_count),
      .i_room_done         (room_done),
      .i_room_job          (room_job),
      .i_room_holder       (room_holder),
      .i_room_free         (room_free),
      .i_emit_punit_ok     (emit_punit_ok),
      .i_emit_look_ok      (emit_look_ok),
      .i_emit_update_ok    (emit_update_ok),
      .i_hold              (rec_hold),
      .o_rd_en             (rd_en),
      .o_rd_idx            (rd_idx),
      .o_kind              (ev_kind),
      .o_ridx              (ev_ridx),
      .o_tokens            (ev_tokens),
      .o_holder            (ev_holder),
      .o_entry             (ev_entry),
      .o_unmapped          (ev_unmapped),
      .o_poison            (ev_poison),
      .o_fail              (ev_fail),
      .o_epoch             (ev_epoch),
      .o_pred_valid        (ev_pred_valid),
      .o_pred_idx          (ev_pred_idx),
      .o_fast              (ev_fast),
      .o_new_idx           (ev_new_idx),
      .o_new_static        (ev_new_static)
  );

  assign o_static_rd_en   = rd_en;
  assign o_static_rd_addr = rd_idx;

  // unit state records
  dyn_t             dyn_x;
  logic             next_x_valid;
  logic [IDX_W-1:0] next_x_idx;
  logic             next_x_write;
  logic             dyn_wr_en;
  logic [IDX_W-1:0] dyn_wr_addr;
  dyn_t             dyn_wr_data;
  logic             next_wr_en;
  logic [IDX_W-1:0] next_wr_addr;
  logic             next_wr_valid;
  logic [IDX_W-1:0] next_wr_idx;
  logic             next_wr_write;

  mft_hazard_chain_rec #(
      .UNITS(UNITS)
  ) u_rec (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd_en        (rd_en),
      .i_rd_addr      (rd_idx),
      .i_fwd_addr     (ev_ridx),
      .i_dyn_wr_en    (dyn_wr_en),
      .i_dyn_wr_addr  (dyn_wr_addr),
      .i_dyn_wr_data  (dyn_wr_data),
      .i_next_wr_en   (next_wr_en),
      .i_next_wr_addr (next_wr_addr),
      .i_next_wr_valid(next_wr_valid),
      .i_next_wr_idx  (next_wr_idx),
      .i_next_wr_write(next_wr_write),
      .o_dyn          (dyn_x),
      .o_next_valid   (next_x_valid),
      .o_next_idx     (next_x_idx),
      .o_next_write   (next_x_write),
      .o_hold         (rec_hold)
  );

  // second stage: token engine
  logic                    epoch_r;
  logic                    want_punit;
  logic                    want_look;
  logic                    want_update;
  logic                    emit_punit;
  logic                    emit_look;
  logic                    emit_update;
  logic        [IDX_W-1:0] send_idx;
  logic        [IDX_W-1:0] update_idx;
  place_unit_t             punit_data;
  xlate_req_t              look_data;
  xlate_req_t              commit_data;
  logic                    done_push;
  unit_done_t              done_data;
  logic                    job_push;
  sched_job_t              job_data;
  logic                    holder_push;
  holder_t                 holder_data;
  logic                    free_push;
  handle_t                 free_handle;
  logic                    retire_resolved;
  logic                    retire_resolved_epoch;
  logic                    drop_rsp_valid;
  logic                    drop_rsp_drop;
  logic                    log_push;
  lba_t                    log_lba;

  mft_hazard_chain_rule #(
      .UNITS (UNITS),
      .LOC_W (LOC_W),
      .INIT_W(INIT_W)
  ) u_rule (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_init_valid           (i_init_valid),
      .i_init_index           (i_init_index),
      .i_kind                 (ev_kind),
      .i_ridx                 (ev_ridx),
      .i_tokens               (ev_tokens),
      .i_holder               (ev_holder),
      .i_entry                (ev_entry),
      .i_unmapped             (ev_unmapped),
      .i_poison               (ev_poison),
      .i_fail                 (ev_fail),
      .i_epoch                (ev_epoch),
      .i_pred_valid           (ev_pred_valid),
      .i_pred_idx             (ev_pred_idx),
      .i_fast                 (ev_fast),
      .i_new_idx              (ev_new_idx),
      .i_new_static           (ev_new_static),
      .i_static               (i_static_rd_data),
      .i_dyn                  (dyn_x),
      .i_next_valid           (next_x_valid),
      .i_next_idx             (next_x_idx),
      .i_next_write           (next_x_write),
      .i_read_epoch           (epoch_r),
      .o_dyn_wr_en            (dyn_wr_en),
      .o_dyn_wr_addr          (dyn_wr_addr),
      .o_dyn_wr_data          (dyn_wr_data),
      .o_next_wr_en           (next_wr_en),
      .o_next_wr_addr         (next_wr_addr),
      .o_next_wr_valid        (next_wr_valid),
      .o_next_wr_idx          (next_wr_idx),
      .o_next_wr_write        (next_wr_write),
      .o_follow_push          (follow_push),
      .o_follow_idx           (follow_idx),
      .o_follow_tokens        (follow_tokens),
      .o_follow_pred_valid    (follow_pred_valid),
      .o_follow_pred_idx      (follow_pred_idx),
      .o_drop_rsp_valid       (drop_rsp_valid),
      .o_drop_rsp_drop        (drop_rsp_drop),
      .o_wake_push            (wake_push),
      .o_wake_idx             (wake_idx),
      .o_release_valid        (o_release_valid),
      .o_release_check        (o_release_check),
      .o_release_write        (o_release_write),
      .o_release_idx          (o_release_idx),
      .o_release_gen          (o_release_gen),
      .o_release_loc          (o_release_loc),
      .o_want_punit           (want_punit),
      .o_want_look            (want_look),
      .o_want_update          (want_update),
      .o_emit_punit           (emit_punit),
      .o_emit_look            (emit_look),
      .o_emit_update          (emit_update),
      .o_send_idx             (send_idx),
      .o_update_idx           (update_idx),
      .o_punit_data           (punit_data),
      .o_look_data            (look_data),
      .o_commit_data          (commit_data),
      .o_done_push            (done_push),
      .o_done_data            (done_data),
      .o_job_push             (job_push),
      .o_job_data             (job_data),
      .o_holder_push          (holder_push),
      .o_holder_data          (holder_data),
      .o_free_push            (free_push),
      .o_free_handle          (free_handle),
      .o_log_push             (log_push),
      .o_log_lba              (log_lba),
      .o_retire_resolved      (retire_resolved),
      .o_retire_resolved_epoch(retire_resolved_epoch),
      .o_seq_wait             (o_seq_wait)
  );

  // sends, deferred sends and credits
  logic look_push;

  mft_hazard_chain_send #(
      .UNITS    (UNITS),
      .RSP_DEPTH(RSP_DEPTH),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_send (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_want_punit          (want_punit),
      .i_want_look           (want_look),
      .i_want_update         (want_update),
      .i_emit_punit          (emit_punit),
      .i_emit_look           (emit_look),
      .i_emit_update         (emit_update),
      .i_send_idx            (send_idx),
      .i_update_idx          (update_idx),
      .i_punit_data          (punit_data),
      .i_look_data           (look_data),
      .i_commit_data         (commit_data),
      .o_look_push           (look_push),
      .o_defer_punit_valid   (defer_punit_valid),
      .i_defer_punit_pop     (defer_punit_pop),
      .o_defer_punit_idx     (defer_punit_idx),
      .o_defer_look_valid    (defer_look_valid),
      .i_defer_look_pop      (defer_look_pop),
      .o_defer_look_idx      (defer_look_idx),
      .o_defer_update_valid  (defer_update_valid),
      .i_defer_update_pop    (defer_update_pop),
      .o_defer_update_idx    (defer_update_idx),
      .o_emit_punit_ok       (emit_punit_ok),
      .o_emit_look_ok        (emit_look_ok),
      .o_emit_update_ok      (emit_update_ok),
      .i_look_rsp_pop        (look_rsp_pop),
      .i_commit_rsp_pop      (commit_rsp_pop),
      .i_done_push           (done_push),
      .i_done_data           (done_data),
      .o_room_done           (room_done),
      .i_job_push            (job_push),
      .i_job_data            (job_data),
      .o_room_job            (room_job),
      .i_holder_push         (holder_push),
      .i_holder_data         (holder_data),
      .o_room_holder         (room_holder),
      .o_punit_valid         (o_punit_valid),
      .i_punit_ready         (i_punit_ready),
      .o_punit               (o_punit),
      .o_xlook_valid         (o_xlook_valid),
      .i_xlook_ready         (i_xlook_ready),
      .o_xlook               (o_xlook),
      .o_xcommit_valid       (o_xcommit_valid),
      .i_xcommit_ready       (i_xcommit_ready),
      .o_xcommit             (o_xcommit),
      .o_hz_done_valid       (o_hz_done_valid),
      .i_hz_done_ready       (i_hz_done_ready),
      .o_hz_done             (o_hz_done),
      .o_read_job_valid      (o_read_job_valid),
      .i_read_job_ready      (i_read_job_ready),
      .o_read_job            (o_read_job),
      .o_holder_release_valid(o_holder_release_valid),
      .i_holder_release_ready(i_holder_release_ready),
      .o_holder_release      (o_holder_release)
  );

  // handles of woken dropped writes
  logic [$clog2(OUT_DEPTH+1)-1:0] free_count;
  logic free_ready;
  logic unused_free_empty;
  logic unused_free_full;

  mft_fifo #(
      .WIDTH($bits(handle_t)),
      .DEPTH(OUT_DEPTH)
  ) u_free_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(free_push),
      .o_ready(free_ready),
      .i_data (free_handle),
      .o_valid(o_drop_free_valid),
      .i_ready(i_drop_free_ready),
      .o_data (o_drop_free_handle),
      .o_count(free_count),
      .o_empty(unused_free_empty),
      .o_full (unused_free_full)
  );

  assign room_free = 32'(free_count) + 2 <= OUT_DEPTH;

  // drop answers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_drop_rsp_valid <= 1'b0;
    end else begin
      o_drop_rsp_valid <= drop_rsp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_drop_rsp_drop <= drop_rsp_drop;
  end

  // error log
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_log_valid <= 1'b0;
    end else begin
      o_log_valid <= log_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (log_push) begin
      o_log <= '{code: LOG_POISON_READ, source: SRC_HAZARD, info: '0, lba: log_lba, ppa: '0};
    end
  end

  // read epochs
  logic [EPOCH_CNT_W-1:0] epoch_count_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= 1'b0;
      epoch_count_r[0] <= '0;
      epoch_count_r[1] <= '0;
    end else begin
      if (i_epoch_flip) begin
        epoch_r <= !epoch_r;
      end
      for (int e = 0; e < 2; e++) begin
        epoch_count_r[e] <= epoch_count_r[e] + EPOCH_CNT_W'(look_push && epoch_r == 1'(e)) -
            EPOCH_CNT_W'(retire_resolved && retire_resolved_epoch == 1'(e)) -
            EPOCH_CNT_W'(i_read_retire_valid && i_read_retire == 1'(e));
      end
    end
  end

  assign o_epoch = epoch_r;
  assign o_epoch_drained = epoch_count_r[!epoch_r] == '0;

  // checks
  initial begin
    assert (UNITS >= 2 && 2 ** IDX_W == UNITS && IDX_W < XL_COOKIE_W)
    else $error("mft_hazard_chain: UNITS must be a power of two below the cookie width");
  end

`ifndef FORMAL
  a_look_rsp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_xlook_rsp_valid |-> look_rsp_ready);
  a_commit_rsp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_xcommit_rsp_valid |-> commit_rsp_ready);
  // an UPDATE is written in every outcome, so a commit never fails
  a_commit_succeeds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_xcommit_rsp_valid |-> i_xcommit_rsp.success);
  a_free_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_push |-> free_ready);
  a_release_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release_valid |-> i_release_ready);
  a_log_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_log_valid |-> i_log_ready);
  a_epoch_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      epoch_count_r[0] != '1 && epoch_count_r[1] != '1);
`endif

endmodule
