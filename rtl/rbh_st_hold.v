// Held store buffer
`include "rbh_defs.vh"

module rbh_st_hold #(
    parameter NUM_HARTS = 1,
    parameter DEPTH     = 8,
    parameter MSHRS     = `RBH_MSHRS_DEF,
    parameter CNT_W     = $clog2(DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,

    // new held store from S2, the store in S2 when push_valid is low
    input wire                   push_valid,
    input wire [`RBH_HART_W-1:0] push_hart,
    input wire                   push_tx,
    input wire [`RBH_CTAG_W-1:0] push_tag,
    input wire [ `RBH_DWA_W-1:0] push_dwa,
    input wire [  `RBH_BE_W-1:0] push_be,
    input wire [`RBH_DATA_W-1:0] push_data,
    input wire                   push_pair,

    // retried store back from S2, either freed or waiting again
    input wire [DEPTH-1:0] done_slot,
    input wire [DEPTH-1:0] again_slot,

    // what a pushed or returning store waits for
    input wire [`RBH_HOLD_WAIT_W-1:0] wait_kind,
    input wire [           MSHRS-1:0] wait_mshr,

    // wake-up events
    input wire [    MSHRS-1:0] mshr_room,
    input wire                 mshr_free,
    input wire [NUM_HARTS-1:0] load_passed,
    input wire                 rsv_ok,
    input wire [NUM_HARTS-1:0] abort_point,

    // oldest store ready to retry
    input  wire                   launch,
    output wire                   pick_valid,
    output wire [      DEPTH-1:0] pick_slot,
    output wire [`RBH_HART_W-1:0] pick_hart,
    output wire                   pick_tx,
    output wire [`RBH_CTAG_W-1:0] pick_tag,
    output wire [ `RBH_DWA_W-1:0] pick_dwa,
    output wire [  `RBH_BE_W-1:0] pick_be,
    output wire [`RBH_DATA_W-1:0] pick_data,

    output wire [CNT_W-1:0] count,

    // occupied slots, the slot a push takes now, and slots freed last cycle
    output wire [DEPTH-1:0] slot_live,
    output wire [DEPTH-1:0] slot_push,
    output wire [DEPTH-1:0] slot_pop,

    // same-line lookup from S2 and older same-line stores per slot
    input  wire [`RBH_LINE_W-1:0] line_q,
    input  wire                   line_late,
    input  wire                   line_need,
    output wire                   line_hit,
    output wire                   line_wait_hit,
    output wire [      DEPTH-1:0] slot_behind,

    // same-hart overlap check from the load pipe
    input  wire                   chk_valid,
    input  wire [`RBH_HART_W-1:0] chk_hart,
    input  wire [ `RBH_DWA_W-1:0] chk_dwa,
    input  wire [  `RBH_BE_W-1:0] chk_be,
    output wire [      DEPTH-1:0] chk_hit,

    output wire [NUM_HARTS-1:0] tx_busy,

    // stores held for a load or for a retry at once, per hart and per slot
    output wire [NUM_HARTS-1:0] drain,
    output wire [    DEPTH-1:0] slot_short
);

  localparam LINE_LSB = `RBH_LINE_OFF_W - `RBH_DW_IDX_W;

  reg  [          DEPTH-1:0] live_reg;
  reg  [          DEPTH-1:0] dead_reg;
  reg  [          DEPTH-1:0] flight_reg;
  reg  [          DEPTH-1:0] ready_reg;
  reg  [          DEPTH-1:0] pair_reg;
  reg  [`RBH_HOLD_WAIT_W-1:0] wait_reg  [0:DEPTH-1];
  reg  [          MSHRS-1:0] mshr_reg   [0:DEPTH-1];
  reg  [          DEPTH-1:0] older_reg  [0:DEPTH-1];
  reg  [          DEPTH-1:0] behind_reg [0:DEPTH-1];
  reg  [    `RBH_HART_W-1:0] hart_reg   [0:DEPTH-1];
  reg  [          DEPTH-1:0] tx_reg;
  reg  [    `RBH_CTAG_W-1:0] tag_reg    [0:DEPTH-1];
  reg  [     `RBH_DWA_W-1:0] dwa_reg    [0:DEPTH-1];
  reg  [      `RBH_BE_W-1:0] be_reg     [0:DEPTH-1];
  reg  [    `RBH_DATA_W-1:0] data_reg   [0:DEPTH-1];

  wire [          DEPTH-1:0] present = live_reg & ~dead_reg;
  wire [          DEPTH-1:0] line_match;
  wire [          DEPTH-1:0] line_order;
  wire [          DEPTH-1:0] line_wait;
  wire [          DEPTH-1:0] chk_match;
  wire [          DEPTH-1:0] kill;
  wire [          DEPTH-1:0] event_seen;
  wire [          DEPTH-1:0] ready_base;
  wire [          DEPTH-1:0] first;
  wire [          DEPTH-1:0] free_now;
  wire [DEPTH*NUM_HARTS-1:0] busy_bits;
  wire [DEPTH*NUM_HARTS-1:0] drain_bits;
  wire [          DEPTH-1:0] line_held;
  wire [          DEPTH-1:0] short_held;

  genvar i, j, h;

  // Match the event a store waits for
  function waited;
    input [`RBH_HOLD_WAIT_W-1:0] kind;
    input [MSHRS-1:0] mshr;
    input [`RBH_HART_W-1:0] hart;
    integer n;
    reg load_seen;
    begin
      load_seen = 1'b0;
      for (n = 0; n < NUM_HARTS; n = n + 1) begin
        if (hart == n[`RBH_HART_W-1:0]) load_seen = load_passed[n] || abort_point[n];
      end
      case (kind)
        `RBH_HOLD_WAIT_SLOT: waited = |(mshr & mshr_room);
        `RBH_HOLD_WAIT_MSHR: waited = mshr_free;
        `RBH_HOLD_WAIT_LOAD: waited = load_seen;
        default: waited = 1'b1;
      endcase
    end
  endfunction

  // Per-entry compares and wake-up
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_cmp
      assign line_match[i] = present[i] && (dwa_reg[i][`RBH_DWA_W-1:LINE_LSB] == line_q);
      assign line_order[i] = line_match[i] && ((hart_reg[i] == push_hart) || (line_late && pair_reg[i]));
      assign line_wait[i] = line_match[i] && !line_order[i] &&
          ((wait_reg[i] == `RBH_HOLD_WAIT_SLOT) || (wait_reg[i] == `RBH_HOLD_WAIT_MSHR));
      assign chk_match[i] = present[i] && chk_valid && (hart_reg[i] == chk_hart) &&
          (dwa_reg[i] == chk_dwa) && |(be_reg[i] & chk_be);
      assign kill[i] = present[i] && tx_reg[i] && abort_point[hart_reg[i]];
      assign event_seen[i] = waited(wait_reg[i], mshr_reg[i], hart_reg[i]);
      assign slot_behind[i] = |(behind_reg[i] & live_reg);
      assign line_held[i] = present[i] && !ready_reg[i] &&
          ((wait_reg[i] == `RBH_HOLD_WAIT_SLOT) || (wait_reg[i] == `RBH_HOLD_WAIT_MSHR));
      assign short_held[i] = present[i] && !(|(behind_reg[i] & line_held)) &&
          ((wait_reg[i] == `RBH_HOLD_WAIT_LOAD) || (wait_reg[i] == `RBH_HOLD_WAIT_NONE));
      assign ready_base[i] = present[i] && !flight_reg[i] && ready_reg[i] &&
          !(|(behind_reg[i] & live_reg & ~flight_reg));
      for (h = 0; h < NUM_HARTS; h = h + 1) begin : g_busy
        assign busy_bits[i*NUM_HARTS+h] = present[i] && tx_reg[i] && (hart_reg[i] == h);
        assign drain_bits[i*NUM_HARTS+h] = short_held[i] && !free_now[i] && (hart_reg[i] == h);
      end
    end
    for (h = 0; h < NUM_HARTS; h = h + 1) begin : g_hart
      wire [DEPTH-1:0] per_entry;
      wire [DEPTH-1:0] per_drain;
      for (i = 0; i < DEPTH; i = i + 1) begin : g_col
        assign per_entry[i] = busy_bits[i*NUM_HARTS+h];
        assign per_drain[i] = drain_bits[i*NUM_HARTS+h];
      end
      assign tx_busy[h] = |per_entry;
      assign drain[h]   = |per_drain;
    end
  endgenerate

  // Pick the oldest store ready to retry
  // A transactional store may go only with rsv_ok and away from its hart's
  // abort point, and both settle late. The oldest store is therefore found
  // for every set of harts whose transactional stores may go, and the late
  // inputs only select one of these picks. Its transactional flag is formed
  // per set as well, because it feeds the reservation request.
  localparam CASES = 1 << NUM_HARTS;
  wire [NUM_HARTS-1:0] tx_may = {NUM_HARTS{rsv_ok}} & ~abort_point;
  wire [DEPTH-1:0] case_first[0:CASES-1];
  wire [CASES-1:0] case_valid;
  wire [CASES-1:0] case_tx;
  genvar c;
  generate
    for (c = 0; c < CASES; c = c + 1) begin : g_case
      localparam [NUM_HARTS-1:0] MAY = c;
      wire [DEPTH-1:0] ready;
      for (i = 0; i < DEPTH; i = i + 1) begin : g_ready
        assign ready[i] = ready_base[i] && (!tx_reg[i] || MAY[hart_reg[i]]);
        assign case_first[c][i] = ready[i] && !(|(older_reg[i] & ready));
      end
      assign case_valid[c] = |ready;
      assign case_tx[c] = |(case_first[c] & tx_reg);
    end
  endgenerate

  assign first = case_first[tx_may];

  // Keep the lowest free slot in a register
  // The push decision settles late in S2, so it only gates this register
  // and never passes through the search for a free slot.
  reg  [DEPTH-1:0] push_oh_reg;
  wire [DEPTH-1:0] push_slot = push_valid ? push_oh_reg : {DEPTH{1'b0}};
  wire [DEPTH-1:0] live_next;
  wire [DEPTH-1:0] launch_slot = launch ? first : {DEPTH{1'b0}};

  // Mark a store whose skid partner follows it one cycle later
  always @(posedge clk) begin
    if (!rst_n) begin
      pair_reg <= {DEPTH{1'b0}};
    end else begin
      pair_reg <= push_pair ? push_slot : {DEPTH{1'b0}};
    end
  end

  // A killed store in flight is freed when it leaves S2, so that its slot is
  // never reused while the pipe still carries its number.
  assign free_now = done_slot | (live_reg & (kill | dead_reg) & ~flight_reg);
  assign live_next = push_slot | (live_reg & ~free_now);

  always @(posedge clk) begin
    if (!rst_n) begin
      push_oh_reg <= {{(DEPTH - 1) {1'b0}}, 1'b1};
    end else begin
      push_oh_reg <= ~live_next & (live_next + {{(DEPTH - 1) {1'b0}}, 1'b1});
    end
  end

  // Report freed slots one cycle late
  // The S2 outcome and the abort point settle late, so the load pipe gets the
  // free slot and the freed slots from flops. A fresh load takes the free slot
  // into its mask before the push is known, so an unused free slot is
  // reported as freed with the others.
  reg [DEPTH-1:0] pop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pop_reg <= {DEPTH{1'b0}};
    end else begin
      pop_reg <= free_now | (push_valid ? {DEPTH{1'b0}} : push_oh_reg);
    end
  end

  // Entry flags and wait state
  wire in_seen = waited(wait_kind, wait_mshr, push_hart);

  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_entry
      always @(posedge clk) begin
        if (!rst_n) begin
          live_reg[i]   <= 1'b0;
          dead_reg[i]   <= 1'b0;
          flight_reg[i] <= 1'b0;
          ready_reg[i]  <= 1'b0;
          tx_reg[i]     <= 1'b0;
          wait_reg[i]   <= `RBH_HOLD_WAIT_NONE;
        end else if (push_slot[i]) begin
          live_reg[i]   <= 1'b1;
          dead_reg[i]   <= 1'b0;
          flight_reg[i] <= 1'b0;
          ready_reg[i]  <= in_seen;
          tx_reg[i]     <= push_tx;
          wait_reg[i]   <= wait_kind;
        end else if (free_now[i]) begin
          live_reg[i]   <= 1'b0;
          dead_reg[i]   <= 1'b0;
          flight_reg[i] <= 1'b0;
          ready_reg[i]  <= 1'b0;
        end else if (again_slot[i]) begin
          flight_reg[i] <= 1'b0;
          ready_reg[i]  <= in_seen;
          wait_reg[i]   <= wait_kind;
          if (kill[i]) dead_reg[i] <= 1'b1;
        end else begin
          if (launch_slot[i]) flight_reg[i] <= 1'b1;
          if (!ready_reg[i] && event_seen[i]) ready_reg[i] <= 1'b1;
          if (kill[i]) dead_reg[i] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (push_slot[i]) begin
          hart_reg[i] <= push_hart;
          tag_reg[i]  <= push_tag;
          dwa_reg[i]  <= push_dwa;
          be_reg[i]   <= push_be;
          data_reg[i] <= push_data;
        end
        if (push_slot[i] || again_slot[i]) mshr_reg[i] <= wait_mshr;
      end

      // Record older entries, and the older ones of the line it must follow
      for (j = 0; j < DEPTH; j = j + 1) begin : g_age
        always @(posedge clk) begin
          if (!rst_n) begin
            older_reg[i][j]  <= 1'b0;
            behind_reg[i][j] <= 1'b0;
          end else if (push_slot[i]) begin
            older_reg[i][j]  <= live_reg[j] && !free_now[j];
            behind_reg[i][j] <= (line_order[j] || (line_need && line_wait[j])) && !free_now[j];
          end else if (free_now[j]) begin
            older_reg[i][j]  <= 1'b0;
            behind_reg[i][j] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // Select the oldest eligible store
  integer k;
  reg [`RBH_HART_W-1:0] sel_hart;
  reg [`RBH_CTAG_W-1:0] sel_tag;
  reg [ `RBH_DWA_W-1:0] sel_dwa;
  reg [  `RBH_BE_W-1:0] sel_be;
  reg [`RBH_DATA_W-1:0] sel_data;

  always @(*) begin
    sel_hart = {`RBH_HART_W{1'b0}};
    sel_tag  = {`RBH_CTAG_W{1'b0}};
    sel_dwa  = {`RBH_DWA_W{1'b0}};
    sel_be   = {`RBH_BE_W{1'b0}};
    sel_data = {`RBH_DATA_W{1'b0}};
    for (k = 0; k < DEPTH; k = k + 1) begin
      sel_hart = sel_hart | ({`RBH_HART_W{first[k]}} & hart_reg[k]);
      sel_tag  = sel_tag | ({`RBH_CTAG_W{first[k]}} & tag_reg[k]);
      sel_dwa  = sel_dwa | ({`RBH_DWA_W{first[k]}} & dwa_reg[k]);
      sel_be   = sel_be | ({`RBH_BE_W{first[k]}} & be_reg[k]);
      sel_data = sel_data | ({`RBH_DATA_W{first[k]}} & data_reg[k]);
    end
  end

  // Count occupied slots
  reg [CNT_W-1:0] live_count;
  always @(*) begin
    live_count = {CNT_W{1'b0}};
    for (k = 0; k < DEPTH; k = k + 1) begin
      live_count = live_count + {{(CNT_W - 1) {1'b0}}, live_reg[k]};
    end
  end

  assign pick_valid = case_valid[tx_may];
  assign pick_slot = first;
  assign pick_hart = sel_hart;
  assign pick_tx = case_tx[tx_may];
  assign pick_tag = sel_tag;
  assign pick_dwa = sel_dwa;
  assign pick_be = sel_be;
  assign pick_data = sel_data;
  assign count = live_count;
  assign line_hit = |line_order;
  assign line_wait_hit = |line_wait;
  assign chk_hit = chk_match;
  assign slot_live = live_reg;
  assign slot_push = push_oh_reg;
  assign slot_pop = pop_reg;
  assign slot_short = short_held;

endmodule
