module mft_axi
  import mft_pkg::*;
#(
    parameter int unsigned READ_SLOTS = AXI_MAX_READS,
    parameter int unsigned WRITE_SLOTS = AXI_MAX_WRITES,
    // per-client limits, client c in bits 8c+7:8c
    parameter logic [NUM_MR-1:0][7:0] READ_QUOTA = {8'd8, 8'd8, 8'd16, 8'd8, 8'd32, 8'd48},
    parameter logic [NUM_MW-1:0][7:0] WRITE_QUOTA = {8'd4, 8'd4, 8'd16, 8'd32, 8'd8, 8'd48}
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_axi_rst_n,
    input mft_cfg_t i_cfg,
    input logic     i_active,

    // clients
    input  logic        [NUM_MR-1:0] i_mem_rd_req_valid,
    output logic        [NUM_MR-1:0] o_mem_rd_req_ready,
    input  mem_rd_req_t [NUM_MR-1:0] i_mem_rd_req,
    output logic        [NUM_MR-1:0] o_mem_rd_rsp_valid,
    output mem_rd_rsp_t [NUM_MR-1:0] o_mem_rd_rsp,
    input  logic        [NUM_MW-1:0] i_mem_wr_req_valid,
    output logic        [NUM_MW-1:0] o_mem_wr_req_ready,
    input  mem_wr_req_t [NUM_MW-1:0] i_mem_wr_req,
    output logic        [NUM_MW-1:0] o_mem_wr_rsp_valid,
    output mem_wr_rsp_t [NUM_MW-1:0] o_mem_wr_rsp,

    // axi4 manager
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,

    output logic o_ev_dropped_axi,

    // error log
    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log
);

  localparam int unsigned CLIENT_W = 3;
  localparam int unsigned QUOTA_W = 8;
  localparam logic [2:0] BEAT_SIZE = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int unsigned DROP_W = 4;

  typedef logic [AXI_SLOT_W-1:0] slot_t;
  typedef logic [CLIENT_W-1:0] client_t;

  // outstanding tables
  logic [READ_SLOTS-1:0] rd_busy_r;
  logic [READ_SLOTS-1:0] rd_busy_nxt;
  client_t rd_client_r[READ_SLOTS];
  logic [MEM_TAG_W-1:0] rd_tag_r[READ_SLOTS];
  logic [NUM_MR-1:0][QUOTA_W-1:0] rd_count_r;
  slot_t rd_free_slot_r;
  logic rd_free_any_r;

  logic [WRITE_SLOTS-1:0] wr_busy_r;
  logic [WRITE_SLOTS-1:0] wr_busy_nxt;
  client_t wr_client_r[WRITE_SLOTS];
  logic [MEM_TAG_W-1:0] wr_tag_r[WRITE_SLOTS];
  logic [NUM_MW-1:0][QUOTA_W-1:0] wr_count_r;
  slot_t wr_free_slot_r;
  logic wr_free_any_r;

  // address channel registers
  logic ar_valid_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [AXI_ID_W-1:0] ar_id_r;
  logic aw_valid_r;
  logic w_valid_r;
  logic [AXI_ADDR_W-1:0] aw_addr_r;
  logic [AXI_ID_W-1:0] aw_id_r;
  logic [AXI_DATA_W-1:0] w_data_r;
  logic [AXI_STRB_W-1:0] w_strb_r;

  // response registers
  logic r_valid_r;
  logic [AXI_ID_W-1:0] r_id_r;
  logic [AXI_DATA_W-1:0] r_data_r;
  logic [1:0] r_resp_r;
  logic b_valid_r;
  logic [AXI_ID_W-1:0] b_id_r;
  logic [1:0] b_resp_r;
  logic r_early_r;
  logic b_early_r;

  logic [DROP_W-1:0] drop_pending_r;

  // read issue
  logic [NUM_MR-1:0] rd_eligible;
  logic [NUM_MR-1:0] rd_gnt;
  logic [CLIENT_W-1:0] rd_gnt_idx;
  logic ar_free;
  logic rd_take;
  mem_rd_req_t rd_sel;

  always_comb begin
    for (int c = 0; c < NUM_MR; c++) begin
      rd_eligible[c] = i_mem_rd_req_valid[c] && (rd_count_r[c] < READ_QUOTA[c]);
    end
  end

  mft_rr_arb #(
      .N(NUM_MR)
  ) u_rd_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (rd_eligible),
      .i_advance(rd_take),
      .o_gnt    (rd_gnt),
      .o_gnt_idx(rd_gnt_idx)
  );

  assign ar_free = !ar_valid_r || i_axi_arready;
  assign rd_take = i_rst_n && ar_free && rd_free_any_r && (rd_eligible != '0);
  assign o_mem_rd_req_ready = rd_take ? rd_gnt : '0;
  assign rd_sel = i_mem_rd_req[rd_gnt_idx];

  // write issue
  logic [NUM_MW-1:0] wr_eligible;
  logic [NUM_MW-1:0] wr_gnt;
  logic [CLIENT_W-1:0] wr_gnt_idx;
  logic wr_stage_free;
  logic wr_take;
  mem_wr_req_t wr_sel;

  always_comb begin
    for (int c = 0; c < NUM_MW; c++) begin
      wr_eligible[c] = i_mem_wr_req_valid[c] && (wr_count_r[c] < WRITE_QUOTA[c]);
    end
  end

  mft_rr_arb #(
      .N(NUM_MW)
  ) u_wr_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (wr_eligible),
      .i_advance(wr_take),
      .o_gnt    (wr_gnt),
      .o_gnt_idx(wr_gnt_idx)
  );

  // AW and W are offered together and each drops on its own handshake, so a subordinate
  // that waits for both before accepting either still makes progress.
  assign wr_stage_free = (!aw_valid_r || i_axi_awready) && (!w_valid_r || i_axi_wready);
  assign wr_take = i_rst_n && wr_stage_free && wr_free_any_r && (wr_eligible != '0);
  assign o_mem_wr_req_ready = wr_take ? wr_gnt : '0;
  assign wr_sel = i_mem_wr_req[wr_gnt_idx];

  // response decode
  slot_t r_slot;
  slot_t b_slot;
  logic  r_match;
  logic  b_match;
  logic  r_release;
  logic  b_release;
  logic  r_drop;
  logic  b_drop;

  assign r_slot = r_id_r[AXI_SLOT_W-1:0];
  assign b_slot = b_id_r[AXI_SLOT_W-1:0];
  assign r_match = !r_early_r && (r_id_r[AXI_ID_W-1:AXI_SLOT_W] == i_cfg.epoch)
      && (32'(r_slot) < READ_SLOTS)
      && rd_busy_r[r_slot];
  assign b_match = !b_early_r && (b_id_r[AXI_ID_W-1:AXI_SLOT_W] == i_cfg.epoch)
      && (32'(b_slot) < WRITE_SLOTS)
      && wr_busy_r[b_slot];
  assign r_release = r_valid_r && r_match;
  assign b_release = b_valid_r && b_match;
  assign r_drop = r_valid_r && !r_match;
  assign b_drop = b_valid_r && !b_match;

  always_comb begin
    for (int c = 0; c < NUM_MR; c++) begin
      o_mem_rd_rsp_valid[c] = r_release && (rd_client_r[r_slot] == CLIENT_W'(c));
      o_mem_rd_rsp[c].data  = r_data_r;
      o_mem_rd_rsp[c].resp  = r_resp_r;
      o_mem_rd_rsp[c].tag   = rd_tag_r[r_slot];
    end
    for (int c = 0; c < NUM_MW; c++) begin
      o_mem_wr_rsp_valid[c] = b_release && (wr_client_r[b_slot] == CLIENT_W'(c));
      o_mem_wr_rsp[c].resp  = b_resp_r;
      o_mem_wr_rsp[c].tag   = wr_tag_r[b_slot];
    end
  end

  // slot bookkeeping
  slot_t rd_first_free;
  slot_t wr_first_free;

  always_comb begin
    rd_first_free = '0;
    for (int i = READ_SLOTS - 1; i >= 0; i--) begin
      if (!rd_busy_nxt[i]) begin
        rd_first_free = slot_t'(unsigned'(i));
      end
    end
    wr_first_free = '0;
    for (int i = WRITE_SLOTS - 1; i >= 0; i--) begin
      if (!wr_busy_nxt[i]) begin
        wr_first_free = slot_t'(unsigned'(i));
      end
    end
  end

  always_comb begin
    rd_busy_nxt = rd_busy_r;
    if (rd_take) begin
      rd_busy_nxt[rd_free_slot_r] = 1'b1;
    end
    if (r_release) begin
      rd_busy_nxt[r_slot] = 1'b0;
    end
    wr_busy_nxt = wr_busy_r;
    if (wr_take) begin
      wr_busy_nxt[wr_free_slot_r] = 1'b1;
    end
    if (b_release) begin
      wr_busy_nxt[b_slot] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r      <= '0;
      wr_busy_r      <= '0;
      rd_free_slot_r <= '0;
      wr_free_slot_r <= '0;
      rd_free_any_r  <= 1'b0;
      wr_free_any_r  <= 1'b0;
      rd_count_r     <= '0;
      wr_count_r     <= '0;
    end else begin
      rd_busy_r      <= rd_busy_nxt;
      wr_busy_r      <= wr_busy_nxt;
      rd_free_slot_r <= rd_first_free;
      wr_free_slot_r <= wr_first_free;
      rd_free_any_r  <= rd_busy_nxt != '1;
      wr_free_any_r  <= wr_busy_nxt != '1;
      for (int c = 0; c < NUM_MR; c++) begin
        rd_count_r[c] <= rd_count_r[c] + QUOTA_W'(rd_take && rd_gnt[c])
            - QUOTA_W'(r_release && (rd_client_r[r_slot] == CLIENT_W'(c)));
      end
      for (int c = 0; c < NUM_MW; c++) begin
        wr_count_r[c] <= wr_count_r[c] + QUOTA_W'(wr_take && wr_gnt[c])
            - QUOTA_W'(b_release && (wr_client_r[b_slot] == CLIENT_W'(c)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_take) begin
      rd_client_r[rd_free_slot_r] <= rd_gnt_idx;
      rd_tag_r[rd_free_slot_r]    <= rd_sel.tag;
    end
    if (wr_take) begin
      wr_client_r[wr_free_slot_r] <= wr_gnt_idx;
      wr_tag_r[wr_free_slot_r]    <= wr_sel.tag;
    end
  end

  // address and data channels
  // These registers ignore i_rst_n. The subordinate pairs W beats with addresses in order, so a
  // write with one half taken must be finished through a reset of the block alone.
  always_ff @(posedge i_clk) begin
    if (!i_axi_rst_n) begin
      ar_valid_r <= 1'b0;
      aw_valid_r <= 1'b0;
      w_valid_r  <= 1'b0;
    end else begin
      if (rd_take) begin
        ar_valid_r <= 1'b1;
      end else if (i_axi_arready) begin
        ar_valid_r <= 1'b0;
      end
      if (wr_take) begin
        aw_valid_r <= 1'b1;
        w_valid_r  <= 1'b1;
      end else begin
        if (i_axi_awready) begin
          aw_valid_r <= 1'b0;
        end
        if (i_axi_wready) begin
          w_valid_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_take) begin
      ar_addr_r <= rd_sel.addr;
      ar_id_r   <= {i_cfg.epoch, rd_free_slot_r};
    end
    if (wr_take) begin
      aw_addr_r <= wr_sel.addr;
      aw_id_r   <= {i_cfg.epoch, wr_free_slot_r};
      w_data_r  <= wr_sel.data;
      w_strb_r  <= wr_sel.strb;
    end
  end

  assign o_axi_arvalid = ar_valid_r && i_axi_rst_n;
  assign o_axi_araddr  = ar_addr_r;
  assign o_axi_arid    = ar_id_r;
  assign o_axi_arlen   = 8'd0;
  assign o_axi_arsize  = BEAT_SIZE;
  assign o_axi_arburst = BURST_INCR;
  assign o_axi_awvalid = aw_valid_r && i_axi_rst_n;
  assign o_axi_awaddr  = aw_addr_r;
  assign o_axi_awid    = aw_id_r;
  assign o_axi_awlen   = 8'd0;
  assign o_axi_awsize  = BEAT_SIZE;
  assign o_axi_awburst = BURST_INCR;
  assign o_axi_wvalid  = w_valid_r && i_axi_rst_n;
  assign o_axi_wdata   = w_data_r;
  assign o_axi_wstrb   = w_strb_r;
  assign o_axi_wlast   = 1'b1;

  // Responses are taken from the first cycle after reset, so the readies follow the reset input.
  assign o_axi_rready  = i_rst_n;
  assign o_axi_bready  = i_rst_n;

  // response capture
  // Drop a response whose ID is the free slot's or that of an address not yet taken, because a
  // slot turns busy a cycle before its address is offered. The free slot is compared even when it
  // is not granted, to keep the client valids off this path.
  logic r_early;
  logic b_early;

  assign r_early = (ar_valid_r && (i_axi_rid == ar_id_r))
      || (rd_free_any_r && (i_axi_rid == {i_cfg.epoch, rd_free_slot_r}));
  assign b_early = ((aw_valid_r || w_valid_r) && (i_axi_bid == aw_id_r))
      || (wr_free_any_r && (i_axi_bid == {i_cfg.epoch, wr_free_slot_r}));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_axi_rvalid;
      b_valid_r <= i_axi_bvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_rvalid) begin
      r_id_r    <= i_axi_rid;
      r_data_r  <= i_axi_rdata;
      r_resp_r  <= i_axi_rresp;
      r_early_r <= r_early;
    end
    if (i_axi_bvalid) begin
      b_id_r    <= i_axi_bid;
      b_resp_r  <= i_axi_bresp;
      b_early_r <= b_early;
    end
  end

  // drop events
  // A read and a write response can be dropped in one cycle, so one of the two pulses waits.
  logic [1:0] drops;
  logic [DROP_W-1:0] drop_total;

  assign drops = 2'(r_drop) + 2'(b_drop);
  assign drop_total = drop_pending_r + DROP_W'(drops);
  assign o_ev_dropped_axi = drop_total != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_pending_r <= '0;
    end else begin
      drop_pending_r <= drop_total - DROP_W'(o_ev_dropped_axi);
    end
  end

  // stray responses of the current epoch
  // The R and B channels each hold one entry until the log takes it, R first. A second stray
  // response of a channel whose entry still waits is counted but not logged.
  logic r_stray;
  logic b_stray;
  logic r_stray_pending_r;
  logic b_stray_pending_r;
  logic [AXI_ID_W-1:0] r_stray_id_r;
  logic [AXI_ID_W-1:0] b_stray_id_r;
  logic [1:0] r_stray_resp_r;
  logic [1:0] b_stray_resp_r;
  logic r_stray_take;
  logic b_stray_take;

  assign r_stray = r_drop && (r_id_r[AXI_ID_W-1:AXI_SLOT_W] == i_cfg.epoch) && i_active;
  assign b_stray = b_drop && (b_id_r[AXI_ID_W-1:AXI_SLOT_W] == i_cfg.epoch) && i_active;
  assign r_stray_take = r_stray_pending_r;
  assign b_stray_take = b_stray_pending_r && !r_stray_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_stray_pending_r <= 1'b0;
      b_stray_pending_r <= 1'b0;
    end else begin
      r_stray_pending_r <= r_stray || (r_stray_pending_r && !r_stray_take);
      b_stray_pending_r <= b_stray || (b_stray_pending_r && !b_stray_take);
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_stray && (!r_stray_pending_r || r_stray_take)) begin
      r_stray_id_r   <= r_id_r;
      r_stray_resp_r <= r_resp_r;
    end
    if (b_stray && (!b_stray_pending_r || b_stray_take)) begin
      b_stray_id_r   <= b_id_r;
      b_stray_resp_r <= b_resp_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_log_valid <= 1'b0;
    end else begin
      o_log_valid <= r_stray_take || b_stray_take;
    end
  end

  // bit 2 of the information marks a write, bits 1:0 hold the response
  always_ff @(posedge i_clk) begin
    o_log.code   <= LOG_STRAY_AXI;
    o_log.source <= SRC_AXI;
    o_log.lba    <= '0;
    if (r_stray_take) begin
      o_log.info <= {17'd0, 1'b0, r_stray_resp_r};
      o_log.ppa  <= 32'(r_stray_id_r);
    end else begin
      o_log.info <= {17'd0, 1'b1, b_stray_resp_r};
      o_log.ppa  <= 32'(b_stray_id_r);
    end
  end

  // rlast is implied by single-beat reads, and only the epoch of the configuration is used
  logic unused_inputs;
  assign unused_inputs = ^{i_axi_rlast, i_cfg};

  // checks
  initial begin
    assert (READ_SLOTS <= 2 ** AXI_SLOT_W && WRITE_SLOTS <= 2 ** AXI_SLOT_W)
    else $error("mft_axi: more slots than the ID holds");
  end

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_axi_rst_n)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      {o_axi_araddr, o_axi_arid}
  ));
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_axi_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      {o_axi_awaddr, o_axi_awid}
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_axi_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      {o_axi_wdata, o_axi_wstrb}
  ));
  // a transfer is offered afresh only when it was granted out of reset
  a_ar_fresh_out_of_reset :
  assert property (@(posedge i_clk) disable iff (!i_axi_rst_n)
      o_axi_arvalid && !$past(o_axi_arvalid && !i_axi_arready) |-> $past(i_rst_n));
  a_aw_fresh_out_of_reset :
  assert property (@(posedge i_clk) disable iff (!i_axi_rst_n)
      o_axi_awvalid && !$past(o_axi_awvalid && !i_axi_awready) |-> $past(i_rst_n));
  a_w_fresh_out_of_reset :
  assert property (@(posedge i_clk) disable iff (!i_axi_rst_n)
      o_axi_wvalid && !$past(o_axi_wvalid && !i_axi_wready) |-> $past(i_rst_n));
  a_w_follows_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_take |-> (!aw_valid_r || i_axi_awready) && (!w_valid_r || i_axi_wready));
  a_read_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_take |-> !rd_busy_r[rd_free_slot_r]);
  a_write_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_take |-> !wr_busy_r[wr_free_slot_r]);
  a_one_read_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_mem_rd_req_ready));
  a_one_write_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_mem_wr_req_ready));
  a_one_read_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_mem_rd_rsp_valid));
  a_one_write_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_mem_wr_rsp_valid));
  a_log_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_log_valid |-> i_log_ready);
  a_drop_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_pending_r != '1);

  for (genvar c = 0; c < NUM_MR; c++) begin : g_read_quota_checks
    a_read_quota :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_count_r[c] <= READ_QUOTA[c]);
  end

  for (genvar c = 0; c < NUM_MW; c++) begin : g_write_quota_checks
    a_write_quota :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_count_r[c] <= WRITE_QUOTA[c]);
  end

