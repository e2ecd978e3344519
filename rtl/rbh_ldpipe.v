// Load pipeline
`include "rbh_defs.vh"

module rbh_ldpipe #(
    parameter NUM_HARTS = 1,
    parameter SETS      = `RBH_SETS_DEF,
    parameter WAYS      = `RBH_WAYS_DEF,
    parameter MSHRS     = `RBH_MSHRS_DEF,
    parameter HOLD_W    = 4,
    parameter SET_W     = $clog2(SETS),
    parameter WAY_W     = $clog2(WAYS),
    parameter TAG_W     = `RBH_LINE_W - SET_W,
    parameter MSHR_W    = $clog2(MSHRS)
) (
    input wire clk,
    input wire rst_n,

    // core load channel, per hart
    input  wire [            NUM_HARTS-1:0] s_ld_valid,
    output wire [            NUM_HARTS-1:0] s_ld_ready,
    input  wire [  NUM_HARTS*`RBH_PA_W-1:0] s_ld_addr,
    input  wire [  NUM_HARTS*`RBH_BE_W-1:0] s_ld_be,
    input  wire [NUM_HARTS*`RBH_CTAG_W-1:0] s_ld_tag,
    input  wire [            NUM_HARTS-1:0] s_ld_tx,
    input  wire [            NUM_HARTS-1:0] s_ld_uc,

    // core load response, per hart
    output wire [            NUM_HARTS-1:0] m_ldr_valid,
    output wire [NUM_HARTS*`RBH_CTAG_W-1:0] m_ldr_tag,
    output wire [NUM_HARTS*`RBH_DATA_W-1:0] m_ldr_data,
    output wire [            NUM_HARTS-1:0] m_ldr_err,

    // transaction state
    input wire [NUM_HARTS-1:0] tx_active,
    input wire [NUM_HARTS-1:0] tx_aborted,
    input wire [NUM_HARTS-1:0] port_hold,
    input wire [NUM_HARTS-1:0] abort_point,

    // abort detections (comb, registered in rbh_txctl)
    output wire [  NUM_HARTS-1:0] uc_det,
    output wire [`RBH_LINE_W-1:0] uc_line,
    output wire [  NUM_HARTS-1:0] xhart_det,
    output wire [`RBH_LINE_W-1:0] xhart_line,

    // tag copy A
    output wire                  ld_tag_req,
    output wire                  ld_tag_fresh,
    output wire                  ld_tag_woken,
    output wire [     SET_W-1:0] ld_tag_set,
    output wire [ NUM_HARTS-1:0] ld_tag_hart_oh,
    output wire [`RBH_DWA_W-1:0] ld_tag_dwa,
    input  wire                  ld_tag_gnt,
    input  wire [WAYS*TAG_W-1:0] ld_tag_rdata,

    // data bank
    output wire                        ld_bank_req,
    output wire [           SET_W-1:0] ld_bank_set,
    output wire [   `RBH_DW_IDX_W-1:0] ld_bank_idx,
    input  wire                        ld_bank_gnt,
    input  wire [WAYS*`RBH_DATA_W-1:0] ld_bank_rdata,

    // line state read and R-bit update
    output wire [         SET_W-1:0] ld_st_set,
    input  wire [          WAYS-1:0] ld_st_valid,
    input  wire [NUM_HARTS*WAYS-1:0] ld_st_w,
    output wire                      ld_upd_valid,
    output wire [         SET_W-1:0] ld_upd_set,
    output wire [         WAY_W-1:0] ld_upd_way,
    output wire [     NUM_HARTS-1:0] ld_upd_rset,

    // L2 check against older same-hart stores (comb)
    output wire                   ldchk_valid,
    output wire                   ldchk_fresh,
    output wire                   ldchk_late,
    output wire [`RBH_HART_W-1:0] ldchk_hart,
    output wire [ `RBH_DWA_W-1:0] ldchk_dwa,
    output wire [  `RBH_BE_W-1:0] ldchk_be,
    output wire [     HOLD_W-1:0] ldchk_hold,
    output wire                   ldchk_same_dw,
    input  wire                   ldchk_hit,

    // doubleword address of the store in S1, compared with the load in L1
    input wire [`RBH_DWA_W-1:0] stchk_dwa,

    // held-store slots: present, next to be written, and freed last cycle
    input wire [HOLD_W-1:0] hold_live,
    input wire [HOLD_W-1:0] hold_push,
    input wire [HOLD_W-1:0] hold_pop,

    // store-merge-buffer forwarding, address in L1 and lookup in L2 (comb)
    output wire                     fwd_valid,
    output wire [        SET_W-1:0] fwd_set,
    output wire [`RBH_DW_IDX_W-1:0] fwd_dw,
    output wire [         WAYS-1:0] fwd_way_oh,
    input  wire [    `RBH_BE_W-1:0] fwd_mask,
    input  wire [  `RBH_DATA_W-1:0] fwd_data,

    // L2 hit broadcast
    output wire                   l2_hit_valid,
    output wire [      SET_W-1:0] l2_hit_set,
    output wire [      WAY_W-1:0] l2_hit_way,
    output wire [`RBH_LINE_W-1:0] l2_hit_line,
    output wire                   l2_hit_tx,
    output wire [`RBH_HART_W-1:0] l2_hit_hart,

    // L2 miss or MSHR match, park request (comb ack)
    output wire                   ldm_valid,
    output wire                   ldm_miss,
    output wire [`RBH_LINE_W-1:0] ldm_line,
    output wire [ `RBH_ACC_W-1:0] ldm_acc,
    input  wire                   ldm_match,
    input  wire                   ldm_park,

    // MSHR wake-up, always accepted
    input wire                   wk_valid,
    input wire [`RBH_LINE_W-1:0] wk_line,
    input wire [ `RBH_ACC_W-1:0] wk_acc,
    input wire [     MSHR_W-1:0] wk_id,
    input wire [            2:0] wk_slot,

    // wake-up outcome, registered in L3
    output wire                      wkf_valid,
    output wire [        MSHR_W-1:0] wkf_id,
    output wire [               2:0] wkf_slot,
    output wire                      wkf_ok,
    output wire [`RBH_WKF_WHY_W-1:0] wkf_why,

    // older same-hart loads still to read, probed by a store in S2 (comb)
    input  wire                   stblk_valid,
    input  wire [`RBH_HART_W-1:0] stblk_hart,
    input  wire [ `RBH_DWA_W-1:0] stblk_dwa,
    input  wire [  `RBH_BE_W-1:0] stblk_be,
    input  wire [     HOLD_W-1:0] stblk_slot,
    input  wire                   stblk_direct,
    output wire                   stblk_hit
);

  localparam PA_W = `RBH_PA_W;
  localparam DWA_W = `RBH_DWA_W;
  localparam LINE_W = `RBH_LINE_W;
  localparam DW_W = `RBH_DW_IDX_W;
  localparam BE_W = `RBH_BE_W;
  localparam DATA_W = `RBH_DATA_W;
  localparam CTAG_W = `RBH_CTAG_W;
  localparam HART_W = `RBH_HART_W;
  localparam SLOT_W = 3;
  localparam DWA_LSB = PA_W - DWA_W;
  localparam REPLAY_DEPTH = 4;
  localparam REPLAY_COUNT_W = $clog2(REPLAY_DEPTH + 1);
  localparam REPLAY_W = CTAG_W + DWA_W + BE_W;
  localparam ACC_W = `RBH_ACC_W;
  localparam [REPLAY_COUNT_W-1:0] REPLAY_FULL = REPLAY_DEPTH;

  function [NUM_HARTS-1:0] hart_onehot;
    input [HART_W-1:0] hart;
    integer h;
    begin
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        hart_onehot[h] = (hart == h[HART_W-1:0]);
      end
    end
  endfunction

  function [HART_W-1:0] hart_number;
    input [NUM_HARTS-1:0] onehot;
    integer h;
    begin
      hart_number = {HART_W{1'b0}};
      for (h = 1; h < NUM_HARTS; h = h + 1) begin
        if (onehot[h]) begin
          hart_number = h[HART_W-1:0];
        end
      end
    end
  endfunction

  // Hold each stage
  reg l1_valid_reg;
  reg l1_woken_reg;
  reg l1_fresh_reg;
  reg [HOLD_W-1:0] l1_hold_reg;
  reg l1_discard_reg;
  reg [NUM_HARTS-1:0] l1_hart_oh_reg;
  reg l1_tx_reg;
  reg l1_uc_reg;
  reg [CTAG_W-1:0] l1_core_tag_reg;
  reg [DWA_W-1:0] l1_dwa_reg;
  reg [BE_W-1:0] l1_be_reg;
  reg [MSHR_W-1:0] l1_mshr_id_reg;
  reg [SLOT_W-1:0] l1_slot_reg;

  reg l2_valid_reg;
  reg l2_woken_reg;
  reg l2_fresh_reg;
  reg [HOLD_W-1:0] l2_hold_reg;
  reg l2_discard_reg;
  reg l2_retry_reg;
  reg [NUM_HARTS-1:0] l2_hart_oh_reg;
  reg l2_tx_reg;
  reg l2_uc_reg;
  reg [CTAG_W-1:0] l2_core_tag_reg;
  reg [DWA_W-1:0] l2_dwa_reg;
  reg [BE_W-1:0] l2_be_reg;
  reg [MSHR_W-1:0] l2_mshr_id_reg;
  reg [SLOT_W-1:0] l2_slot_reg;

  reg l3_respond_reg;
  reg l3_woken_reg;
  reg l3_ok_reg;
  reg [`RBH_WKF_WHY_W-1:0] l3_why_reg;
  reg [NUM_HARTS-1:0] l3_hart_oh_reg;
  reg l3_tx_reg;
  reg l3_err_reg;
  reg [CTAG_W-1:0] l3_core_tag_reg;
  reg [DATA_W-1:0] l3_data_reg;
  reg [MSHR_W-1:0] l3_mshr_id_reg;
  reg [SLOT_W-1:0] l3_slot_reg;

  reg l1_late_reg;
  reg l2_late_reg;
  reg l2_same_dw_reg;

  reg open_reg;
  reg skid_valid_reg;
  reg [LINE_W-1:0] skid_line_reg;
  reg [ACC_W-1:0] skid_acc_reg;
  reg [MSHR_W-1:0] skid_id_reg;
  reg [SLOT_W-1:0] skid_slot_reg;

  // Match a store in S2 against older loads still to read
  // A replayed load in L1 or L2 is older than any store first seen in S2 now,
  // and older than a store retried from a hold slot missing from its mask.
  // A port load that waited in the skid register and reaches L2 together
  // with a store that did not wait was accepted a cycle before that store.
  wire [NUM_HARTS-1:0] stblk_hart_oh = hart_onehot(stblk_hart);
  wire l2_older_port = ~l2_fresh_reg | (l2_late_reg & stblk_direct);
  wire l1_blocks = stblk_valid && l1_valid_reg && !l1_woken_reg && !l1_fresh_reg &&
      !l1_discard_reg && |(l1_hart_oh_reg & stblk_hart_oh) && (l1_dwa_reg == stblk_dwa) &&
      |(l1_be_reg & stblk_be) && !(|(l1_hold_reg & stblk_slot));
  wire l2_blocks = stblk_valid && l2_valid_reg && !l2_woken_reg && l2_older_port &&
      !l2_discard_reg && |(l2_hart_oh_reg & stblk_hart_oh) && (l2_dwa_reg == stblk_dwa) &&
      |(l2_be_reg & stblk_be) && !(|(l2_hold_reg & stblk_slot));
  wire queue_blocks;

  assign stblk_hit = l1_blocks | l2_blocks | queue_blocks;

  // Queue loads that must replay
  wire                      queue_push;
  wire                      queue_head_valid;
  wire                      queue_head_live;
  wire [     NUM_HARTS-1:0] queue_head_hart_oh;
  wire                      queue_head_tx;
  wire [      REPLAY_W-1:0] queue_head_data;
  wire [        HOLD_W-1:0] queue_head_hold;
  wire [        HOLD_W-1:0] queue_push_hold;
  wire [REPLAY_COUNT_W-1:0] queue_free;
  wire                      replay_pop;
  wire                      replay_take;

  rbh_ld_replayq #(
      .NUM_HARTS(NUM_HARTS),
      .DEPTH    (REPLAY_DEPTH),
      .DATA_W   (REPLAY_W),
      .KEY_W    (DWA_W + BE_W),
      .HOLD_W   (HOLD_W)
  ) u_replayq (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (queue_push),
      .push_hart_oh (l2_hart_oh_reg),
      .push_tx      (l2_tx_reg),
      .push_data    ({l2_core_tag_reg, l2_dwa_reg, l2_be_reg}),
      .push_hold    (queue_push_hold),
      .pop          (replay_pop),
      .head_valid   (queue_head_valid),
      .head_live    (queue_head_live),
      .head_hart_oh (queue_head_hart_oh),
      .head_tx      (queue_head_tx),
      .head_data    (queue_head_data),
      .head_hold    (queue_head_hold),
      .abort_point  (abort_point),
      .hold_clear   (hold_pop),
      .free_count   (queue_free),
      .probe_valid  (stblk_valid),
      .probe_hart_oh(stblk_hart_oh),
      .probe_key    ({stblk_dwa, stblk_be}),
      .probe_slot   (stblk_slot),
      .probe_hit    (queue_blocks)
  );

  // Admit port loads
  // Ready comes from flops only. A port load goes ahead of wake-ups and
  // replays. A wake-up that meets it waits in the wake-up skid register, and
  // the port stays closed until that register and the replay queue are empty,
  // so the queue always has room for every load in L0 to L2 and in the port
  // skid register.
  wire [NUM_HARTS-1:0] port_accept = s_ld_valid & s_ld_ready;
  wire [NUM_HARTS-1:0] port_direct;
  wire                 port_skid_valid;
  wire [NUM_HARTS-1:0] skid_hart_oh;
  wire [   CTAG_W-1:0] skid_core_tag;
  wire [    DWA_W-1:0] skid_dwa;
  wire [     BE_W-1:0] skid_be;
  wire                 skid_tx;
  wire                 skid_uc;
  wire                 skid_discard;
  wire                 port_take = (|port_direct) | port_skid_valid;

  genvar h;
  generate
    for (h = 0; h < NUM_HARTS; h = h + 1) begin : g_ready
      assign s_ld_ready[h] = rst_n & open_reg & ~port_skid_valid & ~port_hold[h];
    end
  endgenerate

  // Hold hart 1 for a cycle when both harts are accepted
  // Hart 1's load enters L0 in the next cycle, ahead of everything else, and
  // both readies stay low meanwhile. The transaction state is taken now,
  // because the load belongs to the state of its acceptance cycle.
  generate
    if (NUM_HARTS > 1) begin : g_port_skid
      localparam SKID_W = CTAG_W + DWA_W + BE_W + 3;

      wire both = port_accept[0] & port_accept[1];
      wire tx_now = s_ld_tx[1] & (tx_active[1] | tx_aborted[1]);

      rbh_skid #(
          .WIDTH(SKID_W)
      ) u_skid (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (both),
          .load_data({
            s_ld_tag[CTAG_W+:CTAG_W],
            s_ld_addr[PA_W+DWA_LSB+:DWA_W],
            s_ld_be[BE_W+:BE_W],
            tx_now,
            s_ld_uc[1],
            tx_now & (tx_aborted[1] | abort_point[1])
          }),
          .valid    (port_skid_valid),
          .data     ({skid_core_tag, skid_dwa, skid_be, skid_tx, skid_uc, skid_discard})
      );

      assign port_direct  = {port_accept[1] & ~port_accept[0], port_accept[0]};
      assign skid_hart_oh = {port_skid_valid, 1'b0};
    end else begin : g_no_port_skid
      assign port_direct     = port_accept;
      assign port_skid_valid = 1'b0;
      assign skid_hart_oh    = {NUM_HARTS{1'b0}};
      assign skid_core_tag   = {CTAG_W{1'b0}};
      assign skid_dwa        = {DWA_W{1'b0}};
      assign skid_be         = {BE_W{1'b0}};
      assign skid_tx         = 1'b0;
      assign skid_uc         = 1'b0;
      assign skid_discard    = 1'b0;
    end
  endgenerate

  // Pick the L0 source
  wire              spare_valid;
  wire [LINE_W-1:0] spare_line;
  wire [ ACC_W-1:0] spare_acc;
  wire [MSHR_W-1:0] spare_id;
  wire [SLOT_W-1:0] spare_slot;
  wire              wake_valid = skid_valid_reg | wk_valid;
  wire [LINE_W-1:0] wake_line = skid_valid_reg ? skid_line_reg : wk_line;
  wire [ ACC_W-1:0] wake_acc = skid_valid_reg ? skid_acc_reg : wk_acc;
  wire [MSHR_W-1:0] wake_id = skid_valid_reg ? skid_id_reg : wk_id;
  wire [SLOT_W-1:0] wake_slot = skid_valid_reg ? skid_slot_reg : wk_slot;
  wire              wake_go = ~port_take & wake_valid;

  assign replay_pop  = ~port_take & ~wake_go & queue_head_valid;
  assign replay_take = replay_pop & queue_head_live;

  // Queue waiting wake-ups, oldest at the head
  // The port can take L0 in two cycles running (a port load, then the port
  // skid register), so a second wake-up can arrive while the first waits.
  wire head_keep = skid_valid_reg & ~wake_go;
  wire head_from_spare = skid_valid_reg & wake_go & spare_valid;
  wire wake_direct = wake_go & ~skid_valid_reg;
  wire head_from_wk = wk_valid & ~wake_direct & ~head_keep & ~head_from_spare;
  wire skid_next = head_keep | head_from_spare | head_from_wk;
  wire spare_from_wk = wk_valid & ~wake_direct & ~head_from_wk;
  wire spare_next = (head_keep & spare_valid) | spare_from_wk;

  generate
    if (NUM_HARTS > 1) begin : g_wake_spare
      reg              valid_reg;
      reg [LINE_W-1:0] line_reg;
      reg [ ACC_W-1:0] acc_reg;
      reg [MSHR_W-1:0] id_reg;
      reg [SLOT_W-1:0] slot_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= spare_next;
        end
      end

      always @(posedge clk) begin
        if (spare_from_wk) begin
          line_reg <= wk_line;
          acc_reg  <= wk_acc;
          id_reg   <= wk_id;
          slot_reg <= wk_slot;
        end
      end

      assign spare_valid = valid_reg;
      assign spare_line  = line_reg;
      assign spare_acc   = acc_reg;
      assign spare_id    = id_reg;
      assign spare_slot  = slot_reg;
    end else begin : g_no_wake_spare
      // Drop the spare entry, the port never takes L0 twice in a row
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_spare = &{1'b0, spare_from_wk, spare_next};
      /* verilator lint_on UNUSEDSIGNAL */
      assign spare_valid = 1'b0;
      assign spare_line  = {LINE_W{1'b0}};
      assign spare_acc   = {ACC_W{1'b0}};
      assign spare_id    = {MSHR_W{1'b0}};
      assign spare_slot  = {SLOT_W{1'b0}};
    end
  endgenerate

  // Open the port when nothing else waits for L0
  wire [REPLAY_COUNT_W-1:0] queue_used = REPLAY_FULL - queue_free;
  wire [REPLAY_COUNT_W-1:0] queue_used_next = queue_used
      + {{(REPLAY_COUNT_W - 1) {1'b0}}, queue_push}
      - {{(REPLAY_COUNT_W - 1) {1'b0}}, replay_pop};
  wire open_next = ~skid_next & ~spare_next & (queue_used_next == {REPLAY_COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg       <= 1'b1;
      skid_valid_reg <= 1'b0;
    end else begin
      open_reg       <= open_next;
      skid_valid_reg <= skid_next;
    end
  end

  // Capture a wake-up that has to wait
  always @(posedge clk) begin
    if (head_from_spare) begin
      skid_line_reg <= spare_line;
      skid_acc_reg  <= spare_acc;
      skid_id_reg   <= spare_id;
      skid_slot_reg <= spare_slot;
    end else if (head_from_wk) begin
      skid_line_reg <= wk_line;
      skid_acc_reg  <= wk_acc;
      skid_id_reg   <= wk_id;
      skid_slot_reg <= wk_slot;
    end
  end

  // Select the port load, held or direct
  reg     [ DWA_W-1:0] port_dwa;
  reg     [  BE_W-1:0] port_be;
  reg     [CTAG_W-1:0] port_core_tag;
  reg                  port_tx;
  reg                  port_uc;
  integer              port_index;

  always @* begin
    port_dwa      = skid_dwa;
    port_be       = skid_be;
    port_core_tag = skid_core_tag;
    port_tx       = skid_tx;
    port_uc       = skid_uc;
    for (port_index = 0; port_index < NUM_HARTS; port_index = port_index + 1) begin
      port_dwa = port_dwa
                | ({DWA_W{port_direct[port_index]}} & s_ld_addr[port_index*PA_W+DWA_LSB+:DWA_W]);
      port_be = port_be | ({BE_W{port_direct[port_index]}} & s_ld_be[port_index*BE_W+:BE_W]);
      port_core_tag = port_core_tag
                | ({CTAG_W{port_direct[port_index]}} & s_ld_tag[port_index*CTAG_W+:CTAG_W]);
      port_tx = port_tx | (port_direct[port_index] & s_ld_tx[port_index] &
                (tx_active[port_index] | tx_aborted[port_index]));
      port_uc = port_uc | (port_direct[port_index] & s_ld_uc[port_index]);
    end
  end

  // Drop the unused wake-up fields
  // Wake-ups of this pipe carry loads only, so the store flag and data are
  // never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire wake_unused = &{1'b0, wake_acc[`RBH_ACC_STORE], wake_acc[`RBH_ACC_DATA]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Merge the three L0 sources
  // A transactional load of an idle hart is performed as a plain load, so
  // its tx flag is cleared here.
  wire wake_hart = wake_acc[`RBH_ACC_HART];
  wire l0_valid = wake_go | replay_take | port_take;
  wire [NUM_HARTS-1:0] l0_hart_oh;
  wire l0_tx;
  wire l0_uc;
  wire [CTAG_W-1:0] l0_core_tag;
  wire [DWA_W-1:0] l0_dwa;
  wire [BE_W-1:0] l0_be;
  wire l0_discard;

  assign l0_hart_oh = port_take ? (port_direct | skid_hart_oh) : wake_go ? hart_onehot(
      wake_hart
  ) : queue_head_hart_oh;
  assign l0_tx = port_take ? port_tx : wake_go ? wake_acc[`RBH_ACC_TX] : queue_head_tx;
  assign l0_uc = port_take & port_uc;
  assign l0_core_tag = port_take ? port_core_tag : wake_go ? wake_acc[`RBH_ACC_TAG]
      : queue_head_data[REPLAY_W-1-:CTAG_W];
  assign l0_dwa = port_take ? port_dwa : wake_go ? {wake_line, wake_acc[`RBH_ACC_DW]}
      : queue_head_data[BE_W+:DWA_W];
  assign l0_be = port_take ? port_be : wake_go ? wake_acc[`RBH_ACC_BE] : queue_head_data[BE_W-1:0];
  assign l0_discard = (l0_tx & (|(l0_hart_oh & (tx_aborted | abort_point)))) | skid_discard;

  // Carry the mask of older held stores, fresh loads have none yet
  wire [HOLD_W-1:0] l0_hold = replay_take ? queue_head_hold : {HOLD_W{1'b0}};

  // Register L0 into L1
  always @(posedge clk) begin
    if (!rst_n) begin
      l1_valid_reg <= 1'b0;
      l1_woken_reg <= 1'b0;
      l1_fresh_reg <= 1'b0;
      l1_late_reg  <= 1'b0;
      l1_hold_reg  <= {HOLD_W{1'b0}};
    end else begin
      l1_valid_reg <= l0_valid;
      l1_woken_reg <= wake_go;
      l1_fresh_reg <= port_take;
      l1_late_reg  <= port_skid_valid;
      l1_hold_reg  <= l0_hold & ~hold_pop;
    end
  end

  always @(posedge clk) begin
    l1_discard_reg  <= l0_discard;
    l1_hart_oh_reg  <= l0_hart_oh;
    l1_tx_reg       <= l0_tx;
    l1_uc_reg       <= l0_uc;
    l1_core_tag_reg <= l0_core_tag;
    l1_dwa_reg      <= l0_dwa;
    l1_be_reg       <= l0_be;
    l1_mshr_id_reg  <= wake_id;
    l1_slot_reg     <= wake_slot;
  end

  // Request the arrays
  wire [LINE_W-1:0] l1_line = l1_dwa_reg[DWA_W-1:DW_W];
  wire l1_access = l1_valid_reg & ~l1_uc_reg & ~l1_discard_reg;
  wire l1_abort = l1_tx_reg & (|(l1_hart_oh_reg & abort_point));
  wire l1_uc_abort = l1_valid_reg & l1_uc_reg & l1_tx_reg & ~l1_discard_reg & ~l1_abort;
  wire l1_retry = ~ld_tag_gnt | ~ld_bank_gnt;

  assign ld_tag_req     = l1_access;
  assign ld_tag_set     = l1_line[SET_W-1:0];
  assign ld_tag_hart_oh = l1_hart_oh_reg;
  assign ld_tag_dwa     = l1_dwa_reg;
  assign ld_bank_req    = l1_access;
  assign ld_bank_set    = l1_line[SET_W-1:0];
  assign ld_bank_idx    = l1_dwa_reg[DW_W-1:0];

  // Mark the lookups that a victim tag read may wait for
  assign ld_tag_fresh   = l1_access & l1_fresh_reg;
  assign ld_tag_woken   = l1_access & l1_woken_reg;

  // Report an uncacheable access inside a transaction
  assign uc_det         = {NUM_HARTS{l1_uc_abort}} & l1_hart_oh_reg;
  assign uc_line        = l1_line;

  // Register L1 into L2
  always @(posedge clk) begin
    if (!rst_n) begin
      l2_valid_reg <= 1'b0;
      l2_woken_reg <= 1'b0;
      l2_fresh_reg <= 1'b0;
      l2_late_reg  <= 1'b0;
      l2_hold_reg  <= {HOLD_W{1'b0}};
    end else begin
      l2_valid_reg <= l1_valid_reg;
      l2_woken_reg <= l1_woken_reg;
      l2_fresh_reg <= l1_fresh_reg;
      l2_late_reg  <= l1_late_reg;
      l2_hold_reg  <= l1_hold_reg & ~hold_pop;
    end
  end

  always @(posedge clk) begin
    l2_discard_reg  <= l1_discard_reg | l1_abort | (l1_uc_reg & l1_tx_reg);
    l2_retry_reg    <= l1_retry;
    l2_hart_oh_reg  <= l1_hart_oh_reg;
    l2_tx_reg       <= l1_tx_reg;
    l2_uc_reg       <= l1_uc_reg;
    l2_core_tag_reg <= l1_core_tag_reg;
    l2_dwa_reg      <= l1_dwa_reg;
    l2_same_dw_reg  <= l1_dwa_reg == stchk_dwa;
    l2_be_reg       <= l1_be_reg;
    l2_mshr_id_reg  <= l1_mshr_id_reg;
    l2_slot_reg     <= l1_slot_reg;
  end

  // Compare tags
  wire [LINE_W-1:0] l2_line = l2_dwa_reg[DWA_W-1:DW_W];
  wire [ TAG_W-1:0] l2_tag = l2_line[LINE_W-1:SET_W];
  wire [  WAYS-1:0] tag_equal;
  wire [  WAYS-1:0] hit_way;

  genvar w;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_way
      assign tag_equal[w] = (ld_tag_rdata[w*TAG_W+:TAG_W] == l2_tag);
    end
  endgenerate

  assign ld_st_set = l2_line[SET_W-1:0];
  assign hit_way   = tag_equal & ld_st_valid;

  // Collect W bits of the other hart
  reg     [WAYS-1:0] other_w;
  integer            hart_index;

  always @* begin
    other_w = {WAYS{1'b0}};
    for (hart_index = 0; hart_index < NUM_HARTS; hart_index = hart_index + 1) begin
      other_w = other_w | ({WAYS{~l2_hart_oh_reg[hart_index]}} & ld_st_w[hart_index*WAYS+:WAYS]);
    end
  end

  // Encode the hit way
  reg     [WAY_W-1:0] hit_index;
  integer             way_index;

  always @* begin
    hit_index = {WAY_W{1'b0}};
    for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
      hit_index = hit_index | ({WAY_W{hit_way[way_index]}} & way_index[WAY_W-1:0]);
    end
  end

  // Decide the L2 outcome
  // A load that lost a port in L1 has no tag data, so it skips the MSHRs
  // and replays. A woken load dropped by an abort still reports ok, which
  // frees its MSHR slot.
  wire l2_abort = l2_tx_reg & (|(l2_hart_oh_reg & abort_point));
  wire l2_live = l2_valid_reg & ~l2_discard_reg & ~l2_abort;
  wire l2_look = l2_live & ~l2_uc_reg & ~l2_retry_reg;
  wire l2_go = l2_look & ~(ldchk_valid & ldchk_hit);
  wire l2_hit = l2_go & (|hit_way);
  wire l2_xhart = l2_hit & (|(hit_way & other_w));
  wire l2_parked = ldm_valid & ldm_park;
  wire l2_served = l2_hit & ~l2_xhart & (l2_woken_reg | ~(ldm_match | ldm_park));
  wire l2_error = l2_live & l2_uc_reg;
  wire l2_respond = l2_served | l2_error;
  wire l2_woken_ok = l2_served | ~l2_live;

  // Name why a woken load failed
  // A load that lost a port has no tag data, so only a looked-up miss counts
  // as an absent line.
  wire [`RBH_WKF_WHY_W-1:0] l2_why = (l2_look & ~(|hit_way)) ? `RBH_WKF_ABSENT : `RBH_WKF_RETRY;

  assign queue_push = l2_live & ~l2_woken_reg & ~l2_respond & ~l2_parked;

  // Check older stores of the hart in S2 and the held-store buffer
  // Woken loads skip the check, because every older store to their line sits
  // in an earlier slot of their MSHR entry or has performed. Every held store
  // is older than a fresh load, so its mask is taken here.
  assign ldchk_valid = l2_look & ~l2_woken_reg;
  assign ldchk_fresh = l2_fresh_reg;
  assign ldchk_late = l2_late_reg;
  assign ldchk_hart = hart_number(l2_hart_oh_reg);
  assign ldchk_dwa = l2_dwa_reg;
  assign ldchk_be = l2_be_reg;
  assign ldchk_hold = l2_fresh_reg ? hold_live : l2_hold_reg;
  assign ldchk_same_dw = l2_same_dw_reg;

  // Add the slot a store in S2 would take to a replaying fresh load
  // The push and the frees reach this pipe a cycle late. A slot that is not
  // written, or is freed, is cleared in the next cycle, before any store can
  // use it again.
  assign queue_push_hold = ((l2_fresh_reg ? hold_live : l2_hold_reg) & ~hold_pop) |
      ({HOLD_W{l2_fresh_reg & ~(l2_late_reg & stblk_direct)}} & hold_push);

  // Present to the MSHRs
  assign ldm_valid = l2_go & ~l2_woken_reg;
  assign ldm_miss = ~(|hit_way);
  assign ldm_line = l2_line;
  assign ldm_acc[`RBH_ACC_STORE] = 1'b0;
  assign ldm_acc[`RBH_ACC_HART] = hart_number(l2_hart_oh_reg);
  assign ldm_acc[`RBH_ACC_TAG] = l2_core_tag_reg;
  assign ldm_acc[`RBH_ACC_TX] = l2_tx_reg;
  assign ldm_acc[`RBH_ACC_DW] = l2_dwa_reg[DW_W-1:0];
  assign ldm_acc[`RBH_ACC_BE] = l2_be_reg;
  assign ldm_acc[`RBH_ACC_DATA] = {DATA_W{1'b0}};

  // Request forwarding and touch the line
  assign fwd_valid = l2_look;
  assign fwd_set = l1_line[SET_W-1:0];
  assign fwd_dw = l1_dwa_reg[DW_W-1:0];
  assign fwd_way_oh = hit_way;

  assign ld_upd_valid = l2_served;
  assign ld_upd_set = l2_line[SET_W-1:0];
  assign ld_upd_way = hit_index;
  assign ld_upd_rset = {NUM_HARTS{l2_tx_reg}} & l2_hart_oh_reg & tx_active;

  assign l2_hit_valid = l2_look & (|hit_way);
  assign l2_hit_set = l2_line[SET_W-1:0];
  assign l2_hit_way = hit_index;
  assign l2_hit_line = l2_line;
  assign l2_hit_tx = l2_tx_reg;
  assign l2_hit_hart = hart_number(l2_hart_oh_reg);

  // Abort the other hart on its write-set line
  assign xhart_det = {NUM_HARTS{l2_xhart}} & ~l2_hart_oh_reg;
  assign xhart_line = l2_line;

  // Select the way and merge forwarded bytes
  reg     [DATA_W-1:0] way_data;
  reg     [DATA_W-1:0] load_data;
  integer              data_way;
  integer              byte_index;

  always @* begin
    way_data = {DATA_W{1'b0}};
    for (data_way = 0; data_way < WAYS; data_way = data_way + 1) begin
      way_data = way_data | ({DATA_W{hit_way[data_way]}} & ld_bank_rdata[data_way*DATA_W+:DATA_W]);
    end
  end

  always @* begin
    for (byte_index = 0; byte_index < BE_W; byte_index = byte_index + 1) begin
      load_data[byte_index*8+:8] = ~l2_be_reg[byte_index] | l2_uc_reg ? 8'h00
                : fwd_mask[byte_index] ? fwd_data[byte_index*8+:8] : way_data[byte_index*8+:8];
    end
  end

  // Register L2 into L3
  always @(posedge clk) begin
    if (!rst_n) begin
      l3_respond_reg <= 1'b0;
      l3_woken_reg   <= 1'b0;
    end else begin
      l3_respond_reg <= l2_respond;
      l3_woken_reg   <= l2_valid_reg & l2_woken_reg;
    end
  end

  always @(posedge clk) begin
    l3_ok_reg       <= l2_woken_ok;
    l3_why_reg      <= l2_why;
    l3_hart_oh_reg  <= l2_hart_oh_reg;
    l3_tx_reg       <= l2_tx_reg;
    l3_err_reg      <= l2_uc_reg;
    l3_core_tag_reg <= l2_core_tag_reg;
    l3_data_reg     <= load_data;
    l3_mshr_id_reg  <= l2_mshr_id_reg;
    l3_slot_reg     <= l2_slot_reg;
  end

  // Drive the response unless its hart aborts now
  wire l3_abort = l3_tx_reg & (|(l3_hart_oh_reg & abort_point));

  assign m_ldr_valid = {NUM_HARTS{l3_respond_reg & ~l3_abort & rst_n}} & l3_hart_oh_reg;
  assign m_ldr_tag = {NUM_HARTS{l3_core_tag_reg}};
  assign m_ldr_data = {NUM_HARTS{l3_data_reg}};
  assign m_ldr_err = {NUM_HARTS{l3_err_reg}};

  assign wkf_valid = l3_woken_reg;
  assign wkf_id = l3_mshr_id_reg;
  assign wkf_slot = l3_slot_reg;
  assign wkf_ok = l3_ok_reg | l3_abort;
  assign wkf_why = l3_why_reg;

endmodule
