/* ============================================================================
 * wjr_lbist_regs.h : Register map of the Wajir-LBIST block
 * ============================================================================ */

#ifndef WJR_LBIST_REGS_H
#define WJR_LBIST_REGS_H

#include <stdint.h>

/* ============================================================================
 * Offsets
 * ============================================================================ */
#define WJR_ID                     0x000u
#define WJR_BUILD                  0x004u
#define WJR_CTRL                   0x008u
#define WJR_CMD                    0x00Cu
#define WJR_STATUS                 0x010u
#define WJR_ERROR                  0x014u
#define WJR_EVENT                  0x018u
#define WJR_IRQ_ENABLE             0x01Cu
#define WJR_PART_ENABLE            0x020u
#define WJR_SHIFT_CFG              0x024u
#define WJR_WINDOW_CFG             0x028u
#define WJR_CAPTURE_CFG            0x02Cu
#define WJR_PATTERN_COUNT          0x030u
#define WJR_RELOAD_INTERVAL        0x034u
#define WJR_SNAPSHOT_INTERVAL      0x038u
#define WJR_GRANT_TIMEOUT          0x03Cu
#define WJR_RUN_WATCHDOG           0x040u
#define WJR_PATTERN_INDEX          0x044u
#define WJR_RESULT                 0x048u
#define WJR_PROTO_INFO             0x04Cu
#define WJR_INGRESS_DROPPED        0x050u
#define WJR_EGRESS_DISCARDED       0x054u
#define WJR_FAIL_COUNT             0x058u
#define WJR_FAIL_LOST              0x05Cu
#define WJR_SNAP_SELECT            0x060u
#define WJR_SNAP_STATUS            0x064u
#define WJR_FAIL_SELECT            0x068u
#define WJR_CAPTURE_STATS          0x06Cu
#define WJR_PIN_MAP                0x070u  /* camera build only */
#define WJR_WEIGHT_ENABLE          0x074u

/* Arrays */
#define WJR_CHAIN_LEN(p)           (0x080u + 4u * (uint32_t)(p))
#define WJR_STATIC_MASK(p)         (0x0A0u + 4u * (uint32_t)(p))
#define WJR_DESKEW(i)              (0x0C0u + 4u * (uint32_t)(i))   /* camera build only */
#define WJR_SEED_LO(e)             (0x100u + 8u * (uint32_t)(e))
#define WJR_SEED_HI(e)             (0x104u + 8u * (uint32_t)(e))
#define WJR_GOLDEN_LO(p)           (0x180u + 8u * (uint32_t)(p))
#define WJR_GOLDEN_HI(p)           (0x184u + 8u * (uint32_t)(p))
#define WJR_MISR_LO(p)             (0x1C0u + 8u * (uint32_t)(p))
#define WJR_MISR_HI(p)             (0x1C4u + 8u * (uint32_t)(p))
#define WJR_MASK_TABLE(e)          (0x200u + 16u * (uint32_t)(e))
#define WJR_CHECKPOINT(e)          (0x300u + 16u * (uint32_t)(e))
#define WJR_SNAP_DATA              0x400u
#define WJR_FAIL_DATA              0x500u
#define WJR_WEIGHT(p, w)           (0x600u + 16u * (uint32_t)(p) + 4u * (uint32_t)(w))
#define WJR_CMP_STATUS(p, w)       (0x680u + 16u * (uint32_t)(p) + 4u * (uint32_t)(w)) /* central-compute build only */

#define WJR_NUM_PARTITIONS_MAX     8u
#define WJR_NUM_SEEDS              16u
#define WJR_NUM_MASK_ENTRIES       16u
#define WJR_NUM_CHECKPOINTS        16u
#define WJR_NUM_DESKEW             2u
#define WJR_NUM_SNAPSHOTS          32u
#define WJR_FAIL_LOG_RECORDS       64u
#define WJR_WEIGHT_GROUPS_MAX      32u
#define WJR_WEIGHT_WORDS           4u
#define WJR_CMP_STATUS_WORDS       4u

/* ============================================================================
 * Fields
 * ============================================================================ */
