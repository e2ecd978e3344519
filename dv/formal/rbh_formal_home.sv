// Formal home node and directory model
`include "rbh_defs.vh"

module rbh_formal_home #(
    parameter MSHRS      = 2,
    parameter WBUF       = 2,
    parameter LINE_IDX_W = 3,
    parameter SNP_IDS    = 4
) (
    input wire clk,
    input wire rst_n,

    // requests and outgoing messages of the cache
    input wire                      m_req_valid,
    input wire [ `RBH_REQ_OP_W-1:0] m_req_op,
    input wire [   `RBH_LINE_W-1:0] m_req_addr,
    input wire [    `RBH_TXN_W-1:0] m_req_txn,
    input wire                      m_req_crd,
    input wire                      m_rsp_valid,
    input wire [`RBH_RSPO_OP_W-1:0] m_rsp_op,
    input wire [ `RBH_SNP_ID_W-1:0] m_rsp_id,
    input wire [     `RBH_ST_W-1:0] m_rsp_state,
    input wire                      m_rsp_data,
    input wire                      m_rsp_crd,
    input wire                      m_dat_valid,
    input wire                      m_dat_src,
    input wire [ `RBH_SNP_ID_W-1:0] m_dat_id,
    input wire                      m_dat_beat,
    input wire                      m_dat_crd,

    // messages of the home and credits of the cache
    input wire                      s_snp_valid,
    input wire [ `RBH_SNP_OP_W-1:0] s_snp_op,
    input wire [   `RBH_LINE_W-1:0] s_snp_addr,
    input wire [ `RBH_SNP_ID_W-1:0] s_snp_id,
    input wire                      s_snp_crd,
    input wire                      s_rsp_valid,
    input wire [`RBH_RSPI_OP_W-1:0] s_rsp_op,
    input wire [    `RBH_TXN_W-1:0] s_rsp_txn,
    input wire                      s_rsp_crd,
    input wire                      s_dat_valid,
    input wire [    `RBH_TXN_W-1:0] s_dat_txn,
    input wire                      s_dat_beat,
    input wire [     `RBH_ST_W-1:0] s_dat_state,
    input wire                      s_dat_crd,

    // directory view and snoop progress for the properties
    output reg  [(1<<LINE_IDX_W)*2-1:0] dir_state,
    output reg  [          SNP_IDS-1:0] snp_busy,
    output reg  [          SNP_IDS-1:0] snp_rsp_done,
    output reg  [          SNP_IDS-1:0] snp_dat_wait,
    output reg  [          SNP_IDS-1:0] snp_dat_beat0,
    output reg  [(1<<LINE_IDX_W)-1:0]   line_busy,
    output wire                         credits_ok
);

  localparam LINES = 1 << LINE_IDX_W;
  localparam SNP_W = $clog2(SNP_IDS);
  localparam CNT_W = 5;
  localparam [1:0] DIR_I = 2'd0;
  localparam [1:0] DIR_S = 2'd1;
  localparam [1:0] DIR_E = 2'd2;

  // Reads and upgrades at the home, one per MSHR ID
  reg [        MSHRS-1:0] rd_valid;
  reg [`RBH_REQ_OP_W-1:0] rd_op       [  0:MSHRS-1];
  reg [   LINE_IDX_W-1:0] rd_line     [  0:MSHRS-1];
  reg [        MSHRS-1:0] rd_served;
  reg [        MSHRS-1:0] rd_beat1;
  reg [        MSHRS-1:0] rd_done;
  reg [    `RBH_ST_W-1:0] rd_state    [  0:MSHRS-1];

  // WriteBacks and Evicts at the home, one per buffer entry
  reg [         WBUF-1:0] wb_valid;
  reg [`RBH_REQ_OP_W-1:0] wb_op       [   0:WBUF-1];
  reg [   LINE_IDX_W-1:0] wb_line     [   0:WBUF-1];
  reg [         WBUF-1:0] wb_beat0;
  reg [         WBUF-1:0] wb_beat1;

  // Snoops in flight
  reg [   LINE_IDX_W-1:0] snp_line    [0:SNP_IDS-1];

  // Credits in both directions
  reg [        CNT_W-1:0] req_crd_cnt;
  reg [        CNT_W-1:0] rsp_crd_cnt;
  reg [        CNT_W-1:0] dat_crd_cnt;
  reg [        CNT_W-1:0] snp_in_cnt;
  reg [        CNT_W-1:0] rsp_in_cnt;
  reg [        CNT_W-1:0] dat_in_cnt;

  assign credits_ok = (rsp_crd_cnt != 0) && (dat_crd_cnt > 1);

  // Decode incoming and outgoing messages
  wire [LINE_IDX_W-1:0] req_line = m_req_addr[LINE_IDX_W-1:0];
  wire req_read = m_req_valid && (m_req_op == `RBH_REQ_READ_SHARED ||
                                  m_req_op == `RBH_REQ_READ_UNIQUE ||
                                  m_req_op == `RBH_REQ_UPGRADE);
  wire req_wb = m_req_valid && !req_read;
  wire [`RBH_TXN_W-2:0] req_entry = m_req_txn[`RBH_TXN_W-2:0];
  wire comp_ack = m_rsp_valid && (m_rsp_op == `RBH_RSPO_COMP_ACK);
  wire snp_resp = m_rsp_valid && (m_rsp_op == `RBH_RSPO_SNP_RESP);
  wire [SNP_W-1:0] rsp_slot = m_rsp_id[SNP_W-1:0];
  wire wb_dat = m_dat_valid && (m_dat_src == `RBH_DATO_SRC_WB);
  wire snp_dat = m_dat_valid && (m_dat_src == `RBH_DATO_SRC_SNP);
  wire [SNP_W-1:0] dat_slot = m_dat_id[SNP_W-1:0];
  wire [`RBH_TXN_W-2:0] dat_entry = m_dat_id[`RBH_TXN_W-2:0];
  wire [LINE_IDX_W-1:0] snp_in_line = s_snp_addr[LINE_IDX_W-1:0];
  wire [SNP_W-1:0] snp_in_slot = s_snp_id[SNP_W-1:0];
  wire [`RBH_TXN_W-2:0] rsp_in_entry = s_rsp_txn[`RBH_TXN_W-2:0];
  wire [`RBH_TXN_W-2:0] dat_in_entry = s_dat_txn[`RBH_TXN_W-2:0];

  // Lines with a snoop in flight or a granted read awaiting CompAck
  reg [LINES-1:0] line_snooped;
  reg [LINES-1:0] line_granted;
  integer i;

  always @* begin
    line_snooped = {LINES{1'b0}};
    line_granted = {LINES{1'b0}};
    for (i = 0; i < SNP_IDS; i = i + 1) begin
      if (snp_busy[i]) line_snooped[snp_line[i]] = 1'b1;
    end
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (rd_valid[i] && rd_served[i]) line_granted[rd_line[i]] = 1'b1;
    end

    // A refill beat or UpgradeGrant sent in this cycle already opens the window
    if (s_dat_valid && dat_in_entry < MSHRS) line_granted[rd_line[dat_in_entry]] = 1'b1;
    if (s_rsp_valid && s_rsp_op == `RBH_RSPI_UPG_GRANT && rsp_in_entry < MSHRS) begin
      line_granted[rd_line[rsp_in_entry]] = 1'b1;
    end
  end

  // Lines whose record can still change without a new request
  always @* begin
    line_busy = line_snooped;
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (rd_valid[i]) line_busy[rd_line[i]] = 1'b1;
    end
  end

  // Snoops keep to credits, free IDs and one per line
  always @* begin
    if (rst_n && s_snp_valid) begin
      assume (snp_in_cnt != 0);
      assume (s_snp_id < SNP_IDS);
      assume (!snp_busy[snp_in_slot]);
      assume (!line_snooped[snp_in_line]);
      assume (!line_granted[snp_in_line]);
    end
  end

  // Refill beats answer an open read in order, with one legal state
  wire dat_rd_ok = s_dat_txn < MSHRS;
  wire [`RBH_REQ_OP_W-1:0] dat_rd_op = rd_op[dat_in_entry];
  wire [LINE_IDX_W-1:0] dat_rd_line = rd_line[dat_in_entry];

  always @* begin
    if (rst_n && s_dat_valid) begin
      assume (dat_in_cnt != 0);
      assume (dat_rd_ok);
      assume (rd_valid[dat_in_entry] && !rd_beat1[dat_in_entry]);
      assume (s_dat_beat == rd_served[dat_in_entry]);
      assume (!line_snooped[dat_rd_line]);
      if (rd_served[dat_in_entry]) begin
        assume (s_dat_state == rd_state[dat_in_entry]);
      end else if (dat_rd_op == `RBH_REQ_READ_SHARED) begin
        assume (s_dat_state == `RBH_ST_S || s_dat_state == `RBH_ST_E);
      end else begin
        assume (s_dat_state == `RBH_ST_E);
      end
      if (dat_rd_op == `RBH_REQ_UPGRADE && !rd_served[dat_in_entry]) begin
        assume (dir_state[dat_rd_line*2+:2] != DIR_S);
      end
    end
  end

  // Responses answer an open request of the right kind
  wire rsp_for_wb = s_rsp_txn[`RBH_TXN_WBUF_BIT];
  wire [LINE_IDX_W-1:0] rsp_rd_line = rd_line[rsp_in_entry];
  wire [LINE_IDX_W-1:0] rsp_wb_line = wb_line[rsp_in_entry];

  always @* begin
    if (rst_n && s_rsp_valid) begin
      assume (rsp_in_cnt != 0);
      if (s_rsp_op == `RBH_RSPI_UPG_GRANT) begin
        assume (!rsp_for_wb && rsp_in_entry < MSHRS);
        assume (rd_valid[rsp_in_entry] && !rd_served[rsp_in_entry]);
        assume (rd_op[rsp_in_entry] == `RBH_REQ_UPGRADE);
        assume (dir_state[rsp_rd_line*2+:2] == DIR_S);
        assume (!line_snooped[rsp_rd_line]);
      end else if (s_rsp_op == `RBH_RSPI_WB_ACK) begin
        assume (rsp_for_wb && rsp_in_entry < WBUF && s_rsp_txn < 24);
        assume (wb_valid[rsp_in_entry] && wb_op[rsp_in_entry] != `RBH_REQ_EVICT);
        assume (wb_beat1[rsp_in_entry]);
        assume (!line_snooped[rsp_wb_line]);
      end else begin
        assume (s_rsp_op == `RBH_RSPI_EVICT_ACK);
        assume (rsp_for_wb && rsp_in_entry < WBUF && s_rsp_txn < 24);
        assume (wb_valid[rsp_in_entry] && wb_op[rsp_in_entry] == `RBH_REQ_EVICT);
        assume (!line_snooped[rsp_wb_line]);
      end
    end
  end

  // Keep the cache's credits within the counters
  always @* begin
    if (rst_n) begin
      assume (!m_req_crd || req_crd_cnt < 15);
      assume (!m_rsp_crd || rsp_crd_cnt < 15);
      assume (!m_dat_crd || dat_crd_cnt < 15);
    end
  end

  // Count credits
  always @(posedge clk) begin
    if (!rst_n) begin
      req_crd_cnt <= 0;
      rsp_crd_cnt <= 0;
      dat_crd_cnt <= 0;
      snp_in_cnt  <= 0;
      rsp_in_cnt  <= 0;
      dat_in_cnt  <= 0;
    end else begin
      req_crd_cnt <= req_crd_cnt + m_req_crd - m_req_valid;
      rsp_crd_cnt <= rsp_crd_cnt + m_rsp_crd - m_rsp_valid;
      dat_crd_cnt <= dat_crd_cnt + m_dat_crd - m_dat_valid;
      snp_in_cnt  <= snp_in_cnt + s_snp_crd - s_snp_valid;
      rsp_in_cnt  <= rsp_in_cnt + s_rsp_crd - s_rsp_valid;
      dat_in_cnt  <= dat_in_cnt + s_dat_crd - s_dat_valid;
    end
  end

  // Follow reads and upgrades
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid  <= {MSHRS{1'b0}};
      rd_served <= {MSHRS{1'b0}};
      rd_beat1  <= {MSHRS{1'b0}};
      rd_done   <= {MSHRS{1'b0}};
    end else begin
      if (req_read && req_entry < MSHRS) begin
        rd_valid[req_entry]  <= 1'b1;
        rd_op[req_entry]     <= m_req_op;
        rd_line[req_entry]   <= req_line;
        rd_served[req_entry] <= 1'b0;
        rd_beat1[req_entry]  <= 1'b0;
      end
      if (s_dat_valid) begin
        rd_served[dat_in_entry] <= 1'b1;
        rd_state[dat_in_entry]  <= s_dat_state;
        if (s_dat_beat) rd_beat1[dat_in_entry] <= 1'b1;
      end
      if (s_rsp_valid && s_rsp_op == `RBH_RSPI_UPG_GRANT) begin
        rd_served[rsp_in_entry] <= 1'b1;
        rd_beat1[rsp_in_entry]  <= 1'b1;
      end
      if (comp_ack) begin
        rd_valid[m_rsp_id[`RBH_TXN_W-2:0]] <= 1'b0;
      end
    end
  end

  // Follow WriteBacks and Evicts
  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid <= {WBUF{1'b0}};
      wb_beat0 <= {WBUF{1'b0}};
      wb_beat1 <= {WBUF{1'b0}};
    end else begin
      if (req_wb) begin
        wb_valid[req_entry] <= 1'b1;
        wb_op[req_entry]    <= m_req_op;
        wb_line[req_entry]  <= req_line;
        wb_beat0[req_entry] <= 1'b0;
        wb_beat1[req_entry] <= 1'b0;
      end
      if (wb_dat) begin
        if (m_dat_beat) wb_beat1[dat_entry] <= 1'b1;
        else wb_beat0[dat_entry] <= 1'b1;
      end
      if (s_rsp_valid && rsp_for_wb) begin
        wb_valid[rsp_in_entry] <= 1'b0;
      end
    end
  end

  // Follow snoops until their response and data have arrived
  always @(posedge clk) begin
    if (!rst_n) begin
      snp_busy      <= {SNP_IDS{1'b0}};
      snp_rsp_done  <= {SNP_IDS{1'b0}};
      snp_dat_wait  <= {SNP_IDS{1'b0}};
      snp_dat_beat0 <= {SNP_IDS{1'b0}};
    end else begin
      if (s_snp_valid) begin
        snp_busy[snp_in_slot]      <= 1'b1;
        snp_line[snp_in_slot]      <= snp_in_line;
        snp_rsp_done[snp_in_slot]  <= 1'b0;
        snp_dat_wait[snp_in_slot]  <= 1'b0;
        snp_dat_beat0[snp_in_slot] <= 1'b0;
      end
      if (snp_resp) begin
        snp_rsp_done[rsp_slot] <= 1'b1;
        snp_dat_wait[rsp_slot] <= m_rsp_data;
        if (!m_rsp_data) snp_busy[rsp_slot] <= 1'b0;
      end
      if (snp_dat) begin
        if (m_dat_beat) begin
          snp_busy[dat_slot]     <= 1'b0;
          snp_dat_wait[dat_slot] <= 1'b0;
        end else begin
          snp_dat_beat0[dat_slot] <= 1'b1;
        end
      end
    end
  end

  // Keep the home's record of this cache
  always @(posedge clk) begin
    if (!rst_n) begin
      dir_state <= {(LINES * 2) {1'b0}};
    end else begin
      if (req_wb && m_req_op != `RBH_REQ_WB_KEEP) begin
        if (m_req_op == `RBH_REQ_EVICT || dir_state[req_line*2+:2] == DIR_E) begin
          dir_state[req_line*2+:2] <= DIR_I;
        end
      end
      if (snp_resp) begin
        dir_state[snp_line[rsp_slot]*2+:2] <= (m_rsp_state == `RBH_ST_S) ? DIR_S : DIR_I;
      end
      if (s_dat_valid && !s_dat_beat) begin
        dir_state[dat_rd_line*2+:2] <= (s_dat_state == `RBH_ST_E) ? DIR_E : DIR_S;
      end
      if (s_rsp_valid && s_rsp_op == `RBH_RSPI_UPG_GRANT) begin
        dir_state[rsp_rd_line*2+:2] <= DIR_E;
      end
    end
  end

endmodule
