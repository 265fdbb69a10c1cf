module mft_intake_check
  import mft_pkg::*;
  import mft_intake_pkg::*;
#(
    parameter  int SPLIT_DEPTH   = 8,
    localparam int SPLIT_COUNT_W = $clog2(SPLIT_DEPTH + 1)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_running,
    input mft_cfg_t i_cfg,

    input  logic       i_cmd_valid,
    output logic       o_cmd_ready,
    input  host_desc_t i_cmd,

    // accepted and rejected descriptors
    output logic   o_split_valid,
    input  logic   i_split_pop,
    output split_t o_split,

    output logic o_flush_valid,
    input  logic i_flush_ready,
    output tag_t o_flush,

    output logic    o_reject_valid,
    input  logic    i_reject_pop,
    output reject_t o_reject,

    output logic o_ev_cmd_error,

    // command table read at event admission
    input  logic       i_event_admit,
    input  tag_t       i_event_tag,
    output cmd_entry_t o_cmd_entry,

    // tag state kept with the event pipeline
    input  logic i_progress_wr_en,
    input  tag_t i_progress_tag,
    output logic o_fresh,
    input  logic i_release_fire,
    input  tag_t i_release_tag
);

  // descriptor capture
  logic                 cmd_ready_r;
  logic                 desc_valid_r;
  host_desc_t           desc_r;
  logic       [LBA_W:0] desc_end_r;
  logic                 cmd_fire;
  logic                 release_prev_r;
  tag_t                 release_prev_tag_r;

  assign cmd_fire = i_cmd_valid && o_cmd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_valid_r   <= 1'b0;
      release_prev_r <= 1'b0;
    end else begin
      desc_valid_r   <= cmd_fire;
      release_prev_r <= i_release_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_fire) begin
      desc_r     <= i_cmd;
      desc_end_r <= {1'b0, i_cmd.lba} + (LBA_W + 1)'(i_cmd.count);
    end
    release_prev_tag_r <= i_release_tag;
  end

  // validation in the specified order
  logic [NUM_TAGS-1:0] in_use_r;
  logic [NUM_TAGS-1:0] fresh_r;
  logic                bad_opcode;
  logic                tag_busy;
  logic                bad_count;
  logic                bad_range;
  logic                is_flush;
  logic                accept;
  logic                reject;
  logic [         3:0] reject_status;

  assign is_flush = desc_r.opcode == OPC_FLUSH;
  assign bad_opcode = desc_r.opcode > OPC_FLUSH;
  // a final record taken in the descriptor's own cycle still held the tag
  assign tag_busy = in_use_r[desc_r.tag] || (release_prev_r && release_prev_tag_r == desc_r.tag);
  assign bad_count = !is_flush && desc_r.count == '0;
  assign bad_range = !is_flush && desc_end_r > {1'b0, i_cfg.max_lba};
  assign reject = desc_valid_r && (bad_opcode || tag_busy || bad_count || bad_range);
  assign accept = desc_valid_r && !reject;

  always_comb begin
    if (bad_opcode) begin
      reject_status = HST_BAD_OPCODE;
    end else if (tag_busy) begin
      reject_status = HST_TAG_IN_USE;
    end else if (bad_count) begin
      reject_status = HST_BAD_COUNT;
    end else begin
      reject_status = HST_BAD_RANGE;
    end
  end

  assign o_ev_cmd_error = reject;

  // queues behind validation
  logic                       split_push;
  split_t                     split_in;
  logic   [SPLIT_COUNT_W-1:0] split_count;
  logic                       flush_push;
  logic   [SPLIT_COUNT_W-1:0] flush_count;
  logic   [SPLIT_COUNT_W-1:0] reject_count;
  logic                       unused_split_ready;
  logic                       unused_split_empty;
  logic                       unused_split_full;
  logic                       unused_flush_ready;
  logic                       unused_flush_empty;
  logic                       unused_flush_full;
  logic                       unused_reject_ready;
  logic                       unused_reject_empty;
  logic                       unused_reject_full;

  assign split_push = accept && !is_flush;
  assign flush_push = accept && is_flush;
  assign split_in = '{
          op: desc_r.opcode[1:0],
          fua: desc_r.fua && desc_r.opcode == OPC_WRITE,
          lba: desc_r.lba,
          handle: desc_r.handle,
          tag: desc_r.tag,
          count: desc_r.count
      };

  mft_fifo #(
      .WIDTH($bits(split_t)),
      .DEPTH(SPLIT_DEPTH)
  ) u_split_fifo (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(split_push),
      .o_ready(unused_split_ready),
      .i_data (split_in),
      .o_valid(o_split_valid),
      .i_ready(i_split_pop),
      .o_data (o_split),
      .o_count(split_count),
      .o_empty(unused_split_empty),
      .o_full (unused_split_full)
  );

  mft_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(SPLIT_DEPTH)
  ) u_flush_fifo (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(flush_push),
      .o_ready(unused_flush_ready),
      .i_data (desc_r.tag),
      .o_valid(o_flush_valid),
      .i_ready(i_flush_ready),
      .o_data (o_flush),
      .o_count(flush_count),
      .o_empty(unused_flush_empty),
      .o_full (unused_flush_full)
  );

  mft_fifo #(
      .WIDTH($bits(reject_t)),
      .DEPTH(SPLIT_DEPTH)
  ) u_reject_fifo (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(reject),
      .o_ready(unused_reject_ready),
      .i_data ({desc_r.tag, reject_status}),
      .o_valid(o_reject_valid),
      .i_ready(i_reject_pop),
      .o_data (o_reject),
      .o_count(reject_count),
      .o_empty(unused_reject_empty),
      .o_full (unused_reject_full)
  );

  // the descriptor in validation and the one being taken may both land in one queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_ready_r <= 1'b0;
    end else begin
      cmd_ready_r <= i_running && 32'(split_count) + 3 <= SPLIT_DEPTH &&
          32'(flush_count) + 3 <= SPLIT_DEPTH && 32'(reject_count) + 3 <= SPLIT_DEPTH;
    end
  end

  // the state input gates ready directly, so a stop takes effect in its own cycle
  assign o_cmd_ready = cmd_ready_r && i_running;

  // command table
  mft_ram_1r1w #(
      .WIDTH($bits(cmd_entry_t)),
      .DEPTH(NUM_TAGS)
  ) u_cmd_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (i_event_admit),
      .i_rd_addr(i_event_tag),
      .o_rd_data(o_cmd_entry),
      .i_wr_en  (accept),
      .i_wr_addr(desc_r.tag),
      .i_wr_data({desc_r.opcode[1:0], desc_r.lba, is_flush ? COUNT_W'(1) : desc_r.count})
  );

  // tag state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_use_r <= '0;
      fresh_r  <= '0;
    end else begin
      if (i_release_fire) begin
        in_use_r[i_release_tag] <= 1'b0;
      end
      if (i_progress_wr_en) begin
        fresh_r[i_progress_tag] <= 1'b0;
      end
      if (accept) begin
        in_use_r[desc_r.tag] <= 1'b1;
        fresh_r[desc_r.tag]  <= 1'b1;
      end
    end
  end

  assign o_fresh = fresh_r[i_progress_tag];

  logic unused_bits;

  assign unused_bits = ^{i_cfg, desc_r.reserved_95_80, desc_r.reserved_31_18, desc_r.reserved_7_5};

  // checks
  initial begin
    assert (SPLIT_DEPTH >= 4)
    else $error("mft_intake_check: bad queue sizes");
  end

  a_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd
  ));
  a_ready_only_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_ready |-> i_running);
  a_flush_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_flush_valid && !i_flush_ready |=> o_flush_valid && $stable(
      o_flush
  ));
  a_queues_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!split_push || unused_split_ready) && (!flush_push || unused_flush_ready) &&
      (!reject || unused_reject_ready));
  a_event_for_live_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_progress_wr_en |-> in_use_r[i_progress_tag]);

endmodule
