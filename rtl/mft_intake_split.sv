module mft_intake_split
  import mft_pkg::*;
  import mft_intake_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic   i_split_valid,
    output logic   o_split_pop,
    input  split_t i_split,

    output logic       o_unit_valid,
    input  logic       i_unit_ready,
    output host_unit_t o_unit
);

  // splitting, one unit per cycle across commands
  logic                     split_pop;
  logic                     split_active_r;
  split_t                   split_cur_r;
  logic       [COUNT_W-1:0] split_offset_r;
  logic                     unit_push;
  logic                     unit_room;
  logic                     split_last;
  host_unit_t               unit_out;
  logic       [        1:0] unused_unit_count;
  logic                     unused_unit_empty;
  logic                     unused_unit_full;

  assign o_split_pop = split_pop;

  assign unit_push   = split_active_r && unit_room;
  assign split_last  = split_offset_r == split_cur_r.count - 1'b1;
  assign split_pop   = i_split_valid && (!split_active_r || (unit_push && split_last));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_active_r <= 1'b0;
    end else if (split_pop) begin
      split_active_r <= 1'b1;
    end else if (unit_push && split_last) begin
      split_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (split_pop) begin
      split_cur_r    <= i_split;
      split_offset_r <= '0;
    end else if (unit_push) begin
      split_cur_r.lba    <= split_cur_r.lba + 1'b1;
      split_cur_r.handle <= split_cur_r.handle + 1'b1;
      split_offset_r     <= split_offset_r + 1'b1;
    end
  end

  assign unit_out = '{
          op: unit_op_e'(split_cur_r.op),
          fua: split_cur_r.fua,
          lba: split_cur_r.lba,
          handle: split_cur_r.handle,
          tag: split_cur_r.tag,
          offset: split_offset_r
      };

  mft_fifo #(
      .WIDTH($bits(host_unit_t)),
      .DEPTH(2)
  ) u_unit_out (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(unit_push),
      .o_ready(unit_room),
      .i_data (unit_out),
      .o_valid(o_unit_valid),
      .i_ready(i_unit_ready),
      .o_data (o_unit),
      .o_count(unused_unit_count),
      .o_empty(unused_unit_empty),
      .o_full (unused_unit_full)
  );

  // checks
  a_unit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_unit_valid && !i_unit_ready |=> o_unit_valid && $stable(
      o_unit
  ));
  a_split_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      split_active_r |-> split_offset_r < split_cur_r.count);

endmodule
