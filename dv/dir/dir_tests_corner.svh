// Corner cases and design-review cases

// Snoop around the commit point: E-4 sees the transaction live, E-3 and later see it committed
task automatic test_snoop_commit_cycle();
  int offsets[5] = '{-4, -3, -1, -1, -4};
  logic ops[5] = '{`RBH_SNP_INVALIDATE, `RBH_SNP_INVALIDATE, `RBH_SNP_INVALIDATE, `RBH_SNP_SHARED, `RBH_SNP_SHARED};
  logic [37:0] lines[$];
  longint tcommit;
  longint e;
  int lat;
  int t;
  begin_test();
  for (int i = 0; i < 6; i++) lines.push_back(ln(70, 10 + i));
  fill_lines(lines);

  // Find the commit latency of this sequence
  txn(0, `RBH_CMD_TBEGIN);
  t = store(0, ad(lines[0], 0), rnd64(), 8'hff, 1);
  wait_core();
  tick(4);
  tcommit = cyc + 2;
  t = command(0, `RBH_CMD_TCOMMIT, 0, tcommit);
  wait_commit(0, 0, e);
  lat = int'(e - tcommit);
  $display("[%0d] commit event %0d cycles after TCOMMIT", cyc, lat);

  foreach (offsets[k]) begin
    logic [37:0] x = lines[k + 1];
    logic [511:0] prior = arch_line(x);
    int aborts = abort_log[0].size();
    int commits = commit_log[0].size();
    longint predicted;
    int s;
    txn(0, `RBH_CMD_TBEGIN);
    t = store(0, ad(x, 0), rnd64(), 8'hff, 1);
    wait_core();
    tick(4);
    tcommit = cyc + 8;
    predicted = tcommit + lat;
    if (offsets[k] <= -4) expect_abort(0, `RBH_CAUSE_CONFLICT, x);
    t = command(0, `RBH_CMD_TCOMMIT, 0, tcommit);
    s = snoop_send(ops[k], x, predicted + offsets[k]);
    wait_snoop(s);
    tick(10);
    $display("[%0d] snoop %0d at E%0d: state %0d data %0d", cyc, ops[k], offsets[k], snoops[s].state,
             snoops[s].has_data);
    if (commit_log[0].size() > commits) begin
      e = commit_log[0][commits];
      check(snoops[s].sent >= e - 3, $sformatf("snoop at %0d before E-3 (E %0d) did not cancel the commit",
                                               snoops[s].sent, e));
      check(e == predicted, $sformatf("commit at %0d, placed for %0d", e, predicted));
      if (ops[k] == `RBH_SNP_SHARED) check_snoop(snoops[s], `RBH_ST_S, 1, arch_line(x), "committed");
      else check_snoop(snoops[s], `RBH_ST_I, 1, arch_line(x), "committed");
    end else begin
      check(abort_log[0].size() > aborts, "neither commit nor abort");
      check(snoops[s].sent <= predicted - 4, "snoop at E-3 or later aborted the transaction");
      check_snoop(snoops[s], `RBH_ST_I, 0, prior, "live");
      txn(0, `RBH_CMD_TACK);
    end
  end
  flush_check();
  end_checks();
endtask

