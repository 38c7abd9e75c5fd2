// ============================================================================
// hic_defs.vh : shared widths, fields, codes and register offsets
// ============================================================================
`ifndef HIC_DEFS_VH
`define HIC_DEFS_VH

// ----------------------------------------------------------------------------
// Bus widths
// ----------------------------------------------------------------------------
`define HIC_ADDR_W        40
`define HIC_DATA_W        512
`define HIC_STRB_W        64
`define HIC_ID_W          8
`define HIC_LEN_W         8
`define HIC_LINE_W        34
`define HIC_PAGE_W        28
`define HIC_LINE_IN_PAGE_W 6
`define HIC_IDX_W         28
`define HIC_FAR_DATA_W    256
`define HIC_FAR_STRB_W    32
`define HIC_APB_ADDR_W    12
`define HIC_APB_DATA_W    32

// ----------------------------------------------------------------------------
// AXI codes
// ----------------------------------------------------------------------------
`define HIC_RESP_OKAY     2'b00
`define HIC_RESP_EXOKAY   2'b01
`define HIC_RESP_SLVERR   2'b10
`define HIC_RESP_DECERR   2'b11

`define HIC_BURST_FIXED   2'b00
`define HIC_BURST_INCR    2'b01
`define HIC_BURST_WRAP    2'b10

`define HIC_SIZE_LINE     3'd6

// ----------------------------------------------------------------------------
// Host request tag {port, write, slot}
// ----------------------------------------------------------------------------
`define HIC_TAG_W         8
`define HIC_SLOT_W        6
`define HIC_WSLOT_W       5
`define HIC_TAG_PORT      7
`define HIC_TAG_WRITE     6
`define HIC_TAG_SLOT      5:0
`define HIC_RD_SLOTS      64
`define HIC_WR_SLOTS      32

// ----------------------------------------------------------------------------
// Downstream ID {class, slot}
// ----------------------------------------------------------------------------
// Demand:    {1'b0, host port, slot[5:0]}; write slots use slot[4:0]
// Metadata:  {2'b10, source[5:0]}
// Migration: {2'b11, slot[5:0]}
`define HIC_DID_DEMAND    1'b0
`define HIC_DID_META      2'b10
`define HIC_DID_MIG       2'b11
`define HIC_DSRC_W        6
`define HIC_MSRC_MSHR     2'b00
`define HIC_MSRC_WBUF     2'b01
`define HIC_MSRC_ALLOC    2'b10
`define HIC_MSRC_SPARE    2'b11

// ----------------------------------------------------------------------------
// Traffic classes
// ----------------------------------------------------------------------------
`define HIC_CLASS_W       2
`define HIC_CLASS_DEMAND  2'd0
`define HIC_CLASS_META    2'd1
`define HIC_CLASS_MIG     2'd2

// ----------------------------------------------------------------------------
// Metadata cache geometry
// ----------------------------------------------------------------------------
`define HIC_MC_BANKS      4
`define HIC_MC_BANK_W     2
`define HIC_MC_WAYS       8
`define HIC_MC_WAY_W      3
`define HIC_MC_SETS       128
`define HIC_MC_SET_W      7
`define HIC_MC_TAG_W      19
`define HIC_MC_MSHRS      16
`define HIC_MC_MSHR_W     4
`define HIC_MC_WBUF       16

// Page number fields
`define HIC_PG_BANK       1:0
`define HIC_PG_SET        8:2
`define HIC_PG_TAG        27:9

// ----------------------------------------------------------------------------
// Translation entry
// ----------------------------------------------------------------------------
// Stored as four (64,57) SECDED words. Payload bit p is data bit p%57 of
// word p/57. Codeword bit 0 is the overall parity, bits 1..63 are Hamming
// positions with check bits at 1, 2, 4, 8, 16 and 32.
`define HIC_CW_W          64
`define HIC_CW_DATA_W     57
`define HIC_ENTRY_W       256
`define HIC_PAYLOAD_W     228

`define HIC_E_STATE       2:0
`define HIC_E_INCOMP      3
`define HIC_E_LENGTH      15:4
`define HIC_E_HEAT        23:16
`define HIC_E_STAMP       31:24
`define HIC_E_SLOT_LSB    32
`define HIC_E_SLOTS       7
`define HIC_E_SLOT0       59:32

`define HIC_STATE_W       3
`define HIC_ST_ZERO       3'd0
`define HIC_ST_NEAR       3'd1
`define HIC_ST_COMP       3'd2
`define HIC_ST_FAR        3'd3
`define HIC_ST_ERROR      3'd4

