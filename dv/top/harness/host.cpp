#include "Vmft_top.h"
#include "tb.h"

Host::Host(Bench& bench) : bench_(bench), tag_busy(1024, 0), tag_freed_cycle(1024, 0) {}

HandleInfo* Host::handle(uint32_t value) {
  auto it = handles.find(value);
  return it == handles.end() ? nullptr : &it->second;
}

bool Host::range_free(uint32_t base, uint32_t count) const {
  for (uint32_t i = 0; i < count; ++i) {
    auto it = handles.find(base + i);
    if (it != handles.end() && it->second.use != HandleUse::FREE) return false;
  }
  return true;
}

// Host buffers come from a ring of 64K handles, so released handles are used again.
uint32_t Host::alloc_range(uint32_t count) {
  const uint32_t ring_base = 0x01000000u, ring_size = 0x10000u;
  for (unsigned tries = 0; tries < 64; ++tries) {
    if (cursor_ + count > ring_base + ring_size) cursor_ = ring_base;
    uint32_t base = cursor_;
    cursor_ += count;
    if (range_free(base, count)) return base;
  }
  return 0;
}

int Host::pick_tag() {
  for (unsigned tries = 0; tries < 4096; ++tries) {
    unsigned tag = unsigned(bench_.range(0, 1023));
    if (!tag_busy[tag] && tag_freed_cycle[tag] + 1 < bench_.cycle) return int(tag);
  }
  return -1;
}

uint64_t Host::submit(Command command) {
  static uint64_t next_id = 1;
  command.id = next_id++;
  queue.push_back(command);
  return command.id;
}

bool Host::prepare() {
  Command& c = queue.front();
  if (c.tag < 0) {
    int tag = pick_tag();
    if (tag < 0) return false;
    c.tag = tag;
  }
  if (c.handle < 0) {
    bool buffers = (c.opcode == OPC_READ || c.opcode == OPC_WRITE) && c.count > 0 && c.count <= 4096;
    if (buffers) {
      uint32_t base = alloc_range(c.count);
      if (!base) return false;
      c.handle = base;
    } else {
      c.handle = 0xF0000000u | uint32_t(bench_.rng() & 0x0FFFFFFF);
    }
  } else if ((c.opcode == OPC_READ || c.opcode == OPC_WRITE) && c.count <= 4096 &&
             !range_free(uint32_t(c.handle), c.count)) {
    return false;
  }
  current_ = c;
  queue.pop_front();
  uint32_t w[4] = {0, 0, 0, 0};
  set_bits(w, 0, 4, c.opcode);
  set_bits(w, 4, 1, c.fua);
  set_bits(w, 5, 3, c.reserved & 7);
  set_bits(w, 8, 10, unsigned(c.tag));
  set_bits(w, 18, 14, (c.reserved >> 3) & 0x3FFF);
  set_bits(w, 32, 32, c.lba);
  set_bits(w, 64, 16, c.count);
  set_bits(w, 80, 16, (c.reserved >> 17) & 0x7FFF);
  set_bits(w, 96, 32, uint32_t(c.handle));
  for (int i = 0; i < 4; ++i) raw_[i] = w[i];
  return true;
}

void Host::drive(Vmft_top* top) {
  bool live = !bench_.in_reset;
  if (!presenting_ && !queue.empty() && (bench_.in_reset || bench_.chance(p_cmd_valid)))
    presenting_ = prepare();
  top->i_cmd_valid = presenting_;
  for (int i = 0; i < 4; ++i) top->i_cmd[i] = presenting_ ? uint32_t(raw_[i]) : uint32_t(bench_.rng());

  cpl_ready_ = live && !cpl_hold && bench_.chance(p_cpl_ready);
  top->i_cpl_ready = cpl_ready_;
  hfree_ready_ = live && bench_.chance(p_hfree_ready);
  top->i_hfree_ready = hfree_ready_;

  bool offer = hal_enable && hal_given < hal_pool;
  top->i_hal_valid = offer;
  top->i_hal_handle = offer ? hal_next_ : uint32_t(bench_.rng());
}

void Host::sample(Vmft_top* top) {
  if ((top->o_cmd_ready || top->o_hal_ready) && !bench_.in_reset) {
    if (bench_.state_hint != ST_RUNNING && ready_reported_ != bench_.reset_end_cycle) {
      ready_reported_ = bench_.reset_end_cycle;
      bench_.error("o_cmd_ready %d o_hal_ready %d outside the running state", top->o_cmd_ready,
                   top->o_hal_ready);
    }
  }
  cmd_fire_ = presenting_ && top->o_cmd_ready;
  if (presenting_ && !bench_.in_reset) {
    ++cmd_valid_cycles;
    if (!top->o_cmd_ready) ++cmd_stall_cycles;
  }
  cpl_fire_ = top->o_cpl_valid && cpl_ready_;
  cpl_ = top->o_cpl;
  hfree_fire_ = top->o_hfree_valid && hfree_ready_;
  hfree_handle_ = top->o_hfree_handle;
  hal_fire_ = top->i_hal_valid && top->o_hal_ready;

  // payload held while valid waits
  if (cpl_held_ && !bench_.in_reset && (!top->o_cpl_valid || top->o_cpl != cpl_last_))
    bench_.error("completion record dropped or changed while waiting for ready");
  if (hfree_held_ && !bench_.in_reset && (!top->o_hfree_valid || top->o_hfree_handle != hfree_last_))
    bench_.error("handle release dropped or changed while waiting for ready");
  cpl_held_ = top->o_cpl_valid && !cpl_ready_ && !bench_.in_reset;
  cpl_last_ = top->o_cpl;
  hfree_held_ = top->o_hfree_valid && !hfree_ready_ && !bench_.in_reset;
  hfree_last_ = top->o_hfree_handle;
}

void Host::update() {
  if (cmd_fire_) {
    presenting_ = false;
    ++accepted;
    ++tag_busy[unsigned(current_.tag)];
    ++busy_;
    bench_.model->accept(current_, bench_.cycle);
    if (on_accept) on_accept(current_);
  }
  if (cpl_fire_) {
    unsigned tag = cpl_ & 0x3FF;
    bool final_record = cpl_ >> 31;
    bench_.model->record(cpl_, bench_.cycle);
    if (final_record) {
      if (tag_busy[tag]) {
        --tag_busy[tag];
        --busy_;
      }
      tag_freed_cycle[tag] = bench_.cycle;
      ++finals;
      last_final_cycle = bench_.cycle;
      if (on_final) on_final(bench_.cycle);
    }
  }
  if (hfree_fire_) bench_.model->handle_freed(hfree_handle_, bench_.cycle);
  if (hal_fire_) {
    hal_taken.insert(hal_next_);
    ++hal_next_;
    ++hal_given;
  }
}

void Host::block_reset() {
  // a reset empties the block's relocation pool, which then fills again
  hal_given = 0;
  for (auto& n : tag_busy) n = 0;
  busy_ = 0;
  for (auto& kv : handles) kv.second = HandleInfo{};
}

bool Host::idle() const { return queue.empty() && !presenting_ && in_flight() == 0; }

size_t Host::in_flight() const { return busy_; }
