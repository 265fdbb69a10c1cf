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
    input logic             i_oob_done_ok,
    input oob_t             i_oob_done,
    input ppa_t             i_oob_done_ppa,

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

  typedef enum logic [2:0] {
    S_IDLE,
    S_BLK_REQ,
    S_BLK_WAIT,
    S_ERASE,
    S_DIE,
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

  // summary read walk over the last wordline
  logic [SUM_COUNT_W-1:0] read_slot_r;
  logic [1:0] walk_page_r;
  logic [PLANE_W-1:0] walk_plane_r;
  logic [SLOT_W-1:0] walk_slot_r;
  logic [PLANE_W:0] walk_next;
  logic [SUM_SLOTS-1:0] sum_done_r;
  logic [SUM_SLOTS-1:0] sum_ok_r;
  logic read_pending;
  ppa_t walk_ppa;

  assign walk_next = next_plane(blocks_r.plane_mask, walk_plane_r);
  assign read_pending = state_r == S_DIE && read_slot_r < sum_count_r;
  assign sum_skip = read_pending && walk_page_r == 2'(PAGES_PER_WORDLINE);
  assign sum_go = read_pending && !sum_skip && job_room;
  assign walk_ppa = '{
          channel: die_id[DIE_ID_W-1-:CHANNEL_W],
          die: die_id[DIE_W-1:0],
          plane: walk_plane_r,
          block: blocks_r.block[walk_plane_r],
          page: data_pages_r + PAGE_W'(walk_page_r),
          slot: walk_slot_r
      };

  // erase walk over the present planes
  assign erase_go = state_r == S_ERASE && job_room;

  // staging fetch
  logic [SUM_COUNT_W-1:0] fetch_slot_r;
  logic [BEAT_W-1:0] fetch_beat_r;
  logic [PAGE_W-1:0] fetch_page;
  logic fetch_half;
  logic fetch_ready;
  logic fetch_ok;
  logic fetch_beyond;
  logic fetch_needed;
  logic fetch_issue;
  logic fetch_step;
  logic fetch_item;
  logic fetch_next_slot;
  logic [OUT_W-1:0] beats_out_r;
  logic [BEAT_DEPTH-1:0] tag_busy_r;
  logic [BEAT_TAG_W-1:0] rsp_tag;
  logic [BEAT_TAG_W-1:0] tag_free;
  logic [PAGE_W-1:0] tag_page_r[BEAT_DEPTH];
  logic tag_half_r[BEAT_DEPTH];
  logic [31:0] slot_page_r;
  logic [SUM_COUNT_W-1:0] slot_page_k_r;
  logic [AXI_ADDR_W-1:0] slot_base_r;
  logic [SUM_COUNT_W-1:0] slot_base_k_r;
  logic mem_room;
  logic [OUT_W-1:0] beat_count;
  logic beat_room;
  logic [PAGE_W-1:0] item_last;

  assign fetch_page = {fetch_slot_r[SUM_W-1:0], fetch_beat_r[BEAT_W-1:1]};
  assign fetch_half = fetch_beat_r[0];
  assign fetch_ready = state_r == S_DIE && fetch_slot_r < read_slot_r &&
      sum_done_r[fetch_slot_r[SUM_W-1:0]];
  assign fetch_ok = sum_ok_r[fetch_slot_r[SUM_W-1:0]];
  assign fetch_beyond = fetch_page >= data_pages_r;
  assign fetch_needed = fetch_half ? |blocks_r.plane_mask[3:2] : |blocks_r.plane_mask[1:0];
  assign beat_room = (OUT_W + 1)'(beats_out_r) + (OUT_W + 1)'(beat_count) < (OUT_W + 1)'(BEAT_DEPTH);
  assign fetch_issue = fetch_ready && fetch_ok && !fetch_beyond && fetch_needed && beat_room &&
      mem_room && slot_base_k_r == fetch_slot_r;
  assign fetch_step = fetch_ready && fetch_ok && !fetch_beyond && (fetch_issue || !fetch_needed);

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
  assign item_last = ({fetch_slot_r[SUM_W-1:0], 6'h3F} < data_pages_r) ?
      {fetch_slot_r[SUM_W-1:0], 6'h3F} : data_pages_r - 1'b1;
  assign fetch_item = fetch_ready && !fetch_ok && !rsp_error &&
      (ITEM_COUNT_W + 1)'(item_count) + (ITEM_COUNT_W + 1)'(beats_out_r) <
      (ITEM_COUNT_W + 1)'(ITEM_DEPTH - 1);
  assign fetch_next_slot = (fetch_ready && fetch_ok && fetch_beyond) || fetch_item ||
      (fetch_step && fetch_beat_r == BEAT_W'(STAGE_BEATS - 1));

  // fetch addresses, two stages behind the slot pointer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_page_k_r <= '1;
      slot_base_k_r <= '1;
    end else begin
      slot_page_k_r <= fetch_slot_r;
      slot_base_k_r <= slot_page_k_r;
    end
  end

  always_ff @(posedge i_clk) begin
    slot_page_r <= page_base_r + 32'(fetch_slot_r[SUM_W-1:0]);
    slot_base_r <= i_cfg.region_base + AXI_ADDR_W'({slot_page_r, 12'h000});
  end

  // die walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      erase_r <= 1'b0;
      channel_r <= '0;
      die_r <= '0;
      read_slot_r <= '0;
      fetch_slot_r <= '0;
      fetch_beat_r <= '0;
      walk_page_r <= '0;
      walk_plane_r <= '0;
      walk_slot_r <= '0;
      sum_done_r <= '0;
      sum_ok_r <= '0;
    end else begin
      case (state_r)
        S_IDLE: begin
          if (i_start) begin
            state_r   <= S_BLK_REQ;
            erase_r   <= i_erase;
            channel_r <= '0;
            die_r     <= '0;
          end
        end
        S_BLK_REQ: begin
          if (i_blk_req_ready) begin
            state_r <= S_BLK_WAIT;
          end
        end
        S_BLK_WAIT: begin
          if (i_blk_rsp_valid) begin
            walk_page_r  <= '0;
            walk_plane_r <= first_plane(i_blk_rsp.plane_mask);
            walk_slot_r  <= '0;
            read_slot_r  <= '0;
            fetch_slot_r <= '0;
            fetch_beat_r <= '0;
            sum_done_r   <= '0;
            sum_ok_r     <= '0;
            if (i_blk_rsp.plane_mask == '0) begin
              state_r <= S_NEXT;
            end else begin
              state_r <= erase_r ? S_ERASE : S_DIE;
            end
          end
        end
        S_ERASE: begin
          if (erase_go) begin
            walk_plane_r <= walk_next[PLANE_W-1:0];
            if (walk_next[PLANE_W]) begin
              state_r <= S_NEXT;
            end
          end
        end
        S_DIE: begin
          // summary reads
          if (sum_skip) begin
            read_slot_r <= read_slot_r + 1'b1;
          end else if (sum_go) begin
            read_slot_r <= read_slot_r + 1'b1;
            walk_slot_r <= walk_slot_r + 1'b1;
            if (walk_slot_r == SLOT_W'(SLOTS_PER_PAGE - 1)) begin
              walk_plane_r <= walk_next[PLANE_W-1:0];
              if (walk_next[PLANE_W]) begin
                walk_page_r <= walk_page_r + 1'b1;
              end
            end
          end

          // staging fetch
          if (fetch_next_slot) begin
            fetch_slot_r <= fetch_slot_r + 1'b1;
            fetch_beat_r <= '0;
          end else if (fetch_step) begin
            fetch_beat_r <= fetch_beat_r + 1'b1;
          end

          if (fetch_slot_r == sum_count_r && beats_out_r == '0 && !item_valid &&
              !oob_active_r && !item_push) begin
            state_r <= S_NEXT;
          end
        end
        S_NEXT: begin
          if (last_die) begin
            state_r <= S_IDLE;
          end else begin
            state_r <= S_BLK_REQ;
            if (channel_r == CHANNEL_W'(i_cfg.channels - 1'b1)) begin
              channel_r <= '0;
              die_r     <= die_r + 1'b1;
            end else begin
              channel_r <= channel_r + 1'b1;
            end
          end
        end
        default: state_r <= S_IDLE;
      endcase

      // summary read results
      if (i_sum_done_valid) begin
        sum_done_r[i_sum_done_slot] <= 1'b1;
        sum_ok_r[i_sum_done_slot]   <= i_sum_done_ok;
      end
      if (sum_skip) begin
        sum_done_r[read_slot_r[SUM_W-1:0]] <= 1'b1;
        sum_ok_r[read_slot_r[SUM_W-1:0]]   <= 1'b0;
      end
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

  // beats in flight, each tag remembers its page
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
    end
  end

  mft_fifo #(
      .WIDTH($bits(mem_rd_req_t)),
      .DEPTH(2)
  ) u_mem_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fetch_issue),
      .o_ready(mem_room),
      .i_data(mem_rd_req_t
'{
          addr: slot_base_r | AXI_ADDR_W'({fetch_beat_r, 5'h00}),
          tag: {CONTEXT, (MEM_TAG_W - 1)'(tag_free)}
      }
      ),
      .o_valid(o_mem_rd_req_valid),
      .i_ready(i_mem_rd_req_ready),
      .o_data(o_mem_rd_req),
      .o_count(),
      .o_empty(),
      .o_full()
  );

  // returned beats
  logic [PAGE_W-1:0] rsp_page;
  logic rsp_half;
  logic beat_push;
  gc_beat_t beat_in;

  assign rsp_tag   = i_mem_rd_rsp.tag[BEAT_TAG_W-1:0];
  assign rsp_page  = tag_page_r[rsp_tag];
  assign rsp_half  = tag_half_r[rsp_tag];
  assign beat_push = i_mem_rd_rsp_valid && !rsp_error;

  always_comb begin
    beat_in.data = i_mem_rd_rsp.data;
    beat_in.die_id = die_id;
    beat_in.page = rsp_page;
    beat_in.half = rsp_half;
    beat_in.block[0] = blocks_r.block[{rsp_half, 1'b0}];
    beat_in.block[1] = blocks_r.block[{rsp_half, 1'b1}];
    for (int w = 0; w < BEAT_WORDS; w++) begin
      beat_in.mask[w] = i_mem_rd_rsp.data[32*w+:32] < i_cfg.max_lba &&
          blocks_r.plane_mask[{rsp_half, w[2]}];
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
      item_in.mask = blocks_r.plane_mask & (rsp_half ? 4'b1100 : 4'b0011);
    end else if (fetch_item) begin
      item_push = 1'b1;
      item_in.first = {fetch_slot_r[SUM_W-1:0], 6'h00};
      item_in.last = item_last;
      item_in.mask = blocks_r.plane_mask;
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
  logic [PLANE_W-1:0] oob_plane_r;
  logic [SLOT_W-1:0] oob_slot_r;
  logic [PLANE_W:0] oob_next;
  logic [CREDIT_W-1:0] oob_credit_r;
  ppa_t oob_ppa;

  assign item_pop = item_valid && !oob_active_r;
  assign oob_next = next_plane(oob_mask_r, oob_plane_r);
  assign oob_go = oob_active_r && oob_credit_r != '0 && job_room && !sum_go && !erase_go;
  assign oob_ppa = '{
          channel: die_id[DIE_ID_W-1-:CHANNEL_W],
          die: die_id[DIE_W-1:0],
          plane: oob_plane_r,
          block: blocks_r.block[oob_plane_r],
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

  assign oob_good = i_oob_done_valid && i_oob_done_ok && i_oob_done.kind == KIND_DATA &&
      i_oob_done.lba < i_cfg.max_lba;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oob_credit_r <= CREDIT_W'(OOB_DEPTH);
    end else begin
      oob_credit_r <= oob_credit_r - CREDIT_W'(oob_go) +
          CREDIT_W'(i_oob_done_valid && !oob_good) + CREDIT_W'(oob_pop);
    end
  end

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
          plane: walk_plane_r,
          block: blocks_r.block[walk_plane_r],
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
      job_in.handle = handle_base_r + HANDLE_W'(read_slot_r[SUM_W-1:0]);
      job_in.ctx = gc_job_ctx_t'{
          kind: JOB_SUMMARY,
          ctx: CONTEXT,
          reserved: '0,
          index: INDEX_W'(read_slot_r[SUM_W-1:0])
      };
    end else begin
      job_in.op  = NOP_READ_OOB;
      job_in.ppa = oob_ppa;
      job_in.ctx = gc_job_ctx_t'{kind: JOB_OOB, ctx: CONTEXT, reserved: '0, index: '0};
    end
  end

  assign job_push = erase_go || sum_go || oob_go;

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

  assign o_busy = state_r != S_IDLE || beats_out_r != '0 || item_valid || oob_active_r ||
      oob_credit_r != CREDIT_W'(OOB_DEPTH) || split_busy || o_job_valid || o_mem_rd_req_valid;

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
      i_sum_done_valid |-> state_r == S_DIE && !sum_done_r[i_sum_done_slot]);
  a_walk_in_wordline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sum_go |-> walk_page_r < 2'(PAGES_PER_WORDLINE));

endmodule