// ----------------------------------------------------------------------------
// Dispatch result kinds (hic_mcache to hic_lock)
// ----------------------------------------------------------------------------
`define HIC_LK_W          2
`define HIC_LK_OK         2'd0
`define HIC_LK_UNCORR     2'd1
`define HIC_LK_FILL_ERR   2'd2
`define HIC_LK_PINNED     2'd3

// ----------------------------------------------------------------------------
// Error log record
// ----------------------------------------------------------------------------
// {code[7:0], id[7:0], port, write, resp[1:0], addr[39:0], info[23:0]}
`define HIC_ERR_W         84
`define HIC_ERR_CODE      83:76
`define HIC_ERR_ID        75:68
`define HIC_ERR_PORT      67
`define HIC_ERR_WRITE     66
`define HIC_ERR_RESP      65:64
`define HIC_ERR_ADDR      63:24
`define HIC_ERR_INFO      23:0

`define HIC_EC_DECODE     8'h01
`define HIC_EC_UNSUP      8'h02
`define HIC_EC_DISABLED   8'h03
`define HIC_EC_DEM_RD     8'h04
`define HIC_EC_DEM_WR     8'h05
`define HIC_EC_META_UNC   8'h06
`define HIC_EC_META_FILL  8'h07
`define HIC_EC_META_WB    8'h08
`define HIC_EC_PINNED     8'h09
`define HIC_EC_MIG_RD     8'h0A
`define HIC_EC_MIG_WR     8'h0B
`define HIC_EC_MALFORMED  8'h0C
`define HIC_EC_ALLOC_TO   8'h0D
`define HIC_EC_FAR        8'h0E
`define HIC_EC_NOT_IMPL   8'h0F

// ----------------------------------------------------------------------------
// APB register offsets
// ----------------------------------------------------------------------------
`define HIC_REG_ID            12'h000
`define HIC_REG_VERSION       12'h004
`define HIC_REG_CTRL          12'h008
`define HIC_REG_STATUS        12'h00C
`define HIC_REG_HOST_PAGES    12'h010
`define HIC_REG_TT_BASE       12'h014
`define HIC_REG_CBMP_BASE     12'h018
`define HIC_REG_FBMP_BASE     12'h01C
`define HIC_REG_MGD_BASE      12'h020
`define HIC_REG_MGD_CHUNKS    12'h024
`define HIC_REG_POOL_LIMIT    12'h028
`define HIC_REG_FAR_BASE      12'h02C
`define HIC_REG_FAR_FRAMES    12'h030
`define HIC_REG_ALLOC_TIMEOUT 12'h034

`define HIC_REG_PROMOTE_TH    12'h040
`define HIC_REG_DEMOTE_TH     12'h044
`define HIC_REG_SAMPLE_RATE   12'h048
`define HIC_REG_DEMOTE_BUDGET 12'h04C
`define HIC_REG_FRAME_LOW_WM  12'h050
`define HIC_REG_FRAME_HIGH_WM 12'h054
`define HIC_REG_EPOCH_CYCLES  12'h058
`define HIC_REG_POLICY_EN     12'h05C
`define HIC_REG_POLICY_COMMIT 12'h060
`define HIC_REG_ACTIVE_BASE   12'h080
`define HIC_REG_EPOCH         12'h0A0

`define HIC_REG_CMD_DATA0     12'h100
`define HIC_REG_CMD_DATA1     12'h104
`define HIC_REG_CMD_DATA2     12'h108
`define HIC_REG_CMD_DATA3     12'h10C
`define HIC_REG_CMD_PUSH      12'h110
`define HIC_REG_CMD_STATUS    12'h114
`define HIC_REG_CPL_DATA0     12'h120
`define HIC_REG_CPL_DATA1     12'h124
`define HIC_REG_CPL_POP       12'h128
`define HIC_REG_CPL_STATUS    12'h12C

`define HIC_REG_IRQ_STATUS    12'h140
`define HIC_REG_IRQ_ENABLE    12'h144

`define HIC_REG_ELOG_DATA0    12'h160
`define HIC_REG_ELOG_DATA1    12'h164
`define HIC_REG_ELOG_DATA2    12'h168
`define HIC_REG_ELOG_DATA3    12'h16C
`define HIC_REG_ELOG_POP      12'h170
`define HIC_REG_ELOG_STATUS   12'h174

`define HIC_REG_CNT_BASE      12'h200
`define HIC_REG_CNT_CTRL      12'h2FC

// Counter indices (offset CNT_BASE + 4*index)
`define HIC_CNT_RD_LINES      0
`define HIC_CNT_WR_LINES      1
`define HIC_CNT_META_HIT      2
`define HIC_CNT_META_MISS     3
`define HIC_CNT_META_WB       4
`define HIC_CNT_ECC_CORR      5
`define HIC_CNT_ECC_UNCORR    6
`define HIC_CNT_ERR_PAGE      7
`define HIC_CNT_ZERO_RD       8
`define HIC_CNT_HOST_ERR      9
`define HIC_CNTS              10

