module mft_blkmgr
  import mft_pkg::*;
#(
    parameter int unsigned SPARE_SLOTS = 32,
    parameter int unsigned VALID_W = 24,
    parameter int unsigned ERASE_W = 20
) (
    input logic i_clk,
    input logic i_rst_n,
    input mft_cfg_t i_cfg,

    // superblock allocate
    input  logic    i_sb_alloc_req_valid,
    output logic    o_sb_alloc_req_ready,
    input  stream_e i_sb_alloc_req,
    output logic    o_sb_alloc_rsp_valid,
    input  logic    i_sb_alloc_rsp_ready,
    output sb_t     o_sb_alloc_rsp,

    // superblock open and close events
    input  logic    i_sb_event_valid,
    output logic    o_sb_event_ready,
    input  logic    i_sb_event_close,
    input  sb_t     i_sb_event_sb,
    input  stream_e i_sb_event_stream,
    input  seq_t    i_sb_event_stamp,

    // block list
    input  logic        i_blk_req_valid,
    output logic        o_blk_req_ready,
    input  sb_t         i_blk_req_sb,
    input  die_id_t     i_blk_req_die,
    output logic        o_blk_rsp_valid,
    output die_blocks_t o_blk_rsp,

    // superblock of a physical address
    input  logic     i_sbinfo_req_valid,
    output logic     o_sbinfo_req_ready,
    input  ppa_t     i_sbinfo_req,
    output logic     o_sbinfo_rsp_valid,
    output sb_info_t o_sbinfo_rsp,

    // erased superblocks
    input  logic i_free_push_valid,
    output logic o_free_push_ready,
    input  sb_t  i_free_push,

    // translation results
    input  logic          i_result_valid,
    output logic          o_result_ready,
    input  xlate_result_t i_result,

    // reverse spare table writes
    input logic                           i_spare_wr_valid,
    input logic [   DIE_ID_W+PLANE_W-1:0] i_spare_wr_plane,
    input logic [$clog2(SPARE_SLOTS)-1:0] i_spare_wr_index,
    input logic                           i_spare_wr_used,
    input sb_t                            i_spare_wr_sb,

    output logic [SB_W:0] o_free_count,
    output logic          o_init_done,

    // superblock readout
    input  sb_t         i_sb_select,
    output logic [16:0] o_sb_valid,
    output logic [19:0] o_sb_erases,
    output logic [ 2:0] o_sb_state,
    output logic [ 1:0] o_sb_stream
);

  localparam int unsigned SPARE_W = $clog2(SPARE_SLOTS);
  localparam int unsigned REVERSE_DEPTH = NUM_PLANES * SPARE_SLOTS;
  localparam int unsigned REVERSE_ADDR_W = $clog2(REVERSE_DEPTH);
  localparam int unsigned SWEEP_W = (REVERSE_ADDR_W > SB_W) ? REVERSE_ADDR_W : SB_W;
  localparam int unsigned FREE_COUNT_W = SB_W + 1;
  localparam int unsigned READOUT_VALID_W = 17;
  localparam int unsigned READOUT_ERASE_W = 20;

  typedef logic [VALID_W-1:0] count_t;

  typedef struct packed {
    logic [2:0]         state;
    logic [1:0]         stream;
    logic [ERASE_W-1:0] erase_count;
    count_t             capacity;
    seq_t               close_stamp;
  } sb_entry_t;

  typedef struct packed {
    logic used;
    sb_t  sb;
  } spare_entry_t;

  // address decode result of one ppa
  typedef struct packed {
    logic                      mapped;
    logic                      direct;
    logic                      spare;
    sb_t                       sb;
    logic [REVERSE_ADDR_W-1:0] reverse_addr;
  } decode_t;

  function automatic decode_t decode(input logic [ENTRY_W-1:SLOT_W] slot_page,
                                     input logic [SB_W:0] superblocks);
    decode_t d;
    logic [CHANNEL_W-1:0] channel;
    logic [DIE_W-1:0] die;
    logic [PLANE_W-1:0] plane;
    logic [BLOCK_W-1:0] block;
    logic [PAGE_W-1:0] page;
    logic [BLOCK_W-1:0] spare_index;
    {channel, die, plane, block, page} = slot_page;
    spare_index = BLOCK_W'(BLOCKS_PER_PLANE - 1) - block;
    d.mapped = page != PAGE_MARKER;
    d.direct = {1'b0, block} < superblocks;
    d.spare = !d.direct && (spare_index < BLOCK_W'(SPARE_SLOTS));
    d.sb = block;
    d.reverse_addr = {channel, die, plane, spare_index[SPARE_W-1:0]};
    return d;
  endfunction

  // initial sweep
  logic sweep_r;
  logic [SWEEP_W-1:0] sweep_addr_r;
  logic sweep_table;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= 1'b1;
      sweep_addr_r <= '0;
    end else if (sweep_r) begin
      sweep_addr_r <= sweep_addr_r + 1'b1;
      if (32'(sweep_addr_r) == REVERSE_DEPTH - 1) begin
        sweep_r <= 1'b0;
      end
    end
  end

  assign sweep_table = sweep_r && (32'(sweep_addr_r) < NUM_SUPERBLOCKS);
  assign o_init_done = !sweep_r;

  // capacity of a superblock with every plane good
  count_t capacity_r;
  logic [DIE_ID_W:0] dies_in_use;
  logic [PAGE_W-1:0] data_pages;

  assign dies_in_use = (DIE_ID_W + 1)'(i_cfg.channels) * (DIE_ID_W + 1)'(i_cfg.dies);
  assign data_pages  = i_cfg.pages - PAGE_W'(PAGES_PER_WORDLINE);

  always_ff @(posedge i_clk) begin
    capacity_r <= VALID_W'(dies_in_use * data_pages) << $clog2(PLANES_PER_DIE * SLOTS_PER_PAGE);
  end

  // free pool
  logic free_in_valid;
  logic free_in_ready;
  logic free_out_valid;
  logic free_out_pop;
  sb_t free_out_sb;
  logic [FREE_COUNT_W-1:0] free_count;

  mft_fifo_ram #(
      .WIDTH(SB_W),
      .DEPTH(NUM_SUPERBLOCKS)
  ) u_free_pool (
      .clk    (i_clk),
      .rst_n  (i_rst_n),
      .i_valid(free_in_valid),
      .o_ready(free_in_ready),
      .i_data (i_free_push),
      .o_valid(free_out_valid),
      .i_ready(free_out_pop),
      .o_data (free_out_sb),
      .o_count(free_count),
      .o_empty(),
      .o_full ()
  );

  assign o_free_count = free_count;

  // allocation
  logic alloc_rsp_valid_r;
  sb_t  alloc_rsp_sb_r;
  logic alloc_allowed;

  assign alloc_allowed = (i_sb_alloc_req == STREAM_RELOC || i_sb_alloc_req == STREAM_META) ?
      1'b1 : (free_count > i_cfg.reserve);
  assign o_sb_alloc_req_ready = !sweep_r && free_out_valid && alloc_allowed &&
      (!alloc_rsp_valid_r || i_sb_alloc_rsp_ready);
  assign free_out_pop = i_sb_alloc_req_valid && o_sb_alloc_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_rsp_valid_r <= 1'b0;
    end else if (free_out_pop) begin
      alloc_rsp_valid_r <= 1'b1;
    end else if (i_sb_alloc_rsp_ready) begin
      alloc_rsp_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (free_out_pop) begin
      alloc_rsp_sb_r <= free_out_sb;
    end
  end

  assign o_sb_alloc_rsp_valid = alloc_rsp_valid_r;
  assign o_sb_alloc_rsp = alloc_rsp_sb_r;

  // block lists, every plane good until bad blocks exist
  logic blk_rsp_valid_r;
  die_blocks_t blk_rsp_r;

  assign o_blk_req_ready = !sweep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_rsp_valid_r <= 1'b0;
    end else begin
      blk_rsp_valid_r <= i_blk_req_valid && o_blk_req_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_blk_req_valid && o_blk_req_ready) begin
      blk_rsp_r.plane_mask <= '1;
      for (int p = 0; p < PLANES_PER_DIE; p++) begin
        blk_rsp_r.block[p] <= i_blk_req_sb;
      end
    end
  end

  assign o_blk_rsp_valid = blk_rsp_valid_r;
  assign o_blk_rsp = blk_rsp_r;

  // readout turns
  typedef enum logic [1:0] {
    READOUT_TABLE,
    READOUT_INC,
    READOUT_DEC
  } readout_e;

  readout_e readout_turn_r;
  logic readout_table_rd;
  logic readout_inc_rd;
  logic readout_dec_rd;

  // superblock table updates
  typedef enum logic [1:0] {
    TABLE_IDLE,
    TABLE_READ,
    TABLE_WRITE
  } table_state_e;

  table_state_e table_state_r;
  logic table_take_event;
  logic table_take_free;
  logic table_op_close_r;
  logic table_op_free_r;
  sb_t table_op_sb_r;
  logic [1:0] table_op_stream_r;
  seq_t table_op_stamp_r;
  sb_entry_t table_rd_data;
  sb_entry_t table_wr_data;
  logic table_rd_en;
  sb_t table_rd_addr;
  logic table_wr_en;
  sb_t table_wr_addr;

  assign table_take_event = !sweep_r && table_state_r == TABLE_IDLE && i_sb_event_valid;
  assign table_take_free = !sweep_r && table_state_r == TABLE_IDLE && !i_sb_event_valid &&
      i_free_push_valid && free_in_ready;
  assign o_sb_event_ready = table_take_event;
  assign o_free_push_ready = table_take_free;
  assign free_in_valid = table_take_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_state_r <= TABLE_IDLE;
    end else begin
      case (table_state_r)
        TABLE_IDLE: if (table_take_event || table_take_free) table_state_r <= TABLE_READ;
        TABLE_READ: table_state_r <= TABLE_WRITE;
        default:    table_state_r <= TABLE_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (table_take_event) begin
      table_op_close_r <= i_sb_event_close;
      table_op_free_r <= 1'b0;
      table_op_sb_r <= i_sb_event_sb;
      table_op_stream_r <= i_sb_event_stream;
      table_op_stamp_r <= i_sb_event_stamp;
    end else if (table_take_free) begin
      table_op_close_r <= 1'b0;
      table_op_free_r <= 1'b1;
      table_op_sb_r <= i_free_push;
    end
  end

  always_comb begin
    table_wr_data = table_rd_data;
    if (table_op_free_r) begin
      table_wr_data.state = SBS_FREE;
      table_wr_data.erase_count = table_rd_data.erase_count + 1'b1;
    end else if (table_op_close_r) begin
      table_wr_data.state = SBS_CLOSED;
      table_wr_data.close_stamp = table_op_stamp_r;
    end else begin
      table_wr_data.state = SBS_OPEN;
      table_wr_data.stream = table_op_stream_r;
      table_wr_data.capacity = capacity_r;
    end
    if (sweep_table) begin
      table_wr_data = '0;
    end
  end

  assign table_rd_en   = table_state_r == TABLE_READ || readout_table_rd;
  assign table_rd_addr = (table_state_r == TABLE_READ) ? table_op_sb_r : i_sb_select;
  assign table_wr_en   = sweep_table || table_state_r == TABLE_WRITE;
  assign table_wr_addr = sweep_table ? sweep_addr_r[SB_W-1:0] : table_op_sb_r;

  mft_ram_1r1w #(
      .WIDTH($bits(sb_entry_t)),
      .DEPTH(NUM_SUPERBLOCKS)
  ) u_table (
      .clk      (i_clk),
      .rst_n    (i_rst_n),
      .i_rd_en  (table_rd_en),
      .i_rd_addr(table_rd_addr),
      .o_rd_data(table_rd_data),
      .i_wr_en  (table_wr_en),
      .i_wr_addr(table_wr_addr),
      .i_wr_data(table_wr_data)
  );

  // reverse spare table, one read a cycle shared by results and info requests
  logic reverse_rd_en;
  logic [REVERSE_ADDR_W-1:0] reverse_rd_addr;
  spare_entry_t reverse_rd_data;
  logic reverse_wr_en;
  logic [REVERSE_ADDR_W-1:0] reverse_wr_addr;
  spare_entry_t reverse_wr_data;

  assign reverse_wr_en = sweep_r || i_spare_wr_valid;
  assign reverse_wr_addr = sweep_r ? sweep_addr_r[REVERSE_ADDR_W-1:0] :
      {i_spare_wr_plane, i_spare_wr_index};
  assign reverse_wr_data = sweep_r ? '0 : {i_spare_wr_used, i_spare_wr_sb};

  mft_ram_1r1w #(
      .WIDTH($bits(spare_entry_t)),
      .DEPTH(REVERSE_DEPTH)
  ) u_reverse (
      .clk      (i_clk),
      .rst_n    (i_rst_n),
      .i_rd_en  (reverse_rd_en),
      .i_rd_addr(reverse_rd_addr),
      .o_rd_data(reverse_rd_data),
      .i_wr_en  (reverse_wr_en),
      .i_wr_addr(reverse_wr_addr),
      .i_wr_data(reverse_wr_data)
  );

  // result stream: decode stage with spare lookups
  logic res_valid_r;
  decode_t res_old_r;
  decode_t res_new_r;
  logic res_old_wait_r;
  logic res_new_wait_r;
  logic res_lookup_r;
  logic res_lookup_new_r;
  logic res_done;
  logic res_advance;
  decode_t res_old_in;
  decode_t res_new_in;
  logic res_grant;

  // info requests: decode stage
  logic info_valid_r;
  decode_t info_r;
  logic info_wait_r;
  logic info_lookup_r;
  logic info_done;
  logic info_advance;
  logic info_grant;
  decode_t info_in;

  assign info_in = decode(i_sbinfo_req[ENTRY_W-1:SLOT_W], i_cfg.superblocks);

  assign res_old_in = decode(i_result.old_entry[ENTRY_W-1:SLOT_W], i_cfg.superblocks);
  assign res_new_in = decode(i_result.new_entry[ENTRY_W-1:SLOT_W], i_cfg.superblocks);
  assign res_done = res_valid_r && !res_old_wait_r && !res_new_wait_r && !res_lookup_r;
  assign res_advance = res_done;
  assign o_result_ready = !sweep_r && (!res_valid_r || res_advance);

  assign info_done = info_valid_r && !info_wait_r && !info_lookup_r;
  assign info_advance = info_done;
  assign o_sbinfo_req_ready = !sweep_r && (!info_valid_r || info_advance);

  // a lookup is granted only when no earlier read is being returned to the same stage
  assign res_grant = res_valid_r && !res_lookup_r && (res_old_wait_r || res_new_wait_r);
  assign info_grant = !res_grant && info_valid_r && !info_lookup_r && info_wait_r;
  assign reverse_rd_en = res_grant || info_grant;
  assign reverse_rd_addr = res_grant ? (res_old_wait_r ? res_old_r.reverse_addr : res_new_r.reverse_addr) :
      info_r.reverse_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
      res_old_wait_r <= 1'b0;
      res_new_wait_r <= 1'b0;
      res_lookup_r <= 1'b0;
      res_lookup_new_r <= 1'b0;
    end else begin
      res_lookup_r <= res_grant;
      if (res_grant) begin
        res_lookup_new_r <= !res_old_wait_r;
        if (res_old_wait_r) begin
          res_old_wait_r <= 1'b0;
        end else begin
          res_new_wait_r <= 1'b0;
        end
      end
      if (i_result_valid && o_result_ready) begin
        res_valid_r <= 1'b1;
        res_old_wait_r <= res_old_in.mapped && res_old_in.spare;
        res_new_wait_r <= res_new_in.mapped && res_new_in.spare;
      end else if (res_advance) begin
        res_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_result_valid && o_result_ready) begin
      res_old_r <= res_old_in;
      res_new_r <= res_new_in;
      res_old_r.mapped <= res_old_in.mapped && (res_old_in.direct || res_old_in.spare);
      res_new_r.mapped <= res_new_in.mapped && (res_new_in.direct || res_new_in.spare);
    end else if (res_lookup_r) begin
      if (res_lookup_new_r) begin
        res_new_r.sb <= reverse_rd_data.sb;
        res_new_r.mapped <= reverse_rd_data.used;
      end else begin
        res_old_r.sb <= reverse_rd_data.sb;
        res_old_r.mapped <= reverse_rd_data.used;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_valid_r  <= 1'b0;
      info_wait_r   <= 1'b0;
      info_lookup_r <= 1'b0;
    end else begin
      info_lookup_r <= info_grant;
      if (info_grant) begin
        info_wait_r <= 1'b0;
      end
      if (i_sbinfo_req_valid && o_sbinfo_req_ready) begin
        info_valid_r <= 1'b1;
        info_wait_r  <= info_in.mapped && info_in.spare;
      end else if (info_advance) begin
        info_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sbinfo_req_valid && o_sbinfo_req_ready) begin
      info_r <= info_in;
      info_r.mapped <= info_in.mapped && (info_in.direct || info_in.spare);
    end else if (info_lookup_r) begin
      info_r.sb <= reverse_rd_data.sb;
      info_r.mapped <= reverse_rd_data.used;
    end
  end

  // open stamps
  logic stamp_wr_en;
  sb_t  stamp_wr_addr;
  seq_t stamp_wr_data;
  seq_t stamp_rd_data;
  logic info_out_valid_r;
  sb_t  info_out_sb_r;
  logic info_out_mapped_r;
  logic stamp_forward_r;
  seq_t stamp_forward_data_r;

  assign stamp_wr_en   = sweep_table || table_take_event && !i_sb_event_close;
  assign stamp_wr_addr = sweep_table ? sweep_addr_r[SB_W-1:0] : i_sb_event_sb;
  assign stamp_wr_data = sweep_table ? '0 : i_sb_event_stamp;

  mft_ram_1r1w #(
      .WIDTH(SEQ_W),
      .DEPTH(NUM_SUPERBLOCKS)
  ) u_stamps (
      .clk      (i_clk),
      .rst_n    (i_rst_n),
      .i_rd_en  (info_advance),
      .i_rd_addr(info_r.sb),
      .o_rd_data(stamp_rd_data),
      .i_wr_en  (stamp_wr_en),
      .i_wr_addr(stamp_wr_addr),
      .i_wr_data(stamp_wr_data)
  );

  // a stamp written in the cycle of its read is taken from the write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_out_valid_r <= 1'b0;
    end else begin
      info_out_valid_r <= info_advance;
    end
  end

  always_ff @(posedge i_clk) begin
    if (info_advance) begin
      info_out_sb_r <= info_r.sb;
      info_out_mapped_r <= info_r.mapped;
      stamp_forward_r <= stamp_wr_en && stamp_wr_addr == info_r.sb;
      stamp_forward_data_r <= stamp_wr_data;
    end
  end

  assign o_sbinfo_rsp_valid = info_out_valid_r;
  assign o_sbinfo_rsp.sb = info_out_sb_r;
  assign o_sbinfo_rsp.open_stamp = stamp_forward_r ? stamp_forward_data_r : stamp_rd_data;
  assign o_sbinfo_rsp.mapped = info_out_mapped_r;

  // valid counts, kept as separate increment and decrement totals so that one record a cycle
  // needs one read-modify-write on each RAM
  logic dec_en_r;
  logic inc_en_r;
  sb_t dec_sb_r;
  sb_t inc_sb_r;
  count_t dec_rd_data;
  count_t inc_rd_data;
  count_t dec_value;
  count_t inc_value;
  logic dec_wr_en_r;
  logic inc_wr_en_r;
  sb_t dec_wr_sb_r;
  sb_t inc_wr_sb_r;
  count_t dec_wr_data_r;
  count_t inc_wr_data_r;
  logic dec_wr_en;
  logic inc_wr_en;
  count_t dec_wr_data;
  count_t inc_wr_data;
  logic count_rd_dec;
  logic count_rd_inc;
  logic count_rd_en_dec;
  logic count_rd_en_inc;
  sb_t count_rd_addr_dec;
  sb_t count_rd_addr_inc;

  assign count_rd_dec = res_advance && res_old_r.mapped;
  assign count_rd_inc = res_advance && res_new_r.mapped;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_en_r <= 1'b0;
      inc_en_r <= 1'b0;
    end else begin
      dec_en_r <= count_rd_dec;
      inc_en_r <= count_rd_inc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (res_advance) begin
      dec_sb_r <= res_old_r.sb;
      inc_sb_r <= res_new_r.sb;
    end
  end

  // the write of the previous cycle is not yet in the read data
  assign dec_value   = (dec_wr_en_r && dec_wr_sb_r == dec_sb_r) ? dec_wr_data_r : dec_rd_data;
  assign inc_value   = (inc_wr_en_r && inc_wr_sb_r == inc_sb_r) ? inc_wr_data_r : inc_rd_data;
  assign dec_wr_en   = sweep_table || dec_en_r;
  assign inc_wr_en   = sweep_table || inc_en_r;
  assign dec_wr_data = sweep_table ? '0 : dec_value + 1'b1;
  assign inc_wr_data = sweep_table ? '0 : inc_value + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_wr_en_r <= 1'b0;
      inc_wr_en_r <= 1'b0;
    end else begin
      dec_wr_en_r <= dec_en_r;
      inc_wr_en_r <= inc_en_r;
    end
  end

  always_ff @(posedge i_clk) begin
    dec_wr_sb_r   <= dec_sb_r;
    inc_wr_sb_r   <= inc_sb_r;
    dec_wr_data_r <= dec_wr_data;
    inc_wr_data_r <= inc_wr_data;
  end

  assign count_rd_en_dec   = count_rd_dec || readout_dec_rd;
  assign count_rd_en_inc   = count_rd_inc || readout_inc_rd;
  assign count_rd_addr_dec = count_rd_dec ? res_old_r.sb : i_sb_select;
  assign count_rd_addr_inc = count_rd_inc ? res_new_r.sb : i_sb_select;

  mft_ram_1r1w #(
      .WIDTH(VALID_W),
      .DEPTH(NUM_SUPERBLOCKS)
  ) u_dec_counts (
      .clk      (i_clk),
      .rst_n    (i_rst_n),
      .i_rd_en  (count_rd_en_dec),
      .i_rd_addr(count_rd_addr_dec),
      .o_rd_data(dec_rd_data),
      .i_wr_en  (dec_wr_en),
      .i_wr_addr(sweep_table ? sweep_addr_r[SB_W-1:0] : dec_sb_r),
      .i_wr_data(dec_wr_data)
  );

  mft_ram_1r1w #(
      .WIDTH(VALID_W),
      .DEPTH(NUM_SUPERBLOCKS)
  ) u_inc_counts (
      .clk      (i_clk),
      .rst_n    (i_rst_n),
      .i_rd_en  (count_rd_en_inc),
      .i_rd_addr(count_rd_addr_inc),
      .o_rd_data(inc_rd_data),
      .i_wr_en  (inc_wr_en),
      .i_wr_addr(sweep_table ? sweep_addr_r[SB_W-1:0] : inc_sb_r),
      .i_wr_data(inc_wr_data)
  );

  // superblock readout, one RAM a turn and only while its read port is idle
  logic readout_table_r;
  logic readout_inc_r;
  logic readout_dec_r;
  logic [READOUT_VALID_W-1:0] readout_inc_count_r;
  logic [READOUT_VALID_W-1:0] readout_dec_count_r;
  logic [READOUT_VALID_W-1:0] readout_valid_r;
  logic [READOUT_ERASE_W-1:0] readout_erases_r;
  logic [2:0] readout_state_r;
  logic [1:0] readout_stream_r;

  assign readout_table_rd = !sweep_r && readout_turn_r == READOUT_TABLE &&
      table_state_r != TABLE_READ;
  assign readout_inc_rd = !sweep_r && readout_turn_r == READOUT_INC && !count_rd_inc;
  assign readout_dec_rd = !sweep_r && readout_turn_r == READOUT_DEC && !count_rd_dec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readout_turn_r  <= READOUT_TABLE;
      readout_table_r <= 1'b0;
      readout_inc_r   <= 1'b0;
      readout_dec_r   <= 1'b0;
    end else begin
      case (readout_turn_r)
        READOUT_TABLE: readout_turn_r <= READOUT_INC;
        READOUT_INC:   readout_turn_r <= READOUT_DEC;
        default:       readout_turn_r <= READOUT_TABLE;
      endcase
      readout_table_r <= readout_table_rd;
      readout_inc_r   <= readout_inc_rd;
      readout_dec_r   <= readout_dec_rd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readout_inc_count_r <= '0;
      readout_dec_count_r <= '0;
      readout_valid_r     <= '0;
      readout_erases_r    <= '0;
      readout_state_r     <= '0;
      readout_stream_r    <= '0;
    end else begin
      if (readout_inc_r) begin
        readout_inc_count_r <= READOUT_VALID_W'(inc_rd_data);
      end
      if (readout_dec_r) begin
        readout_dec_count_r <= READOUT_VALID_W'(dec_rd_data);
      end
      if (readout_table_r) begin
        readout_erases_r <= table_rd_data.erase_count;
        readout_state_r  <= table_rd_data.state;
        readout_stream_r <= table_rd_data.stream;
      end
      readout_valid_r <= readout_inc_count_r - readout_dec_count_r;
    end
  end

  assign o_sb_valid  = readout_valid_r;
  assign o_sb_erases = readout_erases_r;
  assign o_sb_state  = readout_state_r;
  assign o_sb_stream = readout_stream_r;

  logic unused_fields;
  assign unused_fields = ^{i_cfg, i_blk_req_die, res_old_r.direct, res_old_r.spare, res_new_r.direct,
                           res_new_r.spare, info_r.direct, info_r.spare};

  // checks
  a_alloc_rsp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sb_alloc_rsp_valid && !i_sb_alloc_rsp_ready |=> o_sb_alloc_rsp_valid && $stable(
      o_sb_alloc_rsp
  ));
  a_alloc_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sb_alloc_req_valid && !o_sb_alloc_req_ready |=> i_sb_alloc_req_valid && $stable(
      i_sb_alloc_req
  ));
  a_event_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sb_event_valid && !o_sb_event_ready |=> i_sb_event_valid && $stable(
      i_sb_event_sb
  ));
  a_free_push_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_push_valid && !o_free_push_ready |=> i_free_push_valid && $stable(
      i_free_push
  ));
  a_result_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid && !o_result_ready |=> i_result_valid && $stable(
      i_result
  ));
  a_info_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sbinfo_req_valid && !o_sbinfo_req_ready |=> i_sbinfo_req_valid && $stable(
      i_sbinfo_req
  ));
  a_no_alloc_below_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_out_pop && (i_sb_alloc_req == STREAM_HOT || i_sb_alloc_req == STREAM_COLD)
      |-> free_count > i_cfg.reserve);
  a_free_push_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_push_valid |-> i_free_push != '0);
  a_one_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(res_grant && info_grant));
  a_readout_not_consumed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(dec_en_r && readout_dec_r) && !(inc_en_r && readout_inc_r) &&
      !(table_state_r == TABLE_WRITE && readout_table_r));
  a_readout_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_sb_valid, o_sb_erases, o_sb_state, o_sb_stream}
  ));

