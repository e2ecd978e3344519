// Snoop pipe checker
`include "rbh_defs.vh"

module rbh_snoop_sva #(
    parameter NUM_HARTS   = 1,
    parameter WAYS        = `RBH_WAYS_DEF,
    parameter SNP_CREDITS = `RBH_SNP_CREDITS_DEF,
    parameter SET_W       = 7,
    parameter WAY_W       = 3,
    parameter TAG_W       = `RBH_LINE_W - SET_W,
    parameter REL_W       = 4,
    parameter SLOT_W      = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      sin_valid,
    input logic                      srsp_valid,
    input logic                      srsp_ready,
    input logic [ `RBH_SNP_ID_W-1:0] srsp_id,
    input logic [     `RBH_ST_W-1:0] srsp_state,
    input logic                      srsp_data,
    input logic                      sdat_valid,
    input logic                      sdat_ready,
    input logic [       SNP_CREDITS-1:0] snp_drain_valid,
    input logic [ SNP_CREDITS*SET_W-1:0] snp_drain_set,
    input logic [ SNP_CREDITS*WAY_W-1:0] snp_drain_way,
    input logic [         SET_W-1:0] snp_lr_set,
    input logic [         WAY_W-1:0] snp_lr_way,
    input logic                      snp_lr_req,
    input logic                      snp_lr_gnt,
    input logic [    WAYS*TAG_W-1:0] snp_tag_rdata,
    input logic [          WAYS-1:0] snp_st_valid,
    input logic [NUM_HARTS*WAYS-1:0] snp_st_w,
    input logic [     NUM_HARTS-1:0] tx_active,
    input logic [     NUM_HARTS-1:0] commit_point,
    input logic [     NUM_HARTS-1:0] abort_point,
    input logic [     NUM_HARTS-1:0] conf_det,
    input logic                      snp_upd_valid,
    input logic                      wsq_clean_copy,
    input logic                      slot_release,
    input logic                      p2_valid_reg,
    input logic [   `RBH_LINE_W-1:0] p2_line_reg,
    input logic                      answer_array,
    input logic                      answer_wbuf,
    input logic [   SNP_CREDITS-1:0] busy_reg,
    input logic [   SNP_CREDITS-1:0] rsp_reg,
    input logic [   SNP_CREDITS-1:0] alloc_onehot,
    input logic [   SNP_CREDITS-1:0] dat_reg,
    input logic [   SNP_CREDITS-1:0] ready_reg,
    input logic                      cap_valid_reg,
    input logic [       SNP_CREDITS-1:0] lr_wait_reg,
    input logic [       SNP_CREDITS-1:0] fold_reg,
    input logic [        SLOT_W-1:0] cap_slot_reg,
    input logic [         REL_W-1:0] release_count_reg
);

  // Recompute the live write set of the P2 line
  logic [WAYS-1:0] chk_match;
  logic            chk_w_live;

  always_comb begin
    chk_w_live = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      chk_match[w] = snp_st_valid[w] &&
          (snp_tag_rdata[w*TAG_W+:TAG_W] == p2_line_reg[`RBH_LINE_W-1:SET_W]);
      for (int h = 0; h < NUM_HARTS; h++) begin
        if (chk_match[w] && snp_st_w[h*WAYS+w] && tx_active[h] && !commit_point[h] &&
            !abort_point[h]) begin
          chk_w_live = 1'b1;
        end
      end
    end
  end

  // Slots
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) sin_valid |-> !(&busy_reg));

  a_alloc_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) sin_valid |-> $onehot(
      alloc_onehot
  ) && ((alloc_onehot & busy_reg) == '0));

  a_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) ($countones(
      busy_reg
  ) + release_count_reg) <= SNP_CREDITS);

  a_release_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) slot_release |-> release_count_reg != '0);

  // Response handshake
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      srsp_valid && !srsp_ready |=> srsp_valid && $stable(
      srsp_id
  ) && $stable(
      srsp_state
  ) && $stable(
      srsp_data
  ));

  a_rsp_needs_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_reg & ~busy_reg) == '0);

  // Line read
  a_capture_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_valid_reg |-> busy_reg[cap_slot_reg] && dat_reg[cap_slot_reg] &&
      !ready_reg[cap_slot_reg]);

  // Drains
  // Two waiting slots never name one way, so a line read names its slot.
  logic [SNP_CREDITS-1:0] lr_slot;

  always_comb begin
    for (int k = 0; k < SNP_CREDITS; k++) begin
      lr_slot[k] = snp_drain_valid[k] && snp_drain_set[k*SET_W+:SET_W] == snp_lr_set &&
          snp_drain_way[k*WAY_W+:WAY_W] == snp_lr_way;
    end
  end

  a_lr_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) snp_lr_req |-> $onehot(lr_slot));

  genvar d;
  generate
    for (d = 0; d < SNP_CREDITS; d++) begin : g_drain
      a_drain_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          lr_wait_reg[d] && !(snp_lr_req && snp_lr_gnt && lr_slot[d]) |=>
          snp_drain_valid[d] && $stable(snp_drain_set[d*SET_W+:SET_W]) &&
          $stable(snp_drain_way[d*WAY_W+:WAY_W]));

      a_fold_drains :
      assert property (@(posedge clk) disable iff (!rst_n)
          fold_reg[d] |-> busy_reg[d] && snp_drain_valid[d] && !lr_wait_reg[d]);
    end
  endgenerate

  // Isolation of the write set
  a_no_live_w_array_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      p2_valid_reg && answer_array |-> !chk_w_live);

  a_live_w_clean_copy_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      p2_valid_reg && chk_w_live && answer_wbuf |-> wsq_clean_copy);

  a_conf_in_p2 :
  assert property (@(posedge clk) disable iff (!rst_n) (conf_det != '0) |-> p2_valid_reg);

  a_upd_in_p2 :
  assert property (@(posedge clk) disable iff (!rst_n) snp_upd_valid |-> p2_valid_reg);

  // Response and data bounds
  // A slot whose lifetime saw no refused response must answer within the
  // specification's 12 cycles of acceptance. A refused response marks every
  // busy slot, because a stall on the shared RSP channel delays all of them.
  // The second data beat must leave by age 13, since the coherence port
  // registers it, so it is seen at the port 14 cycles after acceptance. A
  // refused beat marks every busy slot in the same way.
  genvar s;
  generate
    for (s = 0; s < SNP_CREDITS; s++) begin : g_slot
      logic [5:0] age;
      logic       stalled;
      logic       dat_stalled;

      always_ff @(posedge clk) begin
        if (!rst_n || alloc_onehot[s]) begin
          age         <= {5'd0, alloc_onehot[s]};
          stalled     <= 1'b0;
          dat_stalled <= 1'b0;
        end else if (busy_reg[s]) begin
          if (age != 6'd63) begin
            age <= age + 6'd1;
          end
          if (srsp_valid && !srsp_ready) begin
            stalled <= 1'b1;
          end
          if (sdat_valid && !sdat_ready) begin
            dat_stalled <= 1'b1;
          end
        end
      end

      a_rsp_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          rsp_reg[s] && !stalled && !(srsp_valid && !srsp_ready) |-> age <= 6'd12);

      a_data_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          busy_reg[s] && dat_reg[s] && !stalled && !dat_stalled &&
          !(srsp_valid && !srsp_ready) && !(sdat_valid && !sdat_ready) |-> age <= 6'd13);
    end
  endgenerate

endmodule

bind rbh_snoop rbh_snoop_sva #(
    .NUM_HARTS  (NUM_HARTS),
    .WAYS       (WAYS),
    .SNP_CREDITS(SNP_CREDITS),
    .SET_W      (SET_W),
    .WAY_W      (WAY_W),
    .TAG_W      (TAG_W),
    .REL_W      (REL_W),
    .SLOT_W     (SLOT_W)
) u_rbh_snoop_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .sin_valid        (sin_valid),
    .srsp_valid       (srsp_valid),
    .srsp_ready       (srsp_ready),
    .srsp_id          (srsp_id),
    .srsp_state       (srsp_state),
    .srsp_data        (srsp_data),
    .sdat_valid       (sdat_valid),
    .sdat_ready       (sdat_ready),
    .snp_drain_valid  (snp_drain_valid),
    .snp_drain_set    (snp_drain_set),
    .snp_drain_way    (snp_drain_way),
    .snp_lr_set       (snp_lr_set),
    .snp_lr_way       (snp_lr_way),
    .snp_lr_req       (snp_lr_req),
    .snp_lr_gnt       (snp_lr_gnt),
    .snp_tag_rdata    (snp_tag_rdata),
    .snp_st_valid     (snp_st_valid),
    .snp_st_w         (snp_st_w),
    .tx_active        (tx_active),
    .commit_point     (commit_point),
    .abort_point      (abort_point),
    .conf_det         (conf_det),
    .snp_upd_valid    (snp_upd_valid),
    .wsq_clean_copy   (wsq_clean_copy),
    .slot_release     (slot_release),
    .p2_valid_reg     (p2_valid_reg),
    .p2_line_reg      (p2_line_reg),
    .answer_array     (answer_array),
    .answer_wbuf      (answer_wbuf),
    .busy_reg         (busy_reg),
    .rsp_reg          (rsp_reg),
    .alloc_onehot     (alloc_onehot),
    .dat_reg          (dat_reg),
    .ready_reg        (ready_reg),
    .cap_valid_reg    (cap_valid_reg),
    .lr_wait_reg      (lr_wait_reg),
    .fold_reg         (fold_reg),
    .cap_slot_reg     (cap_slot_reg),
    .release_count_reg(release_count_reg)
);
