// Victim way choice
`include "rbh_defs.vh"

module rbh_victim #(
    parameter NUM_HARTS = 1,
    parameter WAYS      = `RBH_WAYS_DEF,
    parameter WAY_W     = $clog2(WAYS)
) (
    // set state from rbh_arrays (comb)
    input wire [          WAYS-1:0] line_valid,
    input wire [          WAYS-1:0] line_unique,
    input wire [          WAYS-1:0] line_dirty,
    input wire [NUM_HARTS*WAYS-1:0] rbits,
    input wire [NUM_HARTS*WAYS-1:0] wbits,
    input wire [          WAYS-2:0] plru,
    // ways reserved by fills, locked by upgrades or clean-copy reads
    input wire [          WAYS-1:0] excl,

    // choice (comb)
    output wire                 found,
    output wire [    WAY_W-1:0] way,
    output wire [`RBH_VK_W-1:0] kind,
    output wire [NUM_HARTS-1:0] sig_insert,
    output wire                 capacity,
    output wire [NUM_HARTS-1:0] capacity_harts
);

  localparam LEVELS = WAY_W;

  // Merge the harts
  reg     [     WAYS-1:0] rbits_any;
  reg     [     WAYS-1:0] wbits_any;
  reg     [NUM_HARTS-1:0] owners;
  integer                 hart;

  always @* begin
    rbits_any = {WAYS{1'b0}};
    wbits_any = {WAYS{1'b0}};
    for (hart = 0; hart < NUM_HARTS; hart = hart + 1) begin
      rbits_any = rbits_any | rbits[hart*WAYS+:WAYS];
      wbits_any = wbits_any | wbits[hart*WAYS+:WAYS];
      owners[hart] = |wbits[hart*WAYS+:WAYS];
    end
  end

  // Find eligible ways
  wire [WAYS-1:0] eligible;
  wire [WAYS-1:0] free;

  assign eligible = ~excl & ~wbits_any;
  assign free = eligible & ~line_valid;

  // Walk the PLRU tree of rbh_arrays: node n has children 2n+1 (lower ways)
  // and 2n+2 (upper ways), and a node bit of 0 sends the victim to the lower
  // half. A way is picked when, at every node on its path, the PLRU bit
  // points to it or the other subtree holds no eligible way.
  wire [WAYS-1:0] plru_pick;

  genvar candidate;
  genvar level;
  generate
    for (candidate = 0; candidate < WAYS; candidate = candidate + 1) begin : g_way
      localparam [WAY_W-1:0] CANDIDATE_ID = candidate;

      wire [LEVELS-1:0] path_ok;

      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        localparam NODE = (1 << level) - 1 + (candidate >> (LEVELS - level));
        localparam SUBTREE = 1 << (LEVELS - 1 - level);
        localparam OTHER_LO = ((candidate >> (LEVELS - 1 - level)) ^ 1) * SUBTREE;

        assign path_ok[level] = (plru[NODE] == CANDIDATE_ID[LEVELS-1-level]) |
                                ~|eligible[OTHER_LO+:SUBTREE];
      end

      assign plru_pick[candidate] = eligible[candidate] & (&path_ok);
    end
  endgenerate

  // Prefer the lowest free way, then the PLRU pick
  reg     [WAY_W-1:0] free_way;
  reg     [WAY_W-1:0] plru_way;
  integer             index;

  always @* begin
    free_way = {WAY_W{1'b0}};
    plru_way = {WAY_W{1'b0}};
    for (index = WAYS - 1; index >= 0; index = index - 1) begin
      if (free[index]) begin
        free_way = index[WAY_W-1:0];
      end
      if (plru_pick[index]) begin
        plru_way = plru_way | index[WAY_W-1:0];
      end
    end
  end

  assign found = |eligible;
  assign way   = (|free) ? free_way : plru_way;

  // Classify the chosen line
  wire chosen_valid;
  wire chosen_dirty;
  wire chosen_read;

  assign chosen_valid = found & line_valid[way];
  assign chosen_dirty = line_dirty[way];
  assign chosen_read = rbits_any[way];
  assign kind = !chosen_valid ? `RBH_VK_NONE :
                chosen_dirty ? (chosen_read ? `RBH_VK_WB_KEEP : `RBH_VK_WB_RELEASE) :
                               (chosen_read ? `RBH_VK_SILENT : `RBH_VK_EVICT);

  genvar hart_id;
  generate
    for (hart_id = 0; hart_id < NUM_HARTS; hart_id = hart_id + 1) begin : g_hart
      wire [WAYS-1:0] hart_rbits;

      assign hart_rbits = rbits[hart_id*WAYS+:WAYS];
      assign sig_insert[hart_id] = chosen_valid & hart_rbits[way];
    end
  endgenerate

  // Raise capacity when the whole set is written
  assign capacity = &wbits_any;
  assign capacity_harts = capacity ? owners : {NUM_HARTS{1'b0}};

  // Ignore unique because clean S and E lines leave alike
  wire unused_unique;

  assign unused_unique = ^line_unique;

endmodule
