module mft_journal_core
  import mft_pkg::*;
  import mft_place_pkg::*;
  import mft_journal_pkg::*;
#(
    parameter int unsigned STAGE_DEPTH = 8
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // record sources
    input  logic          i_result_valid,
    output logic          o_result_ready,
    input  xlate_result_t i_result,
    input  logic          i_sb_event_valid,
    output logic          o_sb_event_ready,
    input  logic          i_sb_event_close,
    input  sb_t           i_sb_event_sb,
    input  stream_e       i_sb_event_stream,
    input  seq_t          i_sb_event_stamp,
    input  logic          i_jevent_valid,
    output logic          o_jevent_ready,
    input  jevent_t       i_jevent,

    // superblock naming
    input  logic i_name_req_valid,
    output logic o_name_req_ready,
    input  sb_t  i_name_req,
    output logic o_named_valid,
    input  logic i_named_ready,
    output sb_t  o_named,
    output logic o_named_meta,

    // barriers and forced pages
    input  logic i_jbar_valid,
    output logic o_jbar_ready,
    output logic o_jbar_done_valid,
    input  logic i_jbar_done_ready,
    input  logic i_jforce_valid,
    output logic o_jforce_ready,
    input  seq_t i_jforce_seq,

    // placement state
    input  seq_t i_slow,
    input  seq_t i_seq_head,
    output seq_t o_durable_slow,
    output seq_t o_dealloc_floor,

    // metadata slots
    output logic         o_meta_slot_valid,
    input  logic         i_meta_slot_ready,
    output stream_slot_t o_meta_slot,
    input  logic         i_meta_done_valid,
    output logic         o_meta_done_ready,
    input  stream_done_t i_meta_done,
    output logic         o_seal_meta,

    // rebuild
    input  logic  i_gen_valid,
    output logic  o_gen_ready,
    input  jgen_t i_gen,
    input  logic  i_hold_end_valid,
    output logic  o_hold_end_ready,

    // checkpoint and anchor sub-modules
    input  logic                      i_ckpt_rec_valid,
    output logic                      o_ckpt_rec_ready,
    input  jckpt_rec_t                i_ckpt_rec,
    input  logic                      i_ckpt_slot_valid,
    output logic                      o_ckpt_slot_ready,
    input  jmeta_slot_t               i_ckpt_slot,
    input  logic                      i_ckpt_want_valid,
    input  jpage_t                    i_ckpt_want_page,
    output logic                      o_ckpt_done_valid,
    output jmeta_done_t               o_ckpt_done,
    input  logic                      i_anchor_slot_valid,
    output logic                      o_anchor_slot_ready,
    input  stream_slot_t              i_anchor_slot,
    output logic                      o_anchor_done_valid,
    output stream_done_t              o_anchor_done,
    input  logic                      i_anchor_named_valid,
    input  sb_t                       i_anchor_named,
    output logic                      o_meta_open_valid,
    output sb_t                       o_meta_open_sb,
    output logic                      o_page_durable_valid,
    output jmeta_done_t               o_page_durable,
    output logic                      o_meta_tap_valid,
    output stream_done_t              o_meta_tap,
    output logic                      o_page_sealed,
    output jpage_t                    o_page_open,
    output jpage_t                    o_durable_pages,
    output logic         [JGEN_W-1:0] o_generation,
    input  logic                      i_sub_wr_valid,
    output logic                      o_sub_wr_ready,
    input  mem_wr_req_t               i_sub_wr,
    output logic                      o_sub_wr_rsp_valid,
    output mem_wr_rsp_t               o_sub_wr_rsp,

    // staging writes, and those of the sub-modules
    output logic        o_mem_wr_req_valid,
    input  logic        i_mem_wr_req_ready,
    output mem_wr_req_t o_mem_wr_req,
    input  logic        i_mem_wr_rsp_valid,
    input  mem_wr_rsp_t i_mem_wr_rsp,

    // error log
    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log
);

  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned RING_MARGIN = 6;
  localparam int unsigned IDLE_CYCLES = 1024;
  localparam int unsigned OPENS = 8;

  typedef enum logic [1:0] {
    W_IDLE,
    W_PIPE,
    W_WAIT
  } wait_state_e;

  // checkpoint and anchor sub-modules
  logic ckpt_rec_valid;
  logic ckpt_rec_ready;
  jckpt_rec_t ckpt_rec;
  logic ckpt_slot_valid;
  logic ckpt_slot_ready;
  jmeta_slot_t ckpt_slot;
  logic ckpt_done_valid;
  jmeta_done_t ckpt_done;
  logic page_durable_valid;
  jmeta_done_t page_durable;
  logic anchor_slot_valid;
  logic anchor_slot_ready;
  stream_slot_t anchor_slot;
  logic anchor_done_valid;
  stream_done_t anchor_done;
  logic anchor_named_valid;
  sb_t anchor_named;
  logic meta_open_valid;
  logic stage_log_valid;
  logic stage_log_ready;
  log_entry_t stage_log;
  logic meta_tap_valid;
  stream_done_t meta_tap;
  logic page_sealed;
  logic ckpt_wr_valid;
  logic ckpt_wr_ready;
  mem_wr_req_t ckpt_wr;
  logic ckpt_wr_rsp_valid;
  mem_wr_rsp_t ckpt_wr_rsp;
  jpage_t page_open;
  jpage_t durable_pages;
  logic [JGEN_W-1:0] generation_r;

  assign ckpt_rec_valid = i_ckpt_rec_valid;
  assign ckpt_rec = i_ckpt_rec;
  assign o_ckpt_rec_ready = ckpt_rec_ready;
  assign ckpt_slot_valid = i_ckpt_slot_valid;
  assign ckpt_slot = i_ckpt_slot;
  assign o_ckpt_slot_ready = ckpt_slot_ready;
  assign o_ckpt_done_valid = ckpt_done_valid;
  assign o_ckpt_done = ckpt_done;
  assign anchor_slot_valid = i_anchor_slot_valid;
  assign anchor_slot = i_anchor_slot;
  assign o_anchor_slot_ready = anchor_slot_ready;
  assign o_anchor_done_valid = anchor_done_valid;
  assign o_anchor_done = anchor_done;
  assign anchor_named_valid = i_anchor_named_valid;
  assign anchor_named = i_anchor_named;
  assign o_meta_open_valid = meta_open_valid;
  assign o_page_durable_valid = page_durable_valid;
  assign o_page_durable = page_durable;
  assign o_meta_tap_valid = meta_tap_valid;
  assign o_meta_tap = meta_tap;
  assign o_page_sealed = page_sealed;
  assign o_page_open = page_open;
  assign o_durable_pages = durable_pages;
  assign o_generation = generation_r;
  assign ckpt_wr_valid = i_sub_wr_valid;
  assign ckpt_wr = i_sub_wr;
  assign o_sub_wr_ready = ckpt_wr_ready;
  assign o_sub_wr_rsp_valid = ckpt_wr_rsp_valid;
  assign o_sub_wr_rsp = ckpt_wr_rsp;
  assign o_log_valid = stage_log_valid;
  assign o_log = stage_log;
  assign stage_log_ready = i_log_ready;


  // effective S_low
  // S_low is taken two cycles late, so a unit whose holder release already shows in it has its
  // record at least in the assign stage, and a header never passes a record of a later page.
  logic hold_r;
  seq_t held_slow_r;
  scan_set_t held_scan_r;
  seq_t slow_early_r;
  seq_t slow_r;
  logic [SEQ_W-25:0] slow_high_next_r;
  seq_t seq_head_r;
  scan_set_t live_scan;
  scan_set_t scan;

  always_ff @(posedge i_clk) begin
    slow_early_r <= hold_r ? held_slow_r : i_slow;
    slow_r <= slow_early_r;
    slow_high_next_r <= slow_early_r[SEQ_W-1:24] + 1'b1;
    seq_head_r <= i_seq_head;
  end

  assign scan = hold_r ? held_scan_r : live_scan;

  // select stage
  logic fresh_r;
  logic pair_second_r;
  logic [31:0] pair_ppa_r;
  logic room;
  logic ring_room_r;
  logic [STAGE_COUNT_W-1:0] beat_count;
  logic [STAGE_COUNT_W-1:0] header_count;
  logic [3:0] open_count;
  logic [3:0] opens_held;
  logic [2:0] barrier_count;
  wait_state_e force_state_r;
  wait_state_e hold_state_r;
  jpage_t next_page;
  jpage_t next_page_plus;
  logic page_is_open;
  logic take_pair_second;
  logic take_barrier;
  logic take_force;
  logic take_hold;
  logic take_event;
  logic event_ready;
  logic jevent_ready;
  logic result_ready;
  logic take_jevent;
  logic take_ckpt;
  logic take_result;
  logic take_any;
  logic result_change;
  jitem_t sel_item;
  jitem_t s1_item_r;
  jitem_t s2_item_r;

  assign room = !i_gen_valid && beat_count <= STAGE_COUNT_W'(STAGE_DEPTH - 5) &&
      header_count <= STAGE_COUNT_W'(STAGE_DEPTH - 5) && ring_room_r;

  always_ff @(posedge i_clk) begin
    ring_room_r <= next_page - durable_pages < jpage_t'(JOURNAL_RING_PAGES - RING_MARGIN);
  end

  assign take_pair_second = room && pair_second_r;
  assign take_barrier = room && !pair_second_r && i_jbar_valid && barrier_count <= 3'd1;
  assign take_force = room && !pair_second_r && !take_barrier && i_jforce_valid &&
      force_state_r == W_IDLE;
  assign take_hold = room && !pair_second_r && !take_barrier && !take_force &&
      i_hold_end_valid && hold_state_r == W_IDLE;
  // The list counts an open record only from its assign stage, so the two stages before it are
  // added. Placement's event queue is shared by every stream, so a held host open would also
  // hold the metadata close behind it.
  assign opens_held = open_count + 4'(s1_item_r.open && s1_item_r.named) +
      4'(s2_item_r.open && s2_item_r.named);
  assign event_ready = room && !pair_second_r && !take_barrier && !take_force && !take_hold &&
      (opens_held < 4'(OPENS) || i_sb_event_close || i_sb_event_stream == STREAM_META);
  assign take_event = event_ready && i_sb_event_valid;
  assign jevent_ready = room && !pair_second_r && !take_barrier && !take_force && !take_hold &&
      !take_event;
  assign take_jevent = jevent_ready && i_jevent_valid;
  assign take_ckpt = jevent_ready && !i_jevent_valid && ckpt_rec_valid;
  assign result_ready = jevent_ready && !i_jevent_valid && !ckpt_rec_valid;
  assign take_result = result_ready && i_result_valid;
  assign take_any = take_pair_second || take_barrier || take_force || take_hold || take_event ||
      take_jevent || take_ckpt || take_result;

  assign o_jbar_ready = take_barrier;
  assign o_sb_event_ready = event_ready;
  assign o_jevent_ready = jevent_ready;
  assign ckpt_rec_ready = take_ckpt;
  assign o_result_ready = result_ready;
  // a replayed UPDATE of rebuild is already in a live page
  assign result_change = i_result.new_entry != i_result.old_entry &&
      !(i_result.client == 3'(XC_REBUILD) && i_result.cookie == XL_COOKIE_REPLAY);

  always_comb begin
    sel_item = '0;
    sel_item.mark_barrier = take_barrier;
    sel_item.mark_force = take_force;
    sel_item.mark_hold = take_hold;
    if (take_pair_second) begin
      sel_item.valid = 1'b1;
      sel_item.word  = {JREC_ESCAPE, 4'(JREC_CKPT_LOCATION), 24'h0, pair_ppa_r};
    end else if (take_event) begin
      sel_item.valid = 1'b1;
      sel_item.sb = i_sb_event_sb;
      sel_item.key = i_sb_event_stamp;
      if (i_sb_event_close) begin
        sel_item.close = 1'b1;
        sel_item.word  = {JREC_ESCAPE, 4'(JREC_CLOSE), 46'h0, i_sb_event_sb};
      end else begin
        sel_item.open  = 1'b1;
        sel_item.named = i_sb_event_stream != STREAM_META;
        sel_item.meta  = i_sb_event_stream == STREAM_META;
        sel_item.host  = is_host(i_sb_event_stream);
        sel_item.word  = {JREC_ESCAPE, 4'(JREC_OPEN), i_sb_event_sb, i_sb_event_stream, 44'h0};
      end
    end else if (take_jevent) begin
      sel_item.valid = 1'b1;
      case (i_jevent.rec_type)
        4'(JREC_ERASE):
        sel_item.word = {JREC_ESCAPE, i_jevent.rec_type, 26'h0, i_jevent.sb, i_jevent.erases};
        4'(JREC_PARKED): sel_item.word = {JREC_ESCAPE, i_jevent.rec_type, 46'h0, i_jevent.sb};
        default:
        sel_item.word = {
          JREC_ESCAPE,
          i_jevent.rec_type,
          26'h0,
          i_jevent.sb,
          i_jevent.absent,
          i_jevent.plane,
          i_jevent.block
        };
      endcase
    end else if (take_ckpt) begin
      sel_item.valid = 1'b1;
      sel_item.pair_first = 1'b1;
      sel_item.word = {
        JREC_ESCAPE, 4'(JREC_CKPT_DONE), 8'h0, ckpt_rec.segment, ckpt_rec.start_page
      };
    end else if (take_result && result_change) begin
      sel_item.valid = 1'b1;
      if (i_result.new_entry == ENTRY_UNMAPPED) begin
        sel_item.dealloc = 1'b1;
        sel_item.flagged = 1'b1;
        sel_item.seq_low = i_result.seq_low;
        sel_item.word = {JREC_ESCAPE, 4'(JREC_DEALLOC), 24'h0, i_result.lba};
      end else begin
        sel_item.flagged = i_result.new_entry == ENTRY_POISON;
        sel_item.word = {i_result.lba, i_result.new_entry};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= 1'b1;
      pair_second_r <= 1'b0;
      s1_item_r <= '0;
      s2_item_r <= '0;
    end else begin
      if (take_any) begin
        fresh_r <= 1'b0;
      end
      pair_second_r <= take_ckpt || (pair_second_r && !take_pair_second);
      s1_item_r <= sel_item;
      s2_item_r <= s1_item_r;
      if (s1_item_r.dealloc) begin
        s2_item_r.key <= {
          s1_item_r.seq_low < slow_r[23:0] ? slow_high_next_r : slow_r[SEQ_W-1:24],
          s1_item_r.seq_low
        };
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_ckpt) begin
      pair_ppa_r <= ckpt_rec.ppa;
    end
  end

  // generation start
  logic start;

  assign o_gen_ready = fresh_r && !s1_item_r.valid && !s2_item_r.valid;
  assign start = i_gen_valid && o_gen_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      generation_r <= '0;
      hold_r <= 1'b0;
    end else if (start) begin
      generation_r <= i_gen.generation;
      hold_r <= i_gen.hold;
    end else if (i_hold_end_valid && o_hold_end_ready) begin
      hold_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      held_slow_r <= i_gen.slow;
      held_scan_r <= i_gen.scan;
    end
  end

  // one above the highest deallocate number taken
  // Step 6 of a rebuild takes its deallocates again during the hold, and replayed ones are not
  // taken at all. Both lie below the sequence restart, so the hold end raises the floor to the
  // live S_low, and the floor reads as all ones until then.
  seq_t dealloc_floor_r;
  seq_t dealloc_next;

  assign dealloc_next = s2_item_r.key + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      dealloc_floor_r <= '0;
    end else if (i_hold_end_valid && o_hold_end_ready) begin
      dealloc_floor_r <= i_slow > dealloc_floor_r ? i_slow : dealloc_floor_r;
    end else if (s2_item_r.valid && s2_item_r.dealloc && s2_item_r.key >= dealloc_floor_r) begin
      dealloc_floor_r <= dealloc_next;
    end
  end

  assign o_dealloc_floor = hold_r ? '1 : dealloc_floor_r;

  // assign and format stages
  logic mark_barrier;
  logic mark_force;
  logic mark_hold;
  jpage_t mark_target;
  logic open_push;
  sb_t open_sb;
  logic open_host;
  logic place_released;
  jpage_t open_target;
  logic close_push;
  sb_t close_sb;
  seq_t close_stamp;
  logic beat_valid;
  jbeat_t beat;
  logic header_valid;
  jheader_t header;
  jpage_t seal_want_r;

  mft_journal_page u_page (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_item          (s2_item_r),
      .i_slow          (slow_r),
      .i_slow_high_next(slow_high_next_r),
      .i_seq_head      (seq_head_r),
      .i_scan          (scan),
      .i_generation    (generation_r),
      .i_seal_want     (seal_want_r),
      .i_start_valid   (start),
      .i_start_page    (i_gen.page),
      .o_next_page     (next_page),
      .o_next_page_plus(next_page_plus),
      .o_open          (page_is_open),
      .o_flag_next     (),
      .o_mark_barrier  (mark_barrier),
      .o_mark_force    (mark_force),
      .o_mark_hold     (mark_hold),
      .o_mark_target   (mark_target),
      .o_open_push     (open_push),
      .o_open_sb       (open_sb),
      .o_open_host     (open_host),
      .o_open_target   (open_target),
      .o_close_push    (close_push),
      .o_close_sb      (close_sb),
      .o_close_stamp   (close_stamp),
      .o_beat_valid    (beat_valid),
      .o_beat          (beat),
      .o_header_valid  (header_valid),
      .o_header        (header)
  );

  assign page_open = page_is_open ? next_page - 1'b1 : next_page;

  // staging writes
  logic sealed_valid;
  jsealed_t sealed;
  mark_t written;
  logic stage_wr_valid;
  logic stage_wr_ready;
  mem_wr_req_t stage_wr;
  logic stage_wr_rsp_valid;

  assign page_sealed = header_valid;

  mft_journal_stage #(
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_beat_valid      (beat_valid),
      .i_beat            (beat),
      .i_header_valid    (header_valid),
      .i_header          (header),
      .o_beat_count      (beat_count),
      .o_header_count    (header_count),
      .o_sealed_valid    (sealed_valid),
      .o_sealed          (sealed),
      .o_written         (written),
      .o_mem_wr_req_valid(stage_wr_valid),
      .i_mem_wr_req_ready(stage_wr_ready),
      .o_mem_wr_req      (stage_wr),
      .i_mem_wr_rsp_valid(stage_wr_rsp_valid),
      .i_mem_wr_rsp      (i_mem_wr_rsp),
      .o_log_valid       (stage_log_valid),
      .i_log_ready       (stage_log_ready),
      .o_log             (stage_log)
  );

  // memory writes of staging and of the checkpoint sub-module
  // The two writers alternate, the grant is held while a write waits, and a response goes back
  // by bit 7 of its tag, which only the checkpoint sub-module sets.
  logic wr_pick_ckpt;
  logic wr_last_ckpt_r;
  logic wr_hold_r;
  logic wr_hold_ckpt_r;

  always_comb begin
    if (wr_hold_r) begin
      wr_pick_ckpt = wr_hold_ckpt_r;
    end else if (stage_wr_valid && ckpt_wr_valid) begin
      wr_pick_ckpt = !wr_last_ckpt_r;
    end else begin
      wr_pick_ckpt = ckpt_wr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_last_ckpt_r <= 1'b0;
      wr_hold_r <= 1'b0;
      wr_hold_ckpt_r <= 1'b0;
    end else begin
      wr_hold_r <= o_mem_wr_req_valid && !i_mem_wr_req_ready;
      wr_hold_ckpt_r <= wr_pick_ckpt;
      if (o_mem_wr_req_valid && i_mem_wr_req_ready) begin
        wr_last_ckpt_r <= wr_pick_ckpt;
      end
    end
  end

  assign o_mem_wr_req_valid = wr_pick_ckpt ? ckpt_wr_valid : stage_wr_valid;
  assign o_mem_wr_req = wr_pick_ckpt ? ckpt_wr : stage_wr;
  assign stage_wr_ready = !wr_pick_ckpt && i_mem_wr_req_ready;
  assign ckpt_wr_ready = wr_pick_ckpt && i_mem_wr_req_ready;
  assign stage_wr_rsp_valid = i_mem_wr_rsp_valid && !i_mem_wr_rsp.tag[MEM_TAG_W-1];
  assign ckpt_wr_rsp_valid = i_mem_wr_rsp_valid && i_mem_wr_rsp.tag[MEM_TAG_W-1];
  assign ckpt_wr_rsp = i_mem_wr_rsp;

  // metadata groups
  jpage_t sent_next;

  mft_journal_meta u_meta (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cfg               (i_cfg),
      .i_sealed_valid      (sealed_valid),
      .i_sealed            (sealed),
      .i_written           (written),
      .i_start_valid       (start),
      .i_start_page        (i_gen.page),
      .i_start_slow        (i_gen.slow),
      .i_seal_want         (seal_want_r),
      .i_anchor_slot_valid (anchor_slot_valid),
      .o_anchor_slot_ready (anchor_slot_ready),
      .i_anchor_slot       (anchor_slot),
      .o_anchor_done_valid (anchor_done_valid),
      .o_anchor_done       (anchor_done),
      .o_meta_tap_valid    (meta_tap_valid),
      .o_meta_tap          (meta_tap),
      .i_ckpt_slot_valid   (ckpt_slot_valid),
      .o_ckpt_slot_ready   (ckpt_slot_ready),
      .i_ckpt_slot         (ckpt_slot),
      .o_ckpt_done_valid   (ckpt_done_valid),
      .o_ckpt_done         (ckpt_done),
      .o_page_durable_valid(page_durable_valid),
      .o_page_durable      (page_durable),
      .o_meta_slot_valid   (o_meta_slot_valid),
      .i_meta_slot_ready   (i_meta_slot_ready),
      .o_meta_slot         (o_meta_slot),
      .i_meta_done_valid   (i_meta_done_valid),
      .o_meta_done_ready   (o_meta_done_ready),
      .i_meta_done         (i_meta_done),
      .o_seal_meta         (o_seal_meta),
      .o_durable_pages     (durable_pages),
      .o_durable_slow      (o_durable_slow),
      .o_sent_next         (sent_next)
  );

  // naming and scan set
  logic   name_want_valid;
  jpage_t name_want;

  mft_journal_name #(
      .OPENS(OPENS)
  ) u_name (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_req_valid         (i_name_req_valid),
      .o_req_ready         (o_name_req_ready),
      .i_req               (i_name_req),
      .o_named_valid       (o_named_valid),
      .i_named_ready       (i_named_ready),
      .o_named             (o_named),
      .o_named_meta        (o_named_meta),
      .i_open_push         (open_push),
      .i_open_sb           (open_sb),
      .i_open_host         (open_host),
      .i_open_target       (open_target),
      .i_close_push        (close_push),
      .i_close_sb          (close_sb),
      .i_close_stamp       (close_stamp),
      .i_anchor_named_valid(anchor_named_valid),
      .i_anchor_named      (anchor_named),
      .i_slow              (slow_r),
      .i_open              (page_is_open),
      .i_next_page         (next_page),
      .i_next_page_plus    (next_page_plus),
      .i_durable_pages     (durable_pages),
      .o_scan              (live_scan),
      .o_want_valid        (name_want_valid),
      .o_want_page         (name_want),
      .o_open_count        (open_count),
      .o_place_released    (place_released)
  );

  assign meta_open_valid = s2_item_r.valid && s2_item_r.open && s2_item_r.meta;
  assign o_meta_open_sb = s2_item_r.sb;

  // idle sealing
  // Without records, a page is sealed anyway once S_low has passed the close stamp of a host
  // superblock since the last header, so the durable S_low that the collector waits on for that
  // superblock catches up. S_low alone is no reason, because every metadata group moves it.
  // Pages sealed for being full are waited for too, because their group would otherwise stay
  // open while the collector holds the host for that durable S_low.
  logic [$clog2(IDLE_CYCLES+1)-1:0] idle_r;
  logic released_r;
  logic sealed_waiting;
  logic idle_want;

  assign sealed_waiting = !page_reached(durable_pages, page_open);
  assign idle_want = idle_r == ($clog2(IDLE_CYCLES + 1))'(IDLE_CYCLES) &&
      (released_r || sealed_waiting);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= '0;
      released_r <= 1'b0;
    end else begin
      if (take_any || idle_want) begin
        idle_r <= '0;
      end else if (idle_r != ($clog2(IDLE_CYCLES + 1))'(IDLE_CYCLES)) begin
        idle_r <= idle_r + 1'b1;
      end
      if (place_released) begin
        released_r <= 1'b1;
      end else if (header_valid) begin
        released_r <= 1'b0;
      end
    end
  end

  // pages waited for
  // Every target is at most one page past the next page, and the largest one decides what the
  // assign stage seals. Every pair is compared at once to keep a single subtract between the next
  // page number and the register. The winner is the first candidate that no earlier one reaches
  // and no later one passes.
  localparam int unsigned WANTS = 5;

  jpage_t want_nxt;
  jpage_t idle_target;
  jpage_t want_page[WANTS];
  logic [WANTS-1:0] want_valid;
  logic [WANTS-1:0] want_ahead[WANTS];
  logic [WANTS-1:0] want_win;

  assign idle_target = page_is_open || !released_r ? next_page : next_page_plus;

  always_comb begin
    want_page[0] = seal_want_r;
    want_page[1] = idle_target;
    want_page[2] = mark_target;
    want_page[3] = name_want;
    want_page[4] = i_ckpt_want_page;
    want_valid   = {
      i_ckpt_want_valid, name_want_valid, mark_barrier || mark_force || mark_hold, idle_want, 1'b1
    };

    for (int i = 0; i < WANTS; i++) begin
      for (int j = 0; j < WANTS; j++) begin
        want_ahead[i][j] = 1'b1;
        if (j < i) begin
          want_ahead[i][j] = !want_valid[j] || !page_reached(want_page[j], want_page[i]);
        end else if (j > i) begin
          want_ahead[i][j] = !want_valid[j] || page_reached(want_page[i], want_page[j]);
        end
      end
      want_win[i] = want_valid[i] && &want_ahead[i];
    end

    want_nxt = '0;
    for (int i = 0; i < WANTS; i++) begin
      want_nxt = want_nxt | (want_win[i] ? want_page[i] : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seal_want_r <= '0;
    end else if (start) begin
      seal_want_r <= i_gen.page;
    end else begin
      seal_want_r <= want_nxt;
    end
  end

  // journal barriers
  logic   barrier_head_valid;
  jpage_t barrier_head;

  mft_fifo #(
      .WIDTH(JPAGE_W),
      .DEPTH(4)
  ) u_barrier_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mark_barrier),
      .o_ready(),
      .i_data (mark_target),
      .o_valid(barrier_head_valid),
      .i_ready(o_jbar_done_valid && i_jbar_done_ready),
      .o_data (barrier_head),
      .o_count(barrier_count),
      .o_empty(),
      .o_full ()
  );

  assign o_jbar_done_valid = barrier_head_valid && page_reached(durable_pages, barrier_head);

  // forced pages and the hold release
  jpage_t force_target_r;
  jpage_t hold_target_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      force_state_r <= W_IDLE;
      hold_state_r  <= W_IDLE;
    end else begin
      case (force_state_r)
        W_IDLE:  if (take_force) force_state_r <= W_PIPE;
        W_PIPE:  if (mark_force) force_state_r <= W_WAIT;
        W_WAIT:  if (o_jforce_ready) force_state_r <= W_IDLE;
        default: force_state_r <= W_IDLE;
      endcase
      case (hold_state_r)
        W_IDLE:  if (take_hold) hold_state_r <= W_PIPE;
        W_PIPE:  if (mark_hold) hold_state_r <= W_WAIT;
        W_WAIT:  if (o_hold_end_ready) hold_state_r <= W_IDLE;
        default: hold_state_r <= W_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (mark_force) begin
      force_target_r <= mark_target;
    end
    if (mark_hold) begin
      hold_target_r <= mark_target;
    end
  end

  assign o_jforce_ready   = force_state_r == W_WAIT && page_reached(durable_pages, force_target_r);
  assign o_hold_end_ready = hold_state_r == W_WAIT && page_reached(durable_pages, hold_target_r);

  logic unused_bits;
  assign unused_bits = ^{i_jforce_seq, i_result.client, i_result.poisoned, i_result.cookie,
      i_result.walk, sent_next};

  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        take_pair_second,
        take_barrier,
        take_force,
        take_hold,
        take_event,
        take_jevent,
        take_ckpt,
        take_result
      }
  ));
  a_delta_lba :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_result && result_change && i_result.new_entry != ENTRY_UNMAPPED
      |-> i_result.lba[LBA_W-1:LBA_W-4] != 4'hF);
  a_jforce_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_jforce_valid && !o_jforce_ready |=> i_jforce_valid);
  a_jbar_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_jbar_done_valid && !i_jbar_done_ready |=> o_jbar_done_valid);
  a_stage_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_wr_valid |-> !stage_wr.tag[MEM_TAG_W-1]);
  a_want_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(want_win));
  for (genvar i = 0; i < WANTS; i++) begin : g_want_check
    a_want_largest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) want_valid[i] |-> page_reached(
        want_nxt, want_page[i]
    ));
  end
  a_start_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !take_any);

endmodule
