module mft_rebuild_scan
  import mft_pkg::*;
#(
    parameter  int unsigned SCAN_ENTRIES = 16777216,
    parameter  int unsigned SCAN_DEPTH   = 1024,
    localparam int unsigned INDEX_W      = $clog2(SCAN_ENTRIES),
    localparam int unsigned WINDOW_W     = scan_window_width(SCAN_ENTRIES),
    localparam int unsigned PLACE_W      = $clog2(SCAN_SET_SIZE)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // control
    input  logic      i_start,
    input  seq_t      i_slow,
    input  scan_set_t i_scan_set,
    output logic      o_busy,
    output logic      o_error,
    output logic      o_found,
    output seq_t      o_max_seq,

    // deallocates of replay
    input  logic i_dealloc_valid,
    output logic o_dealloc_ready,
    input  lba_t i_dealloc_lba,
    input  seq_t i_dealloc_seq,

    // block remap reads
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,

    // read_oob jobs
    output logic        o_job_valid,
    input  logic        i_job_ready,
    output sched_job_t  o_job,
    input  logic        i_done_valid,
    output logic        o_done_ready,
    input  sched_done_t i_done,

    // scan array entries
    output logic                 o_entry_valid,
    input  logic                 i_entry_ready,
    output logic   [INDEX_W-1:0] o_entry_index,
    output lba_t                 o_entry_lba,
    output entry_t               o_entry_new,

    // skipped slots
    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log
);

  localparam int unsigned REMAP_BEATS = 32;
  localparam int unsigned BEAT_INDEX_W = $clog2(REMAP_BEATS);
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned OUTSTANDING_W = $clog2(SCAN_DEPTH + 1);
  localparam int unsigned ENTRY_ITEM_W = INDEX_W + LBA_W + ENTRY_W;

  typedef enum logic [1:0] {
    SCAN_IDLE,
    SCAN_PICK,
    SCAN_LOAD,
    SCAN_VISIT
  } scan_state_e;

  // superblock sequencing
  scan_state_e state_r;
  logic [PLACE_W:0] place_r;
  logic [AXI_ADDR_W-1:0] remap_base;
  logic [AXI_ADDR_W-1:0] sb_base_r;
  logic place_valid;
  logic error_r;

  // remap loads
  logic [BEAT_INDEX_W:0] load_sent_r;
  logic [BEAT_INDEX_W:0] load_arrived_r;
  logic load_take;
  logic [AXI_DATA_W-1:0] remap_rd_data;
  logic load_done;

  // visits
  logic [CHANNEL_W-1:0] visit_channel_r;
  logic [DIE_W-1:0] visit_die_r;
  logic [PLANE_W-1:0] visit_plane_r;
  logic [SLOT_W-1:0] visit_slot_r;
  logic [PAGE_W-1:0] visit_page_r;
  logic last_channel;
  logic last_die;
  logic last_slot;
  logic last_plane;
  logic last_page;
  logic visit_go;
  logic visit_last;
  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic [$clog2(JOB_DEPTH+1)-1:0] job_count;
  logic job_room;

  logic v1_valid_r;
  ppa_t v1_ppa_r;
  logic [3:0] v1_entry_r;
  logic v2_valid_r;
  ppa_t v2_ppa_r;
  logic [15:0] v2_block_r;
  logic v2_push;
  sched_job_t v2_job;
  logic job_fifo_ready;
  logic job_fifo_empty;
  logic unused_job_full;

  // completions and deallocates
  logic take_done;
  logic take_dealloc;
  logic c1_valid_r;
  logic c1_dealloc_r;
  logic [2:0] c1_status_r;
  oob_t c1_oob_r;
  entry_t c1_ppa_r;
  logic [31:0] c1_crc;
  logic [SEQ_W:0] c1_diff;
  logic c2_valid_r;
  logic c2_trusted_r;
  logic c2_counted_r;
  logic c2_unreadable_r;
  logic c2_above_r;
  logic [SEQ_W-1:0] c2_index_r;
  seq_t c2_seq_r;
  lba_t c2_lba_r;
  entry_t c2_new_r;
  logic c2_in_range;
  logic c2_push;
  logic c2_log;
  log_entry_t skip_log;
  logic found_r;
  seq_t max_seq_r;

  logic entry_ready;
  logic [OUT_COUNT_W-1:0] entry_count;
  logic entry_empty;
  logic unused_entry_full;
  logic log_ready;
  logic [OUT_COUNT_W-1:0] log_count;
  logic log_empty;
  logic unused_log_full;
  logic room;
  logic unused_inputs;

  assign remap_base  = i_cfg.region_base + {i_cfg.remap_page[AXI_ADDR_W-13:0], 12'd0};
  assign place_valid = i_scan_set[place_r[PLACE_W-1:0]].valid;

  // superblocks of the scan set in place order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SCAN_IDLE;
      place_r <= '0;
    end else begin
      case (state_r)
        SCAN_IDLE: begin
          if (i_start) begin
            state_r <= SCAN_PICK;
            place_r <= '0;
          end
        end
        SCAN_PICK: begin
          if (place_r == (PLACE_W + 1)'(SCAN_SET_SIZE)) begin
            state_r <= SCAN_IDLE;
          end else if (place_valid) begin
            state_r <= SCAN_LOAD;
          end else begin
            place_r <= place_r + 1'b1;
          end
        end
        SCAN_LOAD: begin
          if (load_done) begin
            state_r <= SCAN_VISIT;
          end
        end
        SCAN_VISIT: begin
          if (visit_go && visit_last) begin
            state_r <= SCAN_PICK;
            place_r <= place_r + 1'b1;
          end
        end
        default: state_r <= SCAN_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == SCAN_PICK) begin
      sb_base_r <= remap_base + {20'd0, i_scan_set[place_r[PLACE_W-1:0]].sb, 10'd0};
    end
  end

  // 32 remap beats of the superblock, tagged by beat
  assign o_mem_rd_req_valid = (state_r == SCAN_LOAD) && (load_sent_r != (BEAT_INDEX_W + 1)'(REMAP_BEATS));
  assign o_mem_rd_req = '{
          addr: sb_base_r | AXI_ADDR_W'({load_sent_r[BEAT_INDEX_W-1:0], 5'd0}),
          tag: MEM_TAG_W'(load_sent_r[BEAT_INDEX_W-1:0])
      };
  assign load_take = o_mem_rd_req_valid && i_mem_rd_req_ready;
  assign load_done = load_arrived_r == (BEAT_INDEX_W + 1)'(REMAP_BEATS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_sent_r <= '0;
      load_arrived_r <= '0;
    end else if (state_r == SCAN_PICK) begin
      load_sent_r <= '0;
      load_arrived_r <= '0;
    end else begin
      if (load_take) begin
        load_sent_r <= load_sent_r + 1'b1;
      end
      if (i_mem_rd_rsp_valid) begin
        load_arrived_r <= load_arrived_r + 1'b1;
      end
    end
  end

  // A beat that failed is stored as all ones, so its planes are absent.
  mft_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(REMAP_BEATS)
  ) u_remap_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (visit_go),
      .i_rd_addr({visit_channel_r, visit_die_r[DIE_W-1]}),
      .o_rd_data(remap_rd_data),
      .i_wr_en  (i_mem_rd_rsp_valid),
      .i_wr_addr(i_mem_rd_rsp.tag[BEAT_INDEX_W-1:0]),
      .i_wr_data((i_mem_rd_rsp.resp == AXI_RESP_OKAY) ? i_mem_rd_rsp.data : '1)
  );

  // visits, channel fastest, then die, slot, plane and page
  assign last_channel = {1'b0, visit_channel_r} == i_cfg.channels - 1'b1;
  assign last_die = {1'b0, visit_die_r} == i_cfg.dies - 1'b1;
  assign last_slot = visit_slot_r == '1;
  assign last_plane = visit_plane_r == '1;
  assign last_page = visit_page_r == i_cfg.pages - 1'b1;
  assign visit_last = last_channel && last_die && last_slot && last_plane && last_page;

  // a visit needs room for itself and the two visits behind it
  assign job_room = 32'(job_count) + 32'(v1_valid_r) + 32'(v2_valid_r) < JOB_DEPTH;
  assign visit_go = (state_r == SCAN_VISIT) && job_room
      && (32'(outstanding_r) + 32'(v1_valid_r) + 32'(v2_valid_r) < SCAN_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      visit_channel_r <= '0;
      visit_die_r <= '0;
      visit_slot_r <= '0;
      visit_plane_r <= '0;
      visit_page_r <= '0;
    end else if (state_r == SCAN_PICK) begin
      visit_channel_r <= '0;
      visit_die_r <= '0;
      visit_slot_r <= '0;
      visit_plane_r <= '0;
      visit_page_r <= '0;
    end else if (visit_go) begin
      visit_channel_r <= last_channel ? '0 : visit_channel_r + 1'b1;
      if (last_channel) begin
        visit_die_r <= last_die ? '0 : visit_die_r + 1'b1;
        if (last_die) begin
          visit_slot_r <= visit_slot_r + 1'b1;
          if (last_slot) begin
            visit_plane_r <= visit_plane_r + 1'b1;
            if (last_plane) begin
              visit_page_r <= visit_page_r + 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v1_valid_r <= 1'b0;
      v2_valid_r <= 1'b0;
    end else begin
      v1_valid_r <= visit_go;
      v2_valid_r <= v1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    v1_ppa_r <= '{
        channel: visit_channel_r,
        die: visit_die_r,
        plane: visit_plane_r,
        block: '0,
        page: visit_page_r,
        slot: visit_slot_r
    };
    v1_entry_r <= {visit_die_r[1:0], visit_plane_r};
    v2_ppa_r <= v1_ppa_r;
    v2_block_r <= remap_rd_data[{v1_entry_r, 4'd0}+:16];
  end

  // A grown bad block is read too, since its pages before the failure hold data.
  assign v2_push = v2_valid_r && remap_present(v2_block_r[15:BLOCK_W]);

  always_comb begin
    v2_job = '0;
    v2_job.cls = CLS_META;
    v2_job.op = NOP_READ_OOB;
    v2_job.ppa = v2_ppa_r;
    v2_job.ppa.block = v2_block_r[BLOCK_W-1:0];
  end

  mft_fifo #(
      .WIDTH($bits(sched_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(v2_push),
      .o_ready(job_fifo_ready),
      .i_data (v2_job),
      .o_valid(o_job_valid),
      .i_ready(i_job_ready),
      .o_data (o_job),
      .o_count(job_count),
      .o_empty(job_fifo_empty),
      .o_full (unused_job_full)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + OUTSTANDING_W'(v2_push) - OUTSTANDING_W'(take_done);
    end
  end

  // completions and deallocates share the check and write stages
  assign room = 32'(entry_count) + 32'(c1_valid_r) + 32'(c2_valid_r) < OUT_DEPTH
      && 32'(log_count) + 32'(c1_valid_r) + 32'(c2_valid_r) < OUT_DEPTH;
  assign o_done_ready = room;
  assign take_done = i_done_valid && room;
  assign o_dealloc_ready = room && !i_done_valid;
  assign take_dealloc = i_dealloc_valid && o_dealloc_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r <= 1'b0;
      c2_valid_r <= 1'b0;
    end else begin
      c1_valid_r <= take_done || take_dealloc;
      c2_valid_r <= c1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c1_dealloc_r <= !take_done;
    c1_status_r <= i_done.status;
    c1_ppa_r <= take_done ? i_done.ppa : ENTRY_UNMAPPED;
    c1_oob_r <= i_done.oob;
    if (!take_done) begin
      c1_oob_r.lba <= i_dealloc_lba;
      c1_oob_r.seq <= i_dealloc_seq;
    end
  end

  mft_crc32c #(
      .BYTES(OOB_CRC_BYTES)
  ) u_crc (
      .i_data(c1_oob_r[8*OOB_CRC_BYTES-1:0]),
      .o_crc (c1_crc)
  );

  assign c1_diff = {1'b0, c1_oob_r.seq} - {1'b0, i_slow};

  always_ff @(posedge i_clk) begin
    c2_counted_r <= !c1_dealloc_r && (c1_status_r == CST_CLEAN || c1_status_r == CST_CORRECTED)
        && c1_crc == c1_oob_r.crc;
    c2_trusted_r <= c1_dealloc_r || ((c1_status_r == CST_CLEAN || c1_status_r == CST_CORRECTED)
        && c1_crc == c1_oob_r.crc && c1_oob_r.kind == KIND_DATA
        && (c1_oob_r.stream == STREAM_HOT || c1_oob_r.stream == STREAM_COLD)
        && c1_oob_r.lba < i_cfg.max_lba);
    c2_unreadable_r <= !c1_dealloc_r && !(c1_status_r == CST_CLEAN || c1_status_r == CST_CORRECTED);
    c2_above_r <= !c1_diff[SEQ_W];
    c2_index_r <= c1_diff[SEQ_W-1:0];
    c2_seq_r <= c1_oob_r.seq;
    c2_lba_r <= c1_oob_r.lba;
    c2_new_r <= c1_ppa_r;
  end

  assign c2_in_range = c2_index_r[SEQ_W-1:WINDOW_W] == '0;
  assign c2_push = c2_valid_r && c2_trusted_r && c2_above_r && c2_in_range;
  assign c2_log = c2_valid_r && c2_unreadable_r;
  assign skip_log = '{
          code: LOG_SCAN_SKIP,
          source: SRC_REBUILD,
          info: '0,
          lba: '0,
          ppa: c2_new_r
      };

  mft_fifo #(
      .WIDTH(ENTRY_ITEM_W),
      .DEPTH(OUT_DEPTH)
  ) u_entry_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(c2_push),
      .o_ready(entry_ready),
      .i_data ({c2_index_r[INDEX_W-1:0], c2_lba_r, c2_new_r}),
      .o_valid(o_entry_valid),
      .i_ready(i_entry_ready),
      .o_data ({o_entry_index, o_entry_lba, o_entry_new}),
      .o_count(entry_count),
      .o_empty(entry_empty),
      .o_full (unused_entry_full)
  );

  mft_fifo #(
      .WIDTH(LOG_W),
      .DEPTH(OUT_DEPTH)
  ) u_log_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(c2_log),
      .o_ready(log_ready),
      .i_data (skip_log),
      .o_valid(o_log_valid),
      .i_ready(i_log_ready),
      .o_data (o_log),
      .o_count(log_count),
      .o_empty(log_empty),
      .o_full (unused_log_full)
  );

  // highest sequence number on a readable slot, and errors
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      found_r   <= 1'b0;
      max_seq_r <= '0;
      error_r   <= 1'b0;
    end else if (i_start) begin
      found_r   <= 1'b0;
      max_seq_r <= '0;
      error_r   <= 1'b0;
    end else begin
      if (c2_valid_r && c2_counted_r && (!found_r || c2_seq_r > max_seq_r)) begin
        found_r   <= 1'b1;
        max_seq_r <= c2_seq_r;
      end
      if (c2_valid_r && c2_trusted_r && c2_above_r && !c2_in_range) begin
        error_r <= 1'b1;
      end
      if (i_mem_rd_rsp_valid && i_mem_rd_rsp.resp != AXI_RESP_OKAY) begin
        error_r <= 1'b1;
      end
    end
  end

  assign o_busy = (state_r != SCAN_IDLE) || (outstanding_r != '0) || v1_valid_r || v2_valid_r
      || !job_fifo_empty || c1_valid_r || c2_valid_r || !entry_empty || !log_empty;
  assign o_error = error_r;
  assign o_found = found_r;
  assign o_max_seq = max_seq_r;

  assign unused_inputs = ^{i_done.bucket, i_done.plane_mask, i_done.ctx, i_mem_rd_rsp.tag[MEM_TAG_W-1:BEAT_INDEX_W],
                           c1_oob_r.reserved, v2_block_r[15], i_cfg.epoch, i_cfg.superblocks,
                           i_cfg.spares, i_cfg.region_handle_base, i_cfg.table_page,
                           i_cfg.summary_page, i_cfg.journal_page, i_cfg.rebuild_page,
                           i_cfg.gc_page, i_cfg.gc_policy, i_cfg.gc_start, i_cfg.reserve,
                           i_cfg.pad_idle, i_cfg.hot_window, i_cfg.wl_spread,
                           i_cfg.refresh_bucket, i_cfg.rd_limit, i_cfg.ckpt_interval,
                           i_cfg.age_limit, i_cfg.maint_share, i_cfg.wear_page,
                           i_cfg.remap_page[31:28]};

  // checks
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) v2_push |-> job_fifo_ready);
  a_entry_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c2_push |-> entry_ready);
  a_log_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c2_log |-> log_ready);
  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      outstanding_r <= OUTSTANDING_W'(SCAN_DEPTH) && !(take_done && outstanding_r == '0));
  a_remap_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_rd_rsp_valid |-> state_r == SCAN_LOAD && load_arrived_r != load_sent_r);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_rd_req_valid && !i_mem_rd_req_ready |=> o_mem_rd_req_valid && $stable(
      o_mem_rd_req
  ));

endmodule
