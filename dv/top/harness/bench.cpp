#include <algorithm>
#include <cstdio>
#include <cstring>

#include "Vmft_top.h"
#include "tb.h"
#include "verilated.h"

Bench::Bench(VerilatedContext* context_, Vmft_top* top_, uint64_t seed, const Config& config)
    : context(context_), top(top_), cfg(config), rng(seed) {
  cfg.layout();
  ddr.reset(new Ddr(*this));
  nand.reset(new Nand(*this));
  host.reset(new Host(*this));
  regs.reset(new Regs(*this));
  model.reset(new Model(*this));
}

Bench::~Bench() = default;

void Bench::error(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  printf("[%llu] ERROR %s: %s\n", (unsigned long long)cycle, test_name.c_str(), text);
  fflush(stdout);
  if (++errors >= 40) throw TestAbort{"too many errors"};
}

void Bench::note(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  printf("[%llu] %s: %s\n", (unsigned long long)cycle, test_name.c_str(), text);
  fflush(stdout);
}

bool Bench::chance(double p) {
  if (p >= 1.0) return true;
  if (p <= 0.0) return false;
  return double(rng() >> 11) * (1.0 / 9007199254740992.0) < p;
}

uint64_t Bench::range(uint64_t lo, uint64_t hi) {
  if (hi <= lo) return lo;
  return lo + rng() % (hi - lo + 1);
}

void Bench::step() {
  if (each_cycle) each_cycle();
  top->i_clk = 0;
  top->i_rst_n = !in_reset;
  top->i_axi_rst_n = !in_reset || block_reset_only;
  ddr->drive(top);
  nand->drive(top);
  host->drive(top);
  regs->drive(top);
  top->eval();

  ddr->sample(top);
  nand->sample(top);
  host->sample(top);
  regs->sample(top);
  check_reset_outputs();

  // payload held while valid waits for ready
  // The DRAM controller is not reset with the block alone, so an AXI transfer offered before
  // such a reset must stay offered through it.
  if (in_reset && !block_reset_only) {
    for (unsigned i = 0; i < 3; ++i) stable_[i].held = false;
  } else {
    uint32_t ar[3] = {uint32_t(top->o_axi_araddr), uint32_t(top->o_axi_araddr >> 32), top->o_axi_arid};
    check_stable(0, top->o_axi_arvalid, top->i_axi_arready, ar, 3, "AR");
    uint32_t aw[3] = {uint32_t(top->o_axi_awaddr), uint32_t(top->o_axi_awaddr >> 32), top->o_axi_awid};
    check_stable(1, top->o_axi_awvalid, top->i_axi_awready, aw, 3, "AW");
    uint32_t w[10];
    for (int i = 0; i < 8; ++i) w[i] = top->o_axi_wdata[i];
    w[8] = top->o_axi_wstrb;
    w[9] = top->o_axi_wlast;
    check_stable(2, top->o_axi_wvalid, top->i_axi_wready, w, 10, "W");
  }
  if (in_reset) {
    for (unsigned i = 8; i < 8 + NUM_CHANNELS; ++i) stable_[i].held = false;
  } else {
    for (unsigned c = 0; c < NUM_CHANNELS; ++c) {
      uint32_t op[7];
      for (unsigned i = 0; i < 7; ++i)
        op[i] = uint32_t(get_bits(top->o_ch_op.data(), c * OP_BITS + 32 * i, i == 6 ? OP_BITS - 192 : 32));
      check_stable(8 + c, (top->o_ch_op_valid >> c) & 1, (top->i_ch_op_ready >> c) & 1, op, 7, "channel op");
    }
  }

  top->i_clk = 1;
  top->eval();
  if (in_reset) ++reset_edges;
  ddr->update();
  nand->update();
  host->update();
  regs->update();
  context->timeInc(1);
  if (context->gotError()) {
    context->gotError(false);
    context->gotFinish(false);
    error("assertion in the design failed (message above)%s", assertion_rule.c_str());
  }
  ++cycle;
}

void Bench::check_stable(unsigned which, bool valid, bool ready, const uint32_t* words, unsigned count,
                         const char* what) {
  Stable& s = stable_[which];
  if (s.held) {
    if (!valid) error("%s valid dropped before ready", what);
    else if (memcmp(s.payload.data(), words, 4 * count) != 0) error("%s payload changed while waiting for ready", what);
  }
  s.held = valid && !ready;
  s.payload.assign(words, words + count);
}

