// The testbench writes anchor records into both anchor blocks of a NAND model with its own
// encoder, tears and corrupts some of them, and checks that the search returns the newest record
// that reads back whole, with its generations and chain, against the list it wrote.
module rebuild_anchor_tb;
  import mft_pkg::*;
  import mft_journal_ckpt_pkg::*;

  localparam int CYCLE_LIMIT = 1000000;
  localparam logic [AXI_ADDR_W-1:0] REGION_BASE = 40'h05_0000_0000;
  localparam int HANDLE_BASE = 32'h0010_0000;
  localparam int JOURNAL_PAGE = 70;
  localparam int REMAP_PAGE = 2000;
  localparam int PAGES = 15;
  localparam int WORDLINES = PAGES / 3;

  logic clk;
  logic rst_n;
  mft_cfg_t cfg;
  logic start;
  logic done;
  logic found;
  logic [31:0] number;
  logic block;
  jpage_t oldest;
  seq_t seq_high;
  logic emit;
  jpage_t emit_page;
  logic load_valid;
  logic load_ready;
  anchor_load_t load;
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

  mft_rebuild_anchor u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_start           (start),
      .o_done            (done),
      .o_found           (found),
      .o_number          (number),
      .o_block           (block),
      .o_oldest          (oldest),
      .o_seq_high        (seq_high),
      .i_emit            (emit),
      .i_emit_page       (emit_page),
      .o_load_valid      (load_valid),
      .i_load_ready      (load_ready),
      .o_load            (load),
      .o_emit_busy       (),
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
  longint cycle;

  task automatic fail(input string msg);
    errors++;
    if (errors < 30) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  function automatic bit chance(input int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic logic [31:0] crc_bits(input logic [31:0] seed_crc, input logic [7:0] b);
    logic [31:0] crc;
    crc = seed_crc ^ 32'(b);
    for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'h82F6_3B78 : crc >> 1;
    return crc;
  endfunction

  // records as written: page words, lists and where they sit
  typedef struct {
    int number;
    int plane;
    int page;
    bit oob_good;
    bit page_good;
    bit unreadable;
    bit data_unreadable;
    int gens;
    int chain;
    int listed;
    logic [63:0] words[512];
  } record_t;

  record_t records[$];
  logic [15:0] remap_a;
  logic [15:0] remap_b;
  logic [AXI_DATA_W-1:0] dram[longint];

  // NAND: per anchor block and wordline, the index of the record there
  int at[2][WORDLINES];

  // a pad page that a torn record program left readable, at page 3w + 1 of its wordline
  int pad_plane;
  int pad_wordline;
  int pad_number;

  function automatic oob_t anchor_oob(input int n);
    oob_t o;
    logic [31:0] crc;
    o = '0;
    o.lba = 32'(n);
    o.seq = seq_t'(1000 + n);
    o.stream = STREAM_META;
    o.kind = KIND_ANCHOR;
    crc = 32'hFFFF_FFFF;
    for (int b = 0; b < 12; b++) crc = crc_bits(crc, o[8*b+:8]);
    o.crc = ~crc;
    return o;
  endfunction

  function automatic oob_t pad_oob(input int n, input int index);
    oob_t o;
    logic [31:0] crc;
    o = '0;
    o.lba = 32'hFFFF_FFFF;
    o.seq = seq_t'(1000 + n + index);
    o.stream = STREAM_META;
    o.kind = KIND_PAD;
    crc = 32'hFFFF_FFFF;
    for (int b = 0; b < 12; b++) crc = crc_bits(crc, o[8*b+:8]);
    o.crc = ~crc;
    return o;
  endfunction

  task automatic make_record(input int n, input int plane, input int page, output record_t r);
    logic [ 7:0] bytes[$];
    logic [31:0] crc;
    r.number = n;
    r.plane = plane;
    r.page = page;
    r.oob_good = 1'b1;
    r.page_good = 1'b1;
    r.unreadable = 1'b0;
    r.data_unreadable = 1'b0;
    r.gens = 1 + $urandom % 64;
    r.chain = $urandom % 65;
    r.listed = r.chain == 0 ? 0 : chance(20) ? ANCHOR_REPLACED : $urandom % 40;
    foreach (r.words[w]) r.words[w] = '0;
    r.words[0] = 64'h4D46_5441_4E43_0002;
    r.words[1] = 64'(n);
    r.words[2] = {8'h00, 8'(r.chain), 8'h00, 1'b0, 7'(r.gens), 32'(7 * n + r.gens - 1)};
    r.words[3] = {22'd0, 10'(r.listed), 32'(100 * n)};
    for (int k = 0; k < r.listed; k++) begin
      r.words[84+k/2][32*(k%2)+:32] = {1'b1, 6'(k * r.chain / r.listed), 9'($urandom), 16'($urandom)};
    end
    for (int k = 0; k < r.gens; k++) r.words[4+k] = {32'(7 * n + k), 32'(100 * n + 3 * k)};
    for (int k = 0; k < r.chain; k++) begin
      r.words[68+k/4][16*(k%4)+:16] = {1'b1, 5'h00, 10'((n * 13 + k * 7) % 1000)};
    end
    crc = 32'hFFFF_FFFF;
    for (int b = 0; b < 4064; b++) crc = crc_bits(crc, r.words[b/8][8*(b%8)+:8]);
    r.words[508] = 64'(~crc);
  endtask

  // the expected result: the highest good number whose page also reads good
  int expected_index;

  task automatic write_anchor(input int count, input int torn_pct, input int bad_oob_pct,
                              input int unreadable_pct);
    int plane;
    int wl;
    records.delete();
    foreach (at[p, w]) at[p][w] = -1;
    plane = $urandom % 2;
    wl = 0;
    for (int n = 1; n <= count; n++) begin
      record_t r;
      if (wl == WORDLINES) begin
        plane = 1 - plane;
        wl = 0;
        for (int w = 0; w < WORDLINES; w++) at[plane][w] = -1;
      end
      make_record(n + 40, plane, 3 * wl, r);
      if (chance(torn_pct)) begin
        r.page_good = 1'b0;
        r.words[5+$urandom%100] ^= 64'(1) << ($urandom % 64);
      end
      if (chance(bad_oob_pct)) r.oob_good = 1'b0;
      if (chance(unreadable_pct)) r.unreadable = 1'b1;
      if (chance(unreadable_pct)) r.data_unreadable = 1'b1;
      records.push_back(r);
      at[plane][wl] = records.size() - 1;
      wl++;
    end
    expected_index = -1;
    foreach (records[i]) begin
      bit listed;
      listed = at[records[i].plane][records[i].page/3] == i;
      if (listed && records[i].oob_good && records[i].page_good && !records[i].unreadable &&
          !records[i].data_unreadable) begin
        expected_index = i;
      end
    end
  endtask

  // models of the scheduler and DRAM
  sched_job_t job_q[$];
  longint job_due_q[$];
  mem_rd_req_t rd_q[$];
  longint rd_due_q[$];
  int fetches;

  always @(negedge clk) begin
    int pick;
    if (!rst_n) begin
      job_ready <= 1'b0;
      done_valid <= 1'b0;
      rd_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
    end else begin
      job_ready  <= chance(70);
      rd_ready   <= chance(70);
      done_valid <= 1'b0;
      pick = -1;
      foreach (job_due_q[i]) if (pick < 0 && job_due_q[i] <= cycle && chance(50)) pick = i;
      if (pick >= 0) begin
        sched_job_t j;
        sched_done_t d;
        int idx;
        bit pad;
        j = job_q[pick];
        idx = (j.ppa.plane < 2 && j.ppa.page % 3 == 0 && j.ppa.page / 3 < WORDLINES) ?
            at[j.ppa.plane][j.ppa.page/3] : -1;
        d = '{status: CST_CLEAN, bucket: '0, plane_mask: '0, oob: '1, ppa: j.ppa, ctx: j.ctx};
        pad = int'(j.ppa.plane) == pad_plane && int'(j.ppa.page) == 3 * pad_wordline + 1;
        if (idx < 0 && pad) begin
          d.oob = pad_oob(pad_number, 4);
        end else if (idx < 0) begin
          d.oob = '1;
        end else if (records[idx].unreadable) begin
          d.status = CST_UNCORRECTABLE;
        end else begin
          d.oob = anchor_oob(records[idx].number);
          if (!records[idx].oob_good) d.oob.crc = ~d.oob.crc;
          if (j.op == NOP_READ) begin
            longint base;
            base = longint'(REGION_BASE) + 4096 * (longint'(j.handle) - HANDLE_BASE);
            for (int b = 0; b < 128; b++) begin
              dram[base+32*b] = {
                records[idx].words[4*b+3],
                records[idx].words[4*b+2],
                records[idx].words[4*b+1],
                records[idx].words[4*b]
              };
            end
          end
        end
        if (j.op == NOP_READ && idx >= 0 && records[idx].data_unreadable) begin
          d.status = CST_UNCORRECTABLE;
        end
        done_valid <= 1'b1;
        done_data  <= d;
        job_q.delete(pick);
        job_due_q.delete(pick);
      end

      rd_rsp_valid <= 1'b0;
      pick = -1;
      foreach (rd_due_q[i]) if (pick < 0 && rd_due_q[i] <= cycle && chance(50)) pick = i;
      if (pick >= 0) begin
        logic [AXI_DATA_W-1:0] data;
        longint a;
        a = longint'(rd_q[pick].addr);
        if (a == longint'(REGION_BASE) + 4096 * REMAP_PAGE) begin
          data = '1;
          data[15:0] = remap_a;
          data[31:16] = remap_b;
        end else begin
          data = dram.exists(a) ? dram[a] : {8{32'hDEAD_BEEF}};
        end
        rd_rsp_valid <= 1'b1;
        rd_rsp <= '{data: data, resp: AXI_RESP_OKAY, tag: rd_q[pick].tag};
        rd_q.delete(pick);
        rd_due_q.delete(pick);
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "rebuild_anchor: cycle limit reached");
    if (rst_n) begin
      if (job_valid && job_ready) begin
        if (job.ppa.channel != 0 || job.ppa.die != 0 || job.ppa.slot != 0 || job.ppa.plane > 1) begin
          fail("anchor read outside the anchor blocks");
        end
        if (job.ppa.block != (job.ppa.plane == 0 ? remap_a[9:0] : remap_b[9:0])) begin
          fail("anchor read of a block the remap does not name");
        end
        if (job.op == NOP_READ) begin
          fetches++;
          if (job.handle != HANDLE_BASE + JOURNAL_PAGE + ANCHOR_PAGE) fail("fetch handle");
        end else if (job.op != NOP_READ_OOB) begin
          fail("anchor job is not a read");
        end
        job_q.push_back(job);
        job_due_q.push_back(cycle + 2 + $urandom % 30);
      end
      if (rd_valid && rd_ready) begin
        foreach (rd_q[i]) if (rd_q[i].tag == rd_req.tag) fail("read tag already outstanding");
        rd_q.push_back(rd_req);
        rd_due_q.push_back(cycle + 2 + $urandom % 40);
      end
    end
  end

  // load entries against the record
  anchor_load_t loads[$];

  always @(posedge clk) begin
    if (rst_n && load_valid && load_ready) loads.push_back(load);
  end

  always @(negedge clk) begin
    load_ready <= rst_n && chance(60);
  end

  task automatic check_loads(input jpage_t page);
    record_t r;
    int k;
    r = records[expected_index];
    if (loads.size() != 1 + r.gens + r.chain + r.listed) begin
      fail($sformatf("%0d load entries, expected %0d", loads.size(),
                     1 + r.gens + r.chain + r.listed));
      return;
    end
    if (loads[0].kind != LOAD_STATE || loads[0].number != 32'(r.number) ||
        loads[0].block != 1'(r.plane) || loads[0].page != page) begin
      fail("load state entry");
    end
    for (k = 0; k < r.gens; k++) begin
      if (loads[1+k].kind != LOAD_GENERATION || loads[1+k].generation != r.words[4+k][63:32] ||
          loads[1+k].page != r.words[4+k][31:0]) begin
        fail($sformatf("generation entry %0d", k));
      end
    end
    for (k = 0; k < r.chain; k++) begin
      if (loads[1+r.gens+k].kind != LOAD_CHAIN ||
          loads[1+r.gens+k].sb != r.words[68+k/4][16*(k%4)+:SB_W]) begin
        fail($sformatf("chain entry %0d", k));
      end
    end
    for (k = 0; k < r.listed; k++) begin
      if (loads[1+r.gens+r.chain+k].kind != LOAD_REPLACED ||
          loads[1+r.gens+r.chain+k].number != r.words[84+k/2][32*(k%2)+:32]) begin
        fail($sformatf("replaced-plane entry %0d", k));
      end
    end
  endtask

  task automatic run_search(input string name);
    longint t0;
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    t0 = cycle;
    while (!done && cycle < t0 + 100000) @(negedge clk);
    if (!done) begin
      fail($sformatf("%s: search did not end", name));
      return;
    end
    if (expected_index < 0) begin
      if (found) fail($sformatf("%s: found a record where none is whole", name));
      return;
    end
    if (!found) begin
      fail($sformatf("%s: no record found, expected %0d", name, records[expected_index].number));
      return;
    end
    if (number != 32'(records[expected_index].number) ||
        block != 1'(records[expected_index].plane) ||
        oldest != jpage_t'(records[expected_index].words[3][31:0])) begin
      fail($sformatf(
           "%s: found %0d in block %0d, expected %0d in block %0d",
           name,
           number,
           block,
           records[expected_index].number,
           records[expected_index].plane
           ));
    end
    if (longint'(seq_high) < 1000 + longint'(records[expected_index].number))
      fail($sformatf("%s: highest anchor number %0d is below the found record's", name, seq_high));
    for (int pass = 0; pass < 2; pass++) begin
      jpage_t page;
      page = jpage_t'($urandom);
      loads.delete();
      @(negedge clk);
      emit = 1'b1;
      emit_page = page;
      @(negedge clk);
      emit = 1'b0;
      repeat (3000) @(negedge clk);
      check_loads(page);
    end
    $display("%s: record %0d of %0d, %0d fetches", name, records[expected_index].number,
             records.size(), fetches);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    fetches = 0;
    start = 1'b0;
    emit = 1'b0;
    emit_page = '0;
    pad_plane = -1;
    pad_wordline = 0;
    pad_number = 0;
    cfg = '0;
    cfg.pages = 11'(PAGES);
    cfg.region_base = REGION_BASE;
    cfg.region_handle_base = HANDLE_BASE;
    cfg.journal_page = JOURNAL_PAGE;
    cfg.remap_page = REMAP_PAGE;
    remap_a = 16'd1010;
    remap_b = 16'd0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    write_anchor(3, 0, 0, 0);
    run_search("three records");
    write_anchor(7, 0, 0, 0);
    run_search("second block");
    for (int t = 0; t < 12; t++) begin
      write_anchor(1 + $urandom % 12, 30, 20, 10);
      run_search($sformatf("torn %0d", t));
    end

    // the newest record is torn, so the one before it stands
    write_anchor(6, 0, 0, 0);
    records[5].page_good = 1'b0;
    records[5].words[80] ^= 64'h10;
    expected_index = 4;
    run_search("newest torn");

    // a reset in the middle of a search, then a search from the start
    write_anchor(9, 10, 10, 0);
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    repeat (200) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    job_q.delete();
    job_due_q.delete();
    rd_q.delete();
    rd_due_q.delete();
    rst_n = 1'b1;
    run_search("after reset");

    // The newest record page reads with a bad OOB, but its second page was written, so its pads
    // must raise the highest number. A reset comes first, because the highest number is kept from
    // earlier searches until then.
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    write_anchor(6, 0, 0, 0);
    records[5].oob_good = 1'b0;
    pad_plane = records[5].plane;
    pad_wordline = records[5].page / 3;
    pad_number = records[5].number;
    expected_index = 4;
    run_search("torn record with a readable pad page");
    if (longint'(seq_high) < 1000 + longint'(pad_number) + 4)
      fail($sformatf("pad page: highest number %0d is below the pad's", seq_high));

    if (errors != 0) $fatal(1, "rebuild_anchor: %0d errors", errors);
    $display("rebuild_anchor: passed");
    $finish;
  end

endmodule
