/* ============================================================================
 * mlb_sn_regs.h : scan network node registers and packets for software
 * ============================================================================
 */

#ifndef MLB_SN_REGS_H
#define MLB_SN_REGS_H

#include <stdint.h>

/* ============================================================================
 * Register word addresses, the REG field of a control packet
 * ============================================================================
 */
#define MLB_SN_REG_ID                  0x00
#define MLB_SN_REG_CONFIG              0x01
#define MLB_SN_REG_STATUS              0x02
#define MLB_SN_REG_COMMAND             0x03
#define MLB_SN_REG_SCAN_CTRL           0x04
#define MLB_SN_REG_SCAN_PACKETS        0x05
#define MLB_SN_REG_SCAN_FAILS          0x06
#define MLB_SN_REG_SCAN_FIRST_FAIL     0x07
#define MLB_SN_REG_SCAN_FAIL_CHANNELS  0x08
#define MLB_SN_REG_MBIST_CTRL          0x09
#define MLB_SN_REG_MBIST_RESULT        0x0A
#define MLB_SN_REG_MBIST_FIRST         0x0B
#define MLB_SN_REG_MBIST_FIRST_BITS0   0x0C
#define MLB_SN_REG_MBIST_FIRST_BITS1   0x0D
#define MLB_SN_REG_MBIST_FAILS0        0x0E
#define MLB_SN_REG_MBIST_FAILS1        0x0F
#define MLB_SN_REG_MARCH0              0x10
#define MLB_SN_REG_MARCH1              0x11
#define MLB_SN_REG_MARCH2              0x12
#define MLB_SN_REG_MARCH3              0x13
#define MLB_SN_REG_REPAIR_ROWS(m)      (0x18 + 2 * (m))
#define MLB_SN_REG_REPAIR_COLS(m)      (0x19 + 2 * (m))

/* ============================================================================
 * Reset and constant values
 * ============================================================================
 */
#define MLB_SN_ID_VALUE                0x00534E10
#define MLB_SN_SCAN_CTRL_RESET         0x00000088
#define MLB_SN_MARCH0_RESET            0x200C1002
#define MLB_SN_MARCH1_RESET            0xA00C2009
#define MLB_SN_MARCH2_RESET            0x1000A009
#define MLB_SN_MARCH3_RESET            0x00000000
#define MLB_SN_NODE_BROADCAST          63
#define MLB_SN_SETTLE_MIN              1
#define MLB_SN_SETTLE_MAX              6
#define MLB_SN_SHIFT_GAP               4
#define MLB_SN_CAPTURE_GAP_BASE        6

/* ============================================================================
 * Packet header and status word
 * ============================================================================
 */
#define MLB_SN_TYPE_RESERVED           0
#define MLB_SN_TYPE_WRITE              1
#define MLB_SN_TYPE_READ               2
#define MLB_SN_TYPE_SCAN               3

#define MLB_SN_HDR_REG_SHIFT           0
#define MLB_SN_HDR_REG_MASK            0x007F
#define MLB_SN_HDR_CAPTURE_SHIFT       7
#define MLB_SN_HDR_CAPTURE_MASK        0x0080
#define MLB_SN_HDR_NODE_SHIFT          8
#define MLB_SN_HDR_NODE_MASK           0x3F00
#define MLB_SN_HDR_TYPE_SHIFT          14
#define MLB_SN_HDR_TYPE_MASK           0xC000

#define MLB_SN_PKT_TAKEN               0x1
#define MLB_SN_PKT_REFUSED             0x2

/* ============================================================================
 * Fields
 * ============================================================================
 */

/* ID, block code "SN" and the release as major.minor (0x10 is 1.0) */
#define MLB_SN_ID_BLOCK_SHIFT              8
#define MLB_SN_ID_BLOCK_MASK               0xFFFFFF00
#define MLB_SN_ID_BLOCK                    0x00534E
#define MLB_SN_ID_MAJOR_SHIFT              4
#define MLB_SN_ID_MAJOR_MASK               0x000000F0
#define MLB_SN_ID_MINOR_SHIFT              0
#define MLB_SN_ID_MINOR_MASK               0x0000000F

/* CONFIG */
#define MLB_SN_CONFIG_BUS_SHIFT            0
#define MLB_SN_CONFIG_BUS_MASK             0x00000003
#define MLB_SN_CONFIG_IN_ASYNC_MASK        0x00000004
#define MLB_SN_CONFIG_NUM_CHANNELS_SHIFT   3
#define MLB_SN_CONFIG_NUM_CHANNELS_MASK    0x000001F8
#define MLB_SN_CONFIG_NUM_MEMS_SHIFT       9
#define MLB_SN_CONFIG_NUM_MEMS_MASK        0x00000E00
#define MLB_SN_CONFIG_ADDR_WIDTH_SHIFT     12
#define MLB_SN_CONFIG_ADDR_WIDTH_MASK      0x0000F000
#define MLB_SN_CONFIG_DATA_WIDTH_SHIFT     16
#define MLB_SN_CONFIG_DATA_WIDTH_MASK      0x007F0000
#define MLB_SN_CONFIG_LATENCY2_MASK        0x00800000
#define MLB_SN_CONFIG_SPARE_ROWS_SHIFT     24
#define MLB_SN_CONFIG_SPARE_ROWS_MASK      0x03000000
#define MLB_SN_CONFIG_SPARE_COLS_SHIFT     26
#define MLB_SN_CONFIG_SPARE_COLS_MASK      0x0C000000

