// MSHR wake-up scheduler
`include "rbh_defs.vh"

module rbh_mshr_wake #(
    parameter MSHRS  = `RBH_MSHRS_DEF,
    parameter MSHR_W = $clog2(MSHRS)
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

    // issue events
    output wire ld_issue,
    output wire st_issue
);

  localparam LINE_W = `RBH_LINE_W;
  localparam ACC_W = `RBH_ACC_W;

  reg     [MSHR_W-1:0] ld_rr_reg;
  reg     [MSHR_W-1:0] st_rr_reg;
  reg     [MSHR_W-1:0] ld_pick;
  reg     [MSHR_W-1:0] st_pick;
  integer              i;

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

  always @(posedge clk) begin
    if (!rst_n) begin
      ld_rr_reg <= {MSHR_W{1'b0}};
      st_rr_reg <= {MSHR_W{1'b0}};
    end else begin
      if (ld_issue) begin
        ld_rr_reg <= ld_pick;
      end
      if (st_issue) begin
        st_rr_reg <= st_pick;
      end
    end
  end

  assign wkl_valid = |ld_cand;
  assign wkl_line  = entry_line[ld_pick*LINE_W+:LINE_W];
  assign wkl_acc   = ld_cand_acc[ld_pick*ACC_W+:ACC_W];
  assign wkl_id    = ld_pick;
  assign wkl_slot  = ld_cand_slot[ld_pick*3+:3];
  assign ld_issue  = wkl_valid;

  assign wks_valid = |st_cand;
  assign wks_line  = entry_line[st_pick*LINE_W+:LINE_W];
  assign wks_acc   = st_cand_acc[st_pick*ACC_W+:ACC_W];
  assign wks_id    = st_pick;
  assign wks_slot  = st_cand_slot[st_pick*3+:3];
  assign st_issue  = wks_valid && wks_ready;

endmodule
