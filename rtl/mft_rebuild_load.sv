module mft_rebuild_load
  import mft_pkg::*;
  import mft_journal_ckpt_pkg::*;
#(
    parameter int unsigned SCAN_ENTRIES = 16777216
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // control
    input  logic i_clear,
    input  logic i_start,
    input  logic i_pairs_done,
    output logic o_done,
    output logic o_error,
    output logic o_lost,

    // trusted checkpoint slots of the chain read
    input  logic        i_slot_valid,
    output logic        o_slot_ready,
    input  ppa_t        i_slot_ppa,
    input  lba_t        i_slot_tag,
    input  meta_order_t i_slot_order,

    // pairs of the record pass
    input  logic       i_pair_valid,
    output logic       o_pair_ready,
    input  ckpt_pair_t i_pair,

    // superblock-table snapshot entries
    output logic         o_snap_valid,
    input  logic         i_snap_ready,
    output sb_t          o_snap_sb,
    output logic [127:0] o_snap,

    // page reads on SC_REBUILD
    output logic        o_job_valid,
    input  logic        i_job_ready,
    output sched_job_t  o_job,
    input  logic        i_done_valid,
    input  sched_done_t i_done,

    // table reads on the rebuild ports
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,

    // table clearing, slot and pair writes, unmapped fill on the rebuild ports
    output logic        o_mem_wr_req_valid,
    input  logic        i_mem_wr_req_ready,
    output mem_wr_req_t o_mem_wr_req,
    input  logic        i_mem_wr_rsp_valid,
    input  mem_wr_rsp_t i_mem_wr_rsp
);

  localparam int unsigned SEGMENT_TABLE_PAGE = 104;
  localparam int unsigned ORDER_TABLE_PAGE = 164;
  localparam int unsigned SLOT_TABLE_PAGE = 224;
  localparam int unsigned SCAN_PAGE = 72;
  localparam int unsigned AREA_BEATS = (SCAN_PAGE + SCAN_ENTRIES / 512 - SLOT_TABLE_PAGE) * 128;
  localparam int unsigned TABLE_BEAT = 260;
  localparam int unsigned CLEAR_W = 23;
  localparam int unsigned PENDING_W = 16;
  localparam int unsigned SNAP_TAGS = 32;
  localparam int unsigned SNAP_TAG_W = $clog2(SNAP_TAGS);
  localparam int unsigned SNAP_DEPTH = 32;
  localparam int unsigned SNAP_BEAT_W = SB_W - 1;
  localparam logic [MEM_TAG_W-1:0] CLEAR_TAG = 8'h80;
  localparam logic [MEM_TAG_W-1:0] SNAP_TAG = 8'hA0;

  typedef enum logic [2:0] {
    LD_IDLE,
    LD_CLEAR,
    LD_COLLECT,
    LD_WALK,
    LD_SNAP,
    LD_DONE
  } load_state_e;

  typedef struct packed {
    logic [SNAP_BEAT_W-1:0] beat;
    logic [AXI_DATA_W-1:0]  data;
  } snap_beat_t;

  load_state_e state_r;

  // places and limits
  logic [AXI_ADDR_W-1:0] segment_base_r;
  logic [AXI_ADDR_W-1:0] order_base_r;
  logic [AXI_ADDR_W-1:0] slot_base_r;
  logic [AXI_ADDR_W-1:0] list_base_r;
  logic [CLEAR_W-1:0] slot_beats_r;
  logic [CLEAR_W-1:0] list_limit_r;
  logic [AXI_ADDR_W-1:0] table_base_r;
  logic [AXI_ADDR_W-1:0] snap_base_r;
  handle_t table_handle_r;
  handle_t sbt_handle_r;
  handle_t remap_handle_r;
  logic [21:0] table_pages_r;
  logic [16:0] segments_r;
  logic [2:0] sbt_pages_r;
  logic [8:0] remap_pages_r;
  logic [SNAP_BEAT_W:0] snap_beats_r;
  logic [CLEAR_W-1:0] segment_beats_r;
  logic [CLEAR_W-1:0] clear_beats_r;
  logic [32:0] lba_pages;
  logic [32:0] lba_segments;

  assign lba_pages = 33'(i_cfg.max_lba) + 33'd1023;
  assign lba_segments = 33'(i_cfg.max_lba) + 33'd65535;

  always_ff @(posedge i_clk) begin
    segment_base_r <= i_cfg.region_base +
        {i_cfg.rebuild_page[AXI_ADDR_W-13:0] + 28'(SEGMENT_TABLE_PAGE), 12'h000};
    order_base_r <= i_cfg.region_base +
        {i_cfg.rebuild_page[AXI_ADDR_W-13:0] + 28'(ORDER_TABLE_PAGE), 12'h000};
    slot_base_r <= i_cfg.region_base +
        {i_cfg.rebuild_page[AXI_ADDR_W-13:0] + 28'(SLOT_TABLE_PAGE), 12'h000};
    table_base_r <= i_cfg.region_base + {i_cfg.table_page[AXI_ADDR_W-13:0], 12'h000};
    snap_base_r <= i_cfg.region_base +
        {i_cfg.journal_page[AXI_ADDR_W-13:0] + 28'(SNAPSHOT_PAGE), 12'h000};
    table_handle_r <= i_cfg.region_handle_base + i_cfg.table_page;
    sbt_handle_r <= i_cfg.region_handle_base + i_cfg.journal_page + SNAPSHOT_PAGE;
    remap_handle_r <= i_cfg.region_handle_base + i_cfg.remap_page;
    table_pages_r <= lba_pages[31:10];
    segments_r <= lba_segments[32:16];
    sbt_pages_r <= 3'((12'(i_cfg.superblocks) + 12'd255) >> 8);
    remap_pages_r <= 9'((12'(i_cfg.superblocks) + 12'd3) >> 2);
    snap_beats_r <= SB_W'((12'(i_cfg.superblocks) + 12'd1) >> 1);
    segment_beats_r <= (CLEAR_W'(segments_r) + CLEAR_W'(7)) >> 3;
    slot_beats_r <= CLEAR_W'(TABLE_BEAT) + CLEAR_W'(table_pages_r);
    clear_beats_r <= {segment_beats_r[CLEAR_W-2:0], 1'b0} + slot_beats_r;
    list_base_r <= slot_base_r + AXI_ADDR_W'({slot_beats_r, 5'h00});
    list_limit_r <= slot_beats_r >= CLEAR_W'(AREA_BEATS) ? '0 : CLEAR_W'(AREA_BEATS) - slot_beats_r;
  end

  // phases
  logic clear_go;
  logic [CLEAR_W-1:0] clear_sent_r;
  logic [AXI_ADDR_W-1:0] clear_addr_r;
  logic [PENDING_W-1:0] clear_out_r;
  logic start_seen_r;
  logic pairs_done_r;
  logic error_r;
  logic slots_idle;
  logic slots_error;
  logic walk_start;
  logic walk_done;
  logic walk_error;
  logic walk_lost;
  logic lost_r;
  logic snap_end;
  ppa_t sbt_location;
  ppa_t remap_location;

  assign clear_go = state_r == LD_CLEAR && clear_sent_r != clear_beats_r && i_mem_wr_req_ready;

  // the segment table, the order table and then the slot table, one running address
  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      clear_addr_r <= segment_beats_r == '0 ? slot_base_r : segment_base_r;
    end else if (clear_go) begin
      if (clear_sent_r + 1'b1 == segment_beats_r) begin
        clear_addr_r <= order_base_r;
      end else if (clear_sent_r + 1'b1 == {segment_beats_r[CLEAR_W-2:0], 1'b0}) begin
        clear_addr_r <= slot_base_r;
      end else begin
        clear_addr_r <= clear_addr_r + AXI_ADDR_W'(32);
      end
    end
  end
  assign walk_start = state_r == LD_COLLECT && pairs_done_r && slots_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= LD_IDLE;
      clear_sent_r <= '0;
      start_seen_r <= 1'b0;
      pairs_done_r <= 1'b0;
      error_r <= 1'b0;
    end else begin
      if (i_clear) begin
        state_r <= LD_CLEAR;
        clear_sent_r <= '0;
        start_seen_r <= 1'b0;
        pairs_done_r <= 1'b0;
        error_r <= 1'b0;
      end else begin
        case (state_r)
          LD_CLEAR: begin
            if (clear_go) begin
              clear_sent_r <= clear_sent_r + 1'b1;
            end
            if (clear_sent_r == clear_beats_r && clear_out_r == '0) begin
              state_r <= LD_COLLECT;
            end
          end
          LD_COLLECT: begin
            if (walk_start) begin
              state_r <= LD_WALK;
            end
          end
          LD_WALK: begin
            if (walk_done) begin
              state_r <= sbt_location == '1 ? LD_DONE : LD_SNAP;
            end
          end
          LD_SNAP: begin
            if (snap_end) begin
              state_r <= LD_DONE;
            end
          end
          default: begin
            state_r <= LD_IDLE;
          end
        endcase
        if (i_start) begin
          start_seen_r <= 1'b1;
        end
        if (i_pairs_done) begin
          pairs_done_r <= 1'b1;
        end
        if (slots_error || walk_error) begin
          error_r <= 1'b1;
        end
        if (state_r == LD_CLEAR && i_mem_wr_rsp_valid && i_mem_wr_rsp.resp != AXI_RESP_OKAY) begin
          error_r <= 1'b1;
        end
        if (state_r == LD_SNAP && i_mem_rd_rsp_valid && i_mem_rd_rsp.resp != AXI_RESP_OKAY) begin
          error_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_out_r <= '0;
    end else begin
      clear_out_r <= clear_out_r + PENDING_W'(clear_go) -
          PENDING_W'(state_r == LD_CLEAR && i_mem_wr_rsp_valid);
    end
  end

  // slot and pair collection
  logic slots_rd_valid;
  mem_rd_req_t slots_rd_req;
  logic slots_wr_valid;
  mem_wr_req_t slots_wr_req;

  mft_rebuild_load_slots #(
      .LIST_W(CLEAR_W)
  ) u_slots (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (i_clear),
      .i_run             (state_r == LD_COLLECT),
      .i_pairs_open      (state_r == LD_COLLECT && start_seen_r),
      .i_pairs_done      (pairs_done_r),
      .i_segment_base    (segment_base_r),
      .i_order_base      (order_base_r),
      .i_slot_base       (slot_base_r),
      .i_list_base       (list_base_r),
      .i_list_limit      (list_limit_r),
      .i_table_pages     (table_pages_r),
      .i_segments        (segments_r),
      .i_remap_pages     (remap_pages_r),
      .i_slot_valid      (i_slot_valid),
      .o_slot_ready      (o_slot_ready),
      .i_slot_ppa        (i_slot_ppa),
      .i_slot_tag        (i_slot_tag),
      .i_slot_order      (i_slot_order),
      .i_pair_valid      (i_pair_valid),
      .o_pair_ready      (o_pair_ready),
      .i_pair            (i_pair),
      .o_sbt_location    (sbt_location),
      .o_remap_location  (remap_location),
      .o_idle            (slots_idle),
      .o_error           (slots_error),
      .o_mem_rd_req_valid(slots_rd_valid),
      .i_mem_rd_req_ready(state_r == LD_COLLECT && i_mem_rd_req_ready),
      .o_mem_rd_req      (slots_rd_req),
      .i_mem_rd_rsp_valid(state_r == LD_COLLECT && i_mem_rd_rsp_valid),
      .i_mem_rd_rsp      (i_mem_rd_rsp),
      .o_mem_wr_req_valid(slots_wr_valid),
      .i_mem_wr_req_ready(state_r == LD_COLLECT && i_mem_wr_req_ready),
      .o_mem_wr_req      (slots_wr_req),
      .i_mem_wr_rsp_valid(state_r == LD_COLLECT && i_mem_wr_rsp_valid),
      .i_mem_wr_rsp      (i_mem_wr_rsp)
  );

  // segment walk
  logic walk_rd_valid;
  mem_rd_req_t walk_rd_req;
  logic walk_wr_valid;
  mem_wr_req_t walk_wr_req;

  mft_rebuild_load_walk u_walk (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (walk_start),
      .o_done            (walk_done),
      .o_error           (walk_error),
      .o_lost            (walk_lost),
      .i_sbt_location    (sbt_location),
      .i_remap_location  (remap_location),
      .i_segment_base    (segment_base_r),
      .i_slot_base       (slot_base_r),
      .i_table_base      (table_base_r),
      .i_table_handle    (table_handle_r),
      .i_sbt_handle      (sbt_handle_r),
      .i_remap_handle    (remap_handle_r),
      .i_table_pages     (table_pages_r),
      .i_segments        (segments_r),
      .i_sbt_pages       (sbt_pages_r),
      .i_remap_pages     (remap_pages_r),
      .o_job_valid       (o_job_valid),
      .i_job_ready       (i_job_ready),
      .o_job             (o_job),
      .i_done_valid      (i_done_valid),
      .i_done            (i_done),
      .o_mem_rd_req_valid(walk_rd_valid),
      .i_mem_rd_req_ready(state_r == LD_WALK && i_mem_rd_req_ready),
      .o_mem_rd_req      (walk_rd_req),
      .i_mem_rd_rsp_valid(state_r == LD_WALK && i_mem_rd_rsp_valid),
      .i_mem_rd_rsp      (i_mem_rd_rsp),
      .o_mem_wr_req_valid(walk_wr_valid),
      .i_mem_wr_req_ready(state_r == LD_WALK && i_mem_wr_req_ready),
      .o_mem_wr_req      (walk_wr_req),
      .i_mem_wr_rsp_valid(state_r == LD_WALK && i_mem_wr_rsp_valid),
      .i_mem_wr_rsp      (i_mem_wr_rsp)
  );

  // snapshot beats read back from journal staging, two entries each
  logic [SNAP_BEAT_W:0] snap_sent_r;
  logic [SNAP_BEAT_W:0] snap_left_r;
  logic [SNAP_TAGS-1:0] snap_busy_r;
  logic [SNAP_TAGS-1:0] snap_set;
  logic [SNAP_TAGS-1:0] snap_clear;
  logic [SNAP_BEAT_W-1:0] snap_beat_r[SNAP_TAGS];
  logic [$clog2(SNAP_TAGS+1)-1:0] snap_out_r;
  logic [$clog2(SNAP_DEPTH+1)-1:0] snap_count;
  logic snap_want;
  logic snap_go;
  logic snap_back;
  logic [SNAP_TAG_W-1:0] snap_back_tag;
  snap_beat_t snap_in;
  snap_beat_t snap_head;
  logic snap_head_valid;
  logic snap_pop;
  logic snap_room;
  logic snap_lane_r;
  sb_t snap_sb;
  logic snap_last_lane;

  assign snap_want = state_r == LD_SNAP && snap_sent_r != snap_beats_r &&
      !snap_busy_r[snap_sent_r[SNAP_TAG_W-1:0]] &&
      32'(snap_count) + 32'(snap_out_r) < SNAP_DEPTH;
  assign snap_go = snap_want && i_mem_rd_req_ready;
  assign snap_back = state_r == LD_SNAP && i_mem_rd_rsp_valid;
  assign snap_back_tag = i_mem_rd_rsp.tag[SNAP_TAG_W-1:0];
  assign snap_in = '{beat: snap_beat_r[snap_back_tag], data: i_mem_rd_rsp.data};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_sent_r <= '0;
      snap_busy_r <= '0;
      snap_out_r  <= '0;
      snap_lane_r <= 1'b0;
      snap_left_r <= '0;
    end else if (state_r != LD_SNAP) begin
      snap_sent_r <= '0;
      snap_busy_r <= '0;
      snap_out_r  <= '0;
      snap_lane_r <= 1'b0;
      snap_left_r <= snap_beats_r;
    end else begin
      if (snap_go) begin
        snap_sent_r <= snap_sent_r + 1'b1;
      end
      snap_busy_r <= (snap_busy_r | snap_set) & ~snap_clear;
      snap_out_r  <= snap_out_r + $bits(snap_out_r)'(snap_go) - $bits(snap_out_r)'(snap_back);
      if (o_snap_valid && i_snap_ready) begin
        snap_lane_r <= !snap_last_lane;
      end
      if (snap_pop) begin
        snap_left_r <= snap_left_r - 1'b1;
      end
    end
  end

  always_comb begin
    snap_set   = '0;
    snap_clear = '0;
    if (snap_go) snap_set[snap_sent_r[SNAP_TAG_W-1:0]] = 1'b1;
    if (snap_back) snap_clear[snap_back_tag] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (snap_go) begin
      snap_beat_r[snap_sent_r[SNAP_TAG_W-1:0]] <= snap_sent_r[SNAP_BEAT_W-1:0];
    end
  end

  mft_fifo_ram #(
      .WIDTH($bits(snap_beat_t)),
      .DEPTH(SNAP_DEPTH)
  ) u_snap (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(snap_back),
      .o_ready(snap_room),
      .i_data (snap_in),
      .o_valid(snap_head_valid),
      .i_ready(snap_pop),
      .o_data (snap_head),
      .o_count(snap_count),
      .o_empty(),
      .o_full ()
  );

  assign snap_sb = {snap_head.beat, snap_lane_r};
  assign snap_last_lane = snap_lane_r || 12'(snap_sb) + 12'd1 == 12'(i_cfg.superblocks);
  assign snap_pop = o_snap_valid && i_snap_ready && snap_last_lane;
  assign snap_end = snap_left_r == '0 && snap_out_r == '0;

  assign o_snap_valid = state_r == LD_SNAP && snap_head_valid;
  assign o_snap_sb = snap_sb;
  assign o_snap = snap_lane_r ? snap_head.data[255:128] : snap_head.data[127:0];

  // memory ports by phase
  always_comb begin
    o_mem_rd_req_valid = 1'b0;
    o_mem_rd_req = '{
        addr: snap_base_r + AXI_ADDR_W'({snap_sent_r[SNAP_BEAT_W-1:0], 5'h00}),
        tag: SNAP_TAG | MEM_TAG_W'(snap_sent_r[SNAP_TAG_W-1:0])
    };
    o_mem_wr_req_valid = 1'b0;
    o_mem_wr_req = '{addr: clear_addr_r, data: '1, strb: '1, tag: CLEAR_TAG};
    case (state_r)
      LD_CLEAR: begin
        o_mem_wr_req_valid = clear_sent_r != clear_beats_r;
      end
      LD_COLLECT: begin
        o_mem_rd_req_valid = slots_rd_valid;
        o_mem_rd_req = slots_rd_req;
        o_mem_wr_req_valid = slots_wr_valid;
        o_mem_wr_req = slots_wr_req;
      end
      LD_WALK: begin
        o_mem_rd_req_valid = walk_rd_valid;
        o_mem_rd_req = walk_rd_req;
        o_mem_wr_req_valid = walk_wr_valid;
        o_mem_wr_req = walk_wr_req;
      end
      LD_SNAP: begin
        o_mem_rd_req_valid = snap_want;
      end
      default: begin
      end
    endcase
  end

  // a located copy whose location slot did not read cannot be loaded
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      lost_r <= 1'b0;
    end else if (walk_lost) begin
      lost_r <= 1'b1;
    end
  end

  assign o_done  = state_r == LD_DONE;
  assign o_error = error_r;
  assign o_lost  = lost_r;

  logic unused_bits;
  assign unused_bits = ^{i_cfg, snap_room, lba_pages[32], lba_pages[9:0], lba_segments[15:0]};

  // checks
  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_mem_rd_req_valid && !i_mem_rd_req_ready |=> o_mem_rd_req_valid && $stable(
      o_mem_rd_req
  ));
  a_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_mem_wr_req_valid && !i_mem_wr_req_ready |=> o_mem_wr_req_valid && $stable(
      o_mem_wr_req
  ));
  a_snap_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snap_back |-> snap_room);
  a_slots_only_collect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != LD_COLLECT |-> !slots_rd_valid && !slots_wr_valid);
  a_walk_only_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != LD_WALK |-> !walk_rd_valid && !walk_wr_valid && !o_job_valid);
  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |-> state_r == LD_IDLE || state_r == LD_DONE);

endmodule
