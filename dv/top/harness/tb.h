#pragma once

#include <array>
#include <cstdarg>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

class Vmft_top;
class VerilatedContext;
class Bench;

// bit fields of wide ports

uint64_t get_bits(const uint32_t* words, unsigned lo, unsigned width);
void set_bits(uint32_t* words, unsigned lo, unsigned width, uint64_t value);

uint32_t crc32c(const uint8_t* data, size_t length);

// encodings of the interface specification

enum Opcode : unsigned { OPC_READ = 0, OPC_WRITE = 1, OPC_DEALLOCATE = 2, OPC_FLUSH = 3 };

enum HostStatus : unsigned {
  HST_OK = 0,
  HST_DEALLOCATED = 1,
  HST_MEDIA_ERROR = 2,
  HST_BAD_OPCODE = 3,
  HST_BAD_COUNT = 4,
  HST_BAD_RANGE = 5,
  HST_TAG_IN_USE = 6,
  HST_INTERNAL_ERROR = 7
};

enum NandOp : unsigned { NOP_READ = 0, NOP_READ_OOB = 1, NOP_PROGRAM = 2, NOP_ERASE = 3 };

enum ChStatus : unsigned {
  CST_CLEAN = 0,
  CST_CORRECTED = 1,
  CST_UNCORRECTABLE = 2,
  CST_PROGRAM_FAIL = 3,
  CST_ERASE_FAIL = 4
};

enum SlotKind : unsigned {
  KIND_DATA = 0,
  KIND_PAD = 1,
  KIND_SUMMARY = 2,
  KIND_JOURNAL = 3,
  KIND_CHECKPOINT = 4,
  KIND_ANCHOR = 5
};

enum Stream : unsigned { STREAM_HOT = 0, STREAM_COLD = 1, STREAM_RELOC = 2, STREAM_META = 3 };

constexpr uint32_t ENTRY_UNMAPPED = 0xFFFFFFFFu;
constexpr uint32_t ENTRY_POISON = 0xFFFFFFFEu;
constexpr uint32_t NO_LBA = 0xFFFFFFFFu;
constexpr unsigned NUM_CHANNELS = 16;
constexpr unsigned PLANES = 4;
constexpr unsigned SLOTS_PER_PAGE = 4;
constexpr unsigned OP_BITS = 212;
constexpr unsigned CPL_BITS = 154;

namespace reg {
constexpr uint32_t ID = 0x000, VERSION = 0x004, CONTROL = 0x008, STATUS = 0x00C, EPOCH = 0x010;
constexpr uint32_t IRQ_STATUS = 0x014, IRQ_ENABLE = 0x018;
constexpr uint32_t GEO_CHANNELS = 0x020, GEO_DIES = 0x024, GEO_SUPERBLOCKS = 0x028;
constexpr uint32_t GEO_SPARES = 0x02C, GEO_PAGES = 0x030, MAX_LBA = 0x034;
constexpr uint32_t REGION_BASE_LO = 0x040, REGION_BASE_HI = 0x044, REGION_HANDLE_BASE = 0x048;
constexpr uint32_t TABLE_PAGE = 0x04C, SUMMARY_PAGE = 0x050, JOURNAL_PAGE = 0x054;
constexpr uint32_t REBUILD_PAGE = 0x058, REMAP_PAGE = 0x05C;
constexpr uint32_t GC_PAGE = 0x070, WEAR_PAGE = 0x074;
constexpr uint32_t SB_SELECT = 0x060, SB_VALID = 0x064, SB_ERASES = 0x068, SB_STATE = 0x06C;
constexpr uint32_t GC_POLICY = 0x080, GC_START = 0x084, RESERVE = 0x088, PAD_IDLE = 0x08C;
constexpr uint32_t HOT_WINDOW_LO = 0x090, HOT_WINDOW_HI = 0x094, WL_SPREAD = 0x098;
constexpr uint32_t REFRESH_BUCKET = 0x09C, RD_LIMIT = 0x0A0, CKPT_INTERVAL = 0x0A4;
constexpr uint32_t AGE_LIMIT = 0x0A8, MAINT_SHARE = 0x0AC;
constexpr uint32_t HOST_SLOTS = 0x100, RELOC_SLOTS = 0x108, PAD_SLOTS = 0x110, META_SLOTS = 0x118;
constexpr uint32_t ERASES = 0x120, CMD_ERRORS = 0x128, DROPPED_CPL = 0x130, DROPPED_AXI = 0x138;
constexpr uint32_t LOG_ENTRIES = 0x140, LOG_LOST = 0x148;
constexpr uint32_t LOG_COUNT = 0x200, LOG_HEAD0 = 0x204, LOG_HEAD1 = 0x208, LOG_HEAD2 = 0x20C;
constexpr uint32_t LOG_POP = 0x210;
}  // namespace reg

