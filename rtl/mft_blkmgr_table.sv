module mft_blkmgr_table
  import mft_pkg::*;
#(
    parameter  int unsigned VALID_W      = 24,
    parameter  int unsigned ERASE_W      = 20,
    localparam int unsigned FREE_COUNT_W = SB_W + 1
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // clearing sweep
    input logic i_sweep,
    input logic i_sweep_table,
    input sb_t  i_sweep_sb,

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
    output logic    o_open_taken,

    // erased superblocks
    input  logic i_free_push_valid,
    output logic o_free_push_ready,
    input  sb_t  i_free_push,

    output logic [FREE_COUNT_W-1:0] o_free_count,
    output logic [     VALID_W-1:0] o_capacity,

    // readout reads
    input  sb_t                i_sb_select,
    input  logic               i_readout_rd,
    output logic               o_update_rd,
    output logic               o_update_wr,
    output logic [ERASE_W-1:0] o_rd_erases,
    output logic [        2:0] o_rd_state,
    output logic [        1:0] o_rd_stream
);

  typedef logic [VALID_W-1:0] count_t;

  typedef struct packed {
    logic [2:0]         state;
    logic [1:0]         stream;
    logic [ERASE_W-1:0] erase_count;
    count_t             capacity;
    seq_t               close_stamp;
  } sb_entry_t;

  // capacity of a superblock with every plane good
  count_t capacity_r;
  logic [DIE_ID_W:0] dies_in_use;
  logic [PAGE_W-1:0] data_pages;

  assign dies_in_use = (DIE_ID_W + 1)'(i_cfg.channels) * (DIE_ID_W + 1)'(i_cfg.dies);
  assign data_pages  = i_cfg.pages - PAGE_W'(PAGES_PER_WORDLINE);

  always_ff @(posedge i_clk) begin
    capacity_r <= VALID_W'(dies_in_use * data_pages) << $clog2(PLANES_PER_DIE * SLOTS_PER_PAGE);
  end

  assign o_capacity = capacity_r;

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
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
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
  assign o_sb_alloc_req_ready = !i_sweep && free_out_valid && alloc_allowed &&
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

  // table updates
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

  assign table_take_event = !i_sweep && table_state_r == TABLE_IDLE && i_sb_event_valid;
  assign table_take_free = !i_sweep && table_state_r == TABLE_IDLE && !i_sb_event_valid &&
      i_free_push_valid && free_in_ready;
  assign o_sb_event_ready = table_take_event;
  assign o_open_taken = table_take_event && !i_sb_event_close;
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
    if (i_sweep_table) begin
      table_wr_data = '0;
    end
  end

  assign table_rd_en   = table_state_r == TABLE_READ || i_readout_rd;
  assign table_rd_addr = (table_state_r == TABLE_READ) ? table_op_sb_r : i_sb_select;
  assign table_wr_en   = i_sweep_table || table_state_r == TABLE_WRITE;
  assign table_wr_addr = i_sweep_table ? i_sweep_sb : table_op_sb_r;

  mft_ram_1r1w #(
      .WIDTH($bits(sb_entry_t)),
      .DEPTH(NUM_SUPERBLOCKS)
  ) u_table (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (table_rd_en),
      .i_rd_addr(table_rd_addr),
      .o_rd_data(table_rd_data),
      .i_wr_en  (table_wr_en),
      .i_wr_addr(table_wr_addr),
      .i_wr_data(table_wr_data)
  );

  // the update holds the read port in its read cycle and consumes the data in its write cycle
  assign o_update_rd = table_state_r == TABLE_READ;
  assign o_update_wr = table_state_r == TABLE_WRITE;
  assign o_rd_erases = table_rd_data.erase_count;
  assign o_rd_state  = table_rd_data.state;
  assign o_rd_stream = table_rd_data.stream;

  logic unused_cfg;
  assign unused_cfg = ^i_cfg;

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
  a_no_alloc_below_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_out_pop && (i_sb_alloc_req == STREAM_HOT || i_sb_alloc_req == STREAM_COLD)
      |-> free_count > i_cfg.reserve);
  a_free_push_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_push_valid |-> i_free_push != '0);
  a_readout_not_on_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_update_rd && i_readout_rd));

endmodule
