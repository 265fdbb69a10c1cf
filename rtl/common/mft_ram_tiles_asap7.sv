module mft_ram_tiles_asap7 #(
    parameter  int WIDTH       = 32,
    parameter  int DEPTH       = 1024,
    parameter  bit SINGLE_PORT = 1'b0,
    localparam int ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic [ WIDTH-1:0] i_wr_mask
);

  function automatic longint tiles_area(int tile_depth, int tile_width, int tile_area);
    int rows;
    int columns;
    rows = (DEPTH + tile_depth - 1) / tile_depth;
    columns = (WIDTH + tile_width - 1) / tile_width;
    return longint'(rows) * longint'(columns) * longint'(tile_area);
  endfunction

  // Shapes are chosen by total area in thousandths of a square micron, each macro counted with
  // the 2 um placement halo around it, so that a deep table takes few large macros rather than
  // many small ones.
  localparam longint AREA_128X64 = tiles_area(128, 64, 464736);
  localparam longint AREA_64X64 = tiles_area(64, 64, 395520);
  localparam longint AREA_32X46 = tiles_area(32, 46, 209664);
  localparam bit PICK_32X46 = !SINGLE_PORT && AREA_32X46 < AREA_64X64 && AREA_32X46 < AREA_128X64;
  localparam bit PICK_64X64 = !SINGLE_PORT && !PICK_32X46 && AREA_64X64 < AREA_128X64;
  localparam bit PICK_128X64 = !SINGLE_PORT && !PICK_32X46 && !PICK_64X64;

  // one-port RAM choice by total area
  localparam longint AREA_2048X39 = tiles_area(2048, 39, 4150698);
  localparam longint AREA_256X256 = tiles_area(256, 256, 3278000);
  localparam longint AREA_256X32 = tiles_area(256, 32, 568560);
  localparam longint AREA_64X21 = tiles_area(64, 21, 144552);
  localparam bit PICK_64X21 = SINGLE_PORT && AREA_64X21 < AREA_256X32 &&
      AREA_64X21 < AREA_256X256 && AREA_64X21 < AREA_2048X39;
  localparam bit PICK_256X32 = SINGLE_PORT && !PICK_64X21 && AREA_256X32 < AREA_256X256 &&
      AREA_256X32 < AREA_2048X39;
  localparam bit PICK_256X256 = SINGLE_PORT && !PICK_64X21 && !PICK_256X32 &&
      AREA_256X256 < AREA_2048X39;

  localparam int TILE_DEPTH = PICK_32X46 ? 32 : PICK_64X64 || PICK_64X21 ? 64 :
      PICK_128X64 ? 128 : PICK_256X32 || PICK_256X256 ? 256 : 2048;
  localparam int TILE_WIDTH = PICK_32X46 ? 46 : PICK_64X64 || PICK_128X64 ? 64 :
      PICK_64X21 ? 21 : PICK_256X32 ? 32 : PICK_256X256 ? 256 : 39;
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PADDED_W = COLUMNS * TILE_WIDTH;

  typedef logic [PADDED_W-1:0] padded_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [TILE_ADDR_W-1:0] tile_addr_t;

  tile_addr_t rd_tile_addr;
  tile_addr_t wr_tile_addr;
  row_t rd_row;
  row_t wr_row;
  row_t rd_row_r;
  padded_t wr_data;
  padded_t wr_mask;
  padded_t rd_data[2**ROW_W];

  // address split
  assign rd_tile_addr = tile_addr_t'(i_rd_addr);
  assign wr_tile_addr = tile_addr_t'(i_wr_addr);
  assign rd_row = row_t'(32'(i_rd_addr) >> TILE_ADDR_W);
  assign wr_row = row_t'(32'(i_wr_addr) >> TILE_ADDR_W);
  assign wr_data = padded_t'(i_wr_data);
  assign wr_mask = padded_t'(i_wr_mask);

  // tiles
  for (genvar row = 0; row < 2 ** ROW_W; row++) begin : g_rows
    if (row < ROWS) begin : g_used
      logic rd_en;
      logic wr_en;

      assign rd_en = i_rd_en && rd_row == row_t'(row);
      assign wr_en = i_wr_en && wr_row == row_t'(row);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_columns
        localparam int LOW = column * TILE_WIDTH;

        logic [TILE_WIDTH-1:0] tile_rd_data;
        logic [TILE_WIDTH-1:0] tile_wr_data;
        logic [TILE_WIDTH-1:0] tile_wr_mask;

        assign rd_data[row][LOW+:TILE_WIDTH] = tile_rd_data;
        assign tile_wr_data = wr_data[LOW+:TILE_WIDTH];
        assign tile_wr_mask = wr_mask[LOW+:TILE_WIDTH];

        if (PICK_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (rd_en),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rd_data),
              .wen_in   (wr_en),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wr_data),
              .wmask_in (tile_wr_mask)
          );
        end else if (PICK_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (rd_en),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rd_data),
              .wen_in   (wr_en),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wr_data),
              .wmask_in (tile_wr_mask)
          );
        end else if (!SINGLE_PORT) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (rd_en),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rd_data),
              .wen_in   (wr_en),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wr_data),
              .wmask_in (tile_wr_mask)
          );
        end else begin : g_one_port
          tile_addr_t tile_addr;
          logic unused_mask;

          assign unused_mask = ^tile_wr_mask;

          // a one-port macro gets the write address on a write and the read address otherwise
          assign tile_addr   = wr_en ? wr_tile_addr : rd_tile_addr;

          if (PICK_64X21) begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (i_clk),
                .ce_in  (rd_en || wr_en),
                .we_in  (wr_en),
                .addr_in(tile_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end else if (PICK_256X32) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (rd_en || wr_en),
                .we_in  (wr_en),
                .addr_in(tile_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end else if (PICK_256X256) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (rd_en || wr_en),
                .we_in  (wr_en),
                .addr_in(tile_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (rd_en || wr_en),
                .we_in  (wr_en),
                .addr_in(tile_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end
        end
      end
    end else begin : g_unused
      assign rd_data[row] = '0;
    end
  end

  // Only the addressed row is read, so the row select holds through writes and idle cycles.
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_row_r <= rd_row;
    end
  end

  assign o_rd_data = WIDTH'(rd_data[rd_row_r]);

endmodule
