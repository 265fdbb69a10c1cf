#include <algorithm>

#include "tb.h"

Model::Model(Bench& bench) : tag_cmd(1024), tag_rejects(1024), bench_(bench) {}

void Model::format() {
  clear();
  bench_.nand->forget_numbers();
}

void Model::clear() {
  lbas.clear();
  poisoned_lbas.clear();
  seqs.clear();
  max_seq = 0;
  job_seq.clear();
  lba_versions.clear();
  durable_index.clear();
  sb_streams.clear();
  sb_programmed.clear();
  history.clear();
  job_slots.clear();
  block_tokens.clear();
  pending_copies.clear();
  erased_superblocks.clear();
  failed_jobs.clear();
  failed_tokens.clear();
  for (auto it = writes.begin(); it != writes.end();) {
    if (it->second.freed) it = writes.erase(it);
    else ++it;
  }
}

void Model::reset() {
  // everything in flight is lost with the block's state
  for (auto& c : tag_cmd) c.reset();
  for (auto& q : tag_rejects) q.clear();
  cmds.clear();
  writes.clear();
  finished_writes.clear();
  pending_programs.clear();
  read_faults.clear();
  expected_log.clear();
  log_total = 0;
  host_slots = pad_slots = meta_slots = reloc_slots = meta_stream_slots = 0;
  cmd_errors = 0;
  clear();
}

Model::LbaState Model::state(uint32_t lba) const {
  auto it = lbas.find(lba);
  return it == lbas.end() ? LbaState{} : it->second;
}

uint64_t Model::table_beat(uint32_t lba) const {
  const Config& c = bench_.cfg;
  return (c.region_base + 4096ull * c.table_page + 4ull * lba) >> 5;
}

// Names where the oldest command in progress waits, as far as the ports show it. A write unit
// whose LBA has an earlier write not yet programmed waits in the hazard table until placement
// seals the group that holds the earlier one.
std::string Model::oldest_in_progress() const {
  std::shared_ptr<Cmd> oldest;
  for (const auto& c : tag_cmd)
    if (c && !c->final_seen && (!oldest || c->accept_index < oldest->accept_index)) oldest = c;
  if (!oldest) return "none";
  const Command& command = oldest->command;
  char text[256];
  snprintf(text, sizeof text, "command %llu (opcode %u, tag %d, lba %u, count %u) accepted at cycle %llu",
           (unsigned long long)command.id, command.opcode, command.tag, command.lba, command.count,
           (unsigned long long)oldest->accept_cycle);
  std::string out = text;
  for (uint64_t token : oldest->tokens) {
    auto w = writes.find(token);
    if (w == writes.end() || w->second.programmed) continue;
    const WriteUnit* earlier = nullptr;
    for (const auto& kv : writes) {
      const WriteUnit& e = kv.second;
      if (e.lba == w->second.lba && e.accept_index < w->second.accept_index && !e.programmed &&
          (!earlier || e.accept_index > earlier->accept_index))
        earlier = &e;
    }
    if (!earlier) continue;
    // a command leaves the table at its final record
    auto e = cmds.find(earlier->cmd);
    bool acknowledged = e == cmds.end() || e->second->final_seen;
    snprintf(text, sizeof text,
             "; its unit of lba %u waits in the hazard table behind command %llu, an earlier write of that lba "
             "that is %s, so its group in placement is not sealed or not programmed",
             w->second.lba, (unsigned long long)earlier->cmd,
             acknowledged ? "acknowledged but not programmed" : "neither acknowledged nor programmed");
    out += text;
    break;
  }
  return out;
}

