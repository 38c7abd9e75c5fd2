/* ============================================================================
 * hic_regs.h : Hualpen-IMC register map for software
 * ============================================================================ */
#ifndef HIC_REGS_H
#define HIC_REGS_H

/* ----------------------------------------------------------------------------
 * Register offsets
 * ---------------------------------------------------------------------------- */
#define HIC_REG_ID            0x000u
#define HIC_REG_VERSION       0x004u
#define HIC_REG_CTRL          0x008u
#define HIC_REG_STATUS        0x00Cu
#define HIC_REG_HOST_PAGES    0x010u
#define HIC_REG_TT_BASE       0x014u
#define HIC_REG_CBMP_BASE     0x018u
#define HIC_REG_FBMP_BASE     0x01Cu
#define HIC_REG_MGD_BASE      0x020u
#define HIC_REG_MGD_CHUNKS    0x024u
#define HIC_REG_POOL_LIMIT    0x028u
#define HIC_REG_FAR_BASE      0x02Cu
#define HIC_REG_FAR_FRAMES    0x030u
#define HIC_REG_ALLOC_TIMEOUT 0x034u

#define HIC_REG_PROMOTE_TH    0x040u
#define HIC_REG_DEMOTE_TH     0x044u
#define HIC_REG_SAMPLE_RATE   0x048u
#define HIC_REG_DEMOTE_BUDGET 0x04Cu
#define HIC_REG_FRAME_LOW_WM  0x050u
#define HIC_REG_FRAME_HIGH_WM 0x054u
#define HIC_REG_EPOCH_CYCLES  0x058u
#define HIC_REG_POLICY_EN     0x05Cu
#define HIC_REG_POLICY_COMMIT 0x060u
#define HIC_REG_ACTIVE_BASE   0x080u
#define HIC_REG_EPOCH         0x0A0u

#define HIC_REG_CMD_DATA0     0x100u
#define HIC_REG_CMD_DATA1     0x104u
#define HIC_REG_CMD_DATA2     0x108u
#define HIC_REG_CMD_DATA3     0x10Cu
#define HIC_REG_CMD_PUSH      0x110u
#define HIC_REG_CMD_STATUS    0x114u
#define HIC_REG_CPL_DATA0     0x120u
#define HIC_REG_CPL_DATA1     0x124u
#define HIC_REG_CPL_POP       0x128u
#define HIC_REG_CPL_STATUS    0x12Cu

#define HIC_REG_IRQ_STATUS    0x140u
#define HIC_REG_IRQ_ENABLE    0x144u

#define HIC_REG_ELOG_DATA0    0x160u
#define HIC_REG_ELOG_DATA1    0x164u
#define HIC_REG_ELOG_DATA2    0x168u
#define HIC_REG_ELOG_DATA3    0x16Cu
#define HIC_REG_ELOG_POP      0x170u
#define HIC_REG_ELOG_STATUS   0x174u

#define HIC_REG_CNT_BASE      0x200u
#define HIC_REG_CNT_CTRL      0x2FCu

/* Active copy of a shadow policy register */
#define HIC_REG_ACTIVE(shadow) (HIC_REG_ACTIVE_BASE + ((shadow) - HIC_REG_PROMOTE_TH))

/* Counter at index i */
#define HIC_REG_CNT(i)        (HIC_REG_CNT_BASE + 4u * (unsigned)(i))

/* ----------------------------------------------------------------------------
 * Identification
 * ---------------------------------------------------------------------------- */
#define HIC_ID_VALUE              0x48494D43u
#define HIC_VERSION_MAJOR         0u
#define HIC_VERSION_MINOR         1u

#define HIC_VERSION_MINOR_SHIFT   0
#define HIC_VERSION_MINOR_MASK    0x000000FFu
#define HIC_VERSION_MAJOR_SHIFT   8
#define HIC_VERSION_MAJOR_MASK    0x0000FF00u
#define HIC_VERSION_FAR_SHIFT     16
#define HIC_VERSION_FAR_MASK      0x00010000u

/* ----------------------------------------------------------------------------
 * Control and status
 * ---------------------------------------------------------------------------- */
#define HIC_CTRL_ENABLE_SHIFT     0
#define HIC_CTRL_ENABLE_MASK      0x00000001u

#define HIC_STATUS_ENABLED_SHIFT  0
#define HIC_STATUS_ENABLED_MASK   0x00000001u
#define HIC_STATUS_LOCKED_SHIFT   1
#define HIC_STATUS_LOCKED_MASK    0x00000002u
#define HIC_STATUS_IDLE_SHIFT     2
#define HIC_STATUS_IDLE_MASK      0x00000004u
#define HIC_STATUS_CMD_BUSY_SHIFT 3
#define HIC_STATUS_CMD_BUSY_MASK  0x00000008u
#define HIC_STATUS_FAR_SHIFT      4
#define HIC_STATUS_FAR_MASK       0x00000030u
#define HIC_STATUS_GAP_SHIFT      6
#define HIC_STATUS_GAP_MASK       0x00000040u

