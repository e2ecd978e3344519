// Read-set signature of one hart
`include "rbh_defs.vh"

module rbh_sig #(
    parameter SIG_BITS = `RBH_SIG_BITS_DEF
) (
    input  wire                                clk,
    input  wire                                rst_n,

    // hash seeds, latched while the hart has no transaction
    input  wire [31:0]                         seed0,
    input  wire [31:0]                         seed1,
    input  wire                                tx_active,

    // clear at the commit or abort point
    input  wire                                clear,

    // insert of an evicted read-set line
    input  wire                                ins_valid,
    input  wire [`RBH_LINE_W-1:0]              ins_line,

    // queries, hit the next cycle
    input  wire                                snp_q_valid,
    input  wire [`RBH_LINE_W-1:0]              snp_q_line,
    output wire                                snp_q_hit,
    input  wire                                fill_q_valid,
    input  wire [`RBH_LINE_W-1:0]              fill_q_line,
    output wire                                fill_q_hit,
    input  wire                                st_q_valid,
    input  wire [`RBH_LINE_W-1:0]              st_q_line,
    output wire                                st_q_hit
);

endmodule
