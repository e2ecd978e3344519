// Snoop data with merge-buffer bytes of the snooped line

typedef struct {
  int          ticket;
  int          dw;
  logic [7:0]  be;
  logic [63:0] data;
} fwd_store_t;

// Scripts of the sweep
localparam int FWD_PLAIN = 0;
localparam int FWD_OTHER_LINE = 1;
localparam int FWD_SAME_LINE = 2;
localparam int FWD_SAME_SET = 3;

// Endings of the transaction
localparam int FWD_NONE = 0;
localparam int FWD_COMMIT = 1;
localparam int FWD_ABORT = 2;

// Order of a store against the snoop
localparam int FWD_BEFORE_SNOOP = 0;
localparam int FWD_AFTER_SNOOP = 1;
localparam int FWD_EITHER = 2;

int fwd_runs = 0;
int fwd_bad_runs = 0;
int fwd_shifted = 0;
int fwd_seen_live = 0;
int fwd_seen_conflict = 0;
int fwd_seen_committed = 0;
int fwd_seen_aborted = 0;

// Store codes name the doubleword in bits 11:8 and the byte enables in bits 7:0
function automatic fwd_store_t fwd_store(int h, logic [37:0] line, int code, bit tx, longint at);
  fwd_store_t s;
  s.dw = (code >> 8) & 7;
  s.be = code[7:0];
  s.data = rnd64();
  s.ticket = store(h, ad(line, s.dw), s.data, s.be, tx, 0, at);
  return s;
endfunction

function automatic logic [511:0] fwd_apply(logic [511:0] line, fwd_store_t s);
  line[64*s.dw+:64] = merge_bytes(line[64*s.dw+:64], s.data, s.be);
  return line;
endfunction

function automatic logic [511:0] fwd_apply_all(logic [511:0] line, fwd_store_t stores[$]);
  foreach (stores[i]) line = fwd_apply(line, stores[i]);
  return line;
endfunction

// Place a store against a snoop accepted in cycle `at`
// A snoop accepted in or before the store's acceptance cycle comes first,
// one accepted in or after its response comes after it, and in between
// the order is free.
function automatic int fwd_order(int ticket, longint at);
  if (!acc_cycle.exists(ticket) || at <= acc_cycle[ticket]) return FWD_BEFORE_SNOOP;
  if (rsp_cycle.exists(ticket) && at >= rsp_cycle[ticket]) return FWD_AFTER_SNOOP;
  return FWD_EITHER;
endfunction

// Check that some legal choice of the free stores gives the seen line
// The stores are in acceptance order. A store is seen only together with
// every older store of the hart to overlapping bytes.
function automatic bit fwd_line_legal(logic [511:0] base, fwd_store_t stores[$], int order[$],
                                      logic [511:0] seen);
  int free[$];
  foreach (order[i]) if (order[i] == FWD_EITHER) free.push_back(i);
  for (int pick = 0; pick < (1 << free.size()); pick++) begin
    bit taken[] = new[stores.size()];
    bit legal = 1'b1;
    logic [511:0] v = base;
    foreach (order[i]) taken[i] = order[i] == FWD_AFTER_SNOOP;
    foreach (free[f]) taken[free[f]] = pick[f];
    for (int j = 0; j < stores.size(); j++)
      for (int i = 0; i < j; i++)
        if (taken[j] && !taken[i] && stores[i].dw == stores[j].dw && (stores[i].be & stores[j].be) != 0)
          legal = 1'b0;
    if (!legal) continue;
    foreach (stores[i]) if (taken[i]) v = fwd_apply(v, stores[i]);
    if (v == seen) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic void fwd_fail(string msg);
  if (fwd_bad_runs < 24) fail_check(msg);
  else failed++;
endfunction

function automatic void fwd_show(logic [511:0] seen, logic [511:0] line, string what);
  if (fwd_bad_runs > 24) return;
  for (int d = 0; d < 8; d++)
    if (seen[64*d+:64] != line[64*d+:64])
      $display("  dw %0d holds %h, %s %h", d, seen[64*d+:64], what, line[64*d+:64]);
endfunction

