// Store pipeline
`include "rbh_defs.vh"

module rbh_stpipe #(
    parameter NUM_HARTS    = 1,
    parameter SETS         = `RBH_SETS_DEF,
    parameter WAYS         = `RBH_WAYS_DEF,
    parameter MSHRS        = `RBH_MSHRS_DEF,
    parameter WBUF         = `RBH_WBUF_DEF,
    parameter SMB_ENTRIES  = `RBH_SMB_DEF,
    parameter HOLD_ENTRIES = 8,
    parameter SNP_SLOTS    = `RBH_SNP_CREDITS_DEF,
    parameter SET_W        = $clog2(SETS),
    parameter WAY_W        = $clog2(WAYS),
    parameter TAG_W        = `RBH_LINE_W - SET_W,
    parameter MSHR_W       = $clog2(MSHRS),
    parameter WBUF_W       = $clog2(WBUF),
    parameter SMB_CNT_W    = $clog2(SMB_ENTRIES + 1)
) (
    input wire clk,
    input wire rst_n,

    // core store channel, per hart
    input  wire [            NUM_HARTS-1:0] s_st_valid,
    output wire [            NUM_HARTS-1:0] s_st_ready,
    input  wire [  NUM_HARTS*`RBH_PA_W-1:0] s_st_addr,
    input  wire [  NUM_HARTS*`RBH_BE_W-1:0] s_st_be,
    input  wire [NUM_HARTS*`RBH_CTAG_W-1:0] s_st_tag,
    input  wire [NUM_HARTS*`RBH_DATA_W-1:0] s_st_data,
    input  wire [            NUM_HARTS-1:0] s_st_tx,
    input  wire [            NUM_HARTS-1:0] s_st_uc,

    // loads accepted this cycle, for the order of two stores
    input wire [NUM_HARTS-1:0] ld_accept,

    // load addresses at the port, and a load in L1 refused its tag or bank port
    input wire [NUM_HARTS*`RBH_PA_W-1:0] ld_addr,
    input wire                           ld_refuse,
    input wire [          NUM_HARTS-1:0] ld_refuse_hart_oh,
    input wire [         `RBH_DWA_W-1:0] ld_refuse_dwa,

    // load responses, which end the wait of stores held behind loads
    input wire [NUM_HARTS-1:0] ld_resp,

    // core store response, per hart
    output wire [            NUM_HARTS-1:0] m_str_valid,
    output wire [NUM_HARTS*`RBH_CTAG_W-1:0] m_str_tag,
    output wire [            NUM_HARTS-1:0] m_str_err,

    // transaction state
    input  wire [NUM_HARTS-1:0] tx_active,
    input  wire [NUM_HARTS-1:0] tx_aborted,
    input  wire [NUM_HARTS-1:0] port_hold,
    output wire [NUM_HARTS-1:0] drain_hold,
    input  wire [NUM_HARTS-1:0] commit_pending,
    input  wire [NUM_HARTS-1:0] commit_early,
    input  wire [NUM_HARTS-1:0] abort_point,
    output wire [NUM_HARTS-1:0] st_tx_busy,
    output wire [NUM_HARTS-1:0] st_late_only,
    output wire [NUM_HARTS-1:0] st_late_now,

    // abort detections (comb, registered in rbh_txctl)
    output wire [  NUM_HARTS-1:0] uc_det,
    output wire [`RBH_LINE_W-1:0] uc_line,
    output wire [  NUM_HARTS-1:0] xhart_det,
    output wire [`RBH_LINE_W-1:0] xhart_line,

    // tag copy B
    output wire                  st_tag_req,
    output wire                  st_tag_commit_prio,
    output wire [     SET_W-1:0] st_tag_set,
    input  wire                  st_tag_gnt,
    input  wire [WAYS*TAG_W-1:0] st_tag_rdata,
    input  wire                  st_tag_wait,

    // line state read and store update
    output wire [         SET_W-1:0] st_st_set,
    input  wire [          WAYS-1:0] st_st_valid,
    input  wire [          WAYS-1:0] st_st_unique,
    input  wire [          WAYS-1:0] st_st_dirty,
    input  wire [NUM_HARTS*WAYS-1:0] st_st_r,
    input  wire [NUM_HARTS*WAYS-1:0] st_st_w,
    output wire                      st_upd_valid,
    output wire [         SET_W-1:0] st_upd_set,
    output wire [         WAY_W-1:0] st_upd_way,
    output wire [     NUM_HARTS-1:0] st_upd_wset,

    // store merge buffer fill, occupancy and clean-copy head
    output wire                     smb_fill_valid,
    output wire [        SET_W-1:0] smb_fill_set,
    output wire [        WAY_W-1:0] smb_fill_way,
    output wire [`RBH_DW_IDX_W-1:0] smb_fill_dw,
    output wire [    `RBH_BE_W-1:0] smb_fill_be,
    output wire [  `RBH_DATA_W-1:0] smb_fill_data,
    output wire [  `RBH_HART_W-1:0] smb_fill_hart,
    output wire                     smb_fill_tx,
    output wire                     smb_fill_wset,
    output wire                     smb_fill_hold,
    input  wire [    SMB_CNT_W-1:0] smb_used,
    output wire [        SET_W-1:0] smb_cc_set,
    output wire [        WAY_W-1:0] smb_cc_way,
    output wire                     smb_cc_valid,
    input  wire                     smb_cc_busy,
    output wire                     smb_cc_pop,
    output wire [        SET_W-1:0] smb_cc_pop_set,
    output wire [        WAY_W-1:0] smb_cc_pop_way,

    // clean-copy line read
    output wire             cc_lr_req,
    output wire [SET_W-1:0] cc_lr_set,
    output wire [WAY_W-1:0] cc_lr_way,
    input  wire             cc_lr_gnt,

    // load pipe checks
    input  wire                    ldchk_valid,
    input  wire                    ldchk_fresh,
    input  wire                    ldchk_late,
    input  wire [ `RBH_HART_W-1:0] ldchk_hart,
    input  wire [  `RBH_DWA_W-1:0] ldchk_dwa,
    input  wire [   `RBH_BE_W-1:0] ldchk_be,
    input  wire [HOLD_ENTRIES-1:0] ldchk_hold,
    input  wire                    ldchk_same_dw,
    output wire                    ldchk_hit,
    output wire [  `RBH_DWA_W-1:0] stchk_dwa,
    output wire [HOLD_ENTRIES-1:0] hold_live,
    output wire [HOLD_ENTRIES-1:0] hold_push_slot,
    output wire [HOLD_ENTRIES-1:0] hold_pop_slot,
    output wire                    stblk_valid,
    output wire [ `RBH_HART_W-1:0] stblk_hart,
    output wire [  `RBH_DWA_W-1:0] stblk_dwa,
    output wire [   `RBH_BE_W-1:0] stblk_be,
    output wire [HOLD_ENTRIES-1:0] stblk_slot,
    output wire                    stblk_direct,
    input  wire                    stblk_hit,
    input  wire [   `RBH_BE_W-1:0] smb_fwd_mask,
    input  wire [ `RBH_DATA_W-1:0] smb_fwd_data,
    output wire [   `RBH_BE_W-1:0] fwd_mask,
    output wire [ `RBH_DATA_W-1:0] fwd_data,
    input  wire                    l2_hit_valid,
    input  wire [       SET_W-1:0] l2_hit_set,
    input  wire [       WAY_W-1:0] l2_hit_way,
    input  wire                    l2_hit_tx,
    input  wire [ `RBH_HART_W-1:0] l2_hit_hart,

    // snoop in P2, ordered ahead of a same-line store in S2
    input wire             snp_p2_hit,
    input wire             snp_p2_inv,
    input wire [SET_W-1:0] snp_p2_set,
    input wire [WAY_W-1:0] snp_p2_way,

    // snoop slot lines, their queued clean copies and copies read by a snoop
    input  wire [ SNP_SLOTS*SET_W-1:0] snp_slot_set,
    input  wire [ SNP_SLOTS*WAY_W-1:0] snp_slot_way,
    input  wire [       SNP_SLOTS-1:0] snp_slot_by_id,
    input  wire [SNP_SLOTS*WBUF_W-1:0] snp_slot_id,
    output wire [       SNP_SLOTS-1:0] snp_copy_present,
    output wire [ SNP_SLOTS*SET_W-1:0] snp_copy_set,
    output wire [ SNP_SLOTS*WAY_W-1:0] snp_copy_way,
    input  wire [       SNP_SLOTS-1:0] snp_copy_read,

    // ways locked by pending clean-copy reads (comb)
    input  wire [SET_W-1:0] vic_set,
    output wire [ WAYS-1:0] cc_lock_mask,

    // write-back buffer reservation and clean-copy entries
    output wire                   wb_rsv_req,
    input  wire                   wb_rsv_ok,
    input  wire                   wb_rsv_room,
    output wire                   wb_rsv_rel,
    output wire                   cc_alloc_valid,
    output wire [`RBH_LINE_W-1:0] cc_alloc_line,
    output wire [`RBH_HART_W-1:0] cc_alloc_hart,
    input  wire [     WBUF_W-1:0] cc_alloc_id,
    output wire                   cc_cap_valid,
    output wire [     WBUF_W-1:0] cc_cap_id,

    // S2 miss, upgrade or MSHR match, park request (comb ack)
    output wire                   stm_valid,
    output wire                   stm_miss,
    output wire                   stm_shared,
    output wire [      WAY_W-1:0] stm_way,
    output wire [`RBH_LINE_W-1:0] stm_line,
    output wire [ `RBH_ACC_W-1:0] stm_acc,
    input  wire                   stm_match,
    input  wire                   stm_park,
    input  wire [      MSHRS-1:0] stm_match_oh,

    // MSHRs that can take a parked store, and any free MSHR
    input wire [MSHRS-1:0] mshr_room,
    input wire             mshr_free,

    // MSHR wake-up
    input  wire                   wk_valid,
    output wire                   wk_ready,
    input  wire [`RBH_LINE_W-1:0] wk_line,
    input  wire [ `RBH_ACC_W-1:0] wk_acc,
    input  wire [     MSHR_W-1:0] wk_id,
    input  wire [            2:0] wk_slot,

    // wake-up outcome
    output wire                      wkf_valid,
    output wire [        MSHR_W-1:0] wkf_id,
    output wire [               2:0] wkf_slot,
    output wire                      wkf_ok,
    output wire [`RBH_WKF_WHY_W-1:0] wkf_why,

    // other-hart signature query on a store miss (hit next cycle)
    output wire                   stq_valid,
    output wire [`RBH_LINE_W-1:0] stq_line,
    input  wire [  NUM_HARTS-1:0] stq_hit
);

  localparam HART_W = `RBH_HART_W;
  localparam CTAG_W = `RBH_CTAG_W;
  localparam DWA_W = `RBH_DWA_W;
  localparam LINE_W = `RBH_LINE_W;
  localparam DW_W = `RBH_DW_IDX_W;
  localparam BE_W = `RBH_BE_W;
  localparam DATA_W = `RBH_DATA_W;
  localparam LINE_LSB = `RBH_LINE_OFF_W - DW_W;
  localparam SET_LSB = LINE_LSB;
  localparam TAG_LSB = LINE_LSB + SET_W;
  localparam HOLD_CNT_W = $clog2(HOLD_ENTRIES + 1);
  localparam CC_ENTRIES = 4;

  `include "rbh_sel_hart.vh"

  function [NUM_HARTS-1:0] hart_oh;
    input [HART_W-1:0] hart;
    integer n;
    begin
      hart_oh = {NUM_HARTS{1'b0}};
      for (n = 0; n < NUM_HARTS; n = n + 1) begin
        if (hart == n[HART_W-1:0]) hart_oh[n] = 1'b1;
      end
    end
  endfunction

  function [WAYS-1:0] hart_ways;
    input [NUM_HARTS*WAYS-1:0] vec;
    input [HART_W-1:0] hart;
    integer n;
    begin
      hart_ways = {WAYS{1'b0}};
      for (n = 0; n < NUM_HARTS; n = n + 1) begin
        if (hart == n[HART_W-1:0]) hart_ways = vec[n*WAYS+:WAYS];
      end
    end
  endfunction

  function [WAY_W-1:0] encode_way;
    input [WAYS-1:0] oh;
    integer n;
    begin
      encode_way = {WAY_W{1'b0}};
      for (n = 0; n < WAYS; n = n + 1) begin
        if (oh[n]) encode_way = encode_way | n[WAY_W-1:0];
      end
    end
  endfunction

  // Stage registers
  reg                       s1_valid_reg;
  reg                       s1_retry_reg;
  reg  [  HOLD_ENTRIES-1:0] s1_slot_reg;
  reg                       s1_wake_reg;
  reg                       s1_tx_reg;
  reg                       s1_uc_reg;
  reg                       s1_kill_reg;
  reg                       s1_rsv_reg;
  reg                       s1_late_reg;
  reg  [        HART_W-1:0] s1_hart_reg;
  reg  [        CTAG_W-1:0] s1_ctag_reg;
  reg  [         DWA_W-1:0] s1_dwa_reg;
  reg  [          BE_W-1:0] s1_be_reg;
  reg  [        DATA_W-1:0] s1_data_reg;
  reg  [        MSHR_W-1:0] s1_wk_id_reg;
  reg  [               2:0] s1_wk_slot_reg;

  reg                       s2_valid_reg;
  reg                       s2_retry_reg;
  reg  [  HOLD_ENTRIES-1:0] s2_slot_reg;
  reg                       s2_wake_reg;
  reg                       s2_tx_reg;
  reg                       s2_uc_reg;
  reg                       s2_kill_reg;
  reg                       s2_rsv_reg;
  reg                       s2_late_reg;
  reg                       s2_tag_ok_reg;
  reg  [        HART_W-1:0] s2_hart_reg;
  reg  [        CTAG_W-1:0] s2_ctag_reg;
  reg  [         DWA_W-1:0] s2_dwa_reg;
  reg  [          BE_W-1:0] s2_be_reg;
  reg  [        DATA_W-1:0] s2_data_reg;
  reg  [        MSHR_W-1:0] s2_wk_id_reg;
  reg  [               2:0] s2_wk_slot_reg;

  reg                       s3_resp_reg;
  reg                       s3_err_reg;
  reg                       s3_tx_reg;
  reg                       s3_wake_reg;
  reg                       s3_wk_ok_reg;
  reg  [`RBH_WKF_WHY_W-1:0] s3_wk_why_reg;
  reg                       s3_stq_reg;
  reg  [        HART_W-1:0] s3_hart_reg;
  reg  [        CTAG_W-1:0] s3_ctag_reg;
  reg  [        LINE_W-1:0] s3_line_reg;
  reg  [        MSHR_W-1:0] s3_wk_id_reg;
  reg  [               2:0] s3_wk_slot_reg;

  // Submodule outputs
  wire                      hold_pick_valid;
  wire [  HOLD_ENTRIES-1:0] hold_pick_slot;
  wire [        HART_W-1:0] hold_pick_hart;
  wire                      hold_pick_tx;
  wire [        CTAG_W-1:0] hold_pick_ctag;
  wire [         DWA_W-1:0] hold_pick_dwa;
  wire [          BE_W-1:0] hold_pick_be;
  wire [        DATA_W-1:0] hold_pick_data;
  wire [    HOLD_CNT_W-1:0] hold_count;
  wire                      hold_line_hit;
  wire                      hold_line_wait;
  wire [  HOLD_ENTRIES-1:0] hold_behind;
  wire [  HOLD_ENTRIES-1:0] hold_chk_hit;
  wire [     NUM_HARTS-1:0] hold_tx_busy;
  wire [     NUM_HARTS-1:0] hold_drain;
  wire [  HOLD_ENTRIES-1:0] hold_short;
  wire                      port_skid_valid;
  wire                      retry_go;
  wire [     NUM_HARTS-1:0] accept_tx;
  wire                      s0_valid;
  wire                      s0_retry;
  wire                      s0_wake;
  wire                      s0_tx;
  wire                      s0_kill;
  wire                      s0_uc;
  wire                      s0_rsv;
  wire [        HART_W-1:0] s0_hart;
  wire [        CTAG_W-1:0] s0_ctag;
  wire [         DWA_W-1:0] s0_dwa;
  wire [          BE_W-1:0] s0_be;
  wire [        DATA_W-1:0] s0_data;
  wire [          WAYS-1:0] cc_pend_way;
  wire                      cc_full;

  genvar h;


  // S1 tag copy B request
  wire s1_kill_now = s1_kill_reg || (s1_tx_reg && sel_hart(abort_point, s1_hart_reg));
  wire s1_uc_drop = s1_valid_reg && !s1_kill_now && s1_uc_reg && s1_tx_reg;

  assign st_tag_req = s1_valid_reg && !s1_kill_now && !s1_uc_reg;
  assign st_tag_set = s1_dwa_reg[SET_LSB+:SET_W];
  assign st_tag_commit_prio = s1_tx_reg && sel_hart(commit_pending, s1_hart_reg);

  assign uc_det = s1_uc_drop ? hart_oh(s1_hart_reg) : {NUM_HARTS{1'b0}};
  assign uc_line = s1_dwa_reg[DWA_W-1:LINE_LSB];

  // S2 address fields
  wire [ SET_W-1:0] s2_set = s2_dwa_reg[SET_LSB+:SET_W];
  wire [ TAG_W-1:0] s2_tag = s2_dwa_reg[TAG_LSB+:TAG_W];
  wire [LINE_W-1:0] s2_line = s2_dwa_reg[DWA_W-1:LINE_LSB];
  wire [  DW_W-1:0] s2_dw = s2_dwa_reg[DW_W-1:0];
  wire [HART_W-1:0] s2_other = ~s2_hart_reg;

  // S2 tag compare
  wire [  WAYS-1:0] tag_eq;
  genvar w;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_way
      assign tag_eq[w] = (st_tag_rdata[w*TAG_W+:TAG_W] == s2_tag);
    end
  endgenerate

  wire [WAYS-1:0] match_oh = st_st_valid & tag_eq;
  wire [WAY_W-1:0] s2_way = encode_way(match_oh);

  // Apply the snoop in P2 first
  // The snoop is compared with every way, so the late tag match only selects
  // and the way number stays off the S2 decisions.
  wire snoop_set = snp_p2_hit && (snp_p2_set == s2_set);
  wire [WAYS-1:0] snoop_way;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_snoop_way
      assign snoop_way[w] = snoop_set && (snp_p2_way == w);
    end
  endgenerate

  wire [WAYS-1:0] own_way = hart_ways(st_st_w, s2_hart_reg);
  wire snoop_meet = |(match_oh & snoop_way);
  wire snoop_gone = snoop_meet && snp_p2_inv;
  wire match_unique = |(match_oh & st_st_unique);
  wire s2_hit = |match_oh && !snoop_gone;
  wire s2_unique = match_unique && !snoop_meet;
  wire s2_w_own = |(match_oh & own_way);

  // S2 other-hart conflicts
  // xw_way and collide_way give, per way, the other hart's W bit and a
  // conflict that meets a signature hit in the same cycle.
  wire match_xw;
  wire s2_xdet;
  wire stq_det;
  wire [WAYS-1:0] xw_way;
  wire [WAYS-1:0] collide_way;
  wire [HART_W-1:0] s3_other = ~s3_hart_reg;
  generate
    if (NUM_HARTS > 1) begin : g_xhart
      wire l2_other = l2_hit_valid && l2_hit_tx && (l2_hit_hart == s2_other) &&
          (l2_hit_set == s2_set);
      wire [WAYS-1:0] l2_way = l2_other ? ({{(WAYS - 1) {1'b0}}, 1'b1} << l2_hit_way) :
          {WAYS{1'b0}};
      wire [WAYS-1:0] xhit_way = hart_ways(st_st_r, s2_other) | l2_way | xw_way;
      wire xdet_base = s2_valid_reg && !s2_kill_reg && !s2_uc_reg && s2_tag_ok_reg &&
          !(s2_tx_reg && sel_hart(
          abort_point, s2_hart_reg
      )) && sel_hart(
          tx_active, s2_other
      ) && !sel_hart(
          abort_point, s2_other
      ) && !sel_hart(
          commit_early, s2_other
      );
      assign xw_way = hart_ways(st_st_w, s2_other);
      assign match_xw = |(match_oh & xw_way);
      assign s2_xdet = xdet_base && |(match_oh & xhit_way) && !snoop_gone;
      assign stq_det = s3_stq_reg && sel_hart(stq_hit & tx_active & ~abort_point, s3_other);
      assign collide_way = {WAYS{xdet_base && stq_det}} & xhit_way;
    end else begin : g_one_hart
      // Other-hart inputs have no reader in a one-hart build
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_other = &{1'b0, st_st_r, l2_hit_valid, l2_hit_set, l2_hit_way, l2_hit_tx,
                            l2_hit_hart, stq_hit, s3_stq_reg, commit_early};
      /* verilator lint_on UNUSEDSIGNAL */
      assign match_xw = 1'b0;
      assign s2_xdet  = 1'b0;
      assign stq_det = 1'b0;
      assign xw_way = {WAYS{1'b0}};
      assign collide_way = {WAYS{1'b0}};
    end
  endgenerate

  wire s2_xw = match_xw && !snoop_gone;

  // S2 decision
  // The abort point settles late, so the per-way decisions below take it at
  // the way and not through s2_live.
  wire hart_abort = sel_hart(abort_point, s2_hart_reg);
  wire tx_kill = s2_tx_reg && hart_abort;
  wire s2_kill_now = s2_kill_reg || tx_kill;
  wire s2_live_early = s2_valid_reg && !s2_kill_reg && !s2_uc_reg;
  wire s2_eval_early = s2_live_early && s2_tag_ok_reg;
  wire s2_live = s2_live_early && !tx_kill;
  wire s2_eval = s2_eval_early && !tx_kill;
  wire need_line = !s2_hit || !s2_unique;
  wire fifo_order = s2_retry_reg ? |(s2_slot_reg & hold_behind) : (!s2_wake_reg && hold_line_hit);
  wire fifo_block = fifo_order || (!s2_retry_reg && !s2_wake_reg && hold_line_wait && need_line);
  wire order_block = stblk_hit;
  wire rsv_missing = (NUM_HARTS > 1) && !s2_rsv_reg;
  wire present = s2_eval && !s2_wake_reg && !fifo_block && !order_block && !s2_xw;

  // Decide the perform for every way
  // The tag match settles last, so each way's outcome is formed from the
  // state, snoop, queue and hold inputs and the match only selects it. A
  // store that can perform never needs its line, so the order behind the
  // other hart's stores that wait for the line is left out.
  wire [WAYS-1:0] cc_need_way = {WAYS{s2_tx_reg}} & st_st_dirty & ~own_way;
  wire [WAYS-1:0] cc_block_way = cc_need_way & ({WAYS{cc_full || rsv_missing}} | cc_pend_way);
  wire cc_need = |(match_oh & cc_need_way);
  wire cc_line_pend = |(match_oh & cc_pend_way);
  wire perform_base = s2_eval_early &&
      (s2_wake_reg || (!fifo_order && !order_block && !stm_match));

  // A transactional store is discarded at its hart's abort point. A plain
  // store on a write-set line of its own hart waits there, because the line
  // becomes invalid at the end of the cycle.
  wire [WAYS-1:0] lost_way = {WAYS{hart_abort}} & ({WAYS{s2_tx_reg}} | own_way);

  wire [WAYS-1:0] perform_way = {WAYS{perform_base}} & st_st_unique & ~snoop_way & ~xw_way &
      ~cc_block_way & ~collide_way & ~lost_way;
  wire perform = |(match_oh & perform_way);
  wire cc_alloc = |(match_oh & perform_way & cc_need_way);

  // Decide the hold for every way
  // A store that neither performs nor parks is held, and that decision goes
  // straight to the held-store buffer and the load pipe, so it is selected by
  // the tag match like the perform decision.
  wire line_wait_now = !s2_retry_reg && !s2_wake_reg && hold_line_wait;
  wire present_base = s2_eval_early && !s2_wake_reg && !fifo_order && !order_block;
  wire present_miss = present_base && !line_wait_now;
  wire [WAYS-1:0] need_way = ~(st_st_unique & ~snoop_way);
  wire [WAYS-1:0] present_way = {WAYS{present_base}} & ~({WAYS{line_wait_now}} & need_way) &
      ~(xw_way & ~(snoop_way & {WAYS{snp_p2_inv}}));
  wire [WAYS-1:0] stay_way = ~perform_way & ~(present_way & {WAYS{stm_park}});
  wire stay_miss = !(present_miss && stm_park);
  wire hold_base = s2_live_early && !s2_wake_reg && !tx_kill;
  wire push_base = hold_base && !s2_retry_reg;
  wire [WAYS-1:0] hold_way = stay_way & {WAYS{hold_base}};
  wire [WAYS-1:0] push_way = stay_way & {WAYS{push_base}};
  wire hold_miss = hold_base && stay_miss;
  wire push_miss = push_base && stay_miss;

  // Select with the tag match, which is one-hot or zero
  // The miss outcome picks the form of the select, so no reduction of the
  // match itself is left on the path.
  wire hold_out = hold_miss ? !(|(match_oh & ~hold_way)) : |(match_oh & hold_way);
  wire hold_push = push_miss ? !(|(match_oh & ~push_way)) : |(match_oh & push_way);
  wire err_resp = s2_valid_reg && !s2_kill_now && s2_uc_reg;

  // Name the event a held store waits for
  // A store behind older held stores of its line waits for them alone, and a
  // store that lost its tag read or met a passing hazard may go again at once.
  wire [`RBH_HOLD_WAIT_W-1:0] hold_wait = fifo_block ? `RBH_HOLD_WAIT_NONE :
      order_block ? `RBH_HOLD_WAIT_LOAD : (present && stm_match) ? `RBH_HOLD_WAIT_SLOT :
      (present && need_line) ? `RBH_HOLD_WAIT_MSHR : `RBH_HOLD_WAIT_NONE;

  // Name why a woken store failed
  wire [`RBH_WKF_WHY_W-1:0] wake_why = !s2_eval ? `RBH_WKF_RETRY :
      !s2_hit ? `RBH_WKF_ABSENT : !s2_unique ? `RBH_WKF_SHARED : `RBH_WKF_RETRY;

  // S2 outputs to arrays, MSHRs, wbuf and signatures
  assign st_st_set = s2_set;
  assign st_upd_valid = perform;
  assign st_upd_set = s2_set;
  assign st_upd_way = s2_way;
  assign st_upd_wset = s2_tx_reg ? hart_oh(s2_hart_reg) : {NUM_HARTS{1'b0}};

  assign stm_valid = present;
  assign stm_miss = !s2_hit;
  assign stm_shared = s2_hit && !s2_unique;
  assign stm_way = s2_way;
  assign stm_line = s2_line;
  assign stm_acc = {1'b1, s2_hart_reg, s2_ctag_reg, s2_tx_reg, s2_dw, s2_be_reg, s2_data_reg};

  assign stq_valid = (NUM_HARTS > 1) && present && !s2_hit;
  assign stq_line = s2_line;

  assign cc_alloc_valid = cc_alloc;
  assign cc_alloc_line = s2_line;
  assign cc_alloc_hart = s2_hart_reg;
  assign wb_rsv_rel = s2_valid_reg && s2_rsv_reg && !cc_alloc_valid;

  assign xhart_det = stq_det ? hart_oh(
      s3_other
  ) : (s2_xdet ? hart_oh(
      s2_other
  ) : {NUM_HARTS{1'b0}});
  assign xhart_line = stq_det ? s3_line_reg : s2_line;

  // Stage advance
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_retry_reg <= 1'b0;
      s1_slot_reg  <= {HOLD_ENTRIES{1'b0}};
      s2_valid_reg <= 1'b0;
      s2_retry_reg <= 1'b0;
      s2_slot_reg  <= {HOLD_ENTRIES{1'b0}};
      s3_resp_reg  <= 1'b0;
      s3_wake_reg  <= 1'b0;
      s3_stq_reg   <= 1'b0;
      s1_kill_reg  <= 1'b0;
      s2_kill_reg  <= 1'b0;
      s1_rsv_reg   <= 1'b0;
      s2_rsv_reg   <= 1'b0;
      s1_late_reg  <= 1'b0;
      s2_late_reg  <= 1'b0;
    end else begin
      s1_valid_reg <= s0_valid;
      s1_retry_reg <= s0_retry;
      s1_slot_reg  <= s0_retry ? hold_pick_slot : {HOLD_ENTRIES{1'b0}};
      s2_retry_reg <= s1_valid_reg && s1_retry_reg;
      s2_slot_reg  <= s1_valid_reg ? s1_slot_reg : {HOLD_ENTRIES{1'b0}};
      s1_kill_reg  <= s0_kill;
      s1_rsv_reg   <= s0_valid && s0_rsv;
      s2_valid_reg <= s1_valid_reg;
      s2_kill_reg  <= s1_kill_now || s1_uc_drop;
      s2_rsv_reg   <= s1_valid_reg && s1_rsv_reg;
      s1_late_reg  <= port_skid_valid;
      s2_late_reg  <= s1_late_reg;
      s3_resp_reg  <= perform || err_resp;
      s3_wake_reg  <= s2_valid_reg && s2_wake_reg;
      s3_stq_reg   <= stq_valid;
    end
  end

  always @(posedge clk) begin
    s1_wake_reg    <= s0_wake;
    s1_tx_reg      <= s0_tx;
    s1_uc_reg      <= s0_uc;
    s1_hart_reg    <= s0_hart;
    s1_ctag_reg    <= s0_ctag;
    s1_dwa_reg     <= s0_dwa;
    s1_be_reg      <= s0_be;
    s1_data_reg    <= s0_data;
    s1_wk_id_reg   <= wk_id;
    s1_wk_slot_reg <= wk_slot;

    s2_wake_reg    <= s1_wake_reg;
    s2_tx_reg      <= s1_tx_reg;
    s2_uc_reg      <= s1_uc_reg && !s1_tx_reg;
    s2_tag_ok_reg  <= st_tag_gnt;
    s2_hart_reg    <= s1_hart_reg;
    s2_ctag_reg    <= s1_ctag_reg;
    s2_dwa_reg     <= s1_dwa_reg;
    s2_be_reg      <= s1_be_reg;
    s2_data_reg    <= s1_data_reg;
    s2_wk_id_reg   <= s1_wk_id_reg;
    s2_wk_slot_reg <= s1_wk_slot_reg;

    s3_err_reg     <= err_resp;
    s3_tx_reg      <= s2_tx_reg;
    s3_wk_ok_reg   <= perform || !s2_live;
    s3_wk_why_reg  <= wake_why;
    s3_hart_reg    <= s2_hart_reg;
    s3_ctag_reg    <= s2_ctag_reg;
    s3_line_reg    <= s2_line;
    s3_wk_id_reg   <= s2_wk_id_reg;
    s3_wk_slot_reg <= s2_wk_slot_reg;
  end

  // S3 response and wake-up outcome
  wire s3_cut = s3_tx_reg && sel_hart(abort_point, s3_hart_reg);

  generate
    for (h = 0; h < NUM_HARTS; h = h + 1) begin : g_resp
      assign m_str_valid[h] = rst_n && s3_resp_reg && (s3_hart_reg == h) && !s3_cut;
      assign m_str_tag[h*CTAG_W+:CTAG_W] = s3_ctag_reg;
      assign m_str_err[h] = s3_err_reg;
    end
  endgenerate

  assign wkf_valid = s3_wake_reg;
  assign wkf_id = s3_wk_id_reg;
  assign wkf_slot = s3_wk_slot_reg;
  assign wkf_ok = s3_wk_ok_reg || s3_cut;
  assign wkf_why = s3_wk_why_reg;

  // Return a retried store to its slot or free it
  wire retry_done = s2_valid_reg && s2_retry_reg;
  wire [HOLD_ENTRIES-1:0] hold_done = (retry_done && !hold_out) ? s2_slot_reg : {HOLD_ENTRIES{1'b0}};
  wire [HOLD_ENTRIES-1:0] hold_again = (retry_done && hold_out) ? s2_slot_reg : {HOLD_ENTRIES{1'b0}};


  // Transactional stores not yet performed
  // Stores killed at this abort point still count, which keeps the abort
  // point off st_tx_busy. The hart cannot commit in that cycle anyway.
  generate
    for (h = 0; h < NUM_HARTS; h = h + 1) begin : g_busy
      wire s1_tx = s1_valid_reg && s1_tx_reg && !s1_kill_reg && (s1_hart_reg == h);
      wire s2_tx = s2_valid_reg && s2_tx_reg && !s2_kill_reg && !perform && (s2_hart_reg == h);
      assign st_tx_busy[h]   = accept_tx[h] || s1_tx || s2_tx || hold_tx_busy[h];

      // Report a skid store that is the hart's last transactional store
      assign st_late_only[h] = s1_tx && s1_late_reg && !accept_tx[h] && !s2_tx && !hold_tx_busy[h];
      assign st_late_now[h]  = perform && s2_tx_reg && s2_late_reg && (s2_hart_reg == h);
    end
  endgenerate

  // Hold younger stores behind older loads still to read
  // A load that replays must not see a store accepted after it, so such a
  // store does not perform while the load waits and is held.
  assign stblk_valid = s2_valid_reg && !s2_wake_reg && !s2_kill_reg && !s2_uc_reg;
  assign stblk_hart = s2_hart_reg;
  assign stblk_dwa = s2_dwa_reg;
  assign stblk_be = s2_be_reg;
  assign stblk_slot = s2_slot_reg;
  assign stblk_direct = s2_valid_reg && !s2_retry_reg && !s2_wake_reg && !s2_late_reg;

  // Check the load in L2 against older stores of its hart
  // A fresh load is younger than every held store and than a store seen in S2
  // for the first time. It takes that store's bytes when it performs now, and
  // replays when it does not. A load that waited in its skid register is older
  // than a store beside it that did not.
  wire s2_older_base = ldchk_valid && ldchk_fresh && s2_live_early && !s2_retry_reg &&
      !s2_wake_reg && !(ldchk_late && !s2_late_reg) && (s2_hart_reg == ldchk_hart) &&
      |(s2_be_reg & ldchk_be);

  // Take the doubleword compare from the load pipe
  // The load pipe compares the pair in L1 and S1 and registers the result, so
  // the wide address compare stays off the forwarding outputs.
  wire s2_same_dwa = ldchk_same_dw;
  assign stchk_dwa = s1_dwa_reg;
  wire s2_older = s2_older_base && s2_same_dwa;
  wire held_older = |(hold_chk_hit & ldchk_hold);

  assign ldchk_hit = held_older || (s2_older && !perform);

  // Forward S2 bytes over the merge buffer
  // The bytes go out whether or not the store performs, also when the abort
  // point discards it. When it does not perform, ldchk_hit replays the load
  // and its data is dropped, so the late perform decision and the abort point
  // stay off the wide data mux.
  wire [BE_W-1:0] s2_fwd_mask = {BE_W{s2_older}} & s2_be_reg;
  genvar fb;
  generate
    for (fb = 0; fb < BE_W; fb = fb + 1) begin : g_fwd
      assign fwd_data[fb*8+:8] = s2_fwd_mask[fb] ? s2_data_reg[fb*8+:8] : smb_fwd_data[fb*8+:8];
    end
  endgenerate
  assign fwd_mask = s2_fwd_mask | smb_fwd_mask;

  // Port front end and S0 choice
  wire s1_port = s1_valid_reg && !s1_retry_reg && !s1_wake_reg && !s1_kill_reg && !s1_uc_reg;
  wire s2_port = s2_valid_reg && !s2_retry_reg && !s2_wake_reg && !s2_kill_reg && !s2_uc_reg;

  rbh_st_port #(
      .NUM_HARTS   (NUM_HARTS),
      .SMB_ENTRIES (SMB_ENTRIES),
      .HOLD_ENTRIES(HOLD_ENTRIES)
  ) u_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_st_valid     (s_st_valid),
      .s_st_ready     (s_st_ready),
      .s_st_addr      (s_st_addr),
      .s_st_be        (s_st_be),
      .s_st_tag       (s_st_tag),
      .s_st_data      (s_st_data),
      .s_st_tx        (s_st_tx),
      .s_st_uc        (s_st_uc),
      .ld_accept      (ld_accept),
      .tx_active      (tx_active),
      .tx_aborted     (tx_aborted),
      .port_hold      (port_hold | drain_hold),
      .abort_point    (abort_point),
      .tag_wait       (st_tag_wait),
      .wb_rsv_ok      (wb_rsv_ok),
      .wb_rsv_room    (wb_rsv_room),
      .wb_rsv_req     (wb_rsv_req),
      .wk_valid       (wk_valid),
      .wk_ready       (wk_ready),
      .wk_line        (wk_line),
      .wk_acc         (wk_acc),
      .hold_pick_valid(hold_pick_valid),
      .hold_pick_hart (hold_pick_hart),
      .hold_pick_tx   (hold_pick_tx),
      .hold_pick_ctag (hold_pick_ctag),
      .hold_pick_dwa  (hold_pick_dwa),
      .hold_pick_be   (hold_pick_be),
      .hold_pick_data (hold_pick_data),
      .retry_go       (retry_go),
      .smb_used       (smb_used),
      .hold_count     (hold_count),
      .s1_valid       (s1_valid_reg),
      .s1_lookup      (st_tag_req),
      .s1_port        (s1_port),
      .s2_valid       (s2_valid_reg),
      .s2_port        (s2_port),
      .port_skid_valid(port_skid_valid),
      .accept_tx      (accept_tx),
      .enter_valid    (s0_valid),
      .enter_retry    (s0_retry),
      .enter_wake     (s0_wake),
      .enter_tx       (s0_tx),
      .enter_kill     (s0_kill),
      .enter_uc       (s0_uc),
      .enter_rsv      (s0_rsv),
      .enter_hart     (s0_hart),
      .enter_ctag     (s0_ctag),
      .enter_dwa      (s0_dwa),
      .enter_be       (s0_be),
      .enter_data     (s0_data)
  );

  // Clean-copy queue
  rbh_st_ccq #(
      .WAYS     (WAYS),
      .SET_W    (SET_W),
      .WAY_W    (WAY_W),
      .WBUF_W   (WBUF_W),
      .SNP_SLOTS(SNP_SLOTS),
      .ENTRIES  (CC_ENTRIES)
  ) u_ccq (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (cc_alloc_valid),
      .alloc_set       (s2_set),
      .alloc_way       (s2_way),
      .alloc_id        (cc_alloc_id),
      .s2_set          (s2_set),
      .line_pend       (cc_pend_way),
      .full            (cc_full),
      .snp_slot_set    (snp_slot_set),
      .snp_slot_way    (snp_slot_way),
      .snp_slot_by_id  (snp_slot_by_id),
      .snp_slot_id     (snp_slot_id),
      .snp_copy_present(snp_copy_present),
      .snp_copy_set    (snp_copy_set),
      .snp_copy_way    (snp_copy_way),
      .snp_copy_read   (snp_copy_read),
      .head_busy       (smb_cc_busy),
      .head_valid      (smb_cc_valid),
      .head_set        (smb_cc_set),
      .head_way        (smb_cc_way),
      .cc_lr_req       (cc_lr_req),
      .cc_lr_set       (cc_lr_set),
      .cc_lr_way       (cc_lr_way),
      .cc_lr_gnt       (cc_lr_gnt),
      .cc_cap_valid    (cc_cap_valid),
      .cc_cap_id       (cc_cap_id),
      .read_valid      (smb_cc_pop),
      .read_set        (smb_cc_pop_set),
      .read_way        (smb_cc_pop_way),
      .vic_set         (vic_set),
      .cc_lock_mask    (cc_lock_mask)
  );

  // Merge buffer fill
  assign smb_fill_valid = perform;
  assign smb_fill_set   = s2_set;
  assign smb_fill_way   = s2_way;
  assign smb_fill_dw    = s2_dw;
  assign smb_fill_be    = s2_be_reg;
  assign smb_fill_data  = s2_data_reg;
  assign smb_fill_hart  = s2_hart_reg;
  assign smb_fill_tx    = s2_tx_reg;
  assign smb_fill_wset  = s2_w_own;
  assign smb_fill_hold  = cc_need || cc_line_pend;

  // Find loads that stopped waiting to replay
  // A load that passes L2 unblocked may still park or replay for another
  // reason, and an uncacheable load never passes the check, so every load
  // response of the hart counts as well.
  wire [NUM_HARTS-1:0] load_passed = ld_resp | ((ldchk_valid && !ldchk_hit) ? hart_oh(
      ldchk_hart
  ) : {NUM_HARTS{1'b0}});

  // Held store buffer
  rbh_st_hold #(
      .NUM_HARTS(NUM_HARTS),
      .DEPTH    (HOLD_ENTRIES),
      .MSHRS    (MSHRS)
  ) u_hold (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (hold_push),
      .push_hart  (s2_hart_reg),
      .push_tx    (s2_tx_reg),
      .push_tag   (s2_ctag_reg),
      .push_dwa   (s2_dwa_reg),
      .push_be    (s2_be_reg),
      .push_data  (s2_data_reg),
      .push_pair  (s1_late_reg),
      .done_slot  (hold_done),
      .again_slot (hold_again),
      .wait_kind  (hold_wait),
      .wait_mshr  (stm_match_oh),
      .mshr_room  (mshr_room),
      .mshr_free  (mshr_free),
      .load_passed(load_passed),
      .rsv_ok     (wb_rsv_ok),
      .abort_point(abort_point),
      .launch     (retry_go),
      .pick_valid (hold_pick_valid),
      .pick_slot  (hold_pick_slot),
      .pick_hart  (hold_pick_hart),
      .pick_tx    (hold_pick_tx),
      .pick_tag   (hold_pick_ctag),
      .pick_dwa   (hold_pick_dwa),
      .pick_be    (hold_pick_be),
      .pick_data  (hold_pick_data),
      .count      (hold_count),
      .slot_live  (hold_live),
      .slot_push  (hold_push_slot),
      .slot_pop   (hold_pop_slot),
      .line_q     (s2_line),
      .line_late  (s2_late_reg),
      .line_need  (need_line),
      .line_hit   (hold_line_hit),
      .line_wait_hit(hold_line_wait),
      .slot_behind(hold_behind),
      .chk_valid  (ldchk_valid),
      .chk_hart   (ldchk_hart),
      .chk_dwa    (ldchk_dwa),
      .chk_be     (ldchk_be),
      .chk_hit    (hold_chk_hit),
      .tx_busy    (hold_tx_busy),
      .drain      (hold_drain),
      .slot_short (hold_short)
  );

  // Drain a replay chain of one doubleword
  // Loads that replay on held stores and stores held for replayed loads keep
  // waiting on each other while new accesses of the hart join them, so both
  // ports of the hart close until those held stores have gone.
  localparam DRAIN_MAX = 16;
  localparam DRAIN_CNT_W = $clog2(DRAIN_MAX + 1);
  localparam DWA_LSB = `RBH_PA_W - DWA_W;

  // Find a port load beside the store entering S0
  wire [NUM_HARTS-1:0] load_beside;
  generate
    for (h = 0; h < NUM_HARTS; h = h + 1) begin : g_beside
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_offset = &{1'b0, ld_addr[h*`RBH_PA_W+:DWA_LSB]};
      /* verilator lint_on UNUSEDSIGNAL */
      assign load_beside[h] = ld_accept[h] && (ld_addr[h*`RBH_PA_W+DWA_LSB+:DWA_W] == s0_dwa);
    end
  endgenerate

  // Start on an early refusal or on a load that replays on a held store
  wire s0_port = s0_valid && !s0_retry && !s0_wake && !s0_kill && !s0_uc;
  wire refuse_meet = ld_refuse && s0_port && sel_hart(
      load_beside, s0_hart
  ) && sel_hart(
      ld_refuse_hart_oh, s0_hart
  ) && (s0_dwa == ld_refuse_dwa);
  wire [NUM_HARTS-1:0] refuse_hart = refuse_meet ? hart_oh(s0_hart) : {NUM_HARTS{1'b0}};
  wire short_push = hold_push && ((hold_wait == `RBH_HOLD_WAIT_NONE) ||
      (hold_wait == `RBH_HOLD_WAIT_LOAD));
  wire check_short = ldchk_valid && (|(hold_chk_hit & ldchk_hold & hold_short) ||
      (s2_older && short_push));
  wire [NUM_HARTS-1:0] check_hart = check_short ? hart_oh(ldchk_hart) : {NUM_HARTS{1'b0}};

  // Keep going while the hart has stores held for loads or for a retry
  wire [NUM_HARTS-1:0] order_hart = (s2_live_early && !s2_wake_reg && order_block) ? hart_oh(
      s2_hart_reg
  ) : {NUM_HARTS{1'b0}};

  reg [NUM_HARTS-1:0] refuse_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      refuse_reg <= {NUM_HARTS{1'b0}};
    end else begin
      refuse_reg <= refuse_hart;
    end
  end

  wire [NUM_HARTS-1:0] drain_start = refuse_hart | check_hart;
  wire [NUM_HARTS-1:0] drain_keep = refuse_reg | order_hart | hold_drain;

  generate
    for (h = 0; h < NUM_HARTS; h = h + 1) begin : g_drain
      reg                    close_reg;
      reg  [DRAIN_CNT_W-1:0] count_reg;
      wire                   want = drain_start[h] || (close_reg && drain_keep[h]);

      // Count closed cycles and stop at the limit
      // The older load can itself wait for a refill, so a closure never
      // outlasts DRAIN_MAX cycles.
      always @(posedge clk) begin
        if (!rst_n) begin
          close_reg <= 1'b0;
          count_reg <= {DRAIN_CNT_W{1'b0}};
        end else if (!want) begin
          close_reg <= 1'b0;
          count_reg <= {DRAIN_CNT_W{1'b0}};
        end else if (count_reg != DRAIN_MAX[DRAIN_CNT_W-1:0]) begin
          close_reg <= 1'b1;
          count_reg <= count_reg + 1'b1;
        end else begin
          close_reg <= 1'b0;
        end
      end

      assign drain_hold[h] = close_reg;
    end
  endgenerate

endmodule
