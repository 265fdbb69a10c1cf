// The testbench writes journal pages with an encoder of its own, mapping deltas, other escapes,
// checkpoint done and location pairs anywhere in a page and pairs that are cut short, and an
// index naming them, and checks every pair offered against its own list of the pages.
module rebuild_records_tb;
  import mft_pkg::*;
  import mft_journal_ckpt_pkg::*;

  localparam int CYCLE_LIMIT = 3000000;
  localparam logic [AXI_ADDR_W-1:0] REGION_BASE = 40'h02_8000_0000;
  localparam int HANDLE_BASE = 32'h0030_0000;
  localparam int REBUILD_PAGE = 500;
  localparam int BUFFERS = 8;

  logic clk;
  logic rst_n;
  mft_cfg_t cfg;
  logic start;
  jpage_t first_page;
  jpage_t end_page;
  logic done;
  logic error;
  logic lost;
  seq_t slow;
  seq_t slow_expected;
  logic pair_valid;
  logic pair_ready;
  ckpt_pair_t pair;
  logic round_valid;
  jpage_t round_j;
  logic [BLOCK_W-1:0] round_block;
  logic job_valid;
  logic job_ready;
  sched_job_t job;
  logic done_valid;
  sched_done_t done_data;
  logic rd_valid;
  logic rd_ready;
  mem_rd_req_t rd_req;
  logic rd_rsp_valid;
  mem_rd_rsp_t rd_rsp;

  mft_rebuild_records u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_start           (start),
      .i_first_page      (first_page),
      .i_end_page        (end_page),
      .o_done            (done),
      .o_error           (error),
      .o_lost            (lost),
      .o_slow            (slow),
      .o_pair_valid      (pair_valid),
      .i_pair_ready      (pair_ready),
      .o_pair            (pair),
      .o_round_valid     (round_valid),
      .o_round_j         (round_j),
      .o_round_block     (round_block),
      .o_job_valid       (job_valid),
      .i_job_ready       (job_ready),
      .o_job             (job),
      .i_done_valid      (done_valid),
      .i_done            (done_data),
      .o_mem_rd_req_valid(rd_valid),
      .i_mem_rd_req_ready(rd_ready),
      .o_mem_rd_req      (rd_req),
      .i_mem_rd_rsp_valid(rd_rsp_valid),
      .i_mem_rd_rsp      (rd_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors;
  int rounds_checked;
  longint cycle;

  task automatic fail(input string msg);
    errors++;
    if (errors < 30) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  function automatic bit chance(input int pct);
    return ($urandom % 100) < pct;
  endfunction

  // journal pages by PPA: 512 words each
  logic [63:0] pages[int unsigned][];
  bit unreadable[int unsigned];
  logic [AXI_DATA_W-1:0] dram[longint];
  string expected[$];
  bit error_expected;

  function automatic longint index_beat(input int b);
    return longint'(REGION_BASE) + 4096 * longint'(REBUILD_PAGE) + 32 * longint'(b);
  endfunction

  function automatic logic [63:0] escape(input int rec_type, input logic [55:0] payload);
    return {4'hF, 4'(rec_type), payload};
  endfunction

  function automatic string pair_key(input int segment, input int unsigned start_page,
                                     input int unsigned ppa, input int unsigned page,
                                     input int record);
    return $sformatf("%0d %0d %08h %0d %0d", segment, start_page, ppa, page, record);
  endfunction

  task automatic build(input int unsigned first, input int count, input int fail_pct);
    pages.delete();
    unreadable.delete();
    expected.delete();
    error_expected = 1'b0;
    slow_expected = '0;
    for (int k = 0; k < count; k++) begin
      int unsigned p;
      int unsigned ppa;
      int records;
      int last_location;
      logic [63:0] w[];
      p = first + k;
      do ppa = $urandom & 32'hFFFF_FFF0; while (pages.exists(ppa));
      w = new[512];
      foreach (w[i]) w[i] = 64'($urandom) << 32 | 64'($urandom);
      w[0] = JOURNAL_MAGIC;
      w[1] = {32'd77, p};
      records = chance(10) ? 504 : $urandom % 505;
      last_location = -1;
      w[5] = 64'(records);
      for (int r = 0; r < records; r++) begin
        int pick;
        pick = $urandom % 10;
        if (pick < 5) begin
          w[8+r] = {4'($urandom % 15), 28'($urandom), 32'($urandom)};
        end else if (pick < 7) begin
          w[8+r] = escape(chance(50) ? 0 : 1 + $urandom % 6, 56'($urandom));
        end else if (pick < 9 && r + 1 < records) begin
          int segment;
          int unsigned start_page;
          int unsigned location;
          segment = chance(10) ? 16'hFFFE + $urandom % 2 : chance(15) ? 0 : $urandom % 3000;
          start_page = p - $urandom % 500;
          location = $urandom;
          w[8+r] = escape(7, {8'h00, 16'(segment), 32'(start_page)});
          w[8+r+1] = escape(8, {24'h0, 32'(location)});
          expected.push_back(pair_key(segment, start_page, location, p, r));
          last_location = r + 1;
          r++;
        end else begin
          // a location with no done before it, or a done cut short
          w[8+r] = escape(chance(50) ? 8 : 7, 56'($urandom));
          if (r + 1 < records && w[8+r][59:56] == 4'd7) begin
            w[8+r+1] = escape(3, 56'($urandom));
            r++;
          end
        end
      end
      // a done record as the last counted one, with a location just past the count
      if (records > 0 && records < 504 && last_location != records - 1 && chance(20)) begin
        w[8+records-1] = escape(7, 56'($urandom));
        w[8+records]   = escape(8, 56'($urandom));
      end
      pages[ppa] = w;
      if (chance(fail_pct)) begin
        unreadable[ppa] = 1'b1;
        error_expected  = 1'b1;
        while (expected.size() > 0 && expected[$].len() > 0 && page_of(
            expected[$]
        ) == p) begin
          void'(expected.pop_back());
        end
      end

      if (k == count - 1 && !unreadable.exists(ppa)) begin
        slow_expected = w[3][SEQ_W-1:0];
      end

      // index entry of page p
      begin
        longint a;
        logic [AXI_DATA_W-1:0] beat;
        a = index_beat((p % 65536) / 8);
        beat = dram.exists(a) ? dram[a] : '1;
        beat[32*(p%8)+:32] = ppa;
        dram[a] = beat;
      end
    end
  endtask

  function automatic int unsigned page_of(input string key);
    int segment;
    int unsigned start_page;
    int unsigned ppa;
    int unsigned page;
    int record;
    void'($sscanf(key, "%d %d %h %d %d", segment, start_page, ppa, page, record));
    return page;
  endfunction

  // scheduler and DRAM models
  sched_job_t job_q[$];
  longint job_due_q[$];
  mem_rd_req_t rd_q[$];
  longint rd_due_q[$];
  int ready_pct;
  int outstanding_reads;

  always @(negedge clk) begin
    int pick;
    if (!rst_n) begin
      job_ready <= 1'b0;
      done_valid <= 1'b0;
      rd_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      pair_ready <= 1'b0;
    end else begin
      job_ready  <= chance(ready_pct);
      rd_ready   <= chance(ready_pct);
      pair_ready <= chance(ready_pct);

      done_valid <= 1'b0;
      pick = -1;
      foreach (job_due_q[i]) if (pick < 0 && job_due_q[i] <= cycle && chance(60)) pick = i;
      if (pick >= 0) begin
        sched_job_t j;
        sched_done_t d;
        longint base;
        int unsigned a;
        j = job_q[pick];
        a = 32'(j.ppa);
        d = '{status: CST_CLEAN, bucket: '0, plane_mask: '0, oob: '1, ppa: j.ppa, ctx: j.ctx};
        base = longint'(REGION_BASE) + 4096 * (longint'(j.handle) - HANDLE_BASE);
        if (!pages.exists(a)) begin
          fail($sformatf("READ of %08h, which the index does not name", a));
        end else if (unreadable.exists(a)) begin
          d.status = CST_UNCORRECTABLE;
        end else begin
          for (int b = 0; b < 128; b++) begin
            dram[base+32*b] = {pages[a][4*b+3], pages[a][4*b+2], pages[a][4*b+1], pages[a][4*b]};
          end
        end
        if (chance(10) && d.status == CST_CLEAN) d.status = CST_CORRECTED;
        done_valid <= 1'b1;
        done_data  <= d;
        job_q.delete(pick);
        job_due_q.delete(pick);
      end

      rd_rsp_valid <= 1'b0;
      pick = -1;
      foreach (rd_due_q[i]) if (pick < 0 && rd_due_q[i] <= cycle && chance(50)) pick = i;
      if (pick >= 0) begin
        longint a;
        a = longint'(rd_q[pick].addr);
        rd_rsp_valid <= 1'b1;
        rd_rsp <= '{
            data: dram.exists(a) ? dram[a] : {8{32'hDEAD_BEEF}},
            resp: AXI_RESP_OKAY,
            tag: rd_q[pick].tag
        };
        rd_q.delete(pick);
        rd_due_q.delete(pick);
        outstanding_reads--;
      end
    end
  end

  string seen[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "rebuild_records: cycle limit reached");
    if (rst_n) begin
      if (job_valid && job_ready) begin
        if (job.op != NOP_READ || job.cls != CLS_META || job.ctx[31:30] != 2'b11) begin
          fail("page job is not a metadata READ of the rebuild");
        end
        if (job.handle < HANDLE_BASE + REBUILD_PAGE + 72 ||
            job.handle >= HANDLE_BASE + REBUILD_PAGE + 72 + BUFFERS) begin
          fail($sformatf("read buffer handle %0h", job.handle));
        end
        job_q.push_back(job);
        job_due_q.push_back(cycle + 2 + $urandom % 80);
      end
      if (rd_valid && rd_ready) begin
        if (rd_req.tag[7:6] != 2'b01) fail("read tag outside 0x40 to 0x7F");
        rd_q.push_back(rd_req);
        rd_due_q.push_back(cycle + 2 + $urandom % 50);
        outstanding_reads++;
        if (outstanding_reads > 40) fail("more than 40 reads outstanding");
      end
      if (pair_valid && pair_ready) begin
        seen.push_back(pair_key(pair.segment, pair.start_page, 32'(pair.ppa), pair.page, pair.record
                       ));
      end
    end
  end

  task automatic run(input string name, input int unsigned first, input int count, input bit cut);
    longint t0;
    longint cut_at;
    seen.delete();
    @(negedge clk);
    start = 1'b1;
    first_page = first;
    end_page = first + count;
    @(negedge clk);
    start = 1'b0;
    t0 = cycle;
    cut_at = t0 + 500 + $urandom % 3000;
    while (!done && cycle < t0 + 1000000) begin
      @(negedge clk);
      if (cut && cycle >= cut_at) return;
    end
    if (!done) begin
      fail($sformatf("%s: record pass did not end", name));
      return;
    end
    if (lost != (unreadable.size() != 0)) begin
      fail($sformatf("%s: lost page flag %0d, expected %0d", name, lost, unreadable.size() != 0));
    end
    if (error != error_expected) begin
      fail($sformatf("%s: error flag %0d, expected %0d", name, error, error_expected));
    end
    if (slow != slow_expected) begin
      fail($sformatf("%s: S_low %0d of the last page, expected %0d", name, slow, slow_expected));
    end
    // newest round: the last segment 0 pair before a block-remap snapshot pair, in page order
    begin
      bit first_seen;
      bit round_expected;
      int unsigned first_j;
      int unsigned first_block;
      int unsigned round_j_expected;
      int unsigned round_block_expected;
      first_seen = 1'b0;
      round_expected = 1'b0;
      first_j = 0;
      first_block = 0;
      round_j_expected = 0;
      round_block_expected = 0;
      foreach (expected[i]) begin
        int segment;
        int unsigned start_page;
        int unsigned location;
        ppa_t location_ppa;
        void'($sscanf(expected[i], "%d %d %h", segment, start_page, location));
        location_ppa = ppa_t'(location);
        if (segment == 0) begin
          first_seen  = 1'b1;
          first_j     = start_page;
          first_block = location_ppa.block;
        end else if (segment == 16'hFFFE && first_seen) begin
          round_expected = 1'b1;
          round_j_expected = first_j;
          round_block_expected = first_block;
        end
      end
      if (!error_expected && round_valid != round_expected) begin
        fail($sformatf("%s: round flag %0d, expected %0d", name, round_valid, round_expected));
      end else if (!error_expected && round_expected &&
                   (round_j != round_j_expected || round_block != round_block_expected)) begin
        fail($sformatf("%s: round J %0d in block %0d, expected J %0d in block %0d", name, round_j,
                       round_block, round_j_expected, round_block_expected));
      end
      if (round_expected) rounds_checked++;
    end

    seen.sort();
    expected.sort();
    if (seen.size() != expected.size()) begin
      fail($sformatf("%s: %0d pairs, expected %0d", name, seen.size(), expected.size()));
    end
    foreach (expected[i]) begin
      if (i >= seen.size() || seen[i] != expected[i]) begin
        fail($sformatf(
             "%s: pair %s, expected %s", name, i < seen.size() ? seen[i] : "none", expected[i]));
        break;
      end
    end
    $display("%s: %0d pages, %0d pairs, %0d cycles", name, count, seen.size(), cycle - t0);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    rounds_checked = 0;
    cycle = 0;
    start = 1'b0;
    first_page = '0;
    end_page = '0;
    outstanding_reads = 0;
    cfg = '0;
    cfg.region_base = REGION_BASE;
    cfg.region_handle_base = HANDLE_BASE;
    cfg.rebuild_page = REBUILD_PAGE;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // fixed and random ranges, an empty range, unreadable pages, a reset in a pass
    for (int t = 0; t < 8; t++) begin
      int unsigned first;
      int count;
      string name;
      first = t == 1 ? 32'h0001_FFF0 : $urandom % 1000000;
      count = t == 3 ? 0 : 5 + $urandom % 40;
      ready_pct = t == 2 ? 40 : 85;
      name = t == 3 ? "empty range" : t == 4 ? "unreadable pages" : t == 5 ? "cut" :
          t == 6 ? "after reset" : $sformatf("case %0d", t);
      if (t != 6) build(first, count, t == 4 ? 20 : 0);
      else first = first_page;
      if (t == 6) count = end_page - first_page;
      run(name, first, count, t == 5);
      if (t == 5) begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        job_q.delete();
        job_due_q.delete();
        rd_q.delete();
        rd_due_q.delete();
        outstanding_reads = 0;
        rst_n = 1'b1;
      end
    end

    if (rounds_checked == 0) fail("no range held a complete round");
    if (errors != 0) $fatal(1, "rebuild_records: %0d errors", errors);
    $display("rebuild_records: passed");
    $finish;
  end

endmodule
