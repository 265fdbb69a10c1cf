#include <algorithm>
#include <cstdio>
#include <cstring>

#include "Vmft_top.h"
#include "tb.h"

Nand::Nand(Bench& bench) : bench_(bench), channels_(NUM_CHANNELS) {
  for (auto& ch : channels_) ch.dies.resize(8);
  for (unsigned c = 0; c < NUM_CHANNELS; ++c) {
    presented_tags_[c] = 0;
    presented_valid_[c] = false;
  }
}

static uint64_t block_key(unsigned ch, unsigned die, unsigned plane, unsigned block) {
  return (uint64_t(ch) << 24) | (uint64_t(die) << 20) | (uint64_t(plane) << 16) | block;
}

Nand::Block& Nand::block_of(unsigned ch, unsigned die, unsigned plane, unsigned block) {
  auto it = blocks_.find(block_key(ch, die, plane, block));
  if (it != blocks_.end()) return it->second;

  // a block never erased here holds unknown content
  Block fresh;
  fresh.slots.resize(size_t(bench_.cfg.pages) * SLOTS_PER_PAGE);
  for (auto& s : fresh.slots) {
    s.state = 2;
    for (auto& w : s.oob) w = uint32_t(bench_.rng());
    s.content.token = TOKEN_TORN;
  }
  return blocks_.emplace(block_key(ch, die, plane, block), std::move(fresh)).first->second;
}

const Nand::Block* Nand::find_block(unsigned ch, unsigned die, unsigned plane, unsigned block) const {
  auto it = blocks_.find(block_key(ch, die, plane, block));
  return it == blocks_.end() ? nullptr : &it->second;
}

const Nand::Slot* Nand::slot_at(uint32_t ppa) const {
  Ppa p = Ppa::from(ppa);
  const Block* b = find_block(p.channel, p.die, p.plane, p.block);
  if (!b || p.page * SLOTS_PER_PAGE + p.slot >= b->slots.size()) return nullptr;
  return &b->slots[p.page * SLOTS_PER_PAGE + p.slot];
}

const std::vector<uint32_t>* Nand::holders(uint64_t seq) const {
  auto it = numbers_.find(seq);
  return it == numbers_.end() ? nullptr : &it->second;
}

// FORMAT restarts the counter at 1, so numbers left on blocks that it does not erase may be given
// again
void Nand::forget_numbers() {
  numbers_.clear();
  for (auto& kv : blocks_)
    for (auto& s : kv.second.slots) s.numbered = false;
}

void Nand::number(Slot& slot, uint32_t ppa) {
  Oob oob = Oob::from(slot.oob);
  if (slot.state != 1 || !oob.crc_ok()) return;
  slot.numbered = true;
  numbers_[oob.seq].push_back(ppa);
}

// called before the slot changes
void Nand::unnumber(Slot& slot, uint32_t ppa) {
  if (!slot.numbered) return;
  slot.numbered = false;
  auto it = numbers_.find(Oob::from(slot.oob).seq);
  if (it == numbers_.end()) return;
  auto& list = it->second;
  list.erase(std::remove(list.begin(), list.end(), ppa), list.end());
  if (list.empty()) numbers_.erase(it);
}

const Nand::Buffer* Nand::buffer(uint32_t handle) const {
  auto it = buffers_.find(handle);
  return it == buffers_.end() ? nullptr : &it->second;
}

bool Nand::job_tag_free(uint16_t tag) const { return jobs_.find(tag) == jobs_.end(); }

