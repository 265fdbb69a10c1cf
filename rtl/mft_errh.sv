module mft_errh
  import mft_pkg::*;
#(
    parameter int unsigned EVENTS = 1024
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_prog_fail_valid,
    output logic       o_prog_fail_ready,
    input  prog_fail_t i_prog_fail,

    output logic       o_grown_valid,
    input  logic       i_grown_ready,
    output grown_bad_t o_grown,

    // collector erase completions and retire commands, as taken
    input logic        i_erase_done_valid,
    input sched_done_t i_erase_done,
    input logic        i_retire_valid,
    input sb_t         i_retire_sb,

    output logic      o_remap_wr_valid,
    input  logic      i_remap_wr_ready,
    output remap_wr_t o_remap_wr,
    output logic      o_free_push_valid,
    input  logic      i_free_push_ready,
    output sb_t       o_free_push,

    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log
);

  localparam int unsigned QUEUE_DEPTH = 2;

  logic take;
  logic [PLANES_PER_DIE-1:0] mark_mask_r;
  logic log_room;
  logic grown_room;
  logic grown_push;
  log_entry_t log_in;
  grown_bad_t grown_in;

  assign take = i_prog_fail_valid && log_room && grown_room && mark_mask_r == '0;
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

  // Erase failures and retirements in the order they were seen. A failed block is made absent in
  // the block remap, and the retired superblock then goes back to the free pool. The collector
  // retires a superblock only after all its erases completed, so its failures are ahead of it.
  typedef struct packed {
    logic                        retire;
    sb_t                         sb;
    logic [DIE_ID_W+PLANE_W-1:0] plane;
    logic [15:0]                 entry;
  } erase_event_t;

  localparam int unsigned ERASE_SB_LSB = 8;

  logic fail_push;
  erase_event_t fail_event;
  logic retire_room;
  logic retire_valid;
  logic retire_pop;
  sb_t retire_sb;
  logic event_push;
  erase_event_t event_in;
  logic event_ready;
  logic event_valid;
  logic event_pop;
  erase_event_t event_head;

  assign fail_push = i_erase_done_valid && i_erase_done.status == CST_ERASE_FAIL;
  assign fail_event = '{
          retire: 1'b0,
          sb: i_erase_done.ctx[ERASE_SB_LSB+:SB_W],
          plane: {i_erase_done.ppa.channel, i_erase_done.ppa.die, i_erase_done.ppa.plane},
          entry: 16'hFFFF
      };

  // The remap entry of each failed plane of a program is marked grown bad, one plane a cycle in
  // cycles without an erase failure, so a later load of the superblock leaves it out too.
  sb_t mark_sb_r;
  die_id_t mark_die_r;
  die_blocks_t mark_blocks_r;
  logic [PLANE_W-1:0] mark_plane;
  logic mark_push;
  erase_event_t mark_event;

  always_comb begin
    mark_plane = '0;
    for (int p = PLANES_PER_DIE - 1; p >= 0; p--) begin
      if (mark_mask_r[p]) begin
        mark_plane = PLANE_W'(p);
      end
    end
  end
  assign mark_push = mark_mask_r != '0 && !fail_push && event_ready;
  assign mark_event = '{
          retire: 1'b0,
          sb: mark_sb_r,
          plane: {mark_die_r, mark_plane},
          entry: REMAP_GROWN | 16'(mark_blocks_r.block[mark_plane])
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_mask_r <= '0;
    end else if (take) begin
      mark_mask_r <= i_prog_fail.plane_mask;
    end else if (mark_push) begin
      mark_mask_r[mark_plane] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      mark_sb_r <= i_prog_fail.sb;
      mark_die_r <= i_prog_fail.die_id;
      mark_blocks_r <= i_prog_fail.blocks;
    end
  end

  // a retirement waits a cycle when it meets a failure
  mft_fifo #(
      .WIDTH(SB_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_retire (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_retire_valid),
      .o_ready(retire_room),
      .i_data (i_retire_sb),
      .o_valid(retire_valid),
      .i_ready(retire_pop),
      .o_data (retire_sb),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign retire_pop = retire_valid && !fail_push && !mark_push && event_ready;
  assign event_push = fail_push || mark_push || retire_pop;
  assign event_in = fail_push ? fail_event : mark_push ? mark_event : '{
          retire: 1'b1,
          sb: retire_sb,
          plane: '0,
          entry: '0
      };

  mft_fifo_ram #(
      .WIDTH($bits(erase_event_t)),
      .DEPTH(EVENTS)
  ) u_events (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(event_push),
      .o_ready(event_ready),
      .i_data (event_in),
      .o_valid(event_valid),
      .i_ready(event_pop),
      .o_data (event_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign o_remap_wr_valid = event_valid && !event_head.retire;
  assign o_remap_wr = '{sb: event_head.sb, plane: event_head.plane, entry: event_head.entry};
  assign o_free_push_valid = event_valid && event_head.retire;
  assign o_free_push = event_head.sb;
  assign event_pop = (o_remap_wr_valid && i_remap_wr_ready) ||
      (o_free_push_valid && i_free_push_ready);

  logic unused_fields;
  assign unused_fields = ^{i_prog_fail.stream, i_prog_fail.summary, i_erase_done,
                          mark_blocks_r.plane_mask};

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
  a_event_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fail_push |-> event_ready);
  a_retire_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_valid |-> retire_room);
  a_grown_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grown_valid && !i_grown_ready |=> o_grown_valid && $stable(
      o_grown
  ));

endmodule
