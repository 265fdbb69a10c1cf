#include <cstdio>
#include <map>

#include "tb.h"

uint64_t get_bits(const uint32_t* words, unsigned lo, unsigned width) {
  uint64_t value = 0;
  unsigned done = 0;
  while (done < width) {
    unsigned bit = lo + done;
    unsigned offset = bit & 31;
    unsigned take = 32 - offset;
    if (take > width - done) take = width - done;
    uint64_t mask = take == 32 ? 0xFFFFFFFFull : ((1ull << take) - 1);
    value |= ((uint64_t(words[bit >> 5]) >> offset) & mask) << done;
    done += take;
  }
  return value;
}

void set_bits(uint32_t* words, unsigned lo, unsigned width, uint64_t value) {
  unsigned done = 0;
  while (done < width) {
    unsigned bit = lo + done;
    unsigned offset = bit & 31;
    unsigned take = 32 - offset;
    if (take > width - done) take = width - done;
    uint32_t mask = take == 32 ? 0xFFFFFFFFu : ((1u << take) - 1);
    uint32_t chunk = uint32_t(value >> done) & mask;
    words[bit >> 5] = (words[bit >> 5] & ~(mask << offset)) | (chunk << offset);
    done += take;
  }
}

uint32_t crc32c(const uint8_t* data, size_t length) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < length; ++i) {
    crc ^= data[i];
    for (int k = 0; k < 8; ++k) crc = (crc >> 1) ^ (0x82F63B78u & (0u - (crc & 1u)));
  }
  return crc ^ 0xFFFFFFFFu;
}

uint64_t digest(const std::vector<uint8_t>& bytes) {
  uint64_t h = 0xCBF29CE484222325ull;
  for (uint8_t b : bytes) h = (h ^ b) * 0x100000001B3ull;
  return h;
}

Ppa Ppa::from(uint32_t value) {
  Ppa p;
  p.slot = value & 3;
  p.page = (value >> 2) & 0x7FF;
  p.block = (value >> 13) & 0x3FF;
  p.plane = (value >> 23) & 3;
  p.die = (value >> 25) & 7;
  p.channel = (value >> 28) & 15;
  return p;
}

uint32_t Ppa::pack() const {
  return (channel << 28) | (die << 25) | (plane << 23) | (block << 13) | (page << 2) | slot;
}

std::string Ppa::str() const {
  char text[96];
  snprintf(text, sizeof text, "%08x(ch%u die%u pl%u blk%u pg%u s%u)", pack(), channel, die, plane,
           block, page, slot);
  return text;
}

Oob Oob::from(const uint32_t* words) {
  Oob o;
  o.lba = uint32_t(get_bits(words, 0, 32));
  o.seq = get_bits(words, 32, 48);
  o.stream = unsigned(get_bits(words, 80, 2));
  o.kind = unsigned(get_bits(words, 82, 3));
  o.reserved = unsigned(get_bits(words, 85, 11));
  o.crc = uint32_t(get_bits(words, 96, 32));
  return o;
}

void Oob::to(uint32_t* words) const {
  set_bits(words, 0, 32, lba);
  set_bits(words, 32, 48, seq);
  set_bits(words, 80, 2, stream);
  set_bits(words, 82, 3, kind);
  set_bits(words, 85, 11, reserved);
  set_bits(words, 96, 32, crc);
}

uint32_t Oob::expected_crc() const {
  uint32_t words[4] = {0, 0, 0, 0};
  to(words);
  uint8_t bytes[12];
  for (int i = 0; i < 12; ++i) bytes[i] = uint8_t(words[i / 4] >> (8 * (i % 4)));
  return crc32c(bytes, 12);
}

ChOp ChOp::from(const uint32_t* words, unsigned lo) {
  ChOp o;
  o.tag = uint16_t(get_bits(words, lo + 0, 16));
  o.pad = get_bits(words, lo + 16, 1);
  o.last = get_bits(words, lo + 17, 1);
  for (int i = 0; i < 4; ++i) o.oob[i] = uint32_t(get_bits(words, lo + 18 + 32 * i, 32));
  o.handle = uint32_t(get_bits(words, lo + 146, 32));
  o.ppa = uint32_t(get_bits(words, lo + 178, 32));
  o.op = unsigned(get_bits(words, lo + 210, 2));
  return o;
}

