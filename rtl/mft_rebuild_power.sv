module mft_rebuild_power
  import mft_pkg::*;
#(
    parameter  int unsigned SCAN_ENTRIES = 16777216,
    parameter  int unsigned SCAN_DEPTH   = 1024,
    parameter  int unsigned ORDER_DEPTH  = 32,
    localparam int unsigned INDEX_W      = $clog2(SCAN_ENTRIES)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // control
    input  logic      i_start,
    input  jpage_t    i_first_page,
    input  jpage_t    i_end_page,
    output logic      o_recovered,
    output logic      o_replayed,
    output seq_t      o_slow,
    output scan_set_t o_scan_set,
    input  logic      i_records_open,
    output logic      o_scanned,
    input  logic      i_order_go,
    output logic      o_done,
    output logic      o_error,
    output logic      o_lost,
    output seq_t      o_seq_restart,

    // page index, page buffer, remap and scan array reads
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,

    // scan array writes
    output logic        o_mem_wr_req_valid,
    input  logic        i_mem_wr_req_ready,
    output mem_wr_req_t o_mem_wr_req,
    input  logic        i_mem_wr_rsp_valid,
    input  mem_wr_rsp_t i_mem_wr_rsp,

    // page reads and read_oob jobs
    output logic        o_job_valid,
    input  logic        i_job_ready,
    output sched_job_t  o_job,
    input  logic        i_done_valid,
    output logic        o_done_ready,
    input  sched_done_t i_done,

    // updates of steps 4 and 6
    output logic       o_xreq_valid,
    input  logic       i_xreq_ready,
    output xlate_req_t o_xreq,
    input  logic       i_xrsp_valid,

    // superblock records of replay
    output logic        o_event_valid,
    input  logic        i_event_ready,
    output logic [63:0] o_event,
    output seq_t        o_event_base,

    // skipped slots
    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log
);
  localparam int unsigned ARRAY_PAGE = 72;
  localparam int unsigned CLEAR_BEATS = SCAN_ENTRIES / 4;
  localparam int unsigned BEATS_W = INDEX_W;
  localparam int unsigned CHUNK_BEATS = CLEAR_BEATS < 256 ? CLEAR_BEATS : 256;
  localparam int unsigned CHUNK_W = $clog2(CHUNK_BEATS);
  localparam int unsigned WRITES_W = 32;
  localparam logic [AXI_ADDR_W-1:0] BEAT_BYTES = AXI_ADDR_W'(AXI_DATA_W / 8);
  localparam logic [AXI_STRB_W-1:0] ENTRY_STRB = AXI_STRB_W'(8'hFF);
  typedef enum logic [2:0] {
    PHASE_IDLE,
    PHASE_HEADER,
    PHASE_REPLAY,
    PHASE_SCAN,
    PHASE_DRAIN,
    PHASE_ORDER,
    PHASE_END
  } phase_e;

  phase_e phase_r;
  seq_t slow_r;
  seq_t head_r;
  scan_set_t scan_set_r;
  logic replay_busy;
  logic replay_error;
  logic replay_lost;
  logic replay_recovered;
  seq_t replay_slow;
  seq_t replay_head;
  scan_set_t replay_scan_set;
  logic replay_rd_valid;
  mem_rd_req_t replay_rd_req;
  logic replay_job_valid;
  sched_job_t replay_job;
  logic replay_done_ready;
  logic replay_xreq_valid;
  xlate_req_t replay_xreq;
  logic order_xreq_valid;
  xlate_req_t order_xreq;
  logic scan_job_valid;
  sched_job_t scan_job;
  logic scan_done_ready;
  logic dealloc_valid;
  logic dealloc_ready;
  lba_t dealloc_lba;
  seq_t dealloc_seq;
  logic replay_active;
  logic recovered_r;
  logic step_started_r;
  logic error_r;
  logic [31:0] array_page_r;
  logic [AXI_ADDR_W-1:0] array_base_r;
  logic unused_bits;

  // writes
  logic [BEATS_W:0] clear_sent_r;
  logic [BEATS_W:0] clear_end_r;
  logic [BEATS_W:0] cleared_r;
  logic [AXI_ADDR_W-1:0] clear_addr_r;
  logic clear_pending;
  logic [BEATS_W:0] entry_beat;
  logic [BEATS_W:0] entry_chunk_end;
  logic entry_cleared;
  logic [WRITES_W-1:0] writes_sent_r;
  logic [WRITES_W-1:0] writes_acked_r;
  logic writes_idle;
  logic drained_r;
  logic write_take;
  logic entry_valid;
  logic entry_ready;
  logic [INDEX_W-1:0] entry_index;
  lba_t entry_lba;
  entry_t entry_new;
  logic any_written_r;
  logic [INDEX_W-1:0] max_index_r;

  // sub-modules
  logic scan_start;
  logic scan_busy;
  logic scan_error;
  logic scan_found;
  seq_t scan_max_seq;
  seq_t found_next_r;
  logic scan_rd_valid;
  mem_rd_req_t scan_rd_req;
  logic scan_dealloc_valid;
  logic scan_dealloc_ready;
  logic order_start;
  logic order_started_r;
  logic order_busy;
  logic order_error;
  logic order_rd_valid;
  mem_rd_req_t order_rd_req;

  // scan array location
  always_ff @(posedge i_clk) begin
    array_page_r <= i_cfg.rebuild_page + ARRAY_PAGE;
    array_base_r <= i_cfg.region_base + {array_page_r[AXI_ADDR_W-13:0], 12'd0};
  end

  // steps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PHASE_IDLE;
      step_started_r <= 1'b0;
    end else begin
      step_started_r <= scan_start || order_start;
      case (phase_r)
        PHASE_IDLE: begin
          if (i_start) begin
            phase_r <= PHASE_HEADER;
          end
        end
        PHASE_HEADER: begin
          if (replay_recovered) begin
            phase_r <= PHASE_REPLAY;
          end else if (!step_started_r && !replay_busy) begin
            phase_r <= PHASE_END;
          end
        end
        // the scan set and S_low may come from the page that was lost, so nothing is scanned
        PHASE_REPLAY: begin
          if (scan_start) begin
            phase_r <= PHASE_SCAN;
          end else if (replay_lost && !replay_busy) begin
            phase_r <= PHASE_END;
          end
        end
        PHASE_SCAN: begin
          if (!step_started_r && !scan_busy) begin
            phase_r <= PHASE_DRAIN;
          end
        end
        PHASE_DRAIN: begin
          if (writes_idle && i_order_go) begin
            phase_r <= any_written_r ? PHASE_ORDER : PHASE_END;
          end
        end
        PHASE_ORDER: begin
          if (!step_started_r && !order_busy && !order_start) begin
            phase_r <= PHASE_END;
          end
        end
        PHASE_END: phase_r <= PHASE_IDLE;
        default:   phase_r <= PHASE_IDLE;
      endcase
    end
  end
  always_ff @(posedge i_clk) begin
    if (replay_recovered) begin
      slow_r <= replay_slow;
      head_r <= replay_head;
      scan_set_r <= replay_scan_set;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recovered_r <= 1'b0;
    end else if (i_start) begin
      recovered_r <= 1'b0;
    end else if (replay_recovered) begin
      recovered_r <= 1'b1;
    end
  end

  // step 4, from the last page header to the last deallocate
  mft_rebuild_replay u_replay (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_start           (i_start),
      .i_first_page      (i_first_page),
      .i_end_page        (i_end_page),
      .o_busy            (replay_busy),
      .o_error           (replay_error),
      .o_lost            (replay_lost),
      .o_recovered       (replay_recovered),
      .o_slow            (replay_slow),
      .o_head            (replay_head),
      .o_scan_set        (replay_scan_set),
      .o_mem_rd_req_valid(replay_rd_valid),
      .i_mem_rd_req_ready(i_mem_rd_req_ready && replay_active),
      .o_mem_rd_req      (replay_rd_req),
      .i_mem_rd_rsp_valid(i_mem_rd_rsp_valid && replay_active),
      .i_mem_rd_rsp      (i_mem_rd_rsp),
      .o_job_valid       (replay_job_valid),
      .i_job_ready       (i_job_ready && replay_active),
      .o_job             (replay_job),
      .i_done_valid      (i_done_valid && replay_active),
      .o_done_ready      (replay_done_ready),
      .i_done            (i_done),
      .o_xreq_valid      (replay_xreq_valid),
      .i_xreq_ready      (i_xreq_ready && i_records_open && replay_active),
      .o_xreq            (replay_xreq),
      .i_xrsp_valid      (i_xrsp_valid && replay_active),
      .o_dealloc_valid   (dealloc_valid),
      .i_dealloc_ready   (dealloc_ready),
      .o_dealloc_lba     (dealloc_lba),
      .o_dealloc_seq     (dealloc_seq),
      .o_event_valid     (o_event_valid),
      .i_event_ready     (i_event_ready),
      .o_event           (o_event),
      .o_event_base      (o_event_base)
  );

  // replay owns the read, job and update ports until it ends
  assign replay_active = phase_r == PHASE_HEADER || phase_r == PHASE_REPLAY;
  assign scan_start = (phase_r == PHASE_REPLAY) && !replay_busy && !scan_busy && !replay_lost;

  assign o_job_valid = replay_active ? replay_job_valid : scan_job_valid;
  assign o_job = replay_active ? replay_job : scan_job;
  assign o_done_ready = replay_active ? replay_done_ready : scan_done_ready;
  // no change is made before the journal has taken the new generation and the held S_low
  assign o_xreq_valid = i_records_open && (replay_active ? replay_xreq_valid : order_xreq_valid);
  assign o_xreq = replay_active ? replay_xreq : order_xreq;
  // one order start in the first cycle of its phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_started_r <= 1'b0;
    end else begin
      order_started_r <= phase_r == PHASE_ORDER;
    end
  end

  assign order_start   = (phase_r == PHASE_ORDER) && !order_started_r;

  // array clearing ahead of the entries, one write a cycle
  assign entry_beat = (BEATS_W + 1)'(entry_index[INDEX_W-1:2]);
  assign entry_chunk_end = {entry_beat[BEATS_W:CHUNK_W] + 1'b1, CHUNK_W'(0)};
  assign entry_cleared = entry_beat < cleared_r;
  assign clear_pending = clear_sent_r != clear_end_r;

  always_comb begin
    o_mem_wr_req_valid = 1'b0;
    o_mem_wr_req = '{
        addr: clear_addr_r,
        data: {AXI_DATA_W{1'b1}},
        strb: {AXI_STRB_W{1'b1}},
        tag: '0
    };
    if (clear_pending) begin
      o_mem_wr_req_valid = 1'b1;
    end else if (entry_valid && entry_cleared) begin
      o_mem_wr_req_valid = 1'b1;
      o_mem_wr_req.addr  = array_base_r + AXI_ADDR_W'({entry_index[INDEX_W-1:2], 5'd0});
      o_mem_wr_req.data  = {(AXI_DATA_W / 64) {entry_new, entry_lba}};
      o_mem_wr_req.strb  = ENTRY_STRB << {entry_index[1:0], 3'd0};
    end
  end

  assign write_take  = o_mem_wr_req_valid && i_mem_wr_req_ready;
  assign entry_ready = !clear_pending && entry_cleared && i_mem_wr_req_ready;
  assign writes_idle = writes_sent_r == writes_acked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_sent_r <= '0;
      clear_end_r <= '0;
      cleared_r <= '0;
      writes_sent_r <= '0;
      writes_acked_r <= '0;
      any_written_r <= 1'b0;
      max_index_r <= '0;
    end else if (i_start) begin
      clear_sent_r <= '0;
      clear_end_r <= '0;
      cleared_r <= '0;
      writes_sent_r <= '0;
      writes_acked_r <= '0;
      any_written_r <= 1'b0;
      max_index_r <= '0;
    end else begin
      if (clear_pending && i_mem_wr_req_ready) begin
        clear_sent_r <= clear_sent_r + 1'b1;
      end
      if (entry_valid && entry_beat >= clear_end_r) begin
        clear_end_r <= entry_chunk_end;
      end
      // an entry may share a beat with a clear still in flight, and the two writes are not
      // ordered, so a beat counts as cleared only once every write sent before has its response
      if (writes_idle) begin
        cleared_r <= clear_sent_r;
      end
      if (write_take) begin
        writes_sent_r <= writes_sent_r + 1'b1;
      end
      if (i_mem_wr_rsp_valid) begin
        writes_acked_r <= writes_acked_r + 1'b1;
      end
      if (entry_valid && entry_ready) begin
        any_written_r <= 1'b1;
        if (!any_written_r || entry_index > max_index_r) begin
          max_index_r <= entry_index;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      clear_addr_r <= array_base_r;
    end else if (clear_pending && i_mem_wr_req_ready) begin
      clear_addr_r <= clear_addr_r + BEAT_BYTES;
    end
  end

  // step 5 and the deallocates of replay
  assign scan_dealloc_valid = (phase_r == PHASE_REPLAY) && dealloc_valid;
  assign dealloc_ready = (phase_r == PHASE_REPLAY) && scan_dealloc_ready;
  mft_rebuild_scan #(
      .SCAN_ENTRIES(SCAN_ENTRIES),
      .SCAN_DEPTH  (SCAN_DEPTH)
  ) u_scan (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_start           (scan_start),
      .i_slow            (slow_r),
      .i_scan_set        (scan_set_r),
      .o_busy            (scan_busy),
      .o_error           (scan_error),
      .o_found           (scan_found),
      .o_max_seq         (scan_max_seq),
      .i_dealloc_valid   (scan_dealloc_valid),
      .o_dealloc_ready   (scan_dealloc_ready),
      .i_dealloc_lba     (dealloc_lba),
      .i_dealloc_seq     (dealloc_seq),
      .o_mem_rd_req_valid(scan_rd_valid),
      .i_mem_rd_req_ready(i_mem_rd_req_ready && phase_r == PHASE_SCAN),
      .o_mem_rd_req      (scan_rd_req),
      .i_mem_rd_rsp_valid(i_mem_rd_rsp_valid && phase_r == PHASE_SCAN),
      .i_mem_rd_rsp      (i_mem_rd_rsp),
      .o_job_valid       (scan_job_valid),
      .i_job_ready       (i_job_ready && !replay_active),
      .o_job             (scan_job),
      .i_done_valid      (i_done_valid && !replay_active),
      .o_done_ready      (scan_done_ready),
      .i_done            (i_done),
      .o_entry_valid     (entry_valid),
      .i_entry_ready     (entry_ready),
      .o_entry_index     (entry_index),
      .o_entry_lba       (entry_lba),
      .o_entry_new       (entry_new),
      .o_log_valid       (o_log_valid),
      .i_log_ready       (i_log_ready),
      .o_log             (o_log)
  );

  // step 6
  mft_rebuild_order #(
      .ORDER_DEPTH(ORDER_DEPTH),
      .BEATS_W    (BEATS_W)
  ) u_order (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (order_start),
      .i_slow            (slow_r),
      .i_base            (array_base_r),
      .i_beats           (BEATS_W'(max_index_r[INDEX_W-1:2]) + 1'b1),
      .o_busy            (order_busy),
      .o_error           (order_error),
      .o_mem_rd_req_valid(order_rd_valid),
      .i_mem_rd_req_ready(i_mem_rd_req_ready && phase_r == PHASE_ORDER),
      .o_mem_rd_req      (order_rd_req),
      .i_mem_rd_rsp_valid(i_mem_rd_rsp_valid && phase_r == PHASE_ORDER),
      .i_mem_rd_rsp      (i_mem_rd_rsp),
      .o_xreq_valid      (order_xreq_valid),
      .i_xreq_ready      (i_xreq_ready && i_records_open && phase_r == PHASE_ORDER),
      .o_xreq            (order_xreq),
      .i_xrsp_valid      (i_xrsp_valid && phase_r == PHASE_ORDER)
  );
  always_comb begin
    o_mem_rd_req_valid = 1'b0;
    o_mem_rd_req = order_rd_req;
    if (replay_active) begin
      o_mem_rd_req_valid = replay_rd_valid;
      o_mem_rd_req = replay_rd_req;
    end else if (phase_r == PHASE_SCAN) begin
      o_mem_rd_req_valid = scan_rd_valid;
      o_mem_rd_req = scan_rd_req;
    end else if (phase_r == PHASE_ORDER) begin
      o_mem_rd_req_valid = order_rd_valid;
    end
  end

  // result
  assign o_recovered = recovered_r;
  assign o_lost = replay_lost;
  assign o_replayed = (phase_r == PHASE_SCAN || phase_r == PHASE_DRAIN || phase_r == PHASE_ORDER
      || phase_r == PHASE_END) && !replay_lost;
  assign o_slow = slow_r;
  assign o_scan_set = scan_set_r;

  always_ff @(posedge i_clk) begin
    found_next_r <= scan_max_seq + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r <= 1'b0;
    end else if (i_start) begin
      error_r <= 1'b0;
    end else if (i_mem_wr_rsp_valid && i_mem_wr_rsp.resp != AXI_RESP_OKAY) begin
      error_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done <= 1'b0;
    end else begin
      o_done <= phase_r == PHASE_END;
    end
  end

  // step 6 waits in the drain for i_order_go, with the restart already known
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drained_r <= 1'b0;
    end else begin
      drained_r <= phase_r == PHASE_DRAIN;
    end
  end

  assign o_scanned = phase_r == PHASE_DRAIN && drained_r && writes_idle;

  always_ff @(posedge i_clk) begin
    if (phase_r == PHASE_DRAIN || phase_r == PHASE_END) begin
      o_seq_restart <= (scan_found && found_next_r > head_r) ? found_next_r : head_r;
    end
    if (phase_r == PHASE_END) begin
      o_error <= error_r || replay_error || scan_error || order_error || !recovered_r;
    end
  end

  assign unused_bits = ^{i_mem_wr_rsp.tag, array_page_r[31:AXI_ADDR_W-12]};

  // checks
  a_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_wr_req_valid && !i_mem_wr_req_ready |=> o_mem_wr_req_valid && $stable(
      o_mem_wr_req
  ));
  a_write_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_wr_rsp_valid |-> !writes_idle);
  a_read_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_rd_rsp_valid |-> replay_active || phase_r == PHASE_SCAN || phase_r == PHASE_ORDER);
  a_replay_ended :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !replay_active |-> !replay_busy);
  a_entry_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      entry_valid |-> phase_r == PHASE_REPLAY || phase_r == PHASE_SCAN);
  a_records_open_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r != PHASE_IDLE && i_records_open |=> i_records_open);
  a_entry_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      entry_valid && entry_ready |-> entry_beat < cleared_r);
  a_clear_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clear_end_r <= (BEATS_W + 1)'(CLEAR_BEATS));
  a_order_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      order_start |-> (BEATS_W + 1)'(max_index_r[INDEX_W-1:2]) < cleared_r);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> phase_r == PHASE_IDLE);

endmodule
