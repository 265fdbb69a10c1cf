module mft_journal_name
  import mft_pkg::*;
  import mft_journal_pkg::*;
#(
    parameter int unsigned OPENS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // naming requests and answers
    input  logic i_req_valid,
    output logic o_req_ready,
    input  sb_t  i_req,
    output logic o_named_valid,
    input  logic i_named_ready,
    output sb_t  o_named,
    output logic o_named_meta,

    // open and close records as they are placed in pages
    input logic   i_open_push,
    input sb_t    i_open_sb,
    input logic   i_open_host,
    input jpage_t i_open_target,
    input logic   i_close_push,
    input sb_t    i_close_sb,
    input seq_t   i_close_stamp,

    // metadata superblocks named by a programmed anchor, in open order
    input logic i_anchor_named_valid,
    input sb_t  i_anchor_named,

    // page state
    input seq_t   i_slow,
    input logic   i_open,
    input jpage_t i_next_page,
    input jpage_t i_next_page_plus,
    input jpage_t i_durable_pages,

    // scan set and the page count a naming waits for
    output scan_set_t                       o_scan,
    output logic                            o_want_valid,
    output jpage_t                          o_want_page,
    output logic      [$clog2(OPENS+1)-1:0] o_open_count,
    output logic                            o_place_released
);

  localparam int unsigned OPEN_W = $clog2(OPENS);

  typedef enum logic [2:0] {
    N_IDLE,
    N_PLACE,
    N_TARGET,
    N_WAIT,
    N_ANSWER
  } name_state_e;

  // naming requests
  logic req_valid;
  logic req_pop;
  sb_t  req_sb;

  mft_fifo #(
      .WIDTH(SB_W),
      .DEPTH(4)
  ) u_req_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_req_valid),
      .o_ready(o_req_ready),
      .i_data (i_req),
      .o_valid(req_valid),
      .i_ready(req_pop),
      .o_data (req_sb),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // anchor names of metadata superblocks
  logic anchor_valid;
  logic anchor_pop;
  sb_t  anchor_sb;

  mft_fifo #(
      .WIDTH(SB_W),
      .DEPTH(4)
  ) u_anchor_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_anchor_named_valid),
      .o_ready(),
      .i_data (i_anchor_named),
      .o_valid(anchor_valid),
      .i_ready(anchor_pop),
      .o_data (anchor_sb),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // open records waiting for their naming request
  logic [OPENS-1:0] list_valid_r;
  sb_t [OPENS-1:0] list_sb_r;
  logic [OPENS-1:0] list_host_r;
  jpage_t [OPENS-1:0] list_target_r;
  logic [OPENS-1:0] list_closed_r;
  seq_t [OPENS-1:0] list_stamp_r;
  logic [OPEN_W-1:0] list_head_r;
  logic [OPEN_W-1:0] list_tail_r;
  logic [$clog2(OPENS+1)-1:0] list_count_r;

  // scan-set places
  logic [SCAN_SET_SIZE-1:0] place_valid_r;
  logic [SCAN_SET_SIZE-1:0] place_closed_r;
  sb_t [SCAN_SET_SIZE-1:0] place_sb_r;
  seq_t [SCAN_SET_SIZE-1:0] place_stamp_r;
  logic [SCAN_SET_SIZE-1:0] place_release;
  logic [SCAN_SET_SIZE-1:0] place_close;
  logic [SCAN_SET_SIZE-1:0] list_close;
  logic place_free;
  logic [$clog2(SCAN_SET_SIZE)-1:0] place_pick;

  name_state_e state_r;
  jpage_t target_r;
  logic take_place;
  logic head_closed;
  seq_t head_stamp;

  always_comb begin
    for (int k = 0; k < SCAN_SET_SIZE; k++) begin
      place_release[k] = place_valid_r[k] && place_closed_r[k] && place_stamp_r[k] <= i_slow;
      place_close[k] = i_close_push && place_valid_r[k] && !place_closed_r[k] &&
          place_sb_r[k] == i_close_sb;
    end
    for (int k = 0; k < OPENS; k++) begin
      list_close[k] = i_close_push && list_valid_r[k] && !list_closed_r[k] &&
          list_sb_r[k] == i_close_sb;
    end
  end

  always_comb begin
    place_free = 1'b0;
    place_pick = '0;
    for (int k = SCAN_SET_SIZE - 1; k >= 0; k--) begin
      if (!place_valid_r[k]) begin
        place_free = 1'b1;
        place_pick = ($clog2(SCAN_SET_SIZE))'(k);
      end
    end
  end

  assign take_place = state_r == N_PLACE && place_free;
  assign head_closed = list_closed_r[list_head_r] || list_close[list_head_r];
  assign head_stamp = list_closed_r[list_head_r] ? list_stamp_r[list_head_r] : i_close_stamp;
  assign req_pop = state_r == N_ANSWER && i_named_ready;

  // list
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_valid_r <= '0;
      list_head_r  <= '0;
      list_tail_r  <= '0;
      list_count_r <= '0;
    end else begin
      if (i_open_push) begin
        list_valid_r[list_tail_r] <= 1'b1;
        list_tail_r <= list_tail_r + 1'b1;
      end
      if (req_pop) begin
        list_valid_r[list_head_r] <= 1'b0;
        list_head_r <= list_head_r + 1'b1;
      end
      list_count_r <= list_count_r + ($clog2(
          OPENS + 1
      ))'(i_open_push) - ($clog2(
          OPENS + 1
      ))'(req_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < OPENS; k++) begin
      if (i_open_push && list_tail_r == OPEN_W'(k)) begin
        list_sb_r[k] <= i_open_sb;
        list_host_r[k] <= i_open_host;
        list_target_r[k] <= i_open_target;
        list_closed_r[k] <= 1'b0;
      end else if (list_close[k]) begin
        list_closed_r[k] <= 1'b1;
        list_stamp_r[k]  <= i_close_stamp;
      end
    end
  end

  // places
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_valid_r <= '0;
    end else begin
      for (int k = 0; k < SCAN_SET_SIZE; k++) begin
        if (place_release[k]) begin
          place_valid_r[k] <= 1'b0;
        end
      end
      if (take_place) begin
        place_valid_r[place_pick] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SCAN_SET_SIZE; k++) begin
      if (take_place && place_pick == ($clog2(SCAN_SET_SIZE))'(k)) begin
        place_sb_r[k] <= list_sb_r[list_head_r];
        place_closed_r[k] <= head_closed;
        place_stamp_r[k] <= head_stamp;
      end else if (place_close[k]) begin
        place_closed_r[k] <= 1'b1;
        place_stamp_r[k]  <= i_close_stamp;
      end
    end
  end

  // head of the naming order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= N_IDLE;
      target_r <= '0;
    end else begin
      case (state_r)
        N_IDLE: begin
          if (req_valid && list_valid_r[list_head_r]) begin
            state_r  <= list_host_r[list_head_r] ? N_PLACE : N_WAIT;
            target_r <= list_target_r[list_head_r];
          end
        end
        N_PLACE:  if (place_free) state_r <= N_TARGET;
        N_TARGET: begin
          state_r  <= N_WAIT;
          target_r <= i_open ? i_next_page : i_next_page_plus;
        end
        N_WAIT:   if (page_reached(i_durable_pages, target_r) && !anchor_valid) state_r <= N_ANSWER;
        N_ANSWER: if (i_named_ready) state_r <= N_IDLE;
        default:  state_r <= N_IDLE;
      endcase
    end
  end

  // A host superblock waits for the page that first lists it, which is the open page when its
  // place was taken, or the next page when none was open.
  assign o_want_valid = state_r == N_TARGET || (state_r == N_IDLE && req_valid &&
      list_valid_r[list_head_r] && !list_host_r[list_head_r]);
  assign o_want_page = state_r == N_TARGET ? (i_open ? i_next_page : i_next_page_plus) :
      list_target_r[list_head_r];

  // A metadata superblock's name goes out as soon as its anchor is programmed, ahead of any host
  // or relocation name, which enters its answer state only while none waits.
  assign anchor_pop = anchor_valid && state_r != N_ANSWER && i_named_ready;
  assign o_named_valid = state_r == N_ANSWER || anchor_valid;
  assign o_named = state_r == N_ANSWER ? req_sb : anchor_sb;
  assign o_named_meta = state_r != N_ANSWER;
  assign o_open_count = list_count_r;
  assign o_place_released = place_release != '0;

  always_comb begin
    for (int k = 0; k < SCAN_SET_SIZE; k++) begin
      o_scan[k] = '{valid: place_valid_r[k], reserved: '0, sb: place_sb_r[k]};
    end
  end

  a_pair_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == N_ANSWER |-> list_sb_r[list_head_r] == req_sb);
  a_list_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_open_push |-> !list_valid_r[list_tail_r]);
  a_named_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_named_valid && !i_named_ready |=> o_named_valid && $stable(
      o_named
  ));

endmodule
