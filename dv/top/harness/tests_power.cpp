#include <algorithm>
#include <cstdio>
#include <cstring>

#include "tb.h"

namespace {

struct PowerCut {};

constexpr uint64_t JOURNAL_MAGIC = 0x4D46544A4E4C0001ull;
constexpr unsigned RECORDS_PER_PAGE = 504;
constexpr unsigned JOURNAL_WAIT = 300000;

struct PowerGeometry {
  unsigned channels = 2, dies = 2, pages = 12, superblocks = 20;
  uint32_t max_lba = 2048;
  uint32_t gc_start = 6, reserve = 3, pad_idle = 1000, ckpt_interval = 2;
  unsigned t_read = 50, t_program = 600, t_erase = 600;
};

struct Mix {
  double write = 0.5, dealloc = 0.08, read = 0.3, flush = 0.06, fua = 0.15;
  uint32_t hot = 256;
  size_t depth = 8;
};

uint64_t le64(const std::vector<uint8_t>& bytes, size_t at) {
  uint64_t value = 0;
  memcpy(&value, bytes.data() + at, 8);
  return value;
}

// The power-loss reference keeps, per lba, the newest version that a FLUSH or FUA completion
// made durable and every version accepted after it. After a rebuild an lba may read the durable
// version, a later deallocate or a later write whose data reached a program, and nothing else.
class Power {
 public:
  Power(Bench& bench, const PowerGeometry& geometry) : b(bench), g(geometry) { install(); }
  ~Power() {
    b.each_cycle = nullptr;
    b.host->on_accept = nullptr;
    b.model->on_final = nullptr;
    b.nand->on_accept = nullptr;
    b.nand->on_start = nullptr;
    b.nand->on_complete = nullptr;
    b.nand->on_landed = nullptr;
    b.nand->fail_program = nullptr;
    b.nand->fail_erase = nullptr;
    b.nand->hold_start = nullptr;
    b.nand->tear_page = nullptr;
    b.ddr->on_write = nullptr;
  }

  Bench& b;
  PowerGeometry g;

  // versions of each lba from the durable one on
  struct Version {
    uint64_t index, token;  // acceptance order, token 0 for a deallocate
  };
  struct Lba {
    std::vector<Version> versions{{0, 0}};
    size_t durable = 0;
  };
  std::unordered_map<uint32_t, Lba> lbas;
  std::unordered_map<uint64_t, uint32_t> token_lba;
  std::unordered_set<uint64_t> programmed;
  std::vector<std::pair<uint32_t, uint64_t>> finished;
  std::map<uint64_t, std::vector<std::pair<uint32_t, uint64_t>>> flush_covers;
  std::set<uint32_t> excused;  // lbas whose slot was made unreadable on purpose

  // verification sweep
  std::set<uint64_t> sweep_ids;
  std::unordered_map<uint32_t, uint32_t> read_ppa;  // host read handle: slot read

  // relocation copies programmed since the last cut, so that a sweep read of the source that
  // raced with the copy's commit is followed to the copy
  std::map<uint64_t, std::vector<std::pair<uint64_t, uint32_t>>> copy_sources;  // job: (token, source)
  std::map<std::pair<uint64_t, uint32_t>, uint32_t> moved;                       // (token, source): copy

  // metadata seen on nand
  std::map<unsigned, std::vector<std::pair<uint32_t, uint32_t>>> meta_pages;  // superblock: (generation, page)
  std::map<uint32_t, std::pair<uint32_t, uint32_t>> checkpoints;               // segment: (J, location)
  uint32_t round_first = 0, live_j = 0;  // J of the newest segment 0 copy, and the oldest live J
  bool round_open = false;               // a segment 0 copy is durable and its round is not
  uint64_t remap_snapshots = 0;                                                // replayed block-remap snapshot pairs
  std::vector<uint64_t> remap_records;                                         // replayed grown bad and retired records
  uint32_t newest_generation = 0;
  std::set<std::pair<uint32_t, uint32_t>> programmed_pages;                   // (generation, page) sent to NAND
  std::set<unsigned> erase_reported;

  // Journal pages of the newest generation that reached NAND, by page number. Rebuild replays
  // from J to the first missing number, so a page counts, and its records are taken, only once
  // every page below it has landed too (the replayed prefix).
  struct PageHeader {
    uint32_t generation, number;
    uint64_t slow;
    std::set<unsigned> scan;
  };
  struct Page {
    PageHeader header;
    std::vector<uint64_t> records;
    bool before_enable;
  };
  std::map<uint32_t, Page> landed_pages;
  uint32_t replay_end = 0, replay_end_at_rebuild = ~0u;
  unsigned generation_starts = 0;

  // host superblocks named by a replayed journal page, the highest host sequence number sent to
  // each, and the header of the last replayed page
  std::map<unsigned, std::pair<uint32_t, uint32_t>> host_open;
  std::map<unsigned, uint64_t> host_max_seq;
  std::unique_ptr<PageHeader> last_page;

  // Deallocates of each lba accepted since ENABLE, and their records seen in programmed journal
  // pages. Deallocates of one lba commit in acceptance order and append their records as they
  // commit, and rebuild's own records are durable before ENABLE, so the k-th record names the
  // k-th deallocate, or an earlier one if some deallocate wrote no record, which only widens what
  // may be read.
  std::unordered_map<uint32_t, std::vector<uint64_t>> deallocates;
  std::unordered_map<uint32_t, size_t> deallocate_records;

  void enabled() {
    deallocates.clear();
    deallocate_records.clear();
  }

  // phase bookkeeping of the directed cases, reported at the end
  unsigned hits = 0, misses = 0;
  void phase(bool hit) {
    ++(hit ? hits : misses);
    b.note("cut %llu %s the phase of its case", (unsigned long long)cuts, hit ? "reached" : "missed");
  }
  void require_hits(const char* name, unsigned wanted, const char* phase) {
    if (hits < wanted)
      b.error("%s reached its phase (%s) in %u of %u rounds, %u cuts missed it", name, phase, hits, wanted, misses);
  }

  // cut control
  uint64_t cut_at = 0, last_flush_final = 0;
  bool armed = false, in_rebuild = false;
  std::function<void(const Nand::Job&)> accept_hook, start_hook, complete_hook;
  std::function<void(uint64_t)> write_hook;
  std::function<void()> on_rebuild_start;
  std::set<uint64_t> rebuild_programs;  // journal programs of rebuild's records not yet complete

  // highest sequence number of a host data slot that landed, which numbers after rebuild pass
  uint64_t seq_floor = 0;
  unsigned reused = 0;

  // results
  uint64_t cuts = 0, rebuilds = 0, cuts_in_rebuild = 0, checked = 0, lost = 0, stale = 0, foreign = 0;
  uint64_t scan_misses = 0, running_since = 0;
  unsigned above_slow = 0;  // host superblocks at the last cut with numbers at or above the page's S_low
  std::set<uint32_t> scan_skips;  // pages named by LOG_SCAN_SKIP entries
  uint64_t journal_slots_at_cut = 0, torn_at_cut = 0;
  uint64_t journal_slots = 0, checkpoint_slots = 0, checkpoint_records = 0, metadata_erases = 0;
  uint64_t max_rebuild_cycles = 0, loss_modes[4] = {0, 0, 0, 0};

  void arm_in(uint64_t delay) {
    if (!armed || cut_at) return;
    cut_at = b.cycle + std::max<uint64_t>(delay, 1);
  }

  // setup

  void configure() {
    Config& cfg = b.cfg;
    cfg.channels = g.channels;
    cfg.dies = g.dies;
    cfg.pages = g.pages;
    cfg.superblocks = g.superblocks;
    cfg.spares = 2;
    cfg.max_lba = g.max_lba;
    cfg.gc_start = g.gc_start;
    cfg.reserve = g.reserve;
    cfg.pad_idle = g.pad_idle;
    cfg.t_read = g.t_read;
    cfg.t_program = g.t_program;
    cfg.t_erase = g.t_erase;
    auto plane = [](unsigned channel, unsigned die, unsigned p) { return 4 * (channel * 8 + die) + p; };
    cfg.factory_bad = {{plane(0, 1, 2), 5}, {plane(1, 0, 0), 3}};
    cfg.build_remap();
    cfg.layout();
  }

  void bring_up() {
    configure();
    lbas.clear();
    finished.clear();
    flush_covers.clear();
    meta_pages.clear();
    checkpoints.clear();
    round_first = 0;
    live_j = 0;
    round_open = false;
    host_open.clear();
    host_max_seq.clear();
    last_page.reset();
    landed_pages.clear();
    replay_end = 0;
    replay_end_at_rebuild = ~0u;
    generation_starts = 0;
    seq_floor = 0;
    newest_generation = 0;
    programmed_pages.clear();
    erase_reported.clear();
    b.bring_up();
    enabled();
    write_settings();
    running_since = b.cycle;
    b.note("geometry: %u channels, %u dies, %u pages, %u superblocks, max_lba %u, GC_START %u, RESERVE %u, "
           "CKPT_INTERVAL %u",
           g.channels, g.dies, g.pages, g.superblocks, g.max_lba, g.gc_start, g.reserve, g.ckpt_interval);
  }

  void write_settings() {
    unsigned resp = b.regs->write(reg::CKPT_INTERVAL, g.ckpt_interval);
    if (resp != 0 || b.regs->read(reg::CKPT_INTERVAL) != g.ckpt_interval)
      b.error("CKPT_INTERVAL write of %u answered %u or did not take", g.ckpt_interval, resp);
  }

  // hooks

  void install() {
    b.each_cycle = [this] {
      if (cut_at && b.cycle >= cut_at) {
        cut_at = 0;
        throw PowerCut{};
      }
    };
    b.host->on_accept = [this](const Command& c) { accepted(c); };
    b.model->on_final = [this](const Model::Cmd& c) { final(c); };
    b.nand->on_accept = [this](const Nand::Job& job) {
      job_accepted(job);
      if (accept_hook) accept_hook(job);
    };
    b.nand->on_start = [this](const Nand::Job& job) {
      job_started(job);
      if (start_hook) start_hook(job);
    };
    b.nand->on_complete = [this](const Nand::Job& job) {
      job_completed(job);
      if (complete_hook) complete_hook(job);
    };
    b.nand->on_landed = [this](const Nand::Job& job, size_t op) { landed(job, op); };
    b.ddr->on_write = [this](uint64_t addr) {
      if (write_hook) write_hook(addr);
    };
  }

  void accepted(const Command& c) {
    auto it = b.model->cmds.find(c.id);
    if (it == b.model->cmds.end() || it->second->reject) return;
    const Model::Cmd& cmd = *it->second;
    switch (c.opcode) {
      case OPC_WRITE:
        for (uint32_t i = 0; i < c.count; ++i) {
          token_lba[cmd.tokens[i]] = c.lba + i;
          lbas[c.lba + i].versions.push_back({cmd.accept_index, cmd.tokens[i]});
        }
        break;
      case OPC_DEALLOCATE:
        for (uint32_t i = 0; i < c.count; ++i) {
          lbas[c.lba + i].versions.push_back({cmd.accept_index, 0});
          deallocates[c.lba + i].push_back(cmd.accept_index);
        }
        break;
      case OPC_FLUSH:
        flush_covers[c.id] = finished;
        break;
    }
  }

  void make_durable(uint32_t lba, uint64_t index) {
    Lba& l = lbas[lba];
    for (size_t p = l.versions.size(); p-- > l.durable;)
      if (l.versions[p].index == index) {
        l.versions.erase(l.versions.begin(), l.versions.begin() + long(p));
        l.durable = 0;
        return;
      }
  }

  void committed_before(uint32_t lba, uint64_t index) {
    Lba& l = lbas[lba];
    for (size_t p = l.versions.size(); p-- > l.durable + 1;) {
      const Version& v = l.versions[p];
      if (v.index >= index || !v.token) continue;

      // a write dropped after its program failed never commits, so the next older one counts
      auto w = b.model->writes.find(v.token);
      if (w == b.model->writes.end()) return;
      if (!w->second.programmed) continue;
      make_durable(lba, v.index);
      return;
    }
  }

  void final(const Model::Cmd& c) {
    const Command& cmd = c.command;
    switch (cmd.opcode) {
      case OPC_WRITE:
        for (uint32_t i = 0; i < cmd.count; ++i) {
          if (cmd.fua) make_durable(cmd.lba + i, c.accept_index);
          else finished.push_back({cmd.lba + i, c.accept_index});
        }
        break;
      case OPC_DEALLOCATE:
        for (uint32_t i = 0; i < cmd.count; ++i) finished.push_back({cmd.lba + i, c.accept_index});
        break;
      case OPC_FLUSH: {
        last_flush_final = b.cycle;
        auto f = flush_covers.find(cmd.id);
        if (f == flush_covers.end()) break;
        for (auto& unit : f->second) make_durable(unit.first, unit.second);
        flush_covers.erase(f);
        finished.erase(std::remove_if(finished.begin(), finished.end(),
                                      [&](const std::pair<uint32_t, uint64_t>& u) {
                                        return lbas[u.first].versions[0].index >= u.second;
                                      }),
                       finished.end());
        break;
      }
      case OPC_READ:
        if (sweep_ids.count(cmd.id)) {
          check_sweep(cmd.id);
          break;
        }

        // The read waited for every earlier write and deallocate of its lba to commit, and a
        // committed write survives a cut. A deallocate does not until its journal page lands.
        for (uint32_t i = 0; i < cmd.count; ++i) committed_before(cmd.lba + i, c.accept_index);
        break;
    }
  }

