module mft_blkmgr_select
  import mft_pkg::*;
#(
    parameter  int unsigned LEAVES       = NUM_SUPERBLOCKS,
    localparam int unsigned LEAF_W       = $clog2(LEAVES),
    localparam int unsigned ROOT_LATENCY = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // policy and age clock
    input logic i_policy,
    input seq_t i_seq_head,

    // leaf updates
    input  logic         i_upd_valid,
    output logic         o_upd_ready,
    input  select_leaf_t i_upd,

    // roots
    output logic                o_victim_valid,
    output sb_t                 o_victim_sb,
    output logic                o_wear_valid,
    output sb_t                 o_wear_sb,
    output logic [ERASES_W-1:0] o_wear_erases
);

  localparam int unsigned SCORE_STAGES = 4;
  localparam int unsigned TREE_STAGES = LEAF_W + 1;

  typedef logic [LEAF_W-1:0] leaf_t;

  // score inputs kept per leaf for rescoring
  typedef struct packed {
    logic                member;
    slots_t              valid;
    slots_t              capacity;
    seq_t                close_stamp;
    logic [ERASES_W-1:0] erases;
  } leaf_copy_t;

  function automatic select_leaf_t leaf_of(input sb_t sb, input leaf_copy_t copy);
    select_leaf_t leaf;
    leaf.sb          = sb;
    leaf.member      = copy.member;
    leaf.valid       = copy.valid;
    leaf.capacity    = copy.capacity;
    leaf.close_stamp = copy.close_stamp;
    leaf.erases      = copy.erases;
    return leaf;
  endfunction

  // clearing sweep
  logic  clear_r;
  leaf_t clear_leaf_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r      <= 1'b1;
      clear_leaf_r <= '0;
    end else if (clear_r) begin
      clear_leaf_r <= clear_leaf_r + 1'b1;
      if (32'(clear_leaf_r) == LEAVES - 1) begin
        clear_r <= 1'b0;
      end
    end
  end

  assign o_upd_ready = !clear_r;

  // rescore pointer
  logic       take;
  logic       rescore;
  leaf_t      rescore_leaf_r;
  leaf_t      rescore_leaf_nxt;
  leaf_copy_t copy_rd_data;

  assign take    = i_upd_valid && o_upd_ready;
  assign rescore = !clear_r && !take;

  always_comb begin
    rescore_leaf_nxt = rescore_leaf_r;
    if (rescore) begin
      rescore_leaf_nxt = (32'(rescore_leaf_r) == LEAVES - 1) ? '0 : rescore_leaf_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rescore_leaf_r <= '0;
    end else begin
      rescore_leaf_r <= rescore_leaf_nxt;
    end
  end

  // entry of the scoring pipeline
  logic       entry_valid_r;
  logic       entry_clear_r;
  logic       entry_write_r;
  logic       entry_policy_r;
  seq_t       entry_seq_head_r;
  sb_t        entry_sb_r;
  leaf_copy_t entry_copy_r;
  sb_t        entry_sb;
  leaf_copy_t entry_copy;
  logic       copy_forward;

  // The copy read for a rescore was issued in the previous cycle and misses a write of that
  // cycle to the same leaf, so the rescore takes the fields from the entry register instead.
  assign copy_forward = entry_write_r && entry_sb_r == sb_t'(rescore_leaf_r);

  always_comb begin
    entry_sb   = sb_t'(rescore_leaf_r);
    entry_copy = copy_forward ? entry_copy_r : copy_rd_data;
    if (clear_r) begin
      entry_sb   = sb_t'(clear_leaf_r);
      entry_copy = '0;
    end else if (take) begin
      entry_sb               = i_upd.sb;
      entry_copy.member      = i_upd.member;
      entry_copy.valid       = i_upd.valid;
      entry_copy.capacity    = i_upd.capacity;
      entry_copy.close_stamp = i_upd.close_stamp;
      entry_copy.erases      = i_upd.erases;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= 1'b0;
      entry_write_r <= 1'b0;
    end else begin
      entry_valid_r <= 1'b1;
      entry_write_r <= !rescore;
    end
  end

  always_ff @(posedge i_clk) begin
    entry_clear_r    <= clear_r;
    entry_policy_r   <= i_policy;
    entry_seq_head_r <= i_seq_head;
    entry_sb_r       <= entry_sb;
    entry_copy_r     <= entry_copy;
  end

  // leaf copies
  mft_blkmgr_select_store #(
      .WIDTH($bits(leaf_copy_t)),
      .DEPTH(LEAVES)
  ) u_copies (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (1'b1),
      .i_rd_addr(rescore_leaf_nxt),
      .o_rd_data(copy_rd_data),
      .i_wr_en  (!rescore),
      .i_wr_addr(entry_sb[LEAF_W-1:0]),
      .i_wr_data(entry_copy)
  );

  // scoring
  logic                      scored_valid;
  logic                      scored_clear;
  leaf_t                     scored_leaf;
  logic                      scored_member;
  logic  [COUNT_SLOTS_W-1:0] scored_victim_key;
  logic  [     ERASES_W-1:0] scored_wear_key;

  mft_blkmgr_select_score #(
      .LEAVES(LEAVES)
  ) u_score (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (entry_valid_r),
      .i_clear     (entry_clear_r),
      .i_policy    (entry_policy_r),
      .i_seq_head  (entry_seq_head_r),
      .i_leaf      (leaf_of(entry_sb_r, entry_copy_r)),
      .o_valid     (scored_valid),
      .o_clear     (scored_clear),
      .o_leaf      (scored_leaf),
      .o_member    (scored_member),
      .o_victim_key(scored_victim_key),
      .o_wear_key  (scored_wear_key)
  );

  // tournament
  leaf_t victim_leaf;
  leaf_t wear_leaf;

  mft_blkmgr_select_tree #(
      .LEAVES(LEAVES)
  ) u_tree (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (scored_valid),
      .i_clear       (scored_clear),
      .i_leaf        (scored_leaf),
      .i_member      (scored_member),
      .i_victim_key  (scored_victim_key),
      .i_wear_key    (scored_wear_key),
      .o_victim_valid(o_victim_valid),
      .o_victim_leaf (victim_leaf),
      .o_wear_valid  (o_wear_valid),
      .o_wear_leaf   (wear_leaf),
      .o_wear_key    (o_wear_erases)
  );

  assign o_victim_sb = sb_t'(victim_leaf);
  assign o_wear_sb   = sb_t'(wear_leaf);

  // checks
  initial begin
    assert (LEAVES >= 2 && LEAVES <= NUM_SUPERBLOCKS)
    else $error("mft_blkmgr_select: LEAVES must lie between 2 and the superblock count");
    assert (1 + SCORE_STAGES + TREE_STAGES <= ROOT_LATENCY)
    else $error("mft_blkmgr_select: the pipeline is longer than ROOT_LATENCY");
  end

  a_update_leaf_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> 32'(i_upd.sb) < LEAVES);
  a_update_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid && !o_upd_ready |=> i_upd_valid && $stable(
      i_upd
  ));

