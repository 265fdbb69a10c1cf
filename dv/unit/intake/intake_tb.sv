// Plays the host, the hazard table, placement and the scheduler around mft_intake. Expected records
// follow the host command rules: validation order, splitting and completion per opcode.
// The models keep codes and offsets in integers and read only the fields that they check.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module intake_tb;
  import mft_pkg::*;

  localparam int MAX_CMDS = 4096;
  localparam int TAG_POOL = 24;
  localparam lba_t MAX_LBA = 32'd5000;
  localparam int WATCHDOG = 20000;

  logic clk;
  logic rst_n;
  logic running;
  mft_cfg_t cfg;

  logic cmd_valid;
  logic cmd_ready;
  host_desc_t cmd;
  logic cpl_valid;
  logic cpl_ready;
  host_cpl_t cpl;
  logic unit_valid;
  logic unit_ready;
  host_unit_t unit;
  logic flush_valid;
  logic flush_ready;
  tag_t flush;
  logic flush_done_valid;
  logic flush_done_ready;
  tag_t flush_done;
  logic ack_valid;
  logic ack_ready;
  unit_done_t ack;
  logic hz_done_valid;
  logic hz_done_ready;
  unit_done_t hz_done;
  logic read_done_valid;
  logic read_done_ready;
  sched_done_t read_done;
  logic retire_valid;
  logic retire;
  logic log_valid;
  logic log_ready;
  log_entry_t log_entry;
  logic ev_cmd_error;

  mft_intake u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_running          (running),
      .i_cfg              (cfg),
      .i_cmd_valid        (cmd_valid),
      .o_cmd_ready        (cmd_ready),
      .i_cmd              (cmd),
      .o_cpl_valid        (cpl_valid),
      .i_cpl_ready        (cpl_ready),
      .o_cpl              (cpl),
      .o_unit_valid       (unit_valid),
      .i_unit_ready       (unit_ready),
      .o_unit             (unit),
      .o_flush_valid      (flush_valid),
      .i_flush_ready      (flush_ready),
      .o_flush            (flush),
      .i_flush_done_valid (flush_done_valid),
      .o_flush_done_ready (flush_done_ready),
      .i_flush_done       (flush_done),
      .i_ack_valid        (ack_valid),
      .o_ack_ready        (ack_ready),
      .i_ack              (ack),
      .i_hz_done_valid    (hz_done_valid),
      .o_hz_done_ready    (hz_done_ready),
      .i_hz_done          (hz_done),
      .i_read_done_valid  (read_done_valid),
      .o_read_done_ready  (read_done_ready),
      .i_read_done        (read_done),
      .o_read_retire_valid(retire_valid),
      .o_read_retire      (retire),
      .o_log_valid        (log_valid),
      .i_log_ready        (log_ready),
      .o_log              (log_entry),
      .o_ev_cmd_error     (ev_cmd_error)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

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

  // reference CRC-32C, bitwise over the first twelve OOB bytes
  function automatic logic [31:0] crc32c(input logic [95:0] data);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < 96; i++) begin
      crc = (crc >> 1) ^ ((crc[0] ^ data[i]) ? 32'h82F6_3B78 : 32'h0);
    end
    return ~crc;
  endfunction

  // commands as the host sees them
  typedef struct {
    int opcode;
    tag_t tag;
    lba_t lba;
    int count;
    handle_t handle;
    bit fua;
    int reject;
    int units_seen;
    int events_done;
    bit media;
    bit final_seen;
    bit lost;
    int unit_records_due;
  } cmd_model_t;

  cmd_model_t cmds[MAX_CMDS];
  int num_cmds;
  int tag_owner[NUM_TAGS];
  int split_order[$];
  int cycle;
  int errors;
  int last_progress;
  int rejects_seen;
  int rejects_counted;
  int finals;
  int unit_records;
  int logs_due;
  int logs_seen;
  int retires_due[2];
  int retires_seen[2];
  int stall_left;
  bit gen_enable;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // events from the rest of the block
  typedef struct {
    int due;
    int kind;
    int c;
    int offset;
    int status;
    sched_done_t read;
  } event_t;

  event_t events[$];
  unit_done_t ack_q[$];
  unit_done_t hz_q[$];
  sched_done_t read_q[$];
  tag_t flush_done_q[$];

  // expected record contents kept per command and offset
  int record_due[MAX_CMDS][int];

  task automatic new_command();
    host_desc_t d;
    int kind;
    d = '0;
    kind = rnd(100);
    d.opcode = kind < 35 ? OPC_READ : kind < 65 ? OPC_WRITE : kind < 78 ? OPC_DEALLOCATE :
        kind < 88 ? OPC_FLUSH : 4'(4 + rnd(12));
    if (kind >= 97) begin
      d.opcode = OPC_WRITE;
    end
    d.fua   = chance(30);
    d.tag   = tag_t'(rnd(TAG_POOL));
    d.count = COUNT_W'(chance(5) ? 0 : 1 + rnd(chance(20) ? 40 : 6));
    d.lba   = chance(8) ? MAX_LBA - lba_t'(rnd(20)) : lba_t'(rnd(4000));
    if (chance(2)) begin
      d.lba = 32'hFFFF_FFF0;
    end
    d.handle = handle_t'(chance(5) ? 32'hFFFF_FFFE : rnd(32'hFFFF_FFFF));
    d.reserved_7_5 = 3'(rnd(8));
    d.reserved_31_18 = 14'(rnd(16384));
    cmd <= d;
    cmd_valid <= 1'b1;
  endtask

  task automatic cmd_accepted();
    int c;
    int status;
    c = num_cmds++;
    cmds[c] = '{
        opcode: int'(cmd.opcode),
        tag: cmd.tag,
        lba: cmd.lba,
        count: int'(cmd.count),
        handle: cmd.handle,
        fua: cmd.fua,
        reject: HST_OK,
        units_seen: 0,
        events_done: 0,
        media: 1'b0,
        final_seen: 1'b0,
        lost: 1'b0,
        unit_records_due: 0
    };
    status = HST_OK;
    if (cmd.opcode > OPC_FLUSH) begin
      status = HST_BAD_OPCODE;
    end else if (tag_owner[cmd.tag] >= 0) begin
      status = HST_TAG_IN_USE;
    end else if (cmd.opcode != OPC_FLUSH && cmd.count == 0) begin
      status = HST_BAD_COUNT;
    end else if (cmd.opcode != OPC_FLUSH && {1'b0, cmd.lba} + 33'(cmd.count) > {1'b0, MAX_LBA})
    begin
      status = HST_BAD_RANGE;
    end
    cmds[c].reject = status;
    if (status != HST_OK) begin
      rejects_seen++;
      reject_q.push_back(c);
      return;
    end
    tag_owner[cmd.tag] = c;
    if (cmd.opcode == OPC_FLUSH) begin
      flush_q.push_back(c);
    end else begin
      split_order.push_back(c);
    end
  endtask

  int reject_q[$];
  int flush_q [$];

  // a unit reached the hazard table; decide how the rest of the block answers it
  task automatic on_unit();
    int c;
    event_t e;
    if (split_order.size() == 0) begin
      fail("unit without a command");
      return;
    end
    c = split_order[0];
    if (unit.tag != cmds[c].tag || int'(unit.offset) != cmds[c].units_seen ||
        unit.lba != cmds[c].lba + lba_t'(cmds[c].units_seen) ||
        unit.handle != cmds[c].handle + handle_t'(cmds[c].units_seen) ||
        int'(unit.op) != cmds[c].opcode ||
        unit.fua != (cmds[c].fua && cmds[c].opcode == OPC_WRITE)) begin
      fail($sformatf("unit %0d of command %0d differs", cmds[c].units_seen, c));
    end
    e = '{
        due: cycle + 1 + rnd(chance(10) ? 300 : 30),
        kind: 0,
        c: c,
        offset: cmds[c].units_seen,
        status: HST_OK,
        read: '0
    };
    if (cmds[c].opcode == OPC_READ) begin
      int pick;
      pick = rnd(100);
      if (pick < 10) begin
        e.kind = 1;
        e.status = HST_DEALLOCATED;
        record_due[c][e.offset] = HST_DEALLOCATED;
      end else if (pick < 15) begin
        e.kind = 1;
        e.status = HST_MEDIA_ERROR;
        record_due[c][e.offset] = HST_MEDIA_ERROR;
        cmds[c].media = 1'b1;
      end else begin
        read_ctx_t ctx;
        oob_t oob;
        int flaw;
        e.kind = 2;
        ctx = '{
            reserved: '0,
            read_epoch: chance(50),
            tag: cmds[c].tag,
            offset: COUNT_W'(e.offset)
        };
        oob = '0;
        oob.lba = unit.lba;
        oob.seq = seq_t'(rnd(32'hFFFF_FFFF));
        oob.kind = KIND_DATA;
        oob.crc = crc32c(oob[95:0]);
        e.read.status = chance(50) ? CST_CLEAN : CST_CORRECTED;
        e.read.bucket = 3'(rnd(8));
        flaw = rnd(100);
        if (flaw < 6) begin
          e.read.status = CST_UNCORRECTABLE;
        end else if (flaw < 10) begin
          oob.crc = oob.crc ^ 32'h0000_0100;
        end else if (flaw < 14) begin
          oob.lba = oob.lba + 1;
          oob.crc = crc32c(oob[95:0]);
        end
        if (flaw < 14) begin
          record_due[c][e.offset] = HST_MEDIA_ERROR;
          cmds[c].media = 1'b1;
          logs_due++;
        end
        e.read.oob = oob;
        e.read.ppa = ppa_t'(rnd(32'hFFFF_FFFF));
        if (flaw < 14) begin
          log_want.push_back('{lba: unit.lba, ppa: e.read.ppa});
        end
        e.read.ctx = SCHED_CTX_W'(ctx);
        retires_due[ctx.read_epoch]++;
      end
    end else if (cmds[c].opcode == OPC_WRITE && !cmds[c].fua) begin
      e.kind = 0;
    end else begin
      e.kind   = 1;
      e.status = HST_OK;
    end
    events.push_back(e);
    cmds[c].units_seen++;
    if (cmds[c].units_seen == cmds[c].count) begin
      void'(split_order.pop_front());
    end
  endtask

  task automatic on_cpl();
    int c;
    c = tag_owner[cpl.tag];
    if (cpl.final_record && cpl.status >= HST_BAD_OPCODE) begin
      foreach (reject_q[k]) begin
        if (cmds[reject_q[k]].tag == cpl.tag && cpl.status == 4'(cmds[reject_q[k]].reject)) begin
          reject_q.delete(k);
          rejects_counted++;
          return;
        end
      end
      fail($sformatf("unexpected rejection of tag %0d with status %0d", cpl.tag, cpl.status));
      return;
    end
    if (c < 0) begin
      fail($sformatf("record for idle tag %0d status %0d", cpl.tag, cpl.status));
      return;
    end
    if (!cpl.final_record) begin
      if (!record_due[c].exists(
              int'(cpl.offset)
          ) || record_due[c][int'(cpl.offset)] != int'(cpl.status)) begin
        fail($sformatf(
             "unexpected unit record tag %0d offset %0d status %0d", cpl.tag, cpl.offset, cpl.status
             ));
      end else begin
        record_due[c].delete(int'(cpl.offset));
        unit_records++;
      end
      return;
    end
    if (cmds[c].events_done != (cmds[c].opcode == OPC_FLUSH ? 1 : cmds[c].count)) begin
      fail($sformatf("final record of command %0d before its units finished", c));
    end
    if (record_due[c].size() != 0) begin
      fail($sformatf("final record of command %0d ahead of its unit records", c));
    end
    if (int'(cpl.status) != ((cmds[c].opcode == OPC_READ && cmds[c].media) ? HST_MEDIA_ERROR :
                             HST_OK) || cpl.offset != 0) begin
      fail($sformatf("final record of command %0d has status %0d", c, cpl.status));
    end
    cmds[c].final_seen = 1'b1;
    tag_owner[cpl.tag] = -1;
    finals++;
  endtask

  // deliver answers in random order, each channel holding its payload until taken
  task automatic drive_events();
    for (int k = events.size() - 1; k >= 0; k--) begin
      if (events[k].due <= cycle && chance(50)) begin
        event_t e;
        e = events[k];
        events.delete(k);
        cmds[e.c].events_done++;
        case (e.kind)
          0: ack_q.push_back('{tag: cmds[e.c].tag, offset: COUNT_W'(e.offset), status: HST_OK});
          1:
          hz_q.push_back('{tag: cmds[e.c].tag, offset: COUNT_W'(e.offset), status: 4'(e.status)
                         });
          default: read_q.push_back(e.read);
        endcase
      end
    end
    if (!ack_valid || ack_ready) begin
      ack_valid <= 1'b0;
      if (ack_q.size() != 0 && chance(70)) begin
        ack_valid <= 1'b1;
        ack <= ack_q.pop_front();
      end
    end
    if (!hz_done_valid || hz_done_ready) begin
      hz_done_valid <= 1'b0;
      if (hz_q.size() != 0 && chance(70)) begin
        hz_done_valid <= 1'b1;
        hz_done <= hz_q.pop_front();
      end
    end
    if (!read_done_valid || read_done_ready) begin
      read_done_valid <= 1'b0;
      if (read_q.size() != 0 && chance(70)) begin
        read_done_valid <= 1'b1;
        read_done <= read_q.pop_front();
      end
    end
    if (!flush_done_valid || flush_done_ready) begin
      flush_done_valid <= 1'b0;
      if (flush_done_q.size() != 0 && chance(30)) begin
        flush_done_valid <= 1'b1;
        flush_done <= flush_done_q.pop_front();
      end
    end
  endtask

  // one cycle of the models, sampled before the edge updates the design
  task automatic step();
    cycle++;
    if (rst_n) begin
      if (cmd_valid && cmd_ready) begin
        cmd_accepted();
        cmd_valid <= 1'b0;
        last_progress = cycle;
      end
      if (cmd_ready && !running) begin
        fail("host port ready outside the running state");
      end
      if (unit_valid && unit_ready) begin
        on_unit();
        last_progress = cycle;
      end
      if (flush_valid && flush_ready) begin
        int c;
        c = flush_q.pop_front();
        if (flush != cmds[c].tag) begin
          fail("flush tag differs");
        end
        cmds[c].events_done++;
        flush_done_q.push_back(flush);
      end
      if (cpl_valid && cpl_ready) begin
        on_cpl();
        last_progress = cycle;
      end
      if (log_valid && log_ready) begin
        logs_seen++;
        if (log_entry.source != SRC_INTAKE ||
            (log_entry.code != LOG_UNCORRECTABLE_READ && log_entry.code != LOG_BAD_OOB) ||
            !log_expected(
                log_entry.lba, log_entry.ppa
            )) begin
          fail("unexpected log entry");
        end
      end
      if (retire_valid) begin
        retires_seen[retire]++;
      end
      if (ev_cmd_error) begin
        cmd_errors++;
      end
      drive_events();
      // the host may hold completions back for a long time
      if (stall_left > 0) begin
        stall_left--;
        cpl_ready <= 1'b0;
      end else begin
        cpl_ready <= chance(70);
        if (chance(1)) begin
          stall_left = 200 + rnd(600);
        end
      end
      unit_ready  <= chance(70);
      flush_ready <= chance(60);
      log_ready   <= chance(60);
      if (!cmd_valid && gen_enable && chance(50)) begin
        new_command();
      end
    end
    if (cycle - last_progress > WATCHDOG) begin
      $fatal(1, "watchdog: no progress for %0d cycles", WATCHDOG);
    end
  endtask

  int cmd_errors;

  // every media error on a NAND read is logged with its LBA and address
  typedef struct {
    lba_t lba;
    ppa_t ppa;
  } log_want_t;

  log_want_t log_want[$];

  function automatic bit log_expected(input lba_t lba, input logic [31:0] ppa);
    foreach (log_want[k]) begin
      if (log_want[k].lba == lba && log_want[k].ppa == ppa) begin
        log_want.delete(k);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic model_reset();
    for (int t = 0; t < NUM_TAGS; t++) begin
      tag_owner[t] = -1;
    end
    for (int c = 0; c < num_cmds; c++) begin
      if (!cmds[c].final_seen) begin
        cmds[c].lost = 1'b1;
      end
    end
    events.delete();
    ack_q.delete();
    hz_q.delete();
    read_q.delete();
    flush_done_q.delete();
    split_order.delete();
    reject_q.delete();
    flush_q.delete();
    logs_due = 0;
    log_want.delete();
    logs_seen = 0;
    retires_due = '{0, 0};
    retires_seen = '{0, 0};
    rejects_seen = 0;
    rejects_counted = 0;
    cmd_errors = 0;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      step();
    end
  endtask

  function automatic bit quiet();
    return !cmd_valid && events.size() == 0 && ack_q.size() == 0 && hz_q.size() == 0 &&
        read_q.size() == 0 && flush_done_q.size() == 0 && split_order.size() == 0 &&
        reject_q.size() == 0 && flush_q.size() == 0 && !ack_valid && !hz_done_valid &&
        !read_done_valid && !flush_done_valid;
  endfunction

  function automatic bit open_commands();
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (tag_owner[t] >= 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic drain();
    int start;
    gen_enable = 1'b0;
    start = cycle;
    while (!quiet() || cpl_valid || open_commands()) begin
      @(posedge clk);
      step();
      if (cycle - start > 100000) begin
        fail("drain did not finish");
        break;
      end
    end
    run(50);
  endtask

  task automatic check_counts(input string phase);
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (tag_owner[t] >= 0) begin
        fail($sformatf(
             "%s: command %0d never completed (opcode %0d count %0d units %0d done %0d)",
             phase,
             tag_owner[t],
             cmds[tag_owner[t]].opcode,
             cmds[tag_owner[t]].count,
             cmds[tag_owner[t]].units_seen,
             cmds[tag_owner[t]].events_done
             ));
      end
    end
    if (rejects_counted != rejects_seen || cmd_errors != rejects_seen) begin
      fail($sformatf(
           "%s: %0d rejects, %0d records, %0d counted",
           phase,
           rejects_seen,
           rejects_counted,
           cmd_errors
           ));
    end
    if (logs_seen != logs_due) begin
      fail($sformatf("%s: %0d log entries, expected %0d", phase, logs_seen, logs_due));
    end
    if (retires_seen[0] != retires_due[0] || retires_seen[1] != retires_due[1]) begin
      fail($sformatf(
           "%s: read retires %0d/%0d, expected %0d/%0d",
           phase,
           retires_seen[0],
           retires_seen[1],
           retires_due[0],
           retires_due[1]
           ));
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng = 64'hA076_1D64_78BD_642F ^ longint'(seed);
    cfg = '0;
    cfg.max_lba = MAX_LBA;
    rst_n = 1'b0;
    running = 1'b0;
    cmd_valid = 1'b0;
    ack_valid = 1'b0;
    hz_done_valid = 1'b0;
    read_done_valid = 1'b0;
    flush_done_valid = 1'b0;
    cpl_ready = 1'b0;
    unit_ready = 1'b0;
    flush_ready = 1'b0;
    log_ready = 1'b0;
    num_cmds = 0;
    errors = 0;
    cycle = 0;
    finals = 0;
    unit_records = 0;
    stall_left = 0;
    last_progress = 0;
    model_reset();
    gen_enable = 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // idle block: the host port stays closed
    run(20);
    running <= 1'b1;
    run(6000);

    // leave the running state with commands in progress, then return
    running <= 1'b0;
    run(300);
    running <= 1'b1;
    run(3000);

    // reset in mid-traffic
    rst_n <= 1'b0;
    cmd_valid <= 1'b0;
    ack_valid <= 1'b0;
    hz_done_valid <= 1'b0;
    read_done_valid <= 1'b0;
    flush_done_valid <= 1'b0;
    repeat (2) @(posedge clk);
    model_reset();
    rst_n <= 1'b1;
    run(5000);
    drain();
    check_counts("end");
    $display("intake: %0d descriptors, %0d finals, %0d unit records, %0d rejects, %0d logs",
             num_cmds, finals, unit_records, rejects_seen, logs_seen);
    if (errors != 0) begin
      $fatal(1, "intake: FAILED with %0d errors", errors);
    end
    $display("intake: PASSED");
    $finish;
  end

endmodule
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNUSEDSIGNAL */
