module mft_rebuild_load_slots
  import mft_pkg::*;
  import mft_journal_ckpt_pkg::*;
#(
    parameter int unsigned LIST_W = 23
) (
    input logic i_clk,
    input logic i_rst_n,

    // tables and limits from the load
    input logic                  i_clear,
    input logic                  i_run,
    input logic                  i_pairs_open,
    input logic                  i_pairs_done,
    input logic [AXI_ADDR_W-1:0] i_segment_base,
    input logic [AXI_ADDR_W-1:0] i_order_base,
    input logic [AXI_ADDR_W-1:0] i_slot_base,
    input logic [AXI_ADDR_W-1:0] i_list_base,
    input logic [    LIST_W-1:0] i_list_limit,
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

    // list, segment, order and slot beat reads
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,

    // list, pair, order and candidate writes
    output logic        o_mem_wr_req_valid,
    input  logic        i_mem_wr_req_ready,
    output mem_wr_req_t o_mem_wr_req,
    input  logic        i_mem_wr_rsp_valid,
    input  mem_wr_rsp_t i_mem_wr_rsp
);

  localparam int unsigned SLOT_TAG_W = 4;
  localparam int unsigned LANE_TAG_W = 4;
  localparam int unsigned PAIR_FLIGHT = 4;
  localparam int unsigned PAIR_W = $clog2(PAIR_FLIGHT);
  localparam int unsigned LOOKS = 8;
  localparam int unsigned LOOK_W = $clog2(LOOKS);
  localparam int unsigned ENTRY_DEPTH = 8;
  localparam int unsigned SINK_DEPTH = 16;
  localparam int unsigned WRITES_W = 16;
  localparam int unsigned BEAT_W = 22;
  localparam int unsigned ORDER_W = 29;
  localparam int unsigned TABLE_BEAT = 260;
  localparam int unsigned REMAP_BEAT = 4;
  localparam logic [MEM_TAG_W-1:0] READ_TAG = 8'hA0;
  localparam logic [MEM_TAG_W-1:0] LIST_TAG = 8'hB0;
  localparam logic [MEM_TAG_W-1:0] LOOK_TAG = 8'hB8;
  localparam logic [MEM_TAG_W-1:0] PAIR_TAG = 8'h84;
  localparam logic [MEM_TAG_W-1:0] APPEND_TAG = 8'h88;
  localparam logic [MEM_TAG_W-1:0] ORDER_TAG = 8'h89;
  localparam logic [MEM_TAG_W-1:0] LANE_TAG = 8'h90;

  typedef enum logic [1:0] {
    PH_COLLECT,
    PH_LOCATE,
    PH_INSERT,
    PH_END
  } phase_e;

  typedef enum logic [1:0] {
    ENTRY_TABLE,
    ENTRY_SBT,
    ENTRY_REMAP
  } copy_e;

  // a list entry is the slot's candidate value with the beat of its tag
  typedef struct packed {
    logic [BEAT_W-1:0] beat;
    logic [63:0]       value;
  } entry_t;

  typedef struct packed {
    logic   ok;
    entry_t entry;
  } listed_t;

  typedef struct packed {
    logic [SEGMENT_W-1:0] segment;
    logic [ORDER_W-1:0]   order;
  } order_write_t;

  // Requests leave through two-entry queues whose ready is a register, so that the grant of the
  // shared ports does not reach the request selection and its wide enables.
  logic rq_valid;
  logic rq_free;
  logic rq_load;
  mem_rd_req_t rq_next;
  logic wq_valid;
  logic wq_free;
  logic wq_load;
  mem_wr_req_t wq_next;
  logic [WRITES_W-1:0] writes_out_r;

  // Slots are listed as they come, and placed in the slot table only once every location is
  // known. The tag alone cannot tell which slots a durable pair will name, because the pairs
  // come after the chain read.
  phase_e phase_r;
  logic phase_step;
  logic collect_idle;
  logic pass_idle;
  logic insert_idle;

  always_comb begin
    phase_step = 1'b0;
    case (phase_r)
      PH_COLLECT: phase_step = i_pairs_done && collect_idle;
      PH_LOCATE:  phase_step = pass_idle;
      PH_INSERT:  phase_step = pass_idle && insert_idle;
      default:    phase_step = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      phase_r <= PH_COLLECT;
    end else if (phase_step) begin
      case (phase_r)
        PH_COLLECT: phase_r <= PH_LOCATE;
        PH_LOCATE:  phase_r <= PH_INSERT;
        default:    phase_r <= PH_END;
      endcase
    end
  end

  // slot intake
  logic a_valid_r;
  logic a_keep_r;
  entry_t a_entry_r;
  logic a_leave;
  logic slot_take;
  logic append_go;
  logic list_full;
  logic [LIST_W-1:0] list_count_r;
  logic [11:0] wordline_pages;
  logic [1:0] sub_page;
  logic [ORDER_W-1:0] slot_order;
  logic [3:0] tag_kind;
  logic [27:0] tag_page;
  logic tag_keep;
  logic [BEAT_W-1:0] tag_beat;

  assign o_slot_ready = i_run && phase_r == PH_COLLECT && !a_valid_r;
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
      list_count_r <= '0;
    end else begin
      if (slot_take) begin
        a_valid_r <= 1'b1;
      end else if (a_leave) begin
        a_valid_r <= 1'b0;
      end
      if (i_clear) begin
        list_count_r <= '0;
      end else if (append_go) begin
        list_count_r <= list_count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_take) begin
      a_keep_r  <= tag_keep;
      a_entry_r <= '{beat: tag_beat, value: {3'b000, slot_order, i_slot_ppa}};
    end
  end

  // snapshot locations and orders in registers, segment locations in the segment table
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
  logic [PAIR_FLIGHT-1:0] pair_take_mask;
  logic [PAIR_FLIGHT-1:0] pair_release_mask;
  ppa_t sbt_location_r;
  ppa_t remap_location_r;

  assign o_pair_ready = i_pairs_open && phase_r == PH_COLLECT && !p_valid_r;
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

  // writes: candidates, then orders, then pairs, then list entries
  logic lane_valid;
  logic lane_pop;
  logic place_write_valid;
  mem_wr_req_t place_write_req;
  logic order_valid;
  logic order_pop;
  order_write_t order_head;

  assign lane_valid = place_write_valid;
  assign lane_pop = lane_valid && wq_free;
  assign order_pop = order_valid && wq_free && !lane_valid;
  assign pair_load = p_valid_r && p_table && !p_outside && !(&pair_busy_r) && pair_hazard == '0 &&
      wq_free && !lane_valid && !order_valid;
  assign p_leave = p_valid_r && (!p_table || p_outside || pair_load);
  assign pair_take_mask = pair_load ? PAIR_FLIGHT'(1) << pair_place : '0;
  assign list_full = list_count_r == i_list_limit;
  assign append_go = a_valid_r && a_keep_r && !list_full && wq_free && !lane_valid &&
      !order_valid && !pair_load;
  assign a_leave = a_valid_r && (!a_keep_r || list_full || append_go);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_valid_r <= 1'b0;
      pair_busy_r <= '0;
      sbt_location_r <= '1;
      remap_location_r <= '1;
    end else begin
      if (i_pair_valid && o_pair_ready) begin
        p_valid_r <= 1'b1;
      end else if (p_leave) begin
        p_valid_r <= 1'b0;
      end
      pair_busy_r <= (pair_busy_r | pair_take_mask) & ~pair_release_mask;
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
  end

  // write request queue
  assign wq_load = lane_pop || order_pop || pair_load || append_go;

  always_comb begin
    if (lane_pop) begin
      wq_next = place_write_req;
    end else if (order_pop) begin
      wq_next = '{
          addr: i_order_base + AXI_ADDR_W'({order_head.segment[SEGMENT_W-1:3], 5'h00}),
          data: {(AXI_DATA_W / 32) {{3'b000, order_head.order}}},
          strb: AXI_STRB_W'(4'hF) << {order_head.segment[2:0], 2'b00},
          tag: ORDER_TAG
      };
    end else if (pair_load) begin
      wq_next = '{
          addr: i_segment_base + AXI_ADDR_W'({p_r.segment[SEGMENT_W-1:3], 5'h00}),
          data: {(AXI_DATA_W / 32) {p_r.ppa}},
          strb: AXI_STRB_W'(4'hF) << {p_r.segment[2:0], 2'b00},
          tag: PAIR_TAG | MEM_TAG_W'(pair_place)
      };
    end else begin
      wq_next = '{
          addr: i_list_base + AXI_ADDR_W'({list_count_r, 5'h00}),
          data: AXI_DATA_W'(a_entry_r),
          strb: '1,
          tag: APPEND_TAG
      };
    end
  end

  mft_fifo #(
      .WIDTH($bits(mem_wr_req_t)),
      .DEPTH(2)
  ) u_wr_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wq_load),
      .o_ready(wq_free),
      .i_data (wq_next),
      .o_valid(wq_valid),
      .i_ready(i_mem_wr_req_ready),
      .o_data (o_mem_wr_req),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign o_mem_wr_req_valid = wq_valid;
  assign o_sbt_location = sbt_location_r;
  assign o_remap_location = remap_location_r;

  // write responses
  logic write_back;
  logic lane_back;
  logic own_back;

  assign write_back = i_mem_wr_rsp_valid;
  assign lane_back = write_back &&
      i_mem_wr_rsp.tag[MEM_TAG_W-1:LANE_TAG_W] == LANE_TAG[MEM_TAG_W-1:LANE_TAG_W];
  assign own_back = write_back && (i_mem_wr_rsp.tag == APPEND_TAG || i_mem_wr_rsp.tag == ORDER_TAG);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writes_out_r <= '0;
    end else begin
      writes_out_r <= writes_out_r + WRITES_W'(order_pop || append_go) - WRITES_W'(own_back);
    end
  end

  assign collect_idle = !a_valid_r && !p_valid_r && pair_busy_r == '0 && !wq_valid &&
      writes_out_r == '0;

  // list reads of both passes, entries out in any order
  logic pass_run;
  logic [LIST_W-1:0] pass_sent_r;
  logic [LOOK_W:0] list_out_r;
  logic list_want;
  logic list_go;
  logic [ENTRY_DEPTH-1:0] list_busy_r;
  logic [2:0] list_tag;
  logic [ENTRY_DEPTH-1:0] list_set;
  logic [ENTRY_DEPTH-1:0] list_clear;
  logic list_back;
  logic look_back;
  logic slot_back;
  logic entry_valid;
  logic entry_pop;
  logic [$clog2(ENTRY_DEPTH+1)-1:0] entry_count;
  listed_t entry_head;
  listed_t entry_in;
  logic read_load;
  logic look_go;

  assign pass_run = phase_r == PH_LOCATE || phase_r == PH_INSERT;
  assign list_want = pass_run && pass_sent_r != list_count_r && !(&list_busy_r) &&
      32'(entry_count) + 32'(list_out_r) < ENTRY_DEPTH;
  assign list_go = list_want && rq_free && !read_load && !look_go;

  assign list_back = i_mem_rd_rsp_valid &&
      i_mem_rd_rsp.tag[MEM_TAG_W-1:3] == LIST_TAG[MEM_TAG_W-1:3];
  assign look_back = i_mem_rd_rsp_valid &&
      i_mem_rd_rsp.tag[MEM_TAG_W-1:LOOK_W] == LOOK_TAG[MEM_TAG_W-1:LOOK_W];
  assign slot_back = i_mem_rd_rsp_valid &&
      i_mem_rd_rsp.tag[MEM_TAG_W-1:SLOT_TAG_W] == READ_TAG[MEM_TAG_W-1:SLOT_TAG_W];
  assign entry_in = '{
          ok: i_mem_rd_rsp.resp == AXI_RESP_OKAY,
          entry: i_mem_rd_rsp.data[$bits(entry_t)-1:0]
      };

  // tags of list reads in flight, since the answers come in any order
  always_comb begin
    list_tag = '0;
    for (int t = ENTRY_DEPTH - 1; t >= 0; t--) begin
      if (!list_busy_r[t]) list_tag = 3'(t);
    end
    list_set   = list_go ? ENTRY_DEPTH'(1) << list_tag : '0;
    list_clear = list_back ? ENTRY_DEPTH'(1) << i_mem_rd_rsp.tag[2:0] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_sent_r <= '0;
      list_out_r  <= '0;
      list_busy_r <= '0;
    end else begin
      list_busy_r <= (list_busy_r | list_set) & ~list_clear;
      if (phase_step || phase_r == PH_COLLECT) begin
        pass_sent_r <= '0;
      end else if (list_go) begin
        pass_sent_r <= pass_sent_r + 1'b1;
      end
      list_out_r <= list_out_r + (LOOK_W + 1)'(list_go) - (LOOK_W + 1)'(list_back);
    end
  end

  mft_fifo #(
      .WIDTH($bits(listed_t)),
      .DEPTH(ENTRY_DEPTH)
  ) u_entries (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(list_back),
      .o_ready(),
      .i_data (entry_in),
      .o_valid(entry_valid),
      .i_ready(entry_pop),
      .o_data (entry_head),
      .o_count(entry_count),
      .o_empty(),
      .o_full ()
  );

  // entry stage: the copy of the entry's tag, and its segment for a table page
  logic e_valid_r;
  logic e_ok_r;
  entry_t e_entry_r;
  copy_e e_copy_r;
  logic [SEGMENT_W-1:0] e_segment_r;
  logic e_leave;
  logic e_decide;
  logic [BEAT_W-1:0] head_page;
  logic [ORDER_W-1:0] e_order;
  ppa_t e_ppa;

  assign head_page = entry_head.entry.beat - BEAT_W'(TABLE_BEAT);
  assign entry_pop = entry_valid && (!e_valid_r || e_leave);
  assign e_order = e_entry_r.value[32+:ORDER_W];
  assign e_ppa = e_entry_r.value[31:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_valid_r <= 1'b0;
    end else if (entry_pop) begin
      e_valid_r <= 1'b1;
    end else if (e_leave) begin
      e_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (entry_pop) begin
      e_ok_r <= entry_head.ok;
      e_entry_r <= entry_head.entry;
      e_segment_r <= SEGMENT_W'(head_page >> 6);
      if (entry_head.entry.beat < BEAT_W'(REMAP_BEAT)) begin
        e_copy_r <= ENTRY_SBT;
      end else if (entry_head.entry.beat < BEAT_W'(TABLE_BEAT)) begin
        e_copy_r <= ENTRY_REMAP;
      end else begin
        e_copy_r <= ENTRY_TABLE;
      end
    end
  end

  // Lookups of the location (first pass) or its order (second pass) for table pages. Every
  // lookup in flight may still give one result, so one starts only while the result queue has
  // room for all of them.
  logic [LOOKS-1:0] look_busy_r;
  entry_t look_entry_r[LOOKS];
  logic [SEGMENT_W-1:0] look_segment_r[LOOKS];
  logic [LOOK_W:0] look_out_r;
  logic [LOOK_W-1:0] look_place;
  logic [LOOKS-1:0] look_take_mask;
  logic [LOOKS-1:0] look_release_mask;
  logic [$clog2(SINK_DEPTH+1)-1:0] order_count;
  logic [$clog2(SINK_DEPTH+1)-1:0] ins_count;
  logic [$clog2(SINK_DEPTH+1)-1:0] sink_count;
  logic sink_room;
  logic order_room;
  logic ins_room;

  assign sink_count = phase_r == PH_LOCATE ? order_count : ins_count;
  assign sink_room  = 32'(sink_count) + 32'(look_out_r) < SINK_DEPTH;

  always_comb begin
    look_place = '0;
    for (int f = LOOKS - 1; f >= 0; f--) begin
      if (!look_busy_r[f]) look_place = LOOK_W'(f);
    end
  end

  assign look_go = e_valid_r && e_ok_r && e_copy_r == ENTRY_TABLE && !(&look_busy_r) &&
      sink_room && rq_free && !read_load;
  assign look_take_mask = look_go ? LOOKS'(1) << look_place : '0;

  always_ff @(posedge i_clk) begin
    if (look_go) begin
      look_entry_r[look_place]   <= e_entry_r;
      look_segment_r[look_place] <= e_segment_r;
    end
  end

  logic lr_valid_r;
  logic lr_ok_r;
  logic [LOOK_W-1:0] lr_place_r;
  logic [AXI_DATA_W-1:0] lr_data_r;
  entry_t lr_entry;
  logic [SEGMENT_W-1:0] lr_segment;
  logic [31:0] lr_word;
  logic [ORDER_W-1:0] lr_order;
  logic lr_match;
  logic lr_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lr_valid_r  <= 1'b0;
      look_busy_r <= '0;
      look_out_r  <= '0;
    end else begin
      lr_valid_r  <= look_back;
      look_busy_r <= (look_busy_r | look_take_mask) & ~look_release_mask;
      look_out_r  <= look_out_r + (LOOK_W + 1)'(look_go) - (LOOK_W + 1)'(lr_valid_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (look_back) begin
      lr_ok_r <= i_mem_rd_rsp.resp == AXI_RESP_OKAY;
      lr_place_r <= i_mem_rd_rsp.tag[LOOK_W-1:0];
      lr_data_r <= i_mem_rd_rsp.data;
    end
  end

  assign lr_entry = look_entry_r[lr_place_r];
  assign lr_segment = look_segment_r[lr_place_r];
  assign lr_word = lr_data_r[32*lr_segment[2:0]+:32];
  assign lr_order = lr_entry.value[32+:ORDER_W];
  assign lr_match = lr_valid_r && lr_ok_r && phase_r == PH_LOCATE && lr_word == lr_entry.value[31:0];
  assign lr_take = lr_valid_r && lr_ok_r && phase_r == PH_INSERT && !lr_word[31] &&
      lr_order >= lr_word[ORDER_W-1:0];
  assign look_release_mask = lr_valid_r ? LOOKS'(1) << lr_place_r : '0;

  // snapshot entries are decided against the registers, in a cycle with no lookup result
  logic sbt_found_r;
  logic remap_found_r;
  logic [ORDER_W-1:0] sbt_order_r;
  logic [ORDER_W-1:0] remap_order_r;
  logic e_sbt_match;
  logic e_remap_match;
  logic e_snap_take;

  assign e_decide = e_valid_r && e_ok_r && e_copy_r != ENTRY_TABLE && !lr_valid_r && sink_room;
  assign e_leave = e_valid_r && (!e_ok_r || look_go || e_decide);
  assign e_sbt_match = e_decide && phase_r == PH_LOCATE && e_copy_r == ENTRY_SBT &&
      e_ppa == sbt_location_r;
  assign e_remap_match = e_decide && phase_r == PH_LOCATE && e_copy_r == ENTRY_REMAP &&
      e_ppa == remap_location_r;
  assign e_snap_take = e_decide && phase_r == PH_INSERT &&
      (e_copy_r == ENTRY_SBT ? sbt_found_r && e_order >= sbt_order_r :
                              remap_found_r && e_order >= remap_order_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sbt_found_r   <= 1'b0;
      remap_found_r <= 1'b0;
    end else begin
      if (e_sbt_match) begin
        sbt_found_r <= 1'b1;
      end
      if (e_remap_match) begin
        remap_found_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (e_sbt_match) begin
      sbt_order_r <= e_order;
    end
    if (e_remap_match) begin
      remap_order_r <= e_order;
    end
  end

  // the location's order of each table segment, written in the first pass
  order_write_t order_in;

  assign order_in = '{segment: lr_segment, order: lr_order};

  mft_fifo #(
      .WIDTH($bits(order_write_t)),
      .DEPTH(SINK_DEPTH)
  ) u_orders (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(lr_match),
      .o_ready(order_room),
      .i_data (order_in),
      .o_valid(order_valid),
      .i_ready(order_pop),
      .o_data (order_head),
      .o_count(order_count),
      .o_empty(),
      .o_full ()
  );

  // slots at or after their location go on to the slot table in the second pass
  logic   ins_valid;
  logic   ins_ready;
  logic   ins_pop;
  entry_t ins_head;

  mft_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(SINK_DEPTH)
  ) u_inserts (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(lr_take || e_snap_take),
      .o_ready(ins_room),
      .i_data (lr_valid_r ? lr_entry : e_entry_r),
      .o_valid(ins_valid),
      .i_ready(ins_pop),
      .o_data (ins_head),
      .o_count(ins_count),
      .o_empty(),
      .o_full ()
  );

  assign pass_idle = pass_sent_r == list_count_r && list_out_r == '0 && !entry_valid &&
      !e_valid_r && look_busy_r == '0 && !lr_valid_r && !order_valid && !rq_valid &&
      !wq_valid && writes_out_r == '0;

  // the slot table keeps the four oldest such slots of each tag
  logic place_read_valid;
  mem_rd_req_t place_read;
  logic place_idle;
  logic place_error;

  mft_rebuild_load_place u_place (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_slot_base  (i_slot_base),
      .i_entry_valid(ins_valid),
      .o_entry_ready(ins_ready),
      .i_entry_beat (ins_head.beat),
      .i_entry_value(ins_head.value),
      .o_read_valid (place_read_valid),
      .i_read_grant (rq_free),
      .o_read       (place_read),
      .i_read_back  (slot_back),
      .i_read_rsp   (i_mem_rd_rsp),
      .o_write_valid(place_write_valid),
      .i_write_ready(wq_free),
      .o_write      (place_write_req),
      .i_write_back (lane_back),
      .i_write_tag  (i_mem_wr_rsp.tag),
      .o_idle       (place_idle),
      .o_error      (place_error)
  );

  assign ins_pop   = ins_valid && ins_ready;
  assign read_load = place_read_valid && rq_free;

  // read request queue
  assign rq_load   = read_load || look_go || list_go;

  always_comb begin
    if (read_load) begin
      rq_next = place_read;
    end else if (look_go) begin
      rq_next = '{
          addr:
          (
          phase_r == PH_LOCATE ? i_segment_base : i_order_base
          ) +
          AXI_ADDR_W
          '(
          {e_segment_r[SEGMENT_W-1:3], 5'h00}
          ),
          tag: LOOK_TAG | MEM_TAG_W'(look_place)
      };
    end else begin
      rq_next = '{
          addr: i_list_base + AXI_ADDR_W'({pass_sent_r, 5'h00}),
          tag: LIST_TAG | MEM_TAG_W'(list_tag)
      };
    end
  end

  mft_fifo #(
      .WIDTH($bits(mem_rd_req_t)),
      .DEPTH(2)
  ) u_rd_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rq_load),
      .o_ready(rq_free),
      .i_data (rq_next),
      .o_valid(rq_valid),
      .i_ready(i_mem_rd_req_ready),
      .o_data (o_mem_rd_req),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign o_mem_rd_req_valid = rq_valid;

  // pair places come back at their write response
  always_comb begin
    pair_release_mask = '0;
    if (write_back && i_mem_wr_rsp.tag[MEM_TAG_W-1:PAIR_W] == PAIR_TAG[MEM_TAG_W-1:PAIR_W]) begin
      pair_release_mask[i_mem_wr_rsp.tag[PAIR_W-1:0]] = 1'b1;
    end
  end

  assign insert_idle = !ins_valid && place_idle;

  assign o_idle = phase_r == PH_END;
  assign o_error = (a_valid_r && a_keep_r && list_full) || (list_back && !entry_in.ok) ||
      (lr_valid_r && !lr_ok_r) || place_error || (p_valid_r && p_outside) ||
      (write_back && i_mem_wr_rsp.resp != AXI_RESP_OKAY);

  logic unused_bits;
  assign unused_bits = ^{i_mem_rd_rsp.tag, p_r.start_page, p_r.page, p_r.record, head_page[5:0],
                         i_mem_rd_rsp.data[AXI_DATA_W-1:$bits(
      entry_t
  )]};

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
      i_mem_rd_rsp_valid |-> list_back && list_busy_r[i_mem_rd_rsp.tag[2:0]] ||
      look_back && look_busy_r[i_mem_rd_rsp.tag[LOOK_W-1:0]] || slot_back);
  a_sink_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (lr_match |-> order_room) and (lr_take || e_snap_take |-> ins_room));
  a_entry_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      list_back |-> 32'(entry_count) < ENTRY_DEPTH);
  a_release_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pair_release_mask & ~pair_busy_r) == '0);
  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(lr_take && e_snap_take));
  a_sub_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_take |-> 12'(i_slot_order.page) - wordline_pages < 12'd3);

endmodule
