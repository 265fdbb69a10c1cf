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

  localparam int unsigned REVERSE_DEPTH = NUM_PLANES * SPARE_SLOTS;
  localparam int unsigned REVERSE_ADDR_W = $clog2(REVERSE_DEPTH);
  localparam int unsigned SWEEP_W = (REVERSE_ADDR_W > SB_W) ? REVERSE_ADDR_W : SB_W;
  localparam int unsigned READOUT_VALID_W = 17;
  localparam int unsigned READOUT_ERASE_W = 20;

  // clearing sweep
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

  // superblock table and free pool
  logic open_taken;
  logic [VALID_W-1:0] capacity;
  logic table_update_rd;
  logic table_update_wr;
  logic readout_table_rd;
  logic [ERASE_W-1:0] table_erases;
  logic [2:0] table_state;
  logic [1:0] table_stream;

  mft_blkmgr_table #(
      .VALID_W(VALID_W),
      .ERASE_W(ERASE_W)
  ) u_table (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg               (i_cfg),
      .i_sweep             (sweep_r),
      .i_sweep_table       (sweep_table),
      .i_sweep_sb          (sweep_addr_r[SB_W-1:0]),
      .i_sb_alloc_req_valid(i_sb_alloc_req_valid),
      .o_sb_alloc_req_ready(o_sb_alloc_req_ready),
      .i_sb_alloc_req      (i_sb_alloc_req),
      .o_sb_alloc_rsp_valid(o_sb_alloc_rsp_valid),
      .i_sb_alloc_rsp_ready(i_sb_alloc_rsp_ready),
      .o_sb_alloc_rsp      (o_sb_alloc_rsp),
      .i_sb_event_valid    (i_sb_event_valid),
      .o_sb_event_ready    (o_sb_event_ready),
      .i_sb_event_close    (i_sb_event_close),
      .i_sb_event_sb       (i_sb_event_sb),
      .i_sb_event_stream   (i_sb_event_stream),
      .i_sb_event_stamp    (i_sb_event_stamp),
      .o_open_taken        (open_taken),
      .i_free_push_valid   (i_free_push_valid),
      .o_free_push_ready   (o_free_push_ready),
      .i_free_push         (i_free_push),
      .o_free_count        (o_free_count),
      .o_capacity          (capacity),
      .i_sb_select         (i_sb_select),
      .i_readout_rd        (readout_table_rd),
      .o_update_rd         (table_update_rd),
      .o_update_wr         (table_update_wr),
      .o_rd_erases         (table_erases),
      .o_rd_state          (table_state),
      .o_rd_stream         (table_stream)
  );

  // address to superblock, reverse spare table and open stamps
  logic count_valid;
  logic count_old_mapped;
  sb_t  count_old_sb;
  logic count_new_mapped;
  sb_t  count_new_sb;

  mft_blkmgr_locate #(
      .SPARE_SLOTS(SPARE_SLOTS)
  ) u_locate (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg             (i_cfg),
      .i_sweep           (sweep_r),
      .i_sweep_table     (sweep_table),
      .i_sweep_addr      (sweep_addr_r[REVERSE_ADDR_W-1:0]),
      .i_result_valid    (i_result_valid),
      .o_result_ready    (o_result_ready),
      .i_result          (i_result),
      .o_count_valid     (count_valid),
      .o_count_old_mapped(count_old_mapped),
      .o_count_old_sb    (count_old_sb),
      .o_count_new_mapped(count_new_mapped),
      .o_count_new_sb    (count_new_sb),
      .i_sbinfo_req_valid(i_sbinfo_req_valid),
      .o_sbinfo_req_ready(o_sbinfo_req_ready),
      .i_sbinfo_req      (i_sbinfo_req),
      .o_sbinfo_rsp_valid(o_sbinfo_rsp_valid),
      .o_sbinfo_rsp      (o_sbinfo_rsp),
      .i_open_valid      (open_taken),
      .i_open_sb         (i_sb_event_sb),
      .i_open_stamp      (i_sb_event_stamp),
      .i_spare_wr_valid  (i_spare_wr_valid),
      .i_spare_wr_plane  (i_spare_wr_plane),
      .i_spare_wr_index  (i_spare_wr_index),
      .i_spare_wr_used   (i_spare_wr_used),
      .i_spare_wr_sb     (i_spare_wr_sb)
  );

  // valid counts
  logic readout_inc_rd;
  logic readout_dec_rd;
  logic inc_update_rd;
  logic inc_update_wr;
  logic dec_update_rd;
  logic dec_update_wr;
  logic [READOUT_VALID_W-1:0] inc_count;
  logic [READOUT_VALID_W-1:0] dec_count;

  mft_blkmgr_counts #(
      .VALID_W        (VALID_W),
      .READOUT_VALID_W(READOUT_VALID_W)
  ) u_counts (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sweep_table     (sweep_table),
      .i_sweep_sb        (sweep_addr_r[SB_W-1:0]),
      .i_count_valid     (count_valid),
      .i_count_old_mapped(count_old_mapped),
      .i_count_old_sb    (count_old_sb),
      .i_count_new_mapped(count_new_mapped),
      .i_count_new_sb    (count_new_sb),
      .i_sb_select       (i_sb_select),
      .i_readout_inc_rd  (readout_inc_rd),
      .i_readout_dec_rd  (readout_dec_rd),
      .o_inc_update_rd   (inc_update_rd),
      .o_inc_update_wr   (inc_update_wr),
      .o_dec_update_rd   (dec_update_rd),
      .o_dec_update_wr   (dec_update_wr),
      .o_inc_rd_data     (inc_count),
      .o_dec_rd_data     (dec_count),
      .i_readout_valid   (o_sb_valid),
      .i_capacity        (capacity)
  );

  // superblock readout
  mft_blkmgr_readout #(
      .ERASE_W        (ERASE_W),
      .READOUT_VALID_W(READOUT_VALID_W),
      .READOUT_ERASE_W(READOUT_ERASE_W)
  ) u_readout (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sweep          (sweep_r),
      .i_table_update_rd(table_update_rd),
      .i_table_update_wr(table_update_wr),
      .o_table_rd       (readout_table_rd),
      .i_table_erases   (table_erases),
      .i_table_state    (table_state),
      .i_table_stream   (table_stream),
      .i_inc_update_rd  (inc_update_rd),
      .i_inc_update_wr  (inc_update_wr),
      .o_inc_rd         (readout_inc_rd),
      .i_inc_count      (inc_count),
      .i_dec_update_rd  (dec_update_rd),
      .i_dec_update_wr  (dec_update_wr),
      .o_dec_rd         (readout_dec_rd),
      .i_dec_count      (dec_count),
      .o_sb_valid       (o_sb_valid),
      .o_sb_erases      (o_sb_erases),
      .o_sb_state       (o_sb_state),
      .o_sb_stream      (o_sb_stream)
  );

  logic unused_fields;
  assign unused_fields = ^i_blk_req_die;

  // checks
  a_blk_req_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_blk_req_valid && o_blk_req_ready |=> o_blk_rsp_valid);

endmodule
