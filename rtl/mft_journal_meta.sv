module mft_journal_meta
  import mft_pkg::*;
  import mft_place_pkg::*;
  import mft_journal_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // sealed pages from staging
    input logic     i_sealed_valid,
    input jsealed_t i_sealed,
    input mark_t    i_written,

    // generation start
    input logic   i_start_valid,
    input jpage_t i_start_page,
    input seq_t   i_start_slow,

    // pages waited for
    input jpage_t i_seal_want,

    // checkpoint and anchor slots
    input  logic         i_anchor_slot_valid,
    output logic         o_anchor_slot_ready,
    input  stream_slot_t i_anchor_slot,
    output logic         o_anchor_done_valid,
    output stream_done_t o_anchor_done,
    output logic         o_meta_tap_valid,
    output stream_done_t o_meta_tap,
    input  logic         i_ckpt_slot_valid,
    output logic         o_ckpt_slot_ready,
    input  jmeta_slot_t  i_ckpt_slot,
    output logic         o_ckpt_done_valid,
    output jmeta_done_t  o_ckpt_done,
    output logic         o_page_durable_valid,
    output jmeta_done_t  o_page_durable,

    // placement's metadata stream
    output logic         o_meta_slot_valid,
    input  logic         i_meta_slot_ready,
    output stream_slot_t o_meta_slot,
    input  logic         i_meta_done_valid,
    output logic         o_meta_done_ready,
    input  stream_done_t i_meta_done,
    output logic         o_seal_meta,

    // durability
    output jpage_t o_durable_pages,
    output seq_t   o_durable_slow,
    output jpage_t o_sent_next
);

  localparam int unsigned SLOTS_W = $clog2(META_GROUP_SLOTS + 1);

  typedef logic [SLOTS_W-1:0] group_count_t;

  // sealed page queue
  logic head_valid;
  logic head_ready;
  jsealed_t head;
  logic queue_ready;
  mark_t staged_distance;
  logic head_staged;

  mft_fifo_ram #(
      .WIDTH($bits(jsealed_t)),
      .DEPTH(JOURNAL_RING_PAGES)
  ) u_sealed_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_sealed_valid),
      .o_ready(queue_ready),
      .i_data (i_sealed),
      .o_valid(head_valid),
      .i_ready(head_ready),
      .o_data (head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign staged_distance = i_written - head.mark;
  assign head_staged = head_valid && !staged_distance[MARK_W-1];

  // slot register
  logic [HANDLE_W-1:0] handle_base_r;
  logic slot_valid_r;
  stream_slot_t slot_r;
  logic load_ok;
  logic load_anchor;
  logic load_ckpt;
  logic load_page;
  jpage_t sent_next_r;

  // group in flight
  group_count_t group_slots_r;
  group_count_t group_done_r;
  jpage_t group_pages_r;
  seq_t group_slow_r;
  logic group_sealed_r;
  logic ckpt_last_r;
  logic seal;
  logic done_anchor;
  logic group_end;
  logic want_open;
  logic want_sent;
  jpage_t durable_pages_r;
  seq_t durable_slow_r;

  always_ff @(posedge i_clk) begin
    handle_base_r <= i_cfg.region_handle_base + i_cfg.journal_page;
  end

  // Anchor slots go to superblock 0 outside the metadata groups, so they are sent even while a
  // group is in flight, and a new metadata superblock can wait for its anchor.
  assign load_anchor = (!slot_valid_r || i_meta_slot_ready) && !i_start_valid &&
      i_anchor_slot_valid;
  assign load_ok = !group_sealed_r && !seal && !ckpt_last_r &&
      group_slots_r < group_count_t'(META_GROUP_SLOTS) && (!slot_valid_r || i_meta_slot_ready) &&
      !i_start_valid && !i_anchor_slot_valid;
  assign load_ckpt = load_ok && i_ckpt_slot_valid;
  assign load_page = load_ok && !i_ckpt_slot_valid && head_staged;
  assign o_anchor_slot_ready = load_anchor;
  assign o_ckpt_slot_ready = load_ckpt;
  assign head_ready = load_page;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= 1'b0;
    end else if (load_anchor || load_ckpt || load_page) begin
      slot_valid_r <= 1'b1;
    end else if (i_meta_slot_ready) begin
      slot_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    slot_r.stream <= STREAM_META;
    if (load_anchor) begin
      slot_r.kind <= i_anchor_slot.kind;
      slot_r.lba <= i_anchor_slot.lba;
      slot_r.handle <= i_anchor_slot.handle;
      slot_r.aux <= i_anchor_slot.aux;
    end else if (load_ckpt) begin
      slot_r.kind <= i_ckpt_slot.kind;
      slot_r.lba <= i_ckpt_slot.aux;
      slot_r.handle <= i_ckpt_slot.handle;
      slot_r.aux <= i_ckpt_slot.aux;
    end else if (load_page) begin
      slot_r.kind <= 3'(KIND_JOURNAL);
      slot_r.lba <= LBA_NONE;
      slot_r.handle <= handle_base_r + HANDLE_W'(sent_next_r[RING_W-1:0]);
      slot_r.aux <= sent_next_r;
    end
  end

  assign o_meta_slot_valid = slot_valid_r;
  assign o_meta_slot = slot_r;

  // seal once the last slot is with placement and the group is full, asked for or waited on
  assign want_open = !page_reached(durable_pages_r, i_seal_want);
  assign want_sent = page_reached(sent_next_r, i_seal_want);
  assign seal = group_slots_r != '0 && !group_sealed_r && !slot_valid_r &&
      (group_slots_r == group_count_t'(META_GROUP_SLOTS) || ckpt_last_r || (want_open && want_sent));
  assign group_end = group_sealed_r && group_done_r == group_slots_r;
  assign done_anchor = i_meta_done.kind == 3'(KIND_ANCHOR);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_seal_meta <= 1'b0;
      group_slots_r <= '0;
      group_done_r <= '0;
      group_pages_r <= '0;
      group_sealed_r <= 1'b0;
      ckpt_last_r <= 1'b0;
      sent_next_r <= '0;
      durable_pages_r <= '0;
      durable_slow_r <= '0;
    end else if (i_start_valid) begin
      sent_next_r <= i_start_page;
      durable_pages_r <= i_start_page;
      durable_slow_r <= i_start_slow;
    end else begin
      o_seal_meta <= seal;
      if (group_end) begin
        group_slots_r <= '0;
        group_done_r <= '0;
        group_pages_r <= '0;
        group_sealed_r <= 1'b0;
        ckpt_last_r <= 1'b0;
        durable_pages_r <= durable_pages_r + group_pages_r;
        if (group_pages_r != '0) begin
          durable_slow_r <= group_slow_r;
        end
      end else begin
        if (seal) begin
          group_sealed_r <= 1'b1;
        end
        if (load_ckpt || load_page) begin
          group_slots_r <= group_slots_r + 1'b1;
        end
        if (load_page) begin
          group_pages_r <= group_pages_r + 1'b1;
        end
        if (load_ckpt && i_ckpt_slot.last) begin
          ckpt_last_r <= 1'b1;
        end
        if (i_meta_done_valid && !done_anchor) begin
          group_done_r <= group_done_r + 1'b1;
        end
      end
      if (load_page) begin
        sent_next_r <= sent_next_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_page) begin
      group_slow_r <= head.slow;
    end
  end

  // completions, routed by kind
  assign o_meta_done_ready = 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ckpt_done_valid <= 1'b0;
      o_anchor_done_valid <= 1'b0;
      o_page_durable_valid <= 1'b0;
      o_meta_tap_valid <= 1'b0;
    end else begin
      o_ckpt_done_valid <= i_meta_done_valid && i_meta_done.kind == 3'(KIND_CHECKPOINT);
      o_anchor_done_valid <= i_meta_done_valid && done_anchor;
      o_page_durable_valid <= i_meta_done_valid && i_meta_done.kind == 3'(KIND_JOURNAL);
      o_meta_tap_valid <= i_meta_done_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_ckpt_done.aux <= i_meta_done.aux;
    o_ckpt_done.ppa <= i_meta_done.ppa;
    o_anchor_done <= i_meta_done;
    o_page_durable.aux <= i_meta_done.aux;
    o_page_durable.ppa <= i_meta_done.ppa;
    o_meta_tap <= i_meta_done;
  end

  assign o_durable_pages = durable_pages_r;
  assign o_durable_slow = durable_slow_r;
  assign o_sent_next = sent_next_r;

  logic unused_bits;
  assign unused_bits = ^{i_anchor_slot.stream, i_meta_done.stream, i_meta_done.lba,
      i_meta_done.handle};

  logic unused_cfg;
  assign unused_cfg = ^i_cfg;

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sealed_valid |-> queue_ready);
  a_done_in_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_meta_done_valid && !done_anchor |-> group_done_r < group_slots_r);
  a_no_done_at_group_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(group_end && i_meta_done_valid && !done_anchor));
  a_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_meta_slot_valid && !i_meta_slot_ready |=> o_meta_slot_valid && $stable(
      o_meta_slot
  ));
  a_seal_after_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seal |-> !o_meta_slot_valid);
  a_anchor_outside_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_anchor_slot_valid |-> i_anchor_slot.kind == 3'(KIND_ANCHOR));

endmodule
