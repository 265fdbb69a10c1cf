module mft_blkmgr_recount
  import mft_pkg::*;
#(
    localparam int unsigned WINDOW   = 64,
    localparam int unsigned WINDOW_W = $clog2(WINDOW),
    localparam int unsigned ADVANCE  = 4
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,
    input logic     i_sweep,

    // decoded record at the count stage
    input  logic i_count_valid,
    input  lba_t i_count_lba,
    input  logic i_count_walk,
    input  logic i_count_poisoned,
    output logic o_write_live,
    output logic o_write_shadow,
    output logic o_walked,

    // set control
    input  logic i_sets_idle,
    output logic o_hold,
    output logic o_live,
    output logic o_clear,
    output sb_t  o_clear_sb,
    output logic o_refresh,

    // recount channel
    input  logic i_start_valid,
    output logic o_start_ready,
    output logic o_wanted,
    output logic o_busy,
    output logic o_done
);

  logic running_r;
  logic wanted_r;
  logic swap_r;
  logic live_r;
  logic clear_r;
  sb_t clear_sb_r;
  lba_t base_r;
  lba_t base_end_r;
  logic [WINDOW-1:0] window_r;
  logic [WINDOW-1:0] window_nxt;
  logic [$clog2(ADVANCE+1)-1:0] advance;
  lba_t base_next;
  lba_t base_end_next;
  logic start;
  logic flip;
  logic walk_record;
  logic bit_taken;

  // walked lbas: below the base, or marked in the window at their low bits
  assign walk_record = i_count_valid && i_count_walk;
  assign o_walked = running_r && (i_count_lba < base_r ||
      (i_count_lba < base_end_r && window_r[i_count_lba[WINDOW_W-1:0]]));
  assign o_write_live = !i_count_walk;
  assign o_write_shadow = running_r && (i_count_walk || o_walked);

  // the base moves past up to four walked lbas a cycle
  always_comb begin
    logic run;
    logic [WINDOW_W-1:0] index;
    advance = '0;
    run = 1'b1;
    for (int k = 0; k < ADVANCE; k++) begin
      index = base_r[WINDOW_W-1:0] + WINDOW_W'(k);
      run   = run && window_r[index];
      if (run) begin
        advance = ($clog2(ADVANCE + 1))'(k + 1);
      end
    end
  end

  // Every possible next base is summed from the registers, so the advance only selects one and
  // no carry chain follows the window lookup.
  always_comb begin
    base_next = base_r;
    base_end_next = base_end_r;
    for (int k = 1; k <= ADVANCE; k++) begin
      if (int'(advance) == k) begin
        base_next = base_r + lba_t'(k);
        base_end_next = base_end_r + lba_t'(k);
      end
    end
  end

  always_comb begin
    logic [WINDOW_W-1:0] index;
    window_nxt = window_r;
    for (int k = 0; k < ADVANCE; k++) begin
      index = base_r[WINDOW_W-1:0] + WINDOW_W'(k);
      if (k < int'(advance)) begin
        window_nxt[index] = 1'b0;
      end
    end
    if (walk_record) begin
      window_nxt[i_count_lba[WINDOW_W-1:0]] = 1'b1;
    end
  end

  assign start = i_start_valid && o_start_ready;
  assign flip  = swap_r && i_sets_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      wanted_r <= 1'b0;
      swap_r <= 1'b0;
      live_r <= 1'b0;
      clear_r <= 1'b0;
      clear_sb_r <= '0;
      base_r <= '0;
      base_end_r <= lba_t'(WINDOW);
      window_r <= '0;
    end else begin
      if (start) begin
        running_r <= 1'b1;
        base_r <= '0;
        base_end_r <= lba_t'(WINDOW);
        window_r <= '0;
      end else if (running_r && !swap_r) begin
        base_r <= base_next;
        base_end_r <= base_end_next;
        window_r <= window_nxt;
        if (base_r >= i_cfg.max_lba) begin
          swap_r <= 1'b1;
        end
      end

      if (flip) begin
        swap_r <= 1'b0;
        running_r <= 1'b0;
        live_r <= !live_r;
        clear_r <= 1'b1;
        clear_sb_r <= '0;
      end else if (clear_r) begin
        clear_sb_r <= clear_sb_r + 1'b1;
        if (clear_sb_r == sb_t'(NUM_SUPERBLOCKS - 1)) begin
          clear_r <= 1'b0;
        end
      end

      if (i_count_valid && i_count_poisoned && !i_count_walk) begin
        wanted_r <= 1'b1;
      end else if (start) begin
        wanted_r <= 1'b0;
      end
    end
  end

  // A walk record can arrive while its window bit still marks the lba 64 below, which is walked
  // but not yet passed by the base when the result stream was held. It waits until the base moves.
  assign bit_taken = running_r && i_count_walk && window_r[i_count_lba[WINDOW_W-1:0]];

  // results wait while the sets drain for the swap
  assign o_hold = swap_r || bit_taken;
  assign o_live = live_r;
  assign o_clear = clear_r;
  assign o_clear_sb = clear_sb_r;
  assign o_refresh = flip;

  assign o_start_ready = !i_sweep && !running_r && !clear_r;
  assign o_wanted = wanted_r && !running_r;
  assign o_busy = wanted_r || running_r;
  assign o_done = flip;

  logic unused_cfg;
  assign unused_cfg = ^i_cfg;

  // checks
  a_walk_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_record && running_r |-> i_count_lba >= base_r && i_count_lba < base_end_r);
  a_walk_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_record && running_r |-> !window_r[i_count_lba[WINDOW_W-1:0]]);
  a_walk_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_record |-> running_r && !swap_r);
  a_base_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) base_end_r == base_r + lba_t'(WINDOW));
  a_start_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid && !o_start_ready |=> i_start_valid);

endmodule
