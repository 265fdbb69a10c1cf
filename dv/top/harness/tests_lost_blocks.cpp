#include <algorithm>
#include <cstdio>
#include <cstring>

#include "tb.h"

namespace {

constexpr unsigned LOG_ERASE_FAIL = 0x05, LOG_SB_LOST = 0x0E;
constexpr unsigned SRC_ERRH = 10;
constexpr unsigned SB_RETIRED = 7;
constexpr uint64_t DEPTH_WAIT = 1000000, IDLE_WAIT = 2000000, STATE_WAIT = 400000;
constexpr uint64_t ANCHOR_MAGIC = 0x4D4654414E430002ull;

// two channels of two dies, 16 superblocks of 12 pages, no spares, fast NAND
void small_drive(Bench& b) {
  Config& cfg = b.cfg;
  cfg.channels = 2;
  cfg.dies = 2;
  cfg.superblocks = 16;
  cfg.pages = 12;
  cfg.spares = 0;
  cfg.max_lba = 1024;
  cfg.reserve = 4;
  cfg.gc_start = 8;
  cfg.gc_policy = 0;
  cfg.pad_idle = 4096;
  cfg.ckpt_interval = 4;
  cfg.t_read = 40;
  cfg.t_program = 200;
  cfg.t_erase = 150;
  cfg.build_remap();
  cfg.layout();
  b.ddr->latency = 10;
  b.ddr->jitter = 50;
}

unsigned planes_present(const Bench& b) { return b.cfg.channels * b.cfg.dies * PLANES; }

// firmware steps

unsigned wait_state(Bench& b, unsigned busy, const char* what) {
  uint64_t start = b.cycle;
  for (;;) {
    unsigned state = b.state();
    if (state != busy) return state;
    if (b.cycle - start > STATE_WAIT) {
      b.error("watchdog: %s still in state %u after %llu cycles, STATUS 0x%02x, %zu NAND jobs and %zu DRAM reads "
              "outstanding",
              what, busy, (unsigned long long)STATE_WAIT, b.regs->read(reg::STATUS), b.nand->outstanding(),
              b.ddr->outstanding_reads());
      return busy;
    }
    b.run(200);
  }
}

void enable(Bench& b, uint32_t irq_bit) {
  b.regs->write(reg::IRQ_STATUS, irq_bit);
  b.state_hint = ST_RUNNING;
  if (b.regs->write(reg::CONTROL, 1) != 0) b.error("ENABLE refused");
  if ((b.regs->read(reg::STATUS) & 7) != ST_RUNNING) b.error("not running after ENABLE");
}

bool format(Bench& b) {
  b.model->format();
  b.state_hint = ST_FORMATTING;
  if (b.regs->write(reg::CONTROL, 1u << 1) != 0) b.error("FORMAT start refused");
  unsigned state = wait_state(b, ST_FORMATTING, "FORMAT");
  if (state != ST_READY) b.error("FORMAT ended in state %u, expected ready", state);
  return state == ST_READY;
}

unsigned cut_and_rebuild(Bench& b) {
  b.power_cut(8);
  b.cfg.epoch = b.cfg.epoch % 15 + 1;
  b.setup_registers();
  b.state_hint = ST_REBUILDING;
  if (b.regs->write(reg::CONTROL, 1u << 2) != 0) b.error("REBUILD start refused");
  unsigned state = wait_state(b, ST_REBUILDING, "REBUILD");
  if (state == ST_READY) enable(b, 4);
  return state;
}

uint16_t remap_entry(Bench& b, unsigned sb, unsigned plane) {
  uint16_t value = 0;
  b.ddr->read_bytes(b.cfg.region_base + 4096ull * b.cfg.remap_page + 2ull * (512ull * sb + plane),
                    reinterpret_cast<uint8_t*>(&value), 2);
  return value;
}

void random_command(Bench& b) {
  wait_depth(b, 16, DEPTH_WAIT);
  mixed_command(b, {35, 50, 8, 8});
}

void fill(Bench& b) {
  for (uint32_t lba = 0; lba < b.cfg.max_lba; lba += 8) {
    wait_depth(b, 16, DEPTH_WAIT);
    submit(b, OPC_WRITE, lba, 8);
  }
}

// The superblock that loses every block, and what the interface promises about it once the last
// of its erases has failed.
class LostSuperblock {
 public:
  explicit LostSuperblock(Bench& b) : b_(b) {}

