// Proof top: every input is free and the first cycle is in reset. Each ordering rule is an
// immediate assertion here.
module hazard_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       in_unit_go,
    input logic [1:0] in_unit_op,
    input logic       in_unit_lba,
    input logic       in_punit_ready,
    input logic       in_xlook_ready,
    input logic       in_xcommit_ready,
    input logic       in_done_ready,
    input logic       in_job_ready,
    input logic       in_holder_ready,
    input logic       in_seq_go,
    input logic       in_seq_idx,
    input logic       in_prog_go,
    input logic       in_prog_idx,
    input logic       in_look_go,
    input logic       in_look_idx,
    input logic [1:0] in_look_kind,
    input logic       in_commit_go,
    input logic       in_commit_idx,
    input logic       in_drop_go,
    input logic       in_drop_idx
);

  logic [7:0] ok;
  logic [1:0] arrivals;
  logic [3:0] updates;
  logic [3:0] unused_marks;
  logic first = 1'b1;

  hazard_harness u_harness (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_unit_go      (in_unit_go),
      .in_unit_op      (in_unit_op),
      .in_unit_lba     (in_unit_lba),
      .in_punit_ready  (in_punit_ready),
      .in_xlook_ready  (in_xlook_ready),
      .in_xcommit_ready(in_xcommit_ready),
      .in_done_ready   (in_done_ready),
      .in_job_ready    (in_job_ready),
      .in_holder_ready (in_holder_ready),
      .in_seq_go       (in_seq_go),
      .in_seq_idx      (in_seq_idx),
      .in_prog_go      (in_prog_go),
      .in_prog_idx     (in_prog_idx),
      .in_look_go      (in_look_go),
      .in_look_idx     (in_look_idx),
      .in_look_kind    (in_look_kind),
      .in_commit_go    (in_commit_go),
      .in_commit_idx   (in_commit_idx),
      .in_drop_go      (in_drop_go),
      .in_drop_idx     (in_drop_idx),
      .o_ok            (ok),
      .o_arrivals      (arrivals),
      .o_updates       (updates),
      .o_cover         (unused_marks)
  );

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first);
  end

  always_ff @(posedge clk) begin
    if (rst_n && !first) begin
      assert (ok[0]);
      assert (ok[1]);
      assert (ok[2]);
      assert (ok[3]);
      assert (ok[4]);
      assert (ok[5]);
      assert (ok[6]);
      assert (ok[7]);
    end
  end

endmodule
