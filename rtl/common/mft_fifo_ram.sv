module mft_fifo_ram #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 1024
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
  localparam int STAGE_W = 2;

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] ram_count_r;
  logic [COUNT_W-1:0] ram_count_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic read_pending_r;
  logic [STAGE_W-1:0] stage_count_r;
  logic [STAGE_W-1:0] stage_count_nxt;
  logic [STAGE_W-1:0] stage_claimed;
  logic [WIDTH-1:0] head_r;
  logic [WIDTH-1:0] spare_r;
  logic [WIDTH-1:0] ram_rd_data;
  logic ready_r;
  logic valid_r;
  logic full_r;
  logic empty_r;
  logic push;
  logic pop;
  logic read;

  assign push = i_valid && ready_r;
  assign pop = valid_r && i_ready;

  // prefetch into the output stage
  assign stage_claimed = stage_count_r + STAGE_W'(read_pending_r);
  assign read = (ram_count_r != '0) && ((stage_claimed < 2'd2) || (stage_claimed == 2'd2 && pop));

  // A deep FIFO of power-of-two depth is kept in a one-port RAM, two entries to a word, with the
  // same timing. Shallower ones stay in the 1R1W RAM, where the register tail would cost more than
  // the macros it saves.
  if (WIDTH * DEPTH > 4096 && DEPTH >= 512 && DEPTH == 2 ** PTR_W) begin : g_one_port
    mft_ram_queue_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (read),
        .i_rd_addr(rd_ptr_r),
        .o_rd_data(ram_rd_data),
        .i_wr_en  (push),
        .i_wr_addr(wr_ptr_r),
        .i_wr_data(i_data)
    );
  end else begin : g_two_port
    mft_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (read),
        .i_rd_addr(rd_ptr_r),
        .o_rd_data(ram_rd_data),
        .i_wr_en  (push),
        .i_wr_addr(wr_ptr_r),
        .i_wr_data(i_data)
    );
  end

  // levels
  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end

    ram_count_nxt = ram_count_r;
    if (push && !read) begin
      ram_count_nxt = ram_count_r + 1'b1;
    end else if (read && !push) begin
      ram_count_nxt = ram_count_r - 1'b1;
    end

    stage_count_nxt = stage_count_r;
    if (read_pending_r && !pop) begin
      stage_count_nxt = stage_count_r + 1'b1;
    end else if (pop && !read_pending_r) begin
      stage_count_nxt = stage_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r       <= '0;
      rd_ptr_r       <= '0;
      ram_count_r    <= '0;
      count_r        <= '0;
      read_pending_r <= 1'b0;
      stage_count_r  <= '0;
      ready_r        <= 1'b0;
      valid_r        <= 1'b0;
      full_r         <= 1'b0;
      empty_r        <= 1'b1;
    end else begin
      if (push) begin
        wr_ptr_r <= (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
      end
      if (read) begin
        rd_ptr_r <= (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
      end
      ram_count_r    <= ram_count_nxt;
      count_r        <= count_nxt;
      read_pending_r <= read;
      stage_count_r  <= stage_count_nxt;
      ready_r        <= count_nxt != FULL_COUNT;
      valid_r        <= stage_count_nxt != '0;
      full_r         <= count_nxt == FULL_COUNT;
      empty_r        <= count_nxt == '0;
    end
  end

  // output stage
  always_ff @(posedge i_clk) begin
    if (read_pending_r && (stage_count_r == 2'd0 || (stage_count_r == 2'd1 && pop))) begin
      head_r <= ram_rd_data;
    end else if (pop && stage_count_r == 2'd2) begin
      head_r <= spare_r;
    end
    if (read_pending_r && ((stage_count_r == 2'd1 && !pop) || (stage_count_r == 2'd2 && pop))) begin
      spare_r <= ram_rd_data;
    end
  end

  assign o_ready = ready_r;
  assign o_valid = valid_r;
  assign o_data  = head_r;
  assign o_count = count_r;
  assign o_empty = empty_r;
  assign o_full  = full_r;

  // checks
  initial begin
    assert (DEPTH >= 1 && WIDTH >= 1)
    else $error("mft_fifo_ram: WIDTH and DEPTH must be at least 1");
  end

  // Checks are joined into few properties, because the simulator pays for every assertion of
  // every FIFO on every cycle.
  a_levels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(push && count_r == FULL_COUNT) && !(pop && stage_count_r == '0) && stage_claimed <= 2'd2
      && count_r == ram_count_r + COUNT_W'(stage_claimed)
      && (empty_r == (count_r == '0)) && (full_r == (count_r == FULL_COUNT))
      && o_valid == (stage_count_r != '0) && !(o_ready && o_full));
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

endmodule
