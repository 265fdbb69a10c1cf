module mft_rebuild
  import mft_pkg::*;
  import mft_journal_ckpt_pkg::anchor_load_t;
#(
    parameter int FREE_DEPTH = 4,
    parameter int unsigned SPARE_SLOTS = 32,
    parameter int unsigned SCAN_ENTRIES = 16777216,
    parameter int unsigned SCAN_DEPTH = 1024,
    parameter int unsigned ORDER_DEPTH = 32,
    localparam int unsigned SPARE_W = $clog2(SPARE_SLOTS)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // control from the register file
    input  logic i_running,
    input  logic i_format_start,
    output logic o_format_done,
    input  logic i_rebuild_start,
    output logic o_rebuild_done,
    output logic o_fatal,

    // block remap, index, page and array reads
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,

    // mapping table, index and array writes
    output logic        o_mem_wr_req_valid,
    input  logic        i_mem_wr_req_ready,
    output mem_wr_req_t o_mem_wr_req,
    input  logic        i_mem_wr_rsp_valid,
    input  mem_wr_rsp_t i_mem_wr_rsp,

    // erase and read jobs
    output logic        o_job_valid,
    input  logic        i_job_ready,
    output sched_job_t  o_job,
    input  logic        i_done_valid,
    output logic        o_done_ready,
    input  sched_done_t i_done,

    // block manager
    input  logic                        i_init_done,
    output logic                        o_free_push_valid,
    input  logic                        i_free_push_ready,
    output sb_t                         o_free_push,
    output logic                        o_spare_wr_valid,
    output logic [DIE_ID_W+PLANE_W-1:0] o_spare_wr_plane,
    output logic [         SPARE_W-1:0] o_spare_wr_index,
    output logic                        o_spare_wr_used,
    output sb_t                         o_spare_wr_sb,

    // erase failures and retirements to the error handler
    output logic          o_report_valid,
    input  logic          i_report_ready,
    output erase_report_t o_report,
    input  logic          i_repair_busy,
    output logic          o_spare_busy,

    // valid-count recount
    output logic       o_recount_start_valid,
    input  logic       i_recount_start_ready,
    input  logic       i_recount_wanted,
    input  logic       i_recount_done,
    output logic       o_xreq_valid,
    input  logic       i_xreq_ready,
    output xlate_req_t o_xreq,
    input  logic       i_xrsp_valid,
    input  xlate_rsp_t i_xrsp,

    // superblock states and sequence restart
    output logic        o_restore_valid,
    input  logic        i_restore_ready,
    output sb_restore_t o_restore,
    output logic        o_seq_set_valid,
    output seq_t        o_seq_set,
    input  seq_t        i_seq_head,

    // journal hand-over
    output logic                      o_anchor_format_valid,
    input  logic                      i_anchor_fail,
    output logic                      o_jrestart_valid,
    output jpage_t                    o_jrestart_oldest,
    output jpage_t                    o_jrestart_raise,
    output seq_t                      o_jrestart_floor,
    output logic                      o_anchor_load_valid,
    output anchor_load_t              o_anchor_load,
    output logic                      o_anchor_gen_valid,
    input  logic                      i_anchor_gen_ready,
    output logic         [JGEN_W-1:0] o_anchor_gen_generation,
    output jpage_t                    o_anchor_gen_page,
    input  logic                      i_anchor_gen_done,
    output logic                      o_gen_valid,
    input  logic                      i_gen_ready,
    output jgen_t                     o_gen,
    output logic                      o_hold_end_valid,
    input  logic                      i_hold_end_ready,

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
  localparam int SPARE_DELAY = 4;

  // Posted blocks minus finished erases. Erases may finish before their superblock is posted,
  // so the count can go below zero for a while.
  typedef struct packed {
    logic                     failed;
    logic                     erased;
    logic                     posted;
    logic signed [BLOCKS_W:0] left;
  } sb_count_t;

  // run state
  logic running_r;
  logic clearing_r;
  logic [SB_W-1:0] clear_index_r;
  logic write_error_r;
  logic zero_geometry_r;
  logic finish;
  logic end_error;
  logic anchor_wait_r;
  logic format_gen_done;

  // table writer
  logic [BEAT_W-1:0] beats_total_r;
  logic [BEAT_W-1:0] beats_sent_r;
  logic [BEAT_W-1:0] beats_acked_r;
  logic [AXI_ADDR_W-1:0] beat_addr_r;
  logic [AXI_ADDR_W-1:0] table_base;
  logic table_done;

  // remap and erase jobs
  logic remap_active;
  logic remap_read_error;
  logic spares_start;
  logic spares_mode_r;
  logic post_valid;
  logic post_ready;
  sb_t post_sb;
  logic [BLOCKS_W-1:0] post_blocks;

  // finished erases per superblock
  logic update_room;
  logic post_take;
  logic done_take;
  logic done_failed;
  sb_t done_sb;
  ppa_t done_ppa;
  logic count_rd_en;
  logic [SB_W-1:0] count_rd_addr;
  logic m_valid_r;
  logic m_post_r;
  logic [SB_W-1:0] m_sb_r;
  logic [BLOCKS_W-1:0] m_blocks_r;
  logic m_failed_r;
  logic m_erased_r;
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
  logic sb_push;
  logic [SB_COUNT_W-1:0] sb_end_r;
  logic [SB_COUNT_W-1:0] sb_finished_r;
  logic erases_done;

  // free pool pushes and retirements
  typedef struct packed {
    logic absent;
    logic retire;
    logic erased;
    sb_t  sb;
  } finished_t;

  logic free_ready;
  logic [FREE_COUNT_W-1:0] free_count;
  logic free_empty;
  logic finished_valid;
  logic finished_pop;
  finished_t finished_in;
  finished_t finished_head;
  logic fail_valid_r;
  erase_report_t fail_r;
  logic seq_restore_valid;
  sb_restore_t seq_restore;
  logic absent_valid;

  // recount
  logic recount_start_r;
  logic walk_start;
  logic walk_busy;
  logic walk_done;

  logic unused_free_full;
  logic unused_inputs;

  // log
  logic log_valid_r;
  log_entry_t log_r;
  logic fatal_r;

  // format and rebuild sides of the shared ports
  logic rebuild_mode_r;
  logic fmt_rd_valid;
  mem_rd_req_t fmt_rd_req;
  logic fmt_wr_valid;
  mem_wr_req_t fmt_wr_req;
  logic fmt_wr_rsp_valid;
  logic fmt_job_valid;
  sched_job_t fmt_job;
  logic fmt_done_ready;
  logic walk_xreq_valid;
  xlate_req_t walk_xreq;
  logic seq_rd_valid;
  mem_rd_req_t seq_rd_req;
  logic seq_wr_valid;
  mem_wr_req_t seq_wr_req;
  logic seq_job_valid;
  sched_job_t seq_job;
  logic seq_done_ready;
  logic seq_xlate_owned;
  logic seq_xreq_valid;
  xlate_req_t seq_xreq;
  logic seq_recount_valid;
  logic seq_done;
  logic seq_fatal;
  logic seq_log_valid;
  log_entry_t seq_log;

  // reverse spare table writes of the spare walk and of replay
  logic remap_spare_valid;
  logic [DIE_ID_W+PLANE_W-1:0] remap_spare_plane;
  logic [SPARE_W-1:0] remap_spare_index;
  logic remap_spare_used;
  sb_t remap_spare_sb;
  logic seq_spare_valid;
  logic [DIE_ID_W+PLANE_W-1:0] seq_spare_plane;
  logic [SPARE_W-1:0] seq_spare_index;
  logic seq_spare_used;
  sb_t seq_spare_sb;
  logic seq_spare_hold;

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
      zero_geometry_r <= (i_cfg.channels == '0) || (i_cfg.dies == '0);
    end else if (fmt_wr_valid && i_mem_wr_req_ready) begin
      beat_addr_r <= beat_addr_r + BEAT_BYTES;
    end
  end

  // mapping table to UNMAPPED, one beat per cycle with any number outstanding
  assign fmt_wr_valid = running_r && beats_sent_r != beats_total_r;
  assign fmt_wr_rsp_valid = i_mem_wr_rsp_valid && !rebuild_mode_r;
  assign fmt_wr_req = '{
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
      if (fmt_wr_valid && i_mem_wr_req_ready) begin
        beats_sent_r <= beats_sent_r + 1'b1;
      end
      if (fmt_wr_rsp_valid) begin
        beats_acked_r <= beats_acked_r + 1'b1;
        if (i_mem_wr_rsp.resp != AXI_RESP_OKAY) begin
          write_error_r <= 1'b1;
        end
      end
    end
  end

  assign table_done = beats_acked_r == beats_total_r;

  // block remap, erase jobs and reverse spare table writes
  // Spare writes made during the block manager's clearing sweep would be lost, so the plane
  // walk waits for its end.
  mft_rebuild_remap #(
      .SPARE_SLOTS(SPARE_SLOTS)
  ) u_remap (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_start           (i_format_start || spares_start),
      .i_hold            (clearing_r || !i_init_done),
      .o_active          (remap_active),
      .o_read_error      (remap_read_error),
      .o_mem_rd_req_valid(fmt_rd_valid),
      .i_mem_rd_req_ready(i_mem_rd_req_ready),
      .o_mem_rd_req      (fmt_rd_req),
      .i_mem_rd_rsp_valid(i_mem_rd_rsp_valid && (!rebuild_mode_r || spares_mode_r)),
      .i_mem_rd_rsp      (i_mem_rd_rsp),
      .o_job_valid       (fmt_job_valid),
      .i_job_ready       (i_job_ready || spares_mode_r),
      .o_job             (fmt_job),
      .o_post_valid      (post_valid),
      .i_post_ready      (post_ready || spares_mode_r),
      .o_post_sb         (post_sb),
      .o_post_blocks     (post_blocks),
      .o_spare_wr_valid  (remap_spare_valid),
      .o_spare_wr_plane  (remap_spare_plane),
      .o_spare_wr_index  (remap_spare_index),
      .o_spare_wr_used   (remap_spare_used),
      .o_spare_wr_sb     (remap_spare_sb)
  );

  // the spare walk has ended before replay writes spares of its own
  assign o_spare_wr_valid = remap_spare_valid || seq_spare_valid;
  assign o_spare_wr_plane = seq_spare_valid ? seq_spare_plane : remap_spare_plane;
  assign o_spare_wr_index = seq_spare_valid ? seq_spare_index : remap_spare_index;
  assign o_spare_wr_used = seq_spare_valid ? seq_spare_used : remap_spare_used;
  assign o_spare_wr_sb = seq_spare_valid ? seq_spare_sb : remap_spare_sb;

  // erase completions and posts share one read-modify-write of the count RAM, posts first
  assign update_room = running_r && !clearing_r && (free_count <= FREE_COUNT_W'(FREE_DEPTH - 2));
  assign post_take = post_valid && update_room;
  assign post_ready = update_room;
  assign fmt_done_ready = update_room && !log_valid_r && !post_valid && !fail_valid_r;
  assign done_take = i_done_valid && fmt_done_ready;
  assign done_sb = i_done.ctx[SB_W-1:0];
  assign done_ppa = i_done.ppa;
  assign done_failed = !(i_done.status == CST_CLEAN || i_done.status == CST_CORRECTED);
  assign count_rd_en = post_take || done_take;
  assign count_rd_addr = post_take ? post_sb : done_sb;

  mft_ram_1r1w #(
      .WIDTH($bits(sb_count_t)),
      .DEPTH(NUM_SUPERBLOCKS)
  ) u_count_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (count_rd_en),
      .i_rd_addr(count_rd_addr),
      .o_rd_data(count_rd),
      .i_wr_en  (count_we),
      .i_wr_addr(count_waddr),
      .i_wr_data(count_wdata)
  );

  assign count_old = (fwd_valid_r && fwd_sb_r == m_sb_r) ? fwd_count_r : count_rd;

  always_comb begin
    count_new = count_old;
    count_new.failed = count_old.failed || m_failed_r;
    count_new.erased = count_old.erased || m_erased_r;
    count_new.posted = count_old.posted || m_post_r;
    count_new.left = m_post_r ? count_old.left + $signed({1'b0, m_blocks_r}) :
        count_old.left - ((BLOCKS_W + 1)'(1));
  end

  // A superblock without a present block is finished at its post and set retired instead of
  // entering the pool. One with a failed erase is retired to the error handler, which returns it
  // to the pool once its failed blocks are replaced.
  assign sb_complete = m_valid_r && count_new.posted && count_new.left == '0;
  assign sb_push = sb_complete;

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
      m_valid_r   <= count_rd_en;
      fwd_valid_r <= m_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    m_post_r <= post_take;
    m_sb_r <= count_rd_addr;
    m_blocks_r <= post_blocks;
    m_failed_r <= done_take && done_failed;
    m_erased_r <= done_take && !done_failed;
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

  assign finished_in = '{
          absent: m_post_r && m_blocks_r == '0,
          retire: count_new.failed,
          erased: count_new.erased,
          sb: m_sb_r
      };

  mft_fifo #(
      .WIDTH($bits(finished_t)),
      .DEPTH(FREE_DEPTH)
  ) u_free_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sb_push),
      .o_ready(free_ready),
      .i_data (finished_in),
      .o_valid(finished_valid),
      .i_ready(finished_pop),
      .o_data (finished_head),
      .o_count(free_count),
      .o_empty(free_empty),
      .o_full (unused_free_full)
  );

  assign o_free_push_valid = finished_valid && !finished_head.absent && !finished_head.retire;
  assign o_free_push = finished_head.sb;

  // retired state of a superblock without a block, on the port that rebuild uses for its states
  assign absent_valid = finished_valid && finished_head.absent;
  assign o_restore_valid = seq_restore_valid || absent_valid;
  assign o_restore = seq_restore_valid ? seq_restore : '{
          sb: finished_head.sb,
          state: SBS_RESERVED,
          stream: '0,
          no_summary: 1'b0,
          erases: '0,
          capacity: '0,
          close_stamp: '0
      };

  // Each failed erase is reported as it is taken. A retirement leaves only after the failures
  // ahead of it, which the error handler must see first.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_format_start) begin
      fail_valid_r <= 1'b0;
    end else if (done_take && done_failed) begin
      fail_valid_r <= 1'b1;
    end else if (i_report_ready) begin
      fail_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_take) begin
      fail_r <= '{
          retire: 1'b0,
          sb: done_sb,
          plane: {done_ppa.channel, done_ppa.die, done_ppa.plane},
          erased: 1'b0
      };
    end
  end

  // The error handler takes no spare while the plane walk can still write a reverse spare table
  // entry, since the spare map would not yet show a spare that the remap already names. The
  // delay covers the block manager's write pipeline.
  logic [SPARE_DELAY-1:0] spare_busy_r;
  logic spare_walk;

  assign spare_walk = running_r && (clearing_r || remap_active) || seq_spare_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spare_busy_r <= '0;
    end else begin
      spare_busy_r <= {spare_busy_r[SPARE_DELAY-2:0], spare_walk};
    end
  end

  assign o_spare_busy = spare_walk || spare_busy_r != '0;

  assign o_report_valid = fail_valid_r ||
      (finished_valid && !finished_head.absent && finished_head.retire);
  assign o_report = fail_valid_r ? fail_r : '{
          retire: 1'b1,
          sb: finished_head.sb,
          plane: '0,
          erased: finished_head.erased
      };
  assign finished_pop = finished_valid && (finished_head.absent ?
      (!seq_restore_valid && i_restore_ready) : finished_head.retire ?
      (!fail_valid_r && i_report_ready) : i_free_push_ready);

  // done once every table write is answered and every superblock is finished
  assign erases_done = (sb_finished_r == sb_end_r) || zero_geometry_r;
  assign finish = running_r && !clearing_r && table_done && !remap_active && !m_valid_r
      && erases_done && free_empty && !fail_valid_r && !i_repair_busy;
  assign end_error = write_error_r || remap_read_error;

  // The first anchor record is written only once every erase and repair has ended, so an anchor
  // on NAND shows a finished format. FORMAT is done when that record has been programmed. In a
  // rebuild the anchor fails only when its generation list is full, which is fatal too.
  assign o_anchor_format_valid = finish && !end_error;
  assign format_gen_done = anchor_wait_r && i_anchor_gen_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      anchor_wait_r <= 1'b0;
    end else if (o_anchor_format_valid) begin
      anchor_wait_r <= 1'b1;
    end else if (format_gen_done || i_anchor_fail) begin
      anchor_wait_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_format_done <= 1'b0;
      fatal_r <= 1'b0;
    end else begin
      o_format_done <= format_gen_done;
      fatal_r <= (finish && end_error) || i_anchor_fail || seq_fatal;
    end
  end

  assign o_fatal = fatal_r;

  // recount walk, started when the block manager wants one while the block runs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recount_start_r <= 1'b0;
    end else if (walk_start) begin
      recount_start_r <= 1'b0;
    end else if ((i_running && i_recount_wanted || seq_recount_valid) && !walk_busy) begin
      recount_start_r <= 1'b1;
    end
  end

  assign o_recount_start_valid = recount_start_r;
  assign walk_start = recount_start_r && i_recount_start_ready;

  mft_rebuild_walk u_walk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (walk_start),
      .i_lba_end   (i_cfg.max_lba),
      .o_busy      (walk_busy),
      .o_done      (walk_done),
      .o_xreq_valid(walk_xreq_valid),
      .i_xreq_ready(i_xreq_ready && !seq_xlate_owned),
      .o_xreq      (walk_xreq),
      .i_xrsp_valid(i_xrsp_valid && !seq_xlate_owned),
      .i_xrsp      (i_xrsp)
  );

  // power-loss rebuild
  mft_rebuild_seq #(
      .SCAN_ENTRIES(SCAN_ENTRIES),
      .SCAN_DEPTH  (SCAN_DEPTH),
      .ORDER_DEPTH (ORDER_DEPTH),
      .SPARE_SLOTS (SPARE_SLOTS)
  ) u_seq (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_cfg                  (i_cfg),
      .i_start                (i_rebuild_start),
      .o_done                 (seq_done),
      .o_fatal                (seq_fatal),
      .o_mem_rd_req_valid     (seq_rd_valid),
      .i_mem_rd_req_ready     (i_mem_rd_req_ready && !spares_mode_r),
      .o_mem_rd_req           (seq_rd_req),
      .i_mem_rd_rsp_valid     (i_mem_rd_rsp_valid && rebuild_mode_r && !spares_mode_r),
      .i_mem_rd_rsp           (i_mem_rd_rsp),
      .o_mem_wr_req_valid     (seq_wr_valid),
      .i_mem_wr_req_ready     (i_mem_wr_req_ready),
      .o_mem_wr_req           (seq_wr_req),
      .i_mem_wr_rsp_valid     (i_mem_wr_rsp_valid && rebuild_mode_r),
      .i_mem_wr_rsp           (i_mem_wr_rsp),
      .o_job_valid            (seq_job_valid),
      .i_job_ready            (i_job_ready),
      .o_job                  (seq_job),
      .i_done_valid           (i_done_valid && rebuild_mode_r),
      .o_done_ready           (seq_done_ready),
      .i_done                 (i_done),
      .o_xlate_owned          (seq_xlate_owned),
      .o_xreq_valid           (seq_xreq_valid),
      .i_xreq_ready           (i_xreq_ready),
      .o_xreq                 (seq_xreq),
      .i_xrsp_valid           (i_xrsp_valid),
      .o_spares_start         (spares_start),
      .i_spares_busy          (spares_mode_r),
      .i_spares_error         (remap_read_error),
      .o_spare_wr_valid       (seq_spare_valid),
      .o_spare_wr_plane       (seq_spare_plane),
      .o_spare_wr_index       (seq_spare_index),
      .o_spare_wr_used        (seq_spare_used),
      .o_spare_wr_sb          (seq_spare_sb),
      .o_spare_hold           (seq_spare_hold),
      .o_recount_valid        (seq_recount_valid),
      .i_recount_taken        (walk_start),
      .i_recount_done         (i_recount_done),
      .o_restore_valid        (seq_restore_valid),
      .i_restore_ready        (i_restore_ready),
      .o_restore              (seq_restore),
      .o_seq_set_valid        (o_seq_set_valid),
      .o_seq_set              (o_seq_set),
      .i_seq_head             (i_seq_head),
      .o_jrestart_valid       (o_jrestart_valid),
      .o_jrestart_oldest      (o_jrestart_oldest),
      .o_jrestart_raise       (o_jrestart_raise),
      .o_jrestart_floor       (o_jrestart_floor),
      .o_anchor_load_valid    (o_anchor_load_valid),
      .o_anchor_load          (o_anchor_load),
      .o_anchor_gen_valid     (o_anchor_gen_valid),
      .i_anchor_gen_ready     (i_anchor_gen_ready),
      .o_anchor_gen_generation(o_anchor_gen_generation),
      .o_anchor_gen_page      (o_anchor_gen_page),
      .i_anchor_gen_done      (i_anchor_gen_done && rebuild_mode_r),
      .o_gen_valid            (o_gen_valid),
      .i_gen_ready            (i_gen_ready),
      .o_gen                  (o_gen),
      .o_hold_end_valid       (o_hold_end_valid),
      .i_hold_end_ready       (i_hold_end_ready),
      .o_log_valid            (seq_log_valid),
      .i_log_ready            (i_log_ready && !log_valid_r),
      .o_log                  (seq_log)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rebuild_mode_r <= 1'b0;
    end else if (i_rebuild_start) begin
      rebuild_mode_r <= 1'b1;
    end
  end

  // After a power loss the block manager's reverse spare table and spare map are empty, so the
  // remap walk runs again over the loaded block remap, with its erase jobs and posts dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spares_mode_r <= 1'b0;
    end else if (spares_start) begin
      spares_mode_r <= 1'b1;
    end else if (!remap_active) begin
      spares_mode_r <= 1'b0;
    end
  end

  assign o_rebuild_done = seq_done;

  // one of format and rebuild runs after each reset, so the shared ports follow the mode
  assign o_mem_rd_req_valid = rebuild_mode_r && !spares_mode_r ? seq_rd_valid : fmt_rd_valid;
  assign o_mem_rd_req = rebuild_mode_r && !spares_mode_r ? seq_rd_req : fmt_rd_req;
  assign o_mem_wr_req_valid = rebuild_mode_r ? seq_wr_valid : fmt_wr_valid;
  assign o_mem_wr_req = rebuild_mode_r ? seq_wr_req : fmt_wr_req;
  assign o_job_valid = rebuild_mode_r ? seq_job_valid : fmt_job_valid;
  assign o_job = rebuild_mode_r ? seq_job : fmt_job;
  assign o_done_ready = rebuild_mode_r ? seq_done_ready : fmt_done_ready;
  assign o_xreq_valid = seq_xlate_owned ? seq_xreq_valid : walk_xreq_valid;
  assign o_xreq = seq_xlate_owned ? seq_xreq : walk_xreq;

  assign unused_inputs = ^{i_done.bucket, i_done.plane_mask, i_done.oob, i_done.ctx[SCHED_CTX_W-1:SB_W], i_mem_wr_rsp.tag,
                           i_cfg.epoch, i_cfg.spares, i_cfg.pages, i_cfg.region_handle_base,
                           i_cfg.summary_page, i_cfg.journal_page, i_cfg.rebuild_page,
                           i_cfg.gc_page, i_cfg.gc_policy, i_cfg.gc_start, i_cfg.reserve,
                           i_cfg.pad_idle, i_cfg.hot_window, i_cfg.wl_spread,
                           i_cfg.refresh_bucket, i_cfg.rd_limit, i_cfg.ckpt_interval,
                           i_cfg.age_limit, i_cfg.maint_share, i_cfg.wear_page, i_cfg.table_page[31:28],
                           walk_done};

  // erase failures and fatal ends are logged
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r <= 1'b0;
    end else if (done_take && done_failed) begin
      log_valid_r <= 1'b1;
      log_r <= '{code: LOG_ERASE_FAIL, source: SRC_REBUILD, info: '0, lba: '0, ppa: done_ppa};
    end else if (finish && end_error) begin
      log_valid_r <= 1'b1;
      log_r <= '{code: LOG_FATAL, source: SRC_REBUILD, info: '0, lba: '0, ppa: '0};
    end else if (i_log_ready) begin
      log_valid_r <= 1'b0;
    end
  end

  assign o_log_valid = log_valid_r || seq_log_valid;
  assign o_log = log_valid_r ? log_r : seq_log;

  // checks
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
  a_recount_start_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_recount_start_valid && !i_recount_start_ready |=> o_recount_start_valid);
  a_free_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sb_push |-> free_ready);
  a_no_extra_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fmt_wr_rsp_valid |-> beats_acked_r != beats_sent_r);
  a_done_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_take |-> done_sb != '0 && 11'(done_sb) < i_cfg.superblocks);
  a_report_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_report_valid && !i_report_ready |=> o_report_valid && $stable(
      o_report
  ));
  a_post_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_valid_r && m_post_r |-> !count_old.posted);
  a_no_extra_erase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      m_valid_r && !m_post_r && count_old.posted |-> count_old.left > 0);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_format_start |-> !running_r && !anchor_wait_r);
  a_one_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_format_start && rebuild_mode_r) && !(i_rebuild_start && running_r));
  a_spares_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spares_mode_r |-> !seq_rd_valid);
  a_anchor_wait_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) anchor_wait_r |-> !running_r &&
      !rebuild_mode_r);
  a_log_free_on_failure :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (finish && end_error) |-> !log_valid_r || i_log_ready);
  a_restore_one_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(seq_restore_valid && absent_valid));
  a_one_spare_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(remap_spare_valid && seq_spare_valid));

endmodule
