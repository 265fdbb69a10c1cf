module mft_top
  import mft_pkg::*;
#(
    parameter bit MAP_CACHE = 1'b1,
    parameter bit HOT_COLD = 1'b1,
    parameter bit READ_DISTURB = 1'b1,
    parameter int unsigned SCAN_ENTRIES = 16777216,
    parameter int unsigned STALL_CYCLES = 2000000
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_axi_rst_n,

    // host commands and completions
    input  logic                                   i_cmd_valid,
    output logic                                   o_cmd_ready,
    input  host_desc_t                             i_cmd,
    output logic                                   o_cpl_valid,
    input  logic                                   i_cpl_ready,
    output host_cpl_t                              o_cpl,

    // buffer handles
    input  logic                                   i_hal_valid,
    output logic                                   o_hal_ready,
    input  handle_t                                i_hal_handle,
    output logic                                   o_hfree_valid,
    input  logic                                   i_hfree_ready,
    output handle_t                                o_hfree_handle,

    // axi4 manager
    output logic                                   o_axi_arvalid,
    input  logic                                   i_axi_arready,
    output logic [AXI_ADDR_W-1:0]                  o_axi_araddr,
    output logic [AXI_ID_W-1:0]                    o_axi_arid,
    output logic [7:0]                             o_axi_arlen,
    output logic [2:0]                             o_axi_arsize,
    output logic [1:0]                             o_axi_arburst,
    input  logic                                   i_axi_rvalid,
    output logic                                   o_axi_rready,
    input  logic [AXI_DATA_W-1:0]                  i_axi_rdata,
    input  logic [AXI_ID_W-1:0]                    i_axi_rid,
    input  logic [1:0]                             i_axi_rresp,
    input  logic                                   i_axi_rlast,
    output logic                                   o_axi_awvalid,
    input  logic                                   i_axi_awready,
    output logic [AXI_ADDR_W-1:0]                  o_axi_awaddr,
    output logic [AXI_ID_W-1:0]                    o_axi_awid,
    output logic [7:0]                             o_axi_awlen,
    output logic [2:0]                             o_axi_awsize,
    output logic [1:0]                             o_axi_awburst,
    output logic                                   o_axi_wvalid,
    input  logic                                   i_axi_wready,
    output logic [AXI_DATA_W-1:0]                  o_axi_wdata,
    output logic [AXI_STRB_W-1:0]                  o_axi_wstrb,
    output logic                                   o_axi_wlast,
    input  logic                                   i_axi_bvalid,
    output logic                                   o_axi_bready,
    input  logic [AXI_ID_W-1:0]                    i_axi_bid,
    input  logic [1:0]                             i_axi_bresp,

    // nand channel queues
    output logic [NUM_CHANNELS-1:0]                o_ch_op_valid,
    input  logic [NUM_CHANNELS-1:0]                i_ch_op_ready,
    output ch_op_t [NUM_CHANNELS-1:0]              o_ch_op,
    input  logic [NUM_CHANNELS-1:0]                i_ch_cpl_valid,
    output logic [NUM_CHANNELS-1:0]                o_ch_cpl_ready,
    input  ch_cpl_t [NUM_CHANNELS-1:0]             i_ch_cpl,

    // axi4-lite registers
    input  logic                                   i_axil_awvalid,
    output logic                                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0]                 i_axil_awaddr,
    input  logic                                   i_axil_wvalid,
    output logic                                   o_axil_wready,
    input  logic [AXIL_DATA_W-1:0]                 i_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0]               i_axil_wstrb,
    output logic                                   o_axil_bvalid,
    input  logic                                   i_axil_bready,
    output logic [1:0]                             o_axil_bresp,
    input  logic                                   i_axil_arvalid,
    output logic                                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0]                 i_axil_araddr,
    output logic                                   o_axil_rvalid,
    input  logic                                   i_axil_rready,
    output logic [AXIL_DATA_W-1:0]                 o_axil_rdata,
    output logic [1:0]                             o_axil_rresp,

    output logic                                   o_irq
);

  // spare blocks per plane that the reverse spare table holds
  localparam int unsigned SPARE_SLOTS = 32;
  localparam int unsigned SPARE_W = $clog2(SPARE_SLOTS);

  // port valids and readies of the units
  logic cmd_ready_unit;
  logic cpl_valid_unit;
  logic hfree_valid_unit;
  logic hal_ready_unit;
  logic [NUM_CHANNELS-1:0] ch_op_valid_unit;
  logic axil_bvalid_unit;
  logic axil_rvalid_unit;

  // Registered valids and readies keep their old value in the first cycle of a reset, so the
  // ports are gated with the reset input to stay quiet for the whole reset.
  assign o_cmd_ready   = i_rst_n && cmd_ready_unit;
  assign o_cpl_valid   = i_rst_n && cpl_valid_unit;
  assign o_hfree_valid = i_rst_n && hfree_valid_unit;
  assign o_hal_ready   = i_rst_n && hal_ready_unit;
  assign o_ch_op_valid = i_rst_n ? ch_op_valid_unit : '0;
  assign o_axil_bvalid = i_rst_n && axil_bvalid_unit;
  assign o_axil_rvalid = i_rst_n && axil_rvalid_unit;

  // configuration and state
  mft_cfg_t cfg;
  blk_state_e state;
  logic active;
  logic running;
  logic format_start;
  logic format_done;
  logic anchor_format_valid;
  logic anchor_fail;
  logic rebuild_start;
  logic rebuild_done;
  logic rb_restore_valid;
  logic rb_restore_ready;
  sb_restore_t rb_restore;
  logic rb_seq_set_valid;
  seq_t rb_seq_set;
  logic recount_done;
  logic rb_jrestart_valid;
  jpage_t rb_jrestart_oldest;
  jpage_t rb_jrestart_raise;
  seq_t rb_jrestart_floor;
  logic rb_anchor_load_valid;
  mft_journal_ckpt_pkg::anchor_load_t rb_anchor_load;
  logic rb_anchor_gen_valid;
  logic rb_anchor_gen_ready;
  logic [JGEN_W-1:0] rb_anchor_gen_generation;
  jpage_t rb_anchor_gen_page;
  logic rb_anchor_gen_done;
  logic rb_gen_valid;
  logic rb_gen_ready;
  jgen_t rb_gen;
  logic rb_hold_end_valid;
  logic rb_hold_end_ready;
  logic fatal;
  logic recount_busy;
  sb_t sb_select;
  logic [16:0] sb_valid;
  logic [19:0] sb_erases;
  logic [2:0] sb_state;
  logic [1:0] sb_stream;

  // events and log
  mft_events_t events;
  logic [NUM_LOG_SOURCES-1:0] log_valid;
  logic [NUM_LOG_SOURCES-1:0] log_ready;
  log_entry_t [NUM_LOG_SOURCES-1:0] log_entry;
  logic ev_host_slot;
  logic ev_reloc_slot;
  logic ev_pad_slot;
  logic ev_meta_slot;
  logic ev_erase;
  logic ev_cmd_error;
  logic ev_dropped_cpl;
  logic ev_dropped_axi;

  // intake and hazard
  logic unit_valid;
  logic unit_ready;
  host_unit_t unit;
  logic flush_valid;
  logic flush_ready;
  tag_t flush_tag;
  logic flush_done_valid;
  logic flush_done_ready;
  tag_t flush_done_tag;
  logic ack_valid;
  logic ack_ready;
  unit_done_t ack;
  logic hz_done_valid;
  logic hz_done_ready;
  unit_done_t hz_done;
  logic read_retire_valid;
  logic read_retire;

  // hazard and placement
  logic punit_valid;
  logic punit_ready;
  place_unit_t punit;
  logic seq_report_valid;
  logic seq_report_ready;
  seq_report_t seq_report;
  logic prog_report_valid;
  logic prog_report_ready;
  prog_report_t prog_report;
  logic holder_release_valid;
  logic holder_release_ready;
  holder_t holder_release;

  // translation engine
  logic [NUM_XC-1:0] xreq_valid;
  logic [NUM_XC-1:0] xreq_ready;
  xlate_req_t [NUM_XC-1:0] xreq;
  logic [NUM_XC-1:0] xrsp_valid;
  xlate_rsp_t [NUM_XC-1:0] xrsp;
  logic result_valid;
  logic result_ready;
  xlate_result_t result;

  // memory clients
  logic [NUM_MR-1:0] mem_rd_req_valid;
  logic [NUM_MR-1:0] mem_rd_req_ready;
  mem_rd_req_t [NUM_MR-1:0] mem_rd_req;
  logic [NUM_MR-1:0] mem_rd_rsp_valid;
  mem_rd_rsp_t [NUM_MR-1:0] mem_rd_rsp;
  logic [NUM_MW-1:0] mem_wr_req_valid;
  logic [NUM_MW-1:0] mem_wr_req_ready;
  mem_wr_req_t [NUM_MW-1:0] mem_wr_req;
  logic [NUM_MW-1:0] mem_wr_rsp_valid;
  mem_wr_rsp_t [NUM_MW-1:0] mem_wr_rsp;

  // die scheduler clients
  logic [NUM_SC-1:0] job_valid;
  logic [NUM_SC-1:0] job_ready;
  sched_job_t [NUM_SC-1:0] job;
  logic [NUM_SC-1:0] done_valid;
  logic [NUM_SC-1:0] done_ready;
  sched_done_t [NUM_SC-1:0] done;
  logic grp_req_valid;
  logic grp_req_ready;
  group_t grp_req;
  logic slot_valid;
  logic slot_ready;
  slot_op_t slot;

  // placement and block manager
  logic sb_alloc_req_valid;
  logic sb_alloc_req_ready;
  stream_e sb_alloc_req;
  logic sb_alloc_replace;
  logic sb_alloc_rsp_valid;
  logic sb_alloc_rsp_ready;
  sb_t sb_alloc_rsp;
  logic sb_event_valid;
  logic sb_event_ready;
  logic sb_event_close;
  sb_t sb_event_sb;
  stream_e sb_event_stream;
  seq_t sb_event_stamp;
  logic blk_req_valid;
  logic blk_req_ready;
  sb_t blk_req_sb;
  die_id_t blk_req_die;
  logic blk_rsp_valid;
  die_blocks_t blk_rsp;
  logic sbinfo_req_valid;
  logic sbinfo_req_ready;
  ppa_t sbinfo_req;
  logic sbinfo_rsp_valid;
  sb_info_t sbinfo_rsp;
  logic place_info_valid;
  logic place_info_ready;
  ppa_t place_info;
  logic wear_info_valid;
  logic wear_info_ready;
  ppa_t wear_info;
  logic info_hold_r;
  logic info_hold_wear_r;
  logic info_pick_wear;
  logic info_owner_wear;
  logic info_owner_room;
  logic info_owner_valid;
  logic [SB_W:0] free_count;
  logic trunc_push_valid;
  logic trunc_push_ready;
  sb_t trunc_push;
  logic pool_push_valid;
  logic pool_push_ready;
  sb_t pool_push;
  logic snap_req_valid;
  logic snap_req_ready;
  sb_t snap_req_sb;
  logic snap_rsp_valid;
  sb_snapshot_t snap_rsp;
  logic sb_name_req_valid;
  logic sb_name_req_ready;
  sb_t sb_name_req;
  logic sb_named_valid;
  logic sb_named_ready;
  sb_t sb_named;
  logic sb_named_meta;
  logic jforce_valid;
  logic jforce_ready;
  seq_t jforce_seq;
  seq_t slow;
  seq_t durable_slow;

  // garbage collection
  logic stream_done_valid;
  logic stream_done_ready;
  mft_place_pkg::stream_done_t stream_done;
  logic reloc_slot_valid;
  logic reloc_slot_ready;
  mft_place_pkg::stream_slot_t reloc_slot;
  logic reloc_done_valid;
  logic reloc_done_ready;
  logic seal_reloc;
  logic reloc_starved;
  logic host_hold;
  logic host_placed;
  logic seq_wait;
  logic epoch_flip;
  logic epoch_drained;
  logic jbar_valid;
  logic jbar_ready;
  logic jbar_done_valid;
  logic jbar_done_ready;
  logic victim_req_valid;
  logic victim_req_ready;
  victim_req_t victim_req;
  logic victim_rsp_valid;
  victim_rsp_t victim_rsp;
  logic sb_cmd_valid;
  logic sb_cmd_ready;
  sb_cmd_t sb_cmd;
  logic sb_cmd_rsp_valid;
  sb_cmd_rsp_t sb_cmd_rsp;
  logic gc_blk_req_valid;
  logic gc_blk_req_ready;
  sb_t gc_blk_req_sb;
  die_id_t gc_blk_req_die;
  logic gc_blk_rsp_valid;
  die_blocks_t gc_blk_rsp;
  logic maint_valid;
  logic maint_ready;
  maint_req_t maint;
  logic blkmgr_init_done;
  logic spare_wr_valid;
  logic [DIE_ID_W+PLANE_W-1:0] spare_wr_plane;
  logic [SPARE_W-1:0] spare_wr_index;
  logic spare_wr_used;
  sb_t spare_wr_sb;

  // wear and refresh
  logic [ERASES_W-1:0] erase_max;
  logic wear_valid;
  sb_t wear_sb;
  logic [ERASES_W-1:0] wear_erases;
  logic mark_valid;
  logic mark_ready;
  sb_t mark_sb;
  logic refresh_valid;
  sb_t refresh_sb;
  logic [1:0] tap_valid;
  logic [1:0] tap_ready;
  wear_tap_t [1:0] tap;
  logic host_done_ready;
  logic gc_done_ready;

  // journal
  logic bm_result_valid;
  logic bm_result_ready;
  logic jn_result_valid;
  logic jn_result_ready;
  logic bm_event_valid;
  logic bm_event_ready;
  logic jn_event_valid;
  logic jn_event_ready;
  logic jevent_valid;
  logic jevent_ready;
  jevent_t jevent;
  logic meta_slot_valid;
  logic meta_slot_ready;
  mft_place_pkg::stream_slot_t meta_slot;
  logic meta_done_valid;
  logic meta_done_ready;
  logic seal_meta;

  // valid-count recount
  logic recount_start_valid;
  logic recount_start_ready;
  logic recount_wanted;

  // register file
  mft_regs #(
      .HOT_COLD    (HOT_COLD),
      .READ_DISTURB(READ_DISTURB)
  ) u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_axil_awvalid (i_axil_awvalid),
      .o_axil_awready (o_axil_awready),
      .i_axil_awaddr  (i_axil_awaddr),
      .i_axil_wvalid  (i_axil_wvalid),
      .o_axil_wready  (o_axil_wready),
      .i_axil_wdata   (i_axil_wdata),
      .i_axil_wstrb   (i_axil_wstrb),
      .o_axil_bvalid  (axil_bvalid_unit),
      .i_axil_bready  (i_axil_bready),
      .o_axil_bresp   (o_axil_bresp),
      .i_axil_arvalid (i_axil_arvalid),
      .o_axil_arready (o_axil_arready),
      .i_axil_araddr  (i_axil_araddr),
      .o_axil_rvalid  (axil_rvalid_unit),
      .i_axil_rready  (i_axil_rready),
      .o_axil_rdata   (o_axil_rdata),
      .o_axil_rresp   (o_axil_rresp),
      .o_irq          (o_irq),
      .o_cfg          (cfg),
      .o_state        (state),
      .o_running      (running),
      .o_format_start (format_start),
      .i_format_done  (format_done),
      .o_rebuild_start(rebuild_start),
      .i_rebuild_done (rebuild_done),
      .i_fatal        (fatal),
      .i_recount_busy (recount_busy),
      .o_sb_select    (sb_select),
      .i_sb_valid     (sb_valid),
      .i_sb_erases    (sb_erases),
      .i_sb_state     (sb_state),
      .i_sb_stream    (sb_stream),
      .i_events       (events),
      .i_log_valid    (log_valid),
      .o_log_ready    (log_ready),
      .i_log          (log_entry)
  );

  // every completion and response seen in the idle state is left over from before the reset
  assign active = state != BLK_IDLE;

  always_comb begin
    events             = '0;
    events.host_slot   = ev_host_slot;
    events.reloc_slot  = ev_reloc_slot;
    events.pad_slot    = ev_pad_slot;
    events.meta_slot   = ev_meta_slot;
    events.erase       = ev_erase;
    events.cmd_error   = ev_cmd_error;
    events.dropped_cpl = ev_dropped_cpl;
    events.dropped_axi = ev_dropped_axi;
  end

  // host intake
  mft_intake u_intake (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_running          (running),
      .i_cfg              (cfg),
      .i_cmd_valid        (i_cmd_valid),
      .o_cmd_ready        (cmd_ready_unit),
      .i_cmd              (i_cmd),
      .o_cpl_valid        (cpl_valid_unit),
      .i_cpl_ready        (i_cpl_ready),
      .o_cpl              (o_cpl),
      .o_unit_valid       (unit_valid),
      .i_unit_ready       (unit_ready),
      .o_unit             (unit),
      .o_flush_valid      (flush_valid),
      .i_flush_ready      (flush_ready),
      .o_flush            (flush_tag),
      .i_flush_done_valid (flush_done_valid),
      .o_flush_done_ready (flush_done_ready),
      .i_flush_done       (flush_done_tag),
      .i_ack_valid        (ack_valid),
      .o_ack_ready        (ack_ready),
      .i_ack              (ack),
      .i_hz_done_valid    (hz_done_valid),
      .o_hz_done_ready    (hz_done_ready),
      .i_hz_done          (hz_done),
      .i_read_done_valid  (done_valid[SC_HOST] && tap_ready[0]),
      .o_read_done_ready  (host_done_ready),
      .i_read_done        (done[SC_HOST]),
      .o_read_retire_valid(read_retire_valid),
      .o_read_retire      (read_retire),
      .o_log_valid        (log_valid[SRC_INTAKE]),
      .i_log_ready        (log_ready[SRC_INTAKE]),
      .o_log              (log_entry[SRC_INTAKE]),
      .o_ev_cmd_error     (ev_cmd_error)
  );

  // same-lba hazard table
  logic drop_query_valid;
  logic drop_query_ready;
  hz_idx_t drop_query_idx;
  logic drop_rsp_valid;
  logic drop_rsp_drop;
  logic drop_free_valid;
  logic drop_free_ready;
  handle_t drop_free_handle;

  // Read lookups get enough response credit to cover the 150-cycle DRAM at one per 4 cycles.
  mft_hazard #(
      .RSP_DEPTH(64)
  ) u_hazard (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_unit_valid          (unit_valid),
      .o_unit_ready          (unit_ready),
      .i_unit                (unit),
      .o_punit_valid         (punit_valid),
      .i_punit_ready         (punit_ready),
      .o_punit               (punit),
      .i_seq_report_valid    (seq_report_valid),
      .o_seq_report_ready    (seq_report_ready),
      .i_seq_report          (seq_report),
      .i_prog_report_valid   (prog_report_valid),
      .o_prog_report_ready   (prog_report_ready),
      .i_prog_report         (prog_report),
      .i_drop_query_valid    (drop_query_valid),
      .o_drop_query_ready    (drop_query_ready),
      .i_drop_query_idx      (drop_query_idx),
      .o_drop_rsp_valid      (drop_rsp_valid),
      .o_drop_rsp_drop       (drop_rsp_drop),
      .o_xlook_valid         (xreq_valid[XC_HOST_READ]),
      .i_xlook_ready         (xreq_ready[XC_HOST_READ]),
      .o_xlook               (xreq[XC_HOST_READ]),
      .i_xlook_rsp_valid     (xrsp_valid[XC_HOST_READ]),
      .i_xlook_rsp           (xrsp[XC_HOST_READ]),
      .o_xcommit_valid       (xreq_valid[XC_COMMIT]),
      .i_xcommit_ready       (xreq_ready[XC_COMMIT]),
      .o_xcommit             (xreq[XC_COMMIT]),
      .i_xcommit_rsp_valid   (xrsp_valid[XC_COMMIT]),
      .i_xcommit_rsp         (xrsp[XC_COMMIT]),
      .o_hz_done_valid       (hz_done_valid),
      .i_hz_done_ready       (hz_done_ready),
      .o_hz_done             (hz_done),
      .o_read_job_valid      (job_valid[SC_HOST]),
      .i_read_job_ready      (job_ready[SC_HOST]),
      .o_read_job            (job[SC_HOST]),
      .o_holder_release_valid(holder_release_valid),
      .i_holder_release_ready(holder_release_ready),
      .o_holder_release      (holder_release),
      .o_drop_free_valid     (drop_free_valid),
      .i_drop_free_ready     (drop_free_ready),
      .o_drop_free_handle    (drop_free_handle),
      .o_log_valid           (log_valid[SRC_HAZARD]),
      .i_log_ready           (log_ready[SRC_HAZARD]),
      .o_log                 (log_entry[SRC_HAZARD]),
      .i_read_retire_valid   (read_retire_valid),
      .i_read_retire         (read_retire),
      .i_epoch_flip          (epoch_flip),
      .o_epoch_drained       (epoch_drained),
      .o_epoch               (),
      .o_seq_wait            (seq_wait),
      .o_table_full          ()
  );

  // translation engine
  mft_xlate #(
      .MAP_CACHE(MAP_CACHE)
  ) u_xlate (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg             (cfg),
      .i_xreq_valid      (xreq_valid),
      .o_xreq_ready      (xreq_ready),
      .i_xreq            (xreq),
      .o_xrsp_valid      (xrsp_valid),
      .o_xrsp            (xrsp),
      .o_result_valid    (result_valid),
      .i_result_ready    (result_ready),
      .o_result          (result),
      .o_mem_rd_req_valid(mem_rd_req_valid[MR_XLATE]),
      .i_mem_rd_req_ready(mem_rd_req_ready[MR_XLATE]),
      .o_mem_rd_req      (mem_rd_req[MR_XLATE]),
      .i_mem_rd_rsp_valid(mem_rd_rsp_valid[MR_XLATE]),
      .i_mem_rd_rsp      (mem_rd_rsp[MR_XLATE]),
      .o_mem_wr_req_valid(mem_wr_req_valid[MW_XLATE]),
      .i_mem_wr_req_ready(mem_wr_req_ready[MW_XLATE]),
      .o_mem_wr_req      (mem_wr_req[MW_XLATE]),
      .i_mem_wr_rsp_valid(mem_wr_rsp_valid[MW_XLATE]),
      .i_mem_wr_rsp      (mem_wr_rsp[MW_XLATE]),
      .o_log_valid       (log_valid[SRC_XLATE]),
      .i_log_ready       (log_ready[SRC_XLATE]),
      .o_log             (log_entry[SRC_XLATE]),
      .o_idle            ()
  );

  // placement
  seq_t seq_head;
  logic prog_fail_valid;
  logic prog_fail_ready;
  prog_fail_t prog_fail;

  mft_place #(
      .HOT_COLD(HOT_COLD)
  ) u_place (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cfg                 (cfg),
      .i_punit_valid         (punit_valid),
      .o_punit_ready         (punit_ready),
      .i_punit               (punit),
      .i_host_hold           (host_hold),
      .i_seq_wait            (seq_wait),
      .o_host_placed         (host_placed),
      .i_reloc_slot_valid    (reloc_slot_valid),
      .o_reloc_slot_ready    (reloc_slot_ready),
      .i_reloc_slot          (reloc_slot),
      .i_meta_slot_valid     (meta_slot_valid),
      .o_meta_slot_ready     (meta_slot_ready),
      .i_meta_slot           (meta_slot),
      .o_stream_done_valid   (stream_done_valid),
      .i_stream_done_ready   (stream_done_ready),
      .o_stream_done         (stream_done),
      .i_seal_req            ({seal_meta, seal_reloc, 2'b00}),
      .i_reloc_starved       (reloc_starved),
      .i_flush_valid         (flush_valid),
      .o_flush_ready         (flush_ready),
      .i_flush               (flush_tag),
      .o_flush_done_valid    (flush_done_valid),
      .i_flush_done_ready    (flush_done_ready),
      .o_flush_done          (flush_done_tag),
      .o_jforce_valid        (jforce_valid),
      .i_jforce_ready        (jforce_ready),
      .o_jforce_seq          (jforce_seq),
      .o_ack_valid           (ack_valid),
      .i_ack_ready           (ack_ready),
      .o_ack                 (ack),
      .o_seq_report_valid    (seq_report_valid),
      .i_seq_report_ready    (seq_report_ready),
      .o_seq_report          (seq_report),
      .o_prog_report_valid   (prog_report_valid),
      .i_prog_report_ready   (prog_report_ready),
      .o_prog_report         (prog_report),
      .i_holder_release_valid(holder_release_valid),
      .o_holder_release_ready(holder_release_ready),
      .i_holder_release      (holder_release),
      .o_drop_query_valid    (drop_query_valid),
      .i_drop_query_ready    (drop_query_ready),
      .o_drop_query_idx      (drop_query_idx),
      .i_drop_rsp_valid      (drop_rsp_valid),
      .i_drop_rsp_drop       (drop_rsp_drop),
      .i_drop_free_valid     (drop_free_valid),
      .o_drop_free_ready     (drop_free_ready),
      .i_drop_free_handle    (drop_free_handle),
      .o_hfree_valid         (hfree_valid_unit),
      .i_hfree_ready         (i_hfree_ready),
      .o_hfree_handle        (o_hfree_handle),
      .o_xreq_valid          (xreq_valid[XC_CLASSIFY]),
      .i_xreq_ready          (xreq_ready[XC_CLASSIFY]),
      .o_xreq                (xreq[XC_CLASSIFY]),
      .i_xrsp_valid          (xrsp_valid[XC_CLASSIFY]),
      .i_xrsp                (xrsp[XC_CLASSIFY]),
      .o_sb_alloc_req_valid  (sb_alloc_req_valid),
      .i_sb_alloc_req_ready  (sb_alloc_req_ready),
      .o_sb_alloc_req        (sb_alloc_req),
      .o_sb_alloc_replace    (sb_alloc_replace),
      .i_sb_alloc_rsp_valid  (sb_alloc_rsp_valid),
      .o_sb_alloc_rsp_ready  (sb_alloc_rsp_ready),
      .i_sb_alloc_rsp        (sb_alloc_rsp),
      .o_sb_event_valid      (sb_event_valid),
      .i_sb_event_ready      (sb_event_ready),
      .o_sb_event_close      (sb_event_close),
      .o_sb_event_sb         (sb_event_sb),
      .o_sb_event_stream     (sb_event_stream),
      .o_sb_event_stamp      (sb_event_stamp),
      .o_blk_req_valid       (blk_req_valid),
      .i_blk_req_ready       (blk_req_ready),
      .o_blk_req_sb          (blk_req_sb),
      .o_blk_req_die         (blk_req_die),
      .i_blk_rsp_valid       (blk_rsp_valid),
      .i_blk_rsp             (blk_rsp),
      .o_sbinfo_req_valid    (place_info_valid),
      .i_sbinfo_req_ready    (place_info_ready),
      .o_sbinfo_req          (place_info),
      .i_sbinfo_rsp_valid    (sbinfo_rsp_valid && !info_owner_wear),
      .i_sbinfo_rsp          (sbinfo_rsp),
      .i_free_count          (free_count),
      .o_sb_name_req_valid   (sb_name_req_valid),
      .i_sb_name_req_ready   (sb_name_req_ready),
      .o_sb_name_req         (sb_name_req),
      .i_sb_named_valid      (sb_named_valid),
      .o_sb_named_ready      (sb_named_ready),
      .i_sb_named            (sb_named),
      .i_sb_named_meta       (sb_named_meta),
      .o_prog_job_valid      (job_valid[SC_PLACE]),
      .i_prog_job_ready      (job_ready[SC_PLACE]),
      .o_prog_job            (job[SC_PLACE]),
      .i_prog_done_valid     (done_valid[SC_PLACE]),
      .o_prog_done_ready     (done_ready[SC_PLACE]),
      .i_prog_done           (done[SC_PLACE]),
      .i_grp_req_valid       (grp_req_valid),
      .o_grp_req_ready       (grp_req_ready),
      .i_grp_req             (grp_req),
      .o_slot_valid          (slot_valid),
      .i_slot_ready          (slot_ready),
      .o_slot                (slot),
      .o_mem_wr_req_valid    (mem_wr_req_valid[MW_PLACE]),
      .i_mem_wr_req_ready    (mem_wr_req_ready[MW_PLACE]),
      .o_mem_wr_req          (mem_wr_req[MW_PLACE]),
      .i_mem_wr_rsp_valid    (mem_wr_rsp_valid[MW_PLACE]),
      .i_mem_wr_rsp          (mem_wr_rsp[MW_PLACE]),
      .i_seq_set_valid       (format_start || rb_seq_set_valid),
      .i_seq_set             (format_start ? SEQ_W'(1) : rb_seq_set),
      .o_seq_head            (seq_head),
      .o_slow                (slow),
      .o_prog_fail_valid     (prog_fail_valid),
      .i_prog_fail_ready     (prog_fail_ready),
      .o_prog_fail           (prog_fail),
      .o_log_valid           (log_valid[SRC_PLACE]),
      .i_log_ready           (log_ready[SRC_PLACE]),
      .o_log                 (log_entry[SRC_PLACE]),
      .o_ev_host_slot        (ev_host_slot),
      .o_ev_reloc_slot       (ev_reloc_slot),
      .o_ev_pad_slot         (ev_pad_slot),
      .o_ev_meta_slot        (ev_meta_slot)
  );

  // error handler
  logic grown_valid;
  logic grown_ready;
  grown_bad_t grown;
  logic remap_wr_valid;
  logic remap_wr_ready;
  remap_wr_t remap_wr;
  logic format_push_valid;
  logic format_push_ready;
  sb_t format_push;
  logic errh_push_valid;
  logic errh_push_ready;
  sb_t errh_push;
  logic lost_valid;
  logic lost_ready;
  sb_t lost_sb;
  logic spare_query_valid;
  logic spare_query_ready;
  logic [DIE_ID_W+PLANE_W-1:0] spare_query_plane;
  logic spare_rsp_valid;
  logic spare_rsp_found;
  logic [SPARE_W-1:0] spare_rsp_index;
  logic spare_claim_valid;
  logic spare_claim_ready;
  logic [DIE_ID_W+PLANE_W-1:0] spare_claim_plane;
  logic [SPARE_W-1:0] spare_claim_index;
  sb_t spare_claim_sb;
  logic format_report_valid;
  logic format_report_ready;
  erase_report_t format_report;
  logic trunc_report_valid;
  logic trunc_report_ready;
  erase_report_t trunc_report;
  logic repair_busy;
  logic format_spare_busy;

  mft_errh u_errh (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_prog_fail_valid      (prog_fail_valid),
      .o_prog_fail_ready      (prog_fail_ready),
      .i_prog_fail            (prog_fail),
      .o_grown_valid          (grown_valid),
      .i_grown_ready          (grown_ready),
      .o_grown                (grown),
      .i_erase_done_valid     (done_valid[SC_GC] && done_ready[SC_GC] &&
                               done[SC_GC].ctx[SCHED_CTX_W-1-:2] == mft_gc_pkg::JOB_ERASE),
      .i_erase_done           (done[SC_GC]),
      .i_retire_valid         (sb_cmd_valid && sb_cmd_ready && sb_cmd.op == SBC_RETIRE),
      .i_retire_sb            (sb_cmd.sb),
      .i_round_valid          (sb_cmd_valid && sb_cmd_ready &&
                               (sb_cmd.op == SBC_ERASING || sb_cmd.op == SBC_ERASED)),
      .i_round_sb             (sb_cmd.sb),
      .i_format_report_valid  (format_report_valid),
      .o_format_report_ready  (format_report_ready),
      .i_format_report        (format_report),
      .i_trunc_report_valid   (trunc_report_valid),
      .o_trunc_report_ready   (trunc_report_ready),
      .i_trunc_report         (trunc_report),
      .o_busy                 (repair_busy),
      .i_spare_hold           (format_spare_busy),
      .o_remap_wr_valid       (remap_wr_valid),
      .i_remap_wr_ready       (remap_wr_ready),
      .o_remap_wr             (remap_wr),
      .o_free_push_valid      (errh_push_valid),
      .i_free_push_ready      (errh_push_ready),
      .o_free_push            (errh_push),
      .o_lost_valid           (lost_valid),
      .i_lost_ready           (lost_ready),
      .o_lost                 (lost_sb),
      .o_spare_query_valid    (spare_query_valid),
      .i_spare_query_ready    (spare_query_ready),
      .o_spare_query_plane    (spare_query_plane),
      .i_spare_query_rsp_valid(spare_rsp_valid),
      .i_spare_query_rsp_found(spare_rsp_found),
      .i_spare_query_rsp_index(spare_rsp_index),
      .o_spare_claim_valid    (spare_claim_valid),
      .i_spare_claim_ready    (spare_claim_ready),
      .o_spare_claim_plane    (spare_claim_plane),
      .o_spare_claim_index    (spare_claim_index),
      .o_spare_claim_sb       (spare_claim_sb),
      .o_job_valid            (job_valid[SC_ERRH]),
      .i_job_ready            (job_ready[SC_ERRH]),
      .o_job                  (job[SC_ERRH]),
      .i_done_valid           (done_valid[SC_ERRH]),
      .o_done_ready           (done_ready[SC_ERRH]),
      .i_done                 (done[SC_ERRH]),
      .o_log_valid            (log_valid[SRC_ERRH]),
      .i_log_ready            (log_ready[SRC_ERRH]),
      .o_log                  (log_entry[SRC_ERRH])
  );

  // block manager
  // Superblock lookups of placement and of the wear unit share the block manager's port, which
  // answers in order. Placement goes first, and a request offered but not taken is held.
  assign info_pick_wear = info_hold_r ? info_hold_wear_r : !place_info_valid;
  assign sbinfo_req_valid = info_owner_room && (info_pick_wear ? wear_info_valid : place_info_valid);
  assign sbinfo_req = info_pick_wear ? wear_info : place_info;
  assign place_info_ready = info_owner_room && !info_pick_wear && sbinfo_req_ready;
  assign wear_info_ready = info_owner_room && info_pick_wear && sbinfo_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_hold_r <= 1'b0;
      info_hold_wear_r <= 1'b0;
    end else begin
      info_hold_r <= sbinfo_req_valid && !sbinfo_req_ready;
      info_hold_wear_r <= info_pick_wear;
    end
  end

  mft_fifo #(
      .WIDTH(1),
      .DEPTH(4)
  ) u_info_owner (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sbinfo_req_valid && sbinfo_req_ready),
      .o_ready(info_owner_room),
      .i_data (info_pick_wear),
      .o_valid(info_owner_valid),
      .i_ready(sbinfo_rsp_valid),
      .o_data (info_owner_wear),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  mft_blkmgr u_blkmgr (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cfg                (cfg),
      .i_sb_alloc_req_valid (sb_alloc_req_valid),
      .o_sb_alloc_req_ready (sb_alloc_req_ready),
      .i_sb_alloc_req       (sb_alloc_req),
      .i_sb_alloc_replace   (sb_alloc_replace),
      .o_sb_alloc_rsp_valid (sb_alloc_rsp_valid),
      .i_sb_alloc_rsp_ready (sb_alloc_rsp_ready),
      .o_sb_alloc_rsp       (sb_alloc_rsp),
      .i_sb_event_valid     (bm_event_valid),
      .o_sb_event_ready     (bm_event_ready),
      .i_sb_event_close     (sb_event_close),
      .i_sb_event_sb        (sb_event_sb),
      .i_sb_event_stream    (sb_event_stream),
      .i_sb_event_stamp     (sb_event_stamp),
      .i_blk_req_valid      (blk_req_valid),
      .o_blk_req_ready      (blk_req_ready),
      .i_blk_req_sb         (blk_req_sb),
      .i_blk_req_die        (blk_req_die),
      .o_blk_rsp_valid      (blk_rsp_valid),
      .o_blk_rsp            (blk_rsp),
      .i_grown_valid        (grown_valid),
      .o_grown_ready        (grown_ready),
      .i_grown              (grown),
      .i_remap_wr_valid     (remap_wr_valid),
      .o_remap_wr_ready     (remap_wr_ready),
      .i_remap_wr           (remap_wr),
      .i_spare_claim_valid  (spare_claim_valid),
      .o_spare_claim_ready  (spare_claim_ready),
      .i_spare_claim_plane  (spare_claim_plane),
      .i_spare_claim_index  (spare_claim_index),
      .i_spare_claim_sb     (spare_claim_sb),
      .i_spare_query_valid  (spare_query_valid),
      .o_spare_query_ready  (spare_query_ready),
      .i_spare_query_plane  (spare_query_plane),
      .o_spare_query_rsp_valid(spare_rsp_valid),
      .o_spare_query_rsp_found(spare_rsp_found),
      .o_spare_query_rsp_index(spare_rsp_index),
      .i_gc_blk_req_valid   (gc_blk_req_valid),
      .o_gc_blk_req_ready   (gc_blk_req_ready),
      .i_gc_blk_req_sb      (gc_blk_req_sb),
      .i_gc_blk_req_die     (gc_blk_req_die),
      .o_gc_blk_rsp_valid   (gc_blk_rsp_valid),
      .o_gc_blk_rsp         (gc_blk_rsp),
      .i_victim_req_valid   (victim_req_valid),
      .o_victim_req_ready   (victim_req_ready),
      .i_victim_req         (victim_req),
      .o_victim_rsp_valid   (victim_rsp_valid),
      .o_victim_rsp         (victim_rsp),
      .i_sb_cmd_valid       (sb_cmd_valid),
      .o_sb_cmd_ready       (sb_cmd_ready),
      .i_sb_cmd             (sb_cmd),
      .o_sb_cmd_rsp_valid   (sb_cmd_rsp_valid),
      .o_sb_cmd_rsp         (sb_cmd_rsp),
      .o_jevent_valid       (jevent_valid),
      .i_jevent_ready       (jevent_ready),
      .o_jevent             (jevent),
      .o_erase_max          (erase_max),
      .i_seq_head           (seq_head),
      .o_wear_valid         (wear_valid),
      .o_wear_sb            (wear_sb),
      .o_wear_erases        (wear_erases),
      .i_mark_valid         (mark_valid),
      .o_mark_ready         (mark_ready),
      .i_mark_sb            (mark_sb),
      .o_refresh_valid      (refresh_valid),
      .o_refresh_sb         (refresh_sb),
      .o_log_valid          (log_valid[SRC_BLKMGR]),
      .i_log_ready          (log_ready[SRC_BLKMGR]),
      .o_log                (log_entry[SRC_BLKMGR]),
      .i_recount_start_valid(recount_start_valid),
      .o_recount_start_ready(recount_start_ready),
      .o_recount_wanted     (recount_wanted),
      .o_recount_busy       (recount_busy),
      .o_recount_done       (recount_done),
      .o_mem_rd_req_valid   (mem_rd_req_valid[MR_BLKMGR]),
      .i_mem_rd_req_ready   (mem_rd_req_ready[MR_BLKMGR]),
      .o_mem_rd_req         (mem_rd_req[MR_BLKMGR]),
      .i_mem_rd_rsp_valid   (mem_rd_rsp_valid[MR_BLKMGR]),
      .i_mem_rd_rsp         (mem_rd_rsp[MR_BLKMGR]),
      .o_mem_wr_req_valid   (mem_wr_req_valid[MW_BLKMGR]),
      .i_mem_wr_req_ready   (mem_wr_req_ready[MW_BLKMGR]),
      .o_mem_wr_req         (mem_wr_req[MW_BLKMGR]),
      .i_mem_wr_rsp_valid   (mem_wr_rsp_valid[MW_BLKMGR]),
      .i_mem_wr_rsp         (mem_wr_rsp[MW_BLKMGR]),
      .i_sbinfo_req_valid   (sbinfo_req_valid),
      .o_sbinfo_req_ready   (sbinfo_req_ready),
      .i_sbinfo_req         (sbinfo_req),
      .o_sbinfo_rsp_valid   (sbinfo_rsp_valid),
      .o_sbinfo_rsp         (sbinfo_rsp),
      .i_free_push_valid    (pool_push_valid),
      .o_free_push_ready    (pool_push_ready),
      .i_free_push          (pool_push),
      .i_restore_valid      (rb_restore_valid),
      .o_restore_ready      (rb_restore_ready),
      .i_restore            (rb_restore),
      .i_lost_valid         (lost_valid),
      .o_lost_ready         (lost_ready),
      .i_lost_sb            (lost_sb),
      .i_result_valid       (bm_result_valid),
      .o_result_ready       (bm_result_ready),
      .i_result             (result),
      .i_spare_wr_valid     (spare_wr_valid),
      .i_spare_wr_plane     (spare_wr_plane),
      .i_spare_wr_index     (spare_wr_index),
      .i_spare_wr_used      (spare_wr_used),
      .i_spare_wr_sb        (spare_wr_sb),
      .o_free_count         (free_count),
      .o_init_done          (blkmgr_init_done),
      .i_sb_select          (sb_select),
      .o_sb_valid           (sb_valid),
      .o_sb_erases          (sb_erases),
      .o_sb_state           (sb_state),
      .o_sb_stream          (sb_stream),
      .i_snap_req_valid     (snap_req_valid),
      .o_snap_req_ready     (snap_req_ready),
      .i_snap_req_sb        (snap_req_sb),
      .o_snap_rsp_valid     (snap_rsp_valid),
      .o_snap_rsp           (snap_rsp)
  );

  // Completions of host reads and of the collector's jobs are tapped for the wear unit, and wait
  // in the scheduler while its tap has no room.
  logic [1:0] gc_done_kind;

  assign done_ready[SC_HOST] = host_done_ready && tap_ready[0];
  assign done_ready[SC_GC] = gc_done_ready && tap_ready[1];

  assign gc_done_kind = done[SC_GC].ctx[SCHED_CTX_W-1-:2];

  always_comb begin
    tap_valid[0]     = done_valid[SC_HOST] && done_ready[SC_HOST];
    tap[0].erase     = 1'b0;
    tap[0].status    = done[SC_HOST].status;
    tap[0].bucket    = done[SC_HOST].bucket;
    tap[0].ppa       = done[SC_HOST].ppa;
    tap_valid[1]     = done_valid[SC_GC] && done_ready[SC_GC];
    tap[1].erase     = gc_done_kind == mft_gc_pkg::JOB_ERASE;
    tap[1].status    = done[SC_GC].status;
    tap[1].bucket    = done[SC_GC].bucket;
    tap[1].ppa       = done[SC_GC].ppa;
  end

  // wear leveling, refresh and read counters
  mft_wear #(
      .READ_DISTURB(READ_DISTURB),
      .SPARE_SLOTS (SPARE_SLOTS)
  ) u_wear (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .i_running         (running),
      .i_tap_valid       (tap_valid),
      .o_tap_ready       (tap_ready),
      .i_tap             (tap),
      .i_wear_valid      (wear_valid),
      .i_wear_sb         (wear_sb),
      .i_wear_erases     (wear_erases),
      .i_erase_max       (erase_max),
      .o_mark_valid      (mark_valid),
      .i_mark_ready      (mark_ready),
      .o_mark_sb         (mark_sb),
      .i_refresh_valid   (refresh_valid),
      .i_refresh_sb      (refresh_sb),
      .o_info_req_valid  (wear_info_valid),
      .i_info_req_ready  (wear_info_ready),
      .o_info_req        (wear_info),
      .i_info_rsp_valid  (sbinfo_rsp_valid && info_owner_wear),
      .i_info_rsp        (sbinfo_rsp),
      .o_maint_valid     (maint_valid),
      .i_maint_ready     (maint_ready),
      .o_maint           (maint),
      .o_mem_rd_req_valid(mem_rd_req_valid[MR_WEAR]),
      .i_mem_rd_req_ready(mem_rd_req_ready[MR_WEAR]),
      .o_mem_rd_req      (mem_rd_req[MR_WEAR]),
      .i_mem_rd_rsp_valid(mem_rd_rsp_valid[MR_WEAR]),
      .i_mem_rd_rsp      (mem_rd_rsp[MR_WEAR]),
      .o_mem_wr_req_valid(mem_wr_req_valid[MW_WEAR]),
      .i_mem_wr_req_ready(mem_wr_req_ready[MW_WEAR]),
      .o_mem_wr_req      (mem_wr_req[MW_WEAR]),
      .i_mem_wr_rsp_valid(mem_wr_rsp_valid[MW_WEAR]),
      .i_mem_wr_rsp      (mem_wr_rsp[MW_WEAR]),
      .o_log_valid       (log_valid[SRC_WEAR]),
      .i_log_ready       (log_ready[SRC_WEAR]),
      .o_log             (log_entry[SRC_WEAR])
  );

  // garbage collection
  mft_gc u_gc (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (cfg),
      .i_running          (running),
      .o_victim_req_valid (victim_req_valid),
      .i_victim_req_ready (victim_req_ready),
      .o_victim_req       (victim_req),
      .i_victim_rsp_valid (victim_rsp_valid),
      .i_victim_rsp       (victim_rsp),
      .o_sb_cmd_valid     (sb_cmd_valid),
      .i_sb_cmd_ready     (sb_cmd_ready),
      .o_sb_cmd           (sb_cmd),
      .i_sb_cmd_rsp_valid (sb_cmd_rsp_valid),
      .i_sb_cmd_rsp       (sb_cmd_rsp),
      .o_blk_req_valid    (gc_blk_req_valid),
      .i_blk_req_ready    (gc_blk_req_ready),
      .o_blk_req_sb       (gc_blk_req_sb),
      .o_blk_req_die      (gc_blk_req_die),
      .i_blk_rsp_valid    (gc_blk_rsp_valid),
      .i_blk_rsp          (gc_blk_rsp),
      .i_free_count       (free_count),
      .i_recount_busy     (recount_busy),
      .o_xreq_valid       (xreq_valid[XC_GC]),
      .i_xreq_ready       (xreq_ready[XC_GC]),
      .o_xreq             (xreq[XC_GC]),
      .i_xrsp_valid       (xrsp_valid[XC_GC]),
      .i_xrsp             (xrsp[XC_GC]),
      .o_job_valid        (job_valid[SC_GC]),
      .i_job_ready        (job_ready[SC_GC]),
      .o_job              (job[SC_GC]),
      .i_done_valid       (done_valid[SC_GC] && tap_ready[1]),
      .o_done_ready       (gc_done_ready),
      .i_done             (done[SC_GC]),
      .o_mem_rd_req_valid (mem_rd_req_valid[MR_GC]),
      .i_mem_rd_req_ready (mem_rd_req_ready[MR_GC]),
      .o_mem_rd_req       (mem_rd_req[MR_GC]),
      .i_mem_rd_rsp_valid (mem_rd_rsp_valid[MR_GC]),
      .i_mem_rd_rsp       (mem_rd_rsp[MR_GC]),
      .o_stream_slot_valid(reloc_slot_valid),
      .i_stream_slot_ready(reloc_slot_ready),
      .o_stream_slot      (reloc_slot),
      .i_stream_done_valid(reloc_done_valid),
      .o_stream_done_ready(reloc_done_ready),
      .i_stream_done      (stream_done),
      .o_seal_reloc       (seal_reloc),
      .o_reloc_starved    (reloc_starved),
      .i_hal_valid        (i_hal_valid),
      .o_hal_ready        (hal_ready_unit),
      .i_hal_handle       (i_hal_handle),
      .o_epoch_flip       (epoch_flip),
      .i_epoch_drained    (epoch_drained),
      .o_jbar_valid       (jbar_valid),
      .i_jbar_ready       (jbar_ready),
      .i_jbar_done_valid  (jbar_done_valid),
      .o_jbar_done_ready  (jbar_done_ready),
      .i_durable_slow     (durable_slow),
      .i_host_placed      (host_placed),
      .o_host_hold        (host_hold),
      .i_maint_valid      (maint_valid),
      .o_maint_ready      (maint_ready),
      .i_maint            (maint),
      .o_log_valid        (log_valid[SRC_GC]),
      .i_log_ready        (log_ready[SRC_GC]),
      .o_log              (log_entry[SRC_GC])
  );

  // result and event forks
  // The translation results and the superblock events fork to the block manager and the
  // journal. Each receiver takes a record once, and the sender's transfer completes in the cycle
  // the later one takes it, so a commit never precedes its journal record.
  mft_fork #(
      .N(2)
  ) u_result_fork (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(result_valid),
      .o_ready(result_ready),
      .o_valid({jn_result_valid, bm_result_valid}),
      .i_ready({jn_result_ready, bm_result_ready})
  );

  mft_fork #(
      .N(2)
  ) u_event_fork (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sb_event_valid),
      .o_ready(sb_event_ready),
      .o_valid({jn_event_valid, bm_event_valid}),
      .i_ready({jn_event_ready, bm_event_ready})
  );

  // journal
  mft_journal u_journal (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_cfg                  (cfg),
      .i_result_valid         (jn_result_valid),
      .o_result_ready         (jn_result_ready),
      .i_result               (result),
      .i_sb_event_valid       (jn_event_valid),
      .o_sb_event_ready       (jn_event_ready),
      .i_sb_event_close       (sb_event_close),
      .i_sb_event_sb          (sb_event_sb),
      .i_sb_event_stream      (sb_event_stream),
      .i_sb_event_stamp       (sb_event_stamp),
      .i_jevent_valid         (jevent_valid),
      .o_jevent_ready         (jevent_ready),
      .i_jevent               (jevent),
      .i_name_req_valid       (sb_name_req_valid),
      .o_name_req_ready       (sb_name_req_ready),
      .i_name_req             (sb_name_req),
      .o_named_valid          (sb_named_valid),
      .i_named_ready          (sb_named_ready),
      .o_named                (sb_named),
      .o_named_meta           (sb_named_meta),
      .i_jbar_valid           (jbar_valid),
      .o_jbar_ready           (jbar_ready),
      .o_jbar_done_valid      (jbar_done_valid),
      .i_jbar_done_ready      (jbar_done_ready),
      .i_jforce_valid         (jforce_valid),
      .o_jforce_ready         (jforce_ready),
      .i_jforce_seq           (jforce_seq),
      .i_slow                 (slow),
      .i_seq_head             (seq_head),
      .o_durable_slow         (durable_slow),
      .i_free_count           (free_count),
      .o_meta_slot_valid      (meta_slot_valid),
      .i_meta_slot_ready      (meta_slot_ready),
      .o_meta_slot            (meta_slot),
      .i_meta_done_valid      (meta_done_valid),
      .o_meta_done_ready      (meta_done_ready),
      .i_meta_done            (stream_done),
      .o_seal_meta            (seal_meta),
      .i_format_done          (format_done),
      .i_anchor_format_valid  (anchor_format_valid),
      .o_anchor_fail          (anchor_fail),
      .i_run                  (running),
      .i_restart_valid        (rb_jrestart_valid),
      .i_restart_oldest       (rb_jrestart_oldest),
      .i_restart_raise        (rb_jrestart_raise),
      .i_restart_floor        (rb_jrestart_floor),
      .i_anchor_load_valid    (rb_anchor_load_valid),
      .i_anchor_load          (rb_anchor_load),
      .i_anchor_gen_valid     (rb_anchor_gen_valid),
      .o_anchor_gen_ready     (rb_anchor_gen_ready),
      .i_anchor_gen_generation(rb_anchor_gen_generation),
      .i_anchor_gen_page      (rb_anchor_gen_page),
      .o_anchor_gen_done      (rb_anchor_gen_done),
      .i_gen_valid            (rb_gen_valid),
      .o_gen_ready            (rb_gen_ready),
      .i_gen                  (rb_gen),
      .i_hold_end_valid       (rb_hold_end_valid),
      .o_hold_end_ready       (rb_hold_end_ready),
      .o_sbt_req_valid        (snap_req_valid),
      .i_sbt_req_ready        (snap_req_ready),
      .o_sbt_req_sb           (snap_req_sb),
      .i_sbt_rsp_valid        (snap_rsp_valid),
      .i_sbt_rsp              (snap_rsp),
      .o_job_valid            (job_valid[SC_JOURNAL]),
      .i_job_ready            (job_ready[SC_JOURNAL]),
      .o_job                  (job[SC_JOURNAL]),
      .i_done_valid           (done_valid[SC_JOURNAL]),
      .o_done_ready           (done_ready[SC_JOURNAL]),
      .i_done                 (done[SC_JOURNAL]),
      .o_free_push_valid      (trunc_push_valid),
      .i_free_push_ready      (trunc_push_ready),
      .o_free_push            (trunc_push),
      .o_trunc_report_valid   (trunc_report_valid),
      .i_trunc_report_ready   (trunc_report_ready),
      .o_trunc_report         (trunc_report),
      .o_mem_rd_req_valid     (mem_rd_req_valid[MR_JOURNAL]),
      .i_mem_rd_req_ready     (mem_rd_req_ready[MR_JOURNAL]),
      .o_mem_rd_req           (mem_rd_req[MR_JOURNAL]),
      .i_mem_rd_rsp_valid     (mem_rd_rsp_valid[MR_JOURNAL]),
      .i_mem_rd_rsp           (mem_rd_rsp[MR_JOURNAL]),
      .o_xreq_valid           (xreq_valid[XC_JOURNAL]),
      .i_xreq_ready           (xreq_ready[XC_JOURNAL]),
      .o_xreq                 (xreq[XC_JOURNAL]),
      .i_xrsp_valid           (xrsp_valid[XC_JOURNAL]),
      .i_xrsp                 (xrsp[XC_JOURNAL]),
      .o_mem_wr_req_valid     (mem_wr_req_valid[MW_JOURNAL]),
      .i_mem_wr_req_ready     (mem_wr_req_ready[MW_JOURNAL]),
      .o_mem_wr_req           (mem_wr_req[MW_JOURNAL]),
      .i_mem_wr_rsp_valid     (mem_wr_rsp_valid[MW_JOURNAL]),
      .i_mem_wr_rsp           (mem_wr_rsp[MW_JOURNAL]),
      .o_log_valid            (log_valid[SRC_JOURNAL]),
      .i_log_ready            (log_ready[SRC_JOURNAL]),
      .o_log                  (log_entry[SRC_JOURNAL])
  );

  // free pool pushes of FORMAT, of the error handler and of journal truncation, in that order
  // of priority. The choice is held while the chosen push waits, so the block manager sees a
  // stable payload.
  typedef enum logic [1:0] {
    PUSH_FORMAT,
    PUSH_ERRH,
    PUSH_TRUNC
  } push_src_e;

  push_src_e push_pick;
  push_src_e push_hold_src_r;
  logic push_hold_r;

  always_comb begin
    if (push_hold_r) begin
      push_pick = push_hold_src_r;
    end else if (format_push_valid) begin
      push_pick = PUSH_FORMAT;
    end else if (errh_push_valid) begin
      push_pick = PUSH_ERRH;
    end else begin
      push_pick = PUSH_TRUNC;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_hold_r <= 1'b0;
      push_hold_src_r <= PUSH_FORMAT;
    end else begin
      push_hold_r <= pool_push_valid && !pool_push_ready;
      push_hold_src_r <= push_pick;
    end
  end

  always_comb begin
    case (push_pick)
      PUSH_FORMAT: begin
        pool_push_valid = format_push_valid;
        pool_push = format_push;
      end
      PUSH_ERRH: begin
        pool_push_valid = errh_push_valid;
        pool_push = errh_push;
      end
      default: begin
        pool_push_valid = trunc_push_valid;
        pool_push = trunc_push;
      end
    endcase
  end

  assign format_push_ready = push_pick == PUSH_FORMAT && pool_push_ready;
  assign errh_push_ready = push_pick == PUSH_ERRH && pool_push_ready;
  assign trunc_push_ready = push_pick == PUSH_TRUNC && pool_push_ready;

  // completions go back by stream
  assign meta_done_valid = stream_done_valid && stream_done.stream == STREAM_META;
  assign reloc_done_valid = stream_done_valid && stream_done.stream != STREAM_META;
  assign stream_done_ready = stream_done.stream == STREAM_META ? meta_done_ready :
      reloc_done_ready;

  // die scheduler
  mft_sched u_sched (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg           (cfg),
      .i_active        (active),
      .i_job_valid     (job_valid),
      .o_job_ready     (job_ready),
      .i_job           (job),
      .o_done_valid    (done_valid),
      .i_done_ready    (done_ready),
      .o_done          (done),
      .o_grp_req_valid (grp_req_valid),
      .i_grp_req_ready (grp_req_ready),
      .o_grp_req       (grp_req),
      .i_slot_valid    (slot_valid),
      .o_slot_ready    (slot_ready),
      .i_slot          (slot),
      .o_ch_op_valid   (ch_op_valid_unit),
      .i_ch_op_ready   (i_ch_op_ready),
      .o_ch_op         (o_ch_op),
      .i_ch_cpl_valid  (i_ch_cpl_valid),
      .o_ch_cpl_ready  (o_ch_cpl_ready),
      .i_ch_cpl        (i_ch_cpl),
      .o_ev_dropped_cpl(ev_dropped_cpl),
      .o_ev_erase      (ev_erase),
      .o_log_valid     (log_valid[SRC_SCHED]),
      .i_log_ready     (log_ready[SRC_SCHED]),
      .o_log           (log_entry[SRC_SCHED])
  );

  // format and rebuild
  mft_rebuild #(
      .SPARE_SLOTS (SPARE_SLOTS),
      .SCAN_ENTRIES(SCAN_ENTRIES)
  ) u_rebuild (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cfg                (cfg),
      .i_running            (running),
      .i_format_start       (format_start),
      .o_format_done        (format_done),
      .i_rebuild_start      (rebuild_start),
      .o_rebuild_done       (rebuild_done),
      .o_fatal              (fatal),
      .o_mem_rd_req_valid   (mem_rd_req_valid[MR_REBUILD]),
      .i_mem_rd_req_ready   (mem_rd_req_ready[MR_REBUILD]),
      .o_mem_rd_req         (mem_rd_req[MR_REBUILD]),
      .i_mem_rd_rsp_valid   (mem_rd_rsp_valid[MR_REBUILD]),
      .i_mem_rd_rsp         (mem_rd_rsp[MR_REBUILD]),
      .o_mem_wr_req_valid   (mem_wr_req_valid[MW_REBUILD]),
      .i_mem_wr_req_ready   (mem_wr_req_ready[MW_REBUILD]),
      .o_mem_wr_req         (mem_wr_req[MW_REBUILD]),
      .i_mem_wr_rsp_valid   (mem_wr_rsp_valid[MW_REBUILD]),
      .i_mem_wr_rsp         (mem_wr_rsp[MW_REBUILD]),
      .o_job_valid          (job_valid[SC_REBUILD]),
      .i_job_ready          (job_ready[SC_REBUILD]),
      .o_job                (job[SC_REBUILD]),
      .i_done_valid         (done_valid[SC_REBUILD]),
      .o_done_ready         (done_ready[SC_REBUILD]),
      .i_done               (done[SC_REBUILD]),
      .i_init_done          (blkmgr_init_done),
      .o_free_push_valid    (format_push_valid),
      .i_free_push_ready    (format_push_ready),
      .o_free_push          (format_push),
      .o_spare_wr_valid     (spare_wr_valid),
      .o_spare_wr_plane     (spare_wr_plane),
      .o_spare_wr_index     (spare_wr_index),
      .o_spare_wr_used      (spare_wr_used),
      .o_spare_wr_sb        (spare_wr_sb),
      .o_report_valid       (format_report_valid),
      .i_report_ready       (format_report_ready),
      .o_report             (format_report),
      .i_repair_busy        (repair_busy),
      .o_spare_busy         (format_spare_busy),
      .o_recount_start_valid(recount_start_valid),
      .i_recount_start_ready(recount_start_ready),
      .i_recount_wanted     (recount_wanted),
      .i_recount_done       (recount_done),
      .o_xreq_valid         (xreq_valid[XC_REBUILD]),
      .i_xreq_ready         (xreq_ready[XC_REBUILD]),
      .o_xreq               (xreq[XC_REBUILD]),
      .i_xrsp_valid         (xrsp_valid[XC_REBUILD]),
      .i_xrsp               (xrsp[XC_REBUILD]),
      .o_restore_valid      (rb_restore_valid),
      .i_restore_ready      (rb_restore_ready),
      .o_restore            (rb_restore),
      .o_seq_set_valid      (rb_seq_set_valid),
      .o_seq_set            (rb_seq_set),
      .i_seq_head           (seq_head),
      .o_anchor_format_valid(anchor_format_valid),
      .i_anchor_fail        (anchor_fail),
      .o_jrestart_valid     (rb_jrestart_valid),
      .o_jrestart_oldest    (rb_jrestart_oldest),
      .o_jrestart_raise     (rb_jrestart_raise),
      .o_jrestart_floor     (rb_jrestart_floor),
      .o_anchor_load_valid  (rb_anchor_load_valid),
      .o_anchor_load        (rb_anchor_load),
      .o_anchor_gen_valid   (rb_anchor_gen_valid),
      .i_anchor_gen_ready   (rb_anchor_gen_ready),
      .o_anchor_gen_generation(rb_anchor_gen_generation),
      .o_anchor_gen_page    (rb_anchor_gen_page),
      .i_anchor_gen_done    (rb_anchor_gen_done),
      .o_gen_valid          (rb_gen_valid),
      .i_gen_ready          (rb_gen_ready),
      .o_gen                (rb_gen),
      .o_hold_end_valid     (rb_hold_end_valid),
      .i_hold_end_ready     (rb_hold_end_ready),
      .o_log_valid          (log_valid[SRC_REBUILD]),
      .i_log_ready          (log_ready[SRC_REBUILD]),
      .o_log                (log_entry[SRC_REBUILD])
  );

  // axi manager
  mft_axi u_axi (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_axi_rst_n     (i_axi_rst_n),
      .i_cfg             (cfg),
      .i_active          (active),
      .i_mem_rd_req_valid(mem_rd_req_valid),
      .o_mem_rd_req_ready(mem_rd_req_ready),
      .i_mem_rd_req      (mem_rd_req),
      .o_mem_rd_rsp_valid(mem_rd_rsp_valid),
      .o_mem_rd_rsp      (mem_rd_rsp),
      .i_mem_wr_req_valid(mem_wr_req_valid),
      .o_mem_wr_req_ready(mem_wr_req_ready),
      .i_mem_wr_req      (mem_wr_req),
      .o_mem_wr_rsp_valid(mem_wr_rsp_valid),
      .o_mem_wr_rsp      (mem_wr_rsp),
      .o_axi_arvalid     (o_axi_arvalid),
      .i_axi_arready     (i_axi_arready),
      .o_axi_araddr      (o_axi_araddr),
      .o_axi_arid        (o_axi_arid),
      .o_axi_arlen       (o_axi_arlen),
      .o_axi_arsize      (o_axi_arsize),
      .o_axi_arburst     (o_axi_arburst),
      .i_axi_rvalid      (i_axi_rvalid),
      .o_axi_rready      (o_axi_rready),
      .i_axi_rdata       (i_axi_rdata),
      .i_axi_rid         (i_axi_rid),
      .i_axi_rresp       (i_axi_rresp),
      .i_axi_rlast       (i_axi_rlast),
      .o_axi_awvalid     (o_axi_awvalid),
      .i_axi_awready     (i_axi_awready),
      .o_axi_awaddr      (o_axi_awaddr),
      .o_axi_awid        (o_axi_awid),
      .o_axi_awlen       (o_axi_awlen),
      .o_axi_awsize      (o_axi_awsize),
      .o_axi_awburst     (o_axi_awburst),
      .o_axi_wvalid      (o_axi_wvalid),
      .i_axi_wready      (i_axi_wready),
      .o_axi_wdata       (o_axi_wdata),
      .o_axi_wstrb       (o_axi_wstrb),
      .o_axi_wlast       (o_axi_wlast),
      .i_axi_bvalid      (i_axi_bvalid),
      .o_axi_bready      (o_axi_bready),
      .i_axi_bid         (i_axi_bid),
      .i_axi_bresp       (i_axi_bresp),
      .o_ev_dropped_axi  (ev_dropped_axi),
      .o_log_valid       (log_valid[SRC_AXI]),
      .i_log_ready       (log_ready[SRC_AXI]),
      .o_log             (log_entry[SRC_AXI])
  );

  // checks
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_cmd_ready && !o_cpl_valid && !o_hfree_valid && !o_hal_ready
      && o_ch_op_valid == '0 && !o_axil_bvalid && !o_axil_rvalid && !o_axil_awready
      && !o_axil_arready);
  a_cpl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cpl_valid && !i_cpl_ready |=> o_cpl_valid && $stable(
      o_cpl
  ));
  a_hfree_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hfree_valid && !i_hfree_ready |=> o_hfree_valid && $stable(
      o_hfree_handle
  ));
  a_axil_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ));
  a_axil_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      {o_axil_rdata, o_axil_rresp}
  ));
  a_cmd_only_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_ready |-> running);
  a_hal_only_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hal_ready |-> running);
  a_info_owner_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sbinfo_rsp_valid |-> info_owner_valid);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel_checks
    a_ch_op_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ch_op_valid[c] && !i_ch_op_ready[c] |=> o_ch_op_valid[c] && $stable(
        o_ch_op[c]
    ));
    a_ch_cpl_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ch_cpl_ready[c]);
  end

