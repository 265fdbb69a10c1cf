module mft_xlate
  import mft_pkg::*;
  import mft_xlate_pkg::*;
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

  localparam int unsigned SLOTS = MISSES + HOLD_BEATS;
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);
  localparam int unsigned POOL_W = $clog2(POOL);
  localparam int unsigned LEVEL_W = SLOT_IDX_W + 1;
  localparam int unsigned SET_W = $clog2(CACHE_SETS);
  localparam int unsigned CACHE_WAY_BITS = 1 + BEAT_W - SET_W + ENTRIES;
  localparam int unsigned CACHE_WORD_W = WAYS * CACHE_WAY_BITS + 3;

  typedef logic [SLOT_IDX_W-1:0] slot_t;
  typedef logic [POOL_W-1:0] pool_t;

  // configuration
  logic [AXI_ADDR_W-1:0] table_base_r;

  always_ff @(posedge i_clk) begin
    table_base_r <= i_cfg.region_base + {i_cfg.table_page[AXI_ADDR_W-13:0], 12'h000};
  end

  // only the table location and the region base are used
  logic unused_cfg;
  assign unused_cfg = ^i_cfg;

  // slot table
  logic [SLOTS-1:0] slot_valid;
  beat_t [SLOTS-1:0] slot_beat;
  logic [SLOTS-1:0] slot_reading;
  logic [SLOTS-1:0] slot_queued;
  emask_t [SLOTS-1:0] slot_known;
  emask_t [SLOTS-1:0] slot_dirty;
  logic [SLOTS-1:0] slot_writing;
  logic [SLOTS-1:0] slot_write_error;
  logic [SLOTS-1:0] retire_pending;
  logic [SLOTS-1:0] slot_fill;
  logic [SLOTS-1:0][1:0] slot_read_resp;
  logic [SLOTS-1:0][1:0] slot_write_resp;
  logic owe_dec;
  logic owe_dec_epoch;
  slot_t slot_cand;
  logic slot_cand_ok;
  pool_t pool_cand;
  logic pool_cand_ok;
  slot_t retire_cand;
  logic retire_cand_ok;
  logic [LEVEL_W-1:0] reading_count;

  // front and decision stage
  logic in_valid;
  logic accept;
  item_t accept_item;
  logic fill_valid;
  slot_t fill_slot;
  logic fill_pop;
  logic probe_valid;
  beat_t probe_beat;
  logic probe_last;
  logic probe_take;
  beat_t front_beat;
  logic q_load;
  logic q_take;
  logic q_displace;
  logic q_valid;
  front_e q_kind;
  item_t q_item;
  beat_t q_beat;
  slot_t q_fill_slot;
  logic q_probe_last;
  logic [SLOTS-1:0] q_match;
  logic [AXI_ADDR_W-1:0] q_addr;
  logic sel_replay;
  logic sel_retire;
  logic sel_q;
  q_action_e q_action;
  slot_t q_slot;
  retire_e rt_action;
  logic rt_fire;
  slot_t rt_slot;
  logic rt_logs;
  logic fill_install;
  logic ev_free;
  slot_t ev_free_slot;
  logic ev_assign;
  slot_t ev_assign_slot;
  beat_t ev_beat;
  logic pool_take;
  item_t pool_rd_data;
  logic replay_pop;
  logic data_rd_en;
  slot_t data_rd_addr;

  // replay source and beat buffer
  logic replay_valid;
  slot_t replay_slot;
  pool_t replay_head;
  logic replay_last;
  logic replay_started;
  line_t data_rd_data;
  logic ret_write;

  // execute stage
  logic w_open;
  logic w_fire;
  logic w_valid;
  work_e w_kind;
  slot_t w_slot;
  beat_t w_beat;
  logic [WAY_W-1:0] w_way;
  logic w_data_write;
  line_t w_data_new;
  item_t x_item;
  logic [2:0] x_entry;
  entry_t x_old;
  entry_t x_written;
  logic x_success;
  logic x_hidden;
  logic x_rsp_at_take;
  logic x_record;
  logic x_rsp_now;
  logic x_walk_end;
  logic x_write_issue;
  emask_t x_dirty_after;
  logic owe_inc;
  logic x_cache_write;
  logic [CACHE_WORD_W-1:0] x_word;
  logic x_cache_line_en;
  line_t x_cache_line;

  // result queue and walk
  logic res_fifo_ready;
  logic res_head_valid;
  result_entry_t res_head;
  logic walk_busy;
  logic walk_pending;
  logic epoch;

  // cache view of the decision stage
  logic cache_hit;
  logic [WAY_W-1:0] cache_way;
  logic cache_hazard;
  logic probe_dirty;
  logic fill_evicts;
  beat_t fill_victim_beat;
  logic [WAY_W-1:0] fill_way;
  logic [CACHE_WORD_W-1:0] cache_word;
  line_t cache_hit_line;
  line_t cache_victim_line;

  mft_xlate_front #(
      .SLOTS(SLOTS)
  ) u_front (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_table_base    (table_base_r),
      .i_xreq_valid    (i_xreq_valid),
      .o_xreq_ready    (o_xreq_ready),
      .i_xreq          (i_xreq),
      .o_in_valid      (in_valid),
      .o_accept        (accept),
      .o_accept_item   (accept_item),
      .i_fill_valid    (fill_valid),
      .i_fill_slot     (fill_slot),
      .o_fill_pop      (fill_pop),
      .i_probe_valid   (probe_valid),
      .i_probe_beat    (probe_beat),
      .i_probe_last    (probe_last),
      .o_probe_take    (probe_take),
      .i_walk_busy     (walk_busy),
      .i_slot_valid    (slot_valid),
      .i_slot_beat     (slot_beat),
      .i_ev_free       (ev_free),
      .i_ev_free_slot  (ev_free_slot),
      .i_ev_assign     (ev_assign),
      .i_ev_assign_slot(ev_assign_slot),
      .i_ev_beat       (ev_beat),
      .o_front_beat    (front_beat),
      .o_q_load        (q_load),
      .i_q_take        (q_take),
      .i_q_displace    (q_displace),
      .o_q_valid       (q_valid),
      .o_q_kind        (q_kind),
      .o_q_item        (q_item),
      .o_q_beat        (q_beat),
      .o_q_fill_slot   (q_fill_slot),
      .o_q_probe_last  (q_probe_last),
      .o_q_match       (q_match),
      .o_q_addr        (q_addr)
  );

  mft_xlate_decide #(
      .MAP_CACHE(MAP_CACHE),
      .MISSES   (MISSES),
      .SLOTS    (SLOTS),
      .POOL     (POOL)
  ) u_decide (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_table_base      (table_base_r),
      .i_q_valid         (q_valid),
      .i_q_kind          (q_kind),
      .i_q_item          (q_item),
      .i_q_beat          (q_beat),
      .i_q_fill_slot     (q_fill_slot),
      .i_q_match         (q_match),
      .i_q_addr          (q_addr),
      .o_q_take          (q_take),
      .o_q_displace      (q_displace),
      .i_slot_valid      (slot_valid),
      .i_slot_beat       (slot_beat),
      .i_slot_reading    (slot_reading),
      .i_slot_queued     (slot_queued),
      .i_slot_known      (slot_known),
      .i_slot_dirty      (slot_dirty),
      .i_slot_writing    (slot_writing),
      .i_slot_write_error(slot_write_error),
      .i_retire_pending  (retire_pending),
      .i_slot_fill       (slot_fill),
      .i_slot_cand       (slot_cand),
      .i_slot_cand_ok    (slot_cand_ok),
      .i_pool_cand       (pool_cand),
      .i_pool_cand_ok    (pool_cand_ok),
      .i_retire_cand     (retire_cand),
      .i_retire_cand_ok  (retire_cand_ok),
      .i_reading_count   (reading_count),
      .i_replay_valid    (replay_valid),
      .i_replay_slot     (replay_slot),
      .i_replay_head     (replay_head),
      .i_replay_last     (replay_last),
      .i_w_valid         (w_valid),
      .i_w_kind          (w_kind),
      .i_w_slot          (w_slot),
      .i_w_open          (w_open),
      .i_cache_hit       (cache_hit),
      .i_cache_hazard    (cache_hazard),
      .i_probe_dirty     (probe_dirty),
      .i_fill_evicts     (fill_evicts),
      .i_fill_victim_beat(fill_victim_beat),
      .i_walk_busy       (walk_busy),
      .o_fill_valid      (fill_valid),
      .o_fill_slot       (fill_slot),
      .i_fill_pop        (fill_pop),
      .o_sel_replay      (sel_replay),
      .o_sel_retire      (sel_retire),
      .o_sel_q           (sel_q),
      .o_q_action        (q_action),
      .o_q_slot          (q_slot),
      .o_rt_action       (rt_action),
      .o_rt_fire         (rt_fire),
      .o_rt_slot         (rt_slot),
      .o_rt_logs         (rt_logs),
      .o_fill_install    (fill_install),
      .o_ev_free         (ev_free),
      .o_ev_free_slot    (ev_free_slot),
      .o_ev_assign       (ev_assign),
      .o_ev_assign_slot  (ev_assign_slot),
      .o_ev_beat         (ev_beat),
      .o_pool_take       (pool_take),
      .o_pool_rd_data    (pool_rd_data),
      .o_replay_pop      (replay_pop),
      .o_data_rd_en      (data_rd_en),
      .o_data_rd_addr    (data_rd_addr),
      .o_mem_rd_req_valid(o_mem_rd_req_valid),
      .i_mem_rd_req_ready(i_mem_rd_req_ready),
      .o_mem_rd_req      (o_mem_rd_req)
  );

  mft_xlate_slots #(
      .MISSES(MISSES),
      .SLOTS (SLOTS),
      .POOL  (POOL)
  ) u_slots (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_slot_valid      (slot_valid),
      .o_slot_beat       (slot_beat),
      .o_slot_reading    (slot_reading),
      .o_slot_queued     (slot_queued),
      .o_slot_known      (slot_known),
      .o_slot_dirty      (slot_dirty),
      .o_slot_writing    (slot_writing),
      .o_slot_write_error(slot_write_error),
      .o_retire_pending  (retire_pending),
      .o_slot_fill       (slot_fill),
      .o_slot_read_resp  (slot_read_resp),
      .o_slot_write_resp (slot_write_resp),
      .o_owe_dec         (owe_dec),
      .o_owe_dec_epoch   (owe_dec_epoch),
      .o_slot_cand       (slot_cand),
      .o_slot_cand_ok    (slot_cand_ok),
      .o_pool_cand       (pool_cand),
      .o_pool_cand_ok    (pool_cand_ok),
      .o_retire_cand     (retire_cand),
      .o_retire_cand_ok  (retire_cand_ok),
      .o_reading_count   (reading_count),
      .i_ev_free         (ev_free),
      .i_ev_free_slot    (ev_free_slot),
      .i_ev_assign       (ev_assign),
      .i_ev_assign_slot  (ev_assign_slot),
      .i_ev_beat         (ev_beat),
      .i_sel_q           (sel_q),
      .i_q_action        (q_action),
      .i_q_slot          (q_slot),
      .i_q_fill_slot     (q_fill_slot),
      .i_sel_replay      (sel_replay),
      .i_sel_retire      (sel_retire),
      .i_rt_fire         (rt_fire),
      .i_rt_action       (rt_action),
      .i_rt_slot         (rt_slot),
      .i_pool_take       (pool_take),
      .i_replay_pop      (replay_pop),
      .o_replay_valid    (replay_valid),
      .o_replay_slot     (replay_slot),
      .o_replay_head     (replay_head),
      .o_replay_last     (replay_last),
      .o_replay_started  (replay_started),
      .i_w_fire          (w_fire),
      .i_w_data_write    (w_data_write),
      .i_w_kind          (w_kind),
      .i_w_slot          (w_slot),
      .i_w_data_new      (w_data_new),
      .i_x_entry         (x_entry),
      .i_x_write_issue   (x_write_issue),
      .i_x_dirty_after   (x_dirty_after),
      .i_epoch           (epoch),
      .i_data_rd_en      (data_rd_en),
      .i_data_rd_addr    (data_rd_addr),
      .o_data_rd_data    (data_rd_data),
      .o_ret_write       (ret_write),
      .i_mem_rd_rsp_valid(i_mem_rd_rsp_valid),
      .i_mem_rd_rsp      (i_mem_rd_rsp),
      .i_mem_wr_rsp_valid(i_mem_wr_rsp_valid),
      .i_mem_wr_rsp      (i_mem_wr_rsp)
  );

  mft_xlate_exec #(
      .MAP_CACHE (MAP_CACHE),
      .SLOTS     (SLOTS),
      .CACHE_SETS(CACHE_SETS)
  ) u_exec (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_table_base       (table_base_r),
      .i_sel_replay       (sel_replay),
      .i_sel_retire       (sel_retire),
      .i_sel_q            (sel_q),
      .i_q_action         (q_action),
      .i_q_slot           (q_slot),
      .i_rt_action        (rt_action),
      .i_rt_logs          (rt_logs),
      .i_rt_slot          (rt_slot),
      .i_fill_install     (fill_install),
      .i_replay_slot      (replay_slot),
      .i_slot_cand        (slot_cand),
      .i_ev_assign        (ev_assign),
      .i_ev_assign_slot   (ev_assign_slot),
      .i_ev_beat          (ev_beat),
      .i_q_item           (q_item),
      .i_q_beat           (q_beat),
      .i_q_fill_slot      (q_fill_slot),
      .i_q_probe_last     (q_probe_last),
      .i_replay_started   (replay_started),
      .i_slot_beat        (slot_beat),
      .i_slot_known       (slot_known),
      .i_slot_dirty       (slot_dirty),
      .i_slot_writing     (slot_writing),
      .i_slot_read_resp   (slot_read_resp),
      .i_slot_write_resp  (slot_write_resp),
      .i_data_rd_en       (data_rd_en),
      .i_data_rd_data     (data_rd_data),
      .i_pool_rd_data     (pool_rd_data),
      .i_ret_write        (ret_write),
      .o_w_data_write     (w_data_write),
      .o_w_data_new       (w_data_new),
      .i_probe_dirty      (probe_dirty),
      .i_fill_evicts      (fill_evicts),
      .i_fill_way         (fill_way),
      .i_cache_way        (cache_way),
      .i_cache_hit_line   (cache_hit_line),
      .i_cache_victim_line(cache_victim_line),
      .i_cache_word       (cache_word),
      .o_x_cache_write    (x_cache_write),
      .o_x_word           (x_word),
      .o_x_cache_line_en  (x_cache_line_en),
      .o_x_cache_line     (x_cache_line),
      .o_w_open           (w_open),
      .o_w_fire           (w_fire),
      .o_w_valid          (w_valid),
      .o_w_kind           (w_kind),
      .o_w_slot           (w_slot),
      .o_w_beat           (w_beat),
      .o_w_way            (w_way),
      .o_x_item           (x_item),
      .o_x_entry          (x_entry),
      .o_x_old            (x_old),
      .o_x_written        (x_written),
      .o_x_success        (x_success),
      .o_x_hidden         (x_hidden),
      .o_x_rsp_at_take    (x_rsp_at_take),
      .o_x_record         (x_record),
      .o_x_rsp_now        (x_rsp_now),
      .o_x_walk_end       (x_walk_end),
      .o_x_write_issue    (x_write_issue),
      .o_x_dirty_after    (x_dirty_after),
      .o_owe_inc          (owe_inc),
      .i_res_fifo_ready   (res_fifo_ready),
      .i_res_head_valid   (res_head_valid),
      .i_res_head         (res_head),
      .i_walk_pending     (walk_pending),
      .o_mem_wr_req_valid (o_mem_wr_req_valid),
      .i_mem_wr_req_ready (i_mem_wr_req_ready),
      .o_mem_wr_req       (o_mem_wr_req),
      .o_log_valid        (o_log_valid),
      .i_log_ready        (i_log_ready),
      .o_log              (o_log)
  );

  mft_xlate_result #(
      .MAP_CACHE    (MAP_CACHE),
      .SLOTS        (SLOTS),
      .SEGMENT_BEATS(SEGMENT_BEATS)
  ) u_result (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_w_fire          (w_fire),
      .i_x_record        (x_record),
      .i_x_rsp_now       (x_rsp_now),
      .i_x_rsp_at_take   (x_rsp_at_take),
      .i_x_item          (x_item),
      .i_x_old           (x_old),
      .i_x_written       (x_written),
      .i_x_success       (x_success),
      .i_x_hidden        (x_hidden),
      .i_x_walk_end      (x_walk_end),
      .i_owe_inc         (owe_inc),
      .o_res_fifo_ready  (res_fifo_ready),
      .o_res_head_valid  (res_head_valid),
      .o_res_head        (res_head),
      .i_accept          (accept),
      .i_accept_item     (accept_item),
      .i_walk_start      (sel_q && q_action == QA_WALK),
      .i_q_item          (q_item),
      .i_probe_take      (probe_take),
      .o_probe_valid     (probe_valid),
      .o_probe_beat      (probe_beat),
      .o_probe_last      (probe_last),
      .o_walk_busy       (walk_busy),
      .o_walk_pending    (walk_pending),
      .o_epoch           (epoch),
      .i_owe_dec         (owe_dec),
      .i_owe_dec_epoch   (owe_dec_epoch),
      .o_result_valid    (o_result_valid),
      .i_result_ready    (i_result_ready),
      .o_result          (o_result),
      .o_xrsp_valid      (o_xrsp_valid),
      .o_xrsp            (o_xrsp)
  );

  if (MAP_CACHE) begin : g_cache
    logic cache_victim_dirty;

    mft_xlate_cache #(
        .SETS  (CACHE_SETS),
        .BEAT_W(BEAT_W)
    ) u_cache (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_load        (q_load),
        .i_load_set    (front_beat[SET_W-1:0]),
        .i_beat        (q_beat),
        .o_hit         (cache_hit),
        .o_hit_way     (cache_way),
        .o_victim_way  (fill_way),
        .o_victim_dirty(cache_victim_dirty),
        .o_victim_beat (fill_victim_beat),
        .o_word        (cache_word),
        .o_hit_line    (cache_hit_line),
        .o_victim_line (cache_victim_line),
        .i_wr_en       (w_fire && x_cache_write),
        .i_wr_set      (w_beat[SET_W-1:0]),
        .i_wr_word     (x_word),
        .i_wr_line_en  (x_cache_line_en),
        .i_wr_way      (w_way),
        .i_wr_line     (x_cache_line)
    );

    // A request reads the set state before the execute stage writes it, so it waits while the
    // execute stage holds a change to the same set.
    always_comb begin
      cache_hazard = w_valid && (w_kind inside {W_CACHE, W_FILL, W_PROBE})
          && (w_beat[SET_W-1:0] == q_beat[SET_W-1:0]) && (q_kind != F_REQUEST
          || q_item.op != XOP_WALK);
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
    assign unused_cache = ^{x_word, x_cache_line, x_cache_line_en, x_cache_write, w_way, q_load,
        front_beat[SET_W-1:0], w_beat[SET_W-1:0]};
  end

  // the cache sees only the set bits of these beats
  logic unused_beats;
  assign unused_beats = ^{front_beat[BEAT_W-1:SET_W], w_beat[BEAT_W-1:SET_W]};

  assign o_idle = !q_valid && !in_valid && !w_valid && (slot_valid == '0) && !res_head_valid
      && !walk_busy;

  // slots held by nothing
  logic [SLOTS-1:0] slot_unheld;

  assign slot_unheld = slot_valid & ~(slot_reading | slot_queued | slot_writing | retire_pending
      | slot_fill);

  // checks
  initial begin
    assert (SLOTS <= 2 ** MEM_TAG_W)
    else $error("mft_xlate: slot index does not fit the memory tag");
    assert (!MAP_CACHE || CACHE_SETS <= 2 ** (BEAT_W - 1))
    else $error("mft_xlate: cache larger than the table");
  end
  // Every valid slot is held by a read, a queue, a write, a pending retire or fill, or the
  // execute stage, because a slot that nothing holds would stay in the table.
  a_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_unheld == '0 || (w_valid && slot_unheld == SLOTS'(1) << w_slot));

  // progress: a queued fill enters the decision stage in the cycle after it finds an item there
  // that waits for a free slot
  a_fill_passes_slot_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      q_valid && !slot_cand_ok && fill_valid
      && (q_action == QA_MISS || (q_action == QA_PROBE && probe_dirty))
      |=> q_valid && q_kind == F_FILL);

  a_result_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && !i_result_ready |=> o_result_valid && $stable(
      o_result
  ));
  a_mem_rd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_rd_req_valid && !i_mem_rd_req_ready |=> o_mem_rd_req_valid && $stable(
      o_mem_rd_req
  ));
  a_mem_wr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_wr_req_valid && !i_mem_wr_req_ready |=> o_mem_wr_req_valid && $stable(
      o_mem_wr_req
  ));
  a_log_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_log_valid && !i_log_ready |=> o_log_valid && $stable(
      o_log
  ));
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> {
    o_xreq_ready, o_xrsp_valid, o_result_valid, o_mem_rd_req_valid, o_mem_wr_req_valid, o_log_valid
  } == '0);
  // a walk record answers a lookup, which responds when applied
  a_change_answered_at_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && i_result_ready && !o_result.poisoned && !o_result.walk |->
      o_xrsp_valid[o_result.client] && o_xrsp[o_result.client].cookie == o_result.cookie &&
      o_xrsp[o_result.client].old_entry == o_result.old_entry);

