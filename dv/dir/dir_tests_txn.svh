// Commands, abort causes and what an abort leaves behind

// Events and STATUS after a command has settled
task automatic expect_outcome(string what, int commits, int aborts, logic [31:0] status);
  tick(8);
  check(commit_log[0].size() == commits && abort_log[0].size() == aborts,
        $sformatf("%s: %0d commits and %0d aborts, expected %0d and %0d", what, commit_log[0].size(),
                  abort_log[0].size(), commits, aborts));
  apb_expect(`RBH_REG_STATUS, status, 0, what);
endtask

task automatic nest(int levels);
  for (int i = 0; i < levels; i++) txn(0, `RBH_CMD_TBEGIN);
endtask

// A command held back while the commit waits for a miss
task automatic command_during_commit(logic [1:0] op, logic [37:0] m, inout int commits);
  longint e;
  int tc;
  int t;
  hold_reads = 1;
  txn(0, `RBH_CMD_TBEGIN);
  t = store(0, ad(m, 0), rnd64(), 8'hff, 1);
  wait_req(`RBH_REQ_READ_UNIQUE, m);
  txn(0, `RBH_CMD_TCOMMIT);
  tc = command(0, op);
  tick(20);
  check(!acc_cycle.exists(tc), $sformatf("command %0d accepted while the commit waits", op));
  release_reads();
  wait_commit(0, commits, e);
  commits++;
  wait_accepted(tc);
  check(acc_cycle[tc] >= e, $sformatf("command %0d accepted at %0d before the commit event at %0d", op,
                                      acc_cycle[tc], e));
  if (op == `RBH_CMD_TBEGIN) begin
    expect_outcome("TBEGIN after the commit", commits, abort_log[0].size(), 32'h1);
    txn(0, `RBH_CMD_TCOMMIT);
    commits++;
  end
  expect_outcome("command after the commit", commits, abort_log[0].size(), 32'h0);
  wait_quiet();
endtask

task automatic test_tx_command_matrix();
  logic [37:0] x = ln(700, 5);
  int commits = 0;
  int aborts = 0;
  bit err;
  int tl;
  int ts;
  int t;
  begin_test();
  fill_lines('{x});

  // Idle
  $display("[%0d] commands in idle", cyc);
  txn(0, `RBH_CMD_TCOMMIT);
  tl = load(0, ad(x, 0));
  wait_done(tl);
  check(rsp_cycle[tl] - acc_cycle[tl] == 3, "TCOMMIT in idle held the port");
  txn(0, `RBH_CMD_TABORT, 8'h10);
  txn(0, `RBH_CMD_TACK);
  expect_outcome("TCOMMIT, TABORT and TACK in idle", 0, 0, 32'h0);

  // Depth 1 and 2
  $display("[%0d] commands at depth 1 and 2", cyc);
  txn(0, `RBH_CMD_TBEGIN);
  expect_outcome("TBEGIN in idle", 0, 0, 32'h1);
  txn(0, `RBH_CMD_TACK);
  txn(0, `RBH_CMD_TBEGIN);
  txn(0, `RBH_CMD_TACK);
  txn(0, `RBH_CMD_TBEGIN);
  txn(0, `RBH_CMD_TCOMMIT);
  txn(0, `RBH_CMD_TCOMMIT);
  expect_outcome("inner TCOMMITs", 0, 0, 32'h1);
  txn(0, `RBH_CMD_TCOMMIT);
  commits++;
  expect_outcome("outermost TCOMMIT", commits, 0, 32'h0);
  txn(0, `RBH_CMD_TBEGIN);
  txn(0, `RBH_CMD_TABORT, 8'h21);
  aborts++;
  expect_outcome("TABORT at depth 1", commits, aborts, 32'h10);
  check(abort_log[0][aborts - 1].code == 8'h21, "TABORT code not reported");

  // Aborted
  $display("[%0d] commands while aborted", cyc);
  txn(0, `RBH_CMD_TBEGIN);
  txn(0, `RBH_CMD_TABORT, 8'h22);
  expect_outcome("TBEGIN and TABORT while aborted", commits, aborts, 32'h10);
  txn(0, `RBH_CMD_TCOMMIT);
  tl = load(0, ad(x, 1));
  ts = store(0, ad(x, 1), rnd64());
  tick(12);
  check(!acc_cycle.exists(tl) && !acc_cycle.exists(ts), "access accepted in the port hold before TACK");
  t = command(0, `RBH_CMD_TACK);
  wait_done(ts);
  wait_done(tl);
  check(acc_cycle[tl] > acc_cycle[t] && acc_cycle[ts] > acc_cycle[t], "access accepted with TACK");
  expect_outcome("TACK while aborted", commits, aborts, 32'h0);
  txn(0, `RBH_CMD_TBEGIN);
  txn(0, `RBH_CMD_TBEGIN);
  txn(0, `RBH_CMD_TABORT, 8'h23);
  aborts++;
  expect_outcome("TABORT at depth 2", commits, aborts, 32'h10);
  txn(0, `RBH_CMD_TACK);

  // Depth 15
  $display("[%0d] commands at depth 15", cyc);
  nest(15);
  txn(0, `RBH_CMD_TACK);
  txn(0, `RBH_CMD_TCOMMIT);
  expect_outcome("TACK and TCOMMIT at depth 15", commits, aborts, 32'h1);
  txn(0, `RBH_CMD_TBEGIN);
  txn(0, `RBH_CMD_TBEGIN);
  aborts++;
  expect_outcome("TBEGIN at depth 15", commits, aborts, 32'h10);
  check(abort_log[0][aborts - 1].cause == `RBH_CAUSE_NESTING, "nesting overflow not reported");
  txn(0, `RBH_CMD_TACK);
  nest(15);
  for (int i = 0; i < 14; i++) txn(0, `RBH_CMD_TCOMMIT);
  expect_outcome("fourteen TCOMMITs from depth 15", commits, aborts, 32'h1);
  txn(0, `RBH_CMD_TCOMMIT);
  commits++;
  expect_outcome("fifteenth TCOMMIT", commits, aborts, 32'h0);
  nest(15);
  txn(0, `RBH_CMD_TABORT, 8'h24);
  aborts++;
  expect_outcome("TABORT at depth 15", commits, aborts, 32'h10);
  txn(0, `RBH_CMD_TACK);

  // TM_EN clear
  apb_write(`RBH_REG_CTRL, 32'h0, err);
  txn(0, `RBH_CMD_TBEGIN);
  aborts++;
  expect_outcome("TBEGIN with TM_EN clear", commits, aborts, 32'h10);
  txn(0, `RBH_CMD_TACK);
  apb_write(`RBH_REG_CTRL, (32'h1 << NH) - 1, err);

  // During the commit
  $display("[%0d] commands during the commit", cyc);
  command_during_commit(`RBH_CMD_TBEGIN, ln(701, 6), commits);
  command_during_commit(`RBH_CMD_TCOMMIT, ln(702, 6), commits);
  command_during_commit(`RBH_CMD_TABORT, ln(703, 6), commits);
  command_during_commit(`RBH_CMD_TACK, ln(704, 6), commits);
  check(abort_log[0].size() == aborts, "command during the commit aborted");
  flush_check();
  end_checks();
endtask

// Two abort requests arriving in one cycle or one apart
localparam int SRC_SNOOP = 0;
localparam int SRC_IRQ = 1;
localparam int SRC_TABORT = 2;
localparam int SRC_NEST = 3;

task automatic priority_run(int first, int second, int gap);
  string names[4] = '{"snoop", "irq", "TABORT", "nesting"};
  int sources[2] = '{first, second};
  logic [2:0] causes[4] = '{`RBH_CAUSE_CONFLICT, `RBH_CAUSE_INTERRUPT, `RBH_CAUSE_EXPLICIT, `RBH_CAUSE_NESTING};
  logic [37:0] x = ln(720, 9);
  logic [2:0] cause;
  abort_rec_t r;
  longint arrive;
  longint irq_at = -1;
  int winner;
  int t;
  $display("[%0d] abort priority run: %s and %s %0d cycles later", cyc, names[first], names[second], gap);
  begin_test();
  fill_lines('{x});
  txn(0, `RBH_CMD_TBEGIN);
  t = load(0, ad(x, 0), 8'hff, 1);
  wait_core();
  if (first == SRC_NEST || second == SRC_NEST) nest(14);
  tick(4);

  // Each source arrives at its own offset from its port event
  arrive = cyc + 10;
  winner = gap > 0 ? first : (causes[first] < causes[second] ? first : second);
  cause = causes[winner];
  expect_abort(0, cause, winner == SRC_SNOOP ? x : '0, winner == SRC_TABORT ? 8'h5c : 8'h00);
  foreach (sources[i]) begin
    longint at = arrive + (i == 1 ? gap : 0);
    case (sources[i])
      SRC_SNOOP: void'(snoop_send(`RBH_SNP_INVALIDATE, x, at - 2));
      SRC_IRQ: irq_at = at;
      SRC_TABORT: t = command(0, `RBH_CMD_TABORT, 8'h5c, at);
      default: t = command(0, `RBH_CMD_TBEGIN, 0, at);
    endcase
  end
  if (irq_at >= 0) begin
    until_cycle(irq_at);
    irq[0] = 1'b1;
    tick();
    irq[0] = 1'b0;
  end
  wait_abort(0, 0, r);
  wait_quiet();
  check(abort_log[0].size() == 1, "second abort event");
  txn(0, `RBH_CMD_TACK);
  flush_check();
  end_checks();
endtask

task automatic test_tx_abort_priority();
  priority_run(SRC_SNOOP, SRC_TABORT, 0);
  priority_run(SRC_IRQ, SRC_TABORT, 0);
  priority_run(SRC_IRQ, SRC_NEST, 0);
  priority_run(SRC_SNOOP, SRC_IRQ, 0);
  priority_run(SRC_SNOOP, SRC_NEST, 0);
  priority_run(SRC_TABORT, SRC_IRQ, 1);
  priority_run(SRC_TABORT, SRC_SNOOP, 1);
  priority_run(SRC_NEST, SRC_IRQ, 1);
endtask

// Abort with transactional accesses everywhere and plain ones outstanding
task automatic test_tx_abort_discards_outstanding();
  logic [37:0] hits[$];
  logic [37:0] dirty[$];
  logic [37:0] plain[$];
  int written[logic [37:0]];
  snoop_rec_t sr;
  abort_rec_t r;
  longint tabort;
  int t;
  begin_test();
  for (int i = 0; i < 8; i++) hits.push_back(ln(740 + i, 10 + i));
  for (int i = 0; i < 4; i++) dirty.push_back(ln(750 + i, 20 + i));
  for (int i = 0; i < 6; i++) plain.push_back(ln(760 + i, 30 + i));
  fill_lines(hits);
  fill_lines(dirty, 1);
  fill_lines(plain);
  hold_reads = 1;
  hold_wb_acks = 1;

  // Plain misses take twelve MSHRs
  for (int i = 0; i < 12; i++) t = load(0, ad(ln(770 + i, 40 + i), i % 8));
  tick(30);

  // Clean copies, merge-buffer stores, parked misses and waiting misses
  txn(0, `RBH_CMD_TBEGIN);
  foreach (dirty[i]) written[dirty[i]] = store(0, ad(dirty[i], 2), rnd64(), 8'h0f, 1);
  for (int i = 0; i < 6; i++) t = load(0, ad(ln(790 + i, 50 + i), 1), 8'hff, 1);
  for (int i = 0; i < 3; i++) t = store(0, ad(ln(800 + i, 60 + i), 2), rnd64(), 8'hff, 1);
  t = store(0, ad(ln(810, 70), 3), rnd64(), 8'hff, 0);
  t = load(0, ad(ln(811, 71), 3), 8'hff, 0);
  tick(20);

  // Hits in the pipes around the TABORT
  tabort = cyc + 12;
  for (int k = 0; k < 16; k++) begin
    logic [37:0] h = hits[k % 8];
    t = store(0, ad(h, k % 8), rnd64(), rnd_be(), 1, 0, tabort - 10 + k);
    if (k < 8) written[h] = t;
    t = load(0, ad(h, (k + 3) % 8), 8'hff, 1, 0, tabort - 10 + k);
    t = load(0, ad(plain[k % 6], k % 8), 8'hff, 0, 0, tabort - 10 + k);
  end
  t = command(0, `RBH_CMD_TABORT, 8'h7e, tabort);
  wait_abort(0, 0, r);
  $display("[%0d] aborted with %0d loads and %0d stores outstanding", cyc, ld_busy_count[0], st_busy_count[0]);

  // Plain accesses still complete
  release_reads();
  release_wb_acks();
  wait_core();
  txn(0, `RBH_CMD_TACK);
  wait_quiet();

  // Lines written before the abort point are gone
  foreach (written[line]) begin
    if (rsp_cycle.exists(written[line]) && rsp_cycle[written[line]] < r.cycle - 1) begin
      snoop_now(`RBH_SNP_SHARED, line, sr);
      check(sr.state == `RBH_ST_I && (!sr.has_data || sr.data == arch_line(line)),
            $sformatf("former write-set line %h answered state %0d data %0d", line, sr.state, sr.has_data));
    end
  end
  foreach (hits[i]) for (int d = 0; d < 8; d++) t = load(0, ad(hits[i], d));
  foreach (dirty[i]) t = load(0, ad(dirty[i], 2));
  wait_quiet();
  flush_check();
  end_checks();
endtask

// A woken store finds its line invalidated by the abort of its own transaction
task automatic woken_own_run(int delay, inout int rerequested);
  logic [37:0] x = ln(820, 80 + delay);
  abort_rec_t r;
  bit tx_done;
  bit late = 0;
  int plain[$];
  bit rewrite = 0;
  int acks = compack_count;
  int reads;
  int first = -1;
  int ts;
  int t;
  $display("[%0d] woken own-abort run: TABORT %0d cycles after the last refill beat", cyc, delay);
  begin_test();
  hold_reads = 1;
  txn(0, `RBH_CMD_TBEGIN);
  ts = store(0, ad(x, 0), rnd64(), 8'hff, 1);
  wait_req(`RBH_REQ_READ_UNIQUE, x);
  plain.push_back(store(0, ad(x, 4), rnd64(), 8'hff));
  plain.push_back(load(0, ad(x, 6)));
  plain.push_back(store(0, ad(x, 5), rnd64(), 8'h0f));
  wait_accepted(plain[2]);
  tick(4);

  // Abort as the parked requests wake
  release_reads();
  while (!line_in_grant_window(x) || dat_queue.size() != 0) tick();
  t = command(0, `RBH_CMD_TABORT, 8'h31, cyc + delay);
  wait_abort(0, 0, r);
  wait_core();
  txn(0, `RBH_CMD_TACK);
  wait_quiet();

  // A request answered after the abort ran on a line read again
  tx_done = rsp_cycle.exists(ts) && rsp_cycle[ts] < r.cycle - 1;
  foreach (plain[i]) if (rsp_cycle[plain[i]] > r.cycle) late = 1;
  reads = 0;
  foreach (req_log[i]) begin
    if (req_log[i].line == x && req_log[i].op <= `RBH_REQ_UPGRADE) begin
      reads++;
      if (first < 0) first = req_log[i].txn;
      else check(req_log[i].txn == first, "line read again with another ID");
    end
  end
  check(compack_count - acks == reads, $sformatf("%0d CompAcks for %0d reads", compack_count - acks, reads));
  if (tx_done && late) check(reads == 2, "line invalidated by the abort was not read again");
  if (reads > 1) rerequested++;
  $display("[%0d] store performed %0d, late plain access %0d, %0d reads", cyc, tx_done, late, reads);

  // Stores performed into the write-set line have no defined outcome, so write them again
  foreach (plain[i]) if (rsp_cycle[plain[i]] < r.cycle) rewrite = 1;
  if (rewrite) begin
    t = store(0, ad(x, 4), rnd64(), 8'hff);
    t = store(0, ad(x, 5), rnd64(), 8'hff);
  end
  t = load(0, ad(x, 0));
  t = load(0, ad(x, 4));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_woken_line_own_abort();
  int rerequested = 0;
  for (int delay = 1; delay <= 12; delay++) woken_own_run(delay, rerequested);
  check(rerequested != 0, "no run reached a woken request on an invalidated line");
endtask

// Signature membership after the hash formula, for one inserted line
function automatic bit sig_member(logic [31:0] seed0, logic [31:0] seed1, logic [37:0] inserted,
                                  logic [37:0] probe);
  logic [11:0] bits[2] = '{sig_hash(0, seed0, inserted), sig_hash(1, seed1, inserted)};
  logic [11:0] p0 = sig_hash(0, seed0, probe);
  logic [11:0] p1 = sig_hash(1, seed1, probe);
  return (p0 == bits[0] || p0 == bits[1]) && (p1 == bits[0] || p1 == bits[1]);
endfunction

// A line with the hashes of base under seeds a and outside the signature of base under seeds b
function automatic logic [37:0] sig_alias(logic [37:0] base, logic [31:0] a0, logic [31:0] a1,
                                          logic [31:0] b0, logic [31:0] b1);
  logic [23:0] basis[$];
  logic [37:0] combo[$];
  logic [37:0] kernel[$];
  for (int i = 0; i < 38; i++) begin
    logic [37:0] unit = 38'h1 << i;
    logic [23:0] v = {sig_hash(0, a0, unit), sig_hash(1, a1, unit)};
    logic [37:0] c = unit;
    foreach (basis[j]) begin
      int pivot = 0;
      for (int b = 0; b < 24; b++) if (basis[j][b]) pivot = b;
      if (v[pivot]) begin
        v ^= basis[j];
        c ^= combo[j];
      end
    end
    if (v == 0) kernel.push_back(c);
    else begin
      basis.push_back(v);
      combo.push_back(c);
    end
  end
  foreach (kernel[i])
    for (int j = i; j < kernel.size(); j++) begin
      logic [37:0] probe = base ^ kernel[i] ^ (j == i ? 38'h0 : kernel[j]);
      if (probe != base && !sig_member(b0, b1, base, probe)) return probe;
    end
  return '0;
endfunction

// Start a transaction whose read set overflows exactly one line into the signature.
// Seven write-set lines force the read-set line out when another line misses.
task automatic overflow_one(logic [37:0] x);
  int t;
  txn(0, `RBH_CMD_TBEGIN);
  t = load(0, ad(x, 0), 8'hff, 1);
  for (int i = 1; i < 8; i++) t = store(0, ad(ln(860 + i, x[6:0]), 0), rnd64(), 8'hff, 1);
  wait_core();
  t = load(0, ad(ln(870, x[6:0]), 0), 8'hff, 1);
  wait_core();
  wait_quiet();
endtask

task automatic seed_round(string what, logic [37:0] x, logic [31:0] now0, logic [31:0] now1, logic [31:0] other0,
                          logic [31:0] other1, bit write_mid, logic [31:0] next0, logic [31:0] next1);
  logic [37:0] member = sig_alias(x, now0, now1, other0, other1);
  logic [37:0] stranger = sig_alias(x, other0, other1, now0, now1);
  snoop_rec_t sr;
  longint e;
  bit err;
  int n = commit_log[0].size();
  $display("[%0d] seed round %s: line %h, member %h, non-member %h", cyc, what, x, member, stranger);
  check(member != 0 && stranger != 0, "no alias line found for the seeds");
  check(sig_member(now0, now1, x, member) && !sig_member(now0, now1, x, stranger),
        "alias lines do not separate the two seed pairs");

  // Overflow one line, then change the seeds if asked
  overflow_one(x);
  check(count_req(`RBH_REQ_EVICT, x) == 0, "read-set line left through Evict");
  if (write_mid) begin
    apb_write(`RBH_REG_SEED0, next0, err);
    apb_write(`RBH_REG_SEED1, next1, err);
  end

  // The signature answers with the matrices of its inserts
  snoop_now(`RBH_SNP_SHARED, member, sr);
  check_snoop(sr, `RBH_ST_S, 0, '0, {what, " member"});
  snoop_now(`RBH_SNP_SHARED, stranger, sr);
  check_snoop(sr, `RBH_ST_I, 0, '0, {what, " non-member"});
  snoop_now(`RBH_SNP_SHARED, x, sr);
  check_snoop(sr, `RBH_ST_S, 0, '0, {what, " overflowed line"});
  tick(8);
  check(abort_log[0].size() == 0, "SnpShared aborted the transaction");
  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, n, e);
  wait_quiet();
endtask

task automatic test_apb_seed_change();
  logic [31:0] a0 = 32'h9e3779b9;
  logic [31:0] a1 = 32'h7f4a7c15;
  logic [31:0] b0 = 32'h0badf00d;
  logic [31:0] b1 = 32'h13572468;
  logic [31:0] c0 = 32'h5ee0c0de;
  logic [31:0] c1 = 32'hc0ffee11;
  logic [37:0] x;
  abort_rec_t r;
  snoop_rec_t sr;
  logic [37:0] member;
  bit err;
  begin_test();

  // Written during a transaction, the seeds wait for the next TBEGIN
  seed_round("written while active", ln(850, 90), a0, a1, b0, b1, 1, b0, b1);
  seed_round("after TBEGIN", ln(851, 91), b0, b1, a0, a1, 0, 0, 0);

  // Written between transactions
  apb_write(`RBH_REG_SEED0, c0, err);
  apb_write(`RBH_REG_SEED1, c1, err);
  seed_round("written while idle", ln(852, 92), c0, c1, b0, b1, 0, 0, 0);
  apb_expect(`RBH_REG_SEED0, c0, 0, "SEED0");
  apb_expect(`RBH_REG_SEED1, c1, 0, "SEED1");

  // A SnpInvalidate to a signature alias aborts
  x = ln(853, 93);
  member = sig_alias(x, c0, c1, a0, a1);
  overflow_one(x);
  expect_abort(0, `RBH_CAUSE_CONFLICT, member);
  snoop_now(`RBH_SNP_INVALIDATE, member, sr);
  check_snoop(sr, `RBH_ST_I, 0, '0, "signature alias");
  wait_abort(0, 0, r);
  txn(0, `RBH_CMD_TACK);
  flush_check();
  end_checks();
endtask
