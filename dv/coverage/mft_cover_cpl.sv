module mft_cover_cpl
  import mft_pkg::*;
(
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_active,
    input logic    [           EPOCH_W-1:0]   i_epoch,
    input logic    [      NUM_CHANNELS-1:0]   i_accept,
    input logic    [      NUM_CHANNELS-1:0]   i_drop,
    input ch_cpl_t [      NUM_CHANNELS-1:0]   i_cpl
);

  logic [CST_ERASE_FAIL:0] status_seen;
  logic drop_old_epoch;
  logic drop_current_epoch;

  always_comb begin
    status_seen = '0;
    drop_old_epoch = 1'b0;
    drop_current_epoch = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (i_accept[c] && i_cpl[c].status <= CST_ERASE_FAIL) begin
        status_seen[i_cpl[c].status] = 1'b1;
      end
      if (i_drop[c] && i_cpl[c].tag.epoch != i_epoch) begin
        drop_old_epoch = 1'b1;
      end
      if (i_drop[c] && i_cpl[c].tag.epoch == i_epoch && i_active) begin
        drop_current_epoch = 1'b1;
      end
    end
  end

  c_status_clean :
  cover property (@(posedge i_clk) i_rst_n && status_seen[CST_CLEAN]);
  c_status_corrected :
  cover property (@(posedge i_clk) i_rst_n && status_seen[CST_CORRECTED]);
  c_status_uncorrectable :
  cover property (@(posedge i_clk) i_rst_n && status_seen[CST_UNCORRECTABLE]);
  c_status_program_fail :
  cover property (@(posedge i_clk) i_rst_n && status_seen[CST_PROGRAM_FAIL]);
  c_status_erase_fail :
  cover property (@(posedge i_clk) i_rst_n && status_seen[CST_ERASE_FAIL]);

  // retired tags of an earlier epoch, then unknown or retired tags of the current one
  c_drop_old_epoch :
  cover property (@(posedge i_clk) i_rst_n && drop_old_epoch);
  c_drop_current_epoch :
  cover property (@(posedge i_clk) i_rst_n && drop_current_epoch);

endmodule