void Nand::drive(Vmft_top* top) {
  bool live = !bench_.in_reset;
  bool first = live && bench_.cycle == bench_.reset_end_cycle;
  uint16_t ready = 0;
  for (unsigned c = 0; c < NUM_CHANNELS; ++c) {
    channels_[c].ready = live && bench_.chance(p_op_ready);
    if (channels_[c].ready) ready |= uint16_t(1u << c);
  }
  top->i_ch_op_ready = ready;

  // tags the block presents now, so that no injected completion meets its own job
  for (unsigned c = 0; c < NUM_CHANNELS; ++c) {
    presented_valid_[c] = (top->o_ch_op_valid >> c) & 1;
    presented_tags_[c] = uint16_t(get_bits(top->o_ch_op.data(), c * OP_BITS, 16));
  }

  uint16_t valid = 0;
  for (unsigned c = 0; c < NUM_CHANNELS; ++c) {
    Channel& ch = channels_[c];
    ch.presenting = false;
    ChCpl noise;
    noise.tag = uint16_t(bench_.rng());
    noise.status = unsigned(bench_.rng() & 7);
    for (auto& w : noise.oob) w = uint32_t(bench_.rng());
    if (live) {
      for (size_t i = 0; i < ch.cpls.size(); ++i) {
        CplItem& item = ch.cpls[i];
        if (item.stale && hold_stale && !(first && first_cycle_stale)) continue;
        if (!item.stale && item.due > bench_.cycle) continue;
        if (item.job && !item.stale && hold_completion && hold_completion(*item.job)) continue;
        if (!item.job && !item.stale) {
          bool clash = false;
          for (unsigned k = 0; k < NUM_CHANNELS; ++k)
            clash |= presented_valid_[k] && presented_tags_[k] == item.cpl.tag;
          if (clash) continue;
        }
        if (i != 0) std::swap(ch.cpls[0], ch.cpls[i]);
        ch.presenting = true;
        break;
      }
    }
    if (ch.presenting) {
      ch.cpls[0].cpl.to(top->i_ch_cpl.data(), c * CPL_BITS);
      valid |= uint16_t(1u << c);
    } else {
      noise.to(top->i_ch_cpl.data(), c * CPL_BITS);
    }
  }
  top->i_ch_cpl_valid = valid;
}

void Nand::sample(Vmft_top* top) {
  bool live = !bench_.in_reset;
  if (live && top->o_ch_cpl_ready != 0xFFFF)
    bench_.error("o_ch_cpl_ready 0x%04x out of reset, every channel must be ready", top->o_ch_cpl_ready);
  for (unsigned c = 0; c < NUM_CHANNELS; ++c) {
    Channel& ch = channels_[c];
    bool valid = (top->o_ch_op_valid >> c) & 1;
    ch.fire_op = valid && ch.ready;
    if (ch.fire_op) ch.op = ChOp::from(top->o_ch_op.data(), c * OP_BITS);
    ch.fire_cpl = ch.presenting && ((top->o_ch_cpl_ready >> c) & 1);
  }
}

void Nand::update() {
  for (unsigned c = 0; c < NUM_CHANNELS; ++c) {
    Channel& ch = channels_[c];
    if (ch.fire_op) accept_op(c, ch.op);
    if (ch.fire_cpl) {
      CplItem item = ch.cpls.front();
      ch.cpls.pop_front();
      if (item.stale) {
        ++stale_delivered;
      } else if (!item.job) {
        ++spurious_delivered;
      } else {
        Job& job = *item.job;
        jobs_.erase(job.tag);
        retired_.push_back(job.tag);
        if (retired_.size() > 64) retired_.pop_front();
        if (job.op == NOP_PROGRAM) bench_.model->program_done(job.id, item.cpl.status, item.cpl.plane_mask);
        if (job.op == NOP_ERASE && item.cpl.status == CST_CLEAN) ++erases_done;
        last_activity = bench_.cycle;
        if (on_complete) on_complete(job);
        if (on_retire) on_retire(job);
      }
    }
  }

  // dies
  for (unsigned c = 0; c < NUM_CHANNELS; ++c) {
    for (unsigned d = 0; d < 8; ++d) {
      Die& die = channels_[c].dies[d];
      if (die.busy && die.busy_until <= bench_.cycle) {
        execute(*die.busy);
        CplItem item;
        item.cpl = die.busy->cpl;
        item.job = die.busy;
        item.stale = die.busy->stale;
        item.due = bench_.cycle + bench_.range(0, cpl_delay_max);
        channels_[c].cpls.push_back(item);
        die.busy.reset();
      }
      if (!die.busy && !die.queue.empty()) start(c, d);
    }
  }
}

void Nand::start(unsigned channel, unsigned d) {
  Die& die = channels_[channel].dies[d];

  // A job of an older epoch starts before every job of a later one on its die, also while a case
  // holds it. Within one epoch reads pass queued programs and erases.
  uint64_t oldest = die.queue.front()->resets_before;
  for (const auto& j : die.queue) oldest = std::min(oldest, j->resets_before);
  auto held = [&](const std::shared_ptr<Job>& j) {
    if (j->resets_before != oldest) return true;
    return j->stale ? hold_stale_start && hold_stale_start(*j) : hold_start && hold_start(*j);
  };
  auto pick = die.queue.end();
  for (auto it = die.queue.begin(); it != die.queue.end(); ++it)
    if (((*it)->op == NOP_READ || (*it)->op == NOP_READ_OOB) && !held(*it)) {
      pick = it;
      break;
    }
  if (pick == die.queue.end())
    for (auto it = die.queue.begin(); it != die.queue.end(); ++it)
      if (!held(*it)) {
        pick = it;
        break;
      }
  if (pick == die.queue.end()) return;
  die.busy = *pick;
  die.queue.erase(pick);
  const Config& cfg = bench_.cfg;
  auto slow = die_program_time.find(channel * 8 + d);
  unsigned program_time = slow == die_program_time.end() ? cfg.t_program : slow->second;
  unsigned time = die.busy->op == NOP_PROGRAM ? program_time
                  : die.busy->op == NOP_ERASE ? cfg.t_erase
                                              : cfg.t_read;
  die.busy_until = bench_.cycle + time;

  // the sequencer moves the source buffers to the die when the program starts
  Job& job = *die.busy;
  if (job.op == NOP_PROGRAM && job.source.empty()) take_sources(job);
  if (on_start && !job.stale) on_start(job);
}

