#include <algorithm>
#include <cstdio>

#include "Vmft_top.h"
#include "tb.h"

namespace {

constexpr unsigned LOG_UNCORRECTABLE = 0x01, LOG_PROGRAM_FAIL = 0x04, LOG_ERASE_FAIL = 0x05;

constexpr uint64_t DEPTH_WAIT = 1000000, IDLE_WAIT = 1000000;

// a FLUSH, then quiet NAND and every write handle released
void settle(Bench& b) { b.settle(true, 1000000); }

void write_range(Bench& b, uint32_t first, uint32_t count, uint32_t per_command, bool fua = false) {
  for (uint32_t lba = first; lba < first + count; lba += per_command) {
    wait_depth(b, 16, DEPTH_WAIT);
    submit(b, OPC_WRITE, lba, std::min(per_command, first + count - lba), fua);
  }
}

bool host_program(const Nand::Job& job) {
  if (job.op != NOP_PROGRAM) return false;
  for (const ChOp& op : job.ops) {
    Oob o = Oob::from(op.oob);
    if (!op.pad && o.kind == KIND_DATA && (o.stream == STREAM_HOT || o.stream == STREAM_COLD)) return true;
  }
  return false;
}

std::vector<uint32_t> job_lbas(const Nand::Job& job) {
  std::vector<uint32_t> out;
  for (const ChOp& op : job.ops) {
    Oob o = Oob::from(op.oob);
    if (!op.pad && o.kind == KIND_DATA) out.push_back(o.lba);
  }
  return out;
}

// the final record of the newest write of every lba has been sent
bool acknowledged(Bench& b, const std::vector<uint32_t>& lbas) {
  for (uint32_t lba : lbas) {
    auto w = b.model->writes.find(b.model->state(lba).token);
    if (w == b.model->writes.end() || b.model->cmds.count(w->second.cmd)) return false;
  }
  return true;
}

// Every lba of a failed group must end in a slot outside that group, programmed after it.
void check_replaced(Bench& b, const std::vector<uint32_t>& lbas, const std::set<uint32_t>& failed_ppas) {
  unsigned shown = 0;
  for (uint32_t lba : lbas) {
    Model::LbaState st = b.model->state(lba);
    if (st.kind != 1) continue;
    auto w = b.model->writes.find(st.token);
    if (w == b.model->writes.end() || !w->second.programmed) {
      if (shown++ < 4) b.error("lba %u of the failed group was never programmed again", lba);
    } else if (failed_ppas.count(w->second.ppa)) {
      if (shown++ < 4) b.error("lba %u still maps into the failed group at %s", lba, Ppa::from(w->second.ppa).str().c_str());
    }
  }
}

// Groups of one superblock and die that still use a plane after it failed. Groups sealed before
// the failure keep the plane, so only groups sealed after the first re-placed slot count, which
// their sequence numbers show. Placement may have fetched the block list of one more group before
// the plane was marked.
struct PlaneWatch {
  unsigned sb = 0xFFFF, channel = 0, die = 0, planes = 0;
  bool armed = false;
  std::set<uint32_t> lbas;
  uint64_t replaced_seq = ~0ull;
  std::vector<uint64_t> plane_groups;  // first sequence number of each group on the failed plane
  void accept(Bench& b, const Nand::Job& job) {
    if (!armed || job.op != NOP_PROGRAM) return;
    for (const ChOp& op : job.ops) {
      Oob o = Oob::from(op.oob);
      if (!op.pad && o.kind == KIND_DATA && lbas.count(o.lba)) replaced_seq = std::min(replaced_seq, o.seq);
    }
    Ppa p = Ppa::from(job.ops[0].ppa);
    if (p.channel != channel || p.die != die || b.model->superblock_of(p) != sb) return;
    for (const ChOp& op : job.ops)
      if ((planes >> Ppa::from(op.ppa).plane) & 1) {
        plane_groups.push_back(Oob::from(job.ops[0].oob).seq);
        return;
      }
  }
  unsigned later_groups() const {
    unsigned n = 0;
    for (uint64_t seq : plane_groups) n += seq > replaced_seq;
    return n;
  }
};

// One ERASE fails: the first accepted once armed. Every later erase waits in its die queue until
// the failed one has completed. An erase already in the array on another die fails as well,
// because the NAND model's erase fault is not tied to a job, so its log entry is expected and its
// spare is checked like the target's.
struct EraseFault {
  bool armed = false, done = false;
  uint64_t target = 0;
  uint32_t ppa = 0;
  unsigned sb = 0xFFFF;
  std::set<uint64_t> outstanding;
  std::vector<std::pair<uint32_t, unsigned>> others;  // ppa and superblock of each other failure

  void install(Bench& b) {
    b.nand->on_accept = [this, &b](const Nand::Job& job) {
      if (job.op != NOP_ERASE) return;
      outstanding.insert(job.id);
      if (armed && !target) {
        target = job.id;
        ppa = job.ops[0].ppa;
        // taken before the repair rewrites the remap entry
        sb = b.model->superblock_of(Ppa::from(ppa));
        b.nand->p_erase_fail = 1.0;
      }
    };
    b.nand->on_complete = [this, &b](const Nand::Job& job) {
      outstanding.erase(job.id);
      if (target && job.id == target) {
        armed = false;
        done = true;
        b.nand->p_erase_fail = 0;
      } else if (job.op == NOP_ERASE && job.cpl.status == CST_ERASE_FAIL) {
        uint32_t other = job.ops[0].ppa;
        others.push_back({other, b.model->superblock_of(Ppa::from(other))});
        b.model->expected_log.push_back(Model::LogEntry{LOG_ERASE_FAIL, 0, other});
        ++b.model->log_total;
      }
    };
    b.nand->hold_start = [this](const Nand::Job& job) {
      return job.op == NOP_ERASE && target && !done && job.id != target;
    };
  }
  void arm(Bench& b) {
    b.run_until([&] { return outstanding.empty(); }, 2000000, "erases in flight before arming the fault");
    armed = true;
  }
};

// One chosen ERASE fails: the first that starts in the array once armed and matches the filter.
// Later erases wait until it has completed. An erase already in the array on another die fails as
// well, because the NAND model's erase fault is not tied to a job, and its log entry is expected
// like the target's.
struct ChosenEraseFault {
  bool armed = false, done = false;
  uint64_t target = 0;
  uint32_t ppa = 0;
  unsigned others_failed = 0;
  std::function<bool(const Nand::Job&)> pick;