void Model::accept(const Command& command, uint64_t cycle) {
  auto c = std::make_shared<Cmd>();
  c->command = command;
  c->accept_cycle = cycle;
  c->accept_index = ++accept_index;
  cmds[command.id] = c;
  unsigned tag = unsigned(command.tag);
  unsigned op = command.opcode;
  const Config& cfg = bench_.cfg;
  Host& host = *bench_.host;

  // validation in the order of the specification
  if (op > OPC_FLUSH) c->reject = HST_BAD_OPCODE;
  else if (tag_cmd[tag]) c->reject = HST_TAG_IN_USE;
  else if (op != OPC_FLUSH && command.count == 0) c->reject = HST_BAD_COUNT;
  else if (op != OPC_FLUSH && uint64_t(command.lba) + command.count > cfg.max_lba) c->reject = HST_BAD_RANGE;
  if (bench_.verbose)
    bench_.note("accept cmd %llu op %u tag %u lba %u count %u handle 0x%08x%s",
                (unsigned long long)command.id, op, tag, command.lba, command.count,
                uint32_t(command.handle), c->reject ? " (rejected)" : "");
  if (c->reject) {
    ++cmd_errors;
    tag_rejects[tag].push_back(c);
    return;
  }
  tag_cmd[tag] = c;

  uint32_t h = uint32_t(command.handle);
  switch (op) {
    case OPC_READ:
      for (uint32_t i = 0; i < command.count; ++i) {
        LbaState st = state(command.lba + i);
        c->units.push_back(UnitExpect{st.kind, st.token});
        HandleInfo& info = host.handles[h + i];
        if (info.use != HandleUse::FREE) bench_.error("read buffer 0x%08x handed out while in use", h + i);
        info = HandleInfo{};
        info.use = HandleUse::HOST_READ;
        info.token = TOKEN_SENTINEL;
        info.unit = command.id;
        read_faults.erase(h + i);
      }
      break;
    case OPC_WRITE:
      for (uint32_t i = 0; i < command.count; ++i) {
        uint64_t token = next_token++;
        WriteUnit w{};
        w.token = token;
        w.lba = command.lba + i;
        w.handle = h + i;
        w.cmd = command.id;
        w.accept_index = c->accept_index;
        writes[token] = w;
        HandleInfo& info = host.handles[h + i];
        if (info.use != HandleUse::FREE) bench_.error("write buffer 0x%08x handed out while in use", h + i);
        info = HandleInfo{};
        info.use = HandleUse::HOST_WRITE;
        info.token = token;
        info.unit = token;
        lbas[command.lba + i] = LbaState{1, token};
        history[command.lba + i].push_back(token);
        c->tokens.push_back(token);
        if (ftl) ftl->write(command.lba + i);
      }
      break;
    case OPC_DEALLOCATE:
      for (uint32_t i = 0; i < command.count; ++i) {
        lbas[command.lba + i] = LbaState{0, 0};
        history[command.lba + i].push_back(0);
        if (ftl) ftl->deallocate(command.lba + i);
      }
      break;
    case OPC_FLUSH:
      c->flush_covers.assign(finished_writes.begin(), finished_writes.end());
      if (ftl) ftl->flush();
      break;
  }
}

bool Model::slverr_between(uint32_t lba, uint64_t from, uint64_t to) const {
  uint64_t beat = table_beat(lba);
  for (const auto& s : bench_.ddr->slverr_served)
    if (s.beat == beat && s.cycle >= from && s.cycle <= to) return true;
  return false;
}

