/* Register map of the Fayal-LPDDRC APB register file. */
#ifndef FY_LPDDRC_REGS_H
#define FY_LPDDRC_REGS_H

#include <stdint.h>

/* GLOBAL REGISTERS */
#define FY_CTRL 0x000u
#define FY_STATUS 0x004u /* read-only */
#define FY_CMD 0x008u /* write-only, reads 0 */
#define FY_INT_STATUS 0x00Cu /* write 1 to clear */
#define FY_INT_ENABLE 0x010u
#define FY_WATERMARK 0x014u
#define FY_URGENCY 0x018u
#define FY_PAGE 0x01Cu
#define FY_REFCFG 0x020u
#define FY_ERRCFG_WINDOW 0x024u
#define FY_ERRCFG_THRESH 0x028u
#define FY_PD_IDLE 0x02Cu
#define FY_SR_IDLE 0x030u
#define FY_RT_PREFETCH 0x034u
#define FY_ERR_COUNT 0x038u /* read-only */
#define FY_RT_LIMIT 0x03Cu
#define FY_COUNTER_CTRL 0x040u
#define FY_ERR_TOTAL0 0x044u /* read-only */
#define FY_ERR_TOTAL1 0x048u /* read-only */

/* CTRL */
#define FY_CTRL_ADMIT_EN (1u << 0)
#define FY_CTRL_HASH_EN (1u << 1)
#define FY_CTRL_DRAIN_MODE (1u << 2)
#define FY_CTRL_AUTO_STEP_DOWN (1u << 3)
#define FY_CTRL_REFRESH_EN (1u << 4)
#define FY_CTRL_INIT_EN (1u << 5)
#define FY_CTRL_BOOT_SP_SHIFT 8u
#define FY_CTRL_BOOT_SP_MASK (0x3u << FY_CTRL_BOOT_SP_SHIFT) /* 0 to 2 */

/* STATUS */
#define FY_STATUS_CUR_SP_MASK 0x3u
#define FY_STATUS_INIT_DONE (1u << 2)
#define FY_STATUS_SWITCH_BUSY (1u << 3)
#define FY_STATUS_SELF_REFRESH (1u << 4)
#define FY_STATUS_POWER_DOWN_SHIFT 5u
#define FY_STATUS_POWER_DOWN_MASK (0x3u << FY_STATUS_POWER_DOWN_SHIFT)
#define FY_STATUS_WM_TIMEOUT (1u << 7)
#define FY_STATUS_ERR_AT_FLOOR (1u << 8)
#define FY_STATUS_CMD_PENDING (1u << 9)
#define FY_STATUS_SWITCH_REFUSED (1u << 10)

/* CMD */
#define FY_CMD_OP_MASK 0x3u
#define FY_CMD_OP_SWITCH 1u
#define FY_CMD_OP_SR_ENTER 2u
#define FY_CMD_OP_SR_EXIT 3u
#define FY_CMD_SP_SHIFT 4u
#define FY_CMD_SP_MASK (0x3u << FY_CMD_SP_SHIFT)
#define FY_CMD_VALUE(op, sp) ((uint32_t)(op) | ((uint32_t)(sp) << FY_CMD_SP_SHIFT))

/* INT_STATUS and INT_ENABLE */
#define FY_INT_SWITCH_DONE (1u << 0)
#define FY_INT_STEP_DOWN (1u << 1)
#define FY_INT_INIT_DONE (1u << 2)
#define FY_INT_CMD_REFUSED (1u << 3)
#define FY_INT_SWITCH_REFUSED (1u << 4)
#define FY_INT_MASK 0x1Fu

