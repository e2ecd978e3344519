// Load pipeline unit testbench
`include "rbh_defs.vh"

// Model indices are plain ints, so most of their bits are never read
/* verilator lint_off UNUSEDSIGNAL */

module tb_rbh_ldpipe;

  parameter int HARTS = 2;

  localparam int SETS = `RBH_SETS_DEF;
  localparam int WAYS = `RBH_WAYS_DEF;
  localparam int MSHRS = `RBH_MSHRS_DEF;
  localparam int SET_W = $clog2(SETS);
  localparam int WAY_W = $clog2(WAYS);
  localparam int TAG_W = `RBH_LINE_W - SET_W;
  localparam int MSHR_W = $clog2(MSHRS);
  localparam int LINE_W = `RBH_LINE_W;
  localparam int DWA_W = `RBH_DWA_W;
  localparam int PA_W = `RBH_PA_W;
  localparam int DATA_W = `RBH_DATA_W;
  localparam int CTAG_W = `RBH_CTAG_W;
  localparam int TAGS = 1 << CTAG_W;
  localparam int QUEUE_DEPTH = 4;
  localparam int STORES = 4;
  localparam int ENTRIES = 4;
  localparam int SLOTS = `RBH_SLOTS_DEF;
  localparam int POOL_SETS = 4;
  localparam int POOL_TAGS = 6;
  localparam int MAX_OUTSTANDING = 16;

  localparam int IDLE = 0;
  localparam int ACTIVE = 1;
  localparam int ABORTED = 2;

  localparam int WAIT_FILL = 0;
  localparam int WRITE_FILL = 1;
  localparam int VALID_FILL = 2;
  localparam int WAKING = 3;

  // Declare the DUT ports
  logic                    clk;
  logic                    rst_n;
  logic [       HARTS-1:0] s_ld_valid;
  logic [       HARTS-1:0] s_ld_ready;
  logic [  HARTS*PA_W-1:0] s_ld_addr;
  logic [     HARTS*8-1:0] s_ld_be;
  logic [HARTS*CTAG_W-1:0] s_ld_tag;
  logic [       HARTS-1:0] s_ld_tx;
  logic [       HARTS-1:0] s_ld_uc;
  logic [       HARTS-1:0] m_ldr_valid;
  logic [HARTS*CTAG_W-1:0] m_ldr_tag;
  logic [HARTS*DATA_W-1:0] m_ldr_data;
  logic [       HARTS-1:0] m_ldr_err;
  logic [       HARTS-1:0] tx_active;
  logic [       HARTS-1:0] tx_aborted;
  logic [       HARTS-1:0] port_hold;
  logic [       HARTS-1:0] abort_point;
  logic [       HARTS-1:0] uc_det;
  logic [      LINE_W-1:0] uc_line;
  logic [       HARTS-1:0] xhart_det;
  logic [      LINE_W-1:0] xhart_line;
  logic                    ld_tag_req;
  logic [       SET_W-1:0] ld_tag_set;
  logic                    ld_tag_gnt;
  logic [  WAYS*TAG_W-1:0] ld_tag_rdata;
  logic                    ld_bank_req;
  logic [       SET_W-1:0] ld_bank_set;
  logic [             2:0] ld_bank_idx;
  logic                    ld_bank_gnt;
  logic [ WAYS*DATA_W-1:0] ld_bank_rdata;
  logic [       SET_W-1:0] ld_st_set;
  logic [        WAYS-1:0] ld_st_valid;
  logic [  HARTS*WAYS-1:0] ld_st_w;
  logic                    ld_upd_valid;
  logic [       SET_W-1:0] ld_upd_set;
  logic [       WAY_W-1:0] ld_upd_way;
  logic [       HARTS-1:0] ld_upd_rset;
  logic                    ldchk_valid;
  logic                    ldchk_fresh;
  logic [ `RBH_HART_W-1:0] ldchk_hart;
  logic [       DWA_W-1:0] ldchk_dwa;
  logic [             7:0] ldchk_be;
  logic [             3:0] ldchk_hold;
  logic                    ldchk_hit;
  logic                    fwd_valid;
  logic [       SET_W-1:0] fwd_set;
  logic [             2:0] fwd_dw;
  logic [       SET_W-1:0] fwd_set_q;
  logic [             2:0] fwd_dw_q;
  logic [        WAYS-1:0] fwd_way_oh;
  logic [             7:0] fwd_mask;
  logic [      DATA_W-1:0] fwd_data;
  logic                    l2_hit_valid;
  logic [       SET_W-1:0] l2_hit_set;
  logic [       WAY_W-1:0] l2_hit_way;
  logic [      LINE_W-1:0] l2_hit_line;
  logic                    l2_hit_tx;
  logic [ `RBH_HART_W-1:0] l2_hit_hart;
  logic                    ldm_valid;
  logic                    ldm_miss;
  logic [      LINE_W-1:0] ldm_line;
  logic [  `RBH_ACC_W-1:0] ldm_acc;
  logic                    ldm_match;
  logic                    ldm_park;
  logic                    wk_valid;
  logic [      LINE_W-1:0] wk_line;
  logic [  `RBH_ACC_W-1:0] wk_acc;
  logic [      MSHR_W-1:0] wk_id;
  logic [             2:0] wk_slot;
  logic                    wkf_valid;
  logic [      MSHR_W-1:0] wkf_id;
  logic [             2:0] wkf_slot;
  logic                    wkf_ok;

  rbh_ldpipe #(
      .NUM_HARTS(HARTS),
      .SETS     (SETS),
      .WAYS     (WAYS),
      .MSHRS    (MSHRS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_ld_valid    (s_ld_valid),
      .s_ld_ready    (s_ld_ready),
      .s_ld_addr     (s_ld_addr),
      .s_ld_be       (s_ld_be),
      .s_ld_tag      (s_ld_tag),
      .s_ld_tx       (s_ld_tx),
      .s_ld_uc       (s_ld_uc),
      .m_ldr_valid   (m_ldr_valid),
      .m_ldr_tag     (m_ldr_tag),
      .m_ldr_data    (m_ldr_data),
      .m_ldr_err     (m_ldr_err),
      .tx_active     (tx_active),
      .tx_aborted    (tx_aborted),
      .port_hold     (port_hold),
      .abort_point   (abort_point),
      .uc_det        (uc_det),
      .uc_line       (uc_line),
      .xhart_det     (xhart_det),
      .xhart_line    (xhart_line),
      .ld_tag_req    (ld_tag_req),
      .ld_tag_fresh  (),
      .ld_tag_woken  (),
      .ld_tag_set    (ld_tag_set),
      .ld_tag_hart_oh(),
      .ld_tag_dwa    (),
      .ld_tag_gnt    (ld_tag_gnt),
      .ld_tag_rdata  (ld_tag_rdata),
      .ld_bank_req   (ld_bank_req),
      .ld_bank_set   (ld_bank_set),
      .ld_bank_idx   (ld_bank_idx),
      .ld_bank_gnt   (ld_bank_gnt),
      .ld_bank_rdata (ld_bank_rdata),
      .ld_st_set     (ld_st_set),
      .ld_st_valid   (ld_st_valid),
      .ld_st_w       (ld_st_w),
      .ld_upd_valid  (ld_upd_valid),
      .ld_upd_set    (ld_upd_set),
      .ld_upd_way    (ld_upd_way),
      .ld_upd_rset   (ld_upd_rset),
      .ldchk_valid   (ldchk_valid),
      .ldchk_fresh   (ldchk_fresh),
      .ldchk_late    (),
      .ldchk_hart    (ldchk_hart),
      .ldchk_dwa     (ldchk_dwa),
      .ldchk_be      (ldchk_be),
      .ldchk_hold    (ldchk_hold),
      .ldchk_same_dw (),
      .ldchk_hit     (ldchk_hit),
      .stchk_dwa     ('0),
      .hold_live     ('0),
      .hold_push     ('0),
      .hold_pop      ('0),
      .fwd_valid     (fwd_valid),
      .fwd_set       (fwd_set),
      .fwd_dw        (fwd_dw),
      .fwd_way_oh    (fwd_way_oh),
      .fwd_mask      (fwd_mask),
      .fwd_data      (fwd_data),
      .l2_hit_valid  (l2_hit_valid),
      .l2_hit_set    (l2_hit_set),
      .l2_hit_way    (l2_hit_way),
      .l2_hit_line   (l2_hit_line),
      .l2_hit_tx     (l2_hit_tx),
      .l2_hit_hart   (l2_hit_hart),
      .ldm_valid     (ldm_valid),
      .ldm_miss      (ldm_miss),
      .ldm_line      (ldm_line),
      .ldm_acc       (ldm_acc),
      .ldm_match     (ldm_match),
      .ldm_park      (ldm_park),
      .wk_valid      (wk_valid),
      .wk_line       (wk_line),
      .wk_acc        (wk_acc),
      .wk_id         (wk_id),
      .wk_slot       (wk_slot),
      .wkf_valid     (wkf_valid),
      .wkf_id        (wkf_id),
      .wkf_slot      (wkf_slot),
      .wkf_ok        (wkf_ok),
      .stblk_valid   (1'b0),
      .stblk_hart    ('0),
      .stblk_dwa     ('0),
      .stblk_be      ('0),
      .stblk_slot    ('0),
      .stblk_direct  (1'b0),
      .stblk_hit     ()
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Draw random numbers from a fixed-seed xorshift
  longint unsigned rng_state;

  function automatic longint unsigned rnd64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int rnd(int n);
    longint unsigned value = rnd64();
    if (n <= 0) return 0;
    return int'(value % longint'(n));
  endfunction

  function automatic bit chance(int percent);
    return rnd(100) < percent;
  endfunction

  function automatic bit chance_pm(int permille);
    return rnd(1000) < permille;
  endfunction

  function automatic logic [63:0] line_data(logic [LINE_W-1:0] line, int dw, int salt);
    logic [63:0] x;
    x = ({26'd0, line} * 64'h9E3779B97F4A7C15) ^ (64'(dw) << 56) ^ (64'(salt) * 64'hC2B2AE3D27D4EB4F);
    x ^= x >> 29;
    x *= 64'hBF58476D1CE4E5B9;
    x ^= x >> 32;
    return x;
  endfunction

  function automatic logic [63:0] byte_mask(logic [7:0] be);
    logic [63:0] mask;
    for (int b = 0; b < 8; b++) mask[b*8+:8] = {8{be[b]}};
    return mask;
  endfunction

  // Build lines from a small pool
  int pool_set[POOL_SETS] = '{0, 1, 5, 127};
  logic [TAG_W-1:0] pool_tag[POOL_TAGS] = '{
      31'h0,
      31'h1,
      31'h2,
      31'h2AAA_AAAA,
      31'h7FFF_FFFF,
      31'h0123_4567
  };

  function automatic logic [LINE_W-1:0] pool_line(int index);
    return {pool_tag[index%POOL_TAGS], 7'(pool_set[index/POOL_TAGS])};
  endfunction

  // Model the tag, data and state arrays
  logic [TAG_W-1:0] tag_mem[SETS][WAYS];
  bit line_valid[SETS][WAYS];
  bit line_w[HARTS][SETS][WAYS];
  logic [63:0] data_mem[SETS][WAYS][8];
  logic [7:0] fwd_mask_mem[SETS][WAYS][8];
  logic [63:0] fwd_data_mem[SETS][WAYS][8];
  int fill_salt;

  function automatic int find_way(logic [LINE_W-1:0] line);
    int set = int'(line[SET_W-1:0]);
    for (int w = 0; w < WAYS; w++) begin
      if (line_valid[set][w] && tag_mem[set][w] == line[LINE_W-1:SET_W]) return w;
    end
    return -1;
  endfunction

  function automatic bit other_w(int hart, int set, int way);
    for (int g = 0; g < HARTS; g++) begin
      if (g != hart && line_w[g][set][way]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit any_w(int set, int way);
    for (int g = 0; g < HARTS; g++) begin
      if (line_w[g][set][way]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic clear_location(int set, int way);
    line_valid[set][way] = 1'b0;
    for (int g = 0; g < HARTS; g++) line_w[g][set][way] = 1'b0;
    for (int dw = 0; dw < 8; dw++) fwd_mask_mem[set][way][dw] = 8'h00;
  endtask

  // Model stores in flight for the store check
  typedef struct {
    bit valid;
    logic [DWA_W-1:0] dwa;
    logic [7:0] be;
    logic [63:0] data;
    bit tx;
    int life;
  } store_t;
  store_t stores[HARTS][STORES];

  // Model MSHR entries and their slots
  typedef struct {
    bit valid;
    bit inflight;
    int hart;
    logic [CTAG_W-1:0] tag;
    bit tx;
    logic [2:0] dw;
    logic [7:0] be;
  } slot_t;
  bit ent_valid[ENTRIES];
  logic [LINE_W-1:0] ent_line[ENTRIES];
  int ent_state[ENTRIES];
  int ent_timer[ENTRIES];
  int ent_way[ENTRIES];
  int ent_used[ENTRIES];
  slot_t ent_slot[ENTRIES][SLOTS];

  function automatic logic [MSHR_W-1:0] mshr_id(int entry);
    return MSHR_W'(entry * 4 + 1);
  endfunction

  // Configure each test
  int cfg_hart_mask;
  int cfg_load_pct;
  int cfg_gnt_pct;
  int cfg_store_pct;
  int cfg_begin_pm;
  int cfg_abort_pm;
  int cfg_commit_pct;
  int cfg_stale_pct;
  int cfg_uc_pct;
  int cfg_evict_pm;
  int cfg_park_pct;
  int cfg_hold_pct;
  int cfg_entries;
  bit cfg_tx_stores;
  bit generate_on;

  // Roll grants and parking per cycle
  bit tag_gnt_roll;
  bit bank_gnt_roll;
  bit park_roll;
  bit fill_busy;
  int fill_owner;

  // Keep the forwarding address, sent a cycle ahead of its lookup
  always_ff @(posedge clk) begin
    fwd_set_q <= fwd_set;
    fwd_dw_q  <= fwd_dw;
  end

  // Answer the pipe within the cycle
  always_comb begin
    int match_index;
    int live_entries;
    ld_tag_gnt  = ld_tag_req & tag_gnt_roll & ~fill_busy;
    ld_bank_gnt = ld_bank_req & bank_gnt_roll & ~fill_busy;

    ldchk_hit   = 1'b0;
    if (ldchk_valid && int'(ldchk_hart) < HARTS) begin
      for (int s = 0; s < STORES; s++) begin
        if (stores[ldchk_hart][s].valid && stores[ldchk_hart][s].dwa == ldchk_dwa
            && (stores[ldchk_hart][s].be & ldchk_be) != 8'h00)
          ldchk_hit = 1'b1;
      end
    end

    for (int w = 0; w < WAYS; w++) begin
      ld_st_valid[w] = line_valid[ld_st_set][w];
      for (int g = 0; g < HARTS; g++) ld_st_w[g*WAYS+w] = line_w[g][ld_st_set][w];
    end

    fwd_mask = 8'h00;
    fwd_data = 64'h0;
    if (fwd_valid && $onehot(fwd_way_oh)) begin
      for (int w = 0; w < WAYS; w++) begin
        if (fwd_way_oh[w]) begin
          fwd_mask = fwd_mask_mem[fwd_set_q][w][fwd_dw_q];
          fwd_data = fwd_data_mem[fwd_set_q][w][fwd_dw_q];
        end
      end
    end

    ldm_match = 1'b0;
    ldm_park = 1'b0;
    match_index = 0;
    live_entries = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (ent_valid[e]) live_entries++;
      if (ent_valid[e] && ent_line[e] == ldm_line) begin
        ldm_match   = ldm_valid;
        match_index = e;
      end
    end
    if (ldm_valid && ldm_match) ldm_park = park_roll && ent_used[match_index] < SLOTS;
    else if (ldm_valid && ldm_miss) ldm_park = park_roll && live_entries < cfg_entries;
  end

  // Return RAM data the cycle after a grant
  logic [ WAYS*TAG_W-1:0] tag_rdata_reg;
  logic [WAYS*DATA_W-1:0] bank_rdata_reg;
  assign ld_tag_rdata  = tag_rdata_reg;
  assign ld_bank_rdata = bank_rdata_reg;

  // Drive core requests
  bit req_valid[HARTS];
  logic [PA_W-1:0] req_addr[HARTS];
  logic [7:0] req_be[HARTS];
  logic [CTAG_W-1:0] req_tag[HARTS];
  bit req_tx[HARTS];
  bit req_uc[HARTS];

  always_comb begin
    for (int h = 0; h < HARTS; h++) begin
      s_ld_valid[h] = req_valid[h];
      s_ld_addr[h*PA_W+:PA_W] = req_addr[h];
      s_ld_be[h*8+:8] = req_be[h];
      s_ld_tag[h*CTAG_W+:CTAG_W] = req_tag[h];
      s_ld_tx[h] = req_tx[h];
      s_ld_uc[h] = req_uc[h];
    end
  end

  // Model transaction states
  int tx_state  [HARTS];
  int tack_timer[HARTS];
  bit abort_next[HARTS];

  always_comb begin
    for (int h = 0; h < HARTS; h++) begin
      tx_active[h]  = tx_state[h] == ACTIVE;
      tx_aborted[h] = tx_state[h] == ABORTED;
    end
  end

  // Track loads in the pipe, the replay queue and the scoreboard
  typedef struct {
    bit valid;
    bit woken;
    int hart;
    logic [CTAG_W-1:0] tag;
    logic [DWA_W-1:0] dwa;
    logic [7:0] be;
    bit tx;
    bit uc;
    bit discard;
    bit replay;
    int entry;
    int slot;
    bit l1_ok;
    bit respond;
    bit err;
    logic [63:0] data;
    bit wake_ok;
    longint accept_cycle;
  } stage_t;

  stage_t stage1;
  stage_t stage2;
  stage_t stage3;
  stage_t replay_queue[$];

  bit out_valid[HARTS][TAGS];
  bit out_discard[HARTS][TAGS];
  bit out_tx[HARTS][TAGS];
  longint out_retire[HARTS][TAGS];

  // Sample the cycle at the falling edge
  typedef struct {
    logic rst_n;
    logic [HARTS-1:0] ready;
    logic [HARTS-1:0] ldr_valid;
    logic [HARTS*CTAG_W-1:0] ldr_tag;
    logic [HARTS*DATA_W-1:0] ldr_data;
    logic [HARTS-1:0] ldr_err;
    logic [HARTS-1:0] uc_det;
    logic [LINE_W-1:0] uc_line;
    logic [HARTS-1:0] xhart_det;
    logic [LINE_W-1:0] xhart_line;
    logic tag_req;
    logic [SET_W-1:0] tag_set;
    logic tag_gnt;
    logic bank_req;
    logic [SET_W-1:0] bank_set;
    logic [2:0] bank_idx;
    logic bank_gnt;
    logic upd_valid;
    logic [SET_W-1:0] upd_set;
    logic [WAY_W-1:0] upd_way;
    logic [HARTS-1:0] upd_rset;
    logic chk_valid;
    logic chk_fresh;
    logic [`RBH_HART_W-1:0] chk_hart;
    logic [DWA_W-1:0] chk_dwa;
    logic [7:0] chk_be;
    logic chk_hit;
    logic fwd_valid;
    logic [SET_W-1:0] fwd_set;
    logic [2:0] fwd_dw;
    logic [WAYS-1:0] fwd_way_oh;
    logic hit_valid;
    logic [SET_W-1:0] hit_set;
    logic [WAY_W-1:0] hit_way;
    logic [LINE_W-1:0] hit_line;
    logic hit_tx;
    logic [`RBH_HART_W-1:0] hit_hart;
    logic ldm_valid;
    logic ldm_miss;
    logic [LINE_W-1:0] ldm_line;
    logic [`RBH_ACC_W-1:0] ldm_acc;
    logic ldm_match;
    logic ldm_park;
    logic wkf_valid;
    logic [MSHR_W-1:0] wkf_id;
    logic [2:0] wkf_slot;
    logic wkf_ok;
  } snap_t;
  snap_t sn;

  task automatic take_snapshot();
    sn.rst_n = rst_n;
    sn.ready = s_ld_ready;
    sn.ldr_valid = m_ldr_valid;
    sn.ldr_tag = m_ldr_tag;
    sn.ldr_data = m_ldr_data;
    sn.ldr_err = m_ldr_err;
    sn.uc_det = uc_det;
    sn.uc_line = uc_line;
    sn.xhart_det = xhart_det;
    sn.xhart_line = xhart_line;
    sn.tag_req = ld_tag_req;
    sn.tag_set = ld_tag_set;
    sn.tag_gnt = ld_tag_gnt;
    sn.bank_req = ld_bank_req;
    sn.bank_set = ld_bank_set;
    sn.bank_idx = ld_bank_idx;
    sn.bank_gnt = ld_bank_gnt;
    sn.upd_valid = ld_upd_valid;
    sn.upd_set = ld_upd_set;
    sn.upd_way = ld_upd_way;
    sn.upd_rset = ld_upd_rset;
    sn.chk_valid = ldchk_valid;
    sn.chk_fresh = ldchk_fresh;
    sn.chk_hart = ldchk_hart;
    sn.chk_dwa = ldchk_dwa;
    sn.chk_be = ldchk_be;
    sn.chk_hit = ldchk_hit;
    sn.fwd_valid = fwd_valid;
    // The forwarding address was sent in the previous cycle
    sn.fwd_set = fwd_set_q;
    sn.fwd_dw = fwd_dw_q;
    sn.fwd_way_oh = fwd_way_oh;
    sn.hit_valid = l2_hit_valid;
    sn.hit_set = l2_hit_set;
    sn.hit_way = l2_hit_way;
    sn.hit_line = l2_hit_line;
    sn.hit_tx = l2_hit_tx;
    sn.hit_hart = l2_hit_hart;
    sn.ldm_valid = ldm_valid;
    sn.ldm_miss = ldm_miss;
    sn.ldm_line = ldm_line;
    sn.ldm_acc = ldm_acc;
    sn.ldm_match = ldm_match;
    sn.ldm_park = ldm_park;
    sn.wkf_valid = wkf_valid;
    sn.wkf_id = wkf_id;
    sn.wkf_slot = wkf_slot;
    sn.wkf_ok = wkf_ok;
  endtask

  // Count results and scenarios
  longint cycle;
  int errors;
  int passed;
  int failed;
  int n_accepted[HARTS];
  int n_responses;
  int n_first_pass;
  int n_replays;
  int n_chk_hits;
  int n_denied;
  int n_parks;
  int n_wakes;
  int n_wake_fails;
  int n_fills;
  int n_rsets;
  int n_aborts;
  int n_discard_accept;
  int n_discard_inflight;
  int n_uc_det;
  int n_uc_err;
  int n_xhart;
  int n_forwarded;
  int n_hold_waits;
  int n_contended;
  int n_skids;
  int n_port_skids;
  int n_demand;
  int n_entry_missed;
  int n_first_after_reset;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("  ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic bit stage_tx_of(stage_t s, int hart);
    return s.valid && s.tx && s.hart == hart;
  endfunction

  // Mark every transactional load of an aborting hart
  task automatic apply_abort_discards(ref stage_t injected);
    for (int h = 0; h < HARTS; h++) begin
      if (!abort_point[h]) continue;
      n_aborts++;
      if (port_skid_model && stage_tx_of(port_skid_stage, h) && !port_skid_stage.discard) begin
        port_skid_stage.discard = 1'b1;
        n_discard_inflight++;
      end
      if (stage_tx_of(injected, h) && !injected.discard) begin
        injected.discard = 1'b1;
        n_discard_inflight++;
      end
      if (stage_tx_of(stage1, h) && !stage1.discard) begin
        stage1.discard = 1'b1;
        n_discard_inflight++;
      end
      if (stage_tx_of(stage2, h) && !stage2.discard) begin
        stage2.discard = 1'b1;
        n_discard_inflight++;
      end
      if (stage_tx_of(stage3, h) && !stage3.discard) begin
        stage3.discard = 1'b1;
        n_discard_inflight++;
      end
      foreach (replay_queue[i]) begin
        if (stage_tx_of(replay_queue[i], h) && !replay_queue[i].discard) begin
          replay_queue[i].discard = 1'b1;
          n_discard_inflight++;
        end
      end
      for (int t = 0; t < TAGS; t++) begin
        if (out_valid[h][t] && out_tx[h][t] && !out_discard[h][t]) begin
          out_discard[h][t] = 1'b1;
          out_retire[h][t]  = cycle + 6;
        end
      end
      for (int e = 0; e < ENTRIES; e++) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (ent_slot[e][s].valid && !ent_slot[e][s].inflight && ent_slot[e][s].tx
              && ent_slot[e][s].hart == h) begin
            ent_slot[e][s].valid = 1'b0;
            n_discard_inflight++;
          end
        end
      end
    end
  endtask

  // Predict ready from the registered admission rule
  typedef struct packed {
    logic [MSHR_W-1:0] id;
    logic [2:0] slot;
  } wake_t;
  bit open_model;
  bit port_skid_model;
  stage_t port_skid_stage;
  wake_t wake_q[$];

  task automatic check_ready(output bit head_live);
    bit [HARTS-1:0] presenting;
    bit [HARTS-1:0] expected;
    head_live = replay_queue.size() > 0 && !replay_queue[0].discard;
    presenting = s_ld_valid & ~port_hold;
    for (int h = 0; h < HARTS; h++) begin
      expected[h] = open_model && !port_skid_model && !port_hold[h];
      if (s_ld_valid[h] && port_hold[h]) n_hold_waits++;
    end
    if ($countones(presenting) > 1) n_contended++;
    if (sn.ready !== expected) fail($sformatf("s_ld_ready %b, expected %b", sn.ready, expected));
  endtask

  // Build a woken load from its MSHR slot
  task automatic make_wake(logic [MSHR_W-1:0] id, logic [2:0] slot, output stage_t injected);
    int e = -1;
    int s = int'(slot);
    injected = '{default: 0};
    for (int i = 0; i < ENTRIES; i++) if (ent_valid[i] && mshr_id(i) == id) e = i;
    injected.valid = 1'b1;
    injected.woken = 1'b1;
    injected.entry = e;
    injected.slot = s;
    injected.hart = ent_slot[e][s].hart;
    injected.tag = ent_slot[e][s].tag;
    injected.tx = ent_slot[e][s].tx;
    injected.dwa = {ent_line[e], ent_slot[e][s].dw};
    injected.be = ent_slot[e][s].be;
    injected.accept_cycle = cycle;
    injected.discard = out_discard[injected.hart][injected.tag]
        || (injected.tx && tx_state[injected.hart] == ABORTED);
    n_wakes++;
  endtask

  // Find the load entering L0, a waiting or accepted port load first
  task automatic take_l0(output stage_t injected);
    bit port = (s_ld_valid & sn.ready) != '0;
    injected = '{default: 0};
    if (port_skid_model || port) begin
      if (port_skid_model) begin
        if (port) fail("load accepted while another one waits");
        injected = port_skid_stage;
        port_skid_model = 1'b0;
      end else begin
        take_port(injected);
      end
      if (wk_valid) begin
        if (wake_q.size() >= HARTS) fail("wake-up skid register overflows");
        wake_q.push_back('{wk_id, wk_slot});
        n_skids++;
      end
      return;
    end
    if (wake_q.size() > 0) begin
      wake_t head = wake_q.pop_front();
      make_wake(head.id, head.slot, injected);
      if (wk_valid) wake_q.push_back('{wk_id, wk_slot});
      return;
    end
    if (wk_valid) begin
      make_wake(wk_id, wk_slot, injected);
      return;
    end
    if (replay_queue.size() > 0) begin
      stage_t head = replay_queue.pop_front();
      if (!head.discard) begin
        injected = head;
        injected.replay = 1'b1;
        injected.accept_cycle = cycle;
      end
    end
  endtask

  // Take the accepted port loads, hart 0 first and the other one held
  task automatic take_port(output stage_t injected);
    bit first = 1'b1;
    injected = '{default: 0};
    for (int h = 0; h < HARTS; h++) begin
      stage_t taken = '{default: 0};
      if (!(s_ld_valid[h] && sn.ready[h])) continue;
      n_accepted[h]++;
      taken.valid = 1'b1;
      taken.hart = h;
      taken.tag = req_tag[h];
      taken.dwa = req_addr[h][PA_W-1:3];
      taken.be = req_be[h];
      taken.uc = req_uc[h];
      taken.tx = req_tx[h] && tx_state[h] != IDLE;
      taken.discard = taken.tx && tx_state[h] == ABORTED;
      taken.accept_cycle = cycle;
      if (out_valid[h][req_tag[h]]) fail($sformatf("tag %0d of hart %0d reused", req_tag[h], h));
      out_valid[h][req_tag[h]] = 1'b1;
      out_tx[h][req_tag[h]] = taken.tx;
      out_discard[h][req_tag[h]] = taken.discard;
      if (taken.discard) begin
        out_retire[h][req_tag[h]] = cycle + 6;
        n_discard_accept++;
      end
      if (first) begin
        injected = taken;
        first = 1'b0;
      end else begin
        port_skid_stage = taken;
        port_skid_model = 1'b1;
        n_port_skids++;
      end
    end
  endtask

  // Check L1 requests, store check and uc detection
  task automatic check_l1(ref stage_t s);
    bit access = s.valid && !s.uc && !s.discard;
    bit uc_abort = s.valid && s.uc && s.tx && !s.discard;
    logic [LINE_W-1:0] line = s.dwa[DWA_W-1:3];
    if (!(s.valid && s.discard)) begin
      if (sn.tag_req !== access || sn.bank_req !== access)
        fail($sformatf("L1 requests tag %b bank %b, expected %b", sn.tag_req, sn.bank_req, access));
    end
    if (access) begin
      if (sn.tag_set !== line[SET_W-1:0] || sn.bank_set !== line[SET_W-1:0]
          || sn.bank_idx !== s.dwa[2:0])
        fail("L1 set or bank index wrong");
      if (!sn.tag_gnt || !sn.bank_gnt) n_denied++;
    end
    s.l1_ok = sn.tag_gnt && sn.bank_gnt;
    if (sn.uc_det !== (uc_abort ? HARTS'(1) << s.hart : '0))
      fail($sformatf("uc_det %b, expected %b", sn.uc_det, uc_abort));
    if (uc_abort) begin
      n_uc_det++;
      if (sn.uc_line !== line) fail("uc_line wrong");
      s.discard = 1'b1;
      out_discard[s.hart][s.tag] = 1'b1;
      out_retire[s.hart][s.tag] = cycle + 6;
    end
  endtask

  // Check the L2 lookup, forwarding, R set and MSHR presentation
  task automatic check_l2(ref stage_t s);
    bit look = s.valid && !s.uc && !s.discard && s.l1_ok;
    bit checked = look && !s.woken;
    bit blocked = checked && sn.chk_hit;
    bit go = look && !blocked;
    logic [LINE_W-1:0] line = s.dwa[DWA_W-1:3];
    int set = int'(line[SET_W-1:0]);
    int dw = int'(s.dwa[2:0]);
    int way = look ? find_way(line) : -1;
    bit present = way >= 0;
    bit other_write = present && other_w(s.hart, set, way);
    bit present_ldm = go && !s.woken;
    bit parked;
    bit matched;
    bit served;
    logic [`RBH_ACC_W-1:0] acc;
    logic [HARTS-1:0] other_harts = ~(HARTS'(1) << s.hart);
    logic [HARTS-1:0] rset;

    if (sn.chk_valid !== checked)
      fail($sformatf("store check valid %b, expected %b", sn.chk_valid, checked));
    if (checked) begin
      if (sn.chk_dwa !== s.dwa || sn.chk_be !== s.be || int'(sn.chk_hart) != s.hart
          || sn.chk_fresh !== !s.replay)
        fail($sformatf("L2 store check fields wrong (dwa %h, expected %h)", sn.chk_dwa, s.dwa));
      if (sn.chk_hit) n_chk_hits++;
    end
    if (sn.ldm_valid !== present_ldm)
      fail($sformatf("ldm_valid %b, expected %b", sn.ldm_valid, present_ldm));
    if (present_ldm) begin
      acc = '0;
      acc[`RBH_ACC_HART] = 1'(s.hart);
      acc[`RBH_ACC_TAG] = s.tag;
      acc[`RBH_ACC_TX] = s.tx;
      acc[`RBH_ACC_DW] = s.dwa[2:0];
      acc[`RBH_ACC_BE] = s.be;
      if (sn.ldm_line !== line || sn.ldm_miss !== !present || sn.ldm_acc !== acc)
        fail($sformatf("ldm fields wrong (miss %b, expected %b)", sn.ldm_miss, !present));
    end
    if (sn.fwd_valid !== look) fail($sformatf("fwd_valid %b, expected %b", sn.fwd_valid, look));
    if (look) begin
      if (sn.fwd_set !== line[SET_W-1:0] || sn.fwd_dw !== s.dwa[2:0]
          || sn.fwd_way_oh !== (present ? WAYS'(1) << way : '0))
        fail($sformatf("fwd request wrong (way %b, expected way %0d)", sn.fwd_way_oh, way));
    end
    if (sn.hit_valid !== (look && present)) fail("l2_hit_valid wrong");
    if (look && present) begin
      if (sn.hit_set !== line[SET_W-1:0] || int'(sn.hit_way) != way || sn.hit_line !== line
          || sn.hit_tx !== s.tx || int'(sn.hit_hart) != s.hart)
        fail("l2_hit fields wrong");
    end
    if (sn.xhart_det !== (go && other_write ? other_harts : '0))
      fail($sformatf("xhart_det %b, expected %b", sn.xhart_det, go && other_write));
    if (go && other_write) begin
      n_xhart++;
      if (sn.xhart_line !== line) fail("xhart_line wrong");
    end

    parked = present_ldm && sn.ldm_park;
    matched = present_ldm && sn.ldm_match;
    served = go && present && !other_write && (s.woken || (!matched && !parked));
    rset = (s.tx && tx_state[s.hart] == ACTIVE) ? HARTS'(1) << s.hart : '0;
    if (sn.upd_valid !== served)
      fail($sformatf("ld_upd_valid %b, expected %b", sn.upd_valid, served));
    if (served) begin
      if (sn.upd_set !== line[SET_W-1:0] || int'(sn.upd_way) != way || sn.upd_rset !== rset)
        fail($sformatf("ld_upd fields wrong (rset %b, expected %b)", sn.upd_rset, rset));
      if (rset != '0) n_rsets++;
      if ((fwd_mask_mem[set][way][dw] & s.be) != 8'h00) n_forwarded++;
      s.respond = 1'b1;
      s.data = data_mem[set][way][dw];
      for (int b = 0; b < 8; b++) begin
        if (fwd_mask_mem[set][way][dw][b]) s.data[b*8+:8] = fwd_data_mem[set][way][dw][b*8+:8];
      end
      s.data &= byte_mask(s.be);
    end
    if (s.valid && s.uc && !s.discard) begin
      s.respond = 1'b1;
      s.err = 1'b1;
      s.data = '0;
    end
    if (s.woken) s.wake_ok = served || s.discard;

    if (s.valid && !s.woken && !s.discard && !s.uc && !served && !parked) begin
      stage_t queued = s;
      queued.l1_ok = 1'b0;
      replay_queue.push_back(queued);
      n_replays++;
      if (replay_queue.size() > QUEUE_DEPTH) fail("replay queue model overflows");
    end
    if (parked) begin
      n_parks++;
      park_load(s, line, matched);
    end
  endtask

  // Take a load into the MSHR model
  task automatic park_load(stage_t s, logic [LINE_W-1:0] line, bit matched);
    int e = -1;
    for (int i = 0; i < ENTRIES; i++) if (ent_valid[i] && ent_line[i] == line) e = i;
    if (!matched) begin
      for (int i = ENTRIES - 1; i >= 0; i--) if (!ent_valid[i]) e = i;
      ent_valid[e] = 1'b1;
      ent_line[e]  = line;
      ent_state[e] = WAIT_FILL;
      ent_timer[e] = 3 + rnd(10);
      ent_used[e]  = 0;
      for (int i = 0; i < SLOTS; i++) ent_slot[e][i] = '{default: 0};
    end
    ent_slot[e][ent_used[e]] = '{
        valid: 1'b1,
        inflight: 1'b0,
        hart: s.hart,
        tag: s.tag,
        tx: s.tx,
        dw: s.dwa[2:0],
        be: s.be
    };
    ent_used[e]++;
  endtask

  // Check the L3 response and wake-up outcome
  task automatic check_l3(stage_t s);
    bit expect_response = s.valid && s.respond && !s.discard;
    bit expect_report = s.valid && s.woken;
    logic [HARTS-1:0] expected_valid = expect_response ? HARTS'(1) << s.hart : '0;
    if (sn.ldr_valid !== expected_valid)
      fail($sformatf("m_ldr_valid %b, expected %b (tag %0d)", sn.ldr_valid, expected_valid, s.tag));
    if (expect_response) begin
      logic [CTAG_W-1:0] tag = sn.ldr_tag[s.hart*CTAG_W+:CTAG_W];
      logic [63:0] data = sn.ldr_data[s.hart*DATA_W+:DATA_W];
      n_responses++;
      if (tag !== s.tag) fail($sformatf("response tag %0d, expected %0d", tag, s.tag));
      if (data !== s.data) fail($sformatf("response data %h, expected %h", data, s.data));
      if (sn.ldr_err[s.hart] !== s.err) fail("response error flag wrong");
      if (s.err) n_uc_err++;
      if (!out_valid[s.hart][s.tag] || out_discard[s.hart][s.tag])
        fail("response for a load that is not outstanding");
      out_valid[s.hart][s.tag] = 1'b0;
      if (!s.woken && !s.replay && s.accept_cycle == cycle - 3) n_first_pass++;
    end
    if (sn.wkf_valid !== expect_report) fail("wkf_valid wrong");
    if (expect_report) begin
      bit ok = s.wake_ok || s.discard;
      if (sn.wkf_id !== mshr_id(s.entry) || int'(sn.wkf_slot) != s.slot || sn.wkf_ok !== ok)
        fail($sformatf("wkf fields wrong (ok %b, expected %b)", sn.wkf_ok, ok));
      ent_slot[s.entry][s.slot].inflight = 1'b0;
      if (ok) ent_slot[s.entry][s.slot].valid = 1'b0;
      else n_wake_fails++;
      if (s.discard && out_valid[s.hart][s.tag]) out_retire[s.hart][s.tag] = cycle + 1;
    end
  endtask

  // Check quiet outputs in reset
  task automatic reset_cycle(bit first);
    if (sn.ready !== '0) fail("s_ld_ready high in reset");
    if (!first && (sn.ldr_valid !== '0 || sn.wkf_valid !== 1'b0 || sn.tag_req !== 1'b0
                   || sn.upd_valid !== 1'b0 || sn.ldm_valid !== 1'b0))
      fail("pipe active in reset");
    stage1 = '{default: 0};
    stage2 = '{default: 0};
    stage3 = '{default: 0};
    replay_queue.delete();
    open_model = 1'b1;
    port_skid_model = 1'b0;
    wake_q.delete();
    for (int h = 0; h < HARTS; h++) begin
      for (int t = 0; t < TAGS; t++) out_valid[h][t] = 1'b0;
      for (int s = 0; s < STORES; s++) stores[h][s].valid = 1'b0;
      tx_state[h]   = IDLE;
      abort_next[h] = 1'b0;
    end
    for (int e = 0; e < ENTRIES; e++) ent_valid[e] = 1'b0;
    fill_owner = -1;
    fill_busy  = 1'b0;
    wk_valid   = 1'b0;
  endtask

  // Retire stores into forwarded bytes
  task automatic step_stores();
    for (int h = 0; h < HARTS; h++) begin
      for (int s = 0; s < STORES; s++) begin
        if (!stores[h][s].valid) continue;
        if (--stores[h][s].life > 0) continue;
        stores[h][s].valid = 1'b0;
        if (stores[h][s].tx && tx_state[h] != ACTIVE) continue;
        begin
          logic [LINE_W-1:0] line = stores[h][s].dwa[DWA_W-1:3];
          int set = int'(line[SET_W-1:0]);
          int way = find_way(line);
          int dw = int'(stores[h][s].dwa[2:0]);
          if (way < 0 || other_w(h, set, way)) continue;
          for (int b = 0; b < 8; b++) begin
            if (stores[h][s].be[b]) fwd_data_mem[set][way][dw][b*8+:8] = stores[h][s].data[b*8+:8];
          end
          fwd_mask_mem[set][way][dw] |= stores[h][s].be;
          if (stores[h][s].tx) line_w[h][set][way] = 1'b1;
        end
      end
      if (generate_on && chance(cfg_store_pct)) begin
        for (int s = 0; s < STORES; s++) begin
          if (stores[h][s].valid) continue;
          if (cfg_tx_stores == 0 && tx_state[h] != IDLE) break;
          if (tx_state[h] == ABORTED) break;
          stores[h][s] = '{
              valid: 1'b1,
              dwa: {pool_line(rnd(POOL_SETS * POOL_TAGS)), 3'(rnd(8))},
              be: 8'(1 + rnd(255)),
              data: rnd64(),
              tx: tx_state[h] == ACTIVE,
              life: 1 + rnd(6)
          };
          break;
        end
      end
    end
  endtask

  // Fill, wake and evict in the MSHR model
  task automatic step_mshr();
    bit line_busy;
    fill_busy = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (!ent_valid[e]) continue;
      case (ent_state[e])
        WAIT_FILL: begin
          if (ent_timer[e] > 0) ent_timer[e]--;
          else if (fill_owner < 0) begin
            int set = int'(ent_line[e][SET_W-1:0]);
            int victim = -1;
            for (int w = 0; w < WAYS && victim < 0; w++) if (!line_valid[set][w]) victim = w;
            if (victim < 0) begin
              int start = rnd(WAYS);
              for (int i = 0; i < WAYS && victim < 0; i++) begin
                int w = (start + i) % WAYS;
                line_busy = any_w(set, w);
                for (int o = 0; o < ENTRIES; o++) begin
                  if (ent_valid[o] && ent_line[o] == {tag_mem[set][w], 7'(set)}) line_busy = 1'b1;
                end
                if (!line_busy) victim = w;
              end
            end
            if (victim >= 0) begin
              clear_location(set, victim);
              ent_way[e]   = victim;
              ent_state[e] = WRITE_FILL;
              fill_owner   = e;
            end
          end
        end
        WRITE_FILL: begin
          int set = int'(ent_line[e][SET_W-1:0]);
          tag_mem[set][ent_way[e]] = ent_line[e][LINE_W-1:SET_W];
          fill_salt++;
          for (int dw = 0; dw < 8; dw++)
          data_mem[set][ent_way[e]][dw] = line_data(ent_line[e], dw, fill_salt);
          ent_state[e] = VALID_FILL;
        end
        VALID_FILL: begin
          line_valid[int'(ent_line[e][SET_W-1:0])][ent_way[e]] = 1'b1;
          ent_state[e] = WAKING;
          fill_owner = -1;
          n_fills++;
        end
        default: begin
          bit busy = 1'b0;
          for (int s = 0; s < SLOTS; s++) busy |= ent_slot[e][s].valid;
          if (!busy && ent_used[e] > 0) ent_valid[e] = 1'b0;
          else if (find_way(ent_line[e]) < 0) begin
            ent_state[e] = WAIT_FILL;
            ent_timer[e] = 2;
          end
        end
      endcase
    end
    fill_busy = fill_owner >= 0 && ent_state[fill_owner] == WRITE_FILL;

    wk_valid  = 1'b0;
    for (int e = 0; e < ENTRIES && !wk_valid; e++) begin
      if (!ent_valid[e] || ent_state[e] != WAKING) continue;
      for (int s = 0; s < SLOTS && !wk_valid; s++) begin
        if (!ent_slot[e][s].valid || ent_slot[e][s].inflight) continue;
        ent_slot[e][s].inflight = 1'b1;
        wk_valid = 1'b1;
        wk_line = ent_line[e];
        wk_acc = '0;
        wk_acc[`RBH_ACC_HART] = 1'(ent_slot[e][s].hart);
        wk_acc[`RBH_ACC_TAG] = ent_slot[e][s].tag;
        wk_acc[`RBH_ACC_TX] = ent_slot[e][s].tx;
        wk_acc[`RBH_ACC_DW] = ent_slot[e][s].dw;
        wk_acc[`RBH_ACC_BE] = ent_slot[e][s].be;
        wk_id = mshr_id(e);
        wk_slot = 3'(s);
      end
    end

    if (generate_on && chance_pm(cfg_evict_pm)) begin
      logic [LINE_W-1:0] line = pool_line(rnd(POOL_SETS * POOL_TAGS));
      int way = find_way(line);
      line_busy = 1'b0;
      for (int o = 0; o < ENTRIES; o++) if (ent_valid[o] && ent_line[o] == line) line_busy = 1'b1;
      if (way >= 0 && !line_busy && !any_w(int'(line[SET_W-1:0]), way))
        clear_location(int'(line[SET_W-1:0]), way);
    end
  endtask

  // Step transactions, aborting the cycle after a detection
  task automatic step_transactions();
    for (int h = 0; h < HARTS; h++) begin
      if (sn.uc_det[h] || sn.xhart_det[h]) abort_next[h] = 1'b1;
    end
    for (int h = 0; h < HARTS; h++) begin
      if (abort_point[h]) begin
        tx_state[h]   = ABORTED;
        tack_timer[h] = 3 + rnd(8);
        for (int set = 0; set < SETS; set++) begin
          for (int w = 0; w < WAYS; w++) begin
            if (line_w[h][set][w]) clear_location(set, w);
          end
        end
        continue;
      end
      case (tx_state[h])
        IDLE: if (generate_on && chance_pm(cfg_begin_pm)) tx_state[h] = ACTIVE;
        ACTIVE: begin
          bit busy = 1'b0;
          for (int t = 0; t < TAGS; t++)
          busy |= out_valid[h][t] && out_tx[h][t] && !out_discard[h][t];
          if (!busy && (!generate_on || chance(cfg_commit_pct))) begin
            tx_state[h] = IDLE;
            for (int set = 0; set < SETS; set++)
            for (int w = 0; w < WAYS; w++) line_w[h][set][w] = 1'b0;
          end
        end
        default: if (--tack_timer[h] == 0) tx_state[h] = IDLE;
      endcase
    end
    for (int h = 0; h < HARTS; h++) begin
      abort_point[h] = tx_state[h] == ACTIVE &&
          (abort_next[h] || (generate_on && chance_pm(cfg_abort_pm)));
      abort_next[h] = 1'b0;
      port_hold[h] = chance(cfg_hold_pct);
    end
  endtask

  // Issue core loads and hold them until accepted
  // Let a hart present by the turn-taking pattern of the test
  int cfg_pattern;
  int burst_left[HARTS];
  int gap_left[HARTS];

  function automatic bit pattern_allows(int h);
    case (cfg_pattern)
      1: return (cycle % 2) == h;
      2: begin
        if (burst_left[h] > 0) begin
          burst_left[h]--;
          if (burst_left[h] == 0) gap_left[h] = rnd(6);
          return 1'b1;
        end
        if (gap_left[h] > 0) begin
          gap_left[h]--;
          return 1'b0;
        end
        burst_left[h] = 1 + rnd(12);
        return 1'b1;
      end
      3: return h == 0 || chance(10);
      default: return 1'b1;
    endcase
  endfunction

  task automatic step_core();
    for (int h = 0; h < HARTS; h++) begin
      int busy = 0;
      for (int t = 0; t < TAGS; t++) begin
        if (out_valid[h][t] && out_discard[h][t] && out_retire[h][t] <= cycle)
          out_valid[h][t] = 1'b0;
        busy += int'(out_valid[h][t]);
      end
      if (req_valid[h] && s_ld_valid[h] && sn.ready[h]) req_valid[h] = 1'b0;
      if (req_valid[h] || !generate_on || !cfg_hart_mask[h] || !chance(cfg_load_pct)) continue;
      if (!pattern_allows(h)) continue;
      if (busy >= MAX_OUTSTANDING) continue;
      begin
        int tag = rnd(TAGS);
        while (out_valid[h][tag]) tag = (tag + 1) % TAGS;
        req_valid[h] = 1'b1;
        req_tag[h] = CTAG_W'(tag);
        req_uc[h] = chance(cfg_uc_pct);
        req_addr[h] = {pool_line(rnd(POOL_SETS * POOL_TAGS)), 3'(rnd(8)), 3'(rnd(8))};
        if (req_uc[h] && chance(50)) req_addr[h] = PA_W'(rnd64());
        req_be[h] = chance(30) ? 8'hFF : 8'(1 + rnd(255));
        req_tx[h] = tx_state[h] == IDLE ? chance(cfg_stale_pct) :
            tx_state[h] == ACTIVE ? 1'b1 : chance(cfg_stale_pct * 4);
      end
    end
  endtask

  // Check and advance one cycle
  bit reset_first;
  bit trace_on;

  task automatic process_cycle();
    stage_t injected;
    bit head_live;
    bit demand;
    cycle++;
    if (!sn.rst_n) begin
      reset_cycle(reset_first);
      reset_first   = 1'b0;
      tag_rdata_reg = {WAYS * TAG_W{1'b1}};
      return;
    end

    // Drive read data for the next cycle
    tag_rdata_reg  = {WAYS{31'h5555_5555 ^ 31'(rnd(1 << 30))}};
    bank_rdata_reg = {WAYS{rnd64()}};
    if (sn.tag_req && sn.tag_gnt) begin
      for (int w = 0; w < WAYS; w++) tag_rdata_reg[w*TAG_W+:TAG_W] = tag_mem[sn.tag_set][w];
    end
    if (sn.bank_req && sn.bank_gnt) begin
      for (int w = 0; w < WAYS; w++)
      bank_rdata_reg[w*DATA_W+:DATA_W] = data_mem[sn.bank_set][w][sn.bank_idx];
    end

    // Check the cycle stage by stage
    check_ready(head_live);
    demand = (open_model && (s_ld_valid & ~port_hold) != '0) || port_skid_model;
    take_l0(injected);
    if (demand) begin
      n_demand++;
      if (!injected.valid || injected.woken || injected.replay) n_entry_missed++;
    end
    if (trace_on)
      $display(
          "T %0d wk=%b q=%0d hl=%b acc=%b ab=%b st=%0d/%0d inj v=%b w=%b r=%b h=%0d t=%0d dwa=%h tx=%b d=%b | L1 req=%b dwa=%h | ld_rdy=%b",
          cycle,
          wk_valid,
          replay_queue.size(),
          head_live,
          s_ld_valid & sn.ready,
          abort_point,
          tx_state[0],
          tx_state[HARTS-1],
          injected.valid,
          injected.woken,
          injected.replay,
          injected.hart,
          injected.tag,
          injected.dwa,
          injected.tx,
          injected.discard,
          sn.chk_valid,
          sn.chk_dwa,
          sn.ready
      );
    apply_abort_discards(injected);
    check_l3(stage3);
    check_l2(stage2);
    check_l1(stage1);
    open_model = wake_q.size() == 0 && replay_queue.size() == 0;
    stage3 = stage2;
    stage2 = stage1;
    stage1 = injected;

    // Advance the environment
    step_stores();
    step_mshr();
    step_transactions();
    step_core();
    tag_gnt_roll = chance(cfg_gnt_pct);
    bank_gnt_roll = chance(cfg_gnt_pct);
    park_roll = chance(cfg_park_pct);
  endtask

  // Check and advance once per cycle, between the edges
  event cycle_done;

  initial begin
    forever begin
      @(negedge clk);
      take_snapshot();
      @(posedge clk);
      #1;
      process_cycle();
      ->cycle_done;
    end
  end

  task automatic step();
    @(cycle_done);
  endtask

  function automatic bit quiet();
    if (stage1.valid || stage2.valid || stage3.valid || replay_queue.size() > 0) return 1'b0;
    for (int h = 0; h < HARTS; h++) begin
      if (req_valid[h]) return 1'b0;
      for (int t = 0; t < TAGS; t++) if (out_valid[h][t]) return 1'b0;
    end
    for (int e = 0; e < ENTRIES; e++) if (ent_valid[e]) return 1'b0;
    return 1'b1;
  endfunction

  // Set configuration defaults
  task automatic set_defaults();
    cfg_hart_mask = 1;
    cfg_load_pct = 60;
    cfg_gnt_pct = 100;
    cfg_store_pct = 0;
    cfg_begin_pm = 0;
    cfg_abort_pm = 0;
    cfg_commit_pct = 5;
    cfg_stale_pct = 0;
    cfg_uc_pct = 0;
    cfg_evict_pm = 0;
    cfg_park_pct = 80;
    cfg_hold_pct = 0;
    cfg_entries = ENTRIES;
    cfg_tx_stores = 1'b0;
    cfg_pattern = 0;
  endtask

  task automatic clear_counters();
    errors = 0;
    for (int h = 0; h < HARTS; h++) n_accepted[h] = 0;
    n_responses = 0;
    n_first_pass = 0;
    n_replays = 0;
    n_chk_hits = 0;
    n_denied = 0;
    n_parks = 0;
    n_wakes = 0;
    n_wake_fails = 0;
    n_fills = 0;
    n_rsets = 0;
    n_aborts = 0;
    n_discard_accept = 0;
    n_discard_inflight = 0;
    n_uc_det = 0;
    n_uc_err = 0;
    n_xhart = 0;
    n_forwarded = 0;
    n_hold_waits = 0;
    n_contended = 0;
    n_skids = 0;
    n_port_skids = 0;
    n_demand = 0;
    n_entry_missed = 0;
  endtask

  // Run traffic, then drain until every load has finished
  task automatic run_traffic(int cycles);
    int drain = 0;
    generate_on = 1'b1;
    repeat (cycles) step();
    generate_on = 1'b0;
    while (!quiet() && drain < 4000) begin
      step();
      drain++;
    end
    if (!quiet()) fail("loads still outstanding after the drain");
    repeat (4) step();
  endtask

  task automatic finish_test(string name, bit covered, string detail);
    if (!covered) fail($sformatf("scenario not reached: %s", detail));
    if (errors == 0) begin
      passed++;
      $display("[%0d] %-28s PASS  %s", cycle, name, detail);
    end else begin
      failed++;
      $display("[%0d] %-28s FAIL  %0d errors, %s", cycle, name, errors, detail);
    end
  endtask

  // Preload the pool lines, one way per tag
  task automatic preload();
    for (int set = 0; set < SETS; set++) begin
      for (int w = 0; w < WAYS; w++) begin
        line_valid[set][w] = 1'b0;
        tag_mem[set][w] = TAG_W'(rnd64());
        for (int g = 0; g < HARTS; g++) line_w[g][set][w] = 1'b0;
        for (int dw = 0; dw < 8; dw++) begin
          data_mem[set][w][dw] = rnd64();
          fwd_mask_mem[set][w][dw] = 8'h00;
          fwd_data_mem[set][w][dw] = rnd64();
        end
      end
    end
    for (int i = 0; i < POOL_SETS * POOL_TAGS; i++) begin
      logic [LINE_W-1:0] line = pool_line(i);
      int set = int'(line[SET_W-1:0]);
      int way = i % POOL_TAGS;
      tag_mem[set][way] = line[LINE_W-1:SET_W];
      line_valid[set][way] = 1'b1;
      for (int dw = 0; dw < 8; dw++) data_mem[set][way][dw] = line_data(line, dw, 0);
    end
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    reset_first = 1'b1;
    repeat (cycles) step();
    rst_n = 1'b1;
  endtask

  // Run the tests
  task automatic test_hit_stream();
    int accepted;
    clear_counters();
    set_defaults();
    cfg_load_pct = 100;
    generate_on  = 1'b1;
    repeat (400) step();
    accepted = n_accepted[0];
    run_traffic(0);
    finish_test("hit stream, one hart",
                accepted >= 399 && n_first_pass == n_responses && n_responses > 0, $sformatf(
                "%0d loads accepted in 400 cycles, %0d of %0d answered in 3 cycles",
                accepted,
                n_first_pass,
                n_responses
                ));
  endtask

  task automatic test_lost_grants();
    clear_counters();
    set_defaults();
    cfg_load_pct  = 80;
    cfg_gnt_pct   = 70;
    cfg_store_pct = 40;
    run_traffic(1500);
    finish_test(
        "lost grants and store check",
        n_replays > 0 && n_chk_hits > 0 && n_denied > 0 && n_forwarded > 0, $sformatf(
        "%0d replays, %0d store-check hits, %0d forwards", n_replays, n_chk_hits, n_forwarded));
  endtask

  task automatic test_misses();
    clear_counters();
    set_defaults();
    cfg_load_pct = 70;
    cfg_gnt_pct  = 90;
    cfg_evict_pm = 150;
    cfg_park_pct = 60;
    cfg_entries  = 2;
    run_traffic(2000);
    finish_test("misses, parking, wake-ups",
                n_parks > 0 && n_wakes > 0 && n_fills > 0 && n_wake_fails > 0 && n_skids > 0,
                $sformatf(
                "%0d parked, %0d fills, %0d wake-ups, %0d sent back, %0d waited behind a port load",
                n_parks,
                n_fills,
                n_wakes,
                n_wake_fails,
                n_skids
                ));
  endtask

  task automatic test_read_bits();
    clear_counters();
    set_defaults();
    cfg_begin_pm   = 100;
    cfg_commit_pct = 3;
    cfg_evict_pm   = 30;
    cfg_stale_pct  = 10;
    run_traffic(1500);
    finish_test("R bits on transactional hits", n_rsets > 0, $sformatf("%0d R sets", n_rsets));
  endtask

  task automatic test_aborts();
    clear_counters();
    set_defaults();
    cfg_hart_mask = (1 << HARTS) - 1;
    cfg_load_pct = 70;
    cfg_gnt_pct = 85;
    cfg_begin_pm = 200;
    cfg_abort_pm = 40;
    cfg_commit_pct = 2;
    cfg_stale_pct = 15;
    cfg_evict_pm = 60;
    cfg_store_pct = 20;
    run_traffic(3000);
    finish_test("discards at abort", n_aborts > 0 && n_discard_accept > 0 && n_discard_inflight > 0,
                $sformatf(
                "%0d aborts, %0d dropped at the port, %0d dropped in flight",
                n_aborts,
                n_discard_accept,
                n_discard_inflight
                ));
  endtask

  task automatic test_uncacheable();
    clear_counters();
    set_defaults();
    cfg_hart_mask = (1 << HARTS) - 1;
    cfg_uc_pct = 15;
    cfg_begin_pm = 80;
    cfg_stale_pct = 10;
    run_traffic(2000);
    finish_test("uncacheable loads", n_uc_det > 0 && n_uc_err > 0, $sformatf(
                "%0d uc aborts, %0d error responses", n_uc_det, n_uc_err));
  endtask

  task automatic test_round_robin();
    int min_accepted;
    clear_counters();
    set_defaults();
    cfg_hart_mask = (1 << HARTS) - 1;
    cfg_load_pct  = 100;
    generate_on   = 1'b1;
    repeat (600) step();
    min_accepted = n_accepted[0];
    for (int h = 1; h < HARTS; h++) if (n_accepted[h] < min_accepted) min_accepted = n_accepted[h];
    run_traffic(0);
    finish_test("round robin between harts", HARTS == 1 || (n_contended > 0 && min_accepted >= 290),
                $sformatf(
                "%0d contended cycles, fewest loads of one hart %0d", n_contended, min_accepted));
  endtask

  // Take turns at the port and count the cycles with no load entering
  task automatic test_turn_patterns();
    string names[3] = '{"alternate cycles", "bursts with gaps", "one hart streams"};
    for (int p = 1; p <= 3; p++) begin
      int accepted;
      int cycles;
      clear_counters();
      set_defaults();
      cfg_hart_mask = (1 << HARTS) - 1;
      cfg_load_pct  = 100;
      cfg_pattern   = p;
      for (int h = 0; h < HARTS; h++) begin
        burst_left[h] = 0;
        gap_left[h]   = rnd(4);
      end
      generate_on = 1'b1;
      repeat (400) step();
      accepted = 0;
      for (int h = 0; h < HARTS; h++) accepted += n_accepted[h];
      cycles = n_demand;
      run_traffic(0);
      $display("MEASURE turn_patterns %s: %0d loads accepted, %0d cycles with a load waiting or presented, %0d without entry",
               names[p-1], accepted, cycles, n_entry_missed);
      finish_test($sformatf("turn taking, %s", names[p-1]),
                  n_entry_missed == 0 && cycles > 0 && (HARTS == 1 || p == 1 || n_port_skids > 0),
                  $sformatf("%0d loads in %0d cycles with demand, %0d held a cycle, %0d cycles lost",
                            accepted, cycles, n_port_skids, n_entry_missed));
    end
  endtask

  task automatic test_cross_hart();
    clear_counters();
    set_defaults();
    cfg_hart_mask  = (1 << HARTS) - 1;
    cfg_load_pct   = 70;
    cfg_begin_pm   = 150;
    cfg_commit_pct = 1;
    cfg_store_pct  = 50;
    cfg_tx_stores  = 1'b1;
    cfg_evict_pm   = 20;
    run_traffic(3000);
    finish_test("other-hart write sets", HARTS == 1 || n_xhart > 0, $sformatf(
                "%0d cross-hart detections, %0d aborts", n_xhart, n_aborts));
  endtask

  task automatic test_port_hold();
    clear_counters();
    set_defaults();
    cfg_hart_mask = (1 << HARTS) - 1;
    cfg_load_pct  = 80;
    cfg_hold_pct  = 30;
    run_traffic(1500);
    finish_test("port hold", n_hold_waits > 0, $sformatf("%0d held cycles", n_hold_waits));
  endtask

  task automatic test_random(int seed);
    clear_counters();
    set_defaults();
    rng_state = 64'h1234_5678_9ABC_DEF1 * longint'(seed);
    cfg_hart_mask = (1 << HARTS) - 1;
    cfg_load_pct = 40 + rnd(60);
    cfg_gnt_pct = 60 + rnd(40);
    cfg_store_pct = rnd(50);
    cfg_begin_pm = 50 + rnd(200);
    cfg_abort_pm = rnd(40);
    cfg_commit_pct = 1 + rnd(10);
    cfg_stale_pct = rnd(20);
    cfg_uc_pct = rnd(5);
    cfg_evict_pm = rnd(150);
    cfg_park_pct = 30 + rnd(70);
    cfg_hold_pct = rnd(20);
    cfg_entries = 1 + rnd(ENTRIES);
    cfg_tx_stores = 1'(rnd(2));
    run_traffic(8000);
    finish_test($sformatf("random mix, seed %0d", seed), n_responses > 0, $sformatf(
                "%0d responses, %0d replays, %0d parked, %0d aborts",
                n_responses,
                n_replays,
                n_parks,
                n_aborts
                ));
  endtask

  task automatic test_reset_in_traffic();
    clear_counters();
    set_defaults();
    cfg_hart_mask = (1 << HARTS) - 1;
    cfg_load_pct  = 80;
    cfg_gnt_pct   = 80;
    cfg_evict_pm  = 100;
    cfg_begin_pm  = 100;
    generate_on   = 1'b1;
    repeat (300) step();

    // Reset with loads everywhere, then present a load in the first cycle
    rst_n = 1'b0;
    reset_first = 1'b1;
    repeat (3) step();
    generate_on = 1'b0;
    for (int h = 0; h < HARTS; h++) begin
      req_valid[h]   = 1'b0;
      port_hold[h]   = 1'b0;
      abort_point[h] = 1'b0;
    end
    wk_valid = 1'b0;
    step();
    rst_n = 1'b1;
    n_accepted[0] = 0;
    req_valid[0] = 1'b1;
    req_tag[0] = 5'd7;
    req_uc[0] = 1'b0;
    req_tx[0] = 1'b0;
    req_be[0] = 8'hFF;
    req_addr[0] = {pool_line(0), 6'd0};
    step();
    n_first_after_reset = n_accepted[0];
    run_traffic(300);
    finish_test("reset in traffic", n_first_after_reset == 1 && n_responses > 0, $sformatf(
                "first-cycle load accepted %0d, %0d responses", n_first_after_reset, n_responses));
  endtask

  initial begin
    rng_state = 64'h0DDB_1A5E_5BAD_5EED;
    cycle = 0;
    passed = 0;
    failed = 0;
    fill_owner = -1;
    fill_salt = 0;
    set_defaults();
    generate_on = 1'b0;
    tag_gnt_roll = 1'b1;
    bank_gnt_roll = 1'b1;
    park_roll = 1'b0;
    fill_busy = 1'b0;
    wk_valid = 1'b0;
    wk_line = '0;
    wk_acc = '0;
    wk_id = '0;
    wk_slot = '0;
    tag_rdata_reg = '0;
    bank_rdata_reg = '0;
    for (int h = 0; h < HARTS; h++) begin
      req_valid[h] = 1'b0;
      req_addr[h] = '0;
      req_be[h] = '0;
      req_tag[h] = '0;
      req_tx[h] = 1'b0;
      req_uc[h] = 1'b0;
      tx_state[h] = IDLE;
      port_hold[h] = 1'b0;
      abort_point[h] = 1'b0;
    end
    for (int e = 0; e < ENTRIES; e++) ent_valid[e] = 1'b0;
    preload();
    trace_on = $test$plusargs("trace");
    $display("tb_rbh_ldpipe: %0d hart(s), replay queue depth %0d", HARTS, QUEUE_DEPTH);

    clear_counters();
    apply_reset(4);
    finish_test("ready low in reset", 1'b1, "4 reset cycles");

    test_hit_stream();
    test_lost_grants();
    test_misses();
    test_read_bits();
    test_aborts();
    test_uncacheable();
    test_round_robin();
    test_turn_patterns();
    test_cross_hart();
    test_port_hold();
    test_random(1);
    test_random(2);
    test_random(3);
    test_random(4);
    test_random(5);
    test_reset_in_traffic();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
