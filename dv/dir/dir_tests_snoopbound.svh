// Snoop data bound after an abort and beside refill beats

longint snoop_bound_beat_max = 0;
int     snoop_bound_runs_late = 0;

// Snoop slot and data macro trace, enabled with +trace_snoop
bit trace_snoop = 1'b0;
initial trace_snoop = $test$plusargs("trace_snoop");

always @(posedge clk) begin
  if (trace_snoop && dut.rst_n && |dut.u_cache.u_snoop.busy_reg)
    $display("[%0d] SNP busy=%b lrw=%b cw=%b id=%b rdy=%b dv=%b db=%b lr=%b/%b cc=%b/%b ev=%b rf=%b/%b ways=%b smb rd=%b/%b wr=%b/%b aged=%b ld=%b/%b",
             cyc, dut.u_cache.u_snoop.busy_reg, dut.u_cache.u_snoop.lr_wait_reg,
             dut.u_cache.u_snoop.copy_wait_reg, dut.u_cache.u_snoop.copy_by_id_reg,
             dut.u_cache.u_snoop.ready_reg, dut.u_cache.snp_drain_valid, dut.u_cache.snp_drain_busy,
             dut.u_cache.snp_lr_req, dut.u_cache.snp_lr_gnt, dut.u_cache.cc_lr_req, dut.u_cache.cc_lr_gnt,
             dut.u_cache.ev_lr_gnt, dut.u_cache.rf_req, dut.u_cache.rf_gnt, dut.u_cache.snp_drain_ways,
             dut.u_cache.smb_rd_req, dut.u_cache.smb_rd_gnt, dut.u_cache.smb_wr_req, dut.u_cache.smb_wr_gnt,
             dut.u_cache.smb_aged, dut.u_cache.u_arrays.ld_bank_req, dut.u_cache.u_arrays.ld_bank_gnt);
end