/* WATERMARK, URGENCY, PAGE, REFCFG */
#define FY_WATERMARK_WR_HIGH_SHIFT 0u
#define FY_WATERMARK_WR_HIGH_MASK (0x3Fu << FY_WATERMARK_WR_HIGH_SHIFT)
#define FY_WATERMARK_WR_LOW_SHIFT 8u
#define FY_WATERMARK_WR_LOW_MASK (0x3Fu << FY_WATERMARK_WR_LOW_SHIFT)
#define FY_WATERMARK_DRAIN_MIN_SHIFT 16u
#define FY_WATERMARK_DRAIN_MIN_MASK (0x3Fu << FY_WATERMARK_DRAIN_MIN_SHIFT)
#define FY_WATERMARK_DRAIN_CYCLES_SHIFT 24u
#define FY_WATERMARK_DRAIN_CYCLES_MASK (0xFFu << FY_WATERMARK_DRAIN_CYCLES_SHIFT)
#define FY_QUEUE_DEPTH 48u /* WR_HIGH + RT_RESERVE may not exceed it */
#define FY_URGENCY_THRESH_SHIFT 0u
#define FY_URGENCY_THRESH_MASK (0xFFu << FY_URGENCY_THRESH_SHIFT)
#define FY_URGENCY_QUEUE_WAIT_SHIFT 16u
#define FY_URGENCY_QUEUE_WAIT_MASK (0xFFFFu << FY_URGENCY_QUEUE_WAIT_SHIFT)
#define FY_PAGE_IDLE_CLOSE_SHIFT 0u
#define FY_PAGE_IDLE_CLOSE_MASK (0xFFu << FY_PAGE_IDLE_CLOSE_SHIFT)
#define FY_PAGE_RT_RESERVE_SHIFT 8u
#define FY_PAGE_RT_RESERVE_MASK (0x3Fu << FY_PAGE_RT_RESERVE_SHIFT)
#define FY_P3RT_RT_RESERVE_MIN 16u /* least RT_RESERVE on P3RT, and its reset value */
#define FY_REFCFG_SETTLE_MASK 0x1Fu /* two's complement, -8 to +6 */

/* ERRCFG, idle counts, ERR_COUNT, RT_LIMIT */
#define FY_ERRCFG_WINDOW_MASK 0xFFFFFFu
#define FY_ERRCFG_THRESH_MASK 0xFFFFu
#define FY_PD_IDLE_MASK 0xFFFFu
#define FY_SR_IDLE_MASK 0xFFFFFFu
#define FY_ERR_COUNT_CH0_SHIFT 0u
#define FY_ERR_COUNT_CH1_SHIFT 16u
#define FY_ERR_COUNT_CH_MASK 0xFFFFu
#define FY_RT_LIMIT_MASK 0x1FFu

/* RT_PREFETCH */
#define FY_RT_PREFETCH_WATERMARK_SHIFT 0u
#define FY_RT_PREFETCH_WATERMARK_MASK (0xFFu << FY_RT_PREFETCH_WATERMARK_SHIFT)
#define FY_RT_PREFETCH_TIMEOUT_SHIFT 16u
#define FY_RT_PREFETCH_TIMEOUT_MASK (0xFFFFu << FY_RT_PREFETCH_TIMEOUT_SHIFT)

/* COUNTER_CTRL */
#define FY_COUNTER_CTRL_SNAPSHOT (1u << 0)
#define FY_COUNTER_CTRL_CLEAR (1u << 1)
#define FY_COUNTER_CTRL_BUSY (1u << 31) /* read-only */

