module common_ram_tb;

  localparam int CONFIGS = 8;

  logic clk;
  int unsigned seed;
  logic start;
  logic [CONFIGS-1:0] done;
  int errors[CONFIGS];
  int reads[CONFIGS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  common_ram_check #(
      .WIDTH(1),
      .DEPTH(1),
      .ONE_PORT(1'b1)
  ) u_sp_1 (
      .clk(clk),
      .i_seed(seed + 1),
      .i_start(start),
      .o_done(done[0]),
      .o_errors(errors[0]),
      .o_reads(reads[0])
  );

  common_ram_check #(
      .WIDTH(8),
      .DEPTH(13),
      .ONE_PORT(1'b1)
  ) u_sp_13 (
      .clk(clk),
      .i_seed(seed + 2),
      .i_start(start),
      .o_done(done[1]),
      .o_errors(errors[1]),
      .o_reads(reads[1])
  );

  common_ram_check #(
      .WIDTH(72),
      .DEPTH(256),
      .ONE_PORT(1'b1)
  ) u_sp_256 (
      .clk(clk),
      .i_seed(seed + 3),
      .i_start(start),
      .o_done(done[2]),
      .o_errors(errors[2]),
      .o_reads(reads[2])
  );

  common_ram_check #(
      .WIDTH(32),
      .DEPTH(4096),
      .ONE_PORT(1'b1)
  ) u_sp_4096 (
      .clk(clk),
      .i_seed(seed + 4),
      .i_start(start),
      .o_done(done[3]),
      .o_errors(errors[3]),
      .o_reads(reads[3])
  );

  common_ram_check #(
      .WIDTH(1),
      .DEPTH(1),
      .ONE_PORT(1'b0)
  ) u_rw_1 (
      .clk(clk),
      .i_seed(seed + 5),
      .i_start(start),
      .o_done(done[4]),
      .o_errors(errors[4]),
      .o_reads(reads[4])
  );

  common_ram_check #(
      .WIDTH(8),
      .DEPTH(13),
      .ONE_PORT(1'b0)
  ) u_rw_13 (
      .clk(clk),
      .i_seed(seed + 6),
      .i_start(start),
      .o_done(done[5]),
      .o_errors(errors[5]),
      .o_reads(reads[5])
  );

  common_ram_check #(
      .WIDTH(72),
      .DEPTH(256),
      .ONE_PORT(1'b0)
  ) u_rw_256 (
      .clk(clk),
      .i_seed(seed + 7),
      .i_start(start),
      .o_done(done[6]),
      .o_errors(errors[6]),
      .o_reads(reads[6])
  );

  common_ram_check #(
      .WIDTH(20),
      .DEPTH(5000),
      .ONE_PORT(1'b0)
  ) u_rw_5000 (
      .clk(clk),
      .i_seed(seed + 8),
      .i_start(start),
      .o_done(done[7]),
      .o_errors(errors[7]),
      .o_reads(reads[7])
  );

  initial begin
    int passed;
    int failed;
    int total_reads;
    start = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    start = 1'b1;
    wait (&done);
    passed = 0;
    failed = 0;
    total_reads = 0;
    for (int i = 0; i < CONFIGS; i++) begin
      total_reads += reads[i];
      if (errors[i] == 0) begin
        passed++;
      end else begin
        failed++;
      end
    end
    $display("%0d read cycles checked through %0d RAMs", total_reads, CONFIGS);
    $display("common_ram: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "common_ram failed");
    end
    $finish;
  end

endmodule
