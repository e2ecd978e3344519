// Scripted home node

typedef struct {
  logic        op;
  logic [37:0] line;
  longint      at;
  int          seq;
  bit          force_send;
} snoop_req_t;

typedef struct {
  logic [1:0] op;
  logic [4:0] txn;
  longint     at;
} rsp_msg_t;

typedef struct {
  logic [4:0]   txn;
  logic         beat;
  logic [1:0]   state;
  logic [255:0] data;
  longint       at;
} dat_msg_t;

typedef struct {
  logic         op;
  logic [37:0]  line;
  logic [5:0]   id;
  longint       sent;
  longint       resp;
  longint       last_beat;
  logic [1:0]   state;
  bit           has_data;
  bit           responded;
  int           beats;
  logic [511:0] data;
  bit           done;
  bit           expect_drop;
} snoop_rec_t;

typedef struct {
  bit          busy;
  logic [2:0]  op;
  logic [37:0] line;
  int          stage;
  longint      req;
  longint      ready_at;
  longint      last_sent;
  bit          held;
} mshr_id_t;

typedef struct {
  bit           busy;
  logic [2:0]   op;
  logic [37:0]  line;
  int           beats;
  logic [511:0] data;
  longint       req;
  bit           complete;
  longint       completed;
  bit           answered;
} wb_id_t;

typedef struct {
  logic [2:0]  op;
  logic [37:0] line;
  logic [4:0]  txn;
  longint      cycle;
} req_rec_t;

typedef struct {
  logic [2:0]   op;
  logic [37:0]  line;
  logic [511:0] data;
  bit           applied;
  longint       cycle;
} wb_rec_t;

// Outgoing messages and records
snoop_req_t   snp_queue[$];
rsp_msg_t     rsp_queue[$];
dat_msg_t     dat_queue[$];
snoop_rec_t   snoops[int];
int           snoop_seq = 0;
int           snoop_by_id[64];
mshr_id_t     mshr_ids[16];
wb_id_t       wb_ids[8];
req_rec_t     req_log[$];
wb_rec_t      wb_log[$];
int           compack_count = 0;

// Credits the home has granted and the cache has not spent
int           crd_req = 0;
int           crd_rsp = 0;
int           crd_dat = 0;
int           lim_req = 8;
int           lim_rsp = 8;
int           lim_dat = 8;
bit           starve_req = 0;
bit           starve_rsp = 0;
bit           starve_dat = 0;

// Credits the cache has granted to the home
int           have_snp = 0;
int           have_rsp = 0;
int           have_dat = 0;
longint       reset_release = 0;