void Bench::check_reset_outputs() {
  if (!in_reset || reset_edges == 0) return;
  struct {
    const char* name;
    uint64_t value;
  } outs[] = {{"o_cmd_ready", top->o_cmd_ready},       {"o_cpl_valid", top->o_cpl_valid},
              {"o_hal_ready", top->o_hal_ready},       {"o_hfree_valid", top->o_hfree_valid},
              {"o_axi_arvalid", top->o_axi_arvalid},   {"o_axi_rready", top->o_axi_rready},
              {"o_axi_awvalid", top->o_axi_awvalid},   {"o_axi_wvalid", top->o_axi_wvalid},
              {"o_axi_bready", top->o_axi_bready},     {"o_ch_op_valid", top->o_ch_op_valid},
              {"o_ch_cpl_ready", top->o_ch_cpl_ready}, {"o_axil_awready", top->o_axil_awready},
              {"o_axil_wready", top->o_axil_wready},   {"o_axil_bvalid", top->o_axil_bvalid},
              {"o_axil_arready", top->o_axil_arready}, {"o_axil_rvalid", top->o_axil_rvalid}};
  for (auto& o : outs) {
    // only an AXI transfer offered before a reset of the block alone may stay offered in it
    unsigned held = std::string(o.name) == "o_axi_arvalid"   ? 0
                    : std::string(o.name) == "o_axi_awvalid" ? 1
                    : std::string(o.name) == "o_axi_wvalid"  ? 2
                                                             : 3;
    if (held < 3 && block_reset_only && stable_[held].held) continue;
    if (o.value) error("%s is 0x%llx while i_rst_n is low", o.name, (unsigned long long)o.value);
  }
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) step();
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  for (uint64_t i = 0; i < limit; ++i) {
    if (done()) return true;
    step();
  }
  if (done()) return true;
  error("watchdog: %s did not finish within %llu cycles", what, (unsigned long long)limit);
  note("NAND activity: %s", nand->activity().c_str());
  note("oldest command in progress: %s", model->oldest_in_progress().c_str());
  throw TestAbort{std::string("watchdog: ") + what};
}

void Bench::reset_block(unsigned cycles, const std::function<void()>& before_release) {
  in_reset = true;
  block_reset_only = true;
  reset_edges = 0;
  ddr->block_reset();
  nand->block_reset();
  host->block_reset();
  regs->block_reset();
  model->reset();
  state_hint = ST_IDLE;
  run(cycles);
  if (before_release) before_release();
  in_reset = false;
  block_reset_only = false;
  reset_end_cycle = cycle;
  stale_cpl_base = nand->stale_delivered + nand->spurious_delivered;
  stale_axi_base = ddr->stale_delivered + ddr->spurious_delivered;
  erases_base = nand->erases_done;
}

void Bench::power_cut(unsigned cycles) {
  in_reset = true;
  reset_edges = 0;
  ddr->power_cut();
  nand->power_cut();
  host->block_reset();
  regs->block_reset();
  model->reset();
  state_hint = ST_IDLE;
  run(cycles);
  in_reset = false;
  reset_end_cycle = cycle;
  stale_cpl_base = nand->stale_delivered + nand->spurious_delivered;
  stale_axi_base = ddr->stale_delivered + ddr->spurious_delivered;
  erases_base = nand->erases_done;
}

uint64_t Bench::dropped_cpl_expected() const {
  return nand->stale_delivered + nand->spurious_delivered - stale_cpl_base;
}

uint64_t Bench::dropped_axi_expected() const {
  return ddr->stale_delivered + ddr->spurious_delivered - stale_axi_base;
}

unsigned Bench::state() { return regs->read(reg::STATUS) & 7; }

bool Bench::top_irq() const { return top->o_irq; }

