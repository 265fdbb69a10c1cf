// Plays intake, placement, translation and the scheduler around mft_hazard. Expected values come
// from the ordering rules of the host path, per LBA and in acceptance order. Program failures ask
// the table whether the failed write is dropped, and the answer is checked against the chain.
// The models index their arrays with integers and read only the fields that they check.
/* verilator lint_off UNUSEDSIGNAL */
module hazard_tb #(
    parameter int UNITS = 64,
    parameter int BUCKETS = 4,
    parameter int CAM_ENTRIES = 2
);
  import mft_pkg::*;

  // the overflow phase fills the table only when it holds fewer LBAs than that phase writes
  localparam bit OVERFLOW_EXPECTED = 2 * BUCKETS * 4 + CAM_ENTRIES < 48;
  localparam int RSP_DEPTH = 8;
  localparam int MAX_IDS = 1 << 16;
  localparam int NUM_LBAS = 4096;
  localparam lba_t POISON_BASE = 32'h600;
  localparam int POISON_LBAS = 8;
  localparam int WATCHDOG = 20000;
  localparam int HOT_SLACK = 24;

  localparam int OP_READ = 0;
  localparam int OP_WRITE = 1;
  localparam int OP_DEALLOC = 2;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ports
  logic unit_valid;
  logic unit_ready;
  host_unit_t unit;
  logic punit_valid;
  logic punit_ready;
  place_unit_t punit;
  logic seq_valid;
  logic seq_ready;
  seq_report_t seq_report;
  logic prog_valid;
  logic prog_ready;
  prog_report_t prog_report;
  logic drop_query_valid;
  logic drop_query_ready;
  hz_idx_t drop_query_idx;
  logic drop_rsp_valid;
  logic drop_rsp_drop;
  logic drop_free_valid;
  logic drop_free_ready;
  handle_t drop_free_handle;
  logic xlook_valid;
  logic xlook_ready;
  xlate_req_t xlook;
  logic xlook_rsp_valid;
  xlate_rsp_t xlook_rsp;
  logic xcommit_valid;
  logic xcommit_ready;
  xlate_req_t xcommit;
  logic xcommit_rsp_valid;
  xlate_rsp_t xcommit_rsp;
  logic done_valid;
  logic done_ready;
  unit_done_t done;
  logic job_valid;
  logic job_ready;
  sched_job_t job;
  logic holder_valid;
  logic holder_ready;
  holder_t holder;
  logic retire_valid;
  logic retire;
  logic epoch_flip;
  logic epoch_drained;
  logic epoch;
  logic table_full;
  logic log_valid;
  log_entry_t log_entry;

  mft_hazard #(
      .UNITS      (UNITS),
      .BUCKETS    (BUCKETS),
      .CAM_ENTRIES(CAM_ENTRIES),
      .RSP_DEPTH  (RSP_DEPTH)
  ) u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_unit_valid          (unit_valid),
      .o_unit_ready          (unit_ready),
      .i_unit                (unit),
      .o_punit_valid         (punit_valid),
      .i_punit_ready         (punit_ready),
      .o_punit               (punit),
      .i_seq_report_valid    (seq_valid),
      .o_seq_report_ready    (seq_ready),
      .i_seq_report          (seq_report),
      .i_prog_report_valid   (prog_valid),
      .o_prog_report_ready   (prog_ready),
      .i_prog_report         (prog_report),
      .i_drop_query_valid    (drop_query_valid),
      .o_drop_query_ready    (drop_query_ready),
      .i_drop_query_idx      (drop_query_idx),
      .o_drop_rsp_valid      (drop_rsp_valid),
      .o_drop_rsp_drop       (drop_rsp_drop),
      .o_xlook_valid         (xlook_valid),
      .i_xlook_ready         (xlook_ready),
      .o_xlook               (xlook),
      .i_xlook_rsp_valid     (xlook_rsp_valid),
      .i_xlook_rsp           (xlook_rsp),
      .o_xcommit_valid       (xcommit_valid),
      .i_xcommit_ready       (xcommit_ready),
      .o_xcommit             (xcommit),
      .i_xcommit_rsp_valid   (xcommit_rsp_valid),
      .i_xcommit_rsp         (xcommit_rsp),
      .o_hz_done_valid       (done_valid),
      .i_hz_done_ready       (done_ready),
      .o_hz_done             (done),
      .o_read_job_valid      (job_valid),
      .i_read_job_ready      (job_ready),
      .o_read_job            (job),
      .o_holder_release_valid(holder_valid),
      .i_holder_release_ready(holder_ready),
      .o_holder_release      (holder),
      .o_drop_free_valid     (drop_free_valid),
      .i_drop_free_ready     (drop_free_ready),
      .o_drop_free_handle    (drop_free_handle),
      .o_log_valid           (log_valid),
      .i_log_ready           (rst_n),
      .o_log                 (log_entry),
      .i_read_retire_valid   (retire_valid),
      .i_read_retire         (retire),
      .i_epoch_flip          (epoch_flip),
      .o_epoch_drained       (epoch_drained),
      .o_epoch               (epoch),
      .o_seq_wait            (),
      .o_table_full          (table_full)
  );

  // random numbers
  longint unsigned rng;

  function automatic int unsigned rnd(input int unsigned range);
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return (range == 0) ? 0 : int'(rng[47:16] % range);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return rnd(100) < percent;
  endfunction

  function automatic entry_t random_ppa();
    ppa_t p;
    p = ppa_t'(rnd(32'hFFFF_FFFF));
    p.page = 11'(rnd(2046));
    return entry_t'(p);
  endfunction

  // model of every unit
  typedef struct {
    int op;
    lba_t lba;
    bit fua;
    handle_t handle;
    int arrive_cycle;
    bit hot_required;
    bit hot_allowed;
    int source;
    entry_t base;
    bit sent;
    bit seq_done;
    longint seq;
    bit prog_done;
    entry_t ppa;
    holder_t holder;
    bit update_sent;
    bit committed;
    bit completed;
    bit lost;
    bit dropped;
    bit freed;
    bit replacing;
    int replace_cycle;
  } unit_model_t;

  unit_model_t models[MAX_IDS];
  int next_id;
  int lba_list[NUM_LBAS][$];
  int lookups_sent[NUM_LBAS];
  int lookups_answered[NUM_LBAS];
  int last_commit_cycle[NUM_LBAS];
  entry_t map[NUM_LBAS];
  int hz_owner[UNITS];
  bit record_used[UNITS];
  int holders_due[1024];
  int drops;
  int replacements;

  // poisoned reads done less their log entries, per lba
  int poison_due[lba_t];
  int poison_logs;

  int cycle;
  int errors;
  int last_progress;
  int completed_count;
  int checks;

  // run control
  bit place_stall;
  bit fail_programs;
  int gen_mode;
  int hot_lba;
  int overflow_base;
  int gen_left;
  bit saw_table_full;
  int stall_cycles;
  int stall_start;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  function automatic int lba_index(input lba_t lba);
    return int'(lba % NUM_LBAS);
  endfunction

  function automatic int unit_id(input tag_t tag, input logic [COUNT_W-1:0] offset);
    return int'({offset[5:0], tag});
  endfunction

  function automatic entry_t expected_entry(input int id);
    int src;
    src = models[id].source;
    if (src < 0) begin
      return models[id].base;
    end
    return models[src].op == OP_DEALLOC ? ENTRY_UNMAPPED : models[src].ppa;
  endfunction

  // reads of the LBA ahead of its first open write or deallocate
  function automatic int clear_reads(input int l);
    int n;
    n = 0;
    foreach (lba_list[l][k]) begin
      int id;
      id = lba_list[l][k];
      if (models[id].op == OP_READ) begin
        n++;
      end else if (!models[id].committed) begin
        break;
      end
    end
    return n;
  endfunction

  function automatic int reads_before(input int l, input int id);
    int n;
    n = 0;
    foreach (lba_list[l][k]) begin
      if (lba_list[l][k] == id) begin
        break;
      end
      if (models[lba_list[l][k]].op == OP_READ) begin
        n++;
      end
    end
    return n;
  endfunction

  // pending model actions
  typedef struct {
    int due;
    int l;
    int id;
    entry_t entry;
    logic [XL_COOKIE_W-1:0] cookie;
    bit failed;
  } xrsp_t;

  // lookups answered as failed (an AXI error other than SLVERR), per lba, until their done
  int failed_due[int];
  int failed_reads;

  xrsp_t look_pending[$];
  xrsp_t commit_pending[$];
  int look_due_lba[NUM_LBAS];
  int commit_due_lba[NUM_LBAS];
  int placed[$];
  int programmed[$];
  seq_report_t seq_queue[$];
  prog_report_t prog_queue[$];
  int retire_due[$];
  bit retire_bit[$];
  longint seq_counter;

  // epochs as seen by garbage collection
  int outstanding_reads[$];
  int outstanding_epoch[$];
  int flip_snapshot[$];
  int flip_cycle;
  int flips;
  int drained_checks;

  // reads are told apart by a key given at their lookup
  int key_lba[MAX_IDS];
  int key_state[MAX_IDS];
  int next_read_key;
  int cookie_key[UNITS];

  function automatic void drop_outstanding(input int key);
    foreach (outstanding_reads[k]) begin
      if (outstanding_reads[k] == key) begin
        outstanding_reads.delete(k);
        break;
      end
    end
    foreach (flip_snapshot[k]) begin
      if (flip_snapshot[k] == key) begin
        flip_snapshot.delete(k);
        break;
      end
    end
    key_state[key%MAX_IDS] = 0;
  endfunction

  // the oldest translated read of the LBA takes the job, so a mismatch only makes the model
  // give up a read sooner than the design does
  function automatic int job_key(input int l);
    foreach (outstanding_reads[k]) begin
      int key;
      key = outstanding_reads[k];
      if (key_lba[key%MAX_IDS] == l && key_state[key%MAX_IDS] == 2) begin
        key_state[key%MAX_IDS] = 3;
        return key;
      end
    end
    return -1;
  endfunction

  task automatic model_reset();
    for (int l = 0; l < NUM_LBAS; l++) begin
      foreach (lba_list[l][k]) begin
        int id;
        id = lba_list[l][k];
        if (!models[id].completed) begin
          models[id].lost = 1'b1;
        end
      end
      lba_list[l].delete();
      lookups_sent[l] = 0;
      lookups_answered[l] = 0;
      look_due_lba[l] = 0;
      commit_due_lba[l] = 0;
      last_commit_cycle[l] = -1000;
    end
    poison_due.delete();
    failed_due.delete();
    look_pending.delete();
    commit_pending.delete();
    placed.delete();
    programmed.delete();
    seq_queue.delete();
    prog_queue.delete();
    retire_due.delete();
    retire_bit.delete();
    query_wait.delete();
    query_open.delete();
    replace_id.delete();
    replace_due.delete();
    outstanding_reads.delete();
    outstanding_epoch.delete();
    flip_snapshot.delete();
    for (int h = 0; h < 1024; h++) begin
      holders_due[h] = 0;
    end
    for (int i = 0; i < UNITS; i++) begin
      hz_owner[i] = -1;
    end
  endtask

  // unit generator
  task automatic new_unit();
    int   id;
    int   op;
    lba_t lba;
    id = next_id;
    case (gen_mode)
      0: begin
        lba = 32'h100 + lba_t'(rnd(10));
        op  = rnd(10) < 4 ? OP_READ : (rnd(10) < 7 ? OP_WRITE : OP_DEALLOC);
      end
      1: begin
        lba = lba_t'(hot_lba);
        op  = chance(80) ? OP_WRITE : (chance(50) ? OP_READ : OP_DEALLOC);
      end
      3: begin
        lba = POISON_BASE + lba_t'(rnd(POISON_LBAS));
        op  = chance(85) ? OP_READ : (chance(50) ? OP_WRITE : OP_DEALLOC);
      end
      default: begin
        lba = lba_t'(overflow_base + gen_left);
        op  = OP_WRITE;
      end
    endcase
    models[id] = '{
        op: op,
        lba: lba,
        fua: chance(25),
        handle: rnd(32'hFFFF_FFFF),
        arrive_cycle: 0,
        hot_required: 1'b0,
        hot_allowed: 1'b0,
        source: -1,
        base: '0,
        sent: 1'b0,
        seq_done: 1'b0,
        seq: 0,
        prog_done: 1'b0,
        ppa: '0,
        holder: '0,
        update_sent: 1'b0,
        committed: 1'b0,
        completed: 1'b0,
        lost: 1'b0,
        dropped: 1'b0,
        freed: 1'b0,
        replacing: 1'b0,
        replace_cycle: 0
    };
    unit <= '{
        op: unit_op_e'(op),
        fua: models[id].fua,
        lba: lba,
        handle: models[id].handle,
        tag: tag_t'(id),
        offset: COUNT_W'(id >> TAG_W)
    };
    unit_valid <= 1'b1;
  endtask

  task automatic unit_accepted();
    int id;
    int l;
    id = unit_id(unit.tag, unit.offset);
    l = lba_index(unit.lba);
    models[id].arrive_cycle = cycle;
    foreach (lba_list[l][k]) begin
      int p;
      p = lba_list[l][k];
      if (models[p].op != OP_READ) begin
        models[id].source = p;
      end
      if (models[p].op == OP_WRITE && !models[p].committed) begin
        models[id].hot_required = 1'b1;
      end
    end
    models[id].hot_allowed = models[id].hot_required || (cycle - last_commit_cycle[l] <= HOT_SLACK);
    models[id].base = map[l];
    lba_list[l].push_back(id);
    next_id++;
  endtask

  // checks on the outputs
  task automatic on_punit();
    int id;
    int l;
    id = unit_id(punit.tag, punit.offset);
    l  = lba_index(punit.lba);
    checks++;
    if (models[id].op == OP_READ || models[id].sent || models[id].lost) begin
      fail($sformatf("unit %0d sent to placement unexpectedly", id));
      return;
    end
    if (punit.lba != models[id].lba || punit.dealloc != (models[id].op == OP_DEALLOC) ||
        (models[id].op == OP_WRITE && (punit.handle != models[id].handle ||
        punit.fua != models[id].fua))) begin
      fail($sformatf("unit %0d placement payload differs", id));
    end
    // a write still open when the unit is sent was open when the table saw the unit
    models[id].hot_required = 1'b0;
    foreach (lba_list[l][k]) begin
      if (lba_list[l][k] == id) begin
        break;
      end
      if (models[lba_list[l][k]].op == OP_WRITE && !models[lba_list[l][k]].committed &&
          !models[lba_list[l][k]].dropped) begin
        models[id].hot_required = 1'b1;
      end
      if (models[lba_list[l][k]].dropped && !models[lba_list[l][k]].committed) begin
        models[id].hot_allowed = 1'b1;
      end
    end
    if (models[id].op == OP_WRITE && models[id].hot_required && !punit.hot_hint) begin
      fail($sformatf("unit %0d: hot hint missing behind an open write", id));
    end
    if (models[id].op == OP_WRITE && !models[id].hot_allowed && punit.hot_hint) begin
      fail($sformatf("unit %0d: hot hint without an open write", id));
    end
    foreach (lba_list[l][k]) begin
      int p;
      p = lba_list[l][k];
      if (p == id) begin
        break;
      end
      if (models[p].op != OP_READ && !models[p].seq_done) begin
        fail($sformatf("unit %0d reached placement before unit %0d had a sequence number", id, p));
      end
      if (models[p].replacing && models[id].arrive_cycle > models[p].replace_cycle) begin
        fail($sformatf("unit %0d reached placement before re-placed unit %0d was programmed", id,
                       p));
      end
    end
    if (lookups_answered[l] < reads_before(l, id)) begin
      fail($sformatf("unit %0d reached placement before an earlier read was translated", id));
    end
    models[id].sent = 1'b1;
    models[id].ppa  = random_ppa();
    if (hz_owner[int'(punit.hz_idx)%UNITS] >= 0) begin
      fail($sformatf("hazard index %0d given to two live units", punit.hz_idx));
    end
    hz_owner[int'(punit.hz_idx)%UNITS] = id;
    record_used[int'(punit.hz_idx)%UNITS] = 1'b1;
    placed.push_back(id);
  endtask

  task automatic on_lookup();
    int l;
    int due;
    l = lba_index(xlook.lba);
    checks++;
    if (xlook.op != XOP_LOOKUP) begin
      fail("lookup port carried another operation");
    end
    lookups_sent[l]++;
    if (lookups_sent[l] > clear_reads(l)) begin
      fail($sformatf("read of LBA %0h looked up ahead of an open write or deallocate", xlook.lba));
    end
    due = cycle + 1 + rnd(rnd(4) == 0 ? 60 : 8);
    if (due <= look_due_lba[l]) begin
      due = look_due_lba[l] + 1;
    end
    look_due_lba[l] = due;
    look_pending.push_back('{due: due, l: l, id: -1, entry: map[l], cookie: xlook.cookie,
                             failed: rnd(50) == 0});
    key_lba[next_read_key%MAX_IDS] = l;
    key_state[next_read_key%MAX_IDS] = 1;
    cookie_key[int'(xlook.cookie)%UNITS] = next_read_key;
    record_used[int'(xlook.cookie)%UNITS] = 1'b1;
    outstanding_reads.push_back(next_read_key);
    next_read_key++;
  endtask

  task automatic on_commit();
    int id;
    int l;
    int due;
    entry_t want;
    id = hz_owner[int'(xcommit.cookie)%UNITS];
    l  = lba_index(xcommit.lba);
    checks++;
    if (xcommit.op != XOP_UPDATE || id < 0) begin
      fail("commit port carried an unknown request");
      return;
    end
    want = models[id].op == OP_DEALLOC ? ENTRY_UNMAPPED : models[id].ppa;
    if (xcommit.expected != (models[id].op == OP_DEALLOC ? entry_t'(models[id].seq[23:0]) : '0))
    begin
      fail($sformatf("unit %0d update carries %08h, not its sequence number's low bits", id,
                     xcommit.expected));
    end
    if (xcommit.lba != models[id].lba || xcommit.new_entry != want) begin
      fail($sformatf(
           "unit %0d update payload differs: lba %0h/%0h entry %08h/%08h",
           id,
           xcommit.lba,
           models[id].lba,
           xcommit.new_entry,
           want
           ));
    end
    if (!models[id].seq_done || (models[id].op == OP_WRITE && !models[id].prog_done) ||
        models[id].update_sent || models[id].dropped) begin
      fail($sformatf("unit %0d updated before its program report", id));
    end
    foreach (lba_list[l][k]) begin
      int p;
      p = lba_list[l][k];
      if (p == id) begin
        break;
      end
      if (models[p].op != OP_READ && !models[p].committed && !models[p].dropped) begin
        fail($sformatf("unit %0d updated ahead of earlier unit %0d", id, p));
      end
    end
    if (lookups_answered[l] < reads_before(l, id)) begin
      fail($sformatf("unit %0d updated ahead of an earlier read", id));
    end
    models[id].update_sent = 1'b1;
    map[l] = want;
    due = cycle + 1 + rnd(rnd(4) == 0 ? 60 : 8);
    if (due <= commit_due_lba[l]) begin
      due = commit_due_lba[l] + 1;
    end
    commit_due_lba[l] = due;
    commit_pending.push_back('{due: due, l: l, id: id, entry: want, cookie: xcommit.cookie,
                               failed: 1'b0});
  endtask

  task automatic on_done();
    int id;
    entry_t want;
    id = unit_id(done.tag, done.offset);
    checks++;
    if (models[id].completed || models[id].lost) begin
      fail($sformatf("unit %0d completed twice", id));
      return;
    end
    if (models[id].op == OP_READ && done.status == HST_INTERNAL_ERROR) begin
      if (!failed_due.exists(lba_index(models[id].lba)) || failed_due[lba_index(models[id].lba)] == 0)
      begin
        fail($sformatf("read %0d done INTERNAL_ERROR without a failed lookup", id));
      end else begin
        failed_due[lba_index(models[id].lba)]--;
        failed_reads++;
      end
    end else if (models[id].op == OP_READ) begin
      want = expected_entry(id);
      if (!((want == ENTRY_UNMAPPED && done.status == HST_DEALLOCATED) ||
            (want == ENTRY_POISON && done.status == HST_MEDIA_ERROR))) begin
        fail($sformatf("read %0d done with status %0d, expected entry %08h", id, done.status, want
             ));
      end
    end else begin
      if (done.status != HST_OK || !models[id].committed ||
          (models[id].op == OP_WRITE && !models[id].fua)) begin
        fail($sformatf("unit %0d done unexpectedly", id));
      end
    end
    if (models[id].op == OP_READ && done.status == HST_MEDIA_ERROR) begin
      poison_due[models[id].lba] = poison_due.exists(models[id].lba) ?
          poison_due[models[id].lba] + 1 : 1;
    end
    models[id].completed = 1'b1;
    completed_count++;
  endtask

  task automatic on_log();
    checks++;
    if (log_entry.code != LOG_POISON_READ || log_entry.source != SRC_HAZARD ||
        log_entry.info != '0 || log_entry.ppa != '0) begin
      fail($sformatf("log entry code %0h source %0d info %0h ppa %08h, expected a poisoned read",
                     log_entry.code, log_entry.source, log_entry.info, log_entry.ppa));
    end
    poison_due[log_entry.lba] = poison_due.exists(log_entry.lba) ?
        poison_due[log_entry.lba] - 1 : -1;
    poison_logs++;
  endtask

  task automatic on_job();
    int id;
    read_ctx_t ctx;
    entry_t want;
    ctx = read_ctx_t'(job.ctx);
    id  = unit_id(ctx.tag, ctx.offset);
    checks++;
    if (models[id].op != OP_READ || models[id].completed || models[id].lost) begin
      fail($sformatf("read job for unit %0d unexpected", id));
      return;
    end
    want = expected_entry(id);
    if (job.ppa != want || job.handle != models[id].handle || job.cls != CLS_HOST_READ ||
        job.op != NOP_READ) begin
      fail($sformatf("read %0d job reads %08h, expected %08h", id, job.ppa, want));
    end
    models[id].completed = 1'b1;
    completed_count++;
    retire_due.push_back(cycle + 2 + rnd(40));
    retire_bit.push_back(ctx.read_epoch);
    retire_key.push_back(job_key(lba_index(models[id].lba)));
  endtask

  // a dropped write's handle comes back once the unit behind it has committed
  task automatic on_drop_free();
    int found;
    checks++;
    found = -1;
    for (int id = 0; id < next_id; id++) begin
      if (models[id].dropped && !models[id].freed && !models[id].lost &&
          models[id].handle == drop_free_handle) begin
        found = id;
      end
    end
    if (found < 0) begin
      fail($sformatf("handle %08h released for no dropped write", drop_free_handle));
    end else if (!models[found].committed) begin
      fail($sformatf("handle of dropped unit %0d released before the unit behind it committed",
                     found));
    end else begin
      models[found].freed = 1'b1;
    end
  endtask

  task automatic on_holder();
    checks++;
    if (holders_due[holder] == 0) begin
      fail($sformatf("holder %0d released without a commit", holder));
    end else begin
      holders_due[holder]--;
    end
  endtask

  // deliver one due response per port and cycle
  task automatic drive_responses();
    int pick;
    xlook_rsp_valid   <= 1'b0;
    xcommit_rsp_valid <= 1'b0;
    pick = -1;
    foreach (look_pending[k]) begin
      if (look_pending[k].due <= cycle && (pick < 0 || look_pending[k].due < look_pending[pick].due))
      begin
        pick = k;
      end
    end
    if (pick >= 0) begin
      xlook_rsp_valid <= 1'b1;
      // a failed lookup carries POISON and the poisoned flag, as the translation engine sends it
      xlook_rsp <= '{
          old_entry: look_pending[pick].failed ? ENTRY_POISON : look_pending[pick].entry,
          success: !look_pending[pick].failed,
          poisoned: look_pending[pick].failed,
          cookie: look_pending[pick].cookie
      };
      lookups_answered[look_pending[pick].l]++;
      if (look_pending[pick].failed) begin
        failed_due[look_pending[pick].l] = failed_due.exists(look_pending[pick].l) ?
            failed_due[look_pending[pick].l] + 1 : 1;
      end
      if (look_pending[pick].failed || look_pending[pick].entry == ENTRY_UNMAPPED
          || look_pending[pick].entry == ENTRY_POISON) begin
        drop_outstanding(cookie_key[int'(look_pending[pick].cookie)%UNITS]);
      end else begin
        key_state[cookie_key[int'(look_pending[pick].cookie)%UNITS]%MAX_IDS] = 2;
      end
      look_pending.delete(pick);
    end
    pick = -1;
    foreach (commit_pending[k]) begin
      if (commit_pending[k].due <= cycle &&
          (pick < 0 || commit_pending[k].due < commit_pending[pick].due)) begin
        pick = k;
      end
    end
    if (pick >= 0) begin
      int id;
      id = commit_pending[pick].id;
      xcommit_rsp_valid <= 1'b1;
      xcommit_rsp <= '{
          old_entry: '0,
          success: 1'b1,
          poisoned: 1'b0,
          cookie: commit_pending[pick].cookie
      };
      models[id].committed = 1'b1;
      last_commit_cycle[commit_pending[pick].l] = cycle;
      holders_due[models[id].holder]++;
      hz_owner[int'(commit_pending[pick].cookie)%UNITS] = -1;
      if (models[id].op == OP_WRITE && !models[id].fua) begin
        models[id].completed = 1'b1;
        completed_count++;
      end
      wake_dropped(commit_pending[pick].l, id);
      commit_pending.delete(pick);
    end
  endtask

  int retire_key[$];

  // the run of dropped writes just ahead of a committed unit is done with it
  function automatic void wake_dropped(input int l, input int id);
    int at;
    at = -1;
    foreach (lba_list[l][k]) begin
      if (lba_list[l][k] == id) begin
        at = k;
      end
    end
    for (int k = at - 1; k >= 0; k--) begin
      int p;
      p = lba_list[l][k];
      if (!models[p].dropped || models[p].committed) begin
        break;
      end
      models[p].committed = 1'b1;
      holders_due[models[p].holder]++;
      hz_owner[hz_index_of(p)] = -1;
      if (!models[p].fua) begin
        models[p].completed = 1'b1;
        completed_count++;
      end
    end
  endfunction

  // program failures ask whether the write is dropped
  int query_wait[$];
  int query_open[$];

  // a re-placed write waits a program time, so later units of its LBA arrive meanwhile
  int replace_id[$];
  int replace_due[$];

  task automatic drive_query();
    if (!drop_query_valid || drop_query_ready) begin
      drop_query_valid <= 1'b0;
      if (query_wait.size() != 0 && chance(70)) begin
        drop_query_idx   <= hz_idx_t'(hz_index_of(query_wait[0]));
        drop_query_valid <= 1'b1;
      end
    end
  endtask

  task automatic on_query();
    query_open.push_back(query_wait.pop_front());
  endtask

  // A drop needs a later write or deallocate behind the unit. One that has reached placement by
  // the answer was linked before the query was taken, so the unit must then be dropped.
  task automatic on_drop_answer();
    int id;
    int l;
    int at;
    int next;
    checks++;
    if (query_open.size() == 0) begin
      fail("drop answer without a query");
      return;
    end
    id = query_open.pop_front();
    l = lba_index(models[id].lba);
    at = -1;
    next = -1;
    foreach (lba_list[l][k]) begin
      if (at >= 0 && next < 0) begin
        next = lba_list[l][k];
      end
      if (lba_list[l][k] == id) begin
        at = k;
      end
    end
    if (drop_rsp_drop) begin
      if (next < 0 || models[next].op == OP_READ) begin
        fail($sformatf("unit %0d dropped without a later write or deallocate", id));
      end
      models[id].dropped = 1'b1;
      models[id].replacing = 1'b0;
      drops++;
    end else begin
      if (next >= 0 && models[next].op != OP_READ && models[next].sent) begin
        fail($sformatf("unit %0d placed again behind unit %0d, which holds a number", id, next));
      end
      models[id].replacing = 1'b1;
      models[id].replace_cycle = cycle;
      models[id].ppa = random_ppa();
      replace_id.push_back(id);
      replace_due.push_back(cycle + 50 + rnd(250));
      replacements++;
    end
  endtask

  // placement: sequence numbers and program reports in random order
  task automatic drive_place();
    if (!seq_valid || seq_ready) begin
      seq_valid <= 1'b0;
      if (seq_queue.size() != 0 && chance(70)) begin
        seq_report <= seq_queue.pop_front();
        seq_valid  <= 1'b1;
      end
    end
    if (!prog_valid || prog_ready) begin
      prog_valid <= 1'b0;
      if (prog_queue.size() != 0 && chance(70)) begin
        prog_report <= prog_queue.pop_front();
        prog_valid  <= 1'b1;
      end
    end
    if (!place_stall && placed.size() != 0 && chance(30)) begin
      int k;
      int id;
      k  = rnd(placed.size());
      id = placed[k];
      placed.delete(k);
      seq_counter += 1 + longint'(rnd(70000));
      models[id].seq = seq_counter;
      models[id].holder = holder_t'(rnd(1024));
      seq_queue.push_back('{hz_idx: hz_idx_t'(hz_index_of(id)), seq: seq_t'(seq_counter),
                          holder: models[id].holder});
    end
    if (replace_due.size() != 0 && replace_due[0] <= cycle) begin
      programmed.push_back(replace_id.pop_front());
      void'(replace_due.pop_front());
    end
    if (programmed.size() != 0 && chance(25)) begin
      int k;
      int id;
      k  = rnd(programmed.size());
      id = programmed[k];
      programmed.delete(k);
      if (fail_programs && chance(12)) begin
        query_wait.push_back(id);
      end else begin
        prog_queue.push_back('{hz_idx: hz_idx_t'(hz_index_of(id)), ppa: models[id].ppa});
      end
    end
  endtask

  function automatic int hz_index_of(input int id);
    for (int i = 0; i < UNITS; i++) begin
      if (hz_owner[i] == id) begin
        return i;
      end
    end
    return 0;
  endfunction

  // the scheduler and intake return read retires
  task automatic drive_retire();
    retire_valid <= 1'b0;
    epoch_flip   <= 1'b0;
    if (retire_due.size() != 0 && retire_due[0] <= cycle) begin
      int key;
      retire_valid <= 1'b1;
      retire <= retire_bit[0];
      key = retire_key.pop_front();
      if (key >= 0) begin
        drop_outstanding(key);
      end
      void'(retire_due.pop_front());
      retire_bit.delete(0);
    end else if (chance(2)) begin
      // garbage collection flips only when the old epoch is drained, and the drained flag is
      // sampled here before it reflects a flip of the previous cycle
      if (epoch_drained && flip_snapshot.size() == 0 && cycle > flip_cycle + 1) begin
        epoch_flip <= 1'b1;
        flip_snapshot = outstanding_reads;
        flip_cycle = cycle;
        flips++;
      end
    end
  endtask

  // backpressure
  task automatic drive_ready();
    punit_ready   <= chance(place_stall ? 90 : 60);
    xlook_ready   <= chance(70);
    xcommit_ready <= chance(70);
    done_ready    <= chance(60);
    job_ready     <= chance(60);
    holder_ready  <= chance(70);
    drop_free_ready <= chance(70);
  endtask

  initial begin
    int seed;
    int reset_at;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rst_n = 1'b0;
    rng   = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    for (int l = 0; l < NUM_LBAS; l++) begin
      map[l] = ENTRY_UNMAPPED;
      if (l % 7 == 3) begin
        map[l] = ENTRY_POISON;
      end else if (l % 3 == 1) begin
        map[l] = random_ppa();
      end
    end
    next_id = 0;
    errors = 0;
    checks = 0;
    completed_count = 0;
    next_read_key = 0;
    seq_counter = 0;
    flips = 0;
    flip_cycle = 0;
    drained_checks = 0;
    model_reset();
    unit_valid = 1'b0;
    seq_valid = 1'b0;
    prog_valid = 1'b0;
    xlook_rsp_valid = 1'b0;
    xcommit_rsp_valid = 1'b0;
    retire_valid = 1'b0;
    epoch_flip = 1'b0;
    place_stall = 1'b0;
    fail_programs = 1'b1;
    drop_query_valid = 1'b0;
    drops = 0;
    replacements = 0;
    saw_table_full = 1'b0;
    gen_mode = 0;
    reset_at = 3000 + int'(rnd(500));

    cycle = 0;
    last_progress = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // phases: mixed traffic with a reset inside, hot rewrite bursts, bucket overflow, drain
    run_phase(0, 3000, reset_at);
    for (int b = 0; b < 6; b++) begin
      hot_lba = 32'h400 + b;
      run_phase(1, 40, -1);
      run_phase(0, 60, -1);
    end
    drain();

    // reads of poisoned entries until a write or deallocate replaces them
    for (int l = 0; l < POISON_LBAS; l++) begin
      map[lba_index(POISON_BASE+lba_t'(l))] = ENTRY_POISON;
    end
    run_phase(3, 200, -1);
    drain();
    overflow_base = 32'h800;
    place_stall   = 1'b1;
    run_phase(2, 48, -1);
    place_stall = 1'b0;
    drain();
    check_end();
  end

  task automatic run_phase(input int mode, input int count, input int reset_at);
    gen_mode = mode;
    gen_left = count;
    stall_start = cycle;
    while (gen_left > 0 || unit_valid) begin
      @(posedge clk);
      step();
      if (reset_at > 0 && cycle == reset_at) begin
        do_reset();
      end
      if (!unit_valid && gen_left > 0 && (mode == 1 || chance(60))) begin
        gen_left--;
        new_unit();
      end
      if (mode == 2 && place_stall) begin
        if (!unit_ready && table_full) begin
          saw_table_full = 1'b1;
          stall_cycles++;
        end
        // hold placement long enough to show the stall, then let it go
        if (stall_cycles > 300 || cycle - stall_start > 5000) begin
          place_stall = 1'b0;
        end
      end
    end
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    unit_valid <= 1'b0;
    seq_valid <= 1'b0;
    prog_valid <= 1'b0;
    xlook_rsp_valid <= 1'b0;
    xcommit_rsp_valid <= 1'b0;
    retire_valid <= 1'b0;
    epoch_flip <= 1'b0;
    drop_query_valid <= 1'b0;
    repeat (3) @(posedge clk);
    model_reset();
    retire_key.delete();
    rst_n <= 1'b1;
    $display("reset in mid-traffic at cycle %0d", cycle);
  endtask

  task automatic drain();
    int start;
    start = cycle;
    while (!all_done()) begin
      @(posedge clk);
      step();
      if (cycle - start > 200000) begin
        fail("drain did not finish");
        break;
      end
    end
    repeat (200) begin
      @(posedge clk);
      step();
    end
  endtask

  function automatic bit all_done();
    for (int id = 0; id < next_id; id++) begin
      if (!models[id].lost && !models[id].completed) begin
        return 1'b0;
      end
    end
    return retire_due.size() == 0 && look_pending.size() == 0 && commit_pending.size() == 0;
  endfunction

  // one cycle of every model, sampled before the clock edge updates the design
  task automatic step();
    cycle++;
    if (rst_n) begin
      if (unit_valid && unit_ready) begin
        unit_accepted();
        unit_valid <= 1'b0;
        last_progress = cycle;
      end
      if (punit_valid && punit_ready) begin
        on_punit();
        last_progress = cycle;
      end
      if (xlook_valid && xlook_ready) begin
        on_lookup();
        last_progress = cycle;
      end
      if (xcommit_valid && xcommit_ready) begin
        on_commit();
        last_progress = cycle;
      end
      if (done_valid && done_ready) begin
        on_done();
        last_progress = cycle;
      end
      if (log_valid) begin
        on_log();
      end
      if (job_valid && job_ready) begin
        on_job();
        last_progress = cycle;
      end
      if (drop_free_valid && drop_free_ready) begin
        on_drop_free();
        last_progress = cycle;
      end
      if (holder_valid && holder_ready) begin
        on_holder();
        last_progress = cycle;
      end
      if (seq_valid && seq_ready) begin
        int id;
        id = hz_owner[int'(seq_report.hz_idx)%UNITS];
        models[id].seq_done = 1'b1;
        if (models[id].op == OP_WRITE) begin
          programmed.push_back(id);
        end
      end
      if (prog_valid && prog_ready) begin
        models[hz_owner[int'(prog_report.hz_idx)%UNITS]].prog_done = 1'b1;
        models[hz_owner[int'(prog_report.hz_idx)%UNITS]].replacing = 1'b0;
      end
      if (drop_query_valid && drop_query_ready) begin
        on_query();
      end
      if (drop_rsp_valid) begin
        on_drop_answer();
        last_progress = cycle;
      end
      // the old epoch must hold every read looked up before the flip
      if (epoch_drained && flip_snapshot.size() != 0 && cycle > flip_cycle + 1) begin
        fail($sformatf(
             "epoch drained with %0d reads of the old epoch outstanding", flip_snapshot.size()));
        flip_snapshot.delete();
      end
      if (epoch_drained && flip_snapshot.size() == 0 && flips != 0) begin
        drained_checks++;
      end
      drive_responses();
      drive_place();
      drive_query();
      drive_retire();
      drive_ready();
    end
    if (cycle - last_progress > WATCHDOG) begin
      dump_open();
      $fatal(1, "watchdog: no progress for %0d cycles at cycle %0d", WATCHDOG, cycle);
    end
  endtask

  task automatic dump_open();
    for (int id = 0; id < next_id; id++) begin
      if (!models[id].lost && !models[id].completed) begin
        $display("open unit %0d op %0d lba %0h sent %0d seq %0d prog %0d upd %0d committed %0d",
                 id, models[id].op, models[id].lba, models[id].sent, models[id].seq_done,
                 models[id].prog_done, models[id].update_sent, models[id].committed);
      end
    end
    $display("unit_valid %0d ready %0d table_full %0d place_stall %0d placed %0d programmed %0d",
             unit_valid, unit_ready, table_full, place_stall, placed.size(), programmed.size());
  endtask

  task automatic check_end();
    int open_holders;
    open_holders = 0;
    for (int h = 0; h < 1024; h++) begin
      open_holders += holders_due[h];
    end
    if (open_holders != 0) begin
      fail($sformatf("%0d holders never released", open_holders));
    end
    // a long run on a small table must have used every unit record
    if (next_id > 16 * UNITS) begin
      for (int i = 0; i < UNITS; i++) begin
        if (!record_used[i]) begin
          fail($sformatf("unit record %0d never used", i));
        end
      end
    end
    if (OVERFLOW_EXPECTED && !saw_table_full) begin
      fail("bucket overflow never stalled the unit channel");
    end
    if (!epoch_drained) begin
      fail("read epoch not drained after the run");
    end
    if (flips == 0) begin
      fail("no epoch flip exercised");
    end
    for (int id = 0; id < next_id; id++) begin
      if (models[id].dropped && !models[id].lost && !models[id].freed) begin
        fail($sformatf("handle of dropped unit %0d never released", id));
      end
    end
    foreach (poison_due[l]) begin
      if (poison_due[l] != 0) begin
        fail($sformatf("lba %0h: %0d poisoned reads without their log entry", l, poison_due[l]));
      end
    end
    if (poison_logs == 0) begin
      fail("no poisoned read logged");
    end
    foreach (failed_due[l]) begin
      if (failed_due[l] != 0) begin
        fail($sformatf("lba index %0d: %0d failed lookups without an INTERNAL_ERROR done", l,
                       failed_due[l]));
      end
    end
    if (failed_reads == 0) begin
      fail("no failed lookup was answered INTERNAL_ERROR");
    end
    $display("hazard: %0d reads done INTERNAL_ERROR after a failed lookup", failed_reads);
    if (drops == 0 || replacements == 0) begin
      fail($sformatf("program failures gave %0d drops and %0d re-placements", drops,
                     replacements));
    end
    $display(
        "hazard: %0d units, %0d completed, %0d checks, %0d epoch flips, %0d drops, %0d re-placements, %0d poisoned reads logged, overflow stall %0d cycles",
        next_id, completed_count, checks, flips, drops, replacements, poison_logs, stall_cycles);
    if (errors != 0) begin
      $fatal(1, "hazard: FAILED with %0d errors", errors);
    end
    $display("hazard: PASSED");
    $finish;
  endtask

endmodule
/* verilator lint_on UNUSEDSIGNAL */
