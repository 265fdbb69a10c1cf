module mft_blkmgr_lists
  import mft_pkg::*;
#(
    parameter  int unsigned LIST_SLOTS  = 12,
    parameter  int unsigned VALID_W     = 24,
    localparam int unsigned LIST_SLOT_W = $clog2(LIST_SLOTS)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,
    input logic     i_sweep,

    // list loads for allocations and victim claims
    input  logic               i_alloc_load_valid,
    output logic               o_alloc_load_ready,
    input  sb_t                i_alloc_load_sb,
    output logic               o_alloc_loaded,
    input  logic               i_claim_load_valid,
    output logic               o_claim_load_ready,
    input  sb_t                i_claim_load_sb,
    output logic               o_claim_loaded,
    output logic [VALID_W-1:0] o_loaded_capacity,

    // lists no longer needed
    input logic i_release_valid,
    input sb_t  i_release_sb,

    // capacity of a loaded list
    input  sb_t                i_capacity_sb,
    output logic [VALID_W-1:0] o_capacity,

    // block lists of placement
    input  logic        i_blk_req_valid,
    output logic        o_blk_req_ready,
    input  sb_t         i_blk_req_sb,
    input  die_id_t     i_blk_req_die,
    output logic        o_blk_rsp_valid,
    output die_blocks_t o_blk_rsp,

    // block lists of the collector
    input  logic        i_gc_blk_req_valid,
    output logic        o_gc_blk_req_ready,
    input  sb_t         i_gc_blk_req_sb,
    input  die_id_t     i_gc_blk_req_die,
    output logic        o_gc_blk_rsp_valid,
    output die_blocks_t o_gc_blk_rsp,

    // grown bad planes of loaded lists
    input  logic       i_grown_valid,
    output logic       o_grown_ready,
    input  grown_bad_t i_grown,

    // block remap entry writes of the error handler
    input  logic      i_remap_wr_valid,
    output logic      o_remap_wr_ready,
    input  remap_wr_t i_remap_wr,

    // grown bad and retired blocks, once their remap entry is written
    output logic    o_jevent_valid,
    input  logic    i_jevent_ready,
    output jevent_t o_jevent,

    // block remap reads and writes
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,

    // failed remap reads
    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log,
    output logic        o_mem_wr_req_valid,
    input  logic        i_mem_wr_req_ready,
    output mem_wr_req_t o_mem_wr_req,
    input  logic        i_mem_wr_rsp_valid,
    input  mem_wr_rsp_t i_mem_wr_rsp
);

  localparam int unsigned ENTRY_BITS = 16;
  localparam int unsigned BEAT_ENTRIES = AXI_DATA_W / ENTRY_BITS;
  localparam int unsigned BEATS = NUM_PLANES / BEAT_ENTRIES;
  localparam int unsigned BEAT_W = $clog2(BEATS);
  localparam int unsigned BEAT_DIES = BEAT_ENTRIES / PLANES_PER_DIE;
  localparam int unsigned BEAT_DIE_W = $clog2(BEAT_DIES);
  localparam int unsigned DEPTH = LIST_SLOTS * BEATS;
  localparam int unsigned PRESENT_W = $clog2(NUM_PLANES + 1);
  localparam int unsigned SB_BYTES_W = $clog2(NUM_PLANES * ENTRY_BITS / 8);
  localparam int unsigned BEAT_BYTES_W = $clog2(AXI_DATA_W / 8);
  localparam int unsigned PAGE_BYTES_W = 12;

  typedef struct packed {
    logic               present;
    logic [BLOCK_W-1:0] block;
  } plane_entry_t;

  typedef plane_entry_t [BEAT_ENTRIES-1:0] beat_entry_t;
  typedef logic [VALID_W-1:0] count_t;

  // list slots
  logic [LIST_SLOTS-1:0] slot_used_r;
  logic [LIST_SLOTS-1:0] slot_loaded_r;
  sb_t [LIST_SLOTS-1:0] slot_sb_r;
  count_t [LIST_SLOTS-1:0] slot_capacity_r;
  logic free_found;
  logic [LIST_SLOT_W-1:0] free_slot;

  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int s = LIST_SLOTS - 1; s >= 0; s--) begin
      if (!slot_used_r[s]) begin
        free_found = 1'b1;
        free_slot  = LIST_SLOT_W'(s);
      end
    end
  end

  always_comb begin
    o_capacity = '0;
    for (int s = 0; s < LIST_SLOTS; s++) begin
      if (slot_loaded_r[s] && slot_sb_r[s] == i_capacity_sb) begin
        o_capacity = slot_capacity_r[s];
      end
    end
  end

  // a superblock is loaded into one slot at most
  logic load_duplicate;

  always_comb begin
    load_duplicate = 1'b0;
    for (int s = 0; s < LIST_SLOTS; s++) begin
      if (slot_used_r[s] &&
          slot_sb_r[s] == (i_alloc_load_valid ? i_alloc_load_sb : i_claim_load_sb)) begin
        load_duplicate = 1'b1;
      end
    end
  end

  // loader, one list at a time
  typedef enum logic [2:0] {
    LOAD_IDLE,
    LOAD_ISSUE,
    LOAD_DRAIN,
    LOAD_SCALE,
    LOAD_DONE
  } load_state_e;

  load_state_e load_state_r;
  logic load_take;
  logic load_claim_r;
  logic [LIST_SLOT_W-1:0] load_slot_r;
  sb_t load_sb_r;
  logic [AXI_ADDR_W-1:0] remap_base_r;
  logic [AXI_ADDR_W-1:SB_BYTES_W] load_base_r;
  logic [BEAT_W:0] beat_r;
  logic [BEAT_W:0] pending_r;
  logic beat_needed;
  logic beat_step;
  logic issue;
  logic [PRESENT_W-1:0] present_r;
  logic [BEAT_ENTRIES-1:0] beat_present_r;
  logic beat_present_valid_r;
  count_t capacity_r;
  logic [PAGE_W-1:0] data_pages;
  logic remap_wr_busy_r;

  assign load_take = load_state_r == LOAD_IDLE && free_found && !i_sweep && !i_grown_valid &&
      !remap_wr_busy_r && !i_remap_wr_valid && (i_alloc_load_valid || i_claim_load_valid);
  assign o_alloc_load_ready = load_take;
  assign o_claim_load_ready = load_take && !i_alloc_load_valid;

  // a beat holds four dies of one channel
  assign beat_needed = 5'(beat_r[BEAT_W-1:1]) < i_cfg.channels &&
      (!beat_r[0] || i_cfg.dies > 4'(BEAT_DIES));
  assign beat_step = load_state_r == LOAD_ISSUE && !beat_r[BEAT_W] &&
      (!beat_needed || i_mem_rd_req_ready);
  assign issue = beat_step && beat_needed;
  assign data_pages = i_cfg.pages - PAGE_W'(PAGES_PER_WORDLINE);

  always_ff @(posedge i_clk) begin
    remap_base_r <= i_cfg.region_base + AXI_ADDR_W'({i_cfg.remap_page, PAGE_BYTES_W'(0)});
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_state_r <= LOAD_IDLE;
      beat_r <= '0;
      pending_r <= '0;
      present_r <= '0;
      beat_present_valid_r <= 1'b0;
    end else begin
      beat_present_valid_r <= i_mem_rd_rsp_valid;
      if (beat_present_valid_r) begin
        present_r <= present_r + PRESENT_W'($countones(beat_present_r));
      end
      pending_r <= pending_r + (BEAT_W + 1)'(issue) - (BEAT_W + 1)'(i_mem_rd_rsp_valid);
      case (load_state_r)
        LOAD_IDLE: begin
          if (load_take) begin
            load_state_r <= LOAD_ISSUE;
            beat_r <= '0;
            present_r <= '0;
          end
        end
        LOAD_ISSUE: begin
          if (beat_step) begin
            beat_r <= beat_r + 1'b1;
          end
          if (beat_r[BEAT_W] && pending_r == '0) begin
            load_state_r <= LOAD_DRAIN;
          end
        end
        LOAD_DRAIN: begin
          if (!beat_present_valid_r) begin
            load_state_r <= LOAD_SCALE;
          end
        end
        LOAD_SCALE: load_state_r <= LOAD_DONE;
        default: load_state_r <= LOAD_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_take) begin
      load_claim_r <= !i_alloc_load_valid;
      load_slot_r <= free_slot;
      load_sb_r <= i_alloc_load_valid ? i_alloc_load_sb : i_claim_load_sb;
      load_base_r <= remap_base_r[AXI_ADDR_W-1:SB_BYTES_W] +
          (AXI_ADDR_W - SB_BYTES_W)'(i_alloc_load_valid ? i_alloc_load_sb : i_claim_load_sb);
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_state_r == LOAD_SCALE) begin
      capacity_r <= (VALID_W'(present_r) * VALID_W'(data_pages)) << $clog2(SLOTS_PER_PAGE);
    end
  end

  assign o_mem_rd_req_valid = load_state_r == LOAD_ISSUE && !beat_r[BEAT_W] && beat_needed;
  assign o_mem_rd_req.addr = {load_base_r, beat_r[BEAT_W-1:0], BEAT_BYTES_W'(0)};
  assign o_mem_rd_req.tag = MEM_TAG_W'(beat_r[BEAT_W-1:0]);

  assign o_alloc_loaded = load_state_r == LOAD_DONE && !load_claim_r;
  assign o_claim_loaded = load_state_r == LOAD_DONE && load_claim_r;
  assign o_loaded_capacity = capacity_r;

  // slot table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_used_r   <= '0;
      slot_loaded_r <= '0;
    end else begin
      for (int s = 0; s < LIST_SLOTS; s++) begin
        if (i_release_valid && slot_loaded_r[s] && slot_sb_r[s] == i_release_sb) begin
          slot_used_r[s]   <= 1'b0;
          slot_loaded_r[s] <= 1'b0;
        end
      end
      if (load_take) begin
        slot_used_r[free_slot] <= 1'b1;
      end
      if (load_state_r == LOAD_DONE) begin
        slot_loaded_r[load_slot_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_take) begin
      slot_sb_r[free_slot] <= i_alloc_load_valid ? i_alloc_load_sb : i_claim_load_sb;
    end
    if (load_state_r == LOAD_DONE) begin
      slot_capacity_r[load_slot_r] <= capacity_r;
    end
  end

  // remap beats into the list ram; an entry above the block range or an errored beat is absent
  beat_entry_t beat_entry;
  logic [BEAT_ENTRIES-1:0] beat_grown;
  logic [BEAT_W-1:0] rsp_beat;
  logic rsp_ok;

  assign rsp_beat = i_mem_rd_rsp.tag[BEAT_W-1:0];
  assign rsp_ok   = i_mem_rd_rsp.resp == AXI_RESP_OKAY;

  // A failed remap beat is logged with its address. Responses come at most one a cycle and the
  // register file takes every entry at once, so one register is enough.
  logic log_valid_r;
  log_entry_t log_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r <= 1'b0;
    end else begin
      log_valid_r <= i_mem_rd_rsp_valid && !rsp_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    log_r.code   <= LOG_AXI_ERROR;
    log_r.source <= SRC_BLKMGR;
    log_r.info   <= '0;
    log_r.lba    <= '0;
    log_r.ppa    <= 32'({load_base_r, rsp_beat, BEAT_BYTES_W'(0)});
  end

  assign o_log_valid = log_valid_r;
  assign o_log = log_r;

  always_comb begin
    for (int e = 0; e < BEAT_ENTRIES; e++) begin
      logic [ENTRY_BITS-1:0] entry;
      entry = i_mem_rd_rsp.data[ENTRY_BITS*e+:ENTRY_BITS];
      beat_entry[e].present = rsp_ok && remap_present(entry[ENTRY_BITS-1:BLOCK_W]);
      beat_entry[e].block = entry[BLOCK_W-1:0];
      beat_grown[e] = rsp_ok && remap_grown(entry[ENTRY_BITS-1:BLOCK_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mem_rd_rsp_valid) begin
      for (int e = 0; e < BEAT_ENTRIES; e++) begin
        beat_present_r[e] <= beat_entry[e].present && !beat_grown[e] &&
            4'({rsp_beat[0], 2'(e / PLANES_PER_DIE)}) < i_cfg.dies;
      end
    end
  end

  logic list_rd_en;
  logic [$clog2(DEPTH)-1:0] list_rd_addr;
  beat_entry_t list_rd_data;

  mft_ram_1r1w #(
      .WIDTH($bits(beat_entry_t)),
      .DEPTH(DEPTH)
  ) u_lists (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (list_rd_en),
      .i_rd_addr(list_rd_addr),
      .o_rd_data(list_rd_data),
      .i_wr_en  (i_mem_rd_rsp_valid),
      .i_wr_addr({load_slot_r, rsp_beat}),
      .i_wr_data(beat_entry)
  );

  // Grown bad bits, one per plane of each list beat. A load writes them from the remap entries. A mark is a read and a write in the next cycle, so it is taken only while no load runs,
  // no request reads the ram and the previous mark has been written.
  logic mark_take;
  logic mark_hit;
  logic [LIST_SLOT_W-1:0] mark_slot;
  logic mark_wr_r;
  logic [$clog2(DEPTH)-1:0] mark_addr_r;
  logic [BEAT_ENTRIES-1:0] mark_bits_r;
  logic grown_rd_en;
  logic [$clog2(DEPTH)-1:0] grown_rd_addr;
  logic [BEAT_ENTRIES-1:0] grown_rd_data;
  logic grown_wr_en;
  logic [$clog2(DEPTH)-1:0] grown_wr_addr;
  logic [BEAT_ENTRIES-1:0] grown_wr_data;
  logic match_valid_r;

  always_comb begin
    mark_hit  = 1'b0;
    mark_slot = '0;
    for (int s = 0; s < LIST_SLOTS; s++) begin
      if (slot_loaded_r[s] && slot_sb_r[s] == i_grown.sb) begin
        mark_hit  = 1'b1;
        mark_slot = LIST_SLOT_W'(s);
      end
    end
  end

  assign mark_take = i_grown_valid && !i_sweep && load_state_r == LOAD_IDLE && !match_valid_r &&
      !mark_wr_r;
  assign o_grown_ready = mark_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_wr_r <= 1'b0;
    end else begin
      mark_wr_r <= mark_take && mark_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mark_take) begin
      mark_addr_r <= {mark_slot, i_grown.die_id[DIE_ID_W-1:BEAT_DIE_W]};
      mark_bits_r <= BEAT_ENTRIES'(i_grown.plane_mask) <<
          (PLANES_PER_DIE * i_grown.die_id[BEAT_DIE_W-1:0]);
    end
  end

  assign grown_rd_en = list_rd_en || mark_take;
  assign grown_rd_addr = mark_take ? {mark_slot, i_grown.die_id[DIE_ID_W-1:BEAT_DIE_W]} :
      list_rd_addr;
  assign grown_wr_en = i_mem_rd_rsp_valid || mark_wr_r;
  assign grown_wr_addr = mark_wr_r ? mark_addr_r : {load_slot_r, rsp_beat};
  assign grown_wr_data = mark_wr_r ? grown_rd_data | mark_bits_r : beat_grown;

  mft_ram_1r1w #(
      .WIDTH(BEAT_ENTRIES),
      .DEPTH(DEPTH)
  ) u_grown (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (grown_rd_en),
      .i_rd_addr(grown_rd_addr),
      .o_rd_data(grown_rd_data),
      .i_wr_en  (grown_wr_en),
      .i_wr_addr(grown_wr_addr),
      .i_wr_data(grown_wr_data)
  );

  // Remap entry writes, one at a time. A load waits until the write has its response, so it never
  // reads an entry that is being written.
  logic remap_wr_pending_r;
  mem_wr_req_t remap_wr_req_r;
  logic remap_wr_take;
  logic [AXI_ADDR_W-1:0] remap_wr_addr;

  assign remap_wr_take = i_remap_wr_valid && !remap_wr_busy_r && load_state_r == LOAD_IDLE &&
      !o_jevent_valid;
  assign o_remap_wr_ready = remap_wr_take;
  assign remap_wr_addr = {
    remap_base_r[AXI_ADDR_W-1:SB_BYTES_W] + (AXI_ADDR_W - SB_BYTES_W)'(i_remap_wr.sb),
    i_remap_wr.plane,
    1'b0
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remap_wr_busy_r <= 1'b0;
      remap_wr_pending_r <= 1'b0;
    end else begin
      if (remap_wr_take) begin
        remap_wr_busy_r <= 1'b1;
        remap_wr_pending_r <= 1'b1;
      end else begin
        if (o_mem_wr_req_valid && i_mem_wr_req_ready) begin
          remap_wr_pending_r <= 1'b0;
        end
        if (i_mem_wr_rsp_valid) begin
          remap_wr_busy_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (remap_wr_take) begin
      remap_wr_req_r.addr <= {remap_wr_addr[AXI_ADDR_W-1:BEAT_BYTES_W], BEAT_BYTES_W'(0)};
      remap_wr_req_r.data <= {BEAT_ENTRIES{i_remap_wr.entry}};
      remap_wr_req_r.strb <= AXI_STRB_W'(2'b11) << remap_wr_addr[BEAT_BYTES_W-1:0];
      remap_wr_req_r.tag  <= '0;
    end
  end

  assign o_mem_wr_req_valid = remap_wr_pending_r;
  assign o_mem_wr_req = remap_wr_req_r;

  // The event of an entry is sent only once its write is answered OKAY, so the journal never names
  // an entry that DRAM does not hold. A write is taken only while no event waits, which leaves
  // room for its own.
  logic jevent_valid_r;
  jevent_t jevent_r;
  logic remap_wr_grown;
  logic remap_wr_absent;

  assign remap_wr_grown = remap_grown(i_remap_wr.entry[ENTRY_BITS-1:BLOCK_W]);
  assign remap_wr_absent = i_remap_wr.entry == 16'hFFFF;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jevent_valid_r <= 1'b0;
    end else if (i_mem_wr_rsp_valid && i_mem_wr_rsp.resp == AXI_RESP_OKAY) begin
      jevent_valid_r <= 1'b1;
    end else if (i_jevent_ready) begin
      jevent_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (remap_wr_take) begin
      jevent_r <= '{
          rec_type: remap_wr_grown ? 4'(JREC_GROWN_BAD) : 4'(JREC_RETIRED),
          sb: i_remap_wr.sb,
          erases: '0,
          plane: i_remap_wr.plane,
          block: remap_wr_absent ? '0 : i_remap_wr.entry[BLOCK_W-1:0],
          absent: remap_wr_absent
      };
    end
  end

  assign o_jevent_valid = jevent_valid_r;
  assign o_jevent = jevent_r;

  // block list requests: take, slot match, ram read, die select
  logic last_gc_r;
  logic take_place;
  logic take_gc;
  logic req_valid_r;
  logic req_gc_r;
  sb_t req_sb_r;
  die_id_t req_die_r;
  logic match_gc_r;
  logic match_hit_r;
  logic [LIST_SLOT_W-1:0] match_slot_r;
  die_id_t match_die_r;
  logic read_valid_r;
  logic read_gc_r;
  logic read_hit_r;
  logic [BEAT_DIE_W-1:0] read_die_r;
  logic read_in_use_r;
  logic rsp_valid_r;
  logic rsp_gc_r;
  die_blocks_t rsp_r;
  logic match_hit;
  logic [LIST_SLOT_W-1:0] match_slot;

  assign take_place = !i_sweep && i_blk_req_valid && (!i_gc_blk_req_valid || last_gc_r);
  assign take_gc = !i_sweep && i_gc_blk_req_valid && !take_place;
  assign o_blk_req_ready = take_place;
  assign o_gc_blk_req_ready = take_gc;

  always_comb begin
    match_hit  = 1'b0;
    match_slot = '0;
    for (int s = 0; s < LIST_SLOTS; s++) begin
      if (slot_loaded_r[s] && slot_sb_r[s] == req_sb_r) begin
        match_hit  = 1'b1;
        match_slot = LIST_SLOT_W'(s);
      end
    end
  end

  assign list_rd_en   = match_valid_r;
  assign list_rd_addr = {match_slot_r, match_die_r[DIE_ID_W-1:BEAT_DIE_W]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_gc_r <= 1'b0;
      req_valid_r <= 1'b0;
      match_valid_r <= 1'b0;
      read_valid_r <= 1'b0;
      rsp_valid_r <= 1'b0;
    end else begin
      if (take_place || take_gc) begin
        last_gc_r <= take_gc;
      end
      req_valid_r   <= take_place || take_gc;
      match_valid_r <= req_valid_r;
      read_valid_r  <= match_valid_r;
      rsp_valid_r   <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_place || take_gc) begin
      req_gc_r  <= take_gc;
      req_sb_r  <= take_gc ? i_gc_blk_req_sb : i_blk_req_sb;
      req_die_r <= take_gc ? i_gc_blk_req_die : i_blk_req_die;
    end
    if (req_valid_r) begin
      match_gc_r   <= req_gc_r;
      match_hit_r  <= match_hit;
      match_slot_r <= match_slot;
      match_die_r  <= req_die_r;
    end
    if (match_valid_r) begin
      read_gc_r <= match_gc_r;
      read_hit_r <= match_hit_r;
      read_die_r <= match_die_r[BEAT_DIE_W-1:0];
      read_in_use_r <= 5'(match_die_r[DIE_ID_W-1:DIE_W]) < i_cfg.channels &&
          4'(match_die_r[DIE_W-1:0]) < i_cfg.dies;
    end
    if (read_valid_r) begin
      rsp_gc_r <= read_gc_r;
      for (int p = 0; p < PLANES_PER_DIE; p++) begin
        plane_entry_t e;
        e = list_rd_data[PLANES_PER_DIE*read_die_r+p];
        rsp_r.plane_mask[p] <= read_hit_r && read_in_use_r && e.present &&
            (read_gc_r || !grown_rd_data[PLANES_PER_DIE*read_die_r+p]);
        rsp_r.block[p] <= e.block;
      end
    end
  end

  assign o_blk_rsp_valid = rsp_valid_r && !rsp_gc_r;
  assign o_gc_blk_rsp_valid = rsp_valid_r && rsp_gc_r;
  assign o_blk_rsp = rsp_r;
  assign o_gc_blk_rsp = rsp_r;

  logic unused_fields;
  assign unused_fields = ^{i_cfg, i_mem_rd_rsp.tag, load_sb_r, remap_base_r[SB_BYTES_W-1:0],
                          i_mem_wr_rsp};

  // checks
  a_blk_req_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_valid_r |-> match_hit);
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_rd_rsp_valid |-> load_state_r == LOAD_ISSUE && pending_r != '0);
  a_rsp_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_rd_rsp_valid |-> i_mem_rd_rsp.tag[MEM_TAG_W-1:BEAT_W] == '0);
  a_load_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_take |-> !load_duplicate);
  a_mem_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_rd_req_valid && !i_mem_rd_req_ready |=> o_mem_rd_req_valid && $stable(
      o_mem_rd_req
  ));
  a_blk_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_blk_req_valid && !o_blk_req_ready |=> i_blk_req_valid && $stable(
      {i_blk_req_sb, i_blk_req_die}
  ));
  a_gc_blk_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_gc_blk_req_valid && !o_gc_blk_req_ready |=> i_gc_blk_req_valid && $stable(
      {i_gc_blk_req_sb, i_gc_blk_req_die}
  ));
  a_log_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_log_valid |-> i_log_ready);
  a_remap_wr_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_wr_rsp_valid |-> remap_wr_busy_r && !remap_wr_pending_r);
  a_jevent_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_wr_rsp_valid && i_mem_wr_rsp.resp == AXI_RESP_OKAY |-> !jevent_valid_r);
  a_remap_wr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_remap_wr_valid && !o_remap_wr_ready |=> i_remap_wr_valid && $stable(
      i_remap_wr
  ));
  a_mark_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(mark_wr_r && i_mem_rd_rsp_valid));
  a_grown_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grown_valid && !o_grown_ready |=> i_grown_valid && $stable(
      i_grown
  ));
  a_release_not_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid && load_state_r != LOAD_IDLE |-> i_release_sb != load_sb_r);

endmodule
