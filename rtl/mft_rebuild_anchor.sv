module mft_rebuild_anchor
  import mft_pkg::*;
  import mft_journal_ckpt_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // search for the newest anchor record
    input  logic          i_start,
    output logic          o_done,
    output logic          o_found,
    output logic   [31:0] o_number,
    output logic          o_block,
    output jpage_t        o_oldest,
    output seq_t          o_seq_high,

    // the record's lists as load entries, state first, as often as asked
    input  logic         i_emit,
    input  jpage_t       i_emit_page,
    output logic         o_load_valid,
    input  logic         i_load_ready,
    output anchor_load_t o_load,
    output logic         o_emit_busy,

    // anchor reads on SC_REBUILD
    output logic        o_job_valid,
    input  logic        i_job_ready,
    output sched_job_t  o_job,
    input  logic        i_done_valid,
    input  sched_done_t i_done,

    // remap and anchor page reads on the rebuild ports
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp
);

  localparam int unsigned RECORD_BEATS = ANCHOR_BEATS;
  localparam int unsigned BEAT_W = $clog2(RECORD_BEATS);
  localparam int unsigned ROUND_BEATS = 32;
  localparam int unsigned ROUND_W = $clog2(ROUND_BEATS);
  localparam int unsigned WORDLINE_W = PAGE_W;
  localparam int unsigned PLACE_W = $clog2(ANCHOR_PLACES);
  localparam int unsigned ENTRY_BITS = 16;
  localparam int unsigned LOAD_DEPTH = 4;
  localparam logic [MEM_TAG_W-1:0] REMAP_TAG = 8'hC0;
  localparam logic [1:0] CTX_ANCHOR = 2'b10;

  typedef enum logic [2:0] {
    AR_IDLE,
    AR_BLOCKS,
    AR_SCAN,
    AR_FETCH,
    AR_BEATS,
    AR_CHECK,
    AR_DONE
  } search_state_e;

  search_state_e state_r;
  logic [BLOCK_W-1:0] block_r[2];
  logic [AXI_ADDR_W-1:0] remap_addr_r;
  logic [AXI_ADDR_W-1:0] page_addr_r;
  handle_t page_handle_r;

  always_ff @(posedge i_clk) begin
    remap_addr_r <= i_cfg.region_base + {i_cfg.remap_page[AXI_ADDR_W-13:0], 12'h000};
    page_addr_r   <= i_cfg.region_base + {i_cfg.journal_page[AXI_ADDR_W-13:0] + 28'(ANCHOR_PAGE), 12'h000};
    page_handle_r <= i_cfg.region_handle_base + i_cfg.journal_page + ANCHOR_PAGE;
  end

  // best candidate of the OOB scan, below the number of the last record that failed its check
  logic [31:0] limit_r;
  logic best_valid_r;
  logic [31:0] best_number_r;
  logic best_block_r;
  logic [PAGE_W-1:0] best_page_r;

  // A torn record program can leave a later page of its wordline readable while the record page is
  // not, so slot 0 of every page is read and a trusted pad counts for the sequence floor.
  logic scan_block_r;
  logic [PAGE_W-1:0] scan_page_r;
  logic [WORDLINE_W:0] scan_sent_r;
  logic [WORDLINE_W:0] scan_back_r;
  logic scan_all_r;
  logic scan_go;
  logic scan_last;

  assign scan_last = 12'(scan_page_r) + 12'd1 >= 12'(i_cfg.pages);

  // fetch of the best record into the anchor staging page
  logic fetch_sent_r;
  logic fetch_back;
  logic fetch_failed;
  logic [BEAT_W:0] beats_sent_r;
  logic [BEAT_W:0] beats_back_r;
  logic beats_error_r;
  logic blocks_sent_r;
  logic check_done;
  logic check_ok;
  logic blocks_back;
  logic blocks_good;

  // completions: the OOB is registered before its CRC is checked
  logic done_r;
  logic done_oob_r;
  sched_done_t done_data_r;
  logic [31:0] oob_crc;
  logic oob_clean;
  logic oob_trusted;
  logic pad_trusted;
  logic oob_better;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= i_done_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_done_valid) begin
      done_data_r <= i_done;
      done_oob_r  <= i_done.ctx[WORDLINE_W+1];
    end
  end

  mft_crc32c #(
      .BYTES(OOB_CRC_BYTES)
  ) u_oob_crc (
      .i_data(done_data_r.oob[8*OOB_CRC_BYTES-1:0]),
      .o_crc (oob_crc)
  );

  assign oob_clean = (done_data_r.status == CST_CLEAN || done_data_r.status == CST_CORRECTED) &&
      oob_crc == done_data_r.oob.crc && done_data_r.oob.stream == STREAM_META;
  assign oob_trusted = oob_clean && done_data_r.oob.kind == KIND_ANCHOR;
  assign pad_trusted = oob_clean && done_data_r.oob.kind == KIND_PAD;
  assign oob_better = oob_trusted && done_data_r.oob.lba < limit_r &&
      (!best_valid_r || done_data_r.oob.lba > best_number_r);
  assign fetch_back = done_r && !done_oob_r;
  assign fetch_failed = done_data_r.status != CST_CLEAN && done_data_r.status != CST_CORRECTED;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= AR_IDLE;
      limit_r <= '1;
      best_valid_r <= 1'b0;
      scan_block_r <= 1'b0;
      scan_page_r <= '0;
      scan_sent_r <= '0;
      scan_back_r <= '0;
      fetch_sent_r <= 1'b0;
      blocks_sent_r <= 1'b0;
      scan_all_r <= 1'b0;
    end else begin
      case (state_r)
        AR_IDLE: begin
          if (i_start) begin
            state_r <= AR_BLOCKS;
            limit_r <= '1;
            blocks_sent_r <= 1'b0;
          end
        end
        AR_BLOCKS: begin
          if (o_mem_rd_req_valid && i_mem_rd_req_ready) begin
            blocks_sent_r <= 1'b1;
          end
          if (blocks_back) begin
            state_r <= blocks_good ? AR_SCAN : AR_DONE;
            best_valid_r <= 1'b0;
            scan_block_r <= 1'b0;
            scan_page_r <= '0;
            scan_sent_r <= '0;
            scan_back_r <= '0;
            scan_all_r <= 1'b0;
          end
        end
        AR_SCAN: begin
          if (scan_go) begin
            scan_sent_r <= scan_sent_r + 1'b1;
            if (scan_last) begin
              scan_page_r  <= '0;
              scan_block_r <= 1'b1;
              scan_all_r   <= scan_block_r;
            end else begin
              scan_page_r <= scan_page_r + 1'b1;
            end
          end
          if (done_r && done_oob_r) begin
            scan_back_r <= scan_back_r + 1'b1;
          end
          if (scan_all_r && scan_back_r == scan_sent_r && !done_r) begin
            state_r <= best_valid_r ? AR_FETCH : AR_DONE;
            fetch_sent_r <= 1'b0;
          end
        end
        AR_FETCH: begin
          if (o_job_valid && i_job_ready) begin
            fetch_sent_r <= 1'b1;
          end
          if (fetch_back) begin
            state_r <= AR_BEATS;
          end
        end
        AR_BEATS: begin
          if (beats_back_r == (BEAT_W + 1)'(RECORD_BEATS)) begin
            state_r <= AR_CHECK;
          end
        end
        AR_CHECK: begin
          if (check_done) begin
            if (check_ok) begin
              state_r <= AR_DONE;
            end else begin
              // a torn or failed record gives way to the next lower number
              state_r <= AR_SCAN;
              limit_r <= best_number_r;
              best_valid_r <= 1'b0;
              scan_block_r <= 1'b0;
              scan_page_r <= '0;
              scan_sent_r <= '0;
              scan_back_r <= '0;
              scan_all_r <= 1'b0;
            end
          end
        end
        default: begin
          if (i_start) begin
            state_r <= AR_BLOCKS;
            limit_r <= '1;
            blocks_sent_r <= 1'b0;
          end
        end
      endcase

      if (state_r == AR_SCAN && done_r && done_oob_r && oob_better) begin
        best_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == AR_SCAN && done_r && done_oob_r && oob_better) begin
      best_number_r <= done_data_r.oob.lba;
      best_block_r  <= done_data_r.ctx[WORDLINE_W];
      best_page_r   <= done_data_r.ppa.page;
    end
  end

  // highest number of a trusted anchor or pad slot
  seq_t seq_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_high_r <= '0;
    end else if (state_r == AR_IDLE && i_start) begin
      seq_high_r <= '0;
    end else if (state_r == AR_SCAN && done_r && done_oob_r && (oob_trusted || pad_trusted) &&
                 done_data_r.oob.seq > seq_high_r) begin
      seq_high_r <= done_data_r.oob.seq;
    end
  end

  assign o_seq_high = seq_high_r;

  // jobs: the scan's READ_OOB, then one READ of the chosen record
  ppa_t scan_ppa;
  ppa_t fetch_ppa;

  assign scan_ppa = '{
          channel: '0,
          die: '0,
          plane: PLANE_W'(scan_block_r),
          block: block_r[scan_block_r],
          page: scan_page_r,
          slot: '0
      };
  assign fetch_ppa = '{
          channel: '0,
          die: '0,
          plane: PLANE_W'(best_block_r),
          block: block_r[best_block_r],
          page: best_page_r,
          slot: '0
      };
  assign scan_go = state_r == AR_SCAN && !scan_all_r && i_job_ready;
  assign o_job_valid = (state_r == AR_SCAN && !scan_all_r) ||
      (state_r == AR_FETCH && !fetch_sent_r);
  assign o_job = state_r == AR_SCAN ?
      '{
          cls: CLS_META,
          op: NOP_READ_OOB,
          ppa: scan_ppa,
          handle: '0,
          group: '0,
          ctx: {
          CTX_ANCHOR
          ,
          {(SCHED_CTX_W - WORDLINE_W - 4) {1'b0}}
          ,
          1'b1
          ,
          scan_block_r
          ,
          scan_page_r
          }
      } :
      '{
          cls: CLS_META,
          op: NOP_READ,
          ppa: fetch_ppa,
          handle: page_handle_r,
          group: '0,
          ctx: {
          CTX_ANCHOR
          ,
          {(SCHED_CTX_W - WORDLINE_W - 4) {1'b0}}
          ,
          1'b0
          ,
          best_block_r
          ,
          best_page_r
          }
      };

  // memory reads: the remap beat of superblock 0, then the 32 beats of the fetched record
  logic [ENTRY_BITS-1:0] entry_a;
  logic [ENTRY_BITS-1:0] entry_b;
  logic beat_back;

  assign entry_a = i_mem_rd_rsp.data[ENTRY_BITS-1:0];
  assign entry_b = i_mem_rd_rsp.data[2*ENTRY_BITS-1:ENTRY_BITS];
  assign blocks_back = state_r == AR_BLOCKS && i_mem_rd_rsp_valid;
  assign blocks_good = i_mem_rd_rsp.resp == AXI_RESP_OKAY &&
      entry_a[ENTRY_BITS-1:BLOCK_W] == '0 && entry_b[ENTRY_BITS-1:BLOCK_W] == '0;
  assign beat_back = state_r == AR_BEATS && i_mem_rd_rsp_valid;

  always_ff @(posedge i_clk) begin
    if (blocks_back) begin
      block_r[0] <= entry_a[BLOCK_W-1:0];
      block_r[1] <= entry_b[BLOCK_W-1:0];
    end
  end

  // The tag holds only the beat within a round of 32, so a round is sent only once the one before
  // it has every response.
  logic round_open;

  assign round_open = beats_sent_r[BEAT_W:ROUND_W] == beats_back_r[BEAT_W:ROUND_W] ||
      beats_sent_r[ROUND_W-1:0] != '0;
  assign o_mem_rd_req_valid = (state_r == AR_BLOCKS && !blocks_sent_r) ||
      (state_r == AR_BEATS && beats_sent_r != (BEAT_W + 1)'(RECORD_BEATS) && round_open);
  assign o_mem_rd_req = state_r == AR_BLOCKS ?
      '{addr: remap_addr_r, tag: REMAP_TAG} :
      '{
          addr: page_addr_r + AXI_ADDR_W'({beats_sent_r[BEAT_W-1:0], 5'h00}),
          tag: {3'b100, beats_sent_r[ROUND_W-1:0]}
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_sent_r  <= '0;
      beats_back_r  <= '0;
      beats_error_r <= 1'b0;
    end else if (state_r == AR_FETCH) begin
      beats_sent_r  <= '0;
      beats_back_r  <= '0;
      beats_error_r <= fetch_back && fetch_failed;
    end else if (state_r == AR_BEATS) begin
      if (o_mem_rd_req_valid && i_mem_rd_req_ready) begin
        beats_sent_r <= beats_sent_r + 1'b1;
      end
      if (beat_back) begin
        beats_back_r <= beats_back_r + 1'b1;
        if (i_mem_rd_rsp.resp != AXI_RESP_OKAY) begin
          beats_error_r <= 1'b1;
        end
      end
    end
  end

  // the record's beats, by the position in their tag since reads return in any order
  logic buf_rd_en;
  logic [BEAT_W-1:0] buf_rd_addr;
  logic [AXI_DATA_W-1:0] buf_rd_data;

  mft_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(RECORD_BEATS)
  ) u_beats (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (buf_rd_en),
      .i_rd_addr(buf_rd_addr),
      .o_rd_data(buf_rd_data),
      .i_wr_en  (beat_back),
      .i_wr_addr({beats_back_r[BEAT_W-1:ROUND_W], i_mem_rd_rsp.tag[ROUND_W-1:0]}),
      .i_wr_data(i_mem_rd_rsp.data)
  );

  // check: beats in order through the CRC, header words kept
  logic [BEAT_W:0] check_rd_r;
  logic check_valid_r;
  logic [BEAT_W-1:0] check_beat_r;
  logic [31:0] crc_r;
  logic [31:0] crc_next;
  logic magic_ok_r;
  logic [31:0] number_r;
  logic [31:0] generation_r;
  logic [6:0] gen_count_r;
  logic [7:0] chain_len_r;
  logic [ANCHOR_REPLACED_W-1:0] list_len_r;
  jpage_t oldest_r;
  logic [31:0] crc_word_r;
  logic check_rd;

  assign check_rd = state_r == AR_CHECK && check_rd_r != (BEAT_W + 1)'(RECORD_BEATS);
  assign check_done = state_r == AR_CHECK && check_rd_r == (BEAT_W + 1)'(RECORD_BEATS) &&
      !check_valid_r;
  assign check_ok = !beats_error_r && magic_ok_r && number_r == best_number_r &&
      crc_word_r == ~crc_r && gen_count_r != '0 && gen_count_r <= 7'(ANCHOR_PLACES) &&
      chain_len_r <= 8'(ANCHOR_PLACES) && list_len_r <= ANCHOR_REPLACED_W'(ANCHOR_REPLACED);

  mft_journal_anchor_crc u_crc (
      .i_crc (crc_r),
      .i_data(buf_rd_data),
      .o_crc (crc_next)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_rd_r <= '0;
      check_valid_r <= 1'b0;
      crc_r <= '1;
    end else begin
      if (state_r != AR_CHECK) begin
        check_rd_r <= '0;
        crc_r <= '1;
      end else if (check_rd) begin
        check_rd_r <= check_rd_r + 1'b1;
      end
      check_valid_r <= check_rd;
      if (check_valid_r && check_beat_r < BEAT_W'(ANCHOR_CRC_BEAT)) begin
        crc_r <= crc_next;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_rd) begin
      check_beat_r <= check_rd_r[BEAT_W-1:0];
    end
    if (check_valid_r && check_beat_r == '0) begin
      magic_ok_r <= buf_rd_data[63:0] == ANCHOR_MAGIC;
      number_r <= buf_rd_data[95:64];
      generation_r <= buf_rd_data[159:128];
      gen_count_r <= buf_rd_data[166:160];
      chain_len_r <= buf_rd_data[183:176];
      oldest_r <= buf_rd_data[223:192];
      list_len_r <= buf_rd_data[192+32+:ANCHOR_REPLACED_W];
    end
    if (check_valid_r && check_beat_r == BEAT_W'(ANCHOR_CRC_BEAT)) begin
      crc_word_r <= buf_rd_data[31:0];
    end
  end

  assign o_done   = state_r == AR_DONE;
  assign o_found  = best_valid_r;
  assign o_number = number_r;
  assign o_block  = best_block_r;
  assign o_oldest = oldest_r;

  // load entries: the state, then each generation, then each chain place, one a cycle
  typedef enum logic [2:0] {
    EM_IDLE,
    EM_STATE,
    EM_GEN,
    EM_CHAIN,
    EM_LIST
  } emit_state_e;

  emit_state_e emit_r;
  jpage_t emit_page_r;
  logic [ANCHOR_REPLACED_W-1:0] emit_k_r;
  logic [ANCHOR_REPLACED_W-1:0] emit_end;
  logic emit_rd;
  logic emit_valid_r;
  logic emit_chain_r;
  logic [3:0] emit_lane_r;
  logic emit_list_r;
  logic load_push;
  logic load_room;
  logic [$clog2(LOAD_DEPTH+1)-1:0] load_count;
  anchor_load_t load_in;

  always_comb begin
    case (emit_r)
      EM_GEN:   emit_end = ANCHOR_REPLACED_W'(gen_count_r);
      EM_CHAIN: emit_end = ANCHOR_REPLACED_W'(chain_len_r);
      EM_LIST:  emit_end = list_len_r;
      default:  emit_end = '0;
    endcase
  end

  assign emit_rd = (emit_r == EM_GEN || emit_r == EM_CHAIN || emit_r == EM_LIST) &&
      emit_k_r != emit_end &&
      32'(load_count) + 32'(emit_valid_r) + 32'(emit_r == EM_STATE) < LOAD_DEPTH - 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_r <= EM_IDLE;
      emit_k_r <= '0;
      emit_valid_r <= 1'b0;
    end else begin
      emit_valid_r <= emit_rd;
      case (emit_r)
        EM_IDLE: begin
          if (i_emit && state_r == AR_DONE && best_valid_r) begin
            emit_r <= EM_STATE;
          end
        end
        EM_STATE: begin
          if (load_room) begin
            emit_r   <= EM_GEN;
            emit_k_r <= '0;
          end
        end
        EM_GEN, EM_CHAIN: begin
          if (emit_rd) begin
            emit_k_r <= emit_k_r + 1'b1;
          end else if (emit_k_r == emit_end) begin
            emit_r   <= emit_r == EM_GEN ? EM_CHAIN : EM_LIST;
            emit_k_r <= '0;
          end
        end
        default: begin
          if (emit_rd) begin
            emit_k_r <= emit_k_r + 1'b1;
          end else if (emit_k_r == emit_end && !emit_valid_r) begin
            emit_r <= EM_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_emit && emit_r == EM_IDLE) begin
      emit_page_r <= i_emit_page;
    end
    if (emit_rd) begin
      emit_chain_r <= emit_r == EM_CHAIN;
      emit_list_r  <= emit_r == EM_LIST;
      case (emit_r)
        EM_CHAIN: emit_lane_r <= emit_k_r[3:0];
        EM_LIST:  emit_lane_r <= {1'b0, emit_k_r[2:0]};
        default:  emit_lane_r <= {2'b00, emit_k_r[1:0]};
      endcase
    end
  end

  assign buf_rd_en = check_rd || emit_rd;
  always_comb begin
    if (check_rd) begin
      buf_rd_addr = check_rd_r[BEAT_W-1:0];
    end else if (emit_r == EM_LIST) begin
      buf_rd_addr = BEAT_W'(ANCHOR_LIST_BEAT) + BEAT_W'(emit_k_r[ANCHOR_REPLACED_W-1:3]);
    end else if (emit_r == EM_CHAIN) begin
      buf_rd_addr = BEAT_W'(17) + BEAT_W'(emit_k_r[PLACE_W-1:4]);
    end else begin
      buf_rd_addr = BEAT_W'(1) + BEAT_W'(emit_k_r[PLACE_W-1:2]);
    end
  end

  always_comb begin
    load_in = '0;
    if (emit_r == EM_STATE && !emit_valid_r) begin
      load_in.kind   = LOAD_STATE;
      load_in.page   = emit_page_r;
      load_in.number = number_r;
      load_in.block  = best_block_r;
    end else if (emit_list_r) begin
      load_in.kind   = LOAD_REPLACED;
      load_in.number = buf_rd_data[32*emit_lane_r[2:0]+:32];
    end else if (emit_chain_r) begin
      load_in.kind = LOAD_CHAIN;
      load_in.sb   = buf_rd_data[ENTRY_BITS*emit_lane_r+:SB_W];
    end else begin
      load_in.kind = LOAD_GENERATION;
      load_in.generation = buf_rd_data[64*emit_lane_r[1:0]+32+:32];
      load_in.page = buf_rd_data[64*emit_lane_r[1:0]+:32];
    end
  end

  assign load_push = emit_valid_r || (emit_r == EM_STATE && load_room);

  mft_fifo #(
      .WIDTH($bits(anchor_load_t)),
      .DEPTH(LOAD_DEPTH)
  ) u_load (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(load_push),
      .o_ready(load_room),
      .i_data (load_in),
      .o_valid(o_load_valid),
      .i_ready(i_load_ready),
      .o_data (o_load),
      .o_count(load_count),
      .o_empty(),
      .o_full ()
  );

  assign o_emit_busy = emit_r != EM_IDLE || o_load_valid;

  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_done, i_mem_rd_rsp, generation_r, done_data_r};

  // checks
  a_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      o_job
  ));
  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_rd_req_valid && !i_mem_rd_req_ready |=> o_mem_rd_req_valid && $stable(
      o_mem_rd_req
  ));
  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> state_r == AR_SCAN || state_r == AR_FETCH);
  a_load_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_push |-> load_room);

endmodule
