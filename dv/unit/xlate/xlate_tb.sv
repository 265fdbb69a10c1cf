// Translation engine with the AXI manager, a DDR model and a reference model of the table.
// Outcomes are checked per LBA in acceptance order when each phase ends.
// The model arithmetic mixes int and longint freely, so width warnings are off in this file.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// The model state lives in blocking variables of clocked processes, and some ports of the
// memory clients and the log are left unread here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
// The phase sequence and the clocked stimulus both drive the request ports at clock edges.
/* verilator lint_off MULTIDRIVEN */
module xlate_tb
  import mft_pkg::*;
#(
    parameter bit MAP_CACHE = 1'b1
);

  localparam int READ_LATENCY = 150;
  localparam int WRITE_LATENCY = 100;
  localparam logic [AXI_ADDR_W-1:0] REGION_BASE = 40'h01_2345_6000;
  localparam logic [31:0] TABLE_PAGE = 32'd16;
  localparam logic [AXI_ADDR_W-1:0] TABLE_BASE = REGION_BASE + 40'(TABLE_PAGE) * 40'd4096;
  localparam int unsigned FRESH_LBA = 32'h0800_0000;
  localparam int OP_LOOKUP = 0;
  localparam int OP_UPDATE = 1;
  localparam int OP_CAS = 2;
  localparam int OP_WALK = 3;

  // -------------------------------------------------------------------------------------------
  // clock, reset, configuration
  logic clk;
  logic rst_n = 1'b0;
  longint cycle;
  mft_cfg_t cfg;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    cfg = '0;
    cfg.region_base = REGION_BASE;
    cfg.table_page = TABLE_PAGE;
    cfg.epoch = 4'd1;
  end

  // -------------------------------------------------------------------------------------------
  // design under test
  logic [NUM_XC-1:0] xreq_valid;
  logic [NUM_XC-1:0] xreq_ready;
  xlate_req_t [NUM_XC-1:0] xreq;
  logic [NUM_XC-1:0] xrsp_valid;
  xlate_rsp_t [NUM_XC-1:0] xrsp;
  logic result_valid;
  logic result_ready;
  xlate_result_t result;
  logic log_valid;
  logic log_ready;
  log_entry_t log_entry;
  logic xlate_idle;

  logic [NUM_MR-1:0] mem_rd_req_valid;
  logic [NUM_MR-1:0] mem_rd_req_ready;
  mem_rd_req_t [NUM_MR-1:0] mem_rd_req;
  logic [NUM_MR-1:0] mem_rd_rsp_valid;
  mem_rd_rsp_t [NUM_MR-1:0] mem_rd_rsp;
  logic [NUM_MW-1:0] mem_wr_req_valid;
  logic [NUM_MW-1:0] mem_wr_req_ready;
  mem_wr_req_t [NUM_MW-1:0] mem_wr_req;
  logic [NUM_MW-1:0] mem_wr_rsp_valid;
  mem_wr_rsp_t [NUM_MW-1:0] mem_wr_rsp;

  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_rvalid;
  logic axi_rready;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [1:0] axi_rresp;
  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [AXI_ID_W-1:0] axi_awid;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bvalid;
  logic axi_bready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic ev_dropped_axi;
  logic axi_log_valid;
  log_entry_t axi_log;

  mft_xlate #(
      .MAP_CACHE(MAP_CACHE)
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
      .o_mem_rd_req_valid(mem_rd_req_valid[MR_XLATE]),
      .i_mem_rd_req_ready(mem_rd_req_ready[MR_XLATE]),
      .o_mem_rd_req      (mem_rd_req[MR_XLATE]),
      .i_mem_rd_rsp_valid(mem_rd_rsp_valid[MR_XLATE]),
      .i_mem_rd_rsp      (mem_rd_rsp[MR_XLATE]),
      .o_mem_wr_req_valid(mem_wr_req_valid[MW_XLATE]),
      .i_mem_wr_req_ready(mem_wr_req_ready[MW_XLATE]),
      .o_mem_wr_req      (mem_wr_req[MW_XLATE]),
      .i_mem_wr_rsp_valid(mem_wr_rsp_valid[MW_XLATE]),
      .i_mem_wr_rsp      (mem_wr_rsp[MW_XLATE]),
      .o_log_valid       (log_valid),
      .i_log_ready       (log_ready),
      .o_log             (log_entry),
      .o_idle            (xlate_idle)
  );

  // the other memory clients stay idle
  for (genvar m = 1; m < NUM_MR; m++) begin : g_idle_readers
    assign mem_rd_req_valid[m] = 1'b0;
    assign mem_rd_req[m] = '0;
  end

  for (genvar m = 1; m < NUM_MW; m++) begin : g_idle_writers
    assign mem_wr_req_valid[m] = 1'b0;
    assign mem_wr_req[m] = '0;
  end

  mft_axi u_axi (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_axi_rst_n       (rst_n),
      .i_cfg             (cfg),
      .i_active          (1'b1),
      .i_mem_rd_req_valid(mem_rd_req_valid),
      .o_mem_rd_req_ready(mem_rd_req_ready),
      .i_mem_rd_req      (mem_rd_req),
      .o_mem_rd_rsp_valid(mem_rd_rsp_valid),
      .o_mem_rd_rsp      (mem_rd_rsp),
      .i_mem_wr_req_valid(mem_wr_req_valid),
      .o_mem_wr_req_ready(mem_wr_req_ready),
      .i_mem_wr_req      (mem_wr_req),
      .o_mem_wr_rsp_valid(mem_wr_rsp_valid),
      .o_mem_wr_rsp      (mem_wr_rsp),
      .o_axi_arvalid     (axi_arvalid),
      .i_axi_arready     (axi_arready),
      .o_axi_araddr      (axi_araddr),
      .o_axi_arid        (axi_arid),
      .o_axi_arlen       (axi_arlen),
      .o_axi_arsize      (axi_arsize),
      .o_axi_arburst     (axi_arburst),
      .i_axi_rvalid      (axi_rvalid),
      .o_axi_rready      (axi_rready),
      .i_axi_rdata       (axi_rdata),
      .i_axi_rid         (axi_rid),
      .i_axi_rresp       (axi_rresp),
      .i_axi_rlast       (1'b1),
      .o_axi_awvalid     (axi_awvalid),
      .i_axi_awready     (axi_awready),
      .o_axi_awaddr      (axi_awaddr),
      .o_axi_awid        (axi_awid),
      .o_axi_awlen       (axi_awlen),
      .o_axi_awsize      (axi_awsize),
      .o_axi_awburst     (axi_awburst),
      .o_axi_wvalid      (axi_wvalid),
      .i_axi_wready      (axi_wready),
      .o_axi_wdata       (axi_wdata),
      .o_axi_wstrb       (axi_wstrb),
      .o_axi_wlast       (axi_wlast),
      .i_axi_bvalid      (axi_bvalid),
      .o_axi_bready      (axi_bready),
      .i_axi_bid         (axi_bid),
      .i_axi_bresp       (axi_bresp),
      .o_ev_dropped_axi  (ev_dropped_axi),
      .o_log_valid       (axi_log_valid),
      .i_log_ready       (rst_n),
      .o_log             (axi_log)
  );

  // -------------------------------------------------------------------------------------------
  // random numbers
  logic [63:0] rng = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned rnd();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng[63:32];
  endfunction

  function automatic bit chance(int percent);
    return (rnd() % 100) < percent;
  endfunction

  // -------------------------------------------------------------------------------------------
  // knobs, changed per phase
  int p_issue[NUM_XC];
  int p_result_ready = 70;
  int p_log_ready = 70;
  int p_arready = 70;
  int p_awready = 70;
  int p_wready = 70;
  bit ready_after_valid = 0;
  bit write_both;
  int p_slverr_read = 2;
  int p_decerr_read = 1;
  int p_error_write = 1;
  int jitter = 40;
  int write_latency = WRITE_LATENCY;
  int limit[NUM_XC];
  int rebuild_lookups = 15;
  // 0 dense collisions, 1 fresh beats in order, 2 sparse random, 3 one beat, 4 fresh beats over
  // sixteen sets with some returns to recent ones
  int lba_mode = 0;
  int unsigned burst_beat = 5;
  int unsigned fresh_next;
  bit walks_on = 1'b1;

  // -------------------------------------------------------------------------------------------
  // table contents
  function automatic logic [31:0] initial_entry(int unsigned lba);
    logic [31:0] h;
    h = lba * 32'h9E37_79B1 + 32'h7F4A_7C15;
    h = h ^ (h >> 15);
    if (h[3:0] == 4'h0) begin
      return ENTRY_UNMAPPED;
    end
    if (h >= 32'hFFFF_FFF0) begin
      h = h ^ 32'h8000_0000;
    end
    return h;
  endfunction

  logic [AXI_DATA_W-1:0] mem[longint];

  function automatic longint beat_key(logic [AXI_ADDR_W-1:0] addr);
    return longint'(addr >> 5);
  endfunction

  function automatic logic [AXI_DATA_W-1:0] mem_read(longint key);
    logic [AXI_DATA_W-1:0] data;
    longint lba0;
    if (mem.exists(key)) begin
      return mem[key];
    end
    lba0 = (key - beat_key(TABLE_BASE)) * 8;
    for (int i = 0; i < 8; i++) begin
      data[32*i+:32] = initial_entry(int'(lba0 + i));
    end
    return data;
  endfunction

  function automatic logic [31:0] dram_entry(int unsigned lba);
    logic [AXI_DATA_W-1:0] data;
    data = mem_read(beat_key(TABLE_BASE) + longint'(lba >> 3));
    return data[32*(lba%8)+:32];
  endfunction

  // -------------------------------------------------------------------------------------------
  // requests of the current phase
  typedef struct {
    int client;
    int cookie;
    int op;
    int unsigned lba;
    logic [31:0] new_entry;
    logic [31:0] expected;
    longint accepted;
    longint last_ok_read;
    bit has_rsp;
    logic [31:0] rsp_old;
    bit rsp_success;
    bit rsp_poisoned;
    longint rsp_cycle;
    bit has_rec;
    logic [31:0] rec_old;
    logic [31:0] rec_new;
    bit rec_poisoned;
    longint rec_cycle;
  } req_t;

  req_t reqs[$];
  int by_key[int];
  int last_rec_seq[int];
  logic [31:0] predicted[int];
  logic [31:0] model[int];
  bit tainted[longint];
  longint last_ok_read[longint];
  int outstanding[NUM_XC];
  int cookie_next[NUM_XC];
  int errors = 0;
  int checked = 0;
  int walk_records = 0;
  longint last_progress;

  typedef struct {
    longint beat;
    longint when;
    logic [1:0] resp;
  } read_error_t;

  read_error_t read_errors[$];
  int poison_logs[int];
  int poison_outcomes[int];
  int axi_error_logs;
  int axi_errors_expected = 0;

  // failed table writes in a row per beat, and outcomes of the retries and of blind updates
  localparam int WRITE_TRIES = 4;
  int write_fail_run[longint];
  int writes_retried = 0;
  int blind_updates = 0;
  int drops_seen;
  int drops_expected = 0;

  // walks, and a walk to send in the cycle after the one before it is taken
  int walks_out = 0;
  xlate_req_t walk_next[$];

  // statistics of the measured phases
  longint first_accept;
  longint lookups_done;
  longint updates_done;
  longint last_lookup_rsp;

  task automatic fail(string msg);
    errors++;
    if (errors < 20) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endtask

  function automatic int key_of(int client, int cookie);
    return client * 65536 + cookie;
  endfunction

  function automatic int unsigned pick_lba(int client);
    int unsigned beat;
    case (lba_mode)
      0: begin
        // eight tags over sixteen sets, so sets overflow and beats collide
        beat = ((rnd() % 8) << 11) | (rnd() % 16);
        return (beat << 3) | (rnd() % 8);
      end
      1: begin
        fresh_next++;
        return FRESH_LBA + (fresh_next << 3) + (rnd() % 8);
      end
      2: return (rnd() % (1 << 24)) + 32'h0100_0000;
      4: begin
        if (fresh_next < 32 || chance(75)) begin
          fresh_next++;
          beat = fresh_next;
        end else begin
          beat = fresh_next - rnd() % 32;
        end
        return FRESH_LBA + (((beat << 11) | (beat % 16)) << 3) + (rnd() % 8);
      end
      default: begin
        // mostly one beat and one entry of it, beside beats of its cache set that push it out
        beat = burst_beat;
        if (chance(25)) begin
          beat = ((1 + rnd() % 7) << 11) | (burst_beat % 16);
        end
        return (beat << 3) | (chance(50) ? 3 : rnd() % 8);
      end
    endcase
  endfunction

  function automatic logic [31:0] predict(int unsigned lba);
    if (predicted.exists(int'(lba))) begin
      return predicted[int'(lba)];
    end
    return dram_entry(lba);
  endfunction

  // -------------------------------------------------------------------------------------------
  // client stimulus
  task automatic new_request(int c);
    xlate_req_t r;
    int op;
    r = '0;
    r.cookie = 16'(cookie_next[c]);
    r.lba = pick_lba(c);
    r.new_entry = rnd();
    if (chance(2)) begin
      r.new_entry = ENTRY_POISON;
    end
    if (chance(5)) begin
      r.new_entry = ENTRY_UNMAPPED;
    end
    case (c)
      XC_HOST_READ, XC_CLASSIFY: op = OP_LOOKUP;
      XC_COMMIT: op = chance(15) ? OP_LOOKUP : OP_UPDATE;
      XC_REBUILD: op = chance(rebuild_lookups) ? OP_LOOKUP : OP_UPDATE;
      XC_GC: op = chance(40) ? OP_LOOKUP : OP_CAS;
      default: op = OP_WALK;
    endcase
    r.op = xlate_op_e'(op);
    r.expected = chance(70) ? predict(r.lba) : rnd();
    if (op == OP_WALK) begin
      r.lba = (((rnd() % 8) << 11) | (rnd() % 16)) >> 7;
    end
    xreq[c] <= r;
    xreq_valid[c] <= 1'b1;
  endtask

  task automatic accept(int c);
    req_t q;
    int   seq;
    q.client = c;
    q.cookie = int'(xreq[c].cookie);
    q.op = int'(xreq[c].op);
    q.lba = xreq[c].lba;
    q.new_entry = xreq[c].new_entry;
    q.expected = xreq[c].expected;
    q.accepted = cycle;
    q.last_ok_read = last_ok_read.exists(longint'(q.lba >> 3)) ? last_ok_read[longint'(q.lba>>3)] :
        -1;
    q.has_rsp = 0;
    q.has_rec = 0;
    if (q.op == OP_WALK) begin
      walks_out++;
    end
    // the table value before this phase touched the entry
    if (q.op != OP_WALK && !model.exists(int'(q.lba))) begin
      model[int'(q.lba)] = dram_entry(q.lba);
    end
    seq = reqs.size();
    reqs.push_back(q);
    by_key[key_of(c, q.cookie)] = seq;
    cookie_next[c] = (cookie_next[c] + 1) % 65536;
    outstanding[c]++;
    if (first_accept < 0) begin
      first_accept = cycle;
    end
    // sequential prediction for CAS stimulus only
    if (q.op == OP_UPDATE) begin
      predicted[int'(q.lba)] = q.new_entry;
    end else if (q.op == OP_CAS && predict(q.lba) == q.expected) begin
      predicted[int'(q.lba)] = q.new_entry;
    end
  endtask

  task automatic response(int c);
    int seq;
    int k;
    k = key_of(c, int'(xrsp[c].cookie));
    if (!by_key.exists(k)) begin
      fail($sformatf("client %0d response with unknown cookie %0d", c, xrsp[c].cookie));
      return;
    end
    seq = by_key[k];
    if (reqs[seq].has_rsp) begin
      fail($sformatf("client %0d second response for cookie %0d", c, xrsp[c].cookie));
      return;
    end
    reqs[seq].has_rsp = 1;
    reqs[seq].rsp_old = xrsp[c].old_entry;
    reqs[seq].rsp_success = xrsp[c].success;
    reqs[seq].rsp_poisoned = xrsp[c].poisoned;
    reqs[seq].rsp_cycle = cycle;
    outstanding[c]--;
    last_progress = cycle;
    if (reqs[seq].op == OP_WALK) begin
      check_walk(seq);
      walks_out--;
    end
    if (reqs[seq].op == OP_LOOKUP) begin
      lookups_done++;
      last_lookup_rsp = cycle;
    end
    if (reqs[seq].op == OP_UPDATE) begin
      updates_done++;
    end
  endtask

  task automatic take_record();
    int seq;
    int k;
    k = key_of(int'(result.client), int'(result.cookie));
    if (!by_key.exists(k)) begin
      fail($sformatf("record with unknown client %0d cookie %0d", result.client, result.cookie));
      return;
    end
    seq = by_key[k];
    if (reqs[seq].has_rec || reqs[seq].lba != result.lba) begin
      fail($sformatf("record for cookie %0d repeated or with a wrong LBA", result.cookie));
      return;
    end
    if (result.seq_low != (reqs[seq].op == OP_UPDATE ? reqs[seq].expected[23:0] : 24'd0)) begin
      fail($sformatf("record for cookie %0d carries seq_low %06h", result.cookie, result.seq_low));
    end
    reqs[seq].has_rec = 1;
    reqs[seq].rec_old = result.old_entry;
    reqs[seq].rec_new = result.new_entry;
    reqs[seq].rec_poisoned = result.poisoned;
    reqs[seq].rec_cycle = cycle;
    // records of one LBA leave in acceptance order
    if (last_rec_seq.exists(int'(result.lba)) && last_rec_seq[int'(result.lba)] > seq) begin
      fail($sformatf("record of LBA %0h passes an earlier one", result.lba));
    end
    last_rec_seq[int'(result.lba)] = seq;
  endtask

  // -------------------------------------------------------------------------------------------
  // outcome check of one phase, per LBA in acceptance order
  function automatic bit read_error_seen(longint beat, longint from_cycle, longint to_cycle,
                                         logic [1:0] resp);
    foreach (read_errors[i]) begin
      if (read_errors[i].beat == beat && read_errors[i].when >= from_cycle
          && read_errors[i].when <= to_cycle && read_errors[i].resp == resp) begin
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic check_phase(bit complete);
    bit lost[int];
    foreach (reqs[i]) begin
      req_t q;
      int l;
      logic [31:0] v;
      bit normal;
      bit poisoned;
      bit failed;
      bit blind;
      bit walk_lookup;
      longint beat;
      longint outcome;
      q = reqs[i];
      l = int'(q.lba);
      beat = longint'(q.lba >> 3);
      if (q.op == OP_WALK) begin
        if (complete && !q.has_rsp) begin
          fail("walk without response");
        end
        continue;
      end
      // a lookup of the rebuild client leaves a record in every outcome
      walk_lookup = q.op == OP_LOOKUP && q.client == XC_REBUILD;
      if (complete && (!q.has_rsp || (q.has_rsp && q.rsp_success && q.op != OP_LOOKUP
          && !q.has_rec) || (q.has_rsp && walk_lookup && !q.has_rec))) begin
        fail($sformatf("request %0d (client %0d op %0d) left without outcome", i, q.client, q.op));
        continue;
      end
      if (lost.exists(l)) begin
        continue;
      end
      if (!q.has_rsp) begin
        lost[l] = 1;
        continue;
      end
      v = model.exists(l) ? model[l] : dram_entry(q.lba);
      if (tainted.exists(beat)) begin
        // a failed table write leaves the beat undefined, so follow what the design says
        if (q.has_rec) begin
          model[l] = q.rec_new;
          if (q.rec_poisoned) begin
            poison_outcomes[l] = poison_outcomes.exists(l) ? poison_outcomes[l] + 1 : 1;
          end
        end
        continue;
      end
      outcome = q.has_rec ? q.rec_cycle : q.rsp_cycle;
      if (q.rsp_cycle < outcome) begin
        outcome = q.rsp_cycle;
      end
      checked++;
      normal   = 0;
      poisoned = 0;
      failed   = 0;
      blind    = 0;
      case (q.op)
        OP_LOOKUP: begin
          normal = q.rsp_old == v && q.rsp_success && q.rsp_poisoned == (v == ENTRY_POISON)
              && (walk_lookup ? (q.has_rec && q.rec_old == v && q.rec_new == v && !q.rec_poisoned)
              : !q.has_rec);
          poisoned = q.rsp_old == ENTRY_POISON && q.rsp_success && q.rsp_poisoned && q.has_rec
              && q.rec_old == ENTRY_POISON && q.rec_new == ENTRY_POISON && q.rec_poisoned;
        end
        OP_UPDATE: begin
          normal = q.rsp_old == v && q.rsp_success && q.rsp_poisoned == (v == ENTRY_POISON)
              && q.has_rec && q.rec_old == v && q.rec_new == q.new_entry && !q.rec_poisoned
              && q.rec_cycle == q.rsp_cycle;
          poisoned = q.rsp_old == ENTRY_POISON && q.rsp_success && q.rsp_poisoned && q.has_rec
              && q.rec_old == ENTRY_POISON && q.rec_new == q.new_entry && q.rec_poisoned
              && q.rec_cycle == q.rsp_cycle;
          // after any other failed read the new value is written all the same
          blind = poisoned;
        end
        default: begin
          if (v == q.expected) begin
            normal = q.rsp_old == v && q.rsp_success && q.rsp_poisoned == (v == ENTRY_POISON)
                && q.has_rec && q.rec_old == v && q.rec_new == q.new_entry && !q.rec_poisoned
                && q.rec_cycle == q.rsp_cycle;
          end else begin
            normal = q.rsp_old == v && !q.rsp_success && q.rsp_poisoned == (v == ENTRY_POISON)
                && !q.has_rec;
          end
          poisoned = q.rsp_old == ENTRY_POISON && !q.rsp_success && q.rsp_poisoned && q.has_rec
              && q.rec_old == ENTRY_POISON && q.rec_new == ENTRY_POISON && q.rec_poisoned;
        end
      endcase
      failed = q.op != OP_UPDATE && q.rsp_old == ENTRY_POISON && !q.rsp_success && q.rsp_poisoned
          && (walk_lookup ? (q.has_rec && q.rec_old == ENTRY_POISON && q.rec_new == ENTRY_POISON
          && !q.rec_poisoned) : !q.has_rec);
      if (walk_lookup && q.has_rec) begin
        walk_records++;
      end
      if (normal) begin
        if (q.has_rec) begin
          model[l] = q.rec_new;
        end
      end else if (poisoned && read_error_seen(
              beat, q.last_ok_read, outcome, AXI_RESP_SLVERR
          )) begin
        model[l] = q.rec_new;
        poison_outcomes[l] = poison_outcomes.exists(l) ? poison_outcomes[l] + 1 : 1;
      end else if (failed && read_error_seen(beat, q.last_ok_read, outcome, AXI_RESP_DECERR)) begin
      end else if (blind && read_error_seen(beat, q.last_ok_read, outcome, AXI_RESP_DECERR)) begin
        model[l] = q.rec_new;
        blind_updates++;
      end else begin
        fail($sformatf(
             {
               "LBA %0h request %0d client %0d op %0d: model %08h, response %08h ",
               "success %0d poisoned %0d, record %0d %08h->%08h poisoned %0d"
             },
             q.lba,
             i,
             q.client,
             q.op,
             v,
             q.rsp_old,
             q.rsp_success,
             q.rsp_poisoned,
             q.has_rec,
             q.rec_old,
             q.rec_new,
             q.rec_poisoned
             ));
        model[l] = q.has_rec ? q.rec_new : v;
      end
    end
    if (complete) begin
      foreach (poison_outcomes[l]) begin
        if (!poison_logs.exists(l) || poison_logs[l] != poison_outcomes[l]) begin
          fail($sformatf(
               "LBA %0h poisoned %0d times but logged %0d times",
               l,
               poison_outcomes[l],
               poison_logs.exists(
                   l
               ) ? poison_logs[l] : 0
               ));
        end
      end
      foreach (poison_logs[l]) begin
        if (!poison_outcomes.exists(l)) begin
          fail($sformatf("LBA %0h logged as poisoned without a poisoned outcome", l));
        end
      end
      if (axi_error_logs != axi_errors_expected) begin
        fail($sformatf(
             "%0d AXI error log entries, expected %0d", axi_error_logs, axi_errors_expected));
      end
    end
  endtask

  // every change answered before the walk was accepted is in DRAM when the walk answers
  task automatic check_walk(int seq);
    int unsigned walk_segment;
    longint walk_accepted;
    walk_segment = reqs[seq].lba;
    walk_accepted = reqs[seq].accepted;
    foreach (reqs[i]) begin
      int unsigned l;
      logic [31:0] after;
      bit ok;
      if (i >= seq) begin
        break;
      end
      l = reqs[i].lba;
      // a walk record that poisoned nothing is no change
      if (reqs[i].op == OP_WALK || !reqs[i].has_rec || reqs[i].rec_cycle >= walk_accepted
          || (reqs[i].op == OP_LOOKUP && !reqs[i].rec_poisoned)) begin
        continue;
      end
      if ((l >> 10) != walk_segment || tainted.exists(longint'(l >> 3))) begin
        continue;
      end
      // the entry holds this change or a later one
      ok = 0;
      for (int j = i; j < reqs.size(); j++) begin
        if (reqs[j].lba == l && reqs[j].has_rec
            && !(reqs[j].op == OP_LOOKUP && !reqs[j].rec_poisoned)) begin
          after = reqs[j].rec_new;
          if (dram_entry(l) == after) begin
            ok = 1;
          end
        end
        if (reqs[j].lba == l && j > i && reqs[j].op != OP_LOOKUP && !reqs[j].has_rec
            && reqs[j].accepted < cycle) begin
          // a later change may still be in flight and already written
          ok = 1;
        end
      end
      if (!ok) begin
        fail($sformatf(
             "walk of segment %0d answered with LBA %0h at %08h in DRAM",
             walk_segment,
             l,
             dram_entry(
                 l
             )
             ));
      end
    end
  endtask

  // -------------------------------------------------------------------------------------------
  // DDR model
  typedef struct {
    longint due;
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [1:0] resp;
  } pend_t;

  pend_t reads[$];
  pend_t writes[$];
  logic [AXI_ADDR_W-1:0] aw_queue[$];
  logic [AXI_ID_W-1:0] aw_id_queue[$];
  logic [AXI_DATA_W-1:0] w_queue[$];
  logic [AXI_STRB_W-1:0] w_strb_queue[$];
  int writes_open[longint];

  task automatic ddr_cycle();
    // address and data handshakes
    if (axi_arvalid && axi_arready) begin
      pend_t  p;
      longint k;
      k = beat_key(axi_araddr);
      if (writes_open.exists(k) && writes_open[k] > 0) begin
        fail($sformatf("read of beat %0h while its write is outstanding", axi_araddr));
      end
      if (axi_arlen != 0 || axi_arsize != 3'd5 || axi_arburst != 2'b01 || axi_araddr[4:0] != 0)
        begin
        fail("read is not one aligned 32-byte beat");
      end
      p.due  = cycle + READ_LATENCY + ((jitter > 0) ? longint'(rnd() % jitter) : 0);
      p.id   = axi_arid;
      p.addr = axi_araddr;
      p.resp = AXI_RESP_OKAY;
      if (chance(p_slverr_read)) begin
        p.resp = AXI_RESP_SLVERR;
      end else if (chance(p_decerr_read)) begin
        p.resp = AXI_RESP_DECERR;
      end
      reads.push_back(p);
    end
    if (axi_awvalid && axi_awready) begin
      longint k;
      k = beat_key(axi_awaddr);
      if (writes_open.exists(k) && writes_open[k] > 0) begin
        fail($sformatf("second write of beat %0h while one is outstanding", axi_awaddr));
      end
      writes_open[k] = writes_open.exists(k) ? writes_open[k] + 1 : 1;
      aw_queue.push_back(axi_awaddr);
      aw_id_queue.push_back(axi_awid);
    end
    if (axi_wvalid && axi_wready) begin
      w_queue.push_back(axi_wdata);
      w_strb_queue.push_back(axi_wstrb);
    end
    while (aw_queue.size() > 0 && w_queue.size() > 0) begin
      pend_t p;
      logic [AXI_DATA_W-1:0] data;
      longint k;
      p.addr = aw_queue.pop_front();
      p.id = aw_id_queue.pop_front();
      k = beat_key(p.addr);
      data = mem_read(k);
      p.resp = chance(p_error_write) ? (chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR) :
          AXI_RESP_OKAY;
      if (p.resp == AXI_RESP_OKAY) begin
        for (int b = 0; b < AXI_STRB_W; b++) begin
          if (w_strb_queue[0][b]) begin
            data[8*b+:8] = w_queue[0][8*b+:8];
          end
        end
        mem[k] = data;
        if (write_fail_run.exists(k) && write_fail_run[k] > 0) begin
          writes_retried++;
        end
        write_fail_run[k] = 0;
      end else begin
        write_fail_run[k] = write_fail_run.exists(k) ? write_fail_run[k] + 1 : 1;
        if (write_fail_run[k] >= WRITE_TRIES) begin
          tainted[k-beat_key(TABLE_BASE)] = 1;
          write_fail_run[k] = 0;
        end
      end
      void'(w_queue.pop_front());
      void'(w_strb_queue.pop_front());
      p.due = cycle + write_latency + ((jitter > 0) ? longint'(rnd() % jitter) : 0);
      writes.push_back(p);
    end

    // responses delivered in the cycle that ends now
    if (axi_rvalid && axi_rready) begin
      longint k;
      k = beat_key(axi_araddr_out);
      if (axi_rid[AXI_ID_W-1:AXI_SLOT_W] != cfg.epoch) begin
        drops_expected++;
      end else if (axi_rresp == AXI_RESP_OKAY) begin
        last_ok_read[k-beat_key(TABLE_BASE)] = cycle;
      end else begin
        read_error_t e;
        e.beat = k - beat_key(TABLE_BASE);
        e.when = cycle;
        e.resp = axi_rresp;
        read_errors.push_back(e);
        if (axi_rresp == AXI_RESP_DECERR) begin
          axi_errors_expected++;
        end
      end
      r_busy = 0;
    end
    if (axi_bvalid && axi_bready) begin
      longint k;
      k = beat_key(axi_awaddr_out);
      if (writes_open.exists(
              k
          ) && writes_open[k] > 0 && axi_bid[AXI_ID_W-1:AXI_SLOT_W] == cfg.epoch) begin
        writes_open[k]--;
      end
      if (axi_bid[AXI_ID_W-1:AXI_SLOT_W] != cfg.epoch) begin
        drops_expected++;
      end else if (axi_bresp != AXI_RESP_OKAY) begin
        axi_errors_expected++;
      end
      b_busy = 0;
    end
  endtask

  // response channel drivers
  bit r_busy = 0;
  bit b_busy = 0;
  logic [AXI_ADDR_W-1:0] axi_araddr_out;
  logic [AXI_ADDR_W-1:0] axi_awaddr_out;

  task automatic ddr_drive();
    if (!r_busy) begin
      int pick;
      pick = -1;
      foreach (reads[i]) begin
        if (reads[i].due <= cycle && (pick < 0 || reads[i].due < reads[pick].due)) begin
          pick = i;
        end
      end
      axi_rvalid <= 1'b0;
      if (pick >= 0) begin
        axi_rvalid <= 1'b1;
        axi_rid <= reads[pick].id;
        axi_rresp <= reads[pick].resp;
        axi_rdata <= (reads[pick].resp == AXI_RESP_OKAY) ? mem_read(
            beat_key(reads[pick].addr)
        ) : {8{rnd()}};
        axi_araddr_out <= reads[pick].addr;
        reads.delete(pick);
        r_busy = 1;
      end
    end
    if (!b_busy) begin
      int pick;
      pick = -1;
      foreach (writes[i]) begin
        if (writes[i].due <= cycle && (pick < 0 || writes[i].due < writes[pick].due)) begin
          pick = i;
        end
      end
      axi_bvalid <= 1'b0;
      if (pick >= 0) begin
        axi_bvalid <= 1'b1;
        axi_bid <= writes[pick].id;
        axi_bresp <= writes[pick].resp;
        axi_awaddr_out <= writes[pick].addr;
        writes.delete(pick);
        b_busy = 1;
      end
    end
    axi_arready <= chance(p_arready);
    // A subordinate may wait for both write valids and then take both at once.
    if (ready_after_valid) begin
      write_both = chance(p_awready) && axi_awvalid && axi_wvalid;
      axi_awready <= write_both;
      axi_wready  <= write_both;
    end else begin
      axi_awready <= chance(p_awready);
      axi_wready  <= chance(p_wready);
    end
  endtask

  // -------------------------------------------------------------------------------------------
  // main loop
  bit traffic_on = 1'b0;
  bit first_after_reset;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    ddr_cycle();
    if (rst_n) begin
      if (axi_rready !== 1'b1 || axi_bready !== 1'b1) begin
        fail("R or B channel not ready out of reset");
      end
      for (int c = 0; c < NUM_XC; c++) begin
        if (xreq_valid[c] && xreq_ready[c]) begin
          accept(c);
          if (c == XC_JOURNAL && walk_next.size() > 0) begin
            xreq[c] <= walk_next.pop_front();
          end else begin
            xreq_valid[c] <= 1'b0;
          end
        end
        if (xrsp_valid[c]) begin
          response(c);
        end
      end
      if (result_valid && result_ready) begin
        take_record();
      end
      if (log_valid && log_ready) begin
        if (log_entry.code == LOG_POISON) begin
          int l;
          l = int'(log_entry.lba);
          poison_logs[l] = poison_logs.exists(l) ? poison_logs[l] + 1 : 1;
        end else if (log_entry.code == LOG_AXI_ERROR) begin
          axi_error_logs++;
        end else begin
          fail($sformatf("unexpected log code %0h", log_entry.code));
        end
        if (log_entry.source != SRC_XLATE) begin
          fail("log entry from a wrong source");
        end
      end
      if (ev_dropped_axi) begin
        drops_seen++;
      end
      if (axi_log_valid) begin
        fail($sformatf("AXI manager log entry code %0h source %0d ppa %08h, but every dropped response carried an old epoch",
                       axi_log.code, axi_log.source, axi_log.ppa));
      end

      // next requests
      for (int c = 0; c < NUM_XC; c++) begin
        if ((!xreq_valid[c] || xreq_ready[c]) && traffic_on && outstanding[c] < limit[c] && chance(
                p_issue[c]
            ) && (c != XC_JOURNAL || (walks_on && walks_out == 0))) begin
          new_request(c);
        end
      end
      if (first_after_reset) begin
        // an access in the first cycle after reset, to a beat never touched before
        xlate_req_t r;
        r = '0;
        r.op = XOP_LOOKUP;
        r.lba = FRESH_LBA - 32'h0010_0000 + (fresh_next << 3);
        fresh_next++;
        r.cookie = 16'(cookie_next[XC_HOST_READ]);
        xreq[XC_HOST_READ] <= r;
        xreq_valid[XC_HOST_READ] <= 1'b1;
        first_after_reset = 1'b0;
      end
    end
    result_ready <= chance(p_result_ready);
    log_ready <= chance(p_log_ready);
    ddr_drive();
  end

  // -------------------------------------------------------------------------------------------
  // phases
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic start_phase();
    reqs.delete();
    by_key.delete();
    last_rec_seq.delete();
    model.delete();
    predicted.delete();
    poison_logs.delete();
    poison_outcomes.delete();
    axi_error_logs = 0;
    axi_errors_expected = 0;
    for (int c = 0; c < NUM_XC; c++) begin
      outstanding[c] = 0;
    end
    walks_out = 0;
    walk_next.delete();
  endtask

  // the DDR model keeps what it has accepted, and drops a write address still waiting for data
  task automatic finish_reset(int cycles);
    // writes of the old epoch are the reset's loss, not an ordering fault
    writes_open.delete();
    write_fail_run.delete();
    aw_queue.delete();
    aw_id_queue.delete();
    w_queue.delete();
    w_strb_queue.delete();
    wait_cycles(cycles);
    cfg.epoch <= cfg.epoch + 4'd1;
    @(posedge clk);
    rst_n <= 1'b1;
    first_after_reset <= 1'b1;
  endtask

  task automatic report_stuck();
    int shown;
    shown = 0;
    foreach (reqs[i]) begin
      if (!reqs[i].has_rsp && shown < 4) begin
        $display("stuck: request %0d client %0d cookie %0d op %0d LBA %0h accepted at cycle %0d",
                 i, reqs[i].client, reqs[i].cookie, reqs[i].op, reqs[i].lba, reqs[i].accepted);
        shown++;
      end
    end
  endtask

  task automatic drain(string what);
    longint start;
    traffic_on = 0;
    start = cycle;
    while (1) begin
      int busy;
      @(posedge clk);
      busy = 0;
      for (int c = 0; c < NUM_XC; c++) begin
        busy += outstanding[c];
      end
      if (busy == 0 && xreq_valid == '0 && !result_valid && !log_valid && xlate_idle) begin
        break;
      end
      if (cycle - start > 200000) begin
        report_stuck();
        $fatal(1, "watchdog: %s did not drain, %0d requests outstanding", what, busy);
      end
    end
  endtask

  // Walks over every segment that the dense pattern uses push dirty lines out. They go in
  // pairs, the second offered in the cycle after the first is taken, so that it reaches the
  // decision stage while the first one's probes still run.
  task automatic walk_all();
    for (int t = 0; t < 8; t += 2) begin
      xlate_req_t first;
      xlate_req_t second;
      first = '0;
      first.op = XOP_WALK;
      first.lba = (t << 11) >> 7;
      first.cookie = 16'(cookie_next[XC_JOURNAL]);
      second = first;
      second.lba = ((t + 1) << 11) >> 7;
      second.cookie = 16'(cookie_next[XC_JOURNAL] + 1);
      @(posedge clk);
      walk_next.push_back(second);
      xreq[XC_JOURNAL] <= first;
      xreq_valid[XC_JOURNAL] <= 1'b1;
      wait_cycles(2);
      while (walks_out != 0 || xreq_valid[XC_JOURNAL]) begin
        @(posedge clk);
      end
    end
  endtask

  task automatic final_dram_check();
    foreach (model[l]) begin
      longint beat;
      beat = longint'(unsigned'(l) >> 3);
      if (!tainted.exists(beat) && dram_entry(l) != model[l]) begin
        fail($sformatf("DRAM holds %08h for LBA %0h, model %08h", dram_entry(l), l, model[l]));
      end
    end
  endtask

  task automatic set_functional();
    for (int c = 0; c < NUM_XC; c++) begin
      p_issue[c] = 30;
      limit[c]   = 8;
    end
    p_issue[XC_JOURNAL] = 1;
    limit[XC_JOURNAL] = 1;
    p_result_ready = 70;
    p_log_ready = 70;
    p_arready = 70;
    p_awready = 70;
    p_wready = 70;
    ready_after_valid = 1;
    p_slverr_read = 2;
    p_decerr_read = 1;
    p_error_write = 1;
    jitter = 40;
    lba_mode = 0;
    walks_on = 1;
  endtask

  task automatic set_measured();
    for (int c = 0; c < NUM_XC; c++) begin
      p_issue[c] = 0;
      limit[c]   = 0;
    end
    p_result_ready = 100;
    p_log_ready = 100;
    p_arready = 100;
    p_awready = 100;
    p_wready = 100;
    ready_after_valid = 0;
    p_slverr_read = 0;
    p_decerr_read = 0;
    p_error_write = 0;
    jitter = 0;
    walks_on = 0;
  endtask

  // Table writes answer after 1,000 cycles, so UPDATEs to new beats and to beats still being
  // written take every slot while later misses wait for one. The slots then queue their fills,
  // which must get past the miss that waits in the decision stage.
  task automatic run_slots_full();
    int slots_checked;
    set_measured();
    write_latency = 1000;
    jitter = 40;
    start_phase();
    rst_n <= 1'b0;
    @(posedge clk);
    finish_reset(2);
    wait_cycles(2);
    lba_mode = 4;
    p_issue[XC_COMMIT] = 100;
    limit[XC_COMMIT] = 64;
    p_issue[XC_HOST_READ] = 30;
    limit[XC_HOST_READ] = 16;
    p_issue[XC_GC] = 20;
    limit[XC_GC] = 8;
    p_result_ready = 90;
    slots_checked = checked;
    traffic_on = 1;
    wait_cycles(60000);
    drain("traffic with every slot held");
    check_phase(1);
    final_dram_check();
    $display("slots full: %0d outcomes checked, %0d cycles with every slot taken and a fill behind a miss, %0d errors",
             checked - slots_checked, slots_full_cycles, errors);
    if (MAP_CACHE && slots_full_cycles == 0) begin
      fail("no fill waited behind a miss with every slot taken");
    end
    if (errors != 0) begin
      $fatal(1, "FAILED: %0d errors", errors);
    end
    $display("PASSED at cycle %0d", cycle);
    $finish;
  endtask

  int  seed;
  int  functional_cycles;
  int  burst_checked;
  real read_cycles;
  real commit_rate;
  real mixed_lookup_rate;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("rebuild_lookups=%d", rebuild_lookups)) begin
      rebuild_lookups = 15;
    end
    if (!$value$plusargs("cycles=%d", functional_cycles)) begin
      functional_cycles = 20000;
    end
    rng = rng ^ (64'(seed) * 64'hD1B5_4A32_D192_ED03);
    xreq_valid = '0;
    xreq = '0;
    result_ready = 1'b0;
    log_ready = 1'b0;
    axi_rvalid = 1'b0;
    axi_bvalid = 1'b0;
    first_accept = -1;
    fresh_next = 0;
    last_progress = 0;
    axi_error_logs = 0;
    drops_seen = 0;
    first_after_reset = 0;
    set_functional();

    if ($test$plusargs("slots_full")) begin
      run_slots_full();
    end

    // functional traffic, cut twice by a reset, after a reset of a single cycle from power-up
    start_phase();
    rst_n <= 1'b0;
    finish_reset(0);
    for (int phase = 0; phase < 3; phase++) begin
      traffic_on = 1;
      wait_cycles(functional_cycles);
      if (phase < 2) begin
        // reset in mid-traffic: outcomes seen so far are checked, the rest is lost
        traffic_on = 0;
        rst_n <= 1'b0;
        xreq_valid <= '0;
        @(posedge clk);
        check_phase(0);
        start_phase();
        finish_reset(3 + phase);
      end
    end
    drain("functional traffic");
    walk_all();
    drain("final walks");
    check_phase(1);
    final_dram_check();
    if (drops_seen != drops_expected) begin
      fail($sformatf(
           "%0d dropped AXI responses counted, %0d delivered from an old epoch",
           drops_seen,
           drops_expected
           ));
    end
    $display("functional: %0d outcomes checked, %0d walk records, %0d dropped responses, %0d errors",
             checked, walk_records, drops_seen, errors);
    $display("functional: %0d updates written after a failed read, %0d beats written again after a failed write",
             blind_updates, writes_retried);
    if (walk_records == 0) begin
      fail("no walk record was checked");
    end
    if (blind_updates == 0 || writes_retried == 0) begin
      fail("no update after a failed read or no table write retry was checked");
    end

    // Back-to-back requests of every kind on one beat and its entries, while its miss entry is
    // allocated, replayed, held for its write and freed again. A second miss entry for the
    // beat would lose a change, which the outcome check sees.
    start_phase();
    lba_mode = 3;
    for (int c = 0; c < NUM_XC; c++) begin
      p_issue[c] = 100;
      limit[c]   = 16;
    end
    p_issue[XC_JOURNAL] = 1;
    limit[XC_JOURNAL] = 1;
    burst_checked = checked;
    for (int b = 0; b < 4; b++) begin
      burst_beat = (b << 11) | (3 * b + 5);
      traffic_on = 1;
      wait_cycles(functional_cycles / 4);
      drain("bursts on one beat");
    end
    walk_all();
    drain("walks after the bursts");
    check_phase(1);
    final_dram_check();
    $display("bursts on one beat: %0d outcomes checked, %0d errors", checked - burst_checked,
             errors);
    set_functional();

    // read translation with every lookup missing
    set_measured();
    rst_n <= 1'b0;
    @(posedge clk);
    start_phase();
    finish_reset(4);
    wait_cycles(2);
    lba_mode = 1;
    p_issue[XC_HOST_READ] = 100;
    limit[XC_HOST_READ] = 64;
    lookups_done = 0;
    first_accept = -1;
    traffic_on = 1;
    while (lookups_done < 4000) begin
      @(posedge clk);
      if (cycle > 2000000) begin
        $fatal(1, "watchdog: read measurement stalled");
      end
    end
    read_cycles = real'(last_lookup_rsp - first_accept) / real'(lookups_done);
    drain("read measurement");
    check_phase(1);

    // mixed lookups and commits on sparse LBAs
    start_phase();
    lba_mode = 2;
    p_issue[XC_HOST_READ] = 50;
    limit[XC_HOST_READ] = 32;
    p_issue[XC_COMMIT] = 100;
    limit[XC_COMMIT] = 64;
    lookups_done = 0;
    updates_done = 0;
    traffic_on = 1;
    wait_cycles(2000);
    lookups_done = 0;
    updates_done = 0;
    wait_cycles(20000);
    commit_rate = real'(updates_done) / 20000.0;
    mixed_lookup_rate = real'(lookups_done) / 20000.0;
    drain("mixed measurement");
    check_phase(1);

    $display(
        "read translation (all misses, %0d-cycle DRAM, MAP_CACHE=%0d): %.2f cycles per translation",
        READ_LATENCY, MAP_CACHE, read_cycles);
    $display("mixed traffic: %.3f commits per cycle beside %.3f lookups per cycle", commit_rate,
             mixed_lookup_rate);
    if (read_cycles > 4.0) begin
      fail("read translation misses the target of one per 4 cycles");
    end
    if (errors != 0) begin
      $fatal(1, "FAILED: %0d errors", errors);
    end
    $display("PASSED");
    $finish;
  end

  // cycles in which every slot is taken, a fill waits and the decision stage holds a miss
  longint slots_full_cycles;

  always @(posedge clk) begin
    if (cycle == 0) begin
      slots_full_cycles <= 0;
    end else if (rst_n && u_xlate.slot_valid == '1 && u_xlate.fill_valid && u_xlate.q_valid
        && u_xlate.q_action == mft_xlate_pkg::QA_MISS) begin
      slots_full_cycles <= slots_full_cycles + 1;
    end
  end

  // watchdog on progress under traffic
  always @(posedge clk) begin
    int busy;
    busy = 0;
    for (int c = 0; c < NUM_XC; c++) begin
      busy += outstanding[c];
    end
    if (busy == 0) begin
      last_progress <= cycle;
    end else if (cycle - last_progress > 50000) begin
      report_stuck();
      $fatal(1, "watchdog: no response for 50000 cycles with %0d outstanding", busy);
    end
  end

endmodule
