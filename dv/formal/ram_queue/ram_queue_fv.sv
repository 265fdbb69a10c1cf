// Formal harness of the one-port queue store: any pattern of in-order writes and reads that a
// FIFO can make, with each entry's data equal to its write number, read back in order.
module ram_queue_fv (
    input logic clk,
    input logic any_write,
    input logic any_read
);

  localparam int DEPTH = 16;
  localparam int WIDTH = 5;
  localparam int ADDR_W = $clog2(DEPTH);

  logic [1:0] age = 2'd0;
  logic rst_n;
  logic [WIDTH-1:0] wr_seq_r;
  logic [WIDTH-1:0] rd_seq_r;
  logic [ADDR_W:0] stored_r;
  logic write;
  logic read;
  logic read_r;
  logic [WIDTH-1:0] expected_r;
  logic [WIDTH-1:0] rd_data;

  // reset for the first two cycles
  always_ff @(posedge clk) begin
    if (age != 2'd3) begin
      age <= age + 2'd1;
    end
  end

  assign rst_n = age >= 2'd2;

  // a write needs room and a read an entry written in an earlier cycle
  assign write = rst_n && any_write && stored_r != (ADDR_W + 1)'(DEPTH);
  assign read  = rst_n && any_read && stored_r != '0;

  // the job sets the same WIDTH and DEPTH on the RTL that replaces the placeholder
  ram_queue_dut u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_rd_en  (read),
      .i_rd_addr(ADDR_W'(rd_seq_r)),
      .o_rd_data(rd_data),
      .i_wr_en  (write),
      .i_wr_addr(ADDR_W'(wr_seq_r)),
      .i_wr_data(wr_seq_r)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_seq_r <= '0;
      rd_seq_r <= '0;
      stored_r <= '0;
      read_r   <= 1'b0;
    end else begin
      wr_seq_r <= wr_seq_r + WIDTH'(write);
      rd_seq_r <= rd_seq_r + WIDTH'(read);
      stored_r <= stored_r + (ADDR_W + 1)'(write) - (ADDR_W + 1)'(read);
      read_r   <= read;
    end
    expected_r <= rd_seq_r;
  end

  always_comb begin
    if (rst_n && read_r) begin
      assert (rd_data == expected_r);
    end
  end

endmodule
