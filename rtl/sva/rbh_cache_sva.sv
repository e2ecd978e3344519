// Cache body transaction and coherence checks
`include "rbh_defs.vh"

module rbh_cache_sva #(
    parameter NUM_HARTS    = 1,
    parameter SETS         = 128,
    parameter WAYS         = 8,
    parameter SMB_ENTRIES  = 8,
    parameter HOLD_ENTRIES = 4,
    parameter SET_W        = $clog2(SETS),
    parameter WAY_W        = $clog2(WAYS),
    parameter TAG_W        = `RBH_LINE_W - SET_W,
    parameter LINES        = SETS * WAYS
) (
    input wire clk,
    input wire rst_n,

    // transaction points
    input wire [NUM_HARTS-1:0] commit_point,
    input wire [NUM_HARTS-1:0] abort_point,

    // line state flops
    input wire [          LINES-1:0] line_valid,
    input wire [          LINES-1:0] line_unique,
    input wire [          LINES-1:0] line_dirty,
    input wire [NUM_HARTS*LINES-1:0] line_rbits,
    input wire [NUM_HARTS*LINES-1:0] line_wbits,

    // line reads, tag writes and unique grants
    input wire             snp_lr_req,
    input wire             snp_lr_gnt,
    input wire [SET_W-1:0] snp_lr_set,
    input wire [WAY_W-1:0] snp_lr_way,
    input wire             ev_lr_req,
    input wire             ev_lr_gnt,
    input wire [SET_W-1:0] ev_lr_set,
    input wire [WAY_W-1:0] ev_lr_way,
    input wire             tw_gnt_c,
    input wire             st_tag_req,
    input wire             st_tag_gnt,
    input wire             tw_req_b,
    input wire             tw_gnt_b,
    input wire [SET_W-1:0] tw_set,
    input wire [WAY_W-1:0] tw_way,
    input wire [TAG_W-1:0] tw_tag,
    input wire             fill_upd_valid,
    input wire             fill_upd_unique,
    input wire [SET_W-1:0] fill_upd_set,
    input wire [WAY_W-1:0] fill_upd_way,
    input wire             upg_upd_valid,
    input wire [SET_W-1:0] upg_upd_set,
    input wire [WAY_W-1:0] upg_upd_way,

    // merge buffer and held-store buffer entries
    input wire [ SMB_ENTRIES-1:0] smb_valid,
    input wire [ SMB_ENTRIES-1:0] smb_tx,
    input wire [ `RBH_HART_W-1:0] smb_hart [ SMB_ENTRIES],
    input wire [HOLD_ENTRIES-1:0] hold_live,
    input wire [HOLD_ENTRIES-1:0] hold_dead,
    input wire [HOLD_ENTRIES-1:0] hold_tx,
    input wire [ `RBH_HART_W-1:0] hold_hart[HOLD_ENTRIES],

    // snoops and responses at the port
    input wire                      s_snp_valid,
    input wire [ `RBH_SNP_ID_W-1:0] s_snp_id,
    input wire                      snp_drop,
    input wire [ `RBH_SNP_ID_W-1:0] snp_drop_id,
    input wire                      m_rsp_valid,
    input wire [`RBH_RSPO_OP_W-1:0] m_rsp_op,
    input wire [ `RBH_SNP_ID_W-1:0] m_rsp_id,
    input wire                      m_rsp_data,
    input wire                      m_rsp_crd,
    input wire                      m_dat_valid,
    input wire                      m_dat_src,
    input wire [ `RBH_SNP_ID_W-1:0] m_dat_id,
    input wire                      m_dat_beat,
    input wire                      m_dat_crd
);

  localparam SNP_IDS = 1 << `RBH_SNP_ID_W;
  localparam SNP_BOUND = 12;
  localparam SNP_DATA_BOUND = 14;
  localparam AGE_W = 4;
  localparam CRD_W = 5;

  // Line indices of the line reads and grants
  wire [LINES-1:0] snp_lr_line = {{(LINES - 1) {1'b0}}, 1'b1} << {snp_lr_set, snp_lr_way};
  wire [LINES-1:0] ev_lr_line = {{(LINES - 1) {1'b0}}, 1'b1} << {ev_lr_set, ev_lr_way};
  wire [LINES-1:0] fill_line = {{(LINES - 1) {1'b0}}, fill_upd_valid && fill_upd_unique} <<
      {fill_upd_set, fill_upd_way};
  wire [LINES-1:0] upg_line = {{(LINES - 1) {1'b0}}, upg_upd_valid} << {upg_upd_set, upg_upd_way};

  // Lines in any write set
  reg [LINES-1:0] any_wbits;
  integer h;

  always_comb begin
    any_wbits = '0;
    for (h = 0; h < NUM_HARTS; h = h + 1) any_wbits = any_wbits | line_wbits[h*LINES+:LINES];
  end

  // Strong isolation
  a_snoop_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
        snp_lr_req && snp_lr_gnt |-> (snp_lr_line & any_wbits) == '0);

  a_evict_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
        ev_lr_req && ev_lr_gnt |-> (ev_lr_line & any_wbits) == '0);

  // Allocation tag writes wait for a free store lookup
  a_store_lookup_kept :
  assert property (@(posedge clk) disable iff (!rst_n) st_tag_req |-> st_tag_gnt);

  // Space copy-B tag writes
  // The store pipe's retry and wake-up bounds count on no write waiting in
  // the two cycles after a grant.
  a_tag_write_gap :
  assert property (@(posedge clk) disable iff (!rst_n) tw_gnt_b |=> !tw_req_b);

  // Per-hart commit and abort
  genvar hart;

  generate
    for (hart = 0; hart < NUM_HARTS; hart = hart + 1) begin : g_hart
      wire [LINES-1:0] hart_rbits = line_rbits[hart*LINES+:LINES];
      wire [LINES-1:0] hart_wbits = line_wbits[hart*LINES+:LINES];
      reg [LINES-1:0] wbits_before;
      reg [SMB_ENTRIES-1:0] smb_mine;
      reg [HOLD_ENTRIES-1:0] hold_mine;
      integer e;

      // Forget the bits that reset clears
      always_ff @(posedge clk) begin
        wbits_before <= rst_n ? hart_wbits : '0;
      end

      always_comb begin
        for (e = 0; e < SMB_ENTRIES; e = e + 1) begin
          smb_mine[e] = smb_valid[e] && smb_tx[e] && (smb_hart[e] == hart);
        end
        for (e = 0; e < HOLD_ENTRIES; e = e + 1) begin
          hold_mine[e] = hold_live[e] && !hold_dead[e] && hold_tx[e] && (hold_hart[e] == hart);
        end
      end

      // Atomic commit
      a_w_clears_at_points :
      assert property (@(posedge clk) disable iff (!rst_n)
            (wbits_before & ~hart_wbits) != '0 |-> $past(
          commit_point[hart] || abort_point[hart]
      ));

      a_commit_clears_all_w :
      assert property (@(posedge clk) disable iff (!rst_n) commit_point[hart] |=> hart_wbits == '0);

      // Abort cleanliness
      a_abort_leaves_nothing :
      assert property (@(posedge clk) disable iff (!rst_n)
            abort_point[hart] |=> (line_valid & wbits_before) == '0 && hart_rbits == '0 &&
                                  hart_wbits == '0 && smb_mine == '0 && hold_mine == '0);
    end
  endgenerate

  // Single writer or multiple readers, cache side
  reg [TAG_W-1:0] tag_copy[0:LINES-1];
  reg [LINES-1:0] unique_before;
  reg [LINES-1:0] granted_before;
  reg [SETS-1:0] set_alias;
  reg [LINES-1:0] valid_before;
  reg [SETS-1:0] alias_before;
  reg tw_before;
  reg [SET_W-1:0] tw_set_before;
  integer s;
  integer w;
  integer v;

  always_ff @(posedge clk) begin
    if (tw_gnt_c) tag_copy[{tw_set, tw_way}] <= tw_tag;
    unique_before  <= line_unique;
    granted_before <= fill_line | upg_line;
  end

  // Compare the tags of a set again only when its valid bits or a tag change
  // A scan of all 128 sets in every cycle took about a quarter of the
  // simulation time of the top-level tests. The valid bits clear in reset,
  // so the kept flags start clear there.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_before <= '0;
      alias_before <= '0;
      tw_before    <= 1'b0;
    end else begin
      valid_before <= line_valid;
      alias_before <= set_alias;
      tw_before    <= tw_gnt_c;
    end
    tw_set_before <= tw_set;
  end

  always_comb begin
    set_alias = alias_before;
    for (s = 0; s < SETS; s = s + 1) begin
      if (line_valid[s*WAYS+:WAYS] != valid_before[s*WAYS+:WAYS] ||
          (tw_before && tw_set_before == s[SET_W-1:0])) begin
        set_alias[s] = 1'b0;
        for (w = 0; w < WAYS; w = w + 1) begin
          for (v = w + 1; v < WAYS; v = v + 1) begin
            if (line_valid[s*WAYS+w] && line_valid[s*WAYS+v] &&
                tag_copy[s*WAYS+w] == tag_copy[s*WAYS+v]) begin
              set_alias[s] = 1'b1;
            end
          end
        end
      end
    end
  end

  a_dirty_only_unique :
  assert property (@(posedge clk) disable iff (!rst_n) (line_valid & line_dirty & ~line_unique) == '0);

  a_unique_only_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
        (line_unique & ~unique_before & ~granted_before) == '0);

  a_line_in_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) set_alias == '0);

  // Home credits on RSP and DAT out
  reg [CRD_W-1:0] rsp_credits;
  reg [CRD_W-1:0] dat_credits;
  wire credits_ok = (rsp_credits != '0) && (dat_credits > 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_credits <= '0;
      dat_credits <= '0;
    end else begin
      rsp_credits <= rsp_credits + m_rsp_crd - m_rsp_valid;
      dat_credits <= dat_credits + m_dat_crd - m_dat_valid;
    end
  end

  // Bounded snoop response
  // The age counts the cycles since acceptance, so a snoop still open at age
  // SNP_BOUND must drive its SnpResp in that cycle.
  reg [SNP_IDS-1:0] snp_open;
  reg [SNP_IDS-1:0] snp_dat_open;
  reg [SNP_IDS-1:0] snp_starved;
  reg [AGE_W-1:0] snp_age[0:SNP_IDS-1];
  integer id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_open <= '0;
      snp_dat_open <= '0;
    end else begin
      for (id = 0; id < SNP_IDS; id = id + 1) begin
        if (s_snp_valid && s_snp_id == id[`RBH_SNP_ID_W-1:0]) begin
          snp_open[id] <= 1'b1;
          snp_dat_open[id] <= 1'b1;
          snp_age[id] <= AGE_W'(1);
          snp_starved[id] <= !credits_ok;
        end else begin
          if (m_rsp_valid && m_rsp_op == `RBH_RSPO_SNP_RESP && m_rsp_id == id[`RBH_SNP_ID_W-1:0]) begin
            snp_open[id] <= 1'b0;
            if (!m_rsp_data) snp_dat_open[id] <= 1'b0;
          end
          if (m_dat_valid && m_dat_src == `RBH_DATO_SRC_SNP && m_dat_beat &&
              m_dat_id == id[`RBH_SNP_ID_W-1:0])
            snp_dat_open[id] <= 1'b0;
          if (snp_drop && snp_drop_id == id[`RBH_SNP_ID_W-1:0]) begin
            snp_open[id] <= 1'b0;
            snp_dat_open[id] <= 1'b0;
          end
          if (snp_age[id] != '1) snp_age[id] <= snp_age[id] + 1'b1;
          if (!credits_ok) snp_starved[id] <= 1'b1;
        end
      end
    end
  end

  genvar sid;

  generate
    for (sid = 0; sid < SNP_IDS; sid = sid + 1) begin : g_snoop
      a_snoop_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
            snp_open[sid] && !snp_starved[sid] && credits_ok && snp_age[sid] >= SNP_BOUND |->
            m_rsp_valid && m_rsp_op == `RBH_RSPO_SNP_RESP && m_rsp_id == sid);

      // A snoop answered without data closes with its SnpResp
      a_snoop_data_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
            snp_dat_open[sid] && !snp_starved[sid] && credits_ok && snp_age[sid] >= SNP_DATA_BOUND |->
            m_dat_valid && m_dat_src == `RBH_DATO_SRC_SNP && m_dat_beat && m_dat_id == sid);
    end
  endgenerate

endmodule

bind rbh_cache rbh_cache_sva #(
    .NUM_HARTS   (NUM_HARTS),
    .SETS        (SETS),
    .WAYS        (WAYS),
    .SMB_ENTRIES (SMB_ENTRIES),
    .HOLD_ENTRIES(HOLD_ENTRIES)
) u_cache_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .commit_point   (commit_point),
    .abort_point    (abort_point),
    .line_valid     (u_arrays.u_tag.valid_reg),
    .line_unique    (u_arrays.u_tag.unique_reg),
    .line_dirty     (u_arrays.u_tag.dirty_reg),
    .line_rbits     (u_arrays.u_tag.rbits_reg),
    .line_wbits     (u_arrays.u_tag.wbits_reg),
    .snp_lr_req     (snp_lr_req),
    .snp_lr_gnt     (snp_lr_gnt),
    .snp_lr_set     (snp_lr_set),
    .snp_lr_way     (snp_lr_way),
    .ev_lr_req      (ev_lr_req),
    .ev_lr_gnt      (ev_lr_gnt),
    .ev_lr_set      (ev_lr_set),
    .ev_lr_way      (ev_lr_way),
    .tw_gnt_c       (tw_gnt[2]),
    .st_tag_req     (st_tag_req),
    .st_tag_gnt     (st_tag_gnt),
    .tw_req_b       (tw_req[1]),
    .tw_gnt_b       (tw_gnt[1]),
    .tw_set         (tw_set),
    .tw_way         (tw_way),
    .tw_tag         (tw_tag),
    .fill_upd_valid (fill_upd_valid),
    .fill_upd_unique(fill_upd_unique),
    .fill_upd_set   (fill_upd_set),
    .fill_upd_way   (fill_upd_way),
    .upg_upd_valid  (upg_upd_valid),
    .upg_upd_set    (upg_upd_set),
    .upg_upd_way    (upg_upd_way),
    .smb_valid      (u_smb.valid_reg),
    .smb_tx         (u_smb.tx_reg),
    .smb_hart       (u_smb.hart_reg),
    .hold_live      (u_stpipe.u_hold.live_reg),
    .hold_dead      (u_stpipe.u_hold.dead_reg),
    .hold_tx        (u_stpipe.u_hold.tx_reg),
    .hold_hart      (u_stpipe.u_hold.hart_reg),
    .s_snp_valid    (s_snp_valid),
    .s_snp_id       (s_snp_id),
    .snp_drop       (snp_proto_err),
    .snp_drop_id    (u_snoop.p2_id_reg),
    .m_rsp_valid    (m_rsp_valid),
    .m_rsp_op       (m_rsp_op),
    .m_rsp_id       (m_rsp_id),
    .m_rsp_data     (m_rsp_data),
    .m_rsp_crd      (m_rsp_crd),
    .m_dat_valid    (m_dat_valid),
    .m_dat_src      (m_dat_src),
    .m_dat_id       (m_dat_id),
    .m_dat_beat     (m_dat_beat),
    .m_dat_crd      (m_dat_crd)
);

bind rbh_cache rbh_st_line_sva #(
    .NUM_HARTS  (NUM_HARTS),
    .SMB_ENTRIES(SMB_ENTRIES),
    .WAYS       (WAYS),
    .SET_W      (SET_W),
    .WAY_W      (WAY_W),
    .TAG_W      (TAG_W),
    .SNP_CREDITS(SNP_CREDITS)
) u_st_line_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .smb_valid    (u_smb.valid_reg),
    .smb_fill_new (u_smb.fill_new),
    .smb_set      (u_smb.set_reg),
    .smb_way      (u_smb.way_reg),
    .smb_tx       (u_smb.tx_reg),
    .smb_wset     (u_smb.wset_reg),
    .smb_hart     (u_smb.hart_reg),
    .s2_set       (u_stpipe.s2_set),
    .s2_tag       (u_stpipe.s2_tag),
    .s2_tag_ok_reg(u_stpipe.s2_tag_ok_reg),
    .st_st_valid  (st_st_valid),
    .st_tag_rdata (st_tag_rdata),
    .cc_valid     (u_stpipe.u_ccq.valid_reg),
    .cc_set       (u_stpipe.u_ccq.set_reg),
    .cc_way       (u_stpipe.u_ccq.way_reg),
    .snp_lock     (u_snoop.lr_wait_reg | u_snoop.fold_reg),
    .snp_set      (snp_drain_set),
    .snp_way      (snp_drain_way),
    .snp_p2_hit   (p2_hit_valid),
    .snp_p2_inv   (p2_hit_inv),
    .snp_p2_set   (p2_hit_set),
    .snp_p2_way   (p2_hit_way),
    .abort_point  (abort_point),
    .rf_req       (rf_req),
    .rf_gnt       (rf_gnt),
    .rf_set       (rf_set),
    .rf_way       (rf_way),
    .vic_take     (u_mshr.u_alloc.v_ok),
    .vic_set      (vic_set),
    .vic_way      (vic_way),
    .vic_st_valid (vic_st_valid)
);

// Snoop forwarding checker
module rbh_snoop_fwd_sva #(
    parameter SNP_CREDITS = `RBH_SNP_CREDITS_DEF,
    parameter SET_W       = 7,
    parameter WAY_W       = 3
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire [        `RBH_LINE_BITS-1:0] line_rdata,
    input wire [        `RBH_LINE_BITS-1:0] snp_line_rdata,
    input wire [  `RBH_BANKS*`RBH_BE_W-1:0] line_fwd_mask,
    input wire [  `RBH_BANKS*`RBH_BE_W-1:0] copy_fwd_mask,
    input wire [`RBH_BANKS*`RBH_DATA_W-1:0] line_fwd_data,
    input wire [`RBH_BANKS*`RBH_DATA_W-1:0] copy_fwd_data,
    input wire [        `RBH_LINE_BITS-1:0] wb_line_rdata,
    input wire                              snp_lr_req,
    input wire                              snp_lr_held,
    input wire                              snp_lr_gnt,
    input wire [            `RBH_BANKS-1:0] smb_wr_gnt,
    input wire [      `RBH_BANKS*SET_W-1:0] smb_wr_set,
    input wire [      `RBH_BANKS*WAY_W-1:0] smb_wr_way,
    input wire [`RBH_BANKS*`RBH_DATA_W-1:0] smb_wdata,
    input wire [           SNP_CREDITS-1:0] cap_now,
    input wire [           SNP_CREDITS-1:0] copy_read,
    input wire [           SNP_CREDITS-1:0] fold,
    input wire [           SNP_CREDITS-1:0] drain_busy,
    input wire [     SNP_CREDITS*SET_W-1:0] drain_set,
    input wire [     SNP_CREDITS*WAY_W-1:0] drain_way,
    input wire [        `RBH_LINE_BITS-1:0] slot_data     [0:SNP_CREDITS-1]
);

  localparam BANKS = `RBH_BANKS;
  localparam DATA_W = `RBH_DATA_W;

  // Bytes are forwarded only onto the data of a snoop line read
  a_fwd_after_snoop_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$past(snp_lr_req && snp_lr_gnt) |-> line_fwd_mask == '0 && copy_fwd_mask == '0);

  // Give the copy exactly the line bytes when the read leaves held entries out
  a_copy_equals_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(snp_lr_req && snp_lr_gnt && !snp_lr_held) |->
      copy_fwd_mask == line_fwd_mask && copy_fwd_data == line_fwd_data);

  // Replay the drain writes of every folded slot onto its raw read
  // The merge buffer writes the line after the read, so the slot data taken
  // in the capture cycle must equal the read with those writes once the
  // line has drained. A slot that read only a queued clean copy holds its
  // drain too, and the copy taken by the write-back buffer must match the
  // same replay.
  genvar s;
  generate
    for (s = 0; s < SNP_CREDITS; s++) begin : g_slot
      logic [`RBH_LINE_BITS-1:0] replay;
      logic [`RBH_LINE_BITS-1:0] replay_next;
      logic [`RBH_LINE_BITS-1:0] copy_data;
      logic                      copy_last;
      logic                      copy_kept;
      logic                      copy_taken;

      always_comb begin
        replay_next = cap_now[s] ? line_rdata : replay;
        for (int b = 0; b < BANKS; b++) begin
          if (smb_wr_gnt[b] && smb_wr_set[b*SET_W+:SET_W] == drain_set[s*SET_W+:SET_W] &&
              smb_wr_way[b*WAY_W+:WAY_W] == drain_way[s*WAY_W+:WAY_W]) begin
            replay_next[b*DATA_W+:DATA_W] = smb_wdata[b*DATA_W+:DATA_W];
          end
        end
      end

      always_ff @(posedge clk) begin
        if (fold[s]) begin
          replay <= replay_next;
        end
      end

      // Keep the clean copy of the last read that left the held entries out
      // Held entries drain with the slot but belong after the copy, so a read
      // that also takes them is checked against the line only.
      always_ff @(posedge clk) begin
        copy_last <= rst_n && copy_read[s] && !snp_lr_held;
        if (!rst_n) begin
          copy_kept <= 1'b0;
        end else if (cap_now[s]) begin
          copy_kept <= copy_last;
        end
        if (cap_now[s]) begin
          copy_data <= wb_line_rdata;
        end
      end

      assign copy_taken = cap_now[s] ? copy_last : copy_kept;

      a_fwd_equals_writes :
      assert property (@(posedge clk) disable iff (!rst_n)
          fold[s] && !cap_now[s] && !drain_busy[s] |-> replay == slot_data[s]);

      a_fwd_nothing_left :
      assert property (@(posedge clk) disable iff (!rst_n)
          fold[s] && cap_now[s] && !drain_busy[s] |-> snp_line_rdata == line_rdata);

      a_copy_equals_writes :
      assert property (@(posedge clk) disable iff (!rst_n)
          copy_taken && fold[s] && !cap_now[s] && !drain_busy[s] |-> replay == copy_data);

      a_copy_nothing_left :
      assert property (@(posedge clk) disable iff (!rst_n)
          copy_taken && fold[s] && cap_now[s] && !drain_busy[s] |-> wb_line_rdata == line_rdata);

      // Hold the drain of a copy read until its older entries have written
      a_copy_read_folds :
      assert property (@(posedge clk) disable iff (!rst_n) copy_read[s] |=> fold[s]);
    end
  endgenerate

endmodule

bind rbh_cache rbh_snoop_fwd_sva #(
    .SNP_CREDITS(SNP_CREDITS),
    .SET_W      (SET_W),
    .WAY_W      (WAY_W)
) u_snoop_fwd_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .line_rdata    (line_rdata),
    .snp_line_rdata(snp_line_rdata),
    .line_fwd_mask (line_fwd_mask),
    .copy_fwd_mask (copy_fwd_mask),
    .line_fwd_data (line_fwd_data),
    .copy_fwd_data (copy_fwd_data),
    .wb_line_rdata (wb_line_rdata),
    .snp_lr_req    (snp_lr_req),
    .snp_lr_held   (snp_lr_held),
    .snp_lr_gnt    (snp_lr_gnt),
    .smb_wr_gnt    (smb_wr_gnt),
    .smb_wr_set    (smb_wr_set),
    .smb_wr_way    (smb_wr_way),
    .smb_wdata     (smb_wdata),
    .cap_now       (u_snoop.cap_now),
    .copy_read     (u_snoop.snp_copy_read),
    .fold          (u_snoop.fold_reg),
    .drain_busy    (snp_drain_busy),
    .drain_set     (snp_drain_set),
    .drain_way     (snp_drain_way),
    .slot_data     (u_snoop.slot_data_reg)
);