void Model::record(uint32_t cpl, uint64_t cycle) {
  unsigned tag = cpl & 0x3FF;
  unsigned offset = (cpl >> 10) & 0xFFFF;
  unsigned status = (cpl >> 27) & 15;
  bool final_record = cpl >> 31;
  if (bench_.verbose) bench_.note("record tag %u offset %u status %u final %d", tag, offset, status, final_record);
  if ((cpl >> 26) & 1) bench_.error("completion record 0x%08x has reserved bit 26 set", cpl);

  // rejections
  if (final_record && status >= HST_BAD_OPCODE && status <= HST_TAG_IN_USE) {
    auto& q = tag_rejects[tag];
    for (auto it = q.begin(); it != q.end(); ++it) {
      if ((*it)->reject != status) continue;
      if (offset != 0) bench_.error("rejection record of tag %u with offset %u", tag, offset);
      (*it)->final_seen = true;
      q.erase(it);
      return;
    }
  }
  auto c = tag_cmd[tag];
  if (!c) {
    if (!tag_rejects[tag].empty())
      bench_.error("tag %u: record status %u, expected rejection %u", tag, status, tag_rejects[tag].front()->reject);
    else
      bench_.error("record 0x%08x for tag %u, which has no command in progress", cpl, tag);
    return;
  }
  const Command& cmd = c->command;

  if (!final_record) {
    if (cmd.opcode != OPC_READ) {
      bench_.error("unit record 0x%08x for tag %u, a command of opcode %u", cpl, tag, cmd.opcode);
      return;
    }
    if (offset >= cmd.count) {
      bench_.error("unit record of tag %u at offset %u past count %u", tag, offset, cmd.count);
      return;
    }
    UnitExpect& u = c->units[offset];
    if (u.record != 0xFF) bench_.error("second unit record for tag %u offset %u", tag, offset);
    if (status != HST_DEALLOCATED && status != HST_MEDIA_ERROR && status != HST_INTERNAL_ERROR)
      bench_.error("unit record of tag %u offset %u with status %u", tag, offset, status);
    u.record = uint8_t(status);
    return;
  }

  if (offset != 0) bench_.error("final record of tag %u with offset %u", tag, offset);
  c->final_seen = true;
  c->final_cycle = cycle;
  if (on_final) on_final(*c);
  switch (cmd.opcode) {
    case OPC_READ:
      if (!own_read_check || !own_read_check(*c, status)) check_read_final(*c, status, cycle);
      break;
    case OPC_WRITE:
      if (status != HST_OK) bench_.error("WRITE tag %u lba %u count %u completed with status %u", tag, cmd.lba, cmd.count, status);
      for (uint64_t t : c->tokens) {
        WriteUnit& w = writes[t];
        if (cmd.fua) {
          if (!programmed_before(w, cycle))
            bench_.error("FUA WRITE tag %u completed before lba %u was programmed", tag, w.lba);
          make_durable(w);
        } else {
          finished_writes.insert(t);
        }
      }
      break;
    case OPC_DEALLOCATE:
      if (status != HST_OK) bench_.error("DEALLOCATE tag %u completed with status %u", tag, status);
      for (uint32_t i = 0; i < cmd.count; ++i) {
        uint64_t& d = durable_index[cmd.lba + i];
        d = std::max(d, c->accept_index);
      }
      break;
    case OPC_FLUSH:
      if (status != HST_OK) bench_.error("FLUSH tag %u completed with status %u", tag, status);
      for (uint64_t t : c->flush_covers) {
        auto it = writes.find(t);
        if (it == writes.end()) continue;
        WriteUnit& w = it->second;
        if (!programmed_before(w, cycle))
          bench_.error("FLUSH tag %u completed before covered lba %u was programmed", tag, w.lba);
        make_durable(w);
        finished_writes.erase(t);
      }
      break;
  }
  if (cmd.opcode == OPC_READ) {
    Host& host = *bench_.host;
    for (uint32_t i = 0; i < cmd.count; ++i) {
      host.handles[uint32_t(cmd.handle) + i] = HandleInfo{};
      read_faults.erase(uint32_t(cmd.handle) + i);
    }
  }
  tag_cmd[tag].reset();
  cmds.erase(cmd.id);
}

// A write whose group failed after a later unit of its lba took a sequence number is dropped
// instead of placed again, and is done once that later unit is programmed or committed.
bool Model::programmed_before(const WriteUnit& w, uint64_t cycle) {
  if (w.programmed && w.program_cycle < cycle) return true;
  if (!failed_tokens.count(w.token)) return false;
  auto durable = durable_index.find(w.lba);
  if (durable != durable_index.end() && durable->second > w.accept_index) return true;
  auto h = history.find(w.lba);
  if (h == history.end()) return false;
  const std::vector<uint64_t>& versions = h->second;
  auto at = std::find(versions.begin(), versions.end(), w.token);
  if (at == versions.end()) return true;  // pruned behind a later programmed version
  for (auto it = at + 1; it != versions.end(); ++it) {
    auto later = writes.find(*it);
    if (*it != 0 && later != writes.end() && later->second.programmed && later->second.program_cycle < cycle) return true;
  }
  return false;
}

void Model::make_durable(WriteUnit& w) {
  w.durable = true;
  uint64_t& d = durable_index[w.lba];
  d = std::max(d, w.accept_index);
}

