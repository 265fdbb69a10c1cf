#include <algorithm>
#include <cstdio>
#include <string>

#include "Vmft_top.h"
#include "tb.h"

namespace {

constexpr unsigned LOG_POISON = 0x02, LOG_PARKED = 0x07;

struct Drive {
  unsigned channels = 2, dies = 2, superblocks = 16, pages = 12, spares = 2;
  uint32_t max_lba = 1024, reserve = 4, gc_start = 8, ckpt_interval = 4, pad_idle = 4096;
  unsigned t_read = 40, t_program = 200, t_erase = 150;
};

void configure(Bench& b, const Drive& d) {
  Config& cfg = b.cfg;
  cfg.channels = d.channels;
  cfg.dies = d.dies;
  cfg.superblocks = d.superblocks;
  cfg.pages = d.pages;
  cfg.spares = d.spares;
  cfg.max_lba = d.max_lba;
  cfg.reserve = d.reserve;
  cfg.gc_start = d.gc_start;
  cfg.ckpt_interval = d.ckpt_interval;
  cfg.pad_idle = d.pad_idle;
  cfg.t_read = d.t_read;
  cfg.t_program = d.t_program;
  cfg.t_erase = d.t_erase;
  cfg.factory_bad.clear();
  cfg.build_remap();
  cfg.layout();
  b.ddr->latency = 10;
  b.ddr->jitter = 50;
}

// superblock survey at a stop

bool superblock_full(Bench& b, unsigned sb) {
  const Config& cfg = b.cfg;
  unsigned present = 0;
  for (unsigned channel = 0; channel < cfg.channels; ++channel)
    for (unsigned die = 0; die < cfg.dies; ++die)
      for (unsigned plane = 0; plane < PLANES; ++plane) {
        uint16_t block = cfg.remap[512 * sb + 4 * (channel * 8 + die) + plane];
        if (block == 0xFFFF) continue;
        Ppa last;
        last.channel = channel;
        last.die = die;
        last.plane = plane;
        last.block = block;
        last.page = cfg.pages - 1;
        last.slot = SLOTS_PER_PAGE - 1;
        const Nand::Slot* slot = b.nand->slot_at(last.pack());
        if (!slot || slot->state == 0) return false;
        ++present;
      }
  return present > 0;
}

struct Survey {
  unsigned free = 0;
  std::string text;
  std::vector<unsigned> full_open, parked;
  std::vector<uint32_t> parked_valid;
};

Survey survey(Bench& b) {
  Survey s;
  for (unsigned sb = 1; sb < b.cfg.superblocks; ++sb) {
    uint32_t st = sb_state(b, sb);
    uint32_t valid = b.regs->read(reg::SB_VALID) & 0x1FFFF;
    unsigned state = st & 7;
    bool full = superblock_full(b, sb);
    s.free += state == 0;
    if (full && state == 1) s.full_open.push_back(sb);
    if (state == 6) {
      s.parked.push_back(sb);
      s.parked_valid.push_back(valid);
    }
    char text[64];
    snprintf(text, sizeof text, " %u:%u/%u/%u%s", sb, state, (st >> 4) & 3, valid, full ? "F" : "");
    s.text += text;
  }
  return s;
}

void report_survey(Bench& b, const Survey& s) {
  b.note("superblocks as number:state/stream/valid, F when every page is programmed:%s", s.text.c_str());
  for (unsigned sb : s.full_open)
    b.error("placement: superblock %u has every page of every plane programmed but SB_STATE reads open, so it "
            "can never be a victim",
            sb);
  for (size_t i = 0; i < s.parked.size(); ++i)
    b.error("garbage collection: superblock %u is parked (SB_STATE 6) with %u valid slots", s.parked[i],
            s.parked_valid[i]);
}

// A stop is told from slow progress by the cycles since the last final record or NAND job, so
// that it is reported with what the block still holds. The cap bounds a block that keeps busy
// without answering.
class Watch {
 public:
  Watch(Bench& b, uint64_t quiet, uint64_t cap, const char* what) : b_(b), quiet_(quiet), cap_(cap), what_(what) {
    start_ = mark_ = b.cycle;
  }

