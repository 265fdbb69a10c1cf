module mft_xlate_result
  import mft_pkg::*;
  import mft_xlate_pkg::*;
#(
    parameter bit MAP_CACHE = 1'b1,
    parameter int unsigned SLOTS = 112,
    parameter int unsigned SEGMENT_BEATS = 128,
    localparam int unsigned LEVEL_W = $clog2(SLOTS) + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // execute stage
    input logic   i_w_fire,
    input logic   i_x_record,
    input logic   i_x_rsp_now,
    input logic   i_x_rsp_at_take,
    input item_t  i_x_item,
    input entry_t i_x_old,
    input entry_t i_x_written,
    input logic   i_x_success,
    input logic   i_x_hidden,
    input logic   i_x_walk_end,
    input logic   i_owe_inc,

    // result queue
    output logic          o_res_fifo_ready,
    output logic          o_res_head_valid,
    output result_entry_t o_res_head,

    // requests accepted, for the order check
    input logic  i_accept,
    input item_t i_accept_item,

    // walk start and probes
    input  logic  i_walk_start,
    input  item_t i_q_item,
    input  logic  i_probe_take,
    output logic  o_probe_valid,
    output beat_t o_probe_beat,
    output logic  o_probe_last,
    output logic  o_walk_busy,
    output logic  o_walk_pending,
    output logic  o_epoch,

    // write responses
    input logic i_owe_dec,
    input logic i_owe_dec_epoch,

    // applied changes
    output logic          o_result_valid,
    input  logic          i_result_ready,
    output xlate_result_t o_result,

    // responses
    output logic       [NUM_XC-1:0] o_xrsp_valid,
    output xlate_rsp_t [NUM_XC-1:0] o_xrsp
);

  // result queue
  result_entry_t res_push_data;
  logic res_push;

  always_comb begin
    res_push_data.rsp_at_take   = i_x_rsp_at_take;
    res_push_data.rec.lba       = i_x_item.lba;
    res_push_data.rec.old_entry = i_x_old;
    res_push_data.rec.new_entry = i_x_written;
    res_push_data.rec.client    = i_x_item.client;
    res_push_data.rec.poisoned  = i_x_hidden;
    res_push_data.rec.cookie    = i_x_item.cookie;
    res_push_data.rec.seq_low   = i_x_item.op == XOP_UPDATE ? i_x_item.expected[SEQ_LOW_W-1:0] : '0;
    res_push_data.rec.walk      = i_x_item.op == XOP_LOOKUP &&
        i_x_item.client == CLIENT_W'(XC_REBUILD);
  end

  assign res_push = i_w_fire && i_x_record;

  mft_fifo #(
      .WIDTH($bits(result_entry_t)),
      .DEPTH(4)
  ) u_result_fifo (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(res_push),
      .o_ready(o_res_fifo_ready),
      .i_data (res_push_data),
      .o_valid(o_res_head_valid),
      .i_ready(i_result_ready),
      .o_data (o_res_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign o_result_valid = o_res_head_valid;
  assign o_result = o_res_head.rec;

  // responses
  logic take_rsp;
  xlate_rsp_t take_payload;
  xlate_rsp_t now_payload;
  xlate_rsp_t walk_payload;
  logic now_rsp;
  logic walk_rsp;
  logic walk_busy_r;
  logic walk_pending_r;
  logic probe_active_r;
  logic epoch_r;
  logic walk_epoch_r;
  logic [CLIENT_W-1:0] walk_client_r;
  logic [XL_COOKIE_W-1:0] walk_cookie_r;
  logic [1:0][LEVEL_W-1:0] owed_r;

  assign take_rsp = o_res_head_valid && i_result_ready && o_res_head.rsp_at_take;
  assign now_rsp  = i_w_fire && i_x_rsp_now;

  always_comb begin
    take_payload.old_entry = o_res_head.rec.old_entry;
    take_payload.success   = 1'b1;
    take_payload.poisoned  = o_res_head.rec.old_entry == ENTRY_POISON;
    take_payload.cookie    = o_res_head.rec.cookie;
    now_payload.old_entry  = i_x_old;
    now_payload.success    = i_x_success;
    now_payload.poisoned   = i_x_old == ENTRY_POISON;
    now_payload.cookie     = i_x_item.cookie;
    walk_payload.old_entry = '0;
    walk_payload.success   = 1'b1;
    walk_payload.poisoned  = 1'b0;
    walk_payload.cookie    = walk_cookie_r;
  end

  // the walk answers once every write owed from before its end has its response
  assign walk_rsp = walk_pending_r && (owed_r[walk_epoch_r] == '0)
      && !(now_rsp && i_x_item.client == walk_client_r)
      && !(o_res_head_valid && o_res_head.rsp_at_take && o_res_head.rec.client == walk_client_r);

  always_comb begin
    for (int c = 0; c < NUM_XC; c++) begin
      o_xrsp_valid[c] = 1'b0;
      o_xrsp[c] = now_payload;
      if (take_rsp && o_res_head.rec.client == CLIENT_W'(c)) begin
        o_xrsp_valid[c] = 1'b1;
        o_xrsp[c] = take_payload;
      end
      if (now_rsp && i_x_item.client == CLIENT_W'(c)) begin
        o_xrsp_valid[c] = 1'b1;
      end
      if (walk_rsp && walk_client_r == CLIENT_W'(c)) begin
        o_xrsp_valid[c] = 1'b1;
        o_xrsp[c] = walk_payload;
      end
    end
  end

  // walk
  beat_t probe_beat_r;
  logic [$clog2(SEGMENT_BEATS+1)-1:0] probe_left_r;

  assign o_probe_valid = probe_active_r;
  assign o_probe_beat  = probe_beat_r;
  assign o_probe_last  = probe_left_r == 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_busy_r <= 1'b0;
      walk_pending_r <= 1'b0;
      probe_active_r <= 1'b0;
      epoch_r <= 1'b0;
    end else begin
      if (i_walk_start) begin
        walk_busy_r <= 1'b1;
        probe_active_r <= MAP_CACHE;
      end
      if (i_probe_take && o_probe_last) begin
        probe_active_r <= 1'b0;
      end
      if (i_w_fire && i_x_walk_end) begin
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
    if (i_walk_start) begin
      walk_client_r <= i_q_item.client;
      walk_cookie_r <= i_q_item.cookie;
      probe_beat_r  <= BEAT_W'(i_q_item.lba) << $clog2(SEGMENT_BEATS);
      probe_left_r  <= ($clog2(SEGMENT_BEATS + 1))'(SEGMENT_BEATS);
    end else if (i_probe_take) begin
      probe_beat_r <= probe_beat_r + 1'b1;
      probe_left_r <= probe_left_r - 1'b1;
    end
    if (i_w_fire && i_x_walk_end) begin
      walk_epoch_r <= epoch_r;
    end
  end

  // writes owed per epoch: a change counts from the moment it is applied until the write that
  // carries it has its good response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        owed_r[e] <= owed_r[e] + LEVEL_W'(i_owe_inc && epoch_r == e[0])
            - LEVEL_W'(i_owe_dec && i_owe_dec_epoch == e[0]);
      end
    end
  end

  // only the address, client and cookie of an item are used here, and acceptance only by checks
  logic unused_items;
  assign unused_items = ^{i_x_item, i_q_item, i_accept, i_accept_item};

  assign o_walk_busy = walk_busy_r;
  assign o_walk_pending = walk_pending_r;
  assign o_epoch = epoch_r;

  // checks
  a_one_response_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        take_rsp && now_rsp && o_res_head.rec.client == i_x_item.client,
        walk_rsp && now_rsp && i_x_item.client == walk_client_r
      }
  ));
  a_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      owed_r[0] <= LEVEL_W'(SLOTS) && owed_r[1] <= LEVEL_W'(SLOTS));
  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && !i_result_ready |=> o_result_valid && $stable(
      o_result
  ));

`ifndef SYNTHESIS
  // Order check on one tracked entry. The entry is taken from a request accepted while nothing
  // of the previous one is in flight and no other request of its bucket (low LBA bits) is in
  // flight, so no earlier request to it can still arrive. Requests to it are numbered at
  // acceptance, must be applied in that order, and their records must leave in that order.
  localparam int unsigned TRACK_DEPTH = 64;
  localparam int unsigned RECORD_DEPTH = 8;
  localparam int unsigned BUCKETS = 256;

  typedef struct packed {
    logic [CLIENT_W-1:0]    client;
    logic [XL_COOKIE_W-1:0] cookie;
  } track_id_t;

  typedef struct packed {
    track_id_t   id;
    int unsigned seq;
  } track_record_t;

  logic track_valid_r;
  logic track_lost_r;
  lba_t track_lba_r;
  int unsigned accepted_r;
  int unsigned applied_r;
  int unsigned left_seq_r;
  logic left_any_r;
  track_id_t track_ring_r[TRACK_DEPTH];
  track_record_t record_ring_r[RECORD_DEPTH];
  int unsigned record_wr_r;
  int unsigned record_rd_r;
  int unsigned in_flight_r[BUCKETS];
  logic any_apply;
  logic bucket_accept;
  logic bucket_done;
  logic bucket_left;
  int unsigned accept_bucket;
  int unsigned done_bucket;
  int unsigned left_bucket;

  logic track_idle;
  logic track_accept;
  logic track_apply;
  logic track_record;
  logic track_leave;
  track_id_t apply_id;
  track_id_t leave_id;
  track_record_t record_head;

  assign track_idle = (accepted_r == applied_r) && (record_wr_r == record_rd_r);
  assign track_accept = i_accept && i_accept_item.op != XOP_WALK && ((track_idle
      && in_flight_r[accept_bucket] == 0)
      || (track_valid_r && i_accept_item.lba == track_lba_r));
  assign any_apply = i_w_fire && (i_x_record || i_x_rsp_now);

  // a request is in flight until it is applied without a record, or until its record leaves
  assign bucket_accept = i_accept && i_accept_item.op != XOP_WALK;
  assign bucket_done = any_apply && !i_x_record;
  assign bucket_left = o_result_valid && i_result_ready;
  assign accept_bucket = i_accept_item.lba % BUCKETS;
  assign done_bucket = i_x_item.lba % BUCKETS;
  assign left_bucket = o_result.lba % BUCKETS;
  assign track_apply = track_valid_r && any_apply && i_x_item.lba == track_lba_r;
  assign track_record = track_apply && i_x_record;
  assign track_leave = track_valid_r && o_result_valid && i_result_ready
      && o_result.lba == track_lba_r;
  assign apply_id = '{client: i_x_item.client, cookie: i_x_item.cookie};
  assign leave_id = '{client: o_result.client, cookie: o_result.cookie};
  assign record_head = record_ring_r[record_rd_r%RECORD_DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_valid_r <= 1'b0;
      track_lost_r <= 1'b0;
      accepted_r <= 0;
      applied_r <= 0;
      record_wr_r <= 0;
      record_rd_r <= 0;
      left_any_r <= 1'b0;
      for (int b = 0; b < BUCKETS; b++) begin
        in_flight_r[b] <= 0;
      end
    end else begin
      // only the buckets that change are written, which keeps the simulator's update queue short
      for (int b = 0; b < BUCKETS; b++) begin
        if ((bucket_accept && accept_bucket == b) || (bucket_done && done_bucket == b)
            || (bucket_left && left_bucket == b)) begin
          in_flight_r[b] <= in_flight_r[b] + ((bucket_accept && accept_bucket == b) ? 1 : 0)
              - ((bucket_done && done_bucket == b) ? 1 : 0)
              - ((bucket_left && left_bucket == b) ? 1 : 0);
        end
      end
      if (track_accept) begin
        track_valid_r <= 1'b1;
        track_lba_r <= i_accept_item.lba;
        accepted_r <= accepted_r + 1;
        track_ring_r[accepted_r%TRACK_DEPTH] <= '{
            client: i_accept_item.client,
            cookie: i_accept_item.cookie
        };
        if (track_idle) begin
          track_lost_r <= 1'b0;
          left_any_r   <= 1'b0;
        end else if (accepted_r - applied_r >= TRACK_DEPTH) begin
          track_lost_r <= 1'b1;
        end
      end
      if (track_apply) begin
        applied_r <= applied_r + 1;
      end
      if (track_record) begin
        record_ring_r[record_wr_r%RECORD_DEPTH] <= '{id: apply_id, seq: applied_r};
        record_wr_r <= record_wr_r + 1;
      end
      if (track_leave) begin
        record_rd_r <= record_rd_r + 1;
        left_seq_r  <= record_head.seq;
        left_any_r  <= 1'b1;
      end
    end
  end

  // no update of one entry passes another
  a_entry_applied_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_apply && !track_lost_r |-> applied_r != accepted_r
      && apply_id == track_ring_r[applied_r%TRACK_DEPTH]);
  a_entry_records_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_leave && !track_lost_r |-> record_wr_r != record_rd_r && leave_id == record_head.id
      && (!left_any_r || record_head.seq > left_seq_r));
  a_entry_records_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      record_wr_r - record_rd_r <= RECORD_DEPTH);
`endif

endmodule
