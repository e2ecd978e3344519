// Store pipe unit testbench
`include "rbh_defs.vh"

// The two-hart run builds this file under its own top name
`ifdef RBH_STPIPE_SMT2
module tb_rbh_stpipe_smt2;

  parameter NUM_HARTS = 2;
`else
module tb_rbh_stpipe;

  parameter NUM_HARTS = 1;
`endif

  localparam SETS = `RBH_SETS_DEF;
  localparam WAYS = `RBH_WAYS_DEF;
  localparam MSHRS = `RBH_MSHRS_DEF;
  localparam WBUF = `RBH_WBUF_DEF;
  localparam SMB_ENTRIES = `RBH_SMB_DEF;
  localparam HOLD_ENTRIES = 8;
  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam TAG_W = `RBH_LINE_W - SET_W;
  localparam MSHR_W = $clog2(MSHRS);
  localparam WBUF_W = $clog2(WBUF);
  localparam HART_W = `RBH_HART_W;
  localparam BANKS = `RBH_BANKS;

  // Testbench model sizes
  localparam POOL_SETS = 4;
  localparam POOL_TAGS = 10;
  localparam TB_MSHRS = 3;
  localparam TB_SLOTS = 4;
  localparam TB_WBUF = 4;

  typedef logic [`RBH_LINE_W-1:0] line_t;
  typedef logic [`RBH_DWA_W-1:0] dwa_t;
  typedef logic [`RBH_LINE_BITS-1:0] ldata_t;

  // DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NUM_HARTS-1:0] s_st_valid, s_st_ready, s_st_tx, s_st_uc;
  logic [NUM_HARTS-1:0] ld_accept = '0;
  logic [  NUM_HARTS*`RBH_PA_W-1:0] s_st_addr;
  logic [  NUM_HARTS*`RBH_BE_W-1:0] s_st_be;
  logic [NUM_HARTS*`RBH_CTAG_W-1:0] s_st_tag;
  logic [NUM_HARTS*`RBH_DATA_W-1:0] s_st_data;
  logic [NUM_HARTS-1:0] m_str_valid, m_str_err;
  logic [NUM_HARTS*`RBH_CTAG_W-1:0] m_str_tag;
  logic [NUM_HARTS-1:0] tx_active, tx_aborted, port_hold, commit_pending, commit_point;
  wire  [NUM_HARTS-1:0] drain_hold;
  logic [NUM_HARTS-1:0] abort_point, st_tx_busy, uc_det, xhart_det;
  line_t uc_line, xhart_line;
  logic st_tag_req, st_tag_commit_prio, st_tag_gnt, st_tag_wait;
  logic [SET_W-1:0] st_tag_set, st_st_set, st_upd_set;
  logic [WAYS*TAG_W-1:0] st_tag_rdata;
  logic [WAYS-1:0] st_st_valid, st_st_unique, st_st_dirty;
  logic [NUM_HARTS*WAYS-1:0] st_st_r, st_st_w;
  logic st_upd_valid;
  logic [WAY_W-1:0] st_upd_way;
  logic [NUM_HARTS-1:0] st_upd_wset;
  logic [BANKS-1:0] smb_aged, smb_rd_req, smb_rd_gnt, smb_wr_req, smb_wr_gnt;
  logic [BANKS*SET_W-1:0] smb_rd_set, smb_wr_set;
  logic [BANKS*WAY_W-1:0] smb_rd_way, smb_wr_way;
  logic [BANKS*64-1:0] smb_wdata, smb_rdata;
  logic smb_fill_valid, smb_fill_tx, smb_fill_wset, smb_fill_hold;
  logic [SET_W-1:0] smb_fill_set, smb_cc_set;
  logic [WAY_W-1:0] smb_fill_way, smb_cc_way;
  logic smb_cc_valid;
  logic [2:0] smb_fill_dw;
  logic [7:0] smb_fill_be, smb_fwd_mask;
  logic [63:0] smb_fill_data, smb_fwd_data;
  logic [HART_W-1:0] smb_fill_hart;
  logic [$clog2(SMB_ENTRIES+1)-1:0] smb_used;
  logic smb_cc_busy, smb_cc_pop;
  logic [SET_W-1:0] smb_cc_pop_set;
  logic [WAY_W-1:0] smb_cc_pop_way;
  logic cc_lr_req, cc_lr_gnt;
  logic [SET_W-1:0] cc_lr_set;
  logic [WAY_W-1:0] cc_lr_way;
  logic ldchk_valid, ldchk_hit, ldchk_fresh;
  logic [HOLD_ENTRIES-1:0] hold_live;
  logic [HART_W-1:0] ldchk_hart;
  dwa_t ldchk_dwa;
  dwa_t s2_dwa;
  logic [7:0] ldchk_be;
  logic fwd_valid;
  logic [SET_W-1:0] fwd_set;
  logic [2:0] fwd_dw;
  logic [WAYS-1:0] fwd_way_oh;
  logic [7:0] fwd_mask;
  logic [63:0] fwd_data;
  logic l2_hit_valid, l2_hit_tx;
  logic [ SET_W-1:0] l2_hit_set;
  logic [ WAY_W-1:0] l2_hit_way;
  logic [HART_W-1:0] l2_hit_hart;
  logic snp_p2_hit, snp_p2_inv;
  logic [SET_W-1:0] snp_p2_set;
  logic [WAY_W-1:0] snp_p2_way;
  logic snp_drain_valid, snp_drain_busy, ev_drain_valid, ev_drain_busy;
  logic [SET_W-1:0] snp_drain_set, ev_drain_set, vic_set;
  logic [WAY_W-1:0] snp_drain_way, ev_drain_way;
  logic [WAYS-1:0] cc_lock_mask;
  logic refill_write, victim_take;
  logic [SET_W-1:0] refill_set, victim_set;
  logic [WAY_W-1:0] refill_way, victim_way;
  logic [WAYS-1:0] victim_valid;
  logic wb_rsv_req, wb_rsv_ok, wb_rsv_rel, cc_alloc_valid, cc_cap_valid;
  logic wb_rsv_room, wb_room_prev;
  line_t cc_alloc_line;
  logic [WBUF_W-1:0] cc_alloc_id, cc_cap_id;
  logic stm_valid, stm_miss, stm_shared, stm_match, stm_park;
  logic [MSHRS-1:0] stm_match_oh, mshr_room;
  logic mshr_free;
  logic [WAY_W-1:0] stm_way;
  line_t stm_line;
  logic [`RBH_ACC_W-1:0] stm_acc, wk_acc;
  logic wk_valid, wk_ready, wkf_valid, wkf_ok;
  line_t wk_line;
  logic [MSHR_W-1:0] wk_id, wkf_id;
  logic [2:0] wk_slot, wkf_slot;
  logic stq_valid;
  line_t stq_line;
  logic [NUM_HARTS-1:0] stq_hit;

  rbh_stpipe #(
      .NUM_HARTS   (NUM_HARTS),
      .SETS        (SETS),
      .WAYS        (WAYS),
      .MSHRS       (MSHRS),
      .WBUF        (WBUF),
      .SMB_ENTRIES (SMB_ENTRIES),
      .HOLD_ENTRIES(HOLD_ENTRIES),
      .SNP_SLOTS   (1)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ld_accept         (ld_accept),
      .ld_addr           ('0),
      .ld_refuse         (1'b0),
      .ld_refuse_hart_oh ('0),
      .ld_refuse_dwa     ('0),
      .ld_resp           ('0),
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
      .commit_early      (commit_point),
      .abort_point       (abort_point),
      .st_tx_busy        (st_tx_busy),
      .st_late_only      (),
      .st_late_now       (),
      .uc_det            (uc_det),
      .uc_line           (uc_line),
      .xhart_det         (xhart_det),
      .xhart_line        (xhart_line),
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
      .ldchk_late        (1'b0),
      .ldchk_hart        (ldchk_hart),
      .ldchk_dwa         (ldchk_dwa),
      .ldchk_be          (ldchk_be),
      .ldchk_hold        (hold_live),
      .ldchk_same_dw     (ldchk_dwa == s2_dwa),
      .ldchk_hit         (ldchk_hit),
      .stchk_dwa         (),
      .hold_live         (hold_live),
      .hold_push_slot    (),
      .hold_pop_slot     (),
      .stblk_valid       (),
      .stblk_hart        (),
      .stblk_dwa         (s2_dwa),
      .stblk_be          (),
      .stblk_slot        (),
      .stblk_direct      (),
      .stblk_hit         (1'b0),
      .smb_fwd_mask      (smb_fwd_mask),
      .smb_fwd_data      (smb_fwd_data),
      .fwd_mask          (fwd_mask),
      .fwd_data          (fwd_data),
      .l2_hit_valid      (l2_hit_valid),
      .l2_hit_set        (l2_hit_set),
      .l2_hit_way        (l2_hit_way),
      .l2_hit_tx         (l2_hit_tx),
      .l2_hit_hart       (l2_hit_hart),
      .snp_p2_hit        (snp_p2_hit),
      .snp_p2_inv        (snp_p2_inv),
      .snp_p2_set        (snp_p2_set),
      .snp_p2_way        (snp_p2_way),
      .snp_slot_set      (snp_drain_set),
      .snp_slot_way      (snp_drain_way),
      .snp_slot_by_id    ('0),
      .snp_slot_id       ('0),
      .snp_copy_present  (),
      .snp_copy_set      (),
      .snp_copy_way      (),
      .snp_copy_read     ('0),
      .vic_set           (vic_set),
      .cc_lock_mask      (cc_lock_mask),
      .wb_rsv_req        (wb_rsv_req),
      .wb_rsv_ok         (wb_rsv_ok),
      .wb_rsv_room       (wb_rsv_room),
      .wb_rsv_rel        (wb_rsv_rel),
      .cc_alloc_valid    (cc_alloc_valid),
      .cc_alloc_line     (cc_alloc_line),
      .cc_alloc_hart     (),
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
      .mshr_room         (mshr_room),
      .mshr_free         (mshr_free),
      .wk_valid          (wk_valid),
      .wk_ready          (wk_ready),
      .wk_line           (wk_line),
      .wk_acc            (wk_acc),
      .wk_id             (wk_id),
      .wk_slot           (wk_slot),
      .wkf_valid         (wkf_valid),
      .wkf_id            (wkf_id),
      .wkf_slot          (wkf_slot),
      .wkf_ok            (wkf_ok),
      .stq_valid         (stq_valid),
      .stq_line          (stq_line),
      .stq_hit           (stq_hit)
  );

  rbh_st_smb #(
      .NUM_HARTS(NUM_HARTS),
      .WAYS     (WAYS),
      .SET_W    (SET_W),
      .WAY_W    (WAY_W),
      .ENTRIES  (SMB_ENTRIES),
      .SNP_SLOTS(1)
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
      .snp_drain_copy (1'b0),
      .ev_drain_valid (ev_drain_valid),
      .ev_drain_set   (ev_drain_set),
      .ev_drain_way   (ev_drain_way),
      .ev_drain_busy  (ev_drain_busy),
      // Tie the snoop line-read forwarding off, because the snoop model
      // reads its line only after the drain has emptied the way
      .snp_lr_valid   (1'b0),
      .snp_lr_set     ('0),
      .snp_lr_way     ('0),
      .snp_lr_held    (1'b0),
      .line_fwd_mask  (),
      .line_fwd_data  (),
      .copy_fwd_mask  (),
      .copy_fwd_data  (),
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

  // Feed the line checker from the testbench models
  // The snoop model locks its way from P2 until its drain ends. Refills are
  // written without arbitration, so request and grant are one pulse.
  rbh_st_line_sva #(
      .SMB_ENTRIES(SMB_ENTRIES),
      .WAYS       (WAYS),
      .SET_W      (SET_W),
      .WAY_W      (WAY_W),
      .TAG_W      (TAG_W),
      .SNP_CREDITS(1)
  ) u_st_line_sva (
      .clk          (clk),
      .rst_n        (rst_n),
      .smb_valid    (u_smb.valid_reg),
      .smb_fill_new (u_smb.fill_new),
      .smb_set      (u_smb.set_reg),
      .smb_way      (u_smb.way_reg),
      .s2_set       (dut.s2_set),
      .s2_tag       (dut.s2_tag),
      .s2_tag_ok_reg(dut.s2_tag_ok_reg),
      .st_st_valid  (st_st_valid),
      .st_tag_rdata (st_tag_rdata),
      .cc_valid     (dut.u_ccq.valid_reg),
      .cc_set       (dut.u_ccq.set_reg),
      .cc_way       (dut.u_ccq.way_reg),
      .snp_lock     (snp_drain_valid),
      .snp_set      (snp_drain_set),
      .snp_way      (snp_drain_way),
      .rf_req       (refill_write),
      .rf_gnt       (refill_write),
      .rf_set       (refill_set),
      .rf_way       (refill_way),
      .vic_take     (victim_take),
      .vic_set      (victim_set),
      .vic_way      (victim_way),
      .vic_st_valid (victim_valid)
  );

  always #5 clk = ~clk;

  // ------------------------------------------------------------------
  // Reference memory
  // ------------------------------------------------------------------

  logic [63:0] cur_mem[dwa_t];  // every performed store applied
  logic [63:0] com_mem[dwa_t];  // transactional stores applied at commit only
  ldata_t home_mem[line_t];

  function automatic logic [63:0] init_dw(dwa_t dwa);
    return {dwa[31:0] ^ 32'h5A17_C3E1, ~dwa[31:0] + 32'h0101_0101};
  endfunction

  function automatic logic [63:0] get_cur(dwa_t dwa);
    return cur_mem.exists(dwa) ? cur_mem[dwa] : init_dw(dwa);
  endfunction

  function automatic logic [63:0] get_com(dwa_t dwa);
    return com_mem.exists(dwa) ? com_mem[dwa] : init_dw(dwa);
  endfunction

  function automatic ldata_t get_home(line_t line);
    ldata_t value;
    if (home_mem.exists(line)) return home_mem[line];
    for (int k = 0; k < 8; k++) value[k*64+:64] = init_dw({line, k[2:0]});
    return value;
  endfunction

  function automatic ldata_t cur_line(line_t line);
    ldata_t value;
    for (int k = 0; k < 8; k++) value[k*64+:64] = get_cur({line, k[2:0]});
    return value;
  endfunction

  function automatic ldata_t com_line(line_t line);
    ldata_t value;
    for (int k = 0; k < 8; k++) value[k*64+:64] = get_com({line, k[2:0]});
    return value;
  endfunction

  function automatic logic [63:0] merge_be(logic [63:0] old, logic [63:0] data, logic [7:0] be);
    logic [63:0] value = old;
    for (int k = 0; k < 8; k++) if (be[k]) value[k*8+:8] = data[k*8+:8];
    return value;
  endfunction

  // ------------------------------------------------------------------
  // Cache arrays model
  // ------------------------------------------------------------------

  logic [TAG_W-1:0] tag_mem[SETS][WAYS];
  bit st_v[SETS][WAYS];
  bit st_u[SETS][WAYS];
  bit st_d[SETS][WAYS];
  bit st_r[NUM_HARTS][SETS][WAYS];
  bit st_w[NUM_HARTS][SETS][WAYS];
  logic [63:0] data_mem[SETS][WAYS][BANKS];

  logic [WAYS*TAG_W-1:0] tag_rdata_q;
  logic [BANKS*64-1:0] smb_rdata_q;
  bit tag_gnt_rand;
  bit tag_write_rand;
  bit [BANKS-1:0] bank_free_rand;
  bit [BANKS-1:0] rd_free_rand;
  bit cc_gnt_rand;

  assign st_tag_rdata = tag_rdata_q;
  assign smb_rdata = smb_rdata_q;
  assign cc_lr_gnt = cc_lr_req && cc_gnt_rand;

  // Pace copy-B allocation tag writes
  // As in the MSHR tag stage, a new write is asked for two cycles after the
  // last grant at the earliest. The store pipe's wait bounds rely on that gap.
  // The write takes copy B while no store looks up or once it has waited four
  // cycles, as in the arrays.
  logic tw_b_req;
  logic [2:0] tw_b_age;
  wire tw_b_overdue = (tw_b_age == 3'd4) && !st_tag_commit_prio;
  wire tw_b_gnt = tw_b_req && (!st_tag_req || tw_b_overdue);
  assign st_tag_wait = (tw_b_age != 3'd0);
  assign st_tag_gnt = st_tag_req && !(tw_b_req && tw_b_overdue) &&
      (tag_gnt_rand || st_tag_commit_prio);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tw_b_req <= 1'b0;
      tw_b_age <= 3'd0;
    end else begin
      tw_b_req <= tw_b_req ? !tw_b_gnt : tag_write_rand;
      if (!tw_b_req || tw_b_gnt) tw_b_age <= 3'd0;
      else if (tw_b_age != 3'd4) tw_b_age <= tw_b_age + 3'd1;
    end
  end

  // Grant merge-buffer operations per macro, the write first on a shared way
  always_comb begin
    smb_wr_gnt = smb_wr_req & (bank_free_rand | smb_aged) & {BANKS{!cc_lr_gnt}};
    smb_rd_gnt = smb_rd_req & (rd_free_rand | smb_aged) & {BANKS{!cc_lr_gnt}};
    for (int b = 0; b < BANKS; b++) begin
      if (smb_wr_gnt[b] && smb_rd_way[b*WAY_W+:WAY_W] == smb_wr_way[b*WAY_W+:WAY_W])
        smb_rd_gnt[b] = 1'b0;
    end
  end

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      st_st_valid[w]  = st_v[st_st_set][w];
      st_st_unique[w] = st_u[st_st_set][w];
      st_st_dirty[w]  = st_d[st_st_set][w];
      for (int h = 0; h < NUM_HARTS; h++) begin
        st_st_r[h*WAYS+w] = st_r[h][st_st_set][w];
        st_st_w[h*WAYS+w] = st_w[h][st_st_set][w];
      end
    end
  end

  function automatic int find_way(line_t line);
    for (int w = 0; w < WAYS; w++) begin
      if (st_v[line[SET_W-1:0]][w] && tag_mem[line[SET_W-1:0]][w] == line[`RBH_LINE_W-1:SET_W])
        return w;
    end
    return -1;
  endfunction

  function automatic ldata_t ram_line(int set, int way);
    ldata_t value;
    for (int k = 0; k < BANKS; k++) value[k*64+:64] = data_mem[set][way][k];
    return value;
  endfunction

  function automatic bit any_w(int set, int way);
    for (int h = 0; h < NUM_HARTS; h++) if (st_w[h][set][way]) return 1;
    return 0;
  endfunction

  // ------------------------------------------------------------------
  // Scoreboard of accepted stores
  // ------------------------------------------------------------------

  typedef struct {
    bit live;
    bit tx;
    bit drop;
    bit err;
    bit parked;
    dwa_t dwa;
    logic [7:0] be;
    logic [63:0] data;
    longint acc_cycle;
    longint resp_cycle;
  } rec_t;

  rec_t sb[NUM_HARTS][32];

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int errors_shown = 0;

  task automatic fail(string msg);
    failed++;
    if (errors_shown < 20) $display("[%0d] FAIL: %s", cycle, msg);
    errors_shown++;
  endtask

  task automatic check(bit ok, string msg);
    if (ok) passed++;
    else fail(msg);
  endtask

  // ------------------------------------------------------------------
  // MSHR, wbuf and transaction models
  // ------------------------------------------------------------------

  typedef struct {
    bit hart;
    logic [4:0] tag;
    bit tx;
    logic [2:0] dw;
    logic [7:0] be;
    logic [63:0] data;
  } acc_t;

  // Entry phases: 0 victim choice, 2 drain and evict, 5 refill, 3 wake-ups, 4 upgrade
  bit m_v[TB_MSHRS];
  line_t m_line[TB_MSHRS];
  int m_phase[TB_MSHRS];
  int m_timer[TB_MSHRS];
  int m_way[TB_MSHRS];
  bit m_inflight[TB_MSHRS];
  acc_t mq[TB_MSHRS][$];

  bit wb_v[TB_WBUF];
  bit wb_cap[TB_WBUF];
  line_t wb_line[TB_WBUF];
  ldata_t wb_expect[TB_WBUF];
  int wb_timer[TB_WBUF];
  int wb_rsv = 0;
  bit wb_ok_rand;

  // Transaction state per hart: 0 idle, 1 active, 2 aborted
  int tstate[NUM_HARTS];
  bit [NUM_HARTS-1:0] abort_req;
  bit [NUM_HARTS-1:0] want_commit;
  bit ws[logic [`RBH_LINE_W:0]];  // {hart, line} of write-set lines
  int aborted_timer[NUM_HARTS];
  int aborts = 0;
  int commits = 0;
  int cc_checks = 0;
  int xhart_r_checks = 0;
  int xhart_dw_meets = 0;
  int both_accepted = 0;
  int both_same_line = 0;
  int same_dw_writes = 0;

  function automatic int free_wb();
    int n = 0;
    for (int i = 0; i < TB_WBUF; i++) if (!wb_v[i]) n++;
    return n;
  endfunction

  always_comb begin
    cc_alloc_id = '0;
    for (int i = TB_WBUF - 1; i >= 0; i--) if (!wb_v[i]) cc_alloc_id = i[WBUF_W-1:0];
  end
  // Keep a promised reservation for one cycle, as the write-back buffer does
  assign wb_rsv_ok = (wb_ok_rand || wb_room_prev) && (free_wb() - wb_rsv > 0);
  assign wb_rsv_room = free_wb() - wb_rsv > 2;
  always_ff @(posedge clk) wb_room_prev <= rst_n && wb_rsv_room;

  // MSHR park decision
  bit park_rand;
  always_comb begin
    stm_match = 1'b0;
    stm_park  = 1'b0;
    stm_match_oh = '0;
    if (stm_valid) begin
      int hit_e;
      bit free_e;
      hit_e  = -1;
      free_e = 0;
      for (int e = 0; e < TB_MSHRS; e++) begin
        if (m_v[e] && m_line[e] == stm_line) hit_e = e;
        if (!m_v[e]) free_e = 1;
      end
      if (hit_e >= 0) begin
        stm_match = 1'b1;
        stm_match_oh[hit_e] = 1'b1;
        stm_park  = park_rand && (mq[hit_e].size() < TB_SLOTS);
      end else if (stm_miss || stm_shared) begin
        stm_park = park_rand && free_e;
      end
    end
  end

  // Entries with a free slot, and any free entry
  always_comb begin
    mshr_room = '1;
    mshr_free = 1'b0;
    for (int e = 0; e < TB_MSHRS; e++) begin
      mshr_room[e] = !m_v[e] || mq[e].size() < TB_SLOTS;
      if (!m_v[e]) mshr_free = 1'b1;
    end
  end

  // Wake-up register
  logic wk_valid_q;
  line_t wk_line_q;
  logic [`RBH_ACC_W-1:0] wk_acc_q;
  int wk_entry_q;
  assign wk_valid = wk_valid_q;
  assign wk_line = wk_line_q;
  assign wk_acc = wk_acc_q;
  assign wk_id = wk_entry_q[MSHR_W-1:0];
  assign wk_slot = 3'd0;

  // Snooper
  int snp_phase = 0;  // 0 idle, 1 draining
  int snp_set_q, snp_way_q;
  bit snp_dirty_q;
  line_t snp_line_q;

  // Store driver per hart
  typedef struct {
    bit v;
    dwa_t dwa;
    logic [7:0] be;
    logic [63:0] data;
    logic [4:0] tag;
    bit tx;
    bit uc;
  } req_t;
  req_t req[NUM_HARTS];
  int tx_left[NUM_HARTS];

  // Knobs
  int p_tag_gnt = 90;
  int p_tag_write = 30;
  int p_bank = 60;
  int p_cc = 60;
  int p_park = 85;
  int p_wb = 90;
  int p_snoop = 0;
  int p_tx = 0;
  int p_abort = 0;
  int p_uc = 0;
  int p_full = 30;
  int p_burst = 0;
  int p_store = 80;
  bit gen_on = 0;
  bit pool_hits_only = 0;
  int accepted = 0;

  // Pool addresses
  function automatic line_t pool_line(int idx);
    int set = idx % POOL_SETS;
    int tag = idx / POOL_SETS;
    return {tag[TAG_W-1:0], set[SET_W-1:0]};
  endfunction

  dwa_t burst_dwa[NUM_HARTS];

  // A tag is reused only after the deferred load checks have seen its end
  function automatic bit tag_busy(int h, int tag);
    return sb[h][tag].live || (cycle - sb[h][tag].resp_cycle < 4);
  endfunction

  task automatic new_req(int h);
    int tag = -1;
    int start = $urandom_range(0, 31);
    for (int k = 0; k < 32; k++) begin
      if (!tag_busy(h, (start + k) % 32)) begin
        tag = (start + k) % 32;
        break;
      end
    end
    if (tag < 0) return;
    req[h].v   = 1;
    req[h].tag = tag[4:0];
    if ($urandom_range(0, 99) < p_burst) begin
      req[h].dwa = burst_dwa[h];
      req[h].be  = 8'h01 << $urandom_range(0, 7);
    end else begin
      int lines = pool_hits_only ? POOL_SETS * WAYS : POOL_SETS * POOL_TAGS;
      req[h].dwa = {pool_line($urandom_range(0, lines - 1)), 3'($urandom_range(0, 7))};
      if ($urandom_range(0, 99) < p_full) req[h].be = 8'hff;
      else if ($urandom_range(0, 1)) req[h].be = 8'h01 << $urandom_range(0, 7);
      else req[h].be = 8'($urandom_range(1, 255));
      if ($urandom_range(0, 99) < 5) burst_dwa[h] = req[h].dwa;
    end
    req[h].data = {$urandom, $urandom};
    req[h].tx   = (tstate[h] != 0) || ($urandom_range(0, 99) < 2);
    req[h].uc   = ($urandom_range(0, 99) < p_uc);
  endtask

  // ------------------------------------------------------------------
  // Snapshot of one cycle, taken at the falling edge
  // ------------------------------------------------------------------

  logic [NUM_HARTS-1:0] q_acc, q_resp, q_resp_err, q_abort_point, q_commit_point, q_busy;
  logic [NUM_HARTS-1:0] q_uc_det, q_xhart_det;
  logic [NUM_HARTS*5-1:0] q_resp_tag;
  logic q_upd, q_tag_req, q_tag_gnt, q_tag_meet, q_tag_taken, q_cc_req, q_cc_gnt, q_cc_cap, q_cc_alloc;
  logic q_rsv_req, q_rsv_rel, q_stm_valid, q_stm_park, q_wk_take, q_wkf, q_wkf_ok;
  logic q_ev_busy, q_snp_busy, q_ldchk_hit, q_ldchk_valid;
  logic [SET_W-1:0] q_upd_set, q_tag_set, q_cc_set;
  logic [WAY_W-1:0] q_upd_way, q_cc_way;
  logic [HART_W-1:0] q_upd_hart;
  logic [NUM_HARTS-1:0] q_tx_active;
  logic [NUM_HARTS-1:0] q_upd_wset;
  logic [BANKS-1:0] q_smb_rd, q_smb_wr;
  logic [BANKS*SET_W-1:0] q_smb_rd_set, q_smb_wr_set;
  logic [BANKS*WAY_W-1:0] q_smb_rd_way, q_smb_wr_way;
  logic [BANKS*64-1:0] q_smb_wdata;
  ldata_t q_line_rdata;
  logic [WBUF_W-1:0] q_cc_id, q_cap_id;
  line_t q_cc_line, q_stm_line;
  logic [`RBH_ACC_W-1:0] q_stm_acc;
  logic [MSHR_W-1:0] q_wkf_id;
  logic [7:0] q_fwd_mask;
  logic [63:0] q_fwd_data;
  logic [WAYS-1:0] q_lock;
  ldata_t line_rdata_q;
  logic q_snp_p2;
  logic q_s1_chk, q_s2_chk, q_fifo_chk;

  task automatic snap();
    q_acc = s_st_valid & s_st_ready;
    if (NUM_HARTS > 1 && &q_acc) begin
      both_accepted++;
      if (s_st_addr[6+:`RBH_LINE_W] == s_st_addr[(NUM_HARTS-1)*`RBH_PA_W+6+:`RBH_LINE_W]) both_same_line++;
    end
    q_resp = m_str_valid;
    q_resp_err = m_str_err;
    q_resp_tag = m_str_tag;
    q_abort_point = abort_point;
    q_commit_point = commit_point;
    q_busy = st_tx_busy;
    q_uc_det = uc_det;
    q_xhart_det = xhart_det;
    q_upd = st_upd_valid;
    q_upd_set = st_upd_set;
    q_upd_way = st_upd_way;
    q_upd_hart = stm_acc[`RBH_ACC_HART];
    q_tx_active = tx_active;
    q_upd_wset = st_upd_wset;
    q_tag_req = st_tag_req;
    q_tag_gnt = st_tag_gnt;
    q_tag_meet = st_tag_req && tw_b_req;
    q_tag_taken = q_tag_meet && tw_b_overdue;
    q_tag_set = st_tag_set;
    q_smb_rd = smb_rd_req & smb_rd_gnt;
    q_smb_wr = smb_wr_req & smb_wr_gnt;
    q_smb_rd_set = smb_rd_set;
    q_smb_rd_way = smb_rd_way;
    q_smb_wr_set = smb_wr_set;
    q_smb_wr_way = smb_wr_way;
    q_smb_wdata = smb_wdata;
    q_cc_req = cc_lr_req;
    q_cc_gnt = cc_lr_gnt;
    q_cc_set = cc_lr_set;
    q_cc_way = cc_lr_way;
    q_cc_cap = cc_cap_valid;
    q_cap_id = cc_cap_id;
    q_cc_alloc = cc_alloc_valid;
    q_cc_id = cc_alloc_id;
    q_cc_line = cc_alloc_line;
    q_rsv_req = wb_rsv_req;
    q_rsv_rel = wb_rsv_rel;
    q_stm_valid = stm_valid;
    q_stm_park = stm_park;
    q_stm_line = stm_line;
    q_stm_acc = stm_acc;
    q_wk_take = wk_valid && wk_ready;
    q_wkf = wkf_valid;
    q_wkf_ok = wkf_ok;
    q_wkf_id = wkf_id;
    q_ev_busy = ev_drain_busy;
    q_snp_busy = snp_drain_busy;
    q_ldchk_hit = ldchk_hit;
    q_s1_chk = ldchk_fresh;
    q_s2_chk = dut.s2_older;
    q_fifo_chk = dut.held_older;
    q_ldchk_valid = ldchk_valid;
    q_fwd_mask = fwd_mask;
    q_fwd_data = fwd_data;
    q_lock = cc_lock_mask;
    q_snp_p2 = snp_p2_hit;
  endtask

  // ------------------------------------------------------------------
  // Per-cycle model update, just after the rising edge
  // ------------------------------------------------------------------

  typedef struct {
    longint cycle;
    int hart;
    dwa_t dwa;
    logic [7:0] be;
    bit hit;
    bit s1_hit;
    bit s2_hit;
    bit fifo_hit;
  } chk_t;
  chk_t chk_q[$];
  int ldchk_checks = 0;

  // Expected value check of the store responded in this cycle
  bit fwd_armed;
  int fwd_hart_q;
  logic [4:0] fwd_tag_q;

  task automatic process();
    // Keep store lookups from waiting tag writes
    // The store pipe leaves S1 empty for a waiting write before it is due.
    if (q_tag_meet) check(!q_tag_taken, "an overdue copy-B tag write took a store lookup");

    // Responses first, in performing order
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (q_resp[h]) begin
        int   t = q_resp_tag[h*5+:5];
        rec_t r = sb[h][t];
        check(r.live && !r.drop, $sformatf("response for tag %0d hart %0d not expected", t, h));
        if (r.live) begin
          check(q_resp_err[h] == r.err, $sformatf("error flag of tag %0d", t));
          if (!r.err) begin
            // Older overlapping stores of the hart must have responded already
            for (int k = 0; k < 32; k++) begin
              if (k != t && sb[h][k].live && !sb[h][k].drop && !sb[h][k].err &&
                  sb[h][k].dwa == r.dwa && (sb[h][k].be & r.be) != 0 &&
                  sb[h][k].acc_cycle < r.acc_cycle)
                fail($sformatf("store tag %0d performed before older tag %0d", t, k));
            end
            cur_mem[r.dwa] = merge_be(get_cur(r.dwa), r.data, r.be);
            if (!r.tx) com_mem[r.dwa] = merge_be(get_com(r.dwa), r.data, r.be);
            else ws[{h[0], r.dwa[`RBH_DWA_W-1:3]}] = 1;
            if (fwd_armed && fwd_hart_q == h && fwd_tag_q == t) begin
              int way = find_way(r.dwa[`RBH_DWA_W-1:3]);
              logic [63:0] view;
              if (way >= 0) begin
                view = merge_be(data_mem[r.dwa[3+:SET_W]][way][r.dwa[2:0]], q_fwd_data, q_fwd_mask);
                check(view == get_cur(r.dwa), $sformatf(
                      "doubleword %h reads %h, expected %h", r.dwa, view, get_cur(r.dwa)));
              end
            end
          end
          sb[h][t].live = 0;
          sb[h][t].resp_cycle = cycle;
        end
      end
    end

    // Clean-copy allocation snapshot, before this cycle's store is applied
    if (q_cc_alloc) begin
      int id = q_cc_id;
      check(!wb_v[id] && wb_rsv > 0, "clean-copy entry without reservation");
      wb_v[id] = 1;
      wb_cap[id] = 0;
      wb_line[id] = q_cc_line;
      wb_expect[id] = cur_line(q_cc_line);
      wb_timer[id] = $urandom_range(5, 30);
      wb_rsv--;
    end
    if (q_rsv_req) wb_rsv++;
    if (q_rsv_rel) begin
      check(wb_rsv > 0, "reservation released without one pending");
      wb_rsv--;
    end
    if (q_cc_cap) begin
      int id = q_cap_id;
      check(wb_v[id] && !wb_cap[id], "capture for an idle wbuf entry");
      check(line_rdata_q == wb_expect[id], $sformatf(
            "clean copy of line %h differs from pre-transaction data", wb_line[id]));
      cc_checks++;
      wb_cap[id] = 1;
      home_mem[wb_line[id]] = line_rdata_q;
    end
    for (int i = 0; i < TB_WBUF; i++) begin
      if (wb_v[i] && wb_cap[i]) begin
        if (wb_timer[i] > 0) wb_timer[i]--;
        else wb_v[i] = 0;
      end
    end

    // Accepted stores
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (q_acc[h]) begin
        int t = req[h].tag;
        check(!sb[h][t].live, "tag reused while live");
        sb[h][t].live = 1;
        sb[h][t].dwa = req[h].dwa;
        sb[h][t].be = req[h].be;
        sb[h][t].data = req[h].data;
        sb[h][t].acc_cycle = cycle;
        sb[h][t].parked = 0;
        sb[h][t].resp_cycle = cycle + 1000000;
        sb[h][t].tx = req[h].tx && tstate[h] == 1;
        sb[h][t].drop = req[h].tx && tstate[h] == 2;
        sb[h][t].err = req[h].uc && !(req[h].tx && tstate[h] != 0);
        if (req[h].uc && req[h].tx && tstate[h] == 1) sb[h][t].drop = 1;
        if (sb[h][t].drop) begin
          sb[h][t].live = 0;
          sb[h][t].resp_cycle = cycle;
        end
        req[h].v = 0;
        accepted++;
        if (tx_left[h] > 0 && req[h].tx) tx_left[h]--;
      end
    end

    // Abort detections from the pipe
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (q_uc_det[h]) begin
        check(tstate[h] == 1, "uncacheable abort outside a transaction");
        abort_req[h] = 1;
      end
      if (q_xhart_det[h]) abort_req[h] = 1;
    end

    // Check a performed store against the other hart's live sets
    // It must never perform on a write-set line, and on a read-set line it
    // aborts that hart in the same cycle.
    if (q_upd) begin
      for (int o = 0; o < NUM_HARTS; o++) begin
        if (o == int'(q_upd_hart) || !q_tx_active[o] || q_abort_point[o] || q_commit_point[o])
          continue;
        check(!st_w[o][q_upd_set][q_upd_way], $sformatf(
              "hart %0d store performed on a write-set line of hart %0d", q_upd_hart, o));
        if (st_r[o][q_upd_set][q_upd_way]) begin
          check(q_xhart_det[o], $sformatf(
                "hart %0d store on a read-set line of hart %0d did not abort it", q_upd_hart, o));
          xhart_r_checks++;
        end
      end
    end

    // Store updates of line state
    if (q_upd) begin
      check(st_v[q_upd_set][q_upd_way] && st_u[q_upd_set][q_upd_way],
            "store performed on a line that is not unique");
      st_d[q_upd_set][q_upd_way] = 1;
      for (int h = 0; h < NUM_HARTS; h++) if (q_upd_wset[h]) st_w[h][q_upd_set][q_upd_way] = 1;
    end

    // Tag copy B and merge-buffer bank operations
    if (q_tag_req && q_tag_gnt) begin
      for (int w = 0; w < WAYS; w++) tag_rdata_q[w*TAG_W+:TAG_W] = tag_mem[q_tag_set][w];
    end
    for (int b = 0; b < BANKS; b++) begin
      if (q_smb_rd[b]) begin
        smb_rdata_q[b*64+:64] =
            data_mem[q_smb_rd_set[b*SET_W+:SET_W]][q_smb_rd_way[b*WAY_W+:WAY_W]][b];
      end
      if (q_smb_wr[b]) begin
        data_mem[q_smb_wr_set[b*SET_W+:SET_W]][q_smb_wr_way[b*WAY_W+:WAY_W]][b] =
            q_smb_wdata[b*64+:64];
      end
    end
    if (q_cc_gnt) line_rdata_q = ram_line(q_cc_set, q_cc_way);

    // Park and wake-up traffic
    if (q_stm_valid && q_stm_park) begin
      int   e = -1;
      acc_t a;
      int   h = q_stm_acc[`RBH_ACC_HART];
      int   t = q_stm_acc[`RBH_ACC_TAG];
      for (int k = 0; k < TB_MSHRS; k++) if (m_v[k] && m_line[k] == q_stm_line) e = k;
      if (e < 0) begin
        for (int k = TB_MSHRS - 1; k >= 0; k--) if (!m_v[k]) e = k;
        m_v[e] = 1;
        m_line[e] = q_stm_line;
        m_inflight[e] = 0;
        mq[e].delete();
        m_timer[e] = $urandom_range(4, 20);
        m_way[e]   = find_way(q_stm_line);
        m_phase[e] = (m_way[e] >= 0) ? 4 : 0;
      end
      a.hart = h;
      a.tag  = t;
      a.tx   = q_stm_acc[`RBH_ACC_TX];
      a.dw   = q_stm_acc[`RBH_ACC_DW];
      a.be   = q_stm_acc[`RBH_ACC_BE];
      a.data = q_stm_acc[`RBH_ACC_DATA];
      mq[e].push_back(a);
      sb[h][t].parked = 1;
    end
    if (q_wk_take) begin
      m_inflight[wk_entry_q] = 1;
      wk_valid_q = 0;
    end
    if (q_wkf) begin
      int e = q_wkf_id;
      check(m_v[e] && m_inflight[e], "wake-up outcome without a wake-up");
      m_inflight[e] = 0;
      if (q_wkf_ok) begin
        acc_t a = mq[e].pop_front();
        sb[a.hart][a.tag].parked = 0;
      end else begin
        int way = find_way(m_line[e]);
        m_timer[e] = $urandom_range(2, 8);
        if (way < 0) m_phase[e] = 0;
        else if (!st_u[m_line[e][SET_W-1:0]][way]) begin
          m_phase[e] = 4;
          m_way[e]   = way;
        end
      end
    end

    // Transaction points seen in the last cycle
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (q_abort_point[h]) begin
        aborts++;
        for (int s = 0; s < SETS; s++) begin
          for (int w = 0; w < WAYS; w++) begin
            if (st_w[h][s][w]) st_v[s][w] = 0;
            st_w[h][s][w] = 0;
            st_r[h][s][w] = 0;
          end
        end
        begin
          logic [`RBH_LINE_W:0] keys[$];
          foreach (ws[key]) if (key[`RBH_LINE_W] == h[0]) keys.push_back(key);
          foreach (keys[i]) begin
            line_t l = keys[i][`RBH_LINE_W-1:0];
            for (int k = 0; k < 8; k++) cur_mem[{l, k[2:0]}] = get_com({l, k[2:0]});
            ws.delete(keys[i]);
          end
        end
        for (int t = 0; t < 32; t++) begin
          if (sb[h][t].live && sb[h][t].tx) begin
            // A discarded store is still in the pipe during the abort cycle
            sb[h][t].live = 0;
            sb[h][t].resp_cycle = cycle + 1;
          end
        end
        for (int e = 0; e < TB_MSHRS; e++) begin
          if (m_v[e]) begin
            acc_t keep[$];
            foreach (mq[e][i]) begin
              if ((i == 0 && m_inflight[e]) || !(mq[e][i].tx && mq[e][i].hart == h))
                keep.push_back(mq[e][i]);
            end
            if (wk_valid_q && wk_entry_q == e && !m_inflight[e] &&
                (keep.size() == 0 || keep[0] != mq[e][0]))
              wk_valid_q = 0;
            mq[e] = keep;
          end
        end
        tstate[h] = 2;
        aborted_timer[h] = $urandom_range(3, 12);
        abort_req[h] = 0;
        want_commit[h] = 0;
      end
      if (q_commit_point[h]) begin
        commits++;
        for (int s = 0; s < SETS; s++) begin
          for (int w = 0; w < WAYS; w++) begin
            st_w[h][s][w] = 0;
            st_r[h][s][w] = 0;
          end
        end
        begin
          logic [`RBH_LINE_W:0] keys[$];
          foreach (ws[key]) if (key[`RBH_LINE_W] == h[0]) keys.push_back(key);
          foreach (keys[i]) begin
            line_t l = keys[i][`RBH_LINE_W-1:0];
            for (int k = 0; k < 8; k++) com_mem[{l, k[2:0]}] = get_cur({l, k[2:0]});
            ws.delete(keys[i]);
          end
        end
        tstate[h] = 0;
        want_commit[h] = 0;
      end
    end

    // Deferred load-check results
    while (chk_q.size() > 0 && chk_q[0].cycle <= cycle - 2) begin
      chk_t c = chk_q.pop_front();
      bit   must = 0;
      bit   may = 0;
      for (int t = 0; t < 32; t++) begin
        rec_t r = sb[c.hart][t];
        bit   overlap = (r.dwa == c.dwa) && ((r.be & c.be) != 0);
        bit   older = r.acc_cycle <= c.cycle - 2;
        bit   open = r.live || (r.resp_cycle >= c.cycle + 1);
        if (overlap && older && open && !r.drop) may = 1;
        if (overlap && older && r.live && !r.parked && !r.err && !r.drop) must = 1;
      end
      if (must && c.s1_hit) check(c.hit, $sformatf("load check missed an older store to %h", c.dwa));
      if (c.hit) check(may, $sformatf("load check hit with no older store to %h", c.dwa));
      if (c.hit && !may) begin
        for (int t = 0; t < 32; t++)
        if (sb[c.hart][t].dwa == c.dwa)
          $display(
              "  tag %0d be %h acc %0d resp %0d live %0d drop %0d (check cycle %0d be %h)",
              t,
              sb[c.hart][t].be,
              sb[c.hart][t].acc_cycle,
              sb[c.hart][t].resp_cycle,
              sb[c.hart][t].live,
              sb[c.hart][t].drop,
              c.cycle,
              c.be
          );
        $display("  fresh %0d hit from S2 %0d hold FIFO %0d", c.s1_hit, c.s2_hit, c.fifo_hit);
      end
      ldchk_checks++;
    end
    if (q_ldchk_valid) begin
      chk_t c;
      c.cycle = cycle;
      c.hart = ldchk_hart;
      c.dwa = ldchk_dwa;
      c.be = ldchk_be;
      c.hit = q_ldchk_hit;
      c.s1_hit = q_s1_chk;
      c.s2_hit = q_s2_chk;
      c.fifo_hit = q_fifo_chk;
      chk_q.push_back(c);
    end
  endtask

  // Read the valid bits of the victim set in the cycle of the choice
  always_comb begin
    for (int w = 0; w < WAYS; w++) victim_valid[w] = st_v[victim_set][w];
  end

  // MSHR progress, evictions and refills
  task automatic mshr_step();
    int alloc_e = -1;
    refill_write = 0;
    victim_take  = 0;
    for (int e = 0; e < TB_MSHRS; e++) begin
      if (!m_v[e]) continue;
      if (m_timer[e] > 0) begin
        m_timer[e]--;
        continue;
      end
      case (m_phase[e])
        0:
        if (alloc_e < 0) begin
          int set = m_line[e][SET_W-1:0];
          int cand[$];
          bit busy_way = 0;
          alloc_e = e;
          if (find_way(m_line[e]) >= 0) begin
            m_phase[e] = 3;
            continue;
          end
          vic_set = set[SET_W-1:0];
          for (int w = 0; w < WAYS; w++) begin
            bit reserved = 0;
            for (int k = 0; k < TB_MSHRS; k++)
            if (k != e && m_v[k] && m_phase[k] >= 2 && m_way[k] == w &&
                  m_line[k][SET_W-1:0] == set[SET_W-1:0])
              reserved = 1;
            if (!any_w(set, w) && !q_lock[w] && !reserved) cand.push_back(w);
          end
          if (cand.size() > 0 && vic_set_q == set[SET_W-1:0]) begin
            int pick = cand[$urandom_range(0, cand.size()-1)];
            foreach (cand[i]) if (!st_v[set][cand[i]]) pick = cand[i];
            m_way[e]     = pick;
            m_phase[e]   = 2;
            victim_take  = 1;
            victim_set   = set[SET_W-1:0];
            victim_way   = pick[WAY_W-1:0];
          end
        end
        2: begin
          int set = m_line[e][SET_W-1:0];
          bit wb_pending = 0;
          for (int i = 0; i < TB_WBUF; i++)
          if (wb_v[i] && !wb_cap[i] && wb_line[i] == m_line[e]) wb_pending = 1;
          if (ev_drain_valid && ev_drain_set == set[SET_W-1:0] &&
              ev_drain_way == m_way[e][WAY_W-1:0] && ev_q_armed && !q_ev_busy &&
              !(q_upd && q_upd_set == set[SET_W-1:0] && q_upd_way == m_way[e][WAY_W-1:0]) &&
              !wb_pending && !any_w(
                  set, m_way[e]
              )) begin
            int w = m_way[e];
            if (st_v[set][w] && st_d[set][w]) begin
              line_t old = {tag_mem[set][w], set[SET_W-1:0]};
              check(ram_line(set, w) == cur_line(old), $sformatf(
                    "evicted line %h holds stale data", old));
              home_mem[old] = ram_line(set, w);
            end
            // Invalidate and retag now, and set valid only after a refill delay
            st_v[set][w] = 0;
            tag_mem[set][w] = m_line[e][`RBH_LINE_W-1:SET_W];
            m_phase[e] = 5;
            m_timer[e] = $urandom_range(3, 6);
            ev_q_armed = 0;
            ev_drain_valid = 0;
          end else if (any_w(set, m_way[e])) begin
            // The victim joined a write set after it was chosen, so choose again
            m_phase[e] = 0;
            if (ev_drain_valid && ev_drain_set == set[SET_W-1:0] &&
                ev_drain_way == m_way[e][WAY_W-1:0]) begin
              ev_drain_valid = 0;
              ev_q_armed = 0;
            end
          end else if (!ev_drain_valid) begin
            ev_drain_valid = 1;
            ev_drain_set = set[SET_W-1:0];
            ev_drain_way = m_way[e][WAY_W-1:0];
            ev_q_armed = 0;
          end else if (ev_drain_set == set[SET_W-1:0] && ev_drain_way == m_way[e][WAY_W-1:0]) begin
            ev_q_armed = 1;
          end
        end
        3: begin
          if (mq[e].size() == 0 && !m_inflight[e]) begin
            m_v[e] = 0;
          end else if (!m_inflight[e] && !wk_valid_q) begin
            acc_t a = mq[e][0];
            wk_valid_q = 1;
            wk_entry_q = e;
            wk_line_q  = m_line[e];
            wk_acc_q   = {1'b1, a.hart, a.tag, a.tx, a.dw, a.be, a.data};
          end
        end
        5: begin
          int set = m_line[e][SET_W-1:0];
          int w = m_way[e];
          ldata_t fill = get_home(m_line[e]);
          check(fill == com_line(m_line[e]) && fill == cur_line(m_line[e]), $sformatf(
                "memory copy of line %h is wrong at refill", m_line[e]));
          for (int k = 0; k < BANKS; k++) data_mem[set][w][k] = fill[k*64+:64];
          refill_write = 1;
          refill_set = set[SET_W-1:0];
          refill_way = w[WAY_W-1:0];
          st_v[set][w] = 1;
          st_u[set][w] = 1;
          st_d[set][w] = 0;
          for (int h = 0; h < NUM_HARTS; h++) begin
            st_r[h][set][w] = 0;
            st_w[h][set][w] = 0;
          end
          m_phase[e] = 3;
        end
        4: begin
          int way = find_way(m_line[e]);
          if (way < 0) m_phase[e] = 0;
          else begin
            st_u[m_line[e][SET_W-1:0]][way] = 1;
            m_phase[e] = 3;
          end
        end
        default: ;
      endcase
    end
  endtask

  logic [SET_W-1:0] vic_set_q;
  bit ev_q_armed = 0;

  // Snoops: downgrade or invalidate a line, then drain and read it
  task automatic snoop_step();
    snp_p2_hit = 0;
    if (snp_phase == 1) begin
      if (snp_drain_valid && !q_snp_busy && snp_armed) begin
        if (snp_dirty_q) begin
          check(ram_line(snp_set_q, snp_way_q) == cur_line(snp_line_q), $sformatf(
                "snooped line %h holds stale data after drain", snp_line_q));
          home_mem[snp_line_q] = ram_line(snp_set_q, snp_way_q);
        end
        snp_drain_valid = 0;
        snp_phase = 0;
      end
      snp_armed = 1;
    end else if (p_snoop > 0 && $urandom_range(0, 999) < p_snoop) begin
      int idx = $urandom_range(0, POOL_SETS * POOL_TAGS - 1);
      line_t line = pool_line(idx);
      int w = find_way(line);
      bit busy = 0;
      for (int e = 0; e < TB_MSHRS; e++) if (m_v[e] && m_line[e] == line) busy = 1;
      if (w >= 0 && !busy) begin
        int s = line[SET_W-1:0];
        bit inv = $urandom_range(0, 1);
        bit conflict = 0;
        for (int h = 0; h < NUM_HARTS; h++) begin
          if (st_w[h][s][w] || (inv && st_r[h][s][w])) begin
            conflict = 1;
            abort_req[h] = 1;
          end
        end
        snp_p2_hit = 1;
        snp_p2_inv = inv;
        snp_p2_set = s[SET_W-1:0];
        snp_p2_way = w[WAY_W-1:0];
        if (!conflict) begin
          snp_dirty_q = st_d[s][w];
          snp_set_q = s;
          snp_way_q = w;
          snp_line_q = line;
          snp_pending = 1;
          snp_pend_inv = inv;
        end
      end
    end
  endtask

  bit snp_armed = 0;
  bit snp_pending = 0;
  bit snp_pend_inv = 0;

  // Apply the snoop state change at the end of its P2 cycle
  task automatic snoop_apply();
    if (q_snp_p2 && snp_pending) begin
      if (snp_pend_inv) st_v[snp_set_q][snp_way_q] = 0;
      else begin
        st_u[snp_set_q][snp_way_q] = 0;
        st_d[snp_set_q][snp_way_q] = 0;
      end
      snp_pending = 0;
      snp_phase = 1;
      snp_armed = 0;
      snp_drain_valid = 1;
      snp_drain_set = snp_set_q[SET_W-1:0];
      snp_drain_way = snp_way_q[WAY_W-1:0];
    end
  endtask

  // Transaction control and store driver
  task automatic txctl_step();
    abort_point  = '0;
    commit_point = '0;
    for (int h = 0; h < NUM_HARTS; h++) begin
      bit tx_parked = 0;
      for (int e = 0; e < TB_MSHRS; e++) begin
        foreach (mq[e][i]) if (m_v[e] && mq[e][i].tx && mq[e][i].hart == h) tx_parked = 1;
      end
      if (tstate[h] == 1 && !abort_req[h] && p_abort > 0 && $urandom_range(0, 9999) < p_abort)
        abort_req[h] = 1;
      // Give a live transaction read-set lines, as its loads would
      if (NUM_HARTS > 1 && tstate[h] == 1 && $urandom_range(0, 7) == 0) begin
        line_t l = pool_line($urandom_range(0, POOL_SETS * POOL_TAGS - 1));
        int way = find_way(l);
        if (way >= 0) st_r[h][l[SET_W-1:0]][way] = 1;
      end
      if (tstate[h] == 1 && abort_req[h]) begin
        abort_point[h] = 1;
      end else begin
        abort_req[h] = 0;
        if (tstate[h] == 1 && want_commit[h] && commit_pending[h] && !q_busy[h] && !tx_parked)
          commit_point[h] = 1;
      end
      if (tstate[h] == 2) begin
        if (aborted_timer[h] > 0) aborted_timer[h]--;
        else if (!req[h].v || !req[h].tx) tstate[h] = 0;
      end
      // Begin a transaction, or send its commit once every store was accepted
      if (gen_on && tstate[h] == 0 && !req[h].v && p_tx > 0 && $urandom_range(0, 99) < p_tx) begin
        tstate[h]  = 1;
        tx_left[h] = $urandom_range(1, 12);
      end
      if (tstate[h] == 1 && !want_commit[h] && tx_left[h] == 0 && !req[h].v) want_commit[h] = 1;
      tx_active[h] = (tstate[h] == 1);
      tx_aborted[h] = (tstate[h] == 2);
      commit_pending[h] = want_commit[h] && tstate[h] == 1 && commit_pending_q[h];
      commit_pending_q[h] = want_commit[h] && tstate[h] == 1;
      port_hold[h] = want_commit[h];
      if (!req[h].v && gen_on && !want_commit[h] && $urandom_range(0, 99) < p_store) new_req(h);
      if (tstate[h] == 1 && tx_left[h] == 0 && req[h].v && req[h].tx && !want_commit[h]) begin
        // Hold the next store back until the commit
        req[h].v = 0;
      end
      s_st_valid[h] = req[h].v;
      s_st_addr[h*`RBH_PA_W+:`RBH_PA_W] = {req[h].dwa, 3'b000};
      s_st_be[h*8+:8] = req[h].be;
      s_st_tag[h*5+:5] = req[h].tag;
      s_st_data[h*64+:64] = req[h].data;
      s_st_tx[h] = req[h].tx;
      s_st_uc[h] = req[h].uc;
    end
  endtask

  bit [NUM_HARTS-1:0] commit_pending_q = '0;

  // Random load checks and the forwarding probe
  // Plan the fresh load probes two cycles ahead
  // A fresh probe stands for a load accepted two cycles earlier, so the load
  // acceptance seen by the pipe then is taken from the same plan.
  bit plan_valid[2];
  int plan_hart[2];

  task automatic probe_step();
    int h = $urandom_range(0, NUM_HARTS - 1);
    bit fresh_planned = plan_valid[1];
    int fresh_hart = plan_hart[1];
    plan_valid[1] = plan_valid[0];
    plan_hart[1] = plan_hart[0];
    plan_valid[0] = $urandom_range(0, 1);
    plan_hart[0] = $urandom_range(0, NUM_HARTS - 1);
    ld_accept = plan_valid[0] ? NUM_HARTS'(1) << plan_hart[0] : '0;
    fwd_armed = 0;
    fwd_valid = 0;
    for (int k = 0; k < NUM_HARTS; k++) begin
      if (m_str_valid[k] && !m_str_err[k]) begin
        int   t = m_str_tag[k*5+:5];
        dwa_t dwa = sb[k][t].dwa;
        int   way = find_way(dwa[`RBH_DWA_W-1:3]);
        fwd_armed = 1;
        fwd_hart_q = k;
        fwd_tag_q = t[4:0];
        fwd_valid = 1;
        fwd_way_oh = (way >= 0) ? (WAYS'(1) << way) : '0;
      end
    end
    // Send the address of the store now in S2, which is the one that can
    // respond next cycle, a cycle ahead as the load pipe does
    fwd_set = stm_line[SET_W-1:0];
    fwd_dw = stm_acc[`RBH_ACC_DW];
    ldchk_valid = $urandom_range(0, 1);
    ldchk_hart  = h[HART_W-1:0];
    if (stm_valid || st_upd_valid) ldchk_hart = stm_acc[`RBH_ACC_HART];
    ldchk_be = 8'($urandom_range(1, 255));
    ldchk_dwa = req[h].v ? req[h].dwa : {pool_line($urandom_range(0, 7)), 3'($urandom_range(0, 7))};
    for (int t = 0; t < 32; t++) begin
      if (sb[h][t].live && $urandom_range(0, 3) == 0) ldchk_dwa = sb[h][t].dwa;
    end
    // Keep S2 bytes out of a forwarding probe that checks the merge buffer
    ldchk_fresh = fwd_armed ? 1'b0 : fresh_planned;
    if (ldchk_fresh) begin
      ldchk_hart = fresh_hart[HART_W-1:0];
      if (req[fresh_hart].v) ldchk_dwa = req[fresh_hart].dwa;
      for (int t = 0; t < 32; t++) begin
        if (sb[fresh_hart][t].live && $urandom_range(0, 3) == 0) ldchk_dwa = sb[fresh_hart][t].dwa;
      end
    end
    if (fwd_armed) ldchk_hart = fwd_hart_q[HART_W-1:0];
  endtask

  task automatic randomize_grants();
    tag_gnt_rand = ($urandom_range(0, 99) < p_tag_gnt);
    tag_write_rand = ($urandom_range(0, 99) < p_tag_write);
    for (int b = 0; b < BANKS; b++) begin
      bank_free_rand[b] = ($urandom_range(0, 99) < p_bank);
      rd_free_rand[b] = ($urandom_range(0, 99) < p_bank);
    end
    cc_gnt_rand = ($urandom_range(0, 99) < p_cc);
    park_rand   = ($urandom_range(0, 99) < p_park);
    wb_ok_rand  = ($urandom_range(0, 99) < p_wb);
  endtask

  // Count merge-buffer entries of one doubleword held together
  // The bound merge-buffer checker asserts their kind and write order; these
  // counts show that the run reached those cases.
  task automatic count_smb_meets();
    for (int i = 0; i < SMB_ENTRIES; i++) begin
      for (int j = 0; j < SMB_ENTRIES; j++) begin
        if (i == j || !u_smb.valid_reg[i] || !u_smb.valid_reg[j]) continue;
        if (u_smb.set_reg[i] != u_smb.set_reg[j] ||
            u_smb.way_reg[i] != u_smb.way_reg[j] ||
            u_smb.dw_reg[i] != u_smb.dw_reg[j])
          continue;
        if (u_smb.hart_reg[i] != u_smb.hart_reg[j]) xhart_dw_meets++;
        if (u_smb.dep_reg[i][j] && u_smb.wr_done[j]) same_dw_writes++;
      end
    end
  endtask

  task automatic step();
    @(negedge clk);
    snap();
    count_smb_meets();
    @(posedge clk);
    #1;
    cycle++;
    vic_set_q = vic_set;
    process();
    snoop_apply();
    mshr_step();
    snoop_step();
    txctl_step();
    randomize_grants();

    // Let the new inputs settle before reading the store in S2
    // The probe follows stm_valid, st_upd_valid and m_str_valid of the
    // coming cycle. Read in the time step that drove the other inputs, their
    // value would depend on the evaluation order of the simulator.
    #1;
    probe_step();
  endtask

  // ------------------------------------------------------------------
  // Test phases
  // ------------------------------------------------------------------

  task automatic preload_pool();
    for (int i = 0; i < POOL_SETS * WAYS; i++) begin
      line_t line = pool_line(i);
      int s = line[SET_W-1:0];
      int w = i / POOL_SETS;
      ldata_t fill = get_home(line);
      tag_mem[s][w] = line[`RBH_LINE_W-1:SET_W];
      for (int k = 0; k < BANKS; k++) data_mem[s][w][k] = fill[k*64+:64];
      st_v[s][w] = 1;
      st_u[s][w] = 1;
      st_d[s][w] = 0;
    end
  endtask

  function automatic bit quiet();
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (req[h].v || tstate[h] != 0) return 0;
      for (int t = 0; t < 32; t++) if (sb[h][t].live) return 0;
    end
    for (int e = 0; e < TB_MSHRS; e++) if (m_v[e]) return 0;
    return 1;
  endfunction

  task automatic drain_all(string name);
    int guard = 0;
    gen_on  = 0;
    p_abort = 0;
    p_snoop = 0;
    for (int h = 0; h < NUM_HARTS; h++) if (tstate[h] == 1) want_commit[h] = 1;
    while (!quiet() && guard < 20000) begin
      step();
      guard++;
    end
    check(guard < 20000, $sformatf("%s: stores still open after the drain timeout", name));
    if (guard >= 20000) begin
      for (int h = 0; h < NUM_HARTS; h++)
      for (int t = 0; t < 32; t++)
      if (sb[h][t].live)
        $display("  open: hart %0d tag %0d dwa %h parked %0d", h, t, sb[h][t].dwa, sb[h][t].parked);
      for (int e = 0; e < TB_MSHRS; e++)
      if (m_v[e])
        $display(
            "  mshr %0d: line %h phase %0d way %0d timer %0d parked %0d inflight %0d",
            e,
            m_line[e],
            m_phase[e],
            m_way[e],
            m_timer[e],
            mq[e].size(),
            m_inflight[e]
        );
      $display("  ev drain %0d set %0d way %0d busy %0d, wk_valid %0d wk_ready %0d, lock %b",
               ev_drain_valid, ev_drain_set, ev_drain_way, q_ev_busy, wk_valid, wk_ready, q_lock);
    end
    // Write back every merge-buffer entry, line by line
    for (int s = 0; s < POOL_SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        int n = 0;
        ev_drain_valid = 1;
        ev_drain_set   = s[SET_W-1:0];
        ev_drain_way   = w[WAY_W-1:0];
        do begin
          step();
          n++;
        end while ((q_ev_busy || n < 2) && n < 500);
        check(n < 500, "merge buffer did not drain");
        ev_drain_valid = 0;
      end
    end
    repeat (4) step();
    // Compare every pool line with the reference
    for (int i = 0; i < POOL_SETS * POOL_TAGS; i++) begin
      line_t line = pool_line(i);
      int w = find_way(line);
      ldata_t have = (w >= 0) ? ram_line(line[SET_W-1:0], w) : get_home(line);
      check(have == cur_line(line) && cur_line(line) == com_line(line), $sformatf(
            "%s: line %h differs from the reference at the end", name, line));
    end
  endtask

  task automatic run_random(string name, int cycles);
    int f0 = failed;
    int p0 = passed;
    int a0 = aborts;
    int c0 = commits;
    int s0 = accepted;
    gen_on = 1;
    for (int n = 0; n < cycles; n++) begin
      step();
      if (n % 5000 == 4999)
        $display(
            "  %s: cycle %0d, %0d stores accepted, %0d commits, %0d aborts",
            name,
            n + 1,
            accepted - s0,
            commits - c0,
            aborts - a0
        );
    end
    drain_all(name);
    $display("%s: %0d stores, %0d commits, %0d aborts, %0d checks passed, %0d failed", name,
             accepted - s0, commits - c0, aborts - a0, passed - p0, failed - f0);
  endtask

  // Store rate at 100 % hits with every hart presenting each cycle
  task automatic run_throughput(string name, int burst, int cycles);
    int  s0;
    int  stalls = 0;
    real rate;
    gen_on = 1;
    pool_hits_only = 1;
    p_store = 100;
    p_tag_gnt = 100;
    p_tag_write = 0;
    // A load every cycle takes one bank in eight
    p_bank = 87;
    p_tx = 0;
    p_uc = 0;
    p_snoop = 0;
    p_burst = burst;
    for (int h = 0; h < NUM_HARTS; h++) burst_dwa[h] = {pool_line(h), 3'd5};
    repeat (50) step();
    s0 = accepted;
    for (int n = 0; n < cycles; n++) begin
      step();
      if (q_acc == '0) stalls++;
    end
    rate = real'(accepted - s0) / real'(cycles);
    $display("%s: %0d stores in %0d cycles (%.3f per cycle), %0d cycles without a store", name,
             accepted - s0, cycles, rate, stalls);
    check(rate >= 0.95, $sformatf("%s: store rate %.3f below one per cycle", name, rate));
    drain_all(name);
    pool_hits_only = 0;
    p_burst = 0;
  endtask

  initial begin
    int seeds[3] = '{1, 7, 42};
    s_st_valid = '0;
    tx_active = '0;
    tx_aborted = '0;
    port_hold = '0;
    commit_pending = '0;
    commit_point = '0;
    abort_point = '0;
    ldchk_valid = 0;
    ldchk_fresh = 0;
    fwd_valid = 0;
    l2_hit_valid = 0;
    l2_hit_tx = 0;
    l2_hit_set = '0;
    l2_hit_way = '0;
    l2_hit_hart = '0;
    snp_p2_hit = 0;
    snp_p2_inv = 0;
    snp_drain_valid = 0;
    ev_drain_valid = 0;
    vic_set = '0;
    refill_write = 0;
    refill_set = '0;
    refill_way = '0;
    victim_take = 0;
    victim_set = '0;
    victim_way = '0;
    stq_hit = '0;
    wk_valid_q = 0;
    wk_entry_q = 0;
    for (int h = 0; h < NUM_HARTS; h++) begin
      req[h].v   = 0;
      tstate[h]  = 0;
      tx_left[h] = 0;
    end
    for (int h = 0; h < NUM_HARTS; h++)
    for (int t = 0; t < 32; t++) begin
      sb[h][t].live = 0;
      sb[h][t].resp_cycle = -100;
    end
    void'($urandom(seeds[0]));
    randomize_grants();
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("tb_rbh_stpipe: %0d hart(s), %0d merge-buffer entries", NUM_HARTS, SMB_ENTRIES);

    preload_pool();
    run_throughput("throughput, random banks", 0, 3000);
    run_throughput("throughput, byte bursts", 90, 1000);

    foreach (seeds[i]) begin
      void'($urandom(seeds[i]));
      p_store = 80;
      p_tag_gnt = 90;
      p_tag_write = 30;
      p_bank = 60;
      p_park = 85;
      p_wb = 90;
      p_full = 30;
      p_snoop = 0;
      p_tx = 0;
      p_abort = 0;
      p_uc = 1;
      run_random($sformatf("seed %0d plain misses", seeds[i]), 6000);
      p_tx = 20;
      p_abort = 30;
      run_random($sformatf("seed %0d transactions", seeds[i]), 8000);
      p_snoop = 20;
      p_bank = 35;
      p_tag_gnt = 80;
      p_tag_write = 60;
      p_wb = 60;
      p_park = 60;
      run_random($sformatf("seed %0d snoops and contention", seeds[i]), 8000);
    end

    $display("clean copies checked: %0d, load checks: %0d, cross-hart read-set checks: %0d",
             cc_checks, ldchk_checks, xhart_r_checks);
    $display("same-doubleword entries: %0d entry pairs of two harts, %0d ordered writes",
             xhart_dw_meets, same_dw_writes);
    check(same_dw_writes > 0, "no ordered write of one doubleword was seen");
    if (NUM_HARTS > 1) begin
      $display("MEASURE both harts accepted in one cycle: %0d times, %0d to one line",
               both_accepted, both_same_line);
      check(both_same_line > 0, "no two stores of both harts to one line were accepted together");
      check(xhart_r_checks > 0, "no store met the other hart's read set");
      check(xhart_dw_meets > 0, "no doubleword held entries of both harts");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rbh_stpipe: %0d checks failed", failed);
    $finish;
  end

endmodule