  void job_accepted(const Nand::Job& job) {
    Host& host = *b.host;
    if (job.op == NOP_PROGRAM) {
      for (const ChOp& op : job.ops) {
        if (op.pad) continue;
        HandleInfo* h = host.handle(op.handle);
        if (h && h->use == HandleUse::HOST_WRITE) programmed.insert(h->token);
        Oob oob = Oob::from(op.oob);
        if (oob.kind == KIND_DATA && oob.stream <= STREAM_COLD) {
          uint64_t& top = host_max_seq[b.model->superblock_of(Ppa::from(op.ppa))];
          top = std::max(top, oob.seq);
          if (oob.seq <= seq_floor && reused++ < 4)
            b.error("host slot %s takes sequence number %llu after rebuild, while a host slot on NAND holds %llu",
                    Ppa::from(op.ppa).str().c_str(), (unsigned long long)oob.seq, (unsigned long long)seq_floor);
        }
        const Nand::Buffer* buffer = b.nand->buffer(op.handle);
        if (Oob::from(op.oob).stream == STREAM_RELOC && buffer)
          copy_sources[job.id].push_back({buffer->content.token, buffer->source});
        else if (Oob::from(op.oob).stream == STREAM_RELOC)
          copy_sources[job.id].push_back({0, 0});
      }
    } else if (job.op == NOP_READ) {
      HandleInfo* h = host.handle(job.ops[0].handle);
      if (h && h->use == HandleUse::HOST_READ) read_ppa[job.ops[0].handle] = job.ops[0].ppa;
    } else if (job.op == NOP_ERASE) {
      check_metadata_erase(Ppa::from(job.ops[0].ppa));
      unsigned sb = b.model->superblock_of(Ppa::from(job.ops[0].ppa));
      host_open.erase(sb);
      host_max_seq.erase(sb);
    }
  }

  // journal programs of rebuild that hold mapping deltas or deallocates, which steps 4 and 6 alone
  // write before ENABLE
  void job_started(const Nand::Job& job) {
    if (job.op != NOP_PROGRAM) return;
    for (size_t i = 0; i < job.ops.size() && i < job.source.size(); ++i) {
      const auto& bytes = job.source[i].bytes;
      if (job.ops[i].pad || Oob::from(job.ops[i].oob).kind != KIND_JOURNAL || !bytes || bytes->size() < 4096 ||
          le64(*bytes, 0) != JOURNAL_MAGIC)
        continue;
      programmed_pages.insert({uint32_t(le64(*bytes, 8) >> 32), uint32_t(le64(*bytes, 8))});
    }
    if (!in_rebuild) return;
    for (size_t i = 0; i < job.ops.size() && i < job.source.size(); ++i) {
      const auto& bytes = job.source[i].bytes;
      if (job.ops[i].pad || Oob::from(job.ops[i].oob).kind != KIND_JOURNAL || !bytes || bytes->size() < 4096) continue;
      uint64_t count = std::min<uint64_t>(le64(*bytes, 40), RECORDS_PER_PAGE);
      for (uint64_t r = 0; r < count; ++r) {
        uint64_t record = le64(*bytes, 64 + 8 * r);
        if ((record >> 60) != 15 || ((record >> 56) & 15) == 0) rebuild_programs.insert(job.id);
      }
    }
  }

  void job_completed(const Nand::Job& job) {
    if (job.op != NOP_PROGRAM) return;
    rebuild_programs.erase(job.id);
    auto copies = copy_sources.find(job.id);
    if (copies == copy_sources.end()) return;
    size_t k = 0;
    for (const ChOp& op : job.ops) {
      if (op.pad || Oob::from(op.oob).stream != STREAM_RELOC || k >= copies->second.size()) continue;
      auto copy = copies->second[k++];
      bool failed = job.cpl.status == CST_PROGRAM_FAIL && ((job.cpl.plane_mask >> Ppa::from(op.ppa).plane) & 1);
      if (copy.first && !failed && job.cpl.status != CST_UNCORRECTABLE) moved[copy] = op.ppa;
    }
    copy_sources.erase(copies);
  }

  // a metadata slot written whole on NAND, by a completed or a torn program
  void landed(const Nand::Job& job, size_t i) {
    const ChOp& op = job.ops[i];
    if (op.pad) return;
    Ppa p = Ppa::from(op.ppa);
    Oob o = Oob::from(op.oob);
    if (o.kind == KIND_CHECKPOINT) ++checkpoint_slots;
    if (o.kind != KIND_JOURNAL) return;
    ++journal_slots;
    const auto& bytes = i < job.source.size() ? job.source[i].bytes : nullptr;
    if (!bytes || bytes->size() < 4096 || le64(*bytes, 0) != JOURNAL_MAGIC) {
      b.error("journal slot %s programmed without the journal page magic", p.str().c_str());
      return;
    }
    uint32_t number = uint32_t(le64(*bytes, 8)), generation = uint32_t(le64(*bytes, 8) >> 32);
    if (generation < newest_generation) {
      b.error("journal page %u of generation %u written at %s after generation %u started", number, generation,
              p.str().c_str(), newest_generation);
      return;
    }
    if (generation > newest_generation || (!generation_starts && landed_pages.empty() && !replay_end)) {
      // A new generation starts at the first page number missing at rebuild. Pages of older
      // generations from there on are dead for replay, and every page below was replayed.
      // After a block reset, programs of the old epoch can still land while rebuild reads.
      // A torn program can leave the first pages of a generation unreadable and still land a later
      // one, so the start is taken below this page across every page of the generation that was
      // programmed.
      uint32_t lowest = std::min(replay_end, replay_end_at_rebuild);
      uint32_t start = number;
      while (start > lowest && programmed_pages.count({generation, start - 1})) --start;
      if (generation > newest_generation && (start < lowest || start > replay_end))
        b.error("generation %u starts at journal page %u, but the pages on NAND run without a gap from page %u to page %u",
                generation, start, lowest, replay_end ? replay_end - 1 : 0);
      replay_end_at_rebuild = ~0u;
      newest_generation = generation;
      ++generation_starts;
      for (auto& kv : meta_pages)
        kv.second.erase(std::remove_if(kv.second.begin(), kv.second.end(),
                                       [&](const std::pair<uint32_t, uint32_t>& page) {
                                         return page.first < generation && page.second >= start;
                                       }),
                        kv.second.end());
      for (auto it = programmed_pages.begin(); it != programmed_pages.end() && it->first < generation;)
        it = programmed_pages.erase(it);
      landed_pages.clear();
      replay_end = start;
    }
    meta_pages[b.model->superblock_of(p)].push_back({generation, number});

    // a page placed again after a metadata program failure can land twice
    if (number < replay_end || landed_pages.count(number)) return;
    Page page{{generation, number, le64(*bytes, 24), {}}, {}, in_rebuild};
    for (unsigned place = 0; place < 8; ++place) {
      unsigned entry = unsigned(le64(*bytes, 48 + 8 * (place / 4)) >> (16 * (place % 4))) & 0xFFFF;
      if (entry & 0x8000) page.header.scan.insert(entry & 0x3FF);
    }
    uint64_t count = std::min<uint64_t>(le64(*bytes, 40), RECORDS_PER_PAGE);
    for (uint64_t r = 0; r < count; ++r) page.records.push_back(le64(*bytes, 64 + 8 * r));
    landed_pages[number] = page;
    while (landed_pages.count(replay_end)) {
      replayed(landed_pages[replay_end]);
      landed_pages.erase(replay_end++);
    }
  }

  // records of a page that joins the replayed prefix
  void replayed(const Page& page) {
    last_page.reset(new PageHeader(page.header));
    const auto& records = page.records;
    for (size_t r = 0; r < records.size(); ++r) {
      uint64_t record = records[r];
      if ((record >> 60) != 15) continue;
      unsigned type = unsigned(record >> 56) & 15;
      if (type == 1 && ((record >> 44) & 3) <= STREAM_COLD)
        host_open[unsigned(record >> 46) & 0x3FF] = {page.header.generation, page.header.number};
      if (type == 7) {
        uint64_t location = r + 1 < records.size() ? records[r + 1] : 0;
        if ((location >> 60) != 15 || ((location >> 56) & 15) != 8) {
          b.error("checkpoint done record in journal page %u not followed by its location record", page.header.number);
          continue;
        }
        checkpoints[uint32_t(record >> 32) & 0xFFFF] = {uint32_t(record), uint32_t(location)};
        if (((record >> 32) & 0xFFFF) == 0) {
          round_first = uint32_t(record);
          round_open = true;
        }
        if (((record >> 32) & 0xFFFF) == 0xFFFE) {
          live_j = round_first;
          round_open = false;
        }
        ++checkpoint_records;
        remap_snapshots += ((record >> 32) & 0xFFFF) == 0xFFFE;
      }
      if (type == 4 || type == 5) remap_records.push_back(record);
      if (type != 0 || page.before_enable) continue;
      uint32_t lba = uint32_t(record);
      size_t k = deallocate_records[lba]++;
      auto& accepted = deallocates[lba];
      if (k < accepted.size())
        make_durable(lba, accepted[k]);
      else
        b.error("journal page %u holds deallocate record %zu of lba %u, which had %zu deallocates since ENABLE",
                page.header.number, k + 1, lba, accepted.size());
    }
  }

  // DR-01: a metadata superblock is erased only when every page it holds is below the oldest
  // start page J of the newest durable copies, and it holds none of those copies. Segments whose
  // copy was never seen make the bound here looser than the block's, never tighter.
  void check_metadata_erase(const Ppa& ppa) {
    unsigned sb = b.model->superblock_of(ppa);
    auto it = meta_pages.find(sb);
    if (sb == 0 || it == meta_pages.end()) return;
    ++metadata_erases;
    uint32_t oldest = 0;
    if (!checkpoints.empty()) {
      oldest = 0xFFFFFFFFu;
      for (auto& kv : checkpoints) oldest = std::min(oldest, kv.second.first);
    }
    for (auto& page : it->second)
      if (page.second >= oldest && erase_reported.insert(sb).second) {
        b.error("ERASE of %s: metadata superblock %u holds journal page %u of generation %u, at or above the "
                "oldest live checkpoint start page %u",
                ppa.str().c_str(), sb, page.second, page.first, oldest);
        break;
      }
    for (auto& kv : checkpoints)
      if (b.model->superblock_of(Ppa::from(kv.second.second)) == sb && erase_reported.insert(sb).second)
        b.error("ERASE of %s: metadata superblock %u holds the newest checkpoint copy of segment %u", ppa.str().c_str(),
                sb, kv.first);
    meta_pages.erase(it);
  }

  // the sweep after a rebuild

  void judge(uint32_t lba, int kind, uint64_t token) {
    ++checked;
    Lba& l = lbas[lba];
    const Version& durable = l.versions[l.durable];
    bool excuse = excused.count(lba) != 0;
    char want[64] = "deallocated";
    if (durable.token) snprintf(want, sizeof want, "token 0x%llx", (unsigned long long)durable.token);
    if (kind == 2) {
      if (!excuse) {
        ++lost;
        b.error("lba %u reads MEDIA_ERROR after rebuild, its durable version is %s", lba, want);
      }
      return;
    }
    if (kind == 1) {
      auto owner = token_lba.find(token);
      if (owner == token_lba.end() || owner->second != lba) {
        ++foreign;
        if (owner == token_lba.end())
          b.error("lba %u reads token 0x%llx after rebuild, which no write carried", lba, (unsigned long long)token);
        else
          b.error("lba %u reads the data of lba %u after rebuild (token 0x%llx)", lba, owner->second,
                  (unsigned long long)token);
        return;
      }
    }
    for (size_t p = l.durable; p < l.versions.size(); ++p) {
      const Version& v = l.versions[p];
      bool allowed = p == l.durable || v.token == 0 || programmed.count(v.token);
      if (allowed && v.token == token) return;
    }
    if (excuse) return;
    if (kind == 0) {
      ++lost;
      b.error("lba %u reads DEALLOCATED after rebuild, its durable version is %s", lba, want);
    } else {
      ++stale;
      b.error("lba %u reads token 0x%llx after rebuild, older than its durable version %s", lba,
              (unsigned long long)token, want);
    }
  }

  // The model takes what the block now holds, once the reference has accepted it, since a write in
  // flight at the cut may or may not have survived.
  void check_sweep(uint64_t id) {
    auto it = b.model->cmds.find(id);
    if (it == b.model->cmds.end()) return;
    Model::Cmd& c = *it->second;
    Model& m = *b.model;
    for (uint32_t i = 0; i < c.command.count; ++i) {
      uint32_t lba = c.command.lba + i, h = uint32_t(c.command.handle) + i;
      Model::UnitExpect& u = c.units[i];
      int kind = 3;
      uint64_t token = 0;
      if (u.record == HST_DEALLOCATED) {
        kind = 0;
      } else if (u.record == 0xFF) {
        kind = 1;
        HandleInfo* info = b.host->handle(h);
        token = info ? info->token : 0;
      } else if (u.record == HST_MEDIA_ERROR) {
        kind = 2;
      }
      if (kind == 3) continue;
      judge(lba, kind, token);

      // versions accepted after the read stay
      Lba& l = lbas[lba];
      std::vector<Version> kept{{0, token}};
      for (const Version& v : l.versions)
        if (v.index > c.accept_index) kept.push_back(v);
      l.versions.swap(kept);
      l.durable = 0;
      u.kind = uint8_t(kind);
      u.token = token;
      m.history[lba].assign(1, token);
      if (kind == 1) {
        Model::WriteUnit w{};
        w.token = token;
        w.lba = lba;
        w.programmed = true;
        w.freed = true;
        w.durable = true;
        auto at = read_ppa.find(h);
        if (at == read_ppa.end()) {
          b.error("lba %u returned data after rebuild without a NAND read", lba);
        } else {
          w.ppa = at->second;
          for (unsigned hops = 0; hops < 16; ++hops) {
            auto next = moved.find({token, w.ppa});
            if (next == moved.end()) break;
            w.ppa = next->second;
          }
          m.block_tokens[Model::block_key(Ppa::from(w.ppa))].insert(token);
        }
        m.writes[token] = w;
        m.lbas[lba] = Model::LbaState{1, token};
      } else {
        m.lbas[lba] = Model::LbaState{uint8_t(kind == 2 ? 2 : 0), 0};
        if (kind == 2) m.history[lba].clear();
      }
    }
  }

  void verify(const char* where) {
    uint64_t start = b.cycle;
    armed = false;
    for (uint32_t lba = 0; lba < g.max_lba; lba += 32) {
      Command c;
      c.opcode = OPC_READ;
      c.lba = lba;
      c.count = std::min<uint32_t>(32, g.max_lba - lba);
      sweep_ids.insert(b.host->submit(c));
    }
    b.run_until([&] { return b.host->idle(); }, 4000000, "read sweep after rebuild");
    sweep_ids.clear();
    read_ppa.clear();
    excused.clear();
    b.note("cut %llu: read sweep %s took %llu cycles", (unsigned long long)cuts, where,
           (unsigned long long)(b.cycle - start));
  }

