module mft_place_ring
  import mft_pkg::*;
  import mft_place_pkg::*;
#(
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned JOIN_LIMIT = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // new holder, or a deallocate joining the newest deallocate holder
    input  logic    i_hold_valid,
    input  logic    i_hold_dealloc,
    input  fill_t   i_hold_count,
    input  seq_t    i_hold_seq,
    output logic    o_hold_ready,
    output holder_t o_hold_holder,

    input  logic    i_release_valid,
    output logic    o_release_ready,
    input  holder_t i_release,

    input  seq_t i_seq_head,
    output seq_t o_slow
);

  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned HOLD_COUNT_W = $clog2(
      JOIN_LIMIT + 1
  ) > FILL_W ? $clog2(
      JOIN_LIMIT + 1
  ) : FILL_W;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [HOLD_COUNT_W-1:0] count_t;

  count_t count_r[ENTRIES];
  index_t head_r;
  index_t tail_r;
  logic [INDEX_W:0] used_r;
  logic tail_dealloc_r;
  index_t newest;
  logic share;
  logic alloc_new;
  logic advance;
  index_t head_nxt;
  logic [INDEX_W:0] used_nxt;
  index_t release_index;

  assign newest = tail_r - 1'b1;
  assign release_index = i_release[INDEX_W-1:0];

  // deallocates share the newest holder while it is a live deallocate holder with room
  assign share = i_hold_dealloc && tail_dealloc_r && used_r != '0 && count_r[newest] != '0 &&
      count_r[newest] < count_t'(JOIN_LIMIT);
  assign o_hold_ready = used_r < (INDEX_W + 1)'(ENTRIES);
  assign o_hold_holder = share ? holder_t'(newest) : holder_t'(tail_r);
  assign alloc_new = i_hold_valid && !share;
  assign o_release_ready = 1'b1;

  // the head moves past a released holder
  assign advance = used_r != '0 && count_r[head_r] == '0;
  assign head_nxt = advance ? head_r + 1'b1 : head_r;
  assign used_nxt = used_r + (INDEX_W + 1)'(alloc_new) - (INDEX_W + 1)'(advance);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      used_r <= '0;
      tail_dealloc_r <= 1'b0;
    end else begin
      head_r <= head_nxt;
      used_r <= used_nxt;
      if (alloc_new) begin
        tail_r <= tail_r + 1'b1;
        tail_dealloc_r <= i_hold_dealloc;
      end
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_count
    logic set;
    logic add;
    logic sub;

    assign set = alloc_new && tail_r == index_t'(e);
    assign add = i_hold_valid && share && newest == index_t'(e);
    assign sub = i_release_valid && release_index == index_t'(e);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r[e] <= '0;
      end else if (set) begin
        count_r[e] <= count_t'(i_hold_count);
      end else if (add && !sub) begin
        count_r[e] <= count_r[e] + 1'b1;
      end else if (sub && !add) begin
        count_r[e] <= count_r[e] - 1'b1;
      end
    end
  end

  // sequence number of each holder, read at the head
  seq_t seq_rd_data;
  logic bypass_r;
  seq_t bypass_seq_r;
  logic empty_r;

  mft_ram_1r1w #(
      .WIDTH(SEQ_W),
      .DEPTH(ENTRIES)
  ) u_seq (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (1'b1),
      .i_rd_addr(head_nxt),
      .o_rd_data(seq_rd_data),
      .i_wr_en  (alloc_new),
      .i_wr_addr(tail_r),
      .i_wr_data(i_hold_seq)
  );

  // a holder written in the cycle its sequence number is read comes from the write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypass_r <= 1'b0;
      empty_r  <= 1'b1;
    end else begin
      bypass_r <= alloc_new && tail_r == head_nxt;
      empty_r  <= used_nxt == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    bypass_seq_r <= i_hold_seq;
  end

  assign o_slow = empty_r ? i_seq_head : (bypass_r ? bypass_seq_r : seq_rd_data);

  // checks
  a_alloc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold_valid |-> o_hold_ready);
  a_release_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> count_r[release_index] != '0 || (i_hold_valid && share && newest == release_index));
  a_release_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> (release_index - head_r) < used_r[INDEX_W-1:0] || used_r[INDEX_W]);
  a_used_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= (INDEX_W + 1)'(ENTRIES));
  a_new_holder_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_new |-> i_hold_count != '0);
  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid && !o_release_ready |=> i_release_valid && $stable(
      i_release
  ));
  a_holder_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> i_release < holder_t'(ENTRIES));

endmodule
