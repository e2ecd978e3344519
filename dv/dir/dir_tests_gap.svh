// Refill aborts and per-hart events

// Refill split by the home
// Beat 1 of the refill of refill_split_line is held back for refill_split_gap
// cycles after beat 0 has left, so that an abort point can fall between them.
logic [37:0] refill_split_line = '0;
bit          refill_split_on = 1'b0;
bit          refill_split_done = 1'b0;
int          refill_split_gap = 0;
longint      refill_split_beat[2];

always @(posedge clk) begin
  #2;
  if (refill_split_on && !refill_split_done && dat_queue.size() != 0 && dat_queue[0].beat &&
      !dat_queue[0].txn[4] && mshr_ids[dat_queue[0].txn[3:0]].line == refill_split_line) begin
    dat_queue[0].at = cyc + refill_split_gap;
    refill_split_done = 1'b1;
  end
end

// Record the beats of the watched line as the cache sees them
always @(posedge clk) begin
  if (rst_n && refill_split_on && s_dat_valid && !s_dat_txn[4] && mshr_ids[s_dat_txn[3:0]].busy &&
      mshr_ids[s_dat_txn[3:0]].line == refill_split_line)
    refill_split_beat[s_dat_beat] = cyc;
end

// TABORT around the refill of a transactional miss
// The miss is a transactional load (ReadShared), a transactional store to an
// absent line (ReadUnique) or to a shared line (Upgrade). The refill beats
// are 4 cycles apart, and TABORT is presented from 2 cycles before to 16
// cycles after the release of the read. In the two-hart build hart 1 parks a
// plain load of another doubleword of the line in the same MSHR.
localparam int REFILL_LOAD = 0;
localparam int REFILL_STORE = 1;
localparam int REFILL_UPGRADE = 2;

