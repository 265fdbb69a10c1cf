#ifndef MFT_REGS_H
#define MFT_REGS_H

/* Manaslu-FTL register map, as in the interface specification, section Registers.
 * Offsets are bytes from the base of the AXI4-Lite window. Every register is 32 bits. */

#include <stdint.h>

#define MFT_ID                  0x000u
#define MFT_VERSION             0x004u
#define MFT_CONTROL             0x008u
#define MFT_STATUS              0x00Cu
#define MFT_EPOCH               0x010u
#define MFT_IRQ_STATUS          0x014u
#define MFT_IRQ_ENABLE          0x018u
#define MFT_GEO_CHANNELS        0x020u
#define MFT_GEO_DIES            0x024u
#define MFT_GEO_SUPERBLOCKS     0x028u
#define MFT_GEO_SPARES          0x02Cu
#define MFT_GEO_PAGES           0x030u
#define MFT_MAX_LBA             0x034u
#define MFT_REGION_BASE_LO      0x040u
#define MFT_REGION_BASE_HI      0x044u
#define MFT_REGION_HANDLE_BASE  0x048u
#define MFT_TABLE_PAGE          0x04Cu
#define MFT_SUMMARY_PAGE        0x050u
#define MFT_JOURNAL_PAGE        0x054u
#define MFT_REBUILD_PAGE        0x058u
#define MFT_REMAP_PAGE          0x05Cu
#define MFT_GC_PAGE             0x070u
#define MFT_WEAR_PAGE           0x074u
#define MFT_SB_SELECT           0x060u
#define MFT_SB_VALID            0x064u
#define MFT_SB_ERASES           0x068u
#define MFT_SB_STATE            0x06Cu
#define MFT_GC_POLICY           0x080u
#define MFT_GC_START            0x084u
#define MFT_RESERVE             0x088u
#define MFT_PAD_IDLE            0x08Cu
#define MFT_HOT_WINDOW_LO       0x090u
#define MFT_HOT_WINDOW_HI       0x094u
#define MFT_WL_SPREAD           0x098u
#define MFT_REFRESH_BUCKET      0x09Cu
#define MFT_RD_LIMIT            0x0A0u
#define MFT_CKPT_INTERVAL       0x0A4u
#define MFT_AGE_LIMIT           0x0A8u
#define MFT_MAINT_SHARE         0x0ACu

/* 64-bit counters: low word at the offset, high word at offset + 4. Reading the low word
 * latches the high word, which the next read of the high word returns. */
#define MFT_HOST_SLOTS          0x100u
#define MFT_RELOC_SLOTS         0x108u
#define MFT_PAD_SLOTS           0x110u
#define MFT_META_SLOTS          0x118u
#define MFT_ERASES              0x120u
#define MFT_CMD_ERRORS          0x128u
#define MFT_DROPPED_CPL         0x130u
#define MFT_DROPPED_AXI         0x138u
#define MFT_LOG_ENTRIES         0x140u
#define MFT_LOG_LOST            0x148u
#define MFT_COUNTER_HI          0x004u

#define MFT_LOG_COUNT           0x200u
#define MFT_LOG_HEAD0           0x204u
#define MFT_LOG_HEAD1           0x208u
#define MFT_LOG_HEAD2           0x20Cu
#define MFT_LOG_POP             0x210u

/* values */
#define MFT_ID_VALUE            0x4D46544Cu
#define MFT_VERSION_VALUE       0x00010000u

/* CONTROL */
#define MFT_CONTROL_ENABLE      (1u << 0)
#define MFT_CONTROL_FORMAT      (1u << 1)
#define MFT_CONTROL_REBUILD     (1u << 2)

/* STATUS */
#define MFT_STATUS_STATE_SHIFT  0
#define MFT_STATUS_STATE_MASK   0x7u
#define MFT_STATUS_FORMAT_DONE  (1u << 3)
#define MFT_STATUS_REBUILD_DONE (1u << 4)
#define MFT_STATUS_FATAL        (1u << 5)
#define MFT_STATUS_RECOUNT      (1u << 6)

#define MFT_STATE_IDLE          0u
#define MFT_STATE_FORMATTING    1u
#define MFT_STATE_REBUILDING    2u
#define MFT_STATE_READY         3u
#define MFT_STATE_RUNNING       4u
#define MFT_STATE_FAILED        5u

/* IRQ_STATUS and IRQ_ENABLE */
#define MFT_IRQ_LOG             (1u << 0)
#define MFT_IRQ_FORMAT_DONE     (1u << 1)
#define MFT_IRQ_REBUILD_DONE    (1u << 2)
#define MFT_IRQ_FATAL           (1u << 3)
#define MFT_IRQ_MASK            0xFu

/* field masks */
#define MFT_EPOCH_MASK          0xFu
#define MFT_GEO_CHANNELS_MASK   0x1Fu
#define MFT_GEO_DIES_MASK       0xFu
#define MFT_GEO_SUPERBLOCKS_MASK 0x7FFu
#define MFT_GEO_SPARES_MASK     0x3FFu
#define MFT_GEO_PAGES_MASK      0x7FFu
#define MFT_MAX_LBA_LIMIT       0xF0000000u
#define MFT_REGION_BASE_LO_MASK 0xFFFFF000u
#define MFT_REGION_BASE_HI_MASK 0xFFu
#define MFT_SB_SELECT_MASK      0x3FFu
#define MFT_SB_VALID_MASK       0x1FFFFu
#define MFT_SB_ERASES_MASK      0xFFFFFu
#define MFT_SB_STATE_STATE_MASK 0x7u
#define MFT_SB_STATE_STREAM_SHIFT 4u
#define MFT_SB_STATE_STREAM_MASK (0x3u << MFT_SB_STATE_STREAM_SHIFT)