void Model::check_read_final(Cmd& c, unsigned status, uint64_t cycle) {
  const Command& cmd = c.command;
  Host& host = *bench_.host;
  bool media = false;
  for (uint32_t i = 0; i < cmd.count; ++i) {
    UnitExpect& u = c.units[i];
    uint32_t lba = cmd.lba + i;
    uint32_t h = uint32_t(cmd.handle) + i;
    bool slverr = slverr_between(lba, c.accept_cycle, cycle);
    auto fault = read_faults.find(h);
    unsigned expect = u.kind == 0 ? unsigned(HST_DEALLOCATED) : u.kind == 2 ? unsigned(HST_MEDIA_ERROR) : 0xFFu;

    if (strict_poison && slverr && u.record != HST_MEDIA_ERROR)
      bench_.error("READ tag %u lba %u: its mapping beat answered SLVERR during the read, but the unit %s", cmd.tag, lba,
                   u.record == HST_DEALLOCATED ? "returned DEALLOCATED" : "returned data");
    if (u.record == HST_MEDIA_ERROR && expect != HST_MEDIA_ERROR) {
      if (slverr) {
        // the lookup waited on a beat that answered SLVERR, and the read of the poison is logged too
        expected_log.push_back(LogEntry{0x02, lba, 0});
        expected_log.push_back(LogEntry{0x0B, lba, 0});
        log_total += 2;
        LbaState now = state(lba);
        if (now.kind == u.kind && now.token == u.token) lbas[lba] = LbaState{2, 0};
        poisoned_lbas.insert(lba);
      } else if (u.kind == 1 && fault != read_faults.end()) {
        auto w = writes.find(u.token);
        expected_log.push_back(LogEntry{fault->second, lba, w == writes.end() ? 0 : w->second.ppa});
        ++log_total;
      } else {
        bench_.error("READ tag %u lba %u: MEDIA_ERROR, expected %s", cmd.tag, lba,
                     u.kind == 0 ? "DEALLOCATED" : "its data");
      }
    } else if (u.record == HST_MEDIA_ERROR && expect == HST_MEDIA_ERROR) {
      // every read of a poisoned lba is logged
      expected_log.push_back(LogEntry{0x0B, lba, 0});
      ++log_total;
    } else if (u.record != 0xFF && u.record != expect) {
      bench_.error("READ tag %u lba %u: unit record %u, expected %s", cmd.tag, lba, u.record,
                   expect == 0xFF ? "data" : expect == HST_DEALLOCATED ? "DEALLOCATED" : "MEDIA_ERROR");
    } else if (u.record == 0xFF && expect != 0xFF) {
      bench_.error("READ tag %u lba %u: no unit record, expected %s", cmd.tag, lba,
                   expect == HST_DEALLOCATED ? "DEALLOCATED" : "MEDIA_ERROR");
    } else if (u.record == 0xFF) {
      HandleInfo* info = host.handle(h);
      uint64_t got = info ? info->token : 0;
      if (fault != read_faults.end()) {
        bench_.error("READ tag %u lba %u: read failed on NAND (fault %u) but returned data", cmd.tag, lba, fault->second);
      } else if (got != u.token) {
        auto w = writes.find(u.token);
        bench_.error("READ tag %u lba %u: buffer 0x%08x holds token 0x%llx, expected 0x%llx (written at %s)",
                     cmd.tag, lba, h, (unsigned long long)got, (unsigned long long)u.token,
                     w == writes.end() ? "?" : Ppa::from(w->second.ppa).str().c_str());
      }
    }
    if (u.record == HST_MEDIA_ERROR) media = true;
  }
  unsigned want = media ? HST_MEDIA_ERROR : HST_OK;
  if (status != want) bench_.error("READ tag %u lba %u count %u: final status %u, expected %u", cmd.tag, cmd.lba, cmd.count, status, want);
}

void Model::read_fail(uint32_t handle, unsigned what) { read_faults[handle] = what; }

