#include <algorithm>
#include <cstring>

#include "Vmft_top.h"
#include "tb.h"

Ddr::Ddr(Bench& bench) : bench_(bench) {}

Ddr::Beat& Ddr::beat(uint64_t beat_addr) {
  auto it = mem_.find(beat_addr);
  if (it != mem_.end()) return it->second;

  // unwritten dram holds noise, or after a power cut the pattern of the cut
  Beat fresh;
  uint64_t x = (beat_addr * 0x9E3779B97F4A7C15ull) ^ (salt_ * 0xD1B54A32D192ED03ull);
  for (int i = 0; i < 32; ++i) {
    x ^= x >> 31;
    x *= 0xBF58476D1CE4E5B9ull;
    x ^= x >> 29;
    fresh.bytes[i] = uint8_t(x >> 13);
  }
  static const uint8_t poison[4] = {0xEF, 0xBE, 0xAD, 0xDE};
  if (fill_ == 1) memset(fresh.bytes, 0xFF, 32);
  if (fill_ == 2) memset(fresh.bytes, 0x00, 32);
  if (fill_ == 3)
    for (int i = 0; i < 32; ++i) fresh.bytes[i] = poison[i & 3];
  return mem_.emplace(beat_addr, fresh).first->second;
}

uint32_t Ddr::read32(uint64_t addr) {
  uint32_t value = 0;
  read_bytes(addr, reinterpret_cast<uint8_t*>(&value), 4);
  return value;
}

void Ddr::write32(uint64_t addr, uint32_t value) {
  write_bytes(addr, reinterpret_cast<const uint8_t*>(&value), 4);
}

void Ddr::read_bytes(uint64_t addr, uint8_t* data, size_t length) {
  for (size_t i = 0; i < length; ++i) data[i] = beat((addr + i) >> 5).bytes[(addr + i) & 31];
}

void Ddr::write_bytes(uint64_t addr, const uint8_t* data, size_t length) {
  for (size_t i = 0; i < length; ++i) beat((addr + i) >> 5).bytes[(addr + i) & 31] = data[i];
}

bool Ddr::in_table(uint64_t addr) const {
  const Config& c = bench_.cfg;
  uint64_t start = c.region_base + 4096ull * c.table_page;
  return addr >= start && addr < start + 4ull * c.max_lba + 31;
}

void Ddr::check_area(uint64_t addr, const char* what) {
  const Config& c = bench_.cfg;
  if (addr < c.region_base) {
    bench_.error("dram %s at 0x%llx below the region", what, (unsigned long long)addr);
    return;
  }
  uint64_t page = (addr - c.region_base) / 4096;
  struct Area {
    uint64_t first, pages;
  } areas[] = {{c.remap_page, 256},
               {c.table_page, (c.max_lba + 1023) / 1024},
               {c.summary_page, c.summary_pages()},
               {c.journal_page, 261},
               {c.rebuild_page, 4096},
               {c.gc_page, 64},
               {c.wear_page, 512}};
  for (const Area& a : areas)
    if (page >= a.first && page < a.first + a.pages) return;
  bench_.error("dram %s at 0x%llx (region page %llu) lies outside every area", what,
               (unsigned long long)addr, (unsigned long long)page);
}

