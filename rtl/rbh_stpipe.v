// Store pipeline, store merge buffer and hold FIFO
`include "rbh_defs.vh"

module rbh_stpipe #(
    parameter NUM_HARTS   = 1,
    parameter SETS        = `RBH_SETS_DEF,
    parameter WAYS        = `RBH_WAYS_DEF,
    parameter MSHRS       = `RBH_MSHRS_DEF,
    parameter WBUF        = `RBH_WBUF_DEF,
    parameter SMB_ENTRIES = `RBH_SMB_DEF,
    parameter SET_W       = $clog2(SETS),
    parameter WAY_W       = $clog2(WAYS),
    parameter TAG_W       = `RBH_LINE_W - SET_W,
    parameter MSHR_W      = $clog2(MSHRS),
    parameter WBUF_W      = $clog2(WBUF)
) (
    input  wire                                clk,
    input  wire                                rst_n,

    // core store channel, per hart
    input  wire [NUM_HARTS-1:0]                s_st_valid,
    output wire [NUM_HARTS-1:0]                s_st_ready,
    input  wire [NUM_HARTS*`RBH_PA_W-1:0]      s_st_addr,
    input  wire [NUM_HARTS*`RBH_BE_W-1:0]      s_st_be,
    input  wire [NUM_HARTS*`RBH_CTAG_W-1:0]    s_st_tag,
    input  wire [NUM_HARTS*`RBH_DATA_W-1:0]    s_st_data,
    input  wire [NUM_HARTS-1:0]                s_st_tx,
    input  wire [NUM_HARTS-1:0]                s_st_uc,

    // core store response, per hart
    output wire [NUM_HARTS-1:0]                m_str_valid,
    output wire [NUM_HARTS*`RBH_CTAG_W-1:0]    m_str_tag,
    output wire [NUM_HARTS-1:0]                m_str_err,

    // transaction state
    input  wire [NUM_HARTS-1:0]                tx_active,
    input  wire [NUM_HARTS-1:0]                tx_aborted,
    input  wire [NUM_HARTS-1:0]                port_hold,
    input  wire [NUM_HARTS-1:0]                commit_pending,
    input  wire [NUM_HARTS-1:0]                commit_point,
    input  wire [NUM_HARTS-1:0]                abort_point,
    output wire [NUM_HARTS-1:0]                st_tx_busy,

    // abort detections (comb, registered in rbh_txctl)
    output wire [NUM_HARTS-1:0]                uc_det,
    output wire [`RBH_LINE_W-1:0]              uc_line,
    output wire [NUM_HARTS-1:0]                xhart_det,
    output wire [`RBH_LINE_W-1:0]              xhart_line,

    // tag copy B
    output wire                                st_tag_req,
    output wire                                st_tag_commit_prio,
    output wire [SET_W-1:0]                    st_tag_set,
    input  wire                                st_tag_gnt,
    input  wire [WAYS*TAG_W-1:0]               st_tag_rdata,

    // line state read and store update
    output wire [SET_W-1:0]                    st_st_set,
    input  wire [WAYS-1:0]                     st_st_valid,
    input  wire [WAYS-1:0]                     st_st_unique,
    input  wire [WAYS-1:0]                     st_st_dirty,
    input  wire [NUM_HARTS*WAYS-1:0]           st_st_r,
    input  wire [NUM_HARTS*WAYS-1:0]           st_st_w,
    output wire                                st_upd_valid,
    output wire [SET_W-1:0]                    st_upd_set,
    output wire [WAY_W-1:0]                    st_upd_way,
    output wire [NUM_HARTS-1:0]                st_upd_wset,

    // store merge buffer bank operations
    output wire [`RBH_BANKS-1:0]               smb_req,
    output wire [`RBH_BANKS-1:0]               smb_aged,
    output wire [`RBH_BANKS-1:0]               smb_we,
    output wire [`RBH_BANKS*SET_W-1:0]         smb_set,
    output wire [`RBH_BANKS*WAY_W-1:0]         smb_way,
    output wire [`RBH_BANKS*`RBH_DATA_W-1:0]   smb_wdata,
    input  wire [`RBH_BANKS-1:0]               smb_gnt,
    input  wire [`RBH_BANKS*`RBH_DATA_W-1:0]   smb_rdata,

    // clean-copy line read
    output wire                                cc_lr_req,
    output wire [SET_W-1:0]                    cc_lr_set,
    output wire [WAY_W-1:0]                    cc_lr_way,
    input  wire                                cc_lr_gnt,

    // load pipe checks
    input  wire                                ldchk_valid,
    input  wire [`RBH_HART_W-1:0]              ldchk_hart,
    input  wire [`RBH_DWA_W-1:0]               ldchk_dwa,
    input  wire [`RBH_BE_W-1:0]                ldchk_be,
    output wire                                ldchk_hit,
    input  wire                                fwd_valid,
    input  wire [SET_W-1:0]                    fwd_set,
    input  wire [`RBH_DW_IDX_W-1:0]            fwd_dw,
    input  wire [WAYS-1:0]                     fwd_way_oh,
    output wire [`RBH_BE_W-1:0]                fwd_mask,
    output wire [`RBH_DATA_W-1:0]              fwd_data,
    input  wire                                l2_hit_valid,
    input  wire [SET_W-1:0]                    l2_hit_set,
    input  wire [WAY_W-1:0]                    l2_hit_way,
    input  wire                                l2_hit_tx,
    input  wire [`RBH_HART_W-1:0]              l2_hit_hart,

    // snoop in P2, ordered ahead of a same-line store in S2
    input  wire                                snp_p2_hit,
    input  wire                                snp_p2_inv,
    input  wire [SET_W-1:0]                    snp_p2_set,
    input  wire [WAY_W-1:0]                    snp_p2_way,

    // line drains ahead of snoop and eviction line reads (comb)
    input  wire                                snp_drain_valid,
    input  wire [SET_W-1:0]                    snp_drain_set,
    input  wire [WAY_W-1:0]                    snp_drain_way,
    output wire                                snp_drain_busy,
    input  wire                                ev_drain_valid,
    input  wire [SET_W-1:0]                    ev_drain_set,
    input  wire [WAY_W-1:0]                    ev_drain_way,
    output wire                                ev_drain_busy,

    // ways locked by pending clean-copy reads (comb)
    input  wire [SET_W-1:0]                    vic_set,
    output wire [WAYS-1:0]                     cc_lock_mask,

    // write-back buffer reservation and clean-copy entries
    output wire                                wb_rsv_req,
    input  wire                                wb_rsv_ok,
    output wire                                wb_rsv_rel,
    output wire                                cc_alloc_valid,
    output wire [`RBH_LINE_W-1:0]              cc_alloc_line,
    input  wire [WBUF_W-1:0]                   cc_alloc_id,
    output wire                                cc_cap_valid,
    output wire [WBUF_W-1:0]                   cc_cap_id,

    // S2 miss, upgrade or MSHR match, park request (comb ack)
    output wire                                stm_valid,
    output wire                                stm_miss,
    output wire                                stm_shared,
    output wire [WAY_W-1:0]                    stm_way,
    output wire [`RBH_LINE_W-1:0]              stm_line,
    output wire [`RBH_ACC_W-1:0]               stm_acc,
    input  wire                                stm_match,
    input  wire                                stm_park,

    // MSHR wake-up
    input  wire                                wk_valid,
    output wire                                wk_ready,
    input  wire [`RBH_LINE_W-1:0]              wk_line,
    input  wire [`RBH_ACC_W-1:0]               wk_acc,
    input  wire [MSHR_W-1:0]                   wk_id,
    input  wire [2:0]                          wk_slot,

    // wake-up outcome
    output wire                                wkf_valid,
    output wire [MSHR_W-1:0]                   wkf_id,
    output wire [2:0]                          wkf_slot,
    output wire                                wkf_ok,

    // other-hart signature query on a store miss (hit next cycle)
    output wire                                stq_valid,
    output wire [`RBH_LINE_W-1:0]              stq_line,
    input  wire [NUM_HARTS-1:0]                stq_hit
);

endmodule
