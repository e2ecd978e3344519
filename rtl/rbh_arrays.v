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
    input wire clk,
    input wire rst_n,

    // tag copy A, load lookup (grant comb, data next cycle)
    input  wire                  ld_tag_req,
    input  wire                  ld_tag_fresh,
    input  wire [     SET_W-1:0] ld_tag_set,
    output wire                  ld_tag_gnt,
    output wire [WAYS*TAG_W-1:0] ld_tag_rdata,

    // tag copy A, victim tag read for allocation (data on ld_tag_rdata)
    input  wire             vt_req,
    input  wire [SET_W-1:0] vt_set,
    output wire             vt_gnt,

    // tag copy B, store lookup
    input  wire                  st_tag_req,
    input  wire                  st_tag_commit_prio,
    input  wire [     SET_W-1:0] st_tag_set,
    output wire                  st_tag_gnt,
    output wire [WAYS*TAG_W-1:0] st_tag_rdata,
    output wire                  st_tag_wait,

    // tag copy C, snoop lookup (always granted)
    input  wire                  snp_tag_req,
    input  wire [     SET_W-1:0] snp_tag_set,
    output wire [WAYS*TAG_W-1:0] snp_tag_rdata,

    // allocation tag write, one request bit per copy A, B, C
    input  wire [      2:0] tw_req,
    input  wire [SET_W-1:0] tw_set,
    input  wire [WAY_W-1:0] tw_way,
    input  wire [TAG_W-1:0] tw_tag,
    output wire [      2:0] tw_gnt,

    // load bank read, all ways of one bank
    input  wire                        ld_bank_req,
    input  wire [           SET_W-1:0] ld_bank_set,
    input  wire [   `RBH_DW_IDX_W-1:0] ld_bank_idx,
    output wire                        ld_bank_gnt,
    output wire [WAYS*`RBH_DATA_W-1:0] ld_bank_rdata,

    // store merge buffer, one read and one write per bank on different ways
    input  wire [            `RBH_BANKS-1:0] smb_aged,
    input  wire [            `RBH_BANKS-1:0] smb_rd_req,
    input  wire [      `RBH_BANKS*SET_W-1:0] smb_rd_set,
    input  wire [      `RBH_BANKS*WAY_W-1:0] smb_rd_way,
    output wire [            `RBH_BANKS-1:0] smb_rd_gnt,
    output wire [`RBH_BANKS*`RBH_DATA_W-1:0] smb_rdata,
    input  wire [            `RBH_BANKS-1:0] smb_wr_req,
    input  wire [      `RBH_BANKS*SET_W-1:0] smb_wr_set,
    input  wire [      `RBH_BANKS*WAY_W-1:0] smb_wr_way,
    input  wire [`RBH_BANKS*`RBH_DATA_W-1:0] smb_wdata,
    output wire [            `RBH_BANKS-1:0] smb_wr_gnt,

    // whole-line reads: snoop, eviction, clean copy
    input  wire                      snp_lr_req,
    input  wire [         SET_W-1:0] snp_lr_set,
    input  wire [         WAY_W-1:0] snp_lr_way,
    output wire                      snp_lr_gnt,
    input  wire                      ev_lr_req,
    input  wire [         SET_W-1:0] ev_lr_set,
    input  wire [         WAY_W-1:0] ev_lr_way,
    output wire                      ev_lr_gnt,
    input  wire                      cc_lr_req,
    input  wire [         SET_W-1:0] cc_lr_set,
    input  wire [         WAY_W-1:0] cc_lr_way,
    output wire                      cc_lr_gnt,
    output wire [`RBH_LINE_BITS-1:0] line_rdata,
    input  wire [              WAYS-1:0] snp_drain_ways,

    // refill beat write
    input  wire                   rf_req,
    input  wire                   rf_beat,
    input  wire [      SET_W-1:0] rf_set,
    input  wire [      WAY_W-1:0] rf_way,
    input  wire [`RBH_BEAT_W-1:0] rf_wdata,
    output wire                   rf_gnt,

    // line state read ports, the snoop port a cycle after its set
    input  wire [         SET_W-1:0] ld_st_set,
    output wire [          WAYS-1:0] ld_st_valid,
    output wire [          WAYS-1:0] ld_st_unique,
    output wire [          WAYS-1:0] ld_st_dirty,
    output wire [NUM_HARTS*WAYS-1:0] ld_st_r,
    output wire [NUM_HARTS*WAYS-1:0] ld_st_w,
    input  wire [         SET_W-1:0] st_st_set,
    output wire [          WAYS-1:0] st_st_valid,
    output wire [          WAYS-1:0] st_st_unique,
    output wire [          WAYS-1:0] st_st_dirty,
    output wire [NUM_HARTS*WAYS-1:0] st_st_r,
    output wire [NUM_HARTS*WAYS-1:0] st_st_w,
    input  wire [         SET_W-1:0] snp_st_set,
    output wire [          WAYS-1:0] snp_st_valid,
    output wire [          WAYS-1:0] snp_st_unique,
    output wire [          WAYS-1:0] snp_st_dirty,
    output wire [NUM_HARTS*WAYS-1:0] snp_st_r,
    output wire [NUM_HARTS*WAYS-1:0] snp_st_w,
    input  wire [         SET_W-1:0] vic_st_set,
    output wire [          WAYS-1:0] vic_st_valid,
    output wire [          WAYS-1:0] vic_st_unique,
    output wire [          WAYS-1:0] vic_st_dirty,
    output wire [NUM_HARTS*WAYS-1:0] vic_st_r,
    output wire [NUM_HARTS*WAYS-1:0] vic_st_w,
    output wire [          WAYS-2:0] vic_st_plru,

    // line state updates (end of cycle)
    input wire                 ld_upd_valid,
    input wire [    SET_W-1:0] ld_upd_set,
    input wire [    WAY_W-1:0] ld_upd_way,
    input wire [NUM_HARTS-1:0] ld_upd_rset,
    input wire                 st_upd_valid,
    input wire [    SET_W-1:0] st_upd_set,
    input wire [    WAY_W-1:0] st_upd_way,
    input wire [NUM_HARTS-1:0] st_upd_wset,
    input wire                 snp_upd_valid,
    input wire                 snp_upd_inv,
    input wire [    SET_W-1:0] snp_upd_set,
    input wire [    WAY_W-1:0] snp_upd_way,
    input wire                 fill_upd_valid,
    input wire                 fill_upd_unique,
    input wire [    SET_W-1:0] fill_upd_set,
    input wire [    WAY_W-1:0] fill_upd_way,
    input wire [NUM_HARTS-1:0] fill_upd_rset,
    input wire                 upg_upd_valid,
    input wire [    SET_W-1:0] upg_upd_set,
    input wire [    WAY_W-1:0] upg_upd_way,
    input wire                 alloc_upd_valid,
    input wire [    SET_W-1:0] alloc_upd_set,
    input wire [    WAY_W-1:0] alloc_upd_way,

    // flash clears
    input wire [NUM_HARTS-1:0] commit_point,
    input wire [NUM_HARTS-1:0] abort_point
);

  localparam BANKS = `RBH_BANKS;
  localparam DATA_W = `RBH_DATA_W;
  localparam BEAT_BANKS = `RBH_BEAT_W / `RBH_DATA_W;

  // Bank controls and read data
  wire [            BANKS-1:0] bank_ld_read;
  wire [            BANKS-1:0] bank_rf_write;
  wire                         bank_lr_gnt;
  wire [            SET_W-1:0] bank_lr_set;
  wire [            WAY_W-1:0] bank_lr_way;
  wire [BANKS*WAYS*DATA_W-1:0] bank_ld_rdata;

  // Tags, line state and grants
  rbh_arrays_tag #(
      .NUM_HARTS(NUM_HARTS),
      .SETS     (SETS),
      .WAYS     (WAYS)
  ) u_tag (
      .clk               (clk),
      .rst_n             (rst_n),
      .ld_tag_req        (ld_tag_req),
      .ld_tag_fresh      (ld_tag_fresh),
      .ld_tag_set        (ld_tag_set),
      .ld_tag_gnt        (ld_tag_gnt),
      .ld_tag_rdata      (ld_tag_rdata),
      .vt_req            (vt_req),
      .vt_set            (vt_set),
      .vt_gnt            (vt_gnt),
      .st_tag_req        (st_tag_req),
      .st_tag_commit_prio(st_tag_commit_prio),
      .st_tag_set        (st_tag_set),
      .st_tag_gnt        (st_tag_gnt),
      .st_tag_rdata      (st_tag_rdata),
      .st_tag_wait       (st_tag_wait),
      .snp_tag_req       (snp_tag_req),
      .snp_tag_set       (snp_tag_set),
      .snp_tag_rdata     (snp_tag_rdata),
      .tw_req            (tw_req),
      .tw_set            (tw_set),
      .tw_way            (tw_way),
      .tw_tag            (tw_tag),
      .tw_gnt            (tw_gnt),
      .ld_bank_req       (ld_bank_req),
      .ld_bank_set       (ld_bank_set),
      .ld_bank_idx       (ld_bank_idx),
      .ld_bank_gnt       (ld_bank_gnt),
      .ld_bank_rdata     (ld_bank_rdata),
      .smb_aged          (smb_aged),
      .smb_rd_req        (smb_rd_req),
      .smb_rd_set        (smb_rd_set),
      .smb_rd_way        (smb_rd_way),
      .smb_rd_gnt        (smb_rd_gnt),
      .smb_wr_req        (smb_wr_req),
      .smb_wr_set        (smb_wr_set),
      .smb_wr_way        (smb_wr_way),
      .smb_wr_gnt        (smb_wr_gnt),
      .snp_lr_req        (snp_lr_req),
      .snp_lr_set        (snp_lr_set),
      .snp_lr_way        (snp_lr_way),
      .snp_lr_gnt        (snp_lr_gnt),
      .ev_lr_req         (ev_lr_req),
      .ev_lr_set         (ev_lr_set),
      .ev_lr_way         (ev_lr_way),
      .ev_lr_gnt         (ev_lr_gnt),
      .cc_lr_req         (cc_lr_req),
      .cc_lr_set         (cc_lr_set),
      .cc_lr_way         (cc_lr_way),
      .cc_lr_gnt         (cc_lr_gnt),
      .snp_drain_ways    (snp_drain_ways),
      .rf_req            (rf_req),
      .rf_beat           (rf_beat),
      .rf_way            (rf_way),
      .rf_gnt            (rf_gnt),
      .bank_ld_read      (bank_ld_read),
      .bank_rf_write     (bank_rf_write),
      .bank_lr_gnt       (bank_lr_gnt),
      .bank_lr_set       (bank_lr_set),
      .bank_lr_way       (bank_lr_way),
      .bank_ld_rdata     (bank_ld_rdata),
      .ld_st_set         (ld_st_set),
      .ld_st_valid       (ld_st_valid),
      .ld_st_unique      (ld_st_unique),
      .ld_st_dirty       (ld_st_dirty),
      .ld_st_r           (ld_st_r),
      .ld_st_w           (ld_st_w),
      .st_st_set         (st_st_set),
      .st_st_valid       (st_st_valid),
      .st_st_unique      (st_st_unique),
      .st_st_dirty       (st_st_dirty),
      .st_st_r           (st_st_r),
      .st_st_w           (st_st_w),
      .snp_st_set        (snp_st_set),
      .snp_st_valid      (snp_st_valid),
      .snp_st_unique     (snp_st_unique),
      .snp_st_dirty      (snp_st_dirty),
      .snp_st_r          (snp_st_r),
      .snp_st_w          (snp_st_w),
      .vic_st_set        (vic_st_set),
      .vic_st_valid      (vic_st_valid),
      .vic_st_unique     (vic_st_unique),
      .vic_st_dirty      (vic_st_dirty),
      .vic_st_r          (vic_st_r),
      .vic_st_w          (vic_st_w),
      .vic_st_plru       (vic_st_plru),
      .ld_upd_valid      (ld_upd_valid),
      .ld_upd_set        (ld_upd_set),
      .ld_upd_way        (ld_upd_way),
      .ld_upd_rset       (ld_upd_rset),
      .st_upd_valid      (st_upd_valid),
      .st_upd_set        (st_upd_set),
      .st_upd_way        (st_upd_way),
      .st_upd_wset       (st_upd_wset),
      .snp_upd_valid     (snp_upd_valid),
      .snp_upd_inv       (snp_upd_inv),
      .snp_upd_set       (snp_upd_set),
      .snp_upd_way       (snp_upd_way),
      .fill_upd_valid    (fill_upd_valid),
      .fill_upd_unique   (fill_upd_unique),
      .fill_upd_set      (fill_upd_set),
      .fill_upd_way      (fill_upd_way),
      .fill_upd_rset     (fill_upd_rset),
      .upg_upd_valid     (upg_upd_valid),
      .upg_upd_set       (upg_upd_set),
      .upg_upd_way       (upg_upd_way),
      .alloc_upd_valid   (alloc_upd_valid),
      .alloc_upd_set     (alloc_upd_set),
      .alloc_upd_way     (alloc_upd_way),
      .commit_point      (commit_point),
      .abort_point       (abort_point)
  );

  // Data banks
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      rbh_arrays_bank #(
          .SETS(SETS),
          .WAYS(WAYS)
      ) u_bank (
          .clk       (clk),
          .rst_n     (rst_n),
          .ld_read   (bank_ld_read[bank]),
          .ld_set    (ld_bank_set),
          .ld_rdata  (bank_ld_rdata[bank*WAYS*DATA_W+:WAYS*DATA_W]),
          .smb_rd_gnt(smb_rd_gnt[bank]),
          .smb_rd_set(smb_rd_set[bank*SET_W+:SET_W]),
          .smb_rd_way(smb_rd_way[bank*WAY_W+:WAY_W]),
          .smb_rdata (smb_rdata[bank*DATA_W+:DATA_W]),
          .smb_wr_gnt(smb_wr_gnt[bank]),
          .smb_wr_set(smb_wr_set[bank*SET_W+:SET_W]),
          .smb_wr_way(smb_wr_way[bank*WAY_W+:WAY_W]),
          .smb_wdata (smb_wdata[bank*DATA_W+:DATA_W]),
          .lr_gnt    (bank_lr_gnt),
          .lr_set    (bank_lr_set),
          .lr_way    (bank_lr_way),
          .line_rdata(line_rdata[bank*DATA_W+:DATA_W]),
          .rf_write  (bank_rf_write[bank]),
          .rf_set    (rf_set),
          .rf_way    (rf_way),
          .rf_wdata  (rf_wdata[(bank%BEAT_BANKS)*DATA_W+:DATA_W])
      );
    end
  endgenerate

endmodule
