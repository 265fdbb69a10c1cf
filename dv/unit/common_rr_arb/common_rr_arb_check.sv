// One arbiter against a pointer model of round-robin order. Requests are held until their
// grant is accepted, apart from random withdrawals, and i_advance accepts grants at random.
module common_rr_arb_check #(
    parameter int N = 4,
    parameter int CYCLES = 20000
) (
    input  logic        clk,
    input  int unsigned i_seed,
    input  logic        i_start,
    output logic        o_done,
    output int          o_errors,
    output int          o_grants
);

  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;

  logic rst_n;
  logic [N-1:0] req;
  logic advance;
  logic [N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;

  mft_rr_arb #(
      .N(N)
  ) u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_req    (req),
      .i_advance(advance),
      .o_gnt    (gnt),
      .o_gnt_idx(gnt_idx)
  );

  // xorshift32
  int unsigned rng_state;
  function automatic int unsigned rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  int next_first;
  int model_gnt;
  int accepted;
  int waited[N];
  int max_waited;
  int errors;
  int grants;
  int request_percent;
  int advance_percent;

  task automatic error(input string what);
    if (errors < 10) begin
      $display("%m: cycle %0t: %s", $time, what);
    end
    errors++;
  endtask

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    o_grants = 0;
    rst_n = 1'b0;
    req = '0;
    advance = 1'b0;
    next_first = 0;
    accepted = -1;
    max_waited = 0;
    errors = 0;
    grants = 0;
    request_percent = 30;
    advance_percent = 50;
    for (int i = 0; i < N; i++) begin
      waited[i] = 0;
    end
    wait (i_start);
    rng_state = i_seed | 1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 1000 == 0) begin
        request_percent = 5 + int'(rand32() % 96);
        advance_percent = 5 + int'(rand32() % 96);
      end

      rst_n = !(cycle < 2 || rand32() % 700 == 0);

      // the accepted request drops, new ones arrive, and a few are withdrawn before their grant
      if (accepted >= 0) begin
        req[accepted] = 1'b0;
        accepted = -1;
      end
      for (int i = 0; i < N; i++) begin
        if (!req[i]) begin
          req[i] = int'(rand32() % 100) < request_percent;
        end else if (rand32() % 64 == 0) begin
          req[i] = 1'b0;
        end
      end
      advance = int'(rand32() % 100) < advance_percent;
      #1;

      // first requester at or after the search start
      model_gnt = -1;
      for (int k = 0; k < N; k++) begin
        if (model_gnt < 0 && req[(next_first+k)%N]) begin
          model_gnt = (next_first + k) % N;
        end
      end

      if (model_gnt < 0) begin
        if (gnt != '0) begin
          error($sformatf("grant %b without request", gnt));
        end
      end else begin
        if (gnt != N'(1) << model_gnt) begin
          error($sformatf("grant %b expected requester %0d for requests %b", gnt, model_gnt, req));
        end
        if (int'(gnt_idx) != model_gnt) begin
          error($sformatf("grant index %0d expected %0d", gnt_idx, model_gnt));
        end
      end

      // the coming edge
      if (!rst_n) begin
        next_first = 0;
        for (int i = 0; i < N; i++) begin
          waited[i] = 0;
        end
      end else if (advance && model_gnt >= 0) begin
        grants++;
        next_first = (model_gnt + 1) % N;
        for (int i = 0; i < N; i++) begin
          if (i == model_gnt || !req[i]) begin
            waited[i] = 0;
          end else begin
            waited[i]++;
            if (waited[i] > max_waited) begin
              max_waited = waited[i];
            end
          end
        end
        accepted = model_gnt;
      end else begin
        for (int i = 0; i < N; i++) begin
          if (!req[i]) begin
            waited[i] = 0;
          end
        end
      end
    end

    if (max_waited > N - 1) begin
      error($sformatf("a held request waited %0d accepted grants", max_waited));
    end
    if (N > 1 && max_waited < N - 1) begin
      error($sformatf("longest wait %0d never reached %0d", max_waited, N - 1));
    end
    if (grants < CYCLES / 10) begin
      error($sformatf("only %0d grants", grants));
    end
    o_errors = errors;
    o_grants = grants;
    o_done   = 1'b1;
  end

endmodule
