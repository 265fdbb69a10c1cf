// the model takes whole leaves and plain integers, of which each function reads only some bits
/* verilator lint_off UNUSEDSIGNAL */
package blkmgr_select_model_pkg;
  import mft_pkg::*;

  localparam int ROOT_LATENCY = 16;
  localparam int LOG_FRACTION_BITS = 8;
  localparam int LOG_INDEX_BITS = 6;
  localparam int SCORE_OFFSET = 16384;
  localparam int SCORE_EMPTY = 65535;
  localparam int SCORE_FULL = 0;
  localparam longint COUNT_SLOTS_MAX = (64'd1 << COUNT_SLOTS_W) - 1;

  localparam logic POLICY_GREEDY = 1'b0;
  localparam logic POLICY_COST_BENEFIT = 1'b1;

  // round(256 log2(1 + f / 64)) straight from the formula, never from a stored table
  function automatic int log_fraction(input int f);
    real ratio;
    ratio = 1.0 + real'(f) / real'(1 << LOG_INDEX_BITS);
    return int'($floor(real'(1 << LOG_FRACTION_BITS) * $ln(ratio) / $ln(2.0) + 0.5));
  endfunction

  function automatic int log_fixed(input longint unsigned x);
    int top;
    longint unsigned aligned;
    if (x == 0) return 0;
    top = 0;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      if (x[bit_index]) top = bit_index;
    end
    if (top >= LOG_INDEX_BITS) aligned = x >> (top - LOG_INDEX_BITS);
    else aligned = x << (LOG_INDEX_BITS - top);
    return (top << LOG_FRACTION_BITS) + log_fraction(int'(aligned[LOG_INDEX_BITS-1:0]));
  endfunction

  function automatic longint unsigned leaf_age(input select_leaf_t leaf, input seq_t seq_head);
    if (seq_head <= leaf.close_stamp) return 0;
    return 64'(seq_head - leaf.close_stamp);
  endfunction

  function automatic int cost_benefit_score(input select_leaf_t leaf, input seq_t seq_head);
    if (leaf.valid == 0) return SCORE_EMPTY;
    if (leaf.valid >= leaf.capacity) return SCORE_FULL;
    return log_fixed(64'(slots_t'(leaf.capacity - leaf.valid))) +
        log_fixed(leaf_age(leaf, seq_head)) - log_fixed(64'(leaf.valid)) + SCORE_OFFSET;
  endfunction

  // lower rank wins, and equal ranks go to the lower superblock
  function automatic longint victim_rank(input select_leaf_t leaf, input logic policy,
                                         input seq_t seq_head);
    if (policy == POLICY_GREEDY)
      return leaf.valid >= leaf.capacity ? 64'(COUNT_SLOTS_MAX) :
          64'(COUNT_SLOTS_MAX) - 64'(leaf.capacity - leaf.valid);
    return 64'(SCORE_EMPTY - cost_benefit_score(leaf, seq_head));
  endfunction

  function automatic longint wear_rank(input select_leaf_t leaf);
    return 64'(leaf.erases);
  endfunction

endpackage
