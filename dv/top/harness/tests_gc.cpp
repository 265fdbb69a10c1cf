#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <sstream>

#include "tb.h"

// Factory bad blocks: most are replaced by spares, one spare is bad itself, and two planes run
// out of spares, so each is absent from one superblock.
void mark_bad_blocks(Config& cfg) {
  auto plane = [](unsigned channel, unsigned die, unsigned p) { return 4 * (channel * 8 + die) + p; };
  cfg.factory_bad = {{plane(0, 1, 2), 5},  {plane(0, 0, 1), 6},  {plane(0, 0, 1), 1023}, {plane(1, 0, 0), 3},
                     {plane(1, 1, 3), 4},  {plane(1, 1, 3), 7},  {plane(1, 1, 3), 11},   {plane(0, 1, 0), 2},
                     {plane(0, 1, 0), 9},  {plane(0, 1, 0), 13}};
}

std::unique_ptr<FtlModel> make_ftl(const Config& cfg) {
  FtlModel::Settings s;
  s.channels = cfg.channels;
  s.dies = cfg.dies;
  s.pages = cfg.pages;
  s.superblocks = cfg.superblocks;
  s.max_lba = cfg.max_lba;
  s.gc_start = cfg.gc_start;
  s.reserve = cfg.reserve;
  s.policy = cfg.gc_policy;
  s.hot_cold = cfg.hot_cold;
  s.hot_window = cfg.hot_window;
  s.planes.assign(size_t(cfg.superblocks) * 128, 0);
  for (unsigned sb = 0; sb < cfg.superblocks; ++sb)
    for (unsigned c = 0; c < cfg.channels; ++c)
      for (unsigned d = 0; d < cfg.dies; ++d) s.planes[size_t(sb) * 128 + c * 8 + d] = uint8_t(cfg.plane_mask(sb, c, d));
  return std::unique_ptr<FtlModel>(new FtlModel(s));
}

void gc_configure(Bench& b, const GcGeometry& g) {
  Config& cfg = b.cfg;
  cfg.channels = g.channels;
  cfg.dies = g.dies;
  cfg.pages = g.pages;
  cfg.superblocks = g.superblocks;
  cfg.spares = 2;
  cfg.gc_start = g.gc_start;
  cfg.reserve = g.reserve;
  cfg.gc_policy = g.policy;
  cfg.pad_idle = g.pad_idle;
  cfg.hot_window = g.hot_window;
  cfg.t_read = g.t_read;
  cfg.t_program = g.t_program;
  cfg.t_erase = g.t_erase;
  cfg.factory_bad.clear();
  if (g.bad_blocks) mark_bad_blocks(cfg);
  if (!g.bad_spare)
    for (auto it = cfg.factory_bad.begin(); it != cfg.factory_bad.end();)
      it = it->second >= 1024 - cfg.spares ? cfg.factory_bad.erase(it) : std::next(it);
  cfg.build_remap();
  cfg.max_lba = g.max_lba;
  b.model->ftl = make_ftl(cfg);
  if (g.over_provisioning > 0) {
    cfg.max_lba = uint32_t(double(b.model->ftl->physical_slots()) / (1.0 + g.over_provisioning));
    b.model->ftl = make_ftl(cfg);
  }
  cfg.layout();
  b.note("geometry: %u channels, %u dies, %u pages, %u superblocks of %u slots, %llu data slots, max_lba %u, "
         "GC_START %u, RESERVE %u, policy %s",
         cfg.channels, cfg.dies, cfg.pages, cfg.superblocks, b.model->ftl->capacity(1),
         (unsigned long long)b.model->ftl->physical_slots(), cfg.max_lba, cfg.gc_start, cfg.reserve,
         cfg.gc_policy ? "cost-benefit" : "greedy");
}

void gc_bring_up(Bench& b, const GcGeometry& g) {
  gc_configure(b, g);
  b.bring_up();
}

void settle_all(Bench& b) {
  b.settle();
  if (b.model->ftl) b.model->ftl->quiesce();
}

// superblock registers

uint32_t sb_state(Bench& b, unsigned sb) {
  b.regs->write(reg::SB_SELECT, sb);
  b.run(10);
  return b.regs->read(reg::SB_STATE);
}

// lbas whose newest data sits in a superblock
std::vector<uint32_t> live_lbas(Bench& b, unsigned sb) {
  std::vector<uint32_t> out;
  for (auto& kv : b.model->lbas) {
    if (kv.second.kind != 1) continue;
    auto w = b.model->writes.find(kv.second.token);
    if (w == b.model->writes.end() || !w->second.programmed) continue;
    if (b.model->superblock_of(Ppa::from(w->second.ppa)) == sb) out.push_back(kv.first);
  }
  std::sort(out.begin(), out.end());
  return out;
}

uint32_t location(Bench& b, uint32_t lba) {
  auto w = b.model->writes.find(b.model->state(lba).token);
  return w == b.model->writes.end() ? 0 : w->second.ppa;
}

