module mft_sched_cpl
  import mft_pkg::*;
#(
    parameter int DONE_DEPTH = 4
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [EPOCH_W-1:0] i_epoch,
    input logic               i_active,

    // tag slots: 0 program or erase, 1 to 4 reads
    output logic    [   NUM_DIES-1:0][4:0] o_slot_free,
    output logic    [   NUM_DIES-1:0][4:0] o_slot_gen,
    input  logic                           i_alloc_valid,
    input  die_id_t                        i_alloc_die,
    input  logic    [            2:0]      i_alloc_slot,
    input  logic                           i_bind_valid,
    input  die_id_t                        i_bind_die,
    input  logic    [            2:0]      i_bind_slot,
    input  logic    [       SC_W-1:0]      i_bind_client,
    input  logic    [            1:0]      i_bind_op,
    input  logic    [SCHED_CTX_W-1:0]      i_bind_ctx,
    input  ppa_t                           i_bind_ppa,

    // channel completions
    input  logic    [NUM_CHANNELS-1:0] i_ch_cpl_valid,
    output logic    [NUM_CHANNELS-1:0] o_ch_cpl_ready,
    input  ch_cpl_t [NUM_CHANNELS-1:0] i_ch_cpl,

    // client completions
    output logic        [NUM_SC-1:0] o_done_valid,
    input  logic        [NUM_SC-1:0] i_done_ready,
    output sched_done_t [NUM_SC-1:0] o_done,

    output logic o_ev_dropped_cpl,
    output logic o_ev_erase,

    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log
);

  localparam int TAG_SLOTS = 5;
  localparam int LOCAL_W = DIE_W + 3;
  localparam int LOCALS = 2 ** LOCAL_W;
  localparam int TAG_INDEX_W = OP_TAG_W - EPOCH_W - 1;
  localparam int DONE_COUNT_W = $clog2(DONE_DEPTH + 1);
  localparam int DROP_W = 16;

  typedef enum logic [1:0] {
    TS_FREE   = 2'd0,
    TS_ISSUED = 2'd1,
    TS_DONE   = 2'd2
  } tag_state_e;

  typedef struct packed {
    logic [2:0]                status;
    logic [2:0]                bucket;
    logic [PLANES_PER_DIE-1:0] plane_mask;
    oob_t                      oob;
  } result_t;

  typedef struct packed {
    logic [SCHED_CTX_W-1:0] ctx;
    ppa_t                   ppa;
    logic [1:0]             op;
  } bind_t;

  tag_state_e [NUM_DIES-1:0][TAG_SLOTS-1:0] state_r;
  logic [NUM_DIES-1:0][TAG_SLOTS-1:0] gen_r;
  logic [NUM_DIES-1:0][TAG_SLOTS-1:0][SC_W-1:0] client_r;

  // completion check
  logic [NUM_CHANNELS-1:0] cpl_valid_r;
  ch_cpl_t [NUM_CHANNELS-1:0] cpl_r;
  logic [NUM_CHANNELS-1:0] cpl_accept;
  logic [NUM_CHANNELS-1:0] cpl_drop;
  logic [NUM_CHANNELS-1:0][LOCAL_W-1:0] cpl_local;
  logic [DROP_W-1:0] drop_pending_r;
  logic [$clog2(NUM_CHANNELS+1)-1:0] drop_count;

  // delivery
  logic [NUM_SC-1:0] client_room;
  logic [NUM_SC-1:0][DONE_COUNT_W-1:0] done_count;
  logic [NUM_SC-1:0] done_fifo_ready;
  logic [NUM_SC-1:0] unused_done_empty;
  logic [NUM_SC-1:0] unused_done_full;
  logic [NUM_CHANNELS-1:0][LOCALS-1:0] deliver_req;
  logic [NUM_CHANNELS-1:0][LOCALS-1:0] deliver_gnt;
  logic [NUM_CHANNELS-1:0][LOCAL_W-1:0] deliver_local;
  logic [NUM_CHANNELS-1:0][SC_W-1:0] local_client;
  logic [NUM_CHANNELS-1:0] channel_req;
  logic [NUM_CHANNELS-1:0] channel_gnt;
  logic [CHANNEL_W-1:0] channel_idx;
  logic deliver;
  die_id_t deliver_die;
  logic [2:0] deliver_slot;
  logic [SC_W-1:0] deliver_client;
  logic d1_valid_r;
  logic [SC_W-1:0] d1_client_r;
  logic [CHANNEL_W-1:0] d1_channel_r;
  result_t [NUM_CHANNELS-1:0] result_rd;
  result_t d1_result;
  bind_t bind_rd;
  bind_t bind_wdata;
  result_t [NUM_CHANNELS-1:0] cpl_result;
  sched_done_t d1_done;

  assign o_ch_cpl_ready = {NUM_CHANNELS{i_rst_n}};

  // stage 1: capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_valid_r <= '0;
    end else begin
      cpl_valid_r <= i_ch_cpl_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (i_ch_cpl_valid[c]) begin
        cpl_r[c] <= i_ch_cpl[c];
      end
    end
  end

  // stage 2: tag check against the channel's own slots
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      logic [TAG_INDEX_W-1:0] index;
      die_id_t die;
      logic match;
      index = cpl_r[c].tag.index;
      die   = {CHANNEL_W'(c), index[LOCAL_W-1:3]};
      match = 1'b0;
      for (int s = 0; s < TAG_SLOTS; s++) begin
        if (index[2:0] == 3'(s) && state_r[die][s] == TS_ISSUED
            && gen_r[die][s] == cpl_r[c].tag.generation) begin
          match = 1'b1;
        end
      end
      cpl_local[c] = index[LOCAL_W-1:0];
      cpl_accept[c] = cpl_valid_r[c] && match && (cpl_r[c].tag.epoch == i_epoch)
          && (index[TAG_INDEX_W-1:LOCAL_W] == (TAG_INDEX_W - LOCAL_W)'(c));
      cpl_drop[c] = cpl_valid_r[c] && !cpl_accept[c];
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_result
    assign cpl_result[c] = '{
            status: cpl_r[c].status,
            bucket: cpl_r[c].bucket,
            plane_mask: cpl_r[c].plane_mask,
            oob: cpl_r[c].oob
        };

    mft_ram_1r1w #(
        .WIDTH($bits(result_t)),
        .DEPTH(LOCALS)
    ) u_result_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (deliver && (channel_idx == CHANNEL_W'(c))),
        .i_rd_addr(deliver_local[c]),
        .o_rd_data(result_rd[c]),
        .i_wr_en  (cpl_accept[c]),
        .i_wr_addr(cpl_local[c]),
        .i_wr_data(cpl_result[c])
    );
  end

  // drops are counted out one per cycle
  always_comb begin
    drop_count = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      drop_count = drop_count + $bits(drop_count)'(cpl_drop[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_pending_r <= '0;
    end else if (drop_pending_r <= {DROP_W{1'b1}} - DROP_W'(NUM_CHANNELS)) begin
      drop_pending_r <= drop_pending_r + DROP_W'(drop_count) - DROP_W'(drop_pending_r != '0);
    end else begin
      drop_pending_r <= drop_pending_r - 1'b1;
    end
  end

  assign o_ev_dropped_cpl = drop_pending_r != '0;

  // stray completions of the current epoch
  // Each channel holds one entry until the log takes it, lowest channel first. A second stray
  // completion of a channel whose entry still waits is counted but not logged.
  logic [NUM_CHANNELS-1:0] stray;
  logic [NUM_CHANNELS-1:0] stray_pending_r;
  logic [NUM_CHANNELS-1:0][OP_TAG_W-1:0] stray_tag_r;
  logic [NUM_CHANNELS-1:0] stray_take;
  logic [CHANNEL_W-1:0] stray_channel;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      stray[c] = cpl_drop[c] && (cpl_r[c].tag.epoch == i_epoch) && i_active;
    end
  end

  always_comb begin
    stray_take = '0;
    stray_channel = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (stray_pending_r[c]) begin
        stray_take = '0;
        stray_take[c] = 1'b1;
        stray_channel = CHANNEL_W'(c);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stray_pending_r <= '0;
    end else begin
      stray_pending_r <= (stray_pending_r & ~stray_take) | stray;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (stray[c] && (!stray_pending_r[c] || stray_take[c])) begin
        stray_tag_r[c] <= cpl_r[c].tag;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_log_valid <= 1'b0;
    end else begin
      o_log_valid <= stray_pending_r != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    o_log <= '{
        code: LOG_STRAY_CPL,
        source: SRC_SCHED,
        info: '0,
        lba: '0,
        ppa: 32'({stray_channel, stray_tag_r[stray_channel]})
    };
  end

  // client room
  // The room is registered, so the pick does not wait on its own choice of the cycle before. It
  // counts a delivery that may still come from that cycle, so it asks for one entry more.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      client_room <= '0;
    end else begin
      for (int k = 0; k < NUM_SC; k++) begin
        client_room[k] <= (32'(done_count[k]) + 32'(d1_valid_r && (d1_client_r == SC_W'(k))) + 1)
            < DONE_DEPTH;
      end
    end
  end

  // delivery pick: round robin over completed slots, then over channels
  always_comb begin
    deliver_req = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int d = 0; d < DIES_PER_CHANNEL; d++) begin
        for (int s = 0; s < TAG_SLOTS; s++) begin
          deliver_req[c][d*8+s] = state_r[c*DIES_PER_CHANNEL+d][s] == TS_DONE
              && client_room[client_r[c*DIES_PER_CHANNEL+d][s]];
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_slot_arb
    mft_rr_arb #(
        .N(LOCALS)
    ) u_slot_arb (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (deliver_req[c]),
        .i_advance(deliver && channel_gnt[c]),
        .o_gnt    (deliver_gnt[c]),
        .o_gnt_idx(deliver_local[c])
    );
    assign channel_req[c] = |deliver_req[c];
  end

  mft_rr_arb #(
      .N(NUM_CHANNELS)
  ) u_channel_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (channel_req),
      .i_advance(deliver),
      .o_gnt    (channel_gnt),
      .o_gnt_idx(channel_idx)
  );

  // The winner's client is gathered in each channel by the slot grant and then by the channel
  // grant, both one-hot, so no index decode follows the two arbiters.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      local_client[c] = '0;
      for (int d = 0; d < DIES_PER_CHANNEL; d++) begin
        for (int s = 0; s < TAG_SLOTS; s++) begin
          local_client[c] = local_client[c]
              | (client_r[c*DIES_PER_CHANNEL+d][s] & {SC_W{deliver_gnt[c][d*8+s]}});
        end
      end
    end
  end

  always_comb begin
    logic [LOCAL_W-1:0] local_index;
    local_index = '0;
    deliver_client = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      local_index = local_index | (deliver_local[c] & {LOCAL_W{channel_gnt[c]}});
      deliver_client = deliver_client | (local_client[c] & {SC_W{channel_gnt[c]}});
    end
    deliver_die = {channel_idx, local_index[LOCAL_W-1:3]};
    deliver_slot = local_index[2:0];
  end

  assign deliver = |channel_req;

  mft_ram_1r1w #(
      .WIDTH($bits(bind_t)),
      .DEPTH(NUM_DIES * 8)
  ) u_bind_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (deliver),
      .i_rd_addr({deliver_die, deliver_slot}),
      .o_rd_data(bind_rd),
      .i_wr_en  (i_bind_valid),
      .i_wr_addr({i_bind_die, i_bind_slot}),
      .i_wr_data(bind_wdata)
  );

  assign bind_wdata = '{ctx: i_bind_ctx, ppa: i_bind_ppa, op: i_bind_op};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= deliver;
    end
  end

  always_ff @(posedge i_clk) begin
    d1_client_r  <= deliver_client;
    d1_channel_r <= channel_idx;
  end

  assign d1_result = result_rd[d1_channel_r];
  assign d1_done = '{
          status: d1_result.status,
          bucket: d1_result.bucket,
          plane_mask: d1_result.plane_mask,
          oob: d1_result.oob,
          ppa: bind_rd.ppa,
          ctx: bind_rd.ctx
      };

  for (genvar k = 0; k < NUM_SC; k++) begin : g_done_fifo
    mft_fifo #(
        .WIDTH($bits(sched_done_t)),
        .DEPTH(DONE_DEPTH)
    ) u_done_fifo (
        .i_clk  (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid(d1_valid_r && (d1_client_r == SC_W'(k))),
        .o_ready(done_fifo_ready[k]),
        .i_data (d1_done),
        .o_valid(o_done_valid[k]),
        .i_ready(i_done_ready[k]),
        .o_data (o_done[k]),
        .o_count(done_count[k]),
        .o_empty(unused_done_empty[k]),
        .o_full (unused_done_full[k])
    );
  end

  assign o_ev_erase = d1_valid_r && (bind_rd.op == NOP_ERASE)
      && (d1_result.status == CST_CLEAN || d1_result.status == CST_CORRECTED);

  // An allocation comes at the end of the picker's path, so it is registered and written into
  // the slot states a cycle later. Until then the slot is shown as taken.
  logic alloc_valid_r;
  die_id_t alloc_die_r;
  logic [2:0] alloc_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_valid_r <= 1'b0;
    end else begin
      alloc_valid_r <= i_alloc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    alloc_die_r  <= i_alloc_die;
    alloc_slot_r <= i_alloc_slot;
  end

  // slot states: each transition has one source and needs a distinct current state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '0;
      gen_r   <= '0;
    end else begin
      if (alloc_valid_r) begin
        for (int s = 0; s < TAG_SLOTS; s++) begin
          if (alloc_slot_r == 3'(s)) begin
            state_r[alloc_die_r][s] <= TS_ISSUED;
            gen_r[alloc_die_r][s]   <= !gen_r[alloc_die_r][s];
          end
        end
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int s = 0; s < TAG_SLOTS; s++) begin
          if (cpl_accept[c] && cpl_local[c][2:0] == 3'(s)) begin
            state_r[{CHANNEL_W'(c), cpl_local[c][LOCAL_W-1:3]}][s] <= TS_DONE;
          end
        end
      end
      if (deliver) begin
        for (int s = 0; s < TAG_SLOTS; s++) begin
          if (deliver_slot == 3'(s)) begin
            state_r[deliver_die][s] <= TS_FREE;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      client_r <= '0;
    end else if (i_bind_valid) begin
      for (int s = 0; s < TAG_SLOTS; s++) begin
        if (i_bind_slot == 3'(s)) begin
          client_r[i_bind_die][s] <= i_bind_client;
        end
      end
    end
  end

  always_comb begin
    for (int d = 0; d < NUM_DIES; d++) begin
      for (int s = 0; s < TAG_SLOTS; s++) begin
        o_slot_free[d][s] = state_r[d][s] == TS_FREE;
        o_slot_gen[d][s]  = gen_r[d][s];
      end
    end
    for (int s = 0; s < TAG_SLOTS; s++) begin
      if (alloc_valid_r && alloc_slot_r == 3'(s)) begin
        o_slot_free[alloc_die_r][s] = 1'b0;
      end
    end
  end

  // checks
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> i_alloc_slot < 3'(TAG_SLOTS) && state_r[i_alloc_die][i_alloc_slot] == TS_FREE
      && !(alloc_valid_r && {alloc_die_r, alloc_slot_r} == {i_alloc_die, i_alloc_slot}));
  a_alloc_applied_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_valid_r |-> state_r[alloc_die_r][alloc_slot_r] == TS_FREE);
  a_bind_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bind_valid |-> i_bind_slot < 3'(TAG_SLOTS) && state_r[i_bind_die][i_bind_slot] == TS_ISSUED);
  a_deliver_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deliver |-> deliver_slot < 3'(TAG_SLOTS) && state_r[deliver_die][deliver_slot] == TS_DONE);
  a_alloc_not_delivered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid && deliver |-> {i_alloc_die, i_alloc_slot} != {deliver_die, deliver_slot});
  a_cpl_ready_out_of_reset :
  assert property (@(posedge i_clk) i_rst_n |-> &o_ch_cpl_ready);
  a_log_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_log_valid |-> i_log_ready);
  a_stray_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (stray & ~cpl_drop) == '0);
  a_drops_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop_count != '0 |-> drop_pending_r <= {DROP_W{1'b1}} - DROP_W'(NUM_CHANNELS));

  for (genvar k = 0; k < NUM_SC; k++) begin : g_done_checks
    a_done_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        d1_valid_r && d1_client_r == SC_W'(k) |-> done_fifo_ready[k]);
    a_done_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_done_valid[k] && !i_done_ready[k] |=> o_done_valid[k] && $stable(
        o_done[k]
    ));
  end

  logic [NUM_DIES-1:0][TAG_SLOTS-1:0] state_unknown;

  always_comb begin
    for (int d = 0; d < NUM_DIES; d++) begin
      for (int s = 0; s < TAG_SLOTS; s++) begin
        state_unknown[d][s] = !(state_r[d][s] inside {TS_FREE, TS_ISSUED, TS_DONE});
      end
    end
  end

  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_unknown == '0);

endmodule
