// Two harts around held stores and commit points

typedef struct {
  longint performed;
  bit     is_store;
} edge2_access_t;

// Perform cycle of a responded access
function automatic edge2_access_t edge2_access(int ticket, bit is_store);
  edge2_access_t a;
  a.performed = rsp_cycle[ticket] - 1;
  a.is_store = is_store;
  return a;
endfunction

// Requester-wins order between a committed transaction and one access of the other hart
// An access of the other hart performed after a conflicting access of the
// transaction and before its commit point must have aborted it. A store
// performed in the cycle of a transactional load sees that load's R bit.
function automatic void edge2_order_check(string what, edge2_access_t own[$], edge2_access_t other,
                                          longint commit_point);
  foreach (own[i]) begin
    if (!own[i].is_store && !other.is_store) continue;
    if ((own[i].performed < other.performed && other.performed < commit_point) ||
        (own[i].performed == other.performed && other.is_store && !own[i].is_store))
      fail_check($sformatf("%s: access performed in %0d meets the set from %0d, yet the transaction committed in %0d",
                           what, other.performed, own[i].performed, commit_point));
  end
endfunction

// Loads of both harts around the other hart's held store
// Hart 0's loads fill every slot of the MSHR of absent line X, so hart 0's
// store to doubleword 0 (low bytes) and hart 1's store one cycle later (high
// bytes) are both held. One hart loads its own bytes from 2 cycles before to
// 4 cycles after the other hart's store, or from 1 cycle before to 24 cycles
// after the refill is released, which covers the retries and perform cycles.
task automatic edge2_held_loads_run(int loader, bit after_refill, int offset);
  logic [37:0] x = ln(5600, 12);
  logic [7:0] bytes[2] = '{8'h0f, 8'hf0};
  int last = NH - 1;
  longint at;
  longint refill_at;
  longint planned;
  int ts[2];
  int tl;
  int t;
  $display("[%0d] two-hart held load run: hart %0d loads %0d cycles after the %0s", cyc, loader, offset,
           after_refill ? "refill release" : "other hart's held store");
  begin_test();
  edge_fill_slots(x, 0);

  // Hold both stores, place the load and release the refill
  at = cyc + 4;
  refill_at = at + 8;
  planned = (after_refill ? refill_at : at + (loader == 0 ? 1 : 0)) + offset;
  ts[0] = store(0, ad(x, 0), rnd64(), bytes[0], 0, 0, at);
  ts[1] = store(last, ad(x, 0), rnd64(), bytes[1], 0, 0, at + 1);
  tl = load(loader, ad(x, 0), bytes[loader], 0, 0, planned);
  release_line(x, refill_at);
  wait_core();
  $display("  stores accepted %0d and %0d answered %0d and %0d, load accepted %0d answered %0d",
           acc_cycle[ts[0]] - at, acc_cycle[ts[1]] - at, rsp_cycle[ts[0]] - at, rsp_cycle[ts[1]] - at,
           acc_cycle[tl] - at, rsp_cycle[tl] - at);

  // A later store that misses while the held store waits for a slot performs after it
  if (acc_cycle[ts[1]] > acc_cycle[ts[0]] && acc_cycle[ts[1]] < refill_at)
    check(rsp_cycle[ts[1]] > rsp_cycle[ts[0]], $sformatf("hart 1 store performed in %0d, before hart 0's held store in %0d",
                                                         rsp_cycle[ts[1]] - 1, rsp_cycle[ts[0]] - 1));

  // Read the doubleword back in both harts
  t = load(0, ad(x, 0));
  t = load(last, ad(x, 0));
  wait_quiet();
endtask

task automatic test_edge2_held_loads();
  for (int loader = 0; loader < NH; loader++) begin
    for (int offset = -2; offset <= 4; offset++) edge2_held_loads_run(loader, 0, offset);
    for (int offset = -1; offset <= 24; offset++) edge2_held_loads_run(loader, 1, offset);
  end
  flush_check();
  end_checks();
