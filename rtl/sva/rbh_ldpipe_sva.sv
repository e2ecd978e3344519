// Load pipeline checker
`include "rbh_defs.vh"

module rbh_ldpipe_sva #(
    parameter NUM_HARTS    = 1,
    parameter MSHR_W       = 4,
    parameter REPLAY_DEPTH = 4,
    parameter HOLD_W       = 4,
    parameter COUNT_W      = $clog2(REPLAY_DEPTH + 1)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [            NUM_HARTS-1:0] s_ld_valid,
    input logic [            NUM_HARTS-1:0] s_ld_ready,
    input logic [            NUM_HARTS-1:0] port_hold,
    input logic                             open_reg,
    input logic                             port_take,
    input logic                             port_skid_valid,
    input logic                             spare_valid,
    input logic [            NUM_HARTS-1:0] abort_point,
    input logic [            NUM_HARTS-1:0] m_ldr_valid,
    input logic [NUM_HARTS*`RBH_CTAG_W-1:0] m_ldr_tag,
    input logic [NUM_HARTS*`RBH_DATA_W-1:0] m_ldr_data,
    input logic [            NUM_HARTS-1:0] m_ldr_err,
    input logic [            NUM_HARTS-1:0] uc_det,
    input logic                             wk_valid,
    input logic                             wk_arrive,
    input logic                             skid_valid_reg,
    input logic [               MSHR_W-1:0] wk_id,
    input logic [                      2:0] wk_slot,
    input logic                             wkf_valid,
    input logic [               MSHR_W-1:0] wkf_id,
    input logic [                      2:0] wkf_slot,
    input logic                             ldm_valid,
    input logic                             ldm_miss,
    input logic                             ldm_match,
    input logic                             ldm_park,
    input logic                             replay_take,
    input logic                             replay_pop,
    input logic                             queue_push,
    input logic [              COUNT_W-1:0] queue_free,
    input logic                             l0_valid,
    input logic                             l0_discard,
    input logic                             l0_uc,
    input logic                             l0_tx,
    input logic [            NUM_HARTS-1:0] l0_hart_oh,
    input logic [          `RBH_CTAG_W-1:0] l0_core_tag,
    input logic                             l1_valid_reg,
    input logic                             l2_valid_reg,
    input logic                             l2_respond,
    input logic [            `RBH_BE_W-1:0] l2_be_reg,
    input logic                             l3_tx_reg,
    input logic [            NUM_HARTS-1:0] l3_hart_oh_reg,
    input logic [               HOLD_W-1:0] hold_live,
    input logic [               HOLD_W-1:0] hold_pop,
    input logic [               HOLD_W-1:0] l1_hold_reg,
    input logic [               HOLD_W-1:0] l2_hold_reg,
    input logic [               HOLD_W-1:0] queue_head_hold
);

  localparam int DEPTH = REPLAY_DEPTH;
  localparam int TAG_W = `RBH_CTAG_W;
  localparam int DATA_W = `RBH_DATA_W;

  logic [NUM_HARTS-1:0] port_accept;
  logic                 l3_abort;
  logic [   DATA_W-1:0] be_mask;

  assign port_accept = s_ld_valid & s_ld_ready;
  assign l3_abort    = l3_tx_reg && ((abort_point & l3_hart_oh_reg) != '0);

  always_comb begin
    for (int b = 0; b < `RBH_BE_W; b++) begin
      be_mask[b*8+:8] = {8{l2_be_reg[b]}};
    end
  end

  // Keep three cycles of L0 and wake-up history
  logic [          2:0] l0_valid_history;
  logic [NUM_HARTS-1:0] l0_hart_history  [3];
  logic [    TAG_W-1:0] l0_tag_history   [3];
  logic [          2:0] uc_error_history;
  logic [NUM_HARTS-1:0] uc_hart_history  [3];
  logic [          2:0] discard_history;
  logic [          2:0] wake_history;
  logic [   MSHR_W-1:0] wake_id_history  [3];
  logic [          2:0] wake_slot_history[3];
  logic [   DATA_W-1:0] l3_be_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l0_valid_history <= '0;
      uc_error_history <= '0;
      discard_history  <= '0;
      wake_history     <= '0;
    end else begin
      l0_valid_history <= {l0_valid_history[1:0], l0_valid};
      uc_error_history <= {uc_error_history[1:0], port_take && l0_uc && !l0_tx};
      discard_history  <= {discard_history[1:0], l0_valid && l0_discard};
      wake_history     <= {wake_history[1:0], wk_valid};
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 2; i > 0; i--) begin
      l0_hart_history[i]   <= l0_hart_history[i-1];
      l0_tag_history[i]    <= l0_tag_history[i-1];
      uc_hart_history[i]   <= uc_hart_history[i-1];
      wake_id_history[i]   <= wake_id_history[i-1];
      wake_slot_history[i] <= wake_slot_history[i-1];
    end
    l0_hart_history[0]   <= l0_hart_oh;
    l0_tag_history[0]    <= l0_core_tag;
    uc_hart_history[0]   <= l0_hart_oh;
    wake_id_history[0]   <= wk_id;
    wake_slot_history[0] <= wk_slot;
    l3_be_mask           <= be_mask;
  end

  // Check ready in reset and in port hold
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> s_ld_ready == '0);

  a_ready_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (s_ld_ready & port_hold) == '0);

  // Take at most one load into L0 per cycle
  a_one_load_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {wk_valid, replay_take, port_take}
  ));

  // Enter one port load whenever one is presented and no stall applies
  // A load waits in the skid register for one cycle only, and no load is
  // accepted while it waits.
  a_port_load_enters :
  assert property (@(posedge clk) disable iff (!rst_n)
      (open_reg && (s_ld_valid & ~port_hold) != '0) || port_skid_valid |-> port_take);

  a_port_skid_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_skid_valid |-> port_accept == '0 ##1 !port_skid_valid);

  a_port_skid_both :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(port_accept) == '1 && NUM_HARTS > 1 |-> port_skid_valid);

  // Keep a waiting wake-up until L0 takes it
  a_skid_free_for_port :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_reg |-> port_accept == '0);

  a_skid_drains :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_reg && !port_take |-> wk_valid);

  a_spare_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> skid_valid_reg);

  a_spare_not_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(spare_valid && port_take && wk_arrive));

  a_wake_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      wk_arrive && port_take |=> skid_valid_reg);

  a_no_stall :
  assert property (@(posedge clk) disable iff (!rst_n) l0_valid |=> l1_valid_reg ##1 l2_valid_reg);

  // Name only live or just-freed slots in hold masks
  // Freed and unused slots arrive one cycle late on hold_pop, and a mask bit
  // outside both would let a store written into that slot pass as older.
  a_hold_mask_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((l1_hold_reg | l2_hold_reg | queue_head_hold) & ~hold_live & ~hold_pop) == '0);

  // Bound the replay queue
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_free <= COUNT_W'(DEPTH));

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push |-> (queue_free != '0) || replay_pop);

  // Answer in L3, three cycles after L0
  a_served_responds :
  assert property (@(posedge clk) disable iff (!rst_n) l2_respond |=> m_ldr_valid != '0 || l3_abort);

  a_response_from_l0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ldr_valid != '0 |-> l0_valid_history[2] && l0_hart_history[2] == m_ldr_valid);

  a_uc_error_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      uc_error_history[2] |-> m_ldr_valid == uc_hart_history[2]);

  // Keep discarded loads silent
  a_discard_silent :
  assert property (@(posedge clk) disable iff (!rst_n) discard_history[2] |-> m_ldr_valid == '0);

  a_abort_drops_l3 :
  assert property (@(posedge clk) disable iff (!rst_n) l3_abort |-> m_ldr_valid == '0);

  a_uc_det_one_hart :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(uc_det));

  // Check every response lane
  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_lane
    logic [ TAG_W-1:0] lane_tag;
    logic [DATA_W-1:0] lane_data;

    assign lane_tag  = m_ldr_tag[h*TAG_W+:TAG_W];
    assign lane_data = m_ldr_data[h*DATA_W+:DATA_W];

    a_tag_from_l0 :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_ldr_valid[h] |-> lane_tag == l0_tag_history[2]);

    a_uc_error_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        uc_error_history[2] && uc_hart_history[2][h] |-> m_ldr_err[h]);

    a_error_data_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_ldr_valid[h] && m_ldr_err[h] |-> lane_data == '0);

    a_bytes_outside_be_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_ldr_valid[h] |-> (lane_data & ~l3_be_mask) == '0);
  end

  // Report every wake-up in L3
  a_wake_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      wake_history[2] |-> wkf_valid && wkf_id == wake_id_history[2]
                          && wkf_slot == wake_slot_history[2]);

  a_report_has_wake :
  assert property (@(posedge clk) disable iff (!rst_n) wkf_valid |-> wake_history[2]);

  // Check the MSHR answers
  a_park_presented :
  assert property (@(posedge clk) disable iff (!rst_n) ldm_park |-> ldm_valid);

  a_park_hit_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldm_valid && ldm_park && !ldm_miss |-> ldm_match);

