// Victim way choice
`include "rbh_defs.vh"

module rbh_victim #(
    parameter NUM_HARTS = 1,
    parameter WAYS      = `RBH_WAYS_DEF,
    parameter WAY_W     = $clog2(WAYS)
) (
    // set state from rbh_arrays (comb)
    input  wire [WAYS-1:0] line_valid,
    input  wire [WAYS-1:0] line_unique,
    input  wire [WAYS-1:0] line_dirty,
    input  wire [NUM_HARTS*WAYS-1:0]   rbits,
    input  wire [NUM_HARTS*WAYS-1:0]   wbits,
    input  wire [WAYS-2:0]             plru,
    // ways reserved by fills, locked by upgrades or clean-copy reads
    input  wire [WAYS-1:0]             excl,

    // choice (comb)
    output wire                        found,
    output wire [WAY_W-1:0]            way,
    output wire [`RBH_VK_W-1:0]        kind,
    output wire [NUM_HARTS-1:0]        sig_insert,
    output wire                        capacity,
    output wire [NUM_HARTS-1:0]        capacity_harts
);

endmodule
