module mft_rebuild_anchor
  import mft_pkg::*;
#(
    parameter  int unsigned BUFFERS  = 8,
    localparam int unsigned BUFFER_W = $clog2(BUFFERS)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // control
    input  logic          i_start,
    output logic          o_busy,
    output logic          o_error,
    output logic   [31:0] o_number,
    output logic   [31:0] o_generation,
    output logic   [ 6:0] o_generations,
    output logic   [ 7:0] o_chain_length,
    output jpage_t        o_oldest_j,

    // remap and buffer reads
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,

    // record reads into the buffers
    output logic        o_job_valid,
    input  logic        i_job_ready,
    output sched_job_t  o_job,
    input  logic        i_done_valid,
    output logic        o_done_ready,
    input  sched_done_t i_done
);

  localparam int unsigned BUFFER_PAGE = 64;
  localparam int unsigned PAGE_BEATS = 32;
  localparam int unsigned BEAT_W = $clog2(PAGE_BEATS);
  localparam int unsigned CHECK_DEPTH = 8;
  localparam logic [63:0] ANCHOR_MAGIC = 64'h4D46_5441_4E43_0001;

  typedef enum logic [2:0] {
    ANCHOR_IDLE,
    ANCHOR_REMAP,
    ANCHOR_SEARCH,
    ANCHOR_FETCH,
    ANCHOR_HEADER,
    ANCHOR_END
  } anchor_state_e;

  typedef struct packed {
    logic [BUFFER_W-1:0] buffer;
    logic [31:0]         number;
    ppa_t                ppa;
  } candidate_t;

  anchor_state_e state_r;
  logic error_r;
  logic [AXI_ADDR_W-1:0] remap_addr_r;
  logic [31:0] buffer_page_r;
  logic [AXI_ADDR_W-1:0] buffer_base_r;
  handle_t buffer_handle_r;
  logic [BLOCK_W-1:0] block_a_r;
  logic [BLOCK_W-1:0] block_b_r;
  logic present_a_r;
  logic present_b_r;
  logic remap_sent_r;
  logic header_sent_r;
  logic fetch_sent_r;

  // candidate reads
  logic [PAGE_W:0] issued_r;
  logic issue_end_r;
  logic [PAGE_W-1:0] issue_page_r;
  logic issue_b_r;
  logic issue_present;
  logic [BUFFERS-1:0] buffer_busy_r;
  logic [BUFFER_W-1:0] free_buffer;
  logic free_found;
  logic issue_go;
  logic issue_skip;
  logic [PAGE_W:0] completed_r;
  sched_job_t job_in;
  logic job_push;
  logic job_fifo_ready;
  logic job_fifo_empty;
  logic unused_job_full;
  logic [$clog2(BUFFERS+1)-1:0] job_count;

  // completions
  logic done_take;
  logic done_trusted;
  logic [31:0] done_crc;
  logic [BUFFER_W-1:0] done_buffer;
  logic free_done;
  candidate_t candidate_in;
  logic check_push;
  logic check_valid;
  logic check_pop;
  candidate_t check_head;
  logic [$clog2(CHECK_DEPTH+1)-1:0] check_count;
  logic check_empty;
  logic check_ready;
  logic unused_check_full;

  // page check
  logic checking_r;
  candidate_t current_r;
  logic [BEAT_W:0] beat_sent_r;
  logic [BEAT_W:0] beat_arrived_r;
  logic [BEAT_W:0] stream_r;
  logic stream_valid_r;
  logic [BEAT_W-1:0] stream_beat_r;
  logic [AXI_DATA_W-1:0] ram_rd_data;
  logic [31:0] crc_r;
  logic [31:0] crc_next;
  logic page_good_r;
  logic check_read_valid;
  logic check_start;
  logic check_end;
  logic free_check;
  logic best_valid_r;
  logic [31:0] best_number_r;
  ppa_t best_ppa_r;
  logic unused_bits;

  // locations
  always_ff @(posedge i_clk) begin
    remap_addr_r <= i_cfg.region_base + {i_cfg.remap_page[AXI_ADDR_W-13:0], 12'd0};
    buffer_page_r <= i_cfg.rebuild_page + BUFFER_PAGE;
    buffer_base_r <= i_cfg.region_base + {buffer_page_r[AXI_ADDR_W-13:0], 12'd0};
    buffer_handle_r <= i_cfg.region_handle_base + i_cfg.rebuild_page + BUFFER_PAGE;
  end

  // phases
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ANCHOR_IDLE;
    end else begin
      case (state_r)
        ANCHOR_IDLE: if (i_start) state_r <= ANCHOR_REMAP;
        ANCHOR_REMAP: if (i_mem_rd_rsp_valid) state_r <= ANCHOR_SEARCH;
        ANCHOR_SEARCH: begin
          if (issue_end_r && completed_r == issued_r && !checking_r
              && check_empty && !check_push) begin
            state_r <= best_valid_r ? ANCHOR_FETCH : ANCHOR_END;
          end
        end
        ANCHOR_FETCH: if (i_done_valid) state_r <= ANCHOR_HEADER;
        ANCHOR_HEADER: if (i_mem_rd_rsp_valid) state_r <= ANCHOR_END;
        default: state_r <= ANCHOR_IDLE;
      endcase
    end
  end

  // one remap beat: block A on plane 0 and block B on plane 1 of channel 0, die 0
  always_ff @(posedge i_clk) begin
    if (state_r == ANCHOR_REMAP && i_mem_rd_rsp_valid) begin
      block_a_r   <= i_mem_rd_rsp.data[BLOCK_W-1:0];
      block_b_r   <= i_mem_rd_rsp.data[16+:BLOCK_W];
      present_a_r <= i_mem_rd_rsp.resp == AXI_RESP_OKAY && i_mem_rd_rsp.data[15:BLOCK_W] == '0;
      present_b_r <= i_mem_rd_rsp.resp == AXI_RESP_OKAY && i_mem_rd_rsp.data[31:16+BLOCK_W] == '0;
    end
  end

  // Candidates go from the last wordline down, alternating between the blocks, so the newest
  // record of each block is met first.
  assign issue_present = issue_b_r ? present_b_r : present_a_r;

  always_comb begin
    free_found  = 1'b0;
    free_buffer = '0;
    for (int i = BUFFERS - 1; i >= 1; i--) begin
      if (!buffer_busy_r[i]) begin
        free_found  = 1'b1;
        free_buffer = BUFFER_W'(i);
      end
    end
  end

  assign issue_skip = state_r == ANCHOR_SEARCH && !issue_end_r && !issue_present;
  assign issue_go = state_r == ANCHOR_SEARCH && !issue_end_r && issue_present && free_found
      && job_fifo_ready;

  always_comb begin
    job_in = '0;
    job_in.cls = CLS_META;
    job_in.op = NOP_READ;
    job_in.ppa.plane = PLANE_W'(issue_b_r);
    job_in.ppa.block = issue_b_r ? block_b_r : block_a_r;
    job_in.ppa.page = issue_page_r;
    job_in.handle = buffer_handle_r + HANDLE_W'(free_buffer);
    job_in.ctx = SCHED_CTX_W'(free_buffer);
    if (state_r == ANCHOR_FETCH) begin
      job_in.ppa = best_ppa_r;
      job_in.handle = buffer_handle_r;
      job_in.ctx = '0;
    end
  end

  assign job_push = issue_go || (state_r == ANCHOR_FETCH && !fetch_sent_r && job_fifo_ready);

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= '0;
      completed_r <= '0;
      issue_end_r <= 1'b1;
      issue_page_r <= '0;
      issue_b_r <= 1'b0;
      fetch_sent_r <= 1'b0;
    end else if (i_start) begin
      issued_r <= '0;
      completed_r <= '0;
      issue_end_r <= 1'b0;
      issue_page_r <= i_cfg.pages - PAGE_W'(3);
      issue_b_r <= 1'b0;
      fetch_sent_r <= 1'b0;
    end else begin
      if (issue_go || issue_skip) begin
        issued_r  <= issued_r + 1'b1;
        issue_b_r <= !issue_b_r;
        if (issue_b_r) begin
          issue_page_r <= issue_page_r - PAGE_W'(3);
          if (issue_page_r == '0) begin
            issue_end_r <= 1'b1;
          end
        end
      end
      if ((state_r == ANCHOR_SEARCH && done_take) || issue_skip) begin
        completed_r <= completed_r + 1'b1;
      end
      if (job_push && state_r == ANCHOR_FETCH) begin
        fetch_sent_r <= 1'b1;
      end
    end
  end

  // completions, trusted anchor slots above the best become candidates
  assign o_done_ready = check_ready;
  assign done_take = i_done_valid && o_done_ready;
  assign done_buffer = i_done.ctx[BUFFER_W-1:0];

  mft_crc32c #(
      .BYTES(OOB_CRC_BYTES)
  ) u_oob_crc (
      .i_data(i_done.oob[8*OOB_CRC_BYTES-1:0]),
      .o_crc (done_crc)
  );

  assign done_trusted = (i_done.status == CST_CLEAN || i_done.status == CST_CORRECTED)
      && done_crc == i_done.oob.crc && i_done.oob.kind == KIND_ANCHOR
      && i_done.oob.stream == STREAM_META;
  assign check_push = state_r == ANCHOR_SEARCH && done_take && done_trusted
      && (!best_valid_r || i_done.oob.lba > best_number_r);
  assign free_done = state_r == ANCHOR_SEARCH && done_take && !check_push;
  assign candidate_in = '{buffer: done_buffer, number: i_done.oob.lba, ppa: i_done.ppa};

  mft_fifo #(
      .WIDTH($bits(candidate_t)),
      .DEPTH(CHECK_DEPTH)
  ) u_check_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(check_push),
      .o_ready(check_ready),
      .i_data (candidate_in),
      .o_valid(check_valid),
      .i_ready(check_pop),
      .o_data (check_head),
      .o_count(check_count),
      .o_empty(check_empty),
      .o_full (unused_check_full)
  );

  // one page check at a time: 32 beats into the RAM, then streamed in order through the CRC
  assign check_pop = check_valid && !checking_r;
  assign check_start = check_pop && (!best_valid_r || check_head.number > best_number_r);
  assign free_check = check_pop && !check_start;
  assign check_read_valid = checking_r && beat_sent_r != (BEAT_W + 1)'(PAGE_BEATS);
  assign check_end = checking_r && stream_r == (BEAT_W + 1)'(PAGE_BEATS) && !stream_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r <= 1'b0;
      beat_sent_r <= '0;
      beat_arrived_r <= '0;
      stream_r <= '0;
      stream_valid_r <= 1'b0;
    end else begin
      stream_valid_r <= 1'b0;
      if (check_start) begin
        checking_r <= 1'b1;
        beat_sent_r <= '0;
        beat_arrived_r <= '0;
        stream_r <= '0;
      end else if (check_end) begin
        checking_r <= 1'b0;
      end else begin
        if (check_read_valid && i_mem_rd_req_ready && !(state_r == ANCHOR_HEADER)) begin
          beat_sent_r <= beat_sent_r + 1'b1;
        end
        if (checking_r && i_mem_rd_rsp_valid) begin
          beat_arrived_r <= beat_arrived_r + 1'b1;
        end
        if (beat_arrived_r == (BEAT_W + 1)'(PAGE_BEATS) && stream_r != (BEAT_W + 1)'(PAGE_BEATS)) begin
          stream_r <= stream_r + 1'b1;
          stream_valid_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_start) begin
      current_r <= check_head;
    end
    stream_beat_r <= stream_r[BEAT_W-1:0];
  end

  mft_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(PAGE_BEATS)
  ) u_page_ram (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en  (beat_arrived_r == (BEAT_W + 1)'(PAGE_BEATS) && stream_r != (BEAT_W + 1)'(PAGE_BEATS)),
      .i_rd_addr(stream_r[BEAT_W-1:0]),
      .o_rd_data(ram_rd_data),
      .i_wr_en(checking_r && i_mem_rd_rsp_valid),
      .i_wr_addr(i_mem_rd_rsp.tag[BEAT_W-1:0]),
      .i_wr_data(i_mem_rd_rsp.data)
  );

  // the CRC after a beat is the CRC of the beat with the CRC before it over its low 32 bits
  mft_crc32c #(
      .BYTES(AXI_DATA_W / 8)
  ) u_page_crc (
      .i_data(ram_rd_data ^ {{(AXI_DATA_W - 32) {1'b0}}, crc_r}),
      .o_crc (crc_next)
  );

  always_ff @(posedge i_clk) begin
    if (check_start) begin
      crc_r <= '0;
      page_good_r <= 1'b1;
    end else if (stream_valid_r) begin
      if (stream_beat_r != BEAT_W'(PAGE_BEATS - 1)) begin
        crc_r <= crc_next;
      end
      if (stream_beat_r == '0 && (ram_rd_data[63:0] != ANCHOR_MAGIC
          || ram_rd_data[95:64] != current_r.number)) begin
        page_good_r <= 1'b0;
      end
      if (stream_beat_r == BEAT_W'(PAGE_BEATS - 1) && ram_rd_data[31:0] != crc_r) begin
        page_good_r <= 1'b0;
      end
    end
    if (checking_r && i_mem_rd_rsp_valid && i_mem_rd_rsp.resp != AXI_RESP_OKAY) begin
      page_good_r <= 1'b0;
    end
  end

  // best record, and buffers freed after their check or at once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_valid_r  <= 1'b0;
      best_number_r <= '0;
      buffer_busy_r <= '0;
    end else if (i_start) begin
      best_valid_r  <= 1'b0;
      best_number_r <= '0;
      buffer_busy_r <= '0;
    end else begin
      if (check_end && page_good_r) begin
        best_valid_r  <= 1'b1;
        best_number_r <= current_r.number;
      end
      for (int i = 0; i < BUFFERS; i++) begin
        if (issue_go && free_buffer == BUFFER_W'(i)) begin
          buffer_busy_r[i] <= 1'b1;
        end else if ((free_done && done_buffer == BUFFER_W'(i))
            || (free_check && check_head.buffer == BUFFER_W'(i))
            || (check_end && current_r.buffer == BUFFER_W'(i))) begin
          buffer_busy_r[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_end && page_good_r) begin
      best_ppa_r <= current_r.ppa;
    end
  end

  // reads: the remap beat, the beats of the page under check, then beat 0 of the best record
  always_comb begin
    o_mem_rd_req_valid = 1'b0;
    o_mem_rd_req = '{addr: remap_addr_r, tag: '0};
    if (state_r == ANCHOR_REMAP) begin
      o_mem_rd_req_valid = !remap_sent_r;
    end else if (state_r == ANCHOR_HEADER) begin
      o_mem_rd_req_valid = !header_sent_r;
      o_mem_rd_req.addr  = buffer_base_r;
    end else if (check_read_valid) begin
      o_mem_rd_req_valid = 1'b1;
      o_mem_rd_req.addr = buffer_base_r
          + AXI_ADDR_W'({current_r.buffer, 2'b00, beat_sent_r[BEAT_W-1:0], 5'd0});
      o_mem_rd_req.tag = MEM_TAG_W'(beat_sent_r[BEAT_W-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remap_sent_r  <= 1'b0;
      header_sent_r <= 1'b0;
    end else if (i_start) begin
      remap_sent_r  <= 1'b0;
      header_sent_r <= 1'b0;
    end else begin
      if (state_r == ANCHOR_REMAP && o_mem_rd_req_valid && i_mem_rd_req_ready) begin
        remap_sent_r <= 1'b1;
      end
      if (state_r == ANCHOR_HEADER && o_mem_rd_req_valid && i_mem_rd_req_ready) begin
        header_sent_r <= 1'b1;
      end
    end
  end

  // result words of the best record
  always_ff @(posedge i_clk) begin
    if (state_r == ANCHOR_HEADER && i_mem_rd_rsp_valid) begin
      o_number <= i_mem_rd_rsp.data[95:64];
      o_generation <= i_mem_rd_rsp.data[159:128];
      o_generations <= i_mem_rd_rsp.data[166:160];
      o_chain_length <= i_mem_rd_rsp.data[183:176];
      o_oldest_j <= i_mem_rd_rsp.data[223:192];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r <= 1'b0;
    end else if (i_start) begin
      error_r <= 1'b0;
    end else begin
      if (state_r == ANCHOR_SEARCH && issue_end_r && completed_r == issued_r && !checking_r && check_empty && !check_push && !best_valid_r) begin
        error_r <= 1'b1;
      end
      if (state_r == ANCHOR_FETCH && i_done_valid
          && !(i_done.status == CST_CLEAN || i_done.status == CST_CORRECTED)) begin
        error_r <= 1'b1;
      end
      if (state_r == ANCHOR_HEADER && i_mem_rd_rsp_valid
          && (i_mem_rd_rsp.resp != AXI_RESP_OKAY || i_mem_rd_rsp.data[95:64] != best_number_r)) begin
        error_r <= 1'b1;
      end
    end
  end

  assign o_busy = state_r != ANCHOR_IDLE;
  assign o_error = error_r;

  assign unused_bits = ^{
    i_done.bucket,
    i_done.plane_mask,
    i_done.ctx[SCHED_CTX_W-1:BUFFER_W],
    i_done.oob.reserved,
    i_mem_rd_rsp.tag[MEM_TAG_W-1:BEAT_W],
    job_count,
    job_fifo_empty,
    check_count,
    ram_rd_data[255:96],
    buffer_page_r[31:AXI_ADDR_W-12],
    i_cfg
  };

  // checks
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_rd_req_valid && !i_mem_rd_req_ready |=> o_mem_rd_req_valid && $stable(
      o_mem_rd_req
  ));
  a_check_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_push |-> check_ready);
  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid && state_r == ANCHOR_SEARCH |-> buffer_busy_r[done_buffer]);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ANCHOR_IDLE);

endmodule