// Take a line read of the home for each line and keep the data back
// Every line sits alone in its set, so its refill goes to way 0, the way of
// the snooped line. The reads are served in one burst by release_reads.
task automatic hold_refills(logic [37:0] misses[$]);
  int t;
  hold_reads = 1;
  foreach (misses[i]) t = load(0, ad(misses[i], 2));
  foreach (misses[i]) wait_req(`RBH_REQ_READ_SHARED, misses[i]);
endtask

// Record the last data beat of a snoop against the bound
function automatic void note_snoop_beat(int s, string what);
  longint beat = snoops[s].last_beat - snoops[s].sent;
  check(snoops[s].last_beat >= 0 && beat <= 14,
        $sformatf("%s: last snoop data beat of line %h %0d cycles after acceptance, bound 14", what,
                  snoops[s].line, beat));
  if (beat > snoop_bound_beat_max) snoop_bound_beat_max = beat;
  if (beat > 14) snoop_bound_runs_late++;
endfunction

// Snoop a line whose hart aborted while its clean copy was still queued
// Lines Y1 to Y3 and X are dirty and get a byte store each on bank 3 before
// the transaction, while loads of line E keep bank 3 busy. Transactional
// stores push the copies of Y1, Y2, Y3 and X in that order. A SnpInvalidate
// of Y1 aborts the hart, and the snoop of X comes `distance` cycles later,
// so from a distance of 2 it finds X already invalid. With `refills`, six
// held reads of way-0 lines are served as the snoop of X is accepted.
task automatic abort_copy_run(logic op, int distance, bit refills);
  logic [37:0] lines[$];
  logic [37:0] misses[$];
  logic [37:0] x;
  logic [37:0] e = ln(5100 + distance, 60);
  logic [511:0] clean;
  abort_rec_t r;
  longint start;
  int stores[$];
  int sy;
  int sx;
  int t;
  $display("[%0d] abort copy run: op %0d, snoop of X %0d cycles after the snoop of Y1, refills %0d", cyc, op,
           distance, refills);
  for (int i = 0; i < 4; i++) lines.push_back(ln(5110 + 8 * distance + 4 * refills + i, 61 + i));
  for (int i = 0; i < 6; i++) misses.push_back(ln(5200 + 8 * distance + i, 70 + i));
  x = lines[3];
  begin_test();
  fill_lines('{lines[0], lines[1], lines[2], lines[3], e}, 1);
  if (refills) hold_refills(misses);

  // Leave a partial entry of every line on bank 3 and keep loads on it
  start = cyc + 10;
  for (int i = 0; i < 4; i++) t = store(0, ad(lines[i], 3), rnd64(), 8'h01 << i, 0, 0, start + i);
  for (int i = 0; i < 60; i++) t = load(0, ad(e, 3), 8'hff, 0, 0, start + 1);

  // Push the four copies, X's last, then snoop Y1 and X
  t = command(0, `RBH_CMD_TBEGIN, 0, start + 5);
  for (int i = 0; i < 4; i++) stores.push_back(store(0, ad(lines[i], 5), rnd64(), 8'hff, 1, 0, start + 8 + i));
  abort_any_ok[0] = 1'b1;
  sy = snoop_send(`RBH_SNP_INVALIDATE, lines[0], start + 13);
  sx = snoop_send(op, x, start + 13 + distance);
  if (refills) begin
    until_cycle(start + 12 + distance);
    release_reads();
  end
  wait_snoop(sy);
  wait_snoop(sx);
  tick(12);

  // Check the abort and both answers
  check(abort_log[0].size() != 0, "the snoop of Y1 did not abort the transaction");
  if (abort_log[0].size() != 0) begin
    r = abort_log[0][0];
    check(r.cause == `RBH_CAUSE_CONFLICT && r.line == lines[0],
          $sformatf("abort cause %0d line %h, expected conflict on %h", r.cause, r.line, lines[0]));
  end
  $display("[%0d] snoop of Y1 accepted %0d, snoop of X accepted %0d, SnpResp +%0d, last beat +%0d, state %0d data %0d",
           cyc, snoops[sy].sent, snoops[sx].sent, snoops[sx].resp - snoops[sx].sent,
           snoops[sx].last_beat - snoops[sx].sent, snoops[sx].state, snoops[sx].has_data);
  clean = arch_line(x);
  check_snoop(snoops[sx], `RBH_ST_I, 1, clean, "clean copy after the abort");
  note_snoop_beat(sx, "snoop of X");

  // Return the lines
  abort_any_ok[0] = 1'b0;
  txn(0, `RBH_CMD_TACK);
  release_reads();
  wait_quiet();
  flush_check();
  touched.delete();
endtask

task automatic test_snoop_after_abort_copy();
  snoop_bound_beat_max = 0;
  snoop_bound_runs_late = 0;
  for (int refills = 0; refills < 2; refills++)
    for (int op = 0; op < 2; op++)
      for (int distance = 1; distance <= 6; distance++) abort_copy_run(op[0], distance, refills[0]);
  $display("[%0d] %0d of 24 runs past the data bound, last beat at most +%0d", cyc, snoop_bound_runs_late,
           snoop_bound_beat_max);
  measure("snoop_after_abort_copy_last_beat", $sformatf("%0d", snoop_bound_beat_max), "14",
          snoop_bound_beat_max <= 14);
  end_checks();
endtask

// Snoop a live write-set line while refill beats of other misses name its way
// Lines A, B, C and X are dirty and alone in their sets, so they sit in way
// 0, and a byte store each leaves four partial entries on bank 3 while loads
// of line E keep that bank busy. A transactional store pushes the clean copy
// of X, and the snoop of X comes one cycle later. Six held reads of lines
// alone in their sets, so refilled into way 0, are served `offset` cycles
// after the snoop is sent.
task automatic drain_refill_run(logic op, int offset);
  logic [37:0] lines[$];
  logic [37:0] misses[$];
  logic [37:0] x;
  logic [37:0] e = ln(5320 + offset, 81);
  logic [511:0] clean;
  abort_rec_t r;
  longint start;
  longint store_rsp;
  bit aborted;
  int st;
  int s;
  int t;
  $display("[%0d] drain refill run: op %0d, reads served %0d cycles after the snoop", cyc, op, offset);
  for (int i = 0; i < 4; i++) lines.push_back(ln(5300 + 4 * offset + i, 82 + i));
  for (int i = 0; i < 6; i++) misses.push_back(ln(5340 + 8 * offset + i, 90 + i));
  x = lines[3];
  begin_test();
  fill_lines('{lines[0], lines[1], lines[2], lines[3], e}, 1);
  hold_refills(misses);

  // Leave the partial entries on bank 3 and keep loads on it
  start = cyc + 10;
  for (int i = 0; i < 4; i++) t = store(0, ad(lines[i], 3), rnd64(), 8'h01 << i, 0, 0, start + i);
  for (int i = 0; i < 60; i++) t = load(0, ad(e, 3), 8'hff, 0, 0, start + 1);

  // Push the copy of X, then snoop X and serve the reads
  t = command(0, `RBH_CMD_TBEGIN, 0, start + 5);
  st = store(0, ad(x, 5), rnd64(), 8'hff, 1, 0, start + 8);
  abort_any_ok[0] = 1'b1;
  s = snoop_send(op, x, start + 9);
  until_cycle(start + 8 + offset);
  release_reads();
  wait_snoop(s);
  tick(12);

  // Check the answer against the order of the snoop and the store
  aborted = abort_log[0].size() != 0;
  store_rsp = rsp_cycle.exists(st) ? rsp_cycle[st] : -1;
  $display("[%0d] store to X accepted %0d, answered %0d, snoop accepted %0d, SnpResp +%0d, last beat +%0d, abort %0d",
           cyc, acc_cycle[st], store_rsp, snoops[s].sent, snoops[s].resp - snoops[s].sent,
           snoops[s].last_beat - snoops[s].sent, aborted);
  if (snoops[s].sent <= acc_cycle[st]) check(!aborted, "snoop accepted before the store to X aborted the transaction");
  if (store_rsp >= 0 && snoops[s].sent >= store_rsp)
    check(aborted, "snoop after the store response to X did not abort the transaction");
  clean = arch_line(x);
  if (aborted) begin
    r = abort_log[0][0];
    check(r.cause == `RBH_CAUSE_CONFLICT && r.line == x,
          $sformatf("abort cause %0d line %h, expected conflict on %h", r.cause, r.line, x));
    check_snoop(snoops[s], `RBH_ST_I, 1, clean, "clean copy beside refills");
  end else begin
    check_snoop(snoops[s], op == `RBH_SNP_SHARED ? `RBH_ST_S : `RBH_ST_I, 1, clean, "dirty line beside refills");
  end
  note_snoop_beat(s, "snoop of X");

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

task automatic test_snoop_drain_refill_way();
  snoop_bound_beat_max = 0;
  snoop_bound_runs_late = 0;
  for (int op = 0; op < 2; op++)
    for (int offset = 0; offset <= 5; offset++) drain_refill_run(op[0], offset);
  $display("[%0d] %0d of 12 runs past the data bound, last beat at most +%0d", cyc, snoop_bound_runs_late,
           snoop_bound_beat_max);
  measure("snoop_drain_refill_way_last_beat", $sformatf("%0d", snoop_bound_beat_max), "14",
          snoop_bound_beat_max <= 14);
  end_checks();
endtask

// Snoop a committed line whose clean copy is still queued
// Lines A, B, C and X are dirty and alone in their sets, so they sit in way
// 0, and a byte store each leaves a partial entry on doubleword 3 while
// loads of line E keep that bank busy. Transactional stores to doubleword 3
// of A, B, C and X push four copies, X's last, so X's held entry shares the
// doubleword of its older plain entry. The transaction commits, and the
// snoop of X is sent `delay` cycles after the commit event.
task automatic commit_copy_run(logic op, int delay);
  logic [37:0] lines[$];
  logic [37:0] x;
  logic [37:0] e = ln(5400 + delay, 100);
  logic [511:0] data;
  longint start;
  longint committed;
  int s;
  int t;
  $display("[%0d] commit copy run: op %0d, snoop %0d cycles after the commit event", cyc, op, delay);
  for (int i = 0; i < 4; i++) lines.push_back(ln(5410 + 4 * delay + i, 101 + i));
  x = lines[3];
  begin_test();
  fill_lines('{lines[0], lines[1], lines[2], lines[3], e}, 1);

  // Leave the partial entries on bank 3 and keep loads on it
  start = cyc + 10;
  for (int i = 0; i < 4; i++) t = store(0, ad(lines[i], 3), rnd64(), 8'h01 << i, 0, 0, start + i);
  for (int i = 0; i < 60; i++) t = load(0, ad(e, 3), 8'hff, 0, 0, start + 1);

  // Push the copies on the same doubleword, commit, then snoop X
  t = command(0, `RBH_CMD_TBEGIN, 0, start + 5);
  for (int i = 0; i < 4; i++) t = store(0, ad(lines[i], 3), rnd64(), 8'hf0, 1, 0, start + 8 + i);
  t = command(0, `RBH_CMD_TCOMMIT, 0, start + 12);
  wait_commit(0, 0, committed);
  if (delay > 0) tick(delay);
  s = snoop_send(op, x, cyc);
  wait_snoop(s);
  tick(12);

  // Check the committed data and the bound
  $display("[%0d] commit event %0d, snoop accepted %0d, SnpResp +%0d, last beat +%0d", cyc, committed,
           snoops[s].sent, snoops[s].resp - snoops[s].sent, snoops[s].last_beat - snoops[s].sent);
  check(abort_log[0].size() == 0, "the transaction aborted, but nothing conflicted");
  data = arch_line(x);
  check_snoop(snoops[s], op == `RBH_SNP_SHARED ? `RBH_ST_S : `RBH_ST_I, 1, data, "committed line");
  note_snoop_beat(s, "snoop of X");

  // Return the lines
  wait_quiet();
  flush_check();
  touched.delete();
endtask

task automatic test_snoop_commit_queued_copy();
  snoop_bound_beat_max = 0;
  snoop_bound_runs_late = 0;
  for (int op = 0; op < 2; op++)
    for (int delay = 0; delay <= 4; delay++) commit_copy_run(op[0], delay);
  $display("[%0d] %0d of 10 runs past the data bound, last beat at most +%0d", cyc, snoop_bound_runs_late,
           snoop_bound_beat_max);
  measure("snoop_commit_queued_copy_last_beat", $sformatf("%0d", snoop_bound_beat_max), "14",
          snoop_bound_beat_max <= 14);
  end_checks();
endtask

// Snoop four committed lines with queued copies back to back
// The setup is that of commit_copy_run, with all four lines snooped in four
// consecutive cycles, so the youngest snoop also waits for six data beats.
task automatic commit_copy_burst_run(logic op, int delay);
  logic [37:0] lines[$];
  logic [37:0] e = ln(5600 + delay, 110);
  logic [511:0] data;
  longint start;
  longint committed;
  int s[4];
  int t;
  $display("[%0d] commit copy burst: op %0d, snoops %0d cycles after the commit event", cyc, op,
           delay);
  for (int i = 0; i < 4; i++) lines.push_back(ln(5610 + 4 * delay + i, 111 + i));
  begin_test();
  fill_lines('{lines[0], lines[1], lines[2], lines[3], e}, 1);

  // Leave the partial entries on bank 3 and keep loads on it
  start = cyc + 10;
  for (int i = 0; i < 4; i++) t = store(0, ad(lines[i], 3), rnd64(), 8'h01 << i, 0, 0, start + i);
  for (int i = 0; i < 60; i++) t = load(0, ad(e, 3), 8'hff, 0, 0, start + 1);

  // Push the copies on the same doubleword, commit, then snoop every line
  t = command(0, `RBH_CMD_TBEGIN, 0, start + 5);
  for (int i = 0; i < 4; i++) t = store(0, ad(lines[i], 3), rnd64(), 8'hf0, 1, 0, start + 8 + i);
  t = command(0, `RBH_CMD_TCOMMIT, 0, start + 12);
  wait_commit(0, 0, committed);
  if (delay > 0) tick(delay);
  for (int i = 0; i < 4; i++) s[i] = snoop_send(op, lines[i], cyc);
  for (int i = 0; i < 4; i++) wait_snoop(s[i]);
  tick(12);

  // Check every answer against the bound
  for (int i = 0; i < 4; i++) begin
    $display("[%0d] line %0d accepted %0d, SnpResp +%0d, last beat +%0d", cyc, i, snoops[s[i]].sent,
             snoops[s[i]].resp - snoops[s[i]].sent, snoops[s[i]].last_beat - snoops[s[i]].sent);
    data = arch_line(lines[i]);
    check_snoop(snoops[s[i]], op == `RBH_SNP_SHARED ? `RBH_ST_S : `RBH_ST_I, 1, data,
                "committed line");
    note_snoop_beat(s[i], "burst snoop");
  end

  // Return the lines
  wait_quiet();
  flush_check();
  touched.delete();
endtask

task automatic test_snoop_commit_copy_burst();
  snoop_bound_beat_max = 0;
  snoop_bound_runs_late = 0;
  for (int op = 0; op < 2; op++)
    for (int delay = 0; delay <= 4; delay++) commit_copy_burst_run(op[0], delay);
  $display("[%0d] %0d of 40 snoops past the data bound, last beat at most +%0d", cyc,
           snoop_bound_runs_late, snoop_bound_beat_max);
  measure("snoop_commit_copy_burst_last_beat", $sformatf("%0d", snoop_bound_beat_max), "14",
          snoop_bound_beat_max <= 14);
  end_checks();
endtask

`DIR_TEST(snoop_after_abort_copy)
`DIR_TEST(snoop_commit_queued_copy)
`DIR_TEST(snoop_drain_refill_way)
`DIR_TEST(snoop_commit_copy_burst)