enum BlockState : unsigned { ST_IDLE = 0, ST_FORMATTING = 1, ST_REBUILDING = 2, ST_READY = 3, ST_RUNNING = 4, ST_FAILED = 5 };

struct Ppa {
  unsigned channel = 0, die = 0, plane = 0, block = 0, page = 0, slot = 0;
  static Ppa from(uint32_t value);
  uint32_t pack() const;
  std::string str() const;
};

struct Oob {
  uint32_t lba = NO_LBA;
  uint64_t seq = 0;
  unsigned stream = 0, kind = 0, reserved = 0;
  uint32_t crc = 0;
  static Oob from(const uint32_t* words);
  void to(uint32_t* words) const;
  uint32_t expected_crc() const;
  bool crc_ok() const { return crc == expected_crc(); }
  void seal() { crc = expected_crc(); }
};

struct ChOp {
  uint16_t tag = 0;
  bool pad = false, last = false;
  uint32_t oob[4] = {0, 0, 0, 0};
  uint32_t handle = 0, ppa = 0;
  unsigned op = 0;
  static ChOp from(const uint32_t* words, unsigned lo);
};

struct ChCpl {
  uint32_t oob[4] = {0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu};
  unsigned plane_mask = 0, bucket = 0, status = 0;
  uint16_t tag = 0;
  void to(uint32_t* words, unsigned lo) const;
};

inline unsigned tag_epoch(uint16_t tag) { return tag >> 12; }

// test settings

struct Config {
  unsigned channels = 2, dies = 2, superblocks = 16, spares = 2, pages = 12;
  uint32_t max_lba = 1024;
  uint32_t pad_idle = 1000;
  uint32_t reserve = 4, gc_start = 8, gc_policy = 0;
  uint64_t hot_window = 0x10000;
  uint32_t wl_spread = 1000;
  unsigned epoch = 1;

  // A checkpoint copy every two journal pages, because a metadata superblock of the small drives
  // holds 16 forced pages and truncation waits for a whole round of copies.
  uint32_t ckpt_interval = 2;

  // factory bad blocks as (plane index 4 {channel, die} + plane, block), and the remap built from them
  std::set<std::pair<unsigned, unsigned>> factory_bad;
  std::vector<uint16_t> remap;
  std::map<std::pair<unsigned, unsigned>, unsigned> remap_reverse;
  void build_remap();
  unsigned superblock_of(unsigned plane_index, unsigned block) const;
  unsigned plane_mask(unsigned sb, unsigned channel, unsigned die) const;

  // nand times in cycles
  unsigned t_read = 200, t_program = 1500, t_erase = 1000;

  // dram region
  uint64_t region_base = 0x3A01234000ull;  // bits 39:32 set, 4 KiB aligned
  uint32_t region_handle_base = 0x40000000u;
  uint32_t remap_page = 2, table_page = 0, summary_page = 0, journal_page = 0, rebuild_page = 0;
  uint32_t gc_page = 0, wear_page = 0;
  uint32_t region_pages = 0;
  void layout();
  unsigned summary_pages() const;

  // build options
  bool map_cache = true, hot_cold = true, read_disturb = true;

  // run log of another build whose figure a case compares with
  std::string compare_log;

  // power cuts of a random run, 0 for the case's own count
  unsigned cuts = 0;
};

// handles and buffers

enum class HandleUse : uint8_t { FREE, HOST_WRITE, HOST_READ, RELOC };

struct HandleInfo {
  HandleUse use = HandleUse::FREE;
  uint64_t token = 0;        // buffer content
  uint64_t unit = 0;         // write unit or read unit id
  bool programmed = false;   // write: a program of it completed clean
  uint64_t programmed_cycle = 0;
};

// slot content: a token, or the bytes of a dram page for region handles

struct Content {
  uint64_t token = 0;
  std::shared_ptr<const std::vector<uint8_t>> bytes;
};

constexpr uint64_t TOKEN_PAD = 0x5AD0000000000000ull;
constexpr uint64_t TOKEN_EMPTY = 0;
constexpr uint64_t TOKEN_SENTINEL = 0xDEADBEEFDEADBEEFull;
constexpr uint64_t TOKEN_TORN = 0x7042000000000000ull;
constexpr uint64_t TOKEN_WRITE_BASE = 0x1000000000000000ull;

uint64_t digest(const std::vector<uint8_t>& bytes);

// dram model

class Ddr {
 public:
  explicit Ddr(Bench& bench);
  void drive(Vmft_top* top);
  void sample(Vmft_top* top);
  void update();
  void block_reset();  // the block alone is reset: memory, outstanding work and half writes stay
  void power_cut();    // memory content is lost

  // backdoor
  uint32_t read32(uint64_t addr);
  void write32(uint64_t addr, uint32_t value);
  void read_bytes(uint64_t addr, uint8_t* data, size_t length);
  void write_bytes(uint64_t addr, const uint8_t* data, size_t length);

