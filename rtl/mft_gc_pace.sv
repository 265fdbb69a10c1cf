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
  localparam int unsigned HALF_W = 2 * CHUNK_W + LIMIT_W + 1;
  localparam int unsigned PRODUCT_W = COUNTER_W + LIMIT_W;
  localparam int unsigned CAP_HALF_W = 3 * CHUNK_W + 1;
  localparam int unsigned SETTLE = 8;

  // victim constants
  slots_t valid_r;
  slots_t capacity_r;
  slots_t spare_r;
  logic signed [COUNTER_W:0] both_r;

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
    both_r <= (COUNTER_W + 1)'(valid_r) - (COUNTER_W + 1)'(spare_r);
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
  logic [COUNTER_W-1:0] counter_r;
  logic signed [COUNTER_W:0] step;
  logic signed [COUNTER_W:0] counter_sum;

  always_comb begin
    case ({
      host_placed_r, policy_offered_r
    })
      2'b10:   step = (COUNTER_W + 1)'(valid_r);
      2'b01:   step = -(COUNTER_W + 1)'(spare_r);
      2'b11:   step = both_r;
      default: step = '0;
    endcase
  end

  assign counter_sum = $signed({1'b0, counter_r}) + step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counter_r <= '0;
    end else if (i_taken || counter_sum < 0) begin
      counter_r <= '0;
    end else begin
      counter_r <= counter_sum[COUNTER_W-1:0];
    end
  end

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

  // both sides of the window test, a 48-bit factor times an 11-bit factor in three stages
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
      lhs_part_r[p] <= counter_r[CHUNK_W*p+:CHUNK_W] * span_r;
      rhs_part_r[p] <= cap_product_r[CHUNK_W*p+:CHUNK_W] * room_r;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_taken |=> counter_r == '0);

endmodule
