module mft_rebuild_replay
  import mft_pkg::*;
#(
    parameter  int unsigned BUFFERS  = 8,
    parameter  int unsigned RING     = 32,
    localparam int unsigned BUFFER_W = $clog2(BUFFERS),
    localparam int unsigned RING_W   = $clog2(RING)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // control
    input  logic      i_start,
    input  jpage_t    i_first_page,
    input  jpage_t    i_end_page,
    output logic      o_busy,
    output logic      o_error,
    output logic      o_lost,
    output logic      o_recovered,
    output seq_t      o_slow,
    output seq_t      o_head,
    output scan_set_t o_scan_set,

    // page index and page buffer reads
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,

    // page reads into the buffers
    output logic        o_job_valid,
    input  logic        i_job_ready,
    output sched_job_t  o_job,
    input  logic        i_done_valid,
    output logic        o_done_ready,
    input  sched_done_t i_done,

    // updates of the replayed records
    output logic       o_xreq_valid,
    input  logic       i_xreq_ready,
    output xlate_req_t o_xreq,
    input  logic       i_xrsp_valid,

    // deallocates towards the scan array
    output logic o_dealloc_valid,
    input  logic i_dealloc_ready,
    output lba_t o_dealloc_lba,
    output seq_t o_dealloc_seq,

    // superblock records towards the superblock states
    output logic        o_event_valid,
    input  logic        i_event_ready,
    output logic [63:0] o_event,
    output seq_t        o_event_base
);

  localparam int unsigned PAGE_BEATS = 128;
  localparam int unsigned BEAT_W = $clog2(PAGE_BEATS);
  localparam int unsigned LANES = AXI_DATA_W / 64;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned INDEX_ENTRIES_W = 16;
  localparam int unsigned BUFFER_PAGE = 64;
  localparam int unsigned BEAT_FIFO_DEPTH = 4;
  localparam int unsigned DEALLOC_DEPTH = 4;
  localparam int unsigned PENDING_W = 16;
  localparam logic [MEM_TAG_W-1:0] INDEX_TAG = MEM_TAG_W'(1) << RING_W;

  typedef struct packed {
    logic              header_only;
    logic              last_beat;
    logic [BEAT_W-1:0] beat;
  } beat_info_t;

  // run
  logic busy_r;
  logic error_r;
  logic lost_r;
  logic header_bad;
  logic [31:0] page_count_r;
  logic [AXI_ADDR_W-1:0] index_base_r;
  logic [AXI_ADDR_W-1:0] buffer_base_r;
  handle_t buffer_handle_r;

  // page issue, index reads and page jobs
  logic [31:0] issued_r;
  jpage_t issue_page_r;
  jpage_t expect_page_r;
  jpage_t first_r;
  logic [BUFFER_W-1:0] issue_slot;
  logic [BUFFERS-1:0] slot_busy_r;
  logic [BUFFERS-1:0] slot_loaded_r;
  logic index_valid_r;
  logic [AXI_ADDR_W-1:0] index_addr_r;
  logic [BUFFER_W-1:0] index_slot_r;
  logic [2:0] lane_r[BUFFERS];
  logic issue_go;
  logic select_index;
  logic held_r;
  logic held_index_r;
  logic index_take;
  logic index_rsp;
  logic beat_rsp;
  logic [BUFFER_W-1:0] rsp_slot;
  entry_t rsp_ppa;
  logic job_push;
  sched_job_t job_in;
  logic job_fifo_ready;
  logic job_fifo_empty;
  logic unused_job_full;
  logic [$clog2(BUFFERS+1)-1:0] job_count;
  logic done_bad;

  // beat reads through the reorder ring
  logic [31:0] read_page_r;
  logic [BEAT_W:0] read_beat_r;
  logic [BUFFER_W-1:0] read_slot;
  logic [BEAT_W:0] slot_end_r[BUFFERS];
  logic [BEAT_W:0] slot_sent_r[BUFFERS];
  logic [16:0] beats_used;
  logic beat_held;
  logic read_close;
  logic drain_last;
  logic [RING_W:0] ring_count_r;
  logic [RING_W-1:0] ring_sent_r;
  logic [RING_W-1:0] ring_head_r;
  logic [RING-1:0] filled_r;
  logic beat_read_valid;
  logic beat_read_take;
  logic [31:0] drain_page_r;
  logic [BEAT_W-1:0] drain_beat_r;
  logic [BUFFER_W-1:0] drain_slot;
  logic drain;
  logic drain_pending_r;
  beat_info_t drain_info_r;
  logic [AXI_DATA_W-1:0] ring_rd_data;
  logic beat_valid;
  logic beat_pop;
  logic [AXI_DATA_W-1:0] beat_data;
  beat_info_t beat_info;
  logic [$clog2(BEAT_FIFO_DEPTH+1)-1:0] beat_count;
  logic beat_empty;
  logic beat_ready;
  logic unused_beat_full;

  // header and records
  logic [31:0] parse_page_r;
  seq_t seq_base_r;
  logic [15:0] record_count_r;
  logic [LANES-1:0][63:0] records_r;
  logic [LANES-1:0] outside_r;
  logic [LANES-1:0] beat_outside;
  logic [LANES-1:0] mask_r;
  logic [LANES-1:0] beat_mask;
  logic [LANES-1:0] mask_left;
  logic [LANES-1:0] pick;
  logic [63:0] record;
  logic record_delta;
  logic record_dealloc;
  logic record_event;
  logic record_outside;
  logic event_take;
  logic [SEQ_LOW_W-1:0] dealloc_offset;
  logic [SEQ_LOW_W-1:0] dealloc_seq_low;
  logic record_take;
  logic update_take;
  logic dealloc_push;
  logic dealloc_room;
  logic [$clog2(DEALLOC_DEPTH+1)-1:0] dealloc_count;
  logic dealloc_empty;
  logic unused_dealloc_full;
  logic [PENDING_W-1:0] pending_r;
  logic parse_done;
  logic finish;
  logic unused_bits;

  // locations
  always_ff @(posedge i_clk) begin
    index_base_r <= i_cfg.region_base + {i_cfg.rebuild_page[AXI_ADDR_W-13:0], 12'd0};
    buffer_base_r <= index_base_r + AXI_ADDR_W'(BUFFER_PAGE * 4096);
    buffer_handle_r <= i_cfg.region_handle_base + i_cfg.rebuild_page + BUFFER_PAGE;
  end

  // The first page is the last one, read for its header alone, and then every page from J.
  assign issue_slot = issued_r[BUFFER_W-1:0];
  assign issue_go = busy_r && (issued_r != page_count_r) && !slot_busy_r[issue_slot]
      && !index_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      issued_r <= '0;
      index_valid_r <= 1'b0;
    end else if (i_start) begin
      busy_r <= 1'b1;
      issued_r <= '0;
      index_valid_r <= 1'b0;
    end else begin
      if (finish) begin
        busy_r <= 1'b0;
      end
      if (issue_go) begin
        issued_r <= issued_r + 1'b1;
        index_valid_r <= 1'b1;
      end else if (index_take) begin
        index_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      first_r <= i_first_page;
      page_count_r <= i_end_page - i_first_page + 1'b1;
      issue_page_r <= i_end_page - 1'b1;
    end else if (issue_go) begin
      issue_page_r <= (issued_r == '0) ? first_r : issue_page_r + 1'b1;
    end
    if (issue_go) begin
      index_addr_r <= index_base_r + AXI_ADDR_W'({issue_page_r[INDEX_ENTRIES_W-1:3], 5'd0});
      index_slot_r <= issue_slot;
      lane_r[issue_slot] <= issue_page_r[2:0];
    end
  end

  // A page is read up to the beat of its last record once its beat 1 has been parsed, and the
  // header page to beat 1. Until then it is read on, and the extra beats are drained and dropped.
  assign beats_used = ((17'(beat_data[64+:16]) + 17'd3) >> 2) + 17'd2;

  always_ff @(posedge i_clk) begin
    if (issue_go) begin
      slot_end_r[issue_slot] <= (issued_r == '0) ? (BEAT_W + 1)'(2) : (BEAT_W + 1)'(PAGE_BEATS);
    end
    if (beat_pop && beat_info.beat == BEAT_W'(1) && !beat_info.header_only &&
        (lost_r || beats_used < 17'(PAGE_BEATS))) begin
      slot_end_r[parse_page_r[BUFFER_W-1:0]] <=
          lost_r ? (BEAT_W + 1)'(2) : (BEAT_W + 1)'(beats_used);
    end
    if (read_close) begin
      slot_sent_r[read_slot] <= read_beat_r;
    end
  end

  // Index reads go ahead of beat reads and are told apart by the tag bit above the ring tags. A
  // request that was not taken is offered again before any other.
  assign select_index = held_r ? held_index_r : index_valid_r;
  assign o_mem_rd_req_valid = index_valid_r || beat_read_valid;
  assign o_mem_rd_req = select_index ?
      '{addr: index_addr_r, tag: INDEX_TAG | MEM_TAG_W'(index_slot_r)} :
      '{
          addr: buffer_base_r + AXI_ADDR_W'({read_slot, read_beat_r[BEAT_W-1:0], 5'd0}),
          tag: MEM_TAG_W'(ring_sent_r)
      };
  assign index_take = select_index && i_mem_rd_req_ready;
  assign beat_read_take = !select_index && beat_read_valid && i_mem_rd_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
      held_index_r <= 1'b0;
    end else begin
      held_r <= o_mem_rd_req_valid && !i_mem_rd_req_ready;
      held_index_r <= select_index;
    end
  end

  assign index_rsp = i_mem_rd_rsp_valid && i_mem_rd_rsp.tag[RING_W];
  assign beat_rsp  = i_mem_rd_rsp_valid && !i_mem_rd_rsp.tag[RING_W];
  assign rsp_slot  = i_mem_rd_rsp.tag[BUFFER_W-1:0];
  assign rsp_ppa   = i_mem_rd_rsp.data[{lane_r[rsp_slot], 5'd0}+:ENTRY_W];
  assign job_push  = index_rsp;

  always_comb begin
    job_in = '0;
    job_in.cls = CLS_META;
    job_in.op = NOP_READ;
    job_in.ppa = rsp_ppa;
    job_in.handle = buffer_handle_r + HANDLE_W'(rsp_slot);
    job_in.ctx = SCHED_CTX_W'(rsp_slot);
  end

  mft_fifo #(
      .WIDTH($bits(sched_job_t)),
      .DEPTH(BUFFERS)
  ) u_job_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(job_push),
      .o_ready(job_fifo_ready),
      .i_data (job_in),
      .o_valid(o_job_valid),
      .i_ready(i_job_ready),
      .o_data (o_job),
      .o_count(job_count),
      .o_empty(job_fifo_empty),
      .o_full (unused_job_full)
  );

  assign o_done_ready = 1'b1;
  assign done_bad = !(i_done.status == CST_CLEAN || i_done.status == CST_CORRECTED);

  // a slot is busy from its index read to its last beat drained, and loaded once its page is read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r   <= '0;
      slot_loaded_r <= '0;
    end else if (i_start) begin
      slot_busy_r   <= '0;
      slot_loaded_r <= '0;
    end else begin
      for (int i = 0; i < BUFFERS; i++) begin
        if (issue_go && issue_slot == BUFFER_W'(i)) begin
          slot_busy_r[i] <= 1'b1;
        end else if (drain && drain_last && drain_slot == BUFFER_W'(i)) begin
          slot_busy_r[i] <= 1'b0;
        end
        if (i_done_valid && i_done.ctx[BUFFER_W-1:0] == BUFFER_W'(i)) begin
          slot_loaded_r[i] <= 1'b1;
        end else if (read_close && read_slot == BUFFER_W'(i)) begin
          slot_loaded_r[i] <= 1'b0;
        end
      end
    end
  end

  // beat reads in page order, at most RING ahead of the drain; a beat request that waits is sent
  assign read_slot = read_page_r[BUFFER_W-1:0];
  assign beat_held = held_r && !held_index_r;
  assign beat_read_valid = busy_r && (read_page_r != page_count_r) && slot_loaded_r[read_slot]
      && (ring_count_r != (RING_W + 1)'(RING))
      && (read_beat_r < slot_end_r[read_slot] || beat_held);
  assign read_close = busy_r && (read_page_r != page_count_r) && slot_loaded_r[read_slot]
      && read_beat_r >= slot_end_r[read_slot] && !beat_read_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_page_r <= '0;
      read_beat_r <= '0;
      ring_count_r <= '0;
      ring_sent_r <= '0;
      ring_head_r <= '0;
      filled_r <= '0;
      drain_page_r <= '0;
      drain_beat_r <= '0;
      drain_pending_r <= 1'b0;
    end else if (i_start) begin
      read_page_r <= '0;
      read_beat_r <= '0;
      ring_count_r <= '0;
      ring_sent_r <= '0;
      ring_head_r <= '0;
      filled_r <= '0;
      drain_page_r <= '0;
      drain_beat_r <= '0;
      drain_pending_r <= 1'b0;
    end else begin
      drain_pending_r <= drain;
      if (beat_read_take) begin
        read_beat_r <= read_beat_r + 1'b1;
        ring_sent_r <= ring_sent_r + 1'b1;
      end
      if (read_close) begin
        read_beat_r <= '0;
        read_page_r <= read_page_r + 1'b1;
      end
      if (drain) begin
        ring_head_r  <= ring_head_r + 1'b1;
        drain_beat_r <= drain_beat_r + 1'b1;
        if (drain_last) begin
          drain_beat_r <= '0;
          drain_page_r <= drain_page_r + 1'b1;
        end
      end
      ring_count_r <= ring_count_r + (RING_W + 1)'(beat_read_take) - (RING_W + 1)'(drain);
      for (int i = 0; i < RING; i++) begin
        if (beat_rsp && i_mem_rd_rsp.tag[RING_W-1:0] == RING_W'(i)) begin
          filled_r[i] <= 1'b1;
        end else if (drain && ring_head_r == RING_W'(i)) begin
          filled_r[i] <= 1'b0;
        end
      end
    end
  end

  // A beat is drained only once the beat after it is requested or its page is closed, so that
  // the last beat of a page is known when it leaves.
  assign drain_slot = drain_page_r[BUFFER_W-1:0];
  assign drain_last = (read_page_r != drain_page_r)
      && (BEAT_W + 1)'(drain_beat_r) + 1'b1 == slot_sent_r[drain_slot];
  assign drain = busy_r && (ring_count_r != '0) && filled_r[ring_head_r]
      && (32'(beat_count) + 32'(drain_pending_r) < BEAT_FIFO_DEPTH)
      && (read_page_r != drain_page_r || read_beat_r > (BEAT_W + 1)'(drain_beat_r) + 1'b1);

  always_ff @(posedge i_clk) begin
    drain_info_r <= '{
        header_only: drain_page_r == '0,
        last_beat: drain_last,
        beat: drain_beat_r
    };
  end

  mft_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(RING)
  ) u_ring_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (drain),
      .i_rd_addr(ring_head_r),
      .o_rd_data(ring_rd_data),
      .i_wr_en  (beat_rsp),
      .i_wr_addr(i_mem_rd_rsp.tag[RING_W-1:0]),
      .i_wr_data(i_mem_rd_rsp.data)
  );

  mft_fifo #(
      .WIDTH($bits(beat_info_t) + AXI_DATA_W),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_beat_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(drain_pending_r),
      .o_ready(beat_ready),
      .i_data ({drain_info_r, ring_rd_data}),
      .o_valid(beat_valid),
      .i_ready(beat_pop),
      .o_data ({beat_info, beat_data}),
      .o_count(beat_count),
      .o_empty(beat_empty),
      .o_full (unused_beat_full)
  );

  // header words and records of each beat
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      beat_mask[i] = !lost_r && !beat_info.header_only && beat_info.beat >= BEAT_W'(2)
          && 16'({beat_info.beat - BEAT_W'(2), LANE_W'(i)}) < record_count_r;
    end
  end

  assign beat_pop = beat_valid && (mask_left == '0);

  assign header_bad = beat_data[63:0] != JOURNAL_MAGIC || beat_data[95:64] != expect_page_r;

  // Nothing is parsed once a page READ has failed, because its buffer still holds whatever was
  // there before. The failed page completes before any of its beats is read, so the flag is set
  // in time.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r <= 1'b0;
    end else if (i_start) begin
      lost_r <= 1'b0;
    end else if (i_done_valid && done_bad) begin
      lost_r <= 1'b1;
    end
  end

  assign o_lost = lost_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parse_page_r <= '0;
      error_r <= 1'b0;
    end else if (i_start) begin
      parse_page_r <= '0;
      error_r <= 1'b0;
    end else begin
      if (beat_pop && beat_info.last_beat) begin
        parse_page_r <= parse_page_r + 1'b1;
      end
      if (beat_pop && beat_info.beat == '0 && header_bad) begin
        error_r <= 1'b1;
      end
      if (i_done_valid && done_bad) begin
        error_r <= 1'b1;
      end
      if (i_mem_rd_rsp_valid && i_mem_rd_rsp.resp != AXI_RESP_OKAY) begin
        error_r <= 1'b1;
      end
      if (record_take && record_outside) begin
        error_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      expect_page_r <= i_end_page - 1'b1;
    end else if (beat_pop && beat_info.last_beat) begin
      expect_page_r <= (parse_page_r == '0) ? first_r : expect_page_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_pop && beat_info.beat == '0) begin
      seq_base_r <= beat_data[128+:SEQ_W];
      if (beat_info.header_only && !lost_r) begin
        o_slow <= beat_data[192+:SEQ_W];
      end
    end
    if (beat_pop && beat_info.beat == BEAT_W'(1)) begin
      record_count_r <= beat_data[64+:16];
      if (beat_info.header_only && !lost_r) begin
        o_head <= beat_data[0+:SEQ_W];
        o_scan_set <= beat_data[128+:128];
      end
    end
    if (beat_pop) begin
      records_r <= beat_data;
      outside_r <= beat_outside;
    end
  end

  // A record that would address DRAM outside the table or the remap is passed over and sets the
  // error flag, since a page whose records were never written can still carry the magic.
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic [63:0] word;
      word = beat_data[64*i+:64];
      if (word[63:60] != JREC_ESCAPE) begin
        beat_outside[i] = word[63:32] >= i_cfg.max_lba;
      end else if (word[59:56] == 4'(JREC_DEALLOC)) begin
        beat_outside[i] = word[31:0] >= i_cfg.max_lba;
      end else if (word[59:56] == 4'(JREC_GROWN_BAD) || word[59:56] == 4'(JREC_RETIRED)) begin
        beat_outside[i] = 11'(word[29:20]) >= i_cfg.superblocks;
      end else begin
        beat_outside[i] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_recovered <= 1'b0;
    end else begin
      o_recovered <= beat_pop && beat_info.header_only && beat_info.beat == BEAT_W'(1) && !lost_r;
    end
  end

  // one record a cycle, lowest lane first
  always_comb begin
    pick   = '0;
    record = records_r[0];
    for (int i = LANES - 1; i >= 0; i--) begin
      if (mask_r[i]) begin
        pick = '0;
        pick[i] = 1'b1;
        record = records_r[i];
      end
    end
  end

  assign record_delta = record[63:60] != JREC_ESCAPE;
  assign record_dealloc = record[63:60] == JREC_ESCAPE && record[59:56] == 4'(JREC_DEALLOC);
  assign record_event = record[63:60] == JREC_ESCAPE && (record[59:56] == 4'(JREC_OPEN)
      || record[59:56] == 4'(JREC_CLOSE) || record[59:56] == 4'(JREC_ERASE)
      || record[59:56] == 4'(JREC_GROWN_BAD) || record[59:56] == 4'(JREC_RETIRED)
      || record[59:56] == 4'(JREC_PARKED));
  assign record_outside = |(pick & outside_r);
  assign o_event_valid = (mask_r != '0) && record_event && !record_outside;
  assign o_event = record;
  assign o_event_base = seq_base_r;
  assign event_take = o_event_valid && i_event_ready;
  assign dealloc_offset = record[32+:SEQ_LOW_W];
  assign dealloc_seq_low = seq_base_r[SEQ_LOW_W-1:0] + dealloc_offset;
  assign dealloc_room = 32'(dealloc_count) < DEALLOC_DEPTH;

  assign o_xreq_valid = (mask_r != '0) && !record_outside &&
      (record_delta || (record_dealloc && dealloc_room));
  assign o_xreq = '{
          op: XOP_UPDATE,
          lba: record_delta ? record[63:32] : record[31:0],
          new_entry: record_delta ? record[31:0] : ENTRY_UNMAPPED,
          expected: record_delta ? '0 : ENTRY_W'(dealloc_seq_low),
          cookie: XL_COOKIE_REPLAY
      };
  assign update_take = o_xreq_valid && i_xreq_ready;
  assign record_take = (mask_r != '0) && (update_take || event_take || record_outside ||
      !(record_delta || record_dealloc || record_event));
  assign mask_left = record_take ? (mask_r & ~pick) : mask_r;
  assign dealloc_push = update_take && record_dealloc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '0;
    end else if (beat_pop) begin
      mask_r <= beat_mask;
    end else begin
      mask_r <= mask_left;
    end
  end

  mft_fifo #(
      .WIDTH(LBA_W + SEQ_W),
      .DEPTH(DEALLOC_DEPTH)
  ) u_dealloc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(dealloc_push),
      .o_ready(),
      .i_data ({record[31:0], seq_base_r + SEQ_W'(dealloc_offset)}),
      .o_valid(o_dealloc_valid),
      .i_ready(i_dealloc_ready),
      .o_data ({o_dealloc_lba, o_dealloc_seq}),
      .o_count(dealloc_count),
      .o_empty(dealloc_empty),
      .o_full (unused_dealloc_full)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_r + PENDING_W'(update_take) - PENDING_W'(i_xrsp_valid);
    end
  end

  assign parse_done = parse_page_r == page_count_r;
  assign finish = busy_r && parse_done && beat_empty && !drain_pending_r && (mask_r == '0)
      && (pending_r == '0) && !update_take && dealloc_empty;

  assign o_busy = busy_r;
  assign o_error = error_r;

  assign unused_bits = ^{
    i_done.bucket,
    i_done.plane_mask,
    i_done.oob,
    i_done.ppa,
    i_done.ctx[SCHED_CTX_W-1:BUFFER_W],
    job_count,
    job_fifo_empty,
    beat_ready,
    i_mem_rd_rsp.tag[MEM_TAG_W-1:RING_W+1],
    issue_page_r[JPAGE_W-1:INDEX_ENTRIES_W],
    i_cfg.epoch,
    i_cfg.channels,
    i_cfg.dies,
    i_cfg.spares,
    i_cfg.pages,
    i_cfg.table_page,
    i_cfg.summary_page,
    i_cfg.journal_page,
    i_cfg.remap_page,
    i_cfg.gc_page,
    i_cfg.gc_policy,
    i_cfg.gc_start,
    i_cfg.reserve,
    i_cfg.pad_idle,
    i_cfg.hot_window,
    i_cfg.wl_spread,
    i_cfg.refresh_bucket,
    i_cfg.rd_limit,
    i_cfg.ckpt_interval,
    i_cfg.age_limit,
    i_cfg.maint_share,
    i_cfg.wear_page
};

  // checks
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
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_push |-> job_fifo_ready);
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_pending_r |-> beat_ready);
  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> slot_busy_r[i_done.ctx[BUFFER_W-1:0]] && !slot_loaded_r[i_done.ctx[BUFFER_W-1:0]]);
  a_update_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_xrsp_valid |-> pending_r != '0);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
  a_pages_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_end_page != i_first_page);
  a_update_in_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_xreq_valid |-> o_xreq.lba < i_cfg.max_lba);
  a_remap_in_area :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_event_valid && (o_event[59:56] == 4'(JREC_GROWN_BAD) || o_event[59:56] == 4'(JREC_RETIRED))
      |-> 11'(o_event[29:20]) < i_cfg.superblocks);
  a_nothing_after_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_pop && lost_r |=> mask_r == '0 && !o_recovered);

endmodule
