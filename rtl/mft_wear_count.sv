module mft_wear_count
  import mft_pkg::*;
#(
    parameter  int unsigned RD_LINES   = 16,
    parameter  int unsigned WB_SLOTS   = 4,
    parameter  int unsigned FILL_SLOTS = 8,
    parameter  int unsigned MARK_W     = SB_W,
    localparam int unsigned PLANE_ID_W = DIE_ID_W + PLANE_W
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // read and erase completions
    input  logic                  i_event_valid,
    output logic                  o_event_ready,
    input  logic                  i_event_erase,
    input  logic [PLANE_ID_W-1:0] i_event_plane,
    input  logic [   BLOCK_W-1:0] i_event_block,
    input  logic                  i_event_sb_ok,
    input  logic [    MARK_W-1:0] i_event_sb,

    // superblocks past the read limit
    output logic              o_mark_valid,
    input  logic              i_mark_ready,
    output logic [MARK_W-1:0] o_mark_sb,

    // memory client MR_WEAR and MW_WEAR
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

    // error log
    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log
);

  localparam int unsigned WORDS = AXI_DATA_W / 32;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned BEAT_W = PLANE_ID_W + BLOCK_W - WORD_W;
  localparam int unsigned LINE_W = $clog2(RD_LINES);
  localparam int unsigned SLOT_IDX_W = $clog2(WB_SLOTS);
  localparam int unsigned FILL_COUNT_W = $clog2(FILL_SLOTS + 1);
  localparam int unsigned BEAT_SHIFT = $clog2(AXI_DATA_W / 8);

  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [WORDS-1:0][31:0] line_data_t;

  typedef struct packed {
    logic [LINE_W-1:0] line;
    logic [1:0]        resp;
    line_data_t        data;
  } fill_t;

  // counter area base, static while the block runs
  logic [AXI_ADDR_W-1:0] base_r;

  always_ff @(posedge i_clk) begin
    base_r <= i_cfg.region_base + AXI_ADDR_W'({i_cfg.wear_page, 12'd0});
  end

  function automatic logic [AXI_ADDR_W-1:0] beat_addr(input logic [AXI_ADDR_W-1:0] base,
                                                      input beat_t beat);
    return base + AXI_ADDR_W'({beat, BEAT_SHIFT'(0)});
  endfunction

  // lines
  logic [RD_LINES-1:0] line_valid_r;
  logic [RD_LINES-1:0] line_filling_r;
  logic [RD_LINES-1:0] line_dirty_r;
  beat_t line_tag_r[RD_LINES];
  line_data_t line_data_r[RD_LINES];
  logic [WORDS-1:0] line_cleared_r[RD_LINES];

  // write-back slots
  logic [WB_SLOTS-1:0] wb_busy_r;
  beat_t wb_tag_r[WB_SLOTS];

  // pipeline control
  logic advance;

  // match stage
  logic m_valid_r;
  logic m_erase_r;
  beat_t m_beat_r;
  logic [WORD_W-1:0] m_word_r;
  logic m_sb_ok_r;
  logic [MARK_W-1:0] m_sb_r;
  logic [RD_LINES-1:0] m_hit;
  logic [LINE_W-1:0] m_hit_line;
  logic [WB_SLOTS-1:0] m_wb_match;
  logic [RD_LINES-1:0] victim_ok;
  logic [RD_LINES-1:0] victim_gnt;
  logic [LINE_W-1:0] victim_line;
  logic victim_dirty;
  logic [WB_SLOTS-1:0] wb_free_gnt;
  logic [SLOT_IDX_W-1:0] wb_free_slot;
  logic [FILL_COUNT_W-1:0] filling_count_r;
  logic m_alloc;
  logic m_go;
  logic m_take;
  logic [LINE_W-1:0] m_line;

  // count stage
  logic c_valid_r;
  logic c_merge_r;
  logic c_erase_r;
  logic [LINE_W-1:0] c_line_r;
  logic [WORD_W-1:0] c_word_r;
  logic c_sb_ok_r;
  logic [MARK_W-1:0] c_sb_r;
  logic [1:0] c_resp_r;
  line_data_t c_fill_r;
  logic [31:0] c_old;
  logic [31:0] c_new;
  logic c_checked;

  // limit stage
  logic l_valid_r;
  logic [31:0] l_count_r;
  logic [MARK_W-1:0] l_sb_r;
  logic mark_push;
  logic mark_room;

  // fills returned
  logic fill_in_ready;
  logic fill_valid;
  fill_t fill_in;
  fill_t fill_head;
  logic fill_take;

  // memory requests
  logic rd_req_valid_r;
  mem_rd_req_t rd_req_r;
  logic wr_req_valid_r;
  mem_wr_req_t wr_req_r;

  // input register
  assign o_event_ready = !m_valid_r || m_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_valid_r <= 1'b0;
    end else if (o_event_ready) begin
      m_valid_r <= i_event_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_event_ready && i_event_valid) begin
      m_erase_r <= i_event_erase;
      m_beat_r  <= {i_event_plane, i_event_block[BLOCK_W-1:WORD_W]};
      m_word_r  <= i_event_block[WORD_W-1:0];
      m_sb_ok_r <= i_event_sb_ok;
      m_sb_r    <= i_event_sb;
    end
  end

  // tag compare
  always_comb begin
    m_hit = '0;
    m_hit_line = '0;
    for (int l = 0; l < RD_LINES; l++) begin
      m_hit[l] = line_valid_r[l] && line_tag_r[l] == m_beat_r;
      if (m_hit[l]) begin
        m_hit_line = LINE_W'(l);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < WB_SLOTS; s++) begin
      m_wb_match[s] = wb_busy_r[s] && wb_tag_r[s] == m_beat_r;
    end
  end

  // victim line: an empty line if any, else a line not filling and not written by the count
  // stage in this cycle
  logic [RD_LINES-1:0] victim_req;

  always_comb begin
    for (int l = 0; l < RD_LINES; l++) begin
      victim_ok[l] = !line_filling_r[l] && !(c_valid_r && c_line_r == LINE_W'(l));
    end
    victim_req = (line_valid_r != '1) ? ~line_valid_r : victim_ok;
  end

  mft_rr_arb #(
      .N(RD_LINES)
  ) u_victim_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (victim_req),
      .i_advance(m_alloc),
      .o_gnt    (victim_gnt),
      .o_gnt_idx(victim_line)
  );

  always_comb begin
    wb_free_gnt  = '0;
    wb_free_slot = '0;
    for (int s = WB_SLOTS - 1; s >= 0; s--) begin
      if (!wb_busy_r[s]) begin
        wb_free_gnt = '0;
        wb_free_gnt[s] = 1'b1;
        wb_free_slot = SLOT_IDX_W'(s);
      end
    end
  end

  assign victim_dirty = (victim_gnt & line_valid_r & line_dirty_r) != '0;

  // A miss takes a line only when its fill read can go out, its victim can be written back and
  // no write-back of its own beat is outstanding, since the read could pass that write.
  assign m_alloc = m_valid_r && m_hit == '0 && !fill_valid && advance && victim_gnt != '0 &&
      !rd_req_valid_r && m_wb_match == '0 && filling_count_r < FILL_COUNT_W'(FILL_SLOTS) &&
      (!victim_dirty || (!wr_req_valid_r && wb_free_gnt != '0));
  assign m_go = m_valid_r && !fill_valid && advance && (m_hit != '0 || m_alloc);
  assign m_take = m_go;
  assign m_line = (m_hit != '0) ? m_hit_line : victim_line;

  // count stage load: a returned fill goes first
  assign fill_take = fill_valid && advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else if (advance) begin
      c_valid_r <= fill_valid || m_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      c_merge_r <= fill_valid;
      c_erase_r <= m_erase_r;
      c_line_r  <= fill_valid ? fill_head.line : m_line;
      c_word_r  <= m_word_r;
      c_sb_ok_r <= m_sb_ok_r;
      c_sb_r    <= m_sb_r;
      c_resp_r  <= fill_head.resp;
      c_fill_r  <= fill_head.data;
    end
  end

  // count
  assign c_old = line_data_r[c_line_r][c_word_r];
  assign c_new = c_erase_r ? '0 : (c_old == '1) ? c_old : c_old + 1'b1;
  assign c_checked = !c_merge_r && !c_erase_r && !line_filling_r[c_line_r] && c_sb_ok_r;

  // lines are written by the match stage (allocation) and the count stage, never the same line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r   <= '0;
      line_filling_r <= '0;
      line_dirty_r   <= '0;
    end else begin
      if (m_alloc) begin
        line_valid_r[victim_line]   <= 1'b1;
        line_filling_r[victim_line] <= 1'b1;
        line_dirty_r[victim_line]   <= 1'b0;
      end
      if (c_valid_r && advance) begin
        if (c_merge_r) begin
          line_filling_r[c_line_r] <= 1'b0;
          line_dirty_r[c_line_r]   <= 1'b1;
        end else begin
          line_dirty_r[c_line_r] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (m_alloc) begin
      line_tag_r[victim_line]     <= m_beat_r;
      line_data_r[victim_line]    <= '0;
      line_cleared_r[victim_line] <= '0;
    end
    if (c_valid_r && advance) begin
      if (c_merge_r) begin
        for (int w = 0; w < WORDS; w++) begin
          if (!line_cleared_r[c_line_r][w] && c_resp_r == AXI_RESP_OKAY) begin
            line_data_r[c_line_r][w] <= line_data_r[c_line_r][w] + c_fill_r[w];
          end
        end
      end else begin
        line_data_r[c_line_r][c_word_r] <= c_new;
        if (c_erase_r) begin
          line_cleared_r[c_line_r][c_word_r] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filling_count_r <= '0;
    end else begin
      filling_count_r <= filling_count_r + FILL_COUNT_W'(m_alloc) -
          FILL_COUNT_W'(c_valid_r && advance && c_merge_r);
    end
  end

  // limit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l_valid_r <= 1'b0;
    end else if (advance) begin
      l_valid_r <= c_valid_r && c_checked;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      l_count_r <= c_new;
      l_sb_r    <= c_sb_r;
    end
  end

  // Marks wait in a queue whose registered ready holds the pipeline, so the block manager's
  // ready never reaches the count stage.
  assign mark_push = advance && l_valid_r && l_count_r >= i_cfg.rd_limit;
  mft_fifo #(
      .WIDTH(MARK_W),
      .DEPTH(4)
  ) u_marks (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mark_push),
      .o_ready(mark_room),
      .i_data (l_sb_r),
      .o_valid(o_mark_valid),
      .i_ready(i_mark_ready),
      .o_data (o_mark_sb),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign advance = mark_room;

  // fill reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_req_valid_r <= 1'b0;
    end else if (m_alloc) begin
      rd_req_valid_r <= 1'b1;
    end else if (i_mem_rd_req_ready) begin
      rd_req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (m_alloc) begin
      rd_req_r.addr <= beat_addr(base_r, m_beat_r);
      rd_req_r.tag  <= MEM_TAG_W'(victim_line);
    end
  end

  assign o_mem_rd_req_valid = rd_req_valid_r;
  assign o_mem_rd_req = rd_req_r;

  // every fill in flight has a place in the queue
  assign fill_in.line = i_mem_rd_rsp.tag[LINE_W-1:0];
  assign fill_in.resp = i_mem_rd_rsp.resp;
  assign fill_in.data = i_mem_rd_rsp.data;

  mft_fifo #(
      .WIDTH($bits(fill_t)),
      .DEPTH(FILL_SLOTS)
  ) u_fills (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_mem_rd_rsp_valid),
      .o_ready(fill_in_ready),
      .i_data (fill_in),
      .o_valid(fill_valid),
      .i_ready(fill_take),
      .o_data (fill_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // write-backs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_req_valid_r <= 1'b0;
      wb_busy_r <= '0;
    end else begin
      if (m_alloc && victim_dirty) begin
        wr_req_valid_r <= 1'b1;
      end else if (i_mem_wr_req_ready) begin
        wr_req_valid_r <= 1'b0;
      end
      if (i_mem_wr_rsp_valid) begin
        wb_busy_r[i_mem_wr_rsp.tag[SLOT_IDX_W-1:0]] <= 1'b0;
      end
      if (m_alloc && victim_dirty) begin
        wb_busy_r[wb_free_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (m_alloc && victim_dirty) begin
      wb_tag_r[wb_free_slot] <= line_tag_r[victim_line];
    end
  end

  // The request register follows the victim while no request is pending, and a dirty
  // allocation only raises the valid bit. This keeps the allocation decision off the enable of
  // the wide data register.
  always_ff @(posedge i_clk) begin
    if (!wr_req_valid_r) begin
      wr_req_r.addr <= beat_addr(base_r, line_tag_r[victim_line]);
      wr_req_r.data <= line_data_r[victim_line];
      wr_req_r.strb <= '1;
      wr_req_r.tag <= MEM_TAG_W'(wb_free_slot);
    end
  end

  assign o_mem_wr_req_valid = wr_req_valid_r;
  assign o_mem_wr_req = wr_req_r;

  // error log: a failed fill from the count stage, a failed write-back from its response
  logic fill_error_r;
  beat_t fill_error_beat_r;
  logic wb_error_r;
  beat_t wb_error_beat_r;
  logic log_valid_r;
  log_entry_t log_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_error_r <= 1'b0;
      wb_error_r   <= 1'b0;
    end else begin
      fill_error_r <= c_valid_r && advance && c_merge_r && c_resp_r != AXI_RESP_OKAY;
      wb_error_r   <= i_mem_wr_rsp_valid && i_mem_wr_rsp.resp != AXI_RESP_OKAY;
    end
  end

  always_ff @(posedge i_clk) begin
    fill_error_beat_r <= line_tag_r[c_line_r];
    wb_error_beat_r   <= wb_tag_r[i_mem_wr_rsp.tag[SLOT_IDX_W-1:0]];
  end

  // Both errors in one cycle are rare enough that the write-back error waits a cycle in a second
  // register rather than a queue.
  logic  wb_error_held_r;
  beat_t wb_error_held_beat_r;
  logic  log_pick_fill;
  logic  log_pick_wb;

  assign log_pick_fill = fill_error_r;
  assign log_pick_wb   = !fill_error_r && (wb_error_held_r || wb_error_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_error_held_r <= 1'b0;
    end else if (fill_error_r && wb_error_r) begin
      wb_error_held_r <= 1'b1;
    end else if (log_pick_wb) begin
      wb_error_held_r <= wb_error_r && wb_error_held_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wb_error_r && (fill_error_r || wb_error_held_r)) begin
      wb_error_held_beat_r <= wb_error_beat_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r <= 1'b0;
    end else if (!log_valid_r || i_log_ready) begin
      log_valid_r <= log_pick_fill || log_pick_wb;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!log_valid_r || i_log_ready) begin
      log_r.code <= LOG_AXI_ERROR;
      log_r.source <= SRC_WEAR;
      log_r.info <= '0;
      log_r.lba <= '0;
      log_r.ppa <= 32'(beat_addr(
          base_r,
          log_pick_fill ? fill_error_beat_r :
          wb_error_held_r ? wb_error_held_beat_r : wb_error_beat_r
      ));
    end
  end

  assign o_log_valid = log_valid_r;
  assign o_log = log_r;

  logic unused_cfg;
  assign unused_cfg = ^i_cfg;

  // checks
  a_fill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_rd_rsp_valid |-> fill_in_ready);
  a_fill_of_filling_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_rd_rsp_valid |-> line_filling_r[i_mem_rd_rsp.tag[LINE_W-1:0]]);
  a_wb_response_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_wr_rsp_valid |-> wb_busy_r[i_mem_wr_rsp.tag[SLOT_IDX_W-1:0]]);
  a_one_line_per_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(m_hit));
  a_rd_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_rd_req_valid && !i_mem_rd_req_ready |=> o_mem_rd_req_valid && $stable(
      o_mem_rd_req
  ));
  a_wr_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_wr_req_valid && !i_mem_wr_req_ready |=> o_mem_wr_req_valid && $stable(
      o_mem_wr_req
  ));
  a_mark_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mark_valid && !i_mark_ready |=> o_mark_valid && $stable(
      o_mark_sb
  ));
  a_fills_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      filling_count_r <= FILL_COUNT_W'(FILL_SLOTS));

endmodule