`ifndef SYNTHESIS
  // stalled channels
  // A channel of the host write or collection path that stays valid without ready for
  // STALL_CYCLES names the unit that does not take it, because a wait on itself leaves the block
  // with no NAND job and no other sign of where it stopped.
  localparam int unsigned STALL_UNITS = 17;
  localparam int unsigned STALL_ALL = STALL_UNITS + 2 + 2 * NUM_SC + NUM_XC + NUM_MR + NUM_MW;

  logic [STALL_ALL-1:0] stall_valid;
  logic [STALL_ALL-1:0] stall_ready;

  assign stall_valid = {
    mem_wr_req_valid,
    mem_rd_req_valid,
    xreq_valid,
    done_valid,
    job_valid,
    slot_valid,
    grp_req_valid,
    blk_req_valid,
    gc_blk_req_valid,
    jevent_valid,
    jbar_valid,
    sb_cmd_valid,
    victim_req_valid,
    bm_result_valid,
    jn_result_valid,
    stream_done_valid,
    reloc_slot_valid,
    meta_slot_valid,
    sb_name_req_valid,
    bm_event_valid,
    jn_event_valid,
    sb_alloc_rsp_valid,
    sb_alloc_req_valid,
    punit_valid
  };
  assign stall_ready = {
    mem_wr_req_ready,
    mem_rd_req_ready,
    xreq_ready,
    done_ready,
    job_ready,
    slot_ready,
    grp_req_ready,
    blk_req_ready,
    gc_blk_req_ready,
    jevent_ready,
    jbar_ready,
    sb_cmd_ready,
    victim_req_ready,
    bm_result_ready,
    jn_result_ready,
    stream_done_ready,
    reloc_slot_ready,
    meta_slot_ready,
    sb_name_req_ready,
    bm_event_ready,
    jn_event_ready,
    sb_alloc_rsp_ready,
    sb_alloc_req_ready,
    punit_ready
  };

  function automatic string stall_name(int unsigned k);
    string names[STALL_UNITS] = '{
        "host unit (hazard table to placement)",
        "superblock allocation request (placement to block manager)",
        "superblock allocation answer (block manager to placement)",
        "superblock event (placement to journal)",
        "superblock event (placement to block manager)",
        "naming request (placement to journal)",
        "metadata slot (journal to placement)",
        "relocation slot (collector to placement)",
        "stream completion (placement to collector or journal)",
        "translation result (translation engine to journal)",
        "translation result (translation engine to block manager)",
        "victim request (collector to block manager)",
        "superblock command (collector to block manager)",
        "journal barrier (collector to journal)",
        "journal event (block manager to journal)",
        "block list request (collector to block manager)",
        "block list request (placement to block manager)"
    };
    if (k < STALL_UNITS) return names[k];
    if (k == STALL_UNITS) return "group request (scheduler to placement)";
    if (k == STALL_UNITS + 1) return "slot operation (placement to scheduler)";
    if (k < STALL_UNITS + 2 + NUM_SC) return $sformatf("job of scheduler client %0d", k - STALL_UNITS - 2);
    if (k < STALL_UNITS + 2 + 2 * NUM_SC) begin
      return $sformatf("job completion to scheduler client %0d", k - STALL_UNITS - 2 - NUM_SC);
    end
    if (k < STALL_UNITS + 2 + 2 * NUM_SC + NUM_XC) begin
      return $sformatf("request of translation client %0d", k - STALL_UNITS - 2 - 2 * NUM_SC);
    end
    if (k < STALL_ALL - NUM_MW) begin
      return $sformatf("memory read of client %0d", k - STALL_UNITS - 2 - 2 * NUM_SC - NUM_XC);
    end
    return $sformatf("memory write of client %0d", k - (STALL_ALL - NUM_MW));
  endfunction

  for (genvar k = 0; k < STALL_ALL; k++) begin : g_stall_checks
    int unsigned held_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !stall_valid[k] || stall_ready[k]) begin
        held_r <= 0;
      end else begin
        held_r <= held_r + 1;
      end
    end

    a_channel_moves :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r < STALL_CYCLES)
    else $error("%s held valid without ready for %0d cycles", stall_name(k), STALL_CYCLES);
  end
`endif

endmodule