/* STATUS */
#define MLB_SN_STATUS_SCAN_READY           0x00000001
#define MLB_SN_STATUS_BIST_ACTIVE          0x00000002
#define MLB_SN_STATUS_BUSY                 0x00000004
#define MLB_SN_STATUS_BIST_PASS            0x00000008
#define MLB_SN_STATUS_BIST_FAIL            0x00000010
#define MLB_SN_STATUS_BIST_DONE            0x00000100
#define MLB_SN_STATUS_SCAN_FAIL            0x00000200
#define MLB_SN_STATUS_OVERRUN              0x00000400
#define MLB_SN_STATUS_OVERFLOW             0x00000800
#define MLB_SN_STATUS_REPAIR_STRAY         0x00001000

/* COMMAND */
#define MLB_SN_CMD_BIST_START              0x00000001
#define MLB_SN_CMD_ABORT                   0x00000002
#define MLB_SN_CMD_APPLY                   0x00000004

/* SCAN_CTRL */
#define MLB_SN_SCAN_ENABLE                 0x00000001
#define MLB_SN_SCAN_MODE_COMPARE           0x00000002
#define MLB_SN_SCAN_SETTLE_SHIFT           2
#define MLB_SN_SCAN_SETTLE_MASK            0x0000001C
#define MLB_SN_SCAN_WORDS_SHIFT            5
#define MLB_SN_SCAN_WORDS_MASK             0x000007E0
#define MLB_SN_SCAN_OFFSET_SHIFT           11
#define MLB_SN_SCAN_OFFSET_MASK            0x003FF800

/* MBIST_CTRL */
#define MLB_SN_MBIST_SELECT_SHIFT          0
#define MLB_SN_MBIST_SELECT_MASK           0x0000000F
#define MLB_SN_MBIST_BACKGROUND_SHIFT      4
#define MLB_SN_MBIST_BACKGROUND_MASK       0x00000030
#define MLB_SN_MBIST_REPAIR_EN             0x00000040

/* Backgrounds */
#define MLB_SN_BG_SOLID                    0
#define MLB_SN_BG_CHECKERBOARD             1
#define MLB_SN_BG_ROW_STRIPE               2
#define MLB_SN_BG_COL_STRIPE               3

/* MBIST_RESULT, one code per memory */
#define MLB_SN_RESULT_WIDTH                4
#define MLB_SN_RESULT_NOT_RUN              0
#define MLB_SN_RESULT_GOOD                 1
#define MLB_SN_RESULT_FAIL                 2
#define MLB_SN_RESULT_REPAIRED             3
#define MLB_SN_RESULT_UNREPAIRABLE         4
#define MLB_SN_RESULT_FAIL_AFTER_REPAIR    5

/* MBIST_FIRST */
#define MLB_SN_FIRST_VALID                 0x00000001
#define MLB_SN_FIRST_MEM_SHIFT             1
#define MLB_SN_FIRST_MEM_MASK              0x00000006
#define MLB_SN_FIRST_ADDR_SHIFT            4
#define MLB_SN_FIRST_ADDR_MASK             0x0003FFF0

/* March element, two per MARCHk register */
#define MLB_SN_ELEMENT_DOWN                0x8000
#define MLB_SN_ELEMENT_COUNT_SHIFT         12
#define MLB_SN_ELEMENT_COUNT_MASK          0x7000
#define MLB_SN_OP_WRITE                    0x2
#define MLB_SN_OP_INVERSE                  0x1

/* REPAIR_ROWS and REPAIR_COLS entries */
#define MLB_SN_ROW_ENTRY_WIDTH             16
#define MLB_SN_ROW_ENABLE                  0x8000
#define MLB_SN_ROW_ADDR_MASK               0x3FFF
#define MLB_SN_COL_ENTRY_WIDTH             8
#define MLB_SN_COL_ENABLE                  0x80
#define MLB_SN_COL_INDEX_MASK              0x3F

/* ============================================================================
 * Helpers
 * ============================================================================
 */

/* Header of a control or scan packet. */
static inline uint16_t mlb_sn_header(uint32_t type, uint32_t node, uint32_t reg, int capture)
{
    return (uint16_t)(((type & 0x3u) << MLB_SN_HDR_TYPE_SHIFT)
                    | ((node & 0x3Fu) << MLB_SN_HDR_NODE_SHIFT)
                    | ((capture ? 1u : 0u) << MLB_SN_HDR_CAPTURE_SHIFT)
                    | (reg & MLB_SN_HDR_REG_MASK));
}

/* March element with count operations, operation k in ops bits 2k+1:2k. */
static inline uint16_t mlb_sn_element(int down, uint32_t count, uint32_t ops)
{
    return (uint16_t)((down ? MLB_SN_ELEMENT_DOWN : 0u)
                    | ((count << MLB_SN_ELEMENT_COUNT_SHIFT) & MLB_SN_ELEMENT_COUNT_MASK)
                    | (ops & 0x0FFFu));
}

static inline uint32_t mlb_sn_result(uint32_t result, uint32_t mem)
{
    return (result >> (MLB_SN_RESULT_WIDTH * mem)) & 0xFu;
}

#endif /* MLB_SN_REGS_H */
