module mft_rebuild_load_slots
  import mft_pkg::*;
  import mft_journal_ckpt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // tables and limits from the load
    input logic                  i_clear,
    input logic                  i_run,
    input logic                  i_pairs_open,
    input logic [AXI_ADDR_W-1:0] i_segment_base,
    input logic [AXI_ADDR_W-1:0] i_slot_base,
    input logic [          21:0] i_table_pages,
    input logic [          16:0] i_segments,
    input logic [           8:0] i_remap_pages,

    // trusted checkpoint slots of the chain read
    input  logic        i_slot_valid,
    output logic        o_slot_ready,
    input  ppa_t        i_slot_ppa,
    input  lba_t        i_slot_tag,
    input  meta_order_t i_slot_order,

    // pairs of the record pass
    input  logic       i_pair_valid,
    output logic       o_pair_ready,
    input  ckpt_pair_t i_pair,

    // snapshot locations, all ones when none
    output ppa_t o_sbt_location,
    output ppa_t o_remap_location,
    output logic o_idle,
    output logic o_error,

    // slot beat reads
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,

    // candidate and pair writes
    output logic        o_mem_wr_req_valid,
    input  logic        i_mem_wr_req_ready,
    output mem_wr_req_t o_mem_wr_req,
    input  logic        i_mem_wr_rsp_valid,
    input  mem_wr_rsp_t i_mem_wr_rsp
);

  localparam int unsigned FLIGHT = 16;
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT);
  localparam int unsigned PAIR_FLIGHT = 4;
  localparam int unsigned PAIR_W = $clog2(PAIR_FLIGHT);
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned BEAT_W = 22;
  localparam int unsigned ORDER_W = 29;
  localparam int unsigned TABLE_BEAT = 260;
  localparam int unsigned REMAP_BEAT = 4;
  localparam logic [MEM_TAG_W-1:0] READ_TAG = 8'hA0;
  localparam logic [MEM_TAG_W-1:0] PAIR_TAG = 8'h84;
  localparam logic [MEM_TAG_W-1:0] LANE_TAG = 8'h90;

  typedef struct packed {
    logic [BEAT_W-1:0]   beat;
    logic [LANE_W-1:0]   lane;
    logic [63:0]         value;
    logic [FLIGHT_W-1:0] entry;
  } lane_write_t;

  // slot intake
  logic a_valid_r;
  logic a_keep_r;
  logic [BEAT_W-1:0] a_beat_r;
  logic [63:0] a_value_r;
  logic b_valid_r;
  logic b_keep_r;
  logic [BEAT_W-1:0] b_beat_r;
  logic [63:0] b_value_r;
  logic b_leave;
  logic a_move;
  logic slot_take;
  logic [11:0] wordline_pages;
  logic [1:0] sub_page;
  logic [ORDER_W-1:0] slot_order;
  logic [3:0] tag_kind;
  logic [27:0] tag_page;
  logic tag_keep;
  logic [BEAT_W-1:0] tag_beat;

  assign o_slot_ready = i_run && !(a_valid_r && b_valid_r);
  assign slot_take = i_slot_valid && o_slot_ready;

  assign wordline_pages = {2'b00, i_slot_order.wordline} + {1'b0, i_slot_order.wordline, 1'b0};
  assign sub_page = 2'(12'(i_slot_order.page) - wordline_pages);
  assign slot_order = {
    i_slot_order.place,
    i_slot_order.wordline,
    i_slot_order.die,
    i_slot_order.channel,
    sub_page,
    i_slot_order.plane,
    i_slot_order.slot
  };

  assign tag_kind = i_slot_tag[31:28];
  assign tag_page = i_slot_tag[27:0];

  always_comb begin
    tag_keep = 1'b0;
    tag_beat = BEAT_W'(TABLE_BEAT) + BEAT_W'(tag_page);
    case (tag_kind)
      TAG_TABLE: begin
        tag_keep = tag_page < 28'(i_table_pages);
      end
      TAG_SB_TABLE: begin
        tag_keep = tag_page < 28'd4;
        tag_beat = BEAT_W'(tag_page[1:0]);
      end
      TAG_REMAP: begin
        tag_keep = tag_page < 28'(i_remap_pages);
        tag_beat = BEAT_W'(REMAP_BEAT) + BEAT_W'(tag_page[7:0]);
      end
      default: begin
        tag_keep = 1'b0;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
    end else begin
      if (slot_take) begin
        a_valid_r <= 1'b1;
      end else if (a_move) begin
        a_valid_r <= 1'b0;
      end
      if (a_move) begin
        b_valid_r <= 1'b1;
      end else if (b_leave) begin
        b_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_take) begin
      a_keep_r  <= tag_keep;
      a_beat_r  <= tag_beat;
      a_value_r <= {3'b000, slot_order, i_slot_ppa};
    end
    if (a_move) begin
      b_keep_r  <= a_keep_r;
      b_beat_r  <= a_beat_r;
      b_value_r <= a_value_r;
    end
  end

  // places in flight, and a slot whose beat is already in flight waits
  logic [FLIGHT-1:0] busy_r;
  logic [BEAT_W-1:0] flight_beat_r[FLIGHT];
  logic [63:0] flight_value_r[FLIGHT];
  logic [FLIGHT-1:0] hazard;
  logic [FLIGHT_W-1:0] free_place;
  logic read_load;
  logic rq_valid_r;
  logic [FLIGHT-1:0] take_mask;
  logic [FLIGHT-1:0] release_mask;

  always_comb begin
    for (int f = 0; f < FLIGHT; f++) begin
      hazard[f] = busy_r[f] && flight_beat_r[f] == b_beat_r;
    end
    free_place = '0;
    for (int f = FLIGHT - 1; f >= 0; f--) begin
      if (!busy_r[f]) free_place = FLIGHT_W'(f);
    end
  end

  assign read_load = b_valid_r && b_keep_r && !(&busy_r) && hazard == '0 &&
      (!rq_valid_r || i_mem_rd_req_ready);
  assign b_leave = b_valid_r && (!b_keep_r || read_load);
  assign a_move = a_valid_r && (!b_valid_r || b_leave);
  assign take_mask = read_load ? FLIGHT'(1) << free_place : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      rq_valid_r <= 1'b0;
    end else begin
      busy_r <= (busy_r | take_mask) & ~release_mask;
      if (read_load) begin
        rq_valid_r <= 1'b1;
      end else if (i_mem_rd_req_ready) begin
        rq_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_load) begin
      flight_beat_r[free_place] <= b_beat_r;
      flight_value_r[free_place] <= b_value_r;
      o_mem_rd_req <= '{
          addr: i_slot_base + AXI_ADDR_W'({b_beat_r, 5'h00}),
          tag: READ_TAG | MEM_TAG_W'(free_place)
      };
    end
  end

  assign o_mem_rd_req_valid = rq_valid_r;

  // an empty place first, else the oldest candidate if the slot is newer
  logic r1_valid_r;
  logic r1_ok_r;
  logic [FLIGHT_W-1:0] r1_entry_r;
  logic [AXI_DATA_W-1:0] r1_data_r;
  logic r2_valid_r;
  logic r2_ok_r;
  logic [FLIGHT_W-1:0] r2_entry_r;
  logic [LANES-1:0] r2_empty_r;
  logic [LANES-1:0] r2_newer_r;
  logic [LANES-1:0] r2_below_r[LANES];
  logic [ORDER_W-1:0] lane_order[LANES];
  logic [ORDER_W-1:0] r1_new_order;
  logic [LANES-1:0] oldest;
  logic [LANE_W-1:0] first_empty;
  logic [LANE_W-1:0] oldest_lane;
  logic place_write;
  logic place_drop;
  lane_write_t lane_in;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
      r2_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= i_mem_rd_rsp_valid;
      r2_valid_r <= r1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mem_rd_rsp_valid) begin
      r1_ok_r <= i_mem_rd_rsp.resp == AXI_RESP_OKAY;
      r1_entry_r <= i_mem_rd_rsp.tag[FLIGHT_W-1:0];
      r1_data_r <= i_mem_rd_rsp.data;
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
        r2_newer_r[l] <= r1_new_order > lane_order[l];
        for (int m = 0; m < LANES; m++) begin
          r2_below_r[l][m] <= m < l ? lane_order[l] < lane_order[m] :
              lane_order[l] <= lane_order[m];
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      oldest[l] = 1'b1;
      for (int m = 0; m < LANES; m++) begin
        if (m != l && !r2_below_r[l][m]) oldest[l] = 1'b0;
      end
    end
    first_empty = '0;
    oldest_lane = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (r2_empty_r[l]) first_empty = LANE_W'(l);
      if (oldest[l]) oldest_lane = LANE_W'(l);
    end
  end

  assign place_write = r2_valid_r && r2_ok_r && (|r2_empty_r || r2_newer_r[oldest_lane]);
  assign place_drop = r2_valid_r && !place_write;
  assign lane_in = '{
          beat: flight_beat_r[r2_entry_r],
          lane: |r2_empty_r ? first_empty : oldest_lane,
          value: flight_value_r[r2_entry_r],
          entry: r2_entry_r
      };

  // candidate writes wait here, at most one per place in flight
  lane_write_t lane_head;
  logic lane_valid;
  logic lane_pop;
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
      .o_valid(lane_valid),
      .i_ready(lane_pop),
      .o_data (lane_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // snapshot locations in registers, segment locations in the segment table
  logic p_valid_r;
  ckpt_pair_t p_r;
  logic p_table;
  logic p_outside;
  logic [PAIR_FLIGHT-1:0] pair_busy_r;
  logic [SEGMENT_W-1:0] pair_segment_r[PAIR_FLIGHT];
  logic [PAIR_FLIGHT-1:0] pair_hazard;
  logic [PAIR_W-1:0] pair_place;
  logic pair_load;
  logic p_leave;
  logic wq_free;
  logic wq_valid_r;
  logic [PAIR_FLIGHT-1:0] pair_take_mask;
  logic [PAIR_FLIGHT-1:0] pair_release_mask;
  ppa_t sbt_location_r;
  ppa_t remap_location_r;

  assign o_pair_ready = i_pairs_open && !p_valid_r;
  assign p_table = p_r.segment != SEGMENT_SB_TABLE && p_r.segment != SEGMENT_REMAP;
  assign p_outside = p_table && 17'(p_r.segment) >= i_segments;

  always_comb begin
    for (int f = 0; f < PAIR_FLIGHT; f++) begin
      pair_hazard[f] = pair_busy_r[f] && pair_segment_r[f] == p_r.segment;
    end
    pair_place = '0;
    for (int f = PAIR_FLIGHT - 1; f >= 0; f--) begin
      if (!pair_busy_r[f]) pair_place = PAIR_W'(f);
    end
  end

  assign wq_free = !wq_valid_r || i_mem_wr_req_ready;
  assign lane_pop = lane_valid && wq_free;
  assign pair_load = p_valid_r && p_table && !p_outside && !(&pair_busy_r) && pair_hazard == '0 &&
      wq_free && !lane_valid;
  assign p_leave = p_valid_r && (!p_table || p_outside || pair_load);
  assign pair_take_mask = pair_load ? PAIR_FLIGHT'(1) << pair_place : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_valid_r <= 1'b0;
      pair_busy_r <= '0;
      wq_valid_r <= 1'b0;
      sbt_location_r <= '1;
      remap_location_r <= '1;
    end else begin
      if (i_pair_valid && o_pair_ready) begin
        p_valid_r <= 1'b1;
      end else if (p_leave) begin
        p_valid_r <= 1'b0;
      end
      pair_busy_r <= (pair_busy_r | pair_take_mask) & ~pair_release_mask;
      if (lane_pop || pair_load) begin
        wq_valid_r <= 1'b1;
      end else if (i_mem_wr_req_ready) begin
        wq_valid_r <= 1'b0;
      end
      if (i_clear) begin
        sbt_location_r   <= '1;
        remap_location_r <= '1;
      end else if (p_valid_r && p_r.segment == SEGMENT_SB_TABLE) begin
        sbt_location_r <= p_r.ppa;
      end else if (p_valid_r && p_r.segment == SEGMENT_REMAP) begin
        remap_location_r <= p_r.ppa;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pair_valid && o_pair_ready) begin
      p_r <= i_pair;
    end
    if (pair_load) begin
      pair_segment_r[pair_place] <= p_r.segment;
    end
    if (lane_pop) begin
      o_mem_wr_req <= '{
          addr: i_slot_base + AXI_ADDR_W'({lane_head.beat, 5'h00}),
          data: {LANES{lane_head.value}},
          strb: AXI_STRB_W'(8'hFF) << {lane_head.lane, 3'b000},
          tag: LANE_TAG | MEM_TAG_W'(lane_head.entry)
      };
    end else if (pair_load) begin
      o_mem_wr_req <= '{
          addr: i_segment_base + AXI_ADDR_W'({p_r.segment[SEGMENT_W-1:3], 5'h00}),
          data: {(AXI_DATA_W / 32) {p_r.ppa}},
          strb: AXI_STRB_W'(4'hF) << {p_r.segment[2:0], 2'b00},
          tag: PAIR_TAG | MEM_TAG_W'(pair_place)
      };
    end
  end

  assign o_mem_wr_req_valid = wq_valid_r;
  assign o_sbt_location = sbt_location_r;
  assign o_remap_location = remap_location_r;

  // places come back at their write response, or at once when nothing is written
  logic write_back;
  logic lane_back;

  assign write_back = i_mem_wr_rsp_valid;
  assign lane_back = write_back &&
      i_mem_wr_rsp.tag[MEM_TAG_W-1:FLIGHT_W] == LANE_TAG[MEM_TAG_W-1:FLIGHT_W];

  always_comb begin
    release_mask = '0;
    pair_release_mask = '0;
    if (place_drop) begin
      release_mask[r2_entry_r] = 1'b1;
    end
    if (lane_back) begin
      release_mask[i_mem_wr_rsp.tag[FLIGHT_W-1:0]] = 1'b1;
    end
    if (write_back && i_mem_wr_rsp.tag[MEM_TAG_W-1:PAIR_W] == PAIR_TAG[MEM_TAG_W-1:PAIR_W]) begin
      pair_release_mask[i_mem_wr_rsp.tag[PAIR_W-1:0]] = 1'b1;
    end
  end

  assign o_idle = !a_valid_r && !b_valid_r && !rq_valid_r && busy_r == '0 && !r1_valid_r &&
      !r2_valid_r && !lane_valid && !p_valid_r && pair_busy_r == '0 && !wq_valid_r;
  assign o_error = (r2_valid_r && !r2_ok_r) || (p_valid_r && p_outside) ||
      (write_back && i_mem_wr_rsp.resp != AXI_RESP_OKAY);

  logic unused_bits;
  assign unused_bits = ^{i_mem_rd_rsp.tag, lane_room, p_r.start_page, p_r.page, p_r.record};

  // checks
  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_rd_req_valid && !i_mem_rd_req_ready |=> o_mem_rd_req_valid && $stable(
      o_mem_rd_req
  ));
  a_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_wr_req_valid && !i_mem_wr_req_ready |=> o_mem_wr_req_valid && $stable(
      o_mem_wr_req
  ));
  a_read_ours :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_rd_rsp_valid |-> busy_r[i_mem_rd_rsp.tag[FLIGHT_W-1:0]] &&
      i_mem_rd_rsp.tag[MEM_TAG_W-1:FLIGHT_W] == READ_TAG[MEM_TAG_W-1:FLIGHT_W]);
  a_lane_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) place_write |-> lane_room);
  a_release_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (release_mask & ~busy_r) == '0 && (pair_release_mask & ~pair_busy_r) == '0);
  a_sub_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_take |-> 12'(i_slot_order.page) - wordline_pages < 12'd3);

endmodule