#define WJR_ID_VALUE               0x574A4C42u

/* BUILD */
#define WJR_BUILD_PARTITIONS_SHIFT 0u
#define WJR_BUILD_PARTITIONS_MASK  0x000000FFu
#define WJR_BUILD_CHAINS_SHIFT     8u
#define WJR_BUILD_CHAINS_MASK      0x000FFF00u
#define WJR_BUILD_MAX_LEN_SHIFT    20u
#define WJR_BUILD_MAX_LEN_MASK     0x1FF00000u
#define WJR_BUILD_CAMERA           0x80000000u

/* CTRL */
#define WJR_CTRL_MODE_SHIFT        0u
#define WJR_CTRL_MODE_MASK         0x00000003u
#define WJR_CTRL_COMPARE           0x00000004u   /* central-compute build only */

/* CMD */
#define WJR_CMD_START              0x00000001u
#define WJR_CMD_ABORT              0x00000002u
#define WJR_CMD_RESTART            0x00000004u

/* STATUS */
#define WJR_STATUS_BUSY            0x00000001u
#define WJR_STATUS_CLOCKS          0x00000002u
#define WJR_STATUS_DONE            0x00000004u
#define WJR_STATUS_RESULT_SHIFT    4u
#define WJR_STATUS_RESULT_MASK     0x00000070u
#define WJR_STATUS_CAUSE_SHIFT     8u
#define WJR_STATUS_CAUSE_MASK      0x00000F00u

/* ERROR, also IRQ_ENABLE bits 15:0 */
#define WJR_ERROR_PROTOCOL         (1u << 0)
#define WJR_ERROR_GRANT_REVOKED    (1u << 1)
#define WJR_ERROR_GRANT_TIMEOUT    (1u << 2)
#define WJR_ERROR_RUN_TIMEOUT      (1u << 3)
#define WJR_ERROR_SW_ABORT         (1u << 4)
#define WJR_ERROR_FUNC_RESET       (1u << 5)
#define WJR_ERROR_TAP_RESET        (1u << 6)
#define WJR_ERROR_CAPTURE_MISS     (1u << 7)
#define WJR_ERROR_STRAY_DATA       (1u << 8)
#define WJR_ERROR_LOCKED_WRITE     (1u << 9)
#define WJR_ERROR_FAIL_OVERFLOW    (1u << 10)
#define WJR_ERROR_SNAP_OVERFLOW    (1u << 11)
#define WJR_ERROR_START_REFUSED    (1u << 12)
#define WJR_ERROR_CONFIG           (1u << 13)
#define WJR_ERROR_TESTER_CLOCK     (1u << 14)
#define WJR_ERROR_FUNC_CLOCK       (1u << 15)
#define WJR_ERROR_ALL              0x0000FFFFu

/* EVENT */
#define WJR_EVENT_DONE             (1u << 0)
#define WJR_EVENT_FAIL             (1u << 1)
#define WJR_EVENT_ALL              0x00000003u

/* IRQ_ENABLE */
#define WJR_IRQ_ERROR_SHIFT        0u
#define WJR_IRQ_ERROR_MASK         0x0000FFFFu
#define WJR_IRQ_EVENT_SHIFT        16u
#define WJR_IRQ_EVENT_MASK         0x00030000u

/* SHIFT_CFG */
#define WJR_SHIFT_DIV_SHIFT        0u
#define WJR_SHIFT_DIV_MASK         0x00000003u
#define WJR_CHAN_MODE_SHIFT        4u
#define WJR_CHAN_MODE_MASK         0x00000030u
#define WJR_LP_WEIGHT_SHIFT        8u
#define WJR_LP_WEIGHT_MASK         0x00000700u
#define WJR_WARMUP_SHIFT           16u
#define WJR_WARMUP_MASK            0x003F0000u

/* WINDOW_CFG */
#define WJR_SETTLE_FALL_SHIFT      0u
#define WJR_SETTLE_FALL_MASK       0x00000007u
#define WJR_SETTLE_RISE_SHIFT      4u
#define WJR_SETTLE_RISE_MASK       0x00000070u
#define WJR_WINDOW_MIN_SHIFT       8u
#define WJR_WINDOW_MIN_MASK        0x00003F00u

