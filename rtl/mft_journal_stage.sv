module mft_journal_stage
  import mft_pkg::*;
  import mft_journal_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // from the format stage
    input  logic                           i_beat_valid,
    input  jbeat_t                         i_beat,
    input  logic                           i_header_valid,
    input  jheader_t                       i_header,
    output logic     [$clog2(DEPTH+1)-1:0] o_beat_count,
    output logic     [$clog2(DEPTH+1)-1:0] o_header_count,

    // sealed pages in page order, once their header write is issued
    output logic     o_sealed_valid,
    output jsealed_t o_sealed,
    output mark_t    o_written,

    // memory writes, client MW_JOURNAL
    output logic        o_mem_wr_req_valid,
    input  logic        i_mem_wr_req_ready,
    output mem_wr_req_t o_mem_wr_req,
    input  logic        i_mem_wr_rsp_valid,
    input  mem_wr_rsp_t i_mem_wr_rsp,

    // error log
    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log
);

  typedef struct packed {
    mark_t    mark;
    jheader_t header;
  } header_entry_t;

  // queues
  mark_t beats_pushed_r;
  logic beat_out_valid;
  logic beat_out_ready;
  jbeat_t beat_out;
  logic header_out_valid;
  logic header_out_ready;
  header_entry_t header_in;
  header_entry_t header_out;

  assign header_in.mark   = beats_pushed_r + mark_t'(i_beat_valid);
  assign header_in.header = i_header;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_pushed_r <= '0;
    end else begin
      beats_pushed_r <= beats_pushed_r + mark_t'(i_beat_valid);
    end
  end

  mft_fifo #(
      .WIDTH($bits(jbeat_t)),
      .DEPTH(DEPTH)
  ) u_beat_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_beat_valid),
      .o_ready(),
      .i_data (i_beat),
      .o_valid(beat_out_valid),
      .i_ready(beat_out_ready),
      .o_data (beat_out),
      .o_count(o_beat_count),
      .o_empty(),
      .o_full ()
  );

  mft_fifo #(
      .WIDTH($bits(header_entry_t)),
      .DEPTH(DEPTH)
  ) u_header_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_header_valid),
      .o_ready(),
      .i_data (header_in),
      .o_valid(header_out_valid),
      .i_ready(header_out_ready),
      .o_data (header_out),
      .o_count(o_header_count),
      .o_empty(),
      .o_full ()
  );

  // writer
  // A header goes out once every beat pushed before it has gone, so the beats of a page always
  // precede its header and the header's write count covers them.
  localparam int unsigned WRITE_SLOTS = AXI_MAX_WRITES;
  localparam int unsigned WRITE_SLOT_W = $clog2(WRITE_SLOTS);

  logic [AXI_ADDR_W-1:0] ring_base_r;
  mark_t beats_issued_r;
  mark_t writes_issued_r;
  mark_t writes_done_r;
  logic header_second_r;
  logic wr_valid_r;
  mem_wr_req_t wr_req_r;
  logic load;
  logic take_header;
  logic take_beat;
  logic [AXI_DATA_W-1:0] header_data;
  logic [RING_W-1:0] load_ring;
  logic [BEAT_W-1:0] load_beat;
  logic [AXI_DATA_W-1:0] load_data;
  logic [AXI_DATA_W/8-1:0] load_strb;

  // Every write takes a slot, named in its tag, that keeps its page, beat and data until it is
  // answered OKAY, because responses return out of order and a failed write is written again.
  // The answered count passes the slots in issue order, each once it is idle, so a page is never
  // staged while a write up to its header is outstanding. A slot is reused only after that.
  logic [WRITE_SLOT_W-1:0] next_slot;
  logic [WRITE_SLOT_W-1:0] done_slot;
  logic [WRITE_SLOTS-1:0] slot_busy_r;
  logic slot_free;
  logic slot_pass;
  logic [WRITE_SLOT_W-1:0] rsp_slot;

  // rewrites of failed writes
  // A fourth failure in a row frees the slot and leaves the beat undefined, so a DRAM that keeps
  // failing cannot hold the journal for good.
  localparam int unsigned REWRITES = 3;

  logic [WRITE_SLOTS-1:0][1:0] slot_rewrites_r;
  logic rsp_rewrite;
  logic rewrite_room;
  logic rewrite_head_valid;
  logic [WRITE_SLOT_W-1:0] rewrite_head;
  logic rewrite_read;
  logic rewrite_valid_r;
  logic [WRITE_SLOT_W-1:0] rewrite_slot_r;
  logic rewrite_load;
  logic [RING_W-1:0] rewrite_ring;
  logic [BEAT_W-1:0] rewrite_beat;
  logic [AXI_DATA_W-1:0] rewrite_data;
  logic [AXI_DATA_W/8-1:0] rewrite_strb;

  assign next_slot = writes_issued_r[WRITE_SLOT_W-1:0];
  assign done_slot = writes_done_r[WRITE_SLOT_W-1:0];
  assign slot_free = next_slot != done_slot || writes_issued_r == writes_done_r;
  assign slot_pass = writes_done_r != writes_issued_r && !slot_busy_r[done_slot];
  assign rsp_slot = i_mem_wr_rsp.tag[WRITE_SLOT_W-1:0];
  assign rsp_rewrite = i_mem_wr_rsp_valid && i_mem_wr_rsp.resp != AXI_RESP_OKAY &&
      slot_rewrites_r[rsp_slot] != 2'(REWRITES);

  always_ff @(posedge i_clk) begin
    ring_base_r <= i_cfg.region_base + {i_cfg.journal_page[AXI_ADDR_W-13:0], 12'h000};
  end

  assign rewrite_load = rewrite_valid_r && (!wr_valid_r || i_mem_wr_req_ready);
  assign load = (!wr_valid_r || i_mem_wr_req_ready) && slot_free && !rewrite_valid_r;
  assign take_header = load && header_out_valid && header_out.mark == beats_issued_r;
  assign take_beat = load && !take_header && beat_out_valid;
  assign header_out_ready = take_header && header_second_r;
  assign beat_out_ready = take_beat;

  always_comb begin
    if (!header_second_r) begin
      header_data = {
        64'(header_out.header.slow),
        64'(header_out.header.base),
        header_out.header.generation,
        header_out.header.page,
        JOURNAL_MAGIC
      };
    end else begin
      header_data = {
        header_out.header.scan, 64'(header_out.header.count), 64'(header_out.header.head)
      };
    end
    load_ring = take_header ? header_out.header.page[RING_W-1:0] : beat_out.ring;
    load_beat = take_header ? BEAT_W'(header_second_r) : beat_out.beat;
    load_data = take_header ? header_data : beat_out.data;
    load_strb = take_header ? '1 : beat_out.strb;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r <= '0;
    end else begin
      if (take_header || take_beat) begin
        slot_busy_r[next_slot] <= 1'b1;
      end
      if (i_mem_wr_rsp_valid && !rsp_rewrite) begin
        slot_busy_r[rsp_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_rewrites_r <= '0;
    end else begin
      if (take_header || take_beat) begin
        slot_rewrites_r[next_slot] <= '0;
      end
      if (rsp_rewrite) begin
        slot_rewrites_r[rsp_slot] <= slot_rewrites_r[rsp_slot] + 1'b1;
      end
    end
  end

  mft_fifo #(
      .WIDTH(WRITE_SLOT_W),
      .DEPTH(WRITE_SLOTS)
  ) u_rewrite_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rsp_rewrite),
      .o_ready(rewrite_room),
      .i_data (rsp_slot),
      .o_valid(rewrite_head_valid),
      .i_ready(rewrite_read),
      .o_data (rewrite_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign rewrite_read = rewrite_head_valid && (!rewrite_valid_r || rewrite_load);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rewrite_valid_r <= 1'b0;
    end else if (rewrite_read) begin
      rewrite_valid_r <= 1'b1;
    end else if (rewrite_load) begin
      rewrite_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rewrite_read) begin
      rewrite_slot_r <= rewrite_head;
    end
  end

  mft_ram_1r1w #(
      .WIDTH(RING_W + BEAT_W + AXI_DATA_W + AXI_DATA_W / 8),
      .DEPTH(WRITE_SLOTS)
  ) u_slot_data (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (rewrite_read),
      .i_rd_addr(rewrite_head),
      .o_rd_data({rewrite_ring, rewrite_beat, rewrite_data, rewrite_strb}),
      .i_wr_en  (take_header || take_beat),
      .i_wr_addr(next_slot),
      .i_wr_data({load_ring, load_beat, load_data, load_strb})
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      header_second_r <= 1'b0;
      beats_issued_r <= '0;
      writes_issued_r <= '0;
      writes_done_r <= '0;
    end else begin
      if (rewrite_load) begin
        wr_valid_r <= 1'b1;
      end else if (load) begin
        wr_valid_r <= take_header || take_beat;
      end else if (i_mem_wr_req_ready) begin
        wr_valid_r <= 1'b0;
      end
      if (take_header) begin
        header_second_r <= !header_second_r;
      end
      beats_issued_r  <= beats_issued_r + mark_t'(take_beat);
      writes_issued_r <= writes_issued_r + mark_t'(take_header || take_beat);
      writes_done_r   <= writes_done_r + mark_t'(slot_pass);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rewrite_load) begin
      wr_req_r.addr <= ring_base_r + AXI_ADDR_W'({rewrite_ring, rewrite_beat, 5'b00000});
      wr_req_r.data <= rewrite_data;
      wr_req_r.strb <= rewrite_strb;
      wr_req_r.tag  <= MEM_TAG_W'(rewrite_slot_r);
    end else if (take_header || take_beat) begin
      wr_req_r.addr <= ring_base_r + AXI_ADDR_W'({load_ring, load_beat, 5'b00000});
      wr_req_r.data <= load_data;
      wr_req_r.strb <= load_strb;
      wr_req_r.tag  <= MEM_TAG_W'(next_slot);
    end
  end

  assign o_mem_wr_req_valid = wr_valid_r;
  assign o_mem_wr_req = wr_req_r;

  // sealed pages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sealed_valid <= 1'b0;
    end else begin
      o_sealed_valid <= header_out_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (header_out_ready) begin
      o_sealed.slow <= header_out.header.slow;
      o_sealed.mark <= writes_issued_r + 1'b1;
    end
  end

  assign o_written = writes_done_r;

  // slot contents, read back with each response
  logic [RING_W+BEAT_W-1:0] slot_rd_data;
  logic rsp_error_r;
  logic [RING_W-1:0] rsp_ring;
  logic [BEAT_W-1:0] rsp_beat;

  mft_ram_1r1w #(
      .WIDTH(RING_W + BEAT_W),
      .DEPTH(WRITE_SLOTS)
  ) u_slots (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (i_mem_wr_rsp_valid),
      .i_rd_addr(rsp_slot),
      .o_rd_data(slot_rd_data),
      .i_wr_en  (take_header || take_beat),
      .i_wr_addr(next_slot),
      .i_wr_data({load_ring, load_beat})
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_error_r <= 1'b0;
    end else begin
      rsp_error_r <= i_mem_wr_rsp_valid && i_mem_wr_rsp.resp != AXI_RESP_OKAY;
    end
  end

  assign {rsp_ring, rsp_beat} = slot_rd_data;

  // error log
  // An error that finds the log queue full is not logged.
  log_entry_t log_in;
  logic [31:0] rsp_addr;

  assign rsp_addr = ring_base_r[31:0] + 32'({rsp_ring, rsp_beat, 5'b00000});

  always_comb begin
    log_in = '0;
    log_in.code = LOG_AXI_ERROR;
    log_in.source = SRC_JOURNAL;
    log_in.info = 20'(rsp_ring[6:0]);
    log_in.ppa = rsp_addr;
  end

  mft_fifo #(
      .WIDTH($bits(log_entry_t)),
      .DEPTH(2)
  ) u_log_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rsp_error_r),
      .o_ready(),
      .i_data (log_in),
      .o_valid(o_log_valid),
      .i_ready(i_log_ready),
      .o_data (o_log),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  logic unused_cfg;
  assign unused_cfg = ^i_cfg;

  // checks
  mark_t writes_open;
  logic [WRITE_SLOT_W-1:0] rsp_age;

  assign writes_open = writes_issued_r - writes_done_r;
  assign rsp_age = rsp_slot - done_slot;

  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> o_beat_count < ($clog2(
      DEPTH + 1
  ))'(DEPTH));
  a_header_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_header_valid |-> o_header_count < ($clog2(
      DEPTH + 1
  ))'(DEPTH));
  a_no_extra_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_wr_rsp_valid |-> writes_done_r != writes_issued_r);
  a_response_of_busy_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_wr_rsp_valid |-> slot_busy_r[rsp_slot]);
  a_response_not_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_wr_rsp_valid |-> mark_t'(rsp_age) < writes_open);
  a_slot_reused_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_header || take_beat |-> !slot_busy_r[next_slot]);
  a_slot_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) writes_open <= mark_t'(WRITE_SLOTS));
  a_rewrite_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_rewrite |-> rewrite_room);
  a_rewrite_of_busy_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rewrite_load |-> slot_busy_r[rewrite_slot_r]);
  a_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_wr_req_valid && !i_mem_wr_req_ready |=> o_mem_wr_req_valid && $stable(
      o_mem_wr_req
  ));

endmodule
