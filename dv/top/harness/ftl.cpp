#include <algorithm>
#include <cmath>

#include "tb.h"

namespace {

constexpr uint64_t NOWHERE = ~0ull;

uint64_t place_key(unsigned sb, unsigned index) { return (uint64_t(sb) << 32) | index; }

// base-2 logarithm in 8 fractional bits, as the selection tree computes it
unsigned log_table(uint64_t x) {
  if (x == 0) return 0;
  unsigned e = 63 - unsigned(__builtin_clzll(x));
  unsigned f = e >= 6 ? unsigned((x >> (e - 6)) & 63) : unsigned((x << (6 - e)) & 63);
  unsigned t = unsigned(std::lround(256.0 * std::log2(1.0 + f / 64.0)));
  return 256 * e + t;
}

}  // namespace

FtlModel::FtlModel(const Settings& settings) : set_(settings) {
  sbs_.resize(set_.superblocks);
  for (unsigned sb = 0; sb < set_.superblocks; ++sb) {
    unsigned capacity = 0;
    for (unsigned k = 0; k < set_.channels * set_.dies; ++k)
      capacity += unsigned(__builtin_popcount(planes(sb, k))) * (set_.pages - 3) * SLOTS_PER_PAGE;
    sbs_[sb].capacity = capacity;
    if (sb > 0 && capacity > 0) free_.push_back(sb);
  }
  location_.assign(set_.max_lba, NOWHERE);
}

unsigned FtlModel::planes(unsigned sb, unsigned order) const {
  unsigned channel = order % set_.channels, die = order / set_.channels;
  size_t at = size_t(sb) * 128 + channel * 8 + die;
  return at < set_.planes.size() ? set_.planes[at] : 15u;
}

unsigned FtlModel::capacity(unsigned sb) const { return sbs_[sb].capacity; }

uint64_t FtlModel::physical_slots() const {
  uint64_t total = 0;
  for (unsigned sb = 1; sb < set_.superblocks; ++sb) total += sbs_[sb].capacity;
  return total;
}

double FtlModel::write_amplification() const {
  return host_slots ? double(host_slots + reloc_slots + pad_slots) / double(host_slots) : 0.0;
}

bool FtlModel::allocate(unsigned stream, int& into) {
  size_t floor = stream == STREAM_RELOC ? 0 : set_.reserve;
  if (free_.size() <= floor) return false;
  unsigned sb = free_.front();
  free_.pop_front();
  Superblock& s = sbs_[sb];
  s.state = SbState::OPEN;
  s.stream = stream;
  s.open_stamp = head_;
  s.valid = 0;
  s.slots.clear();
  into = int(sb);
  return true;
}

// A stream whose next slot opens a group past its last data stripe needs its next superblock, so
// a host write there waits for the collector as it does at the reserve.
bool FtlModel::needs_superblock(unsigned stream) const {
  const Stream& st = streams_[stream];
  if (st.current < 0) return true;
  if (st.group_open) return false;
  const unsigned order_count = set_.channels * set_.dies;
  unsigned wordline = st.wordline, order = st.order;
  while (wordline + 1 < set_.pages / 3) {
    if (planes(unsigned(st.current), order)) return false;
    if (++order == order_count) {
      order = 0;
      ++wordline;
    }
  }
  return st.next < 0;
}

bool FtlModel::can_place(unsigned stream) const {
  if (!needs_superblock(stream)) return true;
  size_t floor = stream == STREAM_RELOC ? 0 : set_.reserve;
  return free_.size() > floor;
}

void FtlModel::open_group(unsigned stream) {
  Stream& st = streams_[stream];
  const unsigned order_count = set_.channels * set_.dies;
  for (;;) {
    if (st.wordline + 1 == set_.pages / 3) {
      finish(stream);
      if (st.current < 0 && !allocate(stream, st.current)) {
        stuck = true;
        return;
      }
    }
    unsigned mask = planes(unsigned(st.current), st.order);
    unsigned wordline = st.wordline;
    if (++st.order == order_count) {
      st.order = 0;
      ++st.wordline;
    }
    if (!mask) continue;
    st.group_open = true;
    st.group_size = unsigned(__builtin_popcount(mask)) * 3 * SLOTS_PER_PAGE;
    st.group_fill = 0;
    if (wordline + 2 == set_.pages / 3) st.want_next = true;
    break;
  }
  if (st.want_next && st.next < 0) allocate(stream, st.next);
}

void FtlModel::seal(unsigned stream) {
  Stream& st = streams_[stream];
  if (!st.group_open) return;
  pad_slots += st.group_size - st.group_fill;
  head_ += st.group_size;
  st.group_open = false;
  if (st.wordline + 1 == set_.pages / 3) finish(stream);
}

void FtlModel::finish(unsigned stream) {
  Stream& st = streams_[stream];
  Superblock& s = sbs_[unsigned(st.current)];

  // summary stripe, one group per die
  unsigned summary = (set_.pages - 3 + 63) / 64;
  for (unsigned k = 0; k < set_.channels * set_.dies; ++k) {
    unsigned mask = planes(unsigned(st.current), k);
    if (!mask) continue;
    unsigned ops = unsigned(__builtin_popcount(mask)) * 3 * SLOTS_PER_PAGE;
    meta_slots += summary;
    pad_slots += ops - summary;
    head_ += ops;
  }
  s.state = SbState::CLOSED;
  s.close_stamp = head_;

  if (st.next < 0 && st.want_next) allocate(stream, st.next);
  st.current = st.next;
  st.next = -1;
  st.want_next = false;
  st.wordline = 0;
  st.order = 0;
}

