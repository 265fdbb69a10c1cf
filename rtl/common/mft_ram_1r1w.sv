module mft_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 1024,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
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

  // Synthesis for ASAP7 maps a RAM over 4,096 bits to the platform macros. Simulation keeps the
  // array at the top of the wrapper, where testbenches look into it.
`ifdef MFT_ASAP7_MACROS
  if (WIDTH * DEPTH > 4096) begin : g_macros
    mft_ram_1r1w_asap7 #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macros (
        .i_clk    (i_clk),
        .i_rd_en  (i_rd_en),
        .i_rd_addr(i_rd_addr),
        .o_rd_data(o_rd_data),
        .i_wr_en  (i_wr_en),
        .i_wr_addr(i_wr_addr),
        .i_wr_data(i_wr_data)
    );
  end else begin : g_registers
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

    assign o_rd_data = rd_data_r;
  end
`else
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  // A read of the address written in the same cycle returns the old data, as the macro does,
  // so callers forward around it.
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_data_r <= mem_r[i_rd_addr];
    end
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= i_wr_data;
    end
  end

  assign o_rd_data = rd_data_r;
`endif

  // checks
  if (DEPTH != 2 ** ADDR_W) begin : g_address_check
    a_read_address_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> 32'(i_rd_addr) < DEPTH);
    a_write_address_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> 32'(i_wr_addr) < DEPTH);
  end

  a_known_control :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_rd_en, i_wr_en}
  ) && (!i_rd_en || !$isunknown(
      i_rd_addr
  )) && (!i_wr_en || !$isunknown(
      i_wr_addr
  )));

endmodule
