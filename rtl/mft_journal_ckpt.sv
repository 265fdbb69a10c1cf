module mft_journal_ckpt
  import mft_pkg::*;
  import mft_journal_ckpt_pkg::*;
#(
    parameter int unsigned BEAT_DEPTH = 4
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // journal core
    input  logic   i_restart_valid,
    input  logic   i_restart_rebuild,
    input  jpage_t i_restart_oldest,
    input  jpage_t i_restart_raise,
    input  seq_t   i_restart_floor,
    input  logic   i_run,
    input  logic   i_pool_low,
    input  jpage_t i_open_page,
    input  jpage_t i_durable_pages,
    input  seq_t   i_durable_slow,
    input  seq_t   i_dealloc_floor,
    output jpage_t o_oldest_live,
    output logic   o_busy,
    output logic   o_seal_want_valid,
    output jpage_t o_seal_want_page,

    // completion records
    output logic       o_rec_valid,
    input  logic       i_rec_ready,
    output jckpt_rec_t o_rec,

    // clean walks on XC_JOURNAL
    output logic       o_xreq_valid,
    input  logic       i_xreq_ready,
    output xlate_req_t o_xreq,
    input  logic       i_xrsp_valid,
    input  xlate_rsp_t i_xrsp,

    // checkpoint slots and their completions
    output logic        o_slot_valid,
    input  logic        i_slot_ready,
    output jmeta_slot_t o_slot,
    input  logic        i_slot_done_valid,
    input  jmeta_done_t i_slot_done,

    // superblock table reads
    output logic         o_sbt_req_valid,
    input  logic         i_sbt_req_ready,
    output sb_t          o_sbt_req_sb,
    input  logic         i_sbt_rsp_valid,
    input  sb_snapshot_t i_sbt_rsp,

    // snapshot page writes
    output logic        o_mem_wr_req_valid,
    input  logic        i_mem_wr_req_ready,
    output mem_wr_req_t o_mem_wr_req,
    input  logic        i_mem_wr_rsp_valid,
    input  mem_wr_rsp_t i_mem_wr_rsp
);

  localparam int unsigned SB_ENTRY_W = SB_W + 1;
  localparam int unsigned SNAP_BEAT_W = SB_ENTRY_W - 1;
  localparam int unsigned CREDIT_W = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned WRITES_W = 8;
  localparam int unsigned SEGMENTS_W = LBA_W - 16 + 1;
  localparam logic [MEM_TAG_W-1:0] SNAP_TAG = MEM_TAG_W'(1 << (MEM_TAG_W - 1));

  // geometry of a round, from the static configuration
  logic [SEGMENTS_W-1:0] segments_r;
  logic [SEGMENT_PAGE_W-1:0] last_pages_r;
  logic [2:0] sbt_pages_r;
  logic [COPY_PAGES_W-1:0] remap_pages_r;
  handle_t table_handle_r;
  handle_t remap_handle_r;
  logic [31:0] snap_page_r;
  handle_t snap_handle_r;
  logic [AXI_ADDR_W-1:0] snap_addr_r;

  always_ff @(posedge i_clk) begin
    segments_r <= SEGMENTS_W'((33'(i_cfg.max_lba) + 33'hFFFF) >> 16);
    last_pages_r <= SEGMENT_PAGE_W'((33'(i_cfg.max_lba) + 33'h3FF) >> 10);
    sbt_pages_r <= 3'((12'(i_cfg.superblocks) + 12'd255) >> 8);
    remap_pages_r <= COPY_PAGES_W'((12'(i_cfg.superblocks) + 12'd3) >> 2);
    table_handle_r <= i_cfg.region_handle_base + i_cfg.table_page;
    remap_handle_r <= i_cfg.region_handle_base + i_cfg.remap_page;
    snap_page_r <= i_cfg.journal_page + SNAPSHOT_PAGE;
    snap_handle_r <= i_cfg.region_handle_base + snap_page_r;
    snap_addr_r <= i_cfg.region_base + {snap_page_r[AXI_ADDR_W-13:0], 12'h000};
  end

  // copy sequencing
  typedef enum logic [1:0] {
    CK_IDLE,
    CK_SNAPSHOT,
    CK_SLOTS,
    CK_RECORD
  } ckpt_state_e;

  ckpt_state_e state_r;
  copy_kind_e round_kind_r;
  logic [SEGMENT_W-1:0] round_segment_r;
  logic round_first_r;
  jpage_t round_first_j_r;
  seq_t round_floor_r;
  jpage_t oldest_live_r;
  jpage_t last_start_r;
  jpage_t sealed_since_r;
  copy_kind_e copy_kind_r;
  logic [SEGMENT_W-1:0] copy_segment_r;
  jpage_t copy_j_r;
  logic [COPY_PAGES_W-1:0] copy_pages_r;
  handle_t copy_handle_r;
  logic [COPY_PAGES_W-1:0] slots_sent_r;
  logic [COPY_PAGES_W-1:0] slots_done_r;
  ppa_t first_ppa_r;
  logic start;
  logic unpaced;
  logic rebuilt_r;
  logic seal_round_r;
  copy_kind_e start_kind;
  logic last_segment;
  logic [COPY_PAGES_W-1:0] start_pages;
  handle_t start_handle;
  logic snapshot_done;
  logic snap_error_r;
  logic record_taken;
  logic round_end;
  logic [2:0] settle_r;
  logic durable_wait_r;
  jpage_t durable_j_r;
  seq_t durable_floor_r;
  logic floor_passed_r;
  jpage_t durable_page_r;
  jpage_t durable_margin;
  logic round_durable;
  logic raise_wait_r;
  jpage_t raise_j_r;
  seq_t raise_floor_r;
  logic raise_go;

  // While the pool is low a copy starts at every sealed page, so that truncation keeps the chain
  // short. A sealed page is still needed, so an idle drive runs no copies.
  // The first round after a rebuild is the exception. Every chain superblock that the rebuild did
  // not give its own stamp waits for that round, and a new metadata superblock joins the chain
  // after every cut, so at a low pool its copies start without a sealed page.
  assign unpaced = i_pool_low && rebuilt_r;
  assign start = state_r == CK_IDLE && i_run && i_cfg.ckpt_interval != '0 &&
      (sealed_since_r >= jpage_t'(i_cfg.ckpt_interval) || (i_pool_low && sealed_since_r != '0) ||
      unpaced);
  assign last_segment = SEGMENTS_W'(round_segment_r) + 1'b1 == segments_r;
  assign record_taken = o_rec_valid && i_rec_ready;

  always_comb begin
    start_kind = round_kind_r;
    if (round_kind_r == COPY_TABLE && SEGMENTS_W'(round_segment_r) >= segments_r) begin
      start_kind = COPY_SB_TABLE;
    end
    case (start_kind)
      COPY_TABLE: begin
        start_pages = COPY_PAGES_W'(SEGMENT_PAGES);
        if (last_segment && last_pages_r != '0) begin
          start_pages = COPY_PAGES_W'(last_pages_r);
        end
        start_handle = table_handle_r + handle_t'({round_segment_r, {SEGMENT_PAGE_W{1'b0}}});
      end
      COPY_SB_TABLE: begin
        start_pages  = COPY_PAGES_W'(sbt_pages_r);
        start_handle = snap_handle_r;
      end
      default: begin
        start_pages  = remap_pages_r;
        start_handle = remap_handle_r;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CK_IDLE;
      round_kind_r <= COPY_TABLE;
      round_segment_r <= '0;
      round_first_r <= 1'b1;
      round_first_j_r <= '0;
      oldest_live_r <= '0;
      last_start_r <= '0;
      sealed_since_r <= '0;
    end else begin
      // pages sealed since the last start, one cycle late, which is harmless once a copy runs
      if (start) begin
        last_start_r   <= i_open_page;
        sealed_since_r <= '0;
      end else begin
        sealed_since_r <= i_open_page - last_start_r;
      end

      case (state_r)
        CK_IDLE: begin
          if (start) begin
            state_r <= start_kind == COPY_SB_TABLE ? CK_SNAPSHOT : CK_SLOTS;
            if (round_first_r) begin
              round_first_j_r <= i_open_page;
              round_first_r   <= 1'b0;
            end
          end
        end
        CK_SNAPSHOT: begin
          if (snapshot_done) begin
            state_r <= snap_error_r ? CK_IDLE : CK_SLOTS;
          end
        end
        CK_SLOTS: begin
          if (slots_done_r == copy_pages_r && slots_sent_r == copy_pages_r) begin
            state_r <= CK_RECORD;
          end
        end
        default: begin
          if (record_taken) begin
            state_r <= CK_IDLE;
            case (copy_kind_r)
              COPY_TABLE: begin
                round_segment_r <= round_segment_r + 1'b1;
                if (last_segment) begin
                  round_kind_r <= COPY_SB_TABLE;
                end
              end
              COPY_SB_TABLE: begin
                round_kind_r <= COPY_REMAP;
              end
              default: begin
                round_kind_r <= COPY_TABLE;
                round_segment_r <= '0;
                round_first_r <= 1'b1;
              end
            endcase
          end
        end
      endcase

      if (round_durable) begin
        oldest_live_r <= durable_j_r;
      end else if (raise_go) begin
        oldest_live_r <= raise_j_r;
      end

      // a restart comes only between runs, when no copy is in progress
      if (i_restart_valid) begin
        state_r <= CK_IDLE;
        round_kind_r <= COPY_TABLE;
        round_segment_r <= '0;
        round_first_r <= 1'b1;
        oldest_live_r <= i_restart_oldest;
        last_start_r <= i_open_page;
        sealed_since_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      copy_kind_r <= start_kind;
      copy_segment_r <= round_segment_r;
      copy_j_r <= i_open_page;
      copy_pages_r <= start_pages;
      copy_handle_r <= start_handle;
    end
  end

  // oldest live J once the round's last pair is durable
  // The core places a record in its page two cycles after taking it and keeps that page open
  // until the pair is complete, so the page open three cycles after the take holds the pair.
  // A later round end replaces a wait still in progress, and its page is never below the old one.
  assign round_end = record_taken && copy_kind_r != COPY_TABLE && copy_kind_r != COPY_SB_TABLE;
  assign durable_margin = i_durable_pages - durable_page_r;
  assign round_durable = durable_wait_r && settle_r == '0 && !durable_margin[JPAGE_W-1] &&
      durable_margin != '0 && floor_passed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart_valid) begin
      settle_r <= '0;
      durable_wait_r <= 1'b0;
    end else begin
      settle_r <= {settle_r[1:0], round_end};
      if (settle_r[2]) begin
        durable_wait_r <= 1'b1;
      end else if (round_durable) begin
        durable_wait_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (round_end) begin
      durable_j_r <= round_first_j_r;
    end
    if (settle_r[2]) begin
      durable_page_r <= i_open_page;
    end
  end

  // deallocate floor of the round
  // A deallocate in a page below the round's first J is not replayed, yet rebuild places every
  // replayed deallocate at or above the recovered S_low among the scanned host slots. J therefore
  // moves only once the durable S_low is above every deallocate taken before that copy started.
  // The core gives all ones during a rebuild hold, and the floor is taken again once it ends.
  always_ff @(posedge i_clk) begin
    if (start && round_first_r) begin
      round_floor_r <= i_dealloc_floor;
    end else if (&round_floor_r) begin
      round_floor_r <= i_dealloc_floor;
    end
    if (round_end) begin
      durable_floor_r <= round_floor_r;
    end else if (&durable_floor_r) begin
      durable_floor_r <= i_dealloc_floor;
    end
    floor_passed_r <= i_durable_slow >= durable_floor_r;
  end

  // raise after a rebuild
  // A rebuild replays from the J of its anchor record, which can lag the newest round that its
  // record pass saw completed. J moves up to that round's J once the hold has ended and the durable
  // S_low has passed the rebuild's sequence floor, because every deallocate below that round's J
  // then lies below the S_low that a later rebuild scans from, and the superblock states have
  // restored every loaded chain entry before truncation can free one.
  assign raise_go = raise_wait_r && !(&i_dealloc_floor) && i_durable_slow >= raise_floor_r &&
      raise_j_r > oldest_live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raise_wait_r <= 1'b0;
    end else if (i_restart_valid) begin
      raise_wait_r <= i_restart_raise > i_restart_oldest;
    end else if (round_durable || raise_go || raise_j_r <= oldest_live_r) begin
      raise_wait_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_restart_valid) begin
      raise_j_r <= i_restart_raise;
      raise_floor_r <= i_restart_floor;
    end
  end

  assign o_oldest_live = oldest_live_r;
  assign o_busy = state_r != CK_IDLE;

  // first round after a rebuild
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rebuilt_r <= 1'b0;
      seal_round_r <= 1'b0;
    end else if (i_restart_valid) begin
      rebuilt_r <= i_restart_rebuild;
      seal_round_r <= 1'b0;
    end else if (round_end) begin
      rebuilt_r <= 1'b0;
      seal_round_r <= rebuilt_r;
    end else if (round_durable) begin
      seal_round_r <= 1'b0;
    end
  end

  // the page of that round's last pair is sealed at once
  assign o_seal_want_valid = durable_wait_r && seal_round_r;
  assign o_seal_want_page  = durable_page_r + 1'b1;

  // clean walks, one per table page
  // The next walk is sent only once the previous one has answered. The translation engine runs
  // one walk at a time and holds a second one at the head of its input, where it would stall the
  // requests of every other client behind it.
  logic [COPY_PAGES_W-1:0] walks_sent_r;
  logic [SEGMENT_PAGES-1:0] walked_r;
  logic walk_out_r;
  logic walk_go;

  assign o_xreq_valid = state_r == CK_SLOTS && copy_kind_r == COPY_TABLE &&
      walks_sent_r != copy_pages_r && !walk_out_r;
  assign walk_go = o_xreq_valid && i_xreq_ready;
  assign o_xreq = '{
          op: XOP_WALK,
          lba: lba_t'({copy_segment_r, walks_sent_r[SEGMENT_PAGE_W-1:0]}),
          new_entry: '0,
          expected: '0,
          cookie: XL_COOKIE_W'(walks_sent_r[SEGMENT_PAGE_W-1:0])
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walks_sent_r <= '0;
      walked_r <= '0;
      walk_out_r <= 1'b0;
    end else if (start) begin
      walks_sent_r <= '0;
      walked_r <= '0;
      walk_out_r <= 1'b0;
    end else begin
      if (walk_go) begin
        walks_sent_r <= walks_sent_r + 1'b1;
        walk_out_r   <= 1'b1;
      end else if (i_xrsp_valid) begin
        walk_out_r <= 1'b0;
      end
      if (i_xrsp_valid) begin
        walked_r[i_xrsp.cookie[SEGMENT_PAGE_W-1:0]] <= 1'b1;
      end
    end
  end

  // checkpoint slots in tag order, a table page only once its walk has answered
  logic slot_go;
  logic slot_room;
  logic slot_allowed;
  jmeta_slot_t slot_in;
  logic [3:0] tag_content;
  logic [27:0] tag_index;

  assign slot_allowed = copy_kind_r != COPY_TABLE || walked_r[slots_sent_r[SEGMENT_PAGE_W-1:0]];
  assign slot_go = state_r == CK_SLOTS && slots_sent_r != copy_pages_r && slot_allowed && slot_room;

  always_comb begin
    case (copy_kind_r)
      COPY_TABLE: begin
        tag_content = TAG_TABLE;
        tag_index   = 28'({copy_segment_r, slots_sent_r[SEGMENT_PAGE_W-1:0]});
      end
      COPY_SB_TABLE: begin
        tag_content = TAG_SB_TABLE;
        tag_index   = 28'(slots_sent_r);
      end
      default: begin
        tag_content = TAG_REMAP;
        tag_index   = 28'(slots_sent_r);
      end
    endcase
    slot_in = '{
        last: slots_sent_r + 1'b1 == copy_pages_r,
        kind: KIND_CHECKPOINT,
        handle: copy_handle_r + handle_t'(slots_sent_r),
        aux: {tag_content, tag_index}
    };
  end

  mft_fifo #(
      .WIDTH($bits(jmeta_slot_t)),
      .DEPTH(2)
  ) u_slot (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(slot_go),
      .o_ready(slot_room),
      .i_data (slot_in),
      .o_valid(o_slot_valid),
      .i_ready(i_slot_ready),
      .o_data (o_slot),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // completions, the first one names the copy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_sent_r <= '0;
      slots_done_r <= '0;
    end else if (start) begin
      slots_sent_r <= '0;
      slots_done_r <= '0;
    end else begin
      if (slot_go) begin
        slots_sent_r <= slots_sent_r + 1'b1;
      end
      if (i_slot_done_valid) begin
        slots_done_r <= slots_done_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_slot_done_valid && slots_done_r == '0) begin
      first_ppa_r <= i_slot_done.ppa;
    end
  end

  // records
  logic [SEGMENT_W-1:0] record_segment;

  always_comb begin
    case (copy_kind_r)
      COPY_TABLE:    record_segment = copy_segment_r;
      COPY_SB_TABLE: record_segment = SEGMENT_SB_TABLE;
      default:       record_segment = SEGMENT_REMAP;
    endcase
  end

  assign o_rec_valid = state_r == CK_RECORD;
  assign o_rec = '{segment: record_segment, start_page: copy_j_r, ppa: first_ppa_r};

  // superblock table snapshot, two entries a beat
  // A failed write leaves the snapshot page undefined, so the copy ends without a record and the
  // round tries the snapshot again at the next start.
  logic [SB_ENTRY_W-1:0] sbt_entries;
  logic [SB_ENTRY_W-1:0] reads_sent_r;
  logic [SB_ENTRY_W-1:0] reads_back_r;
  logic [CREDIT_W-1:0] credits_r;
  logic [WRITES_W-1:0] writes_out_r;
  sb_snapshot_t even_entry_r;
  logic read_go;
  logic beat_push;
  logic beat_room;
  logic beat_valid;
  logic beat_take;
  logic [SNAP_BEAT_W-1:0] beat_index;
  logic [SNAP_BEAT_W+AXI_DATA_W-1:0] beat_in;
  logic [SNAP_BEAT_W+AXI_DATA_W-1:0] beat_out;

  assign sbt_entries = {sbt_pages_r, 8'h00};
  assign o_sbt_req_valid = state_r == CK_SNAPSHOT && reads_sent_r != sbt_entries &&
      (reads_sent_r[0] || credits_r != '0);
  assign o_sbt_req_sb = reads_sent_r[SB_W-1:0];
  assign read_go = o_sbt_req_valid && i_sbt_req_ready;
  assign beat_push = i_sbt_rsp_valid && reads_back_r[0];
  assign beat_index = reads_back_r[SB_ENTRY_W-1:1];
  assign beat_in = {beat_index, i_sbt_rsp, even_entry_r};
  assign beat_take = beat_valid && i_mem_wr_req_ready;
  assign snapshot_done = state_r == CK_SNAPSHOT && reads_back_r == sbt_entries && !beat_valid &&
      writes_out_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_sent_r <= '0;
      reads_back_r <= '0;
      credits_r <= CREDIT_W'(BEAT_DEPTH);
      writes_out_r <= '0;
      snap_error_r <= 1'b0;
    end else begin
      if (start) begin
        reads_sent_r <= '0;
        reads_back_r <= '0;
        snap_error_r <= 1'b0;
      end else begin
        if (i_mem_wr_rsp_valid && i_mem_wr_rsp.resp != AXI_RESP_OKAY) begin
          snap_error_r <= 1'b1;
        end
        if (read_go) begin
          reads_sent_r <= reads_sent_r + 1'b1;
        end
        if (i_sbt_rsp_valid) begin
          reads_back_r <= reads_back_r + 1'b1;
        end
      end

      // a beat place is taken by the read of its even entry and given back when it is written
      case ({
        read_go && !reads_sent_r[0], beat_take
      })
        2'b10:   credits_r <= credits_r - 1'b1;
        2'b01:   credits_r <= credits_r + 1'b1;
        default: credits_r <= credits_r;
      endcase

      case ({
        beat_take, i_mem_wr_rsp_valid
      })
        2'b10:   writes_out_r <= writes_out_r + 1'b1;
        2'b01:   writes_out_r <= writes_out_r - 1'b1;
        default: writes_out_r <= writes_out_r;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sbt_rsp_valid && !reads_back_r[0]) begin
      even_entry_r <= i_sbt_rsp;
    end
  end

  mft_fifo #(
      .WIDTH(SNAP_BEAT_W + AXI_DATA_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beat (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(beat_push),
      .o_ready(beat_room),
      .i_data (beat_in),
      .o_valid(beat_valid),
      .i_ready(i_mem_wr_req_ready),
      .o_data (beat_out),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign o_mem_wr_req_valid = beat_valid;
  assign o_mem_wr_req = '{
          addr: snap_addr_r + AXI_ADDR_W'({beat_out[SNAP_BEAT_W+AXI_DATA_W-1:AXI_DATA_W], 5'h00}),
          data: beat_out[AXI_DATA_W-1:0],
          strb: '1,
          tag: SNAP_TAG
      };

  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_xrsp, i_slot_done, i_mem_wr_rsp, beat_room};

  // checks
  a_restart_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart_valid |-> state_r == CK_IDLE);
  a_walk_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_xrsp_valid |-> copy_kind_r == COPY_TABLE && walk_out_r && i_xrsp.success &&
      32'(i_xrsp.cookie) < 32'(walks_sent_r) && !walked_r[i_xrsp.cookie[SEGMENT_PAGE_W-1:0]]);
  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_done_valid |-> state_r == CK_SLOTS && slots_done_r < slots_sent_r &&
      i_slot_done.aux[31:28] == tag_content);
  a_sbt_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sbt_rsp_valid |-> state_r == CK_SNAPSHOT && reads_back_r < reads_sent_r);
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_push |-> beat_room);
  a_write_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_wr_rsp_valid |-> writes_out_r != '0 || beat_take);
  a_rec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec
  ));
  a_xreq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_xreq_valid && !i_xreq_ready |=> o_xreq_valid && $stable(
      o_xreq
  ));
  a_oldest_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_restart_valid |=> oldest_live_r >= $past(
      oldest_live_r
  ));
  a_raise_past_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_restart_valid && !round_durable && oldest_live_r != raise_j_r |=> oldest_live_r == $past(
      oldest_live_r
  ) || $past(
      i_durable_slow
  ) >= $past(
      raise_floor_r
  ));
  a_unpaced_after_rebuild :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start && sealed_since_r == '0 |-> rebuilt_r && i_pool_low);
  a_sbt_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sbt_req_valid && !i_sbt_req_ready |=> o_sbt_req_valid && $stable(
      o_sbt_req_sb
  ));

endmodule