`ifndef SYNTHESIS
  // busy slots whose address and data were taken
  logic [READ_SLOTS-1:0] ar_taken_r;
  logic [WRITE_SLOTS-1:0] aw_taken_r;
  logic [WRITE_SLOTS-1:0] w_taken_r;
  slot_t ar_slot;
  slot_t aw_slot;
  logic r_after_address_r;
  logic b_after_address_r;

  assign ar_slot = o_axi_arid[AXI_SLOT_W-1:0];
  assign aw_slot = o_axi_awid[AXI_SLOT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_taken_r <= '0;
      aw_taken_r <= '0;
      w_taken_r  <= '0;
    end else begin
      if (o_axi_arvalid && i_axi_arready && rd_busy_r[ar_slot]) begin
        ar_taken_r[ar_slot] <= 1'b1;
      end
      if (r_release) begin
        ar_taken_r[r_slot] <= 1'b0;
      end
      if (o_axi_awvalid && i_axi_awready && wr_busy_r[aw_slot]) begin
        aw_taken_r[aw_slot] <= 1'b1;
      end
      if (o_axi_wvalid && i_axi_wready && wr_busy_r[aw_slot]) begin
        w_taken_r[aw_slot] <= 1'b1;
      end
      if (b_release) begin
        aw_taken_r[b_slot] <= 1'b0;
        w_taken_r[b_slot]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_rvalid) begin
      r_after_address_r <= ar_taken_r[i_axi_rid[AXI_SLOT_W-1:0]];
    end
    if (i_axi_bvalid) begin
      b_after_address_r <= aw_taken_r[i_axi_bid[AXI_SLOT_W-1:0]]
          && w_taken_r[i_axi_bid[AXI_SLOT_W-1:0]];
    end
  end

  // a response answers only a request taken in an earlier cycle
  a_read_answer_after_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_release |-> r_after_address_r);
  a_write_answer_after_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_release |-> b_after_address_r);
`endif

endmodule