// The block remap in DRAM, which the block rewrites when it marks a block grown bad (bit 15) or
// replaces or retires one after an erase failure.
unsigned Model::superblock_of(const Ppa& ppa) const {
  const Config& c = bench_.cfg;
  unsigned plane = 4 * (ppa.channel * 8 + ppa.die) + ppa.plane;
  auto names = [&](unsigned sb) {
    uint16_t entry = 0xFFFF;
    bench_.ddr->read_bytes(c.region_base + 4096ull * c.remap_page + 2ull * (512ull * sb + plane),
                           reinterpret_cast<uint8_t*>(&entry), 2);
    return entry != 0xFFFF && (entry & 0x3FF) == ppa.block;
  };
  if (ppa.block < c.superblocks && names(ppa.block)) return ppa.block;
  for (unsigned sb = 0; sb < c.superblocks; ++sb)
    if (names(sb)) return sb;
  return 0xFFFF;
}

void Model::program_op(unsigned channel, const ChOp& op, uint64_t job, uint16_t tag) {
  (void)channel;
  Oob o = Oob::from(op.oob);
  Ppa p = Ppa::from(op.ppa);
  unsigned sb = superblock_of(p);
  if (sb == 0xFFFF) bench_.error("PROGRAM %s names a block that the block remap gives to no superblock", p.str().c_str());
  if (!o.crc_ok())
    bench_.error("PROGRAM %s with OOB CRC 0x%08x, expected 0x%08x", p.str().c_str(), o.crc, o.expected_crc());
  if (o.reserved) bench_.error("PROGRAM %s with OOB reserved bits 0x%x", p.str().c_str(), o.reserved);

  // sequence numbers: unique, consecutive within a group
  if (o.seq == 0) bench_.error("PROGRAM %s with sequence number 0", p.str().c_str());
  const std::vector<uint32_t>* holders = bench_.nand->holders(o.seq);
  if (!seqs.insert(o.seq).second) {
    bench_.error("PROGRAM %s repeats sequence number %llu", p.str().c_str(), (unsigned long long)o.seq);
  } else if (holders && !holders->empty() && job != reuse_job) {
    reuse_job = job;
    bench_.error("PROGRAM %s takes sequence number %llu, which slot %s still carries on NAND", p.str().c_str(),
                 (unsigned long long)o.seq, Ppa::from(holders->front()).str().c_str());
  }
  auto js = job_seq.find(job);
  if (js != job_seq.end() && o.seq != js->second + 1)
    bench_.error("PROGRAM %s in job 0x%04x: sequence %llu after %llu", p.str().c_str(), tag,
                 (unsigned long long)o.seq, (unsigned long long)js->second);
  job_seq[job] = o.seq;
  max_seq = std::max(max_seq, o.seq);

  // every slot of the metadata stream, pads included, for the journal's cost
  if (o.stream == STREAM_META) ++job_slots[job][4];

  if (op.pad) {
    if (o.kind != KIND_PAD || o.lba != NO_LBA) bench_.error("pad slot %s with OOB kind %u lba 0x%08x", p.str().c_str(), o.kind, o.lba);
    ++job_slots[job][0];
    sb_programmed.insert(sb);
    sb_streams[sb].insert(o.stream);
    return;
  }
  HandleInfo* h = bench_.host->handle(op.handle);
  if (o.kind == KIND_DATA) {
    if (sb == 0) bench_.error("data slot %s in superblock 0", p.str().c_str());
    if (o.stream == STREAM_RELOC) {
      ++job_slots[job][1];
      sb_programmed.insert(sb);
      sb_streams[sb].insert(o.stream);
      const Nand::Buffer* buffer = bench_.nand->buffer(op.handle);
      if (!bench_.host->hal_taken.count(op.handle) || !buffer) {
        bench_.error("relocation slot %s from handle 0x%08x, which holds no relocation read", p.str().c_str(), op.handle);
        return;
      }
      Oob source = Oob::from(buffer->oob);
      if (source.lba != o.lba)
        bench_.error("relocation slot %s carries lba 0x%08x, its source %s holds lba 0x%08x", p.str().c_str(), o.lba,
                     Ppa::from(buffer->source).str().c_str(), source.lba);
      pending_copies[job].push_back(Copy{op.ppa, buffer->source, o.lba, buffer->content.token});
      return;
    }
    if (o.stream != STREAM_HOT && !(o.stream == STREAM_COLD && bench_.cfg.hot_cold))
      bench_.error("host slot %s in stream %u", p.str().c_str(), o.stream);
    ++job_slots[job][2];
    sb_programmed.insert(sb);
    sb_streams[sb].insert(o.stream);
    if (!h || h->use != HandleUse::HOST_WRITE) return;
    auto it = writes.find(h->token);
    if (it == writes.end()) return;
    WriteUnit& w = it->second;
    if (o.lba != w.lba) bench_.error("slot %s of handle 0x%08x carries lba %u, the write was to lba %u", p.str().c_str(), op.handle, o.lba, w.lba);
    w.seq = o.seq;
    w.stream = o.stream;

    // sequence numbers follow acceptance order per lba
    auto& versions = lba_versions[w.lba];
    for (const auto& v : versions) {
      if (v.first == w.accept_index) continue;
      if ((v.first < w.accept_index) != (v.second < o.seq))
        bench_.error("lba %u: write accepted %s an earlier one got sequence %llu against %llu", w.lba,
                     v.first < w.accept_index ? "after" : "before", (unsigned long long)o.seq,
                     (unsigned long long)v.second);
    }
    versions.push_back({w.accept_index, o.seq});
    if (versions.size() > 16) versions.erase(versions.begin());
    pending_programs[job].push_back({op, w.token});
    return;
  }
  // journal, checkpoint and anchor slots carry their page number, copy tag or anchor number there
  if (o.kind == KIND_SUMMARY && o.lba != NO_LBA) bench_.error("summary slot %s with lba 0x%08x", p.str().c_str(), o.lba);
  if (o.kind == KIND_SUMMARY || o.kind == KIND_JOURNAL || o.kind == KIND_CHECKPOINT || o.kind == KIND_ANCHOR) {
    ++job_slots[job][3];
    if (o.kind != KIND_SUMMARY) sb_streams[sb].insert(o.stream);
    sb_programmed.insert(sb);
    return;
  }
  bench_.error("PROGRAM %s with OOB kind %u", p.str().c_str(), o.kind);
}

