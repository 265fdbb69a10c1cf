module mft_errh
  import mft_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_prog_fail_valid,
    output logic       o_prog_fail_ready,
    input  prog_fail_t i_prog_fail,

    output logic       o_grown_valid,
    input  logic       i_grown_ready,
    output grown_bad_t o_grown,

    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log
);

  localparam int unsigned QUEUE_DEPTH = 2;

  logic take;
  logic log_room;
  logic grown_room;
  logic grown_push;
  log_entry_t log_in;
  grown_bad_t grown_in;

  assign take = i_prog_fail_valid && log_room && grown_room;
  assign o_prog_fail_ready = take;
  assign grown_push = take && i_prog_fail.plane_mask != '0;

  // program failure entry
  assign log_in = '{
          code: LOG_PROGRAM_FAIL,
          source: SRC_ERRH,
          info: 20'(i_prog_fail.group),
          lba: '0,
          ppa: i_prog_fail.ppa
      };
  assign grown_in = '{
          sb: i_prog_fail.sb,
          die_id: i_prog_fail.die_id,
          plane_mask: i_prog_fail.plane_mask
      };

  mft_fifo #(
      .WIDTH(LOG_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(take),
      .o_ready(log_room),
      .i_data (log_in),
      .o_valid(o_log_valid),
      .i_ready(i_log_ready),
      .o_data (o_log),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // grown bad planes for the rest of the superblock
  mft_fifo #(
      .WIDTH($bits(grown_bad_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_grown (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(grown_push),
      .o_ready(grown_room),
      .i_data (grown_in),
      .o_valid(o_grown_valid),
      .i_ready(i_grown_ready),
      .o_data (o_grown),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  logic unused_fields;
  assign unused_fields = ^{i_prog_fail.stream, i_prog_fail.summary};

  // checks
  a_notice_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_prog_fail_valid && !o_prog_fail_ready |=> i_prog_fail_valid && $stable(
      i_prog_fail
  ));
  a_log_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_log_valid && !i_log_ready |=> o_log_valid && $stable(
      o_log
  ));
  a_grown_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grown_valid && !i_grown_ready |=> o_grown_valid && $stable(
      o_grown
  ));

endmodule
