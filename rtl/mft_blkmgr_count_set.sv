module mft_blkmgr_count_set
  import mft_pkg::*;
#(
    parameter int unsigned VALID_W = 24
) (
    input logic i_clk,
    input logic i_rst_n,

    // clearing
    input logic i_clear,
    input sb_t  i_clear_sb,

    // decoded record, read in this cycle and written in the next
    input logic i_count_valid,
    input logic i_old_mapped,
    input sb_t  i_old_sb,
    input logic i_new_mapped,
    input sb_t  i_new_sb,
    input logic i_write_old,
    input logic i_write_new,

    // reads of other owners while the update leaves the ports idle
    input  logic               i_reader_inc_rd,
    input  logic               i_reader_dec_rd,
    input  sb_t                i_reader_sb,
    output logic [VALID_W-1:0] o_reader_inc,
    output logic [VALID_W-1:0] o_reader_dec,
    output logic               o_inc_update_rd,
    output logic               o_dec_update_rd,
    output logic               o_inc_update_wr,
    output logic               o_dec_update_wr,
    output logic               o_idle,

    // count writes for the leaf queue
    output logic o_old_written,
    output sb_t  o_old_written_sb,
    output logic o_new_written,
    output sb_t  o_new_written_sb
);

  typedef logic [VALID_W-1:0] count_t;

  // update stage
  logic dec_rd;
  logic inc_rd;
  logic dec_en_r;
  logic inc_en_r;
  sb_t dec_sb_r;
  sb_t inc_sb_r;
  count_t dec_rd_data;
  count_t inc_rd_data;
  count_t dec_value;
  count_t inc_value;
  logic dec_wr_en;
  logic inc_wr_en;
  count_t dec_wr_data;
  count_t inc_wr_data;
  logic dec_wr_en_r;
  logic inc_wr_en_r;
  sb_t dec_wr_sb_r;
  sb_t inc_wr_sb_r;
  count_t dec_wr_data_r;
  count_t inc_wr_data_r;

  assign dec_rd = i_count_valid && i_old_mapped;
  assign inc_rd = i_count_valid && i_new_mapped;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_en_r <= 1'b0;
      inc_en_r <= 1'b0;
      dec_wr_en_r <= 1'b0;
      inc_wr_en_r <= 1'b0;
    end else begin
      dec_en_r <= dec_rd && i_write_old;
      inc_en_r <= inc_rd && i_write_new;
      dec_wr_en_r <= dec_wr_en;
      inc_wr_en_r <= inc_wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_count_valid) begin
      dec_sb_r <= i_old_sb;
      inc_sb_r <= i_new_sb;
    end
  end

  // the write of the previous cycle is not yet in the read data
  assign dec_value   = (dec_wr_en_r && dec_wr_sb_r == dec_sb_r) ? dec_wr_data_r : dec_rd_data;
  assign inc_value   = (inc_wr_en_r && inc_wr_sb_r == inc_sb_r) ? inc_wr_data_r : inc_rd_data;
  assign dec_wr_en   = i_clear || dec_en_r;
  assign inc_wr_en   = i_clear || inc_en_r;
  assign dec_wr_data = i_clear ? '0 : dec_value + 1'b1;
  assign inc_wr_data = i_clear ? '0 : inc_value + 1'b1;

  always_ff @(posedge i_clk) begin
    dec_wr_sb_r   <= i_clear ? i_clear_sb : dec_sb_r;
    inc_wr_sb_r   <= i_clear ? i_clear_sb : inc_sb_r;
    dec_wr_data_r <= dec_wr_data;
    inc_wr_data_r <= inc_wr_data;
  end

  // count rams
  logic dec_rd_en;
  logic inc_rd_en;
  sb_t  dec_rd_addr;
  sb_t  inc_rd_addr;

  assign dec_rd_en   = dec_rd || i_reader_dec_rd;
  assign inc_rd_en   = inc_rd || i_reader_inc_rd;
  assign dec_rd_addr = dec_rd ? i_old_sb : i_reader_sb;
  assign inc_rd_addr = inc_rd ? i_new_sb : i_reader_sb;

  mft_ram_1r1w #(
      .WIDTH(VALID_W),
      .DEPTH(NUM_SUPERBLOCKS)
  ) u_dec_counts (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (dec_rd_en),
      .i_rd_addr(dec_rd_addr),
      .o_rd_data(dec_rd_data),
      .i_wr_en  (dec_wr_en),
      .i_wr_addr(i_clear ? i_clear_sb : dec_sb_r),
      .i_wr_data(dec_wr_data)
  );

  mft_ram_1r1w #(
      .WIDTH(VALID_W),
      .DEPTH(NUM_SUPERBLOCKS)
  ) u_inc_counts (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (inc_rd_en),
      .i_rd_addr(inc_rd_addr),
      .o_rd_data(inc_rd_data),
      .i_wr_en  (inc_wr_en),
      .i_wr_addr(i_clear ? i_clear_sb : inc_sb_r),
      .i_wr_data(inc_wr_data)
  );

  // reader data, with the write that landed in the read cycle forwarded
  sb_t reader_sb_r;

  always_ff @(posedge i_clk) begin
    if (i_reader_inc_rd || i_reader_dec_rd) begin
      reader_sb_r <= i_reader_sb;
    end
  end

  assign o_reader_inc = (inc_wr_en_r && inc_wr_sb_r == reader_sb_r) ? inc_wr_data_r : inc_rd_data;
  assign o_reader_dec = (dec_wr_en_r && dec_wr_sb_r == reader_sb_r) ? dec_wr_data_r : dec_rd_data;

  assign o_dec_update_rd = dec_rd;
  assign o_inc_update_rd = inc_rd;
  assign o_dec_update_wr = dec_en_r;
  assign o_inc_update_wr = inc_en_r;
  assign o_idle = !dec_en_r && !inc_en_r;

  assign o_old_written = dec_en_r;
  assign o_old_written_sb = dec_sb_r;
  assign o_new_written = inc_en_r;
  assign o_new_written_sb = inc_sb_r;

  // checks
  a_reader_not_on_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(dec_rd && i_reader_dec_rd) && !(inc_rd && i_reader_inc_rd));
  a_clear_not_on_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !dec_en_r && !inc_en_r);

endmodule
