module mft_wear
  import mft_pkg::*;
#(
    parameter bit          READ_DISTURB = 1'b1,
    parameter int unsigned RD_LINES     = 16,
    parameter int unsigned WB_SLOTS     = 4,
    parameter int unsigned FILL_SLOTS   = 8,
    parameter int unsigned TAP_DEPTH    = 16,
    parameter int unsigned ROOT_HOLD    = 32,
    parameter int unsigned SPARE_SLOTS  = 32
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,
    input logic     i_running,

    // completions of the host and collector done ports
    input  logic      [1:0] i_tap_valid,
    output logic      [1:0] o_tap_ready,
    input  wear_tap_t [1:0] i_tap,

    // block manager
    input  logic                i_wear_valid,
    input  sb_t                 i_wear_sb,
    input  logic [ERASES_W-1:0] i_wear_erases,
    input  logic [ERASES_W-1:0] i_erase_max,
    output logic                o_mark_valid,
    input  logic                i_mark_ready,
    output sb_t                 o_mark_sb,
    input  logic                i_refresh_valid,
    input  sb_t                 i_refresh_sb,
    output logic                o_info_req_valid,
    input  logic                i_info_req_ready,
    output ppa_t                o_info_req,
    input  logic                i_info_rsp_valid,
    input  sb_info_t            i_info_rsp,

    // maintenance victims
    output logic       o_maint_valid,
    input  logic       i_maint_ready,
    output maint_req_t o_maint,

    // memory client MR_WEAR and MW_WEAR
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

    // error log
    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log
);

  localparam int unsigned PLANE_ID_W = DIE_ID_W + PLANE_W;
  localparam int unsigned HOLD_W = $clog2(ROOT_HOLD + 1);
  localparam int unsigned MARK_SOURCES = 3;
  localparam int unsigned MARK_COUNT = 2;

  // A mark names a superblock, or the plane and block of a spare, whose superblock the block
  // manager's reverse spare table gives.
  typedef struct packed {
    logic                  spare;
    logic [PLANE_ID_W-1:0] plane;
    logic [BLOCK_W-1:0]    block;
  } mark_key_t;

  localparam int unsigned MARK_W = $bits(mark_key_t);

  function automatic mark_key_t key_of(input logic [PLANE_ID_W-1:0] plane,
                                       input logic [BLOCK_W-1:0] block,
                                       input logic [SB_W:0] superblocks);
    mark_key_t key;
    key.spare = {1'b0, block} >= superblocks;
    key.plane = key.spare ? plane : '0;
    key.block = block;
    return key;
  endfunction

  function automatic logic key_ok(input logic [BLOCK_W-1:0] block,
                                  input logic [SB_W:0] superblocks);
    logic [BLOCK_W-1:0] spare_index;
    spare_index = BLOCK_W'(BLOCKS_PER_PLANE - 1) - block;
    return {1'b0, block} < superblocks || 32'(spare_index) < SPARE_SLOTS;
  endfunction

  // taps are registered first, because they come from the ready logic of other units
  logic [1:0] tap_valid_r;
  wear_tap_t [1:0] tap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_valid_r <= '0;
    end else begin
      tap_valid_r <= i_tap_valid & o_tap_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    tap_r <= i_tap;
  end

  // High buckets are tested as the completions arrive, so a mark never waits behind the counters.
  logic [MARK_SOURCES-1:0] mark_req;
  logic [MARK_SOURCES-1:0] mark_pop;
  mark_key_t [MARK_SOURCES-1:0] mark_head;

  logic [1:0] bucket_room;
  logic [1:0][2:0] bucket_count;
  logic [1:0] count_room;

  for (genvar k = 0; k < 2; k++) begin : g_bucket
    logic high;

    assign high = tap_valid_r[k] && !tap_r[k].erase && tap_r[k].status == CST_CORRECTED &&
        tap_r[k].bucket >= i_cfg.refresh_bucket && key_ok(tap_r[k].ppa.block, i_cfg.superblocks);

    mft_fifo #(
        .WIDTH(MARK_W),
        .DEPTH(4)
    ) u_marks (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(high),
        .o_ready(bucket_room[k]),
        .i_data (key_of(
            {tap_r[k].ppa.channel, tap_r[k].ppa.die, tap_r[k].ppa.plane},
            tap_r[k].ppa.block,
            i_cfg.superblocks
        )),
        .o_valid(mark_req[k]),
        .i_ready(mark_pop[k]),
        .o_data (mark_head[k]),
        .o_count(bucket_count[k]),
        .o_empty(),
        .o_full ()
    );

    // Room is counted with the completion still in the input register, so a tap taken now always
    // finds room a cycle later, and none is dropped.
    assign o_tap_ready[k] = 32'(bucket_count[k]) + 32'(tap_valid_r[k]) < 4 && count_room[k];
  end

  // read counters
  if (READ_DISTURB) begin : g_counters
    localparam int unsigned ORDER_W = $clog2(2 * TAP_DEPTH) + 1;

    typedef struct packed {
      logic [ORDER_W-1:0] order;
      wear_tap_t          tap;
    } queued_tap_t;

    logic [1:0] tap_push;
    logic [1:0] tap_ready;
    logic [1:0] tap_valid;
    logic [1:0] tap_pop;
    logic [1:0][$clog2(TAP_DEPTH+1)-1:0] tap_count;
    queued_tap_t [1:0] tap_in;
    queued_tap_t [1:0] tap_head;
    logic [ORDER_W-1:0] order_r;
    logic [ORDER_W-1:0] order_gap;
    logic tap_idx;
    wear_tap_t tap_pick;
    logic count_ready;
    logic t_valid_r;
    logic t_erase_r;
    logic t_sb_ok_r;
    mark_key_t t_sb_r;
    logic [PLANE_ID_W-1:0] t_plane_r;
    logic [BLOCK_W-1:0] t_block_r;
    logic t_take;
    logic t_free;

    // Completions are counted in the order they were tapped, because a read counted after the
    // erase that followed it would leave the new block with a count. Each entry carries an order
    // number, and both queues together hold fewer entries than half its range.
    for (genvar k = 0; k < 2; k++) begin : g_tap
      // reads and good erases are counted
      assign tap_push[k] = tap_valid_r[k] && tap_ready[k] && (tap_r[k].erase ?
          tap_r[k].status != CST_ERASE_FAIL : tap_r[k].status != CST_PROGRAM_FAIL);
      assign tap_in[k].tap = tap_r[k];

      mft_fifo #(
          .WIDTH($bits(queued_tap_t)),
          .DEPTH(TAP_DEPTH)
      ) u_tap_queue (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(tap_push[k]),
          .o_ready(tap_ready[k]),
          .i_data (tap_in[k]),
          .o_valid(tap_valid[k]),
          .i_ready(tap_pop[k]),
          .o_data (tap_head[k]),
          .o_count(tap_count[k]),
          .o_empty(),
          .o_full ()
      );

      assign count_room[k] = 32'(tap_count[k]) + 32'(tap_valid_r[k]) < TAP_DEPTH;
    end

    assign tap_in[0].order = order_r;
    assign tap_in[1].order = order_r + ORDER_W'(tap_push[0]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        order_r <= '0;
      end else begin
        order_r <= order_r + ORDER_W'(tap_push[0]) + ORDER_W'(tap_push[1]);
      end
    end

    // the older head goes first
    assign order_gap = tap_head[1].order - tap_head[0].order;
    assign tap_idx = tap_valid[1] && (!tap_valid[0] || order_gap[ORDER_W-1]);
    assign tap_pick = tap_head[tap_idx].tap;
    assign t_free = !t_valid_r || count_ready;
    assign t_take = t_free && tap_valid != '0;
    assign tap_pop = t_take ? (tap_idx ? 2'b10 : 2'b01) : 2'b00;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        t_valid_r <= 1'b0;
      end else if (t_free) begin
        t_valid_r <= t_take;
      end
    end

    always_ff @(posedge i_clk) begin
      if (t_take) begin
        t_erase_r <= tap_pick.erase;
        t_sb_ok_r <= key_ok(tap_pick.ppa.block, i_cfg.superblocks);
        t_sb_r    <= key_of(
            {tap_pick.ppa.channel, tap_pick.ppa.die, tap_pick.ppa.plane},
            tap_pick.ppa.block,
            i_cfg.superblocks
        );
        t_plane_r <= {tap_pick.ppa.channel, tap_pick.ppa.die, tap_pick.ppa.plane};
        t_block_r <= tap_pick.ppa.block;
      end
    end

    mft_wear_count #(
        .RD_LINES  (RD_LINES),
        .WB_SLOTS  (WB_SLOTS),
        .FILL_SLOTS(FILL_SLOTS),
        .MARK_W    (MARK_W)
    ) u_count (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_cfg             (i_cfg),
        .i_event_valid     (t_valid_r),
        .o_event_ready     (count_ready),
        .i_event_erase     (t_erase_r),
        .i_event_plane     (t_plane_r),
        .i_event_block     (t_block_r),
        .i_event_sb_ok     (t_sb_ok_r),
        .i_event_sb        (t_sb_r),
        .o_mark_valid      (mark_req[MARK_COUNT]),
        .i_mark_ready      (mark_pop[MARK_COUNT]),
        .o_mark_sb         (mark_head[MARK_COUNT]),
        .o_mem_rd_req_valid(o_mem_rd_req_valid),
        .i_mem_rd_req_ready(i_mem_rd_req_ready),
        .o_mem_rd_req      (o_mem_rd_req),
        .i_mem_rd_rsp_valid(i_mem_rd_rsp_valid),
        .i_mem_rd_rsp      (i_mem_rd_rsp),
        .o_mem_wr_req_valid(o_mem_wr_req_valid),
        .i_mem_wr_req_ready(i_mem_wr_req_ready),
        .o_mem_wr_req      (o_mem_wr_req),
        .i_mem_wr_rsp_valid(i_mem_wr_rsp_valid),
        .i_mem_wr_rsp      (i_mem_wr_rsp),
        .o_log_valid       (o_log_valid),
        .i_log_ready       (i_log_ready),
        .o_log             (o_log)
    );

    logic unused_taps;
    assign unused_taps = ^{tap_pick.status, tap_pick.bucket, tap_pick.ppa.page, tap_pick.ppa.slot};

    a_tap_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (tap_valid_r & ~tap_ready) == '0);
  end else begin : g_no_counters
    assign count_room = '1;
    assign mark_req[MARK_COUNT] = 1'b0;
    assign mark_head[MARK_COUNT] = '0;
    assign o_mem_rd_req_valid = 1'b0;
    assign o_mem_rd_req = '0;
    assign o_mem_wr_req_valid = 1'b0;
    assign o_mem_wr_req = '0;
    assign o_log_valid = 1'b0;
    assign o_log = '0;

    logic unused_counters;
    assign unused_counters = ^{i_mem_rd_req_ready, i_mem_rd_rsp_valid, i_mem_rd_rsp,
                               i_mem_wr_req_ready, i_mem_wr_rsp_valid, i_mem_wr_rsp, i_log_ready,
                               mark_pop[MARK_COUNT]};
  end

  // marks into the pending set, one a cycle
  logic [MARK_SOURCES-1:0] mark_gnt;
  logic [$clog2(MARK_SOURCES)-1:0] mark_idx;
  logic mark_load;
  logic pick_valid_r;
  mark_key_t pick_r;
  logic pick_take;
  logic spare_room;
  logic answer_valid_r;
  logic answer_mapped_r;
  sb_t answer_sb_r;

  // a direct pick waits while a spare's answer takes the pending set
  assign pick_take = pick_valid_r && (pick_r.spare ? spare_room : !answer_valid_r);
  assign mark_load = mark_req != '0 && (!pick_valid_r || pick_take);
  assign mark_pop  = mark_load ? mark_gnt : '0;

  mft_rr_arb #(
      .N(MARK_SOURCES)
  ) u_mark_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (mark_req),
      .i_advance(mark_load),
      .o_gnt    (mark_gnt),
      .o_gnt_idx(mark_idx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else if (!pick_valid_r || pick_take) begin
      pick_valid_r <= mark_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mark_load) begin
      pick_r <= mark_head[mark_idx];
    end
  end

  // spares wait for their superblock from the reverse spare table, one lookup at a time
  logic spare_valid;
  logic spare_pop;
  mark_key_t spare_head;
  logic lookup_busy_r;

  mft_fifo #(
      .WIDTH(MARK_W),
      .DEPTH(4)
  ) u_spares (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pick_valid_r && pick_r.spare),
      .o_ready(spare_room),
      .i_data (pick_r),
      .o_valid(spare_valid),
      .i_ready(spare_pop),
      .o_data (spare_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign o_info_req_valid = spare_valid && !lookup_busy_r;
  assign o_info_req = '{
          channel: spare_head.plane[PLANE_ID_W-1-:CHANNEL_W],
          die: spare_head.plane[PLANE_W+:DIE_W],
          plane: spare_head.plane[PLANE_W-1:0],
          block: spare_head.block,
          page: '0,
          slot: '0
      };
  assign spare_pop = o_info_req_valid && i_info_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_busy_r  <= 1'b0;
      answer_valid_r <= 1'b0;
    end else begin
      if (spare_pop) begin
        lookup_busy_r <= 1'b1;
      end else if (i_info_rsp_valid) begin
        lookup_busy_r <= 1'b0;
      end
      answer_valid_r <= i_info_rsp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    answer_sb_r     <= i_info_rsp.sb;
    answer_mapped_r <= i_info_rsp.mapped;
  end

  // A superblock already waiting in the set is not queued again, so the queue never fills and
  // the block manager's ready never holds a mark queue, the counters or the tap.
  logic [NUM_SUPERBLOCKS-1:0] pending_r;
  sb_t set_sb;
  logic set_push;
  logic set_room;
  logic mark_sent;

  assign set_sb = answer_valid_r ? answer_sb_r : sb_t'(pick_r.block);
  assign set_push = (answer_valid_r ? answer_mapped_r : pick_valid_r && !pick_r.spare) &&
      !pending_r[set_sb];
  assign mark_sent = o_mark_valid && i_mark_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      if (mark_sent) begin
        pending_r[o_mark_sb] <= 1'b0;
      end
      if (set_push) begin
        pending_r[set_sb] <= 1'b1;
      end
    end
  end

  mft_fifo_ram #(
      .WIDTH(SB_W),
      .DEPTH(NUM_SUPERBLOCKS)
  ) u_mark_set (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(set_push),
      .o_ready(set_room),
      .i_data (set_sb),
      .o_valid(o_mark_valid),
      .i_ready(i_mark_ready),
      .o_data (o_mark_sb),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // refresh candidates
  logic refresh_ready;
  logic refresh_valid;
  logic refresh_pop;
  sb_t  refresh_head;

  mft_fifo_ram #(
      .WIDTH(SB_W),
      .DEPTH(NUM_SUPERBLOCKS)
  ) u_refresh_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_refresh_valid),
      .o_ready(refresh_ready),
      .i_data (i_refresh_sb),
      .o_valid(refresh_valid),
      .i_ready(refresh_pop),
      .o_data (refresh_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // erase-count spread, one subtraction and one compare a stage
  logic [ERASES_W:0] spread_r;
  logic root_valid_r;
  sb_t root_sb_r;
  logic wear_due_r;
  sb_t wear_sb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      root_valid_r <= 1'b0;
      wear_due_r   <= 1'b0;
    end else begin
      root_valid_r <= i_wear_valid;
      wear_due_r <= root_valid_r && !spread_r[ERASES_W] &&
          spread_r[ERASES_W-1:0] > ERASES_W'(i_cfg.wl_spread);
    end
  end

  always_ff @(posedge i_clk) begin
    spread_r  <= {1'b0, i_erase_max} - {1'b0, i_wear_erases};
    root_sb_r <= i_wear_sb;
    wear_sb_r <= root_sb_r;
  end

  // offers, refresh first
  logic maint_valid_r;
  maint_req_t maint_r;
  logic [HOLD_W-1:0] hold_r;
  logic offer_refresh;
  logic offer_wear;

  assign offer_refresh = (!maint_valid_r || i_maint_ready) && i_running && refresh_valid;
  assign offer_wear = (!maint_valid_r || i_maint_ready) && i_running && !refresh_valid &&
      wear_due_r && hold_r == '0;
  assign refresh_pop = offer_refresh;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_valid_r <= 1'b0;
      hold_r <= '0;
    end else begin
      if (!maint_valid_r || i_maint_ready) begin
        maint_valid_r <= offer_refresh || offer_wear;
      end
      if (maint_valid_r && i_maint_ready && maint_r.kind == MV_WEAR) begin
        hold_r <= HOLD_W'(ROOT_HOLD);
      end else if (hold_r != '0) begin
        hold_r <= hold_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (offer_refresh) begin
      maint_r.kind <= MV_REFRESH;
      maint_r.sb   <= refresh_head;
    end else if (offer_wear) begin
      maint_r.kind <= MV_WEAR;
      maint_r.sb   <= wear_sb_r;
    end
  end

  assign o_maint_valid = maint_valid_r;
  assign o_maint = maint_r;

  logic unused_wear;
  assign unused_wear = ^{i_cfg, refresh_ready, bucket_room, i_info_rsp.open_stamp,
                         spare_head.spare, tap_r[0].ppa.page, tap_r[0].ppa.slot, tap_r[1].ppa.page,
                         tap_r[1].ppa.slot};

  // checks
  a_maint_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_maint_valid && !i_maint_ready |=> o_maint_valid && $stable(
      o_maint
  ));
  a_mark_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mark_valid && !i_mark_ready |=> o_mark_valid && $stable(
      o_mark_sb
  ));
  a_set_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) set_push |-> set_room);
  a_bucket_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tap_valid_r & ~bucket_room) == '0);
  a_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_info_rsp_valid |-> lookup_busy_r);
  a_info_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_info_req_valid && !i_info_req_ready |=> o_info_req_valid && $stable(
      o_info_req
  ));
  a_refresh_before_wear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offer_wear |-> !refresh_valid);

endmodule