  unsigned sb = 0;
  bool armed = false, retired = false;
  std::set<uint32_t> failed;  // PPAs of the failed erases
  uint64_t last_failure = 0;
  unsigned programs_after = 0, erases_after = 0;

  // erases fail only while armed, and every one of the superblock fails
  bool fail(const Nand::Job& job) {
    if (!armed || Ppa::from(job.ops[0].ppa).block != sb) return false;
    failed.insert(job.ops[0].ppa);
    last_failure = b_.cycle;
    if (failed.size() == planes_present(b_)) {
      retired = true;
      armed = false;
    }
    return true;
  }

  // a superblock with no block is never handed out again
  void watch(const Nand::Job& job) {
    if (!retired || (job.op != NOP_PROGRAM && job.op != NOP_ERASE)) return;
    for (const ChOp& op : job.ops) {
      Ppa p = Ppa::from(op.ppa);
      if (p.block != sb) continue;
      if (job.op == NOP_PROGRAM) {
        if (programs_after++ == 0)
          b_.error("superblock %u, left with no block, takes a PROGRAM of %s", sb, p.str().c_str());
      } else if (erases_after++ == 0) {
        b_.error("superblock %u, left with no block, takes an ERASE of %s", sb, p.str().c_str());
      }
      return;
    }
  }

  void expect_retired(const char* when) {
    uint32_t state = sb_state(b_, sb);
    if ((state & 7) != SB_RETIRED && wrong_.insert(when).second)
      b_.error("superblock %u, whose every erase failed with no spare, reads SB_STATE 0x%x %s, expected retired (7)",
               sb, state, when);
  }

  // every plane's remap entry names no block
  void expect_remap() {
    unsigned wrong = 0;
    for (unsigned channel = 0; channel < b_.cfg.channels; ++channel)
      for (unsigned die = 0; die < b_.cfg.dies; ++die)
        for (unsigned plane = 0; plane < PLANES; ++plane) {
          unsigned index = 4 * (channel * 8 + die) + plane;
          uint16_t entry = remap_entry(b_, sb, index);
          if (entry != 0xFFFF && wrong++ == 0)
            b_.error("superblock %u: remap entry of plane %u is 0x%04x after its erase failed with no spare, "
                     "expected 0xffff",
                     sb, index, entry);
        }
  }

  // One LOG_ERASE_FAIL per failed block and one LOG_SB_LOST from the error handler. Entries of
  // other codes are not expected in these drives.
  void check_log(const char* where) {
    std::set<uint32_t> erase_entries;
    unsigned lost = 0, others = 0;
    for (unsigned count; (count = b_.regs->read(reg::LOG_COUNT) & 63) != 0;)
      for (unsigned i = 0; i < count; ++i) {
        uint32_t h0 = b_.regs->read(reg::LOG_HEAD0), h1 = b_.regs->read(reg::LOG_HEAD1);
        uint32_t h2 = b_.regs->read(reg::LOG_HEAD2);
        b_.regs->write(reg::LOG_POP, 1);
        unsigned code = h0 & 0xFF, source = (h0 >> 8) & 15, info = h0 >> 12;
        if (code == LOG_ERASE_FAIL && h1 == 0 && failed.count(h2)) {
          if (!erase_entries.insert(h2).second)
            b_.error("%s: second LOG_ERASE_FAIL entry for the block at 0x%08x", where, h2);
        } else if (code == LOG_SB_LOST) {
          ++lost;
          if (source != SRC_ERRH || info != sb || h1 || h2)
            b_.error("%s: LOG_SB_LOST entry 0x%08x 0x%08x 0x%08x, expected source %u, superblock %u, LBA and PPA 0",
                     where, h0, h1, h2, SRC_ERRH, sb);
        } else if (others++ < 4) {
          b_.error("%s: unexpected error log entry 0x%08x 0x%08x 0x%08x", where, h0, h1, h2);
        }
      }
    b_.model->expected_log.clear();
    b_.note("%s: %zu LOG_ERASE_FAIL entries for %zu failed erases, %u LOG_SB_LOST", where, erase_entries.size(),
            failed.size(), lost);
    if (erase_entries.size() != failed.size())
      b_.error("%s: %zu LOG_ERASE_FAIL entries for the %zu failed erases of superblock %u", where,
               erase_entries.size(), failed.size(), sb);
    if (lost != 1) b_.error("%s: %u LOG_SB_LOST entries for superblock %u, expected one", where, lost, sb);
    if (b_.regs->read64(reg::LOG_LOST) != 0) b_.error("%s: LOG_LOST is not 0", where);
  }

