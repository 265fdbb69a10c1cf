package mft_journal_pkg;

  import mft_pkg::*;

  localparam int unsigned RING_W = $clog2(JOURNAL_RING_PAGES);
  localparam int unsigned REC_INDEX_W = 9;
  localparam int unsigned BEAT_W = 7;
  localparam int unsigned LANES = AXI_DATA_W / 64;
  localparam int unsigned HEADER_BEATS = 2;
  localparam int unsigned MARK_W = 16;

  typedef logic [REC_INDEX_W-1:0] rec_index_t;
  typedef logic [MARK_W-1:0] mark_t;

  // record or marker in the record pipeline
  typedef struct packed {
    logic                 valid;
    logic                 mark_barrier;
    logic                 mark_force;
    logic                 mark_hold;
    logic [63:0]          word;
    logic                 dealloc;
    logic                 open;
    logic                 close;
    logic                 named;
    logic                 host;
    logic                 meta;
    logic                 pair_first;
    logic                 flagged;
    logic [SEQ_LOW_W-1:0] seq_low;
    seq_t                 key;
    sb_t                  sb;
  } jitem_t;

  // page header captured at seal
  typedef struct packed {
    jpage_t            page;
    logic [JGEN_W-1:0] generation;
    seq_t              base;
    seq_t              slow;
    seq_t              head;
    rec_index_t        count;
    scan_set_t         scan;
  } jheader_t;

  // record beat towards staging
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic [RING_W-1:0]     ring;
    logic [BEAT_W-1:0]     beat;
  } jbeat_t;

  // sealed page waiting for its metadata slot
  typedef struct packed {
    seq_t  slow;
    mark_t mark;
  } jsealed_t;

  // signed distance of two page numbers, page numbers never being 2^31 apart
  function automatic logic page_reached(input jpage_t now, input jpage_t target);
    jpage_t diff;
    diff = now - target;
    return !diff[JPAGE_W-1];
  endfunction

endpackage
