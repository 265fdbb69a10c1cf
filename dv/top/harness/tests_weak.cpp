#include <algorithm>
#include <cstdio>
#include <cstring>

#include "tb.h"

namespace {

constexpr unsigned LOG_PROGRAM_FAIL = 0x04, LOG_ERASE_FAIL = 0x05, LOG_REBUILD_ERRORS = 0x0A, LOG_SB_LOST = 0x0E;
constexpr unsigned LOG_FATAL = 0x80;
constexpr unsigned RECORDS_PER_PAGE = 504;

struct Cut {};


struct Drive {
  unsigned channels = 2, dies = 2, pages = 12, superblocks = 20, spares = 2;
  uint32_t max_lba = 1024, gc_start = 6, reserve = 3, ckpt_interval = 2;
  unsigned t_read = 50, t_program = 600, t_erase = 600;
  std::set<std::pair<unsigned, unsigned>> factory_bad;
};

unsigned plane_index(unsigned channel, unsigned die, unsigned plane) { return 4 * (channel * 8 + die) + plane; }
unsigned plane_index(const Ppa& p) { return plane_index(p.channel, p.die, p.plane); }

uint64_t le64(const std::vector<uint8_t>& bytes, size_t at) {
  uint64_t value = 0;
  memcpy(&value, bytes.data() + at, 8);
  return value;
}

void configure(Bench& b, const Drive& d) {
  Config& cfg = b.cfg;
  cfg.channels = d.channels;
  cfg.dies = d.dies;
  cfg.pages = d.pages;
  cfg.superblocks = d.superblocks;
  cfg.spares = d.spares;
  cfg.max_lba = d.max_lba;
  cfg.gc_start = d.gc_start;
  cfg.reserve = d.reserve;
  cfg.ckpt_interval = d.ckpt_interval;
  cfg.t_read = d.t_read;
  cfg.t_program = d.t_program;
  cfg.t_erase = d.t_erase;
  cfg.factory_bad = d.factory_bad;
  cfg.build_remap();
  cfg.layout();
}

// host traffic

constexpr uint64_t DEPTH_WAIT = 1000000, IDLE_WAIT = 1000000;

void write_range(Bench& b, uint32_t first, uint32_t count, uint32_t per_command) {
  for (uint32_t lba = first; lba < first + count; lba += per_command) {
    wait_depth(b, 16, DEPTH_WAIT);
    submit(b, OPC_WRITE, lba, std::min(per_command, first + count - lba));
  }
}

void overwrite(Bench& b, unsigned commands) {
  for (unsigned i = 0; i < commands; ++i) {
    wait_depth(b, 16, DEPTH_WAIT);
    uint32_t count = uint32_t(b.range(1, 4));
    submit(b, OPC_WRITE, uint32_t(b.range(0, b.cfg.max_lba - count)), count);
    if (i % 16 == 15) submit(b, OPC_FLUSH, 0, 0);
  }
  wait_idle(b, IDLE_WAIT);
}

uint32_t lba_location(Bench& b, uint32_t lba) {
  auto w = b.model->writes.find(b.model->state(lba).token);
  return w == b.model->writes.end() || !w->second.programmed ? 0xFFFFFFFFu : w->second.ppa;
}

// modes

unsigned wait_state(Bench& b, unsigned busy, uint64_t limit, const char* what) {
  uint64_t start = b.cycle;
  for (;;) {
    unsigned state = b.state();
    if (state != busy) {
      b.note("%s left state %u for state %u after %llu cycles", what, busy, state, (unsigned long long)(b.cycle - start));
      return state;
    }
    if (b.cycle - start > limit) {
      b.error("watchdog: %s did not end within %llu cycles", what, (unsigned long long)limit);
      b.note("NAND activity: %s", b.nand->activity().c_str());
      throw TestAbort{std::string("watchdog: ") + what};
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

unsigned format(Bench& b, uint64_t limit) {
  power_on(b);
  b.model->format();
  b.state_hint = ST_FORMATTING;
  if (b.regs->write(reg::CONTROL, 1u << 1) != 0) b.error("FORMAT start refused");
  return wait_state(b, ST_FORMATTING, limit, "FORMAT");
}

// firmware's sequence after a power cut, then ENABLE when the block reaches ready
unsigned rebuild(Bench& b, uint64_t limit = 3000000) {
  b.cfg.epoch = b.cfg.epoch % 15 + 1;
  b.setup_registers();
  b.state_hint = ST_REBUILDING;
  if (b.regs->write(reg::CONTROL, 1u << 2) != 0) b.error("REBUILD start refused");
  unsigned state = wait_state(b, ST_REBUILDING, limit, "REBUILD");
  if (state == ST_READY) enable(b, 4);
  return state;
}

// error log

struct LogLine {
  unsigned code, source, info;
  uint32_t lba, ppa;
};

std::vector<LogLine> drain_log(Bench& b) {
  std::vector<LogLine> out;
  for (;;) {
    unsigned count = b.regs->read(reg::LOG_COUNT) & 63;
    if (!count) break;
    for (unsigned i = 0; i < count; ++i) {
      uint32_t h0 = b.regs->read(reg::LOG_HEAD0), h1 = b.regs->read(reg::LOG_HEAD1), h2 = b.regs->read(reg::LOG_HEAD2);
      b.regs->write(reg::LOG_POP, 1);
      out.push_back({h0 & 0xFF, (h0 >> 8) & 15, h0 >> 12, h1, h2});
    }
  }
  b.model->expected_log.clear();
  return out;
}

unsigned count_code(const std::vector<LogLine>& log, unsigned code) {
  unsigned n = 0;
  for (const LogLine& line : log) n += line.code == code;
  return n;
}

void show_log(Bench& b, const std::vector<LogLine>& log, const char* where) {
  for (const LogLine& line : log)
    b.note("%s: log code 0x%02x source %u info 0x%05x lba 0x%08x ppa 0x%08x", where, line.code, line.source, line.info,
           line.lba, line.ppa);
}

// What every lba may read after a rebuild: its version when the block was last quiet after a
// FLUSH, and any write in flight at the cut.
class Recovery {
 public:
  std::unordered_map<uint32_t, std::vector<uint64_t>> allowed;
  std::unordered_map<uint64_t, Model::WriteUnit> units;
  unsigned lost = 0, wrong = 0, media = 0;

  void take(Bench& b) {
    allowed.clear();
    units.clear();
    for (uint32_t lba = 0; lba < b.cfg.max_lba; ++lba) {
      Model::LbaState st = b.model->state(lba);
      uint64_t token = st.kind == 1 ? st.token : 0;
      allowed[lba] = {token};
      keep(b, token);
    }
  }

  void allow(Bench& b, uint32_t lba, uint64_t token) {
    auto& list = allowed[lba];
    if (std::find(list.begin(), list.end(), token) == list.end()) list.push_back(token);
    keep(b, token);
  }

  // a read sweep of every lba, judged here so that the model takes what the block now holds
  void check(Bench& b, const char* where) {
    std::set<uint64_t> ids;
    unsigned before = lost + wrong + media, shown = 0;

    // the slot each sweep read came from, where the model takes the data to be
    std::unordered_map<uint32_t, uint32_t> read_at;
    auto outer = b.nand->on_accept;
    b.nand->on_accept = [&](const Nand::Job& job) {
      if (outer) outer(job);
      if (job.op == NOP_READ) read_at[job.ops[0].handle] = job.ops[0].ppa;
    };
    b.model->on_final = [&](const Model::Cmd& done) {
      if (!ids.count(done.command.id)) return;
      auto it = b.model->cmds.find(done.command.id);
      if (it == b.model->cmds.end()) return;
      Model::Cmd& c = *it->second;
      for (uint32_t i = 0; i < c.command.count; ++i) {
        uint32_t lba = c.command.lba + i;
        Model::UnitExpect& u = c.units[i];
        uint8_t kind = 1;
        uint64_t token = 0;
        if (u.record == HST_DEALLOCATED) {
          kind = 0;
        } else if (u.record == HST_MEDIA_ERROR) {
          kind = 2;
        } else {
          HandleInfo* info = b.host->handle(uint32_t(c.command.handle) + i);
          token = info ? info->token : 0;
        }
        const auto& list = allowed[lba];
        bool ok = kind != 2 && std::find(list.begin(), list.end(), token) != list.end();
        if (!ok) {
          ++(kind == 2 ? media : kind == 0 ? lost : wrong);
          if (shown++ < 6) {
            const char* seen = kind == 2 ? "MEDIA_ERROR" : kind == 0 ? "DEALLOCATED" : "data";
            b.error("%s: lba %u reads %s (token 0x%llx), its flushed version is token 0x%llx", where, lba, seen,
                    (unsigned long long)token, (unsigned long long)list[0]);
          }
        }
        u.kind = kind;
        u.token = token;
        b.model->lbas[lba] = Model::LbaState{kind, token};
        b.model->history[lba].assign(1, token);
        auto unit = units.find(token);
        if (kind == 1 && unit != units.end()) {
          Model::WriteUnit w = unit->second;
          auto at = read_at.find(uint32_t(c.command.handle) + i);
          if (at != read_at.end()) w.ppa = at->second;
          w.programmed = w.freed = w.durable = true;
          b.model->writes[token] = w;
          b.model->block_tokens[Model::block_key(Ppa::from(w.ppa))].insert(token);
        }
      }
    };
    for (uint32_t lba = 0; lba < b.cfg.max_lba; lba += 32) ids.insert(submit(b, OPC_READ, lba, std::min<uint32_t>(32, b.cfg.max_lba - lba)));
    b.run_until([&] { return b.host->idle(); }, 2000000, "read sweep after rebuild");
    b.model->on_final = nullptr;
    b.nand->on_accept = outer;
    unsigned bad = lost + wrong + media - before;
    b.note("%s: %u of %u lbas read other than their flushed version (%u lost, %u other data, %u media errors in all)",
           where, bad, b.cfg.max_lba, lost, wrong, media);
  }

 private:
  void keep(Bench& b, uint64_t token) {
    if (!token) return;
    auto w = b.model->writes.find(token);
    if (w != b.model->writes.end()) units[token] = w->second;
  }
};

// highest sequence number of a readable slot on NAND, of every kind but pads and the anchor
uint64_t readable_sequence(Bench& b, uint32_t& where) {
  const Config& cfg = b.cfg;
  uint64_t top = 0;
  Ppa at;
  for (at.channel = 0; at.channel < cfg.channels; ++at.channel)
    for (at.die = 0; at.die < cfg.dies; ++at.die)
      for (at.plane = 0; at.plane < PLANES; ++at.plane)
        for (at.block = 0; at.block < 1024; ++at.block) {
          at.page = 0;
          at.slot = 0;
          if (!b.nand->slot_at(at.pack())) continue;
          for (at.page = 0; at.page < cfg.pages; ++at.page)
            for (at.slot = 0; at.slot < SLOTS_PER_PAGE; ++at.slot) {
              const Nand::Slot* s = b.nand->slot_at(at.pack());
              if (!s || s->state != 1) continue;
              Oob oob = Oob::from(s->oob);
              if (!oob.crc_ok() || oob.kind == KIND_PAD || oob.kind == KIND_ANCHOR || oob.seq < top) continue;
              top = oob.seq;
              where = at.pack();
            }
        }
  return top;
}

// slot of a program job that holds the done record of a copy of the segment, or -1
int record_slot(const Nand::Job& job, unsigned segment) {
  if (job.op != NOP_PROGRAM) return -1;
  for (size_t i = 0; i < job.ops.size() && i < job.source.size(); ++i) {
    if (job.ops[i].pad || Oob::from(job.ops[i].oob).kind != KIND_JOURNAL || !job.source[i].bytes) continue;
    const auto& bytes = *job.source[i].bytes;
    if (bytes.size() < 4096) continue;
    uint64_t count = std::min<uint64_t>(le64(bytes, 40), RECORDS_PER_PAGE);
    for (uint64_t r = 0; r < count; ++r) {
      uint64_t record = le64(bytes, 64 + 8 * r);
      if ((record >> 60) == 15 && ((record >> 56) & 15) == 7 && ((record >> 32) & 0xFFFF) == segment) return int(i);
    }
  }
  return -1;
}

// Blocks of every superblock fail their erase in FORMAT and are replaced by spares, so the
// metadata superblocks hold spares. Flushed data must survive a cut and REBUILD.
void test_weak_meta_spare(Bench& b) {
  Drive d;
  configure(b, d);
  // Metadata groups fill plane 0 of each die, so superblocks 1 and 2 lose plane 0 on every die,
  // one for each spare, and every later superblock one block on the other planes.
  std::set<std::pair<unsigned, unsigned>> aimed, failed;
  std::vector<unsigned> others;
  for (unsigned channel = 0; channel < d.channels; ++channel)
    for (unsigned die = 0; die < d.dies; ++die) {
      aimed.insert({plane_index(channel, die, 0), 1});
      aimed.insert({plane_index(channel, die, 0), 2});
      for (unsigned plane = 1; plane < PLANES; ++plane) others.push_back(plane_index(channel, die, plane));
    }
  for (unsigned sb = 3; sb < d.superblocks; ++sb) aimed.insert({others[(sb - 3) % others.size()], sb});
  b.nand->fail_erase = [&](const Nand::Job& job) {
    Ppa q = Ppa::from(job.ops[0].ppa);
    std::pair<unsigned, unsigned> key{plane_index(q), q.block};
    return aimed.count(key) && failed.insert(key).second;
  };
  b.bring_up();
  b.nand->fail_erase = nullptr;
  if (failed.size() != aimed.size()) b.error("%zu of %zu aimed FORMAT erases failed", failed.size(), aimed.size());
  std::vector<LogLine> log = drain_log(b);
  if (count_code(log, LOG_ERASE_FAIL) != failed.size())
    b.error("FORMAT logged %u erase failures for %zu failed erases", count_code(log, LOG_ERASE_FAIL), failed.size());

  unsigned spare_pages = 0, journal_shown = 0;
  std::set<unsigned> spare_blocks;
  b.nand->on_accept = [&](const Nand::Job& job) {
    if (job.op != NOP_PROGRAM) return;
    for (const ChOp& op : job.ops) {
      Ppa q = Ppa::from(op.ppa);
      if (op.pad || Oob::from(op.oob).kind != KIND_JOURNAL) continue;
      if (journal_shown++ < 8) b.note("journal slot at %s", q.str().c_str());
      if (q.block < 1024 - d.spares) continue;
      ++spare_pages;
      spare_blocks.insert(plane_index(q) * 1024 + q.block);
    }
  };
  write_range(b, 0, d.max_lba, 8);
  for (unsigned round = 0; round < 6; ++round) overwrite(b, 64);
  b.settle();
  b.nand->on_accept = nullptr;
  b.note("%u journal slots went to %zu spare blocks", spare_pages, spare_blocks.size());
  if (!spare_pages) b.error("no journal page was placed in a spare block, so the case missed its phase");

  Recovery recovery;
  recovery.take(b);
  b.power_cut(8);
  unsigned state = rebuild(b);
  log = drain_log(b);
  show_log(b, log, "after REBUILD");
  if (state != ST_READY) {
    b.error("REBUILD ended in state %u, expected ready", state);
    return;
  }
  recovery.check(b, "after REBUILD with metadata in spare blocks");
}

// an anchor record with a good magic in either anchor block
bool anchor_on_nand(Bench& b) {
  for (unsigned plane = 0; plane < 2; ++plane) {
    Ppa at;
    at.plane = plane;
    at.block = b.cfg.remap[plane_index(0, 0, plane)];
    for (unsigned wordline = 0; wordline < b.cfg.pages / 3; ++wordline) {
      at.page = 3 * wordline;
      const Nand::Slot* s = b.nand->slot_at(at.pack());
      if (s && s->state == 1 && s->content.bytes && s->content.bytes->size() >= 4096 &&
          le64(*s->content.bytes, 0) == 0x4D4654414E430002ull)
        return true;
    }
  }
  return false;
}

// FORMAT with the anchor failing: the first anchor program (0), every erase of anchor block A
// (1), or every erase of both anchor blocks (2)
void anchor_case(Bench& b, unsigned fault) {
  Drive d;
  configure(b, d);
  unsigned block_a = b.cfg.remap[plane_index(0, 0, 0)], block_b = b.cfg.remap[plane_index(0, 0, 1)];
  unsigned program_fails = 0, erase_fails = 0;
  b.nand->fail_program = [&](const Nand::Job& job) -> unsigned {
    if (fault != 0 || program_fails) return 0;
    for (const ChOp& op : job.ops)
      if (!op.pad && Oob::from(op.oob).kind == KIND_ANCHOR) {
        ++program_fails;
        return 1u << Ppa::from(op.ppa).plane;
      }
    return 0;
  };
  b.nand->fail_erase = [&](const Nand::Job& job) {
    Ppa q = Ppa::from(job.ops[0].ppa);
    if (q.channel != 0 || q.die != 0) return false;
    bool hit = (fault >= 1 && q.plane == 0 && q.block == block_a) || (fault == 2 && q.plane == 1 && q.block == block_b);
    erase_fails += hit;
    return hit;
  };

  unsigned state = format(b, 400000);
  std::vector<LogLine> log = drain_log(b);
  show_log(b, log, "after FORMAT");
  b.note("%u anchor programs and %u anchor erases failed", program_fails, erase_fails);
  if (fault == 0 && !program_fails) b.error("no anchor program was seen, so the case missed its phase");
  if (fault != 0 && !erase_fails) b.error("no anchor erase was seen, so the case missed its phase");
  if (fault == 2) {
    if (state != ST_FAILED) b.error("FORMAT with both anchor blocks failing ended in state %u, expected failed", state);
    if (!count_code(log, LOG_FATAL)) b.error("FORMAT with both anchor blocks failing logged no LOG_FATAL entry");
    return;
  }
  if (state != ST_READY) {
    b.error("FORMAT ended in state %u, expected ready", state);
    return;
  }
  unsigned code = fault == 0 ? LOG_PROGRAM_FAIL : LOG_ERASE_FAIL;
  if (!count_code(log, code)) b.error("FORMAT logged no entry of code 0x%02x for the anchor's failure", code);
  if (!anchor_on_nand(b)) b.error("FORMAT reached ready with no anchor record on NAND");

  // a cut right after FORMAT, which must leave an empty namespace
  Recovery recovery;
  recovery.take(b);
  b.power_cut(8);
  state = rebuild(b);
  log = drain_log(b);
  show_log(b, log, "after the REBUILD that follows FORMAT");
  if (state != ST_READY) {
    b.error("REBUILD right after FORMAT with a failed anchor ended in state %u, expected ready", state);
    return;
  }
  recovery.check(b, "after the REBUILD that follows FORMAT");

  write_range(b, 0, d.max_lba, 8);
  overwrite(b, 64);
  b.settle();
  recovery.take(b);
  b.power_cut(8);
  state = rebuild(b);
  log = drain_log(b);
  show_log(b, log, "after REBUILD");
  if (state != ST_READY) {
    b.error("REBUILD after FORMAT with a failed anchor ended in state %u, expected ready", state);
    return;
  }
  recovery.check(b, "after REBUILD");
}

void test_weak_anchor_program(Bench& b) { anchor_case(b, 0); }
void test_weak_anchor_erase(Bench& b) { anchor_case(b, 1); }
void test_weak_anchor_both(Bench& b) { anchor_case(b, 2); }

// Every erase of one superblock fails on a drive without spares. The superblock must never be
// programmed again nor come back to the free pool.
void test_weak_erase_no_spare(Bench& b) {
  Drive d;
  d.superblocks = 16;
  d.spares = 0;
  d.max_lba = 2048;
  configure(b, d);
  b.bring_up();

  unsigned target = 0, failed = 0, shown = 0;
  uint64_t failed_at = 0;
  b.nand->on_accept = [&](const Nand::Job& job) {
    Ppa first = Ppa::from(job.ops[0].ppa);
    if (job.op == NOP_ERASE && !target && first.block != 0 && first.block < d.superblocks) target = first.block;
    if (job.op != NOP_PROGRAM || !target) return;
    for (const ChOp& op : job.ops) {
      Ppa q = Ppa::from(op.ppa);
      if (q.block == target && shown++ < 4)
        b.error("PROGRAM of %s after every erase of superblock %u failed on a drive without spares", q.str().c_str(),
                target);
    }
  };
  b.nand->fail_erase = [&](const Nand::Job& job) {
    if (!target || Ppa::from(job.ops[0].ppa).block != target) return false;
    if (!failed_at) failed_at = b.cycle;
    ++failed;
    return true;
  };
  std::mt19937_64 trace(b.rng());
  churn(b, trace, [&] { return failed_at && b.cycle > failed_at + 400000; }, 1500000,
        "an erase of a collected or truncated superblock");
  b.settle(true, 1000000);
  b.nand->on_accept = nullptr;
  b.nand->fail_erase = nullptr;

  unsigned present = d.channels * d.dies * PLANES;
  uint32_t state = sb_state(b, target) & 7;
  std::vector<LogLine> log = drain_log(b);
  show_log(b, log, "after the erase failures");
  b.note("superblock %u: %u erases failed from cycle %llu, SB_STATE %u", target, failed,
         (unsigned long long)failed_at, state);
  if (failed < present) b.error("%u erases of superblock %u failed, it has %u present blocks", failed, target, present);
  if (state != 7) b.error("superblock %u reads SB_STATE %u with no block left, expected retired (7)", target, state);
  unsigned named = 0;
  for (const LogLine& line : log) named += line.code == LOG_ERASE_FAIL && Ppa::from(line.ppa).block == target;
  if (named < failed) b.error("%u erase failure entries name superblock %u, %u erases failed", named, target, failed);
  unsigned lost = 0;
  for (const LogLine& line : log) lost += line.code == LOG_SB_LOST && (line.info & 0x3FF) == target;
  if (lost != 1) b.error("%u LOG_SB_LOST entries name superblock %u, expected one", lost, target);
}

// Host reads at a high random rate over more beats of read counts than the counters cache. After
// the block is quiet, every count in DRAM equals the reads that completed on its block. The
// eviction pass reads 32 other beats one at a time, so that no beat of the burst is still held
// in the counter cache of 16 lines.
void test_weak_read_count(Bench& b) {
  Drive d;
  d.superblocks = 48;
  d.max_lba = 18000;
  d.gc_start = 3;
  d.reserve = 2;
  d.t_read = 20;
  d.ckpt_interval = 64;
  configure(b, d);
  b.bring_up();
  write_range(b, 0, d.max_lba, 32);
  b.settle();
  b.note("fill done");

  std::vector<uint32_t> burst;
  std::map<std::pair<unsigned, unsigned>, uint32_t> eviction;  // (plane, beat): an lba there
  for (uint32_t lba = 0; lba < d.max_lba; ++lba) {
    uint32_t ppa = lba_location(b, lba);
    if (ppa == 0xFFFFFFFFu) continue;
    Ppa p = Ppa::from(ppa);
    if (p.block < 16) burst.push_back(lba);
    else if (p.block < 32) eviction[{plane_index(p), p.block / 8}] = lba;
  }
  b.note("%zu lbas in blocks below 16, %zu beats for the eviction pass", burst.size(), eviction.size());
  if (burst.size() < 1000 || eviction.size() < 32) {
    b.error("the fill left %zu lbas in the burst blocks and %zu eviction beats, too few for the case", burst.size(),
            eviction.size());
    return;
  }

  std::map<std::pair<unsigned, unsigned>, uint64_t> reads;  // (plane, block): completed host reads
  b.nand->on_complete = [&](const Nand::Job& job) {
    if (job.op != NOP_READ) return;
    HandleInfo* h = b.host->handle(job.ops[0].handle);
    if (!h || h->use != HandleUse::HOST_READ) return;
    Ppa p = Ppa::from(job.ops[0].ppa);
    ++reads[{plane_index(p), p.block}];
  };
  const unsigned total = 12000;
  uint64_t start = b.cycle;
  for (unsigned i = 0; i < total; ++i) {
    wait_depth(b, 64, DEPTH_WAIT);
    submit(b, OPC_READ, burst[b.range(0, burst.size() - 1)], 1);
  }
  wait_idle(b, IDLE_WAIT);
  double rate = 150.0 * total / double(b.cycle - start);
  b.note("%u random reads in %llu cycles, %.1f completions per 150 cycles", total,
         (unsigned long long)(b.cycle - start), rate);
  if (rate <= 8.0) b.error("the burst ran at %.1f reads per 150 cycles, not above the counters' miss rate", rate);

  for (unsigned pass = 0; pass < 2; ++pass)
    for (auto& kv : eviction) {
      submit(b, OPC_READ, kv.second, 1);
      wait_idle(b, IDLE_WAIT);
      b.run(400);
    }
  b.settle(false);
  b.nand->on_complete = nullptr;

  uint64_t base = b.cfg.region_base + 4096ull * b.cfg.wear_page;
  unsigned differ = 0, over = 0;
  uint64_t missing = 0;
  std::set<unsigned> plane_set;
  for (auto& kv : eviction) plane_set.insert(kv.first.first);
  for (unsigned plane : plane_set)
    for (unsigned block = 0; block < 32; ++block) {
      uint32_t got = b.ddr->read32(base + 4ull * (1024 * plane + block));
      auto it = reads.find({plane, block});
      uint64_t want = it == reads.end() ? 0 : it->second;
      if (got > want && over++ < 4)
        b.error("read count of plane %u block %u is %u in DRAM, only %llu reads completed", plane, block, got,
                (unsigned long long)want);
      if (block >= 16 || got == want) continue;
      missing += want > got ? want - got : 0;
      if (differ++ < 6)
        b.error("read count of plane %u block %u is %u in DRAM, %llu reads completed", plane, block, got,
                (unsigned long long)want);
    }
  if (differ) b.error("%u burst blocks hold counts below their reads, %llu reads uncounted", differ, (unsigned long long)missing);
}

// Reads of a slot on the spare that replaced a factory bad block reach RD_LIMIT, so the superblock
// that holds the spare must be refreshed.
void test_weak_read_spare(Bench& b) {
  Drive d;
  d.max_lba = 8192;
  d.gc_start = 3;
  d.reserve = 2;
  d.ckpt_interval = 64;
  const unsigned plane = plane_index(0, 0, 2), other_plane = plane_index(1, 1, 3);
  d.factory_bad = {{plane, 6}, {plane, 7}, {other_plane, 10}};
  configure(b, d);
  b.bring_up();
  write_range(b, 0, d.max_lba, 32);
  b.settle();

  // the first closed superblock with data on its spare
  uint32_t lba = 0xFFFFFFFFu;
  unsigned owner = 0, spare = 0;
  for (auto& bad : d.factory_bad) {
    unsigned sb = bad.second, block = b.cfg.remap[512 * sb + bad.first];
    uint32_t state = sb_state(b, sb) & 7;
    if (lba != 0xFFFFFFFFu || (state != 2 && state != 3)) continue;
    for (uint32_t l = 0; l < d.max_lba && lba == 0xFFFFFFFFu; ++l) {
      uint32_t ppa = lba_location(b, l);
      if (ppa == 0xFFFFFFFFu) continue;
      Ppa p = Ppa::from(ppa);
      if (plane_index(p) == bad.first && p.block == block) {
        lba = l;
        owner = sb;
        spare = block;
      }
    }
  }
  if (lba == 0xFFFFFFFFu) {
    for (unsigned sb = 1; sb < d.superblocks; ++sb)
      b.note("superblock %u: SB_STATE 0x%x, %zu live lbas", sb, sb_state(b, sb), live_lbas(b, sb).size());
    b.error("no closed superblock holds data on a spare block, so the case missed its phase");
    return;
  }
  const uint32_t limit = 200;
  b.regs->write(reg::RD_LIMIT, limit);
  uint64_t erased = b.model->erased_superblocks[owner];
  for (uint32_t i = 0; i < limit; ++i) {
    wait_depth(b, 4, DEPTH_WAIT);
    submit(b, OPC_READ, lba, 1);
  }
  wait_idle(b, IDLE_WAIT);
  b.note("%u reads of lba %u on spare block %u in superblock %u", limit, lba, spare, owner);
  uint64_t start = b.cycle;
  b.run_until([&] { return b.model->erased_superblocks[owner] > erased || b.cycle - start > 600000; }, 700000,
              "read-disturb window");
  if (b.model->erased_superblocks[owner] == erased)
    b.error("superblock %u was not refreshed within 600,000 cycles of %u reads of its spare block at RD_LIMIT %u", owner,
            limit, limit);
}

// Every read of one block-remap beat answers SLVERR during REBUILD. The beat holds the entry of a
// spare that replaced a factory bad block. REBUILD must end failed with a log entry, or end ready
// with that spare still held, so that a later erase failure on the plane takes the other spare.
void test_weak_remap_slverr(Bench& b) {
  Drive d;
  d.max_lba = 2048;
  const unsigned plane = plane_index(1, 0, 1), owner = 15;
  d.factory_bad = {{plane, owner}};
  configure(b, d);
  unsigned held = b.cfg.remap[512 * owner + plane];
  b.bring_up();
  write_range(b, 0, d.max_lba, 8);
  overwrite(b, 64);
  b.settle();
  Recovery recovery;
  recovery.take(b);
  b.power_cut(8);

  uint64_t remap_base = b.cfg.region_base + 4096ull * b.cfg.remap_page;
  uint64_t beat = (remap_base + 2ull * (512 * owner + plane)) >> 5;
  size_t served = b.ddr->slverr_served.size();
  b.ddr->slverr_read_beats.insert(beat);
  unsigned state = rebuild(b);
  b.ddr->slverr_read_beats.erase(beat);
  unsigned errors = 0;
  for (size_t i = served; i < b.ddr->slverr_served.size(); ++i) errors += b.ddr->slverr_served[i].beat == beat;
  std::vector<LogLine> log = drain_log(b);
  show_log(b, log, "after REBUILD");
  b.note("%u reads of the remap beat of superblock %u plane %u answered SLVERR", errors, owner, plane);
  if (!errors) b.error("REBUILD never read the remap beat of superblock %u, so the case missed its phase", owner);
  if (state == ST_FAILED) {
    if (!count_code(log, LOG_FATAL) && !count_code(log, LOG_REBUILD_ERRORS))
      b.error("REBUILD ended failed without a log entry");
    return;
  }
  if (state != ST_READY) {
    b.error("REBUILD ended in state %u", state);
    return;
  }
  recovery.check(b, "after REBUILD with remap read errors");

  // an erase failure on the plane in another superblock
  unsigned victim = 0;
  b.nand->fail_erase = [&](const Nand::Job& job) {
    Ppa q = Ppa::from(job.ops[0].ppa);
    if (victim || plane_index(q) != plane || q.block == 0 || q.block >= d.superblocks || q.block == owner) return false;
    victim = q.block;
    return true;
  };
  std::mt19937_64 trace(b.rng());
  churn(b, trace, [&] { return victim != 0; }, 3000000, "an erase on the plane of the held spare");
  b.nand->fail_erase = nullptr;
  auto entry = [&](unsigned sb) {
    uint16_t value = 0;
    b.ddr->read_bytes(remap_base + 2ull * (512 * sb + plane), reinterpret_cast<uint8_t*>(&value), 2);
    return value;
  };
  churn(b, trace, [&] { return entry(victim) != victim; }, 1000000, "the remap entry of the failed erase");
  uint16_t given = entry(victim);
  b.note("erase failure of block %u on plane %u replaced by 0x%04x", victim, plane, given);
  if (given == held)
    b.error("the erase failure in superblock %u took spare %u of plane %u, which superblock %u holds", victim, given,
            plane, owner);
  b.settle(true, 1000000);
}

// Copies of segment 0 whose done records are cut by power loss, round after round, so that the
// table page has several copies newer than the one the durable record names. Every rebuild must
// load that copy, and programs after it must number above every readable slot on NAND, including
// the metadata slots of the torn group that landed after the torn record.
void test_weak_ckpt_copies(Bench& b) {
  Drive d;
  d.max_lba = 1024;
  configure(b, d);
  b.bring_up();
  write_range(b, 0, d.max_lba, 8);
  b.settle();
  Recovery recovery;
  recovery.take(b);

  uint64_t cut_at = 0, torn_job = ~0ull, durable_records = 0;
  int torn_slot = -1;
  bool armed = false;
  b.each_cycle = [&] {
    if (cut_at && b.cycle >= cut_at) {
      cut_at = 0;
      throw Cut{};
    }
  };
  b.nand->on_start = [&](const Nand::Job& job) {
    int slot = record_slot(job, 0);
    if (slot < 0 || !armed || cut_at) return;
    torn_job = job.id;
    torn_slot = slot;
    cut_at = b.cycle + b.range(1, d.t_program - 1);
  };
  b.nand->on_complete = [&](const Nand::Job& job) {
    if (job.cpl.status == CST_CLEAN && record_slot(job, 0) >= 0) ++durable_records;
  };
  b.nand->tear_page = [&](const Nand::Job& job, size_t op) -> unsigned {
    if (job.id != torn_job) return unsigned(b.range(0, 3));
    return int(op) == torn_slot ? 0u : 1u;
  };

  uint64_t floor = 0;
  uint32_t floor_at = 0;
  unsigned reused = 0;
  std::function<void(const Nand::Job&)> sequence_check = [&](const Nand::Job& job) {
    if (job.op != NOP_PROGRAM) return;
    for (const ChOp& op : job.ops) {
      Oob oob = Oob::from(op.oob);
      if (op.pad || oob.kind == KIND_ANCHOR || oob.kind == KIND_PAD || oob.seq > floor) continue;
      if (reused++ < 4)
        b.error("%s of kind %u takes sequence number %llu after rebuild, a readable slot on NAND holds %llu",
                Ppa::from(op.ppa).str().c_str(), oob.kind, (unsigned long long)oob.seq, (unsigned long long)floor);
    }
  };
  b.nand->on_accept = sequence_check;

  // flushed traffic one command at a time, so that the version of every lba is known at the cut
  uint32_t pending_lba = 0, pending_count = 0;
  auto step = [&] {
    pending_count = uint32_t(b.range(1, 4));
    pending_lba = uint32_t(b.range(0, d.max_lba - pending_count));
    submit(b, OPC_WRITE, pending_lba, pending_count);
    wait_idle(b, IDLE_WAIT);
    submit(b, OPC_FLUSH, 0, 0);
    wait_idle(b, IDLE_WAIT);
    recovery.take(b);
    pending_count = 0;
  };
  uint64_t start = b.cycle;
  while (!durable_records) {
    if (b.cycle - start > 2000000) {
      b.error("watchdog: no checkpoint record of segment 0 completed within 2,000,000 cycles");
      throw TestAbort{"watchdog: a durable checkpoint record"};
    }
    step();
  }
  for (unsigned i = 0; i < 8; ++i) step();

  // Cuts stay armed through rebuild, the sweep and the FLUSH after it, so that no copy of
  // segment 0 completes its record between two cuts.
  const unsigned rounds = 5;
  unsigned torn = 0;
  uint64_t records_at_arm = durable_records, records_at_cut = durable_records;
  armed = true;
  auto after_cut = [&] {
    records_at_cut = durable_records;
    b.model->on_final = nullptr;
    b.nand->on_accept = sequence_check;
    for (uint32_t i = 0; i < pending_count; ++i) {
      Model::LbaState st = b.model->state(pending_lba + i);
      recovery.allow(b, pending_lba + i, st.kind == 1 ? st.token : 0);
    }
    pending_count = 0;
    b.power_cut(8);
    ++torn;
    floor = readable_sequence(b, floor_at);
    const Nand::Slot* top = b.nand->slot_at(floor_at);
    b.note("cut %u in the program of a segment 0 record, highest readable sequence number %llu at %s (kind %u)", torn,
           (unsigned long long)floor, Ppa::from(floor_at).str().c_str(), top ? Oob::from(top->oob).kind : 0u);
  };
  bool failed = false;
  while (torn < rounds && !failed) {
    try {
      for (unsigned n = 0; n < 400; ++n) step();
      b.error("no copy of segment 0 reached its done record within 400 flushed writes");
      break;
    } catch (const Cut&) {
      after_cut();
    }
    for (bool again = true; again && !failed;) {
      again = false;
      armed = torn < rounds;
      try {
        unsigned state = rebuild(b);
        std::vector<LogLine> log = drain_log(b);
        // Torn programs after the last durable page may only cost LOG_SCAN_SKIP entries.
        for (const LogLine& line : log)
          if (line.code == LOG_REBUILD_ERRORS)
            b.error("cut %u: REBUILD logged errors of steps 0x%x with no fault but the torn record", torn, line.lba);
          else if (line.code != 0x09)
            b.note("cut %u: log code 0x%02x info 0x%05x lba 0x%08x", torn, line.code, line.info, line.lba);
        if (state != ST_READY) {
          b.error("cut %u: REBUILD ended in state %u, expected ready", torn, state);
          failed = true;
          break;
        }
        recovery.check(b, "after a cut at a checkpoint record");
        b.settle();
        recovery.take(b);
      } catch (const Cut&) {
        after_cut();
        again = true;
      }
    }
  }
  armed = false;
  if (records_at_cut != records_at_arm)
    b.error("%llu records of segment 0 completed between the cuts, so the table page gained fewer newer copies",
            (unsigned long long)(records_at_cut - records_at_arm));
  b.each_cycle = nullptr;
  b.nand->on_start = nullptr;
  b.nand->on_complete = nullptr;
  b.nand->on_accept = nullptr;
  b.nand->tear_page = nullptr;
  b.note("%u records of segment 0 torn, %llu completed", torn, (unsigned long long)durable_records);
}

}  // namespace

void add_weak_tests(std::map<std::string, TestFn>& table) {
  table["weak_meta_spare"] = test_weak_meta_spare;
  table["weak_anchor_program"] = test_weak_anchor_program;
  table["weak_anchor_erase"] = test_weak_anchor_erase;
  table["weak_anchor_both"] = test_weak_anchor_both;
  table["weak_erase_no_spare"] = test_weak_erase_no_spare;
  table["weak_read_count"] = test_weak_read_count;
  table["weak_read_spare"] = test_weak_read_spare;
  table["weak_remap_slverr"] = test_weak_remap_slverr;
  table["weak_ckpt_copies"] = test_weak_ckpt_copies;
}
