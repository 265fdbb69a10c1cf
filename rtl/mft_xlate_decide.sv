module mft_xlate_decide
  import mft_pkg::*;
  import mft_xlate_pkg::*;
#(
    parameter bit MAP_CACHE = 1'b1,
    parameter int unsigned MISSES = XL_MISSES,
    parameter int unsigned SLOTS = 112,
    parameter int unsigned POOL = 128,
    localparam int unsigned SLOT_IDX_W = $clog2(SLOTS),
    localparam int unsigned POOL_W = $clog2(POOL),
    localparam int unsigned LEVEL_W = SLOT_IDX_W + 1
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [AXI_ADDR_W-1:0] i_table_base,

    // decision stage input register
    input  logic                    i_q_valid,
    input  front_e                  i_q_kind,
    input  item_t                   i_q_item,
    input  beat_t                   i_q_beat,
    input  logic   [SLOT_IDX_W-1:0] i_q_fill_slot,
    input  logic   [     SLOTS-1:0] i_q_match,
    input  logic   [AXI_ADDR_W-1:0] i_q_addr,
    output logic                    o_q_take,
    output logic                    o_q_displace,

    // slot table
    input logic   [SLOTS-1:0] i_slot_valid,
    input beat_t  [SLOTS-1:0] i_slot_beat,
    input logic   [SLOTS-1:0] i_slot_reading,
    input logic   [SLOTS-1:0] i_slot_queued,
    input emask_t [SLOTS-1:0] i_slot_known,
    input emask_t [SLOTS-1:0] i_slot_dirty,
    input logic   [SLOTS-1:0] i_slot_writing,
    input logic   [SLOTS-1:0] i_slot_write_error,
    input logic   [SLOTS-1:0] i_retire_pending,
    input logic   [SLOTS-1:0] i_slot_fill,

    // free slot, pool and retire candidates
    input logic [SLOT_IDX_W-1:0] i_slot_cand,
    input logic                  i_slot_cand_ok,
    input logic [    POOL_W-1:0] i_pool_cand,
    input logic                  i_pool_cand_ok,
    input logic [SLOT_IDX_W-1:0] i_retire_cand,
    input logic                  i_retire_cand_ok,
    input logic [   LEVEL_W-1:0] i_reading_count,

    // replay source
    input logic                  i_replay_valid,
    input logic [SLOT_IDX_W-1:0] i_replay_slot,
    input logic [    POOL_W-1:0] i_replay_head,
    input logic                  i_replay_last,

    // execute stage
    input logic                   i_w_valid,
    input work_e                  i_w_kind,
    input logic  [SLOT_IDX_W-1:0] i_w_slot,
    input logic                   i_w_open,

    // cache and walk
    input logic  i_cache_hit,
    input logic  i_cache_hazard,
    input logic  i_probe_dirty,
    input logic  i_fill_evicts,
    input beat_t i_fill_victim_beat,
    input logic  i_walk_busy,

    // fill queue
    output logic                  o_fill_valid,
    output logic [SLOT_IDX_W-1:0] o_fill_slot,
    input  logic                  i_fill_pop,

    // decisions
    output logic                       o_sel_replay,
    output logic                       o_sel_retire,
    output logic                       o_sel_q,
    output q_action_e                  o_q_action,
    output logic      [SLOT_IDX_W-1:0] o_q_slot,
    output retire_e                    o_rt_action,
    output logic                       o_rt_fire,
    output logic      [SLOT_IDX_W-1:0] o_rt_slot,
    output logic                       o_rt_logs,
    output logic                       o_fill_install,

    // slot table events
    output logic                   o_ev_free,
    output logic  [SLOT_IDX_W-1:0] o_ev_free_slot,
    output logic                   o_ev_assign,
    output logic  [SLOT_IDX_W-1:0] o_ev_assign_slot,
    output beat_t                  o_ev_beat,

    // pool and beat buffer reads
    output logic                   o_pool_take,
    output item_t                  o_pool_rd_data,
    output logic                   o_replay_pop,
    output logic                   o_data_rd_en,
    output logic  [SLOT_IDX_W-1:0] o_data_rd_addr,

    // beat reads
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req
);

  typedef logic [SLOT_IDX_W-1:0] slot_t;

  logic q_slot_hit;
  logic [2:0] q_entry;

  always_comb begin
    o_q_slot = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (i_q_match[i]) begin
        o_q_slot = o_q_slot | slot_t'(unsigned'(i));
      end
    end
  end

  assign q_slot_hit = i_q_match != '0;
  assign q_entry = i_q_item.lba[2:0];

  // read issue
  logic rd_fifo_ready;
  logic rd_push;
  mem_rd_req_t rd_push_data;

  // retire candidate
  logic rt_guard;
  logic rt_ok;
  logic rt_writing;
  logic rt_dirty;
  logic rt_waiting;
  logic rt_install;
  logic miss_credit;

  assign o_rt_slot = i_retire_cand;
  assign rt_guard = i_w_valid && (i_w_slot == o_rt_slot) && (i_w_kind inside {W_APPLY, W_REPLAY,
      W_WRITE, W_FILL, W_PROBE});
  assign rt_ok = i_retire_cand_ok && i_retire_pending[o_rt_slot] && !rt_guard
      && !(i_q_valid && i_q_kind == F_FILL && i_q_fill_slot == o_rt_slot);
  assign rt_writing = i_slot_writing[o_rt_slot];
  assign rt_dirty = i_slot_dirty[o_rt_slot] != '0;
  assign rt_waiting = i_slot_queued[o_rt_slot];
  assign rt_install = MAP_CACHE && (i_slot_known[o_rt_slot] == '1);
  assign o_rt_logs = i_slot_write_error[o_rt_slot];
  assign miss_credit = i_reading_count < LEVEL_W'(MISSES);

  logic rt_can;

  always_comb begin
    if (rt_writing) begin
      o_rt_action = RT_DROP;
    end else if (rt_dirty) begin
      o_rt_action = RT_WRITE;
    end else if (rt_waiting) begin
      o_rt_action = RT_REREAD;
    end else if (rt_install) begin
      // one fill per slot waits at a time
      o_rt_action = i_slot_fill[o_rt_slot] ? RT_DROP : RT_INSTALL;
    end else begin
      o_rt_action = RT_FREE;
    end
  end

  logic fill_fifo_ready;

  always_comb begin
    rt_can = rt_ok;
    if ((o_rt_action == RT_WRITE || o_rt_logs) && !i_w_open) begin
      rt_can = 1'b0;
    end
    if (o_rt_action == RT_REREAD && !(miss_credit && rd_fifo_ready)) begin
      rt_can = 1'b0;
    end
    if (o_rt_action == RT_INSTALL && !fill_fifo_ready) begin
      rt_can = 1'b0;
    end
  end

  // request actions
  logic q_can;
  logic fill_ok;

  // a fill is made only from a slot that nothing else needs
  assign fill_ok = i_slot_valid[i_q_fill_slot] && !i_slot_reading[i_q_fill_slot]
      && !i_slot_queued[i_q_fill_slot] && !i_slot_writing[i_q_fill_slot]
      && (i_slot_dirty[i_q_fill_slot] == '0) && (i_slot_known[i_q_fill_slot] == '1)
      && !i_retire_pending[i_q_fill_slot];

  always_comb begin
    o_q_action = QA_STALL;
    if (i_q_kind == F_FILL) begin
      o_q_action = QA_FILL;
    end else if (i_q_kind == F_PROBE) begin
      o_q_action = QA_PROBE;
    end else if (i_q_item.op == XOP_WALK) begin
      o_q_action = QA_WALK;
    end else if (q_slot_hit) begin
      if (i_slot_queued[o_q_slot] || !i_slot_known[o_q_slot][q_entry]) begin
        o_q_action = QA_ATTACH;
      end else begin
        o_q_action = QA_APPLY;
      end
    end else if (i_cache_hit) begin
      o_q_action = QA_CACHE;
    end else begin
      o_q_action = QA_MISS;
    end
  end

  always_comb begin
    q_can = i_q_valid && !i_cache_hazard;
    case (o_q_action)
      QA_ATTACH: q_can = q_can && i_pool_cand_ok;
      QA_MISS: q_can = q_can && i_pool_cand_ok && i_slot_cand_ok && miss_credit && rd_fifo_ready;
      QA_WALK: q_can = q_can && !i_walk_busy && (MAP_CACHE || i_w_open);
      QA_PROBE: q_can = q_can && i_w_open && (!i_probe_dirty || i_slot_cand_ok);
      // the execute stage may still change the slot that would be filled
      QA_FILL:
      q_can = q_can && i_w_open && !(i_w_valid && i_w_slot == i_q_fill_slot
          && (i_w_kind inside {W_APPLY, W_REPLAY, W_WRITE, W_FILL, W_PROBE}));
      default: q_can = q_can && i_w_open;
    endcase
  end

  // priority: replay, retire, then the front
  logic rt_light;
  logic rt_light_fire;

  assign o_sel_replay = i_replay_valid && i_w_open;
  // Freeing a clean slot, queueing its fill, or dropping a retire of a slot being written
  // touches nothing that the other actions use, so it goes alongside them unless the front item
  // names that slot.
  assign rt_light = (o_rt_action inside {RT_FREE, RT_DROP, RT_INSTALL}) && !o_rt_logs;
  assign rt_light_fire = rt_can && rt_light && !(i_q_valid && (i_q_match[o_rt_slot]
      || i_q_kind == F_FILL));
  assign o_sel_retire = !o_sel_replay && rt_can && !rt_light;

  // A miss or an attach uses neither the execute stage nor the beat buffer, so it goes
  // alongside a replay, except an attach to the queue being replayed.
  logic q_beside_replay;

  assign q_beside_replay = (o_q_action == QA_MISS)
      || (o_q_action == QA_ATTACH && !(q_slot_hit && o_q_slot == i_replay_slot));
  assign o_sel_q = !o_sel_retire && q_can && (!o_sel_replay || q_beside_replay);
  assign o_rt_fire = o_sel_retire || rt_light_fire;
  assign o_q_take = o_sel_q;

  // A queued fill takes the decision register from a front item that waits for a free slot,
  // and the front puts that item aside. With the cache a clean slot is freed only when its fill
  // passes this register, so the item would otherwise wait for good once every slot holds a fill.
  logic q_needs_slot;

  assign q_needs_slot   = (o_q_action == QA_MISS) || (o_q_action == QA_PROBE && i_probe_dirty);
  assign o_q_displace   = i_q_valid && q_needs_slot && !i_slot_cand_ok && o_fill_valid;

  // slot table events
  assign o_fill_install = o_sel_q && (o_q_action == QA_FILL) && fill_ok;

  always_comb begin
    o_ev_free        = 1'b0;
    o_ev_free_slot   = o_rt_slot;
    o_ev_assign      = 1'b0;
    o_ev_assign_slot = i_slot_cand;
    o_ev_beat        = i_q_beat;
    // A retire that logs a failed write takes the execute stage and frees its slot as well,
    // because nothing else would retire the slot later.
    if (o_rt_fire && o_rt_action == RT_FREE) begin
      o_ev_free = 1'b1;
    end
    if (o_sel_q && o_q_action == QA_MISS) begin
      o_ev_assign = 1'b1;
    end
    if (o_sel_q && o_q_action == QA_PROBE && i_probe_dirty) begin
      o_ev_assign = 1'b1;
    end
    if (o_fill_install) begin
      // the filled slot takes over a dirty victim, or is released
      o_ev_free_slot   = i_q_fill_slot;
      o_ev_assign_slot = i_q_fill_slot;
      o_ev_free        = 1'b1;
      o_ev_assign      = i_fill_evicts;
      o_ev_beat        = i_fill_victim_beat;
    end
  end

  // pool of waiting requests
  assign o_pool_take = o_sel_q && (o_q_action == QA_ATTACH || o_q_action == QA_MISS);

  mft_ram_1r1w #(
      .WIDTH($bits(item_t)),
      .DEPTH(POOL)
  ) u_pool (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (o_sel_replay),
      .i_rd_addr(i_replay_head),
      .o_rd_data(o_pool_rd_data),
      .i_wr_en  (o_pool_take),
      .i_wr_addr(i_pool_cand),
      .i_wr_data(i_q_item)
  );

  assign o_replay_pop = o_sel_replay && i_replay_last;

  // read requests
  always_comb begin
    rd_push = 1'b0;
    rd_push_data.addr = i_q_addr;
    rd_push_data.tag = MEM_TAG_W'(i_slot_cand);
    if (o_sel_q && o_q_action == QA_MISS) begin
      rd_push = 1'b1;
    end
    if (o_sel_retire && o_rt_action == RT_REREAD) begin
      rd_push = 1'b1;
      rd_push_data.addr = beat_address(i_slot_beat[o_rt_slot], i_table_base);
      rd_push_data.tag = MEM_TAG_W'(o_rt_slot);
    end
  end

  mft_fifo #(
      .WIDTH($bits(mem_rd_req_t)),
      .DEPTH(2)
  ) u_rd_fifo (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(rd_push),
      .o_ready(rd_fifo_ready),
      .i_data (rd_push_data),
      .o_valid(o_mem_rd_req_valid),
      .i_ready(i_mem_rd_req_ready),
      .o_data (o_mem_rd_req),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // fills wait here until the front takes them
  mft_fifo #(
      .WIDTH(SLOT_IDX_W),
      .DEPTH(SLOTS)
  ) u_fill_fifo (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(o_rt_fire && o_rt_action == RT_INSTALL),
      .o_ready(fill_fifo_ready),
      .i_data (o_rt_slot),
      .o_valid(o_fill_valid),
      .i_ready(i_fill_pop),
      .o_data (o_fill_slot),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // beat buffer read
  always_comb begin
    o_data_rd_en   = 1'b0;
    o_data_rd_addr = i_replay_slot;
    if (o_sel_replay) begin
      o_data_rd_en = 1'b1;
    end else if (o_sel_retire && o_rt_action == RT_WRITE) begin
      o_data_rd_en   = 1'b1;
      o_data_rd_addr = o_rt_slot;
    end else if (o_sel_q && o_q_action == QA_APPLY) begin
      o_data_rd_en   = 1'b1;
      o_data_rd_addr = o_q_slot;
    end else if (o_sel_q && o_q_action == QA_FILL) begin
      o_data_rd_en   = 1'b1;
      o_data_rd_addr = i_q_fill_slot;
    end
  end

  // checks
  a_apply_empty_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sel_q && o_q_action == QA_APPLY |-> !i_slot_queued[o_q_slot] && !i_slot_reading[o_q_slot]);
  a_match_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_q_valid && q_slot_hit |-> i_slot_valid[o_q_slot] && i_slot_beat[o_q_slot] == i_q_beat);
  a_no_read_while_writing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_push && o_sel_retire |-> !i_slot_writing[o_rt_slot]);
  a_fill_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_q_valid && i_q_kind == F_FILL |-> i_slot_fill[i_q_fill_slot]);
  a_displace_not_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_q_displace |-> !o_sel_q);
  a_rd_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_rd_req_valid && !i_mem_rd_req_ready |=> o_mem_rd_req_valid && $stable(
      o_mem_rd_req
  ));

endmodule
