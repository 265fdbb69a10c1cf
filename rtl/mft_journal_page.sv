module mft_journal_page
  import mft_pkg::*;
  import mft_journal_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // record pipeline, number stage
    input jitem_t i_item,

    // state of the other stages
    input seq_t                   i_slow,
    input logic      [SEQ_W-25:0] i_slow_high_next,
    input seq_t                   i_seq_head,
    input scan_set_t              i_scan,
    input logic      [JGEN_W-1:0] i_generation,
    input jpage_t                 i_seal_want,
    input logic                   i_start_valid,
    input jpage_t                 i_start_page,

    // page state
    output jpage_t o_next_page,
    output jpage_t o_next_page_plus,
    output logic   o_open,
    output jpage_t o_flag_next,

    // markers, with the page count they wait for
    output logic   o_mark_barrier,
    output logic   o_mark_force,
    output logic   o_mark_hold,
    output jpage_t o_mark_target,

    // open and close records placed, towards naming
    output logic   o_open_push,
    output sb_t    o_open_sb,
    output logic   o_open_host,
    output jpage_t o_open_target,
    output logic   o_close_push,
    output sb_t    o_close_sb,
    output seq_t   o_close_stamp,

    // staging
    output logic     o_beat_valid,
    output jbeat_t   o_beat,
    output logic     o_header_valid,
    output jheader_t o_header
);

  // page state
  logic open_r;
  jpage_t next_page_r;
  jpage_t next_page_plus_r;
  rec_index_t count_r;
  seq_t base_r;
  seq_t limit_r;
  jpage_t flag_next_r;

  // assign stage
  logic rec_valid;
  logic need_two;
  logic room;
  logic fits_open;
  logic below_open;
  logic below_new;
  logic new_page;
  logic seal_old;
  logic seal_new;
  logic seal_empty;
  logic open_after;
  jpage_t page_after;
  rec_index_t count_after;
  rec_index_t position;
  logic demand;
  logic pair_pending_r;

  assign rec_valid = i_item.valid;
  assign need_two = i_item.pair_first;
  assign room = need_two ? count_r < rec_index_t'(JOURNAL_RECORDS - 1) :
      count_r < rec_index_t'(JOURNAL_RECORDS);
  assign fits_open = !(i_item.dealloc || i_item.open) || i_item.key < limit_r;
  assign below_open = i_item.key < base_r;
  assign below_new = i_item.key < i_slow;

  assign new_page = rec_valid && (!open_r || !fits_open || !room);
  assign seal_old = rec_valid && open_r && new_page;
  assign open_after = open_r || rec_valid;
  assign page_after = new_page ? next_page_r : next_page_r - 1'b1;
  assign position = new_page ? '0 : count_r;
  assign count_after = position + 1'b1;

  // a waiter wants the page after assignment when it waits for the count just past it
  assign demand = new_page ? i_seal_want == next_page_plus_r : i_seal_want == next_page_r;
  assign seal_new = open_after && !seal_old && !(rec_valid && i_item.pair_first) && (
      (rec_valid && count_after == rec_index_t'(JOURNAL_RECORDS)) || (demand && !pair_pending_r));
  assign seal_empty = !rec_valid && !open_r && i_seal_want == next_page_plus_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      next_page_r <= '0;
      next_page_plus_r <= jpage_t'(1);
      count_r <= '0;
      flag_next_r <= '0;
      pair_pending_r <= 1'b0;
    end else if (i_start_valid) begin
      open_r <= 1'b0;
      next_page_r <= i_start_page;
      next_page_plus_r <= i_start_page + 1'b1;
      count_r <= '0;
      flag_next_r <= i_start_page;
      pair_pending_r <= 1'b0;
    end else begin
      if (new_page || seal_empty) begin
        next_page_r <= next_page_plus_r;
        next_page_plus_r <= next_page_plus_r + 1'b1;
      end
      if (seal_empty) begin
        open_r <= 1'b0;
      end else if (rec_valid) begin
        open_r  <= !seal_new;
        count_r <= seal_new ? '0 : count_after;
      end else if (seal_new) begin
        open_r  <= 1'b0;
        count_r <= '0;
      end
      if (rec_valid && i_item.flagged) begin
        flag_next_r <= page_after + 1'b1;
      end
      if (rec_valid) begin
        pair_pending_r <= i_item.pair_first;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if ((new_page || seal_empty) && !i_start_valid) begin
      base_r  <= i_slow;
      limit_r <= {i_slow_high_next, i_slow[23:0]};
    end
  end

  // markers and naming
  always_comb begin
    o_mark_barrier = i_item.mark_barrier;
    o_mark_hold = i_item.mark_hold;
    o_mark_force = i_item.mark_force;
    o_mark_target = i_item.mark_force ? flag_next_r : next_page_r;
    o_open_push = rec_valid && i_item.open && i_item.named;
    o_open_sb = i_item.sb;
    o_open_host = i_item.host;
    o_open_target = page_after + 1'b1;
    o_close_push = rec_valid && i_item.close;
    o_close_sb = i_item.sb;
    o_close_stamp = i_item.key;
  end

  assign o_next_page = next_page_r;
  assign o_next_page_plus = next_page_plus_r;
  assign o_open = open_r;
  assign o_flag_next = flag_next_r;

  // format stage
  logic f_valid_r;
  jitem_t f_item_r;
  rec_index_t f_position_r;
  logic [RING_W-1:0] f_ring_r;
  logic [23:0] f_base_r;
  logic f_below_r;
  logic f_flush_first_r;
  logic f_flush_after_r;
  logic f_header_r;
  jheader_t f_header_r_data;
  logic [63:0] f_word;
  logic [23:0] f_offset;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f_valid_r <= 1'b0;
      f_flush_first_r <= 1'b0;
      f_flush_after_r <= 1'b0;
      f_header_r <= 1'b0;
    end else begin
      f_valid_r <= rec_valid && !i_start_valid;
      f_flush_first_r <= seal_old;
      f_flush_after_r <= seal_new;
      f_header_r <= (seal_old || seal_new || seal_empty) && !i_start_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    f_item_r <= i_item;
    f_position_r <= position;
    f_ring_r <= page_after[RING_W-1:0];
    f_base_r <= new_page ? i_slow[23:0] : base_r[23:0];
    f_below_r <= new_page ? below_new : below_open;
    f_header_r_data.generation <= i_generation;
    f_header_r_data.slow <= i_slow;
    f_header_r_data.head <= i_seq_head;
    f_header_r_data.scan <= i_scan;
    if (seal_old) begin
      f_header_r_data.page  <= next_page_r - 1'b1;
      f_header_r_data.base  <= base_r;
      f_header_r_data.count <= count_r;
    end else if (seal_empty) begin
      f_header_r_data.page  <= next_page_r;
      f_header_r_data.base  <= i_slow;
      f_header_r_data.count <= '0;
    end else begin
      f_header_r_data.page  <= page_after;
      f_header_r_data.base  <= new_page ? i_slow : base_r;
      f_header_r_data.count <= rec_valid ? count_after : count_r;
    end
  end

  // An open stamp that S_low has already passed is logged as the sequence base, because the
  // field holds no negative offset.
  always_comb begin
    f_offset = f_item_r.dealloc ? f_item_r.seq_low - f_base_r : f_item_r.key[23:0] - f_base_r;
    f_word   = f_item_r.word;
    if (f_item_r.dealloc) begin
      f_word[55:32] = f_offset;
    end else if (f_item_r.open) begin
      f_word[23:0] = f_below_r ? '0 : f_offset;
    end
  end

  // beat assembly
  logic [AXI_DATA_W-1:0] beat_data_r;
  logic [AXI_STRB_W-1:0] beat_strb_r;
  logic [RING_W-1:0] beat_ring_r;
  logic [BEAT_W-1:0] beat_index_r;
  logic [LANES-1:0][63:0] lane_data;
  logic [LANES-1:0][7:0] lane_strb;
  logic [1:0] lane;
  logic beat_full;

  assign lane = f_position_r[1:0];
  assign beat_full = f_valid_r && lane == 2'd3;

  always_comb begin
    lane_data = beat_data_r;
    lane_strb = beat_strb_r;
    if (f_flush_first_r) begin
      lane_strb = '0;
    end
    if (f_valid_r) begin
      lane_data[lane] = f_word;
      lane_strb[lane] = '1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_strb_r <= '0;
    end else if (beat_full || f_flush_after_r) begin
      beat_strb_r <= '0;
    end else begin
      beat_strb_r <= lane_strb;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_data_r <= lane_data;
    if (f_valid_r) begin
      beat_ring_r  <= f_ring_r;
      beat_index_r <= BEAT_W'(HEADER_BEATS) + BEAT_W'(f_position_r >> 2);
    end
  end

  // The record that opens a new page starts a new beat, so the old page's partial beat goes out
  // first and the new record waits in the assembly register.
  always_comb begin
    o_beat_valid = 1'b0;
    o_beat = '0;
    o_beat.ring = beat_ring_r;
    o_beat.beat = beat_index_r;
    o_beat.data = beat_data_r;
    o_beat.strb = beat_strb_r;
    if (f_flush_first_r) begin
      o_beat_valid = beat_strb_r != '0;
    end else if (f_valid_r && (beat_full || f_flush_after_r)) begin
      o_beat_valid = 1'b1;
      o_beat.ring  = f_ring_r;
      o_beat.beat  = BEAT_W'(HEADER_BEATS) + BEAT_W'(f_position_r >> 2);
      o_beat.data  = lane_data;
      o_beat.strb  = lane_strb;
    end else if (f_flush_after_r) begin
      o_beat_valid = beat_strb_r != '0;
    end
  end

  assign o_header_valid = f_header_r;
  assign o_header = f_header_r_data;

  logic unused_bits;
  assign unused_bits = ^{f_item_r.valid, f_item_r.mark_barrier, f_item_r.mark_force,
      f_item_r.mark_hold, f_item_r.close, f_item_r.named, f_item_r.host, f_item_r.meta, f_item_r.pair_first, f_item_r.flagged,
      f_item_r.sb, f_item_r.key[SEQ_W-1:24]};

  a_one_seal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {seal_old, seal_new, seal_empty}
  ));
  a_new_page_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      new_page && (i_item.dealloc || i_item.open) |-> i_item.key < {i_slow_high_next, i_slow[23:0]});
  a_pair_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pair_pending_r && rec_valid |-> !new_page);
  a_dealloc_above_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_valid && i_item.dealloc |-> !(new_page ? below_new : below_open));

endmodule
