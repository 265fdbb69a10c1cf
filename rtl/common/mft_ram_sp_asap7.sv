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

  function automatic int tiles(int tile_depth, int tile_width);
    return ((DEPTH + tile_depth - 1) / tile_depth) * ((WIDTH + tile_width - 1) / tile_width);
  endfunction

  // macro choice by total area, in thousandths of a square micron
  localparam int AREA_2048X39 = tiles(2048, 39) * 3353857;
  localparam int AREA_256X256 = tiles(256, 256) * 2751883;
  localparam int AREA_256X32 = tiles(256, 32) * 343985;
  localparam int AREA_64X21 = tiles(64, 21) * 56435;
  localparam bit PICK_64X21 = AREA_64X21 < AREA_256X32 && AREA_64X21 < AREA_256X256 &&
      AREA_64X21 < AREA_2048X39;
  localparam bit PICK_256X32 = !PICK_64X21 && AREA_256X32 < AREA_256X256 &&
      AREA_256X32 < AREA_2048X39;
  localparam bit PICK_256X256 = !PICK_64X21 && !PICK_256X32 && AREA_256X256 < AREA_2048X39;

  localparam int TILE_DEPTH = PICK_64X21 ? 64 : PICK_256X32 || PICK_256X256 ? 256 : 2048;
  localparam int TILE_WIDTH = PICK_64X21 ? 21 : PICK_256X32 ? 32 : PICK_256X256 ? 256 : 39;
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PADDED_W = COLUMNS * TILE_WIDTH;

  typedef logic [PADDED_W-1:0] padded_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [TILE_ADDR_W-1:0] tile_addr_t;

  tile_addr_t tile_addr;
  row_t row_sel;
  row_t rd_row_r;
  padded_t wr_data;
  padded_t rd_data[2**ROW_W];
  logic [WIDTH-1:0] macro_data;
  logic [WIDTH-1:0] held_r;
  logic fresh_r;

  // address split
  assign tile_addr = tile_addr_t'(i_addr);
  assign row_sel   = row_t'(32'(i_addr) >> TILE_ADDR_W);
  assign wr_data   = padded_t'(i_wdata);

  // tiles
  for (genvar row = 0; row < 2 ** ROW_W; row++) begin : g_rows
    if (row < ROWS) begin : g_used
      logic ce;

      assign ce = i_en && row_sel == row_t'(row);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_columns
        localparam int LOW = column * TILE_WIDTH;

        if (PICK_64X21) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wr_data[LOW+:TILE_WIDTH]),
              .rd_out (rd_data[row][LOW+:TILE_WIDTH])
          );
        end else if (PICK_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wr_data[LOW+:TILE_WIDTH]),
              .rd_out (rd_data[row][LOW+:TILE_WIDTH])
          );
        end else if (PICK_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wr_data[LOW+:TILE_WIDTH]),
              .rd_out (rd_data[row][LOW+:TILE_WIDTH])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wr_data[LOW+:TILE_WIDTH]),
              .rd_out (rd_data[row][LOW+:TILE_WIDTH])
          );
        end
      end
    end else begin : g_unused
      assign rd_data[row] = '0;
    end
  end

  // The macro output is not defined after a write or an idle cycle, so the last read is kept in
  // a register. The flag that selects it is not reset, because a read made during reset must
  // still return its data, as in the behavioural model.
  always_ff @(posedge i_clk) begin
    fresh_r <= i_en && !i_we;
    if (i_en && !i_we) begin
      rd_row_r <= row_sel;
    end
    if (fresh_r) begin
      held_r <= macro_data;
    end
  end

  assign macro_data = WIDTH'(rd_data[rd_row_r]);
  assign o_rdata = fresh_r ? macro_data : held_r;

endmodule
