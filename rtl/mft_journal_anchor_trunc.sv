module mft_journal_anchor_trunc
  import mft_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // superblock to erase, once the anchor no longer lists it
    input  logic i_sb_valid,
    output logic o_sb_ready,
    input  sb_t  i_sb,
    output logic o_busy,

    // block remap reads
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,

    // erase jobs
    output logic        o_job_valid,
    input  logic        i_job_ready,
    output sched_job_t  o_job,
    input  logic        i_done_valid,
    input  sched_done_t i_done,

    // erased superblocks into the free pool
    output logic o_free_push_valid,
    input  logic i_free_push_ready,
    output sb_t  o_free_push,

    // erase failures and retirements to the error handler
    output logic          o_report_valid,
    input  logic          i_report_ready,
    output erase_report_t o_report,

    // erase failures
    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log
);

  localparam int unsigned ENTRY_BITS = 16;
  localparam int unsigned ENTRIES_PER_BEAT = AXI_DATA_W / ENTRY_BITS;
  localparam int unsigned ENTRY_IDX_W = $clog2(ENTRIES_PER_BEAT);
  localparam int unsigned BEAT_DEPTH = 2;
  localparam int unsigned CREDIT_W = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned JOBS_W = CHANNEL_W + DIE_W + PLANE_W + 1;
  localparam logic [1:0] REMAP_TAG_HIGH = 2'b10;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  failed;
    logic [CHANNEL_W-1:0]  channel;
    logic                  half;
  } remap_beat_t;

  typedef enum logic [1:0] {
    TR_IDLE,
    TR_ERASE,
    TR_PUSH,
    TR_RETIRE
  } trunc_state_e;

  typedef struct packed {
    logic retire;
    ppa_t ppa;
  } report_entry_t;

  trunc_state_e state_r;
  sb_t sb_r;
  logic read_failed_r;
  logic erase_failed_r;
  logic erase_failed;
  logic erased_r;
  logic report_push;
  logic report_room;
  logic reports_empty;
  logic retire_push;
  logic [AXI_ADDR_W-1:0] sb_base_r;
  logic two_halves;
  logic erase_finished;

  assign two_halves = i_cfg.dies > 4'd4;
  assign o_sb_ready = state_r == TR_IDLE && reports_empty;
  assign o_busy = state_r != TR_IDLE || !reports_empty;

  // remap beats of the superblock, channel by channel
  logic [CHANNEL_W:0] rd_channel_r;
  logic rd_half_r;
  logic rd_done;
  logic rd_go;
  logic [CREDIT_W-1:0] credits_r;
  logic beat_push;
  logic beat_valid;
  logic beat_pop;
  logic beat_room;
  remap_beat_t beat_in;
  remap_beat_t beat;

  assign rd_done = rd_channel_r == i_cfg.channels;
  assign o_mem_rd_req_valid = state_r == TR_ERASE && !rd_done && credits_r != '0;
  assign o_mem_rd_req = '{
          addr: sb_base_r + AXI_ADDR_W'({rd_channel_r[CHANNEL_W-1:0], rd_half_r, 5'h00}),
          tag: {REMAP_TAG_HIGH, rd_channel_r[CHANNEL_W-1:0], rd_half_r, 1'b0}
      };
  assign rd_go = o_mem_rd_req_valid && i_mem_rd_req_ready;

  // the tag names the beat, because reads can return in any order
  assign beat_push = i_mem_rd_rsp_valid;
  assign beat_in = '{
          data: i_mem_rd_rsp.data,
          failed: i_mem_rd_rsp.resp != AXI_RESP_OKAY,
          channel: i_mem_rd_rsp.tag[CHANNEL_W+1:2],
          half: i_mem_rd_rsp.tag[1]
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= TR_IDLE;
      rd_channel_r <= '0;
      rd_half_r <= 1'b0;
      credits_r <= CREDIT_W'(BEAT_DEPTH);
    end else begin
      if (i_sb_valid && o_sb_ready) begin
        state_r <= TR_ERASE;
        rd_channel_r <= '0;
        rd_half_r <= 1'b0;
      end

      if (rd_go) begin
        if (two_halves && !rd_half_r) begin
          rd_half_r <= 1'b1;
        end else begin
          rd_half_r <= 1'b0;
          rd_channel_r <= rd_channel_r + 1'b1;
        end
      end

      case ({
        rd_go, beat_pop
      })
        2'b10:   credits_r <= credits_r - 1'b1;
        2'b01:   credits_r <= credits_r + 1'b1;
        default: credits_r <= credits_r;
      endcase

      // A failed remap read leaves the superblock out of the pool. Erase failures alone retire
      // it to the error handler, which returns it to the pool after the repairs.
      if (state_r == TR_ERASE && erase_finished) begin
        state_r <= read_failed_r ? TR_IDLE : erase_failed_r ? TR_RETIRE : TR_PUSH;
      end
      if (state_r == TR_PUSH && i_free_push_ready) begin
        state_r <= TR_IDLE;
      end
      if (retire_push) begin
        state_r <= TR_IDLE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sb_valid && o_sb_ready) begin
      sb_r <= i_sb;
      sb_base_r <= i_cfg.region_base + {i_cfg.remap_page[AXI_ADDR_W-13:0], 12'h000} +
          AXI_ADDR_W'({i_sb, 10'h000});
    end
  end

  mft_fifo #(
      .WIDTH($bits(remap_beat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beat (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(beat_push),
      .o_ready(beat_room),
      .i_data (beat_in),
      .o_valid(beat_valid),
      .i_ready(beat_pop),
      .o_data (beat),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // plane walk of the head beat, one entry a cycle
  logic [ENTRY_IDX_W-1:0] entry_r;
  logic [ENTRY_BITS-1:0] entry;
  logic [DIE_W-1:0] entry_die;
  logic entry_present;
  logic job_valid_r;
  sched_job_t job_r;
  logic walk_go;
  logic [JOBS_W-1:0] jobs_sent_r;
  logic [JOBS_W-1:0] jobs_done_r;

  assign entry = beat.data[ENTRY_BITS*entry_r+:ENTRY_BITS];
  assign entry_die = {beat.half, entry_r[ENTRY_IDX_W-1-:2]};
  assign entry_present = !beat.failed && remap_present(entry[ENTRY_BITS-1:BLOCK_W]) &&
      {1'b0, entry_die} < i_cfg.dies;
  assign walk_go = beat_valid && (!job_valid_r || i_job_ready);
  assign beat_pop = walk_go && entry_r == '1;
  assign erase_finished = rd_done && credits_r == CREDIT_W'(BEAT_DEPTH) && !beat_valid &&
      !job_valid_r && jobs_sent_r == jobs_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_r <= '0;
      job_valid_r <= 1'b0;
      jobs_sent_r <= '0;
      jobs_done_r <= '0;
      read_failed_r <= 1'b0;
      erase_failed_r <= 1'b0;
      erased_r <= 1'b0;
    end else begin
      if (walk_go) begin
        entry_r <= entry_r + 1'b1;
      end
      if (walk_go) begin
        job_valid_r <= entry_present;
      end else if (i_job_ready) begin
        job_valid_r <= 1'b0;
      end

      if (o_job_valid && i_job_ready) begin
        jobs_sent_r <= jobs_sent_r + 1'b1;
      end
      if (i_done_valid) begin
        jobs_done_r <= jobs_done_r + 1'b1;
      end

      if (i_sb_valid && o_sb_ready) begin
        read_failed_r <= 1'b0;
        erase_failed_r <= 1'b0;
        erased_r <= 1'b0;
        jobs_sent_r <= '0;
        jobs_done_r <= '0;
      end else begin
        if (i_done_valid && !erase_failed) begin
          erased_r <= 1'b1;
        end
        if (beat_pop && beat.failed) begin
          read_failed_r <= 1'b1;
        end
        if (erase_failed) begin
          erase_failed_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_go) begin
      job_r <= '{
          cls: CLS_ERASE,
          op: NOP_ERASE,
          ppa: '{
              channel: beat.channel,
              die: entry_die,
              plane: entry_r[PLANE_W-1:0],
              block: entry[BLOCK_W-1:0],
              page: '0,
              slot: '0
          },
          handle: '0,
          group: '0,
          ctx: SCHED_CTX_W'(sb_r)
      };
    end
  end

  assign o_job_valid = job_valid_r;
  assign o_job = job_r;

  assign o_free_push_valid = state_r == TR_PUSH;
  assign o_free_push = sb_r;

  // Failures wait in a queue with room for every job of the superblock, because completions
  // cannot wait. Each leaves as a report and a log entry together, and the retirement after them.
  logic report_valid;
  logic report_pop;
  logic log_push;
  logic log_room;
  report_entry_t report_in;
  report_entry_t report_head;
  log_entry_t log_in;

  assign erase_failed = i_done_valid && i_done.status != CST_CLEAN &&
      i_done.status != CST_CORRECTED;
  assign retire_push = state_r == TR_RETIRE && report_room;
  assign report_push = erase_failed || retire_push;
  assign report_in = '{retire: retire_push, ppa: retire_push ? '0 : i_done.ppa};

  mft_fifo_ram #(
      .WIDTH($bits(report_entry_t)),
      .DEPTH(NUM_PLANES)
  ) u_report (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(report_push),
      .o_ready(report_room),
      .i_data (report_in),
      .o_valid(report_valid),
      .i_ready(report_pop),
      .o_data (report_head),
      .o_count(),
      .o_empty(reports_empty),
      .o_full ()
  );

  assign o_report_valid = report_valid && (report_head.retire || log_room);
  assign o_report = '{
          retire: report_head.retire,
          sb: sb_r,
          plane: {report_head.ppa.channel, report_head.ppa.die, report_head.ppa.plane},
          erased: report_head.retire && erased_r
      };
  assign report_pop = o_report_valid && i_report_ready;
  assign log_push = report_pop && !report_head.retire;
  assign log_in = '{
          code: LOG_ERASE_FAIL,
          source: SRC_JOURNAL,
          info: 20'(sb_r),
          lba: '0,
          ppa: report_head.ppa
      };

  mft_fifo #(
      .WIDTH($bits(log_entry_t)),
      .DEPTH(2)
  ) u_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(log_push),
      .o_ready(log_room),
      .i_data (log_in),
      .o_valid(o_log_valid),
      .i_ready(i_log_ready),
      .o_data (o_log),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_mem_rd_rsp.tag, i_done};

  // checks
  a_sb_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sb_valid && !o_sb_ready |=> i_sb_valid && $stable(
      i_sb
  ));
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_push |-> beat_room);
  a_read_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_rd_rsp_valid |-> state_r == TR_ERASE && credits_r != CREDIT_W'(BEAT_DEPTH));
  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> state_r == TR_ERASE && jobs_done_r != jobs_sent_r);
  a_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      o_job
  ));
  a_report_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) erase_failed |-> report_room);
  a_report_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_report_valid && !i_report_ready |=> o_report_valid && $stable(
      o_report
  ));
  a_push_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free_push_valid && !i_free_push_ready |=> o_free_push_valid && $stable(
      o_free_push
  ));

endmodule
