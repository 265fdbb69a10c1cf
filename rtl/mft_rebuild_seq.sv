module mft_rebuild_seq
  import mft_pkg::*;
  import mft_journal_ckpt_pkg::*;
#(
    parameter int unsigned SCAN_ENTRIES = 16777216,
    parameter int unsigned SCAN_DEPTH = 1024,
    parameter int unsigned ORDER_DEPTH = 32,
    parameter int unsigned SPARE_SLOTS = 32,
    localparam int unsigned SPARE_W = $clog2(SPARE_SLOTS),
    localparam int unsigned WINDOW_W = scan_window_width(SCAN_ENTRIES)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // control
    input  logic i_start,
    output logic o_done,
    output logic o_fatal,

    // shared memory ports of the rebuild
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,
    output logic        o_mem_wr_req_valid,
    input  logic        i_mem_wr_req_ready,
    output mem_wr_req_t o_mem_wr_req,
    input  logic        i_mem_wr_rsp_valid,
    input  mem_wr_rsp_t i_mem_wr_rsp,

    // shared scheduler port of SC_REBUILD
    output logic        o_job_valid,
    input  logic        i_job_ready,
    output sched_job_t  o_job,
    input  logic        i_done_valid,
    output logic        o_done_ready,
    input  sched_done_t i_done,

    // updates of steps 4 and 6, owning XC_REBUILD while o_xlate_owned
    output logic       o_xlate_owned,
    output logic       o_xreq_valid,
    input  logic       i_xreq_ready,
    output xlate_req_t o_xreq,
    input  logic       i_xrsp_valid,

    // reverse spare table from the loaded block remap
    output logic                        o_spares_start,
    input  logic                        i_spares_busy,
    input  logic                        i_spares_error,
    output logic                        o_spare_wr_valid,
    output logic [DIE_ID_W+PLANE_W-1:0] o_spare_wr_plane,
    output logic [         SPARE_W-1:0] o_spare_wr_index,
    output logic                        o_spare_wr_used,
    output sb_t                         o_spare_wr_sb,
    output logic                        o_spare_hold,

    // recount walk of step 7
    output logic o_recount_valid,
    input  logic i_recount_taken,
    input  logic i_recount_done,

    // block manager and placement
    output logic        o_restore_valid,
    input  logic        i_restore_ready,
    output sb_restore_t o_restore,
    output logic        o_seq_set_valid,
    output seq_t        o_seq_set,
    input  seq_t        i_seq_head,

    // journal hand-over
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

  typedef enum logic [3:0] {
    PH_IDLE,
    PH_ANCHOR,
    PH_EMIT_META,
    PH_META,
    PH_SEGMENTS,
    PH_SPARES,
    PH_EMIT_JOURNAL,
    PH_ANCHOR_GEN,
    PH_ANCHOR_WAIT,
    PH_POWER,
    PH_STATES,
    PH_LOG,
    PH_FATAL
  } phase_e;

  // request sources, lowest index first
  localparam int unsigned RD_ANCHOR = 0;
  localparam int unsigned RD_META = 1;
  localparam int unsigned RD_RECORDS = 2;
  localparam int unsigned RD_LOAD = 3;
  localparam int unsigned RD_POWER = 4;
  localparam int unsigned RD_STATES = 5;
  localparam int unsigned RD_SOURCES = 6;

  localparam int unsigned JOB_ANCHOR = 0;
  localparam int unsigned JOB_META = 1;
  localparam int unsigned JOB_RECORDS = 2;
  localparam int unsigned JOB_LOAD = 3;
  localparam int unsigned JOB_POWER = 4;
  localparam int unsigned JOB_SOURCES = 5;

  localparam int unsigned WR_META = 0;
  localparam int unsigned WR_LOAD = 1;
  localparam int unsigned WR_POWER = 2;
  localparam int unsigned WR_REMAP = 3;
  localparam int unsigned WR_SOURCES = 4;

  localparam logic [1:0] CTX_POWER = 2'b00;
  localparam logic [1:0] CTX_LOAD = 2'b01;
  localparam logic [1:0] CTX_ANCHOR = 2'b10;

  // bits of the error mask, by step
  localparam int unsigned ERR_META = 2;
  localparam int unsigned ERR_SEGMENTS = 3;
  localparam int unsigned ERR_POWER = 4;
  localparam int unsigned ERR_STATES = 7;


  phase_e phase_r;
  logic phase_chain;
  logic states_phase;
  logic states_end;
  logic order_go;

  // results of the steps
  jpage_t oldest_r;
  jpage_t end_page_r;
  logic [JGEN_W-1:0] newest_gen_r;
  logic skip_power_r;
  logic [7:0] errors_r;
  logic gen_taken_r;
  logic records_open_r;
  logic records_done_r;
  logic load_done_r;
  logic finish_given_r;
  logic recount_taken_r;
  logic recount_done_r;
  logic hold_ended_r;
  logic step7_end;
  logic emit_started_r;
  logic spares_started_r;

  // anchor search
  logic anchor_start;
  logic anchor_done;
  logic anchor_found;
  logic [31:0] anchor_number;
  logic anchor_block;
  jpage_t anchor_oldest;
  seq_t anchor_seq_high;
  logic anchor_emit;
  logic anchor_load_valid;
  logic anchor_load_ready;
  anchor_load_t anchor_load;
  logic anchor_emit_busy;

  // chain read
  logic meta_start;
  logic meta_load_ready;
  logic meta_done;
  logic meta_error;
  logic meta_lost;
  jpage_t meta_end_page;
  seq_t meta_seq_high;
  seq_t anchor_seq_top_r;
  seq_t meta_seq_top_r;
  seq_t records_slow;
  seq_t window_top_r;
  seq_t seq_floor_r;
  seq_t head_floor_r;
  logic meta_ckpt_valid;
  logic meta_ckpt_ready;
  ppa_t meta_ckpt_ppa;
  lba_t meta_ckpt_tag;
  meta_order_t meta_ckpt_order;

  // record pass
  logic records_start;
  logic records_done;
  logic records_error;
  logic records_lost;
  logic pair_valid;
  logic pair_ready;
  ckpt_pair_t pair;
  logic round_valid;
  jpage_t round_j;
  logic [BLOCK_W-1:0] round_block;

  // stamps of the loaded chain
  logic [5:0] chain_place_r;
  logic before_round_r;
  logic top_valid;
  jpage_t top_page;
  logic own_stamp;
  jpage_t stamp_low;
  anchor_load_t journal_load;

  // segment load
  logic load_clear;
  logic load_start;
  logic pairs_done;
  logic load_done;
  logic load_error;
  logic load_lost;
  logic steps_failed;
  logic snap_valid;
  logic snap_ready;
  sb_t snap_sb;
  logic [127:0] snap;

  // steps 4 to 6
  logic power_start;
  logic power_recovered;
  logic power_replayed;
  seq_t power_slow;
  scan_set_t power_scan_set;
  logic power_done;
  logic power_ended_r;
  logic events_open;
  logic power_scanned;
  logic power_error;
  logic power_lost;
  seq_t power_seq_restart;
  logic power_done_ready;
  logic power_log_valid;
  log_entry_t power_log;
  logic event_valid;
  logic event_ready;
  logic [63:0] event_word;
  seq_t event_base;
  logic chain_event;
  logic journal_load_take;
  logic states_event_valid;
  logic states_event_ready;
  logic [63:0] states_event;
  seq_t states_event_base;

  // remap records of replay
  logic event_remap;
  logic remap_record_ready;
  logic remap_busy;
  logic remap_error;

  // superblock states
  logic states_start;
  logic states_cleared;
  logic states_finish;
  logic floor_set;
  logic states_busy;
  logic states_error;

  // shared ports
  logic [RD_SOURCES-1:0] rd_valid;
  logic [RD_SOURCES-1:0] rd_ready;
  logic [RD_SOURCES-1:0] rd_rsp_valid;
  mem_rd_req_t rd_req[RD_SOURCES];
  logic [JOB_SOURCES-1:0] job_valid;
  logic [JOB_SOURCES-1:0] job_ready;
  logic [JOB_SOURCES-1:0] job_done_valid;
  sched_job_t job_req[JOB_SOURCES];
  logic [WR_SOURCES-1:0] wr_valid;
  logic [WR_SOURCES-1:0] wr_ready;
  logic [WR_SOURCES-1:0] wr_rsp_valid;
  mem_wr_req_t wr_req[WR_SOURCES];
  logic [1:0] done_ctx;
  logic [7:0] rd_tag;
  logic [1:0] wr_tag;

  // own log
  logic own_log_valid;

  assign phase_chain = phase_r == PH_EMIT_META || phase_r == PH_META;
  assign states_end = finish_given_r && !states_busy;
  assign states_phase = phase_r == PH_EMIT_JOURNAL || phase_r == PH_ANCHOR_GEN
      || phase_r == PH_ANCHOR_WAIT || phase_r == PH_POWER || phase_r == PH_STATES;
  assign order_go = states_end;

  // phases
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PH_IDLE;
      emit_started_r <= 1'b0;
      spares_started_r <= 1'b0;
    end else begin
      emit_started_r   <= 1'b0;
      spares_started_r <= 1'b0;
      case (phase_r)
        PH_IDLE: begin
          if (i_start) begin
            phase_r <= PH_ANCHOR;
          end
        end
        PH_ANCHOR: begin
          if (anchor_done) begin
            phase_r <= anchor_found ? PH_EMIT_META : PH_FATAL;
            emit_started_r <= 1'b1;
          end
        end
        PH_EMIT_META: begin
          if (!emit_started_r && !anchor_emit_busy) begin
            phase_r <= PH_META;
          end
        end
        // a journal page that was indexed by its OOB but could not be read leaves a gap that no
        // later step can fill, so the rebuild ends in the failed state
        PH_META: begin
          if (meta_done) begin
            phase_r <= meta_lost ? PH_FATAL : PH_SEGMENTS;
          end
        end
        PH_SEGMENTS: begin
          if (records_done_r && load_done_r) begin
            phase_r <= PH_SPARES;
            spares_started_r <= 1'b1;
          end
        end
        // A remap read that failed leaves spares without a reverse entry, which could then be
        // claimed twice, and a copy whose location slot did not read leaves its segment unloaded,
        // so either ends the rebuild in the failed state.
        PH_SPARES: begin
          if (!spares_started_r && !i_spares_busy) begin
            phase_r <= steps_failed ? PH_FATAL : PH_EMIT_JOURNAL;
            emit_started_r <= !steps_failed;
          end
        end
        PH_EMIT_JOURNAL: begin
          if (!emit_started_r && !anchor_emit_busy) begin
            phase_r <= PH_ANCHOR_GEN;
          end
        end
        PH_ANCHOR_GEN: begin
          if (i_anchor_gen_ready) begin
            phase_r <= PH_ANCHOR_WAIT;
          end
        end
        PH_ANCHOR_WAIT: begin
          if (i_anchor_gen_done) begin
            phase_r <= PH_POWER;
          end
        end
        PH_POWER: begin
          if (skip_power_r ? states_end : power_done || power_ended_r) begin
            phase_r <= !skip_power_r && power_lost ? PH_FATAL : PH_STATES;
          end
        end
        PH_STATES: begin
          if (step7_end) begin
            phase_r <= PH_LOG;
          end
        end
        PH_LOG: begin
          if (!own_log_valid || i_log_ready && !power_log_valid) begin
            phase_r <= PH_IDLE;
          end
        end
        default: begin
          if (i_log_ready && !power_log_valid) begin
            phase_r <= PH_IDLE;
          end
        end
      endcase
    end
  end

  assign anchor_start = phase_r == PH_IDLE && i_start;
  assign states_start = anchor_start;
  assign anchor_emit = emit_started_r;
  assign o_spares_start = spares_started_r;
  assign meta_start = phase_r == PH_EMIT_META && !emit_started_r && !anchor_emit_busy;
  assign records_start = phase_r == PH_META && meta_done && !meta_lost;
  assign load_start = records_start;
  assign load_clear = anchor_start;
  assign pairs_done = records_done;
  assign steps_failed = i_spares_error || load_lost || records_lost;
  // steps 4 to 6 start with the anchor hand-over, and the journal takes no record of theirs before
  // the generation start
  assign power_start = phase_r == PH_SPARES && !spares_started_r && !i_spares_busy &&
      !steps_failed && !skip_power_r;
  assign states_finish = phase_r == PH_POWER && !finish_given_r
      && (skip_power_r ? gen_taken_r : power_scanned);

  // step results
  always_ff @(posedge i_clk) begin
    if (phase_r == PH_ANCHOR && anchor_done) begin
      oldest_r <= anchor_oldest;
      newest_gen_r <= '0;
    end
    if (anchor_load_valid && anchor_load_ready && anchor_load.kind == LOAD_GENERATION
        && phase_r == PH_EMIT_META) begin
      newest_gen_r <= anchor_load.generation;
    end
    if (records_start) begin
      end_page_r   <= meta_end_page;
      skip_power_r <= meta_end_page == oldest_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      errors_r <= '0;
      gen_taken_r <= 1'b0;
      records_open_r <= 1'b0;
      records_done_r <= 1'b0;
      power_ended_r <= 1'b0;
      load_done_r <= 1'b0;
      finish_given_r <= 1'b0;
      recount_taken_r <= 1'b0;
      recount_done_r <= 1'b0;
      hold_ended_r <= 1'b0;
    end else if (anchor_start) begin
      errors_r <= '0;
      gen_taken_r <= 1'b0;
      records_done_r <= 1'b0;
      power_ended_r <= 1'b0;
      load_done_r <= 1'b0;
      finish_given_r <= 1'b0;
      recount_taken_r <= 1'b0;
      recount_done_r <= 1'b0;
      hold_ended_r <= 1'b0;
    end else begin
      if (meta_done && meta_error) begin
        errors_r[ERR_META] <= 1'b1;
      end
      if (records_done && records_error || load_done && load_error) begin
        errors_r[ERR_SEGMENTS] <= 1'b1;
      end
      if (power_done && (power_error || remap_error)) begin
        errors_r[ERR_POWER] <= 1'b1;
      end
      if (states_end && states_error) begin
        errors_r[ERR_STATES] <= 1'b1;
      end
      if (records_done) begin
        records_done_r <= 1'b1;
      end
      if (power_done) begin
        power_ended_r <= 1'b1;
      end
      if (load_done) begin
        load_done_r <= 1'b1;
      end

      // the journal takes records only once it has the new generation
      if (o_gen_valid && i_gen_ready) begin
        gen_taken_r <= 1'b1;
        records_open_r <= 1'b1;
      end
      if (states_finish) begin
        finish_given_r <= 1'b1;
      end
      if (o_recount_valid && i_recount_taken) begin
        recount_taken_r <= 1'b1;
      end
      if (recount_taken_r && i_recount_done) begin
        recount_done_r <= 1'b1;
      end
      if (o_hold_end_valid && i_hold_end_ready) begin
        hold_ended_r <= 1'b1;
      end
    end
  end

  assign step7_end = states_end && recount_done_r && hold_ended_r;

  // journal hand-over
  assign o_anchor_load_valid = journal_load_take;
  assign o_anchor_load = journal_load;

  // A chain superblock placed before the first copy of the newest round that the record pass saw
  // completed holds no slot of a copy that a later rebuild loads, so it keeps only its journal
  // pages and takes the highest of them plus one as stamp (the rebuild's J with none), at most the
  // first page of the new generation, since a page past the first missing one is never replayed.
  // Every later entry keeps that first page, and the block field carries the choice.
  always_ff @(posedge i_clk) begin
    if (phase_r == PH_SPARES) begin
      chain_place_r  <= '0;
      before_round_r <= round_valid && {1'b0, round_block} < i_cfg.superblocks;
    end else if (journal_load_take && anchor_load.kind == LOAD_CHAIN) begin
      chain_place_r <= chain_place_r + 1'b1;
      if (anchor_load.sb == round_block) begin
        before_round_r <= 1'b0;
      end
    end
  end

  assign own_stamp = before_round_r && anchor_load.sb != round_block;
  assign stamp_low = top_valid ? top_page + 1'b1 : oldest_r;

  always_comb begin
    journal_load = anchor_load;
    if (anchor_load.kind == LOAD_CHAIN) begin
      journal_load.block = own_stamp;
      journal_load.page  = !own_stamp ? '0 : stamp_low < end_page_r ? stamp_low : end_page_r;
    end
  end
  assign anchor_load_ready = journal_load_take || phase_r != PH_EMIT_JOURNAL && meta_load_ready;

  // A chain superblock whose open record lies before J would come back free, and it may hold
  // programmed pages, so each one enters the superblock states as an open record of the
  // metadata stream after the snapshot and before replay, marked so that replay cannot free it.
  assign chain_event = phase_r == PH_EMIT_JOURNAL && anchor_load_valid
      && anchor_load.kind == LOAD_CHAIN;
  assign journal_load_take = phase_r == PH_EMIT_JOURNAL && anchor_load_valid
      && (anchor_load.kind != LOAD_CHAIN || states_event_ready);
  assign events_open = phase_r == PH_ANCHOR_GEN || phase_r == PH_ANCHOR_WAIT || phase_r == PH_POWER;
  assign states_event_valid = chain_event || events_open && event_valid && !event_remap;
  assign states_event = chain_event ? {JREC_ESCAPE, JREC_OPEN, anchor_load.sb, STREAM_META, 44'd0} :
      event_word;
  assign states_event_base = chain_event ? '0 : event_base;
  assign event_ready = events_open &&
      (event_remap ? remap_record_ready : states_event_ready && !chain_event);

  // block records go to the remap, and a whole-superblock retirement to the superblock states
  assign event_remap = event_word[59:56] == 4'(JREC_GROWN_BAD)
      || event_word[59:56] == 4'(JREC_RETIRED) && event_word[18:10] != JREC_PLANE_WHOLE;

  assign o_anchor_gen_valid = phase_r == PH_ANCHOR_GEN;
  assign o_anchor_gen_generation = newest_gen_r + 1'b1;
  assign o_anchor_gen_page = end_page_r;

  assign o_gen_valid = phase_r == PH_POWER && !gen_taken_r && (skip_power_r || power_recovered);
  assign o_gen = '{
          generation: newest_gen_r + 1'b1,
          page: end_page_r,
          slow: skip_power_r ? seq_t'(1) : power_slow,
          scan: skip_power_r ? '0 : power_scan_set,
          hold: 1'b1
      };
  assign o_jrestart_valid = o_gen_valid && i_gen_ready;
  assign o_jrestart_oldest = oldest_r;
  assign o_jrestart_raise = round_valid && round_j > oldest_r ? round_j : oldest_r;
  assign o_jrestart_floor = seq_floor_r;

  // the floor is set before the hand-over record, the restart at the end of step 5
  assign floor_set = phase_r == PH_EMIT_JOURNAL && !emit_started_r && !anchor_emit_busy;
  assign o_seq_set_valid = floor_set || states_finish;

  // The floor also clears the scan window above the last page's S_low. The open superblocks are
  // scanned only after the hand-over, and a host slot beyond the window already fails the scan.
  always_ff @(posedge i_clk) begin
    if (phase_r == PH_META) begin
      anchor_seq_top_r <= anchor_seq_high + SEQ_W'(META_GROUP_SLOTS);
    end
    if (phase_r == PH_SEGMENTS) begin
      meta_seq_top_r <= meta_seq_high + 1'b1;
      window_top_r <= skip_power_r ? '0 : records_slow + (SEQ_W'(1) << WINDOW_W);
    end
    if (phase_r == PH_SPARES) begin
      seq_floor_r <= anchor_seq_top_r > meta_seq_top_r && anchor_seq_top_r > window_top_r ?
          anchor_seq_top_r : meta_seq_top_r > window_top_r ? meta_seq_top_r : window_top_r;
    end
  end

  // The anchor hand-over and the journal pages of step 4 take numbers from the floor on, so the
  // restart never lies below the counter.
  always_ff @(posedge i_clk) begin
    head_floor_r <= seq_floor_r > i_seq_head ? seq_floor_r : i_seq_head;
  end

  assign o_seq_set = floor_set ? seq_floor_r :
      skip_power_r || head_floor_r > power_seq_restart ? head_floor_r : power_seq_restart;

  assign o_hold_end_valid = phase_r == PH_STATES && !hold_ended_r;
  assign o_recount_valid = phase_r == PH_STATES && !recount_taken_r;

  // end of rebuild
  assign own_log_valid = phase_r == PH_FATAL || phase_r == PH_LOG && errors_r != '0;
  assign o_log_valid = power_log_valid || own_log_valid;
  assign o_log = power_log_valid ? power_log : '{
          code: phase_r == PH_FATAL ? LOG_FATAL : LOG_REBUILD_ERROR,
          source: SRC_REBUILD,
          info: '0,
          lba: phase_r == PH_FATAL ? lba_t'(0) : lba_t'(errors_r),
          ppa: '0
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done  <= 1'b0;
      o_fatal <= 1'b0;
    end else begin
      o_done  <= phase_r == PH_LOG && (!own_log_valid || i_log_ready && !power_log_valid);
      o_fatal <= phase_r == PH_FATAL && i_log_ready && !power_log_valid;
    end
  end

  // shared read port
  logic [RD_SOURCES-1:0] rd_queued_valid;
  logic [RD_SOURCES-1:0] rd_queued_ready;
  mem_rd_req_t rd_queued_req[RD_SOURCES];
  logic rd_mux_valid;
  logic rd_mux_ready;
  mem_rd_req_t rd_mux_req;

  // Every source queues its reads before the grant, because the sources' request logic and
  // address adders would otherwise run through the grant into the shared output stage.
  for (genvar source = 0; source < RD_SOURCES; source++) begin : g_rd_in
    mft_fifo #(
        .WIDTH($bits(mem_rd_req_t)),
        .DEPTH(2)
    ) u_rd_in (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(rd_valid[source]),
        .o_ready(rd_ready[source]),
        .i_data (rd_req[source]),
        .o_valid(rd_queued_valid[source]),
        .i_ready(rd_queued_ready[source]),
        .o_data (rd_queued_req[source]),
        .o_count(),
        .o_empty(),
        .o_full ()
    );
  end

  mft_prio_mux #(
      .N    (RD_SOURCES),
      .WIDTH($bits(mem_rd_req_t))
  ) u_rd_mux (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_queued_valid),
      .o_ready(rd_queued_ready),
      .i_data (rd_queued_req),
      .o_valid(rd_mux_valid),
      .i_ready(rd_mux_ready),
      .o_data (rd_mux_req)
  );

  // The read requests leave through a register stage, because the sources' address logic and the
  // grant would otherwise run on into the AXI manager's address register.
  mft_fifo #(
      .WIDTH($bits(mem_rd_req_t)),
      .DEPTH(2)
  ) u_rd_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_mux_valid),
      .o_ready(rd_mux_ready),
      .i_data (rd_mux_req),
      .o_valid(o_mem_rd_req_valid),
      .i_ready(i_mem_rd_req_ready),
      .o_data (o_mem_rd_req),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // read responses by tag
  assign rd_tag = i_mem_rd_rsp.tag;

  always_comb begin
    rd_rsp_valid = '0;
    if (i_mem_rd_rsp_valid) begin
      if (rd_tag[7:6] == 2'b00) begin
        rd_rsp_valid[RD_POWER] = 1'b1;
      end else if (rd_tag[7:6] == 2'b01) begin
        rd_rsp_valid[phase_chain?RD_META : states_phase?RD_STATES : RD_RECORDS] = 1'b1;
      end else if (rd_tag[7:5] == 3'b101) begin
        rd_rsp_valid[RD_LOAD] = 1'b1;
      end else begin
        rd_rsp_valid[RD_ANCHOR] = 1'b1;
      end
    end
  end

  // shared write port
  mft_prio_mux #(
      .N    (WR_SOURCES),
      .WIDTH($bits(mem_wr_req_t))
  ) u_wr_mux (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wr_valid),
      .o_ready(wr_ready),
      .i_data (wr_req),
      .o_valid(o_mem_wr_req_valid),
      .i_ready(i_mem_wr_req_ready),
      .o_data (o_mem_wr_req)
  );

  assign wr_tag = i_mem_wr_rsp.tag[MEM_TAG_W-1-:2];

  always_comb begin
    wr_rsp_valid = '0;
    if (i_mem_wr_rsp_valid) begin
      if (wr_tag == 2'b11) begin
        wr_rsp_valid[WR_REMAP] = 1'b1;
      end else if (wr_tag[1]) begin
        wr_rsp_valid[WR_LOAD] = 1'b1;
      end else if (wr_tag[0]) begin
        wr_rsp_valid[WR_META] = 1'b1;
      end else begin
        wr_rsp_valid[WR_POWER] = 1'b1;
      end
    end
  end

  // shared scheduler port, completions by context
  mft_prio_mux #(
      .N    (JOB_SOURCES),
      .WIDTH($bits(sched_job_t))
  ) u_job_mux (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(job_valid),
      .o_ready(job_ready),
      .i_data (job_req),
      .o_valid(o_job_valid),
      .i_ready(i_job_ready),
      .o_data (o_job)
  );

  assign done_ctx = i_done.ctx[SCHED_CTX_W-1-:2];

  always_comb begin
    job_done_valid = '0;
    if (i_done_valid) begin
      case (done_ctx)
        CTX_POWER:  job_done_valid[JOB_POWER] = 1'b1;
        CTX_LOAD:   job_done_valid[JOB_LOAD] = 1'b1;
        CTX_ANCHOR: job_done_valid[JOB_ANCHOR] = 1'b1;
        default:    job_done_valid[phase_chain ? JOB_META : JOB_RECORDS] = 1'b1;
      endcase
    end
  end

  assign o_done_ready = done_ctx == CTX_POWER ? power_done_ready : 1'b1;

  // step 1
  mft_rebuild_anchor u_anchor (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_start           (anchor_start),
      .o_done            (anchor_done),
      .o_found           (anchor_found),
      .o_number          (anchor_number),
      .o_block           (anchor_block),
      .o_oldest          (anchor_oldest),
      .o_seq_high        (anchor_seq_high),
      .i_emit            (anchor_emit),
      .i_emit_page       (phase_r == PH_EMIT_JOURNAL ? end_page_r : '0),
      .o_load_valid      (anchor_load_valid),
      .i_load_ready      (anchor_load_ready),
      .o_load            (anchor_load),
      .o_emit_busy       (anchor_emit_busy),
      .o_job_valid       (job_valid[JOB_ANCHOR]),
      .i_job_ready       (job_ready[JOB_ANCHOR]),
      .o_job             (job_req[JOB_ANCHOR]),
      .i_done_valid      (job_done_valid[JOB_ANCHOR]),
      .i_done            (i_done),
      .o_mem_rd_req_valid(rd_valid[RD_ANCHOR]),
      .i_mem_rd_req_ready(rd_ready[RD_ANCHOR]),
      .o_mem_rd_req      (rd_req[RD_ANCHOR]),
      .i_mem_rd_rsp_valid(rd_rsp_valid[RD_ANCHOR]),
      .i_mem_rd_rsp      (i_mem_rd_rsp)
  );

  // step 2
  mft_rebuild_meta u_meta (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_load_valid      (anchor_load_valid && phase_r == PH_EMIT_META),
      .o_load_ready      (meta_load_ready),
      .i_load            (anchor_load),
      .i_start           (meta_start),
      .i_oldest          (oldest_r),
      .o_done            (meta_done),
      .o_error           (meta_error),
      .o_lost            (meta_lost),
      .o_end_page        (meta_end_page),
      .o_seq_high        (meta_seq_high),
      .i_top_place       (chain_place_r),
      .o_top_valid       (top_valid),
      .o_top_page        (top_page),
      .o_ckpt_valid      (meta_ckpt_valid),
      .i_ckpt_ready      (meta_ckpt_ready),
      .o_ckpt_ppa        (meta_ckpt_ppa),
      .o_ckpt_tag        (meta_ckpt_tag),
      .o_ckpt_order      (meta_ckpt_order),
      .o_job_valid       (job_valid[JOB_META]),
      .i_job_ready       (job_ready[JOB_META]),
      .o_job             (job_req[JOB_META]),
      .i_done_valid      (job_done_valid[JOB_META]),
      .i_done            (i_done),
      .o_mem_rd_req_valid(rd_valid[RD_META]),
      .i_mem_rd_req_ready(rd_ready[RD_META]),
      .o_mem_rd_req      (rd_req[RD_META]),
      .i_mem_rd_rsp_valid(rd_rsp_valid[RD_META]),
      .i_mem_rd_rsp      (i_mem_rd_rsp),
      .o_mem_wr_req_valid(wr_valid[WR_META]),
      .i_mem_wr_req_ready(wr_ready[WR_META]),
      .o_mem_wr_req      (wr_req[WR_META]),
      .i_mem_wr_rsp_valid(wr_rsp_valid[WR_META]),
      .i_mem_wr_rsp      (i_mem_wr_rsp)
  );

  // step 3, record pass
  mft_rebuild_records u_records (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_start           (records_start),
      .i_first_page      (oldest_r),
      .i_end_page        (meta_end_page),
      .o_done            (records_done),
      .o_error           (records_error),
      .o_lost            (records_lost),
      .o_slow            (records_slow),
      .o_pair_valid      (pair_valid),
      .i_pair_ready      (pair_ready),
      .o_pair            (pair),
      .o_round_valid     (round_valid),
      .o_round_j         (round_j),
      .o_round_block     (round_block),
      .o_job_valid       (job_valid[JOB_RECORDS]),
      .i_job_ready       (job_ready[JOB_RECORDS]),
      .o_job             (job_req[JOB_RECORDS]),
      .i_done_valid      (job_done_valid[JOB_RECORDS]),
      .i_done            (i_done),
      .o_mem_rd_req_valid(rd_valid[RD_RECORDS]),
      .i_mem_rd_req_ready(rd_ready[RD_RECORDS]),
      .o_mem_rd_req      (rd_req[RD_RECORDS]),
      .i_mem_rd_rsp_valid(rd_rsp_valid[RD_RECORDS]),
      .i_mem_rd_rsp      (i_mem_rd_rsp)
  );

  // step 3, segment load
  mft_rebuild_load #(
      .SCAN_ENTRIES(SCAN_ENTRIES)
  ) u_load (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_clear           (load_clear),
      .i_start           (load_start),
      .i_pairs_done      (pairs_done),
      .o_done            (load_done),
      .o_error           (load_error),
      .o_lost            (load_lost),
      .i_slot_valid      (meta_ckpt_valid),
      .o_slot_ready      (meta_ckpt_ready),
      .i_slot_ppa        (meta_ckpt_ppa),
      .i_slot_tag        (meta_ckpt_tag),
      .i_slot_order      (meta_ckpt_order),
      .i_pair_valid      (pair_valid),
      .o_pair_ready      (pair_ready),
      .i_pair            (pair),
      .o_snap_valid      (snap_valid),
      .i_snap_ready      (snap_ready),
      .o_snap_sb         (snap_sb),
      .o_snap            (snap),
      .o_job_valid       (job_valid[JOB_LOAD]),
      .i_job_ready       (job_ready[JOB_LOAD]),
      .o_job             (job_req[JOB_LOAD]),
      .i_done_valid      (job_done_valid[JOB_LOAD]),
      .i_done            (i_done),
      .o_mem_rd_req_valid(rd_valid[RD_LOAD]),
      .i_mem_rd_req_ready(rd_ready[RD_LOAD]),
      .o_mem_rd_req      (rd_req[RD_LOAD]),
      .i_mem_rd_rsp_valid(rd_rsp_valid[RD_LOAD]),
      .i_mem_rd_rsp      (i_mem_rd_rsp),
      .o_mem_wr_req_valid(wr_valid[WR_LOAD]),
      .i_mem_wr_req_ready(wr_ready[WR_LOAD]),
      .o_mem_wr_req      (wr_req[WR_LOAD]),
      .i_mem_wr_rsp_valid(wr_rsp_valid[WR_LOAD]),
      .i_mem_wr_rsp      (i_mem_wr_rsp)
  );

  // steps 4 to 6
  mft_rebuild_power #(
      .SCAN_ENTRIES(SCAN_ENTRIES),
      .SCAN_DEPTH  (SCAN_DEPTH),
      .ORDER_DEPTH (ORDER_DEPTH)
  ) u_power (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_start           (power_start),
      .i_first_page      (oldest_r),
      .i_end_page        (end_page_r),
      .o_recovered       (power_recovered),
      .o_replayed        (power_replayed),
      .o_slow            (power_slow),
      .o_scan_set        (power_scan_set),
      .i_records_open    (records_open_r),
      .o_scanned         (power_scanned),
      .i_order_go        (order_go),
      .o_done            (power_done),
      .o_error           (power_error),
      .o_lost            (power_lost),
      .o_seq_restart     (power_seq_restart),
      .o_mem_rd_req_valid(rd_valid[RD_POWER]),
      .i_mem_rd_req_ready(rd_ready[RD_POWER]),
      .o_mem_rd_req      (rd_req[RD_POWER]),
      .i_mem_rd_rsp_valid(rd_rsp_valid[RD_POWER]),
      .i_mem_rd_rsp      (i_mem_rd_rsp),
      .o_mem_wr_req_valid(wr_valid[WR_POWER]),
      .i_mem_wr_req_ready(wr_ready[WR_POWER]),
      .o_mem_wr_req      (wr_req[WR_POWER]),
      .i_mem_wr_rsp_valid(wr_rsp_valid[WR_POWER]),
      .i_mem_wr_rsp      (i_mem_wr_rsp),
      .o_job_valid       (job_valid[JOB_POWER]),
      .i_job_ready       (job_ready[JOB_POWER]),
      .o_job             (job_req[JOB_POWER]),
      .i_done_valid      (job_done_valid[JOB_POWER]),
      .o_done_ready      (power_done_ready),
      .i_done            (i_done),
      .o_xreq_valid      (o_xreq_valid),
      .i_xreq_ready      (i_xreq_ready),
      .o_xreq            (o_xreq),
      .i_xrsp_valid      (i_xrsp_valid && o_xlate_owned),
      .o_event_valid     (event_valid),
      .i_event_ready     (event_ready),
      .o_event           (event_word),
      .o_event_base      (event_base),
      .o_log_valid       (power_log_valid),
      .i_log_ready       (i_log_ready),
      .o_log             (power_log)
  );

  assign o_xlate_owned = phase_r == PH_POWER;

  // step 4, remap records
  mft_rebuild_remap_replay #(
      .SPARE_SLOTS(SPARE_SLOTS)
  ) u_remap_replay (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_start           (anchor_start),
      .o_busy            (remap_busy),
      .o_error           (remap_error),
      .i_record_valid    (events_open && event_valid && event_remap),
      .o_record_ready    (remap_record_ready),
      .i_record          (event_word),
      .o_mem_wr_req_valid(wr_valid[WR_REMAP]),
      .i_mem_wr_req_ready(wr_ready[WR_REMAP]),
      .o_mem_wr_req      (wr_req[WR_REMAP]),
      .i_mem_wr_rsp_valid(wr_rsp_valid[WR_REMAP]),
      .i_mem_wr_rsp      (i_mem_wr_rsp),
      .o_spare_wr_valid  (o_spare_wr_valid),
      .o_spare_wr_plane  (o_spare_wr_plane),
      .o_spare_wr_index  (o_spare_wr_index),
      .o_spare_wr_used   (o_spare_wr_used),
      .o_spare_wr_sb     (o_spare_wr_sb)
  );

  // The spare map is empty after reset and is filled from the loaded remap and then from the
  // replayed records, so the error handler takes no spare until replay has ended.
  assign o_spare_hold = phase_r != PH_IDLE && phase_r != PH_FATAL && !finish_given_r;

  // step 7, superblock states
  mft_rebuild_states u_states (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_start           (states_start),
      .o_cleared         (states_cleared),
      .i_count           (power_replayed),
      .i_finish          (states_finish),
      .o_busy            (states_busy),
      .o_error           (states_error),
      .i_snap_valid      (snap_valid),
      .o_snap_ready      (snap_ready),
      .i_snap_sb         (snap_sb),
      .i_snap            (snap),
      .i_event_valid     (states_event_valid),
      .o_event_ready     (states_event_ready),
      .i_event           (states_event),
      .i_event_base      (states_event_base),
      .i_event_chain     (chain_event),
      .o_mem_rd_req_valid(rd_valid[RD_STATES]),
      .i_mem_rd_req_ready(rd_ready[RD_STATES]),
      .o_mem_rd_req      (rd_req[RD_STATES]),
      .i_mem_rd_rsp_valid(rd_rsp_valid[RD_STATES]),
      .i_mem_rd_rsp      (i_mem_rd_rsp),
      .o_restore_valid   (o_restore_valid),
      .i_restore_ready   (i_restore_ready),
      .o_restore         (o_restore)
  );

  logic unused_signals;
  assign unused_signals = ^{anchor_number, anchor_block, states_cleared, i_done_valid};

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
  a_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      o_job
  ));
  a_log_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_log_valid && !i_log_ready |=> o_log_valid && $stable(
      o_log
  ));
  a_gen_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gen_valid && !i_gen_ready |=> o_gen_valid && $stable(
      o_gen
  ));
  a_read_tag_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_rd_rsp_valid && rd_tag[7] && rd_tag[7:5] != 3'b101 |-> rd_tag[7:5] == 3'b100
      || rd_tag == 8'hC0);
  a_completion_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> phase_r != PH_IDLE && phase_r != PH_FATAL);
  a_events_while_collecting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_valid |-> !finish_given_r);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> phase_r == PH_IDLE);
  a_remap_before_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) remap_busy |-> !finish_given_r);
  a_anchor_gen_after_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_anchor_gen_done |-> phase_r == PH_ANCHOR_WAIT);
  a_round_in_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r == PH_ANCHOR_GEN |-> !before_round_r);
  a_raise_not_past_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_jrestart_valid |-> o_jrestart_raise >= o_jrestart_oldest && o_jrestart_raise <= end_page_r);
  a_no_scan_log_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r == PH_LOG |=> !$rose(
      power_log_valid
  ));

endmodule
