#ifndef PFD_REGS_H
#define PFD_REGS_H

#include <stdint.h>

/* register byte offsets */
#define PFD_REG_ID            0x000u
#define PFD_REG_CTRL          0x004u
#define PFD_REG_STATUS        0x008u
#define PFD_REG_IRQ_STATUS    0x00cu
#define PFD_REG_IRQ_ENABLE    0x010u
#define PFD_REG_ABORT         0x014u
#define PFD_REG_TIMEOUT       0x018u
#define PFD_REG_WATCHDOG      0x01cu
#define PFD_REG_DESC0         0x020u
#define PFD_REG_DESC1         0x024u
#define PFD_REG_DESC2         0x028u
#define PFD_REG_DESC3         0x02cu
#define PFD_REG_DESC4         0x030u
#define PFD_REG_DESC5         0x034u
#define PFD_REG_PUSH          0x038u
#define PFD_REG_PUSH_COUNT    0x03cu
#define PFD_REG_PIVOT_FLOOR   0x040u
#define PFD_REG_PERM_CTRL     0x050u
#define PFD_REG_PERM_DATA     0x054u
#define PFD_REG_PERM_COMMIT   0x058u
#define PFD_REG_PERM_VALID    0x05cu
#define PFD_REG_TRELLIS_ADDR  0x060u
#define PFD_REG_TRELLIS_DATA  0x064u
#define PFD_REG_CNT_JOBS      0x070u
#define PFD_REG_CNT_CRC_FAIL  0x074u
#define PFD_REG_CNT_PIVOT     0x078u
#define PFD_REG_CNT_SAT       0x07cu
#define PFD_REG_CNT_REFUSED   0x080u
#define PFD_REG_CNT_FAILED    0x084u
#define PFD_REG_CYCLES_LAST   0x088u
#define PFD_REG_CYCLES_MAX    0x08cu

/* descriptor register of user u (0 to 7), and the shift of its half word */
#define PFD_REG_DESC_USER(u)  (PFD_REG_DESC2 + 4u * ((unsigned)(u) >> 1))
#define PFD_DESC_USER_SHIFT(u) (16u * ((unsigned)(u) & 1u))

/* field access: PFD_GET(PFD_STATUS_JOBS, value), PFD_SET(PFD_DESC0_TAG, tag) */
#define PFD_GET(field, value) (((uint32_t)(value) >> field##_SHIFT) & field##_MASK)
#define PFD_SET(field, value) (((uint32_t)(value) & field##_MASK) << field##_SHIFT)

#define PFD_ID_VALUE                 0x50464445u

#define PFD_CTRL_ENABLE_SHIFT        0
#define PFD_CTRL_ENABLE_MASK         0x1u

#define PFD_STATUS_JOBS_SHIFT        0
#define PFD_STATUS_JOBS_MASK         0x1fu
#define PFD_STATUS_PROCESSING_SHIFT  8
#define PFD_STATUS_PROCESSING_MASK   0x1u
#define PFD_STATUS_RECEIVING_SHIFT   9
#define PFD_STATUS_RECEIVING_MASK    0x1u
#define PFD_STATUS_BUILD_SHIFT       16
#define PFD_STATUS_BUILD_MASK        0x1u
#define PFD_STATUS_REBUILD_SHIFT     17
#define PFD_STATUS_REBUILD_MASK      0x1u
#define PFD_STATUS_BUILD_BANK_SHIFT  20
#define PFD_STATUS_BUILD_BANK_MASK   0xfu

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define PFD_IRQ_RECORD               (1u << 0)
#define PFD_IRQ_PUSH_REFUSED         (1u << 1)
#define PFD_IRQ_TABLE_REFUSED        (1u << 2)
#define PFD_IRQ_PARITY               (1u << 3)
#define PFD_IRQ_PIVOT                (1u << 4)
#define PFD_IRQ_TABLE_CHECK          (1u << 5)
#define PFD_IRQ_JOB_FAILED           (1u << 6)
#define PFD_IRQ_ALL                  0x7fu

#define PFD_ABORT_TAG_SHIFT          0
#define PFD_ABORT_TAG_MASK           0xffu
#define PFD_ABORT_ALL_SHIFT          8
#define PFD_ABORT_ALL_MASK           0x1u

/* TIMEOUT and WATCHDOG: limits in cycles, 0 disables the watchdog */
#define PFD_TIMEOUT_LIMIT_SHIFT      0
#define PFD_TIMEOUT_LIMIT_MASK       0xffffffffu
#define PFD_WATCHDOG_LIMIT_SHIFT     0
#define PFD_WATCHDOG_LIMIT_MASK      0xffffffffu

#define PFD_DESC0_TAG_SHIFT          0
#define PFD_DESC0_TAG_MASK           0xffu
#define PFD_DESC0_BLOCK_SHIFT        8
#define PFD_DESC0_BLOCK_MASK         0xffffu
#define PFD_DESC0_USERS_SHIFT        24
#define PFD_DESC0_USERS_MASK         0xffu

#define PFD_DESC1_ANTS_SHIFT         0
#define PFD_DESC1_ANTS_MASK          0xfu
#define PFD_DESC1_PREFIX_SHIFT       8
#define PFD_DESC1_PREFIX_MASK        0xffu

