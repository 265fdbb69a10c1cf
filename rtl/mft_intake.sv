module mft_intake
  import mft_pkg::*;
  import mft_intake_pkg::*;
#(
    parameter int SPLIT_DEPTH = 8,
    parameter int CPL_DEPTH   = 8
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_running,
    input mft_cfg_t i_cfg,

    input  logic       i_cmd_valid,
    output logic       o_cmd_ready,
    input  host_desc_t i_cmd,

    output logic      o_cpl_valid,
    input  logic      i_cpl_ready,
    output host_cpl_t o_cpl,

    output logic       o_unit_valid,
    input  logic       i_unit_ready,
    output host_unit_t o_unit,

    output logic o_flush_valid,
    input  logic i_flush_ready,
    output tag_t o_flush,

    input  logic i_flush_done_valid,
    output logic o_flush_done_ready,
    input  tag_t i_flush_done,

    input  logic       i_ack_valid,
    output logic       o_ack_ready,
    input  unit_done_t i_ack,

    input  logic       i_hz_done_valid,
    output logic       o_hz_done_ready,
    input  unit_done_t i_hz_done,

    input  logic        i_read_done_valid,
    output logic        o_read_done_ready,
    input  sched_done_t i_read_done,

    output logic o_read_retire_valid,
    output logic o_read_retire,

    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log,

    output logic o_ev_cmd_error
);

  split_t     split_head;
  logic       split_valid;
  logic       split_pop;
  reject_t    reject_head;
  logic       reject_valid;
  logic       reject_pop;
  logic       event_admit;
  tag_t       event_tag;
  cmd_entry_t cmd_entry;
  logic       progress_wr_en;
  tag_t       progress_tag;
  logic       fresh;
  logic       release_fire;
  tag_t       release_tag;

  // validation, tag table and command table
  mft_intake_check #(
      .SPLIT_DEPTH(SPLIT_DEPTH)
  ) u_check (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_running       (i_running),
      .i_cfg           (i_cfg),
      .i_cmd_valid     (i_cmd_valid),
      .o_cmd_ready     (o_cmd_ready),
      .i_cmd           (i_cmd),
      .o_split_valid   (split_valid),
      .i_split_pop     (split_pop),
      .o_split         (split_head),
      .o_flush_valid   (o_flush_valid),
      .i_flush_ready   (i_flush_ready),
      .o_flush         (o_flush),
      .o_reject_valid  (reject_valid),
      .i_reject_pop    (reject_pop),
      .o_reject        (reject_head),
      .o_ev_cmd_error  (o_ev_cmd_error),
      .i_event_admit   (event_admit),
      .i_event_tag     (event_tag),
      .o_cmd_entry     (cmd_entry),
      .i_progress_wr_en(progress_wr_en),
      .i_progress_tag  (progress_tag),
      .o_fresh         (fresh),
      .i_release_fire  (release_fire),
      .i_release_tag   (release_tag)
  );

  // splitting into units
  mft_intake_split u_split (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_split_valid(split_valid),
      .o_split_pop  (split_pop),
      .i_split      (split_head),
      .o_unit_valid (o_unit_valid),
      .i_unit_ready (i_unit_ready),
      .o_unit       (o_unit)
  );

  // completion events, read checks and records
  mft_intake_done #(
      .CPL_DEPTH(CPL_DEPTH)
  ) u_done (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_cpl_valid        (o_cpl_valid),
      .i_cpl_ready        (i_cpl_ready),
      .o_cpl              (o_cpl),
      .i_flush_done_valid (i_flush_done_valid),
      .o_flush_done_ready (o_flush_done_ready),
      .i_flush_done       (i_flush_done),
      .i_ack_valid        (i_ack_valid),
      .o_ack_ready        (o_ack_ready),
      .i_ack              (i_ack),
      .i_hz_done_valid    (i_hz_done_valid),
      .o_hz_done_ready    (o_hz_done_ready),
      .i_hz_done          (i_hz_done),
      .i_read_done_valid  (i_read_done_valid),
      .o_read_done_ready  (o_read_done_ready),
      .i_read_done        (i_read_done),
      .o_read_retire_valid(o_read_retire_valid),
      .o_read_retire      (o_read_retire),
      .o_log_valid        (o_log_valid),
      .i_log_ready        (i_log_ready),
      .o_log              (o_log),
      .i_reject_valid     (reject_valid),
      .o_reject_pop       (reject_pop),
      .i_reject           (reject_head),
      .o_event_admit      (event_admit),
      .o_event_tag        (event_tag),
      .i_cmd_entry        (cmd_entry),
      .o_progress_wr_en   (progress_wr_en),
      .o_progress_tag     (progress_tag),
      .i_fresh            (fresh),
      .o_release_fire     (release_fire),
      .o_release_tag      (release_tag)
  );

  // checks
  a_cpl_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cpl_valid && !i_cpl_ready |=> o_cpl_valid && $stable(
      o_cpl
  ));
  a_unit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_unit_valid && !i_unit_ready |=> o_unit_valid && $stable(
      o_unit
  ));
  a_flush_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_flush_valid && !i_flush_ready |=> o_flush_valid && $stable(
      o_flush
  ));
  a_log_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_log_valid && !i_log_ready |=> o_log_valid && $stable(
      o_log
  ));
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> {
    o_cmd_ready,
    o_cpl_valid,
    o_unit_valid,
    o_flush_valid,
    o_flush_done_ready,
    o_ack_ready,
    o_hz_done_ready,
    o_read_done_ready,
    o_read_retire_valid,
    o_log_valid
  } == '0);

`ifndef SYNTHESIS
  // read dones taken and not yet retired, per epoch
  int unsigned retire_owed_r[2];
  read_ctx_t   done_ctx;
  logic        unused_ctx;

  assign done_ctx   = read_ctx_t'(i_read_done.ctx);
  assign unused_ctx = ^{done_ctx.reserved, done_ctx.tag, done_ctx.offset};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_owed_r <= '{0, 0};
    end else begin
      for (int e = 0; e < 2; e++) begin
        retire_owed_r[e] <= retire_owed_r[e] +
            32'(i_read_done_valid && o_read_done_ready && done_ctx.read_epoch == 1'(e)) -
            32'(o_read_retire_valid && o_read_retire == 1'(e));
      end
    end
  end

  a_retire_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_read_retire_valid |-> retire_owed_r[o_read_retire] != 0);
`endif

endmodule