// One sweep point
// Plain stores to line X, each followed by the same store to line W of its
// set in the same-set script, then, for the transactional scripts, TBEGIN
// and transactional stores to X or to line Y on consecutive cycles. A snoop
// of X is accepted `offset` cycles after the last store, or after the last
// plain store when `early` is set, and the transaction ends `end_offset`
// cycles after the snoop. Y is dirty, so its first transactional store
// pushes a clean copy. The write-back acknowledgments are held while `hold`
// is set, so that a clean copy stays queued.
task automatic fwd_run(int h, int script, logic snoop_op, int offset, int ending, int end_offset, bit hold,
                       int plain_codes[$], int tx_codes[$], bit early = 0);
  logic [37:0] x = ln(7000 + fwd_runs, 40 + fwd_runs % 8);
  logic [37:0] y = ln(7000 + fwd_runs, 50 + fwd_runs % 8);
  logic [37:0] w = ln(17000 + fwd_runs, 40 + fwd_runs % 8);
  fwd_store_t neighbour[$];
  logic [511:0] neighbour_base;
  fwd_store_t plain[$];
  fwd_store_t txs[$];
  fwd_store_t st;
  fwd_store_t own[$];
  int order[$];
  logic [511:0] base_line;
  logic [511:0] clean;
  logic [511:0] expect_final;
  logic [511:0] seen;
  snoop_rec_t sr;
  abort_rec_t ab;
  longint start;
  longint at;
  longint snoop_at;
  longint last_store;
  longint last_plain;
  longint event_at;
  int tbegin = 0;
  int ending_ticket = 0;
  int last_ticket;
  int s;
  int t;
  int o;
  bit committed;
  bit aborted;
  bit conflict;
  bit ended_first;
  bit tx_after;
  bit tx_maybe;
  bit copy_pushed;
  bit bad = 1'b0;
  bit expect_data;
  logic [1:0] expect_state;
  string kind = "SnpInvalidate";
  string anchor_note = "";
  string ending_name = "no end";
  string where;
  fwd_runs++;
  if (snoop_op == `RBH_SNP_SHARED) kind = "SnpShared";
  if (early) anchor_note = " from the last plain store";
  if (ending == FWD_COMMIT) ending_name = "TCOMMIT";
  if (ending == FWD_ABORT) ending_name = "TABORT";
  begin_test();
  abort_any_ok[h] = 1'b1;

  // Bring X in clean and Y dirty
  fill_lines('{x}, 0, h);
  if (script == FWD_OTHER_LINE) fill_lines('{y}, 1, h);
  if (script == FWD_SAME_SET) fill_lines('{w}, 0, h);
  neighbour_base = arch_line(w);
  base_line = arch_line(x);
  hold_wb_acks = hold;

  // Present the script on consecutive cycles
  start = cyc + 4;
  at = start;
  foreach (plain_codes[i]) begin
    plain.push_back(fwd_store(h, x, plain_codes[i], 0, at++));
    if (script == FWD_SAME_SET) neighbour.push_back(fwd_store(h, w, plain_codes[i], 0, at++));
  end
  last_ticket = script == FWD_SAME_SET ? neighbour[neighbour.size()-1].ticket : plain[plain.size()-1].ticket;
  last_plain = at - 1;
  if (script != FWD_PLAIN) begin
    tbegin = command(h, `RBH_CMD_TBEGIN, 0, at++);
    foreach (tx_codes[i]) begin
      st = fwd_store(h, script == FWD_SAME_LINE ? x : y, tx_codes[i], 1, at++);
      last_ticket = st.ticket;
      if (script == FWD_SAME_LINE) txs.push_back(st);
    end
  end
  last_store = at - 1;
  snoop_at = (early ? last_plain : last_store) + offset;
  s = snoop_send(snoop_op, x, snoop_at);
  if (ending != FWD_NONE)
    ending_ticket = command(h, ending == FWD_COMMIT ? `RBH_CMD_TCOMMIT : `RBH_CMD_TABORT, 8'h2c,
                            snoop_at + end_offset);

  // Wait for the snoop and the end of the transaction
  wait_accepted(last_ticket, 400);
  wait_snoop(s);
  sr = snoops[s];
  if (ending != FWD_NONE) begin
    wait_accepted(ending_ticket, 400);
    for (int i = 0; i < 400 && commit_log[h].size() == 0 && abort_log[h].size() == 0; i++) tick();
  end
  tick(8);
  committed = commit_log[h].size() != 0;
  aborted = abort_log[h].size() != 0;
  if (aborted) ab = abort_log[h][0];
  event_at = committed ? commit_log[h][0] : aborted ? ab.cycle : 0;
  conflict = aborted && ab.cause == `RBH_CAUSE_CONFLICT;
  ended_first = (committed || aborted) && sr.sent >= event_at - 3;
  where = $sformatf("hart %0d script %0d %s offset %0d%s (accepted %0d after the last store), %s %0d, line %h",
                    h, script, kind, offset, anchor_note, sr.sent - acc_cycle[last_ticket], ending_name, end_offset, x);
  if (acc_cycle[last_ticket] != last_store || sr.sent != snoop_at) fwd_shifted++;

  // Check the ending
  if (ending == FWD_COMMIT && acc_cycle[ending_ticket] < acc_cycle[last_ticket]) begin
    fwd_fail($sformatf("%s: the script was not presented as planned, TCOMMIT in %0d before the last store in %0d",
                       where, acc_cycle[ending_ticket], acc_cycle[last_ticket]));
    bad = 1'b1;
  end
  if (ending != FWD_NONE && !committed && !aborted) begin
    fwd_fail($sformatf("%s: no commit or abort event", where));
    bad = 1'b1;
  end
  if (ending == FWD_ABORT && committed) begin
    fwd_fail($sformatf("%s: commit after TABORT", where));
    bad = 1'b1;
  end
  if (aborted && !conflict && !(ab.cause == `RBH_CAUSE_EXPLICIT && ending == FWD_ABORT && ab.code == 8'h2c)) begin
    fwd_fail($sformatf("%s: abort cause %0d code %h", where, ab.cause, ab.code));
    bad = 1'b1;
  end
  if (aborted && !conflict && ending == FWD_ABORT && ab.cycle != acc_cycle[ending_ticket] + 2) begin
    fwd_fail($sformatf("%s: TABORT accepted in %0d, abort event in %0d", where, acc_cycle[ending_ticket], ab.cycle));
    bad = 1'b1;
  end

  // Order the transactional stores of X against the snoop
  tx_after = 1'b0;
  tx_maybe = 1'b0;
  foreach (txs[i]) begin
    o = fwd_order(txs[i].ticket, sr.sent);
    if (o == FWD_AFTER_SNOOP) tx_after = 1'b1;
    if (o != FWD_BEFORE_SNOOP) tx_maybe = 1'b1;
  end
  clean = fwd_apply_all(base_line, plain);
  own = plain;
  foreach (plain[i]) order.push_back(fwd_order(plain[i].ticket, sr.sent));
  copy_pushed = 1'b0;

  // Work out the answer that the snoop must give
  if (conflict) begin
    // A snoop that meets the live write set gets exactly the clean copy
    fwd_seen_conflict++;
    if (script != FWD_SAME_LINE || ab.line != x || ab.cycle != sr.sent + 4 || !tx_maybe) begin
      fwd_fail($sformatf("%s: conflict abort on line %h in %0d, snoop accepted in %0d", where, ab.line, ab.cycle,
                         sr.sent));
      bad = 1'b1;
    end
    expect_state = `RBH_ST_I;
    expect_data = hold;
    foreach (order[i]) order[i] = FWD_AFTER_SNOOP;
    foreach (txs[i]) begin
      own.push_back(txs[i]);
      order.push_back(FWD_BEFORE_SNOOP);
    end
  end else if (ended_first && committed) begin
    // A committed line answers with every store
    fwd_seen_committed++;
    expect_state = snoop_op == `RBH_SNP_SHARED ? `RBH_ST_S : `RBH_ST_I;
    expect_data = 1'b1;
    foreach (txs[i]) begin
      own.push_back(txs[i]);
      order.push_back(FWD_AFTER_SNOOP);
    end
  end else begin
    // A line outside a live write set answers with the stores ordered before the snoop
    if (ended_first) fwd_seen_aborted++;
    else fwd_seen_live++;
    if (!ended_first && tx_after) begin
      fwd_fail($sformatf("%s: snoop accepted after a transactional store response of the line, no conflict abort",
                         where));
      bad = 1'b1;
    end
    expect_state = snoop_op == `RBH_SNP_SHARED ? `RBH_ST_S : `RBH_ST_I;
    expect_data = 1'b1;
    foreach (txs[i]) begin
      own.push_back(txs[i]);
      order.push_back(FWD_BEFORE_SNOOP);
    end
  end

  // Close the transaction and let the write-backs finish
  if (hart_state[h] == HS_ABORTED) txn(h, `RBH_CMD_TACK);
  tick(4);
  release_wb_acks();
  wait_quiet();
  copy_pushed = count_req(`RBH_REQ_WB_KEEP, x) != 0;

  // An aborted write-set line is gone, so its clean copy answers I, or
  // nothing once the home has taken the copy
  if (ended_first && aborted && copy_pushed) begin
    expect_state = `RBH_ST_I;
    expect_data = hold;
  end

  // Check the snoop answer
  if (sr.state != expect_state || (expect_data && !sr.has_data)) begin
    fwd_fail($sformatf("%s: answered state %0d data %0d, expected state %0d data %0d", where, sr.state, sr.has_data,
                       expect_state, expect_data));
    bad = 1'b1;
  end
  if (sr.has_data && !fwd_line_legal(base_line, own, order, sr.data)) begin
    fwd_fail($sformatf("%s: snoop data %h is no line of the stores ordered before the snoop", where, sr.data));
    fwd_show(sr.data, conflict ? clean : fwd_apply_all(base_line, own), "expected");
    bad = 1'b1;
  end

  // Read X back and take it to memory
  for (int d = 0; d < 8; d++) t = load(h, ad(x, d));
  wait_quiet();
  snoop_now(`RBH_SNP_INVALIDATE, x, sr);
  wait_quiet();
  expect_final = committed ? fwd_apply_all(clean, txs) : clean;
  seen = mem_get(x);
  if (seen != expect_final || seen != arch_line(x)) begin
    fwd_fail($sformatf("%s: memory of the line holds %h at the end, expected %h", where, seen, expect_final));
    fwd_show(seen, expect_final, "expected");
    bad = 1'b1;
  end

  // Check the line of the same set that shared the merge buffer
  if (script == FWD_SAME_SET) begin
    for (int d = 0; d < 8; d++) t = load(h, ad(w, d));
    wait_quiet();
    snoop_now(`RBH_SNP_INVALIDATE, w, sr);
    wait_quiet();
    expect_final = fwd_apply_all(neighbour_base, neighbour);
    seen = mem_get(w);
    if (seen != expect_final || seen != arch_line(w)) begin
      fwd_fail($sformatf("%s: memory of line %h of the same set holds %h at the end, expected %h", where, w, seen,
                         expect_final));
      fwd_show(seen, expect_final, "expected");
      bad = 1'b1;
    end
  end
  if (bad) fwd_bad_runs++;
  hold_wb_acks = 1'b0;
endtask

// Byte enables of 1, 2, 4 and 8 bytes on several doublewords, and on one
int fwd_plain_spread[$] = '{'h201, 'h20c, 'h2f0, 'h5ff, 'h530, 'h080};
int fwd_tx_spread[$] = '{'h20c, 'h603, 'h5f0, 'h101};
int fwd_plain_one_dw[$] = '{'h301, 'h3c0, 'h30c, 'h3ff, 'h330, 'h302};
int fwd_tx_one_dw[$] = '{'h30f, 'h380, 'h3f0};
int fwd_tx_other[$] = '{'h30f, 'h2ff};

