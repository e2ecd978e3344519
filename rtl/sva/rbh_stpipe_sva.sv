// Store pipe checkers
`include "rbh_defs.vh"

module rbh_stpipe_sva #(
    parameter NUM_HARTS    = 1,
    parameter SMB_ENTRIES  = 8,
    parameter HOLD_ENTRIES = 8,
    parameter SMB_CNT_W    = 4,
    parameter HOLD_CNT_W   = 3,
    parameter CC_ENTRIES   = 4,
    parameter CC_CNT_W     = 3
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  wake_take,
    input wire                  wake_want,
    input wire                  retry_go,
    input wire                  hold_pick_valid,
    input wire                  smb_room,
    input wire [ NUM_HARTS-1:0] port_take_vec,
    input wire [ NUM_HARTS-1:0] s_st_valid,
    input wire [ NUM_HARTS-1:0] port_direct,
    input wire                  port_take,
    input wire                  port_skid_valid,
    input wire                  open_reg,
    input wire [   SMB_CNT_W:0] smb_claimed,
    input wire [HOLD_CNT_W-1:0] hold_count,
    input wire                  hold_push,
    input wire [HOLD_ENTRIES-1:0] hold_done,
    input wire [HOLD_ENTRIES-1:0] hold_again,
    input wire [HOLD_ENTRIES-1:0] hold_live,
    input wire [HOLD_ENTRIES-1:0] hold_free_slot,
    input wire [HOLD_ENTRIES-1:0] hold_push_slot,
    input wire [HOLD_ENTRIES-1:0] hold_pop_slot,
    input wire                  ldchk_valid,
    input wire                  ldchk_same_dw,
    input wire [`RBH_DWA_W-1:0] ldchk_dwa,
    input wire [`RBH_DWA_W-1:0] s2_dwa_reg,
    input wire [HOLD_ENTRIES-1:0] hold_behind,
    input wire [HOLD_ENTRIES-1:0] hold_pick_slot,
    input wire [HOLD_ENTRIES-1:0] hold_flight,
    input wire                  hold_line_hit,
    input wire                  retry_done,
    input wire [HOLD_ENTRIES-1:0] s2_slot_reg,
    input wire                  s2_retry_reg,
    input wire                  s2_wake_reg,
    input wire                  perform,
    input wire                  park,
    input wire                  err_resp,
    input wire                  s3_resp_reg,
    input wire [ NUM_HARTS-1:0] m_str_valid,
    input wire                  s2_valid_reg,
    input wire                  s2_rsv_reg,
    input wire                  wb_rsv_req,
    input wire                  rsv_entry,
    input wire                  wb_rsv_ok,
    input wire                  wb_rsv_rel,
    input wire                  cc_alloc_valid,
    input wire                  cc_lr_req,
    input wire                  smb_cc_busy,
    input wire                  cc_lr_gnt,
    input wire                  cc_cap_valid,
    input wire [CC_ENTRIES-1:0] cc_valid,
    input wire [CC_ENTRIES-1:0] cc_snoop_read,
    input wire                  cc_head_read,
    input wire [CC_CNT_W-1:0]   cc_count,
    input wire                  stm_valid,
    input wire                  stm_park,
    input wire                  wk_valid,
    input wire                  wk_ready,
    input wire                  wkf_valid,
    input wire                  s3_wake_reg,
    input wire                  stblk_valid,
    input wire                  stblk_hit,
    input wire [ NUM_HARTS-1:0] s_st_ready,
    input wire [ NUM_HARTS-1:0] port_hold,
    input wire [ NUM_HARTS-1:0] abort_point,
    input wire [`RBH_HART_W-1:0] s2_hart_reg,
    input wire                  s2_live,
    input wire                  s2_eval,
    input wire                  s2_tx_reg,
    input wire                  s2_w_own,
    input wire                  s2_match,
    input wire                  snoop_meet,
    input wire                  match_unique,
    input wire                  match_xw,
    input wire                  cc_need,
    input wire                  cc_line_pend,
    input wire                  cc_full,
    input wire                  rsv_missing,
    input wire                  s2_xdet,
    input wire                  stq_det,
    input wire                  fifo_order,
    input wire                  stm_match,
    input wire                  hold_out,
    input wire [ NUM_HARTS-1:0] drain_hold
);

  // One store enters S0 per cycle
  a_one_accept :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {wake_take, retry_go, port_take}
  ));

  a_one_port_store :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({port_direct, port_skid_valid}));

  // Enter one port store whenever one is presented and no stall applies
  // A store waits in the skid register for one cycle only, and no store is
  // accepted while it waits.
  a_port_store_enters :
  assert property (@(posedge clk) disable iff (!rst_n)
      (open_reg && (s_st_valid & ~port_hold) != '0) || port_skid_valid |-> port_take);

  a_port_skid_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_skid_valid |-> port_take_vec == '0 ##1 !port_skid_valid);

  a_direct_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) (port_direct & ~port_take_vec) == '0);

  // Merge buffer never promised beyond its size
  a_smb_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) smb_claimed <= SMB_ENTRIES);

  // Enter a ready held store and a wake-up within their bounds
  // Only cycles in which the merge buffer has room count, because both wait
  // for it. A waiting tag write blocks at most every second free S0 cycle,
  // and a retry and a wake-up take turns in the others.
  localparam RETRY_WAIT_MAX = 11;
  localparam WAKE_WAIT_MAX = 12;
  reg [3:0] retry_wait_reg;
  reg [3:0] wake_wait_reg;

  always @(posedge clk) begin
    if (!rst_n || retry_go || !hold_pick_valid) begin
      retry_wait_reg <= 4'd0;
    end else if (smb_room && retry_wait_reg != 4'hF) begin
      retry_wait_reg <= retry_wait_reg + 4'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || wake_take || !wk_valid) begin
      wake_wait_reg <= 4'd0;
    end else if (smb_room && wake_want && wake_wait_reg != 4'hF) begin
      wake_wait_reg <= wake_wait_reg + 4'd1;
    end
  end

  a_retry_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_pick_valid && smb_room && retry_wait_reg >= RETRY_WAIT_MAX |-> retry_go);
  a_wake_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      wake_want && smb_room && wake_wait_reg >= WAKE_WAIT_MAX |-> wake_take);

  // Bound every drain closure of a hart
  localparam DRAIN_MAX = 16;
  reg [4:0] drain_run_reg[NUM_HARTS];

  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_drain
    always @(posedge clk) begin
      if (!rst_n || !drain_hold[h]) begin
        drain_run_reg[h] <= 5'd0;
      end else if (drain_run_reg[h] != 5'h1F) begin
        drain_run_reg[h] <= drain_run_reg[h] + 5'd1;
      end
    end

    a_drain_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        drain_hold[h] |-> drain_run_reg[h] < DRAIN_MAX);
  end

  // Match the per-way S2 decisions with their scalar form
  logic own_abort;
  always_comb begin
    own_abort = 1'b0;
    for (int n = 0; n < NUM_HARTS; n++) if (32'(s2_hart_reg) == n) own_abort = abort_point[n];
  end

  wire perform_ref = s2_eval && s2_match && match_unique && !match_xw && !snoop_meet &&
      !(cc_need && (cc_full || cc_line_pend || rsv_missing)) && !(s2_xdet && stq_det) &&
      !(!s2_tx_reg && s2_w_own && own_abort) &&
      (s2_wake_reg || (!fifo_order && !stblk_hit && !stm_match));
  wire hold_ref = s2_live && !s2_wake_reg && !perform && !(stm_valid && stm_park);

  a_perform_select :
  assert property (@(posedge clk) disable iff (!rst_n) perform == perform_ref);
  a_clean_copy_select :
  assert property (@(posedge clk) disable iff (!rst_n) cc_alloc_valid == (perform && cc_need));
  a_hold_select :
  assert property (@(posedge clk) disable iff (!rst_n) hold_out == hold_ref);
  a_push_select :
  assert property (@(posedge clk) disable iff (!rst_n) hold_push == (hold_out && !s2_retry_reg));

  // Held store buffer bounds
  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hold_count <= HOLD_ENTRIES);
  a_hold_push :
  assert property (@(posedge clk) disable iff (!rst_n) hold_push |-> (hold_count < HOLD_ENTRIES));

  // Registered free slot is the lowest free one
  a_hold_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_free_slot == (~hold_live & (hold_live + {{(HOLD_ENTRIES - 1) {1'b0}}, 1'b1})));

  // Slots seen by the load pipe
  // The offered slot is free, a reported slot is never live, and a slot
  // that left the buffer or was offered without a push is reported one
  // cycle later.
  a_hold_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n) (hold_push_slot & hold_live) == '0);
  a_hold_pop_not_live :
  assert property (@(posedge clk) disable iff (!rst_n) (hold_pop_slot & hold_live) == '0);
  a_hold_pop_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> ($past(hold_live | hold_push_slot) & ~hold_live & ~hold_pop_slot) == '0);

  // The load pipe's registered compare names the store now in S2
  a_ldchk_same_dw :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldchk_valid |-> ldchk_same_dw == (ldchk_dwa == s2_dwa_reg));

  // A retried store comes back to its own slot exactly once
  a_hold_slot_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(s2_slot_reg));
  a_hold_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      retry_done |-> $onehot(hold_done | hold_again) && (s2_slot_reg & ~hold_live) == '0);
  a_hold_return_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      retry_done |-> (s2_slot_reg & ~hold_flight) == '0);
  a_hold_launch :
  assert property (@(posedge clk) disable iff (!rst_n)
      retry_go |-> $onehot(hold_pick_slot) && (hold_pick_slot & (hold_flight | ~hold_live)) == '0);

  // Stores of one line leave the buffer in their order
  a_hold_line_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (perform || park) && s2_retry_reg |-> (s2_slot_reg & hold_behind) == '0);
  a_hold_line_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (perform || park) && !s2_retry_reg && !s2_wake_reg |-> !hold_line_hit);

  // Exactly one response per performed store
  a_resp_after_perform :
  assert property (@(posedge clk) disable iff (!rst_n) (perform || err_resp) |=> s3_resp_reg);
  a_resp_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) s3_resp_reg |-> $past(perform || err_resp));
  a_one_resp :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(m_str_valid));
  a_perform_not_parked :
  assert property (@(posedge clk) disable iff (!rst_n) !(perform && park));

  // Wbuf reservations are taken when offered and end exactly once at S2
  a_rsv_ok :
  assert property (@(posedge clk) disable iff (!rst_n) wb_rsv_req |-> wb_rsv_ok);
  a_rsv_entry :
  assert property (@(posedge clk) disable iff (!rst_n) wb_rsv_req == rsv_entry);
  a_rsv_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s2_valid_reg && s2_rsv_reg) |-> (wb_rsv_rel != cc_alloc_valid));
  a_rsv_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) cc_alloc_valid |-> s2_rsv_reg);
  a_rsv_rel :
  assert property (@(posedge clk) disable iff (!rst_n) wb_rsv_rel |-> s2_rsv_reg);

  // Clean-copy read only after older entries of its line drained
  a_cc_drained :
  assert property (@(posedge clk) disable iff (!rst_n) cc_lr_req |-> !smb_cc_busy);
  a_cc_capture :
  assert property (@(posedge clk) disable iff (!rst_n) (cc_lr_req && cc_lr_gnt) |=> cc_cap_valid);
  a_cc_cap_cause :
  assert property (@(posedge clk) disable iff (!rst_n) cc_cap_valid |-> $past(
      cc_lr_req && cc_lr_gnt || cc_snoop_read != '0
  ));

  // Copies read by a snoop line read, one at a time and never beside the head
  a_cc_snoop_read_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cc_snoop_read));
  a_cc_snoop_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (cc_snoop_read & ~cc_valid) == '0);
  a_cc_snoop_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(cc_head_read && cc_snoop_read != '0));
  a_cc_count :
  assert property (@(posedge clk) disable iff (!rst_n) cc_count >= CC_CNT_W'($countones(cc_valid)));

  // Woken stores report once, three cycles after wake-up
  a_wake_report :
  assert property (@(posedge clk) disable iff (!rst_n) (wk_valid && wk_ready) |=> ##2 wkf_valid);
  a_wake_cause :
  assert property (@(posedge clk) disable iff (!rst_n) wkf_valid |-> s3_wake_reg);

  // Park only what was presented
  a_park_presented :
  assert property (@(posedge clk) disable iff (!rst_n) (stm_park && park) |-> stm_valid);

  // A store behind an older waiting load neither performs nor parks
  a_order_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      stblk_valid && stblk_hit |-> !perform && !stm_valid);

  // Ready never in reset, in port hold or while a store waits
  a_ready_skid :
  assert property (@(posedge clk) disable iff (!rst_n) port_skid_valid |-> s_st_ready == '0);
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> s_st_ready == '0);
  a_ready_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (s_st_ready & port_hold) == '0);

endmodule

bind rbh_stpipe rbh_stpipe_sva #(
    .NUM_HARTS   (NUM_HARTS),
    .SMB_ENTRIES (SMB_ENTRIES),
    .HOLD_ENTRIES(HOLD_ENTRIES),
    .SMB_CNT_W   (SMB_CNT_W),
    .HOLD_CNT_W  (HOLD_CNT_W),
    .CC_ENTRIES  (CC_ENTRIES),
    .CC_CNT_W    ($clog2(CC_ENTRIES + 1))
) u_stpipe_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .wake_take     (u_port.wake_take),
    .wake_want     (u_port.wake_want),
    .retry_go      (retry_go),
    .hold_pick_valid(hold_pick_valid),
    .smb_room      (u_port.smb_room),
    .port_take_vec (u_port.port_take_vec),
    .s_st_valid    (s_st_valid),
    .port_direct   (u_port.port_direct),
    .port_take     (u_port.port_take),
    .port_skid_valid(port_skid_valid),
    .open_reg      (u_port.open_reg),
    .smb_claimed   (u_port.smb_claimed),
    .hold_count    (hold_count),
    .hold_push     (hold_push),
    .hold_done     (hold_done),
    .hold_again    (hold_again),
    .hold_live     (hold_live),
    .hold_free_slot(u_hold.push_oh_reg),
    .hold_push_slot(hold_push_slot),
    .hold_pop_slot (hold_pop_slot),
    .ldchk_valid   (ldchk_valid),
    .ldchk_same_dw (ldchk_same_dw),
    .ldchk_dwa     (ldchk_dwa),
    .s2_dwa_reg    (s2_dwa_reg),
    .hold_behind   (hold_behind),
    .hold_pick_slot(hold_pick_slot),
    .hold_flight   (u_hold.flight_reg),
    .hold_line_hit (hold_line_hit),
    .retry_done    (retry_done),
    .s2_slot_reg   (s2_slot_reg),
    .s2_retry_reg  (s2_retry_reg),
    .s2_wake_reg   (s2_wake_reg),
    .perform       (perform),
    .park          (stm_valid && stm_park),
    .err_resp      (err_resp),
    .s3_resp_reg   (s3_resp_reg),
    .m_str_valid   (m_str_valid),
    .s2_valid_reg  (s2_valid_reg),
    .s2_rsv_reg    (s2_rsv_reg),
    .wb_rsv_req    (wb_rsv_req),
    .rsv_entry     (s0_valid && s0_rsv),
    .wb_rsv_ok     (wb_rsv_ok),
    .wb_rsv_rel    (wb_rsv_rel),
    .cc_alloc_valid(cc_alloc_valid),
    .cc_lr_req     (cc_lr_req),
    .smb_cc_busy   (smb_cc_busy),
    .cc_lr_gnt     (cc_lr_gnt),
    .cc_cap_valid  (cc_cap_valid),
    .cc_valid      (u_ccq.valid_reg),
    .cc_snoop_read (u_ccq.snoop_read_oh),
    .cc_head_read  (u_ccq.head_read),
    .cc_count      (u_ccq.count_reg),
    .stm_valid     (stm_valid),
    .stm_park      (stm_park),
    .wk_valid      (wk_valid),
    .wk_ready      (wk_ready),
    .wkf_valid     (wkf_valid),
    .s3_wake_reg   (s3_wake_reg),
    .stblk_valid   (stblk_valid),
    .stblk_hit     (stblk_hit),
    .s_st_ready    (s_st_ready),
    .port_hold     (port_hold | drain_hold),
    .abort_point   (abort_point),
    .s2_hart_reg   (s2_hart_reg),
    .s2_live       (s2_live),
    .s2_eval       (s2_eval),
    .s2_tx_reg     (s2_tx_reg),
    .s2_w_own      (s2_w_own),
    .s2_match      (|match_oh),
    .snoop_meet    (snoop_meet),
    .match_unique  (match_unique),
    .match_xw      (match_xw),
    .cc_need       (cc_need),
    .cc_line_pend  (cc_line_pend),
    .cc_full       (cc_full),
    .rsv_missing   (rsv_missing),
    .s2_xdet       (s2_xdet),
    .stq_det       (stq_det),
    .fifo_order    (fifo_order),
    .stm_match     (stm_match),
    .hold_out      (hold_out),
    .drain_hold    (drain_hold)
);
