// Tag, data and line-state storage
`include "rbh_defs.vh"

module rbh_arrays #(
    parameter NUM_HARTS = 1,
    parameter SETS      = `RBH_SETS_DEF,
    parameter WAYS      = `RBH_WAYS_DEF,
    parameter SET_W     = $clog2(SETS),
    parameter WAY_W     = $clog2(WAYS),
    parameter TAG_W     = `RBH_LINE_W - SET_W
) (
    input  wire                              clk,
    input  wire                              rst_n,

    // tag copy A, load lookup (grant comb, data next cycle)
    input  wire                              ld_tag_req,
    input  wire [SET_W-1:0]                  ld_tag_set,
    output wire                              ld_tag_gnt,
    output wire [WAYS*TAG_W-1:0]             ld_tag_rdata,

    // tag copy A, victim tag read for allocation (data on ld_tag_rdata)
    input  wire                              vt_req,
    input  wire [SET_W-1:0]                  vt_set,
    output wire                              vt_gnt,

    // tag copy B, store lookup
    input  wire                              st_tag_req,
    input  wire                              st_tag_commit_prio,
    input  wire [SET_W-1:0]                  st_tag_set,
    output wire                              st_tag_gnt,
    output wire [WAYS*TAG_W-1:0]             st_tag_rdata,

    // tag copy C, snoop lookup (always granted)
    input  wire                              snp_tag_req,
    input  wire [SET_W-1:0]                  snp_tag_set,
    output wire [WAYS*TAG_W-1:0]             snp_tag_rdata,

    // allocation tag write, one request bit per copy A, B, C
    input  wire [2:0]                        tw_req,
    input  wire [SET_W-1:0]                  tw_set,
    input  wire [WAY_W-1:0]                  tw_way,
    input  wire [TAG_W-1:0]                  tw_tag,
    output wire [2:0]                        tw_gnt,

    // load bank read, all ways of one bank
    input  wire                              ld_bank_req,
    input  wire [SET_W-1:0]                  ld_bank_set,
    input  wire [`RBH_DW_IDX_W-1:0]          ld_bank_idx,
    output wire                              ld_bank_gnt,
    output wire [WAYS*`RBH_DATA_W-1:0]       ld_bank_rdata,

    // store merge buffer, one operation per bank
    input  wire [`RBH_BANKS-1:0]             smb_req,
    input  wire [`RBH_BANKS-1:0]             smb_aged,
    input  wire [`RBH_BANKS-1:0]             smb_we,
    input  wire [`RBH_BANKS*SET_W-1:0]       smb_set,
    input  wire [`RBH_BANKS*WAY_W-1:0]       smb_way,
    input  wire [`RBH_BANKS*`RBH_DATA_W-1:0] smb_wdata,
    output wire [`RBH_BANKS-1:0]             smb_gnt,
    output wire [`RBH_BANKS*`RBH_DATA_W-1:0] smb_rdata,

    // whole-line reads: snoop, eviction, clean copy
    input  wire                              snp_lr_req,
    input  wire [SET_W-1:0]                  snp_lr_set,
    input  wire [WAY_W-1:0]                  snp_lr_way,
    output wire                              snp_lr_gnt,
    input  wire                              ev_lr_req,
    input  wire [SET_W-1:0]                  ev_lr_set,
    input  wire [WAY_W-1:0]                  ev_lr_way,
    output wire                              ev_lr_gnt,
    input  wire                              cc_lr_req,
    input  wire [SET_W-1:0]                  cc_lr_set,
    input  wire [WAY_W-1:0]                  cc_lr_way,
    output wire                              cc_lr_gnt,
    output wire [`RBH_LINE_BITS-1:0]         line_rdata,

    // refill beat write
    input  wire                              rf_req,
    input  wire                              rf_beat,
    input  wire [SET_W-1:0]                  rf_set,
    input  wire [WAY_W-1:0]                  rf_way,
    input  wire [`RBH_BEAT_W-1:0]            rf_wdata,
    output wire                              rf_gnt,

    // line state read ports (comb)
    input  wire [SET_W-1:0]                  ld_st_set,
    output wire [WAYS-1:0]                   ld_st_valid,
    output wire [WAYS-1:0]                   ld_st_unique,
    output wire [WAYS-1:0]                   ld_st_dirty,
    output wire [NUM_HARTS*WAYS-1:0]         ld_st_r,
    output wire [NUM_HARTS*WAYS-1:0]         ld_st_w,
    input  wire [SET_W-1:0]                  st_st_set,
    output wire [WAYS-1:0]                   st_st_valid,
    output wire [WAYS-1:0]                   st_st_unique,
    output wire [WAYS-1:0]                   st_st_dirty,
    output wire [NUM_HARTS*WAYS-1:0]         st_st_r,
    output wire [NUM_HARTS*WAYS-1:0]         st_st_w,
    input  wire [SET_W-1:0]                  snp_st_set,
    output wire [WAYS-1:0]                   snp_st_valid,
    output wire [WAYS-1:0]                   snp_st_unique,
    output wire [WAYS-1:0]                   snp_st_dirty,
    output wire [NUM_HARTS*WAYS-1:0]         snp_st_r,
    output wire [NUM_HARTS*WAYS-1:0]         snp_st_w,
    input  wire [SET_W-1:0]                  vic_st_set,
    output wire [WAYS-1:0]                   vic_st_valid,
    output wire [WAYS-1:0]                   vic_st_unique,
    output wire [WAYS-1:0]                   vic_st_dirty,
    output wire [NUM_HARTS*WAYS-1:0]         vic_st_r,
    output wire [NUM_HARTS*WAYS-1:0]         vic_st_w,
    output wire [WAYS-2:0]                   vic_st_plru,

    // line state updates (end of cycle)
    input  wire                              ld_upd_valid,
    input  wire [SET_W-1:0]                  ld_upd_set,
    input  wire [WAY_W-1:0]                  ld_upd_way,
    input  wire [NUM_HARTS-1:0]              ld_upd_rset,
    input  wire                              st_upd_valid,
    input  wire [SET_W-1:0]                  st_upd_set,
    input  wire [WAY_W-1:0]                  st_upd_way,
    input  wire [NUM_HARTS-1:0]              st_upd_wset,
    input  wire                              snp_upd_valid,
    input  wire                              snp_upd_inv,
    input  wire [SET_W-1:0]                  snp_upd_set,
    input  wire [WAY_W-1:0]                  snp_upd_way,
    input  wire                              fill_upd_valid,
    input  wire                              fill_upd_unique,
    input  wire [SET_W-1:0]                  fill_upd_set,
    input  wire [WAY_W-1:0]                  fill_upd_way,
    input  wire [NUM_HARTS-1:0]              fill_upd_rset,
    input  wire                              upg_upd_valid,
    input  wire [SET_W-1:0]                  upg_upd_set,
    input  wire [WAY_W-1:0]                  upg_upd_way,
    input  wire                              alloc_upd_valid,
    input  wire [SET_W-1:0]                  alloc_upd_set,
    input  wire [WAY_W-1:0]                  alloc_upd_way,

    // flash clears
    input  wire [NUM_HARTS-1:0]              commit_point,
    input  wire [NUM_HARTS-1:0]              abort_point
);

endmodule