  // content after a power cut: 0 noise, 1 all ones, 2 all zeros, 3 a poison pattern, seeded
  // when negative
  int loss = -1;
  unsigned last_loss = 0;
  std::function<void(uint64_t addr)> on_write;  // every beat written, as it lands

  // injection and settings
  std::set<uint64_t> slverr_read_beats;  // sticky
  std::set<uint64_t> slverr_read_once;
  std::function<unsigned(uint64_t addr)> read_error;   // response of a read, 0 for OKAY
  std::function<unsigned(uint64_t addr)> write_error;  // response of a write as its data lands
  unsigned latency = 150, jitter = 0;
  double p_arready = 1.0, p_awready = 1.0, p_wready = 1.0;
  unsigned b_latency_min = 10, b_latency_max = 60;
  bool in_order = false;

  // Stalls of each ready, started at random while p_stall is set. With land_on_response a write
  // changes memory only when it is answered, since the controller need not make it visible before.
  double p_stall = 0;
  unsigned stall_min = 1250, stall_max = 2500;
  bool land_on_response = false;

  // stale traffic after a block reset
  bool hold_stale = false;
  bool first_cycle_stale = false;
  uint64_t stale_delivered = 0;
  uint64_t spurious_delivered = 0;
  void inject_unknown_read_response();
  void inject_unknown_write_response();
  size_t stale_pending() const;

  // observations
  struct Served {
    uint64_t beat;
    uint64_t cycle;
  };
  std::vector<Served> slverr_served;
  struct Failed {
    uint64_t addr;
    unsigned resp;
    bool write;
    uint64_t cycle;
  };
  std::vector<Failed> errors_served;  // every response other than OKAY, as it is taken
  uint64_t table_reads = 0;
  size_t reads_in_flight_max = 0;
  std::set<uint64_t> table_beats_read;
  uint64_t reads_accepted = 0;
  bool idle() const;
  size_t outstanding_reads() const { return reads_.size(); }
  bool address_without_data() const { return aw_fire_ && !aw_.empty(); }  // in the last cycle
  bool data_without_address() const { return w_fire_ && !w_.empty(); }
  uint64_t held_over_writes = 0;  // writes offered before a block reset and completed after it

  // writes of this epoch whose address was taken and that are not answered yet
  struct Unanswered {
    uint64_t addr;
    uint16_t id;
    uint64_t cycle;
  };
  const Unanswered* unanswered(uint64_t page_addr) const;  // the oldest into that 4 KiB page
  std::function<void(uint64_t addr, uint16_t id)> on_write_taken;
  unsigned generation() const { return generation_; }

 private:
  Bench& bench_;
  struct Beat {
    uint8_t bytes[32];
  };
  std::unordered_map<uint64_t, Beat> mem_;
  uint64_t salt_ = 1;
  unsigned fill_ = 0;
  Beat& beat(uint64_t beat_addr);

  struct ReadTxn {
    uint16_t id;
    uint64_t addr;
    uint64_t due;
    bool stale = false, spurious = false;
    unsigned resp = 0;
    Beat data;
  };
  // Each offer on AR, AW and W is tagged with the count of block resets before it, so that a
  // beat is paired only with an address offered between the same two resets.
  struct WriteAddr {
    uint16_t id;
    uint64_t addr;
    unsigned generation;
  };
  struct WriteData {
    uint32_t data[8];
    uint32_t strb;
    bool last;
    unsigned generation;
  };
  struct WriteRsp {
    uint16_t id;
    uint64_t addr;
    uint64_t due;
    bool stale = false, spurious = false;
    unsigned resp = 0;
    std::shared_ptr<WriteData> data;  // with land_on_response, until it is answered
  };
  std::vector<ReadTxn> reads_;
  std::deque<WriteAddr> aw_;
  std::deque<WriteData> w_;
  std::vector<WriteRsp> writes_;
  std::set<unsigned> read_slots_, write_slots_;
  std::map<uint64_t, int> table_writes_;  // outstanding writes per table beat
  std::map<uint64_t, std::vector<Unanswered>> unanswered_;  // by 4 KiB page
  uint64_t stall_until_[3] = {0, 0, 0};
  bool ready_now(unsigned channel, double p);
  void land(uint64_t addr, const WriteData& data);

  // this cycle
  bool arready_ = false, awready_ = false, wready_ = false;
  int r_pick_ = -1, b_pick_ = -1;
  bool ar_fire_ = false, aw_fire_ = false, w_fire_ = false, r_fire_ = false, b_fire_ = false;
  uint64_t ar_addr_ = 0, aw_addr_ = 0;
  uint16_t ar_id_ = 0, aw_id_ = 0;
  WriteData w_now_{};
  bool saw_arvalid_ = false;

  // offers waiting for ready
  unsigned generation_ = 0;
  struct Offer {
    bool held = false;
    unsigned generation = 0;
    unsigned epoch = 0;
  };
  Offer ar_offer_, aw_offer_, w_offer_;
  void track_offer(Offer& offer, bool valid, bool ready);
  bool offered_before_reset(const Offer& offer) const { return offer.generation != generation_; }

