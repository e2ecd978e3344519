// Load replay queue
`include "rbh_defs.vh"

module rbh_ld_replayq #(
    parameter NUM_HARTS = 1,
    parameter DEPTH     = 4,
    parameter DATA_W    = 56,
    parameter KEY_W     = 49,
    parameter HOLD_W    = 4,
    parameter PTR_W     = $clog2(DEPTH),
    parameter COUNT_W   = $clog2(DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,

    // push from L2
    input wire                 push_valid,
    input wire [NUM_HARTS-1:0] push_hart_oh,
    input wire                 push_tx,
    input wire [   DATA_W-1:0] push_data,
    input wire [   HOLD_W-1:0] push_hold,

    // head, popped into L0
    input  wire                 pop,
    output wire                 head_valid,
    output wire                 head_live,
    output wire [NUM_HARTS-1:0] head_hart_oh,
    output wire                 head_tx,
    output wire [   DATA_W-1:0] head_data,
    output wire [   HOLD_W-1:0] head_hold,

    // abort discard and hold-slot release
    input wire [NUM_HARTS-1:0] abort_point,
    input wire [   HOLD_W-1:0] hold_clear,

    output wire [COUNT_W-1:0] free_count,

    // probe of the low KEY_W data bits, split as {doubleword, byte enables}
    input  wire                 probe_valid,
    input  wire [NUM_HARTS-1:0] probe_hart_oh,
    input  wire [    KEY_W-1:0] probe_key,
    input  wire [   HOLD_W-1:0] probe_slot,
    output wire                 probe_hit
);

  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH;

  reg  [   DATA_W-1:0] data_mem  [0:DEPTH-1];
  reg  [NUM_HARTS-1:0] hart_mem  [0:DEPTH-1];
  reg  [   HOLD_W-1:0] hold_reg  [0:DEPTH-1];
  reg  [    DEPTH-1:0] tx_reg;
  reg  [    DEPTH-1:0] live_reg;
  reg  [    PTR_W-1:0] head_reg;
  reg  [    PTR_W-1:0] tail_reg;
  reg  [  COUNT_W-1:0] count_reg;

  wire                 do_pop;
  wire                 do_push;
  wire [    DEPTH-1:0] killed;

  assign head_valid   = (count_reg != {COUNT_W{1'b0}});
  assign head_live    = live_reg[head_reg];
  assign head_hart_oh = hart_mem[head_reg];
  assign head_tx      = tx_reg[head_reg];
  assign head_data    = data_mem[head_reg];
  assign head_hold    = hold_reg[head_reg];
  assign free_count   = FULL_COUNT - count_reg;

  assign do_pop       = pop & head_valid;
  assign do_push      = push_valid;

  // Find entries of aborting harts
  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_kill
      assign killed[g] = tx_reg[g] & (|(hart_mem[g] & abort_point));
    end
  endgenerate

  // Match live entries against the probe
  // An entry whose hold mask names the probing store was accepted after that
  // store, so it does not count.
  localparam BE_W = `RBH_BE_W;
  localparam DWA_W = KEY_W - BE_W;

  wire [DEPTH-1:0] probe_match;

  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_probe
      assign probe_match[g] = probe_valid && live_reg[g] && |(hart_mem[g] & probe_hart_oh) &&
          (data_mem[g][BE_W+:DWA_W] == probe_key[BE_W+:DWA_W]) &&
          |(data_mem[g][BE_W-1:0] & probe_key[BE_W-1:0]) && !(|(hold_reg[g] & probe_slot));
    end
  endgenerate

  assign probe_hit = |probe_match;

  // Advance the pointers and the count
  // The pointers wrap without a compare, so DEPTH must be a power of two.
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (do_pop) begin
        head_reg <= head_reg + 1'b1;
      end
      if (do_push) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (do_push && !do_pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (do_pop && !do_push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // Track live and tx flags
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= {DEPTH{1'b0}};
      tx_reg   <= {DEPTH{1'b0}};
    end else begin
      live_reg <= live_reg & ~killed;
      if (do_pop) begin
        live_reg[head_reg] <= 1'b0;
      end
      if (do_push) begin
        live_reg[tail_reg] <= 1'b1;
        tx_reg[tail_reg]   <= push_tx;
      end
    end
  end

  // Write the entry
  always @(posedge clk) begin
    if (do_push) begin
      data_mem[tail_reg] <= push_data;
      hart_mem[tail_reg] <= push_hart_oh;
    end
  end

  // Track held-store stores older than each entry
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_hold
      always @(posedge clk) begin
        if (!rst_n) begin
          hold_reg[g] <= {HOLD_W{1'b0}};
        end else if (do_push && tail_reg == g) begin
          hold_reg[g] <= push_hold;
        end else begin
          hold_reg[g] <= hold_reg[g] & ~hold_clear;
        end
      end
    end
  endgenerate

endmodule
