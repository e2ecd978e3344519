// Snoop bound behind queued clean copies and read order at write-backs

longint queued_copy_beat_max = 0;
longint queued_copy_resp_max = 0;
int     queued_copy_runs_late = 0;

// Snoop a line whose clean copy waits behind the clean copies of other lines
// Lines A to D are dirty and one byte store each to doubleword 3 leaves four
// partial merge-buffer entries on one bank, while a load to doubleword 3 of
// line E enters in every cycle that the load port takes one. The last
// `copies` lines of A to D then get a transactional store each on consecutive
// cycles, and the snoop to D comes `distance` cycles after the last of them.
// Without `pressure` the byte stores and loads are left out.
task automatic queued_copy_run(logic op, int copies, int distance, bit pressure = 1);
  logic [37:0] lines[$];
  logic [37:0] d;
  logic [37:0] e = ln(4240, 14);
  logic [511:0] clean;
  abort_rec_t r;
  longint start;
  longint last_accept;
  longint sent;
  longint last_store_rsp;
  bit store_first;
  bit snoop_first;
  bit aborted;
  int stores[$];
  int s;
  int t;
  int tb;
  $display("[%0d] queued copy run: op %0d, %0d copies, snoop %0d cycles after the last store, bank pressure %0d", cyc,
           op, copies, distance, pressure);
  for (int i = 0; i < 4; i++) lines.push_back(ln(4200 + 4 * copies + i, 10 + i));
  d = lines[3];
  begin_test();
  fill_lines('{lines[0], lines[1], lines[2], lines[3], e}, 1);

  // Leave four partial entries on bank 3 and keep loads on it
  start = cyc + 10;
  if (pressure) begin
    for (int i = 0; i < 4; i++) t = store(0, ad(lines[i], 3), rnd64(), 8'h01 << i, 0, 0, start + i);
    for (int i = 0; i < 60; i++) t = load(0, ad(e, 3), 8'hff, 0, 0, start + 1);
  end

  // Begin, then store to the last lines on consecutive cycles
  tb = command(0, `RBH_CMD_TBEGIN, 0, start + 5);
  for (int i = 4 - copies; i < 4; i++)
    stores.push_back(store(0, ad(lines[i], 5), rnd64(), 8'hff, 1, 0, start + 8 + i - (4 - copies)));
  s = snoop_send(op, d, start + 8 + copies - 1 + distance);
  abort_any_ok[0] = 1'b1;
  wait_snoop(s);
  tick(12);

  // Work out the order of the snoop and the store to D
  sent = snoops[s].sent;
  last_accept = acc_cycle[stores[copies-1]];
  last_store_rsp = rsp_cycle.exists(stores[copies-1]) ? rsp_cycle[stores[copies-1]] : -1;
  for (int i = 1; i < copies; i++)
    if (acc_cycle[stores[i]] != acc_cycle[stores[i-1]] + 1)
      $display("  note: transactional stores accepted in %0d and %0d", acc_cycle[stores[i-1]], acc_cycle[stores[i]]);
  check(acc_cycle[tb] < acc_cycle[stores[0]], "TBEGIN not accepted before the first transactional store");
  aborted = abort_log[0].size() != 0;
  snoop_first = sent <= last_accept;
  store_first = last_store_rsp >= 0 && sent >= last_store_rsp;
  $display("[%0d] store to D accepted %0d, answered %0d, snoop accepted %0d (distance %0d), SnpResp +%0d, last beat +%0d, state %0d data %0d, abort %0d",
           cyc, last_accept, last_store_rsp, sent, sent - last_accept, snoops[s].resp - sent,
           snoops[s].last_beat - sent, snoops[s].state, snoops[s].has_data, aborted);

  // Check the answer against the order
  clean = arch_line(d);
  if (snoop_first) check(!aborted, "snoop accepted with the store to D aborted the transaction");
  if (store_first) check(aborted, "snoop after the store response to D did not abort the transaction");
  if (aborted) begin
    r = abort_log[0][0];
    check(r.cause == `RBH_CAUSE_CONFLICT && r.line == d,
          $sformatf("abort cause %0d line %h, expected conflict on %h", r.cause, r.line, d));
    check(r.cycle - sent <= 6, $sformatf("abort event %0d cycles after the snoop", r.cycle - sent));
    check_snoop(snoops[s], `RBH_ST_I, 1, clean, "clean copy");
  end else begin
    check_snoop(snoops[s], op == `RBH_SNP_SHARED ? `RBH_ST_S : `RBH_ST_I, 1, clean, "dirty line");
  end

  // Measure the snoop from acceptance
  check(snoops[s].last_beat >= 0 && snoops[s].last_beat - sent <= 14,
        $sformatf("last snoop data beat of line %h %0d cycles after acceptance, bound 14", d,
                  snoops[s].last_beat - sent));
  if (snoops[s].last_beat - sent > queued_copy_beat_max) queued_copy_beat_max = snoops[s].last_beat - sent;
  if (snoops[s].resp - sent > queued_copy_resp_max) queued_copy_resp_max = snoops[s].resp - sent;
  if (snoops[s].last_beat - sent > 14) queued_copy_runs_late++;

  // End the transaction and return the lines
  abort_any_ok[0] = 1'b0;
  if (!aborted) begin
    expect_abort(0, `RBH_CAUSE_EXPLICIT, '0, 8'h21);
    t = command(0, `RBH_CMD_TABORT, 8'h21);
    wait_abort(0, 0, r);
  end
  txn(0, `RBH_CMD_TACK);
  wait_quiet();
  flush_check();
  touched.delete();
endtask

task automatic test_snoop_queued_copies();
  queued_copy_beat_max = 0;
  queued_copy_resp_max = 0;
  queued_copy_runs_late = 0;
  for (int op = 0; op < 2; op++)
    for (int copies = 1; copies <= 4; copies++)
      for (int distance = 0; distance <= 4; distance++) queued_copy_run(op[0], copies, distance);

  // Repeat the closest snoop without the byte stores and loads
  for (int copies = 1; copies <= 4; copies++) queued_copy_run(`RBH_SNP_SHARED, copies, 1, 0);
  $display("[%0d] %0d of 44 runs past the data bound, SnpResp at most +%0d, last beat at most +%0d", cyc,
           queued_copy_runs_late, queued_copy_resp_max, queued_copy_beat_max);
  measure("snoop_queued_copy_last_beat", $sformatf("%0d", queued_copy_beat_max), "14", queued_copy_beat_max <= 14);
  end_checks();
endtask

`ifdef RBH_DIR_SMT2
// Snoop a line whose clean copy is the last of a full queue of both harts
// Lines A and B get transactional stores of hart 1 and lines C and D of hart
// 0, so the four copies fill the clean-copy queue with D's copy last. Every
// line, and the dirty line F, has a partial entry on bank 3, and A to C have
// partial entries on banks 0, 1, 2 and 4, while loads of line E enter bank 3
// in every cycle. A snoop of F, answered from the array after its drain,
// takes the other response slot one cycle before the snoop of D.
task automatic copy_worst_run(logic op, int distance);
  logic [37:0] lines[$];
  logic [37:0] d;
  logic [37:0] f = ln(4280 + distance, 20);
  logic [37:0] e = ln(4290 + distance, 21);
  logic [511:0] clean;
  logic [511:0] other;
  abort_rec_t r;
  longint start;
  longint sent;
  longint last_accept;
  longint last_store_rsp;
  bit aborted;
  int stores[$];
  int s;
  int sf;
  int t;
  $display("[%0d] worst-case copy run: op %0d, snoop %0d cycles after the last store", cyc, op, distance);
  for (int i = 0; i < 4; i++) lines.push_back(ln(4260 + 4 * distance + i, 22 + i));
  d = lines[3];
  begin_test();
  fill_lines('{lines[0], lines[1], lines[2], lines[3], e, f}, 1);

  // Leave partial entries on bank 3 and on four other banks, and load bank 3
  start = cyc + 10;
  for (int i = 0; i < 4; i++) t = store(0, ad(lines[i], 3), rnd64(), 8'h01 << i, 0, 0, start + i);
  t = store(0, ad(f, 3), rnd64(), 8'h10, 0, 0, start + 4);
  for (int i = 0; i < 4; i++) t = store(0, ad(lines[i % 3], i < 3 ? i : 4), rnd64(), 8'h02, 0, 0, start + 5 + i);
  for (int i = 0; i < 60; i++) t = load(0, ad(e, 3), 8'hff, 0, 0, start + 1);

  // Begin on both harts, then push the four copies, D's last
  t = command(1, `RBH_CMD_TBEGIN, 0, start + 8);
  t = command(0, `RBH_CMD_TBEGIN, 0, start + 8);
  stores.push_back(store(1, ad(lines[0], 5), rnd64(), 8'hff, 1, 0, start + 12));
  stores.push_back(store(1, ad(lines[1], 5), rnd64(), 8'hff, 1, 0, start + 13));
  stores.push_back(store(0, ad(lines[2], 5), rnd64(), 8'hff, 1, 0, start + 14));
  stores.push_back(store(0, ad(lines[3], 5), rnd64(), 8'hff, 1, 0, start + 15));
  sf = snoop_send(op, f, start + 15 + distance - 1);
  s = snoop_send(op, d, start + 15 + distance);
  abort_any_ok[0] = 1'b1;
  wait_snoop(sf);
  wait_snoop(s);
  tick(12);

  // Check both answers against the order of the snoop and the store to D
  sent = snoops[s].sent;
  last_accept = acc_cycle[stores[3]];
  last_store_rsp = rsp_cycle.exists(stores[3]) ? rsp_cycle[stores[3]] : -1;
  aborted = abort_log[0].size() != 0;
  $display("[%0d] store to D accepted %0d, answered %0d, snoop of F +%0d/+%0d, snoop of D accepted %0d, SnpResp +%0d, last beat +%0d, abort %0d",
           cyc, last_accept, last_store_rsp, snoops[sf].resp - snoops[sf].sent,
           snoops[sf].last_beat - snoops[sf].sent, sent, snoops[s].resp - sent, snoops[s].last_beat - sent, aborted);
  if (sent <= last_accept) check(!aborted, "snoop accepted with the store to D aborted the transaction");
  if (last_store_rsp >= 0 && sent >= last_store_rsp)
    check(aborted, "snoop after the store response to D did not abort the transaction");
  check(abort_log[1].size() == 0, "hart 1 aborted, but no snoop touched its lines");
  clean = arch_line(d);
  other = arch_line(f);
  if (aborted) check_snoop(snoops[s], `RBH_ST_I, 1, clean, "clean copy");
  else check_snoop(snoops[s], op == `RBH_SNP_SHARED ? `RBH_ST_S : `RBH_ST_I, 1, clean, "dirty line");
  check_snoop(snoops[sf], op == `RBH_SNP_SHARED ? `RBH_ST_S : `RBH_ST_I, 1, other, "other line");

  // Measure both snoops from acceptance
  for (int k = 0; k < 2; k++) begin
    int q = k == 0 ? sf : s;
    check(snoops[q].last_beat >= 0 && snoops[q].last_beat - snoops[q].sent <= 14,
          $sformatf("last snoop data beat of line %h %0d cycles after acceptance, bound 14", snoops[q].line,
                    snoops[q].last_beat - snoops[q].sent));
    if (snoops[q].last_beat - snoops[q].sent > queued_copy_beat_max)
      queued_copy_beat_max = snoops[q].last_beat - snoops[q].sent;
  end

  // End both transactions and return the lines
  abort_any_ok[0] = 1'b0;
  if (!aborted) begin
    expect_abort(0, `RBH_CAUSE_EXPLICIT, '0, 8'h21);
    t = command(0, `RBH_CMD_TABORT, 8'h21);
    wait_abort(0, 0, r);
  end
  txn(0, `RBH_CMD_TACK);
  expect_abort(1, `RBH_CAUSE_EXPLICIT, '0, 8'h22);
  t = command(1, `RBH_CMD_TABORT, 8'h22);
  wait_abort(1, 0, r);
  txn(1, `RBH_CMD_TACK);
  wait_quiet();
  flush_check();
  touched.delete();
endtask

task automatic test_snoop_copy_worst();
  queued_copy_beat_max = 0;
  for (int op = 0; op < 2; op++)
    for (int distance = 0; distance <= 4; distance++) copy_worst_run(op[0], distance);
  $display("[%0d] last snoop data beat at most +%0d", cyc, queued_copy_beat_max);
  measure("snoop_copy_worst_last_beat", $sformatf("%0d", queued_copy_beat_max), "14", queued_copy_beat_max <= 14);
  end_checks();
endtask
`endif

// Cycle in which the home sent the last refill beat of a line, or -1
function automatic longint refill_sent(logic [37:0] line);
  for (int i = 0; i < 16; i++)
    if (mshr_ids[i].busy && mshr_ids[i].line == line && mshr_ids[i].stage == 2) return mshr_ids[i].last_sent;
  return -1;
endfunction

// Refill a line while its CompAck has no RSP-out credit
// A plain store (kind 0) or a load (kind 1 granted E, kind 2 granted S)
// misses on absent line X, and a transactional store to X joins the miss. The
// home grants no RSP-out credit until `hold_cycles` cycles after the refill, and
// its ordering check fails a WriteBack or Evict of X that arrives while the read is open.
task automatic read_wb_order_run(int kind, int hold_cycles);
  logic [37:0] x = ln(4400 + 8 * kind + hold_cycles, 30 + kind);
  longint refill;
  longint e;
  int first;
  int ts;
  int t;
  $display("[%0d] read and write-back order run: kind %0d, RSP-out credits held %0d cycles after the refill", cyc,
           kind, hold_cycles);
  starve_rsp = 1;
  begin_test();
  hold_reads = 1;
  if (kind == 2) grant_shared[x] = 1'b1;

  // Miss on X, then join the miss with a transactional store
  if (kind == 0) first = store(0, ad(x, 0), rnd64(), 8'hff);
  else first = load(0, ad(x, 0));
  wait_req(kind == 0 ? `RBH_REQ_READ_UNIQUE : `RBH_REQ_READ_SHARED, x);
  txn(0, `RBH_CMD_TBEGIN);
  ts = store(0, ad(x, 1), rnd64(), 8'hff, 1);
  wait_accepted(ts);
  tick(4);

  // Refill X and hold the CompAck back
  release_reads();
  for (int i = 0; i < 200 && refill_sent(x) < 0; i++) tick();
  refill = refill_sent(x);
  check(refill >= 0, $sformatf("no refill of line %h", x));
  tick(hold_cycles);
  starve_rsp = 0;
  wait_done(first);
  wait_done(ts);

  // Commit and return the line
  t = command(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, 0, e);
  wait_quiet();
  check(compack_log.exists(x), $sformatf("no CompAck of line %h", x));
  foreach (req_log[i])
    if (req_log[i].line == x)
      $display("  request op %0d of line %h at refill %0d", req_log[i].op, x, req_log[i].cycle - refill);
  foreach (compack_log[x][i]) $display("  CompAck of line %h at refill %0d", x, compack_log[x][i] - refill);
  flush_check();
  touched.delete();
  grant_shared.delete();
  compack_log.delete();
endtask

task automatic test_read_wb_order();
  int holds[4] = '{0, 3, 12, 40};
  for (int kind = 0; kind < 3; kind++)
    foreach (holds[i]) read_wb_order_run(kind, holds[i]);
  end_checks();
endtask

`DIR_TEST(snoop_queued_copies)
`DIR_TEST(read_wb_order)
`ifdef RBH_DIR_SMT2
`DIR_TEST(snoop_copy_worst)
`endif
