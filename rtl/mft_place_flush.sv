module mft_place_flush
  import mft_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_flush_valid,
    output logic o_flush_ready,
    input  tag_t i_flush,
    output logic o_flush_done_valid,
    input  logic i_flush_done_ready,
    output tag_t o_flush_done,

    // journal pages with deallocate or poison records below the flush head
    output logic o_jforce_valid,
    input  logic i_jforce_ready,
    output seq_t o_jforce_seq,

    // sealing of the open host groups
    output logic       o_seal_host,
    input  logic [1:0] i_seal_pending,
    input  seq_t       i_seq_head,
    input  seq_t       i_slow
);

  typedef struct packed {
    tag_t tag;
    seq_t head;
  } flush_wait_t;

  typedef enum logic [1:0] {
    WAIT_SLOW,
    FORCE,
    DONE
  } wait_state_e;

  logic sealing_r;
  tag_t seal_tag_r;
  logic wait_push;
  logic wait_ready;
  logic wait_valid;
  logic wait_pop;
  flush_wait_t wait_head;
  wait_state_e wait_state_r;

  // seal phase
  assign o_flush_ready = !sealing_r && wait_ready;
  assign o_seal_host = i_flush_valid && o_flush_ready;
  assign wait_push = sealing_r && i_seal_pending == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sealing_r <= 1'b0;
    end else if (o_seal_host) begin
      sealing_r <= 1'b1;
    end else if (wait_push) begin
      sealing_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_seal_host) begin
      seal_tag_r <= i_flush;
    end
  end

  mft_fifo #(
      .WIDTH($bits(flush_wait_t)),
      .DEPTH(DEPTH)
  ) u_wait (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(wait_push),
      .o_ready(wait_ready),
      .i_data ({seal_tag_r, i_seq_head}),
      .o_valid(wait_valid),
      .i_ready(wait_pop),
      .o_data (wait_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // wait phase, in acceptance order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_state_r <= WAIT_SLOW;
    end else begin
      case (wait_state_r)
        WAIT_SLOW: if (wait_valid && i_slow >= wait_head.head) wait_state_r <= FORCE;
        FORCE:     if (i_jforce_ready) wait_state_r <= DONE;
        default:   if (i_flush_done_ready) wait_state_r <= WAIT_SLOW;
      endcase
    end
  end

  assign o_jforce_valid = wait_state_r == FORCE;
  assign o_jforce_seq = wait_head.head;
  assign o_flush_done_valid = wait_state_r == DONE;
  assign o_flush_done = wait_head.tag;
  assign wait_pop = o_flush_done_valid && i_flush_done_ready;

  // checks
  a_seal_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_push |-> wait_ready);
  a_head_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_state_r != WAIT_SLOW |-> wait_valid);
  a_flush_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush_valid && !o_flush_ready |=> i_flush_valid && $stable(
      i_flush
  ));
  a_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_flush_done_valid && !i_flush_done_ready |=> o_flush_done_valid && $stable(
      o_flush_done
  ));
  a_force_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_jforce_valid && !i_jforce_ready |=> o_jforce_valid && $stable(
      o_jforce_seq
  ));

endmodule
