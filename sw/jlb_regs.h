/* ============================================================================
 * jlb_regs.h
 * Japonica-LBIST register offsets and fields
 * ============================================================================
 */

#ifndef JLB_REGS_H
#define JLB_REGS_H

/* ============================================================================
 * Offsets
 * ============================================================================
 */

#define JLB_ID                 0x000u
#define JLB_CTRL               0x004u
#define JLB_STATUS             0x008u
#define JLB_TRIG_EN            0x00Cu
#define JLB_BASE_SW            0x010u
#define JLB_BASE_KEY_ON        0x014u
#define JLB_BASE_KEY_OFF       0x018u
#define JLB_BASE_TIMER         0x01Cu
#define JLB_BUDGET             0x020u
#define JLB_TIMER_PERIOD       0x024u
#define JLB_HS_TIMEOUT         0x028u
#define JLB_STATUS_TIMEOUT     0x02Cu
#define JLB_RESP_TIMEOUT       0x030u
#define JLB_ATTEMPT_LIMIT      0x034u
#define JLB_INJECT             0x038u
#define JLB_VERDICT(d)         (0x040u + 4u * (unsigned)(d))
#define JLB_OVERRUN            0x050u
#define JLB_LINK_ERRORS        0x054u
#define JLB_UNDELIVERABLE      0x058u
#define JLB_AXI_ERRORS         0x05Cu
#define JLB_FAIL_LOG0          0x060u
#define JLB_FAIL_LOG1          0x064u
#define JLB_FAIL_LOG2          0x068u
#define JLB_FAIL_LOG3          0x06Cu
#define JLB_FAIL_POP           0x070u
#define JLB_INT_STATUS         0x080u
#define JLB_INT_ENABLE         0x084u
#define JLB_INT_CLEAR          0x088u
#define JLB_ALARM_STATUS       0x090u
#define JLB_ALARM_CLEAR        0x094u
#define JLB_PARITY_TEST        0x0A0u
#define JLB_PARITY_STATUS      0x0A4u
#define JLB_AUTH_STATUS        0x0A8u
#define JLB_POWER_FAILS        0x0B4u
#define JLB_SCAN_EN_ONE_CYCLE  0x0B8u
#define JLB_LAUNCH_SKIPS       0x0BCu
#define JLB_REPAIR_BASE        0x0C0u
#define JLB_REPAIR_AUTO_EN     0x0C4u
#define JLB_REPAIR_WEIGHT      0x0C8u
#define JLB_REPAIR_REQ         0x0CCu
#define JLB_REPAIR_STATUS      0x0D0u
#define JLB_MEM_FLAGS          0x0D4u
#define JLB_GROUP_STATUS       0x0E0u
#define JLB_GROUP_LINK_ERRORS  0x0E4u
#define JLB_CHAIN_LOG(i)       (0x100u + 4u * (unsigned)(i))
#define JLB_CHAIN_STATUS       0x140u

#define JLB_ID_VALUE           0x4A4C5301u

/* ============================================================================
 * Fields
 * ============================================================================
 */

/* CTRL */
#define JLB_CTRL_SW_START               (1u << 0)
#define JLB_CTRL_SW_ABORT               (1u << 1)
#define JLB_CTRL_CLEAR_REFUSED          (1u << 2)

/* STATUS */
#define JLB_STATUS_BUSY                 (1u << 0)
#define JLB_STATUS_ABORTING             (1u << 1)
#define JLB_STATUS_FETCH_READY          (1u << 2)
#define JLB_STATUS_TRIGGER_SHIFT        4u
#define JLB_STATUS_TRIGGER_MASK         (0x3u << 4)
#define JLB_STATUS_START_REFUSED        (1u << 8)
#define JLB_STATUS_PROG_RESULT_SHIFT    12u
#define JLB_STATUS_PROG_RESULT_MASK     (0x7u << 12)

/* STATUS.TRIGGER values */
#define JLB_TRIGGER_SW                  0u
#define JLB_TRIGGER_KEY_ON              1u
#define JLB_TRIGGER_KEY_OFF             2u
#define JLB_TRIGGER_TIMER               3u

/* STATUS.PROG_RESULT values */
#define JLB_PROG_NONE                   0u
#define JLB_PROG_PASS                   1u
#define JLB_PROG_FAIL                   2u
#define JLB_PROG_ABORTED                3u
#define JLB_PROG_DESC_ERROR             4u

/* TRIG_EN */
#define JLB_TRIG_EN_SW                  (1u << 0)
#define JLB_TRIG_EN_KEY_ON              (1u << 1)
#define JLB_TRIG_EN_KEY_OFF             (1u << 2)
#define JLB_TRIG_EN_TIMER               (1u << 3)

