// One FIFO under random traffic against a queue model. Inputs are driven on the falling edge
// and the handshakes that the next rising edge will complete are applied to the model.
module common_fifo_check #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 4,
    parameter bit USE_RAM = 1'b0,
    parameter int CYCLES  = 20000
) (
    input  logic        clk,
    input  int unsigned i_seed,
    input  logic        i_start,
    output logic        o_done,
    output int          o_errors,
    output int          o_pops
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  // an entry written to the RAM version reaches o_valid three edges after its push
  localparam int STARVE_LIMIT = USE_RAM ? 2 : 0;
  localparam int PHASE_CYCLES = 500;
  localparam int FULL_RATE_PHASE = 7;
  localparam int WARM_UP = 10;

  logic rst_n;
  logic i_valid;
  logic o_ready;
  logic [WIDTH-1:0] i_data;
  logic o_valid;
  logic i_ready;
  logic [WIDTH-1:0] o_data;
  logic [COUNT_W-1:0] o_count;
  logic o_empty;
  logic o_full;

  if (USE_RAM) begin : g_ram
    mft_fifo_ram #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk  (clk),
        .i_rst_n  (rst_n),
        .i_valid(i_valid),
        .o_ready(o_ready),
        .i_data (i_data),
        .o_valid(o_valid),
        .i_ready(i_ready),
        .o_data (o_data),
        .o_count(o_count),
        .o_empty(o_empty),
        .o_full (o_full)
    );
  end else begin : g_reg
    mft_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk  (clk),
        .i_rst_n  (rst_n),
        .i_valid(i_valid),
        .o_ready(o_ready),
        .i_data (i_data),
        .o_valid(o_valid),
        .i_ready(i_ready),
        .o_data (o_data),
        .o_count(o_count),
        .o_empty(o_empty),
        .o_full (o_full)
    );
  end

  // xorshift32
  int unsigned rng_state;
  function automatic int unsigned rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic logic [WIDTH-1:0] rand_data();
    logic [WIDTH-1:0] value = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      value = (value << 32) ^ WIDTH'(rand32());
    end
    return value;
  endfunction

  logic [WIDTH-1:0] model_q[$];
  int errors;
  int pops;
  int starve;
  int reset_left;
  int push_percent;
  int pop_percent;
  int full_rate_pops;
  bit reset_seen;
  bit hold_offer;

  task automatic error(input string what);
    if (errors < 10) begin
      $display("%m: cycle %0t: %s (model %0d entries)", $time, what, model_q.size());
    end
    errors++;
  endtask

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    o_pops = 0;
    rst_n = 1'b0;
    i_valid = 1'b0;
    i_ready = 1'b0;
    i_data = '0;
    errors = 0;
    pops = 0;
    starve = 0;
    reset_left = 2;
    push_percent = 50;
    pop_percent = 50;
    full_rate_pops = 0;
    reset_seen = 1'b1;
    hold_offer = 1'b0;
    wait (i_start);
    rng_state = i_seed | 1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int phase;
      bit full_rate;
      @(negedge clk);

      // traffic mix per phase
      phase = cycle / PHASE_CYCLES;
      full_rate = (phase == FULL_RATE_PHASE) && (DEPTH >= (USE_RAM ? 4 : 2));
      if (cycle % PHASE_CYCLES == 0) begin
        push_percent = int'(rand32() % 101);
        pop_percent  = int'(rand32() % 101);
      end

      // reset in mid traffic
      if (reset_left == 0 && !full_rate && rand32() % 600 == 0) begin
        reset_left = 1 + int'(rand32() % 3);
      end
      rst_n = (reset_left == 0);
      if (reset_left > 0) begin
        reset_left--;
      end

      // producer keeps an offer until it is taken, except for random withdrawals
      if (!(hold_offer && rand32() % 8 != 0)) begin
        i_valid = full_rate || (int'(rand32() % 100) < push_percent);
        i_data  = rand_data();
      end
      i_ready = full_rate || (int'(rand32() % 100) < pop_percent);
      #1;

      // outputs against the model
      if (o_count != COUNT_W'(model_q.size())) begin
        error($sformatf("o_count %0d", o_count));
      end
      if (o_empty != (model_q.size() == 0)) begin
        error("o_empty wrong");
      end
      if (o_full != (model_q.size() == DEPTH)) begin
        error("o_full wrong");
      end
      if (reset_seen && (o_ready || o_valid)) begin
        error("handshake offered in or right after reset");
      end
      if (o_ready && model_q.size() >= DEPTH) begin
        error("o_ready while full");
      end
      if (!o_ready && !reset_seen && model_q.size() < DEPTH) begin
        error("o_ready low with room");
      end
      if (o_valid) begin
        if (model_q.size() == 0) begin
          error("o_valid while empty");
        end else if (o_data != model_q[0]) begin
          error($sformatf("o_data %h expected %h", o_data, model_q[0]));
        end
      end
      if (!o_valid && model_q.size() != 0 && !reset_seen) begin
        starve++;
        if (starve > STARVE_LIMIT) begin
          error("o_valid late");
        end
      end else begin
        starve = 0;
      end

      // the coming edge
      hold_offer = i_valid && !o_ready;
      if (!rst_n) begin
        model_q.delete();
        hold_offer = 1'b0;
      end else begin
        if (o_valid && i_ready && model_q.size() != 0) begin
          void'(model_q.pop_front());
          pops++;
          if (full_rate && cycle % PHASE_CYCLES >= WARM_UP) begin
            full_rate_pops++;
          end
        end
        if (i_valid && o_ready) begin
          model_q.push_back(i_data);
        end
      end
      reset_seen = !rst_n;
    end

    if (DEPTH >= (USE_RAM ? 4 : 2) && full_rate_pops != PHASE_CYCLES - WARM_UP) begin
      error($sformatf("%0d pops in %0d full rate cycles", full_rate_pops, PHASE_CYCLES - WARM_UP));
    end
    if (pops < CYCLES / 10) begin
      error($sformatf("only %0d pops", pops));
    end
    o_errors = errors;
    o_pops   = pops;
    o_done   = 1'b1;
  end

endmodule
