// Ribadeo-HTM shared definitions
`ifndef RBH_DEFS_VH
`define RBH_DEFS_VH

// Address geometry
`define RBH_PA_W            44
`define RBH_LINE_OFF_W      6
`define RBH_LINE_W          38
`define RBH_DW_IDX_W        3
`define RBH_DWA_W           41
`define RBH_DATA_W          64
`define RBH_BE_W            8
`define RBH_LINE_BITS       512
`define RBH_BEAT_W          256
`define RBH_BANKS           8

// Shipped sizes
`define RBH_SETS_DEF        128
`define RBH_WAYS_DEF        8
`define RBH_MSHRS_DEF       16
`define RBH_SLOTS_DEF       5
`define RBH_WBUF_DEF        8
`define RBH_SIG_BITS_DEF    4096
`define RBH_SNP_CREDITS_DEF 4
`define RBH_SMB_DEF         12
`define RBH_RFB_BEATS_DEF   4
`define RBH_RSP_CREDITS_DEF 4
`define RBH_MAX_DEPTH       15

// Size limits
// IDs 0 to 15 name the MSHRs and 16 to 23 the write-back entries, and the
// hart field and the register map hold two harts.
`define RBH_HARTS_MAX       2
`define RBH_MSHRS_MAX       16
`define RBH_WBUF_MIN        4
`define RBH_WBUF_MAX        8

// Core port
`define RBH_CTAG_W          5
`define RBH_HART_W          1
`define RBH_CODE_W          8

`define RBH_CMD_W           2
`define RBH_CMD_TBEGIN      2'd0
`define RBH_CMD_TCOMMIT     2'd1
`define RBH_CMD_TABORT      2'd2
`define RBH_CMD_TACK        2'd3

// Abort causes, highest priority first
`define RBH_CAUSE_W         3
`define RBH_CAUSE_NONE      3'd0
`define RBH_CAUSE_CONFLICT  3'd1
`define RBH_CAUSE_CAPACITY  3'd2
`define RBH_CAUSE_UNCACHE   3'd3
`define RBH_CAUSE_INTERRUPT 3'd4
`define RBH_CAUSE_NESTING   3'd5
`define RBH_CAUSE_EXPLICIT  3'd6

// Coherence port
`define RBH_TXN_W           5
`define RBH_TXN_WBUF_BIT    4
`define RBH_SNP_ID_W        6
`define RBH_CRD_W           4

`define RBH_REQ_OP_W        3
`define RBH_REQ_READ_SHARED 3'd0
`define RBH_REQ_READ_UNIQUE 3'd1
`define RBH_REQ_UPGRADE     3'd2
`define RBH_REQ_WB_RELEASE  3'd3
`define RBH_REQ_WB_KEEP     3'd4
`define RBH_REQ_EVICT       3'd5

`define RBH_SNP_OP_W        1
`define RBH_SNP_SHARED      1'b0
`define RBH_SNP_INVALIDATE  1'b1

`define RBH_RSPO_OP_W       1
`define RBH_RSPO_COMP_ACK   1'b0
`define RBH_RSPO_SNP_RESP   1'b1

`define RBH_RSPI_OP_W       2
`define RBH_RSPI_UPG_GRANT  2'd0
`define RBH_RSPI_WB_ACK     2'd1
`define RBH_RSPI_EVICT_ACK  2'd2

`define RBH_DATO_SRC_WB     1'b0
`define RBH_DATO_SRC_SNP    1'b1

// MESI state on the port
`define RBH_ST_W            2
`define RBH_ST_I            2'd0
`define RBH_ST_S            2'd1
`define RBH_ST_E            2'd2
`define RBH_ST_M            2'd3

// Victim disposal kinds
`define RBH_VK_W            3
`define RBH_VK_NONE         3'd0
`define RBH_VK_SILENT       3'd1
`define RBH_VK_EVICT        3'd2
`define RBH_VK_WB_RELEASE   3'd3
`define RBH_VK_WB_KEEP      3'd4

// Parked access record {store, hart, tag, tx, dw, be, data}
`define RBH_ACC_W           83
`define RBH_ACC_DATA        63:0
`define RBH_ACC_BE          71:64
`define RBH_ACC_DW          74:72
`define RBH_ACC_TX          75
`define RBH_ACC_TAG         80:76
`define RBH_ACC_HART        81
`define RBH_ACC_STORE       82

// Reason for a failed wake-up, returned by the pipes to the MSHRs
`define RBH_WKF_WHY_W       2
`define RBH_WKF_RETRY       2'd0
`define RBH_WKF_ABSENT      2'd1
`define RBH_WKF_SHARED      2'd2

// What a held store waits for
`define RBH_HOLD_WAIT_W     2
`define RBH_HOLD_WAIT_NONE  2'd0
`define RBH_HOLD_WAIT_SLOT  2'd1
`define RBH_HOLD_WAIT_MSHR  2'd2
`define RBH_HOLD_WAIT_LOAD  2'd3

// APB register offsets
`define RBH_APB_ADDR_W      12
`define RBH_REG_ID          12'h000
`define RBH_REG_CTRL        12'h004
`define RBH_REG_STATUS      12'h008
`define RBH_REG_ERR         12'h00C
`define RBH_REG_SEED0       12'h010
`define RBH_REG_SEED1       12'h014
`define RBH_REG_HART_BASE   12'h040
`define RBH_REG_HART_STRIDE 12'h020
`define RBH_REG_H_CAUSE     12'h000
`define RBH_REG_H_ADDR_LO   12'h004
`define RBH_REG_H_ADDR_HI   12'h008
`define RBH_REG_H_ABORTS    12'h00C
`define RBH_REG_H_COMMITS   12'h010

`endif
