package mft_journal_ckpt_pkg;

  import mft_pkg::*;

  localparam int unsigned SEGMENT_PAGES = 64;
  localparam int unsigned SEGMENT_PAGE_W = $clog2(SEGMENT_PAGES);
  localparam int unsigned SEGMENT_W = 16;
  localparam int unsigned COPY_PAGES_W = 9;
  localparam int unsigned SNAPSHOT_PAGE = 256;
  localparam int unsigned ANCHOR_PAGE = 260;

  localparam logic [SEGMENT_W-1:0] SEGMENT_SB_TABLE = 16'hFFFF;
  localparam logic [SEGMENT_W-1:0] SEGMENT_REMAP = 16'hFFFE;

  // checkpoint slot tag contents, bits 31:28 of the OOB lba
  localparam logic [3:0] TAG_TABLE = 4'd0;
  localparam logic [3:0] TAG_SB_TABLE = 4'd1;
  localparam logic [3:0] TAG_REMAP = 4'd2;

  typedef enum logic [1:0] {
    COPY_TABLE    = 2'd0,
    COPY_SB_TABLE = 2'd1,
    COPY_REMAP    = 2'd2
  } copy_kind_e;

  // anchor
  localparam int unsigned ANCHOR_PLACES = 64;
  localparam int unsigned ANCHOR_BEATS = 128;
  localparam int unsigned ANCHOR_CRC_BEAT = 127;
  localparam logic [63:0] ANCHOR_MAGIC = 64'h4D46_5441_4E43_0002;

  // replaced-plane list, eight entries a beat from beat 21
  localparam int unsigned ANCHOR_LIST_BEAT = 21;
  localparam int unsigned ANCHOR_REPLACED = 848;
  localparam int unsigned ANCHOR_REPLACED_W = 10;
  localparam int unsigned ANCHOR_LIST_DEPTH = 1024;

  typedef struct packed {
    logic       valid;
    logic [5:0] place;
    logic [8:0] plane;
    logic [15:0] block;
  } anchor_replaced_t;

  typedef enum logic [1:0] {
    LOAD_STATE      = 2'd0,
    LOAD_GENERATION = 2'd1,
    LOAD_CHAIN      = 2'd2,
    LOAD_REPLACED   = 2'd3
  } anchor_load_e;

  // state found by rebuild in the newest anchor record, loaded before the new generation starts;
  // a replaced-plane entry travels in number as an anchor_replaced_t
  typedef struct packed {
    logic [1:0]        kind;
    logic [JGEN_W-1:0] generation;
    jpage_t            page;
    logic [31:0]       number;
    logic              block;
    sb_t               sb;
  } anchor_load_t;

  // placement order of a metadata slot found by the rebuild's chain read
  typedef struct packed {
    logic [5:0]           place;
    logic [9:0]           wordline;
    logic [DIE_W-1:0]     die;
    logic [CHANNEL_W-1:0] channel;
    logic [PAGE_W-1:0]    page;
    logic [PLANE_W-1:0]   plane;
    logic [SLOT_W-1:0]    slot;
  } meta_order_t;

  // checkpoint done and location pair found by the rebuild's record pass
  typedef struct packed {
    logic [SEGMENT_W-1:0] segment;
    jpage_t               start_page;
    ppa_t                 ppa;
    jpage_t               page;
    logic [8:0]           record;
  } ckpt_pair_t;

endpackage
