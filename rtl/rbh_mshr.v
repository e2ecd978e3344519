// Miss status holding registers
`include "rbh_defs.vh"

module rbh_mshr #(
    parameter NUM_HARTS = 1,
    parameter SETS      = `RBH_SETS_DEF,
    parameter WAYS      = `RBH_WAYS_DEF,
    parameter MSHRS     = `RBH_MSHRS_DEF,
    parameter WBUF      = `RBH_WBUF_DEF,
    parameter RFB_BEATS = `RBH_RFB_BEATS_DEF,
    parameter SET_W     = $clog2(SETS),
    parameter WAY_W     = $clog2(WAYS),
    parameter TAG_W     = `RBH_LINE_W - SET_W,
    parameter MSHR_W    = $clog2(MSHRS),
    parameter WBUF_W    = $clog2(WBUF)
) (
    input wire clk,
    input wire rst_n,

    // load park request from L2 (comb ack)
    input  wire                   ldm_valid,
    input  wire                   ldm_miss,
    input  wire [`RBH_LINE_W-1:0] ldm_line,
    input  wire [ `RBH_ACC_W-1:0] ldm_acc,
    output wire                   ldm_match,
    output wire                   ldm_park,

    // store park request from S2 (comb ack)
    input  wire                   stm_valid,
    input  wire                   stm_miss,
    input  wire                   stm_shared,
    input  wire [      WAY_W-1:0] stm_way,
    input  wire [`RBH_LINE_W-1:0] stm_line,
    input  wire [ `RBH_ACC_W-1:0] stm_acc,
    output wire                   stm_match,
    output wire                   stm_park,
    output wire [      MSHRS-1:0] stm_match_oh,

    // entries that can take a parked store, and any free entry
    output wire [MSHRS-1:0] st_room,
    output wire             st_free,

    // pipe stages whose line an eviction yields to
    input wire                   ld_l1_valid,
    input wire                   ld_l1_fresh,
    input wire                   ld_l1_woken,
    input wire                   st_s2_valid,
    input wire                   snp_p1_valid,
    input wire [`RBH_LINE_W-1:0] snp_p1_line,

    // victim choice: tags from copy A, state from rbh_arrays, way from rbh_victim
    output wire [     SET_W-1:0] vic_set,
    output wire [      WAYS-1:0] vic_excl,
    input  wire [      WAYS-1:0] cc_lock_mask,
    output wire                  vt_req,
    output wire [     SET_W-1:0] vt_set,
    input  wire                  vt_gnt,
    input  wire [WAYS*TAG_W-1:0] vic_tags,
    input  wire                  vic_found,
    input  wire [     WAY_W-1:0] vic_way,
    input  wire [ `RBH_VK_W-1:0] vic_kind,
    input  wire [ NUM_HARTS-1:0] vic_sig_insert,
    input  wire                  vic_capacity,
    input  wire [ NUM_HARTS-1:0] vic_capacity_harts,

    // allocation: victim invalidate, eviction read and tag writes
    output wire             alloc_upd_valid,
    output wire [SET_W-1:0] alloc_upd_set,
    output wire [WAY_W-1:0] alloc_upd_way,
    output wire             ev_drain_valid,
    output wire [SET_W-1:0] ev_drain_set,
    output wire [WAY_W-1:0] ev_drain_way,
    input  wire             ev_drain_busy,
    output wire             ev_lr_req,
    output wire [SET_W-1:0] ev_lr_set,
    output wire [WAY_W-1:0] ev_lr_way,
    input  wire             ev_lr_gnt,
    output wire [      2:0] tw_req,
    output wire [SET_W-1:0] tw_set,
    output wire [WAY_W-1:0] tw_way,
    output wire [TAG_W-1:0] tw_tag,
    input  wire [      2:0] tw_gnt,

    // refill and grant state updates
    output wire                   rf_req,
    output wire                   rf_beat,
    output wire [      SET_W-1:0] rf_set,
    output wire [      WAY_W-1:0] rf_way,
    output wire [`RBH_BEAT_W-1:0] rf_wdata,
    input  wire                   rf_gnt,
    output wire                   fill_upd_valid,
    output wire                   fill_upd_unique,
    output wire [      SET_W-1:0] fill_upd_set,
    output wire [      WAY_W-1:0] fill_upd_way,
    output wire [  NUM_HARTS-1:0] fill_upd_rset,
    output wire                   upg_upd_valid,
    output wire [      SET_W-1:0] upg_upd_set,
    output wire [      WAY_W-1:0] upg_upd_way,

    // write-back buffer: victim entries and same-line check
    output wire                   wbe_valid,
    output wire [  `RBH_VK_W-1:0] wbe_kind,
    output wire [`RBH_LINE_W-1:0] wbe_line,
    input  wire                   wbe_ready,
    input  wire [     WBUF_W-1:0] wbe_id,
    output wire                   wbe_cap_valid,
    output wire [     WBUF_W-1:0] wbe_cap_id,
    output wire [`RBH_LINE_W-1:0] wbq_line,
    input  wire                   wbq_hit,

    // signature insert and refill lookup (hit next cycle)
    output wire [  NUM_HARTS-1:0] sig_ins_valid,
    output wire [`RBH_LINE_W-1:0] sig_ins_line,
    output wire                   sfq_valid,
    output wire [`RBH_LINE_W-1:0] sfq_line,
    input  wire [  NUM_HARTS-1:0] sfq_hit,

    // transactions
    input  wire [  NUM_HARTS-1:0] tx_active,
    input  wire [  NUM_HARTS-1:0] commit_point,
    input  wire [  NUM_HARTS-1:0] abort_point,
    output wire [  NUM_HARTS-1:0] mshr_tx_busy,
    output wire [  NUM_HARTS-1:0] cap_det,
    output wire [`RBH_LINE_W-1:0] cap_line,

    // coherence requests, CompAck, grants and refill data
    output wire                     mreq_valid,
    input  wire                     mreq_ready,
    output wire [`RBH_REQ_OP_W-1:0] mreq_op,
    output wire [  `RBH_LINE_W-1:0] mreq_line,
    output wire [       MSHR_W-1:0] mreq_id,
    output wire                     mack_valid,
    input  wire                     mack_ready,
    output wire [       MSHR_W-1:0] mack_id,
    input  wire                     wbh_valid,
    input  wire [  `RBH_LINE_W-1:0] wbh_line,
    output wire                     wbh_hit,
    input  wire                     grant_valid,
    input  wire [       MSHR_W-1:0] grant_id,
    input  wire                     rfd_valid,
    input  wire [       MSHR_W-1:0] rfd_id,
    input  wire                     rfd_beat,
    input  wire [    `RBH_ST_W-1:0] rfd_state,
    input  wire [  `RBH_BEAT_W-1:0] rfd_data,
    output wire                     rfd_release,
    output wire [        MSHRS-1:0] exp_grant,
    output wire [        MSHRS-1:0] exp_data,

    // snoop P2 lookup (comb) and lost shared copy
    input  wire [`RBH_LINE_W-1:0] snq_line,
    output wire                   snq_hit,
    output wire [     MSHR_W-1:0] snq_id,
    output wire                   snq_upg_pending,
    output wire                   snq_data_recv,
    input  wire                   snl_valid,
    input  wire [     MSHR_W-1:0] snl_id,

    // wake-ups to the load pipe
    output wire                      wkl_valid,
    output wire [   `RBH_LINE_W-1:0] wkl_line,
    output wire [    `RBH_ACC_W-1:0] wkl_acc,
    output wire [        MSHR_W-1:0] wkl_id,
    output wire [               2:0] wkl_slot,
    input  wire                      wklf_valid,
    input  wire [        MSHR_W-1:0] wklf_id,
    input  wire [               2:0] wklf_slot,
    input  wire                      wklf_ok,
    input  wire [`RBH_WKF_WHY_W-1:0] wklf_why,

    // wake-ups to the store pipe
    output wire                      wks_valid,
    input  wire                      wks_ready,
    output wire [   `RBH_LINE_W-1:0] wks_line,
    output wire [    `RBH_ACC_W-1:0] wks_acc,
    output wire [        MSHR_W-1:0] wks_id,
    output wire [               2:0] wks_slot,
    input  wire                      wksf_valid,
    input  wire [        MSHR_W-1:0] wksf_id,
    input  wire [               2:0] wksf_slot,
    input  wire                      wksf_ok,
    input  wire [`RBH_WKF_WHY_W-1:0] wksf_why
);

  localparam LINE_W = `RBH_LINE_W;
  localparam ACC_W = `RBH_ACC_W;
  localparam SLOTS = `RBH_SLOTS_DEF;

  // Entry state
  wire    [              MSHRS-1:0] entry_valid;
  wire    [       MSHRS*LINE_W-1:0] entry_line;
  wire    [        MSHRS*WAY_W-1:0] entry_way;
  wire    [              MSHRS-1:0] entry_held;
  wire    [MSHRS*`RBH_REQ_OP_W-1:0] entry_op;
  wire    [              MSHRS-1:0] entry_unique;
  wire    [              MSHRS-1:0] entry_tags_ok;
  wire    [              MSHRS-1:0] entry_upg_pending;
  wire    [              MSHRS-1:0] entry_data_recv;
  wire    [              MSHRS-1:0] entry_wbh_hit;
  wire    [              MSHRS-1:0] entry_yield;
  wire    [              MSHRS-1:0] room_one;
  wire    [              MSHRS-1:0] room_two;
  wire    [              MSHRS-1:0] alloc_want;
  wire    [              MSHRS-1:0] tag_want;
  wire    [              MSHRS-1:0] req_want;
  wire    [              MSHRS-1:0] ack_want;
  wire    [              MSHRS-1:0] ld_cand;
  wire    [            MSHRS*3-1:0] ld_cand_slot;
  wire    [        MSHRS*ACC_W-1:0] ld_cand_acc;
  wire    [              MSHRS-1:0] st_cand;
  wire    [            MSHRS*3-1:0] st_cand_slot;
  wire    [        MSHRS*ACC_W-1:0] st_cand_acc;
  wire    [    MSHRS*NUM_HARTS-1:0] entry_tx_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  // Slot state, refill occupancy and open reads are read only by the bound checker.
  wire    [        MSHRS*SLOTS-1:0] entry_slot_live;
  wire    [        MSHRS*SLOTS-1:0] entry_slot_fly;
  wire    [$clog2(RFB_BEATS+1)-1:0] rfb_count;
  wire    [              MSHRS-1:0] entry_read_open;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sequencer events
  wire                              alloc_take;
  wire    [             MSHR_W-1:0] alloc_take_id;
  wire                              alloc_miss;
  wire    [             MSHR_W-1:0] alloc_miss_id;
  wire                              alloc_fail;
  wire                              alloc_done;
  wire    [             MSHR_W-1:0] alloc_id;
  wire    [              WAY_W-1:0] alloc_way;
  wire                              tag_take;
  wire    [             MSHR_W-1:0] tag_take_id;
  wire                              tag_done;
  wire    [             MSHR_W-1:0] tag_id;
  wire                              fill_done;
  wire    [             MSHR_W-1:0] fill_id;
  wire                              ld_issue;
  wire    [             MSHR_W-1:0] ld_issue_id;
  wire    [                    2:0] ld_issue_slot;
  wire                              st_issue;
  wire    [             MSHR_W-1:0] st_issue_id;
  wire    [                    2:0] st_issue_slot;
  wire                              st_drop;
  wire    [             MSHR_W-1:0] st_drop_id;
  wire    [                    2:0] st_drop_slot;

  reg                               req_stage_valid_reg;
  reg     [             MSHR_W-1:0] req_stage_id_reg;
  reg                               ack_stage_valid_reg;
  reg     [             MSHR_W-1:0] ack_stage_id_reg;
  reg     [             MSHR_W-1:0] req_rr_reg;
  reg                               grant_valid_reg;
  reg     [             MSHR_W-1:0] grant_id_reg;

  // Line match on both park requests and the snoop lookup
  reg     [              MSHRS-1:0] ld_hit_vec;
  reg     [              MSHRS-1:0] st_hit_vec;
  reg     [              MSHRS-1:0] snq_hit_vec;
  reg     [             MSHR_W-1:0] snq_index;
  reg     [             MSHR_W-1:0] free_low;
  reg     [             MSHR_W-1:0] free_high;
  reg     [             MSHR_W-1:0] req_pick;
  reg                               req_any;
  wire                              req_stage_free = !req_stage_valid_reg || wbq_hit || mreq_ready;
  wire                              req_load = req_any && req_stage_free;
  reg     [             MSHR_W-1:0] ack_pick;
  reg                               ack_any;
  reg     [          NUM_HARTS-1:0] tx_busy_any;
  integer                           i;

  always @* begin
    snq_index = {MSHR_W{1'b0}};
    for (i = 0; i < MSHRS; i = i + 1) begin
      ld_hit_vec[i]  = entry_valid[i] && entry_line[i*LINE_W+:LINE_W] == ldm_line;
      st_hit_vec[i]  = entry_valid[i] && entry_line[i*LINE_W+:LINE_W] == stm_line;
      snq_hit_vec[i] = entry_valid[i] && entry_line[i*LINE_W+:LINE_W] == snq_line;
      if (snq_hit_vec[i]) begin
        snq_index = i[MSHR_W-1:0];
      end
    end
  end

  // Find free entries from both ends
  always @* begin
    free_low  = {MSHR_W{1'b0}};
    free_high = {MSHR_W{1'b0}};
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (!entry_valid[i]) begin
        free_low = i[MSHR_W-1:0];
      end
    end
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (!entry_valid[i]) begin
        free_high = i[MSHR_W-1:0];
      end
    end
  end

  wire              any_free = !(&entry_valid);
  wire              two_free = any_free && free_low != free_high;
  wire              same_line = ldm_line == stm_line;

  // Decide new entries; a store takes the lowest free entry and goes first
  wire              st_match_park = stm_valid && |(st_hit_vec & room_one);
  wire              st_need_new = stm_valid && (stm_miss || stm_shared) && !(|st_hit_vec);
  wire              st_new = rst_n && st_need_new && any_free;

  // Decide the load as if it were presented, then qualify with ldm_valid
  // The load's valid arrives last in the cycle, after the store check of L2,
  // so it gates each load decision at its final AND.
  wire              ld_need_any = rst_n && ldm_miss && !(|ld_hit_vec);
  wire              ld_share_any = ld_need_any && st_new && same_line;
  wire              ld_new_any = ld_need_any && !ld_share_any && (st_new ? two_free : any_free);
  wire              ld_new = ldm_valid && ld_new_any;
  wire [MSHR_W-1:0] ld_new_id = st_new ? free_high : free_low;

  reg  [ MSHRS-1:0] park_st_vec;
  reg  [ MSHRS-1:0] park_ld_any;
  reg  [ MSHRS-1:0] park_ld_vec;
  reg  [ MSHRS-1:0] create_vec;

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      park_st_vec[i] = (stm_valid && st_hit_vec[i] && room_one[i]) ||
                (st_new && free_low == i[MSHR_W-1:0]);
      park_ld_any[i] = (ld_hit_vec[i] &&
                ((stm_valid && st_hit_vec[i]) ? room_two[i] : room_one[i])) ||
                (ld_share_any && free_low == i[MSHR_W-1:0]) ||
                (ld_new_any && ld_new_id == i[MSHR_W-1:0]);
      park_ld_vec[i] = ldm_valid && park_ld_any[i];
      create_vec[i] = (st_new && free_low == i[MSHR_W-1:0]) ||
                (ld_new && ld_new_id == i[MSHR_W-1:0]);
    end
  end

  assign ldm_match = |ld_hit_vec;
  assign stm_match = |st_hit_vec;
  assign ldm_park  = ldm_valid && |park_ld_any;
  assign stm_park  = st_match_park || st_new;

  // Report room for held stores
  assign stm_match_oh = st_hit_vec;
  assign st_room = room_one | ~entry_valid;
  assign st_free = any_free;

  // Entries
  genvar g;
  generate
    for (g = 0; g < MSHRS; g = g + 1) begin : g_entry
      wire create_from_st = st_new && free_low == g;

      rbh_mshr_entry #(
          .NUM_HARTS(NUM_HARTS),
          .WAY_W    (WAY_W),
          .SLOTS    (SLOTS)
      ) u_entry (
          .clk           (clk),
          .rst_n         (rst_n),
          .create        (create_vec[g]),
          .create_line   (create_from_st ? stm_line : ldm_line),
          .create_upgrade(create_from_st && stm_shared),
          .create_way    (stm_way),
          .park_st       (park_st_vec[g]),
          .park_st_acc   (stm_acc),
          .park_ld       (park_ld_vec[g]),
          .park_ld_acc   (ldm_acc),
          .room_one      (room_one[g]),
          .room_two      (room_two[g]),
          .alloc_want    (alloc_want[g]),
          .alloc_take    (alloc_take && alloc_take_id == g),
          .alloc_fail    ((alloc_fail && alloc_id == g) || (alloc_miss && alloc_miss_id == g)),
          .alloc_done    (alloc_done && alloc_id == g),
          .alloc_way     (alloc_way),
          .tag_want      (tag_want[g]),
          .tag_take      (tag_take && tag_take_id == g),
          .tag_done      (tag_done && tag_id == g),
          .req_want      (req_want[g]),
          .req_stage     (req_load && req_pick == g),
          .req_unstage   (req_stage_valid_reg && wbq_hit && req_stage_id_reg == g),
          .req_sent      (mreq_valid && mreq_ready && req_stage_id_reg == g),
          .ack_want      (ack_want[g]),
          .ack_sent      (mack_valid && mack_ready && ack_stage_id_reg == g),
          .wbh_valid     (wbh_valid),
          .wbh_line      (wbh_line),
          .wbh_hit       (entry_wbh_hit[g]),
          .beat_rcv      (rfd_valid && rfd_id == g),
          .beat_state    (rfd_state),
          .fill_done     (fill_done && fill_id == g),
          .grant_take    (grant_valid && grant_id == g),
          .grant_done    (grant_valid_reg && grant_id_reg == g),
          .snl           (snl_valid && snl_id == g),
          .ld_issue      (ld_issue && ld_issue_id == g),
          .ld_issue_slot (ld_issue_slot),
          .st_issue      (st_issue && st_issue_id == g),
          .st_issue_slot (st_issue_slot),
          .st_drop       (st_drop && st_drop_id == g),
          .st_drop_slot  (st_drop_slot),
          .ld_ret        (wklf_valid && wklf_id == g),
          .ld_ret_slot   (wklf_slot),
          .ld_ret_ok     (wklf_ok),
          .ld_ret_why    (wklf_why),
          .st_ret        (wksf_valid && wksf_id == g),
          .st_ret_slot   (wksf_slot),
          .st_ret_ok     (wksf_ok),
          .st_ret_why    (wksf_why),
          .ld_cand       (ld_cand[g]),
          .ld_cand_slot  (ld_cand_slot[g*3+:3]),
          .ld_cand_acc   (ld_cand_acc[g*ACC_W+:ACC_W]),
          .st_cand       (st_cand[g]),
          .st_cand_slot  (st_cand_slot[g*3+:3]),
          .st_cand_acc   (st_cand_acc[g*ACC_W+:ACC_W]),
          .abort_point   (abort_point),
          .tx_busy       (entry_tx_busy[g*NUM_HARTS+:NUM_HARTS]),
          .valid         (entry_valid[g]),
          .line          (entry_line[g*LINE_W+:LINE_W]),
          .way           (entry_way[g*WAY_W+:WAY_W]),
          .way_held      (entry_held[g]),
          .op            (entry_op[g*`RBH_REQ_OP_W+:`RBH_REQ_OP_W]),
          .granted_unique(entry_unique[g]),
          .tags_ok       (entry_tags_ok[g]),
          .exp_grant     (exp_grant[g]),
          .exp_data      (exp_data[g]),
          .upg_pending   (entry_upg_pending[g]),
          .data_recv     (entry_data_recv[g]),
          .read_open     (entry_read_open[g]),
          .yielding      (entry_yield[g]),
          .slot_live     (entry_slot_live[g*SLOTS+:SLOTS]),
          .slot_fly      (entry_slot_fly[g*SLOTS+:SLOTS])
      );
    end
  endgenerate

  // Allocation, eviction and tag writes
  rbh_mshr_alloc #(
      .NUM_HARTS(NUM_HARTS),
      .SETS     (SETS),
      .WAYS     (WAYS),
      .MSHRS    (MSHRS),
      .WBUF     (WBUF)
  ) u_alloc (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_want        (alloc_want),
      .tag_want          (tag_want),
      .entry_line        (entry_line),
      .entry_way         (entry_way),
      .entry_held        (entry_held),
      .entry_valid       (entry_valid),
      .alloc_take        (alloc_take),
      .alloc_take_id     (alloc_take_id),
      .alloc_miss        (alloc_miss),
      .alloc_miss_id     (alloc_miss_id),
      .alloc_fail        (alloc_fail),
      .alloc_done        (alloc_done),
      .alloc_id          (alloc_id),
      .alloc_way         (alloc_way),
      .tag_take          (tag_take),
      .tag_take_id       (tag_take_id),
      .tag_done          (tag_done),
      .tag_id            (tag_id),
      .ld_l1_valid       (ld_l1_valid),
      .ld_l1_fresh       (ld_l1_fresh),
      .ld_l1_woken       (ld_l1_woken),
      .ld_l2_line        (ldm_line),
      .st_s2_valid       (st_s2_valid),
      .st_s2_line        (stm_line),
      .snp_p1_valid      (snp_p1_valid),
      .snp_p1_line       (snp_p1_line),
      .vic_set           (vic_set),
      .vic_excl          (vic_excl),
      .cc_lock_mask      (cc_lock_mask),
      .vt_req            (vt_req),
      .vt_set            (vt_set),
      .vt_gnt            (vt_gnt),
      .vic_tags          (vic_tags),
      .vic_found         (vic_found),
      .vic_way           (vic_way),
      .vic_kind          (vic_kind),
      .vic_sig_insert    (vic_sig_insert),
      .vic_capacity      (vic_capacity),
      .vic_capacity_harts(vic_capacity_harts),
      .cap_det           (cap_det),
      .cap_line          (cap_line),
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
      .wbe_valid         (wbe_valid),
      .wbe_kind          (wbe_kind),
      .wbe_line          (wbe_line),
      .wbe_ready         (wbe_ready),
      .wbe_id            (wbe_id),
      .wbe_cap_valid     (wbe_cap_valid),
      .wbe_cap_id        (wbe_cap_id),
      .sig_ins_valid     (sig_ins_valid),
      .sig_ins_line      (sig_ins_line),
      .commit_point      (commit_point),
      .abort_point       (abort_point)
  );

  // Refill buffer and fill
  rbh_mshr_rfb #(
      .NUM_HARTS(NUM_HARTS),
      .SETS     (SETS),
      .WAYS     (WAYS),
      .MSHRS    (MSHRS),
      .RFB_BEATS(RFB_BEATS)
  ) u_rfb (
      .clk            (clk),
      .rst_n          (rst_n),
      .rfd_valid      (rfd_valid),
      .rfd_id         (rfd_id),
      .rfd_beat       (rfd_beat),
      .rfd_data       (rfd_data),
      .rfd_release    (rfd_release),
      .entry_line     (entry_line),
      .entry_way      (entry_way),
      .entry_tags_ok  (entry_tags_ok),
      .entry_unique   (entry_unique),
      .rf_req         (rf_req),
      .rf_beat        (rf_beat),
      .rf_set         (rf_set),
      .rf_way         (rf_way),
      .rf_wdata       (rf_wdata),
      .rf_gnt         (rf_gnt),
      .sfq_valid      (sfq_valid),
      .sfq_line       (sfq_line),
      .sfq_hit        (sfq_hit),
      .tx_active      (tx_active),
      .fill_upd_valid (fill_upd_valid),
      .fill_upd_unique(fill_upd_unique),
      .fill_upd_set   (fill_upd_set),
      .fill_upd_way   (fill_upd_way),
      .fill_upd_rset  (fill_upd_rset),
      .fill_done      (fill_done),
      .fill_id        (fill_id),
      .rfb_count      (rfb_count)
  );

  // Wake-ups
  rbh_mshr_wake #(
      .NUM_HARTS(NUM_HARTS),
      .MSHRS    (MSHRS)
  ) u_wake (
      .clk          (clk),
      .rst_n        (rst_n),
      .entry_line   (entry_line),
      .ld_cand      (ld_cand),
      .ld_cand_slot (ld_cand_slot),
      .ld_cand_acc  (ld_cand_acc),
      .st_cand      (st_cand),
      .st_cand_slot (st_cand_slot),
      .st_cand_acc  (st_cand_acc),
      .wkl_valid    (wkl_valid),
      .wkl_line     (wkl_line),
      .wkl_acc      (wkl_acc),
      .wkl_id       (wkl_id),
      .wkl_slot     (wkl_slot),
      .wks_valid    (wks_valid),
      .wks_ready    (wks_ready),
      .wks_line     (wks_line),
      .wks_acc      (wks_acc),
      .wks_id       (wks_id),
      .wks_slot     (wks_slot),
      .abort_point  (abort_point),
      .entry_yield  (entry_yield),
      .ld_issue     (ld_issue),
      .ld_issue_id  (ld_issue_id),
      .ld_issue_slot(ld_issue_slot),
      .st_issue     (st_issue),
      .st_issue_id  (st_issue_id),
      .st_issue_slot(st_issue_slot),
      .st_drop      (st_drop),
      .st_drop_id   (st_drop_id),
      .st_drop_slot (st_drop_slot)
  );

  // Pick the next request, round robin, and the next CompAck
  always @* begin
    req_any  = 1'b0;
    req_pick = {MSHR_W{1'b0}};
    for (i = MSHRS; i >= 1; i = i - 1) begin
      if (req_want[req_rr_reg+i[MSHR_W-1:0]]) begin
        req_any  = 1'b1;
        req_pick = req_rr_reg + i[MSHR_W-1:0];
      end
    end
    ack_any  = 1'b0;
    ack_pick = {MSHR_W{1'b0}};
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (ack_want[i]) begin
        ack_any  = 1'b1;
        ack_pick = i[MSHR_W-1:0];
      end
    end
  end

  // Stage requests and CompAcks
  always @(posedge clk) begin
    if (!rst_n) begin
      req_stage_valid_reg <= 1'b0;
      ack_stage_valid_reg <= 1'b0;
      req_rr_reg          <= {MSHR_W{1'b0}};
      grant_valid_reg     <= 1'b0;
    end else begin
      if (req_stage_free) begin
        req_stage_valid_reg <= req_any;
        if (req_any) begin
          req_rr_reg <= req_pick;
        end
      end
      if (!ack_stage_valid_reg) begin
        ack_stage_valid_reg <= ack_any;
      end else if (mack_ready) begin
        ack_stage_valid_reg <= 1'b0;
      end
      grant_valid_reg <= grant_valid;
    end
  end

  always @(posedge clk) begin
    if (req_stage_free) begin
      req_stage_id_reg <= req_pick;
    end
    if (!ack_stage_valid_reg) begin
      ack_stage_id_reg <= ack_pick;
    end
    grant_id_reg <= grant_id;
  end

  assign wbq_line        = entry_line[req_stage_id_reg*LINE_W+:LINE_W];
  assign mreq_valid      = req_stage_valid_reg && !wbq_hit;
  assign mreq_op         = entry_op[req_stage_id_reg*`RBH_REQ_OP_W+:`RBH_REQ_OP_W];
  assign mreq_line       = entry_line[req_stage_id_reg*LINE_W+:LINE_W];
  assign mreq_id         = req_stage_id_reg;
  assign mack_valid      = ack_stage_valid_reg;
  assign mack_id         = ack_stage_id_reg;
  assign wbh_hit         = |entry_wbh_hit;

  // Upgrade grants
  assign upg_upd_valid   = grant_valid_reg;
  assign upg_upd_set     = entry_line[grant_id_reg*LINE_W+:SET_W];
  assign upg_upd_way     = entry_way[grant_id_reg*WAY_W+:WAY_W];

  // Snoop lookup
  assign snq_hit         = |snq_hit_vec;
  assign snq_id          = snq_index;
  assign snq_upg_pending = |(snq_hit_vec & entry_upg_pending);
  assign snq_data_recv   = |(snq_hit_vec & entry_data_recv);

  // Transactional requests per hart
  always @* begin
    tx_busy_any = {NUM_HARTS{1'b0}};
    for (i = 0; i < MSHRS; i = i + 1) begin
      tx_busy_any = tx_busy_any | entry_tx_busy[i*NUM_HARTS+:NUM_HARTS];
    end
  end

  assign mshr_tx_busy = tx_busy_any;

endmodule
