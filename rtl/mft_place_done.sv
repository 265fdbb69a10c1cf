module mft_place_done
  import mft_pkg::*;
  import mft_place_pkg::*;
#(
    parameter  int unsigned GROUPS      = NUM_GROUPS,
    localparam int unsigned SLOT_ADDR_W = $clog2(GROUPS * SLOTS_PER_GROUP)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // group buffer writes
    input logic                          i_slot_wr_en,
    input logic        [SLOT_ADDR_W-1:0] i_slot_wr_addr,
    input place_slot_t                   i_slot_wr,
    input logic                          i_meta_wr_en,
    input group_t                        i_meta_wr_group,
    input group_meta_t                   i_meta_wr,

    input  logic        i_prog_done_valid,
    output logic        o_prog_done_ready,
    input  sched_done_t i_prog_done,

    // planes left out of each skipped group
    input logic [PLANES_PER_DIE-1:0] i_skipped[GROUPS],

    // each completion once it is judged
    output logic                             o_judged_valid,
    output group_t                           o_judged_group,
    output logic        [               1:0] o_judged_stream,
    output die_id_t                          o_judged_die,
    output sb_t                              o_judged_sb,
    output die_blocks_t                      o_judged_blocks,
    output logic        [PLANES_PER_DIE-1:0] o_judged_failed,

    output logic         o_prog_report_valid,
    input  logic         i_prog_report_ready,
    output prog_report_t o_prog_report,
    output logic         o_hfree_valid,
    input  logic         i_hfree_ready,
    output handle_t      o_hfree_handle,
    output logic         o_stream_done_valid,
    input  logic         i_stream_done_ready,
    output stream_done_t o_stream_done,

    output logic                 o_release_valid,
    output group_release_t       o_release,
    output logic                 o_summary_done_valid,
    output logic           [1:0] o_summary_done_stream,
    output die_id_t              o_summary_done_die,

    output logic       o_fail_valid,
    input  logic       i_fail_ready,
    output prog_fail_t o_fail,

    output logic          o_replace_valid,
    input  logic          i_replace_ready,
    output replace_slot_t o_replace,

    output logic    o_drop_query_valid,
    input  logic    i_drop_query_ready,
    output hz_idx_t o_drop_query_idx,
    input  logic    i_drop_rsp_valid,
    input  logic    i_drop_rsp_drop,
    input  logic    i_drop_free_valid,
    output logic    o_drop_free_ready,
    input  handle_t i_drop_free_handle,

    output logic o_ev_host_slot,
    output logic o_ev_reloc_slot,
    output logic o_ev_pad_slot,
    output logic o_ev_meta_slot
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned DROP_DEPTH = 8;
  localparam int unsigned DROP_COUNT_W = $clog2(DROP_DEPTH + 1);

  typedef enum logic [2:0] {
    IDLE,
    META,
    WALK,
    FAIL,
    FINISH
  } state_e;

  state_e state_r;
  group_t group_r;
  logic success_r;
  logic [PLANES_PER_DIE-1:0] skip_mask_r;
  logic skipped;
  logic [PLANES_PER_DIE-1:0] walk_mask;
  fill_t position;
  group_meta_t meta;
  logic accept;
  fill_t index;
  logic [1:0] page;
  logic [PLANE_W-1:0] plane;
  logic [SLOT_W-1:0] slot;
  logic last;
  logic op_issue;
  logic op_data;
  logic op_host;
  logic op_stream;
  logic [OUT_COUNT_W-1:0] report_count;
  logic [OUT_COUNT_W-1:0] hfree_count;
  logic [OUT_COUNT_W-1:0] stream_count;
  logic room;
  logic op_valid_r;
  logic [PAGE_W-1:0] summary_pages;
  logic [PLANES_PER_DIE-1:0] fail_mask_r;
  logic rp_release;
  logic rp_valid_r;
  logic rp_anchor;
  logic [1:0] rp_out_stream_r;
  logic drop_free;
  logic [OUT_COUNT_W-1:0] hfree_pending;

  assign accept = i_prog_done_valid && o_prog_done_ready;
  assign o_prog_done_ready = state_r == IDLE;

  mft_ram_1r1w #(
      .WIDTH($bits(group_meta_t)),
      .DEPTH(GROUPS)
  ) u_meta (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (accept),
      .i_rd_addr(i_prog_done.ctx[$clog2(GROUPS)-1:0]),
      .o_rd_data(meta),
      .i_wr_en  (i_meta_wr_en),
      .i_wr_addr(i_meta_wr_group[$clog2(GROUPS)-1:0]),
      .i_wr_data(i_meta_wr)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IDLE;
    end else begin
      case (state_r)
        IDLE: if (accept) state_r <= META;
        META: state_r <= success_r && walk_mask != '0 ? WALK : FAIL;
        WALK: if (op_issue && last) state_r <= skipped ? FAIL : FINISH;
        FAIL: if (i_fail_ready || success_r) state_r <= meta.summary ? FINISH : IDLE;
        default: state_r <= IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      group_r     <= i_prog_done.ctx[GROUP_W-1:0];
      success_r   <= i_prog_done.status == CST_CLEAN || i_prog_done.status == CST_CORRECTED;
      skip_mask_r <= i_skipped[i_prog_done.ctx[$clog2(GROUPS)-1:0]];
      fail_mask_r <= i_prog_done.status == CST_PROGRAM_FAIL ? i_prog_done.plane_mask : '0;
    end
  end

  // A skipped group was programmed on the planes it kept, each operation with the slot of its
  // sealed position. Their slots complete as in any group, and the slots of the skipped planes
  // are then placed again as for a failed program, with no notice.
  assign skipped   = skip_mask_r != '0;
  assign walk_mask = meta.blocks.plane_mask & ~skip_mask_r;
  assign position  = skipped ? sealed_position(meta.blocks.plane_mask, page, plane, slot) : index;

  mft_place_walk u_walk (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(state_r == META),
      .i_mask (walk_mask),
      .i_slots(skipped ? group_slots(walk_mask) : meta.slots),
      .i_step (op_issue),
      .o_index(index),
      .o_page (page),
      .o_plane(plane),
      .o_slot (slot),
      .o_last (last)
  );

  // one slot a cycle while its outputs have room
  assign op_data = position < meta.fill;
  assign op_host = meta.stream == STREAM_HOT || meta.stream == STREAM_COLD;
  assign op_stream = !op_host;
  // the walk counts a waiting handle of a dropped write, which keeps the merge off its issue timing
  assign hfree_pending = OUT_COUNT_W'(op_valid_r) + OUT_COUNT_W'(i_drop_free_valid);
  assign room = report_count + OUT_COUNT_W'(op_valid_r) < OUT_COUNT_W'(OUT_DEPTH) &&
      hfree_count + hfree_pending < OUT_COUNT_W'(OUT_DEPTH) &&
      stream_count + OUT_COUNT_W'(op_valid_r || rp_valid_r) < OUT_COUNT_W'(OUT_DEPTH);
  assign op_issue = state_r == WALK && room;
  assign summary_pages = (i_cfg.pages + PAGE_W'(60)) >> 6;

  // slot read
  logic [SLOT_ADDR_W-1:0] rd_addr;
  place_slot_t rd_data;
  logic op_data_r;
  logic op_summary_r;
  ppa_t op_ppa_r;

  // the re-placement reader takes the slot ram in cycles the walk leaves free
  logic rp_issue;
  group_t rp_group_r;
  fill_t rp_index_r;

  assign rd_addr = op_issue && op_data ?
      SLOT_ADDR_W'(group_r) * SLOT_ADDR_W'(SLOTS_PER_GROUP) + SLOT_ADDR_W'(position) :
      SLOT_ADDR_W'(rp_group_r) * SLOT_ADDR_W'(SLOTS_PER_GROUP) + SLOT_ADDR_W'(rp_index_r);

  mft_ram_1r1w #(
      .WIDTH($bits(place_slot_t)),
      .DEPTH(GROUPS * SLOTS_PER_GROUP)
  ) u_slots (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  ((op_issue && op_data) || rp_issue),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (i_slot_wr_en),
      .i_wr_addr(i_slot_wr_addr),
      .i_wr_data(i_slot_wr)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
    end else begin
      op_valid_r <= op_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_issue) begin
      op_data_r <= op_data;
      op_summary_r <= meta.summary && PAGE_W'(position) < summary_pages;
      op_ppa_r <= '{
          channel: meta.die_id[DIE_ID_W-1-:CHANNEL_W],
          die: meta.die_id[DIE_W-1:0],
          plane: plane,
          block: meta.blocks.block[plane],
          page: meta.page_base + PAGE_W'(page),
          slot: slot
      };
    end
  end

  // reports, handle releases and other streams' completions
  logic report_push;
  logic hfree_push;
  logic stream_push;
  prog_report_t report_in;
  stream_done_t stream_in;

  assign report_push = op_valid_r && op_data_r && op_host;
  assign hfree_push = report_push || drop_free;

  // handles of dropped writes take the release queue in cycles the walk does not
  assign drop_free = i_drop_free_valid && !report_push && hfree_count < OUT_COUNT_W'(OUT_DEPTH);
  assign o_drop_free_ready = drop_free;

  assign stream_push = (op_valid_r && op_data_r && op_stream) || (rp_valid_r && rp_anchor);
  assign report_in = '{hz_idx: rd_data.aux[HZ_IDX_W-1:0], ppa: op_ppa_r};
  assign stream_in = '{
          stream: rp_valid_r ? rp_out_stream_r : meta.stream,
          kind: rd_data.kind,
          lba: rd_data.lba,
          handle: rd_data.handle,
          aux: rd_data.aux,
          ppa: rp_valid_r ? ppa_t'('1) : op_ppa_r,
          failed: rp_valid_r
      };
  mft_fifo #(
      .WIDTH($bits(prog_report_t)),
      .DEPTH(OUT_DEPTH)
  ) u_report (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(report_push),
      .o_ready(),
      .i_data (report_in),
      .o_valid(o_prog_report_valid),
      .i_ready(i_prog_report_ready),
      .o_data (o_prog_report),
      .o_count(report_count),
      .o_empty(),
      .o_full ()
  );
  mft_fifo #(
      .WIDTH(HANDLE_W),
      .DEPTH(OUT_DEPTH)
  ) u_hfree (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(hfree_push),
      .o_ready(),
      .i_data (report_push ? rd_data.handle : i_drop_free_handle),
      .o_valid(o_hfree_valid),
      .i_ready(i_hfree_ready),
      .o_data (o_hfree_handle),
      .o_count(hfree_count),
      .o_empty(),
      .o_full ()
  );
  mft_fifo #(
      .WIDTH($bits(stream_done_t)),
      .DEPTH(OUT_DEPTH)
  ) u_stream (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stream_push),
      .o_ready(),
      .i_data (stream_in),
      .o_valid(o_stream_done_valid),
      .i_ready(i_stream_done_ready),
      .o_data (o_stream_done),
      .o_count(stream_count),
      .o_empty(),
      .o_full ()
  );

  // slot counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ev_host_slot  <= 1'b0;
      o_ev_reloc_slot <= 1'b0;
      o_ev_pad_slot   <= 1'b0;
      o_ev_meta_slot  <= 1'b0;
    end else begin
      o_ev_host_slot <= op_valid_r && op_data_r && op_host;
      o_ev_reloc_slot <= op_valid_r && op_data_r && meta.stream == STREAM_RELOC;
      o_ev_meta_slot <= op_valid_r && (op_summary_r && !op_data_r ||
          op_data_r && meta.stream == STREAM_META);
      o_ev_pad_slot <= op_valid_r && !op_data_r && !op_summary_r;
    end
  end

  // failure notice
  ppa_t fail_ppa;
  logic [PLANE_W-1:0] fail_plane;

  assign fail_plane = first_plane(walk_mask);
  assign fail_ppa = '{
          channel: meta.die_id[DIE_ID_W-1-:CHANNEL_W],
          die: meta.die_id[DIE_W-1:0],
          plane: fail_plane,
          block: meta.blocks.block[fail_plane],
          page: meta.page_base,
          slot: '0
      };
  assign o_fail_valid = state_r == FAIL && !success_r;
  assign o_fail = '{
          stream: meta.stream,
          summary: meta.summary,
          sb: meta.sb,
          die_id: meta.die_id,
          plane_mask: fail_mask_r & meta.blocks.plane_mask,
          group: group_r,
          ppa: fail_ppa,
          blocks: meta.blocks
      };

  assign o_judged_valid = state_r == META;
  assign o_judged_group = group_r;
  assign o_judged_stream = meta.stream;
  assign o_judged_die = meta.die_id;
  assign o_judged_sb = meta.sb;
  assign o_judged_blocks = meta.blocks;
  assign o_judged_failed = fail_mask_r & meta.blocks.plane_mask;

  // failed data groups, one place for every buffer
  logic failed_push;
  failed_group_t failed_in;
  logic failed_valid;
  logic failed_pop;
  failed_group_t failed_head;
  logic failed_ready;

  assign failed_push = state_r == FAIL && (i_fail_ready || success_r) && !meta.summary;
  assign failed_in = '{
          group: group_r,
          stream: meta.stream,
          fill: meta.fill,
          planes: meta.blocks.plane_mask,
          kept: success_r ? walk_mask : '0
      };

  mft_fifo_ram #(
      .WIDTH($bits(failed_group_t)),
      .DEPTH(GROUPS)
  ) u_failed (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(failed_push),
      .o_ready(failed_ready),
      .i_data (failed_in),
      .o_valid(failed_valid),
      .i_ready(failed_pop),
      .o_data (failed_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // re-placement reader, one data slot a cycle in placement order
  logic rp_busy_r;
  logic rp_read_done_r;
  logic [1:0] rp_stream_r;
  fill_t rp_fill_r;
  logic rp_last_r;
  logic [PLANES_PER_DIE-1:0] rp_planes_r;
  logic [PLANES_PER_DIE-1:0] rp_kept_r;
  logic rp_kept_slot_r;
  logic [DROP_COUNT_W-1:0] pend_count;
  logic rp_room;
  logic rp_last;

  assign failed_pop = !rp_busy_r && failed_valid;
  assign rp_room = pend_count + DROP_COUNT_W'(rp_valid_r) < DROP_COUNT_W'(DROP_DEPTH) &&
      stream_count + OUT_COUNT_W'(op_valid_r || rp_valid_r) < OUT_COUNT_W'(OUT_DEPTH);

  // An anchor slot is never placed again: it goes back on the stream done port marked failed, and
  // the anchor writer moves on to its next wordline.
  assign rp_anchor = rd_data.kind == KIND_ANCHOR;
  assign rp_issue = rp_busy_r && !rp_read_done_r && !(op_issue && op_data) && rp_room;
  assign rp_last = rp_index_r + 1'b1 == rp_fill_r;
  assign rp_release = rp_busy_r && rp_read_done_r && !rp_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rp_busy_r  <= 1'b0;
      rp_valid_r <= 1'b0;
    end else begin
      rp_valid_r <= rp_issue;
      if (failed_pop) begin
        rp_busy_r <= 1'b1;
      end else if (rp_release && !(state_r == FINISH)) begin
        rp_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (failed_pop) begin
      rp_group_r     <= failed_head.group;
      rp_stream_r    <= failed_head.stream;
      rp_fill_r      <= failed_head.fill;
      rp_planes_r    <= failed_head.planes;
      rp_kept_r      <= failed_head.kept;
      rp_index_r     <= '0;
      rp_read_done_r <= 1'b0;
    end else if (rp_issue) begin
      rp_index_r     <= rp_index_r + 1'b1;
      rp_read_done_r <= rp_last;
    end
    if (rp_issue) begin
      rp_last_r       <= rp_last;
      rp_out_stream_r <= rp_stream_r;
      rp_kept_slot_r  <= rp_kept_r[position_plane(rp_planes_r, rp_index_r[FILL_W-1:2])];
    end
  end

  // Host slots wait for the drop answer, other slots pass in order behind them. A slot of a kept
  // plane has completed and is passed over like a dropped one.
  typedef struct packed {
    logic          query;
    logic          kept;
    replace_slot_t replace;
  } pend_slot_t;

  pend_slot_t pend_in;
  pend_slot_t pend_head;
  logic pend_push;
  logic pend_valid;
  logic pend_pop;
  logic query_ready;
  logic answer_valid;
  logic answer_drop;
  logic answer_pop;
  logic answer_ready;

  assign pend_push = rp_valid_r && !rp_anchor;
  assign pend_in = '{
          query: is_host(rp_out_stream_r) && !rp_kept_slot_r,
          kept: rp_kept_slot_r,
          replace: '{stream: rp_out_stream_r, last: rp_last_r, slot: rd_data}
      };

  mft_fifo #(
      .WIDTH($bits(pend_slot_t)),
      .DEPTH(DROP_DEPTH)
  ) u_pend (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pend_push),
      .o_ready(),
      .i_data (pend_in),
      .o_valid(pend_valid),
      .i_ready(pend_pop),
      .o_data (pend_head),
      .o_count(pend_count),
      .o_empty(),
      .o_full ()
  );

  mft_fifo #(
      .WIDTH(HZ_IDX_W),
      .DEPTH(DROP_DEPTH)
  ) u_query (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pend_push && pend_in.query),
      .o_ready(query_ready),
      .i_data (rd_data.aux[HZ_IDX_W-1:0]),
      .o_valid(o_drop_query_valid),
      .i_ready(i_drop_query_ready),
      .o_data (o_drop_query_idx),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  mft_fifo #(
      .WIDTH(1),
      .DEPTH(DROP_DEPTH)
  ) u_answer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_drop_rsp_valid),
      .o_ready(answer_ready),
      .i_data (i_drop_rsp_drop),
      .o_valid(answer_valid),
      .i_ready(answer_pop),
      .o_data (answer_drop),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // The last slot of a group may be dropped, so each kept slot waits in a holding register until
  // the next decision of its group shows whether it is the last one placed again.
  replace_slot_t held_r;
  logic held_valid_r;
  replace_slot_t decide_slot;
  logic decide_ready;
  logic decide_drop;
  logic decide;
  logic replace_push;
  replace_slot_t replace_in;
  logic replace_ready;
  logic flush_held;

  assign decide_slot = pend_head.replace;
  assign decide_ready = pend_valid && (!pend_head.query || answer_valid);
  assign decide_drop = pend_head.query && answer_drop || pend_head.kept;
  assign flush_held = held_valid_r && held_r.last;
  assign decide = decide_ready && !flush_held && (decide_drop ?
      (!(decide_slot.last && held_valid_r) || replace_ready) : (!held_valid_r || replace_ready));
  assign pend_pop = decide;
  assign answer_pop = decide && pend_head.query;

  assign replace_push = flush_held ? replace_ready :
      decide && held_valid_r && (!decide_drop || decide_slot.last);
  always_comb begin
    replace_in = held_r;
    if (decide_drop && decide_slot.last) begin
      replace_in.last = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
    end else if (flush_held) begin
      held_valid_r <= !replace_ready;
    end else if (decide) begin
      held_valid_r <= !decide_drop || (held_valid_r && !decide_slot.last);
    end
  end

  always_ff @(posedge i_clk) begin
    if (decide && !decide_drop) begin
      held_r <= decide_slot;
    end
  end

  mft_fifo #(
      .WIDTH($bits(replace_slot_t)),
      .DEPTH(OUT_DEPTH)
  ) u_replace (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(replace_push),
      .o_ready(replace_ready),
      .i_data (replace_in),
      .o_valid(o_replace_valid),
      .i_ready(i_replace_ready),
      .o_data (o_replace),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // buffer release, the walk first
  assign o_release_valid = state_r == FINISH || rp_release;
  assign o_release = state_r == FINISH ?
      '{group: group_r, stream: meta.stream} :
      '{group: rp_group_r, stream: rp_stream_r};
  assign o_summary_done_valid = state_r == FINISH && meta.summary;
  assign o_summary_done_stream = meta.stream;
  assign o_summary_done_die = meta.die_id;

  logic unused_meta;
  assign unused_meta = ^{i_cfg, i_meta_wr_group, meta.seq_base, i_prog_done.bucket, i_prog_done.oob,
                         i_prog_done.ctx[SCHED_CTX_W-1:GROUP_W]};

  // checks
  a_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_prog_done_valid && !o_prog_done_ready |=> i_prog_done_valid && $stable(
      i_prog_done
  ));
  a_done_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_prog_done_valid |-> i_prog_done.ctx < GROUPS);
  a_report_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_valid_r |-> report_count < OUT_COUNT_W'(OUT_DEPTH) && hfree_count < OUT_COUNT_W'(OUT_DEPTH) &&
      stream_count < OUT_COUNT_W'(OUT_DEPTH));
  a_fail_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fail_valid && !i_fail_ready |=> o_fail_valid && $stable(
      o_fail
  ));
  a_failed_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) failed_push |-> failed_ready);
  a_failed_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) failed_push |-> meta.fill != '0);
  a_pend_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rp_valid_r |-> pend_count < DROP_COUNT_W'(DROP_DEPTH) && query_ready);
  a_answer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_rsp_valid |-> answer_ready);
  a_answer_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) answer_valid |-> pend_valid);
  a_hfree_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(report_push && drop_free));
  a_held_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && held_valid_r |-> decide_slot.stream == held_r.stream);
  a_walk_programmed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_issue |-> success_r && walk_mask[plane]);
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rp_issue && op_issue && op_data));
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_ev_host_slot, o_ev_reloc_slot, o_ev_pad_slot, o_ev_meta_slot}
  ));

endmodule
