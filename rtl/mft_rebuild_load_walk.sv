module mft_rebuild_load_walk
  import mft_pkg::*;
  import mft_journal_ckpt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // places and limits from the load
    input  logic                     i_start,
    output logic                     o_done,
    output logic                     o_error,
    output logic                     o_lost,
    input  ppa_t                     i_sbt_location,
    input  ppa_t                     i_remap_location,
    input  logic    [AXI_ADDR_W-1:0] i_segment_base,
    input  logic    [AXI_ADDR_W-1:0] i_slot_base,
    input  logic    [AXI_ADDR_W-1:0] i_table_base,
    input  handle_t                  i_table_handle,
    input  handle_t                  i_sbt_handle,
    input  handle_t                  i_remap_handle,
    input  logic    [          21:0] i_table_pages,
    input  logic    [          16:0] i_segments,
    input  logic    [           2:0] i_sbt_pages,
    input  logic    [           8:0] i_remap_pages,

    // page reads on SC_REBUILD
    output logic        o_job_valid,
    input  logic        i_job_ready,
    output sched_job_t  o_job,
    input  logic        i_done_valid,
    input  sched_done_t i_done,

    // segment table and slot beats
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,

    // unmapped fill of the table area
    output logic        o_mem_wr_req_valid,
    input  logic        i_mem_wr_req_ready,
    output mem_wr_req_t o_mem_wr_req,
    input  logic        i_mem_wr_rsp_valid,
    input  mem_wr_rsp_t i_mem_wr_rsp
);

  localparam int unsigned LANES = 4;
  localparam int unsigned ORDER_W = 29;
  localparam int unsigned VISIT_BEATS = 64;
  localparam int unsigned VISIT_W = $clog2(VISIT_BEATS);
  localparam int unsigned COPY_W = 9;
  localparam int unsigned READ_TAGS = 32;
  localparam int unsigned READ_TAG_W = $clog2(READ_TAGS);
  localparam int unsigned TABLE_BEAT = 260;
  localparam int unsigned REMAP_BEAT = 4;
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned FILL_DEPTH = 4;
  localparam int unsigned PAGE_BEATS_W = 7;
  localparam int unsigned FILL_BEAT_W = VISIT_W + PAGE_BEATS_W + 1;
  localparam int unsigned JOBS_W = 16;
  localparam logic [MEM_TAG_W-1:0] READ_TAG = 8'hA0;
  localparam logic [MEM_TAG_W-1:0] FILL_TAG = 8'h81;
  localparam logic [1:0] CTX_LOAD = 2'b01;

  typedef enum logic [1:0] {
    COPY_KIND_TABLE = 2'd0,
    COPY_KIND_SBT   = 2'd1,
    COPY_KIND_REMAP = 2'd2
  } copy_kind_e;

  typedef enum logic [2:0] {
    WK_IDLE,
    WK_NEXT,
    WK_LOCATE,
    WK_BEATS,
    WK_PICK,
    WK_FILL,
    WK_DRAIN,
    WK_DONE
  } walk_state_e;

  typedef struct packed {
    logic [21:0]    page;
    logic [VISIT_W:0] pages;
  } fill_t;

  walk_state_e state_r;
  copy_kind_e kind_r;
  logic [SEGMENT_W-1:0] segment_r;
  logic [VISIT_W:0] pages_r;
  logic [COPY_W-1:0] total_r;
  logic [COPY_W-1:0] chunk_r;
  logic [COPY_W-1:0] chunk_next;
  logic [COPY_W-1:0] chunk_left;
  logic finding_r;
  ppa_t location_r;
  logic [21:0] table_left;
  logic [VISIT_W:0] table_visit_pages;
  logic visit_end;
  logic locate_sent_r;
  logic locate_back;
  ppa_t locate_ppa;
  logic [COPY_W-1:0] sent_r;
  logic [COPY_W-1:0] arrived_r;
  logic [COPY_W-1:0] beats_r;
  logic found_r;
  logic [ORDER_W-1:0] location_order_r;
  logic [VISIT_W:0] pick_r;
  logic pick_busy;
  logic drained;
  logic fill_push_segment;
  logic fill_room;
  logic error_set;

  assign table_left = i_table_pages - {segment_r, 6'b0};
  assign table_visit_pages = |table_left[21:VISIT_W] ? (VISIT_W + 1)'(VISIT_BEATS) :
      (VISIT_W + 1)'(table_left[VISIT_W-1:0]);
  assign visit_end = state_r == WK_PICK && pick_r == pages_r && !pick_busy;
  assign chunk_next = chunk_r + COPY_W'(pages_r);
  assign chunk_left = total_r - chunk_next;
  assign fill_push_segment = state_r == WK_FILL && fill_room;

  // both snapshots first, then the table segments
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= WK_IDLE;
      kind_r <= COPY_KIND_SBT;
      segment_r <= '0;
      pages_r <= '0;
      total_r <= '0;
      beats_r <= '0;
      chunk_r <= '0;
      finding_r <= 1'b0;
      location_r <= '1;
    end else begin
      if (state_r == WK_NEXT) begin
        chunk_r <= '0;
      end
      case (state_r)
        WK_IDLE: begin
          if (i_start) begin
            state_r <= WK_NEXT;
            kind_r <= COPY_KIND_SBT;
            segment_r <= '0;
          end
          finding_r <= 1'b0;
        end
        WK_NEXT: begin
          case (kind_r)
            COPY_KIND_SBT: begin
              pages_r <= (VISIT_W + 1)'(i_sbt_pages);
              total_r <= COPY_W'(i_sbt_pages);
              beats_r <= COPY_W'(i_sbt_pages);
              location_r <= i_sbt_location;
              if (i_sbt_location == '1) begin
                kind_r <= COPY_KIND_REMAP;
              end else begin
                state_r <= WK_BEATS;
              end
            end
            // the remap copy can exceed the visit ram, so its location is looked for first
            // over all its pages and the pages are then picked 64 at a time
            COPY_KIND_REMAP: begin
              total_r <= i_remap_pages;
              beats_r <= i_remap_pages;
              finding_r <= 1'b1;
              location_r <= i_remap_location;
              if (i_remap_location == '1) begin
                kind_r <= COPY_KIND_TABLE;
              end else begin
                state_r <= WK_BEATS;
              end
            end
            default: begin
              pages_r <= table_visit_pages;
              total_r <= COPY_W'(table_visit_pages);
              beats_r <= COPY_W'(table_visit_pages);
              state_r <= 17'(segment_r) == i_segments ? WK_DRAIN : WK_LOCATE;
            end
          endcase
        end
        WK_LOCATE: begin
          if (locate_back) begin
            location_r <= locate_ppa;
            state_r <= locate_ppa == '1 ? WK_FILL : WK_BEATS;
          end
        end
        WK_BEATS: begin
          if (arrived_r == beats_r && finding_r) begin
            finding_r <= 1'b0;
            pages_r <= |total_r[COPY_W-1:VISIT_W] ? (VISIT_W + 1)'(VISIT_BEATS) :
                (VISIT_W + 1)'(total_r);
            beats_r <= |total_r[COPY_W-1:VISIT_W] ? COPY_W'(VISIT_BEATS) : total_r;
            if (!found_r) begin
              state_r <= WK_NEXT;
              kind_r  <= COPY_KIND_TABLE;
            end
          end else if (arrived_r == beats_r) begin
            if (found_r) begin
              state_r <= WK_PICK;
            end else if (kind_r == COPY_KIND_TABLE) begin
              state_r   <= WK_NEXT;
              segment_r <= segment_r + 1'b1;
            end else begin
              state_r <= WK_NEXT;
              kind_r  <= kind_r == COPY_KIND_SBT ? COPY_KIND_REMAP : COPY_KIND_TABLE;
            end
          end
        end
        WK_PICK, WK_FILL: begin
          if (visit_end && chunk_left != '0) begin
            state_r <= WK_BEATS;
            chunk_r <= chunk_next;
            pages_r <= |chunk_left[COPY_W-1:VISIT_W] ? (VISIT_W + 1)'(VISIT_BEATS) :
                (VISIT_W + 1)'(chunk_left);
            beats_r <= |chunk_left[COPY_W-1:VISIT_W] ? COPY_W'(VISIT_BEATS) : chunk_left;
          end else if (visit_end || fill_push_segment) begin
            state_r <= WK_NEXT;
            if (kind_r == COPY_KIND_TABLE) begin
              segment_r <= segment_r + 1'b1;
            end else begin
              kind_r <= kind_r == COPY_KIND_SBT ? COPY_KIND_REMAP : COPY_KIND_TABLE;
            end
          end
        end
        WK_DRAIN: begin
          if (drained) begin
            state_r <= WK_DONE;
          end
        end
        default: begin
          state_r <= WK_IDLE;
        end
      endcase
    end
  end

  // segment table entry of the visit
  logic [AXI_DATA_W-1:0] rsp_data_r;
  logic rsp_ok_r;
  logic rsp_valid_r;
  logic [READ_TAG_W-1:0] rsp_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locate_sent_r <= 1'b0;
      rsp_valid_r   <= 1'b0;
    end else begin
      rsp_valid_r <= i_mem_rd_rsp_valid;
      if (state_r != WK_LOCATE) begin
        locate_sent_r <= 1'b0;
      end else if (o_mem_rd_req_valid && i_mem_rd_req_ready) begin
        locate_sent_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mem_rd_rsp_valid) begin
      rsp_data_r <= i_mem_rd_rsp.data;
      rsp_ok_r   <= i_mem_rd_rsp.resp == AXI_RESP_OKAY;
      rsp_tag_r  <= i_mem_rd_rsp.tag[READ_TAG_W-1:0];
    end
  end

  assign locate_back = state_r == WK_LOCATE && rsp_valid_r;
  assign locate_ppa  = rsp_ok_r ? rsp_data_r[32*segment_r[2:0]+:32] : '1;

  // slot beats of the visit, out of order by tag into the visit ram
  logic [READ_TAGS-1:0] tag_busy_r;
  logic [READ_TAGS-1:0] tag_set;
  logic [READ_TAGS-1:0] tag_clear;
  logic [READ_TAGS-1:0] tag_high_r;
  logic beat_go;
  logic beat_back;
  logic [VISIT_W-1:0] beat_index;
  logic [21:0] beat_base;
  logic [21:0] beat_base_r;
  logic [AXI_ADDR_W-1:0] beat_addr_r;
  logic [1:0] beat_wait_r;
  logic beat_want;
  logic [LANES-1:0] lane_hit;
  logic [ORDER_W-1:0] hit_order;

  always_comb begin
    case (kind_r)
      COPY_KIND_SBT: beat_base = '0;
      COPY_KIND_REMAP: beat_base = 22'(REMAP_BEAT);
      default: beat_base = 22'(TABLE_BEAT) + {segment_r, 6'b0};
    endcase
    beat_base = beat_base + 22'(chunk_r);
  end

  // the first beat address of a pass settles over two cycles, one add in each
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_wait_r <= 2'd2;
    end else if (state_r != WK_BEATS || arrived_r == beats_r) begin
      beat_wait_r <= 2'd2;
    end else if (beat_wait_r != '0) begin
      beat_wait_r <= beat_wait_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_base_r <= beat_base;
    if (beat_wait_r == 2'd1) begin
      beat_addr_r <= i_slot_base + AXI_ADDR_W'({beat_base_r, 5'h00});
    end else if (beat_go) begin
      beat_addr_r <= beat_addr_r + AXI_ADDR_W'(32);
    end
  end

  assign beat_want = state_r == WK_BEATS && beat_wait_r == '0 && sent_r != beats_r &&
      !tag_busy_r[sent_r[READ_TAG_W-1:0]];
  assign beat_go = beat_want && i_mem_rd_req_ready;
  assign beat_back = state_r == WK_BEATS && rsp_valid_r;
  assign beat_index = {tag_high_r[rsp_tag_r], rsp_tag_r};

  assign o_mem_rd_req_valid = (state_r == WK_LOCATE && !locate_sent_r) || beat_want;

  always_comb begin
    if (state_r == WK_LOCATE) begin
      o_mem_rd_req = '{
          addr: i_segment_base + AXI_ADDR_W'({segment_r[SEGMENT_W-1:3], 5'h00}),
          tag: READ_TAG
      };
    end else begin
      o_mem_rd_req = '{addr: beat_addr_r, tag: READ_TAG | MEM_TAG_W'(sent_r[READ_TAG_W-1:0])};
    end
  end

  always_comb begin
    hit_order = '0;
    for (int l = 0; l < LANES; l++) begin
      lane_hit[l] = rsp_ok_r && rsp_data_r[64*l+:32] == location_r;
      if (lane_hit[l]) hit_order = rsp_data_r[64*l+32+:ORDER_W];
    end
  end

  always_comb begin
    tag_set   = '0;
    tag_clear = '0;
    if (beat_go) tag_set[sent_r[READ_TAG_W-1:0]] = 1'b1;
    if (beat_back) tag_clear[rsp_tag_r] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_busy_r <= '0;
      sent_r <= '0;
      arrived_r <= '0;
      found_r <= 1'b0;
    end else begin
      if (state_r == WK_NEXT) begin
        found_r <= 1'b0;
      end
      if (beat_go) begin
        sent_r <= sent_r + 1'b1;
      end
      if (beat_back) begin
        arrived_r <= arrived_r + 1'b1;
        if (|lane_hit) begin
          found_r <= 1'b1;
        end
      end
      if (state_r != WK_BEATS || arrived_r == beats_r) begin
        sent_r <= '0;
        arrived_r <= '0;
      end
      tag_busy_r <= (tag_busy_r | tag_set) & ~tag_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_go) begin
      tag_high_r[sent_r[READ_TAG_W-1:0]] <= sent_r[VISIT_W-1];
    end
    if (beat_back && |lane_hit) begin
      location_order_r <= hit_order;
    end
  end

  logic pick_go;
  logic [AXI_DATA_W-1:0] visit_rd_data;

  mft_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(VISIT_BEATS)
  ) u_visit (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (pick_go),
      .i_rd_addr(pick_r[VISIT_W-1:0]),
      .o_rd_data(visit_rd_data),
      .i_wr_en  (beat_back && !finding_r),
      .i_wr_addr(beat_index),
      // a beat answered other than OKAY holds no candidate
      .i_wr_data(rsp_ok_r ? rsp_data_r : '1)
  );

  // oldest candidate at or after the location, one page a cycle
  logic s1_valid_r;
  logic s2_valid_r;
  logic [VISIT_W-1:0] s1_page_r;
  logic [VISIT_W-1:0] s2_page_r;
  logic [LANES-1:0] s2_candidate_r;
  logic [LANES-1:0] s2_below_r[LANES];
  ppa_t s2_ppa_r[LANES];
  logic [ORDER_W-1:0] s1_order[LANES];
  logic [LANES-1:0] chosen;
  ppa_t chosen_ppa;
  logic job_room;
  logic [$clog2(JOB_DEPTH+1)-1:0] job_count;
  logic [$clog2(FILL_DEPTH+1)-1:0] fill_count;
  logic job_push;
  logic fill_push_page;
  sched_job_t job_in;
  logic [21:0] page_place;

  assign pick_busy = s1_valid_r || s2_valid_r;
  assign pick_go = state_r == WK_PICK && pick_r != pages_r &&
      32'(job_count) + 32'(s1_valid_r) + 32'(s2_valid_r) < JOB_DEPTH &&
      32'(fill_count) + 32'(s1_valid_r) + 32'(s2_valid_r) < FILL_DEPTH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_r <= '0;
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      if (state_r != WK_PICK) begin
        pick_r <= '0;
      end else if (pick_go) begin
        pick_r <= pick_r + 1'b1;
      end
      s1_valid_r <= pick_go;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      s1_order[l] = visit_rd_data[64*l+32+:ORDER_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_go) begin
      s1_page_r <= pick_r[VISIT_W-1:0];
    end
    if (s1_valid_r) begin
      s2_page_r <= s1_page_r;
      for (int l = 0; l < LANES; l++) begin
        s2_ppa_r[l] <= visit_rd_data[64*l+:32];
        s2_candidate_r[l] <= visit_rd_data[64*l+:32] != 32'hFFFF_FFFF &&
            s1_order[l] >= location_order_r;
        for (int m = 0; m < LANES; m++) begin
          s2_below_r[l][m] <= m < l ? s1_order[l] < s1_order[m] : s1_order[l] <= s1_order[m];
        end
      end
    end
  end

  always_comb begin
    chosen_ppa = '1;
    for (int l = 0; l < LANES; l++) begin
      chosen[l] = s2_candidate_r[l];
      for (int m = 0; m < LANES; m++) begin
        if (m != l && s2_candidate_r[m] && !s2_below_r[l][m]) chosen[l] = 1'b0;
      end
    end
    for (int l = LANES - 1; l >= 0; l--) begin
      if (chosen[l]) chosen_ppa = s2_ppa_r[l];
    end
  end

  always_comb begin
    case (kind_r)
      COPY_KIND_SBT: page_place = 22'(s2_page_r);
      COPY_KIND_REMAP: page_place = 22'(chunk_r) + 22'(s2_page_r);
      default: page_place = {segment_r, s2_page_r};
    endcase
  end

  assign job_push = s2_valid_r && |chosen;
  assign fill_push_page = s2_valid_r && !(|chosen) && kind_r == COPY_KIND_TABLE;

  always_comb begin
    job_in = '{
        cls: CLS_META,
        op: NOP_READ,
        ppa: chosen_ppa,
        handle: i_table_handle + handle_t'(page_place),
        group: '0,
        ctx: {CTX_LOAD, 6'b0, kind_r, page_place}
    };
    if (kind_r == COPY_KIND_SBT) begin
      job_in.handle = i_sbt_handle + handle_t'(page_place);
    end else if (kind_r == COPY_KIND_REMAP) begin
      job_in.handle = i_remap_handle + handle_t'(page_place);
    end
  end

  mft_fifo #(
      .WIDTH($bits(sched_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(job_push),
      .o_ready(job_room),
      .i_data (job_in),
      .o_valid(o_job_valid),
      .i_ready(i_job_ready),
      .o_data (o_job),
      .o_count(job_count),
      .o_empty(),
      .o_full ()
  );

  // reads in flight, and their completions
  logic [JOBS_W-1:0] jobs_out_r;
  logic job_failed;

  assign job_failed = i_done_valid && i_done.status != CST_CLEAN && i_done.status != CST_CORRECTED;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jobs_out_r <= '0;
    end else begin
      jobs_out_r <= jobs_out_r + JOBS_W'(o_job_valid && i_job_ready) - JOBS_W'(i_done_valid);
    end
  end

  // unmapped fill, whole segments and single pages, one beat a cycle
  fill_t fill_in;
  fill_t fill_head;
  logic fill_valid;
  logic fill_pop;
  logic fill_active_r;
  logic [FILL_BEAT_W-1:0] fill_left_r;
  logic [AXI_ADDR_W-1:0] fill_addr_r;
  logic fill_go;
  logic [JOBS_W-1:0] writes_out_r;

  assign fill_in = fill_push_segment ?
      '{page: {segment_r, 6'b0}, pages: pages_r} :
      '{page: page_place, pages: (VISIT_W + 1)'(1)};

  mft_fifo #(
      .WIDTH($bits(fill_t)),
      .DEPTH(FILL_DEPTH)
  ) u_fills (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fill_push_segment || fill_push_page),
      .o_ready(fill_room),
      .i_data (fill_in),
      .o_valid(fill_valid),
      .i_ready(fill_pop),
      .o_data (fill_head),
      .o_count(fill_count),
      .o_empty(),
      .o_full ()
  );

  assign fill_go  = fill_active_r && i_mem_wr_req_ready;
  assign fill_pop = fill_go && fill_left_r == FILL_BEAT_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_active_r <= 1'b0;
      fill_left_r   <= '0;
      writes_out_r  <= '0;
    end else begin
      if (!fill_active_r && fill_valid) begin
        fill_active_r <= 1'b1;
        fill_left_r   <= {fill_head.pages, PAGE_BEATS_W'(0)};
      end else if (fill_go) begin
        fill_left_r <= fill_left_r - 1'b1;
        if (fill_pop) begin
          fill_active_r <= 1'b0;
        end
      end

      // The grant of the shared write port comes late, so it selects between a count already
      // stepped up and one stepped down instead of feeding the carry chain.
      if (fill_go && !i_mem_wr_rsp_valid) begin
        writes_out_r <= writes_out_r + 1'b1;
      end else if (!fill_go && i_mem_wr_rsp_valid) begin
        writes_out_r <= writes_out_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!fill_active_r && fill_valid) begin
      fill_addr_r <= i_table_base + AXI_ADDR_W'({fill_head.page, 12'h000});
    end else if (fill_go) begin
      fill_addr_r <= fill_addr_r + AXI_ADDR_W'(32);
    end
  end

  assign o_mem_wr_req_valid = fill_active_r;
  assign o_mem_wr_req = '{addr: fill_addr_r, data: '1, strb: '1, tag: FILL_TAG};

  // end of the walk
  assign drained = jobs_out_r == '0 && !o_job_valid && !fill_valid && !fill_active_r &&
      writes_out_r == '0;

  assign error_set = (locate_back && !rsp_ok_r) || (beat_back && !rsp_ok_r) ||
      (state_r == WK_BEATS && arrived_r == beats_r && !found_r) ||
      (s2_valid_r && !(|chosen)) || job_failed ||
      (i_mem_wr_rsp_valid && i_mem_wr_rsp.resp != AXI_RESP_OKAY);

  assign o_done = state_r == WK_DONE;
  assign o_error = error_set;
  assign o_lost = state_r == WK_BEATS && arrived_r == beats_r && !found_r;

  logic unused_bits;
  assign unused_bits = ^{i_done, i_mem_rd_rsp.tag[MEM_TAG_W-1:READ_TAG_W], i_mem_wr_rsp.tag,
                         job_room, table_left[VISIT_W-1:0]};

  // checks
  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_rd_req_valid && !i_mem_rd_req_ready |=> o_mem_rd_req_valid && $stable(
      o_mem_rd_req
  ));
  a_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_wr_req_valid && !i_mem_wr_req_ready |=> o_mem_wr_req_valid && $stable(
      o_mem_wr_req
  ));
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_push |-> job_room);
  a_fill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_push_page |-> fill_room);
  a_fill_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fill_push_segment && fill_push_page));
  a_done_ours :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> i_done.ctx[SCHED_CTX_W-1-:2] == CTX_LOAD && jobs_out_r != '0);
  a_beat_ours :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_back |-> tag_busy_r[rsp_tag_r]);
  a_visit_pages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == WK_BEATS |-> beats_r != '0 && (finding_r || beats_r <= COPY_W'(VISIT_BEATS)));

endmodule
