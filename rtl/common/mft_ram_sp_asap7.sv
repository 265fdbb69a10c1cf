module mft_ram_sp_asap7 #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 1024,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic read;
  logic write;
  logic [WIDTH-1:0] macro_data;
  logic [WIDTH-1:0] held_r;
  logic fresh_r;

  assign read  = i_en && !i_we;
  assign write = i_en && i_we;

  mft_ram_tiles_asap7 #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .SINGLE_PORT(1'b1)
  ) u_tiles (
      .i_clk    (i_clk),
      .i_rd_en  (read),
      .i_rd_addr(i_addr),
      .o_rd_data(macro_data),
      .i_wr_en  (write),
      .i_wr_addr(i_addr),
      .i_wr_data(i_wdata),
      .i_wr_mask('1)
  );

  // The macro output is not defined after a write or an idle cycle, so the last read is kept in
  // a register. The flag that selects it is not reset, because a read made during reset must
  // still return its data, as in the behavioural model.
  always_ff @(posedge i_clk) begin
    fresh_r <= read;
    if (fresh_r) begin
      held_r <= macro_data;
    end
  end

  assign o_rdata = fresh_r ? macro_data : held_r;

endmodule
