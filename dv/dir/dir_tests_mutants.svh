// Stores held behind replaying loads

// Replay a load that finds no MSHR slot, with a younger store to its doubleword
task automatic held_store_run(int run);
  logic [37:0] x = ln(1400 + run, 40 + run);
  longint at;
  int t;
  $display("[%0d] held-store run %0d: refill %0d cycles after the store", cyc, run, 5 + run);
  begin_test();
  hold_reads = 1;

  // Take every slot of the line's MSHR with loads of other doublewords
  for (int d = 1; d <= 5; d++) t = load(0, ad(x, d));
  wait_req(`RBH_REQ_READ_SHARED, x);

  // Send the load and the younger store, then the refill
  at = cyc + 2;
  t = load(0, ad(x, 0), 8'hff, 0, 0, at);
  t = store(0, ad(x, 0), rnd64(), 8'hff, 0, 0, at + 1);
  until_cycle(at + 5 + run);
  release_line(x, cyc + 1);
  wait_quiet();

  // Read the doubleword back
  t = load(0, ad(x, 0));
  wait_quiet();
endtask

task automatic test_held_store_order();
  for (int run = 0; run < 12; run++) held_store_run(run);
  flush_check();
  end_checks();
endtask

// Load of a transactional store held while its line's clean copy is pushed
task automatic clean_copy_held_run(int gap);
  logic [37:0] x = ln(1420 + gap, 60 + gap);
  longint at;
  longint e;
  int t;
  $display("[%0d] clean-copy hold run: load %0d cycles after the held store", cyc, gap + 1);
  begin_test();
  fill_lines('{x}, 1);
  txn(0, `RBH_CMD_TBEGIN);

  // Push the clean copy with the first store and hold the second one behind it
  at = cyc + 2;
  t = store(0, ad(x, 0), rnd64(), 8'hff, 1, 0, at);
  t = store(0, ad(x, 1), rnd64(), 8'hff, 1, 0, at + 1);
  t = load(0, ad(x, 1), 8'hff, 1, 0, at + 2 + gap);
  t = load(0, ad(x, 1), 8'h0f, 1, 0, at + 3 + gap);
  wait_core();

  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, 0, e);
  wait_quiet();
endtask

task automatic test_clean_copy_held_load();
  for (int gap = 0; gap < 8; gap++) clean_copy_held_run(gap);
  flush_check();
  end_checks();
endtask

// Two replaying loads around a younger held store to their doubleword
task automatic held_load_pair_run(int store_gap, int load_gap, int delay);
  int run = (store_gap * 4 + load_gap) * 8 + delay;
  logic [37:0] x = ln(1460 + run, 84 + run % 40);
  longint at;
  int t;
  $display("[%0d] held load pair: store +%0d, second load +%0d, refill %0d cycles later", cyc, store_gap,
           load_gap, 6 + delay);
  begin_test();
  hold_reads = 1;

  // Take every slot of the line's MSHR with loads of other doublewords
  for (int d = 1; d <= 5; d++) t = load(0, ad(x, d));
  wait_req(`RBH_REQ_READ_SHARED, x);

  // Queue the first load, the younger store and a second load behind the store
  at = cyc + 2;
  t = load(0, ad(x, 0), 8'hff, 0, 0, at);
  t = store(0, ad(x, 0), rnd64(), 8'hff, 0, 0, at + store_gap);
  t = load(0, ad(x, 0), 8'hff, 0, 0, at + load_gap);
  until_cycle(at + 6 + delay);
  release_line(x, cyc + 1);
  wait_quiet();

  // Read the doubleword back
  t = load(0, ad(x, 0));
  wait_quiet();
endtask

task automatic test_held_load_pair_order();
  for (int store_gap = 1; store_gap <= 2; store_gap++)
    for (int load_gap = store_gap; load_gap <= 3; load_gap++)
      for (int delay = 0; delay < 6; delay++) held_load_pair_run(store_gap, load_gap, delay);
  flush_check();
  end_checks();
endtask