void Nand::take_sources(Job& job) {
  const Config& cfg = bench_.cfg;
  Host& host = *bench_.host;
  for (const ChOp& op : job.ops) {
    Content c;
    if (op.pad) {
      c.token = TOKEN_PAD;
    } else if (op.handle >= cfg.region_handle_base && op.handle - cfg.region_handle_base < cfg.region_pages) {
      auto bytes = std::make_shared<std::vector<uint8_t>>(4096);
      bench_.ddr->read_bytes(cfg.region_base + 4096ull * (op.handle - cfg.region_handle_base), bytes->data(), 4096);
      c.bytes = bytes;
      c.token = digest(*bytes);
      if (!job.stale && Oob::from(op.oob).kind == KIND_SUMMARY) check_summary(job, op, *bytes);
    } else if (HandleInfo* info = host.handle(op.handle)) {
      c.token = info->token;
    } else if (const Buffer* b = buffer(op.handle)) {
      c = b->content;
    } else {
      c.token = TOKEN_TORN;
    }
    job.source.push_back(c);
  }
}

// Summary staging names the lba of every earlier slot of the die's block.
void Nand::check_summary(const Job& job, const ChOp& op, const std::vector<uint8_t>& bytes) {
  const Config& cfg = bench_.cfg;
  Ppa p = Ppa::from(op.ppa);
  uint32_t page = op.handle - cfg.region_handle_base;
  if (page < cfg.summary_page || page >= cfg.summary_page + cfg.summary_pages()) {
    bench_.error("summary slot %s programmed from region page %u outside summary staging", p.str().c_str(), page);
    return;
  }
  unsigned area = (page - cfg.summary_page) / 32, within = (page - cfg.summary_page) % 32;
  unsigned die_index = p.channel * 8 + p.die;
  if (area / 4 != die_index) {
    bench_.error("summary slot %s of die %u programmed from the staging of die %u", p.str().c_str(), die_index, area / 4);
    return;
  }
  unsigned data_pages = cfg.pages - 3;
  unsigned mismatches = 0;

  // the block remap in dram, which the block rewrites when it retires or replaces a block
  auto entry = [&](unsigned sb, unsigned plane_index) {
    uint16_t value = 0xFFFF;
    bench_.ddr->read_bytes(cfg.region_base + 4096ull * cfg.remap_page + 2ull * (512ull * sb + plane_index),
                           reinterpret_cast<uint8_t*>(&value), 2);
    return value;
  };
  unsigned sb = 0xFFFF;
  for (unsigned n = 1; n < cfg.superblocks && sb == 0xFFFF; ++n) {
    uint16_t e = entry(n, 4 * die_index + p.plane);
    if (e != 0xFFFF && (e & 0x3FF) == p.block) sb = n;
  }
  if (sb == 0xFFFF) {
    bench_.error("summary slot %s lies in a block that the block remap gives to no superblock", p.str().c_str());
    return;
  }
  for (unsigned word = 0; word < 1024; ++word) {
    unsigned index = within * 1024 + word;
    unsigned pg = index / 16, plane = (index / 4) % 4, slot = index % 4;
    if (pg >= data_pages) break;

    // each plane of the superblock has its own block in the remap
    uint16_t e = entry(sb, 4 * die_index + plane);
    if (e == 0xFFFF) continue;
    unsigned block = e & 0x3FF;
    const Block* b = find_block(p.channel, p.die, plane, block);
    if (!b) continue;
    const Slot& s = b->slots[pg * SLOTS_PER_PAGE + slot];
    if (s.state != 1) continue;
    Oob o = Oob::from(s.oob);
    uint32_t want = o.kind == KIND_DATA ? o.lba : NO_LBA;
    uint32_t got = uint32_t(bytes[4 * word]) | (uint32_t(bytes[4 * word + 1]) << 8) |
                   (uint32_t(bytes[4 * word + 2]) << 16) | (uint32_t(bytes[4 * word + 3]) << 24);
    if (got != want && mismatches++ < 4)
      bench_.error("summary of ch%u die%u superblock %u names lba 0x%08x for page %u plane %u slot %u, which holds 0x%08x",
                   p.channel, p.die, sb, got, pg, plane, slot, want);
  }
  (void)job;
}

