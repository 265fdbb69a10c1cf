module mft_blkmgr_select_store #(
    parameter  int unsigned WIDTH    = 32,
    parameter  int unsigned DEPTH    = 1024,
    parameter  int unsigned RAM_BITS = 4096,
    localparam int unsigned ADDR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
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

  // Both forms read one cycle after the address and return the old data on a read of the
  // address written in the same cycle.
  if (WIDTH * DEPTH > RAM_BITS) begin : g_ram
    mft_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (i_rd_en),
        .i_rd_addr(i_rd_addr),
        .o_rd_data(o_rd_data),
        .i_wr_en  (i_wr_en),
        .i_wr_addr(i_wr_addr),
        .i_wr_data(i_wr_data)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] entry_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= entry_r[i_rd_addr];
      end
      if (i_wr_en) begin
        entry_r[i_wr_addr] <= i_wr_data;
      end
    end

    assign o_rd_data = rd_data_r;
  end

  // checks
  a_read_address_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> 32'(i_rd_addr) < DEPTH);
  a_write_address_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> 32'(i_wr_addr) < DEPTH);

endmodule
