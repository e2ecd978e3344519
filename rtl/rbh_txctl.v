// Transaction sequencer of one hart
`include "rbh_defs.vh"

module rbh_txctl (
    input  wire                                clk,
    input  wire                                rst_n,

    // command channel
    input  wire                                s_cmd_valid,
    output wire                                s_cmd_ready,
    input  wire [`RBH_CMD_W-1:0]               s_cmd_op,
    input  wire [`RBH_CODE_W-1:0]              s_cmd_code,
    input  wire                                irq,
    input  wire                                tm_en,

    // abort detections (comb from the units, registered here)
    input  wire                                snp_conf_det,
    input  wire [`RBH_LINE_W-1:0]              snp_conf_line,
    input  wire                                ld_xhart_det,
    input  wire [`RBH_LINE_W-1:0]              ld_xhart_line,
    input  wire                                st_xhart_det,
    input  wire [`RBH_LINE_W-1:0]              st_xhart_line,
    input  wire                                cap_det,
    input  wire [`RBH_LINE_W-1:0]              cap_line,
    input  wire                                ld_uc_det,
    input  wire [`RBH_LINE_W-1:0]              ld_uc_line,
    input  wire                                st_uc_det,
    input  wire [`RBH_LINE_W-1:0]              st_uc_line,

    // outstanding transactional work
    input  wire                                st_tx_busy,
    input  wire                                mshr_tx_busy,

    // state to the units
    output wire                                tx_active,
    output wire                                tx_aborted,
    output wire                                commit_pending,
    output wire                                commit_point,
    output wire                                abort_point,
    output wire                                port_hold,

    // events, the cycle after the commit or abort point
    output wire                                m_evt_commit,
    output wire                                m_evt_abort,
    output wire [`RBH_CAUSE_W-1:0]             m_evt_cause,
    output wire [`RBH_CODE_W-1:0]              m_evt_code,
    output wire [`RBH_LINE_W-1:0]              m_evt_line
);

endmodule