  // lbas that may read more than one version
  std::vector<uint32_t> ambiguous() {
    std::vector<uint32_t> open;
    for (auto& kv : lbas) {
      unsigned allowed = 0;
      for (size_t p = kv.second.durable; p < kv.second.versions.size(); ++p) {
        const Version& v = kv.second.versions[p];
        allowed += p == kv.second.durable || v.token == 0 || programmed.count(v.token);
      }
      if (allowed > 1) open.push_back(kv.first);
    }
    std::sort(open.begin(), open.end());
    return open;
  }

  // reads judged like the sweep, without waiting for them
  void read_lbas(const std::vector<uint32_t>& list) {
    for (uint32_t lba : list) {
      Command c;
      c.opcode = OPC_READ;
      c.lba = lba;
      c.count = 1;
      sweep_ids.insert(b.host->submit(c));
    }
  }

  // quiet-point checks: valid counts, states of superblocks with data, and the error log
  void quiet(const char* where, const std::set<unsigned>& allowed_log = {}) {
    armed = false;
    b.settle();
    b.run_until(
        [&] {
          if (!(b.regs->read(reg::STATUS) & (1u << 6))) return true;
          b.run(2000);
          return false;
        },
        4000000, "valid-count recount");
    std::map<unsigned, unsigned> valid = b.model->expected_valid();
    unsigned shown = 0;
    for (unsigned sb = 1; sb < b.cfg.superblocks; ++sb) {
      b.regs->write(reg::SB_SELECT, sb);
      b.run(10);
      uint32_t got = b.regs->read(reg::SB_VALID) & 0x1FFFF;
      uint32_t state = b.regs->read(reg::SB_STATE) & 7;
      unsigned want = valid.count(sb) ? valid[sb] : 0;
      if (got != want && shown++ < 4)
        b.error("%s: SB_VALID of superblock %u reads %u, %u mapping entries point into it", where, sb, got, want);
      if (want && (state == 0 || state > 3) && shown++ < 4)
        b.error("%s: superblock %u holds %u mapped slots but SB_STATE reads %u", where, sb, want, state);
    }
    unsigned count = b.regs->read(reg::LOG_COUNT) & 63;
    for (unsigned i = 0; i < count; ++i) {
      uint32_t h0 = b.regs->read(reg::LOG_HEAD0), h1 = b.regs->read(reg::LOG_HEAD1), h2 = b.regs->read(reg::LOG_HEAD2);
      b.regs->write(reg::LOG_POP, 1);
      unsigned code = h0 & 0xFF;

      // the rebuild scan logs every slot it skips, which torn programs leave behind
      if (code == 0x09) {
        scan_skips.insert(h2 & ~3u);
        continue;
      }
      if (!allowed_log.count(code))
        b.error("%s: error log entry code 0x%02x lba 0x%08x ppa 0x%08x", where, code, h1, h2);
    }
    b.model->expected_log.clear();
    b.model->prune();
  }

  // highest sequence number of a host data slot with a trusted OOB on NAND, by superblock
  std::map<unsigned, uint64_t> landed_host_seqs() const {
    const Config& cfg = b.cfg;
    std::map<unsigned, uint64_t> tops;
    for (unsigned sb = 1; sb < cfg.superblocks; ++sb)
      for (unsigned channel = 0; channel < cfg.channels; ++channel)
        for (unsigned die = 0; die < cfg.dies; ++die)
          for (unsigned plane = 0; plane < PLANES; ++plane) {
            unsigned block = cfg.remap[size_t(sb) * 512 + 4 * (channel * 8 + die) + plane];
            if (block == 0xFFFF) continue;
            for (unsigned page = 0; page < cfg.pages; ++page)
              for (unsigned slot = 0; slot < SLOTS_PER_PAGE; ++slot) {
                Ppa at;
                at.channel = channel;
                at.die = die;
                at.plane = plane;
                at.block = block;
                at.page = page;
                at.slot = slot;
                const Nand::Slot* s = b.nand->slot_at(at.pack());
                if (!s || s->state != 1) continue;
                Oob oob = Oob::from(s->oob);
                if (oob.crc_ok() && oob.kind == KIND_DATA && oob.stream <= STREAM_COLD)
                  tops[sb] = std::max(tops[sb], oob.seq);
              }
          }
    return tops;
  }

  uint64_t landed_host_seq() const {
    uint64_t top = 0;
    for (auto& kv : landed_host_seqs()) top = std::max(top, kv.second);
    return top;
  }

  // DR-10: at a cut, the newest programmed journal page must list in its scan set every host
  // superblock named by then that was sent a sequence number at or above the page's S_low
  void check_scan_set() {
    above_slow = 0;
    if (!last_page) return;
    const PageHeader& page = *last_page;
    for (auto& kv : host_open) {
      if (kv.second > std::make_pair(page.generation, page.number)) continue;
      auto top = host_max_seq.find(kv.first);
      if (top == host_max_seq.end() || top->second < page.slow) continue;
      ++above_slow;
      if (page.scan.count(kv.first)) continue;
      ++scan_misses;
      b.error("journal page %u of generation %u, the newest on NAND at the cut, has S_low %llu and a scan set "
              "without host superblock %u, which was sent sequence number %llu",
              page.number, page.generation, (unsigned long long)page.slow, kv.first, (unsigned long long)top->second);
    }
  }

  // power cut and the firmware sequence after it

  void cut() {
    journal_slots_at_cut = journal_slots;
    torn_at_cut = b.nand->torn_programs;
    armed = false;
    cut_at = 0;
    ++cuts;
    cuts_in_rebuild += in_rebuild;
    b.host->queue.clear();
    finished.clear();
    flush_covers.clear();
    sweep_ids.clear();
    read_ppa.clear();
    copy_sources.clear();
    moved.clear();
    rebuild_programs.clear();

    // Journal pages that the cut tears whole still hold records of this run, of host deallocates
    // since ENABLE or of the rebuild that was cut, so both are cleared only once they have landed.
    b.power_cut(unsigned(b.range(2, 12)));
    in_rebuild = false;
    enabled();
    check_scan_set();

    // Numbers that the cut left in no trusted slot are given again after the rebuild, so from here
    // on a superblock counts with the host slots it holds on NAND and those sent after the cut.
    host_max_seq = landed_host_seqs();
    seq_floor = std::max(seq_floor, landed_host_seq());
    ++loss_modes[b.ddr->last_loss & 3];
  }

  // a reset of the block alone, which rebuild treats as a power cut while NAND and DRAM go on
  void reset_cut(unsigned cycles = 6) {
    armed = false;
    cut_at = 0;
    ++cuts;
    in_rebuild = false;
    b.host->queue.clear();
    finished.clear();
    flush_covers.clear();
    sweep_ids.clear();
    read_ppa.clear();
    copy_sources.clear();
    moved.clear();
    rebuild_programs.clear();

    // programs of the old epoch land after the reset too, so the deallocates stay until ENABLE
    b.reset_block(cycles);
    check_scan_set();
  }

  template <typename F>
  bool until_cut(F f) {
    try {
      f();
    } catch (const PowerCut&) {
      cut();
      return true;
    }
    return false;
  }

  void rebuild() {
    Config& cfg = b.cfg;
    cfg.epoch = cfg.epoch % 15 + 1;
    b.setup_registers();
    write_settings();
    b.state_hint = ST_REBUILDING;
    in_rebuild = true;
    ++rebuilds;
    replay_end_at_rebuild = std::min(replay_end_at_rebuild, replay_end);
    uint64_t start = b.cycle;
    unsigned resp = b.regs->write(reg::CONTROL, 1u << 2);
    if (resp != 0) b.error("REBUILD start answered %u", resp);
    if (on_rebuild_start) on_rebuild_start();
    uint32_t status = 0;
    b.run_until(
        [&] {
          if (b.regs->busy()) return false;
          status = b.regs->read(reg::STATUS);
          unsigned state = status & 7;
          if (state == ST_READY) return true;
          if (state == ST_FAILED) {
            b.error("REBUILD ended in the failed state, STATUS 0x%x", status);
            throw TestAbort{"rebuild failed"};
          }
          if (state != ST_REBUILDING) b.error("STATUS 0x%x during REBUILD", status);
          b.run(100);
          return false;
        },
        6000000, "REBUILD");
    in_rebuild = false;
    max_rebuild_cycles = std::max(max_rebuild_cycles, b.cycle - start);

    // every record of rebuild is durable before ENABLE can be given
    if (!rebuild_programs.empty())
      b.error("REBUILD reached the ready state with %zu journal programs of its records outstanding",
              rebuild_programs.size());
    if (!(status & (1u << 4))) b.error("STATUS 0x%x after REBUILD without rebuild done", status);
    uint32_t irq = b.regs->read(reg::IRQ_STATUS);
    if (!(irq & 4)) b.error("IRQ_STATUS 0x%x after REBUILD, rebuild done bit not set", irq);
    b.regs->write(reg::IRQ_STATUS, 4);
    b.state_hint = ST_RUNNING;
    enabled();
    resp = b.regs->write(reg::CONTROL, 1);
    if (resp != 0) b.error("ENABLE after REBUILD answered %u", resp);
    status = b.regs->read(reg::STATUS);
    if ((status & 7) != ST_RUNNING) b.error("STATUS 0x%x after ENABLE, expected running", status);
  }

  // rebuild until one completes without a cut, then read every lba
  void recover(const char* where) {
    while (until_cut([&] { rebuild(); })) {
    }
    verify(where);
  }

  // host traffic

  void submit(unsigned opcode, uint32_t lba, uint32_t count, bool fua = false) {
    Command c;
    c.opcode = opcode;
    c.lba = lba;
    c.count = count;
    c.fua = fua;
    b.host->submit(c);
  }

  void random_command(const Mix& mix) {
    double r = double(b.rng() % 10000) / 10000.0;
    uint32_t span = b.chance(0.5) ? std::min(mix.hot, g.max_lba) : g.max_lba;
    if (r < mix.write) {
      uint32_t count = uint32_t(b.range(1, 8));
      submit(OPC_WRITE, uint32_t(b.range(0, span - count)), count, b.chance(mix.fua));
    } else if (r < mix.write + mix.dealloc) {
      uint32_t count = uint32_t(b.range(1, 4));
      submit(OPC_DEALLOCATE, uint32_t(b.range(0, span - count)), count);
    } else if (r < mix.write + mix.dealloc + mix.read) {
      uint32_t count = uint32_t(b.range(1, 16));
      submit(OPC_READ, uint32_t(b.range(0, span - count)), count);
    } else if (r < mix.write + mix.dealloc + mix.read + mix.flush) {
      submit(OPC_FLUSH, 0, 0);
    }
  }

  // traffic until done() or the limit, which fails the case
  void traffic(const Mix& mix, const std::function<bool()>& done, uint64_t limit, const char* what) {
    uint64_t start = b.cycle;
    while (!done || !done()) {
      // every superblock opened needs a durable journal page, so traffic without one is stuck
      if (!journal_slots && b.cycle > running_since + JOURNAL_WAIT) {
        b.error("no journal page reached NAND within %u cycles of traffic", JOURNAL_WAIT);
        throw TestAbort{"no journal"};
      }
      if (b.cycle - start > limit) {
        if (!done) return;
        b.error("watchdog: %s did not happen within %llu cycles of traffic", what, (unsigned long long)limit);
        b.note("NAND activity: %s", b.nand->activity().c_str());
        throw TestAbort{std::string("watchdog: ") + what};
      }
      if (b.host->queue.size() + b.host->in_flight() < mix.depth) random_command(mix);
      b.step();
    }
  }

