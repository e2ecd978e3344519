// Transaction sequencer checks
`include "rbh_defs.vh"

module rbh_txctl_sva (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    s_cmd_valid,
    input wire                    s_cmd_ready,
    input wire [  `RBH_CMD_W-1:0] s_cmd_op,
    input wire                    tx_active,
    input wire                    tx_aborted,
    input wire                    commit_pending,
    input wire                    commit_point,
    input wire                    commit_early,
    input wire                    st_late_now,
    input wire                    abort_point,
    input wire                    port_hold,
    input wire                    m_evt_commit,
    input wire                    m_evt_abort,
    input wire [`RBH_CAUSE_W-1:0] m_evt_cause,
    input wire [             3:0] depth_reg
);

  wire tx_idle = !tx_active && !tx_aborted;

  // Reset
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_cmd_ready);

  a_events_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_evt_commit && !m_evt_abort);

  // State encoding and depth
  a_one_state :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot({tx_idle, tx_active, tx_aborted}));

  a_depth_active :
  assert property (@(posedge clk) disable iff (!rst_n) tx_active |-> depth_reg != 4'd0);

  a_depth_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
        tx_active && depth_reg == `RBH_MAX_DEPTH |=> !tx_active || depth_reg >= `RBH_MAX_DEPTH - 1);

  a_depth_outside :
  assert property (@(posedge clk) disable iff (!rst_n) !tx_active |-> depth_reg == 4'd0);

  // Commit and abort points
  a_points_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(abort_point && commit_point));

  a_abort_point_single :
  assert property (@(posedge clk) disable iff (!rst_n) abort_point |=> !abort_point);

  a_commit_point_single :
  assert property (@(posedge clk) disable iff (!rst_n) commit_point |=> !commit_point);

  a_abort_point_state :
  assert property (@(posedge clk) disable iff (!rst_n) abort_point |-> tx_active || tx_aborted);

  a_commit_point_state :
  assert property (@(posedge clk) disable iff (!rst_n)
        commit_point |-> tx_active && commit_pending);

  a_commit_early_in_point :
  assert property (@(posedge clk) disable iff (!rst_n) commit_early |-> commit_point);

  a_commit_now_with_store :
  assert property (@(posedge clk) disable iff (!rst_n)
        commit_point && !commit_early |-> st_late_now);

  a_abort_then_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) abort_point |=> tx_aborted);

  a_commit_then_idle :
  assert property (@(posedge clk) disable iff (!rst_n) commit_point |=> tx_idle);

  // Events one cycle after their points
  a_abort_event :
  assert property (@(posedge clk) disable iff (!rst_n) abort_point |=> m_evt_abort);

  a_abort_event_source :
  assert property (@(posedge clk) disable iff (!rst_n) m_evt_abort |-> $past(abort_point));

  a_commit_event :
  assert property (@(posedge clk) disable iff (!rst_n) commit_point |=> m_evt_commit);

  a_commit_event_source :
  assert property (@(posedge clk) disable iff (!rst_n) m_evt_commit |-> $past(commit_point));

  a_abort_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_evt_abort |-> m_evt_cause >= `RBH_CAUSE_CONFLICT && m_evt_cause <= `RBH_CAUSE_EXPLICIT);

  // Port hold
  a_pending_holds :
  assert property (@(posedge clk) disable iff (!rst_n) commit_pending |-> port_hold);

  a_hold_reason :
  assert property (@(posedge clk) disable iff (!rst_n) port_hold |-> commit_pending || tx_aborted);

  a_ready_when_aborted :
  assert property (@(posedge clk) tx_aborted && rst_n |-> s_cmd_ready);

  a_ready_in_commit :
  assert property (@(posedge clk) commit_pending |-> !s_cmd_ready || tx_aborted);

  // Aborted hart leaves only on TACK
  a_aborted_until_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
        tx_aborted && !(s_cmd_valid && s_cmd_ready && s_cmd_op == `RBH_CMD_TACK) |=> tx_aborted);

endmodule

bind rbh_txctl rbh_txctl_sva u_rbh_txctl_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_cmd_valid   (s_cmd_valid),
    .s_cmd_ready   (s_cmd_ready),
    .s_cmd_op      (s_cmd_op),
    .tx_active     (tx_active),
    .tx_aborted    (tx_aborted),
    .commit_pending(commit_pending),
    .commit_point  (commit_point),
    .commit_early  (commit_early),
    .st_late_now   (st_late_now),
    .abort_point   (abort_point),
    .port_hold     (port_hold),
    .m_evt_commit  (m_evt_commit),
    .m_evt_abort   (m_evt_abort),
    .m_evt_cause   (m_evt_cause),
    .depth_reg     (depth_reg)
);
