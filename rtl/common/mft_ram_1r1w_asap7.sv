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

  // A table of 32 bits or less is folded into 64-bit rows of two, four or eight entries, and a
  // write sets its own lane through the macro write mask. A narrow deep table then takes a
  // fraction of the register files that one entry a row would.
  localparam int LANE_W = (WIDTH <= 8) ? 8 : (WIDTH <= 16) ? 16 : (WIDTH <= 32) ? 32 : WIDTH;
  localparam int FOLD = (WIDTH <= 32 && DEPTH >= 128) ? 64 / LANE_W : 1;

  // The output holds through idle cycles as long as the macro keeps its read data while ren_in
  // is low.
  if (FOLD > 1) begin : g_folded
    localparam int LANE_SEL_W = $clog2(FOLD);
    localparam int ROWS = (DEPTH + FOLD - 1) / FOLD;
    localparam int ROW_ADDR_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int ROW_W = FOLD * LANE_W;

    typedef logic [LANE_SEL_W-1:0] lane_t;
    typedef logic [ROW_ADDR_W-1:0] row_addr_t;

    lane_t rd_lane;
    lane_t wr_lane;
    lane_t rd_lane_r;
    logic [ROW_W-1:0] row_rd_data;
    logic [ROW_W-1:0] row_wr_data;
    logic [ROW_W-1:0] row_wr_mask;
    logic [LANE_W-1:0] lane_rd_data[FOLD];

    assign rd_lane = lane_t'(i_rd_addr);
    assign wr_lane = lane_t'(i_wr_addr);
    assign row_wr_data = {FOLD{LANE_W'(i_wr_data)}};

    for (genvar lane = 0; lane < FOLD; lane++) begin : g_lanes
      assign row_wr_mask[lane*LANE_W+:LANE_W] = {LANE_W{wr_lane == lane_t'(lane)}};
      assign lane_rd_data[lane] = row_rd_data[lane*LANE_W+:LANE_W];
    end

    mft_ram_tiles_asap7 #(
        .WIDTH      (ROW_W),
        .DEPTH      (ROWS),
        .SINGLE_PORT(1'b0)
    ) u_tiles (
        .i_clk    (i_clk),
        .i_rd_en  (i_rd_en),
        .i_rd_addr(row_addr_t'(32'(i_rd_addr) >> LANE_SEL_W)),
        .o_rd_data(row_rd_data),
        .i_wr_en  (i_wr_en),
        .i_wr_addr(row_addr_t'(32'(i_wr_addr) >> LANE_SEL_W)),
        .i_wr_data(row_wr_data),
        .i_wr_mask(row_wr_mask)
    );

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_lane_r <= rd_lane;
      end
    end

    assign o_rd_data = WIDTH'(lane_rd_data[rd_lane_r]);
  end else begin : g_unfolded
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
        .i_wr_data(i_wr_data),
        .i_wr_mask('1)
    );
  end

endmodule
