// The testbench plays the metadata stream, the scheduler, placement and DRAM. It decodes every
// anchor page from the DRAM model when its slot is taken, with its own CRC-32C, and checks the
// record against the history of opens, generations and truncations that it drove.
module journal_anchor_tb;
  import mft_pkg::*;
  import mft_place_pkg::*;
  import mft_journal_ckpt_pkg::*;

  localparam int CYCLE_LIMIT = 900000;
  localparam logic [AXI_ADDR_W-1:0] REGION_BASE = 40'h22_0000_0000;
  localparam int HANDLE_BASE = 32'h4000_0000;
  localparam int JOURNAL_PAGE = 64;
  localparam int REMAP_PAGE = 900;
  localparam int PAGES = 12;
  localparam int CHANNELS = 2;
  localparam int DIES = 2;
  localparam int BLOCK_A = 1000;
  localparam int BLOCK_B = 0;

  logic clk;
  logic rst_n;
  mft_cfg_t cfg;
  logic format_valid;
  logic [JGEN_W-1:0] format_generation;
  logic load_valid;
  anchor_load_t load;
  logic gen_valid;
  logic gen_ready;
  logic [JGEN_W-1:0] gen_generation;
  jpage_t gen_page;
  logic gen_done;
  logic open_valid;
  sb_t open_sb;
  logic named_valid;
  sb_t named_sb;
  jpage_t oldest_live;
  logic trunc_hold;
  jpage_t open_page;
  logic page_valid;
  jmeta_done_t page_done;
  logic ckpt_valid;
  jmeta_done_t ckpt_done;
  logic slot_valid;
  logic slot_ready;
  stream_slot_t slot;
  logic slot_done_valid;
  stream_done_t slot_done;
  logic job_valid;
  logic job_ready;
  sched_job_t job;
  logic done_valid;
  logic done_ready;
  sched_done_t done;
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
  logic push_valid;
  logic push_ready;
  sb_t push_sb;
  logic report_valid;
  logic report_ready;
  erase_report_t report;
  logic log_valid;
  logic log_ready;
  log_entry_t log_entry;
  logic busy;
  logic anchor_fail;

  mft_journal_anchor u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_cfg               (cfg),
      .i_format_valid      (format_valid),
      .i_format_generation (format_generation),
      .i_load_valid        (load_valid),
      .i_load              (load),
      .o_fail              (anchor_fail),
      .i_gen_valid         (gen_valid),
      .o_gen_ready         (gen_ready),
      .i_gen_generation    (gen_generation),
      .i_gen_page          (gen_page),
      .o_gen_done          (gen_done),
      .i_meta_open_valid   (open_valid),
      .i_meta_open_sb      (open_sb),
      .o_named_valid       (named_valid),
      .o_named_sb          (named_sb),
      .i_trunc_hold        (trunc_hold),
      .i_oldest_live       (oldest_live),
      .i_open_page         (open_page),
      .i_page_durable_valid(page_valid),
      .i_page_durable      (page_done),
      .i_ckpt_done_valid   (ckpt_valid),
      .i_ckpt_done         (ckpt_done),
      .o_slot_valid        (slot_valid),
      .i_slot_ready        (slot_ready),
      .o_slot              (slot),
      .i_slot_done_valid   (slot_done_valid),
      .i_slot_done         (slot_done),
      .o_job_valid         (job_valid),
      .i_job_ready         (job_ready),
      .o_job               (job),
      .i_done_valid        (done_valid),
      .o_done_ready        (done_ready),
      .i_done              (done),
      .o_mem_rd_req_valid  (rd_valid),
      .i_mem_rd_req_ready  (rd_ready),
      .o_mem_rd_req        (rd_req),
      .i_mem_rd_rsp_valid  (rd_rsp_valid),
      .i_mem_rd_rsp        (rd_rsp),
      .o_mem_wr_req_valid  (wr_valid),
      .i_mem_wr_req_ready  (wr_ready),
      .o_mem_wr_req        (wr_req),
      .i_mem_wr_rsp_valid  (wr_rsp_valid),
      .i_mem_wr_rsp        (wr_rsp),
      .o_free_push_valid   (push_valid),
      .i_free_push_ready   (push_ready),
      .o_free_push         (push_sb),
      .o_report_valid      (report_valid),
      .i_report_ready      (report_ready),
      .o_report            (report),
      .o_log_valid         (log_valid),
      .i_log_ready         (log_ready),
      .o_log               (log_entry),
      .o_busy              (busy)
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

  function automatic logic [31:0] crc32c(input logic [7:0] bytes[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (bytes[n]) begin
      crc = crc ^ 32'(bytes[n]);
      for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'h82F6_3B78 : crc >> 1;
    end
    return ~crc;
  endfunction

  // environment knobs
  int ready_pct;
  int delay_max;
  int erase_fail_pct;
  bit anchor_erase_fails[2];
  bit anchor_program_fails[2];
  bit anchor_fail_once;

  // DRAM: the block remap and the anchor page
  logic [AXI_DATA_W-1:0] dram[longint];
  logic [15:0] remap[int];

  function automatic logic [15:0] remap_entry(input int sb, input int plane);
    return remap.exists(sb * 512 + plane) ? remap[sb*512+plane] : 16'(sb);
  endfunction

  function automatic longint anchor_addr(input int beat);
    return longint'(REGION_BASE) + 4096 * (JOURNAL_PAGE + ANCHOR_PAGE) + 32 * beat;
  endfunction

  // history: every opened metadata superblock in order, and what was truncated
  int opened[$];
  int first_live;
  int named_upto;
  longint stamp_of[int];
  bit own_loaded[int];
  int own_truncated;
  int gen_hist_gen[$];
  longint gen_hist_page[$];
  int gens_done;
  bit pending_gen;
  int fails;
  int fatal_logs;
  int erase_logs;
  int slots_sent;

  // newest completed record, decoded
  bit have_record;
  longint record_number;
  int record_chain[$];
  int record_gens[$];
  longint record_gen_pages[$];
  int in_flight_chain[$];
  int in_flight_gens[$];
  longint in_flight_gen_pages[$];
  longint in_flight_number;
  longint in_flight_oldest;

  // anchor blocks on NAND
  bit block_erased[2];
  int block_next_page[2];
  bit block_failed[2];
  int anchor_failures;
  int block_index_expected;
  bit erase_expected;

  // truncation
  int trunc_jobs[int];
  int trunc_expected[int];
  int truncations;
  bit erasing[int];
  bit failed_trunc[int];
  int failures;
  erase_report_t failure_q[$];
  int retirements;

  // outstanding work of the models
  sched_job_t job_q[$];
  longint job_due_q[$];
  mem_rd_req_t rd_q[$];
  longint rd_due_q[$];
  longint wr_due_q[$];
  bit wr_error_q[$];
  int write_error_pct;
  int write_errors;
  int beats_since_slot;
  int errors_since_slot;
  bit page_kept;
  stream_slot_t prog_q[$];
  longint prog_due_q[$];
  bit prog_failed_q[$];

  // metadata stream model
  bit stream_on;
  bit open_request;
  int record_plane;
  bit slot_taken;
  int current_sb;
  int next_sb_number;
  longint next_page;
  bit waiting_name;
  bit oldest_frozen;
  int records;
  int names;
  int max_listed;
  longint last_name_cycle;
  int chain_limit;

  function automatic int present_planes(input int sb);
    int n;
    n = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      for (int d = 0; d < DIES; d++) begin
        for (int p = 0; p < 4; p++) begin
          logic [15:0] e;
          e = remap_entry(sb, c * 32 + d * 4 + p);
          if (e[15:10] == 0) n++;
        end
      end
    end
    return n;
  endfunction

  task automatic decode_record(input stream_slot_t s);
    logic [7:0] bytes[$];
    logic [63:0] w[512];
    int gens;
    int chain_len;
    ppa_t p;
    for (int b = 0; b < 128; b++) begin
      if (!dram.exists(anchor_addr(b))) begin
        fail($sformatf("anchor beat %0d not written", b));
        return;
      end
      for (int i = 0; i < 4; i++) w[4*b+i] = dram[anchor_addr(b)][64*i+:64];
    end
    for (int n = 0; n < 4064; n++) bytes.push_back(w[n/8][8*(n%8)+:8]);
    if (w[508][31:0] != crc32c(bytes) || w[508][63:32] != 0) fail("anchor page CRC");
    if (w[0] != 64'h4D46_5441_4E43_0002) fail("anchor magic");
    in_flight_number = w[1][31:0];
    if (longint'(s.lba) != in_flight_number) fail("anchor slot lba is not the anchor number");
    if (have_record && in_flight_number != record_number + 1) fail("anchor number not consecutive");
    gens = w[2][38:32];
    chain_len = w[2][55:48];
    in_flight_oldest = w[3][31:0];
    if (in_flight_oldest > longint'(oldest_live)) fail("anchor names an oldest J ahead");
    in_flight_gens.delete();
    in_flight_gen_pages.delete();
    in_flight_chain.delete();
    for (int k = 0; k < gens; k++) begin
      in_flight_gens.push_back(w[4+k][63:32]);
      in_flight_gen_pages.push_back(w[4+k][31:0]);
    end
    if (gens == 0 || w[2][31:0] != w[4+gens-1][63:32]) fail("current generation");
    for (int k = 0; k < chain_len; k++) begin
      logic [15:0] place;
      place = w[68+k/4][16*(k%4)+:16];
      if (!place[15]) fail("chain place not valid");
      in_flight_chain.push_back(place[9:0]);
    end
    for (int k = gens; k < 64; k++) if (w[4+k] != 0) fail("unused generation entry not 0");
    for (int k = chain_len; k < 64; k++) if (w[68+k/4][16*(k%4)+:16] != 0) fail("unused place");
    if (w[3][63:42] != 0) fail("reserved bits of word 3 not 0");
    for (int n = 509; n < 512; n++) if (w[n] != 0) fail("page tail not 0");

    // every plane in use of every chain place whose remap entry names another block, in chain
    // and plane order; a grown bad mark counts as its block
    begin
      logic [31:0] want[$];
      int listed;
      listed = w[3][41:32];
      foreach (in_flight_chain[k]) begin
        for (int c = 0; c < CHANNELS; c++) begin
          for (int d = 0; d < DIES; d++) begin
            for (int pl = 0; pl < 4; pl++) begin
              logic [15:0] e;
              e = remap_entry(in_flight_chain[k], c * 32 + d * 4 + pl);
              if (e[15:14] == 2'b10) e = {6'd0, e[9:0]};
              if (e != 16'(in_flight_chain[k])) begin
                want.push_back({1'b1, 6'(k), 9'(c * 32 + d * 4 + pl), e});
              end
            end
          end
        end
      end
      if (listed != want.size()) begin
        fail($sformatf("%0d replaced planes listed, %0d expected", listed, want.size()));
      end
      for (int k = 0; k < 848; k++) begin
        logic [31:0] got;
        got = w[84+k/2][32*(k%2)+:32];
        if (k < want.size() ? got != want[k] : got != 0) begin
          fail($sformatf("replaced-plane entry %0d is %08x, expected %08x", k, got,
                         k < want.size() ? want[k] : 32'd0));
          break;
        end
      end
      if (listed > max_listed) max_listed = listed;
    end

    // the chain is the history of opens from the first live one, in order, less at most the
    // one superblock whose truncation is under way, and it still lists every named superblock
    begin
      int start;
      start = first_live;
      while (start < opened.size() && failed_trunc.exists(start)) start++;
      if (in_flight_chain.size() > 0 && start < opened.size() &&
          opened[start] != in_flight_chain[0]) begin
        start++;
      end
      for (int k = 0; k < in_flight_chain.size(); k++) begin
        if (start + k >= opened.size() || opened[start+k] != in_flight_chain[k]) begin
          fail($sformatf("chain place %0d holds %0d", k, in_flight_chain[k]));
          break;
        end
      end
      if (start + in_flight_chain.size() < named_upto) fail("chain drops a named superblock");
    end
    // the generations are the newest of the history
    for (int k = 0; k < gens; k++) begin
      int h;
      h = gen_hist_gen.size() - gens + k;
      if (h < 0 || gen_hist_gen[h] != in_flight_gens[k] ||
          gen_hist_page[h] != in_flight_gen_pages[k]) begin
        fail("generation list differs from the history");
        break;
      end
    end
    // no generation that can still be replayed is dropped
    if (gens < gen_hist_gen.size()) begin
      int h;
      h = gen_hist_gen.size() - gens;
      if (gen_hist_page[h] > in_flight_oldest) fail("live generation dropped");
    end

    // position on NAND
    p = ppa_t'(s.aux);
    if (p.channel != 0 || p.die != 0 || p.slot != 0) fail("anchor PPA");
    if (p.block != (p.plane == 0 ? BLOCK_A : BLOCK_B) || p.plane > 1) fail("anchor block");
    if (block_failed[p.plane[0]]) fail("anchor programmed into a failed block");
    if (!block_erased[p.plane]) fail("anchor programmed into a block not erased");
    if (p.page != block_next_page[p.plane]) fail("anchor wordlines out of order");
    if (s.handle != HANDLE_BASE + JOURNAL_PAGE + ANCHOR_PAGE) fail("anchor handle");
    if (s.stream != STREAM_META || s.kind != KIND_ANCHOR) fail("anchor slot kind");
    block_next_page[p.plane] += 3;
  endtask

  // environment outputs
  always @(negedge clk) begin
    int pick;
    if (!rst_n) begin
      slot_ready <= 1'b0;
      slot_done_valid <= 1'b0;
      job_ready <= 1'b0;
      done_valid <= 1'b0;
      rd_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      wr_ready <= 1'b0;
      wr_rsp_valid <= 1'b0;
      push_ready <= 1'b0;
      report_ready <= 1'b0;
      log_ready <= 1'b0;
      open_valid <= 1'b0;
      page_valid <= 1'b0;
      ckpt_valid <= 1'b0;
    end else begin
      slot_ready <= chance(ready_pct);
      job_ready <= chance(ready_pct);
      rd_ready <= chance(ready_pct);
      wr_ready <= chance(ready_pct);
      push_ready <= chance(ready_pct);
      report_ready <= chance(ready_pct);
      log_ready <= 1'b1;

      slot_done_valid <= 1'b0;
      if (prog_q.size() > 0 && prog_due_q[0] <= cycle) begin
        slot_done_valid <= 1'b1;
        slot_done <= '{
            stream: prog_q[0].stream,
            kind: prog_q[0].kind,
            lba: prog_q[0].lba,
            handle: prog_q[0].handle,
            aux: prog_q[0].aux,
            ppa: ppa_t'(prog_q[0].aux),
            failed: prog_failed_q[0]
        };
        void'(prog_q.pop_front());
        void'(prog_due_q.pop_front());
        void'(prog_failed_q.pop_front());
      end

      done_valid <= 1'b0;
      pick = -1;
      foreach (job_due_q[i]) if (pick < 0 && job_due_q[i] <= cycle && chance(50)) pick = i;
      if (pick >= 0) begin
        bit failed;
        if (job_q[pick].ctx[31]) begin
          failed = anchor_erase_fails[job_q[pick].ppa.plane[0]] || anchor_fail_once;
          anchor_fail_once = 1'b0;
        end else begin
          failed = chance(erase_fail_pct);
        end
        done_valid <= 1'b1;
        done <= '{
            status: failed ? CST_ERASE_FAIL : CST_CLEAN,
            bucket: '0,
            plane_mask: '0,
            oob: '0,
            ppa: job_q[pick].ppa,
            ctx: job_q[pick].ctx
        };
        if (job_q[pick].ctx[31]) begin
          if (!failed) block_erased[job_q[pick].ppa.plane] = 1'b1;
          else begin
            block_failed[job_q[pick].ppa.plane[0]] = 1'b1;
            anchor_failures++;
          end
        end else if (failed) begin
          for (int k = first_live; k < opened.size(); k++) begin
            if (opened[k] == int'(job_q[pick].ctx)) begin
              failed_trunc[k] = 1'b1;
              break;
            end
          end
          failure_q.push_back(
              '{retire: 1'b0, sb: sb_t'(job_q[pick].ctx),
              plane: {job_q[pick].ppa.channel, job_q[pick].ppa.die, job_q[pick].ppa.plane},
              erased: 1'b0});
          failures++;
        end
        job_q.delete(pick);
        job_due_q.delete(pick);
      end

      rd_rsp_valid <= 1'b0;
      pick = -1;
      foreach (rd_due_q[i]) if (pick < 0 && rd_due_q[i] <= cycle && chance(60)) pick = i;
      if (pick >= 0) begin
        logic [AXI_DATA_W-1:0] data;
        longint a;
        a = longint'(rd_q[pick].addr) - longint'(REGION_BASE) - 4096 * REMAP_PAGE;
        for (int e = 0; e < 16; e++) data[16*e+:16] = remap_entry(a / 1024, (a % 1024) / 2 + e);
        rd_rsp_valid <= 1'b1;
        rd_rsp <= '{data: data, resp: AXI_RESP_OKAY, tag: rd_q[pick].tag};
        rd_q.delete(pick);
        rd_due_q.delete(pick);
      end

      wr_rsp_valid <= 1'b0;
      if (wr_due_q.size() > 0 && wr_due_q[0] <= cycle) begin
        wr_rsp_valid <= 1'b1;
        wr_rsp <= '{resp: wr_error_q.pop_front() ? AXI_RESP_SLVERR : AXI_RESP_OKAY, tag: '0};
        void'(wr_due_q.pop_front());
      end

      // the metadata stream: pages land in the current superblock, and it moves on now and then
      open_valid <= 1'b0;
      page_valid <= 1'b0;
      ckpt_valid <= 1'b0;
      if (open_request) begin
        open_valid <= 1'b1;
        open_sb <= sb_t'(next_sb_number);
        opened.push_back(next_sb_number);
        current_sb = next_sb_number;
        next_sb_number++;
        waiting_name = 1'b1;
        open_request = 1'b0;
      end else if (stream_on && !waiting_name && current_sb >= 0) begin
        if (chance(8)) begin
          ppa_t p;
          p = '0;
          p.block = chance(20) ? 10'(1010) : 10'(current_sb);
          if (chance(70)) begin
            page_valid <= 1'b1;
            page_done  <= '{aux: 32'(next_page), ppa: p};
            stamp_of[current_sb] = next_page + 1;
            next_page++;
            open_page <= jpage_t'(next_page);
          end else begin
            ckpt_valid <= 1'b1;
            ckpt_done  <= '{aux: 32'h0, ppa: p};
            stamp_of[current_sb] = longint'(open_page) + 1;
          end
        end else if (chance(1) && opened.size() - first_live < chain_limit) begin
          open_valid <= 1'b1;
          open_sb <= sb_t'(next_sb_number);
          opened.push_back(next_sb_number);
          current_sb = next_sb_number;
          next_sb_number = next_sb_number + 1 + $urandom % 3;
          if (next_sb_number > 900) next_sb_number = 20;
          waiting_name = 1'b1;
        end
      end
      if (stream_on && !oldest_frozen && chance(10) && longint'(oldest_live) + 30 < next_page) begin
        oldest_live <= oldest_live + 1'b1;
      end
    end
  end

  // handshakes at the rising edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (job_valid && job_ready) begin
        if (job.op != NOP_ERASE || job.cls != CLS_ERASE) fail("job is not an erase");
        if (job.ctx[31]) begin
          if (job.ppa.channel != 0 || job.ppa.die != 0 || job.ppa.plane > 1) fail("anchor erase");
          if (job.ppa.block != (job.ppa.plane == 0 ? BLOCK_A : BLOCK_B)) fail("anchor erase block");
          // the block holding the newest record is erased only once the other block has failed
          if (have_record && job.ppa.plane == record_plane && !block_failed[!job.ppa.plane[0]]) begin
            fail("erase of the block holding the newest record");
          end
          if (block_failed[job.ppa.plane[0]]) fail("erase of a failed anchor block");
          block_erased[job.ppa.plane] = 1'b0;
          block_next_page[job.ppa.plane] = 0;
        end else begin
          int sb;
          logic [15:0] e;
          sb = int'(job.ctx);
          e  = remap_entry(sb, int'(job.ppa.channel) * 32 + int'(job.ppa.die) * 4 + job.ppa.plane);
          if (!erasing.exists(sb)) begin
            // DR-01: never erase a superblock that the newest anchor lists
            foreach (record_chain[k])
            if (record_chain[k] == sb) fail("erase of a listed superblock");
            foreach (in_flight_chain[k])
            if (in_flight_chain[k] == sb && slot_taken) begin
              fail("erase of a superblock in the anchor being programmed");
            end
            if (stamp_of.exists(sb) && stamp_of[sb] > longint'(oldest_live)) begin
              fail($sformatf("superblock %0d truncated with pages at or above the oldest J", sb));
            end
            if (sb == current_sb) fail("truncation of the superblock being written");
            if (own_loaded.exists(sb)) own_truncated++;
            erasing[sb] = 1'b1;
            trunc_jobs[sb] = 0;
          end
          if (e[15:10] != 0 || job.ppa.block != e[9:0])
            fail("truncation erases a block not in the remap");
          if (int'(job.ppa.channel) >= CHANNELS || int'(job.ppa.die) >= DIES)
            fail("erase out of geometry");
          trunc_jobs[sb]++;
        end
        job_q.push_back(job);
        job_due_q.push_back(cycle + 1 + longint'($urandom % delay_max));
      end

      if (rd_valid && rd_ready) begin
        rd_q.push_back(rd_req);
        rd_due_q.push_back(cycle + 2 + longint'($urandom % delay_max));
      end

      if (wr_valid && wr_ready) begin
        if (wr_req.strb != '1) fail("anchor write strobes");
        // a failed write leaves its beat corrupt, so only a page written again decodes
        wr_error_q.push_back(chance(write_error_pct));
        dram[longint'(wr_req.addr)] = wr_error_q[$] ? ~wr_req.data : wr_req.data;
        wr_due_q.push_back(cycle + 2 + longint'($urandom % delay_max));
        beats_since_slot++;
        if (wr_error_q[$]) begin
          write_errors++;
          errors_since_slot++;
        end
      end

      if (slot_valid && slot_ready) begin
        // every page is written whole, once more after each build that met a failed write
        // a record whose program failed goes again from the page already in DRAM
        if (page_kept && beats_since_slot == 0) begin
        end else if (errors_since_slot == 0 && beats_since_slot != 128) begin
          fail($sformatf("%0d anchor beats written for one record", beats_since_slot));
        end
        if (errors_since_slot != 0 && (beats_since_slot % 128 != 0 || beats_since_slot < 256)) begin
          fail($sformatf("%0d anchor beats written around a failed write", beats_since_slot));
        end
        beats_since_slot  = 0;
        errors_since_slot = 0;
        page_kept = 1'b0;
        decode_record(slot);
        slot_taken = 1'b1;
        prog_q.push_back(slot);
        prog_due_q.push_back(cycle + 3 + longint'($urandom % delay_max));
        begin
          ppa_t slot_ppa;
          slot_ppa = ppa_t'(slot.aux);
          prog_failed_q.push_back(anchor_program_fails[slot_ppa.plane[0]]);
        end
      end

      if (slot_done_valid && slot_done.failed) begin
        // a failed record confirms nothing and leaves its block for good
        block_failed[slot_done.ppa.plane[0]] = 1'b1;
        anchor_failures++;
        slot_taken = 1'b0;
        page_kept = 1'b1;
      end else if (slot_done_valid) begin
        have_record = 1'b1;
        record_number = in_flight_number;
        record_chain = in_flight_chain;
        record_gens = in_flight_gens;
        record_gen_pages = in_flight_gen_pages;
        record_plane = int'(slot_done.ppa.plane);
        slot_taken = 1'b0;
        records++;
      end

      if (named_valid) begin
        bit found;
        found = 1'b0;
        foreach (record_chain[k]) if (record_chain[k] == named_sb) found = 1'b1;
        if (!found) fail("superblock named before an anchor lists it");
        if (named_upto >= opened.size() || opened[named_upto] != named_sb)
          fail("names out of order");
        named_upto++;
        names++;
        last_name_cycle = cycle;
        if (waiting_name && named_sb == current_sb) waiting_name = 1'b0;
      end

      if (gen_done) begin
        if (record_gens.size() == 0 || record_gens[$] != gen_hist_gen[$] ||
            record_gen_pages[$] != gen_hist_page[$]) begin
          fail("generation done before an anchor records it");
        end
        if (!pending_gen) fail("generation done without a generation waiting");
        gens_done++;
        pending_gen = 1'b0;
      end

      if (anchor_fail) fails++;
      if (log_valid && log_ready) begin
        if (log_entry.code == LOG_FATAL && log_entry.source == SRC_JOURNAL) fatal_logs++;
        else if (log_entry.code == LOG_ERASE_FAIL && log_entry.source == SRC_JOURNAL) erase_logs++;
        else fail("unexpected log entry");
      end
      if (slot_valid && slot_ready) slots_sent++;

      if (push_valid && push_ready) begin
        int sb;
        sb = int'(push_sb);
        if (!erasing.exists(sb)) fail("free push without erases");
        else if (trunc_jobs[sb] != present_planes(sb)) fail("free push before every block erased");
        erasing.delete(sb);
        if (failed_trunc.exists(first_live))
          fail("superblock with a failed erase returned to the pool");
        if (opened[first_live] != sb) fail("truncation out of chain order");
        first_live++;
        truncations++;
      end

      // every failed erase is reported in completion order, and its superblock is retired to the
      // error handler after its last failure instead of entering the pool
      if (report_valid && report_ready) begin
        int sb;
        sb = int'(report.sb);
        if (!report.retire) begin
          if (failure_q.size() == 0) fail("failure report without a failed erase");
          else if (report != failure_q[0]) fail("failure report differs from the failed erase");
          else void'(failure_q.pop_front());
        end else begin
          if (!erasing.exists(sb)) fail("retirement without erases");
          else if (trunc_jobs[sb] != present_planes(sb))
            fail("retirement before every block erased");
          foreach (failure_q[k])
          if (int'(failure_q[k].sb) == sb) fail("retirement ahead of a failure");
          erasing.delete(sb);
          if (!failed_trunc.exists(first_live)) fail("retirement without a failed erase");
          if (opened[first_live] != sb) fail("retirement out of chain order");
          first_live++;
          truncations++;
          retirements++;
        end
      end
    end
  end

  task automatic reset_models();
    job_q.delete();
    job_due_q.delete();
    rd_q.delete();
    rd_due_q.delete();
    wr_due_q.delete();
    wr_error_q.delete();
    beats_since_slot  = 0;
    errors_since_slot = 0;
    prog_q.delete();
    prog_due_q.delete();
    prog_failed_q.delete();
    erasing.delete();
    failure_q.delete();
    slot_taken = 1'b0;
    page_kept = 1'b0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    stream_on = 1'b0;
    repeat (3) @(posedge clk);
    reset_models();
    #1 rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic start_format(input int generation);
    opened.delete();
    first_live = 0;
    named_upto = 0;
    stamp_of.delete();
    gen_hist_gen.delete();
    gen_hist_page.delete();
    gen_hist_gen.push_back(generation);
    gen_hist_page.push_back(0);
    have_record = 1'b0;
    record_chain.delete();
    record_gens.delete();
    current_sb = -1;
    next_page = 0;
    open_page = '0;
    oldest_live = '0;
    waiting_name = 1'b0;
    format_generation = JGEN_W'(generation);
    block_failed = '{1'b0, 1'b0};
    pending_gen = 1'b1;
    format_valid = 1'b1;
    @(negedge clk);
    format_valid = 1'b0;
  endtask

  // FORMAT ends with the generation done pulse of its first record, which lists the format's
  // generation at page 0 and no superblock
  task automatic wait_format_record();
    while (pending_gen && cycle < CYCLE_LIMIT) @(posedge clk);
    if (records == 0 || record_chain.size() != 0 || record_gens.size() != 1 ||
        record_gen_pages[0] != 0)
      fail("the first record after FORMAT is not an empty chain with one generation at page 0");
  endtask

  task automatic wait_gen(input int limit);
    longint deadline;
    deadline = cycle + limit;
    while (pending_gen && cycle < deadline) @(posedge clk);
    if (pending_gen) fail("generation not recorded within its wait");
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // an open is held once no name has come for 20,000 cycles while one is awaited
  task automatic wait_hold();
    while (!(waiting_name && cycle - last_name_cycle > 20000) && cycle < CYCLE_LIMIT) begin
      @(posedge clk);
    end
  endtask

  // With truncation frozen, the next open must wait unnamed at the limit, then be named within
  // 150,000 cycles once truncation runs again. The chain holds 64 superblocks at its limit.
  typedef enum {
    LIMIT_LIST,
    LIMIT_CHAIN
  } chain_limit_e;

  task automatic held_at_limit(input chain_limit_e limit);
    bit at_limit;
    string name;
    longint deadline;
    wait_hold();
    if (limit == LIMIT_LIST) begin
      name = "list";
      at_limit = max_listed + 4 * CHANNELS * DIES > 848;
    end else begin
      name = "chain";
      at_limit = opened.size() - first_live == 65;
    end
    if (opened.size() - named_upto != 1 || !at_limit)
      fail($sformatf("open not held at the %s limit (%0d listed, chain %0d, %0d unnamed)", name,
                     max_listed, opened.size() - first_live, opened.size() - named_upto));
    $display("held at the %s limit, %0d replaced planes listed, chain of %0d", name, max_listed,
             opened.size() - first_live - 1);

    oldest_frozen = 1'b0;
    deadline = cycle + 150000;
    while (named_upto != opened.size() && cycle < deadline) @(posedge clk);
    if (named_upto != opened.size()) fail("held open not named after truncation");
  endtask

  task automatic first_superblock();
    open_request = 1'b1;
    @(negedge clk);
    @(negedge clk);
    stream_on = 1'b1;
  endtask

  task automatic new_generation(input int generation);
    new_generation_at(generation, next_page);
  endtask

  task automatic new_generation_at(input int generation, input longint page);
    @(negedge clk);
    pending_gen = 1'b1;
    gen_valid = 1'b1;
    gen_generation = JGEN_W'(generation);
    gen_page = jpage_t'(page);
    while (!gen_ready) @(negedge clk);
    if (gen_hist_page.size() > 0 && gen_hist_page[$] == longint'(gen_page)) begin
      gen_hist_gen[$] = generation;
    end else begin
      gen_hist_gen.push_back(generation);
      gen_hist_page.push_back(longint'(gen_page));
    end
    @(negedge clk);
    gen_valid = 1'b0;
    while (pending_gen && cycle < CYCLE_LIMIT) @(posedge clk);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    trunc_hold = 1'b0;
    own_truncated = 0;
    cycle = 0;
    cfg = '0;
    cfg.channels = 5'(CHANNELS);
    cfg.dies = 4'(DIES);
    cfg.pages = 11'(PAGES);
    cfg.superblocks = 11'd1000;
    cfg.region_base = REGION_BASE;
    cfg.region_handle_base = HANDLE_BASE;
    cfg.journal_page = JOURNAL_PAGE;
    cfg.remap_page = REMAP_PAGE;
    remap[0] = 16'(BLOCK_A);
    remap[1] = 16'(BLOCK_B);
    for (int n = 0; n < 40; n++) begin
      remap[(20+$urandom%900)*512+($urandom%2)*32+($urandom%8)] = chance(50) ? 16'hFFFF :
          16'(1000 + $urandom % 24);
    end
    format_valid = 1'b0;
    load_valid = 1'b0;
    gen_valid = 1'b0;
    rst_n = 1'b0;
    ready_pct = 80;
    delay_max = 20;
    erase_fail_pct = 0;
    anchor_erase_fails = '{1'b0, 1'b0};
    anchor_program_fails = '{1'b0, 1'b0};
    anchor_fail_once = 1'b0;
    anchor_failures = 0;
    write_error_pct = 0;
    write_errors = 0;
    beats_since_slot = 0;
    errors_since_slot = 0;
    next_sb_number = 20;
    open_request = 1'b0;
    stream_on = 1'b0;
    records = 0;
    names = 0;
    max_listed = 0;
    chain_limit = 20;
    oldest_frozen = 1'b0;
    last_name_cycle = 0;
    truncations = 0;
    failures = 0;
    retirements = 0;
    gens_done = 0;
    fails = 0;
    fatal_logs = 0;
    erase_logs = 0;
    slots_sent = 0;
    do_reset();

    // after FORMAT: chain growth, names, truncation and block switches
    start_format(5);
    wait_format_record();
    first_superblock();
    wait_cycles(60000);

    // rebuild generations with backpressure and erase failures of anchor blocks
    ready_pct = 40;
    erase_fail_pct = 10;
    write_error_pct = 1;
    anchor_fail_once = 1'b1;
    new_generation(6);
    wait_cycles(40000);
    new_generation(7);
    erase_fail_pct = 0;
    write_error_pct = 0;
    ready_pct = 80;
    wait_cycles(30000);

    // reset in mid-traffic, then a load from rebuild and its new generation
    do_reset();
    begin
      int keep[$];
      for (int k = first_live; k < opened.size(); k++) keep.push_back(opened[k]);
      @(negedge clk);
      load_valid = 1'b1;
      load = '{
          kind: LOAD_STATE,
          generation: '0,
          page: jpage_t'(next_page),
          number: 32'(record_number),
          block: 1'(record_plane),
          sb: '0
      };
      @(negedge clk);
      for (int k = 0; k < gen_hist_gen.size(); k++) begin
        load = '{
            kind: LOAD_GENERATION,
            generation: JGEN_W'(gen_hist_gen[k]),
            page: jpage_t'(gen_hist_page[k]),
            number: '0,
            block: 1'b0,
            sb: '0
        };
        @(negedge clk);
      end
      // the older half of the chain comes with stamps of its own, at or below the new first page
      foreach (keep[k]) begin
        bit own;
        longint own_stamp;
        own = k < keep.size() / 2;
        own_stamp = longint'(next_page) - longint'(keep.size() - k);
        if (own_stamp < 0) own_stamp = 0;
        load = '{
            kind: LOAD_CHAIN,
            generation: '0,
            page: own ? jpage_t'(own_stamp) : '0,
            number: '0,
            block: own,
            sb: sb_t'(keep[k])
        };
        if (own) own_loaded[keep[k]] = 1'b1;
        stamp_of[keep[k]] = own ? own_stamp :
            next_page > oldest_live ? next_page : longint'(oldest_live) + 1;
        @(negedge clk);
      end
      foreach (keep[k]) begin
        for (int plane = 0; plane < 64; plane++) begin
          logic [15:0] e;
          e = remap_entry(keep[k], plane);
          if (plane % 32 < 4 * DIES && e != 16'(keep[k])) begin
            load = '{
                kind: LOAD_REPLACED,
                generation: '0,
                page: '0,
                number: {1'b1, 6'(k), 9'(plane), e},
                block: 1'b0,
                sb: '0
            };
            @(negedge clk);
          end
        end
      end
      load_valid = 1'b0;
      block_failed = '{1'b0, 1'b0};
      opened.delete();
      failed_trunc.delete();
      foreach (keep[k]) opened.push_back(keep[k]);
      first_live = 0;
      named_upto = opened.size();
      have_record = 1'b1;
      record_chain = keep;
      block_erased[record_plane] = 1'b1;
    end
    // truncation held through the rest of the rebuild, then released
    trunc_hold = 1'b1;
    new_generation(8);
    begin
      int held_truncations;
      held_truncations = truncations;
      wait_cycles(3000);
      if (truncations != held_truncations) fail("truncation while held");
    end
    trunc_hold = 1'b0;
    first_superblock();
    wait_cycles(60000);

    stream_on = 1'b0;
    wait_cycles(2000);

    // limits: a superblock joins the chain only while the replaced-plane list has room for a
    // whole row and the chain has a free place, and waits unnamed until truncation makes room
    do_reset();
    for (int sb = 300; sb < 900; sb++) begin
      for (int plane = 0; plane < 64; plane++) begin
        if (sb < 500 && plane % 32 < 4 * DIES) begin
          remap[sb*512+plane] = plane % 3 == 0 ? 16'hFFFF : 16'(1000 + plane % 24);
        end else if (remap.exists(sb * 512 + plane)) begin
          remap.delete(sb * 512 + plane);
        end
      end
    end
    start_format(10);
    wait_format_record();
    next_sb_number = 300;
    chain_limit = 80;
    oldest_frozen = 1'b1;
    first_superblock();
    held_at_limit(LIMIT_LIST);

    oldest_frozen = 1'b1;
    while (waiting_name && cycle < CYCLE_LIMIT) @(posedge clk);
    next_sb_number = 500;
    held_at_limit(LIMIT_CHAIN);
    stream_on = 1'b0;
    chain_limit = 20;
    wait_cycles(2000);

    // generations: one with the newest one's first page takes its place, and a 65th live one is
    // refused with a failure pulse and LOG_FATAL, without an assertion or a record
    oldest_frozen = 1'b1;
    stream_on = 1'b1;
    for (int g = 0; g < 63; g++) begin
      wait_cycles(300);
      new_generation(100 + g);
    end
    begin
      int records_before;
      new_generation_at(200, gen_hist_page[$]);
      if (record_gens.size() != 64 || record_gens[63] != 200) fail("generation not replaced");
      wait_cycles(300);
      stream_on = 1'b0;
      wait_cycles(3000);
      records_before = records;
      @(negedge clk);
      gen_valid = 1'b1;
      gen_generation = JGEN_W'(201);
      gen_page = jpage_t'(next_page);
      while (!gen_ready) @(negedge clk);
      @(negedge clk);
      gen_valid = 1'b0;
      wait_cycles(3000);
      if (fails != 1 || fatal_logs != 1) fail("65th generation not refused");
      if (records != records_before || pending_gen) fail("65th generation recorded");
      $display("generation list full at %0d, 65th refused", record_gens.size());
    end
    oldest_frozen = 1'b0;

    // a remap that names no anchor block on plane 0 fails FORMAT's record before any erase
    do_reset();
    remap[0] = 16'hFFFF;
    begin
      int slots_before;
      int records_before;
      slots_before = slots_sent;
      records_before = records;
      start_format(9);
      wait_cycles(3000);
      if (fails != 2 || fatal_logs != 2) fail("missing anchor block not reported");
      if (slots_sent != slots_before || records != records_before || job_q.size() != 0)
        fail("anchor written without its blocks");
      if (gens_done != 69) fail("generation done without an anchor record");
    end
    remap[0] = 16'(BLOCK_A);

    // FORMAT whose block A always fails its erase puts its record on block B
    do_reset();
    anchor_erase_fails[0] = 1'b1;
    begin
      int records_before;
      int failures_before;
      int erase_logs_before;
      records_before = records;
      failures_before = anchor_failures;
      erase_logs_before = erase_logs;
      start_format(10);
      wait_gen(20000);
      if (records != records_before + 1 || record_plane != 1)
        fail("FORMAT record not on block B after block A failed its erase");
      if (anchor_failures == failures_before || erase_logs == erase_logs_before)
        fail("failed erase of block A not seen or not logged");
    end
    anchor_erase_fails[0] = 1'b0;

    // FORMAT whose record fails its program on block A writes it again on block B
    do_reset();
    anchor_program_fails[0] = 1'b1;
    begin
      int records_before;
      int failures_before;
      records_before = records;
      failures_before = anchor_failures;
      start_format(11);
      wait_gen(20000);
      if (records != records_before + 1 || record_plane != 1)
        fail("FORMAT record not on block B after its program failed on block A");
      if (anchor_failures == failures_before) fail("failed program of block A not seen");
    end
    anchor_program_fails[0] = 1'b0;

    // a block marked grown bad in the remap is never used, so the record goes to block B
    do_reset();
    remap[0] = 16'h8000 | 16'(BLOCK_A);
    begin
      int records_before;
      records_before = records;
      start_format(12);
      wait_gen(20000);
      if (records != records_before + 1 || record_plane != 1)
        fail("FORMAT record not on block B with block A marked grown bad");
    end
    remap[0] = 16'(BLOCK_A);

    // once block B fails its program, records go on in block A alone, which is erased again
    // whenever it is full
    do_reset();
    anchor_program_fails[1] = 1'b1;
    begin
      int records_before;
      int failures_before;
      start_format(13);
      wait_gen(20000);
      records_before = records;
      failures_before = anchor_failures;
      first_superblock();
      wait_cycles(40000);
      stream_on = 1'b0;
      wait_cycles(2000);
      if (records < records_before + 8) fail("too few records with block B failed");
      if (anchor_failures != failures_before + 1 || !block_failed[1])
        fail("block B did not fail exactly once");
    end
    anchor_program_fails[1] = 1'b0;

    // with block A failing its erase and block B its program, FORMAT ends with LOG_FATAL
    do_reset();
    anchor_erase_fails[0] = 1'b1;
    anchor_program_fails[1] = 1'b1;
    begin
      int fails_before;
      int fatal_before;
      int gens_before;
      fails_before = fails;
      fatal_before = fatal_logs;
      gens_before = gens_done;
      start_format(14);
      wait_cycles(5000);
      if (fails != fails_before + 1 || fatal_logs != fatal_before + 1)
        fail("both anchor blocks failed without one failure pulse and one LOG_FATAL");
      if (gens_done != gens_before) fail("generation done with both anchor blocks failed");
      if (job_q.size() != 0 || prog_q.size() != 0) fail("anchor work after both blocks failed");
    end
    anchor_erase_fails[0] = 1'b0;
    anchor_program_fails[1] = 1'b0;

    if (cycle >= CYCLE_LIMIT) fail("cycle limit reached");
    if (truncations < 3) fail("too few truncations");
    if (failures == 0) fail("no truncation erase failed");
    if (retirements == 0) fail("no superblock was retired after a failed erase");
    if (write_errors == 0) fail("no anchor write failed");
    if (names < 5) fail("too few names");
    if (gens_done != 73) fail("a generation start was not recorded");
    if (anchor_failures < 5) fail("too few anchor block failures");
    if (named_upto != opened.size()) fail("an opened superblock was never named");
    $display("records %0d, names %0d, truncations %0d, failed %0d, retired %0d, generations %0d",
             records, names, truncations, failures, retirements, gens_done);
    $display("loaded superblocks with their own stamps truncated: %0d", own_truncated);
    if (errors != 0) $fatal(1, "journal_anchor: %0d errors", errors);
    $display("journal_anchor: passed");
    $finish;
  end

endmodule