  void check_area(uint64_t addr, const char* what);
  bool in_table(uint64_t addr) const;
  void apply_writes();
};

// nand model and sequencers

struct NandFail {
  unsigned status = CST_CLEAN;
  unsigned bucket = 0;
  unsigned plane_mask = 0;
  bool corrupt_oob = false;
  bool keep_buffer = false;  // an uncorrectable read leaves the region page as it was
};

class Nand {
 public:
  explicit Nand(Bench& bench);
  void drive(Vmft_top* top);
  void sample(Vmft_top* top);
  void update();
  void block_reset();
  void power_cut();

  // injection
  double p_corrected = 0, p_uncorrectable = 0, p_oob_corrupt = 0, p_program_fail = 0,
         p_erase_fail = 0;
  std::map<uint32_t, NandFail> fail_read_at;  // by slot ppa, once
  std::map<unsigned, unsigned> die_program_time;  // by 8 channel + die, replaces t_program
  void damage_page(uint32_t ppa);                 // every slot of the page reads uncorrectable
  uint64_t torn_programs = 0, torn_erases = 0, torn_pages_written = 0;
  double p_op_ready = 1.0;
  unsigned cpl_delay_max = 8;

  // stale and spurious completions
  bool hold_stale = false;
  bool first_cycle_stale = false;
  uint64_t stale_delivered = 0;
  uint64_t spurious_delivered = 0;
  bool inject_unknown(unsigned channel);
  bool inject_retired(unsigned channel);
  size_t stale_pending() const;

  // observations
  uint64_t jobs_issued = 0;
  uint64_t erases_done = 0;
  uint64_t last_activity = 0;
  uint64_t region_reads = 0, oob_reads = 0, own_handle_reads = 0, relocation_programs = 0, erases_issued = 0;
  std::string activity() const;
  bool idle() const;
  size_t outstanding() const { return jobs_.size(); }

  struct Job {
    uint64_t id;
    uint16_t tag;
    unsigned op;
    unsigned channel, die;
    std::vector<ChOp> ops;
    bool stale = false;
    uint64_t accept_cycle = 0;
    uint64_t resets_before = 0;  // block resets seen when taken, lower is an older epoch
    ChCpl cpl;
    std::vector<Content> source;  // program data, taken when the array operation starts
  };

  // steering: a job waits in its die queue while hold_start is true, and its completion waits
  // while hold_completion is true
  std::function<bool(const Job&)> hold_start, hold_completion;
  std::function<bool(const Job&)> hold_stale_start;  // the same for a job of an older epoch, which also holds its die
  std::function<void(const Job&)> on_accept, on_complete, on_start;
  std::function<void(const Job&, size_t op)> on_landed;  // a slot written whole, also by a torn program
  std::function<void(unsigned channel, const ChOp& op)> on_op;  // every operation as it is taken
  std::function<void(const Job&)> on_retire;                    // beside on_complete, for standing checks

  // the sequencer reads the sources of a program as its job is taken rather than when it starts
  bool source_at_take = false;
  std::function<unsigned(const Job&)> fail_program;  // plane mask to fail, or 0
  std::function<bool(const Job&)> fail_erase;        // the erase fails

  // power cut: what a torn program leaves in the slot of each operation (0 erased, 1 written,
  // 2 bad OOB, 3 uncorrectable), seeded when not set
  std::function<unsigned(const Job&, size_t op)> tear_page;

  // relocation buffers filled by reads into the block's own handles
  struct Buffer {
    Content content;
    uint32_t source = 0;
    uint32_t oob[4] = {0, 0, 0, 0};
  };
  const Buffer* buffer(uint32_t handle) const;

  struct Slot {
    uint8_t state = 0;  // 0 erased, 1 programmed, 2 untrusted, 3 uncorrectable
    bool numbered = false;  // its sequence number is counted in numbers_
    uint32_t oob[4] = {0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu};
    Content content;
  };
  const Slot* slot_at(uint32_t ppa) const;

  // Sequence numbers that a readable slot with a trusted OOB carries, programmed since the last
  // FORMAT. They outlive power cuts, because a rebuild must restart the counter above them.
  const std::vector<uint32_t>* holders(uint64_t seq) const;
  void forget_numbers();

 private:
  Bench& bench_;
  struct Block {
    bool erased = false;  // programmable from next_page on
    bool bad = false;
    unsigned next_page = 0;
    std::vector<Slot> slots;
  };
  std::map<uint64_t, Block> blocks_;
  Block& block_of(unsigned ch, unsigned die, unsigned plane, unsigned block);
  const Block* find_block(unsigned ch, unsigned die, unsigned plane, unsigned block) const;

