// Coherence port engine
`include "rbh_defs.vh"

module rbh_coh #(
    parameter MSHRS       = `RBH_MSHRS_DEF,
    parameter WBUF        = `RBH_WBUF_DEF,
    parameter SNP_CREDITS = `RBH_SNP_CREDITS_DEF,
    parameter RFB_BEATS   = `RBH_RFB_BEATS_DEF,
    parameter RSP_CREDITS = `RBH_RSP_CREDITS_DEF,
    parameter MSHR_W      = $clog2(MSHRS),
    parameter WBUF_W      = $clog2(WBUF)
) (
    input  wire                                clk,
    input  wire                                rst_n,

    // REQ out
    output wire                                m_req_valid,
    output wire [`RBH_REQ_OP_W-1:0]            m_req_op,
    output wire [`RBH_LINE_W-1:0]              m_req_addr,
    output wire [`RBH_TXN_W-1:0]               m_req_txn,
    input  wire                                m_req_crd,

    // SNP in
    input  wire                                s_snp_valid,
    input  wire [`RBH_SNP_OP_W-1:0]            s_snp_op,
    input  wire [`RBH_LINE_W-1:0]              s_snp_addr,
    input  wire [`RBH_SNP_ID_W-1:0]            s_snp_id,
    output wire                                s_snp_crd,

    // RSP out
    output wire                                m_rsp_valid,
    output wire [`RBH_RSPO_OP_W-1:0]           m_rsp_op,
    output wire [`RBH_SNP_ID_W-1:0]            m_rsp_id,
    output wire [`RBH_ST_W-1:0]                m_rsp_state,
    output wire                                m_rsp_data,
    input  wire                                m_rsp_crd,

    // RSP in
    input  wire                                s_rsp_valid,
    input  wire [`RBH_RSPI_OP_W-1:0]           s_rsp_op,
    input  wire [`RBH_TXN_W-1:0]               s_rsp_txn,
    output wire                                s_rsp_crd,

    // DAT out
    output wire                                m_dat_valid,
    output wire                                m_dat_src,
    output wire [`RBH_SNP_ID_W-1:0]            m_dat_id,
    output wire                                m_dat_beat,
    output wire [`RBH_BEAT_W-1:0]              m_dat_data,
    input  wire                                m_dat_crd,

    // DAT in
    input  wire                                s_dat_valid,
    input  wire [`RBH_TXN_W-1:0]               s_dat_txn,
    input  wire                                s_dat_beat,
    input  wire [`RBH_ST_W-1:0]                s_dat_state,
    input  wire [`RBH_BEAT_W-1:0]              s_dat_data,
    output wire                                s_dat_crd,

    // MSHR side
    input  wire                                mreq_valid,
    output wire                                mreq_ready,
    input  wire [`RBH_REQ_OP_W-1:0]            mreq_op,
    input  wire [`RBH_LINE_W-1:0]              mreq_line,
    input  wire [MSHR_W-1:0]                   mreq_id,
    input  wire                                mack_valid,
    output wire                                mack_ready,
    input  wire [MSHR_W-1:0]                   mack_id,
    output wire                                grant_valid,
    output wire [MSHR_W-1:0]                   grant_id,
    output wire                                rfd_valid,
    output wire [MSHR_W-1:0]                   rfd_id,
    output wire                                rfd_beat,
    output wire [`RBH_ST_W-1:0]                rfd_state,
    output wire [`RBH_BEAT_W-1:0]              rfd_data,
    input  wire                                rfd_release,
    input  wire [MSHRS-1:0]                    exp_grant,
    input  wire [MSHRS-1:0]                    exp_data,

    // write-back buffer side
    input  wire                                wreq_valid,
    output wire                                wreq_ready,
    input  wire [`RBH_REQ_OP_W-1:0]            wreq_op,
    input  wire [`RBH_LINE_W-1:0]              wreq_line,
    input  wire [WBUF_W-1:0]                   wreq_id,
    input  wire                                wdat_valid,
    output wire                                wdat_ready,
    input  wire [WBUF_W-1:0]                   wdat_id,
    input  wire                                wdat_beat,
    input  wire [`RBH_BEAT_W-1:0]              wdat_data,
    output wire                                wack_valid,
    output wire [WBUF_W-1:0]                   wack_id,
    output wire                                wack_evict,
    input  wire [WBUF-1:0]                     exp_ack,
    input  wire [WBUF-1:0]                     exp_evict_ack,

    // snoop pipe side
    output wire                                sin_valid,
    output wire [`RBH_SNP_OP_W-1:0]            sin_op,
    output wire [`RBH_LINE_W-1:0]              sin_line,
    output wire [`RBH_SNP_ID_W-1:0]            sin_id,
    input  wire                                slot_release,
    input  wire                                srsp_valid,
    output wire                                srsp_ready,
    input  wire [`RBH_SNP_ID_W-1:0]            srsp_id,
    input  wire [`RBH_ST_W-1:0]                srsp_state,
    input  wire                                srsp_data,
    input  wire                                sdat_valid,
    output wire                                sdat_ready,
    input  wire [`RBH_SNP_ID_W-1:0]            sdat_id,
    input  wire                                sdat_beat,
    input  wire [`RBH_BEAT_W-1:0]              sdat_data,

    // protocol errors: unexpected DAT in, unexpected RSP in
    output wire [1:0]                          proto_err
);

endmodule
