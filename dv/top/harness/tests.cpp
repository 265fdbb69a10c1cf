#include <algorithm>
#include <cstdio>

#include "tb.h"

namespace {

constexpr uint64_t IDLE_WAIT = 600000;

void wait_accepted(Bench& b) {
  b.run_until([&] { return b.host->queue.empty() && b.host->in_flight() > 0; }, 100000, "descriptor acceptance");
}

// Stray completions and responses of the current epoch each make a log entry. The log is drained
// as the run goes, every entry checked for its fields, and the totals are compared with the
// injected deliveries at the end.
struct StrayLog {
  uint64_t cpl = 0, axi = 0;
};

void drain_strays(Bench& b, StrayLog& seen) {
  unsigned count = b.regs->read(reg::LOG_COUNT) & 63;
  for (unsigned i = 0; i < count; ++i) {
    uint32_t h0 = b.regs->read(reg::LOG_HEAD0), h1 = b.regs->read(reg::LOG_HEAD1), h2 = b.regs->read(reg::LOG_HEAD2);
    b.regs->write(reg::LOG_POP, 1);
    unsigned code = h0 & 0xFF, source = (h0 >> 8) & 15, info = h0 >> 12;
    if (code == 0x0C) {
      unsigned channel = (h2 >> 16) & 15, tag = h2 & 0xFFFF;
      if (source != 9 || info || h1 || (h2 >> 20) || tag_epoch(uint16_t(tag)) != b.cfg.epoch ||
          (channel >= b.cfg.channels && channel != 15))
        b.error("stray completion entry 0x%08x 0x%08x 0x%08x has wrong fields", h0, h1, h2);
      ++seen.cpl;
    } else if (code == 0x0D) {
      if (source != 11 || (info & ~4u) || h1 || (h2 >> 10) || ((h2 >> 6) & 15) != b.cfg.epoch)
        b.error("stray response entry 0x%08x 0x%08x 0x%08x has wrong fields", h0, h1, h2);
      ++seen.axi;
    } else {
      auto& expected = b.model->expected_log;
      auto it = std::find_if(expected.begin(), expected.end(), [&](const Model::LogEntry& e) {
        return e.code == code && e.lba == h1 && e.ppa == h2;
      });
      if (it == expected.end()) b.error("unexpected error log entry code 0x%02x lba 0x%08x ppa 0x%08x", code, h1, h2);
      else expected.erase(it);
    }
  }
}

// random traffic with overlapping ranges and hot-lba rewrite bursts
struct Traffic {
  unsigned commands = 300;
  uint32_t hot_lbas = 24;
  uint32_t slot_budget = 3600;
  double p_write = 0.45, p_read = 0.35, p_dealloc = 0.12;
  bool inject_drops = false;
  StrayLog* strays = nullptr;
};

void random_traffic(Bench& b, const Traffic& t) {
  Model& m = *b.model;
  uint32_t max_lba = std::min<uint32_t>(b.cfg.max_lba, 4096);
  uint64_t units_issued = 0;
  for (unsigned n = 0; n < t.commands; ++n) {
    b.run_until([&] { return b.host->queue.size() < 6; }, 600000, "host queue");
    double r = double(b.rng() % 10000) / 10000.0;
    uint64_t used = m.host_slots + m.pad_slots + m.meta_slots + units_issued;
    bool room = used + 200 < t.slot_budget;
    Command c;
    c.reserved = uint32_t(b.rng());
    bool hot = b.chance(0.4);
    if (r < t.p_write && room) {
      c.opcode = OPC_WRITE;
      if (hot && b.chance(0.5)) {
        // burst of rewrites of one hot lba
        uint32_t lba = uint32_t(b.range(0, t.hot_lbas - 1));
        unsigned burst = unsigned(b.range(2, 6));
        for (unsigned k = 0; k + 1 < burst; ++k) {
          Command w;
          w.opcode = OPC_WRITE;
          w.lba = lba;
          w.count = 1;
          w.fua = b.chance(0.1);
          w.reserved = uint32_t(b.rng());
          b.host->submit(w);
          units_issued += 2;  // a rewrite burst can leave pads behind
        }
        c.lba = lba;
        c.count = 1;
      } else {
        c.count = uint32_t(b.range(1, 16));
        c.lba = uint32_t(b.range(0, max_lba - c.count));
        if (hot) c.lba = uint32_t(b.range(0, t.hot_lbas));
      }
      c.fua = b.chance(0.15);
      units_issued += c.count;
    } else if (r < t.p_write + t.p_read || !room) {
      c.opcode = OPC_READ;
      c.count = uint32_t(b.range(1, 24));
      c.lba = uint32_t(b.range(0, max_lba - c.count));
      if (hot) c.lba = uint32_t(b.range(0, t.hot_lbas));
    } else if (r < t.p_write + t.p_read + t.p_dealloc) {
      c.opcode = OPC_DEALLOCATE;
      c.count = uint32_t(b.range(1, 12));
      c.lba = uint32_t(b.range(0, max_lba - c.count));
      if (hot) c.lba = uint32_t(b.range(0, t.hot_lbas));
    } else {
      c.opcode = OPC_FLUSH;
      c.lba = uint32_t(b.rng());
      c.count = uint32_t(b.rng() & 0xFFFF);
      units_issued += 48;
    }
    b.host->submit(c);
    if (t.inject_drops && b.chance(0.35)) {
      unsigned ch = b.chance(0.8) ? unsigned(b.range(0, b.cfg.channels - 1)) : 15u;
      switch (b.range(0, 3)) {
        case 0: b.nand->inject_unknown(ch); break;
        case 1: b.nand->inject_retired(ch); break;
        case 2: b.ddr->inject_unknown_read_response(); break;
        default: b.ddr->inject_unknown_write_response(); break;
      }
    }
    b.run(b.range(0, 40));
    if (t.strays && n % 8 == 7) drain_strays(b, *t.strays);
  }
  wait_idle(b, IDLE_WAIT);
}

void backpressure(Bench& b) {
  b.host->p_cpl_ready = 0.7;
  b.host->p_hfree_ready = 0.5;
  b.host->p_cmd_valid = 0.8;
  b.ddr->jitter = 60;
  b.ddr->p_arready = 0.8;
  b.ddr->p_awready = 0.8;
  b.ddr->p_wready = 0.8;
  b.nand->p_op_ready = 0.7;
  b.nand->p_corrected = 0.1;
  b.regs->p_ready = 0.7;
}

uint32_t ppa_of(Bench& b, uint32_t lba) {
  Model::LbaState st = b.model->state(lba);
  auto it = b.model->writes.find(st.token);
  if (st.kind != 1 || it == b.model->writes.end() || !it->second.programmed) {
    b.error("lba %u has no programmed data for a directed read fault", lba);
    throw TestAbort{"setup"};
  }
  return it->second.ppa;
}

// registers

void check_register_defaults(Bench& b) {
  struct {
    uint32_t addr, value;
    const char* name;
  } table[] = {{reg::ID, 0x4D46544C, "ID"},
               {reg::VERSION, 0x00010000, "VERSION"},
               {reg::CONTROL, 0, "CONTROL"},
               {reg::STATUS, 0, "STATUS"},
               {reg::EPOCH, 0, "EPOCH"},
               {reg::IRQ_STATUS, 0, "IRQ_STATUS"},
               {reg::IRQ_ENABLE, 0, "IRQ_ENABLE"},
               {reg::GEO_CHANNELS, 16, "GEO_CHANNELS"},
               {reg::GEO_DIES, 8, "GEO_DIES"},
               {reg::GEO_SUPERBLOCKS, 1000, "GEO_SUPERBLOCKS"},
               {reg::GEO_SPARES, 24, "GEO_SPARES"},
               {reg::GEO_PAGES, 1536, "GEO_PAGES"},
               {reg::MAX_LBA, 0, "MAX_LBA"},
               {reg::SB_SELECT, 0, "SB_SELECT"},
               {reg::GC_POLICY, 0, "GC_POLICY"},
               {reg::GC_START, 8, "GC_START"},
               {reg::RESERVE, 4, "RESERVE"},
               {reg::PAD_IDLE, 4096, "PAD_IDLE"},
               {reg::HOT_WINDOW_LO, b.cfg.hot_cold ? 0x00010000u : 0u, "HOT_WINDOW_LO"},
               {reg::HOT_WINDOW_HI, 0, "HOT_WINDOW_HI"},
               {reg::WL_SPREAD, 1000, "WL_SPREAD"},
               {reg::REFRESH_BUCKET, 6, "REFRESH_BUCKET"},
               {reg::RD_LIMIT, b.cfg.read_disturb ? 100000u : 0u, "RD_LIMIT"},
               {reg::CKPT_INTERVAL, 64, "CKPT_INTERVAL"},
               {reg::AGE_LIMIT, 65536, "AGE_LIMIT"},
               {reg::MAINT_SHARE, 64, "MAINT_SHARE"},
               {reg::LOG_COUNT, 0, "LOG_COUNT"},
               {0x01C, 0, "unlisted 0x01C"},
               {0x3FC, 0, "unlisted 0x3FC"}};
  for (auto& r : table) {
    unsigned resp = 0;
    uint32_t got = b.regs->read(r.addr, &resp);
    if (got != r.value || resp != 0)
      b.error("%s reads 0x%08x (response %u) after reset, expected 0x%08x", r.name, got, resp, r.value);
  }
  for (uint32_t addr = reg::HOST_SLOTS; addr <= reg::LOG_LOST + 4; addr += 4)
    if (uint32_t got = b.regs->read(addr)) b.error("counter word 0x%03x reads 0x%x after reset", addr, got);

  // read-only registers ignore writes
  unsigned resp = b.regs->write(reg::ID, 0);
  if (resp != 0 || b.regs->read(reg::ID) != 0x4D46544C) b.error("write to ID answered %u or changed it", resp);
  resp = b.regs->write(reg::STATUS, 0xFF);
  if (resp != 0 || b.regs->read(reg::STATUS) != 0) b.error("write to STATUS answered %u or changed it", resp);

  // byte strobes
  b.regs->write(reg::PAD_IDLE, 0x11223344);
  b.regs->write(reg::PAD_IDLE, 0xAABBCCDD, 0x2);
  uint32_t got = b.regs->read(reg::PAD_IDLE);
  if (got != 0x1122CC44) b.error("PAD_IDLE reads 0x%08x after a write with strobe 0x2, expected 0x1122cc44", got);
  b.regs->write(reg::PAD_IDLE, 4096);
}

void check_locked(Bench& b) {
  // locked registers while ENABLE is set
  uint32_t before = b.regs->read(reg::GEO_PAGES);
  unsigned resp = b.regs->write(reg::GEO_PAGES, 24);
  if (resp != 2) b.error("write to locked GEO_PAGES while enabled answered %u, expected SLVERR", resp);
  if (b.regs->read(reg::GEO_PAGES) != before) b.error("locked GEO_PAGES changed while enabled");
  resp = b.regs->write(reg::EPOCH, (b.cfg.epoch + 1) & 15);
  if (resp != 2) b.error("write to locked EPOCH while enabled answered %u, expected SLVERR", resp);
  resp = b.regs->write(reg::CONTROL, 1 | (1u << 1));
  if (resp != 2) b.error("FORMAT start while running answered %u, expected SLVERR", resp);
  if ((b.regs->read(reg::STATUS) & 7) != ST_RUNNING) b.error("STATUS left running after a refused FORMAT");
}

// tests

void test_basic(Bench& b) {
  b.bring_up();
  check_locked(b);
  const uint32_t max = b.cfg.max_lba;

  submit(b, OPC_READ, 0, 8);
  wait_idle(b, IDLE_WAIT);
  submit(b, OPC_WRITE, 0, 16);
  wait_idle(b, IDLE_WAIT);
  submit(b, OPC_READ, 0, 16);
  submit(b, OPC_WRITE, 4, 4);
  submit(b, OPC_READ, 0, 16);
  submit(b, OPC_DEALLOCATE, 2, 2);
  submit(b, OPC_READ, 0, 8);
  wait_idle(b, IDLE_WAIT);
  submit(b, OPC_WRITE, 20, 4, true);
  submit(b, OPC_FLUSH, 0, 0);
  submit(b, OPC_READ, 16, 16);
  wait_idle(b, IDLE_WAIT);

  // handles wrap modulo 2^32
  Command wrap;
  wrap.opcode = OPC_WRITE;
  wrap.lba = 40;
  wrap.count = 16;
  wrap.handle = 0xFFFFFFF8u;
  b.host->submit(wrap);
  submit(b, OPC_READ, 40, 16);

  // same lba back to back: read after write, write after read, deallocate between
  submit(b, OPC_WRITE, 60, 1);
  submit(b, OPC_READ, 60, 1);
  submit(b, OPC_WRITE, 60, 1);
  submit(b, OPC_DEALLOCATE, 60, 1);
  submit(b, OPC_READ, 60, 1);
  submit(b, OPC_WRITE, 60, 1, true);
  submit(b, OPC_READ, 59, 3);

  // last lba and a long command
  submit(b, OPC_WRITE, max - 3, 3);
  submit(b, OPC_READ, max - 8, 8);
  submit(b, OPC_WRITE, 100, 200);
  submit(b, OPC_READ, 90, 220);
  submit(b, OPC_DEALLOCATE, 150, 50);
  submit(b, OPC_READ, 140, 70);
  wait_idle(b, IDLE_WAIT);

  // a lone write is sealed and padded after PAD_IDLE without a FLUSH
  submit(b, OPC_WRITE, 70, 1);
  wait_idle(b, IDLE_WAIT);
  uint64_t token = b.model->state(70).token;
  b.run_until([&] { return b.model->writes[token].freed; }, b.cfg.pad_idle + 3 * b.cfg.t_program + 20000,
              "programming of a partial group after PAD_IDLE");

  b.settle();
  b.check_quiescent("after directed traffic");
  b.sweep_reads(0, max, 64);
  b.check_quiescent("after the read sweep");
}

void test_registers(Bench& b) {
  b.in_reset = true;
  b.run(8);
  b.in_reset = false;
  b.reset_end_cycle = b.cycle;
  check_register_defaults(b);
  check_register_header(b);
  b.setup_registers();

  // interrupt on format done
  b.regs->write(reg::IRQ_ENABLE, 0x2);
  b.model->format();
  b.state_hint = ST_FORMATTING;
  b.regs->write(reg::CONTROL, 1u << 1);
  b.run_until([&] { return b.top_irq(); }, 600000, "format done interrupt");
  uint32_t st = b.regs->read(reg::STATUS);
  if ((st & 7) != ST_READY || !(st & 8)) b.error("STATUS 0x%x at the format done interrupt", st);
  b.regs->write(reg::IRQ_STATUS, 0x2);
  b.run(4);
  if (b.top_irq()) b.error("o_irq still high after IRQ_STATUS was cleared");
  b.state_hint = ST_RUNNING;
  b.regs->write(reg::CONTROL, 1);
  if ((b.regs->read(reg::STATUS) & 7) != ST_RUNNING) b.error("ENABLE did not enter the running state");

  submit(b, OPC_WRITE, 0, 32);
  submit(b, OPC_READ, 0, 32);
  wait_idle(b, IDLE_WAIT);

  // clearing ENABLE returns to ready and closes the host port
  b.regs->write(reg::CONTROL, 0);
  b.run_until([&] { return (b.regs->read(reg::STATUS) & 7) == ST_READY; }, 200000, "return to ready");
  b.state_hint = ST_READY;
  b.run(100);
  b.state_hint = ST_RUNNING;
  b.regs->write(reg::CONTROL, 1);
  b.settle();
  b.check_quiescent("register test");
}

void test_random(Bench& b) {
  b.bring_up();
  backpressure(b);
  Traffic t;
  t.commands = 250;
  for (unsigned phase = 0; phase < 3 * b.scale; ++phase) {
    random_traffic(b, t);
    b.settle();
    b.check_quiescent("random phase");
  }
  b.host->p_cpl_ready = 1.0;
  b.sweep_reads(0, b.cfg.max_lba, 48);
  b.check_quiescent("after the read sweep");
}

void test_errors(Bench& b) {
  b.bring_up();
  const uint32_t max = b.cfg.max_lba;
  submit(b, OPC_WRITE, 0, 32);
  wait_idle(b, IDLE_WAIT);

  // opcodes
  for (unsigned op = 4; op < 16; ++op) submit(b, op, uint32_t(b.range(0, max - 1)), unsigned(b.range(0, 4)));
  Command both;
  both.opcode = 7;
  both.count = 0;
  both.lba = max + 5;
  b.host->submit(both);

  // counts
  submit(b, OPC_READ, 0, 0);
  submit(b, OPC_WRITE, 0, 0);
  submit(b, OPC_DEALLOCATE, 0, 0);
  submit(b, OPC_WRITE, max + 10, 0);

  // ranges
  submit(b, OPC_READ, max, 1);
  submit(b, OPC_WRITE, max - 4, 5);
  submit(b, OPC_DEALLOCATE, 20, max);
  submit(b, OPC_DEALLOCATE, 0xFFFFFFFFu, 2);
  submit(b, OPC_READ, 0xFFFFFFF0u, 0x20);
  submit(b, OPC_WRITE, 8, 65535);
  submit(b, OPC_WRITE, 0xF0000000u, 1);

  // fields a FLUSH ignores
  submit(b, OPC_FLUSH, max + 100, 0);
  submit(b, OPC_FLUSH, 0xFFFFFFFFu, 0xFFFF);
  wait_idle(b, IDLE_WAIT);

  // a tag in progress: a FUA write of two full groups waits for its programs
  submit(b, OPC_WRITE, 100, 96, true, 5);
  wait_accepted(b);
  uint64_t errors_before = b.model->cmd_errors;
  submit(b, OPC_READ, 0, 1, false, 5);
  submit(b, 9, 0, 1, false, 5);
  submit(b, OPC_WRITE, 0, 0, false, 5);
  submit(b, OPC_DEALLOCATE, 0, 2, false, 5);
  submit(b, OPC_FLUSH, 0, 0, false, 5);
  wait_idle(b, IDLE_WAIT);
  if (b.model->cmd_errors - errors_before != 5)
    b.error("only %llu of the 5 descriptors with tag 5 met the command in progress",
            (unsigned long long)(b.model->cmd_errors - errors_before));

  // nothing changed: every lba still holds its data
  submit(b, OPC_READ, 0, 32);
  submit(b, OPC_READ, 100, 96);
  submit(b, OPC_READ, max - 8, 8);
  wait_idle(b, IDLE_WAIT);
  b.settle();
  b.check_quiescent("after command errors");
}

void test_poison(Bench& b) {
  b.cfg.max_lba = 262144;
  b.cfg.layout();
  b.bring_up();
  Model& m = *b.model;
  m.strict_poison = true;

  // mapped lbas, poisoned only where the table beat is sure to be read (no cache)
  submit(b, OPC_WRITE, 96, 8);
  b.settle();
  if (!b.cfg.map_cache) {
    b.ddr->slverr_read_beats.insert(m.table_beat(97));
    submit(b, OPC_READ, 97, 1);
    wait_idle(b, IDLE_WAIT);
    b.ddr->slverr_read_beats.clear();
    if (!m.poisoned_lbas.count(97)) b.error("lba 97 was not poisoned by the SLVERR on its mapping beat");
    submit(b, OPC_READ, 96, 8);
    wait_idle(b, IDLE_WAIT);
  }

  // unmapped lbas in a beat that no command touched since FORMAT
  const uint32_t far = 16003;
  b.ddr->slverr_read_beats.insert(m.table_beat(far));
  submit(b, OPC_READ, far, 1);
  wait_idle(b, IDLE_WAIT);
  b.ddr->slverr_read_beats.clear();
  bool served = false;
  for (auto& s : b.ddr->slverr_served) served |= s.beat == m.table_beat(far);
  if (!served)
    b.error("the READ of lba %u issued no read of its mapping beat 0x%llx, so SLVERR could not be injected", far,
            (unsigned long long)(m.table_beat(far) << 5));
  else if (!m.poisoned_lbas.count(far))
    b.error("lba %u was not poisoned by the SLVERR on its mapping beat", far);
  submit(b, OPC_READ, far - 3, 8);
  wait_idle(b, IDLE_WAIT);

  // the poison lasts through other traffic
  submit(b, OPC_WRITE, 300, 40);
  submit(b, OPC_READ, 300, 40);
  b.settle();
  submit(b, OPC_READ, far, 1);
  if (!b.cfg.map_cache) submit(b, OPC_READ, 97, 1);
  wait_idle(b, IDLE_WAIT);
  b.check_quiescent("while poisoned");

  // until rewritten or deallocated
  submit(b, OPC_WRITE, 97, 1);
  submit(b, OPC_DEALLOCATE, far, 1);
  submit(b, OPC_READ, 96, 8);
  submit(b, OPC_READ, far - 3, 8);
  wait_idle(b, IDLE_WAIT);

  // nand read faults on the host read path
  b.settle();
  NandFail uncorrectable;
  uncorrectable.status = CST_UNCORRECTABLE;
  b.nand->fail_read_at[ppa_of(b, 98)] = uncorrectable;
  submit(b, OPC_READ, 98, 1);
  wait_idle(b, IDLE_WAIT);
  NandFail oob;
  oob.corrupt_oob = true;
  b.nand->fail_read_at[ppa_of(b, 99)] = oob;
  submit(b, OPC_READ, 99, 1);
  wait_idle(b, IDLE_WAIT);
  NandFail corrected;
  corrected.status = CST_CORRECTED;
  corrected.bucket = 4;
  b.nand->fail_read_at[ppa_of(b, 100)] = corrected;
  submit(b, OPC_READ, 100, 1);
  wait_idle(b, IDLE_WAIT);
  if (!b.nand->fail_read_at.empty()) b.error("a directed NAND read fault was never reached");
  submit(b, OPC_READ, 96, 8);
  wait_idle(b, IDLE_WAIT);
  b.settle();
  b.check_quiescent("after poison and read faults");
}

void test_drops(Bench& b) {
  b.bring_up();
  backpressure(b);
  Traffic t;
  StrayLog strays;
  uint64_t cpl_base = b.nand->spurious_delivered, axi_base = b.ddr->spurious_delivered;
  t.commands = 250;
  t.inject_drops = true;
  t.strays = &strays;
  random_traffic(b, t);
  b.settle();
  b.note("dropped: %llu channel completions and %llu AXI responses injected",
         (unsigned long long)b.dropped_cpl_expected(), (unsigned long long)b.dropped_axi_expected());
  if (b.dropped_cpl_expected() < 10 || b.dropped_axi_expected() < 10)
    b.error("too few injected completions to check the drop counters");
  drain_strays(b, strays);
  uint64_t cpl_injected = b.nand->spurious_delivered - cpl_base, axi_injected = b.ddr->spurious_delivered - axi_base;
  if (strays.cpl != cpl_injected || strays.axi != axi_injected)
    b.error("%llu stray completions and %llu stray responses logged, %llu and %llu injected",
            (unsigned long long)strays.cpl, (unsigned long long)strays.axi, (unsigned long long)cpl_injected,
            (unsigned long long)axi_injected);
  if (b.regs->read64(reg::LOG_LOST) != 0) b.error("stray entries lost to a full log");
  b.model->log_total += cpl_injected + axi_injected;
  b.check_quiescent("after injected completions");
  b.sweep_reads(0, b.cfg.max_lba, 64);
}

void test_reset(Bench& b) {
  b.bring_up();
  backpressure(b);
  b.nand->p_corrected = 0;

  // traffic, then a reset of the block in the middle of it
  for (unsigned i = 0; i < 80; ++i) {
    submit(b, i % 3 == 2 ? OPC_READ : OPC_WRITE, uint32_t(b.range(0, 900)), uint32_t(b.range(1, 16)));
    b.run(b.range(0, 30));
  }
  b.run_until([&] { return b.nand->outstanding() > 0 && b.host->in_flight() > 0 && b.ddr->outstanding_reads() > 0; },
              200000, "traffic in flight");
  b.note("reset with %zu commands, %zu NAND jobs and %zu DRAM reads in flight", b.host->in_flight(),
         b.nand->outstanding(), b.ddr->outstanding_reads());
  b.host->queue.clear();
  uint64_t stale_cpl = b.nand->stale_delivered, stale_axi = b.ddr->stale_delivered;
  b.reset_block(6, [&] {
    // accesses on every port in the first cycle after reset
    b.regs->post_read(reg::ID);
    b.regs->post_write(reg::IRQ_ENABLE, 0x3);
    submit(b, OPC_WRITE, 5, 2);
  });
  b.step();
  if (!b.regs->ar_fired_at_start || !b.regs->aw_fired_at_start || !b.regs->w_fired_at_start)
    b.error("AXI4-Lite AR %d AW %d W %d accepted in the first cycle after reset, all expected",
            b.regs->ar_fired_at_start, b.regs->aw_fired_at_start, b.regs->w_fired_at_start);
  if (b.nand->stale_delivered - stale_cpl != NUM_CHANNELS)
    b.error("%llu of 16 channel completions taken in the first cycle after reset",
            (unsigned long long)(b.nand->stale_delivered - stale_cpl));
  if (b.ddr->stale_delivered - stale_axi != 2)
    b.error("%llu of the R and B responses taken in the first cycle after reset",
            (unsigned long long)(b.ddr->stale_delivered - stale_axi));
  b.nand->first_cycle_stale = false;
  b.ddr->first_cycle_stale = false;
  b.run_until([&] { return !b.regs->busy(); }, 1000, "register accesses after reset");
  if (b.regs->last_rdata != 0x4D46544C) b.error("ID read 0x%08x in the first cycle after reset", b.regs->last_rdata);
  if (b.regs->read(reg::IRQ_ENABLE) != 0x3) b.error("IRQ_ENABLE write after reset lost");
  b.regs->write(reg::IRQ_ENABLE, 0);
  if (b.state() != ST_IDLE) b.error("STATUS not idle after reset");
  if (b.regs->read(reg::EPOCH) != 0) b.error("EPOCH not back to 0 after reset");

  // new epoch, then the stale completions and responses of the old one
  b.cfg.epoch = 2;
  b.setup_registers();
  b.nand->hold_stale = false;
  b.ddr->hold_stale = false;
  b.run_until([&] { return b.nand->stale_pending() == 0 && b.ddr->stale_pending() == 0; }, 400000, "stale completions");
  b.format_and_enable();
  b.sweep_reads(0, b.cfg.max_lba, 128);
  random_traffic(b, Traffic{});
  b.settle();
  b.check_quiescent("after a block reset");

  // power cut in mid-traffic, then a new namespace
  for (unsigned i = 0; i < 60; ++i) {
    submit(b, i % 3 == 2 ? OPC_READ : OPC_WRITE, uint32_t(b.range(0, 900)), uint32_t(b.range(1, 16)));
    b.run(b.range(0, 30));
  }
  b.run_until([&] { return b.nand->outstanding() > 0 && b.host->in_flight() > 0; }, 200000, "traffic in flight");
  b.host->queue.clear();
  b.power_cut(6);
  b.cfg.epoch = 3;
  b.setup_registers();
  b.format_and_enable();
  b.sweep_reads(0, b.cfg.max_lba, 128);
  random_traffic(b, Traffic{});
  b.settle();
  b.check_quiescent("after a power cut");
}

void test_xlate_rate(Bench& b) {
  b.cfg.max_lba = 262144;
  b.cfg.layout();
  b.bring_up();
  b.ddr->latency = 150;
  b.ddr->jitter = 0;
  b.ddr->in_order = true;

  // unmapped lbas, one per mapping beat, none touched since FORMAT
  const unsigned total = 3000, first = 500, last = 2500;
  std::vector<uint64_t> finals;
  uint64_t reads_at_first = 0, reads_at_last = 0, valid_first = 0, stall_first = 0, valid_last = 0, stall_last = 0;
  size_t in_flight = 0;
  b.host->on_final = [&](uint64_t cycle) {
    finals.push_back(cycle);
    if (finals.size() == first) {
      reads_at_first = b.ddr->table_reads;
      valid_first = b.host->cmd_valid_cycles;
      stall_first = b.host->cmd_stall_cycles;
      b.ddr->reads_in_flight_max = 0;
    }
    if (finals.size() == last) {
      reads_at_last = b.ddr->table_reads;
      valid_last = b.host->cmd_valid_cycles;
      stall_last = b.host->cmd_stall_cycles;
      in_flight = b.ddr->reads_in_flight_max;
    }
  };
  for (unsigned i = 0; i < total; ++i) submit(b, OPC_READ, 8 * (i + 16), 1);
  wait_idle(b, IDLE_WAIT);
  b.host->on_final = nullptr;
  double cycles = double(finals[last - 1] - finals[first - 1]) / double(last - first);
  uint64_t misses = reads_at_last - reads_at_first;
  printf("read translation: %.2f cycles per translation over %u translations, %llu mapping reads (%s build)\n",
         cycles, last - first, (unsigned long long)misses, b.cfg.map_cache ? "cache" : "no cache");
  printf("read translation: at most %zu mapping reads in flight, descriptor port stalled %llu of %llu cycles with a descriptor waiting\n",
         in_flight, (unsigned long long)(stall_last - stall_first), (unsigned long long)(valid_last - valid_first));
  unsigned hits = 0;
  for (unsigned i = 0; i < total; ++i) hits += !b.ddr->table_beats_read.count(b.model->table_beat(8 * (i + 16)));
  if (hits) b.error("%u of %u translations read no mapping beat, so the run had cache hits", hits, total);
  if (cycles > 4.0) b.error("read translation takes %.2f cycles, the target is one every 4 cycles", cycles);
  b.settle(false);
  b.check_quiescent("after the translation run");
}

}  // namespace

const std::map<std::string, TestFn>& test_table() {
  static const std::map<std::string, TestFn> table = [] {
    std::map<std::string, TestFn> t = {
        {"registers", test_registers}, {"basic", test_basic},   {"errors", test_errors},
        {"poison", test_poison},       {"random", test_random}, {"drops", test_drops},
        {"reset", test_reset},         {"xlate_rate", test_xlate_rate}};
    add_gc_tests(t);
    add_err_tests(t);
    add_power_tests(t);
    add_weak_tests(t);
    add_stop_tests(t);
    add_port_tests(t);
    add_cut_tests(t);
    add_loss_tests(t);
    add_retire_tests(t);
    add_lost_blocks_tests(t);
    return t;
  }();
  return table;
}