  std::unordered_map<uint32_t, Buffer> buffers_;
  std::unordered_map<uint64_t, std::vector<uint32_t>> numbers_;  // sequence number: slots
  void number(Slot& slot, uint32_t ppa);
  void unnumber(Slot& slot, uint32_t ppa);
  struct Die {
    std::deque<std::shared_ptr<Job>> queue;
    std::shared_ptr<Job> busy;
    uint64_t busy_until = 0;
  };
  struct CplItem {
    ChCpl cpl;
    uint64_t due;
    std::shared_ptr<Job> job;  // null for spurious
    bool stale = false;
  };
  struct Channel {
    std::vector<ChOp> assembling;
    std::vector<Die> dies;
    std::deque<CplItem> cpls;
    bool ready = false;
    bool fire_op = false, fire_cpl = false;
    ChOp op;
    bool presenting = false;
  };
  std::vector<Channel> channels_;
  std::map<uint16_t, std::shared_ptr<Job>> jobs_;  // current epoch, outstanding
  std::deque<uint16_t> retired_;
  uint64_t next_job_ = 1;
  uint64_t block_resets_ = 0;
  uint16_t presented_tags_[NUM_CHANNELS];
  bool presented_valid_[NUM_CHANNELS];

  void accept_op(unsigned channel, const ChOp& op);
  void accept_job(unsigned channel, std::shared_ptr<Job> job);
  void check_program_job(Job& job);
  void tear_program(const Job& job);
  void tear_erase(const Job& job);
  void check_summary(const Job& job, const ChOp& op, const std::vector<uint8_t>& bytes);
  void start(unsigned channel, unsigned die);
  void take_sources(Job& job);
  void execute(Job& job);
  bool job_tag_free(uint16_t tag) const;
};

// host command driver

struct Command {
  uint64_t id = 0;
  unsigned opcode = 0;
  bool fua = false;
  int tag = -1;  // -1: any free tag
  uint32_t lba = 0, count = 1;
  int64_t handle = -1;  // -1: allocate
  uint32_t reserved = 0;  // noise in ignored fields
  bool reject_expected_by_test = false;
};

class Host {
 public:
  explicit Host(Bench& bench);
  void drive(Vmft_top* top);
  void sample(Vmft_top* top);
  void update();
  void block_reset();

  std::deque<Command> queue;
  double p_cpl_ready = 1.0, p_hfree_ready = 1.0, p_cmd_valid = 1.0;
  bool cpl_hold = false;
  bool hal_enable = true;
  unsigned hal_pool = 256;
  unsigned hal_given = 0;  // handles given since the last reset of the block
  uint64_t submit(Command command);
  bool idle() const;
  size_t in_flight() const;
  uint64_t accepted = 0, finals = 0;
  uint64_t cmd_valid_cycles = 0, cmd_stall_cycles = 0;
  uint64_t last_final_cycle = 0;
  std::function<void(uint64_t cycle)> on_final;
  std::function<void(const Command&)> on_accept;  // after the model took the descriptor

  // handles
  std::unordered_map<uint32_t, HandleInfo> handles;
  HandleInfo* handle(uint32_t value);
  uint32_t alloc_range(uint32_t count);
  bool range_free(uint32_t base, uint32_t count) const;
  std::set<uint32_t> hal_taken;

  // tags
  std::vector<uint8_t> tag_busy;        // host view: a command with this tag in progress
  std::vector<uint64_t> tag_freed_cycle;
  int pick_tag();

 private:
  Bench& bench_;
  bool presenting_ = false;
  bool cpl_held_ = false, hfree_held_ = false;
  uint32_t cpl_last_ = 0, hfree_last_ = 0;
  uint64_t ready_reported_ = ~0ull;
  Command current_{};
  uint64_t raw_[4] = {0, 0, 0, 0};
  bool cmd_fire_ = false, cpl_fire_ = false, hfree_fire_ = false, hal_fire_ = false;
  uint32_t cpl_ = 0, hfree_handle_ = 0;
  bool cpl_ready_ = false, hfree_ready_ = false;
  uint32_t hal_next_ = 0x08000000u;
  uint32_t cursor_ = 0x01000000u;
  size_t busy_ = 0;  // sum of tag_busy
  bool prepare();
};

// axi4-lite register driver

class Regs {
 public:
  explicit Regs(Bench& bench);
  void drive(Vmft_top* top);
  void sample(Vmft_top* top);
  void update();
  void block_reset();

  uint32_t read(uint32_t addr, unsigned* resp = nullptr);
  unsigned write(uint32_t addr, uint32_t data, unsigned strb = 0xF);
  uint64_t read64(uint32_t addr);
  void post_read(uint32_t addr);
  void post_write(uint32_t addr, uint32_t data, unsigned strb = 0xF);
  bool busy() const { return !reads_.empty() || !writes_.empty(); }
  uint32_t last_rdata = 0;
  unsigned last_rresp = 0, last_bresp = 0;
  double p_ready = 1.0;
  bool aw_fired_at_start = false, ar_fired_at_start = false, w_fired_at_start = false;

