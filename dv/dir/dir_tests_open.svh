// Two-hart perform order, commit races and the commit-point cycle

`ifdef RBH_DIR_SMT2
localparam int WATCH_OFF = 0;
localparam int WATCH_STORE = 1;
localparam int WATCH_COMMIT = 2;
localparam int WATCH_SINCE_COMMIT = 3;

// Watched load whose expected data follows the perform order
int          watch_mode = WATCH_OFF;
int          watch_ticket = 0;
int          watch_hart = 0;
int          watch_other = 0;
logic [40:0] watch_dw = '0;
logic [63:0] watch_old = '0;
logic [63:0] watch_new = '0;

function automatic void watch_load(int mode, int h, int ticket, int other, logic [40:0] dw, logic [63:0] old_data,
                                   logic [63:0] new_data);
  watch_mode = mode;
  watch_hart = h;
  watch_ticket = ticket;
  watch_other = other;
  watch_dw = dw;
  watch_old = old_data;
  watch_new = new_data;
endfunction

// Set the expected data on the falling edge before the response is sampled
// A load performed in the same cycle as the other hart's store is ordered
// first, and a load performed in or after the commit point sees the commit,
// so both rules are decided from events sampled on the same rising edge.
always @(negedge clk) begin
  if (watch_mode != WATCH_OFF && rst_n && m_ldr_valid[watch_hart]) begin
    automatic logic [4:0] tag = m_ldr_tag[watch_hart*TW+:TW];
    if (ld_pend[watch_hart][tag].busy && ld_pend[watch_hart][tag].ticket == watch_ticket) begin
      if (watch_mode == WATCH_STORE)
        ld_pend[watch_hart][tag].data = rsp_cycle.exists(watch_other) ? watch_new : watch_old;
      else if (watch_mode == WATCH_SINCE_COMMIT)
        ld_pend[watch_hart][tag].data = commit_log[watch_other].size() != 0 || m_evt_commit[watch_other] ?
                                        watch_new : watch_old;
      else if (m_evt_commit[watch_other] && hart_state[watch_other] == HS_COMMITTING)
        ld_pend[watch_hart][tag].data = view_get(watch_other, watch_dw);
      else ld_pend[watch_hart][tag].data = arch_get(watch_dw);
    end
  end
end

// Replayed load of hart 0 and a store of hart 1 to its doubleword
// The load is made to replay on a refill write or a snoop line read of
// another line, and the store is accepted from one cycle before the load to
// two cycles after it. The load returns the store's bytes exactly when the
// store was performed in an earlier cycle than the load.
int replay_runs[4];
int replay_seen[4];
int replay_passed = 0;

task automatic replayed_order_run(bit by_snoop, int offset, int delta);
  logic [37:0] x = ln(2600, 90);
  logic [37:0] y = ln(2601, 91);
  logic [37:0] z = ln(2602, 92);
  logic [40:0] dw = {x, 3'd0};
  logic [63:0] data = rnd64();
  logic [63:0] old_data;
  logic [63:0] new_data;
  longint at;
  longint load_at;
  longint load_perform;
  longint store_perform;
  bit replayed;
  int relative;
  int tl;
  int ts;
  int t;
  begin_test();
  fill_lines('{x, z}, 1);

  // Start the line traffic that competes with the load
  at = cyc + 6;
  if (by_snoop) begin
    t = snoop_send(`RBH_SNP_SHARED, z, at);
    load_at = at + offset;
  end else begin
    hold_reads = 1;
    t = load(0, ad(y, 0));
    wait_req(`RBH_REQ_READ_SHARED, y);
    at = cyc + 4;
    release_line(y, at);
    hold_reads = 0;
    load_at = at + 2 + offset;
  end

  // Present the load and the other hart's store
  old_data = arch_get(dw);
  new_data = merge_bytes(old_data, data, 8'h3c);
  tl = load(0, ad(x, 0), 8'hff, 0, 0, load_at);
  ts = store(1, ad(x, 0), data, 8'h3c, 0, 0, load_at + delta);
  watch_load(WATCH_STORE, 0, tl, ts, dw, old_data, new_data);
  wait_done(tl);
  wait_done(ts);
  watch_mode = WATCH_OFF;
  wait_quiet();

  // Sort the run by its acceptance and perform cycles
  relative = int'(acc_cycle[ts] - acc_cycle[tl]);
  load_perform = rsp_cycle[tl] - 1;
  store_perform = rsp_cycle[ts] - 1;
  replayed = rsp_cycle[tl] - acc_cycle[tl] > 3;
  $display("[%0d] %0s offset %0d: load accepted %0d performed %0d%0s store accepted %0d performed %0d, load got %0s",
           cyc, by_snoop ? "snoop" : "refill", offset, acc_cycle[tl], load_perform, replayed ? " after a replay," : ",",
           acc_cycle[ts], store_perform, rsp_data[tl] == new_data ? "the store" : "the old data");
  if (relative >= -1 && relative <= 2) begin
    replay_runs[relative + 1]++;
    if (replayed) replay_seen[relative + 1]++;
  end
  if (relative >= 0 && store_perform < load_perform) replay_passed++;

  // Read the doubleword back from both harts and flush
  t = load(0, ad(x, 0));
  t = load(1, ad(x, 0));
  wait_quiet();
  flush_check();
endtask

task automatic test_smt2_replayed_load_order();
  int long_replays = 0;
  int long_replay_max = 0;
  int long_store_first = 0;
  int long_load_first = 0;
  int replay;
  bit got_store;
  for (int i = 0; i < 4; i++) begin
    replay_runs[i] = 0;
    replay_seen[i] = 0;
  end
  replay_passed = 0;
  for (int by_snoop = 0; by_snoop < 2; by_snoop++)
    for (int offset = -3; offset <= 10; offset++)
      for (int delta = -1; delta <= 2; delta++) replayed_order_run(by_snoop, offset, delta);

  // Require a replayed load at every relative timing
  for (int i = 0; i < 4; i++) begin
    $display("store accepted %0d cycles after the load: %0d runs, %0d with the load replayed", i - 1,
             replay_runs[i], replay_seen[i]);
    check(replay_seen[i] != 0, $sformatf("no replayed load with the store accepted %0d cycles after it", i - 1));
  end
  $display("store accepted with or after the load and performed before it: %0d runs", replay_passed);
  check(replay_passed != 0, "no store accepted with or after the load was performed before it");

  // Longer replays behind an older store of the same hart that waits for its Upgrade
  for (int hold = 8; hold <= 40; hold += 16)
    for (int delta = -1; delta <= hold + 24; delta++) begin
      long_replay_run(hold, delta, replay, got_store);
      if (replay > 0) long_replays++;
      if (replay > long_replay_max) long_replay_max = replay;
      if (got_store) long_store_first++;
      else long_load_first++;
    end
  $display("replays behind a held Upgrade: %0d runs replayed, longest %0d cycles, %0d loads after the store, %0d before",
           long_replays, long_replay_max, long_store_first, long_load_first);
  check(long_replay_max > 3, "no load replayed for more than 3 cycles behind a held Upgrade");
  check(long_store_first != 0 && long_load_first != 0,
        "the runs behind a held Upgrade did not reach both orders of the load and hart 1's store");
  end_checks();
endtask

// TCOMMIT whose store misses beside the other hart's plain store to its doubleword
// The sweep moves the other store from 8 cycles before to 8 cycles after the
// TCOMMIT, with a short and a long refill. Either event is allowed, and the
// data must follow the perform order that the event implies.
int sweep_commits = 0;
int sweep_aborts = 0;
int first_commits = 0;
int first_runs = 0;

task automatic commit_miss_sweep_run(int hart, int latency, int offset);
  logic [37:0] x = ln(2700, 62);
  logic [40:0] dw = {x, 3'd1};
  int other = 1 - hart;
  logic [63:0] tx_data = rnd64();
  logic [63:0] plain_data = rnd64();
  snoop_rec_t sr;
  abort_rec_t r;
  longint at;
  longint e;
  longint tx_perform;
  longint plain_perform;
  bit committed;
  bit own_first;
  int tc;
  int ts;
  int to;
  int t;
  begin_test();
  read_lat = latency;
  txn(hart, `RBH_CMD_TBEGIN);
  abort_any_ok[hart] = 1;

  // Present TCOMMIT with the missing store, and the other store around it
  at = cyc + 12;
  tc = command(hart, `RBH_CMD_TCOMMIT, 0, at);
  ts = store(hart, ad(x, 1), tx_data, 8'h0f, 1, 0, at);
  to = store(other, ad(x, 1), plain_data, 8'h3c, 0, 0, at + offset);
  wait_end(hart, committed, e);
  wait_done(to);
  check(acc_cycle.exists(tc) && acc_cycle[tc] == at && acc_cycle.exists(ts) && acc_cycle[ts] == at,
        $sformatf("TCOMMIT or its store not accepted in cycle %0d", at));
  check(rsp_cycle.exists(ts), $sformatf("hart %0d store got no response before its transaction ended", hart));
  check(rsp_cycle.exists(to) && !rsp_err[to], "the other hart's store got no good response");
  tx_perform = rsp_cycle.exists(ts) ? rsp_cycle[ts] - 1 : -1;
  plain_perform = rsp_cycle[to] - 1;
  own_first = at < acc_cycle[to] || (at == acc_cycle[to] && hart == 0);
  $display("[%0d] hart %0d, refill %0d, other store %0d: accepted %0d performed %0d, own store performed %0d, %0s in %0d",
           cyc, hart, latency, offset, acc_cycle[to], plain_perform, tx_perform,
           committed ? "committed" : "aborted", e);

  // Judge the order that the event gives
  if (committed) begin
    check(plain_perform < tx_perform || plain_perform >= e - 1,
          $sformatf("hart %0d committed although the other store was performed on its write-set line in %0d", hart,
                    plain_perform));
    if (plain_perform >= e - 1) arch[dw] = merge_bytes(arch_get(dw), plain_data, 8'h3c);
    sweep_commits++;
    if (own_first) first_commits++;
  end else begin
    r = abort_log[hart][0];
    check(r.cause == `RBH_CAUSE_CONFLICT && r.line == x,
          $sformatf("hart %0d abort cause %0d line %h, expected a conflict on %h", hart, r.cause, r.line, x));
    check(tx_perform >= 0 && tx_perform < plain_perform && plain_perform >= r.cycle - 1,
          $sformatf("hart %0d aborted, but its store was performed in %0d and the other in %0d, abort event %0d", hart,
                    tx_perform, plain_perform, r.cycle));
    txn(hart, `RBH_CMD_TACK);
    sweep_aborts++;
  end
  abort_any_ok[hart] = 0;
  if (own_first) first_runs++;

  // Read the line from both harts and from a snoop, then flush
  wait_quiet();
  for (int h = 0; h < 2; h++) begin
    t = load(h, ad(x, 1));
    t = load(h, ad(x, 5));
  end
  wait_quiet();
  snoop_now(`RBH_SNP_SHARED, x, sr);
  check_snoop(sr, `RBH_ST_S, 1, arch_line(x), "line after the run");
  flush_check();
  read_lat = 3;
endtask

task automatic test_smt2_pair_commit_miss_commit();
  int latencies[2] = '{2, 24};
  sweep_commits = 0;
  sweep_aborts = 0;
  first_commits = 0;
  first_runs = 0;
  for (int hart = 0; hart < 2; hart++)
    foreach (latencies[i])
      for (int offset = -8; offset <= 8; offset++) commit_miss_sweep_run(hart, latencies[i], offset);
  $display("commit-miss sweep: %0d commits, %0d aborts, %0d commits in %0d runs with the committing store entering first",
           sweep_commits, sweep_aborts, first_commits, first_runs);
  end_checks();
endtask

// Load or store of hart 1 checked around hart 0's commit point
// The commit point comes from a run with the same commands and no access of
// hart 1. A conflicting access checked before it aborts hart 0, and one
// checked in it or later sees the commit.
localparam int OPEN_NONE = 0;
localparam int OPEN_LOAD = 1;
localparam int OPEN_STORE = 2;

int commit_moved = 0;

task automatic commit_cycle_run(bit write_set, int access, int offset, int latency, output int measured);
  logic [37:0] x = ln(2800 + write_set, 70);
  logic [37:0] w = ln(2802, 71);
  logic [40:0] dw = {x, 3'd2};
  logic [63:0] data = rnd64();
  abort_rec_t r;
  longint tcmd;
  longint point;
  longint entry;
  longint e;
  bit conflict = write_set || access == OPEN_STORE;
  bit committed;
  int ta = 0;
  int t;
  begin_test();
  fill_lines('{x, w});

  // Put the line in hart 0's write or read set
  txn(0, `RBH_CMD_TBEGIN);
  if (write_set) t = store(0, ad(x, 2), rnd64(), 8'hff, 1);
  else begin
    t = load(0, ad(x, 2), 8'hff, 1);
    t = store(0, ad(w, 0), rnd64(), 8'hff, 1);
  end
  wait_core();
  tick(4);

  // Present TCOMMIT and hart 1's access
  tcmd = cyc + 8;
  point = tcmd + latency - 1;
  entry = point - 2 + offset;
  abort_any_ok[0] = 1;
  t = command(0, `RBH_CMD_TCOMMIT, 0, tcmd);
  if (access == OPEN_LOAD) begin
    ta = load(1, ad(x, 2), 8'hff, 0, 0, entry);
    watch_load(WATCH_COMMIT, 1, ta, 0, dw, '0, '0);
  end else if (access == OPEN_STORE) ta = store(1, ad(x, 2), data, 8'h0f, 0, 0, entry);
  wait_end(0, committed, e);
  if (ta != 0) wait_done(ta);
  watch_mode = WATCH_OFF;
  measured = int'(e - tcmd);
  if (access == OPEN_NONE) begin
    check(committed, "hart 0 aborted without an access of hart 1");
    $display("[%0d] %0s set: commit event %0d cycles after TCOMMIT", cyc, write_set ? "write" : "read", measured);
    wait_quiet();
    return;
  end
  check(acc_cycle.exists(ta) && acc_cycle[ta] == entry,
        $sformatf("hart 1 access not accepted in cycle %0d", entry));
  $display("[%0d] %0s set, %0s checked %0d from the expected commit point: %0s in %0d, access answered in %0d", cyc,
           write_set ? "write" : "read", access == OPEN_LOAD ? "load" : "store", offset,
           committed ? "committed" : "aborted", e, rsp_cycle[ta]);

  // Judge the event by the check cycle of the access
  if (!conflict) check(committed, "hart 0 aborted on a load of its read-set line");
  else if (entry >= tcmd + 1) check(committed, "hart 0 aborted on an access entering after TCOMMIT");
  else if (entry <= tcmd - 2) check(!committed, "hart 0 committed over an access entering 2 cycles before TCOMMIT");
  if (conflict && committed)
    check(entry + 2 >= e - 1, $sformatf("hart 0 committed in %0d over an access checked in %0d", e, entry + 2));
  if (conflict && !committed) begin
    r = abort_log[0][0];
    check(r.cause == `RBH_CAUSE_CONFLICT && r.line == x && r.cycle == entry + 4,
          $sformatf("hart 0 abort cause %0d line %h in %0d, expected a conflict on %h in %0d", r.cause, r.line,
                    r.cycle, x, entry + 4));
    if (write_set)
      check(rsp_cycle[ta] >= entry + 5, $sformatf("hart 1 access performed in %0d, not after the abort point %0d",
                                                  rsp_cycle[ta] - 1, entry + 3));
  end
  if (conflict && committed != (entry + 2 >= point)) begin
    $display("  note: the outcome differs from the commit point %0d of the run without the access", point);
    commit_moved++;
  end

  // Place the access after the commit where it was checked in or after it
  // A write-set line met in the commit point is retried, a read-set line is
  // written in that cycle.
  if (committed && conflict) begin
    check(rsp_cycle[ta] >= e, $sformatf("hart 1 access performed in %0d, before the commit point %0d",
                                        rsp_cycle[ta] - 1, e - 1));
    if (write_set && entry + 2 == e - 1)
      check(rsp_cycle[ta] > e, "hart 1 access met the write-set line in the commit point and was performed in it");
    if (!write_set && entry + 2 == e - 1)
      check(rsp_cycle[ta] == e, $sformatf("hart 1 store to the read-set line checked in the commit point answered in %0d, expected %0d",
                                          rsp_cycle[ta], e));
  end
  if (committed && access == OPEN_STORE) arch[dw] = merge_bytes(arch_get(dw), data, 8'h0f);
  abort_any_ok[0] = 0;
  if (!committed) txn(0, `RBH_CMD_TACK);

  // Read the line back from both harts and flush
  wait_quiet();
  for (int h = 0; h < 2; h++) t = load(h, ad(x, 2));
  wait_quiet();
  flush_check();
endtask

task automatic test_smt2_access_in_commit_cycle();
  int latency;
  int measured;
  commit_moved = 0;
  for (int write_set = 0; write_set < 2; write_set++) begin
    commit_cycle_run(write_set, OPEN_NONE, 0, 0, latency);
    check(latency >= 2 && latency <= 4, $sformatf("commit event %0d cycles after TCOMMIT", latency));
    for (int access = OPEN_LOAD; access <= OPEN_STORE; access++)
      for (int offset = -2; offset <= 2; offset++) commit_cycle_run(write_set, access, offset, latency, measured);
  end
  $display("commit-cycle runs: %0d outcomes differ from the commit point of the run without the access", commit_moved);
  end_checks();
endtask
`endif
