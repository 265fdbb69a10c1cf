// Formal harness of the translation engine at a small size: three clients over two beats, a
// table memory that answers reads in any order with any response, and one tracked entry.
module xlate_fv
  import mft_pkg::*;
(
    input logic clk,

    // client stimulus
    input logic [2:0] any_valid,
    input logic [2:0][3:0] any_lba,
    input logic [2:0][1:0] any_new,
    input logic [2:0][1:0] any_expected,
    input logic any_result_ready,
    input logic any_log_ready,

    // memory behaviour
    input logic any_rd_ready,
    input logic any_wr_ready,
    input logic any_rd_answer,
    input logic [1:0] any_rd_tag,
    input logic [1:0] any_rd_resp,
    input logic [AXI_DATA_W-1:0] any_rd_data,
    input logic any_wr_answer,
    input logic [1:0] any_wr_tag,

    // chosen once during reset
    input logic [3:0] any_tracked_lba,
    input logic [1:0] any_initial_value
);

  localparam int unsigned SLOTS = 4;
  localparam int unsigned TRACK = 4;
  localparam int unsigned CLIENTS = 3;

  logic [3:0] tracked_lba;
  logic [1:0] initial_value;

  // reset for the first two cycles
  logic [1:0] age = 2'd0;
  logic rst_n;

  always_ff @(posedge clk) begin
    if (age != 2'd3) begin
      age <= age + 2'd1;
    end
  end

  assign rst_n = age >= 2'd2;

  // the tracked entry and its value in DRAM are fixed for the whole run
  always_ff @(posedge clk) begin
    if (age == 2'd0) begin
      tracked_lba   <= any_tracked_lba;
      initial_value <= any_initial_value;
    end
  end

  // clients: 0 looks up, 1 updates, 2 compares and swaps
  logic [NUM_XC-1:0] xreq_valid;
  logic [NUM_XC-1:0] xreq_ready;
  xlate_req_t [NUM_XC-1:0] xreq;
  logic [NUM_XC-1:0] xrsp_valid;
  xlate_rsp_t [NUM_XC-1:0] xrsp;
  logic [CLIENTS-1:0][XL_COOKIE_W-1:0] cookie_r;
  logic result_valid;
  xlate_result_t result;
  logic log_valid;
  log_entry_t log_entry;
  logic idle;

  function automatic logic [2:0] client_of(int c);
    return (c == 0) ? XC_HOST_READ : (c == 1) ? XC_COMMIT : XC_GC;
  endfunction

  always_comb begin
    xreq_valid = '0;
    xreq = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      xreq_valid[client_of(c)] = any_valid[c];
      xreq[client_of(c)].op = (c == 0) ? XOP_LOOKUP : (c == 1) ? XOP_UPDATE : XOP_CAS;
      xreq[client_of(c)].lba = {28'd0, any_lba[c]};
      xreq[client_of(c)].new_entry = {30'd0, any_new[c]};
      xreq[client_of(c)].expected = {30'd0, any_expected[c]};
      xreq[client_of(c)].cookie = cookie_r[c];
    end
  end

  // table memory
  logic rd_req_valid;
  mem_rd_req_t rd_req;
  logic rd_rsp_valid;
  mem_rd_rsp_t rd_rsp;
  logic wr_req_valid;
  mem_wr_req_t wr_req;
  logic wr_rsp_valid;
  mem_wr_rsp_t wr_rsp;

  mft_cfg_t cfg;

  always_comb begin
    cfg = '0;
  end

  xlate_dut u_xlate (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_xreq_valid      (xreq_valid),
      .o_xreq_ready      (xreq_ready),
      .i_xreq            (xreq),
      .o_xrsp_valid      (xrsp_valid),
      .o_xrsp            (xrsp),
      .o_result_valid    (result_valid),
      .i_result_ready    (any_result_ready),
      .o_result          (result),
      .o_mem_rd_req_valid(rd_req_valid),
      .i_mem_rd_req_ready(any_rd_ready),
      .o_mem_rd_req      (rd_req),
      .i_mem_rd_rsp_valid(rd_rsp_valid),
      .i_mem_rd_rsp      (rd_rsp),
      .o_mem_wr_req_valid(wr_req_valid),
      .i_mem_wr_req_ready(any_wr_ready),
      .o_mem_wr_req      (wr_req),
      .i_mem_wr_rsp_valid(wr_rsp_valid),
      .i_mem_wr_rsp      (wr_rsp),
      .o_log_valid       (log_valid),
      .i_log_ready       (any_log_ready),
      .o_log             (log_entry),
      .o_idle            (idle)
  );

  // the tracked entry as DRAM holds it
  entry_t dram_value;
  logic [SLOTS-1:0] rd_open;
  logic [SLOTS-1:0] rd_tracked_beat;
  logic [SLOTS-1:0] wr_open;
  logic [SLOTS-1:0] wr_beat;
  logic rd_take;
  logic wr_take;
  logic [2:0] tracked_word;

  assign rd_take = rd_req_valid && any_rd_ready;
  assign wr_take = wr_req_valid && any_wr_ready;
  assign tracked_word = tracked_lba[2:0];

  assign rd_rsp_valid = rst_n && any_rd_answer && rd_open[any_rd_tag];
  always_comb begin
    rd_rsp.tag  = {6'd0, any_rd_tag};
    rd_rsp.resp = any_rd_resp;
    rd_rsp.data = any_rd_data;
    if (rd_tracked_beat[any_rd_tag]) begin
      rd_rsp.data[32*tracked_word+:32] = dram_value;
    end
  end

  assign wr_rsp_valid = rst_n && any_wr_answer && wr_open[any_wr_tag];
  assign wr_rsp.tag   = {6'd0, any_wr_tag};
  assign wr_rsp.resp  = AXI_RESP_OKAY;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_open <= '0;
      wr_open <= '0;
      dram_value <= {30'd0, initial_value};
    end else begin
      if (rd_rsp_valid) begin
        rd_open[any_rd_tag] <= 1'b0;
      end
      if (rd_take) begin
        rd_open[rd_req.tag[1:0]] <= 1'b1;
        rd_tracked_beat[rd_req.tag[1:0]] <= rd_req.addr[5] == tracked_lba[3];
      end
      if (wr_rsp_valid) begin
        wr_open[any_wr_tag] <= 1'b0;
      end
      if (wr_take) begin
        wr_open[wr_req.tag[1:0]] <= 1'b1;
        wr_beat[wr_req.tag[1:0]] <= wr_req.addr[5];
        if (wr_req.addr[5] == tracked_lba[3] && wr_req.strb[4*tracked_word]) begin
          dram_value <= wr_req.data[32*tracked_word+:32];
        end
      end
    end
  end

  // requests on the tracked entry, oldest first
  logic [TRACK-1:0][2:0] pend_client;
  logic [TRACK-1:0][XL_COOKIE_W-1:0] pend_cookie;
  logic [TRACK-1:0] pend_cas;
  logic [TRACK-1:0][1:0] pend_expected;
  logic [2:0] pend_count;
  entry_t applied_value;
  logic accept_tracked;
  logic [1:0] accept_client;
  logic record_tracked;
  logic record_found;
  logic [1:0] record_index;

  always_comb begin
    accept_tracked = 1'b0;
    accept_client  = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (xreq_valid[client_of(c)] && xreq_ready[client_of(c)] && any_lba[c] == tracked_lba) begin
        accept_tracked = 1'b1;
        accept_client  = 2'(c);
      end
    end
    record_tracked = result_valid && any_result_ready && result.lba[3:0] == tracked_lba;
    record_found   = 1'b0;
    record_index   = '0;
    for (int i = TRACK - 1; i >= 0; i--) begin
      if (3'(i) < pend_count && pend_client[i] == result.client
          && pend_cookie[i] == result.cookie) begin
        record_found = 1'b1;
        record_index = 2'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_count <= '0;
      applied_value <= {30'd0, initial_value};
      cookie_r <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (xreq_valid[client_of(c)] && xreq_ready[client_of(c)]) begin
          cookie_r[c] <= cookie_r[c] + 1'b1;
        end
      end
      if (record_tracked) begin
        applied_value <= result.new_entry;
      end
      // a record retires its request and every earlier one
      if (record_tracked && record_found) begin
        for (int i = 0; i < TRACK; i++) begin
          if (i + int'(record_index) + 1 < TRACK) begin
            pend_client[i] <= pend_client[i+int'(record_index)+1];
            pend_cookie[i] <= pend_cookie[i+int'(record_index)+1];
            pend_cas[i] <= pend_cas[i+int'(record_index)+1];
            pend_expected[i] <= pend_expected[i+int'(record_index)+1];
          end
        end
        pend_count <= pend_count - 3'(record_index) - 3'd1 + 3'(accept_tracked);
        if (accept_tracked) begin
          pend_client[3'(pend_count)-3'(record_index)-3'd1] <= client_of(int'(accept_client));
          pend_cookie[3'(pend_count)-3'(record_index)-3'd1] <= cookie_r[accept_client];
          pend_cas[3'(pend_count)-3'(record_index)-3'd1] <= accept_client == 2'd2;
          pend_expected[3'(pend_count)-3'(record_index)-3'd1] <= any_expected[accept_client];
        end
      end else if (accept_tracked) begin
        pend_client[pend_count[1:0]] <= client_of(int'(accept_client));
        pend_cookie[pend_count[1:0]] <= cookie_r[accept_client];
        pend_cas[pend_count[1:0]] <= accept_client == 2'd2;
        pend_expected[pend_count[1:0]] <= any_expected[accept_client];
        pend_count <= pend_count + 3'd1;
      end
    end
  end

  // requests of each client still owed a response, by the low bits of their cookie
  logic [CLIENTS-1:0][15:0] owed_r;
  logic [CLIENTS-1:0] accept_now;
  logic [CLIENTS-1:0] answer_now;
  logic [CLIENTS-1:0][3:0] answer_cookie;

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      accept_now[c] = xreq_valid[client_of(c)] && xreq_ready[client_of(c)];
      answer_now[c] = xrsp_valid[client_of(c)];
      answer_cookie[c] = xrsp[client_of(c)].cookie[3:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_r <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (answer_now[c]) begin
          owed_r[c][answer_cookie[c]] <= 1'b0;
        end
        if (accept_now[c]) begin
          owed_r[c][cookie_r[c][3:0]] <= 1'b1;
        end
      end
    end
  end

  // environment
  logic [CLIENTS-1:0] held_valid;
  logic [CLIENTS-1:0][3:0] held_lba;
  logic [CLIENTS-1:0][1:0] held_new;
  logic [CLIENTS-1:0][1:0] held_expected;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      held_valid[c] <= rst_n && any_valid[c] && !xreq_ready[client_of(c)];
      held_lba[c] <= any_lba[c];
      held_new[c] <= any_new[c];
      held_expected[c] <= any_expected[c];
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < CLIENTS; c++) begin
        // a request stays offered and unchanged until taken
        if (held_valid[c]) begin
          assume (any_valid[c] && any_lba[c] == held_lba[c] && any_new[c] == held_new[c]
                  && any_expected[c] == held_expected[c]);
        end
        // the tracked table has room for every request of the tracked entry
        if (any_valid[c] && any_lba[c] == tracked_lba) begin
          assume (pend_count < 3'(TRACK));
        end
      end
    end
  end

  // properties
  always @(posedge clk) begin
    if (rst_n) begin
      // no change of the tracked entry passes an earlier one
      if (record_tracked) begin
        p_order : assert (record_found);
      end
      // a CAS changes the entry only when it held the expected value
      if (record_tracked && record_found && pend_cas[record_index] && !result.poisoned) begin
        p_cas_expected :
        assert (result.old_entry[1:0] == pend_expected[record_index]
                                 && result.old_entry[31:2] == '0);
      end
      // changes of the entry chain one onto the next
      if (record_tracked && !result.poisoned) begin
        p_chain : assert (result.old_entry == applied_value);
      end
      // one write of a beat at a time, and no read of a beat while it is written
      if (wr_take) begin
        p_one_write : assert (!((wr_open & ~(wr_beat ^{SLOTS{wr_req.addr[5]}})) != '0));
      end
      if (rd_take) begin
        p_no_read_under_write : assert (!((wr_open & ~(wr_beat ^{SLOTS{rd_req.addr[5]}})) != '0));
      end
      // every response answers one owed request of its client once, and an idle engine owes none
      for (int c = 0; c < CLIENTS; c++) begin
        if (answer_now[c]) begin
          assert (owed_r[c][answer_cookie[c]] && xrsp[client_of(c)].cookie[XL_COOKIE_W-1:4] == '0);
        end
      end
      if (idle) begin
        p_idle_owes_none : assert (owed_r == '0);
      end
    end
  end

  // unused outputs
  logic unused;
  assign unused = ^{log_valid, log_entry};

endmodule
