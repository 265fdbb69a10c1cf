module mft_place_super
  import mft_pkg::*;
  import mft_place_pkg::*;
#(
    localparam int unsigned STREAM_W = $clog2(NUM_STREAMS)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_init,
    input mft_cfg_t i_cfg,

    // superblock needs of the streams
    input logic [NUM_STREAMS-1:0] i_demand,
    input logic [NUM_STREAMS-1:0] i_replace_demand,
    input logic [         SB_W:0] i_free_count,

    // cursor, moved on at every group open
    input  logic                                  i_open_valid,
    input  logic    [   STREAM_W-1:0]             i_open_stream,
    output logic    [NUM_STREAMS-1:0][PAGE_W-1:0] o_cursor_page,
    output die_id_t [NUM_STREAMS-1:0]             o_cursor_die,
    output logic    [NUM_STREAMS-1:0]             o_in_data,
    output logic    [NUM_STREAMS-1:0]             o_in_summary,
    output logic    [NUM_STREAMS-1:0]             o_past_end,

    // close of a full superblock, and the change to the next one
    input  logic                i_switch_valid,
    input  logic [STREAM_W-1:0] i_switch_stream,
    input  seq_t                i_seq_head,
    output logic                o_event_ready,

    // superblocks of each stream
    output logic        [NUM_STREAMS-1:0] o_cur_valid,
    output logic        [NUM_STREAMS-1:0] o_cur_closed,
    output logic        [NUM_STREAMS-1:0] o_next_valid,
    output sb_t         [NUM_STREAMS-1:0] o_cur_sb,
    output open_index_t [NUM_STREAMS-1:0] o_cur_index,

    // blkmgr and journal
    output logic                          o_sb_alloc_req_valid,
    input  logic                          i_sb_alloc_req_ready,
    output stream_e                       o_sb_alloc_req,
    output logic                          o_sb_alloc_replace,
    input  logic                          i_sb_alloc_rsp_valid,
    output logic                          o_sb_alloc_rsp_ready,
    input  sb_t                           i_sb_alloc_rsp,
    output logic                          o_sb_event_valid,
    input  logic                          i_sb_event_ready,
    output logic                          o_sb_event_close,
    output sb_t                           o_sb_event_sb,
    output stream_e                       o_sb_event_stream,
    output seq_t                          o_sb_event_stamp,
    output logic                          o_sb_name_req_valid,
    input  logic                          i_sb_name_req_ready,
    output sb_t                           o_sb_name_req,
    input  logic                          i_sb_named_valid,
    output logic                          o_sb_named_ready,
    input  sb_t                           i_sb_named,
    input  logic                          i_sb_named_meta,
    output open_index_t [NUM_STREAMS-1:0] o_named_count
);

  localparam int unsigned NAME_DEPTH = 8;

  typedef struct packed {
    logic       close;
    sb_t        sb;
    logic [1:0] stream;
    seq_t       stamp;
  } sb_event_t;

  logic [NUM_STREAMS-1:0] cur_valid_r;
  logic [NUM_STREAMS-1:0] cur_closed_r;
  logic [NUM_STREAMS-1:0] next_valid_r;
  sb_t cur_sb_r[NUM_STREAMS];
  sb_t next_sb_r[NUM_STREAMS];
  open_index_t cur_index_r[NUM_STREAMS];
  open_index_t next_index_r[NUM_STREAMS];
  open_index_t open_count_r[NUM_STREAMS];
  open_index_t named_count_r[NUM_STREAMS];

  // cursor of each stream
  logic [PAGE_W-1:0] cursor_page_r[NUM_STREAMS];
  logic [CHANNEL_W-1:0] cursor_ch_r[NUM_STREAMS];
  logic [DIE_W-1:0] cursor_die_r[NUM_STREAMS];
  logic [PAGE_W-1:0] summary_page_r;
  logic [PAGE_W-1:0] last_data_page_r;
  logic [NUM_STREAMS-1:0] near_end;

  // The page limits are registered to keep the subtraction off the placement decision. The
  // geometry registers can only be written while the block is disabled, so the cycle of delay is
  // never seen by a placement.
  always_ff @(posedge i_clk) begin
    summary_page_r   <= i_cfg.pages - PAGE_W'(PAGES_PER_WORDLINE);
    last_data_page_r <= i_cfg.pages - PAGE_W'(2 * PAGES_PER_WORDLINE);
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      o_in_data[s] = cursor_page_r[s] < summary_page_r;
      o_in_summary[s] = cursor_page_r[s] == summary_page_r;
      o_past_end[s] = cursor_page_r[s] == i_cfg.pages;
      near_end[s] = cursor_page_r[s] >= last_data_page_r;
      o_cursor_page[s] = cursor_page_r[s];
      o_cursor_die[s] = {cursor_ch_r[s], cursor_die_r[s]};
    end
  end

  // allocation requests
  logic alloc_busy_r;
  logic alloc_req_r;
  logic [STREAM_W-1:0] alloc_stream_r;
  logic alloc_replace_r;
  logic [NUM_STREAMS-1:0] want_sb;
  logic alloc_take;
  logic alloc_load;
  logic [STREAM_W-1:0] alloc_pick;
  logic event_push;
  sb_event_t event_in;
  logic event_ready;
  sb_event_t event_out;
  logic name_push;
  logic name_ready;
  logic pend_ready;
  logic pend_valid;
  logic [1:0] pend_stream;
  logic meta_named;

  // A request is made only when blkmgr can answer it and its name request has room, so that an
  // allocation never holds the single request slot while the metadata stream needs a superblock.
  // The last free superblock goes to relocation only while the metadata stream still has a data
  // stripe ahead, and at or below RESERVE the metadata stream asks for its next one only once it
  // has passed its end. Truncation, which alone returns a metadata superblock, needs journal
  // pages, and those need a superblock to land in.
  logic [NUM_STREAMS-1:0] level_ok;
  logic [NUM_STREAMS-1:0] replace_full;
  logic at_reserve;
  logic reloc_level_ok;

  assign at_reserve = i_free_count <= i_cfg.reserve;
  assign reloc_level_ok = i_free_count > (SB_W + 1)'(1) || (i_free_count != '0 &&
      cur_valid_r[STREAM_META] && !near_end[STREAM_META]);

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      // Re-placed units that find their host stream full take a superblock under the relocation
      // rule, even at RESERVE. They hold S_low below the close stamp of the full superblock, and
      // the collector waits for the durable S_low to pass that stamp before it can free one.
      replace_full[s] = i_replace_demand[s] && is_host(STREAM_W'(s)) &&
          (!cur_valid_r[s] || o_past_end[s]);
      if (STREAM_W'(s) == STREAM_W'(STREAM_META)) begin
        level_ok[s] = i_free_count != '0 && (!at_reserve || !cur_valid_r[s] || o_past_end[s]);
      end else if (is_host(STREAM_W'(s))) begin
        level_ok[s] = !at_reserve || (replace_full[s] && reloc_level_ok);
      end else begin
        level_ok[s] = reloc_level_ok;
      end
      want_sb[s] = ((!cur_valid_r[s] && i_demand[s]) ||
          (cur_valid_r[s] && !next_valid_r[s] && near_end[s])) && level_ok[s] &&
          (STREAM_W'(s) == STREAM_W'(STREAM_META) || (name_ready && pend_ready));
    end
    alloc_pick = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (want_sb[s]) begin
        alloc_pick = STREAM_W'(s);
      end
    end
  end

  assign alloc_load = !alloc_busy_r && want_sb != '0 && !i_init;
  assign o_sb_alloc_req_valid = alloc_req_r;
  assign o_sb_alloc_req = stream_e'(alloc_stream_r);
  assign o_sb_alloc_replace = alloc_replace_r;
  assign o_sb_alloc_rsp_ready = alloc_busy_r && !alloc_req_r && event_ready &&
      (alloc_stream_r == STREAM_W'(STREAM_META) || (name_ready && pend_ready)) && !i_switch_valid;
  assign alloc_take = i_sb_alloc_rsp_valid && o_sb_alloc_rsp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_busy_r <= 1'b0;
      alloc_req_r <= 1'b0;
      alloc_stream_r <= '0;
      alloc_replace_r <= 1'b0;
    end else begin
      if (alloc_load) begin
        alloc_busy_r <= 1'b1;
        alloc_req_r <= 1'b1;
        alloc_stream_r <= alloc_pick;
        alloc_replace_r <= replace_full[alloc_pick];
      end else if (alloc_take) begin
        alloc_busy_r <= 1'b0;
      end
      if (alloc_req_r && i_sb_alloc_req_ready) begin
        alloc_req_r <= 1'b0;
      end
    end
  end

  // open and close events
  // The close goes out as soon as the cursor has passed the end, without waiting for the next
  // superblock. A host stream at RESERVE gets no next one, and only a closed superblock can
  // become the victim that frees one.
  logic close_push;
  logic switch_take;

  assign close_push = i_switch_valid && !cur_closed_r[i_switch_stream];
  assign switch_take = i_switch_valid && next_valid_r[i_switch_stream];
  assign event_push = close_push || alloc_take;
  assign event_in = i_switch_valid ?
      '{
          close: 1'b1,
          sb: cur_sb_r[i_switch_stream],
          stream: i_switch_stream,
          stamp: i_seq_head
      } :
      '{close: 1'b0, sb: i_sb_alloc_rsp, stream: alloc_stream_r, stamp: i_seq_head};
  mft_fifo #(
      .WIDTH($bits(sb_event_t)),
      .DEPTH(2)
  ) u_events (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(event_push),
      .o_ready(event_ready),
      .i_data (event_in),
      .o_valid(o_sb_event_valid),
      .i_ready(i_sb_event_ready),
      .o_data (event_out),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign o_event_ready = event_ready;
  assign o_sb_event_close = event_out.close;
  assign o_sb_event_sb = event_out.sb;
  assign o_sb_event_stream = stream_e'(event_out.stream);
  assign o_sb_event_stamp = event_out.stamp;

  // superblock names: host and relocation ones answered in request order, metadata ones sent by
  // the journal unasked once an anchor lists them, because a journal page waited for by an
  // earlier request can only be programmed into a named metadata superblock
  // The journal marks a metadata name itself. An anchor can name a metadata superblock that the
  // stream has already left, so a match with its current or next superblock is not enough.
  assign name_push = alloc_take && alloc_stream_r != STREAM_W'(STREAM_META);
  assign meta_named = i_sb_named_valid && i_sb_named_meta;
  mft_fifo #(
      .WIDTH(SB_W),
      .DEPTH(2)
  ) u_names (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(name_push),
      .o_ready(name_ready),
      .i_data (i_sb_alloc_rsp),
      .o_valid(o_sb_name_req_valid),
      .i_ready(i_sb_name_req_ready),
      .o_data (o_sb_name_req),
      .o_count(),
      .o_empty(),
      .o_full ()
  );
  mft_fifo #(
      .WIDTH(STREAM_W),
      .DEPTH(NAME_DEPTH)
  ) u_name_pending (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(name_push),
      .o_ready(pend_ready),
      .i_data (alloc_stream_r),
      .o_valid(pend_valid),
      .i_ready(i_sb_named_valid && !meta_named),
      .o_data (pend_stream),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign o_sb_named_ready = 1'b1;

  // current and next superblock of each stream, and the cursor that walks it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r  <= '0;
      cur_closed_r <= '0;
      next_valid_r <= '0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        open_count_r[s]  <= '0;
        named_count_r[s] <= '0;
        cursor_page_r[s] <= '0;
        cursor_ch_r[s]   <= '0;
        cursor_die_r[s]  <= '0;
      end
    end else begin
      if (i_open_valid) begin
        if ({1'b0, cursor_ch_r[i_open_stream]} + 1'b1 < i_cfg.channels) begin
          cursor_ch_r[i_open_stream] <= cursor_ch_r[i_open_stream] + 1'b1;
        end else begin
          cursor_ch_r[i_open_stream] <= '0;
          if ({1'b0, cursor_die_r[i_open_stream]} + 1'b1 < i_cfg.dies) begin
            cursor_die_r[i_open_stream] <= cursor_die_r[i_open_stream] + 1'b1;
          end else begin
            cursor_die_r[i_open_stream] <= '0;
            cursor_page_r[i_open_stream] <= cursor_page_r[i_open_stream] +
                PAGE_W'(PAGES_PER_WORDLINE);
          end
        end
      end
      if (alloc_take) begin
        open_count_r[alloc_stream_r] <= open_count_r[alloc_stream_r] + 1'b1;
        if (!cur_valid_r[alloc_stream_r]) begin
          cur_valid_r[alloc_stream_r]   <= 1'b1;
          cur_closed_r[alloc_stream_r]  <= 1'b0;
          cursor_page_r[alloc_stream_r] <= '0;
          cursor_ch_r[alloc_stream_r]   <= '0;
          cursor_die_r[alloc_stream_r]  <= '0;
        end else begin
          next_valid_r[alloc_stream_r] <= 1'b1;
        end
      end
      if (close_push) begin
        cur_closed_r[i_switch_stream] <= 1'b1;
      end
      if (switch_take) begin
        cur_closed_r[i_switch_stream]  <= 1'b0;
        next_valid_r[i_switch_stream]  <= 1'b0;
        cursor_page_r[i_switch_stream] <= '0;
        cursor_ch_r[i_switch_stream]   <= '0;
        cursor_die_r[i_switch_stream]  <= '0;
      end
      if (meta_named) begin
        named_count_r[STREAM_META] <= named_count_r[STREAM_META] + 1'b1;
      end else if (i_sb_named_valid) begin
        named_count_r[pend_stream] <= named_count_r[pend_stream] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc_take) begin
      if (!cur_valid_r[alloc_stream_r]) begin
        cur_sb_r[alloc_stream_r] <= i_sb_alloc_rsp;
        cur_index_r[alloc_stream_r] <= open_count_r[alloc_stream_r];
      end else begin
        next_sb_r[alloc_stream_r] <= i_sb_alloc_rsp;
        next_index_r[alloc_stream_r] <= open_count_r[alloc_stream_r];
      end
    end
    if (switch_take) begin
      cur_sb_r[i_switch_stream] <= next_sb_r[i_switch_stream];
      cur_index_r[i_switch_stream] <= next_index_r[i_switch_stream];
    end
  end

  assign o_cur_valid  = cur_valid_r;
  assign o_cur_closed = cur_closed_r;
  assign o_next_valid = next_valid_r;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      o_cur_sb[s] = cur_sb_r[s];
      o_cur_index[s] = cur_index_r[s];
      o_named_count[s] = named_count_r[s];
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_sb_named};

  // checks
  a_named_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sb_named_valid && !meta_named |-> pend_valid);
  a_name_not_anchor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sb_named_valid |-> i_sb_named != '0);
  a_meta_named_opened :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      meta_named |-> named_count_r[STREAM_META] != open_count_r[STREAM_META]);
  a_alloc_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sb_alloc_rsp_valid |-> alloc_busy_r && !alloc_req_r);
  a_alloc_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sb_alloc_req_valid && !i_sb_alloc_req_ready |=> o_sb_alloc_req_valid && $stable(
      o_sb_alloc_req
  ) && $stable(
      o_sb_alloc_replace
  ));
  a_replace_host_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sb_alloc_req_valid && o_sb_alloc_replace |-> is_host(alloc_stream_r));
  a_no_group_past_summary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_open_valid |-> cursor_page_r[i_open_stream] <= summary_page_r);
  a_switch_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_switch_valid |-> cur_valid_r[i_switch_stream] && o_past_end[i_switch_stream] &&
      (next_valid_r[i_switch_stream] || !cur_closed_r[i_switch_stream]));
  a_close_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_push |-> event_ready);
  a_next_after_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      switch_take |-> cur_closed_r[i_switch_stream] || close_push);

endmodule
