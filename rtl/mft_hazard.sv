module mft_hazard
  import mft_pkg::*;
#(
    parameter int UNITS       = HZ_UNITS,
    parameter int BUCKETS     = 2048,
    parameter int CAM_ENTRIES = 16,
    parameter int RSP_DEPTH   = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_unit_valid,
    output logic       o_unit_ready,
    input  host_unit_t i_unit,

    output logic        o_punit_valid,
    input  logic        i_punit_ready,
    output place_unit_t o_punit,

    input  logic        i_seq_report_valid,
    output logic        o_seq_report_ready,
    input  seq_report_t i_seq_report,

    input  logic         i_prog_report_valid,
    output logic         o_prog_report_ready,
    input  prog_report_t i_prog_report,

    // failed host slots asking whether they are dropped
    input  logic    i_drop_query_valid,
    output logic    o_drop_query_ready,
    input  hz_idx_t i_drop_query_idx,
    output logic    o_drop_rsp_valid,
    output logic    o_drop_rsp_drop,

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

    // handles of dropped writes, released once the unit behind them has committed
    output logic    o_drop_free_valid,
    input  logic    i_drop_free_ready,
    output handle_t o_drop_free_handle,

    // error log
    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log,

    input logic i_read_retire_valid,
    input logic i_read_retire,

    input  logic i_epoch_flip,
    output logic o_epoch_drained,
    output logic o_epoch,

    output logic o_seq_wait,
    output logic o_table_full
);

  localparam int IDX_W = $clog2(UNITS);
  localparam int BKT_W = (BUCKETS > 1) ? $clog2(BUCKETS) : 1;
  localparam int CAM_W = (CAM_ENTRIES > 1) ? $clog2(CAM_ENTRIES) : 1;
  localparam int WAY_LOC_W = 1 + BKT_W + 2;
  localparam int LOC_W = 1 + ((WAY_LOC_W > CAM_W) ? WAY_LOC_W : CAM_W);
  localparam int STATIC_W = 1 + 2 + 1 + 1 + LBA_W + HANDLE_W + TAG_W + COUNT_W + LOC_W;
  localparam int INIT_COUNT = (UNITS + 1 > BUCKETS) ? UNITS + 1 : BUCKETS;
  localparam int INIT_W = $clog2(INIT_COUNT + 1);

  // clear the bucket banks and fill the free list after reset
  logic              init_valid_r;
  logic [INIT_W-1:0] init_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_valid_r <= 1'b1;
      init_index_r <= '0;
    end else if (init_valid_r) begin
      init_index_r <= init_index_r + 1'b1;
      init_valid_r <= 32'(init_index_r) != INIT_COUNT - 1;
    end
  end

  logic                new_valid;
  logic                new_ready;
  logic [   IDX_W-1:0] new_idx;
  logic [   IDX_W-1:0] new_prev;
  logic                new_linked;
  logic [STATIC_W-1:0] new_static;
  logic                static_rd_en;
  logic [   IDX_W-1:0] static_rd_addr;
  logic [STATIC_W-1:0] static_rd_data;
  logic                release_valid;
  logic                release_ready;
  logic                release_check;
  logic                release_write;
  logic [   IDX_W-1:0] release_idx;
  logic                release_gen;
  logic [   LOC_W-1:0] release_loc;
  logic [         2:0] release_count;

  mft_hazard_table #(
      .UNITS      (UNITS),
      .BUCKETS    (BUCKETS),
      .CAM_ENTRIES(CAM_ENTRIES)
  ) u_table (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_valid    (init_valid_r),
      .i_init_index    (init_index_r),
      .i_unit_valid    (i_unit_valid),
      .o_unit_ready    (o_unit_ready),
      .i_unit          (i_unit),
      .i_release_valid (release_valid),
      .o_release_ready (release_ready),
      .i_release_check (release_check),
      .i_release_write (release_write),
      .i_release_idx   (release_idx),
      .i_release_gen   (release_gen),
      .i_release_loc   (release_loc),
      .o_release_count (release_count),
      .o_new_valid     (new_valid),
      .i_new_ready     (new_ready),
      .o_new_idx       (new_idx),
      .o_new_prev      (new_prev),
      .o_new_linked    (new_linked),
      .o_new_static    (new_static),
      .i_static_rd_en  (static_rd_en),
      .i_static_rd_addr(static_rd_addr),
      .o_static_rd_data(static_rd_data),
      .o_blocked       (o_table_full)
  );

  mft_hazard_chain #(
      .UNITS    (UNITS),
      .LOC_W    (LOC_W),
      .RSP_DEPTH(RSP_DEPTH),
      .INIT_W   (INIT_W)
  ) u_chain (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_init_valid          (init_valid_r),
      .i_init_index          (init_index_r),
      .i_new_valid           (new_valid),
      .o_new_ready           (new_ready),
      .i_new_idx             (new_idx),
      .i_new_prev            (new_prev),
      .i_new_linked          (new_linked),
      .i_new_static          (new_static),
      .o_static_rd_en        (static_rd_en),
      .o_static_rd_addr      (static_rd_addr),
      .i_static_rd_data      (static_rd_data),
      .o_release_valid       (release_valid),
      .i_release_ready       (release_ready),
      .o_release_check       (release_check),
      .o_release_write       (release_write),
      .o_release_idx         (release_idx),
      .o_release_gen         (release_gen),
      .o_release_loc         (release_loc),
      .i_release_count       (release_count),
      .o_punit_valid         (o_punit_valid),
      .i_punit_ready         (i_punit_ready),
      .o_punit               (o_punit),
      .i_seq_report_valid    (i_seq_report_valid),
      .o_seq_report_ready    (o_seq_report_ready),
      .i_seq_report          (i_seq_report),
      .i_prog_report_valid   (i_prog_report_valid),
      .o_prog_report_ready   (o_prog_report_ready),
      .i_prog_report         (i_prog_report),
      .i_drop_query_valid    (i_drop_query_valid),
      .o_drop_query_ready    (o_drop_query_ready),
      .i_drop_query_idx      (i_drop_query_idx[IDX_W-1:0]),
      .o_drop_rsp_valid      (o_drop_rsp_valid),
      .o_drop_rsp_drop       (o_drop_rsp_drop),
      .o_xlook_valid         (o_xlook_valid),
      .i_xlook_ready         (i_xlook_ready),
      .o_xlook               (o_xlook),
      .i_xlook_rsp_valid     (i_xlook_rsp_valid),
      .i_xlook_rsp           (i_xlook_rsp),
      .o_xcommit_valid       (o_xcommit_valid),
      .i_xcommit_ready       (i_xcommit_ready),
      .o_xcommit             (o_xcommit),
      .i_xcommit_rsp_valid   (i_xcommit_rsp_valid),
      .i_xcommit_rsp         (i_xcommit_rsp),
      .o_hz_done_valid       (o_hz_done_valid),
      .i_hz_done_ready       (i_hz_done_ready),
      .o_hz_done             (o_hz_done),
      .o_read_job_valid      (o_read_job_valid),
      .i_read_job_ready      (i_read_job_ready),
      .o_read_job            (o_read_job),
      .o_holder_release_valid(o_holder_release_valid),
      .i_holder_release_ready(i_holder_release_ready),
      .o_holder_release      (o_holder_release),
      .o_drop_free_valid     (o_drop_free_valid),
      .i_drop_free_ready     (i_drop_free_ready),
      .o_drop_free_handle    (o_drop_free_handle),
      .o_log_valid           (o_log_valid),
      .i_log_ready           (i_log_ready),
      .o_log                 (o_log),
      .i_read_retire_valid   (i_read_retire_valid),
      .i_read_retire         (i_read_retire),
      .i_epoch_flip          (i_epoch_flip),
      .o_epoch_drained       (o_epoch_drained),
      .o_epoch               (o_epoch),
      .o_seq_wait            (o_seq_wait)
  );

  // checks
