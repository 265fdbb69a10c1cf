// Anchor records are written by the model below as the interface specification places them: one
// wordline after another in one block, then the other block after an erase, with failed programs
// written again at the next wordline and a torn last record. The expected record is the highest
// anchor number whose slot and page check out, computed from that image alone.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module rebuild_anchor_tb;
  import mft_pkg::*;

  localparam longint CYCLE_LIMIT = 2000000;
  localparam logic [AXI_ADDR_W-1:0] REGION_BASE = 40'h00_8765_4000;
  localparam int REMAP_PAGE = 8;
  localparam int REBUILD_PAGE = 40;
  localparam int PAGES = 30;
  localparam int WORDLINES = PAGES / 3;
  localparam logic [63:0] ANCHOR_MAGIC = 64'h4D46_5441_4E43_0001;

  logic clk;
  logic rst_n;
  mft_cfg_t cfg;
  logic start;
  logic busy;
  logic dut_error;
  logic [31:0] number;
  logic [31:0] generation;
  logic [6:0] generations;
  logic [7:0] chain_length;
  jpage_t oldest_j;
  logic rd_valid;
  logic rd_ready;
  mem_rd_req_t rd_req;
  logic rd_rsp_valid;
  mem_rd_rsp_t rd_rsp;
  logic job_valid;
  logic job_ready;
  sched_job_t job;
  logic done_valid;
  logic done_ready;
  sched_done_t done;

  mft_rebuild_anchor u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_start           (start),
      .o_busy            (busy),
      .o_error           (dut_error),
      .o_number          (number),
      .o_generation      (generation),
      .o_generations     (generations),
      .o_chain_length    (chain_length),
      .o_oldest_j        (oldest_j),
      .o_mem_rd_req_valid(rd_valid),
      .i_mem_rd_req_ready(rd_ready),
      .o_mem_rd_req      (rd_req),
      .i_mem_rd_rsp_valid(rd_rsp_valid),
      .i_mem_rd_rsp      (rd_rsp),
      .o_job_valid       (job_valid),
      .i_job_ready       (job_ready),
      .o_job             (job),
      .i_done_valid      (done_valid),
      .o_done_ready      (done_ready),
      .i_done            (done)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors;
  longint cycle;
  int wordlines_n;

  // image: anchor slots by ppa, 128 beats each
  logic [AXI_DATA_W-1:0] nand_beat[longint];
  oob_t nand_oob[int unsigned];
  logic [2:0] nand_status[int unsigned];
  logic [AXI_DATA_W-1:0] dram[longint];
  int block_a;
  int block_b;
  bit present_b;
  bit expect_found;
  int expect_number;
  int unsigned expect_ppa;

  // books
  bit read_seen[int unsigned];
  int reads;
  int fetches;

  typedef struct {
    longint due;
    mem_rd_rsp_t rsp;
  } rd_pending_t;
  typedef struct {
    longint due;
    sched_done_t done;
  } job_pending_t;
  rd_pending_t rd_q[$];
  job_pending_t job_q[$];
  bit done_busy;

  task automatic fail(input string msg);
    errors++;
    if (errors < 30) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // CRC-32C bit by bit over n bytes of a byte queue
  function automatic logic [31:0] crc32c(input logic [7:0] bytes[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (bytes[b]) begin
      crc = crc ^ 32'(bytes[b]);
      for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
    end
    return ~crc;
  endfunction

  function automatic int unsigned slot_ppa(input int plane, input int block, input int wordline);
    ppa_t p;
    p = '{channel: 0, die: 0, plane: plane, block: block, page: 3 * wordline, slot: 0};
    return p;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] garbage();
    logic [AXI_DATA_W-1:0] d;
    for (int i = 0; i < AXI_DATA_W / 32; i++) d[32*i+:32] = $urandom;
    return d;
  endfunction

  // one anchor page with its OOB; torn pages keep a good OOB over a bad CRC
  task automatic write_record(input int plane, input int block, input int wordline, input int n,
                              input bit torn, input bit failed);
    logic [AXI_DATA_W-1:0] img[128];
    logic [7:0] bytes[$];
    oob_t oob;
    int unsigned key;
    key = slot_ppa(plane, block, wordline);
    for (int b = 0; b < 128; b++) img[b] = garbage();
    img[0][63:0] = ANCHOR_MAGIC;
    img[0][127:64] = {32'd0, 32'(n)};
    img[0][191:128] = {8'd0, 8'($urandom_range(0, 64)), 9'd0, 7'($urandom_range(1, 64)), 32'($urandom)};
    img[0][255:192] = {32'd0, 32'($urandom)};
    for (int b = 0; b < 31; b++) for (int i = 0; i < 32; i++) bytes.push_back(img[b][8*i+:8]);
    img[31][63:0] = {32'd0, crc32c(bytes)};
    if (torn) begin
      int tb;
      int tbit;
      tb = $urandom_range(0, 30);
      tbit = $urandom_range(0, 255);
      img[tb][tbit] = !img[tb][tbit];
    end
    for (int b = 0; b < 128; b++) nand_beat[128*longint'(key)+b] = img[b];
    oob = '0;
    oob.lba = n;
    oob.seq = $urandom;
    oob.stream = STREAM_META;
    oob.kind = KIND_ANCHOR;
    oob.crc = 0;
    for (int i = 0; i < 12; i++) bytes[i] = oob[8*i+:8];
    bytes = bytes[0:11];
    oob.crc = crc32c(bytes);
    nand_oob[key] = oob;
    nand_status[key] = failed ? CST_UNCORRECTABLE : CST_CLEAN;
  endtask

  task automatic erase_block(input int plane, input int block);
    for (int w = 0; w < wordlines_n; w++) begin
      int unsigned key;
      key = slot_ppa(plane, block, w);
      nand_oob.delete(key);
      nand_status.delete(key);
      for (int b = 0; b < 128; b++) nand_beat.delete(128 * longint'(key) + b);
    end
  endtask

  // records 1 to count: wordline after wordline, the other block after an erase when full
  task automatic build(input int count, input int fault_pct, input bit torn_last, input bit use_b);
    int blk;
    int w;
    int n;
    nand_beat.delete();
    nand_oob.delete();
    nand_status.delete();
    block_a = $urandom_range(0, 1) ? 0 : 1000 + $urandom_range(0, 23);
    block_b = 1000 + $urandom_range(0, 23);
    if (block_b == block_a) block_b = 999;
    present_b = use_b;
    expect_found = 0;
    expect_number = 0;
    blk = 0;
    w = 0;
    n = 1;
    while (n <= count) begin
      bit failed;
      bit torn;
      failed = $urandom_range(0, 99) < fault_pct;
      torn = torn_last && n == count && !failed;
      write_record(blk, (blk == 0) ? block_a : block_b, w, n, torn, failed);
      if (!failed && !torn) begin
        expect_found = 1;
        expect_number = n;
        expect_ppa = slot_ppa(blk, (blk == 0) ? block_a : block_b, w);
      end
      if (!failed) n++;
      w++;
      if (w == wordlines_n) begin
        if (!use_b) break;
        blk = 1 - blk;
        w = 0;
        erase_block(blk, (blk == 0) ? block_a : block_b);
        if (expect_found && expect_ppa[24:23] == blk) expect_found = 0;
      end
    end
    // a record the erase removed can no longer stand, so the expectation is recomputed
    expect_found = 0;
    expect_number = 0;
    foreach (nand_oob[key]) begin
      logic [7:0] bytes[$];
      logic [AXI_DATA_W-1:0] b31;
      bit good;
      if (nand_status[key] != CST_CLEAN) continue;
      if (!use_b && key[24:23] == 1) continue;
      for (int b = 0; b < 31; b++)
        for (int i = 0; i < 32; i++) bytes.push_back(nand_beat[128*longint'(key)+b][8*i+:8]);
      b31 = nand_beat[128*longint'(key)+31];
      good = nand_beat[128*longint'(key)][63:0] == ANCHOR_MAGIC
          && nand_beat[128*longint'(key)][95:64] == nand_oob[key].lba && b31[31:0] == crc32c(bytes);
      if (good && (!expect_found || int'(nand_oob[key].lba) > expect_number)) begin
        expect_found = 1;
        expect_number = nand_oob[key].lba;
        expect_ppa = key;
      end
    end
    for (int i = 0; i < 8; i++) dram[(longint'(REGION_BASE) + 4096 * REMAP_PAGE) / 32] = garbage();
    dram[(longint'(REGION_BASE) + 4096 * REMAP_PAGE) / 32][15:0] = 16'(block_a);
    dram[(longint'(REGION_BASE) + 4096 * REMAP_PAGE) / 32][31:16] = use_b ? 16'(block_b) : 16'hFFFF;
  endtask

  // memory and scheduler models
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "cycle limit reached");
    if (!rst_n) begin
      rd_rsp_valid <= 1'b0;
      done_valid <= 1'b0;
      done_busy = 0;
      rd_q.delete();
      job_q.delete();
    end else begin
      if (rd_valid && rd_ready) begin
        rd_pending_t p;
        longint beat;
        beat = longint'(rd_req.addr) / 32;
        p.due = cycle + 2 + $urandom_range(0, 150);
        p.rsp.tag = rd_req.tag;
        p.rsp.resp = AXI_RESP_OKAY;
        p.rsp.data = dram.exists(beat) ? dram[beat] : garbage();
        rd_q.push_back(p);
      end
      rd_rsp_valid <= 1'b0;
      if (rd_q.size() != 0) begin
        int pick;
        pick = $urandom_range(0, rd_q.size() - 1);
        if (rd_q[pick].due <= cycle) begin
          rd_rsp_valid <= 1'b1;
          rd_rsp <= rd_q[pick].rsp;
          rd_q.delete(pick);
        end
      end
      rd_ready <= $urandom_range(0, 99) < 70;

      if (job_valid && job_ready) begin
        job_pending_t p;
        int unsigned key;
        longint page;
        key = job.ppa;
        page = longint'(job.handle) - longint'(cfg.region_handle_base);
        if (job.op != NOP_READ || job.cls != CLS_META || job.ppa.channel != 0 || job.ppa.die != 0
            || job.ppa.slot != 0 || job.ppa.page % 3 != 0 || job.ppa.plane > 1
            || int'(job.ppa.block) != ((job.ppa.plane == 0) ? block_a : block_b)
            || page < REBUILD_PAGE + 64 || page >= REBUILD_PAGE + 72)
          fail($sformatf("anchor read malformed: %p", job));
        if (job.ppa.plane == 1 && !present_b) fail("read of an absent anchor block");
        if (page == REBUILD_PAGE + 64) begin
          fetches++;
          if (key != expect_ppa) fail($sformatf("record %h fetched, expected %h", key, expect_ppa));
        end else begin
          if (read_seen.exists(key)) fail($sformatf("wordline %h read twice", key));
          read_seen[key] = 1;
          reads++;
        end
        for (int b = 0; b < 128; b++)
          dram[(longint'(REGION_BASE) + 4096 * page) / 32 + b] =
              nand_beat.exists(128 * longint'(key) + b) ? nand_beat[128*longint'(key)+b] : '1;
        p.due = cycle + 3 + $urandom_range(0, 300);
        p.done = '0;
        p.done.ppa = job.ppa;
        p.done.ctx = job.ctx;
        p.done.status = nand_status.exists(key) ? nand_status[key] : CST_CLEAN;
        p.done.oob = nand_oob.exists(key) ? nand_oob[key] : '1;
        job_q.push_back(p);
      end
      if (done_valid && done_ready) done_busy = 0;
      if (!done_busy && job_q.size() != 0) begin
        int pick;
        pick = $urandom_range(0, job_q.size() - 1);
        if (job_q[pick].due <= cycle) begin
          done_busy = 1;
          done <= job_q[pick].done;
          job_q.delete(pick);
        end
      end
      done_valid <= done_busy;
      job_ready <= $urandom_range(0, 99) < 70;
    end
  end

  task automatic run(input string name);
    longint beat0;
    read_seen.delete();
    reads = 0;
    fetches = 0;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    @(posedge clk);
    while (busy) @(posedge clk);
    if (dut_error != !expect_found) fail($sformatf("%s: error flag %0d", name, dut_error));
    if (reads != wordlines_n * (present_b ? 2 : 1))
      fail($sformatf("%s: %0d wordlines read, expected %0d", name, reads, wordlines_n * (present_b ? 2 : 1)));
    if (expect_found) begin
      beat0 = (longint'(REGION_BASE) + 4096 * (REBUILD_PAGE + 64)) / 32;
      if (fetches != 1) fail($sformatf("%s: %0d fetches of the best record", name, fetches));
      if (int'(number) != expect_number)
        fail($sformatf("%s: anchor number %0d, expected %0d", name, number, expect_number));
      for (int b = 0; b < 128; b++)
        if (dram[beat0+b] != nand_beat[128*longint'(expect_ppa)+b])
          fail($sformatf("%s: beat %0d of buffer 0 differs from the record", name, b));
      if (generation != nand_beat[128*longint'(expect_ppa)][159:128]
          || generations != nand_beat[128*longint'(expect_ppa)][166:160]
          || chain_length != nand_beat[128*longint'(expect_ppa)][183:176]
          || oldest_j != nand_beat[128*longint'(expect_ppa)][223:192])
        fail($sformatf("%s: header words differ", name));
    end
    $display("%s: %0d wordlines read, newest good record %0d (found %0d), cycle %0d", name, reads,
             expect_number, expect_found, cycle);
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    int seed;
    errors = 0;
    cycle = 0;
    wordlines_n = WORDLINES;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    cfg.pages = PAGES;
    cfg.region_base = REGION_BASE;
    cfg.remap_page = REMAP_PAGE;
    cfg.rebuild_page = REBUILD_PAGE;
    cfg.region_handle_base = 32'h0002_0000;
    rst_n = 1'b0;
    start = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    build(7, 0, 0, 1);
    run("first block, no faults");
    do_reset();
    build(3 * WORDLINES + 3, 15, 1, 1);
    run("both blocks written over, failed programs and a torn last record");
    do_reset();
    build(WORDLINES + 4, 10, 1, 1);
    run("second block, torn last record");
    do_reset();
    build(5, 0, 1, 0);
    run("block B absent");
    do_reset();
    build(1, 0, 1, 1);
    run("only record torn");
    for (int i = 0; i < 6; i++) begin
      do_reset();
      build($urandom_range(1, 4 * WORDLINES), $urandom_range(0, 30), $urandom_range(0, 1), 1);
      run($sformatf("random %0d", i));
    end

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