void Nand::accept_op(unsigned channel, const ChOp& op) {
  if (on_op) on_op(channel, op);
  Channel& ch = channels_[channel];
  Ppa p = Ppa::from(op.ppa);
  const Config& cfg = bench_.cfg;
  if (p.channel != channel)
    bench_.error("channel %u op names ppa %s of another channel", channel, p.str().c_str());
  if (channel >= cfg.channels || p.die >= cfg.dies)
    bench_.error("op on channel %u die %u outside the geometry in use", channel, p.die);
  if (p.page >= cfg.pages) bench_.error("op on %s past the pages in use", p.str().c_str());
  if (cfg.factory_bad.count({4 * (p.channel * 8 + p.die) + p.plane, p.block}))
    bench_.error("op %u on %s, a factory bad block", op.op, p.str().c_str());
  if (tag_epoch(op.tag) != cfg.epoch)
    bench_.error("op tag 0x%04x carries epoch %u, EPOCH is %u", op.tag, tag_epoch(op.tag), cfg.epoch);

  if (!ch.assembling.empty()) {
    if (op.op != NOP_PROGRAM || op.tag != ch.assembling[0].tag) {
      bench_.error("channel %u: op %u tag 0x%04x inside program job 0x%04x", channel, op.op, op.tag,
                   ch.assembling[0].tag);
      ch.assembling.clear();
    }
  }
  if (op.op == NOP_PROGRAM) {
    ch.assembling.push_back(op);
    if (ch.assembling.size() > 3 * PLANES * SLOTS_PER_PAGE) {
      bench_.error("channel %u: program job 0x%04x longer than one wordline", channel, op.tag);
      ch.assembling.clear();
      return;
    }
    if (!op.last) return;
  } else if (!op.last) {
    bench_.error("channel %u: %s op without last", channel, op.op == NOP_ERASE ? "ERASE" : "READ");
  }

  auto job = std::make_shared<Job>();
  job->id = next_job_++;
  job->tag = op.tag;
  job->op = op.op;
  job->channel = channel;
  job->die = p.die;
  job->accept_cycle = bench_.cycle;
  job->resets_before = block_resets_;
  if (op.op == NOP_PROGRAM) {
    job->ops.swap(ch.assembling);
  } else {
    job->ops.push_back(op);
  }
  accept_job(channel, job);
}