function automatic void fwd_reset_counts();
  fwd_bad_runs = 0;
  fwd_shifted = 0;
  fwd_seen_live = 0;
  fwd_seen_conflict = 0;
  fwd_seen_committed = 0;
  fwd_seen_aborted = 0;
endfunction

task automatic fwd_report(string what);
  $display("[%0d] %s: %0d runs so far, %0d bad, %0d shifted from the plan, snoops seeing the line live %0d, in conflict %0d, committed %0d, aborted %0d",
           cyc, what, fwd_runs, fwd_bad_runs, fwd_shifted, fwd_seen_live, fwd_seen_conflict, fwd_seen_committed,
           fwd_seen_aborted);
endtask

// Sweep the snoop over the offsets, and the ending around the snoop
// The ending never comes before the last store. A snoop too early for
// every ending offset gets one run with the ending beside the last store.
task automatic fwd_sweep(int script, int ending, int end_first, int end_last, int plain_codes[$], int tx_codes[$],
                         bit hold = 1, bit early = 0);
  int lead = early ? 1 + tx_codes.size() : 0;
  string anchor_note = "";
  if (early) anchor_note = " from the last plain store";
  for (int h = 0; h < NH; h++)
    for (int op = 0; op < 2; op++) begin
      for (int offset = 0; offset <= 20; offset++) begin
        if (offset + end_last < lead)
          fwd_run(h, script, op[0], offset, ending, lead - offset, hold, plain_codes, tx_codes, early);
        for (int end_offset = end_first; end_offset <= end_last; end_offset++)
          if (offset + end_offset >= lead)
            fwd_run(h, script, op[0], offset, ending, end_offset, hold, plain_codes, tx_codes, early);
      end
      fwd_report($sformatf("hart %0d script %0d ending %0d snoop %0d%s", h, script, ending, op, anchor_note));
    end
