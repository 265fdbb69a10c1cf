module mft_xlate_exec
  import mft_pkg::*;
  import mft_xlate_pkg::*;
#(
    parameter bit MAP_CACHE = 1'b1,
    parameter int unsigned SLOTS = 112,
    parameter int unsigned CACHE_SETS = 2048,
    localparam int unsigned SLOT_IDX_W = $clog2(SLOTS),
    localparam int unsigned SET_W = $clog2(CACHE_SETS),
    localparam int unsigned CACHE_WAY_BITS = 1 + BEAT_W - SET_W + ENTRIES,
    localparam int unsigned CACHE_WORD_W = WAYS * CACHE_WAY_BITS + 3
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [AXI_ADDR_W-1:0] i_table_base,

    // decisions
    input logic                       i_sel_replay,
    input logic                       i_sel_retire,
    input logic                       i_sel_q,
    input q_action_e                  i_q_action,
    input logic      [SLOT_IDX_W-1:0] i_q_slot,
    input retire_e                    i_rt_action,
    input logic                       i_rt_logs,
    input logic      [SLOT_IDX_W-1:0] i_rt_slot,
    input logic                       i_fill_install,
    input logic      [SLOT_IDX_W-1:0] i_replay_slot,
    input logic      [SLOT_IDX_W-1:0] i_slot_cand,
    input logic                       i_ev_assign,
    input logic      [SLOT_IDX_W-1:0] i_ev_assign_slot,
    input beat_t                      i_ev_beat,

    // decision stage item
    input item_t i_q_item,
    input beat_t i_q_beat,
    input logic [SLOT_IDX_W-1:0] i_q_fill_slot,
    input logic i_q_probe_last,
    input logic i_replay_started,

    // slot table
    input beat_t  [SLOTS-1:0]      i_slot_beat,
    input emask_t [SLOTS-1:0]      i_slot_known,
    input emask_t [SLOTS-1:0]      i_slot_dirty,
    input logic   [SLOTS-1:0]      i_slot_writing,
    input logic   [SLOTS-1:0][1:0] i_slot_read_resp,
    input logic   [SLOTS-1:0][1:0] i_slot_write_resp,

    // beat buffer and pool reads
    input  logic  i_data_rd_en,
    input  line_t i_data_rd_data,
    input  item_t i_pool_rd_data,
    input  logic  i_ret_write,
    output logic  o_w_data_write,
    output line_t o_w_data_new,

    // cache
    input  logic                     i_probe_dirty,
    input  logic                     i_fill_evicts,
    input  logic  [       WAY_W-1:0] i_fill_way,
    input  logic  [       WAY_W-1:0] i_cache_way,
    input  line_t                    i_cache_hit_line,
    input  line_t                    i_cache_victim_line,
    input  logic  [CACHE_WORD_W-1:0] i_cache_word,
    output logic                     o_x_cache_write,
    output logic  [CACHE_WORD_W-1:0] o_x_word,
    output logic                     o_x_cache_line_en,
    output line_t                    o_x_cache_line,

    // execute stage
    output logic                    o_w_open,
    output logic                    o_w_fire,
    output logic                    o_w_valid,
    output work_e                   o_w_kind,
    output logic   [SLOT_IDX_W-1:0] o_w_slot,
    output beat_t                   o_w_beat,
    output logic   [     WAY_W-1:0] o_w_way,
    output item_t                   o_x_item,
    output logic   [           2:0] o_x_entry,
    output entry_t                  o_x_old,
    output entry_t                  o_x_written,
    output logic                    o_x_success,
    output logic                    o_x_hidden,
    output logic                    o_x_rsp_at_take,
    output logic                    o_x_record,
    output logic                    o_x_rsp_now,
    output logic                    o_x_walk_end,
    output logic                    o_x_write_issue,
    output emask_t                  o_x_dirty_after,
    output logic                    o_owe_inc,

    // result queue and walk
    input logic          i_res_fifo_ready,
    input logic          i_res_head_valid,
    input result_entry_t i_res_head,
    input logic          i_walk_pending,

    // table writes
    output logic        o_mem_wr_req_valid,
    input  logic        i_mem_wr_req_ready,
    output mem_wr_req_t o_mem_wr_req,

    // error log
    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log
);

  typedef logic [SLOT_IDX_W-1:0] slot_t;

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
  logic w_evict_r;
  logic w_write_log_r;
  beat_t w_slot_beat_r;
  logic [WAY_W-1:0] w_way_r;
  line_t w_line_r;
  logic [CACHE_WORD_W-1:0] w_word_r;
  beat_t w_beat_r;

  assign o_w_open = !w_valid_r || o_w_fire;

  // execute stage load
  work_e w_kind_nxt;
  slot_t w_slot_nxt;
  logic w_load;
  logic w_evict_nxt;
  logic [WAY_W-1:0] w_way_nxt;
  line_t w_line_nxt;
  beat_t w_slot_beat_nxt;

  always_comb begin
    w_load = 1'b0;
    w_kind_nxt = W_APPLY;
    w_slot_nxt = i_q_slot;
    w_evict_nxt = 1'b0;
    w_way_nxt = i_cache_way;
    w_line_nxt = i_cache_hit_line;
    if (i_sel_replay) begin
      w_load = 1'b1;
      w_kind_nxt = W_REPLAY;
      w_slot_nxt = i_replay_slot;
    end else if (i_sel_retire) begin
      w_slot_nxt = i_rt_slot;
      if (i_rt_action == RT_WRITE) begin
        w_load = 1'b1;
        w_kind_nxt = W_WRITE;
      end else if (i_rt_logs) begin
        w_load = 1'b1;
        w_kind_nxt = W_LOG;
      end
    end else if (i_sel_q) begin
      case (i_q_action)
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
          w_load = i_fill_install;
          w_kind_nxt = W_FILL;
          w_slot_nxt = i_q_fill_slot;
          w_evict_nxt = i_fill_evicts;
          w_way_nxt = i_fill_way;
          w_line_nxt = i_cache_victim_line;
        end
        QA_PROBE: begin
          w_load = 1'b1;
          w_kind_nxt = W_PROBE;
          w_slot_nxt = i_slot_cand;
          w_evict_nxt = i_probe_dirty;
        end
        default: w_load = 1'b0;
      endcase
    end
  end

  // the slot's beat as it stands after this cycle's table event
  // The beat is read for every slot that the stage can load, so the choice of the source only
  // selects among the reads.
  function automatic beat_t beat_after(input slot_t slot);
    return (i_ev_assign && i_ev_assign_slot == slot) ? i_ev_beat : i_slot_beat[slot];
  endfunction

  beat_t q_beat;
  beat_t replay_beat;
  beat_t retire_beat;
  beat_t fill_beat;
  beat_t probe_beat;

  assign q_beat = beat_after(i_q_slot);
  assign replay_beat = beat_after(i_replay_slot);
  assign retire_beat = beat_after(i_rt_slot);
  assign fill_beat = beat_after(i_q_fill_slot);
  assign probe_beat = beat_after(i_slot_cand);

  always_comb begin
    w_slot_beat_nxt = q_beat;
    if (i_sel_replay) begin
      w_slot_beat_nxt = replay_beat;
    end else if (i_sel_retire) begin
      w_slot_beat_nxt = retire_beat;
    end else if (i_sel_q && i_q_action == QA_FILL) begin
      w_slot_beat_nxt = fill_beat;
    end else if (i_sel_q && i_q_action == QA_PROBE) begin
      w_slot_beat_nxt = probe_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
    end else if (o_w_open) begin
      w_valid_r <= w_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_w_open && w_load) begin
      w_kind_r        <= w_kind_nxt;
      w_item_r        <= i_q_item;
      w_slot_r        <= w_slot_nxt;
      w_first_r       <= !i_replay_started;
      w_last_r        <= i_q_probe_last;
      w_read_resp_r   <= i_slot_read_resp[w_slot_nxt];
      w_write_resp_r  <= i_slot_write_resp[w_slot_nxt];
      // a beat written by the execute stage in the cycle of the read is taken from there
      w_bypass_r      <= i_data_rd_en && o_w_fire && o_w_data_write && (w_slot_r == w_slot_nxt);
      w_bypass_data_r <= o_w_data_new;
      w_evict_r       <= w_evict_nxt;
      w_way_r         <= w_way_nxt;
      w_line_r        <= w_line_nxt;
      w_word_r        <= i_cache_word;
      w_beat_r        <= i_q_beat;
      w_slot_beat_r   <= w_slot_beat_nxt;
      w_write_log_r   <= i_sel_retire && i_rt_logs;
    end
  end

  // apply
  line_t  x_slot_beat;
  line_t  x_beat;
  emask_t x_known;
  logic   x_applies;
  line_t  x_beat_new;
  logic   x_change;
  logic   x_fail;
  logic   x_read_poison;
  logic   x_poison_now;
  logic   x_read_fail;
  logic   x_cache;

  assign x_cache = w_kind_r == W_CACHE;
  assign o_x_item = (w_kind_r == W_REPLAY) ? i_pool_rd_data : w_item_r;
  assign x_slot_beat = w_bypass_r ? w_bypass_data_r : i_data_rd_data;
  assign x_beat = x_cache ? w_line_r : x_slot_beat;
  assign x_known = x_cache ? '1 : i_slot_known[w_slot_r];
  assign o_x_entry = o_x_item.lba[2:0];
  assign x_applies = w_valid_r && (w_kind_r inside {W_APPLY, W_REPLAY, W_CACHE});
  assign x_read_poison = (w_kind_r == W_REPLAY) && (w_read_resp_r == AXI_RESP_SLVERR);
  assign x_read_fail = (w_kind_r == W_REPLAY) && (w_read_resp_r != AXI_RESP_OKAY);

  mft_xlate_apply u_apply (
      .i_beat       (x_beat),
      .i_known      (x_known),
      .i_op         (o_x_item.op),
      .i_entry      (o_x_entry),
      .i_new_entry  (o_x_item.new_entry),
      .i_expected   (o_x_item.expected),
      .i_read_poison(x_read_poison),
      .i_read_fail  (x_read_fail),
      .o_beat       (x_beat_new),
      .o_change     (x_change),
      .o_old_entry  (o_x_old),
      .o_written    (o_x_written),
      .o_success    (o_x_success),
      .o_poison_now (x_poison_now),
      .o_hidden     (o_x_hidden),
      .o_fail       (x_fail),
      .o_rsp_at_take(o_x_rsp_at_take)
  );

  // execute stage needs
  logic x_log;
  logic x_write;
  logic x_writing;
  logic x_dirties;
  logic x_evict_write;
  logic log_fifo_ready;
  logic wr_fifo_ready;

  assign x_writing = i_slot_writing[w_slot_r];
  assign o_x_dirty_after = i_slot_dirty[w_slot_r] | (x_change ? emask_t'(1) << o_x_entry : '0);
  assign x_evict_write = (w_kind_r == W_FILL || w_kind_r == W_PROBE) && w_evict_r;
  assign o_x_walk_end = (w_kind_r == W_WALK) || (w_kind_r == W_PROBE && w_last_r);

  // a lookup of the recount walk always leaves a record, so the block manager sees every entry
  logic x_walk_record;
  assign x_walk_record = o_x_item.op == XOP_LOOKUP && o_x_item.client == CLIENT_W'(XC_REBUILD);

  always_comb begin
    o_x_record = 1'b0;
    o_x_rsp_now = 1'b0;
    x_log = 1'b0;
    x_write = 1'b0;
    o_w_data_write = 1'b0;
    o_x_cache_write = 1'b0;
    x_dirties = 1'b0;
    if (w_valid_r) begin
      case (w_kind_r)
        W_APPLY, W_REPLAY: begin
          o_x_record = x_change || x_walk_record;
          o_x_rsp_now = !o_x_rsp_at_take;
          x_log = x_poison_now || (x_fail && w_first_r);
          o_w_data_write = x_change;
          x_dirties = x_change;
          x_write = (w_kind_r == W_APPLY) && x_change && !x_writing;
        end
        W_CACHE: begin
          o_x_record = x_change || x_walk_record;
          o_x_rsp_now = !o_x_rsp_at_take;
          o_x_cache_write = 1'b1;
        end
        W_WRITE: begin
          x_write = 1'b1;
          x_log   = w_write_log_r;
        end
        W_LOG:   x_log = 1'b1;
        W_FILL: begin
          o_x_cache_write = 1'b1;
          o_w_data_write = w_evict_r;
          x_write = w_evict_r;
        end
        W_PROBE: begin
          o_x_cache_write = w_evict_r;
          o_w_data_write = w_evict_r;
          x_write = w_evict_r;
        end
        default: ;
      endcase
    end
  end

  // take-time responses go to the client at the head of the result queue, so a response due
  // now to that client waits
  logic x_collide;

  assign x_collide = i_res_head_valid && i_res_head.rsp_at_take
      && (i_res_head.rec.client == o_x_item.client);

  always_comb begin
    o_w_fire = w_valid_r;
    if (o_x_record && !i_res_fifo_ready) begin
      o_w_fire = 1'b0;
    end
    if (o_x_rsp_now && x_collide) begin
      o_w_fire = 1'b0;
    end
    if (x_log && !log_fifo_ready) begin
      o_w_fire = 1'b0;
    end
    if (x_write && !wr_fifo_ready) begin
      o_w_fire = 1'b0;
    end
    if (o_w_data_write && i_ret_write) begin
      o_w_fire = 1'b0;
    end
    if (o_x_walk_end && i_walk_pending) begin
      o_w_fire = 1'b0;
    end
  end

  assign o_w_data_new = (w_kind_r == W_FILL || w_kind_r == W_PROBE) ? w_line_r : x_beat_new;
  assign o_x_write_issue = o_w_fire && x_write;

  // writes owed: a change counts from the moment it is applied
  assign o_owe_inc = o_w_fire && ((x_dirties && i_slot_dirty[w_slot_r] == '0) || x_evict_write);

  // cache set word after the execute stage
  always_comb begin
    o_x_word = w_word_r;
    o_x_cache_line = x_beat_new;
    o_x_cache_line_en = 1'b0;
    case (w_kind_r)
      W_CACHE: begin
        o_x_cache_line_en = x_change;
        if (x_change) begin
          o_x_word[3+int'(w_way_r)*CACHE_WAY_BITS+int'(o_x_entry)] = 1'b1;
        end
        o_x_word[2:0] = plru_touch(w_word_r[2:0], w_way_r);
      end
      W_FILL: begin
        o_x_cache_line = x_slot_beat;
        o_x_cache_line_en = 1'b1;
        o_x_word[3+int'(w_way_r)*CACHE_WAY_BITS+:CACHE_WAY_BITS] = {
          1'b1, w_beat_r[BEAT_W-1:SET_W], 8'h00
        };
        o_x_word[2:0] = plru_touch(w_word_r[2:0], w_way_r);
      end
      W_PROBE: begin
        o_x_word[3+int'(w_way_r)*CACHE_WAY_BITS+:CACHE_WAY_BITS] = '0;
      end
      default: ;
    endcase
  end

  // log entries
  log_entry_t log_push_data;
  logic [AXI_ADDR_W-1:0] w_slot_addr;

  assign w_slot_addr = beat_address(w_slot_beat_r, i_table_base);

  always_comb begin
    log_push_data.code   = LOG_POISON;
    log_push_data.source = SRC_XLATE;
    log_push_data.info   = {17'd0, o_x_item.client};
    log_push_data.lba    = o_x_item.lba;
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
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(o_w_fire && x_log),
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
    wr_push_data.strb = strobes(o_x_dirty_after);
    wr_push_data.tag  = MEM_TAG_W'(w_slot_r);
    if (w_kind_r == W_WRITE) begin
      wr_push_data.data = x_slot_beat;
      wr_push_data.strb = strobes(i_slot_dirty[w_slot_r]);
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
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(o_w_fire && x_write),
      .o_ready(wr_fifo_ready),
      .i_data (wr_push_data),
      .o_valid(o_mem_wr_req_valid),
      .i_ready(i_mem_wr_req_ready),
      .o_data (o_mem_wr_req),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign o_w_valid = w_valid_r;
  assign o_w_kind  = w_kind_r;
  assign o_w_slot  = w_slot_r;
  assign o_w_beat  = w_beat_r;
  assign o_w_way   = w_way_r;

  // checks
  // a CAS changes its entry only when the entry held the expected value
  a_cas_writes_on_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_w_fire && x_applies && o_x_item.op == XOP_CAS && x_change && !x_poison_now
      |-> x_beat[ENTRY_W*o_x_entry+:ENTRY_W] == o_x_item.expected);
  // a request is applied only to a beat whose entry is known, or to a failed read
  // an UPDATE writes its new value in every outcome
  a_update_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x_applies && o_x_item.op == XOP_UPDATE |-> x_change && o_x_success);
  a_apply_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_valid_r && w_kind_r == W_APPLY |-> x_known[o_x_entry]);
  a_one_write_per_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_x_write_issue |-> !i_slot_writing[w_slot_r]);
  a_write_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_valid_r && w_kind_r == W_WRITE |-> i_slot_dirty[w_slot_r] != '0 && !x_writing);
  a_log_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_log_valid && !i_log_ready |=> o_log_valid && $stable(
      o_log
  ));
  a_wr_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_wr_req_valid && !i_mem_wr_req_ready |=> o_mem_wr_req_valid && $stable(
      o_mem_wr_req
  ));
  a_slot_beat_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_slot_beat_nxt == beat_after(w_slot_nxt));

endmodule
