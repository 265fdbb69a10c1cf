#include <algorithm>
#include <cstdio>
#include <cstring>

#include "tb.h"

namespace {

constexpr unsigned LOG_PROGRAM_FAIL = 0x04, LOG_FATAL = 0x80;
constexpr uint64_t ANCHOR_MAGIC = 0x4D4654414E430002ull;
constexpr uint64_t DEPTH_WAIT = 1000000, IDLE_WAIT = 2000000, MODE_WAIT = 3000000;

uint64_t le64(const std::vector<uint8_t>& bytes, size_t at) {
  uint64_t value = 0;
  memcpy(&value, bytes.data() + at, 8);
  return value;
}

unsigned plane_index(unsigned channel, unsigned die, unsigned plane) { return 4 * (channel * 8 + die) + plane; }

// the drive of the repair cases
void standard_drive(Bench& b) {
  Config& cfg = b.cfg;
  cfg.channels = 2;
  cfg.dies = 2;
  cfg.superblocks = 16;
  cfg.pages = 12;
  cfg.spares = 2;
  cfg.max_lba = 1024;
  cfg.ckpt_interval = 4;
  cfg.t_read = 40;
  cfg.t_program = 200;
  cfg.t_erase = 150;
  cfg.build_remap();
  cfg.layout();
  b.ddr->latency = 10;
  b.ddr->jitter = 50;
}

// modes

unsigned wait_state(Bench& b, unsigned busy, const char* what) {
  uint64_t start = b.cycle;
  for (;;) {
    unsigned state = b.state();
    if (state != busy) {
      b.note("%s left state %u for state %u after %llu cycles", what, busy, state,
             (unsigned long long)(b.cycle - start));
      return state;
    }
    if (b.cycle - start > MODE_WAIT) {
      b.error("watchdog: %s did not end within %llu cycles", what, (unsigned long long)MODE_WAIT);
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

void format(Bench& b) {
  power_on(b);
  b.model->format();
  b.state_hint = ST_FORMATTING;
  if (b.regs->write(reg::CONTROL, 1u << 1) != 0) b.error("FORMAT start refused");
  unsigned state = wait_state(b, ST_FORMATTING, "FORMAT");
  if (state != ST_READY) {
    b.error("FORMAT ended in state %u, expected ready", state);
    throw TestAbort{"FORMAT failed"};
  }
  enable(b, 2);
}

// firmware's registers after a reset, with a new epoch
void reconfigure(Bench& b) {
  b.cfg.epoch = b.cfg.epoch % 15 + 1;
  b.setup_registers();
}

void start_rebuild(Bench& b) {
  b.state_hint = ST_REBUILDING;
  if (b.regs->write(reg::CONTROL, 1u << 2) != 0) b.error("REBUILD start refused");
}

unsigned finish_rebuild(Bench& b) {
  unsigned state = wait_state(b, ST_REBUILDING, "REBUILD");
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
  for (const LogLine& line : out)
    b.note("%s: log code 0x%02x source %u info 0x%05x lba 0x%08x ppa 0x%08x", where, line.code, line.source, line.info,
           line.lba, line.ppa);
  return out;
}

bool logged(const std::vector<LogLine>& log, unsigned code) {
  for (const LogLine& line : log)
    if (line.code == code) return true;
  return false;
}

// host traffic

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
    unsigned opcode = b.chance(0.1) ? OPC_DEALLOCATE : OPC_WRITE;
    submit(b, opcode, uint32_t(b.range(0, b.cfg.max_lba - count)), count);
    if (i % 16 == 15) submit(b, OPC_FLUSH, 0, 0);
  }
  wait_idle(b, IDLE_WAIT);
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

// anchor records on NAND

struct Record {
  unsigned plane, wordline;
  uint32_t number;
  uint64_t seq;
  std::vector<uint64_t> chain;  // length, then words 68 to 83
};

bool is_anchor_block(Bench& b, const Ppa& p) {
  return p.channel == 0 && p.die == 0 && p.plane < 2 && p.block == b.cfg.remap[plane_index(0, 0, p.plane)];
}

bool anchor_job(const Nand::Job& job, uint32_t* number = nullptr) {
  if (job.op != NOP_PROGRAM) return false;
  for (const ChOp& op : job.ops) {
    Oob o = Oob::from(op.oob);
    if (!op.pad && o.kind == KIND_ANCHOR) {
      if (number) *number = o.lba;
      return true;
    }
  }
  return false;
}

// readable records of both anchor blocks: magic, CRC-32C and a trusted OOB
std::vector<Record> anchor_records(Bench& b) {
  std::vector<Record> out;
  for (unsigned plane = 0; plane < 2; ++plane) {
    Ppa at;
    at.plane = plane;
    at.block = b.cfg.remap[plane_index(0, 0, plane)];
    for (unsigned wordline = 0; wordline < b.cfg.pages / 3; ++wordline) {
      at.page = 3 * wordline;
      const Nand::Slot* s = b.nand->slot_at(at.pack());
      if (!s || s->state != 1 || !s->content.bytes || s->content.bytes->size() < 4096) continue;
      const std::vector<uint8_t>& bytes = *s->content.bytes;
      Oob oob = Oob::from(s->oob);
      if (!oob.crc_ok() || oob.kind != KIND_ANCHOR || le64(bytes, 0) != ANCHOR_MAGIC) continue;
      if (uint32_t(le64(bytes, 8 * 508)) != crc32c(bytes.data(), 4064)) continue;
      Record r{plane, wordline, uint32_t(le64(bytes, 8)), oob.seq, {}};
      r.chain.push_back((le64(bytes, 16) >> 48) & 0xFF);
      for (unsigned word = 68; word < 84; ++word) r.chain.push_back(le64(bytes, 8 * word));
      out.push_back(r);
    }
  }
  return out;
}

std::string chain_text(const Record& r) {
  std::string text;
  for (unsigned place = 0; place < r.chain[0] && place < 64; ++place) {
    uint64_t entry = (r.chain[1 + place / 4] >> (16 * (place % 4))) & 0xFFFF;
    text += " " + std::to_string(entry & 0x3FF);
  }
  return text.empty() ? " (empty)" : text;
}

void check_anchor_numbers(Bench& b, const char* where) {
  std::vector<Record> records = anchor_records(b);
  for (const Record& r : records)
    b.note("%s: anchor record %u in plane %u wordline %u, sequence number %llu, chain%s", where, r.number, r.plane,
           r.wordline, (unsigned long long)r.seq, chain_text(r).c_str());
  for (size_t i = 0; i < records.size(); ++i)
    for (size_t k = i + 1; k < records.size(); ++k)
      if (records[i].number == records[k].number && records[i].chain != records[k].chain)
        b.error("%s: anchor record %u is held twice with different chains, in plane %u wordline %u (chain%s) and "
                "plane %u wordline %u (chain%s)",
                where, records[i].number, records[i].plane, records[i].wordline, chain_text(records[i]).c_str(),
                records[k].plane, records[k].wordline, chain_text(records[k]).c_str());
}

// Every trusted slot on NAND, pads and anchor records included, must carry its own sequence
// number.
void check_unique_numbers(Bench& b, const char* where) {
  const Config& cfg = b.cfg;
  std::map<uint64_t, std::vector<uint32_t>> holders;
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
              if (oob.crc_ok()) holders[oob.seq].push_back(at.pack());
            }
        }
  unsigned shown = 0, repeats = 0;
  for (auto& kv : holders) {
    if (kv.second.size() < 2) continue;
    ++repeats;
    if (shown++ < 6) {
      Oob first = Oob::from(b.nand->slot_at(kv.second[0])->oob), second = Oob::from(b.nand->slot_at(kv.second[1])->oob);
      b.error("%s: sequence number %llu is held by %zu slots on NAND, %s (kind %u stream %u) and %s "
              "(kind %u stream %u)",
              where, (unsigned long long)kv.first, kv.second.size(), Ppa::from(kv.second[0]).str().c_str(), first.kind,
              first.stream, Ppa::from(kv.second[1]).str().c_str(), second.kind, second.stream);
    }
  }
  b.note("%s: %zu sequence numbers on NAND, %u of them held more than once", where, holders.size(), repeats);
}

// A quiet point after flushed writes, a cut, and a REBUILD in which the erase of the anchor block
// not in use fails. The record then goes to the other block, which holds every older record and
// is erased first. A second cut falls after that erase and before the record is programmed. A
// readable record must survive, and the next REBUILD must bring back every flushed LBA from a
// record no older than the newest one at the first cut.
void test_cut_anchor_move(Bench& b) {
  standard_drive(b);
  format(b);
  write_range(b, 0, b.cfg.max_lba, 8);
  overwrite(b, 96);
  b.settle();
  Flushed flushed;
  flushed.take(b);
  check_anchor_numbers(b, "at the first cut");
  uint32_t newest_before = 0;
  for (const Record& r : anchor_records(b)) newest_before = std::max(newest_before, r.number);
  drain_log(b, "before the first cut");
  b.power_cut(8);

  // the first anchor erase of the REBUILD fails, and that block stays bad
  bool rebuilding = false;
  int failed_plane = -1;
  uint64_t erased_at = 0, cut_at = ~0ull, programmed_at = 0;
  b.nand->fail_erase = [&](const Nand::Job& job) {
    Ppa p = Ppa::from(job.ops[0].ppa);
    if (!is_anchor_block(b, p)) return false;
    if (failed_plane < 0 && rebuilding) failed_plane = int(p.plane);
    return int(p.plane) == failed_plane;
  };
  b.nand->on_complete = [&](const Nand::Job& job) {
    Ppa p = Ppa::from(job.ops[0].ppa);
    if (job.op == NOP_ERASE && failed_plane >= 0 && is_anchor_block(b, p) && int(p.plane) != failed_plane &&
        job.cpl.status == CST_CLEAN && !erased_at) {
      erased_at = b.cycle;
      cut_at = b.cycle + b.range(1, 100);
    }
    if (anchor_job(job) && erased_at && !programmed_at) programmed_at = b.cycle;
  };

  reconfigure(b);
  rebuilding = true;
  start_rebuild(b);
  b.run_until([&] { return b.cycle >= cut_at || programmed_at; }, MODE_WAIT,
              "an erase of the second anchor block after the first failed");
  if (programmed_at) {
    b.error("the anchor record was programmed at cycle %llu, before the cut at %llu, so the case missed its phase",
            (unsigned long long)programmed_at, (unsigned long long)cut_at);
    b.nand->fail_erase = nullptr;
    b.nand->on_complete = nullptr;
    return;
  }
  b.note("anchor block of plane %d failed its erase, plane %d erased at cycle %llu, cut at cycle %llu", failed_plane,
         1 - failed_plane, (unsigned long long)erased_at, (unsigned long long)b.cycle);
  std::vector<Record> surviving = anchor_records(b);
  if (surviving.empty())
    b.error("at the second cut (cycle %llu) neither anchor block holds a readable record",
            (unsigned long long)b.cycle);
  b.power_cut(8);
  b.nand->on_complete = nullptr;

  reconfigure(b);
  start_rebuild(b);
  unsigned state = finish_rebuild(b);
  std::vector<LogLine> log = drain_log(b, "after the second REBUILD");
  if (state != ST_READY) {
    b.error("REBUILD after the cut during the anchor move ended in state %u%s, expected ready", state,
            logged(log, LOG_FATAL) ? " with LOG_FATAL" : "");
    b.nand->fail_erase = nullptr;
    return;
  }
  flushed.check(b, "after the second REBUILD");

  // The second REBUILD writes a record above the one it loaded, so a newest record at or below
  // the newest one at the first cut means that it loaded an older record than that.
  uint32_t newest_after = 0;
  for (const Record& r : anchor_records(b)) newest_after = std::max(newest_after, r.number);
  if (newest_after <= newest_before)
    b.error("after the second REBUILD the newest anchor record is %u, so that REBUILD loaded a record "
            "older than record %u, which was on NAND at the first cut",
            newest_after, newest_before);
  b.nand->fail_erase = nullptr;
}

// Right after FORMAT and ENABLE a WRITE of 4 LBAs makes the block name its first metadata
// superblock. The block alone is reset 0 to 20 cycles after the sequencer takes that anchor
// record's program, which then completes on NAND under the old epoch while the REBUILD runs. In
// the held variant the sequencer starts that program as late as it may, with the jobs of the new
// epoch on its die waiting behind it, until it has taken the REBUILD's read of the record's slot
// or no job has come to that die for 2,000 cycles.
void reset_anchor_case(Bench& b, bool held) {
  standard_drive(b);

  // program times of 600 to 1,200 cycles, drawn again at every start on the die
  for (unsigned channel = 0; channel < b.cfg.channels; ++channel)
    for (unsigned die = 0; die < b.cfg.dies; ++die)
      b.nand->die_program_time[channel * 8 + die] = unsigned(b.range(600, 1200));
  b.nand->on_start = [&](const Nand::Job& job) {
    b.nand->die_program_time[job.channel * 8 + job.die] = unsigned(b.range(600, 1200));
  };
  format(b);

  uint64_t taken_at = 0, anchor_id = 0;
  uint32_t number = 0, record_ppa = 0;
  unsigned anchor_channel = 0, anchor_die = 0;
  b.nand->on_accept = [&](const Nand::Job& job) {
    uint32_t n = 0;
    if (!taken_at && anchor_job(job, &n)) {
      taken_at = b.cycle;
      anchor_id = job.id;
      anchor_channel = job.channel;
      anchor_die = job.die;
      number = n;
      for (const ChOp& op : job.ops)
        if (!op.pad && Oob::from(op.oob).kind == KIND_ANCHOR) record_ppa = op.ppa;
    }
  };

  // when the old record lands, and when a read of its slot is first taken and completed after the
  // reset
  uint64_t landed_at = 0, read_taken_at = 0, read_at = 0, die_taken_at = 0;
  unsigned die_jobs = 0;
  auto holding = [&](const Nand::Job& job) {
    bool quiet = die_taken_at && b.cycle >= die_taken_at + 2000;
    return held && job.id == anchor_id && !read_taken_at && !quiet;
  };
  b.nand->hold_start = holding;
  b.nand->hold_stale_start = holding;
  b.nand->on_complete = [&](const Nand::Job& job) {
    bool read = job.op == NOP_READ || job.op == NOP_READ_OOB;
    if (read && !read_at && record_ppa && job.ops[0].ppa == record_ppa) read_at = b.cycle;
  };
  submit(b, OPC_WRITE, 0, 4);
  b.run_until([&] { return taken_at != 0; }, IDLE_WAIT, "an anchor program after the first WRITE");
  b.nand->on_accept = nullptr;
  b.nand->on_landed = [&](const Nand::Job& job, size_t op) {
    Oob o = Oob::from(job.ops[op].oob);
    if (job.stale && !job.ops[op].pad && o.kind == KIND_ANCHOR && !landed_at) landed_at = b.cycle;
  };
  b.run(b.range(0, 20));
  b.note("anchor record %u taken by the sequencer at cycle %llu, block reset at cycle %llu", number,
         (unsigned long long)taken_at, (unsigned long long)b.cycle);

  uint64_t reset_at = b.cycle;
  b.reset_block(2);
  b.nand->on_accept = [&](const Nand::Job& job) {
    if (job.channel != anchor_channel || job.die != anchor_die) return;
    ++die_jobs;
    die_taken_at = b.cycle;
    bool read = job.op == NOP_READ || job.op == NOP_READ_OOB;
    if (read && !read_taken_at && job.ops[0].ppa == record_ppa) read_taken_at = b.cycle;
  };
  reconfigure(b);
  if (b.cycle < reset_at + 300) b.run(reset_at + 300 - b.cycle);
  b.nand->hold_stale = false;
  b.ddr->hold_stale = false;
  b.note("REBUILD started %llu cycles after the reset, %zu jobs of the old epoch pending",
         (unsigned long long)(b.cycle - reset_at), b.nand->stale_pending());
  start_rebuild(b);
  unsigned state = finish_rebuild(b);
  drain_log(b, "after the REBUILD");
  if (state != ST_READY) {
    b.error("REBUILD after a reset of the block alone ended in state %u, expected ready", state);
    return;
  }
  b.nand->on_complete = nullptr;
  b.nand->on_landed = nullptr;
  b.nand->on_accept = nullptr;
  b.nand->hold_start = nullptr;
  b.nand->hold_stale_start = nullptr;
  if (held)
    b.note("%u jobs of the new epoch taken for ch%u die%u during the REBUILD, the read of the record's slot %s",
           die_jobs, anchor_channel, anchor_die,
           read_taken_at ? ("taken at cycle " + std::to_string(read_taken_at)).c_str() : "never taken");
  if (!landed_at)
    b.note("the old anchor record never landed");
  else if (!read_at)
    b.note("the old anchor record landed at cycle %llu and no read of its slot completed",
           (unsigned long long)landed_at);
  else
    b.note("the old anchor record landed at cycle %llu, the first read of its slot completed at cycle %llu (%s)",
           (unsigned long long)landed_at, (unsigned long long)read_at, read_at < landed_at ? "before" : "after");
  check_anchor_numbers(b, "after the REBUILD");

  write_range(b, 0, b.cfg.max_lba, 8);
  overwrite(b, 96);
  b.settle();
  check_unique_numbers(b, "at the quiet point");
  check_anchor_numbers(b, "at the quiet point");
  Flushed flushed;
  flushed.take(b);
  drain_log(b, "before the cut");
  b.power_cut(8);

  reconfigure(b);
  start_rebuild(b);
  state = finish_rebuild(b);
  drain_log(b, "after the REBUILD that follows the cut");
  if (state != ST_READY) {
    b.error("REBUILD after the quiet-point cut ended in state %u, expected ready", state);
    return;
  }
  flushed.check(b, "after the REBUILD that follows the cut");
  check_unique_numbers(b, "after the sweep");
  b.nand->on_start = nullptr;
}

void test_cut_reset_anchor(Bench& b) { reset_anchor_case(b, false); }
void test_cut_reset_anchor_held(Bench& b) { reset_anchor_case(b, true); }

// One plane of a host group fails its program while placement holds further groups sealed for
// the same die and superblock. No group may program the failed block again before it is erased.
void test_cut_grown_bad_sealed(Bench& b) {
  GcGeometry g = corner_geometry();
  g.bad_blocks = false;
  gc_bring_up(b, g);

  unsigned host_programs = 0, later_programs = 0;
  bool failed = false;
  Ppa bad;
  uint64_t failed_at = 0;
  b.nand->fail_program = [&](const Nand::Job& job) -> unsigned {
    if (failed || job.op != NOP_PROGRAM) return 0;
    bool host = false, plane_one = false;
    for (const ChOp& op : job.ops) {
      Oob o = Oob::from(op.oob);
      host |= !op.pad && o.kind == KIND_DATA && (o.stream == STREAM_HOT || o.stream == STREAM_COLD);
      plane_one |= Ppa::from(op.ppa).plane == 1;
    }
    if (!host || !plane_one || ++host_programs < 6) return 0;
    failed = true;
    failed_at = b.cycle;
    for (const ChOp& op : job.ops)
      if (Ppa::from(op.ppa).plane == 1) bad = Ppa::from(op.ppa);
    b.model->expected_log.push_back(Model::LogEntry{LOG_PROGRAM_FAIL, 0, job.ops[0].ppa});
    ++b.model->log_total;
    return 1u << 1;
  };
  b.nand->on_accept = [&](const Nand::Job& job) {
    if (!failed) return;
    Ppa first = Ppa::from(job.ops[0].ppa);
    if (first.channel != bad.channel || first.die != bad.die) return;
    if (job.op == NOP_ERASE && first.plane == bad.plane && first.block == bad.block) {
      b.note("block %u of plane %u erased at cycle %llu", bad.block, bad.plane, (unsigned long long)b.cycle);
      failed = false;
      return;
    }
    if (job.op != NOP_PROGRAM) return;
    for (const ChOp& op : job.ops) {
      Ppa q = Ppa::from(op.ppa);
      if (q.plane != bad.plane || q.block != bad.block) continue;
      if (later_programs++ < 4)
        b.error("PROGRAM of %s (sequence number %llu) at cycle %llu, but its block failed a program at cycle %llu and "
                "was not erased since",
                q.str().c_str(), (unsigned long long)Oob::from(op.oob).seq, (unsigned long long)b.cycle,
                (unsigned long long)failed_at);
      break;
    }
  };

  write_range(b, 0, 1200, 8);
  wait_idle(b, IDLE_WAIT);
  b.run_until([&] { return failed_at != 0; }, 300000, "the program of a host group to fail");
  b.note("host program at %s failed on plane 1 at cycle %llu", bad.str().c_str(), (unsigned long long)failed_at);
  write_range(b, 1200, 800, 8);
  wait_idle(b, IDLE_WAIT);
  b.settle(true, 1000000);
  b.note("%u programs reached the failed block before its erase", later_programs);
  b.check_quiescent("after a host program failure");
  b.sweep_reads(0, 2000, 32);
  b.nand->fail_program = nullptr;
  b.nand->on_accept = nullptr;
}

}  // namespace

void add_cut_tests(std::map<std::string, TestFn>& table) {
  table["cut_anchor_move"] = test_cut_anchor_move;
  table["cut_reset_anchor"] = test_cut_reset_anchor;
  table["cut_reset_anchor_held"] = test_cut_reset_anchor_held;
  table["cut_grown_bad_sealed"] = test_cut_grown_bad_sealed;
}
