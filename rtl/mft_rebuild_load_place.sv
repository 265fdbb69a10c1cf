module mft_rebuild_load_place
  import mft_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [AXI_ADDR_W-1:0] i_slot_base,

    // slots at or after the location of their copy
    input  logic        i_entry_valid,
    output logic        o_entry_ready,
    input  logic [21:0] i_entry_beat,
    input  logic [63:0] i_entry_value,

    // slot beat reads, granted in the cycle they are asked for
    output logic        o_read_valid,
    input  logic        i_read_grant,
    output mem_rd_req_t o_read,
    input  logic        i_read_back,
    input  mem_rd_rsp_t i_read_rsp,

    // candidate writes
    output logic                        o_write_valid,
    input  logic                        i_write_ready,
    output mem_wr_req_t                 o_write,
    input  logic                        i_write_back,
    input  logic        [MEM_TAG_W-1:0] i_write_tag,

    output logic o_idle,
    output logic o_error
);

  localparam int unsigned FLIGHT = 16;
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT);
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned BEAT_W = 22;
  localparam int unsigned ORDER_W = 29;
  localparam logic [MEM_TAG_W-1:0] READ_TAG = 8'hA0;
  localparam logic [MEM_TAG_W-1:0] LANE_TAG = 8'h90;

  typedef struct packed {
    logic [BEAT_W-1:0]   beat;
    logic [LANE_W-1:0]   lane;
    logic [63:0]         value;
    logic [FLIGHT_W-1:0] entry;
  } lane_write_t;

  // places in flight, and an entry whose beat is already in flight waits
  logic b_valid_r;
  logic [BEAT_W-1:0] b_beat_r;
  logic [63:0] b_value_r;
  logic read_load;
  logic [FLIGHT-1:0] busy_r;
  logic [BEAT_W-1:0] flight_beat_r[FLIGHT];
  logic [63:0] flight_value_r[FLIGHT];
  logic [FLIGHT-1:0] hazard;
  logic [FLIGHT_W-1:0] free_place;
  logic [FLIGHT-1:0] take_mask;
  logic [FLIGHT-1:0] release_mask;

  assign o_entry_ready = !b_valid_r || read_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (i_entry_valid && o_entry_ready) begin
      b_valid_r <= 1'b1;
    end else if (read_load) begin
      b_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_entry_valid && o_entry_ready) begin
      b_beat_r  <= i_entry_beat;
      b_value_r <= i_entry_value;
    end
  end

  always_comb begin
    for (int f = 0; f < FLIGHT; f++) begin
      hazard[f] = busy_r[f] && flight_beat_r[f] == b_beat_r;
    end
    free_place = '0;
    for (int f = FLIGHT - 1; f >= 0; f--) begin
      if (!busy_r[f]) free_place = FLIGHT_W'(f);
    end
  end

  assign o_read_valid = b_valid_r && !(&busy_r) && hazard == '0;
  assign o_read = '{
          addr: i_slot_base + AXI_ADDR_W'({b_beat_r, 5'h00}),
          tag: READ_TAG | MEM_TAG_W'(free_place)
      };
  assign read_load = o_read_valid && i_read_grant;
  assign take_mask = read_load ? FLIGHT'(1) << free_place : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      busy_r <= (busy_r | take_mask) & ~release_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_load) begin
      flight_beat_r[free_place]  <= b_beat_r;
      flight_value_r[free_place] <= b_value_r;
    end
  end

  // an empty place first, else the newest candidate if the slot is older
  logic r1_valid_r;
  logic r1_ok_r;
  logic [FLIGHT_W-1:0] r1_entry_r;
  logic [AXI_DATA_W-1:0] r1_data_r;
  logic r2_valid_r;
  logic r2_ok_r;
  logic [FLIGHT_W-1:0] r2_entry_r;
  logic [LANES-1:0] r2_empty_r;
  logic [LANES-1:0] r2_older_r;
  logic [LANES-1:0] r2_below_r[LANES];
  logic [ORDER_W-1:0] lane_order[LANES];
  logic [ORDER_W-1:0] r1_new_order;
  logic [LANES-1:0] newest;
  logic [LANE_W-1:0] first_empty;
  logic [LANE_W-1:0] newest_lane;
  logic place_write;
  logic place_drop;
  lane_write_t lane_in;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
      r2_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= i_read_back;
      r2_valid_r <= r1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read_back) begin
      r1_ok_r <= i_read_rsp.resp == AXI_RESP_OKAY;
      r1_entry_r <= i_read_rsp.tag[FLIGHT_W-1:0];
      r1_data_r <= i_read_rsp.data;
    end
  end

  assign r1_new_order = flight_value_r[r1_entry_r][32+:ORDER_W];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_order[l] = r1_data_r[64*l+32+:ORDER_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (r1_valid_r) begin
      r2_ok_r <= r1_ok_r;
      r2_entry_r <= r1_entry_r;
      for (int l = 0; l < LANES; l++) begin
        r2_empty_r[l] <= r1_data_r[64*l+:32] == 32'hFFFF_FFFF;
        r2_older_r[l] <= r1_new_order < lane_order[l];
        for (int m = 0; m < LANES; m++) begin
          r2_below_r[l][m] <= m < l ? lane_order[l] < lane_order[m] :
              lane_order[l] <= lane_order[m];
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      newest[l] = 1'b1;
      for (int m = 0; m < LANES; m++) begin
        if (m != l && r2_below_r[l][m]) newest[l] = 1'b0;
      end
    end
    first_empty = '0;
    newest_lane = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (r2_empty_r[l]) first_empty = LANE_W'(l);
      if (newest[l]) newest_lane = LANE_W'(l);
    end
  end

  assign place_write = r2_valid_r && r2_ok_r && (|r2_empty_r || r2_older_r[newest_lane]);
  assign place_drop = r2_valid_r && !place_write;
  assign lane_in = '{
          beat: flight_beat_r[r2_entry_r],
          lane: |r2_empty_r ? first_empty : newest_lane,
          value: flight_value_r[r2_entry_r],
          entry: r2_entry_r
      };

  // candidate writes wait here, at most one per place in flight
  lane_write_t lane_head;
  logic lane_room;

  mft_fifo #(
      .WIDTH($bits(lane_write_t)),
      .DEPTH(FLIGHT)
  ) u_lane_writes (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(place_write),
      .o_ready(lane_room),
      .i_data (lane_in),
      .o_valid(o_write_valid),
      .i_ready(i_write_ready),
      .o_data (lane_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign o_write = '{
          addr: i_slot_base + AXI_ADDR_W'({lane_head.beat, 5'h00}),
          data: {LANES{lane_head.value}},
          strb: AXI_STRB_W'(8'hFF) << {lane_head.lane, 3'b000},
          tag: LANE_TAG | MEM_TAG_W'(lane_head.entry)
      };

  // places come back at their write response, or at once when nothing is written
  always_comb begin
    release_mask = '0;
    if (place_drop) begin
      release_mask[r2_entry_r] = 1'b1;
    end
    if (i_write_back) begin
      release_mask[i_write_tag[FLIGHT_W-1:0]] = 1'b1;
    end
  end

  assign o_idle  = !b_valid_r && busy_r == '0 && !r1_valid_r && !r2_valid_r && !o_write_valid;
  assign o_error = r2_valid_r && !r2_ok_r;

  logic unused_bits;
  assign unused_bits = ^{i_read_rsp.tag[MEM_TAG_W-1:FLIGHT_W], i_write_tag[MEM_TAG_W-1:FLIGHT_W]};

  // checks
  a_lane_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) place_write |-> lane_room);
  a_release_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (release_mask & ~busy_r) == '0);
  a_read_ours :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_back |-> busy_r[i_read_rsp.tag[FLIGHT_W-1:0]]);
  a_write_back_ours :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_back |-> i_write_tag[MEM_TAG_W-1:FLIGHT_W] == LANE_TAG[MEM_TAG_W-1:FLIGHT_W]);

endmodule