// random overwrites in the background while a case waits for the block
void churn(Bench& b, std::mt19937_64& trace, const std::function<bool()>& done, uint64_t limit, const char* what,
           size_t depth) {
  uint64_t start = b.cycle;
  while (!done()) {
    if (b.cycle - start > limit) {
      b.error("watchdog: %s did not happen within %llu cycles of overwrites", what, (unsigned long long)limit);
      b.note("NAND activity: %s", b.nand->activity().c_str());
      throw TestAbort{std::string("watchdog: ") + what};
    }
    if (b.host->queue.size() + b.host->in_flight() < depth)
      {
      Command c;
      c.opcode = OPC_WRITE;
      c.lba = uint32_t(trace() % b.cfg.max_lba);
      b.host->submit(c);
    }
    b.step();
  }
}

// directed corner cases on a small drive with the collector kept busy

GcGeometry corner_geometry() {
  GcGeometry g;
  g.superblocks = 16;
  g.max_lba = 2048;
  g.gc_start = 6;
  g.reserve = 3;
  return g;
}

namespace {

// host traffic

constexpr uint64_t DEPTH_WAIT = 2000000, IDLE_WAIT = 4000000;

void fill(Bench& b, uint32_t per_command, size_t depth) {
  for (uint32_t lba = 0; lba < b.cfg.max_lba; lba += per_command) {
    wait_depth(b, depth, DEPTH_WAIT);
    submit(b, OPC_WRITE, lba, std::min(per_command, b.cfg.max_lba - lba));
  }
  wait_idle(b, IDLE_WAIT);
}

struct Counters {
  uint64_t host = 0, reloc = 0, pad = 0;
  double wa(const Counters& from) const {
    uint64_t h = host - from.host;
    return h ? double(h + reloc - from.reloc + pad - from.pad) / double(h) : 0.0;
  }
};

Counters block_counters(Bench& b) {
  Counters c;
  c.host = b.regs->read64(reg::HOST_SLOTS);
  c.reloc = b.regs->read64(reg::RELOC_SLOTS);
  c.pad = b.regs->read64(reg::PAD_SLOTS);
  return c;
}

Counters model_counters(Bench& b) {
  Counters c;
  c.host = b.model->ftl->host_slots;
  c.reloc = b.model->ftl->reloc_slots;
  c.pad = b.model->ftl->pad_slots;
  return c;
}

// Slots of the metadata stream (journal, checkpoint and anchor pages with their pads) against host
// data slots, both as programmed at the NAND ports. No limit is set, so only the figure is printed.
struct MetaCount {
  uint64_t host = 0, meta = 0;
};

MetaCount meta_count(Bench& b) { return MetaCount{b.model->host_slots, b.model->meta_stream_slots}; }

void print_metadata(Bench& b, const char* drive, const MetaCount& from) {
  MetaCount to = meta_count(b);
  uint64_t host = to.host - from.host, meta = to.meta - from.meta;
  if (host == 0) {
    b.error("no host slot was programmed on the %s, so metadata slots per host slot cannot be measured", drive);
    return;
  }
  printf("metadata slots per host slot, %s: %.4f (%llu metadata-stream slots, %llu host slots)\n", drive,
         double(meta) / double(host), (unsigned long long)meta, (unsigned long long)host);
}

// superblock registers

unsigned free_superblocks(Bench& b) {
  unsigned n = 0;
  for (unsigned sb = 1; sb < b.cfg.superblocks; ++sb) n += (sb_state(b, sb) & 7) == 0;
  return n;
}

bool gc_summary_read(Bench& b, const Nand::Job& job) {
  uint32_t base = b.cfg.region_handle_base + b.cfg.gc_page;
  return job.op == NOP_READ && job.ops[0].handle >= base && job.ops[0].handle < base + 64;
}

bool relocation_read(Bench& b, const Nand::Job& job) {
  return job.op == NOP_READ && b.host->hal_taken.count(job.ops[0].handle);
}

bool relocation_program(const Nand::Job& job) {
  return job.op == NOP_PROGRAM && Oob::from(job.ops[0].oob).stream == STREAM_RELOC;
}

// mixed traffic over the whole drive

void mixed_traffic(Bench& b, std::mt19937_64& trace, uint64_t units) {
  const uint32_t max = b.cfg.max_lba;
  uint64_t issued = 0;
  while (issued < units) {
    wait_depth(b, 24, DEPTH_WAIT);
    Command c;
    c.reserved = uint32_t(trace());
    unsigned r = unsigned(trace() % 100);
    if (r < 70) {
      c.opcode = OPC_WRITE;
      c.count = trace() % 4 ? 1 : uint32_t(1 + trace() % 16);
      c.fua = trace() % 20 == 0;
      issued += c.count;
    } else if (r < 88) {
      c.opcode = OPC_READ;
      c.count = uint32_t(1 + trace() % 8);
    } else if (r < 98) {
      c.opcode = OPC_DEALLOCATE;
      c.count = uint32_t(1 + trace() % 4);
    } else {
      c.opcode = OPC_FLUSH;
    }
    c.lba = uint32_t(trace() % (max - 16));
    b.host->submit(c);
  }
  wait_idle(b, IDLE_WAIT);
}

// cases

// The journal keeps two or three metadata superblocks live between truncations, so the drive has
// four more superblocks than its data and open superblocks need to let the free count reach
// GC_START.
void test_gc_fill(Bench& b) {
  GcGeometry g;
  g.superblocks = 28;
  g.max_lba = 6144;
  g.t_read = 50;
  g.t_program = 400;
  g.t_erase = 300;
  gc_bring_up(b, g);
  std::mt19937_64 trace(b.rng());
  b.host->p_cpl_ready = 0.8;
  b.host->p_hfree_ready = 0.7;
  b.ddr->jitter = 40;
  b.ddr->p_arready = 0.9;
  b.nand->p_op_ready = 0.8;
  b.nand->p_corrected = 0.05;

  fill(b, 32, 16);
  settle_all(b);
  b.check_quiescent("after the fill");
  MetaCount meta_from = meta_count(b);
  for (unsigned pass = 0; pass < 3 * b.scale; ++pass) {
    mixed_traffic(b, trace, b.cfg.max_lba);
    settle_all(b);
    b.check_quiescent("after an overwrite pass");
  }
  print_metadata(b, "mixed traffic after the fill", meta_from);
  uint64_t erases = b.nand->erases_done - b.erases_base;
  b.note("%llu relocated slots, %llu copies installed, %llu dead copies, %llu block erases after FORMAT",
         (unsigned long long)b.model->reloc_slots, (unsigned long long)b.model->copies_installed,
         (unsigned long long)b.model->copies_dead, (unsigned long long)erases);
  if (b.model->reloc_slots == 0 || erases == 0) b.error("the overwrite passes never relocated a slot or erased a block");
  b.host->p_cpl_ready = 1.0;
  b.sweep_reads(0, b.cfg.max_lba, 64);
  b.check_quiescent("after the read sweep");
}

// Every victim's last relocation group is padded, so a victim frees whole groups only, and the
// fixed needs of the block (RESERVE, the current and next superblocks of each stream, the
// metadata chain) are whole superblocks. Both weigh on write amplification in proportion to the
// spare, so the drive keeps about as many superblocks as the full size and 30 groups in each.
// With 144 such superblocks, or with 28 groups in each of 1,000, the reference model settles near
// 16 or higher instead of near 10.6.
GcGeometry wa_geometry() {
  GcGeometry g;
  g.channels = 2;
  g.dies = 1;
  g.superblocks = 1000;
  g.pages = 48;
  g.over_provisioning = 0.07;
  g.gc_start = 4;
  g.reserve = 2;
  g.pad_idle = 0x7FFFFFFF;
  g.t_read = 10;
  g.t_program = 200;
  g.t_erase = 200;
  return g;
}

uint32_t overwrite_lba(std::mt19937_64& trace, uint32_t max, bool skewed) {
  if (!skewed) return uint32_t(trace() % max);
  uint32_t hot = max / 5;
  return trace() % 10 < 8 ? uint32_t(trace() % hot) : hot + uint32_t(trace() % (max - hot));
}

// Single-unit overwrites at queue depth 32. No write may wait more than HOST_STALL cycles for a
// final record, ten times the placement-wait target, so a stalled host fails the run early.
constexpr uint64_t HOST_STALL = 500000;

void overwrites(Bench& b, std::mt19937_64& trace, uint64_t units, bool skewed) {
  for (uint64_t i = 0; i < units; ++i) {
    b.run_until([&] { return b.host->queue.size() + b.host->in_flight() < 32; }, HOST_STALL, "a final record of an overwrite");
    submit(b, OPC_WRITE, overwrite_lba(trace, b.cfg.max_lba, skewed), 1);
  }
  b.run_until([&] { return b.host->idle(); }, HOST_STALL, "the last overwrites");
}

struct WaResult {
  double block = 0, model = 0, longer = 0;
  uint64_t worst_wait = 0, waits = 0, warm_erases = 0;
};

// Fill, a warm-up of overwrites, then the measured window, each ended by a FLUSH and the
// collector's pause. The write amplification of the window is counted in the block and in the
// transaction-level FTL. The FTL then runs on alone over a window four times as long, which
// shows whether the window was in steady state: it must agree within steady_limit percent, or is
// only reported when steady_limit is 0.
WaResult overwrite_run(Bench& b, std::mt19937_64& trace, double warm_passes, double window_passes, bool skewed,
                       double steady_limit) {
  const uint64_t max = b.cfg.max_lba;
  WaResult r;
  fill(b, 64, 16);
  settle_all(b);
  b.note("fill of %llu lbas done", (unsigned long long)max);
  uint64_t erases_at_fill = b.nand->erases_done;
  overwrites(b, trace, uint64_t(warm_passes * double(max)), skewed);
  settle_all(b);
  r.warm_erases = b.nand->erases_done - erases_at_fill;
  Counters block_from = block_counters(b), model_from = model_counters(b);
  MetaCount meta_from = meta_count(b);
  b.note("warm-up done: block %llu host, %llu relocated slots, reference model %.3f", (unsigned long long)block_from.host,
         (unsigned long long)block_from.reloc, b.model->ftl->write_amplification());

  // each write waits from acceptance to its final record
  b.model->on_final = [&](const Model::Cmd& c) {
    if (c.command.opcode != OPC_WRITE) return;
    r.worst_wait = std::max(r.worst_wait, c.final_cycle - c.accept_cycle);
    ++r.waits;
  };
  overwrites(b, trace, uint64_t(window_passes * double(max)) * b.scale, skewed);
  b.model->on_final = nullptr;
  settle_all(b);
  Counters block_to = block_counters(b), model_to = model_counters(b);
  b.note("window: block %llu host, %llu relocated, %llu pad slots; model %llu, %llu, %llu, %llu victims",
         (unsigned long long)(block_to.host - block_from.host), (unsigned long long)(block_to.reloc - block_from.reloc),
         (unsigned long long)(block_to.pad - block_from.pad), (unsigned long long)(model_to.host - model_from.host),
         (unsigned long long)(model_to.reloc - model_from.reloc), (unsigned long long)(model_to.pad - model_from.pad),
         (unsigned long long)b.model->ftl->victims);
  if (b.model->ftl->stuck) b.error("the reference model ran out of free superblocks, the geometry leaves no room");
  r.block = block_to.wa(block_from);
  r.model = model_to.wa(model_from);
  print_metadata(b, skewed ? "80/20 overwrite window" : "uniform overwrite window", meta_from);

  // steady state: the figure of a window four times as long on the same trace
  FtlModel ahead = *b.model->ftl;
  std::mt19937_64 more = trace;
  uint64_t host = ahead.host_slots, moved = ahead.reloc_slots, pad = ahead.pad_slots;
  for (uint64_t i = 0; i < 4 * uint64_t(window_passes * double(max)); ++i) ahead.write(overwrite_lba(more, uint32_t(max), skewed));
  ahead.flush();
  ahead.quiesce();
  uint64_t h = ahead.host_slots - host;
  r.longer = h ? double(h + ahead.reloc_slots - moved + ahead.pad_slots - pad) / double(h) : 0.0;
  double drift = r.longer > 0 ? 100.0 * std::fabs(r.model - r.longer) / r.longer : 100.0;
  b.note("reference model: %.3f in the window, %.3f over the next four windows (%.2f%% apart)", r.model, r.longer, drift);
  if (ahead.stuck || (steady_limit > 0 && !(drift <= steady_limit)))
    b.error("the window is not in steady state: the reference model gives %.3f in it and %.3f after it", r.model, r.longer);
  b.check_quiescent("after the overwrite run");
  return r;
}

// The reference FTL alone on a drive's trace, with no block behind it: the fill, then
// overwrites in windows of a fortieth of a pass. Returns the write amplification of each window.
std::vector<double> model_windows(Bench& b, FtlModel& ftl, std::mt19937_64& trace, bool skewed, double passes) {
  const uint32_t max = b.cfg.max_lba;
  for (uint32_t lba = 0; lba < max; ++lba) ftl.write(lba);
  ftl.flush();
  ftl.quiesce();
  std::vector<double> out;
  const uint64_t size = max / 40;
  for (unsigned window = 0; window < unsigned(passes * 40) && !ftl.stuck; ++window) {
    uint64_t host = ftl.host_slots, moved = ftl.reloc_slots, pad = ftl.pad_slots;
    for (uint64_t i = 0; i < size; ++i) ftl.write(overwrite_lba(trace, max, skewed));
    uint64_t h = ftl.host_slots - host;
    out.push_back(h ? double(h + ftl.reloc_slots - moved + ftl.pad_slots - pad) / double(h) : 0.0);
  }
  if (ftl.stuck) b.error("the reference model ran out of free superblocks after %zu windows", out.size());
  return out;
}

double mean(const std::vector<double>& values, size_t from, size_t to) {
  to = std::min(to, values.size());
  double sum = 0;
  for (size_t i = from; i < to; ++i) sum += values[i];
  return to > from ? sum / double(to - from) : 0.0;
}

void print_windows(Bench& b, const char* what, const std::vector<double>& values) {
  std::string line;
  char text[16];
  for (size_t i = 0; i < values.size(); ++i) {
    snprintf(text, sizeof text, " %.2f", values[i]);
    line += text;
    if (i % 20 == 19 || i + 1 == values.size()) {
      b.note("%s, passes %.2f to %.2f:%s", what, double(i / 20) / 2, double(i + 1) / 40, line.c_str());
      line.clear();
    }
  }
}

constexpr double STEADY_WARM = 0.2, STEADY_WINDOW = 0.1;

void wa_uniform(Bench& b, unsigned superblocks, double warm_passes, double window_passes, double steady_limit) {
  GcGeometry g = wa_geometry();
  g.superblocks = superblocks;
  gc_bring_up(b, g);
  std::mt19937_64 trace(b.rng());
  WaResult r = overwrite_run(b, trace, warm_passes, window_passes, false, steady_limit);
  double diff = r.model > 0 ? 100.0 * std::fabs(r.block - r.model) / r.model : 100.0;
  printf("write amplification, uniform random 4 KiB overwrite after fill at 7%% over-provisioning, window of %.2f "
         "passes after %.2f: block %.3f, reference model %.3f, difference %.2f%% (target 3%%)\n",
         window_passes, warm_passes, r.block, r.model, diff);
  if (!(diff <= 3.0)) b.error("write amplification %.3f is %.2f%% away from the reference model's %.3f", r.block, diff, r.model);
}

// The fill of the full drive alone takes longer than the test list allows, so the test list
// compares the block with the reference model over the first 0.05 of a pass after the fill on a
// drive of 144 superblocks of the same shape, where the collector starts. The steady run is
// started by hand.
void test_wa_uniform(Bench& b) { wa_uniform(b, 144, 0, 0.05, 0); }

void test_wa_uniform_steady(Bench& b) { wa_uniform(b, wa_geometry().superblocks, STEADY_WARM, STEADY_WINDOW, 1.5); }

const char* SKEW_LINE = "write amplification, 80/20 trace: block ";

// Both builds must run the 80/20 trace within the test list, so it runs on a small drive at 25%,
// with the NAND times of the write amplification drive. The reference model alone gives a higher
// write amplification with the split than without on this drive.
GcGeometry skew_geometry() {
  GcGeometry g = wa_geometry();
  g.dies = 2;
  g.superblocks = 64;
  g.pages = 12;
  g.gc_start = 6;
  g.reserve = 3;
  g.over_provisioning = 0.25;
  g.policy = 1;
  g.hot_window = 0;
  return g;
}

void test_wa_skew(Bench& b) {
  gc_bring_up(b, skew_geometry());
  b.cfg.hot_window = uint64_t(b.cfg.max_lba) * 2;
  b.regs->write(reg::HOT_WINDOW_LO, uint32_t(b.cfg.hot_window));
  b.model->ftl = make_ftl(b.cfg);
  std::mt19937_64 trace(b.rng());
  WaResult r = overwrite_run(b, trace, 0.5, 0.5, true, 0);
  printf("%s%.3f, reference model %.3f (%s build)\n", SKEW_LINE, r.block, r.model,
         b.cfg.hot_cold ? "hot/cold split" : "no split");
  if (!b.cfg.hot_cold) return;

  // the build without the split ran the same trace first
  std::ifstream log(b.cfg.compare_log);
  double other = -1;
  for (std::string line; std::getline(log, line);)
    if (line.compare(0, strlen(SKEW_LINE), SKEW_LINE) == 0) other = std::atof(line.c_str() + strlen(SKEW_LINE));
  if (other <= 0) {
    b.error("no write amplification figure of the build without the split in '%s'", b.cfg.compare_log.c_str());
    return;
  }
  printf("write amplification, 80/20 trace: %.3f with the hot/cold split, %.3f without\n", r.block, other);
  if (!(r.block < other)) b.error("write amplification %.3f with the split is not below %.3f without it", r.block, other);
}

// The wait is measured over the window after the warm-up, where the collector runs in steady
// state. Static wear leveling starts at an erase-count spread of 2, so wear victims run in the
// window too (DR-12).
void test_place_wait(Bench& b) {
  GcGeometry g;
  g.superblocks = 48;
  g.over_provisioning = 0.25;
  g.gc_start = 6;
  g.reserve = 3;
  gc_bring_up(b, g);
  b.cfg.wl_spread = 2;
  b.regs->write(reg::WL_SPREAD, 2);
  std::mt19937_64 trace(b.rng());
  WaResult r = overwrite_run(b, trace, 0.2, 0.1, false, 0);
  printf("placement wait: largest %llu cycles from WRITE acceptance to its final record over %llu writes in steady "
         "state, queue depth 32 (target 50,000)\n",
         (unsigned long long)r.worst_wait, (unsigned long long)r.waits);
  if (r.warm_erases == 0) b.error("the collector erased nothing in the warm-up, so the window is not in steady state");
  if (r.waits == 0) b.error("no write was measured for the placement wait");
  if (r.worst_wait > 50000) b.error("a host write waited %llu cycles for placement", (unsigned long long)r.worst_wait);
}

// The reference model alone on the write amplification drive, which shows in seconds whether
// the steady run's window is in steady state.
void test_wa_model(Bench& b) {
  gc_configure(b, wa_geometry());
  std::mt19937_64 trace(b.rng());
  std::vector<double> windows = model_windows(b, *b.model->ftl, trace, false, 1 + STEADY_WARM + 5 * STEADY_WINDOW);
  print_windows(b, "reference model, uniform", windows);
  size_t from = size_t(std::lround(40 * STEADY_WARM)), to = from + size_t(std::lround(40 * STEADY_WINDOW));
  if (windows.size() < to + 4 * (to - from)) return;
  double window = mean(windows, from, to), longer = mean(windows, to, to + 4 * (to - from));
  double drift = 100.0 * std::fabs(window - longer) / longer;
  printf("write amplification of the reference model, uniform trace: %.3f in the steady run's window, %.3f over "
         "the next four windows (%.2f%% apart, limit 1.5%%), %.3f over the last pass\n",
         window, longer, drift, mean(windows, windows.size() - 40, windows.size()));
  if (!(drift <= 1.5)) b.error("the reference model is not in steady state in the steady run's window");
}

// The reference model alone on the 80/20 trace, with and without the split.
void test_wa_model_skew(Bench& b) {
  gc_configure(b, skew_geometry());
  b.cfg.hot_window = uint64_t(b.cfg.max_lba) * 2;
  std::mt19937_64 trace(b.rng());
  double figure[2], later[2];
  for (unsigned split = 0; split < 2; ++split) {
    b.cfg.hot_cold = split;
    std::unique_ptr<FtlModel> ftl = make_ftl(b.cfg);
    std::mt19937_64 same = trace;
    std::vector<double> windows = model_windows(b, *ftl, same, true, 2);
    print_windows(b, split ? "reference model, 80/20 with the split" : "reference model, 80/20 without the split",
                  windows);
    figure[split] = mean(windows, 20, 40);
    later[split] = mean(windows, 40, 80);
  }
  printf("write amplification of the reference model, 80/20 trace: %.3f with the hot/cold split and %.3f without "
         "over passes 0.5 to 1 (the window of the builds' comparison), %.3f and %.3f over passes 1 to 2\n",
         figure[1], figure[0], later[1], later[0]);
  if (!(figure[1] < figure[0])) b.error("the split does not lower the reference model's write amplification");
}

// Fills the drive and overwrites it until the collector has erased a superblock.
void warm_up(Bench& b, std::mt19937_64& trace) {
  fill(b, 32, 16);
  uint64_t erases = b.nand->erases_done;
  churn(b, trace, [&] { return b.nand->erases_done > erases + 4; }, 3000000, "a collected superblock");
}

// An overwrite of an lba whose slot the collector works on, at each step of the relocation. The
// collector is held for a bounded time only, because pacing may hold host writes meanwhile, so a
// step is tried on several slots until one overwrite completes inside the hold.
void test_gc_overwrite(Bench& b) {
  gc_bring_up(b, corner_geometry());
  std::mt19937_64 trace(b.rng());
  warm_up(b, trace);

  const char* names[3] = {"before the lookup", "between relocation read and program", "between program and CAS"};
  for (unsigned step = 0; step < 3; ++step) {
    unsigned inside = 0;
    for (unsigned attempt = 0; attempt < 6 && !inside; ++attempt) {
      bool caught = false;
      uint32_t target = 0;
      uint64_t held_job = 0;
      b.nand->hold_completion = [&](const Nand::Job& job) {
        if (caught) return job.id == held_job;
        bool match = step == 0   ? gc_summary_read(b, job)
                     : step == 1 ? relocation_read(b, job)
                                 : relocation_program(job);
        if (!match) return false;
        uint32_t ppa = job.ops[0].ppa;
        bool found = false;
        if (step == 0) {
          Ppa p = Ppa::from(ppa);
          for (uint32_t lba : live_lbas(b, b.model->superblock_of(p))) {
            Ppa q = Ppa::from(location(b, lba));
            if (q.channel == p.channel && q.die == p.die) {
              target = lba;
              found = true;
              break;
            }
          }
        } else if (step == 1) {
          const Nand::Buffer* buffer = b.nand->buffer(job.ops[0].handle);
          uint32_t lba = buffer ? Oob::from(buffer->oob).lba : NO_LBA;
          found = lba < b.cfg.max_lba && location(b, lba) == ppa;
          target = lba;
        } else {
          for (const ChOp& op : job.ops) {
            uint32_t lba = Oob::from(op.oob).lba;
            if (op.pad || lba >= b.cfg.max_lba || b.model->state(lba).kind != 1) continue;
            target = lba;
            found = true;
            break;
          }
        }
        if (!found) return false;
        caught = true;
        held_job = job.id;
        return true;
      };
      churn(b, trace, [&] { return caught; }, 3000000, names[step]);

      // the overwrite goes in at once, and the collector is released after at most 40,000 cycles
      uint64_t token_before = b.model->state(target).token;
      uint64_t id = submit(b, OPC_WRITE, target, 1, true);
      bool done = false;
      b.model->on_final = [&](const Model::Cmd& c) { done |= c.command.id == id; };
      uint64_t start = b.cycle;
      b.run_until([&] { return done || b.cycle - start > 40000; }, 50000, "overwrite under the hold");
      bool ordered = done;
      caught = false;
      b.nand->hold_completion = nullptr;
      b.run_until([&] { return done; }, 2000000, "overwrite after the hold");
      b.model->on_final = nullptr;
      if (b.model->state(target).token == token_before) b.error("overwrite of lba %u was not taken", target);
      submit(b, OPC_READ, target, 1);
      wait_idle(b, IDLE_WAIT);
      b.note("step %s, try %u: lba %u overwritten %s the held job completed", names[step], attempt, target,
             ordered ? "before" : "only after");
      inside += ordered;
    }
    // A held relocation program keeps its die's program slot, and pacing can hold the host until
    // its copy resolves, so the last step is reported when it cannot be steered.
    if (!inside && step < 2) b.error("no overwrite completed while the collector was held %s", names[step]);
    if (!inside && step == 2) b.note("step %s could not be steered: every overwrite waited for the held program", names[step]);
  }
  settle_all(b);
  b.check_quiescent("after overwrites at each relocation step");
  b.sweep_reads(0, b.cfg.max_lba, 64);
}

// Deallocates that meet writes still waiting in placement, while the collector paces host writes.
void test_gc_dealloc(Bench& b) {
  gc_bring_up(b, corner_geometry());
  std::mt19937_64 trace(b.rng());
  warm_up(b, trace);

  // a write, then its deallocate and a read, many times while relocation runs
  for (unsigned i = 0; i < 200; ++i) {
    wait_depth(b, 24, DEPTH_WAIT);
    uint32_t lba = uint32_t(trace() % b.cfg.max_lba);
    submit(b, OPC_WRITE, lba, 1);
    submit(b, OPC_DEALLOCATE, lba, 1);
    submit(b, OPC_READ, lba, 1);
    for (unsigned k = 0; k < 4; ++k) submit(b, OPC_WRITE, uint32_t(trace() % b.cfg.max_lba), 1);
  }
  wait_idle(b, IDLE_WAIT);
  settle_all(b);
  b.check_quiescent("after deallocates of writes in placement");

  // deallocates empty a claimed victim whose summary read is held
  bool caught = false;
  unsigned victim = 0;
  uint64_t held_job = 0;
  b.nand->hold_completion = [&](const Nand::Job& job) {
    if (caught) return job.id == held_job;
    if (!gc_summary_read(b, job)) return false;
    victim = b.model->superblock_of(Ppa::from(job.ops[0].ppa));
    if (live_lbas(b, victim).empty()) return false;
    caught = true;
    held_job = job.id;
    return true;
  };
  churn(b, trace, [&] { return caught; }, 3000000, "a victim with live data");
  wait_idle(b, IDLE_WAIT);
  std::vector<uint32_t> live = live_lbas(b, victim);
  b.note("deallocating the %zu live lbas of victim superblock %u", live.size(), victim);
  for (uint32_t lba : live) {
    wait_depth(b, 32, DEPTH_WAIT);
    submit(b, OPC_DEALLOCATE, lba, 1);
  }
  wait_idle(b, IDLE_WAIT);
  uint64_t erased_before = b.model->erased_superblocks[victim];
  caught = false;
  b.nand->hold_completion = nullptr;
  b.run_until([&] { return b.model->erased_superblocks[victim] > erased_before; }, 2000000, "erase of the emptied victim");
  settle_all(b);
  for (uint32_t lba : live) {
    wait_depth(b, 32, DEPTH_WAIT);
    submit(b, OPC_READ, lba, 1);
  }
  wait_idle(b, IDLE_WAIT);
  b.check_quiescent("after a victim was emptied by deallocates");
}

// DR-02: host reads of a victim wait on a slow die while an overwrite removes its last live slot.
void test_gc_slow_die(Bench& b) {
  GcGeometry g = corner_geometry();
  gc_bring_up(b, g);
  std::mt19937_64 trace(b.rng());
  warm_up(b, trace);
  settle_all(b);

  // a closed superblock with live data becomes the victim with one live slot left
  unsigned victim = 0;
  std::vector<uint32_t> live;
  for (unsigned sb = 1; sb < b.cfg.superblocks && !victim; ++sb) {
    unsigned state = sb_state(b, sb) & 7;
    live = live_lbas(b, sb);
    if ((state == 2 || state == 3) && live.size() > 1) victim = sb;
  }
  if (!victim) {
    b.error("no closed superblock with live data");
    return;
  }
  uint32_t last = live.back();
  live.pop_back();
  for (uint32_t lba : live) {
    wait_depth(b, 32, DEPTH_WAIT);
    submit(b, OPC_DEALLOCATE, lba, 1);
  }
  wait_idle(b, IDLE_WAIT);
  Ppa slow = Ppa::from(location(b, last));
  b.note("superblock %u keeps lba %u on ch%u die%u, whose host reads are held", victim, last, slow.channel, slow.die);

  // reads of the last slot wait on their die, then the overwrite empties the victim
  bool holding = true;
  b.nand->hold_start = [&](const Nand::Job& job) {
    HandleInfo* buffer = b.host->handle(job.ops[0].handle);
    if (!holding || job.op != NOP_READ || !buffer || buffer->use != HandleUse::HOST_READ) return false;
    Ppa p = Ppa::from(job.ops[0].ppa);
    return p.channel == slow.channel && p.die == slow.die;
  };
  for (unsigned i = 0; i < 3; ++i) submit(b, OPC_READ, last, 1);
  b.run(2000);
  submit(b, OPC_WRITE, last, 1, true);
  uint64_t erased_before = b.model->erased_superblocks[victim];
  b.regs->write(reg::GC_START, b.cfg.superblocks);
  b.run(100000);
  bool erased_while_held = b.model->erased_superblocks[victim] > erased_before;
  holding = false;
  b.regs->write(reg::GC_START, b.cfg.gc_start);
  wait_idle(b, IDLE_WAIT);
  b.nand->hold_start = nullptr;
  b.note("victim superblock %u %s while the reads were held", victim,
         erased_while_held ? "was erased" : "was not erased");
  settle_all(b);
  b.check_quiescent("after the slow-die reads");
}

// A program failure of a relocation group while the free pool sits at RESERVE. The error handler
// must re-place the failed slots, retire the block and lose no acknowledged write.
void test_gc_grown_bad(Bench& b) {
  gc_bring_up(b, corner_geometry());
  std::mt19937_64 trace(b.rng());
  warm_up(b, trace);

  // relocation reads wait, so host writes take the free pool down to the reserve
  bool starving = true;
  b.nand->hold_start = [&](const Nand::Job& job) { return starving && relocation_read(b, job); };
  uint64_t polled = b.cycle;
  bool at_reserve = false;
  churn(
      b, trace,
      [&] {
        if (b.cycle < polled + 5000) return false;
        polled = b.cycle;
        at_reserve = free_superblocks(b) <= b.cfg.reserve;
        return at_reserve;
      },
      3000000, "free pool at RESERVE", 16);

  // the next relocation program fails on one plane
  bool armed = true;
  uint32_t failed_ppa = 0;
  b.nand->fail_program = [&](const Nand::Job& job) -> unsigned {
    if (!armed || !relocation_program(job)) return 0;
    armed = false;
    failed_ppa = job.ops[0].ppa;
    return 1u << Ppa::from(job.ops[0].ppa).plane;
  };
  starving = false;
  b.run_until([&] { return !armed; }, 2000000, "a relocation program at the reserve");
  b.nand->hold_start = nullptr;
  b.note("relocation program at %s failed on its first plane", Ppa::from(failed_ppa).str().c_str());
  Model::LogEntry entry{0x04, 0, failed_ppa};
  b.model->expected_log.push_back(entry);
  ++b.model->log_total;
  wait_idle(b, IDLE_WAIT);
  b.nand->fail_program = nullptr;
  settle_all(b);
  b.check_quiescent("after a grown bad block in the relocation destination");
  b.sweep_reads(0, b.cfg.max_lba, 64);
}

// Overwrites with a FLUSH after every FLUSH_EVERY writes, against the same number of plain
// overwrites before them, for the metadata cost of frequent barriers.
constexpr unsigned FLUSH_EVERY = 4;

void test_flush_meta(Bench& b) {
  GcGeometry g;
  g.superblocks = 28;
  g.max_lba = 6144;
  g.t_read = 50;
  g.t_program = 400;
  g.t_erase = 300;
  gc_bring_up(b, g);
  std::mt19937_64 trace(b.rng());
  fill(b, 32, 16);
  settle_all(b);
  b.check_quiescent("after the fill");

  const uint64_t units = b.cfg.max_lba / 2 * b.scale;
  MetaCount from = meta_count(b);
  for (uint64_t i = 0; i < units; ++i) {
    wait_depth(b, 32, DEPTH_WAIT);
    submit(b, OPC_WRITE, uint32_t(trace() % b.cfg.max_lba), 1);
  }
  wait_idle(b, IDLE_WAIT);
  settle_all(b);
  b.check_quiescent("after the plain overwrites");
  print_metadata(b, "overwrites without FLUSH", from);

  from = meta_count(b);
  uint64_t flushes = 0;
  for (uint64_t i = 0; i < units; ++i) {
    wait_depth(b, 32, DEPTH_WAIT);
    submit(b, OPC_WRITE, uint32_t(trace() % b.cfg.max_lba), 1);
    if (i % FLUSH_EVERY == FLUSH_EVERY - 1) {
      wait_depth(b, 32, DEPTH_WAIT);
      submit(b, OPC_FLUSH, 0, 0);
      ++flushes;
    }
  }
  wait_idle(b, IDLE_WAIT);
  settle_all(b);
  b.check_quiescent("after the overwrites with FLUSH");
  b.note("%llu FLUSH commands, one after every %u writes", (unsigned long long)flushes, FLUSH_EVERY);
  print_metadata(b, "overwrites with a FLUSH after every 4 writes", from);

  b.sweep_reads(0, b.cfg.max_lba, 64);
  b.check_quiescent("after the read sweep");
}

}  // namespace

void add_gc_tests(std::map<std::string, TestFn>& table) {
  table["gc_fill"] = test_gc_fill;
  table["wa_uniform"] = test_wa_uniform;
  table["wa_uniform_steady"] = test_wa_uniform_steady;
  table["wa_skew"] = test_wa_skew;
  table["wa_model"] = test_wa_model;
  table["wa_model_skew"] = test_wa_model_skew;
  table["place_wait"] = test_place_wait;
  table["gc_overwrite"] = test_gc_overwrite;
  table["gc_dealloc"] = test_gc_dealloc;
  table["gc_slow_die"] = test_gc_slow_die;
  table["gc_grown_bad"] = test_gc_grown_bad;
  table["flush_meta"] = test_flush_meta;
}
