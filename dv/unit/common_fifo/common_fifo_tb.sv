module common_fifo_tb;

  localparam int CONFIGS = 14;

  logic clk;
  int unsigned seed;
  logic start = 1'b0;
  logic [CONFIGS-1:0] done;
  int errors[CONFIGS];
  int pops[CONFIGS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  common_fifo_check #(
      .WIDTH  (8),
      .DEPTH  (1),
      .USE_RAM(1'b0)
  ) u_reg_1 (
      .clk(clk),
      .i_seed(seed + 1),
      .i_start(start),
      .o_done(done[0]),
      .o_errors(errors[0]),
      .o_pops(pops[0])
  );
  common_fifo_check #(
      .WIDTH  (8),
      .DEPTH  (2),
      .USE_RAM(1'b0)
  ) u_reg_2 (
      .clk(clk),
      .i_seed(seed + 2),
      .i_start(start),
      .o_done(done[1]),
      .o_errors(errors[1]),
      .o_pops(pops[1])
  );
  common_fifo_check #(
      .WIDTH  (16),
      .DEPTH  (5),
      .USE_RAM(1'b0)
  ) u_reg_5 (
      .clk(clk),
      .i_seed(seed + 3),
      .i_start(start),
      .o_done(done[2]),
      .o_errors(errors[2]),
      .o_pops(pops[2])
  );
  common_fifo_check #(
      .WIDTH  (33),
      .DEPTH  (8),
      .USE_RAM(1'b0)
  ) u_reg_8 (
      .clk(clk),
      .i_seed(seed + 4),
      .i_start(start),
      .o_done(done[3]),
      .o_errors(errors[3]),
      .o_pops(pops[3])
  );
  common_fifo_check #(
      .WIDTH  (64),
      .DEPTH  (64),
      .USE_RAM(1'b0)
  ) u_reg_64 (
      .clk(clk),
      .i_seed(seed + 5),
      .i_start(start),
      .o_done(done[4]),
      .o_errors(errors[4]),
      .o_pops(pops[4])
  );
  common_fifo_check #(
      .WIDTH  (1),
      .DEPTH  (3),
      .USE_RAM(1'b0)
  ) u_reg_3 (
      .clk(clk),
      .i_seed(seed + 6),
      .i_start(start),
      .o_done(done[5]),
      .o_errors(errors[5]),
      .o_pops(pops[5])
  );
  common_fifo_check #(
      .WIDTH  (8),
      .DEPTH  (1),
      .USE_RAM(1'b1)
  ) u_ram_1 (
      .clk(clk),
      .i_seed(seed + 7),
      .i_start(start),
      .o_done(done[6]),
      .o_errors(errors[6]),
      .o_pops(pops[6])
  );
  common_fifo_check #(
      .WIDTH  (8),
      .DEPTH  (2),
      .USE_RAM(1'b1)
  ) u_ram_2 (
      .clk(clk),
      .i_seed(seed + 8),
      .i_start(start),
      .o_done(done[7]),
      .o_errors(errors[7]),
      .o_pops(pops[7])
  );
  common_fifo_check #(
      .WIDTH  (16),
      .DEPTH  (3),
      .USE_RAM(1'b1)
  ) u_ram_3 (
      .clk(clk),
      .i_seed(seed + 9),
      .i_start(start),
      .o_done(done[8]),
      .o_errors(errors[8]),
      .o_pops(pops[8])
  );
  common_fifo_check #(
      .WIDTH  (32),
      .DEPTH  (4),
      .USE_RAM(1'b1)
  ) u_ram_4 (
      .clk(clk),
      .i_seed(seed + 10),
      .i_start(start),
      .o_done(done[9]),
      .o_errors(errors[9]),
      .o_pops(pops[9])
  );
  common_fifo_check #(
      .WIDTH  (40),
      .DEPTH  (300),
      .USE_RAM(1'b1)
  ) u_ram_300 (
      .clk(clk),
      .i_seed(seed + 11),
      .i_start(start),
      .o_done(done[10]),
      .o_errors(errors[10]),
      .o_pops(pops[10])
  );
  common_fifo_check #(
      .WIDTH  (128),
      .DEPTH  (64),
      .USE_RAM(1'b1)
  ) u_ram_64 (
      .clk(clk),
      .i_seed(seed + 12),
      .i_start(start),
      .o_done(done[11]),
      .o_errors(errors[11]),
      .o_pops(pops[11])
  );

  common_fifo_check #(
      .WIDTH  (20),
      .DEPTH  (1024),
      .USE_RAM(1'b1)
  ) u_one_port_1024 (
      .clk(clk),
      .i_seed(seed + 13),
      .i_start(start),
      .o_done(done[12]),
      .o_errors(errors[12]),
      .o_pops(pops[12])
  );
  common_fifo_check #(
      .WIDTH  (15),
      .DEPTH  (512),
      .USE_RAM(1'b1)
  ) u_one_port_512 (
      .clk(clk),
      .i_seed(seed + 14),
      .i_start(start),
      .o_done(done[13]),
      .o_errors(errors[13]),
      .o_pops(pops[13])
  );

  initial begin
    int passed;
    int failed;
    int total_pops;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    start = 1'b1;
    wait (&done);
    passed = 0;
    failed = 0;
    total_pops = 0;
    for (int i = 0; i < CONFIGS; i++) begin
      total_pops += pops[i];
      if (errors[i] == 0) begin
        passed++;
      end else begin
        failed++;
      end
    end
    $display("%0d entries checked through %0d FIFOs", total_pops, CONFIGS);
    $display("common_fifo: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "common_fifo failed");
    end
    $finish;
  end

endmodule
