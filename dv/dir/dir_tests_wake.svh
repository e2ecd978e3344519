// Abort of a woken transactional store

// A transactional store to absent line X waits in an MSHR. Its refill is
// released while plain partial stores to one bank keep the store pipe busy,
// so the woken store may wait for the pipe, and a TABORT is presented
// `offset` cycles after the refill.
task automatic woken_store_abort_run(int offset);
  logic [37:0] x = ln(3000 + offset, 60);
  logic [37:0] busy_lines[$];
  abort_rec_t r;
  longint at;
  int ts;
  int t;
  $display("[%0d] woken store abort run: TABORT %0d cycles after the refill", cyc, offset);
  begin_test();
  for (int i = 0; i < 16; i++) busy_lines.push_back(ln(3100 + i, 61 + i));
  fill_lines(busy_lines);

  // Park the transactional store on its miss
  hold_reads = 1;
  txn(0, `RBH_CMD_TBEGIN);
  ts = store(0, ad(x, 0), rnd64(), 8'hff, 1);
  wait_req(`RBH_REQ_READ_UNIQUE, x);

  // Release the refill inside a stream of partial stores to bank 0
  at = cyc + 10;
  for (int i = 0; i < 48; i++) t = store(0, ad(busy_lines[i % 16], 0), rnd64(), 8'h0f, 0, 0, at - 8 + i);
  t = command(0, `RBH_CMD_TABORT, 8'h5a, at + offset);
  until_cycle(at - 1);
  release_reads();
  wait_abort(0, 0, r);
  txn(0, `RBH_CMD_TACK);
  wait_done(ts);
  wait_quiet();
  check(dropped.exists(ts) || rsp_cycle[ts] < r.cycle,
        $sformatf("transactional store to line %h answered after the abort event", x));

  // Read X with plain loads and write it plainly
  for (int d = 0; d < 8; d++) t = load(0, ad(x, d));
  t = store(0, ad(x, 1), rnd64(), 8'hff);
  wait_quiet();
endtask

task automatic test_woken_store_abort();
  for (int offset = -2; offset <= 24; offset++) woken_store_abort_run(offset);
  flush_check();
  end_checks();
endtask
