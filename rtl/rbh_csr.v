// APB control and status registers
`include "rbh_defs.vh"

module rbh_csr #(
    parameter NUM_HARTS = 1
) (
    input  wire                                clk,
    input  wire                                rst_n,

    // APB slave
    input  wire                                s_apb_psel,
    input  wire                                s_apb_penable,
    input  wire                                s_apb_pwrite,
    input  wire [`RBH_APB_ADDR_W-1:0]          s_apb_paddr,
    input  wire [31:0]                         s_apb_pwdata,
    output wire [31:0]                         s_apb_prdata,
    output wire                                s_apb_pready,
    output wire                                s_apb_pslverr,

    // controls
    output wire [NUM_HARTS-1:0]                tm_en,
    output wire [31:0]                         seed0,
    output wire [31:0]                         seed1,
    output wire                                m_irq,

    // status and event capture
    input  wire [NUM_HARTS-1:0]                tx_active,
    input  wire [NUM_HARTS-1:0]                tx_aborted,
    input  wire [NUM_HARTS-1:0]                evt_commit,
    input  wire [NUM_HARTS-1:0]                evt_abort,
    input  wire [NUM_HARTS*`RBH_CAUSE_W-1:0]   evt_cause,
    input  wire [NUM_HARTS*`RBH_CODE_W-1:0]    evt_code,
    input  wire [NUM_HARTS*`RBH_LINE_W-1:0]    evt_line,
    input  wire [2:0]                          proto_err
);

endmodule