void Ddr::drive(Vmft_top* top) {
  bool live = !bench_.in_reset;
  bool first = live && bench_.cycle == bench_.reset_end_cycle;
  arready_ = live && ready_now(0, p_arready);
  awready_ = live && ready_now(1, p_awready);
  wready_ = live && ready_now(2, p_wready);
  top->i_axi_arready = arready_;
  top->i_axi_awready = awready_;
  top->i_axi_wready = wready_;

  // pick a read response
  r_pick_ = -1;
  if (live) {
    std::vector<int> due;
    for (size_t i = 0; i < reads_.size(); ++i) {
      const ReadTxn& t = reads_[i];
      if (t.stale && hold_stale && !(first && first_cycle_stale)) continue;
      if (!t.stale && t.due > bench_.cycle) continue;
      if (t.spurious && top->o_axi_arvalid && top->o_axi_arid == t.id) continue;
      due.push_back(int(i));
    }
    if (!due.empty()) {
      if (in_order) {
        r_pick_ = due[0];
        for (int i : due)
          if (reads_[i].due < reads_[r_pick_].due) r_pick_ = i;
      } else {
        r_pick_ = due[bench_.range(0, due.size() - 1)];
      }
    }
  }
  top->i_axi_rvalid = r_pick_ >= 0;
  if (r_pick_ >= 0) {
    const ReadTxn& t = reads_[r_pick_];
    for (int i = 0; i < 8; ++i) {
      uint32_t word;
      memcpy(&word, t.data.bytes + 4 * i, 4);
      top->i_axi_rdata[i] = word;
    }
    top->i_axi_rid = t.id;
    top->i_axi_rresp = t.resp;
    top->i_axi_rlast = 1;
  } else {
    for (int i = 0; i < 8; ++i) top->i_axi_rdata[i] = uint32_t(bench_.rng());
    top->i_axi_rid = uint16_t(bench_.rng() & 0x3FF);
    top->i_axi_rresp = 0;
    top->i_axi_rlast = 0;
  }

  // pick a write response
  b_pick_ = -1;
  if (live) {
    std::vector<int> due;
    for (size_t i = 0; i < writes_.size(); ++i) {
      const WriteRsp& t = writes_[i];
      if (t.stale && hold_stale && !(first && first_cycle_stale)) continue;
      if (!t.stale && t.due > bench_.cycle) continue;
      if (t.spurious && top->o_axi_awvalid && top->o_axi_awid == t.id) continue;
      due.push_back(int(i));
    }
    if (!due.empty()) b_pick_ = due[bench_.range(0, due.size() - 1)];
  }
  top->i_axi_bvalid = b_pick_ >= 0;
  top->i_axi_bid = b_pick_ >= 0 ? writes_[b_pick_].id : uint16_t(bench_.rng() & 0x3FF);
  top->i_axi_bresp = b_pick_ >= 0 ? writes_[b_pick_].resp : 0;
}

// Without stalls this draws from the random stream exactly as a plain chance does.
bool Ddr::ready_now(unsigned channel, double p) {
  if (p_stall > 0) {
    if (bench_.cycle < stall_until_[channel]) return false;
    if (bench_.chance(p_stall)) {
      stall_until_[channel] = bench_.cycle + bench_.range(stall_min, stall_max);
      return false;
    }
  }
  return bench_.chance(p);
}

void Ddr::sample(Vmft_top* top) {
  bool live = !bench_.in_reset;
  if (live && (!top->o_axi_rready || !top->o_axi_bready))
    bench_.error("o_axi_rready %d o_axi_bready %d out of reset, both must be high",
                 top->o_axi_rready, top->o_axi_bready);
  track_offer(ar_offer_, top->o_axi_arvalid, arready_);
  track_offer(aw_offer_, top->o_axi_awvalid, awready_);
  track_offer(w_offer_, top->o_axi_wvalid, wready_);
  ar_fire_ = top->o_axi_arvalid && arready_;
  aw_fire_ = top->o_axi_awvalid && awready_;
  w_fire_ = top->o_axi_wvalid && wready_;
  r_fire_ = r_pick_ >= 0 && top->o_axi_rready;
  b_fire_ = b_pick_ >= 0 && top->o_axi_bready;
  if (ar_fire_) {
    ar_addr_ = top->o_axi_araddr;
    ar_id_ = top->o_axi_arid;
    if (top->o_axi_arlen != 0 || top->o_axi_arsize != 5 || top->o_axi_arburst != 1)
      bench_.error("AR len %u size %u burst %u, expected 0, 5, INCR", top->o_axi_arlen,
                   top->o_axi_arsize, top->o_axi_arburst);
  }
  if (aw_fire_) {
    aw_addr_ = top->o_axi_awaddr;
    aw_id_ = top->o_axi_awid;
    if (top->o_axi_awlen != 0 || top->o_axi_awsize != 5 || top->o_axi_awburst != 1)
      bench_.error("AW len %u size %u burst %u, expected 0, 5, INCR", top->o_axi_awlen,
                   top->o_axi_awsize, top->o_axi_awburst);
  }
  if (w_fire_) {
    for (int i = 0; i < 8; ++i) w_now_.data[i] = top->o_axi_wdata[i];
    w_now_.strb = top->o_axi_wstrb;
    w_now_.last = top->o_axi_wlast;
    w_now_.generation = w_offer_.generation;
  }
  saw_arvalid_ = top->o_axi_arvalid;
}

