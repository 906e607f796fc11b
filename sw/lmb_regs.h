/* Lucena-MBC register map, as seen on the APB port */
#ifndef LMB_REGS_H
#define LMB_REGS_H

#include <stdint.h>

/* Control and status */
#define LMB_ID                      0x000u
#define LMB_STATUS                  0x004u
#define LMB_INT_STATUS              0x008u
#define LMB_INT_ENABLE              0x00Cu
#define LMB_COMMIT                  0x010u
#define LMB_DEST_ID                 0x014u
#define LMB_LINK_REPLAY_TIMEOUT     0x018u
#define LMB_COMMIT_WAIT             0x01Cu

#define LMB_ID_VALUE                0x4C4D4201u

#define LMB_STATUS_INIT_DONE        (1u << 0)
#define LMB_STATUS_LINK_UP          (1u << 1)
#define LMB_STATUS_COMMIT_BUSY      (1u << 2)
#define LMB_STATUS_COMMIT_RESULT(v) (((v) >> 4) & 0x3u)
#define LMB_COMMIT_RESULT_NONE      0u
#define LMB_COMMIT_RESULT_APPLIED   1u
#define LMB_COMMIT_RESULT_ABORTED   2u
#define LMB_COMMIT_RESULT_TIMEOUT   3u

#define LMB_INT_LINK_CRC            (1u << 0)
#define LMB_INT_PKT_FAULT           (1u << 1)
#define LMB_INT_PKT_ERRRSP          (1u << 2)
#define LMB_INT_DROPPED_ID          (1u << 3)
#define LMB_INT_ECC_CE              (1u << 4)
#define LMB_INT_ECC_UE              (1u << 5)
#define LMB_INT_COMMIT_DONE         (1u << 6)
#define LMB_INT_INIT_DONE           (1u << 7)
#define LMB_INT_SCRUB_UE            (1u << 8)
#define LMB_INT_COMMIT_TIMEOUT      (1u << 9)

/* Rank-wait bound of a commit, in memory cycles, taken with each COMMIT write */
#define LMB_COMMIT_WAIT_LIMIT(v)    ((uint32_t)(v) & 0x1FFFFu)
#define LMB_COMMIT_WAIT_RESET       0x10000u

#define LMB_COMMIT_GO               (1u << 31)
#define LMB_COMMIT_SC(mask)         (((uint32_t)(mask) & 0x3u) << 8)
#define LMB_GROUP_TIMING            (1u << 0)
#define LMB_GROUP_REFRESH           (1u << 1)
#define LMB_GROUP_SCHED             (1u << 2)
#define LMB_GROUP_SCRUB             (1u << 3)
#define LMB_GROUP_RETIRE            (1u << 4)
#define LMB_GROUP_MAP               (1u << 5)
#define LMB_GROUP_INIT              (1u << 6)
#define LMB_GROUP_LINK              (1u << 7)

/* Address map, each select names a byte address bit */
#define LMB_MAP_SC_RANK             0x020u
#define LMB_MAP_BG                  0x024u
#define LMB_MAP_BA                  0x028u
#define LMB_MAP_COL                 0x02Cu
#define LMB_MAP_ROW_BASE            0x030u
#define LMB_CAPACITY                0x034u

/* Scheduling and retirement */
#define LMB_PAGE_POLICY             0x040u
#define LMB_WATERMARK               0x044u
#define LMB_QOS_MAP                 0x048u
#define LMB_RETIRE                  0x04Cu

#define LMB_PAGE_CLOSED             0u
#define LMB_PAGE_OPEN               1u
#define LMB_PAGE_IDLE               2u
#define LMB_PAGE_POLICY_VALUE(policy, idle) (((uint32_t)(idle) & 0xFFu) << 8 | ((policy) & 0x3u))
#define LMB_WATERMARK_VALUE(low, high)      (((uint32_t)(high) & 0x3Fu) << 8 | ((low) & 0x3Fu))
#define LMB_RETIRE_RANK(sc, rank)           (1u << (2u * (sc) + (rank)))

/* Refresh */
#define LMB_REF_CTRL                0x050u
#define LMB_REF_TREFI               0x054u

#define LMB_REF_MODE_2X             (1u << 0)
#define LMB_REF_SAME_BANK           (1u << 1)
#define LMB_REF_POSTPONE(n)         (((uint32_t)(n) & 0xFu) << 4)
#define LMB_REF_PULLIN(n)           (((uint32_t)(n) & 0xFu) << 8)

