// Write-back buffer order of one line

// Cycles in which the watched line enters the write-back buffer
// These are read from the buffer's ports only to report how close the two
// entries came. The checks themselves use the requests seen by the home.
logic [37:0] entry_line = '0;
bit          entry_watch = 1'b0;
longint      copy_entered = -1;
longint      eviction_entered = -1;

always @(posedge clk) begin
  if (entry_watch) begin
    if (dut.u_cache.u_wbuf.cc_alloc_valid && dut.u_cache.u_wbuf.cc_alloc_line == entry_line && copy_entered < 0)
      copy_entered = cyc;
    if (dut.u_cache.u_wbuf.wbe_valid && dut.u_cache.u_wbuf.wbe_ready && dut.u_cache.u_wbuf.wbe_line == entry_line &&
        eviction_entered < 0)
      eviction_entered = cyc;
  end
end

function automatic int open_writebacks();
  int n = 0;
  foreach (wb_ids[i]) if (wb_ids[i].busy) n++;
  return n;
endfunction

// Closest approach of the clean copy and the eviction over all runs
longint entry_gap_best = -1;
int     entry_runs_both = 0;

// Dirty line X is the only victim of its set while the eviction waits for a
// free write-back entry. The first transactional store to X pushes its clean
// copy, and the write-back acknowledgments that free the entries for the
// eviction are released `delay` cycles after the store is presented.
task automatic copy_eviction_run(int delay);
  int run = delay + 8;
  int base = 1800 + 40 * run;
  logic [37:0] x = ln(base, 50);
  logic [37:0] m = ln(base + 8, 50);
  logic [37:0] written[$];
  logic [37:0] others[$];
  logic [37:0] misses[$];
  logic [511:0] prior;
  abort_rec_t r;
  longint at;
  int reqs;
  int keep_at = -1;
  int evict_at = -1;
  int tm;
  int ts;
  int t;
  $display("[%0d] clean copy and eviction run: acknowledgments %0d cycles after the store", cyc, delay);
  begin_test();
  entry_watch = 1'b0;
  for (int i = 1; i <= 7; i++) written.push_back(ln(base + i, 50));
  for (int i = 0; i < 8; i++) others.push_back(ln(base + 10 + i, 51));
  for (int i = 0; i < 7; i++) misses.push_back(ln(base + 20 + i, 51));
  fill_lines(written);
  fill_lines('{x}, 1);
  fill_lines(others, 1);
  prior = arch_line(x);

  // Put the seven other lines of the set into the write set
  txn(0, `RBH_CMD_TBEGIN);
  foreach (written[i]) t = store(0, ad(written[i], 0), rnd64(), 8'hff, 1);
  wait_core();

  // Leave one write-back entry free with seven unacknowledged evictions
  hold_reads = 1;
  hold_wb_acks = 1;
  foreach (misses[i]) t = load(0, ad(misses[i], 0));
  for (int i = 0; i < 500 && open_writebacks() < 7; i++) tick();
  tick(10);
  check(open_writebacks() == 7, $sformatf("%0d write-backs open, expected 7", open_writebacks()));
  reqs = req_log.size();

  // Miss on the set so that X is chosen and its eviction waits
  entry_line = x;
  copy_entered = -1;
  eviction_entered = -1;
  entry_watch = 1'b1;
  abort_any_ok[0] = 1'b1;
  tm = load(0, ad(m, 0));
  tick(30);

  // Store to X and free the entries around it
  at = cyc + 10;
  ts = store(0, ad(x, 2), rnd64(), 8'hff, 1, 0, at);
  until_cycle(at + delay);
  release_wb_acks();
  until_cycle((delay > 0 ? at + delay : at) + 8);
  release_reads();
  wait_done(ts);
  wait_done(tm);
  wait_core();

  // End the transaction, by the capacity abort or explicitly
  if (abort_log[0].size() != 0) begin
    r = abort_log[0][0];
    check(r.cause == `RBH_CAUSE_CAPACITY && r.line == m,
          $sformatf("abort cause %0d line %h, expected capacity on %h", r.cause, r.line, m));
  end else begin
    txn(0, `RBH_CMD_TABORT, 8'h17);
    wait_abort(0, 0, r);
  end
  txn(0, `RBH_CMD_TACK);
  abort_any_ok[0] = 1'b0;
  wait_quiet();
  entry_watch = 1'b0;

  // A clean copy of X reaches the home ahead of any eviction of X
  for (int i = reqs; i < req_log.size(); i++) begin
    if (req_log[i].line != x) continue;
    if (req_log[i].op == `RBH_REQ_WB_KEEP && keep_at < 0) keep_at = i;
    if ((req_log[i].op == `RBH_REQ_WB_RELEASE || req_log[i].op == `RBH_REQ_EVICT) && evict_at < 0) evict_at = i;
  end
  $display("[%0d] line %h: clean copy %s, eviction %s, store accepted in %0d, buffer entries in %0d and %0d", cyc,
           x, keep_at >= 0 ? "sent" : "not sent", evict_at >= 0 ? "sent" : "not sent",
           acc_cycle.exists(ts) ? acc_cycle[ts] : -1, copy_entered, eviction_entered);
  if (keep_at >= 0 && evict_at >= 0)
    check(keep_at < evict_at, $sformatf("eviction of line %h reached the home before its clean copy", x));

  // Every write-back of X holds the data from before the transaction
  foreach (wb_log[i]) begin
    if (wb_log[i].line != x || wb_log[i].op == `RBH_REQ_EVICT) continue;
    check(wb_log[i].data == prior, $sformatf("write-back op %0d of line %h holds %h, expected %h", wb_log[i].op,
                                             x, wb_log[i].data, prior));
  end

  // Keep the closest approach of the eviction to the store's S2 cycle
  // A clean copy is pushed in S2, two cycles after the store is accepted.
  if (eviction_entered >= 0 && acc_cycle.exists(ts)) begin
    longint push = copy_entered >= 0 ? copy_entered : acc_cycle[ts] + 2;
    longint gap = eviction_entered > push ? eviction_entered - push : push - eviction_entered;
    if (copy_entered >= 0) entry_runs_both++;
    if (entry_gap_best < 0 || gap < entry_gap_best) entry_gap_best = gap;
  end

  // Read X back
  for (int d = 0; d < 8; d++) t = load(0, ad(x, d));
  wait_quiet();
endtask

// Clean copy of X, commit, then the eviction of X with the clean copy still
// unacknowledged. The two WriteBacks of X are then open at the home together.
task automatic copy_then_eviction_run();
  logic [37:0] x = ln(2800, 52);
  logic [37:0] m = ln(2808, 52);
  logic [37:0] written[$];
  logic [511:0] prior;
  logic [511:0] committed;
  longint e;
  int reqs;
  int keep_at = -1;
  int evict_at = -1;
  int t;
  $display("[%0d] clean copy and eviction run: eviction after the commit", cyc);
  begin_test();
  for (int i = 1; i <= 7; i++) written.push_back(ln(2800 + i, 52));
  fill_lines(written);
  fill_lines('{x}, 1);
  prior = arch_line(x);
  hold_wb_acks = 1;
  reqs = req_log.size();
  entry_line = x;
  copy_entered = -1;
  eviction_entered = -1;
  entry_watch = 1'b1;

  // Push the clean copy and commit
  txn(0, `RBH_CMD_TBEGIN);
  t = store(0, ad(x, 2), rnd64(), 8'hff, 1);
  wait_core();
  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, 0, e);
  committed = arch_line(x);

  // Leave X as the only victim of its set and miss on the set
  txn(0, `RBH_CMD_TBEGIN);
  foreach (written[i]) t = store(0, ad(written[i], 0), rnd64(), 8'hff, 1);
  wait_core();
  t = load(0, ad(m, 0));
  wait_done(t);
  wait_req(`RBH_REQ_WB_RELEASE, x);
  tick(10);
  release_wb_acks();
  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, 1, e);
  wait_quiet();
  entry_watch = 1'b0;

  // The clean copy reaches the home first, and each WriteBack holds its own data
  for (int i = reqs; i < req_log.size(); i++) begin
    if (req_log[i].line != x) continue;
    if (req_log[i].op == `RBH_REQ_WB_KEEP && keep_at < 0) keep_at = i;
    if (req_log[i].op == `RBH_REQ_WB_RELEASE && evict_at < 0) evict_at = i;
  end
  $display("[%0d] line %h: buffer entries in %0d and %0d", cyc, x, copy_entered, eviction_entered);
  check(keep_at >= 0 && evict_at >= 0 && keep_at < evict_at,
        $sformatf("line %h: WriteBackKeep request %0d and WriteBackRelease request %0d, expected both in that order",
                  x, keep_at, evict_at));
  foreach (wb_log[i]) begin
    if (wb_log[i].line != x) continue;
    if (wb_log[i].op == `RBH_REQ_WB_KEEP)
      check(wb_log[i].data == prior, $sformatf("clean copy of line %h holds %h, expected %h", x, wb_log[i].data, prior));
    else
      check(wb_log[i].data == committed, $sformatf("eviction of line %h holds %h, expected %h", x, wb_log[i].data,
                                                   committed));
  end

  // Read X back
  for (int d = 0; d < 8; d++) t = load(0, ad(x, d));
  wait_quiet();
endtask

task automatic test_clean_copy_eviction_order();
  for (int delay = -8; delay <= 10; delay++) copy_eviction_run(delay);
  copy_then_eviction_run();
  $display("[%0d] runs with both entries %0d, eviction closest to the store's S2 cycle by %0d cycles", cyc,
           entry_runs_both, entry_gap_best);
  flush_check();
  end_checks();
endtask
