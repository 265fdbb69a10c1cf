#include <algorithm>
#include <cstdio>
#include <cstring>

#include "tb.h"

namespace {

constexpr unsigned LOG_SB_LOST = 0x0E;
constexpr unsigned SB_FREE = 0, SB_RETIRED = 7;
constexpr uint64_t DEPTH_WAIT = 1000000, IDLE_WAIT = 2000000;

// About six times the longest REBUILD seen on this drive
constexpr uint64_t REBUILD_WAIT = 400000;

// two channels of two dies, 16 superblocks of 12 pages, fast NAND, policies at reset but for
// CKPT_INTERVAL
void drive(Bench& b, unsigned spares) {
  Config& cfg = b.cfg;
  cfg.channels = 2;
  cfg.dies = 2;
  cfg.superblocks = 16;
  cfg.pages = 12;
  cfg.spares = spares;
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

unsigned plane_index(unsigned channel, unsigned die, unsigned plane) { return 4 * (channel * 8 + die) + plane; }

std::vector<unsigned> planes_in_use(const Bench& b) {
  std::vector<unsigned> out;
  for (unsigned channel = 0; channel < b.cfg.channels; ++channel)
    for (unsigned die = 0; die < b.cfg.dies; ++die)
      for (unsigned plane = 0; plane < PLANES; ++plane) out.push_back(plane_index(channel, die, plane));
  return out;
}

// modes

unsigned wait_state(Bench& b, unsigned busy, uint64_t limit, const char* what) {
  uint64_t start = b.cycle;
  for (;;) {
    unsigned state = b.state();
    if (state != busy) {
      b.note("%s left state %u for state %u after %llu cycles", what, busy, state,
             (unsigned long long)(b.cycle - start));
      return state;
    }
    if (b.cycle - start > limit) {
      uint32_t status = b.regs->read(reg::STATUS);
      b.error("watchdog: %s still in state %u after %llu cycles, STATUS 0x%02x, %zu NAND jobs and %zu DRAM reads "
              "outstanding",
              what, busy, (unsigned long long)limit, status, b.nand->outstanding(), b.ddr->outstanding_reads());
      b.note("NAND activity: %s", b.nand->activity().c_str());
      return busy;
    }
    b.run(200);
  }
}

void enable(Bench& b, uint32_t irq_bit) {
  b.regs->write(reg::IRQ_STATUS, irq_bit);
  b.state_hint = ST_RUNNING;
  if (b.regs->write(reg::CONTROL, 1) != 0) b.error("ENABLE refused");
  uint32_t status = b.regs->read(reg::STATUS);
  if ((status & 7) != ST_RUNNING) b.error("STATUS 0x%x after ENABLE, expected running", status);
}

bool start_format(Bench& b) {
  b.model->format();
  b.state_hint = ST_FORMATTING;
  if (b.regs->write(reg::CONTROL, 1u << 1) != 0) b.error("FORMAT start refused");
  unsigned state = wait_state(b, ST_FORMATTING, REBUILD_WAIT, "FORMAT");
  if (state != ST_READY) b.error("FORMAT ended in state %u, expected ready", state);
  return state == ST_READY;
}

// firmware's sequence after a cut, and REBUILD
unsigned cut_and_rebuild(Bench& b) {
  b.power_cut(8);
  b.cfg.epoch = b.cfg.epoch % 15 + 1;
  b.setup_registers();
  b.state_hint = ST_REBUILDING;
  if (b.regs->write(reg::CONTROL, 1u << 2) != 0) b.error("REBUILD start refused");
  unsigned state = wait_state(b, ST_REBUILDING, REBUILD_WAIT, "REBUILD");
  if (state == ST_READY) enable(b, 4);
  return state;
}

// error log

struct LogLine {
  unsigned code, source, info;
  uint32_t lba, ppa;
};

std::vector<LogLine> drain_log(Bench& b, const char* where) {
  std::vector<LogLine> out;
  for (unsigned count; (count = b.regs->read(reg::LOG_COUNT) & 63) != 0;)
    for (unsigned i = 0; i < count; ++i) {
      uint32_t h0 = b.regs->read(reg::LOG_HEAD0), h1 = b.regs->read(reg::LOG_HEAD1), h2 = b.regs->read(reg::LOG_HEAD2);
      b.regs->write(reg::LOG_POP, 1);
      out.push_back({h0 & 0xFF, (h0 >> 8) & 15, h0 >> 12, h1, h2});
    }
  b.model->expected_log.clear();
  std::map<unsigned, unsigned> codes;
  for (const LogLine& line : out) ++codes[line.code];
  std::string text;
  for (auto& kv : codes) {
    char item[32];
    snprintf(item, sizeof item, " 0x%02x x%u", kv.first, kv.second);
    text += item;
  }
  b.note("%s: %zu log entries%s", where, out.size(), text.c_str());
  return out;
}

// superblock registers and the block remap in DRAM

uint32_t sb_status(Bench& b, unsigned sb) {
  b.regs->write(reg::SB_SELECT, sb);
  b.run(8);
  return b.regs->read(reg::SB_STATE);
}

uint16_t remap_entry(Bench& b, unsigned sb, unsigned plane) {
  uint16_t value = 0xFFFF;
  b.ddr->read_bytes(b.cfg.region_base + 4096ull * b.cfg.remap_page + 2ull * (512ull * sb + plane),
                    reinterpret_cast<uint8_t*>(&value), 2);
  return value;
}

// Every block that the remap gives a superblock, grown bad ones included, must be erased whole.
// A block the NAND model has never erased counts as holding unknown data.
unsigned check_erased(Bench& b, unsigned sb, const char* when) {
  unsigned dirty = 0;
  for (unsigned plane : planes_in_use(b)) {
    uint16_t entry = remap_entry(b, sb, plane);
    if (entry == 0xFFFF) continue;
    Ppa at;
    at.channel = plane / 32;
    at.die = (plane / 4) % 8;
    at.plane = plane % 4;
    at.block = entry & 0x3FF;
    unsigned written = 0;
    bool known = true;
    for (at.page = 0; at.page < b.cfg.pages; ++at.page)
      for (at.slot = 0; at.slot < SLOTS_PER_PAGE; ++at.slot) {
        const Nand::Slot* s = b.nand->slot_at(at.pack());
        if (!s) known = false;
        else if (s->state != 0) ++written;
      }
    if (known && !written) continue;
    if (dirty++ < 4)
      b.error("superblock %u %s, but its block %u of channel %u die %u plane %u (remap entry 0x%04x) %s", sb, when,
              at.block, at.channel, at.die, at.plane, entry,
              known ? (std::to_string(written) + " slots not erased").c_str() : "was never erased");
  }
  return dirty;
}

// A superblock starts a life at the first PROGRAM the sequencer takes for it, and ends it at the
// first ERASE taken for one of its blocks. At the start of a life every block must be erased.
class Lives {
 public:
  explicit Lives(Bench& b) : b_(b) {}

  void accept(const Nand::Job& job) {
    if (job.op != NOP_PROGRAM && job.op != NOP_ERASE) return;
    std::set<std::pair<unsigned, unsigned>> blocks;
    for (const ChOp& op : job.ops) {
      Ppa p = Ppa::from(op.ppa);
      blocks.insert({plane_index(p.channel, p.die, p.plane), p.block});
    }
    for (auto& block : blocks) {
      Ppa p;
      p.channel = block.first / 32;
      p.die = (block.first / 4) % 8;
      p.plane = block.first % 4;
      p.block = block.second;
      unsigned sb = b_.model->superblock_of(p);
      if (sb == 0 || sb == 0xFFFF) continue;
      if (job.op == NOP_ERASE) {
        if (live_.erase(sb)) ++ends[sb];
        erased_planes[sb].insert(block.first);
        continue;
      }
      if (live_.count(sb)) continue;
      live_.insert(sb);
      ++starts[sb];
      erased_planes[sb].clear();
      char when[96];
      snprintf(when, sizeof when, "takes its first PROGRAM (%s) at cycle %llu", p.str().c_str(),
               (unsigned long long)b_.cycle);
      dirty += check_erased(b_, sb, when) != 0;
    }
  }

  bool live(unsigned sb) const { return live_.count(sb) != 0; }
  std::map<unsigned, unsigned> starts, ends;
  std::map<unsigned, std::set<unsigned>> erased_planes;  // planes erased since the last start
  unsigned dirty = 0;

 private:
  Bench& b_;
  std::set<unsigned> live_;
};

bool journal_job(const Nand::Job& job) {
  if (job.op != NOP_PROGRAM) return false;
  for (const ChOp& op : job.ops)
    if (!op.pad && Oob::from(op.oob).kind == KIND_JOURNAL) return true;
  return false;
}

bool host_or_relocation_job(const Nand::Job& job) {
  if (job.op != NOP_PROGRAM) return false;
  for (const ChOp& op : job.ops) {
    Oob o = Oob::from(op.oob);
    if (!op.pad && o.kind == KIND_DATA && o.stream != STREAM_META) return true;
  }
  return false;
}

unsigned job_planes(const Nand::Job& job) {
  unsigned mask = 0;
  for (const ChOp& op : job.ops) mask |= 1u << Ppa::from(op.ppa).plane;
  return mask;
}

void random_command(Bench& b, double fua) {
  wait_depth(b, 16, DEPTH_WAIT);
  unsigned pick = unsigned(b.range(0, 99));
  uint32_t count = uint32_t(b.range(1, 8));
  uint32_t lba = uint32_t(b.range(0, b.cfg.max_lba - count));
  if (pick < 35) submit(b, OPC_READ, lba, count);
  else if (pick < 85) submit(b, OPC_WRITE, lba, count, b.chance(fua));
  else if (pick < 93) submit(b, OPC_DEALLOCATE, lba, count);
  else submit(b, OPC_FLUSH, 0, 0);
}

// Flushed versions at a quiet point, and a read sweep after the next REBUILD that must return
// them. The sweep's results replace the model's state, which a power cut has cleared.
class Flushed {
 public:
  void take(Bench& b) {
    expected.clear();
    units.clear();
    for (uint32_t lba = 0; lba < b.cfg.max_lba; ++lba) {
      Model::LbaState st = b.model->state(lba);
      uint64_t token = st.kind == 1 ? st.token : 0;
      expected[lba] = token;
      auto w = b.model->writes.find(token);
      if (token && w != b.model->writes.end()) units[token] = w->second;
    }
  }

  unsigned check(Bench& b, const char* where) {
    std::set<uint64_t> ids;
    unsigned bad = 0;
    b.model->on_final = [&](const Model::Cmd& done) {
      if (!ids.count(done.command.id)) return;
      auto found = b.model->cmds.find(done.command.id);
      if (found == b.model->cmds.end()) return;
      Model::Cmd& c = *found->second;
      for (uint32_t i = 0; i < c.command.count; ++i) {
        uint32_t lba = c.command.lba + i;
        Model::UnitExpect& u = c.units[i];
        uint8_t kind = u.record == HST_DEALLOCATED ? 0 : u.record == HST_MEDIA_ERROR ? 2 : 1;
        HandleInfo* info = kind == 1 ? b.host->handle(uint32_t(c.command.handle) + i) : nullptr;
        uint64_t token = info ? info->token : 0;
        if (kind == 2 || token != expected[lba]) {
          const char* seen = kind == 2 ? "MEDIA_ERROR" : kind == 0 ? "DEALLOCATED" : "other data";
          if (bad++ < 6)
            b.error("%s: lba %u reads %s (token 0x%llx), its flushed version is token 0x%llx", where, lba, seen,
                    (unsigned long long)token, (unsigned long long)expected[lba]);
        }
        u.kind = kind;
        u.token = token;
        b.model->lbas[lba] = Model::LbaState{kind, token};
        b.model->history[lba].assign(1, token);
        auto unit = units.find(token);
        if (kind == 1 && unit != units.end()) {
          Model::WriteUnit w = unit->second;
          w.programmed = w.freed = w.durable = true;
          b.model->writes[token] = w;
        }
      }
    };
    for (uint32_t lba = 0; lba < b.cfg.max_lba; lba += 32)
      ids.insert(submit(b, OPC_READ, lba, std::min<uint32_t>(32, b.cfg.max_lba - lba)));
    b.run_until([&] { return b.host->idle(); }, IDLE_WAIT, "read sweep after REBUILD");
    b.model->on_final = nullptr;
    b.note("%s: %u of %u lbas read other than their flushed version", where, bad, b.cfg.max_lba);
    return bad;
  }

 private:
  std::unordered_map<uint32_t, uint64_t> expected;
  std::unordered_map<uint64_t, Model::WriteUnit> units;
};

// One journal page program fails on planes 0 and 2 of channel 0 die 1, so those blocks of the
// metadata superblock are grown bad. When truncation frees that superblock, every block it names
// must be erased before it is free, or a later life in the chain would read old journal pages.
void test_trunc_grown_bad(Bench& b) {
  drive(b, 2);
  power_on(b);
  Lives lives(b);
  b.nand->on_accept = [&](const Nand::Job& job) { lives.accept(job); };
  if (!start_format(b)) {
    b.nand->on_accept = nullptr;
    return;
  }
  enable(b, 2);

  for (unsigned i = 0; i < 30; ++i) {
    wait_depth(b, 16, DEPTH_WAIT);
    uint32_t count = uint32_t(b.range(1, 8));
    submit(b, OPC_WRITE, uint32_t(b.range(0, b.cfg.max_lba - count)), count);
  }
  submit(b, OPC_FLUSH, 0, 0);
  wait_idle(b, IDLE_WAIT);

  unsigned target = 0, extra_failures = 0;
  uint64_t failed_at = 0;
  b.nand->fail_program = [&](const Nand::Job& job) -> unsigned {
    if (!failed_at) {
      if (!journal_job(job) || job.channel != 0 || job.die != 1 || (job_planes(job) & 5) != 5) return 0;
      target = b.model->superblock_of(Ppa::from(job.ops[0].ppa));
      failed_at = b.cycle;
      b.note("journal program at %s in superblock %u fails on planes 0 and 2", Ppa::from(job.ops[0].ppa).str().c_str(),
             target);
      return 5;
    }
    if (extra_failures >= 4 || !host_or_relocation_job(job) || !b.chance(0.05)) return 0;
    ++extra_failures;
    unsigned planes = job_planes(job), plane = 0;
    do plane = unsigned(b.range(0, 3));
    while (!((planes >> plane) & 1));
    return 1u << plane;
  };

  // SB_STATE of the failed superblock, looked at between commands
  unsigned returns = 0, last_state = ~0u;
  auto look = [&] {
    if (!failed_at || !target || target == 0xFFFF) return;
    unsigned state = sb_status(b, target) & 7;
    if (state == SB_FREE && last_state != SB_FREE && !lives.live(target)) {
      ++returns;
      check_erased(b, target, "reads free (SB_STATE 0)");
    }
    last_state = state;
  };
  for (unsigned i = 0; i < 700; ++i) {
    random_command(b, 0.2);
    if (i % 8 == 7) look();
  }
  wait_idle(b, IDLE_WAIT);
  if (!failed_at) {
    b.error("no journal program on channel 0 die 1 covered planes 0 and 2, so the fault was never injected");
    b.nand->fail_program = nullptr;
    b.nand->on_accept = nullptr;
    return;
  }

  // writes go on until truncation has freed the failed superblock
  uint64_t more_from = b.cycle;
  while (!lives.ends.count(target)) {
    if (b.cycle - more_from > 1500000) {
      b.error("superblock %u, whose journal program failed at cycle %llu, was not truncated", target,
              (unsigned long long)failed_at);
      break;
    }
    random_command(b, 0.2);
    look();
  }
  b.nand->fail_program = nullptr;
  b.settle(true, 1000000);
  look();

  unsigned state = sb_status(b, target);
  std::string entries;
  for (unsigned plane : planes_in_use(b)) {
    char item[16];
    snprintf(item, sizeof item, " %04x", remap_entry(b, target, plane));
    entries += item;
  }
  b.note("superblock %u: SB_STATE 0x%x, %u lives started and %u ended, %zu planes erased since the last start, "
         "remap%s, %u host or relocation program failures",
         target, state, lives.starts[target], lives.ends[target], lives.erased_planes[target].size(), entries.c_str(),
         extra_failures);

  // every free superblock at the quiet point
  unsigned free_count = 0;
  for (unsigned sb = 1; sb < b.cfg.superblocks; ++sb) {
    if ((sb_status(b, sb) & 7) != SB_FREE) continue;
    ++free_count;
    check_erased(b, sb, "reads free (SB_STATE 0) at the quiet point");
  }
  b.note("%u free superblocks at the quiet point, %u returns of superblock %u seen between commands, %u lives "
         "started with a block not erased",
         free_count, returns, target, lives.dirty);
  drain_log(b, "at the quiet point");
  b.sweep_reads(0, b.cfg.max_lba, 32);
  b.nand->on_accept = nullptr;
}

// With no spares and every block of superblock 5 factory bad, FORMAT must leave that superblock
// retired, and it is never handed out, also after a cut and REBUILD.
void test_format_retired(Bench& b) {
  constexpr unsigned EMPTY = 5;
  drive(b, 0);
  for (unsigned plane : planes_in_use(b)) b.cfg.factory_bad.insert({plane, EMPTY});
  power_on(b);
  for (unsigned plane : planes_in_use(b))
    if (remap_entry(b, EMPTY, plane) != 0xFFFF)
      b.error("the factory remap of superblock %u names block 0x%04x on plane %u", EMPTY,
              remap_entry(b, EMPTY, plane), plane);
  if (!start_format(b)) return;

  // one error for each phase in which the state is wrong
  std::set<std::string> wrong;
  auto expect_retired = [&](const char* when) {
    uint32_t state = sb_status(b, EMPTY);
    if ((state & 7) != SB_RETIRED && wrong.insert(when).second)
      b.error("superblock %u, which has no block, reads SB_STATE 0x%x %s, expected retired (7)", EMPTY, state, when);
  };
  expect_retired("right after FORMAT");
  b.run(2500);
  expect_retired("2,500 cycles after FORMAT");
  enable(b, 2);

  for (uint32_t lba = 0; lba < b.cfg.max_lba; lba += 8) {
    wait_depth(b, 16, DEPTH_WAIT);
    submit(b, OPC_WRITE, lba, 8);
    if (lba % 256 == 248) expect_retired("while the drive is filled");
  }
  for (unsigned i = 0; i < 400; ++i) {
    random_command(b, 0.1);
    if (i % 16 == 15) expect_retired("during random commands");
  }
  b.settle(true, 1000000);
  expect_retired("at the quiet point");
  if (b.model->sb_programmed.count(EMPTY)) b.error("superblock %u was programmed", EMPTY);
  drain_log(b, "at the quiet point");
  b.sweep_reads(0, b.cfg.max_lba, 32);

  b.settle(true, 1000000);
  Flushed flushed;
  flushed.take(b);
  unsigned state = cut_and_rebuild(b);
  if (state != ST_READY) {
    b.error("REBUILD ended in state %u, expected ready", state);
    return;
  }
  expect_retired("after REBUILD");
  flushed.check(b, "after REBUILD");
}

// The collector takes a victim, and every erase of it fails on a drive without spares, so the
// victim has no block left. GC_START 12 starts the collector soon after the fill. After a FLUSH, a quiet point and a cut the REBUILD must end ready with
// that superblock retired, and every flushed lba must read its last write. Six rounds, each from a
// new FORMAT.
void test_cut_empty_victim(Bench& b) {
  drive(b, 0);
  b.cfg.gc_start = 12;
  unsigned present = unsigned(planes_in_use(b).size()), failed_rounds = 0;

  for (unsigned round = 0; round < 6; ++round) {
    b.note("round %u", round);
    if (round == 0) {
      power_on(b);
    } else {
      b.power_cut(8);
      b.cfg.epoch = b.cfg.epoch % 15 + 1;
      b.setup_registers();
    }
    if (!start_format(b)) return;
    enable(b, 2);
    unsigned errors_before = b.errors;

    // the first, second or third collected superblock, by round
    unsigned victim = 0, failures = 0, collections = 0;
    uint64_t last_failure = 0;
    // streams programmed into each superblock since its last erase, as the channel ports show them
    std::map<unsigned, std::set<unsigned>> streams;
    b.nand->on_accept = [&](const Nand::Job& job) {
      unsigned sb = Ppa::from(job.ops[0].ppa).block;
      if (sb == 0 || sb >= b.cfg.superblocks) return;
      if (job.op == NOP_PROGRAM) {
        for (const ChOp& op : job.ops)
          if (!op.pad) streams[sb].insert(Oob::from(op.oob).stream);
        return;
      }
      if (job.op != NOP_ERASE) return;
      bool collected = !streams[sb].empty() && !streams[sb].count(STREAM_META);
      streams.erase(sb);
      if (victim || !collected || ++collections < 1 + round % 3) return;
      victim = sb;
      b.note("round %u: erase of victim superblock %u taken at cycle %llu", round, sb, (unsigned long long)b.cycle);
    };
    b.nand->fail_erase = [&](const Nand::Job& job) {
      if (!victim || Ppa::from(job.ops[0].ppa).block != victim) return false;
      ++failures;
      last_failure = b.cycle;
      return true;
    };

    for (uint32_t lba = 0; lba < b.cfg.max_lba; lba += 8) {
      wait_depth(b, 16, DEPTH_WAIT);
      submit(b, OPC_WRITE, lba, 8);
    }
    uint64_t from = b.cycle;
    while (failures < present || b.cycle < last_failure + 20000) {
      if (b.cycle - from > 1000000) {
        b.error("round %u: %u of %u erases of victim %u failed within 1,000,000 cycles of overwrites", round, failures,
                present, victim);
        break;
      }
      wait_depth(b, 16, DEPTH_WAIT);
      uint32_t count = uint32_t(b.range(1, 4));
      submit(b, OPC_WRITE, uint32_t(b.range(0, b.cfg.max_lba - count)), count);
    }
    b.nand->on_accept = nullptr;
    b.settle(true, 1000000);
    b.nand->fail_erase = nullptr;

    std::vector<LogLine> log = drain_log(b, "at the quiet point");
    unsigned lost = 0;
    for (const LogLine& line : log) lost += line.code == LOG_SB_LOST;
    uint32_t state = sb_status(b, victim);
    b.note("round %u: victim %u, %u erases failed, SB_STATE 0x%x, %u LOG_SB_LOST entries", round, victim, failures,
           state, lost);
    if ((state & 7) != SB_RETIRED)
      b.error("round %u: victim %u with no block reads SB_STATE 0x%x at the quiet point, expected retired (7)", round,
              victim, state);
    if (lost != 1) b.error("round %u: %u LOG_SB_LOST entries, expected one", round, lost);

    Flushed flushed;
    flushed.take(b);
    unsigned rebuilt = cut_and_rebuild(b);
    if (rebuilt != ST_READY) {
      b.error("round %u: REBUILD after a cut with victim %u retired ended in state %u, expected ready", round, victim,
              rebuilt);
      ++failed_rounds;
      continue;
    }
    state = sb_status(b, victim);
    if ((state & 7) != SB_RETIRED)
      b.error("round %u: victim %u reads SB_STATE 0x%x after REBUILD, expected retired (7)", round, victim, state);
    flushed.check(b, "after REBUILD");
    drain_log(b, "after REBUILD");
    failed_rounds += b.errors != errors_before;
  }
  b.note("%u of 6 rounds failed", failed_rounds);
}

}  // namespace

void add_retire_tests(std::map<std::string, TestFn>& table) {
  table["trunc_grown_bad"] = test_trunc_grown_bad;
  table["format_retired"] = test_format_retired;
  table["cut_empty_victim"] = test_cut_empty_victim;
}
