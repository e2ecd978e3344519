// Test-plan cover points
`include "rbh_defs.vh"

module rbh_cover #(
    parameter NUM_HARTS = 1,
    parameter SETS      = `RBH_SETS_DEF,
    parameter WAYS      = `RBH_WAYS_DEF,
    parameter MSHRS     = `RBH_MSHRS_DEF,
    parameter SET_W     = $clog2(SETS),
    parameter MSHR_W    = $clog2(MSHRS),
    parameter TAG_W     = `RBH_LINE_W - SET_W
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire [             NUM_HARTS-1:0] s_st_valid,
    input wire [             NUM_HARTS-1:0] s_st_ready,
    input wire [   NUM_HARTS*`RBH_PA_W-1:0] s_st_addr,
    input wire [             NUM_HARTS-1:0] m_evt_abort,
    input wire [NUM_HARTS*`RBH_CAUSE_W-1:0] m_evt_cause,
    input wire                              m_req_valid,
    input wire [         `RBH_REQ_OP_W-1:0] m_req_op,
    input wire [             NUM_HARTS-1:0] commit_point,
    input wire [             NUM_HARTS-1:0] abort_point,
    input wire [             NUM_HARTS-1:0] mshr_tx_busy,
    input wire [             NUM_HARTS-1:0] cap_det,
    input wire [           `RBH_LINE_W-1:0] cap_line,
    input wire [                 MSHRS-1:0] exp_data,
    input wire                              rfd_valid,
    input wire [                MSHR_W-1:0] rfd_id,
    input wire                              ldm_valid,
    input wire                              ldm_match,
    input wire                              ldm_park,
    input wire [           `RBH_LINE_W-1:0] ldm_line,
    input wire                              stm_valid,
    input wire                              stm_match,
    input wire                              stm_park,
    input wire [           `RBH_LINE_W-1:0] stm_line,
    input wire                              fill_upd_valid,
    input wire [                 SET_W-1:0] fill_upd_set,
    input wire                              sin_valid,
    input wire [         `RBH_SNP_OP_W-1:0] sin_op,
    input wire [            WAYS*TAG_W-1:0] snp_tag_rdata,
    input wire [                  WAYS-1:0] snp_st_valid,
    input wire [                  WAYS-1:0] snp_st_unique,
    input wire [                  WAYS-1:0] snp_st_dirty,
    input wire [           `RBH_LINE_W-1:0] wsq_line,
    input wire                              wsq_hit,
    input wire                              wsq_clean_copy
);

  // Cover points read only parts of the wider buses.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam LINE_OFF = `RBH_LINE_OFF_W;

  // Follow a snoop to its P2 lookup, two cycles after the coherence engine
  // hands it over, where wsq_line holds its line.
  reg                     snoop_p1_reg;
  reg                     snoop_p2_reg;
  reg [`RBH_SNP_OP_W-1:0] snoop_op_p1_reg;
  reg [`RBH_SNP_OP_W-1:0] snoop_op_p2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      snoop_p1_reg <= 1'b0;
      snoop_p2_reg <= 1'b0;
    end else begin
      snoop_p1_reg <= sin_valid;
      snoop_p2_reg <= snoop_p1_reg;
    end
    snoop_op_p1_reg <= sin_op;
    snoop_op_p2_reg <= snoop_op_p1_reg;
  end

  // Find the line state the snoop sees
  reg [WAYS-1:0] snoop_match;
  reg            snoop_shared;
  reg            snoop_exclusive;
  reg            snoop_modified;

  always @* begin : b_snoop_state
    integer way;

    for (way = 0; way < WAYS; way = way + 1) begin
      snoop_match[way] = snp_st_valid[way] &&
          snp_tag_rdata[way*TAG_W+:TAG_W] == wsq_line[`RBH_LINE_W-1:SET_W];
    end
    snoop_shared    = |(snoop_match & ~snp_st_unique);
    snoop_exclusive = |(snoop_match & snp_st_unique & ~snp_st_dirty);
    snoop_modified  = |(snoop_match & snp_st_unique & snp_st_dirty);
  end

  wire snoop_shared_kind = snoop_p2_reg && snoop_op_p2_reg == `RBH_SNP_SHARED;
  wire snoop_inv_kind = snoop_p2_reg && snoop_op_p2_reg == `RBH_SNP_INVALIDATE;

  // Remember misses that were outstanding when their hart aborted
  reg [MSHRS-1:0] orphan_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      orphan_reg <= {MSHRS{1'b0}};
    end else begin
      if (|(abort_point & mshr_tx_busy)) begin
        orphan_reg <= orphan_reg | exp_data;
      end
      if (rfd_valid && orphan_reg[rfd_id]) begin
        orphan_reg[rfd_id] <= 1'b0;
      end
    end
  end

  // Track a capacity abort and a parked secondary miss until their set refills
  wire             secondary_park = (ldm_valid && ldm_match && ldm_park) ||
      (stm_valid && stm_match && stm_park);
  wire [SET_W-1:0] secondary_set = (ldm_valid && ldm_match && ldm_park) ?
      ldm_line[SET_W-1:0] : stm_line[SET_W-1:0];
  reg capacity_reg;
  reg [SET_W-1:0] capacity_set_reg;
  reg secondary_reg;
  reg [SET_W-1:0] secondary_set_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      capacity_reg  <= 1'b0;
      secondary_reg <= 1'b0;
    end else begin
      if (|cap_det) begin
        capacity_reg <= 1'b1;
      end else if (fill_upd_valid && fill_upd_set == capacity_set_reg) begin
        capacity_reg <= 1'b0;
      end
      if (secondary_park) begin
        secondary_reg <= 1'b1;
      end else if (fill_upd_valid && fill_upd_set == secondary_set_reg) begin
        secondary_reg <= 1'b0;
      end
    end
    if (|cap_det) begin
      capacity_set_reg <= cap_line[SET_W-1:0];
    end
    if (secondary_park) begin
      secondary_set_reg <= secondary_set;
    end
  end

  // Corner cases
  cp_snoop_commit_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_p2_reg && |commit_point);

  cp_refill_after_abort :
  cover property (@(posedge clk) disable iff (!rst_n) rfd_valid && orphan_reg[rfd_id]);

  cp_snoop_clean_copy :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_p2_reg && wsq_hit && wsq_clean_copy);

  cp_capacity_secondary_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      capacity_reg && secondary_reg && capacity_set_reg == secondary_set_reg);

  // Abort causes of hart 0
  wire [`RBH_CAUSE_W-1:0] cause0 = m_evt_cause[`RBH_CAUSE_W-1:0];

  cp_abort_conflict :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_evt_abort[0] && cause0 == `RBH_CAUSE_CONFLICT);

  cp_abort_capacity :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_evt_abort[0] && cause0 == `RBH_CAUSE_CAPACITY);

  cp_abort_uncacheable :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_evt_abort[0] && cause0 == `RBH_CAUSE_UNCACHE);

  cp_abort_interrupt :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_evt_abort[0] && cause0 == `RBH_CAUSE_INTERRUPT);

  cp_abort_nesting :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_evt_abort[0] && cause0 == `RBH_CAUSE_NESTING);

  cp_abort_explicit :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_evt_abort[0] && cause0 == `RBH_CAUSE_EXPLICIT);

  // Request kinds
  cp_req_read_shared :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && m_req_op == `RBH_REQ_READ_SHARED);

  cp_req_read_unique :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && m_req_op == `RBH_REQ_READ_UNIQUE);

  cp_req_upgrade :
  cover property (@(posedge clk) disable iff (!rst_n) m_req_valid && m_req_op == `RBH_REQ_UPGRADE);

  cp_req_writeback_release :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && m_req_op == `RBH_REQ_WB_RELEASE);

  cp_req_writeback_keep :
  cover property (@(posedge clk) disable iff (!rst_n) m_req_valid && m_req_op == `RBH_REQ_WB_KEEP);

  cp_req_evict :
  cover property (@(posedge clk) disable iff (!rst_n) m_req_valid && m_req_op == `RBH_REQ_EVICT);

  // Snoop kinds against line states
  cp_snp_shared_on_i :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_shared_kind && !(|snoop_match));

  cp_snp_shared_on_s :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_shared_kind && snoop_shared);

  cp_snp_shared_on_e :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_shared_kind && snoop_exclusive);

  cp_snp_shared_on_m :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_shared_kind && snoop_modified);

  cp_snp_invalidate_on_i :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_inv_kind && !(|snoop_match));

  cp_snp_invalidate_on_s :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_inv_kind && snoop_shared);

  cp_snp_invalidate_on_e :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_inv_kind && snoop_exclusive);

  cp_snp_invalidate_on_m :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_inv_kind && snoop_modified);

  // Accept stores of both harts to one line in one cycle
  generate
    if (NUM_HARTS > 1) begin : g_smt2
      wire [`RBH_LINE_W-1:0] line0 = s_st_addr[LINE_OFF+:`RBH_LINE_W];
      wire [`RBH_LINE_W-1:0] line1 = s_st_addr[`RBH_PA_W+LINE_OFF+:`RBH_LINE_W];

      cp_smt2_same_line_stores :
      cover property (@(posedge clk) disable iff (!rst_n)
          &(s_st_valid & s_st_ready) && line0 == line1);
    end
  endgenerate

  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind rbh_cache rbh_cover #(
    .NUM_HARTS(NUM_HARTS),
    .SETS     (SETS),
    .WAYS     (WAYS),
    .MSHRS    (MSHRS)
) u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_st_valid    (s_st_valid),
    .s_st_ready    (s_st_ready),
    .s_st_addr     (s_st_addr),
    .m_evt_abort   (m_evt_abort),
    .m_evt_cause   (m_evt_cause),
    .m_req_valid   (m_req_valid),
    .m_req_op      (m_req_op),
    .commit_point  (commit_point),
    .abort_point   (abort_point),
    .mshr_tx_busy  (mshr_tx_busy),
    .cap_det       (cap_det),
    .cap_line      (cap_line),
    .exp_data      (exp_data),
    .rfd_valid     (rfd_valid),
    .rfd_id        (rfd_id),
    .ldm_valid     (ldm_valid),
    .ldm_match     (ldm_match),
    .ldm_park      (ldm_park),
    .ldm_line      (ldm_line),
    .stm_valid     (stm_valid),
    .stm_match     (stm_match),
    .stm_park      (stm_park),
    .stm_line      (stm_line),
    .fill_upd_valid(fill_upd_valid),
    .fill_upd_set  (fill_upd_set),
    .sin_valid     (sin_valid),
    .sin_op        (sin_op),
    .snp_tag_rdata (snp_tag_rdata),
    .snp_st_valid  (snp_st_valid),
    .snp_st_unique (snp_st_unique),
    .snp_st_dirty  (snp_st_dirty),
    .wsq_line      (wsq_line),
    .wsq_hit       (wsq_hit),
    .wsq_clean_copy(wsq_clean_copy)
);