void Bench::setup_registers() {
  struct {
    uint32_t addr, value;
  } writes[] = {{reg::GEO_CHANNELS, cfg.channels},
                {reg::GEO_DIES, cfg.dies},
                {reg::GEO_SUPERBLOCKS, cfg.superblocks},
                {reg::GEO_SPARES, cfg.spares},
                {reg::GEO_PAGES, cfg.pages},
                {reg::MAX_LBA, cfg.max_lba},
                {reg::REGION_BASE_LO, uint32_t(cfg.region_base)},
                {reg::REGION_BASE_HI, uint32_t(cfg.region_base >> 32)},
                {reg::REGION_HANDLE_BASE, cfg.region_handle_base},
                {reg::TABLE_PAGE, cfg.table_page},
                {reg::SUMMARY_PAGE, cfg.summary_page},
                {reg::JOURNAL_PAGE, cfg.journal_page},
                {reg::REBUILD_PAGE, cfg.rebuild_page},
                {reg::REMAP_PAGE, cfg.remap_page},
                {reg::GC_PAGE, cfg.gc_page},
                {reg::PAD_IDLE, cfg.pad_idle},
                {reg::RESERVE, cfg.reserve},
                {reg::GC_START, cfg.gc_start},
                {reg::GC_POLICY, cfg.gc_policy},
                {reg::WL_SPREAD, cfg.wl_spread},
                {reg::EPOCH, cfg.epoch},
                {reg::CKPT_INTERVAL, cfg.ckpt_interval}};
  for (auto& w : writes) {
    unsigned resp = regs->write(w.addr, w.value);
    if (resp != 0) error("register write 0x%03x = 0x%x answered %u", w.addr, w.value, resp);
    uint32_t back = regs->read(w.addr);
    if (back != w.value) error("register 0x%03x reads 0x%x after writing 0x%x", w.addr, back, w.value);
  }

  // the hot window is a register of the hot/cold split only
  uint32_t window[2] = {uint32_t(cfg.hot_window), uint32_t(cfg.hot_window >> 32) & 0xFFFF};
  uint32_t window_addr[2] = {reg::HOT_WINDOW_LO, reg::HOT_WINDOW_HI};
  for (unsigned i = 0; i < 2; ++i) {
    regs->write(window_addr[i], window[i]);
    uint32_t back = regs->read(window_addr[i]);
    uint32_t want = cfg.hot_cold ? window[i] : 0;
    if (back != want) error("register 0x%03x reads 0x%x after writing 0x%x", window_addr[i], back, window[i]);
  }

  // firmware lays the block remap before FORMAT
  cfg.build_remap();
  uint64_t base = cfg.region_base + 4096ull * cfg.remap_page;
  ddr->write_bytes(base, reinterpret_cast<const uint8_t*>(cfg.remap.data()), 2 * cfg.remap.size());

  // spare rows, each spare at its own block number, 0xFFFF where the factory marked it bad
  for (unsigned block = 1024 - cfg.spares; block < 1024; ++block) {
    std::vector<uint16_t> row(512, uint16_t(block));
    for (unsigned plane = 0; plane < 512; ++plane)
      if (cfg.factory_bad.count({plane, block})) row[plane] = 0xFFFF;
    ddr->write_bytes(base + 1024ull * block, reinterpret_cast<const uint8_t*>(row.data()), 2 * row.size());
  }

  // and clears the read counters, a register of the read-disturb build only
  regs->write(reg::WEAR_PAGE, cfg.wear_page);
  uint32_t wear_back = regs->read(reg::WEAR_PAGE);
  if (wear_back != (cfg.read_disturb ? cfg.wear_page : 0u))
    error("WEAR_PAGE reads 0x%x after writing 0x%x", wear_back, cfg.wear_page);
  if (cfg.read_disturb) {
    static const uint8_t zeros[4096] = {};
    for (unsigned p = 0; p < 512; ++p)
      ddr->write_bytes(cfg.region_base + 4096ull * (cfg.wear_page + p), zeros, sizeof(zeros));
  }
}

