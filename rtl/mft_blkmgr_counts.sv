module mft_blkmgr_counts
  import mft_pkg::*;
#(
    parameter int unsigned VALID_W         = 24,
    parameter int unsigned READOUT_VALID_W = 17
) (
    input logic i_clk,
    input logic i_rst_n,

    // clearing sweep after reset
    input logic i_sweep_table,
    input sb_t  i_sweep_sb,

    // decoded results
    input logic i_count_valid,
    input logic i_count_old_mapped,
    input sb_t  i_count_old_sb,
    input logic i_count_new_mapped,
    input sb_t  i_count_new_sb,

    // recount control
    input  logic i_write_live,
    input  logic i_write_shadow,
    input  logic i_write_shadow_old,
    input  logic i_live,
    input  logic i_shadow_clear,
    input  sb_t  i_shadow_clear_sb,
    output logic o_sets_idle,

    // valid count reads of the table owner, with the updates held
    input  logic               i_table_rd,
    input  sb_t                i_table_sb,
    output logic [VALID_W-1:0] o_table_valid,

    // live count writes
    output logic o_old_written,
    output sb_t  o_old_written_sb,
    output logic o_new_written,
    output sb_t  o_new_written_sb,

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

  localparam int unsigned SETS = 2;

  typedef logic [VALID_W-1:0] count_t;

  // two sets of counts, one live and one shadow for the recount
  logic [SETS-1:0] set_clear;
  logic [SETS-1:0] set_write_old;
  logic [SETS-1:0] set_write_new;
  logic [SETS-1:0] set_inc_rd;
  logic [SETS-1:0] set_dec_rd;
  sb_t [SETS-1:0] set_reader_sb;
  count_t [SETS-1:0] set_inc;
  count_t [SETS-1:0] set_dec;
  logic [SETS-1:0] set_inc_update_rd;
  logic [SETS-1:0] set_dec_update_rd;
  logic [SETS-1:0] set_inc_update_wr;
  logic [SETS-1:0] set_dec_update_wr;
  logic [SETS-1:0] set_idle;
  logic [SETS-1:0] set_old_written;
  sb_t [SETS-1:0] set_old_written_sb;
  logic [SETS-1:0] set_new_written;
  sb_t [SETS-1:0] set_new_written_sb;
  sb_t clear_sb;
  logic live_rd_r;
  count_t live_inc;
  count_t live_dec;

  assign clear_sb = i_sweep_table ? i_sweep_sb : i_shadow_clear_sb;

  for (genvar s = 0; s < SETS; s++) begin : g_set
    logic is_live;

    assign is_live = i_live == 1'(s);
    assign set_clear[s] = i_sweep_table || (i_shadow_clear && !is_live);
    assign set_write_old[s] = is_live ? i_write_live : i_write_shadow_old;
    assign set_write_new[s] = is_live ? i_write_live : i_write_shadow;
    assign set_inc_rd[s] = is_live && (i_table_rd || i_readout_inc_rd);
    assign set_dec_rd[s] = is_live && (i_table_rd || i_readout_dec_rd);
    assign set_reader_sb[s] = i_table_rd ? i_table_sb : i_sb_select;

    mft_blkmgr_count_set #(
        .VALID_W(VALID_W)
    ) u_set (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_clear         (set_clear[s]),
        .i_clear_sb      (clear_sb),
        .i_count_valid   (i_count_valid),
        .i_old_mapped    (i_count_old_mapped),
        .i_old_sb        (i_count_old_sb),
        .i_new_mapped    (i_count_new_mapped),
        .i_new_sb        (i_count_new_sb),
        .i_write_old     (set_write_old[s]),
        .i_write_new     (set_write_new[s]),
        .i_reader_inc_rd (set_inc_rd[s]),
        .i_reader_dec_rd (set_dec_rd[s]),
        .i_reader_sb     (set_reader_sb[s]),
        .o_reader_inc    (set_inc[s]),
        .o_reader_dec    (set_dec[s]),
        .o_inc_update_rd (set_inc_update_rd[s]),
        .o_dec_update_rd (set_dec_update_rd[s]),
        .o_inc_update_wr (set_inc_update_wr[s]),
        .o_dec_update_wr (set_dec_update_wr[s]),
        .o_idle          (set_idle[s]),
        .o_old_written   (set_old_written[s]),
        .o_old_written_sb(set_old_written_sb[s]),
        .o_new_written   (set_new_written[s]),
        .o_new_written_sb(set_new_written_sb[s])
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_table_rd || i_readout_inc_rd || i_readout_dec_rd) begin
      live_rd_r <= i_live;
    end
  end

  assign live_inc = set_inc[live_rd_r];
  assign live_dec = set_dec[live_rd_r];
  assign o_table_valid = live_inc - live_dec;
  assign o_sets_idle = &set_idle;

  // both sets read every record, so the live set alone tells the readout when its ports are busy
  assign o_inc_update_rd = set_inc_update_rd[i_live];
  assign o_dec_update_rd = set_dec_update_rd[i_live];
  assign o_inc_update_wr = set_inc_update_wr[i_live];
  assign o_dec_update_wr = set_dec_update_wr[i_live];
  assign o_inc_rd_data = READOUT_VALID_W'(live_inc);
  assign o_dec_rd_data = READOUT_VALID_W'(live_dec);

  assign o_old_written = set_old_written[i_live];
  assign o_old_written_sb = set_old_written_sb[i_live];
  assign o_new_written = set_new_written[i_live];
  assign o_new_written_sb = set_new_written_sb[i_live];

  // checks
  a_table_rd_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_table_rd |-> !i_count_valid && !i_readout_inc_rd && !i_readout_dec_rd);

