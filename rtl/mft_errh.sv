module mft_errh
  import mft_pkg::*;
#(
    parameter  int unsigned EVENTS      = 1024,
    parameter  int unsigned SPARE_SLOTS = 32,
    localparam int unsigned SPARE_W     = $clog2(SPARE_SLOTS)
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
    input logic        i_round_valid,
    input sb_t         i_round_sb,

    // erase failures and retirements of FORMAT and of journal truncation
    input  logic          i_format_report_valid,
    output logic          o_format_report_ready,
    input  erase_report_t i_format_report,
    input  logic          i_trunc_report_valid,
    output logic          o_trunc_report_ready,
    input  erase_report_t i_trunc_report,
    output logic          o_busy,
    input  logic          i_spare_hold,

    output logic      o_remap_wr_valid,
    input  logic      i_remap_wr_ready,
    output remap_wr_t o_remap_wr,
    output logic      o_free_push_valid,
    input  logic      i_free_push_ready,
    output sb_t       o_free_push,
    output logic      o_lost_valid,
    input  logic      i_lost_ready,
    output sb_t       o_lost,

    // spares of the block manager
    output logic                        o_spare_query_valid,
    input  logic                        i_spare_query_ready,
    output logic [DIE_ID_W+PLANE_W-1:0] o_spare_query_plane,
    input  logic                        i_spare_query_rsp_valid,
    input  logic                        i_spare_query_rsp_found,
    input  logic [         SPARE_W-1:0] i_spare_query_rsp_index,
    output logic                        o_spare_claim_valid,
    input  logic                        i_spare_claim_ready,
    output logic [DIE_ID_W+PLANE_W-1:0] o_spare_claim_plane,
    output logic [         SPARE_W-1:0] o_spare_claim_index,
    output sb_t                         o_spare_claim_sb,

    // spare erases on scheduler client SC_ERRH
    output logic        o_job_valid,
    input  logic        i_job_ready,
    output sched_job_t  o_job,
    input  logic        i_done_valid,
    output logic        o_done_ready,
    input  sched_done_t i_done,

    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log
);

  localparam int unsigned QUEUE_DEPTH = 2;

  logic take;
  logic spare_log;
  log_entry_t spare_log_entry;
  logic [PLANES_PER_DIE-1:0] mark_mask_r;
  logic log_room;
  logic grown_room;
  logic grown_push;
  log_entry_t log_in;
  grown_bad_t grown_in;

  logic lost_log;
  log_entry_t lost_log_entry;

  assign take = i_prog_fail_valid && log_room && grown_room && mark_mask_r == '0 && !spare_log &&
      !o_lost_valid;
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
      .i_valid(take || spare_log || lost_log),
      .o_ready(log_room),
      .i_data (spare_log ? spare_log_entry : lost_log ? lost_log_entry : log_in),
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
    logic                        fail;
    sb_t                         sb;
    logic [DIE_ID_W+PLANE_W-1:0] plane;
    logic [15:0]                 entry;
    logic                        erased;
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
  logic [$clog2(EVENTS+1)-1:0] event_count;
  logic events_empty;

  assign fail_push = i_erase_done_valid && i_erase_done.status == CST_ERASE_FAIL;
  assign fail_event = '{
          retire: 1'b0,
          fail: 1'b1,
          sb: i_erase_done.ctx[ERASE_SB_LSB+:SB_W],
          plane: {i_erase_done.ppa.channel, i_erase_done.ppa.die, i_erase_done.ppa.plane},
          entry: 16'hFFFF,
          erased: 1'b0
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

  // Reports of FORMAT and truncation are taken only while the queue is at most half full, so
  // that the collector's failures, which cannot wait, always find room.
  logic report_room;
  logic format_take;
  logic trunc_take;
  erase_report_t report;
  erase_event_t report_event;

  assign report_room = event_ready && !fail_push && !mark_push && 32'(event_count) < EVENTS / 2;
  assign format_take = i_format_report_valid && report_room;
  assign trunc_take = i_trunc_report_valid && !i_format_report_valid && report_room;
  assign o_format_report_ready = format_take;
  assign o_trunc_report_ready = trunc_take;
  assign report = i_format_report_valid ? i_format_report : i_trunc_report;
  assign report_event = '{
          retire: report.retire,
          fail: !report.retire,
          sb: report.sb,
          plane: report.plane,
          entry: 16'hFFFF,
          erased: report.retire && report.erased
      };
  assign mark_event = '{
          retire: 1'b0,
          fail: 1'b0,
          sb: mark_sb_r,
          plane: {mark_die_r, mark_plane},
          entry: REMAP_GROWN | 16'(mark_blocks_r.block[mark_plane]),
          erased: 1'b0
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

  assign retire_pop = retire_valid && !fail_push && !mark_push && !format_take && !trunc_take &&
      event_ready;
  assign event_push = fail_push || mark_push || format_take || trunc_take || retire_pop;
  assign event_in = fail_push ? fail_event : mark_push ? mark_event :
      (format_take || trunc_take) ? report_event : '{
          retire: 1'b1,
          fail: 1'b0,
          sb: retire_sb,
          plane: '0,
          entry: '0,
          erased: 1'b0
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
      .o_count(event_count),
      .o_empty(events_empty),
      .o_full ()
  );

  // A failed block takes the lowest free spare of its plane, which is claimed, erased and then
  // written into the remap. A spare whose erase fails stays claimed, so it is never taken again,
  // and the next one is tried. With no spare left the plane becomes absent.
  typedef enum logic [3:0] {
    E_IDLE,
    E_QUERY,
    E_QUERY_WAIT,
    E_CLAIM,
    E_ERASE,
    E_ERASE_WAIT,
    E_LOG,
    E_MAP
  } erase_state_e;

  erase_state_e state_r;
  logic [SPARE_W-1:0] spare_r;
  logic spare_found_r;
  ppa_t spare_ppa;
  logic [CHANNEL_W-1:0] head_channel;
  logic [DIE_W-1:0] head_die;
  logic [PLANE_W-1:0] head_plane;
  logic [15:0] map_entry;
  logic head_lost;

  assign {head_channel, head_die, head_plane} = event_head.plane;
  assign spare_ppa = '{
          channel: head_channel,
          die: head_die,
          plane: head_plane,
          block: BLOCK_W'(BLOCKS_PER_PLANE - 1) - BLOCK_W'(spare_r),
          page: '0,
          slot: '0
      };
  assign map_entry = spare_found_r ? 16'(spare_ppa.block) : 16'hFFFF;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= E_IDLE;
    end else begin
      case (state_r)
        E_IDLE:  if (event_valid && event_head.fail && !i_spare_hold) state_r <= E_QUERY;
        E_QUERY: if (i_spare_query_ready) state_r <= E_QUERY_WAIT;
        E_QUERY_WAIT: begin
          if (i_spare_query_rsp_valid) begin
            state_r <= i_spare_query_rsp_found ? E_CLAIM : E_MAP;
          end
        end
        E_CLAIM: if (i_spare_claim_ready) state_r <= E_ERASE;
        E_ERASE: if (i_job_ready) state_r <= E_ERASE_WAIT;
        E_ERASE_WAIT: begin
          if (i_done_valid) begin
            state_r <= (i_done.status == CST_CLEAN || i_done.status == CST_CORRECTED) ? E_MAP : E_LOG;
          end
        end
        E_LOG:   if (log_room) state_r <= E_QUERY;
        E_MAP:   if (i_remap_wr_ready) state_r <= E_IDLE;
        default: state_r <= E_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == E_QUERY_WAIT && i_spare_query_rsp_valid) begin
      spare_r <= i_spare_query_rsp_index;
      spare_found_r <= i_spare_query_rsp_found;
    end
  end

  assign o_spare_query_valid = state_r == E_QUERY;
  assign o_spare_query_plane = event_head.plane;
  assign o_spare_claim_valid = state_r == E_CLAIM;
  assign o_spare_claim_plane = event_head.plane;
  assign o_spare_claim_index = spare_r;
  assign o_spare_claim_sb = event_head.sb;

  assign o_job_valid = state_r == E_ERASE;
  assign o_job = '{
          cls: CLS_ERASE,
          op: NOP_ERASE,
          ppa: spare_ppa,
          handle: '0,
          group: '0,
          ctx: SCHED_CTX_W'(event_head.sb)
      };
  assign o_done_ready = 1'b1;

  assign spare_log = state_r == E_LOG;
  assign spare_log_entry = '{
          code: LOG_ERASE_FAIL,
          source: SRC_ERRH,
          info: 20'(event_head.sb),
          lba: '0,
          ppa: spare_ppa
      };

  // retirements and grown bad entries go straight out, failures through the spare steps
  assign o_remap_wr_valid = event_valid && ((state_r == E_IDLE && !event_head.retire &&
      !event_head.fail) || state_r == E_MAP);
  assign o_remap_wr = '{
          sb: event_head.sb,
          plane: event_head.plane,
          entry: state_r == E_MAP ? map_entry : event_head.entry
      };
  assign o_free_push_valid = event_valid && state_r == E_IDLE && event_head.retire && !head_lost;
  assign o_free_push = event_head.sb;
  assign event_pop = (o_remap_wr_valid && i_remap_wr_ready) ||
      (o_free_push_valid && i_free_push_ready) || lost_log;

  // A retired superblock with no block left never goes back to the pool, since placement could
  // open it and find no plane. The kept bits follow the collector's rounds and the repairs.
  logic [NUM_SUPERBLOCKS-1:0] kept_r;
  sb_t erase_sb;
  logic erase_good;
  logic spare_mapped;

  assign erase_sb = i_erase_done.ctx[ERASE_SB_LSB+:SB_W];
  assign erase_good = i_erase_done_valid &&
      (i_erase_done.status == CST_CLEAN || i_erase_done.status == CST_CORRECTED);
  assign spare_mapped = state_r == E_MAP && event_valid && i_remap_wr_ready && spare_found_r;
  assign head_lost = event_head.retire && !event_head.erased && !kept_r[event_head.sb];

  // The block manager sets the lost superblock retired in the same cycle as its entry is logged.
  // A program failure is held meanwhile, so that the log room seen here stays.
  assign o_lost_valid = event_valid && state_r == E_IDLE && head_lost && log_room;
  assign o_lost = event_head.sb;
  assign lost_log = o_lost_valid && i_lost_ready;
  assign lost_log_entry = '{
          code: LOG_SB_LOST,
          source: SRC_ERRH,
          info: 20'(event_head.sb),
          lba: '0,
          ppa: '0
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_r <= '0;
    end else begin
      if (i_round_valid) begin
        kept_r[i_round_sb] <= 1'b0;
      end
      if (event_valid && state_r == E_IDLE && event_head.retire && event_pop) begin
        kept_r[event_head.sb] <= 1'b0;
      end
      if (erase_good) begin
        kept_r[erase_sb] <= 1'b1;
      end
      if (spare_mapped) begin
        kept_r[event_head.sb] <= 1'b1;
      end
    end
  end

  assign o_busy = !events_empty || state_r != E_IDLE || retire_valid || mark_mask_r != '0;

  logic unused_fields;
  assign unused_fields = ^{i_prog_fail.stream, i_prog_fail.summary, i_erase_done, i_done,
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
  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> state_r == E_ERASE_WAIT);
  a_query_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_spare_query_rsp_valid |-> state_r == E_QUERY_WAIT);
  a_format_report_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_format_report_valid && !o_format_report_ready |=> i_format_report_valid && $stable(
      i_format_report
  ));
  a_trunc_report_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trunc_report_valid && !o_trunc_report_ready |=> i_trunc_report_valid && $stable(
      i_trunc_report
  ));
  a_lost_not_pushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free_push_valid |-> event_head.erased || kept_r[event_head.sb]);
  a_lost_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lost_valid && !i_lost_ready |=> o_lost_valid && $stable(
      o_lost
  ));
  a_round_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_round_valid && i_erase_done_valid && i_round_sb == erase_sb));
  a_grown_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grown_valid && !i_grown_ready |=> o_grown_valid && $stable(
      o_grown
  ));

endmodule
