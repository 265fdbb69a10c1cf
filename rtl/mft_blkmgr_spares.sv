module mft_blkmgr_spares
  import mft_pkg::*;
#(
    parameter  int unsigned SPARE_SLOTS = 32,
    localparam int unsigned SPARE_W     = $clog2(SPARE_SLOTS),
    localparam int unsigned PLANE_ID_W  = DIE_ID_W + PLANE_W
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // clearing sweep
    input logic                                      i_sweep,
    input logic [$clog2(NUM_PLANES*SPARE_SLOTS)-1:0] i_sweep_addr,

    // reverse spare table writes of FORMAT
    input logic                  i_format_wr_valid,
    input logic [PLANE_ID_W-1:0] i_format_wr_plane,
    input logic [   SPARE_W-1:0] i_format_wr_index,
    input logic                  i_format_wr_used,
    input sb_t                   i_format_wr_sb,

    // spares taken by the error handler
    input  logic                  i_claim_valid,
    output logic                  o_claim_ready,
    input  logic [PLANE_ID_W-1:0] i_claim_plane,
    input  logic [   SPARE_W-1:0] i_claim_index,
    input  sb_t                   i_claim_sb,

    // lowest free spare of a plane, answered two cycles after the query is taken
    input  logic                  i_query_valid,
    output logic                  o_query_ready,
    input  logic [PLANE_ID_W-1:0] i_query_plane,
    output logic                  o_query_rsp_valid,
    output logic                  o_query_rsp_found,
    output logic [   SPARE_W-1:0] o_query_rsp_index,

    // merged writes towards the reverse spare table
    output logic                  o_spare_wr_valid,
    output logic [PLANE_ID_W-1:0] o_spare_wr_plane,
    output logic [   SPARE_W-1:0] o_spare_wr_index,
    output logic                  o_spare_wr_used,
    output sb_t                   o_spare_wr_sb
);

  typedef logic [SPARE_SLOTS-1:0] row_t;

  // FORMAT first, then the error handler, then queries
  logic claim_take;
  logic query_take;

  assign claim_take = i_claim_valid && !i_sweep && !i_format_wr_valid;
  assign o_claim_ready = claim_take;
  assign query_take = i_query_valid && !i_sweep && !i_format_wr_valid && !i_claim_valid;
  assign o_query_ready = query_take;

  assign o_spare_wr_valid = i_format_wr_valid || claim_take;
  assign o_spare_wr_plane = i_format_wr_valid ? i_format_wr_plane : i_claim_plane;
  assign o_spare_wr_index = i_format_wr_valid ? i_format_wr_index : i_claim_index;
  assign o_spare_wr_used = i_format_wr_valid ? i_format_wr_used : 1'b1;
  assign o_spare_wr_sb = i_format_wr_valid ? i_format_wr_sb : i_claim_sb;

  // Used map, one row of spare slots per plane. A write reads its row in one cycle and writes it
  // in the next, with the row written in the previous cycle forwarded when both name one plane.
  logic rd_en;
  logic [PLANE_ID_W-1:0] rd_row;
  row_t rd_data;
  logic wr_en;
  logic [PLANE_ID_W-1:0] wr_row;
  row_t wr_data;
  logic step_wr_r;
  logic step_query_r;
  logic [PLANE_ID_W-1:0] step_row_r;
  logic [SPARE_W-1:0] step_index_r;
  logic step_used_r;
  logic last_wr_r;
  logic [PLANE_ID_W-1:0] last_row_r;
  row_t last_data_r;
  row_t row;

  assign rd_en  = o_spare_wr_valid || query_take;
  assign rd_row = query_take ? i_query_plane : o_spare_wr_plane;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_wr_r <= 1'b0;
      step_query_r <= 1'b0;
      last_wr_r <= 1'b0;
    end else begin
      step_wr_r <= o_spare_wr_valid;
      step_query_r <= query_take;
      last_wr_r <= wr_en && !i_sweep;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_en) begin
      step_row_r   <= rd_row;
      step_index_r <= o_spare_wr_index;
      step_used_r  <= o_spare_wr_used;
    end
    if (wr_en) begin
      last_row_r  <= wr_row;
      last_data_r <= wr_data;
    end
  end

  assign row = (last_wr_r && last_row_r == step_row_r) ? last_data_r : rd_data;

  always_comb begin
    wr_data = row;
    wr_data[step_index_r] = step_used_r;
    if (i_sweep) begin
      wr_data = '0;
    end
  end

  assign wr_en  = i_sweep || step_wr_r;
  assign wr_row = i_sweep ? i_sweep_addr[PLANE_ID_W-1:0] : step_row_r;

  mft_ram_1r1w #(
      .WIDTH(SPARE_SLOTS),
      .DEPTH(NUM_PLANES)
  ) u_map (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_row),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_row),
      .i_wr_data(wr_data)
  );

  // lowest free slot below GEO_SPARES
  logic found;
  logic [SPARE_W-1:0] lowest;

  always_comb begin
    found  = 1'b0;
    lowest = '0;
    for (int s = SPARE_SLOTS - 1; s >= 0; s--) begin
      if (!row[s] && 10'(s) < i_cfg.spares) begin
        found  = 1'b1;
        lowest = SPARE_W'(s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_query_rsp_valid <= 1'b0;
    end else begin
      o_query_rsp_valid <= step_query_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_query_r) begin
      o_query_rsp_found <= found;
      o_query_rsp_index <= lowest;
    end
  end

  logic unused_fields;
  assign unused_fields = ^{i_cfg, i_sweep_addr};

  // checks
  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(step_wr_r && step_query_r));
  a_claim_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_claim_valid && !o_claim_ready |=> i_claim_valid && $stable(
      {i_claim_plane, i_claim_index, i_claim_sb}
  ));
  a_query_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_query_valid && !o_query_ready |=> i_query_valid && $stable(
      i_query_plane
  ));

endmodule