void Nand::accept_job(unsigned channel, std::shared_ptr<Job> job) {
  const ChOp& first = job->ops[0];
  Ppa p = Ppa::from(first.ppa);
  ++jobs_issued;

  if (!job_tag_free(job->tag)) bench_.error("job tag 0x%04x is already outstanding", job->tag);

  // an injected completion must never meet a real job of the same tag
  for (auto& c : channels_)
    for (auto it = c.cpls.begin(); it != c.cpls.end();)
      if (!it->job && !it->stale && it->cpl.tag == job->tag) {
        it = c.cpls.erase(it);
      } else {
        ++it;
      }

  // per-die limits
  unsigned writes = 0, reads = 0;
  for (auto& kv : jobs_) {
    const Job& j = *kv.second;
    if (j.channel != channel || j.die != job->die) continue;
    if (j.op == NOP_PROGRAM || j.op == NOP_ERASE) ++writes;
    else ++reads;
  }
  if ((job->op == NOP_PROGRAM || job->op == NOP_ERASE) && writes >= 1)
    bench_.error("second program or erase job outstanding on channel %u die %u", channel, job->die);
  if ((job->op == NOP_READ || job->op == NOP_READ_OOB) && reads >= 4)
    bench_.error("fifth read job outstanding on channel %u die %u", channel, job->die);

  Host& host = *bench_.host;
  const Config& cfg = bench_.cfg;
  auto region_handle = [&](uint32_t h) {
    return h >= cfg.region_handle_base && h - cfg.region_handle_base < cfg.region_pages;
  };

  // activity by kind, for the watchdog's report
  if (job->op == NOP_READ && region_handle(first.handle)) ++region_reads;
  if (job->op == NOP_READ && host.hal_taken.count(first.handle)) ++own_handle_reads;
  if (job->op == NOP_READ_OOB) ++oob_reads;
  if (job->op == NOP_PROGRAM && Oob::from(first.oob).stream == STREAM_RELOC) ++relocation_programs;
  if (job->op == NOP_ERASE) ++erases_issued;

  switch (job->op) {
    case NOP_PROGRAM:
      check_program_job(*job);
      for (const ChOp& op : job->ops) {
        if (!op.pad) {
          HandleInfo* h = host.handle(op.handle);
          bool ok = region_handle(op.handle) || host.hal_taken.count(op.handle) ||
                    (h && h->use == HandleUse::HOST_WRITE);
          if (!ok) bench_.error("PROGRAM from handle 0x%08x that the block does not hold", op.handle);
        }
        bench_.model->program_op(channel, op, job->id, job->tag);
      }
      break;
    case NOP_READ: {
      HandleInfo* h = host.handle(first.handle);
      bool ok = region_handle(first.handle) || host.hal_taken.count(first.handle) ||
                (h && h->use == HandleUse::HOST_READ);
      if (!ok) bench_.error("READ into handle 0x%08x that is no read buffer of the block", first.handle);
      break;
    }
    case NOP_READ_OOB:
      if (first.handle != 0) bench_.error("READ_OOB with handle 0x%08x, expected 0", first.handle);
      break;
    case NOP_ERASE:
      if (first.handle != 0) bench_.error("ERASE with handle 0x%08x, expected 0", first.handle);
      if (p.page != 0 || p.slot != 0) bench_.error("ERASE of %s with page or slot set", p.str().c_str());
      for (auto& kv : jobs_) {
        const Job& j = *kv.second;
        if (j.op != NOP_READ && j.op != NOP_READ_OOB) continue;
        Ppa r = Ppa::from(j.ops[0].ppa);
        if (r.channel == p.channel && r.die == p.die && r.plane == p.plane && r.block == p.block)
          bench_.error("ERASE of %s while a read of the block is outstanding", p.str().c_str());
      }
      bench_.model->erase_op(p);
      break;
  }
  if (source_at_take && job->op == NOP_PROGRAM) take_sources(*job);
  jobs_[job->tag] = job;
  channels_[channel].dies[job->die].queue.push_back(job);
  last_activity = bench_.cycle;
  if (on_accept) on_accept(*job);
}

void Nand::check_program_job(Job& job) {
  const auto& ops = job.ops;
  Ppa p0 = Ppa::from(ops[0].ppa);
  const Config& cfg = bench_.cfg;

  // one die, pages 3w to 3w + 2, planes in order, four slots in order
  std::vector<unsigned> planes;
  for (const ChOp& op : ops) {
    Ppa p = Ppa::from(op.ppa);
    if (p.page != p0.page) break;
    if (planes.empty() || planes.back() != p.plane) planes.push_back(p.plane);
  }
  size_t expected = 3 * planes.size() * SLOTS_PER_PAGE;
  bool shape = p0.page % 3 == 0 && ops.size() == expected && p0.page + 2 < cfg.pages;
  std::map<unsigned, unsigned> block_of_plane;
  for (size_t i = 0; shape && i < ops.size(); ++i) {
    Ppa p = Ppa::from(ops[i].ppa);
    unsigned page = p0.page + unsigned(i / (planes.size() * SLOTS_PER_PAGE));
    unsigned plane = planes[(i / SLOTS_PER_PAGE) % planes.size()];
    unsigned slot = unsigned(i % SLOTS_PER_PAGE);
    if (p.die != p0.die || p.page != page || p.plane != plane || p.slot != slot) shape = false;
    auto it = block_of_plane.find(p.plane);
    if (it == block_of_plane.end()) block_of_plane[p.plane] = p.block;
    else if (it->second != p.block) shape = false;
    if (ops[i].tag != job.tag) shape = false;
    if (ops[i].last != (i + 1 == ops.size())) shape = false;
  }
  for (size_t k = 1; k < planes.size(); ++k)
    if (planes[k] <= planes[k - 1]) shape = false;
  if (!shape) {
    bench_.error("program job 0x%04x of %zu ops from %s is not one wordline ordered by page, plane, slot",
                 job.tag, ops.size(), p0.str().c_str());
    for (const ChOp& op : ops) bench_.note("  op %s last %d pad %d", Ppa::from(op.ppa).str().c_str(), op.last, op.pad);
  }
}

