module mft_intake_done
  import mft_pkg::*;
  import mft_intake_pkg::*;
#(
    parameter int CPL_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic      o_cpl_valid,
    input  logic      i_cpl_ready,
    output host_cpl_t o_cpl,

    input  logic i_flush_done_valid,
    output logic o_flush_done_ready,
    input  tag_t i_flush_done,

    input  logic       i_ack_valid,
    output logic       o_ack_ready,
    input  unit_done_t i_ack,

    input  logic       i_hz_done_valid,
    output logic       o_hz_done_ready,
    input  unit_done_t i_hz_done,

    input  logic        i_read_done_valid,
    output logic        o_read_done_ready,
    input  sched_done_t i_read_done,

    output logic o_read_retire_valid,
    output logic o_read_retire,

    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log,

    // rejected descriptors
    input  logic    i_reject_valid,
    output logic    o_reject_pop,
    input  reject_t i_reject,

    // command table and tag state
    output logic       o_event_admit,
    output tag_t       o_event_tag,
    input  cmd_entry_t i_cmd_entry,
    output logic       o_progress_wr_en,
    output tag_t       o_progress_tag,
    input  logic       i_fresh,
    output logic       o_release_fire,
    output tag_t       o_release_tag
);

  localparam int CPL_PTR_W = $clog2(CPL_DEPTH);
  localparam int IN_DEPTH = 2;
  localparam int LOG_DEPTH = 4;
  localparam int NUM_SRC = 5;
  localparam int SRC_REJECT = 0;
  localparam int SRC_FLUSH = 1;
  localparam int SRC_ACK = 2;
  localparam int SRC_HZ_DONE = 3;
  localparam int SRC_READ = 4;

  typedef struct packed {
    logic [COUNT_W-1:0] done;
    logic               media_error;
    logic               internal_error;
  } progress_t;

  typedef struct packed {
    host_cpl_t record;
    logic      release_tag;
  } cpl_entry_t;

  cmd_entry_t cmd_rd_data;
  logic       event_admit;
  tag_t       event_tag;

  assign cmd_rd_data = i_cmd_entry;

  // completion events
  logic                      flush_done_valid;
  tag_t                      flush_done_head;
  logic                      ack_valid;
  unit_done_t                ack_head;
  logic                      hz_done_valid;
  unit_done_t                hz_done_head;
  logic                      read_valid;
  sched_done_t               read_head;
  logic        [NUM_SRC-1:0] src_pop;
  logic        [        1:0] unused_in_count  [4];
  logic        [        3:0] unused_in_empty;
  logic        [        3:0] unused_in_full;

  mft_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(IN_DEPTH)
  ) u_flush_done_in (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(i_flush_done_valid),
      .o_ready(o_flush_done_ready),
      .i_data (i_flush_done),
      .o_valid(flush_done_valid),
      .i_ready(src_pop[SRC_FLUSH]),
      .o_data (flush_done_head),
      .o_count(unused_in_count[0]),
      .o_empty(unused_in_empty[0]),
      .o_full (unused_in_full[0])
  );

  mft_fifo #(
      .WIDTH($bits(unit_done_t)),
      .DEPTH(IN_DEPTH)
  ) u_ack_in (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(i_ack_valid),
      .o_ready(o_ack_ready),
      .i_data (i_ack),
      .o_valid(ack_valid),
      .i_ready(src_pop[SRC_ACK]),
      .o_data (ack_head),
      .o_count(unused_in_count[1]),
      .o_empty(unused_in_empty[1]),
      .o_full (unused_in_full[1])
  );

  mft_fifo #(
      .WIDTH($bits(unit_done_t)),
      .DEPTH(IN_DEPTH)
  ) u_hz_done_in (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(i_hz_done_valid),
      .o_ready(o_hz_done_ready),
      .i_data (i_hz_done),
      .o_valid(hz_done_valid),
      .i_ready(src_pop[SRC_HZ_DONE]),
      .o_data (hz_done_head),
      .o_count(unused_in_count[2]),
      .o_empty(unused_in_empty[2]),
      .o_full (unused_in_full[2])
  );

  mft_fifo #(
      .WIDTH($bits(sched_done_t)),
      .DEPTH(IN_DEPTH)
  ) u_read_in (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(i_read_done_valid),
      .o_ready(o_read_done_ready),
      .i_data (i_read_done),
      .o_valid(read_valid),
      .i_ready(src_pop[SRC_READ]),
      .o_data (read_head),
      .o_count(unused_in_count[3]),
      .o_empty(unused_in_empty[3]),
      .o_full (unused_in_full[3])
  );

  // admission needs room for two records and a log entry behind the event in flight
  logic [CPL_PTR_W:0] cpl_count_r;
  logic [$clog2(LOG_DEPTH+1)-1:0] log_count;
  logic room;
  logic log_room;
  logic [NUM_SRC-1:0] src_req;
  logic [NUM_SRC-1:0] src_gnt;
  logic [$clog2(NUM_SRC)-1:0] unused_gnt_idx;

  assign room = 32'(cpl_count_r) + 4 <= CPL_DEPTH;
  assign log_room = 32'(log_count) + 2 <= LOG_DEPTH;
  assign src_req = {
    read_valid && room && log_room,
    hz_done_valid && room,
    ack_valid && room,
    flush_done_valid && room,
    i_reject_valid && room
  };

  mft_rr_arb #(
      .N(NUM_SRC)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (src_req),
      .i_advance(1'b1),
      .o_gnt    (src_gnt),
      .o_gnt_idx(unused_gnt_idx)
  );

  assign src_pop = src_gnt;
  assign o_reject_pop = src_gnt[SRC_REJECT];
  assign event_admit = src_gnt != '0;

  // read checks start at admission: OOB CRC and the command start the OOB implies
  read_ctx_t        read_ctx;
  logic      [31:0] oob_crc;
  logic             read_clean;

  assign read_ctx   = read_ctx_t'(read_head.ctx);
  assign read_clean = read_head.status == CST_CLEAN || read_head.status == CST_CORRECTED;

  mft_crc32c #(
      .BYTES(OOB_CRC_BYTES)
  ) u_crc (
      .i_data(read_head.oob[8*OOB_CRC_BYTES-1:0]),
      .o_crc (oob_crc)
  );

  typedef struct packed {
    logic               valid;
    logic [2:0]         src;
    tag_t               tag;
    logic [COUNT_W-1:0] offset;
    logic [3:0]         status;
    logic               read_ok;
    logic [31:0]        crc;
    logic [31:0]        crc_expected;
    logic               uncorrectable;
    lba_t               oob_start;
    logic               epoch;
    ppa_t               ppa;
  } event_t;

  event_t ev_r;
  event_t ev_in;

  always_comb begin
    ev_in = '0;
    ev_in.valid = event_admit;
    ev_in.crc = oob_crc;
    ev_in.crc_expected = read_head.oob.crc;
    ev_in.read_ok = read_clean;
    ev_in.uncorrectable = !read_clean;
    ev_in.oob_start = read_head.oob.lba - lba_t'(read_ctx.offset);
    ev_in.epoch = read_ctx.read_epoch;
    ev_in.ppa = read_head.ppa;
    ev_in.status = HST_OK;
    if (src_gnt[SRC_REJECT]) begin
      ev_in.src = 3'(SRC_REJECT);
      ev_in.tag = i_reject.tag;
      ev_in.status = i_reject.status;
    end else if (src_gnt[SRC_FLUSH]) begin
      ev_in.src = 3'(SRC_FLUSH);
      ev_in.tag = flush_done_head;
    end else if (src_gnt[SRC_ACK]) begin
      ev_in.src = 3'(SRC_ACK);
      ev_in.tag = ack_head.tag;
      ev_in.offset = ack_head.offset;
    end else if (src_gnt[SRC_HZ_DONE]) begin
      ev_in.src = 3'(SRC_HZ_DONE);
      ev_in.tag = hz_done_head.tag;
      ev_in.offset = hz_done_head.offset;
      ev_in.status = hz_done_head.status;
    end else begin
      ev_in.src = 3'(SRC_READ);
      ev_in.tag = read_ctx.tag;
      ev_in.offset = read_ctx.offset;
    end
  end

  assign event_tag = ev_in.tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_r.valid <= 1'b0;
    end else begin
      ev_r.valid <= ev_in.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    ev_r.src           <= ev_in.src;
    ev_r.tag           <= ev_in.tag;
    ev_r.offset        <= ev_in.offset;
    ev_r.status        <= ev_in.status;
    ev_r.read_ok       <= ev_in.read_ok;
    ev_r.crc           <= ev_in.crc;
    ev_r.crc_expected  <= ev_in.crc_expected;
    ev_r.uncorrectable <= ev_in.uncorrectable;
    ev_r.oob_start     <= ev_in.oob_start;
    ev_r.epoch         <= ev_in.epoch;
    ev_r.ppa           <= ev_in.ppa;
  end

  // unit counts per command, with the write of the previous event forwarded
  progress_t progress_rd_data;
  progress_t progress;
  progress_t progress_next;
  logic      progress_wr_en;
  logic      last_wr_r;
  tag_t      last_wr_tag_r;
  progress_t last_wr_data_r;

  mft_ram_1r1w #(
      .WIDTH($bits(progress_t)),
      .DEPTH(NUM_TAGS)
  ) u_progress_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (event_admit),
      .i_rd_addr(event_tag),
      .o_rd_data(progress_rd_data),
      .i_wr_en  (progress_wr_en),
      .i_wr_addr(ev_r.tag),
      .i_wr_data(progress_next)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_wr_r <= 1'b0;
    end else begin
      last_wr_r <= progress_wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    last_wr_tag_r  <= ev_r.tag;
    last_wr_data_r <= progress_next;
  end

  always_comb begin
    progress = progress_rd_data;
    if (last_wr_r && last_wr_tag_r == ev_r.tag) begin
      progress = last_wr_data_r;
    end
    if (i_fresh) begin
      progress = '0;
    end
  end

  // decision
  logic       is_reject;
  logic       unit_record;
  logic [3:0] unit_status;
  logic       final_record;
  logic       media_error;
  logic       internal_error;
  logic       read_event;
  logic       read_bad;
  logic       lba_ok;
  logic       crc_ok;

  assign is_reject = ev_r.src == 3'(SRC_REJECT);
  assign read_event = ev_r.src == 3'(SRC_READ);
  assign lba_ok = ev_r.oob_start == cmd_rd_data.lba;
  assign crc_ok = ev_r.crc == ev_r.crc_expected;
  assign read_bad = read_event && !(ev_r.read_ok && crc_ok && lba_ok);

  always_comb begin
    unit_record = 1'b0;
    unit_status = HST_OK;
    media_error = 1'b0;
    internal_error = 1'b0;
    if (read_bad) begin
      unit_record = 1'b1;
      unit_status = HST_MEDIA_ERROR;
      media_error = 1'b1;
    end else if (ev_r.src == 3'(SRC_HZ_DONE) && ev_r.status != HST_OK) begin
      unit_record = 1'b1;
      unit_status = ev_r.status;
      media_error = ev_r.status == HST_MEDIA_ERROR;
      internal_error = ev_r.status == HST_INTERNAL_ERROR;
    end
    progress_next.done = progress.done + 1'b1;
    progress_next.media_error = progress.media_error || media_error;
    progress_next.internal_error = progress.internal_error || internal_error;
    progress_wr_en = ev_r.valid && !is_reject;
    final_record = ev_r.valid && (is_reject || progress_next.done == cmd_rd_data.count);
  end

  // completion records, two pushes and one pop a cycle
  cpl_entry_t cpl_r[CPL_DEPTH];
  logic [CPL_PTR_W-1:0] cpl_wr_r;
  logic [CPL_PTR_W-1:0] cpl_rd_r;
  cpl_entry_t first_in;
  cpl_entry_t second_in;
  logic [1:0] cpl_pushes;
  logic cpl_pop;
  logic [3:0] final_status;

  always_comb begin
    final_status = HST_OK;
    if (is_reject) begin
      final_status = ev_r.status;
    end else if (cmd_rd_data.op == OPC_READ[1:0] && progress_next.internal_error) begin
      final_status = HST_INTERNAL_ERROR;
    end else if (cmd_rd_data.op == OPC_READ[1:0] && progress_next.media_error) begin
      final_status = HST_MEDIA_ERROR;
    end
  end

  always_comb begin
    first_in = '0;
    second_in = '0;
    first_in.record.tag = ev_r.tag;
    second_in.record.tag = ev_r.tag;
    second_in.record.final_record = 1'b1;
    second_in.record.status = final_status;
    second_in.release_tag = !is_reject;
    if (ev_r.valid && unit_record) begin
      first_in.record.offset = ev_r.offset;
      first_in.record.status = unit_status;
      cpl_pushes = final_record ? 2'd2 : 2'd1;
    end else begin
      first_in   = second_in;
      cpl_pushes = final_record ? 2'd1 : 2'd0;
    end
  end

  assign cpl_pop = o_cpl_valid && i_cpl_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_wr_r    <= '0;
      cpl_rd_r    <= '0;
      cpl_count_r <= '0;
    end else begin
      cpl_wr_r    <= cpl_wr_r + CPL_PTR_W'(cpl_pushes);
      cpl_rd_r    <= cpl_rd_r + CPL_PTR_W'(cpl_pop);
      cpl_count_r <= cpl_count_r + (CPL_PTR_W + 1)'(cpl_pushes) - (CPL_PTR_W + 1)'(cpl_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (cpl_pushes != 2'd0) begin
      cpl_r[cpl_wr_r] <= first_in;
    end
    if (cpl_pushes == 2'd2) begin
      cpl_r[cpl_wr_r+1'b1] <= second_in;
    end
  end

  assign o_cpl_valid = cpl_count_r != '0;
  assign o_cpl = cpl_r[cpl_rd_r].record;
  assign o_release_fire = cpl_pop && cpl_r[cpl_rd_r].release_tag;
  assign o_release_tag = cpl_r[cpl_rd_r].record.tag;

  // read retire and error log
  log_entry_t log_in;
  logic       log_push;
  logic       unused_log_ready;
  logic       unused_log_empty;
  logic       unused_log_full;

  assign log_push = ev_r.valid && read_bad;

  always_comb begin
    log_in = '0;
    log_in.code = ev_r.uncorrectable ? LOG_UNCORRECTABLE_READ : LOG_BAD_OOB;
    log_in.source = SRC_INTAKE;
    log_in.info = {ev_r.tag, ev_r.offset[9:0]};
    log_in.lba = cmd_rd_data.lba + lba_t'(ev_r.offset);
    log_in.ppa = ev_r.ppa;
  end

  mft_fifo #(
      .WIDTH($bits(log_entry_t)),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(log_push),
      .o_ready(unused_log_ready),
      .i_data (log_in),
      .o_valid(o_log_valid),
      .i_ready(i_log_ready),
      .o_data (o_log),
      .o_count(log_count),
      .o_empty(unused_log_empty),
      .o_full (unused_log_full)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_read_retire_valid <= 1'b0;
      o_read_retire       <= 1'b0;
    end else begin
      o_read_retire_valid <= ev_r.valid && read_event;
      o_read_retire       <= ev_r.epoch;
    end
  end

  assign o_event_admit = event_admit;
  assign o_event_tag = event_tag;
  assign o_progress_wr_en = progress_wr_en;
  assign o_progress_tag = ev_r.tag;

  logic unused_bits;

  assign unused_bits = ^{
    read_head.bucket,
    read_head.plane_mask,
    read_head.oob.seq,
    read_head.oob.stream,
    read_head.oob.kind,
    read_head.oob.reserved,
    read_ctx.reserved,
    ack_head.status,
    ev_r.offset[COUNT_W-1:10]
  };

  // checks
  initial begin
    assert (CPL_DEPTH == 2 ** CPL_PTR_W && CPL_DEPTH >= 4)
    else $error("mft_intake_done: bad queue sizes");
  end

  a_cpl_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cpl_valid && !i_cpl_ready |=> o_cpl_valid && $stable(
      o_cpl
  ));
  a_log_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_log_valid && !i_log_ready |=> o_log_valid && $stable(
      o_log
  ));
  a_log_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !log_push || unused_log_ready);
  a_cpl_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(cpl_count_r) <= CPL_DEPTH);
  a_no_extra_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_r.valid && !is_reject |-> progress.done < cmd_rd_data.count);
  // only a read unit can meet a failed mapping read
  a_internal_error_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_r.valid && internal_error |-> cmd_rd_data.op == OPC_READ[1:0]);

endmodule
