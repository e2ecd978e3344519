// Store order, eviction and allocation cases of the MSHRs

// Two plain stores to doubleword 2 of absent line X are accepted before
// TBEGIN, the second behind the first on the same bytes. Two transactional
// stores follow, one to doubleword 3. All four wait in one MSHR, and the
// transaction is aborted `offset` cycles after the refill. The plain bytes
// must survive the abort.
task automatic plain_before_tx_run(int offset, int mode);
  logic [37:0] x = ln(3400 + offset * 4 + mode, 70 + mode);
  abort_rec_t r;
  longint start;
  int t;
  int aborts;
  $display("[%0d] plain stores before TBEGIN: mode %0d, TABORT %0d cycles after the refill", cyc,
           mode, offset);
  begin_test();
  hold_reads = 1;
  aborts = abort_log[0].size();

  // Queue the plain stores, TBEGIN and the transactional stores
  start = cyc + 4;
  t = store(0, ad(x, 2), rnd64(), 8'hff, 0, 0, start);
  t = store(0, ad(x, 2), rnd64(), mode == 0 ? 8'h0f : 8'hf0, 0, 0, start + 1);
  if (mode == 2) t = store(0, ad(x, 5), rnd64(), 8'h3c, 0, 0, start + 1);
  t = command(0, `RBH_CMD_TBEGIN, 0, start + 3);
  t = store(0, ad(x, 3), rnd64(), 8'hff, 1, 0, start + 5);
  t = store(0, ad(x, 2), rnd64(), 8'h94, 1, 0, start + 6);
  wait_req(`RBH_REQ_READ_UNIQUE, x);

  // Release the refill, then abort
  tick(20);
  release_reads();
  t = command(0, `RBH_CMD_TABORT, 8'h21, cyc + offset);
  wait_abort(0, aborts, r);
  txn(0, `RBH_CMD_TACK);
  wait_quiet();

  // Read X back plainly
  for (int d = 0; d < 8; d++) t = load(0, ad(x, d));
  wait_quiet();
endtask

task automatic test_plain_tx_store_order();
  for (int mode = 0; mode < 3; mode++) begin
    for (int offset = 0; offset <= 24; offset += 2) plain_before_tx_run(offset, mode);
  end
  flush_check();
  end_checks();
endtask

// Line X is read by a transaction and then chosen as a victim by plain
// misses to its set, while TABORT is accepted `offset` cycles after the
// first miss. A new transaction must not see X in its signature, so a
// SnpInvalidate of X aborts nothing.
task automatic evict_point_sweep_run(int offset, bit dirty);
  int set = 20 + offset + (dirty ? 50 : 0);
  logic [37:0] x = ln(3600 + offset, set);
  logic [37:0] y = ln(3700 + offset + (dirty ? 100 : 0), 127);
  logic [37:0] others[$];
  abort_rec_t r;
  snoop_rec_t s;
  longint start;
  longint e;
  int t;
  int aborts;
  int commits;
  $display("[%0d] eviction across an abort: %s X, TABORT %0d cycles after the first miss", cyc,
           dirty ? "dirty" : "clean", offset);
  begin_test();
  aborts = abort_log[0].size();
  commits = commit_log[0].size();

  // Fill the set with X first, then read X in a transaction
  others.push_back(x);
  for (int i = 0; i < 7; i++) others.push_back(ln(3800 + offset * 16 + i, set));
  fill_lines(others, dirty);
  txn(0, `RBH_CMD_TBEGIN);
  t = load(0, ad(x, 0), 8'hff, 1);
  wait_done(t);

  // Miss on eight new lines of the set and abort meanwhile
  start = cyc + 2;
  for (int i = 0; i < 8; i++) t = load(0, ad(ln(3900 + offset * 16 + i, set), 0), 8'hff, 0, 0, start + i);
  t = command(0, `RBH_CMD_TABORT, 8'h22, start + offset);
  wait_abort(0, aborts, r);
  txn(0, `RBH_CMD_TACK);
  wait_quiet();

  // Start a new transaction on another line and snoop X
  txn(0, `RBH_CMD_TBEGIN);
  t = store(0, ad(y, 0), rnd64(), 8'hff, 1);
  wait_done(t);
  snoop_now(`RBH_SNP_INVALIDATE, x, s);
  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, commits, e);
  check(abort_log[0].size() == aborts + 1,
        $sformatf("transaction after the abort aborted by a snoop of line %h", x));
  wait_quiet();
endtask

task automatic test_evict_point_sweep();
  for (int dirty = 0; dirty < 2; dirty++) begin
    for (int offset = 0; offset <= 24; offset++) evict_point_sweep_run(offset, dirty);
  end
  flush_check();
  end_checks();
endtask

// Twenty load misses to twenty sets are accepted on consecutive cycles, four
// more than there are MSHRs. The first sixteen reads must still leave on
// consecutive cycles.
task automatic test_misses_beyond_mshrs();
  logic [37:0] lines[$];
  longint req_at[$];
  longint gap = 0;
  longint start;
  int t;
  lim_req = 15;
  begin_test();
  read_lat = 60;
  while (crd_req < 15) tick();
  start = cyc + 3;
  for (int i = 0; i < 20; i++) begin
    lines.push_back(ln(4020 + i, i * 6 + 5));
    t = load(0, ad(lines[i], i % 8), 8'hff, 0, 0, start + i);
  end
  wait_quiet();

  // Collect the reads in order and find the widest gap among the first sixteen
  foreach (lines[i]) begin
    foreach (req_log[j]) begin
      if (req_log[j].line == lines[i] && req_log[j].op == `RBH_REQ_READ_SHARED)
        req_at.push_back(req_log[j].cycle);
    end
  end
  req_at.sort();
  check(req_at.size() == 20, $sformatf("%0d ReadShared requests for 20 misses", req_at.size()));
  for (int i = 1; i < 16 && i < req_at.size(); i++) begin
    if (req_at[i] - req_at[i - 1] > gap) gap = req_at[i] - req_at[i - 1];
  end
  $display("first read in cycle %0d, sixteenth in cycle %0d, last in cycle %0d", req_at[0],
           req_at[15], req_at[req_at.size() - 1]);
  measure("miss_request_spacing_beyond_mshrs", $sformatf("%0d", gap), "1", gap == 1);
  read_lat = 3;
  lim_req = 8;
  flush_check();
  end_checks();
endtask

`DIR_TEST(plain_tx_store_order)
`DIR_TEST(evict_point_sweep)
`DIR_TEST(misses_beyond_mshrs)
