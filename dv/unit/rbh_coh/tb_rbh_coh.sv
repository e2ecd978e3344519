// Coherence port engine unit testbench
`include "rbh_defs.vh"

module tb_rbh_coh;

  localparam MSHRS = `RBH_MSHRS_DEF;
  localparam WBUF = `RBH_WBUF_DEF;
  localparam SNP_CREDITS = `RBH_SNP_CREDITS_DEF;
  localparam RFB_BEATS = `RBH_RFB_BEATS_DEF;
  localparam RSP_CREDITS = `RBH_RSP_CREDITS_DEF;
  localparam MSHR_W = $clog2(MSHRS);
  localparam WBUF_W = $clog2(WBUF);
  localparam LINE_W = `RBH_LINE_W;
  localparam TXN_W = `RBH_TXN_W;
  localparam SNP_ID_W = `RBH_SNP_ID_W;
  localparam BEAT_W = `RBH_BEAT_W;
  localparam ST_W = `RBH_ST_W;
  localparam OUT_CREDIT_MAX = (1 << `RBH_CRD_W) - 1;
  localparam REGRANT_BOUND = 8;
  localparam STALL_BOUND = 12;
  localparam ERR_WINDOW = 3;
  localparam PHASE_CYCLES = 6000;

  // Channel indices
  localparam CH_REQ = 0;
  localparam CH_RSP = 1;
  localparam CH_DAT = 2;
  localparam CH_SNP = 0;

  // Routed outputs
  localparam ROUTE_SIN = 0;
  localparam ROUTE_GRANT = 1;
  localparam ROUTE_WACK = 2;
  localparam ROUTE_RFD = 3;

  // MSHR model states
  localparam M_IDLE = 0;
  localparam M_QUEUED = 1;
  localparam M_SENT = 2;
  localparam M_GOT = 3;
  localparam M_ACKQ = 4;
  localparam M_ACKED = 5;

  // Write-back buffer model states
  localparam W_IDLE = 0;
  localparam W_QUEUED = 1;
  localparam W_DATA = 2;
  localparam W_WAIT = 3;

  logic clk;
  logic rst_n = 1'b0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic                      m_req_valid;
  logic [`RBH_REQ_OP_W-1:0]  m_req_op;
  logic [       LINE_W-1:0]  m_req_addr;
  logic [        TXN_W-1:0]  m_req_txn;
  logic                      m_req_crd;
  logic                      s_snp_valid;
  logic [`RBH_SNP_OP_W-1:0]  s_snp_op;
  logic [       LINE_W-1:0]  s_snp_addr;
  logic [     SNP_ID_W-1:0]  s_snp_id;
  logic                      s_snp_crd;
  logic                      m_rsp_valid;
  logic [`RBH_RSPO_OP_W-1:0] m_rsp_op;
  logic [     SNP_ID_W-1:0]  m_rsp_id;
  logic [         ST_W-1:0]  m_rsp_state;
  logic                      m_rsp_data;
  logic                      m_rsp_crd;
  logic                      s_rsp_valid;
  logic [`RBH_RSPI_OP_W-1:0] s_rsp_op;
  logic [        TXN_W-1:0]  s_rsp_txn;
  logic                      s_rsp_crd;
  logic                      m_dat_valid;
  logic                      m_dat_src;
  logic [     SNP_ID_W-1:0]  m_dat_id;
  logic                      m_dat_beat;
  logic [       BEAT_W-1:0]  m_dat_data;
  logic                      m_dat_crd;
  logic                      s_dat_valid;
  logic [        TXN_W-1:0]  s_dat_txn;
  logic                      s_dat_beat;
  logic [         ST_W-1:0]  s_dat_state;
  logic [       BEAT_W-1:0]  s_dat_data;
  logic                      s_dat_crd;
  logic                      mreq_valid;
  logic                      mreq_ready;
  logic [`RBH_REQ_OP_W-1:0]  mreq_op;
  logic [       LINE_W-1:0]  mreq_line;
  logic [       MSHR_W-1:0]  mreq_id;
  logic                      mack_valid;
  logic                      mack_ready;
  logic [       MSHR_W-1:0]  mack_id;
  logic                      grant_valid;
  logic [       MSHR_W-1:0]  grant_id;
  logic                      rfd_valid;
  logic [       MSHR_W-1:0]  rfd_id;
  logic                      rfd_beat;
  logic [         ST_W-1:0]  rfd_state;
  logic [       BEAT_W-1:0]  rfd_data;
  logic                      rfd_release;
  logic [        MSHRS-1:0]  exp_grant;
  logic [        MSHRS-1:0]  exp_data;
  logic                      wreq_valid;
  logic                      wreq_ready;
  logic [`RBH_REQ_OP_W-1:0]  wreq_op;
  logic [       LINE_W-1:0]  wreq_line;
  logic [       WBUF_W-1:0]  wreq_id;
  logic                      wreq_hold;
  logic                      wdat_valid;
  logic                      wdat_ready;
  logic [       WBUF_W-1:0]  wdat_id;
  logic                      wdat_beat;
  logic [       BEAT_W-1:0]  wdat_data;
  logic                      wack_valid;
  logic [       WBUF_W-1:0]  wack_id;
  logic                      wack_evict;
  logic [         WBUF-1:0]  exp_ack;
  logic [         WBUF-1:0]  exp_evict_ack;
  logic                      sin_valid;
  logic [`RBH_SNP_OP_W-1:0]  sin_op;
  logic [       LINE_W-1:0]  sin_line;
  logic [     SNP_ID_W-1:0]  sin_id;
  logic                      slot_release;
  logic                      srsp_valid;
  logic                      srsp_ready;
  logic [     SNP_ID_W-1:0]  srsp_id;
  logic [         ST_W-1:0]  srsp_state;
  logic                      srsp_data;
  logic                      sdat_valid;
  logic                      sdat_ready;
  logic [     SNP_ID_W-1:0]  sdat_id;
  logic                      sdat_beat;
  logic [       BEAT_W-1:0]  sdat_data;
  logic [              1:0]  proto_err;

  rbh_coh dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_req_valid  (m_req_valid),
      .m_req_op     (m_req_op),
      .m_req_addr   (m_req_addr),
      .m_req_txn    (m_req_txn),
      .m_req_crd    (m_req_crd),
      .s_snp_valid  (s_snp_valid),
      .s_snp_op     (s_snp_op),
      .s_snp_addr   (s_snp_addr),
      .s_snp_id     (s_snp_id),
      .s_snp_crd    (s_snp_crd),
      .m_rsp_valid  (m_rsp_valid),
      .m_rsp_op     (m_rsp_op),
      .m_rsp_id     (m_rsp_id),
      .m_rsp_state  (m_rsp_state),
      .m_rsp_data   (m_rsp_data),
      .m_rsp_crd    (m_rsp_crd),
      .s_rsp_valid  (s_rsp_valid),
      .s_rsp_op     (s_rsp_op),
      .s_rsp_txn    (s_rsp_txn),
      .s_rsp_crd    (s_rsp_crd),
      .m_dat_valid  (m_dat_valid),
      .m_dat_src    (m_dat_src),
      .m_dat_id     (m_dat_id),
      .m_dat_beat   (m_dat_beat),
      .m_dat_data   (m_dat_data),
      .m_dat_crd    (m_dat_crd),
      .s_dat_valid  (s_dat_valid),
      .s_dat_txn    (s_dat_txn),
      .s_dat_beat   (s_dat_beat),
      .s_dat_state  (s_dat_state),
      .s_dat_data   (s_dat_data),
      .s_dat_crd    (s_dat_crd),
      .mreq_valid   (mreq_valid),
      .mreq_ready   (mreq_ready),
      .mreq_op      (mreq_op),
      .mreq_line    (mreq_line),
      .mreq_id      (mreq_id),
      .mack_valid   (mack_valid),
      .mack_ready   (mack_ready),
      .mack_id      (mack_id),
      .grant_valid  (grant_valid),
      .grant_id     (grant_id),
      .rfd_valid    (rfd_valid),
      .rfd_id       (rfd_id),
      .rfd_beat     (rfd_beat),
      .rfd_state    (rfd_state),
      .rfd_data     (rfd_data),
      .rfd_release  (rfd_release),
      .exp_grant    (exp_grant),
      .exp_data     (exp_data),
      .wreq_valid   (wreq_valid),
      .wreq_ready   (wreq_ready),
      .wreq_op      (wreq_op),
      .wreq_line    (wreq_line),
      .wreq_id      (wreq_id),
      .wreq_hold    (wreq_hold),
      .wdat_valid   (wdat_valid),
      .wdat_ready   (wdat_ready),
      .wdat_id      (wdat_id),
      .wdat_beat    (wdat_beat),
      .wdat_data    (wdat_data),
      .wack_valid   (wack_valid),
      .wack_id      (wack_id),
      .wack_evict   (wack_evict),
      .exp_ack      (exp_ack),
      .exp_evict_ack(exp_evict_ack),
      .sin_valid    (sin_valid),
      .sin_op       (sin_op),
      .sin_line     (sin_line),
      .sin_id       (sin_id),
      .slot_release (slot_release),
      .srsp_valid   (srsp_valid),
      .srsp_ready   (srsp_ready),
      .srsp_id      (srsp_id),
      .srsp_state   (srsp_state),
      .srsp_data    (srsp_data),
      .sdat_valid   (sdat_valid),
      .sdat_ready   (sdat_ready),
      .sdat_id      (sdat_id),
      .sdat_beat    (sdat_beat),
      .sdat_data    (sdat_data),
      .proto_err    (proto_err)
  );

  // Scoreboard records
  typedef struct {
    int                 arrive;
    logic [SNP_ID_W-1:0] id;
    logic [LINE_W-1:0]   line;
    logic                op;
    logic                evict;
    logic                beat;
    logic [ST_W-1:0]     state;
    logic [BEAT_W-1:0]   data;
  } route_t;

  typedef struct {
    int                       accepted;
    logic [`RBH_REQ_OP_W-1:0] op;
    logic [LINE_W-1:0]        line;
    logic [TXN_W-1:0]         txn;
  } req_t;

  typedef struct {
    int                  accepted;
    logic                op;
    logic [SNP_ID_W-1:0] id;
    logic [ST_W-1:0]     state;
    logic                data;
  } rsp_t;

  typedef struct {
    int                  accepted;
    int                  slot;
    logic [SNP_ID_W-1:0] id;
    logic                beat;
    logic [BEAT_W-1:0]   data;
  } dat_t;

  typedef struct {
    int                        ready_at;
    bit                        stray;
    logic [`RBH_RSPI_OP_W-1:0] op;
    logic [TXN_W-1:0]          txn;
  } home_rsp_t;

  typedef struct {
    int                ready_at;
    bit                stray;
    logic [TXN_W-1:0]  txn;
    logic              beat;
    logic [ST_W-1:0]   state;
    logic [BEAT_W-1:0] data;
  } home_dat_t;

  // Results
  int cycle;
  int passed;
  int failed;
  int printed;
  int seed;
  string phase_name;

  // Inbound routing
  route_t route_q[4][$];
  int latency[4];
  int err_q[2][$];

  // Outbound scoreboards
  req_t req_mshr_q[$];
  req_t req_wbuf_q[$];
  rsp_t rsp_ack_q[$];
  rsp_t rsp_snp_q[$];
  dat_t dat_wb_q[$];
  dat_t dat_snp_q[$];

  // Outbound credits held by the engine
  int out_granted[3];
  int out_spent[3];
  int out_cap[3];
  int out_chance[3];
  int stall_count[3];
  bit out_pulse[3];
  int grant_hold_until;

  // Inbound credits held by the home
  int in_held[3];
  int in_use[3];
  int in_limit[3];
  int free_q[3][$];

  // MSHR model
  int m_state[MSHRS];
  logic [`RBH_REQ_OP_W-1:0] m_op[MSHRS];
  logic [LINE_W-1:0] m_line[MSHRS];
  bit m_flip[MSHRS];
  bit m_flipped[MSHRS];
  int m_flip_at[MSHRS];
  int m_beats[MSHRS];
  int m_timer[MSHRS];
  int m_block[MSHRS];
  int mreq_pending[$];
  bit h_read_open[MSHRS];
  logic [LINE_W-1:0] h_read_line[MSHRS];
  int mack_pending[$];
  int release_q[$];

  // Write-back buffer model
  int w_state[WBUF];
  logic [`RBH_REQ_OP_W-1:0] w_op[WBUF];
  logic [LINE_W-1:0] w_line[WBUF];
  int w_beats[WBUF];
  int w_block[WBUF];
  int wreq_pending[$];
  dat_t wdat_pending[$];

  // Snoop pipe model
  bit slot_used[SNP_CREDITS];
  logic [SNP_ID_W-1:0] slot_id[SNP_CREDITS];
  logic [ST_W-1:0] slot_state[SNP_CREDITS];
  bit slot_data[SNP_CREDITS];
  int slot_due[SNP_CREDITS];
  bit slot_queued[SNP_CREDITS];
  int srsp_pending[$];
  dat_t sdat_pending[$];
  int slot_release_q[$];
  int slot_release_slot[$];
  int sdat_wait_since;
  int reset_left;
  int reset_cycle;

  // Home node view
  bit h_w_req_seen[WBUF];
  int h_w_beats_seen[WBUF];
  bit h_snp_busy[1<<SNP_ID_W];
  int h_snp_rsp_cycle[1<<SNP_ID_W];
  int h_snp_beats[1<<SNP_ID_W];
  home_rsp_t home_rsp_q[$];
  home_dat_t home_dat_q[$];

  // Traffic knobs
  int chance_mshr;
  int chance_wbuf;
  int chance_snoop;
  int chance_stray;
  int chance_rsp_send;
  int chance_dat_send;
  int chance_release;
  int chance_same_line;
  bit bursty;
  bit quiet;
  int strays_sent;
  int seen[string];

  // Random helpers
  function automatic int unsigned pick(input int unsigned range);
    return (range == 0) ? 0 : ($urandom % range);
  endfunction

  function automatic bit chance(input int percent);
    return pick(100) < percent;
  endfunction

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] value;
    for (int i = 0; i < BEAT_W / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [LINE_W-1:0] random_line();
    return LINE_W'({$urandom, $urandom});
  endfunction

  // Check bookkeeping
  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (printed < 40) $display("FAIL cycle %0d [%s] %s", cycle, phase_name, what);
      printed++;
    end
  endtask

  // Expected-state bits seen by the engine
  function automatic bit mshr_exp_grant(input int id);
    return m_state[id] == M_SENT && m_op[id] == `RBH_REQ_UPGRADE && !m_flipped[id];
  endfunction

  function automatic bit mshr_exp_data(input int id);
    return m_state[id] == M_SENT && (m_op[id] != `RBH_REQ_UPGRADE || m_flipped[id]);
  endfunction

  // A read from its request to its CompAck, as the MSHR reports it
  function automatic bit mshr_read_open(input int id);
    return m_state[id] == M_SENT || m_state[id] == M_GOT || m_state[id] == M_ACKQ;
  endfunction

  function automatic bit wbuf_exp_ack(input int id);
    return w_state[id] == W_WAIT && w_op[id] != `RBH_REQ_EVICT;
  endfunction

  function automatic bit wbuf_exp_evict_ack(input int id);
    return w_state[id] == W_WAIT && w_op[id] == `RBH_REQ_EVICT;
  endfunction

  // Clear every model after a reset
  task automatic clear_models();
    for (int i = 0; i < 4; i++) route_q[i].delete();
    for (int i = 0; i < 2; i++) err_q[i].delete();
    req_mshr_q.delete();
    req_wbuf_q.delete();
    rsp_ack_q.delete();
    rsp_snp_q.delete();
    dat_wb_q.delete();
    dat_snp_q.delete();
    for (int i = 0; i < 3; i++) begin
      out_granted[i] = 0;
      out_spent[i] = 0;
      stall_count[i] = 0;
      out_pulse[i] = 0;
      in_held[i] = 0;
      in_use[i] = 0;
      free_q[i].delete();
    end
    for (int i = 0; i < MSHRS; i++) begin
      m_state[i] = M_IDLE;
      m_op[i] = '0;
      m_line[i] = '0;
      m_flip[i] = 0;
      m_flipped[i] = 0;
      m_flip_at[i] = 0;
      m_beats[i] = 0;
      m_timer[i] = 0;
      m_block[i] = 0;
      h_read_open[i] = 0;
      h_read_line[i] = '0;
    end
    mreq_pending.delete();
    mack_pending.delete();
    release_q.delete();
    for (int i = 0; i < WBUF; i++) begin
      w_state[i] = W_IDLE;
      w_op[i] = '0;
      w_line[i] = '0;
      w_beats[i] = 0;
      w_block[i] = 0;
      h_w_req_seen[i] = 0;
      h_w_beats_seen[i] = 0;
    end
    wreq_pending.delete();
    wdat_pending.delete();
    for (int i = 0; i < SNP_CREDITS; i++) begin
      slot_used[i] = 0;
      slot_id[i] = '0;
      slot_state[i] = '0;
      slot_data[i] = 0;
      slot_due[i] = 0;
      slot_queued[i] = 0;
    end
    srsp_pending.delete();
    sdat_pending.delete();
    slot_release_q.delete();
    slot_release_slot.delete();
    sdat_wait_since = -1;
    for (int i = 0; i < (1 << SNP_ID_W); i++) begin
      h_snp_busy[i] = 0;
      h_snp_rsp_cycle[i] = 0;
      h_snp_beats[i] = 0;
    end
    home_rsp_q.delete();
    home_dat_q.delete();
  endtask

  // Drive every input idle
  task automatic drive_idle();
    m_req_crd = 0;
    m_rsp_crd = 0;
    m_dat_crd = 0;
    s_snp_valid = 0;
    s_snp_op = '0;
    s_snp_addr = '0;
    s_snp_id = '0;
    s_rsp_valid = 0;
    s_rsp_op = '0;
    s_rsp_txn = '0;
    s_dat_valid = 0;
    s_dat_txn = '0;
    s_dat_beat = 0;
    s_dat_state = '0;
    s_dat_data = '0;
    mreq_valid = 0;
    mreq_op = '0;
    mreq_line = '0;
    mreq_id = '0;
    mack_valid = 0;
    mack_id = '0;
    rfd_release = 0;
    exp_grant = '0;
    exp_data = '0;
    wreq_valid = 0;
    wreq_op = '0;
    wreq_line = '0;
    wreq_id = '0;
    wreq_hold = 0;
    wdat_valid = 0;
    wdat_id = '0;
    wdat_beat = 0;
    wdat_data = '0;
    exp_ack = '0;
    exp_evict_ack = '0;
    slot_release = 0;
    srsp_valid = 0;
    srsp_id = '0;
    srsp_state = '0;
    srsp_data = 0;
    sdat_valid = 0;
    sdat_id = '0;
    sdat_beat = 0;
    sdat_data = '0;
  endtask

  // Allocate new MSHR and write-back traffic
  task automatic allocate();
    int id;
    int other;
    if (!quiet && chance(chance_mshr)) begin
      id = pick(MSHRS);
      if (m_state[id] == M_IDLE && m_block[id] <= cycle) begin
        m_state[id] = M_QUEUED;
        m_op[id] = `RBH_REQ_OP_W'(pick(3));
        m_line[id] = random_line();
        m_flip[id] = (m_op[id] == `RBH_REQ_UPGRADE) && chance(30);
        m_flipped[id] = 0;
        m_beats[id] = 0;
        mreq_pending.push_back(id);
      end
    end
    if (!quiet && chance(chance_wbuf)) begin
      id = pick(WBUF);
      if (w_state[id] == W_IDLE && w_block[id] <= cycle) begin
        w_state[id] = W_QUEUED;
        w_op[id] = `RBH_REQ_OP_W'(`RBH_REQ_WB_RELEASE + pick(3));
        w_line[id] = random_line();
        if (chance(chance_same_line)) begin
          other = pick(MSHRS);
          if (mshr_read_open(other)) w_line[id] = m_line[other];
        end
        w_beats[id] = 0;
        h_w_req_seen[id] = 0;
        h_w_beats_seen[id] = 0;
        wreq_pending.push_back(id);
      end
    end
  endtask

  // Advance the MSHR, wbuf and snoop slot timers
  task automatic advance_models();
    for (int i = 0; i < MSHRS; i++) begin
      if (m_state[i] == M_SENT && m_flip[i] && !m_flipped[i] && m_flip_at[i] <= cycle)
        m_flipped[i] = 1;
      if (m_state[i] == M_GOT && m_timer[i] <= cycle) begin
        m_state[i] = M_ACKQ;
        mack_pending.push_back(i);
      end
    end
    for (int i = 0; i < SNP_CREDITS; i++) begin
      if (slot_used[i] && !slot_queued[i] && slot_due[i] <= cycle) begin
        slot_queued[i] = 1;
        srsp_pending.push_back(i);
      end
    end
  endtask

  // Drive the MSHR, wbuf and snoop pipe sides
  task automatic drive_sources();
    if (mreq_pending.size() > 0) begin
      mreq_valid = 1;
      mreq_op = m_op[mreq_pending[0]];
      mreq_line = m_line[mreq_pending[0]];
      mreq_id = MSHR_W'(mreq_pending[0]);
    end
    if (mack_pending.size() > 0) begin
      mack_valid = 1;
      mack_id = MSHR_W'(mack_pending[0]);
    end
    for (int i = 0; i < MSHRS; i++) begin
      exp_grant[i] = mshr_exp_grant(i);
      exp_data[i] = mshr_exp_data(i);
    end
    if (release_q.size() > 0 && release_q[0] <= cycle) begin
      rfd_release = 1;
      void'(release_q.pop_front());
    end
    if (wreq_pending.size() > 0) begin
      wreq_valid = 1;
      wreq_op = w_op[wreq_pending[0]];
      wreq_line = w_line[wreq_pending[0]];
      wreq_id = WBUF_W'(wreq_pending[0]);
      for (int i = 0; i < MSHRS; i++)
        if (mshr_read_open(i) && m_line[i] == wreq_line) wreq_hold = 1;
      if (wreq_hold) seen["REQ held for a read"]++;
    end
    if (wdat_pending.size() > 0) begin
      wdat_valid = 1;
      wdat_id = WBUF_W'(wdat_pending[0].id);
      wdat_beat = wdat_pending[0].beat;
      wdat_data = wdat_pending[0].data;
    end
    for (int i = 0; i < WBUF; i++) begin
      exp_ack[i] = wbuf_exp_ack(i);
      exp_evict_ack[i] = wbuf_exp_evict_ack(i);
    end
    if (slot_release_q.size() > 0 && slot_release_q[0] <= cycle) begin
      slot_release = 1;
      void'(slot_release_q.pop_front());
      slot_used[slot_release_slot.pop_front()] = 0;
    end
    if (srsp_pending.size() > 0) begin
      srsp_valid = 1;
      srsp_id = slot_id[srsp_pending[0]];
      srsp_state = slot_state[srsp_pending[0]];
      srsp_data = slot_data[srsp_pending[0]];
    end
    if (sdat_pending.size() > 0) begin
      sdat_valid = 1;
      sdat_id = sdat_pending[0].id;
      sdat_beat = sdat_pending[0].beat;
      sdat_data = sdat_pending[0].data;
    end
  endtask

  // Queue a stray message in front, for an ID that cannot expect it
  function automatic bit make_stray(input bit on_dat);
    int kind;
    int id;
    logic [TXN_W-1:0] txn;
    bit ok;
    home_rsp_t rsp;
    home_dat_t beat;
    kind = on_dat ? pick(2) : 2 + pick(4);
    ok = 0;
    txn = '0;
    case (kind)
      0: begin
        txn = TXN_W'(MSHRS + pick(16));
        ok = 1;
      end
      1: begin
        id = pick(MSHRS);
        ok = !mshr_exp_data(id) && m_state[id] != M_QUEUED &&
            !(m_state[id] == M_SENT && m_flip[id] && !m_flipped[id]);
        txn = TXN_W'(id);
      end
      2: begin
        id = pick(MSHRS);
        ok = !mshr_exp_grant(id) && m_state[id] != M_QUEUED;
        txn = chance(50) ? TXN_W'(id) : TXN_W'(MSHRS + pick(16));
      end
      3: begin
        id = pick(WBUF);
        ok = !wbuf_exp_ack(id) && (w_state[id] == W_IDLE || w_op[id] == `RBH_REQ_EVICT);
        txn = TXN_W'(MSHRS + id);
      end
      4: begin
        id = pick(WBUF);
        ok = !wbuf_exp_evict_ack(id) && (w_state[id] == W_IDLE || w_op[id] != `RBH_REQ_EVICT);
        txn = TXN_W'(MSHRS + id);
      end
      default: begin
        txn = chance(50) ? TXN_W'(pick(MSHRS)) : TXN_W'(MSHRS + WBUF + pick(8));
        ok = 1;
      end
    endcase
    if (!ok) return 0;

    // Hold the ID away from new allocations while the stray is judged
    if (txn < MSHRS) m_block[MSHR_W'(txn)] = cycle + 12;
    else if (txn < MSHRS + WBUF) w_block[WBUF_W'(txn)] = cycle + 12;

    if (on_dat) begin
      beat.ready_at = cycle;
      beat.stray = 1;
      beat.txn = txn;
      beat.beat = chance(50);
      beat.state = chance(50) ? `RBH_ST_S : `RBH_ST_E;
      beat.data = random_beat();
      home_dat_q.push_front(beat);
    end else begin
      rsp.ready_at = cycle;
      rsp.stray = 1;
      rsp.txn = txn;
      case (kind)
        2: rsp.op = `RBH_RSPI_UPG_GRANT;
        3: rsp.op = `RBH_RSPI_WB_ACK;
        4: rsp.op = `RBH_RSPI_EVICT_ACK;
        default:
        rsp.op = `RBH_RSPI_OP_W'((txn < MSHRS) ? int'(`RBH_RSPI_WB_ACK) + pick(2) : pick(3));
      endcase
      home_rsp_q.push_front(rsp);
    end
    return 1;
  endfunction

  // Drive the home side: credits, snoops, responses and refills
  task automatic drive_home();
    route_t item;
    int choice;
    int candidate;
    int second;
    bit busy_txn[32];
    bit stray_ok;
    bit stray_now;
    home_rsp_t rsp;
    home_dat_t beat;
    logic [SNP_ID_W-1:0] id;

    // Grant outbound credits
    for (int ch = 0; ch < 3; ch++) begin
      out_pulse[ch] = 0;
      if (cycle == grant_hold_until - 30) out_pulse[ch] = 1;
      else if (cycle > grant_hold_until && out_granted[ch] - out_spent[ch] < out_cap[ch] &&
               chance(out_chance[ch]))
        out_pulse[ch] = 1;
    end
    if (bursty && (cycle / 40) % 3 == 1) begin
      out_pulse[CH_REQ] = 0;
      out_pulse[CH_RSP] = 0;
      out_pulse[CH_DAT] = 0;
    end
    m_req_crd = out_pulse[CH_REQ];
    m_rsp_crd = out_pulse[CH_RSP];
    m_dat_crd = out_pulse[CH_DAT];

    // Send a snoop
    if (!quiet && in_held[CH_SNP] > 0 && chance(chance_snoop) &&
        !(latency[ROUTE_SIN] < 0 && route_q[ROUTE_SIN].size() > 0)) begin
      id = SNP_ID_W'(pick(1 << SNP_ID_W));
      if (!h_snp_busy[id]) begin
        h_snp_busy[id] = 1;
        h_snp_rsp_cycle[id] = -1;
        h_snp_beats[id] = 0;
        s_snp_valid = 1;
        s_snp_op = chance(50);
        s_snp_addr = random_line();
        s_snp_id = id;
        in_held[CH_SNP]--;
        in_use[CH_SNP]++;
        item.arrive = cycle;
        item.id = id;
        item.line = s_snp_addr;
        item.op = s_snp_op;
        item.evict = 0;
        item.beat = 0;
        item.state = '0;
        item.data = '0;
        route_q[ROUTE_SIN].push_back(item);
      end
    end

    // Strays only once every latency is known
    stray_ok = !quiet && chance_stray > 0 && latency[ROUTE_GRANT] >= 0 &&
        latency[ROUTE_WACK] >= 0 && latency[ROUTE_RFD] >= 0;

    // Send one RSP-in message
    if (in_held[CH_RSP] > 0 && chance(chance_rsp_send)) begin
      if (stray_ok && chance(chance_stray)) void'(make_stray(0));
      choice = -1;
      foreach (home_rsp_q[i]) begin
        if (choice < 0 && home_rsp_q[i].ready_at <= cycle) choice = i;
      end
      if (choice >= 0 && !home_rsp_q[choice].stray && home_rsp_q[choice].op ==
          `RBH_RSPI_UPG_GRANT && latency[ROUTE_GRANT] < 0 && route_q[ROUTE_GRANT].size() > 0)
        choice = -1;
      if (choice >= 0 && !home_rsp_q[choice].stray && home_rsp_q[choice].op !=
          `RBH_RSPI_UPG_GRANT && latency[ROUTE_WACK] < 0 && route_q[ROUTE_WACK].size() > 0)
        choice = -1;
      if (choice >= 0) begin
        rsp = home_rsp_q[choice];
        home_rsp_q.delete(choice);
        s_rsp_valid = 1;
        s_rsp_op = rsp.op;
        s_rsp_txn = rsp.txn;
        in_held[CH_RSP]--;
        free_q[CH_RSP].push_back(cycle);
        item.arrive = cycle;
        item.line = '0;
        item.op = 0;
        item.beat = 0;
        item.state = '0;
        item.data = '0;
        if (rsp.stray) begin
          err_q[1].push_back(cycle);
          strays_sent++;
        end else if (rsp.op == `RBH_RSPI_UPG_GRANT) begin
          item.id = SNP_ID_W'(rsp.txn);
          item.evict = 0;
          route_q[ROUTE_GRANT].push_back(item);
        end else begin
          item.id = SNP_ID_W'(rsp.txn - MSHRS);
          item.evict = rsp.op == `RBH_RSPI_EVICT_ACK;
          route_q[ROUTE_WACK].push_back(item);
        end
      end
    end

    // Send one DAT-in beat, sometimes interleaving two refills
    if (in_held[CH_DAT] > 0 && chance(chance_dat_send) &&
        !(latency[ROUTE_RFD] < 0 && route_q[ROUTE_RFD].size() > 0)) begin
      stray_now = stray_ok && chance(chance_stray) && make_stray(1);
      candidate = -1;
      second = -1;
      for (int i = 0; i < 32; i++) busy_txn[i] = 0;
      foreach (home_dat_q[i]) begin
        if (!busy_txn[home_dat_q[i].txn] && home_dat_q[i].ready_at <= cycle) begin
          if (candidate < 0) candidate = i;
          else if (second < 0) second = i;
        end
        busy_txn[home_dat_q[i].txn] = 1;
      end
      if (second >= 0 && !stray_now && chance(30)) candidate = second;
      if (candidate >= 0) begin
        beat = home_dat_q[candidate];
        home_dat_q.delete(candidate);
        s_dat_valid = 1;
        s_dat_txn = beat.txn;
        s_dat_beat = beat.beat;
        s_dat_state = beat.state;
        s_dat_data = beat.data;
        in_held[CH_DAT]--;
        if (beat.stray) begin
          err_q[0].push_back(cycle);
          free_q[CH_DAT].push_back(cycle);
          strays_sent++;
        end else begin
          in_use[CH_DAT]++;
          item.arrive = cycle;
          item.id = SNP_ID_W'(beat.txn);
          item.line = '0;
          item.op = 0;
          item.evict = 0;
          item.beat = beat.beat;
          item.state = beat.state;
          item.data = beat.data;
          route_q[ROUTE_RFD].push_back(item);
        end
      end
    end
  endtask

  // Compare one routed output against its expected record
  function automatic bit route_match(input int kind, input route_t item);
    case (kind)
      ROUTE_SIN: return sin_op == item.op && sin_line == item.line && sin_id == item.id;
      ROUTE_GRANT: return grant_id == MSHR_W'(item.id);
      ROUTE_WACK: return wack_id == WBUF_W'(item.id) && wack_evict == item.evict;
      default:
      return rfd_id == MSHR_W'(item.id) && rfd_beat == item.beat && rfd_state == item.state &&
          rfd_data == item.data;
    endcase
  endfunction

  function automatic string route_name(input int kind);
    case (kind)
      ROUTE_SIN: return "snoop";
      ROUTE_GRANT: return "grant";
      ROUTE_WACK: return "wack";
      default: return "refill beat";
    endcase
  endfunction

  function automatic bit route_valid(input int kind);
    case (kind)
      ROUTE_SIN: return sin_valid;
      ROUTE_GRANT: return grant_valid;
      ROUTE_WACK: return wack_valid;
      default: return rfd_valid;
    endcase
  endfunction

  // Apply a routed message to the unit models
  task automatic route_effect(input int kind, input route_t item);
    int slot;
    case (kind)
      ROUTE_SIN: begin
        slot = -1;
        for (int i = 0; i < SNP_CREDITS; i++) if (slot < 0 && !slot_used[i]) slot = i;
        check(slot >= 0, "snoop routed with every response slot busy");
        if (slot >= 0) begin
          slot_used[slot] = 1;
          slot_queued[slot] = 0;
          slot_id[slot] = item.id;
          slot_data[slot] = chance(50);
          slot_state[slot] = (item.op == `RBH_SNP_SHARED && chance(50)) ? `RBH_ST_S : `RBH_ST_I;
          slot_due[slot] = cycle + 1 + pick(8);
        end
      end
      ROUTE_GRANT: begin
        m_state[MSHR_W'(item.id)] = M_GOT;
        m_timer[MSHR_W'(item.id)] = cycle + 1 + pick(4);
      end
      ROUTE_WACK: begin
        w_state[WBUF_W'(item.id)] = W_IDLE;
        w_block[WBUF_W'(item.id)] = cycle + 2;
      end
      default: begin
        m_beats[MSHR_W'(item.id)]++;
        if (item.beat) begin
          m_state[MSHR_W'(item.id)] = M_GOT;
          m_timer[MSHR_W'(item.id)] = cycle + 1 + pick(6);
        end
        release_q.push_back(cycle + 1 + pick(chance_release));
      end
    endcase
  endtask

  // Check every routed output for this cycle
  task automatic check_routes();
    route_t item;
    bit valid;
    for (int kind = 0; kind < 4; kind++) begin
      valid = route_valid(kind);
      if (route_q[kind].size() == 0) begin
        check(!valid, $sformatf("routed output %0d valid with nothing due", kind));
        continue;
      end
      item = route_q[kind][0];
      if (latency[kind] < 0) begin
        if (valid && cycle == item.arrive) latency[kind] = 0;
        else if (valid && cycle == item.arrive + 1) latency[kind] = 1;
        else if (cycle > item.arrive) begin
          check(0, $sformatf("routed output %0d missing while measuring latency", kind));
          latency[kind] = 1;
        end
        if (latency[kind] >= 0)
          $display("cycle %0d: routed output %0d latency measured as %0d", cycle, kind,
                   latency[kind]);
      end
      if (latency[kind] >= 0 && item.arrive + latency[kind] <= cycle) begin
        check(valid && route_match(kind, item) && item.arrive + latency[kind] == cycle,
              $sformatf("routed output %0d wrong or missing (arrived %0d, id %0d)", kind,
                        item.arrive, item.id));
        void'(route_q[kind].pop_front());
        route_effect(kind, item);
        seen[$sformatf("routed %s", route_name(kind))]++;
      end else begin
        check(!valid, $sformatf("routed output %0d valid early", kind));
      end
    end
  endtask

  // Check protocol error pulses against dropped messages
  task automatic check_errors();
    for (int bit_index = 0; bit_index < 2; bit_index++) begin
      if (proto_err[bit_index]) begin
        check(err_q[bit_index].size() > 0 && err_q[bit_index][0] <= cycle,
              $sformatf("proto_err[%0d] without a dropped message", bit_index));
        if (err_q[bit_index].size() > 0 && err_q[bit_index][0] <= cycle)
          void'(err_q[bit_index].pop_front());
        seen[$sformatf("proto_err[%0d]", bit_index)]++;
      end
      if (err_q[bit_index].size() > 0 && err_q[bit_index][0] + ERR_WINDOW < cycle) begin
        check(0, $sformatf("proto_err[%0d] missing for message of cycle %0d", bit_index,
                           err_q[bit_index][0]));
        void'(err_q[bit_index].pop_front());
      end
    end
  endtask

  // Check inbound credit pulses against the counts
  task automatic check_in_credits();
    bit pulse[3];
    pulse[CH_SNP] = s_snp_crd;
    pulse[CH_RSP] = s_rsp_crd;
    pulse[CH_DAT] = s_dat_crd;
    if (slot_release) begin
      free_q[CH_SNP].push_back(cycle);
      in_use[CH_SNP]--;
    end
    if (rfd_release) begin
      free_q[CH_DAT].push_back(cycle);
      in_use[CH_DAT]--;
    end
    for (int ch = 0; ch < 3; ch++) begin
      if (pulse[ch]) begin
        check(free_q[ch].size() > 0, $sformatf("inbound channel %0d credit granted beyond its count",
                                               ch));
        if (free_q[ch].size() > 0) void'(free_q[ch].pop_front());
        in_held[ch]++;
      end
      check(in_held[ch] + in_use[ch] <= in_limit[ch], $sformatf(
            "inbound channel %0d has %0d credits outstanding", ch, in_held[ch] + in_use[ch]));
      if (free_q[ch].size() > 0 && cycle - free_q[ch][0] == REGRANT_BOUND + 1)
        check(0, $sformatf("inbound channel %0d credit freed in cycle %0d not granted", ch,
                           free_q[ch][0]));
    end
  endtask

  // Spend one outbound credit
  task automatic spend(input int ch, input string name);
    out_spent[ch]++;
    check(out_spent[ch] <= out_granted[ch], {name, " sent without a credit"});
  endtask

  // Check the REQ, RSP and DAT outputs
  task automatic check_outputs();
    req_t request;
    rsp_t response;
    dat_t beat;
    home_rsp_t ack;
    home_dat_t refill;
    bit matched;
    int id;
    bit sent[3];

    for (int ch = 0; ch < 3; ch++) begin
      sent[ch] = 0;
      if (out_pulse[ch]) out_granted[ch]++;
    end

    // REQ out
    if (m_req_valid) begin
      sent[CH_REQ] = 1;
      spend(CH_REQ, "REQ");
      matched = 0;
      if (req_mshr_q.size() > 0) begin
        request = req_mshr_q[0];
        if (m_req_op == request.op && m_req_addr == request.line && m_req_txn == request.txn) begin
          matched = 1;
          void'(req_mshr_q.pop_front());
        end
      end
      if (!matched && req_wbuf_q.size() > 0) begin
        request = req_wbuf_q[0];
        if (m_req_op == request.op && m_req_addr == request.line && m_req_txn == request.txn) begin
          matched = 1;
          void'(req_wbuf_q.pop_front());
        end
      end
      check(matched, $sformatf("REQ op %0d txn %0d is not the oldest of its source", m_req_op,
                               m_req_txn));
      seen[m_req_txn[`RBH_TXN_WBUF_BIT] ? "REQ from wbuf" : "REQ from MSHR"]++;
      if (matched && !request.txn[`RBH_TXN_WBUF_BIT]) begin
        id = int'(request.txn);
        h_read_open[id] = 1;
        h_read_line[id] = request.line;
        if (request.op == `RBH_REQ_UPGRADE && !m_flip[id]) begin
          ack.ready_at = cycle + 2 + pick(16);
          ack.stray = 0;
          ack.op = `RBH_RSPI_UPG_GRANT;
          ack.txn = request.txn;
          home_rsp_q.push_back(ack);
        end else begin
          refill.ready_at = cycle + 2 + pick(16);
          if (m_flip[id] && refill.ready_at < m_flip_at[id] + 2) refill.ready_at = m_flip_at[id] + 2;
          refill.stray = 0;
          refill.txn = request.txn;
          refill.state = (request.op == `RBH_REQ_READ_SHARED && chance(50)) ? `RBH_ST_S : `RBH_ST_E;
          refill.beat = 0;
          refill.data = random_beat();
          home_dat_q.push_back(refill);
          refill.beat = 1;
          refill.data = random_beat();
          home_dat_q.push_back(refill);
        end
      end else if (matched) begin
        id = int'(request.txn) - MSHRS;
        h_w_req_seen[id] = 1;
        for (int i = 0; i < MSHRS; i++)
          check(!(h_read_open[i] && h_read_line[i] == request.line), $sformatf(
                "WriteBack or Evict txn %0d of a line whose read ID %0d has sent no CompAck",
                request.txn, i));
        if (request.op == `RBH_REQ_EVICT) begin
          ack.ready_at = cycle + 1 + pick(12);
          ack.stray = 0;
          ack.op = `RBH_RSPI_EVICT_ACK;
          ack.txn = request.txn;
          home_rsp_q.push_back(ack);
        end
      end
    end

    // RSP out
    if (m_rsp_valid) begin
      sent[CH_RSP] = 1;
      spend(CH_RSP, "RSP");
      if (m_rsp_op == `RBH_RSPO_COMP_ACK) begin
        matched = rsp_ack_q.size() > 0 && m_rsp_id == rsp_ack_q[0].id && m_rsp_state == '0 &&
            !m_rsp_data;
        check(matched, $sformatf("CompAck id %0d is not the oldest accepted", m_rsp_id));
        seen["CompAck"]++;
        if (rsp_ack_q.size() > 0) begin
          id = int'(rsp_ack_q[0].id);
          void'(rsp_ack_q.pop_front());
          h_read_open[id] = 0;
          m_state[id] = M_IDLE;
          m_block[id] = cycle + 2;
        end
      end else begin
        matched = rsp_snp_q.size() > 0 && m_rsp_id == rsp_snp_q[0].id &&
            m_rsp_state == rsp_snp_q[0].state && m_rsp_data == rsp_snp_q[0].data;
        check(matched, $sformatf("SnpResp id %0d is not the oldest accepted", m_rsp_id));
        seen["SnpResp"]++;
        if (rsp_snp_q.size() > 0) begin
          response = rsp_snp_q[0];
          void'(rsp_snp_q.pop_front());
          h_snp_rsp_cycle[response.id] = cycle;
          if (!response.data) h_snp_busy[response.id] = 0;
        end
      end
    end

    // DAT out
    if (m_dat_valid) begin
      sent[CH_DAT] = 1;
      spend(CH_DAT, "DAT");
      if (m_dat_src == `RBH_DATO_SRC_WB) begin
        matched = dat_wb_q.size() > 0 && m_dat_id == dat_wb_q[0].id &&
            m_dat_beat == dat_wb_q[0].beat && m_dat_data == dat_wb_q[0].data;
        check(matched, $sformatf("WB data id %0d beat %0d is not the oldest accepted", m_dat_id,
                                 m_dat_beat));
        seen["WB data beat"]++;
        if (dat_wb_q.size() > 0) begin
          beat = dat_wb_q[0];
          void'(dat_wb_q.pop_front());
          id = int'(beat.id) - MSHRS;
          check(h_w_req_seen[id], $sformatf("WB data of txn %0d ahead of its request", beat.id));
          check(h_w_beats_seen[id] == int'(beat.beat), "WB data beats out of order");
          h_w_beats_seen[id]++;
          if (dat_snp_q.size() > 0)
            check(!(dat_snp_q[0].accepted < beat.accepted &&
                    h_snp_rsp_cycle[dat_snp_q[0].id] >= 0 &&
                    h_snp_rsp_cycle[dat_snp_q[0].id] < beat.accepted),
                  "WB data overtook older snoop data");
          if (sdat_pending.size() > 0 && dat_snp_q.size() == 0)
            check(!(sdat_wait_since >= 0 && sdat_wait_since < beat.accepted &&
                    h_snp_rsp_cycle[sdat_pending[0].id] >= 0 &&
                    h_snp_rsp_cycle[sdat_pending[0].id] < beat.accepted),
                  "WB data taken while snoop data waited");
          if (h_w_beats_seen[id] == 2) begin
            ack.ready_at = cycle + 1 + pick(12);
            ack.stray = 0;
            ack.op = `RBH_RSPI_WB_ACK;
            ack.txn = beat.id[TXN_W-1:0];
            home_rsp_q.push_back(ack);
          end
        end
      end else begin
        matched = dat_snp_q.size() > 0 && m_dat_id == dat_snp_q[0].id &&
            m_dat_beat == dat_snp_q[0].beat && m_dat_data == dat_snp_q[0].data;
        check(matched, $sformatf("snoop data id %0d beat %0d is not the oldest accepted",
                                 m_dat_id, m_dat_beat));
        seen["snoop data beat"]++;
        if (dat_snp_q.size() > 0) begin
          beat = dat_snp_q[0];
          void'(dat_snp_q.pop_front());
          check(h_snp_rsp_cycle[beat.id] >= 0, $sformatf("snoop data of id %0d ahead of SnpResp",
                                                         beat.id));
          check(h_snp_beats[beat.id] == int'(beat.beat), "snoop data beats out of order");
          h_snp_beats[beat.id]++;
          if (h_snp_beats[beat.id] == 2) h_snp_busy[beat.id] = 0;
        end
      end
    end

    // Progress whenever the engine holds a credit
    check_progress(CH_REQ, sent[CH_REQ], mreq_pending.size() > 0 ||
                   (wreq_pending.size() > 0 && !wreq_hold) ||
                   req_mshr_q.size() > 0 || req_wbuf_q.size() > 0, "REQ");
    check_progress(CH_RSP, sent[CH_RSP], mack_pending.size() > 0 || srsp_pending.size() > 0 ||
                   rsp_ack_q.size() > 0 || rsp_snp_q.size() > 0, "RSP");
    check_progress(CH_DAT, sent[CH_DAT], dat_sendable(), "DAT");
  endtask

  function automatic bit dat_sendable();
    if (dat_snp_q.size() > 0 && h_snp_rsp_cycle[dat_snp_q[0].id] >= 0) return 1;
    if (sdat_pending.size() > 0 && h_snp_rsp_cycle[sdat_pending[0].id] >= 0) return 1;
    if (dat_wb_q.size() > 0 && h_w_req_seen[dat_wb_q[0].id-MSHRS]) return 1;
    if (wdat_pending.size() > 0 && h_w_req_seen[wdat_pending[0].id-MSHRS]) return 1;
    return 0;
  endfunction

  task automatic check_progress(input int ch, input bit sent, input bit pending, input string name);
    int held;
    held = out_granted[ch] - out_spent[ch] - int'(out_pulse[ch]) + int'(sent);
    if (pending && held > 0 && !sent) begin
      stall_count[ch]++;
      if (stall_count[ch] == STALL_BOUND)
        check(0, $sformatf("%s stalled %0d cycles with %0d credits", name, STALL_BOUND, held));
    end else begin
      stall_count[ch] = 0;
    end
  endtask

  // Record the handshakes on the unit side
  task automatic take_handshakes();
    req_t request;
    rsp_t response;
    dat_t beat;
    int id;
    int slot;

    if (mreq_valid && mreq_ready) begin
      id = mreq_pending.pop_front();
      request.accepted = cycle;
      request.op = m_op[id];
      request.line = m_line[id];
      request.txn = TXN_W'(id);
      req_mshr_q.push_back(request);
      m_state[id] = M_SENT;
      m_flip_at[id] = cycle + 1 + pick(6);
    end

    if (mack_valid && mack_ready) begin
      id = mack_pending.pop_front();
      response.accepted = cycle;
      response.op = `RBH_RSPO_COMP_ACK;
      response.id = SNP_ID_W'(id);
      response.state = '0;
      response.data = 0;
      rsp_ack_q.push_back(response);
      m_state[id] = M_ACKED;
    end

    if (wreq_valid && wreq_ready) begin
      id = wreq_pending.pop_front();
      request.accepted = cycle;
      request.op = w_op[id];
      request.line = w_line[id];
      request.txn = TXN_W'(MSHRS + id);
      req_wbuf_q.push_back(request);
      if (w_op[id] == `RBH_REQ_EVICT) begin
        w_state[id] = W_WAIT;
      end else begin
        w_state[id] = W_DATA;
        for (int b = 0; b < 2; b++) begin
          beat.accepted = 0;
          beat.slot = 0;
          beat.id = SNP_ID_W'(MSHRS + id);
          beat.beat = b[0];
          beat.data = random_beat();
          wdat_pending.push_back(beat);
        end
      end
    end

    if (wdat_valid && wdat_ready) begin
      beat = wdat_pending.pop_front();
      beat.accepted = cycle;
      dat_wb_q.push_back(beat);
      id = int'(beat.id) - MSHRS;
      w_beats[id]++;
      if (w_beats[id] == 2) w_state[id] = W_WAIT;
    end

    if (srsp_valid && srsp_ready) begin
      slot = srsp_pending.pop_front();
      response.accepted = cycle;
      response.op = `RBH_RSPO_SNP_RESP;
      response.id = slot_id[slot];
      response.state = slot_state[slot];
      response.data = slot_data[slot];
      rsp_snp_q.push_back(response);
      if (slot_data[slot]) begin
        for (int b = 0; b < 2; b++) begin
          beat.accepted = 0;
          beat.slot = slot;
          beat.id = slot_id[slot];
          beat.beat = b[0];
          beat.data = random_beat();
          sdat_pending.push_back(beat);
        end
      end else begin
        slot_release_q.push_back(cycle + 1 + pick(3));
        slot_release_slot.push_back(slot);
      end
    end

    if (sdat_valid && sdat_ready) begin
      beat = sdat_pending.pop_front();
      beat.accepted = cycle;
      dat_snp_q.push_back(beat);
      sdat_wait_since = -1;
      if (beat.beat) begin
        slot_release_q.push_back(cycle + 1 + pick(3));
        slot_release_slot.push_back(beat.slot);
      end
    end else if (sdat_valid && sdat_wait_since < 0) begin
      sdat_wait_since = cycle;
    end
  endtask

  // Check that nothing leaves the engine during reset
  task automatic check_reset_outputs();
    check(!m_req_valid && !m_rsp_valid && !m_dat_valid, $sformatf(
          "valid output during reset (m_req %0d m_rsp %0d m_dat %0d)", m_req_valid, m_rsp_valid,
          m_dat_valid));
    check(!s_snp_crd && !s_rsp_crd && !s_dat_crd, "credit granted during reset");

    // Unit-side outputs feed units that are in reset too, so they may clear one cycle late
    if (reset_cycle > 0)
      check(!sin_valid && !grant_valid && !rfd_valid && !wack_valid && proto_err == 2'b00,
            "routed output asserted after the first reset cycle");
    reset_cycle++;
  endtask

  // Start the models in the first cycle after reset
  task automatic start_after_reset();
    for (int ch = 0; ch < 3; ch++) begin
      for (int i = 0; i < in_limit[ch]; i++) free_q[ch].push_back(cycle);
    end

    // Pulse every outbound credit in the first cycle and then hold off,
    // so a first-cycle pulse that the engine does not count shows up as a stall.
    grant_hold_until = cycle + 30;

    // Present a request in the first cycle
    m_state[0] = M_QUEUED;
    m_op[0] = `RBH_REQ_READ_UNIQUE;
    m_line[0] = random_line();
    m_flip[0] = 0;
    m_flipped[0] = 0;
    mreq_pending.push_back(0);
  endtask

  // Drive noise on the home inputs, which reset must ignore
  task automatic drive_reset_noise();
    m_req_crd = chance(50);
    m_rsp_crd = chance(50);
    m_dat_crd = chance(50);
    s_snp_valid = chance(50);
    s_snp_addr = random_line();
    s_rsp_valid = chance(50);
    s_rsp_txn = TXN_W'(pick(32));
    s_dat_valid = chance(50);
    s_dat_txn = TXN_W'(pick(32));
    s_dat_state = `RBH_ST_E;
  endtask

  // Run one cycle: drive, settle, sample
  task automatic step();
    @(negedge clk);
    if (reset_left > 0) begin
      if (rst_n) begin
        clear_models();
        reset_cycle = 0;
      end
      rst_n = 0;
      reset_left--;
    end else if (!rst_n) begin
      rst_n = 1;
      start_after_reset();
    end
    drive_idle();
    if (rst_n) begin
      allocate();
      advance_models();
      drive_sources();
      drive_home();
    end else begin
      drive_reset_noise();
    end
    #2;
    if (!rst_n) begin
      check_reset_outputs();
    end else begin
      check_routes();
      check_errors();
      check_in_credits();
      check_outputs();
      take_handshakes();
    end
    cycle++;
  endtask

  // Hold reset for a number of cycles; the first cycle after it is the next step
  task automatic apply_reset(input int cycles);
    reset_left = cycles;
    for (int i = 0; i < cycles; i++) step();
  endtask

  // Set the knobs of one traffic phase
  task automatic set_phase(input string name, input int mshr, input int wbuf, input int snoop,
                           input int stray, input int req_credit, input int rsp_credit,
                           input int dat_credit, input int cap);
    phase_name = name;
    chance_mshr = mshr;
    chance_wbuf = wbuf;
    chance_snoop = snoop;
    chance_stray = stray;
    out_chance[CH_REQ] = req_credit;
    out_chance[CH_RSP] = rsp_credit;
    out_chance[CH_DAT] = dat_credit;
    for (int ch = 0; ch < 3; ch++) out_cap[ch] = cap;
    bursty = 0;
    quiet = 0;
    chance_rsp_send = 40 + pick(60);
    chance_dat_send = 40 + pick(60);
    chance_release = 1 + pick(8);
    chance_same_line = 0;
    $display("cycle %0d: phase %s, %0d passed, %0d failed so far", cycle, name, passed, failed);
  endtask

  task automatic run(input int cycles);
    for (int i = 0; i < cycles; i++) step();
  endtask

  // Let every transaction finish and check that every credit came back
  task automatic drain();
    int waited;
    bit busy;
    set_phase("drain", 0, 0, 0, 0, 80, 80, 80, OUT_CREDIT_MAX);
    quiet = 1;
    waited = 0;
    busy = 1;
    while (busy && waited < 3000) begin
      step();
      waited++;
      busy = 0;
      for (int i = 0; i < MSHRS; i++) if (m_state[i] != M_IDLE) busy = 1;
      for (int i = 0; i < WBUF; i++) if (w_state[i] != W_IDLE) busy = 1;
      for (int i = 0; i < SNP_CREDITS; i++) if (slot_used[i]) busy = 1;
      if (sdat_pending.size() > 0 || dat_snp_q.size() > 0 || rsp_snp_q.size() > 0) busy = 1;
      if (release_q.size() > 0 || slot_release_q.size() > 0 || home_rsp_q.size() > 0) busy = 1;
      if (home_dat_q.size() > 0 || err_q[0].size() > 0 || err_q[1].size() > 0) busy = 1;
    end
    check(!busy, "traffic did not drain");
    run(REGRANT_BOUND + 4);
    for (int ch = 0; ch < 3; ch++)
      check(in_held[ch] == in_limit[ch] && in_use[ch] == 0, $sformatf(
            "inbound channel %0d holds %0d of %0d credits after drain", ch, in_held[ch],
            in_limit[ch]));
    for (int kind = 0; kind < 4; kind++)
      check(route_q[kind].size() == 0, $sformatf("routed output %0d still owed", kind));
    $display("cycle %0d: drained after %0d cycles", cycle, waited);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("rbh_coh unit test, seed %0d", seed);
    cycle = 0;
    passed = 0;
    failed = 0;
    printed = 0;
    strays_sent = 0;
    phase_name = "reset";
    in_limit[CH_SNP] = SNP_CREDITS;
    in_limit[CH_RSP] = RSP_CREDITS;
    in_limit[CH_DAT] = RFB_BEATS;
    for (int kind = 0; kind < 4; kind++) latency[kind] = -1;
    grant_hold_until = 0;
    reset_left = 0;
    reset_cycle = 0;
    drive_idle();
    clear_models();
    set_phase("reset", 0, 0, 0, 0, 0, 0, 0, 1);

    // Bring up with light traffic to measure routing latency
    apply_reset(5);
    set_phase("bring-up", 10, 10, 10, 0, 50, 50, 50, 4);
    run(400);

    // Mixed traffic and starvation
    set_phase("balanced", 30, 25, 30, 0, 60, 60, 60, 8);
    run(PHASE_CYCLES);
    set_phase("REQ starved", 30, 25, 40, 0, 0, 60, 60, 8);
    run(PHASE_CYCLES / 2);
    set_phase("RSP starved", 30, 25, 40, 0, 60, 0, 60, 8);
    run(PHASE_CYCLES / 2);
    set_phase("DAT starved", 30, 25, 40, 0, 60, 60, 0, 8);
    run(PHASE_CYCLES / 2);
    set_phase("bursty credits", 40, 30, 40, 5, 70, 70, 70, OUT_CREDIT_MAX);
    bursty = 1;
    run(PHASE_CYCLES);
    set_phase("strays", 30, 25, 30, 25, 60, 60, 60, 8);
    run(PHASE_CYCLES);
    set_phase("single credit", 40, 40, 40, 5, 30, 30, 30, 1);
    run(PHASE_CYCLES);
    set_phase("write-backs of open reads", 40, 40, 30, 5, 70, 20, 70, 8);
    chance_same_line = 60;
    run(PHASE_CYCLES);
    drain();

    // Reset in the middle of busy traffic
    set_phase("before reset", 50, 40, 50, 10, 70, 70, 70, OUT_CREDIT_MAX);
    run(300 + pick(400));
    $display("cycle %0d: reset in mid-traffic", cycle);
    apply_reset(2 + pick(4));
    set_phase("after reset", 50, 40, 50, 10, 70, 70, 70, OUT_CREDIT_MAX);
    run(PHASE_CYCLES);
    set_phase("saturated", 80, 80, 80, 10, 100, 100, 100, OUT_CREDIT_MAX);
    run(PHASE_CYCLES);
    set_phase("mixed starvation", 50, 50, 50, 10, 20, 5, 15, 3);
    chance_same_line = 40;
    run(PHASE_CYCLES);
    drain();

    $display("strays sent: %0d", strays_sent);
    check(seen.exists("REQ held for a read"), "no write-back met an open read of its line");
    foreach (seen[name]) $display("  %-18s %0d", name, seen[name]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "rbh_coh unit test failed");
    $finish;
  end

endmodule