void Model::program_done(uint64_t job, unsigned status, unsigned plane_mask) {
  (void)plane_mask;
  job_seq.erase(job);

  // the slot counters count programs that succeeded
  auto counts = job_slots.find(job);
  if (counts != job_slots.end()) {
    if (status == CST_CLEAN || status == CST_CORRECTED) {
      pad_slots += counts->second[0];
      reloc_slots += counts->second[1];
      host_slots += counts->second[2];
      meta_slots += counts->second[3];
      meta_stream_slots += counts->second[4];
    }
    job_slots.erase(counts);
  }

  // A failed group is placed again as a whole, so none of its slots, on any plane, becomes the
  // location of its data.
  bool good = status == CST_CLEAN || status == CST_CORRECTED;
  if (!good) failed_jobs.insert(job);

  // a copy becomes the location of its data if the data still sat at the copy's source
  auto copies = pending_copies.find(job);
  if (copies != pending_copies.end()) {
    for (const Copy& c : copies->second) {
      if (!good) {
        ++copies_failed;
        continue;
      }
      auto w = writes.find(c.token);
      if (w != writes.end() && w->second.programmed && w->second.ppa == c.source && w->second.lba == c.lba) {
        place_token(c.token, c.ppa);
        ++copies_installed;
      } else {
        ++copies_dead;
      }
    }
    pending_copies.erase(copies);
  }

  auto it = pending_programs.find(job);
  if (it == pending_programs.end()) return;
  for (auto& entry : it->second) {
    if (!good) {
      failed_tokens.insert(entry.second);
      continue;
    }
    auto w = writes.find(entry.second);
    if (w == writes.end()) continue;
    w->second.programmed = true;
    place_token(entry.second, entry.first.ppa);
    w->second.program_cycle = bench_.cycle;
  }
  pending_programs.erase(it);
}

