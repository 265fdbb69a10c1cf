package mft_gc_pkg;

  import mft_pkg::*;

  // victim contexts
  localparam int unsigned NUM_CTX = 2;
  localparam int unsigned CTX_POLICY = 0;
  localparam int unsigned CTX_MAINT = 1;

  // staging area of one context
  localparam int unsigned SUM_SLOTS = 32;
  localparam int unsigned SUM_W = $clog2(SUM_SLOTS);
  localparam int unsigned STAGE_BEATS = 128;
  localparam int unsigned BEAT_W = $clog2(STAGE_BEATS);
  localparam int unsigned BEAT_WORDS = 8;

  // relocation pool index, wide enough for any pool size
  localparam int unsigned INDEX_W = 8;
  typedef logic [INDEX_W-1:0] index_t;

  // further reads of a slot whose READ_OOB completed uncorrectable
  localparam int unsigned OOB_RETRIES = 7;
  localparam int unsigned OOB_TRY_W = 4;

  // kind of a collector job, carried in the scheduler context
  typedef enum logic [1:0] {
    JOB_SUMMARY = 2'd0,
    JOB_OOB     = 2'd1,
    JOB_RELOC   = 2'd2,
    JOB_ERASE   = 2'd3
  } gc_job_e;

  typedef struct packed {
    logic [1:0]                       kind;
    logic                             ctx;
    logic [SCHED_CTX_W-INDEX_W-3-1:0] reserved;
    index_t                           index;
  } gc_job_ctx_t;

  // translation cookie, a check tag or a pool index
  typedef struct packed {
    logic                           cas;
    logic [XL_COOKIE_W-INDEX_W-2:0] reserved;
    index_t                         index;
  } gc_cookie_t;

  // slot to check
  typedef struct packed {
    lba_t lba;
    ppa_t ppa;
  } gc_cand_t;

  // slot found live
  typedef struct packed {
    logic ctx;
    lba_t lba;
    ppa_t ppa;
  } gc_live_t;

  // staging beat waiting to be split into slots
  typedef struct packed {
    logic [AXI_DATA_W-1:0]   data;
    logic [BEAT_WORDS-1:0]   mask;
    die_id_t                 die_id;
    logic [PAGE_W-1:0]       page;
    logic                    half;
    logic [1:0][BLOCK_W-1:0] block;
  } gc_beat_t;

  // pages of one die to scan with READ_OOB
  typedef struct packed {
    logic [PAGE_W-1:0]                      first;
    logic [PAGE_W-1:0]                      last;
    logic [PLANES_PER_DIE-1:0]              mask;
    die_id_t                                die_id;
    logic [PLANES_PER_DIE-1:0][BLOCK_W-1:0] block;
  } gc_scan_item_t;

  // READ_OOB to issue again, with the number of the next read
  typedef struct packed {
    logic [OOB_TRY_W-1:0] attempt;
    ppa_t                 ppa;
  } gc_retry_t;

  // relocation after its read
  typedef struct packed {
    index_t index;
    lba_t   lba;
    ppa_t   ppa;
  } gc_reloc_t;

  // conditional update of a relocated or poisoned slot
  typedef struct packed {
    index_t index;
    lba_t   lba;
    entry_t expected;
    entry_t new_entry;
  } gc_cas_t;

  function automatic logic status_good(input logic [2:0] status);
    return status == CST_CLEAN || status == CST_CORRECTED;
  endfunction

endpackage
