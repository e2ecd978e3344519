// Read-set signature of one hart
`include "rbh_defs.vh"

module rbh_sig #(
    parameter SIG_BITS    = `RBH_SIG_BITS_DEF,
    parameter STORE_QUERY = 1
) (
    input wire clk,
    input wire rst_n,

    // hash seeds, latched while the hart has no transaction
    input wire [31:0] seed0,
    input wire [31:0] seed1,
    input wire        tx_active,

    // clear at the commit or abort point
    input wire clear,

    // insert of an evicted read-set line
    input wire                   ins_valid,
    input wire [`RBH_LINE_W-1:0] ins_line,

    // queries, hit the next cycle
    input  wire                   snp_q_valid,
    input  wire [`RBH_LINE_W-1:0] snp_q_line,
    output wire                   snp_q_hit,
    input  wire                   fill_q_valid,
    input  wire [`RBH_LINE_W-1:0] fill_q_line,
    output wire                   fill_q_hit,
    input  wire                   st_q_valid,
    input  wire [`RBH_LINE_W-1:0] st_q_line,
    output wire                   st_q_hit
);

  localparam IDX_W = $clog2(SIG_BITS);
  localparam LINE_W = `RBH_LINE_W;
  localparam SHIFT_SPAN = 20;
  localparam [31:0] GOLDEN = 32'h9E3779B9;
  localparam QUERIES = STORE_QUERY ? 3 : 2;
  localparam COL_W = IDX_W / 2;
  localparam ROW_W = IDX_W - COL_W;
  localparam [(1<<COL_W)-1:0] COL_ONE = 1;
  localparam [(1<<ROW_W)-1:0] ROW_ONE = 1;

  reg  [              31:0] seed0_reg;
  reg  [              31:0] seed1_reg;
  reg  [      SIG_BITS-1:0] bits_reg;
  reg  [       QUERIES-1:0] hit_reg;

  wire [  LINE_W*IDX_W-1:0] rows0;
  wire [  LINE_W*IDX_W-1:0] rows1;
  wire [         IDX_W-1:0] ins_index0;
  wire [         IDX_W-1:0] ins_index1;
  wire [QUERIES*LINE_W-1:0] query_line;
  wire [       QUERIES-1:0] query_valid;
  reg  [       QUERIES-1:0] hit_next;
  reg  [      SIG_BITS-1:0] bits_next;

  // Latch the seeds outside transactions
  always @(posedge clk) begin
    if (!rst_n) begin
      seed0_reg <= 32'd0;
      seed1_reg <= 32'd0;
    end else if (!tx_active) begin
      seed0_reg <= seed0;
      seed1_reg <= seed1;
    end
  end

  // Derive the matrix rows from the latched seeds
  // The rows are fixed wiring of the seed registers, so latching 64 seed bits
  // stands in for registering the full matrices.
  genvar row;
  generate
    for (row = 0; row < LINE_W; row = row + 1) begin : g_row
      localparam [31:0] MIX = GOLDEN * (row + 1);
      // Only the low IDX_W bits of a shifted row reach the index
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] mixed0 = (seed0_reg ^ MIX) >> (row % SHIFT_SPAN);
      wire [31:0] mixed1 = (seed1_reg ^ MIX) >> ((row + SHIFT_SPAN / 2) % SHIFT_SPAN);
      /* verilator lint_on UNUSEDSIGNAL */
      assign rows0[row*IDX_W+:IDX_W] = mixed0[IDX_W-1:0];
      assign rows1[row*IDX_W+:IDX_W] = mixed1[IDX_W-1:0];
    end
  endgenerate

  // Hash the insert
  rbh_h3 #(
      .KEY_W (LINE_W),
      .HASH_W(IDX_W)
  ) u_ins_h0 (
      .rows(rows0),
      .key (ins_line),
      .hash(ins_index0)
  );

  rbh_h3 #(
      .KEY_W (LINE_W),
      .HASH_W(IDX_W)
  ) u_ins_h1 (
      .rows(rows1),
      .key (ins_line),
      .hash(ins_index1)
  );

  // Decode both insert indices by row and column
  wire [(1<<ROW_W)-1:0] ins_row0 = ROW_ONE << ins_index0[IDX_W-1:COL_W];
  wire [(1<<COL_W)-1:0] ins_col0 = COL_ONE << ins_index0[COL_W-1:0];
  wire [(1<<ROW_W)-1:0] ins_row1 = ROW_ONE << ins_index1[IDX_W-1:COL_W];
  wire [(1<<COL_W)-1:0] ins_col1 = COL_ONE << ins_index1[COL_W-1:0];
  wire [  SIG_BITS-1:0] ins_mask;

  genvar sig_bit;
  generate
    for (sig_bit = 0; sig_bit < SIG_BITS; sig_bit = sig_bit + 1) begin : g_mask
      assign ins_mask[sig_bit] = (ins_row0[sig_bit>>COL_W] & ins_col0[sig_bit%(1<<COL_W)]) |
          (ins_row1[sig_bit>>COL_W] & ins_col1[sig_bit%(1<<COL_W)]);
    end
  endgenerate

  // Set both bits of an insert, or clear everything
  always @* begin
    if (clear) begin
      bits_next = {SIG_BITS{1'b0}};
    end else begin
      bits_next = bits_reg | ({SIG_BITS{ins_valid}} & ins_mask);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bits_reg <= {SIG_BITS{1'b0}};
    end else begin
      bits_reg <= bits_next;
    end
  end

  // Look up the query ports
  // The store port exists only in the two-hart build, where a store queries
  // the other hart's signature. Leaving it out saves two 4,096-to-1 muxes.
  generate
    if (STORE_QUERY) begin : g_three
      assign query_valid = {st_q_valid, fill_q_valid, snp_q_valid};
      assign query_line  = {st_q_line, fill_q_line, snp_q_line};
    end else begin : g_two
      /* verilator lint_off UNUSEDSIGNAL */
      wire store_unused = st_q_valid ^ (^st_q_line);
      /* verilator lint_on UNUSEDSIGNAL */

      assign query_valid = {fill_q_valid, snp_q_valid};
      assign query_line  = {fill_q_line, snp_q_line};
    end
  endgenerate

  genvar q;
  generate
    for (q = 0; q < QUERIES; q = q + 1) begin : g_query
      wire [IDX_W-1:0] index0;
      wire [IDX_W-1:0] index1;
      wire             set0;
      wire             set1;

      rbh_h3 #(
          .KEY_W (LINE_W),
          .HASH_W(IDX_W)
      ) u_h0 (
          .rows(rows0),
          .key (query_line[q*LINE_W+:LINE_W]),
          .hash(index0)
      );

      rbh_h3 #(
          .KEY_W (LINE_W),
          .HASH_W(IDX_W)
      ) u_h1 (
          .rows(rows1),
          .key (query_line[q*LINE_W+:LINE_W]),
          .hash(index1)
      );

      // Bypass a same-cycle insert
      assign set0 = bits_reg[index0] | (ins_valid & ((index0 == ins_index0) | (index0 == ins_index1)));
      assign set1 = bits_reg[index1] | (ins_valid & ((index1 == ins_index0) | (index1 == ins_index1)));

      always @* begin
        hit_next[q] = query_valid[q] & set0 & set1 & ~clear;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_reg <= {QUERIES{1'b0}};
    end else begin
      hit_reg <= hit_next;
    end
  end

  assign snp_q_hit  = hit_reg[0];
  assign fill_q_hit = hit_reg[1];
  assign st_q_hit   = STORE_QUERY ? hit_reg[QUERIES-1] : 1'b0;

endmodule