void Model::handle_freed(uint32_t handle, uint64_t cycle) {
  HandleInfo* h = bench_.host->handle(handle);
  if (!h || h->use != HandleUse::HOST_WRITE) {
    bench_.error("handle 0x%08x released on o_hfree but the block does not hold it as a write buffer%s", handle,
                 h && h->use == HandleUse::FREE ? " (released twice?)" : "");
    return;
  }
  auto it = writes.find(h->token);
  if (it != writes.end()) {
    WriteUnit& w = it->second;
    if (!programmed_before(w, cycle))
      bench_.error("handle 0x%08x of lba %u released before its slot was programmed", handle, w.lba);
    w.freed = true;
  }
  *h = HandleInfo{};
}

void Model::place_token(uint64_t token, uint32_t ppa) {
  WriteUnit& w = writes[token];
  w.ppa = ppa;
  block_tokens[block_key(Ppa::from(ppa))].insert(token);
}

// The newest version of an lba whose program completed is mapped now or once the versions before
// it commit, because a write commits only after its program. Older data may or may not be mapped.
uint64_t Model::mapped_token(uint32_t lba) {
  auto h = history.find(lba);
  if (h == history.end()) return 0;
  std::vector<uint64_t>& versions = h->second;
  if (state(lba).kind == 2) return 0;
  for (size_t i = versions.size(); i-- > 0;) {
    uint64_t token = versions[i];
    if (token != 0) {
      auto w = writes.find(token);
      if (w == writes.end() || !w->second.programmed) continue;
    }
    if (i > 0) versions.erase(versions.begin(), versions.begin() + long(i));
    return token;
  }
  return 0;
}

void Model::erase_op(const Ppa& ppa) {
  unsigned sb = superblock_of(ppa);
  ++erased_superblocks[sb];
  sb_programmed.erase(sb);
  sb_streams.erase(sb);
  auto it = block_tokens.find(block_key(ppa));
  if (it == block_tokens.end()) return;
  unsigned shown = 0;
  for (uint64_t token : it->second) {
    auto w = writes.find(token);
    if (w == writes.end()) continue;
    Ppa at = Ppa::from(w->second.ppa);
    if (block_key(at) != block_key(ppa)) continue;
    if (mapped_token(w->second.lba) != token) continue;
    if (shown++ < 4)
      bench_.error("ERASE of %s: superblock %u still holds the data of lba %u at %s", ppa.str().c_str(), sb,
                   w->second.lba, at.str().c_str());
  }
  block_tokens.erase(it);
}

// Write units that are released and superseded are dropped so that long runs stay small.
void Model::prune() {
  for (auto it = writes.begin(); it != writes.end();) {
    const WriteUnit& w = it->second;
    LbaState now = state(w.lba);
    bool live = !w.freed || (now.kind == 1 && now.token == w.token);
    if (!live) {
      auto h = history.find(w.lba);
      if (h != history.end())
        for (uint64_t t : h->second) live |= t == w.token;
    }
    for (auto& c : pending_copies)
      for (const Copy& copy : c.second) live |= copy.token == w.token;
    if (live) {
      ++it;
      continue;
    }
    auto b = block_tokens.find(block_key(Ppa::from(w.ppa)));
    if (b != block_tokens.end()) b->second.erase(w.token);
    it = writes.erase(it);
  }
  for (auto& kv : history) mapped_token(kv.first);
  for (auto it = finished_writes.begin(); it != finished_writes.end();)
    it = writes.count(*it) ? std::next(it) : finished_writes.erase(it);
}

uint32_t Model::expected_entry(uint32_t lba) const {
  LbaState st = state(lba);
  if (st.kind == 0) return ENTRY_UNMAPPED;
  if (st.kind == 2) return ENTRY_POISON;
  auto it = writes.find(st.token);
  return it == writes.end() || !it->second.programmed ? 0 : it->second.ppa;
}

std::map<unsigned, unsigned> Model::expected_valid() const {
  std::map<unsigned, unsigned> count;
  for (const auto& kv : lbas) {
    if (kv.second.kind != 1) continue;
    auto it = writes.find(kv.second.token);
    if (it == writes.end() || !it->second.programmed) {
      bench_.error("lba %u: its newest write was never programmed", kv.first);
      continue;
    }
    ++count[superblock_of(Ppa::from(it->second.ppa))];
  }
  return count;
}