/* fields of a user's half word, before PFD_DESC_USER_SHIFT */
#define PFD_DESC_USER_CAP_SHIFT      0
#define PFD_DESC_USER_CAP_MASK       0xfu
#define PFD_DESC_USER_BANK_SHIFT     4
#define PFD_DESC_USER_BANK_MASK      0xfu
#define PFD_DESC_USER_MODE_SHIFT     8
#define PFD_DESC_USER_MODE_MASK      0x1u

#define PFD_MODE_QPSK                0u
#define PFD_MODE_QAM16               1u

#define PFD_PIVOT_FLOOR_SHIFT        0
#define PFD_PIVOT_FLOOR_MASK         0x1ffffu
#define PFD_PIVOT_FLOOR_RESET        64u
#define PFD_PIVOT_FLOOR_MIN          16u

#define PFD_PERM_CTRL_BANK_SHIFT     0
#define PFD_PERM_CTRL_BANK_MASK      0xfu
#define PFD_PERM_CTRL_KIND_SHIFT     4
#define PFD_PERM_CTRL_KIND_MASK      0x1u
#define PFD_PERM_KIND_BIT            0u
#define PFD_PERM_KIND_SYMBOL         1u
#define PFD_PERM_BIT_ENTRIES         2048u
#define PFD_PERM_SYMBOL_ENTRIES      1024u
#define PFD_PERM_BANKS               16u

#define PFD_PERM_DATA_CODE_SHIFT     0
#define PFD_PERM_DATA_CODE_MASK      0x7ffu

#define PFD_PERM_VALID_VALID_SHIFT   0
#define PFD_PERM_VALID_VALID_MASK    0xffffu
#define PFD_PERM_VALID_KIND_SHIFT    16
#define PFD_PERM_VALID_KIND_MASK     0xffffu

#define PFD_TRELLIS_ADDR_TABLE_SHIFT  0
#define PFD_TRELLIS_ADDR_TABLE_MASK   0x1u
#define PFD_TRELLIS_ADDR_STATE_SHIFT  4
#define PFD_TRELLIS_ADDR_STATE_MASK   0xfu
#define PFD_TRELLIS_ADDR_BRANCH_SHIFT 8
#define PFD_TRELLIS_ADDR_BRANCH_MASK  0x7u

#define PFD_TRELLIS_DATA_VALID_SHIFT  0
#define PFD_TRELLIS_DATA_VALID_MASK   0x1u
#define PFD_TRELLIS_DATA_NEXT_SHIFT   4
#define PFD_TRELLIS_DATA_NEXT_MASK    0xfu
#define PFD_TRELLIS_DATA_MSG_SHIFT    8
#define PFD_TRELLIS_DATA_MSG_MASK     0x7u
#define PFD_TRELLIS_DATA_CODE_SHIFT   12
#define PFD_TRELLIS_DATA_CODE_MASK    0xfu

/* status record on m_axis_status, four words per pushed job */
#define PFD_RECORD_WORDS             4u

#define PFD_RECORD0_TAG_SHIFT        0
#define PFD_RECORD0_TAG_MASK         0xffu
#define PFD_RECORD0_CODE_SHIFT       8
#define PFD_RECORD0_CODE_MASK        0xfu
#define PFD_RECORD0_BLOCK_SHIFT      16
#define PFD_RECORD0_BLOCK_MASK       0xffffu

#define PFD_RECORD1_USERS_SHIFT      0
#define PFD_RECORD1_USERS_MASK       0xffu
#define PFD_RECORD1_CRC_OK_SHIFT     8
#define PFD_RECORD1_CRC_OK_MASK      0xffu
#define PFD_RECORD1_PIVOTS_SHIFT     16
#define PFD_RECORD1_PIVOTS_MASK      0xffffu

/* word 2: iterations of user u */
#define PFD_RECORD2_ITERS_SHIFT(u)   (4u * (unsigned)(u))
#define PFD_RECORD2_ITERS_MASK       0xfu

/* word 3: cycles from the last input beat to retirement */

/* status codes */
#define PFD_STATUS_OK                0u
#define PFD_STATUS_CRC               1u
#define PFD_STATUS_INVALID           2u
#define PFD_STATUS_ABORTED           3u
#define PFD_STATUS_MALFORMED         4u
#define PFD_STATUS_MISSING           5u
#define PFD_STATUS_TIMEOUT           6u
#define PFD_STATUS_WATCHDOG          7u
#define PFD_STATUS_PARITY            8u

/* header word of a bit packet on m_axis_bits */
#define PFD_BITS_TAG_SHIFT           0
#define PFD_BITS_TAG_MASK            0xffu
#define PFD_BITS_USER_SHIFT          8
#define PFD_BITS_USER_MASK           0x7u
#define PFD_BITS_CRC_OK_SHIFT        11
#define PFD_BITS_CRC_OK_MASK         0x1u
#define PFD_BITS_ITERS_SHIFT         12
#define PFD_BITS_ITERS_MASK          0xfu
#define PFD_BITS_MODE_SHIFT          16
#define PFD_BITS_MODE_MASK           0x1u
#define PFD_BITS_QPSK_PAYLOAD_BITS   1006u

#endif