`ifndef SYNTHESIS
  // membership model of the taken updates
  int unsigned                reset_cycles_r;
  int unsigned                quiet_cycles_r;
  int unsigned                members_r;
  logic                       member_model   [LEAVES];
  logic        [ERASES_W-1:0] erases_model   [LEAVES];
  leaf_t                      upd_leaf;

  assign upd_leaf = i_upd.sb[LEAF_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_cycles_r <= 0;
      quiet_cycles_r <= ROOT_LATENCY;
      members_r      <= 0;
      for (int i = 0; i < LEAVES; i++) begin
        member_model[i] <= 1'b0;
        erases_model[i] <= '0;
      end
    end else begin
      if (reset_cycles_r < LEAVES) begin
        reset_cycles_r <= reset_cycles_r + 1;
      end
      if (take) begin
        quiet_cycles_r         <= 0;
        members_r              <= members_r + 32'(i_upd.member) - 32'(member_model[upd_leaf]);
        member_model[upd_leaf] <= i_upd.member;
        erases_model[upd_leaf] <= i_upd.erases;
      end else if (quiet_cycles_r < ROOT_LATENCY) begin
        quiet_cycles_r <= quiet_cycles_r + 1;
      end
    end
  end

  logic settled;

  assign settled = quiet_cycles_r >= ROOT_LATENCY;

  a_ready_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_upd_ready == (reset_cycles_r >= LEAVES));
  a_victim_root_exists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      settled |-> o_victim_valid == (members_r != 0));
  a_wear_root_exists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      settled |-> o_wear_valid == (members_r != 0));
  a_victim_root_member :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      settled && o_victim_valid |-> member_model[victim_leaf]);
  a_wear_root_member :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      settled && o_wear_valid |-> member_model[wear_leaf] &&
      o_wear_erases == erases_model[wear_leaf]);
`endif

endmodule
