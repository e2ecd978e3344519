// Tests from formal counterexamples

// Abort while transactional stores to an owned line are in the store pipe
task automatic abort_in_flight_run(int offset, int cause, bit dirty);
  logic [37:0] x = ln(700 + offset, 80 + 2 * cause + dirty);
  logic [37:0] y = ln(720 + offset, 80 + 2 * cause + dirty);
  abort_rec_t r;
  longint at;
  int s;
  int t;
  $display("[%0d] abort %0d cycles after the first transactional store: cause %0d, dirty line %0d", cyc,
           offset, cause, dirty);
  begin_test();
  fill_lines('{x}, dirty);
  fill_lines('{y});
  txn(0, `RBH_CMD_TBEGIN);
  t = load(0, ad(y, 0), 8'hff, 1);
  wait_core();

  // Present a store every cycle around the abort request
  at = cyc + 4;
  for (int k = 0; k < 6; k++) t = store(0, ad(x, k), rnd64(), 8'hff, 1, 0, at + k);
  if (cause == 0) begin
    t = command(0, `RBH_CMD_TABORT, 8'h5c, at + offset);
  end else if (cause == 1) begin
    expect_abort(0, `RBH_CAUSE_CONFLICT, y, 0, at + offset + 6);
    s = snoop_send(`RBH_SNP_INVALIDATE, y, at + offset);
  end else begin
    expect_abort(0, `RBH_CAUSE_INTERRUPT, '0, 0, at + offset + 6);
    until_cycle(at + offset);
    irq[0] = 1'b1;
    tick();
    irq[0] = 1'b0;
  end
  wait_abort(0, 0, r);
  wait_core();
  txn(0, `RBH_CMD_TACK);

  // Read the line back, then return it to the home
  for (int d = 0; d < 8; d++) t = load(0, ad(x, d));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_formal_abort_store_in_flight();
  for (int cause = 0; cause < 3; cause++)
    for (int dirty = 0; dirty < 2; dirty++)
      for (int offset = 0; offset <= 6; offset++) abort_in_flight_run(offset, cause, dirty);
endtask

`DIR_TEST(formal_abort_store_in_flight)
