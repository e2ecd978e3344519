// Store merge buffer checkers
`include "rbh_defs.vh"

module rbh_st_smb_sva #(
    parameter ENTRIES = 8,
    parameter SET_W   = 7,
    parameter WAY_W   = 3,
    parameter DW_W    = 3,
    parameter SLOTS   = 4
) (
    input wire               clk,
    input wire               rst_n,
    input wire [ENTRIES-1:0] valid_reg,
    input wire [ENTRIES-1:0] tx_reg,
    input wire [ENTRIES-1:0] hold_reg,
    input wire [ENTRIES-1:0] fill_into,
    input wire [ENTRIES-1:0] fill_new,
    input wire [ENTRIES-1:0] wr_done,
    input wire [ENTRIES-1:0] rd_start,
    input wire [ENTRIES-1:0] absorb,
    input wire [ENTRIES-1:0] absorbed,
    input wire [ENTRIES-1:0] take,
    input wire [ENTRIES-1:0] blocked,
    input wire [ENTRIES-1:0] aged,
    input wire [ENTRIES-1:0] denied,
    input wire [SLOTS*ENTRIES-1:0] drain_match,
    input wire [ENTRIES-1:0] ev_hit,
    input wire [ENTRIES-1:0] snp_urgent,
    input wire [ENTRIES-1:0] ev_urgent,
    input wire               fill_valid,
    input wire               fill_tx,
    input wire [  SET_W-1:0] set_reg  [0:ENTRIES-1],
    input wire [  WAY_W-1:0] way_reg  [0:ENTRIES-1],
    input wire [   DW_W-1:0] dw_reg   [0:ENTRIES-1],
    input wire [ENTRIES-1:0] older_reg[0:ENTRIES-1],
    input wire [ENTRIES-1:0] dep_reg  [0:ENTRIES-1]
);

  genvar i, d;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_entry
      wire [SLOTS-1:0] slot_hit;
      for (d = 0; d < SLOTS; d = d + 1) begin : g_slot
        assign slot_hit[d] = drain_match[d*ENTRIES+i];
      end
      wire snp_hit = |slot_hit;

      // No merge across transactional and plain bytes
      a_same_kind :
      assert property (@(posedge clk) disable iff (!rst_n)
          (fill_into[i] && !fill_new[i]) |-> (valid_reg[i] && (tx_reg[i] == fill_tx)));

      // Younger same-doubleword entries stay off the banks, held entries only read
      a_hold_quiet :
      assert property (@(posedge clk) disable iff (!rst_n)
          (wr_done[i] || rd_start[i]) |-> (valid_reg[i] && !blocked[i]));
      a_hold_no_write :
      assert property (@(posedge clk) disable iff (!rst_n) wr_done[i] |-> !hold_reg[i]);

      // An entry folded into a younger one uses no bank, and a fold is one link
      a_absorb_quiet :
      assert property (@(posedge clk) disable iff (!rst_n)
          absorbed[i] |-> (valid_reg[i] && !wr_done[i] && !rd_start[i] && !fill_into[i]));
      a_absorb_link :
      assert property (@(posedge clk) disable iff (!rst_n)
          (absorb[i] || take[i]) |-> (blocked[i] && !absorbed[i] && !rd_start[i] && !wr_done[i]));

      // Age rises only after a refused bank request and restarts on a grant
      a_age_denied :
      assert property (@(posedge clk) disable iff (!rst_n)
          (!aged[i] && !denied[i]) |=> !(valid_reg[i] && aged[i]));
      a_age_restart :
      assert property (@(posedge clk) disable iff (!rst_n)
          (wr_done[i] || rd_start[i]) |=> !aged[i]);

      // A drain that lasts a second cycle makes its entries urgent
      // The last cycle's hits are kept in flops. In the |=> form, Verilator
      // reported a failure in one tb smt2 run in a cycle where a clocked
      // display of the same signals showed neither a hit nor the flag.
      logic snp_hit_last_reg;
      logic ev_hit_last_reg;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          snp_hit_last_reg <= 1'b0;
          ev_hit_last_reg  <= 1'b0;
        end else begin
          snp_hit_last_reg <= snp_hit;
          ev_hit_last_reg  <= ev_hit[i];
        end
      end

      a_snp_urgent :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(snp_hit_last_reg && snp_hit) || snp_urgent[i]);
      a_ev_urgent :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(ev_hit_last_reg && ev_hit[i]) || ev_urgent[i]);
    end
  endgenerate

  // The doubleword order names exactly the older entries of each doubleword
  // Load forwarding picks the youngest entry by this order.
  genvar j;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_order
      for (j = 0; j < ENTRIES; j = j + 1) begin : g_pair
        if (i != j) begin : g_other
          wire same_dw = set_reg[i] == set_reg[j] && way_reg[i] == way_reg[j] &&
              dw_reg[i] == dw_reg[j];
          a_dw_order :
          assert property (@(posedge clk) disable iff (!rst_n)
              (valid_reg[i] && valid_reg[j]) |-> (dep_reg[i][j] == (same_dw && older_reg[i][j])));
        end
      end
    end
  endgenerate

  // A fill lands in exactly one entry, and a new one only in a free slot
  a_fill_one :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> $onehot(fill_into));
  a_fill_free :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_new & valid_reg) == '0);

endmodule

bind rbh_st_smb rbh_st_smb_sva #(
    .ENTRIES(ENTRIES),
    .SET_W  (SET_W),
    .WAY_W  (WAY_W),
    .DW_W   (DW_W),
    .SLOTS  (SNP_SLOTS)
) u_smb_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid_reg (valid_reg),
    .tx_reg    (tx_reg),
    .hold_reg  (hold_reg),
    .fill_into (fill_into),
    .fill_new  (fill_new),
    .wr_done   (wr_done),
    .rd_start  (rd_start),
    .absorb    (absorb),
    .absorbed  (absorbed),
    .take      (take),
    .blocked   (blocked),
    .aged      (aged),
    .denied    (denied),
    .drain_match(drain_match),
    .ev_hit    (ev_hit),
    .snp_urgent(snp_urgent),
    .ev_urgent (ev_urgent),
    .fill_valid(fill_valid),
    .fill_tx   (fill_tx),
    .set_reg   (set_reg),
    .way_reg   (way_reg),
    .dw_reg    (dw_reg),
    .older_reg (older_reg),
    .dep_reg   (dep_reg)
);
