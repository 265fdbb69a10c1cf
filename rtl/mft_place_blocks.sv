module mft_place_blocks
  import mft_pkg::*;
  import mft_place_pkg::*;
#(
    localparam int unsigned STREAM_W = $clog2(NUM_STREAMS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // cursor die of each stream
    input logic [NUM_STREAMS-1:0] i_cur_valid,
    input logic [NUM_STREAMS-1:0] i_past_end,
    input sb_t [NUM_STREAMS-1:0] i_cur_sb,
    input die_id_t [NUM_STREAMS-1:0] i_cursor_die,
    input logic i_switch_valid,

    // list taken at group open
    input  logic                          i_open_valid,
    input  logic        [   STREAM_W-1:0] i_open_stream,
    output logic        [NUM_STREAMS-1:0] o_ready,
    output die_blocks_t [NUM_STREAMS-1:0] o_blocks,

    // blkmgr
    output logic        o_blk_req_valid,
    input  logic        i_blk_req_ready,
    output sb_t         o_blk_req_sb,
    output die_id_t     o_blk_req_die,
    input  logic        i_blk_rsp_valid,
    input  die_blocks_t i_blk_rsp
);

  typedef enum logic [1:0] {
    PF_EMPTY,
    PF_WAIT,
    PF_READY
  } prefetch_e;

  prefetch_e pf_state_r[NUM_STREAMS];
  die_blocks_t pf_blocks_r[NUM_STREAMS];
  logic blk_valid_r;
  sb_t blk_sb_r;
  die_id_t blk_die_r;
  logic blk_load;
  logic [STREAM_W-1:0] blk_pick;
  logic [NUM_STREAMS-1:0] pf_need;
  logic order_valid;
  logic [STREAM_W-1:0] order_stream;

  // the lowest stream without a list asks first
  always_comb begin
    blk_pick = '0;
    for (int s = NUM_STREAMS - 1; s >= 0; s--) begin
      pf_need[s] = pf_state_r[s] == PF_EMPTY && i_cur_valid[s] && !i_past_end[s] && !i_switch_valid;
      if (pf_need[s]) begin
        blk_pick = STREAM_W'(s);
      end
    end
  end

  assign blk_load = (!blk_valid_r || i_blk_req_ready) && pf_need != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_valid_r <= 1'b0;
    end else if (blk_load) begin
      blk_valid_r <= 1'b1;
    end else if (i_blk_req_ready) begin
      blk_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (blk_load) begin
      blk_sb_r  <= i_cur_sb[blk_pick];
      blk_die_r <= i_cursor_die[blk_pick];
    end
  end

  assign o_blk_req_valid = blk_valid_r;
  assign o_blk_req_sb = blk_sb_r;
  assign o_blk_req_die = blk_die_r;

  // responses come back in request order
  mft_fifo #(
      .WIDTH(STREAM_W),
      .DEPTH(NUM_STREAMS)
  ) u_blk_order (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(blk_load),
      .o_ready(),
      .i_data (blk_pick),
      .o_valid(order_valid),
      .i_ready(i_blk_rsp_valid),
      .o_data (order_stream),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        pf_state_r[s] <= PF_EMPTY;
      end
    end else begin
      if (i_open_valid) begin
        pf_state_r[i_open_stream] <= PF_EMPTY;
      end
      if (blk_load) begin
        pf_state_r[blk_pick] <= PF_WAIT;
      end
      if (i_blk_rsp_valid) begin
        pf_state_r[order_stream] <= PF_READY;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_blk_rsp_valid) begin
      pf_blocks_r[order_stream] <= i_blk_rsp;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      o_ready[s]  = pf_state_r[s] == PF_READY;
      o_blocks[s] = pf_blocks_r[s];
    end
  end

  // checks
  a_blk_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_blk_rsp_valid |-> order_valid);
  a_blk_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_blk_req_valid && !i_blk_req_ready |=> o_blk_req_valid && $stable(
      {o_blk_req_sb, o_blk_req_die}
  ));
  a_open_with_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_open_valid |-> pf_state_r[i_open_stream] == PF_READY);

endmodule
