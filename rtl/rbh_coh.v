// Coherence port engine
`include "rbh_defs.vh"

module rbh_coh #(
    parameter MSHRS       = `RBH_MSHRS_DEF,
    parameter WBUF        = `RBH_WBUF_DEF,
    parameter SNP_CREDITS = `RBH_SNP_CREDITS_DEF,
    parameter RFB_BEATS   = `RBH_RFB_BEATS_DEF,
    parameter RSP_CREDITS = `RBH_RSP_CREDITS_DEF,
    parameter MSHR_W      = $clog2(MSHRS),
    parameter WBUF_W      = $clog2(WBUF)
) (
    input wire clk,
    input wire rst_n,

    // REQ out
    output wire                     m_req_valid,
    output wire [`RBH_REQ_OP_W-1:0] m_req_op,
    output wire [  `RBH_LINE_W-1:0] m_req_addr,
    output wire [   `RBH_TXN_W-1:0] m_req_txn,
    input  wire                     m_req_crd,

    // SNP in
    input  wire                     s_snp_valid,
    input  wire [`RBH_SNP_OP_W-1:0] s_snp_op,
    input  wire [  `RBH_LINE_W-1:0] s_snp_addr,
    input  wire [`RBH_SNP_ID_W-1:0] s_snp_id,
    output wire                     s_snp_crd,

    // RSP out
    output wire                      m_rsp_valid,
    output wire [`RBH_RSPO_OP_W-1:0] m_rsp_op,
    output wire [ `RBH_SNP_ID_W-1:0] m_rsp_id,
    output wire [     `RBH_ST_W-1:0] m_rsp_state,
    output wire                      m_rsp_data,
    input  wire                      m_rsp_crd,

    // RSP in
    input  wire                      s_rsp_valid,
    input  wire [`RBH_RSPI_OP_W-1:0] s_rsp_op,
    input  wire [    `RBH_TXN_W-1:0] s_rsp_txn,
    output wire                      s_rsp_crd,

    // DAT out
    output wire                     m_dat_valid,
    output wire                     m_dat_src,
    output wire [`RBH_SNP_ID_W-1:0] m_dat_id,
    output wire                     m_dat_beat,
    output wire [  `RBH_BEAT_W-1:0] m_dat_data,
    input  wire                     m_dat_crd,

    // DAT in
    input  wire                   s_dat_valid,
    input  wire [ `RBH_TXN_W-1:0] s_dat_txn,
    input  wire                   s_dat_beat,
    input  wire [  `RBH_ST_W-1:0] s_dat_state,
    input  wire [`RBH_BEAT_W-1:0] s_dat_data,
    output wire                   s_dat_crd,

    // MSHR side
    input  wire                     mreq_valid,
    output wire                     mreq_ready,
    input  wire [`RBH_REQ_OP_W-1:0] mreq_op,
    input  wire [  `RBH_LINE_W-1:0] mreq_line,
    input  wire [       MSHR_W-1:0] mreq_id,
    input  wire                     mack_valid,
    output wire                     mack_ready,
    input  wire [       MSHR_W-1:0] mack_id,
    output wire                     grant_valid,
    output wire [       MSHR_W-1:0] grant_id,
    output wire                     rfd_valid,
    output wire [       MSHR_W-1:0] rfd_id,
    output wire                     rfd_beat,
    output wire [    `RBH_ST_W-1:0] rfd_state,
    output wire [  `RBH_BEAT_W-1:0] rfd_data,
    input  wire                     rfd_release,
    input  wire [        MSHRS-1:0] exp_grant,
    input  wire [        MSHRS-1:0] exp_data,

    // write-back buffer side
    input  wire                     wreq_valid,
    output wire                     wreq_ready,
    input  wire [`RBH_REQ_OP_W-1:0] wreq_op,
    input  wire [  `RBH_LINE_W-1:0] wreq_line,
    input  wire [       WBUF_W-1:0] wreq_id,
    input  wire                     wreq_hold,
    input  wire                     wdat_valid,
    output wire                     wdat_ready,
    input  wire [       WBUF_W-1:0] wdat_id,
    input  wire                     wdat_beat,
    input  wire [  `RBH_BEAT_W-1:0] wdat_data,
    output wire                     wack_valid,
    output wire [       WBUF_W-1:0] wack_id,
    output wire                     wack_evict,
    input  wire [         WBUF-1:0] exp_ack,
    input  wire [         WBUF-1:0] exp_evict_ack,

    // snoop pipe side
    output wire                     sin_valid,
    output wire [`RBH_SNP_OP_W-1:0] sin_op,
    output wire [  `RBH_LINE_W-1:0] sin_line,
    output wire [`RBH_SNP_ID_W-1:0] sin_id,
    input  wire                     slot_release,
    input  wire                     srsp_valid,
    output wire                     srsp_ready,
    input  wire [`RBH_SNP_ID_W-1:0] srsp_id,
    input  wire [    `RBH_ST_W-1:0] srsp_state,
    input  wire                     srsp_data,
    input  wire                     sdat_valid,
    output wire                     sdat_ready,
    input  wire [`RBH_SNP_ID_W-1:0] sdat_id,
    input  wire                     sdat_beat,
    input  wire [  `RBH_BEAT_W-1:0] sdat_data,

    // protocol errors: unexpected DAT in, unexpected RSP in
    output wire [1:0] proto_err
);

  localparam TXN_W = `RBH_TXN_W;
  localparam ID_W = `RBH_SNP_ID_W;
  localparam BEAT_W = `RBH_BEAT_W;
  localparam CNT_W = `RBH_CRD_W;

  // Outbound credits
  wire req_avail;
  wire rsp_avail;
  wire dat_avail;
  wire req_fire;
  wire rsp_fire;
  wire dat_fire;

  rbh_credit #(
      .CNT_W(CNT_W)
  ) u_req_credit (
      .clk  (clk),
      .rst_n(rst_n),
      .crd  (m_req_crd),
      .spend(req_fire),
      .avail(req_avail)
  );

  rbh_credit #(
      .CNT_W(CNT_W)
  ) u_rsp_credit (
      .clk  (clk),
      .rst_n(rst_n),
      .crd  (m_rsp_crd),
      .spend(rsp_fire),
      .avail(rsp_avail)
  );

  rbh_credit #(
      .CNT_W(CNT_W)
  ) u_dat_credit (
      .clk  (clk),
      .rst_n(rst_n),
      .crd  (m_dat_crd),
      .spend(dat_fire),
      .avail(dat_avail)
  );

  // Hold a write-back whose line has a read open
  // The MSHR flags the line while its read waits for data, wakes its parked
  // requests or waits to send the CompAck, so the write-back follows the CompAck.
  wire wreq_go = wreq_valid & ~wreq_hold;

  // REQ round robin between MSHRs and the write-back buffer
  reg  req_last_wbuf_reg;
  wire req_pick_mshr;
  wire req_pick_wbuf;

  assign req_pick_mshr = mreq_valid & (~wreq_go | req_last_wbuf_reg);
  assign req_pick_wbuf = wreq_go & (~mreq_valid | ~req_last_wbuf_reg);
  assign req_fire = req_avail & (mreq_valid | wreq_go);
  assign mreq_ready = req_avail & req_pick_mshr;
  assign wreq_ready = req_avail & req_pick_wbuf;

  reg req_valid_reg;
  reg [`RBH_REQ_OP_W-1:0] req_op_reg;
  reg [`RBH_LINE_W-1:0] req_addr_reg;
  reg [TXN_W-1:0] req_txn_reg;
  wire [TXN_W-1:0] mreq_txn;
  wire [TXN_W-1:0] wreq_txn;

  assign mreq_txn = {{(TXN_W - MSHR_W) {1'b0}}, mreq_id};
  assign wreq_txn = {1'b1, {(TXN_W - 1 - WBUF_W) {1'b0}}, wreq_id};

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg     <= 1'b0;
      req_last_wbuf_reg <= 1'b0;
    end else begin
      req_valid_reg <= req_fire;
      if (req_fire) begin
        req_last_wbuf_reg <= req_pick_wbuf;
      end
    end
  end

  always @(posedge clk) begin
    if (req_fire) begin
      req_op_reg   <= req_pick_wbuf ? wreq_op : mreq_op;
      req_addr_reg <= req_pick_wbuf ? wreq_line : mreq_line;
      req_txn_reg  <= req_pick_wbuf ? wreq_txn : mreq_txn;
    end
  end

  assign m_req_valid = req_valid_reg & rst_n;
  assign m_req_op    = req_op_reg;
  assign m_req_addr  = req_addr_reg;
  assign m_req_txn   = req_txn_reg;

  // RSP out round robin between CompAck and SnpResp
  reg  rsp_last_snoop_reg;
  wire rsp_pick_ack;
  wire rsp_pick_snoop;

  assign rsp_pick_ack = mack_valid & (~srsp_valid | rsp_last_snoop_reg);
  assign rsp_pick_snoop = srsp_valid & (~mack_valid | ~rsp_last_snoop_reg);
  assign rsp_fire = rsp_avail & (mack_valid | srsp_valid);
  assign mack_ready = rsp_avail & rsp_pick_ack;
  assign srsp_ready = rsp_avail & rsp_pick_snoop;

  reg rsp_valid_reg;
  reg rsp_op_reg;
  reg [ID_W-1:0] rsp_id_reg;
  reg [`RBH_ST_W-1:0] rsp_state_reg;
  reg rsp_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg      <= 1'b0;
      rsp_last_snoop_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= rsp_fire;
      if (rsp_fire) begin
        rsp_last_snoop_reg <= rsp_pick_snoop;
      end
    end
  end

  always @(posedge clk) begin
    if (rsp_fire) begin
      rsp_op_reg    <= rsp_pick_snoop ? `RBH_RSPO_SNP_RESP : `RBH_RSPO_COMP_ACK;
      rsp_id_reg    <= rsp_pick_snoop ? srsp_id : {{(ID_W - MSHR_W) {1'b0}}, mack_id};
      rsp_state_reg <= rsp_pick_snoop ? srsp_state : `RBH_ST_I;
      rsp_data_reg  <= rsp_pick_snoop & srsp_data;
    end
  end

  assign m_rsp_valid = rsp_valid_reg & rst_n;
  assign m_rsp_op    = rsp_op_reg;
  assign m_rsp_id    = rsp_id_reg;
  assign m_rsp_state = rsp_state_reg;
  assign m_rsp_data  = rsp_data_reg;

  // DAT out, snoop data ahead of write-back data
  wire dat_pick_snoop;
  wire [ID_W-1:0] wdat_txn;

  assign dat_pick_snoop = sdat_valid;
  assign dat_fire = dat_avail & (sdat_valid | wdat_valid);
  assign sdat_ready = dat_avail;
  assign wdat_ready = dat_avail & ~sdat_valid;
  assign wdat_txn = {{(ID_W - TXN_W) {1'b0}}, 1'b1, {(TXN_W - 1 - WBUF_W) {1'b0}}, wdat_id};

  reg dat_valid_reg;
  reg dat_src_reg;
  reg [ID_W-1:0] dat_id_reg;
  reg dat_beat_reg;
  reg [BEAT_W-1:0] dat_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dat_valid_reg <= 1'b0;
    end else begin
      dat_valid_reg <= dat_fire;
    end
  end

  always @(posedge clk) begin
    if (dat_fire) begin
      dat_src_reg  <= dat_pick_snoop ? `RBH_DATO_SRC_SNP : `RBH_DATO_SRC_WB;
      dat_id_reg   <= dat_pick_snoop ? sdat_id : wdat_txn;
      dat_beat_reg <= dat_pick_snoop ? sdat_beat : wdat_beat;
      dat_data_reg <= dat_pick_snoop ? sdat_data : wdat_data;
    end
  end

  assign m_dat_valid = dat_valid_reg & rst_n;
  assign m_dat_src   = dat_src_reg;
  assign m_dat_id    = dat_id_reg;
  assign m_dat_beat  = dat_beat_reg;
  assign m_dat_data  = dat_data_reg;

  // Inbound grants and credits held by the home
  localparam SNP_CNT_W = $clog2(SNP_CREDITS + 1) + 1;
  localparam RSP_CNT_W = $clog2(RSP_CREDITS + 1) + 1;
  localparam DAT_CNT_W = $clog2(RFB_BEATS + 1) + 1;

  wire [SNP_CNT_W-1:0] snp_held;
  wire [RSP_CNT_W-1:0] rsp_held;
  wire [DAT_CNT_W-1:0] dat_held;
  wire snp_take;
  wire rsp_take;
  wire dat_take;
  wire rsp_in_return;
  wire dat_in_drop;

  rbh_coh_grant #(
      .CREDITS(SNP_CREDITS),
      .CNT_W  (SNP_CNT_W)
  ) u_snp_grant (
      .clk     (clk),
      .rst_n   (rst_n),
      .returned({1'b0, slot_release}),
      .taken   (snp_take),
      .crd     (s_snp_crd),
      .held    (snp_held)
  );

  rbh_coh_grant #(
      .CREDITS(RSP_CREDITS),
      .CNT_W  (RSP_CNT_W)
  ) u_rsp_grant (
      .clk     (clk),
      .rst_n   (rst_n),
      .returned({1'b0, rsp_in_return}),
      .taken   (rsp_take),
      .crd     (s_rsp_crd),
      .held    (rsp_held)
  );

  rbh_coh_grant #(
      .CREDITS(RFB_BEATS),
      .CNT_W  (DAT_CNT_W)
  ) u_dat_grant (
      .clk     (clk),
      .rst_n   (rst_n),
      .returned({1'b0, rfd_release} + {1'b0, dat_in_drop}),
      .taken   (dat_take),
      .crd     (s_dat_crd),
      .held    (dat_held)
  );

  // Snoops pass straight to P0
  // A snoop sent without a credit would find no free slot, so it is dropped.
  assign snp_take  = s_snp_valid & (snp_held != {SNP_CNT_W{1'b0}});
  assign sin_valid = snp_take;
  assign sin_op    = s_snp_op;
  assign sin_line  = s_snp_addr;
  assign sin_id    = s_snp_id;

  // Register RSP in
  reg rsp_in_valid_reg;
  reg [`RBH_RSPI_OP_W-1:0] rsp_in_op_reg;
  reg [TXN_W-1:0] rsp_in_txn_reg;

  assign rsp_take = s_rsp_valid & (rsp_held != {RSP_CNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_in_valid_reg <= 1'b0;
    end else begin
      rsp_in_valid_reg <= rsp_take;
    end
  end

  always @(posedge clk) begin
    if (rsp_take) begin
      rsp_in_op_reg  <= s_rsp_op;
      rsp_in_txn_reg <= s_rsp_txn;
    end
  end

  // Route RSP in by what its ID expects
  wire rsp_in_mshr;
  wire rsp_in_wbuf;
  wire [MSHR_W-1:0] rsp_in_mshr_id;
  wire [WBUF_W-1:0] rsp_in_wbuf_id;
  wire rsp_in_grant;
  wire rsp_in_ack;

  assign rsp_in_mshr_id = rsp_in_txn_reg[MSHR_W-1:0];
  assign rsp_in_wbuf_id = rsp_in_txn_reg[WBUF_W-1:0];
  assign rsp_in_mshr = ({{(32 - TXN_W) {1'b0}}, rsp_in_txn_reg} < MSHRS);
  assign rsp_in_wbuf = rsp_in_txn_reg[`RBH_TXN_WBUF_BIT] &
      ({{(32 - TXN_W + 1) {1'b0}}, rsp_in_txn_reg[TXN_W-2:0]} < WBUF);

  assign rsp_in_grant = rsp_in_valid_reg & rsp_in_mshr &
      (rsp_in_op_reg == `RBH_RSPI_UPG_GRANT) & exp_grant[rsp_in_mshr_id];
  assign rsp_in_ack = rsp_in_valid_reg & rsp_in_wbuf &
      (((rsp_in_op_reg == `RBH_RSPI_WB_ACK) & exp_ack[rsp_in_wbuf_id]) |
       ((rsp_in_op_reg == `RBH_RSPI_EVICT_ACK) & exp_evict_ack[rsp_in_wbuf_id]));

  assign grant_valid = rsp_in_grant;
  assign grant_id = rsp_in_mshr_id;
  assign wack_valid = rsp_in_ack;
  assign wack_id = rsp_in_wbuf_id;
  assign wack_evict = (rsp_in_op_reg == `RBH_RSPI_EVICT_ACK);
  assign rsp_in_return = rsp_in_valid_reg;

  // Register DAT in
  reg dat_in_valid_reg;
  reg [TXN_W-1:0] dat_in_txn_reg;
  reg dat_in_beat_reg;
  reg [`RBH_ST_W-1:0] dat_in_state_reg;
  reg [BEAT_W-1:0] dat_in_data_reg;

  assign dat_take = s_dat_valid & (dat_held != {DAT_CNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      dat_in_valid_reg <= 1'b0;
    end else begin
      dat_in_valid_reg <= dat_take;
    end
  end

  always @(posedge clk) begin
    if (dat_take) begin
      dat_in_txn_reg   <= s_dat_txn;
      dat_in_beat_reg  <= s_dat_beat;
      dat_in_state_reg <= s_dat_state;
      dat_in_data_reg  <= s_dat_data;
    end
  end

  // Route DAT in to the refill buffer
  wire dat_in_mshr;
  wire [MSHR_W-1:0] dat_in_mshr_id;

  assign dat_in_mshr_id = dat_in_txn_reg[MSHR_W-1:0];
  assign dat_in_mshr = ({{(32 - TXN_W) {1'b0}}, dat_in_txn_reg} < MSHRS);

  assign rfd_valid = dat_in_valid_reg & dat_in_mshr & exp_data[dat_in_mshr_id];
  assign rfd_id = dat_in_mshr_id;
  assign rfd_beat = dat_in_beat_reg;
  assign rfd_state = dat_in_state_reg;
  assign rfd_data = dat_in_data_reg;
  assign dat_in_drop = dat_in_valid_reg & ~rfd_valid;

  // Flag dropped messages
  assign proto_err = {rsp_in_valid_reg & ~rsp_in_grant & ~rsp_in_ack, dat_in_drop};

endmodule