`define HIC_ID_VALUE          32'h48494D43
`define HIC_VERSION_MAJOR     8'd0
`define HIC_VERSION_MINOR     8'd1

// ----------------------------------------------------------------------------
// Lock table and migrations
// ----------------------------------------------------------------------------
`define HIC_LK_ENTRIES    32
`define HIC_CTX_W         5
`define HIC_LK_DEMAND_RESERVE 8
`define HIC_LINES_PER_PAGE 64

// Bank operations
`define HIC_OP_W          3
`define HIC_OP_HOST       3'd0
`define HIC_OP_ACQUIRE    3'd1
`define HIC_OP_COMMIT     3'd2
`define HIC_OP_RELEASE    3'd3
`define HIC_OP_HEAT       3'd4

// Operation results
`define HIC_OS_W          3
`define HIC_OS_OK         3'd0
`define HIC_OS_MISS       3'd1
`define HIC_OS_CHANGED    3'd2
`define HIC_OS_CANCEL     3'd3
`define HIC_OS_ABORT      3'd4
`define HIC_OS_PINNED     3'd5
`define HIC_OS_LOCKED     3'd6
`define HIC_OS_WAIT       3'd7

// Migration kinds
`define HIC_MK_W            4
`define HIC_MK_PROMOTE      4'd0
`define HIC_MK_PROMOTE_ZERO 4'd1
`define HIC_MK_DEMOTE       4'd2
`define HIC_MK_DEMOTE_FAR   4'd3
`define HIC_MK_PROMOTE_FAR  4'd4
`define HIC_MK_FRAME_COMPACT 4'd5
`define HIC_MK_EVACUATE     4'd6
`define HIC_MK_CHUNK_COMPACT 4'd7

// Kind field of the commit of a promote whose frame is fenced: the entry is
// written only if a host write has reached the frame, else the commit aborts.
`define HIC_MK_FENCED_PROMOTE 4'd8

// Walker move results
`define HIC_MD_W          2
`define HIC_MD_MOVED      2'd0
`define HIC_MD_SKIPPED    2'd1
`define HIC_MD_ERROR      2'd2
`define HIC_MD_NO_SPACE   2'd3

// ----------------------------------------------------------------------------
// Engines and pools
// ----------------------------------------------------------------------------
`define HIC_JOB_W         6
`define HIC_JOBS          64
`define HIC_BLOCK_LEN_W   12
`define HIC_BLOCK_MAX     3584
`define HIC_CHUNK_BYTES   512
`define HIC_CHUNK_LINES   8
`define HIC_MAX_CHUNKS    7

`define HIC_CS_W          2
`define HIC_CS_BLOCK      2'd0
`define HIC_CS_ZERO       2'd1
`define HIC_CS_INCOMP     2'd2

`define HIC_MAL_W         3
`define HIC_MAL_NONE      3'd0
`define HIC_MAL_ZERO_OFS  3'd1
`define HIC_MAL_FAR_OFS   3'd2
`define HIC_MAL_OUT_OVER  3'd3
`define HIC_MAL_IN_OVER   3'd4
`define HIC_MAL_IN_SHORT  3'd5

`define HIC_POOL_W        2
`define HIC_POOL_CHUNK    2'd0
`define HIC_POOL_FRAME    2'd1
`define HIC_POOL_FAR      2'd2

// ----------------------------------------------------------------------------
// Commands
// ----------------------------------------------------------------------------
`define HIC_CMD_REC_W     104
`define HIC_CPL_REC_W     64
`define HIC_CMD_INIT          8'h01
`define HIC_CMD_RESIZE        8'h02
`define HIC_CMD_RANGE_DISABLE 8'h03
`define HIC_CMD_RANGE_ENABLE  8'h04
`define HIC_CMD_COMPACT       8'h05
`define HIC_CMD_FAR_DRAIN     8'h06
`define HIC_CMD_FAR_ONLINE    8'h07
`define HIC_CMD_FLUSH         8'h08

`define HIC_CPL_W         4
`define HIC_CPL_OK        4'd0
`define HIC_CPL_NO_SPACE  4'd1
`define HIC_CPL_ERROR     4'd2
`define HIC_CPL_BAD_COMMAND 4'd3

`define HIC_FAR_OFFLINE   2'd0
`define HIC_FAR_ONLINE    2'd1
`define HIC_FAR_DRAINING  2'd2

// Metadata source groups beyond the cache
`define HIC_MSRC_WALK_LO  6'd48
`define HIC_MSRC_HEAT_LO  6'd56

`endif