  void step() {
    b_.step();
    if (b_.host->finals != finals_ || b_.host->idle()) {
      finals_ = b_.host->finals;
      mark_ = b_.cycle;
    }
    if (b_.cycle - std::max(mark_, b_.nand->last_activity) > quiet_) stop();
    if (b_.cycle - start_ > cap_) {
      b_.error("watchdog: %s did not end within %llu cycles", what_, (unsigned long long)cap_);
      stop();
    }
  }

  void depth(size_t most) {
    while (b_.host->queue.size() + b_.host->in_flight() >= most) step();
  }

  void idle() {
    while (!b_.host->idle()) step();
  }

  std::function<void(const Survey&)> diagnose;

  [[noreturn]] void stop() {
    size_t waiting = b_.host->queue.size() + b_.host->in_flight();
    size_t held = 0;
    for (auto& kv : b_.model->writes) held += !kv.second.freed;
    uint32_t status = b_.regs->read(reg::STATUS);
    Survey s = survey(b_);
    b_.error("watchdog: %s: no final record and no NAND job for %llu cycles with %zu commands in progress and %zu write handles "
             "held, STATUS 0x%x, %u superblocks free (RESERVE %u), %zu NAND jobs and %zu DRAM reads outstanding",
             what_, (unsigned long long)quiet_, waiting, held, status, s.free, b_.cfg.reserve, b_.nand->outstanding(),
             b_.ddr->outstanding_reads());
    if (status & (1u << 6)) b_.error("recount: STATUS bit 6 is still set, so the valid-count walk never ended");
    report_survey(b_, s);
    if (diagnose) diagnose(s);
    b_.note("NAND activity: %s", b_.nand->activity().c_str());
    throw TestAbort{std::string("watchdog: ") + what_};
  }

