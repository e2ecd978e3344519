// Store hold FIFO
`include "rbh_defs.vh"

module rbh_st_hold #(
    parameter NUM_HARTS = 1,
    parameter DEPTH     = 4,
    parameter PTR_W     = $clog2(DEPTH),
    parameter CNT_W     = $clog2(DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,

    input wire                   push_valid,
    input wire [`RBH_HART_W-1:0] push_hart,
    input wire                   push_tx,
    input wire [`RBH_CTAG_W-1:0] push_tag,
    input wire [ `RBH_DWA_W-1:0] push_dwa,
    input wire [  `RBH_BE_W-1:0] push_be,
    input wire [`RBH_DATA_W-1:0] push_data,

    input  wire                   pop,
    output wire                   head_valid,
    output wire                   head_dead,
    output wire [`RBH_HART_W-1:0] head_hart,
    output wire                   head_tx,
    output wire [`RBH_CTAG_W-1:0] head_tag,
    output wire [ `RBH_DWA_W-1:0] head_dwa,
    output wire [  `RBH_BE_W-1:0] head_be,
    output wire [`RBH_DATA_W-1:0] head_data,
    output wire [      CNT_W-1:0] count,

    // occupied slots, the head slot, and slots written and freed this cycle
    output wire [DEPTH-1:0] slot_live,
    output wire [DEPTH-1:0] slot_head,
    output wire [DEPTH-1:0] slot_push,
    output wire [DEPTH-1:0] slot_pop,

    input wire [NUM_HARTS-1:0] abort_point,

    // same-line lookup from S2
    input  wire [`RBH_LINE_W-1:0] line_q,
    output wire                   line_hit,

    // same-hart overlap check from the load pipe
    input  wire                   chk_valid,
    input  wire [`RBH_HART_W-1:0] chk_hart,
    input  wire [ `RBH_DWA_W-1:0] chk_dwa,
    input  wire [  `RBH_BE_W-1:0] chk_be,
    output wire [      DEPTH-1:0] chk_hit,

    output wire [NUM_HARTS-1:0] tx_busy
);

  localparam LINE_LSB = `RBH_LINE_OFF_W - `RBH_DW_IDX_W;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];

  reg  [          DEPTH-1:0] live_reg;
  reg  [          DEPTH-1:0] dead_reg;
  reg  [    `RBH_HART_W-1:0] hart_reg   [0:DEPTH-1];
  reg  [          DEPTH-1:0] tx_reg;
  reg  [    `RBH_CTAG_W-1:0] tag_reg    [0:DEPTH-1];
  reg  [     `RBH_DWA_W-1:0] dwa_reg    [0:DEPTH-1];
  reg  [      `RBH_BE_W-1:0] be_reg     [0:DEPTH-1];
  reg  [    `RBH_DATA_W-1:0] data_reg   [0:DEPTH-1];
  reg  [          PTR_W-1:0] rd_ptr_reg;
  reg  [          PTR_W-1:0] wr_ptr_reg;
  reg  [          CNT_W-1:0] count_reg;

  wire [          DEPTH-1:0] line_match;
  wire [          DEPTH-1:0] chk_match;
  wire [          DEPTH-1:0] kill;
  wire [DEPTH*NUM_HARTS-1:0] busy_bits;

  genvar i, h;

  // Per-entry compares
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_cmp
      wire present = live_reg[i] && !dead_reg[i];
      assign line_match[i] = present && (dwa_reg[i][`RBH_DWA_W-1:LINE_LSB] == line_q);
      assign chk_match[i] = present && chk_valid && (hart_reg[i] == chk_hart) &&
          (dwa_reg[i] == chk_dwa) && |(be_reg[i] & chk_be);
      assign kill[i] = present && tx_reg[i] && abort_point[hart_reg[i]];
      for (h = 0; h < NUM_HARTS; h = h + 1) begin : g_busy
        assign busy_bits[i*NUM_HARTS+h] = present && tx_reg[i] && (hart_reg[i] == h);
      end
    end
    for (h = 0; h < NUM_HARTS; h = h + 1) begin : g_hart
      wire [DEPTH-1:0] per_entry;
      for (i = 0; i < DEPTH; i = i + 1) begin : g_col
        assign per_entry[i] = busy_bits[i*NUM_HARTS+h];
      end
      assign tx_busy[h] = |per_entry;
    end
  endgenerate

  // Pointers and count
  wire do_push = push_valid;
  wire do_pop = pop && (count_reg != {CNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg <= {PTR_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else begin
      if (do_push) wr_ptr_reg <= (wr_ptr_reg == LAST) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      if (do_pop) rd_ptr_reg <= (rd_ptr_reg == LAST) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, do_push} - {{(CNT_W - 1) {1'b0}}, do_pop};
    end
  end

  // Entry flags and payload
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_entry
      wire wr_here = do_push && (wr_ptr_reg == i);
      wire rd_here = do_pop && (rd_ptr_reg == i);

      always @(posedge clk) begin
        if (!rst_n) begin
          live_reg[i] <= 1'b0;
          dead_reg[i] <= 1'b0;
          tx_reg[i]   <= 1'b0;
        end else if (wr_here) begin
          live_reg[i] <= 1'b1;
          dead_reg[i] <= 1'b0;
          tx_reg[i]   <= push_tx;
        end else begin
          if (rd_here) live_reg[i] <= 1'b0;
          if (kill[i]) dead_reg[i] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (wr_here) begin
          hart_reg[i] <= push_hart;
          tag_reg[i]  <= push_tag;
          dwa_reg[i]  <= push_dwa;
          be_reg[i]   <= push_be;
          data_reg[i] <= push_data;
        end
      end
    end
  endgenerate

  assign head_valid = live_reg[rd_ptr_reg];
  assign head_dead = dead_reg[rd_ptr_reg];
  assign head_hart = hart_reg[rd_ptr_reg];
  assign head_tx = tx_reg[rd_ptr_reg];
  assign head_tag = tag_reg[rd_ptr_reg];
  assign head_dwa = dwa_reg[rd_ptr_reg];
  assign head_be = be_reg[rd_ptr_reg];
  assign head_data = data_reg[rd_ptr_reg];
  assign count = count_reg;
  assign line_hit = |line_match;
  assign chk_hit = chk_match;

  // Decode slot vectors
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_slot
      assign slot_head[i] = (rd_ptr_reg == i);
      assign slot_push[i] = do_push && (wr_ptr_reg == i);
      assign slot_pop[i]  = do_pop && (rd_ptr_reg == i);
    end
  endgenerate

  assign slot_live = live_reg;

endmodule
