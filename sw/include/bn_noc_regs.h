#ifndef BN_NOC_REGS_H
#define BN_NOC_REGS_H

#include <stdint.h>

/* byte offsets from the block's APB base */
#define BN_MC_MODE_SHADOW 0x000u
#define BN_MC_MODE_ACTIVE 0x004u
#define BN_PART_SHADOW 0x008u
#define BN_PART_ACTIVE 0x00cu
#define BN_EPOCH_CMD 0x010u
#define BN_EPOCH_STATUS 0x014u
#define BN_ERR_STATUS 0x018u
#define BN_CNT_CTRL 0x01cu
#define BN_MESH_INFO 0x020u
#define BN_ELEV_SHADOW(col) (0x040u + 4u * (uint32_t)(col))
#define BN_ELEV_ACTIVE(col) (0x080u + 4u * (uint32_t)(col))
#define BN_LINK_CNT(node, port) (0x800u + 4u * (8u * (uint32_t)(node) + (uint32_t)(port)))

/* MC_MODE */
#define BN_MODE_TREE 0u
#define BN_MODE_COLUMN_PARTITION 1u
#define BN_MODE_SERIAL 2u

/* PART */
#define BN_PART_ONE 0u
#define BN_PART_HALF 1u
#define BN_PART_QUAD 2u

/* EPOCH_CMD and CNT_CTRL */
#define BN_EPOCH_CMD_GO 1u
#define BN_CNT_CTRL_CLEAR 1u

/* EPOCH_STATUS */
#define BN_EST_STATE_MASK 0x7u
#define BN_EST_STATE(value) ((value) & BN_EST_STATE_MASK)
#define BN_EST_DONE (1u << 4)
#define BN_EST_CFG_ERR (1u << 5)
#define BN_EST_EPOCH (1u << 8)
#define BN_EST_COUNT_SHIFT 16
#define BN_EST_COUNT(value) (((value) >> BN_EST_COUNT_SHIFT) & 0xffffu)

#define BN_STATE_IDLE 0u
#define BN_STATE_STOP 1u
#define BN_STATE_LOAD 2u
#define BN_STATE_DRAIN 3u
#define BN_STATE_SWITCH 4u

/* ERR_STATUS, bits 1:0 write-1-to-clear */
#define BN_ERS_EMPTY_MASK (1u << 0)
#define BN_ERS_OUT_OF_MESH (1u << 1)
#define BN_ERS_NODE_SHIFT 8
#define BN_ERS_NODE(value) (((value) >> BN_ERS_NODE_SHIFT) & 0x3fu)

/* MESH_INFO */
#define BN_MI_X(value) ((value) & 0xfu)
#define BN_MI_Y(value) (((value) >> 4) & 0xfu)
#define BN_MI_Z(value) (((value) >> 8) & 0xfu)

/* router ports, the second index of BN_LINK_CNT */
#define BN_PORT_LOCAL 0u
#define BN_PORT_EAST 1u
#define BN_PORT_WEST 2u
#define BN_PORT_NORTH 3u
#define BN_PORT_SOUTH 4u
#define BN_PORT_UP 5u
#define BN_PORT_DOWN 6u

#endif
