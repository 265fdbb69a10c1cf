module mft_place_stage
  import mft_pkg::*;
  import mft_place_pkg::*;
#(
    parameter  int unsigned GROUPS      = NUM_GROUPS,
    parameter  int unsigned TAGS        = 16,
    localparam int unsigned SLOT_ADDR_W = $clog2(GROUPS * SLOTS_PER_GROUP)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // lbas written at placement
    input logic                   i_slot_wr_en,
    input logic [SLOT_ADDR_W-1:0] i_slot_wr_addr,
    input lba_t                   i_slot_wr_lba,

    input  logic       i_job_valid,
    output logic       o_job_ready,
    input  stage_job_t i_job,

    // summary groups whose staging is complete
    output logic       o_summary_valid,
    input  logic       i_summary_ready,
    output issue_job_t o_summary,

    // summary program completed for (stream, die)
    input logic          i_summary_done_valid,
    input logic    [1:0] i_summary_done_stream,
    input die_id_t       i_summary_done_die,

    output logic           o_release_valid,
    input  logic           i_release_ready,
    output group_release_t o_release,

    // summary staging writes
    output logic        o_mem_wr_req_valid,
    input  logic        i_mem_wr_req_ready,
    output mem_wr_req_t o_mem_wr_req,
    input  logic        i_mem_wr_rsp_valid,
    input  mem_wr_rsp_t i_mem_wr_rsp,

    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log
);

  localparam int unsigned TAG_INDEX_W = $clog2(TAGS);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned WORDS_PER_GROUP = SLOTS_PER_GROUP;
  localparam int unsigned BUSY_W = NUM_STREAMS * (1 << DIE_ID_W);
  localparam int unsigned STAGE_PAGES_W = 5;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
  } beat_t;

  typedef enum logic [1:0] {
    HEAD,
    WALK,
    FENCE,
    RELEASE
  } state_e;

  // work queue
  logic job_valid;
  logic job_pop;
  stage_job_t job;

  mft_fifo_ram #(
      .WIDTH($bits(stage_job_t)),
      .DEPTH(GROUPS)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_job_valid),
      .o_ready(o_job_ready),
      .i_data (i_job),
      .o_valid(job_valid),
      .i_ready(job_pop),
      .o_data (job),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // summary areas waiting for their program
  logic [  BUSY_W-1:0] busy_r;
  logic [DIE_ID_W+1:0] job_area;

  assign job_area = {job.stream, job.die_id};

  // walk over the 48 words of the wordline
  state_e state_r;
  fill_t word_r;
  fill_t op_r;
  logic assembling_r;
  logic [OUT_COUNT_W-1:0] out_count;
  logic word_issue;
  logic word_good;
  logic word_read;
  logic [PLANE_W-1:0] word_plane;
  logic [AXI_ADDR_W-1:0] area_base;
  logic fence_clear;
  logic [15:0] outstanding_r;
  logic out_valid;

  assign word_plane = word_r[PLANE_W+SLOT_W-1:SLOT_W];
  assign word_good = job.plane_mask[word_plane];
  assign word_read = word_good && op_r < job.fill;
  assign word_issue = state_r == WALK &&
      (word_r[2:0] != '0 || out_count + OUT_COUNT_W'(assembling_r) < OUT_COUNT_W'(OUT_DEPTH));
  assign area_base = i_cfg.region_base +
      AXI_ADDR_W'({i_cfg.summary_page + 32'({job.die_id, job.stream, STAGE_PAGES_W'(0)}), 12'h000});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= HEAD;
      word_r <= '0;
      op_r <= '0;
      busy_r <= '0;
    end else begin
      case (state_r)
        HEAD: begin
          word_r <= '0;
          op_r   <= '0;
          if (job_valid && job.summary) begin
            state_r <= FENCE;
          end else if (job_valid && job.anchor) begin
            state_r <= RELEASE;
          end else if (job_valid && !busy_r[job_area]) begin
            state_r <= WALK;
          end
        end
        WALK: begin
          if (word_issue) begin
            word_r <= word_r + 1'b1;
            op_r   <= op_r + fill_t'(word_good);
            if (word_r == fill_t'(WORDS_PER_GROUP - 1)) begin
              state_r <= RELEASE;
            end
          end
        end
        FENCE: begin
          if (fence_clear && i_summary_ready) begin
            state_r <= RELEASE;
          end
        end
        default: begin
          if (i_release_ready) begin
            state_r <= HEAD;
          end
        end
      endcase
      if (i_summary_done_valid) begin
        busy_r[{i_summary_done_stream, i_summary_done_die}] <= 1'b0;
      end
      if (state_r == FENCE && fence_clear && i_summary_ready) begin
        busy_r[job_area] <= 1'b1;
      end
    end
  end

  // summary program waits for every staging write before it
  assign fence_clear = outstanding_r == '0 && !out_valid && !assembling_r && state_r == FENCE;
  assign o_summary_valid = state_r == FENCE && fence_clear;
  assign o_summary = '{
          group: job.group,
          stream: job.stream,
          open_index: job.open_index,
          order: job.order,
          ppa: job.ppa
      };
  assign o_release_valid = state_r == RELEASE;
  assign o_release = '{group: job.group, stream: job.stream};
  assign job_pop = o_release_valid && i_release_ready;

  // word reads and beat assembly
  logic [SLOT_ADDR_W-1:0] rd_addr;
  lba_t rd_data;
  logic word_valid_r;
  logic word_read_r;
  logic [2:0] word_lane_r;
  logic beat_end_r;
  logic [AXI_ADDR_W-1:0] beat_addr_r;
  logic [AXI_DATA_W-1:0] beat_data_r;
  lba_t word_value;
  beat_t beat_in;

  assign rd_addr = SLOT_ADDR_W'(job.group) * SLOT_ADDR_W'(SLOTS_PER_GROUP) + SLOT_ADDR_W'(op_r);

  mft_ram_1r1w #(
      .WIDTH(LBA_W),
      .DEPTH(GROUPS * SLOTS_PER_GROUP)
  ) u_lba (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (word_issue && word_read),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (i_slot_wr_en),
      .i_wr_addr(i_slot_wr_addr),
      .i_wr_data(i_slot_wr_lba)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
      assembling_r <= 1'b0;
    end else begin
      word_valid_r <= word_issue;
      if (word_issue && word_r[2:0] == '0) begin
        assembling_r <= 1'b1;
      end else if (word_valid_r && beat_end_r) begin
        assembling_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_issue) begin
      word_read_r <= word_read;
      word_lane_r <= word_r[2:0];
      beat_end_r  <= word_r[2:0] == 3'd7;
      if (word_r[2:0] == '0) begin
        beat_addr_r <= area_base + AXI_ADDR_W'({job.page_base, 6'h00}) +
            AXI_ADDR_W'({word_r[FILL_W-1:3], 5'h00});
      end
    end
    if (word_valid_r) begin
      beat_data_r[32*word_lane_r+:32] <= word_value;
    end
  end

  assign word_value = word_read_r ? rd_data : LBA_NONE;

  always_comb begin
    beat_in.addr = beat_addr_r;
    beat_in.data = beat_data_r;
    beat_in.data[32*word_lane_r+:32] = word_value;
  end

  // staging writes
  // Every write keeps its beat in the slot of its tag until it is answered OKAY, because
  // responses return out of order and a failed write is written again from that copy. A fourth
  // failure in a row frees the tag and leaves the beat undefined, so a DRAM that keeps failing
  // cannot hold the summary for good.
  localparam int unsigned REWRITES = 3;

  beat_t out_head;
  logic out_pop;
  logic out_ready;
  logic [TAG_INDEX_W-1:0] next_tag_r;
  logic [TAGS-1:0] tag_busy_r;
  logic [TAGS-1:0][1:0] tag_rewrites_r;
  logic [31:0] tag_addr_r[TAGS];
  logic rsp_error;
  logic rsp_rewrite;
  logic rsp_final;
  logic [TAG_INDEX_W-1:0] rsp_tag;
  logic req_load;
  logic wr_valid_r;
  mem_wr_req_t wr_req_r;

  mft_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(word_valid_r && beat_end_r),
      .o_ready(out_ready),
      .i_data (beat_in),
      .o_valid(out_valid),
      .i_ready(out_pop),
      .o_data (out_head),
      .o_count(out_count),
      .o_empty(),
      .o_full ()
  );

  assign rsp_tag = i_mem_wr_rsp.tag[TAG_INDEX_W-1:0];
  assign rsp_error = i_mem_wr_rsp_valid && i_mem_wr_rsp.resp != AXI_RESP_OKAY;
  assign rsp_rewrite = rsp_error && tag_rewrites_r[rsp_tag] != 2'(REWRITES);
  assign rsp_final = i_mem_wr_rsp_valid && !rsp_rewrite;

  // rewrites of failed writes
  logic rewrite_room;
  logic rewrite_head_valid;
  logic [TAG_INDEX_W-1:0] rewrite_head;
  logic rewrite_read;
  logic rewrite_valid_r;
  logic [TAG_INDEX_W-1:0] rewrite_tag_r;
  logic rewrite_load;
  beat_t rewrite_beat;

  mft_fifo #(
      .WIDTH(TAG_INDEX_W),
      .DEPTH(TAGS)
  ) u_rewrite_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rsp_rewrite),
      .o_ready(rewrite_room),
      .i_data (rsp_tag),
      .o_valid(rewrite_head_valid),
      .i_ready(rewrite_read),
      .o_data (rewrite_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign rewrite_read = rewrite_head_valid && (!rewrite_valid_r || rewrite_load);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rewrite_valid_r <= 1'b0;
    end else if (rewrite_read) begin
      rewrite_valid_r <= 1'b1;
    end else if (rewrite_load) begin
      rewrite_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rewrite_read) begin
      rewrite_tag_r <= rewrite_head;
    end
  end

  mft_ram_1r1w #(
      .WIDTH($bits(beat_t)),
      .DEPTH(TAGS)
  ) u_tag_beat (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (rewrite_read),
      .i_rd_addr(rewrite_head),
      .o_rd_data(rewrite_beat),
      .i_wr_en  (out_pop),
      .i_wr_addr(next_tag_r),
      .i_wr_data(out_head)
  );

  // request register, rewrites first
  assign req_load = !wr_valid_r || i_mem_wr_req_ready;
  assign rewrite_load = rewrite_valid_r && req_load;
  assign out_pop = req_load && !rewrite_valid_r && out_valid && !tag_busy_r[next_tag_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else if (req_load) begin
      wr_valid_r <= rewrite_load || out_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rewrite_load) begin
      wr_req_r <= '{
          addr: rewrite_beat.addr,
          data: rewrite_beat.data,
          strb: '1,
          tag: MEM_TAG_W'(rewrite_tag_r)
      };
    end else if (out_pop) begin
      wr_req_r <= '{
          addr: out_head.addr,
          data: out_head.data,
          strb: '1,
          tag: MEM_TAG_W'(next_tag_r)
      };
    end
  end

  assign o_mem_wr_req_valid = wr_valid_r;
  assign o_mem_wr_req = wr_req_r;

  // tags and the open write count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_tag_r <= '0;
      tag_busy_r <= '0;
      tag_rewrites_r <= '0;
      outstanding_r <= '0;
    end else begin
      if (out_pop) begin
        next_tag_r <= next_tag_r + 1'b1;
        tag_busy_r[next_tag_r] <= 1'b1;
        tag_rewrites_r[next_tag_r] <= '0;
      end
      if (rsp_final) begin
        tag_busy_r[rsp_tag] <= 1'b0;
      end
      if (rsp_rewrite) begin
        tag_rewrites_r[rsp_tag] <= tag_rewrites_r[rsp_tag] + 1'b1;
      end
      outstanding_r <= outstanding_r + 16'(out_pop) - 16'(rsp_final);
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_pop) begin
      tag_addr_r[next_tag_r] <= out_head.addr[31:0];
    end
  end

  // write errors are logged, and dropped while the log is full
  log_entry_t log_in;
  logic log_ready;

  assign log_in = '{
          code: LOG_AXI_ERROR,
          source: SRC_PLACE,
          info: '0,
          lba: '0,
          ppa: tag_addr_r[rsp_tag]
      };
  mft_fifo #(
      .WIDTH($bits(log_entry_t)),
      .DEPTH(2)
  ) u_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rsp_error && log_ready),
      .o_ready(log_ready),
      .i_data (log_in),
      .o_valid(o_log_valid),
      .i_ready(i_log_ready),
      .o_data (o_log),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  logic unused_inputs;
  assign unused_inputs = ^i_cfg;

  // checks
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      word_valid_r && beat_end_r |-> out_ready);
  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_wr_rsp_valid |-> outstanding_r != '0 && tag_busy_r[rsp_tag]);
  a_response_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_wr_rsp_valid |-> i_mem_wr_rsp.tag < MEM_TAG_W'(TAGS));
  a_open_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r == 16'($countones(
      tag_busy_r
  )));
  a_rewrite_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_rewrite |-> rewrite_room);
  a_rewrite_of_busy_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rewrite_load |-> tag_busy_r[rewrite_tag_r]);
  a_copy_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rewrite_read |-> tag_busy_r[rewrite_head] && !(out_pop && next_tag_r == rewrite_head));
  a_summary_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_summary_valid |-> tag_busy_r == '0 && !wr_valid_r && !rewrite_valid_r &&
      !rewrite_head_valid);
  a_wr_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_wr_req_valid && !i_mem_wr_req_ready |=> o_mem_wr_req_valid && $stable(
      o_mem_wr_req
  ));
  a_summary_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_summary_valid && !i_summary_ready |=> o_summary_valid && $stable(
      o_summary
  ));
  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release_valid && !i_release_ready |=> o_release_valid && $stable(
      o_release
  ));
  a_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid && !o_job_ready |=> i_job_valid && $stable(
      i_job
  ));
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> o_job_ready);
  a_busy_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == FENCE && fence_clear |-> !busy_r[job_area]);

endmodule