task automatic refill_abort_run(int kind, int offset, inout int between);
  logic [37:0] x = ln(6300 + kind, 40 + kind);
  logic [7:0] code = 8'h40 + 8'(offset + 2);
  longint release_at;
  longint point;
  abort_rec_t r;
  snoop_rec_t sr;
  longint e;
  int acks;
  int reqs;
  int reads = 0;
  int tx_ticket;
  int plain = 0;
  int tabort;
  int t;
  begin_test();
  if (kind == REFILL_UPGRADE) begin
    grant_shared[x] = 1'b1;
    fill_lines('{x});
  end
  acks = compack_count;
  reqs = req_log.size();

  // Hold the read of the transactional miss
  hold_reads = kind != REFILL_UPGRADE;
  hold_upgrades = kind == REFILL_UPGRADE;
  refill_split_line = x;
  refill_split_on = 1'b1;
  refill_split_done = 1'b0;
  refill_split_gap = 4;
  refill_split_beat[0] = -1;
  refill_split_beat[1] = -1;
  txn(0, `RBH_CMD_TBEGIN);
  if (kind == REFILL_LOAD) tx_ticket = load(0, ad(x, 2), 8'hff, 1);
  else tx_ticket = store(0, ad(x, 2), rnd64(), 8'hff, 1);
  wait_req(kind == REFILL_LOAD ? `RBH_REQ_READ_SHARED :
           kind == REFILL_STORE ? `RBH_REQ_READ_UNIQUE : `RBH_REQ_UPGRADE, x);
  if (NH > 1) begin
    plain = load(NH - 1, ad(x, 5));
    tick(4);
  end

  // Release the read and place the TABORT around it
  // A store of hart 0 that is performed before the abort point lets hart
  // 1's woken load abort hart 0 first, so a conflict on the line is also
  // accepted as the cause.
  abort_any_ok[0] = 1'b1;
  release_at = cyc + 6;
  release_line(x, release_at);
  hold_reads = 0;
  hold_upgrades = 0;
  tabort = command(0, `RBH_CMD_TABORT, code, release_at + offset);
  wait_abort(0, 0, r);
  point = r.cycle - 1;
  check((r.cause == `RBH_CAUSE_EXPLICIT && r.code == code && r.line == 0) ||
        (NH > 1 && kind != REFILL_LOAD && r.cause == `RBH_CAUSE_CONFLICT && r.line == x),
        $sformatf("abort cause %0d code %h line %h", r.cause, r.code, r.line));
  if (acc_cycle.exists(tabort))
    check(r.cycle - acc_cycle[tabort] <= 6, $sformatf("abort event %0d cycles after TABORT", r.cycle - acc_cycle[tabort]));
  check(rsp_cycle.exists(tx_ticket) || dropped.exists(tx_ticket), "transactional miss neither answered nor discarded");
  if (rsp_cycle.exists(tx_ticket))
    check(rsp_cycle[tx_ticket] < point, "transactional miss answered in or after the abort point");
  txn(0, `RBH_CMD_TACK);
  abort_any_ok[0] = 1'b0;
  wait_quiet();
  if (plain != 0) check(rsp_cycle.exists(plain), "plain load of the other hart not answered");

  // Place the abort point against the beats
  if (kind != REFILL_UPGRADE) begin
    check(refill_split_beat[0] >= 0 && refill_split_beat[1] > refill_split_beat[0],
          $sformatf("refill beats seen in %0d and %0d", refill_split_beat[0], refill_split_beat[1]));
    if (point >= refill_split_beat[0] && point < refill_split_beat[1]) between++;
  end
  $display("[%0d] refill abort run kind %0d offset %0d: %s abort point %0d, transactional access %s", cyc, kind,
           offset, kind == REFILL_UPGRADE ? "" : $sformatf("beats %0d and %0d,", refill_split_beat[0] - release_at,
                                                          refill_split_beat[1] - release_at),
           point - release_at, rsp_cycle.exists(tx_ticket) ?
           $sformatf("answered in %0d", rsp_cycle[tx_ticket] - release_at) : "discarded");
  refill_split_on = 1'b0;
  for (int i = reqs; i < req_log.size(); i++)
    if (req_log[i].line == x && req_log[i].op <= `RBH_REQ_UPGRADE) reads++;
  check(compack_count - acks == reads, $sformatf("%0d CompAcks for %0d reads of the line", compack_count - acks, reads));

  // No R or W bit survives, and the line holds no byte of the store
  txn(0, `RBH_CMD_TBEGIN);
  snoop_now(`RBH_SNP_INVALIDATE, x, sr);
  check_snoop(sr, `RBH_ST_I, 0, '0, "line refilled around the abort");
  tick(10);
  check(abort_log[0].size() == 1, "the refilled line is still in a set of the next transaction");
  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, 0, e);
  for (int d = 0; d < 8; d++) t = load(d % NH, ad(x, d));
  wait_quiet();
  grant_shared.delete(x);
  flush_check();
  end_checks();
endtask

task automatic test_refill_abort_beats();
  for (int kind = REFILL_LOAD; kind <= REFILL_UPGRADE; kind++) begin
    int between = 0;
    for (int offset = -2; offset <= 16; offset++) refill_abort_run(kind, offset, between);
    $display("[%0d] kind %0d: %0d runs with the abort point between the refill beats", cyc, kind, between);
    if (kind != REFILL_UPGRADE) check(between != 0, $sformatf("kind %0d: no abort point between the beats", kind));
  end
endtask

`DIR_TEST(refill_abort_beats)

`ifdef RBH_DIR_SMT2

// Load x into the read set of both harts
task automatic both_read(logic [37:0] x);
  int t;
  for (int h = 0; h < NH; h++) t = load(h, ad(x, h + 2), 8'hff, 1);
  wait_core();
endtask

// SnpInvalidate with the aborts that the model predicts for each hart
task automatic snoop_expect_aborts(logic [37:0] p, bit expected[NH], bit has_data, string what);
  int prior[NH];
  abort_rec_t r;
  int s;
  for (int h = 0; h < NH; h++) begin
    prior[h] = abort_log[h].size();
    if (expected[h]) expect_abort(h, `RBH_CAUSE_CONFLICT, p);
  end
  s = snoop_send(`RBH_SNP_INVALIDATE, p);
  wait_snoop(s);
  check_snoop(snoops[s], `RBH_ST_I, has_data, arch_line(p), what);
  tick(8);

  // Check each abort, and end a transaction that missed it
  for (int h = 0; h < NH; h++) begin
    check(abort_log[h].size() == prior[h] + int'(expected[h]),
          $sformatf("%s: hart %0d aborted %0d times, expected %0d", what, h, abort_log[h].size() - prior[h],
                    expected[h]));
    if (abort_log[h].size() > prior[h]) begin
      r = abort_log[h][prior[h]];
      check(r.cycle - snoops[s].sent <= 6, $sformatf("%s: hart %0d aborted %0d cycles after the snoop", what, h,
                                                     r.cycle - snoops[s].sent));
    end else if (expected[h]) begin
      exp_abort[h] = 1'b0;
      abort_any_ok[h] = 1'b1;
      txn(h, `RBH_CMD_TABORT);
      wait_abort(h, prior[h], r);
      abort_any_ok[h] = 1'b0;
    end
  end
endtask

// SnpInvalidate that must abort both harts with a conflict on the line
task automatic snoop_aborts_both(logic [37:0] x, bit has_data, string what);
  bit all[NH] = '{default: 1'b1};
  snoop_expect_aborts(x, all, has_data, what);
  for (int h = 0; h < NH; h++) txn(h, `RBH_CMD_TACK);
endtask

// Snoops to lines in the read sets and signatures of both harts
task automatic test_smt2_snoop_both_harts();
  logic [37:0] clean = ln(5900, 20);
  logic [37:0] dirty = ln(5901, 21);
  logic [37:0] gone = ln(5902, 22);
  logic [37:0] own = ln(5903, 23);
  logic [37:0] other = ln(5904, 24);
  logic [37:0] lines[$] = '{clean, dirty, gone, own, other};
  snoop_rec_t sr;
  longint e;
  int t;
  begin_test();
  fill_lines('{clean, own, other});
  fill_lines('{dirty}, 1);

  // Clean line in both read sets
  $display("[%0d] clean line in both read sets", cyc);
  for (int h = 0; h < NH; h++) txn(h, `RBH_CMD_TBEGIN);
  both_read(clean);
  snoop_now(`RBH_SNP_SHARED, clean, sr);
  check_snoop(sr, `RBH_ST_S, 0, '0, "SnpShared to a line in both read sets");
  tick(8);
  check(abort_log[0].size() == 0 && abort_log[1].size() == 0, "SnpShared to a read-set line aborted a hart");
  snoop_aborts_both(clean, 0, "clean line in both read sets");

  // Dirty line in both read sets
  $display("[%0d] dirty line in both read sets", cyc);
  for (int h = 0; h < NH; h++) txn(h, `RBH_CMD_TBEGIN);
  both_read(dirty);
  snoop_aborts_both(dirty, 1, "dirty line in both read sets");

  // Line of both read sets evicted into both signatures
  // Seven write-set lines of hart 0 leave the line as the only victim of
  // its set for the next miss.
  $display("[%0d] line of both read sets evicted", cyc);
  for (int h = 0; h < NH; h++) txn(h, `RBH_CMD_TBEGIN);
  both_read(gone);
  for (int i = 1; i < 8; i++) t = store(0, ad(ln(5910 + i, gone[6:0]), 0), rnd64(), 8'hff, 1);
  wait_core();
  t = load(0, ad(ln(5920, gone[6:0]), 0), 8'hff, 1);
  wait_core();
  wait_quiet();
  check(count_req(`RBH_REQ_EVICT, gone) == 0 && count_req(`RBH_REQ_WB_KEEP, gone) == 0 &&
        count_req(`RBH_REQ_WB_RELEASE, gone) == 0, "clean read-set line was not dropped silently");
  snoop_now(`RBH_SNP_SHARED, gone, sr);
  check_snoop(sr, `RBH_ST_S, 0, '0, "SnpShared to a line in both signatures");
  tick(8);
  check(abort_log[0].size() == 2 && abort_log[1].size() == 2, "SnpShared to a signature line aborted a hart");
  snoop_aborts_both(gone, 0, "line in both signatures");

  // Read-set line of hart 1 alone, hart 0 commits
  $display("[%0d] line in hart 1's read set only", cyc);
  for (int h = 0; h < NH; h++) txn(h, `RBH_CMD_TBEGIN);
  t = load(0, ad(other, 1), 8'hff, 1);
  t = load(1, ad(own, 1), 8'hff, 1);
  wait_core();
  expect_abort(1, `RBH_CAUSE_CONFLICT, own);
  snoop_now(`RBH_SNP_INVALIDATE, own, sr);
  check_snoop(sr, `RBH_ST_I, 0, '0, "line in hart 1's read set");
  tick(8);
  check(abort_log[1].size() == 4, "hart 1 did not abort on its read-set line");
  check(abort_log[0].size() == 3, "hart 0 aborted on a line of the other hart's read set");
  txn(1, `RBH_CMD_TACK);
  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, 0, e);

  for (int h = 0; h < NH; h++) foreach (lines[i]) t = load(h, ad(lines[i], 4));
  wait_quiet();
  flush_check();
  end_checks();
endtask

// Capacity aborts with write-set lines of one or both harts in the full set
// Hart 0 writes the first `owned` ways of the set and hart 1 the others. The
// missing line comes from hart 0 (transactional) when both harts own ways,
// and otherwise from hart 1, plain or in a transaction of its own.
task automatic capacity_pair_run(int owned, bit other_tx);
  logic [37:0] w[$];
  logic [37:0] m = ln(6190 + owned, 31);
  abort_rec_t r;
  longint e;
  int t_miss;
  int t_wait;
  int t;
  $display("[%0d] capacity run: hart 0 owns %0d ways, hart 1 %s", cyc, owned,
           owned == 8 ? (other_tx ? "misses in a transaction" : "misses plain") : "owns the rest");
  begin_test();
  for (int i = 0; i < 8; i++) w.push_back(ln(6100 + i, 31));
  fill_lines(w);

  // Fill the set with write-set lines
  txn(0, `RBH_CMD_TBEGIN);
  if (owned < 8 || other_tx) txn(1, `RBH_CMD_TBEGIN);
  foreach (w[i]) t = store(i < owned ? 0 : 1, ad(w[i], 0), rnd64(), 8'hff, 1);
  wait_core();

  // Miss on the set
  expect_abort(0, `RBH_CAUSE_CAPACITY, m);
  if (owned < 8) begin
    expect_abort(1, `RBH_CAUSE_CAPACITY, m);
    t_miss = load(0, ad(m, 0), 8'hff, 1, 0, cyc + 2);
    t_wait = load(1, ad(m, 5), 8'hff, 0, 0, cyc + 3);
  end else begin
    t_miss = load(1, ad(m, 0), 8'hff, other_tx, 0, cyc + 2);
    t_wait = load(0, ad(m, 5), 8'hff, 0, 0, cyc + 3);
  end
  wait_abort(0, 0, r);
  if (owned < 8) begin
    wait_abort(1, 0, r);
    wait_done(t_miss);
    check(dropped.exists(t_miss), "transactional miss of an aborted hart answered");
  end else begin
    wait_done(t_miss);
    check(rsp_cycle.exists(t_miss), "miss of the hart that owns no way of the set not answered");
  end
  wait_done(t_wait);
  check(rsp_cycle.exists(t_wait), "waiting plain miss did not complete");
  tick(10);
  check(abort_log[1].size() == (owned < 8 ? 1 : 0),
        $sformatf("hart 1 aborted %0d times, owning %0d ways", abort_log[1].size(), 8 - owned));

  // Close both harts and read the set back
  txn(0, `RBH_CMD_TACK);
  if (owned < 8) txn(1, `RBH_CMD_TACK);
  else if (other_tx) begin
    txn(1, `RBH_CMD_TCOMMIT);
    wait_commit(1, 0, e);
  end
  foreach (w[i]) t = load(i % NH, ad(w[i], 0));
  t = load(1, ad(m, 0));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_smt2_capacity_both_harts();
  capacity_pair_run(4, 1);
  capacity_pair_run(1, 1);
  capacity_pair_run(8, 0);
  capacity_pair_run(8, 1);
endtask

// Per-hart registers, TM_EN and interrupts
// Hart 0 keeps one transaction live while hart 1 aborts with every cause,
// so each event must reach its own hart's registers only.
task automatic hart1_abort_checked(int n, logic [2:0] cause, logic [7:0] code, logic [37:0] line, longint from);
  abort_rec_t r;
  wait_abort(1, n, r);
  check(r.cause == cause && r.code == code && r.line == line,
        $sformatf("hart 1 abort cause %0d code %h line %h, expected %0d %h %h", r.cause, r.code, r.line, cause,
                  code, line));
  if (from >= 0) check(r.cycle - from <= 6, $sformatf("hart 1 abort %0d cycles after its request", r.cycle - from));
  apb_expect(`RBH_REG_STATUS, 32'h21, 0, "STATUS with hart 0 active and hart 1 aborted");
  check_hart_regs(1, cause, code, line);
  check_hart_regs(0, 0, 0, '0);
  txn(1, `RBH_CMD_TACK);
  apb_expect(`RBH_REG_STATUS, 32'h01, 0, "STATUS with hart 0 active");
endtask

task automatic test_smt2_hart_registers();
  logic [37:0] a = ln(6200, 40);
  logic [37:0] b = ln(6201, 41);
  logic [37:0] x = ln(31'h6abc_d123, 42);
  logic [37:0] u = ln(31'h1357_9bdf, 43);
  int counts[NH];
  longint from;
  longint e;
  bit err;
  int n;
  int s;
  int t;
  begin_test();
  fill_lines('{a, b, x});

  // Hart 0 stays live throughout
  txn(0, `RBH_CMD_TBEGIN);
  t = store(0, ad(a, 3), rnd64(), 8'hff, 1);
  t = load(0, ad(b, 3), 8'hff, 1);
  wait_core();

  // Explicit
  txn(1, `RBH_CMD_TBEGIN);
  apb_expect(`RBH_REG_STATUS, 32'h03, 0, "STATUS with both harts active");
  n = abort_log[1].size();
  from = cyc + 2;
  t = command(1, `RBH_CMD_TABORT, 8'hc3, from);
  hart1_abort_checked(n, `RBH_CAUSE_EXPLICIT, 8'hc3, '0, from);

  // Conflict on a high line address
  txn(1, `RBH_CMD_TBEGIN);
  t = load(1, ad(x, 6), 8'hff, 1);
  wait_core();
  expect_abort(1, `RBH_CAUSE_CONFLICT, x);
  n = abort_log[1].size();
  s = snoop_send(`RBH_SNP_INVALIDATE, x, cyc + 2);
  wait_snoop(s);
  hart1_abort_checked(n, `RBH_CAUSE_CONFLICT, 8'h00, x, snoops[s].sent);

  // Uncacheable store
  txn(1, `RBH_CMD_TBEGIN);
  n = abort_log[1].size();
  t = store(1, ad(u, 2), rnd64(), 8'hff, 1, 1, cyc + 2);
  hart1_abort_checked(n, `RBH_CAUSE_UNCACHE, 8'h00, u, -1);
  check(dropped.exists(t), "uncacheable transactional store of hart 1 answered");

  // Interrupt of hart 1 alone
  txn(1, `RBH_CMD_TBEGIN);
  n = abort_log[1].size();
  from = cyc + 2;
  expect_abort(1, `RBH_CAUSE_INTERRUPT, '0);
  until_cycle(from);
  irq[1] = 1'b1;
  tick(3);
  irq[1] = 1'b0;
  hart1_abort_checked(n, `RBH_CAUSE_INTERRUPT, 8'h00, '0, from);

  // Sixteenth TBEGIN
  for (int i = 0; i < 15; i++) txn(1, `RBH_CMD_TBEGIN);
  n = abort_log[1].size();
  from = cyc + 2;
  t = command(1, `RBH_CMD_TBEGIN, 0, from);
  hart1_abort_checked(n, `RBH_CAUSE_NESTING, 8'h00, '0, from);

  // TM_EN of hart 1 clear
  apb_write(`RBH_REG_CTRL, 32'h1, err);
  apb_expect(`RBH_REG_CTRL, 32'h1, 0, "CTRL with hart 1's TM_EN clear");
  n = abort_log[1].size();
  from = cyc + 2;
  t = command(1, `RBH_CMD_TBEGIN, 0, from);
  hart1_abort_checked(n, `RBH_CAUSE_EXPLICIT, 8'h00, '0, from);
  apb_write(`RBH_REG_CTRL, 32'h3, err);

  // Hart 0 commits, and its registers count only that
  check(abort_log[0].size() == 0, "hart 0 aborted by events of hart 1");
  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, 0, e);
  tick(2);
  apb_expect(`RBH_REG_STATUS, 32'h00, 0, "STATUS with both harts idle");
  check_hart_regs(0, 0, 0, '0);
  check_hart_regs(1, `RBH_CAUSE_EXPLICIT, 8'h00, '0);

  // TM_EN of hart 0 clear leaves hart 1's TBEGIN alone
  apb_write(`RBH_REG_CTRL, 32'h2, err);
  txn(1, `RBH_CMD_TBEGIN);
  n = abort_log[0].size();
  from = cyc + 2;
  t = command(0, `RBH_CMD_TBEGIN, 0, from);
  wait_abort_checked(0, n, `RBH_CAUSE_EXPLICIT, 8'h00, '0, from);
  apb_write(`RBH_REG_CTRL, 32'h3, err);
  t = store(1, ad(b, 5), rnd64(), 8'hff, 1);
  wait_core();
  n = commit_log[1].size();
  txn(1, `RBH_CMD_TCOMMIT);
  wait_commit(1, n, e);
  tick(2);
  check_hart_regs(1, `RBH_CAUSE_EXPLICIT, 8'h00, '0);

  // Interrupts of both harts in one cycle
  for (int h = 0; h < NH; h++) begin
    txn(h, `RBH_CMD_TBEGIN);
    expect_abort(h, `RBH_CAUSE_INTERRUPT, '0);
    counts[h] = abort_log[h].size();
  end
  from = cyc + 2;
  until_cycle(from);
  irq = '1;
  tick(3);
  irq = '0;
  for (int h = 0; h < NH; h++) wait_abort_checked(h, counts[h], `RBH_CAUSE_INTERRUPT, 8'h00, '0, from);
  apb_expect(`RBH_REG_STATUS, 32'h00, 0, "STATUS after both TACKs");
  flush_check();
  end_checks();
endtask

// Signature seeds taken per hart at its own outermost TBEGIN
// Hart 0 overflows a line under the reset seeds, the seeds are written, and
// hart 1 overflows a line under the new ones. Each probe is answered from
// the hash formula with the seeds of each hart's TBEGIN.
task automatic test_smt2_seed_per_hart();
  logic [31:0] seeds[2][2] = '{'{32'h9e3779b9, 32'h7f4a7c15}, '{32'h2468ace1, 32'h0f1e2d3c}};
  logic [37:0] x[2] = '{ln(6400, 50), ln(6401, 51)};
  logic [37:0] probes[$];
  string names[$];
  bit hits[NH];
  snoop_rec_t sr;
  bit err;
  begin_test();

  // Hart 0 under the reset seeds, hart 1 under the written ones
  overflow_hart(0, x[0]);
  apb_write(`RBH_REG_SEED0, seeds[1][0], err);
  apb_write(`RBH_REG_SEED1, seeds[1][1], err);
  overflow_hart(1, x[1]);
  tick(4);
  for (int h = 0; h < NH; h++) begin
    check(abort_log[h].size() == 0, $sformatf("hart %0d aborted while its read set overflowed", h));
    check(count_req(`RBH_REQ_EVICT, x[h]) == 0, $sformatf("read-set line of hart %0d left through Evict", h));
  end

  // Members of each line under either seed pair and not under the other
  for (int h = 0; h < NH; h++) begin
    probes.push_back(x[h]);
    names.push_back($sformatf("overflowed line of hart %0d", h));
    for (int k = 0; k < 2; k++) begin
      probes.push_back(sig_alias(x[h], seeds[k][0], seeds[k][1], seeds[1-k][0], seeds[1-k][1]));
      names.push_back($sformatf("alias of hart %0d's line under the %s seeds", h, k ? "written" : "reset"));
    end
  end

  // SnpShared answers S exactly for the predicted members
  foreach (probes[i]) begin
    bit member = sig_member(seeds[0][0], seeds[0][1], x[0], probes[i]) ||
                 sig_member(seeds[1][0], seeds[1][1], x[1], probes[i]);
    if (probes[i] == 0 || (touched.exists(probes[i]) && i % 3 != 0)) begin
      fail_check($sformatf("no usable probe for the %s", names[i]));
      continue;
    end
    snoop_now(`RBH_SNP_SHARED, probes[i], sr);
    check_snoop(sr, member ? `RBH_ST_S : `RBH_ST_I, 0, '0, names[i]);
    $display("[%0d] %s %h: answered %s, predicted %s", cyc, names[i], probes[i], sr.state == `RBH_ST_S ? "S" : "I",
             member ? "S" : "I");
  end
  tick(4);
  check(abort_log[0].size() == 0 && abort_log[1].size() == 0, "a SnpShared to a signature line aborted a hart");

  // SnpInvalidate of each hart's own member aborts the harts that hold it
  for (int h = 0; h < NH; h++) begin
    logic [37:0] p = probes[3 * h + 1 + h];
    if (abort_log[h].size() != 0) continue;
    for (int g = 0; g < NH; g++)
      hits[g] = abort_log[g].size() == 0 && sig_member(seeds[g][0], seeds[g][1], x[g], p);
    snoop_expect_aborts(p, hits, 0, names[3 * h + 1 + h]);
  end
  for (int h = 0; h < NH; h++) txn(h, `RBH_CMD_TACK);
  flush_check();
  end_checks();
endtask

// Snoops around one hart's commit point beside the other hart's live transaction
// Hart c commits a write-set line while hart o reads and writes lines of its
// own. A snoop to hart c's line or to hart o's read-set line is accepted from
// E - 6 to E + 2 of hart c's commit event E, as placed by a run without it.
task automatic commit_pair_run(int c, int offset, logic op, bit other_line, int lat, inout int reached);
  int o = NH - 1 - c;
  int run = reached;
  logic [37:0] wx = ln(6500 + run, 64 + run % 20);
  logic [37:0] ry = ln(6700 + run, 84 + run % 20);
  logic [37:0] wy = ln(6900 + run, 104 + run % 20);
  logic [37:0] target = other_line ? ry : wx;
  logic [511:0] prior;
  int aborts[NH];
  int commits[NH];
  longint tcommit;
  longint predicted;
  longint e;
  int s;
  int t;
  fill_lines('{wx, ry, wy});
  prior = arch_line(target);
  for (int h = 0; h < NH; h++) begin
    aborts[h] = abort_log[h].size();
    commits[h] = commit_log[h].size();
  end

  // Open both transactions and place the snoop against the commit
  txn(o, `RBH_CMD_TBEGIN);
  t = load(o, ad(ry, 1), 8'hff, 1);
  t = store(o, ad(wy, 1), rnd64(), 8'hff, 1);
  txn(c, `RBH_CMD_TBEGIN);
  t = store(c, ad(wx, 0), rnd64(), 8'hff, 1);
  wait_core();
  tick(4);
  tcommit = cyc + 8;
  predicted = tcommit + lat;
  if (!other_line && offset <= -4) expect_abort(c, `RBH_CAUSE_CONFLICT, wx);
  if (other_line && op == `RBH_SNP_INVALIDATE) expect_abort(o, `RBH_CAUSE_CONFLICT, ry);
  t = command(c, `RBH_CMD_TCOMMIT, 0, tcommit);
  s = snoop_send(op, target, predicted + offset);
  wait_snoop(s);
  tick(10);
  check(acc_cycle[t] == tcommit && snoops[s].sent == predicted + offset,
        $sformatf("TCOMMIT in %0d and snoop in %0d, placed for %0d and %0d", acc_cycle[t], snoops[s].sent, tcommit,
                  predicted + offset));
  $display("[%0d] hart %0d commit, snoop %0d to %s line at E%0d: state %0d data %0d", cyc, c, op,
           other_line ? "the other hart's read-set" : "its write-set", offset, snoops[s].state, snoops[s].has_data);

  // Committing hart: the snoop decides only for its own line
  if (commit_log[c].size() > commits[c]) begin
    e = commit_log[c][commits[c]];
    check(e == predicted, $sformatf("hart %0d commit at %0d, placed for %0d", c, e, predicted));
    check(other_line || snoops[s].sent >= e - 3,
          $sformatf("snoop at %0d before E-3 (E %0d) did not cancel the commit", snoops[s].sent, e));
  end else begin
    check(abort_log[c].size() > aborts[c], $sformatf("hart %0d neither committed nor aborted", c));
    check(!other_line && snoops[s].sent <= predicted - 4,
          $sformatf("hart %0d aborted by a snoop in %0d, E placed for %0d", c, snoops[s].sent, predicted));
    txn(c, `RBH_CMD_TACK);
  end

  // Answer from the state the snoop saw
  if (other_line) check_snoop(snoops[s], op == `RBH_SNP_SHARED ? `RBH_ST_S : `RBH_ST_I, 0, '0, "other hart's read set");
  else if (commit_log[c].size() > commits[c])
    check_snoop(snoops[s], op == `RBH_SNP_SHARED ? `RBH_ST_S : `RBH_ST_I, 1, arch_line(wx), "committed");
  else check_snoop(snoops[s], `RBH_ST_I, 0, prior, "live write set");

  // Other hart: aborted exactly by a SnpInvalidate of its read-set line
  if (other_line && op == `RBH_SNP_INVALIDATE) begin
    check(abort_log[o].size() == aborts[o] + 1, $sformatf("hart %0d not aborted by its read-set snoop", o));
    if (abort_log[o].size() > aborts[o]) txn(o, `RBH_CMD_TACK);
  end else begin
    check(abort_log[o].size() == aborts[o], $sformatf("hart %0d aborted by a snoop of the other hart's line", o));
    txn(o, `RBH_CMD_TCOMMIT);
    wait_commit(o, commits[o], e);
  end
  wait_quiet();
  reached++;
endtask

task automatic test_smt2_snoop_commit_pair();
  logic ops[2] = '{`RBH_SNP_SHARED, `RBH_SNP_INVALIDATE};
  int lat[NH];
  int run = 0;
  longint tcommit;
  longint e;
  int t;
  begin_test();

  // Find the commit latency of each hart beside the other's transaction
  for (int c = 0; c < NH; c++) begin
    logic [37:0] line = ln(6490, 60 + c);
    fill_lines('{line});
    txn(NH - 1 - c, `RBH_CMD_TBEGIN);
    txn(c, `RBH_CMD_TBEGIN);
    t = store(c, ad(line, 0), rnd64(), 8'hff, 1);
    wait_core();
    tick(4);
    tcommit = cyc + 2;
    t = command(c, `RBH_CMD_TCOMMIT, 0, tcommit);
    wait_commit(c, commit_log[c].size(), e);
    lat[c] = int'(e - tcommit);
    txn(NH - 1 - c, `RBH_CMD_TCOMMIT);
    wait_commit(NH - 1 - c, commit_log[NH - 1 - c].size(), e);
    $display("[%0d] hart %0d commit event %0d cycles after TCOMMIT", cyc, c, lat[c]);
  end

  for (int c = 0; c < NH; c++)
    for (int other_line = 0; other_line < 2; other_line++)
      foreach (ops[k])
        for (int offset = -6; offset <= 2; offset++) commit_pair_run(c, offset, ops[k], other_line, lat[c], run);
  $display("[%0d] %0d runs", cyc, run);
  flush_check();
  end_checks();
endtask

`DIR_TEST(smt2_seed_per_hart)
`DIR_TEST(smt2_snoop_commit_pair)
`DIR_TEST(smt2_snoop_both_harts)
`DIR_TEST(smt2_capacity_both_harts)
`DIR_TEST(smt2_hart_registers)

`endif
