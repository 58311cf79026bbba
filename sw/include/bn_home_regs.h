#ifndef BN_HOME_REGS_H
#define BN_HOME_REGS_H

#include <stdint.h>

/* byte offsets from the home's APB base */
#define BN_HOME_INFO 0x000u
#define BN_HOME_SLICE 0x004u
#define BN_HOME_STATUS 0x008u
#define BN_HOME_ERR_STATUS 0x00cu
#define BN_HOME_ERR_INFO 0x010u
#define BN_HOME_ERR_ADDR_LO 0x014u
#define BN_HOME_ERR_ADDR_HI 0x018u
#define BN_HOME_CNT_CTRL 0x01cu
#define BN_HOME_CNT(index) (0x040u + 4u * (uint32_t)(index))

/* HOME_INFO */
#define BN_HINFO_SETS(value) ((value) & 0xffffu)
#define BN_HINFO_WAYS(value) (((value) >> 16) & 0xffu)
#define BN_HINFO_ENTRIES(value) (((value) >> 24) & 0xffu)

/* SLICE, bits outside MASK and ID answer pslverr */
#define BN_HSLICE_MASK_SHIFT 0
#define BN_HSLICE_ID_SHIFT 4
#define BN_HSLICE_FIELD 0x7u
#define BN_HSLICE(mask, id) \
  ((((uint32_t)(mask)) & BN_HSLICE_FIELD) | ((((uint32_t)(id)) & BN_HSLICE_FIELD) << BN_HSLICE_ID_SHIFT))
#define BN_HSLICE_MASK(value) ((value) & BN_HSLICE_FIELD)
#define BN_HSLICE_ID(value) (((value) >> BN_HSLICE_ID_SHIFT) & BN_HSLICE_FIELD)

/* STATUS */
#define BN_HST_INIT_DONE (1u << 0)
#define BN_HST_ENTRIES(value) (((value) >> 8) & 0x3fu)
#define BN_HST_BACK_INVALS(value) (((value) >> 16) & 0x3fu)
#define BN_HST_INTAKE(value) (((value) >> 24) & 0xffu)

/* error kinds, ERR_STATUS bit and ERR_INFO.KIND */
#define BN_HERR_REQ_OPCODE 0u
#define BN_HERR_REQ_SLICE 1u
#define BN_HERR_REQ_OWNER 2u
#define BN_HERR_RSP_OPCODE 3u
#define BN_HERR_RSP_IDLE 4u
#define BN_HERR_RSP_MISMATCH 5u
#define BN_HERR_RSP_UNEXPECTED 6u
#define BN_HERR_RSP_EXTRA_ACK 7u
#define BN_HERR_KINDS 8u

/* ERR_STATUS, bits 7:0 write-1-to-clear */
#define BN_HERS_BIT(kind) (1u << (kind))
#define BN_HERS_ALL 0xffu

/* ERR_INFO */
#define BN_HEI_KIND(value) ((value) & 0x7u)
#define BN_HEI_SRC(value) (((value) >> 8) & 0x3fu)
#define BN_HEI_OPCODE(value) (((value) >> 16) & 0x7u)

/* line address of the first error from ERR_ADDR_LO and ERR_ADDR_HI */
#define BN_HERR_ADDR(lo, hi) ((((uint64_t)(hi) & 0xffu) << 32) | (uint64_t)(uint32_t)(lo))

/* CNT_CTRL */
#define BN_HOME_CNT_CTRL_CLEAR 1u

/* counter indices for BN_HOME_CNT */
#define BN_HCNT_RD_SHARED 0u
#define BN_HCNT_RD_UNIQUE 1u
#define BN_HCNT_CLEAN_UNIQUE 2u
#define BN_HCNT_WRITE_BACK 3u
#define BN_HCNT_EVICT 4u
#define BN_HCNT_SNOOPS 5u
#define BN_HCNT_SNOOP_TARGETS 6u
#define BN_HCNT_BACK_INVALS 7u
#define BN_HCNT_RETRIES 8u
#define BN_HCNT_MEM_READS 9u
#define BN_HCNT_MEM_WRITES 10u
#define BN_HCNT_NUM 11u

/* ERR_INFO.OPCODE of the REQ kinds */
#define BN_HREQ_RD_SHARED 0u
#define BN_HREQ_RD_UNIQUE 1u
#define BN_HREQ_CLEAN_UNIQUE 2u
#define BN_HREQ_WRITE_BACK 3u
#define BN_HREQ_EVICT 4u

/* ERR_INFO.OPCODE of the RSP kinds */
#define BN_HRSP_SNP_ACK 0u
#define BN_HRSP_COMP_ACK 1u
#define BN_HRSP_WB_DATA 2u

#endif
