// Protocol-model counterexamples

// Commit a transaction whose first store pushed a clean copy that the home holds back
task automatic commit_with_held_copy(logic [37:0] x, output logic [511:0] committed);
  longint e;
  int n = commit_log[0].size();
  int t;
  fill_lines('{x}, 1);
  hold_wb_acks = 1;
  txn(0, `RBH_CMD_TBEGIN);
  t = store(0, ad(x, 3), rnd64(), 8'hff, 1);
  wait_core();
  wait_wb(`RBH_REQ_WB_KEEP, x);
  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, n, e);
  committed = arch_line(x);
endtask

// Release the held read of one line only
function automatic void release_line(logic [37:0] line, longint at);
  for (int i = 0; i < 16; i++) begin
    if (mshr_ids[i].busy && mshr_ids[i].line == line && mshr_ids[i].held) begin
      mshr_ids[i].held = 0;
      mshr_ids[i].ready_at = at;
    end
  end
endfunction

// Stale clean copy after a SnpShared, a new read and a silent drop
task automatic test_model_stale_clean_copy();
  logic [37:0] x = ln(900, 21);
  logic [511:0] committed;
  snoop_rec_t sr;
  abort_rec_t r;
  int s;
  int t;
  begin_test();
  commit_with_held_copy(x, committed);

  // Let another cache read the line, which stays shared here
  snoop_now(`RBH_SNP_SHARED, x, sr);
  check_snoop(sr, `RBH_ST_S, 1, committed, "committed line with a stale clean copy");

  // Read it in a new transaction and let a miss drop it silently
  overflow_one(x);
  check(count_req(`RBH_REQ_EVICT, x) == 0 && count_req(`RBH_REQ_WB_RELEASE, x) == 0 &&
        count_req(`RBH_REQ_WB_KEEP, x) == 1, "shared read-set line was not dropped silently");
  check(abort_log[0].size() == 0, "transaction aborted before the SnpInvalidate");

  // Upgrade the line in another cache and write it there
  expect_abort(0, `RBH_CAUSE_CONFLICT, x);
  s = snoop_send(`RBH_SNP_INVALIDATE, x);
  wait_snoop(s);
  check_snoop(snoops[s], `RBH_ST_I, 0, '0, "signature hit with a stale clean copy");
  wait_abort(0, 0, r);
  check(r.cycle - snoops[s].sent <= 6, "abort more than 6 cycles after the snoop");
  txn(0, `RBH_CMD_TACK);
  check(mem_get(x) == committed, "memory does not hold the committed data after the SnpInvalidate");
  remote_write({x, 3'd5}, rnd64());

  // Send the stale WriteBackKeep to a home that no longer lists the cache
  release_wb_acks();
  wait_quiet();
  check(mem_get(x) == arch_line(x), "stale clean copy overwrote memory");
  t = load(0, ad(x, 3));
  t = load(0, ad(x, 5));
  wait_quiet();
  flush_check();
  end_checks();
endtask

// Upgrade waiting behind a write-back of its line loses the shared copy
task automatic test_model_upgrade_lost_before_send();
  logic [37:0] x = ln(905, 22);
  logic [511:0] committed;
  snoop_rec_t sr;
  int reads;
  int ts;
  int t;
  begin_test();
  commit_with_held_copy(x, committed);
  snoop_now(`RBH_SNP_SHARED, x, sr);
  check_snoop(sr, `RBH_ST_S, 1, committed, "committed line with a stale clean copy");

  // Store to the shared line while the clean copy waits at the home
  reads = req_log.size();
  ts = store(0, ad(x, 6), 64'h0123_4567_89ab_cdef, 8'h3c);
  wait_accepted(ts);
  tick(20);
  check(count_req(`RBH_REQ_UPGRADE, x) == 0, "Upgrade sent while the WriteBackKeep of its line is open");
  check(!rsp_cycle.exists(ts), "store to a shared line performed without ownership");

  // Take the shared copy before the Upgrade leaves
  snoop_now(`RBH_SNP_INVALIDATE, x, sr);
  check_snoop(sr, `RBH_ST_I, 0, '0, "shared line with an Upgrade waiting");
  remote_write({x, 3'd1}, rnd64());
  remote_write({x, 3'd7}, rnd64());
  check(count_req(`RBH_REQ_UPGRADE, x) == 0, "Upgrade sent before the WriteBackAck");

  // Answer the Upgrade with data
  release_wb_acks();
  wait_done(ts);
  wait_quiet();
  check(count_after(`RBH_REQ_UPGRADE, x, reads) == 1 && count_after(`RBH_REQ_READ_UNIQUE, x, reads) == 0,
        $sformatf("after the lost copy %0d Upgrades and %0d ReadUniques were sent, expected one Upgrade",
                  count_after(`RBH_REQ_UPGRADE, x, reads), count_after(`RBH_REQ_READ_UNIQUE, x, reads)));

  // Check the unique line holds the new data and the store
  reads = req_log.size();
  check_hit_latency = 1'b1;
  t = load(0, ad(x, 1));
  t = load(0, ad(x, 6));
  t = load(0, ad(x, 7));
  wait_quiet();
  check_hit_latency = 1'b0;
  check(req_log.size() == reads, "line missed after the Upgrade was answered with data");
  snoop_now(`RBH_SNP_SHARED, x, sr);
  check_snoop(sr, `RBH_ST_S, 1, arch_line(x), "upgraded line");
  flush_check();
  end_checks();
endtask

// Younger store to the line of a replaying load
task automatic replayed_load_run(bit by_refill, int offset, int gap);
  logic [37:0] x = ln(910, 23);
  logic [37:0] y = ln(911, 24);
  longint at;
  int tl;
  int t;
  $display("[%0d] replayed-load run: %s, load %0d cycles after it, store bytes from %0d", cyc,
           by_refill ? "refill beats" : "older store", offset, gap + 1);
  begin_test();
  fill_lines('{x});
  if (by_refill) begin
    hold_reads = 1;
    t = load(0, ad(y, 0));
    wait_req(`RBH_REQ_READ_SHARED, y);
    at = cyc + 4;
    release_line(y, at);
    at = at + 2 + offset;
  end else begin
    at = cyc + 4;
    t = store(0, ad(x, 0), rnd64(), 8'h0f, 0, 0, at);
    at = at + offset;
  end
  tl = load(0, ad(x, 0), 8'hff, 0, 0, at);
  for (int k = 1; k <= 4; k++) t = store(0, ad(x, 0), rnd64(), 8'h01 << (k + gap), 0, 0, at + k);
  wait_quiet();

  // Check the port, which refill traffic may hold but a store of the hart never does
  if (!by_refill) check(acc_cycle[tl] == at, $sformatf("load accepted at %0d, presented at %0d", acc_cycle[tl], at));
endtask

task automatic test_model_store_passes_replayed_load();
  for (int offset = 0; offset <= 2; offset++) begin
    replayed_load_run(0, offset, 0);
    replayed_load_run(0, offset, 3);
  end
  for (int offset = -3; offset <= 10; offset++) replayed_load_run(1, offset, 0);
  flush_check();
  end_checks();
endtask

// Woken load sent back to its slot with a store parked behind it
task automatic woken_load_run(int delta);
  logic [37:0] x = ln(915, 25);
  logic [37:0] y = ln(916, 25);
  longint at;
  int tl;
  int ts;
  int t;
  $display("[%0d] woken-load run: second refill %0d cycles after the first", cyc, delta);
  begin_test();
  hold_reads = 1;
  at = cyc + 3;
  t = load(0, ad(y, 0), 8'hff, 0, 0, at);
  tl = load(0, ad(x, 0), 8'hff, 0, 0, at + 1);
  ts = store(0, ad(x, 0), rnd64(), 8'hff, 0, 0, at + 2);
  t = load(0, ad(x, 4), 8'hff, 0, 0, at + 3);
  wait_req(`RBH_REQ_READ_SHARED, y);
  wait_accepted(ts);
  tick(20);
  check(count_req(`RBH_REQ_READ_SHARED, x) + count_req(`RBH_REQ_READ_UNIQUE, x) == 1, "no single read for the parked line");
  at = cyc + 4;
  release_line(x, at);
  release_line(y, at + delta);
  wait_quiet();
  check(rsp_cycle.exists(tl) && rsp_cycle.exists(ts), "parked load or store not answered");
  t = load(0, ad(x, 0));
  wait_quiet();
endtask

task automatic test_model_woken_store_passes_load();
  for (int delta = -2; delta <= 6; delta++) woken_load_run(delta);
  flush_check();
  end_checks();
endtask

// Clean copy of an aborted transaction stays current across a later commit
task automatic test_model_clean_copy_after_abort();
  logic [37:0] x = ln(920, 26);
  logic [511:0] clean;
  snoop_rec_t sr;
  abort_rec_t r;
  longint e;
  int t;
  begin_test();
  fill_lines('{x}, 1);
  clean = arch_line(x);
  hold_wb_acks = 1;
  txn(0, `RBH_CMD_TBEGIN);
  t = store(0, ad(x, 2), rnd64(), 8'hff, 1);
  wait_core();
  wait_wb(`RBH_REQ_WB_KEEP, x);
  t = command(0, `RBH_CMD_TABORT, 8'h5a);
  wait_abort(0, 0, r);
  txn(0, `RBH_CMD_TACK);

  // Commit an empty transaction while the copy is held
  txn(0, `RBH_CMD_TBEGIN);
  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, 0, e);
  tick(4);

  snoop_now(`RBH_SNP_SHARED, x, sr);
  check_snoop(sr, `RBH_ST_I, 1, clean, "clean copy after an abort and a commit");
  release_wb_acks();
  wait_quiet();
  check(mem_get(x) == clean, "memory does not hold the data from before the aborted transaction");
  t = load(0, ad(x, 2));
  t = load(0, ad(x, 7));
  wait_quiet();
  flush_check();
  end_checks();
endtask