 private:
  Bench& b_;
  uint64_t quiet_, cap_, start_, mark_, finals_ = 0;
  const char* what_;
};

void write_range(Watch& w, Bench& b, uint32_t first, uint32_t count, uint32_t per_command) {
  for (uint32_t lba = first; lba < first + count; lba += per_command) {
    w.depth(32);
    submit(b, OPC_WRITE, lba, std::min(per_command, first + count - lba));
  }
  w.idle();
}

void overwrite(Watch& w, Bench& b, std::mt19937_64& trace, uint64_t units) {
  for (uint64_t done = 0; done < units;) {
    w.depth(32);
    uint32_t count = uint32_t(1 + trace() % 4);
    submit(b, OPC_WRITE, uint32_t(trace() % (b.cfg.max_lba - count + 1)), count);
    done += count;
  }
  w.idle();
}

bool summary_read(Bench& b, const Nand::Job& job) {
  uint32_t base = b.cfg.region_handle_base + b.cfg.gc_page;
  return job.op == NOP_READ && job.ops[0].handle >= base && job.ops[0].handle < base + 64;
}

bool relocation_program(const Nand::Job& job) {
  return job.op == NOP_PROGRAM && Oob::from(job.ops[0].oob).stream == STREAM_RELOC;
}

// the log is taken as the block kept it, so that the counter checks at the quiet point still hold
std::vector<Model::LogEntry> take_log(Bench& b) {
  std::vector<Model::LogEntry> out;
  for (;;) {
    unsigned count = b.regs->read(reg::LOG_COUNT) & 63;
    if (!count) break;
    for (unsigned i = 0; i < count; ++i) {
      uint32_t h0 = b.regs->read(reg::LOG_HEAD0), h1 = b.regs->read(reg::LOG_HEAD1), h2 = b.regs->read(reg::LOG_HEAD2);
      b.regs->write(reg::LOG_POP, 1);
      out.push_back(Model::LogEntry{h0 & 0xFF, h1, h2});
    }
  }
  b.model->expected_log.clear();
  b.model->log_total = b.regs->read64(reg::LOG_ENTRIES);
  return out;
}

void final_checks(Bench& b, const char* where) {
  b.settle(true, 1000000);
  report_survey(b, survey(b));
  b.check_quiescent(where);
  b.sweep_reads(0, b.cfg.max_lba, 32);
}

// A full host superblock must close, and so become a victim, although the free count sits at
// RESERVE and its stream can get no next superblock.
void test_close_full(Bench& b) {
  Drive d;
  d.dies = 1;
  d.superblocks = 12;
  d.ckpt_interval = 64;
  configure(b, d);
  b.bring_up();

  std::mt19937_64 trace(b.rng());
  Watch w(b, 50000, 1500000, "600 random commands, 32 in flight");
  for (unsigned i = 0; i < 600; ++i) {
    w.depth(32);
    Command c;
    unsigned r = unsigned(trace() % 92);
    c.count = uint32_t(1 + trace() % 8);
    if (r < 35) {
      c.opcode = OPC_READ;
    } else if (r < 80) {
      c.opcode = OPC_WRITE;
      c.fua = trace() % 10 == 0;
    } else if (r < 88) {
      c.opcode = OPC_DEALLOCATE;
    } else {
      c.opcode = OPC_FLUSH;
      c.count = 0;
    }
    c.lba = c.count ? uint32_t(trace() % (d.max_lba - c.count + 1)) : 0;
    b.host->submit(c);
  }
  w.idle();
  b.note("600 commands answered by cycle %llu", (unsigned long long)b.cycle);
  final_checks(b, "after random commands on a one-die drive");
}

// The front end gives the relocation pool 48 handles, the least the handle port allows. Collection
// must progress until two victims have been relocated and erased.
void test_small_pool(Bench& b) {
  Drive d;
  d.max_lba = 2048;
  configure(b, d);
  b.host->hal_pool = 48;
  b.bring_up();

  uint64_t relocations = 0;
  std::set<unsigned> sources, victims;
  b.nand->on_accept = [&](const Nand::Job& job) {
    relocations += relocation_program(job);
    if (job.op == NOP_READ && b.host->hal_taken.count(job.ops[0].handle))
      sources.insert(b.model->superblock_of(Ppa::from(job.ops[0].ppa)));
    if (job.op == NOP_ERASE) {
      unsigned sb = b.model->superblock_of(Ppa::from(job.ops[0].ppa));
      if (sources.erase(sb)) victims.insert(sb);
    }
  };
  Watch w(b, 100000, 3000000, "fill and random overwrites with 48 relocation handles");
  w.diagnose = [&](const Survey& s) {
    if (relocations) return;
    b.error("garbage collection: the %u relocation handles of the pool were read into %llu times and never "
            "programmed, with %u superblocks free",
            b.host->hal_given, (unsigned long long)b.nand->own_handle_reads, s.free);
  };
  write_range(w, b, 0, d.max_lba, 8);

  std::mt19937_64 trace(b.rng());
  uint64_t units = 0;
  while (victims.size() < 2 && units < 8 * d.max_lba) {
    w.depth(32);
    uint32_t count = uint32_t(1 + trace() % 4);
    submit(b, OPC_WRITE, uint32_t(trace() % (d.max_lba - count + 1)), count);
    units += count;
  }
  w.idle();
  b.nand->on_accept = nullptr;
  b.note("%llu lbas overwritten, %u relocation handles taken, %llu relocation programs, %zu victims erased",
         (unsigned long long)units, b.host->hal_given, (unsigned long long)relocations, victims.size());
  if (victims.size() < 2)
    b.error("garbage collection: %zu victims were relocated and erased in %llu overwritten lbas, expected 2",
            victims.size(), (unsigned long long)units);
  final_checks(b, "after collection with 48 relocation handles");
}

// Every summary read of a victim is uncorrectable, so each victim is scanned by READ_OOB, and some
// of those fail too. No victim may be parked, and the drive must keep going.
void test_oob_fail(Bench& b) {
  Drive d;
  d.max_lba = 2048;
  configure(b, d);
  b.bring_up();

  uint64_t summaries = 0, oob_failed = 0, corrected = 0, erases = 0;
  b.nand->on_start = [&](const Nand::Job& job) {
    NandFail fail;
    if (summary_read(b, job)) {
      fail.status = CST_UNCORRECTABLE;
      ++summaries;
    } else if (job.op == NOP_READ_OOB && b.chance(0.03)) {
      fail.status = CST_UNCORRECTABLE;
      ++oob_failed;
    } else if (job.op == NOP_READ && b.host->hal_taken.count(job.ops[0].handle) && b.chance(0.05)) {
      fail.status = CST_CORRECTED;
      fail.bucket = 1;
      ++corrected;
    } else {
      return;
    }
    b.nand->fail_read_at[job.ops[0].ppa] = fail;
  };
  b.nand->on_accept = [&](const Nand::Job& job) { erases += job.op == NOP_ERASE; };

  std::mt19937_64 trace(b.rng());
  Watch w(b, 50000, 2500000, "fill and random overwrites with failing summary and READ_OOB reads");
  write_range(w, b, 0, d.max_lba, 8);
  overwrite(w, b, trace, 4 * d.max_lba);
  b.settle(true, 1000000);
  b.nand->on_start = nullptr;
  b.nand->on_accept = nullptr;
  b.nand->fail_read_at.clear();
  b.note("%llu summary reads and %llu READ_OOB failed, %llu relocation reads corrected, %llu erases",
         (unsigned long long)summaries, (unsigned long long)oob_failed, (unsigned long long)corrected,
         (unsigned long long)erases);
  if (!summaries || !oob_failed)
    b.error("no summary read or no READ_OOB was failed, so the case missed its phase");

  std::vector<Model::LogEntry> log = take_log(b);
  for (const Model::LogEntry& entry : log)
    if (entry.code == LOG_PARKED)
      b.error("garbage collection: log entry 0x07 parks superblock %u, a slot whose OOB could not be read must be "
              "resolved so that the victim is freed",
              entry.ppa & 0x3FF);
  report_survey(b, survey(b));
  b.check_quiescent("after victims scanned with failing READ_OOB");
  b.sweep_reads(0, b.cfg.max_lba, 32);
}

// An SLVERR on a mapping read poisons eight unmapped LBAs and starts the valid-count recount, whose
// walk then meets their POISON entries (and one more SLVERR on their beat). The walk must end,
// STATUS bit 6 must clear, and the commands behind it must be answered.
void test_recount_slverr(Bench& b) {
  Drive d;
  d.max_lba = 2048;
  configure(b, d);
  b.bring_up();
  Model& m = *b.model;
  m.strict_poison = true;

  Watch w(b, 50000, 1000000, "commands during the valid-count recount");
  write_range(w, b, 0, 1024, 8);
  submit(b, OPC_FLUSH, 0, 0);
  w.idle();
  b.settle(true, 1000000);

  const uint32_t poisoned = 1024;
  uint64_t beat = m.table_beat(poisoned);
  size_t served = b.ddr->slverr_served.size();
  b.ddr->slverr_read_once.insert(beat);
  submit(b, OPC_READ, poisoned, 8);
  w.idle();
  bool hit = false;
  for (size_t i = served; i < b.ddr->slverr_served.size(); ++i) hit |= b.ddr->slverr_served[i].beat == beat;
  if (!hit) {
    b.ddr->slverr_read_once.clear();
    b.error("the READ of lbas %u to %u read no mapping beat, so the SLVERR could not be injected", poisoned,
            poisoned + 7);
    return;
  }
  for (uint32_t lba = poisoned; lba < poisoned + 8; ++lba)
    if (!m.poisoned_lbas.count(lba)) b.error("lba %u was not poisoned by the SLVERR on its mapping beat", lba);

  // The next read of the poisoned beat fails as well, and so do the first two reads of the
  // unmapped beats above it, which only the walk makes.
  uint32_t status = b.regs->read(reg::STATUS);
  b.note("STATUS 0x%x after the poisoning READ", status);
  b.ddr->slverr_read_once.insert(beat);
  uint64_t start = b.cycle;
  std::set<uint64_t> walk_beats;
  b.each_cycle = [&] {
    if (b.in_reset || !b.top->o_axi_arvalid || walk_beats.size() >= 2) return;
    uint64_t at = uint64_t(b.top->o_axi_araddr) >> 5;
    if (at <= beat || at > m.table_beat(d.max_lba - 1) || walk_beats.count(at)) return;
    walk_beats.insert(at);
    b.ddr->slverr_read_once.insert(at);
  };

  std::mt19937_64 trace(b.rng());
  for (unsigned i = 0; i < 100; ++i) {
    w.depth(16);
    Command c;
    unsigned r = unsigned(trace() % 100);
    c.count = uint32_t(1 + trace() % 8);
    if (r < 50) {
      c.opcode = OPC_READ;
      c.lba = uint32_t(trace() % (poisoned + 8 - c.count + 1));
    } else if (r < 85) {
      c.opcode = OPC_WRITE;
      c.lba = uint32_t(trace() % (poisoned - c.count + 1));
    } else if (r < 95) {
      c.opcode = OPC_DEALLOCATE;
      c.lba = uint32_t(trace() % (poisoned - c.count + 1));
    } else {
      c.opcode = OPC_FLUSH;
      c.count = 0;
    }
    b.host->submit(c);
  }
  w.idle();

  const uint64_t walk_limit = 200000;
  bool ended = false;
  while (b.cycle - start < walk_limit) {
    if (!(b.regs->read(reg::STATUS) & (1u << 6))) {
      ended = true;
      break;
    }
    b.run(1000);
  }
  b.each_cycle = nullptr;
  b.ddr->slverr_read_once.clear();
  if (!ended) {
    b.error("recount: STATUS bit 6 still set %llu cycles after the poisoning READ (STATUS 0x%x), the walk must end",
            (unsigned long long)walk_limit, b.regs->read(reg::STATUS));
    report_survey(b, survey(b));
    return;
  }
  b.note("recount ended %llu cycles after the poisoning READ", (unsigned long long)(b.cycle - start));

  // Poison entries name only the eight lbas and the lbas of the beats that failed in the walk.
  // Those are written afresh, which ends any poison the walk left on them.
  std::set<uint32_t> walk_lbas;
  for (size_t i = served; i < b.ddr->slverr_served.size(); ++i)
    if (walk_beats.count(b.ddr->slverr_served[i].beat))
      for (uint32_t lba = 0; lba < d.max_lba; ++lba)
        if (m.table_beat(lba) == b.ddr->slverr_served[i].beat) walk_lbas.insert(lba);
  b.note("%zu reads of walk beats answered SLVERR, covering %zu lbas", walk_beats.size(), walk_lbas.size());
  std::vector<Model::LogEntry> log = take_log(b);
  std::set<uint32_t> named;
  for (const Model::LogEntry& entry : log)
    if (entry.code == LOG_POISON) {
      named.insert(entry.lba);
      if ((entry.lba < poisoned || entry.lba >= poisoned + 8) && !walk_lbas.count(entry.lba))
        b.error("log entry 0x02 poisons lba %u, whose mapping beat never answered SLVERR", entry.lba);
    }
  for (uint32_t lba = poisoned; lba < poisoned + 8; ++lba)
    if (!named.count(lba)) b.error("no log entry 0x02 names poisoned lba %u", lba);
  for (uint32_t lba : walk_lbas) submit(b, OPC_WRITE, lba, 1);
  w.idle();
  b.settle(true, 1000000);
  take_log(b);
  b.check_quiescent("after the valid-count recount");
  b.sweep_reads(0, b.cfg.max_lba, 32);
  take_log(b);
}

// One channel of one die with superblocks of two wordlines, so that metadata superblocks are named
// quickly and several at once. Every name must be told to the right stream.
void test_one_die_names(Bench& b) {
  Drive d;
  d.channels = 1;
  d.dies = 1;
  d.superblocks = 8;
  d.pages = 6;
  d.max_lba = 256;
  d.ckpt_interval = 64;
  configure(b, d);
  b.bring_up();

  std::mt19937_64 trace(b.rng());
  Watch w(b, 50000, 1000000, "one WRITE and a FLUSH per round on a one-die drive");
  for (unsigned round = 0; round < 16; ++round) {
    uint32_t count = uint32_t(1 + trace() % 4);
    submit(b, OPC_WRITE, uint32_t(trace() % (d.max_lba - count + 1)), count);
    w.idle();
    submit(b, OPC_FLUSH, 0, 0);
    w.idle();
  }
  final_checks(b, "after 16 flushed writes on a one-die drive");
}

}  // namespace

void add_stop_tests(std::map<std::string, TestFn>& table) {
  table["close_full"] = test_close_full;
  table["small_pool"] = test_small_pool;
  table["oob_fail"] = test_oob_fail;
  table["recount_slverr"] = test_recount_slverr;
  table["one_die_names"] = test_one_die_names;
}
