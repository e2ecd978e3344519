// Storage checker
`include "rbh_defs.vh"

module rbh_arrays_sva #(
    parameter NUM_HARTS = 1,
    parameter SETS      = `RBH_SETS_DEF,
    parameter WAYS      = `RBH_WAYS_DEF,
    parameter SET_W     = $clog2(SETS),
    parameter WAY_W     = $clog2(WAYS),
    parameter BANKS     = `RBH_BANKS,
    parameter BANK_W    = $clog2(BANKS)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           ld_tag_req,
    input logic                           ld_tag_fresh,
    input logic                           ld_tag_gnt,
    input logic                           vt_req,
    input logic                           vt_gnt,
    input logic                           st_tag_req,
    input logic                           st_tag_commit_prio,
    input logic                           st_tag_gnt,
    input logic                           snp_tag_req,
    input logic [                    2:0] tw_req,
    input logic [              SET_W-1:0] tw_set,
    input logic [              WAY_W-1:0] tw_way,
    input logic [                    2:0] tw_gnt,
    input logic                           ld_bank_req,
    input logic [              SET_W-1:0] ld_bank_set,
    input logic [             BANK_W-1:0] ld_bank_idx,
    input logic                           ld_bank_gnt,
    input logic [              BANKS-1:0] smb_rd_req,
    input logic [        BANKS*SET_W-1:0] smb_rd_set,
    input logic [        BANKS*WAY_W-1:0] smb_rd_way,
    input logic [              BANKS-1:0] smb_rd_gnt,
    input logic [              BANKS-1:0] smb_wr_req,
    input logic [        BANKS*SET_W-1:0] smb_wr_set,
    input logic [        BANKS*WAY_W-1:0] smb_wr_way,
    input logic [              BANKS-1:0] smb_wr_gnt,
    input logic [              WAY_W-1:0] lr_way,
    input logic [              WAY_W-1:0] rf_way,
    input logic                           snp_lr_req,
    input logic                           snp_lr_gnt,
    input logic                           ev_lr_req,
    input logic                           ev_lr_gnt,
    input logic                           cc_lr_req,
    input logic                           cc_lr_gnt,
    input logic                           rf_req,
    input logic                           rf_beat,
    input logic                           rf_gnt,
    input logic                           fill_upd_valid,
    input logic [              SET_W-1:0] fill_upd_set,
    input logic [              WAY_W-1:0] fill_upd_way,
    input logic                           alloc_upd_valid,
    input logic [              SET_W-1:0] alloc_upd_set,
    input logic [              WAY_W-1:0] alloc_upd_way,
    input logic [          NUM_HARTS-1:0] commit_point,
    input logic [          NUM_HARTS-1:0] abort_point,
    input logic [          SETS*WAYS-1:0] line_valid,
    input logic [NUM_HARTS*SETS*WAYS-1:0] line_rbits,
    input logic [NUM_HARTS*SETS*WAYS-1:0] line_wbits
);

  localparam LINES = SETS * WAYS;
  localparam COPIES = 3;
  localparam TW_AGE_LIMIT = 4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Grant only requesters
  a_ld_tag_gnt_req :
  assert property (ld_tag_gnt |-> ld_tag_req);
  a_vt_gnt_req :
  assert property (vt_gnt |-> vt_req);
  a_st_tag_gnt_req :
  assert property (st_tag_gnt |-> st_tag_req);
  a_tw_gnt_req :
  assert property ((tw_gnt & ~tw_req) == 3'b000);
  a_ld_bank_gnt_req :
  assert property (ld_bank_gnt |-> ld_bank_req);
  a_smb_gnt_req :
  assert property ((smb_rd_gnt & ~smb_rd_req) == '0 && (smb_wr_gnt & ~smb_wr_req) == '0);
  a_snp_lr_gnt_req :
  assert property (snp_lr_gnt |-> snp_lr_req);
  a_ev_lr_gnt_req :
  assert property (ev_lr_gnt |-> ev_lr_req);
  a_cc_lr_gnt_req :
  assert property (cc_lr_gnt |-> cc_lr_req);
  a_rf_gnt_req :
  assert property (rf_gnt |-> rf_req);

  // Give each tag copy to one client
  a_copy_a_one :
  assert property ($onehot0({tw_gnt[0], vt_gnt, ld_tag_gnt}));
  a_copy_b_one :
  assert property (!(tw_gnt[1] && st_tag_gnt));
  a_copy_c_one :
  assert property (!(tw_gnt[2] && snp_tag_req));

  // Serve snoop reads at once
  a_snp_lr_always :
  assert property (snp_lr_req |-> snp_lr_gnt);

  // Keep line reads alone on the banks
  wire line_read;

  assign line_read = snp_lr_gnt | ev_lr_gnt | cc_lr_gnt;

  a_one_line_read :
  assert property ($onehot0({snp_lr_gnt, ev_lr_gnt, cc_lr_gnt}));
  a_line_read_alone :
  assert property (line_read |-> !rf_gnt && !ld_bank_gnt);

  // Give each data macro to one client
  // A load may share its bank with merge-buffer operations on its own set.
  genvar bank;
  genvar way;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire rf_bank;
      wire ld_here;

      assign rf_bank = rf_gnt && (rf_beat == (bank >= BANKS / 2));
      assign ld_here = ld_bank_gnt && (ld_bank_idx == bank);

      a_ld_rd_same_set :
      assert property (ld_here && smb_rd_gnt[bank] |-> smb_rd_set[bank*SET_W+:SET_W] == ld_bank_set);
      a_ld_wr_same_set :
      assert property (ld_here && smb_wr_gnt[bank] |-> smb_wr_set[bank*SET_W+:SET_W] == ld_bank_set);

      for (way = 0; way < WAYS; way = way + 1) begin : g_way
        wire lr_here = line_read && (lr_way == way);
        wire rf_here = rf_bank && (rf_way == way);
        wire rd_here = smb_rd_gnt[bank] && (smb_rd_way[bank*WAY_W+:WAY_W] == way);
        wire wr_here = smb_wr_gnt[bank] && (smb_wr_way[bank*WAY_W+:WAY_W] == way);

        a_macro_one :
        assert property ($onehot0({lr_here, rf_here, rd_here, wr_here}));
        a_macro_load :
        assert property (ld_here |-> !lr_here && !rf_here);
      end
    end
  endgenerate

  // Let a copy-A tag write give way to one load at most
  logic tw_a_waited;

  always_ff @(posedge clk) begin
    if (!rst_n || tw_gnt[0]) begin
      tw_a_waited <= 1'b0;
    end else if (tw_req[0]) begin
      tw_a_waited <= 1'b1;
    end
  end

  a_tw_a_yields_to_load :
  assert property (tw_req[0] && !tw_gnt[0] |-> ld_tag_gnt);
  a_tw_a_once :
  assert property (tw_req[0] && tw_a_waited |-> tw_gnt[0]);

  // Hold the write off for a fresh port load only, never beside a victim read
  a_tw_a_fresh_only :
  assert property (tw_req[0] && !tw_gnt[0] |-> ld_tag_fresh && !vt_req);

  // Bound the wait of a copy-B tag write
  int tw_b_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !tw_req[1] || tw_gnt[1]) begin
      tw_b_wait <= 0;
    end else if (tw_b_wait < TW_AGE_LIMIT) begin
      tw_b_wait <= tw_b_wait + 1;
    end
  end

  a_tw_b_aged :
  assert property (tw_req[1] && tw_b_wait == TW_AGE_LIMIT && !st_tag_commit_prio |-> tw_gnt[1]);

  // Track tag copies written since each allocation
  logic [COPIES*LINES-1:0] tag_written_reg;
  logic [COPIES*LINES-1:0] tag_written_next;

  always_comb begin
    tag_written_next = tag_written_reg;
    if (alloc_upd_valid) begin
      tag_written_next[(int'(alloc_upd_set)*WAYS+int'(alloc_upd_way))*COPIES+:COPIES] = '0;
    end
    for (int copy = 0; copy < COPIES; copy++) begin
      if (tw_gnt[copy]) begin
        tag_written_next[(int'(tw_set)*WAYS+int'(tw_way))*COPIES+copy] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_written_reg <= '0;
    end else begin
      tag_written_reg <= tag_written_next;
    end
  end

  a_fill_after_tags :
  assert property (fill_upd_valid |->
                   &tag_written_next[(int'(fill_upd_set)*WAYS+int'(fill_upd_way))*COPIES+:COPIES]);

  // Clear transactional bits in one cycle
  a_flash_apart :
  assert property ((commit_point & abort_point) == '0);

  genvar hart;
  generate
    for (hart = 0; hart < NUM_HARTS; hart = hart + 1) begin : g_hart
      wire  [LINES-1:0] hart_rbits;
      wire  [LINES-1:0] hart_wbits;

      logic [LINES-1:0] wbits_before;

      assign hart_rbits = line_rbits[hart*LINES+:LINES];
      assign hart_wbits = line_wbits[hart*LINES+:LINES];

      // Keep the previous W bits in a flop instead of $past, because the
      // simulator resolves $past in a generate loop to the first instance.
      always_ff @(posedge clk) begin
        wbits_before <= hart_wbits;
      end

      a_commit_clears :
      assert property (commit_point[hart] |=> hart_rbits == '0 && hart_wbits == '0);
      a_abort_clears :
      assert property (abort_point[hart] |=> hart_rbits == '0 && hart_wbits == '0);
      a_abort_drops_lines :
      assert property (abort_point[hart] |=> (line_valid & wbits_before) == '0);
    end
  endgenerate

endmodule

bind rbh_arrays_tag rbh_arrays_sva #(
    .NUM_HARTS(NUM_HARTS),
    .SETS     (SETS),
    .WAYS     (WAYS)
) u_arrays_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .ld_tag_req        (ld_tag_req),
    .ld_tag_fresh      (ld_tag_fresh),
    .ld_tag_gnt        (ld_tag_gnt),
    .vt_req            (vt_req),
    .vt_gnt            (vt_gnt),
    .st_tag_req        (st_tag_req),
    .st_tag_commit_prio(st_tag_commit_prio),
    .st_tag_gnt        (st_tag_gnt),
    .snp_tag_req       (snp_tag_req),
    .tw_req            (tw_req),
    .tw_set            (tw_set),
    .tw_way            (tw_way),
    .tw_gnt            (tw_gnt),
    .ld_bank_req       (ld_bank_req),
    .ld_bank_set       (ld_bank_set),
    .ld_bank_idx       (ld_bank_idx),
    .ld_bank_gnt       (ld_bank_gnt),
    .smb_rd_req        (smb_rd_req),
    .smb_rd_set        (smb_rd_set),
    .smb_rd_way        (smb_rd_way),
    .smb_rd_gnt        (smb_rd_gnt),
    .smb_wr_req        (smb_wr_req),
    .smb_wr_set        (smb_wr_set),
    .smb_wr_way        (smb_wr_way),
    .smb_wr_gnt        (smb_wr_gnt),
    .lr_way            (lr_way),
    .rf_way            (rf_way),
    .snp_lr_req        (snp_lr_req),
    .snp_lr_gnt        (snp_lr_gnt),
    .ev_lr_req         (ev_lr_req),
    .ev_lr_gnt         (ev_lr_gnt),
    .cc_lr_req         (cc_lr_req),
    .cc_lr_gnt         (cc_lr_gnt),
    .rf_req            (rf_req),
    .rf_beat           (rf_beat),
    .rf_gnt            (rf_gnt),
    .fill_upd_valid    (fill_upd_valid),
    .fill_upd_set      (fill_upd_set),
    .fill_upd_way      (fill_upd_way),
    .alloc_upd_valid   (alloc_upd_valid),
    .alloc_upd_set     (alloc_upd_set),
    .alloc_upd_way     (alloc_upd_way),
    .commit_point      (commit_point),
    .abort_point       (abort_point),
    .line_valid        (valid_reg),
    .line_rbits        (rbits_reg),
    .line_wbits        (wbits_reg)
);
