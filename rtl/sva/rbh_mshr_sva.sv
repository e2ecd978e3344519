// MSHR checks
`include "rbh_defs.vh"

module rbh_mshr_sva #(
    parameter NUM_HARTS = 1,
    parameter SETS      = `RBH_SETS_DEF,
    parameter MSHRS     = `RBH_MSHRS_DEF,
    parameter RFB_BEATS = `RBH_RFB_BEATS_DEF,
    parameter MSHR_W    = $clog2(MSHRS),
    parameter SLOTS     = `RBH_SLOTS_DEF
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire [              MSHRS-1:0] entry_valid,
    input wire [  MSHRS*`RBH_LINE_W-1:0] entry_line,
    input wire [        MSHRS*SLOTS-1:0] entry_slot_live,
    input wire [        MSHRS*SLOTS-1:0] entry_slot_fly,
    input wire [$clog2(RFB_BEATS+1)-1:0] rfb_count,
    input wire                           mreq_valid,
    input wire                           mreq_ready,
    input wire [             MSHR_W-1:0] mreq_id,
    input wire                           wbq_hit,
    input wire [              MSHRS-1:0] entry_read_open,
    input wire [              MSHRS-1:0] entry_yield,
    input wire [              MSHRS-1:0] req_want,
    input wire                           req_any,
    input wire [             MSHR_W-1:0] req_pick,
    input wire                           req_load,
    input wire                           mack_valid,
    input wire                           mack_ready,
    input wire [             MSHR_W-1:0] mack_id,
    input wire                           grant_valid,
    input wire [             MSHR_W-1:0] grant_id,
    input wire                           rfd_valid,
    input wire [             MSHR_W-1:0] rfd_id,
    input wire                           rfd_release,
    input wire [              MSHRS-1:0] exp_grant,
    input wire [              MSHRS-1:0] exp_data,
    input wire [          NUM_HARTS-1:0] abort_point,
    input wire                           wkl_valid,
    input wire [             MSHR_W-1:0] wkl_id,
    input wire [         `RBH_ACC_W-1:0] wkl_acc,
    input wire [                    2:0] wkl_slot,
    input wire                           wklf_valid,
    input wire [             MSHR_W-1:0] wklf_id,
    input wire [                    2:0] wklf_slot,
    input wire                           wks_valid,
    input wire                           wks_ready,
    input wire [             MSHR_W-1:0] wks_id,
    input wire [         `RBH_ACC_W-1:0] wks_acc,
    input wire [                    2:0] wks_slot,
    input wire                           wksf_valid,
    input wire [             MSHR_W-1:0] wksf_id,
    input wire [                    2:0] wksf_slot,
    input wire                           alloc_upd_valid,
    input wire                           fill_upd_valid,
    input wire                           upg_upd_valid
);

  localparam LINE_W = `RBH_LINE_W;
  localparam SET_W = $clog2(SETS);

  reg     [    MSHRS-1:0] ack_owed_reg;
  reg                     duplicate;
  reg     [     MSHR_W:0] skip_reg        [MSHRS];
  reg                     starved;
  reg     [NUM_HARTS-1:0] aborted_reg;
  reg                     load_discarded;
  reg                     store_discarded;
  integer                 i;
  integer                 j;
  integer                 k;
  integer                 h;

  // Find two live entries for one line
  always @* begin
    duplicate = 1'b0;
    for (i = 0; i < MSHRS; i = i + 1) begin
      for (j = i + 1; j < MSHRS; j = j + 1) begin
        if (entry_valid[i] && entry_valid[j] &&
                    entry_line[i*LINE_W+:LINE_W] == entry_line[j*LINE_W+:LINE_W]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  // Track the CompAck each transaction owes
  always @(posedge clk) begin
    if (!rst_n) begin
      ack_owed_reg <= {MSHRS{1'b0}};
    end else begin
      if (mreq_valid && mreq_ready) begin
        ack_owed_reg[mreq_id] <= 1'b1;
      end
      if (mack_valid && mack_ready) begin
        ack_owed_reg[mack_id] <= 1'b0;
      end
    end
  end

  // Count picks that pass over each waiting entry
  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < MSHRS; k = k + 1) begin
        skip_reg[k] <= '0;
      end
    end else begin
      for (k = 0; k < MSHRS; k = k + 1) begin
        if (!req_want[k] || (req_load && req_pick == k[MSHR_W-1:0])) begin
          skip_reg[k] <= '0;
        end else if (req_load) begin
          skip_reg[k] <= skip_reg[k] + 1'b1;
        end
      end
    end
  end

  always @* begin
    starved = 1'b0;
    for (k = 0; k < MSHRS; k = k + 1) begin
      if (skip_reg[k] >= MSHRS) begin
        starved = 1'b1;
      end
    end
  end

  // Find wake-ups of requests discarded at the last abort point
  always @(posedge clk) begin
    if (!rst_n) begin
      aborted_reg <= {NUM_HARTS{1'b0}};
    end else begin
      aborted_reg <= abort_point;
    end
  end

  always @* begin
    load_discarded  = 1'b0;
    store_discarded = 1'b0;
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (aborted_reg[h] && wkl_acc[`RBH_ACC_TX] && wkl_acc[`RBH_ACC_HART] == h[0]) begin
        load_discarded = 1'b1;
      end
      if (aborted_reg[h] && wks_acc[`RBH_ACC_TX] && wks_acc[`RBH_ACC_HART] == h[0]) begin
        store_discarded = 1'b1;
      end
    end
  end

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> rst_n || (!mreq_valid && !mack_valid && !wkl_valid && !wks_valid));

  // Entries and slots
  a_one_entry_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate);

  a_wake_load_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
        wkl_valid |-> entry_slot_live[wkl_id*SLOTS+wkl_slot] && entry_slot_fly[wkl_id*SLOTS+wkl_slot]);

  a_wake_store_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
        wks_valid |-> entry_slot_live[wks_id*SLOTS+wks_slot] &&
        entry_slot_fly[wks_id*SLOTS+wks_slot]);

  a_wake_load_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) wkl_valid |=> entry_slot_fly[$past(
      wkl_id
  )*SLOTS+$past(
      wkl_slot
  )]);

  a_return_load_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
        wklf_valid |-> entry_slot_fly[wklf_id*SLOTS+wklf_slot]);

  a_return_store_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
        wksf_valid |-> entry_slot_fly[wksf_id*SLOTS+wksf_slot]);

  a_one_wake_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
        wkl_valid && wks_valid && wks_ready |-> wkl_id != wks_id || wkl_slot != wks_slot);

  a_no_load_wake_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) !(wkl_valid && load_discarded));

  a_no_store_wake_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) !(wks_valid && store_discarded));

  // Coherence transactions
  a_compack_owed :
  assert property (@(posedge clk) disable iff (!rst_n) mack_valid |-> ack_owed_reg[mack_id]);

  a_request_after_compack :
  assert property (@(posedge clk) disable iff (!rst_n)
        mreq_valid |-> !ack_owed_reg[mreq_id] && !wbq_hit);

  // Report a read open exactly while it owes its CompAck
  a_read_open_owed :
  assert property (@(posedge clk) disable iff (!rst_n) entry_read_open == ack_owed_reg);

  // Park again a store that waits while its entry yields
  a_yield_store_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
        wks_valid && !wks_ready && entry_yield[wks_id] |=>
        !(wks_valid && wks_id == $past(wks_id) && wks_slot == $past(wks_slot)));

  a_request_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n) !starved);

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rfd_valid |-> exp_data[rfd_id]);

  a_grant_expected :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> exp_grant[grant_id]);

  // An Upgrade may be answered by a grant or, when the home no longer lists
  // this cache, by data, so only non-Upgrade entries expect one kind. The
  // entry whose grant is taken refuses data in that cycle.
  wire [MSHRS-1:0] grant_oh = grant_valid ? ({{(MSHRS - 1) {1'b0}}, 1'b1} << grant_id) : {MSHRS{1'b0}};

  a_grant_only_for_upgrade :
  assert property (@(posedge clk) disable iff (!rst_n) (exp_grant & ~exp_data & ~grant_oh) == {MSHRS{1'b0}});

  a_grant_refuses_data :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> !exp_data[grant_id]);

  a_refill_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
        rfd_valid |-> rfb_count < RFB_BEATS || rfd_release);

  a_refill_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) rfb_count <= RFB_BEATS);

  c_alloc :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_upd_valid);

  c_fill :
  cover property (@(posedge clk) disable iff (!rst_n) fill_upd_valid);

  c_upgrade :
  cover property (@(posedge clk) disable iff (!rst_n) upg_upd_valid);

  // Waiting eviction of the allocation pipe
  wire                   wait_valid = u_alloc.wait_valid_reg;
  wire [     MSHR_W-1:0] wait_id = u_alloc.wait_id_reg;
  wire [  `RBH_VK_W-1:0] wait_kind = u_alloc.wait_kind_reg;
  wire [`RBH_LINE_W-1:0] wait_line = u_alloc.wait_line;
  wire                   wait_go = u_alloc.wait_go;
  wire                   wait_cancel = u_alloc.wait_cancel;
  wire                   wait_hit = u_alloc.wait_hit;
  wire                   stage_valid = u_alloc.e_valid_reg;
  wire [     MSHR_W-1:0] stage_id = u_alloc.e_id_reg;
  wire [`RBH_LINE_W-1:0] stage_line = u_alloc.e_line;
  wire                   stage_go = u_alloc.e_go;
  wire                   stage_fail = u_alloc.e_cancel || u_alloc.e_bounce;
  wire                   stage_park = u_alloc.e_park;
  wire [     MSHR_W-1:0] take_id = u_alloc.alloc_take_id;
  wire [`RBH_LINE_W-1:0] take_line = entry_line[take_id*LINE_W+:LINE_W];

  a_wait_needs_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
        wait_valid |-> wait_kind == `RBH_VK_WB_RELEASE || wait_kind == `RBH_VK_WB_KEEP ||
        wait_kind == `RBH_VK_EVICT);

  a_wait_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
        wait_valid && !wait_go && !wait_cancel |=> wait_valid && $stable(
      wait_id
  ) && $stable(
      wait_line
  ) && ($stable(
      wait_kind
  ) || $past(
      |u_alloc.tx_end
  )));

  a_wait_parks_once :
  assert property (@(posedge clk) disable iff (!rst_n) stage_park |-> !wait_valid);

  a_wait_entry_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
        wait_valid |-> entry_valid[wait_id] && !u_alloc.alloc_want[wait_id] &&
        !(stage_valid && stage_id == wait_id));

  a_wait_set_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
        wait_valid && stage_valid |-> stage_line[SET_W-1:0] != wait_line[SET_W-1:0]);

  a_wait_set_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
        wait_valid && u_alloc.alloc_take |-> take_line[SET_W-1:0] != wait_line[SET_W-1:0]);

  a_wait_go_ready :
  assert property (@(posedge clk) disable iff (!rst_n) u_alloc.wbe_valid |-> u_alloc.wbe_ready);

  a_wait_go_unhit :
  assert property (@(posedge clk) disable iff (!rst_n) wait_go |-> !wait_hit);

  a_wait_one_event :
  assert property (@(posedge clk) disable iff (!rst_n)
        !((wait_go || wait_cancel) && (stage_go || stage_fail || stage_park)));

  c_wait_passed :
  cover property (@(posedge clk) disable iff (!rst_n) wait_valid && stage_go);

  c_wait_bounce :
  cover property (@(posedge clk) disable iff (!rst_n) wait_valid && u_alloc.e_bounce);

  c_wait_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) wait_cancel);

  // Copy A between victim reads and loads
  // The debt is rebuilt here from the grants and the allocation events. A
  // victim read that took copy A from a load and whose allocation failed must
  // let the next load through, and without such a debt a replayed load must
  // not hold a victim read off.
  wire load_asks = u_alloc.ld_l1_valid;
  wire load_replayed = load_asks && !u_alloc.ld_l1_fresh && !u_alloc.ld_l1_woken;
  wire load_granted = load_asks && !u_alloc.vt_req && !u_alloc.tw_req[0];
  reg  choice_refused_reg;
  reg  stage_refused_reg;
  reg  load_debt_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      choice_refused_reg <= 1'b0;
      stage_refused_reg  <= 1'b0;
      load_debt_reg      <= 1'b0;
    end else begin
      choice_refused_reg <= u_alloc.vt_gnt && load_asks;
      if (u_alloc.v_ok) begin
        stage_refused_reg <= choice_refused_reg;
      end
      if ((u_alloc.alloc_miss && choice_refused_reg) || (stage_fail && stage_refused_reg)) begin
        load_debt_reg <= 1'b1;
      end else if (load_granted) begin
        load_debt_reg <= 1'b0;
      end
    end
  end

  a_vt_repays_load :
  assert property (@(posedge clk) disable iff (!rst_n) load_debt_reg && load_asks |-> !u_alloc.vt_req);

  a_vt_replay_no_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
        u_alloc.t_valid_reg && load_replayed && !load_debt_reg |-> u_alloc.vt_req);

  c_vt_repays_load :
  cover property (@(posedge clk) disable iff (!rst_n) load_debt_reg && load_granted && u_alloc.t_valid_reg);

  // Entries that bounced yield the allocation pick
  reg [MSHRS-1:0] bounced_reg;

  always @(posedge clk) begin
    if (!rst_n || !wait_valid) begin
      bounced_reg <= {MSHRS{1'b0}};
    end else begin
      bounced_reg <= bounced_reg & entry_valid;
      if (u_alloc.e_bounce) begin
        bounced_reg[stage_id] <= 1'b1;
      end
    end
  end

  wire [MSHRS-1:0] ready_unbounced = u_alloc.alloc_ready & ~bounced_reg;

  a_bounced_pick_last :
  assert property (@(posedge clk) disable iff (!rst_n)
        u_alloc.alloc_take && ready_unbounced != {MSHRS{1'b0}} |-> !bounced_reg[take_id]);

  c_bounced_passed :
  cover property (@(posedge clk) disable iff (!rst_n)
        u_alloc.alloc_take && !bounced_reg[take_id] && (u_alloc.alloc_ready & bounced_reg) != {MSHRS{1'b0}});

endmodule

bind rbh_mshr rbh_mshr_sva #(
    .NUM_HARTS(NUM_HARTS),
    .SETS     (SETS),
    .MSHRS    (MSHRS),
    .RFB_BEATS(RFB_BEATS)
) u_rbh_mshr_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .entry_valid    (entry_valid),
    .entry_line     (entry_line),
    .entry_slot_live(entry_slot_live),
    .entry_slot_fly (entry_slot_fly),
    .rfb_count      (rfb_count),
    .mreq_valid     (mreq_valid),
    .mreq_ready     (mreq_ready),
    .mreq_id        (mreq_id),
    .wbq_hit        (wbq_hit),
    .entry_read_open(entry_read_open),
    .entry_yield    (entry_yield),
    .req_want       (req_want),
    .req_any        (req_any),
    .req_pick       (req_pick),
    .req_load       (req_load),
    .mack_valid     (mack_valid),
    .mack_ready     (mack_ready),
    .mack_id        (mack_id),
    .grant_valid    (grant_valid),
    .grant_id       (grant_id),
    .rfd_valid      (rfd_valid),
    .rfd_id         (rfd_id),
    .rfd_release    (rfd_release),
    .exp_grant      (exp_grant),
    .exp_data       (exp_data),
    .abort_point    (abort_point),
    .wkl_valid      (wkl_valid),
    .wkl_id         (wkl_id),
    .wkl_acc        (wkl_acc),
    .wkl_slot       (wkl_slot),
    .wklf_valid     (wklf_valid),
    .wklf_id        (wklf_id),
    .wklf_slot      (wklf_slot),
    .wks_valid      (wks_valid),
    .wks_ready      (wks_ready),
    .wks_id         (wks_id),
    .wks_acc        (wks_acc),
    .wks_slot       (wks_slot),
    .wksf_valid     (wksf_valid),
    .wksf_id        (wksf_id),
    .wksf_slot      (wksf_slot),
    .alloc_upd_valid(alloc_upd_valid),
    .fill_upd_valid (fill_upd_valid),
    .upg_upd_valid  (upg_upd_valid)
);

// Parked store order
module rbh_mshr_entry_sva #(
    parameter SLOTS = `RBH_SLOTS_DEF
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   st_issue,
    input wire [            2:0] st_issue_slot,
    input wire [      SLOTS-1:0] live_reg,
    input wire [SLOTS*SLOTS-1:0] older_reg,
    input wire [      SLOTS-1:0] slot_store,
    input wire [      SLOTS-1:0] slot_tx,
    input wire [      SLOTS-1:0] slot_hart
);

  reg     [SLOTS-1:0] plain_ahead;
  integer             k;
  integer             j;

  // Find stores with an older plain store of their hart
  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      plain_ahead[k] = 1'b0;
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (older_reg[j*SLOTS+k] && live_reg[j] && slot_store[j] && !slot_tx[j] &&
            slot_hart[j] == slot_hart[k]) begin
          plain_ahead[k] = 1'b1;
        end
      end
    end
  end

  a_tx_store_after_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
        st_issue && slot_store[st_issue_slot] && slot_tx[st_issue_slot] |->
        !plain_ahead[st_issue_slot]);

endmodule

bind rbh_mshr_entry rbh_mshr_entry_sva #(
    .SLOTS(SLOTS)
) u_rbh_mshr_entry_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .st_issue     (st_issue),
    .st_issue_slot(st_issue_slot),
    .live_reg     (live_reg),
    .older_reg    (older_reg),
    .slot_store   (slot_store),
    .slot_tx      (slot_tx),
    .slot_hart    (slot_hart)
);

// Read-set bits of an eviction
module rbh_mshr_alloc_sva #(
    parameter NUM_HARTS = 1
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [NUM_HARTS-1:0] commit_point,
    input wire [NUM_HARTS-1:0] abort_point,
    input wire                 e_valid_reg,
    input wire [NUM_HARTS-1:0] e_sig_reg,
    input wire [`RBH_VK_W-1:0] e_kind_reg,
    input wire                 wait_valid_reg,
    input wire [NUM_HARTS-1:0] wait_sig_reg,
    input wire [`RBH_VK_W-1:0] wait_kind_reg,
    input wire [NUM_HARTS-1:0] sig_ins_valid
);

  wire [NUM_HARTS-1:0] tx_end = commit_point | abort_point;
  wire stage_read = e_kind_reg == `RBH_VK_WB_KEEP || e_kind_reg == `RBH_VK_SILENT;
  wire wait_read = wait_kind_reg == `RBH_VK_WB_KEEP || wait_kind_reg == `RBH_VK_SILENT;

  a_sig_none_after_point :
  assert property (@(posedge clk) disable iff (!rst_n)
        |tx_end |=> (sig_ins_valid & $past(tx_end)) == '0);

  a_sig_stage_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
        |tx_end |=> !e_valid_reg || (e_sig_reg & $past(tx_end)) == '0);

  a_sig_wait_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
        |tx_end |=> !wait_valid_reg || (wait_sig_reg & $past(tx_end)) == '0);

  a_stage_kind_read :
  assert property (@(posedge clk) disable iff (!rst_n)
        e_valid_reg |-> stage_read == (e_sig_reg != '0));

  a_wait_kind_read :
  assert property (@(posedge clk) disable iff (!rst_n)
        wait_valid_reg |-> wait_read == (wait_sig_reg != '0));

endmodule

bind rbh_mshr_alloc rbh_mshr_alloc_sva #(
    .NUM_HARTS(NUM_HARTS)
) u_rbh_mshr_alloc_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .commit_point  (commit_point),
    .abort_point   (abort_point),
    .e_valid_reg   (e_valid_reg),
    .e_sig_reg     (e_sig_reg),
    .e_kind_reg    (e_kind_reg),
    .wait_valid_reg(wait_valid_reg),
    .wait_sig_reg  (wait_sig_reg),
    .wait_kind_reg (wait_kind_reg),
    .sig_ins_valid (sig_ins_valid)
);