`ifndef SYNTHESIS
  // table reads and writes taken and not yet answered
  int unsigned mem_rd_open_r;
  int unsigned mem_wr_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_rd_open_r <= 0;
      mem_wr_open_r <= 0;
    end else begin
      mem_rd_open_r <= mem_rd_open_r + 32'(o_mem_rd_req_valid && i_mem_rd_req_ready) -
          32'(i_mem_rd_rsp_valid);
      mem_wr_open_r <= mem_wr_open_r + 32'(o_mem_wr_req_valid && i_mem_wr_req_ready) -
          32'(i_mem_wr_rsp_valid);
    end
  end

  a_mem_rd_answer_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_rd_rsp_valid |-> mem_rd_open_r != 0);
  a_mem_wr_answer_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_wr_rsp_valid |-> mem_wr_open_r != 0);
`endif

  for (genvar c = 0; c < NUM_XC; c++) begin : g_client_checks
    a_poisoned_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_xrsp_valid[c] |-> o_xrsp[c].poisoned == (o_xrsp[c].old_entry == ENTRY_POISON));

`ifndef SYNTHESIS
    // requests taken and not yet answered
    int unsigned open_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        open_r <= 0;
      end else begin
        open_r <= open_r + 32'(i_xreq_valid[c] && o_xreq_ready[c]) - 32'(o_xrsp_valid[c]);
      end
    end

    a_answer_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_xrsp_valid[c] |-> open_r != 0);
`endif
  end

endmodule
