// The wear unit against models of the block manager (erase counts, wear root, refresh flags and
// candidate reports), the collector's maintenance context and DRAM, written from the
// architecture and interface specifications.
module wear_tb;
  import mft_pkg::*;

  localparam int SUPERBLOCKS = 48;
  localparam int RD_LIMIT = 24;
  localparam int BUCKET = 5;
  localparam int ROOT_LAG = 12;
  localparam int ROOT_HOLD = 32;
  localparam int LINES = 16;
  localparam logic [AXI_ADDR_W-1:0] REGION_BASE = 40'h10_0000_0000;
  localparam int WEAR_PAGE = 'h200;
  localparam int WATCHDOG = 400_000;
  localparam int HISTORY = 64;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // configuration
  mft_cfg_t cfg;
  logic running;

  initial begin
    cfg = '0;
    cfg.channels = 5'd16;
    cfg.dies = 4'd8;
    cfg.superblocks = 11'(SUPERBLOCKS);
    cfg.region_base = REGION_BASE;
    cfg.refresh_bucket = 3'(BUCKET);
    cfg.rd_limit = 32'(RD_LIMIT);
    cfg.wear_page = 32'(WEAR_PAGE);
  end

  // design under test
  logic [1:0] tap_valid;
  logic [1:0] tap_ready;
  wear_tap_t [1:0] tap;
  logic wear_valid;
  sb_t wear_sb;
  logic [ERASES_W-1:0] wear_erases;
  logic [ERASES_W-1:0] erase_max;
  logic mark_valid;
  logic mark_ready;
  sb_t mark_sb;
  logic refresh_valid;
  sb_t refresh_sb;
  logic info_req_valid;
  logic info_req_ready;
  ppa_t info_req;
  logic info_rsp_valid;
  sb_info_t info_rsp;
  logic maint_valid;
  logic maint_ready;
  maint_req_t maint;
  logic mem_rd_req_valid;
  logic mem_rd_req_ready;
  mem_rd_req_t mem_rd_req;
  logic mem_rd_rsp_valid;
  mem_rd_rsp_t mem_rd_rsp;
  logic mem_wr_req_valid;
  logic mem_wr_req_ready;
  mem_wr_req_t mem_wr_req;
  logic mem_wr_rsp_valid;
  mem_wr_rsp_t mem_wr_rsp;
  logic log_valid;
  log_entry_t log_entry;

  mft_wear #(
      .READ_DISTURB(1'b1),
      .RD_LINES    (LINES),
      .ROOT_HOLD   (ROOT_HOLD)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_running         (running),
      .i_tap_valid       (tap_valid),
      .o_tap_ready       (tap_ready),
      .i_tap             (tap),
      .i_wear_valid      (wear_valid),
      .i_wear_sb         (wear_sb),
      .i_wear_erases     (wear_erases),
      .i_erase_max       (erase_max),
      .o_mark_valid      (mark_valid),
      .i_mark_ready      (mark_ready),
      .o_mark_sb         (mark_sb),
      .i_refresh_valid   (refresh_valid),
      .i_refresh_sb      (refresh_sb),
      .o_info_req_valid  (info_req_valid),
      .i_info_req_ready  (info_req_ready),
      .o_info_req        (info_req),
      .i_info_rsp_valid  (info_rsp_valid),
      .i_info_rsp        (info_rsp),
      .o_maint_valid     (maint_valid),
      .i_maint_ready     (maint_ready),
      .o_maint           (maint),
      .o_mem_rd_req_valid(mem_rd_req_valid),
      .i_mem_rd_req_ready(mem_rd_req_ready),
      .o_mem_rd_req      (mem_rd_req),
      .i_mem_rd_rsp_valid(mem_rd_rsp_valid),
      .i_mem_rd_rsp      (mem_rd_rsp),
      .o_mem_wr_req_valid(mem_wr_req_valid),
      .i_mem_wr_req_ready(mem_wr_req_ready),
      .o_mem_wr_req      (mem_wr_req),
      .i_mem_wr_rsp_valid(mem_wr_rsp_valid),
      .i_mem_wr_rsp      (mem_wr_rsp),
      .o_log_valid       (log_valid),
      .i_log_ready       (1'b1),
      .o_log             (log_entry)
  );

  always @(posedge clk) cycle <= cycle + 1;

  // ------------------------------------------------------------------------------------------
  // read counts: the model counts every completion the unit took

  int count[int];
  bit beat_unchecked[int];
  longint bucket_owed[int];
  bit bucket_seen[int];
  bit limit_seen[int];
  int marks_seen[int];
  int tap_rate;
  int erase_rate;
  bit taps_on;
  int hot_blocks[$];

  function automatic int key_of(input int plane, input int block);
    return plane * 1024 + block;
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] beat_addr_of(input int key);
    return REGION_BASE + AXI_ADDR_W'(WEAR_PAGE) * 4096 + AXI_ADDR_W'((key / 8) * 32);
  endfunction

  function automatic ppa_t ppa_of(input int key);
    ppa_t p;
    p = '0;
    {p.channel, p.die, p.plane} = 9'(key / 1024);
    p.block = 10'(key % 1024);
    p.page = 11'($urandom_range(1500));
    p.slot = 2'($urandom_range(3));
    return p;
  endfunction

  bit thrash;
  bit spread;

  function automatic int pick_key();
    int r;
    // a few more beats than lines, so that hits and evictions alternate
    if (thrash) return key_of($urandom_range(3), 8 * $urandom_range(4) + $urandom_range(7));
    if (spread) return key_of($urandom_range(255), $urandom_range(1023));
    r = $urandom_range(99);
    if (r < 60) return hot_blocks[$urandom_range(hot_blocks.size()-1)];
    if (r < 70) return key_of($urandom_range(7), 1016 + $urandom_range(7));
    return key_of($urandom_range(7), $urandom_range(SUPERBLOCKS - 1));
  endfunction

  // Spare blocks 1016 to 1021 of every plane replace a block of a superblock, and the reverse spare
  // table names it. Spares 1022 and 1023 are free, so their reads flag nothing.
  int spare_owner[int];

  function automatic int owner_of(input int k);
    if (k % 1024 < SUPERBLOCKS) return k % 1024;
    if (spare_owner.exists(k)) return spare_owner[k];
    return -1;
  endfunction

  // a completion that the unit takes changes the model, and every one is counted
  task automatic model_tap(input wear_tap_t t);
    int k;
    int owner;
    k = key_of(int'({t.ppa.channel, t.ppa.die, t.ppa.plane}), int'(t.ppa.block));
    owner = owner_of(k);
    if (t.erase) begin
      if (t.status != CST_ERASE_FAIL) count[k] = 0;
    end else begin
      if (!count.exists(k)) count[k] = 0;
      count[k]++;
      if (count[k] >= RD_LIMIT && owner >= 0) limit_seen[owner] = 1;
    end
    // a mark of the superblock must follow, though one mark may answer several reads
    if (!t.erase && t.status == CST_CORRECTED && t.bucket >= BUCKET && owner >= 0) begin
      bucket_owed[owner] = cycle;
      bucket_seen[owner] = 1;
    end
  endtask

  function automatic wear_tap_t make_tap(input int k, input bit erase);
    wear_tap_t t;
    int r;
    t = '0;
    t.ppa = ppa_of(k);
    t.erase = erase;
    if (erase) begin
      t.ppa.page = '0;
      t.ppa.slot = '0;
      t.status   = ($urandom_range(9) == 0) ? CST_ERASE_FAIL : CST_CLEAN;
    end else begin
      r = $urandom_range(99);
      t.status = (r < 55) ? CST_CLEAN : (r < 95) ? CST_CORRECTED : CST_UNCORRECTABLE;
      t.bucket = ($urandom_range(99) < 6) ? 3'(BUCKET + $urandom_range(7 - BUCKET)) :
          3'($urandom_range(BUCKET - 1));
    end
    return t;
  endfunction

  wear_tap_t forced_tap[$];

  // A tap is taken at the rising edge where valid and ready are both high. Both are stable from
  // the falling edge before it, where the model takes the completion, and a tap not taken is held.
  logic [1:0] taken;
  int taps_taken;
  int tap_waits;

  always @(negedge clk) begin
    taken = rst_n ? (tap_valid & tap_ready) : '0;
    for (int p = 0; p < 2; p++) begin
      if (taken[p]) begin
        model_tap(tap[p]);
        taps_taken++;
      end else if (rst_n && tap_valid[p]) begin
        tap_waits++;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tap_valid <= '0;
    end else begin
      for (int p = 0; p < 2; p++) if (taken[p]) tap_valid[p] <= 1'b0;
      if (forced_tap.size() > 0) begin
        if (!tap_valid[0] || taken[0]) begin
          tap_valid[0] <= 1'b1;
          tap[0] <= forced_tap.pop_front();
        end
      end else if (taps_on) begin
        for (int p = 0; p < 2; p++) begin
          if ((!tap_valid[p] || taken[p]) && $urandom_range(99) < tap_rate) begin
            tap_valid[p] <= 1'b1;
            tap[p] <= make_tap(pick_key(), p == 1 && $urandom_range(99) < erase_rate);
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // DRAM: reads return in any order, writes land when they are answered, errors are injected

  typedef struct {
    mem_rd_rsp_t rsp;
    longint due;
    logic [AXI_ADDR_W-1:0] addr;
  } rd_pending_t;

  typedef struct {
    mem_wr_rsp_t rsp;
    longint due;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
  } wr_pending_t;

  logic [AXI_DATA_W-1:0] mem[logic [AXI_ADDR_W-1:0]];
  rd_pending_t rd_pending[$];
  wr_pending_t wr_pending[$];
  int error_rate;
  bit fast_dram;
  int log_due[logic [31:0]];
  int reads_issued;
  int writes_issued;

  function automatic logic [AXI_DATA_W-1:0] mem_read(input logic [AXI_ADDR_W-1:0] a);
    return mem.exists(a) ? mem[a] : '0;
  endfunction

  function automatic int dram_count(input int k);
    logic [AXI_DATA_W-1:0] beat;
    beat = mem_read(beat_addr_of(k));
    return int'(beat[32*(k%8)+:32]);
  endfunction

  function automatic int key_of_addr(input logic [AXI_ADDR_W-1:0] a);
    return int'((a - REGION_BASE - AXI_ADDR_W'(WEAR_PAGE) * 4096) / 32) * 8;
  endfunction

  task automatic mark_beat_unchecked(input logic [AXI_ADDR_W-1:0] a);
    beat_unchecked[key_of_addr(a)] = 1;
    if (!log_due.exists(a[31:0])) log_due[a[31:0]] = 0;
    log_due[a[31:0]]++;
  endtask

  always @(posedge clk) begin
    int i;
    if (!rst_n) begin
      mem_rd_req_ready <= 1'b0;
      mem_wr_req_ready <= 1'b0;
      mem_rd_rsp_valid <= 1'b0;
      mem_wr_rsp_valid <= 1'b0;
    end else begin
      if (mem_rd_req_valid && mem_rd_req_ready) begin
        rd_pending_t r;
        reads_issued++;
        if (mem_rd_req.addr[4:0] != '0) fail("unaligned counter read");
        if (mem_rd_req.addr < beat_addr_of(0) || mem_rd_req.addr >= beat_addr_of(512 * 1024))
          fail($sformatf("counter read outside the area at %h", mem_rd_req.addr));
        foreach (wr_pending[w]) begin
          if (wr_pending[w].addr == mem_rd_req.addr)
            fail($sformatf("read of beat %h while its write-back is outstanding", mem_rd_req.addr));
        end
        r.addr = mem_rd_req.addr;
        r.rsp.tag = mem_rd_req.tag;
        r.rsp.resp = ($urandom_range(999) < error_rate) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        r.rsp.data = (r.rsp.resp == AXI_RESP_OKAY) ? mem_read(mem_rd_req.addr) : {8{$urandom()}};
        r.due = cycle + (fast_dram ? 2 + $urandom_range(6) : 20 + $urandom_range(150));
        rd_pending.push_back(r);
      end
      if (mem_wr_req_valid && mem_wr_req_ready) begin
        wr_pending_t w;
        writes_issued++;
        if (mem_wr_req.strb != '1) fail("partial counter write");
        if (mem_wr_req.addr < beat_addr_of(0) || mem_wr_req.addr >= beat_addr_of(512 * 1024))
          fail($sformatf("counter write outside the area at %h", mem_wr_req.addr));
        w.addr = mem_wr_req.addr;
        w.data = mem_wr_req.data;
        w.rsp.tag = mem_wr_req.tag;
        w.rsp.resp = ($urandom_range(999) < error_rate) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        w.due = cycle + (fast_dram ? 2 + $urandom_range(6) : 10 + $urandom_range(120));
        wr_pending.push_back(w);
      end

      mem_rd_rsp_valid <= 1'b0;
      i = -1;
      foreach (rd_pending[k]) if (i < 0 && rd_pending[k].due <= cycle) i = k;
      if (i >= 0 && $urandom_range(3) != 0) begin
        mem_rd_rsp_valid <= 1'b1;
        mem_rd_rsp <= rd_pending[i].rsp;
        if (rd_pending[i].rsp.resp != AXI_RESP_OKAY) mark_beat_unchecked(rd_pending[i].addr);
        rd_pending.delete(i);
      end

      mem_wr_rsp_valid <= 1'b0;
      i = -1;
      foreach (wr_pending[k]) if (i < 0 && wr_pending[k].due <= cycle) i = k;
      if (i >= 0 && $urandom_range(3) != 0) begin
        mem_wr_rsp_valid <= 1'b1;
        mem_wr_rsp <= wr_pending[i].rsp;
        if (wr_pending[i].rsp.resp == AXI_RESP_OKAY) mem[wr_pending[i].addr] = wr_pending[i].data;
        else mark_beat_unchecked(wr_pending[i].addr);
        wr_pending.delete(i);
      end

      mem_rd_req_ready <= $urandom_range(3) != 0;
      mem_wr_req_ready <= $urandom_range(3) != 0;
    end
  end

  // error log
  always @(posedge clk) begin
    if (rst_n && log_valid) begin
      if (log_entry.code != LOG_AXI_ERROR || log_entry.source != SRC_WEAR)
        fail($sformatf("log entry code %h source %0d", log_entry.code, log_entry.source));
      if (!log_due.exists(log_entry.ppa) || log_due[log_entry.ppa] == 0)
        fail($sformatf("log entry for address %h without an error", log_entry.ppa));
      else log_due[log_entry.ppa]--;
    end
  end

  // ------------------------------------------------------------------------------------------
  // block manager: superblock of a block, from the reverse spare table for spares

  typedef struct {
    sb_info_t rsp;
    longint due;
  } info_answer_t;

  info_answer_t info_q[$];
  int lookups;

  always @(posedge clk) begin
    if (!rst_n) begin
      info_req_ready <= 1'b0;
      info_rsp_valid <= 1'b0;
    end else begin
      info_rsp_valid <= 1'b0;
      if (info_q.size() > 0 && info_q[0].due <= cycle) begin
        info_rsp_valid <= 1'b1;
        info_rsp <= info_q[0].rsp;
        void'(info_q.pop_front());
      end
      if (info_req_valid && info_req_ready) begin
        info_answer_t a;
        int k;
        int owner;
        lookups++;
        k = key_of(int'({info_req.channel, info_req.die, info_req.plane}), int'(info_req.block));
        if (info_req.block < SUPERBLOCKS) fail("lookup of a block that names its superblock");
        owner = owner_of(k);
        a.rsp = '0;
        a.rsp.mapped = owner >= 0;
        a.rsp.sb = owner >= 0 ? sb_t'(owner) : sb_t'($urandom_range(SUPERBLOCKS - 1));
        a.rsp.open_stamp = seq_t'($urandom());
        a.due = cycle + 1 + $urandom_range(4);
        info_q.push_back(a);
      end
      info_req_ready <= $urandom_range(1) == 0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // block manager: erase counts, states, refresh flags, wear root with its lag

  typedef enum int {
    SB_FREE,
    SB_OPEN,
    SB_CLOSED,
    SB_VICTIM
  } sb_model_e;

  typedef struct {
    bit valid;
    int sb;
    int erases;
    int erase_max;
  } root_t;

  int erases[SUPERBLOCKS];
  sb_model_e sb_state[SUPERBLOCKS];
  bit flag[SUPERBLOCKS];
  int report_queue[$];
  typedef struct {
    int sb;
    longint reported;
  } candidate_t;

  candidate_t pending[$];
  root_t root_line[ROOT_LAG];
  root_t driven[HISTORY];
  int open_rate;

  function automatic root_t model_root();
    root_t r;
    r.valid = 0;
    r.sb = 0;
    r.erases = 0;
    r.erase_max = 0;
    for (int s = 1; s < SUPERBLOCKS; s++) begin
      if (erases[s] > r.erase_max) r.erase_max = erases[s];
      if (sb_state[s] == SB_CLOSED && (!r.valid || erases[s] < r.erases)) begin
        r.valid = 1;
        r.sb = s;
        r.erases = erases[s];
      end
    end
    return r;
  endfunction

  function automatic bit wear_due(input root_t r);
    return r.valid && r.erase_max - r.erases > int'(cfg.wl_spread);
  endfunction

  task automatic report_if_candidate(input int s, input bit was_candidate);
    if (sb_state[s] == SB_CLOSED && flag[s] && !was_candidate) report_queue.push_back(s);
  endtask

  task automatic set_state(input int s, input sb_model_e st);
    bit was;
    was = sb_state[s] == SB_CLOSED && flag[s];
    sb_state[s] = st;
    report_if_candidate(s, was);
  endtask

  always @(posedge clk) begin
    root_t r;
    if (!rst_n) begin
      mark_ready <= 1'b0;
      refresh_valid <= 1'b0;
      wear_valid <= 1'b0;
      erase_max <= '0;
    end else begin
      if (mark_valid && mark_ready) begin
        int s;
        bit was;
        s = int'(mark_sb);
        if (s >= SUPERBLOCKS) fail($sformatf("mark of superblock %0d past the table", s));
        else begin
          if (!bucket_seen.exists(s) && !limit_seen.exists(s))
            fail($sformatf("mark of superblock %0d that had neither a high bucket nor the limit", s
                 ));
          if (!marks_seen.exists(s)) marks_seen[s] = 0;
          marks_seen[s]++;
          if (bucket_owed.exists(s) && cycle > bucket_owed[s] + 1) bucket_owed.delete(s);
          if (sb_state[s] != SB_FREE) begin
            was = sb_state[s] == SB_CLOSED && flag[s];
            flag[s] = 1;
            report_if_candidate(s, was);
          end
        end
      end
      mark_ready <= $urandom_range(3) != 0;

      // placement opens and closes superblocks now and then
      if ($urandom_range(999) < open_rate) begin
        int s;
        s = 1 + $urandom_range(SUPERBLOCKS - 2);
        if (sb_state[s] == SB_OPEN) set_state(s, SB_CLOSED);
        else if (sb_state[s] == SB_FREE) set_state(s, SB_OPEN);
      end

      refresh_valid <= 1'b0;
      if (report_queue.size() > 0) begin
        int s;
        s = report_queue.pop_front();
        refresh_valid <= 1'b1;
        refresh_sb <= sb_t'(s);
        pending.push_back('{sb: s, reported: cycle});
      end

      // roots reach the unit ROOT_LAG cycles late, like the tree
      r = model_root();
      for (int i = ROOT_LAG - 1; i > 0; i--) root_line[i] = root_line[i-1];
      root_line[0] = r;
      wear_valid <= root_line[ROOT_LAG-1].valid;
      wear_sb <= sb_t'(root_line[ROOT_LAG-1].sb);
      wear_erases <= ERASES_W'(root_line[ROOT_LAG-1].erases);
      erase_max <= ERASES_W'(root_line[ROOT_LAG-1].erase_max);
      driven[cycle%HISTORY] = root_line[ROOT_LAG-1];
    end
  end

  // ------------------------------------------------------------------------------------------
  // collector: one maintenance victim at a time

  bit collector_busy;
  longint collector_done;
  int collector_sb;
  int collector_rate;
  int refresh_offers;
  int wear_offers;
  longint offer_load;
  bit maint_taken_last;
  bit maint_valid_last;
  bit running_last;
  int due_wait;

  function automatic bit driven_due_in(input longint from, input longint to, input int s);
    for (longint c = from; c <= to; c++) begin
      if (c >= 0 && c > cycle - HISTORY && wear_due(driven[c%HISTORY]) && driven[c%HISTORY].sb == s)
        return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      maint_ready <= 1'b0;
      maint_taken_last = 1'b0;
      maint_valid_last = 1'b0;
    end else begin
      if (maint_valid && (maint_taken_last || !maint_valid_last)) begin
        offer_load = cycle;
        if (!running_last) fail("offer loaded while the block is not running");
        if (maint.kind == MV_WEAR) begin
          if (pending.size() > 0 && pending[0].reported + 8 < cycle)
            fail($sformatf("wear offer while superblock %0d waited for refresh", pending[0].sb));
          if (!driven_due_in(cycle - 6, cycle - 1, int'(maint.sb)))
            fail($sformatf("wear offer of superblock %0d without a due root", maint.sb));
        end
      end
      maint_taken_last = maint_valid && maint_ready;
      maint_valid_last = maint_valid;
      running_last = running;

      if (maint_valid && maint_ready) begin
        int s;
        s = int'(maint.sb);
        if (maint.kind == MV_REFRESH) begin
          refresh_offers++;
          if (pending.size() == 0 || pending[0].sb != s)
            fail($sformatf("refresh offer of superblock %0d out of report order", s));
          else void'(pending.pop_front());
        end else begin
          wear_offers++;
        end
        collector_busy = 1;
        collector_sb   = s;
        if (s < SUPERBLOCKS && sb_state[s] == SB_CLOSED) begin
          set_state(s, SB_VICTIM);
          collector_done = cycle + 30 + $urandom_range(200);
        end else begin
          collector_sb   = -1;
          collector_done = cycle + 4;
        end
      end

      if (collector_busy && cycle >= collector_done) begin
        collector_busy = 0;
        if (collector_sb >= 0) begin
          erases[collector_sb]++;
          flag[collector_sb] = 0;
          set_state(collector_sb, SB_CLOSED);
        end
      end
      maint_ready <= running && !collector_busy && $urandom_range(99) < collector_rate;

      // a due root with the collector idle and nothing to refresh is offered within the hold
      if (running && !collector_busy && !maint_valid && collector_rate > 0 && wear_due(
              driven[(cycle+HISTORY-1)%HISTORY]
          ) && report_queue.size() == 0 && !has_pending()) begin
        due_wait++;
        if (due_wait > ROOT_HOLD + 16) begin
          fail("a due wear victim was not offered");
          due_wait = 0;
        end
      end else begin
        due_wait = 0;
      end
    end
  end

  function automatic bit has_pending();
    return pending.size() > 0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // sequence

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset(input int n);
    rst_n <= 1'b0;
    wait_cycles(n);
    // writes the DRAM took land, answers of the old epoch are dropped, cached counts are lost
    foreach (wr_pending[w]) mem[wr_pending[w].addr] = wr_pending[w].data;
    wr_pending.delete();
    rd_pending.delete();
    foreach (count[k]) count[k] = dram_count(k);
    beat_unchecked.delete();
    bucket_owed.delete();
    pending.delete();
    report_queue.delete();
    info_q.delete();
    rst_n <= 1'b1;
  endtask

  task automatic check_dram(input int skip_from);
    int checked;
    checked = 0;
    foreach (count[k]) begin
      if (k >= skip_from) continue;
      if (beat_unchecked.exists(k / 8 * 8)) continue;
      if (dram_count(k) != count[k])
        fail($sformatf(
             "plane %0d block %0d counts %0d in DRAM, model %0d",
             k / 1024,
             k % 1024,
             dram_count(
                 k
             ),
             count[k]
             ));
      checked++;
    end
    $display("wear_tb: %0d read counts checked in DRAM", checked);
    if (checked < 50) fail("too few counts checked");
  endtask

  task automatic flush_cache(input int plane_base);
    for (int i = 0; i < 2 * LINES; i++) begin
      wear_tap_t t;
      t = '0;
      {t.ppa.channel, t.ppa.die, t.ppa.plane} = 9'(plane_base + i);
      t.ppa.block = 10'd1000;
      forced_tap.push_back(t);
      wait_cycles(12);
    end
    wait_cycles(800);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    rst_n = 1'b0;
    running = 1'b1;
    running_last = 1'b1;
    cfg.wl_spread = 16'd1000;
    taps_on = 0;
    thrash = 0;
    spread = 0;
    fast_dram = 0;
    tap_rate = 20;
    erase_rate = 10;
    error_rate = 0;
    collector_rate = 50;
    open_rate = 20;
    collector_busy = 0;
    for (int s = 0; s < SUPERBLOCKS; s++) begin
      erases[s] = $urandom_range(4);
      sb_state[s] = (s == 0) ? SB_FREE : ($urandom_range(9) < 7) ? SB_CLOSED : SB_FREE;
      flag[s] = 0;
    end
    for (int i = 0; i < 6; i++)
    hot_blocks.push_back(key_of($urandom_range(7), $urandom_range(SUPERBLOCKS - 1)));
    for (int p = 0; p < 512; p++)
      for (int b = 1016; b < 1022; b++) spare_owner[key_of(p, b)] = $urandom_range(1, SUPERBLOCKS - 1);
    lookups = 0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(5);

    // refresh only: spread below the limit
    $display("wear_tb: refresh phase");
    taps_on = 1;
    wait_cycles(20000);
    if (wear_offers != 0) fail("wear offer below the spread");
    if (refresh_offers == 0) fail("no refresh offer");

    // wear leveling with refresh beside it
    $display("wear_tb: wear phase");
    cfg.wl_spread <= 16'd12;
    erases[1] = 200;
    for (int s = 2; s < SUPERBLOCKS; s++)
    if (sb_state[s] == SB_CLOSED) erases[s] = 180 + $urandom_range(8);
    error_rate = 20;
    wait_cycles(30000);
    if (wear_offers == 0) fail("no wear offer above the spread");

    // not running: nothing is offered
    $display("wear_tb: stopped phase");
    running <= 1'b0;
    wait_cycles(3000);
    running <= 1'b1;

    // dense traffic over few beats, then a reset in mid-traffic
    $display("wear_tb: burst and reset phase");
    tap_rate = 90;
    wait_cycles(8000);
    do_reset(3);
    wait_cycles(8000);
    tap_rate = 20;
    wait_cycles(5000);
    do_reset(1);
    wait_cycles(3000);

    // eviction under a fast DRAM, with hits on lines about to be chosen as victims
    $display("wear_tb: thrash phase");
    thrash = 1;
    fast_dram = 1;
    tap_rate = 60;
    wait_cycles(6000);
    thrash = 0;
    fast_dram = 0;
    tap_rate = 20;

    // misses on both taps in every cycle, far above what eight fills per round trip can count, so
    // the taps must wait and still count every read
    $display("wear_tb: miss storm phase");
    spread = 1;
    tap_rate = 100;
    erase_rate = 2;
    wait_cycles(6000);
    spread = 0;
    tap_rate = 20;
    erase_rate = 10;
    if (tap_waits == 0) fail("no tap waited in the miss storm");

    // limit probes: a block past the limit marks once its line is resident
    $display("wear_tb: limit probes");
    taps_on = 0;
    error_rate = 0;
    wait_cycles(2000);
    foreach (hot_blocks[i]) begin
      int k;
      int marks_before;
      wear_tap_t t;
      k = hot_blocks[i];
      if (k % 1024 >= SUPERBLOCKS) continue;
      if (!marks_seen.exists(k % 1024)) marks_seen[k%1024] = 0;
      t = '0;
      t.ppa = ppa_of(k);
      for (int n = 0; n < RD_LIMIT + 2; n++) begin
        forced_tap.push_back(t);
        wait_cycles(3);
      end
      wait_cycles(600);
      marks_before = marks_seen[k%1024];
      forced_tap.push_back(t);
      wait_cycles(100);
      if (marks_seen[k%1024] == marks_before)
        fail($sformatf("plane %0d block %0d at %0d reads did not mark", k / 1024, k % 1024, count[k]
             ));
    end

    // a spare past the limit marks the superblock that the reverse spare table names
    begin
      int k;
      int owner;
      int marks_before;
      wear_tap_t t;
      k = key_of(3, 1017);
      owner = owner_of(k);
      if (!marks_seen.exists(owner)) marks_seen[owner] = 0;
      t = '0;
      t.ppa = ppa_of(k);
      for (int n = 0; n < RD_LIMIT + 2; n++) begin
        forced_tap.push_back(t);
        wait_cycles(3);
      end
      wait_cycles(600);
      marks_before = marks_seen[owner];
      forced_tap.push_back(t);
      wait_cycles(100);
      if (marks_seen[owner] == marks_before)
        fail($sformatf("spare block %0d of plane 3 at %0d reads did not mark superblock %0d", 1017,
                       count[k], owner));
    end
    if (lookups == 0) fail("no reverse spare table lookup");

    // every bucket read marked, every candidate offered
    wait_cycles(2000);
    foreach (bucket_owed[s]) fail($sformatf("superblock %0d had a high-bucket read and no mark after it", s));
    if (has_pending()) fail("refresh candidate never offered");

    // evict every line, then compare DRAM with the model
    flush_cache(256);
    check_dram(key_of(256, 0));
    foreach (log_due[a]) if (log_due[a] != 0) fail($sformatf("no log entry for address %h", a));

    $display("wear_tb: %0d refresh offers, %0d wear offers, %0d reads, %0d writes, %0d taps taken, %0d tap waits, %0d spare lookups",
             refresh_offers, wear_offers, reads_issued, writes_issued, taps_taken, tap_waits, lookups);
    if (errors != 0) $fatal(1, "wear_tb: %0d errors", errors);
    $display("wear_tb: PASS");
    $finish;
  end

  initial begin
    wait_cycles(WATCHDOG);
    $fatal(1, "wear_tb: watchdog");
  end

endmodule
