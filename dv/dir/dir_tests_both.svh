// Held stores, commit skid cases and two-hart check timing

// Stores held behind MSHRs with no free slot
// Every missing line gets the slots of its MSHR filled by stores and loads,
// then more stores than the hold FIFO takes, while hits and loads of the same
// harts go on. The refills are held and released in a shuffled order. Each
// hart writes its own doublewords of a line, so the model is exact for any
// perform order between the harts. A transactional hart sends TCOMMIT while
// its stores still wait for their refill.
int held_closed_cycles = 0;

function automatic int reads_after(logic [37:0] line, int from);
  return count_after(`RBH_REQ_READ_SHARED, line, from) + count_after(`RBH_REQ_READ_UNIQUE, line, from);
endfunction

task automatic held_full_run(int lines, int extra, int tx_hart);
  localparam int HITS = 16;
  logic [37:0] missing[$];
  logic [37:0] hits[NH][$];
  longint release_at[$];
  int order[$];
  int last_store[NH];
  int tx_loads[$];
  int released;
  int reqs;
  int rounds = STPORT_SLOTS + extra;
  bit commit_sent = 0;
  longint start;
  longint e;
  int t;
  $display("[%0d] held store run: %0d lines, %0d stores past the slots, transactional hart %0d", cyc, lines, extra,
           tx_hart);
  begin_test();

  // Modified lines to hit, one group per hart
  for (int h = 0; h < NH; h++) begin
    for (int i = 0; i < HITS; i++) hits[h].push_back(ln(3100 + h, 64 + 4 * i + h));
    fill_lines(hits[h], 1, h);
  end

  // Lines to miss
  for (int i = 0; i < lines; i++) begin
    missing.push_back(ln(3110 + i, 2 * i + 1));
    scramble_line(missing[i]);
    order.push_back(i);
  end
  order.shuffle();
  if (tx_hart >= 0) txn(tx_hart, `RBH_CMD_TBEGIN);

  // Queue the rounds, one store to every line per round with hits between
  // The transactional hart owns line 0 alone and makes no store hits, because
  // each of its stores reserves a write-back-buffer entry until it is
  // performed. Its six stores fill the five slots and hold one more.
  hold_reads = 1;
  reqs = req_log.size();
  start = cyc + 4;
  for (int h = 0; h < NH; h++) last_store[h] = 0;
  for (int r = 0; r < rounds; r++) begin
    for (int i = 0; i < lines; i++) begin
      int k = r * lines + i;
      bit tx = tx_hart >= 0 && i == 0;
      int h = tx ? tx_hart : (NH == 1 ? 0 : (tx_hart >= 0 ? 1 - tx_hart : (r + i) % 2));
      int dw = 4 * h + r % 4;
      longint at = start + k;
      if (tx && r > STPORT_SLOTS) continue;
      last_store[h] = store(h, ad(missing[i], dw), rnd64(), r == 0 ? 8'hff : rnd_be(), tx, 0, at);

      // Loads of the same doublewords take slots in the early rounds
      if (r >= 1 && r <= 2 && !tx) t = load(h, ad(missing[i], dw), r == 1 ? 8'hff : 8'h3c, 0, 0, at);
      if (!tx) last_store[h] = store(h, ad(hits[h][k % HITS], k % 8), rnd64(), rnd_be(), 0, 0, at);
      t = load(h, ad(hits[h][(k + 5) % HITS], k % 8), 8'hff, tx, 0, at);
      if (tx) tx_loads.push_back(t);
    end
  end

  // Release each refill in turn while the port works through the queue
  for (int i = 0; i < lines; i++) release_at.push_back(start + 200 + 48 * order[i]);
  released = 0;
  while (released < lines) begin
    bit done = 1;
    tick();
    if ((s_st_valid & ~s_st_ready) != 0) held_closed_cycles++;
    released = 0;
    foreach (missing[i]) begin
      if (cyc >= release_at[i]) release_line(missing[i], cyc + 1);
      if (cyc >= release_at[i] && reads_after(missing[i], reqs) != 0) begin
        bit open = 0;
        for (int m = 0; m < 16; m++) if (mshr_ids[m].busy && mshr_ids[m].line == missing[i] && mshr_ids[m].held) open = 1;
        if (!open) released++;
      end
    end

    // Commit once every store of the transaction is accepted and its loads answered
    if (tx_hart >= 0 && !commit_sent && acc_cycle.exists(last_store[tx_hart])) begin
      foreach (tx_loads[i]) if (!rsp_cycle.exists(tx_loads[i])) done = 0;
      if (done) begin
        $display("[%0d] TCOMMIT of hart %0d with its held stores outstanding", cyc, tx_hart);
        t = command(tx_hart, `RBH_CMD_TCOMMIT);
        commit_sent = 1;
      end
    end
    if (cyc > start + 200 + 48 * lines + 20000) fatal_hang("the held refills");
  end
  hold_reads = 0;
  release_reads();
  $display("[%0d] every refill released, the store port refused a presented store in %0d cycles so far", cyc,
           held_closed_cycles);

  // Finish the transaction and check each line was read once
  wait_core(40000);
  if (tx_hart >= 0) begin
    if (!commit_sent) t = command(tx_hart, `RBH_CMD_TCOMMIT);
    wait_commit(tx_hart, 0, e);
    check(abort_log[tx_hart].size() == 0, $sformatf("hart %0d aborted", tx_hart));
  end
  wait_quiet(40000);
  foreach (missing[i])
    check(reads_after(missing[i], reqs) == 1 && count_after(`RBH_REQ_UPGRADE, missing[i], reqs) == 0,
          $sformatf("line %h read %0d times and upgraded %0d times", missing[i], reads_after(missing[i], reqs),
                    count_after(`RBH_REQ_UPGRADE, missing[i], reqs)));

  // Read every doubleword back from every hart
  foreach (missing[i]) for (int h = 0; h < NH; h++) for (int d = 0; d < 8; d++) t = load(h, ad(missing[i], d));
  for (int h = 0; h < NH; h++) foreach (hits[h][i]) t = load(h, ad(hits[h][i], i % 8));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_store_hold_full_slots();
  held_closed_cycles = 0;
  held_full_run(2, 3, -1);
  held_full_run(4, 2, -1);
  held_full_run(6, 1, -1);
  held_full_run(NH == 1 ? 1 : 5, 2, 0);
  held_full_run(16, 1, -1);
  held_full_run(18, 1, -1);
  if (NH > 1) held_full_run(5, 2, 1);
  check(held_closed_cycles != 0, "the store port never refused a store, so no store was held");
  stport_info("store_hold_full_closed_cycles", $sformatf("%0d", held_closed_cycles));
endtask

`DIR_TEST(store_hold_full_slots)

`ifdef RBH_DIR_SMT2
// Replayed load behind an older store of its hart that waits for an Upgrade
// Hart 0 stores to a shared line and loads the same doubleword, so the load
// replays until the home grants the Upgrade. Hart 1 stores other bytes of the
// doubleword around the load. The load returns hart 1's bytes exactly when
// hart 1's store was performed in an earlier cycle than the load.
task automatic long_replay_run(int hold, int delta, output int replay, output bit got_store);
  logic [37:0] x = ln(3300, 93);
  logic [40:0] dw = {x, 3'd0};
  logic [63:0] own = rnd64();
  logic [63:0] data = rnd64();
  logic [63:0] old_data;
  logic [63:0] new_data;
  longint load_at;
  int tw;
  int tl;
  int ts;
  int t;
  begin_test();
  grant_shared[x] = 1;
  fill_lines('{x});
  grant_shared.delete(x);

  // Hold the Upgrade of hart 0's store
  hold_upgrades = 1;
  tw = store(0, ad(x, 0), own, 8'h03);
  wait_req(`RBH_REQ_UPGRADE, x);
  load_at = cyc + 4;
  old_data = merge_bytes(arch_get(dw), own, 8'h03);
  new_data = merge_bytes(old_data, data, 8'h3c);
  tl = load(0, ad(x, 0), 8'hff, 0, 0, load_at);
  ts = store(1, ad(x, 0), data, 8'h3c, 0, 0, load_at + delta);
  watch_load(WATCH_STORE, 0, tl, ts, dw, old_data, new_data);
  until_cycle(load_at + hold);
  release_line(x, cyc + 1);
  hold_upgrades = 0;
  wait_done(tl);
  wait_done(ts);
  watch_mode = WATCH_OFF;
  wait_quiet();

  // The load must have waited for its own store
  check(rsp_cycle[tl] > rsp_cycle[tw], "load answered before the older store of its hart to its bytes");
  replay = int'(rsp_cycle[tl] - acc_cycle[tl] - 3);
  got_store = rsp_data[tl] == new_data;
  $display("[%0d] grant after %0d, store %0d: load accepted %0d answered %0d, hart 1 store accepted %0d answered %0d, load got %0s",
           cyc, hold, delta, acc_cycle[tl], rsp_cycle[tl], acc_cycle[ts], rsp_cycle[ts],
           got_store ? "the store" : "the old data");

  t = load(0, ad(x, 0));
  t = load(1, ad(x, 0));
  wait_quiet();
  flush_check();
endtask

// Access of hart 1 checked around hart 0's abort point
// TABORT sets the abort point, which a run without the access measures. A
// conflict found before the abort point aborts hart 0 with cause conflict, one
// found in it or later leaves the explicit abort as it was.
localparam int ABORT_LOAD_WRITE = 0;
localparam int ABORT_STORE_WRITE = 1;
localparam int ABORT_STORE_READ = 2;
localparam int ABORT_STORE_SHARED = 3;
localparam int ABORT_NONE = 4;

int abort_point_hits[4];

task automatic abort_cycle_run(int kind, int offset, int latency, output int measured);
  string names[5] = '{"load to a write-set line", "store to a write-set line", "store to an E or M read-set line",
                      "store to an S read-set line", "no access"};
  logic [37:0] x = ln(3400 + kind, 80 + kind);
  logic [37:0] w = ln(3410, 86);
  logic [40:0] dw = {x, 3'd2};
  logic [63:0] data = rnd64();
  abort_rec_t r;
  longint tcmd;
  longint point;
  longint check_at;
  longint explicit_point;
  longint entry;
  bit write_set = kind <= ABORT_STORE_WRITE;
  int reqs;
  int ta = 0;
  int t;
  begin_test();
  fill_lines('{w}, 1);
  if (kind == ABORT_STORE_SHARED) begin
    grant_shared[x] = 1;
    fill_lines('{x});
    grant_shared.delete(x);
  end else fill_lines('{x}, 1);

  // Put the line in hart 0's write or read set
  txn(0, `RBH_CMD_TBEGIN);
  if (write_set) t = store(0, ad(x, 2), rnd64(), 8'hff, 1);
  else t = load(0, ad(x, 2), 8'hff, 1);
  t = store(0, ad(w, 0), rnd64(), 8'hff, 1);
  wait_core();
  tick(4);

  // Present TABORT and hart 1's access
  tcmd = cyc + 8;
  explicit_point = tcmd + latency - 1;
  entry = explicit_point - 2 + offset;
  abort_any_ok[0] = 1;
  reqs = req_log.size();
  t = command(0, `RBH_CMD_TABORT, 8'h3a, tcmd);
  if (kind == ABORT_LOAD_WRITE) ta = load(1, ad(x, 2), 8'hff, 0, 0, entry);
  else if (kind != ABORT_NONE) ta = store(1, ad(x, 2), data, 8'h0f, 0, 0, entry);
  wait_abort(0, 0, r);
  if (ta != 0) wait_done(ta);
  wait_quiet();
  abort_any_ok[0] = 0;
  measured = int'(r.cycle - tcmd);
  if (kind == ABORT_NONE) begin
    check(r.cause == `RBH_CAUSE_EXPLICIT && r.code == 8'h3a, "TABORT reported with a wrong cause or code");
    $display("[%0d] abort event %0d cycles after TABORT", cyc, measured);
    txn(0, `RBH_CMD_TACK);
    return;
  end
  check(acc_cycle.exists(ta) && acc_cycle[ta] == entry, $sformatf("hart 1 access not accepted in cycle %0d", entry));
  check_at = entry + 2;
  point = r.cycle - 1;
  $display("[%0d] %0s checked %0d from the abort point of TABORT: cause %0d line %h in %0d, access answered in %0d",
           cyc, names[kind], check_at - explicit_point, r.cause, r.line, r.cycle, rsp_cycle[ta]);

  // Judge the abort by the check cycle of the access
  // The TABORT request arrives in the cycle before the abort point of the run
  // without the access, so a conflict found in that cycle or earlier wins.
  if (check_at < explicit_point && kind != ABORT_STORE_SHARED) begin
    check(r.cause == `RBH_CAUSE_CONFLICT && r.line == x && r.code == 0 && r.cycle == check_at + 2,
          $sformatf("abort cause %0d code %h line %h in %0d, expected a conflict on %h in %0d", r.cause, r.code,
                    r.line, r.cycle, x, check_at + 2));
  end else if (check_at >= explicit_point) begin
    check(r.cause == `RBH_CAUSE_EXPLICIT && r.code == 8'h3a && r.cycle == explicit_point + 1,
          $sformatf("abort cause %0d code %h in %0d, expected the TABORT in %0d", r.cause, r.code, r.cycle,
                    explicit_point + 1));
  end else begin
    check((r.cause == `RBH_CAUSE_CONFLICT && r.line == x) || (r.cause == `RBH_CAUSE_EXPLICIT && r.code == 8'h3a),
          $sformatf("abort cause %0d code %h line %h fits neither request", r.cause, r.code, r.line));
  end
  check(abort_log[0].size() == 1, $sformatf("%0d abort events of hart 0", abort_log[0].size()));
  check(abort_log[1].size() == 0, "hart 1 aborted");

  // Outcome of the access checked in the abort-point cycle
  if (check_at == point) begin
    abort_point_hits[kind]++;
    if (write_set) check(rsp_cycle[ta] > check_at + 1, "access to a write-set line performed in the abort-point cycle");
    if (kind == ABORT_STORE_READ) begin
      check(rsp_cycle[ta] == check_at + 1,
            $sformatf("store to a read-set line checked in the abort point answered in %0d, expected %0d",
                      rsp_cycle[ta], check_at + 1));
    end
  end
  if (kind == ABORT_STORE_READ)
    check(reads_after(x, reqs) + count_after(`RBH_REQ_UPGRADE, x, reqs) == 0, "store to an M read-set line requested it");

  // A write-set line is read again after the abort, a shared line is upgraded once
  if (write_set)
    check(count_after(kind == ABORT_LOAD_WRITE ? `RBH_REQ_READ_SHARED : `RBH_REQ_READ_UNIQUE, x, reqs) == 1,
          "write-set line not read again after the abort point");
  if (kind == ABORT_STORE_SHARED)
    check(count_after(`RBH_REQ_UPGRADE, x, reqs) + count_after(`RBH_REQ_READ_UNIQUE, x, reqs) == 1,
          "store to a shared read-set line sent no single Upgrade or ReadUnique");
  txn(0, `RBH_CMD_TACK);

  // Read the line back from both harts and flush
  wait_quiet();
  for (int h = 0; h < 2; h++) t = load(h, ad(x, 2));
  wait_quiet();
  flush_check();
endtask

task automatic test_smt2_access_in_abort_cycle();
  int latency;
  int measured;
  abort_cycle_run(ABORT_NONE, 0, 0, latency);
  check(latency >= 1 && latency <= 6, $sformatf("abort event %0d cycles after TABORT", latency));
  for (int kind = ABORT_LOAD_WRITE; kind <= ABORT_STORE_SHARED; kind++) begin
    abort_point_hits[kind] = 0;
    for (int offset = -3; offset <= 3; offset++) abort_cycle_run(kind, offset, latency, measured);
  end
  for (int kind = ABORT_LOAD_WRITE; kind <= ABORT_STORE_SHARED; kind++)
    check(abort_point_hits[kind] != 0, $sformatf("no access of kind %0d was checked in the abort-point cycle", kind));
  end_checks();
endtask

// Conflicting load and store of both harts checked in one cycle
// The loading hart reads a write-set line of the storing hart, and the store
// hits a line of the loader's read or write set, or the loaded line itself.
// Entries 3 cycles apart leave only the first check's victim to abort. On the
// same line the store meets no set of the loader, so only the storer aborts.
localparam int BOTH_READ = 0;
localparam int BOTH_WRITE = 1;
localparam int BOTH_SAME = 2;

task automatic both_conflict_run(int loader, int kind, int offset);
  string names[3] = '{"read-set line", "write-set line", "same line"};
  int storer = 1 - loader;
  logic [37:0] x = ln(3500 + kind, 40 + 8 * kind + 2 * loader);
  logic [37:0] y = kind == BOTH_SAME ? x : ln(3510 + kind, 41 + 8 * kind + 2 * loader);
  abort_rec_t r;
  longint e;
  longint at;
  int tl;
  int ts;
  int t;
  $display("[%0d] both-conflict run: hart %0d loads, hart %0d stores to the %0s, store %0d cycles after the load", cyc,
           loader, storer, names[kind], offset);
  begin_test();
  fill_lines('{x, y}, 1);

  // Give each hart its set
  txn(loader, `RBH_CMD_TBEGIN);
  txn(storer, `RBH_CMD_TBEGIN);
  if (kind == BOTH_READ) t = load(loader, ad(x, 3), 8'hff, 1);
  if (kind == BOTH_WRITE) t = store(loader, ad(x, 3), rnd64(), 8'hff, 1);
  t = store(storer, ad(y, 6), rnd64(), 8'hff, 1);
  wait_core();
  tick(4);

  // Present the load and the store
  at = cyc + 6;
  abort_any_ok[0] = 1;
  abort_any_ok[1] = 1;
  tl = load(loader, ad(y, 6), 8'hff, 1, 0, at);
  ts = store(storer, ad(x, 3), rnd64(), 8'h5a, 1, 0, at + offset);
  repeat (20) tick();
  check(acc_cycle.exists(tl) && acc_cycle[tl] == at && acc_cycle.exists(ts) && acc_cycle[ts] == at + offset,
        $sformatf("load and store not accepted in %0d and %0d", at, at + offset));

  // Judge which harts abort, and when
  if (offset == 0) begin
    for (int h = 0; h < 2; h++) begin
      check(abort_log[h].size() == 1, $sformatf("hart %0d did not abort on a conflict checked in one cycle", h));
      if (abort_log[h].size() != 0) begin
        r = abort_log[h][0];
        check(r.cause == `RBH_CAUSE_CONFLICT && r.line == (h == loader ? x : y) && r.cycle == at + 4,
              $sformatf("hart %0d abort cause %0d line %h in %0d, expected a conflict on %h in %0d", h, r.cause,
                        r.line, r.cycle, h == loader ? x : y, at + 4));
      end
    end
  end else begin
    int victim = offset > 0 || kind == BOTH_SAME ? storer : loader;
    int survivor = 1 - victim;
    longint first = victim == storer ? at : at + offset;
    check(abort_log[victim].size() == 1 && abort_log[survivor].size() == 0,
          $sformatf("hart %0d aborted %0d times and hart %0d %0d times, expected only hart %0d", victim,
                    abort_log[victim].size(), survivor, abort_log[survivor].size(), victim));
    if (abort_log[victim].size() != 0) begin
      r = abort_log[victim][0];
      check(r.cause == `RBH_CAUSE_CONFLICT && r.line == (victim == loader ? x : y) && r.cycle == first + 4,
            $sformatf("hart %0d abort cause %0d line %h in %0d, expected a conflict in %0d", victim, r.cause, r.line,
                      r.cycle, first + 4));
    end
  end
  wait_quiet();
  abort_any_ok[0] = 0;
  abort_any_ok[1] = 0;

  // End both transactions
  for (int h = 0; h < 2; h++) begin
    if (abort_log[h].size() != 0) txn(h, `RBH_CMD_TACK);
    else begin
      txn(h, `RBH_CMD_TCOMMIT);
      wait_commit(h, 0, e);
    end
  end
  wait_quiet();
  for (int h = 0; h < 2; h++) begin
    t = load(h, ad(x, 3));
    t = load(h, ad(y, 6));
  end
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_smt2_conflicts_one_cycle();
  int offsets[3] = '{0, -3, 3};
  for (int loader = 0; loader < 2; loader++)
    for (int kind = BOTH_READ; kind <= BOTH_SAME; kind++)
      foreach (offsets[i]) both_conflict_run(loader, kind, offsets[i]);
endtask

// Store checked in the cycle of a signature hit
// A store miss to a line in one hart's signature enters, and a store that
// meets that hart's read or write set (or the other hart's store, which meets
// the first hart's sets) enters right behind it. The signature hit is then
// the only abort request.
task automatic overflow_hart(int h, logic [37:0] m);
  int t;
  txn(h, `RBH_CMD_TBEGIN);
  t = load(h, ad(m, 0), 8'hff, 1);
  for (int i = 1; i < 8; i++) t = store(h, ad(ln(3600 + i, m[6:0]), 0), rnd64(), 8'hff, 1);
  wait_core();
  t = load(h, ad(ln(3610, m[6:0]), 0), 8'hff, 1);
  wait_core();
  wait_quiet();
endtask

task automatic signature_check_run(bit between, bit write_set, int distance);
  int owner = between ? 1 : 0;
  int second = 1;
  int first = between ? 0 : 1;
  int met = between ? 0 : owner;
  logic [37:0] m = ln(3620 + 2 * between + write_set, 100 + 4 * distance + 2 * between + write_set);
  logic [37:0] x = ln(3630 + 2 * between + write_set, 10 + 4 * distance + 2 * between + write_set);
  abort_rec_t r;
  longint at;
  longint e;
  int t1;
  int t2;
  int t;
  $display("[%0d] signature check run: %0s, %0s line, second store %0d cycles after the first", cyc,
           between ? "harts 0 and 1 store, hart 1 signature" : "hart 1 stores twice, hart 0 signature",
           write_set ? "write-set" : "read-set", distance);
  begin_test();
  fill_lines('{x}, 1);

  // Put the missing line in the owner's signature and the hit line in a set of hart met
  overflow_hart(owner, m);
  if (between) txn(met, `RBH_CMD_TBEGIN);
  if (write_set) t = store(met, ad(x, 1), rnd64(), 8'hff, 1);
  else t = load(met, ad(x, 1), 8'hff, 1);
  wait_core();
  tick(4);
  check(abort_log[0].size() + abort_log[1].size() == 0, "a hart aborted before the stores");

  // First store misses on the signature line, the second hits the set line
  at = cyc + 4;
  expect_abort(owner, `RBH_CAUSE_CONFLICT, m, 0, at + 5);
  t1 = store(first, ad(m, 2), rnd64(), 8'hff, between, 0, at);
  t2 = store(second, ad(x, 1), rnd64(), 8'hc3, between, 0, at + distance);
  wait_abort(owner, 0, r);
  check(r.cycle == at + 5, $sformatf("signature abort in %0d, expected %0d", r.cycle, at + 5));
  repeat (6) tick();
  check(acc_cycle[t1] == at && acc_cycle[t2] == at + distance,
        $sformatf("stores accepted in %0d and %0d, planned %0d and %0d", acc_cycle[t1], acc_cycle[t2], at,
                  at + distance));
  if (between) begin
    check(abort_log[met].size() == 0, "hart 0 aborted although only its signature store was an abort request");
    check(!rsp_cycle.exists(t2), "hart 1 store answered although its hart aborted before it was performed");
  end else if (distance == 1) begin
    check(!rsp_cycle.exists(t2) || rsp_cycle[t2] > at + 4,
          "store checked in the cycle of the signature hit was performed in that pass");
  end
  txn(owner, `RBH_CMD_TACK);

  // The first hart commits its store to the missing line
  wait_core();
  if (between) begin
    txn(met, `RBH_CMD_TCOMMIT);
    wait_commit(met, 0, e);
  end
  wait_quiet();
  for (int h = 0; h < 2; h++) begin
    t = load(h, ad(x, 1));
    t = load(h, ad(m, 2));
  end
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_smt2_store_check_signature_hit();
  for (int between = 0; between < 2; between++)
    for (int write_set = 0; write_set < 2; write_set++)
      for (int distance = 1 - between; distance <= 2; distance++) signature_check_run(between, write_set, distance);
endtask

`DIR_TEST(smt2_access_in_abort_cycle)
`DIR_TEST(smt2_conflicts_one_cycle)
`DIR_TEST(smt2_store_check_signature_hit)
`else
initial begin
  wait (started);
  if (test_name inside {"smt2_access_in_abort_cycle", "smt2_conflicts_one_cycle", "smt2_store_check_signature_hit"}) begin
    known = 1'b1;
    fail_check($sformatf("test %s needs the two-hart build", test_name));
    finish_run();
  end
end
`endif
