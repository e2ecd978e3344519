// Signature checker
`include "rbh_defs.vh"

module rbh_sig_sva #(
    parameter SIG_BITS = `RBH_SIG_BITS_DEF,
    parameter IDX_W    = 12
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   tx_active,
    input logic                   clear,
    input logic                   ins_valid,
    input logic [`RBH_LINE_W-1:0] ins_line,
    input logic                   snp_q_valid,
    input logic [`RBH_LINE_W-1:0] snp_q_line,
    input logic                   snp_q_hit,
    input logic                   fill_q_valid,
    input logic                   fill_q_hit,
    input logic                   st_q_valid,
    input logic                   st_q_hit,
    input logic [           31:0] seed0_reg,
    input logic [           31:0] seed1_reg,
    input logic [   SIG_BITS-1:0] bits_reg,
    input logic [      IDX_W-1:0] ins_index0,
    input logic [      IDX_W-1:0] ins_index1
);

  // Clear
  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> bits_reg == '0);

  a_clear_no_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |=> !snp_q_hit && !fill_q_hit && !st_q_hit);

  // Registered hits
  a_snp_hit_needs_query :
  assert property (@(posedge clk) disable iff (!rst_n) !snp_q_valid |=> !snp_q_hit);

  a_fill_hit_needs_query :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_q_valid |=> !fill_q_hit);

  a_st_hit_needs_query :
  assert property (@(posedge clk) disable iff (!rst_n) !st_q_valid |=> !st_q_hit);

  // Insert
  a_insert_sets_bits :
  assert property (@(posedge clk) disable iff (!rst_n) ins_valid && !clear |=> bits_reg[$past(
      ins_index0
  )] && bits_reg[$past(
      ins_index1
  )]);

  a_insert_bypass :
  assert property (@(posedge clk) disable iff (!rst_n)
      ins_valid && !clear && snp_q_valid && (snp_q_line == ins_line) |=> snp_q_hit);

  a_bits_only_grow :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> (bits_reg & $past(
      bits_reg
  )) == $past(
      bits_reg
  ));

  // Matrices stay fixed inside a transaction
  a_seed_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tx_active |=> $stable(
      seed0_reg
  ) && $stable(
      seed1_reg
  ));

endmodule

bind rbh_sig rbh_sig_sva #(
    .SIG_BITS(SIG_BITS),
    .IDX_W   (IDX_W)
) u_rbh_sig_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .tx_active   (tx_active),
    .clear       (clear),
    .ins_valid   (ins_valid),
    .ins_line    (ins_line),
    .snp_q_valid (snp_q_valid),
    .snp_q_line  (snp_q_line),
    .snp_q_hit   (snp_q_hit),
    .fill_q_valid(fill_q_valid),
    .fill_q_hit  (fill_q_hit),
    .st_q_valid  (st_q_valid),
    .st_q_hit    (st_q_hit),
    .seed0_reg   (seed0_reg),
    .seed1_reg   (seed1_reg),
    .bits_reg    (bits_reg),
    .ins_index0  (ins_index0),
    .ins_index1  (ins_index1)
);
