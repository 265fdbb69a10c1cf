module mft_journal_anchor
  import mft_pkg::*;
  import mft_place_pkg::*;
  import mft_journal_ckpt_pkg::*;
#(
    parameter int unsigned BEAT_DEPTH = 4
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // starts after FORMAT and rebuild
    input  logic                      i_format_valid,
    input  logic         [JGEN_W-1:0] i_format_generation,
    input  logic                      i_load_valid,
    input  anchor_load_t              i_load,
    output logic                      o_fail,

    // rebuild generations
    input  logic                i_gen_valid,
    output logic                o_gen_ready,
    input  logic   [JGEN_W-1:0] i_gen_generation,
    input  jpage_t              i_gen_page,
    output logic                o_gen_done,

    // metadata superblocks opened by placement, named once an anchor lists them
    input  logic i_meta_open_valid,
    input  sb_t  i_meta_open_sb,
    output logic o_named_valid,
    output sb_t  o_named_sb,

    // where metadata pages land, for truncation
    input logic        i_trunc_hold,
    input jpage_t      i_oldest_live,
    input jpage_t      i_open_page,
    input logic        i_page_durable_valid,
    input jmeta_done_t i_page_durable,
    input logic        i_ckpt_done_valid,
    input jmeta_done_t i_ckpt_done,

    // anchor slots and their completions
    output logic         o_slot_valid,
    input  logic         i_slot_ready,
    output stream_slot_t o_slot,
    input  logic         i_slot_done_valid,
    input  stream_done_t i_slot_done,

    // erase jobs on SC_JOURNAL
    output logic        o_job_valid,
    input  logic        i_job_ready,
    output sched_job_t  o_job,
    input  logic        i_done_valid,
    output logic        o_done_ready,
    input  sched_done_t i_done,

    // block remap reads
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,

    // anchor page writes
    output logic        o_mem_wr_req_valid,
    input  logic        i_mem_wr_req_ready,
    output mem_wr_req_t o_mem_wr_req,
    input  logic        i_mem_wr_rsp_valid,
    input  mem_wr_rsp_t i_mem_wr_rsp,

    // truncated superblocks into the free pool
    output logic o_free_push_valid,
    input  logic i_free_push_ready,
    output sb_t  o_free_push,

    // erase failures and retirements of truncation, to the error handler
    output logic          o_report_valid,
    input  logic          i_report_ready,
    output erase_report_t o_report,

    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log,

    output logic o_busy
);

  localparam int unsigned PLACE_W = $clog2(ANCHOR_PLACES);
  localparam int unsigned PLACE_COUNT_W = PLACE_W + 1;
  localparam int unsigned BEAT_W = $clog2(ANCHOR_BEATS);
  localparam int unsigned WRITES_W = 8;
  localparam int unsigned ENTRY_BITS = 16;
  localparam logic [SCHED_CTX_W-1:0] ANCHOR_CTX = {1'b1, {(SCHED_CTX_W - 1) {1'b0}}};
  localparam logic [MEM_TAG_W-1:0] ANCHOR_WR_TAG = 8'h81;
  localparam logic [MEM_TAG_W-1:0] BLOCKS_RD_TAG = 8'hC1;
  localparam logic [MEM_TAG_W-1:0] ROW_RD_TAG = 8'hC2;
  localparam int unsigned LIST_W = $clog2(ANCHOR_LIST_DEPTH);
  localparam int unsigned ROW_BEATS = 32;
  localparam int unsigned ROW_BEAT_W = $clog2(ROW_BEATS);
  localparam int unsigned LANES = AXI_DATA_W / ENTRY_BITS;
  localparam int unsigned GATHER = AXI_DATA_W / 32;

  typedef logic [PLACE_W-1:0] place_t;
  typedef logic [PLACE_COUNT_W-1:0] count_t;

  typedef enum logic [2:0] {
    AN_OFF,
    AN_BLOCKS,
    AN_IDLE,
    AN_ERASE,
    AN_WRITE,
    AN_SLOT,
    AN_PROGRAM,
    AN_NOTIFY
  } anchor_state_e;

  anchor_state_e state_r;

  // generation list and chain, circular, oldest at the head
  logic [JGEN_W-1:0] gen_generation_r[ANCHOR_PLACES];
  jpage_t gen_page_r[ANCHOR_PLACES];
  place_t gen_head_r;
  count_t gen_count_r;
  sb_t chain_sb_r[ANCHOR_PLACES];
  jpage_t chain_stamp_r[ANCHOR_PLACES];
  place_t chain_head_r;
  count_t chain_count_r;
  place_t fill_r;
  place_t gen_tail;
  place_t chain_tail;
  place_t gen_second;

  assign gen_tail   = gen_head_r + place_t'(gen_count_r);
  assign chain_tail = chain_head_r + place_t'(chain_count_r);
  assign gen_second = gen_head_r + 1'b1;

  // position of the next record
  logic [BLOCK_W-1:0] block_r[2];
  logic block_index_r;
  logic [PAGE_W-1:0] page_r;
  logic need_erase_r;
  logic [31:0] number_r;
  logic [1:0] block_failed_r;
  logic [1:0] blocks_marked;
  logic other_failed;
  logic dead_r;

  assign other_failed = block_failed_r[!block_index_r];

  // changes waiting for a record, and what the record in flight will confirm
  logic dirty_r;
  logic gen_pending_r;
  logic gen_in_record_r;
  logic trunc_pending_r;
  logic trunc_in_record_r;
  sb_t trunc_sb_r;
  logic handoff_r;
  place_t named_ptr_r;
  place_t named_end_r;
  place_t record_tail_r;
  jpage_t oldest_r;

  // metadata superblock opens wait here for the idle state
  logic open_valid;
  logic open_take;
  sb_t open_sb;
  logic open_room;

  mft_fifo #(
      .WIDTH(SB_W),
      .DEPTH(4)
  ) u_open (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_meta_open_valid),
      .o_ready(open_room),
      .i_data (i_meta_open_sb),
      .o_valid(open_valid),
      .i_ready(open_take),
      .o_data (open_sb),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // one change per idle cycle, a record once none is left
  logic   trunc_engine_ready;
  logic   trunc_ok;
  logic   gen_take;
  logic   prune;
  logic   record_start;
  logic   record_done;
  logic   write_done;
  logic   erase_done;
  logic   erase_failed;
  logic   record_failed;
  logic   blocks_done;
  logic   blocks_ok;
  logic   wl_last;
  logic   move_fill;
  place_t fill_next;
  jpage_t load_stamp_r;
  logic   write_error_r;
  logic   anchor_rd_go;
  logic   anchor_job_go;

  logic row_busy_r;
  logic list_room;

  // A generation with the newest one's first page replaces it, since the newest then covers no
  // page. Any other generation needs a free place, or the rebuild is refused.
  logic gen_merge;
  logic gen_refused;

  assign o_gen_ready = state_r == AN_IDLE && !gen_pending_r;
  assign gen_take = i_gen_valid && o_gen_ready;
  assign gen_merge = gen_count_r != '0 && gen_page_r[gen_tail-1'b1] == i_gen_page;
  assign gen_refused = gen_take && !gen_merge && gen_count_r == count_t'(ANCHOR_PLACES);
  assign open_take = state_r == AN_IDLE && open_valid && !gen_take && !row_busy_r && list_room &&
      chain_count_r != count_t'(ANCHOR_PLACES);
  assign trunc_ok = state_r == AN_IDLE && !row_busy_r && !gen_take && !open_take && !trunc_pending_r &&
      !handoff_r && trunc_engine_ready && !i_trunc_hold && chain_count_r >= count_t'(2) &&
      fill_r != chain_head_r &&
      chain_stamp_r[chain_head_r] <= i_oldest_live;
  assign prune = state_r == AN_IDLE && gen_count_r >= count_t'(2) &&
      gen_page_r[gen_second] <= i_oldest_live && !gen_take && !(trunc_ok || open_take);
  assign record_start = state_r == AN_IDLE && dirty_r && !row_busy_r && !gen_take && !open_take &&
      !trunc_ok && !prune;
  assign wl_last = 12'(page_r) + 12'd6 > 12'(i_cfg.pages);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= AN_OFF;
      gen_head_r <= '0;
      gen_count_r <= '0;
      chain_head_r <= '0;
      chain_count_r <= '0;
      fill_r <= '0;
      block_index_r <= 1'b0;
      page_r <= '0;
      need_erase_r <= 1'b1;
      number_r <= '0;
      block_failed_r <= '0;
      dirty_r <= 1'b0;
      gen_pending_r <= 1'b0;
      gen_in_record_r <= 1'b0;
      trunc_pending_r <= 1'b0;
      trunc_in_record_r <= 1'b0;
      handoff_r <= 1'b0;
      named_ptr_r <= '0;
      named_end_r <= '0;
    end else begin
      case (state_r)
        AN_BLOCKS: begin
          if (blocks_done) begin
            state_r <= blocks_ok && blocks_marked != 2'b11 ? AN_IDLE : AN_OFF;
            block_failed_r <= blocks_marked;
            if (blocks_marked[block_index_r]) begin
              block_index_r <= !block_index_r;
            end
          end
        end
        AN_IDLE: begin
          if (gen_take && gen_merge) begin
            gen_generation_r[gen_tail-1'b1] <= i_gen_generation;
            gen_pending_r <= 1'b1;
            dirty_r <= 1'b1;
          end else if (gen_refused) begin
            state_r <= AN_OFF;
          end else if (gen_take) begin
            gen_generation_r[gen_tail] <= i_gen_generation;
            gen_page_r[gen_tail] <= i_gen_page;
            gen_count_r <= gen_count_r + 1'b1;
            gen_pending_r <= 1'b1;
            dirty_r <= 1'b1;
          end else if (open_take) begin
            chain_sb_r[chain_tail] <= open_sb;
            chain_count_r <= chain_count_r + 1'b1;
            if (chain_count_r == '0) begin
              fill_r <= chain_tail;
            end
            dirty_r <= 1'b1;
          end else if (trunc_ok) begin
            trunc_sb_r <= chain_sb_r[chain_head_r];
            chain_head_r <= chain_head_r + 1'b1;
            chain_count_r <= chain_count_r - 1'b1;
            trunc_pending_r <= 1'b1;
            dirty_r <= 1'b1;
          end else if (prune) begin
            gen_head_r  <= gen_second;
            gen_count_r <= gen_count_r - 1'b1;
          end else if (record_start) begin
            state_r <= need_erase_r ? AN_ERASE : AN_WRITE;
            dirty_r <= 1'b0;
            gen_in_record_r <= gen_pending_r;
            gen_pending_r <= 1'b0;
            trunc_in_record_r <= trunc_pending_r;
            trunc_pending_r <= 1'b0;
            record_tail_r <= chain_tail;
            oldest_r <= i_oldest_live;
          end
        end
        AN_ERASE: begin
          if (erase_done && !erase_failed) begin
            state_r <= AN_WRITE;
            need_erase_r <= 1'b0;
          end else if (erase_done) begin
            block_failed_r[block_index_r] <= 1'b1;
            if (other_failed) begin
              state_r <= AN_OFF;
            end else begin
              block_index_r <= !block_index_r;
            end
          end
        end
        AN_WRITE: begin
          if (write_done && !write_error_r) begin
            state_r <= AN_SLOT;
          end
        end
        AN_SLOT: begin
          if (o_slot_valid && i_slot_ready) begin
            state_r <= AN_PROGRAM;
          end
        end
        AN_PROGRAM: begin
          if (record_done) begin
            state_r <= AN_NOTIFY;
            number_r <= number_r + 1'b1;
            named_end_r <= record_tail_r;
            if (trunc_in_record_r) begin
              handoff_r <= 1'b1;
            end
            if (wl_last) begin
              page_r <= '0;
              block_index_r <= block_index_r ^ !other_failed;
              need_erase_r <= 1'b1;
            end else begin
              page_r <= page_r + PAGE_W'(PAGES_PER_WORDLINE);
            end
          end else if (record_failed) begin
            block_failed_r[block_index_r] <= 1'b1;
            page_r <= '0;
            need_erase_r <= 1'b1;
            if (other_failed) begin
              state_r <= AN_OFF;
            end else begin
              state_r <= AN_ERASE;
              block_index_r <= !block_index_r;
            end
          end
        end
        AN_NOTIFY: begin
          if (named_ptr_r == named_end_r) begin
            state_r <= AN_IDLE;
          end else begin
            named_ptr_r <= named_ptr_r + 1'b1;
          end
        end
        default: begin
        end
      endcase

      if (handoff_r && trunc_engine_ready) begin
        handoff_r <= 1'b0;
      end

      // where pages land: a page in the next superblock of the chain moves the fill point
      if (i_page_durable_valid || i_ckpt_done_valid) begin
        if (move_fill) begin
          fill_r <= fill_next;
        end
      end

      // FORMAT empties both lists. The first record goes to block A after its erase, and its
      // generation done pulse ends FORMAT.
      if (i_format_valid) begin
        state_r <= AN_BLOCKS;
        gen_generation_r[0] <= i_format_generation;
        gen_page_r[0] <= '0;
        gen_head_r <= '0;
        gen_count_r <= count_t'(1);
        chain_head_r <= '0;
        chain_count_r <= '0;
        fill_r <= '0;
        block_index_r <= 1'b0;
        page_r <= '0;
        need_erase_r <= 1'b1;
        number_r <= '0;
        block_failed_r <= '0;
        dirty_r <= 1'b1;
        gen_pending_r <= 1'b1;
        trunc_pending_r <= 1'b0;
        handoff_r <= 1'b0;
        named_ptr_r <= '0;
        named_end_r <= '0;
      end

      // rebuild loads the newest record, and the next record goes to the other block
      if (i_load_valid) begin
        case (i_load.kind)
          LOAD_STATE: begin
            state_r <= AN_BLOCKS;
            gen_head_r <= '0;
            gen_count_r <= '0;
            chain_head_r <= '0;
            chain_count_r <= '0;
            fill_r <= '0;
            block_index_r <= !i_load.block;
            page_r <= '0;
            need_erase_r <= 1'b1;
            number_r <= i_load.number;
            block_failed_r <= '0;
            dirty_r <= 1'b0;
            gen_pending_r <= 1'b0;
            trunc_pending_r <= 1'b0;
            handoff_r <= 1'b0;
            named_ptr_r <= '0;
            named_end_r <= '0;
          end
          LOAD_GENERATION: begin
            gen_generation_r[gen_tail] <= i_load.generation;
            gen_page_r[gen_tail] <= i_load.page;
            gen_count_r <= gen_count_r + 1'b1;
          end
          LOAD_CHAIN: begin
            chain_sb_r[chain_tail] <= i_load.sb;
            chain_count_r <= chain_count_r + 1'b1;
            fill_r <= chain_tail;
            named_ptr_r <= chain_tail + 1'b1;
            named_end_r <= chain_tail + 1'b1;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Entries loaded by rebuild hold no page of the new generation, so their stamp is at most its
  // first page. Rebuild gives its own stamp for an entry placed before the first copy of its newest
  // completed round (block set). Every other entry takes that first page, or one above the J of
  // the rebuild when the page equals it, so that no such superblock is truncated before the
  // snapshot of a round names it.

  always_ff @(posedge i_clk) begin
    if (i_load_valid && i_load.kind == LOAD_STATE) begin
      load_stamp_r <= i_load.page;
    end
  end

  // A journal page stamps its superblock with its number plus one, and a checkpoint page with the
  // open page plus one when it completes, so a superblock may go once its stamp is at most the
  // oldest J. A page on a block of another superblock moves the fill point one place on. Pages on
  // spare blocks count for the fill point, which can only make a stamp larger.
  jpage_t stamp_in;
  ppa_t   done_ppa;

  assign fill_next = fill_r + 1'b1;
  assign done_ppa = i_page_durable_valid ? i_page_durable.ppa : i_ckpt_done.ppa;
  assign move_fill = (fill_next - chain_head_r) < place_t'(chain_count_r) &&
      chain_count_r != '0 && done_ppa.block != chain_sb_r[fill_r] &&
      {1'b0, done_ppa.block} < i_cfg.superblocks;

  always_comb begin
    stamp_in = i_open_page + 1'b1;
    if (i_page_durable_valid && i_page_durable.aux + 1'b1 > stamp_in) begin
      stamp_in = i_page_durable.aux + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_page_durable_valid || i_ckpt_done_valid) begin
      chain_stamp_r[move_fill?fill_next : fill_r] <= stamp_in;
    end
    if (open_take) begin
      chain_stamp_r[chain_tail] <= '0;
    end
    if (i_load_valid && i_load.kind == LOAD_CHAIN) begin
      if (i_load.block) begin
        chain_stamp_r[chain_tail] <= i_load.page;
      end else begin
        chain_stamp_r[chain_tail] <= load_stamp_r > i_oldest_live ? load_stamp_r :
            i_oldest_live + 1'b1;
      end
    end
  end

  // replaced-plane list, in chain order, with the count of each chain place
  typedef logic [LIST_W-1:0] list_ptr_t;
  typedef logic [ANCHOR_REPLACED_W-1:0] list_count_t;

  list_ptr_t list_head_r;
  list_count_t list_count_r;
  list_count_t place_count_r[ANCHOR_PLACES];
  logic [10:0] planes_r;
  logic list_wr_en;
  anchor_replaced_t list_wr_data;
  logic list_rd_en;
  list_ptr_t list_rd_addr;
  anchor_replaced_t list_rd_data;

  always_ff @(posedge i_clk) begin
    planes_r <= 11'(i_cfg.channels) * 11'(i_cfg.dies) * 11'(PLANES_PER_DIE);
  end

  assign list_room = 11'(list_count_r) + planes_r <= 11'(ANCHOR_REPLACED);

  mft_ram_1r1w #(
      .WIDTH($bits(anchor_replaced_t)),
      .DEPTH(ANCHOR_LIST_DEPTH)
  ) u_list (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (list_rd_en),
      .i_rd_addr(list_rd_addr),
      .o_rd_data(list_rd_data),
      .i_wr_en  (list_wr_en),
      .i_wr_addr(list_head_r + list_ptr_t'(list_count_r)),
      .i_wr_data(list_wr_data)
  );

  // remap row of a superblock joining the chain, one beat at a time
  typedef enum logic [1:0] {
    ROW_SEND,
    ROW_WAIT,
    ROW_MASK,
    ROW_DRAIN
  } row_state_e;

  row_state_e row_state_r;
  sb_t row_sb_r;
  place_t row_place_r;
  logic [ROW_BEAT_W-1:0] row_beat_r;
  logic [AXI_DATA_W-1:0] row_data_r;
  logic [LANES-1:0] row_mask_r;
  logic [LANES-1:0] row_listed;
  logic [LANES-1:0][ENTRY_BITS-1:0] row_named;
  logic [$clog2(LANES)-1:0] row_lane;
  logic row_beat_used;
  logic row_beat_last;
  logic row_rd_valid;
  logic row_rd_rsp;
  logic [AXI_ADDR_W-1:0] remap_base_r;
  logic [AXI_ADDR_W-1:0] row_addr;
  logic row_append;
  logic load_append;

  assign row_beat_used = {1'b0, row_beat_r[ROW_BEAT_W-1:1]} < i_cfg.channels &&
      (!row_beat_r[0] || i_cfg.dies > 4'd4);
  assign row_beat_last = row_beat_r == ROW_BEAT_W'(ROW_BEATS - 1);
  assign row_rd_valid = row_busy_r && row_state_r == ROW_SEND && row_beat_used;
  assign row_addr = remap_base_r + AXI_ADDR_W'({row_sb_r, row_beat_r, 5'h00});

  // A grown bad entry still names its block, so it is compared and listed without its mark.
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      row_named[i] = row_data_r[ENTRY_BITS*i+14+:2] == 2'b10 ?
          ENTRY_BITS'(row_data_r[ENTRY_BITS*i+:BLOCK_W]) : row_data_r[ENTRY_BITS*i+:ENTRY_BITS];
      row_listed[i] = row_named[i] != ENTRY_BITS'(row_sb_r) &&
          4'({row_beat_r[0], 2'(i / PLANES_PER_DIE)}) < i_cfg.dies;
    end
  end

  always_comb begin
    row_lane = '0;
    for (int i = LANES - 1; i >= 0; i--) begin
      if (row_mask_r[i]) begin
        row_lane = 4'(i);
      end
    end
  end

  assign row_append = row_busy_r && row_state_r == ROW_DRAIN && row_mask_r != '0;
  assign load_append = i_load_valid && i_load.kind == LOAD_REPLACED &&
      count_t'(i_load.number[30:25]) < chain_count_r;
  assign list_wr_en = row_append || load_append;
  assign list_wr_data = load_append ? anchor_replaced_t'(i_load.number) :
      '{
          valid: 1'b1,
          place: 6'(row_place_r),
          plane: {row_beat_r, row_lane},
          block: row_named[row_lane]
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_busy_r <= 1'b0;
      row_state_r <= ROW_SEND;
      list_head_r <= '0;
      list_count_r <= '0;
    end else if (i_format_valid || i_load_valid && i_load.kind == LOAD_STATE) begin
      row_busy_r <= 1'b0;
      row_state_r <= ROW_SEND;
      list_head_r <= '0;
      list_count_r <= '0;
    end else begin
      if (open_take) begin
        row_busy_r <= 1'b1;
        row_state_r <= ROW_SEND;
        row_beat_r <= '0;
      end else if (row_busy_r) begin
        case (row_state_r)
          ROW_SEND: begin
            if (!row_beat_used) begin
              row_beat_r <= row_beat_r + 1'b1;
              row_busy_r <= !row_beat_last;
            end else if (row_rd_valid && anchor_rd_go && i_mem_rd_req_ready) begin
              row_state_r <= ROW_WAIT;
            end
          end
          ROW_WAIT: begin
            // a failed read is sent again, because the record must list every replaced plane
            if (row_rd_rsp) begin
              row_state_r <= i_mem_rd_rsp.resp == AXI_RESP_OKAY ? ROW_MASK : ROW_SEND;
            end
          end
          ROW_MASK: begin
            row_state_r <= ROW_DRAIN;
          end
          default: begin
            if (row_mask_r == '0) begin
              row_state_r <= ROW_SEND;
              row_beat_r <= row_beat_r + 1'b1;
              row_busy_r <= !row_beat_last;
            end
          end
        endcase
      end

      if (trunc_ok) begin
        list_head_r  <= list_head_r + list_ptr_t'(place_count_r[chain_head_r]);
        list_count_r <= list_count_r - place_count_r[chain_head_r];
      end else if (list_wr_en) begin
        list_count_r <= list_count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (open_take) begin
      row_sb_r <= open_sb;
      row_place_r <= chain_tail;
      place_count_r[chain_tail] <= '0;
    end
    if (row_append) begin
      place_count_r[row_place_r] <= place_count_r[row_place_r] + 1'b1;
    end
    if (load_append) begin
      place_count_r[i_load.number[30:25]] <= place_count_r[i_load.number[30:25]] + 1'b1;
    end
    if (i_load_valid && i_load.kind == LOAD_CHAIN) begin
      place_count_r[chain_tail] <= '0;
    end
    remap_base_r <= i_cfg.region_base + {i_cfg.remap_page[AXI_ADDR_W-13:0], 12'h000};
    if (row_rd_rsp && row_state_r == ROW_WAIT) begin
      row_data_r <= i_mem_rd_rsp.data;
    end
    if (row_state_r == ROW_MASK) begin
      row_mask_r <= row_listed;
    end else if (row_append) begin
      row_mask_r[row_lane] <= 1'b0;
    end
  end

  // list beats of the page gather their eight entries first, one a cycle
  logic [GATHER-1:0][31:0] gather_r;
  logic gather_done_r;
  logic list_beat;
  logic [3:0] gather_lane_r;
  logic gather_valid_r;
  logic gather_used_r;
  logic [2:0] gather_slot_r;

  assign o_named_valid = state_r == AN_NOTIFY && named_ptr_r != named_end_r;
  assign o_named_sb = chain_sb_r[named_ptr_r];
  assign o_gen_done = record_done && gen_in_record_r;
  assign o_busy = (state_r != AN_IDLE && state_r != AN_OFF) || dirty_r || handoff_r;

  // anchor blocks from the remap entries of superblock 0 on planes 0 and 1
  logic blocks_sent_r;
  logic [ENTRY_BITS-1:0] entry_a;
  logic [ENTRY_BITS-1:0] entry_b;
  logic anchor_rd_valid;
  logic anchor_rd_rsp;

  assign anchor_rd_valid = state_r == AN_BLOCKS && !blocks_sent_r;
  assign anchor_rd_rsp = i_mem_rd_rsp_valid && i_mem_rd_rsp.tag == BLOCKS_RD_TAG;
  assign entry_a = i_mem_rd_rsp.data[ENTRY_BITS-1:0];
  assign entry_b = i_mem_rd_rsp.data[2*ENTRY_BITS-1:ENTRY_BITS];
  assign blocks_done = state_r == AN_BLOCKS && anchor_rd_rsp;
  assign row_rd_rsp = i_mem_rd_rsp_valid && i_mem_rd_rsp.tag == ROW_RD_TAG;
  assign blocks_ok = i_mem_rd_rsp.resp == AXI_RESP_OKAY && entry_a[ENTRY_BITS-2:BLOCK_W] == '0 &&
      entry_b[ENTRY_BITS-2:BLOCK_W] == '0;
  assign blocks_marked = {entry_b[ENTRY_BITS-1], entry_a[ENTRY_BITS-1]};
  assign o_fail = blocks_done && (!blocks_ok || blocks_marked == 2'b11) || dead_r || gen_refused;

  // both blocks failed, so no record can be written until the next FORMAT or load
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dead_r <= 1'b0;
    end else begin
      dead_r <= (erase_done && erase_failed || record_failed) && other_failed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocks_sent_r <= 1'b0;
    end else if (i_format_valid || i_load_valid && i_load.kind == LOAD_STATE) begin
      blocks_sent_r <= 1'b0;
    end else if (anchor_rd_go && i_mem_rd_req_ready) begin
      blocks_sent_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (blocks_done) begin
      block_r[0] <= entry_a[BLOCK_W-1:0];
      block_r[1] <= entry_b[BLOCK_W-1:0];
    end
  end

  ppa_t record_ppa;

  assign record_ppa = '{
          channel: '0,
          die: '0,
          plane: PLANE_W'(block_index_r),
          block: block_r[block_index_r],
          page: page_r,
          slot: '0
      };

  // erase of the block that takes the next records
  logic erase_sent_r;
  logic anchor_job_valid;
  logic anchor_done;
  sched_job_t anchor_job;

  assign anchor_job_valid = state_r == AN_ERASE && !erase_sent_r;
  assign anchor_job = '{
          cls: CLS_ERASE,
          op: NOP_ERASE,
          ppa: '{
              channel: '0,
              die: '0,
              plane: PLANE_W'(block_index_r),
              block: block_r[block_index_r],
              page: '0,
              slot: '0
          },
          handle: '0,
          group: '0,
          ctx: ANCHOR_CTX
      };
  assign anchor_done = i_done_valid && i_done.ctx[SCHED_CTX_W-1];
  assign erase_done = state_r == AN_ERASE && anchor_done;
  assign erase_failed = i_done.status != CST_CLEAN && i_done.status != CST_CORRECTED;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      erase_sent_r <= 1'b0;
    end else if (anchor_job_go && i_job_ready) begin
      erase_sent_r <= 1'b1;
    end else if (erase_done) begin
      erase_sent_r <= 1'b0;
    end
  end

  // anchor page, built beat by beat with the CRC of beats 0 to 30 in beat 31
  logic [BEAT_W:0] build_r;
  logic stage_valid_r;
  logic [BEAT_W-1:0] stage_beat_r;
  logic [AXI_DATA_W-1:0] stage_data_r;
  logic [31:0] crc_r;
  logic [31:0] crc_next;
  logic [AXI_DATA_W-1:0] beat_data;
  logic [AXI_DATA_W-1:0] push_data;
  logic stage_load;
  logic stage_push;
  logic beat_room;
  logic beat_valid;
  logic [BEAT_W+AXI_DATA_W-1:0] beat_out;
  logic [WRITES_W-1:0] writes_out_r;
  logic [AXI_ADDR_W-1:0] anchor_addr_r;
  handle_t anchor_handle_r;

  always_ff @(posedge i_clk) begin
    anchor_addr_r <= i_cfg.region_base +
        {i_cfg.journal_page[AXI_ADDR_W-13:0] + 28'(ANCHOR_PAGE), 12'h000};
    anchor_handle_r <= i_cfg.region_handle_base + i_cfg.journal_page + ANCHOR_PAGE;
  end

  logic [BEAT_W-1:0] build_beat;
  logic [3:0] gen_row;
  logic [1:0] chain_row;
  logic [3:0][63:0] words;

  assign build_beat = build_r[BEAT_W-1:0];
  assign gen_row = 4'(build_beat - 1'b1);
  assign chain_row = 2'(build_beat - BEAT_W'(17));

  always_comb begin
    words = '0;
    if (build_beat == '0) begin
      words[0] = ANCHOR_MAGIC;
      words[1] = 64'(number_r + 1'b1);
      words[2] = {
        8'h00, 8'(chain_count_r), 8'h00, 1'b0, 7'(gen_count_r), gen_generation_r[gen_tail-1'b1]
      };
      words[3] = {22'd0, list_count_r, 32'(oldest_r)};
    end else if (build_beat <= BEAT_W'(16)) begin
      for (int i = 0; i < 4; i++) begin
        if ({1'b0, gen_row, 2'(i)} < gen_count_r) begin
          words[i] = {
            gen_generation_r[gen_head_r+{gen_row, 2'(i)}], gen_page_r[gen_head_r+{gen_row, 2'(i)}]
          };
        end
      end
    end else if (build_beat <= BEAT_W'(20)) begin
      for (int i = 0; i < 16; i++) begin
        if ({1'b0, chain_row, 4'(i)} < chain_count_r) begin
          words[i/4][16*(i%4)+:16] = {1'b1, 5'h00, chain_sb_r[chain_head_r+{chain_row, 4'(i)}]};
        end
      end
    end else if (list_beat) begin
      words = gather_r;
    end
  end

  assign beat_data = words;

  logic [9:0] gather_base;
  logic gather_go;

  assign gather_base = {build_beat - BEAT_W'(ANCHOR_LIST_BEAT), 3'b000};
  assign list_beat = build_beat >= BEAT_W'(ANCHOR_LIST_BEAT) &&
      build_beat < BEAT_W'(ANCHOR_CRC_BEAT) && gather_base < list_count_r;
  assign gather_go = state_r == AN_WRITE && build_r != (BEAT_W + 1)'(ANCHOR_BEATS) && list_beat &&
      gather_lane_r != 4'(GATHER);
  assign list_rd_en = gather_go;
  assign list_rd_addr = list_head_r + list_ptr_t'(gather_base) + list_ptr_t'(gather_lane_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gather_lane_r  <= '0;
      gather_valid_r <= 1'b0;
      gather_done_r  <= 1'b0;
    end else begin
      gather_valid_r <= gather_go;
      if (state_r != AN_WRITE || stage_load) begin
        gather_lane_r <= '0;
        gather_done_r <= 1'b0;
      end else begin
        if (gather_go) begin
          gather_lane_r <= gather_lane_r + 1'b1;
        end
        if (gather_valid_r && gather_slot_r == 3'(GATHER - 1)) begin
          gather_done_r <= 1'b1;
        end
      end
    end
  end

  // the list keeps the chain place of an entry as it was taken, and the page counts from the head
  always_ff @(posedge i_clk) begin
    if (gather_go) begin
      gather_slot_r <= gather_lane_r[2:0];
      gather_used_r <= gather_base + 10'(gather_lane_r) < list_count_r;
    end
    if (gather_valid_r) begin
      gather_r[gather_slot_r] <= gather_used_r ?
          {list_rd_data.valid, list_rd_data.place - 6'(chain_head_r), list_rd_data.plane,
           list_rd_data.block} : 32'd0;
    end
  end

  assign stage_push = stage_valid_r && beat_room;
  assign stage_load = state_r == AN_WRITE && build_r != (BEAT_W + 1)'(ANCHOR_BEATS) &&
      (!stage_valid_r || stage_push) && (!list_beat || gather_done_r);

  mft_journal_anchor_crc u_crc (
      .i_crc (crc_r),
      .i_data(stage_data_r),
      .o_crc (crc_next)
  );

  always_comb begin
    push_data = stage_data_r;
    if (stage_beat_r == BEAT_W'(ANCHOR_CRC_BEAT)) begin
      push_data[31:0] = ~crc_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      build_r <= '0;
      stage_valid_r <= 1'b0;
      crc_r <= '1;
      writes_out_r <= '0;
      write_error_r <= 1'b0;
    end else begin
      if (record_start || state_r == AN_WRITE && write_done && write_error_r) begin
        build_r <= '0;
        crc_r <= '1;
        write_error_r <= 1'b0;
      end else if (stage_load) begin
        build_r <= build_r + 1'b1;
      end

      if (stage_load) begin
        stage_valid_r <= 1'b1;
      end else if (stage_push) begin
        stage_valid_r <= 1'b0;
      end

      if (stage_push && stage_beat_r < BEAT_W'(ANCHOR_CRC_BEAT)) begin
        crc_r <= crc_next;
      end

      case ({
        beat_valid && i_mem_wr_req_ready, i_mem_wr_rsp_valid
      })
        2'b10:   writes_out_r <= writes_out_r + 1'b1;
        2'b01:   writes_out_r <= writes_out_r - 1'b1;
        default: writes_out_r <= writes_out_r;
      endcase

      if (i_mem_wr_rsp_valid && i_mem_wr_rsp.resp != AXI_RESP_OKAY) begin
        write_error_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_load) begin
      stage_beat_r <= build_r[BEAT_W-1:0];
      stage_data_r <= beat_data;
    end
  end

  mft_fifo #(
      .WIDTH(BEAT_W + AXI_DATA_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beat (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stage_push),
      .o_ready(beat_room),
      .i_data ({stage_beat_r, push_data}),
      .o_valid(beat_valid),
      .i_ready(i_mem_wr_req_ready),
      .o_data (beat_out),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // a failed write builds the page again before it is programmed
  logic write_all_done;

  assign write_all_done = build_r == (BEAT_W + 1)'(ANCHOR_BEATS) && !stage_valid_r &&
      !beat_valid && writes_out_r == '0;
  assign write_done = state_r == AN_WRITE && write_all_done;

  assign o_mem_wr_req_valid = beat_valid;
  assign o_mem_wr_req = '{
          addr: anchor_addr_r + AXI_ADDR_W'({beat_out[BEAT_W+AXI_DATA_W-1:AXI_DATA_W], 5'h00}),
          data: beat_out[AXI_DATA_W-1:0],
          strb: '1,
          tag: ANCHOR_WR_TAG
      };

  // the record, one metadata group of one plane
  assign o_slot_valid = state_r == AN_SLOT;
  assign o_slot = '{
          stream: STREAM_META,
          kind: KIND_ANCHOR,
          lba: number_r + 1'b1,
          handle: anchor_handle_r,
          aux: record_ppa
      };
  assign record_done = state_r == AN_PROGRAM && i_slot_done_valid && !i_slot_done.failed;
  assign record_failed = state_r == AN_PROGRAM && i_slot_done_valid && i_slot_done.failed;

  // truncation engine
  logic trunc_rd_valid;
  logic trunc_rd_ready;
  mem_rd_req_t trunc_rd;
  logic trunc_job_valid;
  logic trunc_job_ready;
  sched_job_t trunc_job;
  logic trunc_log_valid;
  logic trunc_log_ready;
  log_entry_t trunc_log;
  logic trunc_busy;

  mft_journal_anchor_trunc u_trunc (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_sb_valid        (handoff_r),
      .o_sb_ready        (trunc_engine_ready),
      .i_sb              (trunc_sb_r),
      .o_busy            (trunc_busy),
      .o_mem_rd_req_valid(trunc_rd_valid),
      .i_mem_rd_req_ready(trunc_rd_ready),
      .o_mem_rd_req      (trunc_rd),
      .i_mem_rd_rsp_valid(i_mem_rd_rsp_valid && i_mem_rd_rsp.tag != BLOCKS_RD_TAG &&
                          i_mem_rd_rsp.tag != ROW_RD_TAG),
      .i_mem_rd_rsp      (i_mem_rd_rsp),
      .o_job_valid       (trunc_job_valid),
      .i_job_ready       (trunc_job_ready),
      .o_job             (trunc_job),
      .i_done_valid      (i_done_valid && !i_done.ctx[SCHED_CTX_W-1]),
      .i_done            (i_done),
      .o_free_push_valid (o_free_push_valid),
      .i_free_push_ready (i_free_push_ready),
      .o_free_push       (o_free_push),
      .o_report_valid    (o_report_valid),
      .i_report_ready    (i_report_ready),
      .o_report          (o_report),
      .o_log_valid       (trunc_log_valid),
      .i_log_ready       (trunc_log_ready),
      .o_log             (trunc_log)
  );

  // shared ports, the anchor's own requests first unless a truncation request is already shown
  logic trunc_rd_shown_r;
  logic trunc_job_shown_r;

  assign anchor_rd_go  = (anchor_rd_valid || row_rd_valid) && !trunc_rd_shown_r;
  assign anchor_job_go = anchor_job_valid && !trunc_job_shown_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trunc_rd_shown_r  <= 1'b0;
      trunc_job_shown_r <= 1'b0;
    end else begin
      trunc_rd_shown_r  <= trunc_rd_valid && !anchor_rd_go && !i_mem_rd_req_ready;
      trunc_job_shown_r <= trunc_job_valid && !anchor_job_go && !i_job_ready;
    end
  end

  assign o_mem_rd_req_valid = anchor_rd_go || trunc_rd_valid;
  assign o_mem_rd_req = !anchor_rd_go ? trunc_rd : anchor_rd_valid ?
      '{
          addr: i_cfg.region_base + {i_cfg.remap_page[AXI_ADDR_W-13:0], 12'h000},
          tag: BLOCKS_RD_TAG
      }
      : '{addr: row_addr, tag: ROW_RD_TAG};
  assign trunc_rd_ready = i_mem_rd_req_ready && !anchor_rd_go;
  assign o_job_valid = anchor_job_go || trunc_job_valid;
  assign o_job = anchor_job_go ? anchor_job : trunc_job;
  assign trunc_job_ready = i_job_ready && !anchor_job_go;
  assign o_done_ready = 1'b1;

  // error log
  logic anchor_log_valid;
  log_entry_t anchor_log;

  assign anchor_log_valid = erase_done && erase_failed || o_fail;
  assign anchor_log = '{
          code: o_fail ? LOG_FATAL : LOG_ERASE_FAIL,
          source: SRC_JOURNAL,
          info: '0,
          lba: '0,
          ppa: o_fail ? '0 : i_done.ppa
      };

  logic log_merge_valid;
  log_entry_t log_merge;

  assign log_merge_valid = anchor_log_valid || trunc_log_valid;
  assign log_merge = anchor_log_valid ? anchor_log : trunc_log;
  assign trunc_log_ready = !anchor_log_valid;

  mft_fifo #(
      .WIDTH($bits(log_entry_t)),
      .DEPTH(2)
  ) u_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(log_merge_valid),
      .o_ready(),
      .i_data (log_merge),
      .o_valid(o_log_valid),
      .i_ready(i_log_ready),
      .o_data (o_log),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  logic unused_inputs;
  assign unused_inputs = ^{
    i_cfg,
    done_ppa, i_load, i_slot_done, i_page_durable, i_ckpt_done, i_mem_rd_rsp, i_mem_wr_rsp,
    trunc_busy, open_room, i_done
  };

  // checks
  a_open_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_meta_open_valid |-> open_room);
  a_gen_refused_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(gen_refused && blocks_done));
  a_record_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_done_valid |-> state_r == AN_PROGRAM && i_slot_done.aux == AUX_W'(record_ppa) &&
      i_slot_done.kind == KIND_ANCHOR);
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stage_push || beat_room);
  a_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot_valid && !i_slot_ready |=> o_slot_valid && $stable(
      o_slot
  ));
  a_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      o_job
  ));
  a_anchor_erase_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      anchor_done |-> state_r == AN_ERASE && erase_sent_r);
  a_list_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      list_count_r <= list_count_t'(ANCHOR_REPLACED));
  a_list_one_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(trunc_ok && list_wr_en));
  a_row_before_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_busy_r |-> state_r == AN_IDLE);
  a_handoff_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      record_done && trunc_in_record_r |-> !handoff_r);
  a_handoff_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      handoff_r && !trunc_engine_ready |=> handoff_r && $stable(
      trunc_sb_r
  ));
  a_own_stamp_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_valid && i_load.kind == LOAD_CHAIN && i_load.block |-> i_load.page <= load_stamp_r);
  a_no_trunc_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_trunc_hold |-> !trunc_ok);
  a_block_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {AN_ERASE, AN_WRITE, AN_SLOT, AN_PROGRAM} |-> !block_failed_r[block_index_r]);

endmodule
