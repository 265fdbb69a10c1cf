// The pacing counter and hold against a cycle model of the counter, at victim sizes up to the
// full 24-bit slot count, so that the counter runs well past its low part and saturates from there.
module gc_pace_tb;
  import mft_pkg::*;

  localparam int CYCLES = 400000;
  localparam int RESET_AT = 150000;
  localparam int STABLE = 20;

  logic clk;
  logic rst_n;
  mft_cfg_t cfg;
  logic [SB_W:0] free_count;
  logic taken;
  slots_t valid;
  slots_t capacity;
  logic active;
  logic host_placed;
  logic policy_offered;
  logic host_hold;

  mft_gc_pace u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_free_count    (free_count),
      .i_taken         (taken),
      .i_valid         (valid),
      .i_capacity      (capacity),
      .i_active        (active),
      .i_host_placed   (host_placed),
      .i_policy_offered(policy_offered),
      .o_host_hold     (host_hold)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // model
  longint m_counter;
  longint m_valid;
  longint m_capacity;
  bit m_host_r;
  bit m_offer_r;
  longint late_expect;
  bit want;
  int stable;

  // stimulus
  int cycle;
  int victim_left;
  int host_percent;
  int offer_percent;
  int errors;

  // reach of the stimulus
  int high_cycles;
  int carries;
  int borrows;
  int saturations;
  int hold_checks;
  int holds_seen;

  task automatic fail(input string what);
    if (errors < 10) $display("gc_pace_tb: cycle %0d: %s", cycle, what);
    errors++;
  endtask

  function automatic slots_t random_slots();
    case ($urandom_range(
        3
    ))
      0: return slots_t'($urandom_range(2000));
      1: return slots_t'($urandom_range(24'hFF_FFFF));
      2: return slots_t'(24'h80_0000 + $urandom_range(24'h7F_FFFF));
      default: return slots_t'($urandom_range(24'h3F_FFFF));
    endcase
  endfunction

  task automatic new_victim();
    capacity = random_slots();
    case ($urandom_range(
        5
    ))
      0: valid = capacity;
      1: valid = '0;
      default: valid = slots_t'($urandom_range(int'(capacity)));
    endcase
    victim_left = 2000 + $urandom_range(20000);
  endtask

  task automatic new_phase();
    case ($urandom_range(
        3
    ))
      0: begin
        host_percent  = 50;
        offer_percent = 5;
      end
      1: begin
        host_percent  = 5;
        offer_percent = 60;
      end
      2: begin
        host_percent  = 30;
        offer_percent = 30;
      end
      default: begin
        host_percent  = 0;
        offer_percent = 0;
      end
    endcase
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    victim_left = 0;
    host_percent = 0;
    offer_percent = 0;
    errors = 0;
    high_cycles = 0;
    carries = 0;
    borrows = 0;
    saturations = 0;
    hold_checks = 0;
    holds_seen = 0;
    cfg = '0;
    cfg.gc_start = 11'd8;
    cfg.reserve = 11'd4;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (cycle == RESET_AT);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_counter = 0;
      m_valid = 0;
      m_capacity = 0;
      m_host_r = 1'b0;
      m_offer_r = 1'b0;
      late_expect = 0;
      stable = 0;
      want = 1'b0;
    end else begin
      longint step;

      // counter seen in the next cycle, then the counter after the registered pulses
      late_expect = taken ? 0 : m_counter;
      step = 0;
      if (m_host_r) step += m_valid;
      if (m_offer_r) step -= m_capacity - m_valid;
      if (taken) begin
        m_counter = 0;
      end else if (m_counter + step < 0) begin
        saturations++;
        m_counter = 0;
      end else begin
        m_counter += step;
      end
      m_host_r  = host_placed && !taken;
      m_offer_r = policy_offered && !taken;
      if (taken) begin
        m_valid = longint'(valid);
        m_capacity = longint'(capacity);
      end
    end

    // next inputs
    cycle++;
    taken <= 1'b0;
    if (victim_left > 0) victim_left--;
    if (cycle % 700 == 0) new_phase();
    if (cycle % 300 == 1) free_count <= (SB_W + 1)'($urandom_range(int'(cfg.gc_start) + 3));
    if (victim_left == 0 && rst_n) begin
      new_victim();
      taken  <= 1'b1;
      active <= $urandom_range(9) != 0;
    end
    host_placed <= $urandom_range(99) < host_percent;
    policy_offered <= $urandom_range(99) < offer_percent;
  end

  // checks, away from the clock edge
  always @(negedge clk) begin
    if (rst_n) begin
      bit now;
      longint room;
      longint span;
      if (u_dut.counter_late != late_expect[47:0])
        fail($sformatf("counter %0d, expected %0d", u_dut.counter_late, late_expect));
      if (u_dut.high_r != '0) high_cycles++;
      if (u_dut.carry_r == 2'sd1) carries++;
      if (u_dut.carry_r == -2'sd1) borrows++;

      room = (longint'(free_count) > longint'(cfg.reserve)) ? longint'(free_count) - cfg.reserve : 0;
      span = longint'(cfg.gc_start) - longint'(cfg.reserve);
      now = active && m_counter * span > m_valid * m_capacity * room;
      if (now != want) begin
        want   = now;
        stable = 0;
      end else if (stable < STABLE) begin
        stable++;
      end
      if (stable >= STABLE) begin
        hold_checks++;
        if (host_hold != want)
          fail($sformatf(
               "hold %0d, expected %0d (counter %0d, valid %0d, capacity %0d, free %0d)",
               host_hold,
               want,
               m_counter,
               m_valid,
               m_capacity,
               free_count
               ));
      end
      if (host_hold) holds_seen++;
    end
    if (cycle == CYCLES) begin
      $display(
          "gc_pace_tb: %0d cycles with a high part, %0d carries, %0d borrows, %0d saturations, %0d hold checks, %0d cycles held",
          high_cycles, carries, borrows, saturations, hold_checks, holds_seen);
      if (high_cycles == 0 || carries == 0 || borrows == 0 || saturations == 0 || holds_seen == 0 ||
          hold_checks < CYCLES / 2)
        fail("the stimulus did not reach the high part, a carry, a borrow, a saturation or a hold");
      if (errors != 0) $fatal(1, "gc_pace_tb: FAIL, %0d errors", errors);
      $display("gc_pace_tb: PASS");
      $finish;
    end
  end

endmodule
