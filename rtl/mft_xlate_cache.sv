module mft_xlate_cache
  import mft_pkg::*;
#(
    parameter int unsigned SETS = 2048,
    parameter int unsigned BEAT_W = 29,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned CTAG_W = BEAT_W - SET_W,
    localparam int unsigned WAYS = 4,
    localparam int unsigned WAY_W = 2,
    localparam int unsigned WAY_BITS = 1 + CTAG_W + 8,
    localparam int unsigned WORD_W = WAYS * WAY_BITS + 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // set read for the item entering the decision stage
    input logic              i_load,
    input logic [ SET_W-1:0] i_load_set,
    input logic [BEAT_W-1:0] i_beat,

    // view of the decision stage
    output logic                  o_hit,
    output logic [     WAY_W-1:0] o_hit_way,
    output logic [     WAY_W-1:0] o_victim_way,
    output logic                  o_victim_dirty,
    output logic [    BEAT_W-1:0] o_victim_beat,
    output logic [    WORD_W-1:0] o_word,
    output logic [AXI_DATA_W-1:0] o_hit_line,
    output logic [AXI_DATA_W-1:0] o_victim_line,

    // write from the execute stage
    input logic                  i_wr_en,
    input logic [     SET_W-1:0] i_wr_set,
    input logic [    WORD_W-1:0] i_wr_word,
    input logic                  i_wr_line_en,
    input logic [     WAY_W-1:0] i_wr_way,
    input logic [AXI_DATA_W-1:0] i_wr_line
);

  typedef logic [AXI_DATA_W-1:0] line_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [SET_W-1:0] set_t;

  // sets never written since reset read as empty
  logic [SETS-1:0] set_used_r;
  logic load_used_r;

  word_t word_rd;
  line_t line_rd[WAYS];

  set_t load_set;
  set_t q_set;

  assign load_set = i_load_set;
  assign q_set = i_beat[SET_W-1:0];

  mft_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(SETS)
  ) u_tags (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (i_load),
      .i_rd_addr(load_set),
      .o_rd_data(word_rd),
      .i_wr_en  (i_wr_en),
      .i_wr_addr(i_wr_set),
      .i_wr_data(i_wr_word)
  );

  for (genvar w = 0; w < WAYS; w++) begin : g_banks
    mft_ram_1r1w #(
        .WIDTH(AXI_DATA_W),
        .DEPTH(SETS)
    ) u_bank (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (i_load),
        .i_rd_addr(load_set),
        .o_rd_data(line_rd[w]),
        .i_wr_en  (i_wr_en && i_wr_line_en && (i_wr_way == WAY_W'(w))),
        .i_wr_addr(i_wr_set),
        .i_wr_data(i_wr_line)
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_used_r <= '0;
    end else if (i_wr_en) begin
      set_used_r[i_wr_set] <= 1'b1;
    end
  end

  // The RAMs return the state before a write made in the cycle of the read, so that write is
  // kept aside and laid over the read data in the first cycle of the view.
  logic fresh_r;
  logic pend_word_r;
  logic pend_line_r;
  logic [WAY_W-1:0] pend_way_r;
  word_t pend_word_data_r;
  line_t pend_line_data_r;
  word_t view_word_r;
  line_t view_line_r[WAYS];
  word_t view_word;
  line_t view_line[WAYS];
  logic same_set_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= 1'b0;
    end else begin
      fresh_r <= i_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      load_used_r      <= set_used_r[load_set] || (i_wr_en && i_wr_set == load_set);
      pend_word_r      <= i_wr_en && (i_wr_set == load_set);
      pend_line_r      <= i_wr_en && i_wr_line_en && (i_wr_set == load_set);
      pend_way_r       <= i_wr_way;
      pend_word_data_r <= i_wr_word;
      pend_line_data_r <= i_wr_line;
    end
  end

  always_comb begin
    if (fresh_r) begin
      view_word = load_used_r ? word_rd : '0;
      if (pend_word_r) begin
        view_word = pend_word_data_r;
      end
      for (int w = 0; w < WAYS; w++) begin
        view_line[w] = line_rd[w];
        if (pend_line_r && pend_way_r == WAY_W'(w)) begin
          view_line[w] = pend_line_data_r;
        end
      end
    end else begin
      view_word = view_word_r;
      for (int w = 0; w < WAYS; w++) begin
        view_line[w] = view_line_r[w];
      end
    end
  end

  assign same_set_now = i_wr_en && (i_wr_set == q_set);

  // the held tag word is reset, because the tag compare and its checks run in every cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      view_word_r <= '0;
    end else begin
      view_word_r <= same_set_now ? i_wr_word : view_word;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WAYS; w++) begin
      view_line_r[w] <= (same_set_now && i_wr_line_en && i_wr_way == WAY_W'(w)) ? i_wr_line :
          view_line[w];
    end
  end

  // lookup
  logic [WAYS-1:0] way_valid;
  logic [WAYS-1:0] way_match;
  logic [CTAG_W-1:0] way_tag[WAYS];
  logic [7:0] way_dirty[WAYS];
  logic [2:0] plru;
  logic [CTAG_W-1:0] q_tag;

  assign q_tag = i_beat[BEAT_W-1:SET_W];
  assign plru  = view_word[2:0];

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      {way_valid[w], way_tag[w], way_dirty[w]} = view_word[3+w*WAY_BITS+:WAY_BITS];
      way_match[w] = way_valid[w] && (way_tag[w] == q_tag);
    end
  end

  always_comb begin
    o_hit_way = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (way_match[w]) begin
        o_hit_way = o_hit_way | WAY_W'(w);
      end
    end
  end

  assign o_hit = way_match != '0;

  // victim: the first empty way, else the pseudo-LRU choice. plru[0] points at the older half,
  // plru[1] and plru[2] at the older way of ways 0-1 and 2-3.
  always_comb begin
    if (!way_valid[0]) begin
      o_victim_way = 2'd0;
    end else if (!way_valid[1]) begin
      o_victim_way = 2'd1;
    end else if (!way_valid[2]) begin
      o_victim_way = 2'd2;
    end else if (!way_valid[3]) begin
      o_victim_way = 2'd3;
    end else if (!plru[0]) begin
      o_victim_way = {1'b0, plru[1]};
    end else begin
      o_victim_way = {1'b1, plru[2]};
    end
  end

  assign o_victim_dirty = way_valid[o_victim_way] && (way_dirty[o_victim_way] != '0);
  assign o_victim_beat = {way_tag[o_victim_way], q_set};
  assign o_word = view_word;
  assign o_hit_line = view_line[o_hit_way];
  assign o_victim_line = view_line[o_victim_way];

  // checks
  a_one_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(way_match));

endmodule
