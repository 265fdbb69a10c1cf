// The testbench places checkpoint copies in a placement order of its own (rounds of table
// segments and both snapshots, failed programs placed again, pages that failed and still read
// whole, copies newer than the durable pairs and copies older than J), offers the trusted slots
// in random order and the durable pairs in page order, and checks the table area, the remap area
// and every snapshot entry against the rule of the specification applied to its own lists.
module rebuild_load_tb;
  import mft_pkg::*;
  import mft_journal_ckpt_pkg::*;

  localparam int CYCLE_LIMIT = 20000000;
  localparam logic [AXI_ADDR_W-1:0] REGION_BASE = 40'h03_4000_0000;
  localparam int HANDLE_BASE = 32'h0050_0000;
  localparam int TABLE_PAGE = 16;
  localparam int JOURNAL_PAGE = 400;
  localparam int REBUILD_PAGE = 700;
  localparam int REMAP_PAGE = 1200;
  localparam int SUPERBLOCKS = 601;
  localparam int SBT_PAGES = (SUPERBLOCKS + 255) / 256;
  localparam int REMAP_PAGES = (SUPERBLOCKS + 3) / 4;
  localparam int MAX_LBA = 4 * 65536 + 2500;
  localparam int TABLE_PAGES = (MAX_LBA + 1023) / 1024;
  localparam int SEGMENTS = (MAX_LBA + 65535) / 65536;
  localparam int SEGMENT_SBT = 16'hFFFF;
  localparam int SEGMENT_RMP = 16'hFFFE;

  logic clk;
  logic rst_n;
  mft_cfg_t cfg;
  logic clear;
  logic start;
  logic pairs_done;
  logic done;
  logic error;
  logic lost;
  logic slot_valid;
  logic slot_ready;
  ppa_t slot_ppa;
  lba_t slot_tag;
  meta_order_t slot_order;
  logic pair_valid;
  logic pair_ready;
  ckpt_pair_t pair;
  logic snap_valid;
  logic snap_ready;
  sb_t snap_sb;
  logic [127:0] snap;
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
  logic wr_valid;
  logic wr_ready;
  mem_wr_req_t wr_req;
  logic wr_rsp_valid;
  mem_wr_rsp_t wr_rsp;

  mft_rebuild_load u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_clear           (clear),
      .i_start           (start),
      .i_pairs_done      (pairs_done),
      .o_done            (done),
      .o_error           (error),
      .o_lost            (lost),
      .i_slot_valid      (slot_valid),
      .o_slot_ready      (slot_ready),
      .i_slot_ppa        (slot_ppa),
      .i_slot_tag        (slot_tag),
      .i_slot_order      (slot_order),
      .i_pair_valid      (pair_valid),
      .o_pair_ready      (pair_ready),
      .i_pair            (pair),
      .o_snap_valid      (snap_valid),
      .i_snap_ready      (snap_ready),
      .o_snap_sb         (snap_sb),
      .o_snap            (snap),
      .o_job_valid       (job_valid),
      .i_job_ready       (job_ready),
      .o_job             (job),
      .i_done_valid      (done_valid),
      .i_done            (done_data),
      .o_mem_rd_req_valid(rd_valid),
      .i_mem_rd_req_ready(rd_ready),
      .o_mem_rd_req      (rd_req),
      .i_mem_rd_rsp_valid(rd_rsp_valid),
      .i_mem_rd_rsp      (rd_rsp),
      .o_mem_wr_req_valid(wr_valid),
      .i_mem_wr_req_ready(wr_ready),
      .o_mem_wr_req      (wr_req),
      .i_mem_wr_rsp_valid(wr_rsp_valid),
      .i_mem_wr_rsp      (wr_rsp)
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

  function automatic logic [31:0] mix(input int unsigned a, input int unsigned b);
    logic [31:0] x;
    x = a * 32'h9E37_79B1 ^ (b + 32'h7F4A_7C15) * 32'h85EB_CA77;
    x = x ^ (x >> 15);
    x = x * 32'hC2B2_AE3D;
    return x ^ (x >> 13);
  endfunction

  // content of beat b of a programmed page, by the page's own number
  function automatic logic [AXI_DATA_W-1:0] content(input int unsigned uid, input int b);
    logic [AXI_DATA_W-1:0] d;
    for (int l = 0; l < 8; l++) d[32*l+:32] = mix(uid, 32'(8 * b + l));
    return d;
  endfunction

  function automatic longint page_addr(input int page);
    return longint'(REGION_BASE) + 4096 * longint'(page);
  endfunction

  // the metadata stream as placed: one entry per slot in placement order
  typedef struct {
    int unsigned ppa;
    meta_order_t order;
    lba_t tag;
    int unsigned uid;
    bit trusted;
    bit unreadable;
  } slot_t;

  typedef struct {
    int segment;
    int unsigned location;
  } pair_t;

  slot_t placed[$];
  pair_t pairs_q[$];
  int position;
  int unsigned next_uid;
  bit error_expected;
  bit lost_expected;
  logic [AXI_DATA_W-1:0] dram[longint];
  logic [AXI_DATA_W-1:0] remap_before[int];

  // positions count in a mixed radix: slot, plane, page of the wordline, channel, die,
  // wordline, chain place
  function automatic meta_order_t order_of(input int p);
    meta_order_t o;
    int sub;
    o = '0;
    o.slot = SLOT_W'(p % 4);
    p /= 4;
    o.plane = PLANE_W'(p % 4);
    p /= 4;
    sub = p % 3;
    p /= 3;
    o.channel = CHANNEL_W'(p % 2);
    p /= 2;
    o.die = DIE_W'(p % 2);
    p /= 2;
    o.wordline = 10'(p % 4);
    p /= 4;
    o.place = 6'(p);
    o.page  = PAGE_W'(3 * o.wordline + sub);
    return o;
  endfunction

  function automatic int unsigned ppa_of(input meta_order_t o);
    ppa_t a;
    a = '{
        channel: o.channel,
        die: o.die,
        plane: o.plane,
        block: BLOCK_W'(20 + o.place),
        page: o.page,
        slot: o.slot
    };
    return 32'(a);
  endfunction

  function automatic int place_slot(input lba_t tag, input bit trusted);
    slot_t s;
    position += 1 + (chance(25) ? $urandom % 30 : 0);
    s.order = order_of(position);
    s.ppa = ppa_of(s.order);
    s.tag = tag;
    s.uid = next_uid++;
    s.trusted = trusted;
    s.unreadable = 1'b0;
    placed.push_back(s);
    return placed.size() - 1;
  endfunction

  function automatic int copy_pages(input int segment);
    if (segment == SEGMENT_SBT) return SBT_PAGES;
    if (segment == SEGMENT_RMP) return REMAP_PAGES;
    return segment == SEGMENTS - 1 ? TABLE_PAGES - 64 * segment : 64;
  endfunction

  function automatic lba_t tag_of(input int segment, input int k);
    if (segment == SEGMENT_SBT) return {TAG_SB_TABLE, 28'(k)};
    if (segment == SEGMENT_RMP) return {TAG_REMAP, 28'(k)};
    return {TAG_TABLE, 28'(64 * segment + k)};
  endfunction

  // a copy: its pages in tag order, failed programs placed again after them, and the PPA of
  // its first trusted slot as location
  function automatic int unsigned place_copy(input int segment, input int fail_pct);
    int retry [$];
    int first;
    first = -1;
    for (int k = 0; k < copy_pages(segment); k++) begin
      int i;
      bit failed;
      failed = chance(fail_pct);
      // a failed program that still reads back whole stays trusted
      i = place_slot(tag_of(segment, k), !failed || chance(30));
      if (placed[i].trusted && first < 0) first = i;
      if (failed) retry.push_back(k);
    end
    while (retry.size() > 0) begin
      int i;
      int k;
      k = retry.pop_front();
      i = place_slot(tag_of(segment, k), 1'b1);
      if (first < 0) first = i;
    end
    return placed[first].ppa;
  endfunction

  // rounds of copies, of which those from first_copy to last_copy have durable pairs
  task automatic build(input int rounds, input int extra, input int first_copy, input int last_copy,
                       input int fail_pct, input int junk);
    int copy;
    placed.delete();
    pairs_q.delete();
    position = $urandom % 100;
    next_uid = $urandom;
    error_expected = 1'b0;
    lost_expected = 1'b0;
    copy = 0;
    for (int r = 0; r <= rounds; r++) begin
      for (int c = 0; c < SEGMENTS + 2; c++) begin
        int segment;
        int unsigned location;
        if (r == rounds && c >= extra) break;
        segment  = c < SEGMENTS ? c : (c == SEGMENTS ? SEGMENT_SBT : SEGMENT_RMP);
        location = place_copy(segment, fail_pct);
        if (copy >= first_copy && copy <= last_copy) begin
          pairs_q.push_back('{segment: segment, location: location});
        end
        copy++;
      end
    end
    // checkpoint slots whose tags name nothing the load keeps
    for (int j = 0; j < junk; j++) begin
      int i;
      case ($urandom % 4)
        0: i = place_slot({TAG_TABLE, 28'(TABLE_PAGES + $urandom % 100)}, 1'b1);
        1: i = place_slot({TAG_SB_TABLE, 28'(4 + $urandom % 10)}, 1'b1);
        2: i = place_slot({TAG_REMAP, 28'(REMAP_PAGES + $urandom % 100)}, 1'b1);
        default: i = place_slot({4'(3 + $urandom % 13), 28'($urandom)}, 1'b1);
      endcase
    end
  endtask

  // the copy's page: the first trusted slot of the tag at or after the location
  function automatic int wanted(input int segment, input int k);
    int newest;
    int from;
    newest = -1;
    foreach (pairs_q[i]) if (pairs_q[i].segment == segment) newest = i;
    if (newest < 0) return -1;
    from = -1;
    foreach (placed[i]) begin
      if (from < 0 && placed[i].trusted && placed[i].ppa == pairs_q[newest].location) from = i;
    end
    if (from < 0) return -3;
    for (int i = from; i < placed.size(); i++) begin
      if (placed[i].trusted && placed[i].tag == tag_of(segment, k)) return i;
    end
    return -2;
  endfunction

  // scheduler, DRAM and states models
  sched_job_t job_q[$];
  longint job_due_q[$];
  mem_rd_req_t rd_q[$];
  longint rd_due_q[$];
  mem_wr_req_t wr_q[$];
  longint wr_due_q[$];
  int ready_pct;
  int reads_out;
  int slverr_after;
  bit slverr_case;
  int writes_out;
  int jobs_read[int unsigned];
  int snap_seen[int];
  logic [127:0] snap_value[int];

  function automatic logic [AXI_DATA_W-1:0] dram_read(input longint a);
    if (!dram.exists(a)) begin
      dram[a] = {
        mix(32'(a), 1),
        mix(32'(a), 2),
        mix(32'(a), 3),
        mix(32'(a), 4),
        mix(32'(a), 5),
        mix(32'(a), 6),
        mix(32'(a), 7),
        mix(32'(a), 8)
      };
    end
    return dram[a];
  endfunction

  function automatic int slot_by_ppa(input int unsigned a);
    foreach (placed[i]) if (placed[i].ppa == a) return i;
    return -1;
  endfunction

  function automatic bit allowed_write(input longint a);
    longint rebuild_low;
    longint rebuild_high;
    rebuild_low  = page_addr(REBUILD_PAGE + 104);
    rebuild_high = page_addr(REBUILD_PAGE + 72 + 16777216 / 512);
    if (a >= rebuild_low && a < rebuild_high) return 1'b1;
    return a >= page_addr(TABLE_PAGE) && a < page_addr(TABLE_PAGE + TABLE_PAGES);
  endfunction

  always @(negedge clk) begin
    int pick;
    if (!rst_n) begin
      job_ready <= 1'b0;
      done_valid <= 1'b0;
      rd_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      wr_ready <= 1'b0;
      wr_rsp_valid <= 1'b0;
      snap_ready <= 1'b0;
      job_q.delete();
      job_due_q.delete();
      rd_q.delete();
      rd_due_q.delete();
      wr_q.delete();
      wr_due_q.delete();
      reads_out  = 0;
      writes_out = 0;
    end else begin
      job_ready  <= chance(ready_pct);
      rd_ready   <= chance(ready_pct);
      wr_ready   <= chance(ready_pct);
      snap_ready <= chance(ready_pct);

      // page reads write the page into DRAM before their completion
      done_valid <= 1'b0;
      pick = -1;
      foreach (job_due_q[i]) if (pick < 0 && job_due_q[i] <= cycle && chance(60)) pick = i;
      if (pick >= 0) begin
        sched_job_t j;
        sched_done_t d;
        longint base;
        int i;
        j = job_q[pick];
        d = '{status: CST_CLEAN, bucket: '0, plane_mask: '0, oob: '1, ppa: j.ppa, ctx: j.ctx};
        base = page_addr(int'(j.handle) - HANDLE_BASE);
        i = slot_by_ppa(32'(j.ppa));
        if (i < 0 || !placed[i].trusted) begin
          fail($sformatf("READ of %08h, which is no trusted checkpoint slot", j.ppa));
        end else if (placed[i].unreadable) begin
          d.status = CST_UNCORRECTABLE;
        end else begin
          for (int b = 0; b < 128; b++) dram[base+32*b] = content(placed[i].uid, b);
          if (chance(10)) d.status = CST_CORRECTED;
        end
        done_valid <= 1'b1;
        done_data  <= d;
        job_q.delete(pick);
        job_due_q.delete(pick);
      end

      // reads and writes answer in any order, and a write lands when it is answered
      rd_rsp_valid <= 1'b0;
      pick = -1;
      foreach (rd_due_q[i]) if (pick < 0 && rd_due_q[i] <= cycle && chance(50)) pick = i;
      if (pick >= 0) begin
        rd_rsp_valid <= 1'b1;
        rd_rsp <= '{
            data: dram_read(longint'(rd_q[pick].addr)),
            resp: slverr_after == 1 ? AXI_RESP_SLVERR : AXI_RESP_OKAY,
            tag: rd_q[pick].tag
        };
        if (slverr_after > 0) slverr_after--;
        rd_q.delete(pick);
        rd_due_q.delete(pick);
        reads_out--;
      end

      wr_rsp_valid <= 1'b0;
      pick = -1;
      foreach (wr_due_q[i]) if (pick < 0 && wr_due_q[i] <= cycle && chance(50)) pick = i;
      if (pick >= 0) begin
        longint a;
        logic [AXI_DATA_W-1:0] beat;
        a = longint'(wr_q[pick].addr);
        beat = dram_read(a);
        for (int k = 0; k < AXI_STRB_W; k++) begin
          if (wr_q[pick].strb[k]) beat[8*k+:8] = wr_q[pick].data[8*k+:8];
        end
        dram[a] = beat;
        wr_rsp_valid <= 1'b1;
        wr_rsp <= '{resp: AXI_RESP_OKAY, tag: wr_q[pick].tag};
        wr_q.delete(pick);
        wr_due_q.delete(pick);
        writes_out--;
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "rebuild_load: cycle limit reached");
    if (rst_n) begin
      if (job_valid && job_ready) begin
        int page;
        if (job.op != NOP_READ || job.cls != CLS_META || job.ctx[31:30] != 2'b01) begin
          fail("page job is not a metadata READ of the load");
        end
        page = int'(job.handle) - HANDLE_BASE;
        if (!(page >= TABLE_PAGE && page < TABLE_PAGE + TABLE_PAGES) &&
            !(page >= JOURNAL_PAGE + 256 && page < JOURNAL_PAGE + 256 + SBT_PAGES) &&
            !(page >= REMAP_PAGE && page < REMAP_PAGE + REMAP_PAGES)) begin
          fail($sformatf("READ into region page %0d", page));
        end
        if (jobs_read.exists(page)) fail($sformatf("region page %0d read twice", page));
        jobs_read[page] = 1;
        job_q.push_back(job);
        job_due_q.push_back(cycle + 2 + $urandom % 200);
      end
      if (rd_valid && rd_ready) begin
        if (rd_req.tag < 8'hA0 || rd_req.tag > 8'hBF) fail("read tag outside 0xA0 to 0xBF");
        foreach (rd_q[i]) if (rd_q[i].tag == rd_req.tag) fail("read tag reused while outstanding");
        rd_q.push_back(rd_req);
        rd_due_q.push_back(cycle + 2 + $urandom % 60);
        reads_out++;
      end
      if (wr_valid && wr_ready) begin
        if (wr_req.tag < 8'h80 || wr_req.tag > 8'h9F) fail("write tag outside 0x80 to 0x9F");
        if (!allowed_write(longint'(wr_req.addr))) begin
          fail($sformatf("write to %h, outside the load's areas", wr_req.addr));
        end
        foreach (wr_q[i]) begin
          if (wr_q[i].addr == wr_req.addr && (wr_q[i].strb & wr_req.strb) != '0) begin
            fail($sformatf("second write to %h while one is outstanding", wr_req.addr));
          end
        end
        wr_q.push_back(wr_req);
        wr_due_q.push_back(cycle + 2 + $urandom % 60);
        writes_out++;
      end
      if (snap_valid && snap_ready) begin
        snap_seen[int'(snap_sb)]++;
        snap_value[int'(snap_sb)] = snap;
      end
    end
  end

  // chain read and record pass as seen at the ports
  task automatic offer_slots();
    int order_q[$];
    foreach (placed[i]) if (placed[i].trusted) order_q.push_back(i);
    order_q.shuffle();
    foreach (order_q[n]) begin
      slot_t s;
      s = placed[order_q[n]];
      while (chance(30)) @(negedge clk);
      slot_valid = 1'b1;
      slot_ppa   = ppa_t'(s.ppa);
      slot_tag   = s.tag;
      slot_order = s.order;
      do @(posedge clk); while (!slot_ready);
      @(negedge clk);
      slot_valid = 1'b0;
    end
  endtask

  task automatic offer_pairs();
    foreach (pairs_q[n]) begin
      while (chance(30)) @(negedge clk);
      pair_valid = 1'b1;
      pair = '{
          segment: 16'(pairs_q[n].segment),
          start_page: 32'(n),
          ppa: ppa_t'(pairs_q[n].location),
          page: 32'(100 + n),
          record: 9'(n % 500)
      };
      do @(posedge clk); while (!pair_ready);
      @(negedge clk);
      pair_valid = 1'b0;
    end
  endtask

  task automatic check(input string name);
    int checked;
    int filled;
    checked = 0;
    filled  = 0;

    // table area
    for (int s = 0; s < SEGMENTS; s++) begin
      for (int k = 0; k < copy_pages(s); k++) begin
        int w;
        int page;
        page = 64 * s + k;
        w = wanted(s, k);

        // a copy whose location slot did not read is not loaded, and ends the rebuild
        if (w == -3) begin
          lost_expected  = 1'b1;
          error_expected = 1'b1;
          continue;
        end
        if (w == -2) error_expected = 1'b1;
        if (w >= 0 && placed[w].unreadable) error_expected = 1'b1;
        if (w >= 0 && placed[w].unreadable) continue;
        for (int b = 0; b < 128; b++) begin
          logic [AXI_DATA_W-1:0] got;
          logic [AXI_DATA_W-1:0] exp;
          got = dram_read(page_addr(TABLE_PAGE + page) + 32 * b);
          exp = w >= 0 ? content(placed[w].uid, b) : '1;
          if (got !== exp) begin
            fail($sformatf(
                 "%s: table page %0d beat %0d is %h, expected %s",
                 name,
                 page,
                 b,
                 got[63:0],
                 w >= 0 ? "the copy's page" : "UNMAPPED"
                 ));
            break;
          end
        end
        if (w >= 0) checked++;
        else filled++;
      end
    end

    // remap area
    for (int k = 0; k < REMAP_PAGES; k++) begin
      int w;
      w = wanted(SEGMENT_RMP, k);
      if (w == -3) begin
        lost_expected  = 1'b1;
        error_expected = 1'b1;
        continue;
      end
      if (w == -2 || (w >= 0 && placed[w].unreadable)) begin
        error_expected = 1'b1;
        continue;
      end
      for (int b = 0; b < 128; b++) begin
        logic [AXI_DATA_W-1:0] got;
        logic [AXI_DATA_W-1:0] exp;
        got = dram_read(page_addr(REMAP_PAGE + k) + 32 * b);
        exp = w >= 0 ? content(placed[w].uid, b) : remap_before[128*k+b];
        if (got !== exp) begin
          fail($sformatf(
               "%s: remap page %0d beat %0d %s",
               name,
               k,
               b,
               w >= 0 ? "is not the snapshot's" : "changed without a snapshot"
               ));
          break;
        end
      end
    end

    // snapshot entries
    begin
      int w0;
      w0 = wanted(SEGMENT_SBT, 0);
      for (int n = 0; n < SUPERBLOCKS; n++) begin
        int w;
        int count;
        w = wanted(SEGMENT_SBT, n / 256);
        if (w == -2 || (w >= 0 && placed[w].unreadable)) error_expected = 1'b1;
        if (w == -3) begin
          lost_expected  = 1'b1;
          error_expected = 1'b1;
        end
        count = snap_seen.exists(n) ? snap_seen[n] : 0;
        if (w0 == -1) begin
          if (count != 0) fail($sformatf("%s: snapshot entry %0d without a snapshot", name, n));
        end else if (count != 1) begin
          fail($sformatf("%s: snapshot entry %0d handed %0d times", name, n, count));
        end else if (w >= 0 && !placed[w].unreadable) begin
          logic [AXI_DATA_W-1:0] beat;
          beat = content(placed[w].uid, (n % 256) / 2);
          if (snap_value[n] !== beat[128*(n%2)+:128]) begin
            fail($sformatf("%s: snapshot entry %0d is %h", name, n, snap_value[n]));
          end
        end
      end
      foreach (snap_seen[n]) begin
        if (n >= SUPERBLOCKS) fail($sformatf("%s: snapshot entry %0d beyond the last", name, n));
      end
    end

    if (error !== error_expected) begin
      fail($sformatf("%s: error flag %0d, expected %0d", name, error, error_expected));
    end
    if (lost !== lost_expected) begin
      fail($sformatf("%s: lost flag %0d, expected %0d", name, lost, lost_expected));
    end
    $display("%s: %0d slots placed, %0d pairs, %0d table pages loaded, %0d filled, error %0d",
             name, placed.size(), pairs_q.size(), checked, filled, error);
  endtask

  task automatic run(input string name, input int cut_at);
    longint t0;
    jobs_read.delete();
    snap_seen.delete();
    snap_value.delete();
    for (int k = 0; k < REMAP_PAGES; k++) begin
      for (int b = 0; b < 128; b++)
      remap_before[128*k+b] = dram_read(page_addr(REMAP_PAGE + k) + 32 * b);
    end
    t0 = cycle;
    fork
      begin
        @(negedge clk);
        clear = 1'b1;
        @(negedge clk);
        clear = 1'b0;
        offer_slots();
        start = 1'b1;
        @(negedge clk);
        start = 1'b0;
        offer_pairs();
        pairs_done = 1'b1;
        @(negedge clk);
        pairs_done = 1'b0;
      end
    join_none
    if (cut_at > 0) begin
      while (cycle < t0 + cut_at) @(negedge clk);
      rst_n = 1'b0;
      disable fork;
      slot_valid = 1'b0;
      pair_valid = 1'b0;
      clear = 1'b0;
      start = 1'b0;
      pairs_done = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      repeat (3) @(negedge clk);
      $display("%s: reset at cycle %0d of the load", name, cut_at);
      return;
    end
    while (!done && cycle < t0 + 5000000) @(negedge clk);
    disable fork;
    if (!done) begin
      fail($sformatf("%s: load did not end", name));
      return;
    end
    repeat (2) @(negedge clk);
    if (rd_q.size() != 0 || wr_q.size() != 0 || job_q.size() != 0) begin
      fail($sformatf("%s: requests outstanding after done", name));
    end
    // after a DRAM error only the flag is defined
    if (slverr_case) begin
      if (error !== 1'b1) fail($sformatf("%s: no error flag after a read answered SLVERR", name));
      $display("%s: error flag %0d", name, error);
    end else begin
      check(name);
    end
    $display("%s: %0d cycles", name, cycle - t0);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (mix(1, 2) == mix(2, 1)) $fatal(1, "content function does not tell pages apart");
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    clear = 1'b0;
    start = 1'b0;
    pairs_done = 1'b0;
    slot_valid = 1'b0;
    pair_valid = 1'b0;
    slot_ppa = '0;
    slot_tag = '0;
    slot_order = '0;
    pair = '0;
    ready_pct = 80;
    slverr_after = 0;
    slverr_case = 1'b0;
    cfg = '0;
    cfg.superblocks = 11'(SUPERBLOCKS);
    cfg.max_lba = lba_t'(MAX_LBA);
    cfg.region_base = REGION_BASE;
    cfg.region_handle_base = HANDLE_BASE;
    cfg.table_page = TABLE_PAGE;
    cfg.journal_page = JOURNAL_PAGE;
    cfg.rebuild_page = REBUILD_PAGE;
    cfg.remap_page = REMAP_PAGE;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // two whole rounds and part of a third, durable up to the second segment of the third round
    build(2, 3, 2, 2 * (SEGMENTS + 2) + 1, 8, 6);
    run("rounds", 0);

    // six copies of the first segments, so that older slots must give way to newer ones
    build(5, 2, 3 * (SEGMENTS + 2), 5 * (SEGMENTS + 2), 4, 0);
    run("many rounds", 0);

    // only the first round durable, so every page has five newer copies than the one to load
    build(6, 0, 0, SEGMENTS + 1, 4, 0);
    run("newer copies", 0);

    // a reset in the middle, then the same load from the start
    build(1, 4, 0, SEGMENTS + 4, 5, 0);
    run("reset", 1000 + $urandom % 4000);
    run("after reset", 0);

    // nothing durable: the whole table unmapped, no snapshot entry, the remap untouched
    build(1, 0, 100, 100, 5, 2);
    run("no pairs", 0);

    // only part of a round durable, with slow answers
    ready_pct = 30;
    build(2, 0, SEGMENTS + 3, SEGMENTS + 5, 10, 0);
    run("partial round", 0);
    ready_pct = 80;

    // a location slot that no longer reads and a page that fails its READ
    build(2, 0, 0, 2 * (SEGMENTS + 2) - 1, 0, 0);
    begin
      int i;
      i = slot_by_ppa(pairs_q[SEGMENTS+2+1].location);
      placed[i].trusted = 1'b0;
      i = wanted(3, 5);
      placed[i].unreadable = 1'b1;
    end
    run("errors", 0);

    // one read answered SLVERR, in the collection or in the walk
    for (int c = 0; c < 2; c++) begin
      int trusted;
      build(1, 2, 0, SEGMENTS + 3, 0, 0);
      trusted = 0;
      foreach (placed[i]) trusted += placed[i].trusted;
      // every trusted slot costs exactly one read while slots are collected
      slverr_after = c == 0 ? 1 + $urandom % 200 : trusted + 20 + $urandom % 200;
      slverr_case  = 1'b1;
      run(c == 0 ? "slot read error" : "walk read error", 0);
      if (slverr_after != 0) fail("no read was answered SLVERR");
      slverr_after = 0;
      slverr_case  = 1'b0;
    end

    if (errors == 0) $display("rebuild_load_tb: PASS");
    else $fatal(1, "rebuild_load_tb: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
