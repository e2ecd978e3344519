// Storage test environment
`include "rbh_defs.vh"

// The model indexes with int and drives narrow ports from it.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

module tb_rbh_arrays_env #(
    parameter string NAME      = "arrays",
    parameter int    NUM_HARTS = 1,
    parameter int    SETS      = `RBH_SETS_DEF,
    parameter int    WAYS      = `RBH_WAYS_DEF,
    parameter int    CYCLES    = 20000,
    parameter int    SEED      = 1
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int SET_W = $clog2(SETS);
  localparam int WAY_W = $clog2(WAYS);
  localparam int TAG_W = `RBH_LINE_W - SET_W;
  localparam int LEVELS = WAY_W;
  localparam int PLRU_W = WAYS - 1;
  localparam int BANKS = `RBH_BANKS;
  localparam int DATA_W = `RBH_DATA_W;
  localparam int HALF = BANKS / 2;
  localparam int COPIES = 3;
  localparam int HOT_SETS = 4;

  // Stimulus
  logic                      rst_n;
  logic                      ld_tag_req;
  logic                      ld_tag_fresh;
  logic [         SET_W-1:0] ld_tag_set;
  logic                      vt_req;
  logic [         SET_W-1:0] vt_set;
  logic                      st_tag_req;
  logic                      st_tag_commit_prio;
  logic [         SET_W-1:0] st_tag_set;
  logic                      snp_tag_req;
  logic [         SET_W-1:0] snp_tag_set;
  logic [               2:0] tw_req;
  logic [         SET_W-1:0] tw_set;
  logic [         WAY_W-1:0] tw_way;
  logic [         TAG_W-1:0] tw_tag;
  logic                      ld_bank_req;
  logic [         SET_W-1:0] ld_bank_set;
  logic [ `RBH_DW_IDX_W-1:0] ld_bank_idx;
  logic [         BANKS-1:0] smb_aged;
  logic [         BANKS-1:0] smb_rd_req;
  logic [   BANKS*SET_W-1:0] smb_rd_set;
  logic [   BANKS*WAY_W-1:0] smb_rd_way;
  logic [         BANKS-1:0] smb_wr_req;
  logic [   BANKS*SET_W-1:0] smb_wr_set;
  logic [   BANKS*WAY_W-1:0] smb_wr_way;
  logic [  BANKS*DATA_W-1:0] smb_wdata;
  logic                      snp_lr_req;
  logic [         SET_W-1:0] snp_lr_set;
  logic [         WAY_W-1:0] snp_lr_way;
  logic                      ev_lr_req;
  logic [         SET_W-1:0] ev_lr_set;
  logic [         WAY_W-1:0] ev_lr_way;
  logic                      cc_lr_req;
  logic [         SET_W-1:0] cc_lr_set;
  logic [         WAY_W-1:0] cc_lr_way;
  logic                      rf_req;
  logic                      rf_beat;
  logic [         SET_W-1:0] rf_set;
  logic [         WAY_W-1:0] rf_way;
  logic [   `RBH_BEAT_W-1:0] rf_wdata;
  logic [         SET_W-1:0] ld_st_set;
  logic [         SET_W-1:0] st_st_set;
  logic [         SET_W-1:0] snp_st_set;
  logic [         SET_W-1:0] snp_st_set_q;
  logic [         SET_W-1:0] vic_st_set;
  logic                      ld_upd_valid;
  logic [         SET_W-1:0] ld_upd_set;
  logic [         WAY_W-1:0] ld_upd_way;
  logic [     NUM_HARTS-1:0] ld_upd_rset;
  logic                      st_upd_valid;
  logic [         SET_W-1:0] st_upd_set;
  logic [         WAY_W-1:0] st_upd_way;
  logic [     NUM_HARTS-1:0] st_upd_wset;
  logic                      snp_upd_valid;
  logic                      snp_upd_inv;
  logic [         SET_W-1:0] snp_upd_set;
  logic [         WAY_W-1:0] snp_upd_way;
  logic                      fill_upd_valid;
  logic                      fill_upd_unique;
  logic [         SET_W-1:0] fill_upd_set;
  logic [         WAY_W-1:0] fill_upd_way;
  logic [     NUM_HARTS-1:0] fill_upd_rset;
  logic                      upg_upd_valid;
  logic [         SET_W-1:0] upg_upd_set;
  logic [         WAY_W-1:0] upg_upd_way;
  logic                      alloc_upd_valid;
  logic [         SET_W-1:0] alloc_upd_set;
  logic [         WAY_W-1:0] alloc_upd_way;
  logic [     NUM_HARTS-1:0] commit_point;
  logic [     NUM_HARTS-1:0] abort_point;
  logic [          WAYS-1:0] vic_excl;

  // Responses
  logic                      ld_tag_gnt;
  logic [    WAYS*TAG_W-1:0] ld_tag_rdata;
  logic                      vt_gnt;
  logic                      st_tag_gnt;
  logic [    WAYS*TAG_W-1:0] st_tag_rdata;
  logic                      st_tag_wait;
  logic [    WAYS*TAG_W-1:0] snp_tag_rdata;
  logic [               2:0] tw_gnt;
  logic                      ld_bank_gnt;
  logic [   WAYS*DATA_W-1:0] ld_bank_rdata;
  logic [         BANKS-1:0] smb_rd_gnt;
  logic [         BANKS-1:0] smb_wr_gnt;
  logic [  BANKS*DATA_W-1:0] smb_rdata;
  logic                      snp_lr_gnt;
  logic                      ev_lr_gnt;
  logic                      cc_lr_gnt;
  logic [`RBH_LINE_BITS-1:0] line_rdata;
  logic                      rf_gnt;
  logic [          WAYS-1:0] ld_st_valid;
  logic [          WAYS-1:0] ld_st_unique;
  logic [          WAYS-1:0] ld_st_dirty;
  logic [NUM_HARTS*WAYS-1:0] ld_st_r;
  logic [NUM_HARTS*WAYS-1:0] ld_st_w;
  logic [          WAYS-1:0] st_st_valid;
  logic [          WAYS-1:0] st_st_unique;
  logic [          WAYS-1:0] st_st_dirty;
  logic [NUM_HARTS*WAYS-1:0] st_st_r;
  logic [NUM_HARTS*WAYS-1:0] st_st_w;
  logic [          WAYS-1:0] snp_st_valid;
  logic [          WAYS-1:0] snp_st_unique;
  logic [          WAYS-1:0] snp_st_dirty;
  logic [NUM_HARTS*WAYS-1:0] snp_st_r;
  logic [NUM_HARTS*WAYS-1:0] snp_st_w;
  logic [          WAYS-1:0] vic_st_valid;
  logic [          WAYS-1:0] vic_st_unique;
  logic [          WAYS-1:0] vic_st_dirty;
  logic [NUM_HARTS*WAYS-1:0] vic_st_r;
  logic [NUM_HARTS*WAYS-1:0] vic_st_w;
  logic [        PLRU_W-1:0] vic_st_plru;
  logic                      vic_found;
  logic [         WAY_W-1:0] vic_way;
  logic [     `RBH_VK_W-1:0] vic_kind;
  logic [     NUM_HARTS-1:0] vic_sig_insert;
  logic                      vic_capacity;
  logic [     NUM_HARTS-1:0] vic_capacity_harts;

  rbh_arrays #(
      .NUM_HARTS(NUM_HARTS),
      .SETS     (SETS),
      .WAYS     (WAYS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ld_tag_req        (ld_tag_req),
      .ld_tag_fresh      (ld_tag_fresh),
      .ld_tag_set        (ld_tag_set),
      .ld_tag_gnt        (ld_tag_gnt),
      .ld_tag_rdata      (ld_tag_rdata),
      .vt_req            (vt_req),
      .vt_set            (vt_set),
      .vt_gnt            (vt_gnt),
      .st_tag_req        (st_tag_req),
      .st_tag_commit_prio(st_tag_commit_prio),
      .st_tag_set        (st_tag_set),
      .st_tag_gnt        (st_tag_gnt),
      .st_tag_rdata      (st_tag_rdata),
      .st_tag_wait       (st_tag_wait),
      .snp_tag_req       (snp_tag_req),
      .snp_tag_set       (snp_tag_set),
      .snp_tag_rdata     (snp_tag_rdata),
      .tw_req            (tw_req),
      .tw_set            (tw_set),
      .tw_way            (tw_way),
      .tw_tag            (tw_tag),
      .tw_gnt            (tw_gnt),
      .ld_bank_req       (ld_bank_req),
      .ld_bank_set       (ld_bank_set),
      .ld_bank_idx       (ld_bank_idx),
      .ld_bank_gnt       (ld_bank_gnt),
      .ld_bank_rdata     (ld_bank_rdata),
      .smb_aged          (smb_aged),
      .smb_rd_req        (smb_rd_req),
      .smb_rd_set        (smb_rd_set),
      .smb_rd_way        (smb_rd_way),
      .smb_rd_gnt        (smb_rd_gnt),
      .smb_rdata         (smb_rdata),
      .smb_wr_req        (smb_wr_req),
      .smb_wr_set        (smb_wr_set),
      .smb_wr_way        (smb_wr_way),
      .smb_wdata         (smb_wdata),
      .smb_wr_gnt        (smb_wr_gnt),
      .snp_lr_req        (snp_lr_req),
      .snp_lr_set        (snp_lr_set),
      .snp_lr_way        (snp_lr_way),
      .snp_lr_gnt        (snp_lr_gnt),
      .ev_lr_req         (ev_lr_req),
      .ev_lr_set         (ev_lr_set),
      .ev_lr_way         (ev_lr_way),
      .ev_lr_gnt         (ev_lr_gnt),
      .cc_lr_req         (cc_lr_req),
      .cc_lr_set         (cc_lr_set),
      .cc_lr_way         (cc_lr_way),
      .cc_lr_gnt         (cc_lr_gnt),
      .snp_drain_ways    ('0),
      .line_rdata        (line_rdata),
      .rf_req            (rf_req),
      .rf_beat           (rf_beat),
      .rf_set            (rf_set),
      .rf_way            (rf_way),
      .rf_wdata          (rf_wdata),
      .rf_gnt            (rf_gnt),
      .ld_st_set         (ld_st_set),
      .ld_st_valid       (ld_st_valid),
      .ld_st_unique      (ld_st_unique),
      .ld_st_dirty       (ld_st_dirty),
      .ld_st_r           (ld_st_r),
      .ld_st_w           (ld_st_w),
      .st_st_set         (st_st_set),
      .st_st_valid       (st_st_valid),
      .st_st_unique      (st_st_unique),
      .st_st_dirty       (st_st_dirty),
      .st_st_r           (st_st_r),
      .st_st_w           (st_st_w),
      .snp_st_set        (snp_st_set),
      .snp_st_valid      (snp_st_valid),
      .snp_st_unique     (snp_st_unique),
      .snp_st_dirty      (snp_st_dirty),
      .snp_st_r          (snp_st_r),
      .snp_st_w          (snp_st_w),
      .vic_st_set        (vic_st_set),
      .vic_st_valid      (vic_st_valid),
      .vic_st_unique     (vic_st_unique),
      .vic_st_dirty      (vic_st_dirty),
      .vic_st_r          (vic_st_r),
      .vic_st_w          (vic_st_w),
      .vic_st_plru       (vic_st_plru),
      .ld_upd_valid      (ld_upd_valid),
      .ld_upd_set        (ld_upd_set),
      .ld_upd_way        (ld_upd_way),
      .ld_upd_rset       (ld_upd_rset),
      .st_upd_valid      (st_upd_valid),
      .st_upd_set        (st_upd_set),
      .st_upd_way        (st_upd_way),
      .st_upd_wset       (st_upd_wset),
      .snp_upd_valid     (snp_upd_valid),
      .snp_upd_inv       (snp_upd_inv),
      .snp_upd_set       (snp_upd_set),
      .snp_upd_way       (snp_upd_way),
      .fill_upd_valid    (fill_upd_valid),
      .fill_upd_unique   (fill_upd_unique),
      .fill_upd_set      (fill_upd_set),
      .fill_upd_way      (fill_upd_way),
      .fill_upd_rset     (fill_upd_rset),
      .upg_upd_valid     (upg_upd_valid),
      .upg_upd_set       (upg_upd_set),
      .upg_upd_way       (upg_upd_way),
      .alloc_upd_valid   (alloc_upd_valid),
      .alloc_upd_set     (alloc_upd_set),
      .alloc_upd_way     (alloc_upd_way),
      .commit_point      (commit_point),
      .abort_point       (abort_point)
  );

  rbh_victim #(
      .NUM_HARTS(NUM_HARTS),
      .WAYS     (WAYS)
  ) u_victim (
      .line_valid    (vic_st_valid),
      .line_unique   (vic_st_unique),
      .line_dirty    (vic_st_dirty),
      .rbits         (vic_st_r),
      .wbits         (vic_st_w),
      .plru          (vic_st_plru),
      .excl          (vic_excl),
      .found         (vic_found),
      .way           (vic_way),
      .kind          (vic_kind),
      .sig_insert    (vic_sig_insert),
      .capacity      (vic_capacity),
      .capacity_harts(vic_capacity_harts)
  );

  // Reference model of the RAMs and line state
  logic [TAG_W-1:0] m_tag[COPIES][WAYS][SETS];
  bit m_tag_known[COPIES][WAYS][SETS];
  logic [DATA_W-1:0] m_data[BANKS][WAYS][SETS];
  bit m_data_known[BANKS][WAYS][SETS];
  bit m_valid[SETS][WAYS];
  bit m_unique[SETS][WAYS];
  bit m_dirty[SETS][WAYS];
  bit m_r[NUM_HARTS][SETS][WAYS];
  bit m_w[NUM_HARTS][SETS][WAYS];
  bit [PLRU_W-1:0] m_plru[SETS];
  bit [COPIES-1:0] m_written[SETS][WAYS];
  bit m_tw_a_waited;
  int m_tw_b_wait;

  // Grants expected this cycle
  bit [2:0] g_tw;
  bit g_vt;
  bit g_ld_tag;
  bit g_st_tag;
  bit g_ld_bank;
  bit [BANKS-1:0] g_smb_rd;
  bit [BANKS-1:0] g_smb_wr;
  bit g_snp_lr;
  bit g_ev_lr;
  bit g_cc_lr;
  bit g_rf;

  // Read data expected next cycle
  bit e_tag_read[COPIES];
  logic [TAG_W-1:0] e_tag[COPIES][WAYS];
  bit e_tag_known[COPIES][WAYS];
  bit e_ld_bank;
  logic [DATA_W-1:0] e_ld_data[WAYS];
  bit e_ld_known[WAYS];
  bit e_smb[BANKS];
  logic [DATA_W-1:0] e_smb_data[BANKS];
  bit e_smb_known[BANKS];
  bit e_line;
  logic [DATA_W-1:0] e_line_data[BANKS];
  bit e_line_known[BANKS];

  // Stimulus state
  int cycle;
  int density;
  int collide_pct;
  bit tw_alloc;
  bit [2:0] tw_pending;
  int fill_ready[$];
  int hot[HOT_SETS];
  int data_checks;
  int data_skipped;
  int victim_checks;
  int event_count[string];

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic int pick_set();
    if (SETS > HOT_SETS && chance(85)) begin
      return hot[$urandom_range(HOT_SETS-1)];
    end
    return $urandom_range(SETS - 1);
  endfunction

  function automatic int pick_way();
    return $urandom_range(WAYS - 1);
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  function automatic int bit_reverse(int value);
    int result = 0;
    for (int i = 0; i < LEVELS; i++) begin
      result = (result << 1) | ((value >> i) & 1);
    end
    return result;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("[%s] FAIL cycle %0d: %s", NAME, cycle, what);
      end
    end
  endtask

  // Clear every request
  task automatic idle();
    ld_tag_req = 0;
    ld_tag_fresh = 0;
    vt_req = 0;
    st_tag_req = 0;
    st_tag_commit_prio = 0;
    snp_tag_req = 0;
    tw_req = 0;
    ld_bank_req = 0;
    smb_aged = 0;
    smb_rd_req = 0;
    smb_wr_req = 0;
    snp_lr_req = 0;
    ev_lr_req = 0;
    cc_lr_req = 0;
    rf_req = 0;
    ld_upd_valid = 0;
    st_upd_valid = 0;
    snp_upd_valid = 0;
    fill_upd_valid = 0;
    upg_upd_valid = 0;
    alloc_upd_valid = 0;
    commit_point = 0;
    abort_point = 0;
    vic_excl = 0;
    ld_upd_rset = 0;
    st_upd_wset = 0;
    fill_upd_rset = 0;
    snp_upd_inv = 0;
    fill_upd_unique = 0;
  endtask

  // Touch the model PLRU: each node on the path points away from the way
  task automatic m_touch(int set, int way);
    int node = 0;
    for (int level = 0; level < LEVELS; level++) begin
      int side = (way >> (LEVELS - 1 - level)) & 1;
      m_plru[set][node] = (side == 0);
      node = 2 * node + 1 + side;
    end
  endtask

  // Arbitrate as the priority tables say
  localparam int FREE = 0, LINE = 1, REFILL = 2, MERGE = 3, LOAD = 4;

  task automatic model_grants();
    int owner[BANKS][WAYS];
    bit aged;

    g_tw = 0;
    g_tw[0] = tw_req[0] && (!ld_tag_fresh || vt_req || m_tw_a_waited);
    g_vt = vt_req && !tw_req[0];
    g_ld_tag = ld_tag_req && !g_tw[0] && !vt_req;

    aged = m_tw_b_wait >= 4 && !st_tag_commit_prio;
    g_tw[1] = tw_req[1] && (!st_tag_req || aged);
    g_st_tag = st_tag_req && !g_tw[1];

    g_tw[2] = tw_req[2] && !snp_tag_req;

    foreach (owner[b, w]) owner[b][w] = FREE;
    g_snp_lr = 0;
    g_ev_lr = 0;
    g_cc_lr = 0;
    g_rf = 0;
    g_ld_bank = 0;
    g_smb_rd = 0;
    g_smb_wr = 0;
    if (snp_lr_req) begin
      g_snp_lr = 1;
    end else if (rf_req) begin
      g_rf = 1;
      for (int b = 0; b < HALF; b++) owner[rf_beat*HALF+b][rf_way] = REFILL;
    end else if (cc_lr_req) begin
      g_cc_lr = 1;
    end else if (ev_lr_req) begin
      g_ev_lr = 1;
    end
    if (g_snp_lr || g_ev_lr || g_cc_lr) begin
      int lr_way = g_snp_lr ? snp_lr_way : g_ev_lr ? ev_lr_way : cc_lr_way;
      for (int b = 0; b < BANKS; b++) owner[b][lr_way] = LINE;
    end

    // A load needs every way of its bank, so a line read or refill on any of
    // its ways keeps it out, and so does an aged merge op of another set on
    // that bank. A merge op of the load's own set shares the cycle with it.
    if (ld_bank_req) begin
      int b = ld_bank_idx;
      bit rd_apart = smb_rd_req[b] && smb_rd_set[b*SET_W+:SET_W] != ld_bank_set;
      bit wr_apart = smb_wr_req[b] && smb_wr_set[b*SET_W+:SET_W] != ld_bank_set;
      bit free = !((rd_apart || wr_apart) && smb_aged[b]);
      for (int w = 0; w < WAYS; w++) if (owner[b][w] != FREE) free = 0;
      if (free) begin
        for (int w = 0; w < WAYS; w++) owner[b][w] = LOAD;
        g_ld_bank = 1;
      end
    end

    // Merge ops go per macro, the write first. Each waits for a requesting
    // load of another set unless aged.
    for (int b = 0; b < BANKS; b++) begin
      bit ld_here = ld_bank_req && ld_bank_idx == b;
      int wr_way = smb_wr_way[b*WAY_W+:WAY_W];
      int rd_way = smb_rd_way[b*WAY_W+:WAY_W];
      bit wr_same = smb_wr_set[b*SET_W+:SET_W] == ld_bank_set;
      bit rd_same = smb_rd_set[b*SET_W+:SET_W] == ld_bank_set;
      if (smb_wr_req[b] && (smb_aged[b] || !ld_here || wr_same) &&
          (owner[b][wr_way] == FREE || (owner[b][wr_way] == LOAD && wr_same))) begin
        owner[b][wr_way] = MERGE;
        g_smb_wr[b] = 1;
      end
      if (smb_rd_req[b] && (smb_aged[b] || !ld_here || rd_same) &&
          (owner[b][rd_way] == FREE || (owner[b][rd_way] == LOAD && rd_same))) begin
        owner[b][rd_way] = MERGE;
        g_smb_rd[b] = 1;
      end
    end
  endtask

  // Read and write the model RAMs for the granted operations
  task automatic model_rams();
    int read_set[COPIES];
    int set;
    int way;

    e_tag_read[0] = g_vt || g_ld_tag;
    read_set[0]   = g_vt ? vt_set : ld_tag_set;
    e_tag_read[1] = g_st_tag;
    read_set[1]   = st_tag_set;
    e_tag_read[2] = snp_tag_req;
    read_set[2]   = snp_tag_set;
    for (int copy = 0; copy < COPIES; copy++) begin
      for (int w = 0; w < WAYS; w++) begin
        e_tag[copy][w] = m_tag[copy][w][read_set[copy]];
        e_tag_known[copy][w] = m_tag_known[copy][w][read_set[copy]];
      end
    end

    if (alloc_upd_valid) m_written[alloc_upd_set][alloc_upd_way] = 0;
    for (int copy = 0; copy < COPIES; copy++) begin
      if (g_tw[copy]) begin
        m_tag[copy][tw_way][tw_set] = tw_tag;
        m_tag_known[copy][tw_way][tw_set] = 1;
        m_written[tw_set][tw_way][copy] = 1;
      end
    end

    e_line = g_snp_lr || g_ev_lr || g_cc_lr;
    set = g_snp_lr ? snp_lr_set : g_ev_lr ? ev_lr_set : cc_lr_set;
    way = g_snp_lr ? snp_lr_way : g_ev_lr ? ev_lr_way : cc_lr_way;
    for (int b = 0; b < BANKS; b++) begin
      e_line_data[b]  = m_data[b][way][set];
      e_line_known[b] = m_data_known[b][way][set];
    end

    e_ld_bank = g_ld_bank;
    for (int w = 0; w < WAYS; w++) begin
      e_ld_data[w]  = m_data[ld_bank_idx][w][ld_bank_set];
      e_ld_known[w] = m_data_known[ld_bank_idx][w][ld_bank_set];
    end

    // A load that shares its macro with a merge write reads the written word
    if (g_ld_bank && g_smb_wr[ld_bank_idx]) begin
      way = smb_wr_way[ld_bank_idx*WAY_W+:WAY_W];
      e_ld_data[way]  = smb_wdata[ld_bank_idx*DATA_W+:DATA_W];
      e_ld_known[way] = 1;
    end

    for (int b = 0; b < BANKS; b++) begin
      set = smb_rd_set[b*SET_W+:SET_W];
      way = smb_rd_way[b*WAY_W+:WAY_W];
      e_smb[b] = g_smb_rd[b];
      e_smb_data[b] = m_data[b][way][set];
      e_smb_known[b] = m_data_known[b][way][set];
      if (g_smb_wr[b]) begin
        set = smb_wr_set[b*SET_W+:SET_W];
        way = smb_wr_way[b*WAY_W+:WAY_W];
        m_data[b][way][set] = smb_wdata[b*DATA_W+:DATA_W];
        m_data_known[b][way][set] = 1;
      end
    end

    if (g_rf) begin
      for (int b = 0; b < HALF; b++) begin
        m_data[rf_beat*HALF+b][rf_way][rf_set] = rf_wdata[b*DATA_W+:DATA_W];
        m_data_known[rf_beat*HALF+b][rf_way][rf_set] = 1;
      end
    end

    if (g_tw[0]) m_tw_a_waited = 0;
    else if (tw_req[0]) m_tw_a_waited = 1;

    if (tw_req[1] && !g_tw[1]) begin
      if (m_tw_b_wait < 4) m_tw_b_wait++;
    end else begin
      m_tw_b_wait = 0;
    end
  endtask

  // Apply line-state updates one after the other, the later one winning
  task automatic model_updates();
    if (ld_upd_valid) begin
      for (int h = 0; h < NUM_HARTS; h++) begin
        if (ld_upd_rset[h]) m_r[h][ld_upd_set][ld_upd_way] = 1;
      end
      m_touch(ld_upd_set, ld_upd_way);
    end
    if (st_upd_valid) begin
      m_dirty[st_upd_set][st_upd_way] = 1;
      for (int h = 0; h < NUM_HARTS; h++) begin
        if (st_upd_wset[h]) m_w[h][st_upd_set][st_upd_way] = 1;
      end
      m_touch(st_upd_set, st_upd_way);
    end
    if (upg_upd_valid) begin
      m_unique[upg_upd_set][upg_upd_way] = 1;
    end
    if (fill_upd_valid) begin
      m_valid[fill_upd_set][fill_upd_way]  = 1;
      m_unique[fill_upd_set][fill_upd_way] = fill_upd_unique;
      m_dirty[fill_upd_set][fill_upd_way]  = 0;
      for (int h = 0; h < NUM_HARTS; h++) begin
        m_r[h][fill_upd_set][fill_upd_way] = fill_upd_rset[h];
        m_w[h][fill_upd_set][fill_upd_way] = 0;
      end
      m_touch(fill_upd_set, fill_upd_way);
    end
    if (snp_upd_valid) begin
      if (snp_upd_inv) m_valid[snp_upd_set][snp_upd_way] = 0;
      m_unique[snp_upd_set][snp_upd_way] = 0;
      m_dirty[snp_upd_set][snp_upd_way]  = 0;
    end
    if (alloc_upd_valid) begin
      m_valid[alloc_upd_set][alloc_upd_way]  = 0;
      m_unique[alloc_upd_set][alloc_upd_way] = 0;
      m_dirty[alloc_upd_set][alloc_upd_way]  = 0;
      for (int h = 0; h < NUM_HARTS; h++) begin
        m_r[h][alloc_upd_set][alloc_upd_way] = 0;
        m_w[h][alloc_upd_set][alloc_upd_way] = 0;
      end
    end
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (abort_point[h] || commit_point[h]) begin
        for (int s = 0; s < SETS; s++) begin
          for (int w = 0; w < WAYS; w++) begin
            if (abort_point[h] && m_w[h][s][w]) begin
              m_valid[s][w]  = 0;
              m_unique[s][w] = 0;
              m_dirty[s][w]  = 0;
            end
            m_r[h][s][w] = 0;
            m_w[h][s][w] = 0;
          end
        end
      end
    end
  endtask

  // Compare one state read port with the model
  task automatic check_state(string port, int set, logic [WAYS-1:0] valid,
                             logic [WAYS-1:0] exclusive, logic [WAYS-1:0] dirty,
                             logic [NUM_HARTS*WAYS-1:0] rbits, logic [NUM_HARTS*WAYS-1:0] wbits);
    logic [WAYS-1:0] exp_valid;
    logic [WAYS-1:0] exp_unique;
    logic [WAYS-1:0] exp_dirty;
    logic [NUM_HARTS*WAYS-1:0] exp_r;
    logic [NUM_HARTS*WAYS-1:0] exp_w;
    for (int w = 0; w < WAYS; w++) begin
      exp_valid[w]  = m_valid[set][w];
      exp_unique[w] = m_unique[set][w];
      exp_dirty[w]  = m_dirty[set][w];
      for (int h = 0; h < NUM_HARTS; h++) begin
        exp_r[h*WAYS+w] = m_r[h][set][w];
        exp_w[h*WAYS+w] = m_w[h][set][w];
      end
    end
    check(
        valid === exp_valid && exclusive === exp_unique && dirty === exp_dirty &&
          rbits === exp_r && wbits === exp_w,
        $sformatf(
        "%s state of set %0d: v%b u%b d%b r%b w%b, model v%b u%b d%b r%b w%b",
        port,
        set,
        valid,
        exclusive,
        dirty,
        rbits,
        wbits,
        exp_valid,
        exp_unique,
        exp_dirty,
        exp_r,
        exp_w
        ));
  endtask

  task automatic check_word(bit known, logic [DATA_W-1:0] got, logic [DATA_W-1:0] want,
                            string what);
    if (!known) begin
      data_skipped++;
      return;
    end
    data_checks++;
    check(got === want, $sformatf("%s read %h, model %h", what, got, want));
  endtask

  // Check read data registered at the last edge
  task automatic check_rdata();
    logic [WAYS*TAG_W-1:0] tag_bus[COPIES];
    tag_bus[0] = ld_tag_rdata;
    tag_bus[1] = st_tag_rdata;
    tag_bus[2] = snp_tag_rdata;
    for (int copy = 0; copy < COPIES; copy++) begin
      if (e_tag_read[copy]) begin
        for (int w = 0; w < WAYS; w++) begin
          check_word(e_tag_known[copy][w], DATA_W'(tag_bus[copy][w*TAG_W+:TAG_W]),
                     DATA_W'(e_tag[copy][w]), $sformatf("tag copy %0d way %0d", copy, w));
        end
      end
    end
    if (e_ld_bank) begin
      for (int w = 0; w < WAYS; w++) begin
        check_word(e_ld_known[w], ld_bank_rdata[w*DATA_W+:DATA_W], e_ld_data[w], $sformatf(
                   "load bank way %0d", w));
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      if (e_smb[b]) begin
        check_word(e_smb_known[b], smb_rdata[b*DATA_W+:DATA_W], e_smb_data[b], $sformatf(
                   "merge-buffer bank %0d", b));
      end
      if (e_line) begin
        check_word(e_line_known[b], line_rdata[b*DATA_W+:DATA_W], e_line_data[b], $sformatf(
                   "line bank %0d", b));
      end
    end
  endtask

  // Check grants and state, then advance the model
  task automatic check_cycle();
    model_grants();
    check({tw_gnt, vt_gnt, ld_tag_gnt, st_tag_gnt} === {g_tw, g_vt, g_ld_tag, g_st_tag}, $sformatf(
          "tag grants tw%b vt%b ld%b st%b, model tw%b vt%b ld%b st%b",
          tw_gnt,
          vt_gnt,
          ld_tag_gnt,
          st_tag_gnt,
          g_tw,
          g_vt,
          g_ld_tag,
          g_st_tag
          ));
    check(st_tag_wait === (m_tw_b_wait != 0), $sformatf(
          "copy-B write wait %b, model waited %0d cycles", st_tag_wait, m_tw_b_wait));
    check(
        {snp_lr_gnt, ev_lr_gnt, cc_lr_gnt, rf_gnt, ld_bank_gnt, smb_rd_gnt, smb_wr_gnt} ===
              {g_snp_lr, g_ev_lr, g_cc_lr, g_rf, g_ld_bank, g_smb_rd, g_smb_wr},
        $sformatf(
        "bank grants snp%b ev%b cc%b rf%b ld%b smb rd%b wr%b, model %b%b%b%b%b rd%b wr%b",
        snp_lr_gnt,
        ev_lr_gnt,
        cc_lr_gnt,
        rf_gnt,
        ld_bank_gnt,
        smb_rd_gnt,
        smb_wr_gnt,
        g_snp_lr,
        g_ev_lr,
        g_cc_lr,
        g_rf,
        g_ld_bank,
        g_smb_rd,
        g_smb_wr
        ));
    check_state("ld", ld_st_set, ld_st_valid, ld_st_unique, ld_st_dirty, ld_st_r, ld_st_w);
    check_state("st", st_st_set, st_st_valid, st_st_unique, st_st_dirty, st_st_r, st_st_w);
    check_state("snp", snp_st_set_q, snp_st_valid, snp_st_unique, snp_st_dirty, snp_st_r, snp_st_w);
    check_state("vic", vic_st_set, vic_st_valid, vic_st_unique, vic_st_dirty, vic_st_r, vic_st_w);
    check(vic_st_plru === m_plru[vic_st_set], $sformatf(
          "plru of set %0d %b, model %b", vic_st_set, vic_st_plru, m_plru[vic_st_set]));

    if (tw_req[0] && g_ld_tag) event_count["port load ahead of copy-A write"]++;
    if (tw_req[0] && ld_tag_fresh && !vt_req && g_tw[0]) event_count["copy-A write after its load turn"]++;
    if (tw_req[0] && ld_tag_req && !ld_tag_fresh && !vt_req) event_count["copy-A write over replayed load"]++;
    if (tw_req[1] && st_tag_req && g_tw[1]) event_count["copy-B write took the port"]++;
    if (tw_req[1] && st_tag_req && m_tw_b_wait >= 4 && st_tag_commit_prio)
      event_count["commit priority held copy B"]++;
    if (abort_point != 0) event_count["abort point"]++;
    if (commit_point != 0) event_count["commit point"]++;
    if (g_rf && ev_lr_req) event_count["refill beat over eviction read"]++;
    if (g_ld_bank && (smb_rd_req | smb_wr_req) != 0 &&
        (g_smb_rd != smb_rd_req || g_smb_wr != smb_wr_req))
      event_count["load over merge op"]++;
    if (((smb_rd_req & g_smb_rd) | (smb_wr_req & g_smb_wr)) & smb_aged != 0 && ld_bank_req &&
        !g_ld_bank)
      event_count["aged merge op over load"]++;
    if ((g_smb_rd & g_smb_wr) != 0) event_count["merge read and write in one bank"]++;
    if ((g_snp_lr || g_ev_lr || g_cc_lr) && (g_smb_rd | g_smb_wr) != 0)
      event_count["merge op beside a line read"]++;

    model_rams();
    model_updates();
    for (int i = 0; i < COPIES; i++) begin
      if (g_tw[i]) tw_pending[i] = 0;
    end
    if (tw_alloc && tw_pending == 0 && m_written[tw_set][tw_way] == 3'b111) begin
      fill_ready.push_back(tw_set * WAYS + tw_way);
      tw_alloc = 0;
    end
  endtask

  // Snoop state comes a cycle after its set
  always @(posedge clk) snp_st_set_q <= snp_st_set;

  // Check every cycle out of reset, after the stimulus has settled
  initial begin
    forever begin
      @(posedge clk);
      #3;
      if (rst_n) begin
        cycle++;
        check_rdata();
        check_cycle();
      end
    end
  end

  // Start driving the next cycle
  task automatic next_cycle();
    @(posedge clk);
    #1;
    idle();
  endtask

  // Random requests, kept as flops in the requesters would keep them
  task automatic random_requests();
    ld_tag_req = chance(density);
    ld_tag_fresh = ld_tag_req && chance(50);
    ld_tag_set = pick_set();
    vt_req = chance(density / 3);
    vt_set = pick_set();
    st_tag_req = chance(density + 10);
    st_tag_set = pick_set();
    st_tag_commit_prio = chance(20);
    snp_tag_req = chance(density / 2);
    snp_tag_set = pick_set();

    if (tw_pending == 0 && chance(density / 2)) begin
      tw_set = pick_set();
      tw_way = pick_way();
      tw_tag = TAG_W'(random64());
      tw_pending = chance(80) ? 3'b111 : 3'($urandom_range(1, 7));
      tw_alloc = chance(80);
      alloc_upd_valid = tw_alloc;
      alloc_upd_set = tw_set;
      alloc_upd_way = tw_way;
    end
    tw_req = tw_pending;

    ld_bank_req = chance(density);
    ld_bank_set = pick_set();
    ld_bank_idx = $urandom_range(BANKS - 1);
    for (int b = 0; b < BANKS; b++) begin
      smb_aged[b] = chance(30);
      smb_rd_req[b] = chance(density / 3);
      smb_rd_set[b*SET_W+:SET_W] = pick_set();
      smb_rd_way[b*WAY_W+:WAY_W] = pick_way();
      smb_wr_req[b] = chance(density / 3);
      smb_wr_set[b*SET_W+:SET_W] = pick_set();
      smb_wr_way[b*WAY_W+:WAY_W] = pick_way();
      smb_wdata[b*DATA_W+:DATA_W] = random64();

      // Put some merge ops on the load's set, where they share its bank
      if (chance(25)) smb_rd_set[b*SET_W+:SET_W] = ld_bank_set;
      if (chance(25)) smb_wr_set[b*SET_W+:SET_W] = ld_bank_set;
    end
    snp_lr_req = chance(density / 6);
    snp_lr_set = pick_set();
    snp_lr_way = pick_way();
    ev_lr_req = chance(density / 4);
    ev_lr_set = pick_set();
    ev_lr_way = pick_way();
    cc_lr_req = chance(density / 4);
    cc_lr_set = pick_set();
    cc_lr_way = pick_way();
    rf_req = chance(density / 3);
    rf_beat = chance(50);
    rf_set = pick_set();
    rf_way = pick_way();
    for (int i = 0; i < `RBH_BEAT_W / 64; i++) rf_wdata[i*64+:64] = random64();

    ld_st_set  = pick_set();
    st_st_set  = pick_set();
    snp_st_set = pick_set();
    vic_st_set = pick_set();
    vic_excl   = WAYS'(random64());
  endtask

  // Random line-state updates, sometimes all on one line
  task automatic random_updates();
    bit collide = chance(collide_pct);
    int set = pick_set();
    int way = pick_way();

    ld_upd_valid = chance(density);
    ld_upd_set = collide ? set : pick_set();
    ld_upd_way = collide ? way : pick_way();
    ld_upd_rset = NUM_HARTS'($urandom);

    // Store only to valid lines
    st_upd_valid = chance(density);
    st_upd_set = collide ? set : pick_set();
    st_upd_way = collide ? way : pick_way();
    st_upd_valid = st_upd_valid && m_valid[st_upd_set][st_upd_way];
    st_upd_wset = NUM_HARTS'($urandom);

    snp_upd_valid = chance(density / 3);
    snp_upd_inv = chance(50);
    snp_upd_set = collide ? set : pick_set();
    snp_upd_way = collide ? way : pick_way();

    upg_upd_valid = chance(density / 4);
    upg_upd_set = collide ? set : pick_set();
    upg_upd_way = collide ? way : pick_way();

    if (!alloc_upd_valid && chance(density / 8)) begin
      alloc_upd_valid = 1;
      alloc_upd_set   = collide ? set : pick_set();
      alloc_upd_way   = collide ? way : pick_way();
    end

    // Fill only lines whose three tag copies were written
    if (fill_ready.size() > 0 && chance(density)) begin
      int line = fill_ready.pop_front();
      bit allocated = alloc_upd_valid && alloc_upd_set * WAYS + alloc_upd_way == line;
      if (m_written[line/WAYS][line%WAYS] == 3'b111 && !m_valid[line/WAYS][line%WAYS] &&
          !allocated) begin
        fill_upd_valid = 1;
        fill_upd_set = line / WAYS;
        fill_upd_way = line % WAYS;
        fill_upd_unique = chance(50);
        fill_upd_rset = NUM_HARTS'($urandom);
        if (collide) begin
          ld_upd_set  = fill_upd_set;
          ld_upd_way  = fill_upd_way;
          snp_upd_set = fill_upd_set;
          snp_upd_way = fill_upd_way;
          upg_upd_set = fill_upd_set;
          upg_upd_way = fill_upd_way;
        end
      end
    end

    for (int h = 0; h < NUM_HARTS; h++) begin
      if (chance(2)) begin
        if (chance(50)) abort_point[h] = 1;
        else commit_point[h] = 1;
      end
    end
  endtask

  // Allocate, write all tag copies, then fill
  task automatic install(int set, int way, bit exclusive, logic [NUM_HARTS-1:0] rset);
    next_cycle();
    alloc_upd_valid = 1;
    alloc_upd_set = set;
    alloc_upd_way = way;
    tw_req = 3'b111;
    tw_set = set;
    tw_way = way;
    tw_tag = TAG_W'(random64());
    next_cycle();
    fill_upd_valid = 1;
    fill_upd_set = set;
    fill_upd_way = way;
    fill_upd_unique = exclusive;
    fill_upd_rset = rset;
  endtask

  // Compare every set through the four state ports
  task automatic sweep();
    for (int s = 0; s < SETS; s += 4) begin
      next_cycle();
      ld_st_set  = s;
      st_st_set  = (s + 1) % SETS;
      snp_st_set = (s + 2) % SETS;
      vic_st_set = (s + 3) % SETS;
    end
  endtask

  // Walk the victim order on one set
  task automatic plru_order(int set);
    for (int w = 0; w < WAYS; w++) begin
      install(set, w, 1, 0);
    end
    for (int k = 0; k < 2 * WAYS; k++) begin
      next_cycle();
      vic_st_set = set;
      #1;
      victim_checks++;
      check(vic_found && vic_way == bit_reverse(k % WAYS
            ) && vic_kind == `RBH_VK_EVICT && !vic_capacity && vic_sig_insert == 0 &&
                vic_capacity_harts == 0,
            $sformatf(
            "victim %0d of set %0d is way %0d kind %0d, expected way %0d",
            k,
            set,
            vic_way,
            vic_kind,
            bit_reverse(
                k % WAYS
            )
            ));
      install(set, bit_reverse(k % WAYS), 0, 0);
    end
  endtask

  // Mark many lines transactional, then flash-clear them
  task automatic flash_test(int hart, bit abort);
    string kind = abort ? "abort" : "commit";
    int marked = 0;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (!m_valid[s][w]) install(s, w, 1, 0);
      end
    end
    for (int i = 0; i < SETS * WAYS / 2 + 32; i++) begin
      next_cycle();
      st_upd_set   = $urandom_range(SETS - 1);
      st_upd_way   = pick_way();
      st_upd_valid = m_valid[st_upd_set][st_upd_way];
      st_upd_wset  = NUM_HARTS'($urandom_range(1, (1 << NUM_HARTS) - 1));
      ld_upd_valid = 1;
      ld_upd_set   = $urandom_range(SETS - 1);
      ld_upd_way   = pick_way();
      ld_upd_rset  = NUM_HARTS'($urandom_range(1, (1 << NUM_HARTS) - 1));
      marked += st_upd_valid;
    end
    sweep();
    next_cycle();
    if (abort) abort_point[hart] = 1;
    else commit_point[hart] = 1;
    sweep();
    $display("[%s] flash %s of hart %0d after %0d store marks checked", NAME, kind, hart, marked);
  endtask

  initial begin
    done = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    density = 50;
    collide_pct = 30;
    tw_pending = 0;
    tw_alloc = 0;
    m_tw_a_waited = 0;
    m_tw_b_wait = 0;
    data_checks = 0;
    data_skipped = 0;
    victim_checks = 0;
    hot = '{0, 1, SETS / 2, SETS - 1};
    void'($urandom(SEED));
    foreach (e_tag_read[i]) e_tag_read[i] = 0;
    e_ld_bank = 0;
    e_line = 0;
    foreach (e_smb[b]) e_smb[b] = 0;
    for (int s = 0; s < SETS; s++) begin
      m_plru[s] = 0;
      for (int w = 0; w < WAYS; w++) begin
        m_valid[s][w]   = 0;
        m_unique[s][w]  = 0;
        m_dirty[s][w]   = 0;
        m_written[s][w] = 0;
        for (int h = 0; h < NUM_HARTS; h++) begin
          m_r[h][s][w] = 0;
          m_w[h][s][w] = 0;
        end
        for (int c = 0; c < COPIES; c++) m_tag_known[c][w][s] = 0;
        for (int b = 0; b < BANKS; b++) m_data_known[b][w][s] = 0;
      end
    end

    // Hold reset with random traffic on the inputs
    rst_n = 0;
    for (int i = 0; i < 5; i++) begin
      @(posedge clk);
      #1;
      idle();
      random_requests();
      random_updates();
      tw_pending = 0;
      tw_alloc   = 0;
      fill_ready.delete();
    end
    next_cycle();
    rst_n = 1;
    ld_st_set = 0;
    st_st_set = 0;
    snp_st_set = 0;
    vic_st_set = 0;
    $display("[%s] reset done, sweeping line state", NAME);
    sweep();

    $display("[%s] victim order on sets 0 and %0d", NAME, SETS - 1);
    plru_order(0);
    plru_order(SETS - 1);

    $display("[%s] flash commit and abort", NAME);
    flash_test(0, 1);
    flash_test(NUM_HARTS - 1, 0);
    flash_test(NUM_HARTS - 1, 1);

    for (int i = 0; i < CYCLES; i++) begin
      if (i % 1000 == 0) begin
        density = $urandom_range(20, 100);
        collide_pct = $urandom_range(0, 80);
      end
      next_cycle();
      random_requests();
      random_updates();
      if ((i + 1) % 5000 == 0) begin
        $display("[%s] random cycle %0d: %0d passed, %0d failed", NAME, i + 1, passed, failed);
      end
    end
    sweep();
    next_cycle();
    next_cycle();
    #5;

    foreach (event_count[name]) begin
      $display("[%s] covered %-32s %0d times", NAME, name, event_count[name]);
    end
    $display("[%s] %0d data words compared, %0d never written, %0d victim choices", NAME,
             data_checks, data_skipped, victim_checks);
    done = 1;
  end

endmodule
