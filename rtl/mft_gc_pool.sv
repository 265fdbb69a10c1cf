module mft_gc_pool
  import mft_pkg::*;
  import mft_gc_pkg::*;
#(
    parameter int unsigned GC_HANDLES = 64
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_running,

    // allocate port of the block
    input  logic    i_hal_valid,
    output logic    o_hal_ready,
    input  handle_t i_hal_handle,

    // free entries
    output logic   o_free_valid,
    input  logic   i_take,
    output index_t o_free_index,
    input  logic   i_return_valid,
    input  index_t i_return_index,

    // handle of an entry
    input  index_t  i_job_index,
    output handle_t o_job_handle,
    input  index_t  i_offer_index,
    output handle_t o_offer_handle,

    // entry holding a handle, found one cycle after the load
    input  logic    i_find_load,
    input  handle_t i_find_handle,
    output logic    o_find_hit,
    output index_t  o_find_index
);

  localparam int unsigned FILL_W = $clog2(GC_HANDLES + 1);

  handle_t handle_r[GC_HANDLES];
  logic [FILL_W-1:0] fill_r;
  logic free_ready;
  logic hal_take;

  // the pool fills once after reset and keeps its handles
  assign o_hal_ready = i_running && fill_r < FILL_W'(GC_HANDLES) && free_ready && !i_return_valid;
  assign hal_take = i_hal_valid && o_hal_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else if (hal_take) begin
      fill_r <= fill_r + 1'b1;
    end
  end

  // The handles are compared all at once, so they stay in registers with an enable each rather
  // than in a RAM.
  for (genvar entry = 0; entry < GC_HANDLES; entry++) begin : g_handle
    always_ff @(posedge i_clk) begin
      if (hal_take && fill_r == FILL_W'(entry)) begin
        handle_r[entry] <= i_hal_handle;
      end
    end
  end

  mft_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(GC_HANDLES)
  ) u_free (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(hal_take || i_return_valid),
      .o_ready(free_ready),
      .i_data (hal_take ? INDEX_W'(fill_r) : i_return_index),
      .o_valid(o_free_valid),
      .i_ready(i_take),
      .o_data (o_free_index),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign o_job_handle   = handle_r[i_job_index[$clog2(GC_HANDLES)-1:0]];
  assign o_offer_handle = handle_r[i_offer_index[$clog2(GC_HANDLES)-1:0]];

  // the handle of a programmed copy names its entry
  // The compares are registered as the copy is taken and only the encoder follows, because a
  // compare of every entry and its encoder in one stage miss the clock beyond 64 entries.
  logic [GC_HANDLES-1:0] handle_match;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handle_match <= '0;
    end else if (i_find_load) begin
      for (int i = 0; i < GC_HANDLES; i++) begin
        handle_match[i] <= FILL_W'(i) < fill_r && handle_r[i] == i_find_handle;
      end
    end
  end

  assign o_find_hit = handle_match != '0;

  // The pool's handles are distinct, so at most one entry matches and each index bit is an OR
  // over the entries that have it set, which is shallower than a priority search.
  function automatic logic [GC_HANDLES-1:0] entries_with_bit(input int unsigned bit_index);
    logic [GC_HANDLES-1:0] mask;
    for (int i = 0; i < GC_HANDLES; i++) begin
      mask[i] = 1'(i >> bit_index);
    end
    return mask;
  endfunction

  for (genvar b = 0; b < INDEX_W; b++) begin : g_find_bit
    assign o_find_index[b] = |(handle_match & entries_with_bit(b));
  end

  logic unused_index;
  assign unused_index = ^{i_job_index, i_offer_index};

  // checks
  a_return_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_return_valid |-> free_ready);
  a_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_free_valid);
  a_one_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(handle_match));
  a_return_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_return_valid |-> FILL_W'(i_return_index) < fill_r);

  initial begin
    assert (GC_HANDLES >= 2 && 2 ** $clog2(GC_HANDLES) == GC_HANDLES && GC_HANDLES <= 2 ** INDEX_W)
    else $error("mft_gc_pool: GC_HANDLES must be a power of two that fits the index");
  end

endmodule
