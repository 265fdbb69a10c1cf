// The NAND image, the journal pages, the checkpoint table and the page index come from the
// model below. The expected table is computed from them alone: the journal records applied in
// page order over the checkpoint, then for each LBA the write or deallocate with the highest
// sequence number at or above the last page's S_low.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
// The model arithmetic mixes int and longint, so width warnings are off.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module rebuild_power_tb;
  import mft_pkg::*;

  localparam int SCAN_ENTRIES = 16384;
  localparam int SCAN_DEPTH = 64;
  localparam int ORDER_DEPTH = 16;
  localparam longint CYCLE_LIMIT = 3000000;
  localparam logic [AXI_ADDR_W-1:0] REGION_BASE = 40'h01_2340_0000;
  localparam int TABLE_PAGE = 0;
  localparam int REMAP_PAGE = 16;
  localparam int REBUILD_PAGE = 32;
  localparam int ARRAY_PAGE = REBUILD_PAGE + 72;
  localparam int CHANNELS = 3;
  localparam int DIES = 6;
  localparam int PAGES = 12;
  localparam int SUPERBLOCKS = 32;
  localparam int MAX_LBA = 4000;
  localparam int FIRST_SPARE = BLOCKS_PER_PLANE - 24;
  localparam longint S_LOW = 48'h0000_0100_0000;

  logic clk;
  logic rst_n;
  mft_cfg_t cfg;

  // dut control
  logic start;
  jpage_t first_page;
  jpage_t end_page;
  logic recovered;
  logic replay_ended;
  logic replay_ended_seen;
  seq_t recovered_slow;
  logic [SCAN_SET_SIZE-1:0][15:0] recovered_scan_set;
  logic records_open;
  int open_delay;
  logic event_valid;
  logic event_ready;
  logic [63:0] event_rec;
  seq_t event_base;
  int events_seen;
  logic [SCAN_SET_SIZE-1:0][15:0] scan_set;
  logic done_pulse;
  logic dut_error;
  logic dut_lost;
  seq_t seq_restart;

  // memory clients, 0 the rebuild and 1 the translation engine
  logic [1:0] rd_valid;
  logic [1:0] rd_ready;
  mem_rd_req_t [1:0] rd_req;
  logic [1:0] rd_rsp_valid;
  mem_rd_rsp_t [1:0] rd_rsp;
  logic [1:0] wr_valid;
  logic [1:0] wr_ready;
  mem_wr_req_t [1:0] wr_req;
  logic [1:0] wr_rsp_valid;
  mem_wr_rsp_t [1:0] wr_rsp;

  // scheduler port
  logic job_valid;
  logic job_ready;
  sched_job_t job;
  logic sdone_valid;
  logic sdone_ready;
  sched_done_t sdone;

  // translation engine
  logic [NUM_XC-1:0] xreq_valid;
  logic [NUM_XC-1:0] xreq_ready;
  xlate_req_t [NUM_XC-1:0] xreq;
  logic [NUM_XC-1:0] xrsp_valid;
  xlate_rsp_t [NUM_XC-1:0] xrsp;
  logic result_valid;
  logic result_ready;
  xlate_result_t result;
  logic xlog_valid;
  log_entry_t xlog;
  logic xlate_idle;

  // log
  logic log_valid;
  logic log_ready;
  log_entry_t log_entry;

  mft_rebuild_power #(
      .SCAN_ENTRIES(SCAN_ENTRIES),
      .SCAN_DEPTH  (SCAN_DEPTH),
      .ORDER_DEPTH (ORDER_DEPTH)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_start           (start),
      .i_first_page      (first_page),
      .i_end_page        (end_page),
      .o_recovered       (recovered),
      .o_replayed        (replay_ended),
      .o_slow            (recovered_slow),
      .o_scan_set        (recovered_scan_set),
      .i_records_open    (records_open),
      .o_scanned         (),
      .i_order_go        (1'b1),
      .o_done            (done_pulse),
      .o_error           (dut_error),
      .o_lost            (dut_lost),
      .o_seq_restart     (seq_restart),
      .o_mem_rd_req_valid(rd_valid[0]),
      .i_mem_rd_req_ready(rd_ready[0]),
      .o_mem_rd_req      (rd_req[0]),
      .i_mem_rd_rsp_valid(rd_rsp_valid[0]),
      .i_mem_rd_rsp      (rd_rsp[0]),
      .o_mem_wr_req_valid(wr_valid[0]),
      .i_mem_wr_req_ready(wr_ready[0]),
      .o_mem_wr_req      (wr_req[0]),
      .i_mem_wr_rsp_valid(wr_rsp_valid[0]),
      .i_mem_wr_rsp      (wr_rsp[0]),
      .o_job_valid       (job_valid),
      .i_job_ready       (job_ready),
      .o_job             (job),
      .i_done_valid      (sdone_valid),
      .o_done_ready      (sdone_ready),
      .i_done            (sdone),
      .o_xreq_valid      (xreq_valid[XC_REBUILD]),
      .i_xreq_ready      (xreq_ready[XC_REBUILD]),
      .o_xreq            (xreq[XC_REBUILD]),
      .i_xrsp_valid      (xrsp_valid[XC_REBUILD]),
      .o_event_valid     (event_valid),
      .i_event_ready     (event_ready),
      .o_event           (event_rec),
      .o_event_base      (event_base),
      .o_log_valid       (log_valid),
      .i_log_ready       (log_ready),
      .o_log             (log_entry)
  );

  for (genvar c = 0; c < NUM_XC; c++) begin : g_idle_clients
    if (c != XC_REBUILD) begin : g_idle
      assign xreq_valid[c] = 1'b0;
      assign xreq[c] = '0;
    end
  end

  mft_xlate #(
      .MAP_CACHE(1'b0)
  ) u_xlate (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_xreq_valid      (xreq_valid),
      .o_xreq_ready      (xreq_ready),
      .i_xreq            (xreq),
      .o_xrsp_valid      (xrsp_valid),
      .o_xrsp            (xrsp),
      .o_result_valid    (result_valid),
      .i_result_ready    (result_ready),
      .o_result          (result),
      .o_mem_rd_req_valid(rd_valid[1]),
      .i_mem_rd_req_ready(rd_ready[1]),
      .o_mem_rd_req      (rd_req[1]),
      .i_mem_rd_rsp_valid(rd_rsp_valid[1]),
      .i_mem_rd_rsp      (rd_rsp[1]),
      .o_mem_wr_req_valid(wr_valid[1]),
      .i_mem_wr_req_ready(wr_ready[1]),
      .o_mem_wr_req      (wr_req[1]),
      .i_mem_wr_rsp_valid(wr_rsp_valid[1]),
      .i_mem_wr_rsp      (wr_rsp[1]),
      .o_log_valid       (xlog_valid),
      .i_log_ready       (1'b1),
      .o_log             (xlog),
      .o_idle            (xlate_idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors;
  longint cycle;
  int channels_n;
  int dies_n;
  int pages_n;
  int planes_n;
  int slots_n;

  // image
  logic [15:0] remap[int];
  bit spare_used[int];
  oob_t nand_oob[int unsigned];
  logic [2:0] nand_status[int unsigned];
  entry_t pre_table[int];
  int set_sb[SCAN_SET_SIZE];
  bit set_valid[SCAN_SET_SIZE];
  lba_t dealloc_lba_q[$];
  seq_t dealloc_seq_q[$];
  longint head_value;
  longint far_seq;

  // expected results
  longint best_seq[int];
  entry_t best_entry[int];
  entry_t expected_table[int];
  longint expected_max;
  bit expected_found;
  int expected_jobs;
  bit expected_log[int unsigned];

  // run books
  logic [AXI_DATA_W-1:0] dram[longint];
  bit job_seen[int unsigned];
  int jobs_taken;
  int jobs_done;
  int logs_seen;
  bit log_seen[int unsigned];
  int xreqs_taken;
  int outstanding;
  int max_outstanding;
  int done_count;
  int ready_pct;
  int page_jobs;
  bit slverr_pending;
  bit page_fail_pending;
  bit skip_table;
  bit outside_records;

  // journal
  logic [AXI_DATA_W-1:0] nand_beat[longint];
  bit nand_page[int unsigned];
  int unsigned page_ppa[int];
  logic [63:0] journal[$];
  int page_records[$];
  bit delta_seen[longint];
  longint first_number;
  longint end_number;

  typedef struct {
    longint due;
    mem_rd_rsp_t rsp;
  } rd_pending_t;
  typedef struct {
    longint due;
    mem_wr_rsp_t rsp;
  } wr_pending_t;
  typedef struct {
    longint due;
    sched_done_t done;
  } job_pending_t;

  rd_pending_t rd_q[2][$];
  wr_pending_t wr_q[2][$];
  job_pending_t job_q[$];
  sched_done_t done_hold;
  bit done_busy;

  task automatic fail(input string msg);
    errors++;
    if (errors < 30) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // CRC-32C written bit by bit, apart from the design's XOR network
  function automatic logic [31:0] crc32c(input logic [95:0] data);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int b = 0; b < 12; b++) begin
      crc = crc ^ 32'(data[8*b+:8]);
      for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
    end
    return ~crc;
  endfunction

  function automatic int plane_index(input int channel, input int die, input int plane);
    return (channel * DIES_PER_CHANNEL + die) * PLANES_PER_DIE + plane;
  endfunction

  function automatic logic [15:0] remap_entry(input int sb, input int p);
    return remap.exists(sb * NUM_PLANES + p) ? remap[sb*NUM_PLANES+p] : 16'(sb);
  endfunction

  // a grown bad block (0x8000 plus the block) is still read
  function automatic bit present(input logic [15:0] e);
    return e[14:10] == 0;
  endfunction

  // a record whose LBA or remap row lies outside the table or the remap is not applied
  function automatic bit outside(input logic [63:0] r);
    if (r[63:60] != 4'hF) return longint'(r[63:32]) >= MAX_LBA;
    if (r[59:56] == 4'(JREC_DEALLOC)) return longint'(r[31:0]) >= MAX_LBA;
    if (r[59:56] == 4'(JREC_GROWN_BAD) || r[59:56] == 4'(JREC_RETIRED))
      return int'(r[29:20]) >= SUPERBLOCKS;
    return 0;
  endfunction

  // superblock and block records, which leave on the event port
  function automatic bit is_event(input logic [63:0] r);
    return r[63:60] == 4'hF && !outside(r) && (r[59:56] == 4'(JREC_OPEN)
        || r[59:56] == 4'(JREC_CLOSE) || r[59:56] == 4'(JREC_ERASE)
        || r[59:56] == 4'(JREC_GROWN_BAD) || r[59:56] == 4'(JREC_RETIRED)
        || r[59:56] == 4'(JREC_PARKED));
  endfunction

  function automatic int unsigned ppa_of(input int channel, input int die, input int plane,
                                         input int block, input int page, input int slot);
    ppa_t p;
    p = '{channel: channel, die: die, plane: plane, block: block, page: page, slot: slot};
    return p;
  endfunction

  function automatic longint array_base();
    return longint'(REGION_BASE) + 4096 * ARRAY_PAGE;
  endfunction

  function automatic bit in_table(input longint a);
    longint base;
    base = longint'(REGION_BASE) + 4096 * TABLE_PAGE;
    return a >= base && a < base + 4096 * ((MAX_LBA + 1023) / 1024);
  endfunction

  function automatic longint remap_base();
    return longint'(REGION_BASE) + 4096 * REMAP_PAGE;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] garbage();
    logic [AXI_DATA_W-1:0] d;
    for (int i = 0; i < AXI_DATA_W / 32; i++) d[32*i+:32] = $urandom;
    return d;
  endfunction

  // image of a host history around S_low
  task automatic build_image(input bit with_far, input int places);
    longint seq;
    int order[$];
    int lba_span;
    longint top_counted;
    seq = S_LOW - 900;
    lba_span = 700;
    remap.delete();
    nand_oob.delete();
    nand_status.delete();
    dealloc_lba_q.delete();
    dealloc_seq_q.delete();
    expected_log.delete();
    best_seq.delete();
    best_entry.delete();
    expected_found = 0;
    expected_max = 0;
    expected_jobs = 0;

    // scan set: five superblocks at random places, one of them a relocation superblock
    for (int i = 0; i < SCAN_SET_SIZE; i++) begin
      set_valid[i] = 0;
      set_sb[i] = $urandom_range(1, SUPERBLOCKS - 1);
    end
    for (int n = 0; n < places; n++) begin
      int place;
      int sb;
      bit used;
      do place = $urandom_range(0, SCAN_SET_SIZE - 1); while (set_valid[place]);
      do begin
        sb = $urandom_range(2, SUPERBLOCKS - 1);
        used = 0;
        foreach (set_valid[k]) if (set_valid[k] && set_sb[k] == sb) used = 1;
      end while (used);
      set_valid[place] = 1;
      set_sb[place] = sb;
    end
    for (int i = 0; i < SCAN_SET_SIZE; i++) scan_set[i] = {set_valid[i], 5'($urandom), 10'(set_sb[i])};

    // remap with spares, each used once on its plane, absent planes and out-of-range entries
    spare_used.delete();
    for (int sb = 1; sb < SUPERBLOCKS; sb++) begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        int r;
        int spare;
        r = $urandom_range(0, 99);
        spare = FIRST_SPARE + $urandom_range(0, 23);
        if (r < 6 && !spare_used.exists(p * BLOCKS_PER_PLANE + spare)) begin
          spare_used[p*BLOCKS_PER_PLANE+spare] = 1;
          remap[sb*NUM_PLANES+p] = 16'(spare);
        end else if (r < 6) remap[sb*NUM_PLANES+p] = 16'hFFFF;
        else if (r < 9) remap[sb*NUM_PLANES+p] = 16'hFFFF;
        else if (r < 10) remap[sb*NUM_PLANES+p] = 16'h0400 | 16'(sb);
        else if (r < 13) remap[sb*NUM_PLANES+p] = 16'h8000 | 16'(sb);
      end
    end

    // slots in program order: superblocks of the set, wordline, die, page, plane, slot
    foreach (set_valid[i]) if (set_valid[i]) order.push_back(i);
    for (int n = 0; n < order.size(); n++) begin
      int sb;
      int stream;
      int fill;
      sb = set_sb[order[n]];
      stream = (n == 1) ? STREAM_RELOC : $urandom_range(0, 1);
      fill = (n == order.size() - 1) ? 60 : 100;
      for (int w = 0; w < pages_n / 3; w++)
      for (int d = 0; d < dies_n; d++)
      for (int c = 0; c < channels_n; c++) begin
        if ($urandom_range(0, 99) >= fill && w > 0) continue;
        for (int pg = 3 * w; pg < 3 * w + 3; pg++)
        for (int pl = 0; pl < planes_n; pl++) begin
          logic [15:0] e;
          e = remap_entry(sb, plane_index(c, d, pl));
          if (!present(e)) continue;
          for (int s = 0; s < slots_n; s++) begin
            oob_t oob;
            int unsigned key;
            int r;
            logic [2:0] status;
            if ($urandom_range(0, 99) < 3) begin
              dealloc_lba_q.push_back($urandom_range(0, lba_span - 1));
              dealloc_seq_q.push_back(seq);
              seq++;
            end
            key = ppa_of(c, d, pl, int'(e[9:0]), pg, s);
            oob = '0;
            oob.seq = seq;
            oob.stream = stream;
            r = $urandom_range(0, 99);
            if (w == pages_n / 3 - 1) begin
              oob.kind = KIND_SUMMARY;
              oob.lba = '1;
            end else if (r < 4) begin
              oob.kind = KIND_PAD;
              oob.lba = '1;
            end else if (r < 6) begin
              oob.kind = KIND_DATA;
              oob.lba = MAX_LBA + $urandom_range(0, 100);
            end else begin
              oob.kind = KIND_DATA;
              oob.lba = (r < 70) ? $urandom_range(0, lba_span - 1) : $urandom_range(0, MAX_LBA - 1);
            end
            oob.crc = crc32c(oob[95:0]);
            r = $urandom_range(0, 99);
            status = (r < 6) ? CST_CORRECTED : CST_CLEAN;
            if (r >= 6 && r < 8) oob.crc = oob.crc ^ (32'd1 << $urandom_range(0, 31));
            if (r >= 8 && r < 10) status = CST_UNCORRECTABLE;
            nand_oob[key] = oob;
            nand_status[key] = status;
            seq++;
          end
        end
      end
    end

    // one slot beyond the array, which must end the rebuild with an error
    if (with_far) begin
      oob_t oob;
      int unsigned key;
      int sb;
      int p;
      sb = set_sb[order[0]];
      for (p = 0; !present(remap_entry(sb, p)); p++);
      key = ppa_of(p / 4 / DIES_PER_CHANNEL, (p / 4) % DIES_PER_CHANNEL, p % 4,
                   int'(remap_entry(sb, p)), PAGES - 4, 3);
      oob = '0;
      oob.seq = S_LOW + SCAN_ENTRIES + 7;
      oob.stream = STREAM_HOT;
      oob.kind = KIND_DATA;
      oob.lba = 5;
      oob.crc = crc32c(oob[95:0]);
      nand_oob[key] = oob;
      nand_status[key] = CST_CLEAN;
      far_seq = oob.seq;
    end
    head_value = ($urandom_range(0, 1) == 1) ? seq + 500 : S_LOW + 10;

    // expected jobs and logs, the highest readable number and the newest event per lba
    foreach (set_valid[i]) begin
      if (!set_valid[i]) continue;
      for (int c = 0; c < channels_n; c++)
      for (int d = 0; d < dies_n; d++)
      for (int pl = 0; pl < planes_n; pl++) begin
        logic [15:0] e;
        e = remap_entry(set_sb[i], plane_index(c, d, pl));
        if (!present(e)) continue;
        expected_jobs += pages_n * slots_n;
        for (int pg = 0; pg < pages_n; pg++)
        for (int s = 0; s < slots_n; s++) begin
          int unsigned key;
          oob_t oob;
          key = ppa_of(c, d, pl, int'(e[9:0]), pg, s);
          if (!nand_oob.exists(key)) continue;
          oob = nand_oob[key];
          if (nand_status[key] == CST_UNCORRECTABLE) begin
            expected_log[key] = 1;
            continue;
          end
          if (crc32c(oob[95:0]) != oob.crc) continue;
          if (!expected_found || longint'(oob.seq) > expected_max) expected_max = oob.seq;
          expected_found = 1;
          if (oob.kind == KIND_DATA && (oob.stream == STREAM_HOT || oob.stream == STREAM_COLD)
              && longint'(oob.lba) < MAX_LBA && longint'(oob.seq) >= S_LOW
              && longint'(oob.seq) < S_LOW + SCAN_ENTRIES) begin
            if (!best_seq.exists(oob.lba) || best_seq[oob.lba] < longint'(oob.seq)) begin
              best_seq[oob.lba] = oob.seq;
              best_entry[oob.lba] = key;
            end
          end
        end
      end
    end
    foreach (dealloc_seq_q[i]) begin
      if (longint'(dealloc_seq_q[i]) < S_LOW) continue;
      if (!best_seq.exists(dealloc_lba_q[i]) || best_seq[dealloc_lba_q[i]] < longint'(dealloc_seq_q[i])) begin
        best_seq[dealloc_lba_q[i]] = dealloc_seq_q[i];
        best_entry[dealloc_lba_q[i]] = ENTRY_UNMAPPED;
      end
    end
  endtask

  // journal pages from J on, holding every deallocate of the history among mapping deltas and
  // other records, with the last page's header naming S_low, the head and the scan set
  task automatic build_journal(input int limit);
    logic [63:0] extra[$];
    int d;
    int total;
    int k;
    longint base;
    longint index_base;
    base = S_LOW - 1000;
    journal.delete();
    page_records.delete();
    delta_seen.delete();
    nand_page.delete();
    nand_beat.delete();
    first_number = 65536 - $urandom_range(1, 8);
    d = 0;
    total = (dealloc_seq_q.size() != 0 && dealloc_seq_q.size() * 6 < limit) ? dealloc_seq_q.size() * 6 : limit;
    for (int i = 0; i < total; i++) begin
      int r;
      r = $urandom_range(0, 99);
      if (d < dealloc_seq_q.size() && (r < 18 || total - i <= dealloc_seq_q.size() - d)) begin
        journal.push_back({4'hF, 4'(JREC_DEALLOC), 24'(longint'(dealloc_seq_q[d]) - base), 32'(dealloc_lba_q[d])});
        d++;
      end else if (r < 90) begin
        logic [31:0] lba;
        logic [31:0] entry;
        lba = (r < 60) ? $urandom_range(0, 699) : $urandom_range(0, MAX_LBA - 1);
        entry = $urandom & 32'hFFFF_E7FF;
        delta_seen[{lba, entry}] = 1;
        journal.push_back({lba, entry});
      end else begin
        logic [63:0] escape;
        escape = {4'hF, 4'($urandom_range(1, 9)), 56'({$urandom, $urandom})};
        if (escape[59:56] == 4'(JREC_GROWN_BAD) || escape[59:56] == 4'(JREC_RETIRED))
          escape[29:20] = 10'($urandom_range(0, SUPERBLOCKS - 1));
        journal.push_back(escape);
      end

      // records that a page never written can hold, past the table or the remap rows
      if (outside_records && $urandom_range(0, 99) < 2) begin
        case ($urandom_range(0, 2))
          0: journal.push_back({32'(MAX_LBA + $urandom_range(0, 100000)), $urandom & 32'hFFFF_E7FF});
          1: journal.push_back({4'hF, 4'(JREC_DEALLOC), 24'($urandom_range(0, 999)),
                                32'(MAX_LBA + $urandom_range(0, 100))});
          default: journal.push_back({4'hF, 4'($urandom_range(4, 5)),
                                      26'($urandom), 10'($urandom_range(SUPERBLOCKS, 1023)),
                                      20'($urandom)});
        endcase
      end
    end
    for (int n = journal.size(); n > 0;) begin
      int c;
      c = (n > JOURNAL_RECORDS) ? $urandom_range(350, JOURNAL_RECORDS) : n;
      page_records.push_back(c);
      n -= c;
    end
    end_number = first_number + page_records.size();

    index_base = longint'(REGION_BASE) + 4096 * REBUILD_PAGE;
    k = 0;
    for (int pg = 0; pg < page_records.size(); pg++) begin
      logic [AXI_DATA_W-1:0] img[128];
      longint number;
      int unsigned ppa;
      number = first_number + pg;
      for (int b = 0; b < 128; b++) img[b] = garbage();
      img[0][63:0] = JOURNAL_MAGIC;
      img[0][127:64] = {32'($urandom_range(1, 5)), 32'(number)};
      img[0][191:128] = base;
      img[0][255:192] = (pg == page_records.size() - 1) ? S_LOW : S_LOW - 500 + pg;
      img[1][63:0] = (pg == page_records.size() - 1) ? head_value : {$urandom, $urandom};
      img[1][127:64] = page_records[pg];
      img[1][255:128] = (pg == page_records.size() - 1) ? scan_set : {4{$urandom}};
      for (int j = 0; j < page_records[pg]; j++) img[2+j/4][64*(j%4)+:64] = journal[k+j];
      k += page_records[pg];
      ppa = ppa_of(pg % CHANNELS, (pg / CHANNELS) % DIES, 1, 1, pg / (CHANNELS * DIES), 0);
      page_ppa[pg] = ppa;
      nand_page[ppa] = 1;
      for (int b = 0; b < 128; b++) nand_beat[128*longint'(ppa)+b] = img[b];
      begin
        longint beat;
        beat = (index_base + 4 * (number % 65536)) / 32;
        if (!dram.exists(beat)) dram[beat] = garbage();
        dram[beat][32*((number%65536)%8)+:32] = ppa;
      end
    end
  endtask

  function automatic void replay_journal(ref entry_t t[int]);
    foreach (journal[i]) begin
      logic [63:0] r;
      r = journal[i];
      if (outside(r)) continue;
      if (r[63:60] != 4'hF) t[int'(r[63:32])] = r[31:0];
      else if (r[59:56] == 4'(JREC_DEALLOC)) t[int'(r[31:0])] = ENTRY_UNMAPPED;
    end
  endfunction

  task automatic load_table(input bit fresh);
    entry_t replayed[int];
    for (int l = 0; l < MAX_LBA; l++) begin
      if (fresh) pre_table[l] = ($urandom_range(0, 99) < 30) ? ENTRY_UNMAPPED : ($urandom & 32'hFFFF_E7FF);
      replayed[l] = pre_table[l];
    end
    replay_journal(replayed);
    for (int l = 0; l < MAX_LBA; l++) begin
      expected_table[l] = best_seq.exists(l) ? best_entry[l] : replayed[l];
    end
    for (int b = 0; b < (MAX_LBA + 7) / 8; b++) begin
      logic [AXI_DATA_W-1:0] d;
      for (int i = 0; i < slots_n * 2; i++) d[32*i+:32] = (8 * b + i < MAX_LBA) ? pre_table[8*b+i] : '1;
      dram[(longint'(REGION_BASE) + 4096 * TABLE_PAGE) / 32 + b] = d;
    end
  endtask

  task automatic load_remap();
    for (int sb = 0; sb < SUPERBLOCKS; sb++) begin
      for (int b = 0; b < 32; b++) begin
        logic [AXI_DATA_W-1:0] d;
        for (int i = 0; i < slots_n * 4; i++) d[16*i+:16] = remap_entry(sb, 16 * b + i);
        dram[(remap_base() + 1024 * sb) / 32 + b] = d;
      end
    end
  endtask

  // random contents where the scan array lies, as DRAM holds after a power cut
  task automatic spoil_array();
    for (int b = 0; b < SCAN_ENTRIES / 4; b++) dram[array_base() / 32 + b] = garbage();
  endtask

  function automatic entry_t table_entry(input int l);
    longint beat;
    beat = (longint'(REGION_BASE) + 4096 * TABLE_PAGE + 4 * l) / 32;
    return dram[beat][32*(l%8)+:32];
  endfunction

  // an update names a trusted slot or a deallocate, with the low 24 bits of its number
  task automatic check_update(input xlate_req_t r);
    bit ok;
    ok = 0;
    if (r.new_entry == ENTRY_UNMAPPED) begin
      foreach (dealloc_seq_q[i])
        if (dealloc_lba_q[i] == r.lba && dealloc_seq_q[i][23:0] == r.expected[23:0]) ok = 1;
    end else begin
      if (nand_oob.exists(r.new_entry))
        ok = nand_oob[r.new_entry].lba == r.lba && nand_oob[r.new_entry].seq[23:0] == r.expected[23:0];
      if (r.expected == 0 && delta_seen.exists({r.lba, r.new_entry})) ok = 1;
    end
    if (!ok || r.expected[31:24] != 0)
      fail($sformatf("update of lba %h to %h (expected %h) names no record or slot", r.lba, r.new_entry, r.expected));
  endtask

  // memory, scheduler and log models
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "cycle limit reached");
    if (!rst_n) begin
      rd_rsp_valid <= '0;
      wr_rsp_valid <= '0;
      sdone_valid <= 1'b0;
      done_busy = 0;
      for (int k = 0; k < 2; k++) begin
        rd_q[k].delete();
        wr_q[k].delete();
      end
      job_q.delete();
      outstanding = 0;
      records_open <= 1'b0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (rd_valid[k] && rd_ready[k]) begin
          rd_pending_t p;
          longint beat;
          longint a;
          a = longint'(rd_req[k].addr);
          beat = a / 32;
          if (a % 32 != 0) fail($sformatf("read address %h not beat aligned", a));
          if (k == 0) begin
            if (!(a >= remap_base() && a < remap_base() + 1024 * SUPERBLOCKS)
                && !(a >= array_base() && a < array_base() + 8 * SCAN_ENTRIES)
                && !(a >= longint'(REGION_BASE) + 4096 * REBUILD_PAGE && a < array_base()))
              fail($sformatf("rebuild read outside the rebuild area and remap: %h", a));
          end
          if (k == 1 && !in_table(a)) fail($sformatf("table read outside the table: %h", a));
          p.due = cycle + 2 + $urandom_range(0, 150);
          p.rsp.tag = rd_req[k].tag;
          p.rsp.resp = AXI_RESP_OKAY;
          p.rsp.data = dram.exists(beat) ? dram[beat] : garbage();
          if (k == 0 && slverr_pending && a >= array_base()) begin
            p.rsp.resp = AXI_RESP_SLVERR;
            slverr_pending = 0;
          end
          rd_q[k].push_back(p);
        end
        if (wr_valid[k] && wr_ready[k]) begin
          wr_pending_t p;
          longint beat;
          longint a;
          logic [AXI_DATA_W-1:0] d;
          a = longint'(wr_req[k].addr);
          beat = a / 32;
          if (k == 0 && !(a >= array_base() && a < array_base() + 8 * SCAN_ENTRIES))
            fail($sformatf("rebuild write outside the scan array: %h", a));
          if (k == 1 && !in_table(a)) fail($sformatf("table write outside the table: %h", a));
          d = dram.exists(beat) ? dram[beat] : garbage();
          for (int i = 0; i < AXI_STRB_W; i++) if (wr_req[k].strb[i]) d[8*i+:8] = wr_req[k].data[8*i+:8];
          dram[beat] = d;
          p.due = cycle + 2 + $urandom_range(0, 100);
          p.rsp.tag = wr_req[k].tag;
          p.rsp.resp = AXI_RESP_OKAY;
          wr_q[k].push_back(p);
        end

        // one due response a cycle per client, picked at random among the due ones
        rd_rsp_valid[k] <= 1'b0;
        if (rd_q[k].size() != 0) begin
          int pick;
          pick = $urandom_range(0, rd_q[k].size() - 1);
          if (rd_q[k][pick].due <= cycle) begin
            rd_rsp_valid[k] <= 1'b1;
            rd_rsp[k] <= rd_q[k][pick].rsp;
            rd_q[k].delete(pick);
          end
        end
        wr_rsp_valid[k] <= 1'b0;
        if (wr_q[k].size() != 0) begin
          int pick;
          pick = $urandom_range(0, wr_q[k].size() - 1);
          if (wr_q[k][pick].due <= cycle) begin
            wr_rsp_valid[k] <= 1'b1;
            wr_rsp[k] <= wr_q[k][pick].rsp;
            wr_q[k].delete(pick);
          end
        end
        rd_ready[k] <= $urandom_range(0, 99) < ready_pct;
        wr_ready[k] <= $urandom_range(0, 99) < ready_pct;
      end

      // read_oob jobs, completed out of order
      if (job_valid && job_ready) begin
        job_pending_t p;
        int unsigned key;
        key = job.ppa;
        jobs_taken++;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (job.op == NOP_READ) begin
          longint page;
          page = longint'(job.handle) - longint'(cfg.region_handle_base);
          page_jobs++;
          jobs_taken--;
          if (job.cls != CLS_META || page < REBUILD_PAGE + 64 || page >= REBUILD_PAGE + 72)
            fail($sformatf("page read malformed: %p", job));
          else if (!nand_page.exists(key)) fail($sformatf("page read of %h, which holds no journal page", key));
          else for (int b = 0; b < 128; b++) dram[(longint'(REGION_BASE) + 4096 * page) / 32 + b] = nand_beat[128*longint'(key)+b];
        end else begin
          if (job.op != NOP_READ_OOB || job.cls != CLS_META || job.handle != 0)
            fail($sformatf("scan job malformed: %p", job));
          if (job_seen.exists(key)) fail($sformatf("slot %h read twice", key));
          job_seen[key] = 1;
        end
        p.due = cycle + 3 + $urandom_range(0, 200);
        p.done = '0;
        p.done.ppa = job.ppa;
        p.done.ctx = job.ctx;
        p.done.status = nand_status.exists(key) ? nand_status[key] : CST_CLEAN;
        if (job.op == NOP_READ && page_fail_pending && key == page_ppa[2]) begin
          p.done.status = CST_UNCORRECTABLE;
          page_fail_pending = 0;
        end
        p.done.oob = nand_oob.exists(key) ? nand_oob[key] : '1;
        job_q.push_back(p);
      end
      if (sdone_valid && sdone_ready) begin
        done_busy = 0;
        jobs_done++;
        outstanding--;
      end
      if (!done_busy && job_q.size() != 0) begin
        int pick;
        pick = $urandom_range(0, job_q.size() - 1);
        if (job_q[pick].due <= cycle) begin
          done_busy = 1;
          sdone <= job_q[pick].done;
          job_q.delete(pick);
        end
      end
      sdone_valid <= done_busy;
      job_ready <= $urandom_range(0, 99) < ready_pct;

      // skipped slots
      if (log_valid && log_ready) begin
        int unsigned key;
        key = log_entry.ppa;
        logs_seen++;
        if (log_entry.code != LOG_SCAN_SKIP || log_entry.source != SRC_REBUILD)
          fail($sformatf("log entry malformed: %p", log_entry));
        if (!expected_log.exists(key)) fail($sformatf("slot %h logged but readable", key));
        if (log_seen.exists(key)) fail($sformatf("slot %h logged twice", key));
        log_seen[key] = 1;
      end
      log_ready <= $urandom_range(0, 99) < ready_pct;
      result_ready <= $urandom_range(0, 99) < 80;

      if (xreq_valid[XC_REBUILD] && xreq_ready[XC_REBUILD]) begin
        xreqs_taken++;
        if (xreq[XC_REBUILD].op != XOP_UPDATE) fail("step 6 request is not an UPDATE");
        check_update(xreq[XC_REBUILD]);
      end
      if (done_pulse) done_count++;

      // superblock records leave in journal order with their page's sequence base
      if (event_valid && event_ready) begin
        int k;
        int n;
        k = -1;
        n = 0;
        foreach (journal[i]) begin
          if (is_event(journal[i])) begin
            if (n == events_seen) k = i;
            n++;
          end
        end
        if (k < 0 || journal[k] != event_rec || longint'(event_base) != S_LOW - 1000)
          fail($sformatf("superblock record %0d is %h base %0d", events_seen, event_rec, event_base));
        events_seen++;
      end
      event_ready <= $urandom_range(0, 99) < 70;

      // once replay is reported ended, every superblock record has left
      if (replay_ended && !replay_ended_seen) begin
        int n;
        n = 0;
        foreach (journal[i]) if (is_event(journal[i])) n++;
        if (events_seen != n)
          fail($sformatf("replay reported ended after %0d of %0d superblock records", events_seen, n));
      end
      if (replay_ended && event_valid) fail("superblock record offered after replay ended");
      replay_ended_seen <= replay_ended;

      // the journal takes the recovered start some time after the last page header is read
      if (xreq_valid[XC_REBUILD] && !records_open) fail("UPDATE offered before records are open");
      if (start) records_open <= 1'b0;
      else if (recovered && !records_open) begin
        if (recovered_slow != S_LOW || recovered_scan_set != scan_set)
          fail($sformatf("recovered S_low %0d and scan set %h, expected %0d and %h", recovered_slow,
                         recovered_scan_set, S_LOW, scan_set));
        if (open_delay == 0) records_open <= 1'b1;
        else open_delay--;
      end

      if (xlog_valid) fail($sformatf("translation engine logged %p", xlog));
    end
  end

  task automatic start_run();
    job_seen.delete();
    log_seen.delete();
    jobs_taken = 0;
    jobs_done = 0;
    logs_seen = 0;
    xreqs_taken = 0;
    done_count = 0;
    max_outstanding = 0;
    page_jobs = 0;
    events_seen = 0;
    open_delay = $urandom_range(0, 3000);
    first_page <= first_number;
    end_page <= end_number;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    start <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic finish_run(input string name, input bit want_error);
    longint waited;
    int mismatches;
    longint restart;
    waited = 0;
    while (!done_pulse) begin
      @(posedge clk);
      waited++;
    end
    if (dut_error != want_error) fail($sformatf("%s: error flag %0d, expected %0d", name, dut_error, want_error));
    restart = (expected_found && expected_max + 1 > head_value) ? expected_max + 1 : head_value;
    if (longint'(seq_restart) != restart)
      fail($sformatf("%s: sequence restart %0d, expected %0d", name, seq_restart, restart));

    // wait until the engine has written every changed beat
    repeat (20) @(posedge clk);
    while (!xlate_idle || wr_q[1].size() != 0) @(posedge clk);
    if (jobs_taken != expected_jobs) fail($sformatf("%s: %0d scan jobs, expected %0d", name, jobs_taken, expected_jobs));
    if (jobs_done != jobs_taken + page_jobs) fail($sformatf("%s: %0d of %0d jobs completed", name, jobs_done, jobs_taken + page_jobs));
    if (page_jobs != page_records.size() + 1)
      fail($sformatf("%s: %0d page reads, expected %0d", name, page_jobs, page_records.size() + 1));
    if (logs_seen != expected_log.num()) fail($sformatf("%s: %0d slots logged, expected %0d", name, logs_seen, expected_log.num()));
    if (max_outstanding > SCAN_DEPTH) fail($sformatf("%s: %0d jobs outstanding", name, max_outstanding));
    if (done_count != 1) fail($sformatf("%s: %0d done pulses", name, done_count));
    begin
      int n;
      n = 0;
      foreach (journal[i])
        if (is_event(journal[i])) n++;
      if (events_seen != n) fail($sformatf("%s: %0d superblock records, expected %0d", name, events_seen, n));
    end
    mismatches = 0;
    for (int l = 0; l < MAX_LBA && !skip_table; l++) begin
      if (table_entry(l) != expected_table[l]) begin
        mismatches++;
        if (mismatches < 10) fail($sformatf("%s: lba %0d maps to %h, expected %h", name, l, table_entry(l), expected_table[l]));
        if (mismatches < 3) begin
          foreach (dealloc_seq_q[i]) if (dealloc_lba_q[i] == l) begin
            longint idx;
            idx = longint'(dealloc_seq_q[i]) - S_LOW;
            $display("  dealloc seq %0d idx %0d entry %h", dealloc_seq_q[i], idx,
                     (idx >= 0) ? dram[(array_base() + 8 * idx) / 32][64*(idx%4)+:64] : 64'd0);
          end
          foreach (nand_oob[k]) if (nand_oob[k].lba == l) begin
            longint idx;
            idx = longint'(nand_oob[k].seq) - S_LOW;
            $display("  slot %h seq %0d idx %0d kind %0d stream %0d status %0d entry %h", k, nand_oob[k].seq, idx,
                     nand_oob[k].kind, nand_oob[k].stream, nand_status[k],
                     (idx >= 0) ? dram[(array_base() + 8 * idx) / 32][64*(idx%4)+:64] : 64'd0);
          end
        end
      end
    end
    if (mismatches != 0) fail($sformatf("%s: %0d lbas differ", name, mismatches));
    $display("%s: %0d pages of %0d records", name, page_records.size(), journal.size());
    $display("%s: %0d jobs (at most %0d outstanding), %0d updates, %0d skipped slots, %0d lbas with events, %0d cycles, restart %0d",
             name, jobs_taken, max_outstanding, xreqs_taken, logs_seen, best_seq.num(), waited, seq_restart);
  endtask

  // A failed page READ leaves its buffer as it was, so nothing from that page on may be parsed,
  // and the scan set of the header page cannot be trusted, so nothing is scanned.
  task automatic finish_lost(input string name, input int failed_page);
    int records_before;
    int events_before;
    int k;
    while (!done_pulse) @(posedge clk);
    repeat (20) @(posedge clk);
    records_before = 0;
    events_before = 0;
    k = 0;
    for (int pg = 0; pg < page_records.size(); pg++) begin
      for (int j = 0; j < page_records[pg]; j++) begin
        if (pg < failed_page) begin
          records_before++;
          events_before += is_event(journal[k+j]);
        end
      end
      k += page_records[pg];
    end
    if (!dut_lost) fail($sformatf("%s: lost page flag not raised", name));
    if (!dut_error) fail($sformatf("%s: error flag not raised", name));
    if (done_count != 1) fail($sformatf("%s: %0d done pulses", name, done_count));
    if (jobs_taken != 0) fail($sformatf("%s: %0d scan jobs after a lost page", name, jobs_taken));
    if (xreqs_taken > records_before)
      fail($sformatf("%s: %0d updates, but the pages before the lost one hold %0d records", name,
                     xreqs_taken, records_before));
    if (events_seen > events_before)
      fail($sformatf("%s: %0d superblock records, but the pages before the lost one hold %0d", name,
                     events_seen, events_before));
    $display("%s: %0d updates and %0d superblock records before the lost page", name, xreqs_taken,
             events_seen);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    slverr_pending = 0;
    page_fail_pending = 0;
    skip_table = 0;
    outside_records = 0;
    channels_n = CHANNELS;
    dies_n = DIES;
    pages_n = PAGES;
    planes_n = PLANES_PER_DIE;
    slots_n = SLOTS_PER_PAGE;
    ready_pct = 80;
    cfg = '0;
    cfg.channels = CHANNELS;
    cfg.dies = DIES;
    cfg.superblocks = SUPERBLOCKS;
    cfg.spares = 24;
    cfg.pages = PAGES;
    cfg.max_lba = MAX_LBA;
    cfg.region_base = REGION_BASE;
    cfg.table_page = TABLE_PAGE;
    cfg.remap_page = REMAP_PAGE;
    cfg.rebuild_page = REBUILD_PAGE;
    cfg.region_handle_base = 32'h0001_0000;
    rst_n = 1'b0;
    start = 1'b0;
    open_delay = 0;
    if (!$value$plusargs("seed=%d", errors)) errors = 1;
    void'($urandom(errors));
    errors = 0;

    build_image(0, 5);
    build_journal(1000000);
    load_table(1);
    load_remap();
    spoil_array();
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // resets in the middle of replay and of the scan, then the whole rebuild
    start_run();
    while (page_jobs < 3) @(posedge clk);
    repeat ($urandom_range(0, 300)) @(posedge clk);
    do_reset();
    start_run();
    while (jobs_taken < 300) @(posedge clk);
    repeat ($urandom_range(0, 500)) @(posedge clk);
    do_reset();
    spoil_array();
    start_run();
    finish_run("after reset", 0);

    // the same image again over the rebuilt table gives the same table
    for (int l = 0; l < MAX_LBA; l++) pre_table[l] = table_entry(l);
    load_table(0);
    spoil_array();
    ready_pct = 40;
    start_run();
    finish_run("second rebuild", 0);

    // a slot beyond the array ends the rebuild with the error flag
    ready_pct = 95;
    do_reset();
    build_image(1, 5);
    build_journal(1000000);
    load_table(1);
    load_remap();
    spoil_array();
    start_run();
    finish_run("slot beyond the array", 1);

    // a journal page without the magic ends the rebuild with the error flag
    do_reset();
    build_image(0, 5);
    build_journal(1000000);
    load_table(1);
    load_remap();
    spoil_array();
    nand_beat[128*longint'(page_ppa[1])][7:0] ^= 8'h01;
    start_run();
    finish_run("page without the magic", 1);

    // an SLVERR on a read of the scan array ends the rebuild with the error flag
    do_reset();
    build_image(0, 5);
    build_journal(1000000);
    load_table(1);
    load_remap();
    spoil_array();
    slverr_pending = 1;
    skip_table = 1;
    start_run();
    finish_run("scan array read error", 1);
    if (slverr_pending) fail("no scan array read met the injected error");
    skip_table = 0;

    // an uncorrectable journal page read stops the parse and the scan, and raises the lost flag
    do_reset();
    build_image(0, 5);
    build_journal(1000000);
    load_table(1);
    load_remap();
    spoil_array();
    page_fail_pending = 1;
    start_run();
    finish_lost("uncorrectable page read", 2);
    if (page_fail_pending) fail("no page read met the injected failure");

    // records past MAX_LBA or the last superblock are passed over with the error flag
    do_reset();
    build_image(0, 5);
    outside_records = 1;
    build_journal(1000000);
    outside_records = 0;
    load_table(1);
    load_remap();
    spoil_array();
    start_run();
    finish_run("records outside the areas", 1);
    begin
      int n;
      n = 0;
      foreach (journal[i]) n += outside(journal[i]);
      if (n == 0) fail("no record outside the areas was placed");
      $display("records outside the areas: %0d of them passed over", n);
    end

    // an empty scan set and a single journal page of deltas
    do_reset();
    build_image(0, 0);
    build_journal(300);
    load_table(1);
    load_remap();
    spoil_array();
    start_run();
    finish_run("single page, empty scan set", 0);

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
