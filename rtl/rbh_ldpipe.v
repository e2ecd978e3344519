// Load pipeline
`include "rbh_defs.vh"

module rbh_ldpipe #(
    parameter NUM_HARTS = 1,
    parameter SETS      = `RBH_SETS_DEF,
    parameter WAYS      = `RBH_WAYS_DEF,
    parameter MSHRS     = `RBH_MSHRS_DEF,
    parameter SET_W     = $clog2(SETS),
    parameter WAY_W     = $clog2(WAYS),
    parameter TAG_W     = `RBH_LINE_W - SET_W,
    parameter MSHR_W    = $clog2(MSHRS)
) (
    input  wire                                clk,
    input  wire                                rst_n,

    // core load channel, per hart
    input  wire [NUM_HARTS-1:0]                s_ld_valid,
    output wire [NUM_HARTS-1:0]                s_ld_ready,
    input  wire [NUM_HARTS*`RBH_PA_W-1:0]      s_ld_addr,
    input  wire [NUM_HARTS*`RBH_BE_W-1:0]      s_ld_be,
    input  wire [NUM_HARTS*`RBH_CTAG_W-1:0]    s_ld_tag,
    input  wire [NUM_HARTS-1:0]                s_ld_tx,
    input  wire [NUM_HARTS-1:0]                s_ld_uc,

    // core load response, per hart
    output wire [NUM_HARTS-1:0]                m_ldr_valid,
    output wire [NUM_HARTS*`RBH_CTAG_W-1:0]    m_ldr_tag,
    output wire [NUM_HARTS*`RBH_DATA_W-1:0]    m_ldr_data,
    output wire [NUM_HARTS-1:0]                m_ldr_err,

    // transaction state
    input  wire [NUM_HARTS-1:0]                tx_active,
    input  wire [NUM_HARTS-1:0]                tx_aborted,
    input  wire [NUM_HARTS-1:0]                port_hold,
    input  wire [NUM_HARTS-1:0]                abort_point,

    // abort detections (comb, registered in rbh_txctl)
    output wire [NUM_HARTS-1:0]                uc_det,
    output wire [`RBH_LINE_W-1:0]              uc_line,
    output wire [NUM_HARTS-1:0]                xhart_det,
    output wire [`RBH_LINE_W-1:0]              xhart_line,

    // tag copy A
    output wire                                ld_tag_req,
    output wire [SET_W-1:0]                    ld_tag_set,
    input  wire                                ld_tag_gnt,
    input  wire [WAYS*TAG_W-1:0]               ld_tag_rdata,

    // data bank
    output wire                                ld_bank_req,
    output wire [SET_W-1:0]                    ld_bank_set,
    output wire [`RBH_DW_IDX_W-1:0]            ld_bank_idx,
    input  wire                                ld_bank_gnt,
    input  wire [WAYS*`RBH_DATA_W-1:0]         ld_bank_rdata,

    // line state read and R-bit update
    output wire [SET_W-1:0]                    ld_st_set,
    input  wire [WAYS-1:0]                     ld_st_valid,
    input  wire [NUM_HARTS*WAYS-1:0]           ld_st_w,
    output wire                                ld_upd_valid,
    output wire [SET_W-1:0]                    ld_upd_set,
    output wire [WAY_W-1:0]                    ld_upd_way,
    output wire [NUM_HARTS-1:0]                ld_upd_rset,

    // L1 check against same-hart stores (comb)
    output wire                                ldchk_valid,
    output wire [`RBH_HART_W-1:0]              ldchk_hart,
    output wire [`RBH_DWA_W-1:0]               ldchk_dwa,
    output wire [`RBH_BE_W-1:0]                ldchk_be,
    input  wire                                ldchk_hit,

    // L2 store-merge-buffer forwarding (comb)
    output wire                                fwd_valid,
    output wire [SET_W-1:0]                    fwd_set,
    output wire [`RBH_DW_IDX_W-1:0]            fwd_dw,
    output wire [WAYS-1:0]                     fwd_way_oh,
    input  wire [`RBH_BE_W-1:0]                fwd_mask,
    input  wire [`RBH_DATA_W-1:0]              fwd_data,

    // L2 hit broadcast
    output wire                                l2_hit_valid,
    output wire [SET_W-1:0]                    l2_hit_set,
    output wire [WAY_W-1:0]                    l2_hit_way,
    output wire [`RBH_LINE_W-1:0]              l2_hit_line,
    output wire                                l2_hit_tx,
    output wire [`RBH_HART_W-1:0]              l2_hit_hart,

    // L2 miss or MSHR match, park request (comb ack)
    output wire                                ldm_valid,
    output wire                                ldm_miss,
    output wire [`RBH_LINE_W-1:0]              ldm_line,
    output wire [`RBH_ACC_W-1:0]               ldm_acc,
    input  wire                                ldm_match,
    input  wire                                ldm_park,

    // MSHR wake-up, always accepted
    input  wire                                wk_valid,
    input  wire [`RBH_LINE_W-1:0]              wk_line,
    input  wire [`RBH_ACC_W-1:0]               wk_acc,
    input  wire [MSHR_W-1:0]                   wk_id,
    input  wire [2:0]                          wk_slot,

    // wake-up outcome, registered in L3
    output wire                                wkf_valid,
    output wire [MSHR_W-1:0]                   wkf_id,
    output wire [2:0]                          wkf_slot,
    output wire                                wkf_ok
);

endmodule
