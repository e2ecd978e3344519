// Ribadeo-HTM cache body
`include "rbh_defs.vh"

module rbh_cache #(
    parameter NUM_HARTS    = 1,
    parameter SETS         = `RBH_SETS_DEF,
    parameter WAYS         = `RBH_WAYS_DEF,
    parameter MSHRS        = `RBH_MSHRS_DEF,
    parameter WBUF         = `RBH_WBUF_DEF,
    parameter SIG_BITS     = `RBH_SIG_BITS_DEF,
    parameter SNP_CREDITS  = `RBH_SNP_CREDITS_DEF,
    parameter SMB_ENTRIES  = `RBH_SMB_DEF,
    parameter HOLD_ENTRIES = 8,
    parameter RFB_BEATS    = `RBH_RFB_BEATS_DEF,
    parameter RSP_CREDITS  = `RBH_RSP_CREDITS_DEF
) (
    input wire clk,
    input wire rst_n,

    // core load channel and response
    input  wire [            NUM_HARTS-1:0] s_ld_valid,
    output wire [            NUM_HARTS-1:0] s_ld_ready,
    input  wire [  NUM_HARTS*`RBH_PA_W-1:0] s_ld_addr,
    input  wire [  NUM_HARTS*`RBH_BE_W-1:0] s_ld_be,
    input  wire [NUM_HARTS*`RBH_CTAG_W-1:0] s_ld_tag,
    input  wire [            NUM_HARTS-1:0] s_ld_tx,
    input  wire [            NUM_HARTS-1:0] s_ld_uc,
    output wire [            NUM_HARTS-1:0] m_ldr_valid,
    output wire [NUM_HARTS*`RBH_CTAG_W-1:0] m_ldr_tag,
    output wire [NUM_HARTS*`RBH_DATA_W-1:0] m_ldr_data,
    output wire [            NUM_HARTS-1:0] m_ldr_err,

    // core store channel and response
    input  wire [            NUM_HARTS-1:0] s_st_valid,
    output wire [            NUM_HARTS-1:0] s_st_ready,
    input  wire [  NUM_HARTS*`RBH_PA_W-1:0] s_st_addr,
    input  wire [  NUM_HARTS*`RBH_BE_W-1:0] s_st_be,
    input  wire [NUM_HARTS*`RBH_CTAG_W-1:0] s_st_tag,
    input  wire [NUM_HARTS*`RBH_DATA_W-1:0] s_st_data,
    input  wire [            NUM_HARTS-1:0] s_st_tx,
    input  wire [            NUM_HARTS-1:0] s_st_uc,
    output wire [            NUM_HARTS-1:0] m_str_valid,
    output wire [NUM_HARTS*`RBH_CTAG_W-1:0] m_str_tag,
    output wire [            NUM_HARTS-1:0] m_str_err,

    // transaction commands, interrupts and events
    input  wire [             NUM_HARTS-1:0] s_cmd_valid,
    output wire [             NUM_HARTS-1:0] s_cmd_ready,
    input  wire [  NUM_HARTS*`RBH_CMD_W-1:0] s_cmd_op,
    input  wire [ NUM_HARTS*`RBH_CODE_W-1:0] s_cmd_code,
    input  wire [             NUM_HARTS-1:0] irq,
    output wire [             NUM_HARTS-1:0] m_evt_commit,
    output wire [             NUM_HARTS-1:0] m_evt_abort,
    output wire [NUM_HARTS*`RBH_CAUSE_W-1:0] m_evt_cause,
    output wire [ NUM_HARTS*`RBH_CODE_W-1:0] m_evt_code,
    output wire [ NUM_HARTS*`RBH_LINE_W-1:0] m_evt_addr,

    // coherence port
    output wire                      m_req_valid,
    output wire [ `RBH_REQ_OP_W-1:0] m_req_op,
    output wire [   `RBH_LINE_W-1:0] m_req_addr,
    output wire [    `RBH_TXN_W-1:0] m_req_txn,
    input  wire                      m_req_crd,
    input  wire                      s_snp_valid,
    input  wire [ `RBH_SNP_OP_W-1:0] s_snp_op,
    input  wire [   `RBH_LINE_W-1:0] s_snp_addr,
    input  wire [ `RBH_SNP_ID_W-1:0] s_snp_id,
    output wire                      s_snp_crd,
    output wire                      m_rsp_valid,
    output wire [`RBH_RSPO_OP_W-1:0] m_rsp_op,
    output wire [ `RBH_SNP_ID_W-1:0] m_rsp_id,
    output wire [     `RBH_ST_W-1:0] m_rsp_state,
    output wire                      m_rsp_data,
    input  wire                      m_rsp_crd,
    input  wire                      s_rsp_valid,
    input  wire [`RBH_RSPI_OP_W-1:0] s_rsp_op,
    input  wire [    `RBH_TXN_W-1:0] s_rsp_txn,
    output wire                      s_rsp_crd,
    output wire                      m_dat_valid,
    output wire                      m_dat_src,
    output wire [ `RBH_SNP_ID_W-1:0] m_dat_id,
    output wire                      m_dat_beat,
    output wire [   `RBH_BEAT_W-1:0] m_dat_data,
    input  wire                      m_dat_crd,
    input  wire                      s_dat_valid,
    input  wire [    `RBH_TXN_W-1:0] s_dat_txn,
    input  wire                      s_dat_beat,
    input  wire [     `RBH_ST_W-1:0] s_dat_state,
    input  wire [   `RBH_BEAT_W-1:0] s_dat_data,
    output wire                      s_dat_crd,

    // APB
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`RBH_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,
    output wire                       m_irq
);

  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam TAG_W = `RBH_LINE_W - SET_W;
  localparam MSHR_W = $clog2(MSHRS);
  localparam WBUF_W = $clog2(WBUF);
  localparam SMB_CNT_W = $clog2(SMB_ENTRIES + 1);

  // Check the sizes
  // Set, way, MSHR and signature indexes wrap at powers of two. Below four
  // write-back entries, the reservations of stores in S0 to S2 can keep a
  // victim from its two entries, and the store port counts up to three stores
  // in flight and the next one against the merge and held-store buffers.
  generate
    if (NUM_HARTS < 1 || NUM_HARTS > `RBH_HARTS_MAX) begin : g_bad_harts
      $fatal(1, "rbh_cache: NUM_HARTS must be 1 to %0d, not %0d", `RBH_HARTS_MAX, NUM_HARTS);
    end
    if (MSHRS < 2 || MSHRS > `RBH_MSHRS_MAX || (MSHRS & (MSHRS - 1)) != 0) begin : g_bad_mshrs
      $fatal(
          1, "rbh_cache: MSHRS must be a power of two from 2 to %0d, not %0d", `RBH_MSHRS_MAX, MSHRS
      );
    end
    if (WBUF < `RBH_WBUF_MIN || WBUF > `RBH_WBUF_MAX) begin : g_bad_wbuf
      $fatal(1, "rbh_cache: WBUF must be %0d to %0d, not %0d", `RBH_WBUF_MIN, `RBH_WBUF_MAX, WBUF);
    end
    if (SETS < 2 || (SETS & (SETS - 1)) != 0) begin : g_bad_sets
      $fatal(1, "rbh_cache: SETS must be a power of two from 2, not %0d", SETS);
    end
    if (WAYS < 2 || (WAYS & (WAYS - 1)) != 0) begin : g_bad_ways
      $fatal(1, "rbh_cache: WAYS must be a power of two from 2, not %0d", WAYS);
    end
    if (SIG_BITS < 4 || (SIG_BITS & (SIG_BITS - 1)) != 0) begin : g_bad_sig_bits
      $fatal(1, "rbh_cache: SIG_BITS must be a power of two from 4, not %0d", SIG_BITS);
    end
    if (SNP_CREDITS < 1 || RSP_CREDITS < 1 || RFB_BEATS < 1) begin : g_bad_credits
      $fatal(1, "rbh_cache: SNP_CREDITS, RSP_CREDITS and RFB_BEATS must be 1 or more");
    end
    if (SMB_ENTRIES < 4 || HOLD_ENTRIES < 4) begin : g_bad_store_buffers
      $fatal(
          1,
          "rbh_cache: SMB_ENTRIES and HOLD_ENTRIES must be 4 or more, not %0d and %0d",
          SMB_ENTRIES,
          HOLD_ENTRIES
      );
    end
  endgenerate

  // transaction state
  wire [             NUM_HARTS-1:0] tx_active;
  wire [             NUM_HARTS-1:0] tx_aborted;
  wire [             NUM_HARTS-1:0] commit_pending;
  wire [             NUM_HARTS-1:0] commit_point;
  wire [             NUM_HARTS-1:0] commit_early;
  wire [             NUM_HARTS-1:0] abort_point;
  wire [             NUM_HARTS-1:0] port_hold;
  wire [             NUM_HARTS-1:0] drain_hold;
  wire [             NUM_HARTS-1:0] tm_en;
  wire [                      31:0] seed0;
  wire [                      31:0] seed1;

  // abort detections and busy flags
  wire [             NUM_HARTS-1:0] ld_uc_det;
  wire [           `RBH_LINE_W-1:0] ld_uc_line;
  wire [             NUM_HARTS-1:0] ld_xhart_det;
  wire [           `RBH_LINE_W-1:0] ld_xhart_line;
  wire [             NUM_HARTS-1:0] st_uc_det;
  wire [           `RBH_LINE_W-1:0] st_uc_line;
  wire [             NUM_HARTS-1:0] st_xhart_det;
  wire [           `RBH_LINE_W-1:0] st_xhart_line;
  wire [             NUM_HARTS-1:0] cap_det;
  wire [           `RBH_LINE_W-1:0] cap_line;
  wire [             NUM_HARTS-1:0] conf_det;
  wire [           `RBH_LINE_W-1:0] conf_line;
  wire [             NUM_HARTS-1:0] st_tx_busy;
  wire [             NUM_HARTS-1:0] st_late_only;
  wire [             NUM_HARTS-1:0] st_late_now;
  wire [             NUM_HARTS-1:0] mshr_tx_busy;

  // tag copies
  wire                              ld_tag_req;
  wire                              ld_tag_fresh;
  wire                              ld_tag_woken;
  wire [                 SET_W-1:0] ld_tag_set;
  wire [             NUM_HARTS-1:0] ld_tag_hart_oh;
  wire [            `RBH_DWA_W-1:0] ld_tag_dwa;
  wire                              ld_tag_gnt;
  wire [            WAYS*TAG_W-1:0] ld_tag_rdata;
  wire                              vt_req;
  wire [                 SET_W-1:0] vt_set;
  wire                              vt_gnt;
  wire                              st_tag_req;
  wire                              st_tag_commit_prio;
  wire [                 SET_W-1:0] st_tag_set;
  wire                              st_tag_gnt;
  wire [            WAYS*TAG_W-1:0] st_tag_rdata;
  wire                              st_tag_wait;
  wire                              snp_tag_req;
  wire [                 SET_W-1:0] snp_tag_set;
  wire [            WAYS*TAG_W-1:0] snp_tag_rdata;
  wire [                       2:0] tw_req;
  wire [                 SET_W-1:0] tw_set;
  wire [                 WAY_W-1:0] tw_way;
  wire [                 TAG_W-1:0] tw_tag;
  wire [                       2:0] tw_gnt;

  // data banks
  wire                              ld_bank_req;
  wire [                 SET_W-1:0] ld_bank_set;
  wire [         `RBH_DW_IDX_W-1:0] ld_bank_idx;
  wire                              ld_bank_gnt;
  wire [      WAYS*`RBH_DATA_W-1:0] ld_bank_rdata;
  wire [            `RBH_BANKS-1:0] smb_aged;
  wire [            `RBH_BANKS-1:0] smb_rd_req;
  wire [      `RBH_BANKS*SET_W-1:0] smb_rd_set;
  wire [      `RBH_BANKS*WAY_W-1:0] smb_rd_way;
  wire [            `RBH_BANKS-1:0] smb_rd_gnt;
  wire [`RBH_BANKS*`RBH_DATA_W-1:0] smb_rdata;
  wire [            `RBH_BANKS-1:0] smb_wr_req;
  wire [      `RBH_BANKS*SET_W-1:0] smb_wr_set;
  wire [      `RBH_BANKS*WAY_W-1:0] smb_wr_way;
  wire [`RBH_BANKS*`RBH_DATA_W-1:0] smb_wdata;
  wire [            `RBH_BANKS-1:0] smb_wr_gnt;
  wire                              smb_fill_valid;
  wire [                 SET_W-1:0] smb_fill_set;
  wire [                 WAY_W-1:0] smb_fill_way;
  wire [         `RBH_DW_IDX_W-1:0] smb_fill_dw;
  wire [             `RBH_BE_W-1:0] smb_fill_be;
  wire [           `RBH_DATA_W-1:0] smb_fill_data;
  wire [           `RBH_HART_W-1:0] smb_fill_hart;
  wire                              smb_fill_tx;
  wire                              smb_fill_wset;
  wire                              smb_fill_hold;
  wire [             SMB_CNT_W-1:0] smb_used;
  wire [                 SET_W-1:0] smb_cc_set;
  wire [                 WAY_W-1:0] smb_cc_way;
  wire                              smb_cc_valid;
  wire                              smb_cc_busy;
  wire                              smb_cc_pop;
  wire [                 SET_W-1:0] smb_cc_pop_set;
  wire [                 WAY_W-1:0] smb_cc_pop_way;
  wire                              snp_lr_req;
  wire [                 SET_W-1:0] snp_lr_set;
  wire [                 WAY_W-1:0] snp_lr_way;
  wire                              snp_lr_gnt;
  wire                              ev_lr_req;
  wire [                 SET_W-1:0] ev_lr_set;
  wire [                 WAY_W-1:0] ev_lr_way;
  wire                              ev_lr_gnt;
  wire                              cc_lr_req;
  wire [                 SET_W-1:0] cc_lr_set;
  wire [                 WAY_W-1:0] cc_lr_way;
  wire                              cc_lr_gnt;
  wire [        `RBH_LINE_BITS-1:0] line_rdata;
  wire                              snp_lr_held;
  wire [  `RBH_BANKS*`RBH_BE_W-1:0] line_fwd_mask;
  wire [`RBH_BANKS*`RBH_DATA_W-1:0] line_fwd_data;
  wire [  `RBH_BANKS*`RBH_BE_W-1:0] copy_fwd_mask;
  wire [`RBH_BANKS*`RBH_DATA_W-1:0] copy_fwd_data;
  wire [        `RBH_LINE_BITS-1:0] snp_line_rdata;
  wire [        `RBH_LINE_BITS-1:0] wb_line_rdata;
  wire                              rf_req;
  wire                              rf_beat;
  wire [                 SET_W-1:0] rf_set;
  wire [                 WAY_W-1:0] rf_way;
  wire [           `RBH_BEAT_W-1:0] rf_wdata;
  wire                              rf_gnt;

  // line state reads
  wire [                 SET_W-1:0] ld_st_set;
  wire [                  WAYS-1:0] ld_st_valid;
  // The load pipe reads only valid and W of its set.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                  WAYS-1:0] ld_st_unique;
  wire [                  WAYS-1:0] ld_st_dirty;
  wire [        NUM_HARTS*WAYS-1:0] ld_st_r;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        NUM_HARTS*WAYS-1:0] ld_st_w;
  wire [                 SET_W-1:0] st_st_set;
  wire [                  WAYS-1:0] st_st_valid;
  wire [                  WAYS-1:0] st_st_unique;
  wire [                  WAYS-1:0] st_st_dirty;
  wire [        NUM_HARTS*WAYS-1:0] st_st_r;
  wire [        NUM_HARTS*WAYS-1:0] st_st_w;
  wire [                 SET_W-1:0] snp_st_set;
  wire [                  WAYS-1:0] snp_st_valid;
  wire [                  WAYS-1:0] snp_st_unique;
  wire [                  WAYS-1:0] snp_st_dirty;
  wire [        NUM_HARTS*WAYS-1:0] snp_st_r;
  wire [        NUM_HARTS*WAYS-1:0] snp_st_w;
  wire [                 SET_W-1:0] vic_set;
  wire [                  WAYS-1:0] vic_st_valid;
  wire [                  WAYS-1:0] vic_st_unique;
  wire [                  WAYS-1:0] vic_st_dirty;
  wire [        NUM_HARTS*WAYS-1:0] vic_st_r;
  wire [        NUM_HARTS*WAYS-1:0] vic_st_w;
  wire [                  WAYS-2:0] vic_st_plru;

  // line state updates
  wire                              ld_upd_valid;
  wire [                 SET_W-1:0] ld_upd_set;
  wire [                 WAY_W-1:0] ld_upd_way;
  wire [             NUM_HARTS-1:0] ld_upd_rset;
  wire                              st_upd_valid;
  wire [                 SET_W-1:0] st_upd_set;
  wire [                 WAY_W-1:0] st_upd_way;
  wire [             NUM_HARTS-1:0] st_upd_wset;
  wire                              snp_upd_valid;
  wire                              snp_upd_inv;
  wire [                 SET_W-1:0] snp_upd_set;
  wire [                 WAY_W-1:0] snp_upd_way;
  wire                              fill_upd_valid;
  wire                              fill_upd_unique;
  wire [                 SET_W-1:0] fill_upd_set;
  wire [                 WAY_W-1:0] fill_upd_way;
  wire [             NUM_HARTS-1:0] fill_upd_rset;
  wire                              upg_upd_valid;
  wire [                 SET_W-1:0] upg_upd_set;
  wire [                 WAY_W-1:0] upg_upd_way;
  wire                              alloc_upd_valid;
  wire [                 SET_W-1:0] alloc_upd_set;
  wire [                 WAY_W-1:0] alloc_upd_way;

  // victim choice
  wire [                  WAYS-1:0] vic_excl;
  wire [                  WAYS-1:0] cc_lock_mask;
  wire [                  WAYS-1:0] snp_lock_mask;
  wire                              vic_found;
  wire [                 WAY_W-1:0] vic_way;
  wire [             `RBH_VK_W-1:0] vic_kind;
  wire [             NUM_HARTS-1:0] vic_sig_insert;
  wire                              vic_capacity;
  wire [             NUM_HARTS-1:0] vic_capacity_harts;

  // load and store pipe cross checks
  wire                              ldchk_valid;
  wire                              ldchk_fresh;
  wire                              ldchk_late;
  wire [           `RBH_HART_W-1:0] ldchk_hart;
  wire [            `RBH_DWA_W-1:0] ldchk_dwa;
  wire [             `RBH_BE_W-1:0] ldchk_be;
  wire [          HOLD_ENTRIES-1:0] ldchk_hold;
  wire                              ldchk_same_dw;
  wire                              ldchk_hit;
  wire [            `RBH_DWA_W-1:0] stchk_dwa;
  wire [          HOLD_ENTRIES-1:0] hold_live;
  wire [          HOLD_ENTRIES-1:0] hold_push_slot;
  wire [          HOLD_ENTRIES-1:0] hold_pop_slot;
  wire                              stblk_valid;
  wire [           `RBH_HART_W-1:0] stblk_hart;
  wire [            `RBH_DWA_W-1:0] stblk_dwa;
  wire [             `RBH_BE_W-1:0] stblk_be;
  wire [          HOLD_ENTRIES-1:0] stblk_slot;
  wire                              stblk_direct;
  wire [             NUM_HARTS-1:0] ld_accept = s_ld_valid & s_ld_ready;
  wire                              stblk_hit;
  wire                              fwd_valid;
  wire [                 SET_W-1:0] fwd_set;
  wire [         `RBH_DW_IDX_W-1:0] fwd_dw;
  wire [                  WAYS-1:0] fwd_way_oh;
  wire [             `RBH_BE_W-1:0] fwd_mask;
  wire [           `RBH_DATA_W-1:0] fwd_data;
  wire [             `RBH_BE_W-1:0] smb_fwd_mask;
  wire [           `RBH_DATA_W-1:0] smb_fwd_data;
  wire                              l2_hit_valid;
  wire [                 SET_W-1:0] l2_hit_set;
  wire [                 WAY_W-1:0] l2_hit_way;
  // The L2 hit is matched by set and way, its line address serves assertions.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           `RBH_LINE_W-1:0] l2_hit_line;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                              l2_hit_tx;
  wire [           `RBH_HART_W-1:0] l2_hit_hart;

  // snoop P2 broadcast and drains
  wire                              p2_hit_valid;
  wire                              p2_hit_inv;
  wire [                 SET_W-1:0] p2_hit_set;
  wire [                 WAY_W-1:0] p2_hit_way;
  wire [           SNP_CREDITS-1:0] snp_drain_valid;
  wire [     SNP_CREDITS*SET_W-1:0] snp_drain_set;
  wire [     SNP_CREDITS*WAY_W-1:0] snp_drain_way;
  wire [           SNP_CREDITS-1:0] snp_drain_busy;
  wire [           SNP_CREDITS-1:0] snp_drain_copy;
  wire [           SNP_CREDITS-1:0] snp_copy_present;
  wire [           SNP_CREDITS-1:0] snp_copy_read;
  wire [           SNP_CREDITS-1:0] snp_copy_by_id;
  wire [    SNP_CREDITS*WBUF_W-1:0] snp_copy_id;
  wire [     SNP_CREDITS*SET_W-1:0] snp_copy_set;
  wire [     SNP_CREDITS*WAY_W-1:0] snp_copy_way;
  wire [                  WAYS-1:0] snp_drain_ways;
  wire                              ev_drain_valid;
  wire [                 SET_W-1:0] ev_drain_set;
  wire [                 WAY_W-1:0] ev_drain_way;
  wire                              ev_drain_busy;

  // write-back buffer
  wire                              wb_rsv_req;
  wire                              wb_rsv_ok;
  wire                              wb_rsv_room;
  wire                              wb_rsv_rel;
  wire                              cc_alloc_valid;
  wire [           `RBH_LINE_W-1:0] cc_alloc_line;
  wire [           `RBH_HART_W-1:0] cc_alloc_hart;
  wire [                WBUF_W-1:0] cc_alloc_id;
  wire                              cc_cap_valid;
  wire [                WBUF_W-1:0] cc_cap_id;
  wire                              wbe_valid;
  wire [             `RBH_VK_W-1:0] wbe_kind;
  wire [           `RBH_LINE_W-1:0] wbe_line;
  wire                              wbe_ready;
  wire [                WBUF_W-1:0] wbe_id;
  wire                              wbe_cap_valid;
  wire [                WBUF_W-1:0] wbe_cap_id;
  wire [           `RBH_LINE_W-1:0] wbq_line;
  wire                              wbq_hit;
  wire [           `RBH_LINE_W-1:0] wsq_line;
  wire                              wsq_hit;
  wire [                WBUF_W-1:0] wsq_id;
  wire                              wsq_has_data;
  wire                              wsq_clean_copy;
  wire [                WBUF_W-1:0] wsr_id;
  wire                              wsr_ready;
  wire [        `RBH_LINE_BITS-1:0] wsr_data;

  // MSHR park requests and wake-ups
  wire                              ldm_valid;
  wire                              ldm_miss;
  wire [           `RBH_LINE_W-1:0] ldm_line;
  wire [            `RBH_ACC_W-1:0] ldm_acc;
  wire                              ldm_match;
  wire                              ldm_park;
  wire                              stm_valid;
  wire                              stm_miss;
  wire                              stm_shared;
  wire [                 WAY_W-1:0] stm_way;
  wire [           `RBH_LINE_W-1:0] stm_line;
  wire [            `RBH_ACC_W-1:0] stm_acc;
  wire                              stm_match;
  wire                              stm_park;
  wire [                 MSHRS-1:0] stm_match_oh;
  wire [                 MSHRS-1:0] st_room;
  wire                              st_free;
  wire                              wkl_valid;
  wire [           `RBH_LINE_W-1:0] wkl_line;
  wire [            `RBH_ACC_W-1:0] wkl_acc;
  wire [                MSHR_W-1:0] wkl_id;
  wire [                       2:0] wkl_slot;
  wire                              wklf_valid;
  wire [                MSHR_W-1:0] wklf_id;
  wire [                       2:0] wklf_slot;
  wire                              wklf_ok;
  wire [        `RBH_WKF_WHY_W-1:0] wklf_why;
  wire                              wks_valid;
  wire                              wks_ready;
  wire [           `RBH_LINE_W-1:0] wks_line;
  wire [            `RBH_ACC_W-1:0] wks_acc;
  wire [                MSHR_W-1:0] wks_id;
  wire [                       2:0] wks_slot;
  wire                              wksf_valid;
  wire [                MSHR_W-1:0] wksf_id;
  wire [                       2:0] wksf_slot;
  wire                              wksf_ok;
  wire [        `RBH_WKF_WHY_W-1:0] wksf_why;

  // signatures
  wire [             NUM_HARTS-1:0] sig_ins_valid;
  wire [           `RBH_LINE_W-1:0] sig_ins_line;
  wire                              sfq_valid;
  wire [           `RBH_LINE_W-1:0] sfq_line;
  wire [             NUM_HARTS-1:0] sfq_hit;
  wire                              ssq_valid;
  wire [           `RBH_LINE_W-1:0] ssq_line;
  wire [             NUM_HARTS-1:0] ssq_hit;
  wire                              stq_valid;
  wire [           `RBH_LINE_W-1:0] stq_line;
  wire [             NUM_HARTS-1:0] stq_hit;

  // MSHR and snoop cross checks
  wire [           `RBH_LINE_W-1:0] snq_line;
  wire                              snq_hit;
  wire [                MSHR_W-1:0] snq_id;
  wire                              snq_upg_pending;
  wire                              snq_data_recv;
  wire                              snl_valid;
  wire [                MSHR_W-1:0] snl_id;

  // coherence engine internal channels
  wire                              mreq_valid;
  wire                              mreq_ready;
  wire [         `RBH_REQ_OP_W-1:0] mreq_op;
  wire [           `RBH_LINE_W-1:0] mreq_line;
  wire [                MSHR_W-1:0] mreq_id;
  wire                              mack_valid;
  wire                              mack_ready;
  wire [                MSHR_W-1:0] mack_id;
  wire                              grant_valid;
  wire [                MSHR_W-1:0] grant_id;
  wire                              rfd_valid;
  wire [                MSHR_W-1:0] rfd_id;
  wire                              rfd_beat;
  wire [             `RBH_ST_W-1:0] rfd_state;
  wire [           `RBH_BEAT_W-1:0] rfd_data;
  wire                              rfd_release;
  wire [                 MSHRS-1:0] exp_grant;
  wire [                 MSHRS-1:0] exp_data;
  wire                              wreq_valid;
  wire                              wreq_ready;
  wire [         `RBH_REQ_OP_W-1:0] wreq_op;
  wire [           `RBH_LINE_W-1:0] wreq_line;
  wire [                WBUF_W-1:0] wreq_id;
  wire                              wreq_hold;
  wire                              wdat_valid;
  wire                              wdat_ready;
  wire [                WBUF_W-1:0] wdat_id;
  wire                              wdat_beat;
  wire [           `RBH_BEAT_W-1:0] wdat_data;
  wire                              wack_valid;
  wire [                WBUF_W-1:0] wack_id;
  wire                              wack_evict;
  wire [                  WBUF-1:0] exp_ack;
  wire [                  WBUF-1:0] exp_evict_ack;
  wire                              sin_valid;
  wire [         `RBH_SNP_OP_W-1:0] sin_op;
  wire [           `RBH_LINE_W-1:0] sin_line;
  wire [         `RBH_SNP_ID_W-1:0] sin_id;
  wire                              slot_release;
  wire                              srsp_valid;
  wire                              srsp_ready;
  wire [         `RBH_SNP_ID_W-1:0] srsp_id;
  wire [             `RBH_ST_W-1:0] srsp_state;
  wire                              srsp_data;
  wire                              sdat_valid;
  wire                              sdat_ready;
  wire [         `RBH_SNP_ID_W-1:0] sdat_id;
  wire                              sdat_beat;
  wire [           `RBH_BEAT_W-1:0] sdat_data;
  wire [                       1:0] coh_proto_err;
  wire                              snp_proto_err;

  // storage
  rbh_arrays #(
      .NUM_HARTS(NUM_HARTS),
      .SETS     (SETS),
      .WAYS     (WAYS)
  ) u_arrays (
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
      .smb_rdata         (smb_rdata),
      .smb_wr_req        (smb_wr_req),
      .smb_wr_set        (smb_wr_set),
      .smb_wr_way        (smb_wr_way),
      .smb_wdata         (smb_wdata),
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
      .line_rdata        (line_rdata),
      .snp_drain_ways    (snp_drain_ways),
      .rf_req            (rf_req),
      .rf_beat           (rf_beat),
      .rf_set            (rf_set),
      .rf_way            (rf_way),
      .rf_wdata          (rf_wdata),
      .rf_gnt            (rf_gnt),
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
      .vic_st_set        (vic_set),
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

  // victim choice
  rbh_victim #(
      .NUM_HARTS(NUM_HARTS),
      .WAYS     (WAYS)
  ) u_victim (
      .line_valid    (vic_st_valid),
      .line_unique   (vic_st_unique),
      .line_dirty    (vic_st_dirty),
      .rbits         (vic_st_r),
      .wbits         (vic_st_w),
      .plru          (vic_st_plru),
      .excl          (vic_excl),
      .found         (vic_found),
      .way           (vic_way),
      .kind          (vic_kind),
      .sig_insert    (vic_sig_insert),
      .capacity      (vic_capacity),
      .capacity_harts(vic_capacity_harts)
  );

  // load pipe
  rbh_ldpipe #(
      .NUM_HARTS(NUM_HARTS),
      .SETS     (SETS),
      .WAYS     (WAYS),
      .MSHRS    (MSHRS),
      .HOLD_W   (HOLD_ENTRIES)
  ) u_ldpipe (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_ld_valid    (s_ld_valid),
      .s_ld_ready    (s_ld_ready),
      .s_ld_addr     (s_ld_addr),
      .s_ld_be       (s_ld_be),
      .s_ld_tag      (s_ld_tag),
      .s_ld_tx       (s_ld_tx),
      .s_ld_uc       (s_ld_uc),
      .m_ldr_valid   (m_ldr_valid),
      .m_ldr_tag     (m_ldr_tag),
      .m_ldr_data    (m_ldr_data),
      .m_ldr_err     (m_ldr_err),
      .tx_active     (tx_active),
      .tx_aborted    (tx_aborted),
      .port_hold     (port_hold | drain_hold),
      .abort_point   (abort_point),
      .uc_det        (ld_uc_det),
      .uc_line       (ld_uc_line),
      .xhart_det     (ld_xhart_det),
      .xhart_line    (ld_xhart_line),
      .ld_tag_req    (ld_tag_req),
      .ld_tag_fresh  (ld_tag_fresh),
      .ld_tag_woken  (ld_tag_woken),
      .ld_tag_set    (ld_tag_set),
      .ld_tag_hart_oh(ld_tag_hart_oh),
      .ld_tag_dwa    (ld_tag_dwa),
      .ld_tag_gnt    (ld_tag_gnt),
      .ld_tag_rdata  (ld_tag_rdata),
      .ld_bank_req   (ld_bank_req),
      .ld_bank_set   (ld_bank_set),
      .ld_bank_idx   (ld_bank_idx),
      .ld_bank_gnt   (ld_bank_gnt),
      .ld_bank_rdata (ld_bank_rdata),
      .ld_st_set     (ld_st_set),
      .ld_st_valid   (ld_st_valid),
      .ld_st_w       (ld_st_w),
      .ld_upd_valid  (ld_upd_valid),
      .ld_upd_set    (ld_upd_set),
      .ld_upd_way    (ld_upd_way),
      .ld_upd_rset   (ld_upd_rset),
      .ldchk_valid   (ldchk_valid),
      .ldchk_fresh   (ldchk_fresh),
      .ldchk_late    (ldchk_late),
      .ldchk_hart    (ldchk_hart),
      .ldchk_dwa     (ldchk_dwa),
      .ldchk_be      (ldchk_be),
      .ldchk_hold    (ldchk_hold),
      .ldchk_same_dw (ldchk_same_dw),
      .ldchk_hit     (ldchk_hit),
      .stchk_dwa     (stchk_dwa),
      .hold_live     (hold_live),
      .hold_push     (hold_push_slot),
      .hold_pop      (hold_pop_slot),
      .fwd_valid     (fwd_valid),
      .fwd_set       (fwd_set),
      .fwd_dw        (fwd_dw),
      .fwd_way_oh    (fwd_way_oh),
      .fwd_mask      (fwd_mask),
      .fwd_data      (fwd_data),
      .l2_hit_valid  (l2_hit_valid),
      .l2_hit_set    (l2_hit_set),
      .l2_hit_way    (l2_hit_way),
      .l2_hit_line   (l2_hit_line),
      .l2_hit_tx     (l2_hit_tx),
      .l2_hit_hart   (l2_hit_hart),
      .ldm_valid     (ldm_valid),
      .ldm_miss      (ldm_miss),
      .ldm_line      (ldm_line),
      .ldm_acc       (ldm_acc),
      .ldm_match     (ldm_match),
      .ldm_park      (ldm_park),
      .wk_valid      (wkl_valid),
      .wk_line       (wkl_line),
      .wk_acc        (wkl_acc),
      .wk_id         (wkl_id),
      .wk_slot       (wkl_slot),
      .wkf_valid     (wklf_valid),
      .wkf_id        (wklf_id),
      .wkf_slot      (wklf_slot),
      .wkf_ok        (wklf_ok),
      .wkf_why       (wklf_why),
      .stblk_valid   (stblk_valid),
      .stblk_hart    (stblk_hart),
      .stblk_dwa     (stblk_dwa),
      .stblk_be      (stblk_be),
      .stblk_slot    (stblk_slot),
      .stblk_direct  (stblk_direct),
      .stblk_hit     (stblk_hit)
  );

  // Mark a load refused its tag or bank port in L1
  wire ld_refuse = ld_tag_req && !(ld_tag_gnt && ld_bank_gnt);

  // store pipe
  rbh_stpipe #(
      .NUM_HARTS   (NUM_HARTS),
      .SETS        (SETS),
      .WAYS        (WAYS),
      .MSHRS       (MSHRS),
      .WBUF        (WBUF),
      .SMB_ENTRIES (SMB_ENTRIES),
      .HOLD_ENTRIES(HOLD_ENTRIES),
      .SNP_SLOTS   (SNP_CREDITS)
  ) u_stpipe (
      .clk               (clk),
      .rst_n             (rst_n),
      .ld_accept         (ld_accept),
      .ld_addr           (s_ld_addr),
      .ld_refuse         (ld_refuse),
      .ld_refuse_hart_oh (ld_tag_hart_oh),
      .ld_refuse_dwa     (ld_tag_dwa),
      .ld_resp           (m_ldr_valid),
      .s_st_valid        (s_st_valid),
      .s_st_ready        (s_st_ready),
      .s_st_addr         (s_st_addr),
      .s_st_be           (s_st_be),
      .s_st_tag          (s_st_tag),
      .s_st_data         (s_st_data),
      .s_st_tx           (s_st_tx),
      .s_st_uc           (s_st_uc),
      .m_str_valid       (m_str_valid),
      .m_str_tag         (m_str_tag),
      .m_str_err         (m_str_err),
      .tx_active         (tx_active),
      .tx_aborted        (tx_aborted),
      .port_hold         (port_hold),
      .drain_hold        (drain_hold),
      .commit_pending    (commit_pending),
      .commit_early      (commit_early),
      .abort_point       (abort_point),
      .st_tx_busy        (st_tx_busy),
      .st_late_only      (st_late_only),
      .st_late_now       (st_late_now),
      .uc_det            (st_uc_det),
      .uc_line           (st_uc_line),
      .xhart_det         (st_xhart_det),
      .xhart_line        (st_xhart_line),
      .st_tag_req        (st_tag_req),
      .st_tag_commit_prio(st_tag_commit_prio),
      .st_tag_set        (st_tag_set),
      .st_tag_gnt        (st_tag_gnt),
      .st_tag_rdata      (st_tag_rdata),
      .st_tag_wait       (st_tag_wait),
      .st_st_set         (st_st_set),
      .st_st_valid       (st_st_valid),
      .st_st_unique      (st_st_unique),
      .st_st_dirty       (st_st_dirty),
      .st_st_r           (st_st_r),
      .st_st_w           (st_st_w),
      .st_upd_valid      (st_upd_valid),
      .st_upd_set        (st_upd_set),
      .st_upd_way        (st_upd_way),
      .st_upd_wset       (st_upd_wset),
      .smb_fill_valid    (smb_fill_valid),
      .smb_fill_set      (smb_fill_set),
      .smb_fill_way      (smb_fill_way),
      .smb_fill_dw       (smb_fill_dw),
      .smb_fill_be       (smb_fill_be),
      .smb_fill_data     (smb_fill_data),
      .smb_fill_hart     (smb_fill_hart),
      .smb_fill_tx       (smb_fill_tx),
      .smb_fill_wset     (smb_fill_wset),
      .smb_fill_hold     (smb_fill_hold),
      .smb_used          (smb_used),
      .smb_cc_set        (smb_cc_set),
      .smb_cc_way        (smb_cc_way),
      .smb_cc_valid      (smb_cc_valid),
      .smb_cc_busy       (smb_cc_busy),
      .smb_cc_pop        (smb_cc_pop),
      .smb_cc_pop_set    (smb_cc_pop_set),
      .smb_cc_pop_way    (smb_cc_pop_way),
      .cc_lr_req         (cc_lr_req),
      .cc_lr_set         (cc_lr_set),
      .cc_lr_way         (cc_lr_way),
      .cc_lr_gnt         (cc_lr_gnt),
      .ldchk_valid       (ldchk_valid),
      .ldchk_fresh       (ldchk_fresh),
      .ldchk_late        (ldchk_late),
      .ldchk_hart        (ldchk_hart),
      .ldchk_dwa         (ldchk_dwa),
      .ldchk_be          (ldchk_be),
      .ldchk_hold        (ldchk_hold),
      .ldchk_same_dw     (ldchk_same_dw),
      .ldchk_hit         (ldchk_hit),
      .stchk_dwa         (stchk_dwa),
      .hold_live         (hold_live),
      .hold_push_slot    (hold_push_slot),
      .hold_pop_slot     (hold_pop_slot),
      .stblk_valid       (stblk_valid),
      .stblk_hart        (stblk_hart),
      .stblk_dwa         (stblk_dwa),
      .stblk_be          (stblk_be),
      .stblk_slot        (stblk_slot),
      .stblk_direct      (stblk_direct),
      .stblk_hit         (stblk_hit),
      .smb_fwd_mask      (smb_fwd_mask),
      .smb_fwd_data      (smb_fwd_data),
      .fwd_mask          (fwd_mask),
      .fwd_data          (fwd_data),
      .l2_hit_valid      (l2_hit_valid),
      .l2_hit_set        (l2_hit_set),
      .l2_hit_way        (l2_hit_way),
      .l2_hit_tx         (l2_hit_tx),
      .l2_hit_hart       (l2_hit_hart),
      .snp_p2_hit        (p2_hit_valid),
      .snp_p2_inv        (p2_hit_inv),
      .snp_p2_set        (p2_hit_set),
      .snp_p2_way        (p2_hit_way),
      .snp_slot_set      (snp_drain_set),
      .snp_slot_way      (snp_drain_way),
      .snp_slot_by_id    (snp_copy_by_id),
      .snp_slot_id       (snp_copy_id),
      .snp_copy_present  (snp_copy_present),
      .snp_copy_set      (snp_copy_set),
      .snp_copy_way      (snp_copy_way),
      .snp_copy_read     (snp_copy_read),
      .vic_set           (vic_set),
      .cc_lock_mask      (cc_lock_mask),
      .wb_rsv_req        (wb_rsv_req),
      .wb_rsv_ok         (wb_rsv_ok),
      .wb_rsv_room       (wb_rsv_room),
      .wb_rsv_rel        (wb_rsv_rel),
      .cc_alloc_valid    (cc_alloc_valid),
      .cc_alloc_line     (cc_alloc_line),
      .cc_alloc_hart     (cc_alloc_hart),
      .cc_alloc_id       (cc_alloc_id),
      .cc_cap_valid      (cc_cap_valid),
      .cc_cap_id         (cc_cap_id),
      .stm_valid         (stm_valid),
      .stm_miss          (stm_miss),
      .stm_shared        (stm_shared),
      .stm_way           (stm_way),
      .stm_line          (stm_line),
      .stm_acc           (stm_acc),
      .stm_match         (stm_match),
      .stm_park          (stm_park),
      .stm_match_oh      (stm_match_oh),
      .mshr_room         (st_room),
      .mshr_free         (st_free),
      .wk_valid          (wks_valid),
      .wk_ready          (wks_ready),
      .wk_line           (wks_line),
      .wk_acc            (wks_acc),
      .wk_id             (wks_id),
      .wk_slot           (wks_slot),
      .wkf_valid         (wksf_valid),
      .wkf_id            (wksf_id),
      .wkf_slot          (wksf_slot),
      .wkf_ok            (wksf_ok),
      .wkf_why           (wksf_why),
      .stq_valid         (stq_valid),
      .stq_line          (stq_line),
      .stq_hit           (stq_hit)
  );

  // store merge buffer
  rbh_st_smb #(
      .NUM_HARTS(NUM_HARTS),
      .WAYS     (WAYS),
      .SET_W    (SET_W),
      .WAY_W    (WAY_W),
      .ENTRIES  (SMB_ENTRIES),
      .SNP_SLOTS(SNP_CREDITS)
  ) u_smb (
      .clk            (clk),
      .rst_n          (rst_n),
      .fill_valid     (smb_fill_valid),
      .fill_set       (smb_fill_set),
      .fill_way       (smb_fill_way),
      .fill_dw        (smb_fill_dw),
      .fill_be        (smb_fill_be),
      .fill_data      (smb_fill_data),
      .fill_hart      (smb_fill_hart),
      .fill_tx        (smb_fill_tx),
      .fill_wset      (smb_fill_wset),
      .fill_hold      (smb_fill_hold),
      .used_count     (smb_used),
      .smb_aged       (smb_aged),
      .smb_rd_req     (smb_rd_req),
      .smb_rd_set     (smb_rd_set),
      .smb_rd_way     (smb_rd_way),
      .smb_rd_gnt     (smb_rd_gnt),
      .smb_rdata      (smb_rdata),
      .smb_wr_req     (smb_wr_req),
      .smb_wr_set     (smb_wr_set),
      .smb_wr_way     (smb_wr_way),
      .smb_wdata      (smb_wdata),
      .smb_wr_gnt     (smb_wr_gnt),
      .fwd_valid      (fwd_valid),
      .fwd_set        (fwd_set),
      .fwd_dw         (fwd_dw),
      .fwd_way_oh     (fwd_way_oh),
      .fwd_hart       (ldchk_hart),
      .fwd_mask       (smb_fwd_mask),
      .fwd_data       (smb_fwd_data),
      .snp_drain_valid(snp_drain_valid),
      .snp_drain_set  (snp_drain_set),
      .snp_drain_way  (snp_drain_way),
      .snp_drain_busy (snp_drain_busy),
      .snp_drain_copy (snp_drain_copy),
      .ev_drain_valid (ev_drain_valid),
      .ev_drain_set   (ev_drain_set),
      .ev_drain_way   (ev_drain_way),
      .ev_drain_busy  (ev_drain_busy),
      .snp_lr_valid   (snp_lr_req),
      .snp_lr_set     (snp_lr_set),
      .snp_lr_way     (snp_lr_way),
      .snp_lr_held    (snp_lr_held),
      .line_fwd_mask  (line_fwd_mask),
      .line_fwd_data  (line_fwd_data),
      .copy_fwd_mask  (copy_fwd_mask),
      .copy_fwd_data  (copy_fwd_data),
      .cc_valid       (smb_cc_valid),
      .cc_set         (smb_cc_set),
      .cc_way         (smb_cc_way),
      .cc_busy        (smb_cc_busy),
      .hold_clr_valid (smb_cc_pop),
      .hold_clr_set   (smb_cc_pop_set),
      .hold_clr_way   (smb_cc_pop_way),
      .commit_point   (commit_point),
      .abort_point    (abort_point)
  );

  // miss handling
  rbh_mshr #(
      .NUM_HARTS(NUM_HARTS),
      .SETS     (SETS),
      .WAYS     (WAYS),
      .MSHRS    (MSHRS),
      .WBUF     (WBUF),
      .RFB_BEATS(RFB_BEATS)
  ) u_mshr (
      .clk               (clk),
      .rst_n             (rst_n),
      .ldm_valid         (ldm_valid),
      .ldm_miss          (ldm_miss),
      .ldm_line          (ldm_line),
      .ldm_acc           (ldm_acc),
      .ldm_match         (ldm_match),
      .ldm_park          (ldm_park),
      .stm_valid         (stm_valid),
      .stm_miss          (stm_miss),
      .stm_shared        (stm_shared),
      .stm_way           (stm_way),
      .stm_line          (stm_line),
      .stm_acc           (stm_acc),
      .stm_match         (stm_match),
      .stm_park          (stm_park),
      .stm_match_oh      (stm_match_oh),
      .st_room           (st_room),
      .st_free           (st_free),
      .ld_l1_valid       (ld_tag_req),
      .ld_l1_fresh       (ld_tag_fresh),
      .ld_l1_woken       (ld_tag_woken),
      .st_s2_valid       (stblk_valid),
      .snp_p1_valid      (ssq_valid),
      .snp_p1_line       (ssq_line),
      .vic_set           (vic_set),
      .vic_excl          (vic_excl),
      .cc_lock_mask      (cc_lock_mask | snp_lock_mask),
      .vt_req            (vt_req),
      .vt_set            (vt_set),
      .vt_gnt            (vt_gnt),
      .vic_tags          (ld_tag_rdata),
      .vic_found         (vic_found),
      .vic_way           (vic_way),
      .vic_kind          (vic_kind),
      .vic_sig_insert    (vic_sig_insert),
      .vic_capacity      (vic_capacity),
      .vic_capacity_harts(vic_capacity_harts),
      .alloc_upd_valid   (alloc_upd_valid),
      .alloc_upd_set     (alloc_upd_set),
      .alloc_upd_way     (alloc_upd_way),
      .ev_drain_valid    (ev_drain_valid),
      .ev_drain_set      (ev_drain_set),
      .ev_drain_way      (ev_drain_way),
      .ev_drain_busy     (ev_drain_busy),
      .ev_lr_req         (ev_lr_req),
      .ev_lr_set         (ev_lr_set),
      .ev_lr_way         (ev_lr_way),
      .ev_lr_gnt         (ev_lr_gnt),
      .tw_req            (tw_req),
      .tw_set            (tw_set),
      .tw_way            (tw_way),
      .tw_tag            (tw_tag),
      .tw_gnt            (tw_gnt),
      .rf_req            (rf_req),
      .rf_beat           (rf_beat),
      .rf_set            (rf_set),
      .rf_way            (rf_way),
      .rf_wdata          (rf_wdata),
      .rf_gnt            (rf_gnt),
      .fill_upd_valid    (fill_upd_valid),
      .fill_upd_unique   (fill_upd_unique),
      .fill_upd_set      (fill_upd_set),
      .fill_upd_way      (fill_upd_way),
      .fill_upd_rset     (fill_upd_rset),
      .upg_upd_valid     (upg_upd_valid),
      .upg_upd_set       (upg_upd_set),
      .upg_upd_way       (upg_upd_way),
      .wbe_valid         (wbe_valid),
      .wbe_kind          (wbe_kind),
      .wbe_line          (wbe_line),
      .wbe_ready         (wbe_ready),
      .wbe_id            (wbe_id),
      .wbe_cap_valid     (wbe_cap_valid),
      .wbe_cap_id        (wbe_cap_id),
      .wbq_line          (wbq_line),
      .wbq_hit           (wbq_hit),
      .sig_ins_valid     (sig_ins_valid),
      .sig_ins_line      (sig_ins_line),
      .sfq_valid         (sfq_valid),
      .sfq_line          (sfq_line),
      .sfq_hit           (sfq_hit),
      .tx_active         (tx_active),
      .commit_point      (commit_point),
      .abort_point       (abort_point),
      .mshr_tx_busy      (mshr_tx_busy),
      .cap_det           (cap_det),
      .cap_line          (cap_line),
      .mreq_valid        (mreq_valid),
      .mreq_ready        (mreq_ready),
      .mreq_op           (mreq_op),
      .mreq_line         (mreq_line),
      .mreq_id           (mreq_id),
      .mack_valid        (mack_valid),
      .mack_ready        (mack_ready),
      .mack_id           (mack_id),
      .wbh_valid         (wreq_valid),
      .wbh_line          (wreq_line),
      .wbh_hit           (wreq_hold),
      .grant_valid       (grant_valid),
      .grant_id          (grant_id),
      .rfd_valid         (rfd_valid),
      .rfd_id            (rfd_id),
      .rfd_beat          (rfd_beat),
      .rfd_state         (rfd_state),
      .rfd_data          (rfd_data),
      .rfd_release       (rfd_release),
      .exp_grant         (exp_grant),
      .exp_data          (exp_data),
      .snq_line          (snq_line),
      .snq_hit           (snq_hit),
      .snq_id            (snq_id),
      .snq_upg_pending   (snq_upg_pending),
      .snq_data_recv     (snq_data_recv),
      .snl_valid         (snl_valid),
      .snl_id            (snl_id),
      .wkl_valid         (wkl_valid),
      .wkl_line          (wkl_line),
      .wkl_acc           (wkl_acc),
      .wkl_id            (wkl_id),
      .wkl_slot          (wkl_slot),
      .wklf_valid        (wklf_valid),
      .wklf_id           (wklf_id),
      .wklf_slot         (wklf_slot),
      .wklf_ok           (wklf_ok),
      .wklf_why          (wklf_why),
      .wks_valid         (wks_valid),
      .wks_ready         (wks_ready),
      .wks_line          (wks_line),
      .wks_acc           (wks_acc),
      .wks_id            (wks_id),
      .wks_slot          (wks_slot),
      .wksf_valid        (wksf_valid),
      .wksf_id           (wksf_id),
      .wksf_slot         (wksf_slot),
      .wksf_ok           (wksf_ok),
      .wksf_why          (wksf_why)
  );

  // write-back buffer
  rbh_wbuf #(
      .NUM_HARTS(NUM_HARTS),
      .WBUF     (WBUF)
  ) u_wbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .cc_alloc_hart (cc_alloc_hart),
      .commit_point  (commit_point),
      .abort_point   (abort_point),
      .wb_rsv_req    (wb_rsv_req),
      .wb_rsv_ok     (wb_rsv_ok),
      .wb_rsv_room   (wb_rsv_room),
      .wb_rsv_rel    (wb_rsv_rel),
      .cc_alloc_valid(cc_alloc_valid),
      .cc_alloc_line (cc_alloc_line),
      .cc_alloc_id   (cc_alloc_id),
      .cc_cap_valid  (cc_cap_valid),
      .cc_cap_id     (cc_cap_id),
      .wbe_valid     (wbe_valid),
      .wbe_kind      (wbe_kind),
      .wbe_line      (wbe_line),
      .wbe_ready     (wbe_ready),
      .wbe_id        (wbe_id),
      .wbe_cap_valid (wbe_cap_valid),
      .wbe_cap_id    (wbe_cap_id),
      .line_rdata    (wb_line_rdata),
      .wbq_line      (wbq_line),
      .wbq_hit       (wbq_hit),
      .wsq_line      (wsq_line),
      .wsq_hit       (wsq_hit),
      .wsq_id        (wsq_id),
      .wsq_has_data  (wsq_has_data),
      .wsq_clean_copy(wsq_clean_copy),
      .wsr_id        (wsr_id),
      .wsr_ready     (wsr_ready),
      .wsr_data      (wsr_data),
      .wreq_valid    (wreq_valid),
      .wreq_ready    (wreq_ready),
      .wreq_op       (wreq_op),
      .wreq_line     (wreq_line),
      .wreq_id       (wreq_id),
      .wdat_valid    (wdat_valid),
      .wdat_ready    (wdat_ready),
      .wdat_id       (wdat_id),
      .wdat_beat     (wdat_beat),
      .wdat_data     (wdat_data),
      .wack_valid    (wack_valid),
      .wack_id       (wack_id),
      .wack_evict    (wack_evict),
      .exp_ack       (exp_ack),
      .exp_evict_ack (exp_evict_ack)
  );

  // Lay the forwarded merge-buffer bytes over the snoop line read
  // The masks are registered and clear after any other read, so eviction
  // and clean-copy reads pass unchanged.
  genvar fwd_byte;

  generate
    for (fwd_byte = 0; fwd_byte < `RBH_LINE_BITS / 8; fwd_byte = fwd_byte + 1) begin : g_lr_fwd
      assign snp_line_rdata[fwd_byte*8+:8] = line_fwd_mask[fwd_byte] ?
          line_fwd_data[fwd_byte*8+:8] : line_rdata[fwd_byte*8+:8];
      assign wb_line_rdata[fwd_byte*8+:8] = copy_fwd_mask[fwd_byte] ?
          copy_fwd_data[fwd_byte*8+:8] : line_rdata[fwd_byte*8+:8];
    end
  endgenerate

  // snoop pipe
  rbh_snoop #(
      .NUM_HARTS  (NUM_HARTS),
      .SETS       (SETS),
      .WAYS       (WAYS),
      .MSHRS      (MSHRS),
      .WBUF       (WBUF),
      .SNP_CREDITS(SNP_CREDITS)
  ) u_snoop (
      .clk            (clk),
      .rst_n          (rst_n),
      .sin_valid      (sin_valid),
      .sin_op         (sin_op),
      .sin_line       (sin_line),
      .sin_id         (sin_id),
      .slot_release   (slot_release),
      .srsp_valid     (srsp_valid),
      .srsp_ready     (srsp_ready),
      .srsp_id        (srsp_id),
      .srsp_state     (srsp_state),
      .srsp_data      (srsp_data),
      .sdat_valid     (sdat_valid),
      .sdat_ready     (sdat_ready),
      .sdat_id        (sdat_id),
      .sdat_beat      (sdat_beat),
      .sdat_data      (sdat_data),
      .snp_tag_req    (snp_tag_req),
      .snp_tag_set    (snp_tag_set),
      .snp_tag_rdata  (snp_tag_rdata),
      .snp_st_set     (snp_st_set),
      .snp_st_valid   (snp_st_valid),
      .snp_st_unique  (snp_st_unique),
      .snp_st_dirty   (snp_st_dirty),
      .snp_st_r       (snp_st_r),
      .snp_st_w       (snp_st_w),
      .snp_upd_valid  (snp_upd_valid),
      .snp_upd_inv    (snp_upd_inv),
      .snp_upd_set    (snp_upd_set),
      .snp_upd_way    (snp_upd_way),
      .p2_hit_valid   (p2_hit_valid),
      .p2_hit_inv     (p2_hit_inv),
      .p2_hit_set     (p2_hit_set),
      .p2_hit_way     (p2_hit_way),
      .snp_drain_valid(snp_drain_valid),
      .snp_drain_set  (snp_drain_set),
      .snp_drain_way  (snp_drain_way),
      .snp_drain_busy (snp_drain_busy),
      .snp_drain_copy (snp_drain_copy),
      .snp_copy_by_id (snp_copy_by_id),
      .snp_copy_id    (snp_copy_id),
      .snp_copy_present(snp_copy_present),
      .snp_copy_set   (snp_copy_set),
      .snp_copy_way   (snp_copy_way),
      .snp_copy_read  (snp_copy_read),
      .snp_drain_ways (snp_drain_ways),
      .snp_lr_req     (snp_lr_req),
      .snp_lr_set     (snp_lr_set),
      .snp_lr_way     (snp_lr_way),
      .snp_lr_gnt     (snp_lr_gnt),
      .snp_lr_held    (snp_lr_held),
      .line_rdata     (snp_line_rdata),
      .l2_hit_valid   (l2_hit_valid),
      .l2_hit_set     (l2_hit_set),
      .l2_hit_way     (l2_hit_way),
      .l2_hit_tx      (l2_hit_tx),
      .l2_hit_hart    (l2_hit_hart),
      .ssq_valid      (ssq_valid),
      .ssq_line       (ssq_line),
      .ssq_hit        (ssq_hit),
      .snq_line       (snq_line),
      .snq_hit        (snq_hit),
      .snq_id         (snq_id),
      .snq_upg_pending(snq_upg_pending),
      .snq_data_recv  (snq_data_recv),
      .snl_valid      (snl_valid),
      .snl_id         (snl_id),
      .wsq_line       (wsq_line),
      .wsq_hit        (wsq_hit),
      .wsq_id         (wsq_id),
      .wsq_has_data   (wsq_has_data),
      .wsq_clean_copy (wsq_clean_copy),
      .wsr_id         (wsr_id),
      .wsr_ready      (wsr_ready),
      .wsr_data       (wsr_data),
      .tx_active      (tx_active),
      .commit_point   (commit_early),
      .abort_point    (abort_point),
      .conf_det       (conf_det),
      .conf_line      (conf_line),
      .vic_set        (vic_set),
      .snp_lock_mask  (snp_lock_mask),
      .proto_err      (snp_proto_err)
  );

  // coherence port engine
  rbh_coh #(
      .MSHRS      (MSHRS),
      .WBUF       (WBUF),
      .SNP_CREDITS(SNP_CREDITS),
      .RFB_BEATS  (RFB_BEATS),
      .RSP_CREDITS(RSP_CREDITS)
  ) u_coh (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_req_valid  (m_req_valid),
      .m_req_op     (m_req_op),
      .m_req_addr   (m_req_addr),
      .m_req_txn    (m_req_txn),
      .m_req_crd    (m_req_crd),
      .s_snp_valid  (s_snp_valid),
      .s_snp_op     (s_snp_op),
      .s_snp_addr   (s_snp_addr),
      .s_snp_id     (s_snp_id),
      .s_snp_crd    (s_snp_crd),
      .m_rsp_valid  (m_rsp_valid),
      .m_rsp_op     (m_rsp_op),
      .m_rsp_id     (m_rsp_id),
      .m_rsp_state  (m_rsp_state),
      .m_rsp_data   (m_rsp_data),
      .m_rsp_crd    (m_rsp_crd),
      .s_rsp_valid  (s_rsp_valid),
      .s_rsp_op     (s_rsp_op),
      .s_rsp_txn    (s_rsp_txn),
      .s_rsp_crd    (s_rsp_crd),
      .m_dat_valid  (m_dat_valid),
      .m_dat_src    (m_dat_src),
      .m_dat_id     (m_dat_id),
      .m_dat_beat   (m_dat_beat),
      .m_dat_data   (m_dat_data),
      .m_dat_crd    (m_dat_crd),
      .s_dat_valid  (s_dat_valid),
      .s_dat_txn    (s_dat_txn),
      .s_dat_beat   (s_dat_beat),
      .s_dat_state  (s_dat_state),
      .s_dat_data   (s_dat_data),
      .s_dat_crd    (s_dat_crd),
      .mreq_valid   (mreq_valid),
      .mreq_ready   (mreq_ready),
      .mreq_op      (mreq_op),
      .mreq_line    (mreq_line),
      .mreq_id      (mreq_id),
      .mack_valid   (mack_valid),
      .mack_ready   (mack_ready),
      .mack_id      (mack_id),
      .grant_valid  (grant_valid),
      .grant_id     (grant_id),
      .rfd_valid    (rfd_valid),
      .rfd_id       (rfd_id),
      .rfd_beat     (rfd_beat),
      .rfd_state    (rfd_state),
      .rfd_data     (rfd_data),
      .rfd_release  (rfd_release),
      .exp_grant    (exp_grant),
      .exp_data     (exp_data),
      .wreq_valid   (wreq_valid),
      .wreq_ready   (wreq_ready),
      .wreq_op      (wreq_op),
      .wreq_line    (wreq_line),
      .wreq_id      (wreq_id),
      .wreq_hold    (wreq_hold),
      .wdat_valid   (wdat_valid),
      .wdat_ready   (wdat_ready),
      .wdat_id      (wdat_id),
      .wdat_beat    (wdat_beat),
      .wdat_data    (wdat_data),
      .wack_valid   (wack_valid),
      .wack_id      (wack_id),
      .wack_evict   (wack_evict),
      .exp_ack      (exp_ack),
      .exp_evict_ack(exp_evict_ack),
      .sin_valid    (sin_valid),
      .sin_op       (sin_op),
      .sin_line     (sin_line),
      .sin_id       (sin_id),
      .slot_release (slot_release),
      .srsp_valid   (srsp_valid),
      .srsp_ready   (srsp_ready),
      .srsp_id      (srsp_id),
      .srsp_state   (srsp_state),
      .srsp_data    (srsp_data),
      .sdat_valid   (sdat_valid),
      .sdat_ready   (sdat_ready),
      .sdat_id      (sdat_id),
      .sdat_beat    (sdat_beat),
      .sdat_data    (sdat_data),
      .proto_err    (coh_proto_err)
  );

  // per-hart transaction sequencers and signatures
  genvar h;
  generate
    for (h = 0; h < NUM_HARTS; h = h + 1) begin : g_hart
      rbh_txctl u_txctl (
          .clk           (clk),
          .rst_n         (rst_n),
          .s_cmd_valid   (s_cmd_valid[h]),
          .s_cmd_ready   (s_cmd_ready[h]),
          .s_cmd_op      (s_cmd_op[h*`RBH_CMD_W+:`RBH_CMD_W]),
          .s_cmd_code    (s_cmd_code[h*`RBH_CODE_W+:`RBH_CODE_W]),
          .irq           (irq[h]),
          .tm_en         (tm_en[h]),
          .snp_conf_det  (conf_det[h]),
          .snp_conf_line (conf_line),
          .ld_xhart_det  (ld_xhart_det[h]),
          .ld_xhart_line (ld_xhart_line),
          .st_xhart_det  (st_xhart_det[h]),
          .st_xhart_line (st_xhart_line),
          .cap_det       (cap_det[h]),
          .cap_line      (cap_line),
          .ld_uc_det     (ld_uc_det[h]),
          .ld_uc_line    (ld_uc_line),
          .st_uc_det     (st_uc_det[h]),
          .st_uc_line    (st_uc_line),
          .st_tx_busy    (st_tx_busy[h]),
          .st_late_only  (st_late_only[h]),
          .st_late_now   (st_late_now[h]),
          .mshr_tx_busy  (mshr_tx_busy[h]),
          .tx_active     (tx_active[h]),
          .tx_aborted    (tx_aborted[h]),
          .commit_pending(commit_pending[h]),
          .commit_point  (commit_point[h]),
          .commit_early  (commit_early[h]),
          .abort_point   (abort_point[h]),
          .port_hold     (port_hold[h]),
          .m_evt_commit  (m_evt_commit[h]),
          .m_evt_abort   (m_evt_abort[h]),
          .m_evt_cause   (m_evt_cause[h*`RBH_CAUSE_W+:`RBH_CAUSE_W]),
          .m_evt_code    (m_evt_code[h*`RBH_CODE_W+:`RBH_CODE_W]),
          .m_evt_line    (m_evt_addr[h*`RBH_LINE_W+:`RBH_LINE_W])
      );

      rbh_sig #(
          .SIG_BITS   (SIG_BITS),
          .STORE_QUERY(NUM_HARTS > 1)
      ) u_sig (
          .clk         (clk),
          .rst_n       (rst_n),
          .seed0       (seed0),
          .seed1       (seed1),
          .tx_active   (tx_active[h]),
          .clear       (commit_point[h] | abort_point[h]),
          .ins_valid   (sig_ins_valid[h]),
          .ins_line    (sig_ins_line),
          .snp_q_valid (ssq_valid),
          .snp_q_line  (ssq_line),
          .snp_q_hit   (ssq_hit[h]),
          .fill_q_valid(sfq_valid),
          .fill_q_line (sfq_line),
          .fill_q_hit  (sfq_hit[h]),
          .st_q_valid  (stq_valid),
          .st_q_line   (stq_line),
          .st_q_hit    (stq_hit[h])
      );
    end
  endgenerate

  // registers
  rbh_csr #(
      .NUM_HARTS(NUM_HARTS)
  ) u_csr (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .tm_en        (tm_en),
      .seed0        (seed0),
      .seed1        (seed1),
      .m_irq        (m_irq),
      .tx_active    (tx_active),
      .tx_aborted   (tx_aborted),
      .evt_commit   (m_evt_commit),
      .evt_abort    (m_evt_abort),
      .evt_cause    (m_evt_cause),
      .evt_code     (m_evt_code),
      .evt_line     (m_evt_addr),
      .proto_err    ({snp_proto_err, coh_proto_err})
  );

endmodule
