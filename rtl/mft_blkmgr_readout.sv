module mft_blkmgr_readout
  import mft_pkg::*;
#(
    parameter int unsigned ERASE_W         = 20,
    parameter int unsigned READOUT_VALID_W = 17,
    parameter int unsigned READOUT_ERASE_W = 20
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sweep,

    // superblock table
    input  logic               i_table_update_rd,
    input  logic               i_table_update_wr,
    output logic               o_table_rd,
    input  logic [ERASE_W-1:0] i_table_erases,
    input  logic [        2:0] i_table_state,
    input  logic [        1:0] i_table_stream,

    // valid-count RAMs
    input  logic                       i_inc_update_rd,
    input  logic                       i_inc_update_wr,
    output logic                       o_inc_rd,
    input  logic [READOUT_VALID_W-1:0] i_inc_count,
    input  logic                       i_dec_update_rd,
    input  logic                       i_dec_update_wr,
    output logic                       o_dec_rd,
    input  logic [READOUT_VALID_W-1:0] i_dec_count,

    output logic [READOUT_VALID_W-1:0] o_sb_valid,
    output logic [READOUT_ERASE_W-1:0] o_sb_erases,
    output logic [                2:0] o_sb_state,
    output logic [                1:0] o_sb_stream
);

  typedef enum logic [1:0] {
    READOUT_TABLE,
    READOUT_INC,
    READOUT_DEC
  } readout_e;

  // one RAM a turn, and only while its read port is idle
  readout_e readout_turn_r;
  logic readout_table_r;
  logic readout_inc_r;
  logic readout_dec_r;
  logic [READOUT_VALID_W-1:0] readout_inc_count_r;
  logic [READOUT_VALID_W-1:0] readout_dec_count_r;
  logic [READOUT_VALID_W-1:0] readout_valid_r;
  logic [READOUT_ERASE_W-1:0] readout_erases_r;
  logic [2:0] readout_state_r;
  logic [1:0] readout_stream_r;

  assign o_table_rd = !i_sweep && readout_turn_r == READOUT_TABLE && !i_table_update_rd;
  assign o_inc_rd   = !i_sweep && readout_turn_r == READOUT_INC && !i_inc_update_rd;
  assign o_dec_rd   = !i_sweep && readout_turn_r == READOUT_DEC && !i_dec_update_rd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readout_turn_r  <= READOUT_TABLE;
      readout_table_r <= 1'b0;
      readout_inc_r   <= 1'b0;
      readout_dec_r   <= 1'b0;
    end else begin
      case (readout_turn_r)
        READOUT_TABLE: readout_turn_r <= READOUT_INC;
        READOUT_INC:   readout_turn_r <= READOUT_DEC;
        default:       readout_turn_r <= READOUT_TABLE;
      endcase
      readout_table_r <= o_table_rd;
      readout_inc_r   <= o_inc_rd;
      readout_dec_r   <= o_dec_rd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readout_inc_count_r <= '0;
      readout_dec_count_r <= '0;
      readout_valid_r     <= '0;
      readout_erases_r    <= '0;
      readout_state_r     <= '0;
      readout_stream_r    <= '0;
    end else begin
      if (readout_inc_r) begin
        readout_inc_count_r <= i_inc_count;
      end
      if (readout_dec_r) begin
        readout_dec_count_r <= i_dec_count;
      end
      if (readout_table_r) begin
        readout_erases_r <= i_table_erases;
        readout_state_r  <= i_table_state;
        readout_stream_r <= i_table_stream;
      end
      readout_valid_r <= readout_inc_count_r - readout_dec_count_r;
    end
  end

  assign o_sb_valid  = readout_valid_r;
  assign o_sb_erases = readout_erases_r;
  assign o_sb_state  = readout_state_r;
  assign o_sb_stream = readout_stream_r;

  // checks
  a_readout_not_consumed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_dec_update_wr && readout_dec_r) && !(i_inc_update_wr && readout_inc_r) &&
      !(i_table_update_wr && readout_table_r));
  a_readout_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_sb_valid, o_sb_erases, o_sb_state, o_sb_stream}
  ));

endmodule
