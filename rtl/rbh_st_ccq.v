// Clean-copy read queue
`include "rbh_defs.vh"

module rbh_st_ccq #(
    parameter WAYS      = `RBH_WAYS_DEF,
    parameter SET_W     = 7,
    parameter WAY_W     = 3,
    parameter WBUF_W    = 3,
    parameter SNP_SLOTS = `RBH_SNP_CREDITS_DEF,
    parameter ENTRIES   = 4,
    parameter PTR_W     = $clog2(ENTRIES),
    parameter CNT_W     = $clog2(ENTRIES + 1)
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

    // snoop slot lines or write-back IDs, copies present and copies read by a
    // snoop line read
    input  wire [ SNP_SLOTS*SET_W-1:0] snp_slot_set,
    input  wire [ SNP_SLOTS*WAY_W-1:0] snp_slot_way,
    input  wire [       SNP_SLOTS-1:0] snp_slot_by_id,
    input  wire [SNP_SLOTS*WBUF_W-1:0] snp_slot_id,
    output wire [       SNP_SLOTS-1:0] snp_copy_present,
    output wire [ SNP_SLOTS*SET_W-1:0] snp_copy_set,
    output wire [ SNP_SLOTS*WAY_W-1:0] snp_copy_way,
    input  wire [       SNP_SLOTS-1:0] snp_copy_read,

    // line read, gated by the merge buffer's drain of the head line
    input  wire              head_busy,
    output wire              head_valid,
    output wire [ SET_W-1:0] head_set,
    output wire [ WAY_W-1:0] head_way,
    output wire              cc_lr_req,
    output wire [ SET_W-1:0] cc_lr_set,
    output wire [ WAY_W-1:0] cc_lr_way,
    input  wire              cc_lr_gnt,
    output wire              cc_cap_valid,
    output wire [WBUF_W-1:0] cc_cap_id,

    // line whose copy was read, which releases its held merge-buffer entries
    output wire             read_valid,
    output wire [SET_W-1:0] read_set,
    output wire [WAY_W-1:0] read_way,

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

  genvar c, w, s;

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

  // The count includes entries read out of order until the read pointer
  // passes them, so full is conservative.
  assign full = (count_reg == ENTRIES[CNT_W-1:0]);

  // Match the snoop slot lines
  // A snoop line read of a line with a queued copy reads that copy as well,
  // so a snoop never waits for the copies queued ahead of it. A slot whose
  // line was already invalid in P2 names its copy by the write-back ID for a
  // cycle and then takes the copy's set and way.
  wire [SNP_SLOTS*ENTRIES-1:0] slot_match;
  wire [          ENTRIES-1:0] snoop_read_oh;

  generate
    for (s = 0; s < SNP_SLOTS; s = s + 1) begin : g_slot
      reg [SET_W-1:0] copy_set;
      reg [WAY_W-1:0] copy_way;

      for (c = 0; c < ENTRIES; c = c + 1) begin : g_ent
        assign slot_match[s*ENTRIES+c] = valid_reg[c] && (snp_slot_by_id[s] ?
            (id_reg[c] == snp_slot_id[s*WBUF_W+:WBUF_W]) :
            ((set_reg[c] == snp_slot_set[s*SET_W+:SET_W]) &&
             (way_reg[c] == snp_slot_way[s*WAY_W+:WAY_W])));
      end
      assign snp_copy_present[s] = |slot_match[s*ENTRIES+:ENTRIES];

      always @(*) begin : b_copy_line
        integer e;

        copy_set = {SET_W{1'b0}};
        copy_way = {WAY_W{1'b0}};
        for (e = 0; e < ENTRIES; e = e + 1) begin
          if (slot_match[s*ENTRIES+e]) begin
            copy_set = copy_set | set_reg[e];
            copy_way = copy_way | way_reg[e];
          end
        end
      end

      assign snp_copy_set[s*SET_W+:SET_W] = copy_set;
      assign snp_copy_way[s*WAY_W+:WAY_W] = copy_way;
    end
    for (c = 0; c < ENTRIES; c = c + 1) begin : g_snoop_read
      wire [SNP_SLOTS-1:0] slot_read;
      for (s = 0; s < SNP_SLOTS; s = s + 1) begin : g_slot
        assign slot_read[s] = snp_copy_read[s] && slot_match[s*ENTRIES+c];
      end
      assign snoop_read_oh[c] = |slot_read;
    end
  endgenerate

  // Read the head line
  wire [ENTRIES-1:0] rd_oh = {{(ENTRIES - 1) {1'b0}}, 1'b1} << rd_ptr_reg;
  wire head_read = head_valid && cc_lr_gnt;
  wire [ENTRIES-1:0] read_oh = (head_read ? rd_oh : {ENTRIES{1'b0}}) | snoop_read_oh;

  assign head_valid = valid_reg[rd_ptr_reg];
  assign head_set = set_reg[rd_ptr_reg];
  assign head_way = way_reg[rd_ptr_reg];
  assign cc_lr_req = head_valid && !head_busy;
  assign cc_lr_set = head_set;
  assign cc_lr_way = head_way;
  assign cc_cap_valid = cap_valid_reg;
  assign cc_cap_id = cap_id_reg;

  // Select the copy read in this cycle
  reg [SET_W-1:0] read_set_mux;
  reg [WAY_W-1:0] read_way_mux;
  reg [WBUF_W-1:0] read_id_mux;
  integer n;

  always @(*) begin
    read_set_mux = {SET_W{1'b0}};
    read_way_mux = {WAY_W{1'b0}};
    read_id_mux  = {WBUF_W{1'b0}};
    for (n = 0; n < ENTRIES; n = n + 1) begin
      if (read_oh[n]) begin
        read_set_mux = read_set_mux | set_reg[n];
        read_way_mux = read_way_mux | way_reg[n];
        read_id_mux  = read_id_mux | id_reg[n];
      end
    end
  end

  assign read_valid = |read_oh;
  assign read_set = read_set_mux;
  assign read_way = read_way_mux;

  // Move the read pointer past the read entry or past a hole
  wire occupied = (count_reg != {CNT_W{1'b0}});
  wire rd_hole = occupied && !valid_reg[rd_ptr_reg];
  wire advance = rd_hole || |(read_oh & rd_oh);

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg     <= {ENTRIES{1'b0}};
      rd_ptr_reg    <= {PTR_W{1'b0}};
      wr_ptr_reg    <= {PTR_W{1'b0}};
      count_reg     <= {CNT_W{1'b0}};
      cap_valid_reg <= 1'b0;
    end else begin
      valid_reg <= (valid_reg & ~read_oh) |
          (alloc_valid ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << wr_ptr_reg) : {ENTRIES{1'b0}});
      if (alloc_valid) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (advance) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, alloc_valid} -
                   {{(CNT_W - 1) {1'b0}}, advance};
      cap_valid_reg <= read_valid;
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      set_reg[wr_ptr_reg] <= alloc_set;
      way_reg[wr_ptr_reg] <= alloc_way;
      id_reg[wr_ptr_reg]  <= alloc_id;
    end
    if (read_valid) begin
      cap_id_reg  <= read_id_mux;
      cap_set_reg <= read_set_mux;
      cap_way_reg <= read_way_mux;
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