`ifndef FORMAL
  a_punit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_punit_valid && !i_punit_ready |=> o_punit_valid && $stable(
      o_punit
  ));
  a_xlook_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_xlook_valid && !i_xlook_ready |=> o_xlook_valid && $stable(
      o_xlook
  ));
  a_xcommit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_xcommit_valid && !i_xcommit_ready |=> o_xcommit_valid && $stable(
      o_xcommit
  ));
  a_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hz_done_valid && !i_hz_done_ready |=> o_hz_done_valid && $stable(
      o_hz_done
  ));
  a_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_read_job_valid && !i_read_job_ready |=> o_read_job_valid && $stable(
      o_read_job
  ));
  a_holder_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_holder_release_valid && !i_holder_release_ready |=>
      o_holder_release_valid && $stable(
      o_holder_release
  ));
  a_seq_input_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seq_report_valid && !o_seq_report_ready |=> i_seq_report_valid && $stable(
      i_seq_report
  ));
  a_prog_input_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_prog_report_valid && !o_prog_report_ready |=>
      i_prog_report_valid && $stable(
      i_prog_report
  ));
  a_report_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_seq_report_valid || 32'(i_seq_report.hz_idx) < UNITS) &&
      (!i_prog_report_valid || 32'(i_prog_report.hz_idx) < UNITS) &&
      (!i_drop_query_valid || 32'(i_drop_query_idx) < UNITS));
  a_ready_low_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_valid_r |-> !o_unit_ready);
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> {
    o_unit_ready,
    o_punit_valid,
    o_seq_report_ready,
    o_prog_report_ready,
    o_drop_query_ready,
    o_drop_rsp_valid,
    o_drop_free_valid,
    o_log_valid,
    o_xlook_valid,
    o_xcommit_valid,
    o_hz_done_valid,
    o_read_job_valid,
    o_holder_release_valid
  } == '0);
  a_flip_when_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_epoch_flip |-> o_epoch_drained);

`ifndef SYNTHESIS
  // requests open on the valid-only channels
  int unsigned look_open_r;
  int unsigned commit_open_r;
  int unsigned reads_open_r[2];

  read_ctx_t job_ctx;
  logic unused_ctx;

  assign job_ctx = read_ctx_t'(o_read_job.ctx);
  assign unused_ctx = ^{job_ctx.reserved, job_ctx.tag, job_ctx.offset};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_open_r   <= 0;
      commit_open_r <= 0;
      reads_open_r  <= '{0, 0};
    end else begin
      look_open_r <= look_open_r + 32'(o_xlook_valid && i_xlook_ready) - 32'(i_xlook_rsp_valid);
      commit_open_r <= commit_open_r + 32'(o_xcommit_valid && i_xcommit_ready) -
          32'(i_xcommit_rsp_valid);
      for (int e = 0; e < 2; e++) begin
        reads_open_r[e] <= reads_open_r[e] +
            32'(o_read_job_valid && i_read_job_ready && job_ctx.read_epoch == 1'(e)) -
            32'(i_read_retire_valid && i_read_retire == 1'(e));
      end
    end
  end

  a_look_rsp_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_xlook_rsp_valid |-> look_open_r != 0);
  a_commit_rsp_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_xcommit_rsp_valid |-> commit_open_r != 0);
  a_rsp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      look_open_r <= RSP_DEPTH && commit_open_r <= RSP_DEPTH);
  a_retire_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_retire_valid |-> reads_open_r[i_read_retire] != 0);
`endif
`endif

endmodule