void Ddr::track_offer(Offer& offer, bool valid, bool ready) {
  // a transfer first shown in a reset of the block alone was granted before it
  if (valid && !offer.held) {
    offer.generation = bench_.in_reset && bench_.block_reset_only ? generation_ - 1 : generation_;
    offer.epoch = bench_.cfg.epoch;
  }
  offer.held = valid && !ready;
}

void Ddr::update() {
  const unsigned epoch = bench_.cfg.epoch;

  if (ar_fire_ && offered_before_reset(ar_offer_)) {
    // a read offered before a block reset is answered under its old id and dropped by the block
    if ((ar_id_ >> 6) != ar_offer_.epoch)
      bench_.error("AR id 0x%x offered before the block reset carries epoch %u, EPOCH was %u", ar_id_, ar_id_ >> 6,
                   ar_offer_.epoch);
    check_area(ar_addr_, "read");
    ReadTxn t;
    t.id = ar_id_;
    t.addr = ar_addr_;
    t.due = bench_.cycle + latency;
    t.stale = true;
    t.data = beat(ar_addr_ >> 5);
    reads_.push_back(t);
  } else if (ar_fire_) {
    ++reads_accepted;
    if (ar_addr_ & 31) bench_.error("AR address 0x%llx not 32-byte aligned", (unsigned long long)ar_addr_);
    check_area(ar_addr_, "read");
    if ((ar_id_ >> 6) != epoch) bench_.error("AR id 0x%x carries epoch %u, EPOCH is %u", ar_id_, ar_id_ >> 6, epoch);
    unsigned slot = ar_id_ & 63;
    if (read_slots_.count(slot)) bench_.error("AR id 0x%x reuses an outstanding read slot", ar_id_);
    read_slots_.insert(slot);
    if (read_slots_.size() > 64) bench_.error("more than 64 reads outstanding");

    // an injected response must never meet a real read of the same id
    for (size_t i = 0; i < reads_.size(); ++i)
      if (reads_[i].spurious && reads_[i].id == ar_id_) {
        reads_.erase(reads_.begin() + i);
        if (r_pick_ > int(i)) --r_pick_;
        break;
      }
    uint64_t b = ar_addr_ >> 5;
    if (in_table(ar_addr_)) {
      ++table_reads;
      table_beats_read.insert(b);
      auto it = table_writes_.find(b);
      if (it != table_writes_.end() && it->second > 0)
        bench_.error("mapping beat 0x%llx read while a write of it is outstanding",
                     (unsigned long long)ar_addr_);
    }
    if (bench_.verbose && in_table(ar_addr_))
      bench_.note("AR id 0x%03x mapping beat 0x%llx (lba %llu)", ar_id_, (unsigned long long)ar_addr_,
                  (unsigned long long)((ar_addr_ - bench_.cfg.region_base - 4096ull * bench_.cfg.table_page) / 4));
    // the read sees every write of its beat taken whole before this cycle, whatever the ids or epochs
    ReadTxn t;
    t.id = ar_id_;
    t.addr = ar_addr_;
    t.due = bench_.cycle + latency + (jitter ? bench_.range(0, jitter) : 0);
    t.data = beat(b);
    if (slverr_read_beats.count(b) || slverr_read_once.count(b)) {
      slverr_read_once.erase(b);
      t.resp = 2;
      memset(t.data.bytes, 0xA5, 32);
    }
    unsigned injected = read_error ? read_error(ar_addr_) : 0;
    if (injected) {
      t.resp = injected & 3;
      memset(t.data.bytes, 0xA5, 32);
    }
    reads_.push_back(t);
  }

  reads_in_flight_max = std::max(reads_in_flight_max, read_slots_.size());
  if (r_fire_) {
    ReadTxn t = reads_[r_pick_];
    reads_.erase(reads_.begin() + r_pick_);
    if (t.stale) {
      ++stale_delivered;
    } else if (t.spurious) {
      ++spurious_delivered;
    } else {
      read_slots_.erase(t.id & 63);
      if (t.resp) errors_served.push_back({t.addr, t.resp, false, bench_.cycle});
      if (t.resp == 2) {
        slverr_served.push_back({t.addr >> 5, bench_.cycle});
        if (bench_.verbose) bench_.note("R id 0x%03x addr 0x%llx answered SLVERR", t.id, (unsigned long long)t.addr);
      }
    }
  }

  if (aw_fire_ && offered_before_reset(aw_offer_)) {
    if ((aw_id_ >> 6) != aw_offer_.epoch)
      bench_.error("AW id 0x%x offered before the block reset carries epoch %u, EPOCH was %u", aw_id_, aw_id_ >> 6,
                   aw_offer_.epoch);
    check_area(aw_addr_, "write");
    aw_.push_back({aw_id_, aw_addr_, aw_offer_.generation});
  } else if (aw_fire_) {
    if (aw_addr_ & 31) bench_.error("AW address 0x%llx not 32-byte aligned", (unsigned long long)aw_addr_);
    check_area(aw_addr_, "write");
    if ((aw_id_ >> 6) != epoch) bench_.error("AW id 0x%x carries epoch %u, EPOCH is %u", aw_id_, aw_id_ >> 6, epoch);
    unsigned slot = aw_id_ & 63;
    if (write_slots_.count(slot)) bench_.error("AW id 0x%x reuses an outstanding write slot", aw_id_);
    write_slots_.insert(slot);
    if (write_slots_.size() > 64) bench_.error("more than 64 writes outstanding");
    for (size_t i = 0; i < writes_.size(); ++i)
      if (writes_[i].spurious && writes_[i].id == aw_id_) {
        writes_.erase(writes_.begin() + i);
        if (b_pick_ > int(i)) --b_pick_;
        break;
      }
    if (in_table(aw_addr_)) {
      int& n = table_writes_[aw_addr_ >> 5];
      if (n > 0) bench_.error("second write of mapping beat 0x%llx while one is outstanding", (unsigned long long)aw_addr_);
      ++n;
    }
    aw_.push_back({aw_id_, aw_addr_, generation_});
    unanswered_[aw_addr_ >> 12].push_back({aw_addr_, aw_id_, bench_.cycle});
    if (on_write_taken) on_write_taken(aw_addr_, aw_id_);
  }
  if (w_fire_) {
    if (!w_now_.last) bench_.error("W beat without wlast");
    w_.push_back(w_now_);
  }
  apply_writes();

  if (b_fire_) {
    WriteRsp t = writes_[b_pick_];
    writes_.erase(writes_.begin() + b_pick_);
    if (t.data) land(t.addr, *t.data);
    if (t.stale) {
      ++stale_delivered;
    } else if (t.spurious) {
      ++spurious_delivered;
    } else {
      write_slots_.erase(t.id & 63);
      if (t.resp) errors_served.push_back({t.addr, t.resp, true, bench_.cycle});
      if (in_table(t.addr)) --table_writes_[t.addr >> 5];
      auto page = unanswered_.find(t.addr >> 12);
      if (page != unanswered_.end()) {
        auto& list = page->second;
        for (auto it = list.begin(); it != list.end(); ++it)
          if (it->id == t.id && it->addr == t.addr) {
            list.erase(it);
            break;
          }
        if (list.empty()) unanswered_.erase(page);
      }
    }
  }
}