// Refill for a miss whose transaction has aborted
task automatic test_tx_refill_after_abort();
  logic [37:0] m = ln(80, 7);
  logic [37:0] n = ln(80, 8);
  snoop_rec_t sr;
  abort_rec_t r;
  int tl;
  int ts;
  int t;
  int reqs;
  begin_test();
  hold_reads = 1;
  txn(0, `RBH_CMD_TBEGIN);
  tl = load(0, ad(m, 0), 8'hff, 1);
  ts = store(0, ad(n, 0), rnd64(), 8'hff, 1);
  wait_req(`RBH_REQ_READ_SHARED, m);
  wait_req(`RBH_REQ_READ_UNIQUE, n);

  // Abort with both misses open, then let the data come
  t = command(0, `RBH_CMD_TABORT, 8'h11);
  wait_abort(0, 0, r);
  check(dropped.exists(tl) && dropped.exists(ts), "aborted misses were answered");
  txn(0, `RBH_CMD_TACK);
  tick(5);
  release_reads();
  wait_quiet();
  check(compack_count == 2, $sformatf("%0d CompAcks after two refills", compack_count));

  // Lines are installed and hit
  reqs = req_log.size();
  check_hit_latency = 1'b1;
  t = load(0, ad(m, 1));
  t = load(0, ad(n, 1));
  wait_quiet();
  check_hit_latency = 1'b0;
  check(req_log.size() == reqs, "installed lines missed again");

  // No read or write bit survived
  txn(0, `RBH_CMD_TBEGIN);
  snoop_now(`RBH_SNP_INVALIDATE, m, sr);
  check_snoop(sr, `RBH_ST_I, 0, '0, "refilled after abort");
  snoop_now(`RBH_SNP_INVALIDATE, n, sr);
  check_snoop(sr, `RBH_ST_I, 0, '0, "refilled after abort");
  tick(10);
  check(abort_log[0].size() == 1, "refilled line still tracked by the new transaction");
  txn(0, `RBH_CMD_TCOMMIT);
  wait_quiet();
  flush_check();
  end_checks();
endtask

// First transactional store to a dirty line, snoop while the clean copy is held
task automatic clean_copy_run(logic op, bit commit_first);
  logic [37:0] x = ln(90, commit_first ? 20 : 21);
  logic [511:0] clean;
  logic [511:0] done;
  snoop_rec_t sr;
  abort_rec_t r;
  longint e;
  int t;
  int s;
  $display("[%0d] clean copy run: snoop %0d, commit first %0d", cyc, op, commit_first);
  begin_test();
  fill_lines('{x}, 1);
  clean = arch_line(x);
  hold_wb_acks = 1;
  txn(0, `RBH_CMD_TBEGIN);
  t = store(0, ad(x, 1), rnd64(), 8'h3c, 1);
  wait_core();
  wait_wb(`RBH_REQ_WB_KEEP, x);
  check(wb_log[find_wb(`RBH_REQ_WB_KEEP, x)].data == clean, "clean copy differs from the line before TBEGIN");

  if (commit_first) begin
    txn(0, `RBH_CMD_TCOMMIT);
    wait_commit(0, 0, e);
    done = arch_line(x);
    snoop_now(op, x, sr);
    check_snoop(sr, op == `RBH_SNP_SHARED ? `RBH_ST_S : `RBH_ST_I, 1, done, "after commit");
    if (op == `RBH_SNP_SHARED) begin
      snoop_now(`RBH_SNP_INVALIDATE, x, sr);
      check_snoop(sr, `RBH_ST_I, 0, '0, "shared after commit");
    end
  end else begin
    expect_abort(0, `RBH_CAUSE_CONFLICT, x);
    s = snoop_send(op, x);
    wait_snoop(s);
    check_snoop(snoops[s], `RBH_ST_I, 1, clean, "held clean copy");
    wait_abort(0, 0, r);
    check(r.cycle - snoops[s].sent <= 6, "abort more than 6 cycles after the snoop");
    txn(0, `RBH_CMD_TACK);
  end
  release_wb_acks();
  wait_quiet();
  t = load(0, ad(x, 1));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_snoop_clean_copy_race();
  clean_copy_run(`RBH_SNP_SHARED, 0);
  clean_copy_run(`RBH_SNP_INVALIDATE, 0);
endtask

task automatic test_snoop_after_commit_stale_copy();
  clean_copy_run(`RBH_SNP_SHARED, 1);
  clean_copy_run(`RBH_SNP_INVALIDATE, 1);
endtask

// Every way of a set written while misses wait on that set
task automatic capacity_run(bit tx_primary);
  logic [37:0] w[$];
  logic [37:0] m = ln(120, 9);
  abort_rec_t r;
  int t1;
  int t2;
  int t;
  $display("[%0d] capacity run: transactional primary %0d", cyc, tx_primary);
  begin_test();
  for (int i = 0; i < 8; i++) w.push_back(ln(100 + i, 9));
  fill_lines(w);
  txn(0, `RBH_CMD_TBEGIN);
  foreach (w[i]) t = store(0, ad(w[i], 0), rnd64(), 8'hff, 1);
  wait_core();
  expect_abort(0, `RBH_CAUSE_CAPACITY, m);
  t1 = load(0, ad(m, 0), 8'hff, tx_primary, 0, cyc + 2);
  t2 = load(0, ad(m, 5), 8'hff, 0, 0, cyc + 3);
  wait_abort(0, 0, r);
  wait_done(t2);
  check(rsp_cycle.exists(t2), "waiting secondary miss did not complete");
  if (tx_primary) check(dropped.exists(t1), "transactional miss of the aborted hart answered");
  else wait_done(t1);
  txn(0, `RBH_CMD_TACK);
  foreach (w[i]) t = load(0, ad(w[i], 0));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_tx_capacity_abort();
  capacity_run(0);
  capacity_run(1);
endtask

// Silent read-set eviction, then SnpShared and SnpInvalidate to the absent line
task automatic test_snoop_signature_shared();
  logic [37:0] x = ln(130, 12);
  snoop_rec_t sr;
  abort_rec_t r;
  int s;
  int t;
  begin_test();
  txn(0, `RBH_CMD_TBEGIN);
  t = load(0, ad(x, 0), 8'hff, 1);
  wait_core();
  for (int i = 1; i < 16; i++) t = load(0, ad(ln(130 + i, 12), 0), 8'hff, 1);
  wait_core();
  wait_quiet();
  check(count_req(`RBH_REQ_EVICT, x) == 0 && count_req(`RBH_REQ_WB_KEEP, x) == 0,
        "clean read-set line was not dropped silently");

  snoop_now(`RBH_SNP_SHARED, x, sr);
  check_snoop(sr, `RBH_ST_S, 0, '0, "signature");
  tick(8);
  check(abort_log[0].size() == 0, "SnpShared aborted the transaction");

  expect_abort(0, `RBH_CAUSE_CONFLICT, x);
  s = snoop_send(`RBH_SNP_INVALIDATE, x);
  wait_snoop(s);
  check_snoop(snoops[s], `RBH_ST_I, 0, '0, "signature");
  wait_abort(0, 0, r);
  check(r.cycle - snoops[s].sent <= 6, "signature abort more than 6 cycles after the snoop");
  txn(0, `RBH_CMD_TACK);
  flush_check();
  end_checks();
endtask

// Two misses to one set in adjacent or equal cycles from both pipes
task automatic test_two_misses_one_set();
  int gaps[3] = '{1, -1, 0};
  snoop_rec_t sr;
  int t;
  begin_test();
  foreach (gaps[k]) begin
    logic [37:0] a = ln(140, 30 + k);
    logic [37:0] b = ln(141, 30 + k);
    longint at = cyc + 3;
    t = load(0, ad(a, 2), 8'hff, 0, 0, at);
    t = store(0, ad(b, 3), rnd64(), 8'hf0, 0, 0, at + gaps[k]);
    wait_quiet();
    check_hit_latency = 1'b1;
    t = load(0, ad(a, 2));
    t = load(0, ad(b, 3));
    t = load(0, ad(b, 0));
    wait_quiet();
    check_hit_latency = 1'b0;
    snoop_now(`RBH_SNP_SHARED, a, sr);
    check_snoop(sr, `RBH_ST_S, 0, '0, "clean neighbour");
    snoop_now(`RBH_SNP_SHARED, b, sr);
    check_snoop(sr, `RBH_ST_S, 1, arch_line(b), "dirty neighbour");
  end
  flush_check();
  end_checks();
endtask

// Store between two loads on a ReadShared granted S, Upgrade after the fill
task automatic dr5_run(bit lose_copy);
  logic [37:0] x = ln(150, lose_copy ? 40 : 41);
  snoop_rec_t sr;
  int l1;
  int st;
  int l2;
  int t;
  $display("[%0d] upgrade run: copy taken by a snoop %0d", cyc, lose_copy);
  begin_test();
  grant_shared[x] = 1'b1;
  hold_reads = 1;
  hold_upgrades = lose_copy;
  l1 = load(0, ad(x, 0));
  wait_req(`RBH_REQ_READ_SHARED, x);
  st = store(0, ad(x, 0), rnd64(), 8'h0f);
  wait_accepted(st);
  l2 = load(0, ad(x, 0));
  wait_accepted(l2);
  tick(4);
  release_reads();
  hold_reads = 0;
  wait_req(`RBH_REQ_UPGRADE, x);
  if (lose_copy) begin
    snoop_now(`RBH_SNP_INVALIDATE, x, sr);
    check_snoop(sr, `RBH_ST_I, 0, '0, "shared with upgrade pending");
    remote_write({x, 3'd5}, rnd64());
    release_reads();
  end
  wait_done(l2);
  wait_quiet();
  check(rsp_cycle[l1] < rsp_cycle[l2] && rsp_cycle[st] <= rsp_cycle[l2], "responses out of order");
  check(count_req(`RBH_REQ_READ_SHARED, x) == 1 && count_req(`RBH_REQ_UPGRADE, x) == 1,
        "expected exactly one ReadShared and one Upgrade");
  t = load(0, ad(x, 5));
  wait_quiet();
  grant_shared.delete();
  flush_check();
  end_checks();
endtask

task automatic test_upgrade_wake_order();
  dr5_run(0);
endtask

task automatic test_upgrade_lost_copy();
  dr5_run(1);
endtask

// Eight stores to one missing line
task automatic test_secondary_miss_overflow();
  logic [37:0] x = ln(160, 50);
  logic [37:0] y = ln(161, 50);
  int t;
  begin_test();
  hold_reads = 1;
  for (int d = 0; d < 8; d++) t = store(0, ad(x, d), rnd64(), rnd_be());
  for (int d = 0; d < 8; d++) t = store(0, ad(y, 2), rnd64(), 8'h01 << d);
  tick(40);
  release_reads();
  wait_quiet();
  for (int d = 0; d < 8; d++) t = load(0, ad(x, d));
  t = load(0, ad(y, 2));
  wait_quiet();
  flush_check();
  end_checks();
endtask

// More misses than MSHRs
task automatic test_all_mshrs_busy();
  int t;
  begin_test();
  hold_reads = 1;
  for (int i = 0; i < 24; i++) t = load(0, ad(ln(170 + i, 60 + i), i % 8));
  for (int i = 0; i < 6; i++) t = store(0, ad(ln(200 + i, 90 + i), 1), rnd64());
  tick(60);
  release_reads();
  wait_quiet();
  for (int i = 0; i < 6; i++) t = load(0, ad(ln(200 + i, 90 + i), 1));
  wait_quiet();
  flush_check();
  end_checks();
endtask

// Random traffic with small credits and snoops
bit stress_done = 0;

task automatic test_random_credit_starvation();
  logic [37:0] pool[$];
  int episodes = 120;
  int t;
  lim_req = 1;
  lim_rsp = 1;
  lim_dat = 2;
  snoop_bound_check = 0;
  begin_test();
  for (int h = 0; h < NH; h++) abort_any_ok[h] = 1'b1;
  for (int s = 0; s < 4; s++) for (int w = 0; w < 12; w++) pool.push_back(ln(300 + w, 70 + s));
  fork
    begin
      while (!stress_done) begin
        repeat ($urandom_range(30, 5)) @(posedge clk);
        if (snp_queue.size() < 2) void'(snoop_send(1'($urandom()), pool[$urandom_range(pool.size() - 1, 0)]));
        read_lat = $urandom_range(12, 1);
        case ($urandom_range(7, 0))
          0: starve_req = !starve_req;
          1: starve_rsp = !starve_rsp;
          2: starve_dat = !starve_dat;
          default: ;
        endcase
      end
    end
  join_none
  for (int ep = 0; ep < episodes; ep++) begin
    int h = $urandom_range(NH - 1, 0);
    bit tx = $urandom_range(2, 0) == 0;
    int ops = $urandom_range(12, 2);
    int aborts = abort_log[h].size();
    if (tx) txn(h, `RBH_CMD_TBEGIN);
    for (int i = 0; i < ops; i++) begin
      logic [37:0] line = pool[$urandom_range(pool.size() - 1, 0)];
      if ($urandom_range(1, 0)) t = load(h, ad(line, $urandom_range(7, 0)), rnd_be(), tx);
      else t = store(h, ad(line, $urandom_range(7, 0)), rnd64(), rnd_be(), tx);
    end
    wait_core(20000);
    if (tx) begin
      if (abort_log[h].size() == aborts) begin
        int commits = commit_log[h].size();
        if ($urandom_range(3, 0) == 0) t = command(h, `RBH_CMD_TABORT, 8'h42);
        else t = command(h, `RBH_CMD_TCOMMIT);
        while (commit_log[h].size() == commits && abort_log[h].size() == aborts) tick();
      end
      if (abort_log[h].size() != aborts) txn(h, `RBH_CMD_TACK);
    end
  end
  stress_done = 1;
  wait fork;
  starve_req = 0;
  starve_rsp = 0;
  starve_dat = 0;
  wait_quiet(20000);
  read_lat = 3;
  lim_req = 8;
  lim_rsp = 8;
  lim_dat = 8;
  snoop_bound_check = 1;
  $display("[%0d] stress done: %0d requests, %0d snoops", cyc, req_log.size(), snoop_seq);
  flush_check();
  end_checks();
endtask

// Commands and transactional accesses in every cycle from the abort to TACK
task automatic test_tx_aborted_state_drop();
  logic [37:0] a = ln(210, 3);
  logic [37:0] b = ln(211, 4);
  abort_rec_t r;
  longint from;
  longint e;
  int t;
  int n;
  begin_test();
  fill_lines('{a, b});
  txn(0, `RBH_CMD_TBEGIN);
  txn(0, `RBH_CMD_TBEGIN);
  t = store(0, ad(a, 0), rnd64(), 8'hff, 1);
  wait_core();

  // Abort, then keep the core busy until TACK
  from = cyc + 2;
  t = command(0, `RBH_CMD_TABORT, 8'h33, from);
  for (int k = 1; k <= 12; k++) begin
    logic [1:0] ops[3] = '{`RBH_CMD_TBEGIN, `RBH_CMD_TABORT, `RBH_CMD_TBEGIN};
    t = command(0, ops[k % 3], 8'h44, from + k);
    t = store(0, ad(b, k % 8), rnd64(), 8'hff, 1, 0, from + k);
    t = load(0, ad(a, k % 8), 8'hff, 1, 0, from + k);
  end
  t = command(0, `RBH_CMD_TCOMMIT, 0, from + 13);
  wait_abort(0, 0, r);
  check(r.cause == `RBH_CAUSE_EXPLICIT && r.code == 8'h33, "abort did not report the first TABORT");
  wait_accepted(t);
  while (!core_quiet()) tick();
  tick(3);
  check(abort_log[0].size() == 1, "commands after the abort raised another abort");
  check(commit_log[0].size() == 0, "commands after the abort committed");
  txn(0, `RBH_CMD_TACK);

  // Old data, then a fresh transaction at depth 1
  t = load(0, ad(a, 0));
  t = load(0, ad(b, 1));
  wait_quiet();
  txn(0, `RBH_CMD_TBEGIN);
  t = store(0, ad(a, 0), rnd64(), 8'hff, 1);
  wait_core();
  n = commit_log[0].size();
  from = cyc + 2;
  t = command(0, `RBH_CMD_TCOMMIT, 0, from);
  wait_commit(0, n, e);
  check(e - 1 - from <= 3, "retry did not commit at depth 1");
  t = load(0, ad(a, 0));
  wait_quiet();
  flush_check();
  end_checks();
endtask

// Plain store, then a transactional store to the same doubleword of a dirty line
task automatic sr1_run(bit commit);
  logic [37:0] x = ln(220, commit ? 5 : 6);
  logic [511:0] clean;
  abort_rec_t r;
  longint at;
  longint e;
  int t;
  $display("[%0d] plain-then-transactional run: commit %0d", cyc, commit);
  begin_test();
  fill_lines('{x}, 1);
  hold_wb_acks = 1;
  at = cyc + 3;
  t = store(0, ad(x, 0), 64'h1111_2222_3333_4444, 8'h0f, 0, 0, at);
  t = command(0, `RBH_CMD_TBEGIN, 0, at);
  t = store(0, ad(x, 0), 64'haaaa_bbbb_cccc_dddd, 8'h3c, 1, 0, at + 1);
  until_cycle(at + 1);
  clean = arch_line(x);
  wait_core();
  wait_wb(`RBH_REQ_WB_KEEP, x);
  check(wb_log[find_wb(`RBH_REQ_WB_KEEP, x)].data == clean,
        "clean copy must hold the plain store and none of the transactional bytes");
  if (commit) begin
    txn(0, `RBH_CMD_TCOMMIT);
    wait_commit(0, 0, e);
  end else begin
    t = command(0, `RBH_CMD_TABORT, 8'h01);
    wait_abort(0, 0, r);
    txn(0, `RBH_CMD_TACK);
  end
  release_wb_acks();
  t = load(0, ad(x, 0));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_tx_smb_plain_then_tx();
  sr1_run(0);
  sr1_run(1);
endtask

// SnpShared to an evicted dirty read-set line whose WriteBack waits for a credit
task automatic test_snoop_absent_wbuf_data();
  logic [37:0] x = ln(230, 33);
  snoop_rec_t sr;
  logic [511:0] current;
  longint e;
  int t;
  lim_req = 1;
  begin_test();
  fill_lines('{x}, 1);
  current = arch_line(x);
  txn(0, `RBH_CMD_TBEGIN);
  t = load(0, ad(x, 4), 8'hff, 1);
  wait_core();

  // Starve REQ credits and evict the line with new misses
  starve_req = 1;
  for (int i = 1; i <= 8; i++) t = load(0, ad(ln(230 + i, 33), 0), 8'hff, 1);
  tick(30);
  snoop_now(`RBH_SNP_SHARED, x, sr);
  check_snoop(sr, `RBH_ST_S, 1, current, "evicted dirty read-set");
  check(abort_log[0].size() == 0, "SnpShared to a read-set line aborted");
  starve_req = 0;
  lim_req = 8;
  wait_core();
  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, 0, e);
  wait_quiet();
  flush_check();
  end_checks();
endtask

// Plain accesses held after TCOMMIT while the commit waits on a miss
task automatic sr5_run(bit abort);
  logic [37:0] m = ln(240, abort ? 44 : 45);
  logic [37:0] a = ln(241, 46);
  logic [37:0] c = ln(242, 47);
  abort_rec_t r;
  longint tcommit;
  longint e;
  int tc;
  int ts;
  int tl;
  int tx_load;
  int t;
  $display("[%0d] hold run: abort %0d", cyc, abort);
  begin_test();
  fill_lines('{a, c});
  hold_reads = 1;
  txn(0, `RBH_CMD_TBEGIN);
  tx_load = load(0, ad(c, 0), 8'hff, 1);
  t = store(0, ad(m, 0), rnd64(), 8'hff, 1);
  wait_req(`RBH_REQ_READ_UNIQUE, m);
  wait_done(tx_load);
  tick(2);
  tcommit = cyc + 2;
  tc = command(0, `RBH_CMD_TCOMMIT, 0, tcommit);
  ts = store(0, ad(a, 1), rnd64(), 8'hff, 0, 0, tcommit + 1);
  tl = load(0, ad(a, 2), 8'hff, 0, 0, tcommit + 1);
  tick(30);
  check(!acc_cycle.exists(ts) && !acc_cycle.exists(tl), "plain access accepted while the commit waits");
  if (abort) begin
    expect_abort(0, `RBH_CAUSE_CONFLICT, c);
    void'(snoop_send(`RBH_SNP_INVALIDATE, c));
    wait_abort(0, 0, r);
    tick(10);
    check(!acc_cycle.exists(ts) && !acc_cycle.exists(tl), "plain access accepted before TACK");
    t = command(0, `RBH_CMD_TACK);
    wait_accepted(ts);
    check(acc_cycle[ts] > acc_cycle[t] && acc_cycle[tl] > acc_cycle[t], "plain access accepted with TACK");
    release_reads();
  end else begin
    release_reads();
    wait_commit(0, 0, e);
    wait_accepted(ts);
    wait_accepted(tl);
    check(acc_cycle[ts] >= e && acc_cycle[tl] >= e, "plain access accepted before the commit event");
  end
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_tx_port_hold_commit();
  sr5_run(0);
endtask

task automatic test_tx_port_hold_abort();
  sr5_run(1);
endtask

// Ten stores to ten dirty lines with a slow home
task automatic test_tx_wbuf_reservation();
  logic [37:0] d[$];
  logic [511:0] clean[$];
  longint tcommit;
  longint e;
  int last;
  int t;
  int lat;
  begin_test();
  for (int i = 0; i < 10; i++) d.push_back(ln(250 + i, 20 + i));
  fill_lines(d, 1);
  foreach (d[i]) clean.push_back(arch_line(d[i]));
  ack_lat = 60;
  txn(0, `RBH_CMD_TBEGIN);
  foreach (d[i]) last = store(0, ad(d[i], 3), rnd64(), 8'hff, 1);
  wait_accepted(last, 2000);
  tcommit = cyc + 1;
  t = command(0, `RBH_CMD_TCOMMIT, 0, tcommit);
  wait_commit(0, 0, e);
  check(acc_cycle[t] > acc_cycle[last], "TCOMMIT accepted before the last store");
  lat = int'(e - 1 - acc_cycle[t]);
  measure("commit_latency_slow_home", $sformatf("%0d", lat), "3", lat <= 3);
  wait_quiet(5000);
  ack_lat = 2;
  foreach (d[i]) begin
    int k = find_wb(`RBH_REQ_WB_KEEP, d[i]);
    check(k >= 0 && wb_log[k].data == clean[i], $sformatf("clean copy of line %h missing or wrong", d[i]));
  end
  flush_check();
  end_checks();
endtask

// Two-hart: both harts store to one line in the same cycle
task automatic test_smt2_same_line_stores();
  logic [37:0] x = ln(260, 8);
  longint at;
  int t0;
  int t1;
  int first;
  int second;
  abort_rec_t r;
  longint e;
  begin_test();
  fill_lines('{x});

  // Plain stores are ordered and the second one wins
  at = cyc + 3;
  t0 = store(0, ad(x, 0), 64'h0000_0000_0000_00a0, 8'hff, 0, 0, at);
  t1 = store(1, ad(x, 0), 64'h0000_0000_0000_00b1, 8'hff, 0, 0, at);
  wait_quiet();
  check(acc_cycle[t0] == at && acc_cycle[t1] == at, "the two stores were not accepted in one cycle");
  t0 = load(0, ad(x, 0));
  wait_quiet();

  // Transactional stores: the later one aborts the earlier hart
  txn(0, `RBH_CMD_TBEGIN);
  txn(1, `RBH_CMD_TBEGIN);
  for (int h = 0; h < NH; h++) abort_any_ok[h] = 1;
  at = cyc + 3;
  t0 = store(0, ad(x, 1), rnd64(), 8'hff, 1, 0, at);
  t1 = store(1, ad(x, 1), rnd64(), 8'hff, 1, 0, at);
  wait_accepted(t0);
  wait_accepted(t1);
  check(acc_cycle[t0] == acc_cycle[t1], "the two transactional stores were not accepted in one cycle");
  // With no load accepted beside them, hart 0's store enters first
  first = acc_cycle[t0] <= acc_cycle[t1] ? 0 : 1;
  second = 1 - first;
  wait_abort(first, 0, r);
  check(r.cause == `RBH_CAUSE_CONFLICT && r.line == x, "earlier hart aborted with the wrong cause or line");
  txn(first, `RBH_CMD_TACK);
  wait_core();
  tick(20);
  check(abort_log[second].size() == 0, "the later store's hart aborted");
  if (abort_log[second].size() == 0) begin
    txn(second, `RBH_CMD_TCOMMIT);
    wait_commit(second, 0, e);
  end else txn(second, `RBH_CMD_TACK);
  t0 = load(0, ad(x, 1));
  t1 = load(1, ad(x, 1));
  wait_quiet();
  flush_check();
  end_checks();
endtask

// Two-hart: a transactional load and the other hart's store in one cycle
task automatic dr3_run(bit tx_store);
  logic [37:0] x = ln(270, tx_store ? 9 : 10);
  abort_rec_t r;
  longint at;
  longint e;
  int t;
  int tl;
  int ts;
  $display("[%0d] same-cycle load and store run: transactional store %0d", cyc, tx_store);
  begin_test();
  fill_lines('{x});

  // Give hart 1 the load turn, so that both requests are accepted in one cycle
  t = load(1, ad(x, 2));
  wait_core();
  txn(1, `RBH_CMD_TBEGIN);
  if (tx_store) txn(0, `RBH_CMD_TBEGIN);
  expect_abort(1, `RBH_CAUSE_CONFLICT, x);
  at = cyc + 3;
  tl = load(1, ad(x, 0), 8'hff, 1, 0, at);
  ts = store(0, ad(x, 1), rnd64(), 8'hff, tx_store, 0, at);
  wait_abort(1, 0, r);
  check(acc_cycle.exists(tl) && acc_cycle.exists(ts) && acc_cycle[tl] == acc_cycle[ts],
        "the load and the store were not accepted in one cycle");
  txn(1, `RBH_CMD_TACK);
  if (tx_store) begin
    wait_core();
    txn(0, `RBH_CMD_TCOMMIT);
    wait_commit(0, 0, e);
  end
  t = load(1, ad(x, 1));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_smt2_same_cycle_load_store();
  dr3_run(0);
  dr3_run(1);
endtask

// Two-hart: store hit on a line in the other hart's signature
task automatic test_smt2_signature_store_hit();
  logic [37:0] x = ln(280, 14);
  abort_rec_t r;
  int t;
  begin_test();
  txn(0, `RBH_CMD_TBEGIN);
  t = load(0, ad(x, 0), 8'hff, 1);
  wait_core();
  for (int i = 1; i < 16; i++) t = load(0, ad(ln(280 + i, 14), 0), 8'hff, 1);
  wait_core();
  wait_quiet();

  // Refill by the other hart, then its store
  t = load(1, ad(x, 2));
  wait_quiet();
  check(abort_log[0].size() == 0, "hart 0 aborted before the store");
  expect_abort(0, `RBH_CAUSE_CONFLICT, x);
  t = store(1, ad(x, 2), rnd64());
  wait_abort(0, 0, r);
  txn(0, `RBH_CMD_TACK);
  wait_quiet();
  flush_check();
  end_checks();
endtask
