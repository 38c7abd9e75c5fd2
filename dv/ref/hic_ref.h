// ============================================================================
// hic_ref.h : reference model entry points and counter indices
// ============================================================================
#ifndef HIC_REF_H
#define HIC_REF_H

#include <stdint.h>

#include "svdpi.h"

// ----------------------------------------------------------------------------
// Counter indices, as at CNT_BASE + 4*index
// ----------------------------------------------------------------------------
#define HIC_REF_CNT_RD_LINES    0
#define HIC_REF_CNT_WR_LINES    1
#define HIC_REF_CNT_META_HIT    2
#define HIC_REF_CNT_META_MISS   3
#define HIC_REF_CNT_META_WB     4
#define HIC_REF_CNT_ECC_CORR    5
#define HIC_REF_CNT_ECC_UNCORR  6
#define HIC_REF_CNT_ERR_PAGE    7
#define HIC_REF_CNT_ZERO_RD     8
#define HIC_REF_CNT_HOST_ERR    9
#define HIC_REF_CNTS            10

// Model-only tallies of downstream metadata traffic
#define HIC_REF_CNT_META_FILLS  12
#define HIC_REF_CNT_META_WBS    13
#define HIC_REF_CNT_DEMAND      14

// Completion status codes
#define HIC_REF_CPL_OK          0
#define HIC_REF_CPL_NO_SPACE    1
#define HIC_REF_CPL_ERROR       2
#define HIC_REF_CPL_BAD_COMMAND 3

uint64_t ref_secded_encode(uint64_t data);
void ref_pattern_line(uint64_t line, uint8_t *out);
int ref_apb_wr_strb(int addr, uint32_t data, int strb, int slverr, uint64_t cycle);

#endif
