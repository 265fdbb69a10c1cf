module mft_blkmgr
  import mft_pkg::*;
#(
    parameter int unsigned SPARE_SLOTS = 32,
    parameter int unsigned LIST_SLOTS = 12,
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
    input  logic    i_sb_alloc_replace,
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

    // block list of the collector
    input  logic        i_gc_blk_req_valid,
    output logic        o_gc_blk_req_ready,
    input  sb_t         i_gc_blk_req_sb,
    input  die_id_t     i_gc_blk_req_die,
    output logic        o_gc_blk_rsp_valid,
    output die_blocks_t o_gc_blk_rsp,

    // grown bad planes and remap entry writes from the error handler
    input  logic       i_grown_valid,
    output logic       o_grown_ready,
    input  grown_bad_t i_grown,
    input  logic       i_remap_wr_valid,
    output logic       o_remap_wr_ready,
    input  remap_wr_t  i_remap_wr,

    // victims and superblock commands of the collector
    input  logic                       i_victim_req_valid,
    output logic                       o_victim_req_ready,
    input  victim_req_t                i_victim_req,
    output logic                       o_victim_rsp_valid,
    output victim_rsp_t                o_victim_rsp,
    input  logic                       i_sb_cmd_valid,
    output logic                       o_sb_cmd_ready,
    input  sb_cmd_t                    i_sb_cmd,
    output logic                       o_sb_cmd_rsp_valid,
    output sb_cmd_rsp_t                o_sb_cmd_rsp,
    output logic                       o_jevent_valid,
    input  logic                       i_jevent_ready,
    output jevent_t                    o_jevent,
    output logic        [ERASES_W-1:0] o_erase_max,
    input  seq_t                       i_seq_head,

    // wear root and refresh flags
    output logic                o_wear_valid,
    output sb_t                 o_wear_sb,
    output logic [ERASES_W-1:0] o_wear_erases,
    input  logic                i_mark_valid,
    output logic                o_mark_ready,
    input  sb_t                 i_mark_sb,
    output logic                o_refresh_valid,
    output sb_t                 o_refresh_sb,

    // valid-count recount
    input  logic i_recount_start_valid,
    output logic o_recount_start_ready,
    output logic o_recount_wanted,
    output logic o_recount_busy,
    output logic o_recount_done,

    // block remap reads and writes
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,
    output logic        o_mem_wr_req_valid,
    input  logic        i_mem_wr_req_ready,
    output mem_wr_req_t o_mem_wr_req,
    input  logic        i_mem_wr_rsp_valid,
    input  mem_wr_rsp_t i_mem_wr_rsp,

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

    // superblock states of rebuild
    input  logic        i_restore_valid,
    output logic        o_restore_ready,
    input  sb_restore_t i_restore,

    // superblocks left with no block
    input  logic        i_lost_valid,
    output logic        o_lost_ready,
    input  sb_t         i_lost_sb,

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

    // spares of the error handler
    input  logic                               i_spare_claim_valid,
    output logic                               o_spare_claim_ready,
    input  logic [       DIE_ID_W+PLANE_W-1:0] i_spare_claim_plane,
    input  logic [    $clog2(SPARE_SLOTS)-1:0] i_spare_claim_index,
    input  sb_t                                i_spare_claim_sb,
    input  logic                               i_spare_query_valid,
    output logic                               o_spare_query_ready,
    input  logic [       DIE_ID_W+PLANE_W-1:0] i_spare_query_plane,
    output logic                               o_spare_query_rsp_valid,
    output logic                               o_spare_query_rsp_found,
    output logic [    $clog2(SPARE_SLOTS)-1:0] o_spare_query_rsp_index,

    output logic [SB_W:0] o_free_count,
    output logic          o_init_done,

    // error log
    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log,

    // superblock readout
    input  sb_t         i_sb_select,
    output logic [16:0] o_sb_valid,
    output logic [19:0] o_sb_erases,
    output logic [ 2:0] o_sb_state,
    output logic [ 1:0] o_sb_stream,

    // superblock table reads of the checkpoint snapshot, answered in order a cycle later
    input  logic         i_snap_req_valid,
    output logic         o_snap_req_ready,
    input  sb_t          i_snap_req_sb,
    output logic         o_snap_rsp_valid,
    output sb_snapshot_t o_snap_rsp
);

  localparam int unsigned REVERSE_DEPTH = NUM_PLANES * SPARE_SLOTS;
  localparam int unsigned REVERSE_ADDR_W = $clog2(REVERSE_DEPTH);
  localparam int unsigned SWEEP_W = (REVERSE_ADDR_W > SB_W) ? REVERSE_ADDR_W : SB_W;
  localparam int unsigned READOUT_VALID_W = 17;
  localparam int unsigned READOUT_ERASE_W = 20;

  // snapshot reads
  logic snap_rd;
  logic snap_table_free;
  logic snap_stamp_free;
  logic snap_rsp_valid_r;
  logic [2:0] snap_state;
  logic [1:0] snap_stream;
  logic snap_no_summary;
  logic [ERASE_W-1:0] snap_erases;
  seq_t snap_close_stamp;
  seq_t snap_open_stamp;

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

  // capacity of a superblock with every plane present, the bound of the count model
  logic [VALID_W-1:0] full_capacity_r;
  logic [ DIE_ID_W:0] dies_in_use;
  logic [ PAGE_W-1:0] data_pages;

  assign dies_in_use = (DIE_ID_W + 1)'(i_cfg.channels) * (DIE_ID_W + 1)'(i_cfg.dies);
  assign data_pages  = i_cfg.pages - PAGE_W'(PAGES_PER_WORDLINE);

  always_ff @(posedge i_clk) begin
    full_capacity_r <= VALID_W'(dies_in_use * data_pages) <<
        $clog2(PLANES_PER_DIE * SLOTS_PER_PAGE);
  end

  // Journal events of the table and of the remap writes share one port, the table first. The
  // choice is held while the chosen event waits, so the payload stays stable.
  logic table_jevent_valid;
  logic table_jevent_ready;
  jevent_t table_jevent;
  logic remap_jevent_valid;
  logic remap_jevent_ready;
  jevent_t remap_jevent;
  logic jevent_hold_r;
  logic jevent_hold_remap_r;
  logic jevent_pick_remap;

  assign jevent_pick_remap = jevent_hold_r ? jevent_hold_remap_r : !table_jevent_valid;
  assign o_jevent_valid = jevent_pick_remap ? remap_jevent_valid : table_jevent_valid;
  assign o_jevent = jevent_pick_remap ? remap_jevent : table_jevent;
  assign table_jevent_ready = !jevent_pick_remap && i_jevent_ready;
  assign remap_jevent_ready = jevent_pick_remap && i_jevent_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jevent_hold_r <= 1'b0;
      jevent_hold_remap_r <= 1'b0;
    end else begin
      jevent_hold_r <= o_jevent_valid && !i_jevent_ready;
      jevent_hold_remap_r <= jevent_pick_remap;
    end
  end

  // block lists of allocated and claimed superblocks
  logic alloc_load_valid;
  logic alloc_load_ready;
  sb_t alloc_load_sb;
  logic alloc_loaded;
  logic claim_load_valid;
  logic claim_load_ready;
  sb_t claim_load_sb;
  logic claim_loaded;
  logic [VALID_W-1:0] loaded_capacity;
  logic release_valid;
  sb_t release_sb;
  logic [VALID_W-1:0] open_capacity;

  mft_blkmgr_lists #(
      .LIST_SLOTS(LIST_SLOTS),
      .VALID_W   (VALID_W)
  ) u_lists (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_sweep           (sweep_r),
      .i_alloc_load_valid(alloc_load_valid),
      .o_alloc_load_ready(alloc_load_ready),
      .i_alloc_load_sb   (alloc_load_sb),
      .o_alloc_loaded    (alloc_loaded),
      .i_claim_load_valid(claim_load_valid),
      .o_claim_load_ready(claim_load_ready),
      .i_claim_load_sb   (claim_load_sb),
      .o_claim_loaded    (claim_loaded),
      .o_loaded_capacity (loaded_capacity),
      .i_release_valid   (release_valid),
      .i_release_sb      (release_sb),
      .i_capacity_sb     (i_sb_event_sb),
      .o_capacity        (open_capacity),
      .i_blk_req_valid   (i_blk_req_valid),
      .o_blk_req_ready   (o_blk_req_ready),
      .i_blk_req_sb      (i_blk_req_sb),
      .i_blk_req_die     (i_blk_req_die),
      .o_blk_rsp_valid   (o_blk_rsp_valid),
      .o_blk_rsp         (o_blk_rsp),
      .i_gc_blk_req_valid(i_gc_blk_req_valid),
      .o_gc_blk_req_ready(o_gc_blk_req_ready),
      .i_gc_blk_req_sb   (i_gc_blk_req_sb),
      .i_gc_blk_req_die  (i_gc_blk_req_die),
      .o_gc_blk_rsp_valid(o_gc_blk_rsp_valid),
      .o_gc_blk_rsp      (o_gc_blk_rsp),
      .i_grown_valid     (i_grown_valid),
      .o_grown_ready     (o_grown_ready),
      .i_grown           (i_grown),
      .o_mem_rd_req_valid(o_mem_rd_req_valid),
      .i_mem_rd_req_ready(i_mem_rd_req_ready),
      .o_mem_rd_req      (o_mem_rd_req),
      .i_mem_rd_rsp_valid(i_mem_rd_rsp_valid),
      .i_mem_rd_rsp      (i_mem_rd_rsp),
      .o_log_valid       (o_log_valid),
      .i_log_ready       (i_log_ready),
      .o_log             (o_log),
      .i_remap_wr_valid  (i_remap_wr_valid),
      .o_remap_wr_ready  (o_remap_wr_ready),
      .i_remap_wr        (i_remap_wr),
      .o_jevent_valid    (remap_jevent_valid),
      .i_jevent_ready    (remap_jevent_ready),
      .o_jevent          (remap_jevent),
      .o_mem_wr_req_valid(o_mem_wr_req_valid),
      .i_mem_wr_req_ready(i_mem_wr_req_ready),
      .o_mem_wr_req      (o_mem_wr_req),
      .i_mem_wr_rsp_valid(i_mem_wr_rsp_valid),
      .i_mem_wr_rsp      (i_mem_wr_rsp)
  );

  // selection trees
  logic upd_valid;
  logic upd_ready;
  select_leaf_t upd;
  logic victim_root_valid;
  sb_t victim_root_sb;
  logic wear_root_valid;
  sb_t wear_root_sb;

  mft_blkmgr_select u_select (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_policy      (i_cfg.gc_policy),
      .i_seq_head    (i_seq_head),
      .i_upd_valid   (upd_valid),
      .o_upd_ready   (upd_ready),
      .i_upd         (upd),
      .o_victim_valid(victim_root_valid),
      .o_victim_sb   (victim_root_sb),
      .o_wear_valid  (wear_root_valid),
      .o_wear_sb     (wear_root_sb),
      .o_wear_erases (o_wear_erases)
  );

  assign o_wear_valid = wear_root_valid;
  assign o_wear_sb = wear_root_sb;

  // superblock table, free pool, claims and commands
  logic open_taken;
  logic table_update_rd;
  logic table_update_wr;
  logic readout_table_rd;
  logic readout_claim;
  logic [ERASE_W-1:0] table_erases;
  logic [2:0] table_state;
  logic [1:0] table_stream;
  logic count_table_rd;
  sb_t count_table_sb;
  logic [VALID_W-1:0] count_table_valid;
  logic table_hold;
  logic old_written;
  sb_t old_written_sb;
  logic new_written;
  sb_t new_written_sb;
  logic refresh;

  mft_blkmgr_table #(
      .VALID_W(VALID_W),
      .ERASE_W(ERASE_W)
  ) u_table (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cfg               (i_cfg),
      .i_sweep             (sweep_r),
      .i_sweep_table       (sweep_table),
      .i_sweep_sb          (sweep_addr_r[SB_W-1:0]),
      .i_sb_alloc_req_valid(i_sb_alloc_req_valid),
      .o_sb_alloc_req_ready(o_sb_alloc_req_ready),
      .i_sb_alloc_req      (i_sb_alloc_req),
      .i_sb_alloc_replace  (i_sb_alloc_replace),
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
      .i_restore_valid     (i_restore_valid),
      .o_restore_ready     (o_restore_ready),
      .i_restore           (i_restore),
      .i_lost_valid        (i_lost_valid),
      .o_lost_ready        (o_lost_ready),
      .i_lost_sb           (i_lost_sb),
      .i_victim_req_valid  (i_victim_req_valid),
      .o_victim_req_ready  (o_victim_req_ready),
      .i_victim_req        (i_victim_req),
      .o_victim_rsp_valid  (o_victim_rsp_valid),
      .o_victim_rsp        (o_victim_rsp),
      .i_victim_root_valid (victim_root_valid),
      .i_victim_root_sb    (victim_root_sb),
      .i_wear_root_valid   (wear_root_valid),
      .i_wear_root_sb      (wear_root_sb),
      .i_sb_cmd_valid      (i_sb_cmd_valid),
      .o_sb_cmd_ready      (o_sb_cmd_ready),
      .i_sb_cmd            (i_sb_cmd),
      .o_sb_cmd_rsp_valid  (o_sb_cmd_rsp_valid),
      .o_sb_cmd_rsp        (o_sb_cmd_rsp),
      .i_mark_valid        (i_mark_valid),
      .o_mark_ready        (o_mark_ready),
      .i_mark_sb           (i_mark_sb),
      .o_refresh_valid     (o_refresh_valid),
      .o_refresh_sb        (o_refresh_sb),
      .o_jevent_valid      (table_jevent_valid),
      .i_jevent_ready      (table_jevent_ready),
      .o_jevent            (table_jevent),
      .o_alloc_load_valid  (alloc_load_valid),
      .i_alloc_load_ready  (alloc_load_ready),
      .o_alloc_load_sb     (alloc_load_sb),
      .i_alloc_loaded      (alloc_loaded),
      .o_claim_load_valid  (claim_load_valid),
      .i_claim_load_ready  (claim_load_ready),
      .o_claim_load_sb     (claim_load_sb),
      .i_claim_loaded      (claim_loaded),
      .i_loaded_capacity   (loaded_capacity),
      .o_release_valid     (release_valid),
      .o_release_sb        (release_sb),
      .i_capacity          (open_capacity),
      .o_count_rd          (count_table_rd),
      .o_count_sb          (count_table_sb),
      .i_count             (count_table_valid),
      .o_count_hold        (table_hold),
      .i_old_written       (old_written),
      .i_old_written_sb    (old_written_sb),
      .i_new_written       (new_written),
      .i_new_written_sb    (new_written_sb),
      .i_refresh           (refresh),
      .o_upd_valid         (upd_valid),
      .i_upd_ready         (upd_ready),
      .o_upd               (upd),
      .o_free_count        (o_free_count),
      .o_erase_max         (o_erase_max),
      .i_sb_select         (i_sb_select),
      .i_readout_rd        (readout_table_rd),
      .i_readout_claim     (readout_claim),
      .o_update_rd         (table_update_rd),
      .o_update_wr         (table_update_wr),
      .o_rd_erases         (table_erases),
      .o_rd_state          (table_state),
      .o_rd_stream         (table_stream),
      .i_snap_rd           (snap_rd),
      .i_snap_sb           (i_snap_req_sb),
      .o_snap_free         (snap_table_free),
      .o_snap_state        (snap_state),
      .o_snap_stream       (snap_stream),
      .o_snap_no_summary   (snap_no_summary),
      .o_snap_erases       (snap_erases),
      .o_snap_close_stamp  (snap_close_stamp)
  );

  // address to superblock, reverse spare table and open stamps
  logic count_valid;
  lba_t count_lba;
  logic count_walk;
  logic count_poisoned;
  logic count_old_mapped;
  sb_t  count_old_sb;
  logic count_new_mapped;
  sb_t  count_new_sb;
  logic count_hold;
  logic recount_hold;

  assign count_hold = table_hold || recount_hold || readout_claim;

  // spare map and the merged reverse spare table writes
  logic spare_wr_valid;
  logic [DIE_ID_W+PLANE_W-1:0] spare_wr_plane;
  logic [$clog2(SPARE_SLOTS)-1:0] spare_wr_index;
  logic spare_wr_used;
  sb_t spare_wr_sb;

  mft_blkmgr_spares #(
      .SPARE_SLOTS(SPARE_SLOTS)
  ) u_spares (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_sweep          (sweep_r),
      .i_sweep_addr     (sweep_addr_r[REVERSE_ADDR_W-1:0]),
      .i_format_wr_valid(i_spare_wr_valid),
      .i_format_wr_plane(i_spare_wr_plane),
      .i_format_wr_index(i_spare_wr_index),
      .i_format_wr_used (i_spare_wr_used),
      .i_format_wr_sb   (i_spare_wr_sb),
      .i_claim_valid    (i_spare_claim_valid),
      .o_claim_ready    (o_spare_claim_ready),
      .i_claim_plane    (i_spare_claim_plane),
      .i_claim_index    (i_spare_claim_index),
      .i_claim_sb       (i_spare_claim_sb),
      .i_query_valid    (i_spare_query_valid),
      .o_query_ready    (o_spare_query_ready),
      .i_query_plane    (i_spare_query_plane),
      .o_query_rsp_valid(o_spare_query_rsp_valid),
      .o_query_rsp_found(o_spare_query_rsp_found),
      .o_query_rsp_index(o_spare_query_rsp_index),
      .o_spare_wr_valid (spare_wr_valid),
      .o_spare_wr_plane (spare_wr_plane),
      .o_spare_wr_index (spare_wr_index),
      .o_spare_wr_used  (spare_wr_used),
      .o_spare_wr_sb    (spare_wr_sb)
  );

  mft_blkmgr_locate #(
      .SPARE_SLOTS(SPARE_SLOTS)
  ) u_locate (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_sweep           (sweep_r),
      .i_sweep_table     (sweep_table),
      .i_sweep_addr      (sweep_addr_r[REVERSE_ADDR_W-1:0]),
      .i_result_valid    (i_result_valid),
      .o_result_ready    (o_result_ready),
      .i_result          (i_result),
      .i_hold            (count_hold),
      .o_count_valid     (count_valid),
      .o_count_lba       (count_lba),
      .o_count_walk      (count_walk),
      .o_count_poisoned  (count_poisoned),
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
      .i_spare_wr_valid  (spare_wr_valid),
      .i_spare_wr_plane  (spare_wr_plane),
      .i_spare_wr_index  (spare_wr_index),
      .i_spare_wr_used   (spare_wr_used),
      .i_spare_wr_sb     (spare_wr_sb),
      .i_snap_rd         (snap_rd),
      .i_snap_sb         (i_snap_req_sb),
      .o_snap_free       (snap_stamp_free),
      .o_snap_open_stamp (snap_open_stamp)
  );

  // The snapshot reads both RAMs in one cycle that neither uses. An entry written in that cycle
  // reads as before the write, which the snapshot allows.
  assign o_snap_req_ready = snap_table_free && snap_stamp_free;
  assign snap_rd = i_snap_req_valid && o_snap_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_rsp_valid_r <= 1'b0;
    end else begin
      snap_rsp_valid_r <= snap_rd;
    end
  end

  assign o_snap_rsp_valid = snap_rsp_valid_r;
  assign o_snap_rsp = '{
          close_stamp: snap_close_stamp,
          open_stamp: snap_open_stamp,
          reserved: '0,
          erases: snap_erases,
          no_summary: snap_no_summary,
          stream: snap_stream,
          state: snap_state
      };

  // recount window and set control
  logic write_live;
  logic write_shadow;
  logic walked;
  logic sets_idle;
  logic live;
  logic shadow_clear;
  sb_t  shadow_clear_sb;

  mft_blkmgr_recount u_recount (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_sweep         (sweep_r),
      .i_count_valid   (count_valid),
      .i_count_lba     (count_lba),
      .i_count_walk    (count_walk),
      .i_count_poisoned(count_poisoned),
      .o_write_live    (write_live),
      .o_write_shadow  (write_shadow),
      .o_walked        (walked),
      .i_sets_idle     (sets_idle),
      .o_hold          (recount_hold),
      .o_live          (live),
      .o_clear         (shadow_clear),
      .o_clear_sb      (shadow_clear_sb),
      .o_refresh       (refresh),
      .i_start_valid   (i_recount_start_valid),
      .o_start_ready   (o_recount_start_ready),
      .o_wanted        (o_recount_wanted),
      .o_busy          (o_recount_busy),
      .o_done          (o_recount_done)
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
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sweep_table     (sweep_table),
      .i_sweep_sb        (sweep_addr_r[SB_W-1:0]),
      .i_count_valid     (count_valid),
      .i_count_old_mapped(count_old_mapped),
      .i_count_old_sb    (count_old_sb),
      .i_count_new_mapped(count_new_mapped),
      .i_count_new_sb    (count_new_sb),
      .i_write_live      (write_live),
      .i_write_shadow    (write_shadow),
      .i_write_shadow_old(write_shadow && !count_walk),
      .i_live            (live),
      .i_shadow_clear    (shadow_clear),
      .i_shadow_clear_sb (shadow_clear_sb),
      .o_sets_idle       (sets_idle),
      .i_table_rd        (count_table_rd),
      .i_table_sb        (count_table_sb),
      .o_table_valid     (count_table_valid),
      .o_old_written     (old_written),
      .o_old_written_sb  (old_written_sb),
      .o_new_written     (new_written),
      .o_new_written_sb  (new_written_sb),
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
      .i_capacity        (full_capacity_r)
  );

  // superblock readout
  mft_blkmgr_readout #(
      .ERASE_W        (ERASE_W),
      .READOUT_VALID_W(READOUT_VALID_W),
      .READOUT_ERASE_W(READOUT_ERASE_W)
  ) u_readout (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_sweep          (sweep_r),
      .i_sb_select      (i_sb_select),
      .o_claim          (readout_claim),
      .i_table_update_rd(table_update_rd),
      .i_table_update_wr(table_update_wr),
      .o_table_rd       (readout_table_rd),
      .i_table_erases   (table_erases),
      .i_table_state    (table_state),
      .i_table_stream   (table_stream),
      .i_inc_update_rd  (inc_update_rd || count_table_rd),
      .i_inc_update_wr  (inc_update_wr),
      .o_inc_rd         (readout_inc_rd),
      .i_inc_count      (inc_count),
      .i_dec_update_rd  (dec_update_rd || count_table_rd),
      .i_dec_update_wr  (dec_update_wr),
      .o_dec_rd         (readout_dec_rd),
      .i_dec_count      (dec_count),
      .o_sb_valid       (o_sb_valid),
      .o_sb_erases      (o_sb_erases),
      .o_sb_state       (o_sb_state),
      .o_sb_stream      (o_sb_stream)
  );

  logic unused_walked;
  assign unused_walked = walked;

  // checks
  a_hold_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(count_hold));
  a_victim_rsp_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_victim_rsp_valid |=> !o_victim_rsp_valid);

endmodule
