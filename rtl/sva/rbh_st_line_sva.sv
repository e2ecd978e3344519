// Merge-buffer line checkers
`include "rbh_defs.vh"

module rbh_st_line_sva #(
    parameter SMB_ENTRIES = 8,
    parameter WAYS        = 8,
    parameter SET_W       = 7,
    parameter WAY_W       = 3,
    parameter TAG_W       = 20,
    parameter CC_ENTRIES  = 4
) (
    input wire clk,
    input wire rst_n,

    // merge-buffer entries
    input wire [SMB_ENTRIES-1:0] smb_valid,
    input wire [SMB_ENTRIES-1:0] smb_fill_new,
    input wire [      SET_W-1:0] smb_set     [0:SMB_ENTRIES-1],
    input wire [      WAY_W-1:0] smb_way     [0:SMB_ENTRIES-1],

    // line state seen by the store pipe at S2
    input wire [     SET_W-1:0] s2_set,
    input wire [     TAG_W-1:0] s2_tag,
    input wire                  s2_tag_ok_reg,
    input wire [      WAYS-1:0] st_st_valid,
    input wire [WAYS*TAG_W-1:0] st_tag_rdata,
    input wire                  snp_p2_hit,
    input wire                  snp_p2_inv,
    input wire [     SET_W-1:0] snp_p2_set,
    input wire [     WAY_W-1:0] snp_p2_way,

    // queued clean copies
    input wire [CC_ENTRIES-1:0] cc_valid,
    input wire [     SET_W-1:0] cc_set  [0:CC_ENTRIES-1],
    input wire [     WAY_W-1:0] cc_way  [0:CC_ENTRIES-1]
);

  // Merge-buffer entries stay on the line they were filled for
  // The line state is read for the S2 set only, so an entry is checked
  // whenever a store in S2 looks at its set. A snoop invalidates its line in
  // P2 and a clean copy may still be queued when an abort invalidates its
  // line. Both drain the entries of that way before they read the data, so
  // only such an entry may point at an invalid way.
  reg [      TAG_W-1:0] smb_tag_reg     [0:SMB_ENTRIES-1];
  reg [SMB_ENTRIES-1:0] smb_snooped_reg;
  genvar e;
  generate
    for (e = 0; e < SMB_ENTRIES; e = e + 1) begin : g_smb_line
      wire snooped_now = snp_p2_hit && snp_p2_inv && smb_valid[e] && smb_set[e] == snp_p2_set &&
          smb_way[e] == snp_p2_way;
      wire here = smb_valid[e] && smb_set[e] == s2_set;
      wire [CC_ENTRIES-1:0] copy_pending;
      for (genvar c = 0; c < CC_ENTRIES; c = c + 1) begin : g_cc
        assign copy_pending[c] = cc_valid[c] && cc_set[c] == smb_set[e] && cc_way[c] == smb_way[e];
      end

      always @(posedge clk) begin
        if (smb_fill_new[e]) smb_tag_reg[e] <= s2_tag;
        if (!rst_n || smb_fill_new[e]) smb_snooped_reg[e] <= 1'b0;
        else if (snooped_now) smb_snooped_reg[e] <= 1'b1;
      end

      a_smb_line_valid :
      assert property (@(posedge clk) disable iff (!rst_n)
          (here && !smb_snooped_reg[e] && copy_pending == '0) |-> st_st_valid[smb_way[e]]);
      a_smb_line_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          (here && s2_tag_ok_reg && st_st_valid[smb_way[e]]) |->
          (st_tag_rdata[smb_way[e]*TAG_W+:TAG_W] == smb_tag_reg[e]));
    end
  endgenerate

endmodule