 private:
  Bench& bench_;
  struct Op {
    uint32_t addr, data;
    unsigned strb;
    bool aw_done = false, w_done = false, addr_done = false;
  };
  std::deque<Op> reads_, writes_;
  bool arv_ = false, awv_ = false, wv_ = false, bready_ = false, rready_ = false;
  bool ar_fire_ = false, aw_fire_ = false, w_fire_ = false, b_fire_ = false, r_fire_ = false;
  uint32_t rdata_ = 0;
  unsigned rresp_ = 0, bresp_ = 0;
};

// transaction-level ftl, the reference for write amplification

class FtlModel {
 public:
  struct Settings {
    unsigned channels = 2, dies = 2, pages = 12, superblocks = 16;
    uint32_t max_lba = 1024;
    unsigned gc_start = 8, reserve = 4, policy = 0;
    bool hot_cold = true;
    uint64_t hot_window = 0x10000;
    std::vector<uint8_t> planes;  // plane mask at 128 superblock + 8 channel + die
  };
  explicit FtlModel(const Settings& settings);
  void write(uint32_t lba);
  void deallocate(uint32_t lba);
  void flush();
  void quiesce();
  double write_amplification() const;
  unsigned capacity(unsigned sb) const;
  uint64_t physical_slots() const;
  unsigned free_count() const;
  uint64_t valid_total() const;
  uint64_t host_slots = 0, reloc_slots = 0, pad_slots = 0, meta_slots = 0, erases = 0, victims = 0;
  bool stuck = false;

 private:
  enum class SbState : uint8_t { FREE, OPEN, CLOSED, VICTIM };
  struct Superblock {
    SbState state = SbState::FREE;
    unsigned stream = 0, valid = 0, capacity = 0, erases = 0;
    uint64_t open_stamp = 0, close_stamp = 0;
    std::vector<uint32_t> slots;
  };
  struct Stream {
    int current = -1, next = -1;
    bool want_next = false, group_open = false;
    unsigned wordline = 0, order = 0, group_size = 0, group_fill = 0;
  };
  struct Victim {
    int sb = -1;
    unsigned valid = 0, capacity = 0, next = 0;
    uint64_t counter = 0;
    bool moved = false;
  };
  Settings set_;
  Victim victim_;
  std::vector<Superblock> sbs_;
  std::deque<unsigned> free_;
  Stream streams_[3];
  std::vector<uint64_t> location_;
  uint64_t head_ = 1;
  bool host_seen_ = false;

  unsigned planes(unsigned sb, unsigned order) const;
  bool allocate(unsigned stream, int& into);
  bool needs_superblock(unsigned stream) const;
  bool can_place(unsigned stream) const;
  void open_group(unsigned stream);
  void seal(unsigned stream);
  void finish(unsigned stream);
  void place(unsigned stream, uint32_t lba);
  void unmap(uint32_t lba);
  unsigned classify(uint32_t lba) const;
  int pick_victim() const;
  bool claim();
  bool step();
  bool held() const;
};

// reference model of the block, from the interface specification

class Model {
 public:
  explicit Model(Bench& bench);

  // namespace
  void format();
  struct LbaState {
    uint8_t kind = 0;  // 0 unmapped, 1 data, 2 poison
    uint64_t token = 0;
  };
  std::unordered_map<uint32_t, LbaState> lbas;
  LbaState state(uint32_t lba) const;

  // write units
  struct WriteUnit {
    uint64_t token;
    uint32_t lba, handle;
    uint64_t cmd, accept_index;
    bool programmed = false;
    uint32_t ppa = 0;
    uint64_t seq = 0;
    unsigned stream = 0;
    uint64_t program_cycle = 0;
    bool freed = false;
    bool durable = false;
  };
  std::unordered_map<uint64_t, WriteUnit> writes;  // by token
  uint64_t next_token = TOKEN_WRITE_BASE;

  // commands seen at the host port
  struct UnitExpect {
    uint8_t kind;  // state at acceptance
    uint64_t token;
    uint8_t record = 0xFF;  // unit record seen
  };
  struct Cmd {
    Command command;
    uint64_t accept_cycle = 0, accept_index = 0;
    unsigned reject = 0;  // status of a rejection, 0 if accepted
    std::vector<UnitExpect> units;
    std::vector<uint64_t> tokens;  // write units
    std::vector<uint64_t> flush_covers;
    bool final_seen = false;
    uint64_t final_cycle = 0;
  };
  std::unordered_map<uint64_t, std::shared_ptr<Cmd>> cmds;
  std::vector<std::shared_ptr<Cmd>> tag_cmd;  // in progress per tag
  std::vector<std::deque<std::shared_ptr<Cmd>>> tag_rejects;
  uint64_t accept_index = 0;
  uint64_t cmd_errors = 0;
  std::set<uint64_t> finished_writes;  // final record sent, for FLUSH coverage