void Bench::format_and_enable() {
  model->format();
  state_hint = ST_FORMATTING;
  unsigned resp = regs->write(reg::CONTROL, 1u << 1);
  if (resp != 0) error("FORMAT start answered %u", resp);
  uint64_t start = cycle;
  uint32_t status = 0;
  run_until(
      [&] {
        if (regs->busy()) return false;
        status = regs->read(reg::STATUS);
        if ((status & 7) == ST_READY) return true;
        if ((status & 7) != ST_FORMATTING) error("STATUS 0x%x during FORMAT", status);
        run(500);
        return false;
      },
      600000, "FORMAT");
  note("FORMAT took %llu cycles", (unsigned long long)(cycle - start));
  if (!(status & (1u << 3))) error("STATUS 0x%x after FORMAT without format done", status);
  uint32_t irq = regs->read(reg::IRQ_STATUS);
  if (!(irq & 2)) error("IRQ_STATUS 0x%x after FORMAT, format done bit not set", irq);
  regs->write(reg::IRQ_STATUS, 2);
  state_hint = ST_RUNNING;
  resp = regs->write(reg::CONTROL, 1);
  if (resp != 0) error("ENABLE answered %u", resp);
  status = regs->read(reg::STATUS);
  if ((status & 7) != ST_RUNNING) error("STATUS 0x%x after ENABLE, expected running", status);
}

void Bench::bring_up() {
  in_reset = true;
  reset_edges = 0;
  run(8);
  in_reset = false;
  reset_end_cycle = cycle;
  setup_registers();
  format_and_enable();
}

void Bench::settle(bool flush, uint64_t quiet_limit) {
  run_until([&] { return host->idle(); }, 600000, "commands in progress");
  if (flush) {
    Command f;
    f.opcode = OPC_FLUSH;
    host->submit(f);
    run_until([&] { return host->idle(); }, 600000, "FLUSH");
  }
  // quiet once the sequencers and dram have had nothing to do for a while, since the collector
  // keeps going after the host stops
  run_until(
      [&] {
        if (!nand->idle() || !ddr->idle() || cycle <= nand->last_activity + 4000) return false;
        for (auto& kv : model->writes)
          if (!kv.second.freed) return false;
        return true;
      },
      quiet_limit, "programs, handle releases and garbage collection after FLUSH");
  run(64);
}

