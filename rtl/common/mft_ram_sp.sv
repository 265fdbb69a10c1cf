module mft_ram_sp #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 1024,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // Synthesis for ASAP7 maps a RAM over 4,096 bits to the platform macros. Simulation keeps the
  // array at the top of the wrapper, where testbenches look into it.
`ifdef MFT_ASAP7_MACROS
  if (WIDTH * DEPTH > 4096) begin : g_macros
    mft_ram_sp_asap7 #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macros (
        .i_clk  (i_clk),
        .i_en   (i_en),
        .i_we   (i_we),
        .i_addr (i_addr),
        .i_wdata(i_wdata),
        .o_rdata(o_rdata)
    );
  end else begin : g_registers
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end
`else
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        rdata_r <= mem_r[i_addr];
      end
    end
  end

  assign o_rdata = rdata_r;
`endif

  // checks
  if (DEPTH != 2 ** ADDR_W) begin : g_address_check
    a_address_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> 32'(i_addr) < DEPTH);
  end

  a_known_control :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_en
  ) && (!i_en || !$isunknown(
      {i_we, i_addr}
  )));

endmodule
