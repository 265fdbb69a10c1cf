#include <algorithm>
#include <cstdio>
#include <cstring>

#include "tb.h"

namespace {

constexpr unsigned LOG_REBUILD_ERRORS = 0x0A, LOG_FATAL = 0x80;
constexpr unsigned SOURCE_REBUILD = 8;
constexpr uint64_t DEPTH_WAIT = 1000000, IDLE_WAIT = 1000000;
constexpr unsigned RECORDS_PER_PAGE = 504;

// two channels of two dies, 16 superblocks of 12 pages, fast NAND, policies at their reset values
// but for CKPT_INTERVAL
void loss_drive(Bench& b, uint32_t max_lba) {
  Config& cfg = b.cfg;
  cfg.channels = 2;
  cfg.dies = 2;
  cfg.superblocks = 16;
  cfg.pages = 12;
  cfg.spares = 2;
  cfg.max_lba = max_lba;
  cfg.reserve = 4;
  cfg.gc_start = 8;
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

uint64_t le64(const std::vector<uint8_t>& bytes, size_t at) {
  uint64_t value = 0;
  memcpy(&value, bytes.data() + at, 8);
  return value;
}

// host traffic

void fill(Bench& b) {
  for (uint32_t lba = 0; lba < b.cfg.max_lba; lba += 8) {
    wait_depth(b, 16, DEPTH_WAIT);
    submit(b, OPC_WRITE, lba, std::min<uint32_t>(8, b.cfg.max_lba - lba));
  }
  wait_idle(b, IDLE_WAIT);
}

void random_commands(Bench& b, unsigned commands) {
  for (unsigned i = 0; i < commands; ++i) {
    wait_depth(b, 16, DEPTH_WAIT);
    mixed_command(b, {35, 45, 8, 8});
  }
  wait_idle(b, IDLE_WAIT);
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

// a cut, then firmware's sequence and REBUILD, with ENABLE when the block reaches ready
unsigned cut_and_rebuild(Bench& b, const std::function<void()>& before_start = nullptr) {
  b.power_cut(8);
  b.cfg.epoch = b.cfg.epoch % 15 + 1;
  b.setup_registers();
  if (before_start) before_start();
  b.state_hint = ST_REBUILDING;
  if (b.regs->write(reg::CONTROL, 1u << 2) != 0) b.error("REBUILD start refused");
  unsigned state = wait_state(b, ST_REBUILDING, 3000000, "REBUILD");
  if (state == ST_READY) {
    b.regs->write(reg::IRQ_STATUS, 4);
    b.state_hint = ST_RUNNING;
    if (b.regs->write(reg::CONTROL, 1) != 0) b.error("ENABLE after REBUILD refused");
    if (b.state() != ST_RUNNING) b.error("STATUS 0x%x after ENABLE, expected running", b.regs->read(reg::STATUS));
  }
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

bool logged(const std::vector<LogLine>& log, unsigned code, unsigned source) {
  for (const LogLine& line : log)
    if (line.code == code && line.source == source) return true;
  return false;
}

// What every lba must read after a cut at a quiet point that followed a FLUSH: the version the
// model holds at that point. An lba in media_allowed may also read MEDIA_ERROR.
class Flushed {
 public:
  std::unordered_map<uint32_t, uint64_t> token;
  std::unordered_map<uint64_t, Model::WriteUnit> units;
  std::set<uint32_t> media_allowed;
  unsigned lost = 0, wrong = 0, media = 0;

  void take(Bench& b) {
    token.clear();
    units.clear();
    for (uint32_t lba = 0; lba < b.cfg.max_lba; ++lba) {
      Model::LbaState st = b.model->state(lba);
      token[lba] = st.kind == 1 ? st.token : 0;
      if (st.kind == 2) media_allowed.insert(lba);
      auto w = b.model->writes.find(st.token);
      if (st.kind == 1 && w != b.model->writes.end()) units[st.token] = w->second;
    }
  }

  // one read of every lba, after which the model holds what the block returned
  unsigned check(Bench& b, const char* where, bool strict = true) {
    std::set<uint64_t> ids;
    std::unordered_map<uint32_t, uint32_t> read_at;
    unsigned before = lost + wrong + media, shown = 0;
    // The collector can move an lba between the slot its sweep read came from and the final
    // record, so the model follows every copy programmed meanwhile.
    std::map<uint64_t, std::vector<std::pair<ChOp, Nand::Buffer>>> copies;
    std::map<std::pair<uint64_t, uint32_t>, uint32_t> moved;
    b.nand->on_accept = [&](const Nand::Job& job) {
      if (job.op == NOP_READ) read_at[job.ops[0].handle] = job.ops[0].ppa;
      if (job.op != NOP_PROGRAM) return;
      for (const ChOp& op : job.ops) {
        const Nand::Buffer* buffer = b.nand->buffer(op.handle);
        if (!op.pad && Oob::from(op.oob).stream == STREAM_RELOC && buffer) copies[job.id].push_back({op, *buffer});
      }
    };
    b.nand->on_complete = [&](const Nand::Job& job) {
      auto it = copies.find(job.id);
      if (it == copies.end()) return;
      for (auto& copy : it->second) {
        bool failed = job.cpl.status == CST_PROGRAM_FAIL && ((job.cpl.plane_mask >> Ppa::from(copy.first.ppa).plane) & 1);
        if (!failed) moved[{copy.second.content.token, copy.second.source}] = copy.first.ppa;
      }
      copies.erase(it);
    };
    b.model->on_final = [&](const Model::Cmd& done) {
      if (!ids.count(done.command.id)) return;
      Model::Cmd& c = *b.model->cmds.at(done.command.id);
      for (uint32_t i = 0; i < c.command.count; ++i) {
        uint32_t lba = c.command.lba + i, handle = uint32_t(c.command.handle) + i;
        Model::UnitExpect& u = c.units[i];
        uint8_t kind = u.record == HST_DEALLOCATED ? 0 : u.record == HST_MEDIA_ERROR ? 2 : 1;
        HandleInfo* info = b.host->handle(handle);
        uint64_t got = kind == 1 && info ? info->token : 0;
        uint64_t want = token[lba];
        const char* seen = kind == 2 ? "MEDIA_ERROR" : kind == 0 ? "DEALLOCATED" : "data";
        bool bad = false;
        if (kind == 2) {
          bad = !media_allowed.count(lba);
          media += bad;
        } else if (got != want) {
          bad = true;
          ++(kind == 0 ? lost : wrong);
        }
        if (bad && shown++ < 8) {
          auto at = read_at.find(handle);
          char text[256];
          snprintf(text, sizeof text, "%s: lba %u reads %s (token 0x%llx, slot %s), its flushed version is token 0x%llx",
                   where, lba, seen, (unsigned long long)got,
                   at == read_at.end() ? "none" : Ppa::from(at->second).str().c_str(), (unsigned long long)want);
          if (strict) b.error("%s", text);
          else b.note("%s", text);
        }
        u.kind = kind;
        u.token = got;
        b.model->lbas[lba] = Model::LbaState{kind, got};
        b.model->history[lba].assign(1, got);
        auto unit = units.find(got);
        if (kind == 1 && unit != units.end()) {
          Model::WriteUnit w = unit->second;
          auto at = read_at.find(handle);
          if (at != read_at.end()) w.ppa = at->second;
          for (auto next = moved.find({got, w.ppa}); next != moved.end(); next = moved.find({got, w.ppa}))
            w.ppa = next->second;
          w.programmed = w.freed = w.durable = true;
          b.model->writes[got] = w;
          b.model->block_tokens[Model::block_key(Ppa::from(w.ppa))].insert(got);
        }
      }
    };
    for (uint32_t lba = 0; lba < b.cfg.max_lba; lba += 32)
      ids.insert(submit(b, OPC_READ, lba, std::min<uint32_t>(32, b.cfg.max_lba - lba)));
    b.run_until([&] { return b.host->idle(); }, 2000000, "read sweep after REBUILD");
    b.model->on_final = nullptr;
    b.nand->on_accept = nullptr;
    b.nand->on_complete = nullptr;
    unsigned bad = lost + wrong + media - before;
    b.note("%s: %u of %u lbas read other than their flushed version (%u lost, %u other data, %u media errors in all)",
           where, bad, b.cfg.max_lba, lost, wrong, media);
    return bad;
  }
};

// anchor records seen on NAND

struct AnchorRecord {
  uint32_t number = 0, ppa = 0;
  std::vector<unsigned> chain;
};

bool anchor_record(const Nand::Job& job, AnchorRecord& record) {
  if (job.op != NOP_PROGRAM) return false;
  for (size_t i = 0; i < job.ops.size(); ++i) {
    Oob oob = Oob::from(job.ops[i].oob);
    if (job.ops[i].pad || oob.kind != KIND_ANCHOR) continue;
    record.number = oob.lba;
    record.ppa = job.ops[i].ppa;
    record.chain.clear();
    if (i < job.source.size() && job.source[i].bytes && job.source[i].bytes->size() >= 4096) {
      const auto& bytes = *job.source[i].bytes;
      unsigned length = unsigned(le64(bytes, 16) >> 48) & 0xFF;
      for (unsigned k = 0; k < length && k < 64; ++k) {
        unsigned place = unsigned(le64(bytes, 8 * (68 + k / 4)) >> (16 * (k % 4))) & 0xFFFF;
        if (place & 0x8000) record.chain.push_back(place & 0x3FF);
      }
    }
    return true;
  }
  return false;
}

std::string chain_text(const std::vector<unsigned>& chain) {
  std::string text;
  for (unsigned sb : chain) text += (text.empty() ? "" : " ") + std::to_string(sb);
  return text.empty() ? "empty" : text;
}

// Program, erase and read failures during the fill and random traffic, then none. After a FLUSH
// and a quiet point, a cut and REBUILD must bring back every flushed lba. An lba whose relocation
// read failed is poisoned by the collector, so it may read MEDIA_ERROR. The drive runs four rounds.
void test_loss_faults(Bench& b) {
  loss_drive(b, 1536);
  b.bring_up();

  std::map<uint32_t, uint64_t> reloc_failed;  // lba: token of the copy whose read failed
  unsigned programs_failed = 0, erases_failed = 0, nonhost_failed = 0, reloc_reads_failed = 0, host_oob = 0;
  b.nand->p_program_fail = 0.01;
  b.nand->p_erase_fail = 0.01;
  b.nand->on_start = [&](const Nand::Job& job) {
    if (job.op != NOP_READ && job.op != NOP_READ_OOB) return;
    uint32_t handle = job.ops[0].handle, ppa = job.ops[0].ppa;
    HandleInfo* buffer = b.host->handle(handle);
    NandFail fail;
    if (buffer && buffer->use == HandleUse::HOST_READ) {
      if (!b.chance(0.01)) return;
      fail.corrupt_oob = true;
      ++host_oob;
    } else if (b.chance(0.01)) {
      fail.status = CST_UNCORRECTABLE;
      ++nonhost_failed;
    } else if (b.chance(0.05)) {
      fail.status = CST_CORRECTED;
      fail.bucket = unsigned(b.range(0, 5));
    } else {
      return;
    }
    b.nand->fail_read_at[ppa] = fail;

    // The collector poisons the lba of a relocation read that fails while the copy is still
    // mapped, so the model expects MEDIA_ERROR for it until the host writes it again. The poison
    // goes into the lba's history right after the copy, ahead of any write not yet programmed,
    // because the victim may be erased before that write commits.
    const Nand::Slot* slot = b.nand->slot_at(ppa);
    if (fail.status != CST_UNCORRECTABLE || job.op != NOP_READ || !b.host->hal_taken.count(handle) || !slot) return;
    Oob oob = Oob::from(slot->oob);
    if (!oob.crc_ok() || oob.kind != KIND_DATA || oob.lba >= b.cfg.max_lba) return;
    ++reloc_reads_failed;
    uint64_t mapped = b.model->mapped_token(oob.lba);
    auto w = b.model->writes.find(mapped);
    if (!mapped || w == b.model->writes.end() || w->second.ppa != ppa) return;
    b.note("lba %u poisoned by a failed relocation read of %s", oob.lba, Ppa::from(ppa).str().c_str());
    reloc_failed[oob.lba] = mapped;
    std::vector<uint64_t>& versions = b.model->history[oob.lba];
    versions.insert(std::find(versions.begin(), versions.end(), mapped) + 1, 0);
    if (b.model->state(oob.lba).token == mapped) b.model->lbas[oob.lba] = Model::LbaState{2, 0};
  };
  b.nand->on_complete = [&](const Nand::Job& job) {
    programs_failed += job.op == NOP_PROGRAM && job.cpl.status == CST_PROGRAM_FAIL;
    erases_failed += job.op == NOP_ERASE && job.cpl.status == CST_ERASE_FAIL;
  };

  // A read of a poisoned lba may still return the copy if it was accepted before the poison
  // reached the table, so the case judges reads that touch such an lba itself.
  b.model->own_read_check = [&](const Model::Cmd& c, unsigned status) {
    bool touched = false;
    for (uint32_t i = 0; i < c.command.count; ++i) touched |= reloc_failed.count(c.command.lba + i) != 0;
    if (!touched) return false;
    bool media = false;
    for (uint32_t i = 0; i < c.command.count; ++i) {
      uint32_t lba = c.command.lba + i, handle = uint32_t(c.command.handle) + i;
      const Model::UnitExpect& u = c.units[i];
      HandleInfo* info = b.host->handle(handle);
      uint64_t got = u.record == 0xFF && info ? info->token : 0;
      bool fault = b.model->read_faults.count(handle) != 0;
      media |= u.record == HST_MEDIA_ERROR;
      auto poisoned = reloc_failed.find(lba);
      bool ok;
      if (poisoned != reloc_failed.end() && u.kind == 2)
        ok = u.record == HST_MEDIA_ERROR || (u.record == 0xFF && got == poisoned->second && !fault);
      else if (u.kind == 0)
        ok = u.record == HST_DEALLOCATED;
      else if (u.kind == 2)
        ok = u.record == HST_MEDIA_ERROR;
      else
        ok = fault ? u.record == HST_MEDIA_ERROR : u.record == 0xFF && got == u.token;
      if (!ok)
        b.error("READ tag %u lba %u: unit record %u token 0x%llx, expected kind %u token 0x%llx", c.command.tag, lba,
                u.record, (unsigned long long)got, u.kind, (unsigned long long)u.token);
    }
    if (status != (media ? HST_MEDIA_ERROR : HST_OK))
      b.error("READ tag %u lba %u count %u: final status %u", c.command.tag, c.command.lba, c.command.count, status);
    return true;
  };

  std::function<void(const Nand::Job&)> inject = b.nand->on_start, count = b.nand->on_complete;
  fill(b);
  for (unsigned round = 0; round < 4; ++round) {
    if (round) {
      b.nand->p_program_fail = 0.01;
      b.nand->p_erase_fail = 0.01;
      b.nand->on_start = inject;
      b.nand->on_complete = count;
    }
    random_commands(b, 500);
    b.nand->p_program_fail = 0;
    b.nand->p_erase_fail = 0;
    b.nand->on_start = nullptr;
    b.nand->on_complete = nullptr;
    b.note("round %u: %u program and %u erase failures, %u non-host reads uncorrectable (%u relocation reads, %zu "
           "lbas poisoned), %u host reads with a wrong OOB so far",
           round, programs_failed, erases_failed, nonhost_failed, reloc_reads_failed, reloc_failed.size(), host_oob);

    b.settle();
    drain_log(b, "quiet point before the cut");
    Flushed flushed;
    flushed.take(b);
    unsigned state = cut_and_rebuild(b);
    if (state != ST_READY) {
      drain_log(b, "after REBUILD");
      b.error("REBUILD ended in state %u after the faults had stopped, expected ready", state);
      return;
    }
    flushed.check(b, "after the cut");
    drain_log(b, "after REBUILD");
  }
  b.model->own_read_check = nullptr;
  if (!programs_failed || !erases_failed || !nonhost_failed || !host_oob)
    b.error("a fault class was never injected, so the case shows less than it should");
}

// The newest anchor record is unreadable at every read during REBUILD. The record before it must
// not bring back data older than the FLUSH, and no superblock may be programmed before its erase.
void test_loss_anchor(Bench& b) {
  loss_drive(b, 1024);
  b.bring_up();

  std::vector<AnchorRecord> records;
  b.nand->on_complete = [&](const Nand::Job& job) {
    AnchorRecord record;
    if (job.cpl.status == CST_CLEAN && anchor_record(job, record)) {
      b.note("anchor record %u at %s, chain %s", record.number, Ppa::from(record.ppa).str().c_str(),
             chain_text(record.chain).c_str());
      records.push_back(record);
    }
  };
  for (unsigned round = 0; round < 200 && (records.empty() || records.back().number < 3); ++round)
    random_commands(b, 20);
  if (records.empty() || records.back().number < 3) {
    b.error("traffic wrote no third anchor record, so the case missed its phase");
    throw TestAbort{"phase"};
  }

  // Traffic goes on until a deallocate record lands in the superblock that only the third record
  // names, because only the journal holds a deallocate.
  unsigned newest_chain = records.back().chain.empty() ? 0 : records.back().chain.back();
  unsigned deallocates = 0;
  b.nand->on_complete = [&](const Nand::Job& job) {
    AnchorRecord record;
    if (job.cpl.status == CST_CLEAN && anchor_record(job, record)) records.push_back(record);
    if (job.cpl.status != CST_CLEAN || job.op != NOP_PROGRAM) return;
    for (size_t i = 0; i < job.ops.size() && i < job.source.size(); ++i) {
      const auto& bytes = job.source[i].bytes;
      if (job.ops[i].pad || Oob::from(job.ops[i].oob).kind != KIND_JOURNAL || !bytes || bytes->size() < 4096) continue;
      if (b.model->superblock_of(Ppa::from(job.ops[i].ppa)) != newest_chain) continue;
      uint64_t count = std::min<uint64_t>(le64(*bytes, 40), RECORDS_PER_PAGE);
      for (uint64_t r = 0; r < count; ++r) {
        uint64_t entry = le64(*bytes, 64 + 8 * r);
        deallocates += (entry >> 60) == 15 && ((entry >> 56) & 15) == 0;
      }
    }
  };
  for (unsigned round = 0; round < 50 && !deallocates && records.back().number == 3; ++round) {
    random_commands(b, 8);
    submit(b, OPC_FLUSH, 0, 0);
    wait_idle(b, IDLE_WAIT);
  }
  b.note("%u deallocate records landed in superblock %u", deallocates, newest_chain);
  if (!deallocates || records.back().number != 3)
    b.error("no deallocate record landed in superblock %u before the next anchor record, so the case missed its "
            "phase",
            newest_chain);
  b.settle();
  drain_log(b, "quiet point before the cut");
  b.nand->on_complete = nullptr;
  AnchorRecord newest = records.back();
  for (const AnchorRecord& record : records)
    if (record.number > newest.number) newest = record;
  b.note("the newest anchor record %u at %s (chain %s) is unreadable during REBUILD", newest.number,
         Ppa::from(newest.ppa).str().c_str(), chain_text(newest.chain).c_str());

  Flushed flushed;
  flushed.take(b);
  unsigned failed_reads = 0;
  bool rebuilding = true;
  b.nand->on_start = [&](const Nand::Job& job) {
    if (!rebuilding || (job.op != NOP_READ && job.op != NOP_READ_OOB) || job.ops[0].ppa != newest.ppa) return;
    NandFail fail;
    fail.status = CST_UNCORRECTABLE;
    b.nand->fail_read_at[newest.ppa] = fail;
    ++failed_reads;
  };
  records.clear();
  b.nand->on_complete = [&](const Nand::Job& job) {
    AnchorRecord record;
    if (job.cpl.status == CST_CLEAN && anchor_record(job, record)) {
      b.note("REBUILD writes anchor record %u at %s, chain %s", record.number, Ppa::from(record.ppa).str().c_str(),
             chain_text(record.chain).c_str());
      records.push_back(record);
    }
  };
  unsigned state = cut_and_rebuild(b);
  rebuilding = false;
  b.nand->on_start = nullptr;
  b.nand->on_complete = nullptr;
  if (!failed_reads) b.error("REBUILD never read the newest anchor record, so the case missed its phase");
  b.note("%u reads of the newest anchor record answered UNCORRECTABLE", failed_reads);
  if (state != ST_READY) {
    drain_log(b, "after REBUILD");
    b.error("REBUILD ended in state %u with one anchor record unreadable, expected ready", state);
    return;
  }
  // The unreadable record still stands on NAND, so a record of the same number would leave two
  // records that the next REBUILD cannot tell apart.
  const Nand::Slot* kept = b.nand->slot_at(newest.ppa);
  for (const AnchorRecord& record : records)
    if (record.number <= newest.number && kept && kept->state == 1)
      b.error("REBUILD wrote anchor record %u at %s while record %u stays on NAND at %s", record.number,
              Ppa::from(record.ppa).str().c_str(), newest.number, Ppa::from(newest.ppa).str().c_str());
  flushed.check(b, "after the cut with the newest anchor record unreadable");
  drain_log(b, "after REBUILD");

  // more traffic, so that metadata superblocks are named again and programmed, then a clean cut
  random_commands(b, 300);
  b.settle();
  drain_log(b, "quiet point after more traffic");
  flushed.media_allowed.clear();
  flushed.take(b);
  state = cut_and_rebuild(b);
  if (state != ST_READY) {
    drain_log(b, "after the second REBUILD");
    b.error("the second REBUILD ended in state %u, expected ready", state);
    return;
  }
  flushed.check(b, "after the second cut");
  drain_log(b, "after the second REBUILD");
}

// The first one to three READs of journal slots during REBUILD answer UNCORRECTABLE and leave
// the staging page as it was. REBUILD must skip and report the page (0x0A) or end failed, and
// never program a block before its erase, reuse a trusted sequence number or leave its DRAM areas.
void test_loss_journal_read(Bench& b) {
  loss_drive(b, 1024);
  b.bring_up();
  for (unsigned failures = 1; failures <= 3; ++failures) {
    random_commands(b, 400);
    b.settle();
    drain_log(b, "quiet point before the cut");
    Flushed flushed;
    flushed.take(b);

    unsigned failed = 0;
    std::vector<uint32_t> failed_at;
    b.nand->on_start = [&](const Nand::Job& job) {
      if (job.op != NOP_READ || failed >= failures) return;
      const Nand::Slot* slot = b.nand->slot_at(job.ops[0].ppa);
      if (!slot || slot->state != 1 || Oob::from(slot->oob).kind != KIND_JOURNAL) return;
      NandFail fail;
      fail.status = CST_UNCORRECTABLE;
      fail.keep_buffer = true;
      b.nand->fail_read_at[job.ops[0].ppa] = fail;
      failed_at.push_back(job.ops[0].ppa);
      ++failed;
    };
    unsigned state = cut_and_rebuild(b);
    b.nand->on_start = nullptr;
    std::vector<LogLine> log = drain_log(b, "after REBUILD");
    for (uint32_t ppa : failed_at) b.note("journal slot %s read UNCORRECTABLE", Ppa::from(ppa).str().c_str());
    if (failed < failures)
      b.error("REBUILD read %u journal slots, %u were to fail, so the case missed its phase", failed, failures);
    if (state == ST_FAILED) {
      if (!logged(log, LOG_FATAL, SOURCE_REBUILD) && !logged(log, LOG_FATAL, 7))
        b.error("REBUILD ended failed after %u unreadable journal slots without a LOG_FATAL entry", failed);
      b.power_cut(8);
      b.cfg.epoch = b.cfg.epoch % 15 + 1;
      b.setup_registers();
      b.format_and_enable();
      continue;
    }
    if (state != ST_READY) {
      b.error("REBUILD ended in state %u", state);
      return;
    }
    if (!logged(log, LOG_REBUILD_ERRORS, SOURCE_REBUILD))
      b.error("REBUILD ended ready after %u unreadable journal slots without a 0x%02x entry", failed,
              LOG_REBUILD_ERRORS);

    // A skipped page may lose flushed changes, which the report stands for. The traffic after it
    // shows whether the block restarted above every trusted number and programs only erased blocks.
    flushed.check(b, "after a REBUILD with unreadable journal slots", false);
    random_commands(b, 200);
  }
  b.settle();
  drain_log(b, "quiet point at the end");
}

// A journal page reads clean in the chain read and then answers UNCORRECTABLE at its second read
// (the record pass) or its third (replay), leaving the staging page as it was. REBUILD must end
// failed with a LOG_FATAL entry, and a REBUILD without the fault must then bring back every
// flushed write.
void test_loss_journal_late_read(Bench& b) {
  loss_drive(b, 1024);
  b.bring_up();
  for (unsigned nth = 2; nth <= 3; ++nth) {
    random_commands(b, 400);
    b.settle();
    drain_log(b, "quiet point before the cut");
    Flushed flushed;
    flushed.take(b);

    std::map<uint32_t, unsigned> reads;
    uint32_t failed_at = 0;
    bool failed = false;
    b.nand->on_start = [&](const Nand::Job& job) {
      if (job.op != NOP_READ || failed) return;
      const Nand::Slot* slot = b.nand->slot_at(job.ops[0].ppa);
      if (!slot || slot->state != 1 || Oob::from(slot->oob).kind != KIND_JOURNAL) return;
      if (++reads[job.ops[0].ppa] < nth) return;
      NandFail fail;
      fail.status = CST_UNCORRECTABLE;
      fail.keep_buffer = true;
      b.nand->fail_read_at[job.ops[0].ppa] = fail;
      failed_at = job.ops[0].ppa;
      failed = true;
    };
    unsigned state = cut_and_rebuild(b);
    b.nand->on_start = nullptr;
    std::vector<LogLine> log = drain_log(b, "after REBUILD");
    if (!failed) {
      b.error("no journal slot was read %u times during REBUILD, so the case missed its phase", nth);
      return;
    }
    b.note("read %u of journal slot %s answered UNCORRECTABLE", nth, Ppa::from(failed_at).str().c_str());
    if (state != ST_FAILED) {
      b.error("REBUILD ended in state %u after read %u of a journal slot failed, expected failed", state, nth);
      return;
    }
    if (!logged(log, LOG_FATAL, SOURCE_REBUILD))
      b.error("REBUILD ended failed after read %u of a journal slot failed without a LOG_FATAL entry", nth);

    state = cut_and_rebuild(b);
    drain_log(b, "after the REBUILD without the fault");
    if (state != ST_READY) {
      b.error("the REBUILD without the fault ended in state %u, expected ready", state);
      return;
    }
    flushed.check(b, "after the REBUILD without the fault");
  }
  b.settle();
  drain_log(b, "quiet point at the end");
}

}  // namespace

void add_loss_tests(std::map<std::string, TestFn>& table) {
  table["loss_faults"] = test_loss_faults;
  table["loss_anchor"] = test_loss_anchor;
  table["loss_journal_read"] = test_loss_journal_read;
  table["loss_journal_late_read"] = test_loss_journal_late_read;
}
