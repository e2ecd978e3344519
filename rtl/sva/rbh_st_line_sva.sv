// Merge-buffer line checkers
`include "rbh_defs.vh"

module rbh_st_line_sva #(
    parameter NUM_HARTS   = 1,
    parameter SMB_ENTRIES = 8,
    parameter WAYS        = 8,
    parameter SET_W       = 7,
    parameter WAY_W       = 3,
    parameter TAG_W       = 20,
    parameter CC_ENTRIES  = 4,
    parameter SNP_CREDITS = 4
) (
    input wire clk,
    input wire rst_n,

    // merge-buffer entries
    input wire [SMB_ENTRIES-1:0] smb_valid,
    input wire [SMB_ENTRIES-1:0] smb_fill_new,
    input wire [      SET_W-1:0] smb_set     [0:SMB_ENTRIES-1],
    input wire [      WAY_W-1:0] smb_way     [0:SMB_ENTRIES-1],
    input wire [SMB_ENTRIES-1:0] smb_tx,
    input wire [SMB_ENTRIES-1:0] smb_wset,
    input wire [`RBH_HART_W-1:0] smb_hart    [0:SMB_ENTRIES-1],

    // line state seen by the store pipe at S2
    input wire [     SET_W-1:0] s2_set,
    input wire [     TAG_W-1:0] s2_tag,
    input wire                  s2_tag_ok_reg,
    input wire [      WAYS-1:0] st_st_valid,
    input wire [WAYS*TAG_W-1:0] st_tag_rdata,

    // queued clean copies
    input wire [CC_ENTRIES-1:0] cc_valid,
    input wire [     SET_W-1:0] cc_set  [0:CC_ENTRIES-1],
    input wire [     WAY_W-1:0] cc_way  [0:CC_ENTRIES-1],

    // snoop slots that lock their way
    input wire [      SNP_CREDITS-1:0] snp_lock,
    input wire [SNP_CREDITS*SET_W-1:0] snp_set,
    input wire [SNP_CREDITS*WAY_W-1:0] snp_way,

    // snoop invalidation in P2 and abort points
    input wire                 snp_p2_hit,
    input wire                 snp_p2_inv,
    input wire [    SET_W-1:0] snp_p2_set,
    input wire [    WAY_W-1:0] snp_p2_way,
    input wire [NUM_HARTS-1:0] abort_point,

    // refill writes and victim choice
    input wire             rf_req,
    input wire             rf_gnt,
    input wire [SET_W-1:0] rf_set,
    input wire [WAY_W-1:0] rf_way,
    input wire             vic_take,
    input wire [SET_W-1:0] vic_set,
    input wire [WAY_W-1:0] vic_way,
    input wire [ WAYS-1:0] vic_st_valid
);

  // Register the line that a snoop invalidated in P2
  reg             snp_inv_reg;
  reg [SET_W-1:0] snp_inv_set_reg;
  reg [WAY_W-1:0] snp_inv_way_reg;

  always @(posedge clk) begin
    snp_inv_reg     <= rst_n && snp_p2_hit && snp_p2_inv;
    snp_inv_set_reg <= snp_p2_set;
    snp_inv_way_reg <= snp_p2_way;
  end

  // Merge-buffer entries stay on the line they were filled for
  // The line state is read for the S2 set only, so an entry is checked
  // whenever a store in S2 looks at its set. An entry may point at an invalid
  // way only while a snoop slot or a queued clean copy keeps that way locked.
  // The refill and victim checks hold in every cycle.
  //
  // A snoop that meets a live write-set line invalidates it in P2, and the
  // abort point follows in P3. The transactional and write-set entries of
  // that hart on the line are dropped at the end of P3, so in that one cycle
  // they may sit on the invalid way without a lock, and the way may be
  // chosen as a victim, because its refill comes later.
  reg [TAG_W-1:0] smb_tag_reg[0:SMB_ENTRIES-1];
  genvar e;
  generate
    for (e = 0; e < SMB_ENTRIES; e = e + 1) begin : g_smb_line
      wire here = smb_valid[e] && smb_set[e] == s2_set;
      wire dropped_now = (smb_tx[e] || smb_wset[e]) && abort_point[smb_hart[e]] &&
          snp_inv_reg && snp_inv_set_reg == smb_set[e] && snp_inv_way_reg == smb_way[e];
      wire [CC_ENTRIES-1:0] copy_pending;
      wire [SNP_CREDITS-1:0] snoop_lock;
      for (genvar c = 0; c < CC_ENTRIES; c = c + 1) begin : g_cc
        assign copy_pending[c] = cc_valid[c] && cc_set[c] == smb_set[e] && cc_way[c] == smb_way[e];
      end
      for (genvar s = 0; s < SNP_CREDITS; s = s + 1) begin : g_snp
        assign snoop_lock[s] = snp_lock[s] && snp_set[s*SET_W+:SET_W] == smb_set[e] &&
            snp_way[s*WAY_W+:WAY_W] == smb_way[e];
      end

      always @(posedge clk) begin
        if (smb_fill_new[e]) smb_tag_reg[e] <= s2_tag;
      end

      a_smb_line_valid :
      assert property (@(posedge clk) disable iff (!rst_n)
          (here && snoop_lock == '0 && copy_pending == '0 && !dropped_now) |->
          st_st_valid[smb_way[e]]);
      a_smb_line_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          (here && s2_tag_ok_reg && st_st_valid[smb_way[e]]) |->
          (st_tag_rdata[smb_way[e]*TAG_W+:TAG_W] == smb_tag_reg[e]));

      // Keep refills and victim choice off the way of a waiting entry
      a_smb_way_not_refilled :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(smb_valid[e] && rf_req && rf_gnt && rf_set == smb_set[e] && rf_way == smb_way[e]));
      a_smb_way_not_victim :
      assert property (@(posedge clk) disable iff (!rst_n)
          (vic_take && smb_valid[e] && smb_set[e] == vic_set && smb_way[e] == vic_way &&
           !dropped_now) |-> vic_st_valid[vic_way]);
    end
  endgenerate

endmodule
