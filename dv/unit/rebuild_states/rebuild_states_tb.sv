// Snapshot entries, superblock records and the block remap come from the model below, which keeps
// its own table of superblock states and derives each restored entry and capacity from it.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module rebuild_states_tb;
  import mft_pkg::*;

  localparam longint CYCLE_LIMIT = 1000000;
  localparam logic [AXI_ADDR_W-1:0] REGION_BASE = 40'h00_4321_0000;
  localparam int REMAP_PAGE = 12;
  localparam int CHANNELS = 3;
  localparam int DIES = 6;
  localparam int PAGES = 12;
  localparam int SUPERBLOCKS = 40;

  logic clk;
  logic rst_n;
  mft_cfg_t cfg;
  logic start;
  logic cleared;
  logic count;
  logic finish;
  logic busy;
  logic dut_error;
  logic snap_valid;
  logic snap_ready;
  sb_t snap_sb;
  logic [127:0] snap;
  logic event_valid;
  logic event_ready;
  logic [63:0] event_rec;
  seq_t event_base;
  logic event_chain;
  logic rd_valid;
  logic rd_ready;
  mem_rd_req_t rd_req;
  logic rd_rsp_valid;
  mem_rd_rsp_t rd_rsp;
  logic restore_valid;
  logic restore_ready;
  sb_restore_t restore;

  mft_rebuild_states u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_start           (start),
      .o_cleared         (cleared),
      .i_count           (count),
      .i_finish          (finish),
      .o_busy            (busy),
      .o_error           (dut_error),
      .i_snap_valid      (snap_valid),
      .o_snap_ready      (snap_ready),
      .i_snap_sb         (snap_sb),
      .i_snap            (snap),
      .i_event_valid     (event_valid),
      .o_event_ready     (event_ready),
      .i_event           (event_rec),
      .i_event_base      (event_base),
      .i_event_chain     (event_chain),
      .o_mem_rd_req_valid(rd_valid),
      .i_mem_rd_req_ready(rd_ready),
      .o_mem_rd_req      (rd_req),
      .i_mem_rd_rsp_valid(rd_rsp_valid),
      .i_mem_rd_rsp      (rd_rsp),
      .o_restore_valid   (restore_valid),
      .i_restore_ready   (restore_ready),
      .o_restore         (restore)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors;
  longint cycle;
  logic [AXI_DATA_W-1:0] dram[longint];
  logic [15:0] remap[int];

  // model table
  bit m_known[SUPERBLOCKS];
  int m_state[SUPERBLOCKS];
  int m_stream[SUPERBLOCKS];
  bit m_nosum[SUPERBLOCKS];
  int m_erases[SUPERBLOCKS];
  seq_t m_close[SUPERBLOCKS];
  bit m_chain[SUPERBLOCKS];
  int next_sb;
  int restored;

  typedef struct {
    longint due;
    mem_rd_rsp_t rsp;
  } rd_pending_t;
  rd_pending_t rd_q[$];
  sb_t snap_sb_q[$];
  logic [127:0] snap_q[$];
  logic [63:0] event_q[$];
  seq_t base_q[$];
  bit chain_q[$];

  task automatic fail(input string msg);
    errors++;
    if (errors < 30) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  function automatic int capacity(input int sb);
    int planes;
    planes = 0;
    for (int c = 0; c < CHANNELS; c++)
    for (int d = 0; d < DIES; d++)
    for (int p = 0; p < PLANES_PER_DIE; p++)
      if (remap[sb*NUM_PLANES+(c*DIES_PER_CHANNEL+d)*PLANES_PER_DIE+p][15:10] == 0) planes++;
    return planes * (PAGES - 3) * 4;
  endfunction

  // memory model with random latency and order, restore port with random ready
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "cycle limit reached");
    if (!rst_n) begin
      rd_rsp_valid <= 1'b0;
      snap_valid <= 1'b0;
      event_valid <= 1'b0;
      rd_q.delete();
    end else begin
      if (rd_valid && rd_ready) begin
        rd_pending_t p;
        longint beat;
        beat = longint'(rd_req.addr) / 32;
        if (longint'(rd_req.addr) < longint'(REGION_BASE) + 4096 * REMAP_PAGE + 1024
            || longint'(rd_req.addr) >= longint'(REGION_BASE) + 4096 * REMAP_PAGE + 1024 * SUPERBLOCKS)
          fail($sformatf("remap read outside superblocks 1 and up: %h", rd_req.addr));
        p.due = cycle + 2 + $urandom_range(0, 150);
        p.rsp.tag = rd_req.tag;
        p.rsp.resp = AXI_RESP_OKAY;
        p.rsp.data = dram[beat];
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

      if (restore_valid && restore_ready) begin
        int sb;
        int want_state;
        int want_stream;
        bit want_nosum;
        int want_erases;
        sb = int'(restore.sb);
        restored++;
        if (sb != next_sb) fail($sformatf("restore of superblock %0d, expected %0d", sb, next_sb));
        want_stream = m_stream[sb];
        want_nosum = m_nosum[sb];
        want_state = m_state[sb];
        want_erases = m_erases[sb];
        // an unknown superblock was erased once by FORMAT, unless it has no block
        if (!m_known[sb]) begin
          want_state = (capacity(sb) == 0) ? SBS_RESERVED : SBS_FREE;
          want_erases = (capacity(sb) == 0) ? 0 : 1;
          want_stream = 0;
          want_nosum = 0;
        end else if (m_chain[sb]) begin
          want_state = SBS_CLOSED_NO_SUM;
          want_stream = STREAM_META;
          want_nosum = 1;
        end else if (capacity(sb) == 0) begin
          // no block left, so nothing may return it to the pool
          want_state = SBS_RESERVED;
        end else if (m_stream[sb] == STREAM_META && m_state[sb] != SBS_FREE) begin
          // truncated before its erase, so the collector must erase it
          want_state = SBS_CLOSED_NO_SUM;
          want_stream = STREAM_RELOC;
          want_nosum = 1;
        end else if (m_state[sb] == SBS_OPEN || m_state[sb] == SBS_ERASING) begin
          want_state = SBS_CLOSED_NO_SUM;
          want_nosum = 1;
        end else if (m_state[sb] == SBS_VICTIM) begin
          want_state = m_nosum[sb] ? SBS_CLOSED_NO_SUM : SBS_CLOSED;
        end else if (m_state[sb] == SBS_RESERVED && capacity(sb) != 0) begin
          // a retired superblock goes back to the collector, which erases it again
          want_state = SBS_CLOSED_NO_SUM;
          want_nosum = 1;
        end
        if (int'(restore.state) != want_state || int'(restore.capacity) != capacity(sb)
            || int'(restore.erases) != want_erases
            || (m_known[sb] && restore.close_stamp != m_close[sb]) || int'(restore.stream) != want_stream
            || restore.no_summary != want_nosum)
          fail($sformatf("superblock %0d restored as state %0d stream %0d nosum %0d erases %0d capacity %0d close %h, expected %0d %0d %0d %0d %0d %h (known %0d)",
                         sb, restore.state, restore.stream, restore.no_summary, restore.erases,
                         restore.capacity, restore.close_stamp, want_state, want_stream, want_nosum,
                         want_erases, capacity(sb), m_close[sb], m_known[sb]));
        next_sb++;
      end
      restore_ready <= $urandom_range(0, 99) < 60;

      // snapshot entries, then records, presented from their queues
      if (snap_valid && snap_ready) begin
        apply_snap(snap_sb_q[0], snap_q[0]);
        void'(snap_sb_q.pop_front());
        void'(snap_q.pop_front());
      end
      if (event_valid && event_ready) begin
        apply_event(event_q[0], base_q[0], chain_q[0]);
        void'(event_q.pop_front());
        void'(base_q.pop_front());
        void'(chain_q.pop_front());
      end
      if (snap_q.size() != 0) begin
        snap_valid <= 1'b1;
        snap_sb <= snap_sb_q[0];
        snap <= snap_q[0];
      end else begin
        snap_valid <= 1'b0;
      end
      if (snap_q.size() == 0 && event_q.size() != 0) begin
        event_valid <= 1'b1;
        event_rec <= event_q[0];
        event_base <= base_q[0];
        event_chain <= chain_q[0];
      end else begin
        event_valid <= 1'b0;
      end
    end
  end

  task automatic build_remap();
    remap.delete();
    for (int sb = 1; sb < SUPERBLOCKS; sb++) begin
      int absent_pct;
      absent_pct = (sb % 9 == 0) ? 100 : $urandom_range(0, 30);
      for (int p = 0; p < NUM_PLANES; p++) begin
        remap[sb*NUM_PLANES+p] = ($urandom_range(0, 99) < absent_pct) ?
            (($urandom_range(0, 1) == 1) ? 16'hFFFF : 16'h0800) : 16'(sb);
        // a grown bad block is left out of the capacity
        if ($urandom_range(0, 99) < 3) remap[sb*NUM_PLANES+p] = 16'h8000 | 16'(sb);
      end
      for (int b = 0; b < 32; b++) begin
        logic [AXI_DATA_W-1:0] d;
        for (int i = 0; i < 16; i++) d[16*i+:16] = remap[sb*NUM_PLANES+16*b+i];
        dram[(longint'(REGION_BASE) + 4096 * REMAP_PAGE + 1024 * sb) / 32 + b] = d;
      end
    end
  endtask

  function automatic void apply_snap(input sb_t sb_in, input logic [127:0] e);
    int sb;
    sb = int'(sb_in);
    m_known[sb] = 1;
    m_state[sb] = e[2:0];
    m_stream[sb] = e[4:3];
    m_nosum[sb] = e[5];
    m_erases[sb] = e[25:6];
    m_close[sb] = e[127:80];
  endfunction

  function automatic void apply_event(input logic [63:0] r, input seq_t base, input bit chain);
    int kind;
    int sb;
    kind = r[59:56];
    sb = (kind == JREC_OPEN) ? r[55:46] : (kind == JREC_ERASE || kind == JREC_GROWN_BAD
        || kind == JREC_RETIRED) ? r[29:20] : r[9:0];
    // a retirement of the whole superblock (plane 0x1FF) keeps it out of the pool
    if (kind == JREC_RETIRED && r[18:10] == 9'h1FF) begin
      m_known[sb] = 1;
      m_state[sb] = SBS_RESERVED;
    end
    if (kind == JREC_OPEN || kind == JREC_CLOSE || kind == JREC_ERASE || kind == JREC_PARKED) begin
      m_known[sb] = 1;
      if (chain) m_chain[sb] = 1;
      case (kind)
        JREC_OPEN: begin
          m_state[sb] = SBS_OPEN;
          m_stream[sb] = r[45:44];
          m_nosum[sb] = 0;
        end
        JREC_CLOSE: begin
          m_state[sb] = SBS_CLOSED;
          m_close[sb] = base;
        end
        JREC_ERASE: begin
          m_state[sb] = SBS_FREE;
          m_erases[sb] = r[19:0];
        end
        default: m_state[sb] = SBS_PARKED;
      endcase
    end
  endfunction

  task automatic queue_snap(input int sb);
    logic [127:0] e;
    e = {$urandom, $urandom, $urandom, $urandom};
    e[31:26] = 0;
    snap_sb_q.push_back(sb_t'(sb));
    snap_q.push_back(e);
  endtask

  task automatic queue_event(input int kind);
    queue_record(kind, $urandom_range(1, SUPERBLOCKS - 1));
  endtask

  // a chain superblock enters as an open record of the metadata stream
  task automatic queue_chain(input int sb);
    event_q.push_back({4'hF, 4'(JREC_OPEN), 10'(sb), 2'(STREAM_META), 44'd0});
    base_q.push_back('0);
    chain_q.push_back(1'b1);
  endtask

  task automatic queue_record(input int kind, input int sb);
    logic [63:0] r;
    r = {4'hF, 4'(kind), 56'({$urandom, $urandom})};
    case (kind)
      JREC_OPEN: r[55:46] = 10'(sb);
      JREC_ERASE, JREC_GROWN_BAD: r[29:20] = 10'(sb);
      JREC_RETIRED: begin
        r[29:20] = 10'(sb);
        if ($urandom_range(0, 1) == 1) begin
          r[18:10] = 9'h1FF;
          r[9:0] = 10'(sb);
        end
      end
      default: r[9:0] = 10'(sb);
    endcase
    event_q.push_back(r);
    base_q.push_back({$urandom, $urandom});
    chain_q.push_back(1'b0);
  endtask

  // With early set, the count starts once the records are in and the restores wait for the
  // finish pulse some cycles later, as when the scan runs. Without it, the finish starts both.
  task automatic run(input string name, input int snaps, input int chains, input int events,
                     input bit early);
    int chain_sb[$];
    for (int sb = 0; sb < SUPERBLOCKS; sb++) begin
      m_known[sb] = 0;
      m_state[sb] = 0;
      m_stream[sb] = 0;
      m_nosum[sb] = 0;
      m_erases[sb] = 0;
      m_close[sb] = 0;
      m_chain[sb] = 0;
    end
    next_sb = 1;
    restored = 0;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    @(posedge clk);
    while (!cleared) @(posedge clk);
    for (int i = 0; i < snaps; i++) queue_snap($urandom_range(1, SUPERBLOCKS - 1));
    for (int i = 0; i < chains; i++) begin
      chain_sb.push_back($urandom_range(1, SUPERBLOCKS - 1));
      queue_chain(chain_sb[i]);
    end
    // replay can hold the erase of a chain superblock's previous life and any other record of it
    for (int i = 0; i < events; i++) begin
      if (chains != 0 && $urandom_range(0, 3) == 0) begin
        queue_record($urandom_range(0, 1) ? JREC_ERASE : $urandom_range(1, 9),
                     chain_sb[$urandom_range(0, chains - 1)]);
      end else begin
        queue_event($urandom_range(1, 9));
      end
    end
    while (snap_q.size() != 0 || event_q.size() != 0) @(posedge clk);
    repeat (2) @(posedge clk);
    if (early) begin
      count <= 1'b1;
      repeat ($urandom_range(1, 3000)) begin
        @(posedge clk);
        if (restore_valid) fail($sformatf("%s: restore offered before the finish pulse", name));
      end
    end
    finish <= 1'b1;
    @(posedge clk);
    finish <= 1'b0;
    @(posedge clk);
    while (busy) @(posedge clk);
    count <= 1'b0;
    if (restored != SUPERBLOCKS - 1) fail($sformatf("%s: %0d superblocks restored", name, restored));
    if (dut_error) fail($sformatf("%s: error flag", name));
    $display("%s: %0d superblocks restored by cycle %0d", name, restored, cycle);
  endtask

  initial begin
    int seed;
    errors = 0;
    cycle = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    cfg.channels = CHANNELS;
    cfg.dies = DIES;
    cfg.pages = PAGES;
    cfg.superblocks = SUPERBLOCKS;
    cfg.region_base = REGION_BASE;
    cfg.remap_page = REMAP_PAGE;
    rst_n = 1'b0;
    start = 1'b0;
    finish = 1'b0;
    count = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    build_remap();
    run("events only", 0, 0, 60, 0);
    build_remap();
    run("snapshot and events", 50, 0, 80, 1);
    build_remap();
    run("snapshot, chain and events", 50, 8, 80, 0);
    build_remap();
    run("snapshot, chain and events, counted early", 50, 8, 80, 1);
    build_remap();
    run("retirements among snapshot entries and events", 40, 0, 160, 1);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    build_remap();
    run("after reset, snapshot only", 60, 0, 0, 0);

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
