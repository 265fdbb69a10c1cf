module mft_blkmgr_select_score
  import mft_pkg::*;
#(
    parameter  int unsigned LEAVES       = NUM_SUPERBLOCKS,
    localparam int unsigned LEAF_W       = $clog2(LEAVES),
    localparam int unsigned VICTIM_KEY_W = COUNT_SLOTS_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // leaf to score
    input logic         i_valid,
    input logic         i_clear,
    input logic         i_policy,
    input seq_t         i_seq_head,
    input select_leaf_t i_leaf,

    // scored leaf
    output logic                    o_valid,
    output logic                    o_clear,
    output logic [      LEAF_W-1:0] o_leaf,
    output logic                    o_member,
    output logic [VICTIM_KEY_W-1:0] o_victim_key,
    output logic [    ERASES_W-1:0] o_wear_key
);

  localparam int unsigned EXP_W = $clog2(SEQ_W);
  localparam int unsigned WIDE_W = 2 ** EXP_W;
  localparam int unsigned FRACTION_W = 6;
  localparam int unsigned LOG_FRACTION_W = 8;
  localparam int unsigned SCORE_LOG_W = EXP_W + LOG_FRACTION_W;
  localparam int unsigned SCORE_W = 16;
  localparam int unsigned SCORE_BIAS = 16384;

  typedef logic [WIDE_W-1:0] wide_t;
  typedef logic [EXP_W-1:0] exp_t;
  typedef logic [SCORE_LOG_W-1:0] log_t;
  typedef logic [SCORE_W-1:0] score_t;

  // fields that ride along the stages
  typedef struct packed {
    logic                clear;
    logic [LEAF_W-1:0]   leaf;
    logic                member;
    logic                policy;
    logic                empty;
    logic                full;
    slots_t              free;
    logic [ERASES_W-1:0] erases;
  } carry_t;

  function automatic exp_t leading_one(input wide_t value);
    wide_t window;
    exp_t  position;
    window = value;
    for (int level = EXP_W - 1; level >= 0; level--) begin
      position[level] = |(window >> (2 ** level));
      if (position[level]) begin
        window = window >> (2 ** level);
      end
    end
    return position;
  endfunction

  // the six bits below the leading one, zero filled at the bottom
  function automatic logic [FRACTION_W-1:0] fraction(input wide_t value, input exp_t position);
    return FRACTION_W'({value, FRACTION_W'(0)} >> position);
  endfunction

  // age and free slots
  logic diff_valid_r;
  carry_t diff_carry_r;
  seq_t diff_age_r;
  logic diff_ahead_r;
  slots_t diff_free_r;
  slots_t diff_count_r;
  logic [SEQ_W:0] age_diff;

  assign age_diff = {1'b0, i_seq_head} - {1'b0, i_leaf.close_stamp};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diff_valid_r <= 1'b0;
    end else begin
      diff_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    diff_carry_r.clear  <= i_clear;
    diff_carry_r.leaf   <= i_leaf.sb[LEAF_W-1:0];
    diff_carry_r.member <= i_leaf.member;
    diff_carry_r.policy <= i_policy;
    diff_carry_r.empty  <= i_leaf.valid == '0;
    diff_carry_r.full   <= i_leaf.valid >= i_leaf.capacity;
    diff_carry_r.free   <= i_leaf.capacity - i_leaf.valid;
    diff_count_r        <= i_leaf.valid;
    diff_carry_r.erases <= i_leaf.erases;
    diff_age_r          <= age_diff[SEQ_W-1:0];
    diff_ahead_r        <= age_diff[SEQ_W];
    diff_free_r         <= i_leaf.capacity - i_leaf.valid;
  end

  // leading ones
  seq_t age;

  // The age of a close stamp ahead of the head is clamped to 0 here, so that the subtraction
  // stands alone in its stage.
  assign age = diff_ahead_r ? '0 : diff_age_r;

  logic   lod_valid_r;
  carry_t lod_carry_r;
  wide_t  lod_age_r;
  wide_t  lod_free_r;
  wide_t  lod_count_r;
  exp_t   lod_age_exp_r;
  exp_t   lod_free_exp_r;
  exp_t   lod_count_exp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lod_valid_r <= 1'b0;
    end else begin
      lod_valid_r <= diff_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    lod_carry_r     <= diff_carry_r;
    lod_age_r       <= WIDE_W'(age);
    lod_free_r      <= WIDE_W'(diff_free_r);
    lod_count_r     <= WIDE_W'(diff_count_r);
    lod_age_exp_r   <= leading_one(WIDE_W'(age));
    lod_free_exp_r  <= leading_one(WIDE_W'(diff_free_r));
    lod_count_exp_r <= leading_one(WIDE_W'(diff_count_r));
  end

  // table reads
  logic [LOG_FRACTION_W-1:0] age_table;
  logic [LOG_FRACTION_W-1:0] free_table;
  logic [LOG_FRACTION_W-1:0] count_table;

  mft_blkmgr_select_log u_age_log (
      .i_fraction(fraction(lod_age_r, lod_age_exp_r)),
      .o_log     (age_table)
  );

  mft_blkmgr_select_log u_free_log (
      .i_fraction(fraction(lod_free_r, lod_free_exp_r)),
      .o_log     (free_table)
  );

  mft_blkmgr_select_log u_count_log (
      .i_fraction(fraction(lod_count_r, lod_count_exp_r)),
      .o_log     (count_table)
  );

  logic   log_valid_r;
  carry_t log_carry_r;
  log_t   log_age_r;
  log_t   log_free_r;
  log_t   log_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r <= 1'b0;
    end else begin
      log_valid_r <= lod_valid_r;
    end
  end

  // The table never reaches 256, so 256 e + T(f) is a concatenation.
  always_ff @(posedge i_clk) begin
    log_carry_r <= lod_carry_r;
    log_age_r   <= (lod_age_r == '0) ? '0 : {lod_age_exp_r, age_table};
    log_free_r  <= (lod_free_r == '0) ? '0 : {lod_free_exp_r, free_table};
    log_count_r <= (lod_count_r == '0) ? '0 : {lod_count_exp_r, count_table};
  end

  // score and keys
  logic [SCORE_W:0] score_sum;
  score_t score;
  logic key_valid_r;
  logic key_clear_r;
  logic [LEAF_W-1:0] key_leaf_r;
  logic key_member_r;
  logic [VICTIM_KEY_W-1:0] key_victim_r;
  logic [ERASES_W-1:0] key_wear_r;

  assign score_sum = (SCORE_W + 1)'(log_free_r) + (SCORE_W + 1)'(log_age_r) +
      (SCORE_W + 1)'(SCORE_BIAS) - (SCORE_W + 1)'(log_count_r);

  always_comb begin
    score = score_sum[SCORE_W-1:0];
    if (log_carry_r.empty) begin
      score = '1;
    end else if (log_carry_r.full) begin
      score = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_valid_r <= 1'b0;
    end else begin
      key_valid_r <= log_valid_r;
    end
  end

  // Higher scores and more free slots win but the tree takes the lower key, so both are inverted.
  // A full leaf counts as no free slot, since its free count can wrap.
  logic [VICTIM_KEY_W-1:0] key_greedy;

  assign key_greedy = log_carry_r.full ? '1 : VICTIM_KEY_W'(~log_carry_r.free);

  always_ff @(posedge i_clk) begin
    key_clear_r  <= log_carry_r.clear;
    key_leaf_r   <= log_carry_r.leaf;
    key_member_r <= log_carry_r.member;
    key_victim_r <= log_carry_r.policy ? VICTIM_KEY_W'(~score) : key_greedy;
    key_wear_r   <= log_carry_r.erases;
  end

  assign o_valid      = key_valid_r;
  assign o_clear      = key_clear_r;
  assign o_leaf       = key_leaf_r;
  assign o_member     = key_member_r;
  assign o_victim_key = key_victim_r;
  assign o_wear_key   = key_wear_r;

  // checks
  a_score_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      log_valid_r && log_carry_r.member && !log_carry_r.empty && !log_carry_r.full |->
      !score_sum[SCORE_W] && score_sum[SCORE_W-1:0] != '1);

endmodule
