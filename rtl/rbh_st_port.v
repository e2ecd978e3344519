// Store port front end
`include "rbh_defs.vh"

module rbh_st_port #(
    parameter NUM_HARTS    = 1,
    parameter SMB_ENTRIES  = `RBH_SMB_DEF,
    parameter HOLD_ENTRIES = 8,
    parameter SMB_CNT_W    = $clog2(SMB_ENTRIES + 1),
    parameter HOLD_CNT_W   = $clog2(HOLD_ENTRIES + 1)
) (
    input wire clk,
    input wire rst_n,

    // core store channel, per hart
    input  wire [            NUM_HARTS-1:0] s_st_valid,
    output wire [            NUM_HARTS-1:0] s_st_ready,
    input  wire [  NUM_HARTS*`RBH_PA_W-1:0] s_st_addr,
    input  wire [  NUM_HARTS*`RBH_BE_W-1:0] s_st_be,
    input  wire [NUM_HARTS*`RBH_CTAG_W-1:0] s_st_tag,
    input  wire [NUM_HARTS*`RBH_DATA_W-1:0] s_st_data,
    input  wire [            NUM_HARTS-1:0] s_st_tx,
    input  wire [            NUM_HARTS-1:0] s_st_uc,
    input  wire [            NUM_HARTS-1:0] ld_accept,

    // transaction state
    input wire [NUM_HARTS-1:0] tx_active,
    input wire [NUM_HARTS-1:0] tx_aborted,
    input wire [NUM_HARTS-1:0] port_hold,
    input wire [NUM_HARTS-1:0] abort_point,

    // copy-B tag write of an allocation waiting for a free lookup
    input wire tag_wait,

    // write-back buffer reservations
    input  wire wb_rsv_ok,
    input  wire wb_rsv_room,
    output wire wb_rsv_req,

    // MSHR wake-up
    input  wire                   wk_valid,
    output wire                   wk_ready,
    input  wire [`RBH_LINE_W-1:0] wk_line,
    input  wire [ `RBH_ACC_W-1:0] wk_acc,

    // oldest held store ready to retry
    input  wire                   hold_pick_valid,
    input  wire [`RBH_HART_W-1:0] hold_pick_hart,
    input  wire                   hold_pick_tx,
    input  wire [`RBH_CTAG_W-1:0] hold_pick_ctag,
    input  wire [ `RBH_DWA_W-1:0] hold_pick_dwa,
    input  wire [  `RBH_BE_W-1:0] hold_pick_be,
    input  wire [`RBH_DATA_W-1:0] hold_pick_data,
    output wire                   retry_go,

    // occupancy for the port-open decision
    input wire [ SMB_CNT_W-1:0] smb_used,
    input wire [HOLD_CNT_W-1:0] hold_count,
    input wire                  s1_valid,
    input wire                  s1_lookup,
    input wire                  s1_port,
    input wire                  s2_valid,
    input wire                  s2_port,

    // store entering S0
    output wire                 port_skid_valid,
    output wire [NUM_HARTS-1:0] accept_tx,
    output wire                 enter_valid,
    output wire                 enter_retry,
    output wire                 enter_wake,
    output wire                 enter_tx,
    output wire                 enter_kill,
    output wire                 enter_uc,
    output wire                 enter_rsv,
    output wire [`RBH_HART_W-1:0] enter_hart,
    output wire [`RBH_CTAG_W-1:0] enter_ctag,
    output wire [ `RBH_DWA_W-1:0] enter_dwa,
    output wire [  `RBH_BE_W-1:0] enter_be,
    output wire [`RBH_DATA_W-1:0] enter_data
);

  localparam HART_W = `RBH_HART_W;
  localparam CTAG_W = `RBH_CTAG_W;
  localparam DWA_W = `RBH_DWA_W;
  localparam DW_W = `RBH_DW_IDX_W;
  localparam BE_W = `RBH_BE_W;
  localparam DATA_W = `RBH_DATA_W;

  `include "rbh_sel_hart.vh"

  reg open_reg;

  genvar h;

  // Reservation room
  wire [SMB_CNT_W:0] smb_claimed = {1'b0, smb_used} + {{SMB_CNT_W{1'b0}}, s1_valid} +
      {{SMB_CNT_W{1'b0}}, s2_valid};
  wire smb_room = smb_claimed < SMB_ENTRIES;

  // Port acceptance
  // Ready comes from flops only. A store promised a slot in the previous cycle
  // goes ahead of wake-ups and held-store retries, which close the port later
  // when they have to wait.
  wire [NUM_HARTS-1:0] port_take_vec = s_st_valid & s_st_ready;
  wire [NUM_HARTS-1:0] need_rsv = s_st_tx & tx_active & ~s_st_uc;
  wire [NUM_HARTS-1:0] port_direct;
  wire [   HART_W-1:0] skid_hart;
  wire                 skid_tx;
  wire                 skid_drop;
  wire                 skid_uc;
  wire                 skid_rsv;
  wire [   CTAG_W-1:0] skid_ctag;
  wire [    DWA_W-1:0] skid_dwa;
  wire [     BE_W-1:0] skid_be;
  wire [   DATA_W-1:0] skid_data;
  wire                 port_take = (|port_direct) || port_skid_valid;

  generate
    for (h = 0; h < NUM_HARTS; h = h + 1) begin : g_port
      assign s_st_ready[h] = rst_n && open_reg && !port_skid_valid && !port_hold[h];
    end
  endgenerate

  // Keep one of two stores accepted together
  // Hart 0 goes first unless only hart 1 has a load accepted now, so that a
  // store never enters after a load of its hart accepted in the same cycle.
  // The waiting store enters S0 in the next cycle, ahead of everything else.
  // Its transaction state is taken now, and its reservation is made when it
  // enters, so it may find none left (see the S2 clean-copy check).
  generate
    if (NUM_HARTS > 1) begin : g_port_skid
      localparam SKID_W = HART_W + 4 + CTAG_W + DWA_W + BE_W + DATA_W;

      wire both = port_take_vec[0] && port_take_vec[1];
      wire hart1_first = ld_accept[1] && !ld_accept[0];
      wire [HART_W-1:0] wait_hart = hart1_first ? {HART_W{1'b0}} : {{(HART_W - 1) {1'b0}}, 1'b1};
      wire wait_tx = sel_hart(s_st_tx & tx_active, wait_hart);
      wire wait_drop = sel_hart(
          s_st_tx & ((~tx_active & tx_aborted) | (tx_active & abort_point)), wait_hart
      );
      wire wait_uc = sel_hart(s_st_uc, wait_hart);
      wire wait_rsv = sel_hart(need_rsv, wait_hart);
      wire skid_rsv_flag;

      rbh_skid #(
          .WIDTH(SKID_W)
      ) u_skid (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (both),
          .load_data({
            wait_hart,
            wait_tx,
            wait_drop,
            wait_uc,
            wait_rsv,
            s_st_tag[wait_hart*CTAG_W+:CTAG_W],
            s_st_addr[wait_hart*`RBH_PA_W+DW_W+:DWA_W],
            s_st_be[wait_hart*BE_W+:BE_W],
            s_st_data[wait_hart*DATA_W+:DATA_W]
          }),
          .valid    (port_skid_valid),
          .data     ({
            skid_hart, skid_tx, skid_drop, skid_uc, skid_rsv_flag, skid_ctag, skid_dwa, skid_be, skid_data
          })
      );

      assign port_direct = both ? {hart1_first, !hart1_first} : port_take_vec;
      assign skid_rsv    = skid_rsv_flag && wb_rsv_ok;
    end else begin : g_no_port_skid
      // Load acceptances only order two stores of different harts
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_ld_accept = &{1'b0, ld_accept};
      /* verilator lint_on UNUSEDSIGNAL */
      assign port_direct     = port_take_vec;
      assign port_skid_valid = 1'b0;
      assign skid_hart       = {HART_W{1'b0}};
      assign skid_tx         = 1'b0;
      assign skid_drop       = 1'b0;
      assign skid_uc         = 1'b0;
      assign skid_rsv        = 1'b0;
      assign skid_ctag       = {CTAG_W{1'b0}};
      assign skid_dwa        = {DWA_W{1'b0}};
      assign skid_be         = {BE_W{1'b0}};
      assign skid_data       = {DATA_W{1'b0}};
    end
  endgenerate

  // Leave S0 empty for a waiting tag write
  // A copy-B tag write that has already waited a cycle gets the next free S1
  // slot. Wake-ups and retries stay out of S0 while it waits, and the port
  // closes for one cycle, so the write never has to take an accepted store's
  // lookup. A killed or uncacheable store in S1 makes no lookup and leaves
  // copy B to the write in that cycle, so it raises no bubble.
  wire tag_bubble = tag_wait && s1_lookup;

  // Wake-up acceptance
  // A wake-up and a held-store retry that both want a free S0 take turns, so
  // neither can be kept out for long by the other.
  reg retry_turn_reg;
  wire retry_want = hold_pick_valid;
  wire [HART_W-1:0] wk_hart = wk_acc[`RBH_ACC_HART];
  wire wk_tx_raw = wk_acc[`RBH_ACC_TX];
  wire wk_tx = wk_tx_raw && sel_hart(tx_active, wk_hart);
  wire wk_drop = wk_tx_raw && !sel_hart(tx_active, wk_hart) && sel_hart(tx_aborted, wk_hart);
  wire s0_free = !port_take && smb_room && !tag_bubble;
  assign wk_ready = rst_n && s0_free && (!wk_tx || wb_rsv_ok) && !(retry_want && retry_turn_reg);
  wire wake_take = wk_valid && wk_ready;
  wire wake_want = wk_valid && (!wk_tx || wb_rsv_ok);
  // The store flag is always set on this channel
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_wk_store = wk_acc[`RBH_ACC_STORE];
  /* verilator lint_on UNUSEDSIGNAL */

  // Held store retry
  assign retry_go = rst_n && retry_want && s0_free && !wake_take;

  // Pass the turn to the side that lost S0
  always @(posedge clk) begin
    if (!rst_n) begin
      retry_turn_reg <= 1'b0;
    end else if (wake_take && retry_want) begin
      retry_turn_reg <= 1'b1;
    end else if (retry_go && wake_want) begin
      retry_turn_reg <= 1'b0;
    end
  end

  // Select the port store, waiting or direct
  reg     [HART_W-1:0] port_hart;
  reg                  port_tx;
  reg                  port_drop;
  reg                  port_uc;
  reg                  port_rsv;
  reg     [CTAG_W-1:0] port_ctag;
  reg     [ DWA_W-1:0] port_dwa;
  reg     [  BE_W-1:0] port_be;
  reg     [DATA_W-1:0] port_data;
  integer              ph;

  always @(*) begin
    port_hart = skid_hart;
    port_tx   = skid_tx;
    port_drop = skid_drop;
    port_uc   = skid_uc;
    port_rsv  = skid_rsv;
    port_ctag = skid_ctag;
    port_dwa  = skid_dwa;
    port_be   = skid_be;
    port_data = skid_data;
    for (ph = 0; ph < NUM_HARTS; ph = ph + 1) begin
      port_hart = port_hart | ({HART_W{port_direct[ph]}} & ph[HART_W-1:0]);
      port_tx   = port_tx | (port_direct[ph] && s_st_tx[ph] && tx_active[ph]);
      port_drop = port_drop | (port_direct[ph] && s_st_tx[ph] && !tx_active[ph] && tx_aborted[ph]);
      port_uc   = port_uc | (port_direct[ph] && s_st_uc[ph]);
      port_rsv  = port_rsv | (port_direct[ph] && need_rsv[ph]);
      port_ctag = port_ctag | ({CTAG_W{port_direct[ph]}} & s_st_tag[ph*CTAG_W+:CTAG_W]);
      port_dwa  = port_dwa | ({DWA_W{port_direct[ph]}} & s_st_addr[ph*`RBH_PA_W+DW_W+:DWA_W]);
      port_be   = port_be | ({BE_W{port_direct[ph]}} & s_st_be[ph*BE_W+:BE_W]);
      port_data = port_data | ({DATA_W{port_direct[ph]}} & s_st_data[ph*DATA_W+:DATA_W]);
    end
  end

  // S0 selection
  reg              s0_valid;
  reg              s0_retry;
  reg              s0_wake;
  reg              s0_tx;
  reg              s0_drop;
  reg              s0_uc;
  reg              s0_rsv;
  reg [HART_W-1:0] s0_hart;
  reg [CTAG_W-1:0] s0_ctag;
  reg [ DWA_W-1:0] s0_dwa;
  reg [  BE_W-1:0] s0_be;
  reg [DATA_W-1:0] s0_data;

  always @(*) begin
    s0_valid = wake_take || retry_go || port_take;
    s0_retry = retry_go;
    s0_wake  = wake_take;
    if (port_take) begin
      s0_hart = port_hart;
      s0_tx   = port_tx;
      s0_drop = port_drop;
      s0_uc   = port_uc;
      s0_rsv  = port_rsv;
      s0_ctag = port_ctag;
      s0_dwa  = port_dwa;
      s0_be   = port_be;
      s0_data = port_data;
    end else if (wake_take) begin
      s0_hart = wk_hart;
      s0_tx   = wk_tx;
      s0_drop = wk_drop;
      s0_uc   = 1'b0;
      s0_rsv  = wk_tx;
      s0_ctag = wk_acc[`RBH_ACC_TAG];
      s0_dwa  = {wk_line, wk_acc[`RBH_ACC_DW]};
      s0_be   = wk_acc[`RBH_ACC_BE];
      s0_data = wk_acc[`RBH_ACC_DATA];
    end else begin
      s0_hart = hold_pick_hart;
      s0_tx   = hold_pick_tx;
      s0_drop = 1'b0;
      s0_uc   = 1'b0;
      s0_rsv  = hold_pick_tx;
      s0_ctag = hold_pick_ctag;
      s0_dwa  = hold_pick_dwa;
      s0_be   = hold_pick_be;
      s0_data = hold_pick_data;
    end
  end

  wire s0_kill = s0_drop || (s0_tx && sel_hart(abort_point, s0_hart));

  // Ask for a reservation from the three sources directly
  // The sources take S0 one at a time. The wake-up and retry grants are
  // formed again here without the reset term, because the grants themselves
  // drive the wide S0 mux and sit behind its buffer tree. The write-back
  // buffer ignores requests in reset.
  wire rsv_wake_grant = wk_valid && s0_free && (!wk_tx || wb_rsv_ok) &&
      !(retry_want && retry_turn_reg);
  wire rsv_wake = rsv_wake_grant && wk_tx;
  wire rsv_retry = retry_want && hold_pick_tx && s0_free && !rsv_wake_grant;
  assign wb_rsv_req = (port_take && port_rsv) || rsv_wake || rsv_retry;

  // Decide whether the port opens next cycle
  // Only flops of this pipe, wb_rsv_ok and wb_rsv_room feed the decision,
  // because the S2 outcome and the port and wake-up inputs settle late in the
  // cycle. Every store in S1 and S2 and the one that S0 may take now is
  // counted as a merge-buffer fill and, if it came from the port, as a hold
  // push. No store is counted as leaving the held-store buffer.
  wire port_may = open_reg || port_skid_valid;
  wire [SMB_CNT_W:0] smb_claim_next = {1'b0, smb_used} + {{SMB_CNT_W{1'b0}}, s2_valid} +
      {{SMB_CNT_W{1'b0}}, s1_valid} + {{SMB_CNT_W{1'b0}}, 1'b1};
  wire [HOLD_CNT_W+1:0] hold_claim_next = {2'b0, hold_count} +
      {{(HOLD_CNT_W + 1) {1'b0}}, s2_port} + {{(HOLD_CNT_W + 1) {1'b0}}, s1_port} +
      {{(HOLD_CNT_W + 1) {1'b0}}, port_may};

  // Two harts can both be accepted, so they keep room for one more store.
  localparam EXTRA = (NUM_HARTS > 1) ? 1 : 0;

  // A wake-up refused in the previous cycle, a held store ready to retry and a
  // waiting tag write close the port only while it may still take a store,
  // so that a closed port is not kept closed for a request that has already
  // entered.
  reg  wake_wait_reg;
  wire open_next = (smb_claim_next < SMB_ENTRIES - EXTRA) &&
      (hold_claim_next < HOLD_ENTRIES - EXTRA) && wb_rsv_room &&
      !(port_may && (wake_wait_reg || retry_want || tag_bubble));

  // Register a refused wake-up
  always @(posedge clk) begin
    if (!rst_n) begin
      wake_wait_reg <= 1'b0;
    end else begin
      wake_wait_reg <= wk_valid && !wake_take;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b1;
    end else begin
      open_reg <= open_next;
    end
  end

  // Transactional stores entering now
  // A transactional wake-up counts while it is presented, taken or not, so
  // that the late S0 choice stays off st_tx_busy.
  generate
    for (h = 0; h < NUM_HARTS; h = h + 1) begin : g_accept
      assign accept_tx[h] = (port_take_vec[h] && s_st_tx[h]) ||
          (port_skid_valid && skid_tx && (skid_hart == h)) ||
          (wk_valid && wk_tx_raw && (wk_hart == h));
    end
  endgenerate

  assign enter_valid = s0_valid;
  assign enter_retry = s0_retry;
  assign enter_wake = s0_wake;
  assign enter_tx = s0_tx;
  assign enter_kill = s0_kill;
  assign enter_uc = s0_uc;
  assign enter_rsv = s0_rsv;
  assign enter_hart = s0_hart;
  assign enter_ctag = s0_ctag;
  assign enter_dwa = s0_dwa;
  assign enter_be = s0_be;
  assign enter_data = s0_data;

endmodule
