module mft_ram_1r1w_asap7 #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 1024,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

  // The output holds through idle cycles as long as the macro keeps its read data while ren_in
  // is low.
  mft_ram_tiles_asap7 #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .SINGLE_PORT(1'b0)
  ) u_tiles (
      .i_clk    (i_clk),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(o_rd_data),
      .i_wr_en  (i_wr_en),
      .i_wr_addr(i_wr_addr),
      .i_wr_data(i_wr_data)
  );

endmodule
