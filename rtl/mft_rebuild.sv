module mft_rebuild
  import mft_pkg::*;
#(
    parameter int FREE_DEPTH = 4
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // control from the register file
    input  logic i_format_start,
    output logic o_format_done,
    input  logic i_rebuild_start,
    output logic o_rebuild_done,
    output logic o_fatal,

    // mapping table writes
    output logic        o_mem_wr_req_valid,
    input  logic        i_mem_wr_req_ready,
    output mem_wr_req_t o_mem_wr_req,
    input  logic        i_mem_wr_rsp_valid,
    input  mem_wr_rsp_t i_mem_wr_rsp,

    // erase jobs
    output logic        o_job_valid,
    input  logic        i_job_ready,
    output sched_job_t  o_job,
    input  logic        i_done_valid,
    output logic        o_done_ready,
    input  sched_done_t i_done,

    // free pool
    output logic o_free_push_valid,
    input  logic i_free_push_ready,
    output sb_t  o_free_push,

    // error log
    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log
);

  localparam int BEAT_W = LBA_W - 2;
  localparam int SB_COUNT_W = SB_W + 1;
  localparam int BLOCKS_W = CHANNEL_W + DIE_W + PLANE_W + 1;
  localparam int FREE_COUNT_W = $clog2(FREE_DEPTH + 1);
  localparam logic [AXI_ADDR_W-1:0] BEAT_BYTES = AXI_ADDR_W'(AXI_DATA_W / 8);

  typedef struct packed {
    logic                failed;
    logic [BLOCKS_W-1:0] erased;
  } sb_count_t;

  // run state
  logic running_r;
  logic clearing_r;
  logic [SB_W-1:0] clear_index_r;
  logic write_error_r;
  logic finish;

  // table writer
  logic [BEAT_W-1:0] beats_total_r;
  logic [BEAT_W-1:0] beats_sent_r;
  logic [BEAT_W-1:0] beats_acked_r;
  logic [AXI_ADDR_W-1:0] beat_addr_r;
  logic [AXI_ADDR_W-1:0] table_base;
  logic table_done;

  // erase generator
  logic [SB_COUNT_W-1:0] sb_end_r;
  logic [BLOCKS_W-1:0] blocks_per_sb_r;
  logic gen_active_r;
  logic [SB_W-1:0] gen_sb_r;
  logic [PLANE_W-1:0] gen_plane_r;
  logic [DIE_W-1:0] gen_die_r;
  logic [CHANNEL_W-1:0] gen_channel_r;
  logic gen_last_channel;
  logic gen_last_die;
  logic gen_last_plane;
  logic gen_last_sb;
  ppa_t gen_ppa;
  logic job_take;

  // completion count per superblock
  logic done_take;
  logic done_failed;
  ppa_t done_ppa;
  logic m_valid_r;
  logic [SB_W-1:0] m_sb_r;
  logic m_failed_r;
  sb_count_t count_rd;
  sb_count_t count_old;
  sb_count_t count_new;
  logic fwd_valid_r;
  logic [SB_W-1:0] fwd_sb_r;
  sb_count_t fwd_count_r;
  logic count_we;
  logic [SB_W-1:0] count_waddr;
  sb_count_t count_wdata;
  logic sb_complete;
  logic [SB_COUNT_W-1:0] sb_finished_r;
  logic erases_done;

  // free pool pushes
  logic free_ready;
  logic [FREE_COUNT_W-1:0] free_count;
  logic free_empty;

  logic unused_free_full;
  logic unused_inputs;

  // log
  logic log_valid_r;
  log_entry_t log_r;
  logic fatal_r;

  assign table_base = i_cfg.region_base + {i_cfg.table_page[AXI_ADDR_W-13:0], 12'd0};

  // start, finish
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      clearing_r <= 1'b0;
      clear_index_r <= '0;
    end else begin
      if (i_format_start) begin
        running_r <= 1'b1;
        clearing_r <= 1'b1;
        clear_index_r <= '0;
      end else if (finish) begin
        running_r <= 1'b0;
      end
      if (clearing_r) begin
        clear_index_r <= clear_index_r + 1'b1;
        if (clear_index_r == '1) begin
          clearing_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_format_start) begin
      beats_total_r <= BEAT_W'((33'(i_cfg.max_lba) + 33'd7) >> 3);
      beat_addr_r <= table_base;
      sb_end_r <= (i_cfg.superblocks > 11'd1) ? i_cfg.superblocks : SB_COUNT_W'(1);
      blocks_per_sb_r <= BLOCKS_W'(i_cfg.channels * i_cfg.dies * 9'(PLANES_PER_DIE));
    end else if (o_mem_wr_req_valid && i_mem_wr_req_ready) begin
      beat_addr_r <= beat_addr_r + BEAT_BYTES;
    end
  end

  // mapping table to UNMAPPED, one beat per cycle with any number outstanding
  assign o_mem_wr_req_valid = running_r && beats_sent_r != beats_total_r;
  assign o_mem_wr_req = '{
          addr: beat_addr_r,
          data: {AXI_DATA_W{1'b1}},
          strb: {AXI_STRB_W{1'b1}},
          tag: beats_sent_r[MEM_TAG_W-1:0]
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_sent_r  <= '0;
      beats_acked_r <= '0;
      write_error_r <= 1'b0;
    end else if (i_format_start) begin
      beats_sent_r  <= '0;
      beats_acked_r <= '0;
      write_error_r <= 1'b0;
    end else begin
      if (o_mem_wr_req_valid && i_mem_wr_req_ready) begin
        beats_sent_r <= beats_sent_r + 1'b1;
      end
      if (i_mem_wr_rsp_valid) begin
        beats_acked_r <= beats_acked_r + 1'b1;
        if (i_mem_wr_rsp.resp != AXI_RESP_OKAY) begin
          write_error_r <= 1'b1;
        end
      end
    end
  end

  assign table_done = beats_acked_r == beats_total_r;

  // erase jobs, channel first so that consecutive jobs go to different dies
  assign gen_last_channel = 5'(gen_channel_r) + 5'd1 >= i_cfg.channels;
  assign gen_last_die = 4'(gen_die_r) + 4'd1 >= i_cfg.dies;
  assign gen_last_plane = gen_plane_r == PLANE_W'(PLANES_PER_DIE - 1);
  assign gen_last_sb = SB_COUNT_W'(gen_sb_r) + 1'b1 >= sb_end_r;

  always_comb begin
    gen_ppa = '0;
    gen_ppa.channel = gen_channel_r;
    gen_ppa.die = gen_die_r;
    gen_ppa.plane = gen_plane_r;
    gen_ppa.block = gen_sb_r;
  end

  assign o_job_valid = gen_active_r && !clearing_r;
  assign o_job = '{
          cls: CLS_ERASE,
          op: NOP_ERASE,
          ppa: gen_ppa,
          handle: '0,
          group: '0,
          ctx: SCHED_CTX_W'(gen_ppa)
      };
  assign job_take = o_job_valid && i_job_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_active_r <= 1'b0;
      gen_sb_r <= '0;
      gen_plane_r <= '0;
      gen_die_r <= '0;
      gen_channel_r <= '0;
    end else if (i_format_start) begin
      gen_active_r <= (i_cfg.superblocks > 11'd1) && (i_cfg.channels != '0) && (i_cfg.dies != '0);
      gen_sb_r <= SB_W'(1);
      gen_plane_r <= '0;
      gen_die_r <= '0;
      gen_channel_r <= '0;
    end else if (job_take) begin
      gen_channel_r <= gen_channel_r + 1'b1;
      if (gen_last_channel) begin
        gen_channel_r <= '0;
        gen_die_r <= gen_die_r + 1'b1;
        if (gen_last_die) begin
          gen_die_r   <= '0;
          gen_plane_r <= gen_plane_r + 1'b1;
          if (gen_last_plane) begin
            gen_plane_r <= '0;
            gen_sb_r <= gen_sb_r + 1'b1;
            if (gen_last_sb) begin
              gen_active_r <= 1'b0;
            end
          end
        end
      end
    end
  end

  // erase completions: count per superblock, read in one cycle and written in the next
  assign o_done_ready = running_r && !clearing_r && !log_valid_r
      && (free_count <= FREE_COUNT_W'(FREE_DEPTH - 2));
  assign done_take = i_done_valid && o_done_ready;
  assign done_ppa = i_done.ppa;
  assign done_failed = !(i_done.status == CST_CLEAN || i_done.status == CST_CORRECTED);

  mft_ram_1r1w #(
      .WIDTH($bits(sb_count_t)),
      .DEPTH(NUM_SUPERBLOCKS)
  ) u_count_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (done_take),
      .i_rd_addr(done_ppa.block),
      .o_rd_data(count_rd),
      .i_wr_en  (count_we),
      .i_wr_addr(count_waddr),
      .i_wr_data(count_wdata)
  );

  assign count_old   = (fwd_valid_r && fwd_sb_r == m_sb_r) ? fwd_count_r : count_rd;
  assign count_new   = '{failed: count_old.failed || m_failed_r, erased: count_old.erased + 1'b1};
  assign sb_complete = m_valid_r && count_new.erased == blocks_per_sb_r;

  always_comb begin
    count_we = 1'b0;
    count_waddr = m_sb_r;
    count_wdata = count_new;
    if (clearing_r) begin
      count_we = 1'b1;
      count_waddr = clear_index_r;
      count_wdata = '0;
    end else if (m_valid_r) begin
      count_we = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_valid_r   <= 1'b0;
      fwd_valid_r <= 1'b0;
    end else begin
      m_valid_r   <= done_take;
      fwd_valid_r <= m_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    m_sb_r <= done_ppa.block;
    m_failed_r <= done_failed;
    fwd_sb_r <= m_sb_r;
    fwd_count_r <= count_new;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sb_finished_r <= '0;
    end else if (i_format_start) begin
      sb_finished_r <= SB_COUNT_W'(1);
    end else if (sb_complete) begin
      sb_finished_r <= sb_finished_r + 1'b1;
    end
  end

  mft_fifo #(
      .WIDTH(SB_W),
      .DEPTH(FREE_DEPTH)
  ) u_free_fifo (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(sb_complete && !count_new.failed),
      .o_ready(free_ready),
      .i_data (m_sb_r),
      .o_valid(o_free_push_valid),
      .i_ready(i_free_push_ready),
      .o_data (o_free_push),
      .o_count(free_count),
      .o_empty(free_empty),
      .o_full (unused_free_full)
  );

  assign unused_inputs = ^{i_done.bucket, i_done.plane_mask, i_done.oob, i_done.ctx, i_mem_wr_rsp.tag,
                           i_cfg.epoch, i_cfg.spares, i_cfg.pages, i_cfg.region_handle_base,
                           i_cfg.summary_page, i_cfg.journal_page, i_cfg.rebuild_page,
                           i_cfg.remap_page, i_cfg.gc_page, i_cfg.gc_policy, i_cfg.gc_start, i_cfg.reserve,
                           i_cfg.pad_idle, i_cfg.hot_window, i_cfg.wl_spread,
                           i_cfg.refresh_bucket, i_cfg.rd_limit, i_cfg.ckpt_interval,
                           i_cfg.age_limit, i_cfg.maint_share, i_cfg.table_page[31:28]};

  // done once every table write is answered and every superblock is in the pool
  assign erases_done = (sb_finished_r == sb_end_r) || (blocks_per_sb_r == '0);
  assign finish = running_r && !clearing_r && table_done && !gen_active_r && !m_valid_r
      && erases_done && free_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_format_done <= 1'b0;
      fatal_r <= 1'b0;
    end else begin
      o_format_done <= finish && !write_error_r;
      fatal_r <= (finish && write_error_r) || i_rebuild_start;
    end
  end

  assign o_fatal = fatal_r;
  assign o_rebuild_done = 1'b0;

  // erase failures and fatal ends are logged
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r <= 1'b0;
    end else if (done_take && done_failed) begin
      log_valid_r <= 1'b1;
      log_r <= '{code: LOG_ERASE_FAIL, source: SRC_REBUILD, info: '0, lba: '0, ppa: done_ppa};
    end else if ((finish && write_error_r) || i_rebuild_start) begin
      log_valid_r <= 1'b1;
      log_r <= '{code: LOG_FATAL, source: SRC_REBUILD, info: '0, lba: '0, ppa: '0};
    end else if (i_log_ready) begin
      log_valid_r <= 1'b0;
    end
  end

  assign o_log_valid = log_valid_r;
  assign o_log = log_r;

  // checks
  a_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      o_job
  ));
  a_mem_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_wr_req_valid && !i_mem_wr_req_ready |=> o_mem_wr_req_valid && $stable(
      o_mem_wr_req
  ));
  a_log_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_log_valid && !i_log_ready |=> o_log_valid && $stable(
      o_log
  ));
  a_free_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sb_complete && !count_new.failed |-> free_ready);
  a_no_extra_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_wr_rsp_valid |-> beats_acked_r != beats_sent_r);
  a_done_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_take |-> done_ppa.block != '0 && 11'(done_ppa.block) < i_cfg.superblocks);
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      m_valid_r |-> count_old.erased < blocks_per_sb_r);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_format_start |-> !running_r);
  a_log_free_on_failure :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((finish && write_error_r) || i_rebuild_start) |-> !log_valid_r || i_log_ready);

endmodule
