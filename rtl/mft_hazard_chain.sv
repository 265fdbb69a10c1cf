module mft_hazard_chain
  import mft_pkg::*;
#(
    parameter  int UNITS       = HZ_UNITS,
    parameter  int LOC_W       = 16,
    parameter  int RSP_DEPTH   = 8,
    parameter  int OUT_DEPTH   = 4,
    parameter  int EPOCH_CNT_W = 20,
    localparam int IDX_W       = $clog2(UNITS),
    parameter  int INIT_W      = 16,
    localparam int STATIC_W    = 2 + 1 + 1 + LBA_W + HANDLE_W + TAG_W + COUNT_W + LOC_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_init_valid,
    input logic [INIT_W-1:0] i_init_index,

    // accepted units
    input  logic             i_new_valid,
    output logic             o_new_ready,
    input  logic [IDX_W-1:0] i_new_idx,
    input  logic [IDX_W-1:0] i_new_prev,
    input  logic             i_new_linked,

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

    // read epochs
    input  logic i_read_retire_valid,
    input  logic i_read_retire,
    input  logic i_epoch_flip,
    output logic o_epoch_drained,
    output logic o_epoch
);

  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int RSP_COUNT_W = $clog2(RSP_DEPTH + 1);
  localparam int FOLLOW_DEPTH = 8;
  localparam int FOLLOW_PTR_W = $clog2(FOLLOW_DEPTH);
  localparam int DEFER_COUNT_W = $clog2(UNITS + 1);
  localparam int IN_DEPTH = 2;
  localparam int NUM_DEFER = 3;
  localparam int DEFER_PUNIT = 0;
  localparam int DEFER_LOOK = 1;
  localparam int DEFER_UPDATE = 2;

  typedef struct packed {
    logic [1:0]         op;
    logic               fua;
    logic               hot;
    lba_t               lba;
    handle_t            handle;
    tag_t               tag;
    logic [COUNT_W-1:0] offset;
    logic [LOC_W-1:0]   loc;
  } static_t;

  // tokens: all earlier units sequenced, no earlier write or deallocate open, head of chain
  typedef struct packed {
    logic    tok_seq;
    logic    tok_clear;
    logic    tok_head;
    logic    released;
    logic    resolved;
    logic    programmed;
    logic    update_sent;
    logic    done;
    logic    passed_seq;
    logic    passed_clear;
    logic    popped;
    holder_t holder;
    entry_t  ppa;
  } dyn_t;

  typedef struct packed {
    logic             valid;
    logic [IDX_W-1:0] idx;
  } link_t;

  typedef enum logic [3:0] {
    CE_NONE        = 4'd0,
    CE_NEW         = 4'd1,
    CE_TOKEN       = 4'd2,
    CE_SEQ         = 4'd3,
    CE_PROG        = 4'd4,
    CE_LOOK_RSP    = 4'd5,
    CE_COMMIT_RSP  = 4'd6,
    CE_EMIT_PUNIT  = 4'd7,
    CE_EMIT_LOOK   = 4'd8,
    CE_EMIT_UPDATE = 4'd9
  } chain_ev_e;

  typedef struct packed {
    chain_ev_e        kind;
    logic [IDX_W-1:0] ridx;
    logic [IDX_W-1:0] sidx;
    logic             linked;
    logic [2:0]       tokens;
    holder_t          holder;
    entry_t           entry;
    logic             unmapped;
    logic             poison;
    logic             epoch;
  } chain_ev_t;

  typedef struct packed {
    entry_t           entry;
    logic             unmapped;
    logic             poison;
    logic             epoch;
    logic [IDX_W-1:0] idx;
  } look_rsp_t;

  typedef struct packed {
    logic [IDX_W-1:0] idx;
    logic [2:0]       tokens;
  } follow_t;

  chain_ev_t ev_r;
  chain_ev_t ev_x_r;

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
      .clk    (i_clk),
      .rst_n  (i_rst_n),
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
      .clk    (i_clk),
      .rst_n  (i_rst_n),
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

  assign unused_rsp_bits = ^{i_xlook_rsp.success, i_xcommit_rsp.old_entry, i_xcommit_rsp.success,
      i_xcommit_rsp.poisoned, i_xcommit_rsp.cookie[XL_COOKIE_W-1:IDX_W], seq_head.seq,
      i_xlook_rsp.cookie[XL_COOKIE_W-2:IDX_W]};

  // marker entries are decoded on the way in to keep the pipeline short
  always_comb begin
    look_rsp_in.entry = i_xlook_rsp.old_entry;
    look_rsp_in.unmapped = i_xlook_rsp.old_entry == ENTRY_UNMAPPED;
    look_rsp_in.poison = i_xlook_rsp.old_entry == ENTRY_POISON || i_xlook_rsp.poisoned;
    look_rsp_in.epoch = i_xlook_rsp.cookie[XL_COOKIE_W-1];
    look_rsp_in.idx = i_xlook_rsp.cookie[IDX_W-1:0];
  end

  mft_fifo #(
      .WIDTH($bits(look_rsp_t)),
      .DEPTH(RSP_DEPTH)
  ) u_look_rsp (
      .clk    (i_clk),
      .rst_n  (i_rst_n),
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
      .clk    (i_clk),
      .rst_n  (i_rst_n),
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

  // follow-up tokens, which may be pushed while full when a token event pops
  follow_t follow_r[FOLLOW_DEPTH];
  logic [FOLLOW_PTR_W-1:0] follow_wr_r;
  logic [FOLLOW_PTR_W-1:0] follow_rd_r;
  logic [FOLLOW_PTR_W:0] follow_count_r;
  logic follow_push;
  follow_t follow_push_data;
  logic follow_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      follow_wr_r    <= '0;
      follow_rd_r    <= '0;
      follow_count_r <= '0;
    end else begin
      if (follow_push) begin
        follow_wr_r <= follow_wr_r + 1'b1;
      end
      if (follow_pop) begin
        follow_rd_r <= follow_rd_r + 1'b1;
      end
      follow_count_r <= follow_count_r + (FOLLOW_PTR_W + 1)'(follow_push) -
          (FOLLOW_PTR_W + 1)'(follow_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (follow_push) begin
      follow_r[follow_wr_r] <= follow_push_data;
    end
  end

  // deferred sends, at most one entry per unit
  logic [NUM_DEFER-1:0] defer_push;
  logic [IDX_W-1:0] defer_push_idx;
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
        .clk    (i_clk),
        .rst_n  (i_rst_n),
        .i_valid(defer_push[q]),
        .o_ready(defer_ready[q]),
        .i_data (defer_push_idx),
        .o_valid(defer_valid[q]),
        .i_ready(defer_pop[q]),
        .o_data (defer_head[q]),
        .o_count(unused_fifo_count),
        .o_empty(defer_empty[q]),
        .o_full (unused_fifo_full)
    );
  end

  // outputs
  logic punit_push;
  place_unit_t punit_data;
  logic punit_ready;
  logic [OUT_COUNT_W-1:0] punit_count;
  logic look_push;
  xlate_req_t look_data;
  logic look_ready;
  logic [OUT_COUNT_W-1:0] look_count;
  logic commit_push;
  xlate_req_t commit_data;
  logic commit_ready;
  logic [OUT_COUNT_W-1:0] commit_count;
  logic done_push;
  unit_done_t done_data;
  logic done_ready;
  logic [OUT_COUNT_W-1:0] done_count;
  logic job_push;
  sched_job_t job_data;
  logic job_ready;
  logic [OUT_COUNT_W-1:0] job_count;
  logic holder_push;
  holder_t holder_data;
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
      .clk    (i_clk),
      .rst_n  (i_rst_n),
      .i_valid(punit_push),
      .o_ready(punit_ready),
      .i_data (punit_data),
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
      .clk    (i_clk),
      .rst_n  (i_rst_n),
      .i_valid(look_push),
      .o_ready(look_ready),
      .i_data (look_data),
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
      .clk    (i_clk),
      .rst_n  (i_rst_n),
      .i_valid(commit_push),
      .o_ready(commit_ready),
      .i_data (commit_data),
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
      .clk    (i_clk),
      .rst_n  (i_rst_n),
      .i_valid(done_push),
      .o_ready(done_ready),
      .i_data (done_data),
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
      .clk    (i_clk),
      .rst_n  (i_rst_n),
      .i_valid(job_push),
      .o_ready(job_ready),
      .i_data (job_data),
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
      .clk    (i_clk),
      .rst_n  (i_rst_n),
      .i_valid(holder_push),
      .o_ready(holder_ready),
      .i_data (holder_data),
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
      look_used_r   <= look_used_r + RSP_COUNT_W'(look_push) - RSP_COUNT_W'(look_rsp_pop);
      commit_used_r <= commit_used_r + RSP_COUNT_W'(commit_push) - RSP_COUNT_W'(commit_rsp_pop);
    end
  end

  assign look_credit   = 32'(look_used_r) < RSP_DEPTH;
  assign commit_credit = 32'(commit_used_r) < RSP_DEPTH;

  // admission, one event per cycle in fixed priority
  logic room_follow;
  logic room_release;
  logic room_done;
  logic room_job;
  logic room_holder;
  logic emit_punit_ok;
  logic emit_look_ok;
  logic emit_update_ok;
  logic admit_token;
  logic admit_commit;
  logic admit_look;
  logic admit_prog;
  logic admit_seq;
  logic admit_emit_update;
  logic admit_emit_look;
  logic admit_emit_punit;
  logic admit_new;

  assign room_follow = 32'(follow_count_r) + 3 <= FOLLOW_DEPTH;
  assign room_release = 32'(i_release_count) + 2 <= 4;
  assign room_done = 32'(done_count) + 2 <= OUT_DEPTH;
  assign room_job = 32'(job_count) + 2 <= OUT_DEPTH;
  assign room_holder = 32'(holder_count) + 2 <= OUT_DEPTH;
  assign emit_punit_ok = 32'(punit_count) + 2 <= OUT_DEPTH;
  assign emit_look_ok = 32'(look_count) + 2 <= OUT_DEPTH && 32'(look_used_r) + 2 <= RSP_DEPTH;
  assign emit_update_ok = 32'(commit_count) + 2 <= OUT_DEPTH && 32'(commit_used_r) + 2 <= RSP_DEPTH;

  always_comb begin
    admit_token = 1'b0;
    admit_commit = 1'b0;
    admit_look = 1'b0;
    admit_prog = 1'b0;
    admit_seq = 1'b0;
    admit_emit_update = 1'b0;
    admit_emit_look = 1'b0;
    admit_emit_punit = 1'b0;
    admit_new = 1'b0;
    if (i_init_valid) begin
      admit_token = 1'b0;
    end else if (follow_count_r != '0 && room_release) begin
      admit_token = 1'b1;
    end else if (commit_rsp_valid && room_holder && room_done && room_follow && room_release) begin
      admit_commit = 1'b1;
    end else if (look_rsp_valid && room_done && room_job && room_follow && room_release) begin
      admit_look = 1'b1;
    end else if (prog_valid) begin
      admit_prog = 1'b1;
    end else if (seq_valid && room_follow) begin
      admit_seq = 1'b1;
    end else if (defer_valid[DEFER_UPDATE] && emit_update_ok) begin
      admit_emit_update = 1'b1;
    end else if (defer_valid[DEFER_LOOK] && emit_look_ok) begin
      admit_emit_look = 1'b1;
    end else if (defer_valid[DEFER_PUNIT] && emit_punit_ok) begin
      admit_emit_punit = 1'b1;
    end else if (i_new_valid && room_release) begin
      admit_new = 1'b1;
    end
  end

  assign follow_pop = admit_token;
  assign commit_rsp_pop = admit_commit;
  assign look_rsp_pop = admit_look;
  assign prog_pop = admit_prog;
  assign seq_pop = admit_seq;
  assign defer_pop[DEFER_UPDATE] = admit_emit_update;
  assign defer_pop[DEFER_LOOK] = admit_emit_look;
  assign defer_pop[DEFER_PUNIT] = admit_emit_punit;
  assign o_new_ready = admit_new;

  always_comb begin
    ev_r = '0;
    ev_r.kind = CE_NONE;
    if (admit_token) begin
      ev_r.kind   = CE_TOKEN;
      ev_r.ridx   = follow_r[follow_rd_r].idx;
      ev_r.tokens = follow_r[follow_rd_r].tokens;
    end else if (admit_commit) begin
      ev_r.kind = CE_COMMIT_RSP;
      ev_r.ridx = commit_rsp_head;
    end else if (admit_look) begin
      ev_r.kind = CE_LOOK_RSP;
      ev_r.ridx = look_rsp_head.idx;
      ev_r.entry = look_rsp_head.entry;
      ev_r.unmapped = look_rsp_head.unmapped;
      ev_r.poison = look_rsp_head.poison;
      ev_r.epoch = look_rsp_head.epoch;
    end else if (admit_prog) begin
      ev_r.kind  = CE_PROG;
      ev_r.ridx  = prog_head.hz_idx[IDX_W-1:0];
      ev_r.entry = prog_head.ppa;
    end else if (admit_seq) begin
      ev_r.kind   = CE_SEQ;
      ev_r.ridx   = seq_head.hz_idx[IDX_W-1:0];
      ev_r.holder = seq_head.holder;
    end else if (admit_emit_update) begin
      ev_r.kind = CE_EMIT_UPDATE;
      ev_r.ridx = defer_head[DEFER_UPDATE];
    end else if (admit_emit_look) begin
      ev_r.kind = CE_EMIT_LOOK;
      ev_r.ridx = defer_head[DEFER_LOOK];
    end else if (admit_emit_punit) begin
      ev_r.kind = CE_EMIT_PUNIT;
      ev_r.ridx = defer_head[DEFER_PUNIT];
    end else if (admit_new) begin
      ev_r.kind   = CE_NEW;
      ev_r.ridx   = i_new_prev;
      ev_r.linked = i_new_linked;
    end
    ev_r.sidx = (ev_r.kind == CE_NEW) ? i_new_idx : ev_r.ridx;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_x_r.kind <= CE_NONE;
    end else begin
      ev_x_r.kind <= ev_r.kind;
    end
  end

  always_ff @(posedge i_clk) begin
    ev_x_r.ridx     <= ev_r.ridx;
    ev_x_r.sidx     <= ev_r.sidx;
    ev_x_r.linked   <= ev_r.linked;
    ev_x_r.tokens   <= ev_r.tokens;
    ev_x_r.holder   <= ev_r.holder;
    ev_x_r.entry    <= ev_r.entry;
    ev_x_r.unmapped <= ev_r.unmapped;
    ev_x_r.poison   <= ev_r.poison;
    ev_x_r.epoch    <= ev_r.epoch;
  end

  // unit state RAMs
  logic dyn_wr_en;
  logic [IDX_W-1:0] dyn_wr_addr;
  dyn_t dyn_wr_data;
  dyn_t dyn_rdata;
  logic next_wr_en;
  logic [IDX_W-1:0] next_wr_addr;
  link_t next_wr_data;
  link_t next_rdata;
  logic last_dyn_valid_r;
  logic [IDX_W-1:0] last_dyn_addr_r;
  dyn_t last_dyn_data_r;
  logic last_next_valid_r;
  logic [IDX_W-1:0] last_next_addr_r;
  link_t last_next_data_r;

  assign o_static_rd_en   = ev_r.kind != CE_NONE;
  assign o_static_rd_addr = ev_r.sidx;

  mft_ram_1r1w #(
      .WIDTH($bits(dyn_t)),
      .DEPTH(UNITS)
  ) u_dyn (
      .clk      (i_clk),
      .rst_n    (i_rst_n),
      .i_rd_en  (ev_r.kind != CE_NONE),
      .i_rd_addr(ev_r.ridx),
      .o_rd_data(dyn_rdata),
      .i_wr_en  (dyn_wr_en),
      .i_wr_addr(dyn_wr_addr),
      .i_wr_data(dyn_wr_data)
  );

  mft_ram_1r1w #(
      .WIDTH($bits(link_t)),
      .DEPTH(UNITS)
  ) u_next (
      .clk      (i_clk),
      .rst_n    (i_rst_n),
      .i_rd_en  (ev_r.kind != CE_NONE),
      .i_rd_addr(ev_r.ridx),
      .o_rd_data(next_rdata),
      .i_wr_en  (next_wr_en),
      .i_wr_addr(next_wr_addr),
      .i_wr_data(next_wr_data)
  );

  // one-deep forwarding covers the write made while the read was sampled
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_dyn_valid_r  <= 1'b0;
      last_next_valid_r <= 1'b0;
    end else begin
      last_dyn_valid_r  <= dyn_wr_en;
      last_next_valid_r <= next_wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    last_dyn_addr_r  <= dyn_wr_addr;
    last_dyn_data_r  <= dyn_wr_data;
    last_next_addr_r <= next_wr_addr;
    last_next_data_r <= next_wr_data;
  end

  static_t st;
  dyn_t dyn_x;
  link_t next_x;

  assign st = static_t'(i_static_rd_data);
  assign dyn_x = (last_dyn_valid_r && last_dyn_addr_r == ev_x_r.ridx) ? last_dyn_data_r : dyn_rdata;
  assign next_x = (last_next_valid_r && last_next_addr_r == ev_x_r.ridx) ?
      last_next_data_r : next_rdata;

  // read epochs
  logic epoch_r;
  logic [EPOCH_CNT_W-1:0] epoch_count_r[2];
  logic retire_resolved;
  logic retire_resolved_epoch;

  // decision
  dyn_t u;
  logic [IDX_W-1:0] unit_idx;
  logic is_read;
  logic is_dealloc;
  logic evaluate;
  logic next_valid;
  logic want_release;
  logic want_update;
  logic pass_seq;
  logic pass_clear;
  logic pass_head;
  logic want_punit;
  logic want_look;
  logic emit_punit;
  logic emit_look;
  logic emit_update;

  always_comb begin
    u = dyn_x;
    unit_idx = ev_x_r.ridx;
    next_valid = next_x.valid;
    evaluate = 1'b1;
    is_read = st.op == UOP_READ;
    is_dealloc = st.op == UOP_DEALLOCATE;
    done_push = 1'b0;
    done_data = '0;
    done_data.tag = st.tag;
    done_data.offset = st.offset;
    done_data.status = HST_OK;
    job_push = 1'b0;
    holder_push = 1'b0;
    o_release_valid = 1'b0;
    o_release_check = 1'b0;
    o_release_write = 1'b0;
    o_release_idx = ev_x_r.ridx;
    o_release_loc = st.loc;
    next_wr_en = 1'b0;
    next_wr_addr = ev_x_r.ridx;
    next_wr_data = '0;
    retire_resolved = 1'b0;
    retire_resolved_epoch = ev_x_r.epoch;
    emit_punit = 1'b0;
    emit_look = 1'b0;
    emit_update = 1'b0;

    case (ev_x_r.kind)
      CE_NEW: begin
        unit_idx = ev_x_r.sidx;
        next_valid = 1'b0;
        u = '0;
        if (ev_x_r.linked) begin
          u.tok_seq   = dyn_x.passed_seq;
          u.tok_clear = dyn_x.passed_clear;
          u.tok_head  = dyn_x.popped;
          if (dyn_x.popped) begin
            o_release_valid = 1'b1;
          end else begin
            next_wr_en   = 1'b1;
            next_wr_data = '{valid: 1'b1, idx: ev_x_r.sidx};
          end
        end else begin
          u.tok_seq   = 1'b1;
          u.tok_clear = 1'b1;
          u.tok_head  = 1'b1;
        end
      end
      CE_TOKEN: begin
        u.tok_seq   = u.tok_seq || ev_x_r.tokens[2];
        u.tok_clear = u.tok_clear || ev_x_r.tokens[1];
        u.tok_head  = u.tok_head || ev_x_r.tokens[0];
      end
      CE_SEQ: begin
        u.resolved = 1'b1;
        u.holder   = ev_x_r.holder;
      end
      CE_PROG: begin
        u.programmed = 1'b1;
        u.ppa = ev_x_r.entry;
      end
      CE_LOOK_RSP: begin
        u.resolved = 1'b1;
        u.done = 1'b1;
        if (ev_x_r.unmapped || ev_x_r.poison) begin
          done_push = 1'b1;
          done_data.status = ev_x_r.unmapped ? HST_DEALLOCATED : HST_MEDIA_ERROR;
          retire_resolved = 1'b1;
        end else begin
          job_push = 1'b1;
        end
      end
      CE_COMMIT_RSP: begin
        u.done = 1'b1;
        holder_push = 1'b1;
        done_push = is_dealloc || st.fua;
      end
      CE_EMIT_PUNIT: begin
        evaluate   = 1'b0;
        emit_punit = 1'b1;
      end
      CE_EMIT_LOOK: begin
        evaluate  = 1'b0;
        emit_look = 1'b1;
      end
      CE_EMIT_UPDATE: begin
        evaluate = 1'b0;
        emit_update = 1'b1;
      end
      default: begin
        evaluate = 1'b0;
      end
    endcase

    // rules of the chain
    want_release = evaluate && !u.released && (is_read ? u.tok_clear : u.tok_seq);
    want_update = evaluate && !is_read && !u.update_sent && u.tok_head && u.resolved &&
        (is_dealloc || u.programmed);
    pass_seq = evaluate && !u.passed_seq && u.tok_seq && u.resolved;
    pass_clear = evaluate && !u.passed_clear && u.tok_clear && (is_read || u.done);
    pass_head = evaluate && !u.popped && u.tok_head && u.done;

    u.released = u.released || want_release;
    u.update_sent = u.update_sent || want_update;
    u.passed_seq = u.passed_seq || pass_seq;
    u.passed_clear = u.passed_clear || pass_clear;
    u.popped = u.popped || pass_head;

    want_punit = want_release && !is_read;
    want_look = want_release && is_read;

    if (pass_head) begin
      o_release_valid = 1'b1;
      o_release_idx   = unit_idx;
      o_release_write = st.op == UOP_WRITE;
      if (next_valid) begin
        next_wr_en   = 1'b1;
        next_wr_addr = unit_idx;
        next_wr_data = '0;
      end else begin
        o_release_check = 1'b1;
      end
    end

    dyn_wr_en   = evaluate;
    dyn_wr_addr = unit_idx;
    dyn_wr_data = u;
    if (i_init_valid) begin
      next_wr_en   = 32'(i_init_index) < UNITS;
      next_wr_addr = IDX_W'(i_init_index);
      next_wr_data = '0;
    end
  end

  assign follow_push = evaluate && next_valid && (pass_seq || pass_clear || pass_head);
  assign follow_push_data = '{idx: next_x.idx, tokens: {pass_seq, pass_clear, pass_head}};

  // sends go straight out when nothing is deferred ahead of them
  logic direct_punit;
  logic direct_look;
  logic direct_update;

  assign direct_punit = defer_empty[DEFER_PUNIT] && punit_ready;
  assign direct_look = defer_empty[DEFER_LOOK] && look_ready && look_credit;
  assign direct_update = defer_empty[DEFER_UPDATE] && commit_ready && commit_credit;

  assign punit_push = emit_punit || (want_punit && direct_punit);
  assign look_push = emit_look || (want_look && direct_look);
  assign commit_push = emit_update || (want_update && direct_update);
  assign defer_push[DEFER_PUNIT] = want_punit && !direct_punit;
  assign defer_push[DEFER_LOOK] = want_look && !direct_look;
  assign defer_push[DEFER_UPDATE] = want_update && !direct_update;
  assign defer_push_idx = unit_idx;

  always_comb begin
    punit_data = '0;
    punit_data.dealloc = is_dealloc;
    punit_data.fua = st.fua && !is_dealloc;
    punit_data.hot_hint = st.hot;
    punit_data.lba = st.lba;
    punit_data.handle = is_dealloc ? '0 : st.handle;
    punit_data.hz_idx = hz_idx_t'(unit_idx);
    punit_data.tag = st.tag;
    punit_data.offset = st.offset;

    look_data = '0;
    look_data.op = XOP_LOOKUP;
    look_data.lba = st.lba;
    look_data.cookie = XL_COOKIE_W'(unit_idx);
    look_data.cookie[XL_COOKIE_W-1] = epoch_r;

    commit_data = '0;
    commit_data.op = XOP_UPDATE;
    commit_data.lba = st.lba;
    commit_data.new_entry = is_dealloc ? ENTRY_UNMAPPED : u.ppa;
    commit_data.cookie = XL_COOKIE_W'(unit_idx);

    job_data = '0;
    job_data.cls = CLS_HOST_READ;
    job_data.op = NOP_READ;
    job_data.ppa = ev_x_r.entry;
    job_data.handle = st.handle;
    job_data.ctx = read_ctx_t'{
        reserved: '0,
        read_epoch: ev_x_r.epoch,
        tag: st.tag,
        offset: st.offset
    };

    holder_data = u.holder;
  end

  // epoch counters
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
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(look_used_r) <= RSP_DEPTH && 32'(commit_used_r) <= RSP_DEPTH);
  a_follow_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(follow_count_r) <= FOLLOW_DEPTH &&
      (!follow_push || follow_pop || 32'(follow_count_r) < FOLLOW_DEPTH));
  a_defer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (defer_push & ~defer_ready) == '0);
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!punit_push || punit_ready) && (!look_push || look_ready) &&
      (!commit_push || commit_ready) && (!done_push || done_ready) &&
      (!job_push || job_ready) && (!holder_push || holder_ready));
  a_release_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release_valid |-> i_release_ready);
  a_one_send :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(want_release && want_update));
  a_no_event_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_valid |-> ev_x_r.kind == CE_NONE);
  a_link_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_x_r.kind == CE_NEW && ev_x_r.linked |-> !next_x.valid);
  a_seq_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_x_r.kind == CE_SEQ |-> st.op != UOP_READ && dyn_x.released && !dyn_x.resolved);
  a_prog_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_x_r.kind == CE_PROG |-> st.op == UOP_WRITE && dyn_x.released && !dyn_x.programmed);
  a_lookup_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_x_r.kind == CE_LOOK_RSP |-> is_read && dyn_x.released && !dyn_x.done);
  a_commit_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_x_r.kind == CE_COMMIT_RSP |-> !is_read && dyn_x.update_sent && !dyn_x.done);
  a_token_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_x_r.kind == CE_TOKEN |->
      (ev_x_r.tokens & {dyn_x.tok_seq, dyn_x.tok_clear, dyn_x.tok_head}) == '0);
  a_head_has_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      evaluate && u.tok_head |-> u.tok_seq && u.tok_clear);
  a_epoch_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      epoch_count_r[0] != '1 && epoch_count_r[1] != '1);
`endif

endmodule
