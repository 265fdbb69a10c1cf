module mft_hazard_table_queue
  import mft_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 4,
    localparam int QPTR_W      = $clog2(QUEUE_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_valid,

    input  logic       i_unit_valid,
    output logic       o_unit_ready,
    input  host_unit_t i_unit,

    // issue in order, commit from the third stage, replay from the head on a failure
    output logic       o_pending,
    output host_unit_t o_issue_unit,
    input  logic       i_issue,
    input  logic       i_commit,
    input  logic       i_fail,
    output logic       o_empty
);

  host_unit_t            queue_r         [QUEUE_DEPTH];
  logic       [QPTR_W:0] q_wr_ptr_r;
  logic       [QPTR_W:0] q_head_ptr_r;
  logic       [QPTR_W:0] q_issue_ptr_r;
  logic       [QPTR_W:0] q_issue_ptr_nxt;
  logic       [QPTR_W:0] q_count_nxt;
  logic                  q_ready_r;
  logic                  q_push;

  assign q_push = i_unit_valid && q_ready_r;

  always_comb begin
    q_count_nxt = q_wr_ptr_r - q_head_ptr_r + (QPTR_W + 1)'(q_push) - (QPTR_W + 1)'(i_commit);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_wr_ptr_r    <= '0;
      q_head_ptr_r  <= '0;
      q_issue_ptr_r <= '0;
      q_ready_r     <= 1'b0;
    end else begin
      if (q_push) begin
        q_wr_ptr_r <= q_wr_ptr_r + 1'b1;
      end
      if (i_commit) begin
        q_head_ptr_r <= q_head_ptr_r + 1'b1;
      end
      q_issue_ptr_r <= q_issue_ptr_nxt;
      q_ready_r     <= !i_init_valid && (q_count_nxt < (QPTR_W + 1)'(QUEUE_DEPTH));
    end
  end

  always_ff @(posedge i_clk) begin
    if (q_push) begin
      queue_r[q_wr_ptr_r[QPTR_W-1:0]] <= i_unit;
    end
  end

  always_comb begin
    q_issue_ptr_nxt = q_issue_ptr_r;
    if (i_issue) begin
      q_issue_ptr_nxt = q_issue_ptr_r + 1'b1;
    end
    if (i_fail) begin
      q_issue_ptr_nxt = q_head_ptr_r;
    end
  end

  assign o_unit_ready = q_ready_r;
  assign o_pending = q_issue_ptr_r != q_wr_ptr_r;
  assign o_issue_unit = queue_r[q_issue_ptr_r[QPTR_W-1:0]];
  assign o_empty = q_head_ptr_r == q_wr_ptr_r;

  // checks
  initial begin
    assert (QUEUE_DEPTH == 2 ** QPTR_W)
    else $error("mft_hazard_table_queue: QUEUE_DEPTH must be a power of two");
  end

`ifndef FORMAL
  a_unit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_unit_valid && !o_unit_ready |=> i_unit_valid && $stable(
      i_unit
  ));
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (q_wr_ptr_r - q_head_ptr_r) <= (QPTR_W + 1)'(QUEUE_DEPTH));
  a_issue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (q_issue_ptr_r - q_head_ptr_r) <= (q_wr_ptr_r - q_head_ptr_r));
`endif

endmodule