#define HIC_FAR_OFFLINE           0u
#define HIC_FAR_ONLINE            1u
#define HIC_FAR_DRAINING          2u

/* ----------------------------------------------------------------------------
 * Geometry
 * ---------------------------------------------------------------------------- */
#define HIC_PAGE_SHIFT            12
#define HIC_CHUNK_SHIFT           9
#define HIC_LINE_SHIFT            6
#define HIC_ENTRY_BYTES           32u
#define HIC_CHUNKS_PER_FRAME      8u
#define HIC_POOL_STEP             4096u

#define HIC_PAGE_FIELD_MASK       0x0FFFFFFFu
#define HIC_CHUNK_COUNT_MASK      0x0FFFFFFFu
#define HIC_ALLOC_TIMEOUT_RESET   0x00001000u

/* ----------------------------------------------------------------------------
 * Policy set
 * ---------------------------------------------------------------------------- */
#define HIC_PROMOTE_TH_MASK       0x000000FFu
#define HIC_DEMOTE_TH_MASK        0x000000FFu
#define HIC_SAMPLE_RATE_MASK      0x0000000Fu
#define HIC_DEMOTE_BUDGET_MASK    0x0000FFFFu
#define HIC_FRAME_WM_MASK         0x0FFFFFFFu
#define HIC_EPOCH_CYCLES_MIN      64u

#define HIC_POLICY_EN_DEMOTE      0x00000001u
#define HIC_POLICY_EN_PROMOTE     0x00000002u
#define HIC_POLICY_EN_FAR_DEMOTE  0x00000004u
#define HIC_POLICY_EN_FAR_PROMOTE 0x00000008u

#define HIC_POLICY_COMMIT_GO      0x00000001u
#define HIC_POLICY_COMMIT_PENDING 0x00000001u

/* Reset values of the policy set */
#define HIC_PROMOTE_TH_RESET      0u
#define HIC_DEMOTE_TH_RESET       0u
#define HIC_SAMPLE_RATE_RESET     6u
#define HIC_DEMOTE_BUDGET_RESET   64u
#define HIC_FRAME_LOW_WM_RESET    64u
#define HIC_FRAME_HIGH_WM_RESET   256u
#define HIC_EPOCH_CYCLES_RESET    1000000u
#define HIC_POLICY_EN_RESET       HIC_POLICY_EN_PROMOTE

/* ----------------------------------------------------------------------------
 * Command record
 * ---------------------------------------------------------------------------- */
#define HIC_CMD_OPCODE_SHIFT      0
#define HIC_CMD_OPCODE_MASK       0x000000FFu
#define HIC_CMD_TAG_SHIFT         8
#define HIC_CMD_TAG_MASK          0x0000FF00u

#define HIC_CMD_INIT              0x01u
#define HIC_CMD_RESIZE            0x02u
#define HIC_CMD_RANGE_DISABLE     0x03u
#define HIC_CMD_RANGE_ENABLE      0x04u
#define HIC_CMD_COMPACT           0x05u
#define HIC_CMD_FAR_DRAIN         0x06u
#define HIC_CMD_FAR_ONLINE        0x07u
#define HIC_CMD_FLUSH             0x08u

/* INIT argument 2, of which bits [23:0] reach the command */
#define HIC_INIT_CLEAR_BITMAPS    0x00000001u
#define HIC_CMD_ARG2_MASK         0x00FFFFFFu

#define HIC_CMD_DEPTH             8u
#define HIC_CMD_STATUS_COUNT_MASK 0x0000000Fu
#define HIC_CMD_STATUS_BUSY_MASK  0x00000100u
#define HIC_CMD_DATA0_MASK        0x0000FFFFu

/* ----------------------------------------------------------------------------
 * Completion record
 * ---------------------------------------------------------------------------- */
#define HIC_CPL_OPCODE_SHIFT      0
#define HIC_CPL_OPCODE_MASK       0x000000FFu
#define HIC_CPL_TAG_SHIFT         8
#define HIC_CPL_TAG_MASK          0x0000FF00u
#define HIC_CPL_STATUS_SHIFT      16
#define HIC_CPL_STATUS_MASK       0x000F0000u

#define HIC_CPL_OK                0u
#define HIC_CPL_NO_SPACE          1u
#define HIC_CPL_ERROR             2u
#define HIC_CPL_BAD_COMMAND       3u

#define HIC_CPL_DEPTH             8u
#define HIC_CPL_STATUS_COUNT_MASK 0x0000000Fu

/* ----------------------------------------------------------------------------
 * Interrupts
 * ---------------------------------------------------------------------------- */
#define HIC_IRQ_CMD_DONE          0x00000001u
#define HIC_IRQ_ERROR             0x00000002u
#define HIC_IRQ_ELOG_OVF          0x00000004u
#define HIC_IRQ_POLICY            0x00000008u

/* ----------------------------------------------------------------------------
 * Error log record
 * ---------------------------------------------------------------------------- */