  void report(const char* name) {
    printf("%s: %llu power cuts (%llu during rebuild), %llu rebuilds, longest %llu cycles, %llu lba reads checked: "
           "%llu lost, %llu stale, %llu foreign, %llu scan sets short\n",
           name, (unsigned long long)cuts, (unsigned long long)cuts_in_rebuild, (unsigned long long)rebuilds,
           (unsigned long long)max_rebuild_cycles, (unsigned long long)checked, (unsigned long long)lost,
           (unsigned long long)stale, (unsigned long long)foreign, (unsigned long long)scan_misses);
    printf("%s: torn %llu programs (%llu pages written) and %llu erases, dram lost as noise %llu, ones %llu, "
           "zeros %llu, poison %llu; %llu journal and %llu checkpoint slots, %llu checkpoint records, %llu metadata "
           "erases\n",
           name, (unsigned long long)b.nand->torn_programs, (unsigned long long)b.nand->torn_pages_written,
           (unsigned long long)b.nand->torn_erases, (unsigned long long)loss_modes[0],
           (unsigned long long)loss_modes[1], (unsigned long long)loss_modes[2], (unsigned long long)loss_modes[3],
           (unsigned long long)journal_slots, (unsigned long long)checkpoint_slots,
           (unsigned long long)checkpoint_records, (unsigned long long)metadata_erases);
    fflush(stdout);
  }
};

bool host_program(const Nand::Job& job) {
  if (job.op != NOP_PROGRAM) return false;
  unsigned stream = Oob::from(job.ops[0].oob).stream;
  return stream == STREAM_HOT || stream == STREAM_COLD;
}

unsigned slots_of_kind(const Nand::Job& job, unsigned kind) {
  unsigned n = 0;
  if (job.op != NOP_PROGRAM) return 0;
  for (const ChOp& op : job.ops) n += !op.pad && Oob::from(op.oob).kind == kind;
  return n;
}

bool holds_checkpoint_record(const Nand::Job& job) {
  for (size_t i = 0; i < job.ops.size() && i < job.source.size(); ++i) {
    if (Oob::from(job.ops[i].oob).kind != KIND_JOURNAL || !job.source[i].bytes) continue;
    const auto& bytes = *job.source[i].bytes;
    uint64_t count = std::min<uint64_t>(le64(bytes, 40), RECORDS_PER_PAGE);
    for (uint64_t r = 0; r < count; ++r) {
      uint64_t record = le64(bytes, 64 + 8 * r);
      if ((record >> 60) == 15 && ((record >> 56) & 15) == 7) return true;
    }
  }
  return false;
}

// checkpoint slots programmed straight from the mapping table, which snapshots are not
unsigned table_pages(Bench& b, const Nand::Job& job) {
  const Config& cfg = b.cfg;
  unsigned n = 0;
  if (job.op != NOP_PROGRAM) return 0;
  for (const ChOp& op : job.ops) {
    uint32_t page = op.handle - cfg.region_handle_base;
    n += !op.pad && Oob::from(op.oob).kind == KIND_CHECKPOINT && page >= cfg.table_page &&
         page < cfg.table_page + (cfg.max_lba + 1023) / 1024;
  }
  return n;
}

bool in_table(Bench& b, uint64_t addr) {
  uint64_t start = b.cfg.region_base + 4096ull * b.cfg.table_page;
  return addr >= start && addr < start + 4ull * b.cfg.max_lba;
}

// targets

// 200 power cuts at seeded random cycles under mixed traffic with the collector and checkpoints
// running. One cut in eight lands inside the rebuild that follows the previous one. A run can be
// split into parts of fewer cuts (+cuts), each with its own seed.
//
// Erases are short and rare against programs, so a cut at a random cycle seldom tears one. One
// traffic cut in eight is therefore aimed at an erase and one in eight at a program: after the
// usual random delay, the first such job to start in the array is cut at a random cycle before it
// ends, and a cut at a random cycle follows when none starts within the window.
void test_power_cuts(Bench& b) {
  PowerGeometry g;
  g.max_lba = 1024;
  Power p(b, g);
  p.bring_up();
  b.host->p_cpl_ready = 0.8;
  b.ddr->jitter = 40;
  b.ddr->p_arready = 0.9;
  b.ddr->p_wready = 0.9;
  b.nand->p_op_ready = 0.8;
  Mix mix;
  const unsigned total = b.cfg.cuts ? b.cfg.cuts : 200;
  unsigned sweeps = 0;

  // simulated cycles by phase, for the run time of the drive
  uint64_t bring_up_cycles = b.cycle, traffic_cycles = 0, rebuild_cycles = 0, sweep_cycles = 0, quiet_cycles = 0;
  uint64_t mark = b.cycle;
  auto charge = [&](uint64_t& phase) {
    phase += b.cycle - mark;
    mark = b.cycle;
  };

  // aimed cuts
  constexpr uint64_t AIM_WINDOW = 100000;
  unsigned aim_op = ~0u;
  uint64_t aim_from = 0;
  unsigned aimed[2] = {0, 0}, missed[2] = {0, 0};
  p.start_hook = [&](const Nand::Job& job) {
    if (job.op != aim_op || b.cycle < aim_from) return;
    unsigned length = job.op == NOP_ERASE ? b.cfg.t_erase : b.cfg.t_program;
    p.cut_at = b.cycle + b.range(1, length - 1);
    ++aimed[job.op == NOP_ERASE];
    aim_op = ~0u;
  };

  while (p.cuts < total) {
    p.armed = true;
    uint64_t delay = b.range(200, 15000);
    uint64_t pick = b.range(0, 7);
    aim_op = pick == 0 ? NOP_ERASE : pick == 1 ? NOP_PROGRAM : ~0u;
    aim_from = b.cycle + delay;
    p.cut_at = aim_op == ~0u ? aim_from : aim_from + AIM_WINDOW + b.range(200, 15000);
    bool cut = p.until_cut([&] { p.traffic(mix, nullptr, ~0ull, "traffic"); });
    charge(traffic_cycles);
    if (aim_op != ~0u) ++missed[aim_op == NOP_ERASE];
    aim_op = ~0u;
    if (!cut) continue;
    for (;;) {
      p.armed = p.cuts < total && b.chance(0.125);
      if (p.armed) p.cut_at = b.cycle + b.range(50, 20000);
      cut = p.until_cut([&] { p.rebuild(); });
      charge(rebuild_cycles);
      if (!cut) break;
    }
    p.cut_at = 0;
    p.verify("after a random cut");
    charge(sweep_cycles);
    if (++sweeps % 25 == 0) p.quiet("after a random cut");
    charge(quiet_cycles);
  }
  p.start_hook = nullptr;
  p.quiet("after the last cut");
  charge(quiet_cycles);
  p.report("power_cuts");
  printf("power_cuts: cycles by phase: bring-up %llu, traffic %llu, rebuild %llu, read sweeps %llu, quiet points %llu\n",
         (unsigned long long)bring_up_cycles, (unsigned long long)traffic_cycles, (unsigned long long)rebuild_cycles,
         (unsigned long long)sweep_cycles, (unsigned long long)quiet_cycles);
  printf("power_cuts: aimed cuts placed in %u erases and %u programs, %u and %u found none in their window\n",
         aimed[1], aimed[0], missed[1], missed[0]);
  if (p.checkpoint_records == 0) b.error("no checkpoint record reached NAND in %llu cuts", (unsigned long long)p.cuts);
  if (p.cuts_in_rebuild == 0) b.error("none of %llu cuts landed during a rebuild", (unsigned long long)p.cuts);
  if (b.nand->torn_programs == 0 || b.nand->torn_erases == 0)
    b.error("%llu cuts tore %llu programs and %llu erases, both must be torn", (unsigned long long)p.cuts,
            (unsigned long long)b.nand->torn_programs, (unsigned long long)b.nand->torn_erases);
  for (unsigned mode = 0; mode < 4; ++mode)
    if (!p.loss_modes[mode]) b.error("no cut left DRAM in loss pattern %u", mode);
}

// checkpoint phases

enum class CkptPhase { START, WALK, PAGES, RECORD };

void checkpoint_case(Bench& b, CkptPhase phase, const char* name, const char* what) {
  PowerGeometry g;
  Power p(b, g);
  p.bring_up();
  Mix mix;
  mix.flush = 0.1;
  const unsigned rounds = 4;
  uint64_t journal_accepted = 0;
  for (unsigned attempt = 0; p.hits < rounds && attempt < 3 * rounds; ++attempt) {
    bool crossed = false, armed_here = false, copy_done = false;
    uint64_t records = p.checkpoint_records, slots_at_arm = 0;
    p.armed = true;
    auto arm = [&](uint64_t delay) {
      if (p.cut_at || !p.armed) return;
      p.arm_in(delay);
      armed_here = true;
      slots_at_arm = p.journal_slots;
    };
    p.accept_hook = [&](const Nand::Job& job) {
      unsigned pages = slots_of_kind(job, KIND_JOURNAL);
      if (!pages) return;
      uint64_t before = journal_accepted;
      journal_accepted += pages;
      if (before / g.ckpt_interval != journal_accepted / g.ckpt_interval) crossed = true;
    };
    p.complete_hook = [&](const Nand::Job& job) {
      if (phase == CkptPhase::START && crossed && slots_of_kind(job, KIND_JOURNAL)) arm(b.range(0, g.t_program));
      if (crossed && p.checkpoint_records > records) copy_done = true;
    };
    p.write_hook = [&](uint64_t addr) {
      if (phase == CkptPhase::WALK && crossed && in_table(b, addr)) arm(b.range(0, 300));
    };
    p.start_hook = [&](const Nand::Job& job) {
      if (phase == CkptPhase::PAGES && table_pages(b, job)) arm(b.range(1, g.t_program - 1));
      if (phase == CkptPhase::RECORD && holds_checkpoint_record(job)) arm(b.range(1, g.t_program - 1));
    };
    p.until_cut([&] { p.traffic(mix, [] { return false; }, 1000000, what); });
    p.accept_hook = nullptr;
    p.complete_hook = nullptr;
    p.write_hook = nullptr;
    p.start_hook = nullptr;

    // A cut before J is durable sees no journal page land after the arming program. A cut in
    // the walk comes before the copy's records. A cut of a program tears it.
    bool hit = armed_here;
    if (phase == CkptPhase::START) hit &= p.journal_slots_at_cut == slots_at_arm;
    if (phase == CkptPhase::WALK) hit &= !copy_done;
    if (phase == CkptPhase::PAGES || phase == CkptPhase::RECORD) hit &= b.nand->torn_programs > p.torn_at_cut;
    p.phase(hit);
    p.recover(name);
    p.quiet(name);
  }

  // The record case tears every program of a page holding a checkpoint record while it is armed,
  // so a record can land only between its cuts. It ends with traffic until one is durable.
  if (!p.checkpoint_records) {
    p.armed = false;
    p.cut_at = 0;
    p.traffic(mix, [&] { return p.checkpoint_records > 0; }, 1000000, "a durable checkpoint record");
    p.quiet(name);
  }
  p.report(name);
  p.require_hits(name, rounds, what);
  if (!p.checkpoint_records) b.error("%s: no checkpoint record reached NAND", name);
}

void test_power_ckpt_start(Bench& b) {
  checkpoint_case(b, CkptPhase::START, "power_ckpt_start", "a cut after a checkpoint start, before J is durable");
}
void test_power_ckpt_walk(Bench& b) {
  checkpoint_case(b, CkptPhase::WALK, "power_ckpt_walk", "a cut during a checkpoint's clean walk");
}
void test_power_ckpt_pages(Bench& b) {
  checkpoint_case(b, CkptPhase::PAGES, "power_ckpt_pages", "a cut tearing a program of table pages");
}
void test_power_ckpt_record(Bench& b) {
  checkpoint_case(b, CkptPhase::RECORD, "power_ckpt_record", "a cut tearing the program of a checkpoint record");
}

// SR-1: a cut while rebuild's first journal program is in the array or just after it, a second
// rebuild, then a FLUSH right after ENABLE and a cut within 50 cycles of its completion
void test_power_second_cut(Bench& b) {
  PowerGeometry g;
  Power p(b, g);
  p.bring_up();
  Mix mix;
  mix.flush = 0.12;
  const unsigned rounds = 4;
  unsigned after_enable = 0;
  for (unsigned round = 0; round < rounds; ++round) {
    // Rebuild programs a journal page only for the host slots that no durable page holds, so the
    // first cut follows a host program within less than a program time. No journal page sealed
    // after that program can be durable by then, so step 6 finds its slots.
    uint64_t ready_at = b.cycle + b.range(20000, 60000);
    p.armed = true;
    p.complete_hook = [&](const Nand::Job& job) {
      if (b.cycle < ready_at || !host_program(job) || job.cpl.status == CST_PROGRAM_FAIL) return;
      p.arm_in(b.range(1, 200));
    };
    p.until_cut([&] { p.traffic(mix, [] { return false; }, 1000000, "a host program to cut after"); });
    p.complete_hook = nullptr;

    bool in_array = round % 2 == 0, seen = false;
    p.armed = true;
    p.start_hook = [&](const Nand::Job& job) {
      if (!in_array || !p.in_rebuild || seen || !slots_of_kind(job, KIND_JOURNAL)) return;
      seen = true;
      p.arm_in(b.range(1, g.t_program - 1));
    };
    p.complete_hook = [&](const Nand::Job& job) {
      if (in_array || !p.in_rebuild || seen || !slots_of_kind(job, KIND_JOURNAL)) return;
      seen = true;
      p.arm_in(b.range(1, 200));
    };
    bool cut = p.until_cut([&] { p.rebuild(); });
    p.start_hook = nullptr;
    p.complete_hook = nullptr;
    p.armed = false;
    p.cut_at = 0;
    p.phase(cut);
    if (cut) p.rebuild();

    // reads of the lbas with more than one allowed version go with the FLUSH, and those that
    // complete before the cut pin what this rebuild recovered
    uint64_t submitted = b.cycle;
    p.submit(OPC_FLUSH, 0, 0);
    p.read_lbas(p.ambiguous());
    b.run_until([&] { return p.last_flush_final > submitted; }, 600000, "FLUSH after ENABLE");
    p.armed = true;
    p.cut_at = b.cycle + b.range(1, 50);
    after_enable += p.until_cut([&] { b.run(100); });
    p.recover("after a cut just after rebuild");
  }
  p.quiet("second cut");
  p.report("power_second_cut");
  p.require_hits("power_second_cut", rounds, "a cut at rebuild's first journal program");
  if (after_enable != rounds) b.error("power_second_cut: %u of %u cuts after the FLUSH landed", after_enable, rounds);
}

// SR-5: a metadata program torn so that a later journal page lands while an earlier one does not,
// rebuild, then a second cut after the first new journal page
void test_power_torn_meta(Bench& b) {
  PowerGeometry g;
  Power p(b, g);
  p.bring_up();
  Mix mix;
  mix.flush = 0.15;
  const unsigned rounds = 4;
  for (unsigned round = 0; round < rounds; ++round) {
    p.armed = true;

    // One journal program is held for a while, so that pages sealed meanwhile go out together
    // in the next metadata group.
    uint64_t release = 0;
    b.nand->hold_start = [&](const Nand::Job& job) {
      if (!slots_of_kind(job, KIND_JOURNAL)) return false;
      if (!release) release = b.cycle + 8 * g.t_program;
      return b.cycle < release;
    };

    // every slot of the torn program up to its first journal page is left uncorrectable and every
    // later one written
    uint64_t torn_job = ~0ull;
    size_t first_journal = 0;
    b.nand->tear_page = [&](const Nand::Job& job, size_t op) {
      if (job.id != torn_job) return unsigned(b.range(0, 3));
      return op <= first_journal ? 3u : 1u;
    };
    p.start_hook = [&](const Nand::Job& job) {
      if (slots_of_kind(job, KIND_JOURNAL) < 2 || p.cut_at) return;
      for (size_t i = 0; i < job.ops.size(); ++i)
        if (!job.ops[i].pad && Oob::from(job.ops[i].oob).kind == KIND_JOURNAL) {
          first_journal = i;
          break;
        }
      torn_job = job.id;
      p.arm_in(b.range(1, g.t_program - 1));
    };
    p.until_cut([&] { p.traffic(mix, [] { return false; }, 1000000, "a metadata program of two journal pages"); });
    b.nand->tear_page = nullptr;
    b.nand->hold_start = nullptr;
    p.start_hook = nullptr;
    bool hole = !p.landed_pages.empty();

    // rebuild, then cut once the first journal page of the new generation has landed
    unsigned starts = p.generation_starts;
    p.armed = true;
    p.complete_hook = [&](const Nand::Job& job) {
      if (slots_of_kind(job, KIND_JOURNAL) && p.generation_starts > starts) p.arm_in(b.range(1, 200));
    };
    if (!p.until_cut([&] { p.rebuild(); })) {
      // The cut left the model with no mapping, so the block's state is read back before any
      // traffic reads it.
      p.verify("after a rebuild of a torn metadata group");
      p.armed = true;
      p.until_cut([&] { p.traffic(mix, [] { return false; }, 2000000, "a journal program after rebuild"); });
    }
    p.complete_hook = nullptr;
    p.armed = false;
    p.phase(hole && p.generation_starts > starts);
    p.recover("after a torn metadata group and a second cut");
  }
  p.quiet("torn metadata");
  p.report("power_torn_meta");
  p.require_hits("power_torn_meta", rounds, "a journal page landed past a hole, then a new generation and a cut");
}

// DR-07: a metadata program fails, then traffic, a cut and rebuild
void test_power_meta_fail(Bench& b) {
  PowerGeometry g;
  Power p(b, g);
  p.bring_up();
  Mix mix;
  mix.flush = 0.12;
  for (unsigned round = 0; round < 3; ++round) {
    unsigned failed = 0;
    b.nand->fail_program = [&](const Nand::Job& job) -> unsigned {
      if (failed || !slots_of_kind(job, KIND_JOURNAL)) return 0;
      ++failed;
      for (const ChOp& op : job.ops)
        if (!op.pad && Oob::from(op.oob).kind == KIND_JOURNAL) return 1u << Ppa::from(op.ppa).plane;
      return 0;
    };
    p.traffic(mix, [&] { return failed != 0; }, 1000000, "a metadata program");
    b.nand->fail_program = nullptr;
    p.armed = true;
    p.cut_at = b.cycle + b.range(20000, 80000);
    p.until_cut([&] { p.traffic(mix, nullptr, ~0ull, "traffic"); });
    p.recover("after a metadata program failure");
    p.quiet("after a metadata program failure", {0x04});
  }
  p.report("power_meta_fail");
}

// SR-4: the first page of a host wordline that holds flushed data above it is unreadable at rebuild
void test_power_unreadable(Bench& b) {
  PowerGeometry g;
  Power p(b, g);
  p.bring_up();
  for (unsigned round = 0; round < 3; ++round) {
    // both ranges are rewritten soon after their first copies, so the hot/cold split puts the
    // rewrites in one stream, the eight ahead of the 48
    uint32_t a = 64 * round, c = 1024 + 96 * round;
    p.submit(OPC_WRITE, a, 8);
    p.submit(OPC_WRITE, c, 48);
    b.run_until([&] { return b.host->idle(); }, 600000, "first copies");
    p.submit(OPC_FLUSH, 0, 0);
    b.run_until([&] { return b.host->idle(); }, 600000, "FLUSH of the first copies");
    p.submit(OPC_WRITE, a, 8);
    p.submit(OPC_WRITE, c, 48);
    b.run_until([&] { return b.host->idle(); }, 600000, "second copies");
    p.submit(OPC_FLUSH, 0, 0);
    b.run_until([&] { return b.host->idle(); }, 600000, "FLUSH of the second copies");
    if (p.lbas[c].versions.size() != 1 || !p.lbas[c].versions[0].token)
      b.error("the FLUSH did not make lba %u durable, so the case shows nothing", c);
    uint64_t token = p.lbas[a].versions.back().token;
    auto w = b.model->writes.find(token);
    if (w == b.model->writes.end() || !w->second.programmed) {
      b.error("the rewrite of lba %u was flushed but no slot holds it", a);
      throw TestAbort{"setup"};
    }
    uint32_t ppa = w->second.ppa;
    Ppa page = Ppa::from(ppa);
    page.slot = 0;
    auto above = b.model->writes.find(p.lbas[c].versions.back().token);
    if (above == b.model->writes.end() ||
        b.model->superblock_of(Ppa::from(above->second.ppa)) != b.model->superblock_of(Ppa::from(ppa)))
      b.error("the rewrites of lba %u and lba %u landed in different superblocks, so the case shows nothing", a, c);

    // a flushed slot of the 48 must lie in the same block above the damaged page
    bool below_flushed = false;
    for (uint32_t lba = c; lba < c + 48; ++lba) {
      auto x = b.model->writes.find(p.lbas[lba].versions.back().token);
      if (x == b.model->writes.end() || !x->second.programmed) continue;
      Ppa q = Ppa::from(x->second.ppa);
      below_flushed |= q.channel == page.channel && q.die == page.die && q.plane == page.plane &&
                       q.block == page.block && q.page > page.page;
    }
    p.phase(below_flushed);
    p.armed = true;
    p.cut_at = b.cycle + b.range(1, 40);
    p.until_cut([&] { b.run(100); });

    // The page holding the first rewritten slot reads uncorrectable from now on. Every lba with
    // a slot in it may lose that copy.
    std::vector<uint32_t> damaged;
    for (uint32_t lba = a; lba < a + 8; ++lba) damaged.push_back(lba);
    for (unsigned slot = 0; slot < SLOTS_PER_PAGE; ++slot) {
      Ppa at = page;
      at.slot = slot;
      const Nand::Slot* held = b.nand->slot_at(at.pack());
      Oob oob = held ? Oob::from(held->oob) : Oob{};
      if (held && held->state == 1 && oob.crc_ok() && oob.kind == KIND_DATA && oob.lba < g.max_lba)
        damaged.push_back(oob.lba);
    }
    b.nand->damage_page(page.pack());
    for (uint32_t lba : damaged) p.excused.insert(lba);
    p.recover("after an unreadable page below flushed data");

    // the excused lbas are written again so the model knows them
    for (uint32_t lba : damaged) p.submit(OPC_WRITE, lba, 1, true);
    b.run_until([&] { return b.host->idle(); }, 600000, "rewrite of the damaged lbas");
    p.scan_skips.clear();
    p.quiet("unreadable page", {0x01, 0x06, 0x08});
    if (!p.scan_skips.count(page.pack() & ~3u) && !b.regs->read(reg::LOG_LOST))
      b.error("the rebuild scan made no LOG_SCAN_SKIP entry for the unreadable page %s", page.str().c_str());
  }
  p.report("power_unreadable");
  p.require_hits("power_unreadable", 3, "an unreadable page below a flushed slot of its block");
}

// SR-2: a cut just after the first relocation group of a newly opened relocation superblock
void test_power_reloc_open(Bench& b) {
  PowerGeometry g;
  g.gc_start = 14;
  Power p(b, g);
  p.bring_up();
  Mix mix;
  mix.read = 0.1;
  mix.dealloc = 0.02;
  mix.hot = g.max_lba;
  std::set<unsigned> opened;
  unsigned hits = 0;
  for (unsigned round = 0; round < 3; ++round) {
    p.armed = true;
    p.accept_hook = [&](const Nand::Job& job) {
      if (job.op == NOP_ERASE) opened.erase(b.model->superblock_of(Ppa::from(job.ops[0].ppa)));
    };
    p.complete_hook = [&](const Nand::Job& job) {
      if (job.op != NOP_PROGRAM || Oob::from(job.ops[0].oob).stream != STREAM_RELOC) return;
      if (opened.insert(b.model->superblock_of(Ppa::from(job.ops[0].ppa))).second && p.armed && !p.cut_at) {
        p.arm_in(b.range(1, 300));
        ++hits;
      }
    };
    if (!p.until_cut([&] { p.traffic(mix, [] { return false; }, 6000000, "a new relocation superblock"); })) break;
    p.recover("after the first relocation group");

    // the superblock comes back free or closed, and taking it again must start with an erase
    p.traffic(mix, nullptr, 200000, "traffic");
    p.quiet("relocation superblock");
  }
  p.accept_hook = nullptr;
  p.complete_hook = nullptr;
  p.report("power_reloc_open");
  p.hits = hits;
  p.require_hits("power_reloc_open", 3, "a cut after the first relocation group of a new superblock");
}

// DR-10: one die programs slowly, so host superblocks fill above S_low, then a cut
void test_power_slow_die(Bench& b) {
  PowerGeometry g;
  Power p(b, g);
  p.bring_up();
  Mix mix;
  mix.flush = 0;
  mix.fua = 0.3;
  mix.read = 0.05;
  mix.dealloc = 0.05;
  mix.hot = g.max_lba;
  mix.depth = 24;
  unsigned most = 0;
  for (unsigned round = 0; round < 3; ++round) {
    b.nand->die_program_time[8 * 1 + 1] = 40 * g.t_program;
    std::set<unsigned> host_superblocks;
    p.accept_hook = [&](const Nand::Job& job) {
      if (host_program(job)) host_superblocks.insert(b.model->superblock_of(Ppa::from(job.ops[0].ppa)));
    };
    p.traffic(mix, [&] { return host_superblocks.size() >= 9; }, 4000000, "nine host superblocks past a slow die");
    p.accept_hook = nullptr;
    p.armed = true;
    p.cut_at = b.cycle + b.range(1, 20000);
    p.until_cut([&] { p.traffic(mix, nullptr, ~0ull, "traffic"); });
    b.nand->die_program_time.clear();

    // the scan set must have held at least three host superblocks above S_low at the cut
    most = std::max(most, p.above_slow);
    p.phase(p.above_slow >= 3);
    p.recover("after a slow die");
    p.quiet("slow die");
  }
  p.report("power_slow_die");
  b.note("power_slow_die: at most %u host superblocks held numbers at or above the last journal page's S_low at a cut",
         most);
  p.require_hits("power_slow_die", 1, "three host superblocks above S_low at a cut");
}

// DR-03: deallocates empty a victim, and the cut lands between its erase and the next journal
// program
void test_power_victim_erase(Bench& b) {
  PowerGeometry g;
  g.gc_start = 14;
  Power p(b, g);
  p.bring_up();
  unsigned hits = 0;
  for (unsigned round = 0; round < 3; ++round) {
    uint32_t first = 600 * round, count = 576;
    for (uint32_t lba = first; lba < first + count; lba += 16) p.submit(OPC_WRITE, lba, 16);
    b.run_until([&] { return b.host->idle(); }, 2000000, "writes of the victim");
    p.submit(OPC_FLUSH, 0, 0);
    b.run_until([&] { return b.host->idle(); }, 2000000, "FLUSH of the victim");
    std::set<unsigned> victims;
    for (uint32_t lba = first; lba < first + count; ++lba) {
      auto w = b.model->writes.find(b.model->state(lba).token);
      if (w != b.model->writes.end() && w->second.programmed)
        victims.insert(b.model->superblock_of(Ppa::from(w->second.ppa)));
    }
    bool erased = false;
    p.armed = true;
    p.accept_hook = [&](const Nand::Job& job) {
      if (job.op == NOP_ERASE && victims.count(b.model->superblock_of(Ppa::from(job.ops[0].ppa))) && !erased) {
        erased = true;
        ++hits;
        p.arm_in(b.range(1, 2 * g.t_erase));
      }
      if (erased && slots_of_kind(job, KIND_JOURNAL) && p.cut_at > b.cycle + 1) p.cut_at = b.cycle + 1;
    };
    Mix mix;
    mix.write = 0.6;
    mix.dealloc = 0;
    mix.flush = 0.02;
    mix.hot = 1200;
    bool cut = p.until_cut([&] {
      for (uint32_t lba = first; lba < first + count; lba += 8) p.submit(OPC_DEALLOCATE, lba, 8);
      p.traffic(mix, [] { return false; }, 6000000, "the erase of a victim emptied by deallocates");
    });
    p.accept_hook = nullptr;
    if (!cut) break;
    p.recover("after a victim erase");
    p.quiet("victim erase");
  }
  p.report("power_victim_erase");
  p.hits = hits;
  p.require_hits("power_victim_erase", 3, "a cut after the erase of a victim emptied by deallocates");
}

// DR-04: checkpoints under rewrites of cached lines, and a cut after the journal is truncated
void test_power_truncation(Bench& b) {
  PowerGeometry g;
  g.pages = 6;
  g.superblocks = 40;
  Power p(b, g);
  p.bring_up();
  Mix mix;
  mix.hot = 128;
  mix.flush = 0.1;
  mix.read = 0.15;
  for (unsigned round = 0; round < 2; ++round) {
    uint64_t erases = p.metadata_erases;
    p.traffic(mix, [&] { return p.metadata_erases > erases; }, 4000000, "a truncation of the journal");
    p.armed = true;
    p.cut_at = b.cycle + b.range(1, 5000);
    p.until_cut([&] { p.traffic(mix, nullptr, ~0ull, "traffic"); });
    p.recover("after truncation");
    p.quiet("truncation");
  }
  p.report("power_truncation");
}

// A cut after the anchor record that drops a truncated metadata superblock and before its erase
// ends. The next rebuild must not hand that superblock out before it is erased again.
void test_power_truncation_cut(Bench& b) {
  PowerGeometry g;
  g.superblocks = 16;
  g.max_lba = 1024;
  g.ckpt_interval = 1;
  Power p(b, g);
  p.bring_up();
  Mix mix;
  mix.hot = g.max_lba;
  mix.flush = 0.1;
  mix.read = 0.15;
  unsigned hits = 0;
  for (unsigned round = 0; round < 3; ++round) {
    // a cut just after the first program into a newly named metadata superblock
    std::set<unsigned> known;
    for (auto& kv : p.meta_pages) known.insert(kv.first);
    unsigned target = 0xFFFF;
    p.armed = true;
    p.accept_hook = [&](const Nand::Job& job) {
      if (job.op != NOP_PROGRAM || p.cut_at || p.in_rebuild || !slots_of_kind(job, KIND_JOURNAL)) return;
      unsigned sb = b.model->superblock_of(Ppa::from(job.ops[0].ppa));
      if (sb == 0 || sb == 0xFFFF || known.count(sb)) return;
      target = sb;
      p.arm_in(b.range(1, g.t_program));
    };
    bool cut = p.until_cut([&] { p.traffic(mix, nullptr, 4000000, "a program into a new metadata superblock"); });
    p.accept_hook = nullptr;
    if (!cut) break;
    p.recover("after a cut in a new metadata superblock");

    // a cut after the anchor record that drops it, before its erase ends
    p.armed = true;
    p.accept_hook = [&](const Nand::Job& job) {
      if (job.op != NOP_ERASE || p.cut_at || p.in_rebuild) return;
      if (b.model->superblock_of(Ppa::from(job.ops[0].ppa)) != target) return;
      ++hits;
      p.cut_at = b.cycle + b.range(1, 30);
    };
    b.note("round %u: metadata superblock %u named before the first cut", round, target);
    cut = p.until_cut([&] { p.traffic(mix, nullptr, 4000000, "the truncation erase"); });
    p.accept_hook = nullptr;
    if (!cut) continue;
    p.recover("after a cut before a truncation erase");
    p.traffic(mix, nullptr, 100000, "traffic after the rebuild");
    p.quiet("truncation cut");
  }
  p.report("power_truncation_cut");
  p.hits = hits;
  p.require_hits("power_truncation_cut", 3, "a cut at the first erase of a truncated metadata superblock");
}

// Erase failures of FORMAT are repaired from the spares. Every replacement must stay in the block
// remap across the rebuilds after quiet-point cuts, and no failed block may be used again.
void test_power_format_spares(Bench& b) {
  PowerGeometry g;
  g.superblocks = 16;
  g.max_lba = 1536;
  g.ckpt_interval = 4;
  Power p(b, g);
  std::vector<std::pair<unsigned, Ppa>> failed;  // superblock and block
  b.nand->fail_erase = [&](const Nand::Job& job) {
    Ppa q = Ppa::from(job.ops[0].ppa);
    unsigned owner = b.model->superblock_of(q);
    if (failed.size() >= 5 || owner == 0 || owner == 0xFFFF || q.block >= 1024 - b.cfg.spares) return false;
    if (!b.chance(0.05)) return false;
    failed.push_back({owner, q});
    return true;
  };
  p.bring_up();
  b.nand->fail_erase = nullptr;
  if (failed.empty()) {
    b.error("no FORMAT erase failed");
    return;
  }

  auto plane_of = [](const Ppa& q) { return 4 * (q.channel * 8 + q.die) + q.plane; };
  auto remap_entry = [&](unsigned n, unsigned plane) {
    uint16_t value = 0xFFFF;
    b.ddr->read_bytes(b.cfg.region_base + 4096ull * b.cfg.remap_page + 2ull * (512ull * n + plane),
                      reinterpret_cast<uint8_t*>(&value), 2);
    return value;
  };
  std::vector<uint16_t> replaced;
  for (auto& f : failed) {
    replaced.push_back(remap_entry(f.first, plane_of(f.second)));
    b.note("FORMAT erase of %s in superblock %u failed, remap entry 0x%04x", f.second.str().c_str(), f.first,
           replaced.back());
    if (replaced.back() == f.second.block)
      b.error("superblock %u still names failed block %s", f.first, f.second.str().c_str());
  }

  // no PROGRAM or ERASE may reach a failed block again
  unsigned shown = 0;
  p.accept_hook = [&](const Nand::Job& job) {
    if (job.op != NOP_PROGRAM && job.op != NOP_ERASE) return;
    for (const ChOp& op : job.ops) {
      Ppa q = Ppa::from(op.ppa);
      for (auto& f : failed)
        if (q.channel == f.second.channel && q.die == f.second.die && q.plane == f.second.plane &&
            q.block == f.second.block && shown++ < 4)
          b.error("%s of %s, a block whose erase failed during FORMAT", job.op == NOP_PROGRAM ? "PROGRAM" : "ERASE",
                  q.str().c_str());
    }
  };

  Mix mix;
  mix.hot = g.max_lba;
  mix.read = 0.15;
  mix.flush = 0.05;
  const std::set<unsigned> format_log = {0x05};
  for (unsigned round = 0; round < 2; ++round) {
    // the first cut comes soon after the first truncation, which drops the pages that hold
    // FORMAT's records
    if (round == 0)
      p.traffic(mix, [&] { return p.metadata_erases > 0; }, 4000000, "a truncation of the journal");
    else
      p.traffic(mix, nullptr, 300000, "traffic");
    p.quiet("format spares", round == 0 ? format_log : std::set<unsigned>{});
    p.cut();
    p.recover("after a cut with FORMAT's spares in use");
    for (size_t i = 0; i < failed.size(); ++i) {
      uint16_t now = remap_entry(failed[i].first, plane_of(failed[i].second));
      if (now != replaced[i])
        b.error("after rebuild %u the remap entry of superblock %u plane %u reads 0x%04x, FORMAT wrote 0x%04x",
                round + 1, failed[i].first, plane_of(failed[i].second), now, replaced[i]);
    }
  }
  p.traffic(mix, nullptr, 300000, "traffic");
  p.quiet("format spares");
  p.accept_hook = nullptr;
  p.report("power_format_spares");
}

// DR-01: a long run with collection and checkpoint rounds, then a cut. Every metadata erase is
// checked against the durable checkpoint records.
void test_power_anchor_chain(Bench& b) {
  PowerGeometry g;
  g.pages = 6;
  g.superblocks = 40;
  g.gc_start = 10;
  Power p(b, g);
  p.bring_up();
  Mix mix;
  mix.hot = g.max_lba;
  mix.read = 0.1;
  mix.depth = 16;
  p.traffic(mix, [&] { return p.metadata_erases >= 3; }, 4000000, "three metadata superblock erases");
  p.armed = true;
  p.cut_at = b.cycle + b.range(1, 20000);
  p.until_cut([&] { p.traffic(mix, nullptr, ~0ull, "traffic"); });
  p.recover("after a long run");
  p.traffic(mix, [&] { return p.metadata_erases >= 5; }, 4000000, "two more metadata superblock erases");
  p.quiet("anchor chain");
  p.report("power_anchor_chain");
}

// DR-05: cuts just after a FLUSH completes, and at random cycles after it is accepted
void test_power_flush_edge(Bench& b) {
  PowerGeometry g;
  Power p(b, g);
  p.bring_up();
  Mix mix;
  mix.flush = 0;
  mix.depth = 12;
  for (unsigned round = 0; round < 20; ++round) {
    p.traffic(mix, nullptr, b.range(2000, 20000), "traffic");
    p.submit(OPC_FLUSH, 0, 0);
    p.armed = true;
    bool after = round % 2 == 0;
    if (after) {
      uint64_t submitted = b.cycle;
      p.until_cut([&] {
        p.traffic(mix, [&] {
          if (p.last_flush_final > submitted) p.arm_in(b.range(0, 40));
          return false;
        }, 2000000, "a FLUSH completion");
      });
    } else {
      p.cut_at = b.cycle + b.range(1, 3000);
      p.until_cut([&] { p.traffic(mix, nullptr, ~0ull, "traffic"); });
    }
    p.recover("around a FLUSH");
    if (round % 5 == 4) p.quiet("flush edge");
  }
  p.report("power_flush_edge");
}

// DR-06 and SR-3: the program of a write covered by an outstanding FLUSH fails while a later write
// of its lba waits for its program, then a cut
void test_power_drop_ring(Bench& b) {
  PowerGeometry g;
  Power p(b, g);
  p.bring_up();
  for (unsigned round = 0; round < 3; ++round) {
    uint32_t lba = 300 + round;
    p.submit(OPC_WRITE, lba, 1);
    b.run_until([&] { return b.host->idle(); }, 600000, "first write");
    uint32_t first_handle = 0, second_handle = 0;
    for (auto& kv : b.host->handles)
      if (kv.second.use == HandleUse::HOST_WRITE && p.token_lba.count(kv.second.token) &&
          kv.second.token == p.lbas[lba].versions.back().token)
        first_handle = kv.first;
    auto holds = [&](const Nand::Job& job, uint32_t handle) {
      if (job.op != NOP_PROGRAM || !handle) return false;
      for (const ChOp& op : job.ops)
        if (!op.pad && op.handle == handle) return true;
      return false;
    };
    unsigned failed = 0;
    b.nand->fail_program = [&](const Nand::Job& job) -> unsigned {
      if (failed || !holds(job, first_handle)) return 0;
      ++failed;
      for (const ChOp& op : job.ops)
        if (op.handle == first_handle) return 1u << Ppa::from(op.ppa).plane;
      return 0;
    };
    b.nand->hold_start = [&](const Nand::Job& job) { return holds(job, second_handle); };
    uint64_t accepted = b.host->accepted;
    p.submit(OPC_FLUSH, 0, 0);
    p.submit(OPC_WRITE, lba, 1);
    b.run_until([&] { return b.host->accepted >= accepted + 2; }, 100000, "second write accepted");
    for (auto& kv : b.host->handles)
      if (kv.second.use == HandleUse::HOST_WRITE && kv.second.token == p.lbas[lba].versions.back().token)
        second_handle = kv.first;
    b.run(60000);
    auto second = b.model->writes.find(p.lbas[lba].versions.back().token);
    bool held = second_handle && (second == b.model->writes.end() || !second->second.programmed);
    p.phase(failed && held);
    p.armed = true;
    p.cut_at = b.cycle + 1;
    p.until_cut([&] { b.run(10); });
    b.nand->fail_program = nullptr;
    b.nand->hold_start = nullptr;
    p.recover("after a dropped write under FLUSH");
  }
  p.quiet("dropped write", {0x04});
  p.report("power_drop_ring");
  p.require_hits("power_drop_ring", 3, "a failed first write under FLUSH with the second write still held");
}

// DR-09: queue-depth-one write, read and FLUSH after FORMAT, across superblock changes, and again
// after a rebuild, each under a cycle watchdog
void test_power_qd1(Bench& b) {
  PowerGeometry g;
  Power p(b, g);
  p.bring_up();
  std::set<unsigned> host_superblocks;
  p.accept_hook = [&](const Nand::Job& job) {
    if (host_program(job)) host_superblocks.insert(b.model->superblock_of(Ppa::from(job.ops[0].ppa)));
  };
  auto one = [&](uint32_t lba) {
    const uint64_t limit = 4 * g.pad_idle + 20 * g.t_program + 60000;
    p.submit(OPC_WRITE, lba, 1);
    b.run_until([&] { return b.host->idle(); }, limit, "queue-depth-one WRITE");
    p.submit(OPC_READ, lba, 1);
    b.run_until([&] { return b.host->idle(); }, limit, "queue-depth-one READ");
    p.submit(OPC_FLUSH, 0, 0);
    b.run_until([&] { return b.host->idle(); }, limit, "queue-depth-one FLUSH");
  };
  uint32_t lba = 0;
  while (host_superblocks.size() < 4) {
    if (lba > 200) {
      b.error("queue-depth-one writes reached only %zu host superblocks in %u writes", host_superblocks.size(), lba);
      break;
    }
    one(lba++);
  }
  p.armed = true;
  p.cut_at = b.cycle + 1;
  p.until_cut([&] { b.run(10); });
  p.recover("after queue-depth-one writes");
  for (unsigned k = 0; k < 30; ++k) one(1000 + k);
  p.accept_hook = nullptr;
  p.quiet("queue depth one");
  p.report("power_qd1");
}

// DR-08: a block reset with NAND jobs and DRAM reads in flight, whose completions and responses
// arrive under the new epoch while rebuild runs
void test_power_reset_stale(Bench& b) {
  PowerGeometry g;
  Power p(b, g);
  p.bring_up();
  Mix mix;
  const unsigned rounds = 3;
  for (unsigned round = 0; round < rounds; ++round) {
    p.traffic(mix, nullptr, b.range(20000, 60000), "traffic");
    b.run_until([&] { return b.nand->outstanding() > 0 && b.ddr->outstanding_reads() > 0; }, 200000,
                "NAND jobs and DRAM reads in flight");
    uint64_t stale_cpl = b.nand->stale_delivered, stale_axi = b.ddr->stale_delivered;
    p.reset_cut();
    p.on_rebuild_start = [&] {
      p.seq_floor = std::max(p.seq_floor, p.landed_host_seq());
      b.nand->hold_stale = false;
      b.ddr->hold_stale = false;
    };
    p.recover("after a block reset with responses of the old epoch");
    p.on_rebuild_start = nullptr;
    bool delivered = b.nand->stale_delivered > stale_cpl && b.ddr->stale_delivered > stale_axi;
    p.phase(delivered);
    p.quiet("responses of the old epoch");
  }
  p.report("power_reset_stale");
  p.require_hits("power_reset_stale", rounds, "completions and responses of the old epoch delivered during rebuild");
}

// a block reset of 1 to 3 cycles in the cycle after the DRAM controller took the address of a
// write and not its data, or the data and not the address
void test_power_reset_half_write(Bench& b) {
  PowerGeometry g;
  Power p(b, g);
  p.bring_up();
  Mix mix;
  const unsigned rounds = 6;
  for (unsigned round = 0; round < rounds; ++round) {
    bool address_first = round % 2 == 0;
    b.ddr->p_awready = address_first ? 1.0 : 0.2;
    b.ddr->p_wready = address_first ? 0.2 : 1.0;
    p.traffic(mix, nullptr, b.range(5000, 30000), "traffic");
    p.traffic(mix,
              [&] { return address_first ? b.ddr->address_without_data() : b.ddr->data_without_address(); },
              200000, address_first ? "an address taken without its data" : "data taken without its address");
    uint64_t held_over = b.ddr->held_over_writes;
    unsigned cycles = unsigned(b.range(1, 3));
    b.note("round %u: block reset of %u cycles after %s", round, cycles,
           address_first ? "an AW was taken without its W" : "a W was taken without its AW");
    p.reset_cut(cycles);
    p.on_rebuild_start = [&] {
      p.seq_floor = std::max(p.seq_floor, p.landed_host_seq());
      b.nand->hold_stale = false;
      b.ddr->hold_stale = false;
    };
    p.recover("after a block reset with half a write taken");
    p.on_rebuild_start = nullptr;
    if (b.ddr->held_over_writes == held_over)
      b.error("round %u: the write taken in half before the reset was never completed", round);
    p.quiet("half writes across a block reset");
  }
  p.report("power_reset_half_write");
}

// A block grows bad after the last completed checkpoint round, by an erase failure (first round)
// or a program failure (second round), and the journal page holding its record can be replayed at
// the cut. After the rebuild the superblock that held the block is used again. No PROGRAM may reach
// the block then, nor an ERASE once a spare has replaced it.
void test_power_grown_bad(Bench& b) {
  PowerGeometry g;
  Power p(b, g);
  p.bring_up();
  Mix mix;
  mix.hot = g.max_lba;
  mix.read = 0.1;
  mix.dealloc = 0.02;
  const unsigned rounds = 2;
  for (unsigned round = 0; round < rounds; ++round) {
    bool erase = round == 0, armed = false, cut = false, reused = false;
    uint64_t last_copy = 0, failed_at = 0;
    Ppa bad;
    unsigned sb = 0xFFFF, shown = 0;

    p.accept_hook = [&](const Nand::Job& job) {
      if (job.op != NOP_PROGRAM && job.op != NOP_ERASE) return;
      for (const ChOp& op : job.ops) {
        Oob oob = Oob::from(op.oob);
        if (job.op == NOP_PROGRAM && !op.pad && oob.kind == KIND_CHECKPOINT && (oob.lba >> 28) == 2) last_copy = b.cycle;
      }
      if (!cut) return;
      Ppa first = Ppa::from(job.ops[0].ppa);
      if (first.channel != bad.channel || first.die != bad.die) return;
      for (const ChOp& op : job.ops) {
        Ppa q = Ppa::from(op.ppa);
        if (q.plane != bad.plane || q.block != bad.block) continue;
        if ((job.op == NOP_PROGRAM || erase) && shown++ < 4)
          b.error("%s of %s after the cut, but block %u of that plane grew bad by a%s failure before it",
                  job.op == NOP_PROGRAM ? "PROGRAM" : "ERASE", q.str().c_str(), bad.block, erase ? "n erase" : " program");
        break;
      }
      if (job.op == NOP_PROGRAM && !p.in_rebuild && b.model->superblock_of(first) == sb) reused = true;
    };

    // the failing job, taken once armed
    b.nand->fail_erase = [&](const Nand::Job& job) {
      if (!armed || failed_at || !erase) return false;
      Ppa q = Ppa::from(job.ops[0].ppa);
      unsigned owner = b.model->superblock_of(q);
      if (owner == 0 || owner == 0xFFFF) return false;
      bad = q;
      sb = owner;
      failed_at = b.cycle;
      return true;
    };
    b.nand->fail_program = [&](const Nand::Job& job) -> unsigned {
      if (!armed || failed_at || erase || !host_program(job)) return 0u;
      bad = Ppa::from(job.ops[0].ppa);
      sb = b.model->superblock_of(bad);
      failed_at = b.cycle;
      return 1u << bad.plane;
    };

    // a completed round, then no further copy, so that the last block-remap snapshot comes first
    p.write_settings();
    uint64_t snapshots = p.remap_snapshots;
    p.traffic(mix, [&] { return p.remap_snapshots > snapshots; }, 2000000, "a replayable block-remap snapshot");
    b.regs->write(reg::CKPT_INTERVAL, 0);
    p.traffic(mix, nullptr, 30000, "traffic");
    size_t from = p.remap_records.size();
    armed = true;
    p.traffic(mix, [&] { return failed_at != 0; }, 2000000, erase ? "an ERASE outside superblock 0" : "a host program");
    armed = false;
    b.note("%s failure of %s in superblock %u at cycle %llu", erase ? "erase" : "program", bad.str().c_str(), sb,
           (unsigned long long)failed_at);

    // the grown bad block or block retired record of the failure in a replayable page
    unsigned plane = 4 * (bad.channel * 8 + bad.die) + bad.plane;
    auto recorded = [&](size_t since, unsigned owner) {
      for (size_t i = since; i < p.remap_records.size(); ++i) {
        uint64_t record = p.remap_records[i];
        unsigned type = unsigned(record >> 56) & 15;
        bool names = ((record >> 20) & 0x3FF) == owner && ((record >> 10) & 0x1FF) == plane;
        if (names && (erase ? type == 5 : type == 4 && (record & 0x3FF) == bad.block)) return true;
      }
      return false;
    };
    p.traffic(mix, [&] { return recorded(from, sb); }, 1000000,
              "a replayable journal page with the record of the grown bad block");
    bool before = last_copy < failed_at;
    auto remap_entry = [&](unsigned n) {
      uint16_t value = 0xFFFF;
      b.ddr->read_bytes(b.cfg.region_base + 4096ull * b.cfg.remap_page + 2ull * (512ull * n + plane),
                        reinterpret_cast<uint8_t*>(&value), 2);
      return value;
    };
    std::vector<uint16_t> at_cut;
    for (unsigned n = 0; n < g.superblocks; ++n) at_cut.push_back(remap_entry(n));
    p.armed = true;
    p.cut_at = b.cycle + b.range(1, 2000);
    p.until_cut([&] { p.traffic(mix, nullptr, ~0ull, "traffic"); });
    cut = true;
    b.nand->fail_erase = nullptr;
    b.nand->fail_program = nullptr;

    p.recover("after a grown bad block");
    b.note("superblock %u reads SB_STATE 0x%x after the rebuild", sb, sb_state(b, sb));

    // A second erase failure on the plane must take a spare that no superblock held at the cut, or
    // none when every spare is taken, so the spare map must follow the replayed records too. It comes
    // before the wait for reuse, which the second failure does not need.
    if (erase) {
      std::set<unsigned> spares;
      for (unsigned k = 0; k < b.cfg.spares; ++k)
        if (!b.cfg.factory_bad.count({plane, 1023 - k}) && 1023 - k != bad.block) spares.insert(1023 - k);
      for (uint16_t entry : at_cut)
        if (entry != 0xFFFF) spares.erase(entry & 0x3FF);
      unsigned second = 0xFFFF;
      b.nand->fail_erase = [&](const Nand::Job& job) {
        Ppa q = Ppa::from(job.ops[0].ppa);
        if (second != 0xFFFF || q.channel != bad.channel || q.die != bad.die || q.plane != bad.plane) return false;
        unsigned owner = b.model->superblock_of(q);
        if (owner == 0 || owner == sb || owner == 0xFFFF) return false;
        second = owner;
        return true;
      };
      size_t since = p.remap_records.size();
      p.traffic(mix, [&] { return second != 0xFFFF; }, 2000000, "a second ERASE on the plane of the failed block");
      b.nand->fail_erase = nullptr;
      p.traffic(mix, [&] { return recorded(since, second); }, 1000000,
                "a replayable journal page with the record of the second erase failure");
      uint16_t entry = remap_entry(second);
      std::string free_list;
      for (unsigned block : spares) free_list += " " + std::to_string(block);
      if (spares.empty() ? entry != 0xFFFF : !spares.count(entry))
        b.error("after the rebuild an erase failure in superblock %u on the plane of %s left remap entry 0x%04x, "
                "while the free spares of the plane at the cut were:%s",
                second, bad.str().c_str(), entry, spares.empty() ? " none" : free_list.c_str());
    }

    // a superblock retired after an erase failure is back in the free pool once its spare is written
    p.traffic(mix, [&] { return reused; }, 3000000, "a program of the superblock that held the grown bad block");
    p.phase(before);
    p.quiet("grown bad block", {0x04, 0x05});
    p.accept_hook = nullptr;
  }
  p.report("power_grown_bad");
  p.require_hits("power_grown_bad", rounds, "a grown bad block recorded after the last block-remap snapshot");
}

// DRAM that answers writes of different ids out of order after 1 to 600 cycles, lands each write
// only when it is answered, and drops every ready for long stretches. The sequencer reads program
// sources as soon as the job is taken.
void reorder_dram(Bench& b) {
  Ddr& d = *b.ddr;
  d.latency = 1;
  d.jitter = 599;
  d.b_latency_min = 1;
  d.b_latency_max = 600;
  d.p_arready = d.p_awready = d.p_wready = 0.4;
  d.p_stall = 1.0 / 3000;
  d.stall_min = 1250;
  d.stall_max = 2500;
  d.land_on_response = true;
  b.nand->source_at_take = true;
}

// 40% READ, 50% WRITE with 10% FUA, 8% DEALLOCATE of 1 to 16 lbas, and 2% commands that must
// complete with an error
void reorder_command(Power& p, Bench& b) {
  unsigned pick = unsigned(b.range(0, 99));
  uint32_t count = uint32_t(b.range(1, 16));
  uint32_t lba = uint32_t(b.range(0, b.cfg.max_lba - count));
  if (pick < 40) {
    p.submit(OPC_READ, lba, count);
  } else if (pick < 90) {
    p.submit(OPC_WRITE, lba, count, b.chance(0.1));
  } else if (pick < 98) {
    p.submit(OPC_DEALLOCATE, lba, count);
  } else {
    Command c;
    c.opcode = OPC_WRITE;
    c.lba = lba;
    c.count = count;
    switch (b.range(0, 2)) {
      case 0: c.opcode = 7; break;
      case 1: c.count = 0; break;
      default: c.lba = b.cfg.max_lba - count + uint32_t(b.range(1, count)); break;
    }
    b.host->submit(c);
  }
}

// Journal writes answered out of order must all be answered before the program of their page is
// taken. Each round ends with a FLUSH and a cut, so that a torn journal page loses flushed data.
void test_axi_wr_reorder(Bench& b) {
  PowerGeometry g;
  g.superblocks = 16;
  g.max_lba = 1536;
  g.gc_start = 8;
  g.reserve = 4;
  g.t_read = 200;
  g.t_program = 1500;
  g.t_erase = 1000;
  Power p(b, g);
  SourceGuard guard(b);
  reorder_dram(b);
  p.bring_up();
  const uint64_t depth_wait = 2000000;
  for (uint32_t lba = 0; lba < g.max_lba; lba += 32) {
    wait_depth(b, 64, depth_wait);
    p.submit(OPC_WRITE, lba, 32);
  }
  const unsigned rounds = 3;
  for (unsigned round = 0; round < rounds; ++round) {
    for (unsigned n = 0; n < 400; ++n) {
      wait_depth(b, 64, depth_wait);
      reorder_command(p, b);
    }
    wait_idle(b, depth_wait);
    p.submit(OPC_FLUSH, 0, 0);
    wait_idle(b, depth_wait);
    b.note("round %u: FLUSH answered, power cut", round);
    p.armed = true;
    p.cut_at = b.cycle + 1;
    p.until_cut([&] { b.run(10); });
    p.recover("after a FLUSH with out-of-order DRAM writes");
  }
  p.quiet("after out-of-order DRAM writes");
  p.report("axi_wr_reorder");
  guard.report("axi_wr_reorder");
}

// Anchor records and journal slots as their programs complete, by block
struct MetaWatch {
  uint32_t anchor = 0, oldest_j = 0;
  std::vector<unsigned> chain;  // of the newest anchor record
  struct Written {
    unsigned top = 0;                                // highest page holding a journal slot
    std::vector<std::pair<uint32_t, uint32_t>> pages;  // (journal page number, slot)
  };
  std::map<uint64_t, Written> journal;  // by Model::block_key
  std::set<uint32_t> reads;             // slots read since the last clear

