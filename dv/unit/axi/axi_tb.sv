// The model state lives in blocking variables of the clocked process.
/* verilator lint_off BLKSEQ */
module axi_tb
  import mft_pkg::*;
;

  localparam logic [EPOCH_W-1:0] EPOCH = 4'd5;
  localparam logic [EPOCH_W-1:0] OLD_EPOCH = 4'd4;
  localparam int SLOTS = 64;
  localparam int STRAY_GAP = 4;
  localparam int TRAFFIC_CYCLES = 30000;
  localparam int IDLE_CYCLES = 4000;
  localparam int DRAIN_LIMIT = 20000;
  localparam int MIN_RACES = 20;
  localparam logic [AXI_DATA_W-1:0] STRAY_DATA = {(AXI_DATA_W / 8) {8'h66}};

  // clock, reset, configuration
  logic clk;
  logic rst_n;
  logic active;
  longint cycle;
  mft_cfg_t cfg;
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // design under test
  logic [NUM_MR-1:0] rd_req_valid;
  logic [NUM_MR-1:0] rd_req_ready;
  mem_rd_req_t [NUM_MR-1:0] rd_req;
  logic [NUM_MR-1:0] rd_rsp_valid;
  mem_rd_rsp_t [NUM_MR-1:0] rd_rsp;
  logic [NUM_MW-1:0] wr_req_valid;
  logic [NUM_MW-1:0] wr_req_ready;
  mem_wr_req_t [NUM_MW-1:0] wr_req;
  logic [NUM_MW-1:0] wr_rsp_valid;
  mem_wr_rsp_t [NUM_MW-1:0] wr_rsp;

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
  logic dropped;
  logic log_valid;
  log_entry_t log_entry;

  mft_axi u_axi (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_axi_rst_n       (rst_n),
      .i_cfg             (cfg),
      .i_active          (active),
      .i_mem_rd_req_valid(rd_req_valid),
      .o_mem_rd_req_ready(rd_req_ready),
      .i_mem_rd_req      (rd_req),
      .o_mem_rd_rsp_valid(rd_rsp_valid),
      .o_mem_rd_rsp      (rd_rsp),
      .i_mem_wr_req_valid(wr_req_valid),
      .o_mem_wr_req_ready(wr_req_ready),
      .i_mem_wr_req      (wr_req),
      .o_mem_wr_rsp_valid(wr_rsp_valid),
      .o_mem_wr_rsp      (wr_rsp),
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
      .o_ev_dropped_axi  (dropped),
      .o_log_valid       (log_valid),
      .i_log_ready       (1'b1),
      .o_log             (log_entry)
  );

  // helpers
  int errors = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic int below(int limit);
    return int'($urandom % limit);
  endfunction

  function automatic bit chance(int percent);
    return below(100) < percent;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] beat_data(logic [AXI_ADDR_W-1:0] addr, int salt);
    logic [AXI_DATA_W-1:0] data;
    logic [63:0] x;
    x = 64'(addr) * 64'h9E37_79B9_7F4A_7C15 + 64'(salt);
    for (int i = 0; i < AXI_DATA_W / 64; i++) begin
      x = x ^ (x >> 29);
      x = x * 64'hBF58_476D_1CE4_E5B9;
      data[64*i+:64] = x;
    end
    return data;
  endfunction

  function automatic logic [1:0] pick_resp();
    if (chance(90)) begin
      return AXI_RESP_OKAY;
    end
    return chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
  endfunction

  // client requests
  // Every request has its own address, so the subordinate's answer is found by address.
  longint next_addr = 1;
  bit traffic_on = 1'b0;
  logic [AXI_ADDR_W-1:0] rd_open[NUM_MR][int];
  logic [AXI_ADDR_W-1:0] wr_open[NUM_MW][int];
  logic [AXI_DATA_W-1:0] wr_data_of[longint];
  int rd_next_tag[NUM_MR];
  int wr_next_tag[NUM_MW];
  int reads_answered = 0;
  int writes_answered = 0;

  function automatic logic [AXI_ADDR_W-1:0] fresh_addr();
    next_addr++;
    return AXI_ADDR_W'(next_addr) << 5;
  endfunction

  // DDR model
  typedef struct {
    longint due;
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
  } pend_t;

  pend_t reads[$];
  pend_t writes[$];
  pend_t aw_queue[$];
  logic [AXI_DATA_W-1:0] w_queue[$];
  bit rd_outstanding[SLOTS];
  bit wr_outstanding[SLOTS];
  logic [1:0] resp_of[longint];
  logic [AXI_ADDR_W-1:0] ar_expected[longint];
  logic [AXI_ADDR_W-1:0] aw_expected[longint];

  // strays sent on R and B, in order, and what the block must make of them
  bit strays_on = 1'b0;
  int stray_gap_r = 0;
  int stray_gap_b = 0;
  bit r_is_stray;
  bit b_is_stray;
  logic [AXI_ID_W-1:0] stray_r_sent[$];
  logic [AXI_ID_W-1:0] stray_b_sent[$];
  logic [1:0] stray_r_resp[$];
  logic [1:0] stray_b_resp[$];
  int strays_r = 0;
  int strays_b = 0;
  int strays_expected_drop = 0;
  int drops_seen = 0;
  int logs_seen = 0;
  int races_r = 0;
  int races_b = 0;
  logic [AXI_ID_W-1:0] last_stray_r_id;
  logic [AXI_ID_W-1:0] last_stray_b_id;
  longint last_stray_r_cycle = -10;
  longint last_stray_b_cycle = -10;

  // A stray takes the lowest free slot half of the time, which is the slot most likely to be
  // granted next, so that it meets a new request of the same ID.
  function automatic int stray_slot(bit outstanding[SLOTS]);
    int free[$];
    for (int s = 0; s < SLOTS; s++) begin
      if (!outstanding[s]) begin
        free.push_back(s);
      end
    end
    if (free.size() == 0) begin
      return -1;
    end
    if (chance(50)) begin
      return free[0];
    end
    return free[below(free.size())];
  endfunction

  // handshakes of the cycle that ends now
  task automatic observe();
    if (axi_rready !== 1'b1 || axi_bready !== 1'b1) begin
      fail("R or B channel not ready out of reset");
    end

    for (int c = 0; c < NUM_MR; c++) begin
      if (rd_req_valid[c] && rd_req_ready[c]) begin
        rd_open[c][int'(rd_req[c].tag)] = rd_req[c].addr;
        ar_expected[longint'(rd_req[c].addr)] = rd_req[c].addr;
      end
      if (rd_rsp_valid[c]) begin
        int tag;
        logic [AXI_ADDR_W-1:0] addr;
        tag = int'(rd_rsp[c].tag);
        if (!rd_open[c].exists(tag)) begin
          fail($sformatf("read client %0d answered for tag %0d with no request open", c, tag));
        end else begin
          addr = rd_open[c][tag];
          rd_open[c].delete(tag);
          reads_answered++;
          if (!resp_of.exists(longint'(addr))) begin
            fail($sformatf("read client %0d tag %0d answered before its address was sent", c, tag));
          end else if (rd_rsp[c].resp != resp_of[longint'(addr)]) begin
            fail($sformatf(
                 "read client %0d tag %0d answered resp %0d, expected %0d",
                 c,
                 tag,
                 rd_rsp[c].resp,
                 resp_of[longint'(addr)]
                 ));
          end else if (rd_rsp[c].data != beat_data(addr, int'(rd_rsp[c].resp))) begin
            fail($sformatf("read client %0d tag %0d of 0x%0h answered with other data", c, tag, addr
                 ));
          end
        end
      end
    end

    for (int c = 0; c < NUM_MW; c++) begin
      if (wr_req_valid[c] && wr_req_ready[c]) begin
        wr_open[c][int'(wr_req[c].tag)] = wr_req[c].addr;
        aw_expected[longint'(wr_req[c].addr)] = wr_req[c].addr;
        wr_data_of[longint'(wr_req[c].addr)] = wr_req[c].data;
      end
      if (wr_rsp_valid[c]) begin
        int tag;
        logic [AXI_ADDR_W-1:0] addr;
        tag = int'(wr_rsp[c].tag);
        if (!wr_open[c].exists(tag)) begin
          fail($sformatf("write client %0d answered for tag %0d with no request open", c, tag));
        end else begin
          addr = wr_open[c][tag];
          wr_open[c].delete(tag);
          writes_answered++;
          if (!resp_of.exists(longint'(addr))) begin
            fail($sformatf("write client %0d tag %0d answered before its write was taken", c, tag));
          end else if (wr_rsp[c].resp != resp_of[longint'(addr)]) begin
            fail($sformatf(
                 "write client %0d tag %0d answered resp %0d, expected %0d",
                 c,
                 tag,
                 wr_rsp[c].resp,
                 resp_of[longint'(addr)]
                 ));
          end
        end
      end
    end

    // address and data channels
    if (axi_arvalid && axi_arready) begin
      pend_t p;
      logic [AXI_SLOT_W-1:0] slot;
      slot = axi_arid[AXI_SLOT_W-1:0];
      if (axi_arlen != 0 || axi_arsize != 3'd5 || axi_arburst != 2'b01) begin
        fail("read is not one 32-byte INCR beat");
      end
      if (axi_arid[AXI_ID_W-1:AXI_SLOT_W] != EPOCH) begin
        fail($sformatf("AR id 0x%0h carries another epoch", axi_arid));
      end
      if (rd_outstanding[slot]) begin
        fail($sformatf("AR id 0x%0h reuses an outstanding read", axi_arid));
      end
      if (!ar_expected.exists(longint'(axi_araddr))) begin
        fail($sformatf("AR of 0x%0h that no client asked for", axi_araddr));
      end
      ar_expected.delete(longint'(axi_araddr));
      rd_outstanding[slot] = 1'b1;
      p.due = cycle + 2 + longint'(below(60));
      p.id = axi_arid;
      p.addr = axi_araddr;
      resp_of[longint'(axi_araddr)] = pick_resp();
      reads.push_back(p);
    end

    if (axi_awvalid && axi_awready) begin
      pend_t p;
      logic [AXI_SLOT_W-1:0] slot;
      slot = axi_awid[AXI_SLOT_W-1:0];
      if (axi_awlen != 0 || axi_awsize != 3'd5 || axi_awburst != 2'b01) begin
        fail("write is not one 32-byte INCR beat");
      end
      if (axi_awid[AXI_ID_W-1:AXI_SLOT_W] != EPOCH) begin
        fail($sformatf("AW id 0x%0h carries another epoch", axi_awid));
      end
      if (wr_outstanding[slot]) begin
        fail($sformatf("AW id 0x%0h reuses an outstanding write", axi_awid));
      end
      if (!aw_expected.exists(longint'(axi_awaddr))) begin
        fail($sformatf("AW of 0x%0h that no client asked for", axi_awaddr));
      end
      aw_expected.delete(longint'(axi_awaddr));
      wr_outstanding[slot] = 1'b1;
      p.due = 0;
      p.id = axi_awid;
      p.addr = axi_awaddr;
      aw_queue.push_back(p);
    end

    if (axi_wvalid && axi_wready) begin
      if (!axi_wlast || axi_wstrb != '1) begin
        fail("W beat without wlast or with a partial strobe");
      end
      w_queue.push_back(axi_wdata);
    end

    while (aw_queue.size() > 0 && w_queue.size() > 0) begin
      pend_t p;
      logic [AXI_DATA_W-1:0] data;
      p = aw_queue.pop_front();
      data = w_queue.pop_front();
      if (data != wr_data_of[longint'(p.addr)]) begin
        fail($sformatf("W beat of 0x%0h carries another write's data", p.addr));
      end
      p.due = cycle + 1 + longint'(below(60));
      resp_of[longint'(p.addr)] = pick_resp();
      writes.push_back(p);
    end

    // responses transferred in the cycle that ends now
    if (axi_rvalid && !r_is_stray) begin
      rd_outstanding[int'(axi_rid[AXI_SLOT_W-1:0])] = 1'b0;
    end
    if (axi_bvalid && !b_is_stray) begin
      wr_outstanding[int'(axi_bid[AXI_SLOT_W-1:0])] = 1'b0;
    end

    // a stray that met a new request of its ID, offered or granted
    if (axi_arvalid && axi_arid == last_stray_r_id && cycle - last_stray_r_cycle <= 1) begin
      races_r++;
      last_stray_r_cycle = -10;
    end
    if (axi_awvalid && axi_awid == last_stray_b_id && cycle - last_stray_b_cycle <= 1) begin
      races_b++;
      last_stray_b_cycle = -10;
    end

    // drops and log entries
    if (dropped) begin
      drops_seen++;
    end
    if (log_valid) begin
      logs_seen++;
      if (log_entry.code != LOG_STRAY_AXI || log_entry.source != SRC_AXI || log_entry.lba != 0
          || log_entry.info[19:3] != 0) begin
        fail($sformatf(
             "log entry code 0x%0h source %0d, expected a stray AXI response",
             log_entry.code,
             log_entry.source
             ));
      end else if (log_entry.info[2] == 1'b0) begin
        if (stray_r_sent.size() == 0) begin
          fail($sformatf("stray R entry of id 0x%0h with no stray sent", log_entry.ppa));
        end else begin
          logic [AXI_ID_W-1:0] id;
          logic [1:0] resp;
          id   = stray_r_sent.pop_front();
          resp = stray_r_resp.pop_front();
          if (log_entry.ppa != 32'(id) || log_entry.info[1:0] != resp) begin
            fail($sformatf(
                 "stray R entry id 0x%0h resp %0d, expected 0x%0h resp %0d",
                 log_entry.ppa,
                 log_entry.info[1:0],
                 id,
                 resp
                 ));
          end
        end
      end else begin
        if (stray_b_sent.size() == 0) begin
          fail($sformatf("stray B entry of id 0x%0h with no stray sent", log_entry.ppa));
        end else begin
          logic [AXI_ID_W-1:0] id;
          logic [1:0] resp;
          id   = stray_b_sent.pop_front();
          resp = stray_b_resp.pop_front();
          if (log_entry.ppa != 32'(id) || log_entry.info[1:0] != resp) begin
            fail($sformatf(
                 "stray B entry id 0x%0h resp %0d, expected 0x%0h resp %0d",
                 log_entry.ppa,
                 log_entry.info[1:0],
                 id,
                 resp
                 ));
          end
        end
      end
    end
  endtask

  // stimulus of the next cycle
  task automatic drive();
    bit stray_now_r;
    bit stray_now_b;

    for (int c = 0; c < NUM_MR; c++) begin
      if ((!rd_req_valid[c] || rd_req_ready[c]) && traffic_on && chance(
              40
          ) && rd_open[c].size() < 128) begin
        int tag;
        tag = rd_next_tag[c];
        while (rd_open[c].exists(
            tag
        )) begin
          tag = (tag + 1) % 256;
        end
        rd_next_tag[c] = (tag + 1) % 256;
        rd_req_valid[c] <= 1'b1;
        rd_req[c].addr  <= fresh_addr();
        rd_req[c].tag   <= MEM_TAG_W'(tag);
      end else if (rd_req_ready[c]) begin
        rd_req_valid[c] <= 1'b0;
      end
    end

    for (int c = 0; c < NUM_MW; c++) begin
      if ((!wr_req_valid[c] || wr_req_ready[c]) && traffic_on && chance(
              30
          ) && wr_open[c].size() < 128) begin
        int tag;
        logic [AXI_ADDR_W-1:0] addr;
        tag = wr_next_tag[c];
        while (wr_open[c].exists(
            tag
        )) begin
          tag = (tag + 1) % 256;
        end
        wr_next_tag[c] = (tag + 1) % 256;
        addr = fresh_addr();
        wr_req_valid[c] <= 1'b1;
        wr_req[c].addr  <= addr;
        wr_req[c].data  <= beat_data(addr, 7);
        wr_req[c].strb  <= '1;
        wr_req[c].tag   <= MEM_TAG_W'(tag);
      end else if (wr_req_ready[c]) begin
        wr_req_valid[c] <= 1'b0;
      end
    end

    // R channel: a stray, else a due read in random order
    stray_gap_r = stray_gap_r > 0 ? stray_gap_r - 1 : 0;
    stray_now_r = strays_on && stray_gap_r == 0 && chance(25);
    r_is_stray  = 1'b0;
    axi_rvalid <= 1'b0;
    axi_rid <= AXI_ID_W'($urandom);
    axi_rdata <= STRAY_DATA;
    axi_rresp <= AXI_RESP_OKAY;
    if (stray_now_r) begin
      int slot;
      slot = stray_slot(rd_outstanding);
      if (slot >= 0) begin
        logic [AXI_ID_W-1:0] id;
        logic [1:0] resp;
        id   = chance(85) ? {EPOCH, AXI_SLOT_W'(slot)} : {OLD_EPOCH, AXI_SLOT_W'(slot)};
        resp = pick_resp();
        axi_rvalid <= 1'b1;
        axi_rid <= id;
        axi_rresp <= resp;
        r_is_stray  = 1'b1;
        stray_gap_r = STRAY_GAP;
        strays_r++;
        strays_expected_drop++;
        if (id[AXI_ID_W-1:AXI_SLOT_W] == EPOCH && active) begin
          stray_r_sent.push_back(id);
          stray_r_resp.push_back(resp);
        end
        last_stray_r_id = id;
        last_stray_r_cycle = cycle + 1;
      end
    end
    if (!r_is_stray) begin
      int pick;
      pick = -1;
      foreach (reads[i]) begin
        if (reads[i].due <= cycle && (pick < 0 || chance(30))) begin
          pick = i;
        end
      end
      if (pick >= 0) begin
        logic [1:0] resp;
        resp = resp_of[longint'(reads[pick].addr)];
        axi_rvalid <= 1'b1;
        axi_rid <= reads[pick].id;
        axi_rresp <= resp;
        axi_rdata <= beat_data(reads[pick].addr, int'(resp));
        reads.delete(pick);
      end
    end

    // B channel
    stray_gap_b = stray_gap_b > 0 ? stray_gap_b - 1 : 0;
    stray_now_b = strays_on && stray_gap_b == 0 && chance(25);
    b_is_stray  = 1'b0;
    axi_bvalid <= 1'b0;
    axi_bid <= AXI_ID_W'($urandom);
    axi_bresp <= AXI_RESP_OKAY;
    if (stray_now_b) begin
      int slot;
      slot = stray_slot(wr_outstanding);
      if (slot >= 0) begin
        logic [AXI_ID_W-1:0] id;
        logic [1:0] resp;
        id   = chance(85) ? {EPOCH, AXI_SLOT_W'(slot)} : {OLD_EPOCH, AXI_SLOT_W'(slot)};
        resp = pick_resp();
        axi_bvalid <= 1'b1;
        axi_bid <= id;
        axi_bresp <= resp;
        b_is_stray  = 1'b1;
        stray_gap_b = STRAY_GAP;
        strays_b++;
        strays_expected_drop++;
        if (id[AXI_ID_W-1:AXI_SLOT_W] == EPOCH && active) begin
          stray_b_sent.push_back(id);
          stray_b_resp.push_back(resp);
        end
        last_stray_b_id = id;
        last_stray_b_cycle = cycle + 1;
      end
    end
    if (!b_is_stray) begin
      int pick;
      pick = -1;
      foreach (writes[i]) begin
        if (writes[i].due <= cycle && (pick < 0 || chance(30))) begin
          pick = i;
        end
      end
      if (pick >= 0) begin
        axi_bvalid <= 1'b1;
        axi_bid <= writes[pick].id;
        axi_bresp <= resp_of[longint'(writes[pick].addr)];
        writes.delete(pick);
      end
    end

    // No address is taken in a cycle that carries a stray, because a stray must not share its
    // cycle with the request of its own ID.
    axi_arready <= !r_is_stray && chance(70);
    axi_awready <= !b_is_stray && chance(70);
    axi_wready  <= chance(70);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      observe();
      drive();
    end
  end

  function automatic int open_requests();
    int total;
    total = 0;
    for (int c = 0; c < NUM_MR; c++) begin
      total += rd_open[c].size();
    end
    for (int c = 0; c < NUM_MW; c++) begin
      total += wr_open[c].size();
    end
    return total;
  endfunction

  initial begin
    int waited;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    cycle = 0;
    cfg = '0;
    cfg.epoch = EPOCH;
    active = 1'b1;
    rst_n = 1'b0;
    rd_req_valid = '0;
    rd_req = '0;
    wr_req_valid = '0;
    wr_req = '0;
    axi_arready = 1'b0;
    axi_rvalid = 1'b0;
    axi_rid = '0;
    axi_rdata = '0;
    axi_rresp = '0;
    axi_awready = 1'b0;
    axi_wready = 1'b0;
    axi_bvalid = 1'b0;
    axi_bid = '0;
    axi_bresp = '0;
    r_is_stray = 1'b0;
    b_is_stray = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // traffic with strays, logged
    traffic_on = 1'b1;
    strays_on  = 1'b1;
    repeat (TRAFFIC_CYCLES) @(posedge clk);

    // strays outside the active state are counted only
    strays_on = 1'b0;
    repeat (10) @(posedge clk);
    active <= 1'b0;
    repeat (10) @(posedge clk);
    strays_on = 1'b1;
    repeat (IDLE_CYCLES) @(posedge clk);
    traffic_on = 1'b0;
    strays_on  = 1'b0;
    repeat (10) @(posedge clk);
    active <= 1'b1;

    // drain
    waited = 0;
    while ((open_requests() != 0 || reads.size() != 0 || writes.size() != 0)
           && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);

    if (open_requests() != 0) begin
      fail($sformatf("%0d client requests never answered", open_requests()));
    end
    if (drops_seen != strays_expected_drop) begin
      fail($sformatf("%0d responses dropped, %0d strays sent", drops_seen, strays_expected_drop));
    end
    if (stray_r_sent.size() != 0 || stray_b_sent.size() != 0) begin
      fail($sformatf(
           "%0d R and %0d B strays of the active state never logged",
           stray_r_sent.size(),
           stray_b_sent.size()
           ));
    end
    if (races_r < MIN_RACES || races_b < MIN_RACES) begin
      fail($sformatf("only %0d R and %0d B strays met a new request of their ID", races_r, races_b
           ));
    end

    $display("%0d reads and %0d writes answered, %0d R and %0d B strays sent", reads_answered,
             writes_answered, strays_r, strays_b);
    $display("%0d R and %0d B strays met a new request of their ID, %0d drops, %0d log entries",
             races_r, races_b, drops_seen, logs_seen);
    if (errors != 0) begin
      $fatal(1, "axi: %0d errors", errors);
    end
    $display("axi: passed");
    $finish;
  end

endmodule
