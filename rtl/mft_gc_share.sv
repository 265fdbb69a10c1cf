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

  // victim channel, one request at a time
  logic vreq_busy_r;
  logic vreq_valid_r;
  logic vreq_owner_r;
  victim_req_t vreq_r;
  logic vreq_pick;

  assign vreq_pick = !i_vreq_valid[CTX_POLICY];
  assign o_vreq_ready[CTX_POLICY] = !vreq_busy_r && i_vreq_valid[CTX_POLICY];
  assign o_vreq_ready[CTX_MAINT] = !vreq_busy_r && !i_vreq_valid[CTX_POLICY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vreq_busy_r  <= 1'b0;
      vreq_valid_r <= 1'b0;
      vreq_owner_r <= 1'b0;
    end else begin
      if (!vreq_busy_r && i_vreq_valid != '0) begin
        vreq_busy_r  <= 1'b1;
        vreq_valid_r <= 1'b1;
        vreq_owner_r <= vreq_pick;
      end else begin
        if (i_victim_req_ready) begin
          vreq_valid_r <= 1'b0;
        end
        if (i_victim_rsp_valid) begin
          vreq_busy_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!vreq_busy_r && i_vreq_valid != '0) begin
      vreq_r <= i_vreq[vreq_pick];
    end
  end

  assign o_victim_req_valid = vreq_valid_r;
  assign o_victim_req = vreq_r;
  assign o_vrsp_valid[CTX_POLICY] = i_victim_rsp_valid && vreq_owner_r == 1'(CTX_POLICY);
  assign o_vrsp_valid[CTX_MAINT] = i_victim_rsp_valid && vreq_owner_r == 1'(CTX_MAINT);

  // superblock commands, one at a time
  logic cmd_busy_r;
  logic cmd_valid_r;
  logic cmd_owner_r;
  sb_cmd_t cmd_r;
  logic cmd_pick;

  assign cmd_pick = !i_cmd_valid[CTX_POLICY];
  assign o_cmd_ready[CTX_POLICY] = !cmd_busy_r && i_cmd_valid[CTX_POLICY];
  assign o_cmd_ready[CTX_MAINT] = !cmd_busy_r && !i_cmd_valid[CTX_POLICY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_busy_r  <= 1'b0;
      cmd_valid_r <= 1'b0;
      cmd_owner_r <= 1'b0;
    end else begin
      if (!cmd_busy_r && i_cmd_valid != '0) begin
        cmd_busy_r  <= 1'b1;
        cmd_valid_r <= 1'b1;
        cmd_owner_r <= cmd_pick;
      end else begin
        if (i_sb_cmd_ready) begin
          cmd_valid_r <= 1'b0;
        end
        if (i_sb_cmd_rsp_valid) begin
          cmd_busy_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!cmd_busy_r && i_cmd_valid != '0) begin
      cmd_r <= i_cmd[cmd_pick];
    end
  end

  assign o_sb_cmd_valid = cmd_valid_r;
  assign o_sb_cmd = cmd_r;
  assign o_cmd_rsp_valid[CTX_POLICY] = i_sb_cmd_rsp_valid && cmd_owner_r == 1'(CTX_POLICY);
  assign o_cmd_rsp_valid[CTX_MAINT] = i_sb_cmd_rsp_valid && cmd_owner_r == 1'(CTX_MAINT);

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

  // read epochs: wait for the old epoch, flip, wait for the epoch just closed
  typedef enum logic [1:0] {
    E_IDLE,
    E_OLD,
    E_FLIP,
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
            epoch_state_r  <= E_FLIP;
            epoch_served_r <= i_epoch_req;
          end
        end
        E_FLIP:  epoch_state_r <= E_NEW;
        E_NEW: begin
          if (i_epoch_drained) begin
            epoch_state_r <= E_IDLE;
          end
        end
        default: epoch_state_r <= E_IDLE;
      endcase
    end
  end

  assign o_epoch_flip = epoch_state_r == E_FLIP;
  assign o_epoch_ack  = (epoch_state_r == E_NEW && i_epoch_drained) ? epoch_served_r : '0;

  // checks
  a_vrsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_victim_rsp_valid |-> vreq_busy_r);
  a_cmd_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sb_cmd_rsp_valid |-> cmd_busy_r);
  a_blk_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_blk_rsp_valid |-> blk_order_valid);
  a_jbar_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_jbar_done_valid |-> jbar_order_valid);
  a_flip_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_epoch_flip |-> $past(i_epoch_drained));
  a_victim_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_victim_req_valid && !i_victim_req_ready |=> o_victim_req_valid && $stable(
      o_victim_req
  ));
  a_sb_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sb_cmd_valid && !i_sb_cmd_ready |=> o_sb_cmd_valid && $stable(
      o_sb_cmd
  ));

endmodule
