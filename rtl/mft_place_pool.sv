module mft_place_pool
  import mft_pkg::*;
  import mft_place_pkg::*;
#(
    parameter  int unsigned GROUPS        = NUM_GROUPS,
    parameter  int unsigned GROUP_RESERVE = 2,
    localparam int unsigned STREAM_W      = $clog2(NUM_STREAMS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // buffer taken at group open
    input  logic                     i_open_valid,
    input  logic   [   STREAM_W-1:0] i_open_stream,
    output group_t                   o_head,
    output logic   [NUM_STREAMS-1:0] o_open_ok,
    output logic                     o_reloc_held_one,
    output logic                     o_init,

    // buffer releases by its two owners
    input  logic           i_done_release_valid,
    input  group_release_t i_done_release,
    input  logic           i_stage_release_valid,
    output logic           o_stage_release_ready,
    input  group_release_t i_stage_release
);

  localparam int unsigned POOL_COUNT_W = $clog2(GROUPS + 1);
  localparam int unsigned HELD_W = POOL_COUNT_W;
  localparam int unsigned INDEX_W = $clog2(GROUPS);

  logic init_r;
  group_t init_group_r;
  logic pool_push;
  group_t pool_push_group;
  logic pool_ready;
  logic pool_valid;
  logic [POOL_COUNT_W-1:0] pool_count;
  logic [GROUPS-1:0] done_flag_r;
  logic [GROUPS-1:0] staged_flag_r;
  logic done_frees;
  logic stage_frees;
  logic stage_release;
  logic [INDEX_W-1:0] done_index;
  logic [INDEX_W-1:0] stage_index;
  logic [STREAM_W-1:0] free_stream;
  logic [HELD_W-1:0] held_r[NUM_STREAMS];

  // every index enters the pool after reset, one a cycle
  // The fill waits for the pool's ready, which is low in the first cycle after reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r <= 1'b1;
      init_group_r <= '0;
    end else if (init_r && pool_ready) begin
      init_group_r <= init_group_r + 1'b1;
      if (32'(init_group_r) == GROUPS - 1) begin
        init_r <= 1'b0;
      end
    end
  end

  assign o_init = init_r;

  // a buffer returns once both the completion handler and the staging writer are done
  assign o_stage_release_ready = !i_done_release_valid && !init_r;
  assign stage_release = i_stage_release_valid && o_stage_release_ready;
  assign done_index = i_done_release.group[INDEX_W-1:0];
  assign stage_index = i_stage_release.group[INDEX_W-1:0];
  assign done_frees = i_done_release_valid && staged_flag_r[done_index];
  assign stage_frees = stage_release && done_flag_r[stage_index];
  assign pool_push = (init_r && pool_ready) || done_frees || stage_frees;
  assign pool_push_group = init_r ? init_group_r :
      (done_frees ? i_done_release.group : i_stage_release.group);
  assign free_stream = done_frees ? i_done_release.stream : i_stage_release.stream;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_flag_r   <= '0;
      staged_flag_r <= '0;
    end else begin
      if (i_done_release_valid) begin
        done_flag_r[done_index]   <= !done_frees;
        staged_flag_r[done_index] <= 1'b0;
      end
      if (stage_release) begin
        staged_flag_r[stage_index] <= !stage_frees;
        done_flag_r[stage_index]   <= 1'b0;
      end
    end
  end

  mft_fifo #(
      .WIDTH(GROUP_W),
      .DEPTH(GROUPS)
  ) u_pool (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(pool_push),
      .o_ready(pool_ready),
      .i_data (pool_push_group),
      .o_valid(pool_valid),
      .i_ready(i_open_valid),
      .o_data (o_head),
      .o_count(pool_count),
      .o_empty(),
      .o_full ()
  );

  // buffers held by each stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        held_r[s] <= '0;
      end
    end else begin
      if (i_open_valid) begin
        held_r[i_open_stream] <= held_r[i_open_stream] + 1'b1;
      end
      if (done_frees || stage_frees) begin
        if (i_open_valid && i_open_stream == free_stream) begin
          held_r[i_open_stream] <= held_r[i_open_stream];
        end else begin
          held_r[free_stream] <= held_r[free_stream] - 1'b1;
        end
      end
    end
  end

  // two buffers stay available to every stream that holds fewer
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      logic [POOL_COUNT_W-1:0] others;
      others = '0;
      for (int t = 0; t < NUM_STREAMS; t++) begin
        if (t != s && held_r[t] < HELD_W'(GROUP_RESERVE)) begin
          others = others + (HELD_W'(GROUP_RESERVE) - held_r[t]);
        end
      end
      o_open_ok[s] = pool_valid && !init_r &&
          (held_r[s] < HELD_W'(GROUP_RESERVE) || pool_count > others);
    end
  end

  // the relocation stream holds its open group and nothing sealed
  assign o_reloc_held_one = held_r[STREAM_RELOC] == HELD_W'(1);

  // checks
  a_pool_on_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_open_valid |-> pool_valid);
  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_release_valid |-> !done_flag_r[done_index]);
  a_stage_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stage_release_valid && !o_stage_release_ready |=> i_stage_release_valid && $stable(
      i_stage_release
  ));

endmodule
