// Two-hart stores and commits on a line in one hart's sets

`ifdef RBH_DIR_SMT2
localparam int SET_READ = 0;
localparam int SET_WRITE = 1;
localparam int SET_SIG = 2;
localparam int SET_NONE = 3;

string set_names[4] = '{"read set", "write set", "signature", "no set"};

// Start a transaction of a hart with the line in one of its sets
// A signature line is pushed out by fifteen more read-set lines of its set.
task automatic own_line(int kind, int owner, logic [37:0] x, int dw);
  int t;
  if (kind != SET_SIG) fill_lines('{x}, kind == SET_WRITE, owner);
  txn(owner, `RBH_CMD_TBEGIN);
  case (kind)
    SET_WRITE: t = store(owner, ad(x, dw), rnd64(), 8'hff, 1);
    SET_NONE: ;
    default: t = load(owner, ad(x, dw), 8'hff, 1);
  endcase
  if (kind == SET_SIG) begin
    wait_core();
    for (int i = 1; i < 16; i++) t = load(owner, ad({x[37:7] + 31'(i), x[6:0]}, 0), 8'hff, 1);
  end
  wait_quiet();
  tick(4);
endtask

// Wait for the commit or abort event of a hart
task automatic wait_end(int h, output bit committed, output longint e);
  for (int n = 0; n < 3000 && commit_log[h].size() + abort_log[h].size() == 0; n++) tick();
  check(commit_log[h].size() + abort_log[h].size() == 1,
        $sformatf("hart %0d ended its transaction %0d times", h, commit_log[h].size() + abort_log[h].size()));
  committed = commit_log[h].size() != 0;
  e = committed ? commit_log[h][0] : (abort_log[h].size() != 0 ? abort_log[h][0].cycle : cyc);
endtask

// Read the line back from both harts and flush
task automatic pair_read_back(logic [37:0] x);
  int t;
  wait_quiet();
  for (int h = 0; h < 2; h++) begin
    t = load(h, ad(x, 1));
    t = load(h, ad(x, 5));
  end
  wait_quiet();
  $display("[%0d] doubleword holds %h", cyc, arch_get({x, 3'd1}));
  flush_check();
  end_checks();
endtask

// Both harts store to a line in one hart's read set, write set or signature
// The owner's store is transactional, because a plain store of a hart to its
// own live set has no defined outcome. The other hart's store is the
// requester, so the owner aborts whichever store enters first.
task automatic pair_set_run(int kind, int owner, bit owner_first, bit other_tx);
  int run = 8 * kind + 4 * owner + 2 * owner_first + other_tx;
  logic [37:0] x = ln(1600 + 16 * run, 40 + run);
  logic [37:0] y = ln(1590, 100 + run);
  int other = 1 - owner;
  int first = owner_first ? owner : other;
  logic [63:0] data[2];
  logic [7:0] be[2] = '{8'h0f, 8'h3c};
  abort_rec_t r;
  longint at;
  longint entry;
  longint due;
  longint e;
  int tickets[2];
  int t;
  $display("[%0d] pair on a line in hart %0d's %0s: hart %0d enters first, other store %0s", cyc, owner,
           set_names[kind], first, other_tx ? "transactional" : "plain");
  begin_test();
  fill_lines('{y}, 0, 1);
  own_line(kind, owner, x, 5);
  if (other_tx) txn(other, `RBH_CMD_TBEGIN);

  // Present both stores in one cycle, with a lone load of hart 1 to put it first
  at = cyc + 3;
  entry = at + (owner_first ? 1 : 0);
  due = entry + (kind == SET_SIG ? 5 : 4);
  expect_abort(owner, `RBH_CAUSE_CONFLICT, x, 0, due);
  if (first == 1) t = load(1, ad(y, 3), 8'hff, 0, 0, at);
  for (int h = 0; h < 2; h++) begin
    data[h] = rnd64();
    tickets[h] = store(h, ad(x, 1), data[h], be[h], h == owner || other_tx, 0, at);
  end

  // Check the owner's abort at its fixed offset
  wait_abort(owner, 0, r);
  check(acc_cycle.exists(tickets[0]) && acc_cycle.exists(tickets[1]) && acc_cycle[tickets[0]] == at &&
        acc_cycle[tickets[1]] == at, $sformatf("stores not both accepted in cycle %0d", at));
  check(r.cycle == due, $sformatf("hart %0d abort event in cycle %0d, expected %0d", owner, r.cycle, due));
  if (owner_first && kind != SET_SIG)
    check(rsp_cycle.exists(tickets[owner]) && rsp_cycle[tickets[owner]] < r.cycle - 1,
          "the owner's store did not respond before the abort point");
  else
    check(dropped.exists(tickets[owner]) && !rsp_cycle.exists(tickets[owner]),
          "the owner's store was answered, expected it discarded");
  txn(owner, `RBH_CMD_TACK);

  // Finish the other store and its transaction
  wait_core();
  if (other_tx) begin
    txn(other, `RBH_CMD_TCOMMIT);
    wait_commit(other, 0, e);
  end
  tick(20);
  check(abort_log[other].size() == 0, $sformatf("hart %0d, the requester, aborted", other));
  check(rsp_cycle.exists(tickets[other]) && !rsp_err[tickets[other]], "the other hart's store got no good response");
  pair_read_back(x);
endtask

task automatic test_smt2_pair_set_stores();
  for (int kind = SET_READ; kind <= SET_SIG; kind++)
    for (int owner = 0; owner < 2; owner++)
      for (int owner_first = 0; owner_first < 2; owner_first++)
        for (int other_tx = 0; other_tx < 2; other_tx++) pair_set_run(kind, owner, owner_first, other_tx);
endtask

// TCOMMIT accepted with the hart's store and the other hart's store to one line
task automatic pair_commit_run(int kind, int hart, bit hart_first, bit other_tx);
  int run = 8 * (kind == SET_NONE ? 2 : kind) + 4 * hart + 2 * hart_first + other_tx;
  logic [37:0] x = ln(2000 + run, 70 + run);
  logic [37:0] y = ln(1991, 100 + run);
  int other = 1 - hart;
  int first = hart_first ? hart : other;
  logic [40:0] dw = {x, 3'd1};
  logic [63:0] data[2];
  logic [7:0] be[2] = '{8'h0f, 8'h3c};
  bit committed;
  longint at;
  longint e;
  longint oe;
  int tickets[2];
  int t;
  $display("[%0d] commit pair: hart %0d commits with the line in its %0s, hart %0d enters first, other store %0s",
           cyc, hart, set_names[kind], first, other_tx ? "transactional" : "plain");
  begin_test();
  fill_lines('{y}, 0, 1);
  own_line(kind, hart, x, 5);
  if (other_tx) txn(other, `RBH_CMD_TBEGIN);

  // Expect the abort of a hart whose line is checked first
  // A store entering first is checked before the commit point. The hart's
  // store entering first puts the commit point 3 cycles after TCOMMIT at the
  // latest, which is no later than the check of the other store.
  if (!hart_first && kind != SET_NONE) expect_abort(hart, `RBH_CAUSE_CONFLICT, x, 0, cyc + 7);
  if (!hart_first && kind == SET_NONE && other_tx) expect_abort(other, `RBH_CAUSE_CONFLICT, x, 0, cyc + 8);

  // Present TCOMMIT and both stores in one cycle
  at = cyc + 3;
  if (first == 1) t = load(1, ad(y, 3), 8'hff, 0, 0, at);
  t = command(hart, `RBH_CMD_TCOMMIT, 0, at);
  for (int h = 0; h < 2; h++) begin
    data[h] = rnd64();
    tickets[h] = store(h, ad(x, 1), data[h], be[h], h == hart || other_tx, 0, at);
  end
  wait_end(hart, committed, e);
  check(acc_cycle.exists(tickets[0]) && acc_cycle.exists(tickets[1]) && acc_cycle[tickets[0]] == at &&
        acc_cycle[tickets[1]] == at && acc_cycle.exists(t) && acc_cycle[t] == at,
        $sformatf("TCOMMIT and stores not all accepted in cycle %0d", at));
  $display("[%0d] hart %0d %0s in cycle %0d, TCOMMIT in %0d", cyc, hart, committed ? "committed" : "aborted", e, at);

  // Order the other store after a commit
  if (hart_first) begin
    check(committed && e - at <= 4, $sformatf("hart %0d did not commit by cycle %0d", hart, at + 4));
    if (committed && !other_tx) begin
      check(!rsp_cycle.exists(tickets[other]) || rsp_cycle[tickets[other]] >= e,
            "the other hart's store was performed before the commit point");
      arch[dw] = merge_bytes(arch_get(dw), data[other], be[other]);
    end
  end else if (kind == SET_NONE) begin
    check(committed, $sformatf("hart %0d aborted with the line in no set", hart));
  end else begin
    check(!committed && abort_log[hart].size() == 1 && abort_log[hart][0].cycle == at + 4,
          $sformatf("hart %0d abort event expected in cycle %0d", hart, at + 4));
  end
  if (!committed) txn(hart, `RBH_CMD_TACK);

  // End the other hart's transaction
  wait_core();
  if (abort_log[other].size() != 0) begin
    check(abort_log[other][0].cycle == at + 5, $sformatf("hart %0d abort event in cycle %0d, expected %0d", other,
                                                         abort_log[other][0].cycle, at + 5));
    txn(other, `RBH_CMD_TACK);
  end else if (other_tx) begin
    txn(other, `RBH_CMD_TCOMMIT);
    wait_commit(other, 0, oe);
  end
  wait_core();
  tick(20);
  check(rsp_cycle.exists(tickets[other]) || dropped.exists(tickets[other]), "the other hart's store got no outcome");
  pair_read_back(x);
endtask

task automatic test_smt2_pair_commit_stores();
  for (int kind = SET_READ; kind <= SET_NONE; kind++) begin
    if (kind == SET_SIG) continue;
    for (int hart = 0; hart < 2; hart++)
      for (int hart_first = 0; hart_first < 2; hart_first++)
        for (int other_tx = 0; other_tx < 2; other_tx++) pair_commit_run(kind, hart, hart_first, other_tx);
  end
endtask

// The other hart's access enters around TCOMMIT
// The check of an access arrives 2 cycles after it enters. Entering 2 or
// more cycles before TCOMMIT forces the abort, entering after it forces the
// commit, and in between the event must agree with the check.
task automatic pair_window_run(int kind, int hart, bit is_load, int offset);
  int run = 12 * (2 * kind + is_load) + 6 * hart + offset + 3;
  logic [37:0] x = ln(2100 + run, run % 128);
  logic [40:0] dw = {x, 3'd1};
  int other = 1 - hart;
  logic [63:0] data = rnd64();
  bit conflict = !(is_load && kind == SET_READ);
  bit committed;
  longint tc;
  longint entry;
  longint e;
  int tcmd;
  int ta;
  $display("[%0d] commit window: hart %0d %0s %0d cycles from hart %0d's TCOMMIT, line in its %0s", cyc, other,
           is_load ? "load" : "store", offset, hart, set_names[kind]);
  begin_test();
  own_line(kind, hart, x, 1);

  // Present TCOMMIT with no store and the other access around it
  abort_any_ok[hart] = 1;
  tc = cyc + 6;
  entry = tc + offset;
  tcmd = command(hart, `RBH_CMD_TCOMMIT, 0, tc);
  if (is_load) ta = load(other, ad(x, 1), 8'hff, 0, 0, entry);
  else ta = store(other, ad(x, 1), data, 8'h0f, 0, 0, entry);
  wait_end(hart, committed, e);
  check(acc_cycle.exists(tcmd) && acc_cycle[tcmd] == tc && acc_cycle.exists(ta) && acc_cycle[ta] == entry,
        $sformatf("TCOMMIT or access not accepted as planned in cycles %0d and %0d", tc, entry));
  $display("[%0d] hart %0d %0s in cycle %0d", cyc, hart, committed ? "committed" : "aborted", e);

  // Judge the event against the check of the access
  if (!conflict || entry >= tc + 1)
    check(committed, $sformatf("hart %0d aborted, expected the commit", hart));
  else if (entry <= tc - 2)
    check(!committed, $sformatf("hart %0d committed, expected the abort", hart));
  if (committed)
    check(!conflict || entry >= e - 3, $sformatf("hart %0d committed in cycle %0d after a conflict entering in %0d",
                                                 hart, e, entry));
  else begin
    abort_rec_t r = abort_log[hart][0];
    check(r.cause == `RBH_CAUSE_CONFLICT && r.line == x && r.cycle == entry + 4,
          $sformatf("hart %0d abort cause %0d line %h in cycle %0d, expected a conflict on %h in %0d", hart, r.cause,
                    r.line, r.cycle, x, entry + 4));
  end

  // Expect the committed line for an access ordered after the commit
  if (committed && conflict) begin
    if (is_load) begin
      check(!rsp_cycle.exists(ta), "the load was answered before the commit event");
      for (int g = 0; g < 32; g++)
        if (ld_pend[other][g].busy && ld_pend[other][g].ticket == ta) ld_pend[other][g].data = arch_get(dw);
    end else begin
      check(!rsp_cycle.exists(ta) || rsp_cycle[ta] >= e, "the store was performed before the commit point");
      arch[dw] = merge_bytes(arch_get(dw), data, 8'h0f);
    end
  end
  abort_any_ok[hart] = 0;
  if (!committed) txn(hart, `RBH_CMD_TACK);
  wait_done(ta);
  pair_read_back(x);
endtask

task automatic test_smt2_pair_commit_window();
  for (int kind = SET_READ; kind <= SET_WRITE; kind++)
    for (int is_load = 0; is_load < 2; is_load++)
      for (int hart = 0; hart < 2; hart++)
        for (int offset = -3; offset <= 2; offset++) pair_window_run(kind, hart, is_load, offset);
endtask

// Both stores miss and the first one takes the last slot of the line's MSHR
task automatic pair_last_slot_run(bit second_tx);
  logic [37:0] x = ln(2200 + second_tx, 33);
  logic [63:0] data[2];
  logic [7:0] be[2] = '{8'h0f, 8'h3c};
  logic [511:0] after_first;
  longint at;
  longint e;
  int tickets[2];
  int wbs;
  int t;
  $display("[%0d] last-slot pair: hart 1 store %0s", cyc, second_tx ? "transactional" : "plain");
  begin_test();
  if (second_tx) txn(1, `RBH_CMD_TBEGIN);

  // Fill four of the five slots with a held read and three parked loads
  hold_reads = 1;
  for (int d = 2; d < 6; d++) t = load(0, ad(x, d));
  wait_req(`RBH_REQ_READ_SHARED, x);
  tick(6);
  wbs = wb_log.size();

  // Store from both harts, hart 0 taking the last slot
  at = cyc + 3;
  for (int h = 0; h < 2; h++) begin
    data[h] = rnd64();
    tickets[h] = store(h, ad(x, 1), data[h], be[h], h == 1 && second_tx, 0, at);
  end
  after_first = arch_line(x);
  after_first[64+:64] = merge_bytes(after_first[64+:64], data[0], be[0]);
  wait_accepted(tickets[0]);
  wait_accepted(tickets[1]);
  check(acc_cycle[tickets[0]] == at && acc_cycle[tickets[1]] == at,
        $sformatf("stores accepted in cycles %0d and %0d, both planned for %0d", acc_cycle[tickets[0]],
                  acc_cycle[tickets[1]], at));
  tick(12);
  release_reads();

  // Check the entry order and the clean copy
  wait_done(tickets[0]);
  wait_done(tickets[1]);
  check(rsp_cycle.exists(tickets[0]) && rsp_cycle.exists(tickets[1]) &&
        rsp_cycle[tickets[0]] < rsp_cycle[tickets[1]], "the stores were not answered in entry order");
  wait_core();
  if (second_tx) begin
    txn(1, `RBH_CMD_TCOMMIT);
    wait_commit(1, 0, e);
    wait_quiet();
    check(keep_with(x, after_first, wbs) == 1, "no clean copy holding the first store's bytes");
  end
  pair_read_back(x);
endtask

task automatic test_smt2_pair_last_slot();
  pair_last_slot_run(0);
  pair_last_slot_run(1);
endtask
// Both harts hold the line in their read sets, both stores transactional
task automatic pair_both_read_run(int first);
  logic [37:0] x = ln(2300 + first, 51);
  logic [37:0] y = ln(2302, 52);
  int second = 1 - first;
  logic [63:0] data[2];
  logic [7:0] be[2] = '{8'h0f, 8'h3c};
  abort_rec_t r;
  longint at;
  longint e;
  int tickets[2];
  int t;
  $display("[%0d] pair on a line in both read sets: hart %0d enters first", cyc, first);
  begin_test();
  fill_lines('{y}, 0, 1);
  fill_lines('{x});
  for (int h = 0; h < 2; h++) begin
    txn(h, `RBH_CMD_TBEGIN);
    t = load(h, ad(x, 5), 8'hff, 1);
  end
  wait_quiet();
  tick(4);

  // Abort the second hart with the first store
  at = cyc + 3;
  expect_abort(second, `RBH_CAUSE_CONFLICT, x, 0, at + 4);
  if (first == 1) t = load(1, ad(y, 3), 8'hff, 0, 0, at);
  for (int h = 0; h < 2; h++) begin
    data[h] = rnd64();
    tickets[h] = store(h, ad(x, 1), data[h], be[h], 1, 0, at);
  end
  wait_abort(second, 0, r);
  check(acc_cycle.exists(tickets[0]) && acc_cycle.exists(tickets[1]) && acc_cycle[tickets[0]] == at &&
        acc_cycle[tickets[1]] == at, $sformatf("stores not both accepted in cycle %0d", at));
  check(r.cycle == at + 4, $sformatf("hart %0d abort event in cycle %0d, expected %0d", second, r.cycle, at + 4));
  check(dropped.exists(tickets[second]) && !rsp_cycle.exists(tickets[second]),
        "the second store was answered, expected it discarded");
  txn(second, `RBH_CMD_TACK);

  // Commit the first hart's store
  wait_core();
  check(rsp_cycle.exists(tickets[first]), "the first store got no response");
  txn(first, `RBH_CMD_TCOMMIT);
  wait_commit(first, 0, e);
  tick(20);
  check(abort_log[first].size() == 0, $sformatf("hart %0d, whose store entered first, aborted", first));
  pair_read_back(x);
endtask

task automatic test_smt2_pair_both_read();
  pair_both_read_run(0);
  pair_both_read_run(1);
endtask

// TCOMMIT with the hart's store and the other hart's store, both missing
// The order is free, so either event is taken and the data must follow it.
task automatic pair_commit_miss_run(int hart, bit other_tx, bit same_dw);
  logic [37:0] x = ln(2400 + 4 * hart + 2 * other_tx + same_dw, 60);
  int other = 1 - hart;
  logic [40:0] dw_other = {x, same_dw ? 3'd1 : 3'd4};
  logic [63:0] data[2];
  logic [7:0] be[2] = '{8'h0f, 8'h3c};
  bit committed;
  longint at;
  longint e;
  longint oe;
  int tickets[2];
  int t;
  $display("[%0d] commit pair on a miss: hart %0d commits, other store %0s to %0s doubleword", cyc, hart,
           other_tx ? "transactional" : "plain", same_dw ? "the same" : "another");
  begin_test();
  if (hart == 1) fill_lines('{ln(2410, 61)}, 0, 1);
  txn(hart, `RBH_CMD_TBEGIN);
  if (other_tx) txn(other, `RBH_CMD_TBEGIN);
  abort_any_ok[hart] = 1;

  // Present TCOMMIT with both stores, the committing hart's first
  at = cyc + 3;
  if (hart == 1) t = load(1, ad(ln(2410, 61), 3), 8'hff, 0, 0, at);
  t = command(hart, `RBH_CMD_TCOMMIT, 0, at);
  data[hart] = rnd64();
  data[other] = rnd64();
  tickets[hart] = store(hart, ad(x, 1), data[hart], be[hart], 1, 0, at);
  tickets[other] = store(other, {dw_other, 3'b000}, data[other], be[other], other_tx, 0, at);
  wait_end(hart, committed, e);
  check(acc_cycle.exists(tickets[0]) && acc_cycle.exists(tickets[1]) && acc_cycle[tickets[0]] == at &&
        acc_cycle[tickets[1]] == at && acc_cycle.exists(t) && acc_cycle[t] == at,
        $sformatf("TCOMMIT and stores not all accepted in cycle %0d", at));
  $display("[%0d] hart %0d %0s in cycle %0d, TCOMMIT in %0d", cyc, hart, committed ? "committed" : "aborted", e, at);

  // Check the order that the event gives
  if (committed && !other_tx) begin
    check(!rsp_cycle.exists(tickets[other]) || rsp_cycle[tickets[other]] >= e,
          "the other hart's store was performed before the commit point");
    arch[dw_other] = merge_bytes(arch_get(dw_other), data[other], be[other]);
  end
  if (!committed) begin
    check(abort_log[hart][0].cause == `RBH_CAUSE_CONFLICT && abort_log[hart][0].line == x,
          $sformatf("hart %0d abort cause %0d line %h, expected a conflict on %h", hart, abort_log[hart][0].cause,
                    abort_log[hart][0].line, x));
    txn(hart, `RBH_CMD_TACK);
  end
  abort_any_ok[hart] = 0;

  // End the other hart's transaction
  wait_core();
  if (other_tx) begin
    txn(other, `RBH_CMD_TCOMMIT);
    wait_commit(other, 0, oe);
  end
  tick(20);
  check(rsp_cycle.exists(tickets[other]) && !rsp_err[tickets[other]], "the other hart's store got no good response");
  pair_read_back(x);
endtask

task automatic test_smt2_pair_commit_miss();
  for (int hart = 0; hart < 2; hart++)
    for (int other_tx = 0; other_tx < 2; other_tx++)
      for (int same_dw = 0; same_dw < 2; same_dw++) pair_commit_miss_run(hart, other_tx, same_dw);
endtask

// Uncacheable accesses of both harts in one cycle, one of them waits
task automatic test_smt2_skid_uncacheable();
  logic [37:0] x = ln(2500, 70);
  int loads[2];
  int stores[2];
  longint at;
  begin_test();

  // Present a load pair, then a store pair
  at = cyc + 3;
  for (int h = 0; h < 2; h++) loads[h] = load(h, ad(x, h), 8'hff, 0, 1, at);
  for (int h = 0; h < 2; h++) stores[h] = store(h, ad(x, 2 + h), rnd64(), 8'hff, 0, 1, at + 2);
  wait_quiet();

  // Expect hart 1 to enter one cycle after hart 0
  for (int h = 0; h < 2; h++) begin
    check(acc_cycle[loads[h]] == at && acc_cycle[stores[h]] == at + 2,
          $sformatf("hart %0d uncacheable accesses accepted in cycles %0d and %0d, planned %0d and %0d", h,
                    acc_cycle[loads[h]], acc_cycle[stores[h]], at, at + 2));
    check(rsp_cycle.exists(loads[h]) && rsp_err[loads[h]] && rsp_cycle[loads[h]] - acc_cycle[loads[h]] == 3 + h,
          $sformatf("hart %0d uncacheable load answered %0d cycles after acceptance, expected %0d", h,
                    rsp_cycle[loads[h]] - acc_cycle[loads[h]], 3 + h));
    check(rsp_cycle.exists(stores[h]) && rsp_err[stores[h]] &&
          rsp_cycle[stores[h]] - acc_cycle[stores[h]] == 3 + h,
          $sformatf("hart %0d uncacheable store answered %0d cycles after acceptance, expected %0d", h,
                    rsp_cycle[stores[h]] - acc_cycle[stores[h]], 3 + h));
  end
  end_checks();
endtask
`endif
