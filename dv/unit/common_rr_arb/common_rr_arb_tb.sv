module common_rr_arb_tb;

  localparam int CONFIGS = 6;

  logic clk;
  int unsigned seed;
  logic start;
  logic [CONFIGS-1:0] done;
  int errors[CONFIGS];
  int grants[CONFIGS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  common_rr_arb_check #(
      .N(1)
  ) u_arb_1 (
      .clk(clk),
      .i_seed(seed + 1),
      .i_start(start),
      .o_done(done[0]),
      .o_errors(errors[0]),
      .o_grants(grants[0])
  );

  common_rr_arb_check #(
      .N(2)
  ) u_arb_2 (
      .clk(clk),
      .i_seed(seed + 2),
      .i_start(start),
      .o_done(done[1]),
      .o_errors(errors[1]),
      .o_grants(grants[1])
  );

  common_rr_arb_check #(
      .N(3)
  ) u_arb_3 (
      .clk(clk),
      .i_seed(seed + 3),
      .i_start(start),
      .o_done(done[2]),
      .o_errors(errors[2]),
      .o_grants(grants[2])
  );

  common_rr_arb_check #(
      .N(5)
  ) u_arb_5 (
      .clk(clk),
      .i_seed(seed + 4),
      .i_start(start),
      .o_done(done[3]),
      .o_errors(errors[3]),
      .o_grants(grants[3])
  );

  common_rr_arb_check #(
      .N(8)
  ) u_arb_8 (
      .clk(clk),
      .i_seed(seed + 5),
      .i_start(start),
      .o_done(done[4]),
      .o_errors(errors[4]),
      .o_grants(grants[4])
  );

  common_rr_arb_check #(
      .N(16)
  ) u_arb_16 (
      .clk(clk),
      .i_seed(seed + 6),
      .i_start(start),
      .o_done(done[5]),
      .o_errors(errors[5]),
      .o_grants(grants[5])
  );

  initial begin
    int passed;
    int failed;
    int total_grants;
    start = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    start = 1'b1;
    wait (&done);
    passed = 0;
    failed = 0;
    total_grants = 0;
    for (int i = 0; i < CONFIGS; i++) begin
      total_grants += grants[i];
      if (errors[i] == 0) begin
        passed++;
      end else begin
        failed++;
      end
    end
    $display("%0d accepted grants checked through %0d arbiters", total_grants, CONFIGS);
    $display("common_rr_arb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "common_rr_arb failed");
    end
    $finish;
  end

endmodule