// Behaviour knobs
int           read_lat = 3;
int           ack_lat = 2;
bit           hold_reads = 0;
bit           hold_wb_acks = 0;
bit   [7:0]   wb_ack_release = '0;
bit           hold_upgrades = 0;
logic [1:0]   rs_grant = `RBH_ST_E;
bit           grant_shared[logic [37:0]];
bit           snoop_bound_check = 1'b1;
longint       snoop_lat_max = 0;
bit           credit_grant_check = 1'b1;
longint       compack_log[logic [37:0]][$];

function automatic void home_reset();
  snp_queue.delete();
  rsp_queue.delete();
  dat_queue.delete();
  foreach (snoops[s]) if (!snoops[s].done) snoops[s].done = 1'b1;
  for (int i = 0; i < 64; i++) snoop_by_id[i] = -1;
  for (int i = 0; i < 16; i++) mshr_ids[i].busy = 0;
  for (int i = 0; i < 8; i++) wb_ids[i].busy = 0;
  wb_ack_release = '0;
  dir.delete();
  crd_req = 0;
  crd_rsp = 0;
  crd_dat = 0;
  have_snp = 0;
  have_rsp = 0;
  have_dat = 0;
  m_req_crd <= 1'b0;
  m_rsp_crd <= 1'b0;
  m_dat_crd <= 1'b0;
  s_snp_valid <= 1'b0;
  s_rsp_valid <= 1'b0;
  s_dat_valid <= 1'b0;
endfunction

// Queue a snoop, returning its record number
function automatic int snoop_send(logic op, logic [37:0] line, longint at = 0, bit force_send = 0);
  snoop_req_t r;
  r.op = op;
  r.line = line;
  r.at = at;
  r.seq = snoop_seq++;
  r.force_send = force_send;
  snoops[r.seq] = '{op, line, 6'd0, -1, -1, -1, 2'd0, 1'b0, 1'b0, 0, 512'h0, 1'b0, 1'b0};
  snp_queue.push_back(r);
  return r.seq;
endfunction

function automatic int snoops_open();
  int n = 0;
  for (int i = 0; i < 64; i++) if (snoop_by_id[i] >= 0) n++;
  return n;
endfunction

function automatic bit line_in_grant_window(logic [37:0] line);
  for (int i = 0; i < 16; i++)
    if (mshr_ids[i].busy && mshr_ids[i].line == line && mshr_ids[i].stage >= 1) return 1'b1;
  return 1'b0;
endfunction

function automatic bit line_wb_closing(logic [37:0] line);
  for (int i = 0; i < 8; i++) if (wb_ids[i].busy && wb_ids[i].answered && wb_ids[i].line == line) return 1'b1;
  return 1'b0;
endfunction

function automatic bit line_snooped(logic [37:0] line);
  for (int i = 0; i < 64; i++)
    if (snoop_by_id[i] >= 0 && snoops[snoop_by_id[i]].line == line) return 1'b1;
  return 1'b0;
endfunction

function automatic void release_wb_acks();
  hold_wb_acks = 0;
endfunction

function automatic void release_reads();
  hold_reads = 0;
  for (int i = 0; i < 16; i++) begin
    if (mshr_ids[i].busy && mshr_ids[i].held) begin
      mshr_ids[i].held = 0;
      mshr_ids[i].ready_at = cyc + 1;
    end
  end
endfunction

// Incoming REQ
function automatic void take_request();
  logic [2:0] op = m_req_op;
  logic [37:0] line = m_req_addr;
  logic [4:0] txn = m_req_txn;
  req_log.push_back('{op, line, txn, cyc});
  if (trace) $display("[%0d] REQ op %0d line %h txn %0d", cyc, op, line, txn);
  if (crd_req <= 0) fail_check($sformatf("REQ op %0d line %h sent without a credit", op, line));
  crd_req--;
  if (op <= `RBH_REQ_UPGRADE) begin
    if (txn[`RBH_TXN_WBUF_BIT]) begin
      fail_check($sformatf("read op %0d line %h uses wbuf ID %0d", op, line, txn));
      return;
    end
    if (mshr_ids[txn[3:0]].busy) begin
      fail_check($sformatf("MSHR ID %0d reused before its CompAck (line %h)", txn, line));
      return;
    end
    for (int i = 0; i < 16; i++)
      if (mshr_ids[i].busy && mshr_ids[i].line == line)
        fail_check($sformatf("second read of line %h while ID %0d is open", line, i));
    for (int i = 0; i < 8; i++)
      if (wb_ids[i].busy && wb_ids[i].line == line)
        fail_check($sformatf({"ordering: read op %0d of line %h while %s ID %0d of the line, ",
                              "sent in cycle %0d, has no acknowledgment"}, op, line,
                             wb_ids[i].op == `RBH_REQ_EVICT ? "Evict" : "WriteBack", 16 + i, wb_ids[i].req));
    mshr_ids[txn[3:0]] = '{1'b1, op, line, 0, cyc, cyc + read_lat, -1, hold_reads || (op == `RBH_REQ_UPGRADE && hold_upgrades)};
  end else if (op <= `RBH_REQ_EVICT) begin
    if (!txn[`RBH_TXN_WBUF_BIT] || txn[3]) begin
      fail_check($sformatf("WriteBack or Evict line %h uses ID %0d", line, txn));
      return;
    end
    if (wb_ids[txn[2:0]].busy) begin
      fail_check($sformatf("wbuf ID %0d reused before its acknowledgment (line %h)", txn, line));
      return;
    end
    // Reject a WriteBack or Evict of a line whose read still waits for its CompAck
    // A CompAck of that read in the same cycle counts as sent first, because the
    // channels have no order between them.
    for (int i = 0; i < 16; i++)
      if (mshr_ids[i].busy && mshr_ids[i].line == line &&
          !(m_rsp_valid && m_rsp_op == `RBH_RSPO_COMP_ACK && m_rsp_id == 6'(i)))
        fail_check($sformatf({"ordering: %s of line %h (ID %0d) while read op %0d ID %0d of the line, ",
                              "sent in cycle %0d, has no CompAck"}, op == `RBH_REQ_EVICT ? "Evict" : "WriteBack",
                             line, txn, mshr_ids[i].op, i, mshr_ids[i].req));
    wb_ids[txn[2:0]] = '{1'b1, op, line, 0, 512'h0, cyc, op == `RBH_REQ_EVICT, cyc, 1'b0};
    if (op == `RBH_REQ_EVICT) wb_log.push_back('{op, line, 512'h0, 1'b0, cyc});
  end else begin
    fail_check($sformatf("REQ with undefined op %0d", op));
  end
endfunction

// Incoming RSP
function automatic void take_response();
  if (crd_rsp <= 0) fail_check("RSP sent without a credit");
  crd_rsp--;
  if (m_rsp_op == `RBH_RSPO_COMP_ACK) begin
    logic [4:0] txn = m_rsp_id[4:0];
    check(m_rsp_state == 0 && m_rsp_data == 0, "CompAck with state or data set");
    if (m_rsp_id[5] || txn[4] || !mshr_ids[txn[3:0]].busy || mshr_ids[txn[3:0]].stage != 2 ||
        mshr_ids[txn[3:0]].last_sent >= cyc) begin
      fail_check($sformatf("CompAck for ID %0d that has not received its data or grant", m_rsp_id));
      return;
    end
    compack_log[mshr_ids[txn[3:0]].line].push_back(cyc);
    mshr_ids[txn[3:0]].busy = 0;
    compack_count++;
    pass_check();
  end else begin
    int s = snoop_by_id[m_rsp_id];
    if (s < 0 || snoops[s].responded) begin
      fail_check($sformatf("SnpResp for snoop ID %0d that is not outstanding", m_rsp_id));
      return;
    end
    snoops[s].responded = 1'b1;
    snoops[s].resp = cyc;
    snoops[s].state = m_rsp_state;
    snoops[s].has_data = m_rsp_data;
    if (trace) $display("[%0d] SnpResp line %h state %0d data %0d", cyc, snoops[s].line, m_rsp_state, m_rsp_data);
    check(m_rsp_state == `RBH_ST_I || m_rsp_state == `RBH_ST_S,
          $sformatf("SnpResp final state %0d", m_rsp_state));
    if (snoop_bound_check)
      check(cyc - snoops[s].sent <= 12, $sformatf("SnpResp for line %h after %0d cycles", snoops[s].line,
                                                  cyc - snoops[s].sent));
    if (cyc - snoops[s].sent > snoop_lat_max) snoop_lat_max = cyc - snoops[s].sent;
    if (!m_rsp_data) snoop_done(s);
  end
endfunction

function automatic void snoop_done(int s);
  logic [37:0] line = snoops[s].line;
  snoops[s].done = 1'b1;
  snoop_by_id[snoops[s].id] = -1;
  if (snoops[s].has_data) mem[line] = snoops[s].data;
  if (snoops[s].state == `RBH_ST_I) dir[line] = DIR_NONE;
  else if (dir_get(line) != DIR_NONE) dir[line] = DIR_SHARED;
endfunction

// Incoming DAT
function automatic void take_data();
  if (crd_dat <= 0) fail_check("DAT beat sent without a credit");
  crd_dat--;
  if (m_dat_src == `RBH_DATO_SRC_WB) begin
    int i = m_dat_id[2:0];
    if (m_dat_id[5:3] != 3'b010 || !wb_ids[i].busy || wb_ids[i].op == `RBH_REQ_EVICT ||
        wb_ids[i].beats > 1) begin
      fail_check($sformatf("WriteBack data for ID %0d that expects none", m_dat_id));
      return;
    end
    check(m_dat_beat == wb_ids[i].beats[0], $sformatf("WriteBack ID %0d beat %0d out of order", m_dat_id,
                                                      m_dat_beat));
    wb_ids[i].data[256*m_dat_beat+:256] = m_dat_data;
    wb_ids[i].beats++;
    if (wb_ids[i].beats == 2) begin
      wb_log.push_back('{wb_ids[i].op, wb_ids[i].line, wb_ids[i].data, 1'b0, cyc});
      if (trace) $display("[%0d] WB data line %h", cyc, wb_ids[i].line);
      wb_ids[i].complete = 1'b1;
      wb_ids[i].completed = cyc;
    end
  end else begin
    int s = snoop_by_id[m_dat_id];
    if (s < 0 || !snoops[s].responded || !snoops[s].has_data || snoops[s].beats > 1) begin
      fail_check($sformatf("snoop data for ID %0d that expects none", m_dat_id));
      return;
    end
    check(m_dat_beat == snoops[s].beats[0], $sformatf("snoop ID %0d beat %0d out of order", m_dat_id,
                                                      m_dat_beat));
    snoops[s].data[256*m_dat_beat+:256] = m_dat_data;
    snoops[s].beats++;
    if (snoops[s].beats == 2) begin
      snoops[s].last_beat = cyc;
      if (snoop_bound_check)
        check(cyc - snoops[s].sent <= 14, $sformatf("snoop data for line %h done after %0d cycles",
                                                    snoops[s].line, cyc - snoops[s].sent));
      snoop_done(s);
    end
  end
endfunction

// Take in finished WriteBacks and Evicts. Until then they count as in flight, so a snoop
// can overtake them, and one is never taken in while a snoop of its line is open.
// A bit of wb_ack_release lets one ID through while the others are held, and
// clears when that ID is taken in, so a later write-back with the ID is held.
function automatic void serve_writebacks();
  for (int i = 0; i < 8; i++) begin
    if (wb_ids[i].busy && wb_ids[i].complete && !wb_ids[i].answered && (!hold_wb_acks || wb_ack_release[i]) &&
        cyc >= wb_ids[i].completed + ack_lat && !line_snooped(wb_ids[i].line)) begin
      logic [37:0] line = wb_ids[i].line;
      bit owner = dir_get(line) == DIR_OWNER;
      wb_ids[i].answered = 1'b1;
      wb_ack_release[i] = 1'b0;
      if (wb_ids[i].op == `RBH_REQ_EVICT) begin
        if (dir_get(line) != DIR_NONE) dir[line] = DIR_NONE;
        rsp_queue.push_back('{`RBH_RSPI_EVICT_ACK, {2'b10, i[2:0]}, cyc + 1});
      end else begin
        if (owner) begin
          mem[line] = wb_ids[i].data;
          if (wb_ids[i].op == `RBH_REQ_WB_RELEASE) dir[line] = DIR_NONE;
        end
        rsp_queue.push_back('{`RBH_RSPI_WB_ACK, {2'b10, i[2:0]}, cyc + 1});
      end
      if (trace) $display("[%0d] WB line %h taken in, owner %0d", cyc, line, owner);
    end
  end
endfunction

// Answer reads whose time has come
function automatic void serve_reads();
  for (int i = 0; i < 16; i++) begin
    // Serve a line only after the snoops of an earlier transaction on it have been answered
    if (mshr_ids[i].busy && mshr_ids[i].stage == 0 && !mshr_ids[i].held && mshr_ids[i].ready_at <= cyc &&
        !line_snooped(mshr_ids[i].line)) begin
      logic [37:0] line = mshr_ids[i].line;
      logic [1:0] grant = `RBH_ST_E;
      logic [511:0] v = mem_get(line);
      if (mshr_ids[i].op == `RBH_REQ_READ_SHARED)
        grant = grant_shared.exists(line) ? `RBH_ST_S : rs_grant;
      mshr_ids[i].stage = 1;
      if (mshr_ids[i].op == `RBH_REQ_UPGRADE && dir_get(line) == DIR_SHARED) begin
        rsp_queue.push_back('{`RBH_RSPI_UPG_GRANT, i[4:0], cyc + 1});
        dir[line] = DIR_OWNER;
      end else begin
        dat_queue.push_back('{i[4:0], 1'b0, grant, v[255:0], cyc + 1});
        dat_queue.push_back('{i[4:0], 1'b1, grant, v[511:256], cyc + 1});
        dir[line] = grant == `RBH_ST_S ? DIR_SHARED : DIR_OWNER;
      end
    end
  end
endfunction

function automatic int free_snoop_id();
  for (int i = 0; i < 64; i++) if (snoop_by_id[i] < 0) return i;
  return -1;
endfunction

// Drive the next message of every outgoing channel
function automatic void home_drive();
  bit snp = 0;
  bit rsp = 0;
  bit dat = 0;
  if (snp_queue.size() != 0 && snp_queue[0].at <= cyc + 1 && have_snp > 0 && free_snoop_id() >= 0 &&
      (snp_queue[0].force_send ||
       (!line_in_grant_window(snp_queue[0].line) && !line_snooped(snp_queue[0].line) &&
        !line_wb_closing(snp_queue[0].line)))) begin
    snoop_req_t r = snp_queue.pop_front();
    int id = free_snoop_id();
    snoop_by_id[id] = r.seq;
    snoops[r.seq].id = id[5:0];
    snoops[r.seq].sent = cyc + 1;
    have_snp--;
    snp = 1;
    s_snp_op <= r.op;
    s_snp_addr <= r.line;
    s_snp_id <= id[5:0];
    if (trace) $display("[%0d] SNP op %0d line %h id %0d", cyc + 1, r.op, r.line, id);
  end
  if (rsp_queue.size() != 0 && rsp_queue[0].at <= cyc + 1 && have_rsp > 0) begin
    rsp_msg_t m = rsp_queue.pop_front();
    have_rsp--;
    rsp = 1;
    s_rsp_op <= m.op;
    s_rsp_txn <= m.txn;
    if (trace) $display("[%0d] RSP-in op %0d txn %0d", cyc + 1, m.op, m.txn);
    if (m.op == `RBH_RSPI_UPG_GRANT && !m.txn[4] && mshr_ids[m.txn[3:0]].busy) begin
      mshr_ids[m.txn[3:0]].stage = 2;
      mshr_ids[m.txn[3:0]].last_sent = cyc + 1;
    end else if (m.txn[4] && m.txn[3:0] < 8 && m.op != `RBH_RSPI_UPG_GRANT && wb_ids[m.txn[2:0]].answered) begin
      wb_ids[m.txn[2:0]].busy = 0;
      wb_ids[m.txn[2:0]].answered = 0;
    end
  end
  if (dat_queue.size() != 0 && dat_queue[0].at <= cyc + 1 && have_dat > 0) begin
    dat_msg_t m = dat_queue.pop_front();
    have_dat--;
    dat = 1;
    s_dat_txn <= m.txn;
    s_dat_beat <= m.beat;
    s_dat_state <= m.state;
    s_dat_data <= m.data;
    if (trace) $display("[%0d] DAT-in txn %0d beat %0d state %0d", cyc + 1, m.txn, m.beat, m.state);
    if (m.beat && !m.txn[4] && mshr_ids[m.txn[3:0]].busy) begin
      mshr_ids[m.txn[3:0]].stage = 2;
      mshr_ids[m.txn[3:0]].last_sent = cyc + 1;
    end
  end
  s_snp_valid <= snp;
  s_rsp_valid <= rsp;
  s_dat_valid <= dat;
  m_req_crd <= !starve_req && crd_req < lim_req;
  m_rsp_crd <= !starve_rsp && crd_rsp < lim_rsp;
  m_dat_crd <= !starve_dat && crd_dat < lim_dat;
endfunction

// Home model, one step per clock
always @(posedge clk) begin
  if (!rst_n) begin
    home_reset();
    reset_release = cyc + 1;
  end else begin
    if (m_req_valid) take_request();
    if (m_rsp_valid) take_response();
    if (m_dat_valid) take_data();
    if (m_req_crd) crd_req++;
    if (m_rsp_crd) crd_rsp++;
    if (m_dat_crd) crd_dat++;
    if (s_snp_crd) have_snp++;
    if (s_rsp_crd) have_rsp++;
    if (s_dat_crd) have_dat++;
    if (credit_grant_check) begin
      if (have_snp + snoops_open() > SNP_SLOTS)
        fail_check($sformatf("cache granted %0d snoop credits with %0d snoops open", have_snp, snoops_open()));
      if (have_rsp > RSP_SLOTS) fail_check($sformatf("cache granted %0d RSP credits", have_rsp));
      if (have_dat > DAT_SLOTS) fail_check($sformatf("cache granted %0d DAT credits", have_dat));
    end
    serve_reads();
    serve_writebacks();
    home_drive();
  end
end

// Quiet outputs during reset
always @(posedge clk) begin
  if (!rst_n) begin
    if (s_ld_ready != 0 || s_st_ready != 0 || s_cmd_ready != 0 || s_snp_crd || s_rsp_crd || s_dat_crd ||
        m_ldr_valid != 0 || m_str_valid != 0 || m_evt_commit != 0 || m_evt_abort != 0 || m_req_valid ||
        m_rsp_valid || m_dat_valid || m_irq)
      fail_check("an output is active during reset");
  end
end
