module mft_hazard_chain_rule
  import mft_pkg::*;
  import mft_hazard_pkg::*;
#(
    parameter  int UNITS    = HZ_UNITS,
    parameter  int LOC_W    = 16,
    parameter  int INIT_W   = 16,
    localparam int IDX_W    = $clog2(UNITS),
    localparam int STATIC_W = 1 + 2 + 1 + 1 + LBA_W + HANDLE_W + TAG_W + COUNT_W + LOC_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_init_valid,
    input logic [INIT_W-1:0] i_init_index,

    // second stage event
    input chain_ev_e             i_kind,
    input logic      [IDX_W-1:0] i_ridx,
    input logic      [      2:0] i_tokens,
    input holder_t               i_holder,
    input entry_t                i_entry,
    input logic                  i_unmapped,
    input logic                  i_poison,
    input logic                  i_fail,
    input logic                  i_epoch,
    input logic                  i_pred_valid,
    input logic      [IDX_W-1:0] i_pred_idx,

    // arrival of the second stage, on the fast lane when unlinked
    input logic                i_fast,
    input logic [   IDX_W-1:0] i_new_idx,
    input logic [STATIC_W-1:0] i_new_static,

    // unit records
    input logic [STATIC_W-1:0] i_static,
    input dyn_t                i_dyn,
    input logic                i_next_valid,
    input logic [   IDX_W-1:0] i_next_idx,
    input logic                i_next_write,
    input logic                i_read_epoch,

    output logic             o_dyn_wr_en,
    output logic [IDX_W-1:0] o_dyn_wr_addr,
    output dyn_t             o_dyn_wr_data,
    output logic             o_next_wr_en,
    output logic [IDX_W-1:0] o_next_wr_addr,
    output logic             o_next_wr_valid,
    output logic [IDX_W-1:0] o_next_wr_idx,
    output logic             o_next_wr_write,

    // token message to the successor
    output logic             o_follow_push,
    output logic [IDX_W-1:0] o_follow_idx,
    output logic [      2:0] o_follow_tokens,
    output logic             o_follow_pred_valid,
    output logic [IDX_W-1:0] o_follow_pred_idx,

    // drop answers and wake messages
    output logic             o_drop_rsp_valid,
    output logic             o_drop_rsp_drop,
    output logic             o_wake_push,
    output logic [IDX_W-1:0] o_wake_idx,

    output logic             o_release_valid,
    output logic             o_release_check,
    output logic             o_release_write,
    output logic [IDX_W-1:0] o_release_idx,
    output logic             o_release_gen,
    output logic [LOC_W-1:0] o_release_loc,

    // sends
    output logic                    o_want_punit,
    output logic                    o_want_look,
    output logic                    o_want_update,
    output logic                    o_emit_punit,
    output logic                    o_emit_look,
    output logic                    o_emit_update,
    output logic        [IDX_W-1:0] o_send_idx,
    output logic        [IDX_W-1:0] o_update_idx,
    output place_unit_t             o_punit_data,
    output xlate_req_t              o_look_data,
    output xlate_req_t              o_commit_data,

    output logic       o_done_push,
    output unit_done_t o_done_data,
    output logic       o_job_push,
    output sched_job_t o_job_data,
    output logic       o_holder_push,
    output holder_t    o_holder_data,
    output logic       o_free_push,
    output handle_t    o_free_handle,
    output logic       o_log_push,
    output lba_t       o_log_lba,

    // reads resolved without NAND
    output logic o_retire_resolved,
    output logic o_retire_resolved_epoch,

    // writes and deallocates not yet sent to placement
    output logic o_seq_wait
);

  typedef struct packed {
    logic               gen;
    logic [1:0]         op;
    logic               fua;
    logic               hot;
    lba_t               lba;
    handle_t            handle;
    tag_t               tag;
    logic [COUNT_W-1:0] offset;
    logic [LOC_W-1:0]   loc;
  } static_t;

  static_t st_rec;
  static_t st_new;
  logic [1:0] unit_op;
  dyn_t dyn_x;

  assign st_rec  = static_t'(i_static);
  assign st_new  = static_t'(i_new_static);
  assign unit_op = (i_kind == CE_NEW) ? st_new.op : st_rec.op;

  // An unlinked arrival does not write its state record, so a record whose generation differs
  // from its static record still holds its previous use and reads as the arrival state.
  always_comb begin
    dyn_x = i_dyn;
    if (i_dyn.gen != st_rec.gen) begin
      dyn_x = '0;
      dyn_x.gen = st_rec.gen;
      dyn_x.tok_seq = 1'b1;
      dyn_x.tok_clear = 1'b1;
      dyn_x.tok_head = 1'b1;
      dyn_x.released = 1'b1;
      dyn_x.passed_clear = st_rec.op == UOP_READ;
    end
  end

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
  logic drop;

  assign drop = i_next_valid && i_next_write;

  always_comb begin
    u = dyn_x;
    unit_idx = i_ridx;
    next_valid = i_next_valid;
    evaluate = 1'b1;
    is_read = unit_op == UOP_READ;
    is_dealloc = unit_op == UOP_DEALLOCATE;
    o_done_push = 1'b0;
    o_done_data = '0;
    o_done_data.tag = st_rec.tag;
    o_done_data.offset = st_rec.offset;
    o_done_data.status = HST_OK;
    o_job_push = 1'b0;
    o_holder_push = 1'b0;
    o_free_push = 1'b0;
    o_release_valid = 1'b0;
    o_release_check = 1'b0;
    o_release_write = 1'b0;
    o_release_idx = i_ridx;
    o_release_gen = st_rec.gen;
    o_release_loc = st_rec.loc;
    o_next_wr_en = 1'b0;
    o_next_wr_addr = i_ridx;
    o_next_wr_valid = 1'b0;
    o_next_wr_idx = '0;
    o_next_wr_write = 1'b0;
    o_drop_rsp_valid = 1'b0;
    o_drop_rsp_drop = drop;
    o_wake_push = 1'b0;
    o_wake_idx = IDX_W'(dyn_x.pred_idx);
    o_retire_resolved = 1'b0;
    o_retire_resolved_epoch = i_epoch;
    o_emit_punit = 1'b0;
    o_emit_look = 1'b0;
    o_emit_update = 1'b0;
    o_log_push = 1'b0;
    o_log_lba = st_rec.lba;

    case (i_kind)
      CE_NEW: begin
        unit_idx = i_new_idx;
        next_valid = 1'b0;
        u = '0;
        u.gen = st_new.gen;
        u.tok_seq = dyn_x.passed_seq;
        u.tok_clear = dyn_x.passed_clear;
        u.tok_head = dyn_x.popped;
        if (dyn_x.popped) begin
          o_release_valid = 1'b1;
        end else begin
          o_next_wr_en    = 1'b1;
          o_next_wr_valid = 1'b1;
          o_next_wr_idx   = i_new_idx;
          o_next_wr_write = st_new.op != UOP_READ;
        end
      end
      CE_TOKEN: begin
        u.tok_seq   = u.tok_seq || i_tokens[2];
        u.tok_clear = u.tok_clear || i_tokens[1];
        u.tok_head  = u.tok_head || i_tokens[0];
        if (i_pred_valid) begin
          u.pred_valid = 1'b1;
          u.pred_idx   = hz_idx_t'(i_pred_idx);
        end
      end
      CE_SEQ: begin
        u.resolved = 1'b1;
        u.holder   = i_holder;
        if (is_dealloc) begin
          u.ppa = i_entry;
        end
      end
      CE_PROG: begin
        u.programmed = 1'b1;
        u.ppa = i_entry;
      end
      CE_LOOK_RSP: begin
        u.resolved = 1'b1;
        u.done = 1'b1;
        if (i_fail) begin
          o_done_push = 1'b1;
          o_done_data.status = HST_INTERNAL_ERROR;
          o_retire_resolved = 1'b1;
        end else if (i_unmapped || i_poison) begin
          o_done_push = 1'b1;
          o_done_data.status = i_unmapped ? HST_DEALLOCATED : HST_MEDIA_ERROR;
          o_retire_resolved = 1'b1;
          o_log_push = !i_unmapped;
        end else begin
          o_job_push = 1'b1;
        end
      end
      CE_COMMIT_RSP: begin
        u.done = 1'b1;
        o_holder_push = 1'b1;
        o_done_push = is_dealloc || st_rec.fua;
        o_wake_push = dyn_x.pred_valid;
      end
      // A superseded unit passes its tokens as if committed but keeps its record, holder and
      // completion until the unit that replaced it commits and wakes it.
      CE_DROP: begin
        o_drop_rsp_valid = 1'b1;
        if (drop) begin
          u.dropped = 1'b1;
          u.done = 1'b1;
          u.update_sent = 1'b1;
        end else begin
          u.replaced = 1'b1;
          if (!i_next_valid) begin
            u.passed_seq = 1'b0;
          end
        end
      end
      CE_WAKE: begin
        evaluate = 1'b0;
        o_holder_push = 1'b1;
        o_free_push = 1'b1;
        o_done_push = st_rec.fua;
        o_release_valid = 1'b1;
        o_wake_push = dyn_x.pred_valid;
      end
      CE_EMIT_PUNIT: begin
        evaluate = 1'b0;
        o_emit_punit = 1'b1;
      end
      CE_EMIT_LOOK: begin
        evaluate = 1'b0;
        o_emit_look = 1'b1;
      end
      CE_EMIT_UPDATE: begin
        evaluate = 1'b0;
        o_emit_update = 1'b1;
      end
      default: begin
        evaluate = 1'b0;
      end
    endcase

    // rules of the chain
    want_release = evaluate && !u.released && (is_read ? u.tok_clear : u.tok_seq);
    want_update = evaluate && !is_read && !u.update_sent && u.tok_head && u.resolved &&
        (is_dealloc || u.programmed);
    pass_seq = evaluate && !u.passed_seq && u.tok_seq && u.resolved &&
        (!u.replaced || u.programmed || u.dropped);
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
      o_release_write = unit_op == UOP_WRITE;
      // A dropped unit's release is sent as a tail check, which never matches because its
      // successor is behind it, so only its write is counted and the record stays taken.
      if (u.dropped) begin
        o_release_check = 1'b1;
      end
      if (next_valid) begin
        o_next_wr_en    = 1'b1;
        o_next_wr_addr  = unit_idx;
        o_next_wr_valid = 1'b0;
        o_next_wr_idx   = '0;
      end else begin
        o_release_check = 1'b1;
      end
    end

    o_dyn_wr_en   = evaluate;
    o_dyn_wr_addr = unit_idx;
    o_dyn_wr_data = u;
    if (i_init_valid) begin
      o_dyn_wr_en     = 32'(i_init_index) < UNITS;
      o_dyn_wr_addr   = IDX_W'(i_init_index);
      o_dyn_wr_data   = '0;
      o_next_wr_en    = 32'(i_init_index) < UNITS;
      o_next_wr_addr  = IDX_W'(i_init_index);
      o_next_wr_valid = 1'b0;
      o_next_wr_idx   = '0;
    end
  end

  assign o_follow_push = evaluate && next_valid && (pass_seq || pass_clear || pass_head);
  assign o_follow_idx = i_next_idx;
  assign o_follow_tokens = {pass_seq, pass_clear, pass_head};
  assign o_follow_pred_valid = pass_head && u.dropped;
  assign o_follow_pred_idx = unit_idx;

  // units waiting for an earlier unit's sequence number
  // A write behind an earlier write of its LBA is sent only once that write's group is sealed.
  // Placement seals an idle partial host group while any such unit waits, because the group may
  // otherwise stay open for good when PAD_IDLE is large.
  logic [IDX_W:0] seq_wait_r;
  logic seq_wait_add;
  logic seq_wait_sub;

  assign seq_wait_add = i_kind == CE_NEW && !is_read && !want_release;
  assign seq_wait_sub = i_kind != CE_NEW && want_punit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init_valid) begin
      seq_wait_r <= '0;
    end else begin
      seq_wait_r <= seq_wait_r + (IDX_W + 1)'(seq_wait_add) - (IDX_W + 1)'(seq_wait_sub);
    end
  end

  assign o_seq_wait = seq_wait_r != '0;

  // the fast lane sends the first request of an unlinked arrival
  static_t send_st;
  logic send_new;
  logic send_read;
  logic send_dealloc;
  logic [IDX_W-1:0] send_idx;

  assign send_new = i_fast || i_kind == CE_NEW;
  assign send_st = send_new ? st_new : st_rec;
  assign send_idx = send_new ? i_new_idx : i_ridx;
  assign send_read = send_st.op == UOP_READ;
  assign send_dealloc = send_st.op == UOP_DEALLOCATE;

  logic unused_send_bits;

  assign unused_send_bits = ^{send_st.gen, send_st.loc};

  assign o_want_punit = want_punit || (i_fast && !send_read);
  assign o_want_look = want_look || (i_fast && send_read);
  assign o_want_update = want_update;
  assign o_send_idx = send_idx;
  assign o_update_idx = i_ridx;

  // payloads
  always_comb begin
    o_punit_data = '0;
    o_punit_data.dealloc = send_dealloc;
    o_punit_data.fua = send_st.fua && !send_dealloc;
    o_punit_data.hot_hint = send_st.hot;
    o_punit_data.lba = send_st.lba;
    o_punit_data.handle = send_dealloc ? '0 : send_st.handle;
    o_punit_data.hz_idx = hz_idx_t'(send_idx);
    o_punit_data.tag = send_st.tag;
    o_punit_data.offset = send_st.offset;

    o_look_data = '0;
    o_look_data.op = XOP_LOOKUP;
    o_look_data.lba = send_st.lba;
    o_look_data.cookie = XL_COOKIE_W'(send_idx);
    o_look_data.cookie[XL_COOKIE_W-1] = i_read_epoch;

    o_commit_data = '0;
    o_commit_data.op = XOP_UPDATE;
    o_commit_data.lba = st_rec.lba;
    o_commit_data.new_entry = is_dealloc ? ENTRY_UNMAPPED : u.ppa;
    o_commit_data.expected = is_dealloc ? u.ppa : '0;
    o_commit_data.cookie = XL_COOKIE_W'(i_ridx);

    o_job_data = '0;
    o_job_data.cls = CLS_HOST_READ;
    o_job_data.op = NOP_READ;
    o_job_data.ppa = i_entry;
    o_job_data.handle = st_rec.handle;
    o_job_data.ctx = read_ctx_t'{
        reserved: '0,
        read_epoch: i_epoch,
        tag: st_rec.tag,
        offset: st_rec.offset
    };

    o_holder_data = u.holder;
    o_free_handle = st_rec.handle;
  end

  // checks
