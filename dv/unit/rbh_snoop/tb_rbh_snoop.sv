// Snoop pipe unit testbench
`include "rbh_defs.vh"

module tb_rbh_snoop #(
    parameter NUM_HARTS = 2
);

  localparam SETS = `RBH_SETS_DEF;
  localparam WAYS = `RBH_WAYS_DEF;
  localparam MSHRS = `RBH_MSHRS_DEF;
  localparam WBUF = `RBH_WBUF_DEF;
  localparam SNP_CREDITS = `RBH_SNP_CREDITS_DEF;
  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam TAG_W = `RBH_LINE_W - SET_W;
  localparam MSHR_W = $clog2(MSHRS);
  localparam WBUF_W = $clog2(WBUF);
  localparam LINE_BITS = `RBH_LINE_BITS;
  localparam BEAT_W = `RBH_BEAT_W;

  // Line pool: a few sets, a few tags per set
  localparam POOL_SETS = 4;
  localparam POOL_TAGS = 12;
  localparam POOL = POOL_SETS * POOL_TAGS;
  localparam MSHR_MODEL = 4;
  localparam CYCLES = 40000;
  localparam RESET_AT = 21000;
  localparam BOUND = 12;
  localparam DATA_BOUND = 14;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT ports
  logic                      sin_valid;
  logic [ `RBH_SNP_OP_W-1:0] sin_op;
  logic [   `RBH_LINE_W-1:0] sin_line;
  logic [ `RBH_SNP_ID_W-1:0] sin_id;
  logic                      slot_release;
  logic                      srsp_valid;
  logic                      srsp_ready;
  logic [ `RBH_SNP_ID_W-1:0] srsp_id;
  logic [     `RBH_ST_W-1:0] srsp_state;
  logic                      srsp_data;
  logic                      sdat_valid;
  logic                      sdat_ready;
  logic [ `RBH_SNP_ID_W-1:0] sdat_id;
  logic                      sdat_beat;
  logic [        BEAT_W-1:0] sdat_data;
  logic                      snp_tag_req;
  logic [         SET_W-1:0] snp_tag_set;
  logic [    WAYS*TAG_W-1:0] snp_tag_rdata;
  logic [         SET_W-1:0] snp_st_set;
  logic [         SET_W-1:0] snp_st_set_q;
  logic [          WAYS-1:0] snp_st_valid;
  logic [          WAYS-1:0] snp_st_unique;
  logic [          WAYS-1:0] snp_st_dirty;
  logic [NUM_HARTS*WAYS-1:0] snp_st_r;
  logic [NUM_HARTS*WAYS-1:0] snp_st_w;
  logic                      snp_upd_valid;
  logic                      snp_upd_inv;
  logic [         SET_W-1:0] snp_upd_set;
  logic [         WAY_W-1:0] snp_upd_way;
  logic                      p2_hit_valid;
  logic                      p2_hit_inv;
  logic [         SET_W-1:0] p2_hit_set;
  logic [         WAY_W-1:0] p2_hit_way;
  logic [       SNP_CREDITS-1:0] snp_drain_valid;
  logic [ SNP_CREDITS*SET_W-1:0] snp_drain_set;
  logic [ SNP_CREDITS*WAY_W-1:0] snp_drain_way;
  logic [       SNP_CREDITS-1:0] snp_drain_busy;
  logic                      snp_lr_req;
  logic [         SET_W-1:0] snp_lr_set;
  logic [         WAY_W-1:0] snp_lr_way;
  logic                      snp_lr_gnt;
  logic [     LINE_BITS-1:0] line_rdata;
  logic [        `RBH_BANKS-1:0] smb_wr_gnt;
  logic [  `RBH_BANKS*SET_W-1:0] smb_wr_set;
  logic [  `RBH_BANKS*WAY_W-1:0] smb_wr_way;
  logic [     LINE_BITS-1:0] smb_wdata;
  logic                      l2_hit_valid;
  logic [         SET_W-1:0] l2_hit_set;
  logic [         WAY_W-1:0] l2_hit_way;
  logic                      l2_hit_tx;
  logic [   `RBH_HART_W-1:0] l2_hit_hart;
  logic                      ssq_valid;
  logic [   `RBH_LINE_W-1:0] ssq_line;
  logic [     NUM_HARTS-1:0] ssq_hit;
  logic [   `RBH_LINE_W-1:0] snq_line;
  logic                      snq_hit;
  logic [        MSHR_W-1:0] snq_id;
  logic                      snq_upg_pending;
  logic                      snq_data_recv;
  logic                      snl_valid;
  logic [        MSHR_W-1:0] snl_id;
  logic [   `RBH_LINE_W-1:0] wsq_line;
  logic                      wsq_hit;
  logic [        WBUF_W-1:0] wsq_id;
  logic                      wsq_has_data;
  logic                      wsq_clean_copy;
  logic [        WBUF_W-1:0] wsr_id;
  logic                      wsr_ready;
  logic [     LINE_BITS-1:0] wsr_data;
  logic [     NUM_HARTS-1:0] tx_active;
  logic [     NUM_HARTS-1:0] commit_point;
  logic [     NUM_HARTS-1:0] abort_point;
  logic [     NUM_HARTS-1:0] conf_det;
  logic [   `RBH_LINE_W-1:0] conf_line;
  logic                      proto_err;

  rbh_snoop #(
      .NUM_HARTS  (NUM_HARTS),
      .SETS       (SETS),
      .WAYS       (WAYS),
      .MSHRS      (MSHRS),
      .WBUF       (WBUF),
      .SNP_CREDITS(SNP_CREDITS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .sin_valid      (sin_valid),
      .sin_op         (sin_op),
      .sin_line       (sin_line),
      .sin_id         (sin_id),
      .slot_release   (slot_release),
      .srsp_valid     (srsp_valid),
      .srsp_ready     (srsp_ready),
      .srsp_id        (srsp_id),
      .srsp_state     (srsp_state),
      .srsp_data      (srsp_data),
      .sdat_valid     (sdat_valid),
      .sdat_ready     (sdat_ready),
      .sdat_id        (sdat_id),
      .sdat_beat      (sdat_beat),
      .sdat_data      (sdat_data),
      .snp_tag_req    (snp_tag_req),
      .snp_tag_set    (snp_tag_set),
      .snp_tag_rdata  (snp_tag_rdata),
      .snp_st_set     (snp_st_set),
      .snp_st_valid   (snp_st_valid),
      .snp_st_unique  (snp_st_unique),
      .snp_st_dirty   (snp_st_dirty),
      .snp_st_r       (snp_st_r),
      .snp_st_w       (snp_st_w),
      .snp_upd_valid  (snp_upd_valid),
      .snp_upd_inv    (snp_upd_inv),
      .snp_upd_set    (snp_upd_set),
      .snp_upd_way    (snp_upd_way),
      .p2_hit_valid   (p2_hit_valid),
      .p2_hit_inv     (p2_hit_inv),
      .p2_hit_set     (p2_hit_set),
      .p2_hit_way     (p2_hit_way),
      .snp_drain_valid(snp_drain_valid),
      .snp_drain_set  (snp_drain_set),
      .snp_drain_way  (snp_drain_way),
      .snp_drain_busy (snp_drain_busy),
      .snp_drain_copy (),
      .snp_copy_by_id (),
      .snp_copy_id    (),
      .snp_copy_present('0),
      .snp_copy_set   ('0),
      .snp_copy_way   ('0),
      .snp_copy_read  (),
      .snp_drain_ways (),
      .snp_lr_req     (snp_lr_req),
      .snp_lr_set     (snp_lr_set),
      .snp_lr_way     (snp_lr_way),
      .snp_lr_gnt     (snp_lr_gnt),
      .line_rdata     (line_rdata),
      .snp_lr_held    (),
      .l2_hit_valid   (l2_hit_valid),
      .l2_hit_set     (l2_hit_set),
      .l2_hit_way     (l2_hit_way),
      .l2_hit_tx      (l2_hit_tx),
      .l2_hit_hart    (l2_hit_hart),
      .ssq_valid      (ssq_valid),
      .ssq_line       (ssq_line),
      .ssq_hit        (ssq_hit),
      .snq_line       (snq_line),
      .snq_hit        (snq_hit),
      .snq_id         (snq_id),
      .snq_upg_pending(snq_upg_pending),
      .snq_data_recv  (snq_data_recv),
      .snl_valid      (snl_valid),
      .snl_id         (snl_id),
      .wsq_line       (wsq_line),
      .wsq_hit        (wsq_hit),
      .wsq_id         (wsq_id),
      .wsq_has_data   (wsq_has_data),
      .wsq_clean_copy (wsq_clean_copy),
      .wsr_id         (wsr_id),
      .wsr_ready      (wsr_ready),
      .wsr_data       (wsr_data),
      .tx_active      (tx_active),
      .commit_point   (commit_point),
      .abort_point    (abort_point),
      .conf_det       (conf_det),
      .conf_line      (conf_line),
      .proto_err      (proto_err)
  );

  // Check counters
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("snoop: FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // Environment model: arrays, store merge buffer, signatures, MSHRs, wbuf
  typedef struct {
    bit [TAG_W-1:0]     tag;
    bit                 valid;
    bit                 unique_;
    bit                 dirty;
    bit [NUM_HARTS-1:0] r;
    bit [NUM_HARTS-1:0] w;
    bit [LINE_BITS-1:0] data;
    bit                 pend;
    bit [LINE_BITS-1:0] pend_data;
    int                 lock_until;
    int                 fill_at;
  } way_t;

  typedef struct {
    bit                 valid;
    int                 line;
    int                 seq;
    bit                 has_data;
    bit                 clean;
    int                 ready_at;
    bit [LINE_BITS-1:0] data;
  } wbuf_t;

  typedef struct {
    bit valid;
    int line;
    bit upg;
    bit recv;
  } mshr_t;

  way_t cur[POOL_SETS][WAYS];
  way_t nxt[POOL_SETS][WAYS];
  wbuf_t wb[WBUF];
  wbuf_t wb_nxt[WBUF];
  mshr_t ms[MSHR_MODEL];
  mshr_t ms_nxt[MSHR_MODEL];
  bit sig[NUM_HARTS][POOL];
  bit sig_nxt[NUM_HARTS][POOL];
  bit [TAG_W-1:0] pool_tag[POOL_TAGS];

  // Transaction model
  bit [NUM_HARTS-1:0] active;
  bit [NUM_HARTS-1:0] active_nxt;
  bit [NUM_HARTS-1:0] cp_nxt;
  bit [NUM_HARTS-1:0] ap_nxt;
  bit [NUM_HARTS-1:0] ssq_hit_nxt;

  // Snoops in flight, expected answers
  typedef struct {
    bit                   live;
    int                   line;
    bit [`RBH_LINE_W-1:0] addr;
    bit                   op;
    int                   t0;
    bit                   decided;
    bit                   dropped;
    bit [`RBH_ST_W-1:0]   state;
    bit                   has_data;
    bit [LINE_BITS-1:0]   data;
    int                   wb_entry;
    bit                   rsp_seen;
    int                   beats_seen;
  } snoop_t;

  snoop_t sn[64];
  int cycle = 0;

  // Answer wbuf data reads in the same cycle, since wsr_id may follow wsq_id
  always_comb begin
    wsr_ready = wb[wsr_id].valid && wb[wsr_id].has_data && cycle >= wb[wsr_id].ready_at;
    wsr_data = wsr_ready ? wb[wsr_id].data : '0;
  end
  int credits = 0;
  int seq = 0;
  int snoops_sent = 0;
  int snoops_done = 0;
  int conflicts_seen = 0;
  int dropped_seen = 0;
  int data_array_seen = 0;
  int data_wbuf_seen = 0;
  int sig_s_seen = 0;
  int max_rsp_latency = 0;
  int max_data_latency = 0;
  int starve_until = 0;
  int last_rsp_stall = -100;
  int last_dat_stall = -100;
  bit [LINE_BITS-1:0] lr_data_nxt;
  bit lr_data_valid;
  int drain_wait[SNP_CREDITS];

  function automatic bit [`RBH_LINE_W-1:0] line_addr(int line);
    int s = line / POOL_TAGS;
    int t = line % POOL_TAGS;
    return {pool_tag[t], s[SET_W-1:0]};
  endfunction

  function automatic int pool_index(bit [`RBH_LINE_W-1:0] addr);
    for (int i = 0; i < POOL; i++) begin
      if (line_addr(i) == addr) return i;
    end
    return -1;
  endfunction

  function automatic bit [LINE_BITS-1:0] random_line_data();
    bit [LINE_BITS-1:0] d;
    for (int i = 0; i < LINE_BITS / 32; i++) d[i*32+:32] = $urandom;
    return d;
  endfunction

  function automatic int rand_range(int n);
    return $urandom_range(n - 1, 0);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic int find_way(int line);
    int s = line / POOL_TAGS;
    for (int w = 0; w < WAYS; w++) begin
      if (cur[s][w].valid && cur[s][w].tag == pool_tag[line%POOL_TAGS]) return w;
    end
    return -1;
  endfunction

  function automatic int youngest_wb(int line);
    int best = -1;
    for (int e = 0; e < WBUF; e++) begin
      if (wb[e].valid && wb[e].line == line && (best < 0 || wb[e].seq > wb[best].seq)) best = e;
    end
    return best;
  endfunction

  function automatic bit line_busy(int line);
    for (int i = 0; i < 64; i++) begin
      if (sn[i].live && sn[i].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int free_wb();
    for (int e = 0; e < WBUF; e++) if (!wb_nxt[e].valid) return e;
    return -1;
  endfunction

  // Reset the models and the scoreboard
  task automatic reset_models();
    for (int s = 0; s < POOL_SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        cur[s][w].valid = 0;
        cur[s][w].r = '0;
        cur[s][w].w = '0;
        cur[s][w].pend = 0;
        cur[s][w].lock_until = 0;
        cur[s][w].fill_at = -1;
        cur[s][w].tag = TAG_W'($urandom);
        cur[s][w].data = random_line_data();
      end
    end
    foreach (wb[e]) wb[e].valid = 0;
    foreach (ms[m]) ms[m].valid = 0;
    foreach (sig[h, l]) sig[h][l] = 0;
    foreach (sn[i]) sn[i].live = 0;
    active = '0;
    cp_nxt = '0;
    ap_nxt = '0;
    ssq_hit_nxt = '0;
    credits = SNP_CREDITS;
    lr_data_valid = 0;
  endtask

  always @(posedge clk) snp_st_set_q <= snp_st_set;

  // Drive every input for this cycle from the model
  bit cur_sin;
  int cur_sin_id;
  bit [NUM_HARTS-1:0] cur_cp;
  bit [NUM_HARTS-1:0] cur_ap;

  task automatic drive_inputs();
    int s;
    int e;
    int m;

    // Tag copy C and line state, both set the cycle before
    s = snp_st_set_q;
    for (int w = 0; w < WAYS; w++) begin
      snp_tag_rdata[w*TAG_W+:TAG_W] = (s < POOL_SETS) ? cur[s][w].tag : TAG_W'($urandom);
    end
    for (int w = 0; w < WAYS; w++) begin
      bit in_pool = s < POOL_SETS;
      snp_st_valid[w]  = in_pool && cur[s][w].valid;
      snp_st_unique[w] = in_pool && cur[s][w].unique_;
      snp_st_dirty[w]  = in_pool && cur[s][w].dirty;
      for (int h = 0; h < NUM_HARTS; h++) begin
        snp_st_r[h*WAYS+w] = in_pool && cur[s][w].r[h];
        snp_st_w[h*WAYS+w] = in_pool && cur[s][w].w[h];
      end
    end

    // MSHR and wbuf lookups
    m = -1;
    for (int i = 0; i < MSHR_MODEL; i++) begin
      if (ms[i].valid && line_addr(ms[i].line) == snq_line) m = i;
    end
    snq_hit = m >= 0;
    snq_id = (m >= 0) ? MSHR_W'(m + 3) : MSHR_W'($urandom);
    snq_upg_pending = (m >= 0) && ms[m].upg;
    snq_data_recv = (m >= 0) && ms[m].recv;

    e = youngest_wb(pool_index(wsq_line));
    wsq_hit = e >= 0;
    wsq_id = (e >= 0) ? WBUF_W'(e) : WBUF_W'($urandom);
    wsq_has_data = (e >= 0) && wb[e].has_data;
    wsq_clean_copy = (e >= 0) && wb[e].clean;

    // Line read data and drain
    line_rdata = lr_data_valid ? lr_data_nxt : random_line_data();
    for (int k = 0; k < SNP_CREDITS; k++) begin
      int ds = snp_drain_set[k*SET_W+:SET_W];
      int dw = snp_drain_way[k*WAY_W+:WAY_W];
      snp_drain_busy[k] = snp_drain_valid[k] && ds < POOL_SETS && cur[ds][dw].pend;
    end
    snp_lr_gnt = 1;

    // Transactions and the load pipe
    tx_active = active;
    commit_point = cp_nxt;
    abort_point = ap_nxt;
    cur_cp = cp_nxt;
    cur_ap = ap_nxt;
    ssq_hit = ssq_hit_nxt;
    l2_hit_valid = 0;
    l2_hit_set = SET_W'($urandom);
    l2_hit_way = WAY_W'($urandom);
    l2_hit_tx = $urandom;
    l2_hit_hart = `RBH_HART_W'($urandom_range(NUM_HARTS - 1, 0));
    if (chance(40)) begin
      int ls = rand_range(POOL_SETS);
      int lw = rand_range(WAYS);
      if (cur[ls][lw].valid) begin
        l2_hit_valid = 1;
        l2_hit_set = SET_W'(ls);
        l2_hit_way = WAY_W'(lw);
        l2_hit_tx = active[l2_hit_hart] && chance(70);
      end
    end

    // Response credits, with starvation phases
    if (cycle >= starve_until && chance(1)) starve_until = cycle + 5 + rand_range(60);
    srsp_ready = (cycle < starve_until) ? chance(20) : 1'b1;
    sdat_ready = (cycle < starve_until) ? chance(20) : 1'b1;

    // New snoop on a held credit, at most one outstanding per line
    sin_valid = 0;
    sin_op = $urandom;
    sin_line = {TAG_W'($urandom), SET_W'($urandom)};
    sin_id = $urandom;
    cur_sin = 0;
    if (credits > 0 && chance(45)) begin
      int line = rand_range(POOL);
      int e = rand_range(WBUF);
      int id = -1;
      if (wb[e].valid && chance(30)) line = wb[e].line;
      for (int k = 0; k < 8; k++) begin
        int c = rand_range(64);
        if (!sn[c].live) id = c;
      end
      if (id >= 0 && !line_busy(line)) begin
        sin_valid = 1;
        sin_op = chance(50) ? `RBH_SNP_INVALIDATE : `RBH_SNP_SHARED;
        sin_line = line_addr(line);
        sin_id = `RBH_SNP_ID_W'(id);
        cur_sin = 1;
        cur_sin_id = id;
        sn[id] = '{
            live: 1,
            line: line,
            addr: sin_line,
            op: sin_op,
            t0: cycle,
            decided: 0,
            dropped: 0,
            state: 0,
            has_data: 0,
            data: '0,
            wb_entry: -1,
            rsp_seen: 0,
            beats_seen: 0
        };
        credits--;
        snoops_sent++;
      end
    end
  endtask

  // Expected answer of the snoop in P2, from the spec's answer table
  int p2_id;
  bit exp_upd;
  bit exp_inv;
  int exp_set;
  int exp_way;
  bit [NUM_HARTS-1:0] exp_conf;
  bit exp_snl;
  bit exp_err;

  task automatic expect_p2();
    snoop_t p;
    int s;
    int way;
    bit present;
    bit gone;
    bit wlive;
    bit siglive;
    bit [NUM_HARTS-1:0] live;
    bit [NUM_HARTS-1:0] rb;
    bit [NUM_HARTS-1:0] wbit;
    int m;
    int e;

    p2_id = -1;
    exp_upd = 0;
    exp_inv = 0;
    exp_conf = '0;
    exp_snl = 0;
    exp_err = 0;
    for (int i = 0; i < 64; i++) begin
      if (sn[i].live && !sn[i].decided && sn[i].t0 == cycle - 2) p2_id = i;
    end
    if (p2_id < 0) return;
    p = sn[p2_id];
    s = p.line / POOL_TAGS;
    way = find_way(p.line);
    live = active & ~cur_cp & ~cur_ap;
    rb = '0;
    wbit = '0;
    if (way >= 0) begin
      rb   = cur[s][way].r;
      wbit = cur[s][way].w;
      if (l2_hit_valid && l2_hit_tx && l2_hit_set == s && l2_hit_way == way) rb[l2_hit_hart] = 1;
    end
    gone = (wbit & cur_ap) != 0;
    present = way >= 0 && !gone;
    wlive = present && (wbit & live) != 0;
    siglive = (ssq_hit & live) != 0;
    m = -1;
    for (int i = 0; i < MSHR_MODEL; i++) if (ms[i].valid && ms[i].line == p.line) m = i;
    exp_err = m >= 0 && ms[m].recv;
    e = youngest_wb(p.line);

    p.decided = 1;
    p.has_data = 0;
    p.state = `RBH_ST_I;
    if (exp_err) begin
      p.dropped = 1;
      dropped_seen++;
    end else begin
      for (int h = 0; h < NUM_HARTS; h++) begin
        if (p.op == `RBH_SNP_INVALIDATE)
          exp_conf[h] = live[h] && ((present && (rb[h] || wbit[h])) || ssq_hit[h]);
        else exp_conf[h] = live[h] && present && wbit[h];
      end
      exp_snl = p.op == `RBH_SNP_INVALIDATE && m >= 0 && ms[m].upg;
      if (wlive) begin
        exp_upd = 1;
        exp_inv = 1;
        if (e >= 0 && wb[e].clean) begin
          p.has_data = 1;
          p.wb_entry = e;
          p.data = wb[e].data;
        end
      end else if (present) begin
        exp_upd = 1;
        exp_inv = p.op == `RBH_SNP_INVALIDATE;
        p.state = exp_inv ? `RBH_ST_I : `RBH_ST_S;
        if (cur[s][way].unique_ && cur[s][way].dirty) begin
          p.has_data = 1;
          p.data = cur[s][way].pend ? cur[s][way].pend_data : cur[s][way].data;
          nxt[s][way].lock_until = cycle + 40;
          data_array_seen++;
        end
      end else begin
        if (e >= 0 && wb[e].has_data) begin
          p.has_data = 1;
          p.wb_entry = e;
          p.data = wb[e].data;
        end
        if (p.op == `RBH_SNP_SHARED && siglive) begin
          p.state = `RBH_ST_S;
          sig_s_seen++;
        end
      end
      if (p.wb_entry >= 0) data_wbuf_seen++;
    end
    if (exp_conf != 0) conflicts_seen++;
    exp_set   = s;
    exp_way   = way;
    sn[p2_id] = p;
  endtask

  // Compare the P1 and P2 outputs with the expectation
  task automatic check_p2();
    int p1_id = -1;
    bit [`RBH_LINE_W-1:0] addr = (p2_id >= 0) ? sn[p2_id].addr : '0;

    for (int i = 0; i < 64; i++) if (sn[i].live && sn[i].t0 == cycle - 1) p1_id = i;
    check(snp_tag_req == (p1_id >= 0) && ssq_valid == (p1_id >= 0), "P1 tag read and query");
    if (p1_id >= 0) begin
      check(snp_tag_set == sn[p1_id].addr[SET_W-1:0] && snp_st_set == snp_tag_set &&
                ssq_line == sn[p1_id].addr, "P1 tag and state set and query line");
    end
    check(conf_det == exp_conf, $sformatf("conf_det %b expected %b", conf_det, exp_conf));
    if (exp_conf != 0) check(conf_line == addr, "conf_line");
    check(snp_upd_valid == exp_upd, $sformatf("snp_upd_valid %b expected %b", snp_upd_valid, exp_upd
          ));
    check(p2_hit_valid == exp_upd, "p2_hit_valid");
    if (exp_upd) begin
      check(snp_upd_inv == exp_inv && p2_hit_inv == exp_inv, "snoop update kind");
      check(
          snp_upd_set == SET_W'(exp_set) && snp_upd_way == WAY_W'(exp_way) &&
                p2_hit_set == SET_W'(exp_set) && p2_hit_way == WAY_W'(exp_way),
          "snoop update set and way");
    end
    check(snl_valid == exp_snl, "lost shared copy");
    if (exp_snl) check(snl_id == snq_id, "lost shared copy id");
    check(proto_err == exp_err, "protocol error");
  endtask

  // Watch the responses and the data beats
  task automatic check_outputs();
    if (srsp_valid && srsp_ready) begin
      int id = srsp_id;
      snoop_t p = sn[id];
      check(p.live && p.decided && !p.dropped && !p.rsp_seen, $sformatf(
            "unexpected SnpResp id %0d", id));
      if (p.live && p.decided) begin
        int latency = cycle - p.t0 + 1;
        check(srsp_state == p.state, $sformatf(
              "id %0d state %0d expected %0d", id, srsp_state, p.state));
        check(srsp_data == p.has_data, $sformatf(
              "id %0d data flag %0d expected %0d", id, srsp_data, p.has_data));
        if (last_rsp_stall < p.t0 - 16) begin
          check(latency <= BOUND, $sformatf("id %0d response after %0d cycles", id, latency));
          if (latency > max_rsp_latency) max_rsp_latency = latency;
        end
        p.rsp_seen = 1;
        sn[id] = p;
      end
    end
    if (sdat_valid && sdat_ready) begin
      int id = sdat_id;
      snoop_t p = sn[id];
      check(p.live && p.rsp_seen && p.has_data && p.beats_seen < 2, $sformatf(
            "unexpected data beat id %0d", id));
      if (p.live && p.has_data) begin
        check(sdat_beat == p.beats_seen[0], $sformatf("id %0d beat order", id));
        check(sdat_data == p.data[sdat_beat*BEAT_W+:BEAT_W], $sformatf(
              "id %0d beat %0d data from %s", id, sdat_beat, p.wb_entry >= 0 ? "wbuf" : "array"));
        p.beats_seen++;
        if (p.beats_seen == 2 && last_dat_stall < p.t0 - 16) begin
          int latency = cycle - p.t0 + 1;
          check(latency <= DATA_BOUND, $sformatf("id %0d data after %0d cycles", id, latency));
          if (latency > max_data_latency) max_data_latency = latency;
        end
        sn[id] = p;
      end
    end

    // Note credit stalls, a snoop soon after one may wait behind a backlog
    if (srsp_valid && !srsp_ready) last_rsp_stall = cycle;
    if ((srsp_valid && !srsp_ready) || (sdat_valid && !sdat_ready)) last_dat_stall = cycle;

    // Retire finished snoops
    foreach (sn[i]) begin
      if (sn[i].live && sn[i].decided &&
          (sn[i].dropped || (sn[i].rsp_seen && (!sn[i].has_data || sn[i].beats_seen == 2)))) begin
        sn[i].live = 0;
        snoops_done++;
      end
    end
    if (slot_release) begin
      credits++;
      check(credits <= SNP_CREDITS, "more SNP credits returned than granted");
    end
  endtask

  // Decide the end-of-cycle state changes of every unit
  task automatic decide_updates();
    nxt = cur;
    wb_nxt = wb;
    ms_nxt = ms;
    sig_nxt = sig;
    active_nxt = active;

    // Line read data for the next cycle, with the pending bytes forwarded
    // as the merge buffer lays them over the read
    lr_data_valid = snp_lr_req && snp_lr_gnt;
    if (lr_data_valid) begin
      lr_data_nxt = cur[snp_lr_set][snp_lr_way].pend ? cur[snp_lr_set][snp_lr_way].pend_data :
          cur[snp_lr_set][snp_lr_way].data;
    end

    // Store merge buffer writes, within three cycles of a drain request
    // The write of a pending line goes over the bank write bus, which
    // carries one line in a cycle, so a second drained line waits. A line
    // read takes the macros of its way, so no write goes to that way then.
    for (int k = 0; k < SNP_CREDITS; k++) begin
      drain_wait[k] = snp_drain_busy[k] ? drain_wait[k] + 1 : 0;
    end
    smb_wr_gnt = '0;
    smb_wr_set = '0;
    smb_wr_way = '0;
    smb_wdata  = random_line_data();
    for (int s = 0; s < POOL_SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        bit drained = 0;
        for (int k = 0; k < SNP_CREDITS; k++) begin
          if (snp_drain_valid[k] && snp_drain_set[k*SET_W+:SET_W] == s &&
              snp_drain_way[k*WAY_W+:WAY_W] == w && (chance(50) || drain_wait[k] >= 2)) begin
            drained = 1;
          end
        end
        if (cur[s][w].pend && (drained || chance(3)) && smb_wr_gnt == 0 &&
            !(snp_lr_req && snp_lr_gnt && snp_lr_way == w)) begin
          nxt[s][w].data = cur[s][w].pend_data;
          nxt[s][w].pend = 0;
          smb_wr_gnt = '1;
          smb_wdata  = cur[s][w].pend_data;
          for (int b = 0; b < `RBH_BANKS; b++) begin
            smb_wr_set[b*SET_W+:SET_W] = SET_W'(s);
            smb_wr_way[b*WAY_W+:WAY_W] = WAY_W'(w);
          end
        end
      end
    end

    // Delayed fills become valid
    for (int s = 0; s < POOL_SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (cur[s][w].fill_at == cycle) begin
          nxt[s][w].valid   = 1;
          nxt[s][w].fill_at = -1;
        end
      end
    end

    // Load R bits
    if (l2_hit_valid && l2_hit_tx && active[l2_hit_hart]) begin
      nxt[l2_hit_set][l2_hit_way].r[l2_hit_hart] = 1;
    end

    // Stores, with a clean-copy push on the first transactional store
    if (chance(12)) begin
      int   s = rand_range(POOL_SETS);
      int   w = rand_range(WAYS);
      int   h = rand_range(NUM_HARTS);
      bit   tx = active[h] && chance(70);
      way_t x = nxt[s][w];
      bit   others = ((x.r | x.w) & ~(NUM_HARTS'(1) << h)) != 0;
      bit   snooped = exp_upd && exp_set == s && exp_way == w;
      if (x.valid && cur[s][w].valid && x.unique_ && !others && !snooped && (tx || x.w == 0) &&
          x.fill_at < 0) begin
        int e = free_wb();
        bit needs_copy = tx && x.dirty && !x.w[h];
        if (!needs_copy || e >= 0) begin
          if (needs_copy && chance(70)) begin
            wb_nxt[e] = '{
                valid: 1,
                line: s * POOL_TAGS + pool_index({x.tag, SET_W'(s)}) % POOL_TAGS,
                seq: seq++,
                has_data: 1,
                clean: 1,
                ready_at: cycle + 1 + rand_range(4),
                data: x.pend ? x.pend_data : x.data
            };
          end
          nxt[s][w].pend = 1;
          nxt[s][w].pend_data = random_line_data();
          nxt[s][w].dirty = 1;
          if (tx) nxt[s][w].w[h] = 1;
        end
      end
    end

    // Evictions into the wbuf and the signatures
    if (chance(10)) begin
      int   s = rand_range(POOL_SETS);
      int   w = rand_range(WAYS);
      way_t x = cur[s][w];
      bit   snooped = exp_upd && exp_set == s && exp_way == w;
      int   e = free_wb();
      int   line = pool_index({x.tag, SET_W'(s)});
      if (x.valid && x.w == 0 && !snooped && e >= 0 && line >= 0 && x.fill_at < 0) begin
        nxt[s][w].valid = 0;
        nxt[s][w].r = '0;
        nxt[s][w].lock_until = cycle + 40;
        for (int h = 0; h < NUM_HARTS; h++) if (x.r[h] && active[h]) sig_nxt[h][line] = 1;
        if (x.dirty) begin
          wb_nxt[e] = '{
              valid: 1,
              line: line,
              seq: seq++,
              has_data: 1,
              clean: 0,
              ready_at: cycle + 1 + rand_range(3),
              data: x.pend ? x.pend_data : x.data
          };
          nxt[s][w].pend = 0;
        end else if (x.r == 0 && chance(50)) begin
          wb_nxt[e] = '{
              valid: 1,
              line: line,
              seq: seq++,
              has_data: 0,
              clean: 0,
              ready_at: cycle,
              data: '0
          };
        end
      end
    end

    // Fills into free, unlocked ways, never while the wbuf holds the line
    if (chance(10)) begin
      int s = rand_range(POOL_SETS);
      int w = rand_range(WAYS);
      int t = rand_range(POOL_TAGS);
      bit present = 0;
      for (int k = 0; k < WAYS; k++) begin
        if ((cur[s][k].valid || cur[s][k].fill_at >= 0) && cur[s][k].tag == pool_tag[t])
          present = 1;
      end
      if (!cur[s][w].valid && cur[s][w].fill_at < 0 && cur[s][w].lock_until < cycle &&
          !present && !line_busy(
              s * POOL_TAGS + t
          ) && youngest_wb(
              s * POOL_TAGS + t
          ) < 0) begin
        nxt[s][w].tag = pool_tag[t];
        nxt[s][w].fill_at = cycle + 2;
        nxt[s][w].unique_ = chance(60);
        nxt[s][w].dirty = nxt[s][w].unique_ && chance(50);
        nxt[s][w].r = '0;
        nxt[s][w].w = '0;
        nxt[s][w].pend = 0;
        nxt[s][w].data = random_line_data();
      end
    end

    // Acknowledged wbuf entries leave, never under a snoop of their line
    for (int e = 0; e < WBUF; e++) begin
      if (wb[e].valid && cycle >= wb[e].ready_at && !line_busy(wb[e].line) && chance(4)) begin
        wb_nxt[e].valid = 0;
      end
    end

    // MSHR entries come and go
    if (chance(3)) begin
      int m = rand_range(MSHR_MODEL);
      int line = rand_range(POOL);
      bit taken = 0;
      foreach (ms[k]) if (ms[k].valid && ms[k].line == line) taken = 1;
      if (ms[m].valid) ms_nxt[m].valid = 0;
      else if (!taken && !line_busy(line)) begin
        ms_nxt[m] = '{valid: 1, line: line, upg: chance(40), recv: chance(15)};
      end
    end

    // Signature inserts of lines evicted earlier
    if (chance(2)) begin
      int h = rand_range(NUM_HARTS);
      if (active[h]) sig_nxt[h][rand_range(POOL)] = 1;
    end

    // Snoop state change
    if (exp_upd) begin
      if (exp_inv) begin
        nxt[exp_set][exp_way].valid = 0;
        nxt[exp_set][exp_way].r = '0;
        nxt[exp_set][exp_way].w = '0;
        nxt[exp_set][exp_way].pend = cur[exp_set][exp_way].pend;
        nxt[exp_set][exp_way].lock_until = cycle + 40;
      end else begin
        nxt[exp_set][exp_way].unique_ = 0;
        nxt[exp_set][exp_way].dirty   = 0;
      end
    end

    // Commit and abort points clear the hart's bits
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (cur_cp[h] || cur_ap[h]) begin
        for (int s = 0; s < POOL_SETS; s++) begin
          for (int w = 0; w < WAYS; w++) begin
            if (cur_ap[h] && nxt[s][w].w[h]) begin
              nxt[s][w].valid = 0;
              nxt[s][w].pend = 0;
              nxt[s][w].lock_until = cycle + 40;
            end
            nxt[s][w].r[h] = 0;
            nxt[s][w].w[h] = 0;
          end
        end
        for (int l = 0; l < POOL; l++) sig_nxt[h][l] = 0;
        active_nxt[h] = 0;
      end
    end

    // Signature hit for the next cycle
    for (int h = 0; h < NUM_HARTS; h++) begin
      int l = pool_index(ssq_line);
      ssq_hit_nxt[h] = ssq_valid && !cur_cp[h] && !cur_ap[h] && l >= 0 && sig_nxt[h][l];
    end

    // Transaction sequencing: conflicts abort at P3, commits may not follow one
    for (int h = 0; h < NUM_HARTS; h++) begin
      cp_nxt[h] = 0;
      ap_nxt[h] = 0;
      if (active[h] && !cur_cp[h] && !cur_ap[h]) begin
        if (conf_det[h] || chance(1)) ap_nxt[h] = 1;
        else if (chance(1)) cp_nxt[h] = 1;
      end else if (!active[h] && chance(5)) begin
        active_nxt[h] = 1;
      end
    end
  endtask

  task automatic apply_updates();
    cur = nxt;
    wb = wb_nxt;
    ms = ms_nxt;
    sig = sig_nxt;
    active = active_nxt;
  endtask

  // Check the outputs that must stay low in reset
  task automatic check_reset_outputs();
    check(
        !srsp_valid && !sdat_valid && !snp_lr_req && snp_drain_valid == 0 && conf_det == 0 &&
              !snp_upd_valid && !slot_release && !proto_err && !snl_valid,
        "outputs quiet in reset");
  endtask

  // Main loop
  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int t = 0; t < POOL_TAGS; t++) pool_tag[t] = TAG_W'($urandom);
    reset_models();
    nxt = cur;
    wb_nxt = wb;
    ms_nxt = ms;
    sig_nxt = sig;
    active_nxt = active;
    $display("snoop: seed %0d, %0d cycles, reset in mid-traffic at cycle %0d", seed, CYCLES,
             RESET_AT);

    for (cycle = 0; cycle < CYCLES + 200; cycle++) begin
      @(negedge clk);
      rst_n = !(cycle < 3 || (cycle >= RESET_AT && cycle < RESET_AT + 3));
      if (!rst_n) begin
        reset_models();
        nxt = cur;
        wb_nxt = wb;
        ms_nxt = ms;
        sig_nxt = sig;
        active_nxt = active;
        drive_inputs_idle();
        #1;
        if (cycle != 0 && cycle != RESET_AT) check_reset_outputs();
        continue;
      end
      apply_updates();
      if (cycle >= CYCLES) starve_until = 0;
      drive_inputs();
      if (cycle >= CYCLES) begin
        if (cur_sin) begin
          sn[cur_sin_id].live = 0;
          credits++;
          snoops_sent--;
        end
        sin_valid = 0;
        cur_sin   = 0;
      end
      #1;
      expect_p2();
      check_p2();
      check_outputs();
      decide_updates();
      if (cycle % 5000 == 0) begin
        $display("snoop: cycle %0d, %0d snoops sent, %0d answered, %0d checks passed", cycle,
                 snoops_sent, snoops_done, passed);
      end
    end

    // Every snoop must have been answered
    begin
      int open_snoops = 0;
      foreach (sn[i]) if (sn[i].live) open_snoops++;
      check(open_snoops == 0, $sformatf("%0d snoops never answered", open_snoops));
      check(credits == SNP_CREDITS, $sformatf("%0d SNP credits back of %0d", credits, SNP_CREDITS));
    end
    check(
        conflicts_seen > 100 && dropped_seen > 10 && data_array_seen > 100 &&
              data_wbuf_seen > 50 && sig_s_seen > 10,
        "every answer kind exercised");
    $display(
        "snoop: %0d snoops, %0d conflicts, %0d dropped, %0d array data, %0d wbuf data, %0d listed S",
        snoops_done, conflicts_seen, dropped_seen, data_array_seen, data_wbuf_seen, sig_s_seen);
    $display(
        "MEASURE snoop response latency max %0d cycles (bound %0d), second data beat max %0d (bound %0d)",
        max_rsp_latency, BOUND, max_data_latency, DATA_BOUND);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "snoop: %0d checks failed", failed);
    $finish;
  end

  // Idle inputs during reset
  task automatic drive_inputs_idle();
    sin_valid = 0;
    sin_op = 0;
    sin_line = '0;
    sin_id = '0;
    srsp_ready = 1;
    sdat_ready = 1;
    snp_tag_rdata = '0;
    snp_st_valid = '0;
    snp_st_unique = '0;
    snp_st_dirty = '0;
    snp_st_r = '0;
    snp_st_w = '0;
    snp_drain_busy = '0;
    for (int k = 0; k < SNP_CREDITS; k++) drain_wait[k] = 0;
    snp_lr_gnt = 0;
    line_rdata = '0;
    smb_wr_gnt = '0;
    smb_wr_set = '0;
    smb_wr_way = '0;
    smb_wdata = '0;
    l2_hit_valid = 0;
    l2_hit_set = '0;
    l2_hit_way = '0;
    l2_hit_tx = 0;
    l2_hit_hart = '0;
    ssq_hit = '0;
    snq_hit = 0;
    snq_id = '0;
    snq_upg_pending = 0;
    snq_data_recv = 0;
    wsq_hit = 0;
    wsq_id = '0;
    wsq_has_data = 0;
    wsq_clean_copy = 0;
    tx_active = '0;
    commit_point = '0;
    abort_point = '0;
    cur_cp = '0;
    cur_ap = '0;
    cur_sin = 0;
  endtask

endmodule
