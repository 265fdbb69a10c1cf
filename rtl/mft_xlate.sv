module mft_xlate
  import mft_pkg::*;
#(
    parameter bit MAP_CACHE = 1'b1,
    parameter int unsigned MISSES = XL_MISSES,
    parameter int unsigned HOLD_BEATS = XL_HOLD_BEATS,
    parameter int unsigned POOL = 128,
    parameter int unsigned CACHE_SETS = 2048,
    parameter int unsigned SEGMENT_BEATS = 128
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // translation requests and responses, indexed by xlate_client_e
    input  logic       [NUM_XC-1:0] i_xreq_valid,
    output logic       [NUM_XC-1:0] o_xreq_ready,
    input  xlate_req_t [NUM_XC-1:0] i_xreq,
    output logic       [NUM_XC-1:0] o_xrsp_valid,
    output xlate_rsp_t [NUM_XC-1:0] o_xrsp,

    // applied changes
    output logic          o_result_valid,
    input  logic          i_result_ready,
    output xlate_result_t o_result,

    // table memory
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
    output log_entry_t o_log,

    // status
    output logic o_idle
);

  localparam int unsigned ENTRIES = 8;
  localparam int unsigned NSLOT = MISSES + HOLD_BEATS;
  localparam int unsigned SLOT_IDX_W = $clog2(NSLOT);
  localparam int unsigned POOL_W = $clog2(POOL);
  localparam int unsigned BEAT_W = LBA_W - 3;
  localparam int unsigned LEVEL_W = SLOT_IDX_W + 1;
  localparam int unsigned CLIENT_W = 3;
  localparam int unsigned SET_W = $clog2(CACHE_SETS);
  localparam int unsigned WAYS = 4;
  localparam int unsigned WAY_W = 2;
  localparam int unsigned CACHE_TAG_W = BEAT_W - SET_W;
  localparam int unsigned CACHE_WAY_BITS = 1 + CACHE_TAG_W + ENTRIES;
  localparam int unsigned CACHE_WORD_W = WAYS * CACHE_WAY_BITS + 3;

  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [SLOT_IDX_W-1:0] slot_t;
  typedef logic [POOL_W-1:0] pool_t;
  typedef logic [ENTRIES-1:0] emask_t;
  typedef logic [AXI_DATA_W-1:0] line_t;

  typedef struct packed {
    xlate_op_e              op;
    lba_t                   lba;
    entry_t                 new_entry;
    entry_t                 expected;
    logic [XL_COOKIE_W-1:0] cookie;
    logic [CLIENT_W-1:0]    client;
  } item_t;

  // work passed from the decision stage to the execute stage
  typedef enum logic [2:0] {
    W_APPLY  = 3'd0,
    W_REPLAY = 3'd1,
    W_WRITE  = 3'd2,
    W_WALK   = 3'd3,
    W_LOG    = 3'd4,
    W_CACHE  = 3'd5,
    W_FILL   = 3'd6,
    W_PROBE  = 3'd7
  } work_e;

  typedef struct packed {
    logic          rsp_at_take;
    xlate_result_t rec;
  } result_entry_t;

  function automatic logic [AXI_STRB_W-1:0] strobes(input emask_t mask);
    logic [AXI_STRB_W-1:0] strb;
    for (int i = 0; i < ENTRIES; i++) begin
      strb[4*i+:4] = {4{mask[i]}};
    end
    return strb;
  endfunction

  // bit 0 names the older half, bits 1 and 2 the older way of ways 0-1 and of ways 2-3
  function automatic logic [2:0] plru_touch(input logic [2:0] plru, input logic [WAY_W-1:0] way);
    logic [2:0] next;
    next = plru;
    next[0] = !way[1];
    if (way[1]) begin
      next[2] = !way[0];
    end else begin
      next[1] = !way[0];
    end
    return next;
  endfunction

  // front stage kinds
  typedef enum logic [1:0] {
    F_REQUEST = 2'd0,
    F_FILL    = 2'd1,
    F_PROBE   = 2'd2
  } front_e;

  // -------------------------------------------------------------------------------------------
  // configuration
  logic [AXI_ADDR_W-1:0] table_base_r;

  always_ff @(posedge i_clk) begin
    table_base_r <= i_cfg.region_base + {i_cfg.table_page[AXI_ADDR_W-13:0], 12'h000};
  end

  function automatic logic [AXI_ADDR_W-1:0] beat_address(input beat_t beat,
                                                         input logic [AXI_ADDR_W-1:0] base);
    return base + {{(AXI_ADDR_W - BEAT_W - 5) {1'b0}}, beat, 5'b00000};
  endfunction

  // slot table
  logic [NSLOT-1:0] slot_valid_r;
  beat_t slot_beat_r[NSLOT];
  logic [NSLOT-1:0] slot_reading_r;
  logic [NSLOT-1:0] slot_queued_r;
  pool_t slot_head_r[NSLOT];
  pool_t slot_tail_r[NSLOT];
  emask_t slot_known_r[NSLOT];
  emask_t slot_dirty_r[NSLOT];
  logic [NSLOT-1:0] slot_dirty_epoch_r;
  logic [NSLOT-1:0] slot_write_epoch_r;
  logic [NSLOT-1:0] slot_writing_r;
  logic [1:0] slot_read_resp_r[NSLOT];
  logic [1:0] slot_write_resp_r[NSLOT];
  logic [NSLOT-1:0] slot_write_error_r;
  logic [NSLOT-1:0] retire_pending_r;
  logic [NSLOT-1:0] slot_fill_r;

  // request pool
  logic [POOL-1:0] pool_free_r;
  pool_t pool_next_r[POOL];

  // decision stage events on the slot table (at most one per cycle)
  logic ev_free;
  slot_t ev_free_slot;
  logic ev_assign;
  slot_t ev_assign_slot;
  beat_t ev_beat;

  // -------------------------------------------------------------------------------------------
  // client arbitration
  logic [NUM_XC-1:0] arb_gnt;
  logic [CLIENT_W-1:0] arb_idx;
  logic in_ready;
  logic in_push;
  item_t in_item;

  mft_rr_arb #(
      .N(NUM_XC)
  ) u_arb (
      .clk      (i_clk),
      .rst_n    (i_rst_n),
      .i_req    (i_xreq_valid),
      .i_advance(in_push),
      .o_gnt    (arb_gnt),
      .o_gnt_idx(arb_idx)
  );

  assign in_push = in_ready && (i_xreq_valid != '0);
  assign o_xreq_ready = in_ready ? arb_gnt : '0;

  always_comb begin
    in_item.op        = i_xreq[arb_idx].op;
    in_item.lba       = i_xreq[arb_idx].lba;
    in_item.new_entry = i_xreq[arb_idx].new_entry;
    in_item.expected  = i_xreq[arb_idx].expected;
    in_item.cookie    = i_xreq[arb_idx].cookie;
    in_item.client    = arb_idx;
  end

  logic  in_valid;
  logic  in_pop;
  item_t in_head;

  mft_fifo #(
      .WIDTH($bits(item_t)),
      .DEPTH(2)
  ) u_in_fifo (
      .clk    (i_clk),
      .rst_n  (i_rst_n),
      .i_valid(in_push),
      .o_ready(in_ready),
      .i_data (in_item),
      .o_valid(in_valid),
      .i_ready(in_pop),
      .o_data (in_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // -------------------------------------------------------------------------------------------
  // front mux: client requests, cache fills and walk probes
  logic   front_valid;
  front_e front_kind;
  item_t  front_item;
  beat_t  front_beat;
  slot_t  front_slot;
  logic   front_take;

  logic   fill_valid;
  slot_t  fill_slot;
  logic   fill_pop;
  logic   probe_valid;
  beat_t  probe_beat;
  logic   probe_last;
  logic   probe_take;

  always_comb begin
    front_valid = 1'b0;
    front_kind  = F_REQUEST;
    front_item  = in_head;
    front_beat  = in_head.lba[LBA_W-1:3];
    front_slot  = fill_slot;
    if (fill_valid) begin
      front_valid = 1'b1;
      front_kind  = F_FILL;
      front_beat  = slot_beat_r[fill_slot];
    end else if (probe_valid) begin
      front_valid = 1'b1;
      front_kind  = F_PROBE;
      front_beat  = probe_beat;
    end else if (in_valid) begin
      front_valid = 1'b1;
    end
  end

  assign in_pop = front_take && !fill_valid && !probe_valid;
  assign fill_pop = front_take && fill_valid;
  assign probe_take = front_take && !fill_valid && probe_valid;

  // -------------------------------------------------------------------------------------------
  // decision stage input register
  logic q_valid_r;
  front_e q_kind_r;
  item_t q_item_r;
  beat_t q_beat_r;
  slot_t q_fill_slot_r;
  logic q_probe_last_r;
  logic [NSLOT-1:0] q_match_r;
  logic [AXI_ADDR_W-1:0] q_addr_r;
  logic q_take;
  logic q_load;

  assign q_load = !q_valid_r || q_take;
  assign front_take = front_valid && q_load;

  logic [NSLOT-1:0] front_match;
  logic [NSLOT-1:0] q_match_kept;

  // The match vectors are kept exact across slot table events, so the decision never sees a
  // slot freed or assigned since its compare.
  always_comb begin
    for (int i = 0; i < NSLOT; i++) begin
      front_match[i]  = slot_valid_r[i] && (slot_beat_r[i] == front_beat);
      q_match_kept[i] = q_match_r[i];
      if (ev_free && (ev_free_slot == slot_t'(i))) begin
        front_match[i]  = 1'b0;
        q_match_kept[i] = 1'b0;
      end
      if (ev_assign && (ev_assign_slot == slot_t'(i))) begin
        front_match[i]  = front_beat == ev_beat;
        q_match_kept[i] = q_beat_r == ev_beat;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_valid_r <= 1'b0;
    end else if (q_load) begin
      q_valid_r <= front_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (q_load) begin
      q_kind_r       <= front_kind;
      q_item_r       <= front_item;
      q_beat_r       <= front_beat;
      q_fill_slot_r  <= front_slot;
      q_probe_last_r <= probe_last;
      q_match_r      <= front_match;
      q_addr_r       <= beat_address(front_beat, table_base_r);
    end else begin
      q_match_r <= q_match_kept;
    end
  end

  // -------------------------------------------------------------------------------------------
  // decision stage
  logic q_slot_hit;
  slot_t q_slot;
  logic [2:0] q_entry;

  always_comb begin
    q_slot = '0;
    for (int i = 0; i < NSLOT; i++) begin
      if (q_match_r[i]) begin
        q_slot = q_slot | slot_t'(unsigned'(i));
      end
    end
  end

  assign q_slot_hit = q_match_r != '0;
  assign q_entry = q_item_r.lba[2:0];

  // free slot and pool candidates, registered one cycle ahead
  slot_t slot_cand_r;
  logic slot_cand_ok_r;
  pool_t pool_cand_r;
  logic pool_cand_ok_r;
  slot_t retire_cand_r;
  logic retire_cand_ok_r;
  logic [LEVEL_W-1:0] reading_count_r;

  // execute stage register
  logic w_valid_r;
  work_e w_kind_r;
  item_t w_item_r;
  slot_t w_slot_r;
  logic w_first_r;
  logic w_last_r;
  logic [1:0] w_read_resp_r;
  logic [1:0] w_write_resp_r;
  logic w_bypass_r;
  line_t w_bypass_data_r;
  logic w_fire;
  logic w_open;

  assign w_open = !w_valid_r || w_fire;

  // replay source
  logic  replay_valid;
  slot_t replay_slot;
  logic  replay_pop;
  logic  replay_started_r;
  pool_t replay_head;
  logic  replay_last;

  assign replay_head = slot_head_r[replay_slot];
  assign replay_last = replay_head == slot_tail_r[replay_slot];

  // read issue
  logic rd_fifo_ready;
  logic rd_push;
  mem_rd_req_t rd_push_data;

  // retire candidate
  slot_t rt_slot;
  logic rt_guard;
  logic rt_ok;
  logic rt_writing;
  logic rt_dirty;
  logic rt_waiting;
  logic rt_install;
  logic rt_logs;
  logic miss_credit;

  assign rt_slot = retire_cand_r;
  assign rt_guard = w_valid_r && (w_slot_r == rt_slot) && (w_kind_r inside {W_APPLY, W_REPLAY,
      W_WRITE, W_FILL, W_PROBE});
  assign rt_ok = retire_cand_ok_r && retire_pending_r[rt_slot] && !rt_guard
      && !(q_valid_r && q_kind_r == F_FILL && q_fill_slot_r == rt_slot);
  assign rt_writing = slot_writing_r[rt_slot];
  assign rt_dirty = slot_dirty_r[rt_slot] != '0;
  assign rt_waiting = slot_queued_r[rt_slot];
  assign rt_install = MAP_CACHE && (slot_known_r[rt_slot] == '1);
  assign rt_logs = slot_write_error_r[rt_slot];
  assign miss_credit = reading_count_r < LEVEL_W'(MISSES);

  // retire actions
  typedef enum logic [2:0] {
    RT_DROP    = 3'd0,
    RT_WRITE   = 3'd1,
    RT_REREAD  = 3'd2,
    RT_INSTALL = 3'd3,
    RT_FREE    = 3'd4
  } retire_e;

  retire_e rt_action;
  logic rt_can;

  always_comb begin
    if (rt_writing) begin
      rt_action = RT_DROP;
    end else if (rt_dirty) begin
      rt_action = RT_WRITE;
    end else if (rt_waiting) begin
      rt_action = RT_REREAD;
    end else if (rt_install) begin
      // one fill per slot waits at a time
      rt_action = slot_fill_r[rt_slot] ? RT_DROP : RT_INSTALL;
    end else begin
      rt_action = RT_FREE;
    end
  end

  logic fill_fifo_ready;

  always_comb begin
    rt_can = rt_ok;
    if ((rt_action == RT_WRITE || rt_logs) && !w_open) begin
      rt_can = 1'b0;
    end
    if (rt_action == RT_REREAD && !(miss_credit && rd_fifo_ready)) begin
      rt_can = 1'b0;
    end
    if (rt_action == RT_INSTALL && !fill_fifo_ready) begin
      rt_can = 1'b0;
    end
  end

  // request actions
  typedef enum logic [2:0] {
    QA_WALK   = 3'd0,
    QA_ATTACH = 3'd1,
    QA_APPLY  = 3'd2,
    QA_MISS   = 3'd3,
    QA_CACHE  = 3'd4,
    QA_FILL   = 3'd5,
    QA_PROBE  = 3'd6,
    QA_STALL  = 3'd7
  } q_action_e;

  q_action_e q_action;
  logic q_can;

  // cache view of the decision stage
  logic cache_hit;
  logic [WAY_W-1:0] cache_way;
  logic cache_hazard;
  logic probe_dirty;
  logic fill_ok;
  logic fill_evicts;
  beat_t fill_victim_beat;
  logic [WAY_W-1:0] fill_way;
  logic [CACHE_WORD_W-1:0] cache_word;
  line_t cache_hit_line;
  line_t cache_victim_line;
  logic walk_busy_r;
  logic probe_active_r;

  // a fill is made only from a slot that nothing else needs
  assign fill_ok = slot_valid_r[q_fill_slot_r] && !slot_reading_r[q_fill_slot_r]
      && !slot_queued_r[q_fill_slot_r] && !slot_writing_r[q_fill_slot_r]
      && (slot_dirty_r[q_fill_slot_r] == '0) && (slot_known_r[q_fill_slot_r] == '1)
      && !retire_pending_r[q_fill_slot_r];

  always_comb begin
    q_action = QA_STALL;
    if (q_kind_r == F_FILL) begin
      q_action = QA_FILL;
    end else if (q_kind_r == F_PROBE) begin
      q_action = QA_PROBE;
    end else if (q_item_r.op == XOP_WALK) begin
      q_action = QA_WALK;
    end else if (q_slot_hit) begin
      if (slot_queued_r[q_slot] || !slot_known_r[q_slot][q_entry]) begin
        q_action = QA_ATTACH;
      end else begin
        q_action = QA_APPLY;
      end
    end else if (cache_hit) begin
      q_action = QA_CACHE;
    end else begin
      q_action = QA_MISS;
    end
  end

  always_comb begin
    q_can = q_valid_r && !cache_hazard;
    case (q_action)
      QA_ATTACH: q_can = q_can && pool_cand_ok_r;
      QA_MISS: q_can = q_can && pool_cand_ok_r && slot_cand_ok_r && miss_credit && rd_fifo_ready;
      QA_WALK: q_can = q_can && !walk_busy_r && (MAP_CACHE || w_open);
      QA_PROBE: q_can = q_can && w_open && (!probe_dirty || slot_cand_ok_r);
      // the execute stage may still change the slot that would be filled
      QA_FILL:
      q_can = q_can && w_open && !(w_valid_r && w_slot_r == q_fill_slot_r
          && (w_kind_r inside {W_APPLY, W_REPLAY, W_WRITE, W_FILL, W_PROBE}));
      default: q_can = q_can && w_open;
    endcase
  end

  // priority: replay, retire, then the front
  logic sel_replay;
  logic sel_retire;
  logic rt_light;
  logic rt_light_fire;
  logic rt_fire;
  logic sel_q;

  assign sel_replay = replay_valid && w_open;
  // Freeing a clean slot, queueing its fill, or dropping a retire of a slot being written
  // touches nothing that the other actions use, so it goes alongside them unless the front item
  // names that slot.
  assign rt_light = (rt_action inside {RT_FREE, RT_DROP, RT_INSTALL}) && !rt_logs;
  assign rt_light_fire = rt_can && rt_light && !(q_valid_r && (q_match_r[rt_slot]
      || q_kind_r == F_FILL));
  assign sel_retire = !sel_replay && rt_can && !rt_light;

  // A miss or an attach uses neither the execute stage nor the beat buffer, so it goes
  // alongside a replay, except an attach to the queue being replayed.
  logic q_beside_replay;

  assign q_beside_replay = (q_action == QA_MISS)
      || (q_action == QA_ATTACH && !(q_slot_hit && q_slot == replay_slot));
  assign sel_q = !sel_retire && q_can && (!sel_replay || q_beside_replay);
  assign rt_fire = sel_retire || rt_light_fire;
  assign q_take = sel_q;

  // slot table events
  logic fill_install;

  assign fill_install = sel_q && (q_action == QA_FILL) && fill_ok;

  always_comb begin
    ev_free        = 1'b0;
    ev_free_slot   = rt_slot;
    ev_assign      = 1'b0;
    ev_assign_slot = slot_cand_r;
    ev_beat        = q_beat_r;
    if (rt_light_fire && rt_action == RT_FREE) begin
      ev_free = 1'b1;
    end
    if (sel_q && q_action == QA_MISS) begin
      ev_assign = 1'b1;
    end
    if (sel_q && q_action == QA_PROBE && probe_dirty) begin
      ev_assign = 1'b1;
    end
    if (fill_install) begin
      // the filled slot takes over a dirty victim, or is released
      ev_free_slot   = q_fill_slot_r;
      ev_assign_slot = q_fill_slot_r;
      ev_free        = 1'b1;
      ev_assign      = fill_evicts;
      ev_beat        = fill_victim_beat;
    end
  end

  // pool accesses
  item_t pool_rd_data;
  logic  pool_take;

  assign pool_take = sel_q && (q_action == QA_ATTACH || q_action == QA_MISS);

  mft_ram_1r1w #(
      .WIDTH($bits(item_t)),
      .DEPTH(POOL)
  ) u_pool (
      .clk      (i_clk),
      .rst_n    (i_rst_n),
      .i_rd_en  (sel_replay),
      .i_rd_addr(replay_head),
      .o_rd_data(pool_rd_data),
      .i_wr_en  (pool_take),
      .i_wr_addr(pool_cand_r),
      .i_wr_data(q_item_r)
  );

  assign replay_pop = sel_replay && replay_last;

  // read requests
  always_comb begin
    rd_push = 1'b0;
    rd_push_data.addr = q_addr_r;
    rd_push_data.tag = MEM_TAG_W'(slot_cand_r);
    if (sel_q && q_action == QA_MISS) begin
      rd_push = 1'b1;
    end
    if (sel_retire && rt_action == RT_REREAD) begin
      rd_push = 1'b1;
      rd_push_data.addr = beat_address(slot_beat_r[rt_slot], table_base_r);
      rd_push_data.tag = MEM_TAG_W'(rt_slot);
    end
  end

  mft_fifo #(
      .WIDTH($bits(mem_rd_req_t)),
      .DEPTH(2)
  ) u_rd_fifo (
      .clk    (i_clk),
      .rst_n  (i_rst_n),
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
      .DEPTH(NSLOT)
  ) u_fill_fifo (
      .clk    (i_clk),
      .rst_n  (i_rst_n),
      .i_valid(rt_fire && rt_action == RT_INSTALL),
      .o_ready(fill_fifo_ready),
      .i_data (rt_slot),
      .o_valid(fill_valid),
      .i_ready(fill_pop),
      .o_data (fill_slot),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // -------------------------------------------------------------------------------------------
  // beat buffer
  logic  data_rd_en;
  slot_t data_rd_addr;
  line_t data_rd_data;
  logic  data_wr_en;
  slot_t data_wr_addr;
  line_t data_wr_data;
  logic  ret_write;
  logic  w_data_write;
  line_t w_data_new;

  always_comb begin
    data_rd_en   = 1'b0;
    data_rd_addr = replay_slot;
    if (sel_replay) begin
      data_rd_en = 1'b1;
    end else if (sel_retire && rt_action == RT_WRITE) begin
      data_rd_en   = 1'b1;
      data_rd_addr = rt_slot;
    end else if (sel_q && q_action == QA_APPLY) begin
      data_rd_en   = 1'b1;
      data_rd_addr = q_slot;
    end else if (sel_q && q_action == QA_FILL) begin
      data_rd_en   = 1'b1;
      data_rd_addr = q_fill_slot_r;
    end
  end

  // returned beats own the write port, and the execute stage waits a cycle if it needs it
  assign ret_write = i_mem_rd_rsp_valid && (i_mem_rd_rsp.resp == AXI_RESP_OKAY);

  always_comb begin
    data_wr_en   = ret_write || (w_data_write && w_fire);
    data_wr_addr = ret_write ? slot_t'(i_mem_rd_rsp.tag) : w_slot_r;
    data_wr_data = ret_write ? i_mem_rd_rsp.data : w_data_new;
  end

  mft_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(NSLOT)
  ) u_beats (
      .clk      (i_clk),
      .rst_n    (i_rst_n),
      .i_rd_en  (data_rd_en),
      .i_rd_addr(data_rd_addr),
      .o_rd_data(data_rd_data),
      .i_wr_en  (data_wr_en),
      .i_wr_addr(data_wr_addr),
      .i_wr_data(data_wr_data)
  );

  // slots whose beat has returned, in return order
  logic replay_fifo_ready;

  mft_fifo #(
      .WIDTH(SLOT_IDX_W),
      .DEPTH(MISSES)
  ) u_replay_fifo (
      .clk    (i_clk),
      .rst_n  (i_rst_n),
      .i_valid(i_mem_rd_rsp_valid),
      .o_ready(replay_fifo_ready),
      .i_data (slot_t'(i_mem_rd_rsp.tag)),
      .o_valid(replay_valid),
      .i_ready(replay_pop),
      .o_data (replay_slot),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // -------------------------------------------------------------------------------------------
  // execute stage register
  work_e w_kind_nxt;
  slot_t w_slot_nxt;
  logic w_load;
  logic w_evict_nxt;
  logic [WAY_W-1:0] w_way_nxt;
  line_t w_line_nxt;

  always_comb begin
    w_load = 1'b0;
    w_kind_nxt = W_APPLY;
    w_slot_nxt = q_slot;
    w_evict_nxt = 1'b0;
    w_way_nxt = cache_way;
    w_line_nxt = cache_hit_line;
    if (sel_replay) begin
      w_load = 1'b1;
      w_kind_nxt = W_REPLAY;
      w_slot_nxt = replay_slot;
    end else if (sel_retire) begin
      w_slot_nxt = rt_slot;
      if (rt_action == RT_WRITE) begin
        w_load = 1'b1;
        w_kind_nxt = W_WRITE;
      end else if (rt_logs) begin
        w_load = 1'b1;
        w_kind_nxt = W_LOG;
      end
    end else if (sel_q) begin
      case (q_action)
        QA_APPLY: begin
          w_load = 1'b1;
          w_kind_nxt = W_APPLY;
        end
        QA_WALK: begin
          w_load = !MAP_CACHE;
          w_kind_nxt = W_WALK;
        end
        QA_CACHE: begin
          w_load = 1'b1;
          w_kind_nxt = W_CACHE;
        end
        QA_FILL: begin
          w_load = fill_install;
          w_kind_nxt = W_FILL;
          w_slot_nxt = q_fill_slot_r;
          w_evict_nxt = fill_evicts;
          w_way_nxt = fill_way;
          w_line_nxt = cache_victim_line;
        end
        QA_PROBE: begin
          w_load = 1'b1;
          w_kind_nxt = W_PROBE;
          w_slot_nxt = slot_cand_r;
          w_evict_nxt = probe_dirty;
        end
        default: w_load = 1'b0;
      endcase
    end
  end

  logic w_evict_r;
  logic w_write_log_r;
  beat_t w_slot_beat_r;
  beat_t w_slot_beat_nxt;
  logic [WAY_W-1:0] w_way_r;
  line_t w_line_r;
  logic [CACHE_WORD_W-1:0] w_word_r;
  beat_t w_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
    end else if (w_open) begin
      w_valid_r <= w_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_open && w_load) begin
      w_kind_r        <= w_kind_nxt;
      w_item_r        <= q_item_r;
      w_slot_r        <= w_slot_nxt;
      w_first_r       <= !replay_started_r;
      w_last_r        <= q_probe_last_r;
      w_read_resp_r   <= slot_read_resp_r[w_slot_nxt];
      w_write_resp_r  <= slot_write_resp_r[w_slot_nxt];
      // a beat written by the execute stage in the cycle of the read is taken from there
      w_bypass_r      <= data_rd_en && w_fire && w_data_write && (w_slot_r == w_slot_nxt);
      w_bypass_data_r <= w_data_new;
      w_evict_r       <= w_evict_nxt;
      w_way_r         <= w_way_nxt;
      w_line_r        <= w_line_nxt;
      w_word_r        <= cache_word;
      w_beat_r        <= q_beat_r;
      w_slot_beat_r   <= w_slot_beat_nxt;
      w_write_log_r   <= sel_retire && rt_logs;
    end
  end

  // the slot's beat as it stands after this cycle's table event
  assign w_slot_beat_nxt = (ev_assign && ev_assign_slot == w_slot_nxt) ? ev_beat :
      slot_beat_r[w_slot_nxt];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_started_r <= 1'b0;
    end else if (sel_replay) begin
      replay_started_r <= !replay_last;
    end
  end

  // -------------------------------------------------------------------------------------------
  // execute stage
  item_t x_item;
  line_t x_slot_beat;
  line_t x_beat;
  emask_t x_known;
  logic x_applies;
  line_t x_beat_new;
  logic x_change;
  entry_t x_old;
  entry_t x_written;
  logic x_success;
  logic x_poison_now;
  logic x_fail;
  logic x_rsp_at_take;
  logic [2:0] x_entry;
  logic x_read_poison;
  logic x_read_fail;
  logic x_cache;

  assign x_cache = w_kind_r == W_CACHE;
  assign x_item = (w_kind_r == W_REPLAY) ? pool_rd_data : w_item_r;
  assign x_slot_beat = w_bypass_r ? w_bypass_data_r : data_rd_data;
  assign x_beat = x_cache ? w_line_r : x_slot_beat;
  assign x_known = x_cache ? '1 : slot_known_r[w_slot_r];
  assign x_entry = x_item.lba[2:0];
  assign x_applies = w_valid_r && (w_kind_r inside {W_APPLY, W_REPLAY, W_CACHE});
  assign x_read_poison = (w_kind_r == W_REPLAY) && (w_read_resp_r == AXI_RESP_SLVERR);
  assign x_read_fail = (w_kind_r == W_REPLAY) && (w_read_resp_r != AXI_RESP_OKAY);

  mft_xlate_apply u_apply (
      .i_beat       (x_beat),
      .i_known      (x_known),
      .i_op         (x_item.op),
      .i_entry      (x_entry),
      .i_new_entry  (x_item.new_entry),
      .i_expected   (x_item.expected),
      .i_read_poison(x_read_poison),
      .i_read_fail  (x_read_fail),
      .o_beat       (x_beat_new),
      .o_change     (x_change),
      .o_old_entry  (x_old),
      .o_written    (x_written),
      .o_success    (x_success),
      .o_poison_now (x_poison_now),
      .o_fail       (x_fail),
      .o_rsp_at_take(x_rsp_at_take)
  );

  // execute stage needs
  logic x_record;
  logic x_rsp_now;
  logic x_log;
  logic x_write;
  logic x_cache_write;
  emask_t x_dirty_after;
  logic x_writing;
  logic x_walk_end;
  logic x_dirties;
  logic x_evict_write;

  logic res_fifo_ready;
  logic res_head_valid;
  result_entry_t res_head;
  logic log_fifo_ready;
  logic wr_fifo_ready;
  logic walk_pending_r;
  logic epoch_r;
  logic walk_epoch_r;

  assign x_writing = slot_writing_r[w_slot_r];
  assign x_dirty_after = slot_dirty_r[w_slot_r] | (x_change ? emask_t'(1) << x_entry : '0);
  assign x_evict_write = (w_kind_r == W_FILL || w_kind_r == W_PROBE) && w_evict_r;
  assign x_walk_end = (w_kind_r == W_WALK) || (w_kind_r == W_PROBE && w_last_r);

  always_comb begin
    x_record = 1'b0;
    x_rsp_now = 1'b0;
    x_log = 1'b0;
    x_write = 1'b0;
    w_data_write = 1'b0;
    x_cache_write = 1'b0;
    x_dirties = 1'b0;
    if (w_valid_r) begin
      case (w_kind_r)
        W_APPLY, W_REPLAY: begin
          x_record = x_change;
          x_rsp_now = !x_rsp_at_take;
          x_log = x_poison_now || (x_fail && w_first_r);
          w_data_write = x_change;
          x_dirties = x_change;
          x_write = (w_kind_r == W_APPLY) && x_change && !x_writing;
        end
        W_CACHE: begin
          x_record = x_change;
          x_rsp_now = !x_rsp_at_take;
          x_cache_write = 1'b1;
        end
        W_WRITE: begin
          x_write = 1'b1;
          x_log   = w_write_log_r;
        end
        W_LOG:   x_log = 1'b1;
        W_FILL: begin
          x_cache_write = 1'b1;
          w_data_write = w_evict_r;
          x_write = w_evict_r;
        end
        W_PROBE: begin
          x_cache_write = w_evict_r;
          w_data_write = w_evict_r;
          x_write = w_evict_r;
        end
        default: ;
      endcase
    end
  end

  // take-time responses go to the client at the head of the result queue, so a response due
  // now to that client waits
  logic x_collide;

  assign x_collide = res_head_valid && res_head.rsp_at_take
      && (res_head.rec.client == x_item.client);

  always_comb begin
    w_fire = w_valid_r;
    if (x_record && !res_fifo_ready) begin
      w_fire = 1'b0;
    end
    if (x_rsp_now && x_collide) begin
      w_fire = 1'b0;
    end
    if (x_log && !log_fifo_ready) begin
      w_fire = 1'b0;
    end
    if (x_write && !wr_fifo_ready) begin
      w_fire = 1'b0;
    end
    if (w_data_write && ret_write) begin
      w_fire = 1'b0;
    end
    if (x_walk_end && walk_pending_r) begin
      w_fire = 1'b0;
    end
  end

  assign w_data_new = (w_kind_r == W_FILL || w_kind_r == W_PROBE) ? w_line_r : x_beat_new;

  // cache set word after the execute stage
  logic [CACHE_WORD_W-1:0] x_word;
  line_t x_cache_line;
  logic x_cache_line_en;

  always_comb begin
    x_word = w_word_r;
    x_cache_line = x_beat_new;
    x_cache_line_en = 1'b0;
    case (w_kind_r)
      W_CACHE: begin
        x_cache_line_en = x_change;
        if (x_change) begin
          x_word[3+int'(w_way_r)*CACHE_WAY_BITS+int'(x_entry)] = 1'b1;
        end
        x_word[2:0] = plru_touch(w_word_r[2:0], w_way_r);
      end
      W_FILL: begin
        x_cache_line = x_slot_beat;
        x_cache_line_en = 1'b1;
        x_word[3+int'(w_way_r)*CACHE_WAY_BITS+:CACHE_WAY_BITS] = {
          1'b1, w_beat_r[BEAT_W-1:SET_W], 8'h00
        };
        x_word[2:0] = plru_touch(w_word_r[2:0], w_way_r);
      end
      W_PROBE: begin
        x_word[3+int'(w_way_r)*CACHE_WAY_BITS+:CACHE_WAY_BITS] = '0;
      end
      default: ;
    endcase
  end

  if (MAP_CACHE) begin : g_cache
    logic cache_victim_dirty;

    mft_xlate_cache #(
        .SETS  (CACHE_SETS),
        .BEAT_W(BEAT_W)
    ) u_cache (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_load        (q_load),
        .i_load_set    (front_beat[SET_W-1:0]),
        .i_beat        (q_beat_r),
        .o_hit         (cache_hit),
        .o_hit_way     (cache_way),
        .o_victim_way  (fill_way),
        .o_victim_dirty(cache_victim_dirty),
        .o_victim_beat (fill_victim_beat),
        .o_word        (cache_word),
        .o_hit_line    (cache_hit_line),
        .o_victim_line (cache_victim_line),
        .i_wr_en       (w_fire && x_cache_write),
        .i_wr_set      (w_beat_r[SET_W-1:0]),
        .i_wr_word     (x_word),
        .i_wr_line_en  (x_cache_line_en),
        .i_wr_way      (w_way_r),
        .i_wr_line     (x_cache_line)
    );

    // A request reads the set state before the execute stage writes it, so it waits while the
    // execute stage holds a change to the same set.
    always_comb begin
      cache_hazard = w_valid_r && (w_kind_r inside {W_CACHE, W_FILL, W_PROBE})
          && (w_beat_r[SET_W-1:0] == q_beat_r[SET_W-1:0]) && (q_kind_r != F_REQUEST
          || q_item_r.op != XOP_WALK);
    end

    assign fill_evicts = cache_victim_dirty;
    assign probe_dirty = cache_hit && (cache_word[3+int'(cache_way)*CACHE_WAY_BITS+:8] != '0);
  end else begin : g_no_cache
    assign cache_hit = 1'b0;
    assign cache_way = '0;
    assign fill_way = '0;
    assign fill_victim_beat = '0;
    assign cache_word = '0;
    assign cache_hit_line = '0;
    assign cache_victim_line = '0;
    assign cache_hazard = 1'b0;
    assign fill_evicts = 1'b0;
    assign probe_dirty = 1'b0;

    logic unused_cache;
    assign unused_cache = ^{x_word, x_cache_line, x_cache_line_en, x_cache_write, w_beat_r};
  end

  // result queue
  result_entry_t res_push_data;
  logic res_push;

  always_comb begin
    res_push_data.rsp_at_take   = x_rsp_at_take;
    res_push_data.rec.lba       = x_item.lba;
    res_push_data.rec.old_entry = x_old;
    res_push_data.rec.new_entry = x_written;
    res_push_data.rec.client    = x_item.client;
    res_push_data.rec.poisoned  = x_poison_now;
    res_push_data.rec.cookie    = x_item.cookie;
  end

  assign res_push = w_fire && x_record;

  mft_fifo #(
      .WIDTH($bits(result_entry_t)),
      .DEPTH(4)
  ) u_result_fifo (
      .clk    (i_clk),
      .rst_n  (i_rst_n),
      .i_valid(res_push),
      .o_ready(res_fifo_ready),
      .i_data (res_push_data),
      .o_valid(res_head_valid),
      .i_ready(i_result_ready),
      .o_data (res_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign o_result_valid = res_head_valid;
  assign o_result = res_head.rec;

  // log entries
  log_entry_t log_push_data;
  logic [AXI_ADDR_W-1:0] w_slot_addr;

  assign w_slot_addr = beat_address(w_slot_beat_r, table_base_r);

  always_comb begin
    log_push_data.code   = LOG_POISON;
    log_push_data.source = SRC_XLATE;
    log_push_data.info   = {17'd0, x_item.client};
    log_push_data.lba    = x_item.lba;
    log_push_data.ppa    = '0;
    if (!(x_applies && x_poison_now)) begin
      log_push_data.code = LOG_AXI_ERROR;
      log_push_data.lba = '0;
      log_push_data.ppa = w_slot_addr[31:0];
      // bit 2 marks a write, bits 1:0 hold the response
      log_push_data.info = (w_kind_r == W_WRITE || w_kind_r == W_LOG) ?
          {17'd0, 1'b1, w_write_resp_r} : {17'd0, 1'b0, w_read_resp_r};
    end
  end

  mft_fifo #(
      .WIDTH($bits(log_entry_t)),
      .DEPTH(2)
  ) u_log_fifo (
      .clk    (i_clk),
      .rst_n  (i_rst_n),
      .i_valid(w_fire && x_log),
      .o_ready(log_fifo_ready),
      .i_data (log_push_data),
      .o_valid(o_log_valid),
      .i_ready(i_log_ready),
      .o_data (o_log),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // write requests
  mem_wr_req_t wr_push_data;

  always_comb begin
    wr_push_data.addr = w_slot_addr;
    wr_push_data.data = x_beat_new;
    wr_push_data.strb = strobes(x_dirty_after);
    wr_push_data.tag  = MEM_TAG_W'(w_slot_r);
    if (w_kind_r == W_WRITE) begin
      wr_push_data.data = x_slot_beat;
      wr_push_data.strb = strobes(slot_dirty_r[w_slot_r]);
    end
    if (w_kind_r == W_FILL || w_kind_r == W_PROBE) begin
      // the evicted line now belongs to the slot, whose beat was set by the decision stage
      wr_push_data.data = w_line_r;
      wr_push_data.strb = strobes(w_word_r[3+int'(w_way_r)*CACHE_WAY_BITS+:8]);
    end
  end

  mft_fifo #(
      .WIDTH($bits(mem_wr_req_t)),
      .DEPTH(2)
  ) u_wr_fifo (
      .clk    (i_clk),
      .rst_n  (i_rst_n),
      .i_valid(w_fire && x_write),
      .o_ready(wr_fifo_ready),
      .i_data (wr_push_data),
      .o_valid(o_mem_wr_req_valid),
      .i_ready(i_mem_wr_req_ready),
      .o_data (o_mem_wr_req),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // -------------------------------------------------------------------------------------------
  // responses
  logic take_rsp;
  xlate_rsp_t take_payload;
  xlate_rsp_t now_payload;
  xlate_rsp_t walk_payload;
  logic now_rsp;
  logic walk_rsp;
  logic [CLIENT_W-1:0] walk_client_r;
  logic [XL_COOKIE_W-1:0] walk_cookie_r;
  logic [1:0][LEVEL_W-1:0] owed_r;

  assign take_rsp = res_head_valid && i_result_ready && res_head.rsp_at_take;
  assign now_rsp  = w_fire && x_rsp_now;

  always_comb begin
    take_payload.old_entry = res_head.rec.old_entry;
    take_payload.success   = 1'b1;
    take_payload.poisoned  = res_head.rec.old_entry == ENTRY_POISON;
    take_payload.cookie    = res_head.rec.cookie;
    now_payload.old_entry  = x_old;
    now_payload.success    = x_success;
    now_payload.poisoned   = x_old == ENTRY_POISON;
    now_payload.cookie     = x_item.cookie;
    walk_payload.old_entry = '0;
    walk_payload.success   = 1'b1;
    walk_payload.poisoned  = 1'b0;
    walk_payload.cookie    = walk_cookie_r;
  end

  // the walk answers once every write owed from before its end has its response
  assign walk_rsp = walk_pending_r && (owed_r[walk_epoch_r] == '0)
      && !(now_rsp && x_item.client == walk_client_r)
      && !(res_head_valid && res_head.rsp_at_take && res_head.rec.client == walk_client_r);

  always_comb begin
    for (int c = 0; c < NUM_XC; c++) begin
      o_xrsp_valid[c] = 1'b0;
      o_xrsp[c] = now_payload;
      if (take_rsp && res_head.rec.client == CLIENT_W'(c)) begin
        o_xrsp_valid[c] = 1'b1;
        o_xrsp[c] = take_payload;
      end
      if (now_rsp && x_item.client == CLIENT_W'(c)) begin
        o_xrsp_valid[c] = 1'b1;
      end
      if (walk_rsp && walk_client_r == CLIENT_W'(c)) begin
        o_xrsp_valid[c] = 1'b1;
        o_xrsp[c] = walk_payload;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // walk
  logic [BEAT_W-1:0] probe_beat_r;
  logic [$clog2(SEGMENT_BEATS+1)-1:0] probe_left_r;

  assign probe_valid = probe_active_r;
  assign probe_beat  = probe_beat_r;
  assign probe_last  = probe_left_r == 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_busy_r <= 1'b0;
      walk_pending_r <= 1'b0;
      probe_active_r <= 1'b0;
      epoch_r <= 1'b0;
    end else begin
      if (sel_q && q_action == QA_WALK) begin
        walk_busy_r <= 1'b1;
        probe_active_r <= MAP_CACHE;
      end
      if (probe_take && probe_last) begin
        probe_active_r <= 1'b0;
      end
      if (w_fire && x_walk_end) begin
        walk_pending_r <= 1'b1;
        epoch_r <= !epoch_r;
      end
      if (walk_rsp) begin
        walk_pending_r <= 1'b0;
        walk_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sel_q && q_action == QA_WALK) begin
      walk_client_r <= q_item_r.client;
      walk_cookie_r <= q_item_r.cookie;
      probe_beat_r  <= BEAT_W'(q_item_r.lba) << $clog2(SEGMENT_BEATS);
      probe_left_r  <= ($clog2(SEGMENT_BEATS + 1))'(SEGMENT_BEATS);
    end else if (probe_take) begin
      probe_beat_r <= probe_beat_r + 1'b1;
      probe_left_r <= probe_left_r - 1'b1;
    end
    if (w_fire && x_walk_end) begin
      walk_epoch_r <= epoch_r;
    end
  end

  // writes owed per epoch: a change counts from the moment it is applied until the write that
  // carries it has its response
  logic owe_inc;
  logic owe_inc_epoch;
  logic owe_dec;
  logic owe_dec_epoch;

  assign owe_inc = w_fire && ((x_dirties && slot_dirty_r[w_slot_r] == '0) || x_evict_write);
  assign owe_inc_epoch = epoch_r;
  assign owe_dec = i_mem_wr_rsp_valid;
  assign owe_dec_epoch = slot_write_epoch_r[slot_t'(i_mem_wr_rsp.tag)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        owed_r[e] <= owed_r[e] + LEVEL_W'(owe_inc && owe_inc_epoch == e[0])
            - LEVEL_W'(owe_dec && owe_dec_epoch == e[0]);
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // slot table
  slot_t rsp_slot;
  slot_t wrsp_slot;
  logic  x_write_issue;

  assign rsp_slot = slot_t'(i_mem_rd_rsp.tag);
  assign wrsp_slot = slot_t'(i_mem_wr_rsp.tag);
  assign x_write_issue = w_fire && x_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      slot_reading_r <= '0;
      slot_queued_r <= '0;
      slot_writing_r <= '0;
      slot_write_error_r <= '0;
      retire_pending_r <= '0;
      slot_fill_r <= '0;
      for (int i = 0; i < NSLOT; i++) begin
        slot_dirty_r[i] <= '0;
        slot_known_r[i] <= '0;
      end
    end else begin
      // decision stage
      if (ev_free) begin
        slot_valid_r[ev_free_slot] <= 1'b0;
      end
      if (ev_assign) begin
        slot_valid_r[ev_assign_slot] <= 1'b1;
        slot_beat_r[ev_assign_slot]  <= ev_beat;
        slot_known_r[ev_assign_slot] <= '1;
        slot_dirty_r[ev_assign_slot] <= '0;
      end
      if (sel_q && q_action == QA_MISS) begin
        slot_reading_r[slot_cand_r] <= 1'b1;
        slot_queued_r[slot_cand_r] <= 1'b1;
        slot_head_r[slot_cand_r] <= pool_cand_r;
        slot_tail_r[slot_cand_r] <= pool_cand_r;
        slot_known_r[slot_cand_r] <= '0;
      end
      if (sel_q && q_action == QA_ATTACH) begin
        slot_queued_r[q_slot] <= 1'b1;
        slot_tail_r[q_slot]   <= pool_cand_r;
        if (!slot_queued_r[q_slot]) begin
          slot_head_r[q_slot] <= pool_cand_r;
        end
      end
      if (sel_replay) begin
        slot_head_r[replay_slot] <= pool_next_r[replay_head];
        if (replay_last) begin
          slot_queued_r[replay_slot] <= 1'b0;
          retire_pending_r[replay_slot] <= 1'b1;
        end
      end
      if (rt_fire && rt_action == RT_INSTALL) begin
        slot_fill_r[rt_slot] <= 1'b1;
      end
      if (sel_q && q_action == QA_FILL) begin
        slot_fill_r[q_fill_slot_r] <= 1'b0;
      end
      if (rt_fire) begin
        retire_pending_r[rt_slot]   <= 1'b0;
        slot_write_error_r[rt_slot] <= 1'b0;
        if (rt_action == RT_REREAD) begin
          slot_reading_r[rt_slot] <= 1'b1;
        end
      end

      // execute stage
      if (w_fire && w_data_write && (w_kind_r == W_APPLY || w_kind_r == W_REPLAY)) begin
        slot_known_r[w_slot_r][x_entry] <= 1'b1;
        if (slot_dirty_r[w_slot_r] == '0) begin
          slot_dirty_epoch_r[w_slot_r] <= epoch_r;
        end
        slot_dirty_r[w_slot_r] <= x_write_issue ? '0 : x_dirty_after;
      end
      if (x_write_issue) begin
        slot_writing_r[w_slot_r] <= 1'b1;
        slot_write_epoch_r[w_slot_r] <= (w_kind_r == W_FILL || w_kind_r == W_PROBE
            || slot_dirty_r[w_slot_r] == '0) ? epoch_r : slot_dirty_epoch_r[w_slot_r];
        if (w_kind_r == W_WRITE) begin
          slot_dirty_r[w_slot_r] <= '0;
        end
      end

      // memory responses
      if (i_mem_rd_rsp_valid) begin
        slot_reading_r[rsp_slot] <= 1'b0;
        slot_known_r[rsp_slot] <= (i_mem_rd_rsp.resp == AXI_RESP_OKAY) ? '1 : '0;
        slot_read_resp_r[rsp_slot] <= i_mem_rd_rsp.resp;
      end
      if (i_mem_wr_rsp_valid) begin
        slot_writing_r[wrsp_slot] <= 1'b0;
        retire_pending_r[wrsp_slot] <= 1'b1;
        slot_write_resp_r[wrsp_slot] <= i_mem_wr_rsp.resp;
        if (i_mem_wr_rsp.resp != AXI_RESP_OKAY) begin
          slot_write_error_r[wrsp_slot] <= 1'b1;
        end
      end
    end
  end

  // pool links
  logic [POOL-1:0] pool_free_nxt;

  always_comb begin
    pool_free_nxt = pool_free_r;
    if (pool_take) begin
      pool_free_nxt[pool_cand_r] = 1'b0;
    end
    if (sel_replay) begin
      pool_free_nxt[replay_head] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sel_q && q_action == QA_ATTACH && slot_queued_r[q_slot]) begin
      pool_next_r[slot_tail_r[q_slot]] <= pool_cand_r;
    end
  end

  // candidates for the next cycle
  logic [NSLOT-1:0] slot_valid_nxt;
  logic [NSLOT-1:0] retire_nxt;
  slot_t slot_first;
  pool_t pool_first;
  slot_t retire_first;

  always_comb begin
    slot_valid_nxt = slot_valid_r;
    if (ev_free) begin
      slot_valid_nxt[ev_free_slot] = 1'b0;
    end
    if (ev_assign) begin
      slot_valid_nxt[ev_assign_slot] = 1'b1;
    end
    retire_nxt = retire_pending_r;
    if (rt_fire) begin
      retire_nxt[rt_slot] = 1'b0;
    end
    if (sel_replay && replay_last) begin
      retire_nxt[replay_slot] = 1'b1;
    end
    if (i_mem_wr_rsp_valid) begin
      retire_nxt[wrsp_slot] = 1'b1;
    end
  end

  always_comb begin
    slot_first   = '0;
    retire_first = '0;
    for (int i = NSLOT - 1; i >= 0; i--) begin
      if (!slot_valid_nxt[i]) begin
        slot_first = slot_t'(unsigned'(i));
      end
      if (retire_nxt[i]) begin
        retire_first = slot_t'(unsigned'(i));
      end
    end
    pool_first = '0;
    for (int i = POOL - 1; i >= 0; i--) begin
      if (pool_free_nxt[i]) begin
        pool_first = pool_t'(unsigned'(i));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pool_free_r <= '1;
      slot_cand_ok_r <= 1'b0;
      pool_cand_ok_r <= 1'b0;
      retire_cand_ok_r <= 1'b0;
      slot_cand_r <= '0;
      pool_cand_r <= '0;
      retire_cand_r <= '0;
      reading_count_r <= '0;
    end else begin
      pool_free_r <= pool_free_nxt;
      slot_cand_ok_r <= slot_valid_nxt != '1;
      pool_cand_ok_r <= pool_free_nxt != '0;
      retire_cand_ok_r <= retire_nxt != '0;
      slot_cand_r <= slot_first;
      pool_cand_r <= pool_first;
      retire_cand_r <= retire_first;
      reading_count_r <= reading_count_r
          + LEVEL_W'((sel_q && q_action == QA_MISS) || (sel_retire && rt_action == RT_REREAD))
          - LEVEL_W'(replay_pop);
    end
  end

  // only the table location and the region base are used
  logic unused_cfg;
  assign unused_cfg = ^i_cfg;

  assign o_idle = !q_valid_r && !in_valid && !w_valid_r && (slot_valid_r == '0)
      && !res_head_valid && !walk_busy_r;

  // -------------------------------------------------------------------------------------------
  // checks
  initial begin
    assert (NSLOT <= 2 ** MEM_TAG_W)
    else $error("mft_xlate: slot index does not fit the memory tag");
    assert (!MAP_CACHE || CACHE_SETS <= 2 ** (BEAT_W - 1))
    else $error("mft_xlate: cache larger than the table");
  end

  // a CAS changes its entry only when the entry held the expected value
  a_cas_writes_on_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_fire && x_applies && x_item.op == XOP_CAS && x_change && !x_poison_now
      |-> x_beat[ENTRY_W*x_entry+:ENTRY_W] == x_item.expected);
  // a request is applied only to a beat whose entry is known, or to a failed read
  a_apply_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_valid_r && w_kind_r == W_APPLY |-> x_known[x_entry]);
  a_apply_empty_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sel_q && q_action == QA_APPLY |-> !slot_queued_r[q_slot] && !slot_reading_r[q_slot]);
  a_one_slot_per_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(q_match_r));
  a_match_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      q_valid_r && q_slot_hit |-> slot_valid_r[q_slot] && slot_beat_r[q_slot] == q_beat_r);
  a_no_read_while_writing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_push && sel_retire |-> !slot_writing_r[rt_slot]);
  a_one_write_per_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x_write_issue |-> !slot_writing_r[w_slot_r]);
  a_read_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_rd_rsp_valid |-> 32'(rsp_slot) < NSLOT && slot_reading_r[rsp_slot] && replay_fifo_ready);
  a_write_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_wr_rsp_valid |-> 32'(wrsp_slot) < NSLOT && slot_writing_r[wrsp_slot]);
  // a miss entry is held from its read until its last attached request is replayed
  a_miss_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reading_count_r <= LEVEL_W'(MISSES));
  a_replay_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      replay_valid |-> slot_queued_r[replay_slot] && !slot_reading_r[replay_slot]);
  a_pool_free_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pool_take |-> pool_free_r[pool_cand_r]);
  a_slot_free_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sel_q && q_action == QA_MISS |-> !slot_valid_r[slot_cand_r]);
  a_fill_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      q_valid_r && q_kind_r == F_FILL |-> slot_fill_r[q_fill_slot_r]);
  a_free_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_free |-> !retire_pending_r[ev_free_slot] || (rt_fire && rt_slot == ev_free_slot));
  a_retire_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rt_fire |-> slot_valid_r[rt_slot] && !slot_reading_r[rt_slot]);
  a_free_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_free && !(ev_assign && ev_assign_slot == ev_free_slot) |-> !slot_writing_r[ev_free_slot]
      && slot_dirty_r[ev_free_slot] == '0 && !slot_queued_r[ev_free_slot]);
  a_write_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_valid_r && w_kind_r == W_WRITE |-> slot_dirty_r[w_slot_r] != '0 && !x_writing);
  a_one_response_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        take_rsp && now_rsp && res_head.rec.client == x_item.client,
        walk_rsp && now_rsp && x_item.client == walk_client_r
      }
  ));
  a_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      owed_r[0] <= LEVEL_W'(NSLOT) && owed_r[1] <= LEVEL_W'(NSLOT));
  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && !i_result_ready |=> o_result_valid && $stable(
      o_result
  ));
  a_log_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_log_valid && !i_log_ready |=> o_log_valid && $stable(
      o_log
  ));
  a_rd_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_rd_req_valid && !i_mem_rd_req_ready |=> o_mem_rd_req_valid && $stable(
      o_mem_rd_req
  ));
  a_wr_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_wr_req_valid && !i_mem_wr_req_ready |=> o_mem_wr_req_valid && $stable(
      o_mem_wr_req
  ));
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_xreq_ready));

endmodule