void Nand::execute(Job& job) {
  const Config& cfg = bench_.cfg;
  Host& host = *bench_.host;
  ChCpl& cpl = job.cpl;
  cpl.tag = job.tag;
  cpl.status = CST_CLEAN;
  const ChOp& first = job.ops[0];
  Ppa p = Ppa::from(first.ppa);
  auto region_page = [&](uint32_t h) -> int64_t {
    if (h >= cfg.region_handle_base && h - cfg.region_handle_base < cfg.region_pages)
      return int64_t(h - cfg.region_handle_base);
    return -1;
  };

  switch (job.op) {
    case NOP_PROGRAM: {
      // order and erase rules per plane block
      std::map<unsigned, Block*> touched;
      for (const ChOp& op : job.ops) {
        Ppa q = Ppa::from(op.ppa);
        if (!touched.count(q.plane)) {
          Block& b = block_of(q.channel, q.die, q.plane, q.block);
          touched[q.plane] = &b;
          if (!b.erased && !job.stale)
            bench_.error("PROGRAM of %s before its block was erased", q.str().c_str());
          else if (q.page != b.next_page && !job.stale)
            bench_.error("PROGRAM of %s out of order, next page of the block is %u", q.str().c_str(), b.next_page);
        }
      }
      unsigned fail_mask = !job.stale && fail_program ? fail_program(job) : 0;
      if (!fail_mask && !job.stale && bench_.chance(p_program_fail)) {
        unsigned all = 0;
        for (auto& kv : touched) all |= 1u << kv.first;
        while (!fail_mask) fail_mask = unsigned(bench_.rng()) & all;
      }
      for (const ChOp& op : job.ops) {
        Ppa q = Ppa::from(op.ppa);
        if (q.page >= cfg.pages) continue;
        Block& b = *touched[q.plane];
        Slot& s = b.slots[q.page * SLOTS_PER_PAGE + q.slot];
        unnumber(s, op.ppa);
        if ((fail_mask >> q.plane) & 1) {
          s.state = 2;
          for (auto& w : s.oob) w = uint32_t(bench_.rng());
          s.content = Content{TOKEN_TORN, nullptr};
          continue;
        }
        s.state = 1;
        memcpy(s.oob, op.oob, sizeof s.oob);
        s.content = job.source[size_t(&op - job.ops.data())];
        number(s, op.ppa);
        if (on_landed) on_landed(job, size_t(&op - job.ops.data()));
      }
      for (auto& kv : touched) {
        Block& b = *kv.second;
        unsigned last_page = Ppa::from(job.ops.back().ppa).page;
        b.next_page = std::max(b.next_page, last_page + 1);
      }
      if (fail_mask) {
        cpl.status = CST_PROGRAM_FAIL;
        cpl.plane_mask = fail_mask;
      }
      break;
    }
    case NOP_READ:
    case NOP_READ_OOB: {
      const Block* b = find_block(p.channel, p.die, p.plane, p.block);
      Slot erased;
      const Slot& s = b && p.page < cfg.pages ? b->slots[p.page * SLOTS_PER_PAGE + p.slot] : erased;
      memcpy(cpl.oob, s.oob, sizeof cpl.oob);
      Content content = s.state == 1 ? s.content : Content{s.state == 0 ? TOKEN_EMPTY : TOKEN_TORN, nullptr};

      NandFail fail;
      auto it = fail_read_at.find(first.ppa);
      if (s.state == 3) {
        fail.status = CST_UNCORRECTABLE;
        for (auto& w : cpl.oob) w = uint32_t(bench_.rng());
      } else if (!job.stale && it != fail_read_at.end()) {
        fail = it->second;
        fail_read_at.erase(it);
      } else if (!job.stale) {
        if (bench_.chance(p_uncorrectable)) fail.status = CST_UNCORRECTABLE;
        else if (bench_.chance(p_oob_corrupt)) fail.corrupt_oob = true;
        else if (bench_.chance(p_corrected)) {
          fail.status = CST_CORRECTED;
          fail.bucket = unsigned(bench_.range(0, 5));
        }
      }
      cpl.status = fail.status;
      cpl.bucket = fail.bucket;
      if (fail.corrupt_oob) {
        cpl.oob[bench_.range(0, 3)] ^= 1u << bench_.range(0, 31);
        bench_.model->read_fail(first.handle, 6);
      }
      if (fail.status == CST_UNCORRECTABLE) {
        content = Content{TOKEN_TORN, nullptr};
        if (!job.stale) bench_.model->read_fail(first.handle, 1);
      }
      if (job.op == NOP_READ) {
        int64_t page = region_page(first.handle);
        if (page >= 0) {
          if (fail.status == CST_UNCORRECTABLE && fail.keep_buffer) break;
          std::vector<uint8_t> bytes(4096);
          if (content.bytes) {
            bytes = *content.bytes;
          } else {
            for (size_t i = 0; i < 4096; i += 8) {
              uint64_t v = content.token ^ (i * 0x9E3779B97F4A7C15ull);
              memcpy(&bytes[i], &v, 8);
            }
          }
          bench_.ddr->write_bytes(cfg.region_base + 4096ull * uint64_t(page), bytes.data(), 4096);
        } else if (HandleInfo* h = host.handle(first.handle)) {
          h->token = content.token;
        } else if (host.hal_taken.count(first.handle)) {
          Buffer& b = buffers_[first.handle];
          b.content = content;
          b.source = first.ppa;
          memcpy(b.oob, cpl.oob, sizeof b.oob);
        }
      }
      break;
    }
    case NOP_ERASE: {
      Block& b = block_of(p.channel, p.die, p.plane, p.block);
      if (!job.stale && ((fail_erase && fail_erase(job)) || bench_.chance(p_erase_fail))) {
        cpl.status = CST_ERASE_FAIL;
        cpl.plane_mask = 1u << p.plane;
        b.erased = false;
        b.bad = true;
        break;
      }
      b.erased = true;
      b.next_page = 0;
      for (size_t i = 0; i < b.slots.size(); ++i) {
        Ppa at = p;
        at.page = unsigned(i / SLOTS_PER_PAGE);
        at.slot = unsigned(i % SLOTS_PER_PAGE);
        unnumber(b.slots[i], at.pack());
        b.slots[i] = Slot{};
      }
      break;
    }
  }
}

