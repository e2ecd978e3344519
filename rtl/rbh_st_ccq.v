// Clean-copy read queue
`include "rbh_defs.vh"

module rbh_st_ccq #(
    parameter WAYS    = `RBH_WAYS_DEF,
    parameter SET_W   = 7,
    parameter WAY_W   = 3,
    parameter WBUF_W  = 3,
    parameter ENTRIES = 4,
    parameter PTR_W   = $clog2(ENTRIES),
    parameter CNT_W   = $clog2(ENTRIES + 1)
) (
    input wire clk,
    input wire rst_n,

    // clean copy pushed by the store in S2
    input wire              alloc_valid,
    input wire [ SET_W-1:0] alloc_set,
    input wire [ WAY_W-1:0] alloc_way,
    input wire [WBUF_W-1:0] alloc_id,

    // ways of the set in S2 with a clean copy still to read
    input  wire [SET_W-1:0] s2_set,
    output wire [ WAYS-1:0] line_pend,
    output wire             full,

    // line read, gated by the merge buffer's drain of the head line
    input  wire              head_busy,
    output wire              head_valid,
    output wire [ SET_W-1:0] head_set,
    output wire [ WAY_W-1:0] head_way,
    output wire              head_pop,
    output wire              cc_lr_req,
    output wire [ SET_W-1:0] cc_lr_set,
    output wire [ WAY_W-1:0] cc_lr_way,
    input  wire              cc_lr_gnt,
    output wire              cc_cap_valid,
    output wire [WBUF_W-1:0] cc_cap_id,

    // ways locked in the victim set
    input  wire [SET_W-1:0] vic_set,
    output wire [ WAYS-1:0] cc_lock_mask
);

  reg  [ ENTRIES-1:0] valid_reg;
  reg  [   SET_W-1:0] set_reg       [0:ENTRIES-1];
  reg  [   WAY_W-1:0] way_reg       [0:ENTRIES-1];
  reg  [  WBUF_W-1:0] id_reg        [0:ENTRIES-1];
  reg  [   PTR_W-1:0] rd_ptr_reg;
  reg  [   PTR_W-1:0] wr_ptr_reg;
  reg  [   CNT_W-1:0] count_reg;
  reg                 cap_valid_reg;
  reg  [  WBUF_W-1:0] cap_id_reg;
  reg  [   SET_W-1:0] cap_set_reg;
  reg  [   WAY_W-1:0] cap_way_reg;

  genvar c, w;

  // Match the set in S2 for every way
  // The store pipe selects the way with its tag match, which settles late.
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_line
      wire [ENTRIES-1:0] line_vec;
      for (c = 0; c < ENTRIES; c = c + 1) begin : g_ent
        assign line_vec[c] = valid_reg[c] && (set_reg[c] == s2_set) && (way_reg[c] == w);
      end
      assign line_pend[w] = |line_vec;
    end
  endgenerate

  assign full = (count_reg == ENTRIES[CNT_W-1:0]);

  // Read the head line
  wire pop = head_valid && cc_lr_gnt;

  assign head_valid = valid_reg[rd_ptr_reg];

  assign head_set = set_reg[rd_ptr_reg];
  assign head_way = way_reg[rd_ptr_reg];
  assign head_pop = pop;
  assign cc_lr_req = head_valid && !head_busy;
  assign cc_lr_set = head_set;
  assign cc_lr_way = head_way;
  assign cc_cap_valid = cap_valid_reg;
  assign cc_cap_id = cap_id_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg     <= {ENTRIES{1'b0}};
      rd_ptr_reg    <= {PTR_W{1'b0}};
      wr_ptr_reg    <= {PTR_W{1'b0}};
      count_reg     <= {CNT_W{1'b0}};
      cap_valid_reg <= 1'b0;
    end else begin
      if (alloc_valid) begin
        valid_reg[wr_ptr_reg] <= 1'b1;
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        valid_reg[rd_ptr_reg] <= 1'b0;
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, alloc_valid} -
                   {{(CNT_W - 1) {1'b0}}, pop};
      cap_valid_reg <= pop;
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      set_reg[wr_ptr_reg] <= alloc_set;
      way_reg[wr_ptr_reg] <= alloc_way;
      id_reg[wr_ptr_reg]  <= alloc_id;
    end
    if (pop) begin
      cap_id_reg  <= id_reg[rd_ptr_reg];
      cap_set_reg <= head_set;
      cap_way_reg <= head_way;
    end
  end

  // Lock ways with a pending or capturing clean-copy read
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_lock
      wire [ENTRIES-1:0] pend;
      for (c = 0; c < ENTRIES; c = c + 1) begin : g_ent
        assign pend[c] = valid_reg[c] && (set_reg[c] == vic_set) && (way_reg[c] == w);
      end
      assign cc_lock_mask[w] = |pend ||
          (cap_valid_reg && (cap_set_reg == vic_set) && (cap_way_reg == w));
    end
  endgenerate

endmodule