/* BASE_* */
#define JLB_BASE_MASK                   0xFFFFFFC0u

/* BUDGET, TIMER_PERIOD, timeouts, ATTEMPT_LIMIT */
#define JLB_BUDGET_MASK                 0x000003FFu
#define JLB_TIMER_PERIOD_MASK           0x00FFFFFFu
#define JLB_TIMER_PERIOD_UNIT_CYCLES    1024u
#define JLB_TIMEOUT_MASK                0x0000FFFFu
#define JLB_ATTEMPT_LIMIT_MASK          0x0000000Fu

/* INJECT */
#define JLB_INJECT_ARM                  (1u << 0)
#define JLB_INJECT_OP_SHIFT             4u
#define JLB_INJECT_OP_MASK              (0xFu << 4)
#define JLB_INJECT_DST_SHIFT            8u
#define JLB_INJECT_DST_MASK             (0xFu << 8)

/* VERDICTn */
#define JLB_VERDICT_VALUE_MASK          0x00000007u
#define JLB_VERDICT_SESSIONS_SHIFT      16u
#define JLB_VERDICT_SESSIONS_MASK       (0xFFFFu << 16)

/* VERDICTn.VALUE values */
#define JLB_VERDICT_NONE                0u
#define JLB_VERDICT_PASS                1u
#define JLB_VERDICT_FAIL                2u
#define JLB_VERDICT_ABORT               3u
#define JLB_VERDICT_ERROR               4u
#define JLB_VERDICT_NOT_RUN             5u

/* LINK_ERRORS */
#define JLB_LINK_ERRORS_SHIFT(d)        (8u * (unsigned)(d))
#define JLB_LINK_ERRORS_MASK(d)         (0xFFu << JLB_LINK_ERRORS_SHIFT(d))

/* POWER_FAILS */
#define JLB_POWER_FAILS_SHIFT(d)        (8u * (unsigned)(d))
#define JLB_POWER_FAILS_MASK(d)         (0xFFu << JLB_POWER_FAILS_SHIFT(d))

/* SCAN_EN_ONE_CYCLE */
#define JLB_SCAN_EN_ONE_CYCLE_DOMAIN(d) (1u << (unsigned)(d))
#define JLB_SCAN_EN_ONE_CYCLE_MASK      0x0000000Fu

/* LAUNCH_SKIPS */
#define JLB_LAUNCH_SKIPS_MASK           0x0000FFFFu

/* AXI_ERRORS */
#define JLB_AXI_ERRORS_ERROR_MASK       0x0000FFFFu
#define JLB_AXI_ERRORS_STRAY_SHIFT      16u
#define JLB_AXI_ERRORS_STRAY_MASK       (0xFFFFu << 16)

/* FAIL_LOG0 */
#define JLB_FAIL_LOG0_VALID             (1u << 31)
#define JLB_FAIL_LOG0_OVERFLOW          (1u << 30)
#define JLB_FAIL_LOG0_KIND              (1u << 29)    /* 1 memory entry */
#define JLB_FAIL_LOG0_CHAIN             (1u << 28)    /* vector in CHAIN_LOGn */
#define JLB_FAIL_LOG0_ADDRESS_MASK      0x0000FFFFu   /* memory entry */
#define JLB_FAIL_LOG0_DOMAIN_SHIFT      24u
#define JLB_FAIL_LOG0_DOMAIN_MASK       (0x3u << 24)
#define JLB_FAIL_LOG0_WINDOW_MASK       0x0000FFFFu

/* FAIL_LOG1 */
#define JLB_FAIL_LOG1_LAST_PATTERN_MASK 0x0000FFFFu
#define JLB_FAIL_LOG1_LEVEL_SHIFT       16u
#define JLB_FAIL_LOG1_LEVEL_MASK        (0x1Fu << 16)
#define JLB_FAIL_LOG1_MEMORY_MASK       0x00000007u   /* memory entry */
#define JLB_FAIL_LOG1_BACKGROUND_SHIFT  4u
#define JLB_FAIL_LOG1_BACKGROUND_MASK   (0x3u << 4)
#define JLB_FAIL_LOG1_ELEMENT_SHIFT     8u
#define JLB_FAIL_LOG1_ELEMENT_MASK      (0x7u << 8)
#define JLB_FAIL_LOG1_OPERATION_SHIFT   12u
#define JLB_FAIL_LOG1_OPERATION_MASK    (0x7u << 12)

