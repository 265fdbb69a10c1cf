module mft_rebuild_order
  import mft_pkg::*;
#(
    parameter  int unsigned ORDER_DEPTH = 32,
    parameter  int unsigned BEATS_W     = 24,
    localparam int unsigned RING_W      = $clog2(ORDER_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // control
    input  logic                  i_start,
    input  seq_t                  i_slow,
    input  logic [AXI_ADDR_W-1:0] i_base,
    input  logic [   BEATS_W-1:0] i_beats,
    output logic                  o_busy,
    output logic                  o_error,

    // scan array reads
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,

    // updates
    output logic       o_xreq_valid,
    input  logic       i_xreq_ready,
    output xlate_req_t o_xreq,
    input  logic       i_xrsp_valid
);

  localparam int unsigned ENTRIES_PER_BEAT = AXI_DATA_W / 64;
  localparam int unsigned BEAT_FIFO_DEPTH = 4;
  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_FIFO_DEPTH + 1);
  localparam int unsigned PENDING_W = 16;
  localparam logic [AXI_ADDR_W-1:0] BEAT_BYTES = AXI_ADDR_W'(AXI_DATA_W / 8);

  typedef struct packed {
    entry_t new_entry;
    lba_t   lba;
  } scan_entry_t;

  logic busy_r;
  logic error_r;
  logic [BEATS_W-1:0] end_r;
  logic [BEATS_W-1:0] sent_r;
  logic [BEATS_W-1:0] head_r;
  logic [RING_W:0] ahead_r;
  logic [AXI_ADDR_W-1:0] addr_r;
  logic [ORDER_DEPTH-1:0] filled_r;
  logic read_take;
  logic [RING_W-1:0] rsp_slot;
  logic [RING_W-1:0] head_slot;
  logic [RING_W-1:0] rsp_offset;

  // reorder RAM and beat FIFO
  logic drain;
  logic drain_pending_r;
  logic [AXI_DATA_W-1:0] ram_rd_data;
  logic beat_valid;
  logic beat_pop;
  logic [AXI_DATA_W-1:0] beat_data;
  logic [BEAT_COUNT_W-1:0] beat_count;
  logic beat_empty;
  logic beat_ready;
  logic unused_beat_full;

  // entries of the current beat
  scan_entry_t [ENTRIES_PER_BEAT-1:0] entries_r;
  scan_entry_t [ENTRIES_PER_BEAT-1:0] beat_entries;
  logic [ENTRIES_PER_BEAT-1:0] mask_r;
  logic [ENTRIES_PER_BEAT-1:0] beat_mask;
  logic [ENTRIES_PER_BEAT-1:0] pick;
  logic [ENTRIES_PER_BEAT-1:0] mask_left;
  scan_entry_t picked;
  logic update_take;
  logic [SEQ_LOW_W-1:0] pop_seq_r;
  logic [SEQ_LOW_W-1:0] entries_seq_r;
  logic [SEQ_LOW_W-1:0] entry_seq_low;
  logic [$clog2(ENTRIES_PER_BEAT)-1:0] pick_index;
  logic unused_slow;
  logic [PENDING_W-1:0] pending_r;
  logic finish;

  // array reads, at most ORDER_DEPTH ahead of the drain
  // The distance to the drain is counted rather than subtracted, because the subtract and its
  // compare ran on through the rebuild's read mux into the request register.
  assign o_mem_rd_req_valid = busy_r && (sent_r != end_r) && !ahead_r[RING_W];
  assign o_mem_rd_req = '{addr: addr_r, tag: MEM_TAG_W'(sent_r[RING_W-1:0])};
  assign read_take = o_mem_rd_req_valid && i_mem_rd_req_ready;
  assign rsp_slot = i_mem_rd_rsp.tag[RING_W-1:0];
  assign head_slot = head_r[RING_W-1:0];
  assign rsp_offset = rsp_slot - head_slot;

  // drain in beat order once the head beat has landed
  assign drain = busy_r && (head_r != sent_r) && filled_r[head_slot]
      && (32'(beat_count) + 32'(drain_pending_r) < BEAT_FIFO_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      error_r <= 1'b0;
      sent_r <= '0;
      head_r <= '0;
      ahead_r <= '0;
      filled_r <= '0;
      drain_pending_r <= 1'b0;
    end else if (i_start) begin
      busy_r <= 1'b1;
      error_r <= 1'b0;
      sent_r <= '0;
      head_r <= '0;
      ahead_r <= '0;
      filled_r <= '0;
      drain_pending_r <= 1'b0;
    end else begin
      drain_pending_r <= drain;
      if (finish) begin
        busy_r <= 1'b0;
      end
      if (read_take) begin
        sent_r <= sent_r + 1'b1;
      end
      if (drain) begin
        head_r <= head_r + 1'b1;
      end
      if (read_take && !drain) begin
        ahead_r <= ahead_r + 1'b1;
      end else if (drain && !read_take) begin
        ahead_r <= ahead_r - 1'b1;
      end
      for (int i = 0; i < ORDER_DEPTH; i++) begin
        if (i_mem_rd_rsp_valid && rsp_slot == RING_W'(i)) begin
          filled_r[i] <= 1'b1;
        end else if (drain && head_slot == RING_W'(i)) begin
          filled_r[i] <= 1'b0;
        end
      end
      if (i_mem_rd_rsp_valid && i_mem_rd_rsp.resp != AXI_RESP_OKAY) begin
        error_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      end_r  <= i_beats;
      addr_r <= i_base;
    end else if (read_take) begin
      addr_r <= addr_r + BEAT_BYTES;
    end
  end

  // A failed read is stored as all ones, so its entries are empty.
  mft_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(ORDER_DEPTH)
  ) u_reorder_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (drain),
      .i_rd_addr(head_slot),
      .o_rd_data(ram_rd_data),
      .i_wr_en  (i_mem_rd_rsp_valid),
      .i_wr_addr(rsp_slot),
      .i_wr_data((i_mem_rd_rsp.resp == AXI_RESP_OKAY) ? i_mem_rd_rsp.data : '1)
  );

  mft_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_beat_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(drain_pending_r),
      .o_ready(beat_ready),
      .i_data (ram_rd_data),
      .o_valid(beat_valid),
      .i_ready(beat_pop),
      .o_data (beat_data),
      .o_count(beat_count),
      .o_empty(beat_empty),
      .o_full (unused_beat_full)
  );

  // one entry a cycle, lowest first, empty entries skipped
  assign beat_entries = beat_data;

  always_comb begin
    for (int i = 0; i < ENTRIES_PER_BEAT; i++) begin
      beat_mask[i] = beat_entries[i].lba < LBA_LIMIT;
    end
  end

  always_comb begin
    pick = '0;
    pick_index = '0;
    picked = entries_r[0];
    for (int i = ENTRIES_PER_BEAT - 1; i >= 0; i--) begin
      if (mask_r[i]) begin
        pick = '0;
        pick[i] = 1'b1;
        pick_index = i[$clog2(ENTRIES_PER_BEAT)-1:0];
        picked = entries_r[i];
      end
    end
  end

  assign o_xreq_valid = mask_r != '0;
  assign o_xreq = '{
          op: XOP_UPDATE,
          lba: picked.lba,
          new_entry: picked.new_entry,
          expected: ENTRY_W'(entry_seq_low),
          cookie: '0
      };
  assign entry_seq_low = entries_seq_r + SEQ_LOW_W'(pick_index);
  assign update_take = o_xreq_valid && i_xreq_ready;
  assign mask_left = update_take ? (mask_r & ~pick) : mask_r;
  assign beat_pop = beat_valid && mask_left == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '0;
    end else if (beat_pop) begin
      mask_r <= beat_mask;
    end else begin
      mask_r <= mask_left;
    end
  end

  // the journal rebuilds a deallocate's number from the low bits carried in expected
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      pop_seq_r <= i_slow[SEQ_LOW_W-1:0];
    end else if (beat_pop) begin
      pop_seq_r <= pop_seq_r + SEQ_LOW_W'(ENTRIES_PER_BEAT);
    end
    if (beat_pop) begin
      entries_r <= beat_entries;
      entries_seq_r <= pop_seq_r;
    end
  end

  // the step ends when every update has its response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_r + PENDING_W'(update_take) - PENDING_W'(i_xrsp_valid);
    end
  end

  assign finish = busy_r && (head_r == end_r) && !drain_pending_r && beat_empty && (mask_r == '0)
      && (pending_r == '0) && !update_take;

  assign o_busy = busy_r;
  assign unused_slow = ^i_slow[SEQ_W-1:SEQ_LOW_W];
  assign o_error = error_r;

  // checks
  initial begin
    assert (2 ** RING_W == ORDER_DEPTH)
    else $error("mft_rebuild_order: ORDER_DEPTH must be a power of two");
  end

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_rd_req_valid && !i_mem_rd_req_ready |=> o_mem_rd_req_valid && $stable(
      o_mem_rd_req
  ));
  a_update_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_xreq_valid && !i_xreq_ready |=> o_xreq_valid && $stable(
      o_xreq
  ));
  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_rd_rsp_valid |-> busy_r && !filled_r[rsp_slot]
      && BEATS_W'(rsp_offset) < sent_r - head_r);
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_pending_r |-> beat_ready);
  a_update_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_xrsp_valid |-> pending_r != '0);
  a_ahead_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) BEATS_W'(ahead_r) == sent_r - head_r);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

endmodule
