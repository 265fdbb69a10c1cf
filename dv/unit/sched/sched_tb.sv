// the model updates its state in the order of the sampled handshakes, so its blocking
// assignments inside clocked blocks are intended
/* verilator lint_off BLKSEQ */
// model indices are plain integers of which only the low bits take part
/* verilator lint_off UNUSEDSIGNAL */
module sched_tb;
  import mft_pkg::*;

  localparam int CYCLE_LIMIT = 600000;
  localparam int PROGRESS_LIMIT = 30000;
  localparam int READ_LIMIT = 4;
  localparam int PROGRAM_LIMIT = 1;
  localparam int CLASS_SHARE = SCHED_DESCRIPTORS - NUM_CLASSES * 128 + 128;
  localparam int AGE_MARGIN = 1000;
  localparam int PRIORITY_DIE = 45;
  localparam int SHARE_CHANNEL = 6;
  localparam int JOB_W = $bits(sched_job_t);
  localparam int SLOT_OP_W = $bits(slot_op_t);
  localparam int CPL_W = $bits(ch_cpl_t);

  logic clk;
  logic rst_n;
  mft_cfg_t cfg;

  logic [NUM_SC-1:0] job_valid;
  logic [NUM_SC-1:0] job_ready;
  sched_job_t [NUM_SC-1:0] job;
  logic [NUM_SC-1:0] done_valid;
  logic [NUM_SC-1:0] done_ready;
  sched_done_t [NUM_SC-1:0] done;
  logic grp_req_valid;
  logic grp_req_ready;
  group_t grp_req;
  logic slot_valid;
  logic slot_ready;
  slot_op_t slot;
  logic [NUM_CHANNELS-1:0] ch_op_valid;
  logic [NUM_CHANNELS-1:0] ch_op_ready;
  ch_op_t [NUM_CHANNELS-1:0] ch_op;
  logic [NUM_CHANNELS-1:0] ch_cpl_valid;
  logic [NUM_CHANNELS-1:0] ch_cpl_ready;
  ch_cpl_t [NUM_CHANNELS-1:0] ch_cpl;
  logic ev_dropped_cpl;
  logic ev_erase;
  logic log_valid;
  log_entry_t log_entry;

  mft_sched u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_active        (1'b1),
      .i_job_valid     (job_valid),
      .o_job_ready     (job_ready),
      .i_job           (job),
      .o_done_valid    (done_valid),
      .i_done_ready    (done_ready),
      .o_done          (done),
      .o_grp_req_valid (grp_req_valid),
      .i_grp_req_ready (grp_req_ready),
      .o_grp_req       (grp_req),
      .i_slot_valid    (slot_valid),
      .o_slot_ready    (slot_ready),
      .i_slot          (slot),
      .o_ch_op_valid   (ch_op_valid),
      .i_ch_op_ready   (ch_op_ready),
      .o_ch_op         (ch_op),
      .i_ch_cpl_valid  (ch_cpl_valid),
      .o_ch_cpl_ready  (ch_cpl_ready),
      .i_ch_cpl        (ch_cpl),
      .o_ev_dropped_cpl(ev_dropped_cpl),
      .o_ev_erase      (ev_erase),
      .o_log_valid     (log_valid),
      .i_log_ready     (rst_n),
      .o_log           (log_entry)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // model of every job
  typedef enum int {
    J_PENDING,
    J_QUEUED,
    J_ISSUING,
    J_AT_SEQUENCER,
    J_COMPLETED,
    J_DELIVERED
  } job_state_e;

  typedef struct {
    int          client;
    int          cls;
    int          die;
    sched_job_t  job;
    longint      arrival;
    job_state_e  state;
    op_tag_t     tag;
    sched_done_t wanted;
    int          life;
    longint      due;
  } job_rec_t;

  typedef struct {
    ch_cpl_t     cpl;
    int unsigned ctx;
    bit          genuine;
  } cpl_item_t;

  job_rec_t rec[int unsigned];
  int unsigned waitq[NUM_DIES][NUM_CLASSES][$];
  int unsigned client_q[NUM_SC][$];
  int seq_reads[NUM_DIES];
  int seq_progs[NUM_DIES];
  int held_reads[NUM_DIES];
  int held_progs[NUM_DIES];
  int unsigned pend_q[NUM_CHANNELS][$];
  cpl_item_t cpl_q[NUM_CHANNELS][$];
  bit hold[NUM_CHANNELS];
  bit prog_open[NUM_CHANNELS];
  int unsigned prog_ctx[NUM_CHANNELS];
  int prog_next[NUM_CHANNELS];
  int prog_end[NUM_CHANNELS];

  // placement model: every slot op ever streamed, indexed by its handle
  slot_op_t all_slots[$];
  int slot_stream[$];
  int stream_first[$];
  int stream_len[$];
  group_t stream_group[$];
  int place_stream;
  int place_index;

  // knobs
  int life;
  longint cycle;
  longint last_progress;
  int unsigned next_ctx;
  bit gen_on;
  int gen_rate;
  int die_set[$];
  int inject_rate;
  int op_ready_rate;
  int done_ready_rate;
  int cpl_valid_rate;
  int latency_max;
  bit prio_check;
  int prio_checks;
  int errors;
  longint expected_drops;
  longint seen_drops;
  longint expected_erases;
  longint seen_erases;
  longint delivered;
  longint injected;
  longint recent_drops[$];

  // Dropped completions of the current epoch, per channel, until their log entry comes. A channel
  // holds one entry until the log takes it, so a stray that follows another on its channel within
  // STRAY_CLOSE cycles may go unlogged.
  localparam int STRAY_CLOSE = 20;
  op_tag_t stray_q[NUM_CHANNELS][$];
  longint last_stray_at[NUM_CHANNELS];
  longint strays_expected;
  longint strays_close;
  longint strays_logged;
  longint strays_logged_total;
  int share_accepted;
  int share_issued;
  bit share_count_on;

  function automatic bit op_is_read(input logic [1:0] op);
    return op == NOP_READ || op == NOP_READ_OOB;
  endfunction

  function automatic int unsigned rnd(input int unsigned n);
    return $urandom % n;
  endfunction

  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  // jobs carry their class in fields the scheduler passes through, so that a channel
  // operation names its job without looking at scheduler state
  task automatic add_job(input int client, input int die, input int cls, input logic [1:0] op);
    job_rec_t r;
    int unsigned ctx;
    ctx = next_ctx++;
    r.client = client;
    r.cls = cls;
    r.die = die;
    r.job = '0;
    r.job.cls = 3'(cls);
    r.job.op = op;
    r.job.ppa = ppa_t'($urandom);
    r.job.ppa.channel = 4'(die / DIES_PER_CHANNEL);
    r.job.ppa.die = 3'(die % DIES_PER_CHANNEL);
    r.job.ppa.block = {3'(cls), 7'($urandom)};
    if (op == NOP_ERASE) begin
      r.job.ppa.page = '0;
      r.job.ppa.slot = '0;
    end
    r.job.handle = {3'(cls), 29'(ctx)};
    r.job.group = {3'(cls), 5'(ctx)};
    r.job.ctx = ctx;
    r.arrival = 0;
    r.state = J_PENDING;
    r.tag = '0;
    r.wanted = '0;
    r.life = life;
    r.due = 0;
    rec[ctx] = r;
    client_q[client].push_back(ctx);
  endtask

  function automatic logic [1:0] op_for_class(input int cls);
    case (cls)
      int'(CLS_HOST_READ): return NOP_READ;
      int'(CLS_META): return rnd(2) != 0 ? NOP_PROGRAM : NOP_READ_OOB;
      int'(CLS_HOST_PROG): return NOP_PROGRAM;
      int'(CLS_RELOC): return rnd(2) != 0 ? NOP_PROGRAM : NOP_READ;
      default: return NOP_ERASE;
    endcase
  endfunction

  task automatic add_random_job();
    int cls;
    cls = int'(rnd(NUM_CLASSES));
    add_job(int'(rnd(NUM_SC)), die_set[rnd(die_set.size())], cls, op_for_class(cls));
  endtask

  // completion of a job at the sequencer
  function automatic cpl_item_t make_completion(input int unsigned ctx);
    cpl_item_t item;
    logic [2:0] status;
    sched_done_t wanted;
    item.ctx = ctx;
    item.genuine = 1'b1;
    item.cpl = '0;
    item.cpl.tag = rec[ctx].tag;
    case (rec[ctx].job.op)
      NOP_READ, NOP_READ_OOB: status = 3'(rnd(3));
      NOP_PROGRAM: status = rnd(4) == 0 ? CST_PROGRAM_FAIL : CST_CLEAN;
      default: status = rnd(4) == 0 ? CST_ERASE_FAIL : CST_CLEAN;
    endcase
    item.cpl.status = status;
    item.cpl.bucket = 3'($urandom);
    item.cpl.plane_mask = 4'($urandom);
    item.cpl.oob = {$urandom, $urandom, $urandom, $urandom};
    wanted.status = item.cpl.status;
    wanted.bucket = item.cpl.bucket;
    wanted.plane_mask = item.cpl.plane_mask;
    wanted.oob = item.cpl.oob;
    wanted.ppa = rec[ctx].job.ppa;
    wanted.ctx = ctx;
    rec[ctx].wanted = wanted;
    return item;
  endfunction

  function automatic cpl_item_t make_garbage(input int c);
    cpl_item_t item;
    int kind;
    item.ctx = 0;
    item.genuine = 1'b0;
    item.cpl = '0;
    item.cpl.status = 3'(rnd(5));
    item.cpl.oob = {$urandom, $urandom, $urandom, $urandom};
    item.cpl.tag = op_tag_t'($urandom);
    item.cpl.tag.epoch = cfg.epoch;
    kind = int'(rnd(5));
    // a tag of a job still at the sequencer, with a wrong epoch or generation
    if (kind >= 3 && pend_q[c].size() != 0) begin
      item.cpl.tag = rec[pend_q[c][rnd(pend_q[c].size())]].tag;
      if (kind == 3) begin
        item.cpl.tag.epoch = cfg.epoch ^ 4'(1 + rnd(15));
      end else begin
        item.cpl.tag.generation = !item.cpl.tag.generation;
      end
    end else begin
      case (kind)
        0: item.cpl.tag.index[10] = 1'b1;
        1: item.cpl.tag.index[2:0] = 3'(5 + rnd(3));
        2: item.cpl.tag.index[9:6] = 4'(c) ^ 4'(1 + rnd(15));
        default: item.cpl.tag.epoch = cfg.epoch ^ 4'(1 + rnd(15));
      endcase
    end
    return item;
  endfunction

  task automatic to_sequencer(input int unsigned ctx);
    int c;
    c = rec[ctx].die / DIES_PER_CHANNEL;
    rec[ctx].state = J_AT_SEQUENCER;
    rec[ctx].due = cycle + 2 + longint'(rnd(latency_max));
    pend_q[c].push_back(ctx);
  endtask

  task automatic complete_now(input int c, input int pick);
    int unsigned ctx;
    ctx = pend_q[c][pick];
    pend_q[c].delete(pick);
    cpl_q[c].push_back(make_completion(ctx));
    // a duplicate goes out before any later completion of this channel
    if (inject_rate != 0 && rnd(8) == 0) begin
      cpl_item_t dup;
      dup = cpl_q[c][$];
      dup.genuine = 1'b0;
      cpl_q[c].push_back(dup);
    end
  endtask

  // expected class of the next issue to a die whose state has settled
  task automatic check_priority(input int unsigned ctx);
    int d;
    int expected;
    int expected_young;
    bit any_aged;
    bit unsure;
    d = rec[ctx].die;
    expected = -1;
    expected_young = -1;
    any_aged = 1'b0;
    unsure = 1'b0;
    for (int k = 0; k < NUM_CLASSES; k++) begin
      if (waitq[d][k].size() != 0) begin
        int unsigned front;
        bit fits;
        longint age;
        front = waitq[d][k][0];
        fits = op_is_read(rec[front].job.op) ? held_reads[d] < READ_LIMIT :
            held_progs[d] < PROGRAM_LIMIT;
        age = cycle - rec[front].arrival;
        if (fits) begin
          if (age > longint'(cfg.age_limit) + longint'(AGE_MARGIN)) begin
            if (!any_aged) begin
              expected = k;
            end
            any_aged = 1'b1;
          end else if (age >= longint'(cfg.age_limit)) begin
            unsure = 1'b1;
          end
          if (expected_young < 0) begin
            expected_young = k;
          end
        end
      end
    end
    if (!any_aged) begin
      expected = expected_young;
    end
    if (!unsure) begin
      prio_checks++;
      if (expected != rec[ctx].cls) begin
        fail($sformatf("die %0d issued class %0d, expected class %0d", d, rec[ctx].cls, expected));
      end
    end
  endtask

  task automatic first_op(input int c, input ch_op_t op);
    int d;
    int cls;
    int unsigned ctx;
    int slot_index;
    d = int'(op.tag.index[9:3]);
    if (op.tag.index[10] || d / DIES_PER_CHANNEL != c || op.tag.epoch != cfg.epoch) begin
      fail($sformatf("channel %0d: bad tag %h", c, op.tag));
      return;
    end
    case (op.op)
      NOP_READ: cls = int'(op.handle[31:29]);
      NOP_PROGRAM: begin
        slot_index = int'(op.handle[30:0]);
        if (!op.handle[31] || slot_index >= all_slots.size()
            || stream_first[slot_stream[slot_index]] != slot_index) begin
          fail($sformatf("channel %0d: program does not start a group stream", c));
          return;
        end
        cls = int'(stream_group[slot_stream[slot_index]][7:5]);
      end
      default:  cls = int'(op.ppa.block[9:7]);
    endcase
    if (cls >= NUM_CLASSES || waitq[d][cls].size() == 0) begin
      fail($sformatf("channel %0d: operation for die %0d class %0d that has no job", c, d, cls));
      return;
    end
    ctx = waitq[d][cls][0];
    if (op.op != rec[ctx].job.op) begin
      fail($sformatf("die %0d class %0d: job %0d left out of order", d, cls, ctx));
      return;
    end
    if (op.op == NOP_PROGRAM) begin
      if (stream_group[slot_stream[slot_index]] != rec[ctx].job.group) begin
        fail($sformatf(
             "die %0d: program of group %h, expected group %h of job %0d",
             d,
             stream_group[slot_stream[slot_index]],
             rec[ctx].job.group,
             ctx
             ));
        return;
      end
    end else begin
      if (op.ppa != rec[ctx].job.ppa || op.handle != (op.op == NOP_READ ? rec[ctx].job.handle : '0)
          || op.oob != '0 || !op.last || op.pad) begin
        fail($sformatf("die %0d class %0d: operation %p does not match job %0d", d, cls, op, ctx));
        return;
      end
    end
    if ((op.tag.index[2:0] == 3'd0) == op_is_read(op.op) || op.tag.index[2:0] > 3'd4) begin
      fail($sformatf("job %0d: tag slot %0d for op %0d", ctx, op.tag.index[2:0], op.op));
    end
    if (prio_check) begin
      check_priority(ctx);
    end
    void'(waitq[d][cls].pop_front());
    rec[ctx].tag = op.tag;
    if (op_is_read(op.op)) begin
      seq_reads[d]++;
      held_reads[d]++;
      if (seq_reads[d] > READ_LIMIT)
        fail($sformatf("die %0d: %0d reads outstanding", d, seq_reads[d]));
    end else begin
      seq_progs[d]++;
      held_progs[d]++;
      if (seq_progs[d] > PROGRAM_LIMIT) begin
        fail($sformatf("die %0d: %0d programs or erases outstanding", d, seq_progs[d]));
      end
    end
    if (share_count_on && c == SHARE_CHANNEL) begin
      share_issued++;
    end
    if (op.op == NOP_PROGRAM) begin
      rec[ctx].state = J_ISSUING;
      prog_open[c] = 1'b1;
      prog_ctx[c] = ctx;
      prog_next[c] = slot_index;
      prog_end[c] = slot_index + stream_len[slot_stream[slot_index]];
    end else begin
      to_sequencer(ctx);
    end
  endtask

  task automatic program_op(input int c, input ch_op_t op);
    slot_op_t wanted;
    if (prog_next[c] >= prog_end[c]) begin
      fail($sformatf("channel %0d: program longer than its group", c));
      return;
    end
    wanted = all_slots[prog_next[c]];
    if (op.op != NOP_PROGRAM || op.tag != rec[prog_ctx[c]].tag || op.ppa != wanted.ppa
        || op.handle != wanted.handle || op.oob != wanted.oob || op.pad != wanted.pad
        || op.last != wanted.last) begin
      fail($sformatf("channel %0d: program operation %p, expected slot %p", c, op, wanted));
    end
    prog_next[c]++;
    if (op.last) begin
      prog_open[c] = 1'b0;
      to_sequencer(prog_ctx[c]);
    end
  endtask

  task automatic model_reset();
    foreach (waitq[d, k]) waitq[d][k].delete();
    for (int d = 0; d < NUM_DIES; d++) begin
      seq_reads[d]  = 0;
      seq_progs[d]  = 0;
      held_reads[d] = 0;
      held_progs[d] = 0;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      prog_open[c] = 1'b0;
      // client jobs not yet taken are sent again after reset
    end
    for (int k = 0; k < NUM_SC; k++) begin
      foreach (client_q[k][i]) begin
        rec[client_q[k][i]].life = life;
      end
    end
    place_stream = stream_first.size();
    place_index  = 0;
  endtask

  // handshakes and model, sampled before the edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (ch_cpl_ready != '1) begin
        fail("channel completion port not ready out of reset");
      end

      // client jobs
      for (int k = 0; k < NUM_SC; k++) begin
        if (job_valid[k] && job_ready[k]) begin
          int unsigned ctx;
          ctx = client_q[k].pop_front();
          rec[ctx].state = J_QUEUED;
          rec[ctx].arrival = cycle;
          rec[ctx].life = life;
          waitq[rec[ctx].die][rec[ctx].cls].push_back(ctx);
          if (share_count_on) share_accepted++;
        end
      end

      // group stream
      if (grp_req_valid && grp_req_ready) begin
        int n;
        n = 1 + int'(rnd(12));
        stream_first.push_back(all_slots.size());
        stream_len.push_back(n);
        stream_group.push_back(grp_req);
        for (int i = 0; i < n; i++) begin
          slot_op_t s;
          s.ppa = ppa_t'($urandom);
          s.handle = {1'b1, 31'(all_slots.size())};
          s.oob = {$urandom, $urandom, $urandom, $urandom};
          s.pad = 1'(rnd(2));
          s.last = i == n - 1;
          slot_stream.push_back(stream_first.size() - 1);
          all_slots.push_back(s);
        end
      end
      if (slot_valid && slot_ready) begin
        place_index++;
        if (place_index == stream_len[place_stream]) begin
          place_stream++;
          place_index = 0;
        end
      end

      // channel operations
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (ch_op_valid[c] && ch_op_ready[c]) begin
          if (prog_open[c]) begin
            program_op(c, ch_op[c]);
          end else begin
            first_op(c, ch_op[c]);
            if (ch_op[c].op == NOP_PROGRAM) begin
              program_op(c, ch_op[c]);
            end
          end
        end
      end

      // completions handed to the scheduler
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (ch_cpl_valid[c] && ch_cpl_ready[c]) begin
          cpl_item_t item;
          item = cpl_q[c].pop_front();
          if (item.genuine && rec[item.ctx].life == life) begin
            int d;
            d = rec[item.ctx].die;
            rec[item.ctx].state = J_COMPLETED;
            if (op_is_read(rec[item.ctx].job.op)) seq_reads[d]--;
            else seq_progs[d]--;
          end else begin
            expected_drops++;
            recent_drops.push_back(cycle);
            if (item.cpl.tag.epoch == cfg.epoch) begin
              strays_expected++;
              if (stray_q[c].size() != 0 && cycle - last_stray_at[c] < longint'(STRAY_CLOSE)) begin
                strays_close++;
              end
              stray_q[c].push_back(item.cpl.tag);
              last_stray_at[c] = cycle;
            end
          end
        end
      end

      // client completions
      for (int k = 0; k < NUM_SC; k++) begin
        if (done_valid[k] && done_ready[k]) begin
          int unsigned ctx;
          ctx = done[k].ctx;
          last_progress <= cycle;
          if (!rec.exists(
                  ctx
              ) || rec[ctx].life != life || rec[ctx].state != J_COMPLETED ||
                  rec[ctx].client != k) begin
            fail($sformatf("client %0d: unexpected completion of job %0d", k, ctx));
          end else begin
            if (done[k] != rec[ctx].wanted) begin
              fail($sformatf("job %0d: completion %p, expected %p", ctx, done[k], rec[ctx].wanted));
            end
            rec[ctx].state = J_DELIVERED;
            delivered++;
            if (op_is_read(rec[ctx].job.op)) held_reads[rec[ctx].die]--;
            else held_progs[rec[ctx].die]--;
            if (rec[ctx].job.op == NOP_ERASE && rec[ctx].wanted.status == CST_CLEAN) begin
              expected_erases++;
            end
          end
        end
      end

      if (ev_dropped_cpl) seen_drops++;
      if (ev_erase) seen_erases++;
      if (log_valid) on_log();

      // sequencer: finish due jobs in any order, and make up bad completions
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (!hold[c]) begin
          for (int i = pend_q[c].size() - 1; i >= 0; i--) begin
            if (rec[pend_q[c][i]].due <= cycle && rnd(2) == 0) begin
              complete_now(c, i);
            end
          end
        end
        if (inject_rate != 0 && int'(rnd(1000)) < inject_rate) begin
          cpl_q[c].push_back(make_garbage(c));
          injected++;
        end
      end
    end
    while (recent_drops.size() != 0 && recent_drops[0] + 40 < cycle) begin
      void'(recent_drops.pop_front());
    end
  end

  // stimulus, driven away from the sampling edge
  always @(negedge clk) begin
    if (gen_on && int'(rnd(100)) < gen_rate) begin
      add_random_job();
    end
    for (int k = 0; k < NUM_SC; k++) begin
      if (client_q[k].size() != 0 && (job_valid[k] || rnd(4) != 0)) begin
        job_valid[k] = 1'b1;
        job[k] = rec[client_q[k][0]].job;
      end else begin
        job_valid[k] = 1'b0;
        job[k] = sched_job_t'(JOB_W'({$urandom, $urandom, $urandom, $urandom}));
      end
      done_ready[k] = int'(rnd(100)) < done_ready_rate;
    end
    grp_req_ready = rnd(3) != 0;
    if (place_stream < stream_first.size() && (slot_valid || rnd(3) != 0)) begin
      slot_valid = 1'b1;
      slot = all_slots[stream_first[place_stream]+place_index];
    end else begin
      slot_valid = 1'b0;
      slot = slot_op_t'(SLOT_OP_W'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom}));
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      ch_op_ready[c] = int'(rnd(100)) < op_ready_rate;
      if (cpl_q[c].size() != 0 && (ch_cpl_valid[c] || int'(rnd(100)) < cpl_valid_rate)) begin
        ch_cpl_valid[c] = 1'b1;
        ch_cpl[c] = cpl_q[c][0].cpl;
      end else begin
        ch_cpl_valid[c] = 1'b0;
        ch_cpl[c] = ch_cpl_t'(CPL_W'({$urandom, $urandom, $urandom, $urandom, $urandom}));
      end
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > longint'(CYCLE_LIMIT)) begin
      $fatal(1, "cycle limit reached");
    end
    if (cycle - last_progress > longint'(PROGRESS_LIMIT)) begin
      $fatal(1, "no completion delivered for %0d cycles", PROGRESS_LIMIT);
    end
  end

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic int jobs_open();
    int n;
    n = 0;
    foreach (rec[ctx]) begin
      if (rec[ctx].life == life && rec[ctx].state != J_DELIVERED) n++;
    end
    return n;
  endfunction

  task automatic wait_all_delivered(input int limit);
    int waited;
    waited = 0;
    while (jobs_open() != 0) begin
      wait_cycles(10);
      waited += 10;
      if (waited > limit) begin
        fail($sformatf("%0d jobs still open after %0d cycles", jobs_open(), limit));
        foreach (rec[ctx]) begin
          if (rec[ctx].life == life && rec[ctx].state != J_DELIVERED && rec[ctx].state != J_PENDING) begin
            $display("  job %0d die %0d class %0d op %0d state %s", ctx, rec[ctx].die,
                     rec[ctx].cls, rec[ctx].job.op, rec[ctx].state.name());
          end
        end
        return;
      end
    end
  endtask

  task automatic on_log();
    int c;
    int found;
    c = int'(log_entry.ppa[19:16]);
    found = -1;
    if (log_entry.code != LOG_STRAY_CPL || log_entry.source != SRC_SCHED ||
        log_entry.info != '0 || log_entry.lba != '0 || log_entry.ppa[31:20] != '0) begin
      fail($sformatf("log entry code %0h source %0d info %0h lba %08h ppa %08h, expected a stray completion",
                     log_entry.code, log_entry.source, log_entry.info, log_entry.lba, log_entry.ppa));
      return;
    end
    foreach (stray_q[c][i]) begin
      if (found < 0 && stray_q[c][i] == op_tag_t'(log_entry.ppa[15:0])) found = i;
    end
    if (found < 0) begin
      fail($sformatf("channel %0d: stray completion with tag %04h logged, none dropped", c,
                     log_entry.ppa[15:0]));
    end else begin
      stray_q[c].delete(found);
      strays_logged++;
      strays_logged_total++;
    end
  endtask

  // the drop and erase counts of one reset period, before its reset
  task automatic check_event_counts(input bit exact);
    if (exact) begin
      if (strays_logged + strays_close < strays_expected) begin
        fail($sformatf("%0d stray completions logged, %0d dropped with the current epoch, %0d close behind another",
                       strays_logged, strays_expected, strays_close));
      end
      if (seen_drops != expected_drops) begin
        fail($sformatf("%0d completions dropped, expected %0d", seen_drops, expected_drops));
      end
      if (seen_erases != expected_erases) begin
        fail($sformatf("%0d erases counted, expected %0d", seen_erases, expected_erases));
      end
    end else begin
      if (seen_drops > expected_drops || expected_drops - seen_drops > longint'(recent_drops.size())) begin
        fail($sformatf(
             "%0d completions dropped before reset, expected %0d", seen_drops, expected_drops));
      end
      if (seen_erases < expected_erases || seen_erases > expected_erases + 16) begin
        fail($sformatf("%0d erases counted before reset, expected %0d", seen_erases, expected_erases
             ));
      end
    end
    $display("cycle %0d: %0d drops, %0d erases counted, %0d of %0d stray completions logged", cycle,
             seen_drops, seen_erases, strays_logged, strays_expected);
  endtask

  task automatic do_reset(input logic [EPOCH_W-1:0] epoch, input int length);
    @(negedge clk);
    rst_n = 1'b0;
    life++;
    model_reset();
    repeat (length) @(negedge clk);
    cfg.epoch = epoch;
    expected_drops = 0;
    seen_drops = 0;
    strays_expected = 0;
    strays_close = 0;
    strays_logged = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) stray_q[c].delete();
    expected_erases = 0;
    seen_erases = 0;
    recent_drops.delete();
    // a completion from before the reset in the very first cycle out of reset
    cpl_q[3].push_front('{
                        cpl: '{
                            tag: '{epoch: epoch ^ 4'h1, generation: 1'b0, index: 11'h0C0},
                            status: 3'd0,
                            bucket: 3'd0,
                            plane_mask: 4'd0,
                            oob: '0
                        },
                        ctx: 0, genuine: 1'b0});
    ch_cpl_valid[3] = 1'b1;
    ch_cpl[3] = cpl_q[3][0].cpl;
    rst_n = 1'b1;
  endtask

  task automatic release_one(input int c);
    if (pend_q[c].size() != 0) begin
      complete_now(c, int'(rnd(pend_q[c].size())));
    end
  endtask

  // held channel: complete its jobs one at a time with time to settle between
  task automatic drain_held(input int c, input int spacing);
    for (int guard = 0; guard < 400; guard++) begin
      wait_cycles(spacing);
      if (pend_q[c].size() == 0 && !prog_open[c]) begin
        return;
      end
      release_one(c);
    end
    fail("held channel does not drain");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    last_progress = 0;
    life = 0;
    next_ctx = 1;
    errors = 0;
    gen_on = 1'b0;
    gen_rate = 0;
    inject_rate = 0;
    op_ready_rate = 100;
    done_ready_rate = 100;
    cpl_valid_rate = 100;
    latency_max = 20;
    prio_check = 1'b0;
    prio_checks = 0;
    share_count_on = 1'b0;
    share_accepted = 0;
    share_issued = 0;
    delivered = 0;
    injected = 0;
    place_stream = 0;
    place_index = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) hold[c] = 1'b0;
    cfg = '0;
    cfg.epoch = 4'd1;
    cfg.age_limit = 32'h7FFF_FFFF;
    job_valid = '0;
    slot_valid = 1'b0;
    ch_cpl_valid = '0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    do_reset(4'd1, 3);

    // priority: die queues filled while every tag slot of the die is taken
    $display("phase: class priority");
    hold[PRIORITY_DIE/DIES_PER_CHANNEL] = 1'b1;
    for (int i = 0; i < 4; i++) add_job(0, PRIORITY_DIE, int'(CLS_HOST_READ), NOP_READ);
    add_job(1, PRIORITY_DIE, int'(CLS_HOST_PROG), NOP_PROGRAM);
    wait_cycles(200);
    for (int i = 0; i < 40; i++) begin
      int cls;
      cls = int'(rnd(NUM_CLASSES));
      add_job(int'(rnd(NUM_SC)), PRIORITY_DIE, cls, op_for_class(cls));
    end
    wait_cycles(300);
    prio_check = 1'b1;
    drain_held(PRIORITY_DIE / DIES_PER_CHANNEL, 80);
    wait_all_delivered(5000);
    prio_check = 1'b0;

    // aging: an erase older than the limit goes ahead of a younger host program
    $display("phase: aging");
    cfg.age_limit = 3000;
    add_job(1, PRIORITY_DIE, int'(CLS_HOST_PROG), NOP_PROGRAM);
    wait_cycles(100);
    add_job(3, PRIORITY_DIE, int'(CLS_ERASE), NOP_ERASE);
    wait_cycles(200);
    add_job(1, PRIORITY_DIE, int'(CLS_HOST_PROG), NOP_PROGRAM);
    wait_cycles(300);
    prio_check = 1'b1;
    release_one(PRIORITY_DIE / DIES_PER_CHANNEL);
    wait_cycles(4500);
    add_job(1, PRIORITY_DIE, int'(CLS_HOST_PROG), NOP_PROGRAM);
    add_job(0, PRIORITY_DIE, int'(CLS_META), NOP_PROGRAM);
    wait_cycles(500);
    drain_held(PRIORITY_DIE / DIES_PER_CHANNEL, 80);
    wait_all_delivered(5000);
    prio_check = 1'b0;
    hold[PRIORITY_DIE/DIES_PER_CHANNEL] = 1'b0;

    // class share: erases alone cannot take the reserves of the other classes
    $display("phase: class share");
    cfg.age_limit = 32'h7FFF_FFFF;
    hold[SHARE_CHANNEL] = 1'b1;
    share_count_on = 1'b1;
    for (int i = 0; i < CLASS_SHARE + 200; i++) begin
      add_job(3, SHARE_CHANNEL * DIES_PER_CHANNEL + int'(rnd(DIES_PER_CHANNEL)), int'(CLS_ERASE),
              NOP_ERASE);
    end
    wait_cycles(2 * CLASS_SHARE);
    if (share_accepted - share_issued != CLASS_SHARE) begin
      fail($sformatf(
           "erase class holds %0d descriptors, expected %0d",
           share_accepted - share_issued,
           CLASS_SHARE
           ));
    end
    add_job(0, SHARE_CHANNEL * DIES_PER_CHANNEL, int'(CLS_HOST_READ), NOP_READ);
    add_job(2, SHARE_CHANNEL * DIES_PER_CHANNEL + 1, int'(CLS_META), NOP_READ_OOB);
    wait_cycles(100);
    if (client_q[0].size() != 0 || client_q[2].size() != 0) begin
      fail("a class with an untouched reserve was refused");
    end
    share_count_on = 1'b0;
    hold[SHARE_CHANNEL] = 1'b0;
    latency_max = 4;
    wait_all_delivered(300000);
    latency_max = 20;

    // random traffic with backpressure, bad completions and aging
    $display("phase: random traffic");
    for (int ch = 0; ch < 4; ch++) begin
      for (int d = 0; d < 3; d++) die_set.push_back(ch * DIES_PER_CHANNEL + d);
    end
    die_set.push_back(PRIORITY_DIE);
    cfg.age_limit = 400;
    gen_on = 1'b1;
    gen_rate = 30;
    inject_rate = 20;
    op_ready_rate = 60;
    done_ready_rate = 60;
    cpl_valid_rate = 70;
    latency_max = 300;
    wait_cycles(8000);

    // reset in mid-traffic, twice
    for (int r = 0; r < 2; r++) begin
      $display("phase: reset in mid-traffic %0d", r);
      check_event_counts(1'b0);
      do_reset(4'(2 + r), 2 + r);
      wait_cycles(6000);
    end

    // drain
    $display("phase: drain");
    gen_on = 1'b0;
    wait_cycles(2000);
    inject_rate = 0;
    done_ready_rate = 100;
    op_ready_rate = 100;
    wait_all_delivered(50000);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (cpl_q[c].size() != 0 || pend_q[c].size() != 0) fail("sequencer still holds completions");
    end
    wait_cycles(100);
    check_event_counts(1'b1);
    if (u_dut.o_ch_op_valid != '0 || u_dut.o_done_valid != '0)
      fail("scheduler not idle at the end");

    $display("%0d jobs delivered, %0d priority decisions checked, %0d bad completions injected",
             delivered, prio_checks, injected);
    if (prio_checks < 30) fail("too few priority decisions checked");
    if (strays_logged_total == 0) fail("no stray completion logged");
    if (errors != 0) begin
      $fatal(1, "sched: FAILED with %0d errors", errors);
    end
    $display("sched: PASSED");
    $finish;
  end

endmodule
