module mft_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    output logic                       o_ready,
    input  logic [          WIDTH-1:0] i_data,
    output logic                       o_valid,
    input  logic                       i_ready,
    output logic [          WIDTH-1:0] o_data,
    output logic [$clog2(DEPTH+1)-1:0] o_count,
    output logic                       o_empty,
    output logic                       o_full
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [WIDTH-1:0] entry_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic ready_r;
  logic valid_r;
  logic full_r;
  logic empty_r;
  logic push;
  logic pop;

  assign push = i_valid && ready_r;
  assign pop  = valid_r && i_ready;

  // fill level
  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      ready_r  <= 1'b0;
      valid_r  <= 1'b0;
      full_r   <= 1'b0;
      empty_r  <= 1'b1;
    end else begin
      if (push) begin
        wr_ptr_r <= (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
      end
      count_r <= count_nxt;
      ready_r <= count_nxt != FULL_COUNT;
      valid_r <= count_nxt != '0;
      full_r  <= count_nxt == FULL_COUNT;
      empty_r <= count_nxt == '0;
    end
  end

  // storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      entry_r[wr_ptr_r] <= i_data;
    end
  end

  assign o_ready = ready_r;
  assign o_valid = valid_r;
  assign o_data  = entry_r[rd_ptr_r];
  assign o_count = count_r;
  assign o_empty = empty_r;
  assign o_full  = full_r;

  // checks
  initial begin
    assert (DEPTH >= 1 && WIDTH >= 1)
    else $error("mft_fifo: WIDTH and DEPTH must be at least 1");
    assert (WIDTH * DEPTH <= 4096)
    else $error("mft_fifo: storage above 4096 bits belongs in mft_fifo_ram");
  end

  // Checks are joined into few properties, because the simulator pays for every assertion of
  // every FIFO on every cycle.
  a_levels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(push && count_r == FULL_COUNT) && !(pop && count_r == '0)
      && (empty_r == (count_r == '0)) && (full_r == (count_r == FULL_COUNT))
      && !(o_valid && o_empty) && !(o_ready && o_full));
  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

  // bounds that the register width already enforces are left out
  if (DEPTH + 1 != 2 ** COUNT_W) begin : g_count_check
    a_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL_COUNT);
  end
  if (DEPTH != 2 ** PTR_W && DEPTH > 1) begin : g_pointer_check
    a_pointers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_ptr_r <= LAST_PTR && rd_ptr_r <= LAST_PTR);
  end

endmodule
