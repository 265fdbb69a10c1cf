#include <algorithm>
#include <cstdio>
#include <cstring>

#include "tb.h"

namespace {

constexpr unsigned LOG_AXI_ERROR = 0x03, LOG_POISONED = 0x02, LOG_POISON_READ = 0x0B;
constexpr unsigned SOURCE_XLATE = 2, SOURCE_JOURNAL = 7;
constexpr unsigned RESP_SLVERR = 2, RESP_DECERR = 3;
constexpr uint64_t IDLE_WAIT = 400000;

// two channels of two dies, 16 superblocks of 12 pages, fast NAND and a short DRAM latency
void standard_drive(Bench& b, uint32_t max_lba = 1024) {
  Config& cfg = b.cfg;
  cfg.channels = 2;
  cfg.dies = 2;
  cfg.superblocks = 16;
  cfg.pages = 12;
  cfg.spares = 2;
  cfg.max_lba = max_lba;
  cfg.ckpt_interval = 4;
  cfg.t_read = 40;
  cfg.t_program = 200;
  cfg.t_erase = 150;
  cfg.build_remap();
  cfg.layout();
  b.ddr->latency = 10;
  b.ddr->jitter = 50;
}

uint64_t table_address(Bench& b, uint32_t lba) { return b.cfg.region_base + 4096ull * b.cfg.table_page + 4ull * lba; }

uint64_t journal_base(Bench& b) { return b.cfg.region_base + 4096ull * b.cfg.journal_page; }

bool in_journal(Bench& b, uint64_t addr) { return addr >= journal_base(b) && addr < journal_base(b) + 4096ull * 261; }

void random_traffic(Bench& b, std::mt19937_64& trace, unsigned commands, uint32_t span) {
  for (unsigned i = 0; i < commands; ++i) {
    wait_depth(b, 8, IDLE_WAIT);
    unsigned pick = unsigned(trace() % 100);
    uint32_t count = uint32_t(1 + trace() % 8);
    uint32_t lba = uint32_t(trace() % (span - count + 1));
    if (pick < 35) submit(b, OPC_READ, lba, count);
    else if (pick < 85) submit(b, OPC_WRITE, lba, count, trace() % 10 == 0);
    else if (pick < 93) submit(b, OPC_DEALLOCATE, lba, count);
    else submit(b, OPC_FLUSH, 0, 0);
  }
  wait_idle(b, IDLE_WAIT);
}

struct LogLine {
  unsigned code, source, info;
  uint32_t lba, ppa;
};

std::vector<LogLine> drain_log(Bench& b) {
  std::vector<LogLine> out;
  for (unsigned count; (count = b.regs->read(reg::LOG_COUNT) & 63) != 0;)
    for (unsigned i = 0; i < count; ++i) {
      uint32_t h0 = b.regs->read(reg::LOG_HEAD0), h1 = b.regs->read(reg::LOG_HEAD1), h2 = b.regs->read(reg::LOG_HEAD2);
      b.regs->write(reg::LOG_POP, 1);
      out.push_back({h0 & 0xFF, (h0 >> 8) & 15, h0 >> 12, h1, h2});
    }
  b.model->expected_log.clear();
  return out;
}

void show_log(Bench& b, const std::vector<LogLine>& log) {
  for (const LogLine& line : log)
    b.note("log code 0x%02x source %u info 0x%05x lba 0x%08x ppa 0x%08x", line.code, line.source, line.info, line.lba,
           line.ppa);
}

// valid counts from the model's programmed mappings, with lbas left out that read as errors
std::map<unsigned, unsigned> programmed_valid(Bench& b, const std::set<uint32_t>& skip = {}) {
  std::map<unsigned, unsigned> count;
  for (const auto& kv : b.model->lbas) {
    if (kv.second.kind != 1 || skip.count(kv.first)) continue;
    auto w = b.model->writes.find(kv.second.token);
    if (w == b.model->writes.end() || !w->second.programmed) continue;
    ++count[b.model->superblock_of(Ppa::from(w->second.ppa))];
  }
  return count;
}

void compare_valid(Bench& b, const std::set<uint32_t>& skip, const char* where) {
  b.run_until(
      [&] {
        if (!(b.regs->read(reg::STATUS) & (1u << 6))) return true;
        b.run(2000);
        return false;
      },
      2000000, "valid-count recount");
  std::map<unsigned, unsigned> want = programmed_valid(b, skip);
  for (unsigned sb = 1; sb < b.cfg.superblocks; ++sb) {
    b.regs->write(reg::SB_SELECT, sb);
    b.run(10);
    uint32_t got = b.regs->read(reg::SB_VALID) & 0x1FFFF;
    unsigned expected = want.count(sb) ? want[sb] : 0;
    if (got != expected)
      b.error("%s: SB_VALID of superblock %u reads %u, but %u mapping entries point into it (each valid count equals "
              "the mapping entries that point into its superblock once STATUS bit 6 is clear)",
              where, sb, got, expected);
  }
}

// one reset edge from power-up
void test_port_reset_one(Bench& b) {
  standard_drive(b);
  b.assertion_rule = ", after i_rst_n was low for a single rising edge from power-up; one reset cycle must be enough";
  b.in_reset = true;
  b.reset_edges = 0;
  b.run(1);
  b.in_reset = false;
  b.reset_end_cycle = b.cycle;
  if (b.reset_edges != 1) b.error("the case held reset for %u edges, expected exactly one", b.reset_edges);
  b.setup_registers();
  b.format_and_enable();

  std::mt19937_64 trace(11);
  random_traffic(b, trace, 300, b.cfg.max_lba);
  b.settle();
  b.check_quiescent("after a one-cycle reset and traffic");
}

// superblock readout after SB_SELECT while traffic runs
void test_port_sb_select(Bench& b) {
  standard_drive(b);
  b.cfg.pad_idle = 300;
  b.bring_up();

  std::mt19937_64 trace(23);
  for (uint32_t lba = 0; lba < 512; lba += 8) {
    wait_depth(b, 8, IDLE_WAIT);
    submit(b, OPC_WRITE, lba, 8);
  }
  wait_idle(b, IDLE_WAIT);
  submit(b, OPC_FLUSH, 0, 0);
  wait_idle(b, IDLE_WAIT);

  // keep eight commands in flight over the first 768 lbas for the rest of the case
  b.each_cycle = [&] {
    if (b.host->queue.size() + b.host->in_flight() >= 8) return;
    uint32_t count = uint32_t(1 + trace() % 4);
    uint32_t lba = uint32_t(trace() % (768 - count));
    submit(b, trace() % 3 ? OPC_WRITE : OPC_READ, lba, count);
  };

  auto untouched = [&](unsigned sb) { return !b.model->sb_programmed.count(sb); };
  unsigned probes = 0, stale = 0;
  for (unsigned round = 0; round < 40; ++round) {
    std::map<unsigned, unsigned> valid = programmed_valid(b);
    int full = -1, empty = -1;
    for (unsigned sb = 1; sb < b.cfg.superblocks; ++sb) {
      if (full < 0 && valid.count(sb) && valid[sb] >= 32 && b.model->sb_streams[sb].size() == 1) full = int(sb);
      if (untouched(sb)) empty = int(sb);
    }
    if (full < 0 || empty < 0) {
      if (round == 0)
        for (unsigned sb = 1; sb < b.cfg.superblocks; ++sb)
          b.note("superblock %u: %u mapped, %zu streams, programmed %d", sb, valid.count(sb) ? valid[sb] : 0,
                 b.model->sb_streams[sb].size(), int(b.model->sb_programmed.count(sb)));
      b.run(500);
      continue;
    }
    unsigned order[2] = {unsigned(round & 1 ? full : empty), unsigned(round & 1 ? empty : full)};
    for (unsigned sb : order) {
      unsigned erases_before = b.model->erased_superblocks.count(sb) ? unsigned(b.model->erased_superblocks[sb]) : 0;
      b.regs->write(reg::SB_SELECT, sb);
      uint64_t written = b.cycle;
      b.run(8);
      uint64_t read_at = b.cycle;
      uint32_t state = b.regs->read(reg::SB_STATE);
      uint32_t count = b.regs->read(reg::SB_VALID) & 0x1FFFF;
      uint32_t erases = b.regs->read(reg::SB_ERASES) & 0xFFFFF;
      b.run(300);
      uint32_t erases_later = b.regs->read(reg::SB_ERASES) & 0xFFFFF;
      ++probes;

      bool bad = false;
      if (int(sb) == empty && untouched(sb)) {
        bad = (state & 7) > 1 || count != 0;
        if (bad)
          b.error("SB_SELECT %u: SB_STATE 0x%x SB_VALID %u read from %llu cycles after the select, but superblock %u holds no "
                  "slot (free or open, count 0); the superblock registers must show the selected superblock within 8 "
                  "cycles",
                  sb, state, count, (unsigned long long)(read_at - written), sb);
      } else if (int(sb) == full) {
        unsigned stream = *b.model->sb_streams[sb].begin();
        unsigned s = state & 7;
        bad = s < 1 || s > 4 || count == 0 || ((s <= 3) && ((state >> 4) & 3) != stream);
        if (bad)
          b.error("SB_SELECT %u: SB_STATE 0x%x SB_VALID %u read from %llu cycles after the select, but superblock %u holds "
                  "%u mapped slots of stream %u; the superblock registers must show the selected superblock within 8 "
                  "cycles",
                  sb, state, count, (unsigned long long)(read_at - written), sb, valid[sb], stream);
      }
      unsigned erases_after = b.model->erased_superblocks.count(sb) ? unsigned(b.model->erased_superblocks[sb]) : 0;
      if (erases != erases_later && erases_before == erases_after) {
        bad = true;
        b.error("SB_SELECT %u: SB_ERASES read %u at the select and %u 300 cycles later with no erase between; the "
                "superblock registers must show the selected superblock within 8 cycles",
                sb, erases, erases_later);
      }
      stale += bad;
    }
  }
  b.each_cycle = nullptr;
  b.note("%u probes, %u showed another superblock", probes, stale);
  if (probes < 40) b.error("only %u probes found a written and an untouched superblock, so the case missed its phase", probes);
  wait_idle(b, IDLE_WAIT);
}

// a journal staging write answered SLVERR
void test_port_stage_fail_log(Bench& b) {
  standard_drive(b);
  b.cfg.pad_idle = 300;
  b.bring_up();

  bool armed = true;
  uint64_t failed_addr = 0;
  b.ddr->write_error = [&](uint64_t addr) -> unsigned {
    if (!armed || !in_journal(b, addr)) return 0;
    armed = false;
    failed_addr = addr;
    return RESP_SLVERR;
  };
  std::mt19937_64 trace(5);
  for (unsigned round = 0; round < 8 && armed; ++round) random_traffic(b, trace, 40, b.cfg.max_lba);
  b.ddr->write_error = nullptr;
  if (armed) {
    b.error("no journal staging write was seen, so the case missed its phase");
    return;
  }
  b.note("journal staging write at 0x%llx answered SLVERR", (unsigned long long)failed_addr);
  b.run_until([&] { return b.ddr->idle(); }, 100000, "DRAM traffic");
  b.run(200);

  std::vector<LogLine> log = drain_log(b);
  show_log(b, log);
  uint32_t want_page = uint32_t((failed_addr - journal_base(b)) / 4096) & 0x7F;
  unsigned found = 0;
  for (const LogLine& line : log) {
    if (line.code != LOG_AXI_ERROR || line.source != SOURCE_JOURNAL) continue;
    ++found;
    if (line.ppa != uint32_t(failed_addr) || line.lba != 0)
      b.error("0x03 entry of the failed journal staging write carries LBA 0x%08x PPA 0x%08x; the error log gives 0 and "
              "address bits 31:0 (0x%08x) for code 0x03",
              line.lba, line.ppa, uint32_t(failed_addr));
    if ((line.info & 0x7F) != want_page)
      b.error("0x03 entry of the failed journal staging write gives staging page %u, the write was to page %u",
              line.info & 0x7F, want_page);
  }
  if (found != 1)
    b.error("%u 0x03 entries from journal and checkpoint for one failed staging write; an AXI error other than a "
            "mapping-read SLVERR makes one error log entry",
            found);
}

// a table read of a READ answered DECERR
void test_port_axi_decerr(Bench& b) {
  standard_drive(b, 4096);
  b.cfg.pad_idle = 300;
  b.bring_up();

  for (uint32_t lba = 0; lba < 64; lba += 8) submit(b, OPC_WRITE, lba, 8);
  wait_idle(b, IDLE_WAIT);
  b.settle();
  drain_log(b);

  const uint32_t first = 2048;
  uint64_t beat = table_address(b, first) >> 5;
  bool armed = true;
  b.ddr->read_error = [&](uint64_t addr) -> unsigned {
    if (!armed || (addr >> 5) != beat) return 0;
    armed = false;
    return RESP_DECERR;
  };

  // the read that meets DECERR, then a second read of the same lbas
  uint64_t ids[2];
  unsigned finals[2] = {99, 99};
  std::vector<uint8_t> records[2];
  b.model->own_read_check = [&](const Model::Cmd& c, unsigned status) {
    for (unsigned i = 0; i < 2; ++i)
      if (c.command.id == ids[i]) {
        finals[i] = status;
        for (const Model::UnitExpect& u : c.units) records[i].push_back(u.record);
        return true;
      }
    return false;
  };
  ids[0] = submit(b, OPC_READ, first, 8);
  ids[1] = ~0ull;
  wait_idle(b, IDLE_WAIT);
  b.ddr->read_error = nullptr;
  if (armed) {
    b.error("no table read of lba %u was seen, so the case missed its phase", first);
    return;
  }
  b.run(500);
  ids[1] = submit(b, OPC_READ, first, 8);
  wait_idle(b, IDLE_WAIT);
  b.model->own_read_check = nullptr;

  if (finals[0] != HST_INTERNAL_ERROR)
    b.error("READ of lbas %u to %u whose table read answered DECERR ended with status %u; status 7 INTERNAL_ERROR is the "
            "final record of a command that met an AXI error other than SLVERR on a mapping read",
            first, first + 7, finals[0]);
  unsigned media = 0;
  for (uint8_t r : records[0]) media += r == HST_MEDIA_ERROR;
  if (media)
    b.note("%u units of the READ that met DECERR answered MEDIA_ERROR", media);
  for (unsigned i = 0; i < records[1].size(); ++i)
    if (records[1][i] != HST_DEALLOCATED)
      b.error("second READ: lba %u answers unit record %u, expected DEALLOCATED; only SLVERR on a mapping read poisons",
              first + i, records[1][i]);
  if (finals[1] != HST_OK) b.error("second READ ended with status %u, expected OK", finals[1]);

  std::vector<LogLine> log = drain_log(b);
  show_log(b, log);
  unsigned axi = 0;
  for (const LogLine& line : log) {
    if (line.code == LOG_POISON_READ || line.code == LOG_POISONED)
      b.error("error log entry 0x%02x for lba %u after a DECERR; only SLVERR on a mapping read poisons", line.code,
              line.lba);
    if (line.code != LOG_AXI_ERROR) continue;
    ++axi;
    if (line.source != SOURCE_XLATE || line.ppa != uint32_t(beat << 5) || (line.info & 7) != RESP_DECERR)
      b.error("0x03 entry source %u info 0x%x PPA 0x%08x, expected source %u, a read answered %u and address bits 31:0 "
              "0x%08x",
              line.source, line.info, line.ppa, SOURCE_XLATE, RESP_DECERR, uint32_t(beat << 5));
  }
  if (axi != 1) b.error("%u 0x03 entries for one DECERR on a table read, expected one", axi);
}

// the commit of an acknowledged write meets an AXI error on its table read or write
void test_port_commit_decerr(Bench& b) {
  standard_drive(b);
  b.cfg.pad_idle = 300;
  b.bring_up();

  const uint32_t first = 64;
  uint64_t beat = table_address(b, first) >> 5;
  submit(b, OPC_WRITE, first, 8);
  wait_idle(b, IDLE_WAIT);
  b.settle();
  drain_log(b);

  struct Injected {
    uint64_t addr;
    unsigned resp;
    bool write;
  };
  std::vector<Injected> injected;
  std::set<uint32_t> error_lbas;
  unsigned old_ok = 0, new_ok = 0, errors = 0;
  const unsigned rounds = 8;
  for (unsigned round = 0; round < rounds; ++round) {
    bool on_write = round >= rounds / 2;
    unsigned resp = on_write && (round & 1) ? RESP_SLVERR : RESP_DECERR;
    const char* what = on_write ? "write" : "read";

    std::vector<uint64_t> before(8);
    for (unsigned i = 0; i < 8; ++i) before[i] = b.model->state(first + i).token;
    submit(b, OPC_WRITE, first, 8);
    wait_idle(b, IDLE_WAIT);
    std::vector<uint64_t> after(8);
    for (unsigned i = 0; i < 8; ++i) after[i] = b.model->state(first + i).token;

    // arm once the write is acknowledged, so the next access of the beat is its commit
    bool armed = true;
    auto hit = [&, resp](uint64_t addr) -> unsigned {
      if (!armed || (addr >> 5) != beat) return 0;
      armed = false;
      injected.push_back({addr, resp, on_write});
      return resp;
    };
    if (on_write) b.ddr->write_error = hit;
    else b.ddr->read_error = hit;
    b.run_until([&] { return !armed; }, 50000, "the commit's table access");
    b.ddr->read_error = nullptr;
    b.ddr->write_error = nullptr;
    b.run_until(
        [&] {
          for (uint64_t t : after)
            if (!b.model->writes[t].programmed) return false;
          return b.ddr->idle();
        },
        50000, "the program of the write");
    b.run(2000);

    uint64_t id = 0;
    unsigned stale_here = 0;
    b.model->own_read_check = [&](const Model::Cmd& c, unsigned status) {
      if (c.command.id != id) return false;
      bool media = false;
      for (unsigned i = 0; i < 8; ++i) {
        const Model::UnitExpect& u = c.units[i];
        uint32_t lba = first + i;
        if (u.record == HST_MEDIA_ERROR) {
          media = true;
          ++errors;
          error_lbas.insert(lba);
          b.model->lbas[lba] = Model::LbaState{2, 0};
          continue;
        }
        if (u.record != 0xFF) {
          b.error("round %u: lba %u answers unit record %u after its commit's table %s answered %u", round, lba, u.record,
                  what, resp);
          continue;
        }
        HandleInfo* info = b.host->handle(uint32_t(c.command.handle) + i);
        uint64_t got = info ? info->token : 0;
        if (got == after[i]) {
          ++new_ok;
          error_lbas.erase(lba);
        } else if (++stale_here == 1) {
          b.error("round %u: lba %u reads token 0x%llx with status OK, not its last write 0x%llx (previous 0x%llx), after "
                  "its commit's table %s answered %u; every lba reads its last acknowledged write or reads as an error",
                  round, lba, (unsigned long long)got, (unsigned long long)after[i], (unsigned long long)before[i], what,
                  resp);
        }
      }
      if (!media && status != HST_OK) b.error("round %u: READ with every unit read ended with status %u", round, status);
      if (media && status == HST_OK) b.error("round %u: READ with a MEDIA_ERROR unit ended OK", round);
      return true;
    };
    id = submit(b, OPC_READ, first, 8);
    wait_idle(b, IDLE_WAIT);
    b.model->own_read_check = nullptr;
    old_ok += stale_here;
    if (stale_here > 1) b.note("round %u: %u of 8 lbas read an earlier value with OK", round, stale_here);
  }
  b.note("%u lbas read their last write, %u read an error, %u read an earlier value with OK", new_ok, errors, old_ok);

  // every injected error is logged with its address
  submit(b, OPC_FLUSH, 0, 0);
  wait_idle(b, IDLE_WAIT);
  b.run_until([&] { return b.ddr->idle() && b.nand->idle(); }, 200000, "quiet after the rounds");
  b.run(4000);
  std::vector<LogLine> log = drain_log(b);
  show_log(b, log);
  for (const Injected& e : injected) {
    bool logged = false;
    for (const LogLine& line : log)
      logged |= line.code == LOG_AXI_ERROR && line.ppa == uint32_t(e.addr) && (line.info & 3) == e.resp;
    if (!logged)
      b.error("no 0x03 entry for the table %s at 0x%llx answered %u; other AXI errors make an error log entry",
              e.write ? "write" : "read", (unsigned long long)e.addr, e.resp);
  }
  compare_valid(b, error_lbas, "after the commit errors");
}


// power cuts and rebuilds

struct Cut {};

unsigned plane_index(unsigned channel, unsigned die, unsigned plane) { return 4 * (channel * 8 + die) + plane; }

unsigned wait_state(Bench& b, unsigned busy, uint64_t limit, const char* what) {
  uint64_t start = b.cycle;
  for (;;) {
    unsigned state = b.state();
    if (state != busy) return state;
    if (b.cycle - start > limit) {
      b.error("watchdog: %s did not end within %llu cycles", what, (unsigned long long)limit);
      throw TestAbort{std::string("watchdog: ") + what};
    }
    b.run(200);
  }
}

// firmware's sequence after a cut, then ENABLE
void rebuild(Bench& b, const char* where) {
  b.cfg.epoch = b.cfg.epoch % 15 + 1;
  b.setup_registers();
  b.state_hint = ST_REBUILDING;
  if (b.regs->write(reg::CONTROL, 1u << 2) != 0) b.error("REBUILD start refused");
  unsigned state = wait_state(b, ST_REBUILDING, 1500000, "REBUILD");
  if (state != ST_READY) {
    b.error("REBUILD %s ended in state %u, expected ready", where, state);
    throw TestAbort{"rebuild failed"};
  }
  b.regs->write(reg::IRQ_STATUS, 4);
  b.state_hint = ST_RUNNING;
  if (b.regs->write(reg::CONTROL, 1) != 0) b.error("ENABLE after REBUILD refused");
  drain_log(b);
}

// Runs f until the cycle armed by the case, then cuts power.
template <typename F>
bool cut_during(Bench& b, uint64_t& cut_at, F f) {
  b.each_cycle = [&] {
    if (cut_at && b.cycle >= cut_at) throw Cut{};
  };
  bool hit = false;
  try {
    f();
  } catch (const Cut&) {
    hit = true;
  }
  b.each_cycle = nullptr;
  if (hit) {
    cut_at = 0;
    std::unordered_map<uint32_t, Model::LbaState> kept = b.model->lbas;
    b.host->queue.clear();
    b.power_cut(8);
    b.model->lbas = kept;
  }
  return hit;
}

// Every lba reads what the model holds, or with strict false whatever survived a cut. The model
// takes what was read either way, so later reads are judged against it.
void read_sweep(Bench& b, const char* where, bool strict = true) {
  unsigned wrong = 0;
  std::set<uint64_t> ids;
  b.model->own_read_check = [&](const Model::Cmd& c, unsigned status) {
    if (!ids.count(c.command.id)) return false;
    for (uint32_t i = 0; i < c.command.count; ++i) {
      const Model::UnitExpect& u = c.units[i];
      uint32_t lba = c.command.lba + i;
      HandleInfo* info = b.host->handle(uint32_t(c.command.handle) + i);
      uint64_t got = u.record == 0xFF && info ? info->token : 0;
      bool ok = u.kind == 0 ? u.record == HST_DEALLOCATED : u.record == 0xFF && got == u.token;
      uint8_t kind = u.record == HST_DEALLOCATED ? 0 : u.record == HST_MEDIA_ERROR ? 2 : 1;
      b.model->lbas[lba] = Model::LbaState{kind, got};
      if (kind == 2) b.model->poisoned_lbas.insert(lba);
      if (!strict || ok) continue;
      if (wrong++ < 6)
        b.error("%s: lba %u answers record %u token 0x%llx, its flushed version is %s 0x%llx; flushed data survives "
                "every cut",
                where, lba, u.record, (unsigned long long)got, u.kind == 0 ? "deallocated" : "token",
                (unsigned long long)u.token);
    }
    (void)status;
    return true;
  };
  for (uint32_t lba = 0; lba < b.cfg.max_lba; lba += 32) {
    wait_depth(b, 8, IDLE_WAIT);
    ids.insert(submit(b, OPC_READ, lba, std::min<uint32_t>(32, b.cfg.max_lba - lba)));
  }
  wait_idle(b, 1000000);
  b.model->own_read_check = nullptr;
  if (strict) b.note("%s: %u of %u lbas read other than their flushed version", where, wrong, b.cfg.max_lba);
}

bool meta_program(const Nand::Job& job, unsigned& block) {
  if (job.op != NOP_PROGRAM) return false;
  for (const ChOp& op : job.ops) {
    Oob oob = Oob::from(op.oob);
    if (op.pad || oob.kind == KIND_ANCHOR || oob.stream != STREAM_META) continue;
    block = Ppa::from(op.ppa).block;
    return true;
  }
  return false;
}

// a metadata superblock truncated just before a cut
void test_port_trunc_cut(Bench& b) {
  standard_drive(b);
  b.cfg.ckpt_interval = 1;
  b.cfg.pad_idle = 300;
  b.bring_up();
  std::mt19937_64 trace(7);
  uint64_t cut_at = 0;

  // cut just after the first program into a metadata superblock named after FORMAT
  std::set<unsigned> meta_blocks;
  int named = -1;
  b.nand->on_complete = [&](const Nand::Job& job) {
    unsigned block = 0;
    if (!meta_program(job, block)) return;
    if (meta_blocks.insert(block).second && meta_blocks.size() == 2 && named < 0) {
      named = int(block);
      cut_at = b.cycle + b.range(1, 20);
    }
  };
  if (!cut_during(b, cut_at, [&] {
        for (unsigned round = 0; round < 40; ++round) random_traffic(b, trace, 50, b.cfg.max_lba);
      })) {
    b.error("no second metadata superblock was programmed, so the case missed its phase");
    return;
  }
  b.nand->on_complete = nullptr;
  b.note("first cut after the first program into metadata superblock %d", named);
  rebuild(b, "after the first cut");
  read_sweep(b, "after the first cut", false);

  // hold every erase of that superblock and cut once truncation asks for one
  bool erase_seen = false;
  b.nand->hold_start = [&](const Nand::Job& job) { return job.op == NOP_ERASE && int(Ppa::from(job.ops[0].ppa).block) == named; };
  b.nand->on_accept = [&](const Nand::Job& job) {
    if (job.op != NOP_ERASE || int(Ppa::from(job.ops[0].ppa).block) != named || erase_seen) return;
    erase_seen = true;
    cut_at = b.cycle + b.range(0, 30);
  };
  bool cut = cut_during(b, cut_at, [&] {
    for (unsigned round = 0; round < 60; ++round) random_traffic(b, trace, 50, b.cfg.max_lba);
  });
  b.nand->hold_start = nullptr;
  b.nand->on_accept = nullptr;
  if (!cut) {
    b.error("superblock %d was never truncated, so the case missed its phase", named);
    return;
  }
  b.note("second cut after the truncation of superblock %d, before its erase", named);

  // no block of the truncated superblock is programmed before it is erased again
  std::set<std::pair<unsigned, unsigned>> erased;
  unsigned shown = 0;
  b.nand->on_accept = [&](const Nand::Job& job) {
    Ppa q = Ppa::from(job.ops[0].ppa);
    if (int(q.block) != named) return;
    unsigned plane = plane_index(q.channel, q.die, q.plane);
    if (job.op == NOP_ERASE) erased.insert({plane, q.block});
    if (job.op != NOP_PROGRAM) return;
    for (const ChOp& op : job.ops) {
      Ppa p = Ppa::from(op.ppa);
      if (!erased.count({plane_index(p.channel, p.die, p.plane), p.block}) && shown++ < 4)
        b.error("%s of truncated superblock %d is programmed after the cut without an erase; a block is programmed only "
                "after it has been erased",
                p.str().c_str(), named);
    }
  };
  rebuild(b, "after the cut that followed the truncation");
  read_sweep(b, "after the second cut", false);
  for (unsigned round = 0; round < 60 && erased.empty() && !shown; ++round) random_traffic(b, trace, 50, b.cfg.max_lba);
  b.settle();
  b.nand->on_accept = nullptr;
  if (erased.empty() && !shown)
    b.error("superblock %d was neither erased nor programmed after the second cut, so the case missed its phase", named);
}

// remap rows of the superblocks and spares on the planes in use
std::vector<uint16_t> remap_rows(Bench& b) {
  std::vector<uint16_t> rows;
  uint64_t base = b.cfg.region_base + 4096ull * b.cfg.remap_page;
  for (unsigned row = 0; row < 1024; ++row) {
    if (row >= b.cfg.superblocks && row < 1024 - b.cfg.spares) continue;
    for (unsigned channel = 0; channel < b.cfg.channels; ++channel)
      for (unsigned die = 0; die < b.cfg.dies; ++die)
        for (unsigned plane = 0; plane < PLANES; ++plane) {
          uint16_t entry = 0;
          b.ddr->read_bytes(base + 2ull * (512ull * row + plane_index(channel, die, plane)),
                            reinterpret_cast<uint8_t*>(&entry), 2);
          rows.push_back(entry);
        }
  }
  return rows;
}

void compare_remap(Bench& b, const std::vector<uint16_t>& want, const char* where) {
  std::vector<uint16_t> got = remap_rows(b);
  unsigned index = 0, shown = 0;
  for (unsigned row = 0; row < 1024; ++row) {
    if (row >= b.cfg.superblocks && row < 1024 - b.cfg.spares) continue;
    for (unsigned channel = 0; channel < b.cfg.channels; ++channel)
      for (unsigned die = 0; die < b.cfg.dies; ++die)
        for (unsigned plane = 0; plane < PLANES; ++plane, ++index)
          if (got[index] != want[index] && shown++ < 8)
            b.error("%s: remap row %u plane %u reads 0x%04x, 0x%04x before the cut; REBUILD restores every remap entry "
                    "the block wrote, and FORMAT's replacements stay",
                    where, row, plane_index(channel, die, plane), got[index], want[index]);
  }
}

// spares given out by FORMAT, kept across two cuts
void test_port_format_spares(Bench& b) {
  standard_drive(b, 1536);
  b.cfg.pad_idle = 300;
  const std::set<std::pair<unsigned, unsigned>> aimed = {{32, 4}, {4, 5}, {5, 5}, {36, 5}, {5, 10}, {0, 11}};
  std::set<std::pair<unsigned, unsigned>> failed;
  b.nand->fail_erase = [&](const Nand::Job& job) {
    Ppa q = Ppa::from(job.ops[0].ppa);
    std::pair<unsigned, unsigned> key{plane_index(q.channel, q.die, q.plane), q.block};
    return aimed.count(key) && failed.insert(key).second;
  };
  b.bring_up();
  b.nand->fail_erase = nullptr;
  if (failed.size() != aimed.size()) b.error("%zu of %zu aimed FORMAT erases failed", failed.size(), aimed.size());
  std::vector<LogLine> log = drain_log(b);
  show_log(b, log);

  std::mt19937_64 trace(3);
  uint64_t cut_at = 0;
  for (unsigned round = 0; round < 2; ++round) {
    if (round == 0) {
      for (uint32_t lba = 0; lba < b.cfg.max_lba; lba += 8) {
        wait_depth(b, 8, IDLE_WAIT);
        submit(b, OPC_WRITE, lba, 8);
      }
    }
    random_traffic(b, trace, 300, b.cfg.max_lba);
    b.settle();
    drain_log(b);
    std::vector<uint16_t> remap = remap_rows(b);
    cut_at = b.cycle + 1;
    cut_during(b, cut_at, [&] { b.run(10); });
    char where[64];
    snprintf(where, sizeof where, "after REBUILD %u", round + 1);
    rebuild(b, where);
    compare_remap(b, remap, where);
    read_sweep(b, where);
  }
}

// A write or deallocate waits to be placed until the earlier write of its LBA has a sequence
// number. With PAD_IDLE at its largest value and no further command, the partial host group that
// holds the earlier write is sealed as if PAD_IDLE were 1,024, so the later unit is answered.
void test_port_rewrite_idle(Bench& b) {
  standard_drive(b);
  b.cfg.pad_idle = 0x7FFFFFFF;
  b.bring_up();

  const uint64_t limit = 20000;
  const unsigned opcodes[] = {OPC_WRITE, OPC_DEALLOCATE, OPC_WRITE};
  uint32_t lba = 100;
  for (unsigned later : opcodes) {
    submit(b, OPC_WRITE, lba, 1);
    submit(b, later, lba, 1);
    b.run_until([&] { return b.host->idle(); }, limit, "a unit behind an earlier write of its lba in a partial group");
    lba += 7;
  }

  // three writes of one lba in one burst; a read of it waits for a commit, which PAD_IDLE bounds
  // and a FLUSH ends
  for (unsigned i = 0; i < 3; ++i) submit(b, OPC_WRITE, lba, 1);
  b.run_until([&] { return b.host->idle(); }, 3 * limit, "three writes of one lba");
  submit(b, OPC_FLUSH, 0, 0);
  submit(b, OPC_READ, lba, 1);
  wait_idle(b, IDLE_WAIT);
  b.settle();
  b.check_quiescent("after the rewrites");
  b.sweep_reads(0, b.cfg.max_lba, 64);
  b.check_quiescent("after the read sweep");
}

}  // namespace

void add_port_tests(std::map<std::string, TestFn>& table) {
  table["port_reset_one"] = test_port_reset_one;
  table["port_sb_select"] = test_port_sb_select;
  table["port_rewrite_idle"] = test_port_rewrite_idle;
  table["port_stage_fail_log"] = test_port_stage_fail_log;
  table["port_axi_decerr"] = test_port_axi_decerr;
  table["port_commit_decerr"] = test_port_commit_decerr;
  table["port_trunc_cut"] = test_port_trunc_cut;
  table["port_format_spares"] = test_port_format_spares;
}
