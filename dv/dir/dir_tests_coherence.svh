// Same-cycle coherence cases

localparam int HIT_LOAD = 0;
localparam int HIT_STORE = 1;
localparam int HIT_SNOOP = 2;

function automatic int count_after(logic [2:0] op, logic [37:0] line, int from);
  int n = 0;
  for (int i = from; i < req_log.size(); i++) if (req_log[i].op == op && req_log[i].line == line) n++;
  return n;
endfunction

// Seven write-set lines leave the victim line as the only candidate of its set
task automatic evict_hit_run(int kind, int offset);
  string names[3] = '{"load", "store", "snoop"};
  logic [37:0] v = ln(500, 17);
  logic [37:0] m = ln(520, 17);
  logic [37:0] w[$];
  logic [511:0] current;
  snoop_rec_t sr;
  abort_rec_t r;
  longint at;
  int reqs;
  int tm;
  int th = 0;
  int s = 0;
  int t;
  $display("[%0d] eviction cancel run: %s hit at offset %0d", cyc, names[kind], offset);
  begin_test();
  for (int i = 0; i < 7; i++) w.push_back(ln(501 + i, 17));
  fill_lines('{v}, kind == HIT_SNOOP);
  fill_lines(w);
  current = arch_line(v);
  txn(0, `RBH_CMD_TBEGIN);
  foreach (w[i]) t = store(0, ad(w[i], 0), rnd64(), 8'hff, 1);
  wait_core();
  wait_quiet();
  reqs = req_log.size();

  // Miss on the set, then hit the victim
  at = cyc + 3;
  if (kind == HIT_STORE) abort_any_ok[0] = 1'b1;
  tm = load(0, ad(m, 0), 8'hff, 0, 0, at);
  case (kind)
    HIT_LOAD: th = load(0, ad(v, 2), 8'hff, 1, 0, at + offset);
    HIT_STORE: th = store(0, ad(v, 2), rnd64(), 8'hff, 1, 0, at + offset);
    default: s = snoop_send(`RBH_SNP_SHARED, v, at + offset);
  endcase
  wait_done(tm);
  if (kind == HIT_SNOOP) wait_snoop(s);
  else wait_done(th);
  wait_quiet();

  case (kind)
    HIT_LOAD: begin
      // The load keeps its R bit, or it missed and read the line again
      if (count_after(`RBH_REQ_EVICT, v, reqs) != 0)
        check(count_after(`RBH_REQ_READ_SHARED, v, reqs) != 0 && rsp_cycle[th] > acc_cycle[th] + 3,
              "victim left through Evict after a load hit it");
      expect_abort(0, `RBH_CAUSE_CONFLICT, v);
      snoop_now(`RBH_SNP_INVALIDATE, v, sr);
      check_snoop(sr, `RBH_ST_I, 0, '0, "read-set victim");
      wait_abort(0, 0, r);
      txn(0, `RBH_CMD_TACK);
    end
    HIT_STORE: begin
      if (abort_log[0].size() != 0) begin
        // The store kept its W bit, so the miss found a full write set
        r = abort_log[0][0];
        check(r.cause == `RBH_CAUSE_CAPACITY && r.line == m,
              $sformatf("abort cause %0d line %h, expected capacity on %h", r.cause, r.line, m));
        $display("[%0d] store hit kept its W bit, capacity abort", cyc);
        txn(0, `RBH_CMD_TACK);
      end else begin
        abort_any_ok[0] = 1'b0;
        t = load(0, ad(v, 2), 8'hff, 1);
        wait_done(t);
        expect_abort(0, `RBH_CAUSE_CONFLICT, v);
        snoop_now(`RBH_SNP_SHARED, v, sr);
        check_snoop(sr, `RBH_ST_I, 0, '0, "write-set victim");
        wait_abort(0, 0, r);
        $display("[%0d] store missed after the eviction", cyc);
        txn(0, `RBH_CMD_TACK);
      end
    end
    default: begin
      sr = snoops[s];
      if (sr.state == `RBH_ST_S) begin
        check_snoop(sr, `RBH_ST_S, 1, current, "dirty victim");
        check(count_after(`RBH_REQ_WB_RELEASE, v, reqs) == 0 && count_after(`RBH_REQ_EVICT, v, reqs) == 1,
              "victim kept shared by the snoop must leave through one Evict");
      end else begin
        check(sr.state == `RBH_ST_I && (!sr.has_data || sr.data == current),
              $sformatf("snoop of the leaving victim: state %0d data %0d", sr.state, sr.has_data));
        check(count_after(`RBH_REQ_WB_RELEASE, v, reqs) == 1 && count_after(`RBH_REQ_EVICT, v, reqs) == 0,
              "victim taken before the snoop must leave through one WriteBackRelease");
      end
      $display("[%0d] snoop answered state %0d data %0d", cyc, sr.state, sr.has_data);
      check(abort_log[0].size() == 0, "SnpShared to a line outside the sets aborted the transaction");
      expect_abort(0, `RBH_CAUSE_CONFLICT, w[0]);
      snoop_now(`RBH_SNP_SHARED, w[0], sr);
      check_snoop(sr, `RBH_ST_I, 0, '0, "write-set");
      wait_abort(0, 0, r);
      txn(0, `RBH_CMD_TACK);
    end
  endcase
  abort_any_ok[0] = 1'b0;
  t = load(0, ad(v, 2));
  t = load(0, ad(m, 0));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_eviction_cancel_on_hit();
  for (int kind = HIT_LOAD; kind <= HIT_SNOOP; kind++)
    for (int offset = (kind == HIT_SNOOP ? 0 : 1); offset <= 14; offset++) evict_hit_run(kind, offset);
endtask

// Snoop and store to one line accepted in one cycle
localparam int LINE_SHARED = 0;
localparam int LINE_CLEAN = 1;
localparam int LINE_DIRTY = 2;
localparam int LINE_WRITTEN = 3;

task automatic snoop_store_run(int kind, logic op);
  string names[4] = '{"shared", "unique clean", "unique dirty", "write-set"};
  logic [37:0] x = ln(540, 20 + 2 * kind + op);
  logic [511:0] prior;
  abort_rec_t r;
  longint at;
  int reqs;
  int s;
  int ts;
  int t;
  $display("[%0d] snoop and store run: %s line, snoop %0d", cyc, names[kind], op);
  begin_test();
  if (kind == LINE_SHARED) grant_shared[x] = 1'b1;
  fill_lines('{x}, kind == LINE_DIRTY);
  if (kind == LINE_WRITTEN) begin
    txn(0, `RBH_CMD_TBEGIN);
    t = store(0, ad(x, 0), rnd64(), 8'hff, 1);
    wait_core();
    expect_abort(0, `RBH_CAUSE_CONFLICT, x);
  end
  wait_quiet();
  prior = arch_line(x);
  reqs = req_log.size();

  // Present both for the same cycle
  at = cyc + 3;
  s = snoop_send(op, x, at);
  ts = store(0, ad(x, 5), rnd64(), 8'h3c, kind == LINE_WRITTEN, 0, at);
  wait_snoop(s);
  wait_done(ts);
  check(acc_cycle[ts] == snoops[s].sent, $sformatf("store accepted in %0d, snoop in %0d", acc_cycle[ts],
                                                   snoops[s].sent));

  // The snoop sees the line as it was before the store
  case (kind)
    LINE_SHARED, LINE_CLEAN: check_snoop(snoops[s], op ? `RBH_ST_I : `RBH_ST_S, 0, '0, names[kind]);
    LINE_DIRTY: check_snoop(snoops[s], op ? `RBH_ST_I : `RBH_ST_S, 1, prior, names[kind]);
    default: check_snoop(snoops[s], `RBH_ST_I, 0, '0, names[kind]);
  endcase
  if (kind == LINE_WRITTEN) begin
    wait_abort(0, 0, r);
    check(dropped.exists(ts), "transactional store of the aborted transaction was answered");
    txn(0, `RBH_CMD_TACK);
  end else if (op == `RBH_SNP_SHARED) begin
    check(count_after(`RBH_REQ_UPGRADE, x, reqs) == 1 && count_after(`RBH_REQ_READ_UNIQUE, x, reqs) == 0,
          "store after a SnpShared must upgrade the shared line");
  end else begin
    check(count_after(`RBH_REQ_UPGRADE, x, reqs) + count_after(`RBH_REQ_READ_UNIQUE, x, reqs) == 1,
          "store after a SnpInvalidate must miss");
  end
  wait_quiet();
  t = load(0, ad(x, 5));
  t = load(0, ad(x, 0));
  wait_quiet();
  grant_shared.delete();
  flush_check();
  end_checks();
endtask

task automatic test_snoop_store_same_cycle();
  for (int kind = LINE_SHARED; kind <= LINE_WRITTEN; kind++) begin
    snoop_store_run(kind, `RBH_SNP_SHARED);
    snoop_store_run(kind, `RBH_SNP_INVALIDATE);
  end
endtask

// SnpInvalidate around a transactional load of one line
task automatic snoop_load_run(int offset);
  logic [37:0] x = ln(560, 40 + offset + 4);
  abort_rec_t r;
  longint at;
  int reqs;
  int s;
  int tl;
  int t;
  $display("[%0d] snoop and load run: snoop at offset %0d", cyc, offset);
  begin_test();
  fill_lines('{x});
  txn(0, `RBH_CMD_TBEGIN);
  reqs = req_log.size();
  at = cyc + 6;
  abort_any_ok[0] = 1'b1;
  tl = load(0, ad(x, 1), 8'hff, 1, 0, at);
  s = snoop_send(`RBH_SNP_INVALIDATE, x, at + offset);
  wait_snoop(s);
  tick(12);
  check(acc_cycle[tl] == at, "load not accepted in its planned cycle");
  check_snoop(snoops[s], `RBH_ST_I, 0, '0, "valid line");

  // Before the load the snoop goes first, with and after the load the R bit counts
  if (abort_log[0].size() != 0) begin
    r = abort_log[0][0];
    check(offset >= 0, "snoop accepted before the load aborted the transaction");
    check(r.cause == `RBH_CAUSE_CONFLICT && r.line == x, "abort with the wrong cause or line");
    txn(0, `RBH_CMD_TACK);
  end else begin
    check(offset < 0 || (offset > 0 && offset < 3), $sformatf("snoop at offset %0d did not see the R bit", offset));
    wait_done(tl);
    check(rsp_cycle.exists(tl) && count_after(`RBH_REQ_READ_SHARED, x, reqs) == 1,
          "load ordered after the snoop did not read the line again");
    txn(0, `RBH_CMD_TCOMMIT);
    wait_quiet();
    check(commit_log[0].size() == 1, "transaction did not commit");
  end
  abort_any_ok[0] = 1'b0;
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_snoop_load_same_cycle();
  for (int offset = -2; offset <= 4; offset++) snoop_load_run(offset);
endtask

// Snoops around an explicit abort
localparam int AB_WRITTEN = 0;
localparam int AB_READ = 1;
localparam int AB_CLEAN_COPY = 2;

task automatic snoop_abort_run(int kind, int delta);
  string names[3] = '{"write-set", "read-set", "clean copy"};
  logic [37:0] x = ln(580 + kind, 50 + delta + 4);
  logic [511:0] clean;
  logic op = kind == AB_WRITTEN ? `RBH_SNP_SHARED : `RBH_SNP_INVALIDATE;
  abort_rec_t r;
  longint tabort;
  int s;
  int t;
  $display("[%0d] snoop and abort run: %s line, snoop %0d cycles after TABORT", cyc, names[kind], delta);
  begin_test();
  fill_lines('{x}, kind == AB_CLEAN_COPY);
  clean = arch_line(x);
  hold_wb_acks = kind == AB_CLEAN_COPY;
  txn(0, `RBH_CMD_TBEGIN);
  if (kind == AB_READ) t = load(0, ad(x, 2), 8'hff, 1);
  else t = store(0, ad(x, 2), rnd64(), 8'hf0, 1);
  wait_core();
  if (kind == AB_CLEAN_COPY) wait_wb(`RBH_REQ_WB_KEEP, x);
  tick(4);

  // The request that arrives first wins, the lower cause in a tie
  tabort = cyc + 8;
  if (delta + 2 <= 0) expect_abort(0, `RBH_CAUSE_CONFLICT, x);
  else expect_abort(0, `RBH_CAUSE_EXPLICIT, '0, 8'hc4);
  t = command(0, `RBH_CMD_TABORT, 8'hc4, tabort);
  s = snoop_send(op, x, tabort + delta);
  wait_snoop(s);
  wait_abort(0, 0, r);
  tick(10);
  check(acc_cycle[t] == tabort && snoops[s].sent == tabort + delta, "TABORT or snoop not accepted as planned");
  $display("[%0d] abort event %0d cycles after TABORT, snoop at E%0d", cyc, r.cycle - tabort,
           snoops[s].sent - r.cycle);
  check(abort_log[0].size() == 1, "second abort event");
  check_snoop(snoops[s], `RBH_ST_I, kind == AB_CLEAN_COPY, clean, names[kind]);
  txn(0, `RBH_CMD_TACK);
  release_wb_acks();
  t = load(0, ad(x, 2));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_snoop_abort_cycle();
  for (int kind = AB_WRITTEN; kind <= AB_CLEAN_COPY; kind++)
    for (int delta = -4; delta <= 4; delta++) snoop_abort_run(kind, delta);
endtask

// Snoop between the data or grant of a read and its CompAck
task automatic compack_window_run(bit upgrade, logic op);
  logic [37:0] x = ln(600 + upgrade, 60 + op);
  logic [31:0] data;
  longint sent;
  longint raised = -1;
  snoop_rec_t sr;
  bit err;
  int s;
  int t;
  $display("[%0d] snoop in the CompAck window: upgrade %0d, snoop %0d", cyc, upgrade, op);
  lim_rsp = 1;
  begin_test();
  apb_write(`RBH_REG_CTRL, ((32'h1 << NH) - 1) | 32'h100, err);
  if (upgrade) begin
    grant_shared[x] = 1'b1;
    fill_lines('{x});
  end

  // Keep CompAck back by spending the last RSP-out credit on a snoop
  lim_rsp = 0;
  tick(2);
  while (crd_rsp != 0) snoop_now(`RBH_SNP_SHARED, ln(610, 61), sr);
  if (upgrade) begin
    t = store(0, ad(x, 3), rnd64(), 8'hff);
    wait_req(`RBH_REQ_UPGRADE, x);
  end else begin
    t = load(0, ad(x, 3));
    wait_req(`RBH_REQ_READ_SHARED, x);
  end
  while (!line_in_grant_window(x) || dat_queue.size() != 0 || rsp_queue.size() != 0) tick();
  tick(6);
  check(m_irq == 0, "ERR set before the snoop");

  // The snoop is dropped with its credit returned
  credit_grant_check = 0;
  s = snoop_send(op, x, cyc + 2, 1);
  tick(3);
  sent = snoops[s].sent;
  while (cyc < sent + 10) begin
    if (m_irq && raised < 0) raised = cyc;
    tick();
  end
  check(raised >= 0 && raised - sent <= 5, $sformatf("ERR bit 2 seen %0d cycles after the snoop", raised - sent));
  apb_expect(`RBH_REG_ERR, 32'h4, 0, "ERR after a snoop awaiting CompAck");
  check(have_snp == SNP_SLOTS, "dropped snoop did not return its credit");
  check(!snoops[s].responded, "dropped snoop was answered");
  snoop_by_id[snoops[s].id] = -1;
  snoops[s].done = 1'b1;
  credit_grant_check = 1;

  // CompAck follows and nothing else changed
  lim_rsp = 8;
  wait_quiet();
  snoop_now(`RBH_SNP_SHARED, x, sr);
  if (upgrade) check_snoop(sr, `RBH_ST_S, 1, arch_line(x), "upgraded");
  else check_snoop(sr, `RBH_ST_S, 0, '0, "refilled");
  apb_write(`RBH_REG_ERR, 32'h4, err);
  apb_expect(`RBH_REG_ERR, 32'h0, 0, "ERR after clear");
  apb_write(`RBH_REG_CTRL, (32'h1 << NH) - 1, err);
  grant_shared.delete();
  t = load(0, ad(x, 3));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_proto_err_snoop_compack();
  errors_expected = 1'b1;
  compack_window_run(0, `RBH_SNP_SHARED);
  compack_window_run(0, `RBH_SNP_INVALIDATE);
  compack_window_run(1, `RBH_SNP_SHARED);
  compack_window_run(1, `RBH_SNP_INVALIDATE);
endtask

// Refill of a way whose line was snooped away with stores still buffered
task automatic smb_stale_run(int offset, bit plain_first);
  logic [37:0] x = ln(620, 70 + plain_first);
  logic [37:0] y = ln(640 + offset + 20 * plain_first, 70 + plain_first);
  logic [37:0] others[$];
  logic [511:0] clean;
  abort_rec_t r;
  longint at;
  int reqs;
  int s;
  int t;
  $display("[%0d] stale merge-buffer run: plain stores first %0d, refill miss %0d cycles after the snoop", cyc,
           plain_first, offset);
  begin_test();
  for (int i = 0; i < 7; i++) others.push_back(ln(621 + i, 70 + plain_first));
  fill_lines('{x});
  fill_lines(others);
  read_lat = 1;
  hold_wb_acks = plain_first;
  reqs = req_log.size();

  // Keep the banks busy with loads while stores queue up
  at = cyc + 4;
  for (int k = 0; k < 24; k++) begin
    bit tx = !plain_first || k >= 8;
    t = store(0, ad(x, k % 8), rnd64(), k % 3 == 0 ? 8'hff : 8'h5a, tx, 0, at + k + (tx && plain_first));
    t = load(0, ad(others[k % 7], (k + 1) % 8), 8'hff, 0, 0, at + k);
  end
  t = command(0, `RBH_CMD_TBEGIN, 0, plain_first ? at + 8 : at - 2);

  // The snoop takes the line, a miss refills its way
  expect_abort(0, `RBH_CAUSE_CONFLICT, x);
  s = snoop_send(`RBH_SNP_INVALIDATE, x, at + 25);
  t = load(0, ad(y, 0), 8'hff, 0, 0, at + 25 + offset);
  wait_abort(0, 0, r);
  wait_snoop(s);
  clean = arch_line(x);
  check_snoop(snoops[s], `RBH_ST_I, plain_first, clean, "written");
  wait_core();
  txn(0, `RBH_CMD_TACK);
  release_wb_acks();
  wait_quiet();
  read_lat = 3;

  // Every byte of the new line comes from memory
  for (int d = 0; d < 8; d++) t = load(0, ad(y, d));
  for (int d = 0; d < 8; d++) t = store(0, ad(y, d), rnd64(), 8'h81);
  for (int d = 0; d < 8; d++) t = load(0, ad(y, d));
  for (int d = 0; d < 8; d++) t = load(0, ad(x, d));
  wait_quiet();
  check(count_after(`RBH_REQ_READ_SHARED, y, reqs) + count_after(`RBH_REQ_READ_UNIQUE, y, reqs) >= 1,
        "new line was never read");
  flush_check();
  end_checks();
endtask

task automatic test_smb_stale_way();
  for (int plain_first = 0; plain_first < 2; plain_first++)
    for (int offset = -2; offset <= 6; offset++) smb_stale_run(offset, plain_first);
endtask
