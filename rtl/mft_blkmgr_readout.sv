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

    // selection, and the cycles taken from the other owners of the ports
    input  sb_t  i_sb_select,
    output logic o_claim,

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

  localparam int unsigned PERIOD = 4;
  localparam int unsigned PHASE_W = $clog2(PERIOD);

  // Each period reads the table and both count RAMs once at the selected superblock, in a cycle
  // where the port is idle. A read still missing in the last cycle of the period takes that cycle
  // from the table operations and the result stream, so heavy traffic cannot hold the registers
  // on an old selection.
  logic [PHASE_W-1:0] phase_r;
  sb_t read_sb_r;
  logic table_read_r;
  logic counts_read_r;
  logic period_end;
  logic table_due;
  logic counts_due;
  logic readout_table_r;
  logic readout_inc_r;
  logic readout_dec_r;
  logic [READOUT_VALID_W-1:0] readout_inc_count_r;
  logic [READOUT_VALID_W-1:0] readout_dec_count_r;
  logic [READOUT_VALID_W-1:0] readout_valid_r;
  logic [READOUT_ERASE_W-1:0] readout_erases_r;
  logic [2:0] readout_state_r;
  logic [1:0] readout_stream_r;

  assign period_end = phase_r == PHASE_W'(PERIOD - 1);
  assign table_due = !(table_read_r && i_sb_select == read_sb_r);
  assign counts_due = !(counts_read_r && i_sb_select == read_sb_r);

  assign o_claim = !i_sweep && period_end && (table_due || counts_due);
  assign o_table_rd = !i_sweep && table_due && (o_claim || !i_table_update_rd);
  assign o_inc_rd = !i_sweep && counts_due && (o_claim || (!i_inc_update_rd && !i_dec_update_rd));
  assign o_dec_rd = o_inc_rd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r         <= '0;
      read_sb_r       <= '0;
      table_read_r    <= 1'b0;
      counts_read_r   <= 1'b0;
      readout_table_r <= 1'b0;
      readout_inc_r   <= 1'b0;
      readout_dec_r   <= 1'b0;
    end else begin
      phase_r <= period_end ? '0 : phase_r + 1'b1;
      read_sb_r <= i_sb_select;
      table_read_r <= !period_end && (o_table_rd || !table_due);
      counts_read_r <= !period_end && (o_inc_rd || !counts_due);
      readout_table_r <= o_table_rd;
      readout_inc_r <= o_inc_rd;
      readout_dec_r <= o_dec_rd;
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
  a_claim_honoured :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_claim |-> !i_table_update_rd && !i_inc_update_rd && !i_dec_update_rd);
  a_readout_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_sb_valid, o_sb_erases, o_sb_state, o_sb_stream}
  ));

`ifndef SYNTHESIS
  // A selection held for PERIOD + 1 cycles is shown. With the register write before it and the
  // read data stage after it, a read 7 cycles after the SB_SELECT write sees the new superblock.
  localparam int unsigned SHOW_CYCLES = PERIOD + 1;

  sb_t select_last_r;
  logic sweep_last_r;
  int unsigned select_age_r;
  sb_t table_sb_r;
  sb_t counts_sb_r;
  sb_t valid_sb_r;

  always_ff @(posedge i_clk) begin
    select_last_r <= i_sb_select;
    sweep_last_r  <= i_sweep;
    // reads resume only in the cycle after a sweep, one later than after a new selection
    if (!i_rst_n || i_sweep || sweep_last_r || i_sb_select != select_last_r) begin
      select_age_r <= 0;
    end else if (select_age_r < SHOW_CYCLES) begin
      select_age_r <= select_age_r + 1;
    end
    if (readout_table_r) begin
      table_sb_r <= read_sb_r;
    end
    if (readout_inc_r) begin
      counts_sb_r <= read_sb_r;
    end
    valid_sb_r <= counts_sb_r;
  end

  a_selection_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      select_age_r >= SHOW_CYCLES && i_sb_select == select_last_r |->
      table_sb_r == i_sb_select && valid_sb_r == i_sb_select);
`endif

endmodule