 private:
  Bench& b_;
  std::set<std::string> wrong_;
};

// Flushed versions at a quiet point, and a read sweep after the next REBUILD that must return them.
class Flushed {
 public:
  void take(Bench& b) {
    expected_.clear();
    for (uint32_t lba = 0; lba < b.cfg.max_lba; ++lba) {
      Model::LbaState st = b.model->state(lba);
      expected_[lba] = st.kind == 1 ? st.token : 0;
    }
  }

  void check(Bench& b, const char* where) {
    std::set<uint64_t> ids;
    unsigned bad = 0;
    b.model->own_read_check = [&](const Model::Cmd& c, unsigned) {
      if (!ids.count(c.command.id)) return false;
      for (uint32_t i = 0; i < c.command.count; ++i) {
        uint32_t lba = c.command.lba + i;
        // a unit that returns data has no unit record
        uint8_t record = c.units[i].record;
        HandleInfo* info = record == 0xFF ? b.host->handle(uint32_t(c.command.handle) + i) : nullptr;
        uint64_t token = info ? info->token : 0;
        bool good = record == 0xFF ? token && token == expected_[lba] : record == HST_DEALLOCATED && !expected_[lba];
        if (!good && bad++ < 6)
          b.error("%s: lba %u reads record %u token 0x%llx, its flushed version is token 0x%llx", where, lba, record,
                  (unsigned long long)token, (unsigned long long)expected_[lba]);
      }
      return true;
    };
    for (uint32_t lba = 0; lba < b.cfg.max_lba; lba += 32)
      ids.insert(submit(b, OPC_READ, lba, std::min<uint32_t>(32, b.cfg.max_lba - lba)));
    b.run_until([&] { return b.host->idle(); }, IDLE_WAIT, "read sweep after REBUILD");
    b.model->own_read_check = nullptr;
    b.note("%s: %u of %u lbas read other than their flushed version", where, bad, b.cfg.max_lba);
  }

 private:
  std::unordered_map<uint32_t, uint64_t> expected_;
};

// After the quiet point the superblock stays retired through a cut, and REBUILD returns every
// flushed lba.
void cut_and_check(Bench& b, LostSuperblock& lost) {
  Flushed flushed;
  flushed.take(b);
  unsigned state = cut_and_rebuild(b);
  if (state != ST_READY) {
    b.error("REBUILD after a cut with superblock %u retired ended in state %u, expected ready", lost.sb, state);
    return;
  }
  lost.expect_retired("after REBUILD");
  flushed.check(b, "after REBUILD");
}

// A fill, then random commands until every erase of the chosen superblock has failed. It must
// then stay retired through more commands, the quiet point, a cut and REBUILD.
void run_until_lost(Bench& b, LostSuperblock& lost, const bool& chosen, const char* not_all_failed,
                    const char* none_chosen) {
  fill(b);
  uint64_t from = b.cycle;
  while (!lost.retired) {
    if (b.cycle - from > 1500000) {
      b.error("%s within 1,500,000 cycles of random commands after the fill (%zu erases failed)",
              chosen ? not_all_failed : none_chosen, lost.failed.size());
      break;
    }
    random_command(b);
  }
  b.note("superblock %u: %zu erases failed, the last at cycle %llu", lost.sb, lost.failed.size(),
         (unsigned long long)lost.last_failure);
  if (lost.retired) {
    b.run(20000);
    lost.expect_retired("20,000 cycles after its last erase failed");
    for (unsigned i = 0; i < 400; ++i) {
      random_command(b);
      if (i % 50 == 49) lost.expect_retired("during random commands");
    }
  }
  b.settle(true, 1000000);
  lost.expect_retired("at the quiet point");
  lost.expect_remap();
  lost.check_log("at the quiet point");
  b.sweep_reads(0, b.cfg.max_lba, 32);
  cut_and_check(b, lost);
}

// GEO_SPARES 0, and every FORMAT erase of superblock 6 fails.
void test_format_erase_retired(Bench& b) {
  small_drive(b);
  power_on(b);
  LostSuperblock lost(b);
  lost.sb = 6;
  lost.armed = true;
  b.nand->fail_erase = [&](const Nand::Job& job) { return lost.fail(job); };
  b.nand->on_accept = [&](const Nand::Job& job) { lost.watch(job); };
  bool formatted = format(b);
  b.note("FORMAT: %zu erases of superblock %u failed", lost.failed.size(), lost.sb);
  if (!formatted) return;
  if (!lost.retired)
    b.error("FORMAT ended with %zu of %u erases of superblock %u seen", lost.failed.size(), planes_present(b),
            lost.sb);
  lost.retired = true;
  lost.armed = false;

  lost.expect_retired("right after FORMAT");
  lost.expect_remap();
  lost.check_log("after FORMAT");
  enable(b, 2);

  fill(b);
  lost.expect_retired("after the fill");
  for (unsigned i = 0; i < 500; ++i) {
    random_command(b);
    if (i % 50 == 49) lost.expect_retired("during random commands");
  }
  b.settle(true, 1000000);
  lost.expect_retired("at the quiet point");
  b.sweep_reads(0, b.cfg.max_lba, 32);
  cut_and_check(b, lost);
  b.nand->fail_erase = nullptr;
  b.nand->on_accept = nullptr;
}

// Chain members of each anchor record as it lands. A superblock that a record drops is truncated
// next.
class ChainWatch {
 public:
  std::set<unsigned> members;
  unsigned records = 0;
  std::function<void(unsigned sb)> on_drop;

