module mft_hazard_table_rec
  import mft_pkg::*;
#(
    parameter  int UNITS    = HZ_UNITS,
    parameter  int STATIC_W = 128,
    localparam int IDX_W    = $clog2(UNITS),
    localparam int FREE_COUNT_W = $clog2(UNITS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // free record indices
    input  logic                    i_free_push,
    input  logic [       IDX_W-1:0] i_free_push_idx,
    input  logic                    i_free_push_gen,
    input  logic                    i_free_pop,
    output logic                    o_free_valid,
    output logic [       IDX_W-1:0] o_free_head,
    output logic                    o_free_gen,
    output logic [FREE_COUNT_W-1:0] o_free_count,

    // static records, written at the free head
    input  logic                i_static_wr_en,
    input  logic [STATIC_W-1:0] i_static_wr_data,
    input  logic                i_static_rd_en,
    input  logic [   IDX_W-1:0] i_static_rd_addr,
    output logic [STATIC_W-1:0] o_static_rd_data,
    output logic                o_static_hold
);

  logic free_ready;
  logic unused_free_empty;
  logic unused_free_full;

  // each free index carries the generation of its next use
  mft_fifo_ram #(
      .WIDTH(IDX_W + 1),
      .DEPTH(UNITS)
  ) u_free (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_free_push),
      .o_ready(free_ready),
      .i_data ({i_free_push_gen, i_free_push_idx}),
      .o_valid(o_free_valid),
      .i_ready(i_free_pop),
      .o_data ({o_free_gen, o_free_head}),
      .o_count(o_free_count),
      .o_empty(unused_free_empty),
      .o_full (unused_free_full)
  );

  mft_hazard_ram #(
      .WIDTH  (STATIC_W),
      .DEPTH  (UNITS),
      .BANKS  (8),
      .SLOTS  (8),
      .LATENCY(2)
  ) u_static (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (i_static_rd_en),
      .i_rd_addr(i_static_rd_addr),
      .o_rd_data(o_static_rd_data),
      .i_wr_en  (i_static_wr_en),
      .i_wr_addr(o_free_head),
      .i_wr_data(i_static_wr_data),
      .o_hold   (o_static_hold)
  );

  // checks
`ifndef FORMAL
  a_free_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_push |-> free_ready);
  a_free_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_pop |-> o_free_valid);
`endif

endmodule
