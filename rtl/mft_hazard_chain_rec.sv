module mft_hazard_chain_rec
  import mft_pkg::*;
  import mft_hazard_pkg::*;
#(
    parameter  int UNITS = HZ_UNITS,
    localparam int IDX_W = $clog2(UNITS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // read in the first stage, forwarded in the second
    input logic             i_rd_en,
    input logic [IDX_W-1:0] i_rd_addr,
    input logic [IDX_W-1:0] i_fwd_addr,

    input logic             i_dyn_wr_en,
    input logic [IDX_W-1:0] i_dyn_wr_addr,
    input dyn_t             i_dyn_wr_data,

    input logic             i_next_wr_en,
    input logic [IDX_W-1:0] i_next_wr_addr,
    input logic             i_next_wr_valid,
    input logic [IDX_W-1:0] i_next_wr_idx,
    input logic             i_next_wr_write,

    output dyn_t             o_dyn,
    output logic             o_next_valid,
    output logic [IDX_W-1:0] o_next_idx,
    output logic             o_next_write,

    output logic o_hold
);

  typedef struct packed {
    logic             valid;
    logic [IDX_W-1:0] idx;
    logic             write;
  } link_t;

  // unit state RAMs
  dyn_t dyn_rdata;
  link_t next_wr_data;
  link_t next_rdata;
  link_t next_x;
  logic last_dyn_valid_r;
  logic [IDX_W-1:0] last_dyn_addr_r;
  dyn_t last_dyn_data_r;
  logic last_next_valid_r;
  logic [IDX_W-1:0] last_next_addr_r;
  link_t last_next_data_r;
  logic dyn_hold;
  logic next_hold;

  assign next_wr_data = '{valid: i_next_wr_valid, idx: i_next_wr_idx, write: i_next_wr_write};

  mft_hazard_ram #(
      .WIDTH  ($bits(dyn_t)),
      .DEPTH  (UNITS),
      .BANKS  (8),
      .SLOTS  (6),
      .LATENCY(1)
  ) u_dyn (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(dyn_rdata),
      .i_wr_en  (i_dyn_wr_en),
      .i_wr_addr(i_dyn_wr_addr),
      .i_wr_data(i_dyn_wr_data),
      .o_hold   (dyn_hold)
  );

  mft_hazard_ram #(
      .WIDTH  ($bits(link_t)),
      .DEPTH  (UNITS),
      .BANKS  (8),
      .SLOTS  (6),
      .LATENCY(1)
  ) u_next (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(next_rdata),
      .i_wr_en  (i_next_wr_en),
      .i_wr_addr(i_next_wr_addr),
      .i_wr_data(next_wr_data),
      .o_hold   (next_hold)
  );

  // one-deep forwarding covers the write made while the read was sampled
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_dyn_valid_r  <= 1'b0;
      last_next_valid_r <= 1'b0;
    end else begin
      last_dyn_valid_r  <= i_dyn_wr_en;
      last_next_valid_r <= i_next_wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    last_dyn_addr_r  <= i_dyn_wr_addr;
    last_dyn_data_r  <= i_dyn_wr_data;
    last_next_addr_r <= i_next_wr_addr;
    last_next_data_r <= next_wr_data;
  end

  assign o_dyn = (last_dyn_valid_r && last_dyn_addr_r == i_fwd_addr) ? last_dyn_data_r : dyn_rdata;
  assign next_x = (last_next_valid_r && last_next_addr_r == i_fwd_addr) ?
      last_next_data_r : next_rdata;
  assign o_hold = dyn_hold || next_hold;
  assign o_next_valid = next_x.valid;
  assign o_next_idx = next_x.idx;
  assign o_next_write = next_x.write;

endmodule
