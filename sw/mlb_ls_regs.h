/* ============================================================================
 * mlb_ls_regs.h : lockstep subsystem registers for software
 * ============================================================================
 */

#ifndef MLB_LS_REGS_H
#define MLB_LS_REGS_H

#include <stdint.h>

/* ============================================================================
 * Register byte addresses
 * ============================================================================
 */
#define MLB_LS_REG_ID                  0x00
#define MLB_LS_REG_CONFIG              0x04
#define MLB_LS_REG_CTRL                0x08
#define MLB_LS_REG_CKPT_INTERVAL       0x0C
#define MLB_LS_REG_QUIESCE_TIMEOUT     0x10
#define MLB_LS_REG_RECOVERY_TIMEOUT    0x14
#define MLB_LS_REG_COMMAND             0x18
#define MLB_LS_REG_STATUS              0x1C
#define MLB_LS_REG_EVENTS              0x20
#define MLB_LS_REG_FIRST_MISMATCH      0x24
#define MLB_LS_REG_SELFTEST_RESULT     0x28
#define MLB_LS_REG_CKPT_COUNT          0x2C
#define MLB_LS_REG_ROLLBACK_COUNT      0x30
#define MLB_LS_REG_MISMATCH_COUNT      0x34

/* ============================================================================
 * Reset and constant values
 * ============================================================================
 */
#define MLB_LS_ID_VALUE                0x4D4C5301
#define MLB_LS_CTRL_RESET              0x00000001
#define MLB_LS_TIMEOUT_RESET           0x000003FF
#define MLB_LS_MAX_GROUPS              16
#define MLB_LS_COUNT_MAX               0xFFFF
#define MLB_LS_ROLLBACKS_MAX           15

/* ============================================================================
 * Fields
 * ============================================================================
 */

/* ID, block code "MLS" and the release as major.minor (0x01 is 0.1) */
#define MLB_LS_ID_BLOCK_SHIFT              8
#define MLB_LS_ID_BLOCK_MASK               0xFFFFFF00
#define MLB_LS_ID_BLOCK                    0x4D4C53
#define MLB_LS_ID_MAJOR_SHIFT              4
#define MLB_LS_ID_MAJOR_MASK               0x000000F0
#define MLB_LS_ID_MINOR_SHIFT              0
#define MLB_LS_ID_MINOR_MASK               0x0000000F

/* CONFIG, the build parameters */
#define MLB_LS_CONFIG_DELAY_SHIFT          0
#define MLB_LS_CONFIG_DELAY_MASK           0x00000003
#define MLB_LS_CONFIG_GROUPS_SHIFT         4
#define MLB_LS_CONFIG_GROUPS_MASK          0x000000F0
#define MLB_LS_CONFIG_NUM_CHAINS_SHIFT     8
#define MLB_LS_CONFIG_NUM_CHAINS_MASK      0x00007F00
#define MLB_LS_CONFIG_CHAIN_LENGTH_SHIFT   16
#define MLB_LS_CONFIG_CHAIN_LENGTH_MASK    0x07FF0000
#define MLB_LS_CONFIG_SE_SETTLE_SHIFT      28
#define MLB_LS_CONFIG_SE_SETTLE_MASK       0xF0000000

/* CTRL, IRQ_ENABLE takes the EVENTS bits shifted up */
#define MLB_LS_CTRL_LIMIT_SHIFT            0
#define MLB_LS_CTRL_LIMIT_MASK             0x0000000F
#define MLB_LS_CTRL_IRQ_SHIFT              8
#define MLB_LS_CTRL_IRQ_MASK               0x00003F00

/* CKPT_INTERVAL, QUIESCE_TIMEOUT and RECOVERY_TIMEOUT */
#define MLB_LS_INTERVAL_MASK               0x00FFFFFF
#define MLB_LS_TIMEOUT_MASK                0x0000FFFF

/* COMMAND, exactly one command bit per write */
#define MLB_LS_CMD_CKPT                    0x00000001
#define MLB_LS_CMD_SELFTEST                0x00000002
#define MLB_LS_CMD_INJECT                  0x00000004
#define MLB_LS_CMD_CLEAR_ROLLBACKS         0x00000008
#define MLB_LS_CMD_GROUP_SHIFT             8
#define MLB_LS_CMD_GROUP_MASK              0x00000F00

