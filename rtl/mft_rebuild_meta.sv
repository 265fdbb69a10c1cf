module mft_rebuild_meta
  import mft_pkg::*;
  import mft_journal_ckpt_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // generations and chain of the newest anchor record
    input  logic         i_load_valid,
    output logic         o_load_ready,
    input  anchor_load_t i_load,

    // chain read and page index
    input  logic   i_start,
    input  jpage_t i_oldest,
    output logic   o_done,
    output logic   o_error,
    output logic   o_lost,
    output jpage_t o_end_page,
    output seq_t   o_seq_high,

    // highest indexed journal page of each chain place
    input  logic   [5:0] i_top_place,
    output logic         o_top_valid,
    output jpage_t       o_top_page,

    // trusted checkpoint slots, in completion order
    output logic        o_ckpt_valid,
    input  logic        i_ckpt_ready,
    output ppa_t        o_ckpt_ppa,
    output lba_t        o_ckpt_tag,
    output meta_order_t o_ckpt_order,

    // page reads on SC_REBUILD
    output logic        o_job_valid,
    input  logic        i_job_ready,
    output sched_job_t  o_job,
    input  logic        i_done_valid,
    input  sched_done_t i_done,

    // remap, header and index reads on the rebuild ports
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,

    // index clearing and entries on the rebuild ports
    output logic        o_mem_wr_req_valid,
    input  logic        i_mem_wr_req_ready,
    output mem_wr_req_t o_mem_wr_req,
    input  logic        i_mem_wr_rsp_valid,
    input  mem_wr_rsp_t i_mem_wr_rsp
);

  localparam int unsigned READ_BUFFERS = 32;
  localparam int unsigned BUF_W = $clog2(READ_BUFFERS);
  localparam int unsigned PLACES = 64;
  localparam int unsigned PLACE_W = $clog2(PLACES);
  localparam int unsigned INDEX_BEATS = 8192;
  localparam int unsigned INDEX_BEAT_W = $clog2(INDEX_BEATS);
  localparam int unsigned BUFFER_PAGE = 72;
  localparam int unsigned REMAP_BEATS = 32;
  localparam int unsigned REMAP_BEAT_W = $clog2(REMAP_BEATS);
  localparam int unsigned ENTRY_BITS = 16;
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned OOB_DEPTH = 512;
  localparam int unsigned OOB_W_COUNT = $clog2(OOB_DEPTH + 1);
  localparam int unsigned END_DEPTH = 16;
  localparam int unsigned END_W = $clog2(END_DEPTH);
  localparam int unsigned LANES = AXI_DATA_W / 32;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned WORDLINE_W = 10;
  localparam int unsigned PENDING_W = INDEX_BEAT_W + 2;
  localparam logic [1:0] CTX_META = 2'b11;
  localparam logic [1:0] TAG_META = 2'b01;
  localparam logic [MEM_TAG_W-1:0] WRITE_TAG = 8'h40;
  localparam int unsigned LIST_COUNT_W = $clog2(ANCHOR_LIST_DEPTH + 1);

  typedef enum logic [2:0] {
    MS_IDLE,
    MS_PATCH,
    MS_REMAP,
    MS_VISIT,
    MS_DRAIN,
    MS_END,
    MS_DONE
  } meta_state_e;

  typedef struct packed {
    ppa_t                  ppa;
    logic [PLACE_W-1:0]    place;
    logic [WORDLINE_W-1:0] wordline;
  } visit_job_t;

  typedef struct packed {
    logic [BUF_W-1:0] buffer;
    logic [15:0]      page;
    ppa_t             ppa;
  } index_write_t;

  typedef struct packed {
    logic [PLACE_W-1:0] place;
    ppa_t               ppa;
  } fetch_t;

  typedef struct packed {
    ppa_t        ppa;
    lba_t        tag;
    meta_order_t order;
  } ckpt_slot_t;

  meta_state_e state_r;

  // region addresses
  logic [AXI_ADDR_W-1:0] index_base_r;
  logic [AXI_ADDR_W-1:0] buffer_base_r;
  logic [AXI_ADDR_W-1:0] remap_base_r;
  handle_t buffer_handle_r;

  always_ff @(posedge i_clk) begin
    index_base_r <= i_cfg.region_base + {i_cfg.rebuild_page[AXI_ADDR_W-13:0], 12'h000};
    buffer_base_r <= i_cfg.region_base +
        {i_cfg.rebuild_page[AXI_ADDR_W-13:0] + 28'(BUFFER_PAGE), 12'h000};
    remap_base_r <= i_cfg.region_base + {i_cfg.remap_page[AXI_ADDR_W-13:0], 12'h000};
    buffer_handle_r <= i_cfg.region_handle_base + i_cfg.rebuild_page + BUFFER_PAGE;
  end

  // lists of the anchor record
  logic [JGEN_W-1:0] gen_number_r[PLACES];
  jpage_t gen_first_r[PLACES];
  logic [PLACES-1:0] gen_valid_r;
  logic [PLACE_W:0] gen_count_r;
  sb_t chain_r[PLACES];
  logic [PLACE_W:0] chain_len_r;
  logic load_take;

  // replaced-plane entries wait here for the start; a state entry drops those of an older load
  logic list_room;

  assign o_load_ready = state_r == MS_IDLE && list_room;
  assign load_take = i_load_valid && o_load_ready;
  logic list_valid;
  logic list_pop;
  anchor_replaced_t list_head;
  logic [LIST_COUNT_W-1:0] list_count;
  logic [LIST_COUNT_W-1:0] stale_r;

  mft_fifo_ram #(
      .WIDTH($bits(anchor_replaced_t)),
      .DEPTH(ANCHOR_LIST_DEPTH)
  ) u_list (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(load_take && i_load.kind == LOAD_REPLACED),
      .o_ready(list_room),
      .i_data (anchor_replaced_t'(i_load.number)),
      .o_valid(list_valid),
      .i_ready(list_pop),
      .o_data (list_head),
      .o_count(list_count),
      .o_empty(),
      .o_full ()
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '0;
    end else if (load_take && i_load.kind == LOAD_STATE) begin
      stale_r <= list_count - LIST_COUNT_W'(list_pop);
    end else if (list_pop && stale_r != '0) begin
      stale_r <= stale_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_valid_r <= '0;
      gen_count_r <= '0;
      chain_len_r <= '0;
    end else if (load_take) begin
      case (i_load.kind)
        LOAD_GENERATION: begin
          if (gen_count_r != (PLACE_W + 1)'(PLACES)) begin
            gen_valid_r[gen_count_r[PLACE_W-1:0]] <= 1'b1;
            gen_count_r <= gen_count_r + 1'b1;
          end
        end
        LOAD_CHAIN: begin
          if (chain_len_r != (PLACE_W + 1)'(PLACES)) begin
            chain_len_r <= chain_len_r + 1'b1;
          end
        end
        LOAD_REPLACED: begin
        end
        default: begin
          gen_valid_r <= '0;
          gen_count_r <= '0;
          chain_len_r <= '0;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_take && i_load.kind == LOAD_GENERATION && !gen_count_r[PLACE_W]) begin
      gen_number_r[gen_count_r[PLACE_W-1:0]] <= i_load.generation;
      gen_first_r[gen_count_r[PLACE_W-1:0]]  <= i_load.page;
    end
    if (load_take && i_load.kind == LOAD_CHAIN && !chain_len_r[PLACE_W]) begin
      chain_r[chain_len_r[PLACE_W-1:0]] <= i_load.sb;
    end
  end

  // each entry picks the superblock of its chain place in a register stage before its write
  logic patch_valid_r;
  sb_t patch_sb_r;
  logic [8:0] patch_plane_r;
  logic [ENTRY_BITS-1:0] patch_block_r;
  logic patch_take;
  logic patch_good;

  assign patch_good = list_head.valid && {1'b0, list_head.place} < chain_len_r;
  assign patch_take = state_r == MS_PATCH && list_valid && (!patch_valid_r || i_mem_wr_req_ready);
  assign list_pop   = patch_take || state_r == MS_IDLE && list_valid && stale_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      patch_valid_r <= 1'b0;
    end else if (patch_take) begin
      patch_valid_r <= patch_good;
    end else if (i_mem_wr_req_ready) begin
      patch_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (patch_take) begin
      patch_sb_r <= chain_r[list_head.place];
      patch_plane_r <= list_head.plane;
      patch_block_r <= list_head.block;
    end
  end

  // phase counters
  jpage_t oldest_r;
  logic error_r;
  logic [INDEX_BEAT_W:0] clear_sent_r;
  logic clear_on;
  logic clear_done_r;
  logic [PENDING_W-1:0] wr_pending_r;
  logic [PLACE_W:0] place_r;
  logic [REMAP_BEAT_W:0] remap_sent_r;
  logic [REMAP_BEAT_W:0] remap_back_r;
  logic visit_all_r;
  logic [READ_BUFFERS-1:0] free_r;
  logic [OOB_W_COUNT-1:0] claims_r;
  logic [$clog2(SCHED_DESCRIPTORS+1)-1:0] jobs_out_r;
  logic [INDEX_BEAT_W:0] end_sent_r;
  logic [INDEX_BEAT_W:0] end_back_r;
  logic [INDEX_BEAT_W:0] end_done_r;
  logic end_found_r;
  logic drained;
  logic clear_go;
  logic remap_go;
  logic remap_back;
  logic visit_go;
  logic visit_last;
  logic visit_busy;
  logic job_fifo_valid;
  logic job_out_valid_r;

  // The index is cleared while the chain is visited. It starts once the replaced-plane entries are
  // answered, and no index entry is written before every clear write is answered, because the
  // writes share one tag and their responses cannot be told apart.
  assign clear_on = (state_r == MS_REMAP || state_r == MS_VISIT || state_r == MS_DRAIN) &&
      clear_sent_r != (INDEX_BEAT_W + 1)'(INDEX_BEATS);
  assign clear_go = clear_on && i_mem_wr_req_ready;
  assign drained = claims_r == '0 && jobs_out_r == '0 && !job_out_valid_r && &free_r &&
      wr_pending_r == '0 && clear_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_done_r <= 1'b0;
    end else if (state_r == MS_IDLE) begin
      clear_done_r <= 1'b0;
    end else if (state_r != MS_PATCH && clear_sent_r == (INDEX_BEAT_W + 1)'(INDEX_BEATS) &&
                 wr_pending_r == '0) begin
      clear_done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= MS_IDLE;
      clear_sent_r <= '0;
      place_r <= '0;
      remap_sent_r <= '0;
      remap_back_r <= '0;
      error_r <= 1'b0;
    end else begin
      case (state_r)
        MS_IDLE: begin
          if (i_start) begin
            state_r <= chain_len_r == '0 ? MS_DRAIN : MS_PATCH;
            clear_sent_r <= '0;
            place_r <= '0;
            remap_sent_r <= '0;
            remap_back_r <= '0;
            error_r <= 1'b0;
          end
        end
        // the FIFO shows an entry at its output only three cycles after the push, while its
        // count rises in the next cycle, so the count decides when the last entry has gone
        MS_PATCH: begin
          if (list_count == '0 && !patch_valid_r && wr_pending_r == '0) begin
            state_r <= MS_REMAP;
          end
        end
        MS_REMAP: begin
          if (remap_go) begin
            remap_sent_r <= remap_sent_r + 1'b1;
          end
          if (remap_back) begin
            remap_back_r <= remap_back_r + 1'b1;
          end
          if (remap_back_r == (REMAP_BEAT_W + 1)'(REMAP_BEATS)) begin
            state_r <= MS_VISIT;
          end
        end
        MS_VISIT: begin
          if (visit_all_r && !visit_busy) begin
            place_r <= place_r + 1'b1;
            remap_sent_r <= '0;
            remap_back_r <= '0;
            state_r <= place_r + 1'b1 == chain_len_r ? MS_DRAIN : MS_REMAP;
          end
        end
        MS_DRAIN: begin
          if (drained) begin
            state_r <= MS_END;
          end
        end
        MS_END: begin
          if (end_found_r && end_back_r == end_sent_r) begin
            state_r <= MS_DONE;
          end
        end
        default: begin
          state_r <= MS_IDLE;
        end
      endcase

      if (clear_go && state_r != MS_IDLE) begin
        clear_sent_r <= clear_sent_r + 1'b1;
      end
      if (remap_back && i_mem_rd_rsp.resp != AXI_RESP_OKAY) begin
        error_r <= 1'b1;
      end
      if (patch_take && !patch_good) begin
        error_r <= 1'b1;
      end
      if (i_mem_wr_rsp_valid && i_mem_wr_rsp.resp != AXI_RESP_OKAY) begin
        error_r <= 1'b1;
      end
      if (state_r == MS_END && i_mem_rd_rsp_valid && i_mem_rd_rsp.resp != AXI_RESP_OKAY) begin
        error_r <= 1'b1;
      end
      if (state_r == MS_END && end_done_r == (INDEX_BEAT_W + 1)'(INDEX_BEATS)) begin
        error_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == MS_IDLE && i_start) begin
      oldest_r <= i_oldest;
    end
  end

  // remap beats of the superblock at the current chain place
  sb_t remap_sb;
  logic remap_rd_en;
  logic [REMAP_BEAT_W-1:0] remap_rd_addr;
  logic [AXI_DATA_W-1:0] remap_rd_data;

  assign remap_sb   = chain_r[place_r[PLACE_W-1:0]];
  assign remap_back = state_r == MS_REMAP && i_mem_rd_rsp_valid && i_mem_rd_rsp.tag[REMAP_BEAT_W];

  mft_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(REMAP_BEATS)
  ) u_remap (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (remap_rd_en),
      .i_rd_addr(remap_rd_addr),
      .o_rd_data(remap_rd_data),
      .i_wr_en  (remap_back),
      .i_wr_addr(i_mem_rd_rsp.tag[REMAP_BEAT_W-1:0]),
      .i_wr_data(i_mem_rd_rsp.data)
  );

  // slot visits: channel fastest, then die, slot, plane, page of the wordline, wordline
  logic [CHANNEL_W-1:0] visit_channel_r;
  logic [DIE_W-1:0] visit_die_r;
  logic [SLOT_W-1:0] visit_slot_r;
  logic [PLANE_W-1:0] visit_plane_r;
  logic [1:0] visit_sub_r;
  logic [PAGE_W-1:0] visit_base_r;
  logic [WORDLINE_W-1:0] visit_wordline_r;
  logic last_channel;
  logic last_die;
  logic last_sub;
  logic [$clog2(JOB_DEPTH+1)-1:0] job_count;
  logic job_room;

  assign last_channel = 5'(visit_channel_r) + 5'd1 == i_cfg.channels;
  assign last_die = 4'(visit_die_r) + 4'd1 == i_cfg.dies;
  assign last_sub = visit_sub_r == 2'(PAGES_PER_WORDLINE - 1);
  assign visit_last = last_channel && last_die && &visit_slot_r && &visit_plane_r && last_sub &&
      12'(visit_base_r) + 12'(PAGES_PER_WORDLINE) >= 12'(i_cfg.pages);

  logic s1_valid_r;
  logic s2_valid_r;
  visit_job_t s1_job_r;
  visit_job_t s2_job_r;
  logic s2_present_r;

  assign visit_busy = s1_valid_r || s2_valid_r;
  assign visit_go = state_r == MS_VISIT && !visit_all_r && claims_r != OOB_W_COUNT'(OOB_DEPTH) &&
      32'(job_count) + 32'(s1_valid_r) + 32'(s2_valid_r) < JOB_DEPTH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      visit_all_r <= 1'b0;
      visit_channel_r <= '0;
      visit_die_r <= '0;
      visit_slot_r <= '0;
      visit_plane_r <= '0;
      visit_sub_r <= '0;
      visit_base_r <= '0;
      visit_wordline_r <= '0;
    end else if (state_r != MS_VISIT) begin
      visit_all_r <= 1'b0;
      visit_channel_r <= '0;
      visit_die_r <= '0;
      visit_slot_r <= '0;
      visit_plane_r <= '0;
      visit_sub_r <= '0;
      visit_base_r <= '0;
      visit_wordline_r <= '0;
    end else if (visit_go) begin
      visit_all_r <= visit_last;
      visit_channel_r <= last_channel ? '0 : visit_channel_r + 1'b1;
      if (last_channel) begin
        visit_die_r <= last_die ? '0 : visit_die_r + 1'b1;
        if (last_die) begin
          visit_slot_r <= visit_slot_r + 1'b1;
          if (&visit_slot_r) begin
            visit_plane_r <= visit_plane_r + 1'b1;
            if (&visit_plane_r) begin
              visit_sub_r <= last_sub ? '0 : visit_sub_r + 1'b1;
              if (last_sub) begin
                visit_base_r <= visit_base_r + PAGE_W'(PAGES_PER_WORDLINE);
                visit_wordline_r <= visit_wordline_r + 1'b1;
              end
            end
          end
        end
      end
    end
  end

  assign remap_rd_en   = visit_go;
  assign remap_rd_addr = {visit_channel_r, visit_die_r[DIE_W-1]};

  // the entry is picked in the cycle after the remap read and decoded in the one after that
  logic [ENTRY_BITS-1:0] s1_entry;

  assign s1_entry = remap_rd_data[ENTRY_BITS*{s1_job_r.ppa.die[1:0], s1_job_r.ppa.plane}+:ENTRY_BITS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= visit_go;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (visit_go) begin
      s1_job_r.ppa <= '{
          channel: visit_channel_r,
          die: visit_die_r,
          plane: visit_plane_r,
          block: '0,
          page: visit_base_r + PAGE_W'(visit_sub_r),
          slot: visit_slot_r
      };
      s1_job_r.place <= place_r[PLACE_W-1:0];
      s1_job_r.wordline <= visit_wordline_r;
    end
    if (s1_valid_r) begin
      s2_job_r <= s1_job_r;
      s2_job_r.ppa.block <= s1_entry[BLOCK_W-1:0];
      s2_present_r <= remap_present(s1_entry[ENTRY_BITS-1:BLOCK_W]);
    end
  end

  // visits leave as READ_OOB jobs, and a trusted journal slot comes back as a READ into a free
  // read buffer, which goes ahead of them
  visit_job_t job_head;
  logic job_fifo_pop;
  logic job_load;
  logic fetch_load;
  logic fetch_valid;
  logic fetch_room;
  ppa_t fetch_ppa;
  logic [PLACE_W-1:0] fetch_place;
  logic [BUF_W-1:0] alloc_buffer;
  logic [BUF_W-1:0] job_buffer_r;
  logic job_fetch_r;
  visit_job_t job_out_r;
  logic [READ_BUFFERS-1:0] alloc_mask;
  logic [READ_BUFFERS-1:0] release_mask;
  ppa_t buffer_ppa_r[READ_BUFFERS];
  logic [PLACE_W-1:0] buffer_place_r[READ_BUFFERS];

  mft_fifo #(
      .WIDTH($bits(visit_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s2_valid_r && s2_present_r),
      .o_ready(job_room),
      .i_data (s2_job_r),
      .o_valid(job_fifo_valid),
      .i_ready(job_fifo_pop),
      .o_data (job_head),
      .o_count(job_count),
      .o_empty(),
      .o_full ()
  );

  always_comb begin
    alloc_buffer = '0;
    for (int b = READ_BUFFERS - 1; b >= 0; b--) begin
      if (free_r[b]) alloc_buffer = BUF_W'(b);
    end
  end

  assign fetch_load = fetch_valid && |free_r && (!job_out_valid_r || i_job_ready);
  assign job_load = fetch_load || (job_fifo_valid && (!job_out_valid_r || i_job_ready));
  assign job_fifo_pop = job_load && !fetch_load;
  assign alloc_mask = fetch_load ? {{(READ_BUFFERS - 1) {1'b0}}, 1'b1} << alloc_buffer : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_out_valid_r <= 1'b0;
      free_r <= '1;
    end else begin
      if (job_load) begin
        job_out_valid_r <= 1'b1;
      end else if (i_job_ready) begin
        job_out_valid_r <= 1'b0;
      end
      free_r <= (free_r & ~alloc_mask) | release_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_load) begin
      job_fetch_r <= fetch_load;
      job_out_r <= fetch_load ? '{ppa: fetch_ppa, place: '0, wordline: '0} : job_head;
      job_buffer_r <= fetch_load ? alloc_buffer : '0;
    end
    if (fetch_load) begin
      buffer_ppa_r[alloc_buffer]   <= fetch_ppa;
      buffer_place_r[alloc_buffer] <= fetch_place;
    end
  end

  assign o_job_valid = job_out_valid_r;
  assign o_job = '{
          cls: CLS_META,
          op: job_fetch_r ? NOP_READ : NOP_READ_OOB,
          ppa: job_out_r.ppa,
          handle: job_fetch_r ? buffer_handle_r + handle_t'(job_buffer_r) : '0,
          group: '0,
          ctx: {
            CTX_META,
            !job_fetch_r,
            job_out_r.place,
            job_out_r.wordline,
            {(SCHED_CTX_W - 3 - PLACE_W - WORDLINE_W - BUF_W) {1'b0}},
            job_buffer_r
          }
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jobs_out_r <= '0;
    end else begin
      jobs_out_r <= jobs_out_r + $bits(jobs_out_r)'(o_job_valid && i_job_ready) -
          $bits(jobs_out_r)'(i_done_valid);
    end
  end

  // completions: registered, then sorted by the OOB
  logic done_r;
  sched_done_t done_data_r;
  logic [31:0] oob_crc;
  logic done_oob;
  logic read_ok;
  logic oob_trusted;
  logic is_journal;
  logic is_ckpt;
  logic is_header;
  logic [BUF_W-1:0] done_buffer;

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
    end
  end

  mft_crc32c #(
      .BYTES(OOB_CRC_BYTES)
  ) u_oob_crc (
      .i_data(done_data_r.oob[8*OOB_CRC_BYTES-1:0]),
      .o_crc (oob_crc)
  );

  assign done_oob = done_data_r.ctx[SCHED_CTX_W-3];
  assign done_buffer = done_data_r.ctx[BUF_W-1:0];
  assign read_ok = done_data_r.status == CST_CLEAN || done_data_r.status == CST_CORRECTED;
  assign oob_trusted = read_ok && oob_crc == done_data_r.oob.crc &&
      done_data_r.oob.stream == STREAM_META;
  assign is_journal = done_r && done_oob && oob_trusted && done_data_r.oob.kind == KIND_JOURNAL;
  assign is_ckpt = done_r && done_oob && oob_trusted && done_data_r.oob.kind == KIND_CHECKPOINT;
  assign is_header = done_r && !done_oob && read_ok;

  // A trusted journal slot whose page cannot be read may hold records that the host was told are
  // durable, and a later page may name superblocks in use, so the rebuild cannot end the index
  // at it as at a torn page.
  logic lost_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r <= 1'b0;
    end else if (state_r == MS_IDLE && i_start) begin
      lost_r <= 1'b0;
    end else if (done_r && !done_oob && !read_ok) begin
      lost_r <= 1'b1;
    end
  end

  assign o_lost = lost_r;

  // highest number of a trusted metadata group
  seq_t seq_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_high_r <= '0;
    end else if (state_r == MS_IDLE && i_start) begin
      seq_high_r <= '0;
    end else if (done_r && done_oob && oob_trusted && done_data_r.oob.seq > seq_high_r) begin
      seq_high_r <= done_data_r.oob.seq;
    end
  end

  assign o_seq_high = seq_high_r;

  fetch_t fetch_head;

  mft_fifo_ram #(
      .WIDTH($bits(fetch_t)),
      .DEPTH(OOB_DEPTH)
  ) u_fetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(is_journal),
      .o_ready(fetch_room),
      .i_data (fetch_t'{place: done_data_r.ctx[SCHED_CTX_W-4-:PLACE_W], ppa: done_data_r.ppa}),
      .o_valid(fetch_valid),
      .i_ready(fetch_load),
      .o_data (fetch_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign fetch_ppa   = fetch_head.ppa;
  assign fetch_place = fetch_head.place;

  // checkpoint slots
  ckpt_slot_t ckpt_in;
  ckpt_slot_t ckpt_head;
  logic ckpt_room;

  assign ckpt_in = '{
          ppa: done_data_r.ppa,
          tag: done_data_r.oob.lba,
          order: '{
              place: done_data_r.ctx[SCHED_CTX_W-4-:PLACE_W],
              wordline: done_data_r.ctx[SCHED_CTX_W-4-PLACE_W-:WORDLINE_W],
              die: done_data_r.ppa.die,
              channel: done_data_r.ppa.channel,
              page: done_data_r.ppa.page,
              plane: done_data_r.ppa.plane,
              slot: done_data_r.ppa.slot
          }
      };

  mft_fifo_ram #(
      .WIDTH($bits(ckpt_slot_t)),
      .DEPTH(OOB_DEPTH)
  ) u_ckpt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(is_ckpt),
      .o_ready(ckpt_room),
      .i_data (ckpt_in),
      .o_valid(o_ckpt_valid),
      .i_ready(i_ckpt_ready),
      .o_data (ckpt_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign o_ckpt_ppa   = ckpt_head.ppa;
  assign o_ckpt_tag   = ckpt_head.tag;
  assign o_ckpt_order = ckpt_head.order;

  // a visit holds a claim until its job is dropped, its OOB is passed over or its queue entry
  // leaves, so neither queue can overflow behind completions that have no ready
  logic claim_drop;

  assign claim_drop = done_r && done_oob && !is_journal && !is_ckpt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claims_r <= '0;
    end else begin
      claims_r <= claims_r + OOB_W_COUNT'(visit_go) - OOB_W_COUNT'(s2_valid_r && !s2_present_r) -
          OOB_W_COUNT'(claim_drop) - OOB_W_COUNT'(fetch_load) -
          OOB_W_COUNT'(o_ckpt_valid && i_ckpt_ready);
    end
  end

  // header reads of journal pages
  logic header_valid;
  logic header_pop;
  logic header_room;
  logic [BUF_W-1:0] header_buffer;

  mft_fifo #(
      .WIDTH(BUF_W),
      .DEPTH(READ_BUFFERS)
  ) u_headers (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(is_header),
      .o_ready(header_room),
      .i_data (done_buffer),
      .o_valid(header_valid),
      .i_ready(header_pop),
      .o_data (header_buffer),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // read requests: remap beats ahead of headers, a request not taken is held
  logic remap_want;
  logic end_want;
  logic [INDEX_BEAT_W-1:0] end_beat_r;
  logic header_held_r;
  logic pick_remap;

  assign remap_want = state_r == MS_REMAP && remap_sent_r != (REMAP_BEAT_W + 1)'(REMAP_BEATS);
  assign pick_remap = remap_want && !header_held_r;
  assign o_mem_rd_req_valid = remap_want || header_valid || end_want;
  assign remap_go = pick_remap && i_mem_rd_req_ready;
  assign header_pop = header_valid && !pick_remap && state_r != MS_END && i_mem_rd_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      header_held_r <= 1'b0;
    end else begin
      header_held_r <= header_valid && !pick_remap && !i_mem_rd_req_ready;
    end
  end

  always_comb begin
    if (state_r == MS_END) begin
      o_mem_rd_req.addr = index_base_r + AXI_ADDR_W'({end_beat_r, 5'h00});
      o_mem_rd_req.tag  = {TAG_META, 2'b00, end_sent_r[END_W-1:0]};
    end else if (pick_remap) begin
      o_mem_rd_req.addr = remap_base_r +
          AXI_ADDR_W'({remap_sb, remap_sent_r[REMAP_BEAT_W-1:0], 5'h00});
      o_mem_rd_req.tag = {TAG_META, 1'b1, remap_sent_r[REMAP_BEAT_W-1:0]};
    end else begin
      o_mem_rd_req.addr = buffer_base_r + AXI_ADDR_W'({header_buffer, 12'h000});
      o_mem_rd_req.tag  = {TAG_META, 1'b0, header_buffer};
    end
  end

  // header check: journal magic, then the page's generation against the list
  logic hr_valid_r;
  logic hr_ok_r;
  logic [BUF_W-1:0] hr_buffer_r;
  jpage_t hr_page_r;
  logic [JGEN_W-1:0] hr_gen_r;
  logic header_back;

  assign header_back = i_mem_rd_rsp_valid && (state_r == MS_VISIT || state_r == MS_REMAP ||
      state_r == MS_DRAIN) && !i_mem_rd_rsp.tag[REMAP_BEAT_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hr_valid_r <= 1'b0;
    end else begin
      hr_valid_r <= header_back;
    end
  end

  always_ff @(posedge i_clk) begin
    if (header_back) begin
      hr_ok_r <= i_mem_rd_rsp.resp == AXI_RESP_OKAY && i_mem_rd_rsp.data[63:0] == JOURNAL_MAGIC;
      hr_buffer_r <= i_mem_rd_rsp.tag[BUF_W-1:0];
      hr_page_r <= i_mem_rd_rsp.data[95:64];
      hr_gen_r <= i_mem_rd_rsp.data[127:96];
    end
  end

  logic [PLACES-1:0] gen_hit;
  jpage_t hit_first;
  jpage_t hit_next;
  logic hit_has_next;
  jpage_t window_offset;

  always_comb begin
    hit_first = '0;
    hit_next = '0;
    hit_has_next = 1'b0;
    for (int k = 0; k < PLACES; k++) begin
      gen_hit[k] = gen_valid_r[k] && gen_number_r[k] == hr_gen_r;
      hit_first |= gen_hit[k] ? gen_first_r[k] : '0;
      if (k + 1 < PLACES) begin
        hit_next |= gen_hit[k] ? gen_first_r[k+1] : '0;
        hit_has_next |= gen_hit[k] && gen_valid_r[k+1];
      end
    end
  end

  assign window_offset = hr_page_r - oldest_r;

  logic g1_valid_r;
  logic g1_ok_r;
  logic [BUF_W-1:0] g1_buffer_r;
  jpage_t g1_page_r;
  jpage_t g1_first_r;
  jpage_t g1_next_r;
  logic g1_has_next_r;
  logic accept;
  logic index_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g1_valid_r <= 1'b0;
    end else begin
      g1_valid_r <= hr_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hr_valid_r) begin
      g1_ok_r <= hr_ok_r && |gen_hit && window_offset[JPAGE_W-1:16] == '0;
      g1_buffer_r <= hr_buffer_r;
      g1_page_r <= hr_page_r;
      g1_first_r <= hit_first;
      g1_next_r <= hit_next;
      g1_has_next_r <= hit_has_next;
    end
  end

  // a page of an older generation at or above the first page of the next one is stale
  assign accept = g1_valid_r && g1_ok_r && g1_page_r >= g1_first_r &&
      (!g1_has_next_r || g1_page_r < g1_next_r);

  // highest accepted page of each chain place, for the stamps of the loaded chain
  logic top_valid_r;
  logic [PLACE_W-1:0] top_place_r;
  jpage_t top_in_r;
  jpage_t top_page_r[PLACES];
  logic [PLACES-1:0] top_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      top_valid_r <= 1'b0;
      top_seen_r  <= '0;
    end else begin
      top_valid_r <= accept;
      if (state_r == MS_IDLE && i_start) begin
        top_seen_r <= '0;
      end else if (top_valid_r) begin
        top_seen_r[top_place_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    top_place_r <= buffer_place_r[g1_buffer_r];
    top_in_r <= g1_page_r;
    if (top_valid_r && (!top_seen_r[top_place_r] || top_in_r > top_page_r[top_place_r])) begin
      top_page_r[top_place_r] <= top_in_r;
    end
  end

  assign o_top_valid = top_seen_r[i_top_place];
  assign o_top_page  = top_page_r[i_top_place];

  // index entries keep their buffer until written
  index_write_t index_in;
  index_write_t index_head;
  logic index_valid;
  logic index_pop;

  assign index_in = '{
          buffer: g1_buffer_r,
          page: g1_page_r[15:0],
          ppa: buffer_ppa_r[g1_buffer_r]
      };

  mft_fifo #(
      .WIDTH($bits(index_write_t)),
      .DEPTH(READ_BUFFERS)
  ) u_index (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(accept),
      .o_ready(index_room),
      .i_data (index_in),
      .o_valid(index_valid),
      .i_ready(index_pop),
      .o_data (index_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // writes: the replaced planes over the remap, the index clear, then one entry per accepted page
  assign o_mem_wr_req_valid = patch_valid_r || clear_on || index_valid && clear_done_r;
  assign index_pop = index_valid && clear_done_r && !patch_valid_r && i_mem_wr_req_ready;

  always_comb begin
    if (patch_valid_r) begin
      o_mem_wr_req = '{
          addr: remap_base_r + AXI_ADDR_W'({patch_sb_r, patch_plane_r[8:4], 5'h00}),
          data: {(AXI_DATA_W / ENTRY_BITS) {patch_block_r}},
          strb: AXI_STRB_W'(2'b11) << {patch_plane_r[3:0], 1'b0},
          tag: WRITE_TAG
      };
    end else if (clear_on) begin
      o_mem_wr_req = '{
          addr: index_base_r + AXI_ADDR_W'({clear_sent_r[INDEX_BEAT_W-1:0], 5'h00}),
          data: '1,
          strb: '1,
          tag: WRITE_TAG
      };
    end else begin
      o_mem_wr_req = '{
          addr: index_base_r + AXI_ADDR_W'({index_head.page[15:LANE_W], 5'h00}),
          data: {LANES{index_head.ppa}},
          strb: AXI_STRB_W'(4'hF) << {index_head.page[LANE_W-1:0], 2'b00},
          tag: WRITE_TAG
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_pending_r <= '0;
    end else begin
      wr_pending_r <= wr_pending_r + PENDING_W'(o_mem_wr_req_valid && i_mem_wr_req_ready) -
          PENDING_W'(i_mem_wr_rsp_valid);
    end
  end

  // buffers come back from four places
  always_comb begin
    release_mask = '0;
    if (done_r && !done_oob && !read_ok) begin
      release_mask[done_buffer] = 1'b1;
    end
    if (g1_valid_r && !accept) begin
      release_mask[g1_buffer_r] = 1'b1;
    end
    if (index_pop) begin
      release_mask[index_head.buffer] = 1'b1;
    end
  end

  // first missing page: index beats from J up, taken in order through a small reorder map
  logic [LANES-1:0] end_empty_r[END_DEPTH];
  logic [END_DEPTH-1:0] end_arrived_r;
  logic end_back;
  logic end_take;
  logic [LANES-1:0] end_empty;
  logic [LANES-1:0] end_lanes;
  logic [LANE_W-1:0] end_lane;
  jpage_t end_base_r;
  jpage_t end_page_r;

  logic end_held_r;
  logic [END_W:0] end_ahead_r;

  // A read offered before the end was found is still sent. The reads not yet taken are counted
  // apart from the two pointers, to keep a subtraction off the grant of the shared read port.
  assign end_want = state_r == MS_END && (end_held_r || !end_found_r &&
      end_sent_r != (INDEX_BEAT_W + 1)'(INDEX_BEATS) && end_ahead_r < (END_W + 1)'(END_DEPTH));
  assign end_back = state_r == MS_END && i_mem_rd_rsp_valid;
  assign end_take = state_r == MS_END && !end_found_r && end_arrived_r[end_done_r[END_W-1:0]];
  assign end_lanes = end_empty_r[end_done_r[END_W-1:0]] &
      (end_done_r == '0 ? LANES'('1) << oldest_r[LANE_W-1:0] : LANES'('1));

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      end_empty[l] = i_mem_rd_rsp.data[32*l+:32] == ENTRY_UNMAPPED;
    end
    end_lane = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (end_lanes[l]) end_lane = LANE_W'(l);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_sent_r <= '0;
      end_back_r <= '0;
      end_done_r <= '0;
      end_found_r <= 1'b0;
      end_arrived_r <= '0;
      end_held_r <= 1'b0;
      end_ahead_r <= '0;
      end_beat_r <= '0;
    end else if (state_r != MS_END) begin
      end_sent_r <= '0;
      end_back_r <= '0;
      end_done_r <= '0;
      end_found_r <= 1'b0;
      end_arrived_r <= '0;
      end_held_r <= 1'b0;
      end_ahead_r <= '0;
      end_beat_r <= oldest_r[15:LANE_W];
    end else begin
      end_held_r <= end_want && !i_mem_rd_req_ready;
      end_ahead_r <= end_ahead_r + (END_W + 1)'(end_want && i_mem_rd_req_ready) -
          (END_W + 1)'(end_take);
      if (end_want && i_mem_rd_req_ready) begin
        end_sent_r <= end_sent_r + 1'b1;
        end_beat_r <= end_beat_r + 1'b1;
      end
      if (end_back) begin
        end_back_r <= end_back_r + 1'b1;
        end_arrived_r[i_mem_rd_rsp.tag[END_W-1:0]] <= 1'b1;
      end
      if (end_take) begin
        end_arrived_r[end_done_r[END_W-1:0]] <= 1'b0;
        end_done_r <= end_done_r + 1'b1;
        if (|end_lanes) begin
          end_found_r <= 1'b1;
        end
      end
      if (end_done_r == (INDEX_BEAT_W + 1)'(INDEX_BEATS)) begin
        end_found_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (end_back) begin
      end_empty_r[i_mem_rd_rsp.tag[END_W-1:0]] <= end_empty;
    end
    if (state_r != MS_END) begin
      end_base_r <= {oldest_r[JPAGE_W-1:LANE_W], LANE_W'(0)};
      end_page_r <= oldest_r + jpage_t'(INDEX_BEATS * LANES);
    end else if (end_take) begin
      end_base_r <= end_base_r + jpage_t'(LANES);
      if (|end_lanes) begin
        end_page_r <= {end_base_r[JPAGE_W-1:LANE_W], end_lane};
      end
    end
  end

  assign o_done = state_r == MS_DONE;
  assign o_error = error_r;
  assign o_end_page = end_page_r;

  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_done, i_load, i_mem_rd_rsp, i_mem_wr_rsp, job_room,
                           header_room, ckpt_room, index_room, fetch_room, done_data_r, window_offset};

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
  a_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_wr_req_valid && !i_mem_wr_req_ready |=> o_mem_wr_req_valid && $stable(
      o_mem_wr_req
  ));
  a_done_ours :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> i_done.ctx[SCHED_CTX_W-1-:2] == CTX_META && jobs_out_r != '0);
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r && s2_present_r |-> job_room);
  a_header_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_header |-> header_room);
  a_fetch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_journal |-> fetch_room);
  a_ckpt_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_ckpt |-> ckpt_room);
  a_index_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> index_room);
  a_top_in_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      top_valid_r |-> {1'b0, top_place_r} < chain_len_r);
  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (release_mask & free_r) == '0);
  a_read_tag_ours :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_rd_rsp_valid |-> i_mem_rd_rsp.tag[MEM_TAG_W-1-:2] == TAG_META);

  a_end_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == MS_END |-> (INDEX_BEAT_W + 1)'(end_ahead_r) == end_sent_r - end_done_r);

  a_patch_in_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) patch_valid_r |-> state_r == MS_PATCH);
  a_list_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_take && i_load.kind == LOAD_REPLACED |-> list_room);

endmodule
