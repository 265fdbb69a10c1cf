module mft_ram_queue_sp #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 1024,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

  localparam int PAIRS = DEPTH / 2;
  localparam int PAIR_W = 2 * WIDTH;
  localparam int PAIR_ADDR_W = ADDR_W - 1;
  localparam int TAIL = 8;
  localparam int TAIL_IDX_W = $clog2(TAIL);
  localparam int TAIL_COUNT_W = $clog2(TAIL + 1);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [TAIL_IDX_W-1:0] tail_idx_t;
  typedef logic [TAIL_COUNT_W-1:0] tail_count_t;

  logic [WIDTH-1:0] tail_r[TAIL];
  addr_t stored_r;
  tail_count_t tail_count_r;
  tail_count_t tail_count_nxt;
  logic even_from_ram_r;
  logic from_ram_r;
  logic odd_half_r;
  logic [WIDTH-1:0] tail_data_r;
  addr_t read_offset;
  logic read_in_tail;
  logic read_held;
  logic pair_read;
  logic pair_write;
  tail_idx_t low_idx;
  tail_idx_t high_idx;
  logic [PAIR_ADDR_W-1:0] pair_addr;
  logic [PAIR_W-1:0] pair_wdata;
  logic [PAIR_W-1:0] pair_rdata;

  // Entries are written and read in address order, so they are stored two to a RAM word. The
  // newest entries wait in a small register tail until their pair is complete and the port is
  // free. A read always wins the port because its data is due in the next cycle, and the tail
  // serves any entry that has not reached the RAM yet.
  assign read_offset = i_rd_addr - stored_r;
  assign read_in_tail = 32'(read_offset) < 32'(tail_count_r);
  assign read_held = i_rd_addr[0] && even_from_ram_r;
  assign pair_read = i_rd_en && !read_in_tail && !read_held;
  assign pair_write = !pair_read && tail_count_r >= tail_count_t'(2);

  assign low_idx = tail_idx_t'(stored_r);
  assign high_idx = low_idx | tail_idx_t'(1);
  assign pair_addr = pair_write ? stored_r[ADDR_W-1:1] : i_rd_addr[ADDR_W-1:1];
  assign pair_wdata = {tail_r[high_idx], tail_r[low_idx]};

  mft_ram_sp #(
      .WIDTH(PAIR_W),
      .DEPTH(PAIRS)
  ) u_pairs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (pair_read || pair_write),
      .i_we   (pair_write),
      .i_addr (pair_addr),
      .i_wdata(pair_wdata),
      .o_rdata(pair_rdata)
  );

  // tail
  always_comb begin
    tail_count_nxt = tail_count_r;
    if (pair_write) begin
      tail_count_nxt = tail_count_nxt - tail_count_t'(2);
    end
    if (i_wr_en) begin
      tail_count_nxt = tail_count_nxt + tail_count_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stored_r        <= '0;
      tail_count_r    <= '0;
      even_from_ram_r <= 1'b0;
    end else begin
      if (pair_write) begin
        stored_r <= stored_r + addr_t'(2);
      end
      tail_count_r <= tail_count_nxt;
      if (i_rd_en) begin
        even_from_ram_r <= !i_rd_addr[0] && !read_in_tail;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      tail_r[tail_idx_t'(i_wr_addr)] <= i_wr_data;
    end
  end

  // read data
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      from_ram_r  <= !read_in_tail;
      odd_half_r  <= i_rd_addr[0];
      tail_data_r <= tail_r[tail_idx_t'(i_rd_addr)];
    end
  end

  assign o_rd_data = !from_ram_r ? tail_data_r :
      odd_half_r ? pair_rdata[PAIR_W-1:WIDTH] : pair_rdata[WIDTH-1:0];

  // checks
  initial begin
    assert (DEPTH >= 2 * TAIL && DEPTH == 2 ** ADDR_W)
    else $error("mft_ram_queue_sp: DEPTH must be a power of two of at least %0d", 2 * TAIL);
  end

  a_queue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_wr_en || i_wr_addr == stored_r + addr_t'(tail_count_r))
      && tail_count_nxt <= tail_count_t'(TAIL));

endmodule
