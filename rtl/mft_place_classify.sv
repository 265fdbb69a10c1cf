module mft_place_classify
  import mft_pkg::*;
  import mft_place_pkg::*;
#(
    parameter bit          HOT_COLD = 1'b1,
    parameter int unsigned PENDING  = 64
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,
    input seq_t     i_seq_head,

    input  logic        i_punit_valid,
    output logic        o_punit_ready,
    input  place_unit_t i_punit,

    output logic        o_unit_valid,
    input  logic        i_unit_ready,
    output class_unit_t o_unit,

    // lookups of the replaced copy
    output logic       o_xreq_valid,
    input  logic       i_xreq_ready,
    output xlate_req_t o_xreq,
    input  logic       i_xrsp_valid,
    input  xlate_rsp_t i_xrsp,

    // open stamp of its superblock
    output logic     o_sbinfo_req_valid,
    input  logic     i_sbinfo_req_ready,
    output ppa_t     o_sbinfo_req,
    input  logic     i_sbinfo_rsp_valid,
    input  sb_info_t i_sbinfo_rsp
);

  if (!HOT_COLD) begin : g_single

    // every host write goes to the hot stream
    assign o_unit_valid = i_punit_valid;
    assign o_punit_ready = i_unit_ready;
    assign o_unit = '{cold: 1'b0, unit: i_punit};
    assign o_xreq_valid = 1'b0;
    assign o_xreq = '0;
    assign o_sbinfo_req_valid = 1'b0;
    assign o_sbinfo_req = '0;

    logic unused_inputs;
    assign unused_inputs = ^{i_cfg, i_seq_head, i_xreq_ready, i_xrsp_valid, i_xrsp,
                             i_sbinfo_req_ready, i_sbinfo_rsp_valid, i_sbinfo_rsp};

  end else begin : g_split

    localparam int unsigned INDEX_W = $clog2(PENDING);

    typedef logic [INDEX_W-1:0] index_t;

    typedef struct packed {
      index_t index;
      ppa_t   ppa;
    } query_t;

    typedef struct packed {
      index_t index;
      logic   cold;
    } decision_t;

    // input register
    logic in_valid;
    logic in_pop;
    place_unit_t in_unit;
    logic in_direct;
    mft_fifo #(
        .WIDTH($bits(place_unit_t)),
        .DEPTH(2)
    ) u_in (
        .i_clk  (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid(i_punit_valid),
        .o_ready(o_punit_ready),
        .i_data (i_punit),
        .o_valid(in_valid),
        .i_ready(in_pop),
        .o_data (in_unit),
        .o_count(),
        .o_empty(),
        .o_full ()
    );

    assign in_direct = in_unit.dealloc || in_unit.hot_hint;

    // free pending entries
    logic   init_r;
    index_t init_index_r;
    logic   free_push;
    index_t free_push_index;
    logic   free_valid;
    logic   free_pop;
    index_t free_index;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        init_r <= 1'b1;
        init_index_r <= '0;
      end else if (init_r) begin
        init_index_r <= init_index_r + 1'b1;
        if (32'(init_index_r) == PENDING - 1) begin
          init_r <= 1'b0;
        end
      end
    end
    mft_fifo #(
        .WIDTH(INDEX_W),
        .DEPTH(PENDING)
    ) u_free (
        .i_clk  (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid(free_push),
        .o_ready(),
        .i_data (free_push_index),
        .o_valid(free_valid),
        .i_ready(free_pop),
        .o_data (free_index),
        .o_count(),
        .o_empty(),
        .o_full ()
    );

    // lookup issue
    logic xreq_valid_r;
    xlate_req_t xreq_r;
    logic lookup_go;

    assign lookup_go = in_valid && !in_direct && free_valid && !init_r &&
        (!xreq_valid_r || i_xreq_ready);
    assign free_pop = lookup_go;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        xreq_valid_r <= 1'b0;
      end else if (lookup_go) begin
        xreq_valid_r <= 1'b1;
      end else if (i_xreq_ready) begin
        xreq_valid_r <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (lookup_go) begin
        xreq_r <= '{
            op: XOP_LOOKUP,
            lba: in_unit.lba,
            new_entry: '0,
            expected: '0,
            cookie: XL_COOKIE_W'(free_index)
        };
      end
    end

    assign o_xreq_valid = xreq_valid_r;
    assign o_xreq = xreq_r;

    // units waiting for their class
    logic pend_rd_en;
    index_t pend_rd_index;
    place_unit_t pend_rd_data;

    mft_ram_1r1w #(
        .WIDTH($bits(place_unit_t)),
        .DEPTH(PENDING)
    ) u_pending (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (pend_rd_en),
        .i_rd_addr(pend_rd_index),
        .o_rd_data(pend_rd_data),
        .i_wr_en  (lookup_go),
        .i_wr_addr(free_index),
        .i_wr_data(in_unit)
    );

    // lookup results, unmapped and poisoned copies are cold at once
    logic xrsp_cold;
    index_t xrsp_index;
    logic direct_cold_valid;
    logic direct_cold_pop;
    decision_t direct_cold;
    logic query_valid;
    query_t query;

    assign xrsp_index = i_xrsp.cookie[INDEX_W-1:0];
    assign xrsp_cold = i_xrsp.poisoned || i_xrsp.old_entry == ENTRY_UNMAPPED ||
        i_xrsp.old_entry == ENTRY_POISON;
    mft_fifo #(
        .WIDTH($bits(decision_t)),
        .DEPTH(PENDING)
    ) u_cold (
        .i_clk  (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid(i_xrsp_valid && xrsp_cold),
        .o_ready(),
        .i_data ({xrsp_index, 1'b1}),
        .o_valid(direct_cold_valid),
        .i_ready(direct_cold_pop),
        .o_data (direct_cold),
        .o_count(),
        .o_empty(),
        .o_full ()
    );
    mft_fifo #(
        .WIDTH($bits(query_t)),
        .DEPTH(PENDING)
    ) u_query (
        .i_clk  (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid(i_xrsp_valid && !xrsp_cold),
        .o_ready(),
        .i_data ({xrsp_index, ppa_t'(i_xrsp.old_entry)}),
        .o_valid(query_valid),
        .i_ready(query_valid && i_sbinfo_req_ready),
        .o_data (query),
        .o_count(),
        .o_empty(),
        .o_full ()
    );

    assign o_sbinfo_req_valid = query_valid;
    assign o_sbinfo_req = query.ppa;

    // superblock age against the hot window
    logic order_valid;
    index_t order_index;
    logic stamp_valid_r;
    index_t stamp_index_r;
    logic stamp_mapped_r;
    seq_t stamp_r;
    seq_t stamp_head_r;
    logic age_valid_r;
    index_t age_index_r;
    logic age_mapped_r;
    seq_t age_r;
    logic aged_valid;
    logic aged_pop;
    decision_t aged;
    mft_fifo #(
        .WIDTH(INDEX_W),
        .DEPTH(PENDING)
    ) u_order (
        .i_clk  (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid(query_valid && i_sbinfo_req_ready),
        .o_ready(),
        .i_data (query.index),
        .o_valid(order_valid),
        .i_ready(i_sbinfo_rsp_valid),
        .o_data (order_index),
        .o_count(),
        .o_empty(),
        .o_full ()
    );

    // The stamp arrives late from the block manager, so the response is registered before the
    // 48-bit subtract.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stamp_valid_r <= 1'b0;
        age_valid_r   <= 1'b0;
      end else begin
        stamp_valid_r <= i_sbinfo_rsp_valid;
        age_valid_r   <= stamp_valid_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_sbinfo_rsp_valid) begin
        stamp_index_r <= order_index;
        stamp_mapped_r <= i_sbinfo_rsp.mapped;
        stamp_r <= i_sbinfo_rsp.open_stamp;
        stamp_head_r <= i_seq_head;
      end
      if (stamp_valid_r) begin
        age_index_r <= stamp_index_r;
        age_mapped_r <= stamp_mapped_r;
        age_r <= stamp_head_r - stamp_r;
      end
    end
    mft_fifo #(
        .WIDTH($bits(decision_t)),
        .DEPTH(PENDING)
    ) u_aged (
        .i_clk  (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid(age_valid_r),
        .o_ready(),
        .i_data ({age_index_r, !(age_mapped_r && age_r < i_cfg.hot_window)}),
        .o_valid(aged_valid),
        .i_ready(aged_pop),
        .o_data (aged),
        .o_count(),
        .o_empty(),
        .o_full ()
    );

    // decided units leave through a small queue
    logic take_aged_r;
    logic decided_go;
    logic decided_from_aged;
    decision_t decided;
    logic read_valid_r;
    logic read_cold_r;
    logic class_valid;
    logic class_pop;
    class_unit_t class_unit;
    logic [1:0] class_count;

    assign decided_from_aged = aged_valid && (take_aged_r || !direct_cold_valid);
    assign decided = decided_from_aged ? aged : direct_cold;
    assign decided_go = (aged_valid || direct_cold_valid) &&
        (class_count + 2'(read_valid_r) < 2'd2);
    assign aged_pop = decided_go && decided_from_aged;
    assign direct_cold_pop = decided_go && !decided_from_aged;
    assign pend_rd_en = decided_go;
    assign pend_rd_index = decided.index;
    assign free_push = init_r || decided_go;
    assign free_push_index = init_r ? init_index_r : decided.index;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        take_aged_r  <= 1'b0;
        read_valid_r <= 1'b0;
      end else begin
        read_valid_r <= decided_go;
        if (decided_go) begin
          take_aged_r <= !decided_from_aged;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (decided_go) begin
        read_cold_r <= decided.cold;
      end
    end
    mft_fifo #(
        .WIDTH($bits(class_unit_t)),
        .DEPTH(2)
    ) u_class (
        .i_clk  (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid(read_valid_r),
        .o_ready(),
        .i_data ({read_cold_r, pend_rd_data}),
        .o_valid(class_valid),
        .i_ready(class_pop),
        .o_data (class_unit),
        .o_count(class_count),
        .o_empty(),
        .o_full ()
    );

    // output register shared by direct and decided units
    logic out_valid_r;
    class_unit_t out_r;
    logic out_load;
    logic prefer_class_r;
    logic take_class;
    logic direct_go;

    assign out_load = !out_valid_r || i_unit_ready;
    assign direct_go = in_valid && in_direct;
    assign take_class = class_valid && (prefer_class_r || !direct_go);
    assign class_pop = out_load && take_class;
    assign in_pop = lookup_go || (out_load && direct_go && !take_class);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_valid_r <= 1'b0;
        prefer_class_r <= 1'b0;
      end else if (out_load) begin
        out_valid_r <= class_valid || direct_go;
        if (class_valid || direct_go) begin
          prefer_class_r <= !take_class;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (out_load) begin
        out_r <= take_class ? class_unit : '{cold: 1'b0, unit: in_unit};
      end
    end

    assign o_unit_valid = out_valid_r;
    assign o_unit = out_r;

    logic unused_inputs;
    assign unused_inputs = ^{i_cfg, i_xrsp.success, i_xrsp.cookie, i_sbinfo_rsp.sb};

    // checks
    a_xrsp_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_xrsp_valid |-> i_xrsp.cookie < XL_COOKIE_W'(PENDING));
    a_sbinfo_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sbinfo_rsp_valid |-> order_valid);
    a_xreq_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_xreq_valid && !i_xreq_ready |=> o_xreq_valid && $stable(
        o_xreq
    ));
    a_sbinfo_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_sbinfo_req_valid && !i_sbinfo_req_ready |=> o_sbinfo_req_valid && $stable(
        o_sbinfo_req
    ));
    a_unit_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_unit_valid && !i_unit_ready |=> o_unit_valid && $stable(
        o_unit
    ));
    a_class_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) read_valid_r |-> class_count < 2'd2);

  end

  // checks
  a_punit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_punit_valid && !o_punit_ready |=> i_punit_valid && $stable(
      i_punit
  ));

  // merge fairness
  if (HOT_COLD) begin : g_merge_checks
    logic class_load;
    logic direct_load;
    logic conflict;
    logic last_known_r;
    logic last_class_r;

    assign class_load = g_split.out_load && g_split.take_class;
    assign direct_load = g_split.out_load && g_split.direct_go && !g_split.take_class;
    assign conflict = g_split.out_load && g_split.class_valid && g_split.direct_go;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        last_known_r <= 1'b0;
        last_class_r <= 1'b0;
      end else if (class_load || direct_load) begin
        last_known_r <= 1'b1;
        last_class_r <= class_load;
      end
    end

    // a conflict goes to the path that did not fill the output last, so neither path starves
    a_merge_alternates :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        conflict && last_known_r |-> class_load != last_class_r);
  end

endmodule