void Bench::check_quiescent(const char* where) {
  note("quiescent checks (%s)", where);

  // handles
  for (auto& kv : model->writes)
    if (!kv.second.freed) error("write handle 0x%08x of lba %u never released", kv.second.handle, kv.second.lba);

  // counters
  struct {
    uint32_t addr;
    const char* name;
    uint64_t expected;
  } counters[] = {{reg::HOST_SLOTS, "HOST_SLOTS", model->host_slots},
                  {reg::RELOC_SLOTS, "RELOC_SLOTS", model->reloc_slots},
                  {reg::PAD_SLOTS, "PAD_SLOTS", model->pad_slots},
                  {reg::META_SLOTS, "META_SLOTS", model->meta_slots},
                  {reg::ERASES, "ERASES", nand->erases_done - erases_base},
                  {reg::CMD_ERRORS, "CMD_ERRORS", model->cmd_errors},
                  {reg::DROPPED_CPL, "DROPPED_CPL", dropped_cpl_expected()},
                  {reg::DROPPED_AXI, "DROPPED_AXI", dropped_axi_expected()},
                  {reg::LOG_ENTRIES, "LOG_ENTRIES", model->log_total}};
  for (auto& c : counters) {
    uint64_t got = regs->read64(c.addr);
    if (got != c.expected)
      error("%s reads %llu, expected %llu", c.name, (unsigned long long)got, (unsigned long long)c.expected);
  }

  // error log and interrupt
  unsigned count = regs->read(reg::LOG_COUNT) & 63;
  uint32_t irq_status = regs->read(reg::IRQ_STATUS), irq_enable = regs->read(reg::IRQ_ENABLE);
  if (bool(irq_status & 1) != (count > 0))
    error("IRQ_STATUS 0x%x with %u error log entries, bit 0 must show a non-empty log", irq_status, count);
  if (top->o_irq != ((irq_status & irq_enable & 15) != 0))
    error("o_irq %d with IRQ_STATUS 0x%x and IRQ_ENABLE 0x%x", top->o_irq, irq_status, irq_enable);
  std::vector<Model::LogEntry> expected = model->expected_log;
  if (count != std::min<size_t>(expected.size(), 32))
    error("LOG_COUNT %u, expected %zu entries", count, expected.size());
  for (unsigned i = 0; i < count; ++i) {
    uint32_t h0 = regs->read(reg::LOG_HEAD0), h1 = regs->read(reg::LOG_HEAD1), h2 = regs->read(reg::LOG_HEAD2);
    regs->write(reg::LOG_POP, 1);
    bool found = false;
    for (auto it = expected.begin(); it != expected.end(); ++it)
      if (it->code == (h0 & 0xFF) && it->lba == h1 && it->ppa == h2) {
        expected.erase(it);
        found = true;
        break;
      }
    if (!found) error("unexpected error log entry code 0x%02x lba 0x%08x ppa 0x%08x", h0 & 0xFF, h1, h2);
  }
  for (auto& e : expected) error("missing error log entry code 0x%02x lba %u ppa 0x%08x", e.code, e.lba, e.ppa);
  model->expected_log.clear();
  if (count && (regs->read(reg::LOG_COUNT) & 63) != 0) error("LOG_COUNT not 0 after popping every entry");
  if (count && (regs->read(reg::IRQ_STATUS) & 1)) error("IRQ_STATUS bit 0 still set with an empty log");

  // valid counts hold once no recount is wanted or running
  uint64_t recount_start = cycle;
  run_until(
      [&] {
        if (!(regs->read(reg::STATUS) & (1u << 6))) return true;
        run(2000);
        return false;
      },
      4000000, "valid-count recount");
  if (cycle - recount_start > 100) note("recount took %llu cycles", (unsigned long long)(cycle - recount_start));

  // valid counts and superblock states
  std::map<unsigned, unsigned> valid = model->expected_valid();
  unsigned bad_valid = 0, bad_state = 0;
  std::string first_valid, first_state;
  for (unsigned sb = 1; sb < cfg.superblocks; ++sb) {
    regs->write(reg::SB_SELECT, sb);
    run(10);
    uint32_t got = regs->read(reg::SB_VALID) & 0x1FFFF;
    uint32_t st = regs->read(reg::SB_STATE);
    unsigned want = valid.count(sb) ? valid[sb] : 0;
    char text[160];
    if (got != want && bad_valid++ < 3) {
      snprintf(text, sizeof text, " superblock %u reads %u, expected %u;", sb, got, want);
      first_valid += text;
    }
    unsigned s = st & 7, stream = (st >> 4) & 3;
    bool ok = true;
    if (model->sb_programmed.count(sb)) {
      auto& streams = model->sb_streams[sb];
      ok = (s == 1 || s == 2 || s == 3) && !(streams.size() == 1 && !streams.count(stream));
      snprintf(text, sizeof text, " superblock %u reads 0x%x, holds slots of stream %u;", sb, st,
               streams.empty() ? 0u : *streams.begin());
    } else if (model->erased_superblocks.count(sb)) {
      ok = s == 0 || s == 1;
      snprintf(text, sizeof text, " superblock %u reads 0x%x, collected and erased;", sb, st);
    } else {
      ok = s == 0 || s == 1;
      snprintf(text, sizeof text, " superblock %u reads 0x%x, holds no slot;", sb, st);
    }
    if (!ok && bad_state++ < 3) first_state += text;
  }
  if (bad_valid) error("SB_VALID differs from the mapping entries in %u superblocks:%s", bad_valid, first_valid.c_str());
  if (bad_state) error("SB_STATE wrong in %u superblocks:%s", bad_state, first_state.c_str());

  // the dram copy of the table is current without the cache
  if (!cfg.map_cache) {
    uint64_t base = cfg.region_base + 4096ull * cfg.table_page;
    unsigned shown = 0;
    auto check = [&](uint32_t lba) {
      uint32_t got = ddr->read32(base + 4ull * lba);
      uint32_t want = model->expected_entry(lba);
      if (got != want && shown++ < 8)
        error("mapping entry of lba %u is 0x%08x in dram, expected 0x%08x", lba, got, want);
    };
    if (cfg.max_lba <= 65536) {
      for (uint32_t lba = 0; lba < cfg.max_lba; ++lba) check(lba);
    } else {
      for (auto& kv : model->lbas) check(kv.first);
      for (unsigned i = 0; i < 4096; ++i) check(uint32_t(range(0, cfg.max_lba - 1)));
    }
  }
  model->prune();
}

void Bench::sweep_reads(uint32_t first, uint32_t count, uint32_t per_command) {
  for (uint32_t lba = first; lba < first + count; lba += per_command) {
    Command c;
    c.opcode = OPC_READ;
    c.lba = lba;
    c.count = std::min(per_command, first + count - lba);
    host->submit(c);
  }
  run_until([&] { return host->idle(); }, 1000000, "read sweep");
}