  void accept(const Command& command, uint64_t cycle);
  void record(uint32_t cpl, uint64_t cycle);
  std::string oldest_in_progress() const;
  std::function<void(const Cmd&)> on_final;
  std::function<bool(const Cmd&, unsigned status)> own_read_check;  // true: the case judged this READ
  void reset();
  uint64_t table_beat(uint32_t lba) const;
  bool slverr_between(uint32_t lba, uint64_t from, uint64_t to) const;
  bool strict_poison = false;
  uint64_t log_total = 0;
  std::map<uint64_t, uint64_t> job_seq;  // last sequence number per program job
  std::unordered_map<uint32_t, std::vector<std::pair<uint64_t, uint64_t>>> lba_versions;
  std::unordered_map<uint32_t, uint64_t> durable_index;  // newest durable change per lba

  // nand observations
  void program_op(unsigned channel, const ChOp& op, uint64_t job, uint16_t tag);
  void program_done(uint64_t job, unsigned status, unsigned plane_mask);
  void read_fail(uint32_t handle, unsigned what);
  void erase_op(const Ppa& ppa);
  void handle_freed(uint32_t handle, uint64_t cycle);
  std::unordered_map<uint32_t, unsigned> read_faults;  // destination handle: fault
  std::map<uint64_t, std::vector<std::pair<ChOp, uint64_t>>> pending_programs;  // job: (op, token)
  std::set<uint64_t> seqs;  // numbers taken since the last FORMAT or reset of the block
  uint64_t reuse_job = 0;  // a job is reported once, at its first slot that repeats a number on NAND
  // pad, relocated, host, metadata and metadata-stream slots per job
  std::map<uint64_t, std::array<uint64_t, 5>> job_slots;
  uint64_t max_seq = 0;
  uint64_t host_slots = 0, pad_slots = 0, meta_slots = 0, reloc_slots = 0, meta_stream_slots = 0;

  // poison
  std::set<uint32_t> poisoned_lbas;
  struct LogEntry {
    unsigned code;
    uint32_t lba, ppa;
  };
  std::vector<LogEntry> expected_log;

  // versions of each lba in acceptance order (token, 0 for a deallocate), newest last
  std::unordered_map<uint32_t, std::vector<uint64_t>> history;
  uint64_t mapped_token(uint32_t lba);
  std::unordered_map<uint64_t, std::unordered_set<uint64_t>> block_tokens;  // tokens whose data a block holds
  static uint64_t block_key(const Ppa& ppa) { return (uint64_t(4 * (ppa.channel * 8 + ppa.die) + ppa.plane) << 16) | ppa.block; }
  void place_token(uint64_t token, uint32_t ppa);
  void prune();

  // relocation
  struct Copy {
    uint32_t ppa, source, lba;
    uint64_t token;
  };
  std::map<uint64_t, std::vector<Copy>> pending_copies;  // by program job
  uint64_t copies_installed = 0, copies_dead = 0, copies_failed = 0;

  // program jobs that failed, and the write units they held
  std::set<uint64_t> failed_jobs;
  std::unordered_set<uint64_t> failed_tokens;
  bool programmed_before(const WriteUnit& w, uint64_t cycle);
  std::map<unsigned, uint64_t> erased_superblocks;  // erase jobs seen per superblock

  // reference ftl fed with every accepted unit
  std::unique_ptr<FtlModel> ftl;

  // superblock contents for the valid count and erase checks
  unsigned superblock_of(const Ppa& ppa) const;
  std::map<unsigned, unsigned> expected_valid() const;
  uint32_t expected_entry(uint32_t lba) const;
  std::map<unsigned, std::set<unsigned>> sb_streams;  // streams seen programmed per superblock
  std::set<unsigned> sb_programmed;

 private:
  Bench& bench_;
  void check_read_final(Cmd& cmd, unsigned status, uint64_t cycle);
  void make_durable(WriteUnit& w);
  void clear();
};

// bench

struct TestAbort {
  std::string why;
};

class Bench {
 public:
  Bench(VerilatedContext* context, Vmft_top* top, uint64_t seed, const Config& config);
  ~Bench();
  VerilatedContext* context;
  Vmft_top* top;
  Config cfg;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  bool in_reset = true;
  bool block_reset_only = false;  // the DRAM controller and the sequencers run through the reset
  unsigned reset_edges = 0;  // edges seen with reset low
  uint64_t reset_end_cycle = 0;
  unsigned state_hint = ST_IDLE;  // state the firmware expects, for the ready checks
  std::string test_name;
  std::string assertion_rule;  // named by the error of a failed design assertion

  std::unique_ptr<Ddr> ddr;
  std::unique_ptr<Nand> nand;
  std::unique_ptr<Host> host;
  std::unique_ptr<Regs> regs;
  std::unique_ptr<Model> model;
  std::function<void()> each_cycle;

