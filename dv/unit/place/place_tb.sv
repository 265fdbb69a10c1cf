// Placement and block manager together, against models of the hazard table, translation engine,
// die scheduler, journal naming and DRAM written from the interface specification.
module place_tb;
  import mft_pkg::*;
  import mft_place_pkg::*;

  localparam int GROUPS = 40;
  localparam int CHANNELS = 2;
  localparam int DIES = 2;
  localparam int PAGES = 9;
  localparam int SUPERBLOCKS = 64;
  localparam int NLBA = 96;
  localparam int PHASE1_UNITS = 1500;
  localparam int PHASE2_UNITS = 2500;
  localparam int PHASE3_UNITS = 2500;
  localparam int FAIL_PER_MILLE = 200;
  localparam logic [AXI_ADDR_W-1:0] REGION_BASE = 40'h10_0000_0000;
  localparam handle_t REGION_HANDLE_BASE = 32'h8000_0000;
  localparam int SUMMARY_PAGE = 16;
  localparam int REMAP_PAGE = 4096;
  localparam int WATCHDOG = 400_000;
  localparam int SPARE_SLOTS = 32;

  logic clk;
  logic rst_n = 1'b0;
  int unsigned seed;
  longint unsigned cycle;
  int errors = 0;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever #5 clk = ~clk;
  end

  // configuration
  mft_cfg_t cfg;

  initial begin
    cfg = '0;
    cfg.channels = 5'(CHANNELS);
    cfg.dies = 4'(DIES);
    cfg.superblocks = 11'(SUPERBLOCKS);
    cfg.spares = 10'd8;
    cfg.pages = 11'(PAGES);
    cfg.max_lba = 32'(NLBA);
    cfg.region_base = REGION_BASE;
    cfg.region_handle_base = REGION_HANDLE_BASE;
    cfg.summary_page = 32'(SUMMARY_PAGE);
    cfg.remap_page = 32'(REMAP_PAGE);
    cfg.reserve = 11'd2;
    cfg.pad_idle = 32'd150;
    cfg.hot_window = seq_t'(400);
  end

  // dut signals
  logic punit_valid;
  logic punit_ready;
  logic host_hold;
  logic host_placed;
  int placed_count;
  place_unit_t punit;
  logic stream_slot_ready;
  logic stream_done_valid;
  stream_done_t stream_done;
  logic flush_valid;
  logic flush_ready;
  tag_t flush_tag;
  logic flush_done_valid;
  logic flush_done_ready;
  tag_t flush_done;
  logic jforce_valid;
  logic jforce_ready;
  seq_t jforce_seq;
  logic ack_valid;
  logic ack_ready;
  unit_done_t ack;
  logic seq_report_valid;
  logic seq_report_ready;
  seq_report_t seq_report;
  logic prog_report_valid;
  logic prog_report_ready;
  prog_report_t prog_report;
  logic release_valid;
  logic release_ready;
  holder_t release_holder;
  logic drop_query_valid;
  logic drop_query_ready;
  hz_idx_t drop_query_idx;
  logic drop_rsp_valid;
  logic drop_rsp_drop;
  logic drop_free_valid;
  logic drop_free_ready;
  handle_t drop_free_handle;
  logic hfree_valid;
  logic hfree_ready;
  handle_t hfree_handle;
  stream_slot_t stream_slot;
  logic meta_slot_valid = 1'b0;
  stream_slot_t meta_slot;
  logic meta_seal = 1'b0;
  bit meta_fail_next;

  // summary staging writes answered SLVERR
  int wr_fail_beats;
  int wr_fail_repeat;
  bit wr_fail;
  logic [AXI_ADDR_W-1:0] wr_fail_addr;
  logic [31:0] wr_error_q[$];
  bit failed_beat[longint unsigned];
  int failed_beats_checked;

  lba_t meta_kind[handle_t];
  int meta_programs[handle_t];
  ppa_t meta_ppa[handle_t];
  stream_done_t meta_done_q[$];
  int meta_closes;
  seq_t seq_set;
  logic [DIE_ID_W+PLANE_W-1:0] spare_wr_plane;
  logic spare_wr_valid;
  logic [$clog2(SPARE_SLOTS)-1:0] spare_wr_index;
  logic spare_wr_used;
  sb_t spare_wr_sb;
  logic xreq_valid;
  logic xreq_ready;
  xlate_req_t xreq;
  logic xrsp_valid;
  xlate_rsp_t xrsp;
  logic alloc_req_valid;
  logic alloc_req_ready;
  stream_e alloc_req;
  logic alloc_replace;
  logic alloc_rsp_valid;
  logic alloc_rsp_ready;
  sb_t alloc_rsp;
  logic event_valid;
  logic event_ready;
  logic event_close;
  sb_t event_sb;
  stream_e event_stream;
  seq_t event_stamp;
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
  logic [SB_W:0] free_count;
  logic name_req_valid;
  logic name_req_ready;
  sb_t name_req;
  logic named_valid;
  logic named_ready;
  sb_t named;
  logic named_meta;
  logic job_valid;
  logic job_ready;
  sched_job_t job;
  logic done_valid;
  logic done_ready;
  sched_done_t done;
  logic grp_req_valid;
  logic grp_req_ready;
  group_t grp_req;
  logic slot_valid;
  logic slot_ready;
  slot_op_t slot;
  logic wr_req_valid;
  logic wr_req_ready;
  mem_wr_req_t wr_req;
  logic wr_rsp_valid;
  mem_wr_rsp_t wr_rsp;
  seq_t seq_head;
  seq_t slow;
  logic log_valid;
  logic log_ready;
  log_entry_t log_entry;
  logic prog_fail_valid;
  logic prog_fail_ready;
  prog_fail_t prog_fail;
  logic grown_valid;
  logic grown_ready;
  grown_bad_t grown;
  logic errh_log_valid;
  logic errh_log_ready;
  log_entry_t errh_log;
  logic errh_remap_valid;
  logic errh_remap_ready;
  remap_wr_t errh_remap;
  logic remap_wr_valid;
  logic remap_wr_ready;
  mem_wr_req_t remap_wr;
  logic remap_rsp_valid;
  mem_wr_rsp_t remap_rsp;
  logic ev_host;
  logic ev_reloc;
  logic ev_pad;
  logic ev_meta;
  logic free_push_valid;
  logic free_push_ready;
  sb_t free_push;
  logic result_valid;
  logic result_ready;
  xlate_result_t result;
  logic init_done;
  sb_t sb_select;
  logic [16:0] sb_valid;
  logic [19:0] sb_erases;
  logic [2:0] sb_state;
  logic [1:0] sb_stream;
  logic rd_req_valid;
  logic rd_req_ready;
  mem_rd_req_t rd_req;
  logic rd_rsp_valid;
  mem_rd_rsp_t rd_rsp;

  mft_place #(
      .HOT_COLD(1'b1),
      .GROUPS  (GROUPS)
  ) u_place (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_cfg                 (cfg),
      .i_punit_valid         (punit_valid),
      .o_punit_ready         (punit_ready),
      .i_punit               (punit),
      .i_host_hold           (host_hold),
      .i_seq_wait            (1'b0),
      .o_host_placed         (host_placed),
      .i_reloc_slot_valid    (1'b0),
      .o_reloc_slot_ready    (),
      .i_reloc_slot          (stream_slot),
      .i_meta_slot_valid     (meta_slot_valid),
      .o_meta_slot_ready     (stream_slot_ready),
      .i_meta_slot           (meta_slot_valid ? meta_slot : stream_slot),
      .o_stream_done_valid   (stream_done_valid),
      .i_stream_done_ready   (1'b1),
      .o_stream_done         (stream_done),
      .i_seal_req            ({meta_seal, 3'b000}),
      .i_reloc_starved       (1'b0),
      .i_flush_valid         (flush_valid),
      .o_flush_ready         (flush_ready),
      .i_flush               (flush_tag),
      .o_flush_done_valid    (flush_done_valid),
      .i_flush_done_ready    (flush_done_ready),
      .o_flush_done          (flush_done),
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
      .i_holder_release_valid(release_valid),
      .o_holder_release_ready(release_ready),
      .i_holder_release      (release_holder),
      .o_drop_query_valid    (drop_query_valid),
      .i_drop_query_ready    (drop_query_ready),
      .o_drop_query_idx      (drop_query_idx),
      .i_drop_rsp_valid      (drop_rsp_valid),
      .i_drop_rsp_drop       (drop_rsp_drop),
      .i_drop_free_valid     (drop_free_valid),
      .o_drop_free_ready     (drop_free_ready),
      .i_drop_free_handle    (drop_free_handle),
      .o_hfree_valid         (hfree_valid),
      .i_hfree_ready         (hfree_ready),
      .o_hfree_handle        (hfree_handle),
      .o_xreq_valid          (xreq_valid),
      .i_xreq_ready          (xreq_ready),
      .o_xreq                (xreq),
      .i_xrsp_valid          (xrsp_valid),
      .i_xrsp                (xrsp),
      .o_sb_alloc_req_valid  (alloc_req_valid),
      .i_sb_alloc_req_ready  (alloc_req_ready),
      .o_sb_alloc_req        (alloc_req),
      .o_sb_alloc_replace    (alloc_replace),
      .i_sb_alloc_rsp_valid  (alloc_rsp_valid),
      .o_sb_alloc_rsp_ready  (alloc_rsp_ready),
      .i_sb_alloc_rsp        (alloc_rsp),
      .o_sb_event_valid      (event_valid),
      .i_sb_event_ready      (event_ready),
      .o_sb_event_close      (event_close),
      .o_sb_event_sb         (event_sb),
      .o_sb_event_stream     (event_stream),
      .o_sb_event_stamp      (event_stamp),
      .o_blk_req_valid       (blk_req_valid),
      .i_blk_req_ready       (blk_req_ready),
      .o_blk_req_sb          (blk_req_sb),
      .o_blk_req_die         (blk_req_die),
      .i_blk_rsp_valid       (blk_rsp_valid),
      .i_blk_rsp             (blk_rsp),
      .o_sbinfo_req_valid    (sbinfo_req_valid),
      .i_sbinfo_req_ready    (sbinfo_req_ready),
      .o_sbinfo_req          (sbinfo_req),
      .i_sbinfo_rsp_valid    (sbinfo_rsp_valid),
      .i_sbinfo_rsp          (sbinfo_rsp),
      .i_free_count          (free_count),
      .o_sb_name_req_valid   (name_req_valid),
      .i_sb_name_req_ready   (name_req_ready),
      .o_sb_name_req         (name_req),
      .i_sb_named_valid      (named_valid),
      .o_sb_named_ready      (named_ready),
      .i_sb_named            (named),
      .i_sb_named_meta       (named_meta),
      .o_prog_job_valid      (job_valid),
      .i_prog_job_ready      (job_ready),
      .o_prog_job            (job),
      .i_prog_done_valid     (done_valid),
      .o_prog_done_ready     (done_ready),
      .i_prog_done           (done),
      .i_grp_req_valid       (grp_req_valid),
      .o_grp_req_ready       (grp_req_ready),
      .i_grp_req             (grp_req),
      .o_slot_valid          (slot_valid),
      .i_slot_ready          (slot_ready),
      .o_slot                (slot),
      .o_mem_wr_req_valid    (wr_req_valid),
      .i_mem_wr_req_ready    (wr_req_ready),
      .o_mem_wr_req          (wr_req),
      .i_mem_wr_rsp_valid    (wr_rsp_valid),
      .i_mem_wr_rsp          (wr_rsp),
      .i_seq_set_valid       (1'b0),
      .i_seq_set             (seq_set),
      .o_seq_head            (seq_head),
      .o_slow                (slow),
      .o_prog_fail_valid     (prog_fail_valid),
      .i_prog_fail_ready     (prog_fail_ready),
      .o_prog_fail           (prog_fail),
      .o_log_valid           (log_valid),
      .i_log_ready           (log_ready),
      .o_log                 (log_entry),
      .o_ev_host_slot        (ev_host),
      .o_ev_reloc_slot       (ev_reloc),
      .o_ev_pad_slot         (ev_pad),
      .o_ev_meta_slot        (ev_meta)
  );

  mft_errh u_errh (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_round_valid          (1'b0),
      .i_round_sb             ('0),
      .i_prog_fail_valid      (prog_fail_valid),
      .o_prog_fail_ready      (prog_fail_ready),
      .i_prog_fail            (prog_fail),
      .o_grown_valid          (grown_valid),
      .i_grown_ready          (grown_ready),
      .o_grown                (grown),
      .i_erase_done_valid     (1'b0),
      .i_erase_done           ('0),
      .i_retire_valid         (1'b0),
      .i_retire_sb            ('0),
      .i_format_report_valid  (1'b0),
      .o_format_report_ready  (),
      .i_format_report        ('0),
      .i_trunc_report_valid   (1'b0),
      .o_trunc_report_ready   (),
      .i_trunc_report         ('0),
      .o_busy                 (),
      .i_spare_hold           (1'b0),
      .o_remap_wr_valid       (errh_remap_valid),
      .i_remap_wr_ready       (errh_remap_ready),
      .o_remap_wr             (errh_remap),
      .o_free_push_valid      (),
      .i_free_push_ready      (1'b0),
      .o_free_push            (),
      .o_lost_valid           (),
      .i_lost_ready           (1'b0),
      .o_lost                 (),
      .o_spare_query_valid    (),
      .i_spare_query_ready    (1'b0),
      .o_spare_query_plane    (),
      .i_spare_query_rsp_valid(1'b0),
      .i_spare_query_rsp_found(1'b0),
      .i_spare_query_rsp_index('0),
      .o_spare_claim_valid    (),
      .i_spare_claim_ready    (1'b0),
      .o_spare_claim_plane    (),
      .o_spare_claim_index    (),
      .o_spare_claim_sb       (),
      .o_job_valid            (),
      .i_job_ready            (1'b0),
      .o_job                  (),
      .i_done_valid           (1'b0),
      .o_done_ready           (),
      .i_done                 ('0),
      .o_log_valid            (errh_log_valid),
      .i_log_ready            (errh_log_ready),
      .o_log                  (errh_log)
  );

  mft_blkmgr u_blkmgr (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_cfg                  (cfg),
      .i_sb_alloc_req_valid   (alloc_req_valid),
      .o_sb_alloc_req_ready   (alloc_req_ready),
      .i_sb_alloc_req         (alloc_req),
      .i_sb_alloc_replace     (alloc_replace),
      .o_sb_alloc_rsp_valid   (alloc_rsp_valid),
      .i_sb_alloc_rsp_ready   (alloc_rsp_ready),
      .o_sb_alloc_rsp         (alloc_rsp),
      .i_sb_event_valid       (event_valid),
      .o_sb_event_ready       (event_ready),
      .i_sb_event_close       (event_close),
      .i_sb_event_sb          (event_sb),
      .i_sb_event_stream      (event_stream),
      .i_sb_event_stamp       (event_stamp),
      .i_blk_req_valid        (blk_req_valid),
      .o_blk_req_ready        (blk_req_ready),
      .i_blk_req_sb           (blk_req_sb),
      .i_blk_req_die          (blk_req_die),
      .o_blk_rsp_valid        (blk_rsp_valid),
      .o_blk_rsp              (blk_rsp),
      .i_grown_valid          (grown_valid),
      .o_grown_ready          (grown_ready),
      .i_grown                (grown),
      .i_remap_wr_valid       (errh_remap_valid),
      .o_remap_wr_ready       (errh_remap_ready),
      .i_remap_wr             (errh_remap),
      .i_spare_claim_valid    (1'b0),
      .o_spare_claim_ready    (),
      .i_spare_claim_plane    ('0),
      .i_spare_claim_index    ('0),
      .i_spare_claim_sb       ('0),
      .i_spare_query_valid    (1'b0),
      .o_spare_query_ready    (),
      .i_spare_query_plane    ('0),
      .o_spare_query_rsp_valid(),
      .o_spare_query_rsp_found(),
      .o_spare_query_rsp_index(),
      .i_gc_blk_req_valid     (1'b0),
      .o_gc_blk_req_ready     (),
      .i_gc_blk_req_sb        ('0),
      .i_gc_blk_req_die       ('0),
      .o_gc_blk_rsp_valid     (),
      .o_gc_blk_rsp           (),
      .i_victim_req_valid     (1'b0),
      .o_victim_req_ready     (),
      .i_victim_req           ('0),
      .o_victim_rsp_valid     (),
      .o_victim_rsp           (),
      .i_sb_cmd_valid         (1'b0),
      .o_sb_cmd_ready         (),
      .i_sb_cmd               ('0),
      .o_sb_cmd_rsp_valid     (),
      .o_sb_cmd_rsp           (),
      .o_erase_max            (),
      .i_seq_head             (seq_head),
      .i_recount_start_valid  (1'b0),
      .o_recount_start_ready  (),
      .o_recount_wanted       (),
      .o_recount_busy         (),
      .o_recount_done         (),
      .o_mem_rd_req_valid     (rd_req_valid),
      .i_mem_rd_req_ready     (rd_req_ready),
      .o_mem_rd_req           (rd_req),
      .i_mem_rd_rsp_valid     (rd_rsp_valid),
      .i_mem_rd_rsp           (rd_rsp),
      .o_mem_wr_req_valid     (remap_wr_valid),
      .i_mem_wr_req_ready     (remap_wr_ready),
      .o_mem_wr_req           (remap_wr),
      .i_mem_wr_rsp_valid     (remap_rsp_valid),
      .i_mem_wr_rsp           (remap_rsp),
      .i_sbinfo_req_valid     (sbinfo_req_valid),
      .o_sbinfo_req_ready     (sbinfo_req_ready),
      .i_sbinfo_req           (sbinfo_req),
      .o_sbinfo_rsp_valid     (sbinfo_rsp_valid),
      .o_sbinfo_rsp           (sbinfo_rsp),
      .i_free_push_valid      (free_push_valid),
      .o_free_push_ready      (free_push_ready),
      .i_free_push            (free_push),
      .i_result_valid         (result_valid),
      .o_result_ready         (result_ready),
      .i_result               (result),
      .i_spare_wr_valid       (spare_wr_valid),
      .i_spare_wr_plane       (spare_wr_plane),
      .i_spare_wr_index       (spare_wr_index),
      .i_spare_wr_used        (spare_wr_used),
      .i_spare_wr_sb          (spare_wr_sb),
      .o_free_count           (free_count),
      .o_init_done            (init_done),
      .i_sb_select            (sb_select),
      .o_sb_valid             (sb_valid),
      .o_sb_erases            (sb_erases),
      .o_sb_state             (sb_state),
      .o_sb_stream            (sb_stream),
      .o_wear_valid           (),
      .o_wear_sb              (),
      .o_wear_erases          (),
      .i_mark_valid           (1'b0),
      .o_mark_ready           (),
      .i_mark_sb              ('0),
      .o_refresh_valid        (),
      .o_refresh_sb           (),
      .o_log_valid            (),
      .i_log_ready            (1'b1),
      .o_log                  (),
      .o_jevent_valid         (),
      .i_jevent_ready         (1'b1),
      .o_jevent               (),
      .i_snap_req_valid       (1'b0),
      .o_snap_req_ready       (),
      .i_snap_req_sb          ('0),
      .o_snap_rsp_valid       (),
      .o_snap_rsp             (),
      .i_restore_valid        (1'b0),
      .o_restore_ready        (),
      .i_restore              ('0),
      .i_lost_valid           (1'b0),
      .o_lost_ready           (),
      .i_lost_sb              ('0)
  );

  // reference helpers
  function automatic logic [31:0] crc32c_ref(input logic [95:0] data);
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int b = 0; b < 12; b++) begin
      c = c ^ {24'h0, data[8*b+:8]};
      for (int k = 0; k < 8; k++) begin
        c = c[0] ? ((c >> 1) ^ 32'h82F6_3B78) : (c >> 1);
      end
    end
    return ~c;
  endfunction

  // payload of a channel whose valid is low, any value is legal there
  function automatic logic [511:0] noise();
    logic [511:0] v;
    for (int k = 0; k < 16; k++) v[32*k+:32] = $urandom;
    return v;
  endfunction

  task automatic scramble_idle_inputs();
    stream_slot <= noise();
    seq_set <= noise();
  endtask

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  typedef int id_list_t[$];

  function automatic bit holds_unit(input id_list_t ids, input int id);
    foreach (ids[k]) if (ids[k] == id) return 1;
    return 0;
  endfunction

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // unit_tab from the hazard side
  typedef struct {
    int id;
    logic [31:0] lba;
    bit dealloc;
    bit fua;
    bit hot_hint;
    bit first_write;
    handle_t handle;
    bit acked;
    bit seq_seen;
    seq_t seq;
    holder_t holder;
    bit placed;
    seq_t slot_seq;
    ppa_t slot_ppa;
    bit programmed;
    bit prog_reported;
    bit freed;
    bit released;
    int stream;
    int fails;
    seq_t first_seq;
    bit skipped;
    bit renumbered;
    bit dropped;
  } unit_t;

  unit_t unit_tab[int];
  int by_handle[handle_t];
  bit lba_busy[int];
  bit lba_written[int];
  entry_t map_entry[int];
  seq_t map_seq[int];
  int next_id;
  int units_to_send;
  bit have_unit;
  int cur_id;

  // pending model events
  typedef struct {
    longint unsigned due;
    int id;
  } timed_t;

  timed_t release_q[$];

  // the hazard table's drop answers, in query order; a dropped write's holder is released later
  timed_t drop_q[$];
  timed_t drop_free_q[$];

  // The release input is ready from combinational state, so it is sampled at the edge where
  // placement takes it rather than at the falling edge where the models run.
  bit drop_free_taken;

  always @(posedge clk) drop_free_taken = rst_n && drop_free_valid && drop_free_ready;
  int drop_per_cent;
  int drops_seen;
  xlate_rsp_t xrsp_q[$];
  longint unsigned xrsp_due[$];
  sb_t named_q[$];
  bit named_meta_q[$];
  stream_e alloc_stream_q[$];
  longint unsigned named_due[$];
  mem_wr_req_t mem_q[$];
  longint unsigned mem_due[$];
  mem_rd_req_t remap_q[$];
  longint unsigned remap_due[$];
  xlate_result_t result_q[$];

  // reverse spare table writes and the counts they add
  typedef struct {
    logic [DIE_ID_W+PLANE_W-1:0] plane;
    logic [$clog2(SPARE_SLOTS)-1:0] index;
    logic used;
    sb_t sb;
  } spare_wr_t;

  spare_wr_t spare_q[$];
  int spare_valid[int];
  logic [31:0] dram[longint unsigned];

  // scheduler model
  typedef struct {
    group_t group;
    ppa_t ppa;
    int cls;
  } job_t;

  job_t stream_q[$];
  job_t flight_q[$];
  longint unsigned flight_due[$];
  int flight_ids[$][$];
  int flight_ops[$];
  logic [PLANES_PER_DIE-1:0] flight_mask[$];
  int flight_summary[$];
  int group_ops;
  int group_summary;
  logic [PLANES_PER_DIE-1:0] group_mask;
  int done_ops;
  logic [PLANES_PER_DIE-1:0] done_mask;
  bit done_fail;
  int done_summary;
  logic [PLANES_PER_DIE-1:0] done_fail_mask;
  int fail_per_mille;

  // expected program failure notices and grown bad marks, and the marks taken per (die, block)
  typedef struct {
    log_entry_t entry;
    grown_bad_t mark;
    bit marked;
  } failure_t;

  failure_t failure_q[$];
  int grown_entries[int];
  mem_wr_req_t remap_wr_q[$];
  longint unsigned remap_wr_due[$];
  failure_t grown_q[$];
  logic [PLANES_PER_DIE-1:0] grown_mask[int];
  logic [PLANES_PER_DIE-1:0] grown_any[int];
  seq_t grown_head[int];
  int grown_groups[int];
  // planes of each (die, block) whose failed program has completed, and the groups and numbers
  // that programs sealed before those failures leave out
  logic [PLANES_PER_DIE-1:0] judged_fail[int];
  int skipped_units;
  int replaced_groups;
  int grown_checked;
  int skipped_dies;
  job_t cur_job;
  bit streaming;
  bit grp_sent;
  slot_op_t ops[$];
  bit done_busy;
  job_t done_job;
  int done_units[$];
  int unsigned done_pads;
  int unsigned done_meta;
  lba_t slot_lba[ppa_t];
  int next_position[int];
  int next_page[int];
  bit sb_named[int];
  seq_t seq_used[seq_t];
  int stream_of_sb[int];
  bit group_out[int];
  bit write_only;
  bit hot_only;
  int replace_allocs;
  int fail_id;
  int chosen_id;
  int failed_groups;

  // expected counters
  int unsigned exp_host;
  int unsigned exp_pad;
  int unsigned exp_meta;
  int unsigned got_host;
  int unsigned got_pad;
  int unsigned got_meta;
  int unsigned got_logs;

  // flush model
  bit flush_pending;
  tag_t flush_want;
  bit flush_waiting;
  int flush_cover[$];
  int flushes_done;

  // free pool feed
  int free_next;
  int job_hold;

  // superblock table model and readout select
  int sb_model_state[int];
  int sb_model_erases[int];
  int sb_model_stream[int];
  bit readout_check;

  task automatic reset_models();
    unit_tab.delete();
    placed_count = 0;
    by_handle.delete();
    lba_busy.delete();
    lba_written.delete();
    map_entry.delete();
    map_seq.delete();
    release_q.delete();
    xrsp_q.delete();
    xrsp_due.delete();
    named_q.delete();
    named_meta_q.delete();
    alloc_stream_q.delete();
    named_due.delete();
    mem_q.delete();
    mem_due.delete();
    remap_q.delete();
    remap_due.delete();
    result_q.delete();
    dram.delete();
    stream_q.delete();
    flight_q.delete();
    flight_due.delete();
    flight_ids.delete();
    flight_ops.delete();
    flight_mask.delete();
    flight_summary.delete();
    judged_fail.delete();
    failure_q.delete();
    grown_entries.delete();
    remap_wr_q.delete();
    remap_wr_due.delete();
    grown_q.delete();
    grown_mask.delete();
    grown_any.delete();
    grown_head.delete();
    grown_groups.delete();
    fail_per_mille = 0;
    drop_per_cent  = 0;
    meta_fail_next = 0;
    done_units.delete();
    streaming = 0;
    grp_sent  = 0;
    ops.delete();
    done_busy = 0;
    slot_lba.delete();
    next_position.delete();
    next_page.delete();
    sb_named.delete();
    seq_used.delete();
    stream_of_sb.delete();
    group_out.delete();
    write_only = 0;
    hot_only = 0;
    replace_allocs = 0;
    fail_id = -1;
    exp_host = 0;
    exp_pad = 0;
    exp_meta = 0;
    got_host = 0;
    got_pad = 0;
    got_meta = 0;
    flush_pending = 0;
    flush_waiting = 0;
    flush_cover.delete();
    have_unit = 0;
    free_next = 1;
    job_hold  = 0;
    sb_model_state.delete();
    sb_model_erases.delete();
    sb_model_stream.delete();
    for (int sb = 0; sb < SUPERBLOCKS; sb++) begin
      sb_model_state[sb]  = SBS_FREE;
      sb_model_erases[sb] = 0;
      sb_model_stream[sb] = 0;
    end
    for (int l = 0; l < NLBA; l++) begin
      map_entry[l] = ENTRY_UNMAPPED;
      map_seq[l] = '0;
      lba_busy[l] = 0;
      lba_written[l] = 0;
    end
  endtask

  // new unit on a free lba
  task automatic make_unit();
    int lba;
    unit_t u;
    int tries;
    tries = 0;
    do begin
      lba = $urandom % NLBA;
      tries++;
    end while (lba_busy[lba] && tries < 20);
    if (lba_busy[lba]) return;
    u.id = next_id++;
    u.lba = 32'(lba);
    u.dealloc = chance(10) && !write_only;
    u.fua = !u.dealloc && chance(10);
    u.hot_hint = !u.dealloc && (hot_only || chance(25));
    u.first_write = !u.dealloc && !lba_written[lba];
    u.handle = 32'h1000_0000 + 32'(u.id);
    u.acked = 0;
    u.seq_seen = 0;
    u.placed = 0;
    u.programmed = 0;
    u.prog_reported = 0;
    u.freed = 0;
    u.dropped = 0;
    u.released = 0;
    u.stream = -1;
    u.fails = 0;
    u.skipped = 0;
    u.renumbered = 0;
    unit_tab[u.id] = u;
    if (!u.dealloc) begin
      by_handle[u.handle] = u.id;
      lba_written[lba] = 1;
    end
    lba_busy[lba] = 1;
    cur_id = u.id;
    have_unit = 1;
    units_to_send--;
  endtask

  function automatic place_unit_t unit_payload(input int id);
    place_unit_t p;
    p.dealloc = unit_tab[id].dealloc;
    p.fua = unit_tab[id].fua;
    p.hot_hint = unit_tab[id].hot_hint;
    p.lba = unit_tab[id].lba;
    p.handle = unit_tab[id].dealloc ? '0 : unit_tab[id].handle;
    p.hz_idx = hz_idx_t'(id);
    p.tag = tag_t'(id);
    p.offset = 16'(id >> 10);
    return p;
  endfunction

  // commit of one unit: mapping change, result record and holder release
  task automatic commit_unit(input int id);
    int l;
    entry_t new_entry;
    l = int'(unit_tab[id].lba);
    new_entry = unit_tab[id].dealloc ? ENTRY_UNMAPPED : entry_t'(unit_tab[id].slot_ppa);
    if (unit_tab[id].seq > map_seq[l] && !unit_tab[id].dropped) begin
      if (map_entry[l] != ENTRY_UNMAPPED || new_entry != ENTRY_UNMAPPED) begin
        result_q.push_back('{lba: unit_tab[id].lba, old_entry: map_entry[l],
                           new_entry: new_entry, client: 3'(XC_COMMIT), poisoned: 1'b0,
                           cookie: '0, seq_low: '0, walk: 1'b0});
      end
      map_entry[l] = new_entry;
      map_seq[l]   = unit_tab[id].seq;
    end
    unit_tab[id].released = 1;
  endtask

  function automatic bit dead_die(input int block, input int position);
    int channel;
    int die;
    int key;
    channel = position % CHANNELS;
    die = (position / CHANNELS) % DIES;
    key = (((channel << DIE_W) | die) << 16) | block;
    return grown_any.exists(key) && grown_any[key] == '1;
  endfunction

  // checks of one streamed group
  task automatic check_group(input job_t j, input slot_op_t g[$], ref int ids[$]);
    int n;
    int die_id;
    int page_base;
    int block;
    int stream;
    int pos;
    int key;
    int kpages;
    bit summary;
    seq_t base;
    int planes[$];
    int np;
    int replaced;
    int fresh;
    n = g.size();
    ids.delete();
    group_ops  = n;
    group_mask = '0;
    if (n == 0) begin
      fail($sformatf("group %0d has no operations", j.group));
      return;
    end
    // planes of the group from its first page
    foreach (g[i]) begin
      if (g[i].ppa.page != g[0].ppa.page) break;
      if (planes.size() == 0 || planes[$] != int'(g[i].ppa.plane))
        planes.push_back(int'(g[i].ppa.plane));
    end
    np = planes.size();
    foreach (planes[k]) group_mask[planes[k]] = 1'b1;
    if (n != 12 * np)
      fail($sformatf("group %0d has %0d operations over %0d planes", j.group, n, np));
    die_id = {g[0].ppa.channel, g[0].ppa.die};
    page_base = int'(g[0].ppa.page);
    block = int'(g[0].ppa.block);
    stream = int'(g[0].oob.stream);
    base = g[0].oob.seq;
    summary = page_base == PAGES - 3;
    if (summary && stream == STREAM_META) fail("summary group in a metadata superblock");
    kpages = (PAGES - 3 + 63) / 64;
    if (g[0].ppa != j.ppa) fail("job ppa is not the first slot address");
    if (j.cls != ((stream == STREAM_RELOC) ? CLS_RELOC : (stream == STREAM_META) ? CLS_META : CLS_HOST_PROG))
      fail("job class does not match the stream");
    if (g[0].oob.kind != KIND_ANCHOR && !sb_named.exists(block))
      fail($sformatf("superblock %0d programmed before it was named", block));
    if (page_base % 3 != 0) fail("group does not start a wordline");

    // stripe order inside the superblock, channel fastest
    if (!stream_of_sb.exists(block)) stream_of_sb[block] = stream;
    if (stream_of_sb[block] != stream) fail("superblock used by two streams");
    if (!next_position.exists(block)) next_position[block] = 0;
    pos = (page_base / 3) * CHANNELS * DIES + int'(g[0].ppa.die) * CHANNELS + int'(g[0].ppa.channel);
    // a die whose planes are all grown bad in this block is passed over
    while (next_position[block] < pos && dead_die(
        block, next_position[block]
    )) begin
      next_position[block]++;
      skipped_dies++;
    end
    if (pos != next_position[block])
      fail($sformatf(
           "superblock %0d group at position %0d, expected %0d", block, pos, next_position[block]));
    next_position[block] = pos + 1;
    key = (die_id << 16) | block;
    if (!next_page.exists(key)) next_page[key] = 0;
    if (page_base != next_page[key]) fail("block not programmed in page order");
    next_page[key] = page_base + 3;

    // No group of a (die, block) programs the planes of a failure that has completed, even one
    // sealed before it. Such a group keeps the slots of its other planes, with consecutive
    // numbers from its base, and its writes on the failed planes come back for placement again.
    group_summary = 0;
    if (judged_fail.exists(key)) begin
      grown_checked++;
      if ((group_mask & judged_fail[key]) != '0)
        fail($sformatf("group at %h programs planes %b after their program failed", g[0].ppa,
                       judged_fail[key]));
    end
    replaced = 0;
    fresh = 0;

    for (int i = 0; i < n; i++) begin
      slot_op_t o;
      int pg;
      int pl;
      int sl;
      o  = g[i];
      pg = page_base + i / (4 * np);
      pl = planes[(i/4)%np];
      sl = i % 4;
      if (o.ppa.channel != g[0].ppa.channel || o.ppa.die != g[0].ppa.die || int'(o.ppa.block) != block ||
          int'(o.ppa.page) != pg || int'(o.ppa.plane) != pl || int'(o.ppa.slot) != sl)
        fail($sformatf("operation %0d of group %0d at the wrong address %h", i, j.group, o.ppa));
      if (o.last != (i == n - 1)) fail("last flag misplaced");
      if (o.oob.seq != base + seq_t'(i)) fail("sequence numbers not consecutive in the group");
      if (seq_used.exists(o.oob.seq)) fail($sformatf("sequence number %0d used twice", o.oob.seq));
      seq_used[o.oob.seq] = o.oob.seq;
      if (int'(o.oob.stream) != stream) fail("stream changes inside a group");
      if (o.oob.reserved != '0) fail("reserved oob bits set");
      if (o.oob.crc != crc32c_ref(o.oob[95:0]))
        fail($sformatf("oob crc wrong in group %0d", j.group));
      slot_lba[o.ppa] = o.oob.lba;
      if (o.pad) begin
        if (o.oob.kind != KIND_PAD || o.oob.lba != LBA_NONE) fail("pad slot with wrong oob");
        if (i + 1 < n && !g[i+1].pad) fail("pad slot before a data slot");
      end else if (summary) begin
        handle_t h;
        h = REGION_HANDLE_BASE + handle_t'(SUMMARY_PAGE + (4 * die_id + stream) * 32 + i);
        if (i >= kpages) fail("summary group has too many summary slots");
        if (o.oob.kind != KIND_SUMMARY || o.oob.lba != LBA_NONE)
          fail("summary slot with wrong oob");
        if (o.handle != h) fail($sformatf("summary slot handle %h, expected %h", o.handle, h));
        group_summary++;
        // the staging page must hold every earlier slot's lba once the program is issued
        for (int w = 0; w < 1024; w++) begin
          int wp;
          ppa_t p;
          longint unsigned a;
          wp = (i * 1024 + w) / 16;
          if (wp >= PAGES - 3) break;
          p = g[0].ppa;
          p.page = 11'(wp);
          p.plane = 2'(((i * 1024 + w) / 4) % 4);
          p.slot = 2'((i * 1024 + w) % 4);
          a = longint'(REGION_BASE) + 64'(4096 * (SUMMARY_PAGE + (4 * die_id + stream) * 32 + i) + 4 * w);
          // A slot of a grown bad plane that no group programmed names nothing, or the write
          // that a group sealed before the failure placed there.
          if (!slot_lba.exists(p) && grown_any.exists(key) && grown_any[key][p.plane]) begin
            if (!dram.exists(a) || dram[a] != 32'hFFFF_FFFF && !(judged_fail.exists(key) && dram[a] < NLBA))
              fail($sformatf("summary staging word of grown bad slot %h is neither all ones nor a placed write", p));
          end else if (!slot_lba.exists(p)) begin
            fail($sformatf("summary of slot %h programmed before the slot", p));
          end else if (!dram.exists(a) || dram[a] != slot_lba[p]) begin
            fail($sformatf(
                 "summary staging word %0d of die %0d stream %0d holds %h, expected %h",
                 w,
                 die_id,
                 stream,
                 dram.exists(
                     a
                 ) ? dram[a] : 32'hx,
                 slot_lba[p]
                 ));
          end else if (failed_beat.exists(a & ~64'h1F)) begin
            failed_beats_checked++;
          end
        end
      end else if (stream == STREAM_META) begin
        if (!meta_kind.exists(o.handle) || 32'(o.oob.kind) != meta_kind[o.handle])
          fail($sformatf("metadata slot of handle %h with kind %0d", o.handle, o.oob.kind));
        meta_programs[o.handle] = meta_programs.exists(o.handle) ? meta_programs[o.handle] + 1 : 1;
        meta_ppa[o.handle] = o.ppa;
      end else begin
        int id;
        if (o.oob.kind != KIND_DATA) fail("data slot with wrong kind");
        if (!by_handle.exists(o.handle)) begin
          fail($sformatf("unknown handle %h programmed", o.handle));
        end else begin
          id = by_handle[o.handle];
          if (unit_tab[id].placed) fail("write programmed twice");
          if (unit_tab[id].dropped) fail("dropped write placed again");
          if (o.oob.lba != unit_tab[id].lba) fail("data slot lba does not match its write");
          if (unit_tab[id].hot_hint && stream != STREAM_HOT)
            fail("hot-hinted write not in the hot stream");
          if (unit_tab[id].first_write && !unit_tab[id].hot_hint && stream != STREAM_COLD)
            fail("write of an unmapped lba not in the cold stream");
          if (unit_tab[id].fails > 0) begin
            replaced++;
            if (stream != unit_tab[id].stream && !(unit_tab[id].skipped && unit_tab[id].stream < 0))
              fail("re-placed write changed its stream");
            if (o.oob.seq <= unit_tab[id].first_seq)
              fail("re-placed write programmed without a new sequence number");
          end else begin
            fresh++;
            unit_tab[id].first_seq = o.oob.seq;
            unit_tab[id].renumbered = judged_fail.exists(key);
            if (unit_tab[id].seq_seen && unit_tab[id].seq != o.oob.seq &&
                !(unit_tab[id].renumbered && o.oob.seq < unit_tab[id].seq))
              fail("sequence report differs from the oob");
          end
          unit_tab[id].placed   = 1;
          unit_tab[id].slot_seq = o.oob.seq;
          unit_tab[id].slot_ppa = o.ppa;
          unit_tab[id].stream   = stream;
          ids.push_back(id);
        end
      end
    end
    if (replaced > 0 && fresh > 0) fail("re-placed and new writes share a group");
    if (replaced > 0) replaced_groups++;
  endtask

  // one model step per cycle: drive at the falling edge, then sample what the rising edge takes
  bit running;
  bit traffic;
  int flush_every;

  always @(negedge clk) begin
    if (!rst_n || !running) begin
      punit_valid <= 1'b0;
      flush_valid <= 1'b0;
      release_valid <= 1'b0;
      xrsp_valid <= 1'b0;
      named_valid <= 1'b0;
      job_ready <= 1'b0;
      done_valid <= 1'b0;
      grp_req_valid <= 1'b0;
      slot_ready <= 1'b0;
      wr_req_ready <= 1'b0;
      wr_rsp_valid <= 1'b0;
      remap_wr_ready <= 1'b0;
      remap_rsp_valid <= 1'b0;
      rd_req_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      rd_rsp <= noise();
      free_push_valid <= 1'b0;
      result_valid <= 1'b0;
      name_req_ready <= 1'b0;
      ack_ready <= 1'b0;
      seq_report_ready <= 1'b0;
      prog_report_ready <= 1'b0;
      hfree_ready <= 1'b0;
      drop_query_ready <= 1'b0;
      drop_rsp_valid <= 1'b0;
      drop_rsp_drop <= noise();
      drop_q.delete();
      drop_free_q.delete();
      drop_free_valid <= 1'b0;
      drop_free_handle <= noise();
      xreq_ready <= 1'b0;
      jforce_ready <= 1'b0;
      flush_done_ready <= 1'b0;
      log_ready <= 1'b0;
      punit <= noise();
      flush_tag <= noise();
      release_holder <= noise();
      xrsp <= noise();
      named <= noise();
      done <= noise();
      grp_req <= noise();
      wr_rsp <= noise();
      free_push <= noise();
      result <= noise();
      scramble_idle_inputs();
      spare_wr_valid <= 1'b0;
      {spare_wr_plane, spare_wr_index, spare_wr_used, spare_wr_sb} <= noise();
    end else begin
      cycle++;
      scramble_idle_inputs();

      // drive
      if (!have_unit && traffic && units_to_send > 0 && chance(60)) make_unit();
      punit_valid <= have_unit;
      punit <= have_unit ? unit_payload(cur_id) : noise();

      if (!flush_pending && traffic && flush_every > 0 && ($urandom % flush_every) == 0) begin
        flush_pending = 1;
        flush_want = tag_t'($urandom);
      end
      flush_valid <= flush_pending && !flush_waiting;
      flush_tag <= flush_pending && !flush_waiting ? flush_want : noise();

      drop_rsp_valid <= 1'b0;
      drop_rsp_drop <= noise();
      if (drop_q.size() > 0 && drop_q[0].due <= cycle) begin
        int id;
        bit drop;
        id = drop_q[0].id;
        void'(drop_q.pop_front());
        drop = ($urandom % 100) < drop_per_cent;
        drop_rsp_valid <= 1'b1;
        drop_rsp_drop  <= drop;
        if (drop) begin
          unit_tab[id].dropped = 1;
          drops_seen++;
          release_q.push_back('{due: cycle + 5 + ($urandom % 80), id: id});
          drop_free_q.push_back('{due: cycle + 5 + ($urandom % 80), id: id});
        end
      end
      if (drop_free_taken) void'(drop_free_q.pop_front());
      if (!drop_free_valid || drop_free_taken) begin
        drop_free_valid  <= 1'b0;
        drop_free_handle <= noise();
        if (drop_free_q.size() > 0 && drop_free_q[0].due <= cycle) begin
          drop_free_valid  <= 1'b1;
          drop_free_handle <= unit_tab[drop_free_q[0].id].handle;
        end
      end

      release_valid  <= 1'b0;
      release_holder <= noise();
      if (release_q.size() > 0 && release_q[0].due <= cycle && chance(80)) begin
        release_valid  <= 1'b1;
        release_holder <= unit_tab[release_q[0].id].holder;
      end

      xrsp_valid <= 1'b0;
      xrsp <= noise();
      for (int i = 0; i < xrsp_q.size(); i++) begin
        if (xrsp_due[i] <= cycle) begin
          xrsp_valid <= 1'b1;
          xrsp <= xrsp_q[i];
          xrsp_q.delete(i);
          xrsp_due.delete(i);
          break;
        end
      end

      named_valid <= 1'b0;
      named <= noise();
      named_meta <= 1'($urandom);
      if (named_q.size() > 0 && named_due[0] <= cycle) begin
        named_valid <= 1'b1;
        named <= named_q[0];
        named_meta <= named_meta_q[0];
        sb_named[int'(named_q[0])] = 1;
        named_q.pop_front();
        named_meta_q.pop_front();
        named_due.pop_front();
      end

      wr_rsp_valid <= 1'b0;
      wr_rsp <= noise();
      for (int i = 0; i < mem_q.size(); i++) begin
        if (mem_due[i] <= cycle) begin
          // the first failed beat fails three times in a row, the others once
          wr_fail = 0;
          if (wr_fail_repeat > 0 && mem_q[i].addr == wr_fail_addr) begin
            wr_fail = 1;
            wr_fail_repeat--;
          end else if (wr_fail_beats > 0) begin
            if (chance(5)) begin
              wr_fail = 1;
              wr_fail_beats--;
              if (failed_beat.num() == 0) begin
                wr_fail_addr   = mem_q[i].addr;
                wr_fail_repeat = 2;
              end
              failed_beat[longint'(mem_q[i].addr)] = 1;
            end
          end
          for (int w = 0; w < 8 && !wr_fail; w++) begin
            if (mem_q[i].strb[4*w+:4] == 4'hF)
              dram[longint'(mem_q[i].addr)+4*w] = mem_q[i].data[32*w+:32];
            else if (mem_q[i].strb[4*w+:4] != 4'h0) fail("partial word strobe");
          end
          if (wr_fail) wr_error_q.push_back(mem_q[i].addr[31:0]);
          wr_rsp_valid <= 1'b1;
          wr_rsp <= '{resp: wr_fail ? AXI_RESP_SLVERR : AXI_RESP_OKAY, tag: mem_q[i].tag};
          mem_q.delete(i);
          mem_due.delete(i);
          break;
        end
      end

      // grown bad remap entries, answered in order
      remap_wr_ready <= chance(50);
      remap_rsp_valid <= 1'b0;
      remap_rsp <= noise();
      if (remap_wr_q.size() > 0 && remap_wr_due[0] <= cycle) begin
        remap_rsp_valid <= 1'b1;
        remap_rsp <= '{resp: AXI_RESP_OKAY, tag: remap_wr_q[0].tag};
        void'(remap_wr_q.pop_front());
        void'(remap_wr_due.pop_front());
      end

      // block remap reads: every plane of superblock n holds block n
      rd_req_ready <= chance(70);
      rd_rsp_valid <= 1'b0;
      rd_rsp <= noise();
      for (int i = 0; i < remap_q.size(); i++) begin
        if (remap_due[i] <= cycle) begin
          longint unsigned offset;
          offset = longint'(remap_q[i].addr) - longint'(REGION_BASE) - 64'(4096 * REMAP_PAGE);
          rd_rsp_valid <= 1'b1;
          rd_rsp.resp  <= AXI_RESP_OKAY;
          rd_rsp.tag   <= remap_q[i].tag;
          for (int e = 0; e < 16; e++) rd_rsp.data[16*e+:16] <= 16'(offset >> 10);
          remap_q.delete(i);
          remap_due.delete(i);
          break;
        end
      end

      // scheduler: stream one group at a time, complete in any order
      if (!streaming && stream_q.size() > 0) begin
        cur_job   = stream_q.pop_front();
        streaming = 1;
        grp_sent  = 0;
        ops.delete();
      end
      grp_req_valid <= streaming && !grp_sent;
      grp_req <= streaming && !grp_sent ? cur_job.group : noise();
      slot_ready <= chance(70);
      // the scheduler stops taking jobs now and then, so sealed groups pile up
      if (job_hold > 0) job_hold--;
      else if (($urandom % 700) == 0) job_hold = 100 + ($urandom % 1200);
      job_ready <= job_hold == 0 && chance(70);
      if (!done_busy && flight_q.size() > 0) begin
        int pick;
        pick = $urandom % flight_q.size();
        if (flight_due[pick] <= cycle) begin
          done_busy  = 1;
          done_job   = flight_q[pick];
          done_units = flight_ids[pick];
          done_ops   = flight_ops[pick];
          done_mask  = flight_mask[pick];
          done_summary = flight_summary[pick];
          flight_q.delete(pick);
          flight_due.delete(pick);
          flight_ids.delete(pick);
          flight_ops.delete(pick);
          flight_mask.delete(pick);
          flight_summary.delete(pick);
          // a failure names a random non-empty set of the group's planes
          done_fail = holds_unit(done_units, fail_id) ||
              (fail_per_mille > 0 && ($urandom % 1000) < fail_per_mille) ||
              (meta_fail_next && done_job.cls == CLS_META);
          if (done_job.cls == CLS_META) meta_fail_next = 0;
          done_fail_mask = '0;
          while (done_fail && done_fail_mask == '0) done_fail_mask = 4'($urandom) & done_mask;
        end
      end
      done_valid <= done_busy;
      done <= noise();
      if (done_busy) begin
        done <= '0;
        done.ctx <= SCHED_CTX_W'(done_job.group);
        done.status <= done_fail ? 3'(CST_PROGRAM_FAIL) : 3'(CST_CLEAN);
        done.plane_mask <= done_fail ? done_fail_mask : 4'b0000;
      end

      wr_req_ready <= chance(60);
      name_req_ready <= chance(50);
      ack_ready <= chance(70);
      seq_report_ready <= chance(70);
      prog_report_ready <= chance(70);
      hfree_ready <= chance(70);
      drop_query_ready <= chance(70);
      xreq_ready <= chance(60);
      jforce_ready <= chance(50);
      flush_done_ready <= chance(60);
      log_ready <= 1'b1;
      errh_log_ready <= chance(60);

      result_valid <= result_q.size() > 0;
      result <= result_q.size() > 0 ? result_q[0] : noise();

      spare_wr_valid <= spare_q.size() > 0;
      {spare_wr_plane, spare_wr_index, spare_wr_used, spare_wr_sb} <= noise();
      if (spare_q.size() > 0) begin
        spare_wr_plane <= spare_q[0].plane;
        spare_wr_index <= spare_q[0].index;
        spare_wr_used  <= spare_q[0].used;
        spare_wr_sb    <= spare_q[0].sb;
        void'(spare_q.pop_front());
      end

      free_push_valid <= init_done && free_next < SUPERBLOCKS;
      free_push <= init_done && free_next < SUPERBLOCKS ? sb_t'(free_next) : noise();

      // the readout follows a new superblock every few cycles while traffic runs
      if (!readout_check && chance(30)) sb_select <= sb_t'($urandom % SUPERBLOCKS);

      #1;

      // sample
      if (punit_valid && punit_ready) begin
        have_unit = 0;
      end
      if (flush_valid && flush_ready) begin
        flush_waiting = 1;
        flush_cover.delete();
        foreach (unit_tab[id]) begin
          if (unit_tab[id].acked) flush_cover.push_back(id);
        end
      end
      if (flush_done_valid && flush_done_ready) begin
        if (!flush_waiting) fail("flush done without a flush");
        if (flush_done != flush_want) fail("flush done with the wrong tag");
        foreach (flush_cover[k]) begin
          if (!unit_tab[flush_cover[k]].released)
            fail($sformatf("flush done before write %0d committed", flush_cover[k]));
        end
        flush_waiting = 0;
        flush_pending = 0;
        flushes_done++;
      end
      if (ack_valid && ack_ready) begin
        int id;
        id = int'(ack.tag) | (int'(ack.offset) << 10);
        if (!unit_tab.exists(id) || unit_tab[id].dealloc || unit_tab[id].fua)
          fail("acknowledge of a unit that has none");
        else if (unit_tab[id].acked) fail("unit acknowledged twice");
        else unit_tab[id].acked = 1;
        if (ack.status != HST_OK) fail("acknowledge status not OK");
      end
      if (seq_report_valid && seq_report_ready) begin
        int id;
        id = int'(seq_report.hz_idx);
        if (!unit_tab.exists(id) || unit_tab[id].seq_seen) begin
          fail("sequence report for no waiting unit");
        end else begin
          unit_tab[id].seq_seen = 1;
          unit_tab[id].seq = seq_report.seq;
          unit_tab[id].holder = seq_report.holder;
          lba_busy[int'(unit_tab[id].lba)] = 0;
          if (unit_tab[id].skipped) unit_tab[id].first_seq = seq_report.seq;
          else if ((unit_tab[id].placed || unit_tab[id].fails > 0) && unit_tab[id].first_seq != seq_report.seq &&
                   !(unit_tab[id].renumbered && unit_tab[id].first_seq < seq_report.seq))
            fail("sequence report differs from the oob");
          if (unit_tab[id].dealloc) begin
            if (seq_used.exists(seq_report.seq)) fail("deallocate sequence number reused");
            seq_used[seq_report.seq] = seq_report.seq;
            release_q.push_back('{due: cycle + 5 + ($urandom % 60), id: id});
          end
        end
      end
      if (prog_report_valid && prog_report_ready) begin
        int id;
        id = int'(prog_report.hz_idx);
        if (!unit_tab.exists(
                id
            ) || unit_tab[id].dealloc || !unit_tab[id].programmed ||
                unit_tab[id].prog_reported) begin
          fail($sformatf(
               "program report for no programmed write %0d (exists %0d programmed %0d reported %0d)",
               id,
               unit_tab.exists(
                   id
               ),
               unit_tab.exists(
                   id
               ) ? unit_tab[id].programmed : 0,
               unit_tab.exists(
                   id
               ) ? unit_tab[id].prog_reported : 0
               ));
          if (unit_tab.exists(id))
            $display(
                "unit placed %0d ppa %h seq %0d seqseen %0d lba %0d handle %h",
                unit_tab[id].placed,
                unit_tab[id].slot_ppa,
                unit_tab[id].slot_seq,
                unit_tab[id].seq_seen,
                unit_tab[id].lba,
                unit_tab[id].handle
            );
        end else begin
          unit_tab[id].prog_reported = 1;
          if (prog_report.ppa != unit_tab[id].slot_ppa)
            fail("program report ppa differs from the slot");
          if (!unit_tab[id].seq_seen) fail("program report before the sequence report");
          release_q.push_back('{due: cycle + 5 + ($urandom % 80), id: id});
        end
      end
      if (release_valid && release_ready) begin
        commit_unit(release_q[0].id);
        void'(release_q.pop_front());
      end
      if (hfree_valid && hfree_ready) begin
        if (!by_handle.exists(hfree_handle)) fail("unknown handle released");
        else begin
          int id;
          id = by_handle[hfree_handle];
          if (unit_tab[id].freed) fail("handle released twice");
          if (!unit_tab[id].programmed && !unit_tab[id].dropped)
            fail("handle released before its program completed");
          unit_tab[id].freed = 1;
        end
      end
      if (drop_query_valid && drop_query_ready) begin
        int id;
        id = int'(drop_query_idx);
        // A write never programmed comes back from a group sealed before a failure of its die
        // and block, unless an operation already carried its number as data.
        if (unit_tab.exists(id) && !unit_tab[id].dealloc && unit_tab[id].fails == 0 &&
            !unit_tab[id].placed && !unit_tab[id].dropped && judged_fail.size() > 0) begin
          unit_tab[id].fails = 1;
          unit_tab[id].skipped = 1;
          unit_tab[id].first_seq = unit_tab[id].seq;
          skipped_units++;
        end
        if (!unit_tab.exists(
                id
            ) || unit_tab[id].dealloc || unit_tab[id].fails == 0 || unit_tab[id].placed ||
                unit_tab[id].dropped)
          fail($sformatf("drop query for unit %0d, which is no failed write", id));
        else drop_q.push_back('{due: cycle + 1 + ($urandom % 6), id: id});
      end
      if (xreq_valid && xreq_ready) begin
        if (xreq.op != XOP_LOOKUP) fail("classifier sent other than LOOKUP");
        xrsp_q.push_back('{old_entry: map_entry[int'(xreq.lba)], success: 1'b1, poisoned: 1'b0,
                         cookie: xreq.cookie});
        xrsp_due.push_back(cycle + 3 + ($urandom % 40));
      end
      if (xrsp_valid) begin
        // the response carries the entry at response time
      end
      if (name_req_valid && name_req_ready) begin
        named_q.push_back(name_req);
        named_meta_q.push_back(1'b0);
        named_due.push_back(cycle + 1 + ($urandom % 40));
      end
      if (alloc_rsp_valid && alloc_rsp_ready) begin
        if (alloc_req_valid) fail("allocation answered while a request is pending");
      end
      if (alloc_req_valid && alloc_req_ready) begin
        if ((alloc_req == STREAM_HOT || alloc_req == STREAM_COLD) && free_count <= cfg.reserve &&
            !alloc_replace)
          fail("host stream got a superblock at the reserve");
        if (alloc_replace && alloc_req != STREAM_HOT && alloc_req != STREAM_COLD)
          fail("re-placement allocation for a stream other than a host stream");
        if (alloc_replace) replace_allocs++;
        alloc_stream_q.push_back(alloc_req);
      end
      // a metadata superblock is named unasked, as the journal does once its anchor is written
      if (alloc_rsp_valid && alloc_rsp_ready && alloc_stream_q.size() > 0) begin
        if (alloc_stream_q.pop_front() == STREAM_META) begin
          named_q.push_back(alloc_rsp);
          named_meta_q.push_back(1'b1);
          named_due.push_back(cycle + 50 + ($urandom % 200));
        end
      end
      if (wr_req_valid && wr_req_ready) begin
        if (wr_req.addr[4:0] != '0) fail("unaligned staging write");
        mem_q.push_back(wr_req);
        mem_due.push_back(cycle + 20 + (chance(10) ? 400 + ($urandom % 1200) : ($urandom % 150)));
      end
      if (remap_wr_valid && remap_wr_ready) begin
        longint unsigned offset;
        int key;
        int lane;
        offset = longint'(remap_wr.addr) - longint'(REGION_BASE) - 64'(4096 * REMAP_PAGE);
        lane   = 0;
        while (lane < 16 && remap_wr.strb[2*lane+:2] != 2'b11) lane++;
        key = int'((offset + 2 * lane) / 2);
        if (remap_wr.addr[4:0] != '0 || offset >= 64'(2 * 512 * SUPERBLOCKS) || $countones(
                remap_wr.strb
            ) != 2 || lane == 16)
          fail($sformatf("remap write at %h strobes %h", remap_wr.addr, remap_wr.strb));
        else if (!grown_entries.exists(key) || grown_entries[key] == 0)
          fail($sformatf(
               "remap write of superblock %0d plane %0d without a failure", key / 512, key % 512));
        else if (remap_wr.data[16*lane+:16] != (16'h8000 | 16'(key / 512)))
          fail($sformatf("grown bad remap entry %h", remap_wr.data[16*lane+:16]));
        else grown_entries[key]--;
        if ($test$plusargs("trace")) $display("%0d grown write %0d", cycle, key);
        remap_wr_q.push_back(remap_wr);
        remap_wr_due.push_back(cycle + 10 + ($urandom % 200));
      end
      if (rd_req_valid && rd_req_ready) begin
        longint unsigned offset;
        offset = longint'(rd_req.addr) - longint'(REGION_BASE) - 64'(4096 * REMAP_PAGE);
        if (rd_req.addr[4:0] != '0 || offset >= 64'(2 * 512 * SUPERBLOCKS))
          fail($sformatf("remap read at %h outside the remap", rd_req.addr));
        remap_q.push_back(rd_req);
        remap_due.push_back(cycle + 5 + ($urandom % 150));
      end
      if (free_push_valid && free_push_ready) begin
        free_next++;
        sb_model_state[int'(free_push)] = SBS_FREE;
        sb_model_erases[int'(free_push)]++;
      end
      if (event_valid && event_ready) begin
        if (event_close) begin
          if (sb_model_stream[int'(event_sb)] == STREAM_META) meta_closes++;
          sb_model_state[int'(event_sb)] = SBS_CLOSED;
        end else begin
          sb_model_state[int'(event_sb)]  = SBS_OPEN;
          sb_model_stream[int'(event_sb)] = int'(event_stream);
        end
      end
      if (result_valid && result_ready) void'(result_q.pop_front());
      if (job_valid && job_ready) begin
        job_t j;
        j.group = job.group;
        j.ppa   = job.ppa;
        j.cls   = int'(job.cls);
        if (job.op != NOP_PROGRAM) fail("job is not a program");
        if (job.ctx != SCHED_CTX_W'(job.group)) fail("job context is not its group");
        if (group_out.exists(int'(job.group)) && group_out[int'(job.group)])
          fail("group issued twice");
        group_out[int'(job.group)] = 1;
        stream_q.push_back(j);
        // hold the scheduler at the end of a superblock, when summary jobs become ready
        if (int'(job.ppa.page) == PAGES - 6 && chance(40)) job_hold = 500 + ($urandom % 3000);
      end
      if (grp_req_valid && grp_req_ready) grp_sent = 1;
      if (slot_valid && slot_ready) begin
        if (!streaming || !grp_sent) fail("slot operation without a group request");
        ops.push_back(slot);
        if (slot.last) begin
          int ids[$];
          check_group(cur_job, ops, ids);
          flight_q.push_back(cur_job);
          flight_ids.push_back(ids);
          flight_ops.push_back(group_ops);
          flight_mask.push_back(group_mask);
          flight_summary.push_back(group_summary);
          flight_due.push_back(cycle + 20 + ($urandom % 300));
          streaming = 0;
        end
      end
      if (done_valid && done_ready) begin
        bit failed;
        failed = done.status != CST_CLEAN;
        group_out[int'(done_job.group)] = 0;
        if (!failed) begin
          foreach (done_units[k]) unit_tab[done_units[k]].programmed = 1;
          exp_host += done_units.size();
          exp_meta += done_summary;
          exp_pad += done_ops - done_units.size() - done_summary;
        end else begin
          failure_t f;
          if (!done_fail) fail("program failure on a group not chosen");
          // every write of the group goes back to placement
          foreach (done_units[k]) begin
            unit_tab[done_units[k]].placed = 0;
            unit_tab[done_units[k]].fails++;
          end
          f.entry = '{
              code: LOG_PROGRAM_FAIL,
              source: SRC_ERRH,
              info: 20'(done_job.group),
              lba: '0,
              ppa: done_job.ppa
          };
          f.mark = '{
              sb: sb_t'(done_job.ppa.block),
              die_id: {done_job.ppa.channel, done_job.ppa.die},
              plane_mask: done_fail_mask
          };
          begin
            int key;
            key = (int'({done_job.ppa.channel, done_job.ppa.die}) << 16) | int'(done_job.ppa.block);
            judged_fail[key] = (judged_fail.exists(key) ? judged_fail[key] : '0) | done_fail_mask;
          end
          f.marked = 0;
          failure_q.push_back(f);
          grown_q.push_back(f);
          for (int p = 0; p < PLANES_PER_DIE; p++) begin
            int key;
            key = int'(done_job.ppa.block) * 512 + PLANES_PER_DIE * int'({done_job.ppa.channel, done_job.ppa.die}) + p;
            if (done_fail_mask[p] && $test$plusargs("trace"))
              $display("%0d expect grown %0d", cycle, key);
            if (done_fail_mask[p])
              grown_entries[key] = grown_entries.exists(key) ? grown_entries[key] + 1 : 1;
          end
          failed_groups++;
          if (holds_unit(done_units, fail_id)) fail_id = -1;
        end
        done_busy = 0;
      end
      if (ev_host) got_host++;
      if (ev_pad) got_pad++;
      if (ev_meta) got_meta++;
      if (ev_reloc) fail("relocation slot counted without relocation traffic");
      if (stream_done_valid) meta_done_q.push_back(stream_done);
      if (log_valid && log_ready) begin
        if (wr_error_q.size() == 0) fail("unexpected placement log entry");
        else if (log_entry.code != LOG_AXI_ERROR || log_entry.source != SRC_PLACE ||
                 log_entry.ppa != wr_error_q[0])
          fail($sformatf(
               "placement log entry %h, expected an AXI error at %h", log_entry, wr_error_q[0]));
        if (wr_error_q.size() > 0) void'(wr_error_q.pop_front());
      end
      if (errh_log_valid && errh_log_ready) begin
        got_logs++;
        if (failure_q.size() == 0) fail("error handler log entry without a program failure");
        else begin
          if (errh_log != failure_q[0].entry)
            fail($sformatf("error handler log entry %h, expected %h", errh_log, failure_q[0].entry
                 ));
          void'(failure_q.pop_front());
        end
      end
      if (grown_valid && grown_ready) begin
        int key;
        if (grown_q.size() == 0) fail("grown bad mark without a program failure");
        else begin
          if (grown != grown_q[0].mark)
            fail($sformatf("grown bad mark %h, expected %h", grown, grown_q[0].mark));
          void'(grown_q.pop_front());
        end
        key = (int'(grown.die_id) << 16) | int'(grown.sb);
        grown_mask[key] = (grown_mask.exists(key) ? grown_mask[key] : '0) | grown.plane_mask;
        grown_any[key] = (grown_any.exists(key) ? grown_any[key] : '0) | grown.plane_mask;
        grown_head[key] = seq_head;
        grown_groups[key] = 0;
      end
      // every uncommitted unit with a sequence number holds S_low at or below its first number
      if (cycle % 16 == 0) begin
        foreach (unit_tab[id]) begin
          if (unit_tab[id].seq_seen && !unit_tab[id].released && slow > unit_tab[id].seq)
            fail($sformatf(
                 "S_low %0d passed uncommitted unit %0d at %0d", slow, id, unit_tab[id].seq));
        end
      end
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG) $fatal(1, "watchdog: test did not finish");
  end

  // host pacing: writes held in windows, deallocates still taken, one pulse per write placed
  always @(posedge clk) begin
    if (rst_n && host_placed) begin
      placed_count++;
      if (host_hold) fail("host write placed while held");
    end
    host_hold <= rst_n && (cycle % 1000) >= 850;
  end

  function automatic bit all_settled();
    foreach (unit_tab[id]) begin
      if (!unit_tab[id].released) return 0;
      if (!unit_tab[id].dealloc && !unit_tab[id].freed) return 0;
    end
    return !have_unit && !flush_pending && release_q.size() == 0 && stream_q.size() == 0 &&
        flight_q.size() == 0 && !streaming && !done_busy && mem_q.size() == 0 &&
        remap_q.size() == 0;
  endfunction

  task automatic final_checks(input string phase);
    foreach (unit_tab[id]) begin
      if (!unit_tab[id].dealloc) begin
        if (!unit_tab[id].fua && !unit_tab[id].acked)
          fail($sformatf("%s: write %0d never acknowledged", phase, id));
        if (!unit_tab[id].prog_reported && !unit_tab[id].dropped)
          fail($sformatf("%s: write %0d never reported", phase, id));
        if (!unit_tab[id].freed) fail($sformatf("%s: write %0d handle never released", phase, id));
      end
    end
    // Every sequence number below the head is used exactly once, except the 12 numbers of each
    // plane that a group sealed before a failure of its die and block never programs.
    for (seq_t s = 1; s < seq_head; s++) begin
      int run;
      run = 0;
      while (judged_fail.size() > 0 && s + seq_t'(run) < seq_head && !seq_used.exists(s + seq_t'(run)))
        run++;
      if (run > 0 && run % 12 == 0) begin
        s += seq_t'(run - 1);
        continue;
      end
      if (!seq_used.exists(s)) begin
        int missing;
        missing = 0;
        for (seq_t t = s; t < seq_head; t++) if (!seq_used.exists(t)) missing++;
        $display(
            "stage state %0d job_valid %0d summary %0d area busy %0d; issue head_valid %b go %b",
            u_place.u_stage.state_r, u_place.u_stage.job_valid, u_place.u_stage.job.summary,
            u_place.u_stage.busy_r[u_place.u_stage.job_area], u_place.u_issue.head_valid,
            u_place.u_issue.go);
        $display("outstanding %0d out_valid %0d assembling %0d summary_ready %0d mem_q %0d",
                 u_place.u_stage.outstanding_r, u_place.u_stage.out_valid,
                 u_place.u_stage.assembling_r, u_place.u_stage.i_summary_ready, mem_q.size());
        fail($sformatf(
             "%s: sequence number %0d never used, %0d missing below head %0d",
             phase,
             s,
             missing,
             seq_head
             ));
        break;
      end
    end
    // valid counts against the mapping model
    begin
      int expected[int];
      for (int l = 0; l < NLBA; l++) begin
        if (map_entry[l] != ENTRY_UNMAPPED) begin
          int sb;
          sb = int'(map_entry[l][22:13]);
          expected[sb] = expected.exists(sb) ? expected[sb] + 1 : 1;
        end
      end
      for (int sb = 1; sb < SUPERBLOCKS; sb++) begin
        int counted;
        counted = int'(24'(u_blkmgr.u_counts.g_set[0].u_set.u_inc_counts.mem_r[sb] -
                           u_blkmgr.u_counts.g_set[0].u_set.u_dec_counts.mem_r[sb]));
        if (counted != (expected.exists(sb) ? expected[sb] : 0))
          fail($sformatf(
               "%s: superblock %0d valid count %0d, expected %0d",
               phase,
               sb,
               counted,
               expected.exists(
                   sb
               ) ? expected[sb] : 0
               ));
      end
    end
    if (slow != seq_head)
      fail($sformatf("%s: S_low %0d is not the head %0d at rest", phase, slow, seq_head));
    if (got_host != exp_host)
      fail($sformatf("%s: %0d host slot events, expected %0d", phase, got_host, exp_host));
    if (got_pad != exp_pad)
      fail($sformatf("%s: %0d pad slot events, expected %0d", phase, got_pad, exp_pad));
    if (got_meta != exp_meta)
      fail($sformatf("%s: %0d meta slot events, expected %0d", phase, got_meta, exp_meta));
    $display("%s: %0d unit_tab, %0d host, %0d pad, %0d summary slots, %0d flushes, head %0d",
             phase, unit_tab.num(), got_host, got_pad, got_meta, flushes_done, seq_head);
  endtask

  function automatic int expected_valid(input int sb);
    int count;
    count = 0;
    for (int l = 0; l < NLBA; l++) begin
      if (map_entry[l] != ENTRY_UNMAPPED && int'(map_entry[l][22:13]) == sb) count++;
    end
    if (spare_valid.exists(sb)) count += spare_valid[sb];
    return count;
  endfunction

  // superblock readout at a quiet point, seven cycles after each select change because the
  // register file's select register takes one of the eight the registers allow
  task automatic check_readout(input string phase);
    int checked;
    checked = 0;
    readout_check = 1;
    for (int sb = 0; sb < SUPERBLOCKS; sb++) begin
      if (sb > 2 && sb < SUPERBLOCKS - 1 && expected_valid(sb) == 0 && chance(75)) continue;
      @(negedge clk);
      sb_select = sb_t'(sb);
      repeat (7) @(posedge clk);
      #1;
      checked++;
      if (int'(sb_valid) != expected_valid(sb))
        fail($sformatf(
             "%s: readout of superblock %0d valid %0d, expected %0d",
             phase,
             sb,
             sb_valid,
             expected_valid(
                 sb
             )
             ));
      if (int'(sb_erases) != sb_model_erases[sb])
        fail($sformatf(
             "%s: readout of superblock %0d erases %0d, expected %0d",
             phase,
             sb,
             sb_erases,
             sb_model_erases[sb]
             ));
      if (int'(sb_state) != sb_model_state[sb])
        fail($sformatf(
             "%s: readout of superblock %0d state %0d, expected %0d",
             phase,
             sb,
             sb_state,
             sb_model_state[sb]
             ));
      if ((sb_model_state[sb] == SBS_OPEN || sb_model_state[sb] == SBS_CLOSED) &&
          int'(sb_stream) != sb_model_stream[sb])
        fail($sformatf(
             "%s: readout of superblock %0d stream %0d, expected %0d",
             phase,
             sb,
             sb_stream,
             sb_model_stream[sb]
             ));
    end
    readout_check = 0;
    $display("%s: readout of %0d superblocks checked", phase, checked);
  endtask

  task automatic start_phase(input int count, input int flush_rate);
    reset_models();
    units_to_send = count;
    flush_every = flush_rate;
    traffic = 1;
  endtask

  task automatic wait_settled(input string phase);
    longint unsigned start;
    int quiet;
    start = cycle;
    while (units_to_send > 0 || have_unit) @(posedge clk);
    // a last flush seals the open groups
    flush_every = 0;
    while (flush_pending) @(posedge clk);
    flush_pending = 1;
    while (flush_pending) @(posedge clk);
    // summary groups follow their staging writes, so the models must stay quiet for a while
    quiet = 0;
    while (quiet < 2500) begin
      @(posedge clk);
      quiet = all_settled() ? quiet + 1 : 0;
    end
    $display("%s settled after %0d cycles", phase, cycle - start);
  endtask

  function automatic logic [DIE_ID_W+PLANE_W-1:0] plane_key(input int channel, input int die,
                                                            input int plane);
    return {CHANNEL_W'(channel), DIE_W'(die), PLANE_W'(plane)};
  endfunction

  // mapping entry on a spare block, the top blocks of each plane
  function automatic entry_t spare_entry(input logic [DIE_ID_W+PLANE_W-1:0] plane, input int index,
                                         input int page);
    ppa_t p;
    p = '0;
    {p.channel, p.die, p.plane} = plane;
    p.block = BLOCK_W'(BLOCKS_PER_PLANE - 1 - index);
    p.page = PAGE_W'(page);
    return entry_t'(p);
  endfunction

  task automatic spare_result(input int lba, input entry_t old_entry, input entry_t new_entry);
    result_q.push_back('{lba: lba_t'(lba), old_entry: old_entry, new_entry: new_entry,
                       client: 3'(XC_COMMIT), poisoned: 1'b0, cookie: '0, seq_low: '0, walk: 1'b0});
  endtask

  // results on spare blocks, at lbas the host traffic never uses
  task automatic spare_write(input logic [DIE_ID_W+PLANE_W-1:0] plane, input int index,
                             input bit used, input int sb);
    spare_q.push_back('{plane: plane, index: index, used: used, sb: sb_t'(sb)});
  endtask

  // The metadata stream takes one slot a group, as the journal sends them, until it has closed a
  // superblock, which it leaves without a summary stripe.
  task automatic meta_superblock();
    handle_t handles[$];
    int pages[longint];
    meta_fail_next = 0;
    meta_done_q.delete();
    meta_closes = 0;
    for (int i = 0; i < CHANNELS * DIES * (PAGES / 3 - 1) + 2; i++) begin
      handle_t h;
      h = 32'h7100_0000 + 32'(i);
      handles.push_back(h);
      meta_kind[h] = 32'(KIND_JOURNAL);
      @(negedge clk);
      meta_slot_valid = 1'b1;
      meta_slot = '{stream: STREAM_META, kind: KIND_JOURNAL, lba: LBA_NONE, handle: h, aux: 32'(i)};
      do @(posedge clk); while (!stream_slot_ready);
      @(negedge clk);
      meta_slot_valid = 1'b0;
      meta_seal = 1'b1;
      @(negedge clk);
      meta_seal = 1'b0;
      while (meta_done_q.size() < handles.size() && errors == 0) @(posedge clk);
    end
    repeat (2000) @(posedge clk);
    if (meta_closes == 0) fail("the metadata stream never closed its superblock");
    foreach (meta_done_q[k]) begin
      stream_done_t d;
      longint key;
      d   = meta_done_q[k];
      key = longint'({d.ppa.channel, d.ppa.die, d.ppa.block, d.ppa.page});
      if (d.handle != handles[k] || d.failed || meta_programs[d.handle] != 1)
        fail($sformatf("metadata completion of handle %h, expected %h", d.handle, handles[k]));
      if (pages.exists(key)) fail($sformatf("two metadata groups on page %h", d.ppa));
      pages[key] = 1;
    end
    $display("metadata superblock: %0d slots, %0d closes", handles.size(), meta_closes);
  endtask

  task automatic meta_case(input logic [2:0] kind);
    handle_t handles[$];
    meta_fail_next = 1;
    meta_done_q.delete();
    // an anchor slot is a group of its own at the PPA in aux, so one is sent, at the first
    // wordline of block 0 on channel 0, die 0, plane 0
    for (int i = 0; i < ((kind == KIND_ANCHOR) ? 1 : 5); i++) begin
      handle_t h;
      h = 32'h7000_0000 + 32'(kind) * 256 + 32'(i);
      handles.push_back(h);
      meta_kind[h] = 32'(kind);
      @(negedge clk);
      meta_slot_valid = 1'b1;
      meta_slot = '{stream: STREAM_META, kind: kind, lba: LBA_NONE, handle: h, aux: 32'(i)};
      do @(posedge clk); while (!stream_slot_ready);
      @(negedge clk);
      meta_slot_valid = 1'b0;
    end
    @(negedge clk);
    meta_seal = 1'b1;
    @(negedge clk);
    meta_seal = 1'b0;
    while (meta_done_q.size() < handles.size() && errors == 0) @(posedge clk);
    repeat (2000) @(posedge clk);
    if (meta_fail_next) fail("metadata program failure not injected");
    if (meta_done_q.size() != handles.size())
      fail($sformatf("%0d metadata completions for %0d slots", meta_done_q.size(), handles.size()));
    foreach (meta_done_q[k]) begin
      stream_done_t d;
      d = meta_done_q[k];
      if (d.handle != handles[k] || d.stream != STREAM_META || d.kind != kind)
        fail($sformatf("metadata completion of handle %h, expected %h", d.handle, handles[k]));
      else if (kind == KIND_ANCHOR) begin
        if (!d.failed || d.ppa != '1 || meta_programs[d.handle] != 1)
          fail($sformatf(
               "anchor slot %h after a failure: failed %0d ppa %h programs %0d",
               d.handle,
               d.failed,
               d.ppa,
               meta_programs[d.handle]
               ));
      end else begin
        if (d.failed || d.ppa != meta_ppa[d.handle] || meta_programs[d.handle] != 2)
          fail($sformatf(
               "metadata slot %h after a failure: failed %0d ppa %h programs %0d",
               d.handle,
               d.failed,
               d.ppa,
               meta_programs[d.handle]
               ));
      end
    end
    $display("metadata %0d: %0d slots checked after a failed program", kind, handles.size());
  endtask

  task automatic spare_phase();
    longint unsigned start;
    entry_t first;
    entry_t second;
    entry_t unused;
    entry_t third;
    spare_write(plane_key(0, 0, 3), 4, 1, 5);
    spare_write(plane_key(0, 1, 2), 17, 1, 9);
    spare_write(plane_key(1, 0, 1), 30, 0, 12);
    spare_write(plane_key(1, 1, 0), 0, 1, 12);
    while (spare_q.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
    @(negedge clk);

    // new copies on spares, moves between spares, and an unused spare entry
    first  = spare_entry(plane_key(0, 0, 3), 4, 0);
    second = spare_entry(plane_key(0, 1, 2), 17, 2);
    unused = spare_entry(plane_key(1, 0, 1), 30, 1);
    third  = spare_entry(plane_key(1, 1, 0), 0, 5);
    spare_result(NLBA, ENTRY_UNMAPPED, first);
    spare_result(NLBA + 1, ENTRY_UNMAPPED, second);
    spare_result(NLBA, first, unused);
    spare_result(NLBA + 2, ENTRY_UNMAPPED, third);
    spare_result(NLBA + 3, ENTRY_UNMAPPED, first);
    spare_result(NLBA + 1, second, third);
    spare_valid[5] = 1;
    spare_valid[12] = 2;

    start = cycle;
    while (result_q.size() > 0 && cycle - start < 2000) @(posedge clk);
    if (result_q.size() > 0)
      fail($sformatf("%0d spare results not taken after 2000 cycles", result_q.size()));
    // the leaf refreshes of the last records hold the readout until the block manager is quiet
    repeat (40) @(posedge clk);
    check_readout("spares");
  endtask

  // The hot stream fills its superblock at RESERVE, and a write of its last data group fails. The
  // failed group's holder keeps S_low down, so only a superblock from the reserve lets its units,
  // and the flush behind them, finish.
  task automatic reserve_phase();
    int sent;
    rst_n   = 1'b0;
    running = 0;
    repeat (3) @(posedge clk);
    rst_n   = 1'b1;
    running = 1;
    start_phase(0, 0);
    write_only = 1;
    hot_only = 1;
    failed_groups = 0;
    while (free_next < SUPERBLOCKS) @(posedge clk);
    repeat (10) @(posedge clk);
    cfg.reserve = 11'(free_count - 1);

    sent = 0;
    do begin
      units_to_send = 1;
      while (units_to_send > 0 || have_unit) @(posedge clk);
      sent++;
      while (placed_count < sent) @(posedge clk);
      @(posedge clk);
    end while (!u_place.u_core.u_super.cur_valid_r[STREAM_HOT] ||
               u_place.u_core.u_super.o_in_data[STREAM_HOT]);
    fail_id   = cur_id;
    chosen_id = cur_id;
    while (failed_groups == 0) @(posedge clk);
    flush_pending = 1;
    wait_settled("reserve");
    final_checks("reserve");
    if (unit_tab[chosen_id].fails != 1) fail("chosen write at the reserve did not fail once");
    if (replace_allocs != 1)
      fail($sformatf("%0d re-placement allocations at the reserve, expected 1", replace_allocs));
    $display("reserve: %0d writes, free count %0d, RESERVE %0d", sent, free_count, cfg.reserve);
    cfg.reserve = 11'd2;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (crc32c_ref(96'h0) == 32'h0) $fatal(1, "reference crc broken");
    begin
      logic [71:0] check;
      logic [31:0] c;
      check = {"9", "8", "7", "6", "5", "4", "3", "2", "1"};
      c = 32'hFFFF_FFFF;
      for (int b = 0; b < 9; b++) begin
        c = c ^ {24'h0, check[8*b+:8]};
        for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'h82F6_3B78) : (c >> 1);
      end
      if (~c != 32'hE306_9283) $fatal(1, "reference crc check value wrong: %h", ~c);
    end
    running = 0;
    traffic = 0;
    readout_check = 0;
    sb_select = '0;
    next_id = 0;
    flushes_done = 0;
    failed_groups = 0;
    got_logs = 0;
    wr_fail_beats = 0;
    wr_fail_repeat = 0;
    reset_models();
    repeat (5) @(posedge clk);
    rst_n   = 1'b1;
    running = 1;

    // phase 1, cut by a reset in mid-traffic
    start_phase(PHASE1_UNITS, 3000);
    while (units_to_send >= PHASE1_UNITS / 2) @(posedge clk);
    repeat ($urandom % 50) @(posedge clk);
    $display("reset at cycle %0d with %0d unit_tab in flight", cycle, unit_tab.num());
    rst_n   = 1'b0;
    running = 0;
    repeat (3) @(posedge clk);
    rst_n   = 1'b1;
    running = 1;

    // phase 2 from a clean model, with summary staging write errors if asked
    start_phase(PHASE2_UNITS, 2000);
    wr_fail_repeat = 0;
    wr_error_q.delete();
    failed_beat.delete();
    failed_beats_checked = 0;
    if ($test$plusargs("summary_wr_error")) wr_fail_beats = 4;
    wait_settled("phase 2");
    final_checks("phase 2");
    if ($test$plusargs("summary_wr_error")) begin
      if (wr_fail_beats != 0 || wr_fail_repeat != 0)
        fail($sformatf("%0d failed staging beats and %0d repeats not injected", wr_fail_beats,
                       wr_fail_repeat));
      if (wr_error_q.size() != 0)
        fail($sformatf("%0d failed staging writes not logged", wr_error_q.size()));
      if (failed_beats_checked == 0) fail("no programmed summary holds a failed staging beat");
      $display("phase 2: %0d failed staging beats, %0d summary words from them checked",
               failed_beat.num(), failed_beats_checked);
    end
    begin
      int writes;
      writes = 0;
      foreach (unit_tab[id]) writes += !unit_tab[id].dealloc;
      if (placed_count != writes)
        fail($sformatf("%0d placement pulses for %0d writes", placed_count, writes));
    end
    check_readout("phase 2");

    // phase 3 from a clean model, with program failures on random planes: every write of a
    // failed group is placed again and must still be acknowledged, programmed, reported and freed
    rst_n   = 1'b0;
    running = 0;
    repeat (3) @(posedge clk);
    rst_n   = 1'b1;
    running = 1;
    start_phase(PHASE3_UNITS, 2000);
    fail_per_mille = FAIL_PER_MILLE;
    drop_per_cent = 30;
    drops_seen = 0;
    failed_groups = 0;
    replaced_groups = 0;
    grown_checked = 0;
    skipped_dies = 0;
    skipped_units = 0;
    got_logs = 0;
    wait_settled("phase 3");
    fail_per_mille = 0;
    drop_per_cent  = 0;
    final_checks("phase 3");
    if (drops_seen == 0) fail("no failed write dropped in phase 3");
    if (failed_groups == 0 || replaced_groups == 0)
      fail($sformatf(
           "%0d failed and %0d re-placement groups in phase 3", failed_groups, replaced_groups));
    foreach (grown_entries[key])
    if (grown_entries[key] != 0) fail($sformatf("grown bad entry %0d never written", key));
    if (got_logs != failed_groups || failure_q.size() != 0 || grown_q.size() != 0)
      fail($sformatf("%0d log entries for %0d failed groups", got_logs, failed_groups));
    if (grown_checked == 0) fail("no group came after a failure in its die and block");
    if (skipped_units == 0)
      fail("no write of a group sealed before a failure in its die and block was placed again");
    $display(
        "phase 3: %0d failed groups, %0d re-placement groups, %0d dropped writes, %0d groups after a failure in their die and block, %0d writes of groups sealed before a failure placed again, %0d dies passed over",
        failed_groups, replaced_groups, drops_seen, grown_checked, skipped_units,
        skipped_dies);

    // one chosen write fails, so a failure under a waiting flush does not depend on the random
    // sequence; the flush may complete only once the write is programmed again
    write_only = 1;
    units_to_send = 1;
    traffic = 1;
    failed_groups = 0;
    while (units_to_send > 0) @(posedge clk);
    fail_id   = cur_id;
    chosen_id = cur_id;
    while (have_unit) @(posedge clk);
    flush_pending = 1;
    while (failed_groups == 0) @(posedge clk);
    wait_settled("directed failure");
    final_checks("directed failure");
    if (unit_tab[chosen_id].fails != 1) fail("chosen write did not fail once");

    // metadata groups whose program fails: anchor slots come back failed and are not placed
    // again, journal slots are placed again and come back from their new location
    if ($test$plusargs("meta_fail")) begin
      meta_case(KIND_ANCHOR);
      meta_case(KIND_JOURNAL);
    end
    meta_superblock();

    spare_phase();

    reserve_phase();

    if (errors == 0) $display("place_tb: PASS");
    else $fatal(1, "place_tb: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
