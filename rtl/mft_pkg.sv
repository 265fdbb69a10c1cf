package mft_pkg;

  // geometry at full size
  localparam int unsigned NUM_CHANNELS = 16;
  localparam int unsigned DIES_PER_CHANNEL = 8;
  localparam int unsigned NUM_DIES = NUM_CHANNELS * DIES_PER_CHANNEL;
  localparam int unsigned PLANES_PER_DIE = 4;
  localparam int unsigned NUM_PLANES = NUM_DIES * PLANES_PER_DIE;
  localparam int unsigned BLOCKS_PER_PLANE = 1024;
  localparam int unsigned NUM_SUPERBLOCKS = 1024;
  localparam int unsigned MAX_PAGES_PER_BLOCK = 2046;
  localparam int unsigned PAGES_PER_WORDLINE = 3;
  localparam int unsigned SLOTS_PER_PAGE = 4;
  localparam int unsigned SLOTS_PER_GROUP = PLANES_PER_DIE * PAGES_PER_WORDLINE * SLOTS_PER_PAGE;

  localparam int unsigned CHANNEL_W = 4;
  localparam int unsigned DIE_W = 3;
  localparam int unsigned PLANE_W = 2;
  localparam int unsigned BLOCK_W = 10;
  localparam int unsigned PAGE_W = 11;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned DIE_ID_W = CHANNEL_W + DIE_W;
  localparam int unsigned SB_W = 10;
  localparam int unsigned GROUP_SLOT_W = 6;

  // host side
  localparam int unsigned LBA_W = 32;
  localparam int unsigned HANDLE_W = 32;
  localparam int unsigned SEQ_W = 48;
  localparam int unsigned NUM_TAGS = 1024;
  localparam int unsigned TAG_W = 10;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned EPOCH_W = 4;
  localparam int unsigned ENTRY_W = 32;

  // sizing defaults
  localparam int unsigned HZ_UNITS = 16384;
  localparam int unsigned HZ_IDX_W = $clog2(HZ_UNITS);
  localparam int unsigned NUM_GROUPS = 192;
  localparam int unsigned GROUP_W = 8;
  localparam int unsigned HOLDER_W = 10;
  localparam int unsigned XL_MISSES = 48;
  localparam int unsigned XL_HOLD_BEATS = 64;
  localparam int unsigned XL_COOKIE_W = 16;
  localparam logic [XL_COOKIE_W-1:0] XL_COOKIE_REPLAY = 16'h0001;
  localparam int unsigned SCHED_DESCRIPTORS = 4096;
  localparam int unsigned SCHED_CTX_W = 32;
  localparam int unsigned OP_TAG_W = 16;
  localparam int unsigned SCAN_SET_SIZE = 8;
  localparam int unsigned SEQ_LOW_W = 24;

  // axi
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 10;
  localparam int unsigned AXI_SLOT_W = AXI_ID_W - EPOCH_W;
  localparam int unsigned AXI_MAX_READS = 64;
  localparam int unsigned AXI_MAX_WRITES = 64;
  localparam int unsigned MEM_TAG_W = 8;
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;

  typedef logic [LBA_W-1:0] lba_t;
  typedef logic [HANDLE_W-1:0] handle_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [SB_W-1:0] sb_t;
  typedef logic [DIE_ID_W-1:0] die_id_t;
  typedef logic [HZ_IDX_W-1:0] hz_idx_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [HOLDER_W-1:0] holder_t;

  // physical address, also the mapping entry
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [DIE_W-1:0]     die;
    logic [PLANE_W-1:0]   plane;
    logic [BLOCK_W-1:0]   block;
    logic [PAGE_W-1:0]    page;
    logic [SLOT_W-1:0]    slot;
  } ppa_t;

  localparam entry_t ENTRY_UNMAPPED = 32'hFFFF_FFFF;
  localparam entry_t ENTRY_POISON = 32'hFFFF_FFFE;
  localparam logic [PAGE_W-1:0] PAGE_MARKER = 11'h7FF;
  localparam lba_t LBA_LIMIT = 32'hF000_0000;

  // host command descriptor
  typedef enum logic [3:0] {
    OPC_READ       = 4'd0,
    OPC_WRITE      = 4'd1,
    OPC_DEALLOCATE = 4'd2,
    OPC_FLUSH      = 4'd3
  } host_opcode_e;

  typedef struct packed {
    handle_t      handle;
    logic [15:0]  reserved_95_80;
    logic [COUNT_W-1:0] count;
    lba_t         lba;
    logic [13:0]  reserved_31_18;
    tag_t         tag;
    logic [2:0]   reserved_7_5;
    logic         fua;
    logic [3:0]   opcode;
  } host_desc_t;

  // host completion record
  typedef enum logic [3:0] {
    HST_OK             = 4'd0,
    HST_DEALLOCATED    = 4'd1,
    HST_MEDIA_ERROR    = 4'd2,
    HST_BAD_OPCODE     = 4'd3,
    HST_BAD_COUNT      = 4'd4,
    HST_BAD_RANGE      = 4'd5,
    HST_TAG_IN_USE     = 4'd6,
    HST_INTERNAL_ERROR = 4'd7
  } host_status_e;

  typedef struct packed {
    logic               final_record;
    logic [3:0]         status;
    logic               reserved_26;
    logic [COUNT_W-1:0] offset;
    tag_t               tag;
  } host_cpl_t;

  // out-of-band metadata of one slot
  typedef enum logic [1:0] {
    STREAM_HOT   = 2'd0,
    STREAM_COLD  = 2'd1,
    STREAM_RELOC = 2'd2,
    STREAM_META  = 2'd3
  } stream_e;

  typedef enum logic [2:0] {
    KIND_DATA       = 3'd0,
    KIND_PAD        = 3'd1,
    KIND_SUMMARY    = 3'd2,
    KIND_JOURNAL    = 3'd3,
    KIND_CHECKPOINT = 3'd4,
    KIND_ANCHOR     = 3'd5
  } slot_kind_e;

  typedef struct packed {
    logic [31:0] crc;
    logic [10:0] reserved;
    logic [2:0]  kind;
    logic [1:0]  stream;
    seq_t        seq;
    lba_t        lba;
  } oob_t;

  localparam int unsigned OOB_W = $bits(oob_t);
  localparam int unsigned OOB_CRC_BYTES = 12;

  // channel operations and completions
  typedef enum logic [1:0] {
    NOP_READ     = 2'd0,
    NOP_READ_OOB = 2'd1,
    NOP_PROGRAM  = 2'd2,
    NOP_ERASE    = 2'd3
  } nand_op_e;

  typedef enum logic [2:0] {
    CST_CLEAN          = 3'd0,
    CST_CORRECTED      = 3'd1,
    CST_UNCORRECTABLE  = 3'd2,
    CST_PROGRAM_FAIL   = 3'd3,
    CST_ERASE_FAIL     = 3'd4
  } ch_status_e;

  typedef struct packed {
    logic [EPOCH_W-1:0]            epoch;
    logic                          generation;
    logic [OP_TAG_W-EPOCH_W-2:0]   index;
  } op_tag_t;

  typedef struct packed {
    logic [1:0]  op;
    ppa_t        ppa;
    handle_t     handle;
    oob_t        oob;
    logic        last;
    logic        pad;
    op_tag_t     tag;
  } ch_op_t;

  typedef struct packed {
    op_tag_t     tag;
    logic [2:0]  status;
    logic [2:0]  bucket;
    logic [PLANES_PER_DIE-1:0] plane_mask;
    oob_t        oob;
  } ch_cpl_t;

  // internal: intake to hazard
  typedef enum logic [1:0] {
    UOP_READ       = 2'd0,
    UOP_WRITE      = 2'd1,
    UOP_DEALLOCATE = 2'd2
  } unit_op_e;

  typedef struct packed {
    unit_op_e           op;
    logic               fua;
    lba_t               lba;
    handle_t            handle;
    tag_t               tag;
    logic [COUNT_W-1:0] offset;
  } host_unit_t;

  // internal: unit done events towards intake
  typedef struct packed {
    tag_t               tag;
    logic [COUNT_W-1:0] offset;
    logic [3:0]         status;
  } unit_done_t;

  // internal: hazard to placement
  typedef struct packed {
    logic               dealloc;
    logic               fua;
    logic               hot_hint;
    lba_t               lba;
    handle_t            handle;
    hz_idx_t            hz_idx;
    tag_t               tag;
    logic [COUNT_W-1:0] offset;
  } place_unit_t;

  // internal: placement to hazard
  typedef struct packed {
    hz_idx_t hz_idx;
    seq_t    seq;
    holder_t holder;
  } seq_report_t;

  typedef struct packed {
    hz_idx_t hz_idx;
    ppa_t    ppa;
  } prog_report_t;

  // internal: translation engine
  typedef enum logic [1:0] {
    XOP_LOOKUP = 2'd0,
    XOP_UPDATE = 2'd1,
    XOP_CAS    = 2'd2,
    XOP_WALK   = 2'd3
  } xlate_op_e;

  typedef enum logic [2:0] {
    XC_HOST_READ = 3'd0,
    XC_COMMIT    = 3'd1,
    XC_CLASSIFY  = 3'd2,
    XC_GC        = 3'd3,
    XC_JOURNAL   = 3'd4,
    XC_REBUILD   = 3'd5
  } xlate_client_e;

  localparam int unsigned NUM_XC = 6;

  typedef struct packed {
    xlate_op_e              op;
    lba_t                   lba;
    entry_t                 new_entry;
    entry_t                 expected;
    logic [XL_COOKIE_W-1:0] cookie;
  } xlate_req_t;

  typedef struct packed {
    entry_t                 old_entry;
    logic                   success;
    logic                   poisoned;
    logic [XL_COOKIE_W-1:0] cookie;
  } xlate_rsp_t;

  typedef struct packed {
    lba_t                   lba;
    entry_t                 old_entry;
    entry_t                 new_entry;
    logic [2:0]             client;
    logic                   poisoned;
    logic [XL_COOKIE_W-1:0] cookie;
    logic [SEQ_LOW_W-1:0]   seq_low;
    logic                   walk;
  } xlate_result_t;

  // internal: read and write ports of the axi manager, one beat each
  typedef enum logic [2:0] {
    MR_XLATE   = 3'd0,
    MR_REBUILD = 3'd1,
    MR_JOURNAL = 3'd2,
    MR_GC      = 3'd3,
    MR_WEAR    = 3'd4,
    MR_BLKMGR  = 3'd5
  } mem_rd_client_e;

  typedef enum logic [2:0] {
    MW_XLATE   = 3'd0,
    MW_PLACE   = 3'd1,
    MW_REBUILD = 3'd2,
    MW_JOURNAL = 3'd3,
    MW_WEAR    = 3'd4,
    MW_BLKMGR  = 3'd5
  } mem_wr_client_e;

  localparam int unsigned NUM_MR = 6;
  localparam int unsigned NUM_MW = 6;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [MEM_TAG_W-1:0]  tag;
  } mem_rd_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic [MEM_TAG_W-1:0]  tag;
  } mem_rd_rsp_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic [MEM_TAG_W-1:0]  tag;
  } mem_wr_req_t;

  typedef struct packed {
    logic [1:0]           resp;
    logic [MEM_TAG_W-1:0] tag;
  } mem_wr_rsp_t;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // internal: die scheduler jobs and completions
  typedef enum logic [2:0] {
    CLS_HOST_READ = 3'd0,
    CLS_META      = 3'd1,
    CLS_HOST_PROG = 3'd2,
    CLS_RELOC     = 3'd3,
    CLS_ERASE     = 3'd4
  } op_class_e;

  localparam int unsigned NUM_CLASSES = 5;

  localparam int unsigned SC_W = 3;

  typedef enum logic [SC_W-1:0] {
    SC_HOST    = 3'd0,
    SC_PLACE   = 3'd1,
    SC_REBUILD = 3'd2,
    SC_GC      = 3'd3,
    SC_JOURNAL = 3'd4,
    SC_ERRH    = 3'd5
  } sched_client_e;

  localparam int unsigned NUM_SC = 6;

  typedef struct packed {
    logic [2:0]             cls;
    logic [1:0]             op;
    ppa_t                   ppa;
    handle_t                handle;
    group_t                 group;
    logic [SCHED_CTX_W-1:0] ctx;
  } sched_job_t;

  typedef struct packed {
    logic [2:0]                status;
    logic [2:0]                bucket;
    logic [PLANES_PER_DIE-1:0] plane_mask;
    oob_t                      oob;
    ppa_t                      ppa;
    logic [SCHED_CTX_W-1:0]    ctx;
  } sched_done_t;

  typedef struct packed {
    ppa_t    ppa;
    handle_t handle;
    oob_t    oob;
    logic    pad;
    logic    last;
  } slot_op_t;

  // host read context carried through the scheduler
  typedef struct packed {
    logic [SCHED_CTX_W-TAG_W-COUNT_W-2:0] reserved;
    logic                                 read_epoch;
    tag_t                                 tag;
    logic [COUNT_W-1:0]                   offset;
  } read_ctx_t;

  // internal: block manager
  typedef enum logic [2:0] {
    SBS_FREE          = 3'd0,
    SBS_OPEN          = 3'd1,
    SBS_CLOSED        = 3'd2,
    SBS_CLOSED_NO_SUM = 3'd3,
    SBS_VICTIM        = 3'd4,
    SBS_ERASING       = 3'd5,
    SBS_PARKED        = 3'd6,
    SBS_RESERVED      = 3'd7
  } sb_state_e;

  typedef struct packed {
    logic [PLANES_PER_DIE-1:0]               plane_mask;
    logic [PLANES_PER_DIE-1:0][BLOCK_W-1:0]  block;
  } die_blocks_t;

  typedef struct packed {
    sb_t  sb;
    seq_t open_stamp;
    logic mapped;
  } sb_info_t;

  // valid counts and capacities in slots
  localparam int unsigned COUNT_SLOTS_W = 24;
  localparam int unsigned ERASES_W = 20;
  typedef logic [COUNT_SLOTS_W-1:0] slots_t;

  // internal: superblock state restored by rebuild
  typedef struct packed {
    sb_t                 sb;
    logic [2:0]          state;
    logic [1:0]          stream;
    logic                no_summary;
    logic [ERASES_W-1:0] erases;
    slots_t              capacity;
    seq_t                close_stamp;
  } sb_restore_t;

  // internal: collector to block manager
  typedef enum logic [1:0] {
    VR_POLICY = 2'd0,
    VR_WEAR   = 2'd1,
    VR_NAMED  = 2'd2
  } victim_kind_e;

  typedef struct packed {
    logic [1:0] kind;
    sb_t        sb;
  } victim_req_t;

  typedef struct packed {
    logic       found;
    sb_t        sb;
    logic [1:0] stream;
    slots_t     valid;
    slots_t     capacity;
    seq_t       close_stamp;
  } victim_rsp_t;

  typedef enum logic [2:0] {
    SBC_READ    = 3'd0,
    SBC_ERASING = 3'd1,
    SBC_ERASED  = 3'd2,
    SBC_PARK    = 3'd3,
    SBC_RETIRE  = 3'd4,
    SBC_RELEASE = 3'd5
  } sb_cmd_e;

  typedef struct packed {
    logic [2:0] op;
    sb_t        sb;
  } sb_cmd_t;

  typedef struct packed {
    sb_t                 sb;
    slots_t              valid;
    logic [ERASES_W-1:0] erases;
  } sb_cmd_rsp_t;

  // internal: superblock table entry read for a checkpoint snapshot, in its on-NAND layout
  typedef struct packed {
    seq_t                close_stamp;
    seq_t                open_stamp;
    logic [5:0]          reserved;
    logic [ERASES_W-1:0] erases;
    logic                no_summary;
    logic [1:0]          stream;
    logic [2:0]          state;
  } sb_snapshot_t;

  // internal: leaf update of the selection trees
  typedef struct packed {
    sb_t                 sb;
    logic                member;
    slots_t              valid;
    slots_t              capacity;
    seq_t                close_stamp;
    logic [ERASES_W-1:0] erases;
  } select_leaf_t;

  // internal: maintenance victims towards the collector
  typedef enum logic {
    MV_REFRESH = 1'b0,
    MV_WEAR    = 1'b1
  } maint_kind_e;

  typedef struct packed {
    logic kind;
    sb_t  sb;
  } maint_req_t;

  // internal: scheduler completions tapped for the wear unit
  typedef struct packed {
    logic       erase;
    logic [2:0] status;
    logic [2:0] bucket;
    ppa_t       ppa;
  } wear_tap_t;
  // internal: error handler
  typedef struct packed {
    logic [1:0]                stream;
    logic                      summary;
    sb_t                       sb;
    die_id_t                   die_id;
    logic [PLANES_PER_DIE-1:0] plane_mask;
    group_t                    group;
    ppa_t                      ppa;
    die_blocks_t               blocks;
  } prog_fail_t;

  typedef struct packed {
    sb_t                       sb;
    die_id_t                   die_id;
    logic [PLANES_PER_DIE-1:0] plane_mask;
  } grown_bad_t;

  // A remap entry with bits 15:14 of 2'b10 names a grown bad block: it is read and erased with
  // its superblock but never programmed again.
  localparam logic [15:0] REMAP_GROWN = 16'h8000;

  // marks of a remap entry (bits 15:10)
  // Present is a block that its superblock reads and erases: its own, a spare or a grown bad one.
  function automatic logic remap_present(input logic [15-BLOCK_W:0] mark);
    return mark == '0 || mark == REMAP_GROWN[15:BLOCK_W];
  endfunction

  function automatic logic remap_grown(input logic [15-BLOCK_W:0] mark);
    return mark == REMAP_GROWN[15:BLOCK_W];
  endfunction

  // block remap entry write, error handler to block manager
  typedef struct packed {
    sb_t                         sb;
    logic [DIE_ID_W+PLANE_W-1:0] plane;
    logic [15:0]                 entry;
  } remap_wr_t;

  // erase failure or retirement of FORMAT or journal truncation, to the error handler
  typedef struct packed {
    logic                        retire;
    sb_t                         sb;
    logic [DIE_ID_W+PLANE_W-1:0] plane;
    logic                        erased;
  } erase_report_t;

  // configuration from the register file
  typedef struct packed {
    logic [EPOCH_W-1:0]    epoch;
    logic [4:0]            channels;
    logic [3:0]            dies;
    logic [10:0]           superblocks;
    logic [9:0]            spares;
    logic [10:0]           pages;
    lba_t                  max_lba;
    logic [AXI_ADDR_W-1:0] region_base;
    handle_t               region_handle_base;
    logic [31:0]           table_page;
    logic [31:0]           summary_page;
    logic [31:0]           journal_page;
    logic [31:0]           rebuild_page;
    logic [31:0]           remap_page;
    logic [31:0]           gc_page;
    logic                  gc_policy;
    logic [10:0]           gc_start;
    logic [10:0]           reserve;
    logic [31:0]           pad_idle;
    seq_t                  hot_window;
    logic [15:0]           wl_spread;
    logic [2:0]            refresh_bucket;
    logic [31:0]           rd_limit;
    logic [15:0]           ckpt_interval;
    logic [31:0]           age_limit;
    logic [7:0]            maint_share;
    logic [31:0]           wear_page;
  } mft_cfg_t;

  // event pulses counted by the register file
  typedef struct packed {
    logic host_slot;
    logic reloc_slot;
    logic pad_slot;
    logic meta_slot;
    logic erase;
    logic cmd_error;
    logic dropped_cpl;
    logic dropped_axi;
  } mft_events_t;

  localparam int unsigned NUM_EVENTS = $bits(mft_events_t);

  // error log
  typedef enum logic [7:0] {
    LOG_UNCORRECTABLE_READ = 8'h01,
    LOG_POISON             = 8'h02,
    LOG_AXI_ERROR          = 8'h03,
    LOG_PROGRAM_FAIL       = 8'h04,
    LOG_ERASE_FAIL         = 8'h05,
    LOG_BAD_OOB            = 8'h06,
    LOG_PARKED             = 8'h07,
    LOG_RELOC_UNCORRECTABLE = 8'h08,
    LOG_SCAN_SKIP          = 8'h09,
    LOG_REBUILD_ERROR      = 8'h0A,
    LOG_POISON_READ        = 8'h0B,
    LOG_STRAY_CPL          = 8'h0C,
    LOG_STRAY_AXI          = 8'h0D,
    LOG_SB_LOST            = 8'h0E,
    LOG_FATAL              = 8'h80
  } log_code_e;

  typedef enum logic [3:0] {
    SRC_INTAKE  = 4'd0,
    SRC_HAZARD  = 4'd1,
    SRC_XLATE   = 4'd2,
    SRC_PLACE   = 4'd3,
    SRC_BLKMGR  = 4'd4,
    SRC_GC      = 4'd5,
    SRC_WEAR    = 4'd6,
    SRC_JOURNAL = 4'd7,
    SRC_REBUILD = 4'd8,
    SRC_SCHED   = 4'd9,
    SRC_ERRH    = 4'd10,
    SRC_AXI     = 4'd11
  } log_source_e;

  localparam int unsigned NUM_LOG_SOURCES = 12;

  typedef struct packed {
    logic [7:0]  code;
    logic [3:0]  source;
    logic [19:0] info;
    lba_t        lba;
    logic [31:0] ppa;
  } log_entry_t;

  localparam int unsigned LOG_W = $bits(log_entry_t);

  // block states
  typedef enum logic [2:0] {
    BLK_IDLE       = 3'd0,
    BLK_FORMATTING = 3'd1,
    BLK_REBUILDING = 3'd2,
    BLK_READY      = 3'd3,
    BLK_RUNNING    = 3'd4,
    BLK_FAILED     = 3'd5
  } blk_state_e;

  // journal
  localparam int unsigned JPAGE_W = 32;
  localparam int unsigned JGEN_W = 32;
  localparam int unsigned JOURNAL_RECORDS = 504;
  localparam int unsigned JOURNAL_RING_PAGES = 256;
  localparam int unsigned META_GROUP_SLOTS = 12;
  localparam logic [63:0] JOURNAL_MAGIC = 64'h4D46_544A_4E4C_0001;

  typedef logic [JPAGE_W-1:0] jpage_t;

  typedef enum logic [3:0] {
    JREC_DEALLOC       = 4'd0,
    JREC_OPEN          = 4'd1,
    JREC_CLOSE         = 4'd2,
    JREC_ERASE         = 4'd3,
    JREC_GROWN_BAD     = 4'd4,
    JREC_RETIRED       = 4'd5,
    JREC_PARKED        = 4'd6,
    JREC_CKPT_DONE     = 4'd7,
    JREC_CKPT_LOCATION = 4'd8,
    JREC_FORMAT        = 4'd9
  } jrec_type_e;

  localparam logic [3:0] JREC_ESCAPE = 4'hF;

  // plane field of a block retired record that retires the whole superblock
  localparam logic [DIE_ID_W+PLANE_W-1:0] JREC_PLANE_WHOLE = '1;

  typedef struct packed {
    logic       valid;
    logic [4:0] reserved;
    sb_t        sb;
  } scan_place_t;

  typedef scan_place_t [SCAN_SET_SIZE-1:0] scan_set_t;

  // block manager event: erase, grown bad block, retirement or park
  typedef struct packed {
    logic [3:0]                  rec_type;
    sb_t                         sb;
    logic [ERASES_W-1:0]         erases;
    logic [DIE_ID_W+PLANE_W-1:0] plane;
    logic [BLOCK_W-1:0]          block;
    logic                        absent;
  } jevent_t;

  // rebuild generation start
  typedef struct packed {
    logic [JGEN_W-1:0] generation;
    jpage_t            page;
    seq_t              slow;
    scan_set_t         scan;
    logic              hold;
  } jgen_t;

  // checkpoint done and location pair
  typedef struct packed {
    logic [15:0] segment;
    jpage_t      start_page;
    ppa_t        ppa;
  } jckpt_rec_t;

  // checkpoint or snapshot page offered as a metadata slot
  typedef struct packed {
    logic        last;
    logic [2:0]  kind;
    handle_t     handle;
    logic [31:0] aux;
  } jmeta_slot_t;

  typedef struct packed {
    logic [31:0] aux;
    ppa_t        ppa;
  } jmeta_done_t;

  // The open superblock scan and the sequence floor of the rebuild must use one window width,
  // because the floor is safe only above every slot that the scan keeps.
  function automatic int unsigned scan_window_width(input int unsigned entries);
    return $clog2(entries) < SEQ_LOW_W - 1 ? $clog2(entries) : SEQ_LOW_W - 1;
  endfunction
endpackage
