module mft_sched
  import mft_pkg::*;
#(
    parameter int DESCRIPTORS = SCHED_DESCRIPTORS,
    parameter int CLASS_RESERVE = 128,
    parameter int CH_DEPTH = 4,
    parameter int DONE_DEPTH = 4
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,
    input logic     i_active,

    // client jobs and completions, indexed by sched_client_e
    input  logic        [NUM_SC-1:0] i_job_valid,
    output logic        [NUM_SC-1:0] o_job_ready,
    input  sched_job_t  [NUM_SC-1:0] i_job,
    output logic        [NUM_SC-1:0] o_done_valid,
    input  logic        [NUM_SC-1:0] i_done_ready,
    output sched_done_t [NUM_SC-1:0] o_done,

    // group stream from placement
    output logic     o_grp_req_valid,
    input  logic     i_grp_req_ready,
    output group_t   o_grp_req,
    input  logic     i_slot_valid,
    output logic     o_slot_ready,
    input  slot_op_t i_slot,

    // channel queues
    output logic    [NUM_CHANNELS-1:0] o_ch_op_valid,
    input  logic    [NUM_CHANNELS-1:0] i_ch_op_ready,
    output ch_op_t  [NUM_CHANNELS-1:0] o_ch_op,
    input  logic    [NUM_CHANNELS-1:0] i_ch_cpl_valid,
    output logic    [NUM_CHANNELS-1:0] o_ch_cpl_ready,
    input  ch_cpl_t [NUM_CHANNELS-1:0] i_ch_cpl,

    output logic o_ev_dropped_cpl,
    output logic o_ev_erase,

    // error log
    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log
);

  logic [NUM_DIES-1:0][NUM_CLASSES-1:0] nonempty;
  logic [NUM_DIES-1:0][NUM_CLASSES-1:0] busy;
  logic [NUM_DIES-1:0][NUM_CLASSES-1:0] aged;
  logic [NUM_DIES-1:0][NUM_CLASSES-1:0][1:0] head_op;
  logic [NUM_DIES-1:0][4:0] slot_free;
  logic [NUM_DIES-1:0][4:0] slot_gen;
  logic deq_valid;
  logic deq_ready;
  die_id_t deq_die;
  logic [2:0] deq_cls;
  logic [2:0] deq_slot;
  logic out_valid;
  sched_job_t out_job;
  logic [SC_W-1:0] out_client;
  logic [2:0] out_slot;
  logic bind_valid;
  die_id_t bind_die;
  logic [2:0] bind_slot;
  logic [SC_W-1:0] bind_client;
  logic [1:0] bind_op;
  logic [SCHED_CTX_W-1:0] bind_ctx;
  ppa_t bind_ppa;
  logic unused_cfg;

  // geometry limits play no part here, a job names its own die
  assign unused_cfg = ^{i_cfg.channels, i_cfg.dies, i_cfg.superblocks, i_cfg.spares,
                        i_cfg.pages, i_cfg.max_lba, i_cfg.region_base,
                        i_cfg.region_handle_base, i_cfg.table_page, i_cfg.summary_page,
                        i_cfg.journal_page, i_cfg.rebuild_page, i_cfg.remap_page, i_cfg.gc_page,
                        i_cfg.gc_policy, i_cfg.gc_start, i_cfg.reserve, i_cfg.pad_idle,
                        i_cfg.hot_window, i_cfg.wl_spread, i_cfg.refresh_bucket,
                        i_cfg.rd_limit, i_cfg.ckpt_interval, i_cfg.maint_share, i_cfg.wear_page};

  mft_sched_queue #(
      .DESCRIPTORS  (DESCRIPTORS),
      .CLASS_RESERVE(CLASS_RESERVE),
      .SIDE_W       (3)
  ) u_queue (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_age_limit (i_cfg.age_limit),
      .i_job_valid (i_job_valid),
      .o_job_ready (o_job_ready),
      .i_job       (i_job),
      .o_nonempty  (nonempty),
      .o_busy      (busy),
      .o_aged      (aged),
      .o_head_op   (head_op),
      .i_deq_valid (deq_valid),
      .o_deq_ready (deq_ready),
      .i_deq_die   (deq_die),
      .i_deq_cls   (deq_cls),
      .i_deq_side  (deq_slot),
      .o_out_valid (out_valid),
      .o_out_job   (out_job),
      .o_out_client(out_client),
      .o_out_side  (out_slot)
  );

  mft_sched_issue #(
      .CH_DEPTH(CH_DEPTH)
  ) u_issue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_epoch        (i_cfg.epoch),
      .i_nonempty     (nonempty),
      .i_busy         (busy),
      .i_aged         (aged),
      .i_head_op      (head_op),
      .i_slot_free    (slot_free),
      .i_slot_gen     (slot_gen),
      .o_deq_valid    (deq_valid),
      .i_deq_ready    (deq_ready),
      .o_deq_die      (deq_die),
      .o_deq_cls      (deq_cls),
      .o_deq_slot     (deq_slot),
      .i_out_valid    (out_valid),
      .i_out_job      (out_job),
      .i_out_client   (out_client),
      .i_out_slot     (out_slot),
      .o_bind_valid   (bind_valid),
      .o_bind_die     (bind_die),
      .o_bind_slot    (bind_slot),
      .o_bind_client  (bind_client),
      .o_bind_op      (bind_op),
      .o_bind_ctx     (bind_ctx),
      .o_bind_ppa     (bind_ppa),
      .o_grp_req_valid(o_grp_req_valid),
      .i_grp_req_ready(i_grp_req_ready),
      .o_grp_req      (o_grp_req),
      .i_slot_valid   (i_slot_valid),
      .o_slot_ready   (o_slot_ready),
      .i_slot         (i_slot),
      .o_ch_op_valid  (o_ch_op_valid),
      .i_ch_op_ready  (i_ch_op_ready),
      .o_ch_op        (o_ch_op)
  );

  mft_sched_cpl #(
      .DONE_DEPTH(DONE_DEPTH)
  ) u_cpl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_epoch         (i_cfg.epoch),
      .i_active        (i_active),
      .o_slot_free     (slot_free),
      .o_slot_gen      (slot_gen),
      .i_alloc_valid   (deq_valid && deq_ready),
      .i_alloc_die     (deq_die),
      .i_alloc_slot    (deq_slot),
      .i_bind_valid    (bind_valid),
      .i_bind_die      (bind_die),
      .i_bind_slot     (bind_slot),
      .i_bind_client   (bind_client),
      .i_bind_op       (bind_op),
      .i_bind_ctx      (bind_ctx),
      .i_bind_ppa      (bind_ppa),
      .i_ch_cpl_valid  (i_ch_cpl_valid),
      .o_ch_cpl_ready  (o_ch_cpl_ready),
      .i_ch_cpl        (i_ch_cpl),
      .o_done_valid    (o_done_valid),
      .i_done_ready    (i_done_ready),
      .o_done          (o_done),
      .o_ev_dropped_cpl(o_ev_dropped_cpl),
      .o_ev_erase      (o_ev_erase),
      .o_log_valid     (o_log_valid),
      .i_log_ready     (i_log_ready),
      .o_log           (o_log)
  );

  // checks
  a_grp_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grp_req_valid && !i_grp_req_ready |=> o_grp_req_valid && $stable(
      o_grp_req
  ));
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> {
    o_job_ready, o_done_valid, o_grp_req_valid, o_slot_ready, o_ch_op_valid, o_ch_cpl_ready
  } == '0);

  for (genvar c = 0; c < NUM_SC; c++) begin : g_client_checks
    a_done_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_done_valid[c] && !i_done_ready[c] |=> o_done_valid[c] && $stable(
        o_done[c]
    ));

`ifndef SYNTHESIS
    // jobs taken and not yet done
    int unsigned open_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        open_r <= 0;
      end else begin
        open_r <= open_r + 32'(i_job_valid[c] && o_job_ready[c]) -
            32'(o_done_valid[c] && i_done_ready[c]);
      end
    end

    a_done_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid[c] |-> open_r != 0);
`endif
  end

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_channel_checks
    a_ch_op_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ch_op_valid[ch] && !i_ch_op_ready[ch] |=> o_ch_op_valid[ch] && $stable(
        o_ch_op[ch]
    ));
  end

endmodule
