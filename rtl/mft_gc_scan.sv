module mft_gc_scan
  import mft_pkg::*;
  import mft_place_pkg::*;
  import mft_gc_pkg::*;
#(
    parameter bit          CONTEXT    = 1'b0,
    parameter int unsigned BEAT_DEPTH = 16,
    parameter int unsigned OOB_DEPTH  = 8
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // walk over the dies of a victim
    input  logic i_start,
    input  logic i_erase,
    input  sb_t  i_sb,
    output logic o_busy,
    output logic o_erase_issued,

    // block lists
    output logic        o_blk_req_valid,
    input  logic        i_blk_req_ready,
    output sb_t         o_blk_req_sb,
    output die_id_t     o_blk_req_die,
    input  logic        i_blk_rsp_valid,
    input  die_blocks_t i_blk_rsp,

    // summary, oob and erase jobs
    output logic       o_job_valid,
    input  logic       i_job_ready,
    output sched_job_t o_job,

    // read completions
    input logic             i_sum_done_valid,
    input logic [SUM_W-1:0] i_sum_done_slot,
    input logic             i_sum_done_ok,
    input logic             i_oob_done_valid,
    input logic                 i_oob_done_ok,
    input logic                 i_oob_done_failed,
    input logic [OOB_TRY_W-1:0] i_oob_done_attempt,
    input oob_t                 i_oob_done,
    input ppa_t                 i_oob_done_ppa,

    // staging reads
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,

    // slots to check
    output logic     o_cand_valid,
    input  logic     i_cand_ready,
    output gc_cand_t o_cand
);

  localparam int unsigned BEAT_TAG_W = $clog2(BEAT_DEPTH);
  localparam int unsigned OUT_W = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned ITEM_DEPTH = BEAT_DEPTH + 2;
  localparam int unsigned ITEM_COUNT_W = $clog2(ITEM_DEPTH + 1);
  localparam int unsigned CREDIT_W = $clog2(OOB_DEPTH + 1);
  localparam int unsigned SUM_COUNT_W = SUM_W + 1;
  localparam int unsigned MEM_DEPTH = 4;
  localparam int unsigned MEM_COUNT_W = $clog2(MEM_DEPTH + 1);

  typedef enum logic [2:0] {
    S_IDLE,
    S_BLK_REQ,
    S_BLK_WAIT,
    S_ERASE,
    S_READ,
    S_NEXT
  } scan_state_e;

  scan_state_e state_r;
  logic erase_r;
  sb_t sb_r;
  logic [CHANNEL_W-1:0] channel_r;
  logic [DIE_W-1:0] die_r;
  die_id_t die_id;
  die_blocks_t blocks_r;
  logic last_die;

  // geometry, static while the block runs
  logic [PAGE_W-1:0] data_pages_r;
  logic [SUM_COUNT_W-1:0] sum_count_r;
  logic [31:0] page_base_r;
  handle_t handle_base_r;

  always_ff @(posedge i_clk) begin
    data_pages_r  <= i_cfg.pages - PAGE_W'(PAGES_PER_WORDLINE);
    sum_count_r   <= SUM_COUNT_W'(({1'b0, i_cfg.pages} + 12'd60) >> 6);
    page_base_r   <= i_cfg.gc_page + 32'({CONTEXT, SUM_W'(0)});
    handle_base_r <= i_cfg.region_handle_base + page_base_r;
  end

  assign die_id = {channel_r, die_r};
  assign last_die = channel_r == CHANNEL_W'(i_cfg.channels - 1'b1) &&
      die_r == DIE_W'(i_cfg.dies - 1'b1);

  // job sources
  logic job_push;
  logic job_room;
  sched_job_t job_in;
  logic erase_go;
  logic sum_go;
  logic sum_skip;
  logic oob_go;

  // staging ring, one page per summary slot of a die
  logic [SUM_W:0] alloc_r;
  logic [SUM_W:0] free_r;
  logic [SUM_W-1:0] alloc_page;
  logic [SUM_W-1:0] free_page;
  logic ring_room;
  logic [SUM_SLOTS-1:0] page_used_r;
  logic [SUM_SLOTS-1:0] page_done_r;
  logic [SUM_SLOTS-1:0] page_ok_r;
  logic [SUM_SLOTS-1:0] page_fetched_r;
  logic [BEAT_W-1:0] page_beat_r[SUM_SLOTS];
  die_id_t page_die_r[SUM_SLOTS];
  die_blocks_t page_blocks_r[SUM_SLOTS];
  logic [SUM_W-1:0] page_slot_r[SUM_SLOTS];

  assign alloc_page = alloc_r[SUM_W-1:0];
  assign free_page  = free_r[SUM_W-1:0];
  assign ring_room  = alloc_r != {~free_r[SUM_W], free_page};

  // summary slot k of the die: wordline page, good plane and slot
  logic [SUM_W-1:0] read_slot_r;
  logic [2:0] good_count;
  logic [2:0] walk_quad;
  logic [2:0] walk_page;
  logic [1:0] walk_rank;
  logic [PLANE_W-1:0] walk_plane;
  ppa_t walk_ppa;

  always_comb begin
    good_count = '0;
    for (int p = 0; p < PLANES_PER_DIE; p++) begin
      good_count = good_count + 3'(blocks_r.plane_mask[p]);
    end
  end

  assign walk_quad = read_slot_r[SUM_W-1:2];

  always_comb begin
    case (good_count)
      3'd2: begin
        walk_page = {1'b0, walk_quad[2:1]};
        walk_rank = {1'b0, walk_quad[0]};
      end
      3'd3: begin
        case (walk_quad)
          3'd0, 3'd1, 3'd2: walk_page = 3'd0;
          3'd3, 3'd4, 3'd5: walk_page = 3'd1;
          default: walk_page = 3'd2;
        endcase
        case (walk_quad)
          3'd0, 3'd3, 3'd6: walk_rank = 2'd0;
          3'd1, 3'd4, 3'd7: walk_rank = 2'd1;
          default: walk_rank = 2'd2;
        endcase
      end
      3'd4: begin
        walk_page = {2'b00, walk_quad[2]};
        walk_rank = walk_quad[1:0];
      end
      default: begin
        walk_page = walk_quad;
        walk_rank = 2'd0;
      end
    endcase
  end

  // good plane of the given rank
  always_comb begin
    logic [1:0] rank;
    walk_plane = '0;
    rank = '0;
    for (int p = 0; p < PLANES_PER_DIE; p++) begin
      if (blocks_r.plane_mask[p]) begin
        if (rank == walk_rank) begin
          walk_plane = PLANE_W'(p);
        end
        rank = rank + 1'b1;
      end
    end
  end

  assign walk_ppa = '{
          channel: die_id[DIE_ID_W-1-:CHANNEL_W],
          die: die_id[DIE_W-1:0],
          plane: walk_plane,
          block: blocks_r.block[walk_plane],
          page: data_pages_r + PAGE_W'(walk_page),
          slot: read_slot_r[1:0]
      };

  assign sum_skip = state_r == S_READ && ring_room && walk_page >= 3'(PAGES_PER_WORDLINE);
  assign sum_go = state_r == S_READ && ring_room && walk_page < 3'(PAGES_PER_WORDLINE) && job_room;

  // erase walk over the present planes
  logic [PLANE_W-1:0] erase_plane_r;
  logic [  PLANE_W:0] erase_next;

  assign erase_next = next_plane(blocks_r.plane_mask, erase_plane_r);
  assign erase_go   = state_r == S_ERASE && job_room;

  // walk over summary slots, and within a slot over the dies
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      erase_r <= 1'b0;
      channel_r <= '0;
      die_r <= '0;
      read_slot_r <= '0;
      erase_plane_r <= '0;
    end else begin
      case (state_r)
        S_IDLE: begin
          if (i_start) begin
            state_r <= S_BLK_REQ;
            erase_r <= i_erase;
            channel_r <= '0;
            die_r <= '0;
            read_slot_r <= '0;
          end
        end
        S_BLK_REQ: begin
          if (i_blk_req_ready) begin
            state_r <= S_BLK_WAIT;
          end
        end
        S_BLK_WAIT: begin
          if (i_blk_rsp_valid) begin
            erase_plane_r <= first_plane(i_blk_rsp.plane_mask);
            if (i_blk_rsp.plane_mask == '0) begin
              state_r <= S_NEXT;
            end else begin
              state_r <= erase_r ? S_ERASE : S_READ;
            end
          end
        end
        S_ERASE: begin
          if (erase_go) begin
            erase_plane_r <= erase_next[PLANE_W-1:0];
            if (erase_next[PLANE_W]) begin
              state_r <= S_NEXT;
            end
          end
        end
        S_READ: begin
          if (sum_go || sum_skip) begin
            state_r <= S_NEXT;
          end
        end
        S_NEXT: begin
          state_r <= S_BLK_REQ;
          if (channel_r != CHANNEL_W'(i_cfg.channels - 1'b1)) begin
            channel_r <= channel_r + 1'b1;
          end else begin
            channel_r <= '0;
            die_r <= die_r + 1'b1;
            if (last_die) begin
              die_r <= '0;
              read_slot_r <= read_slot_r + 1'b1;
              if (erase_r || SUM_COUNT_W'(read_slot_r) + 1'b1 == sum_count_r) begin
                state_r <= S_IDLE;
              end
            end
          end
        end
        default: state_r <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_IDLE && i_start) begin
      sb_r <= i_sb;
    end
    if (state_r == S_BLK_WAIT && i_blk_rsp_valid) begin
      blocks_r <= i_blk_rsp;
    end
  end

  assign o_blk_req_valid = state_r == S_BLK_REQ;
  assign o_blk_req_sb = sb_r;
  assign o_blk_req_die = die_id;

  // staging fetch, one beat of one ring page at a time, turning over the pages
  logic [SUM_W-1:0] fetch_ptr_r;
  logic [SUM_W-1:0] fetch_ptr_next;
  logic fetch_valid;
  logic fetch_ok;
  logic [BEAT_W-1:0] fetch_beat;
  die_blocks_t fetch_blocks;
  logic [PAGE_W-1:0] fetch_page;
  logic fetch_half;
  logic fetch_beyond;
  logic fetch_needed;
  logic fetch_issue;
  logic fetch_step;
  logic fetch_item;
  logic fetch_finish;
  logic fetch_stall;
  logic [OUT_W-1:0] beats_out_r;
  logic [BEAT_DEPTH-1:0] tag_busy_r;
  logic [BEAT_TAG_W-1:0] rsp_tag;
  logic [BEAT_TAG_W-1:0] tag_free;
  logic [PAGE_W-1:0] tag_page_r[BEAT_DEPTH];
  logic tag_half_r[BEAT_DEPTH];
  logic [SUM_W-1:0] tag_ring_r[BEAT_DEPTH];
  logic mem_room;
  logic [MEM_COUNT_W-1:0] mem_count;
  logic [OUT_W-1:0] beat_count;
  logic beat_room;
  logic [PAGE_W-1:0] item_last;
  logic [PAGE_W-1:0] item_first;

  assign fetch_valid = page_used_r[fetch_ptr_r] && page_done_r[fetch_ptr_r] &&
      !page_fetched_r[fetch_ptr_r];
  assign fetch_ok = page_ok_r[fetch_ptr_r];
  assign fetch_beat = page_beat_r[fetch_ptr_r];
  assign fetch_blocks = page_blocks_r[fetch_ptr_r];
  assign fetch_page = {page_slot_r[fetch_ptr_r], fetch_beat[BEAT_W-1:1]};
  assign fetch_half = fetch_beat[0];
  assign fetch_beyond = fetch_page >= data_pages_r;
  assign fetch_needed = fetch_half ? |fetch_blocks.plane_mask[3:2] : |fetch_blocks.plane_mask[1:0];
  assign beat_room = (OUT_W + 1)'(beats_out_r) + (OUT_W + 1)'(beat_count) < (OUT_W + 1)'(BEAT_DEPTH);
  assign fetch_issue = fetch_valid && fetch_ok && !fetch_beyond && fetch_needed && beat_room &&
      mem_room;
  assign fetch_step = fetch_valid && fetch_ok && !fetch_beyond && (fetch_issue || !fetch_needed);

  // a failed summary slot becomes one oob scan item
  logic item_push;
  logic item_valid;
  logic item_pop;
  gc_scan_item_t item_in;
  gc_scan_item_t item_head;
  logic [ITEM_COUNT_W-1:0] item_count;
  logic rsp_error;
  logic oob_active_r;

  assign rsp_error = i_mem_rd_rsp_valid && i_mem_rd_rsp.resp != AXI_RESP_OKAY;
  assign item_first = {page_slot_r[fetch_ptr_r], 6'h00};
  assign item_last = ({page_slot_r[fetch_ptr_r], 6'h3F} < data_pages_r) ?
      {page_slot_r[fetch_ptr_r], 6'h3F} : data_pages_r - 1'b1;
  assign fetch_item = fetch_valid && !fetch_ok && !rsp_error &&
      (ITEM_COUNT_W + 1)'(item_count) + (ITEM_COUNT_W + 1)'(beats_out_r) <
      (ITEM_COUNT_W + 1)'(ITEM_DEPTH - 1);
  assign fetch_finish = (fetch_valid && fetch_ok && fetch_beyond) || fetch_item ||
      (fetch_step && fetch_beat == BEAT_W'(STAGE_BEATS - 1));
  assign fetch_stall = fetch_valid && !fetch_step && !fetch_finish;

  // the pointer turns back to the oldest page after the newest
  assign fetch_ptr_next = (fetch_ptr_r + 1'b1 == alloc_page) ? free_page : fetch_ptr_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_ptr_r <= '0;
    end else if (!fetch_stall) begin
      fetch_ptr_r <= fetch_ptr_next;
    end
  end

  // ring pages: taken by the walk, freed oldest first once their beats are back
  logic free_go;
  logic [BEAT_DEPTH-1:0] tag_on_free;

  always_comb begin
    for (int t = 0; t < BEAT_DEPTH; t++) begin
      tag_on_free[t] = tag_busy_r[t] && tag_ring_r[t] == free_page;
    end
  end

  assign free_go = page_used_r[free_page] && page_fetched_r[free_page] && tag_on_free == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r <= '0;
      free_r <= '0;
      page_used_r <= '0;
      page_done_r <= '0;
      page_ok_r <= '0;
      page_fetched_r <= '0;
      for (int r = 0; r < SUM_SLOTS; r++) begin
        page_beat_r[r] <= '0;
      end
    end else begin
      if (free_go) begin
        free_r <= free_r + 1'b1;
        page_used_r[free_page] <= 1'b0;
      end

      if (i_sum_done_valid) begin
        page_done_r[i_sum_done_slot] <= 1'b1;
        page_ok_r[i_sum_done_slot]   <= i_sum_done_ok;
      end

      if (fetch_step) begin
        page_beat_r[fetch_ptr_r] <= fetch_beat + 1'b1;
      end
      if (fetch_finish) begin
        page_fetched_r[fetch_ptr_r] <= 1'b1;
      end

      if (sum_go || sum_skip) begin
        alloc_r <= alloc_r + 1'b1;
        page_used_r[alloc_page] <= 1'b1;
        page_done_r[alloc_page] <= sum_skip;
        page_ok_r[alloc_page] <= 1'b0;
        page_fetched_r[alloc_page] <= 1'b0;
        page_beat_r[alloc_page] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sum_go || sum_skip) begin
      page_die_r[alloc_page] <= die_id;
      page_blocks_r[alloc_page] <= blocks_r;
      page_slot_r[alloc_page] <= read_slot_r;
    end
  end

  // beats in flight, each tag remembers its ring page and page
  logic [OUT_W-1:0] beats_out_nxt;

  always_comb begin
    beats_out_nxt = beats_out_r;
    if (fetch_issue) begin
      beats_out_nxt = beats_out_nxt + 1'b1;
    end
    if (i_mem_rd_rsp_valid) begin
      beats_out_nxt = beats_out_nxt - 1'b1;
    end
  end

  // Beats return in any order, so each takes the lowest free tag. The beat credit leaves one
  // free whenever a fetch can go, so the last tag is taken when no lower one is free.
  always_comb begin
    tag_free = BEAT_TAG_W'(BEAT_DEPTH - 1);
    for (int t = BEAT_DEPTH - 2; t >= 0; t--) begin
      if (!tag_busy_r[t]) begin
        tag_free = BEAT_TAG_W'(t);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_out_r <= '0;
      tag_busy_r  <= '0;
    end else begin
      beats_out_r <= beats_out_nxt;
      if (i_mem_rd_rsp_valid) begin
        tag_busy_r[rsp_tag] <= 1'b0;
      end
      if (fetch_issue) begin
        tag_busy_r[tag_free] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_issue) begin
      tag_page_r[tag_free] <= fetch_page;
      tag_half_r[tag_free] <= fetch_half;
      tag_ring_r[tag_free] <= fetch_ptr_r;
    end
  end

  // fetch address over two stages: region page, then byte address
  logic issue_valid_r;
  logic [SUM_W-1:0] issue_ring_r;
  logic [BEAT_W-1:0] issue_beat_r;
  logic [BEAT_TAG_W-1:0] issue_tag_r;
  logic address_valid_r;
  logic [31:0] address_page_r;
  logic [BEAT_W-1:0] address_beat_r;
  logic [BEAT_TAG_W-1:0] address_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r   <= 1'b0;
      address_valid_r <= 1'b0;
    end else begin
      issue_valid_r   <= fetch_issue;
      address_valid_r <= issue_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    issue_ring_r   <= fetch_ptr_r;
    issue_beat_r   <= fetch_beat;
    issue_tag_r    <= tag_free;
    address_page_r <= page_base_r + 32'(issue_ring_r);
    address_beat_r <= issue_beat_r;
    address_tag_r  <= issue_tag_r;
  end

  assign mem_room = (MEM_COUNT_W + 1)'(mem_count) + (MEM_COUNT_W + 1)'(issue_valid_r) +
      (MEM_COUNT_W + 1)'(address_valid_r) < (MEM_COUNT_W + 1)'(MEM_DEPTH);

  mem_rd_req_t mem_in;

  assign mem_in.addr = (i_cfg.region_base + AXI_ADDR_W'({address_page_r, 12'h000})) |
      AXI_ADDR_W'({address_beat_r, 5'h00});
  assign mem_in.tag = {CONTEXT, (MEM_TAG_W - 1)'(address_tag_r)};

  mft_fifo #(
      .WIDTH($bits(mem_rd_req_t)),
      .DEPTH(MEM_DEPTH)
  ) u_mem_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(address_valid_r),
      .o_ready(),
      .i_data (mem_in),
      .o_valid(o_mem_rd_req_valid),
      .i_ready(i_mem_rd_req_ready),
      .o_data (o_mem_rd_req),
      .o_count(mem_count),
      .o_empty(),
      .o_full ()
  );

  // returned beats
  logic [PAGE_W-1:0] rsp_page;
  logic rsp_half;
  logic [SUM_W-1:0] rsp_ring;
  die_blocks_t rsp_blocks;
  logic beat_push;
  gc_beat_t beat_in;

  assign rsp_tag    = i_mem_rd_rsp.tag[BEAT_TAG_W-1:0];
  assign rsp_page   = tag_page_r[rsp_tag];
  assign rsp_half   = tag_half_r[rsp_tag];
  assign rsp_ring   = tag_ring_r[rsp_tag];
  assign rsp_blocks = page_blocks_r[rsp_ring];
  assign beat_push  = i_mem_rd_rsp_valid && !rsp_error;

  always_comb begin
    beat_in.data = i_mem_rd_rsp.data;
    beat_in.die_id = page_die_r[rsp_ring];
    beat_in.page = rsp_page;
    beat_in.half = rsp_half;
    beat_in.block[0] = rsp_blocks.block[{rsp_half, 1'b0}];
    beat_in.block[1] = rsp_blocks.block[{rsp_half, 1'b1}];
    for (int w = 0; w < BEAT_WORDS; w++) begin
      beat_in.mask[w] = i_mem_rd_rsp.data[32*w+:32] < i_cfg.max_lba &&
          rsp_blocks.plane_mask[{rsp_half, w[2]}];
    end
  end

  // oob scan items, from failed summary slots and failed staging reads
  always_comb begin
    item_push = 1'b0;
    item_in   = '0;
    if (rsp_error) begin
      item_push = 1'b1;
      item_in.first = rsp_page;
      item_in.last = rsp_page;
      item_in.mask = rsp_blocks.plane_mask & (rsp_half ? 4'b1100 : 4'b0011);
      item_in.die_id = page_die_r[rsp_ring];
      item_in.block = rsp_blocks.block;
    end else if (fetch_item) begin
      item_push = 1'b1;
      item_in.first = item_first;
      item_in.last = item_last;
      item_in.mask = fetch_blocks.plane_mask;
      item_in.die_id = page_die_r[fetch_ptr_r];
      item_in.block = fetch_blocks.block;
    end
  end

  mft_fifo #(
      .WIDTH($bits(gc_scan_item_t)),
      .DEPTH(ITEM_DEPTH)
  ) u_item_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(item_push),
      .o_ready(),
      .i_data (item_in),
      .o_valid(item_valid),
      .i_ready(item_pop),
      .o_data (item_head),
      .o_count(item_count),
      .o_empty(),
      .o_full ()
  );

  // oob walk, page by page over the item's planes and slots
  logic [PAGE_W-1:0] oob_page_r;
  logic [PAGE_W-1:0] oob_last_r;
  logic [PLANES_PER_DIE-1:0] oob_mask_r;
  die_id_t oob_die_r;
  logic [PLANES_PER_DIE-1:0][BLOCK_W-1:0] oob_block_r;
  logic [PLANE_W-1:0] oob_plane_r;
  logic [SLOT_W-1:0] oob_slot_r;
  logic [PLANE_W:0] oob_next;
  logic [CREDIT_W-1:0] oob_credit_r;
  ppa_t oob_ppa;
  logic retry_valid;
  logic retry_go;
  gc_retry_t retry_head;

  assign item_pop = item_valid && !oob_active_r;
  assign oob_next = next_plane(oob_mask_r, oob_plane_r);
  assign oob_go = oob_active_r && oob_credit_r != '0 && job_room && !sum_go && !erase_go &&
      !retry_valid;
  assign oob_ppa = '{
          channel: oob_die_r[DIE_ID_W-1-:CHANNEL_W],
          die: oob_die_r[DIE_W-1:0],
          plane: oob_plane_r,
          block: oob_block_r[oob_plane_r],
          page: oob_page_r,
          slot: oob_slot_r
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oob_active_r <= 1'b0;
    end else if (item_pop) begin
      oob_active_r <= item_head.mask != '0;
    end else if (oob_go && oob_slot_r == SLOT_W'(SLOTS_PER_PAGE - 1) && oob_next[PLANE_W] &&
                 oob_page_r == oob_last_r) begin
      oob_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (item_pop) begin
      oob_page_r  <= item_head.first;
      oob_last_r  <= item_head.last;
      oob_mask_r  <= item_head.mask;
      oob_die_r   <= item_head.die_id;
      oob_block_r <= item_head.block;
      oob_plane_r <= first_plane(item_head.mask);
      oob_slot_r  <= '0;
    end else if (oob_go) begin
      oob_slot_r <= oob_slot_r + 1'b1;
      if (oob_slot_r == SLOT_W'(SLOTS_PER_PAGE - 1)) begin
        oob_plane_r <= oob_next[PLANE_W-1:0];
        if (oob_next[PLANE_W]) begin
          oob_page_r <= oob_page_r + 1'b1;
        end
      end
    end
  end

  // oob results, with a place kept for each read in flight
  logic oob_good;
  logic oob_pop;
  logic oob_retry;
  logic oob_skip;
  logic [CREDIT_W-1:0] retry_count;

  assign oob_good = i_oob_done_valid && i_oob_done_ok && i_oob_done.kind == KIND_DATA &&
      i_oob_done.lba < i_cfg.max_lba;
  assign oob_retry = i_oob_done_valid && i_oob_done_failed &&
      i_oob_done_attempt < OOB_TRY_W'(OOB_RETRIES);
  assign oob_skip = i_oob_done_valid && i_oob_done_failed &&
      i_oob_done_attempt >= OOB_TRY_W'(OOB_RETRIES);

  // A retried slot keeps its credit until it leaves the retry queue, so that queue of OOB_DEPTH
  // always has room. A slot past its last retry gives its credit back at once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oob_credit_r <= CREDIT_W'(OOB_DEPTH);
    end else begin
      oob_credit_r <= oob_credit_r - CREDIT_W'(oob_go) +
          CREDIT_W'(i_oob_done_valid && !oob_good && !oob_retry) + CREDIT_W'(oob_pop);
    end
  end

  // uncorrectable reads go out again ahead of new slots
  mft_fifo #(
      .WIDTH($bits(gc_retry_t)),
      .DEPTH(OOB_DEPTH)
  ) u_retry_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(oob_retry),
      .o_ready(),
      .i_data (gc_retry_t'{attempt: i_oob_done_attempt + 1'b1, ppa: i_oob_done_ppa}),
      .o_valid(retry_valid),
      .i_ready(retry_go),
      .o_data (retry_head),
      .o_count(retry_count),
      .o_empty(),
      .o_full ()
  );

  assign retry_go = retry_valid && job_room && !sum_go && !erase_go;

  // jobs
  always_comb begin
    job_in = '0;
    job_in.cls = CLS_RELOC;
    if (erase_go) begin
      job_in.cls = CLS_ERASE;
      job_in.op = NOP_ERASE;
      job_in.ppa = '{
          channel: die_id[DIE_ID_W-1-:CHANNEL_W],
          die: die_id[DIE_W-1:0],
          plane: erase_plane_r,
          block: blocks_r.block[erase_plane_r],
          page: '0,
          slot: '0
      };
      job_in.ctx = gc_job_ctx_t'{
          kind: JOB_ERASE,
          ctx: CONTEXT,
          reserved: (SCHED_CTX_W - INDEX_W - 3)'(sb_r),
          index: '0
      };
    end else if (sum_go) begin
      job_in.op = NOP_READ;
      job_in.ppa = walk_ppa;
      job_in.handle = handle_base_r + HANDLE_W'(alloc_page);
      job_in.ctx = gc_job_ctx_t'{
          kind: JOB_SUMMARY,
          ctx: CONTEXT,
          reserved: '0,
          index: INDEX_W'(alloc_page)
      };
    end else if (retry_go) begin
      job_in.op  = NOP_READ_OOB;
      job_in.ppa = retry_head.ppa;
      job_in.ctx = gc_job_ctx_t'{
          kind: JOB_OOB,
          ctx: CONTEXT,
          reserved: '0,
          index: INDEX_W'(retry_head.attempt)
      };
    end else begin
      job_in.op  = NOP_READ_OOB;
      job_in.ppa = oob_ppa;
      job_in.ctx = gc_job_ctx_t'{kind: JOB_OOB, ctx: CONTEXT, reserved: '0, index: '0};
    end
  end

  assign job_push = erase_go || sum_go || oob_go || retry_go;

  mft_fifo #(
      .WIDTH($bits(sched_job_t)),
      .DEPTH(2)
  ) u_job_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(job_push),
      .o_ready(job_room),
      .i_data (job_in),
      .o_valid(o_job_valid),
      .i_ready(i_job_ready),
      .o_data (o_job),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign o_erase_issued = o_job_valid && i_job_ready && o_job.op == NOP_ERASE;

  // beats split into slots, merged with the oob results
  logic split_busy;
  logic beat_ready;

  mft_gc_split #(
      .BEAT_DEPTH(BEAT_DEPTH),
      .OOB_DEPTH (OOB_DEPTH)
  ) u_split (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(beat_push),
      .o_beat_ready(beat_ready),
      .i_beat      (beat_in),
      .o_beat_count(beat_count),
      .i_oob_valid (oob_good),
      .i_oob       (gc_cand_t'{lba: i_oob_done.lba, ppa: i_oob_done_ppa}),
      .o_oob_pop   (oob_pop),
      .o_cand_valid(o_cand_valid),
      .i_cand_ready(i_cand_ready),
      .o_cand      (o_cand),
      .o_busy      (split_busy)
  );

  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_oob_done};

  assign o_busy = state_r != S_IDLE || page_used_r != '0 || beats_out_r != '0 || item_valid ||
      oob_active_r || oob_credit_r != CREDIT_W'(OOB_DEPTH) || split_busy || o_job_valid ||
      o_mem_rd_req_valid;

  // checks
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == S_IDLE);
  a_blk_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_blk_rsp_valid |-> state_r == S_BLK_WAIT);
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_push |-> beat_ready);
  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_rd_rsp_valid |-> beats_out_r != '0 && tag_busy_r[rsp_tag]);
  a_tag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_issue |-> !tag_busy_r[tag_free]);
  a_item_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      item_push |-> item_count < ITEM_COUNT_W'(ITEM_DEPTH));
  a_oob_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_oob_done_valid |-> oob_credit_r != CREDIT_W'(OOB_DEPTH));
  a_sum_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sum_done_valid |-> page_used_r[i_sum_done_slot] && !page_done_r[i_sum_done_slot]);
  a_ring_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sum_go || sum_skip) |-> !page_used_r[alloc_page]);
  a_free_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_go |-> !(issue_valid_r && issue_ring_r == free_page));
  a_mem_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      address_valid_r |-> mem_count < MEM_COUNT_W'(MEM_DEPTH));
  a_oob_attempt_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_oob_done_valid |-> i_oob_done_attempt <= OOB_TRY_W'(OOB_RETRIES));
  a_oob_failed_unchecked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_oob_done_valid && i_oob_done_failed |-> !oob_good && (oob_retry ^ oob_skip));
  a_retry_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      oob_retry |-> retry_count < CREDIT_W'(OOB_DEPTH));
  a_retry_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) oob_go |-> !retry_valid);
  a_retry_attempt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retry_go |-> retry_head.attempt != '0 && retry_head.attempt <= OOB_TRY_W'(OOB_RETRIES));

endmodule
