// Miss status holding registers
`include "rbh_defs.vh"

module rbh_mshr #(
    parameter NUM_HARTS = 1,
    parameter SETS      = `RBH_SETS_DEF,
    parameter WAYS      = `RBH_WAYS_DEF,
    parameter MSHRS     = `RBH_MSHRS_DEF,
    parameter WBUF      = `RBH_WBUF_DEF,
    parameter RFB_BEATS = `RBH_RFB_BEATS_DEF,
    parameter SET_W     = $clog2(SETS),
    parameter WAY_W     = $clog2(WAYS),
    parameter TAG_W     = `RBH_LINE_W - SET_W,
    parameter MSHR_W    = $clog2(MSHRS),
    parameter WBUF_W    = $clog2(WBUF)
) (
    input  wire                                clk,
    input  wire                                rst_n,

    // load park request from L2 (comb ack)
    input  wire                                ldm_valid,
    input  wire                                ldm_miss,
    input  wire [`RBH_LINE_W-1:0]              ldm_line,
    input  wire [`RBH_ACC_W-1:0]               ldm_acc,
    output wire                                ldm_match,
    output wire                                ldm_park,

    // store park request from S2 (comb ack)
    input  wire                                stm_valid,
    input  wire                                stm_miss,
    input  wire                                stm_shared,
    input  wire [WAY_W-1:0]                    stm_way,
    input  wire [`RBH_LINE_W-1:0]              stm_line,
    input  wire [`RBH_ACC_W-1:0]               stm_acc,
    output wire                                stm_match,
    output wire                                stm_park,

    // same-cycle hits that cancel an eviction of their line
    input  wire                                l2_hit_valid,
    input  wire [SET_W-1:0]                    l2_hit_set,
    input  wire [WAY_W-1:0]                    l2_hit_way,
    input  wire                                s2_hit_valid,
    input  wire [SET_W-1:0]                    s2_hit_set,
    input  wire [WAY_W-1:0]                    s2_hit_way,
    input  wire                                p2_hit_valid,
    input  wire [SET_W-1:0]                    p2_hit_set,
    input  wire [WAY_W-1:0]                    p2_hit_way,

    // victim choice: tags from copy A, state from rbh_arrays, way from rbh_victim
    output wire [SET_W-1:0]                    vic_set,
    output wire [WAYS-1:0]                     vic_excl,
    input  wire [WAYS-1:0]                     cc_lock_mask,
    output wire                                vt_req,
    output wire [SET_W-1:0]                    vt_set,
    input  wire                                vt_gnt,
    input  wire [WAYS*TAG_W-1:0]               vic_tags,
    input  wire                                vic_found,
    input  wire [WAY_W-1:0]                    vic_way,
    input  wire [`RBH_VK_W-1:0]                vic_kind,
    input  wire [NUM_HARTS-1:0]                vic_sig_insert,
    input  wire                                vic_capacity,
    input  wire [NUM_HARTS-1:0]                vic_capacity_harts,

    // allocation: victim invalidate, eviction read and tag writes
    output wire                                alloc_upd_valid,
    output wire [SET_W-1:0]                    alloc_upd_set,
    output wire [WAY_W-1:0]                    alloc_upd_way,
    output wire                                ev_drain_valid,
    output wire [SET_W-1:0]                    ev_drain_set,
    output wire [WAY_W-1:0]                    ev_drain_way,
    input  wire                                ev_drain_busy,
    output wire                                ev_lr_req,
    output wire [SET_W-1:0]                    ev_lr_set,
    output wire [WAY_W-1:0]                    ev_lr_way,
    input  wire                                ev_lr_gnt,
    output wire [2:0]                          tw_req,
    output wire [SET_W-1:0]                    tw_set,
    output wire [WAY_W-1:0]                    tw_way,
    output wire [TAG_W-1:0]                    tw_tag,
    input  wire [2:0]                          tw_gnt,

    // refill and grant state updates
    output wire                                rf_req,
    output wire                                rf_beat,
    output wire [SET_W-1:0]                    rf_set,
    output wire [WAY_W-1:0]                    rf_way,
    output wire [`RBH_BEAT_W-1:0]              rf_wdata,
    input  wire                                rf_gnt,
    output wire                                fill_upd_valid,
    output wire                                fill_upd_unique,
    output wire [SET_W-1:0]                    fill_upd_set,
    output wire [WAY_W-1:0]                    fill_upd_way,
    output wire [NUM_HARTS-1:0]                fill_upd_rset,
    output wire                                upg_upd_valid,
    output wire [SET_W-1:0]                    upg_upd_set,
    output wire [WAY_W-1:0]                    upg_upd_way,

    // write-back buffer: victim entries and same-line check
    output wire                                wbe_valid,
    output wire [`RBH_VK_W-1:0]                wbe_kind,
    output wire [`RBH_LINE_W-1:0]              wbe_line,
    input  wire                                wbe_ready,
    input  wire [WBUF_W-1:0]                   wbe_id,
    output wire                                wbe_cap_valid,
    output wire [WBUF_W-1:0]                   wbe_cap_id,
    output wire [`RBH_LINE_W-1:0]              wbq_line,
    input  wire                                wbq_hit,

    // signature insert and refill lookup (hit next cycle)
    output wire [NUM_HARTS-1:0]                sig_ins_valid,
    output wire [`RBH_LINE_W-1:0]              sig_ins_line,
    output wire                                sfq_valid,
    output wire [`RBH_LINE_W-1:0]              sfq_line,
    input  wire [NUM_HARTS-1:0]                sfq_hit,

    // transactions
    input  wire [NUM_HARTS-1:0]                tx_active,
    input  wire [NUM_HARTS-1:0]                abort_point,
    output wire [NUM_HARTS-1:0]                mshr_tx_busy,
    output wire [NUM_HARTS-1:0]                cap_det,
    output wire [`RBH_LINE_W-1:0]              cap_line,

    // coherence requests, CompAck, grants and refill data
    output wire                                mreq_valid,
    input  wire                                mreq_ready,
    output wire [`RBH_REQ_OP_W-1:0]            mreq_op,
    output wire [`RBH_LINE_W-1:0]              mreq_line,
    output wire [MSHR_W-1:0]                   mreq_id,
    output wire                                mack_valid,
    input  wire                                mack_ready,
    output wire [MSHR_W-1:0]                   mack_id,
    input  wire                                grant_valid,
    input  wire [MSHR_W-1:0]                   grant_id,
    input  wire                                rfd_valid,
    input  wire [MSHR_W-1:0]                   rfd_id,
    input  wire                                rfd_beat,
    input  wire [`RBH_ST_W-1:0]                rfd_state,
    input  wire [`RBH_BEAT_W-1:0]              rfd_data,
    output wire                                rfd_release,
    output wire [MSHRS-1:0]                    exp_grant,
    output wire [MSHRS-1:0]                    exp_data,

    // snoop P2 lookup (comb) and lost shared copy
    input  wire [`RBH_LINE_W-1:0]              snq_line,
    output wire                                snq_hit,
    output wire [MSHR_W-1:0]                   snq_id,
    output wire                                snq_upg_pending,
    output wire                                snq_data_recv,
    input  wire                                snl_valid,
    input  wire [MSHR_W-1:0]                   snl_id,

    // wake-ups to the load pipe
    output wire                                wkl_valid,
    output wire [`RBH_LINE_W-1:0]              wkl_line,
    output wire [`RBH_ACC_W-1:0]               wkl_acc,
    output wire [MSHR_W-1:0]                   wkl_id,
    output wire [2:0]                          wkl_slot,
    input  wire                                wklf_valid,
    input  wire [MSHR_W-1:0]                   wklf_id,
    input  wire [2:0]                          wklf_slot,
    input  wire                                wklf_ok,

    // wake-ups to the store pipe
    output wire                                wks_valid,
    input  wire                                wks_ready,
    output wire [`RBH_LINE_W-1:0]              wks_line,
    output wire [`RBH_ACC_W-1:0]               wks_acc,
    output wire [MSHR_W-1:0]                   wks_id,
    output wire [2:0]                          wks_slot,
    input  wire                                wksf_valid,
    input  wire [MSHR_W-1:0]                   wksf_id,
    input  wire [2:0]                          wksf_slot,
    input  wire                                wksf_ok
);

endmodule