`ifndef SYNTHESIS
  // count model of each set, for the range invariant and the readout check
  int valid_model[SETS][NUM_SUPERBLOCKS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SETS; s++) begin
        for (int i = 0; i < NUM_SUPERBLOCKS; i++) begin
          valid_model[s][i] <= 0;
        end
      end
    end else begin
      for (int s = 0; s < SETS; s++) begin
        int next_old;
        int next_new;
        next_old = valid_model[s][set_old_written_sb[s]] - 1;
        next_new = valid_model[s][set_new_written_sb[s]] + 1;
        if (set_old_written[s] && set_new_written[s] &&
            set_old_written_sb[s] == set_new_written_sb[s]) begin
          next_old = valid_model[s][set_old_written_sb[s]];
          next_new = next_old;
        end
        if (set_clear[s]) begin
          valid_model[s][clear_sb] <= 0;
        end
        if (set_old_written[s]) begin
          valid_model[s][set_old_written_sb[s]] <= next_old;
          a_valid_no_underflow : assert (next_old >= 0);
        end
        if (set_new_written[s]) begin
          valid_model[s][set_new_written_sb[s]] <= next_new;
          a_valid_within_capacity : assert (next_new <= int'(i_capacity));
        end
      end
    end
  end

  // cycles since the last select change or count write, up to the readout's settling bound
  localparam int READOUT_SETTLE = 7;

  sb_t  select_last_r;
  int   readout_quiet_r;
  logic live_last_r;

  always_ff @(posedge i_clk) begin
    select_last_r <= i_sb_select;
    live_last_r   <= i_live;
    if (!i_rst_n || i_sb_select != select_last_r || i_live != live_last_r ||
        set_inc_update_wr[i_live] || set_dec_update_wr[i_live] || i_table_rd ||
        set_clear[i_live]) begin
      readout_quiet_r <= 0;
    end else if (readout_quiet_r < READOUT_SETTLE) begin
      readout_quiet_r <= readout_quiet_r + 1;
    end
  end

  logic readout_settled;

  assign readout_settled = readout_quiet_r >= READOUT_SETTLE - 1 && i_sb_select == select_last_r;

  a_readout_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      readout_settled |-> i_readout_valid == READOUT_VALID_W'(valid_model[i_live][i_sb_select]));
`else
  logic unused_checks;
  assign unused_checks = ^{i_readout_valid, i_capacity};
`endif

endmodule
