#include "Vmft_top.h"
#include "tb.h"

Regs::Regs(Bench& bench) : bench_(bench) {}

void Regs::post_read(uint32_t addr) { reads_.push_back(Op{addr, 0, 0xF}); }

void Regs::post_write(uint32_t addr, uint32_t data, unsigned strb) { writes_.push_back(Op{addr, data, strb}); }

uint32_t Regs::read(uint32_t addr, unsigned* resp) {
  post_read(addr);
  bench_.run_until([&] { return reads_.empty(); }, 5000, "register read");
  if (resp) *resp = last_rresp;
  else if (last_rresp != 0)
    bench_.error("register read of 0x%03x answered with response %u", addr, last_rresp);
  return last_rdata;
}

unsigned Regs::write(uint32_t addr, uint32_t data, unsigned strb) {
  post_write(addr, data, strb);
  bench_.run_until([&] { return writes_.empty(); }, 5000, "register write");
  if (addr == reg::EPOCH && last_bresp == 0 && strb == 0xF) bench_.cfg.epoch = data & 15;
  return last_bresp;
}

uint64_t Regs::read64(uint32_t addr) {
  uint64_t lo = read(addr);
  uint64_t hi = read(addr + 4);
  return lo | (hi << 32);
}

void Regs::drive(Vmft_top* top) {
  bool live = !bench_.in_reset;
  const Op* rd = reads_.empty() ? nullptr : &reads_.front();
  const Op* wr = writes_.empty() ? nullptr : &writes_.front();
  arv_ = live && rd && !rd->addr_done;
  awv_ = live && wr && !wr->aw_done;
  wv_ = live && wr && !wr->w_done;
  bready_ = live && bench_.chance(p_ready);
  rready_ = live && bench_.chance(p_ready);
  top->i_axil_awvalid = awv_;
  top->i_axil_awaddr = wr ? wr->addr : uint32_t(bench_.rng() & 0xFFF);
  top->i_axil_wvalid = wv_;
  top->i_axil_wdata = wr ? wr->data : uint32_t(bench_.rng());
  top->i_axil_wstrb = wr ? wr->strb : unsigned(bench_.rng() & 0xF);
  top->i_axil_bready = bready_;
  top->i_axil_arvalid = arv_;
  top->i_axil_araddr = rd ? rd->addr : uint32_t(bench_.rng() & 0xFFF);
  top->i_axil_rready = rready_;
}

void Regs::sample(Vmft_top* top) {
  ar_fire_ = arv_ && top->o_axil_arready;
  aw_fire_ = awv_ && top->o_axil_awready;
  w_fire_ = wv_ && top->o_axil_wready;
  b_fire_ = top->o_axil_bvalid && bready_;
  r_fire_ = top->o_axil_rvalid && rready_;
  rdata_ = top->o_axil_rdata;
  rresp_ = top->o_axil_rresp;
  bresp_ = top->o_axil_bresp;
  if (bench_.cycle == bench_.reset_end_cycle && !bench_.in_reset) {
    ar_fired_at_start = ar_fire_;
    aw_fired_at_start = aw_fire_;
    w_fired_at_start = w_fire_;
  }
}

void Regs::update() {
  Op* rd = reads_.empty() ? nullptr : &reads_.front();
  Op* wr = writes_.empty() ? nullptr : &writes_.front();
  if (b_fire_) {
    if (!wr || !wr->aw_done || !wr->w_done) {
      bench_.error("AXI4-Lite write response without a completed write");
    } else {
      last_bresp = bresp_;
      writes_.pop_front();
      wr = nullptr;
    }
  }
  if (r_fire_) {
    if (!rd || !rd->addr_done) {
      bench_.error("AXI4-Lite read data without a read");
    } else {
      last_rdata = rdata_;
      last_rresp = rresp_;
      reads_.pop_front();
      rd = nullptr;
    }
  }
  if (ar_fire_) reads_.front().addr_done = true;
  if (aw_fire_) writes_.front().aw_done = true;
  if (w_fire_) writes_.front().w_done = true;
}

void Regs::block_reset() {
  reads_.clear();
  writes_.clear();
}
