module mft_place_report
  import mft_pkg::*;
  import mft_place_pkg::*;
#(
    parameter  int unsigned GROUPS      = NUM_GROUPS,
    parameter  int unsigned DEPTH       = 16,
    localparam int unsigned SLOT_ADDR_W = $clog2(GROUPS * SLOTS_PER_GROUP)
) (
    input logic i_clk,
    input logic i_rst_n,

    // hazard entries written at placement
    input logic                      i_slot_wr_en,
    input logic    [SLOT_ADDR_W-1:0] i_slot_wr_addr,
    input hz_idx_t                   i_slot_wr_hz_idx,

    input  logic        i_job_valid,
    output logic        o_job_ready,
    input  report_job_t i_job,

    output logic        o_seq_report_valid,
    input  logic        i_seq_report_ready,
    output seq_report_t o_seq_report
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  logic job_valid;
  logic job_pop;
  report_job_t job;
  fill_t index_r;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_ready;
  logic issue;
  logic last;
  logic [SLOT_ADDR_W-1:0] rd_addr;
  hz_idx_t rd_data;
  logic stage_valid_r;
  logic stage_dealloc_r;
  hz_idx_t stage_hz_idx_r;
  seq_t stage_seq_r;
  holder_t stage_holder_r;
  seq_report_t out_in;
  mft_fifo #(
      .WIDTH($bits(report_job_t)),
      .DEPTH(DEPTH)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(i_job_valid),
      .o_ready(o_job_ready),
      .i_data (i_job),
      .o_valid(job_valid),
      .i_ready(job_pop),
      .o_data (job),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  mft_ram_1r1w #(
      .WIDTH($bits(hz_idx_t)),
      .DEPTH(GROUPS * SLOTS_PER_GROUP)
  ) u_hz_idx (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (issue && !job.dealloc),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (i_slot_wr_en),
      .i_wr_addr(i_slot_wr_addr),
      .i_wr_data(i_slot_wr_hz_idx)
  );

  // one report a cycle while the output has room for it
  assign issue = job_valid && (out_count + OUT_COUNT_W'(stage_valid_r) < OUT_COUNT_W'(OUT_DEPTH));
  assign last = job.dealloc || index_r == job.count - 1'b1;
  assign job_pop = issue && last;
  assign rd_addr = SLOT_ADDR_W'(job.group) * SLOT_ADDR_W'(SLOTS_PER_GROUP) + SLOT_ADDR_W'(index_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r <= '0;
      stage_valid_r <= 1'b0;
    end else begin
      stage_valid_r <= issue;
      if (job_pop) begin
        index_r <= '0;
      end else if (issue) begin
        index_r <= index_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      stage_dealloc_r <= job.dealloc;
      stage_hz_idx_r <= job.hz_idx;
      stage_seq_r <= job.seq + SEQ_W'(index_r);
      stage_holder_r <= job.holder;
    end
  end

  assign out_in = '{
          hz_idx: stage_dealloc_r ? stage_hz_idx_r : rd_data,
          seq: stage_seq_r,
          holder: stage_holder_r
      };
  mft_fifo #(
      .WIDTH($bits(seq_report_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(stage_valid_r),
      .o_ready(out_ready),
      .i_data (out_in),
      .o_valid(o_seq_report_valid),
      .i_ready(i_seq_report_ready),
      .o_data (o_seq_report),
      .o_count(out_count),
      .o_empty(),
      .o_full ()
  );

  // checks
  a_job_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_valid |-> job.count != '0);
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_valid_r |-> out_ready);
  a_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid && !o_job_ready |=> i_job_valid && $stable(
      i_job
  ));

endmodule
