module mft_hazard_chain_pick
  import mft_pkg::*;
  import mft_hazard_pkg::*;
#(
    parameter  int UNITS    = HZ_UNITS,
    parameter  int STATIC_W = 128,
    localparam int IDX_W    = $clog2(UNITS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_valid,

    // event sources
    input  logic                i_new_valid,
    output logic                o_new_ready,
    input  logic [   IDX_W-1:0] i_new_idx,
    input  logic [   IDX_W-1:0] i_new_prev,
    input  logic                i_new_linked,
    input  logic [STATIC_W-1:0] i_new_static,

    input  logic                    i_seq_valid,
    output logic                    o_seq_pop,
    input  logic    [    IDX_W-1:0] i_seq_idx,
    input  holder_t                 i_seq_holder,
    input  logic    [SEQ_LOW_W-1:0] i_seq_low,

    input  logic             i_prog_valid,
    output logic             o_prog_pop,
    input  logic [IDX_W-1:0] i_prog_idx,
    input  ppa_t             i_prog_ppa,

    input  logic               i_look_rsp_valid,
    output logic               o_look_rsp_pop,
    input  logic   [IDX_W-1:0] i_look_rsp_idx,
    input  entry_t             i_look_rsp_entry,
    input  logic               i_look_rsp_unmapped,
    input  logic               i_look_rsp_poison,
    input  logic               i_look_rsp_fail,
    input  logic               i_look_rsp_epoch,

    input  logic             i_commit_rsp_valid,
    output logic             o_commit_rsp_pop,
    input  logic [IDX_W-1:0] i_commit_rsp_idx,

    input  logic             i_drop_valid,
    output logic             o_drop_pop,
    input  logic [IDX_W-1:0] i_drop_idx,

    input  logic             i_defer_punit_valid,
    output logic             o_defer_punit_pop,
    input  logic [IDX_W-1:0] i_defer_punit_idx,
    input  logic             i_defer_look_valid,
    output logic             o_defer_look_pop,
    input  logic [IDX_W-1:0] i_defer_look_idx,
    input  logic             i_defer_update_valid,
    output logic             o_defer_update_pop,
    input  logic [IDX_W-1:0] i_defer_update_idx,

    // token messages from the second stage
    input logic             i_follow_push,
    input logic [IDX_W-1:0] i_follow_idx,
    input logic [      2:0] i_follow_tokens,
    input logic             i_follow_pred_valid,
    input logic [IDX_W-1:0] i_follow_pred_idx,

    // wake messages to dropped predecessors
    input logic             i_wake_push,
    input logic [IDX_W-1:0] i_wake_idx,

    // output room
    input logic [2:0] i_release_count,
    input logic       i_room_done,
    input logic       i_room_job,
    input logic       i_room_holder,
    input logic       i_room_free,
    input logic       i_emit_punit_ok,
    input logic       i_emit_look_ok,
    input logic       i_emit_update_ok,

    // record write buffers nearly full
    input logic i_hold,

    // first stage reads
    output logic             o_rd_en,
    output logic [IDX_W-1:0] o_rd_idx,

    // second stage event
    output chain_ev_e             o_kind,
    output logic      [IDX_W-1:0] o_ridx,
    output logic      [      2:0] o_tokens,
    output holder_t               o_holder,
    output entry_t                o_entry,
    output logic                  o_unmapped,
    output logic                  o_poison,
    output logic                  o_fail,
    output logic                  o_epoch,
    output logic                  o_pred_valid,
    output logic      [IDX_W-1:0] o_pred_idx,

    // second stage arrival, beside the event on the fast lane when unlinked
    output logic                o_fast,
    output logic [   IDX_W-1:0] o_new_idx,
    output logic [STATIC_W-1:0] o_new_static
);

  localparam int FOLLOW_DEPTH = 8;
  localparam int FOLLOW_PTR_W = $clog2(FOLLOW_DEPTH);
  localparam int WAKE_DEPTH = 4;
  localparam int WAKE_PTR_W = $clog2(WAKE_DEPTH);

  typedef struct packed {
    chain_ev_e        kind;
    logic [IDX_W-1:0] ridx;
    logic [2:0]       tokens;
    holder_t          holder;
    entry_t           entry;
    logic             unmapped;
    logic             poison;
    logic             fail;
    logic             epoch;
    logic             pred_valid;
    logic [IDX_W-1:0] pred_idx;
  } chain_ev_t;

  typedef struct packed {
    logic [IDX_W-1:0] idx;
    logic [2:0]       tokens;
    logic             pred_valid;
    logic [IDX_W-1:0] pred_idx;
  } follow_t;

  chain_ev_t ev_r;
  chain_ev_t ev_x_r;

  // inputs under the names of the admission rules
  logic seq_valid;
  logic prog_valid;
  logic look_rsp_valid;
  logic commit_rsp_valid;
  logic room_done;
  logic room_job;
  logic room_holder;

  assign seq_valid = i_seq_valid;
  assign prog_valid = i_prog_valid;
  assign look_rsp_valid = i_look_rsp_valid;
  assign commit_rsp_valid = i_commit_rsp_valid;
  assign room_done = i_room_done;
  assign room_job = i_room_job;
  assign room_holder = i_room_holder;

  // follow-up tokens, which may be pushed while full when a token event pops
  follow_t follow_r[FOLLOW_DEPTH];
  logic [FOLLOW_PTR_W-1:0] follow_wr_r;
  logic [FOLLOW_PTR_W-1:0] follow_rd_r;
  logic [FOLLOW_PTR_W:0] follow_count_r;
  logic follow_push;
  follow_t follow_push_data;
  logic follow_pop;

  assign follow_push = i_follow_push;
  assign follow_push_data = '{
          idx: i_follow_idx,
          tokens: i_follow_tokens,
          pred_valid: i_follow_pred_valid,
          pred_idx: i_follow_pred_idx
      };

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

  // wake messages
  logic [IDX_W-1:0] wake_r[WAKE_DEPTH];
  logic [WAKE_PTR_W-1:0] wake_wr_r;
  logic [WAKE_PTR_W-1:0] wake_rd_r;
  logic [WAKE_PTR_W:0] wake_count_r;
  logic wake_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_wr_r    <= '0;
      wake_rd_r    <= '0;
      wake_count_r <= '0;
    end else begin
      if (i_wake_push) begin
        wake_wr_r <= wake_wr_r + 1'b1;
      end
      if (wake_pop) begin
        wake_rd_r <= wake_rd_r + 1'b1;
      end
      wake_count_r <= wake_count_r + (WAKE_PTR_W + 1)'(i_wake_push) - (WAKE_PTR_W + 1)'(wake_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wake_push) begin
      wake_r[wake_wr_r] <= i_wake_idx;
    end
  end

  // admission, one event per cycle in fixed priority
  logic room_follow;
  logic room_release;
  logic emit_punit_ok;
  logic emit_look_ok;
  logic emit_update_ok;
  logic room_wake;
  logic admit_token;
  logic admit_wake;
  logic admit_drop;
  logic admit_commit;
  logic admit_look;
  logic admit_prog;
  logic admit_seq;
  logic admit_emit_update;
  logic admit_emit_look;
  logic admit_emit_punit;
  logic admit_new;
  logic admit_fast;

  assign room_follow = 32'(follow_count_r) + 3 <= FOLLOW_DEPTH;
  assign room_release = 32'(i_release_count) + 2 <= 4;

  // the event in the second stage may push one wake message besides the admitted one
  assign room_wake = 32'(wake_count_r) + 2 <= WAKE_DEPTH;
  assign emit_punit_ok = i_emit_punit_ok;
  assign emit_look_ok = i_emit_look_ok;
  assign emit_update_ok = i_emit_update_ok;

  always_comb begin
    admit_token = 1'b0;
    admit_wake = 1'b0;
    admit_drop = 1'b0;
    admit_commit = 1'b0;
    admit_look = 1'b0;
    admit_prog = 1'b0;
    admit_seq = 1'b0;
    admit_emit_update = 1'b0;
    admit_emit_look = 1'b0;
    admit_emit_punit = 1'b0;
    admit_new = 1'b0;
    if (i_init_valid || i_hold) begin
      admit_token = 1'b0;
    end else if (follow_count_r != '0 && room_release) begin
      admit_token = 1'b1;
    end else if (wake_count_r != '0 && room_holder && room_done && room_release && i_room_free &&
                 32'(wake_count_r) < WAKE_DEPTH) begin
      admit_wake = 1'b1;
    end else if (commit_rsp_valid && room_holder && room_done && room_follow && room_release &&
                 room_wake) begin
      admit_commit = 1'b1;
    end else if (look_rsp_valid && room_done && room_job && room_follow && room_release) begin
      admit_look = 1'b1;
    end else if (prog_valid && room_follow) begin
      admit_prog = 1'b1;
    end else if (seq_valid && room_follow) begin
      admit_seq = 1'b1;
    end else if (i_drop_valid && room_follow && room_release) begin
      admit_drop = 1'b1;
    end else if (i_defer_update_valid && emit_update_ok) begin
      admit_emit_update = 1'b1;
    end else if (i_defer_look_valid && emit_look_ok) begin
      admit_emit_look = 1'b1;
    end else if (i_defer_punit_valid && emit_punit_ok) begin
      admit_emit_punit = 1'b1;
    end else if (i_new_valid && i_new_linked && room_release) begin
      admit_new = 1'b1;
    end
  end

  // An unlinked arrival writes no record, so it is taken beside any event that sends neither a
  // place unit nor a LOOKUP, which keeps the unit rate at one per cycle under sequence reports.
  assign admit_fast = !i_init_valid && i_new_valid && !i_new_linked && !admit_token &&
      !admit_emit_look && !admit_emit_punit;

  assign follow_pop = admit_token;
  assign wake_pop = admit_wake;
  assign o_drop_pop = admit_drop;
  assign o_commit_rsp_pop = admit_commit;
  assign o_look_rsp_pop = admit_look;
  assign o_prog_pop = admit_prog;
  assign o_seq_pop = admit_seq;
  assign o_defer_update_pop = admit_emit_update;
  assign o_defer_look_pop = admit_emit_look;
  assign o_defer_punit_pop = admit_emit_punit;
  assign o_new_ready = admit_new || admit_fast;

  always_comb begin
    ev_r = '0;
    ev_r.kind = CE_NONE;
    if (admit_token) begin
      ev_r.kind = CE_TOKEN;
      ev_r.ridx = follow_r[follow_rd_r].idx;
      ev_r.tokens = follow_r[follow_rd_r].tokens;
      ev_r.pred_valid = follow_r[follow_rd_r].pred_valid;
      ev_r.pred_idx = follow_r[follow_rd_r].pred_idx;
    end else if (admit_wake) begin
      ev_r.kind = CE_WAKE;
      ev_r.ridx = wake_r[wake_rd_r];
    end else if (admit_commit) begin
      ev_r.kind = CE_COMMIT_RSP;
      ev_r.ridx = i_commit_rsp_idx;
    end else if (admit_look) begin
      ev_r.kind = CE_LOOK_RSP;
      ev_r.ridx = i_look_rsp_idx;
      ev_r.entry = i_look_rsp_entry;
      ev_r.unmapped = i_look_rsp_unmapped;
      ev_r.poison = i_look_rsp_poison;
      ev_r.fail = i_look_rsp_fail;
      ev_r.epoch = i_look_rsp_epoch;
    end else if (admit_prog) begin
      ev_r.kind  = CE_PROG;
      ev_r.ridx  = i_prog_idx;
      ev_r.entry = i_prog_ppa;
    end else if (admit_seq) begin
      ev_r.kind   = CE_SEQ;
      ev_r.ridx   = i_seq_idx;
      ev_r.holder = i_seq_holder;
      ev_r.entry  = entry_t'(i_seq_low);
    end else if (admit_drop) begin
      ev_r.kind = CE_DROP;
      ev_r.ridx = i_drop_idx;
    end else if (admit_emit_update) begin
      ev_r.kind = CE_EMIT_UPDATE;
      ev_r.ridx = i_defer_update_idx;
    end else if (admit_emit_look) begin
      ev_r.kind = CE_EMIT_LOOK;
      ev_r.ridx = i_defer_look_idx;
    end else if (admit_emit_punit) begin
      ev_r.kind = CE_EMIT_PUNIT;
      ev_r.ridx = i_defer_punit_idx;
    end else if (admit_new) begin
      ev_r.kind = CE_NEW;
      ev_r.ridx = i_new_prev;
    end
  end

  assign o_rd_en  = ev_r.kind != CE_NONE;
  assign o_rd_idx = ev_r.ridx;

  logic                fast_r;
  logic [   IDX_W-1:0] new_idx_r;
  logic [STATIC_W-1:0] new_static_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_x_r.kind <= CE_NONE;
      fast_r      <= 1'b0;
    end else begin
      ev_x_r.kind <= ev_r.kind;
      fast_r      <= admit_fast;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_new_ready) begin
      new_idx_r    <= i_new_idx;
      new_static_r <= i_new_static;
    end
  end

  always_ff @(posedge i_clk) begin
    ev_x_r.ridx       <= ev_r.ridx;
    ev_x_r.tokens     <= ev_r.tokens;
    ev_x_r.holder     <= ev_r.holder;
    ev_x_r.entry      <= ev_r.entry;
    ev_x_r.unmapped   <= ev_r.unmapped;
    ev_x_r.poison     <= ev_r.poison;
    ev_x_r.fail       <= ev_r.fail;
    ev_x_r.epoch      <= ev_r.epoch;
    ev_x_r.pred_valid <= ev_r.pred_valid;
    ev_x_r.pred_idx   <= ev_r.pred_idx;
  end

  assign o_kind = ev_x_r.kind;
  assign o_ridx = ev_x_r.ridx;
  assign o_tokens = ev_x_r.tokens;
  assign o_holder = ev_x_r.holder;
  assign o_entry = ev_x_r.entry;
  assign o_unmapped = ev_x_r.unmapped;
  assign o_poison = ev_x_r.poison;
  assign o_fail = ev_x_r.fail;
  assign o_epoch = ev_x_r.epoch;
  assign o_pred_valid = ev_x_r.pred_valid;
  assign o_pred_idx = ev_x_r.pred_idx;
  assign o_fast = fast_r;
  assign o_new_idx = new_idx_r;
  assign o_new_static = new_static_r;

  // checks
`ifndef FORMAL
  a_follow_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(follow_count_r) <= FOLLOW_DEPTH &&
      (!follow_push || follow_pop || 32'(follow_count_r) < FOLLOW_DEPTH));
  a_no_event_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_init_valid |-> ev_x_r.kind == CE_NONE && !fast_r);
  a_wake_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(wake_count_r) <= WAKE_DEPTH && (!i_wake_push || wake_pop || 32'(wake_count_r) < WAKE_DEPTH));
  a_one_arrival :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(admit_new && admit_fast));
`endif

endmodule
