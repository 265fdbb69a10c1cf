module mft_gc_split
  import mft_pkg::*;
  import mft_gc_pkg::*;
#(
    parameter  int unsigned BEAT_DEPTH = 16,
    parameter  int unsigned OOB_DEPTH  = 8,
    localparam int unsigned OUT_W      = $clog2(BEAT_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // staging beats with their marked words
    input  logic                 i_beat_valid,
    output logic                 o_beat_ready,
    input  gc_beat_t             i_beat,
    output logic     [OUT_W-1:0] o_beat_count,

    // good oob results
    input  logic     i_oob_valid,
    input  gc_cand_t i_oob,
    output logic     o_oob_pop,

    // slots to check
    output logic     o_cand_valid,
    input  logic     i_cand_ready,
    output gc_cand_t o_cand,

    output logic o_busy
);

  // staging beats and oob results
  logic beat_valid;
  logic beat_pop;
  gc_beat_t beat_head;

  mft_fifo_ram #(
      .WIDTH($bits(gc_beat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_beat_valid),
      .o_ready(o_beat_ready),
      .i_data (i_beat),
      .o_valid(beat_valid),
      .i_ready(beat_pop),
      .o_data (beat_head),
      .o_count(o_beat_count),
      .o_empty(),
      .o_full ()
  );

  logic oob_valid;
  logic oob_ready;
  gc_cand_t oob_head;

  mft_fifo #(
      .WIDTH($bits(gc_cand_t)),
      .DEPTH(OOB_DEPTH)
  ) u_oob_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_oob_valid),
      .o_ready(oob_ready),
      .i_data (i_oob),
      .o_valid(oob_valid),
      .i_ready(o_oob_pop),
      .o_data (oob_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // split beats into slots, lowest word first
  logic [BEAT_WORDS-1:0] taken_r;
  logic [BEAT_WORDS-1:0] remaining;
  logic [BEAT_WORDS-1:0] pick;
  logic [2:0] pick_word;
  logic exp_valid;
  logic exp_take;
  gc_cand_t exp_cand;

  assign remaining = beat_valid ? beat_head.mask & ~taken_r : '0;

  always_comb begin
    pick = '0;
    pick_word = '0;
    for (int w = BEAT_WORDS - 1; w >= 0; w--) begin
      if (remaining[w]) begin
        pick = '0;
        pick[w] = 1'b1;
        pick_word = 3'(w);
      end
    end
  end

  assign exp_valid = remaining != '0;
  assign exp_cand.lba = beat_head.data[32*pick_word+:32];
  assign exp_cand.ppa = '{
          channel: beat_head.die_id[DIE_ID_W-1-:CHANNEL_W],
          die: beat_head.die_id[DIE_W-1:0],
          plane: {beat_head.half, pick_word[2]},
          block: beat_head.block[pick_word[2]],
          page: beat_head.page,
          slot: pick_word[1:0]
      };
  assign beat_pop = beat_valid && (remaining == '0 || (exp_take && (remaining & ~pick) == '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= '0;
    end else if (beat_pop) begin
      taken_r <= '0;
    end else if (exp_take) begin
      taken_r <= taken_r | pick;
    end
  end

  // candidates, beats and oob results in turn
  logic cand_room;
  logic prefer_oob_r;

  assign exp_take  = exp_valid && cand_room && (!oob_valid || !prefer_oob_r);
  assign o_oob_pop = oob_valid && cand_room && !exp_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_oob_r <= 1'b0;
    end else if (exp_take || o_oob_pop) begin
      prefer_oob_r <= exp_take;
    end
  end

  mft_fifo #(
      .WIDTH($bits(gc_cand_t)),
      .DEPTH(2)
  ) u_cand_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(exp_take || o_oob_pop),
      .o_ready(cand_room),
      .i_data (exp_take ? exp_cand : oob_head),
      .o_valid(o_cand_valid),
      .i_ready(i_cand_ready),
      .o_data (o_cand),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign o_busy = beat_valid || oob_valid || o_cand_valid;

  // checks
  a_oob_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_oob_valid |-> oob_ready);
  a_cand_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cand_valid && !i_cand_ready |=> o_cand_valid && $stable(
      o_cand
  ));

endmodule