/* Power-down, self-refresh on idle and ZQ calibration, group 1 */
#define LMB_PWR_CTRL                0x070u
#define LMB_PWR_IDLE                0x074u
#define LMB_ZQ_CTRL                 0x078u
#define LMB_ZQ_TIME                 0x07Cu

#define LMB_PWR_PD_EN               (1u << 0)
#define LMB_PWR_SR_EN               (1u << 1)
#define LMB_PWR_ZQ_EN               (1u << 2)
#define LMB_PWR_T_PD(tck)           (((uint32_t)(tck) & 0xFFu) << 8)
#define LMB_PWR_IDLE_VALUE(pd, sr)  (((uint32_t)(sr) & 0xFFFFu) << 16 | ((uint32_t)(pd) & 0xFFFu))
#define LMB_ZQ_TIME_VALUE(cal, lat) (((uint32_t)(lat) & 0xFFu) << 16 | ((uint32_t)(cal) & 0xFFFu))

/* Patrol scrub, group 3 */
#define LMB_SCRUB_RATE              0x058u

/* Latency and initialization table */
#define LMB_LAT                     0x060u
#define LMB_INIT_COUNT              0x064u
#define LMB_INIT_TABLE(n)           (0x200u + 4u * (n))
#define LMB_INIT_ENTRIES            32u

#define LMB_LAT_VALUE(cl, cwl)      (((uint32_t)(cwl) & 0xFFu) << 8 | ((cl) & 0xFFu))
#define LMB_INIT_END                0u
#define LMB_INIT_MRW                1u
#define LMB_INIT_MPC                2u
#define LMB_INIT_WAIT               3u
#define LMB_INIT_RESET              4u
#define LMB_INIT_ENTRY(op, targets, arg) \
  (((uint32_t)(op) & 0xFu) << 28 | ((uint32_t)(targets) & 0xFu) << 24 | ((uint32_t)(arg) & 0xFFFFFFu))
#define LMB_INIT_TARGET(sc, rank)   (1u << (2u * (sc) + (rank)))

/* Timing sets, one register per constraint, value in bits 11:0 */
#define LMB_TIMING_SELECT           0x0F0u
#define LMB_TIMING_A                0x100u
#define LMB_TIMING_B                0x180u

enum lmb_timing_index {
  LMB_T_RCD = 0,
  LMB_T_RP,
  LMB_T_RAS,
  LMB_T_RC,
  LMB_T_RRD_S,
  LMB_T_RRD_L,
  LMB_T_FAW,
  LMB_T_CCD_S,
  LMB_T_CCD_L,
  LMB_T_CCD_L_WR,
  LMB_T_WTR_S,
  LMB_T_WTR_L,
  LMB_T_RTP,
  LMB_T_WR,
  LMB_T_RTW,
  LMB_T_RTR_RANK,
  LMB_T_WTW_RANK,
  LMB_T_WTR_RANK,
  LMB_T_PPD,
  LMB_T_RFC1,
  LMB_T_RFC2,
  LMB_T_RFCSB,
  LMB_T_RRD_SB,
  LMB_T_XP,
  LMB_T_CPDED,
  LMB_T_XS,
  LMB_T_MRD,
  LMB_NUM_TIMING
};

#define LMB_TIMING_REG(set_base, index) ((set_base) + 4u * (uint32_t)(index))

/* Error counters and logs; a write of any value clears a counter */
#define LMB_ERR_LINK_CRC            0x300u
#define LMB_ERR_PKT_FAULT           0x304u
#define LMB_ERR_PKT_ERRRSP          0x308u
#define LMB_ERR_DROPPED_ID          0x30Cu
#define LMB_ERR_ECC_CE              0x310u
#define LMB_ERR_ECC_UE              0x314u
#define LMB_ERR_SCRUB_CE            0x318u
#define LMB_ERR_SCRUB_UE            0x31Cu
#define LMB_LOG_DROPPED_ID          0x320u
#define LMB_LOG_ECC_ADDR            0x324u
#define LMB_LOG_SCRUB_ADDR          0x328u

#define LMB_LOG_ECC_SC(v)           ((v) & 0x1u)
#define LMB_LOG_ECC_RANK(v)         (((v) >> 1) & 0x1u)
#define LMB_LOG_ECC_BG(v)           (((v) >> 2) & 0x7u)
#define LMB_LOG_ECC_BA(v)           (((v) >> 5) & 0x3u)
#define LMB_LOG_ECC_ROW(v)          (((v) >> 7) & 0x3FFFFu)
#define LMB_LOG_ECC_UE(v)           (((v) >> 31) & 0x1u)

#endif