  void completed(Bench& b, const Nand::Job& job) {
    if (job.op != NOP_PROGRAM) return;
    for (size_t i = 0; i < job.ops.size() && i < job.source.size(); ++i) {
      const ChOp& op = job.ops[i];
      Oob oob = Oob::from(op.oob);
      Ppa q = Ppa::from(op.ppa);
      bool failed = job.cpl.status != CST_CLEAN && job.cpl.status != CST_CORRECTED &&
                    (job.cpl.status != CST_PROGRAM_FAIL || ((job.cpl.plane_mask >> q.plane) & 1));
      const auto& bytes = job.source[i].bytes;
      if (op.pad || failed || !bytes || bytes->size() < 4096) continue;
      if (oob.kind == KIND_JOURNAL && le64(*bytes, 0) == JOURNAL_MAGIC) {
        Written& w = journal[Model::block_key(q)];
        w.top = std::max(w.top, q.page);
        w.pages.push_back({uint32_t(le64(*bytes, 8)), op.ppa});
      }
      if (oob.kind == KIND_ANCHOR && le64(*bytes, 0) == 0x4D4654414E430002ull &&
          uint32_t(le64(*bytes, 8)) >= anchor) {
        anchor = uint32_t(le64(*bytes, 8));
        oldest_j = uint32_t(le64(*bytes, 24));
        chain.clear();
        unsigned length = unsigned(le64(*bytes, 16) >> 48) & 0xFF;
        for (unsigned k = 0; k < length && k < 64; ++k) {
          unsigned place = unsigned(le64(*bytes, 8 * (68 + k / 4)) >> (16 * (k % 4))) & 0xFFFF;
          if (place & 0x8000) chain.push_back(place & 0x3FF);
        }

        // a grown bad entry is listed as the block alone
        unsigned replaced = unsigned(le64(*bytes, 24) >> 32) & 0x3FF;
        for (unsigned k = 0; k < replaced && k < 848; ++k) {
          uint32_t entry = uint32_t(le64(*bytes, 8 * (84 + k / 2)) >> (32 * (k % 2)));
          unsigned block = entry & 0xFFFF;
          if ((entry >> 31) && block != 0xFFFF && (block & 0x8000))
            b.error("anchor record %u lists plane %u of chain place %u with block 0x%04x, the grown bad mark included",
                    anchor, (entry >> 16) & 0x1FF, (entry >> 25) & 0x3F, block);
        }
      }
    }
  }