/* PER-PORT REGISTERS */
#define FY_PORT_BASE(p) (0x100u + 0x80u * (uint32_t)(p))
#define FY_QOS_RATE(p) (FY_PORT_BASE(p) + 0x00u)
#define FY_QOS_BURST(p) (FY_PORT_BASE(p) + 0x04u)
#define FY_QOS_WEIGHT(p) (FY_PORT_BASE(p) + 0x08u)
#define FY_STARVE_BOUND(p) (FY_PORT_BASE(p) + 0x0Cu)
#define FY_PORT_DEADLINE(p) (FY_PORT_BASE(p) + 0x10u)
#define FY_RD_BYTES_LO(p) (FY_PORT_BASE(p) + 0x20u) /* counters read-only */
#define FY_RD_BYTES_HI(p) (FY_PORT_BASE(p) + 0x24u)
#define FY_WR_BYTES_LO(p) (FY_PORT_BASE(p) + 0x28u)
#define FY_WR_BYTES_HI(p) (FY_PORT_BASE(p) + 0x2Cu)
#define FY_LAT_SUM(p) (FY_PORT_BASE(p) + 0x30u)
#define FY_LAT_MAX(p) (FY_PORT_BASE(p) + 0x34u)
#define FY_LAT_COUNT(p) (FY_PORT_BASE(p) + 0x38u)
#define FY_REGION_BASE(p, n) (FY_PORT_BASE(p) + 0x40u + 8u * (uint32_t)(n))
#define FY_REGION_LIMIT(p, n) (FY_PORT_BASE(p) + 0x44u + 8u * (uint32_t)(n))

#define FY_QOS_RATE_MASK 0xFFFFu /* 8.8 fixed point */
#define FY_QOS_BURST_MASK 0xFFFFu
#define FY_QOS_WEIGHT_MASK 0xFFu
#define FY_QOS_WEIGHT_HIT_CAP_SHIFT 8u
#define FY_QOS_WEIGHT_HIT_CAP_MASK (0x3Fu << FY_QOS_WEIGHT_HIT_CAP_SHIFT)
#define FY_STARVE_BOUND_MASK 0xFFFFu
#define FY_PORT_DEADLINE_MASK 0xFFu
#define FY_LAT_MAX_MASK 0xFFFFu /* saturates at 0xFFFF */
#define FY_REGION_ENABLE (1u << 28)
#define FY_REGION_READ (1u << 29)
#define FY_REGION_WRITE (1u << 30)
#define FY_REGION_PAGE_MASK 0xFFFFFu

/* TIMING TABLES, one parameter per register */
#define FY_TIMING_BASE(sp) (0x400u + 0x80u * (uint32_t)(sp))
#define FY_T_RCD 0x00u
#define FY_T_RP 0x04u
#define FY_T_RAS 0x08u
#define FY_T_RTP 0x0Cu
#define FY_T_WR 0x10u
#define FY_T_RRD 0x14u
#define FY_T_FAW 0x18u
#define FY_T_CCD_S 0x1Cu
#define FY_T_CCD_L 0x20u
#define FY_T_WTR 0x24u
#define FY_T_RTW 0x28u
#define FY_T_RFCPB 0x2Cu
#define FY_T_RFCAB 0x30u
#define FY_T_PBR2PBR 0x34u
#define FY_T_MRW 0x38u
#define FY_T_MRD 0x3Cu
#define FY_T_XP 0x40u
#define FY_T_CKE 0x44u
#define FY_T_XSR 0x48u
#define FY_T_SR 0x4Cu
#define FY_T_REFIPB 0x50u
#define FY_TIMING_MASK 0xFFu
#define FY_T_REFIPB_MASK 0xFFFu

/* MRW TABLES */
#define FY_MRW_BASE(sp) (0x600u + 0x40u * (uint32_t)(sp))
#define FY_MRW_ENTRY(sp, n) (FY_MRW_BASE(sp) + 4u * (uint32_t)(n))
#define FY_MRW_ENTRIES 8u
#define FY_MRW_VALID (1u << 31)
#define FY_MRW_AFTER (1u << 30)
#define FY_MRW_ADDR_SHIFT 0u
#define FY_MRW_DATA_SHIFT 8u
#define FY_MRW_DELAY_SHIFT 16u
#define FY_MRW(addr, data, delay) \
  (((uint32_t)(addr) & 0xFFu) | (((uint32_t)(data) & 0xFFu) << FY_MRW_DATA_SHIFT) | \
   (((uint32_t)(delay) & 0xFFu) << FY_MRW_DELAY_SHIFT))

#endif