void ChCpl::to(uint32_t* words, unsigned lo) const {
  for (int i = 0; i < 4; ++i) set_bits(words, lo + 32 * i, 32, oob[i]);
  set_bits(words, lo + 128, 4, plane_mask);
  set_bits(words, lo + 132, 3, bucket);
  set_bits(words, lo + 135, 3, status);
  set_bits(words, lo + 138, 16, tag);
}

unsigned Config::summary_pages() const {
  unsigned last_die = (channels - 1) * 8 + (dies - 1);
  return (4 * last_die + 4) * 32;
}

// Areas sit one page apart so that a stray access lands in a gap and is caught.
void Config::layout() {
  remap_page = 2;
  table_page = remap_page + 256 + 1;
  uint32_t table_pages = (max_lba + 1023) / 1024;
  summary_page = table_page + table_pages + 1;
  journal_page = summary_page + summary_pages() + 1;
  rebuild_page = journal_page + 261 + 1;
  gc_page = rebuild_page + 4096 + 1;
  wear_page = gc_page + 64 + 1;
  region_pages = wear_page + 512;
}

// A factory bad block takes the highest good spare of its plane, and a plane without one is absent.
void Config::build_remap() {
  remap.assign(size_t(superblocks) * 512, 0);
  remap_reverse.clear();
  std::map<unsigned, unsigned> next_spare;
  for (unsigned sb = 0; sb < superblocks; ++sb)
    for (unsigned plane = 0; plane < 512; ++plane) {
      uint16_t entry = uint16_t(sb);
      if (factory_bad.count({plane, sb})) {
        entry = 0xFFFF;
        unsigned& taken = next_spare[plane];
        while (taken < spares) {
          unsigned block = 1023 - taken++;
          if (!factory_bad.count({plane, block})) {
            entry = uint16_t(block);
            break;
          }
        }
      }
      remap[size_t(sb) * 512 + plane] = entry;
      if (entry != 0xFFFF) remap_reverse[{plane, entry}] = sb;
    }
}

unsigned Config::superblock_of(unsigned plane_index, unsigned block) const {
  auto it = remap_reverse.find({plane_index, block});
  return it == remap_reverse.end() ? 0xFFFF : it->second;
}

unsigned Config::plane_mask(unsigned sb, unsigned channel, unsigned die) const {
  unsigned mask = 0;
  for (unsigned plane = 0; plane < PLANES; ++plane) {
    size_t at = size_t(sb) * 512 + 4 * (channel * 8 + die) + plane;
    if (at >= remap.size() || remap[at] != 0xFFFF) mask |= 1u << plane;
  }
  return mask;
}

uint64_t submit(Bench& b, unsigned opcode, uint32_t lba, uint32_t count, bool fua, int tag) {
  Command c;
  c.opcode = opcode;
  c.lba = lba;
  c.count = count;
  c.fua = fua;
  c.tag = tag;
  return b.host->submit(c);
}

void wait_depth(Bench& b, size_t depth, uint64_t limit) {
  b.run_until([&] { return b.host->queue.size() + b.host->in_flight() < depth; }, limit, "host queue depth");
}

void wait_idle(Bench& b, uint64_t limit) { b.run_until([&] { return b.host->idle(); }, limit, "host commands"); }

void mixed_command(Bench& b, const CommandMix& mix) {
  unsigned pick = unsigned(b.range(0, 99));
  uint32_t count = uint32_t(b.range(1, mix.max_count));
  uint32_t lba = uint32_t(b.range(0, b.cfg.max_lba - count));
  if (pick < mix.read) submit(b, OPC_READ, lba, count);
  else if (pick < mix.read + mix.write) submit(b, OPC_WRITE, lba, count, b.chance(0.1));
  else if (pick < mix.read + mix.write + mix.deallocate) submit(b, OPC_DEALLOCATE, lba, count);
  else submit(b, OPC_FLUSH, 0, 0);
}

// power-on reset and configuration
void power_on(Bench& b) {
  b.in_reset = true;
  b.reset_edges = 0;
  b.run(8);
  b.in_reset = false;
  b.reset_end_cycle = b.cycle;
  b.setup_registers();
}