  void accepted(const Nand::Job& job) {
    if (job.op == NOP_ERASE) journal.erase(Model::block_key(Ppa::from(job.ops[0].ppa)));
    if (job.op == NOP_READ) reads.insert(job.ops[0].ppa);
  }

  bool listed(unsigned sb) const { return std::find(chain.begin(), chain.end(), sb) != chain.end(); }
};

// A journal program fails on the plane of a metadata block that already holds a durable journal
// page at or above the J of the first copy of the checkpoint round in progress, before the round's
// block-remap snapshot has been sent, so the block grows bad with pages on it that replay needs.
// The round then completes with a block-remap snapshot
// that carries the grown bad mark, which the REBUILD loads. Power is cut soon after, or in odd
// rounds after a quiet point with checkpoints stopped, while that superblock is still in the chain,
// and again right after the next FLUSH completion behind the REBUILD. Each REBUILD must read those
// pages, and every flushed lba must read its flushed version after it. Deallocates of written lbas
// are frequent, so that a journal page missed by the replay loses flushed data that the scan cannot
// bring back.
void test_meta_grown_bad_cut(Bench& b) {
  PowerGeometry g;
  g.ckpt_interval = 4;
  Power p(b, g);
  MetaWatch watch;
  const Config& cfg = b.cfg;
  Ppa bad;
  unsigned sb = 0xFFFF;
  uint64_t failed_at = 0, marked_at = 0;

  // a program of the block-remap snapshot page that holds the failed block's entry
  auto snapshot = [&](const Nand::Job& job) {
    if (job.op != NOP_PROGRAM || !failed_at || marked_at) return;
    unsigned plane = 4 * (bad.channel * 8 + bad.die) + bad.plane;
    for (size_t i = 0; i < job.ops.size() && i < job.source.size(); ++i) {
      const ChOp& op = job.ops[i];
      const auto& bytes = job.source[i].bytes;
      if (op.pad || Oob::from(op.oob).kind != KIND_CHECKPOINT || !bytes || bytes->size() < 4096 ||
          op.handle != cfg.region_handle_base + cfg.remap_page + sb / 4)
        continue;
      size_t at = 2 * (512 * (sb % 4) + plane);
      unsigned entry = (*bytes)[at] | ((*bytes)[at + 1] << 8);
      if (entry == (0x8000u | bad.block)) marked_at = b.cycle;
    }
  };
  p.complete_hook = [&](const Nand::Job& job) {
    watch.completed(b, job);
    snapshot(job);
  };
  // programs of table pages and of the block-remap snapshot, as the copies send them
  uint64_t table_copy = 0, remap_copy = 0;
  p.accept_hook = [&](const Nand::Job& job) {
    watch.accepted(job);
    if (job.op != NOP_PROGRAM) return;
    for (const ChOp& op : job.ops) {
      if (op.pad || Oob::from(op.oob).kind != KIND_CHECKPOINT) continue;
      uint32_t page = op.handle - cfg.region_handle_base;
      if (page >= cfg.table_page && page < cfg.table_page + (cfg.max_lba + 1023) / 1024) table_copy = b.cycle;
      if (page >= cfg.remap_page && page < cfg.remap_page + 256) remap_copy = b.cycle;
    }
  };
  p.bring_up();
  for (uint32_t lba = 0; lba < g.max_lba; lba += 8) {
    wait_depth(b, 16, 1000000);
    p.submit(OPC_WRITE, lba, 8);
  }
  Mix mix;
  mix.write = 0.4;
  mix.dealloc = 0.2;
  mix.read = 0.2;
  mix.flush = 0.12;
  const unsigned rounds = 2;
  for (unsigned round = 0; round < rounds; ++round) {
    failed_at = marked_at = 0;
    sb = 0xFFFF;
    std::vector<std::pair<uint32_t, uint32_t>> pages;
    b.nand->fail_program = [&](const Nand::Job& job) -> unsigned {
      if (failed_at || job.op != NOP_PROGRAM || !p.round_open || remap_copy > table_copy) return 0;
      for (const ChOp& op : job.ops) {
        if (op.pad || Oob::from(op.oob).kind != KIND_JOURNAL) continue;
        Ppa q = Ppa::from(op.ppa);
        auto earlier = watch.journal.find(Model::block_key(q));
        if (earlier == watch.journal.end() || earlier->second.top >= q.page) continue;
        bool live = false;
        for (auto& page : earlier->second.pages) live |= page.first >= p.round_first;
        if (!live) continue;
        bad = q;
        sb = b.model->superblock_of(q);
        pages = earlier->second.pages;
        failed_at = b.cycle;
        return 1u << q.plane;
      }
      return 0;
    };
    p.traffic(mix, [&] { return failed_at != 0; }, 2000000,
              "a journal program on a block with a durable journal page at or above the J of the round in progress");
    b.nand->fail_program = nullptr;
    std::string text;
    for (auto& page : pages) text += " " + std::to_string(page.first);
    b.note("round %u: journal program of %s in metadata superblock %u failed at cycle %llu, the block holds journal "
           "pages%s, the round in progress started at J %u",
           round, bad.str().c_str(), sb, (unsigned long long)failed_at, text.c_str(), p.round_first);

    // the round completes with the mark in its block-remap snapshot
    uint64_t snapshots = 0;
    p.traffic(mix,
              [&] {
                if (!marked_at) snapshots = p.remap_snapshots;
                return marked_at && p.remap_snapshots > snapshots;
              },
              1000000, "a durable block-remap snapshot with the grown bad mark");
    b.note("the block-remap snapshot with the grown bad mark was programmed at cycle %llu, oldest live J %u",
           (unsigned long long)marked_at, p.live_j);
    if (round & 1) {
      b.regs->write(reg::CKPT_INTERVAL, 0);
      p.quiet("after a journal program failure", {0x04});
    }

    auto live_pages = [&](uint32_t& j) {
      j = p.live_j;
      std::vector<std::pair<uint32_t, uint32_t>> list;
      for (auto& page : pages)
        if (page.first >= j) list.push_back(page);
      return list;
    };
    auto check_reads = [&](const std::vector<std::pair<uint32_t, uint32_t>>& list, uint32_t j) {
      for (auto& page : list)
        if (!watch.reads.count(page.second))
          b.error("REBUILD read no slot of journal page %u at %s on the grown bad block of chain superblock %u, "
                  "although the page is at or above J %u",
                  page.first, Ppa::from(page.second).str().c_str(), sb, j);
    };

    p.armed = true;
    p.cut_at = b.cycle + b.range(1, 2000);
    p.until_cut([&] { p.traffic(mix, nullptr, ~0ull, "traffic"); });
    bool erased = !watch.journal.count(Model::block_key(bad));
    bool listed = watch.listed(sb) && !erased;
    uint32_t j = 0;
    std::vector<std::pair<uint32_t, uint32_t>> needed = live_pages(j);
    std::string chain;
    for (unsigned n : watch.chain) chain += " " + std::to_string(n);
    b.note("cut %llu: the newest anchor record %u lists the chain%s, superblock %u %s, %zu of its %zu journal pages on "
           "the failed block at or above J %u",
           (unsigned long long)p.cuts, watch.anchor, chain.c_str(), sb,
           listed ? "is in it" : erased ? "was erased" : "is not in it", needed.size(), pages.size(), j);
    p.phase(listed && !needed.empty());
    watch.reads.clear();
    p.recover("after a cut with a grown bad metadata block in the chain");
    if (listed) check_reads(needed, j);

    // a second cut soon after a FLUSH, before a checkpoint round can complete
    uint64_t flushed = p.last_flush_final;
    p.traffic(mix, [&] { return p.last_flush_final != flushed; }, 1000000, "a FLUSH completion after the REBUILD");
    p.armed = true;
    p.cut_at = b.cycle + b.range(1, 2000);
    p.until_cut([&] { p.traffic(mix, nullptr, ~0ull, "traffic"); });
    needed = live_pages(j);
    b.note("cut %llu: the newest anchor record %u, superblock %u %s the chain, %zu journal pages on the failed block "
           "at or above J %u",
           (unsigned long long)p.cuts, watch.anchor, sb, watch.listed(sb) ? "in" : "not in", needed.size(), j);
    watch.reads.clear();
    p.recover("after a second cut with a grown bad metadata block in the chain");
    if (watch.listed(sb)) check_reads(needed, j);
    p.quiet("after a cut with a grown bad metadata block in the chain", {0x04});
  }
  p.complete_hook = nullptr;
  p.accept_hook = nullptr;
  p.report("meta_grown_bad_cut");
  p.require_hits("meta_grown_bad_cut", rounds,
                 "a metadata superblock in the chain at the cut with a grown bad block holding a journal page at or "
                 "above J");
}

// Three writes of placement's summary staging are answered SLVERR under random traffic with FLUSH.
// Each must make one error log entry (code 0x03, the write's address), every command must be
// answered, and at the quiet point no superblock that the collector took as a victim may hold
// mapped slots. After a cut every flushed lba must read its flushed version.
void test_summary_wr_error(Bench& b) {
  PowerGeometry g;
  Power p(b, g);
  p.bring_up();
  Mix mix;
  mix.hot = g.max_lba;
  mix.read = 0.2;
  mix.flush = 0.04;
  const Config& cfg = b.cfg;
  const uint64_t base = cfg.region_base + 4096ull * cfg.summary_page;
  const uint64_t end = base + 4096ull * cfg.summary_pages();

  // the failed writes, and the summary programs and victim reads that follow them
  struct Failed {
    uint64_t addr, cycle;
    uint32_t handle;
    unsigned sb = 0xFFFF;
    std::set<uint32_t> summary;  // slots of the summary programmed from the page
    uint64_t victim_read = 0;
    bool logged = false;
  };
  std::vector<Failed> failed;
  std::set<uint64_t> picks;
  while (picks.size() < 3) picks.insert(b.range(20, 2000));
  uint64_t writes = 0;
  b.ddr->write_error = [&](uint64_t addr) -> unsigned {
    if (addr < base || addr >= end || !picks.count(writes++)) return 0;
    Failed f;
    f.addr = addr;
    f.cycle = b.cycle;
    f.handle = cfg.region_handle_base + uint32_t((addr - cfg.region_base) >> 12);
    failed.push_back(f);
    return 2;
  };
  p.accept_hook = [&](const Nand::Job& job) {
    for (Failed& f : failed) {
      if (job.op == NOP_PROGRAM && f.sb == 0xFFFF) {
        for (const ChOp& op : job.ops)
          if (!op.pad && op.handle == f.handle && Oob::from(op.oob).kind == KIND_SUMMARY) {
            f.sb = b.model->superblock_of(Ppa::from(op.ppa));
            for (const ChOp& slot : job.ops) f.summary.insert(slot.ppa);
            b.note("summary of superblock %u taken from the page of the failed write at 0x%llx, %s at cycle %llu", f.sb,
                   (unsigned long long)f.addr, Ppa::from(op.ppa).str().c_str(), (unsigned long long)b.cycle);
            break;
          }
      }
      if (job.op == NOP_READ && !f.victim_read && f.summary.count(job.ops[0].ppa)) {
        f.victim_read = b.cycle;
        b.note("the collector reads the summary of superblock %u at cycle %llu", f.sb, (unsigned long long)b.cycle);
      }
    }
  };
  p.traffic(mix, [&] { return failed.size() == picks.size(); }, 3000000, "three summary staging writes");
  for (const Failed& f : failed)
    b.note("summary staging write at 0x%llx answered SLVERR at cycle %llu", (unsigned long long)f.addr,
           (unsigned long long)f.cycle);

  // traffic until the collector has read every summary that a failed write fed, or a limit
  auto victims = [&] {
    unsigned n = 0;
    for (const Failed& f : failed) n += f.victim_read != 0;
    return n;
  };
  uint64_t start = b.cycle;
  p.traffic(mix, [&] { return victims() == failed.size() || b.cycle - start > 2000000; }, ~0ull, "traffic");
  if (!victims()) {
    unsigned programmed = 0;
    for (const Failed& f : failed) programmed += f.sb != 0xFFFF;
    b.error("summary_wr_error missed its aim: %u of %zu summaries fed by a failed write were programmed, and the "
            "collector read none of them as a victim's summary",
            programmed, failed.size());
  }

  // one 0x03 entry of placement per failed write, naming its address
  b.settle();
  unsigned count = b.regs->read(reg::LOG_COUNT) & 63;
  for (unsigned i = 0; i < count; ++i) {
    uint32_t h0 = b.regs->read(reg::LOG_HEAD0), h1 = b.regs->read(reg::LOG_HEAD1), h2 = b.regs->read(reg::LOG_HEAD2);
    b.regs->write(reg::LOG_POP, 1);
    bool matched = false;
    for (Failed& f : failed)
      if (!f.logged && (h0 & 0xFFF) == 0x303 && h1 == 0 && h2 == uint32_t(f.addr)) {
        f.logged = matched = true;
        break;
      }
    if (!matched)
      b.error("error log entry 0x%08x lba 0x%08x ppa 0x%08x after the failed summary staging writes", h0, h1, h2);
  }
  for (const Failed& f : failed)
    if (!f.logged)
      b.error("the summary staging write at 0x%llx answered SLVERR at cycle %llu made no error log entry (code 0x03, "
              "source 3)",
              (unsigned long long)f.addr, (unsigned long long)f.cycle);
  p.quiet("after failed summary staging writes");
  for (const Failed& f : failed)
    if (f.sb != 0xFFFF)
      b.note("superblock %u, whose summary took a failed write, reads SB_STATE %u", f.sb, sb_state(b, f.sb) & 7);

  // a cut after the quiet point
  p.armed = true;
  p.cut_at = b.cycle + b.range(100, 5000);
  p.until_cut([&] { p.traffic(mix, nullptr, ~0ull, "traffic"); });
  b.ddr->write_error = nullptr;
  p.accept_hook = nullptr;
  p.recover("after failed summary staging writes");
  p.quiet("after the cut");
  p.report("summary_wr_error");
}

}  // namespace

