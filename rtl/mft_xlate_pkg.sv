package mft_xlate_pkg;
  import mft_pkg::*;

  localparam int unsigned ENTRIES = 8;
  localparam int unsigned BEAT_W = LBA_W - 3;
  localparam int unsigned CLIENT_W = 3;
  localparam int unsigned WAYS = 4;
  localparam int unsigned WAY_W = 2;
  localparam logic [1:0] WRITE_RETRIES = 2'd3;

  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [ENTRIES-1:0] emask_t;
  typedef logic [AXI_DATA_W-1:0] line_t;

  typedef struct packed {
    xlate_op_e              op;
    lba_t                   lba;
    entry_t                 new_entry;
    entry_t                 expected;
    logic [XL_COOKIE_W-1:0] cookie;
    logic [CLIENT_W-1:0]    client;
  } item_t;

  // front stage kinds
  typedef enum logic [1:0] {
    F_REQUEST = 2'd0,
    F_FILL    = 2'd1,
    F_PROBE   = 2'd2
  } front_e;

  // request actions
  typedef enum logic [2:0] {
    QA_WALK   = 3'd0,
    QA_ATTACH = 3'd1,
    QA_APPLY  = 3'd2,
    QA_MISS   = 3'd3,
    QA_CACHE  = 3'd4,
    QA_FILL   = 3'd5,
    QA_PROBE  = 3'd6,
    QA_STALL  = 3'd7
  } q_action_e;

  // retire actions
  typedef enum logic [2:0] {
    RT_DROP    = 3'd0,
    RT_WRITE   = 3'd1,
    RT_REREAD  = 3'd2,
    RT_INSTALL = 3'd3,
    RT_FREE    = 3'd4
  } retire_e;

  // work passed from the decision stage to the execute stage
  typedef enum logic [2:0] {
    W_APPLY  = 3'd0,
    W_REPLAY = 3'd1,
    W_WRITE  = 3'd2,
    W_WALK   = 3'd3,
    W_LOG    = 3'd4,
    W_CACHE  = 3'd5,
    W_FILL   = 3'd6,
    W_PROBE  = 3'd7
  } work_e;

  typedef struct packed {
    logic          rsp_at_take;
    xlate_result_t rec;
  } result_entry_t;

  function automatic logic [AXI_STRB_W-1:0] strobes(input emask_t mask);
    logic [AXI_STRB_W-1:0] strb;
    for (int i = 0; i < ENTRIES; i++) begin
      strb[4*i+:4] = {4{mask[i]}};
    end
    return strb;
  endfunction

  // bit 0 names the older half, bits 1 and 2 the older way of ways 0-1 and of ways 2-3
  function automatic logic [2:0] plru_touch(input logic [2:0] plru, input logic [WAY_W-1:0] way);
    logic [2:0] next;
    next = plru;
    next[0] = !way[1];
    if (way[1]) begin
      next[2] = !way[0];
    end else begin
      next[1] = !way[0];
    end
    return next;
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] beat_address(input beat_t beat,
                                                         input logic [AXI_ADDR_W-1:0] base);
    return base + {{(AXI_ADDR_W - BEAT_W - 5) {1'b0}}, beat, 5'b00000};
  endfunction

endpackage