/* CAPTURE_CFG, slot s in bits 8s+7:8s */
#define WJR_SLOT_SHIFT(s)          (8u * (uint32_t)(s))
#define WJR_SLOT_DOMAIN_SHIFT      0u
#define WJR_SLOT_DOMAIN_MASK       0x03u
#define WJR_SLOT_PULSES_SHIFT      2u
#define WJR_SLOT_PULSES_MASK       0x0Cu   /* pulse count minus one */
#define WJR_SLOT_ENABLE            0x10u

/* RESULT */
#define WJR_RESULT_PASS_SHIFT      0u
#define WJR_RESULT_PASS_MASK       0x000000FFu
#define WJR_RESULT_FAIL_SHIFT      8u
#define WJR_RESULT_FAIL_MASK       0x0000FF00u

/* PROTO_INFO */
#define WJR_PROTO_CODE_SHIFT       0u
#define WJR_PROTO_CODE_MASK        0x0000000Fu
#define WJR_PROTO_PART_SHIFT       8u
#define WJR_PROTO_PART_MASK        0x00000700u
#define WJR_PROTO_HEADERS_SHIFT    16u
#define WJR_PROTO_HEADERS_MASK     0xFFFF0000u

/* SNAP_STATUS */
#define WJR_SNAP_COUNT_SHIFT       0u
#define WJR_SNAP_COUNT_MASK        0x0000003Fu
#define WJR_SNAP_OVERFLOW          0x00000100u

/* SNAP_SELECT, FAIL_SELECT, CHAIN_LEN */
#define WJR_SNAP_SELECT_MASK       0x0000001Fu
#define WJR_FAIL_SELECT_MASK       0x0000003Fu
#define WJR_CHAIN_LEN_MASK         0x000001FFu

/* PIN_MAP and DESKEW */
#define WJR_PIN_BASE_SHIFT(p)      (4u * (uint32_t)(p))
#define WJR_PIN_BASE_MASK          0x0000000Fu
#define WJR_DESKEW_SHIFT(n)        (4u * (uint32_t)(n))
#define WJR_DESKEW_MASK            0x00000007u

/* WEIGHT_ENABLE, bit e for seed entry e */
#define WJR_WEIGHT_ENABLE_MASK     0x0000FFFFu

/* WEIGHT, group g of partition p in WJR_WEIGHT(p, WJR_WEIGHT_WORD(g)) */
#define WJR_WEIGHT_WORD(g)         ((uint32_t)(g) / 10u)
#define WJR_WEIGHT_SHIFT(g)        (3u * ((uint32_t)(g) % 10u))
#define WJR_WEIGHT_CODE_MASK       0x00000007u

/* MASK_TABLE entry words */
#define WJR_MASK_PATTERN           0x0u
#define WJR_MASK_PART_VALID        0x4u
#define WJR_MASK_GROUPS            0x8u
#define WJR_MASK_PART_MASK         0x00000007u
#define WJR_ENTRY_VALID            0x80000000u

/* CHECKPOINT entry words */
#define WJR_CKPT_PATTERN           0x0u
#define WJR_CKPT_STEP_PART_VALID   0x4u
#define WJR_CKPT_EXPECTED_LO       0x8u
#define WJR_CKPT_EXPECTED_HI       0xCu
#define WJR_CKPT_STEP_MASK         0x000000FFu
#define WJR_CKPT_PART_SHIFT        8u
#define WJR_CKPT_PART_MASK         0x00000700u

/* CMP_STATUS words, word w of partition p at WJR_CMP_STATUS(p, w) */
#define WJR_CMP_PATTERN            0u
#define WJR_CMP_STEP_FOUND         1u
#define WJR_CMP_COUNT              2u
#define WJR_CMP_STEP_MASK          0x000000FFu
#define WJR_CMP_FOUND              0x80000000u