void add_power_tests(std::map<std::string, TestFn>& table) {
  table["power_cuts"] = test_power_cuts;
  table["axi_wr_reorder"] = test_axi_wr_reorder;
  table["power_ckpt_start"] = test_power_ckpt_start;
  table["power_ckpt_walk"] = test_power_ckpt_walk;
  table["power_ckpt_pages"] = test_power_ckpt_pages;
  table["power_ckpt_record"] = test_power_ckpt_record;
  table["power_second_cut"] = test_power_second_cut;
  table["power_torn_meta"] = test_power_torn_meta;
  table["power_meta_fail"] = test_power_meta_fail;
  table["power_unreadable"] = test_power_unreadable;
  table["power_reloc_open"] = test_power_reloc_open;
  table["power_slow_die"] = test_power_slow_die;
  table["power_victim_erase"] = test_power_victim_erase;
  table["power_truncation"] = test_power_truncation;
  table["power_truncation_cut"] = test_power_truncation_cut;
  table["power_format_spares"] = test_power_format_spares;
  table["power_anchor_chain"] = test_power_anchor_chain;
  table["power_flush_edge"] = test_power_flush_edge;
  table["power_drop_ring"] = test_power_drop_ring;
  table["power_qd1"] = test_power_qd1;
  table["power_reset_stale"] = test_power_reset_stale;
  table["power_reset_half_write"] = test_power_reset_half_write;
  table["power_grown_bad"] = test_power_grown_bad;
  table["meta_grown_bad_cut"] = test_meta_grown_bad_cut;
  table["summary_wr_error"] = test_summary_wr_error;
}
