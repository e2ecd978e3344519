// Store pipe checkers
`include "rbh_defs.vh"

module rbh_stpipe_sva #(
    parameter NUM_HARTS    = 1,
    parameter SMB_ENTRIES  = 8,
    parameter HOLD_ENTRIES = 8,
    parameter SMB_CNT_W    = 4,
    parameter HOLD_CNT_W   = 3,
    parameter WAYS         = 8,
    parameter SET_W        = 7,
    parameter WAY_W        = 3,
    parameter TAG_W        = 20,
    parameter CC_ENTRIES   = 4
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
    input wire                  wb_rsv_ok,
    input wire                  wb_rsv_rel,
    input wire                  cc_alloc_valid,
    input wire                  cc_lr_req,
    input wire                  smb_cc_busy,
    input wire                  cc_lr_gnt,
    input wire                  cc_cap_valid,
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

    // merge-buffer entries and the line state seen at S2
    input wire [SMB_ENTRIES-1:0] smb_valid,
    input wire [SMB_ENTRIES-1:0] smb_fill_new,
    input wire [      SET_W-1:0] smb_set      [0:SMB_ENTRIES-1],
    input wire [      WAY_W-1:0] smb_way      [0:SMB_ENTRIES-1],
    input wire [      SET_W-1:0] s2_set,
    input wire [      TAG_W-1:0] s2_tag,
    input wire                   s2_tag_ok_reg,
    input wire [       WAYS-1:0] st_st_valid,
    input wire [ WAYS*TAG_W-1:0] st_tag_rdata,
    input wire                   snp_p2_hit,
    input wire                   snp_p2_inv,
    input wire [      SET_W-1:0] snp_p2_set,
    input wire [      WAY_W-1:0] snp_p2_way,
    input wire [ CC_ENTRIES-1:0] cc_valid,
    input wire [      SET_W-1:0] cc_set       [ 0:CC_ENTRIES-1],
    input wire [      WAY_W-1:0] cc_way       [ 0:CC_ENTRIES-1]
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

  // Held store buffer bounds
  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hold_count <= HOLD_ENTRIES);
  a_hold_push :
  assert property (@(posedge clk) disable iff (!rst_n) hold_push |-> (hold_count < HOLD_ENTRIES));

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
      cc_lr_req && cc_lr_gnt
  ));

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

  // Merge-buffer entries stay on the line they were filled for
  // The line state is read for the S2 set only, so an entry is checked
  // whenever a store in S2 looks at its set. A snoop invalidates its line in
  // P2 and a clean copy may still be queued when an abort invalidates its
  // line. Both drain the entries of that way before they read the data, so
  // only such an entry may point at an invalid way.
  reg [      TAG_W-1:0] smb_tag_reg     [0:SMB_ENTRIES-1];
  reg [SMB_ENTRIES-1:0] smb_snooped_reg;
  genvar e;
  generate
    for (e = 0; e < SMB_ENTRIES; e = e + 1) begin : g_smb_line
      wire snooped_now = snp_p2_hit && snp_p2_inv && smb_valid[e] && smb_set[e] == snp_p2_set &&
          smb_way[e] == snp_p2_way;
      wire here = smb_valid[e] && smb_set[e] == s2_set;
      wire [CC_ENTRIES-1:0] copy_pending;
      for (genvar c = 0; c < CC_ENTRIES; c = c + 1) begin : g_cc
        assign copy_pending[c] = cc_valid[c] && cc_set[c] == smb_set[e] && cc_way[c] == smb_way[e];
      end

      always @(posedge clk) begin
        if (smb_fill_new[e]) smb_tag_reg[e] <= s2_tag;
        if (!rst_n || smb_fill_new[e]) smb_snooped_reg[e] <= 1'b0;
        else if (snooped_now) smb_snooped_reg[e] <= 1'b1;
      end

      a_smb_line_valid :
      assert property (@(posedge clk) disable iff (!rst_n)
          (here && !smb_snooped_reg[e] && copy_pending == '0) |-> st_st_valid[smb_way[e]]);
      a_smb_line_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          (here && s2_tag_ok_reg && st_st_valid[smb_way[e]]) |->
          (st_tag_rdata[smb_way[e]*TAG_W+:TAG_W] == smb_tag_reg[e]));
    end
  endgenerate

endmodule

bind rbh_stpipe rbh_stpipe_sva #(
    .NUM_HARTS   (NUM_HARTS),
    .SMB_ENTRIES (SMB_ENTRIES),
    .HOLD_ENTRIES(HOLD_ENTRIES),
    .SMB_CNT_W   (SMB_CNT_W),
    .HOLD_CNT_W  (HOLD_CNT_W),
    .WAYS        (WAYS),
    .SET_W       (SET_W),
    .WAY_W       (WAY_W),
    .TAG_W       (TAG_W),
    .CC_ENTRIES  (CC_ENTRIES)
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
    .hold_behind   (hold_behind),
    .hold_pick_slot(hold_pick_slot),
    .hold_flight   (u_hold.flight_reg),
    .hold_line_hit (hold_line_hit),
    .retry_done    (retry_done),
    .s2_slot_reg   (s2_slot_reg),
    .s2_retry_reg  (s2_retry_reg),
    .s2_wake_reg   (s2_wake_reg),
    .perform       (perform),
    .park          (park),
    .err_resp      (err_resp),
    .s3_resp_reg   (s3_resp_reg),
    .m_str_valid   (m_str_valid),
    .s2_valid_reg  (s2_valid_reg),
    .s2_rsv_reg    (s2_rsv_reg),
    .wb_rsv_req    (wb_rsv_req),
    .wb_rsv_ok     (wb_rsv_ok),
    .wb_rsv_rel    (wb_rsv_rel),
    .cc_alloc_valid(cc_alloc_valid),
    .cc_lr_req     (cc_lr_req),
    .smb_cc_busy   (smb_cc_busy),
    .cc_lr_gnt     (cc_lr_gnt),
    .cc_cap_valid  (cc_cap_valid),
    .stm_valid     (stm_valid),
    .stm_park      (stm_park),
    .wk_valid      (wk_valid),
    .wk_ready      (wk_ready),
    .wkf_valid     (wkf_valid),
    .s3_wake_reg   (s3_wake_reg),
    .stblk_valid   (stblk_valid),
    .stblk_hit     (stblk_hit),
    .s_st_ready    (s_st_ready),
    .port_hold     (port_hold),
    .smb_valid     (u_smb.valid_reg),
    .smb_fill_new  (u_smb.fill_new),
    .smb_set       (u_smb.set_reg),
    .smb_way       (u_smb.way_reg),
    .s2_set        (s2_set),
    .s2_tag        (s2_tag),
    .s2_tag_ok_reg (s2_tag_ok_reg),
    .st_st_valid   (st_st_valid),
    .st_tag_rdata  (st_tag_rdata),
    .snp_p2_hit    (snp_p2_hit),
    .snp_p2_inv    (snp_p2_inv),
    .snp_p2_set    (snp_p2_set),
    .snp_p2_way    (snp_p2_way),
    .cc_valid      (u_ccq.valid_reg),
    .cc_set        (u_ccq.set_reg),
    .cc_way        (u_ccq.way_reg)
);
