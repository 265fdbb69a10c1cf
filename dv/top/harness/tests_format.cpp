#include <cstdio>

#include "tb.h"

namespace {

constexpr unsigned LOG_ERASE_FAIL = 0x05, LOG_SB_LOST = 0x0E;
constexpr unsigned SB_RETIRED = 7;
constexpr uint64_t DEPTH_WAIT = 1000000, FORMAT_WAIT = 400000;

void power_on(Bench& b) {
  b.in_reset = true;
  b.reset_edges = 0;
  b.run(8);
  b.in_reset = false;
  b.reset_end_cycle = b.cycle;
  b.setup_registers();
}

unsigned format(Bench& b) {
  b.model->format();
  b.state_hint = ST_FORMATTING;
  if (b.regs->write(reg::CONTROL, 1u << 1) != 0) b.error("FORMAT start refused");
  uint64_t start = b.cycle;
  unsigned state = ST_FORMATTING;
  while ((state = b.state()) == ST_FORMATTING && b.cycle - start < FORMAT_WAIT) b.run(200);
  b.note("FORMAT left for state %u after %llu cycles", state, (unsigned long long)(b.cycle - start));
  return state;
}

uint32_t sb_status(Bench& b, unsigned sb) {
  b.regs->write(reg::SB_SELECT, sb);
  b.run(8);
  return b.regs->read(reg::SB_STATE);
}

struct Entry {
  unsigned code, info;
  uint32_t ppa;
};

std::vector<Entry> drain_log(Bench& b) {
  std::vector<Entry> out;
  for (unsigned count; (count = b.regs->read(reg::LOG_COUNT) & 63) != 0;)
    for (unsigned i = 0; i < count; ++i) {
      uint32_t head = b.regs->read(reg::LOG_HEAD0), ppa = b.regs->read(reg::LOG_HEAD2);
      b.regs->write(reg::LOG_POP, 1);
      out.push_back({head & 0xFF, head >> 12, ppa});
    }
  b.model->expected_log.clear();
  return out;
}

// Without spares, every erase of superblock 6 fails during FORMAT. The superblock must read
// retired once FORMAT is done, with one lost-superblock entry, and never be handed out.
void test_format_erase_lost(Bench& b) {
  constexpr unsigned TARGET = 6;
  Config& cfg = b.cfg;
  cfg.channels = 2;
  cfg.dies = 2;
  cfg.superblocks = 16;
  cfg.pages = 12;
  cfg.spares = 0;
  cfg.max_lba = 1024;
  cfg.ckpt_interval = 4;
  cfg.t_read = 40;
  cfg.t_program = 200;
  cfg.t_erase = 150;
  cfg.build_remap();
  cfg.layout();
  power_on(b);

  unsigned failed = 0, programs = 0;
  b.nand->fail_erase = [&](const Nand::Job& job) {
    if (Ppa::from(job.ops[0].ppa).block != TARGET) return false;
    ++failed;
    return true;
  };
  b.nand->on_accept = [&](const Nand::Job& job) {
    if (job.op != NOP_PROGRAM) return;
    for (const ChOp& op : job.ops)
      if (Ppa::from(op.ppa).block == TARGET && programs++ < 4)
        b.error("PROGRAM of %s after every erase of superblock %u failed", Ppa::from(op.ppa).str().c_str(), TARGET);
  };

  unsigned state = format(b);
  if (state != ST_READY) {
    b.error("FORMAT ended in state %u, expected ready", state);
    return;
  }
  unsigned present = cfg.channels * cfg.dies * PLANES;
  if (failed != present) b.error("%u erases of superblock %u failed during FORMAT, expected %u", failed, TARGET, present);

  uint32_t sb_state = sb_status(b, TARGET) & 7;
  if (sb_state != SB_RETIRED)
    b.error("superblock %u, whose every erase failed, reads SB_STATE %u after FORMAT, expected retired (7)", TARGET,
            sb_state);
  unsigned lost = 0, erase_fails = 0;
  for (const Entry& entry : drain_log(b)) {
    lost += entry.code == LOG_SB_LOST && (entry.info & 0x3FF) == TARGET;
    erase_fails += entry.code == LOG_ERASE_FAIL && Ppa::from(entry.ppa).block == TARGET;
  }
  b.note("superblock %u: %u erases failed, SB_STATE %u, %u erase failure and %u lost entries", TARGET, failed,
         sb_state, erase_fails, lost);
  if (lost != 1) b.error("%u LOG_SB_LOST entries name superblock %u after FORMAT, expected one", lost, TARGET);
  if (erase_fails != failed)
    b.error("%u erase failure entries name superblock %u, %u erases failed", erase_fails, TARGET, failed);
  b.nand->fail_erase = nullptr;

  // fill twice over so that the pool turns over
  b.regs->write(reg::IRQ_STATUS, 2);
  b.state_hint = ST_RUNNING;
  if (b.regs->write(reg::CONTROL, 1) != 0) b.error("ENABLE refused");
  for (unsigned pass = 0; pass < 2; ++pass)
    for (uint32_t lba = 0; lba < cfg.max_lba; lba += 8) {
      wait_depth(b, 16, DEPTH_WAIT);
      submit(b, OPC_WRITE, lba, 8, pass == 1 && lba % 64 == 0);
    }
  submit(b, OPC_FLUSH, 0, 0);
  b.settle(true, 1000000);
  sb_state = sb_status(b, TARGET) & 7;
  if (sb_state != SB_RETIRED)
    b.error("superblock %u reads SB_STATE %u at the quiet point, expected retired (7)", TARGET, sb_state);
  b.sweep_reads(0, cfg.max_lba, 32);
  b.nand->on_accept = nullptr;
}

}  // namespace

void add_format_tests(std::map<std::string, TestFn>& table) { table["format_erase_lost"] = test_format_erase_lost; }
