// Drives mft_hazard at small sizes from free choice inputs that are legal by construction, and
// reports each ordering rule on o_ok. The same inputs come from a solver in the proof and from a
// random source in simulation, where the concurrent assertions below check the rules.
module hazard_harness
  import mft_pkg::*;
#(
    parameter  int UNITS    = 4,
    parameter  int NUM_ORD  = 5,
    localparam int IDX_W    = $clog2(UNITS),
    localparam int ORD_W    = $clog2(NUM_ORD + 1),
    localparam int NUM_LBAS = 2,
    localparam int NUM_OK   = 8
) (
    input logic clk,
    input logic rst_n,

    input logic       in_unit_go,
    input logic [1:0] in_unit_op,
    input logic       in_unit_lba,

    input logic in_punit_ready,
    input logic in_xlook_ready,
    input logic in_xcommit_ready,
    input logic in_done_ready,
    input logic in_job_ready,
    input logic in_holder_ready,

    input logic             in_seq_go,
    input logic [IDX_W-1:0] in_seq_idx,
    input logic             in_prog_go,
    input logic [IDX_W-1:0] in_prog_idx,
    input logic             in_look_go,
    input logic [IDX_W-1:0] in_look_idx,
    input logic [      1:0] in_look_kind,
    input logic             in_commit_go,
    input logic [IDX_W-1:0] in_commit_idx,
    input logic             in_drop_go,
    input logic [IDX_W-1:0] in_drop_idx,

    output logic [NUM_OK-1:0] o_ok,
    output logic [ ORD_W-1:0] o_arrivals,
    output logic [       3:0] o_updates,
    output logic [       3:0] o_cover
);

  // design under test
  logic unit_valid;
  logic unit_ready;
  host_unit_t unit;
  logic punit_valid;
  place_unit_t punit;
  logic seq_valid;
  logic seq_ready;
  seq_report_t seq_report;
  logic prog_valid;
  logic prog_ready;
  prog_report_t prog_report;
  logic xlook_valid;
  xlate_req_t xlook;
  logic look_rsp_valid;
  xlate_rsp_t look_rsp;
  logic xcommit_valid;
  xlate_req_t xcommit;
  logic commit_rsp_valid;
  xlate_rsp_t commit_rsp;
  logic unused_done_valid;
  unit_done_t unused_done;
  logic unused_job_valid;
  sched_job_t unused_job;
  logic unused_holder_valid;
  holder_t unused_holder;
  logic unused_drained;
  logic unused_epoch;
  logic unused_full;

  logic drop_valid;
  logic drop_ready;
  logic [IDX_W-1:0] drop_idx;
  logic drop_rsp_valid;
  logic drop_rsp_drop;
  logic drop_free_valid;
  handle_t drop_free_handle;
  logic unused_log_valid;
  log_entry_t unused_log;

  mft_hazard #(
      .UNITS      (UNITS),
      .BUCKETS    (1),
      .CAM_ENTRIES(1),
      .RSP_DEPTH  (2)
  ) u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_unit_valid          (unit_valid),
      .o_unit_ready          (unit_ready),
      .i_unit                (unit),
      .o_punit_valid         (punit_valid),
      .i_punit_ready         (in_punit_ready),
      .o_punit               (punit),
      .i_seq_report_valid    (seq_valid),
      .o_seq_report_ready    (seq_ready),
      .i_seq_report          (seq_report),
      .i_prog_report_valid   (prog_valid),
      .o_prog_report_ready   (prog_ready),
      .i_prog_report         (prog_report),
      .i_drop_query_valid    (drop_valid),
      .o_drop_query_ready    (drop_ready),
      .i_drop_query_idx      (hz_idx_t'(drop_idx)),
      .o_drop_rsp_valid      (drop_rsp_valid),
      .o_drop_rsp_drop       (drop_rsp_drop),
      .o_xlook_valid         (xlook_valid),
      .i_xlook_ready         (in_xlook_ready),
      .o_xlook               (xlook),
      .i_xlook_rsp_valid     (look_rsp_valid),
      .i_xlook_rsp           (look_rsp),
      .o_xcommit_valid       (xcommit_valid),
      .i_xcommit_ready       (in_xcommit_ready),
      .o_xcommit             (xcommit),
      .i_xcommit_rsp_valid   (commit_rsp_valid),
      .i_xcommit_rsp         (commit_rsp),
      .o_hz_done_valid       (unused_done_valid),
      .i_hz_done_ready       (in_done_ready),
      .o_hz_done             (unused_done),
      .o_read_job_valid      (unused_job_valid),
      .i_read_job_ready      (in_job_ready),
      .o_read_job            (unused_job),
      .o_holder_release_valid(unused_holder_valid),
      .i_holder_release_ready(in_holder_ready),
      .o_holder_release      (unused_holder),
      .o_drop_free_valid     (drop_free_valid),
      .i_drop_free_ready     (1'b1),
      .o_drop_free_handle    (drop_free_handle),
      .o_log_valid           (unused_log_valid),
      .i_log_ready           (1'b1),
      .o_log                 (unused_log),
      .i_read_retire_valid   (1'b0),
      .i_read_retire         (1'b0),
      .i_epoch_flip          (1'b0),
      .o_epoch_drained       (unused_drained),
      .o_epoch               (unused_epoch),
      .o_seq_wait            (),
      .o_table_full          (unused_full)
  );

  logic unit_fire;
  logic punit_fire;
  logic seq_fire;
  logic prog_fire;
  logic look_fire;
  logic commit_fire;
  logic drop_fire;

  assign unit_fire = unit_valid && unit_ready;
  assign punit_fire = punit_valid && in_punit_ready;
  assign seq_fire = seq_valid && seq_ready;
  assign prog_fire = prog_valid && prog_ready;
  assign look_fire = xlook_valid && in_xlook_ready;
  assign commit_fire = xcommit_valid && in_xcommit_ready;
  assign drop_fire = drop_valid && drop_ready;

  // arrivals in acceptance order
  logic [ORD_W-1:0] arrivals_r;
  logic [NUM_ORD-1:0] arr_read_r;
  logic [NUM_ORD-1:0] arr_lba_r;
  logic [NUM_ORD-1:0][3:0] arr_need_r;
  logic [NUM_ORD-1:0] arr_seq_r;
  logic [NUM_LBAS-1:0][3:0] wd_arrived_r;
  logic [NUM_LBAS-1:0][3:0] updates_sent_r;
  logic [NUM_LBAS-1:0][3:0] updates_done_r;
  logic [NUM_LBAS-1:0][3:0] lookups_sent_r;
  logic [NUM_LBAS-1:0][3:0] lookups_done_r;
  logic [NUM_LBAS-1:0][15:0] resolved_r;
  logic [NUM_LBAS-1:0][15:0] settled_r;
  logic [NUM_LBAS-1:0][15:0] committed_r;
  logic [NUM_ORD-1:0] dropped_ord_r;
  logic [NUM_ORD-1:0] freed_ord_r;

  // units by hazard index
  logic [UNITS-1:0] sent_r;
  logic [UNITS-1:0] write_r;
  logic [UNITS-1:0] seq_claimed_r;
  logic [UNITS-1:0] seq_done_r;
  logic [UNITS-1:0] prog_claimed_r;
  logic [UNITS-1:0] prog_done_r;
  logic [UNITS-1:0] look_open_r;
  logic [UNITS-1:0] look_lba_r;
  logic [UNITS-1:0] commit_open_r;
  logic [UNITS-1:0] commit_lba_r;
  logic [UNITS-1:0][ORD_W-1:0] ord_of_r;
  logic [UNITS-1:0][3:0] rank_of_r;
  logic [UNITS-1:0] dropped_r;
  logic query_open_r;
  logic [IDX_W-1:0] query_idx_r;
  logic drop_legal;
  logic prog_legal;

  // unit channel
  logic unit_lba;
  logic unit_read;

  assign unit_read = in_unit_op == 2'd0 || in_unit_op == 2'd3;
  assign unit_lba  = in_unit_lba;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unit_valid <= 1'b0;
      unit <= '0;
    end else if (!unit_valid || unit_ready) begin
      unit_valid <= 1'b0;
      if (in_unit_go && 32'(arrivals_r) + 32'(unit_fire) < NUM_ORD) begin
        unit_valid <= 1'b1;
        unit.op <= unit_read ? UOP_READ : unit_op_e'(in_unit_op);
        unit.fua <= in_unit_op == 2'd1 && in_unit_lba;
        unit.lba <= lba_t'(unit_lba);
        unit.handle <= handle_t'(32'(arrivals_r) + 32'(unit_fire));
        unit.tag <= tag_t'(32'(arrivals_r) + 32'(unit_fire));
        // the per-LBA rank of a write or deallocate, or the writes ahead of a read
        unit.offset <= COUNT_W'(wd_arrived_r[unit_lba]) +
            COUNT_W'(unit_fire && unit.lba[0] == unit_lba && unit.op != UOP_READ);
      end
    end
  end

  // placement reports, each legal by construction
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_valid   <= 1'b0;
      prog_valid  <= 1'b0;
      seq_report  <= '0;
      prog_report <= '0;
    end else begin
      if (!seq_valid || seq_ready) begin
        seq_valid <= in_seq_go && sent_r[in_seq_idx] && !seq_claimed_r[in_seq_idx] &&
            !(punit_fire && punit.hz_idx[IDX_W-1:0] == in_seq_idx);
        seq_report.hz_idx <= hz_idx_t'(in_seq_idx);
        seq_report.holder <= holder_t'(in_seq_idx);
      end
      if (!prog_valid || prog_ready) begin
        prog_valid <= prog_legal;
        prog_report.hz_idx <= hz_idx_t'(in_prog_idx);
        prog_report.ppa <= ppa_t'(32'(in_prog_idx));
      end
    end
  end

  // Drop queries go one at a time, each for a sequenced write without its program report, and
  // that unit gets no program report until the answer is re-place.
  assign drop_legal = in_drop_go && !drop_valid && !query_open_r && sent_r[in_drop_idx] &&
      write_r[in_drop_idx] && seq_done_r[in_drop_idx] && !prog_claimed_r[in_drop_idx] &&
      !dropped_r[in_drop_idx] && !(prog_legal && in_prog_idx == in_drop_idx);
  assign prog_legal = in_prog_go && seq_done_r[in_prog_idx] && write_r[in_prog_idx] &&
      !prog_claimed_r[in_prog_idx] && !dropped_r[in_prog_idx] &&
      !((drop_valid || query_open_r) && query_idx_r == in_prog_idx);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_valid <= 1'b0;
      drop_idx   <= '0;
    end else if (!drop_valid || drop_ready) begin
      drop_valid <= drop_legal;
      drop_idx   <= in_drop_idx;
    end
  end

  // translation responses, one cycle or more after their request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_rsp_valid <= 1'b0;
      commit_rsp_valid <= 1'b0;
      look_rsp <= '0;
      commit_rsp <= '0;
    end else begin
      look_rsp_valid <= in_look_go && look_open_r[in_look_idx];
      look_rsp.success <= 1'b1;
      look_rsp.cookie <= XL_COOKIE_W'(in_look_idx);
      look_rsp.old_entry <= in_look_kind == 2'd1 ? ENTRY_UNMAPPED :
          in_look_kind == 2'd2 ? ENTRY_POISON : entry_t'(32'(in_look_idx));
      commit_rsp_valid <= in_commit_go && commit_open_r[in_commit_idx];
      commit_rsp.success <= 1'b1;
      commit_rsp.cookie <= XL_COOKIE_W'(in_commit_idx);
    end
  end

  // bookkeeping
  logic [IDX_W-1:0] punit_idx;
  logic [IDX_W-1:0] look_idx;
  logic [IDX_W-1:0] commit_idx;
  logic punit_lba;
  logic look_lba;
  logic commit_lba;
  logic query_lba;
  logic [ORD_W-1:0] query_ord;
  logic [ORD_W-1:0] freed_ord;

  assign punit_idx  = punit.hz_idx[IDX_W-1:0];
  assign look_idx   = xlook.cookie[IDX_W-1:0];
  assign commit_idx = xcommit.cookie[IDX_W-1:0];
  assign punit_lba  = punit.lba[0];
  assign look_lba   = xlook.lba[0];
  assign commit_lba = xcommit.lba[0];
  assign query_ord  = ord_of_r[query_idx_r];
  assign query_lba  = arr_lba_r[query_ord];
  assign freed_ord  = ORD_W'(drop_free_handle);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrivals_r <= '0;
      arr_read_r <= '0;
      arr_lba_r <= '0;
      arr_need_r <= '0;
      arr_seq_r <= '0;
      wd_arrived_r <= '0;
      updates_sent_r <= '0;
      updates_done_r <= '0;
      lookups_sent_r <= '0;
      lookups_done_r <= '0;
      sent_r <= '0;
      write_r <= '0;
      seq_claimed_r <= '0;
      seq_done_r <= '0;
      prog_claimed_r <= '0;
      prog_done_r <= '0;
      look_open_r <= '0;
      look_lba_r <= '0;
      commit_open_r <= '0;
      commit_lba_r <= '0;
      ord_of_r <= '0;
      rank_of_r <= '0;
      dropped_r <= '0;
      query_open_r <= 1'b0;
      query_idx_r <= '0;
      resolved_r <= '0;
      settled_r <= '0;
      committed_r <= '0;
      dropped_ord_r <= '0;
      freed_ord_r <= '0;
    end else begin
      if (unit_fire) begin
        arrivals_r <= arrivals_r + 1'b1;
        arr_read_r[arrivals_r] <= unit.op == UOP_READ;
        arr_lba_r[arrivals_r] <= unit.lba[0];
        arr_need_r[arrivals_r] <= wd_arrived_r[unit.lba[0]];
        if (unit.op != UOP_READ) begin
          wd_arrived_r[unit.lba[0]] <= wd_arrived_r[unit.lba[0]] + 1'b1;
        end
      end
      if (punit_fire) begin
        sent_r[punit_idx] <= 1'b1;
        write_r[punit_idx] <= !punit.dealloc;
        ord_of_r[punit_idx] <= ORD_W'(punit.tag);
        rank_of_r[punit_idx] <= punit.offset[3:0];
        seq_claimed_r[punit_idx] <= 1'b0;
        seq_done_r[punit_idx] <= 1'b0;
        prog_claimed_r[punit_idx] <= 1'b0;
        prog_done_r[punit_idx] <= 1'b0;
        dropped_r[punit_idx] <= 1'b0;
      end
      if (!seq_valid || seq_ready) begin
        if (in_seq_go && sent_r[in_seq_idx] && !seq_claimed_r[in_seq_idx] &&
            !(punit_fire && punit_idx == in_seq_idx)) begin
          seq_claimed_r[in_seq_idx] <= 1'b1;
        end
      end
      if (seq_fire) begin
        seq_done_r[seq_report.hz_idx[IDX_W-1:0]] <= 1'b1;
        arr_seq_r[ord_of_r[seq_report.hz_idx[IDX_W-1:0]]] <= 1'b1;
      end
      if ((!prog_valid || prog_ready) && prog_legal) begin
        prog_claimed_r[in_prog_idx] <= 1'b1;
      end
      if (prog_fire) begin
        prog_done_r[prog_report.hz_idx[IDX_W-1:0]] <= 1'b1;
      end
      if (look_fire) begin
        look_open_r[look_idx] <= 1'b1;
        look_lba_r[look_idx] <= look_lba;
        lookups_sent_r[look_lba] <= lookups_sent_r[look_lba] + 1'b1;
      end
      if (in_look_go && look_open_r[in_look_idx]) begin
        look_open_r[in_look_idx] <= 1'b0;
        lookups_done_r[look_lba_r[in_look_idx]] <= lookups_done_r[look_lba_r[in_look_idx]] + 1'b1;
      end
      if (commit_fire) begin
        commit_open_r[commit_idx] <= 1'b1;
        commit_lba_r[commit_idx] <= commit_lba;
        updates_sent_r[commit_lba] <= updates_sent_r[commit_lba] + 1'b1;
        resolved_r[commit_lba][rank_of_r[commit_idx]] <= 1'b1;
      end
      if ((!drop_valid || drop_ready) && drop_legal) begin
        query_idx_r <= in_drop_idx;
      end
      if (drop_fire) begin
        query_open_r <= 1'b1;
      end
      // a dropped unit resolves its rank as if committed
      if (drop_rsp_valid) begin
        query_open_r <= 1'b0;
        if (drop_rsp_drop) begin
          dropped_r[query_idx_r] <= 1'b1;
          dropped_ord_r[query_ord] <= 1'b1;
          resolved_r[query_lba][rank_of_r[query_idx_r]] <= 1'b1;
          settled_r[query_lba][rank_of_r[query_idx_r]] <= 1'b1;
        end
      end
      if (drop_free_valid) begin
        freed_ord_r[freed_ord] <= 1'b1;
      end
      // a committed unit gives its index back
      if (in_commit_go && commit_open_r[in_commit_idx]) begin
        commit_open_r[in_commit_idx] <= 1'b0;
        updates_done_r[commit_lba_r[in_commit_idx]] <=
            updates_done_r[commit_lba_r[in_commit_idx]] + 1'b1;
        settled_r[commit_lba_r[in_commit_idx]][rank_of_r[in_commit_idx]] <= 1'b1;
        committed_r[commit_lba_r[in_commit_idx]][rank_of_r[in_commit_idx]] <= 1'b1;
        sent_r[in_commit_idx] <= 1'b0;
        seq_claimed_r[in_commit_idx] <= 1'b0;
        seq_done_r[in_commit_idx] <= 1'b0;
        prog_claimed_r[in_commit_idx] <= 1'b0;
        prog_done_r[in_commit_idx] <= 1'b0;
      end
    end
  end

  // rules
  logic [3:0] reads_clear;
  logic [3:0] reads_ahead;
  logic wd_ahead_sequenced;
  logic ranks_below;
  logic successor_seen;
  logic successor_wd;

  // settled ranks count from the lowest, so a read is clear once every rank below its need is
  function automatic logic ranks_settled(input logic [15:0] settled, input logic [3:0] need);
    ranks_settled = 1'b1;
    for (int q = 0; q < NUM_ORD; q++) begin
      if (32'(q) < 32'(need) && !settled[q]) begin
        ranks_settled = 1'b0;
      end
    end
  endfunction

  always_comb begin
    reads_clear = '0;
    reads_ahead = '0;
    wd_ahead_sequenced = 1'b1;
    ranks_below = 1'b1;
    successor_seen = 1'b0;
    successor_wd = 1'b0;
    for (int q = 0; q < NUM_ORD; q++) begin
      if (32'(q) < 32'(rank_of_r[commit_idx]) && !resolved_r[commit_lba][q]) begin
        ranks_below = 1'b0;
      end
    end
    for (int k = 0; k < NUM_ORD; k++) begin
      if (32'(k) < 32'(arrivals_r) && arr_read_r[k] && arr_lba_r[k] == look_lba && ranks_settled(
              settled_r[look_lba], arr_need_r[k]
          )) begin
        reads_clear = reads_clear + 1'b1;
      end
      // the first arrival of the same LBA after the queried unit
      if (32'(k) > 32'(query_ord) && 32'(k) < 32'(arrivals_r) && arr_lba_r[k] == query_lba &&
          !successor_seen) begin
        successor_seen = 1'b1;
        successor_wd   = !arr_read_r[k];
      end
      if (32'(k) < 32'(punit.tag) && 32'(k) < 32'(arrivals_r) && arr_lba_r[k] == punit_lba) begin
        if (arr_read_r[k]) begin
          reads_ahead = reads_ahead + 1'b1;
        end else if (!arr_seq_r[k]) begin
          wd_ahead_sequenced = 1'b0;
        end
      end
    end
  end

  logic ok_update_rank;
  logic ok_update_after_commit;
  logic ok_update_after_program;
  logic ok_lookup_after_commit;
  logic ok_place_after_sequence;
  logic ok_place_after_translation;
  logic ok_drop_successor;
  logic ok_drop_free;
  logic [3:0] freed_rank;
  logic freed_lba;
  logic freed_replaced;

  always_comb begin
    freed_rank = '0;
    freed_lba = arr_lba_r[freed_ord];
    freed_replaced = 1'b0;
    for (int k = 0; k < NUM_ORD; k++) begin
      if (32'(k) < 32'(freed_ord) && arr_lba_r[k] == freed_lba && !arr_read_r[k]) begin
        freed_rank = freed_rank + 1'b1;
      end
    end
    for (int q = 0; q < NUM_ORD; q++) begin
      if (32'(q) > 32'(freed_rank) && committed_r[freed_lba][q]) begin
        freed_replaced = 1'b1;
      end
    end
  end

  // the k-th update of an LBA belongs to its k-th write or deallocate
  assign ok_update_rank = !commit_fire ||
      (ranks_below && !resolved_r[commit_lba][rank_of_r[commit_idx]] && !dropped_r[commit_idx]);
  assign ok_update_after_commit = !commit_fire ||
      updates_done_r[commit_lba] == updates_sent_r[commit_lba];
  assign ok_update_after_program = !commit_fire ||
      (seq_done_r[commit_idx] && (!write_r[commit_idx] || prog_done_r[commit_idx]));
  // no read passes an earlier write or deallocate
  assign ok_lookup_after_commit = !look_fire || lookups_sent_r[look_lba] < reads_clear;
  assign ok_place_after_sequence = !punit_fire || wd_ahead_sequenced;
  assign ok_place_after_translation = !punit_fire || lookups_done_r[punit_lba] >= reads_ahead;
  // a drop needs a write or deallocate right behind, and a dropped handle comes back only after a
  // later unit of its LBA has committed
  assign ok_drop_successor = !(drop_rsp_valid && drop_rsp_drop) || (successor_seen && successor_wd);
  assign ok_drop_free = !drop_free_valid || (32'(freed_ord) < NUM_ORD &&
      dropped_ord_r[freed_ord] && !freed_ord_r[freed_ord] && freed_replaced);

  assign o_ok = {
    ok_drop_free,
    ok_drop_successor,
    ok_place_after_translation,
    ok_place_after_sequence,
    ok_lookup_after_commit,
    ok_update_after_program,
    ok_update_after_commit,
    ok_update_rank
  };
  assign o_arrivals = arrivals_r;
  assign o_updates = updates_sent_r[0] + updates_sent_r[1];

  // reachability marks: two updates of one LBA, a lookup behind a committed update, a drop and a
  // dropped handle released
  logic [3:0] cover_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cover_r <= '0;
    end else begin
      if (commit_fire && updates_sent_r[commit_lba] != '0) begin
        cover_r[0] <= 1'b1;
      end
      if (look_fire && updates_done_r[look_lba] != '0) begin
        cover_r[1] <= 1'b1;
      end
      if (drop_rsp_valid && drop_rsp_drop) begin
        cover_r[2] <= 1'b1;
      end
      if (drop_free_valid) begin
        cover_r[3] <= 1'b1;
      end
    end
  end

  assign o_cover = cover_r;

  logic unused_bits;

  assign unused_bits = ^{
    unused_done_valid,
    unused_done,
    unused_job_valid,
    unused_job,
    unused_holder_valid,
    unused_holder,
    unused_drained,
    unused_epoch,
    unused_full,
    drop_free_handle,
    unused_log_valid,
    unused_log,
    punit,
    xlook,
    xcommit
  };

`ifndef FORMAL
  a_update_rank :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_fire |-> ranks_below && !resolved_r[commit_lba][rank_of_r[commit_idx]] &&
      !dropped_r[commit_idx]);
  a_update_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_fire |-> updates_done_r[commit_lba] == updates_sent_r[commit_lba]);
  a_update_after_program :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_fire |-> seq_done_r[commit_idx] && (!write_r[commit_idx] || prog_done_r[commit_idx]));
  a_lookup_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_fire |-> lookups_sent_r[look_lba] < reads_clear);
  a_place_after_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) punit_fire |-> wd_ahead_sequenced);
  a_place_after_translation :
  assert property (@(posedge clk) disable iff (!rst_n)
      punit_fire |-> lookups_done_r[punit_lba] >= reads_ahead);
  a_drop_successor :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_rsp_valid && drop_rsp_drop |-> successor_seen && successor_wd);
  a_drop_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_free_valid |-> dropped_ord_r[freed_ord] && !freed_ord_r[freed_ord] && freed_replaced);
`endif

endmodule
