module mft_sched_issue
  import mft_pkg::*;
#(
    parameter int CH_DEPTH = 4
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [EPOCH_W-1:0] i_epoch,

    // list and tag slot state
    input logic [NUM_DIES-1:0][NUM_CLASSES-1:0]      i_nonempty,
    input logic [NUM_DIES-1:0][NUM_CLASSES-1:0]      i_busy,
    input logic [NUM_DIES-1:0][NUM_CLASSES-1:0]      i_aged,
    input logic [NUM_DIES-1:0][NUM_CLASSES-1:0][1:0] i_head_op,
    input logic [NUM_DIES-1:0][            4:0]      i_slot_free,
    input logic [NUM_DIES-1:0][            4:0]      i_slot_gen,

    // dequeue request and tag slot allocation
    output logic          o_deq_valid,
    input  logic          i_deq_ready,
    output die_id_t       o_deq_die,
    output logic    [2:0] o_deq_cls,
    output logic    [2:0] o_deq_slot,

    // dequeued job
    input logic             i_out_valid,
    input sched_job_t       i_out_job,
    input logic       [SC_W-1:0] i_out_client,
    input logic       [2:0] i_out_slot,

    // tag binding
    output logic                      o_bind_valid,
    output die_id_t                   o_bind_die,
    output logic    [            2:0] o_bind_slot,
    output logic    [       SC_W-1:0] o_bind_client,
    output logic    [            1:0] o_bind_op,
    output logic    [SCHED_CTX_W-1:0] o_bind_ctx,
    output ppa_t                      o_bind_ppa,

    // group stream
    output logic     o_grp_req_valid,
    input  logic     i_grp_req_ready,
    output group_t   o_grp_req,
    input  logic     i_slot_valid,
    output logic     o_slot_ready,
    input  slot_op_t i_slot,

    // channel operations
    output logic   [NUM_CHANNELS-1:0] o_ch_op_valid,
    input  logic   [NUM_CHANNELS-1:0] i_ch_op_ready,
    output ch_op_t [NUM_CHANNELS-1:0] o_ch_op
);

  localparam int CH_COUNT_W = $clog2(CH_DEPTH + 1);
  localparam int TAG_INDEX_W = OP_TAG_W - EPOCH_W - 1;

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_REQ   = 2'd1,
    ST_SLOTS = 2'd2
  } stream_state_e;

  function automatic logic head_fits(input logic [1:0] op, input logic [4:0] free,
                                     input logic streaming);
    logic fits;
    case (op)
      NOP_READ, NOP_READ_OOB: fits = |free[4:1];
      NOP_PROGRAM: fits = free[0] && !streaming;
      default: fits = free[0];
    endcase
    return fits;
  endfunction

  function automatic logic is_read(input logic [1:0] op);
    return op == NOP_READ || op == NOP_READ_OOB;
  endfunction

  // per-channel state
  logic [NUM_CHANNELS-1:0] prog_active_r;
  logic [NUM_CHANNELS-1:0][CH_COUNT_W-1:0] pending_r;
  logic [NUM_CHANNELS-1:0][CH_COUNT_W-1:0] ch_count;
  logic [NUM_CHANNELS-1:0] ch_fifo_ready;
  logic [NUM_CHANNELS-1:0] unused_ch_empty;
  logic [NUM_CHANNELS-1:0] unused_ch_full;
  logic [NUM_CHANNELS-1:0] ch_push;
  ch_op_t [NUM_CHANNELS-1:0] ch_push_op;
  logic [NUM_CHANNELS-1:0] channel_ok;
  logic stream_busy;

  // stage 1: one candidate per channel
  logic [NUM_DIES-1:0][NUM_CLASSES-1:0] fits_now;
  logic [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] die_req;
  logic [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0][2:0] die_cls;
  logic [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0][NUM_CLASSES-1:0] die_choice;
  logic [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] die_gnt;
  logic [NUM_CHANNELS-1:0][DIE_W-1:0] die_idx;
  logic [NUM_CHANNELS-1:0] cand_valid_r;
  logic [NUM_CHANNELS-1:0][DIE_W-1:0] cand_die_r;
  logic [NUM_CHANNELS-1:0][2:0] cand_cls_r;
  logic [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] cand_die_sel_r;
  logic [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0][NUM_CLASSES-1:0] cand_sel_r;

  // stage 2: one winner
  logic [NUM_CHANNELS-1:0] cand_ok;
  logic [NUM_CHANNELS-1:0][1:0] cand_op;
  logic [NUM_CHANNELS-1:0][4:0] cand_free;
  logic [NUM_CHANNELS-1:0][2:0] cand_slot;
  logic [NUM_CHANNELS-1:0] cand_program;
  logic [NUM_CHANNELS-1:0] channel_gnt;
  logic [CHANNEL_W-1:0] channel_idx;
  logic commit;
  logic commit_program;

  // stage 3: dequeued job
  die_id_t out_die;
  op_tag_t out_tag;
  ch_op_t out_op;
  logic out_program;
  logic [2:0] unused_out_cls;

  // group stream
  stream_state_e stream_state_r;
  logic [CHANNEL_W-1:0] stream_channel_r;
  op_tag_t stream_tag_r;
  group_t stream_group_r;
  logic slot_take;
  ch_op_t slot_op;

  // A commit comes at the end of the picker's path, so it reaches the channel counts and the
  // program flags from a register a cycle later, and is counted from that register meanwhile.
  logic commit_r;
  logic commit_program_r;
  logic [CHANNEL_W-1:0] commit_channel_r;
  logic [NUM_CHANNELS-1:0] prog_active;
  logic [NUM_CHANNELS-1:0] read_landing;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      prog_active[c] = prog_active_r[c]
          || (commit_r && commit_program_r && commit_channel_r == CHANNEL_W'(c));
      read_landing[c] = commit_r && !commit_program_r && commit_channel_r == CHANNEL_W'(c);
    end
  end

  // A program commit lands on exactly one channel, so the stream flag needs no channel decode.
  assign stream_busy = (prog_active_r != '0) || (commit_r && commit_program_r);

  // room with and without a landing read, both summed from registers
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      logic [CH_COUNT_W:0] queued;
      queued = {1'b0, ch_count[c]} + {1'b0, pending_r[c]};
      channel_ok[c] = !prog_active[c] && (read_landing[c] ?
          queued < (CH_COUNT_W + 1)'(CH_DEPTH - 1) : queued < (CH_COUNT_W + 1)'(CH_DEPTH));
    end
  end

  // heads that fit now
  always_comb begin
    for (int die = 0; die < NUM_DIES; die++) begin
      for (int k = 0; k < NUM_CLASSES; k++) begin
        fits_now[die][k] = i_nonempty[die][k] && !i_busy[die][k] &&
            head_fits(i_head_op[die][k], i_slot_free[die], stream_busy);
      end
    end
  end

  // class choice: aged heads first, each group in class order
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int d = 0; d < DIES_PER_CHANNEL; d++) begin
        logic [NUM_CLASSES-1:0] fits;
        logic [NUM_CLASSES-1:0] choice;
        int die;
        die = c * DIES_PER_CHANNEL + d;
        fits = fits_now[die];
        choice = ((fits & i_aged[die]) != '0) ? (fits & i_aged[die]) : fits;
        die_cls[c][d] = '0;
        die_choice[c][d] = '0;
        for (int k = NUM_CLASSES - 1; k >= 0; k--) begin
          if (choice[k]) begin
            die_cls[c][d] = 3'(k);
            die_choice[c][d] = '0;
            die_choice[c][d][k] = 1'b1;
          end
        end
        die_req[c][d] = fits != '0;
      end
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_die_arb
    mft_rr_arb #(
        .N(DIES_PER_CHANNEL)
    ) u_die_arb (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (die_req[c]),
        .i_advance(commit && channel_gnt[c]),
        .o_gnt    (die_gnt[c]),
        .o_gnt_idx(die_idx[c])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        cand_valid_r[c] <= (die_req[c] != '0) && channel_ok[c];
      end
    end
  end

  // The candidate is also kept as one-hot die and list selects, so that stage 2 reads the
  // current list state with and-or trees instead of muxes decoded from the index.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      cand_die_r[c] <= die_idx[c];
      cand_cls_r[c] <= die_cls[c][die_idx[c]];
      cand_die_sel_r[c] <= die_gnt[c];
      for (int d = 0; d < DIES_PER_CHANNEL; d++) begin
        cand_sel_r[c][d] <= die_gnt[c][d] ? die_choice[c][d] : '0;
      end
    end
  end

  // stage 2: the registered candidate is checked again against current state
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      logic fits;
      fits = 1'b0;
      cand_op[c] = '0;
      cand_free[c] = '0;
      for (int d = 0; d < DIES_PER_CHANNEL; d++) begin
        int die;
        die = c * DIES_PER_CHANNEL + d;
        fits = fits || ((fits_now[die] & cand_sel_r[c][d]) != '0);
        for (int k = 0; k < NUM_CLASSES; k++) begin
          cand_op[c] = cand_op[c] | (i_head_op[die][k] & {2{cand_sel_r[c][d][k]}});
        end
        cand_free[c] = cand_free[c] | (i_slot_free[die] & {5{cand_die_sel_r[c][d]}});
      end
      cand_ok[c] = cand_valid_r[c] && channel_ok[c] && fits;
    end
  end

  // lowest free read slot, or slot 0 for a program or erase
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      cand_program[c] = cand_op[c] == NOP_PROGRAM;
      cand_slot[c] = 3'd0;
      if (is_read(cand_op[c])) begin
        for (int s = 4; s >= 1; s--) begin
          if (cand_free[c][s]) begin
            cand_slot[c] = 3'(s);
          end
        end
      end
    end
  end

  mft_rr_arb #(
      .N(NUM_CHANNELS)
  ) u_channel_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (cand_ok),
      .i_advance(commit),
      .o_gnt    (channel_gnt),
      .o_gnt_idx(channel_idx)
  );

  // winner by the one-hot grant
  always_comb begin
    logic [DIE_W-1:0] die;
    die = '0;
    o_deq_cls = '0;
    o_deq_slot = '0;
    commit_program = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      die = die | (cand_die_r[c] & {DIE_W{channel_gnt[c]}});
      o_deq_cls = o_deq_cls | (cand_cls_r[c] & {3{channel_gnt[c]}});
      o_deq_slot = o_deq_slot | (cand_slot[c] & {3{channel_gnt[c]}});
      commit_program = commit_program | (cand_program[c] & channel_gnt[c]);
    end
    o_deq_die = {channel_idx, die};
  end

  assign o_deq_valid = cand_ok != '0;
  assign commit = o_deq_valid && i_deq_ready;

  // stage 3: bind the tag and queue the operation
  assign out_die = {i_out_job.ppa.channel, i_out_job.ppa.die};
  assign out_program = i_out_job.op == NOP_PROGRAM;
  assign unused_out_cls = i_out_job.cls;

  always_comb begin
    out_tag.epoch = i_epoch;
    out_tag.generation = 1'b0;
    for (int s = 0; s < 5; s++) begin
      if (i_out_slot == 3'(s)) begin
        out_tag.generation = i_slot_gen[out_die][s];
      end
    end
    out_tag.index = TAG_INDEX_W'({out_die, i_out_slot});

    out_op.op = i_out_job.op;
    out_op.ppa = i_out_job.ppa;
    if (i_out_job.op == NOP_ERASE) begin
      out_op.ppa.page = '0;
      out_op.ppa.slot = '0;
    end
    out_op.handle = (i_out_job.op == NOP_READ) ? i_out_job.handle : '0;
    out_op.oob = '0;
    out_op.last = 1'b1;
    out_op.pad = 1'b0;
    out_op.tag = out_tag;
  end

  assign o_bind_valid = i_out_valid;
  assign o_bind_die = out_die;
  assign o_bind_slot = i_out_slot;
  assign o_bind_client = i_out_client;
  assign o_bind_op = i_out_job.op;
  assign o_bind_ctx = i_out_job.ctx;
  assign o_bind_ppa = i_out_job.ppa;

  // group stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_state_r <= ST_IDLE;
    end else begin
      case (stream_state_r)
        ST_IDLE: begin
          if (i_out_valid && out_program) begin
            stream_state_r <= ST_REQ;
          end
        end
        ST_REQ: begin
          if (i_grp_req_ready) begin
            stream_state_r <= ST_SLOTS;
          end
        end
        ST_SLOTS: begin
          if (slot_take && i_slot.last) begin
            stream_state_r <= ST_IDLE;
          end
        end
        default: stream_state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_out_valid && out_program) begin
      stream_channel_r <= i_out_job.ppa.channel;
      stream_tag_r <= out_tag;
      stream_group_r <= i_out_job.group;
    end
  end

  assign o_grp_req_valid = stream_state_r == ST_REQ;
  assign o_grp_req = stream_group_r;
  assign o_slot_ready = (stream_state_r == ST_SLOTS) && ch_fifo_ready[stream_channel_r];
  assign slot_take = i_slot_valid && o_slot_ready;

  always_comb begin
    slot_op.op = NOP_PROGRAM;
    slot_op.ppa = i_slot.ppa;
    slot_op.handle = i_slot.handle;
    slot_op.oob = i_slot.oob;
    slot_op.last = i_slot.last;
    slot_op.pad = i_slot.pad;
    slot_op.tag = stream_tag_r;
  end

  // channel queues
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      ch_push[c] = 1'b0;
      ch_push_op[c] = out_op;
      if (slot_take && stream_channel_r == CHANNEL_W'(c)) begin
        ch_push[c] = 1'b1;
        ch_push_op[c] = slot_op;
      end else if (i_out_valid && !out_program && i_out_job.ppa.channel == CHANNEL_W'(c)) begin
        ch_push[c] = 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    mft_fifo #(
        .WIDTH($bits(ch_op_t)),
        .DEPTH(CH_DEPTH)
    ) u_op_fifo (
        .i_clk  (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid(ch_push[c]),
        .o_ready(ch_fifo_ready[c]),
        .i_data (ch_push_op[c]),
        .o_valid(o_ch_op_valid[c]),
        .i_ready(i_ch_op_ready[c]),
        .o_data (o_ch_op[c]),
        .o_count(ch_count[c]),
        .o_empty(unused_ch_empty[c]),
        .o_full (unused_ch_full[c])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_r <= 1'b0;
    end else begin
      commit_r <= commit;
    end
  end

  always_ff @(posedge i_clk) begin
    commit_program_r <= commit_program;
    commit_channel_r <= channel_idx;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prog_active_r <= '0;
      pending_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (commit_r && commit_program_r && commit_channel_r == CHANNEL_W'(c)) begin
          prog_active_r[c] <= 1'b1;
        end else if (slot_take && i_slot.last && stream_channel_r == CHANNEL_W'(c)) begin
          prog_active_r[c] <= 1'b0;
        end
        pending_r[c] <= pending_r[c]
            + CH_COUNT_W'(read_landing[c])
            - CH_COUNT_W'(i_out_valid && !out_program && i_out_job.ppa.channel == CHANNEL_W'(c));
      end
    end
  end

  // checks
  a_stream_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stream_busy == (prog_active != '0));
  a_one_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(prog_active));
  a_stream_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stream_state_r != ST_IDLE |-> prog_active_r[stream_channel_r]);
  a_program_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_valid && out_program |-> stream_state_r == ST_IDLE);
  a_program_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_valid |-> (i_out_slot == 3'd0) == !is_read(
      i_out_job.op
  ));
  a_no_op_inside_program :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_valid && !out_program && stream_state_r != ST_IDLE
      |-> i_out_job.ppa.channel != stream_channel_r);
  a_slot_only_streaming :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot_ready |-> stream_state_r == ST_SLOTS);
  a_grp_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grp_req_valid && !i_grp_req_ready |=> o_grp_req_valid && $stable(
      o_grp_req
  ));
  a_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_valid && !o_slot_ready |=> i_slot_valid && $stable(
      i_slot
  ));
  a_deq_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_deq_valid |-> i_slot_free[o_deq_die][o_deq_slot]);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel_checks
    a_push_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ch_push[c] |-> ch_fifo_ready[c]);
    a_pending_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        {1'b0, ch_count[c]} + {1'b0, pending_r[c]} <= (CH_COUNT_W + 1)'(CH_DEPTH));
    a_cand_select :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $onehot0(cand_sel_r[c]) && (!cand_valid_r[c] || cand_sel_r[c][cand_die_r[c]][cand_cls_r[c]]
        && cand_die_sel_r[c][cand_die_r[c]]));
    a_op_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ch_op_valid[c] && !i_ch_op_ready[c] |=> o_ch_op_valid[c] && $stable(
        o_ch_op[c]
    ));
  end

endmodule
