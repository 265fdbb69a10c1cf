module mft_hazard_chain_send
  import mft_pkg::*;
#(
    parameter  int UNITS     = HZ_UNITS,
    parameter  int RSP_DEPTH = 8,
    parameter  int OUT_DEPTH = 4,
    localparam int IDX_W     = $clog2(UNITS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // sends of the evaluated unit
    input  logic                    i_want_punit,
    input  logic                    i_want_look,
    input  logic                    i_want_update,
    input  logic                    i_emit_punit,
    input  logic                    i_emit_look,
    input  logic                    i_emit_update,
    input  logic        [IDX_W-1:0] i_send_idx,
    input  logic        [IDX_W-1:0] i_update_idx,
    input  place_unit_t             i_punit_data,
    input  xlate_req_t              i_look_data,
    input  xlate_req_t              i_commit_data,
    output logic                    o_look_push,

    // deferred sends
    output logic             o_defer_punit_valid,
    input  logic             i_defer_punit_pop,
    output logic [IDX_W-1:0] o_defer_punit_idx,
    output logic             o_defer_look_valid,
    input  logic             i_defer_look_pop,
    output logic [IDX_W-1:0] o_defer_look_idx,
    output logic             o_defer_update_valid,
    input  logic             i_defer_update_pop,
    output logic [IDX_W-1:0] o_defer_update_idx,
    output logic             o_emit_punit_ok,
    output logic             o_emit_look_ok,
    output logic             o_emit_update_ok,

    // responses taken by the engine
    input logic i_look_rsp_pop,
    input logic i_commit_rsp_pop,

    input  logic       i_done_push,
    input  unit_done_t i_done_data,
    output logic       o_room_done,
    input  logic       i_job_push,
    input  sched_job_t i_job_data,
    output logic       o_room_job,
    input  logic       i_holder_push,
    input  holder_t    i_holder_data,
    output logic       o_room_holder,

    output logic        o_punit_valid,
    input  logic        i_punit_ready,
    output place_unit_t o_punit,

    output logic       o_xlook_valid,
    input  logic       i_xlook_ready,
    output xlate_req_t o_xlook,

    output logic       o_xcommit_valid,
    input  logic       i_xcommit_ready,
    output xlate_req_t o_xcommit,

    output logic       o_hz_done_valid,
    input  logic       i_hz_done_ready,
    output unit_done_t o_hz_done,

    output logic       o_read_job_valid,
    input  logic       i_read_job_ready,
    output sched_job_t o_read_job,

    output logic    o_holder_release_valid,
    input  logic    i_holder_release_ready,
    output holder_t o_holder_release
);

  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int RSP_COUNT_W = $clog2(RSP_DEPTH + 1);
  localparam int DEFER_COUNT_W = $clog2(UNITS + 1);
  localparam int NUM_DEFER = 3;
  localparam int DEFER_PUNIT = 0;
  localparam int DEFER_LOOK = 1;
  localparam int DEFER_UPDATE = 2;

  // deferred sends, at most one entry per unit
  logic [NUM_DEFER-1:0] defer_push;
  logic [IDX_W-1:0] defer_push_idx[NUM_DEFER];
  logic [NUM_DEFER-1:0] defer_valid;
  logic [NUM_DEFER-1:0] defer_ready;
  logic [NUM_DEFER-1:0] defer_empty;
  logic [NUM_DEFER-1:0] defer_pop;
  logic [IDX_W-1:0] defer_head[NUM_DEFER];

  for (genvar q = 0; q < NUM_DEFER; q++) begin : g_defer
    logic [DEFER_COUNT_W-1:0] unused_fifo_count;
    logic unused_fifo_full;

    mft_fifo_ram #(
        .WIDTH(IDX_W),
        .DEPTH(UNITS)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(defer_push[q]),
        .o_ready(defer_ready[q]),
        .i_data (defer_push_idx[q]),
        .o_valid(defer_valid[q]),
        .i_ready(defer_pop[q]),
        .o_data (defer_head[q]),
        .o_count(unused_fifo_count),
        .o_empty(defer_empty[q]),
        .o_full (unused_fifo_full)
    );
  end

  assign defer_pop[DEFER_PUNIT] = i_defer_punit_pop;
  assign defer_pop[DEFER_LOOK] = i_defer_look_pop;
  assign defer_pop[DEFER_UPDATE] = i_defer_update_pop;
  assign o_defer_punit_valid = defer_valid[DEFER_PUNIT];
  assign o_defer_look_valid = defer_valid[DEFER_LOOK];
  assign o_defer_update_valid = defer_valid[DEFER_UPDATE];
  assign o_defer_punit_idx = defer_head[DEFER_PUNIT];
  assign o_defer_look_idx = defer_head[DEFER_LOOK];
  assign o_defer_update_idx = defer_head[DEFER_UPDATE];

  // outputs
  logic punit_push;
  logic punit_ready;
  logic [OUT_COUNT_W-1:0] punit_count;
  logic look_push;
  logic look_ready;
  logic [OUT_COUNT_W-1:0] look_count;
  logic commit_push;
  logic commit_ready;
  logic [OUT_COUNT_W-1:0] commit_count;
  logic done_ready;
  logic [OUT_COUNT_W-1:0] done_count;
  logic job_ready;
  logic [OUT_COUNT_W-1:0] job_count;
  logic holder_ready;
  logic [OUT_COUNT_W-1:0] holder_count;

  logic unused_punit_out_empty;
  logic unused_punit_out_full;
  logic unused_look_out_empty;
  logic unused_look_out_full;
  logic unused_commit_out_empty;
  logic unused_commit_out_full;
  logic unused_done_out_empty;
  logic unused_done_out_full;
  logic unused_job_out_empty;
  logic unused_job_out_full;
  logic unused_holder_out_empty;
  logic unused_holder_out_full;

  mft_fifo #(
      .WIDTH($bits(place_unit_t)),
      .DEPTH(OUT_DEPTH)
  ) u_punit_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(punit_push),
      .o_ready(punit_ready),
      .i_data (i_punit_data),
      .o_valid(o_punit_valid),
      .i_ready(i_punit_ready),
      .o_data (o_punit),
      .o_count(punit_count),
      .o_empty(unused_punit_out_empty),
      .o_full (unused_punit_out_full)
  );

  mft_fifo #(
      .WIDTH($bits(xlate_req_t)),
      .DEPTH(OUT_DEPTH)
  ) u_look_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(look_push),
      .o_ready(look_ready),
      .i_data (i_look_data),
      .o_valid(o_xlook_valid),
      .i_ready(i_xlook_ready),
      .o_data (o_xlook),
      .o_count(look_count),
      .o_empty(unused_look_out_empty),
      .o_full (unused_look_out_full)
  );

  mft_fifo #(
      .WIDTH($bits(xlate_req_t)),
      .DEPTH(OUT_DEPTH)
  ) u_commit_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(commit_push),
      .o_ready(commit_ready),
      .i_data (i_commit_data),
      .o_valid(o_xcommit_valid),
      .i_ready(i_xcommit_ready),
      .o_data (o_xcommit),
      .o_count(commit_count),
      .o_empty(unused_commit_out_empty),
      .o_full (unused_commit_out_full)
  );

  mft_fifo #(
      .WIDTH($bits(unit_done_t)),
      .DEPTH(OUT_DEPTH)
  ) u_done_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_done_push),
      .o_ready(done_ready),
      .i_data (i_done_data),
      .o_valid(o_hz_done_valid),
      .i_ready(i_hz_done_ready),
      .o_data (o_hz_done),
      .o_count(done_count),
      .o_empty(unused_done_out_empty),
      .o_full (unused_done_out_full)
  );

  mft_fifo #(
      .WIDTH($bits(sched_job_t)),
      .DEPTH(OUT_DEPTH)
  ) u_job_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_job_push),
      .o_ready(job_ready),
      .i_data (i_job_data),
      .o_valid(o_read_job_valid),
      .i_ready(i_read_job_ready),
      .o_data (o_read_job),
      .o_count(job_count),
      .o_empty(unused_job_out_empty),
      .o_full (unused_job_out_full)
  );

  mft_fifo #(
      .WIDTH($bits(holder_t)),
      .DEPTH(OUT_DEPTH)
  ) u_holder_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_holder_push),
      .o_ready(holder_ready),
      .i_data (i_holder_data),
      .o_valid(o_holder_release_valid),
      .i_ready(i_holder_release_ready),
      .o_data (o_holder_release),
      .o_count(holder_count),
      .o_empty(unused_holder_out_empty),
      .o_full (unused_holder_out_full)
  );

  // translation credits cover the response FIFOs
  logic [RSP_COUNT_W-1:0] look_used_r;
  logic [RSP_COUNT_W-1:0] commit_used_r;
  logic look_credit;
  logic commit_credit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_used_r   <= '0;
      commit_used_r <= '0;
    end else begin
      look_used_r   <= look_used_r + RSP_COUNT_W'(look_push) - RSP_COUNT_W'(i_look_rsp_pop);
      commit_used_r <= commit_used_r + RSP_COUNT_W'(commit_push) - RSP_COUNT_W'(i_commit_rsp_pop);
    end
  end

  assign look_credit = 32'(look_used_r) < RSP_DEPTH;
  assign commit_credit = 32'(commit_used_r) < RSP_DEPTH;

  // room for the event in flight and the one being admitted
  assign o_room_done = 32'(done_count) + 2 <= OUT_DEPTH;
  assign o_room_job = 32'(job_count) + 2 <= OUT_DEPTH;
  assign o_room_holder = 32'(holder_count) + 2 <= OUT_DEPTH;
  assign o_emit_punit_ok = 32'(punit_count) + 2 <= OUT_DEPTH;
  assign o_emit_look_ok = 32'(look_count) + 2 <= OUT_DEPTH && 32'(look_used_r) + 2 <= RSP_DEPTH;
  assign o_emit_update_ok = 32'(commit_count) + 2 <= OUT_DEPTH &&
      32'(commit_used_r) + 2 <= RSP_DEPTH;

  // sends go straight out when nothing is deferred ahead of them
  logic direct_punit;
  logic direct_look;
  logic direct_update;

  assign direct_punit = defer_empty[DEFER_PUNIT] && punit_ready;
  assign direct_look = defer_empty[DEFER_LOOK] && look_ready && look_credit;
  assign direct_update = defer_empty[DEFER_UPDATE] && commit_ready && commit_credit;

  assign punit_push = i_emit_punit || (i_want_punit && direct_punit);
  assign look_push = i_emit_look || (i_want_look && direct_look);
  assign commit_push = i_emit_update || (i_want_update && direct_update);
  assign defer_push[DEFER_PUNIT] = i_want_punit && !direct_punit;
  assign defer_push[DEFER_LOOK] = i_want_look && !direct_look;
  assign defer_push[DEFER_UPDATE] = i_want_update && !direct_update;
  assign defer_push_idx[DEFER_PUNIT] = i_send_idx;
  assign defer_push_idx[DEFER_LOOK] = i_send_idx;
  assign defer_push_idx[DEFER_UPDATE] = i_update_idx;
  assign o_look_push = look_push;

  // checks
`ifndef FORMAL
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(look_used_r) <= RSP_DEPTH && 32'(commit_used_r) <= RSP_DEPTH);
  a_defer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (defer_push & ~defer_ready) == '0);
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!punit_push || punit_ready) && (!look_push || look_ready) &&
      (!commit_push || commit_ready) && (!i_done_push || done_ready) &&
      (!i_job_push || job_ready) && (!i_holder_push || holder_ready));
`endif

endmodule
