// MSHR wake-up scheduler
`include "rbh_defs.vh"

module rbh_mshr_wake #(
    parameter NUM_HARTS = 1,
    parameter MSHRS     = `RBH_MSHRS_DEF,
    parameter MSHR_W    = $clog2(MSHRS)
) (
    input wire clk,
    input wire rst_n,

    // candidates from the entries
    input wire [MSHRS*`RBH_LINE_W-1:0] entry_line,
    input wire [            MSHRS-1:0] ld_cand,
    input wire [          MSHRS*3-1:0] ld_cand_slot,
    input wire [ MSHRS*`RBH_ACC_W-1:0] ld_cand_acc,
    input wire [            MSHRS-1:0] st_cand,
    input wire [          MSHRS*3-1:0] st_cand_slot,
    input wire [ MSHRS*`RBH_ACC_W-1:0] st_cand_acc,
    input wire [        NUM_HARTS-1:0] abort_point,
    input wire [            MSHRS-1:0] entry_yield,

    // load pipe
    output wire                   wkl_valid,
    output wire [`RBH_LINE_W-1:0] wkl_line,
    output wire [ `RBH_ACC_W-1:0] wkl_acc,
    output wire [     MSHR_W-1:0] wkl_id,
    output wire [            2:0] wkl_slot,

    // store pipe
    output wire                   wks_valid,
    input  wire                   wks_ready,
    output wire [`RBH_LINE_W-1:0] wks_line,
    output wire [ `RBH_ACC_W-1:0] wks_acc,
    output wire [     MSHR_W-1:0] wks_id,
    output wire [            2:0] wks_slot,

    // picks into the wake-up registers, and a store dropped by an abort
    output wire              ld_issue,
    output wire [MSHR_W-1:0] ld_issue_id,
    output wire [       2:0] ld_issue_slot,
    output wire              st_issue,
    output wire [MSHR_W-1:0] st_issue_id,
    output wire [       2:0] st_issue_slot,
    output wire              st_drop,
    output wire [MSHR_W-1:0] st_drop_id,
    output wire [       2:0] st_drop_slot
);

  localparam LINE_W = `RBH_LINE_W;
  localparam ACC_W = `RBH_ACC_W;

  reg                  ld_valid_reg;
  reg     [LINE_W-1:0] ld_line_reg;
  reg     [ ACC_W-1:0] ld_acc_reg;
  reg     [MSHR_W-1:0] ld_id_reg;
  reg     [       2:0] ld_slot_reg;
  reg                  st_valid_reg;
  reg     [LINE_W-1:0] st_line_reg;
  reg     [ ACC_W-1:0] st_acc_reg;
  reg     [MSHR_W-1:0] st_id_reg;
  reg     [       2:0] st_slot_reg;
  reg     [MSHR_W-1:0] ld_rr_reg;
  reg     [MSHR_W-1:0] st_rr_reg;
  reg     [MSHR_W-1:0] ld_pick;
  reg     [MSHR_W-1:0] st_pick;
  reg                  st_cut;
  reg                  ld_kill;
  reg                  st_kill;
  integer              i;
  integer              h;

  // Pick one entry per pipe, round robin
  always @* begin
    ld_pick = {MSHR_W{1'b0}};
    st_pick = {MSHR_W{1'b0}};
    for (i = MSHRS; i >= 1; i = i - 1) begin
      if (ld_cand[ld_rr_reg+i[MSHR_W-1:0]]) begin
        ld_pick = ld_rr_reg + i[MSHR_W-1:0];
      end
      if (st_cand[st_rr_reg+i[MSHR_W-1:0]]) begin
        st_pick = st_rr_reg + i[MSHR_W-1:0];
      end
    end
  end

  // Drop a held transactional store wake-up that its pipe does not take at
  // the abort point. It could otherwise reach the store pipe after the hart
  // has acknowledged the abort.
  // Also send a waiting store back to its entry while the entry yields to a
  // held write-back. A transactional store may wait here for a write-back
  // entry that frees only after the entry's CompAck, and the entry sends it
  // only once nothing of its own is in flight. The entry keeps the store
  // parked and wakes it again after the CompAck.
  always @* begin
    st_cut = st_valid_reg && !wks_ready && entry_yield[st_id_reg];
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (st_valid_reg && !wks_ready && st_acc_reg[`RBH_ACC_TX] &&
          st_acc_reg[`RBH_ACC_HART] == h[0] && abort_point[h]) begin
        st_cut = 1'b1;
      end
    end
  end

  wire st_free = !st_valid_reg || wks_ready || st_cut;

  wire [ACC_W-1:0] ld_pick_acc = ld_cand_acc[ld_pick*ACC_W+:ACC_W];
  wire [ACC_W-1:0] st_pick_acc = st_cand_acc[st_pick*ACC_W+:ACC_W];

  // Cancel a pick that its hart's abort point discards
  // The entries offer discarded requests as candidates, so that abort_point
  // does not pass through the age and round-robin choices. A cancelled pick
  // wakes nothing in that cycle.
  always @* begin
    ld_kill = 1'b0;
    st_kill = 1'b0;
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (ld_pick_acc[`RBH_ACC_TX] && ld_pick_acc[`RBH_ACC_HART] == h[0] && abort_point[h]) begin
        ld_kill = 1'b1;
      end
      if (st_pick_acc[`RBH_ACC_TX] && st_pick_acc[`RBH_ACC_HART] == h[0] && abort_point[h]) begin
        st_kill = 1'b1;
      end
    end
  end

  assign ld_issue = |ld_cand && !ld_kill;
  assign st_issue = st_free && |st_cand && !st_kill;

  // Wake-up registers
  always @(posedge clk) begin
    if (!rst_n) begin
      ld_valid_reg <= 1'b0;
      st_valid_reg <= 1'b0;
      ld_rr_reg    <= {MSHR_W{1'b0}};
      st_rr_reg    <= {MSHR_W{1'b0}};
    end else begin
      ld_valid_reg <= ld_issue;
      if (ld_issue) begin
        ld_rr_reg <= ld_pick;
      end
      if (st_free) begin
        st_valid_reg <= st_issue;
      end
      if (st_issue) begin
        st_rr_reg <= st_pick;
      end
    end
  end

  always @(posedge clk) begin
    if (ld_issue) begin
      ld_line_reg <= entry_line[ld_pick*LINE_W+:LINE_W];
      ld_acc_reg  <= ld_pick_acc;
      ld_id_reg   <= ld_pick;
      ld_slot_reg <= ld_cand_slot[ld_pick*3+:3];
    end
    if (st_issue) begin
      st_line_reg <= entry_line[st_pick*LINE_W+:LINE_W];
      st_acc_reg  <= st_pick_acc;
      st_id_reg   <= st_pick;
      st_slot_reg <= st_cand_slot[st_pick*3+:3];
    end
  end

  assign ld_issue_id   = ld_pick;
  assign ld_issue_slot = ld_cand_slot[ld_pick*3+:3];
  assign st_issue_id   = st_pick;
  assign st_issue_slot = st_cand_slot[st_pick*3+:3];
  assign st_drop       = st_cut;
  assign st_drop_id    = st_id_reg;
  assign st_drop_slot  = st_slot_reg;

  assign wkl_valid     = ld_valid_reg;
  assign wkl_line      = ld_line_reg;
  assign wkl_acc       = ld_acc_reg;
  assign wkl_id        = ld_id_reg;
  assign wkl_slot      = ld_slot_reg;

  assign wks_valid     = st_valid_reg;
  assign wks_line      = st_line_reg;
  assign wks_acc       = st_acc_reg;
  assign wks_id        = st_id_reg;
  assign wks_slot      = st_slot_reg;

endmodule