void FtlModel::place(unsigned stream, uint32_t lba) {
  Stream& st = streams_[stream];
  if (st.current < 0 && !allocate(stream, st.current)) {
    stuck = true;
    return;
  }
  if (st.want_next && st.next < 0) allocate(stream, st.next);
  if (!st.group_open) open_group(stream);
  if (!st.group_open) return;
  Superblock& s = sbs_[unsigned(st.current)];
  location_[lba] = place_key(unsigned(st.current), unsigned(s.slots.size()));
  s.slots.push_back(lba);
  ++s.valid;
  if (++st.group_fill == st.group_size) seal(stream);
}

void FtlModel::unmap(uint32_t lba) {
  uint64_t at = location_[lba];
  if (at == NOWHERE) return;
  --sbs_[unsigned(at >> 32)].valid;
  location_[lba] = NOWHERE;
}

unsigned FtlModel::classify(uint32_t lba) const {
  if (!set_.hot_cold) return STREAM_HOT;
  uint64_t at = location_[lba];
  if (at == NOWHERE) return STREAM_COLD;
  const Superblock& s = sbs_[unsigned(at >> 32)];
  return head_ - s.open_stamp < set_.hot_window ? STREAM_HOT : STREAM_COLD;
}

int FtlModel::pick_victim() const {
  int best = -1;
  uint64_t best_score = 0;
  for (unsigned sb = 1; sb < set_.superblocks; ++sb) {
    const Superblock& s = sbs_[sb];
    if (s.state != SbState::CLOSED) continue;
    uint64_t score;
    if (set_.policy == 0) {
      score = s.valid < s.capacity ? s.capacity - s.valid : 0;
    } else if (s.valid == 0) {
      score = 65535;
    } else if (s.valid >= s.capacity) {
      score = 0;
    } else {
      uint64_t age = head_ > s.close_stamp ? head_ - s.close_stamp : 0;
      score = uint64_t(int64_t(log_table(s.capacity - s.valid)) + int64_t(log_table(age)) -
                       int64_t(log_table(s.valid)) + 16384);
    }
    if (best < 0 || score > best_score) {
      best = int(sb);
      best_score = score;
    }
  }
  return best;
}

bool FtlModel::claim() {
  if (victim_.sb >= 0) return true;
  if (free_.size() >= set_.gc_start) return false;
  int sb = pick_victim();
  if (sb < 0) return false;
  Superblock& v = sbs_[unsigned(sb)];
  // above the reserve a victim must free one group, or four with no host write since the last,
  // and at the reserve any slot
  uint64_t least = free_.size() <= set_.reserve ? 1 : (host_seen_ ? 1 : 4) * 4 * 3 * SLOTS_PER_PAGE;
  if (uint64_t(v.valid) + least > v.capacity) return false;
  host_seen_ = false;
  v.state = SbState::VICTIM;
  victim_ = Victim{};
  victim_.sb = sb;
  victim_.valid = v.valid;
  victim_.capacity = v.capacity;
  ++victims;
  return true;
}

// One step of the collector: offer the victim's next live slot, or erase the victim once none is
// left. False when there is nothing to collect.
bool FtlModel::step() {
  if (stuck || !claim()) return false;
  Superblock& v = sbs_[unsigned(victim_.sb)];
  while (victim_.next < v.slots.size()) {
    unsigned i = victim_.next++;
    uint32_t lba = v.slots[i];
    if (lba == NO_LBA || location_[lba] != place_key(unsigned(victim_.sb), i)) continue;
    --v.valid;
    place(STREAM_RELOC, lba);
    ++reloc_slots;
    victim_.moved = true;
    uint64_t gain = victim_.capacity - victim_.valid;
    victim_.counter = victim_.counter > gain ? victim_.counter - gain : 0;
    return true;
  }
  if (victim_.moved) seal(STREAM_RELOC);
  v.state = SbState::FREE;
  v.slots.clear();
  v.valid = 0;
  ++v.erases;
  ++erases;
  free_.push_back(unsigned(victim_.sb));
  victim_.sb = -1;
  return true;
}

// host writes wait while the collector is behind its victim's share
bool FtlModel::held() const {
  if (victim_.sb < 0) return false;
  uint64_t free = std::max<uint64_t>(free_.size(), set_.reserve);
  uint64_t window = uint64_t(victim_.valid) * victim_.capacity * (free - set_.reserve);
  return victim_.counter * (set_.gc_start - set_.reserve) > window;
}

void FtlModel::write(uint32_t lba) {
  if (lba >= set_.max_lba || stuck) return;
  unsigned stream = classify(lba);
  step();
  uint64_t guard = 0, limit = 64ull * physical_slots();
  while (held() || !can_place(stream)) {
    if (!step() || ++guard > limit) {
      stuck = true;
      return;
    }
  }
  unmap(lba);
  place(stream, lba);
  ++host_slots;
  host_seen_ = true;
  if (victim_.sb >= 0) victim_.counter += victim_.valid;
}

void FtlModel::deallocate(uint32_t lba) {
  if (lba >= set_.max_lba) return;
  ++head_;
  unmap(lba);
}

void FtlModel::flush() {
  seal(STREAM_HOT);
  seal(STREAM_COLD);
}

void FtlModel::quiesce() {
  uint64_t guard = 0, limit = 64ull * physical_slots();
  while ((victim_.sb >= 0 || free_.size() < set_.gc_start) && ++guard < limit)
    if (!step()) break;
}

unsigned FtlModel::free_count() const { return unsigned(free_.size()); }

uint64_t FtlModel::valid_total() const {
  uint64_t total = 0;
  for (const Superblock& s : sbs_) total += s.valid;
  return total;
}
