// Write-back and eviction buffer
`include "rbh_defs.vh"

module rbh_wbuf #(
    parameter WBUF   = `RBH_WBUF_DEF,
    parameter WBUF_W = $clog2(WBUF)
) (
    input  wire                                clk,
    input  wire                                rst_n,

    // store pipe reservations and clean-copy entries
    input  wire                                wb_rsv_req,
    output wire                                wb_rsv_ok,
    input  wire                                wb_rsv_rel,
    input  wire                                cc_alloc_valid,
    input  wire [`RBH_LINE_W-1:0]              cc_alloc_line,
    output wire [WBUF_W-1:0]                   cc_alloc_id,
    input  wire                                cc_cap_valid,
    input  wire [WBUF_W-1:0]                   cc_cap_id,

    // victim entries from the MSHRs
    input  wire                                wbe_valid,
    input  wire [`RBH_VK_W-1:0]                wbe_kind,
    input  wire [`RBH_LINE_W-1:0]              wbe_line,
    output wire                                wbe_ready,
    output wire [WBUF_W-1:0]                   wbe_id,
    input  wire                                wbe_cap_valid,
    input  wire [WBUF_W-1:0]                   wbe_cap_id,

    // line data read by rbh_arrays the cycle after a granted line read
    input  wire [`RBH_LINE_BITS-1:0]           line_rdata,

    // same-line check before an MSHR request is sent (comb)
    input  wire [`RBH_LINE_W-1:0]              wbq_line,
    output wire                                wbq_hit,

    // snoop P2 lookup of the youngest same-line entry, and its data (comb)
    input  wire [`RBH_LINE_W-1:0]              wsq_line,
    output wire                                wsq_hit,
    output wire [WBUF_W-1:0]                   wsq_id,
    output wire                                wsq_has_data,
    output wire                                wsq_clean_copy,
    input  wire [WBUF_W-1:0]                   wsr_id,
    output wire                                wsr_ready,
    output wire [`RBH_LINE_BITS-1:0]           wsr_data,

    // coherence requests, data and acknowledgments
    output wire                                wreq_valid,
    input  wire                                wreq_ready,
    output wire [`RBH_REQ_OP_W-1:0]            wreq_op,
    output wire [`RBH_LINE_W-1:0]              wreq_line,
    output wire [WBUF_W-1:0]                   wreq_id,
    output wire                                wdat_valid,
    input  wire                                wdat_ready,
    output wire [WBUF_W-1:0]                   wdat_id,
    output wire                                wdat_beat,
    output wire [`RBH_BEAT_W-1:0]              wdat_data,
    input  wire                                wack_valid,
    input  wire [WBUF_W-1:0]                   wack_id,
    input  wire                                wack_evict,
    output wire [WBUF-1:0]                     exp_ack,
    output wire [WBUF-1:0]                     exp_evict_ack
);

endmodule
