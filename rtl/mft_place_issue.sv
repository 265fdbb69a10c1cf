module mft_place_issue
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

    // sealed data groups and staged summary groups
    input  logic       i_data_valid,
    output logic       o_data_ready,
    input  issue_job_t i_data,
    input  logic       i_summary_valid,
    output logic       o_summary_ready,
    input  issue_job_t i_summary,
    input  logic       i_anchor_valid,
    output logic       o_anchor_ready,
    input  issue_job_t i_anchor,

    input open_index_t [NUM_STREAMS-1:0] i_named_count,

    // program jobs
    output logic       o_prog_job_valid,
    input  logic       i_prog_job_ready,
    output sched_job_t o_prog_job,

    // completions judged by the completion handler, and groups left unprogrammed
    input  logic                             i_judged_valid,
    input  group_t                           i_judged_group,
    input  logic        [               1:0] i_judged_stream,
    input  die_id_t                          i_judged_die,
    input  sb_t                              i_judged_sb,
    input  die_blocks_t                      i_judged_blocks,
    input  logic        [PLANES_PER_DIE-1:0] i_judged_failed,
    output logic        [PLANES_PER_DIE-1:0] o_skipped      [GROUPS],
    output logic                             o_cancel_valid,
    input  logic                             i_cancel_ready,
    output group_t                           o_cancel_group,

    // slot operations of a group
    input  logic     i_grp_req_valid,
    output logic     o_grp_req_ready,
    input  group_t   i_grp_req,
    output logic     o_slot_valid,
    input  logic     i_slot_ready,
    output slot_op_t o_slot
);

  localparam int unsigned QUEUES = NUM_STREAMS + 1;
  localparam int unsigned QUEUE_W = $clog2(QUEUES);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned CRC_W = 8 * OOB_CRC_BYTES;
  localparam logic [CRC_W-1:0] CRC_EARLY_MASK = {
    {(CRC_W - 2 - SEQ_W - LBA_W) {1'b0}}, {(2 + SEQ_W) {1'b1}}, {LBA_W{1'b0}}
  };
  localparam int unsigned STAGE_PAGES_W = 5;
  localparam int unsigned KEY_W = 2 + DIE_ID_W;
  localparam int unsigned KEYS = 2 ** KEY_W;
  localparam int unsigned SB_KEY_W = 2;
  localparam int unsigned GROWN_KEY_W = KEY_W + SB_KEY_W;
  localparam int unsigned GROWN_KEYS = 2 ** GROWN_KEY_W;

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [SB_KEY_W-1:0] sb_key_t;
  typedef logic [GROWN_KEY_W-1:0] grown_key_t;

  typedef struct packed {
    sb_t         sb;
    die_blocks_t blocks;
  } grown_t;

  typedef struct packed {
    sb_t         sb;
    die_blocks_t blocks;
  } side_t;

  // Grown bad planes. A group of a (stream, die) pair is dispatched only once the completion of
  // the one before it has been judged, so a failure is known before any later group of its die
  // and stream leaves. The failed planes are kept for the pair and the low bits of the open index
  // of their superblock, because a summary group can still wait while the stream's data groups
  // fail in its next superblocks. The blocks are kept with them, because an entry outlives the
  // erase of its superblock, and a later open of that superblock may hold a spare on those planes.
  logic [KEYS-1:0] pending_r;
  logic [GROWN_KEYS-1:0] grown_valid_r;
  logic [GROUPS-1:0] tracked_r;
  sb_key_t sb_key_r[GROUPS];
  logic [PLANES_PER_DIE-1:0] skip_r[GROUPS];
  key_t [QUEUES-1:0] head_key;

  // per-stream queues in seal order, and one queue of summary groups
  logic [QUEUES-1:0] push;
  logic [QUEUES-1:0] ready;
  logic [QUEUES-1:0] head_valid;
  logic [QUEUES-1:0] pop;
  logic [QUEUES-1:0] go;
  order_t dispatched_r[NUM_STREAMS];
  issue_job_t head[QUEUES];

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    open_index_t distance;

    if (q < NUM_STREAMS) begin : g_data
      assign push[q] = i_data_valid && i_data.stream == 2'(q);
    end else begin : g_summary
      assign push[q] = i_summary_valid;
    end

    mft_fifo_ram #(
        .WIDTH($bits(issue_job_t)),
        .DEPTH(GROUPS)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid(push[q]),
        .o_ready(ready[q]),
        .i_data ((q < NUM_STREAMS) ? i_data : i_summary),
        .o_valid(head_valid[q]),
        .i_ready(pop[q]),
        .o_data (head[q]),
        .o_count(),
        .o_empty(),
        .o_full ()
    );

    // a superblock is named once the named count has passed its open index
    assign distance = i_named_count[head[q].stream] - head[q].open_index;
    assign head_key[q] = {head[q].stream, head[q].ppa.channel, head[q].ppa.die};
    if (q < NUM_STREAMS) begin : g_data_go
      assign go[q] = distance != '0 && !distance[OPEN_INDEX_W-1] && !pending_r[head_key[q]];
    end else begin : g_summary_go
      order_t behind;

      // a summary group follows every data group its stream sealed before it
      assign behind = dispatched_r[head[q].stream] - head[q].order;
      assign go[q] = distance != '0 && !distance[OPEN_INDEX_W-1] && !behind[ORDER_W-1] &&
          !pending_r[head_key[q]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        dispatched_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (pop[s]) begin
          dispatched_r[s] <= dispatched_r[s] + 1'b1;
        end
      end
    end
  end

  assign o_data_ready = &ready[NUM_STREAMS-1:0];
  assign o_summary_ready = ready[NUM_STREAMS];

  // An anchor group waits in a register of its own and goes ahead of the queues, because a
  // metadata group of a new superblock waits in its queue until an anchor names it.
  logic anchor_valid_r;
  issue_job_t anchor_r;
  logic anchor_load;

  assign o_anchor_ready = !anchor_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      anchor_valid_r <= 1'b0;
    end else if (i_anchor_valid) begin
      anchor_valid_r <= 1'b1;
    end else if (anchor_load) begin
      anchor_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_anchor_valid) begin
      anchor_r <= i_anchor;
    end
  end

  // dispatch
  logic job_valid_r;
  sched_job_t job_r;
  logic job_load;
  logic job_free;
  logic job_take;
  logic [QUEUES-1:0] grant;
  logic [QUEUE_W-1:0] grant_index;
  issue_job_t job_next;
  logic job_checked_r;
  grown_key_t job_key_r;
  grown_key_t load_key;
  side_t side_rd;
  logic [PLANE_W-1:0] kept_plane;
  sched_job_t job_out;
  grown_t grown_rd;
  logic grown_hit;
  logic [PLANES_PER_DIE-1:0] stale;
  logic cancel;
  logic cancel_valid_r;
  group_t cancel_group_r;

  mft_rr_arb #(
      .N(QUEUES)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (head_valid & go),
      .i_advance(job_load),
      .o_gnt    (grant),
      .o_gnt_idx(grant_index)
  );

  assign job_free = !job_valid_r || job_take;
  assign anchor_load = anchor_valid_r && job_free;
  assign job_load = job_free && grant != '0 && !anchor_valid_r;
  assign pop = job_load ? grant : '0;
  assign job_next = anchor_valid_r ? anchor_r : head[grant_index];

  logic unused_job;
  assign unused_job = ^{job_next.open_index, job_next.order};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
    end else if (job_load || anchor_load) begin
      job_valid_r <= 1'b1;
    end else if (job_take) begin
      job_valid_r <= 1'b0;
    end
  end

  assign load_key = {head_key[grant_index], head[grant_index].open_index[SB_KEY_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (job_load || anchor_load) begin
      job_checked_r <= job_load;
      job_key_r <= load_key;
    end
  end

  // superblock and blocks of each sealed group, and the grown bad planes of its pair
  mft_ram_1r1w #(
      .WIDTH($bits(side_t)),
      .DEPTH(GROUPS)
  ) u_side (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (job_load),
      .i_rd_addr(head[grant_index].group[$clog2(GROUPS)-1:0]),
      .o_rd_data(side_rd),
      .i_wr_en  (i_meta_wr_en),
      .i_wr_addr(i_meta_wr_group[$clog2(GROUPS)-1:0]),
      .i_wr_data({i_meta_wr.sb, i_meta_wr.blocks})
  );

  logic grown_wr_en;
  key_t judged_key;
  grown_key_t judged_grown_key;
  logic [PLANES_PER_DIE-1:0] judged_planes;
  die_blocks_t judged_grown;
  logic judged_tracked;

  assign judged_key = {i_judged_stream, i_judged_die};
  assign judged_grown_key = {judged_key, sb_key_r[i_judged_group[$clog2(GROUPS)-1:0]]};
  assign judged_tracked = i_judged_valid && tracked_r[i_judged_group[$clog2(GROUPS)-1:0]];
  assign judged_planes = i_judged_failed | skip_r[i_judged_group[$clog2(GROUPS)-1:0]];
  assign grown_wr_en = judged_tracked && judged_planes != '0;

  always_comb begin
    judged_grown = i_judged_blocks;
    judged_grown.plane_mask = judged_planes;
  end

  mft_ram_1r1w #(
      .WIDTH($bits(grown_t)),
      .DEPTH(GROWN_KEYS)
  ) u_grown (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (job_load),
      .i_rd_addr(load_key),
      .o_rd_data(grown_rd),
      .i_wr_en  (grown_wr_en),
      .i_wr_addr(judged_grown_key),
      .i_wr_data({i_judged_sb, judged_grown})
  );

  // A group whose planes include grown bad ones of its pair is programmed without them, and the
  // slots of those planes are placed again as for a failed program. With no plane left it is not
  // programmed at all and goes straight to the completion handler.
  assign grown_hit = job_checked_r && grown_valid_r[job_key_r] && grown_rd.sb == side_rd.sb;

  always_comb begin
    for (int p = 0; p < PLANES_PER_DIE; p++) begin
      stale[p] = grown_hit && grown_rd.blocks.plane_mask[p] && side_rd.blocks.plane_mask[p] &&
          grown_rd.blocks.block[p] == side_rd.blocks.block[p];
    end
  end
  assign cancel = stale != '0 && stale == side_rd.blocks.plane_mask;
  assign kept_plane = first_plane(side_rd.blocks.plane_mask & ~stale);
  assign job_take = job_valid_r && (cancel ? !cancel_valid_r : i_prog_job_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      grown_valid_r <= '0;
      tracked_r <= '0;
      for (int g = 0; g < GROUPS; g++) begin
        skip_r[g] <= '0;
      end
    end else begin
      if (job_load) begin
        pending_r[head_key[grant_index]] <= 1'b1;
      end
      if (judged_tracked) begin
        pending_r[judged_key] <= 1'b0;
      end
      if (grown_wr_en) begin
        grown_valid_r[judged_grown_key] <= 1'b1;
      end
      if (job_take) begin
        tracked_r[job_r.group[$clog2(GROUPS)-1:0]] <= job_checked_r;
        skip_r[job_r.group[$clog2(GROUPS)-1:0]] <= stale;
      end
    end
  end

  assign o_skipped = skip_r;

  // An unprogrammed group reaches the completion handler a cycle after its take, so its skipped
  // planes are already written when the handler reads them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cancel_valid_r <= 1'b0;
    end else if (job_take && cancel) begin
      cancel_valid_r <= 1'b1;
    end else if (i_cancel_ready) begin
      cancel_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_take && cancel) begin
      cancel_group_r <= job_r.group;
    end
    if (job_take) begin
      sb_key_r[job_r.group[$clog2(GROUPS)-1:0]] <= job_key_r[SB_KEY_W-1:0];
    end
  end

  assign o_cancel_valid = cancel_valid_r;
  assign o_cancel_group = cancel_group_r;

  always_ff @(posedge i_clk) begin
    if (job_load || anchor_load) begin
      job_r <= '{
          cls: job_class(job_next.stream),
          op: NOP_PROGRAM,
          ppa: job_next.ppa,
          handle: '0,
          group: job_next.group,
          ctx: SCHED_CTX_W'(job_next.group)
      };
    end
  end

  // the job names the first slot it programs
  always_comb begin
    job_out = job_r;
    if (stale != '0) begin
      job_out.ppa.plane = kept_plane;
      job_out.ppa.block = side_rd.blocks.block[kept_plane];
    end
  end

  assign o_prog_job_valid = job_valid_r && !cancel;
  assign o_prog_job = job_out;

  // group records
  group_meta_t meta_rd_data;
  logic meta_rd_en;

  mft_ram_1r1w #(
      .WIDTH($bits(group_meta_t)),
      .DEPTH(GROUPS)
  ) u_meta (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (meta_rd_en),
      .i_rd_addr(i_grp_req[$clog2(GROUPS)-1:0]),
      .o_rd_data(meta_rd_data),
      .i_wr_en  (i_meta_wr_en),
      .i_wr_addr(i_meta_wr_group[$clog2(GROUPS)-1:0]),
      .i_wr_data(i_meta_wr)
  );

  // group stream
  typedef enum logic [1:0] {
    IDLE,
    META,
    STREAM
  } stream_state_e;

  stream_state_e state_r;
  group_t group_r;
  fill_t walk_index;
  logic [1:0] page;
  logic [PLANE_W-1:0] plane;
  logic [SLOT_W-1:0] slot;
  logic last;
  logic [OUT_COUNT_W-1:0] out_count;
  logic op_issue;
  logic crc_valid_r;
  logic op_valid_r;
  logic [PAGE_W-1:0] summary_pages;

  assign o_grp_req_ready = state_r == IDLE;
  assign meta_rd_en = i_grp_req_valid && o_grp_req_ready;
  assign summary_pages = PAGE_W'(((PAGE_W + 1)'(i_cfg.pages) + (PAGE_W + 1)'(60)) >> 6);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IDLE;
    end else begin
      case (state_r)
        IDLE:    if (meta_rd_en) state_r <= META;
        META:    state_r <= STREAM;
        default: if (op_issue && last) state_r <= IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (meta_rd_en) begin
      group_r <= i_grp_req;
    end
  end

  // planes left out of a skipped group
  logic [PLANES_PER_DIE-1:0] group_skip;
  logic [PLANES_PER_DIE-1:0] walk_mask;
  logic skipping;
  fill_t index;

  assign group_skip = skip_r[group_r[$clog2(GROUPS)-1:0]];
  assign skipping = group_skip != '0;
  assign walk_mask = meta_rd_data.blocks.plane_mask & ~group_skip;
  assign index = skipping ? sealed_position(
      meta_rd_data.blocks.plane_mask, page, plane, slot
  ) : walk_index;

  mft_place_walk u_walk (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(state_r == META),
      .i_mask (walk_mask),
      .i_slots(skipping ? group_slots(walk_mask) : meta_rd_data.slots),
      .i_step (op_issue),
      .o_index(walk_index),
      .o_page (page),
      .o_plane(plane),
      .o_slot (slot),
      .o_last (last)
  );

  assign op_issue = state_r == STREAM &&
      (out_count + OUT_COUNT_W'(op_valid_r) + OUT_COUNT_W'(crc_valid_r) < OUT_COUNT_W'(OUT_DEPTH));

  // operation fields, one cycle behind the slot read
  logic [SLOT_ADDR_W-1:0] rd_addr;
  place_slot_t rd_data;
  logic op_data_r;
  logic op_summary_r;
  logic op_last_r;
  ppa_t op_ppa_r;
  seq_t op_seq_r;
  handle_t op_handle_r;
  logic op_is_data;
  logic op_is_summary;
  slot_op_t op_out;
  logic [8*OOB_CRC_BYTES-1:0] crc_data;
  slot_op_t crc_op_r;
  logic [8*OOB_CRC_BYTES-1:0] crc_data_r;
  logic [31:0] crc;
  logic [31:0] crc_early;
  logic [31:0] crc_early_r;
  logic [31:0] crc_late;
  logic [31:0] crc_zero;
  slot_op_t out_op;

  assign op_is_data = index < meta_rd_data.fill;
  assign op_is_summary = meta_rd_data.summary && PAGE_W'(index) < summary_pages;
  assign rd_addr = SLOT_ADDR_W'(group_r) * SLOT_ADDR_W'(SLOTS_PER_GROUP) + SLOT_ADDR_W'(index);

  mft_ram_1r1w #(
      .WIDTH($bits(place_slot_t)),
      .DEPTH(GROUPS * SLOTS_PER_GROUP)
  ) u_slots (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (op_issue && op_is_data),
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
      op_data_r <= op_is_data;
      op_summary_r <= op_is_summary;
      op_last_r <= last;
      op_ppa_r <= '{
          channel: meta_rd_data.die_id[DIE_ID_W-1-:CHANNEL_W],
          die: meta_rd_data.die_id[DIE_W-1:0],
          plane: plane,
          block: meta_rd_data.blocks.block[plane],
          page: meta_rd_data.page_base + PAGE_W'(page),
          slot: slot
      };
      op_seq_r <= meta_rd_data.seq_base + SEQ_W'(walk_index);
      op_handle_r <= i_cfg.region_handle_base + i_cfg.summary_page +
          HANDLE_W'({meta_rd_data.die_id, meta_rd_data.stream, STAGE_PAGES_W'(0)}) + HANDLE_W'(index);
    end
  end

  // oob and crc
  always_comb begin
    op_out.ppa = op_ppa_r;
    op_out.pad = !op_data_r && !op_summary_r;
    op_out.last = op_last_r;
    op_out.oob.reserved = '0;
    op_out.oob.stream = meta_rd_data.stream;
    op_out.oob.seq = op_seq_r;
    if (op_data_r) begin
      op_out.handle   = rd_data.handle;
      op_out.oob.kind = rd_data.kind;
      op_out.oob.lba  = rd_data.lba;
    end else if (op_summary_r) begin
      op_out.handle   = op_handle_r;
      op_out.oob.kind = KIND_SUMMARY;
      op_out.oob.lba  = LBA_NONE;
    end else begin
      op_out.handle   = '0;
      op_out.oob.kind = KIND_PAD;
      op_out.oob.lba  = LBA_NONE;
    end
    op_out.oob.crc = '0;
  end

  assign crc_data = {
    11'h000,
    op_data_r ? rd_data.kind : (op_summary_r ? KIND_SUMMARY : KIND_PAD),
    meta_rd_data.stream,
    op_seq_r,
    op_data_r ? rd_data.lba : LBA_NONE
  };

  // The CRC is finished in a stage of its own, because its XOR network does not fit behind the
  // slot RAM read in one cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_valid_r <= 1'b0;
    end else begin
      crc_valid_r <= op_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_valid_r) begin
      crc_op_r    <= op_out;
      crc_data_r  <= crc_data;
      crc_early_r <= crc_early;
    end
  end

  // CRC-32C is affine in its data, crc(a ^ b) = crc(a) ^ crc(b) ^ crc(0). The part over the
  // sequence number and stream, which are known before the slot RAM read, is summed in the cycle
  // of the read, and the part over kind and LBA in the next, so neither cycle holds the whole
  // XOR network.
  mft_crc32c #(
      .BYTES(OOB_CRC_BYTES)
  ) u_crc_early (
      .i_data(crc_data & CRC_EARLY_MASK),
      .o_crc (crc_early)
  );

  mft_crc32c #(
      .BYTES(OOB_CRC_BYTES)
  ) u_crc_late (
      .i_data(crc_data_r & ~CRC_EARLY_MASK),
      .o_crc (crc_late)
  );

  mft_crc32c #(
      .BYTES(OOB_CRC_BYTES)
  ) u_crc_zero (
      .i_data('0),
      .o_crc (crc_zero)
  );

  assign crc = crc_early_r ^ crc_late ^ crc_zero;

  always_comb begin
    out_op = crc_op_r;
    out_op.oob.crc = crc;
  end

  logic out_ready;

  mft_fifo #(
      .WIDTH($bits(slot_op_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(crc_valid_r),
      .o_ready(out_ready),
      .i_data (out_op),
      .o_valid(o_slot_valid),
      .i_ready(i_slot_ready),
      .o_data (o_slot),
      .o_count(out_count),
      .o_empty(),
      .o_full ()
  );

  logic unused_aux;
  assign unused_aux = ^{i_cfg, i_meta_wr_group, i_grp_req, rd_data.aux, meta_rd_data.sb, i_judged_group};

  // checks
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push & ~ready) == '0);
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) crc_valid_r |-> out_ready);
  a_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_prog_job_valid && !i_prog_job_ready |=> o_prog_job_valid && $stable(
      o_prog_job
  ));
  a_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_valid && !o_data_ready |=> i_data_valid && $stable(
      i_data
  ));
  a_grp_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grp_req_valid && !o_grp_req_ready |=> i_grp_req_valid && $stable(
      i_grp_req
  ));
  a_cancel_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cancel_valid && !i_cancel_ready |=> o_cancel_valid && $stable(
      o_cancel_group
  ));
  a_judged_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      judged_tracked |-> pending_r[judged_key]);
  a_group_has_ops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == STREAM |-> meta_rd_data.slots != '0);

endmodule
