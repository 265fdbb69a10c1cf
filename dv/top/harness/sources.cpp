#include <cstdio>

#include "tb.h"

namespace {
constexpr unsigned SHOWN = 8;
}

SourceGuard::SourceGuard(Bench& bench) : b_(bench) {
  b_.nand->on_op = [this](unsigned channel, const ChOp& op) { taken(channel, op); };
  b_.nand->on_retire = [this](const Nand::Job& job) { retired(job); };
  b_.ddr->on_write_taken = [this](uint64_t addr, uint16_t id) { written(addr, id); };
}

SourceGuard::~SourceGuard() {
  b_.nand->on_op = nullptr;
  b_.nand->on_retire = nullptr;
  b_.ddr->on_write_taken = nullptr;
}

int SourceGuard::region_page(uint32_t handle) const {
  const Config& c = b_.cfg;
  if (handle < c.region_handle_base || handle - c.region_handle_base >= c.region_pages) return -1;
  return int(handle - c.region_handle_base);
}

// Checkpoint copies program table and remap pages straight from areas that the block keeps
// writing, so those two areas are only counted.
const char* SourceGuard::area(uint32_t page) const {
  const Config& c = b_.cfg;
  if (page >= c.table_page && page < c.table_page + (c.max_lba + 1023) / 1024) return nullptr;
  if (page >= c.remap_page && page < c.remap_page + 256) return nullptr;
  if (page >= c.summary_page && page < c.summary_page + c.summary_pages()) return "summary staging";
  if (page >= c.journal_page && page < c.journal_page + 256) return "journal staging";
  if (page >= c.journal_page + 256 && page < c.journal_page + 260) return "superblock-table snapshot";
  if (page == c.journal_page + 260) return "anchor page";
  return "region";
}

void SourceGuard::taken(unsigned channel, const ChOp& op) {
  if (op.op != NOP_PROGRAM || op.pad) return;
  int page = region_page(op.handle);
  if (page < 0) return;
  const char* name = area(uint32_t(page));
  uint64_t addr = b_.cfg.region_base + 4096ull * uint32_t(page);
  held_[uint32_t(page)].push_back({op.handle, op.tag, channel, b_.cycle, b_.ddr->generation()});
  if (!name) {
    ++copies;
    copies_taken_early += b_.ddr->unanswered(addr) != nullptr;
    return;
  }
  ++programs;
  if (const Ddr::Unanswered* w = b_.ddr->unanswered(addr)) {
    ++taken_early;
    if (shown_++ < SHOWN)
      b_.error("PROGRAM from handle 0x%08x (%s, region page %d at 0x%llx) taken on channel %u at cycle %llu while "
               "the DRAM write of 0x%llx (id 0x%03x) taken at cycle %llu is not answered",
               op.handle, name, page, (unsigned long long)addr, channel, (unsigned long long)b_.cycle,
               (unsigned long long)w->addr, w->id, (unsigned long long)w->cycle);
  }
}

void SourceGuard::written(uint64_t addr, uint16_t id) {
  const Config& c = b_.cfg;
  if (addr < c.region_base) return;
  auto it = held_.find(uint32_t((addr - c.region_base) >> 12));
  if (it == held_.end()) return;

  // holds of programs dropped by a reset or a power cut
  auto& list = it->second;
  for (auto h = list.begin(); h != list.end();)
    h = h->generation != b_.ddr->generation() ? list.erase(h) : h + 1;
  if (list.empty()) {
    held_.erase(it);
    return;
  }
  const Hold& hold = list.front();
  const char* name = area(it->first);
  if (!name) {
    ++copies_written;
    return;
  }
  ++written_while_held;
  if (shown_++ < SHOWN)
    b_.error("DRAM write of 0x%llx (id 0x%03x) taken at cycle %llu into %s region page %u (handle 0x%08x), the source "
             "of PROGRAM tag 0x%04x taken on channel %u at cycle %llu, whose job has not completed",
             (unsigned long long)addr, id, (unsigned long long)b_.cycle, name, it->first, hold.handle,
             hold.tag, hold.channel, (unsigned long long)hold.cycle);
}

void SourceGuard::retired(const Nand::Job& job) {
  if (job.op != NOP_PROGRAM) return;
  for (const ChOp& op : job.ops) {
    int page = region_page(op.handle);
    if (op.pad || page < 0) continue;
    auto it = held_.find(uint32_t(page));
    if (it == held_.end()) continue;
    auto& list = it->second;
    for (auto h = list.begin(); h != list.end();)
      h = h->tag == job.tag && h->channel == job.channel ? list.erase(h) : h + 1;
    if (list.empty()) held_.erase(it);
  }
}

void SourceGuard::report(const char* name) const {
  printf("%s: %llu PROGRAM operations from region pages checked, %llu taken with a write of the page unanswered, "
         "%llu writes taken into a page whose program was outstanding\n",
         name, (unsigned long long)programs, (unsigned long long)taken_early, (unsigned long long)written_while_held);
  printf("%s: %llu PROGRAM operations from table or remap pages, %llu taken with a write of the page unanswered, "
         "%llu writes taken into such a page whose program was outstanding (not checked)\n",
         name, (unsigned long long)copies, (unsigned long long)copies_taken_early, (unsigned long long)copies_written);
  fflush(stdout);
}
