module mft_place_core
  import mft_pkg::*;
  import mft_place_pkg::*;
#(
    parameter  int unsigned GROUPS        = NUM_GROUPS,
    parameter  int unsigned GROUP_RESERVE = 2,
    localparam int unsigned SLOT_ADDR_W   = $clog2(GROUPS * SLOTS_PER_GROUP)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // classified host units
    input  logic        i_host_valid,
    output logic        o_host_ready,
    input  class_unit_t i_host,
    input  logic        i_host_hold,
    output logic        o_host_placed,
    input  logic        i_seq_wait,

    // relocation slots
    input  logic         i_reloc_valid,
    output logic         o_reloc_ready,
    input  stream_slot_t i_reloc,

    // metadata and anchor slots
    input  logic         i_meta_valid,
    output logic         o_meta_ready,
    input  stream_slot_t i_meta,

    // re-placed slots of failed groups
    input  logic          i_replace_valid,
    output logic          o_replace_ready,
    input  replace_slot_t i_replace,

    // seal requests
    input  logic [NUM_STREAMS-1:0] i_seal_req,
    input  logic                   i_reloc_starved,
    input  logic                   i_seal_host,
    output logic [            1:0] o_seal_pending,

    // sequence numbers
    input  logic i_seq_set_valid,
    input  seq_t i_seq_set,
    output seq_t o_seq_head,

    // holder ring
    output logic    o_hold_valid,
    output logic    o_hold_dealloc,
    output fill_t   o_hold_count,
    output seq_t    o_hold_seq,
    input  logic    i_hold_ready,
    input  holder_t i_hold_holder,

    // work queues
    output logic        o_report_valid,
    input  logic        i_report_ready,
    output report_job_t o_report,
    output logic        o_stage_valid,
    input  logic        i_stage_ready,
    output stage_job_t  o_stage,
    output logic        o_issue_valid,
    input  logic        i_issue_ready,
    output issue_job_t  o_issue,
    output logic        o_anchor_valid,
    input  logic        i_anchor_ready,

    // group buffer writes
    output logic                          o_slot_wr_en,
    output logic        [SLOT_ADDR_W-1:0] o_slot_wr_addr,
    output place_slot_t                   o_slot_wr,
    output logic                          o_meta_wr_en,
    output group_t                        o_meta_wr_group,
    output group_meta_t                   o_meta_wr,

    // group buffer releases
    input  logic           i_done_release_valid,
    input  group_release_t i_done_release,
    input  logic           i_stage_release_valid,
    output logic           o_stage_release_ready,
    input  group_release_t i_stage_release,

    // acknowledge
    output logic       o_ack_valid,
    input  logic       i_ack_ready,
    output unit_done_t o_ack,

    // superblocks
    output logic                          o_sb_alloc_req_valid,
    input  logic                          i_sb_alloc_req_ready,
    output stream_e                       o_sb_alloc_req,
    output logic                          o_sb_alloc_replace,
    input  logic                          i_sb_alloc_rsp_valid,
    output logic                          o_sb_alloc_rsp_ready,
    input  sb_t                           i_sb_alloc_rsp,
    output logic                          o_sb_event_valid,
    input  logic                          i_sb_event_ready,
    output logic                          o_sb_event_close,
    output sb_t                           o_sb_event_sb,
    output stream_e                       o_sb_event_stream,
    output seq_t                          o_sb_event_stamp,
    output logic                          o_sb_name_req_valid,
    input  logic                          i_sb_name_req_ready,
    output sb_t                           o_sb_name_req,
    input  logic                          i_sb_named_valid,
    output logic                          o_sb_named_ready,
    input  sb_t                           i_sb_named,
    input  logic                          i_sb_named_meta,
    output open_index_t [NUM_STREAMS-1:0] o_named_count,
    input  logic        [         SB_W:0] i_free_count,

    // block lists
    output logic        o_blk_req_valid,
    input  logic        i_blk_req_ready,
    output sb_t         o_blk_req_sb,
    output die_id_t     o_blk_req_die,
    input  logic        i_blk_rsp_valid,
    input  die_blocks_t i_blk_rsp
);

  localparam int unsigned STREAM_W = $clog2(NUM_STREAMS);
  localparam int unsigned WAIT_IDLE = 1024;

  // group pool
  logic init_r;
  logic pool_pop;
  group_t pool_head;
  logic [NUM_STREAMS-1:0] pool_ok;
  logic reloc_held_one;

  // stream state
  logic [NUM_STREAMS-1:0] cur_valid;
  logic [NUM_STREAMS-1:0] cur_closed;
  logic [NUM_STREAMS-1:0] next_valid;
  sb_t [NUM_STREAMS-1:0] cur_sb;
  open_index_t [NUM_STREAMS-1:0] cur_index;
  logic [NUM_STREAMS-1:0] pf_ready;
  die_blocks_t [NUM_STREAMS-1:0] pf_blocks;
  logic [NUM_STREAMS-1:0][PAGE_W-1:0] cursor_page;
  die_id_t [NUM_STREAMS-1:0] cursor_die;
  logic [NUM_STREAMS-1:0] grp_valid_r;
  logic [NUM_STREAMS-1:0] grp_replace_r;
  logic [NUM_STREAMS-1:0] seal_req_r;
  group_t grp_id_r[NUM_STREAMS];
  fill_t grp_fill_r[NUM_STREAMS];
  fill_t grp_slots_r[NUM_STREAMS];
  fill_t grp_fill_next[NUM_STREAMS];
  die_blocks_t grp_blocks_r[NUM_STREAMS];
  logic [PAGE_W-1:0] grp_page_r[NUM_STREAMS];
  die_id_t grp_die_r[NUM_STREAMS];
  sb_t grp_sb_r[NUM_STREAMS];
  open_index_t grp_index_r[NUM_STREAMS];
  logic [31:0] idle_r[2];
  order_t sealed_r[NUM_STREAMS];
  seq_t seq_head_r;

  // cursor positions in a superblock
  logic [NUM_STREAMS-1:0] in_data;
  logic [NUM_STREAMS-1:0] in_summary;
  logic [NUM_STREAMS-1:0] past_end;

  // acknowledge queue and superblock events
  logic event_ready;
  logic ack_push;
  logic ack_ready;
  unit_done_t ack_in;

  // event candidates
  logic [NUM_STREAMS-1:0] open_ok;
  logic [NUM_STREAMS-1:0] seal_ok;
  logic [NUM_STREAMS-1:0] fills;
  logic [NUM_STREAMS-1:0] slot_ok;
  logic [NUM_STREAMS-1:0] new_ok;
  logic [NUM_STREAMS-1:0] replace_ok;
  logic [NUM_STREAMS-1:0] m_seal;
  logic [NUM_STREAMS-1:0] m_summary;
  logic [NUM_STREAMS-1:0] m_switch;
  logic [NUM_STREAMS-1:0] m_skip;
  logic maint_en;
  logic [STREAM_W-1:0] maint_s;
  logic host_dealloc;
  logic [STREAM_W-1:0] host_stream;
  logic host_go;
  logic reloc_go;
  logic meta_go;
  logic [STREAM_W-1:0] replace_s;
  logic replace_go;
  logic replace_en;
  logic prefer_stream_r;
  logic host_en;
  logic reloc_en;
  logic meta_en;
  logic stream_en;
  stream_slot_t stream_slot;
  logic dealloc_en;
  logic slot_en;
  logic [STREAM_W-1:0] slot_s;
  place_slot_t slot_data;

  // An anchor record is a group of its own at the PPA in aux, one plane of superblock 0, sealed
  // at once. It leaves the metadata stream's open group, cursor and order untouched.
  logic stream_anchor;
  logic anchor_ok;
  logic anchor_en;
  ppa_t anchor_ppa;
  die_blocks_t anchor_blocks;

  assign stream_anchor = i_meta.kind == KIND_ANCHOR;
  assign anchor_ok = pool_ok[STREAM_META] && i_stage_ready && i_anchor_ready;
  assign anchor_en = meta_en && stream_anchor;
  assign anchor_ppa = ppa_t'(i_meta.aux);

  always_comb begin
    anchor_blocks = '0;
    anchor_blocks.plane_mask[anchor_ppa.plane] = 1'b1;
    anchor_blocks.block[anchor_ppa.plane] = anchor_ppa.block;
  end

  // The metadata stream passes over its summary stripe. No unit reads a metadata summary, and
  // its program could still wait behind other streams' summaries after the journal has truncated
  // and erased the superblock.
  logic [NUM_STREAMS-1:0] meta_in_summary;

  always_comb begin
    meta_in_summary = '0;
    meta_in_summary[STREAM_META] = in_summary[STREAM_META];
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      open_ok[s] = pf_ready[s] && pool_ok[s] && pf_blocks[s].plane_mask != '0;
      seal_ok[s] = i_stage_ready && i_issue_ready &&
          (!is_host(STREAM_W'(s)) || (i_hold_ready && i_report_ready));
      grp_fill_next[s] = grp_fill_r[s] + 1'b1;
      fills[s] = grp_valid_r[s] && (grp_fill_next[s] == grp_slots_r[s]);
      slot_ok[s] = (grp_valid_r[s] || (cur_valid[s] && in_data[s] && open_ok[s])) &&
          (!fills[s] || seal_ok[s]);
      new_ok[s] = slot_ok[s] && !(grp_valid_r[s] && grp_replace_r[s]);
      replace_ok[s] = slot_ok[s] && !(grp_valid_r[s] && !grp_replace_r[s]);
      m_seal[s] = seal_req_r[s] && grp_valid_r[s] && seal_ok[s];
      m_summary[s] = cur_valid[s] && in_summary[s] && !grp_valid_r[s] && open_ok[s] &&
          i_stage_ready && !meta_in_summary[s];
      m_switch[s] = cur_valid[s] && past_end[s] &&
          (cur_closed[s] ? next_valid[s] : event_ready);
      m_skip[s] = cur_valid[s] && (in_data[s] || in_summary[s]) && !grp_valid_r[s] && pf_ready[s] &&
          (pf_blocks[s].plane_mask == '0 || meta_in_summary[s]);
    end
  end

  always_comb begin
    maint_en = 1'b0;
    maint_s  = '0;
    for (int s = NUM_STREAMS - 1; s >= 0; s--) begin
      if (m_seal[s] || m_summary[s] || m_switch[s] || m_skip[s]) begin
        maint_en = 1'b1;
        maint_s  = STREAM_W'(s);
      end
    end
  end

  assign host_dealloc = i_host.unit.dealloc;
  assign host_stream = i_host.cold ? STREAM_W'(STREAM_COLD) : STREAM_W'(STREAM_HOT);
  assign host_go = i_host_valid && !init_r && (host_dealloc ? (i_hold_ready && i_report_ready) :
      (!i_host_hold && new_ok[host_stream] && (i_host.unit.fua || ack_ready)));
  assign reloc_go = i_reloc_valid && !init_r && new_ok[STREAM_RELOC];
  assign meta_go = i_meta_valid && !init_r && (stream_anchor ? anchor_ok : new_ok[STREAM_META]);
  assign replace_s = i_replace.stream;
  assign replace_go = i_replace_valid && !init_r && replace_ok[replace_s];
  assign replace_en = !maint_en && replace_go;

  // Metadata slots go ahead of host and relocation slots, because a relocation superblock is
  // named only once a journal page is durable, and the journal sends at most one group at a time.
  assign meta_en = !maint_en && !replace_go && meta_go;
  assign host_en = !maint_en && !replace_go && !meta_go && host_go && (!reloc_go || !prefer_stream_r);
  assign reloc_en = !maint_en && !replace_go && !meta_go && reloc_go && !host_en;
  assign stream_en = reloc_en || meta_en;
  assign stream_slot = meta_en ? i_meta : i_reloc;
  assign dealloc_en = host_en && host_dealloc;
  assign slot_en = (host_en && !host_dealloc) || reloc_en || (meta_en && !stream_anchor) ||
      replace_en;
  assign slot_s = replace_en ? replace_s : reloc_en ? STREAM_W'(STREAM_RELOC) :
      meta_en ? STREAM_W'(STREAM_META) : host_stream;
  assign o_host_ready = host_en;
  assign o_host_placed = host_en && !host_dealloc;
  assign o_reloc_ready = reloc_en;
  assign o_meta_ready = meta_en;
  assign o_replace_ready = replace_en;

  always_comb begin
    if (replace_en) begin
      slot_data = i_replace.slot;
    end else if (stream_en) begin
      slot_data.kind = stream_slot.kind;
      slot_data.lba = stream_slot.lba;
      slot_data.handle = stream_slot.handle;
      slot_data.aux = stream_slot.aux;
    end else begin
      slot_data.kind = KIND_DATA;
      slot_data.lba = i_host.unit.lba;
      slot_data.handle = i_host.unit.handle;
      slot_data.aux = AUX_W'(i_host.unit.hz_idx);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_stream_r <= 1'b0;
    end else if (host_en || reloc_en) begin
      prefer_stream_r <= host_en;
    end
  end

  // group open and seal
  logic open_en;
  logic [STREAM_W-1:0] open_s;
  logic seal_en;
  logic [STREAM_W-1:0] seal_s;
  logic seal_summary;
  logic seal_host;
  logic seal_replace;
  group_t seal_group;
  fill_t seal_fill;
  fill_t seal_slots;
  die_blocks_t seal_blocks;
  logic [PAGE_W-1:0] seal_page;
  die_id_t seal_die;
  sb_t seal_sb;
  open_index_t seal_index;
  ppa_t seal_ppa;
  logic [PLANE_W-1:0] seal_plane;
  logic switch_en;
  logic cursor_step;
  group_t slot_group;
  fill_t slot_fill;

  assign switch_en = maint_en && m_switch[maint_s];
  assign seal_summary = maint_en && m_summary[maint_s];
  assign open_en = seal_summary || (slot_en && !grp_valid_r[slot_s]) || anchor_en;
  assign open_s = maint_en ? maint_s : slot_s;
  assign pool_pop = open_en;

  // a die without a good plane in this superblock is passed over, summary stripe included
  logic skip_en;

  assign skip_en = maint_en && m_skip[maint_s];
  assign cursor_step = (open_en && !anchor_en) || skip_en;
  assign seal_en = (maint_en && (m_seal[maint_s] || m_summary[maint_s])) ||
      (slot_en && fills[slot_s]) || anchor_en;
  assign seal_s = maint_en ? maint_s : slot_s;
  assign seal_host = seal_en && !seal_summary && is_host(seal_s);
  assign seal_replace = !seal_summary && !anchor_en && grp_replace_r[seal_s];

  always_comb begin
    if (anchor_en) begin
      seal_group = pool_head;
      seal_fill = fill_t'(1);
      seal_slots = group_slots(anchor_blocks.plane_mask);
      seal_blocks = anchor_blocks;
      seal_page = anchor_ppa.page;
      seal_die = {anchor_ppa.channel, anchor_ppa.die};
      seal_sb = '0;
      seal_index = '0;
    end else if (seal_summary) begin
      seal_group = pool_head;
      seal_fill = '0;
      seal_slots = group_slots(pf_blocks[seal_s].plane_mask);
      seal_blocks = pf_blocks[seal_s];
      seal_page = cursor_page[seal_s];
      seal_die = cursor_die[seal_s];
      seal_sb = cur_sb[seal_s];
      seal_index = cur_index[seal_s];
    end else begin
      seal_group = grp_id_r[seal_s];
      seal_fill = slot_en ? grp_fill_next[seal_s] : grp_fill_r[seal_s];
      seal_slots = grp_slots_r[seal_s];
      seal_blocks = grp_blocks_r[seal_s];
      seal_page = grp_page_r[seal_s];
      seal_die = grp_die_r[seal_s];
      seal_sb = grp_sb_r[seal_s];
      seal_index = grp_index_r[seal_s];
    end
    seal_plane = first_plane(seal_blocks.plane_mask);
    seal_ppa = '{
        channel: seal_die[DIE_ID_W-1-:CHANNEL_W],
        die: seal_die[DIE_W-1:0],
        plane: seal_plane,
        block: seal_blocks.block[seal_plane],
        page: seal_page,
        slot: '0
    };
  end

  assign slot_group = (grp_valid_r[slot_s] && !anchor_en) ? grp_id_r[slot_s] : pool_head;
  assign slot_fill = (grp_valid_r[slot_s] && !anchor_en) ? grp_fill_r[slot_s] : '0;

  // The sequence head steps by at most one group, so only the low bits are added late and the
  // high part is chosen between its register and its increment.
  logic [FILL_W:0] seq_low_sum;
  logic [SEQ_W-FILL_W-1:0] seq_high_next;
  seq_t seq_head_step;

  assign seq_low_sum = {1'b0, seq_head_r[FILL_W-1:0]}
      + (FILL_W + 1)'(seal_en ? seal_slots : fill_t'(1));
  assign seq_high_next = seq_head_r[SEQ_W-1:FILL_W] + 1'b1;
  assign seq_head_step = {seq_low_sum[FILL_W] ? seq_high_next : seq_head_r[SEQ_W-1:FILL_W],
      seq_low_sum[FILL_W-1:0]};

  // group buffer writes
  // Each stream's next slot address is formed from its registers, so the stream choice only
  // selects one and adds nothing.
  logic [NUM_STREAMS-1:0][SLOT_ADDR_W-1:0] stream_slot_addr;
  logic [SLOT_ADDR_W-1:0] head_slot_addr;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      stream_slot_addr[s] = SLOT_ADDR_W'(grp_id_r[s]) * SLOT_ADDR_W'(SLOTS_PER_GROUP) +
          SLOT_ADDR_W'(grp_fill_r[s]);
    end
    head_slot_addr = SLOT_ADDR_W'(pool_head) * SLOT_ADDR_W'(SLOTS_PER_GROUP);
  end

  assign o_slot_wr_en = slot_en || anchor_en;
  assign o_slot_wr_addr = (grp_valid_r[slot_s] && !anchor_en) ? stream_slot_addr[slot_s] :
      head_slot_addr;
  assign o_slot_wr = slot_data;
  assign o_meta_wr_en = seal_en;
  assign o_meta_wr_group = seal_group;
  assign o_meta_wr = '{
          stream: seal_s,
          summary: seal_summary,
          seq_base: seq_head_r,
          slots: seal_slots,
          fill: seal_fill,
          sb: seal_sb,
          page_base: seal_page,
          die_id: seal_die,
          blocks: seal_blocks
      };

  // holders and work queues; a re-placement group counts against the holder of its failed group
  assign o_hold_valid = (seal_host && !seal_replace) || dealloc_en;
  assign o_hold_dealloc = dealloc_en;
  assign o_hold_count = dealloc_en ? fill_t'(1) : seal_fill;
  assign o_hold_seq = seq_head_r;
  assign o_report_valid = (seal_host && !seal_replace) || dealloc_en;
  assign o_report = '{
          dealloc: dealloc_en,
          group: seal_group,
          hz_idx: i_host.unit.hz_idx,
          seq: seq_head_r,
          count: dealloc_en ? fill_t'(1) : seal_fill,
          holder: i_hold_holder
      };
  assign o_stage_valid = seal_en;
  assign o_stage = '{
          group: seal_group,
          stream: seal_s,
          summary: seal_summary,
          die_id: seal_die,
          page_base: seal_page,
          plane_mask: seal_blocks.plane_mask,
          fill: seal_fill,
          open_index: seal_index,
          order: sealed_r[seal_s],
          ppa: seal_ppa,
          anchor: anchor_en
      };
  assign o_issue_valid = seal_en && !seal_summary && !anchor_en;
  assign o_anchor_valid = anchor_en;
  assign o_issue = '{
          group: seal_group,
          stream: seal_s,
          open_index: seal_index,
          order: sealed_r[seal_s],
          ppa: seal_ppa
      };

  // acknowledge at placement
  assign ack_push = host_en && !host_dealloc && !i_host.unit.fua;
  assign ack_in = '{tag: i_host.unit.tag, offset: i_host.unit.offset, status: HST_OK};
  mft_fifo #(
      .WIDTH($bits(unit_done_t)),
      .DEPTH(4)
  ) u_ack (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ack_push),
      .o_ready(ack_ready),
      .i_data (ack_in),
      .o_valid(o_ack_valid),
      .i_ready(i_ack_ready),
      .o_data (o_ack),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // superblocks, names and events
  logic [NUM_STREAMS-1:0] demand;
  logic [NUM_STREAMS-1:0] replace_demand;

  always_comb begin
    demand = '0;
    replace_demand = '0;
    if (i_host_valid && !host_dealloc) begin
      demand[host_stream] = 1'b1;
    end
    if (i_reloc_valid) begin
      demand[STREAM_RELOC] = 1'b1;
    end
    if (i_meta_valid && !stream_anchor) begin
      demand[STREAM_META] = 1'b1;
    end
    if (i_replace_valid) begin
      demand[replace_s] = 1'b1;
      replace_demand[replace_s] = 1'b1;
    end
  end

  mft_place_super u_super (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_init              (init_r),
      .i_cfg               (i_cfg),
      .i_demand            (demand),
      .i_replace_demand    (replace_demand),
      .i_free_count        (i_free_count),
      .i_switch_valid      (switch_en),
      .i_switch_stream     (maint_s),
      .i_seq_head          (seq_head_r),
      .o_event_ready       (event_ready),
      .o_cur_valid         (cur_valid),
      .o_cur_closed        (cur_closed),
      .o_next_valid        (next_valid),
      .o_cur_sb            (cur_sb),
      .o_cur_index         (cur_index),
      .i_open_valid        (cursor_step),
      .i_open_stream       (open_s),
      .o_cursor_page       (cursor_page),
      .o_cursor_die        (cursor_die),
      .o_in_data           (in_data),
      .o_in_summary        (in_summary),
      .o_past_end          (past_end),
      .o_sb_alloc_req_valid(o_sb_alloc_req_valid),
      .i_sb_alloc_req_ready(i_sb_alloc_req_ready),
      .o_sb_alloc_req      (o_sb_alloc_req),
      .o_sb_alloc_replace  (o_sb_alloc_replace),
      .i_sb_alloc_rsp_valid(i_sb_alloc_rsp_valid),
      .o_sb_alloc_rsp_ready(o_sb_alloc_rsp_ready),
      .i_sb_alloc_rsp      (i_sb_alloc_rsp),
      .o_sb_event_valid    (o_sb_event_valid),
      .i_sb_event_ready    (i_sb_event_ready),
      .o_sb_event_close    (o_sb_event_close),
      .o_sb_event_sb       (o_sb_event_sb),
      .o_sb_event_stream   (o_sb_event_stream),
      .o_sb_event_stamp    (o_sb_event_stamp),
      .o_sb_name_req_valid (o_sb_name_req_valid),
      .i_sb_name_req_ready (i_sb_name_req_ready),
      .o_sb_name_req       (o_sb_name_req),
      .i_sb_named_valid    (i_sb_named_valid),
      .o_sb_named_ready    (o_sb_named_ready),
      .i_sb_named          (i_sb_named),
      .i_sb_named_meta     (i_sb_named_meta),
      .o_named_count       (o_named_count)
  );

  // block lists a group ahead
  mft_place_blocks u_blocks (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cur_valid    (cur_valid),
      .i_past_end     (past_end),
      .i_cur_sb       (cur_sb),
      .i_cursor_die   (cursor_die),
      .i_switch_valid (switch_en),
      .i_open_valid   (cursor_step),
      .i_open_stream  (open_s),
      .o_ready        (pf_ready),
      .o_blocks       (pf_blocks),
      .o_blk_req_valid(o_blk_req_valid),
      .i_blk_req_ready(i_blk_req_ready),
      .o_blk_req_sb   (o_blk_req_sb),
      .o_blk_req_die  (o_blk_req_die),
      .i_blk_rsp_valid(i_blk_rsp_valid),
      .i_blk_rsp      (i_blk_rsp)
  );

  // group pool
  mft_place_pool #(
      .GROUPS       (GROUPS),
      .GROUP_RESERVE(GROUP_RESERVE)
  ) u_pool (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_open_valid         (pool_pop),
      .i_open_stream        (open_s),
      .o_head               (pool_head),
      .o_open_ok            (pool_ok),
      .o_reloc_held_one     (reloc_held_one),
      .o_init               (init_r),
      .i_done_release_valid (i_done_release_valid),
      .i_done_release       (i_done_release),
      .i_stage_release_valid(i_stage_release_valid),
      .o_stage_release_ready(o_stage_release_ready),
      .i_stage_release      (i_stage_release)
  );

  // idle host groups sealed for a write waiting in the hazard table
  // The waiting write's earlier write may sit in an open host group that nothing else fills, so
  // that group is sealed once the host input has been idle for WAIT_IDLE cycles, whatever
  // PAD_IDLE is.
  logic [1:0] host_partial;
  logic wait_seal;

  always_comb begin
    wait_seal = i_seq_wait && !i_host_valid;
    for (int s = 0; s < 2; s++) begin
      host_partial[s] = grp_valid_r[s] && !grp_replace_r[s];
      if (host_partial[s] && idle_r[s] < WAIT_IDLE) begin
        wait_seal = 1'b0;
      end
    end
    if (host_partial == '0) begin
      wait_seal = 1'b0;
    end
  end

  // per-stream registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grp_valid_r <= '0;
      seal_req_r  <= '0;
      seq_head_r  <= seq_t'(1);
      for (int s = 0; s < NUM_STREAMS; s++) begin
        grp_fill_r[s] <= '0;
        sealed_r[s]   <= '0;
      end
      idle_r[0] <= '0;
      idle_r[1] <= '0;
      grp_replace_r <= '0;
    end else begin
      // sequence head
      if (i_seq_set_valid) begin
        seq_head_r <= i_seq_set;
      end else if (seal_en || dealloc_en) begin
        seq_head_r <= seq_head_step;
      end

      if (o_issue_valid) begin
        sealed_r[seal_s] <= sealed_r[seal_s] + 1'b1;
      end

      // seal requests
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (seal_en && !anchor_en && seal_s == STREAM_W'(s) || !grp_valid_r[s]) begin
          seal_req_r[s] <= 1'b0;
        end
        if (i_seal_req[s] || (i_seal_host && is_host(STREAM_W'(s)))) begin
          seal_req_r[s] <= 1'b1;
        end
      end

      // a re-placed slot ends an ordinary open group, and the last one seals its own group
      if (i_replace_valid && grp_valid_r[replace_s] && !grp_replace_r[replace_s]) begin
        seal_req_r[replace_s] <= 1'b1;
      end
      if (replace_en && i_replace.last && !fills[replace_s]) begin
        seal_req_r[replace_s] <= 1'b1;
      end

      // A starved collector holds every handle in placement. Once no earlier relocation group is
      // left to return handles, the open one is sealed partial, or collection would stop.
      if (i_reloc_starved && grp_valid_r[STREAM_RELOC] && reloc_held_one) begin
        seal_req_r[STREAM_RELOC] <= 1'b1;
      end

      for (int s = 0; s < 2; s++) begin
        if (slot_en && slot_s == STREAM_W'(s) || !grp_valid_r[s]) begin
          idle_r[s] <= '0;
        end else if (idle_r[s] >= i_cfg.pad_idle) begin
          seal_req_r[s] <= 1'b1;
        end else begin
          idle_r[s] <= idle_r[s] + 1'b1;
        end
        if (wait_seal && host_partial[s]) begin
          seal_req_r[s] <= 1'b1;
        end
      end

      // group open, fill and seal
      if (slot_en) begin
        if (!grp_valid_r[slot_s]) begin
          grp_valid_r[slot_s] <= 1'b1;
          grp_replace_r[slot_s] <= replace_en;
          grp_fill_r[slot_s] <= fill_t'(1);
        end else if (fills[slot_s]) begin
          grp_valid_r[slot_s] <= 1'b0;
        end else begin
          grp_fill_r[slot_s] <= grp_fill_r[slot_s] + 1'b1;
        end
      end
      if (maint_en && m_seal[maint_s]) begin
        grp_valid_r[maint_s] <= 1'b0;
      end

    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_en && !grp_valid_r[slot_s]) begin
      grp_id_r[slot_s] <= pool_head;
      grp_slots_r[slot_s] <= group_slots(pf_blocks[slot_s].plane_mask);
      grp_blocks_r[slot_s] <= pf_blocks[slot_s];
      grp_page_r[slot_s] <= cursor_page[slot_s];
      grp_die_r[slot_s] <= cursor_die[slot_s];
      grp_sb_r[slot_s] <= cur_sb[slot_s];
      grp_index_r[slot_s] <= cur_index[slot_s];
    end
  end

  assign o_seq_head = seq_head_r;
  assign o_seal_pending = seal_req_r[1:0];

  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, anchor_ppa.slot, stream_slot.stream};

  // checks
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {maint_en, host_en, reloc_en, meta_en, replace_en}
  ));
  a_replace_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_en && grp_valid_r[slot_s] |-> grp_replace_r[slot_s] == replace_en);
  a_replace_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_replace_valid && !o_replace_ready |=> i_replace_valid && $stable(
      i_replace
  ));
  a_queues_on_seal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seal_en |-> i_stage_ready && (seal_summary || (anchor_en ? i_anchor_ready : i_issue_ready)));
  a_holder_on_seal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hold_valid |-> i_hold_ready && i_report_ready);
  a_reloc_port_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reloc_valid |-> i_reloc.stream == STREAM_RELOC);
  a_meta_port_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_meta_valid |-> i_meta.stream == STREAM_META);
  a_fill_in_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_en |-> slot_fill < fill_t'(SLOTS_PER_GROUP));
  a_slot_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot_wr_en |-> o_slot_wr_addr == SLOT_ADDR_W'(slot_group) * SLOT_ADDR_W'(SLOTS_PER_GROUP)
      + SLOT_ADDR_W'(slot_fill));
  a_host_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_host_valid && !o_host_ready |=> i_host_valid && $stable(
      i_host
  ));
  a_reloc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reloc_valid && !o_reloc_ready |=> i_reloc_valid && $stable(
      i_reloc
  ));
  a_meta_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_meta_valid && !o_meta_ready |=> i_meta_valid && $stable(
      i_meta
  ));
  a_close_needs_no_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cur_valid & past_end & ~cur_closed & ~m_switch & {NUM_STREAMS{event_ready}}) == '0);
  a_starved_sealed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reloc_starved && grp_valid_r[STREAM_RELOC] && reloc_held_one |=>
      seal_req_r[STREAM_RELOC] || !grp_valid_r[STREAM_RELOC]);
  a_meta_no_summary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seal_summary |-> seal_s != STREAM_META);
  a_seal_reset_value :
  assert property (@(posedge i_clk) !i_rst_n |=> o_seal_pending == '0);

endmodule