/* FAIL_POP */
#define JLB_FAIL_POP_POP                (1u << 0)

/* CHAIN_LOGn, bit j of word i is chain 32i + j */
#define JLB_CHAIN_LOG_WORDS             16u
#define JLB_CHAIN_LOG_ENTRIES           4u

/* CHAIN_STATUS */
#define JLB_CHAIN_STATUS_LEVEL_MASK     0x00000007u
#define JLB_CHAIN_STATUS_OVERFLOW       (1u << 8)

/* INT_STATUS, INT_ENABLE, INT_CLEAR */
#define JLB_INT_PROG_END                (1u << 0)
#define JLB_INT_PARITY                  (1u << 1)
#define JLB_INT_START_REFUSED           (1u << 2)
#define JLB_INT_FAIL_LOG                (1u << 3)
#define JLB_INT_OVERRUN                 (1u << 4)
#define JLB_INT_LINK_ERROR              (1u << 5)
#define JLB_INT_REPAIR_FAIL             (1u << 6)
#define JLB_INT_POWER_RETURN            (1u << 7)
#define JLB_INT_CHAIN_OVERFLOW          (1u << 8)
#define JLB_INT_ALL                     0x000001FFu

/* ALARM_STATUS, ALARM_CLEAR */
#define JLB_ALARM_PROGRAM               (1u << 0)
#define JLB_ALARM_PARITY                (1u << 1)
#define JLB_ALARM_REPAIR                (1u << 2)
#define JLB_ALARM_POWER_RETURN          (1u << 3)
#define JLB_ALARM_ALL                   0x0000000Fu

/* PARITY_TEST */
#define JLB_PARITY_TEST_REG_MASK        0x0000000Fu
#define JLB_PARITY_TEST_BYTE_SHIFT      4u
#define JLB_PARITY_TEST_BYTE_MASK       (0x3u << 4)
#define JLB_PARITY_TEST_FLIP            (1u << 8)

/* PARITY_TEST.REG and PARITY_STATUS bit numbers */
#define JLB_PARITY_REG_TRIG_EN          0u
#define JLB_PARITY_REG_BASE_SW          1u
#define JLB_PARITY_REG_BASE_KEY_ON      2u
#define JLB_PARITY_REG_BASE_KEY_OFF     3u
#define JLB_PARITY_REG_BASE_TIMER       4u
#define JLB_PARITY_REG_BUDGET           5u
#define JLB_PARITY_REG_TIMER_PERIOD     6u
#define JLB_PARITY_REG_HS_TIMEOUT       7u
#define JLB_PARITY_REG_STATUS_TIMEOUT   8u
#define JLB_PARITY_REG_RESP_TIMEOUT     9u
#define JLB_PARITY_REG_ATTEMPT_LIMIT    10u
#define JLB_PARITY_REG_INJECT           11u
#define JLB_PARITY_REG_INT_ENABLE       12u
#define JLB_PARITY_REG_REPAIR_BASE      13u
#define JLB_PARITY_REG_REPAIR_AUTO_EN   14u
#define JLB_PARITY_REG_REPAIR_WEIGHT    15u
#define JLB_PARITY_STATUS_MASK          0x0000FFFFu

/* REPAIR_BASE, REPAIR_AUTO_EN, REPAIR_WEIGHT, REPAIR_REQ */
#define JLB_REPAIR_BASE_MASK            0xFFFFFF80u
#define JLB_REPAIR_DOMAIN(d)            (1u << (unsigned)(d))
#define JLB_REPAIR_DOMAINS_MASK         0x0000000Fu
#define JLB_REPAIR_WEIGHT_MASK          0x000000FFu
#define JLB_REPAIR_WEIGHT_RESET         0x00000010u

/* REPAIR_STATUS */
#define JLB_REPAIR_STATUS_DONE(d)       (1u << (unsigned)(d))
#define JLB_REPAIR_STATUS_PENDING(d)    (1u << (4u + (unsigned)(d)))
#define JLB_REPAIR_STATUS_VERDICT_SHIFT(d) (8u + 3u * (unsigned)(d))
#define JLB_REPAIR_STATUS_VERDICT_MASK(d)  (0x7u << JLB_REPAIR_STATUS_VERDICT_SHIFT(d))

/* MEM_FLAGS */
#define JLB_MEM_FLAGS_SHIFT(d)          (8u * (unsigned)(d))
#define JLB_MEM_FLAGS_MASK(d)           (0xFFu << JLB_MEM_FLAGS_SHIFT(d))

