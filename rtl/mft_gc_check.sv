module mft_gc_check
  import mft_pkg::*;
  import mft_gc_pkg::*;
#(
    parameter int unsigned CHECK_TAGS = 64,
    parameter int unsigned GC_HANDLES = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // slots to check, one port per context
    input  logic     [NUM_CTX-1:0] i_cand_valid,
    output logic     [NUM_CTX-1:0] o_cand_ready,
    input  gc_cand_t [NUM_CTX-1:0] i_cand,

    // conditional updates
    input  logic    i_cas_valid,
    output logic    o_cas_ready,
    input  gc_cas_t i_cas,

    // translation client
    output logic       o_xreq_valid,
    input  logic       i_xreq_ready,
    output xlate_req_t o_xreq,
    input  logic       i_xrsp_valid,
    input  xlate_rsp_t i_xrsp,

    // live slots
    output logic     o_live_valid,
    input  logic     i_live_ready,
    output gc_live_t o_live,

    // conditional updates answered
    output logic   o_cas_done_valid,
    input  logic   i_cas_done_ready,
    output index_t o_cas_done_index,

    // no check of the context in flight
    output logic [NUM_CTX-1:0] o_idle
);

  localparam int unsigned CHECK_W = $clog2(CHECK_TAGS);
  localparam int unsigned PENDING_W = $clog2(CHECK_TAGS + 1);

  typedef struct packed {
    logic ctx;
    lba_t lba;
    ppa_t ppa;
  } check_rec_t;

  typedef struct packed {
    logic [CHECK_W-1:0] tag;
    entry_t             old_entry;
    logic               success;
    logic               poisoned;
  } lookup_rsp_t;

  // free check tags, every tag pushed once after reset
  logic init_r;
  logic [CHECK_W-1:0] init_tag_r;
  logic tag_valid;
  logic tag_pop;
  logic [CHECK_W-1:0] tag_head;
  logic tag_free;
  logic [CHECK_W-1:0] tag_free_id;
  logic tag_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r <= 1'b1;
      init_tag_r <= '0;
    end else if (init_r && tag_ready) begin
      init_tag_r <= init_tag_r + 1'b1;
      if (init_tag_r == CHECK_W'(CHECK_TAGS - 1)) begin
        init_r <= 1'b0;
      end
    end
  end

  mft_fifo #(
      .WIDTH(CHECK_W),
      .DEPTH(CHECK_TAGS)
  ) u_tag_pool (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(init_r || tag_free),
      .o_ready(tag_ready),
      .i_data (init_r ? init_tag_r : tag_free_id),
      .o_valid(tag_valid),
      .i_ready(tag_pop),
      .o_data (tag_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // request choice, round robin over both contexts and the updates
  logic req_room;
  logic [NUM_CTX:0] req_want;
  logic [NUM_CTX:0] req_gnt;
  logic [$clog2(NUM_CTX+1)-1:0] req_idx;
  logic req_go;
  logic lookup_go;
  logic lookup_ctx;
  xlate_req_t req_in;

  assign req_want = {i_cas_valid, i_cand_valid & {NUM_CTX{tag_valid && !init_r}}};
  assign req_go   = req_room && req_want != '0;

  mft_rr_arb #(
      .N(NUM_CTX + 1)
  ) u_req_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (req_want),
      .i_advance(req_go),
      .o_gnt    (req_gnt),
      .o_gnt_idx(req_idx)
  );

  assign lookup_go = req_go && !req_gnt[NUM_CTX];
  assign lookup_ctx = req_idx[0];
  assign tag_pop = lookup_go;
  assign o_cand_ready = req_room ? req_gnt[NUM_CTX-1:0] : '0;
  assign o_cas_ready = req_room && req_gnt[NUM_CTX];

  always_comb begin
    req_in = '0;
    if (req_gnt[NUM_CTX]) begin
      req_in.op = XOP_CAS;
      req_in.lba = i_cas.lba;
      req_in.expected = i_cas.expected;
      req_in.new_entry = i_cas.new_entry;
      req_in.cookie = gc_cookie_t'{cas: 1'b1, reserved: '0, index: i_cas.index};
    end else begin
      req_in.op = XOP_LOOKUP;
      req_in.lba = i_cand[lookup_ctx].lba;
      req_in.cookie = gc_cookie_t'{cas: 1'b0, reserved: '0, index: INDEX_W'(tag_head)};
    end
  end

  mft_fifo #(
      .WIDTH($bits(xlate_req_t)),
      .DEPTH(2)
  ) u_req_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(req_go),
      .o_ready(req_room),
      .i_data (req_in),
      .o_valid(o_xreq_valid),
      .i_ready(i_xreq_ready),
      .o_data (o_xreq),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // slot of each check tag
  logic rec_rd_en;
  logic [CHECK_W-1:0] rec_rd_addr;
  check_rec_t rec_rd;

  mft_ram_1r1w #(
      .WIDTH($bits(check_rec_t)),
      .DEPTH(CHECK_TAGS)
  ) u_rec_ram (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(rec_rd_en),
      .i_rd_addr(rec_rd_addr),
      .o_rd_data(rec_rd),
      .i_wr_en(lookup_go),
      .i_wr_addr(tag_head),
      .i_wr_data(check_rec_t
'{ctx: lookup_ctx, lba: i_cand[lookup_ctx].lba, ppa: i_cand[lookup_ctx].ppa}
      )
  );

  // responses, each kind with a place for every request it can have in flight
  gc_cookie_t rsp_cookie;
  logic lookup_rsp_valid;
  logic lookup_rsp_pop;
  lookup_rsp_t lookup_rsp;
  logic lookup_rsp_ready;
  logic cas_rsp_ready;

  assign rsp_cookie = gc_cookie_t'(i_xrsp.cookie);

  mft_fifo #(
      .WIDTH($bits(lookup_rsp_t)),
      .DEPTH(CHECK_TAGS)
  ) u_lookup_rsp_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_xrsp_valid && !rsp_cookie.cas),
      .o_ready(lookup_rsp_ready),
      .i_data(lookup_rsp_t
'{
          tag: rsp_cookie.index[CHECK_W-1:0],
          old_entry: i_xrsp.old_entry,
          success: i_xrsp.success,
          poisoned: i_xrsp.poisoned
      }
      ),
      .o_valid(lookup_rsp_valid),
      .i_ready(lookup_rsp_pop),
      .o_data(lookup_rsp),
      .o_count(),
      .o_empty(),
      .o_full()
  );

  mft_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(GC_HANDLES)
  ) u_cas_rsp_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_xrsp_valid && rsp_cookie.cas),
      .o_ready(cas_rsp_ready),
      .i_data (rsp_cookie.index),
      .o_valid(o_cas_done_valid),
      .i_ready(i_cas_done_ready),
      .o_data (o_cas_done_index),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // lookup decision in two stages: the record read, then the compare
  logic first_valid_r;
  lookup_rsp_t first_r;
  logic first_move;
  logic second_valid_r;
  lookup_rsp_t second_r;
  check_rec_t second_rec_r;
  logic second_live;
  logic second_done;

  // A LOOKUP that met an AXI error other than SLVERR says nothing about the slot, so the slot is
  // relocated and the CAS decides. Dropping it could leave the entry on an erased block.
  assign second_live = !second_r.success ||
      (!second_r.poisoned && second_r.old_entry == entry_t'(second_rec_r.ppa));
  assign second_done = second_valid_r && (!second_live || i_live_ready);
  assign first_move = first_valid_r && (!second_valid_r || second_done);
  assign lookup_rsp_pop = lookup_rsp_valid && (!first_valid_r || first_move);

  // a held first stage reads its record again, so the RAM output always matches it
  assign rec_rd_en = lookup_rsp_pop || first_valid_r;
  assign rec_rd_addr = lookup_rsp_pop ? lookup_rsp.tag : first_r.tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_valid_r  <= 1'b0;
      second_valid_r <= 1'b0;
    end else begin
      if (lookup_rsp_pop) begin
        first_valid_r <= 1'b1;
      end else if (first_move) begin
        first_valid_r <= 1'b0;
      end
      if (first_move) begin
        second_valid_r <= 1'b1;
      end else if (second_done) begin
        second_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (lookup_rsp_pop) begin
      first_r <= lookup_rsp;
    end
    if (first_move) begin
      second_r <= first_r;
      second_rec_r <= rec_rd;
    end
  end

  assign o_live_valid = second_valid_r && second_live;
  assign o_live = gc_live_t'{
          ctx: second_rec_r.ctx,
          lba: second_rec_r.lba,
          ppa: second_rec_r.ppa
      };
  assign tag_free = second_done;
  assign tag_free_id = second_r.tag;

  logic unused_bits;
  assign unused_bits = ^{req_idx, rsp_cookie};

  // checks in flight per context
  logic [PENDING_W-1:0] pending_r[NUM_CTX];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        pending_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        pending_r[c] <= pending_r[c] + PENDING_W'(lookup_go && lookup_ctx == 1'(c)) -
            PENDING_W'(second_done && second_rec_r.ctx == 1'(c));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_idle[c] = pending_r[c] == '0;
    end
  end

  // checks
  a_lookup_rsp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_xrsp_valid && !rsp_cookie.cas |-> lookup_rsp_ready);
  a_cas_rsp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_xrsp_valid && rsp_cookie.cas |-> cas_rsp_ready);
  a_tag_free_not_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_free |-> !init_r);
  a_pending_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_r[0] <= PENDING_W'(CHECK_TAGS) && pending_r[1] <= PENDING_W'(CHECK_TAGS));
  a_live_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_live_valid && !i_live_ready |=> o_live_valid && $stable(
      o_live
  ));

  initial begin
    assert (CHECK_TAGS <= 2 ** INDEX_W && GC_HANDLES <= 2 ** INDEX_W && NUM_CTX == 2)
    else $error("mft_gc_check: tags and handles must fit the cookie index");
  end

endmodule
