// the model steps one clock edge at a time inside the stimulus process, so its blocking
// assignments in timed code are intended
/* verilator lint_off BLKSEQ */
// model indices are plain integers of which only the low bits take part
/* verilator lint_off UNUSEDSIGNAL */
module blkmgr_select_tb #(
    parameter int LEAVES = mft_pkg::NUM_SUPERBLOCKS
);
  import mft_pkg::*;
  import blkmgr_select_model_pkg::*;

  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;
  localparam longint CYCLE_LIMIT = 3_000_000;
  localparam int STALL_LIMIT = 4 * LEAVES + 1000;
  localparam int MAX_ERRORS = 40;
  localparam int REMOVALS_PER_PHASE = 4;
  localparam longint RESCORE_BOUND = 64'(LEAVES) + 64'(ROOT_LATENCY);

  // DR-13: an old superblock with few valid slots against a new one with many
  localparam int DR13_CAPACITY = 3072;
  localparam int DR13_VALID_OLD = 300;
  localparam int DR13_VALID_NEW = 2500;
  localparam int DR13_AGE_NEW = 100;
  localparam seq_t DR13_JUMP = 48'd1_000_000_000;
  // hand values: L(2772) + L(1) - L(300) + 16384 = 2925 + 0 - 2107 + 16384, and
  // L(572) + L(100) - L(2500) + 16384 = 2342 + 1701 - 2889 + 16384
  localparam int DR13_SCORE_OLD = 17202;
  localparam int DR13_SCORE_NEW = 17538;

  logic clk;
  logic rst_n;
  logic policy;
  seq_t seq_head;
  logic upd_valid;
  logic upd_ready;
  select_leaf_t upd;
  logic victim_valid;
  sb_t victim_sb;
  logic wear_valid;
  sb_t wear_sb;
  logic [ERASES_W-1:0] wear_erases;

  mft_blkmgr_select #(
      .LEAVES(LEAVES)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_policy      (policy),
      .i_seq_head    (seq_head),
      .i_upd_valid   (upd_valid),
      .o_upd_ready   (upd_ready),
      .i_upd         (upd),
      .o_victim_valid(victim_valid),
      .o_victim_sb   (victim_sb),
      .o_wear_valid  (wear_valid),
      .o_wear_sb     (wear_sb),
      .o_wear_erases (wear_erases)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // leaf model: every state a leaf held within the last ROOT_LATENCY edges
  typedef struct {
    longint       taken_at;
    select_leaf_t leaf;
  } snapshot_t;

  snapshot_t history[LEAVES][$];
  bit stale[LEAVES];
  longint rank_cache[LEAVES];
  int rank_version[LEAVES];

  longint edge_count;
  int since_reset;
  bit reset_seen;
  bit reset_applied;
  longint first_take_edge;
  bit model_live;
  bit last_take;
  longint settle_edge;
  longint last_take_edge;
  int last_take_index;

  // freshness of the victim scores under the current policy and sequence head
  logic context_policy;
  seq_t context_seq;
  int context_version;
  int stale_count;
  int idle_since_change;
  longint fresh_edge;
  bit fresh_by_rescore;

  // results
  int errors;
  longint takes;
  longint same_leaf_runs;
  longint sibling_runs;
  longint settled_wear;
  longint settled_greedy;
  longint settled_cost;
  longint settled_empty;
  longint wear_ties;
  longint victim_ties;
  longint bound_checks;
  longint ranked_checks;
  int dr13_passes;
  int dr13_creep_passes;
  int resets;
  int first_cycle_takes;
  int root_removals;
  longint ready_low_cycles;

  task automatic error(input string what);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR edge %0d: %s", edge_count, what);
    if (errors >= MAX_ERRORS) $fatal(1, "blkmgr_select: too many errors");
  endtask

  function automatic int rnd(input int n);
    return int'($urandom % n);
  endfunction

  function automatic select_leaf_t current_leaf(input int index);
    return history[index][$].leaf;
  endfunction

  function automatic longint current_rank(input int index);
    if (rank_version[index] != context_version) begin
      rank_cache[index] = victim_rank(current_leaf(index), context_policy, context_seq);
      rank_version[index] = context_version;
    end
    return rank_cache[index];
  endfunction

  function automatic bit ahead(input longint rank_a, input int sb_a, input longint rank_b,
                               input int sb_b);
    return rank_a < rank_b || (rank_a == rank_b && sb_a <= sb_b);
  endfunction

  // model steps

  task automatic clear_model(input longint at_edge);
    select_leaf_t empty;
    for (int index = 0; index < LEAVES; index++) begin
      empty = '0;
      empty.sb = sb_t'(index);
      history[index].delete();
      history[index].push_back('{at_edge, empty});
      stale[index] = 1'b0;
      rank_version[index] = -1;
    end
    model_live = 1'b1;
    settle_edge = at_edge;
    last_take_edge = at_edge;
    context_policy = policy;
    context_seq = (policy == POLICY_COST_BENEFIT) ? seq_head : '0;
    context_version++;
    stale_count = 0;
    idle_since_change = 0;
    fresh_edge = at_edge;
    fresh_by_rescore = 1'b0;
  endtask

  task automatic track_context(input longint at_edge);
    seq_t relevant;
    relevant = (policy == POLICY_COST_BENEFIT) ? seq_head : '0;
    if (policy == context_policy && relevant == context_seq) return;
    context_policy = policy;
    context_seq = relevant;
    context_version++;
    stale_count = 0;
    for (int index = 0; index < LEAVES; index++) begin
      stale[index] = current_leaf(index).member;
      if (stale[index]) stale_count++;
    end
    idle_since_change = 0;
    fresh_edge = (stale_count == 0) ? at_edge : NEVER;
    fresh_by_rescore = 1'b0;
  endtask

  task automatic write_leaf(input longint at_edge);
    int index;
    index = int'(upd.sb);
    if (index >= LEAVES) $fatal(1, "stimulus names superblock %0d beyond the leaves", index);
    if (stale[index]) begin
      stale[index] = 1'b0;
      stale_count--;
    end
    history[index].push_back('{at_edge, upd});
    while (history[index].size() > 1 &&
           history[index][1].taken_at <= at_edge - longint'(ROOT_LATENCY)) begin
      void'(history[index].pop_front());
    end
    rank_version[index] = -1;
    if (last_take_edge == at_edge - 1 && index == last_take_index) same_leaf_runs++;
    if (last_take_edge == at_edge - 1 && (index ^ last_take_index) == 1) sibling_runs++;
    if (first_take_edge == NEVER) first_take_edge = at_edge;
    last_take_edge = at_edge;
    last_take_index = index;
    takes++;
    if (fresh_edge == NEVER && stale_count == 0) fresh_edge = at_edge;
  endtask

  task automatic note_idle(input longint at_edge);
    idle_since_change++;
    if (fresh_edge == NEVER && idle_since_change >= LEAVES) begin
      fresh_edge = at_edge;
      fresh_by_rescore = 1'b1;
    end
  endtask

  // one clock edge, from the inputs driven for it and the ready seen before it
  task automatic apply_edge();
    longint at_edge;
    at_edge = edge_count + 1;
    last_take = 1'b0;
    if (!rst_n) begin
      if (reset_seen && upd_ready) error("o_upd_ready high during reset");
      reset_seen = 1'b1;
      reset_applied = 1'b1;
      since_reset = 0;
      model_live = 1'b0;
      first_take_edge = NEVER;
    end else begin
      reset_seen = 1'b0;
      if (since_reset < LEAVES) begin
        if (upd_ready) error($sformatf("o_upd_ready high in clearing cycle %0d", since_reset));
        if (since_reset == LEAVES - 1) clear_model(at_edge);
      end else begin
        if (since_reset == LEAVES && !upd_ready) begin
          error($sformatf("o_upd_ready low in cycle %0d after reset, when clearing has ended",
                          LEAVES));
        end
        if (!upd_ready) ready_low_cycles++;
        track_context(at_edge);
        if (upd_valid && upd_ready) begin
          write_leaf(at_edge);
          last_take = 1'b1;
          if (since_reset == LEAVES) first_cycle_takes++;
          if (phase == PHASE_DR13 && step == 2 && int'(upd.sb) == dr13_new) begin
            dr13_check_edge = at_edge + RESCORE_BOUND;
          end
        end else begin
          note_idle(at_edge);
        end
      end
      if (since_reset <= LEAVES) since_reset++;
    end
    edge_count = at_edge;
  endtask

  // root checks
  //
  // A root seen after edge t may come from any state that each leaf held after an edge in
  // [t - ROOT_LATENCY, t]. A leaf that held one state over the whole window is stable. The root
  // must be valid while a stable member exists, must name a member state of the window, and
  // that state must rank at least as well as the best stable member. With every leaf stable
  // this is the exact best member.

  function automatic int window_start(input int index, input longint horizon);
    int start;
    start = 0;
    for (int entry = 0; entry < history[index].size(); entry++) begin
      if (history[index][entry].taken_at <= horizon) start = entry;
    end
    return start;
  endfunction

  function automatic bit wear_fits(input int index, input longint horizon, input int best,
                                   input longint best_rank);
    select_leaf_t leaf;
    for (int entry = window_start(index, horizon); entry < history[index].size(); entry++) begin
      leaf = history[index][entry].leaf;
      if (leaf.member && leaf.erases == wear_erases &&
          (best < 0 || ahead(wear_rank(leaf), index, best_rank, best))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit victim_fits(input int index, input longint horizon, input bit ranked,
                                     input int best, input longint best_rank);
    select_leaf_t leaf;
    for (int entry = window_start(index, horizon); entry < history[index].size(); entry++) begin
      leaf = history[index][entry].leaf;
      if (leaf.member && (!ranked || best < 0 ||
                          ahead(victim_rank(leaf, context_policy, context_seq), index,
                                best_rank, best))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic check_wear(input longint horizon, input bit settled);
    int best;
    longint best_rank;
    int equal;
    select_leaf_t leaf;
    best = -1;
    best_rank = 0;
    equal = 0;
    for (int index = 0; index < LEAVES; index++) begin
      if (history[index][$].taken_at > horizon) continue;
      leaf = current_leaf(index);
      if (!leaf.member) continue;
      if (best < 0 || wear_rank(leaf) < best_rank) begin
        best = index;
        best_rank = wear_rank(leaf);
        equal = 0;
      end else if (wear_rank(leaf) == best_rank) begin
        equal++;
      end
    end

    if (best >= 0 && !wear_valid) begin
      error($sformatf("wear root invalid, expected superblock %0d with %0d erases", best,
                      best_rank));
    end else if (wear_valid && int'(wear_sb) >= LEAVES) begin
      error($sformatf("wear root names superblock %0d beyond the leaves", wear_sb));
    end else if (wear_valid && !wear_fits(int'(wear_sb), horizon, best, best_rank)) begin
      if (settled) begin
        error($sformatf("wear root superblock %0d with %0d erases, expected %0d with %0d",
                        wear_sb, wear_erases, best, best_rank));
      end else begin
        error($sformatf("wear root %0d (%0d erases) is no recent member, best stable %0d (%0d)",
                        wear_sb, wear_erases, best, best_rank));
      end
    end else if (settled && best >= 0) begin
      settled_wear++;
      if (equal > 0) wear_ties++;
    end
  endtask

  task automatic check_victim(input longint horizon, input bit settled);
    bit ranked;
    int best;
    longint best_rank;
    int equal;
    select_leaf_t leaf;
    ranked = fresh_edge <= horizon;
    best = -1;
    best_rank = 0;
    equal = 0;
    for (int index = 0; index < LEAVES; index++) begin
      if (history[index][$].taken_at > horizon) continue;
      leaf = current_leaf(index);
      if (!leaf.member) continue;
      if (!ranked) begin
        if (best < 0) best = index;
      end else if (best < 0 || current_rank(index) < best_rank) begin
        best = index;
        best_rank = current_rank(index);
        equal = 0;
      end else if (current_rank(index) == best_rank) begin
        equal++;
      end
    end

    if (best >= 0 && !victim_valid) begin
      error($sformatf("victim root invalid while superblock %0d is a member", best));
    end else if (victim_valid && int'(victim_sb) >= LEAVES) begin
      error($sformatf("victim root names superblock %0d beyond the leaves", victim_sb));
    end else if (victim_valid &&
                 !victim_fits(int'(victim_sb), horizon, ranked, best, best_rank)) begin
      if (!ranked) begin
        error($sformatf("victim root superblock %0d was not a member in the last %0d cycles",
                        victim_sb, ROOT_LATENCY));
      end else if (settled) begin
        error($sformatf("victim root superblock %0d, expected %0d (policy %0d, rank %0d, head %0d)",
                        victim_sb, best, context_policy, best_rank, seq_head));
      end else begin
        error($sformatf("victim root %0d is no recent member, best stable %0d (policy %0d)",
                        victim_sb, best, context_policy));
      end
    end else if (ranked) begin
      ranked_checks++;
      if (settled && best >= 0) begin
        if (context_policy == POLICY_GREEDY) settled_greedy++;
        else settled_cost++;
        if (equal > 0) victim_ties++;
        if (fresh_by_rescore && horizon == fresh_edge) bound_checks++;
      end
    end
  endtask

  task automatic check_roots();
    longint horizon;
    bit settled;
    if (!reset_applied) return;
    horizon = edge_count - longint'(ROOT_LATENCY);
    if (!model_live || horizon < settle_edge) begin
      if (edge_count < first_take_edge && (victim_valid || wear_valid)) begin
        error($sformatf("root valid before any update since reset (victim %0d, wear %0d)",
                        victim_valid, wear_valid));
      end
      return;
    end
    settled = last_take_edge <= horizon;
    check_wear(horizon, settled);
    check_victim(horizon, settled);
    if (settled && !wear_valid && !victim_valid) begin
      int members;
      members = 0;
      for (int index = 0; index < LEAVES; index++) begin
        if (current_leaf(index).member) members++;
      end
      if (members == 0) settled_empty++;
    end
  endtask

  // log table against values worked out by hand from the formula
  task automatic check_log_values();
    longint unsigned inputs[10] = '{
        0, 1, 2, 3, 5, 100, 300, 1000, 64'h8000_0000_0000, 64'hFFFF_FFFF_FFFF
    };
    int expected[10] = '{0, 0, 256, 406, 594, 1701, 2107, 2551, 12032, 12285};
    for (int entry = 0; entry < 10; entry++) begin
      if (log_fixed(inputs[entry]) != expected[entry]) begin
        error($sformatf("model L(%0d) = %0d, worked out %0d", inputs[entry],
                        log_fixed(inputs[entry]), expected[entry]));
      end
    end
    if (log_fraction(32) != 150 || log_fraction(1) != 6 || log_fraction(63) != 253) begin
      error("model T(f) differs from worked values");
    end
  endtask

  // stimulus
  typedef enum int {
    PHASE_RANDOM,
    PHASE_QUIET,
    PHASE_REMOVE,
    PHASE_EMPTY,
    PHASE_DR13,
    PHASE_CHASE
  } phase_e;

  phase_e phase;
  phase_e opening[7] = '{PHASE_RANDOM, PHASE_QUIET, PHASE_REMOVE, PHASE_EMPTY, PHASE_DR13,
                         PHASE_CHASE, PHASE_QUIET};
  int phase_count;
  int phase_left;
  int step;
  int gap_left;
  int update_percent;
  int member_percent;
  int burst_percent;
  int sibling_percent;
  int flip_permille;
  int seq_mode;
  int empty_percent;
  int full_percent;
  int hot_base;
  int hot_size;
  int last_sb;
  int reset_left;
  int targets[$];
  slots_t valid_pool[3];
  slots_t capacity_pool[2];
  seq_t stamp_pool[3];
  logic [ERASES_W-1:0] erases_pool[3];
  int chase_index;
  int chase_idles;
  int dr13_old;
  int dr13_new;
  seq_t dr13_old_head;
  seq_t dr13_new_head;
  int creep_left;
  bit dr13_crept;
  longint dr13_check_edge;
  longint last_progress;

  function automatic select_leaf_t random_leaf(input int index, input bit member);
    select_leaf_t leaf;
    int pick;
    leaf = '0;
    leaf.sb = sb_t'(index);
    leaf.member = member;

    case (rnd(6))
      0, 1: leaf.capacity = capacity_pool[rnd(2)];
      2: leaf.capacity = slots_t'(1 + rnd(8));
      3: leaf.capacity = slots_t'($urandom);
      default: leaf.capacity = slots_t'(DR13_CAPACITY);
    endcase
    if (leaf.capacity == 0) leaf.capacity = 1;

    // empty and full members outrank or trail every scored one, so some phases keep them rare
    pick = rnd(100);
    if (pick < empty_percent) begin
      leaf.valid = '0;
      if (rnd(10) == 0) leaf.capacity = '0;
    end else if (pick < empty_percent + full_percent) begin
      leaf.valid = leaf.capacity + slots_t'(rnd(100));
      if (rnd(40) == 0) leaf.capacity = '0;
    end else begin
      case (rnd(5))
        0, 1: leaf.valid = valid_pool[rnd(3)];
        2: leaf.valid = leaf.capacity - 1;
        3: leaf.valid = slots_t'(1 + rnd(16));
        default: leaf.valid = slots_t'(1 + 64'($urandom) % 64'(leaf.capacity));
      endcase
      if (leaf.valid == 0) leaf.valid = 1;
    end

    case (rnd(6))
      0, 1: leaf.close_stamp = stamp_pool[rnd(3)];
      2: leaf.close_stamp = seq_head - seq_t'(rnd(16));
      3: leaf.close_stamp = seq_head + seq_t'(rnd(16));
      4: leaf.close_stamp = seq_head - seq_t'($urandom);
      default: leaf.close_stamp = seq_t'({$urandom, $urandom});
    endcase

    case (rnd(4))
      0, 1: leaf.erases = erases_pool[rnd(3)];
      2: leaf.erases = ERASES_W'(rnd(8));
      default: leaf.erases = ERASES_W'($urandom);
    endcase
    return leaf;
  endfunction

  function automatic select_leaf_t random_update();
    int index;
    if (last_sb >= 0 && rnd(100) < burst_percent) index = last_sb;
    else if (rnd(100) < sibling_percent) index = hot_base + rnd(hot_size);
    else index = rnd(LEAVES);
    last_sb = index;
    return random_leaf(index, index != 0 && rnd(100) < member_percent);
  endfunction

  task automatic move_seq();
    case (seq_mode)
      1: seq_head = seq_head + seq_t'(rnd(4));
      2: if (rnd(4 * LEAVES) == 0) seq_head = seq_head + seq_t'($urandom);
      3: if (rnd(8) == 0) seq_head = seq_head + seq_t'(rnd(1 << 12));
      4: if (rnd(2 * LEAVES) == 0) seq_head = seq_head + seq_t'(rnd(1 << 16)) + 1;
      default: ;
    endcase
  endtask

  function automatic int best_victim();
    int best;
    best = -1;
    for (int index = 0; index < LEAVES; index++) begin
      if (current_leaf(index).member &&
          (best < 0 || current_rank(index) < current_rank(best))) begin
        best = index;
      end
    end
    return best;
  endfunction

  function automatic int best_wear();
    int best;
    best = -1;
    for (int index = 0; index < LEAVES; index++) begin
      if (current_leaf(index).member &&
          (best < 0 || wear_rank(current_leaf(index)) < wear_rank(current_leaf(best)))) begin
        best = index;
      end
    end
    return best;
  endfunction

  task automatic start_phase(input phase_e next);
    phase = next;
    step = 0;
    phase_count++;
    case (next)
      PHASE_RANDOM: begin
        phase_left = 100 + rnd(2 * LEAVES + 2000);
        case (rnd(4))
          0: update_percent = 100;
          1: update_percent = 70;
          2: update_percent = 30;
          default: update_percent = 1 + rnd(10);
        endcase
        member_percent = 40 + rnd(61);
        burst_percent = (rnd(3) == 0) ? 50 : rnd(10);
        sibling_percent = rnd(60);
        flip_permille = (rnd(4) == 0) ? 2 : 0;
        seq_mode = rnd(5);
        case (rnd(3))
          0: begin
            empty_percent = 0;
            full_percent = 0;
          end
          1: begin
            empty_percent = 2;
            full_percent = 3;
          end
          default: begin
            empty_percent = 12;
            full_percent = 12;
          end
        endcase
        hot_size = 2 << rnd(3);
        if (hot_size > LEAVES) hot_size = LEAVES;
        hot_base = rnd(LEAVES / hot_size) * hot_size;
        case (rnd(20))
          0: seq_head = 48'hFFFF_FFFF_FFFF - seq_t'(rnd(100000));
          1: seq_head = seq_t'(rnd(1000));
          default: ;
        endcase
        valid_pool = '{slots_t'(rnd(8)), slots_t'(rnd(4000)), slots_t'(1)};
        capacity_pool = '{slots_t'(DR13_CAPACITY), slots_t'(1 + rnd(6144))};
        stamp_pool = '{
            seq_head - seq_t'(rnd(1000)),
            seq_head - seq_t'(rnd(1 << 20)),
            seq_head - seq_t'(rnd(100000))
        };
        erases_pool = '{ERASES_W'(rnd(4)), ERASES_W'(rnd(16)), ERASES_W'($urandom)};
      end
      PHASE_QUIET: begin
        phase_left = LEAVES + ROOT_LATENCY + rnd(32);
        case (rnd(3))
          0: policy = ~policy;
          1: seq_head = seq_head + seq_t'($urandom);
          default: ;
        endcase
      end
      PHASE_REMOVE: phase_left = REMOVALS_PER_PHASE;
      PHASE_EMPTY: begin
        targets.delete();
        for (int index = 0; index < LEAVES; index++) begin
          if (current_leaf(index).member) targets.push_back(index);
        end
        targets.shuffle();
        phase_left = ROOT_LATENCY + 4;
      end
      PHASE_CHASE: begin
        phase_left = LEAVES + 4;
        chase_index = rnd(LEAVES);
        chase_idles = 1 + rnd(2);
        if (rnd(2) == 0) policy = ~policy;
      end
      default: begin
        dr13_old = 1 + rnd(LEAVES - 1);
        dr13_new = 1 + rnd(LEAVES - 1);
        while (dr13_new == dr13_old) dr13_new = 1 + rnd(LEAVES - 1);
        dr13_check_edge = NEVER;
        phase_left = 1;
      end
    endcase
  endtask

  task automatic next_phase();
    int pick;
    if (phase_count < $size(opening)) begin
      start_phase(opening[phase_count]);
      return;
    end
    if (phase == PHASE_EMPTY && rnd(2) == 0) begin
      start_phase(PHASE_DR13);
      return;
    end
    pick = rnd(100);
    if (pick < 50) start_phase(PHASE_RANDOM);
    else if (pick < 72) start_phase(PHASE_QUIET);
    else if (pick < 82) start_phase(PHASE_REMOVE);
    else if (pick < 90) start_phase(PHASE_CHASE);
    else start_phase(PHASE_EMPTY);
  endtask

  task automatic random_cycle();
    move_seq();
    if (int'($urandom % 1000) < flip_permille) policy = ~policy;
    upd_valid = rnd(100) < update_percent;
    if (upd_valid) upd = random_update();
    phase_left--;
  endtask

  task automatic remove_cycle();
    int target;
    upd_valid = 1'b0;
    if (step > 0) begin
      step--;
      return;
    end
    if (phase_left == 0) return;
    phase_left--;
    step = ROOT_LATENCY + 2;
    target = (rnd(3) == 0) ? best_wear() : best_victim();
    if (target < 0) return;
    upd = current_leaf(target);
    case (rnd(3))
      0: upd.valid = upd.capacity;
      1: upd.erases = '1;
      default: upd.member = 1'b0;
    endcase
    upd_valid = 1'b1;
    root_removals++;
  endtask

  // The rescore pointer moves once per idle cycle and the chased leaf once more per round, so
  // the written leaf passes every distance from the pointer, the one just ahead included.
  task automatic chase_cycle();
    upd_valid = 1'b0;
    if (step > 0) begin
      step--;
      return;
    end
    upd = random_leaf(chase_index, chase_index != 0 && rnd(100) < 80);
    upd_valid = 1'b1;
    chase_index = (chase_index + chase_idles + 1) % LEAVES;
    step = chase_idles;
    phase_left--;
  endtask

  task automatic empty_cycle();
    upd_valid = 1'b0;
    if (targets.size() != 0) begin
      upd = current_leaf(targets.pop_front());
      upd.member = 1'b0;
      upd_valid = 1'b1;
      return;
    end
    phase_left--;
  endtask

  task automatic dr13_cycle();
    select_leaf_t leaf;
    upd_valid = 1'b0;
    case (step)
      0: begin
        policy = POLICY_COST_BENEFIT;
        seq_head = seq_t'(1000) + seq_t'(rnd(1 << 20));
        dr13_old_head = seq_head;
        leaf = '0;
        leaf.sb = sb_t'(dr13_old);
        leaf.member = 1'b1;
        leaf.valid = slots_t'(DR13_VALID_OLD);
        leaf.capacity = slots_t'(DR13_CAPACITY);
        leaf.close_stamp = seq_head - 1;
        leaf.erases = ERASES_W'(rnd(8));
        upd = leaf;
        upd_valid = 1'b1;
        step = 1;
        gap_left = rnd(LEAVES / 2);
      end
      1: begin
        // idle with the head held, so the old leaf keeps its age of one
        if (gap_left > 0) begin
          gap_left--;
          return;
        end
        seq_head = seq_head + DR13_JUMP;
        leaf = '0;
        leaf.sb = sb_t'(dr13_new);
        leaf.member = 1'b1;
        leaf.valid = slots_t'(DR13_VALID_NEW);
        leaf.capacity = slots_t'(DR13_CAPACITY);
        leaf.close_stamp = seq_head - seq_t'(DR13_AGE_NEW);
        leaf.erases = ERASES_W'(rnd(8));
        upd = leaf;
        upd_valid = 1'b1;
        dr13_new_head = seq_head;
        creep_left = (rnd(2) == 0) ? 0 : 1 + rnd(2 * LEAVES);
        dr13_crept = creep_left > 0;
        step = 2;
      end
      default: begin
        // a creeping head moves the bound to its last step
        if (creep_left > 0) begin
          seq_head = seq_head + seq_t'(rnd(3)) + 1;
          creep_left--;
          dr13_check_edge = edge_count + 1 + RESCORE_BOUND;
        end else if (dr13_check_edge != NEVER && edge_count >= dr13_check_edge) begin
          phase_left = 0;
        end
      end
    endcase
  endtask

  task automatic check_dr13();
    select_leaf_t old_leaf;
    select_leaf_t new_leaf;
    if (phase != PHASE_DR13 || edge_count != dr13_check_edge) return;
    old_leaf = current_leaf(dr13_old);
    new_leaf = current_leaf(dr13_new);
    if (cost_benefit_score(old_leaf, dr13_old_head) != DR13_SCORE_OLD ||
        cost_benefit_score(new_leaf, dr13_new_head) != DR13_SCORE_NEW) begin
      error("model scores of the DR-13 case differ from the worked values");
    end
    if (best_victim() != dr13_old) error("model does not rank the old superblock first");
    if (!victim_valid || int'(victim_sb) != dr13_old) begin
      error($sformatf("DR-13: victim root valid %0d superblock %0d, expected %0d over %0d",
                      victim_valid, victim_sb, dr13_old, dr13_new));
    end else begin
      dr13_passes++;
      if (dr13_crept) dr13_creep_passes++;
    end
  endtask

  task automatic start_reset();
    reset_left = rnd(4);
    resets++;
    rst_n = 1'b0;
    if (rnd(2) == 0) begin
      upd_valid = 1'b1;
      upd = random_update();
    end else begin
      upd_valid = 1'b0;
    end
  endtask

  task automatic drive_inputs();
    bit pending;
    pending = upd_valid && !last_take;

    if (reset_left > 0) begin
      reset_left--;
      rst_n = 1'b0;
      return;
    end
    rst_n = 1'b1;
    if ((phase == PHASE_RANDOM || phase == PHASE_QUIET) && rnd(6000) == 0) begin
      start_reset();
      return;
    end
    if (pending) return;

    if (phase_left <= 0 && !(phase == PHASE_EMPTY && targets.size() != 0)) begin
      next_phase();
    end
    case (phase)
      PHASE_RANDOM: random_cycle();
      PHASE_QUIET: begin
        upd_valid = 1'b0;
        phase_left--;
      end
      PHASE_REMOVE: remove_cycle();
      PHASE_EMPTY: empty_cycle();
      PHASE_CHASE: chase_cycle();
      default: dr13_cycle();
    endcase
  endtask

  // watchdog
  always @(posedge clk) begin
    if (edge_count > CYCLE_LIMIT) $fatal(1, "blkmgr_select: cycle limit reached");
    if (edge_count - last_progress > longint'(STALL_LIMIT)) begin
      $fatal(1, "blkmgr_select: an offered update waited %0d cycles", STALL_LIMIT);
    end
  end

  initial begin
    int unsigned seed;
    int cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    void'($urandom(seed));

    rst_n = 1'b0;
    policy = POLICY_GREEDY;
    seq_head = seq_t'({$urandom, $urandom});
    upd_valid = 1'b0;
    upd = '0;
    edge_count = 0;
    since_reset = 0;
    reset_seen = 1'b0;
    reset_applied = 1'b0;
    first_take_edge = NEVER;
    last_take_index = -1;
    model_live = 1'b0;
    last_take = 1'b0;
    settle_edge = NEVER;
    last_take_edge = 0;
    context_version = 0;
    last_progress = 0;
    last_sb = -1;
    reset_left = 3;
    phase_count = 0;
    empty_percent = 0;
    full_percent = 0;
    phase_left = 0;
    phase = PHASE_RANDOM;
    errors = 0;
    takes = 0;
    same_leaf_runs = 0;
    sibling_runs = 0;
    settled_wear = 0;
    settled_greedy = 0;
    settled_cost = 0;
    settled_empty = 0;
    wear_ties = 0;
    victim_ties = 0;
    bound_checks = 0;
    ranked_checks = 0;
    dr13_passes = 0;
    dr13_creep_passes = 0;
    resets = 0;
    first_cycle_takes = 0;
    root_removals = 0;
    ready_low_cycles = 0;
    fresh_edge = NEVER;
    fresh_by_rescore = 1'b0;
    stale_count = 0;
    idle_since_change = 0;
    context_policy = POLICY_GREEDY;
    context_seq = '0;
    for (int index = 0; index < LEAVES; index++) begin
      rank_version[index] = -1;
      stale[index] = 1'b0;
    end

    check_log_values();

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      check_roots();
      check_dr13();
      if (last_take || !upd_valid || !rst_n) last_progress = edge_count;
      drive_inputs();
      #1;
      apply_edge();
    end

    $display("%0d updates, %0d ranked checks", takes, ranked_checks);
    $display("settled checks: %0d wear, %0d greedy, %0d cost-benefit, %0d empty", settled_wear,
             settled_greedy, settled_cost, settled_empty);
    $display("%0d wear ties, %0d victim ties, %0d checks at the rescoring bound", wear_ties,
             victim_ties, bound_checks);
    $display("%0d DR-13 cases passed, %0d of them with a creeping head", dr13_passes,
             dr13_creep_passes);
    $display("%0d resets, %0d updates in the first ready cycle, %0d root removals", resets,
             first_cycle_takes, root_removals);
    $display("%0d cycles with ready low after clearing", ready_low_cycles);
    $display("%0d back-to-back updates of one leaf, %0d of sibling leaves", same_leaf_runs,
             sibling_runs);

    if (takes < 64'(cycles / 10)) error("too few updates taken");
    if (settled_wear < 100 || settled_greedy < 20 || settled_cost < 20) begin
      error("too few settled root checks");
    end
    if (settled_empty < 2) error("too few checks of an empty set");
    if (wear_ties < 10 || victim_ties < 10) error("too few ties ranked");
    if (bound_checks < 3) error("too few checks at the rescoring bound");
    if (dr13_passes < 1 || dr13_creep_passes < 1) error("too few DR-13 cases passed");
    if (resets < 2 || first_cycle_takes < 1) error("too few resets in traffic");
    if (root_removals < 10) error("too few root removals");
    if (same_leaf_runs < 100 || sibling_runs < 100) error("too few back-to-back updates");

    if (errors != 0) $fatal(1, "blkmgr_select: FAILED with %0d errors", errors);
    $display("blkmgr_select: PASSED");
    $finish;
  end

endmodule
