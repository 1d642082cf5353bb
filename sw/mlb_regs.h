/* ============================================================================
 * mlb_regs.h : Montbretia-LBIST register map for software
 * ============================================================================
 */

#ifndef MLB_REGS_H
#define MLB_REGS_H

#include <stdint.h>

/* ============================================================================
 * Register offsets, bytes from the block base
 * ============================================================================
 */
#define MLB_REG_ID              0x00
#define MLB_REG_CONFIG          0x04
#define MLB_REG_CTRL            0x08
#define MLB_REG_CMD             0x0C
#define MLB_REG_STATUS          0x10
#define MLB_REG_IRQ_EN          0x14
#define MLB_REG_SEED            0x18
#define MLB_REG_CHAIN_LENGTH    0x1C
#define MLB_REG_WINDOW_COUNT    0x20
#define MLB_REG_WINDOW_PATTERNS 0x24
#define MLB_REG_SE_SETTLE       0x28
#define MLB_REG_WEIGHT          0x2C
#define MLB_REG_MASK_NEXT0      0x30
#define MLB_REG_MASK_NEXT1      0x34
#define MLB_REG_SIG_DATA        0x38
#define MLB_REG_EXPECTED        0x3C
#define MLB_REG_FAIL_INFO       0x40
#define MLB_REG_MISR            0x44

/* ============================================================================
 * Reset and constant values
 * ============================================================================
 */
#define MLB_ID_VALUE                    0x4D4C4210
#define MLB_WINDOW_COUNT_RESET          1
#define MLB_WINDOW_PATTERNS_RESET       1
#define MLB_SE_SETTLE_RESET             2
#define MLB_WINDOW_COUNT_MAX            16
#define MLB_SE_SETTLE_MIN               1
#define MLB_SE_SETTLE_MAX               6
#define MLB_SIG_RING_DEPTH              16

/* ============================================================================
 * Fields
 * ============================================================================
 */

/* ID, block code "MLB" and the release as major.minor (0x10 is 1.0) */
#define MLB_ID_BLOCK_SHIFT                 8
#define MLB_ID_BLOCK_MASK                  0xFFFFFF00
#define MLB_ID_BLOCK                       0x4D4C42
#define MLB_ID_MAJOR_SHIFT                 4
#define MLB_ID_MAJOR_MASK                  0x000000F0
#define MLB_ID_MINOR_SHIFT                 0
#define MLB_ID_MINOR_MASK                  0x0000000F

/* CONFIG */
#define MLB_CONFIG_NUM_CHAINS_SHIFT        0
#define MLB_CONFIG_NUM_CHAINS_MASK         0x0000007F
#define MLB_CONFIG_MAX_CHAIN_LENGTH_SHIFT  8
#define MLB_CONFIG_MAX_CHAIN_LENGTH_MASK   0x0007FF00
#define MLB_CONFIG_PAR_PORT_EN_SHIFT       24
#define MLB_CONFIG_PAR_PORT_EN_MASK        0x01000000
#define MLB_CONFIG_WINDOW_SIG_EN_SHIFT     25
#define MLB_CONFIG_WINDOW_SIG_EN_MASK      0x02000000
#define MLB_CONFIG_EDT_EN_SHIFT            26
#define MLB_CONFIG_EDT_EN_MASK             0x04000000

/* CTRL */
#define MLB_CTRL_RELOAD_SHIFT              0
#define MLB_CTRL_RELOAD_MASK               0x00000001
#define MLB_CTRL_MODE_SHIFT                1
#define MLB_CTRL_MODE_MASK                 0x00000002
#define MLB_CTRL_MODE_LBIST                0
#define MLB_CTRL_MODE_EDT                  1

/* CMD, write exactly one bit */
#define MLB_CMD_START                      0x00000001
#define MLB_CMD_ABORT                      0x00000002
#define MLB_CMD_ARM                        0x00000004

/* STATUS */
#define MLB_STATUS_BUSY                    0x00000001
#define MLB_STATUS_DONE                    0x00000002
#define MLB_STATUS_RELOADED                0x00000004
#define MLB_STATUS_ARMED                   0x00000008
#define MLB_STATUS_PASS                    0x00000010
#define MLB_STATUS_FAIL                    0x00000020
#define MLB_STATUS_EXTEST_IN               0x00000040
#define MLB_STATUS_ISOLATE                 0x00000080
#define MLB_STATUS_CODE_SHIFT              8
#define MLB_STATUS_CODE_MASK               0x00000F00