void Nand::block_reset() {
  // A program job whose last operation was not taken is dropped unprogrammed. It is dropped here,
  // because the first operation after the reset carries the new epoch in its tag. Taken jobs run
  // on with their old tags, and a queued program keeps the data its buffers held at the reset,
  // before the front end takes the buffers of the block back.
  ++block_resets_;
  for (auto& ch : channels_) {
    ch.assembling.clear();
    for (auto& die : ch.dies) {
      if (die.busy) die.busy->stale = true;
      for (auto& j : die.queue) {
        j->stale = true;
        if (j->op == NOP_PROGRAM && j->source.empty()) take_sources(*j);
      }
    }
    for (auto it = ch.cpls.begin(); it != ch.cpls.end();) {
      if (!it->job && !it->stale) {
        it = ch.cpls.erase(it);
        continue;
      }
      it->stale = true;
      ++it;
    }
  }
  unsigned old = bench_.cfg.epoch;
  for (unsigned c = 0; c < NUM_CHANNELS; ++c) {
    bool any = false;
    for (auto& item : channels_[c].cpls) any |= item.stale;
    if (!any) {
      CplItem item;
      item.cpl.tag = uint16_t((old << 12) | (c << 4) | 3);
      item.cpl.status = CST_CLEAN;
      item.due = 0;
      item.stale = true;
      channels_[c].cpls.push_back(item);
    }
  }
  jobs_.clear();
  retired_.clear();
  hold_stale = true;
  first_cycle_stale = true;
}

// A torn program leaves each page of its wordline, or each plane of each page, erased, written,
// with a bad OOB or uncorrectable. A torn erase leaves the old data or uncorrectable pages. Either
// block refuses a program until it is erased again.
void Nand::power_cut() {
  for (auto& ch : channels_) {
    ch.assembling.clear();
    for (auto& die : ch.dies) {
      if (die.busy && die.busy->op == NOP_PROGRAM) tear_program(*die.busy);
      if (die.busy && die.busy->op == NOP_ERASE) tear_erase(*die.busy);
      die.busy.reset();
      die.queue.clear();
    }
    ch.cpls.clear();
  }
  jobs_.clear();
  retired_.clear();
  buffers_.clear();
  hold_stale = false;
  first_cycle_stale = false;
}

