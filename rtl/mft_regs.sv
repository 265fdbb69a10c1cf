module mft_regs
  import mft_pkg::*;
#(
    parameter bit HOT_COLD = 1'b1,
    parameter bit READ_DISTURB = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // axi4-lite subordinate
    input  logic                     i_axil_awvalid,
    output logic                     o_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic                     i_axil_wvalid,
    output logic                     o_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] i_axil_wstrb,
    output logic                     o_axil_bvalid,
    input  logic                     i_axil_bready,
    output logic [              1:0] o_axil_bresp,
    input  logic                     i_axil_arvalid,
    output logic                     o_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] i_axil_araddr,
    output logic                     o_axil_rvalid,
    input  logic                     i_axil_rready,
    output logic [  AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [              1:0] o_axil_rresp,
    output logic                     o_irq,

    // block control
    output mft_cfg_t   o_cfg,
    output blk_state_e o_state,
    output logic       o_running,
    output logic       o_format_start,
    input  logic       i_format_done,
    output logic       o_rebuild_start,
    input  logic       i_rebuild_done,
    input  logic       i_fatal,
    input  logic       i_recount_busy,

    // superblock table readout
    output sb_t         o_sb_select,
    input  logic [16:0] i_sb_valid,
    input  logic [19:0] i_sb_erases,
    input  logic [2:0]  i_sb_state,
    input  logic [1:0]  i_sb_stream,

    // events and error log
    input  mft_events_t                       i_events,
    input  logic        [NUM_LOG_SOURCES-1:0] i_log_valid,
    output logic        [NUM_LOG_SOURCES-1:0] o_log_ready,
    input  log_entry_t  [NUM_LOG_SOURCES-1:0] i_log
);

  localparam int WORD_W = AXIL_ADDR_W - 2;
  localparam int LOG_DEPTH = 32;
  localparam int LOG_PTR_W = $clog2(LOG_DEPTH);
  localparam int LOG_COUNT_W = LOG_PTR_W + 1;
  localparam int NUM_COUNTERS = NUM_EVENTS + 2;
  localparam int SOURCE_COUNT_W = $clog2(NUM_LOG_SOURCES + 1);

  // word addresses
  localparam logic [WORD_W-1:0] A_ID = 10'h000;
  localparam logic [WORD_W-1:0] A_VERSION = 10'h001;
  localparam logic [WORD_W-1:0] A_CONTROL = 10'h002;
  localparam logic [WORD_W-1:0] A_STATUS = 10'h003;
  localparam logic [WORD_W-1:0] A_EPOCH = 10'h004;
  localparam logic [WORD_W-1:0] A_IRQ_STATUS = 10'h005;
  localparam logic [WORD_W-1:0] A_IRQ_ENABLE = 10'h006;
  localparam logic [WORD_W-1:0] A_GEO_CHANNELS = 10'h008;
  localparam logic [WORD_W-1:0] A_GEO_DIES = 10'h009;
  localparam logic [WORD_W-1:0] A_GEO_SUPERBLOCKS = 10'h00A;
  localparam logic [WORD_W-1:0] A_GEO_SPARES = 10'h00B;
  localparam logic [WORD_W-1:0] A_GEO_PAGES = 10'h00C;
  localparam logic [WORD_W-1:0] A_MAX_LBA = 10'h00D;
  localparam logic [WORD_W-1:0] A_REGION_BASE_LO = 10'h010;
  localparam logic [WORD_W-1:0] A_REGION_BASE_HI = 10'h011;
  localparam logic [WORD_W-1:0] A_REGION_HANDLE_BASE = 10'h012;
  localparam logic [WORD_W-1:0] A_TABLE_PAGE = 10'h013;
  localparam logic [WORD_W-1:0] A_SUMMARY_PAGE = 10'h014;
  localparam logic [WORD_W-1:0] A_JOURNAL_PAGE = 10'h015;
  localparam logic [WORD_W-1:0] A_REBUILD_PAGE = 10'h016;
  localparam logic [WORD_W-1:0] A_REMAP_PAGE = 10'h017;
  localparam logic [WORD_W-1:0] A_SB_SELECT = 10'h018;
  localparam logic [WORD_W-1:0] A_SB_VALID = 10'h019;
  localparam logic [WORD_W-1:0] A_SB_ERASES = 10'h01A;
  localparam logic [WORD_W-1:0] A_SB_STATE = 10'h01B;
  localparam logic [WORD_W-1:0] A_GC_PAGE = 10'h01C;
  localparam logic [WORD_W-1:0] A_WEAR_PAGE = 10'h01D;
  localparam logic [WORD_W-1:0] A_GC_POLICY = 10'h020;
  localparam logic [WORD_W-1:0] A_GC_START = 10'h021;
  localparam logic [WORD_W-1:0] A_RESERVE = 10'h022;
  localparam logic [WORD_W-1:0] A_PAD_IDLE = 10'h023;
  localparam logic [WORD_W-1:0] A_HOT_WINDOW_LO = 10'h024;
  localparam logic [WORD_W-1:0] A_HOT_WINDOW_HI = 10'h025;
  localparam logic [WORD_W-1:0] A_WL_SPREAD = 10'h026;
  localparam logic [WORD_W-1:0] A_REFRESH_BUCKET = 10'h027;
  localparam logic [WORD_W-1:0] A_RD_LIMIT = 10'h028;
  localparam logic [WORD_W-1:0] A_CKPT_INTERVAL = 10'h029;
  localparam logic [WORD_W-1:0] A_AGE_LIMIT = 10'h02A;
  localparam logic [WORD_W-1:0] A_MAINT_SHARE = 10'h02B;
  localparam logic [WORD_W-1:0] A_COUNTERS = 10'h040;
  localparam logic [WORD_W-1:0] A_LOG_COUNT = 10'h080;
  localparam logic [WORD_W-1:0] A_LOG_HEAD0 = 10'h081;
  localparam logic [WORD_W-1:0] A_LOG_HEAD1 = 10'h082;
  localparam logic [WORD_W-1:0] A_LOG_HEAD2 = 10'h083;
  localparam logic [WORD_W-1:0] A_LOG_POP = 10'h084;

  localparam logic [31:0] ID_VALUE = 32'h4D46_544C;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // irq status bits
  localparam int IRQ_LOG = 0;
  localparam int IRQ_FORMAT = 1;
  localparam int IRQ_REBUILD = 2;
  localparam int IRQ_FATAL = 3;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  function automatic logic is_locked_reg(input logic [WORD_W-1:0] word);
    return word == A_EPOCH || (word >= A_GEO_CHANNELS && word <= A_MAX_LBA)
        || (word >= A_REGION_BASE_LO && word <= A_REMAP_PAGE) || word == A_GC_PAGE
        || word == A_WEAR_PAGE;
  endfunction

  // register state
  blk_state_e state_r;
  logic enable_r;
  logic format_done_r;
  logic rebuild_done_r;
  logic fatal_r;
  logic [3:1] irq_sticky_r;
  logic [3:0] irq_enable_r;
  logic irq_r;
  logic [3:0] irq_status;
  logic [EPOCH_W-1:0] epoch_r;
  logic [4:0] channels_r;
  logic [3:0] dies_r;
  logic [10:0] superblocks_r;
  logic [9:0] spares_r;
  logic [10:0] pages_r;
  logic [31:0] max_lba_r;
  logic [31:12] region_lo_r;
  logic [7:0] region_hi_r;
  logic [31:0] handle_base_r;
  logic [31:0] table_page_r;
  logic [31:0] summary_page_r;
  logic [31:0] journal_page_r;
  logic [31:0] rebuild_page_r;
  sb_t sb_select_r;
  logic [31:0] remap_page_r;
  logic [31:0] gc_page_r;
  logic [31:0] wear_page_r;
  logic gc_policy_r;
  logic [10:0] gc_start_r;
  logic [10:0] reserve_r;
  logic [31:0] pad_idle_r;
  logic [31:0] hot_lo_r;
  logic [15:0] hot_hi_r;
  logic [15:0] wl_spread_r;
  logic [2:0] refresh_bucket_r;
  logic [31:0] rd_limit_r;
  logic [15:0] ckpt_interval_r;
  logic [31:0] age_limit_r;
  logic [7:0] maint_share_r;

  // write channel
  logic write;
  logic [WORD_W-1:0] wr_word;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic locked;
  logic start_format;
  logic start_rebuild;
  logic start_request;
  logic write_error;
  logic reg_write;
  logic [31:0] wr_old;
  logic [31:0] merged;
  logic [1:0][WORD_W-1:0] view_word;
  logic [1:0][31:0] view_value;
  logic bvalid_r;
  logic [1:0] bresp_r;

  // read channel
  logic read;
  logic [WORD_W-1:0] rd_word;
  logic rvalid_r;
  logic [31:0] rdata_r;
  logic [31:0] rd_value;

  // counters
  logic [NUM_COUNTERS-1:0][63:0] counter_r;
  logic [NUM_COUNTERS-1:0][31:0] high_latch_r;
  logic [NUM_COUNTERS-1:0][SOURCE_COUNT_W-1:0] counter_inc;
  logic [NUM_COUNTERS-1:0][SOURCE_COUNT_W-1:0] counter_inc_r;
  logic [$clog2(NUM_COUNTERS)-1:0] rd_counter;
  logic rd_counter_hit;

  // error log
  logic [NUM_LOG_SOURCES-1:0] log_valid_r;
  log_entry_t [NUM_LOG_SOURCES-1:0] log_r;
  log_entry_t log_mem_r[LOG_DEPTH];
  logic [LOG_PTR_W-1:0] log_wr_ptr_r;
  logic [LOG_PTR_W-1:0] log_rd_ptr_r;
  logic [LOG_COUNT_W-1:0] log_count_r;
  logic [LOG_COUNT_W-1:0] log_room;
  logic [NUM_LOG_SOURCES-1:0][SOURCE_COUNT_W-1:0] log_rank;
  logic [NUM_LOG_SOURCES-1:0] log_store;
  logic [SOURCE_COUNT_W-1:0] log_offered;
  logic [SOURCE_COUNT_W-1:0] log_stored;
  logic log_pop;
  log_entry_t log_head;

  // axi4-lite handshakes; a transfer in the first cycle after reset is taken
  assign o_axil_awready = i_rst_n && i_axil_awvalid && i_axil_wvalid && !bvalid_r;
  assign o_axil_wready = o_axil_awready;
  assign o_axil_arready = i_rst_n && !rvalid_r;
  assign write = o_axil_awready;
  assign read = i_axil_arvalid && o_axil_arready;
  assign wr_word = i_axil_awaddr[AXIL_ADDR_W-1:2];
  assign rd_word = i_axil_araddr[AXIL_ADDR_W-1:2];
  assign wdata = i_axil_wdata;
  assign wstrb = i_axil_wstrb;

  // write decode
  assign locked = enable_r || state_r == BLK_FORMATTING || state_r == BLK_REBUILDING;
  assign start_format = write && wr_word == A_CONTROL && wstrb[0] && wdata[1];
  assign start_rebuild = write && wr_word == A_CONTROL && wstrb[0] && wdata[2];
  assign start_request = start_format || start_rebuild;
  assign write_error = (write && locked && is_locked_reg(
      wr_word
  )) || (start_request && (state_r != BLK_IDLE || (start_format && start_rebuild)));
  assign reg_write = write && !write_error;
  assign o_format_start = start_format && !write_error;
  assign o_rebuild_start = start_rebuild && !write_error;
  assign log_pop = write && wr_word == A_LOG_POP && log_count_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
      bresp_r  <= AXI_RESP_OKAY;
    end else if (write) begin
      bvalid_r <= 1'b1;
      bresp_r  <= write_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end else if (i_axil_bready) begin
      bvalid_r <= 1'b0;
    end
  end

  assign o_axil_bvalid = bvalid_r;
  assign o_axil_bresp  = bresp_r;

  // control and configuration registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r         <= 1'b0;
      irq_enable_r     <= '0;
      epoch_r          <= '0;
      channels_r       <= 5'd16;
      dies_r           <= 4'd8;
      superblocks_r    <= 11'd1000;
      spares_r         <= 10'd24;
      pages_r          <= 11'd1536;
      max_lba_r        <= '0;
      region_lo_r      <= '0;
      region_hi_r      <= '0;
      handle_base_r    <= '0;
      table_page_r     <= '0;
      summary_page_r   <= '0;
      journal_page_r   <= '0;
      rebuild_page_r   <= '0;
      sb_select_r      <= '0;
      remap_page_r     <= '0;
      gc_page_r        <= '0;
      wear_page_r      <= '0;
      gc_policy_r      <= 1'b0;
      gc_start_r       <= 11'd8;
      reserve_r        <= 11'd4;
      pad_idle_r       <= 32'd4096;
      hot_lo_r         <= HOT_COLD ? 32'h0001_0000 : 32'd0;
      hot_hi_r         <= '0;
      wl_spread_r      <= 16'd1000;
      refresh_bucket_r <= 3'd6;
      rd_limit_r       <= READ_DISTURB ? 32'd100000 : 32'd0;
      ckpt_interval_r  <= 16'd64;
      age_limit_r      <= 32'd65536;
      maint_share_r    <= 8'd64;
    end else if (reg_write) begin
      case (wr_word)
        A_CONTROL: enable_r <= wstrb[0] ? wdata[0] : enable_r;
        A_EPOCH: epoch_r <= merged[EPOCH_W-1:0];
        A_IRQ_ENABLE: irq_enable_r <= merged[3:0];
        A_GEO_CHANNELS: channels_r <= merged[4:0];
        A_GEO_DIES: dies_r <= merged[3:0];
        A_GEO_SUPERBLOCKS: superblocks_r <= merged[10:0];
        A_GEO_SPARES: spares_r <= merged[9:0];
        A_GEO_PAGES: pages_r <= merged[10:0];
        A_MAX_LBA: max_lba_r <= merged;
        A_REGION_BASE_LO: region_lo_r <= merged[31:12];
        A_REGION_BASE_HI: region_hi_r <= merged[7:0];
        A_REGION_HANDLE_BASE: handle_base_r <= merged;
        A_TABLE_PAGE: table_page_r <= merged;
        A_SUMMARY_PAGE: summary_page_r <= merged;
        A_JOURNAL_PAGE: journal_page_r <= merged;
        A_REBUILD_PAGE: rebuild_page_r <= merged;
        A_SB_SELECT: sb_select_r <= merged[SB_W-1:0];
        A_REMAP_PAGE: remap_page_r <= merged;
        A_GC_PAGE: gc_page_r <= merged;
        A_WEAR_PAGE: if (READ_DISTURB) wear_page_r <= merged;
        A_GC_POLICY: gc_policy_r <= wstrb[0] ? wdata[0] : gc_policy_r;
        A_GC_START: gc_start_r <= merged[10:0];
        A_RESERVE: reserve_r <= merged[10:0];
        A_PAD_IDLE: pad_idle_r <= merged;
        A_HOT_WINDOW_LO: if (HOT_COLD) hot_lo_r <= merged;
        A_HOT_WINDOW_HI: if (HOT_COLD) hot_hi_r <= merged[15:0];
        A_WL_SPREAD: wl_spread_r <= merged[15:0];
        A_REFRESH_BUCKET: refresh_bucket_r <= merged[2:0];
        A_RD_LIMIT: if (READ_DISTURB) rd_limit_r <= merged;
        A_CKPT_INTERVAL: ckpt_interval_r <= merged[15:0];
        A_AGE_LIMIT: age_limit_r <= merged;
        A_MAINT_SHARE: maint_share_r <= merged[7:0];
        default: ;
      endcase
    end
  end

  // block state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= BLK_IDLE;
      format_done_r  <= 1'b0;
      rebuild_done_r <= 1'b0;
      fatal_r        <= 1'b0;
    end else begin
      case (state_r)
        BLK_IDLE: begin
          if (o_format_start) begin
            state_r <= BLK_FORMATTING;
          end else if (o_rebuild_start) begin
            state_r <= BLK_REBUILDING;
          end
        end
        BLK_FORMATTING: begin
          if (i_format_done) begin
            state_r <= BLK_READY;
            format_done_r <= 1'b1;
          end
        end
        BLK_REBUILDING: begin
          if (i_rebuild_done) begin
            state_r <= BLK_READY;
            rebuild_done_r <= 1'b1;
          end
        end
        BLK_READY: begin
          if (enable_r) begin
            state_r <= BLK_RUNNING;
          end
        end
        BLK_RUNNING: begin
          if (!enable_r) begin
            state_r <= BLK_READY;
          end
        end
        default: ;
      endcase
      if (i_fatal) begin
        state_r <= BLK_FAILED;
        fatal_r <= 1'b1;
      end
    end
  end

  assign o_state   = state_r;
  assign o_running = state_r == BLK_RUNNING;

  // interrupt
  always_comb begin
    irq_status = {irq_sticky_r, 1'b0};
    irq_status[IRQ_LOG] = log_count_r != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_sticky_r <= '0;
      irq_r <= 1'b0;
    end else begin
      for (int b = IRQ_FORMAT; b <= IRQ_FATAL; b++) begin
        if (reg_write && wr_word == A_IRQ_STATUS && wstrb[0] && wdata[b]) begin
          irq_sticky_r[b] <= 1'b0;
        end
      end
      if (state_r == BLK_FORMATTING && i_format_done && !i_fatal) begin
        irq_sticky_r[IRQ_FORMAT] <= 1'b1;
      end
      if (state_r == BLK_REBUILDING && i_rebuild_done && !i_fatal) begin
        irq_sticky_r[IRQ_REBUILD] <= 1'b1;
      end
      if (i_fatal) begin
        irq_sticky_r[IRQ_FATAL] <= 1'b1;
      end
      irq_r <= (irq_status & irq_enable_r) != '0;
    end
  end

  assign o_irq = irq_r;

  // configuration out
  always_comb begin
    o_cfg = '0;
    o_cfg.epoch = epoch_r;
    o_cfg.channels = channels_r;
    o_cfg.dies = dies_r;
    o_cfg.superblocks = superblocks_r;
    o_cfg.spares = spares_r;
    o_cfg.pages = pages_r;
    o_cfg.max_lba = max_lba_r;
    o_cfg.region_base = {region_hi_r, region_lo_r, 12'd0};
    o_cfg.region_handle_base = handle_base_r;
    o_cfg.table_page = table_page_r;
    o_cfg.summary_page = summary_page_r;
    o_cfg.journal_page = journal_page_r;
    o_cfg.rebuild_page = rebuild_page_r;
    o_cfg.remap_page = remap_page_r;
    o_cfg.gc_page = gc_page_r;
    o_cfg.gc_policy = gc_policy_r;
    o_cfg.gc_start = gc_start_r;
    o_cfg.reserve = reserve_r;
    o_cfg.pad_idle = pad_idle_r;
    o_cfg.hot_window = {hot_hi_r, hot_lo_r};
    o_cfg.wl_spread = wl_spread_r;
    o_cfg.refresh_bucket = refresh_bucket_r;
    o_cfg.rd_limit = rd_limit_r;
    o_cfg.ckpt_interval = ckpt_interval_r;
    o_cfg.age_limit = age_limit_r;
    o_cfg.maint_share = maint_share_r;
    o_cfg.wear_page = wear_page_r;
  end

  // counters
  always_comb begin
    counter_inc = '0;
    counter_inc[0] = SOURCE_COUNT_W'(i_events.host_slot);
    counter_inc[1] = SOURCE_COUNT_W'(i_events.reloc_slot);
    counter_inc[2] = SOURCE_COUNT_W'(i_events.pad_slot);
    counter_inc[3] = SOURCE_COUNT_W'(i_events.meta_slot);
    counter_inc[4] = SOURCE_COUNT_W'(i_events.erase);
    counter_inc[5] = SOURCE_COUNT_W'(i_events.cmd_error);
    counter_inc[6] = SOURCE_COUNT_W'(i_events.dropped_cpl);
    counter_inc[7] = SOURCE_COUNT_W'(i_events.dropped_axi);
    counter_inc[8] = log_offered;
    counter_inc[9] = log_offered - log_stored;
  end

  // The increments come from logic deep inside the units and from the log's room, so they are
  // registered before the 64-bit adds.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counter_inc_r <= '0;
    end else begin
      counter_inc_r <= counter_inc;
    end
  end

  assign rd_counter = rd_word[$clog2(NUM_COUNTERS):1] - A_COUNTERS[$clog2(NUM_COUNTERS):1];
  assign rd_counter_hit = rd_word >= A_COUNTERS && rd_word < A_COUNTERS + WORD_W'(2 * NUM_COUNTERS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counter_r    <= '0;
      high_latch_r <= '0;
    end else begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        counter_r[i] <= counter_r[i] + 64'(counter_inc_r[i]);
      end
      if (read && rd_counter_hit && !rd_word[0]) begin
        high_latch_r[rd_counter] <= counter_r[rd_counter][63:32];
      end
    end
  end

  // error log: every source port is always ready, and entries beyond the free room are lost
  assign o_log_ready = {NUM_LOG_SOURCES{i_rst_n}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r <= '0;
    end else begin
      log_valid_r <= i_log_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_LOG_SOURCES; s++) begin
      if (i_log_valid[s]) begin
        log_r[s] <= i_log[s];
      end
    end
  end

  assign log_room = LOG_COUNT_W'(LOG_DEPTH) - log_count_r;

  always_comb begin
    logic [SOURCE_COUNT_W-1:0] rank;
    rank = '0;
    log_stored = '0;
    for (int s = 0; s < NUM_LOG_SOURCES; s++) begin
      log_rank[s] = rank;
      log_store[s] = log_valid_r[s] && (LOG_COUNT_W'(rank) < log_room);
      rank = rank + SOURCE_COUNT_W'(log_valid_r[s]);
      log_stored = log_stored + SOURCE_COUNT_W'(log_store[s]);
    end
    log_offered = rank;
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_LOG_SOURCES; s++) begin
      if (log_store[s]) begin
        log_mem_r[log_wr_ptr_r+LOG_PTR_W'(log_rank[s])] <= log_r[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_wr_ptr_r <= '0;
      log_rd_ptr_r <= '0;
      log_count_r  <= '0;
    end else begin
      log_wr_ptr_r <= log_wr_ptr_r + LOG_PTR_W'(log_stored);
      log_rd_ptr_r <= log_rd_ptr_r + LOG_PTR_W'(log_pop);
      log_count_r  <= log_count_r + LOG_COUNT_W'(log_stored) - LOG_COUNT_W'(log_pop);
    end
  end

  assign o_sb_select = sb_select_r;

  assign log_head  = (log_count_r != '0) ? log_mem_r[log_rd_ptr_r] : '0;

  // register view, port 0 for reads and port 1 for the old value under a write
  assign view_word = {wr_word, rd_word};

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      view_value[p] = '0;
      case (view_word[p])
        A_ID: view_value[p] = ID_VALUE;
        A_VERSION: view_value[p] = VERSION_VALUE;
        A_CONTROL: view_value[p] = 32'(enable_r);
        A_STATUS:
        view_value[p] = 32'({i_recount_busy, fatal_r, rebuild_done_r, format_done_r, state_r});
        A_EPOCH: view_value[p] = 32'(epoch_r);
        A_IRQ_STATUS: view_value[p] = 32'(irq_status);
        A_IRQ_ENABLE: view_value[p] = 32'(irq_enable_r);
        A_GEO_CHANNELS: view_value[p] = 32'(channels_r);
        A_GEO_DIES: view_value[p] = 32'(dies_r);
        A_GEO_SUPERBLOCKS: view_value[p] = 32'(superblocks_r);
        A_GEO_SPARES: view_value[p] = 32'(spares_r);
        A_GEO_PAGES: view_value[p] = 32'(pages_r);
        A_MAX_LBA: view_value[p] = max_lba_r;
        A_REGION_BASE_LO: view_value[p] = {region_lo_r, 12'd0};
        A_REGION_BASE_HI: view_value[p] = 32'(region_hi_r);
        A_REGION_HANDLE_BASE: view_value[p] = handle_base_r;
        A_TABLE_PAGE: view_value[p] = table_page_r;
        A_SUMMARY_PAGE: view_value[p] = summary_page_r;
        A_JOURNAL_PAGE: view_value[p] = journal_page_r;
        A_REBUILD_PAGE: view_value[p] = rebuild_page_r;
        A_SB_SELECT: view_value[p] = 32'(sb_select_r);
        A_SB_VALID: view_value[p] = 32'(i_sb_valid);
        A_SB_ERASES: view_value[p] = 32'(i_sb_erases);
        A_SB_STATE: view_value[p] = 32'({i_sb_stream, 1'b0, i_sb_state});
        A_REMAP_PAGE: view_value[p] = remap_page_r;
        A_GC_PAGE: view_value[p] = gc_page_r;
        A_WEAR_PAGE: view_value[p] = wear_page_r;
        A_GC_POLICY: view_value[p] = 32'(gc_policy_r);
        A_GC_START: view_value[p] = 32'(gc_start_r);
        A_RESERVE: view_value[p] = 32'(reserve_r);
        A_PAD_IDLE: view_value[p] = pad_idle_r;
        A_HOT_WINDOW_LO: view_value[p] = hot_lo_r;
        A_HOT_WINDOW_HI: view_value[p] = 32'(hot_hi_r);
        A_WL_SPREAD: view_value[p] = 32'(wl_spread_r);
        A_REFRESH_BUCKET: view_value[p] = 32'(refresh_bucket_r);
        A_RD_LIMIT: view_value[p] = rd_limit_r;
        A_CKPT_INTERVAL: view_value[p] = 32'(ckpt_interval_r);
        A_AGE_LIMIT: view_value[p] = age_limit_r;
        A_MAINT_SHARE: view_value[p] = 32'(maint_share_r);
        A_LOG_COUNT: view_value[p] = 32'(log_count_r);
        A_LOG_HEAD0: view_value[p] = {log_head.info, log_head.source, log_head.code};
        A_LOG_HEAD1: view_value[p] = log_head.lba;
        A_LOG_HEAD2: view_value[p] = log_head.ppa;
        default: ;
      endcase
    end
    if (rd_counter_hit) begin
      view_value[0] = rd_word[0] ? high_latch_r[rd_counter] : counter_r[rd_counter][31:0];
    end
  end

  assign rd_value = view_value[0];
  assign wr_old   = view_value[1];
  assign merged   = merge(wr_old, wdata, wstrb);


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= 1'b0;
      rdata_r  <= '0;
    end else if (read) begin
      rvalid_r <= 1'b1;
      rdata_r  <= rd_value;
    end else if (i_axil_rready) begin
      rvalid_r <= 1'b0;
    end
  end

  assign o_axil_rvalid = rvalid_r;
  assign o_axil_rdata  = rdata_r;
  assign o_axil_rresp  = AXI_RESP_OKAY;

  // checks
  a_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ));
  a_r_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      o_axil_rdata
  ));
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_awvalid && !o_axil_awready |=> i_axil_awvalid && $stable(
      i_axil_awaddr
  ));
  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_wvalid && !o_axil_wready |=> i_axil_wvalid && $stable(
      i_axil_wdata
  ));
  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_arvalid && !o_axil_arready |=> i_axil_arvalid && $stable(
      i_axil_araddr
  ));
  a_log_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_count_r <= LOG_COUNT_W'(LOG_DEPTH));
  a_log_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) LOG_COUNT_W'(log_stored) <= log_room);
  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_format_start && o_rebuild_start));
  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r <= BLK_FAILED);
  a_format_done_when_formatting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_format_done |-> state_r == BLK_FORMATTING);
  a_rebuild_done_when_rebuilding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rebuild_done |-> state_r == BLK_REBUILDING);

endmodule