`ifndef FORMAL
  a_one_send :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(want_release && want_update));
  a_link_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_kind == CE_NEW |-> !i_next_valid);
  a_fast_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fast |-> i_kind != CE_NEW && !want_punit && !want_look);
  a_no_head_at_arrival :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_kind == CE_NEW |-> !pass_head);
  a_fast_record_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fast && i_kind != CE_NONE |-> i_ridx != i_new_idx);
  a_seq_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kind == CE_SEQ |-> unit_op != UOP_READ && dyn_x.released && !dyn_x.resolved);
  a_prog_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kind == CE_PROG |-> unit_op == UOP_WRITE && dyn_x.released && !dyn_x.programmed);
  a_lookup_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kind == CE_LOOK_RSP |-> is_read && dyn_x.released && !dyn_x.done);
  a_commit_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kind == CE_COMMIT_RSP |-> !is_read && dyn_x.update_sent && !dyn_x.done);
  a_token_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kind == CE_TOKEN |->
      (i_tokens & {dyn_x.tok_seq, dyn_x.tok_clear, dyn_x.tok_head}) == '0);
  a_drop_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kind == CE_DROP |->
      unit_op == UOP_WRITE && dyn_x.released && dyn_x.resolved && !dyn_x.programmed && !dyn_x.done);
  a_wake_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kind == CE_WAKE |-> dyn_x.dropped && dyn_x.popped);
  a_pred_with_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kind == CE_TOKEN && i_pred_valid |-> i_tokens[0] && !dyn_x.pred_valid);
  a_seq_wait_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init_valid)
      seq_wait_sub |-> seq_wait_r != '0);
  a_head_has_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      evaluate && u.tok_head |-> u.tok_seq && u.tok_clear);
`endif

endmodule