endmodule

bind rbh_ldpipe rbh_ldpipe_sva #(
    .NUM_HARTS   (NUM_HARTS),
    .MSHR_W      (MSHR_W),
    .REPLAY_DEPTH(REPLAY_DEPTH),
    .HOLD_W      (HOLD_W)
) u_ldpipe_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_ld_valid    (s_ld_valid),
    .s_ld_ready    (s_ld_ready),
    .port_hold     (port_hold),
    .open_reg      (open_reg),
    .port_take     (port_take),
    .port_skid_valid(port_skid_valid),
    .spare_valid   (spare_valid),
    .abort_point   (abort_point),
    .m_ldr_valid   (m_ldr_valid),
    .m_ldr_tag     (m_ldr_tag),
    .m_ldr_data    (m_ldr_data),
    .m_ldr_err     (m_ldr_err),
    .uc_det        (uc_det),
    .wk_valid      (wake_go),
    .wk_arrive     (wk_valid),
    .skid_valid_reg(skid_valid_reg),
    .wk_id         (wake_id),
    .wk_slot       (wake_slot),
    .wkf_valid     (wkf_valid),
    .wkf_id        (wkf_id),
    .wkf_slot      (wkf_slot),
    .ldm_valid     (ldm_valid),
    .ldm_miss      (ldm_miss),
    .ldm_match     (ldm_match),
    .ldm_park      (ldm_park),
    .replay_take   (replay_take),
    .replay_pop    (replay_pop),
    .queue_push    (queue_push),
    .queue_free    (queue_free),
    .l0_valid      (l0_valid),
    .l0_discard    (l0_discard),
    .l0_uc         (l0_uc),
    .l0_tx         (l0_tx),
    .l0_hart_oh    (l0_hart_oh),
    .l0_core_tag   (l0_core_tag),
    .l1_valid_reg  (l1_valid_reg),
    .l2_valid_reg  (l2_valid_reg),
    .l2_respond    (l2_respond),
    .l2_be_reg     (l2_be_reg),
    .l3_tx_reg     (l3_tx_reg),
    .l3_hart_oh_reg(l3_hart_oh_reg),
    .hold_live     (hold_live),
    .hold_pop      (hold_pop),
    .l1_hold_reg   (l1_hold_reg),
    .l2_hold_reg   (l2_hold_reg),
    .queue_head_hold(queue_head_hold)
);