/* STATUS */
#define MLB_LS_STATUS_STATE_SHIFT          0
#define MLB_LS_STATUS_STATE_MASK           0x0000000F
#define MLB_LS_STATUS_BANK_VALID           0x00000010
#define MLB_LS_STATUS_BANK_CURRENT         0x00000020
#define MLB_LS_STATUS_CAUSE_SHIFT          8
#define MLB_LS_STATUS_CAUSE_MASK           0x00000300
#define MLB_LS_STATUS_SELFTEST_BUSY        0x00001000
#define MLB_LS_STATUS_CKPT_PENDING         0x00002000
#define MLB_LS_STATUS_COMPARE_ON           0x00004000
#define MLB_LS_STATUS_ROLLBACKS_SHIFT      16
#define MLB_LS_STATUS_ROLLBACKS_MASK       0x000F0000

/* Sequencer states, STATUS.STATE */
#define MLB_LS_STATE_RUN                   0
#define MLB_LS_STATE_CKPT_QUIESCE          1
#define MLB_LS_STATE_CKPT_STOP             2
#define MLB_LS_STATE_CKPT_SHIFT            3
#define MLB_LS_STATE_RB_WAIT_LOW           4
#define MLB_LS_STATE_RB_WAIT_HIGH          5
#define MLB_LS_STATE_RB_RESTORE            6
#define MLB_LS_STATE_RB_CORE_RESET         7
#define MLB_LS_STATE_RB_RELEASE            8
#define MLB_LS_STATE_FATAL                 15

/* Fatal causes, STATUS.FATAL_CAUSE */
#define MLB_LS_CAUSE_NONE                  0
#define MLB_LS_CAUSE_LIMIT                 1
#define MLB_LS_CAUSE_TIMEOUT               2
#define MLB_LS_CAUSE_CRC                   3

/* EVENTS, also the IRQ_ENABLE bits */
#define MLB_LS_EV_CKPT_DONE                0x00000001
#define MLB_LS_EV_CKPT_DIFF                0x00000002
#define MLB_LS_EV_CKPT_LATE                0x00000004
#define MLB_LS_EV_ROLLBACK_DONE            0x00000008
#define MLB_LS_EV_SELFTEST_FAIL            0x00000010
#define MLB_LS_EV_FATAL                    0x00000020
#define MLB_LS_EV_ALL                      0x0000003F

/* FIRST_MISMATCH, SELFTEST_RESULT and the counts */
#define MLB_LS_GROUPS_MASK                 0x0000FFFF
#define MLB_LS_COUNT_MASK                  0x0000FFFF

/* ============================================================================
 * Helpers
 * ============================================================================
 */

/* INJECT command word for one compare group. */
static inline uint32_t mlb_ls_inject(uint32_t group)
{
    return MLB_LS_CMD_INJECT | ((group << MLB_LS_CMD_GROUP_SHIFT) & MLB_LS_CMD_GROUP_MASK);
}

/* CTRL word with a rollback limit and interrupt enables (EVENTS bits). */
static inline uint32_t mlb_ls_ctrl(uint32_t limit, uint32_t irq_events)
{
    return ((limit << MLB_LS_CTRL_LIMIT_SHIFT) & MLB_LS_CTRL_LIMIT_MASK)
         | ((irq_events << MLB_LS_CTRL_IRQ_SHIFT) & MLB_LS_CTRL_IRQ_MASK);
}

static inline uint32_t mlb_ls_state(uint32_t status)
{
    return (status & MLB_LS_STATUS_STATE_MASK) >> MLB_LS_STATUS_STATE_SHIFT;
}

/* Number of compare groups from CONFIG. */
static inline uint32_t mlb_ls_groups(uint32_t config)
{
    return ((config & MLB_LS_CONFIG_GROUPS_MASK) >> MLB_LS_CONFIG_GROUPS_SHIFT) + 1u;
}

#endif /* MLB_LS_REGS_H */
