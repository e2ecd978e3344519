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
