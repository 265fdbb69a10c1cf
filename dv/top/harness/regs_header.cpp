#include "tb.h"

#include "../../../include/mft_regs.h"

// addresses of the header against the harness's own table of the interface specification
static_assert(MFT_ID == reg::ID, "ID");
static_assert(MFT_VERSION == reg::VERSION, "VERSION");
static_assert(MFT_CONTROL == reg::CONTROL, "CONTROL");
static_assert(MFT_STATUS == reg::STATUS, "STATUS");
static_assert(MFT_EPOCH == reg::EPOCH, "EPOCH");
static_assert(MFT_IRQ_STATUS == reg::IRQ_STATUS, "IRQ_STATUS");
static_assert(MFT_IRQ_ENABLE == reg::IRQ_ENABLE, "IRQ_ENABLE");
static_assert(MFT_GEO_CHANNELS == reg::GEO_CHANNELS, "GEO_CHANNELS");
static_assert(MFT_GEO_DIES == reg::GEO_DIES, "GEO_DIES");
static_assert(MFT_GEO_SUPERBLOCKS == reg::GEO_SUPERBLOCKS, "GEO_SUPERBLOCKS");
static_assert(MFT_GEO_SPARES == reg::GEO_SPARES, "GEO_SPARES");
static_assert(MFT_GEO_PAGES == reg::GEO_PAGES, "GEO_PAGES");
static_assert(MFT_MAX_LBA == reg::MAX_LBA, "MAX_LBA");
static_assert(MFT_REGION_BASE_LO == reg::REGION_BASE_LO, "REGION_BASE_LO");
static_assert(MFT_REGION_BASE_HI == reg::REGION_BASE_HI, "REGION_BASE_HI");
static_assert(MFT_REGION_HANDLE_BASE == reg::REGION_HANDLE_BASE, "REGION_HANDLE_BASE");
static_assert(MFT_TABLE_PAGE == reg::TABLE_PAGE, "TABLE_PAGE");
static_assert(MFT_SUMMARY_PAGE == reg::SUMMARY_PAGE, "SUMMARY_PAGE");
static_assert(MFT_JOURNAL_PAGE == reg::JOURNAL_PAGE, "JOURNAL_PAGE");
static_assert(MFT_REBUILD_PAGE == reg::REBUILD_PAGE, "REBUILD_PAGE");
static_assert(MFT_REMAP_PAGE == reg::REMAP_PAGE, "REMAP_PAGE");
static_assert(MFT_SB_SELECT == reg::SB_SELECT, "SB_SELECT");
static_assert(MFT_SB_VALID == reg::SB_VALID, "SB_VALID");
static_assert(MFT_SB_ERASES == reg::SB_ERASES, "SB_ERASES");
static_assert(MFT_SB_STATE == reg::SB_STATE, "SB_STATE");
static_assert(MFT_GC_PAGE == reg::GC_PAGE, "GC_PAGE");
static_assert(MFT_WEAR_PAGE == reg::WEAR_PAGE, "WEAR_PAGE");
static_assert(MFT_GC_POLICY == reg::GC_POLICY, "GC_POLICY");
static_assert(MFT_GC_START == reg::GC_START, "GC_START");
static_assert(MFT_RESERVE == reg::RESERVE, "RESERVE");
static_assert(MFT_PAD_IDLE == reg::PAD_IDLE, "PAD_IDLE");
static_assert(MFT_HOT_WINDOW_LO == reg::HOT_WINDOW_LO, "HOT_WINDOW_LO");
static_assert(MFT_HOT_WINDOW_HI == reg::HOT_WINDOW_HI, "HOT_WINDOW_HI");
static_assert(MFT_WL_SPREAD == reg::WL_SPREAD, "WL_SPREAD");
static_assert(MFT_REFRESH_BUCKET == reg::REFRESH_BUCKET, "REFRESH_BUCKET");
static_assert(MFT_RD_LIMIT == reg::RD_LIMIT, "RD_LIMIT");
static_assert(MFT_CKPT_INTERVAL == reg::CKPT_INTERVAL, "CKPT_INTERVAL");
static_assert(MFT_AGE_LIMIT == reg::AGE_LIMIT, "AGE_LIMIT");
static_assert(MFT_MAINT_SHARE == reg::MAINT_SHARE, "MAINT_SHARE");
static_assert(MFT_HOST_SLOTS == reg::HOST_SLOTS, "HOST_SLOTS");
static_assert(MFT_RELOC_SLOTS == reg::RELOC_SLOTS, "RELOC_SLOTS");
static_assert(MFT_PAD_SLOTS == reg::PAD_SLOTS, "PAD_SLOTS");
static_assert(MFT_META_SLOTS == reg::META_SLOTS, "META_SLOTS");
static_assert(MFT_ERASES == reg::ERASES, "ERASES");
static_assert(MFT_CMD_ERRORS == reg::CMD_ERRORS, "CMD_ERRORS");
static_assert(MFT_DROPPED_CPL == reg::DROPPED_CPL, "DROPPED_CPL");
static_assert(MFT_DROPPED_AXI == reg::DROPPED_AXI, "DROPPED_AXI");
static_assert(MFT_LOG_ENTRIES == reg::LOG_ENTRIES, "LOG_ENTRIES");
static_assert(MFT_LOG_LOST == reg::LOG_LOST, "LOG_LOST");
static_assert(MFT_LOG_COUNT == reg::LOG_COUNT, "LOG_COUNT");
static_assert(MFT_LOG_HEAD0 == reg::LOG_HEAD0, "LOG_HEAD0");
static_assert(MFT_LOG_HEAD1 == reg::LOG_HEAD1, "LOG_HEAD1");
static_assert(MFT_LOG_HEAD2 == reg::LOG_HEAD2, "LOG_HEAD2");
static_assert(MFT_LOG_POP == reg::LOG_POP, "LOG_POP");
static_assert(MFT_STATE_IDLE == ST_IDLE && MFT_STATE_FORMATTING == ST_FORMATTING &&
                  MFT_STATE_REBUILDING == ST_REBUILDING && MFT_STATE_READY == ST_READY &&
                  MFT_STATE_RUNNING == ST_RUNNING && MFT_STATE_FAILED == ST_FAILED,
              "block states");
