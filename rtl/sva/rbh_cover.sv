// Test-plan cover points
`include "rbh_defs.vh"

module rbh_cover #(
    parameter NUM_HARTS = 1,
    parameter SETS      = `RBH_SETS_DEF,
    parameter WAYS      = `RBH_WAYS_DEF,
    parameter MSHRS     = `RBH_MSHRS_DEF,
    parameter WBUF      = `RBH_WBUF_DEF,
    parameter SET_W     = $clog2(SETS),
    parameter MSHR_W    = $clog2(MSHRS),
    parameter TAG_W     = `RBH_LINE_W - SET_W
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire [             NUM_HARTS-1:0] s_ld_valid,
    input wire [             NUM_HARTS-1:0] s_ld_ready,
    input wire [             NUM_HARTS-1:0] s_st_valid,
    input wire [             NUM_HARTS-1:0] s_st_ready,
    input wire [   NUM_HARTS*`RBH_PA_W-1:0] s_st_addr,
    input wire [             NUM_HARTS-1:0] s_cmd_valid,
    input wire [             NUM_HARTS-1:0] s_cmd_ready,
    input wire [  NUM_HARTS*`RBH_CMD_W-1:0] s_cmd_op,
    input wire [             NUM_HARTS-1:0] m_evt_commit,
    input wire [             NUM_HARTS-1:0] m_evt_abort,
    input wire [NUM_HARTS*`RBH_CAUSE_W-1:0] m_evt_cause,
    input wire                              m_req_valid,
    input wire [         `RBH_REQ_OP_W-1:0] m_req_op,
    input wire [             NUM_HARTS-1:0] commit_point,
    input wire [             NUM_HARTS-1:0] abort_point,
    input wire [             NUM_HARTS-1:0] mshr_tx_busy,
    input wire [             NUM_HARTS-1:0] cap_det,
    input wire [           `RBH_LINE_W-1:0] cap_line,
    input wire [                 MSHRS-1:0] exp_data,
    input wire                              rfd_valid,
    input wire [                MSHR_W-1:0] rfd_id,
    input wire                              ldm_valid,
    input wire                              ldm_match,
    input wire                              ldm_park,
    input wire [           `RBH_LINE_W-1:0] ldm_line,
    input wire                              stm_valid,
    input wire                              stm_match,
    input wire                              stm_park,
    input wire [           `RBH_LINE_W-1:0] stm_line,
    input wire                              fill_upd_valid,
    input wire [                 SET_W-1:0] fill_upd_set,
    input wire                              sin_valid,
    input wire [         `RBH_SNP_OP_W-1:0] sin_op,
    input wire [            WAYS*TAG_W-1:0] snp_tag_rdata,
    input wire [                  WAYS-1:0] snp_st_valid,
    input wire [                  WAYS-1:0] snp_st_unique,
    input wire [                  WAYS-1:0] snp_st_dirty,
    input wire [           `RBH_LINE_W-1:0] wsq_line,
    input wire                              wsq_hit,
    input wire                              wsq_clean_copy,
    input wire                              snl_valid,
    input wire [                       1:0] coh_proto_err,
    input wire                              snp_proto_err,
    input wire                              mreq_valid,
    input wire                              wreq_valid,
    input wire                              mack_valid,
    input wire                              srsp_valid,
    input wire                              sdat_valid,
    input wire                              wdat_valid,
    input wire                              cc_alloc_valid,
    input wire [             NUM_HARTS-1:0] ld_xhart_det,
    input wire                              wklf_valid,
    input wire                              wklf_ok,
    input wire [        `RBH_WKF_WHY_W-1:0] wklf_why,
    input wire                              wksf_valid,
    input wire                              wksf_ok,
    input wire [        `RBH_WKF_WHY_W-1:0] wksf_why
);

  // Cover points read only parts of the wider buses.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam LINE_OFF = `RBH_LINE_OFF_W;

  // Follow a snoop to its P2 lookup, two cycles after the coherence engine
  // hands it over, where wsq_line holds its line.
  reg                     snoop_p1_reg;
  reg                     snoop_p2_reg;
  reg [`RBH_SNP_OP_W-1:0] snoop_op_p1_reg;
  reg [`RBH_SNP_OP_W-1:0] snoop_op_p2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      snoop_p1_reg <= 1'b0;
      snoop_p2_reg <= 1'b0;
    end else begin
      snoop_p1_reg <= sin_valid;
      snoop_p2_reg <= snoop_p1_reg;
    end
    snoop_op_p1_reg <= sin_op;
    snoop_op_p2_reg <= snoop_op_p1_reg;
  end

  // Find the line state the snoop sees
  reg [WAYS-1:0] snoop_match;
  reg            snoop_shared;
  reg            snoop_exclusive;
  reg            snoop_modified;

  always @* begin : b_snoop_state
    integer way;

    for (way = 0; way < WAYS; way = way + 1) begin
      snoop_match[way] = snp_st_valid[way] &&
          snp_tag_rdata[way*TAG_W+:TAG_W] == wsq_line[`RBH_LINE_W-1:SET_W];
    end
    snoop_shared    = |(snoop_match & ~snp_st_unique);
    snoop_exclusive = |(snoop_match & snp_st_unique & ~snp_st_dirty);
    snoop_modified  = |(snoop_match & snp_st_unique & snp_st_dirty);
  end

  wire snoop_shared_kind = snoop_p2_reg && snoop_op_p2_reg == `RBH_SNP_SHARED;
  wire snoop_inv_kind = snoop_p2_reg && snoop_op_p2_reg == `RBH_SNP_INVALIDATE;

  // Remember misses that were outstanding when their hart aborted
  reg [MSHRS-1:0] orphan_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      orphan_reg <= {MSHRS{1'b0}};
    end else begin
      if (|(abort_point & mshr_tx_busy)) begin
        orphan_reg <= orphan_reg | exp_data;
      end
      if (rfd_valid && orphan_reg[rfd_id]) begin
        orphan_reg[rfd_id] <= 1'b0;
      end
    end
  end

  // Track a capacity abort and a parked secondary miss until their set refills
  wire             secondary_park = (ldm_valid && ldm_match && ldm_park) ||
      (stm_valid && stm_match && stm_park);
  wire [SET_W-1:0] secondary_set = (ldm_valid && ldm_match && ldm_park) ?
      ldm_line[SET_W-1:0] : stm_line[SET_W-1:0];
  reg capacity_reg;
  reg [SET_W-1:0] capacity_set_reg;
  reg secondary_reg;
  reg [SET_W-1:0] secondary_set_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      capacity_reg  <= 1'b0;
      secondary_reg <= 1'b0;
    end else begin
      if (|cap_det) begin
        capacity_reg <= 1'b1;
      end else if (fill_upd_valid && fill_upd_set == capacity_set_reg) begin
        capacity_reg <= 1'b0;
      end
      if (secondary_park) begin
        secondary_reg <= 1'b1;
      end else if (fill_upd_valid && fill_upd_set == secondary_set_reg) begin
        secondary_reg <= 1'b0;
      end
    end
    if (|cap_det) begin
      capacity_set_reg <= cap_line[SET_W-1:0];
    end
    if (secondary_park) begin
      secondary_set_reg <= secondary_set;
    end
  end

  // Find the first cycle after reset
  reg in_reset_reg;

  always @(posedge clk) begin
    in_reset_reg <= !rst_n;
  end

  wire first_cycle = rst_n && in_reset_reg;

  // Internal state of the units
  // These are read by name from the bound cache body, because a port per
  // array entry would only copy the unit internals into the bind.
  wire [MSHRS-1:0] mshr_valid = u_mshr.entry_valid;
  wire [MSHRS*`RBH_SLOTS_DEF-1:0] mshr_slot_live = u_mshr.entry_slot_live;
  wire req_avail = u_coh.req_avail;
  wire rsp_avail = u_coh.rsp_avail;
  wire dat_avail = u_coh.dat_avail;
  wire wbuf_empty = u_wbuf.free_count == WBUF;
  wire wbuf_reserved = u_wbuf.rsv_reg > 1;
  wire wbuf_last_free = u_wbuf.free_count == 1;

  // Find an MSHR with every slot parked
  reg mshr_slots_full;

  always @* begin : b_mshr_slots
    integer entry;

    mshr_slots_full = 1'b0;
    for (entry = 0; entry < MSHRS; entry = entry + 1) begin
      if (mshr_valid[entry] &&
          &mshr_slot_live[entry*`RBH_SLOTS_DEF+:`RBH_SLOTS_DEF]) begin
        mshr_slots_full = 1'b1;
      end
    end
  end

  // Split an eviction cancel by the pipe that holds its line
  wire evict_cancel = u_mshr.u_alloc.e_cancel;
  wire [`RBH_LINE_W-1:0] evict_line = u_mshr.u_alloc.e_line;
  wire evict_by_load = evict_cancel &&
      ((u_mshr.u_alloc.l2_busy_reg && u_mshr.u_alloc.ld_l2_line == evict_line) ||
       (u_mshr.u_alloc.l3_busy_reg && u_mshr.u_alloc.l3_line_reg == evict_line));
  wire evict_by_store = evict_cancel &&
      ((u_mshr.u_alloc.st_s2_valid && u_mshr.u_alloc.st_s2_line == evict_line) ||
       (u_mshr.u_alloc.s3_busy_reg && u_mshr.u_alloc.s3_line_reg == evict_line));
  wire evict_by_snoop = evict_cancel &&
      ((u_mshr.u_alloc.p2_busy_reg && u_mshr.u_alloc.p2_line_reg == evict_line) ||
       (u_mshr.u_alloc.p3_busy_reg && u_mshr.u_alloc.p3_line_reg == evict_line));

  // Find a plain and a transactional merge entry on one doubleword
  localparam SMB_ENTRIES = `RBH_SMB_DEF;
  reg smb_mixed;

  always @* begin : b_smb_mixed
    integer first;
    integer second;

    smb_mixed = 1'b0;
    for (first = 0; first < SMB_ENTRIES; first = first + 1) begin
      for (second = 0; second < SMB_ENTRIES; second = second + 1) begin
        if (u_smb.valid_reg[first] && u_smb.valid_reg[second] &&
            !u_smb.tx_reg[first] && u_smb.tx_reg[second] &&
            u_smb.set_reg[first] == u_smb.set_reg[second] &&
            u_smb.way_reg[first] == u_smb.way_reg[second] &&
            u_smb.dw_reg[first] == u_smb.dw_reg[second]) begin
          smb_mixed = 1'b1;
        end
      end
    end
  end

  // Sequencer state of hart 0
  localparam [1:0] TX_IDLE = 2'd0;
  localparam [1:0] TX_ACTIVE = 2'd1;
  localparam [1:0] TX_ABORTED = 2'd2;

  wire [1:0] tx_state = g_hart[0].u_txctl.state_reg;
  wire [3:0] tx_depth = g_hart[0].u_txctl.depth_reg;
  wire tx_live = g_hart[0].u_txctl.live;
  wire tx_committing = g_hart[0].u_txctl.pending_reg || g_hart[0].u_txctl.commit_reg;
  wire state_idle = tx_state == TX_IDLE;
  wire state_active = tx_live && !tx_committing && tx_depth != `RBH_MAX_DEPTH;
  wire state_depth15 = tx_live && !tx_committing && tx_depth == `RBH_MAX_DEPTH;
  wire state_hold = tx_state == TX_ACTIVE && tx_committing;
  wire state_aborted = tx_state == TX_ABORTED;
  wire [`RBH_CMD_W-1:0] cmd0 = s_cmd_op[`RBH_CMD_W-1:0];
  wire cmd_begin = s_cmd_valid[0] && cmd0 == `RBH_CMD_TBEGIN;
  wire cmd_commit = s_cmd_valid[0] && cmd0 == `RBH_CMD_TCOMMIT;
  wire cmd_abort = s_cmd_valid[0] && cmd0 == `RBH_CMD_TABORT;
  wire cmd_ack = s_cmd_valid[0] && cmd0 == `RBH_CMD_TACK;

  // Abort sources of hart 0 in one cycle
  wire hit_conflict = g_hart[0].u_txctl.conflict_hit;
  wire hit_capacity = g_hart[0].u_txctl.capacity_hit;
  wire hit_uncache = g_hart[0].u_txctl.uncache_hit;
  wire hit_interrupt = g_hart[0].u_txctl.interrupt_hit;
  wire hit_nesting = g_hart[0].u_txctl.nesting_hit;
  wire hit_explicit = g_hart[0].u_txctl.explicit_hit;

  // Keep snoop and event history around hart 0 events
  reg [6:1] snoop_history_reg;
  reg [2:1] commit_history_reg;
  reg [2:1] abort_history_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      snoop_history_reg  <= 6'd0;
      commit_history_reg <= 2'd0;
      abort_history_reg  <= 2'd0;
    end else begin
      snoop_history_reg  <= {snoop_history_reg[5:1], sin_valid};
      commit_history_reg <= {commit_history_reg[1], m_evt_commit[0]};
      abort_history_reg  <= {abort_history_reg[1], m_evt_abort[0]};
    end
  end

  // Corner cases
  cp_snoop_commit_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_p2_reg && |commit_point);

  cp_refill_after_abort :
  cover property (@(posedge clk) disable iff (!rst_n) rfd_valid && orphan_reg[rfd_id]);

  cp_snoop_clean_copy :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_p2_reg && wsq_hit && wsq_clean_copy);

  cp_capacity_secondary_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      capacity_reg && secondary_reg && capacity_set_reg == secondary_set_reg);

  // Abort causes of hart 0
  wire [`RBH_CAUSE_W-1:0] cause0 = m_evt_cause[`RBH_CAUSE_W-1:0];

  cp_abort_conflict :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_evt_abort[0] && cause0 == `RBH_CAUSE_CONFLICT);

  cp_abort_capacity :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_evt_abort[0] && cause0 == `RBH_CAUSE_CAPACITY);

  cp_abort_uncacheable :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_evt_abort[0] && cause0 == `RBH_CAUSE_UNCACHE);

  cp_abort_interrupt :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_evt_abort[0] && cause0 == `RBH_CAUSE_INTERRUPT);

  cp_abort_nesting :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_evt_abort[0] && cause0 == `RBH_CAUSE_NESTING);

  cp_abort_explicit :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_evt_abort[0] && cause0 == `RBH_CAUSE_EXPLICIT);

  // Request kinds
  cp_req_read_shared :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && m_req_op == `RBH_REQ_READ_SHARED);

  cp_req_read_unique :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && m_req_op == `RBH_REQ_READ_UNIQUE);

  cp_req_upgrade :
  cover property (@(posedge clk) disable iff (!rst_n) m_req_valid && m_req_op == `RBH_REQ_UPGRADE);

  cp_req_writeback_release :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && m_req_op == `RBH_REQ_WB_RELEASE);

  cp_req_writeback_keep :
  cover property (@(posedge clk) disable iff (!rst_n) m_req_valid && m_req_op == `RBH_REQ_WB_KEEP);

  cp_req_evict :
  cover property (@(posedge clk) disable iff (!rst_n) m_req_valid && m_req_op == `RBH_REQ_EVICT);

  // Snoop kinds against line states
  cp_snp_shared_on_i :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_shared_kind && !(|snoop_match));

  cp_snp_shared_on_s :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_shared_kind && snoop_shared);

  cp_snp_shared_on_e :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_shared_kind && snoop_exclusive);

  cp_snp_shared_on_m :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_shared_kind && snoop_modified);

  cp_snp_invalidate_on_i :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_inv_kind && !(|snoop_match));

  cp_snp_invalidate_on_s :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_inv_kind && snoop_shared);

  cp_snp_invalidate_on_e :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_inv_kind && snoop_exclusive);

  cp_snp_invalidate_on_m :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_inv_kind && snoop_modified);

  // Accept a request in the first cycle after reset
  cp_first_cycle_load :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_cycle && s_ld_valid[0] && s_ld_ready[0]);

  cp_first_cycle_store :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_cycle && s_st_valid[0] && s_st_ready[0]);

  cp_first_cycle_command :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_cycle && s_cmd_valid[0] && s_cmd_ready[0]);

  // MSHR occupancy
  cp_mshr_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) &mshr_valid);

  cp_mshr_five_parked :
  cover property (@(posedge clk) disable iff (!rst_n) mshr_slots_full);

  cp_upgrade_lost_copy :
  cover property (@(posedge clk) disable iff (!rst_n) snl_valid);

  // Protocol errors
  cp_proto_err_data :
  cover property (@(posedge clk) disable iff (!rst_n) coh_proto_err[0]);

  cp_proto_err_response :
  cover property (@(posedge clk) disable iff (!rst_n) coh_proto_err[1]);

  cp_proto_err_snoop :
  cover property (@(posedge clk) disable iff (!rst_n) snp_proto_err);

  // Credit counters at zero with a message waiting
  cp_credit_req_empty :
  cover property (@(posedge clk) disable iff (!rst_n) !req_avail && (mreq_valid || wreq_valid));

  cp_credit_rsp_empty :
  cover property (@(posedge clk) disable iff (!rst_n) !rsp_avail && (mack_valid || srsp_valid));

  cp_credit_dat_empty :
  cover property (@(posedge clk) disable iff (!rst_n) !dat_avail && (sdat_valid || wdat_valid));

  // Eviction cancelled by a hit
  cp_evict_cancel_load :
  cover property (@(posedge clk) disable iff (!rst_n) evict_by_load);

  cp_evict_cancel_store :
  cover property (@(posedge clk) disable iff (!rst_n) evict_by_store);

  cp_evict_cancel_snoop :
  cover property (@(posedge clk) disable iff (!rst_n) evict_by_snoop);

  // Clean-copy push against the write-back buffer
  cp_clean_copy_wbuf_free :
  cover property (@(posedge clk) disable iff (!rst_n) cc_alloc_valid && wbuf_empty);

  cp_clean_copy_wbuf_reserved :
  cover property (@(posedge clk) disable iff (!rst_n) cc_alloc_valid && wbuf_reserved);

  cp_clean_copy_wbuf_fills :
  cover property (@(posedge clk) disable iff (!rst_n) cc_alloc_valid && wbuf_last_free);

  // Merge buffer and nesting
  cp_smb_plain_and_tx :
  cover property (@(posedge clk) disable iff (!rst_n) smb_mixed);

  cp_nesting_depth_15 :
  cover property (@(posedge clk) disable iff (!rst_n) tx_depth == `RBH_MAX_DEPTH);

  cp_nesting_sixteenth_begin :
  cover property (@(posedge clk) disable iff (!rst_n) hit_nesting);

  // Every command in every transaction state of hart 0
  cp_cmd_tbegin_idle :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_begin && state_idle);

  cp_cmd_tbegin_active :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_begin && state_active);

  cp_cmd_tbegin_depth15 :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_begin && state_depth15);

  cp_cmd_tbegin_hold :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_begin && state_hold);

  cp_cmd_tbegin_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_begin && state_aborted);

  cp_cmd_tcommit_idle :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_commit && state_idle);

  cp_cmd_tcommit_active :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_commit && state_active);

  cp_cmd_tcommit_depth15 :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_commit && state_depth15);

  cp_cmd_tcommit_hold :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_commit && state_hold);

  cp_cmd_tcommit_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_commit && state_aborted);

  cp_cmd_tabort_idle :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_abort && state_idle);

  cp_cmd_tabort_active :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_abort && state_active);

  cp_cmd_tabort_depth15 :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_abort && state_depth15);

  cp_cmd_tabort_hold :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_abort && state_hold);

  cp_cmd_tabort_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_abort && state_aborted);

  cp_cmd_tack_idle :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_ack && state_idle);

  cp_cmd_tack_active :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_ack && state_active);

  cp_cmd_tack_depth15 :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_ack && state_depth15);

  cp_cmd_tack_hold :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_ack && state_hold);

  cp_cmd_tack_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_ack && state_aborted);

  // Pairs of abort sources in one cycle
  cp_abort_pair_conflict_capacity :
  cover property (@(posedge clk) disable iff (!rst_n) hit_conflict && hit_capacity);

  cp_abort_pair_conflict_uncache :
  cover property (@(posedge clk) disable iff (!rst_n) hit_conflict && hit_uncache);

  cp_abort_pair_conflict_interrupt :
  cover property (@(posedge clk) disable iff (!rst_n) hit_conflict && hit_interrupt);

  cp_abort_pair_conflict_nesting :
  cover property (@(posedge clk) disable iff (!rst_n) hit_conflict && hit_nesting);

  cp_abort_pair_conflict_explicit :
  cover property (@(posedge clk) disable iff (!rst_n) hit_conflict && hit_explicit);

  cp_abort_pair_capacity_uncache :
  cover property (@(posedge clk) disable iff (!rst_n) hit_capacity && hit_uncache);

  cp_abort_pair_capacity_interrupt :
  cover property (@(posedge clk) disable iff (!rst_n) hit_capacity && hit_interrupt);

  cp_abort_pair_capacity_nesting :
  cover property (@(posedge clk) disable iff (!rst_n) hit_capacity && hit_nesting);

  cp_abort_pair_capacity_explicit :
  cover property (@(posedge clk) disable iff (!rst_n) hit_capacity && hit_explicit);

  cp_abort_pair_uncache_interrupt :
  cover property (@(posedge clk) disable iff (!rst_n) hit_uncache && hit_interrupt);

  cp_abort_pair_uncache_nesting :
  cover property (@(posedge clk) disable iff (!rst_n) hit_uncache && hit_nesting);

  cp_abort_pair_uncache_explicit :
  cover property (@(posedge clk) disable iff (!rst_n) hit_uncache && hit_explicit);

  cp_abort_pair_interrupt_nesting :
  cover property (@(posedge clk) disable iff (!rst_n) hit_interrupt && hit_nesting);

  cp_abort_pair_interrupt_explicit :
  cover property (@(posedge clk) disable iff (!rst_n) hit_interrupt && hit_explicit);

  cp_abort_pair_nesting_explicit :
  cover property (@(posedge clk) disable iff (!rst_n) hit_nesting && hit_explicit);

  // Snoops accepted around commit and abort events
  cp_snoop_commit_minus6 :
  cover property (@(posedge clk) disable iff (!rst_n) m_evt_commit[0] && snoop_history_reg[6]);

  cp_snoop_commit_minus5 :
  cover property (@(posedge clk) disable iff (!rst_n) m_evt_commit[0] && snoop_history_reg[5]);

  cp_snoop_commit_minus4 :
  cover property (@(posedge clk) disable iff (!rst_n) m_evt_commit[0] && snoop_history_reg[4]);

  cp_snoop_commit_minus3 :
  cover property (@(posedge clk) disable iff (!rst_n) m_evt_commit[0] && snoop_history_reg[3]);

  cp_snoop_commit_minus2 :
  cover property (@(posedge clk) disable iff (!rst_n) m_evt_commit[0] && snoop_history_reg[2]);

  cp_snoop_commit_minus1 :
  cover property (@(posedge clk) disable iff (!rst_n) m_evt_commit[0] && snoop_history_reg[1]);

  cp_snoop_commit_at_event :
  cover property (@(posedge clk) disable iff (!rst_n) m_evt_commit[0] && sin_valid);

  cp_snoop_commit_plus1 :
  cover property (@(posedge clk) disable iff (!rst_n) sin_valid && commit_history_reg[1]);

  cp_snoop_commit_plus2 :
  cover property (@(posedge clk) disable iff (!rst_n) sin_valid && commit_history_reg[2]);

  cp_snoop_abort_minus6 :
  cover property (@(posedge clk) disable iff (!rst_n) m_evt_abort[0] && snoop_history_reg[6]);

  cp_snoop_abort_minus5 :
  cover property (@(posedge clk) disable iff (!rst_n) m_evt_abort[0] && snoop_history_reg[5]);

  cp_snoop_abort_minus4 :
  cover property (@(posedge clk) disable iff (!rst_n) m_evt_abort[0] && snoop_history_reg[4]);

  cp_snoop_abort_minus3 :
  cover property (@(posedge clk) disable iff (!rst_n) m_evt_abort[0] && snoop_history_reg[3]);

  cp_snoop_abort_minus2 :
  cover property (@(posedge clk) disable iff (!rst_n) m_evt_abort[0] && snoop_history_reg[2]);

  cp_snoop_abort_minus1 :
  cover property (@(posedge clk) disable iff (!rst_n) m_evt_abort[0] && snoop_history_reg[1]);

  cp_snoop_abort_at_event :
  cover property (@(posedge clk) disable iff (!rst_n) m_evt_abort[0] && sin_valid);

  cp_snoop_abort_plus1 :
  cover property (@(posedge clk) disable iff (!rst_n) sin_valid && abort_history_reg[1]);

  cp_snoop_abort_plus2 :
  cover property (@(posedge clk) disable iff (!rst_n) sin_valid && abort_history_reg[2]);

  // Accept stores of both harts to one line in one cycle
  generate
    if (NUM_HARTS > 1) begin : g_smt2
      wire [`RBH_LINE_W-1:0] line0 = s_st_addr[LINE_OFF+:`RBH_LINE_W];
      wire [`RBH_LINE_W-1:0] line1 = s_st_addr[`RBH_PA_W+LINE_OFF+:`RBH_LINE_W];

      cp_smt2_same_line_stores :
      cover property (@(posedge clk) disable iff (!rst_n)
          &(s_st_valid & s_st_ready) && line0 == line1);

      // Split the store checks by the other hart's bit that they hit
      wire store_check = u_stpipe.s2_xdet;
      wire store_beside_load = store_check && u_stpipe.g_xhart.l2_other;
      wire store_on_write = store_check && u_stpipe.s2_xw;
      wire store_on_read = store_check && !u_stpipe.s2_xw && !u_stpipe.g_xhart.l2_other;

      cp_smt2_abort_load_on_write :
      cover property (@(posedge clk) disable iff (!rst_n) |ld_xhart_det);

      cp_smt2_abort_store_on_read :
      cover property (@(posedge clk) disable iff (!rst_n) store_on_read);

      cp_smt2_abort_store_on_write :
      cover property (@(posedge clk) disable iff (!rst_n) store_on_write);

      cp_smt2_abort_store_beside_load :
      cover property (@(posedge clk) disable iff (!rst_n) store_beside_load);

      cp_smt2_abort_store_miss_signature :
      cover property (@(posedge clk) disable iff (!rst_n) u_stpipe.stq_det);

      // Find a woken request whose line is gone
      wire load_woken_absent = wklf_valid && !wklf_ok && wklf_why == `RBH_WKF_ABSENT;
      wire store_woken_absent = wksf_valid && !wksf_ok && wksf_why == `RBH_WKF_ABSENT;

      cp_smt2_woken_line_invalid :
      cover property (@(posedge clk) disable iff (!rst_n) load_woken_absent || store_woken_absent);
    end
  endgenerate

  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind rbh_cache rbh_cover #(
    .NUM_HARTS(NUM_HARTS),
    .SETS     (SETS),
    .WAYS     (WAYS),
    .MSHRS    (MSHRS),
    .WBUF     (WBUF)
) u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_ld_valid    (s_ld_valid),
    .s_ld_ready    (s_ld_ready),
    .s_st_valid    (s_st_valid),
    .s_st_ready    (s_st_ready),
    .s_st_addr     (s_st_addr),
    .s_cmd_valid   (s_cmd_valid),
    .s_cmd_ready   (s_cmd_ready),
    .s_cmd_op      (s_cmd_op),
    .m_evt_commit  (m_evt_commit),
    .m_evt_abort   (m_evt_abort),
    .m_evt_cause   (m_evt_cause),
    .m_req_valid   (m_req_valid),
    .m_req_op      (m_req_op),
    .commit_point  (commit_point),
    .abort_point   (abort_point),
    .mshr_tx_busy  (mshr_tx_busy),
    .cap_det       (cap_det),
    .cap_line      (cap_line),
    .exp_data      (exp_data),
    .rfd_valid     (rfd_valid),
    .rfd_id        (rfd_id),
    .ldm_valid     (ldm_valid),
    .ldm_match     (ldm_match),
    .ldm_park      (ldm_park),
    .ldm_line      (ldm_line),
    .stm_valid     (stm_valid),
    .stm_match     (stm_match),
    .stm_park      (stm_park),
    .stm_line      (stm_line),
    .fill_upd_valid(fill_upd_valid),
    .fill_upd_set  (fill_upd_set),
    .sin_valid     (sin_valid),
    .sin_op        (sin_op),
    .snp_tag_rdata (snp_tag_rdata),
    .snp_st_valid  (snp_st_valid),
    .snp_st_unique (snp_st_unique),
    .snp_st_dirty  (snp_st_dirty),
    .wsq_line      (wsq_line),
    .wsq_hit       (wsq_hit),
    .wsq_clean_copy(wsq_clean_copy),
    .snl_valid     (snl_valid),
    .coh_proto_err (coh_proto_err),
    .snp_proto_err (snp_proto_err),
    .mreq_valid    (mreq_valid),
    .wreq_valid    (wreq_valid),
    .mack_valid    (mack_valid),
    .srsp_valid    (srsp_valid),
    .sdat_valid    (sdat_valid),
    .wdat_valid    (wdat_valid),
    .cc_alloc_valid(cc_alloc_valid),
    .ld_xhart_det  (ld_xhart_det),
    .wklf_valid    (wklf_valid),
    .wklf_ok       (wklf_ok),
    .wklf_why      (wklf_why),
    .wksf_valid    (wksf_valid),
    .wksf_ok       (wksf_ok),
    .wksf_why      (wksf_why)
);