  void install(Bench& b) {
    b.nand->on_start = [this, &b](const Nand::Job& job) {
      if (job.op != NOP_ERASE || !armed || target || !pick(job)) return;
      target = job.id;
      ppa = job.ops[0].ppa;
      b.nand->p_erase_fail = 1.0;
    };
    b.nand->on_complete = [this, &b](const Nand::Job& job) {
      if (job.op != NOP_ERASE) return;
      if (job.id == target) {
        armed = false;
        done = true;
        b.nand->p_erase_fail = 0;
      } else if (job.cpl.status == CST_ERASE_FAIL) {
        b.model->expected_log.push_back(Model::LogEntry{0x05, 0, job.ops[0].ppa});
        ++b.model->log_total;
        ++others_failed;
      }
    };
    b.nand->hold_start = [this](const Nand::Job& job) {
      return job.op == NOP_ERASE && target && !done && job.id != target;
    };
  }
  void arm() {
    armed = true;
    done = false;
    target = 0;
  }
  void remove(Bench& b) {
    b.nand->on_start = nullptr;
    b.nand->on_complete = nullptr;
    b.nand->hold_start = nullptr;
  }
};

unsigned plane_index(const Ppa& p) { return 4 * (p.channel * 8 + p.die) + p.plane; }

// After an erase failure the remap entry of the block's superblock and plane must name a spare of
// the same plane that no superblock uses and that is not bad, or 0xFFFF when none is left.
uint16_t check_spare(Bench& b, const Ppa& failed, unsigned sb) {
  Config& cfg = b.cfg;
  unsigned plane = plane_index(failed);
  uint64_t at = cfg.region_base + 4096ull * cfg.remap_page + 2ull * (512ull * sb + plane);
  uint32_t word = b.ddr->read32(at & ~3ull);
  uint16_t entry = uint16_t((at & 2) ? word >> 16 : word);
  std::set<unsigned> free_spares;
  for (unsigned k = 0; k < cfg.spares; ++k) {
    unsigned block = 1023 - k;
    if (!cfg.factory_bad.count({plane, block}) && !cfg.remap_reverse.count({plane, block})) free_spares.insert(block);
  }
  b.note("erase failure of %s in superblock %u, remap entry now 0x%04x, %zu free spares on the plane",
         failed.str().c_str(), sb, entry, free_spares.size());
  if (free_spares.empty()) {
    if (entry != 0xFFFF) {
      b.error("remap entry 0x%04x after an erase failure with no spare left, expected 0xFFFF", entry);
      return 0xFFFF;
    }
  } else if (!free_spares.count(entry)) {
    b.error("remap entry of superblock %u plane %u is 0x%04x after the erase failure of block %u, expected a free spare",
            sb, plane, entry, failed.block);
    return 0xFFFF;
  }

  // the harness follows the new remap from here on
  cfg.remap_reverse.erase({plane, failed.block});
  cfg.remap[size_t(sb) * 512 + plane] = entry;
  if (entry != 0xFFFF) cfg.remap_reverse[{plane, entry}] = sb;
  cfg.factory_bad.insert({plane, failed.block});
  return entry;
}

// cases

// A host group fails on one plane in the middle of its wordline after every write in it was
// acknowledged. Its data must be placed again, no lba may be lost, and the plane stays out of
// later groups of the superblock.
void test_err_program_ack(Bench& b) {
  GcGeometry g = corner_geometry();
  g.bad_blocks = false;
  gc_bring_up(b, g);

  bool armed = true;
  uint64_t target = 0;
  std::vector<uint32_t> lbas;
  std::set<uint32_t> failed_ppas;
  PlaneWatch watch;
  b.nand->hold_completion = [&](const Nand::Job& job) { return job.id == target && !acknowledged(b, lbas); };
  b.nand->fail_program = [&](const Nand::Job& job) -> unsigned {
    if (!armed || !host_program(job)) return 0;
    armed = false;
    target = job.id;
    lbas = job_lbas(job);
    for (const ChOp& op : job.ops) failed_ppas.insert(op.ppa);
    Ppa p = Ppa::from(job.ops[0].ppa);
    watch.sb = b.model->superblock_of(p);
    watch.channel = p.channel;
    watch.die = p.die;
    watch.planes = 1u << 1;
    watch.lbas.insert(lbas.begin(), lbas.end());
    b.model->expected_log.push_back(Model::LogEntry{LOG_PROGRAM_FAIL, 0, job.ops[0].ppa});
    ++b.model->log_total;
    return watch.planes;
  };
  b.nand->on_complete = [&](const Nand::Job& job) {
    if (job.id == target) watch.armed = true;
  };
  b.nand->on_accept = [&](const Nand::Job& job) { watch.accept(b, job); };

  // host groups wait for their superblock's naming, so programs may start after every write is
  // acknowledged
  write_range(b, 0, 1200, 8);
  wait_idle(b, IDLE_WAIT);
  b.run_until([&] { return !armed; }, 300000, "the program of a host group to fail");
  b.note("host group at %s with %zu data slots failed on plane 1 of ch%u die%u", Ppa::from(*failed_ppas.begin()).str().c_str(),
         lbas.size(), watch.channel, watch.die);

  // more writes fill the superblock past the failed wordline
  write_range(b, 1200, 800, 8);
  wait_idle(b, IDLE_WAIT);
  settle(b);
  check_replaced(b, lbas, failed_ppas);
  if (watch.replaced_seq == ~0ull) b.error("no program of the failed group's lbas followed the failure");
  if (watch.later_groups() > 1)
    b.error("%u groups of superblock %u on ch%u die%u sealed after the re-placement still used the failed plane",
            watch.later_groups(), watch.sb, watch.channel, watch.die);
  b.check_quiescent("after a host program failure");
  b.sweep_reads(0, 2000, 32);
  b.nand->hold_completion = nullptr;
  b.nand->fail_program = nullptr;
}

// DR-06: a group covered by an outstanding FLUSH fails, and so does a superseded write covered by
// another FLUSH. Neither FLUSH may complete before the data it covers is on NAND again or replaced
// by a later programmed write.
void test_err_program_flush(Bench& b) {
  GcGeometry g = corner_geometry();
  g.bad_blocks = false;
  gc_bring_up(b, g);

  // covered group
  write_range(b, 0, 40, 8);
  wait_idle(b, IDLE_WAIT);
  uint64_t flush_id = 0;
  bool flush_done = false;
  b.model->on_final = [&](const Model::Cmd& c) { flush_done |= c.command.id == flush_id; };
  uint64_t target = 0;
  std::vector<uint32_t> lbas;
  std::set<uint32_t> failed_ppas;
  b.nand->fail_program = [&](const Nand::Job& job) -> unsigned {
    if (target || !host_program(job)) return 0;
    std::vector<uint32_t> in = job_lbas(job);
    if (std::find(in.begin(), in.end(), 0u) == in.end()) return 0;
    target = job.id;
    lbas = in;
    for (const ChOp& op : job.ops) failed_ppas.insert(op.ppa);
    b.model->expected_log.push_back(Model::LogEntry{LOG_PROGRAM_FAIL, 0, job.ops[0].ppa});
    ++b.model->log_total;
    return 0x6;
  };
  b.nand->hold_completion = [&](const Nand::Job& job) { return job.id == target && !flush_id; };
  b.nand->hold_start = [&](const Nand::Job& job) { return !flush_id && host_program(job); };
  Command f;
  f.opcode = OPC_FLUSH;
  b.run(200);
  flush_id = b.host->submit(f);
  b.run_until([&] { return flush_done; }, 1000000, "FLUSH over a failed group");
  if (!target) b.error("the group of lba 0 was never programmed");
  b.note("FLUSH completed after the failed group of %zu slots was placed again", lbas.size());
  check_replaced(b, lbas, failed_ppas);
  b.nand->hold_start = nullptr;
  b.nand->hold_completion = nullptr;
  b.nand->fail_program = nullptr;

  // superseded write: lba 100 is written, covered by a FLUSH, written again, and its first group
  // fails only once the second write is in a program job
  const uint32_t lba = 100;
  submit(b, OPC_WRITE, lba, 1);
  wait_idle(b, IDLE_WAIT);
  uint64_t first_job = 0, second_job = 0;
  bool second_seen = false;
  uint64_t second_token = 0;
  b.nand->on_accept = [&](const Nand::Job& job) {
    if (!host_program(job)) return;
    std::vector<uint32_t> in = job_lbas(job);
    if (std::find(in.begin(), in.end(), lba) == in.end()) return;
    if (!first_job) first_job = job.id;
    else if (!second_job) second_job = job.id;
    second_seen |= job.id == second_job;
  };
  b.nand->hold_completion = [&](const Nand::Job& job) {
    if (job.id == first_job) return !second_seen;
    return false;
  };
  b.nand->fail_program = [&](const Nand::Job& job) -> unsigned {
    if (job.id != first_job) return 0;
    b.model->expected_log.push_back(Model::LogEntry{LOG_PROGRAM_FAIL, 0, job.ops[0].ppa});
    ++b.model->log_total;
    return 0x1;
  };
  flush_done = false;
  flush_id = b.host->submit(f);
  b.run_until([&] { return first_job != 0; }, 200000, "program of the first write");
  submit(b, OPC_WRITE, lba, 1);
  b.run_until([&] { return second_seen; }, 400000, "program job of the second write");
  second_token = b.model->state(lba).token;

  // the second program is held a while, and the FLUSH must wait for it
  uint64_t held_from = b.cycle;
  b.nand->hold_completion = [&](const Nand::Job& job) { return job.id == second_job && b.cycle < held_from + 20000; };
  b.run_until([&] { return flush_done; }, 1000000, "FLUSH over a superseded failed write");
  auto second = b.model->writes.find(second_token);
  b.note("FLUSH over the superseded write completed %llu cycles after the hold began, second write %s",
         (unsigned long long)(b.cycle - held_from),
         second != b.model->writes.end() && second->second.programmed ? "programmed" : "not programmed");
  b.model->on_final = nullptr;
  b.nand->on_accept = nullptr;
  b.nand->hold_completion = nullptr;
  b.nand->fail_program = nullptr;
  settle(b);
  b.check_quiescent("after program failures under FLUSH");
  b.sweep_reads(0, 128, 32);
}

// Watches for a program of one block, the spare that replaced a failed one.
std::function<void(const Nand::Job&)> program_of(unsigned plane, unsigned block, bool& seen) {
  return [plane, block, &seen](const Nand::Job& job) {
    if (job.op != NOP_PROGRAM) return;
    for (const ChOp& op : job.ops) {
      Ppa q = Ppa::from(op.ppa);
      if (plane_index(q) == plane && q.block == block) seen = true;
    }
  };
}

// Erase failure of a victim block during collection: the block is retired, a spare takes its
// place, and the superblock returns to use through the spare.
void test_err_erase_gc(Bench& b) {
  gc_bring_up(b, corner_geometry());
  std::mt19937_64 trace(b.rng());
  write_range(b, 0, b.cfg.max_lba, 32);
  wait_idle(b, IDLE_WAIT);
  uint64_t erases = b.nand->erases_done;
  churn(b, trace, [&] { return b.nand->erases_done > erases + 4; }, 3000000, "a collected superblock");

  EraseFault fault;
  fault.install(b);
  fault.arm(b);
  churn(b, trace, [&] { return fault.done; }, 1500000, "a failed collector erase");
  Ppa failed = Ppa::from(fault.ppa);
  unsigned sb = fault.sb;
  b.model->expected_log.push_back(Model::LogEntry{LOG_ERASE_FAIL, 0, fault.ppa});
  ++b.model->log_total;

  // the spare is erased and the superblock is programmed again through it
  wait_idle(b, IDLE_WAIT);
  b.run(20000);
  uint16_t spare = check_spare(b, failed, sb);
  for (auto& other : fault.others) check_spare(b, Ppa::from(other.first), other.second);
  b.nand->on_accept = nullptr;
  b.nand->on_complete = nullptr;
  b.nand->hold_start = nullptr;
  if (spare != 0xFFFF) {
    bool programmed = false;
    b.nand->on_accept = program_of(plane_index(failed), spare, programmed);
    churn(b, trace, [&] { return programmed; }, 1500000, "a program of the replacing spare");
    b.nand->on_accept = nullptr;
  }
  wait_idle(b, IDLE_WAIT);
  settle(b);
  b.check_quiescent("after an erase failure in collection");
  b.sweep_reads(0, b.cfg.max_lba, 64);
}

// Erase failure during FORMAT: the block is replaced and its superblock joins the free pool.
void test_err_erase_format(Bench& b) {
  GcGeometry g = corner_geometry();
  EraseFault fault;
  fault.install(b);
  fault.armed = true;
  gc_bring_up(b, g);
  if (!fault.done) {
    b.error("FORMAT issued no erase");
    return;
  }
  Ppa failed = Ppa::from(fault.ppa);
  unsigned sb = fault.sb;
  b.model->expected_log.push_back(Model::LogEntry{LOG_ERASE_FAIL, 0, fault.ppa});
  ++b.model->log_total;
  uint16_t spare = check_spare(b, failed, sb);
  for (auto& other : fault.others) check_spare(b, Ppa::from(other.first), other.second);
  b.nand->on_accept = nullptr;
  b.nand->on_complete = nullptr;
  b.nand->hold_start = nullptr;

  // writes and overwrites reach every superblock, so the replaced one is programmed through its spare
  std::mt19937_64 trace(b.rng());
  bool programmed = false;
  if (spare != 0xFFFF) b.nand->on_accept = program_of(plane_index(failed), spare, programmed);
  write_range(b, 0, b.cfg.max_lba, 32);
  if (spare != 0xFFFF)
    churn(b, trace, [&] { return programmed; }, 1500000, "a program of the replaced superblock through its spare");
  b.nand->on_accept = nullptr;
  wait_idle(b, IDLE_WAIT);
  settle(b);
  b.check_quiescent("after an erase failure in FORMAT");
  b.sweep_reads(0, b.cfg.max_lba, 64);
}

// An uncorrectable host read completes with MEDIA_ERROR and an error log entry, a corrected one
// returns its data, and the lba reads again once the fault is gone.
void test_err_read(Bench& b) {
  GcGeometry g = corner_geometry();
  gc_bring_up(b, g);
  write_range(b, 0, 64, 16);
  wait_idle(b, IDLE_WAIT);
  settle(b);
  auto ppa = [&](uint32_t lba) { return location(b, lba); };
  NandFail uncorrectable;
  uncorrectable.status = CST_UNCORRECTABLE;
  b.nand->fail_read_at[ppa(5)] = uncorrectable;
  NandFail corrected;
  corrected.status = CST_CORRECTED;
  corrected.bucket = 3;
  b.nand->fail_read_at[ppa(6)] = corrected;
  unsigned media = 0;
  b.model->on_final = [&](const Model::Cmd& c) {
    if (c.command.opcode == OPC_READ)
      for (auto& u : c.units) media += u.record == HST_MEDIA_ERROR;
  };
  submit(b, OPC_READ, 0, 8);
  wait_idle(b, IDLE_WAIT);
  if (!b.nand->fail_read_at.empty()) b.error("a directed read fault was never reached");
  if (media != 1) b.error("%u units completed MEDIA_ERROR, expected the one uncorrectable read", media);
  submit(b, OPC_READ, 5, 1);
  wait_idle(b, IDLE_WAIT);
  b.model->on_final = nullptr;
  b.check_quiescent("after an uncorrectable host read");
}

// A read with a corrected bucket at REFRESH_BUCKET refreshes its closed superblock although the
// free pool is far above GC_START, and a lower bucket refreshes nothing.
void test_wear_refresh(Bench& b) {
  GcGeometry g = corner_geometry();
  g.gc_start = 3;
  g.reserve = 2;
  gc_bring_up(b, g);
  b.regs->write(reg::REFRESH_BUCKET, 6);
  write_range(b, 0, 1600, 32);
  wait_idle(b, IDLE_WAIT);
  settle(b);

  // two closed superblocks with live data
  std::vector<unsigned> closed;
  for (unsigned sb = 1; sb < b.cfg.superblocks && closed.size() < 2; ++sb) {
    unsigned state = sb_state(b, sb) & 7;
    if ((state == 2 || state == 3) && !live_lbas(b, sb).empty()) closed.push_back(sb);
  }
  if (closed.size() < 2) {
    b.error("fewer than two closed superblocks with data after the writes");
    return;
  }
  unsigned high = closed[0], low = closed[1];
  uint32_t high_lba = live_lbas(b, high).front(), low_lba = live_lbas(b, low).front();
  NandFail bucket7;
  bucket7.status = CST_CORRECTED;
  bucket7.bucket = 7;
  NandFail bucket5 = bucket7;
  bucket5.bucket = 5;
  b.nand->fail_read_at[location(b, high_lba)] = bucket7;
  b.nand->fail_read_at[location(b, low_lba)] = bucket5;
  uint64_t high_before = b.model->erased_superblocks[high], low_before = b.model->erased_superblocks[low];
  submit(b, OPC_READ, low_lba, 1);
  submit(b, OPC_READ, high_lba, 1);
  wait_idle(b, IDLE_WAIT);
  b.note("bucket 7 read of lba %u in superblock %u, bucket 5 read of lba %u in superblock %u", high_lba, high, low_lba, low);
  b.run_until([&] { return b.model->erased_superblocks[high] > high_before; }, 1000000,
              "refresh of the superblock with a bucket 7 read");
  settle(b);
  if (b.model->erased_superblocks[low] > low_before) b.error("superblock %u was refreshed after a bucket 5 read", low);
  if (!live_lbas(b, high).empty()) b.error("superblock %u still holds live data after its refresh", high);
  b.check_quiescent("after a refresh");
  b.sweep_reads(0, 1600, 64);
}

// Erase rounds of a superblock seen on NAND, from the erases of all its blocks.
unsigned erase_rounds(Bench& b, unsigned sb) {
  unsigned blocks = 0;
  for (unsigned c = 0; c < b.cfg.channels; ++c)
    for (unsigned d = 0; d < b.cfg.dies; ++d) blocks += unsigned(__builtin_popcount(b.cfg.plane_mask(sb, c, d)));
  auto it = b.model->erased_superblocks.find(sb);
  return blocks && it != b.model->erased_superblocks.end() ? unsigned(it->second / blocks) : 0;
}

// Static wear leveling: a superblock of data that is never rewritten must be collected once the
// erase counts of the others have run more than WL_SPREAD ahead of it.
void test_wear_level(Bench& b) {
  GcGeometry g = corner_geometry();
  g.bad_blocks = false;
  gc_bring_up(b, g);
  b.cfg.wl_spread = 2;
  b.regs->write(reg::WL_SPREAD, 2);

  // cold data first, then overwrites of the other lbas only
  const uint32_t cold = 1152;
  write_range(b, 0, cold, 32);
  wait_idle(b, IDLE_WAIT);
  settle(b);
  unsigned cold_sb = b.model->superblock_of(Ppa::from(location(b, 0)));
  unsigned state = sb_state(b, cold_sb) & 7;
  if (state != 2 && state != 3) b.error("superblock %u of the cold data reads state %u, expected closed", cold_sb, state);
  uint64_t before = b.model->erased_superblocks[cold_sb];
  std::mt19937_64 trace(b.rng());
  uint64_t spread_seen_at = 0;
  unsigned spread = 0;
  uint64_t start = b.cycle;
  while (b.model->erased_superblocks[cold_sb] == before) {
    if ((b.cycle - start) % 4096 == 0) {
      unsigned high = 0;
      for (unsigned sb = 1; sb < b.cfg.superblocks; ++sb) high = std::max(high, erase_rounds(b, sb));
      spread = high - erase_rounds(b, cold_sb);
      if (spread > b.cfg.wl_spread && !spread_seen_at) spread_seen_at = b.cycle;
    }
    if (spread_seen_at && b.cycle - spread_seen_at > 1000000) {
      b.error("the cold superblock %u was not collected %llu cycles after the erase spread passed WL_SPREAD %u (now %u)",
              cold_sb, (unsigned long long)(b.cycle - spread_seen_at), b.cfg.wl_spread, spread);
      throw TestAbort{"wear leveling"};
    }
    if (b.cycle - start > 4000000) {
      b.error("the erase spread never passed WL_SPREAD (largest %u) within the run", spread);
      throw TestAbort{"wear leveling"};
    }
    if (b.host->queue.size() + b.host->in_flight() < 8) submit(b, OPC_WRITE, cold + uint32_t(trace() % (b.cfg.max_lba - cold)), 1);
    b.step();
  }
  b.note("cold superblock %u collected at an erase spread of %u, %llu cycles after it passed WL_SPREAD", cold_sb, spread,
         (unsigned long long)(spread_seen_at ? b.cycle - spread_seen_at : 0));
  wait_idle(b, IDLE_WAIT);
  settle(b);
  b.check_quiescent("after a wear-leveling victim");
  b.sweep_reads(0, b.cfg.max_lba, 64);
}

bool kind_in(const Nand::Job& job, unsigned kind) {
  if (job.op != NOP_PROGRAM) return false;
  for (const ChOp& op : job.ops)
    if (!op.pad && Oob::from(op.oob).kind == kind) return true;
  return false;
}

bool gc_summary_read(Bench& b, const Nand::Job& job) {
  uint32_t base = b.cfg.region_handle_base + b.cfg.gc_page;
  return job.op == NOP_READ && job.ops[0].handle >= base && job.ops[0].handle < base + 64;
}

bool metadata_program(const Nand::Job& job) {
  return kind_in(job, KIND_JOURNAL) || kind_in(job, KIND_CHECKPOINT) || kind_in(job, KIND_ANCHOR);
}

void expect_log(Bench& b, unsigned code, uint32_t lba, uint32_t ppa) {
  b.model->expected_log.push_back(Model::LogEntry{code, lba, ppa});
  ++b.model->log_total;
}

// overwrites of every lba of a superblock but one, so that greedy takes it next; returns the lba
// left live
uint32_t empty_superblock(Bench& b, unsigned sb) {
  std::vector<uint32_t> live = live_lbas(b, sb);
  for (size_t i = 1; i < live.size(); ++i) {
    wait_depth(b, 16, DEPTH_WAIT);
    submit(b, OPC_WRITE, live[i], 1);
  }
  wait_idle(b, IDLE_WAIT);
  return live.empty() ? b.cfg.max_lba : live[0];
}

// The summary group of a closing host superblock fails on its first plane. The collector must
// still find every live slot of that superblock, through READ_OOB of the slots that the failed
// summary slots cover, and relocate them before the erase.
void test_err_program_summary(Bench& b) {
  GcGeometry g = corner_geometry();
  g.bad_blocks = false;
  gc_bring_up(b, g);

  uint32_t failed_ppa = 0;
  unsigned failed_sb = 0;
  b.nand->fail_program = [&](const Nand::Job& job) -> unsigned {
    if (failed_ppa || !kind_in(job, KIND_SUMMARY)) return 0;
    failed_ppa = job.ops[0].ppa;
    failed_sb = b.model->superblock_of(Ppa::from(failed_ppa));
    expect_log(b, LOG_PROGRAM_FAIL, 0, failed_ppa);
    return 1u << Ppa::from(failed_ppa).plane;
  };
  write_range(b, 0, 1200, 8);
  wait_idle(b, IDLE_WAIT);
  settle(b);
  b.nand->fail_program = nullptr;
  if (!failed_ppa) {
    b.error("no summary group was programmed while 1,200 lbas were written");
    return;
  }
  b.note("summary group at %s of superblock %u failed on its first plane", Ppa::from(failed_ppa).str().c_str(), failed_sb);

  // the superblock is made the cheapest victim and collected
  unsigned oob_reads = 0;
  b.nand->on_accept = [&](const Nand::Job& job) {
    if (job.op == NOP_READ_OOB && b.model->superblock_of(Ppa::from(job.ops[0].ppa)) == failed_sb) ++oob_reads;
  };
  uint64_t erased_before = b.model->erased_superblocks[failed_sb];
  uint32_t kept = empty_superblock(b, failed_sb);
  if (kept >= b.cfg.max_lba) {
    b.error("superblock %u holds no live lba before its collection", failed_sb);
    return;
  }

  // The overwrites spare the kept lba. With it overwritten as well the victim's valid count reads
  // zero, and the collector erases the victim without reading any of its slots.
  const char* what = "collection of the superblock whose summary failed";
  const uint64_t limit = 3000000;
  std::mt19937_64 trace(b.rng());
  uint64_t start = b.cycle;
  while (b.model->erased_superblocks[failed_sb] == erased_before) {
    if (b.cycle - start > limit) {
      b.error("watchdog: %s did not happen within %llu cycles of overwrites", what, (unsigned long long)limit);
      b.note("NAND activity: %s", b.nand->activity().c_str());
      throw TestAbort{std::string("watchdog: ") + what};
    }
    if (b.host->queue.size() + b.host->in_flight() < 8) {
      uint32_t lba = uint32_t(trace() % (b.cfg.max_lba - 1));
      submit(b, OPC_WRITE, lba < kept ? lba : lba + 1, 1);
    }
    b.step();
  }
  b.nand->on_accept = nullptr;
  b.note("superblock %u collected after %u READ_OOB jobs on it", failed_sb, oob_reads);
  if (!oob_reads) b.error("superblock %u was collected without READ_OOB of the slots its failed summary covers", failed_sb);
  wait_idle(b, IDLE_WAIT);
  settle(b);
  b.check_quiescent("after a summary program failure");
  b.sweep_reads(0, b.cfg.max_lba, 64);
}

// The journal needs checkpoint rounds and truncation to run on the small drive.
void journal_bring_up(Bench& b, unsigned pages, unsigned superblocks) {
  GcGeometry g = corner_geometry();
  g.bad_blocks = false;
  g.pages = pages;
  g.superblocks = superblocks;
  gc_bring_up(b, g);
  b.regs->write(reg::CKPT_INTERVAL, 2);
  if (b.regs->read(reg::CKPT_INTERVAL) != 2) b.error("CKPT_INTERVAL did not take 2");
}

// hot rewrites with FLUSH, which seal journal pages, until a condition holds
void journal_traffic(Bench& b, std::mt19937_64& trace, const std::function<bool()>& done, uint64_t limit,
                     const char* what, bool& journal_seen) {
  uint64_t start = b.cycle;
  while (!done()) {
    if (!journal_seen && b.cycle - start > 300000) {
      b.error("no journal page was programmed within 300,000 cycles of traffic, so %s cannot happen", what);
      throw TestAbort{"no journal page"};
    }
    if (b.cycle - start > limit) {
      b.error("watchdog: %s did not happen within %llu cycles of traffic", what, (unsigned long long)limit);
      throw TestAbort{std::string("watchdog: ") + what};
    }
    if (b.host->queue.size() + b.host->in_flight() < 8) {
      Command c;
      c.opcode = trace() % 16 ? OPC_WRITE : OPC_FLUSH;
      c.lba = uint32_t(trace() % 128);
      if (trace() % 4 == 0) c.lba = uint32_t(trace() % b.cfg.max_lba);
      b.host->submit(c);
    }
    b.step();
  }
}

// A metadata group holding journal pages fails on one plane. The journal pages must be programmed
// again, and the block must go on with no acknowledged write lost.
void test_err_program_meta(Bench& b) {
  journal_bring_up(b, 12, 16);
  bool journal_seen = false;
  uint32_t failed_ppa = 0;
  std::set<uint32_t> pages;  // journal page numbers of the failed group
  std::set<uint32_t> again;
  b.nand->fail_program = [&](const Nand::Job& job) -> unsigned {
    if (failed_ppa || !kind_in(job, KIND_JOURNAL)) return 0;
    failed_ppa = job.ops[0].ppa;
    for (const ChOp& op : job.ops) {
      Oob o = Oob::from(op.oob);
      if (!op.pad && o.kind == KIND_JOURNAL) pages.insert(o.lba);
    }
    expect_log(b, LOG_PROGRAM_FAIL, 0, failed_ppa);
    return 1u << Ppa::from(failed_ppa).plane;
  };
  b.nand->on_complete = [&](const Nand::Job& job) {
    if (!metadata_program(job)) return;
    journal_seen = true;
    if (!failed_ppa || job.ops[0].ppa == failed_ppa) return;
    if (job.cpl.status != CST_CLEAN && job.cpl.status != CST_CORRECTED) return;
    for (const ChOp& op : job.ops) {
      Oob o = Oob::from(op.oob);
      if (!op.pad && o.kind == KIND_JOURNAL && pages.count(o.lba)) again.insert(o.lba);
    }
  };
  std::mt19937_64 trace(b.rng());
  journal_traffic(b, trace, [&] { return failed_ppa != 0; }, 1000000, "a failed journal program", journal_seen);
  b.note("metadata group at %s with %zu journal pages failed on its first plane", Ppa::from(failed_ppa).str().c_str(),
         pages.size());
  b.nand->fail_program = nullptr;
  journal_traffic(b, trace, [&] { return again.size() == pages.size(); }, 1000000,
                  "a second program of the failed journal pages", journal_seen);
  b.nand->on_complete = nullptr;
  wait_idle(b, IDLE_WAIT);
  settle(b);
  b.check_quiescent("after a metadata program failure");
  b.sweep_reads(0, b.cfg.max_lba, 64);
}

// The first erase of a metadata superblock by journal truncation fails. The block is replaced
// from its plane's spares like a failed erase of the collector, and the journal goes on.
void test_err_erase_truncation(Bench& b) {
  journal_bring_up(b, 6, 40);
  bool journal_seen = false;
  std::set<unsigned> metadata_sbs;
  ChosenEraseFault fault;
  fault.pick = [&](const Nand::Job& job) {
    return metadata_sbs.count(b.model->superblock_of(Ppa::from(job.ops[0].ppa))) != 0;
  };
  fault.install(b);
  b.nand->on_accept = [&](const Nand::Job& job) {
    if (!metadata_program(job)) return;
    journal_seen = true;
    unsigned sb = b.model->superblock_of(Ppa::from(job.ops[0].ppa));
    if (sb != 0) metadata_sbs.insert(sb);
  };
  fault.arm();
  unsigned sb = 0;
  std::mt19937_64 trace(b.rng());
  journal_traffic(
      b, trace,
      [&] {
        if (fault.target && !sb) sb = b.model->superblock_of(Ppa::from(fault.ppa));
        return fault.done;
      },
      2500000, "an erase of a metadata superblock", journal_seen);
  Ppa failed = Ppa::from(fault.ppa);
  expect_log(b, LOG_ERASE_FAIL, 0, fault.ppa);
  b.note("truncation erase of %s in metadata superblock %u failed", failed.str().c_str(), sb);

  // the spare is in place once the error handler is done, and the journal goes on
  b.run(20000);
  check_spare(b, failed, sb);
  uint64_t seen_at = b.cycle;
  uint64_t last_journal = 0;
  b.nand->on_accept = [&](const Nand::Job& job) {
    if (metadata_program(job)) last_journal = b.cycle;
  };
  fault.remove(b);
  journal_traffic(b, trace, [&] { return last_journal > seen_at; }, 1000000, "a journal program after the failed erase",
                  journal_seen);
  b.nand->on_accept = nullptr;
  wait_idle(b, IDLE_WAIT);
  settle(b);
  b.check_quiescent("after an erase failure in journal truncation");
  b.sweep_reads(0, b.cfg.max_lba, 64);
}

// Collector erases fail on one plane until its spares are used up. Each failure that finds a
// free good spare must name it in the remap, the last must write 0xFFFF, and the superblock must
// be used again without that plane.
void spares_case(Bench& b, bool bad_blocks, unsigned channel, unsigned die, unsigned plane_in_die) {
  GcGeometry g = corner_geometry();
  g.bad_blocks = bad_blocks;
  gc_bring_up(b, g);
  std::mt19937_64 trace(b.rng());
  write_range(b, 0, b.cfg.max_lba, 32);
  wait_idle(b, IDLE_WAIT);
  uint64_t erases = b.nand->erases_done;
  churn(b, trace, [&] { return b.nand->erases_done > erases + 4; }, 3000000, "a collected superblock");

  Ppa chosen;
  chosen.channel = channel;
  chosen.die = die;
  chosen.plane = plane_in_die;
  const unsigned plane = plane_index(chosen);
  unsigned good_spares = 0;
  for (unsigned k = 0; k < b.cfg.spares; ++k)
    good_spares += !b.cfg.factory_bad.count({plane, 1023 - k}) && !b.cfg.remap_reverse.count({plane, 1023 - k});
  // Anchor block B is on plane 1 of channel 0, die 0, and a failed anchor erase takes no spare.
  // Only erases outside superblock 0 are failed, or the remap entry would never change.
  ChosenEraseFault fault;
  fault.pick = [&](const Nand::Job& job) {
    Ppa p = Ppa::from(job.ops[0].ppa);
    return plane_index(p) == plane && b.model->superblock_of(p) != 0;
  };
  fault.install(b);
  unsigned absent_sb = 0;
  for (unsigned round = 0; round <= good_spares; ++round) {
    fault.arm();
    unsigned sb = 0;
    churn(
        b, trace,
        [&] {
          if (fault.target && !sb) sb = b.model->superblock_of(Ppa::from(fault.ppa));
          return fault.done;
        },
        2000000, "a failed collector erase on the chosen plane");
    Ppa failed = Ppa::from(fault.ppa);
    expect_log(b, LOG_ERASE_FAIL, 0, fault.ppa);

    // the remap entry changes once the spare erase and remap write are done
    uint64_t at = b.cfg.region_base + 4096ull * b.cfg.remap_page + 2ull * (512ull * sb + plane);
    b.run_until(
        [&] {
          uint32_t word = b.ddr->read32(at & ~3ull);
          return uint16_t((at & 2) ? word >> 16 : word) != failed.block;
        },
        200000, "the remap write after the erase failure");
    b.run(2000);
    uint16_t entry = check_spare(b, failed, sb);
    bool last = round == good_spares;
    if (last != (entry == 0xFFFF))
      b.error("failure %u of plane %u: remap entry 0x%04x, expected %s", round + 1, plane, entry,
              last ? "0xFFFF with every good spare used" : "a spare");
    if (last) absent_sb = sb;
  }
  fault.remove(b);
  if (fault.others_failed) b.note("%u erases on other dies failed beside the chosen ones", fault.others_failed);

  // the superblock without the plane takes data again, and no program reaches the plane in it
  bool programmed = false;
  b.nand->on_accept = [&](const Nand::Job& job) {
    if (job.op != NOP_PROGRAM) return;
    Ppa p = Ppa::from(job.ops[0].ppa);
    if (b.model->superblock_of(p) != absent_sb) return;
    programmed = true;
    for (const ChOp& op : job.ops)
      if (plane_index(Ppa::from(op.ppa)) == plane)
        b.error("program of %s on the plane that superblock %u has lost", Ppa::from(op.ppa).str().c_str(), absent_sb);
  };
  churn(b, trace, [&] { return programmed; }, 2000000, "a program of the superblock without the plane");
  b.nand->on_accept = nullptr;
  wait_idle(b, IDLE_WAIT);
  settle(b);
  b.check_quiescent("after a plane ran out of spares");
  b.sweep_reads(0, b.cfg.max_lba, 64);
}

void test_err_spares_out(Bench& b) { spares_case(b, false, 0, 1, 2); }

// The plane whose spare 1023 is factory bad and whose other spare replaced a factory bad block at
// FORMAT. An erase failure there has no good spare left, so the remap entry must become 0xFFFF
// without any operation on the bad spare.
void test_err_bad_spare(Bench& b) { spares_case(b, true, 0, 0, 1); }

// More uncorrectable host reads than the log holds. The first 32 stay in arrival order, the rest
// are counted in LOG_LOST, and the interrupt follows the level of the log.
void test_err_log_overflow(Bench& b) {
  GcGeometry g = corner_geometry();
  gc_bring_up(b, g);
  const unsigned depth = 32, reads = 40;
  write_range(b, 0, reads + 1, 8);
  wait_idle(b, IDLE_WAIT);
  settle(b);
  b.regs->write(reg::IRQ_ENABLE, 1);
  b.run(4);
  if (b.top_irq()) b.error("o_irq high with an empty error log");

  NandFail uncorrectable;
  uncorrectable.status = CST_UNCORRECTABLE;
  for (uint32_t lba = 0; lba < reads; ++lba) {
    b.nand->fail_read_at[location(b, lba)] = uncorrectable;
    submit(b, OPC_READ, lba, 1);
    wait_idle(b, IDLE_WAIT);
    if (lba == 0) {
      b.run(4);
      if (!b.top_irq()) b.error("o_irq low after the first error log entry with IRQ_ENABLE bit 0 set");
    }
  }
  b.run(16);
  std::vector<Model::LogEntry> expected = b.model->expected_log;
  b.model->expected_log.clear();
  if (expected.size() != reads) b.error("the reference expects %zu log entries from %u failed reads", expected.size(), reads);
  unsigned count = b.regs->read(reg::LOG_COUNT) & 63;
  uint64_t lost = b.regs->read64(reg::LOG_LOST), made = b.regs->read64(reg::LOG_ENTRIES);
  b.note("LOG_COUNT %u, LOG_ENTRIES %llu, LOG_LOST %llu after %u uncorrectable reads", count, (unsigned long long)made,
         (unsigned long long)lost, reads);
  if (count != depth) b.error("LOG_COUNT %u with a full log, expected %u", count, depth);
  if (lost != reads - depth) b.error("LOG_LOST %llu, expected %u", (unsigned long long)lost, reads - depth);
  if (made != reads) b.error("LOG_ENTRIES %llu, expected %u", (unsigned long long)made, reads);
  uint32_t irq = b.regs->read(reg::IRQ_STATUS);
  if (!(irq & 1) || !b.top_irq()) b.error("IRQ_STATUS 0x%x, o_irq %d with a full log", irq, b.top_irq());

  // the log keeps the oldest entries in order
  for (unsigned i = 0; i < count; ++i) {
    uint32_t h0 = b.regs->read(reg::LOG_HEAD0), h1 = b.regs->read(reg::LOG_HEAD1), h2 = b.regs->read(reg::LOG_HEAD2);
    b.regs->write(reg::LOG_POP, 1);
    if (i < expected.size() && ((h0 & 0xFF) != expected[i].code || h1 != expected[i].lba || h2 != expected[i].ppa))
      b.error("log entry %u is code 0x%02x lba %u ppa 0x%08x, expected code 0x%02x lba %u ppa 0x%08x", i, h0 & 0xFF, h1,
              h2, expected[i].code, expected[i].lba, expected[i].ppa);
  }
  b.run(4);
  irq = b.regs->read(reg::IRQ_STATUS);
  if ((b.regs->read(reg::LOG_COUNT) & 63) != 0 || (irq & 1) || b.top_irq())
    b.error("after popping every entry LOG_COUNT %u, IRQ_STATUS 0x%x, o_irq %d", b.regs->read(reg::LOG_COUNT) & 63, irq,
            b.top_irq());
  uint32_t h0 = b.regs->read(reg::LOG_HEAD0), h1 = b.regs->read(reg::LOG_HEAD1), h2 = b.regs->read(reg::LOG_HEAD2);
  if (h0 || h1 || h2) b.error("empty log shows head 0x%x 0x%x 0x%x, expected zeros", h0, h1, h2);

  // the log takes entries again, and the lost count stays
  b.nand->fail_read_at[location(b, reads)] = uncorrectable;
  submit(b, OPC_READ, reads, 1);
  wait_idle(b, IDLE_WAIT);
  b.run(16);
  if (!b.top_irq()) b.error("o_irq low after a new entry in the drained log");
  if (b.regs->read64(reg::LOG_LOST) != reads - depth) b.error("LOG_LOST changed with room in the log");
  b.check_quiescent("after an error log overflow");
  b.regs->write(reg::IRQ_ENABLE, 0);
}

// Reads of one block past RD_LIMIT refresh its superblock in the read-disturb build, and fewer
// reads of another refresh nothing. Without the counters neither is refreshed.
void test_wear_read_disturb(Bench& b) {
  GcGeometry g = corner_geometry();
  g.gc_start = 3;
  g.reserve = 2;
  gc_bring_up(b, g);
  const uint32_t limit = 200;
  b.regs->write(reg::RD_LIMIT, limit);
  uint32_t back = b.regs->read(reg::RD_LIMIT);
  if (back != (b.cfg.read_disturb ? limit : 0u)) b.error("RD_LIMIT reads %u after writing %u", back, limit);
  write_range(b, 0, 1600, 32);
  wait_idle(b, IDLE_WAIT);
  settle(b);

  std::vector<unsigned> closed;
  for (unsigned sb = 1; sb < b.cfg.superblocks && closed.size() < 2; ++sb) {
    unsigned state = sb_state(b, sb) & 7;
    if ((state == 2 || state == 3) && !live_lbas(b, sb).empty()) closed.push_back(sb);
  }
  if (closed.size() < 2) {
    b.error("fewer than two closed superblocks with data after the writes");
    return;
  }
  unsigned hot = closed[0], cold = closed[1];
  uint32_t hot_lba = live_lbas(b, hot).front(), cold_lba = live_lbas(b, cold).front();
  uint64_t hot_before = b.model->erased_superblocks[hot], cold_before = b.model->erased_superblocks[cold];
  for (uint32_t i = 0; i < limit / 2; ++i) {
    wait_depth(b, 4, DEPTH_WAIT);
    submit(b, OPC_READ, cold_lba, 1);
  }
  for (uint32_t i = 0; i < limit; ++i) {
    wait_depth(b, 4, DEPTH_WAIT);
    submit(b, OPC_READ, hot_lba, 1);
  }
  wait_idle(b, IDLE_WAIT);
  b.note("%u reads of lba %u in superblock %u, %u reads of lba %u in superblock %u", limit, hot_lba, hot, limit / 2,
         cold_lba, cold);
  uint64_t start = b.cycle;
  b.run_until([&] { return b.model->erased_superblocks[hot] > hot_before || b.cycle - start > 600000; }, 700000,
              "read-disturb window");
  bool refreshed = b.model->erased_superblocks[hot] > hot_before;
  if (b.cfg.read_disturb && !refreshed)
    b.error("superblock %u was not refreshed within 600,000 cycles of %u reads at RD_LIMIT %u", hot, limit, limit);
  if (!b.cfg.read_disturb && refreshed) b.error("superblock %u was refreshed in the build without read counters", hot);
  if (refreshed) b.note("superblock %u refreshed %llu cycles after its last read", hot, (unsigned long long)(b.cycle - start));
  settle(b);
  if (b.model->erased_superblocks[cold] > cold_before)
    b.error("superblock %u was refreshed after %u reads, below RD_LIMIT", cold, limit / 2);
  if (refreshed && !live_lbas(b, hot).empty()) b.error("superblock %u still holds live data after its refresh", hot);
  b.check_quiescent("after reads toward RD_LIMIT");
  b.sweep_reads(0, 1600, 64);
}

// Seeded faults on every kind of NAND operation under mixed traffic with the collector running:
// program failures of any group, erase failures of the collector and of spare erases, corrected
// reads with every bucket, and uncorrectable or bad-OOB host and summary reads. The three
// invariants are checked at every read, every erase and every quiet point.
void test_err_random(Bench& b) {
  GcGeometry g = corner_geometry();
  g.bad_spare = false;
  gc_bring_up(b, g);
  b.regs->write(reg::REFRESH_BUCKET, 5);
  std::mt19937_64 trace(b.rng());
  write_range(b, 0, b.cfg.max_lba, 32);
  wait_idle(b, IDLE_WAIT);

  b.nand->p_program_fail = 0.01;
  b.nand->p_erase_fail = 0.01;
  b.nand->p_corrected = 0.05;
  uint64_t programs_failed = 0, erases_failed = 0, read_faults = 0, summary_faults = 0;
  b.nand->on_start = [&](const Nand::Job& job) {
    if (job.op != NOP_READ) return;
    HandleInfo* buffer = b.host->handle(job.ops[0].handle);
    bool host = buffer && buffer->use == HandleUse::HOST_READ;
    bool summary = gc_summary_read(b, job);
    // rates that keep a round's log entries within the 32 the log holds
    if ((!host || !b.chance(0.006)) && (!summary || !b.chance(0.05))) return;
    NandFail fail;
    fail.status = CST_UNCORRECTABLE;
    if (host && b.chance(0.3)) {
      fail.status = CST_CLEAN;
      fail.corrupt_oob = true;
    }
    b.nand->fail_read_at[job.ops[0].ppa] = fail;
    ++(host ? read_faults : summary_faults);
  };
  b.nand->on_complete = [&](const Nand::Job& job) {
    if (job.op == NOP_PROGRAM && job.cpl.status == CST_PROGRAM_FAIL) {
      expect_log(b, LOG_PROGRAM_FAIL, 0, job.ops[0].ppa);
      ++programs_failed;
    }
    if (job.op == NOP_ERASE && job.cpl.status == CST_ERASE_FAIL) {
      expect_log(b, LOG_ERASE_FAIL, 0, job.ops[0].ppa);
      ++erases_failed;
    }
  };

  const unsigned rounds = 3 * b.scale;
  for (unsigned round = 0; round < rounds; ++round) {
    for (unsigned i = 0; i < 1000; ++i) {
      wait_depth(b, 16, DEPTH_WAIT);
      Command c;
      unsigned r = unsigned(trace() % 100);
      c.opcode = r < 60 ? OPC_WRITE : r < 88 ? OPC_READ : r < 97 ? OPC_DEALLOCATE : OPC_FLUSH;
      c.count = c.opcode == OPC_READ ? uint32_t(1 + trace() % 8) : trace() % 4 ? 1 : uint32_t(1 + trace() % 8);
      c.fua = c.opcode == OPC_WRITE && trace() % 10 == 0;
      c.lba = uint32_t(trace() % (b.cfg.max_lba - 8));
      b.host->submit(c);
    }
    wait_idle(b, IDLE_WAIT);
    settle(b);
    b.note("round %u: %llu program and %llu erase failures, %llu host and %llu summary read faults so far", round,
           (unsigned long long)programs_failed, (unsigned long long)erases_failed, (unsigned long long)read_faults,
           (unsigned long long)summary_faults);
    b.check_quiescent("in seeded NAND failures");
  }
  b.nand->p_program_fail = 0;
  b.nand->p_erase_fail = 0;
  b.nand->p_corrected = 0;
  b.nand->on_start = nullptr;
  b.nand->on_complete = nullptr;
  if (!programs_failed || !erases_failed || !read_faults || !summary_faults)
    b.error("a fault class was never injected: %llu program, %llu erase, %llu host read, %llu summary read",
            (unsigned long long)programs_failed, (unsigned long long)erases_failed, (unsigned long long)read_faults,
            (unsigned long long)summary_faults);
  b.sweep_reads(0, b.cfg.max_lba, 64);
  b.check_quiescent("after seeded NAND failures");
}

// Stray channel completions and AXI responses of the current epoch are logged with their channel
// and tag or their ID, two strays of one cycle on different channels both, and none while the block
// is idle after a reset. Each injection is delivered in a quiet state, and the harness takes the
// expected tag or ID from what its own models put on the ports.
void test_err_strays(Bench& b) {
  b.bring_up();
  write_range(b, 0, 64, 8);
  wait_idle(b, IDLE_WAIT);
  settle(b);

  unsigned watch_channels = 0;
  bool watch_r = false, watch_b = false;
  uint64_t nand_spurious = b.nand->spurious_delivered, ddr_spurious = b.ddr->spurious_delivered;
  std::vector<std::pair<unsigned, uint32_t>> delivered;  // code, log PPA word
  b.each_cycle = [&] {
    if (b.in_reset) return;
    if (b.nand->spurious_delivered != nand_spurious) {
      for (unsigned c = 0; c < NUM_CHANNELS; ++c)
        if ((watch_channels >> c & 1) && (b.top->i_ch_cpl_valid >> c & 1)) {
          uint32_t tag = uint32_t(get_bits(b.top->i_ch_cpl.data(), c * CPL_BITS + 138, 16));
          delivered.push_back({0x0C, (c << 16) | tag});
          watch_channels &= ~(1u << c);
        }
      nand_spurious = b.nand->spurious_delivered;
    }
    if (b.ddr->spurious_delivered != ddr_spurious) {
      if (watch_r && b.top->i_axi_rvalid) {
        delivered.push_back({0x0D, uint32_t(b.top->i_axi_rid)});
        watch_r = false;
      } else if (watch_b && b.top->i_axi_bvalid) {
        delivered.push_back({0x0D, uint32_t(b.top->i_axi_bid)});
        watch_b = false;
      }
      ddr_spurious = b.ddr->spurious_delivered;
    }
  };
  auto deliver = [&](const char* what) {
    b.run_until([&] { return watch_channels == 0 && !watch_r && !watch_b; }, 2000, what);
    b.run(16);
  };

  if (!b.nand->inject_unknown(0)) b.error("no free tag for an unknown completion");
  watch_channels = 1;
  deliver("unknown completion");
  if (!b.nand->inject_retired(1)) b.error("no retired tag to repeat");
  watch_channels = 2;
  deliver("retired completion");
  if (!b.nand->inject_unknown(15)) b.error("no free tag for a completion on an unused channel");
  watch_channels = 1u << 15;
  deliver("completion on an unused channel");
  b.nand->inject_unknown(0);
  b.nand->inject_unknown(1);
  watch_channels = 3;
  deliver("two completions in one cycle");
  b.ddr->inject_unknown_read_response();
  watch_r = true;
  deliver("unknown read response");
  b.ddr->inject_unknown_write_response();
  watch_b = true;
  deliver("unknown write response");
  b.each_cycle = nullptr;

  if (delivered.size() != 7) b.error("%zu of 7 stray completions and responses seen at the ports", delivered.size());
  for (auto& d : delivered) expect_log(b, d.first, 0, d.second);
  b.check_quiescent("after stray completions and responses");

  // in the idle state after a reset nothing is logged, whatever the epoch
  b.reset_block(6);
  b.cfg.epoch = 0;
  b.nand->inject_unknown(0);
  b.ddr->inject_unknown_read_response();
  b.run(200);
  uint64_t dropped_cpl = b.regs->read64(reg::DROPPED_CPL), dropped_axi = b.regs->read64(reg::DROPPED_AXI);
  uint64_t made = b.regs->read64(reg::LOG_ENTRIES);
  unsigned count = b.regs->read(reg::LOG_COUNT) & 63;
  if (dropped_cpl != b.dropped_cpl_expected() || dropped_axi != b.dropped_axi_expected())
    b.error("DROPPED_CPL %llu and DROPPED_AXI %llu in the idle state, expected %llu and %llu",
            (unsigned long long)dropped_cpl, (unsigned long long)dropped_axi,
            (unsigned long long)b.dropped_cpl_expected(), (unsigned long long)b.dropped_axi_expected());
  if (made != 0 || count != 0)
    b.error("LOG_ENTRIES %llu, LOG_COUNT %u after strays of the current epoch in the idle state, expected none",
            (unsigned long long)made, count);
}

}  // namespace

void add_err_tests(std::map<std::string, TestFn>& table) {
  table["err_program_ack"] = test_err_program_ack;
  table["err_program_flush"] = test_err_program_flush;
  table["err_erase_gc"] = test_err_erase_gc;
  table["err_erase_format"] = test_err_erase_format;
  table["err_read"] = test_err_read;
  table["wear_refresh"] = test_wear_refresh;
  table["wear_level"] = test_wear_level;
  table["err_program_summary"] = test_err_program_summary;
  table["err_program_meta"] = test_err_program_meta;
  table["err_erase_truncation"] = test_err_erase_truncation;
  table["err_spares_out"] = test_err_spares_out;
  table["err_bad_spare"] = test_err_bad_spare;
  table["err_log_overflow"] = test_err_log_overflow;
  table["wear_read_disturb"] = test_wear_read_disturb;
  table["err_random"] = test_err_random;
  table["err_strays"] = test_err_strays;
}
