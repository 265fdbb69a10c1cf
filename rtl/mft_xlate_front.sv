module mft_xlate_front
  import mft_pkg::*;
  import mft_xlate_pkg::*;
#(
    parameter int unsigned SLOTS = 112,
    localparam int unsigned SLOT_IDX_W = $clog2(SLOTS)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [AXI_ADDR_W-1:0] i_table_base,

    // client requests
    input  logic       [NUM_XC-1:0] i_xreq_valid,
    output logic       [NUM_XC-1:0] o_xreq_ready,
    input  xlate_req_t [NUM_XC-1:0] i_xreq,
    output logic                    o_in_valid,
    output logic                    o_accept,
    output item_t                   o_accept_item,

    // cache fills and walk probes
    input  logic                   i_fill_valid,
    input  logic  [SLOT_IDX_W-1:0] i_fill_slot,
    output logic                   o_fill_pop,
    input  logic                   i_probe_valid,
    input  beat_t                  i_probe_beat,
    input  logic                   i_probe_last,
    output logic                   o_probe_take,
    input  logic                   i_walk_busy,

    // slot table and its events in this cycle
    input logic  [     SLOTS-1:0] i_slot_valid,
    input beat_t [     SLOTS-1:0] i_slot_beat,
    input logic                   i_ev_free,
    input logic  [SLOT_IDX_W-1:0] i_ev_free_slot,
    input logic                   i_ev_assign,
    input logic  [SLOT_IDX_W-1:0] i_ev_assign_slot,
    input beat_t                  i_ev_beat,

    // decision stage input register
    output beat_t                   o_front_beat,
    output logic                    o_q_load,
    input  logic                    i_q_take,
    input  logic                    i_q_displace,
    output logic                    o_q_valid,
    output front_e                  o_q_kind,
    output item_t                   o_q_item,
    output beat_t                   o_q_beat,
    output logic   [SLOT_IDX_W-1:0] o_q_fill_slot,
    output logic                    o_q_probe_last,
    output logic   [     SLOTS-1:0] o_q_match,
    output logic   [AXI_ADDR_W-1:0] o_q_addr
);

  typedef logic [SLOT_IDX_W-1:0] slot_t;

  // client arbitration
  logic [NUM_XC-1:0] arb_gnt;
  logic [CLIENT_W-1:0] arb_idx;
  logic in_ready;
  logic in_push;
  item_t in_item;

  mft_rr_arb #(
      .N(NUM_XC)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_xreq_valid),
      .i_advance(in_push),
      .o_gnt    (arb_gnt),
      .o_gnt_idx(arb_idx)
  );

  assign in_push = in_ready && (i_xreq_valid != '0);
  assign o_xreq_ready = in_ready ? arb_gnt : '0;
  assign o_accept = in_push;
  assign o_accept_item = in_item;

  always_comb begin
    in_item.op        = i_xreq[arb_idx].op;
    in_item.lba       = i_xreq[arb_idx].lba;
    in_item.new_entry = i_xreq[arb_idx].new_entry;
    in_item.expected  = i_xreq[arb_idx].expected;
    in_item.cookie    = i_xreq[arb_idx].cookie;
    in_item.client    = arb_idx;
  end

  logic  in_pop;
  item_t in_head;

  mft_fifo #(
      .WIDTH($bits(item_t)),
      .DEPTH(2)
  ) u_in_fifo (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(in_push),
      .o_ready(in_ready),
      .i_data (in_item),
      .o_valid(o_in_valid),
      .i_ready(in_pop),
      .o_data (in_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // item put aside by a fill
  logic   park_valid_r;
  front_e park_kind_r;
  item_t  park_item_r;
  beat_t  park_beat_r;
  logic   park_probe_last_r;
  logic   park_take;

  // front mux: cache fills, the item put aside, walk probes and client requests
  logic   front_valid;
  front_e front_kind;
  item_t  front_item;
  slot_t  front_slot;
  logic   front_probe_last;
  logic   front_take;
  logic   walk_waits;

  always_comb begin
    front_valid      = 1'b0;
    front_kind       = F_REQUEST;
    front_item       = in_head;
    o_front_beat     = in_head.lba[LBA_W-1:3];
    front_slot       = i_fill_slot;
    front_probe_last = i_probe_last;
    if (i_fill_valid) begin
      front_valid  = 1'b1;
      front_kind   = F_FILL;
      o_front_beat = i_slot_beat[i_fill_slot];
    end else if (park_valid_r) begin
      front_valid      = 1'b1;
      front_kind       = park_kind_r;
      front_item       = park_item_r;
      o_front_beat     = park_beat_r;
      front_probe_last = park_probe_last_r;
    end else if (i_probe_valid) begin
      front_valid  = 1'b1;
      front_kind   = F_PROBE;
      o_front_beat = i_probe_beat;
    end else if (o_in_valid && !walk_waits) begin
      front_valid = 1'b1;
    end
  end

  assign in_pop = front_take && !i_fill_valid && !park_valid_r && !i_probe_valid;
  assign o_fill_pop = front_take && i_fill_valid;
  assign park_take = front_take && !i_fill_valid && park_valid_r;
  assign o_probe_take = front_take && !i_fill_valid && !park_valid_r && i_probe_valid;

  // decision stage input register
  logic q_valid_r;
  front_e q_kind_r;
  item_t q_item_r;
  beat_t q_beat_r;
  slot_t q_fill_slot_r;
  logic q_probe_last_r;
  logic [SLOTS-1:0] q_match_r;

  assign o_q_load   = !q_valid_r || i_q_take || i_q_displace;
  assign front_take = front_valid && o_q_load;

  // The item put aside goes back in ahead of later probes and requests, so neither the order of
  // requests nor the end of a walk moves. Its match vector and set are read again on the way.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_valid_r <= 1'b0;
    end else if (i_q_displace) begin
      park_valid_r <= 1'b1;
    end else if (park_take) begin
      park_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_q_displace) begin
      park_kind_r       <= q_kind_r;
      park_item_r       <= q_item_r;
      park_beat_r       <= q_beat_r;
      park_probe_last_r <= q_probe_last_r;
    end
  end

  // A later walk stays in the input FIFO while a walk runs or sits in the decision stage,
  // because the running walk's probes come through this stage and must find it free.
  assign walk_waits = in_head.op == XOP_WALK &&
      (i_walk_busy || (q_valid_r && q_kind_r == F_REQUEST && q_item_r.op == XOP_WALK));

  logic [SLOTS-1:0] front_match;
  logic [SLOTS-1:0] q_match_kept;

  // The match vectors are kept exact across slot table events, so the decision never sees a
  // slot freed or assigned since its compare.
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      front_match[i]  = i_slot_valid[i] && (i_slot_beat[i] == o_front_beat);
      q_match_kept[i] = q_match_r[i];
      if (i_ev_free && (i_ev_free_slot == slot_t'(i))) begin
        front_match[i]  = 1'b0;
        q_match_kept[i] = 1'b0;
      end
      if (i_ev_assign && (i_ev_assign_slot == slot_t'(i))) begin
        front_match[i]  = o_front_beat == i_ev_beat;
        q_match_kept[i] = q_beat_r == i_ev_beat;
      end
    end
  end

  // The match vector is reset with the valid bit, because in the reset cycle it would be loaded
  // from slot state that is not reset yet.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_valid_r <= 1'b0;
      q_match_r <= '0;
    end else if (o_q_load) begin
      q_valid_r <= front_valid;
      q_match_r <= front_match;
    end else begin
      q_match_r <= q_match_kept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_q_load) begin
      q_kind_r       <= front_kind;
      q_item_r       <= front_item;
      q_beat_r       <= o_front_beat;
      q_fill_slot_r  <= front_slot;
      q_probe_last_r <= front_probe_last;
    end
  end

  assign o_q_valid = q_valid_r;
  assign o_q_kind = q_kind_r;
  assign o_q_item = q_item_r;
  assign o_q_beat = q_beat_r;
  assign o_q_fill_slot = q_fill_slot_r;
  assign o_q_probe_last = q_probe_last_r;
  assign o_q_match = q_match_r;

  // The address is summed behind the register, because the beat is chosen late in the cycle
  // and only the read request queue takes the address.
  assign o_q_addr = beat_address(q_beat_r, i_table_base);

  // checks
  a_one_slot_per_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_valid_r |-> $onehot0(q_match_r));
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_xreq_ready));
  a_walk_behind_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      q_valid_r && q_kind_r == F_REQUEST && q_item_r.op == XOP_WALK && i_q_take |=>
      !(q_valid_r && q_kind_r == F_REQUEST && q_item_r.op == XOP_WALK));
  a_front_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {in_pop, o_fill_pop, park_take, o_probe_take}
  ));
  a_displace_by_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_q_displace |-> i_fill_valid && q_valid_r && q_kind_r != F_FILL && !park_valid_r);
  // an item put aside waits only behind fills
  a_park_behind_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      park_valid_r |-> q_valid_r && q_kind_r == F_FILL);

endmodule
