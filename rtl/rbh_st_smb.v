// Store merge buffer
`include "rbh_defs.vh"

module rbh_st_smb #(
    parameter NUM_HARTS = 1,
    parameter WAYS      = `RBH_WAYS_DEF,
    parameter SET_W     = 7,
    parameter WAY_W     = 3,
    parameter ENTRIES   = `RBH_SMB_DEF,
    parameter AGE_LIMIT = 14,
    parameter AGE_W     = 4,
    parameter SNP_SLOTS = `RBH_SNP_CREDITS_DEF,
    parameter CNT_W     = $clog2(ENTRIES + 1)
) (
    input wire clk,
    input wire rst_n,

    // fill from S2
    input wire                     fill_valid,
    input wire [        SET_W-1:0] fill_set,
    input wire [        WAY_W-1:0] fill_way,
    input wire [`RBH_DW_IDX_W-1:0] fill_dw,
    input wire [    `RBH_BE_W-1:0] fill_be,
    input wire [  `RBH_DATA_W-1:0] fill_data,
    input wire [  `RBH_HART_W-1:0] fill_hart,
    input wire                     fill_tx,
    input wire                     fill_wset,
    input wire                     fill_hold,

    output wire [CNT_W-1:0] used_count,

    // bank operations
    output wire [            `RBH_BANKS-1:0] smb_aged,
    output wire [            `RBH_BANKS-1:0] smb_rd_req,
    output wire [      `RBH_BANKS*SET_W-1:0] smb_rd_set,
    output wire [      `RBH_BANKS*WAY_W-1:0] smb_rd_way,
    input  wire [            `RBH_BANKS-1:0] smb_rd_gnt,
    input  wire [`RBH_BANKS*`RBH_DATA_W-1:0] smb_rdata,
    output wire [            `RBH_BANKS-1:0] smb_wr_req,
    output wire [      `RBH_BANKS*SET_W-1:0] smb_wr_set,
    output wire [      `RBH_BANKS*WAY_W-1:0] smb_wr_way,
    output wire [`RBH_BANKS*`RBH_DATA_W-1:0] smb_wdata,
    input  wire [            `RBH_BANKS-1:0] smb_wr_gnt,

    // load forwarding, address one cycle ahead of the lookup
    input  wire                     fwd_valid,
    input  wire [        SET_W-1:0] fwd_set,
    input  wire [`RBH_DW_IDX_W-1:0] fwd_dw,
    input  wire [         WAYS-1:0] fwd_way_oh,
    input  wire [  `RBH_HART_W-1:0] fwd_hart,
    output wire [    `RBH_BE_W-1:0] fwd_mask,
    output wire [  `RBH_DATA_W-1:0] fwd_data,

    // line drains
    input  wire [      SNP_SLOTS-1:0] snp_drain_valid,
    input  wire [SNP_SLOTS*SET_W-1:0] snp_drain_set,
    input  wire [SNP_SLOTS*WAY_W-1:0] snp_drain_way,
    output wire [      SNP_SLOTS-1:0] snp_drain_busy,
    input  wire [      SNP_SLOTS-1:0] snp_drain_copy,
    input  wire             ev_drain_valid,
    input  wire [SET_W-1:0] ev_drain_set,
    input  wire [WAY_W-1:0] ev_drain_way,
    output wire             ev_drain_busy,

    // bytes of the snoop line read, for the read data one cycle later
    input  wire                              snp_lr_valid,
    input  wire [                 SET_W-1:0] snp_lr_set,
    input  wire [                 WAY_W-1:0] snp_lr_way,
    input  wire                              snp_lr_held,
    output wire [  `RBH_BANKS*`RBH_BE_W-1:0] line_fwd_mask,
    output wire [`RBH_BANKS*`RBH_DATA_W-1:0] line_fwd_data,
    output wire [  `RBH_BANKS*`RBH_BE_W-1:0] copy_fwd_mask,
    output wire [`RBH_BANKS*`RBH_DATA_W-1:0] copy_fwd_data,

    // clean-copy drain and hold release
    input  wire             cc_valid,
    input  wire [SET_W-1:0] cc_set,
    input  wire [WAY_W-1:0] cc_way,
    output wire             cc_busy,
    input  wire             hold_clr_valid,
    input  wire [SET_W-1:0] hold_clr_set,
    input  wire [WAY_W-1:0] hold_clr_way,

    input wire [NUM_HARTS-1:0] commit_point,
    input wire [NUM_HARTS-1:0] abort_point
);

  localparam BANKS = `RBH_BANKS;
  localparam DW_W = `RBH_DW_IDX_W;
  localparam BE_W = `RBH_BE_W;
  localparam DATA_W = `RBH_DATA_W;
  localparam HART_W = `RBH_HART_W;
  localparam [BE_W-1:0] FULL_MASK = {BE_W{1'b1}};

  // Entry state
  reg  [      ENTRIES-1:0] valid_reg;
  reg  [        SET_W-1:0] set_reg      [0:ENTRIES-1];
  reg  [        WAY_W-1:0] way_reg      [0:ENTRIES-1];
  reg  [         DW_W-1:0] dw_reg       [0:ENTRIES-1];
  reg  [         BE_W-1:0] mask_reg     [0:ENTRIES-1];
  reg  [       DATA_W-1:0] data_reg     [0:ENTRIES-1];
  reg  [       HART_W-1:0] hart_reg     [0:ENTRIES-1];
  reg  [      ENTRIES-1:0] tx_reg;
  reg  [      ENTRIES-1:0] wset_reg;
  reg  [      ENTRIES-1:0] hold_reg;
  reg  [      ENTRIES-1:0] tail_reg;
  reg  [      ENTRIES-1:0] rdp_reg;
  reg  [        AGE_W-1:0] age_reg      [0:ENTRIES-1];
  // older_reg[i][j]: entry j was created before entry i
  reg  [      ENTRIES-1:0] older_reg    [0:ENTRIES-1];
  // dep_reg[i][j]: entry j holds the same doubleword and must write first
  reg  [      ENTRIES-1:0] dep_reg      [0:ENTRIES-1];
  reg  [      ENTRIES-1:0] fwd_addr_reg;
  reg  [      ENTRIES-1:0] snp_urgent_reg;
  reg  [      ENTRIES-1:0] ev_urgent_reg;
  reg  [      ENTRIES-1:0] cc_urgent_reg;

  // Per-entry decode
  wire [      ENTRIES-1:0] blocked;
  wire [      ENTRIES-1:0] urgent;
  wire [      ENTRIES-1:0] aged;
  wire [      ENTRIES-1:0] cand;
  wire [      ENTRIES-1:0] fill_same_dw;
  wire [      ENTRIES-1:0] fill_match;
  wire [      ENTRIES-1:0] fwd_hit;
  wire [      ENTRIES-1:0] fwd_seen;
  wire [      ENTRIES-1:0] ev_hit;
  wire [      ENTRIES-1:0] cc_hit;
  wire [      ENTRIES-1:0] snp_urgent;
  wire [      ENTRIES-1:0] ev_urgent;
  wire [      ENTRIES-1:0] cc_urgent;
  wire [      ENTRIES-1:0] clr_hit;
  wire [      ENTRIES-1:0] discard;
  wire [      ENTRIES-1:0] make_plain;
  wire [      ENTRIES-1:0] wr_done;
  wire [      ENTRIES-1:0] rd_start;
  wire [      ENTRIES-1:0] denied;
  wire [      ENTRIES-1:0] full;
  wire [ENTRIES*BANKS-1:0] rd_sel;
  wire [ENTRIES*BANKS-1:0] wr_sel;

  genvar i, b, k, d;

  // Match the entries against every snoop drain
  // A snoop that reads a queued clean copy of its line waits only for the
  // entries older than that copy, because held entries write after it.
  wire [SNP_SLOTS*ENTRIES-1:0] drain_match;

  generate
    for (d = 0; d < SNP_SLOTS; d = d + 1) begin : g_snp_drain
      for (i = 0; i < ENTRIES; i = i + 1) begin : g_entry
        assign drain_match[d*ENTRIES+i] = valid_reg[i] && snp_drain_valid[d] &&
            (set_reg[i] == snp_drain_set[d*SET_W+:SET_W]) &&
            (way_reg[i] == snp_drain_way[d*WAY_W+:WAY_W]) &&
            !(snp_drain_copy[d] && hold_reg[i]);
      end
      assign snp_drain_busy[d] = |drain_match[d*ENTRIES+:ENTRIES];
    end
  endgenerate

  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_decode
      wire [WAYS-1:0] way_oh = {{(WAYS - 1) {1'b0}}, 1'b1} << way_reg[i];
      assign fwd_seen[i] = (NUM_HARTS == 1) || !tx_reg[i] || (hart_reg[i] == fwd_hart);

      assign blocked[i] = |(dep_reg[i] & valid_reg);
      assign aged[i] = (age_reg[i] == AGE_LIMIT[AGE_W-1:0]);
      assign ev_hit[i] = valid_reg[i] && ev_drain_valid &&
          (set_reg[i] == ev_drain_set) && (way_reg[i] == ev_drain_way);
      assign cc_hit[i] = valid_reg[i] && !hold_reg[i] && cc_valid &&
          (set_reg[i] == cc_set) && (way_reg[i] == cc_way);
      assign snp_urgent[i] = snp_urgent_reg[i];
      assign ev_urgent[i] = ev_urgent_reg[i];
      assign cc_urgent[i] = cc_urgent_reg[i] && !hold_reg[i];
      assign urgent[i] = snp_urgent[i] || ev_urgent[i] || cc_urgent[i];
      assign clr_hit[i] = hold_clr_valid &&
          (set_reg[i] == hold_clr_set) && (way_reg[i] == hold_clr_way);
      assign full[i] = (mask_reg[i] == FULL_MASK);

      // A held entry may read its doubleword before the clean-copy read of
      // its line, so that only its write is left once the hold clears.
      assign cand[i] = valid_reg[i] && !rdp_reg[i] && !blocked[i] && !(hold_reg[i] && full[i]);

      assign fill_same_dw[i] = valid_reg[i] && (set_reg[i] == fill_set) &&
          (way_reg[i] == fill_way) && (dw_reg[i] == fill_dw);
      assign fill_match[i] = fill_same_dw[i] && tail_reg[i] &&
          (tx_reg[i] == fill_tx) && (hold_reg[i] == fill_hold) &&
          (!fill_tx || (hart_reg[i] == fill_hart));

      assign fwd_hit[i] = fwd_valid && valid_reg[i] && fwd_seen[i] && fwd_addr_reg[i] &&
          |(way_oh & fwd_way_oh);

      // A plain store on a line of its own hart's write set has an undefined
      // outcome. Its entry goes with the line at the abort point, because the
      // way is free from then on and may be refilled before the entry writes.
      assign discard[i] = valid_reg[i] && (tx_reg[i] || wset_reg[i]) && abort_point[hart_reg[i]];
      assign make_plain[i] = commit_point[hart_reg[i]];
    end
  endgenerate

  // Rank every pair of entries for the bank picks
  // While a drained line has an entry on the bank, only entries of drained
  // lines are picked, snoop drains first, then the clean copy that a snoop
  // may wait for, then evictions. An older entry of another line could
  // otherwise take the bank, or the macro of the drained line, for several
  // cycles and push the snoop data past its bound. Entry j is ranked ahead of
  // entry i when its drain class is higher, or when the class is the same and
  // j is older and of the same kind (read or write). The ranks come from
  // registers alone, so a pick is one mask test on the bank candidates.
  wire [ENTRIES-1:0] class_rank[0:ENTRIES-1];
  wire [ENTRIES-1:0] rd_rank[0:ENTRIES-1];
  wire [ENTRIES-1:0] wr_rank[0:ENTRIES-1];

  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_rank
      for (k = 0; k < ENTRIES; k = k + 1) begin : g_other
        wire higher = (snp_urgent[k] && !snp_urgent[i]) ||
            (cc_urgent[k] && !snp_urgent[i] && !cc_urgent[i]) || (ev_urgent[k] && !urgent[i]);
        wire lower = (snp_urgent[i] && !snp_urgent[k]) ||
            (cc_urgent[i] && !snp_urgent[k] && !cc_urgent[k]) || (ev_urgent[i] && !urgent[k]);
        wire same_older = !higher && !lower && older_reg[i][k];
        assign class_rank[i][k] = higher;
        assign rd_rank[i][k] = higher || (same_older && !full[k]);
        assign wr_rank[i][k] = higher || (same_older && full[k]);
      end
    end
  endgenerate

  // Pick the oldest partial entry to read and the oldest full entry to write
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire    [ENTRIES-1:0] bank_cand;
      wire    [ENTRIES-1:0] pool;
      wire    [ENTRIES-1:0] rd_pick;
      wire    [ENTRIES-1:0] wr_pick;
      reg     [  SET_W-1:0] rd_set_mux;
      reg     [  WAY_W-1:0] rd_way_mux;
      reg     [  SET_W-1:0] wr_set_mux;
      reg     [  WAY_W-1:0] wr_way_mux;
      reg     [ DATA_W-1:0] data_mux;
      integer               n;

      localparam [DW_W-1:0] BANK_IDX = b;

      for (i = 0; i < ENTRIES; i = i + 1) begin : g_pick
        assign bank_cand[i] = cand[i] && (dw_reg[i] == BANK_IDX);
        assign pool[i] = bank_cand[i] && !(|(bank_cand & class_rank[i]));
        assign rd_pick[i] = bank_cand[i] && !full[i] && !(|(bank_cand & rd_rank[i]));
        assign wr_pick[i] = bank_cand[i] && full[i] && !(|(bank_cand & wr_rank[i]));
        assign rd_sel[i*BANKS+b] = rd_pick[i];
        assign wr_sel[i*BANKS+b] = wr_pick[i];
      end

      always @(*) begin
        rd_set_mux = {SET_W{1'b0}};
        rd_way_mux = {WAY_W{1'b0}};
        wr_set_mux = {SET_W{1'b0}};
        wr_way_mux = {WAY_W{1'b0}};
        data_mux   = {DATA_W{1'b0}};
        for (n = 0; n < ENTRIES; n = n + 1) begin
          if (rd_pick[n]) begin
            rd_set_mux = rd_set_mux | set_reg[n];
            rd_way_mux = rd_way_mux | way_reg[n];
          end
          if (wr_pick[n]) begin
            wr_set_mux = wr_set_mux | set_reg[n];
            wr_way_mux = wr_way_mux | way_reg[n];
            data_mux   = data_mux | data_reg[n];
          end
        end
      end

      assign smb_aged[b] = |(bank_cand & urgent) | |((rd_pick | wr_pick) & aged);
      assign smb_rd_req[b] = |(pool & ~full);
      assign smb_rd_set[b*SET_W+:SET_W] = rd_set_mux;
      assign smb_rd_way[b*WAY_W+:WAY_W] = rd_way_mux;
      assign smb_wr_req[b] = |(pool & full);
      assign smb_wr_set[b*SET_W+:SET_W] = wr_set_mux;
      assign smb_wr_way[b*WAY_W+:WAY_W] = wr_way_mux;
      assign smb_wdata[b*DATA_W+:DATA_W] = data_mux;
    end
  endgenerate

  // Granted operations
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_grant
      wire [BANKS-1:0] rd_here = rd_sel[i*BANKS+:BANKS];
      wire [BANKS-1:0] wr_here = wr_sel[i*BANKS+:BANKS];
      assign wr_done[i]  = |(wr_here & smb_wr_gnt);
      assign rd_start[i] = |(rd_here & smb_rd_gnt);
      assign denied[i]   = |(wr_here & ~smb_wr_gnt) || |(rd_here & ~smb_rd_gnt);
    end
  endgenerate

  // Fill slot choice
  reg [ENTRIES-1:0] free_oh;
  integer f;
  always @(*) begin
    free_oh = {ENTRIES{1'b0}};
    for (f = ENTRIES - 1; f >= 0; f = f - 1) begin
      if (!valid_reg[f]) free_oh = {{(ENTRIES - 1) {1'b0}}, 1'b1} << f;
    end
  end

  wire fill_merge = fill_valid && |fill_match;
  wire [ENTRIES-1:0] fill_new = (fill_valid && !fill_merge) ? free_oh : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] fill_into = fill_valid ? (fill_merge ? fill_match : fill_new) :
      {ENTRIES{1'b0}};

  // Compare the load address a cycle ahead of its lookup
  // The load pipe sends set and doubleword from L1, so only the late way
  // match is left for L2. An entry created now is compared with its fill
  // address, because its own registers are written at the end of the cycle.
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_fwd_addr
      always @(posedge clk) begin
        if (!rst_n) begin
          fwd_addr_reg[i] <= 1'b0;
        end else if (fill_new[i]) begin
          fwd_addr_reg[i] <= (fill_set == fwd_set) && (fill_dw == fwd_dw);
        end else begin
          fwd_addr_reg[i] <= (set_reg[i] == fwd_set) && (dw_reg[i] == fwd_dw);
        end
      end
    end
  endgenerate

  // Flag the entries of drained lines for the next cycle
  // The bank picks use these registered flags, so no drain input reaches a
  // bank request in its own cycle. A drain is urgent from its second cycle
  // on, and the busy outputs still compare in the cycle itself. An entry
  // created now is compared with its fill address.
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_urgent
      wire [SET_W-1:0] set_next = fill_new[i] ? fill_set : set_reg[i];
      wire [WAY_W-1:0] way_next = fill_new[i] ? fill_way : way_reg[i];
      wire [SNP_SLOTS-1:0] slot_next;

      for (d = 0; d < SNP_SLOTS; d = d + 1) begin : g_slot
        assign slot_next[d] = snp_drain_valid[d] &&
            (set_next == snp_drain_set[d*SET_W+:SET_W]) &&
            (way_next == snp_drain_way[d*WAY_W+:WAY_W]);
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          snp_urgent_reg[i] <= 1'b0;
          ev_urgent_reg[i]  <= 1'b0;
          cc_urgent_reg[i]  <= 1'b0;
        end else begin
          snp_urgent_reg[i] <= |slot_next;
          ev_urgent_reg[i] <= ev_drain_valid && (set_next == ev_drain_set) &&
              (way_next == ev_drain_way);
          cc_urgent_reg[i] <= cc_valid && (set_next == cc_set) && (way_next == cc_way);
        end
      end
    end
  endgenerate

  // Fold an older entry of the doubleword into a younger one
  // An entry whose only older entry of its doubleword is of the same class
  // (transactional, write-set, hold and hart flags) takes that entry's bytes
  // below its own and retires it, unless the older entry uses its bank in
  // this cycle. Otherwise a partial entry whose only older entry is full
  // takes the missing bytes from it instead of reading the macro after the
  // older write. That copy is allowed only where every hart that sees the
  // younger entry sees the older one, and an abort that drops the older one
  // drops the younger one too. A line with several entries on one
  // doubleword then drains about as fast as with one.
  wire [ENTRIES-1:0] take;
  wire [ENTRIES-1:0] absorb;
  wire [ENTRIES-1:0] absorbed;
  wire [ENTRIES-1:0] older_dw[0:ENTRIES-1];

  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_take
      wire [ENTRIES-1:0] allowed;
      wire [ENTRIES-1:0] same;
      wire single;

      for (k = 0; k < ENTRIES; k = k + 1) begin : g_src
        assign allowed[k] = (!tx_reg[k] && !wset_reg[k]) ||
            ((hart_reg[i] == hart_reg[k]) && (tx_reg[i] || !tx_reg[k]) &&
             (tx_reg[i] || wset_reg[i]));
        assign same[k] = (tx_reg[i] == tx_reg[k]) && (wset_reg[i] == wset_reg[k]) &&
            (hold_reg[i] == hold_reg[k]) &&
            ((hart_reg[i] == hart_reg[k]) || !(tx_reg[k] || wset_reg[k])) &&
            !rdp_reg[k] && !rd_start[k] && !wr_done[k];
      end

      assign older_dw[i] = dep_reg[i] & valid_reg;
      assign single = (older_dw[i] & (older_dw[i] - {{(ENTRIES - 1) {1'b0}}, 1'b1})) ==
          {ENTRIES{1'b0}};
      assign absorb[i] = valid_reg[i] && !rdp_reg[i] && single && |(older_dw[i] & same);
      assign take[i] = valid_reg[i] && !full[i] && !rdp_reg[i] && single &&
          |(older_dw[i] & full & allowed) && !absorb[i];
    end

    for (k = 0; k < ENTRIES; k = k + 1) begin : g_absorbed
      wire [ENTRIES-1:0] by;
      for (i = 0; i < ENTRIES; i = i + 1) begin : g_by
        assign by[i] = absorb[i] && older_dw[i][k];
      end
      assign absorbed[k] = |by;
    end
  endgenerate

  // Entry updates
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_entry
      wire [DATA_W-1:0] rd_word = smb_rdata[dw_reg[i]*DATA_W+:DATA_W];
      reg [DATA_W-1:0] take_word;
      reg [BE_W-1:0] take_mask;
      reg [DATA_W-1:0] data_next;
      reg [BE_W-1:0] mask_next;
      integer m;
      integer n;

      always @(*) begin
        take_word = {DATA_W{1'b0}};
        take_mask = {BE_W{1'b0}};
        for (n = 0; n < ENTRIES; n = n + 1) begin
          if (older_dw[i][n]) begin
            take_word = take_word | data_reg[n];
            take_mask = take_mask | mask_reg[n];
          end
        end
      end

      // Merge captured read data or the older entry, then the filling store
      always @(*) begin
        data_next = data_reg[i];
        mask_next = mask_reg[i];
        if (take[i] || absorb[i]) begin
          for (m = 0; m < BE_W; m = m + 1) begin
            if (!mask_reg[i][m]) data_next[m*8+:8] = take_word[m*8+:8];
          end
          mask_next = take[i] ? FULL_MASK : (mask_reg[i] | take_mask);
        end
        if (rdp_reg[i]) begin
          for (m = 0; m < BE_W; m = m + 1) begin
            if (!mask_reg[i][m]) data_next[m*8+:8] = rd_word[m*8+:8];
          end
          mask_next = FULL_MASK;
        end
        if (fill_into[i]) begin
          // A same-cycle write took the old bytes, so only the new ones remain.
          if (fill_new[i] || wr_done[i]) mask_next = {BE_W{1'b0}};
          for (m = 0; m < BE_W; m = m + 1) begin
            if (fill_be[m]) data_next[m*8+:8] = fill_data[m*8+:8];
          end
          mask_next = mask_next | fill_be;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[i] <= 1'b0;
          tx_reg[i]    <= 1'b0;
          wset_reg[i]  <= 1'b0;
          hold_reg[i]  <= 1'b0;
          tail_reg[i]  <= 1'b0;
          rdp_reg[i]   <= 1'b0;
          age_reg[i]   <= {AGE_W{1'b0}};
          older_reg[i] <= {ENTRIES{1'b0}};
          dep_reg[i]   <= {ENTRIES{1'b0}};
        end else if (fill_new[i]) begin
          valid_reg[i] <= 1'b1;
          tx_reg[i] <= fill_tx && !commit_point[fill_hart];
          wset_reg[i] <= fill_wset && !fill_tx && !commit_point[fill_hart];
          hold_reg[i]  <= fill_hold && !(hold_clr_valid && (hold_clr_set == fill_set) &&
                                         (hold_clr_way == fill_way));
          tail_reg[i] <= 1'b1;
          rdp_reg[i] <= 1'b0;
          age_reg[i] <= {AGE_W{1'b0}};
          older_reg[i] <= valid_reg & ~({{(ENTRIES - 1) {1'b0}}, 1'b1} << i);
          dep_reg[i] <= fill_same_dw;
        end else begin
          if (discard[i] || absorbed[i] || (wr_done[i] && !fill_into[i])) valid_reg[i] <= 1'b0;
          if (make_plain[i]) begin
            tx_reg[i]   <= 1'b0;
            wset_reg[i] <= 1'b0;
          end else if (fill_into[i] && fill_wset) begin
            wset_reg[i] <= 1'b1;
          end
          if (clr_hit[i]) hold_reg[i] <= 1'b0;
          if (|fill_new && fill_same_dw[i]) tail_reg[i] <= 1'b0;
          rdp_reg[i] <= rd_start[i];

          // Age only while the bank is refused to this entry, so a long-lived
          // partial entry (a byte burst) never outranks a load on a free bank.
          if (rd_start[i] || wr_done[i]) begin
            age_reg[i] <= {AGE_W{1'b0}};
          end else if (denied[i] && !aged[i]) begin
            age_reg[i] <= age_reg[i] + 1'b1;
          end
          older_reg[i] <= older_reg[i] & ~fill_new;
          dep_reg[i]   <= dep_reg[i] & ~fill_new;
        end
      end

      always @(posedge clk) begin
        if (fill_new[i]) begin
          set_reg[i]  <= fill_set;
          way_reg[i]  <= fill_way;
          dw_reg[i]   <= fill_dw;
          hart_reg[i] <= fill_hart;
        end
        if (fill_into[i] || rdp_reg[i] || take[i] || absorb[i]) begin
          data_reg[i] <= data_next;
          mask_reg[i] <= mask_next;
        end
      end
    end
  endgenerate

  // Forward the youngest bytes
  // The youngest entry is chosen by the doubleword order of the entries
  // (dep_reg) rather than among the hits. Every hit holds the load's
  // doubleword, so the two choices agree, and the late way match stays off
  // the choice.
  generate
    for (k = 0; k < BE_W; k = k + 1) begin : g_fwd
      wire    [ENTRIES-1:0] has_byte;
      wire    [ENTRIES-1:0] youngest;
      reg     [        7:0] byte_mux;
      integer               n;

      for (i = 0; i < ENTRIES; i = i + 1) begin : g_has
        assign has_byte[i] = fwd_hit[i] && mask_reg[i][k];
      end
      for (i = 0; i < ENTRIES; i = i + 1) begin : g_young
        wire [ENTRIES-1:0] later;
        for (b = 0; b < ENTRIES; b = b + 1) begin : g_col
          assign later[b] = dep_reg[b][i] && valid_reg[b] && fwd_seen[b] && mask_reg[b][k];
        end
        assign youngest[i] = has_byte[i] && !(|later);
      end

      always @(*) begin
        byte_mux = 8'd0;
        for (n = 0; n < ENTRIES; n = n + 1) begin
          if (youngest[n]) byte_mux = byte_mux | data_reg[n][k*8+:8];
        end
      end

      assign fwd_mask[k] = |has_byte;
      assign fwd_data[k*8+:8] = byte_mux;
    end
  endgenerate

  // Forward the bytes of the snooped line to its line read
  // A snoop line read does not wait for the entries of its line to write.
  // The youngest byte of each doubleword among them is registered in the
  // read cycle and laid over the read data in the next. The copy set leaves
  // out held entries, which belong after the clean copy, and the line set
  // keeps them when the slot needs the line as it is now. Transactional and
  // write-set entries are never forwarded.
  wire [ENTRIES-1:0] line_sel;
  wire [ENTRIES-1:0] copy_sel;
  wire [ENTRIES*BE_W-1:0] line_top;
  wire [ENTRIES*BE_W-1:0] copy_top;

  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_lr_sel
      wire same_line = valid_reg[i] && (set_reg[i] == snp_lr_set) && (way_reg[i] == snp_lr_way) &&
          !tx_reg[i] && !wset_reg[i];
      assign line_sel[i] = snp_lr_valid && same_line && (snp_lr_held || !hold_reg[i]);
      assign copy_sel[i] = snp_lr_valid && same_line && !hold_reg[i];
    end

    for (i = 0; i < ENTRIES; i = i + 1) begin : g_lr_top
      for (k = 0; k < BE_W; k = k + 1) begin : g_byte
        wire [ENTRIES-1:0] line_later;
        wire [ENTRIES-1:0] copy_later;
        for (b = 0; b < ENTRIES; b = b + 1) begin : g_col
          assign line_later[b] = dep_reg[b][i] && line_sel[b] && mask_reg[b][k];
          assign copy_later[b] = dep_reg[b][i] && copy_sel[b] && mask_reg[b][k];
        end
        assign line_top[i*BE_W+k] = line_sel[i] && mask_reg[i][k] && !(|line_later);
        assign copy_top[i*BE_W+k] = copy_sel[i] && mask_reg[i][k] && !(|copy_later);
      end
    end
  endgenerate

  reg [BANKS*BE_W-1:0] line_fwd_mask_reg;
  reg [BANKS*DATA_W-1:0] line_fwd_data_reg;
  reg [BANKS*BE_W-1:0] copy_fwd_mask_reg;
  reg [BANKS*DATA_W-1:0] copy_fwd_data_reg;
  reg [BANKS*BE_W-1:0] line_mask_next;
  reg [BANKS*DATA_W-1:0] line_data_next;
  reg [BANKS*BE_W-1:0] copy_mask_next;
  reg [BANKS*DATA_W-1:0] copy_data_next;

  always @(*) begin : b_lr_fwd
    integer n;
    integer m;
    integer j;

    line_mask_next = {BANKS * BE_W{1'b0}};
    line_data_next = {BANKS * DATA_W{1'b0}};
    copy_mask_next = {BANKS * BE_W{1'b0}};
    copy_data_next = {BANKS * DATA_W{1'b0}};
    for (j = 0; j < BANKS; j = j + 1) begin
      for (n = 0; n < ENTRIES; n = n + 1) begin
        if (dw_reg[n] == j[DW_W-1:0]) begin
          for (m = 0; m < BE_W; m = m + 1) begin
            if (line_top[n*BE_W+m]) begin
              line_mask_next[j*BE_W+m] = 1'b1;
              line_data_next[j*DATA_W+m*8+:8] = line_data_next[j*DATA_W+m*8+:8] |
                  data_reg[n][m*8+:8];
            end
            if (copy_top[n*BE_W+m]) begin
              copy_mask_next[j*BE_W+m] = 1'b1;
              copy_data_next[j*DATA_W+m*8+:8] = copy_data_next[j*DATA_W+m*8+:8] |
                  data_reg[n][m*8+:8];
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      line_fwd_mask_reg <= {BANKS * BE_W{1'b0}};
      copy_fwd_mask_reg <= {BANKS * BE_W{1'b0}};
    end else begin
      line_fwd_mask_reg <= line_mask_next;
      copy_fwd_mask_reg <= copy_mask_next;
    end
  end

  always @(posedge clk) begin
    if (snp_lr_valid) begin
      line_fwd_data_reg <= line_data_next;
      copy_fwd_data_reg <= copy_data_next;
    end
  end

  assign line_fwd_mask = line_fwd_mask_reg;
  assign line_fwd_data = line_fwd_data_reg;
  assign copy_fwd_mask = copy_fwd_mask_reg;
  assign copy_fwd_data = copy_fwd_data_reg;

  // Occupancy and drains
  reg [CNT_W-1:0] count;
  integer c;
  always @(*) begin
    count = {CNT_W{1'b0}};
    for (c = 0; c < ENTRIES; c = c + 1) count = count + {{(CNT_W - 1) {1'b0}}, valid_reg[c]};
  end

  assign used_count = count;

  assign ev_drain_busy = |ev_hit;
  assign cc_busy = |cc_hit;

endmodule