void Nand::tear_program(const Job& job) {
  ++torn_programs;
  unsigned mode = unsigned(bench_.range(0, 4));
  unsigned first_page = Ppa::from(job.ops[0].ppa).page;
  std::map<unsigned, unsigned> outcome;  // by 4 page + plane
  for (size_t i = 0; i < job.ops.size(); ++i) {
    const ChOp& op = job.ops[i];
    Ppa q = Ppa::from(op.ppa);
    if (q.page >= bench_.cfg.pages) continue;
    Block& b = block_of(q.channel, q.die, q.plane, q.block);
    Slot& s = b.slots[q.page * SLOTS_PER_PAGE + q.slot];
    b.next_page = std::max(b.next_page, q.page + 1);
    unsigned key = mode == 4 ? 4 * (q.page - first_page) + q.plane : mode == 3 ? 4 * (q.page - first_page) : 0;
    auto known = outcome.find(key);
    unsigned what;
    if (tear_page) {
      what = tear_page(job, i);
    } else if (known != outcome.end()) {
      what = known->second;
    } else {
      what = mode >= 3 ? unsigned(bench_.range(0, 3)) : mode == 0 ? 0u : mode == 1 ? 3u : 2u;
      outcome[key] = what;
      torn_pages_written += what == 1;
    }
    unnumber(s, op.ppa);
    if (what == 0) {
      s = Slot{};
    } else if (what == 1 && i < job.source.size()) {
      s.state = 1;
      memcpy(s.oob, op.oob, sizeof s.oob);
      s.content = job.source[i];
      number(s, op.ppa);
      if (on_landed) on_landed(job, i);
    } else {
      s.state = what == 3 ? 3 : 2;
      for (auto& w : s.oob) w = uint32_t(bench_.rng());
      s.content = Content{TOKEN_TORN, nullptr};
    }
  }
}

void Nand::tear_erase(const Job& job) {
  ++torn_erases;
  Ppa p = Ppa::from(job.ops[0].ppa);
  Block& b = block_of(p.channel, p.die, p.plane, p.block);
  b.erased = false;
  unsigned mode = unsigned(bench_.range(0, 2));
  for (unsigned page = 0; page < bench_.cfg.pages; ++page) {
    bool lost = mode == 1 || (mode == 2 && bench_.chance(0.5));
    if (!lost) continue;
    for (unsigned slot = 0; slot < SLOTS_PER_PAGE; ++slot) {
      Slot& s = b.slots[page * SLOTS_PER_PAGE + slot];
      Ppa at = p;
      at.page = page;
      at.slot = slot;
      unnumber(s, at.pack());
      s.state = 3;
      s.content = Content{TOKEN_TORN, nullptr};
    }
  }
}

void Nand::damage_page(uint32_t ppa) {
  Ppa p = Ppa::from(ppa);
  Block& b = block_of(p.channel, p.die, p.plane, p.block);
  for (unsigned slot = 0; slot < SLOTS_PER_PAGE; ++slot) {
    Slot& s = b.slots[p.page * SLOTS_PER_PAGE + slot];
    Ppa at = p;
    at.slot = slot;
    unnumber(s, at.pack());
    s.state = 3;
    s.content = Content{TOKEN_TORN, nullptr};
  }
}

size_t Nand::stale_pending() const {
  size_t n = 0;
  for (auto& ch : channels_) {
    for (auto& item : ch.cpls) n += item.stale;
    for (auto& die : ch.dies) {
      n += die.busy && die.busy->stale;
      for (auto& j : die.queue) n += j->stale;
    }
  }
  return n;
}

bool Nand::inject_unknown(unsigned channel) {
  for (unsigned tries = 0; tries < 64; ++tries) {
    uint16_t tag = uint16_t((bench_.cfg.epoch << 12) | (bench_.rng() & 0xFFF));
    if (!job_tag_free(tag)) continue;
    CplItem item;
    item.cpl.tag = tag;
    item.cpl.status = unsigned(bench_.range(0, 4));
    item.due = bench_.cycle;
    channels_[channel].cpls.push_back(item);
    return true;
  }
  return false;
}

bool Nand::inject_retired(unsigned channel) {
  for (auto it = retired_.rbegin(); it != retired_.rend(); ++it) {
    if (!job_tag_free(*it)) continue;
    CplItem item;
    item.cpl.tag = *it;
    item.cpl.status = CST_CLEAN;
    item.due = bench_.cycle;
    channels_[channel].cpls.push_back(item);
    return true;
  }
  return false;
}

std::string Nand::activity() const {
  char text[256];
  snprintf(text, sizeof text,
           "%llu jobs: %llu reads into the region, %llu READ_OOB, %llu reads into the block's own handles (%zu taken), "
           "%llu relocation programs, %llu erases issued, %zu outstanding",
           (unsigned long long)jobs_issued, (unsigned long long)region_reads, (unsigned long long)oob_reads,
           (unsigned long long)own_handle_reads, bench_.host->hal_taken.size(), (unsigned long long)relocation_programs,
           (unsigned long long)erases_issued, jobs_.size());
  return text;
}

bool Nand::idle() const {
  if (!jobs_.empty()) return false;
  for (auto& ch : channels_) {
    if (!ch.assembling.empty()) return false;
    for (auto& item : ch.cpls)
      if (!item.stale) return false;
  }
  return true;
}