#define HIC_ELOG_CODE_SHIFT       0
#define HIC_ELOG_CODE_MASK        0x000000FFu
#define HIC_ELOG_ID_SHIFT         8
#define HIC_ELOG_ID_MASK          0x0000FF00u
#define HIC_ELOG_PORT_SHIFT       16
#define HIC_ELOG_PORT_MASK        0x00010000u
#define HIC_ELOG_WRITE_SHIFT      17
#define HIC_ELOG_WRITE_MASK       0x00020000u
#define HIC_ELOG_RESP_SHIFT       18
#define HIC_ELOG_RESP_MASK        0x000C0000u

/* ELOG_DATA2 */
#define HIC_ELOG_ADDR_HI_SHIFT    0
#define HIC_ELOG_ADDR_HI_MASK     0x000000FFu
#define HIC_ELOG_INFO_SHIFT       8
#define HIC_ELOG_INFO_MASK        0xFFFFFF00u

#define HIC_ELOG_DEPTH            16u
#define HIC_ELOG_COUNT_SHIFT      0
#define HIC_ELOG_COUNT_MASK       0x0000001Fu
#define HIC_ELOG_OVERFLOW_SHIFT   8
#define HIC_ELOG_OVERFLOW_MASK    0x00000100u
#define HIC_ELOG_DROPPED_SHIFT    16
#define HIC_ELOG_DROPPED_MASK     0xFFFF0000u

/* Error codes */
#define HIC_EC_DECODE             0x01u
#define HIC_EC_UNSUP              0x02u
#define HIC_EC_DISABLED           0x03u
#define HIC_EC_DEM_RD             0x04u
#define HIC_EC_DEM_WR             0x05u
#define HIC_EC_META_UNC           0x06u
#define HIC_EC_META_FILL          0x07u
#define HIC_EC_META_WB            0x08u
#define HIC_EC_PINNED             0x09u
#define HIC_EC_MIG_RD             0x0Au
#define HIC_EC_MIG_WR             0x0Bu
#define HIC_EC_MALFORMED          0x0Cu
#define HIC_EC_ALLOC_TO           0x0Du
#define HIC_EC_FAR                0x0Eu
#define HIC_EC_NOT_IMPL           0x0Fu

/* Info field, port-answered bursts */
#define HIC_INFO_LEN_SHIFT        0
#define HIC_INFO_LEN_MASK         0x000000FFu
#define HIC_INFO_SIZE_SHIFT       8
#define HIC_INFO_SIZE_MASK        0x00000700u
#define HIC_INFO_BURST_SHIFT      11
#define HIC_INFO_BURST_MASK       0x00001800u

/* Info field, demand, migration and far errors */
#define HIC_INFO_RESP_MASK        0x00000003u
#define HIC_INFO_FAR_PORT         0x00000004u

/* Info field, META_UNC */
#define HIC_INFO_SRAM_COPY        0x00000001u

/* Info field, NOT_IMPL */
#define HIC_INFO_PAGE_STATE_MASK  0x00000007u

/* Info field, MALFORMED reasons */
#define HIC_MAL_ZERO_OFFSET       1u
#define HIC_MAL_OFFSET_RANGE      2u
#define HIC_MAL_OUTPUT_OVERRUN    3u
#define HIC_MAL_INPUT_OVERRUN     4u
#define HIC_MAL_SHORT_OUTPUT      5u

/* AXI responses */
#define HIC_RESP_OKAY             0u
#define HIC_RESP_EXOKAY           1u
#define HIC_RESP_SLVERR           2u
#define HIC_RESP_DECERR           3u

/* ----------------------------------------------------------------------------
 * Counters
 * ---------------------------------------------------------------------------- */
#define HIC_CNT_RD_LINES          0
#define HIC_CNT_WR_LINES          1
#define HIC_CNT_META_HIT          2
#define HIC_CNT_META_MISS         3
#define HIC_CNT_META_WB           4
#define HIC_CNT_ECC_CORR          5
#define HIC_CNT_ECC_UNCORR        6
#define HIC_CNT_ERR_PAGE          7
#define HIC_CNT_ZERO_RD           8
#define HIC_CNT_HOST_ERR          9
#define HIC_CNTS                  10

#define HIC_CNT_CTRL_CLEAR        0x00000001u

/* ----------------------------------------------------------------------------
 * Translation entry payload (228 bits, four SECDED words)
 * ---------------------------------------------------------------------------- */
#define HIC_CW_DATA_W             57
#define HIC_PAYLOAD_W             228

#define HIC_E_STATE_LSB           0
#define HIC_E_STATE_W             3
#define HIC_E_INCOMP_LSB          3
#define HIC_E_LENGTH_LSB          4
#define HIC_E_LENGTH_W            12
#define HIC_E_HEAT_LSB            16
#define HIC_E_HEAT_W              8
#define HIC_E_STAMP_LSB           24
#define HIC_E_STAMP_W             8
#define HIC_E_SLOT_LSB            32
#define HIC_E_SLOT_W              28
#define HIC_E_SLOTS               7

#define HIC_ST_ZERO               0u
#define HIC_ST_NEAR               1u
#define HIC_ST_COMP               2u
#define HIC_ST_FAR                3u
#define HIC_ST_ERROR              4u

#define HIC_COMP_MAX_BYTES        3584u

#endif
