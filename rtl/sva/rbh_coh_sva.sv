// Coherence port checker
`include "rbh_defs.vh"

module rbh_coh_sva #(
    parameter MSHRS       = `RBH_MSHRS_DEF,
    parameter SNP_CREDITS = `RBH_SNP_CREDITS_DEF,
    parameter RFB_BEATS   = `RBH_RFB_BEATS_DEF,
    parameter RSP_CREDITS = `RBH_RSP_CREDITS_DEF,
    parameter MSHR_W      = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     m_req_valid,
    input logic [`RBH_REQ_OP_W-1:0] m_req_op,
    input logic [  `RBH_LINE_W-1:0] m_req_addr,
    input logic [   `RBH_TXN_W-1:0] m_req_txn,
    input logic                     m_req_crd,
    input logic                     m_rsp_valid,
    input logic                     m_rsp_op,
    input logic [`RBH_SNP_ID_W-1:0] m_rsp_id,
    input logic                     m_rsp_crd,
    input logic                     m_dat_valid,
    input logic                     m_dat_crd,
    input logic                     s_snp_crd,
    input logic                     s_rsp_crd,
    input logic                     s_dat_crd,
    input logic                     slot_release,
    input logic                     rsp_in_valid_reg,
    input logic                     rfd_release,
    input logic                     dat_in_drop,
    input logic                     mreq_valid,
    input logic                     mreq_ready,
    input logic                     wreq_valid,
    input logic                     wreq_ready,
    input logic                     wreq_hold,
    input logic                     mack_ready,
    input logic                     srsp_ready,
    input logic                     sdat_valid,
    input logic                     wdat_ready,
    input logic                     grant_valid,
    input logic [       MSHR_W-1:0] grant_id,
    input logic [        MSHRS-1:0] exp_grant,
    input logic                     rfd_valid,
    input logic [       MSHR_W-1:0] rfd_id,
    input logic [        MSHRS-1:0] exp_data
);

  // Outbound credits counted at the port
  int req_credits;
  int rsp_credits;
  int dat_credits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_credits <= 0;
      rsp_credits <= 0;
      dat_credits <= 0;
    end else begin
      req_credits <= req_credits + int'(m_req_crd) - int'(m_req_valid);
      rsp_credits <= rsp_credits + int'(m_rsp_crd) - int'(m_rsp_valid);
      dat_credits <= dat_credits + int'(m_dat_crd) - int'(m_dat_valid);
    end
  end

  a_req_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) m_req_valid |-> req_credits > 0);

  a_rsp_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid |-> rsp_credits > 0);

  a_dat_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) m_dat_valid |-> dat_credits > 0);

  a_out_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_credits <= 15 && rsp_credits <= 15 && dat_credits <= 15);

  // Inbound credits outstanding never exceed the grant
  int snp_out;
  int rsp_out;
  int dat_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_out <= 0;
      rsp_out <= 0;
      dat_out <= 0;
    end else begin
      snp_out <= snp_out + int'(s_snp_crd) - int'(slot_release);
      rsp_out <= rsp_out + int'(s_rsp_crd) - int'(rsp_in_valid_reg);
      dat_out <= dat_out + int'(s_dat_crd) - int'(rfd_release) - int'(dat_in_drop);
    end
  end

  a_snp_grant_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) snp_out >= 0 && snp_out <= SNP_CREDITS);

  a_rsp_grant_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_out >= 0 && rsp_out <= RSP_CREDITS);

  a_dat_grant_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) dat_out >= 0 && dat_out <= RFB_BEATS);

  a_no_crd_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_snp_crd && !s_rsp_crd && !s_dat_crd);

  // Arbitration
  a_one_req :
  assert property (@(posedge clk) disable iff (!rst_n) !(mreq_ready && wreq_ready));

  // A request on the port was spent one cycle before this count saw it
  // A write-back held for the CompAck of its line takes no turn.
  a_req_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mreq_valid || (wreq_valid && !wreq_hold)) && req_credits > int'(m_req_valid) |->
      mreq_ready || wreq_ready);

  a_one_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) !(mack_ready && srsp_ready));

  a_snoop_data_first :
  assert property (@(posedge clk) disable iff (!rst_n) sdat_valid |-> !wdat_ready);

  // Reads open at the port, from the request to the CompAck
  logic [      MSHRS-1:0] read_open;
  logic [`RBH_LINE_W-1:0] read_line   [MSHRS];
  logic [      MSHRS-1:0] read_hit;
  logic                   req_is_read;
  logic                   req_is_wb;

  assign req_is_read = m_req_valid && !m_req_txn[`RBH_TXN_WBUF_BIT] &&
      (m_req_op == `RBH_REQ_READ_SHARED || m_req_op == `RBH_REQ_READ_UNIQUE ||
       m_req_op == `RBH_REQ_UPGRADE);
  assign req_is_wb = m_req_valid && m_req_txn[`RBH_TXN_WBUF_BIT] &&
      (m_req_op == `RBH_REQ_WB_RELEASE || m_req_op == `RBH_REQ_WB_KEEP ||
       m_req_op == `RBH_REQ_EVICT);

  always_comb begin
    for (int i = 0; i < MSHRS; i++) read_hit[i] = read_open[i] && read_line[i] == m_req_addr;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open <= '0;
    end else begin
      if (m_rsp_valid && m_rsp_op == `RBH_RSPO_COMP_ACK && int'(m_rsp_id) < MSHRS) begin
        read_open[m_rsp_id[MSHR_W-1:0]] <= 1'b0;
      end
      if (req_is_read && int'(m_req_txn) < MSHRS) begin
        read_open[m_req_txn[MSHR_W-1:0]] <= 1'b1;
        read_line[m_req_txn[MSHR_W-1:0]] <= m_req_addr;
      end
    end
  end

  // Send no WriteBack or Evict of a line before the CompAck of its read, nor
  // in the cycle of that CompAck
  a_wb_after_compack :
  assert property (@(posedge clk) disable iff (!rst_n) req_is_wb |-> read_hit == '0);

  a_held_wb_waits :
  assert property (@(posedge clk) disable iff (!rst_n) wreq_hold |-> !wreq_ready);

  // Routing only to IDs that expect the message
  a_grant_expected :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> exp_grant[grant_id]);

  a_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rfd_valid |-> exp_data[rfd_id]);

endmodule

bind rbh_coh rbh_coh_sva #(
    .MSHRS      (MSHRS),
    .SNP_CREDITS(SNP_CREDITS),
    .RFB_BEATS  (RFB_BEATS),
    .RSP_CREDITS(RSP_CREDITS),
    .MSHR_W     (MSHR_W)
) u_rbh_coh_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .m_req_valid     (m_req_valid),
    .m_req_op        (m_req_op),
    .m_req_addr      (m_req_addr),
    .m_req_txn       (m_req_txn),
    .m_req_crd       (m_req_crd),
    .m_rsp_valid     (m_rsp_valid),
    .m_rsp_op        (m_rsp_op),
    .m_rsp_id        (m_rsp_id),
    .m_rsp_crd       (m_rsp_crd),
    .m_dat_valid     (m_dat_valid),
    .m_dat_crd       (m_dat_crd),
    .s_snp_crd       (s_snp_crd),
    .s_rsp_crd       (s_rsp_crd),
    .s_dat_crd       (s_dat_crd),
    .slot_release    (slot_release),
    .rsp_in_valid_reg(rsp_in_valid_reg),
    .rfd_release     (rfd_release),
    .dat_in_drop     (dat_in_drop),
    .mreq_valid      (mreq_valid),
    .mreq_ready      (mreq_ready),
    .wreq_valid      (wreq_valid),
    .wreq_ready      (wreq_ready),
    .wreq_hold       (wreq_hold),
    .mack_ready      (mack_ready),
    .srsp_ready      (srsp_ready),
    .sdat_valid      (sdat_valid),
    .wdat_ready      (wdat_ready),
    .grant_valid     (grant_valid),
    .grant_id        (grant_id),
    .exp_grant       (exp_grant),
    .rfd_valid       (rfd_valid),
    .rfd_id          (rfd_id),
    .exp_data        (exp_data)
);
