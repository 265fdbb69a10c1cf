module mft_hazard_table_cam
  import mft_pkg::*;
#(
    parameter  int  CAM_ENTRIES = 16,
    parameter  type lba_entry_t = logic,
    localparam int  CAM_W       = (CAM_ENTRIES > 1) ? $clog2(CAM_ENTRIES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // match against the third stage LBA
    input  lba_t                         i_lba,
    output logic       [CAM_ENTRIES-1:0] o_hit,
    output logic       [      CAM_W-1:0] o_hit_index,
    output lba_entry_t                   o_hit_entry,
    output logic                         o_free_any,
    output logic       [      CAM_W-1:0] o_free_index,

    // stored location of a release
    input  logic       [CAM_W-1:0] i_rd_index,
    output lba_entry_t             o_rd_entry,

    input logic                   i_wr_en,
    input logic       [CAM_W-1:0] i_wr_index,
    input lba_entry_t             i_wr_data
);

  lba_entry_t                   cam_r       [CAM_ENTRIES];
  lba_entry_t                   cam_data_r  [CAM_ENTRIES];
  logic       [CAM_ENTRIES-1:0] cam_valid_r;
  logic       [CAM_ENTRIES-1:0] free_cam;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cam_valid_r <= '0;
    end else if (i_wr_en) begin
      cam_valid_r[i_wr_index] <= i_wr_data.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      cam_data_r[i_wr_index] <= i_wr_data;
    end
  end

  always_comb begin
    for (int k = 0; k < CAM_ENTRIES; k++) begin
      cam_r[k] = cam_data_r[k];
      cam_r[k].valid = cam_valid_r[k];
    end
  end

  // match and free entry, lowest index first
  always_comb begin
    o_hit    = '0;
    free_cam = '0;
    for (int k = 0; k < CAM_ENTRIES; k++) begin
      o_hit[k]    = cam_r[k].valid && cam_r[k].lba == i_lba;
      free_cam[k] = !cam_r[k].valid;
    end
  end

  always_comb begin
    o_hit_index  = '0;
    o_free_index = '0;
    for (int k = CAM_ENTRIES - 1; k >= 0; k--) begin
      if (o_hit[k]) begin
        o_hit_index = CAM_W'(k);
      end
      if (free_cam[k]) begin
        o_free_index = CAM_W'(k);
      end
    end
  end

  assign o_free_any  = free_cam != '0;
  assign o_hit_entry = cam_r[o_hit_index];
  assign o_rd_entry  = cam_r[i_rd_index];

endmodule