/* GROUP_STATUS */
#define JLB_GROUP_STATUS_ACTIVE         0x00000001u
#define JLB_GROUP_STATUS_STATE_SHIFT    1u
#define JLB_GROUP_STATUS_STATE_MASK     0x0000000Eu
#define JLB_GROUP_STATE_IDLE            0u
#define JLB_GROUP_STATE_SETUP           1u
#define JLB_GROUP_STATE_GO_WAIT         2u
#define JLB_GROUP_STATE_RUN             3u
#define JLB_GROUP_STATE_ABORT           4u
#define JLB_GROUP_STATUS_MEMBERS_SHIFT  4u
#define JLB_GROUP_STATUS_MEMBERS_MASK   0x000000F0u
#define JLB_GROUP_STATUS_IN_GROUP_SHIFT 8u
#define JLB_GROUP_STATUS_IN_GROUP_MASK  0x00000F00u
#define JLB_GROUP_STATUS_TAG_SHIFT      16u
#define JLB_GROUP_STATUS_TAG_MASK       0x00FF0000u

/* GROUP_LINK_ERRORS */
#define JLB_GROUP_LINK_ERRORS_MASK      0x000000FFu

/* ============================================================================
 * Test program descriptor (64 bytes, little-endian)
 * ============================================================================
 */

#define JLB_DESC_BYTES                  64u
#define JLB_DESC_DOMAIN_MASK            0x03u   /* byte 0 */
#define JLB_DESC_KIND_SHIFT             2u      /* byte 0 */
#define JLB_DESC_KIND_MASK              0x0Cu   /* byte 0 */
#define JLB_DESC_KIND_LOGIC             0u
#define JLB_DESC_KIND_MEMORY            1u
#define JLB_DESC_LAST                   0x80u   /* byte 0 */
#define JLB_DESC_WEIGHT_BYTE            1u
#define JLB_DESC_PATTERNS_BYTE          2u      /* 16 bits */
#define JLB_DESC_CHAIN_LEN_M1_BYTE      4u
#define JLB_DESC_TIMING_BYTE            5u
#define JLB_DESC_DIVIDER_M1_MASK        0x07u   /* byte 5 */
#define JLB_DESC_SETTLE_SHIFT           3u      /* byte 5 */
#define JLB_DESC_SETTLE_MASK            0x18u   /* byte 5 */
#define JLB_DESC_WINDOW_RESET           0x20u   /* byte 5 */
#define JLB_DESC_LAUNCH_SHIFT           0x40u   /* byte 5, 1 for LOS */
#define JLB_DESC_CHAIN_CAPTURE          0x80u   /* byte 5, LOGIC only */
#define JLB_DESC_RESEED_BYTE            6u
#define JLB_DESC_MEMBERS_BYTE           7u
#define JLB_DESC_MEMBERS_MASK           0x0Fu   /* byte 7, 0 for one domain */
#define JLB_DESC_WINDOW_BYTE            8u      /* 16 bits */
#define JLB_DESC_SEED_ADDR_BYTE         16u     /* 32 bits */
#define JLB_DESC_GOLDEN_ADDR_BYTE       24u     /* 32 bits */
#define JLB_DESC_MASK_ADDR_BYTE         32u     /* 32 bits */
#define JLB_DESC_CHAIN_ADDR_BYTE        40u     /* 32 bits, bits 5:0 ignored */
#define JLB_SEED_ENTRY_BYTES            16u
#define JLB_GOLDEN_ENTRY_BYTES          8u
#define JLB_MASK_BYTES                  64u
#define JLB_CHAIN_ENTRY_BYTES           64u     /* one per window */

/* MEMORY descriptor */
#define JLB_DESC_MEM_ENABLE_BYTE        2u
#define JLB_DESC_BG_ENABLE_BYTE         3u      /* bits 3:0 */
#define JLB_DESC_SETUP_ADDR_BYTE        16u     /* 32 bits */
#define JLB_SETUP_BYTES                 64u

/* ============================================================================
 * Repair table entry (128 bytes per domain at REPAIR_BASE + 128 * d)
 * ============================================================================
 */

#define JLB_REPAIR_ENTRY_BYTES          128u
#define JLB_REPAIR_LEN_BYTE             0u      /* bits 9:0, 1 to 512 */
#define JLB_REPAIR_LEN_MASK             0x000003FFu
#define JLB_REPAIR_LEN_MAX              512u
#define JLB_REPAIR_CRC_BYTE             4u      /* CRC-32 of bytes 0 to 3 and 64 to 127 */
#define JLB_REPAIR_IMAGE_BYTE           64u

#endif /* JLB_REGS_H */