// A write lands in the cycle that its address and data are both taken, so writes of one beat land
// in acceptance order, whatever their ids or epochs.
void Ddr::apply_writes() {
  while (!aw_.empty() && !w_.empty()) {
    WriteAddr a = aw_.front();
    WriteData d = w_.front();
    aw_.pop_front();
    w_.pop_front();

    // AXI4 pairs W beats with addresses in order, so a beat that crossed a block reset on one
    // side only lands at another write's address.
    if (a.generation != d.generation)
      bench_.error("W beat offered %s the block reset paired with AW id 0x%x at 0x%llx offered %s it, so the write "
                   "is misdirected (each W must complete with its own AW across a reset)",
                   d.generation < a.generation ? "before" : "after", a.id, (unsigned long long)a.addr,
                   d.generation < a.generation ? "after" : "before");

    // a write answered with an error leaves memory as it was
    WriteRsp r;
    r.id = a.id;
    r.addr = a.addr;
    r.due = bench_.cycle + bench_.range(b_latency_min, b_latency_max);
    r.resp = write_error ? write_error(a.addr) & 3 : 0;
    r.stale = a.generation != generation_;
    held_over_writes += r.stale;
    if (!r.resp && land_on_response && !r.stale) r.data = std::make_shared<WriteData>(d);
    else if (!r.resp) land(a.addr, d);
    writes_.push_back(r);
  }
}