#define MFT_SB_FREE             0u
#define MFT_SB_OPEN             1u
#define MFT_SB_CLOSED           2u
#define MFT_SB_CLOSED_NO_SUMMARY 3u
#define MFT_SB_VICTIM           4u
#define MFT_SB_ERASING          5u
#define MFT_SB_PARKED           6u
#define MFT_SB_RETIRED          7u

#define MFT_GC_POLICY_GREEDY    0u
#define MFT_GC_POLICY_COST_BENEFIT 1u
#define MFT_GC_POLICY_MASK      0x1u
#define MFT_GC_START_MASK       0x7FFu
#define MFT_RESERVE_MASK        0x7FFu
#define MFT_HOT_WINDOW_HI_MASK  0xFFFFu
#define MFT_WL_SPREAD_MASK      0xFFFFu
#define MFT_REFRESH_BUCKET_MASK 0x7u
#define MFT_CKPT_INTERVAL_MASK  0xFFFFu
#define MFT_MAINT_SHARE_MASK    0xFFu
#define MFT_LOG_COUNT_MASK      0x3Fu
#define MFT_LOG_DEPTH           32u

/* reset values */
#define MFT_GEO_CHANNELS_RESET    16u
#define MFT_GEO_DIES_RESET        8u
#define MFT_GEO_SUPERBLOCKS_RESET 1000u
#define MFT_GEO_SPARES_RESET      24u
#define MFT_GEO_PAGES_RESET       1536u
#define MFT_GC_START_RESET        8u
#define MFT_RESERVE_RESET         4u
#define MFT_PAD_IDLE_RESET        4096u
#define MFT_HOT_WINDOW_LO_RESET   0x00010000u
#define MFT_WL_SPREAD_RESET       1000u
#define MFT_REFRESH_BUCKET_RESET  6u
#define MFT_RD_LIMIT_RESET        100000u
#define MFT_CKPT_INTERVAL_RESET   64u
#define MFT_AGE_LIMIT_RESET       65536u
#define MFT_MAINT_SHARE_RESET     64u

/* LOG_HEAD0 */
#define MFT_LOG_CODE_SHIFT      0
#define MFT_LOG_CODE_MASK       0xFFu
#define MFT_LOG_SOURCE_SHIFT    8
#define MFT_LOG_SOURCE_MASK     0xFu
#define MFT_LOG_INFO_SHIFT      12
#define MFT_LOG_INFO_MASK       0xFFFFFu

/* error log codes */
#define MFT_LOG_UNCORRECTABLE_READ  0x01u
#define MFT_LOG_POISON              0x02u
#define MFT_LOG_AXI_ERROR           0x03u
#define MFT_LOG_PROGRAM_FAIL        0x04u
#define MFT_LOG_ERASE_FAIL          0x05u
#define MFT_LOG_BAD_OOB             0x06u
#define MFT_LOG_PARKED              0x07u
#define MFT_LOG_RELOC_UNCORRECTABLE 0x08u
#define MFT_LOG_SCAN_SKIP           0x09u
#define MFT_LOG_REBUILD_ERROR       0x0Au
#define MFT_LOG_POISON_READ         0x0Bu
#define MFT_LOG_STRAY_CPL           0x0Cu
#define MFT_LOG_STRAY_AXI           0x0Du
#define MFT_LOG_SB_LOST             0x0Eu
#define MFT_LOG_FATAL               0x80u

/* LOG_HEAD2 of a stray channel completion, and the information of a stray AXI response */
#define MFT_LOG_STRAY_CPL_CHANNEL_SHIFT 16
#define MFT_LOG_STRAY_CPL_CHANNEL_MASK  0xFu
#define MFT_LOG_STRAY_CPL_TAG_MASK      0xFFFFu
#define MFT_LOG_STRAY_AXI_ID_MASK       0x3FFu
#define MFT_LOG_INFO_WRITE              (1u << 2)
#define MFT_LOG_INFO_RESP_MASK          0x3u

/* error log source units */
#define MFT_SRC_INTAKE          0u
#define MFT_SRC_HAZARD          1u
#define MFT_SRC_XLATE           2u
#define MFT_SRC_PLACE           3u
#define MFT_SRC_BLKMGR          4u
#define MFT_SRC_GC              5u
#define MFT_SRC_WEAR            6u
#define MFT_SRC_JOURNAL         7u
#define MFT_SRC_REBUILD         8u
#define MFT_SRC_SCHED           9u
#define MFT_SRC_ERRH            10u
#define MFT_SRC_AXI             11u

/* host completion status */
#define MFT_HST_OK              0u
#define MFT_HST_DEALLOCATED     1u
#define MFT_HST_MEDIA_ERROR     2u
#define MFT_HST_BAD_OPCODE      3u
#define MFT_HST_BAD_COUNT       4u
#define MFT_HST_BAD_RANGE       5u
#define MFT_HST_TAG_IN_USE      6u
#define MFT_HST_INTERNAL_ERROR  7u

#endif
