#ifndef BN_D2D_REGS_H
#define BN_D2D_REGS_H

#include <stdint.h>

/* byte offsets from the adapter's APB base */
#define BN_D2D_INFO 0x000u
#define BN_D2D_CTRL 0x004u
#define BN_D2D_STATUS 0x008u
#define BN_D2D_REPLAY_TIMEOUT 0x00cu
#define BN_D2D_NAK_HOLDOFF 0x010u
#define BN_D2D_RETRAIN_REWINDS 0x014u
#define BN_D2D_TRAIN_TIMEOUT 0x018u
#define BN_D2D_TRAIN_ATTEMPTS 0x01cu
#define BN_D2D_BACKOFF_CYCLES 0x020u
#define BN_D2D_TRAIN_ARM 0x024u
#define BN_D2D_REPAIR_THRESHOLD 0x028u
#define BN_D2D_REPAIR_WINDOW 0x02cu
#define BN_D2D_ERR_STATUS 0x030u
#define BN_D2D_ERR_INFO 0x034u
#define BN_D2D_CNT_CTRL 0x038u
#define BN_D2D_CREDITS 0x03cu

/* lane vectors, lane 32k+b at bit b of word k */
#define BN_D2D_LANE_WORDS 8u
#define BN_D2D_LANE_EXCLUDE(word) (0x040u + 4u * (uint32_t)(word))
#define BN_D2D_RX_MAP(word) (0x060u + 4u * (uint32_t)(word))
#define BN_D2D_TX_MAP(word) (0x080u + 4u * (uint32_t)(word))
#define BN_D2D_REPAIRED(word) (0x0a0u + 4u * (uint32_t)(word))
#define BN_D2D_LANE_WORD(lane) ((uint32_t)(lane) >> 5)
#define BN_D2D_LANE_BIT(lane) (1u << ((uint32_t)(lane) & 31u))

/* event counters */
#define BN_D2D_CNT(index) (0x100u + 4u * (uint32_t)(index))

/* repair counters, lane 4k+b in byte b of word k */
#define BN_D2D_REPAIR_WORDS 64u
#define BN_D2D_REPAIR_CNT(word) (0x200u + 4u * (uint32_t)(word))
#define BN_D2D_REPAIR_CNT_ADDR(lane) BN_D2D_REPAIR_CNT((uint32_t)(lane) >> 2)
#define BN_D2D_REPAIR_CNT_LANE(value, lane) (((value) >> (8u * ((uint32_t)(lane) & 3u))) & 0xffu)

/* INFO, TXQ_DEPTH reads 0 for 256 */
#define BN_DINFO_LANES(value) ((value) & 0xffu)
#define BN_DINFO_GROUPS(value) (((value) >> 8) & 0xfu)
#define BN_DINFO_SPARES(value) (((value) >> 12) & 0xfu)
#define BN_DINFO_REPLAY_DEPTH(value) (((value) >> 16) & 0xffu)
#define BN_DINFO_TXQ_DEPTH(value) (((value) >> 24) & 0xffu)

/* CTRL, RETRAIN reads 0 */
#define BN_DCTRL_AUTO_REPAIR (1u << 0)
#define BN_DCTRL_RETRAIN (1u << 4)
#define BN_DCTRL_RESET 0x00000001u

/* STATUS */
#define BN_DST_STATE(value) ((value) & 0x7u)
#define BN_DST_STEP(value) (((value) >> 4) & 0x7u)
#define BN_DST_BEEN_ACTIVE (1u << 8)
#define BN_DST_RX_ERROR (1u << 9)
#define BN_DST_REWINDING (1u << 10)
#define BN_DST_ATTEMPTS(value) (((value) >> 12) & 0xfu)
#define BN_DST_WINDOW(value) (((value) >> 16) & 0x7fu)
#define BN_DST_TXQ(value) (((value) >> 24) & 0xffu)

/* link states, STATUS.STATE and ERR_INFO.STATE */
#define BN_DLS_RESET 0u
#define BN_DLS_TRAIN 1u
#define BN_DLS_ACTIVE 2u
#define BN_DLS_FAILED 3u
#define BN_DLS_DOWN 4u

/* training steps, STATUS.STEP */
#define BN_DTS_REQ 0u
#define BN_DTS_ACK 1u
#define BN_DTS_PRBS 2u
#define BN_DTS_MAP 3u
#define BN_DTS_READY 4u
#define BN_DTS_GUARD 5u

/* timer and threshold fields */
#define BN_D2D_REPLAY_TIMEOUT_MASK 0xffffu
#define BN_D2D_NAK_HOLDOFF_MASK 0xffu
#define BN_D2D_RETRAIN_REWINDS_MASK 0xfu
#define BN_D2D_TRAIN_TIMEOUT_MASK 0xffffu
#define BN_D2D_TRAIN_ATTEMPTS_MASK 0xfu
#define BN_D2D_BACKOFF_CYCLES_MASK 0xffffu
#define BN_D2D_TRAIN_ARM_MASK 0xffu
#define BN_D2D_REPAIR_THRESHOLD_MASK 0xffu
#define BN_D2D_REPAIR_WINDOW_MASK 0xffffffu

/* error kinds, ERR_STATUS bit and ERR_INFO.KIND */
#define BN_DERR_LINK_FAILED 0u
#define BN_DERR_LANE_EXCESS 1u
#define BN_DERR_FAR_RESET 2u
#define BN_DERR_TRAIN_TIMEOUT 3u
#define BN_DERR_MAP_CRC 4u
#define BN_DERR_SPARE_FAIL 5u
#define BN_DERR_FAR_DOWN 6u
#define BN_DERR_REWIND_LIMIT 7u
#define BN_DERR_KINDS 8u

/* ERR_STATUS, bits 7:0 write-1-to-clear */
#define BN_DERS_BIT(kind) (1u << (kind))
#define BN_DERS_ALL 0xffu

/* ERR_INFO */
#define BN_DEI_KIND(value) ((value) & 0x7u)
#define BN_DEI_STATE(value) (((value) >> 4) & 0x7u)
#define BN_DEI_GROUP(value) (((value) >> 8) & 0xfu)

/* CNT_CTRL */
#define BN_D2D_CNT_CTRL_CLEAR 1u

/* CREDITS, each sum saturating at 255 */
#define BN_DCR_ACC(value) ((value) & 0xffu)
#define BN_DCR_DLV(value) (((value) >> 8) & 0xffu)

/* counter indices for BN_D2D_CNT */
#define BN_DCNT_FRAMES_TX 0u
#define BN_DCNT_FRAMES_RX 1u
#define BN_DCNT_FLITS_TX 2u
#define BN_DCNT_FLITS_RX 3u
#define BN_DCNT_CRC_ERR 4u
#define BN_DCNT_NAK_TX 5u
#define BN_DCNT_NAK_RX 6u
#define BN_DCNT_REWINDS 7u
#define BN_DCNT_TIMEOUTS 8u
#define BN_DCNT_RETRAINS 9u
#define BN_DCNT_TRAIN_FAILS 10u
#define BN_DCNT_DROPPED 11u
#define BN_DCNT_NUM 12u

#endif