static_assert(MFT_HST_OK == HST_OK && MFT_HST_DEALLOCATED == HST_DEALLOCATED &&
                  MFT_HST_MEDIA_ERROR == HST_MEDIA_ERROR && MFT_HST_BAD_OPCODE == HST_BAD_OPCODE &&
                  MFT_HST_BAD_COUNT == HST_BAD_COUNT && MFT_HST_BAD_RANGE == HST_BAD_RANGE &&
                  MFT_HST_TAG_IN_USE == HST_TAG_IN_USE && MFT_HST_INTERNAL_ERROR == HST_INTERNAL_ERROR,
              "completion status");

// error log codes and sources, as the interface specification numbers them
static_assert(MFT_LOG_UNCORRECTABLE_READ == 0x01 && MFT_LOG_POISON == 0x02 && MFT_LOG_AXI_ERROR == 0x03 &&
                  MFT_LOG_PROGRAM_FAIL == 0x04 && MFT_LOG_ERASE_FAIL == 0x05 && MFT_LOG_BAD_OOB == 0x06 &&
                  MFT_LOG_PARKED == 0x07 && MFT_LOG_RELOC_UNCORRECTABLE == 0x08 && MFT_LOG_SCAN_SKIP == 0x09 &&
                  MFT_LOG_REBUILD_ERROR == 0x0A && MFT_LOG_POISON_READ == 0x0B && MFT_LOG_STRAY_CPL == 0x0C &&
                  MFT_LOG_STRAY_AXI == 0x0D && MFT_LOG_FATAL == 0x80,
              "error log codes");
static_assert(MFT_SRC_INTAKE == 0 && MFT_SRC_HAZARD == 1 && MFT_SRC_XLATE == 2 && MFT_SRC_PLACE == 3 &&
                  MFT_SRC_BLKMGR == 4 && MFT_SRC_GC == 5 && MFT_SRC_WEAR == 6 && MFT_SRC_JOURNAL == 7 &&
                  MFT_SRC_REBUILD == 8 && MFT_SRC_SCHED == 9 && MFT_SRC_ERRH == 10 && MFT_SRC_AXI == 11,
              "error log sources");
static_assert(MFT_LOG_STRAY_CPL_CHANNEL_SHIFT == 16 && MFT_LOG_STRAY_CPL_CHANNEL_MASK == 0xF &&
                  MFT_LOG_STRAY_CPL_TAG_MASK == 0xFFFF && MFT_LOG_STRAY_AXI_ID_MASK == 0x3FF &&
                  MFT_LOG_INFO_WRITE == 4 && MFT_LOG_INFO_RESP_MASK == 3,
              "error log fields");

