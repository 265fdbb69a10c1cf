// One RAM under random reads and writes against an array model. Inputs are driven on the
// falling edge and the model applies the access that the next rising edge performs.
module common_ram_check #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 16,
    parameter bit ONE_PORT = 1'b1,
    parameter int CYCLES = 20000
) (
    input  logic        clk,
    input  int unsigned i_seed,
    input  logic        i_start,
    output logic        o_done,
    output int          o_errors,
    output int          o_reads
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int WINDOW = 4;

  logic rst_n;
  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] rdata;

  if (ONE_PORT) begin : g_sp
    mft_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk  (clk),
        .i_rst_n  (rst_n),
        .i_en   (en),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );
  end else begin : g_1r1w
    mft_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(rdata),
        .i_wr_en  (wr_en),
        .i_wr_addr(wr_addr),
        .i_wr_data(wr_data)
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

  // half the accesses fall in a small window so that they meet on one address
  function automatic logic [ADDR_W-1:0] rand_addr();
    if (rand32() % 2 == 0) begin
      return ADDR_W'(rand32() % ((DEPTH < WINDOW) ? DEPTH : WINDOW));
    end
    return ADDR_W'(rand32() % DEPTH);
  endfunction

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  int errors;
  int reads;
  int write_percent;
  int read_percent;

  task automatic error(input string what);
    if (errors < 10) begin
      $display("%m: cycle %0t: %s", $time, what);
    end
    errors++;
  endtask

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    o_reads = 0;
    rst_n = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    rd_en = 1'b0;
    rd_addr = '0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    expected = '0;
    expected_known = 1'b0;
    errors = 0;
    reads = 0;
    write_percent = 50;
    read_percent = 50;
    for (int i = 0; i < DEPTH; i++) begin
      written[i] = 1'b0;
    end
    wait (i_start);
    rng_state = i_seed | 1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 1000 == 0) begin
        write_percent = int'(rand32() % 101);
        read_percent  = int'(rand32() % 101);
      end

      // the contents survive a reset
      rst_n = !(cycle < 2 || rand32() % 500 == 0);

      if (ONE_PORT) begin
        en = int'(rand32() % 100) < (write_percent + read_percent) / 2 + 10;
        we = int'(rand32() % 100) < write_percent;
        addr = rand_addr();
        wdata = rand_data();
      end else begin
        rd_en   = int'(rand32() % 100) < read_percent;
        wr_en   = int'(rand32() % 100) < write_percent;
        wr_addr = rand_addr();
        wr_data = rand_data();
        rd_addr = (rand32() % 4 == 0) ? wr_addr : rand_addr();
      end
      #1;

      // read data of the last read, held since
      if (expected_known) begin
        if (rdata != expected) begin
          error($sformatf("read data %h expected %h", rdata, expected));
        end
        reads++;
      end

      // the coming edge reads before it writes
      if (ONE_PORT) begin
        if (en && !we) begin
          expected = model[addr];
          expected_known = written[addr];
        end
        if (en && we) begin
          model[addr]   = wdata;
          written[addr] = 1'b1;
        end
      end else begin
        if (rd_en) begin
          expected = model[rd_addr];
          expected_known = written[rd_addr];
        end
        if (wr_en) begin
          model[wr_addr]   = wr_data;
          written[wr_addr] = 1'b1;
        end
      end
    end

    if (reads < CYCLES / 10) begin
      error($sformatf("only %0d checked cycles", reads));
    end
    o_errors = errors;
    o_reads  = reads;
    o_done   = 1'b1;
  end

endmodule
