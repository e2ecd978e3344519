// Snoop pipeline and response slots
`include "rbh_defs.vh"

module rbh_snoop #(
    parameter NUM_HARTS   = 1,
    parameter SETS        = `RBH_SETS_DEF,
    parameter WAYS        = `RBH_WAYS_DEF,
    parameter MSHRS       = `RBH_MSHRS_DEF,
    parameter WBUF        = `RBH_WBUF_DEF,
    parameter SNP_CREDITS = `RBH_SNP_CREDITS_DEF,
    parameter SET_W       = $clog2(SETS),
    parameter WAY_W       = $clog2(WAYS),
    parameter TAG_W       = `RBH_LINE_W - SET_W,
    parameter MSHR_W      = $clog2(MSHRS),
    parameter WBUF_W      = $clog2(WBUF)
) (
    input  wire                                clk,
    input  wire                                rst_n,

    // snoop accepted on a granted credit (P0), slot release
    input  wire                                sin_valid,
    input  wire [`RBH_SNP_OP_W-1:0]            sin_op,
    input  wire [`RBH_LINE_W-1:0]              sin_line,
    input  wire [`RBH_SNP_ID_W-1:0]            sin_id,
    output wire                                slot_release,

    // snoop response and data
    output wire                                srsp_valid,
    input  wire                                srsp_ready,
    output wire [`RBH_SNP_ID_W-1:0]            srsp_id,
    output wire [`RBH_ST_W-1:0]                srsp_state,
    output wire                                srsp_data,
    output wire                                sdat_valid,
    input  wire                                sdat_ready,
    output wire [`RBH_SNP_ID_W-1:0]            sdat_id,
    output wire                                sdat_beat,
    output wire [`RBH_BEAT_W-1:0]              sdat_data,

    // tag copy C and line state
    output wire                                snp_tag_req,
    output wire [SET_W-1:0]                    snp_tag_set,
    input  wire [WAYS*TAG_W-1:0]               snp_tag_rdata,
    output wire [SET_W-1:0]                    snp_st_set,
    input  wire [WAYS-1:0]                     snp_st_valid,
    input  wire [WAYS-1:0]                     snp_st_unique,
    input  wire [WAYS-1:0]                     snp_st_dirty,
    input  wire [NUM_HARTS*WAYS-1:0]           snp_st_r,
    input  wire [NUM_HARTS*WAYS-1:0]           snp_st_w,
    output wire                                snp_upd_valid,
    output wire                                snp_upd_inv,
    output wire [SET_W-1:0]                    snp_upd_set,
    output wire [WAY_W-1:0]                    snp_upd_way,

    // P2 hit broadcast to the store pipe and the MSHRs
    output wire                                p2_hit_valid,
    output wire                                p2_hit_inv,
    output wire [SET_W-1:0]                    p2_hit_set,
    output wire [WAY_W-1:0]                    p2_hit_way,

    // line read for snoop data, after the store merge buffer drains the line
    output wire                                snp_drain_valid,
    output wire [SET_W-1:0]                    snp_drain_set,
    output wire [WAY_W-1:0]                    snp_drain_way,
    input  wire                                snp_drain_busy,
    output wire                                snp_lr_req,
    output wire [SET_W-1:0]                    snp_lr_set,
    output wire [WAY_W-1:0]                    snp_lr_way,
    input  wire                                snp_lr_gnt,
    input  wire [`RBH_LINE_BITS-1:0]           line_rdata,

    // R bits set by a load in L2 this cycle
    input  wire                                l2_hit_valid,
    input  wire [SET_W-1:0]                    l2_hit_set,
    input  wire [WAY_W-1:0]                    l2_hit_way,
    input  wire                                l2_hit_tx,
    input  wire [`RBH_HART_W-1:0]              l2_hit_hart,

    // signature query in P1, hit in P2
    output wire                                ssq_valid,
    output wire [`RBH_LINE_W-1:0]              ssq_line,
    input  wire [NUM_HARTS-1:0]                ssq_hit,

    // MSHR lookup in P2 (comb) and lost shared copy
    output wire [`RBH_LINE_W-1:0]              snq_line,
    input  wire                                snq_hit,
    input  wire [MSHR_W-1:0]                   snq_id,
    input  wire                                snq_upg_pending,
    input  wire                                snq_data_recv,
    output wire                                snl_valid,
    output wire [MSHR_W-1:0]                   snl_id,

    // write-back buffer lookup in P2 and data read (comb)
    output wire [`RBH_LINE_W-1:0]              wsq_line,
    input  wire                                wsq_hit,
    input  wire [WBUF_W-1:0]                   wsq_id,
    input  wire                                wsq_has_data,
    input  wire                                wsq_clean_copy,
    output wire [WBUF_W-1:0]                   wsr_id,
    input  wire                                wsr_ready,
    input  wire [`RBH_LINE_BITS-1:0]           wsr_data,

    // transactions
    input  wire [NUM_HARTS-1:0]                tx_active,
    input  wire [NUM_HARTS-1:0]                commit_point,
    input  wire [NUM_HARTS-1:0]                abort_point,
    output wire [NUM_HARTS-1:0]                conf_det,
    output wire [`RBH_LINE_W-1:0]              conf_line,

    // protocol error: snoop to a line whose data arrived and awaits CompAck
    output wire                                proto_err
);

endmodule