`ifndef SYNTHESIS
  // valid-count model for the range invariant
  int valid_model[NUM_SUPERBLOCKS];
  int valid_next_old;
  int valid_next_new;

  always_comb begin
    valid_next_old = valid_model[dec_sb_r] - 1;
    valid_next_new = valid_model[inc_sb_r] + 1;
    if (dec_en_r && inc_en_r && dec_sb_r == inc_sb_r) begin
      valid_next_old = valid_model[dec_sb_r];
      valid_next_new = valid_next_old;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_SUPERBLOCKS; i++) begin
        valid_model[i] <= 0;
      end
    end else begin
      if (dec_en_r) begin
        valid_model[dec_sb_r] <= valid_next_old;
      end
      if (inc_en_r) begin
        valid_model[inc_sb_r] <= valid_next_new;
      end
    end
  end

  a_valid_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_en_r |-> valid_next_old >= 0);
  a_valid_within_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inc_en_r |-> valid_next_new <= int'(capacity_r));

  // cycles since the last select change or count write, up to the readout's settling bound
  localparam int READOUT_SETTLE = 7;

  sb_t select_last_r;
  int  readout_quiet_r;

  always_ff @(posedge i_clk) begin
    select_last_r <= i_sb_select;
    if (!i_rst_n || i_sb_select != select_last_r || dec_wr_en || inc_wr_en) begin
      readout_quiet_r <= 0;
    end else if (readout_quiet_r < READOUT_SETTLE) begin
      readout_quiet_r <= readout_quiet_r + 1;
    end
  end

  logic readout_settled;

  assign readout_settled = readout_quiet_r >= READOUT_SETTLE - 1 && i_sb_select == select_last_r;

  a_readout_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      readout_settled |-> o_sb_valid == READOUT_VALID_W'(valid_model[i_sb_select]));
`endif

endmodule