endtask

// Plain stores to X alone or beside stores to a line of its set, and plain
// stores beside transactional stores to another line
task automatic test_snoop_fwd_sweep();
  fwd_reset_counts();
  fwd_sweep(FWD_PLAIN, FWD_NONE, 0, 0, fwd_plain_spread, fwd_tx_spread);
  fwd_sweep(FWD_PLAIN, FWD_NONE, 0, 0, fwd_plain_one_dw, fwd_tx_one_dw);
  fwd_sweep(FWD_SAME_SET, FWD_NONE, 0, 0, fwd_plain_spread, fwd_tx_spread);
  fwd_sweep(FWD_SAME_SET, FWD_NONE, 0, 0, fwd_plain_one_dw, fwd_tx_one_dw);
  fwd_sweep(FWD_OTHER_LINE, FWD_COMMIT, -4, 4, fwd_plain_spread, fwd_tx_other);
  fwd_sweep(FWD_OTHER_LINE, FWD_ABORT, -4, 4, fwd_plain_one_dw, fwd_tx_other);
  check(fwd_seen_live > 0 && fwd_seen_committed > 0 && fwd_seen_aborted > 0,
        "the sweep did not reach every order of snoop and transaction end");
  flush_check();
  end_checks();
endtask

// Transactional stores to the snooped line, ended by TCOMMIT
task automatic test_snoop_fwd_commit_sweep();
  fwd_reset_counts();
  fwd_sweep(FWD_SAME_LINE, FWD_COMMIT, -4, 4, fwd_plain_spread, fwd_tx_spread);
  fwd_sweep(FWD_SAME_LINE, FWD_COMMIT, -4, 4, fwd_plain_one_dw, fwd_tx_one_dw);
  fwd_sweep(FWD_SAME_LINE, FWD_COMMIT, -2, 2, fwd_plain_spread, fwd_tx_spread, 1, 1);
  check(fwd_seen_conflict > 0 && fwd_seen_committed > 0 && fwd_seen_live > 0,
        "the sweep did not reach a snoop ahead of the transactional stores, a conflict and a commit");
  flush_check();
  end_checks();
endtask

// Transactional stores to the snooped line, ended by TABORT, with the clean
// copy held and with it free to complete
task automatic test_snoop_fwd_abort_sweep();
  fwd_reset_counts();
  fwd_sweep(FWD_SAME_LINE, FWD_ABORT, -4, 4, fwd_plain_spread, fwd_tx_spread);
  fwd_sweep(FWD_SAME_LINE, FWD_ABORT, -2, 2, fwd_plain_one_dw, fwd_tx_one_dw, 0);
  fwd_sweep(FWD_SAME_LINE, FWD_ABORT, -2, 2, fwd_plain_one_dw, fwd_tx_one_dw, 1, 1);
  check(fwd_seen_conflict > 0 && fwd_seen_aborted > 0 && fwd_seen_live > 0,
        "the sweep did not reach a snoop ahead of the transactional stores, a conflict and an abort");
  flush_check();
  end_checks();
endtask

`DIR_TEST(snoop_fwd_sweep)
`DIR_TEST(snoop_fwd_commit_sweep)
`DIR_TEST(snoop_fwd_abort_sweep)