endtask

// Other hart's access beside a held transactional store
// Hart 0's transactional loads fill every slot of the MSHR of absent line X,
// and its transactional store to doubleword 0 is held. Hart 1 stores to
// doubleword 7 or loads doubleword 6, plain or in a transaction of its own,
// from 2 cycles before to 4 cycles after the held store, or from 1 cycle
// before to 24 cycles after the refill is released.
localparam int OTHER_STORE = 0;
localparam int OTHER_TX_STORE = 1;
localparam int OTHER_LOAD = 2;
localparam int OTHER_TX_LOAD = 3;

string other_kind_names[4] = '{"plain store", "transactional store", "plain load", "transactional load"};

task automatic edge2_tx_held_run(int kind, bit after_refill, int offset);
  logic [37:0] x = ln(5610, 14);
  bit is_store = kind < OTHER_LOAD;
  bit tx1 = kind == OTHER_TX_STORE || kind == OTHER_TX_LOAD;
  int last = NH - 1;
  edge2_access_t own[$];
  edge2_access_t mine[$];
  int loads[$];
  abort_rec_t r;
  longint at;
  longint refill_at;
  longint planned;
  longint e0 = -1;
  longint e1 = -1;
  int ts;
  int tb;
  int tc;
  int t;
  $display("[%0d] held transactional store run: hart 1 %0s %0d cycles after the %0s", cyc, other_kind_names[kind],
           offset, after_refill ? "refill release" : "held store");
  begin_test();
  abort_any_ok[0] = 1'b1;
  abort_any_ok[last] = 1'b1;

  // Fill the slots with transactional loads, then hold the store
  txn(0, `RBH_CMD_TBEGIN);
  hold_reads = 1;
  for (int d = 1; d <= STPORT_SLOTS; d++) loads.push_back(load(0, ad(x, d), 8'hff, 1));
  wait_req(`RBH_REQ_READ_SHARED, x);
  hold_reads = 0;
  at = cyc + 4;
  refill_at = at + 8;
  planned = (after_refill ? refill_at : at) + offset;
  ts = store(0, ad(x, 0), rnd64(), 8'hff, 1, 0, at);

  // Place hart 1's access and release the refill
  if (tx1) t = command(last, `RBH_CMD_TBEGIN, 0, planned - 2);
  if (is_store) tb = store(last, ad(x, 7), rnd64(), 8'hff, tx1, 0, planned);
  else tb = load(last, ad(x, 6), 8'hff, tx1, 0, planned);
  release_line(x, refill_at);
  wait_core();
  tick(8);

  // Close hart 1's transaction, then hart 0's
  if (tx1) begin
    if (abort_log[last].size() == 0) begin
      tc = command(last, `RBH_CMD_TCOMMIT);
      wait_commit(last, 0, e1);
    end else txn(last, `RBH_CMD_TACK);
  end
  wait_quiet();
  if (abort_log[0].size() == 0) begin
    tc = command(0, `RBH_CMD_TCOMMIT);
    wait_commit(0, 0, e0);
    check(e0 - 1 - acc_cycle[tc] <= 3, $sformatf("commit point %0d cycles after TCOMMIT with no miss outstanding, bound 3",
                                                 e0 - 1 - acc_cycle[tc]));
  end else txn(0, `RBH_CMD_TACK);
  wait_quiet();
  $display("  held store accepted %0d answered %0d, hart 1 accepted %0d answered %0d, hart 0 %0s %0d, hart 1 %0s %0d",
           acc_cycle[ts] - at, rsp_cycle.exists(ts) ? rsp_cycle[ts] - at : -1, acc_cycle[tb] - at,
           rsp_cycle.exists(tb) ? rsp_cycle[tb] - at : -1, e0 >= 0 ? "commit" : "abort",
           e0 >= 0 ? e0 - at : (abort_log[0].size() != 0 ? abort_log[0][0].cycle - at : -1),
           !tx1 ? "plain" : e1 >= 0 ? "commit" : "abort",
           e1 >= 0 ? e1 - at : (abort_log[last].size() != 0 ? abort_log[last][0].cycle - at : -1));

  // Every abort is one conflict on X
  for (int h = 0; h < NH; h++)
    foreach (abort_log[h][i]) begin
      r = abort_log[h][i];
      check(i == 0 && r.cause == `RBH_CAUSE_CONFLICT && r.line == x,
            $sformatf("hart %0d abort %0d cause %0d line %h, expected one conflict on %h", h, i, r.cause, r.line, x));
    end
  check(tx1 || abort_log[last].size() == 0, "hart 1 aborted without a transaction");

  // Hart 0 is aborted only by hart 1's access, at most 6 cycles after its check
  if (abort_log[0].size() != 0) begin
    r = abort_log[0][0];
    check(r.cycle >= acc_cycle[tb] + 4,
          $sformatf("hart 0 aborted in %0d, before hart 1's access accepted in %0d could be checked", r.cycle,
                    acc_cycle[tb]));
    if (rsp_cycle.exists(tb) && rsp_cycle[tb] - 1 < r.cycle)
      check(r.cycle - (rsp_cycle[tb] - 1) <= 6,
            $sformatf("hart 0 abort event %0d cycles after hart 1's access was performed", r.cycle - (rsp_cycle[tb] - 1)));
  end

  // A committed transaction saw no conflicting access of the other hart
  foreach (loads[i]) if (rsp_cycle.exists(loads[i])) own.push_back(edge2_access(loads[i], 0));
  if (rsp_cycle.exists(ts)) own.push_back(edge2_access(ts, 1));
  if (e0 >= 0 && rsp_cycle.exists(tb)) edge2_order_check("hart 0", own, edge2_access(tb, is_store), e0 - 1);
  if (e1 >= 0) begin
    mine.push_back(edge2_access(tb, is_store));
    foreach (own[i]) edge2_order_check("hart 1", mine, own[i], e1 - 1);
  end

  // Read the line back in both harts
  for (int d = 0; d < 8; d++) t = load(0, ad(x, d));
  t = load(last, ad(x, 7));
  t = load(last, ad(x, 0));
  wait_quiet();
endtask

task automatic test_edge2_tx_held_other();
  for (int kind = OTHER_STORE; kind <= OTHER_TX_LOAD; kind++) begin
    for (int offset = -2; offset <= 4; offset++) edge2_tx_held_run(kind, 0, offset);
    for (int offset = -1; offset <= 24; offset++) edge2_tx_held_run(kind, 1, offset);
  end
  flush_check();
  end_checks();
endtask

// TCOMMIT of hart 0 around a store of hart 1 to a line of its sets
// The outcome follows the entry cycle n of hart 1's store and hart 0's commit
// point C: hart 0 aborts with the event in n + 4 when n + 2 < C, and commits
// otherwise. A store that meets a write-set line is performed only after the
// abort point or after C, one that meets a read-set line in its check.
function automatic void edge2_judge(logic [37:0] line, int tc, int tb, longint e, bit aborted, abort_rec_t r,
                                    bit bounded, bit write_set);
  longint n = acc_cycle[tb];
  longint tcommit = acc_cycle[tc];
  longint performed = rsp_cycle.exists(tb) ? rsp_cycle[tb] - 1 : -1;
  if (aborted) begin
    check(r.cause == `RBH_CAUSE_CONFLICT && r.line == line,
          $sformatf("hart 0 abort cause %0d line %h, expected a conflict on %h", r.cause, r.line, line));
    check(r.cycle == n + 4, $sformatf("hart 0 abort event %0d cycles after hart 1's store entered, expected 4",
                                      r.cycle - n));
    if (write_set)
      check(performed < 0 || performed >= r.cycle - 1,
            "hart 1 store to a write-set line performed before the abort point");
  end else begin
    check(e >= 0, "hart 0 neither committed nor aborted");
    if (e < 0) return;
    if (bounded)
      check(e - 1 - tcommit <= 3, $sformatf("commit point %0d cycles after TCOMMIT, bound 3", e - 1 - tcommit));
    check(n + 2 >= e - 1, $sformatf("hart 0 committed in %0d although hart 1's store entered in %0d", e - 1, n));
    check(performed > e - 1 || (!write_set && performed == e - 1),
          $sformatf("hart 1 store performed in %0d, before the commit point in %0d", performed, e - 1));
  end
  if (n + 2 <= tcommit) check(aborted, "store entering 2 cycles before TCOMMIT did not abort hart 0");
  if (bounded && n >= tcommit + 1) check(!aborted, "store entering after TCOMMIT aborted hart 0");
endfunction

// Finish both harts and read the line back
task automatic edge2_finish(logic [37:0] line, bit tx1);
  int last = NH - 1;
  longint e;
  int t;
  wait_quiet();
  if (abort_log[0].size() != 0) txn(0, `RBH_CMD_TACK);
  if (tx1) begin
    if (abort_log[last].size() == 0) begin
      t = command(last, `RBH_CMD_TCOMMIT);
      wait_commit(last, 0, e);
    end else txn(last, `RBH_CMD_TACK);
  end
  wait_quiet();
  for (int d = 0; d < 8; d++) t = load(last, ad(line, d));
  t = load(0, ad(line, 7));
  wait_quiet();
endtask

// TCOMMIT from 3 cycles before to 3 cycles after hart 1's store
// Hart 0 holds X in its read and write sets, and hart 1 stores to another
// doubleword of X, plain or in a transaction of its own.
task automatic edge2_commit_store_run(bit tx1, int offset);
  logic [37:0] x = ln(5620, 16);
  int last = NH - 1;
  abort_rec_t r;
  longint base;
  longint e = -1;
  int tb;
  int tc;
  int t;
  $display("[%0d] commit-beside-store run: hart 1 %0s store, TCOMMIT %0d cycles after it", cyc,
           tx1 ? "transactional" : "plain", offset);
  begin_test();
  fill_lines('{x});
  abort_any_ok[0] = 1'b1;
  txn(0, `RBH_CMD_TBEGIN);
  t = load(0, ad(x, 1), 8'hff, 1);
  t = store(0, ad(x, 0), rnd64(), 8'hff, 1);
  wait_core();
  if (tx1) txn(last, `RBH_CMD_TBEGIN);

  // Place the store and the TCOMMIT
  base = cyc + 6;
  tb = store(last, ad(x, 7), rnd64(), 8'hff, tx1, 0, base);
  tc = command(0, `RBH_CMD_TCOMMIT, 0, base + offset);
  wait_core();
  tick(12);
  if (commit_log[0].size() != 0) e = commit_log[0][0];
  if (abort_log[0].size() != 0) r = abort_log[0][0];
  $display("  store accepted %0d answered %0d, TCOMMIT accepted %0d, hart 0 %0s %0d", acc_cycle[tb] - base,
           rsp_cycle.exists(tb) ? rsp_cycle[tb] - base : -1, acc_cycle[tc] - base, e >= 0 ? "commit" : "abort",
           e >= 0 ? e - base : r.cycle - base);
  edge2_judge(x, tc, tb, e, abort_log[0].size() != 0, r, 1, 1);
  check(tx1 || abort_log[last].size() == 0, "plain hart 1 aborted");
  edge2_finish(x, tx1);
endtask

// TCOMMIT around the retry of hart 0's held store, hart 1 storing nearby
// Hart 0's transactional store to Y waits behind its older load of that
// doubleword, which replays for want of an MSHR slot. TCOMMIT comes 1 to 5
// cycles after the last load responds, and hart 1's plain store to another
// doubleword of Y from 2 cycles before to 3 cycles after the TCOMMIT.
bit     edge2_armed = 1'b0;
int     edge2_gap = 1;
int     edge2_offset = 0;
int     edge2_commit = 0;
int     edge2_store = 0;
longint edge2_last_load = -1;

always @(negedge clk) begin
  if (edge2_armed && rst_n && m_ldr_valid[0] && ld_busy_count[0] == 1 && ld_queue[0].size() == 0 && !ld_on[0]) begin
    automatic longint store_at = cyc + edge2_gap + edge2_offset;
    edge2_last_load = cyc;
    edge2_commit = command(0, `RBH_CMD_TCOMMIT, 0, cyc + edge2_gap);
    edge2_store = store(NH - 1, ad(ln(5630, 18), 7), rnd64(), 8'hff, 0, 0, store_at > cyc + 1 ? store_at : cyc + 1);
    edge2_armed = 1'b0;
  end
end

task automatic edge2_commit_retry_run(int gap, int offset);
  logic [37:0] y = ln(5630, 18);
  abort_rec_t r;
  longint at;
  longint e = -1;
  int tl;
  int ts;
  $display("[%0d] commit-retry run: TCOMMIT %0d cycles after the last load, hart 1 store %0d cycles after TCOMMIT",
           cyc, gap, offset);
  begin_test();
  abort_any_ok[0] = 1'b1;
  txn(0, `RBH_CMD_TBEGIN);
  edge_fill_slots(y, 1);
  at = cyc + 4;
  tl = load(0, ad(y, 0), 8'hff, 1, 0, at);
  ts = store(0, ad(y, 0), rnd64(), 8'hc3, 1, 0, at + 1);
  edge2_gap = gap;
  edge2_offset = offset;
  edge2_armed = 1'b1;
  release_line(y, at + 6);
  while (commit_log[0].size() == 0 && abort_log[0].size() == 0 && cyc < at + 3000) tick();
  edge2_armed = 1'b0;
  wait_core();
  tick(12);
  if (commit_log[0].size() != 0) e = commit_log[0][0];
  if (abort_log[0].size() != 0) r = abort_log[0][0];
  $display("  last load answered %0d, CompAck %0d, held store answered %0d, TCOMMIT accepted %0d, store %0d, hart 0 %0s %0d",
           edge2_last_load - at, edge_last_compack - at, rsp_cycle.exists(ts) ? rsp_cycle[ts] - at : -1,
           acc_cycle[edge2_commit] - at, acc_cycle[edge2_store] - at, e >= 0 ? "commit" : "abort",
           e >= 0 ? e - at : r.cycle - at);
  check(acc_cycle[edge2_commit] - edge2_last_load == gap,
        $sformatf("TCOMMIT accepted %0d cycles after the last load, planned %0d",
                  acc_cycle[edge2_commit] - edge2_last_load, gap));
  edge2_judge(y, edge2_commit, edge2_store, e, abort_log[0].size() != 0, r, acc_cycle[edge2_commit] > edge_last_compack,
              rsp_cycle.exists(ts) && rsp_cycle[ts] - 1 < acc_cycle[edge2_store] + 2);
  edge2_finish(y, 0);
endtask

task automatic test_edge2_commit_other_store();
  for (int tx1 = 0; tx1 < 2; tx1++)
    for (int offset = -3; offset <= 3; offset++) edge2_commit_store_run(tx1, offset);
  for (int gap = 1; gap <= 5; gap++)
    for (int offset = -2; offset <= 3; offset++) edge2_commit_retry_run(gap, offset);
  flush_check();
  end_checks();
endtask

`DIR_TEST(edge2_held_loads)
`DIR_TEST(edge2_tx_held_other)
`DIR_TEST(edge2_commit_other_store)
