module mft_gc_pace
  import mft_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input mft_cfg_t          i_cfg,
    input logic     [SB_W:0] i_free_count,

    // policy victim
    input logic   i_taken,
    input slots_t i_valid,
    input slots_t i_capacity,
    input logic   i_active,

    // slots counted
    input logic i_host_placed,
    input logic i_policy_offered,

    output logic o_host_hold
);

  localparam int unsigned COUNTER_W = 48;
  localparam int unsigned LIMIT_W = 11;
  localparam int unsigned CHUNK_W = 12;
  localparam int unsigned PART_W = CHUNK_W + LIMIT_W;
  localparam int unsigned FACTOR_LOW_W = 6;
  localparam int unsigned FACTOR_HIGH_W = LIMIT_W - FACTOR_LOW_W;
  localparam int unsigned HALF_W = 2 * CHUNK_W + LIMIT_W + 1;
  localparam int unsigned PRODUCT_W = COUNTER_W + LIMIT_W;
  localparam int unsigned CAP_HALF_W = 3 * CHUNK_W + 1;
  localparam int unsigned SETTLE = 8;
  localparam int unsigned LOW_W = $bits(slots_t) + 1;
  localparam int unsigned HIGH_W = COUNTER_W - LOW_W;
  localparam int unsigned STEP_W = LOW_W + 2;

  // victim constants
  slots_t valid_r;
  slots_t capacity_r;
  slots_t spare_r;
  logic signed [STEP_W-1:0] both_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      capacity_r <= '0;
      spare_r <= '0;
    end else if (i_taken) begin
      valid_r <= i_valid;
      capacity_r <= i_capacity;
      spare_r <= i_capacity - i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    both_r <= $signed(STEP_W'(valid_r)) - $signed(STEP_W'(spare_r));
  end

  // slot pulses
  // Both pulses come from placement's event choice, so they are registered before the counter's
  // add. A pulse in the cycle a victim is taken is dropped, as the cleared counter would drop it.
  logic host_placed_r;
  logic policy_offered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_placed_r <= 1'b0;
      policy_offered_r <= 1'b0;
    end else begin
      host_placed_r <= i_host_placed && !i_taken;
      policy_offered_r <= i_policy_offered && !i_taken;
    end
  end

  // counter, cleared at each policy victim and saturating at zero
  // The counter is a low part one bit wider than a step and a high part that adds the low part's
  // carry one cycle later, so that no add spans all 48 bits. The high part with the low part of
  // the cycle before gives the counter one cycle late, which the window test reads.
  logic [LOW_W-1:0] low_r;
  logic [LOW_W-1:0] low_late_r;
  logic [HIGH_W-1:0] high_r;
  logic signed [1:0] carry_r;
  logic signed [STEP_W-1:0] step;
  logic signed [STEP_W-1:0] low_sum;
  logic high_zero;
  logic [COUNTER_W-1:0] counter_late;

  always_comb begin
    case ({
      host_placed_r, policy_offered_r
    })
      2'b10:   step = $signed(STEP_W'(valid_r));
      2'b01:   step = -$signed(STEP_W'(spare_r));
      2'b11:   step = both_r;
      default: step = '0;
    endcase
  end

  assign low_sum   = $signed(STEP_W'(low_r)) + step;

  // A step is below 2^24 in size, so the counter can fall below zero only from below 2^24, where
  // the high part and its pending carry are both zero.
  assign high_zero = high_r == '0 && carry_r == 2'sd0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r   <= '0;
      high_r  <= '0;
      carry_r <= '0;
    end else if (i_taken || (high_zero && low_sum < 0)) begin
      low_r   <= '0;
      high_r  <= '0;
      carry_r <= '0;
    end else begin
      low_r   <= low_sum[LOW_W-1:0];
      high_r  <= high_r + {{(HIGH_W - 2) {carry_r[1]}}, carry_r};
      carry_r <= low_sum[STEP_W-1:LOW_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_taken) begin
      low_late_r <= '0;
    end else begin
      low_late_r <= low_r;
    end
  end

  assign counter_late = {high_r, low_late_r};

  // window factors, the free count clamped at RESERVE
  logic [LIMIT_W-1:0] span_r;
  logic [LIMIT_W-1:0] room_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_r <= '0;
      room_r <= '0;
    end else begin
      span_r <= (i_cfg.gc_start > i_cfg.reserve) ? i_cfg.gc_start - i_cfg.reserve : '0;
      room_r <= (i_free_count > i_cfg.reserve) ? i_free_count - i_cfg.reserve : '0;
    end
  end

  // valid times capacity in three stages
  logic [2*CHUNK_W-1:0] cap_part_r[4];
  logic [CAP_HALF_W-1:0] cap_low_r;
  logic [CAP_HALF_W-1:0] cap_high_r;
  logic [COUNTER_W-1:0] cap_product_r;

  always_ff @(posedge i_clk) begin
    cap_part_r[0] <= valid_r[CHUNK_W-1:0] * capacity_r[CHUNK_W-1:0];
    cap_part_r[1] <= valid_r[CHUNK_W-1:0] * capacity_r[2*CHUNK_W-1:CHUNK_W];
    cap_part_r[2] <= valid_r[2*CHUNK_W-1:CHUNK_W] * capacity_r[CHUNK_W-1:0];
    cap_part_r[3] <= valid_r[2*CHUNK_W-1:CHUNK_W] * capacity_r[2*CHUNK_W-1:CHUNK_W];
    cap_low_r <= CAP_HALF_W'(cap_part_r[0]) + CAP_HALF_W'({cap_part_r[1], CHUNK_W'(0)});
    cap_high_r <= CAP_HALF_W'(cap_part_r[2]) + CAP_HALF_W'({cap_part_r[3], CHUNK_W'(0)});
    cap_product_r <= COUNTER_W'(cap_low_r) + COUNTER_W'({cap_high_r, CHUNK_W'(0)});
  end

  // both sides of the window test, a 48-bit factor times an 11-bit factor in four stages
  // Each 12-bit chunk is multiplied by the two halves of the factor apart, because a whole 12 by
  // 11 multiply from one register misses the clock.
  logic [CHUNK_W+FACTOR_LOW_W-1:0] lhs_low_part_r[4];
  logic [CHUNK_W+FACTOR_HIGH_W-1:0] lhs_high_part_r[4];
  logic [CHUNK_W+FACTOR_LOW_W-1:0] rhs_low_part_r[4];
  logic [CHUNK_W+FACTOR_HIGH_W-1:0] rhs_high_part_r[4];
  logic [PART_W-1:0] lhs_part_r[4];
  logic [PART_W-1:0] rhs_part_r[4];
  logic [HALF_W-1:0] lhs_low_r;
  logic [HALF_W-1:0] lhs_high_r;
  logic [HALF_W-1:0] rhs_low_r;
  logic [HALF_W-1:0] rhs_high_r;
  logic [PRODUCT_W-1:0] lhs_r;
  logic [PRODUCT_W-1:0] rhs_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 4; p++) begin
      lhs_low_part_r[p] <= counter_late[CHUNK_W*p+:CHUNK_W] * span_r[FACTOR_LOW_W-1:0];
      lhs_high_part_r[p] <= counter_late[CHUNK_W*p+:CHUNK_W] * span_r[LIMIT_W-1:FACTOR_LOW_W];
      rhs_low_part_r[p] <= cap_product_r[CHUNK_W*p+:CHUNK_W] * room_r[FACTOR_LOW_W-1:0];
      rhs_high_part_r[p] <= cap_product_r[CHUNK_W*p+:CHUNK_W] * room_r[LIMIT_W-1:FACTOR_LOW_W];
      lhs_part_r[p] <= PART_W'(lhs_low_part_r[p]) + {lhs_high_part_r[p], FACTOR_LOW_W'(0)};
      rhs_part_r[p] <= PART_W'(rhs_low_part_r[p]) + {rhs_high_part_r[p], FACTOR_LOW_W'(0)};
    end
    lhs_low_r <= HALF_W'(lhs_part_r[0]) + HALF_W'({lhs_part_r[1], CHUNK_W'(0)});
    lhs_high_r <= HALF_W'(lhs_part_r[2]) + HALF_W'({lhs_part_r[3], CHUNK_W'(0)});
    rhs_low_r <= HALF_W'(rhs_part_r[0]) + HALF_W'({rhs_part_r[1], CHUNK_W'(0)});
    rhs_high_r <= HALF_W'(rhs_part_r[2]) + HALF_W'({rhs_part_r[3], CHUNK_W'(0)});
    lhs_r <= PRODUCT_W'(lhs_low_r) + PRODUCT_W'({lhs_high_r, (2 * CHUNK_W)'(0)});
    rhs_r <= PRODUCT_W'(rhs_low_r) + PRODUCT_W'({rhs_high_r, (2 * CHUNK_W)'(0)});
  end

  // the hold waits for the products of a new victim
  logic [$clog2(SETTLE+1)-1:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
      o_host_hold <= 1'b0;
    end else begin
      if (i_taken) begin
        settle_r <= ($clog2(SETTLE + 1))'(SETTLE);
      end else if (settle_r != '0) begin
        settle_r <= settle_r - 1'b1;
      end
      o_host_hold <= i_active && settle_r == '0 && !i_taken && lhs_r > rhs_r;
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^i_cfg;

  // checks
  a_counter_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_taken |=> low_r == '0 && high_r == '0 && carry_r == '0 && counter_late == '0);
  a_carry_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) carry_r != -2'sd2);

endmodule
