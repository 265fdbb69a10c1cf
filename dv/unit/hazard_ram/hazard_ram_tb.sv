// The banked RAM is driven like the LBA table drives it: every admitted event reads one address
// and may write LATENCY cycles later, and nothing is admitted while the hold is asserted. Inputs
// change on the falling edge, and an array model gives the data of every read.
module hazard_ram_tb;

  localparam int WIDTH = 40;
  localparam int DEPTH = 64;
  localparam int BANKS = 8;
  localparam int SLOTS = 5;
  localparam int LATENCY = 2;
  localparam int CYCLES = 200000;
  localparam int ADDR_W = $clog2(DEPTH);

  logic clk;
  logic rst_n;
  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic hold;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  mft_hazard_ram #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .BANKS  (BANKS),
      .SLOTS  (SLOTS),
      .LATENCY(LATENCY)
  ) u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .o_hold   (hold)
  );

  // xorshift32
  int unsigned rng_state;
  function automatic int unsigned rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic logic [WIDTH-1:0] rand_data();
    return {8'(rand32()), rand32()};
  endfunction

  // Addresses are drawn from all banks, from one bank, or from two addresses of one bank, so
  // that reads and writes meet on one bank and on one address.
  int mode;
  // A sub-bank is the address folded onto its low three bits, so row r of sub-bank b lies at
  // r * BANKS + (b ^ r).
  function automatic logic [ADDR_W-1:0] rand_addr();
    int row;
    row = (mode == 1) ? int'(rand32() % (DEPTH / BANKS)) : int'(rand32() % 2);
    case (mode)
      0: return ADDR_W'(rand32() % DEPTH);
      1: return ADDR_W'(row * BANKS + (3 ^ row));
      default: return ADDR_W'(row * BANKS + (5 ^ row));
    endcase
  endfunction

  logic [WIDTH-1:0] model[DEPTH];
  bit pending_valid[LATENCY];
  logic [ADDR_W-1:0] pending_addr[LATENCY];
  logic [WIDTH-1:0] pending_data[LATENCY];
  bit expected_valid;
  logic [WIDTH-1:0] expected;
  logic [ADDR_W-1:0] expected_addr;
  bit forward_valid;
  logic [ADDR_W-1:0] forward_addr;
  logic [WIDTH-1:0] forward_data;
  logic [WIDTH-1:0] seen;
  int errors;
  int reads;
  int holds;
  int same_address;
  int seed;
  int admit_percent;
  int write_percent;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 32'(seed) | 1;
    errors = 0;
    reads = 0;
    holds = 0;
    same_address = 0;
    mode = 0;
    admit_percent = 100;
    write_percent = 100;
    expected_valid = 1'b0;
    forward_valid = 1'b0;
    rst_n = 1'b0;
    rd_en = 1'b0;
    rd_addr = '0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    for (int i = 0; i < LATENCY; i++) begin
      pending_valid[i] = 1'b0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // fill every address, as the block clears its RAMs after reset
    for (int i = 0; i < DEPTH; i++) begin
      wr_en = 1'b1;
      wr_addr = ADDR_W'(i);
      wr_data = rand_data();
      model[i] = wr_data;
      @(negedge clk);
    end
    wr_en = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 2000 == 0) begin
        mode = int'(rand32() % 3);
        admit_percent = 50 + int'(rand32() % 51);
        write_percent = 30 + int'(rand32() % 71);
      end

      // check the read of the previous cycle, with the write of that cycle forwarded
      if (expected_valid) begin
        seen = (forward_valid && forward_addr == expected_addr) ? forward_data : rd_data;
        if (seen !== expected) begin
          if (errors < 10) begin
            $display("cycle %0d: address %0d read %h, expected %h", cycle, expected_addr, seen,
                     expected);
          end
          errors++;
        end
        reads++;
      end

      // the write of an event admitted LATENCY cycles ago
      wr_en   = pending_valid[LATENCY-1];
      wr_addr = pending_addr[LATENCY-1];
      wr_data = pending_data[LATENCY-1];
      for (int i = LATENCY - 1; i > 0; i--) begin
        pending_valid[i] = pending_valid[i-1];
        pending_addr[i]  = pending_addr[i-1];
        pending_data[i]  = pending_data[i-1];
      end

      // admission
      if (hold) begin
        holds++;
      end
      rd_en = !hold && int'(rand32() % 100) < admit_percent;
      rd_addr = rand_addr();
      pending_valid[0] = rd_en && int'(rand32() % 100) < write_percent;
      pending_addr[0] = (rand32() % 2 == 0) ? rd_addr : rand_addr();
      pending_data[0] = rand_data();

      expected_valid = rd_en;
      expected_addr = rd_addr;
      forward_valid = wr_en;
      forward_addr = wr_addr;
      forward_data = wr_data;
      if (rd_en && wr_en && rd_addr == wr_addr) begin
        same_address++;
      end
      if (wr_en) begin
        model[wr_addr] = wr_data;
      end
      expected = model[rd_addr];
      @(negedge clk);
    end

    $display("hazard_ram: %0d reads, %0d hold cycles, %0d same-address cycles, %0d errors", reads,
             holds, same_address, errors);
    if (errors != 0 || reads < CYCLES / 4 || holds == 0 || same_address == 0) begin
      $display("hazard_ram: FAILED");
      $fatal(1);
    end
    $display("hazard_ram: PASSED");
    $finish;
  end

endmodule
