// Yield of a read to a held write-back of its line

// Cycles in which a transactional store of the watched line waits in the
// store wake-up register while the write-back of that line is held
logic [37:0] yield_line = '0;
bit          yield_watch = 1'b0;
int          yield_wait_cycles = 0;
longint      yield_first_hold = -1;

always @(posedge clk) begin
  if (yield_watch && rst_n) begin
    if (dut.u_cache.wreq_valid && dut.u_cache.wreq_hold && dut.u_cache.wreq_line == yield_line) begin
      if (yield_first_hold < 0) yield_first_hold = cyc;
      if (dut.u_cache.u_mshr.u_wake.st_valid_reg && dut.u_cache.u_mshr.u_wake.st_line_reg == yield_line &&
          dut.u_cache.u_mshr.u_wake.st_acc_reg[`RBH_ACC_TX])
        yield_wait_cycles++;
    end
  end
end

function automatic int wbuf_used();
  int n = 0;
  for (int i = 0; i < 8; i++) if (dut.u_cache.u_wbuf.valid_reg[i]) n++;
  return n;
endfunction

// Line L misses with a plain store, and two transactional stores to other
// doublewords of L park on its ReadUnique. While the home grants no REQ
// credit, seven evictions fill the write-back buffer from its top entry down
// and stay unsent, so one entry is left. After the refill the first
// transactional store pushes the clean copy of L into that entry, and the
// second waits in the wake-up register for a write-back entry. The clean copy
// is the lowest-numbered entry, so once its data is read it is presented,
// held for the CompAck of L and keeps the evictions off the port. The REQ
// credits then return. The read of L must yield and send its CompAck.
task automatic yield_wake_store_run();
  logic [37:0] l = ln(5000, 70);
  logic [37:0] full[$];
  logic [37:0] burn[$];
  logic [37:0] misses[$];
  longint e;
  int first;
  int s2;
  int s3;
  int t;
  $display("[%0d] yield run: transactional store waiting for a write-back entry behind the held clean copy", cyc);
  begin_test();
  for (int s = 0; s < 7; s++) begin
    for (int w = 0; w < 8; w++) full.push_back(ln(5100 + 8 * s + w, 90 + s));
    misses.push_back(ln(5200 + s, 90 + s));
  end
  fill_lines(full, 1);

  // Miss on L, then use up the REQ credits on reads the home holds
  hold_reads = 1;
  starve_req = 1;
  tick(4);
  first = store(0, ad(l, 0), rnd64(), 8'hff);
  wait_req(`RBH_REQ_READ_UNIQUE, l);
  for (int n = 0; n < 16 && crd_req > 0; n++) begin
    burn.push_back(ln(5300 + n, 100 + n));
    t = load(0, ad(burn[n], 0));
    wait_req(`RBH_REQ_READ_SHARED, burn[n]);
    tick(2);
  end
  check(crd_req == 0, $sformatf("cache still holds %0d REQ credits", crd_req));
  $display("[%0d] REQ credits used up by %0d held reads", cyc, burn.size() + 1);

  // Park two transactional stores on the read of L
  txn(0, `RBH_CMD_TBEGIN);
  s2 = store(0, ad(l, 1), rnd64(), 8'hff, 1);
  s3 = store(0, ad(l, 2), rnd64(), 8'hff, 1);
  wait_accepted(s3);
  tick(4);

  // Fill the write-back buffer with unsent evictions
  foreach (misses[i]) t = load(0, ad(misses[i], 0));
  for (int i = 0; i < 500 && wbuf_used() < 7; i++) tick();
  tick(10);
  check(wbuf_used() == 7, $sformatf("%0d write-back entries in use, expected 7", wbuf_used()));

  // Refill L and wait for its clean copy to be held
  yield_line = l;
  yield_watch = 1'b1;
  yield_first_hold = -1;
  yield_wait_cycles = 0;
  release_reads();
  for (int i = 0; i < 500 && yield_first_hold < 0; i++) tick();
  check(yield_first_hold >= 0, $sformatf("no write-back of line %h held", l));
  tick(10);
  $display("[%0d] write-back of line %h held from cycle %0d, store waiting in the wake-up register %0d cycles",
           cyc, l, yield_first_hold, yield_wait_cycles);
  check(yield_wait_cycles > 0, $sformatf("no transactional store of line %h waited behind its held write-back", l));

  // Grant REQ credits again and let the stores finish
  starve_req = 0;
  wait_done(first, 3000);
  wait_done(s2, 3000);
  wait_done(s3, 3000);
  check(compack_log.exists(l), $sformatf("no CompAck of line %h", l));
  t = command(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, 0, e);
  wait_quiet();
  yield_watch = 1'b0;
  $display("[%0d] line %h: store waited %0d cycles in the wake-up register behind the held write-back", cyc, l,
           yield_wait_cycles);
  foreach (req_log[i])
    if (req_log[i].line == l) $display("  request op %0d of line %h at cycle %0d", req_log[i].op, l, req_log[i].cycle);
  foreach (compack_log[l][i]) $display("  CompAck of line %h at cycle %0d", l, compack_log[l][i]);

  // Read L back
  for (int d = 0; d < 8; d++) t = load(0, ad(l, d));
  wait_quiet();
  compack_log.delete();
endtask

task automatic test_yield_wake_store();
  yield_wake_store_run();
  flush_check();
  end_checks();
endtask

`DIR_TEST(yield_wake_store)