// Every register the header names is read after reset against the header's value, and every
// writable field is written with all ones in the idle state, which must read back as the
// header's mask, and then restored.
void check_register_header(Bench& b) {
  const bool hc = b.cfg.hot_cold, rd = b.cfg.read_disturb;
  struct {
    uint32_t addr, reset;
    const char* name;
  } resets[] = {{MFT_ID, MFT_ID_VALUE, "MFT_ID"},
                {MFT_VERSION, MFT_VERSION_VALUE, "MFT_VERSION"},
                {MFT_CONTROL, 0, "MFT_CONTROL"},
                {MFT_STATUS, MFT_STATE_IDLE << MFT_STATUS_STATE_SHIFT, "MFT_STATUS"},
                {MFT_EPOCH, 0, "MFT_EPOCH"},
                {MFT_IRQ_STATUS, 0, "MFT_IRQ_STATUS"},
                {MFT_IRQ_ENABLE, 0, "MFT_IRQ_ENABLE"},
                {MFT_GEO_CHANNELS, MFT_GEO_CHANNELS_RESET, "MFT_GEO_CHANNELS"},
                {MFT_GEO_DIES, MFT_GEO_DIES_RESET, "MFT_GEO_DIES"},
                {MFT_GEO_SUPERBLOCKS, MFT_GEO_SUPERBLOCKS_RESET, "MFT_GEO_SUPERBLOCKS"},
                {MFT_GEO_SPARES, MFT_GEO_SPARES_RESET, "MFT_GEO_SPARES"},
                {MFT_GEO_PAGES, MFT_GEO_PAGES_RESET, "MFT_GEO_PAGES"},
                {MFT_MAX_LBA, 0, "MFT_MAX_LBA"},
                {MFT_REGION_BASE_LO, 0, "MFT_REGION_BASE_LO"},
                {MFT_REGION_BASE_HI, 0, "MFT_REGION_BASE_HI"},
                {MFT_REGION_HANDLE_BASE, 0, "MFT_REGION_HANDLE_BASE"},
                {MFT_TABLE_PAGE, 0, "MFT_TABLE_PAGE"},
                {MFT_SUMMARY_PAGE, 0, "MFT_SUMMARY_PAGE"},
                {MFT_JOURNAL_PAGE, 0, "MFT_JOURNAL_PAGE"},
                {MFT_REBUILD_PAGE, 0, "MFT_REBUILD_PAGE"},
                {MFT_REMAP_PAGE, 0, "MFT_REMAP_PAGE"},
                {MFT_GC_PAGE, 0, "MFT_GC_PAGE"},
                {MFT_WEAR_PAGE, 0, "MFT_WEAR_PAGE"},
                {MFT_SB_SELECT, 0, "MFT_SB_SELECT"},
                {MFT_GC_POLICY, MFT_GC_POLICY_GREEDY, "MFT_GC_POLICY"},
                {MFT_GC_START, MFT_GC_START_RESET, "MFT_GC_START"},
                {MFT_RESERVE, MFT_RESERVE_RESET, "MFT_RESERVE"},
                {MFT_PAD_IDLE, MFT_PAD_IDLE_RESET, "MFT_PAD_IDLE"},
                {MFT_HOT_WINDOW_LO, hc ? MFT_HOT_WINDOW_LO_RESET : 0u, "MFT_HOT_WINDOW_LO"},
                {MFT_HOT_WINDOW_HI, 0, "MFT_HOT_WINDOW_HI"},
                {MFT_WL_SPREAD, MFT_WL_SPREAD_RESET, "MFT_WL_SPREAD"},
                {MFT_REFRESH_BUCKET, MFT_REFRESH_BUCKET_RESET, "MFT_REFRESH_BUCKET"},
                {MFT_RD_LIMIT, rd ? MFT_RD_LIMIT_RESET : 0u, "MFT_RD_LIMIT"},
                {MFT_CKPT_INTERVAL, MFT_CKPT_INTERVAL_RESET, "MFT_CKPT_INTERVAL"},
                {MFT_AGE_LIMIT, MFT_AGE_LIMIT_RESET, "MFT_AGE_LIMIT"},
                {MFT_MAINT_SHARE, MFT_MAINT_SHARE_RESET, "MFT_MAINT_SHARE"},
                {MFT_LOG_COUNT, 0, "MFT_LOG_COUNT"},
                {MFT_LOG_HEAD0, 0, "MFT_LOG_HEAD0"},
                {MFT_LOG_HEAD1, 0, "MFT_LOG_HEAD1"},
                {MFT_LOG_HEAD2, 0, "MFT_LOG_HEAD2"}};
  for (auto& r : resets) {
    unsigned resp = 0;
    uint32_t got = b.regs->read(r.addr, &resp);
    if (got != r.reset || resp != 0)
      b.error("%s reads 0x%08x (response %u) after reset, the header gives 0x%08x", r.name, got, resp,
              r.reset);
  }

  const uint32_t counters[] = {MFT_HOST_SLOTS, MFT_RELOC_SLOTS, MFT_PAD_SLOTS,   MFT_META_SLOTS,
                               MFT_ERASES,     MFT_CMD_ERRORS,  MFT_DROPPED_CPL, MFT_DROPPED_AXI,
                               MFT_LOG_ENTRIES, MFT_LOG_LOST};
  for (uint32_t c : counters) {
    uint32_t low = b.regs->read(c), high = b.regs->read(c + MFT_COUNTER_HI);
    if (low != 0 || high != 0) b.error("counter at 0x%03x reads 0x%08x%08x after reset", c, high, low);
  }

  struct {
    uint32_t addr, mask, reset;
    bool present;
    const char* name;
  } fields[] = {{MFT_EPOCH, MFT_EPOCH_MASK, 0, true, "MFT_EPOCH"},
                {MFT_IRQ_ENABLE, MFT_IRQ_MASK, 0, true, "MFT_IRQ_ENABLE"},
                {MFT_GEO_CHANNELS, MFT_GEO_CHANNELS_MASK, MFT_GEO_CHANNELS_RESET, true, "MFT_GEO_CHANNELS"},
                {MFT_GEO_DIES, MFT_GEO_DIES_MASK, MFT_GEO_DIES_RESET, true, "MFT_GEO_DIES"},
                {MFT_GEO_SUPERBLOCKS, MFT_GEO_SUPERBLOCKS_MASK, MFT_GEO_SUPERBLOCKS_RESET, true,
                 "MFT_GEO_SUPERBLOCKS"},
                {MFT_GEO_SPARES, MFT_GEO_SPARES_MASK, MFT_GEO_SPARES_RESET, true, "MFT_GEO_SPARES"},
                {MFT_GEO_PAGES, MFT_GEO_PAGES_MASK, MFT_GEO_PAGES_RESET, true, "MFT_GEO_PAGES"},
                {MFT_REGION_BASE_LO, MFT_REGION_BASE_LO_MASK, 0, true, "MFT_REGION_BASE_LO"},
                {MFT_REGION_BASE_HI, MFT_REGION_BASE_HI_MASK, 0, true, "MFT_REGION_BASE_HI"},
                {MFT_SB_SELECT, MFT_SB_SELECT_MASK, 0, true, "MFT_SB_SELECT"},
                {MFT_GC_POLICY, MFT_GC_POLICY_MASK, 0, true, "MFT_GC_POLICY"},
                {MFT_GC_START, MFT_GC_START_MASK, MFT_GC_START_RESET, true, "MFT_GC_START"},
                {MFT_RESERVE, MFT_RESERVE_MASK, MFT_RESERVE_RESET, true, "MFT_RESERVE"},
                {MFT_HOT_WINDOW_HI, MFT_HOT_WINDOW_HI_MASK, 0, hc, "MFT_HOT_WINDOW_HI"},
                {MFT_WL_SPREAD, MFT_WL_SPREAD_MASK, MFT_WL_SPREAD_RESET, true, "MFT_WL_SPREAD"},
                {MFT_REFRESH_BUCKET, MFT_REFRESH_BUCKET_MASK, MFT_REFRESH_BUCKET_RESET, true,
                 "MFT_REFRESH_BUCKET"},
                {MFT_CKPT_INTERVAL, MFT_CKPT_INTERVAL_MASK, MFT_CKPT_INTERVAL_RESET, true,
                 "MFT_CKPT_INTERVAL"},
                {MFT_MAINT_SHARE, MFT_MAINT_SHARE_MASK, MFT_MAINT_SHARE_RESET, true, "MFT_MAINT_SHARE"},
                {MFT_WEAR_PAGE, 0xFFFFFFFFu, 0, rd, "MFT_WEAR_PAGE"}};
  for (auto& f : fields) {
    b.regs->write(f.addr, 0xFFFFFFFFu);
    uint32_t got = b.regs->read(f.addr);
    uint32_t want = f.present ? f.mask : 0u;
    if (got != want) b.error("%s reads 0x%08x after writing all ones, the header's mask is 0x%08x", f.name, got, want);
    b.regs->write(f.addr, f.reset);
  }
  if ((b.regs->read(MFT_STATUS) & MFT_STATUS_STATE_MASK) != MFT_STATE_IDLE) b.error("STATUS left the idle state");
}
