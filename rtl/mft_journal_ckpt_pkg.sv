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

endpackage