/* SNAP_DATA, global part and part of partition p */
#define WJR_SNAP_PATTERN           0x00u
#define WJR_SNAP_POINTERS          0x04u
#define WJR_SNAP_RELOAD_LEFT       0x08u
#define WJR_SNAP_CKPT_POINTERS     0x0Cu
#define WJR_SNAP_PART(p)           (0x10u + 24u * (uint32_t)(p))
#define WJR_SNAP_RING_LO           0x00u
#define WJR_SNAP_RING_HI           0x04u
#define WJR_SNAP_TOGGLE            0x08u
#define WJR_SNAP_MISR_LO           0x0Cu
#define WJR_SNAP_MISR_HI           0x10u

/* FAIL_DATA words */
#define WJR_FAIL_INFO              0x0u
#define WJR_FAIL_PATTERN           0x4u
#define WJR_FAIL_SIGNATURE_LO      0x8u
#define WJR_FAIL_SIGNATURE_HI      0xCu
#define WJR_FAIL_PART_MASK         0x00000007u
#define WJR_FAIL_KIND_SHIFT        4u
#define WJR_FAIL_KIND_MASK         0x00000030u
#define WJR_FAIL_STEP_SHIFT        16u
#define WJR_FAIL_STEP_MASK         0x00FF0000u

/* ============================================================================
 * Enumerations
 * ============================================================================ */
enum wjr_mode {
  WJR_MODE_FUNCTIONAL = 0,
  WJR_MODE_LBIST      = 1,
  WJR_MODE_STREAM     = 2,
  WJR_MODE_TESTER     = 3
};

enum wjr_shift_div {
  WJR_SHIFT_DIV_2 = 0,
  WJR_SHIFT_DIV_4 = 1,
  WJR_SHIFT_DIV_8 = 2
};

enum wjr_chan_mode {
  WJR_CHAN_2 = 0,
  WJR_CHAN_4 = 1,
  WJR_CHAN_8 = 2
};

/* Codes 5 to 7 are reserved, and a write that would store one is refused */
enum wjr_weight_code {
  WJR_WEIGHT_HALF          = 0,
  WJR_WEIGHT_QUARTER       = 1,
  WJR_WEIGHT_THREE_QUARTER = 2,
  WJR_WEIGHT_EIGHTH        = 3,
  WJR_WEIGHT_SEVEN_EIGHTH  = 4
};

enum wjr_result {
  WJR_RESULT_NONE       = 0,
  WJR_RESULT_PASS       = 1,
  WJR_RESULT_FAIL       = 2,
  WJR_RESULT_INCOMPLETE = 3,
  WJR_RESULT_GNT_TO     = 4,
  WJR_RESULT_COMPLETE   = 5
};

enum wjr_cause {
  WJR_CAUSE_NONE          = 0,
  WJR_CAUSE_SW_ABORT      = 1,
  WJR_CAUSE_GRANT_REVOKED = 2,
  WJR_CAUSE_PROTOCOL      = 3,
  WJR_CAUSE_CAPTURE_MISS  = 4,
  WJR_CAUSE_RUN_TIMEOUT   = 5,
  WJR_CAUSE_FUNC_RESET    = 6,
  WJR_CAUSE_TAP_RESET     = 7,
  WJR_CAUSE_TESTER_CLOCK  = 8,
  WJR_CAUSE_FUNC_CLOCK    = 9,
  WJR_CAUSE_CAPTURE_CLOCK = 10
};

enum wjr_fail_kind {
  WJR_FAIL_KIND_CHECKPOINT = 1,
  WJR_FAIL_KIND_GOLDEN     = 2,
  WJR_FAIL_KIND_COMPARE    = 3
};

enum wjr_proto_code {
  WJR_PROTO_TYPE         = 1,
  WJR_PROTO_PARTITION    = 2,
  WJR_PROTO_INDEX        = 3,
  WJR_PROTO_BEATS        = 4,
  WJR_PROTO_TLAST        = 5,
  WJR_PROTO_AFTER_LAST   = 6,
  WJR_PROTO_END_COUNT    = 7,
  WJR_PROTO_UNLOAD_MODE  = 8,
  WJR_PROTO_UNLOAD_ORDER = 9,
  WJR_PROTO_STRICT_ORDER = 10
};

#endif /* WJR_LBIST_REGS_H */