  void landed(Bench& b, const Nand::Job& job, size_t index) {
    const ChOp& op = job.ops[index];
    if (op.pad || Oob::from(op.oob).kind != KIND_ANCHOR || index >= job.source.size()) return;
    const Content& content = job.source[index];
    if (!content.bytes || content.bytes->size() < 4096) return;
    auto word = [&](unsigned k) {
      uint64_t value;
      memcpy(&value, content.bytes->data() + 8 * k, 8);
      return value;
    };
    if (word(0) != ANCHOR_MAGIC) {
      b.error("anchor record at %s has magic 0x%016llx", Ppa::from(op.ppa).str().c_str(),
              (unsigned long long)word(0));
      return;
    }
    unsigned length = unsigned(word(2) >> 48) & 0xFF;
    std::set<unsigned> now;
    for (unsigned k = 0; k < length && k < 64; ++k) {
      unsigned place = unsigned(word(68 + k / 4) >> (16 * (k % 4))) & 0xFFFF;
      if (place & 0x8000) now.insert(place & 0x3FF);
    }
    ++records;
    for (unsigned sb : members)
      if (!now.count(sb) && on_drop) on_drop(sb);
    members = now;
  }
};

// GEO_SPARES 0, and every erase of the first metadata superblock that truncation frees fails.
void test_trunc_erase_retired(Bench& b) {
  small_drive(b);
  power_on(b);
  LostSuperblock lost(b);
  ChainWatch chain;
  bool chosen = false;
  chain.on_drop = [&](unsigned sb) {
    if (chosen) return;
    chosen = true;
    lost.sb = sb;
    lost.armed = true;
    b.note("anchor record %u drops superblock %u from the chain, its erases will fail", chain.records, sb);
  };
  b.nand->on_landed = [&](const Nand::Job& job, size_t index) { chain.landed(b, job, index); };
  b.nand->fail_erase = [&](const Nand::Job& job) { return lost.fail(job); };
  b.nand->on_accept = [&](const Nand::Job& job) { lost.watch(job); };
  if (!format(b)) return;
  enable(b, 2);

  run_until_lost(b, lost, chosen, "the dropped superblock's erases did not all fail",
                 "no anchor record dropped a superblock");
  b.nand->on_landed = nullptr;
  b.nand->fail_erase = nullptr;
  b.nand->on_accept = nullptr;
}

// Every erase of the first policy victim fails. A victim is told by its programs since its last
// erase: host or relocation slots and no metadata slot.
class FirstVictim {
 public:
  bool chosen = false;

  void install(Bench& b, LostSuperblock& lost) {
    b.nand->on_accept = [&b, &lost, this](const Nand::Job& job) {
      lost.watch(job);
      unsigned sb = Ppa::from(job.ops[0].ppa).block;
      if (sb == 0 || sb >= b.cfg.superblocks) return;
      if (job.op == NOP_PROGRAM) {
        for (const ChOp& op : job.ops)
          if (!op.pad) streams_[sb].insert(Oob::from(op.oob).stream);
        return;
      }
      if (job.op != NOP_ERASE) return;
      bool collected = !streams_[sb].empty() && !streams_[sb].count(STREAM_META);
      streams_.erase(sb);
      if (chosen || !collected) return;
      chosen = true;
      lost.sb = sb;
      lost.armed = true;
      b.note("first erase of victim superblock %u taken, its erases will fail", sb);
    };
    b.nand->fail_erase = [&lost](const Nand::Job& job) { return lost.fail(job); };
  }