  // checks
  unsigned errors = 0;
  void error(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));
  bool verbose = false;
  unsigned scale = 1;  // longer random runs

  // random helpers
  bool chance(double p);
  uint64_t range(uint64_t lo, uint64_t hi);  // inclusive

  void step();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t limit, const char* what);

  // modes
  void reset_block(unsigned cycles, const std::function<void()>& before_release = nullptr);
  void power_cut(unsigned cycles);
  void setup_registers();
  void format_and_enable();
  void bring_up();
  unsigned state();
  bool top_irq() const;
  void settle(bool flush = true, uint64_t quiet_limit = 4000000);
  void check_quiescent(const char* where);
  void sweep_reads(uint32_t first, uint32_t count, uint32_t per_command);
  uint64_t dropped_cpl_expected() const;
  uint64_t dropped_axi_expected() const;
  uint64_t erases_base = 0;
  uint64_t stale_cpl_base = 0, stale_axi_base = 0;

 private:
  void check_reset_outputs();
  struct Stable {
    bool held = false;
    std::vector<uint32_t> payload;
  };
  Stable stable_[8 + NUM_CHANNELS];
  void check_stable(unsigned which, bool valid, bool ready, const uint32_t* words, unsigned count,
                    const char* what);
};

// The sequencer may read the source buffer of a PROGRAM from the take of its operation until its
// job completes, so every write of a region page must be answered before a PROGRAM from it is
// taken, and none may be taken while that job is outstanding.
class SourceGuard {
 public:
  explicit SourceGuard(Bench& bench);
  ~SourceGuard();
  void report(const char* name) const;
  uint64_t programs = 0, taken_early = 0, written_while_held = 0;
  uint64_t copies = 0, copies_taken_early = 0, copies_written = 0;  // table and remap pages

 private:
  Bench& b_;
  struct Hold {
    uint32_t handle;
    uint16_t tag;
    unsigned channel;
    uint64_t cycle;
    unsigned generation;
  };
  std::map<uint32_t, std::vector<Hold>> held_;  // by region page
  unsigned shown_ = 0;
  int region_page(uint32_t handle) const;
  const char* area(uint32_t page) const;
  void taken(unsigned channel, const ChOp& op);
  void written(uint64_t addr, uint16_t id);
  void retired(const Nand::Job& job);
};

// host commands of the directed cases, each wait failing the case past its limit in cycles

uint64_t submit(Bench& b, unsigned opcode, uint32_t lba, uint32_t count, bool fua = false, int tag = -1);
void wait_depth(Bench& b, size_t depth, uint64_t limit);
void wait_idle(Bench& b, uint64_t limit);
void power_on(Bench& b);

// A random host command: READ, WRITE (10% FUA) and DEALLOCATE of 1 to max_count lbas by the given
// percentages, FLUSH for the rest.
struct CommandMix {
  unsigned read;
  unsigned write;
  unsigned deallocate;
  uint32_t max_count;
};
void mixed_command(Bench& b, const CommandMix& mix);

// tests

using TestFn = std::function<void(Bench&)>;
const std::map<std::string, TestFn>& test_table();
void add_gc_tests(std::map<std::string, TestFn>& table);
void check_register_header(Bench& b);
void add_err_tests(std::map<std::string, TestFn>& table);

// drives of the collection and error cases

struct GcGeometry {
  unsigned channels = 2, dies = 2, pages = 12, superblocks = 24;
  double over_provisioning = 0;  // 0: max_lba as given
  uint32_t max_lba = 4096;
  uint32_t gc_start = 8, reserve = 4, policy = 0;
  uint32_t pad_idle = 1000;
  uint64_t hot_window = 0x10000;
  unsigned t_read = 200, t_program = 1500, t_erase = 1000;
  bool bad_blocks = true;
  bool bad_spare = true;  // with bad_blocks, a spare of one plane is factory bad too
};

GcGeometry corner_geometry();
void mark_bad_blocks(Config& cfg);
std::unique_ptr<FtlModel> make_ftl(const Config& cfg);
void gc_bring_up(Bench& b, const GcGeometry& g);
void settle_all(Bench& b);
uint32_t sb_state(Bench& b, unsigned sb);
std::vector<uint32_t> live_lbas(Bench& b, unsigned sb);
uint32_t location(Bench& b, uint32_t lba);
void churn(Bench& b, std::mt19937_64& trace, const std::function<bool()>& done, uint64_t limit, const char* what,
           size_t depth = 8);
void add_power_tests(std::map<std::string, TestFn>& table);
void add_weak_tests(std::map<std::string, TestFn>& table);
void add_stop_tests(std::map<std::string, TestFn>& table);
void add_port_tests(std::map<std::string, TestFn>& table);
void add_cut_tests(std::map<std::string, TestFn>& table);
void add_loss_tests(std::map<std::string, TestFn>& table);
void add_retire_tests(std::map<std::string, TestFn>& table);
void add_lost_blocks_tests(std::map<std::string, TestFn>& table);
