module mft_xlate_slots
  import mft_pkg::*;
  import mft_xlate_pkg::*;
#(
    parameter int unsigned MISSES = XL_MISSES,
    parameter int unsigned SLOTS = 112,
    parameter int unsigned POOL = 128,
    localparam int unsigned SLOT_IDX_W = $clog2(SLOTS),
    localparam int unsigned POOL_W = $clog2(POOL),
    localparam int unsigned LEVEL_W = SLOT_IDX_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // slot table
    output logic   [SLOTS-1:0]      o_slot_valid,
    output beat_t  [SLOTS-1:0]      o_slot_beat,
    output logic   [SLOTS-1:0]      o_slot_reading,
    output logic   [SLOTS-1:0]      o_slot_queued,
    output emask_t [SLOTS-1:0]      o_slot_known,
    output emask_t [SLOTS-1:0]      o_slot_dirty,
    output logic   [SLOTS-1:0]      o_slot_writing,
    output logic   [SLOTS-1:0]      o_slot_write_error,
    output logic   [SLOTS-1:0]      o_retire_pending,
    output logic   [SLOTS-1:0]      o_slot_fill,
    output logic   [SLOTS-1:0][1:0] o_slot_read_resp,
    output logic   [SLOTS-1:0][1:0] o_slot_write_resp,
    output logic                    o_owe_dec,
    output logic                    o_owe_dec_epoch,

    // candidates for the decision stage
    output logic [SLOT_IDX_W-1:0] o_slot_cand,
    output logic                  o_slot_cand_ok,
    output logic [    POOL_W-1:0] o_pool_cand,
    output logic                  o_pool_cand_ok,
    output logic [SLOT_IDX_W-1:0] o_retire_cand,
    output logic                  o_retire_cand_ok,
    output logic [   LEVEL_W-1:0] o_reading_count,

    // decision stage events
    input logic                       i_ev_free,
    input logic      [SLOT_IDX_W-1:0] i_ev_free_slot,
    input logic                       i_ev_assign,
    input logic      [SLOT_IDX_W-1:0] i_ev_assign_slot,
    input beat_t                      i_ev_beat,
    input logic                       i_sel_q,
    input q_action_e                  i_q_action,
    input logic      [SLOT_IDX_W-1:0] i_q_slot,
    input logic      [SLOT_IDX_W-1:0] i_q_fill_slot,
    input logic                       i_sel_replay,
    input logic                       i_sel_retire,
    input logic                       i_rt_fire,
    input retire_e                    i_rt_action,
    input logic      [SLOT_IDX_W-1:0] i_rt_slot,
    input logic                       i_pool_take,
    input logic                       i_replay_pop,

    // replay source
    output logic                  o_replay_valid,
    output logic [SLOT_IDX_W-1:0] o_replay_slot,
    output logic [    POOL_W-1:0] o_replay_head,
    output logic                  o_replay_last,
    output logic                  o_replay_started,

    // execute stage
    input logic                    i_w_fire,
    input logic                    i_w_data_write,
    input work_e                   i_w_kind,
    input logic   [SLOT_IDX_W-1:0] i_w_slot,
    input line_t                   i_w_data_new,
    input logic   [           2:0] i_x_entry,
    input logic                    i_x_write_issue,
    input emask_t                  i_x_dirty_after,
    input logic                    i_epoch,

    // beat buffer
    input  logic                   i_data_rd_en,
    input  logic  [SLOT_IDX_W-1:0] i_data_rd_addr,
    output line_t                  o_data_rd_data,
    output logic                   o_ret_write,

    // memory responses
    input logic        i_mem_rd_rsp_valid,
    input mem_rd_rsp_t i_mem_rd_rsp,
    input logic        i_mem_wr_rsp_valid,
    input mem_wr_rsp_t i_mem_wr_rsp
);

  typedef logic [SLOT_IDX_W-1:0] slot_t;
  typedef logic [POOL_W-1:0] pool_t;

  // slot table
  logic [SLOTS-1:0] slot_valid_r;
  beat_t [SLOTS-1:0] slot_beat_r;
  logic [SLOTS-1:0] slot_reading_r;
  logic [SLOTS-1:0] slot_queued_r;
  pool_t slot_head_r[SLOTS];
  pool_t slot_tail_r[SLOTS];
  emask_t [SLOTS-1:0] slot_known_r;
  emask_t [SLOTS-1:0] slot_dirty_r;
  logic [SLOTS-1:0] slot_dirty_epoch_r;
  logic [SLOTS-1:0] slot_write_epoch_r;
  logic [SLOTS-1:0] slot_writing_r;
  logic [SLOTS-1:0][1:0] slot_read_resp_r;
  logic [SLOTS-1:0][1:0] slot_write_resp_r;
  logic [SLOTS-1:0] slot_write_error_r;
  logic [SLOTS-1:0] retire_pending_r;
  logic [SLOTS-1:0] slot_fill_r;
  logic [SLOTS-1:0][1:0] slot_retries_r;

  // request pool
  logic [POOL-1:0] pool_free_r;
  pool_t pool_next_r[POOL];

  // candidates
  slot_t slot_cand_r;
  logic slot_cand_ok_r;
  pool_t pool_cand_r;
  logic pool_cand_ok_r;
  slot_t retire_cand_r;
  logic retire_cand_ok_r;
  logic [LEVEL_W-1:0] reading_count_r;
  logic replay_started_r;

  assign o_replay_head = slot_head_r[o_replay_slot];
  assign o_replay_last = o_replay_head == slot_tail_r[o_replay_slot];

  // beat buffer
  logic  data_wr_en;
  slot_t data_wr_addr;
  line_t data_wr_data;

  // returned beats own the write port, and the execute stage waits a cycle if it needs it
  assign o_ret_write = i_mem_rd_rsp_valid && (i_mem_rd_rsp.resp == AXI_RESP_OKAY);

  always_comb begin
    data_wr_en   = o_ret_write || (i_w_data_write && i_w_fire);
    data_wr_addr = o_ret_write ? slot_t'(i_mem_rd_rsp.tag) : i_w_slot;
    data_wr_data = o_ret_write ? i_mem_rd_rsp.data : i_w_data_new;
  end

  mft_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(SLOTS)
  ) u_beats (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (i_data_rd_en),
      .i_rd_addr(i_data_rd_addr),
      .o_rd_data(o_data_rd_data),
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
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(i_mem_rd_rsp_valid),
      .o_ready(replay_fifo_ready),
      .i_data (slot_t'(i_mem_rd_rsp.tag)),
      .o_valid(o_replay_valid),
      .i_ready(i_replay_pop),
      .o_data (o_replay_slot),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_started_r <= 1'b0;
    end else if (i_sel_replay) begin
      replay_started_r <= !o_replay_last;
    end
  end

  // slot table updates
  slot_t rsp_slot;
  slot_t wrsp_slot;

  assign rsp_slot  = slot_t'(i_mem_rd_rsp.tag);
  assign wrsp_slot = slot_t'(i_mem_wr_rsp.tag);

  // failed table writes
  // A failed write is retried by marking every known entry of its slot dirty. The failed write
  // stays owed in its own epoch, and a change made while it was out (its debt counted in the dirty
  // epoch) is discharged instead, because the next write carries both.
  logic   write_retry;
  logic   exec_dirties;
  emask_t dirty_before;
  logic   dirty_epoch_before;
  emask_t retry_dirty;

  assign write_retry = i_mem_wr_rsp_valid && (i_mem_wr_rsp.resp != AXI_RESP_OKAY)
      && (slot_retries_r[wrsp_slot] != WRITE_RETRIES);
  assign exec_dirties = i_w_fire && i_w_data_write && (i_w_kind == W_APPLY || i_w_kind == W_REPLAY)
      && (i_w_slot == wrsp_slot);
  assign dirty_before = exec_dirties ? i_x_dirty_after : slot_dirty_r[wrsp_slot];
  assign dirty_epoch_before = (exec_dirties && slot_dirty_r[wrsp_slot] == '0) ? i_epoch :
      slot_dirty_epoch_r[wrsp_slot];
  assign retry_dirty = dirty_before | slot_known_r[wrsp_slot]
      | (exec_dirties ? emask_t'(1) << i_x_entry : '0);
  assign o_owe_dec = i_mem_wr_rsp_valid && !(write_retry && dirty_before == '0);
  assign o_owe_dec_epoch = write_retry ? dirty_epoch_before : slot_write_epoch_r[wrsp_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      slot_reading_r <= '0;
      slot_queued_r <= '0;
      slot_writing_r <= '0;
      slot_write_error_r <= '0;
      retire_pending_r <= '0;
      slot_fill_r <= '0;
      slot_retries_r <= '0;
      for (int i = 0; i < SLOTS; i++) begin
        slot_dirty_r[i] <= '0;
        slot_known_r[i] <= '0;
      end
    end else begin
      // decision stage
      if (i_ev_free) begin
        slot_valid_r[i_ev_free_slot] <= 1'b0;
      end
      if (i_ev_assign) begin
        slot_retries_r[i_ev_assign_slot] <= '0;
        slot_valid_r[i_ev_assign_slot] <= 1'b1;
        slot_beat_r[i_ev_assign_slot]  <= i_ev_beat;
        slot_known_r[i_ev_assign_slot] <= '1;
        slot_dirty_r[i_ev_assign_slot] <= '0;
      end
      if (i_sel_q && i_q_action == QA_MISS) begin
        slot_reading_r[slot_cand_r] <= 1'b1;
        slot_queued_r[slot_cand_r] <= 1'b1;
        slot_head_r[slot_cand_r] <= pool_cand_r;
        slot_tail_r[slot_cand_r] <= pool_cand_r;
        slot_known_r[slot_cand_r] <= '0;
      end
      if (i_sel_q && i_q_action == QA_ATTACH) begin
        slot_queued_r[i_q_slot] <= 1'b1;
        slot_tail_r[i_q_slot]   <= pool_cand_r;
        if (!slot_queued_r[i_q_slot]) begin
          slot_head_r[i_q_slot] <= pool_cand_r;
        end
      end
      if (i_sel_replay) begin
        slot_head_r[o_replay_slot] <= pool_next_r[o_replay_head];
        if (o_replay_last) begin
          slot_queued_r[o_replay_slot] <= 1'b0;
          retire_pending_r[o_replay_slot] <= 1'b1;
        end
      end
      if (i_rt_fire && i_rt_action == RT_INSTALL) begin
        slot_fill_r[i_rt_slot] <= 1'b1;
      end
      if (i_sel_q && i_q_action == QA_FILL) begin
        slot_fill_r[i_q_fill_slot] <= 1'b0;
      end
      if (i_rt_fire) begin
        retire_pending_r[i_rt_slot]   <= 1'b0;
        slot_write_error_r[i_rt_slot] <= 1'b0;
        if (i_rt_action == RT_REREAD) begin
          slot_reading_r[i_rt_slot] <= 1'b1;
        end
      end

      // execute stage
      if (i_w_fire && i_w_data_write && (i_w_kind == W_APPLY || i_w_kind == W_REPLAY)) begin
        slot_known_r[i_w_slot][i_x_entry] <= 1'b1;
        if (slot_dirty_r[i_w_slot] == '0) begin
          slot_dirty_epoch_r[i_w_slot] <= i_epoch;
        end
        slot_dirty_r[i_w_slot] <= i_x_write_issue ? '0 : i_x_dirty_after;
      end
      if (i_x_write_issue) begin
        slot_writing_r[i_w_slot] <= 1'b1;
        slot_write_epoch_r[i_w_slot] <= (i_w_kind == W_FILL || i_w_kind == W_PROBE
            || slot_dirty_r[i_w_slot] == '0) ? i_epoch : slot_dirty_epoch_r[i_w_slot];
        if (i_w_kind == W_WRITE) begin
          slot_dirty_r[i_w_slot] <= '0;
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
        slot_retries_r[wrsp_slot] <= '0;
        if (i_mem_wr_rsp.resp != AXI_RESP_OKAY) begin
          slot_write_error_r[wrsp_slot] <= 1'b1;
          slot_retries_r[wrsp_slot] <= write_retry ? slot_retries_r[wrsp_slot] + 1'b1 : '0;
        end
        if (write_retry) begin
          slot_dirty_r[wrsp_slot] <= retry_dirty;
          slot_dirty_epoch_r[wrsp_slot] <= slot_write_epoch_r[wrsp_slot];
        end
      end
    end
  end

  // pool links
  logic [POOL-1:0] pool_free_nxt;

  always_comb begin
    pool_free_nxt = pool_free_r;
    if (i_pool_take) begin
      pool_free_nxt[pool_cand_r] = 1'b0;
    end
    if (i_sel_replay) begin
      pool_free_nxt[o_replay_head] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sel_q && i_q_action == QA_ATTACH && slot_queued_r[i_q_slot]) begin
      pool_next_r[slot_tail_r[i_q_slot]] <= pool_cand_r;
    end
  end

  // candidates for the next cycle
  // The lowest free slot and pool entry are searched in the registered tables, once as they
  // stand and once without the current candidate, which is the only one taken in a cycle. The
  // entry freed in the cycle is then compared against the result, so the late events pass through
  // one compare and not through a full search.
  logic [SLOTS-1:0] slot_busy_after;
  logic [POOL-1:0] pool_free_after;
  logic [SLOTS-1:0] retire_after;
  slot_t slot_first;
  slot_t slot_first_after;
  pool_t pool_first;
  pool_t pool_first_after;
  slot_t retire_first;
  slot_t retire_first_after;
  slot_t retire_mid;
  logic retire_mid_ok;
  logic retire_replayed;
  slot_t retire_cand_nxt;
  logic retire_cand_ok_nxt;
  logic slot_taken;
  logic slot_freed;
  slot_t slot_base;
  logic slot_base_ok;
  pool_t pool_base;
  logic pool_base_ok;
  slot_t slot_cand_nxt;
  logic slot_cand_ok_nxt;
  pool_t pool_cand_nxt;
  logic pool_cand_ok_nxt;

  always_comb begin
    slot_busy_after = slot_valid_r;
    slot_busy_after[slot_cand_r] = 1'b1;
    pool_free_after = pool_free_r;
    pool_free_after[pool_cand_r] = 1'b0;
    retire_after = retire_pending_r;
    retire_after[retire_cand_r] = 1'b0;
  end

  // The searches look in groups of eight first, so that their depth grows with the log of the
  // width rather than as one priority chain along all the bits.
  localparam int unsigned SEARCH_W = 128;
  localparam int unsigned SEARCH_GROUPS = SEARCH_W / 8;

  function automatic logic [$clog2(SEARCH_W)-1:0] lowest_set(input logic [SEARCH_W-1:0] set);
    logic [SEARCH_GROUPS-1:0] group_any;
    logic [SEARCH_GROUPS-1:0][2:0] group_low;
    logic [$clog2(SEARCH_GROUPS)-1:0] group;
    for (int g = 0; g < SEARCH_GROUPS; g++) begin
      group_any[g] = set[g*8+:8] != '0;
      group_low[g] = '0;
      for (int b = 7; b >= 0; b--) begin
        if (set[g*8+b]) begin
          group_low[g] = 3'(b);
        end
      end
    end
    group = '0;
    for (int g = SEARCH_GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        group = ($clog2(SEARCH_GROUPS))'(g);
      end
    end
    return {group, group_low[group]};
  endfunction

  logic [SEARCH_W-1:0] slot_free;
  logic [SEARCH_W-1:0] slot_free_after;
  logic [SEARCH_W-1:0] retire_set;
  logic [SEARCH_W-1:0] retire_set_after;
  logic [SEARCH_W-1:0] pool_set;
  logic [SEARCH_W-1:0] pool_set_after;

  always_comb begin
    slot_free = '0;
    slot_free_after = '0;
    retire_set = '0;
    retire_set_after = '0;
    pool_set = '0;
    pool_set_after = '0;
    slot_free[SLOTS-1:0] = ~slot_valid_r;
    slot_free_after[SLOTS-1:0] = ~slot_busy_after;
    retire_set[SLOTS-1:0] = retire_pending_r;
    retire_set_after[SLOTS-1:0] = retire_after;
    pool_set[POOL-1:0] = pool_free_r;
    pool_set_after[POOL-1:0] = pool_free_after;
  end

  always_comb begin
    slot_first = slot_t'(lowest_set(slot_free));
    slot_first_after = slot_t'(lowest_set(slot_free_after));
    retire_first = slot_t'(lowest_set(retire_set));
    retire_first_after = slot_t'(lowest_set(retire_set_after));
    pool_first = pool_t'(lowest_set(pool_set));
    pool_first_after = pool_t'(lowest_set(pool_set_after));
  end

  // A fill that evicts frees and assigns its own slot, which stays valid. Any other assign
  // takes the candidate.
  assign slot_taken = i_ev_assign && i_ev_assign_slot == slot_cand_r;
  assign slot_freed = i_ev_free && !(i_ev_assign && i_ev_assign_slot == i_ev_free_slot);
  assign slot_base = slot_taken ? slot_first_after : slot_first;
  assign slot_base_ok = slot_taken ? slot_busy_after != '1 : slot_valid_r != '1;
  assign slot_cand_nxt = (slot_freed && (!slot_base_ok || i_ev_free_slot < slot_base)) ?
      i_ev_free_slot : slot_base;
  assign slot_cand_ok_nxt = slot_base_ok || slot_freed;

  // The retire candidate is the slot that fires, and a slot whose write returns or whose last
  // request replays joins the pending set.
  // Both outcomes of the fire are worked out ahead, and the fire and the replay choice come last.
  logic [1:0] retire_fired_ok;
  slot_t [1:0] retire_fired_mid;
  logic [1:0] retire_fired_mid_ok;
  logic [1:0] retire_fired_replay_first;
  logic retire_replay_first;

  always_comb begin
    for (int f = 0; f < 2; f++) begin
      slot_t base;
      base = (f == 1) ? retire_first_after : retire_first;
      retire_fired_ok[f] = (f == 1) ? retire_after != '0 : retire_pending_r != '0;
      retire_fired_mid[f] = (i_mem_wr_rsp_valid && (!retire_fired_ok[f] || wrsp_slot < base)) ?
          wrsp_slot : base;
      retire_fired_mid_ok[f] = retire_fired_ok[f] || i_mem_wr_rsp_valid;
      retire_fired_replay_first[f] = !retire_fired_mid_ok[f]
          || o_replay_slot < retire_fired_mid[f];
    end
  end

  assign retire_mid = retire_fired_mid[i_rt_fire];
  assign retire_mid_ok = retire_fired_mid_ok[i_rt_fire];
  assign retire_replay_first = retire_fired_replay_first[i_rt_fire];
  assign retire_replayed = i_sel_replay && o_replay_last;
  assign retire_cand_nxt = (retire_replayed && retire_replay_first) ? o_replay_slot : retire_mid;
  assign retire_cand_ok_nxt = retire_mid_ok || retire_replayed;

  assign pool_base = i_pool_take ? pool_first_after : pool_first;
  assign pool_base_ok = i_pool_take ? pool_free_after != '0 : pool_free_r != '0;
  assign pool_cand_nxt = (i_sel_replay && (!pool_base_ok || o_replay_head < pool_base)) ?
      o_replay_head : pool_base;
  assign pool_cand_ok_nxt = pool_base_ok || i_sel_replay;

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
      slot_cand_ok_r <= slot_cand_ok_nxt;
      pool_cand_ok_r <= pool_cand_ok_nxt;
      retire_cand_ok_r <= retire_cand_ok_nxt;
      slot_cand_r <= slot_cand_nxt;
      pool_cand_r <= pool_cand_nxt;
      retire_cand_r <= retire_cand_nxt;
      reading_count_r <= reading_count_r
          + LEVEL_W'((i_sel_q && i_q_action == QA_MISS)
          || (i_sel_retire && i_rt_action == RT_REREAD))
          - LEVEL_W'(i_replay_pop);
    end
  end

  assign o_slot_valid = slot_valid_r;
  assign o_slot_beat = slot_beat_r;
  assign o_slot_reading = slot_reading_r;
  assign o_slot_queued = slot_queued_r;
  assign o_slot_known = slot_known_r;
  assign o_slot_dirty = slot_dirty_r;
  assign o_slot_writing = slot_writing_r;
  assign o_slot_write_error = slot_write_error_r;
  assign o_retire_pending = retire_pending_r;
  assign o_slot_fill = slot_fill_r;
  assign o_slot_read_resp = slot_read_resp_r;
  assign o_slot_write_resp = slot_write_resp_r;
  assign o_slot_cand = slot_cand_r;
  assign o_slot_cand_ok = slot_cand_ok_r;
  assign o_pool_cand = pool_cand_r;
  assign o_pool_cand_ok = pool_cand_ok_r;
  assign o_retire_cand = retire_cand_r;
  assign o_retire_cand_ok = retire_cand_ok_r;
  assign o_reading_count = reading_count_r;
  assign o_replay_started = replay_started_r;

  // checks
  initial begin
    assert (SLOTS <= SEARCH_W && POOL <= SEARCH_W)
    else $error("mft_xlate_slots: slot or pool search narrower than the table");
  end

  a_read_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_rd_rsp_valid |-> 32'(rsp_slot) < SLOTS && slot_reading_r[rsp_slot]
      && replay_fifo_ready);
  a_retry_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_retry |=> slot_dirty_r[$past(wrsp_slot)] != '0);
  a_write_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_wr_rsp_valid |-> 32'(wrsp_slot) < SLOTS && slot_writing_r[wrsp_slot]);
  // a miss entry is held from its read until its last attached request is replayed
  a_miss_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reading_count_r <= LEVEL_W'(MISSES));
  a_replay_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_replay_valid |-> slot_queued_r[o_replay_slot] && !slot_reading_r[o_replay_slot]);
  a_pool_free_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pool_take |-> pool_free_r[pool_cand_r]);
  a_slot_free_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sel_q && i_q_action == QA_MISS |-> !slot_valid_r[slot_cand_r]);
  a_retire_fires_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rt_fire |-> i_rt_slot == retire_cand_r);
  // the candidate search counts on every other assigned slot being valid already
  a_assign_other_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ev_assign && i_ev_assign_slot != slot_cand_r |-> slot_valid_r[i_ev_assign_slot]);
  a_free_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ev_free |-> !retire_pending_r[i_ev_free_slot]
      || (i_rt_fire && i_rt_slot == i_ev_free_slot));
  a_retire_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rt_fire |-> slot_valid_r[i_rt_slot] && !slot_reading_r[i_rt_slot]);
  a_free_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ev_free && !(i_ev_assign && i_ev_assign_slot == i_ev_free_slot)
      |-> !slot_writing_r[i_ev_free_slot]
      && slot_dirty_r[i_ev_free_slot] == '0 && !slot_queued_r[i_ev_free_slot]);

endmodule
