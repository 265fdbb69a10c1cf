// The NAND image (anchor records, a metadata chain of journal pages, host superblocks of the
// scan set) and the expected rebuild come from the model below, never from the design: the
// table is UNMAPPED, then the journal records in page order, then for each LBA the write or
// deallocate with the highest sequence number at or above the last page's S_low. The journal,
// the block manager and placement are played at the unit's ports.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
// The model arithmetic mixes int and longint, so width warnings are off.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module rebuild_seq_tb;
  import mft_pkg::*;
  import mft_journal_ckpt_pkg::*;

  localparam int SCAN_ENTRIES = 131072;
  localparam longint SEQ_WINDOW = SCAN_ENTRIES < 2 ** 23 ? SCAN_ENTRIES : 2 ** 23;
  localparam int SCAN_DEPTH = 64;
  localparam int ORDER_DEPTH = 16;
  localparam longint CYCLE_LIMIT = 4000000;
  localparam logic [AXI_ADDR_W-1:0] REGION_BASE = 40'h01_2340_0000;
  localparam int HANDLE_BASE = 32'h0001_0000;
  localparam int TABLE_PAGE = 0;
  localparam int REMAP_PAGE = 400;
  localparam int REBUILD_PAGE = 32;
  localparam int JOURNAL_PAGE = 20000;
  localparam int ARRAY_PAGE = REBUILD_PAGE + 72;
  localparam int CHANNELS = 2;
  localparam int DIES = 2;
  localparam int PAGES = 12;
  localparam int SUPERBLOCKS = 16;
  localparam int MAX_LBA = 3000;
  localparam int FIRST_SPARE = BLOCKS_PER_PLANE - 24;
  localparam int META_SB = 1;
  localparam longint S_LOW = 48'h0000_0100_0000;
  localparam longint BASE = S_LOW - 1000;
  localparam int NEWEST_GEN = 5;

  logic clk;
  logic rst_n;
  mft_cfg_t cfg;

  // dut control
  logic start;
  logic rebuild_done;
  logic fatal;
  logic format_done;

  // memory clients, 0 the rebuild unit and 1 the translation engine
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

  // block manager
  logic recount_valid;
  logic recount_ready;
  logic recount_done;
  logic restore_valid;
  logic restore_ready;
  sb_restore_t restore;

  // placement
  logic seq_set_valid;
  seq_t seq_set;
  seq_t seq_head;
  longint handover_numbers = 12;

  // journal
  logic jrestart_valid;
  jpage_t jrestart_oldest;
  jpage_t jrestart_raise;
  logic anchor_load_valid;
  anchor_load_t anchor_load;
  logic anchor_gen_valid;
  logic anchor_gen_ready;
  logic [JGEN_W-1:0] anchor_gen_generation;
  jpage_t anchor_gen_page;
  logic anchor_gen_done;
  logic gen_valid;
  logic gen_ready;
  jgen_t gen;
  logic hold_end_valid;
  logic hold_end_ready;

  // reverse spare table
  logic spare_wr_valid;
  logic [8:0] spare_wr_plane;
  logic [4:0] spare_wr_index;
  logic spare_wr_used;
  sb_t spare_wr_sb;
  logic spare_busy;

  // log
  logic log_valid;
  logic log_ready;
  log_entry_t log_entry;

  mft_rebuild #(
      .SCAN_ENTRIES(SCAN_ENTRIES),
      .SCAN_DEPTH  (SCAN_DEPTH),
      .ORDER_DEPTH (ORDER_DEPTH)
  ) u_dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_cfg                  (cfg),
      .i_running              (1'b0),
      .i_format_start         (1'b0),
      .o_format_done          (format_done),
      .i_rebuild_start        (start),
      .o_rebuild_done         (rebuild_done),
      .o_fatal                (fatal),
      .o_mem_rd_req_valid     (rd_valid[0]),
      .i_mem_rd_req_ready     (rd_ready[0]),
      .o_mem_rd_req           (rd_req[0]),
      .i_mem_rd_rsp_valid     (rd_rsp_valid[0]),
      .i_mem_rd_rsp           (rd_rsp[0]),
      .o_mem_wr_req_valid     (wr_valid[0]),
      .i_mem_wr_req_ready     (wr_ready[0]),
      .o_mem_wr_req           (wr_req[0]),
      .i_mem_wr_rsp_valid     (wr_rsp_valid[0]),
      .i_mem_wr_rsp           (wr_rsp[0]),
      .o_job_valid            (job_valid),
      .i_job_ready            (job_ready),
      .o_job                  (job),
      .i_done_valid           (sdone_valid),
      .o_done_ready           (sdone_ready),
      .i_done                 (sdone),
      .i_init_done            (1'b1),
      .o_free_push_valid      (),
      .i_free_push_ready      (1'b1),
      .o_free_push            (),
      .o_spare_wr_valid       (spare_wr_valid),
      .o_spare_wr_plane       (spare_wr_plane),
      .o_spare_wr_index       (spare_wr_index),
      .o_spare_wr_used        (spare_wr_used),
      .o_spare_wr_sb          (spare_wr_sb),
      .o_report_valid         (),
      .i_report_ready         (1'b1),
      .o_report               (),
      .i_repair_busy          (1'b0),
      .o_spare_busy           (spare_busy),
      .o_recount_start_valid  (recount_valid),
      .i_recount_start_ready  (recount_ready),
      .i_recount_wanted       (1'b0),
      .i_recount_done         (recount_done),
      .o_xreq_valid           (xreq_valid[XC_REBUILD]),
      .i_xreq_ready           (xreq_ready[XC_REBUILD]),
      .o_xreq                 (xreq[XC_REBUILD]),
      .i_xrsp_valid           (xrsp_valid[XC_REBUILD]),
      .i_xrsp                 (xrsp[XC_REBUILD]),
      .o_restore_valid        (restore_valid),
      .i_restore_ready        (restore_ready),
      .o_restore              (restore),
      .o_seq_set_valid        (seq_set_valid),
      .o_seq_set              (seq_set),
      .i_seq_head             (seq_head),
      .o_anchor_format_valid  (),
      .i_anchor_fail          (1'b0),
      .o_jrestart_valid       (jrestart_valid),
      .o_jrestart_oldest      (jrestart_oldest),
      .o_jrestart_raise       (jrestart_raise),
      .o_jrestart_floor       (),
      .o_anchor_load_valid    (anchor_load_valid),
      .o_anchor_load          (anchor_load),
      .o_anchor_gen_valid     (anchor_gen_valid),
      .i_anchor_gen_ready     (anchor_gen_ready),
      .o_anchor_gen_generation(anchor_gen_generation),
      .o_anchor_gen_page      (anchor_gen_page),
      .i_anchor_gen_done      (anchor_gen_done),
      .o_gen_valid            (gen_valid),
      .i_gen_ready            (gen_ready),
      .o_gen                  (gen),
      .o_hold_end_valid       (hold_end_valid),
      .i_hold_end_ready       (hold_end_ready),
      .o_log_valid            (log_valid),
      .i_log_ready            (log_ready),
      .o_log                  (log_entry)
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
  int ready_pct;
  int channels_n;
  int dies_n;
  int pages_n;
  int planes_n;
  int slots_n;
  int superblocks_n;
  int bytes_n;
  int beats_n;
  int max_lba_n;

  // image
  logic [15:0] remap[int];
  logic [15:0] final_remap[int];
  bit spare_used[int];
  int replay_spare[int];
  int spare_written[int];
  int replay_spare_writes;
  oob_t nand_oob[int unsigned];
  logic [2:0] nand_status[int unsigned];
  logic [AXI_DATA_W-1:0] nand_beat[longint];
  bit nand_page[int unsigned];
  int set_sb[SCAN_SET_SIZE];
  bit set_valid[SCAN_SET_SIZE];
  logic [SCAN_SET_SIZE-1:0][15:0] scan_set;
  lba_t dealloc_lba_q[$];
  seq_t dealloc_seq_q[$];
  longint head_value;
  logic [63:0] journal[$];
  int page_records[$];
  longint first_number;
  longint end_number;
  logic [63:0] anchor_words[512];
  logic [31:0] anchor_listed[$];
  int anchor_number;
  anchor_load_t expected_loads[$];
  bit no_pages;
  bit torn_tail;
  bit slverr_pending;
  bit spare_slverr_pending;
  longint spare_slverr_beat;
  bit write_slverr_pending;

  // expected results
  longint best_seq[int];
  entry_t best_entry[int];
  entry_t expected_table[int];
  longint expected_max;
  bit expected_found;
  bit expected_log[int unsigned];
  sb_restore_t expected_restore[int];
  bit stamp_known[int];
  bit erases_known[int];

  // run books
  logic [AXI_DATA_W-1:0] dram[longint];
  int logs_seen;
  int error_logs;
  int fatal_logs;
  logic [31:0] error_mask;
  int loads_seen;
  int anchor_gens;
  bit anchor_gen_pending;
  int anchor_gen_delay;
  bit anchor_gen_finished;
  int gens_taken;
  bit gen_taken;
  int restarts;
  int seq_sets;
  int floor_sets;
  int restores_seen;
  int updates_taken;
  int updates_answered;
  bit hold_end_seen;
  bit hold_ended;
  int hold_delay;
  bit recount_started;
  int lookups_answered;
  int recount_delay;
  bit recount_finished;
  int done_count;
  int fatal_count;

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
  bit done_busy;

  task automatic fail(input string msg);
    errors++;
    if (errors < 30) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // CRC-32C bit by bit, apart from the design's XOR network
  function automatic logic [31:0] crc_byte(input logic [31:0] crc_in, input logic [7:0] b);
    logic [31:0] crc;
    crc = crc_in ^ 32'(b);
    for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
    return crc;
  endfunction

  function automatic logic [31:0] oob_crc(input logic [95:0] data);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int b = 0; b < 12; b++) crc = crc_byte(crc, data[8*b+:8]);
    return ~crc;
  endfunction

  function automatic int plane_index(input int channel, input int die, input int plane);
    return (channel * DIES_PER_CHANNEL + die) * PLANES_PER_DIE + plane;
  endfunction

  function automatic logic [15:0] remap_entry(input int sb, input int p);
    return remap.exists(sb * NUM_PLANES + p) ? remap[sb*NUM_PLANES+p] : 16'(sb);
  endfunction

  function automatic bit present(input logic [15:0] e);
    return e[15:10] == 0;
  endfunction

  // the scan also reads a grown bad block (0x8000 plus the block)
  function automatic bit readable(input logic [15:0] e);
    return e[14:10] == 0;
  endfunction

  // the remap as replay leaves it
  function automatic logic [15:0] final_entry(input int sb, input int p);
    return final_remap.exists(sb * NUM_PLANES + p) ? final_remap[sb*NUM_PLANES+p] : remap_entry(sb, p);
  endfunction

  function automatic bit in_scan_set(input int sb);
    foreach (set_valid[i]) if (set_valid[i] && set_sb[i] == sb) return 1;
    return 0;
  endfunction

  function automatic int unsigned ppa_of(input int channel, input int die, input int plane,
                                         input int block, input int page, input int slot);
    ppa_t p;
    p = '{channel: channel, die: die, plane: plane, block: block, page: page, slot: slot};
    return p;
  endfunction

  function automatic longint remap_base();
    return longint'(REGION_BASE) + 4096 * REMAP_PAGE;
  endfunction

  function automatic longint page_base(input longint page);
    return longint'(REGION_BASE) + 4096 * page;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] garbage();
    logic [AXI_DATA_W-1:0] d;
    for (int i = 0; i < AXI_DATA_W / 32; i++) d[32*i+:32] = $urandom;
    return d;
  endfunction

  function automatic entry_t table_entry(input int l);
    longint beat;
    beat = (page_base(TABLE_PAGE) + 4 * l) / 32;
    return dram.exists(beat) ? dram[beat][32*(l%8)+:32] : 32'h0BAD_0BAD;
  endfunction

  function automatic int present_planes(input int sb);
    int n;
    n = 0;
    for (int c = 0; c < channels_n; c++)
    for (int d = 0; d < dies_n; d++)
    for (int pl = 0; pl < planes_n; pl++)
      if (present(final_entry(sb, plane_index(c, d, pl)))) n++;
    return n;
  endfunction

  // remap with spares, absent planes and grown bad entries; superblock 0 keeps block 0
  task automatic build_remap();
    remap.delete();
    spare_used.delete();
    for (int sb = 1; sb < superblocks_n; sb++) begin
      for (int p = 0; p < planes_n * 128; p++) begin
        int r;
        int spare;
        r = $urandom_range(0, 99);
        spare = FIRST_SPARE + $urandom_range(0, 23);
        if (r < 5 && !spare_used.exists(p * BLOCKS_PER_PLANE + spare)) begin
          spare_used[p*BLOCKS_PER_PLANE+spare] = 1;
          remap[sb*NUM_PLANES+p] = 16'(spare);
        end else if (r < 8) remap[sb*NUM_PLANES+p] = 16'hFFFF;
        else if (r < 9) remap[sb*NUM_PLANES+p] = 16'h8000 | 16'(sb);
      end
    end

    // one superblock with no plane present
    for (int p = 0; p < planes_n * 128; p++) remap[(SUPERBLOCKS-1)*NUM_PLANES+p] = 16'hFFFF;

    // the rows of the spare blocks, each naming its own block, as firmware writes them
    for (int sb = 0; sb < BLOCKS_PER_PLANE; sb++) begin
      if (sb >= superblocks_n && sb < FIRST_SPARE) continue;
      for (int b = 0; b < beats_n / 4; b++) begin
        logic [AXI_DATA_W-1:0] d;
        for (int i = 0; i < slots_n * 4; i++) d[16*i+:16] = remap_entry(sb, 16 * b + i);
        dram[(remap_base() + 1024 * sb) / 32 + b] = d;
      end
    end
  endtask

  function automatic bit spare_row(input longint a);
    return a >= remap_base() + 1024 * FIRST_SPARE && a < remap_base() + 1024 * BLOCKS_PER_PLANE;
  endfunction

  // host slots of the scan set, deallocates among them, around S_low
  task automatic build_scan(input int places);
    longint seq;
    int order[$];
    seq = S_LOW - 700;
    dealloc_lba_q.delete();
    dealloc_seq_q.delete();
    for (int i = 0; i < SCAN_SET_SIZE; i++) begin
      set_valid[i] = 0;
      set_sb[i] = $urandom_range(0, 1023);
    end
    for (int n = 0; n < places; n++) begin
      int place;
      int sb;
      bit used;
      do place = $urandom_range(0, SCAN_SET_SIZE - 1); while (set_valid[place]);
      do begin
        sb = $urandom_range(META_SB + 1, SUPERBLOCKS - 2);
        used = 0;
        foreach (set_valid[k]) if (set_valid[k] && set_sb[k] == sb) used = 1;
      end while (used);
      set_valid[place] = 1;
      set_sb[place] = sb;
    end
    for (int i = 0; i < SCAN_SET_SIZE; i++) scan_set[i] = {set_valid[i], 5'($urandom), 10'(set_sb[i])};

    foreach (set_valid[i]) if (set_valid[i]) order.push_back(i);
    for (int n = 0; n < order.size(); n++) begin
      int sb;
      int fill;
      sb = set_sb[order[n]];
      fill = (n == order.size() - 1) ? 50 : 100;
      for (int w = 0; w < pages_n / 3; w++)
      for (int d = 0; d < dies_n; d++)
      for (int c = 0; c < channels_n; c++) begin
        if ($urandom_range(0, 99) >= fill && w > 0) continue;
        for (int pg = 3 * w; pg < 3 * w + 3; pg++)
        for (int pl = 0; pl < planes_n; pl++) begin
          logic [15:0] e;
          e = remap_entry(sb, plane_index(c, d, pl));
          if (!readable(e)) continue;
          for (int s = 0; s < slots_n; s++) begin
            oob_t oob;
            int unsigned key;
            int r;
            logic [2:0] status;
            if ($urandom_range(0, 99) < 3) begin
              dealloc_lba_q.push_back($urandom_range(0, 499));
              dealloc_seq_q.push_back(seq);
              seq++;
            end
            key = ppa_of(c, d, pl, int'(e[9:0]), pg, s);
            oob = '0;
            oob.seq = seq;
            oob.stream = $urandom_range(0, 1);
            r = $urandom_range(0, 99);
            if (w == pages_n / 3 - 1) begin
              oob.kind = KIND_SUMMARY;
              oob.lba = '1;
            end else if (r < 4) begin
              oob.kind = KIND_PAD;
              oob.lba = '1;
            end else begin
              oob.kind = KIND_DATA;
              oob.lba = (r < 70) ? $urandom_range(0, 499) : $urandom_range(0, MAX_LBA - 1);
            end
            oob.crc = oob_crc(oob[95:0]);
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
    head_value = ($urandom_range(0, 1) == 1) ? seq + 300 : S_LOW + 10;

    // the highest readable number, the skipped slots and the newest write of each lba
    foreach (set_valid[i]) begin
      if (!set_valid[i]) continue;
      for (int c = 0; c < channels_n; c++)
      for (int d = 0; d < dies_n; d++)
      for (int pl = 0; pl < planes_n; pl++) begin
        logic [15:0] e;
        e = remap_entry(set_sb[i], plane_index(c, d, pl));
        if (!readable(e)) continue;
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
          if (oob_crc(oob[95:0]) != oob.crc) continue;
          if (!expected_found || longint'(oob.seq) > expected_max) expected_max = oob.seq;
          expected_found = 1;
          if (oob.kind == KIND_DATA && longint'(oob.lba) < MAX_LBA && longint'(oob.seq) >= S_LOW) begin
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

  // journal records: every deallocate of the history among mapping deltas, superblock records
  // and other escapes, in pages of generation NEWEST_GEN from J on, programmed into the metadata
  // superblock in placement order
  task automatic build_journal(input int count);
    int d;
    int k;
    int slot_index;
    int unsigned meta_slots[$];
    journal.delete();
    final_remap.delete();
    replay_spare.delete();
    page_records.delete();
    nand_page.delete();
    nand_beat.delete();
    first_number = 65536 - $urandom_range(1, 4);
    d = 0;
    for (int i = 0; i < count; i++) begin
      int r;
      r = $urandom_range(0, 99);
      if (d < dealloc_seq_q.size() && (r < 15 || count - i <= dealloc_seq_q.size() - d)) begin
        journal.push_back({4'hF, 4'(JREC_DEALLOC), 24'(longint'(dealloc_seq_q[d]) - BASE), 32'(dealloc_lba_q[d])});
        d++;
      end else if (r < 88) begin
        logic [31:0] lba;
        lba = (r < 60) ? $urandom_range(0, 499) : $urandom_range(0, MAX_LBA - 1);
        journal.push_back({lba, $urandom & 32'hFFFF_E7FF});
      end else begin
        int sb;
        int p;
        logic [15:0] e;
        sb = $urandom_range(1, SUPERBLOCKS - 1);
        p = plane_index($urandom_range(0, channels_n - 1), $urandom_range(0, dies_n - 1),
                        $urandom_range(0, planes_n - 1));
        e = final_entry(sb, p);
        case ($urandom_range(0, 7))
          0: journal.push_back({4'hF, 4'(JREC_OPEN), 10'(sb), 2'($urandom_range(0, 3)), 20'd0, 24'($urandom_range(0, 900))});
          1: journal.push_back({4'hF, 4'(JREC_CLOSE), 46'd0, 10'(sb)});
          2: journal.push_back({4'hF, 4'(JREC_ERASE), 26'd0, 10'(sb), 20'($urandom_range(1, 3000))});
          3: journal.push_back({4'hF, 4'(JREC_PARKED), 46'd0, 10'(sb)});
          // a program failure marks the block it names grown bad
          4: begin
            if (readable(e)) begin
              journal.push_back({4'hF, 4'(JREC_GROWN_BAD), 26'd0, 10'(sb), 1'b0, 9'(p), e[9:0]});
              final_remap[sb*NUM_PLANES+p] = 16'h8000 | 16'(e[9:0]);
            end
          end
          // an erase failure before the superblock was opened, so none of the scan set
          5: begin
            int spare;
            spare = FIRST_SPARE + $urandom_range(0, 23);
            if (sb == META_SB || in_scan_set(sb)) begin
            end else if ($urandom_range(0, 3) == 0 || spare_used.exists(p * BLOCKS_PER_PLANE + spare)) begin
              journal.push_back({4'hF, 4'(JREC_RETIRED), 26'd0, 10'(sb), 1'b1, 9'(p), 10'd0});
              final_remap[sb*NUM_PLANES+p] = 16'hFFFF;
            end else begin
              spare_used[p*BLOCKS_PER_PLANE+spare] = 1;
              journal.push_back({4'hF, 4'(JREC_RETIRED), 26'd0, 10'(sb), 1'b0, 9'(p), 10'(spare)});
              final_remap[sb*NUM_PLANES+p] = 16'(spare);
              replay_spare[p*32+(1023-spare)] = sb;
            end
          end
          6: if (sb != META_SB && !in_scan_set(sb))
            journal.push_back({4'hF, 4'(JREC_RETIRED), 26'd0, 10'(sb), 1'b0, 9'h1FF, 10'(sb)});
          default: journal.push_back({4'hF, 4'(JREC_FORMAT), 24'd0, 32'($urandom)});
        endcase
      end
    end
    for (int n = journal.size(); n > 0;) begin
      int c;
      c = (n > JOURNAL_RECORDS) ? $urandom_range(300, JOURNAL_RECORDS) : n;
      page_records.push_back(c);
      n -= c;
    end
    end_number = first_number + page_records.size();

    // metadata slots in placement order: wordline, die, channel, page, plane, slot
    for (int w = 0; w < pages_n / 3; w++)
    for (int dd = 0; dd < dies_n; dd++)
    for (int c = 0; c < channels_n; c++)
    for (int pg = 3 * w; pg < 3 * w + 3; pg++)
    for (int pl = 0; pl < planes_n; pl++) begin
      logic [15:0] e;
      e = remap_entry(META_SB, plane_index(c, dd, pl));
      if (!present(e)) continue;
      for (int s = 0; s < slots_n; s++) meta_slots.push_back(ppa_of(c, dd, pl, int'(e[9:0]), pg, s));
    end

    k = 0;
    slot_index = $urandom_range(0, 5);
    for (int pg = 0; pg < page_records.size(); pg++) begin
      logic [AXI_DATA_W-1:0] img[128];
      longint number;
      int unsigned ppa;
      oob_t oob;
      number = first_number + pg;
      for (int b = 0; b < beats_n; b++) img[b] = garbage();
      img[0][63:0] = JOURNAL_MAGIC;
      img[0][127:64] = {32'(NEWEST_GEN), 32'(number)};
      img[0][191:128] = BASE;
      img[0][255:192] = (pg == page_records.size() - 1) ? S_LOW : S_LOW - 500 + pg;
      img[1][63:0] = (pg == page_records.size() - 1) ? head_value : {$urandom, $urandom};
      img[1][127:64] = page_records[pg];
      img[1][255:128] = (pg == page_records.size() - 1) ? scan_set : {4{$urandom}};
      for (int j = 0; j < page_records[pg]; j++) img[2+j/4][64*(j%4)+:64] = journal[k+j];
      k += page_records[pg];
      ppa = meta_slots[slot_index];
      slot_index += $urandom_range(1, 3);
      nand_page[ppa] = 1;
      for (int b = 0; b < beats_n; b++) nand_beat[128*longint'(ppa)+b] = img[b];
      oob = '0;
      oob.lba = '1;
      oob.seq = seq_t'(S_LOW - 800 + pg);
      oob.stream = STREAM_META;
      oob.kind = KIND_JOURNAL;
      oob.crc = oob_crc(oob[95:0]);
      nand_oob[ppa] = oob;
      nand_status[ppa] = CST_CLEAN;
    end

    // a torn page after the last durable one: its slot reads with a trusted OOB numbered above
    // everything else on nand, but its page holds no journal header
    if (torn_tail) begin
      int unsigned ppa;
      oob_t oob;
      longint high;
      if (slot_index >= meta_slots.size()) $fatal(1, "no metadata slot left for the torn page");
      high = (expected_found && expected_max > head_value) ? expected_max : head_value;
      ppa = meta_slots[slot_index];
      nand_page[ppa] = 1;
      for (int b = 0; b < beats_n; b++) nand_beat[128*longint'(ppa)+b] = garbage();
      oob = '0;
      oob.lba = '1;
      oob.seq = seq_t'(high + $urandom_range(1, 5000));
      oob.stream = STREAM_META;
      oob.kind = KIND_JOURNAL;
      oob.crc = oob_crc(oob[95:0]);
      nand_oob[ppa] = oob;
      nand_status[ppa] = CST_CLEAN;
    end
  endtask

  // two anchor records in block A, the newer one listing the generations and the chain
  task automatic build_anchor(input bit blank);
    logic [31:0] crc;
    int gens;
    anchor_number = 40 + $urandom_range(0, 20);
    gens = 2;
    expected_loads.delete();
    if (blank) return;
    for (int n = 0; n < 2; n++) begin
      int unsigned ppa;
      oob_t oob;
      foreach (anchor_words[w]) anchor_words[w] = '0;
      anchor_words[0] = 64'h4D46_5441_4E43_0002;
      anchor_words[1] = 64'(anchor_number - 1 + n);
      anchor_words[2] = {8'h00, 8'd1, 8'h00, 1'b0, 7'(gens), 32'(NEWEST_GEN)};
      anchor_words[3] = 64'(first_number);
      anchor_words[4] = {32'(NEWEST_GEN - 2), 32'(first_number - 30)};
      anchor_words[5] = {32'(NEWEST_GEN), 32'(first_number - 2)};
      anchor_words[68] = {48'd0, 1'b1, 5'd0, 10'(META_SB)};
      // planes of the chain superblock that do not hold its own block, grown bad as its block
      begin
        int listed;
        listed = 0;
        anchor_listed.delete();
        for (int p = 0; p < NUM_PLANES; p++) begin
          logic [15:0] e;
          e = remap_entry(META_SB, p);
          if (e[15:14] == 2'b10) e = {6'd0, e[9:0]};
          if (p / 32 < channels_n && (p % 32) / 4 < dies_n && e != 16'(META_SB)) begin
            anchor_words[84+listed/2][32*(listed%2)+:32] = {1'b1, 6'd0, 9'(p), e};
            anchor_listed.push_back({1'b1, 6'd0, 9'(p), e});
            listed++;
          end
        end
        anchor_words[3][41:32] = 10'(listed);
      end
      crc = 32'hFFFF_FFFF;
      for (int b = 0; b < bytes_n; b++) crc = crc_byte(crc, anchor_words[b/8][8*(b%8)+:8]);
      anchor_words[508] = 64'(~crc);
      ppa = ppa_of(0, 0, 0, int'(remap_entry(0, 0)), 3 * n, 0);
      for (int b = 0; b < beats_n; b++) begin
        nand_beat[128*longint'(ppa)+b] =
            {anchor_words[4*b+3], anchor_words[4*b+2], anchor_words[4*b+1], anchor_words[4*b]};
      end
      nand_page[ppa] = 1;
      oob = '0;
      oob.lba = 32'(anchor_number - 1 + n);
      oob.seq = seq_t'(10 + 12 * n);
      oob.stream = STREAM_META;
      oob.kind = KIND_ANCHOR;
      oob.crc = oob_crc(oob[95:0]);
      nand_oob[ppa] = oob;
      nand_status[ppa] = CST_CLEAN;

      // pads of the record's group carry the next 11 numbers
      for (int k = 1; k < 12; k++) begin
        int unsigned pad_ppa;
        oob_t pad;
        pad_ppa = ppa_of(0, 0, 0, int'(remap_entry(0, 0)), 3 * n + k / 4, k % 4);
        pad = '0;
        pad.lba = '1;
        pad.seq = seq_t'(10 + 12 * n + k);
        pad.stream = STREAM_META;
        pad.kind = KIND_PAD;
        pad.crc = oob_crc(pad[95:0]);
        nand_oob[pad_ppa] = pad;
        nand_status[pad_ppa] = CST_CLEAN;
      end
    end
    begin
      anchor_load_t a;
      a = '0;
      a.kind = LOAD_STATE;
      a.page = end_number;
      a.number = anchor_number;
      a.block = 1'b0;
      expected_loads.push_back(a);
      a = '0;
      a.kind = LOAD_GENERATION;
      a.generation = NEWEST_GEN - 2;
      a.page = first_number - 30;
      expected_loads.push_back(a);
      a.generation = NEWEST_GEN;
      a.page = first_number - 2;
      expected_loads.push_back(a);
      a = '0;
      a.kind = LOAD_CHAIN;
      a.sb = META_SB;
      expected_loads.push_back(a);
      foreach (anchor_listed[k]) begin
        a = '0;
        a.kind = LOAD_REPLACED;
        a.number = anchor_listed[k];
        expected_loads.push_back(a);
      end
    end
  endtask

  // table and superblock states expected after the rebuild
  task automatic expect_results();
    entry_t replayed[int];
    bit known[int];
    for (int l = 0; l < max_lba_n; l++) replayed[l] = ENTRY_UNMAPPED;
    for (int sb = 1; sb < superblocks_n; sb++) begin
      known[sb] = 0;
      stamp_known[sb] = 0;
      erases_known[sb] = 0;
      expected_restore[sb] = '0;
      expected_restore[sb].sb = sb;
      expected_restore[sb].capacity = present_planes(sb) * (PAGES - 3) * 4;
    end
    // the chain superblock enters as an open superblock of the metadata stream before replay
    if (expected_loads.size() != 0) begin
      known[META_SB] = 1;
      expected_restore[META_SB].state = SBS_OPEN;
      expected_restore[META_SB].stream = STREAM_META;
    end
    foreach (journal[i]) begin
      logic [63:0] r;
      int sb;
      r = journal[i];
      if (r[63:60] != 4'hF) begin
        replayed[int'(r[63:32])] = r[31:0];
        continue;
      end
      // the chain superblock stays open whatever replay says of it
      sb = (r[59:56] == 4'(JREC_OPEN)) ? int'(r[55:46]) : (r[59:56] == 4'(JREC_ERASE)
          || r[59:56] == 4'(JREC_RETIRED)) ? int'(r[29:20]) : int'(r[9:0]);
      if (expected_loads.size() != 0 && sb == META_SB && r[59:56] != 4'(JREC_DEALLOC)) continue;
      case (r[59:56])
        4'(JREC_DEALLOC): replayed[int'(r[31:0])] = ENTRY_UNMAPPED;
        4'(JREC_OPEN): begin
          sb = r[55:46];
          known[sb] = 1;
          expected_restore[sb].state = SBS_OPEN;
          expected_restore[sb].stream = r[45:44];
          expected_restore[sb].no_summary = 0;
        end
        4'(JREC_CLOSE): begin
          sb = r[9:0];
          known[sb] = 1;
          expected_restore[sb].state = SBS_CLOSED;
          expected_restore[sb].close_stamp = BASE;
          stamp_known[sb] = 1;
        end
        4'(JREC_ERASE): begin
          sb = r[29:20];
          known[sb] = 1;
          expected_restore[sb].state = SBS_FREE;
          expected_restore[sb].erases = r[19:0];
          erases_known[sb] = 1;
        end
        4'(JREC_PARKED): begin
          sb = r[9:0];
          known[sb] = 1;
          expected_restore[sb].state = SBS_PARKED;
        end
        4'(JREC_RETIRED): begin
          if (r[18:10] == 9'h1FF) begin
            sb = r[29:20];
            known[sb] = 1;
            expected_restore[sb].state = SBS_RESERVED;
          end
        end
        default: ;
      endcase
    end
    // no record of replay changes the chain superblock
    if (expected_loads.size() != 0) begin
      expected_restore[META_SB].state = SBS_CLOSED_NO_SUM;
      expected_restore[META_SB].stream = STREAM_META;
      expected_restore[META_SB].no_summary = 1;
    end
    for (int sb = 1; sb < superblocks_n; sb++) begin
      if (!known[sb]) expected_restore[sb].state = (present_planes(sb) == 0) ? SBS_RESERVED : SBS_FREE;
      else if (expected_loads.size() != 0 && sb == META_SB) continue;
      else if (present_planes(sb) == 0) begin
        // no block left, so nothing may return it to the pool whatever replay says
        expected_restore[sb].state = SBS_RESERVED;
      end else if (expected_restore[sb].stream == STREAM_META && expected_restore[sb].state != SBS_FREE) begin
        // a metadata superblock outside the chain goes to the collector for its erase
        expected_restore[sb].state = SBS_CLOSED_NO_SUM;
        expected_restore[sb].stream = STREAM_RELOC;
        expected_restore[sb].no_summary = 1;
      end else if (expected_restore[sb].state == SBS_OPEN || expected_restore[sb].state == SBS_RESERVED) begin
        expected_restore[sb].state = SBS_CLOSED_NO_SUM;
        expected_restore[sb].no_summary = 1;
      end
    end
    for (int l = 0; l < max_lba_n; l++) expected_table[l] = best_seq.exists(l) ? best_entry[l] : replayed[l];
  endtask

  task automatic build_image(input bit blank, input int places, input int records);
    nand_oob.delete();
    nand_status.delete();
    expected_log.delete();
    best_seq.delete();
    best_entry.delete();
    expected_found = 0;
    expected_max = 0;
    dram.delete();
    build_remap();
    build_scan(places);
    build_journal(records);
    build_anchor(blank);
    expect_results();
  endtask

  // an update names a trusted slot, a deallocate or a mapping delta of the journal
  task automatic check_update(input xlate_req_t r);
    bit ok;
    ok = 0;
    if (r.new_entry == ENTRY_UNMAPPED) begin
      foreach (dealloc_seq_q[i])
        if (dealloc_lba_q[i] == r.lba && dealloc_seq_q[i][23:0] == r.expected[23:0]) ok = 1;
    end else begin
      if (nand_oob.exists(r.new_entry))
        ok = nand_oob[r.new_entry].lba == r.lba && nand_oob[r.new_entry].seq[23:0] == r.expected[23:0];
      if (r.expected == 0) foreach (journal[i]) if (journal[i] == {r.lba, r.new_entry}) ok = 1;
    end
    if (!ok) fail($sformatf("update of lba %h to %h (expected %h) names no record or slot", r.lba, r.new_entry, r.expected));
  endtask

  function automatic bit read_allowed(input longint a);
    return (a >= remap_base() && a < remap_base() + 1024 * SUPERBLOCKS) || spare_row(a)
        || (a >= page_base(REBUILD_PAGE) && a < page_base(ARRAY_PAGE) + 8 * SCAN_ENTRIES)
        || (a >= page_base(JOURNAL_PAGE + ANCHOR_PAGE) && a < page_base(JOURNAL_PAGE + ANCHOR_PAGE + 1));
  endfunction

  function automatic bit write_allowed(input longint a);
    return (a >= page_base(REBUILD_PAGE) && a < page_base(ARRAY_PAGE) + 8 * SCAN_ENTRIES)
        || (a >= remap_base() && a < remap_base() + 1024 * SUPERBLOCKS)
        || (a >= page_base(TABLE_PAGE) && a < page_base(TABLE_PAGE + (MAX_LBA + 1023) / 1024));
  endfunction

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
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (rd_valid[k] && rd_ready[k]) begin
          rd_pending_t p;
          longint beat;
          longint a;
          a = longint'(rd_req[k].addr);
          beat = a / 32;
          if (a % 32 != 0) fail($sformatf("read address %h not beat aligned", a));
          if (k == 0 && !read_allowed(a)) fail($sformatf("rebuild read outside its areas: %h", a));
          p.due = cycle + 2 + $urandom_range(0, 150);
          p.rsp.tag = rd_req[k].tag;
          p.rsp.resp = AXI_RESP_OKAY;
          p.rsp.data = dram.exists(beat) ? dram[beat] : garbage();
          if (k == 0 && slverr_pending && a >= page_base(ARRAY_PAGE)
              && a < page_base(ARRAY_PAGE) + 8 * SCAN_ENTRIES && rd_req[k].tag < 8'h40) begin
            p.rsp.resp = AXI_RESP_SLVERR;
            slverr_pending = 0;
          end
          if (k == 0 && spare_slverr_pending && spare_row(a)) begin
            p.rsp.resp = AXI_RESP_SLVERR;
            spare_slverr_pending = 0;
            spare_slverr_beat = a - remap_base();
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
          if (k == 0 && !write_allowed(a)) fail($sformatf("rebuild write outside its areas: %h", a));
          d = dram.exists(beat) ? dram[beat] : garbage();
          for (int i = 0; i < AXI_STRB_W; i++) if (wr_req[k].strb[i]) d[8*i+:8] = wr_req[k].data[8*i+:8];
          dram[beat] = d;
          p.due = cycle + 2 + $urandom_range(0, 100);
          p.rsp.tag = wr_req[k].tag;
          p.rsp.resp = AXI_RESP_OKAY;
          if (k == 0 && write_slverr_pending && wr_req[k].tag == 8'hC0 &&
              a >= remap_base() && a < remap_base() + 1024 * SUPERBLOCKS) begin
            p.rsp.resp = AXI_RESP_SLVERR;
            write_slverr_pending = 0;
          end
          wr_q[k].push_back(p);
        end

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

      // jobs: a read copies the page into its region page, completions in any order
      if (job_valid && job_ready) begin
        job_pending_t p;
        int unsigned key;
        key = job.ppa;
        if (job.cls != CLS_META) fail($sformatf("job of class %0d", job.cls));
        if (job.op == NOP_READ) begin
          longint page;
          page = longint'(job.handle) - longint'(HANDLE_BASE);
          if (!(page >= REBUILD_PAGE + 64 && page < ARRAY_PAGE + 32) && page != JOURNAL_PAGE + ANCHOR_PAGE)
            fail($sformatf("page read into region page %0d", page));
          else if (!nand_page.exists(key)) fail($sformatf("page read of %h, which holds no page", key));
          else for (int b = 0; b < beats_n; b++) dram[page_base(page) / 32 + b] = nand_beat[128*longint'(key)+b];
        end else if (job.op != NOP_READ_OOB) fail($sformatf("job malformed: %p", job));
        p.due = cycle + 3 + $urandom_range(0, 200);
        p.done = '0;
        p.done.ppa = job.ppa;
        p.done.ctx = job.ctx;
        p.done.status = nand_status.exists(key) ? nand_status[key] : CST_CLEAN;
        p.done.oob = nand_oob.exists(key) ? nand_oob[key] : '1;
        job_q.push_back(p);
      end
      if (sdone_valid && sdone_ready) done_busy = 0;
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

      // error log
      if (log_valid && log_ready) begin
        logs_seen++;
        if (log_entry.source != SRC_REBUILD) fail($sformatf("log entry of source %0d", log_entry.source));
        if (log_entry.code == LOG_SCAN_SKIP) begin
          if (!expected_log.exists(log_entry.ppa)) fail($sformatf("slot %h logged but readable", log_entry.ppa));
        end else if (log_entry.code == LOG_REBUILD_ERROR) begin
          error_logs++;
          error_mask = log_entry.lba;
        end else if (log_entry.code == LOG_FATAL) fatal_logs++;
        else fail($sformatf("log entry %p", log_entry));
      end
      log_ready <= $urandom_range(0, 99) < ready_pct;

      // the error handler must be held while any reverse spare table write can still come
      if (spare_wr_valid) begin
        int key;
        key = 32 * int'(spare_wr_plane) + int'(spare_wr_index);
        if (!spare_busy) fail($sformatf("spare write of plane %0d index %0d without the spare hold", spare_wr_plane, spare_wr_index));
        if (!spare_wr_used) fail("spare write that frees a spare");

        // a spare row beat answered SLVERR is taken as all ones, so its spares are written as
        // factory bad, with superblock 0
        if (spare_slverr_beat >= 0 && 1023 - int'(spare_wr_index) == spare_slverr_beat / 1024 &&
            int'(spare_wr_plane) / 16 == (spare_slverr_beat % 1024) / 32) begin
          if (spare_wr_sb != '0)
            fail($sformatf("spare of plane %0d index %0d of a failed beat written for superblock %0d",
                           spare_wr_plane, spare_wr_index, spare_wr_sb));
        end else if (replay_spare.exists(key)) begin
          replay_spare_writes++;
          if (int'(spare_wr_sb) != replay_spare[key])
            fail($sformatf("spare of plane %0d index %0d written for superblock %0d, expected %0d",
                           spare_wr_plane, spare_wr_index, spare_wr_sb, replay_spare[key]));
        end
        spare_written[key] = int'(spare_wr_sb);
      end
      result_ready <= $urandom_range(0, 99) < 80;
      if (xlog_valid) fail($sformatf("translation engine logged %p", xlog));
    end
  end

  // journal, block manager and placement at the unit's ports
  always @(posedge clk) begin
    if (!rst_n) begin
      anchor_gen_ready <= 1'b0;
      anchor_gen_done <= 1'b0;
      gen_ready <= 1'b0;
      hold_end_ready <= 1'b0;
      recount_ready <= 1'b0;
      recount_done <= 1'b0;
      restore_ready <= 1'b0;
      anchor_gen_pending = 0;
      seq_head <= seq_t'(1);
    end else begin
      // anchor lists, then the new generation for the anchor
      if (anchor_load_valid) begin
        anchor_load_t e;
        if (loads_seen >= expected_loads.size()) fail("anchor load entry beyond the record's lists");
        else begin
          e = expected_loads[loads_seen];
          if (anchor_load.kind != e.kind
              || e.kind == LOAD_STATE && (anchor_load.page != e.page || anchor_load.number != e.number || anchor_load.block != e.block)
              || e.kind == LOAD_GENERATION && (anchor_load.generation != e.generation || anchor_load.page != e.page)
              || e.kind == LOAD_CHAIN && (anchor_load.sb != e.sb || anchor_load.block)
              || e.kind == LOAD_REPLACED && anchor_load.number != e.number)
            fail($sformatf("anchor load %0d is %p, expected %p", loads_seen, anchor_load, e));
        end
        if (anchor_gens != 0) fail("anchor load after the new generation");
        loads_seen++;
      end
      anchor_gen_done <= 1'b0;
      if (anchor_gen_valid && anchor_gen_ready) begin
        anchor_gens++;
        if (loads_seen != expected_loads.size()) fail($sformatf("new generation after %0d load entries", loads_seen));
        if (anchor_gen_generation != NEWEST_GEN + 1 || anchor_gen_page != end_number)
          fail($sformatf("anchor generation %0d page %0d, expected %0d and %0d", anchor_gen_generation,
                         anchor_gen_page, NEWEST_GEN + 1, end_number));
        anchor_gen_pending = 1;
        anchor_gen_delay = $urandom_range(5, 400);
      end else if (anchor_gen_pending) begin
        if (anchor_gen_delay == 0) begin
          anchor_gen_done <= 1'b1;
          anchor_gen_pending = 0;
          anchor_gen_finished = 1;
        end else anchor_gen_delay--;
      end
      anchor_gen_ready <= $urandom_range(0, 99) < 30;

      // generation start of the journal, with the restart of the checkpoint rounds
      if (gen_valid && !anchor_gen_finished) fail("generation start before the anchor holds it");
      if (gen_valid && gen_ready) begin
        gens_taken++;
        gen_taken = 1;
        if (gen.generation != NEWEST_GEN + 1 || gen.page != end_number
            || gen.slow != (no_pages ? seq_t'(1) : seq_t'(S_LOW))
            || gen.scan != (no_pages ? '0 : scan_set) || !gen.hold)
          fail($sformatf("generation start %p, expected generation %0d page %0d S_low %0d scan set %h",
                         gen, NEWEST_GEN + 1, end_number, S_LOW, scan_set));
        if (!jrestart_valid) fail("no checkpoint restart with the generation start");
      end
      if (jrestart_valid) begin
        restarts++;
        if (!(gen_valid && gen_ready)) fail("checkpoint restart outside the generation start");
        if (jrestart_oldest != first_number) fail($sformatf("restart with oldest J %0d, expected %0d", jrestart_oldest, first_number));
        // the journal pages hold no checkpoint pair, so no round lets J rise
        if (jrestart_raise != first_number) fail($sformatf("restart raises J to %0d, expected %0d", jrestart_raise, first_number));
      end
      gen_ready <= $urandom_range(0, 99) < 20;

      // records of steps 4 and 6 only after the journal has the generation
      if (xreq_valid[XC_REBUILD] && xreq_ready[XC_REBUILD] && xreq[XC_REBUILD].op == XOP_UPDATE) begin
        updates_taken++;
        if (!gen_taken) fail("UPDATE before the journal took the generation start");
        if (hold_end_seen) fail("UPDATE after the hold end was offered");
        if (recount_started) fail("UPDATE after the recount started");
        if (seq_sets != 0 && restores_seen != SUPERBLOCKS - 1) fail("UPDATE while superblocks are restored");
        check_update(xreq[XC_REBUILD]);
      end
      if (xrsp_valid[XC_REBUILD] && !recount_started) updates_answered++;

      // sequence floor before the hand-over record, restart before any superblock returns to the pool
      if (seq_set_valid) begin
        longint restart;
        longint high;
        longint floor;
        // never at or below a trusted metadata OOB on nand, torn pages included
        high = 0;
        foreach (nand_oob[p]) begin
          if (nand_oob[p].stream == STREAM_META && nand_oob[p].crc == oob_crc(nand_oob[p][95:0]) &&
              nand_status.exists(p) && nand_status[p] == CST_CLEAN && longint'(nand_oob[p].seq) > high)
            high = longint'(nand_oob[p].seq);
        end
        // slot 0 of every anchor page is read, and it counts with the 11 numbers after its own
        foreach (nand_oob[p]) begin
          ppa_t at;
          logic [15:0] entry;
          at = ppa_t'(p);
          entry = remap_entry(0, int'(at.plane));
          if (at.channel == 0 && at.die == 0 && at.plane < 2 && at.slot == 0 &&
              at.block == entry[9:0] && nand_oob[p].stream == STREAM_META &&
              (nand_oob[p].kind == KIND_ANCHOR || nand_oob[p].kind == KIND_PAD) &&
              nand_oob[p].crc == oob_crc(nand_oob[p][95:0]) && nand_status.exists(p) &&
              nand_status[p] == CST_CLEAN && longint'(nand_oob[p].seq) + 11 > high)
            high = longint'(nand_oob[p].seq) + 11;
        end
        if (floor_sets == 0 && seq_sets == 0 && anchor_gens == 0) begin
          floor_sets++;
          // and above the scan window of the last page, which the hand-over cannot wait for
          floor = high + 1;
          if (!no_pages && S_LOW + SEQ_WINDOW > floor) floor = S_LOW + SEQ_WINDOW;
          if (longint'(seq_set) != floor) fail($sformatf("sequence floor %0d, expected %0d", seq_set, floor));
          // placement takes the floor, then the hand-over record and the pages of step 4 use numbers
          seq_head <= seq_t'(longint'(seq_set) + handover_numbers);
        end else begin
          seq_sets++;
          if (floor_sets != 1) fail("sequence restart without the floor before the hand-over");
          restart = (expected_found && expected_max + 1 > head_value) ? expected_max + 1 : head_value;
          if (no_pages) restart = 0;
          if (high + 1 > restart) restart = high + 1;
          if (longint'(seq_head) > restart) restart = longint'(seq_head);
          if (longint'(seq_set) != restart) fail($sformatf("sequence restart %0d, expected %0d", seq_set, restart));
          if (updates_answered != updates_taken) fail("sequence restart with UPDATEs outstanding");
          begin
            int replayed;
            replayed = 0;
            foreach (journal[i])
              if (journal[i][63:60] != 4'hF || journal[i][59:56] == 4'(JREC_DEALLOC)) replayed++;
            if (!no_pages && updates_taken != replayed)
              fail($sformatf("sequence restart after %0d UPDATEs, replay gives %0d", updates_taken, replayed));
          end
        end
      end

      // hold end served once every record is durable, played as some time after the last answer
      if (hold_end_valid && !hold_end_seen) begin
        hold_end_seen = 1;
        hold_delay = $urandom_range(0, 2000);
        if (updates_answered != updates_taken) fail("hold end offered with UPDATEs outstanding");
        if (seq_sets != 1 || restores_seen != SUPERBLOCKS - 1) fail("hold end offered before the sequence restart and restores");
      end
      hold_end_ready <= 1'b0;
      if (hold_end_valid && hold_end_ready) hold_ended = 1;
      else if (hold_end_valid && hold_delay == 0) hold_end_ready <= 1'b1;
      else if (hold_end_valid) hold_delay--;

      // restores in superblock order
      if (restore_valid && restore_ready) begin
        sb_restore_t e;
        int sb;
        sb = restore.sb;
        if (seq_sets != 1) fail("restore before the sequence restart");
        if (sb != restores_seen + 1) fail($sformatf("restore of superblock %0d, expected %0d", sb, restores_seen + 1));
        else begin
          e = expected_restore[sb];
          if (restore.state != e.state || restore.capacity != e.capacity
              || e.state == SBS_CLOSED_NO_SUM && (!restore.no_summary || restore.stream != e.stream)
              || stamp_known[sb] && e.state == SBS_CLOSED && restore.close_stamp != e.close_stamp
              || erases_known[sb] && restore.erases != e.erases)
            fail($sformatf("restore %p, expected %p", restore, e));
        end
        restores_seen++;
      end
      restore_ready <= $urandom_range(0, 99) < 50;

      // recount: the shadow goes live once every lba has been walked
      if (recount_valid && recount_ready) begin
        if (recount_started) fail("second recount start");
        if (seq_sets != 1) fail("recount before the end of steps 4 to 6");
        recount_started = 1;
        lookups_answered = 0;
      end
      if (recount_started && xrsp_valid[XC_REBUILD]) lookups_answered++;
      recount_done <= 1'b0;
      if (recount_started && !recount_finished && lookups_answered == MAX_LBA) begin
        if (recount_delay == 0) begin
          recount_done <= 1'b1;
          recount_finished = 1;
        end else recount_delay--;
      end
      recount_ready <= $urandom_range(0, 99) < 40;

      if (rebuild_done) begin
        done_count++;
        if (!hold_ended || !recount_finished || restores_seen != SUPERBLOCKS - 1)
          fail($sformatf("done with hold end %0d, recount %0d, %0d restores", hold_ended, recount_finished, restores_seen));
      end
      if (fatal) fatal_count++;
    end
  end

  task automatic start_run();
    logs_seen = 0;
    error_logs = 0;
    fatal_logs = 0;
    error_mask = 0;
    loads_seen = 0;
    anchor_gens = 0;
    anchor_gen_finished = 0;
    gens_taken = 0;
    gen_taken = 0;
    restarts = 0;
    seq_sets = 0;
    floor_sets = 0;
    restores_seen = 0;
    updates_taken = 0;
    updates_answered = 0;
    hold_end_seen = 0;
    hold_ended = 0;
    recount_started = 0;
    recount_finished = 0;
    recount_delay = $urandom_range(0, 500);
    done_count = 0;
    fatal_count = 0;
    replay_spare_writes = 0;
    spare_written.delete();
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

  task automatic finish_run(input string name, input logic [31:0] want_mask, input bit check_table);
    longint waited;
    int mismatches;
    waited = 0;
    while (!rebuild_done && !fatal) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    while (!xlate_idle || wr_q[1].size() != 0) @(posedge clk);
    if (done_count != 1 || fatal_count != 0) fail($sformatf("%s: %0d done and %0d fatal pulses", name, done_count, fatal_count));
    if (loads_seen != expected_loads.size()) fail($sformatf("%s: %0d anchor load entries", name, loads_seen));
    if (anchor_gens != 1 || gens_taken != 1 || restarts != 1 || seq_sets != 1 || floor_sets != 1)
      fail($sformatf("%s: %0d anchor generations, %0d generation starts, %0d restarts, %0d sequence restarts, %0d floors",
                     name, anchor_gens, gens_taken, restarts, seq_sets, floor_sets));
    if (want_mask == 0 && error_logs != 0) fail($sformatf("%s: rebuild error logged with mask %h", name, error_mask));
    if (want_mask != 0 && (error_logs != 1 || (error_mask & want_mask) == 0))
      fail($sformatf("%s: %0d rebuild error entries, mask %h, expected bits %h", name, error_logs, error_mask, want_mask));
    if (fatal_logs != 0) fail($sformatf("%s: fatal logged", name));
    mismatches = 0;
    for (int l = 0; l < max_lba_n && check_table; l++) begin
      if (table_entry(l) != expected_table[l]) begin
        mismatches++;
        if (mismatches < 8) fail($sformatf("%s: lba %0d maps to %h, expected %h", name, l, table_entry(l), expected_table[l]));
      end
    end
    if (mismatches != 0) fail($sformatf("%s: %0d lbas differ", name, mismatches));

    // every grown bad and block retired record replayed into the remap and the spare table
    mismatches = 0;
    for (int sb = 0; sb < superblocks_n; sb++)
    for (int p = 0; p < NUM_PLANES; p++) begin
      logic [AXI_DATA_W-1:0] d;
      longint a;
      a = remap_base() + 2 * (NUM_PLANES * sb + p);
      d = dram.exists(a / 32) ? dram[a/32] : '0;
      if (d[8*(a%32)+:16] != final_entry(sb, p)) begin
        mismatches++;
        if (mismatches < 8) fail($sformatf("%s: remap entry of superblock %0d plane %0d is %h, expected %h",
                                           name, sb, p, d[8*(a%32)+:16], final_entry(sb, p)));
      end
    end
    if (mismatches != 0) fail($sformatf("%s: %0d remap entries differ", name, mismatches));
    foreach (replay_spare[k])
      if (!spare_written.exists(k) || spare_written[k] != replay_spare[k])
        fail($sformatf("%s: replayed spare of plane %0d index %0d not written for superblock %0d",
                       name, k / 32, k % 32, replay_spare[k]));
    $display("%s: %0d pages, %0d updates, %0d log entries, %0d restores, %0d cycles", name,
             page_records.size(), updates_taken, logs_seen, restores_seen, waited);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    channels_n = CHANNELS;
    dies_n = DIES;
    pages_n = PAGES;
    planes_n = PLANES_PER_DIE;
    slots_n = SLOTS_PER_PAGE;
    superblocks_n = SUPERBLOCKS;
    bytes_n = 4064;
    beats_n = 128;
    max_lba_n = MAX_LBA;
    slverr_pending = 0;
    spare_slverr_pending = 0;
    spare_slverr_beat = -1;
    write_slverr_pending = 0;
    no_pages = 0;
    torn_tail = 0;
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
    cfg.journal_page = JOURNAL_PAGE;
    cfg.region_handle_base = HANDLE_BASE;
    rst_n = 1'b0;
    start = 1'b0;
    if (!$value$plusargs("seed=%d", errors)) errors = 1;
    void'($urandom(errors));
    errors = 0;

    // whole rebuild, with a reset in the chain read first
    build_image(0, 4, 2500);
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    start_run();
    repeat ($urandom_range(3000, 9000)) @(posedge clk);
    do_reset();
    start_run();
    finish_run("rebuild", 0, 1);

    // back-pressure everywhere
    ready_pct = 35;
    do_reset();
    build_image(0, 3, 1200);
    start_run();
    finish_run("slow ports", 0, 1);
    ready_pct = 80;

    // an SLVERR on a scan array read is logged as an error of steps 4 to 6, and rebuild ends
    do_reset();
    build_image(0, 4, 1500);
    slverr_pending = 1;
    start_run();
    finish_run("scan array read error", 32'h10, 0);
    if (slverr_pending) fail("no scan array read met the injected error");

    // an SLVERR on a remap read of the spare table rewrite ends the rebuild in the failed state,
    // before the journal hand-over
    do_reset();
    build_image(0, 4, 1500);
    spare_slverr_pending = 1;
    start_run();
    begin
      longint waited;
      waited = 0;
      while (!fatal && !rebuild_done && waited < 2000000) begin
        @(posedge clk);
        waited++;
      end
      repeat (50) @(posedge clk);
      if (fatal_count != 1 || fatal_logs != 1 || done_count != 0 || anchor_gens != 0 || seq_sets != 0 || floor_sets != 0)
        fail($sformatf("spare table rewrite read error: %0d fatal pulses, %0d fatal entries, %0d done pulses, %0d anchor generations, %0d sequence sets",
                       fatal_count, fatal_logs, done_count, anchor_gens, seq_sets + floor_sets));
      $display("spare table rewrite read error: fatal after %0d cycles", waited);
    end
    if (spare_slverr_pending) fail("no spare table rewrite read met the injected error");
    // the failed beat belongs to that run alone, and later images may place real spares there
    spare_slverr_beat = -1;

    // a torn metadata page after the last durable page carries the highest number on nand
    do_reset();
    torn_tail = 1;
    build_image(0, 4, 1500);
    torn_tail = 0;
    start_run();
    finish_run("torn metadata page", 0, 1);
    // an SLVERR on a remap entry write of replay is an error of step 4
    do_reset();
    do begin
      build_image(0, 4, 1500);
    end while (final_remap.num() == 0);
    write_slverr_pending = 1;
    start_run();
    finish_run("remap write error", 32'h10, 1);
    if (write_slverr_pending) fail("no remap write met the injected error");

    // no page since J: steps 4 to 6 are skipped, S_low is 1 and the restart is above the anchor groups
    do_reset();
    build_image(0, 0, 0);
    no_pages = 1;
    start_run();
    finish_run("no page since J", 0, 1);
    if (updates_taken != 0) fail("no page since J: UPDATEs sent");

    // numbers taken by the anchor hand-over keep the restart above them
    do_reset();
    build_image(0, 0, 0);
    handover_numbers = 300;
    start_run();
    finish_run("counter above the groups read", 0, 1);
    handover_numbers = 12;
    no_pages = 0;

    // an anchor record that cannot be found ends in the failed state
    do_reset();
    build_image(1, 4, 1500);
    start_run();
    begin
      longint waited;
      waited = 0;
      while (!fatal && waited < 2000000) begin
        @(posedge clk);
        waited++;
      end
      repeat (50) @(posedge clk);
      if (fatal_count != 1 || fatal_logs != 1 || done_count != 0 || loads_seen != 0 || anchor_gens != 0)
        fail($sformatf("no anchor: %0d fatal pulses, %0d fatal entries, %0d done pulses, %0d loads",
                       fatal_count, fatal_logs, done_count, loads_seen));
      $display("no anchor: fatal after %0d cycles", waited);
    end

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