  static void remove(Bench& b) {
    b.nand->fail_erase = nullptr;
    b.nand->on_accept = nullptr;
  }

 private:
  std::map<unsigned, std::set<unsigned>> streams_;
};

// GEO_SPARES 0, and every erase of the first policy victim fails.
void test_gc_erase_retired(Bench& b) {
  small_drive(b);
  power_on(b);
  LostSuperblock lost(b);
  FirstVictim victim;
  victim.install(b, lost);
  if (!format(b)) return;
  enable(b, 2);

  run_until_lost(b, lost, victim.chosen, "the victim's erases did not all fail", "no victim was erased");
  FirstVictim::remove(b);
}

// The first policy victim loses every block, then every command is answered, 2,000 cycles pass
// without NAND work, and a FLUSH and a cut with nothing outstanding on any port follow. On this
// drive the replay's table updates once met a translation engine whose every slot held a fill
// waiting behind a miss that needed a free slot.
void test_rebuild_xlate_stall(Bench& b) {
  small_drive(b);
  b.cfg.max_lba = 1536;
  b.cfg.gc_start = 10;
  b.cfg.layout();
  power_on(b);
  LostSuperblock lost(b);
  FirstVictim victim;
  victim.install(b, lost);
  if (!format(b)) return;
  enable(b, 2);

  for (uint32_t lba = 0; lba < b.cfg.max_lba; lba += 32) {
    wait_depth(b, 32, DEPTH_WAIT);
    submit(b, OPC_WRITE, lba, 32);
  }
  uint64_t from = b.cycle;
  while (!lost.retired && b.cycle - from <= 1500000)
    for (unsigned n = 0; n < 60; ++n) {
      wait_depth(b, 32, DEPTH_WAIT);
      mixed_command(b, {15, 80, 2, 16});
    }
  if (!lost.retired) {
    b.error("%s within 1,500,000 cycles of random commands after the fill (%zu erases failed)",
            victim.chosen ? "the victim's erases did not all fail" : "no victim was erased", lost.failed.size());
    FirstVictim::remove(b);
    return;
  }
  b.note("superblock %u: %zu erases failed, the last at cycle %llu", lost.sb, lost.failed.size(),
         (unsigned long long)lost.last_failure);
  wait_idle(b, IDLE_WAIT);
  lost.expect_remap();
  lost.check_log("after the last failed erase");

  b.run_until([&] { return b.nand->idle() && b.cycle >= b.nand->last_activity + 2000; }, IDLE_WAIT,
              "2,000 cycles without NAND work");
  submit(b, OPC_FLUSH, 0, 0);
  wait_idle(b, IDLE_WAIT);
  b.run_until([&] { return b.nand->idle() && b.ddr->idle() && !b.regs->busy(); }, IDLE_WAIT,
              "nothing outstanding on any port");
  b.note("power cut with nothing outstanding");

  // what the REBUILD did at the ports, to tell where it stopped
  uint64_t jobs = b.nand->jobs_issued, region_reads = b.nand->region_reads, table_writes = 0, last_table_write = 0;
  uint64_t table_start = b.cfg.region_base + 4096ull * b.cfg.table_page;
  b.ddr->on_write = [&](uint64_t addr) {
    if (addr < table_start || addr >= table_start + 4ull * b.cfg.max_lba) return;
    ++table_writes;
    last_table_write = b.cycle;
  };
  cut_and_check(b, lost);
  b.ddr->on_write = nullptr;
  b.note("since the cut: %llu NAND jobs (%llu reads into the region), the last taken or ended at cycle %llu, and %llu "
         "mapping-table writes, the last at cycle %llu",
         (unsigned long long)(b.nand->jobs_issued - jobs), (unsigned long long)(b.nand->region_reads - region_reads),
         (unsigned long long)b.nand->last_activity, (unsigned long long)table_writes,
         (unsigned long long)last_table_write);
  FirstVictim::remove(b);
}

}  // namespace

void add_lost_blocks_tests(std::map<std::string, TestFn>& table) {
  table["format_erase_retired"] = test_format_erase_retired;
  table["trunc_erase_retired"] = test_trunc_erase_retired;
  table["gc_erase_retired"] = test_gc_erase_retired;
  table["rebuild_xlate_stall"] = test_rebuild_xlate_stall;
}
