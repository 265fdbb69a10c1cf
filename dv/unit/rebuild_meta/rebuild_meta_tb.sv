// The testbench fills the blocks of a metadata chain in a NAND model with journal pages of
// several generations, checkpoint slots, pads, torn, unreadable and untrusted copies, and checks
// the journal page index, the first missing page and the checkpoint slots against its own list.
module rebuild_meta_tb;
  import mft_pkg::*;
  import mft_journal_ckpt_pkg::*;

  localparam int CYCLE_LIMIT = 2000000;
  localparam logic [AXI_ADDR_W-1:0] REGION_BASE = 40'h03_0000_0000;
  localparam int HANDLE_BASE = 32'h0020_0000;
  localparam int REBUILD_PAGE = 300;
  localparam int REMAP_PAGE = 9000;
  localparam int CHANNELS = 3;
  localparam int DIES = 6;
  localparam int PAGES = 6;
  localparam int SUPERBLOCKS = 40;
  localparam int BUFFERS = 32;

  logic clk;
  logic rst_n;
  mft_cfg_t cfg;
  logic load_valid;
  logic load_ready;
  anchor_load_t load;
  logic start;
  jpage_t oldest;
  logic done;
  logic error;
  logic lost;
  jpage_t end_page;
  seq_t seq_high;
  logic [5:0] top_place;
  logic top_valid;
  jpage_t top_page;
  logic ckpt_valid;
  logic ckpt_ready;
  ppa_t ckpt_ppa;
  lba_t ckpt_tag;
  meta_order_t ckpt_order;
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

  mft_rebuild_meta u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_load_valid      (load_valid),
      .o_load_ready      (load_ready),
      .i_load            (load),
      .i_start           (start),
      .i_oldest          (oldest),
      .o_done            (done),
      .o_error           (error),
      .o_lost            (lost),
      .o_end_page        (end_page),
      .o_seq_high        (seq_high),
      .i_top_place       (top_place),
      .o_top_valid       (top_valid),
      .o_top_page        (top_page),
      .o_ckpt_valid      (ckpt_valid),
      .i_ckpt_ready      (ckpt_ready),
      .o_ckpt_ppa        (ckpt_ppa),
      .o_ckpt_tag        (ckpt_tag),
      .o_ckpt_order      (ckpt_order),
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
  int tops_checked;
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

  function automatic oob_t make_oob(input slot_kind_e kind, input stream_e stream, input lba_t lba);
    oob_t o;
    logic [31:0] crc;
    o = '0;
    o.lba = lba;
    o.seq = seq_t'($urandom);
    o.stream = stream;
    o.kind = kind;
    crc = 32'hFFFF_FFFF;
    for (int b = 0; b < 12; b++) crc = crc_bits(crc, o[8*b+:8]);
    o.crc = ~crc;
    return o;
  endfunction

  // NAND image: what each written slot holds
  typedef struct {
    oob_t oob;
    logic [2:0] status;
    bit magic_good;
    bit data_bad;
    int unsigned page;
    int generation;
  } slot_t;

  slot_t image[int unsigned];
  logic [15:0] remap[int];
  // the remap in DRAM: firmware's, which names the superblock's own block on some planes of the
  // chain that a spare or nothing replaced since, until the anchor's entries are written over it
  logic [15:0] dram_remap[int];
  int remap_writes;
  int remap_writes_out;
  int listed;
  int channels_used;
  int dies_used;
  int pages_used;
  int chain[$];
  int gen_number[$];
  int unsigned gen_first[$];
  int unsigned j_page;

  // DRAM: beats by byte address
  logic [AXI_DATA_W-1:0] dram[longint];

  function automatic longint index_beat(input int b);
    return longint'(REGION_BASE) + 4096 * longint'(REBUILD_PAGE) + 32 * longint'(b);
  endfunction

  // a grown bad block is read as well, because it keeps the pages written before its failure
  function automatic bit present(input logic [15:0] entry);
    return entry[15:10] == 0 || entry[15:10] == 6'b100000;
  endfunction

  function automatic int place(input int sb, input int c, input int d, input int p);
    return ((sb * 16 + c) * 8 + d) * 4 + p;
  endfunction

  // slots that a chain read visits: every slot of every present block of the chain
  int unsigned free_slots[$];

  task automatic collect_slots();
    free_slots.delete();
    foreach (chain[k]) begin
      for (int c = 0; c < channels_used; c++) begin
        for (int d = 0; d < dies_used; d++) begin
          for (int p = 0; p < 4; p++) begin
            if (!present(remap[place(chain[k], c, d, p)])) continue;
            for (int pg = 0; pg < pages_used; pg++) begin
              for (int s = 0; s < 4; s++) begin
                ppa_t a;
                a = '{
                    channel: c,
                    die: d,
                    plane: p,
                    block: remap[place(chain[k], c, d, p)][9:0],
                    page: pg,
                    slot: s
                };
                free_slots.push_back(32'(a));
              end
            end
          end
        end
      end
    end
    free_slots.shuffle();
  endtask

  int unsigned last_slot;

  function automatic int unsigned take_slot();
    int unsigned a;
    if (free_slots.size() == 0) $fatal(1, "rebuild_meta: the chain is full");
    a = free_slots.pop_back();
    return a;
  endfunction

  task automatic put_journal(input int generation, input int unsigned page, input bit magic_good,
                             input logic [2:0] status, input bit crc_bad);
    slot_t s;
    int unsigned a;
    a = take_slot();
    last_slot = a;
    s.oob = make_oob(KIND_JOURNAL, STREAM_META, '1);
    if (crc_bad) s.oob.crc = ~s.oob.crc;
    s.status = status;
    s.magic_good = magic_good;
    s.data_bad = 1'b0;
    s.page = page;
    s.generation = generation;
    image[a] = s;
  endtask

  task automatic put_other(input slot_kind_e kind, input lba_t lba, input stream_e stream,
                           input bit crc_bad);
    slot_t s;
    int unsigned a;
    a = take_slot();
    s.oob = make_oob(kind, stream, lba);
    if (crc_bad) s.oob.crc = ~s.oob.crc;
    s.status = chance(5) ? CST_CORRECTED : CST_CLEAN;
    s.magic_good = 1'b1;
    s.data_bad = 1'b0;
    s.page = 0;
    s.generation = 0;
    image[a] = s;
  endtask

  // one image: a chain, a generation list and pages around the first missing number
  int unsigned end_expected;
  bit unreadable;
  bit lost_expected;

  bit single_replaced;
  bit grown_plane;

  task automatic build_image(input int chain_len, input int span);
    int first_gen;
    int unsigned base;
    image.delete();
    unreadable = chance(50);
    chain.delete();
    gen_number.delete();
    gen_first.delete();
    remap.delete();
    for (int sb = 0; sb < SUPERBLOCKS; sb++) begin
      for (int c = 0; c < channels_used; c++) begin
        for (int d = 0; d < dies_used; d++) begin
          for (int p = 0; p < 4; p++) begin
            int r;
            r = $urandom % 20;
            remap[place(sb, c, d, p)] = r == 0 ? 16'hFFFF :
                r == 1 ? 16'(984 + sb) : r == 2 ? 16'h8000 | 16'(sb) : 16'(sb);
          end
        end
      end
    end
    while (chain.size() < chain_len) begin
      int sb;
      sb = 1 + $urandom % (SUPERBLOCKS - 1);
      if (!(sb inside {chain})) chain.push_back(sb);
    end
    if (single_replaced) begin
      foreach (chain[k]) begin
        for (int c = 0; c < channels_used; c++) begin
          for (int d = 0; d < dies_used; d++) begin
            for (int p = 0; p < 4; p++) remap[place(chain[k], c, d, p)] = 16'(chain[k]);
          end
        end
      end
      remap[place(chain[0], channels_used - 1, 0, 0)] = 16'(984 + chain[0]);
    end
    if (grown_plane) begin
      foreach (chain[k]) begin
        for (int c = 0; c < channels_used; c++) begin
          for (int d = 0; d < dies_used; d++) begin
            for (int p = 0; p < 4; p++) remap[place(chain[k], c, d, p)] = 16'(chain[k]);
          end
        end
      end
      remap[place(chain[0], 0, 0, 1)] = 16'h8000 | 16'(chain[0]);
      remap[place(chain[1], 1, 2, 3)] = 16'h8000 | 16'(984 + chain[1]);
    end
    dram_remap = remap;
    foreach (chain[k]) begin
      for (int c = 0; c < channels_used; c++) begin
        for (int d = 0; d < dies_used; d++) begin
          for (int p = 0; p < 4; p++) begin
            logic [15:0] e;
            e = remap[place(chain[k], c, d, p)];
            if (e[15:14] != 2'b10 && e != 16'(chain[k]) && (single_replaced || chance(60))) begin
              dram_remap[place(chain[k], c, d, p)] = 16'(chain[k]);
            end
          end
        end
      end
    end
    collect_slots();

    // The first live pages go to the grown bad block of the oldest superblock, which failed a
    // program at page 3, so its later pages stay erased.
    if (grown_plane) begin
      int unsigned kept[$];
      int unsigned early[$];
      foreach (free_slots[i]) begin
        ppa_t a;
        a = ppa_t'(free_slots[i]);
        if (a.channel == 0 && a.die == 0 && a.plane == 1 && a.block == 10'(chain[0])) begin
          if (a.page < 3) early.push_back(free_slots[i]);
        end else begin
          kept.push_back(free_slots[i]);
        end
      end
      free_slots = {kept, early};
    end
    for (int b = 0; b < 8192; b++) dram[index_beat(b)] = {8{$urandom}};

    // three generations, J inside the first
    base = $urandom % 3 == 0 ? 32'hF000_0000 + $urandom % 64 : 100 + $urandom % 100000;
    first_gen = 10 + $urandom % 1000;
    gen_number = '{first_gen, first_gen + 1 + $urandom % 2, first_gen + 4};
    gen_first = '{base, base + 10 + $urandom % span, 0};
    gen_first[2] = gen_first[1] + ($urandom % 3 == 0 ? 0 : 5 + $urandom % span);
    j_page = base + $urandom % 10;
    end_expected = gen_first[2] + 3 + $urandom % span;
    if (chain_len == 0) begin
      end_expected = j_page;
      return;
    end

    // the live pages, each of the generation that owns its number
    for (int unsigned p = j_page; p != end_expected; p++) begin
      int k;
      k = (p - gen_first[2]) < 32'h8000_0000 ? 2 : (p - gen_first[1]) < 32'h8000_0000 ? 1 : 0;
      put_journal(gen_number[k], p, 1'b1, chance(10) ? CST_CORRECTED : CST_CLEAN, 1'b0);
      if (chance(8)) put_journal(gen_number[k], p, 1'b1, CST_UNCORRECTABLE, 1'b0);
      if (unreadable && chance(8)) begin
        put_journal(gen_number[k], p, 1'b1, CST_CLEAN, 1'b0);
        image[last_slot].data_bad = 1'b1;
      end
      if (chance(8)) put_journal(gen_number[k], p, 1'b1, CST_CLEAN, 1'b1);
    end

    // stale pages of older generations, pages below J and an unlisted generation
    for (int i = 0; i < 6; i++)
      put_journal(gen_number[0], gen_first[1] + $urandom % 8, 1'b1, CST_CLEAN, 1'b0);
    for (int i = 0; i < 6; i++)
      put_journal(gen_number[1], gen_first[2] + $urandom % 8, 1'b1, CST_CLEAN, 1'b0);
    for (int i = 0; i < 4; i++)
      put_journal(gen_number[0], base - 1 - $urandom % 50, 1'b1, CST_CLEAN, 1'b0);
    for (int unsigned p = base; p != j_page; p++)
      put_journal(gen_number[0], p, 1'b1, CST_CLEAN, 1'b0);
    for (int i = 0; i < 4; i++)
      put_journal(first_gen - 1, j_page + $urandom % span, 1'b1, CST_CLEAN, 1'b0);

    // the first missing page only in forms that must be passed over
    put_journal(gen_number[2], end_expected, 1'b0, CST_CLEAN, 1'b0);
    put_journal(gen_number[2], end_expected, 1'b1, CST_UNCORRECTABLE, 1'b0);
    put_journal(gen_number[2], end_expected, 1'b1, CST_CLEAN, 1'b1);
    if (unreadable) begin
      put_journal(gen_number[2], end_expected, 1'b1, CST_CLEAN, 1'b0);
      image[last_slot].data_bad = 1'b1;
    end

    // later pages past a hole still go into the index
    for (int unsigned p = end_expected + 1; p != end_expected + 4; p++) begin
      put_journal(gen_number[2], p, 1'b1, CST_CLEAN, 1'b0);
    end

    // checkpoint slots, pads and slots of other streams
    for (int i = 0; i < 40; i++)
      put_other(KIND_CHECKPOINT, lba_t'($urandom), STREAM_META, chance(15));
    for (int i = 0; i < 30; i++) put_other(KIND_PAD, '1, STREAM_META, 1'b0);
    for (int i = 0; i < 10; i++) put_other(KIND_JOURNAL, '1, STREAM_HOT, 1'b0);
    for (int i = 0; i < 10; i++) put_other(KIND_SUMMARY, '1, STREAM_META, 1'b0);
  endtask

  // expected index, checkpoint slots and end, from the image alone
  int unsigned expect_index[int];
  int unsigned expect_ckpt [int unsigned];

  function automatic bit trusted(input slot_t s);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int b = 0; b < 12; b++) crc = crc_bits(crc, s.oob[8*b+:8]);
    return (s.status == CST_CLEAN || s.status == CST_CORRECTED) && ~crc == s.oob.crc &&
        s.oob.stream == STREAM_META;
  endfunction

  task automatic compute_expected();
    expect_index.delete();
    expect_ckpt.delete();
    lost_expected = 1'b0;
    foreach (image[a]) begin
      slot_t s;
      s = image[a];
      if (trusted(s) && s.data_bad && s.oob.kind == KIND_JOURNAL) lost_expected = 1'b1;
      if (!trusted(s) || s.data_bad) continue;
      if (s.oob.kind == KIND_CHECKPOINT) expect_ckpt[a] = s.oob.lba;
      if (s.oob.kind != KIND_JOURNAL || !s.magic_good) continue;
      foreach (gen_number[k]) begin
        if (gen_number[k] != s.generation) continue;
        if (32'(s.page - gen_first[k]) >= 32'h8000_0000) continue;
        if (k + 1 < gen_number.size() && 32'(s.page - gen_first[k+1]) < 32'h8000_0000) continue;
        if (32'(s.page - j_page) >= 65536) continue;
        if (expect_index.exists(int'(s.page % 65536))) $fatal(1, "rebuild_meta: two live copies");
        expect_index[int'(s.page%65536)] = a;
      end
    end
  endtask

  // scheduler and DRAM models
  sched_job_t job_q[$];
  longint job_due_q[$];
  mem_rd_req_t rd_q[$];
  longint rd_due_q[$];
  logic [MEM_TAG_W-1:0] wr_tag_q[$];
  bit wr_remap_q[$];
  longint wr_due_q[$];
  int visits[int unsigned];
  bit handle_busy[int];
  bit fetches[int unsigned];
  int ready_pct;
  int job_latency;
  int oob_out;
  int oob_out_max;
  bit fault_remap;
  bit fault_write;
  int writes_answered;

  always @(negedge clk) begin
    int pick;
    if (!rst_n) begin
      job_ready <= 1'b0;
      done_valid <= 1'b0;
      rd_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      wr_ready <= 1'b0;
      wr_rsp_valid <= 1'b0;
      ckpt_ready <= 1'b0;
    end else begin
      job_ready  <= chance(ready_pct);
      rd_ready   <= chance(ready_pct);
      wr_ready   <= chance(ready_pct);
      ckpt_ready <= chance(ready_pct);

      done_valid <= 1'b0;
      pick = -1;
      foreach (job_due_q[i]) if (pick < 0 && job_due_q[i] <= cycle && chance(60)) pick = i;
      if (pick >= 0) begin
        sched_job_t j;
        sched_done_t d;
        longint page_base;
        int unsigned a;
        j = job_q[pick];
        a = 32'(j.ppa);
        d = '{status: CST_CLEAN, bucket: '0, plane_mask: '0, oob: '1, ppa: j.ppa, ctx: j.ctx};
        page_base = longint'(REGION_BASE) + 4096 * (longint'(j.handle) - HANDLE_BASE);
        if (image.exists(a)) begin
          d.status = image[a].status;
          d.oob = image[a].oob;
          // a page that does not read still leaves a whole header in its buffer
          if (j.op == NOP_READ && image[a].data_bad) d.status = CST_UNCORRECTABLE;
          if (j.op == NOP_READ_OOB) begin
          end else if (d.status == CST_UNCORRECTABLE && !image[a].data_bad) begin
            dram[page_base] = {8{$urandom}};
          end else begin
            dram[page_base] = {
              64'($urandom),
              64'($urandom),
              32'(image[a].generation),
              32'(image[a].page),
              image[a].magic_good ? JOURNAL_MAGIC : 64'h4D46_544A_4E4C_0002
            };
          end
        end else if (j.op == NOP_READ) begin
          dram[page_base] = '1;
        end
        if (j.op == NOP_READ) handle_busy.delete(int'(j.handle));
        else oob_out--;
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
        longint remap_base;
        a = longint'(rd_q[pick].addr);
        remap_base = longint'(REGION_BASE) + 4096 * longint'(REMAP_PAGE);
        rd_rsp <= '{data: '0, resp: AXI_RESP_OKAY, tag: rd_q[pick].tag};
        if (a >= remap_base && a < remap_base + 1024 * SUPERBLOCKS) begin
          int sb;
          int c;
          int h;
          sb = (a - remap_base) / 1024;
          c  = ((a - remap_base) % 1024) / 64;
          h  = ((a - remap_base) % 64) / 32;
          for (int e = 0; e < 16; e++) begin
            data[16*e+:16] = (c < channels_used && 4 * h + e / 4 < dies_used) ?
                dram_remap[place(sb, c, 4*h+e/4, e%4)] : 16'hFFFF;
          end
        end else begin
          data = dram.exists(a) ? dram[a] : {8{32'hDEAD_BEEF}};
        end
        rd_rsp_valid <= 1'b1;
        rd_rsp.data  <= data;
        if (fault_remap && a >= remap_base && a < remap_base + 1024 * SUPERBLOCKS) begin
          rd_rsp.resp <= AXI_RESP_SLVERR;
          fault_remap = 1'b0;
        end
        rd_q.delete(pick);
        rd_due_q.delete(pick);
      end

      wr_rsp_valid <= 1'b0;
      pick = -1;
      foreach (wr_due_q[i]) if (pick < 0 && wr_due_q[i] <= cycle && chance(50)) pick = i;
      if (pick >= 0) begin
        wr_rsp_valid <= 1'b1;
        wr_rsp <= '{resp: AXI_RESP_OKAY, tag: wr_tag_q[pick]};
        writes_answered++;
        if (fault_write && writes_answered > 8200) begin
          wr_rsp.resp <= AXI_RESP_SLVERR;
          fault_write = 1'b0;
        end
        if (wr_remap_q[pick]) remap_writes_out--;
        wr_tag_q.delete(pick);
        wr_due_q.delete(pick);
        wr_remap_q.delete(pick);
      end
    end
  end

  int unsigned ckpt_seen[int unsigned];
  function automatic int place_for(input ppa_t a);
    foreach (chain[k]) begin
      logic [15:0] entry;
      entry = remap[place(chain[k], a.channel, a.die, a.plane)];
      if (present(entry) && entry[9:0] == a.block) return k;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "rebuild_meta: cycle limit reached");
    if (rst_n) begin
      if (job_valid && job_ready) begin
        int unsigned a;
        a = 32'(job.ppa);
        if (job.cls != CLS_META) fail("chain job is not of class metadata");
        if (job.ctx[31:30] != 2'b11) fail("chain job context");
        if (job.op == NOP_READ_OOB) begin
          if (visits.exists(a)) visits[a]++;
          else visits[a] = 1;
          oob_out++;
          if (oob_out > oob_out_max) oob_out_max = oob_out;
          if (oob_out > 512) fail("more than 512 READ_OOB jobs outstanding");
        end else if (job.op == NOP_READ) begin
          if (!image.exists(a) || !trusted(image[a]) || image[a].oob.kind != KIND_JOURNAL) begin
            fail($sformatf("READ of slot %08h, which is no trusted journal slot", a));
          end
          if (fetches.exists(a)) fail($sformatf("journal slot %08h fetched twice", a));
          fetches[a] = 1;
          if (job.handle < HANDLE_BASE + REBUILD_PAGE + 72 ||
              job.handle >= HANDLE_BASE + REBUILD_PAGE + 72 + BUFFERS) begin
            fail($sformatf("read buffer handle %0h", job.handle));
          end
          if (handle_busy.exists(int'(job.handle))) fail("read buffer given to two reads");
          handle_busy[int'(job.handle)] = 1'b1;
        end else begin
          fail("chain job is not a read");
        end
        job_q.push_back(job);
        job_due_q.push_back(cycle + 2 + $urandom % job_latency);
      end
      if (rd_valid && rd_ready) begin
        longint remap_base;
        remap_base = longint'(REGION_BASE) + 4096 * longint'(REMAP_PAGE);
        if (longint'(rd_req.addr) >= remap_base &&
            longint'(rd_req.addr) < remap_base + 1024 * SUPERBLOCKS) begin
          if (remap_writes_out != 0) fail("remap read before the replaced planes are written");
          if (remap_writes != listed) begin
            fail($sformatf("remap read after %0d of %0d replaced planes", remap_writes, listed));
          end
        end
        rd_q.push_back(rd_req);
        rd_due_q.push_back(cycle + 2 + $urandom % 50);
      end
      if (wr_valid && wr_ready) begin
        longint a;
        longint remap_base;
        a = longint'(wr_req.addr);
        remap_base = longint'(REGION_BASE) + 4096 * longint'(REMAP_PAGE);
        wr_remap_q.push_back(a >= remap_base && a < remap_base + 1024 * SUPERBLOCKS);
        if (wr_remap_q[$]) begin
          int sb;
          int c;
          int h;
          int lane;
          sb = (a - remap_base) / 1024;
          c = ((a - remap_base) % 1024) / 64;
          h = ((a - remap_base) % 64) / 32;
          lane = -1;
          for (int e = 0; e < 16; e++) if (wr_req.strb[2*e+:2] == 2'b11) lane = e;
          if (a % 32 != 0 || lane < 0 || wr_req.strb != AXI_STRB_W'(2'b11) << (2 * lane)) begin
            fail("remap write is not one entry");
          end else begin
            logic [15:0] want;
            want = remap[place(sb, c, 4 * h + lane / 4, lane % 4)];
            if (!(sb inside {chain})) fail($sformatf("remap write to superblock %0d", sb));
            if (want[15:14] == 2'b10) want = {6'd0, want[9:0]};
            if (wr_req.data[16*lane+:16] != want) fail("remap write of another entry");
            dram_remap[place(sb, c, 4*h+lane/4, lane%4)] = wr_req.data[16*lane+:16];
          end
          remap_writes++;
          remap_writes_out++;
        end else if (a < index_beat(0) || a >= index_beat(8192) || a % 32 != 0) begin
          fail($sformatf("write outside the page index at %0h", a));
        end else begin
          logic [AXI_DATA_W-1:0] beat;
          beat = dram.exists(a) ? dram[a] : '0;
          for (int b = 0; b < AXI_STRB_W; b++)
          if (wr_req.strb[b]) beat[8*b+:8] = wr_req.data[8*b+:8];
          dram[a] = beat;
        end
        wr_tag_q.push_back(wr_req.tag);
        wr_due_q.push_back(cycle + 2 + $urandom % 50);
      end
      if (ckpt_valid && ckpt_ready) begin
        int unsigned a;
        a = 32'(ckpt_ppa);
        if (ckpt_seen.exists(a)) fail("checkpoint slot given twice");
        ckpt_seen[a] = ckpt_tag;
        if (ckpt_order.place != 6'(place_for(
                ckpt_ppa
            )) || ckpt_order.wordline != 10'(ckpt_ppa.page / 3) || ckpt_order.page != ckpt_ppa.page
                || ckpt_order.die != ckpt_ppa.die || ckpt_order.channel != ckpt_ppa.channel ||
                ckpt_order.plane != ckpt_ppa.plane || ckpt_order.slot != ckpt_ppa.slot) begin
          fail("checkpoint slot order fields");
        end
      end
    end
  end

  // the anchor's lists, with gaps between entries
  task automatic send_lists();
    anchor_load_t entries[$];
    anchor_load_t e;
    e = '0;
    e.kind = LOAD_STATE;
    entries.push_back(e);
    foreach (gen_number[k]) begin
      e = '0;
      e.kind = LOAD_GENERATION;
      e.generation = 32'(gen_number[k]);
      e.page = 32'(gen_first[k]);
      entries.push_back(e);
    end
    foreach (chain[k]) begin
      e = '0;
      e.kind = LOAD_CHAIN;
      e.sb = sb_t'(chain[k]);
      entries.push_back(e);
    end
    listed = 0;
    remap_writes = 0;
    remap_writes_out = 0;
    foreach (chain[k]) begin
      for (int c = 0; c < channels_used; c++) begin
        for (int d = 0; d < dies_used; d++) begin
          for (int p = 0; p < 4; p++) begin
            logic [15:0] v;
            v = remap[place(chain[k], c, d, p)];
            if (v[15:14] == 2'b10) v = {6'd0, v[9:0]};
            if (v != 16'(chain[k])) begin
              e = '0;
              e.kind = LOAD_REPLACED;
              e.number = {1'b1, 6'(k), 9'(c * 32 + d * 4 + p), v};
              entries.push_back(e);
              listed++;
            end
          end
        end
      end
    end
    foreach (entries[i]) begin
      while (chance(30)) @(negedge clk);
      load_valid = 1'b1;
      load = entries[i];
      @(posedge clk);
      while (!load_ready) @(posedge clk);
      @(negedge clk);
      load_valid = 1'b0;
    end
  endtask

  bit fault_expected;

  task automatic run(input string name, input bit cut);
    longint t0;
    longint cut_at;
    longint seq_expected;
    int errors_before;
    errors_before = errors;
    ckpt_seen.delete();
    visits.delete();
    handle_busy.delete();
    fetches.delete();
    compute_expected();
    send_lists();
    // half the runs start in the cycle after the last entry was taken, as rebuild does
    if (!single_replaced && chance(50)) @(negedge clk);
    start  = 1'b1;
    oldest = j_page;
    @(negedge clk);
    start = 1'b0;
    t0 = cycle;
    cut_at = t0 + 9000 + $urandom % 3000;
    while (!done && cycle < t0 + 600000) begin
      @(negedge clk);
      if (cut && cycle >= cut_at) return;
    end
    if (!done) begin
      fail($sformatf("%s: chain read did not end", name));
      return;
    end
    if (fault_remap || fault_write) fail($sformatf("%s: the error was never given", name));
    if (fault_expected) begin
      if (!error) fail($sformatf("%s: SLVERR answer not reported", name));
      $display("%s: error reported after %0d cycles", name, cycle - t0);
      return;
    end
    if (error) fail($sformatf("%s: error reported", name));
    if (lost != lost_expected) begin
      fail($sformatf("%s: lost page flag %0b, expected %0b", name, lost, lost_expected));
    end
    if (end_page != end_expected) begin
      fail($sformatf("%s: first missing page %0d, expected %0d", name, end_page, end_expected));
    end

    // every present slot of the chain read once, and nothing else
    seq_expected = 0;
    foreach (chain[k]) begin
      for (int c = 0; c < channels_used; c++) begin
        for (int d = 0; d < dies_used; d++) begin
          for (int p = 0; p < 4; p++) begin
            if (!present(remap[place(chain[k], c, d, p)])) continue;
            for (int pg = 0; pg < pages_used; pg++) begin
              for (int s = 0; s < 4; s++) begin
                ppa_t a;
                a = '{
                    channel: c,
                    die: d,
                    plane: p,
                    block: remap[place(chain[k], c, d, p)][9:0],
                    page: pg,
                    slot: s
                };
                if (image.exists(32'(a)) && trusted(image[32'(a)]) &&
                    longint'(image[32'(a)].oob.seq) > seq_expected)
                  seq_expected = longint'(image[32'(a)].oob.seq);
                if (!visits.exists(32'(a)) || visits[32'(a)] != 1) begin
                  fail($sformatf(
                       "%s: slot %08h read %0d times",
                       name,
                       32'(a),
                       visits.exists(
                           32'(a)
                       ) ? visits[32'(a)] : 0
                       ));
                end
                visits.delete(32'(a));
              end
            end
          end
        end
      end
    end
    if (visits.size() != 0) fail($sformatf("%s: %0d reads outside the chain", name, visits.size()));
    if (longint'(seq_high) != seq_expected)
      fail($sformatf("%s: highest metadata number %0d, expected %0d", name, seq_high, seq_expected));

    foreach (image[a]) begin
      if (trusted(image[a]) && image[a].oob.kind == KIND_JOURNAL && !fetches.exists(a)) begin
        fail($sformatf("%s: journal slot %08h never fetched", name, a));
      end
    end

    // the index holds exactly the live pages
    for (int b = 0; b < 8192; b++) begin
      logic [AXI_DATA_W-1:0] beat;
      beat = dram.exists(index_beat(b)) ? dram[index_beat(b)] : 'x;
      for (int l = 0; l < 8; l++) begin
        int unsigned want;
        want = expect_index.exists(8 * b + l) ? expect_index[8*b+l] : 32'hFFFF_FFFF;
        if (beat[32*l+:32] !== want) begin
          fail($sformatf(
               "%s: index entry %0d is %08h, expected %08h", name, 8 * b + l, beat[32*l+:32], want
               ));
        end
      end
    end

    // checkpoint slots
    if (ckpt_seen.size() != expect_ckpt.size()) begin
      fail($sformatf(
           "%s: %0d checkpoint slots, expected %0d", name, ckpt_seen.size(), expect_ckpt.size()));
    end
    foreach (expect_ckpt[a]) begin
      if (!ckpt_seen.exists(a) || ckpt_seen[a] != expect_ckpt[a]) begin
        fail($sformatf("%s: checkpoint slot %08h missing or with a wrong tag", name, a));
      end
    end
    // highest indexed page of each chain place
    foreach (chain[k]) begin
      bit seen_expected;
      int unsigned top_expected;
      seen_expected = 1'b0;
      top_expected  = 0;
      foreach (expect_index[i]) begin
        slot_t slot_image;
        slot_image = image[expect_index[i]];
        if (place_for(ppa_t'(expect_index[i])) != k) continue;
        if (!seen_expected || slot_image.page > top_expected) top_expected = slot_image.page;
        seen_expected = 1'b1;
      end
      top_place = 6'(k);
      #1;
      if (top_valid != seen_expected || seen_expected && top_page != top_expected) begin
        fail($sformatf("%s: place %0d top page %0d (valid %0b), expected %0d (valid %0b)", name, k,
                       top_page, top_valid, top_expected, seen_expected));
      end
      if (seen_expected) tops_checked++;
    end

    if (job_latency > 1000 && oob_out_max != 512) begin
      fail($sformatf("%s: at most %0d READ_OOB jobs outstanding, expected 512", name, oob_out_max));
    end
    if (grown_plane) begin
      int on_grown;
      on_grown = 0;
      foreach (image[a]) begin
        ppa_t p;
        p = ppa_t'(a);
        if (p.channel == 0 && p.die == 0 && p.plane == 1 && p.block == 10'(chain[0]) &&
            trusted(image[a]) && image[a].oob.kind == KIND_JOURNAL) begin
          on_grown++;
        end
      end
      if (on_grown == 0) fail($sformatf("%s: no journal page on the grown bad block", name));
      $display("%s: %0d journal slots on the grown bad block", name, on_grown);
    end
    $display("%s: %0d pages indexed, end %0d, %0d checkpoint slots, lost %0b, %0d cycles, %0d errors",
             name, expect_index.size(), end_page, ckpt_seen.size(), lost, cycle - t0,
             errors - errors_before);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    tops_checked = 0;
    top_place = '0;
    cycle = 0;
    start = 1'b0;
    load_valid = 1'b0;
    load = '0;
    oldest = '0;
    ready_pct = 80;
    cfg = '0;
    channels_used = CHANNELS;
    dies_used = DIES;
    pages_used = PAGES;
    cfg.channels = 5'(CHANNELS);
    cfg.dies = 4'(DIES);
    cfg.pages = 11'(PAGES);
    cfg.superblocks = 11'(SUPERBLOCKS);
    cfg.region_base = REGION_BASE;
    cfg.region_handle_base = HANDLE_BASE;
    cfg.rebuild_page = REBUILD_PAGE;
    cfg.remap_page = REMAP_PAGE;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // three fixed cases, three random ones, an empty chain, a reset in a read, then a remap read
    // and an index write answered SLVERR, a clean read after them, a chain with one replaced
    // plane, whose only entry is loaded just before the start, and a chain with grown bad planes
    for (int t = 0; t < 14; t++) begin
      int chain_len;
      int span;
      string name;
      chain_len = t < 2 ? 3 + 2 * t : t == 5 ? 0 : t == 13 ? 3 : 1 + $urandom % 6;
      span = t == 5 ? 1 : 20 + $urandom % 100;
      ready_pct = t == 1 ? 40 : t == 2 ? 95 : 80;
      job_latency = t == 3 ? 4000 : 60;
      oob_out = 0;
      oob_out_max = 0;
      name = t == 5 ? "empty chain" :
          t == 6 ? "cut" : t == 7 ? "after reset" : $sformatf("case %0d", t);
      if (t == 9 || t == 10) name = t == 9 ? "remap error" : "write error";
      if (t == 12) name = "one replaced plane";
      if (t == 13) name = "grown bad planes";
      single_replaced = t == 12;
      grown_plane = t == 13;
      fault_remap = t == 9;
      fault_write = t == 10;
      fault_expected = t == 9 || t == 10;
      writes_answered = 0;
      if (t != 7) build_image(chain_len, span);
      run(name, t == 6);
      if (t == 6) begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        job_q.delete();
        job_due_q.delete();
        rd_q.delete();
        rd_due_q.delete();
        wr_tag_q.delete();
        wr_due_q.delete();
        wr_remap_q.delete();
        rst_n = 1'b1;
      end
    end

    if (tops_checked == 0) fail("no chain place held an indexed page");
    if (errors != 0) $fatal(1, "rebuild_meta: %0d errors", errors);
    $display("rebuild_meta: passed");
    $finish;
  end

endmodule
