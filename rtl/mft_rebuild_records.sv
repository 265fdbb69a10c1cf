module mft_rebuild_records
  import mft_pkg::*;
  import mft_journal_ckpt_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // pass over the indexed pages from J to the first missing page
    input  logic   i_start,
    input  jpage_t i_first_page,
    input  jpage_t i_end_page,
    output logic   o_done,
    output logic   o_error,
    output logic   o_lost,
    output seq_t   o_slow,

    // checkpoint done and location pairs
    output logic       o_pair_valid,
    input  logic       i_pair_ready,
    output ckpt_pair_t o_pair,

    // newest round whose block-remap snapshot pair was read, with its first copy's J and the block
    // of that copy's location
    output logic                 o_round_valid,
    output jpage_t               o_round_j,
    output logic   [BLOCK_W-1:0] o_round_block,

    // page reads on SC_REBUILD
    output logic        o_job_valid,
    input  logic        i_job_ready,
    output sched_job_t  o_job,
    input  logic        i_done_valid,
    input  sched_done_t i_done,

    // index and page beat reads on the rebuild ports
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp
);

  localparam int unsigned BUFFERS = 8;
  localparam int unsigned BUF_W = $clog2(BUFFERS);
  localparam int unsigned AHEAD_W = BUF_W + 1;
  localparam int unsigned BUFFER_PAGE = 72;
  localparam int unsigned PAGE_BEATS = 128;
  localparam int unsigned BEAT_W = $clog2(PAGE_BEATS);
  localparam int unsigned REORDER = 32;
  localparam int unsigned REORDER_W = $clog2(REORDER);
  localparam int unsigned RECORD_BEAT = 2;
  localparam int unsigned INDEX_LANE_W = 3;
  localparam int unsigned RECORD_W = 9;
  localparam int unsigned JOB_DEPTH = BUFFERS;
  localparam int unsigned PAIR_DEPTH = 4;
  localparam logic [1:0] CTX_META = 2'b11;
  localparam logic [1:0] TAG_META = 2'b01;
  localparam logic [7:0] REC_DONE = {JREC_ESCAPE, 4'(JREC_CKPT_DONE)};
  localparam logic [7:0] REC_LOCATION = {JREC_ESCAPE, 4'(JREC_CKPT_LOCATION)};

  typedef enum logic [1:0] {
    RS_IDLE,
    RS_RUN,
    RS_DONE
  } records_state_e;

  typedef struct packed {
    logic [BUF_W-1:0] buffer;
    ppa_t             ppa;
  } page_job_t;

  records_state_e state_r;

  // region addresses
  logic [AXI_ADDR_W-1:0] index_base_r;
  logic [AXI_ADDR_W-1:0] buffer_base_r;
  handle_t buffer_handle_r;

  always_ff @(posedge i_clk) begin
    index_base_r <= i_cfg.region_base + {i_cfg.rebuild_page[AXI_ADDR_W-13:0], 12'h000};
    buffer_base_r <= i_cfg.region_base +
        {i_cfg.rebuild_page[AXI_ADDR_W-13:0] + 28'(BUFFER_PAGE), 12'h000};
    buffer_handle_r <= i_cfg.region_handle_base + i_cfg.rebuild_page + BUFFER_PAGE;
  end

  // pages: k counts from J, the page in buffer k mod 8 is started at most eight ahead of the reader
  jpage_t count_r;
  jpage_t start_k_r;
  jpage_t start_page_r;
  jpage_t read_k_r;
  jpage_t read_page_r;
  logic error_r;
  logic lost_r;
  logic done_failed;
  logic [BUFFERS-1:0] slot_ready_r;
  logic [BUFFERS-1:0] slot_failed_r;
  logic [INDEX_LANE_W-1:0] slot_lane_r[BUFFERS];
  logic page_end;
  logic page_go_r;
  logic [AXI_ADDR_W-13:0] page_frame_r;
  logic header_bad;
  logic pair_room;
  logic pair_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= RS_IDLE;
      error_r <= 1'b0;
      lost_r  <= 1'b0;
    end else begin
      case (state_r)
        RS_IDLE: begin
          if (i_start) begin
            state_r <= RS_RUN;
            error_r <= 1'b0;
            lost_r  <= 1'b0;
          end
        end
        RS_RUN: begin
          if (read_k_r == count_r && pair_empty) begin
            state_r <= RS_DONE;
          end
        end
        default: begin
          state_r <= RS_IDLE;
        end
      endcase

      if (i_mem_rd_rsp_valid && i_mem_rd_rsp.resp != AXI_RESP_OKAY) begin
        error_r <= 1'b1;
      end
      if (page_end && slot_failed_r[read_k_r[BUF_W-1:0]]) begin
        error_r <= 1'b1;
      end
      if (header_bad) begin
        error_r <= 1'b1;
      end
      if (i_done_valid && done_failed) begin
        lost_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == RS_IDLE && i_start) begin
      count_r <= i_end_page - i_first_page;
    end
  end

  // index reads
  logic index_want;
  logic [AHEAD_W-1:0] ahead_r;
  logic index_go;
  logic index_back;
  logic [BUF_W-1:0] index_buffer;
  ppa_t index_ppa;

  assign index_want = state_r == RS_RUN && start_k_r != count_r && ahead_r != AHEAD_W'(BUFFERS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r <= '0;
    end else if (state_r == RS_IDLE) begin
      ahead_r <= '0;
    end else begin
      ahead_r <= ahead_r + AHEAD_W'(index_go) - AHEAD_W'(page_end);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_k_r <= '0;
    end else if (state_r == RS_IDLE) begin
      start_k_r <= '0;
    end else if (index_go) begin
      start_k_r <= start_k_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == RS_IDLE) begin
      start_page_r <= i_first_page;
    end else if (index_go) begin
      start_page_r <= start_page_r + 1'b1;
    end
    if (index_go) begin
      slot_lane_r[start_k_r[BUF_W-1:0]] <= start_page_r[INDEX_LANE_W-1:0];
    end
  end

  assign index_back = i_mem_rd_rsp_valid && i_mem_rd_rsp.tag[REORDER_W];
  assign index_buffer = i_mem_rd_rsp.tag[BUF_W-1:0];
  assign index_ppa = i_mem_rd_rsp.data[32*slot_lane_r[index_buffer]+:32];

  // page READs, one per index answer
  logic job_push;
  logic job_room;
  page_job_t job_head;

  assign job_push = index_back && i_mem_rd_rsp.resp == AXI_RESP_OKAY;

  mft_fifo #(
      .WIDTH($bits(page_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(job_push),
      .o_ready(job_room),
      .i_data (page_job_t'{buffer: index_buffer, ppa: index_ppa}),
      .o_valid(o_job_valid),
      .i_ready(i_job_ready),
      .o_data (job_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign o_job = '{
          cls: CLS_META,
          op: NOP_READ,
          ppa: job_head.ppa,
          handle: buffer_handle_r + handle_t'(job_head.buffer),
          group: '0,
          ctx: {CTX_META, {(SCHED_CTX_W - 2 - BUF_W) {1'b0}}, job_head.buffer}
      };

  // a page is ready once its READ completes, or at once when its index beat failed
  logic [BUFFERS-1:0] ready_set;
  logic [BUFFERS-1:0] failed_set;
  logic [BUFFERS-1:0] ready_clear;

  assign done_failed = i_done.status != CST_CLEAN && i_done.status != CST_CORRECTED;

  always_comb begin
    ready_set   = '0;
    failed_set  = '0;
    ready_clear = '0;
    if (i_done_valid) begin
      ready_set[i_done.ctx[BUF_W-1:0]] = 1'b1;
      failed_set[i_done.ctx[BUF_W-1:0]] = done_failed;
    end
    if (index_back && i_mem_rd_rsp.resp != AXI_RESP_OKAY) begin
      ready_set[index_buffer]  = 1'b1;
      failed_set[index_buffer] = 1'b1;
    end
    if (page_end) begin
      ready_clear[read_k_r[BUF_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_ready_r  <= '0;
      slot_failed_r <= '0;
    end else begin
      slot_ready_r  <= (slot_ready_r & ~ready_clear) | ready_set;
      slot_failed_r <= (slot_failed_r & ~ready_clear) | failed_set;
    end
  end

  // page beats of the page being read, up to 32 outstanding, taken in order
  logic [BUF_W-1:0] read_buffer;
  logic read_active;
  logic [BEAT_W:0] beat_sent_r;
  logic [BEAT_W:0] beat_taken_r;
  logic [REORDER_W:0] beat_ahead_r;
  logic [BEAT_W:0] beat_end_r;
  logic [16:0] beats_used;
  logic beat_keep;
  logic [REORDER-1:0] arrived_r;
  logic beat_want;
  logic beat_held_r;
  logic beat_go;
  logic beat_back;
  logic beat_take;
  logic [AXI_DATA_W-1:0] beat_rd_data;
  logic hold_valid_r;
  logic hold_pending_r;
  logic [BEAT_W-1:0] hold_beat_r;
  logic [1:0] lane_r;
  logic lane_go;

  assign read_buffer = read_k_r[BUF_W-1:0];
  assign read_active = page_go_r;

  // The page's ready flag is registered before its beat reads start, which costs a cycle a page
  // but keeps the buffer select out of the path into the read request.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      page_go_r <= 1'b0;
    end else begin
      page_go_r <= state_r == RS_RUN && read_k_r != count_r && slot_ready_r[read_buffer] &&
          !slot_failed_r[read_buffer] && !page_end;
    end
  end

  always_ff @(posedge i_clk) begin
    page_frame_r <= buffer_base_r[AXI_ADDR_W-1:12] + (AXI_ADDR_W - 12)'(read_buffer);
  end

  // Once beat 1 has given the record count, no beat past the last record is read, and the beats
  // already sent beyond it are taken and dropped. A beat request that waits is still sent. The
  // beats not yet taken have their own count, to keep a subtraction off the shared read grant.
  assign beat_want = read_active && (beat_sent_r < beat_end_r || beat_held_r) &&
      beat_ahead_r < (REORDER_W + 1)'(REORDER);
  assign beat_back = i_mem_rd_rsp_valid && !i_mem_rd_rsp.tag[REORDER_W];
  assign beat_take = read_active && !hold_valid_r && !hold_pending_r &&
      beat_taken_r != beat_sent_r && arrived_r[beat_taken_r[REORDER_W-1:0]];
  assign beat_keep = beat_taken_r < beat_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_sent_r <= '0;
      beat_taken_r <= '0;
      beat_ahead_r <= '0;
      arrived_r <= '0;
      hold_valid_r <= 1'b0;
      hold_pending_r <= 1'b0;
      lane_r <= '0;
    end else begin
      if (beat_go) begin
        beat_sent_r <= beat_sent_r + 1'b1;
      end
      if (beat_back) begin
        arrived_r[i_mem_rd_rsp.tag[REORDER_W-1:0]] <= 1'b1;
      end
      if (beat_take) begin
        arrived_r[beat_taken_r[REORDER_W-1:0]] <= 1'b0;
        beat_taken_r <= beat_taken_r + 1'b1;
      end
      hold_pending_r <= beat_take && beat_keep;
      if (hold_pending_r) begin
        hold_valid_r <= 1'b1;
        lane_r <= '0;
      end else if (lane_go) begin
        lane_r <= lane_r + 1'b1;
        if (hold_beat_r < BEAT_W'(RECORD_BEAT) || &lane_r) begin
          hold_valid_r <= 1'b0;
        end
      end
      beat_ahead_r <= beat_ahead_r + (REORDER_W + 1)'(beat_go) - (REORDER_W + 1)'(beat_take);
      if (page_end) begin
        beat_sent_r  <= '0;
        beat_taken_r <= '0;
        beat_ahead_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_take) begin
      hold_beat_r <= beat_taken_r[BEAT_W-1:0];
    end
  end

  mft_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(REORDER)
  ) u_beats (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (beat_take),
      .i_rd_addr(beat_taken_r[REORDER_W-1:0]),
      .o_rd_data(beat_rd_data),
      .i_wr_en  (beat_back),
      .i_wr_addr(i_mem_rd_rsp.tag[REORDER_W-1:0]),
      .i_wr_data(i_mem_rd_rsp.data)
  );

  logic [AXI_DATA_W-1:0] hold_data_r;

  always_ff @(posedge i_clk) begin
    if (hold_pending_r) begin
      hold_data_r <= beat_rd_data;
    end
  end

  // read requests: page beats ahead of index beats, a request not taken is held
  logic index_held_r;
  logic pick_beat;

  assign pick_beat = beat_want && !index_held_r;
  assign o_mem_rd_req_valid = beat_want || index_want;
  assign beat_go = pick_beat && i_mem_rd_req_ready;
  assign index_go = index_want && !pick_beat && i_mem_rd_req_ready;
  assign o_mem_rd_req = pick_beat ?
      '{
          addr: {page_frame_r, beat_sent_r[BEAT_W-1:0], 5'h00},
          tag: {TAG_META, 1'b0, beat_sent_r[REORDER_W-1:0]}
      } :
      '{
          addr: index_base_r + AXI_ADDR_W'({start_page_r[15:INDEX_LANE_W], 5'h00}),
          tag: {TAG_META, 3'b100, start_k_r[BUF_W-1:0]}
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_held_r <= 1'b0;
      beat_held_r  <= 1'b0;
    end else begin
      index_held_r <= index_want && !pick_beat && !i_mem_rd_req_ready;
      beat_held_r  <= pick_beat && !i_mem_rd_req_ready;
    end
  end

  // header and records, one record a cycle; a done record waits for the location after it
  logic page_ok_r;
  logic [15:0] record_count_r;
  seq_t slow_r;
  logic [RECORD_W:0] record_r;
  logic done_seen_r;
  logic [SEGMENT_W-1:0] done_segment_r;
  jpage_t done_start_r;
  logic [RECORD_W-1:0] done_record_r;
  logic [63:0] record;
  logic record_valid;
  logic pair_push;

  // page length from the record count of beat 1
  assign beats_used = ((17'(hold_data_r[79:64]) + 17'd3) >> 2) + 17'(RECORD_BEAT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_end_r <= (BEAT_W + 1)'(PAGE_BEATS);
    end else if (page_end || state_r == RS_IDLE) begin
      beat_end_r <= (BEAT_W + 1)'(PAGE_BEATS);
    end else if (lane_go && hold_beat_r == BEAT_W'(1)) begin
      if (!page_ok_r) begin
        beat_end_r <= (BEAT_W + 1)'(RECORD_BEAT);
      end else if (beats_used < 17'(PAGE_BEATS)) begin
        beat_end_r <= (BEAT_W + 1)'(beats_used);
      end
    end
  end

  assign record = hold_data_r[64*lane_r+:64];
  assign record_valid = hold_valid_r && hold_beat_r >= BEAT_W'(RECORD_BEAT) && page_ok_r &&
      16'(record_r) < record_count_r;
  assign pair_push = record_valid && done_seen_r && record[63:56] == REC_LOCATION;
  assign lane_go = hold_valid_r && !(pair_push && !pair_room);

  // the page passed its header in the chain read, so a header that fails now is an error
  assign header_bad = lane_go && hold_beat_r == '0 &&
      (hold_data_r[63:0] != JOURNAL_MAGIC || hold_data_r[95:64] != read_page_r);
  assign page_end = state_r == RS_RUN && read_k_r != count_r && slot_ready_r[read_buffer] &&
      (slot_failed_r[read_buffer] || beat_sent_r >= beat_end_r && beat_taken_r == beat_sent_r &&
       !beat_want && !hold_pending_r && !hold_valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_k_r <= '0;
      done_seen_r <= 1'b0;
      record_r <= '0;
    end else begin
      if (state_r == RS_IDLE) begin
        read_k_r <= '0;
      end else if (page_end) begin
        read_k_r <= read_k_r + 1'b1;
      end
      if (page_end || state_r == RS_IDLE) begin
        done_seen_r <= 1'b0;
        record_r <= '0;
      end else if (lane_go && hold_beat_r >= BEAT_W'(RECORD_BEAT)) begin
        record_r <= record_r + 1'b1;
        if (record_valid) begin
          done_seen_r <= record[63:56] == REC_DONE;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == RS_IDLE) begin
      read_page_r <= i_first_page;
    end else if (page_end) begin
      read_page_r <= read_page_r + 1'b1;
    end
    if (lane_go && hold_beat_r == '0) begin
      page_ok_r <= !header_bad;
    end
    if (lane_go && hold_beat_r == BEAT_W'(1)) begin
      record_count_r <= hold_data_r[79:64];
    end
    if (state_r == RS_IDLE && i_start) begin
      slow_r <= '0;
    end else if (lane_go && hold_beat_r == '0 && read_k_r == count_r - 1'b1) begin
      slow_r <= hold_data_r[192+:SEQ_W];
    end
    if (lane_go && record_valid && record[63:56] == REC_DONE) begin
      done_segment_r <= record[47:32];
      done_start_r   <= record[31:0];
      done_record_r  <= record_r[RECORD_W-1:0];
    end
  end

  mft_fifo #(
      .WIDTH($bits(ckpt_pair_t)),
      .DEPTH(PAIR_DEPTH)
  ) u_pairs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pair_push && pair_room),
      .o_ready(pair_room),
      .i_data(ckpt_pair_t
'{
          segment: done_segment_r,
          start_page: done_start_r,
          ppa: record[31:0],
          page: read_page_r,
          record: done_record_r
      }
      ),
      .o_valid(o_pair_valid),
      .i_ready(i_pair_ready),
      .o_data(o_pair),
      .o_count(),
      .o_empty(pair_empty),
      .o_full()
  );

  // newest complete round
  // A restart begins its round at segment 0 again, so the last segment 0 pair before a block-remap
  // snapshot pair is the first copy of that snapshot's round.
  logic pair_taken;
  logic first_seen_r;
  jpage_t first_j_r;
  logic [BLOCK_W-1:0] first_block_r;
  ppa_t location;

  assign location   = ppa_t'(record[31:0]);
  assign pair_taken = pair_push && pair_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_seen_r  <= 1'b0;
      o_round_valid <= 1'b0;
    end else if (state_r == RS_IDLE && i_start) begin
      first_seen_r  <= 1'b0;
      o_round_valid <= 1'b0;
    end else if (pair_taken && done_segment_r == '0) begin
      first_seen_r <= 1'b1;
    end else if (pair_taken && done_segment_r == SEGMENT_REMAP && first_seen_r) begin
      o_round_valid <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pair_taken && done_segment_r == '0) begin
      first_j_r <= done_start_r;
      first_block_r <= location.block;
    end
    if (pair_taken && done_segment_r == SEGMENT_REMAP && first_seen_r) begin
      o_round_j <= first_j_r;
      o_round_block <= first_block_r;
    end
  end

  assign o_done  = state_r == RS_DONE;
  assign o_error = error_r;
  assign o_lost  = lost_r;
  assign o_slow  = slow_r;

  logic unused_inputs;
  assign unused_inputs = ^{
    i_cfg, i_done, i_mem_rd_rsp, job_room, record[55:48], buffer_base_r[11:0], location
  };

  // checks
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_push |-> job_room);
  a_round_after_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_round_valid
  ) |-> first_seen_r && o_round_j <= read_page_r);
  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_rd_req_valid && !i_mem_rd_req_ready |=> o_mem_rd_req_valid && $stable(
      o_mem_rd_req
  ));
  a_done_ours :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> i_done.ctx[SCHED_CTX_W-1-:2] == CTX_META && state_r == RS_RUN);
  a_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == RS_RUN |-> start_k_r - read_k_r == jpage_t'(ahead_r));
  a_read_tag_ours :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_rd_rsp_valid |-> i_mem_rd_rsp.tag[MEM_TAG_W-1-:2] == TAG_META);
  a_beat_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (BEAT_W + 1)'(beat_ahead_r) == beat_sent_r - beat_taken_r);

endmodule
