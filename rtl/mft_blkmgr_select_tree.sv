module mft_blkmgr_select_tree
  import mft_pkg::*;
#(
    parameter  int unsigned LEAVES       = NUM_SUPERBLOCKS,
    localparam int unsigned LEAF_W       = $clog2(LEAVES),
    localparam int unsigned VICTIM_KEY_W = COUNT_SLOTS_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // scored leaf
    input logic                    i_valid,
    input logic                    i_clear,
    input logic [      LEAF_W-1:0] i_leaf,
    input logic                    i_member,
    input logic [VICTIM_KEY_W-1:0] i_victim_key,
    input logic [    ERASES_W-1:0] i_wear_key,

    // roots
    output logic                o_victim_valid,
    output logic [  LEAF_W-1:0] o_victim_leaf,
    output logic                o_wear_valid,
    output logic [  LEAF_W-1:0] o_wear_leaf,
    output logic [ERASES_W-1:0] o_wear_key
);

  localparam int unsigned LEVELS = LEAF_W;

  typedef logic [LEAF_W-1:0] leaf_t;

  typedef struct packed {
    logic                    valid;
    logic [VICTIM_KEY_W-1:0] key;
    leaf_t                   leaf;
  } victim_node_t;

  typedef struct packed {
    logic                valid;
    logic [ERASES_W-1:0] key;
    leaf_t               leaf;
  } wear_node_t;

  typedef struct packed {
    victim_node_t victim;
    wear_node_t   wear;
  } node_t;

  // a leaf is stored without its number, which is its address
  typedef struct packed {
    logic                    member;
    logic [VICTIM_KEY_W-1:0] victim_key;
    logic [ERASES_W-1:0]     wear_key;
  } leaf_node_t;

  // lower keys win, and the left child holds the lower leaf numbers
  function automatic node_t best(input node_t left, input node_t right);
    node_t winner;
    if (!right.victim.valid || (left.victim.valid && left.victim.key <= right.victim.key)) begin
      winner.victim = left.victim;
    end else begin
      winner.victim = right.victim;
    end
    if (!right.wear.valid || (left.wear.valid && left.wear.key <= right.wear.key)) begin
      winner.wear = left.wear;
    end else begin
      winner.wear = right.wear;
    end
    return winner;
  endfunction

  function automatic node_t leaf_node(input leaf_node_t keys, input leaf_t leaf);
    node_t node;
    node.victim.valid = keys.member;
    node.victim.key   = keys.victim_key;
    node.victim.leaf  = leaf;
    node.wear.valid   = keys.member;
    node.wear.key     = keys.wear_key;
    node.wear.leaf    = leaf;
    return node;
  endfunction

  // path of the leaf in flight, stage k working on level k
  logic       path_valid[LEVELS+1];
  logic       path_clear[LEVELS+1];
  leaf_t      path_leaf [LEVELS+1];
  node_t      path_node [LEVELS+1];
  leaf_node_t leaf_keys;

  assign leaf_keys.member     = i_member;
  assign leaf_keys.victim_key = i_victim_key;
  assign leaf_keys.wear_key   = i_wear_key;

  assign path_valid[0]        = i_valid;
  assign path_clear[0]        = i_clear;
  assign path_leaf[0]         = i_leaf;
  assign path_node[0]         = leaf_node(leaf_keys, i_leaf);

  // Each stage writes its node and reads the sibling for the next stage, so a node is always
  // recomputed from both stored children and updates in flight on a shared path need no
  // forwarding. A clear writes empty nodes all the way up.
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned NODES = ((LEAVES - 1) >> level) + 1;
    localparam int unsigned INDEX_W = (NODES > 1) ? $clog2(NODES) : 1;

    leaf_t own_index;
    leaf_t sibling_index;
    logic  sibling_present;
    node_t sibling;
    logic  next_valid_r;
    logic  next_clear_r;
    leaf_t next_leaf_r;
    node_t next_own_r;
    logic  next_present_r;

    assign own_index       = path_leaf[level] >> level;
    assign sibling_index   = own_index ^ leaf_t'(1);
    assign sibling_present = 32'(sibling_index) < NODES;

    if (level == 0) begin : g_leaves
      leaf_node_t stored;

      mft_blkmgr_select_store #(
          .WIDTH($bits(leaf_node_t)),
          .DEPTH(NODES)
      ) u_store (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_rd_en  (path_valid[level] && sibling_present),
          .i_rd_addr(INDEX_W'(sibling_index)),
          .o_rd_data(stored),
          .i_wr_en  (path_valid[level]),
          .i_wr_addr(INDEX_W'(own_index)),
          .i_wr_data(leaf_keys)
      );

      assign sibling = leaf_node(stored, next_leaf_r ^ leaf_t'(1));
    end else begin : g_nodes
      mft_blkmgr_select_store #(
          .WIDTH($bits(node_t)),
          .DEPTH(NODES)
      ) u_store (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_rd_en  (path_valid[level] && sibling_present),
          .i_rd_addr(INDEX_W'(sibling_index)),
          .o_rd_data(sibling),
          .i_wr_en  (path_valid[level]),
          .i_wr_addr(INDEX_W'(own_index)),
          .i_wr_data(path_node[level])
      );
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        next_valid_r <= 1'b0;
      end else begin
        next_valid_r <= path_valid[level];
      end
    end

    always_ff @(posedge i_clk) begin
      next_clear_r   <= path_clear[level];
      next_leaf_r    <= path_leaf[level];
      next_own_r     <= path_node[level];
      next_present_r <= sibling_present;
    end

    node_t present_sibling;

    assign present_sibling = next_present_r ? sibling : '0;
    assign path_valid[level+1] = next_valid_r;
    assign path_clear[level+1] = next_clear_r;
    assign path_leaf[level+1] = next_leaf_r;
    assign path_node[level+1] = next_clear_r ? '0 : (next_leaf_r[level] ? best(
        present_sibling, next_own_r
    ) : best(
        next_own_r, present_sibling
    ));
  end

  // roots
  node_t root_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      root_r <= '0;
    end else if (path_valid[LEVELS]) begin
      root_r <= path_node[LEVELS];
    end
  end

  assign o_victim_valid = root_r.victim.valid;
  assign o_victim_leaf  = root_r.victim.leaf;
  assign o_wear_valid   = root_r.wear.valid;
  assign o_wear_leaf    = root_r.wear.leaf;
  assign o_wear_key     = root_r.wear.key;

  // checks
  initial begin
    assert (LEAVES >= 2)
    else $error("mft_blkmgr_select_tree: LEAVES must be at least 2");
  end

  a_victim_root_member :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      path_valid[LEVELS] && path_node[LEVELS].victim.valid |->
      !$isunknown(
      path_node[LEVELS].victim.leaf
  ) && 32'(path_node[LEVELS].victim.leaf) < LEAVES);
  a_wear_root_member :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      path_valid[LEVELS] && path_node[LEVELS].wear.valid |->
      !$isunknown(
      path_node[LEVELS].wear.leaf
  ) && 32'(path_node[LEVELS].wear.leaf) < LEAVES);
  a_trees_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_victim_valid == o_wear_valid);

endmodule
