// Held stores and commit points

// Count a run whose stores met the allocation
function automatic bit stream_disturbed(int tickets[$], longint planned[$]);
  foreach (tickets[i]) begin
    if (!acc_cycle.exists(tickets[i]) || acc_cycle[tickets[i]] != planned[i]) return 1'b1;
    if (!rsp_cycle.exists(tickets[i]) || rsp_cycle[tickets[i]] - acc_cycle[tickets[i]] > 3) return 1'b1;
  end
  return 1'b0;
endfunction

// Transactional stores one or two cycles before TCOMMIT while a miss allocates
// A stream of store hits keeps the tag lookups busy, so the tag write of the
// allocation for a plain load miss has to take one of them. The cycle of the
// miss is swept so that the allocation meets every store of the stream.
task automatic alloc_commit_run(int gap, int miss_at, output int lat, output bit met);
  localparam int N = 12;
  logic [37:0] hits[$];
  logic [37:0] m = ln(3010 + gap, 64 + miss_at);
  longint planned[$];
  int stream[$];
  longint tcommit;
  longint e;
  int t;
  $display("[%0d] allocation-commit run: last store %0d cycles before TCOMMIT, load miss %0d cycles into the stream",
           cyc, gap, miss_at);
  begin_test();
  for (int i = 0; i < 8; i++) hits.push_back(ln(3000 + i, 16 + 2 * i));
  fill_lines(hits);
  txn(0, `RBH_CMD_TBEGIN);
  tick(2);

  // Stream transactional store hits, TCOMMIT after the last one
  for (int k = 0; k < N; k++) begin
    planned.push_back(cyc + 10 + k);
    stream.push_back(store(0, ad(hits[k % 8], (k + k / 8) % 8), rnd64(), 8'hff, 1, 0, planned[k]));
  end
  t = load(0, ad(m, 3), 8'hff, 0, 0, planned[0] + miss_at);
  follow_ticket = stream[N-1];
  follow_hart = 0;
  follow_gap = gap;
  wait_commit(0, 0, e);
  follow_ticket = 0;

  // Commit point against the TCOMMIT that followed the last store
  tcommit = acc_cycle[follow_command];
  check(acc_cycle[t] < tcommit, "load miss accepted after TCOMMIT");
  lat = int'(e - 1 - tcommit);
  met = stream_disturbed(stream, planned);
  $display("  commit point %0d cycles after TCOMMIT, stores before it answered %0d and %0d cycles after acceptance%0s",
           lat, rsp_cycle[stream[N-2]] - acc_cycle[stream[N-2]], rsp_cycle[stream[N-1]] - acc_cycle[stream[N-1]],
           met ? ", stream met the allocation" : "");
  check(lat <= 3, $sformatf("commit point %0d cycles after TCOMMIT, bound 3", lat));

  // Read the stored lines and the missed line back
  wait_quiet();
  foreach (hits[i]) for (int d = 0; d < 8; d++) t = load(0, ad(hits[i], d));
  t = load(0, ad(m, 0));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_hold_commit_allocation();
  int lat;
  int worst;
  int covered;
  bit met;
  for (int gap = 1; gap <= 2; gap++) begin
    worst = 0;
    covered = 0;
    for (int miss_at = -8; miss_at <= 11; miss_at++) begin
      alloc_commit_run(gap, miss_at, lat, met);
      if (lat > worst) worst = lat;
      if (met) covered++;
    end
    $display("last store %0d cycles before TCOMMIT: %0d runs met the allocation, worst commit point %0d", gap,
             covered, worst);
    check(covered != 0, "no run made the allocation meet the store stream");
    measure($sformatf("commit_latency_allocation_gap%0d", gap), $sformatf("%0d", worst), "3", worst <= 3);
  end
endtask

// Held store that becomes ready while refills keep waking stores
// The stream hart parks five stores in each of five misses and then streams
// store misses to new lines, five stores a line, so woken stores want the
// store pipe in most cycles for several hundred cycles. Hart 0's store to
// line y is held behind its load that finds no MSHR slot (kind 0) or because
// y's MSHR has no free slot (kind 1). Once it may retry, the port closes for
// the retry in the next cycle, and the store then needs one pass of the pipe,
// so 32 cycles leave a wide margin. A kind 1 store counts from the CompAck of
// y's MSHR, because the woken stores of y take turns with those of the other
// entries, so their slots free after a delay that has no bound.
localparam int STORM_PARKED = 5;
localparam int STORM_LINES = 60;
localparam int STORM_BOUND = 32;

task automatic storm_run(int kind, bit tx, int y_release);
  int source = NH - 1;
  logic [37:0] lines[STORM_LINES];
  logic [37:0] y = ln(3190 + kind, 64);
  int storm[$];
  int loads[$];
  int parked[$];
  longint start;
  longint ready;
  longint refill;
  longint last_parked = 0;
  longint last_woken = 0;
  longint e;
  logic [4:0] id;
  int held;
  int tc = 0;
  int t;
  $display("[%0d] wake-storm run: hart 0 %0s store held %0s, line released %0d cycles into the storm", cyc,
           tx ? "transactional" : "plain", kind == 0 ? "behind a replaying load" : "for an MSHR slot", y_release);
  begin_test();
  foreach (lines[i]) begin
    lines[i] = ln(3100 + i, 3 + 2 * i);
    scramble_line(lines[i]);
  end
  scramble_line(y);

  // Park five stores in each of the first misses of the stream hart
  hold_reads = 1;
  for (int i = 0; i < STORM_PARKED; i++)
    for (int d = 0; d < STPORT_SLOTS; d++) storm.push_back(store(source, ad(lines[i], d), rnd64(), 8'hff));
  for (int i = 0; i < STORM_PARKED; i++) wait_req(`RBH_REQ_READ_UNIQUE, lines[i]);
  wait_accepted(storm[storm.size()-1]);

  // Hold hart 0's store to line y
  if (tx) txn(0, `RBH_CMD_TBEGIN);
  for (int d = 1; d <= STPORT_SLOTS; d++) begin
    if (kind == 0) loads.push_back(load(0, ad(y, d), 8'hff, tx));
    else parked.push_back(store(0, ad(y, d), rnd64(), 8'hff, tx));
  end
  wait_req(kind == 0 ? `RBH_REQ_READ_SHARED : `RBH_REQ_READ_UNIQUE, y);
  id = read_txn(kind == 0 ? `RBH_REQ_READ_SHARED : `RBH_REQ_READ_UNIQUE, y);
  if (kind == 0) loads.push_back(load(0, ad(y, 0), 8'hff, tx, 0, cyc + 2));
  held = store(0, ad(y, 0), rnd64(), 8'h3c, tx, 0, cyc + 3);
  wait_accepted(held);
  if (tx && kind == 1) tc = command(0, `RBH_CMD_TCOMMIT);
  tick(4);
  check(!rsp_cycle.exists(held), "store to y answered before the refill of y");

  // Release the parked misses four cycles apart, stream the rest, and release y in the storm
  start = cyc + 2;
  hold_reads = 0;
  for (int i = 0; i < STORM_PARKED; i++) release_line(lines[i], start + 4 * i);
  release_line(y, start + y_release);
  for (int i = STORM_PARKED; i < STORM_LINES; i++)
    for (int d = 0; d < STPORT_SLOTS; d++) storm.push_back(store(source, ad(lines[i], d), rnd64(), 8'hff, 0, 0, start));

  // Find the cycle from which the held store may retry
  if (kind == 0) begin
    foreach (loads[i]) wait_done(loads[i], 3000);
    ready = rsp_cycle[loads[loads.size()-1]];
    if (tx) tc = command(0, `RBH_CMD_TCOMMIT);
  end else begin
    for (int n = 0; n < 3000 && mshr_ids[id].stage != 2; n++) tick();
    refill = mshr_ids[id].last_sent;
    for (int n = 0; n < 3000 && mshr_ids[id].busy && mshr_ids[id].line == y; n++) tick();
    ready = cyc;
    foreach (parked[i]) begin
      wait_done(parked[i], 3000);
      if (rsp_cycle[parked[i]] > last_parked) last_parked = rsp_cycle[parked[i]];
    end
    $display("  refill of y sent by %0d, its parked stores answered by %0d, CompAck in %0d", refill, last_parked,
             ready);
  end

  // Bound the wait of the held store, a hang ends at the wait limit
  wait_done(held, 5000);
  $display("  store to y may retry from %0d, answered %0d cycles later", ready, rsp_cycle[held] - ready);
  check(rsp_cycle[held] - ready <= STORM_BOUND,
        $sformatf("held store answered %0d cycles after it could retry, bound %0d", rsp_cycle[held] - ready,
                  STORM_BOUND));
  if (tx) begin
    wait_commit(0, 0, e, 5000);
    $display("  commit point %0d cycles after TCOMMIT", e - 1 - acc_cycle[tc]);
    if (kind == 0)
      check(e - 1 - acc_cycle[tc] <= 3, $sformatf("commit point %0d cycles after TCOMMIT with no transactional miss",
                                                  e - 1 - acc_cycle[tc]));
    else
      check(e - 1 - ready <= STORM_BOUND, $sformatf("commit point %0d cycles after the last refill of the transaction",
                                                    e - 1 - ready));
  end

  // The storm must still run when the store may retry
  wait_core(20000);
  foreach (storm[i]) if (rsp_cycle.exists(storm[i]) && rsp_cycle[storm[i]] > last_woken) last_woken = rsp_cycle[storm[i]];
  $display("  stores of the stream hart answered up to %0d cycles after that", last_woken - ready);
  check(last_woken > ready + 2 * STORM_BOUND, "the stream ended before the held store could retry");

  // Read every line back
  wait_quiet();
  for (int d = 0; d < 8; d++) t = load(0, ad(y, d));
  foreach (lines[i]) t = load(source, ad(lines[i], i % 8));
  wait_quiet();
  flush_check();
  end_checks();
endtask

// A single hart cannot stream behind its own TCOMMIT, so rbh_top_st runs the plain stores only
task automatic test_hold_retry_wake_storm();
  for (int kind = 0; kind < 2; kind++)
    for (int tx = 0; tx < (NH > 1 ? 2 : 1); tx++)
      for (int y_release = 12; y_release <= 24; y_release += 12) storm_run(kind, tx, y_release);
endtask

`ifdef RBH_DIR_SMT2
// Transactional store with TCOMMIT behind the other hart's held store
// Hart B streams plain store hits that end with a load and a store to line x,
// and its plain load miss is swept so that its allocation or its refill
// meets them and hart B's store to x is held. Hart A presents TCOMMIT and a
// transactional store to x one or two cycles after hart B's store to x is
// accepted. The clean copy that hart A's store pushes and the line hold the
// two stores in the order in which they were performed.
task automatic other_held_run(int hart, int gap, int miss_at, output int lat, output bit met);
  localparam int N = 10;
  int other = 1 - hart;
  logic [37:0] x = ln(3200, 40);
  logic [37:0] w = ln(3201, 41);
  logic [37:0] m = ln(3202 + gap, 90 + miss_at);
  logic [37:0] hits[$];
  logic [511:0] clean;
  logic [511:0] prior;
  logic [63:0] other_data = rnd64();
  logic [63:0] commit_data;
  bit committed;
  longint planned[$];
  int stream[$];
  int tl;
  int ts;
  int k;
  longint e;
  int t;
  $display("[%0d] other-held run: hart %0d commits %0d cycles after hart %0d's store, load miss %0d cycles into the stream",
           cyc, hart, gap, other, miss_at);
  begin_test();
  for (int i = 0; i < 6; i++) hits.push_back(ln(3210 + i, 50 + 2 * i));
  fill_lines(hits, 0, other);
  fill_lines('{x, w}, 1, other);

  // Open hart A's write set
  txn(hart, `RBH_CMD_TBEGIN);
  t = store(hart, ad(w, 0), rnd64(), 8'hff, 1);
  wait_core();
  wait_quiet();
  prior = arch_line(x);

  // Stream hart B's store hits, the last one to line x, with its load miss
  for (int i = 0; i < N; i++) begin
    planned.push_back(cyc + 10 + i);
    if (i == N - 1) stream.push_back(store(other, ad(x, 3), other_data, 8'h0f, 0, 0, planned[i]));
    else stream.push_back(store(other, ad(hits[i % 6], i % 8), rnd64(), 8'hff, 0, 0, planned[i]));
  end
  if (miss_at < N - 2) t = load(other, ad(m, 2), 8'hff, 0, 0, planned[0] + miss_at);
  tl = load(other, ad(x, 3), 8'hff, 0, 0, planned[N-2]);
  if (miss_at >= N - 2) t = load(other, ad(m, 2), 8'hff, 0, 0, planned[0] + miss_at);

  // Present hart A's store and TCOMMIT together after hart B's store to x
  commit_data = rnd64();
  ts = store(hart, ad(x, 3), commit_data, 8'hff, 1, 0, longint'(1) << 40);

  // Expect hart A's bytes in hart B's load only when it is performed after the commit point
  // The load may lose its lookup to the allocation and replay past hart A's commit.
  watch_load(WATCH_SINCE_COMMIT, other, tl, hart, {x, 3'd3}, prior[64*3+:64], commit_data);
  follow_ticket = stream[N-1];
  follow_hart = hart;
  follow_gap = gap;
  follow_store = 1'b1;
  wait_accepted(stream[N-1]);
  k = follow_command;
  follow_ticket = 0;
  follow_store = 1'b0;
  wait_accepted(k);
  if (!acc_cycle.exists(ts)) begin
    $display("  store refused beside TCOMMIT, withdrawn");
    st_queue[hart].delete();
    st_on[hart] = 1'b0;
    watch_new = watch_old;
  end
  clean = arch_line(x);
  abort_any_ok[hart] = 1'b1;
  wait_end(hart, committed, e);
  abort_any_ok[hart] = 1'b0;
  lat = int'(e - 1 - acc_cycle[k]);
  $display("  %0s %0d cycles after TCOMMIT", committed ? "commit point" : "abort point", lat);
  if (committed) check(lat <= 3, $sformatf("commit point %0d cycles after TCOMMIT, bound 3", lat));
  else txn(hart, `RBH_CMD_TACK);

  // Count the run as held when hart B's store answered late, which may be after the commit event
  wait_done(stream[N-1]);
  wait_done(tl);
  watch_mode = WATCH_OFF;
  met = acc_cycle.exists(ts) && acc_cycle[ts] == acc_cycle[k] && rsp_cycle[stream[N-1]] - acc_cycle[stream[N-1]] > 3;
  $display("  hart %0d's store to x answered %0d cycles after entry%0s, its load %0d", other,
           rsp_cycle[stream[N-1]] - acc_cycle[stream[N-1]], met ? ", held" : "", rsp_cycle[tl] - acc_cycle[tl]);

  // Follow the perform order of the two stores to x
  if (committed && acc_cycle.exists(ts)) begin
    bit other_first = rsp_cycle[stream[N-1]] < rsp_cycle[ts];
    $display("  hart %0d's store to x performed %0s hart %0d's", other, other_first ? "before" : "after", hart);
    if (!other_first) arch[{x, 3'd3}] = merge_bytes(arch_get({x, 3'd3}), other_data, 8'h0f);
    wait_wb(`RBH_REQ_WB_KEEP, x);
    check(wb_log[find_wb(`RBH_REQ_WB_KEEP, x)].data == (other_first ? clean : prior),
          "clean copy of x does not hold the stores performed before hart A's store");
  end

  // Read the line back from both harts
  wait_quiet();
  for (int h = 0; h < 2; h++) t = load(h, ad(x, 3));
  t = load(other, ad(m, 0));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_smt2_hold_commit_other_store();
  int lat;
  int worst = 0;
  int covered = 0;
  bit met;
  for (int hart = 0; hart < 2; hart++)
    for (int gap = 1; gap <= 2; gap++)
      for (int miss_at = -8; miss_at <= 9; miss_at++) begin
        other_held_run(hart, gap, miss_at, lat, met);
        if (lat > worst) worst = lat;
        if (met) covered++;
      end
  $display("%0d runs had hart B's store held at TCOMMIT, worst commit point %0d", covered, worst);
  check(covered != 0, "no run held hart B's store to x at hart A's TCOMMIT");
  measure("commit_latency_other_held", $sformatf("%0d", worst), "3", worst <= 3);
endtask

// Events in the commit point of a store that waited beside TCOMMIT
// The store is performed three cycles after TCOMMIT and that cycle is the
// commit point, so E is TCOMMIT plus four. The hart is live in that cycle, and
// a conflicting snoop accepted in E - 3, a conflicting load of the other hart
// checked in it and an interrupt sampled in it abort the hart.
localparam int SKID_SNOOP_WRITE = 0;
localparam int SKID_SNOOP_READ = 1;
localparam int SKID_CHECK = 2;
localparam int SKID_IRQ = 3;

string skid_event_names[4] = '{"SnpShared to a write-set line", "SnpInvalidate to a read-set line",
                               "other hart's load to a write-set line", "interrupt"};

task automatic skid_event_run(int hart, int kind, int offset);
  int other = 1 - hart;
  logic [37:0] x = ln(3300 + hart, 20 + 8 * kind + offset);
  logic [37:0] r = ln(3302, 21 + 8 * kind + offset);
  logic [37:0] z = ln(3303, 22 + 8 * kind + offset);
  logic [37:0] other_line = ln(3304, 23 + 8 * kind + offset);
  logic [37:0] spare = ln(3305, 24 + 8 * kind + offset);
  logic [511:0] prior;
  longint tcommit;
  longint at;
  longint e;
  bit aborting;
  bit committed;
  int s = -1;
  int ta = 0;
  int ts;
  int tc;
  int t;
  case (kind)
    SKID_SNOOP_WRITE, SKID_SNOOP_READ, SKID_CHECK: aborting = offset <= 1;
    default: aborting = offset <= 3;
  endcase
  $display("[%0d] skid-event run: hart %0d, %0s %0d cycles after TCOMMIT, expect %0s", cyc, hart,
           skid_event_names[kind], offset, aborting ? "abort" : "commit");
  begin_test();
  fill_lines('{x, r, z, other_line, spare}, 1);

  // Put x in the write set and r in the read set
  txn(hart, `RBH_CMD_TBEGIN);
  t = store(hart, ad(x, 0), rnd64(), 8'hff, 1);
  t = load(hart, ad(r, 0), 8'hff, 1);
  wait_core();
  tick(4);
  prior = arch_line(x);

  // Stores of both harts with TCOMMIT, the committing hart's store waits
  tcommit = cyc + 6;
  at = tcommit + offset;
  if (hart == 0 && !(kind == SKID_CHECK && offset == 0)) t = load(1, ad(spare, 7), 8'hff, 0, 0, tcommit);
  ts = store(hart, ad(z, 4), rnd64(), 8'hff, 1, 0, tcommit);
  t = store(other, ad(other_line, 0), rnd64(), 8'hff, 0, 0, tcommit);
  tc = command(hart, `RBH_CMD_TCOMMIT, 0, tcommit);

  // Place the event
  case (kind)
    SKID_SNOOP_WRITE: begin
      s = snoop_send(`RBH_SNP_SHARED, x, at);
      if (aborting) expect_abort(hart, `RBH_CAUSE_CONFLICT, x, 0, at + 6);
    end
    SKID_SNOOP_READ: begin
      s = snoop_send(`RBH_SNP_INVALIDATE, r, at);
      if (aborting) expect_abort(hart, `RBH_CAUSE_CONFLICT, r, 0, at + 6);
    end
    SKID_CHECK: begin
      ta = load(other, ad(x, 0), 8'hff, 0, 0, at);
      watch_load(WATCH_COMMIT, other, ta, hart, {x, 3'd0}, '0, '0);
      if (aborting) expect_abort(hart, `RBH_CAUSE_CONFLICT, x, 0, at + 4);
    end
    default: begin
      if (aborting) expect_abort(hart, `RBH_CAUSE_INTERRUPT, '0, 0, at + 6);
      until_cycle(at);
      irq[hart] = 1'b1;
      tick();
      irq[hart] = 1'b0;
    end
  endcase
  wait_end(hart, committed, e);
  check(acc_cycle[ts] == tcommit && acc_cycle[tc] == tcommit && st_wait[hart][st_tag_cur[hart]] == 1,
        "the committing hart's store did not wait in the skid register beside TCOMMIT");
  check(committed == !aborting, $sformatf("hart %0d %0s, expected %0s", hart, committed ? "committed" : "aborted",
                                          aborting ? "an abort" : "a commit"));
  $display("  %0s event %0d cycles after TCOMMIT", committed ? "commit" : "abort", e - tcommit);

  // Commit in the perform cycle of the waiting store, or no trace of it
  if (committed) begin
    check(e == tcommit + 4, $sformatf("commit event %0d cycles after TCOMMIT, expected 4", e - tcommit));
    check(rsp_cycle.exists(ts) && rsp_cycle[ts] <= e, "waiting store answered after the commit event");
  end else begin
    check(!rsp_cycle.exists(ts), "waiting store answered although its transaction aborted");
    if (kind == SKID_CHECK && abort_log[hart].size() != 0)
      check(abort_log[hart][0].cycle == at + 4, $sformatf("abort event %0d cycles after the load entered, expected 4",
                                                          abort_log[hart][0].cycle - at));
  end

  // Snoop data follows the outcome
  if (s >= 0) begin
    wait_snoop(s);
    check(snoops[s].sent == at, $sformatf("snoop accepted in %0d, planned %0d", snoops[s].sent, at));
    if (kind == SKID_SNOOP_WRITE && committed) check_snoop(snoops[s], `RBH_ST_S, 1, arch_line(x), "committed");
    else if (kind == SKID_SNOOP_WRITE)
      check(!snoops[s].has_data || snoops[s].data == prior,
            $sformatf("snoop carried %h of an aborted transaction, expected %h", snoops[s].data, prior));
    else check(!snoops[s].has_data || snoops[s].data == arch_line(r), "read-set line snooped with wrong data");
  end
  if (ta != 0) begin
    wait_done(ta);
    check(acc_cycle[ta] == at, $sformatf("load of the other hart accepted in %0d, planned %0d", acc_cycle[ta], at));
    watch_mode = WATCH_OFF;
  end
  if (!committed) txn(hart, `RBH_CMD_TACK);

  // Read the lines back from both harts
  wait_quiet();
  for (int h = 0; h < 2; h++) begin
    t = load(h, ad(x, 0));
    t = load(h, ad(z, 4));
  end
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_smt2_skid_commit_events();
  for (int hart = 0; hart < 2; hart++) begin
    for (int kind = SKID_SNOOP_WRITE; kind <= SKID_SNOOP_READ; kind++)
      for (int offset = 0; offset <= 3; offset++) skid_event_run(hart, kind, offset);
    for (int offset = 0; offset <= 2; offset++) skid_event_run(hart, SKID_CHECK, offset);
    for (int offset = 2; offset <= 4; offset++) skid_event_run(hart, SKID_IRQ, offset);
  end
endtask
`endif