void Ddr::land(uint64_t addr, const WriteData& data) {
  Beat& target = beat(addr >> 5);
  for (int i = 0; i < 32; ++i)
    if ((data.strb >> i) & 1) target.bytes[i] = uint8_t(data.data[i / 4] >> (8 * (i % 4)));
  if (on_write) on_write(addr);
}

const Ddr::Unanswered* Ddr::unanswered(uint64_t page_addr) const {
  auto it = unanswered_.find(page_addr >> 12);
  return it == unanswered_.end() || it->second.empty() ? nullptr : &it->second.front();
}

void Ddr::block_reset() {
  // A write with only its address or only its data taken waits for the other half, and
  // everything issued keeps its old id.
  ++generation_;
  for (auto& t : reads_) t.stale = true;
  for (auto& t : writes_) t.stale = true;
  read_slots_.clear();
  write_slots_.clear();
  table_writes_.clear();
  unanswered_.clear();
  unsigned old = bench_.cfg.epoch;
  bool have_r = false, have_b = false;
  for (auto& t : reads_) have_r |= t.stale && !t.spurious;
  for (auto& t : writes_) have_b |= t.stale && !t.spurious;
  if (!have_r) {
    ReadTxn t;
    t.id = uint16_t((old << 6) | 5);
    t.addr = bench_.cfg.region_base;
    t.due = 0;
    t.stale = true;
    memset(t.data.bytes, 0x3C, 32);
    reads_.push_back(t);
  }
  if (!have_b) {
    WriteRsp r;
    r.id = uint16_t((old << 6) | 7);
    r.addr = bench_.cfg.region_base;
    r.due = 0;
    r.stale = true;
    writes_.push_back(r);
  }
  hold_stale = true;
  first_cycle_stale = true;
}

void Ddr::power_cut() {
  mem_.clear();
  ++salt_;
  fill_ = loss >= 0 ? unsigned(loss) : unsigned(bench_.range(0, 3));
  last_loss = fill_;
  reads_.clear();
  writes_.clear();
  aw_.clear();
  w_.clear();
  read_slots_.clear();
  write_slots_.clear();
  table_writes_.clear();
  unanswered_.clear();
  for (auto& until : stall_until_) until = 0;
  hold_stale = false;
  first_cycle_stale = false;
  ++generation_;
  ar_offer_ = aw_offer_ = w_offer_ = Offer{};
}

size_t Ddr::stale_pending() const {
  size_t n = 0;
  for (auto& t : reads_) n += t.stale;
  for (auto& t : writes_) n += t.stale;
  return n;
}

void Ddr::inject_unknown_read_response() {
  for (unsigned tries = 0; tries < 64; ++tries) {
    unsigned slot = unsigned(bench_.range(0, 63));
    if (read_slots_.count(slot)) continue;
    bool queued = false;
    for (auto& t : reads_) queued |= (t.id & 63) == slot && !t.stale;
    if (queued) continue;
    ReadTxn t;
    t.id = uint16_t((bench_.cfg.epoch << 6) | slot);
    t.addr = 0;
    t.due = bench_.cycle;
    t.spurious = true;
    memset(t.data.bytes, 0x66, 32);
    reads_.push_back(t);
    return;
  }
}

void Ddr::inject_unknown_write_response() {
  for (unsigned tries = 0; tries < 64; ++tries) {
    unsigned slot = unsigned(bench_.range(0, 63));
    if (write_slots_.count(slot)) continue;
    bool queued = false;
    for (auto& t : writes_) queued |= (t.id & 63) == slot && !t.stale;
    if (queued) continue;
    WriteRsp r;
    r.id = uint16_t((bench_.cfg.epoch << 6) | slot);
    r.addr = 0;
    r.due = bench_.cycle;
    r.spurious = true;
    writes_.push_back(r);
    return;
  }
}

bool Ddr::idle() const {
  for (auto& t : reads_)
    if (!t.stale) return false;
  for (auto& t : writes_)
    if (!t.stale) return false;
  return aw_.empty() && w_.empty();
}
