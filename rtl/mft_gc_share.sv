module mft_gc_share
  import mft_pkg::*;
  import mft_gc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // requests of both contexts
    input  logic        [NUM_CTX-1:0] i_vreq_valid,
    output logic        [NUM_CTX-1:0] o_vreq_ready,
    input  victim_req_t [NUM_CTX-1:0] i_vreq,
    output logic        [NUM_CTX-1:0] o_vrsp_valid,
    input  logic        [NUM_CTX-1:0] i_cmd_valid,
    output logic        [NUM_CTX-1:0] o_cmd_ready,
    input  sb_cmd_t     [NUM_CTX-1:0] i_cmd,
    output logic        [NUM_CTX-1:0] o_cmd_rsp_valid,
    input  logic        [NUM_CTX-1:0] i_blk_valid,
    output logic        [NUM_CTX-1:0] o_blk_ready,
    input  sb_t         [NUM_CTX-1:0] i_blk_sb,
    input  die_id_t     [NUM_CTX-1:0] i_blk_die,
    output logic        [NUM_CTX-1:0] o_blk_rsp_valid,
    input  logic        [NUM_CTX-1:0] i_jbar_valid,
    output logic        [NUM_CTX-1:0] o_jbar_ready,
    output logic        [NUM_CTX-1:0] o_jbar_done,
    input  logic        [NUM_CTX-1:0] i_epoch_req,
    output logic        [NUM_CTX-1:0] o_epoch_ack,

    // victim channel and superblock commands
    output logic        o_victim_req_valid,
    input  logic        i_victim_req_ready,
    output victim_req_t o_victim_req,
    input  logic        i_victim_rsp_valid,
    output logic        o_sb_cmd_valid,
    input  logic        i_sb_cmd_ready,
    output sb_cmd_t     o_sb_cmd,
    input  logic        i_sb_cmd_rsp_valid,

    // block lists
    output logic    o_blk_req_valid,
    input  logic    i_blk_req_ready,
    output sb_t     o_blk_req_sb,
    output die_id_t o_blk_req_die,
    input  logic    i_blk_rsp_valid,

    // journal barriers
    output logic o_jbar_valid,
    input  logic i_jbar_ready,
    input  logic i_jbar_done_valid,
    output logic o_jbar_done_ready,

    // read epochs
    output logic o_epoch_flip,
    input  logic i_epoch_drained
);

  // victim channel and superblock commands, one request at a time each
  mft_gc_request #(
      .WIDTH($bits(victim_req_t))
  ) u_victim_request (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_vreq_valid),
      .o_ready    (o_vreq_ready),
      .i_data     (i_vreq),
      .o_rsp_valid(o_vrsp_valid),
      .o_req_valid(o_victim_req_valid),
      .i_req_ready(i_victim_req_ready),
      .o_req      (o_victim_req),
      .i_rsp_valid(i_victim_rsp_valid)
  );

  mft_gc_request #(
      .WIDTH($bits(sb_cmd_t))
  ) u_command_request (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_cmd_valid),
      .o_ready    (o_cmd_ready),
      .i_data     (i_cmd),
      .o_rsp_valid(o_cmd_rsp_valid),
      .o_req_valid(o_sb_cmd_valid),
      .i_req_ready(i_sb_cmd_ready),
      .o_req      (o_sb_cmd),
      .i_rsp_valid(i_sb_cmd_rsp_valid)
  );

  // block lists, answered in request order
  logic blk_valid_r;
  sb_t blk_sb_r;
  die_id_t blk_die_r;
  logic blk_load;
  logic blk_pick;
  logic blk_order_valid;
  logic blk_order;

  assign blk_pick = !i_blk_valid[CTX_POLICY];
  assign blk_load = (!blk_valid_r || i_blk_req_ready) && i_blk_valid != '0;
  assign o_blk_ready[CTX_POLICY] = blk_load && i_blk_valid[CTX_POLICY];
  assign o_blk_ready[CTX_MAINT] = blk_load && !i_blk_valid[CTX_POLICY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_valid_r <= 1'b0;
    end else if (blk_load) begin
      blk_valid_r <= 1'b1;
    end else if (i_blk_req_ready) begin
      blk_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (blk_load) begin
      blk_sb_r  <= i_blk_sb[blk_pick];
      blk_die_r <= i_blk_die[blk_pick];
    end
  end

  assign o_blk_req_valid = blk_valid_r;
  assign o_blk_req_sb = blk_sb_r;
  assign o_blk_req_die = blk_die_r;

  mft_fifo #(
      .WIDTH(1),
      .DEPTH(4)
  ) u_blk_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(blk_load),
      .o_ready(),
      .i_data (blk_pick),
      .o_valid(blk_order_valid),
      .i_ready(i_blk_rsp_valid),
      .o_data (blk_order),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign o_blk_rsp_valid[CTX_POLICY] = i_blk_rsp_valid && blk_order == 1'(CTX_POLICY);
  assign o_blk_rsp_valid[CTX_MAINT]  = i_blk_rsp_valid && blk_order == 1'(CTX_MAINT);

  // journal barriers, answered in order
  logic jbar_pick;
  logic jbar_load;
  logic jbar_valid_r;
  logic jbar_order_valid;
  logic jbar_order;

  assign jbar_pick = !i_jbar_valid[CTX_POLICY];
  assign jbar_load = (!jbar_valid_r || i_jbar_ready) && i_jbar_valid != '0;
  assign o_jbar_ready[CTX_POLICY] = jbar_load && i_jbar_valid[CTX_POLICY];
  assign o_jbar_ready[CTX_MAINT] = jbar_load && !i_jbar_valid[CTX_POLICY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jbar_valid_r <= 1'b0;
    end else if (jbar_load) begin
      jbar_valid_r <= 1'b1;
    end else if (i_jbar_ready) begin
      jbar_valid_r <= 1'b0;
    end
  end

  assign o_jbar_valid = jbar_valid_r;
  assign o_jbar_done_ready = 1'b1;

  mft_fifo #(
      .WIDTH(1),
      .DEPTH(4)
  ) u_jbar_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(jbar_load),
      .o_ready(),
      .i_data (jbar_pick),
      .o_valid(jbar_order_valid),
      .i_ready(i_jbar_done_valid),
      .o_data (jbar_order),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign o_jbar_done[CTX_POLICY] = i_jbar_done_valid && jbar_order == 1'(CTX_POLICY);
  assign o_jbar_done[CTX_MAINT]  = i_jbar_done_valid && jbar_order == 1'(CTX_MAINT);

  // read epochs: flip in a cycle the old epoch is drained, then wait for the epoch just closed
  typedef enum logic [1:0] {
    E_IDLE,
    E_OLD,
    E_NEW
  } epoch_state_e;

  epoch_state_e epoch_state_r;
  logic [NUM_CTX-1:0] epoch_served_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_state_r  <= E_IDLE;
      epoch_served_r <= '0;
    end else begin
      case (epoch_state_r)
        E_IDLE: begin
          if (i_epoch_req != '0) begin
            epoch_state_r <= E_OLD;
          end
        end
        E_OLD: begin
          if (i_epoch_drained) begin
            epoch_state_r  <= E_NEW;
            epoch_served_r <= i_epoch_req;
          end
        end
        E_NEW: begin
          if (i_epoch_drained) begin
            epoch_state_r <= E_IDLE;
          end
        end
        default: epoch_state_r <= E_IDLE;
      endcase
    end
  end

  assign o_epoch_flip = epoch_state_r == E_OLD && i_epoch_drained;
  assign o_epoch_ack  = (epoch_state_r == E_NEW && i_epoch_drained) ? epoch_served_r : '0;

  // checks
  a_blk_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_blk_rsp_valid |-> blk_order_valid);
  a_jbar_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_jbar_done_valid |-> jbar_order_valid);
  a_flip_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_epoch_flip |-> i_epoch_drained);

endmodule
