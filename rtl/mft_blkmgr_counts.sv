module mft_blkmgr_counts
  import mft_pkg::*;
#(
    parameter int unsigned VALID_W         = 24,
    parameter int unsigned READOUT_VALID_W = 17
) (
    input logic i_clk,
    input logic i_rst_n,

    // clearing sweep
    input logic i_sweep_table,
    input sb_t  i_sweep_sb,

    // decoded results
    input logic i_count_valid,
    input logic i_count_old_mapped,
    input sb_t  i_count_old_sb,
    input logic i_count_new_mapped,
    input sb_t  i_count_new_sb,

    // readout reads
    input  sb_t                        i_sb_select,
    input  logic                       i_readout_inc_rd,
    input  logic                       i_readout_dec_rd,
    output logic                       o_inc_update_rd,
    output logic                       o_inc_update_wr,
    output logic                       o_dec_update_rd,
    output logic                       o_dec_update_wr,
    output logic [READOUT_VALID_W-1:0] o_inc_rd_data,
    output logic [READOUT_VALID_W-1:0] o_dec_rd_data,
    input  logic [READOUT_VALID_W-1:0] i_readout_valid,
    input  logic [        VALID_W-1:0] i_capacity
);

  typedef logic [VALID_W-1:0] count_t;

  // increment and decrement totals, so that one record a cycle needs one read-modify-write on
  // each RAM
  logic dec_en_r;
  logic inc_en_r;
  sb_t dec_sb_r;
  sb_t inc_sb_r;
  count_t dec_rd_data;
  count_t inc_rd_data;
  count_t dec_value;
  count_t inc_value;
  logic dec_wr_en_r;
  logic inc_wr_en_r;
  sb_t dec_wr_sb_r;
  sb_t inc_wr_sb_r;
  count_t dec_wr_data_r;
  count_t inc_wr_data_r;
  logic dec_wr_en;
  logic inc_wr_en;
  count_t dec_wr_data;
  count_t inc_wr_data;
  logic count_rd_dec;
  logic count_rd_inc;
  logic count_rd_en_dec;
  logic count_rd_en_inc;
  sb_t count_rd_addr_dec;
  sb_t count_rd_addr_inc;

  assign count_rd_dec = i_count_valid && i_count_old_mapped;
  assign count_rd_inc = i_count_valid && i_count_new_mapped;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_en_r <= 1'b0;
      inc_en_r <= 1'b0;
    end else begin
      dec_en_r <= count_rd_dec;
      inc_en_r <= count_rd_inc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_count_valid) begin
      dec_sb_r <= i_count_old_sb;
      inc_sb_r <= i_count_new_sb;
    end
  end

  // the write of the previous cycle is not yet in the read data
  assign dec_value   = (dec_wr_en_r && dec_wr_sb_r == dec_sb_r) ? dec_wr_data_r : dec_rd_data;
  assign inc_value   = (inc_wr_en_r && inc_wr_sb_r == inc_sb_r) ? inc_wr_data_r : inc_rd_data;
  assign dec_wr_en   = i_sweep_table || dec_en_r;
  assign inc_wr_en   = i_sweep_table || inc_en_r;
  assign dec_wr_data = i_sweep_table ? '0 : dec_value + 1'b1;
  assign inc_wr_data = i_sweep_table ? '0 : inc_value + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_wr_en_r <= 1'b0;
      inc_wr_en_r <= 1'b0;
    end else begin
      dec_wr_en_r <= dec_en_r;
      inc_wr_en_r <= inc_en_r;
    end
  end

  always_ff @(posedge i_clk) begin
    dec_wr_sb_r   <= dec_sb_r;
    inc_wr_sb_r   <= inc_sb_r;
    dec_wr_data_r <= dec_wr_data;
    inc_wr_data_r <= inc_wr_data;
  end

  assign count_rd_en_dec   = count_rd_dec || i_readout_dec_rd;
  assign count_rd_en_inc   = count_rd_inc || i_readout_inc_rd;
  assign count_rd_addr_dec = count_rd_dec ? i_count_old_sb : i_sb_select;
  assign count_rd_addr_inc = count_rd_inc ? i_count_new_sb : i_sb_select;

  mft_ram_1r1w #(
      .WIDTH(VALID_W),
      .DEPTH(NUM_SUPERBLOCKS)
  ) u_dec_counts (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (count_rd_en_dec),
      .i_rd_addr(count_rd_addr_dec),
      .o_rd_data(dec_rd_data),
      .i_wr_en  (dec_wr_en),
      .i_wr_addr(i_sweep_table ? i_sweep_sb : dec_sb_r),
      .i_wr_data(dec_wr_data)
  );

  mft_ram_1r1w #(
      .WIDTH(VALID_W),
      .DEPTH(NUM_SUPERBLOCKS)
  ) u_inc_counts (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (count_rd_en_inc),
      .i_rd_addr(count_rd_addr_inc),
      .o_rd_data(inc_rd_data),
      .i_wr_en  (inc_wr_en),
      .i_wr_addr(i_sweep_table ? i_sweep_sb : inc_sb_r),
      .i_wr_data(inc_wr_data)
  );

  // an update holds the read port in its read cycle and consumes the data in the next
  assign o_dec_update_rd = count_rd_dec;
  assign o_inc_update_rd = count_rd_inc;
  assign o_dec_update_wr = dec_en_r;
  assign o_inc_update_wr = inc_en_r;
  assign o_dec_rd_data   = READOUT_VALID_W'(dec_rd_data);
  assign o_inc_rd_data   = READOUT_VALID_W'(inc_rd_data);

  // checks
  a_readout_not_on_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(count_rd_dec && i_readout_dec_rd) && !(count_rd_inc && i_readout_inc_rd));

`ifndef SYNTHESIS
  // valid-count model for the range invariant
  int valid_model[NUM_SUPERBLOCKS];
  int valid_next_old;
  int valid_next_new;

  always_comb begin
    valid_next_old = valid_model[dec_sb_r] - 1;
    valid_next_new = valid_model[inc_sb_r] + 1;
    if (dec_en_r && inc_en_r && dec_sb_r == inc_sb_r) begin
      valid_next_old = valid_model[dec_sb_r];
      valid_next_new = valid_next_old;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_SUPERBLOCKS; i++) begin
        valid_model[i] <= 0;
      end
    end else begin
      if (dec_en_r) begin
        valid_model[dec_sb_r] <= valid_next_old;
      end
      if (inc_en_r) begin
        valid_model[inc_sb_r] <= valid_next_new;
      end
    end
  end

  a_valid_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_en_r |-> valid_next_old >= 0);
  a_valid_within_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inc_en_r |-> valid_next_new <= int'(i_capacity));

  // cycles since the last select change or count write, up to the readout's settling bound
  localparam int READOUT_SETTLE = 7;

  sb_t select_last_r;
  int  readout_quiet_r;

  always_ff @(posedge i_clk) begin
    select_last_r <= i_sb_select;
    if (!i_rst_n || i_sb_select != select_last_r || dec_wr_en || inc_wr_en) begin
      readout_quiet_r <= 0;
    end else if (readout_quiet_r < READOUT_SETTLE) begin
      readout_quiet_r <= readout_quiet_r + 1;
    end
  end

  logic readout_settled;

  assign readout_settled = readout_quiet_r >= READOUT_SETTLE - 1 && i_sb_select == select_last_r;

  a_readout_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      readout_settled |-> i_readout_valid == READOUT_VALID_W'(valid_model[i_sb_select]));
`else
  logic unused_checks;
  assign unused_checks = ^{i_readout_valid, i_capacity};
`endif

endmodule