/* IRQ_EN */
#define MLB_IRQ_EN_DONE                    0x00000001
#define MLB_IRQ_EN_RELOADED                0x00000002

/* CHAIN_LENGTH, WINDOW_COUNT, WINDOW_PATTERNS, SE_SETTLE */
#define MLB_CHAIN_LENGTH_MASK              0x000007FF
#define MLB_WINDOW_COUNT_MASK              0x0000001F
#define MLB_WINDOW_PATTERNS_MASK           0x0000FFFF
#define MLB_SE_SETTLE_MASK                 0x00000007

/* WEIGHT, two bits per chain group (chain mod 8) */
#define MLB_WEIGHT_GROUP_WIDTH             2
#define MLB_WEIGHT_GROUPS                  8
#define MLB_WEIGHT_HALF                    0
#define MLB_WEIGHT_QUARTER                 1
#define MLB_WEIGHT_THREE_QUARTER           2
#define MLB_WEIGHT_EIGHTH                  3

/* FAIL_INFO */
#define MLB_FAIL_INFO_FAIL_MAP_SHIFT       0
#define MLB_FAIL_INFO_FAIL_MAP_MASK        0x0000FFFF
#define MLB_FAIL_INFO_FIRST_FAIL_SHIFT     16
#define MLB_FAIL_INFO_FIRST_FAIL_MASK      0x000F0000

/* ============================================================================
 * Result codes in STATUS.CODE
 * ============================================================================
 */
#define MLB_CODE_NONE                      0
#define MLB_CODE_PASS                      1
#define MLB_CODE_FAIL                      2
#define MLB_CODE_ABORTED                   3
#define MLB_CODE_ERR_ZERO_SEED             4
#define MLB_CODE_ERR_CHAIN_LENGTH          5
#define MLB_CODE_ERR_WINDOW_COUNT          6
#define MLB_CODE_ERR_WINDOW_PATTERNS       7
#define MLB_CODE_ERR_SETTLE                8
#define MLB_CODE_ERR_MODE                  9

/* ============================================================================
 * IEEE 1500 wrapper instructions
 * ============================================================================
 */
#define MLB_WIR_WIDTH                      4
#define MLB_WIR_CAPTURE_VALUE              0x1
#define MLB_WIR_BYPASS                     0x0
#define MLB_WIR_PRELOAD                    0x1
#define MLB_WIR_EXTEST_IN                  0x2
#define MLB_WIR_EXTEST_IN_PAR              0x3
#define MLB_WIR_EXTEST_OUT                 0x4
#define MLB_WIR_EXTEST_OUT_PAR             0x5
#define MLB_WIR_REG_ACCESS                 0x8
#define MLB_WIR_ISOLATE_BYPASS             0x9

/* ============================================================================
 * 1500 register-access frame (RACC), bit 0 is shifted out first
 * ============================================================================
 */
#define MLB_RACC_WIDTH                     39
#define MLB_RACC_DATA_SHIFT                0
#define MLB_RACC_DATA_WIDTH                32
#define MLB_RACC_ADDR_SHIFT                32
#define MLB_RACC_ADDR_WIDTH                6
#define MLB_RACC_WRITE_SHIFT               38
#define MLB_RACC_BUSY_SHIFT                32
#define MLB_RACC_DONE_SHIFT                33
#define MLB_RACC_ERROR_SHIFT               34
#define MLB_RACC_OVERRUN_SHIFT             35

/* ============================================================================
 * Helpers
 * ============================================================================
 */

/* Shift-in frame for a register access at byte offset reg. */
static inline uint64_t mlb_racc_frame(uint32_t reg, int write, uint32_t data)
{
    return ((uint64_t)(write ? 1u : 0u) << MLB_RACC_WRITE_SHIFT)
         | ((uint64_t)((reg >> 2) & 0x3Fu) << MLB_RACC_ADDR_SHIFT)
         | (uint64_t)data;
}

static inline uint32_t mlb_status_code(uint32_t status)
{
    return (status & MLB_STATUS_CODE_MASK) >> MLB_STATUS_CODE_SHIFT;
}

static inline uint32_t mlb_weight_field(uint32_t group, uint32_t code)
{
    return (code & 0x3u) << (MLB_WEIGHT_GROUP_WIDTH * group);
}

#endif /* MLB_REGS_H */
