// Plain stores ahead of TBEGIN on every path of a store

localparam int X_ABSENT = 0;
localparam int X_SHARED = 1;
localparam int X_DIRTY = 2;

localparam int BY_ABORT = 0;
localparam int BY_COMMIT = 1;

// Options of one script
typedef struct {
  int  setup;
  int  latency;
  int  ending;
  int  offset;
  bit  tight;
  bit  all_busy;
  int  load_code;
  int  other_at;
  int  pipe_busy;
  bit  beside;
} plain_script_t;

function automatic plain_script_t plain_script(int setup, int latency, int ending, int offset);
  plain_script_t s;
  s.setup = setup;
  s.latency = latency;
  s.ending = ending;
  s.offset = offset;
  s.tight = 1'b0;
  s.all_busy = 1'b0;
  s.load_code = -1;
  s.other_at = 0;
  s.pipe_busy = -1;
  s.beside = 1'b0;
  return s;
endfunction

function automatic string setup_name(int setup);
  case (setup)
    X_SHARED: return "shared";
    X_DIRTY: return "dirty";
    default: return "absent";
  endcase
endfunction

// Plain stores of hart h to line X, TBEGIN, transactional stores to X, then TABORT or TCOMMIT
// The plain stores go on consecutive cycles and TBEGIN follows the last one,
// or comes with it when `tight` is set. The transactional stores follow
// TBEGIN on consecutive cycles. TABORT is presented `offset` cycles after
// TBEGIN, and TCOMMIT `offset` cycles after the last transactional store is
// accepted. The other hart stores plain to the doublewords of `others` from
// `other_at` cycles after TBEGIN on, and its doublewords may then hold
// either value in the clean copy, because stores of different harts are
// ordered by the cycles in which they are performed. The clean copy, the
// snoop data, memory and later loads must hold every plain store of hart h,
// and after an abort no transactional byte.
task automatic plain_order_run(int h, logic [37:0] x, plain_script_t s, int plain[$], int txs[$],
                               int others[$]);
  logic [37:0] busy_lines[$];
  logic [37:0] hit_lines[$];
  logic [511:0] start_line;
  logic [511:0] plain_line;
  logic [511:0] other_line;
  logic [511:0] clean;
  logic [63:0] data;
  bit other_dw[8];
  int plain_tickets[$];
  int tx_tickets[$];
  int other_tickets[$];
  int copy;
  int o = NH - 1 - h;
  int tbegin;
  int ending;
  int t;
  bit answered;
  longint base;
  longint at;
  longint tbegin_at;
  longint last_plain_at;
  snoop_rec_t sr;
  string end_name = "TABORT";
  string tbegin_when = "after the last";
  string extras = "";
  if (s.ending == BY_COMMIT) end_name = "TCOMMIT";
  if (s.tight) tbegin_when = "with the last";
  if (s.all_busy) extras = {extras, ", every MSHR busy"};
  if (s.load_code >= 0) extras = {extras, ", older load"};
  if (others.size() != 0) extras = {extras, $sformatf(", other hart from %0d", s.other_at)};
  if (s.pipe_busy >= 0) extras = {extras, $sformatf(", store pipe busy from %0d", s.pipe_busy)};
  if (s.beside) extras = {extras, ", other hart's stores beside"};
  $display("[%0d] hart %0d line %h %s, %0d plain stores, TBEGIN %s, %0d transactional stores, latency %0d, %s at %0d%s",
           cyc, h, x, setup_name(s.setup), plain.size(), tbegin_when, txs.size(), s.latency, end_name, s.offset,
           extras);
  read_lat = s.latency;
  begin_test();
  abort_any_ok[h] = others.size() != 0;

  // Bring X in shared or dirty
  if (s.setup == X_SHARED) begin
    grant_shared[x] = 1'b1;
    t = load(h, ad(x, 0));
    wait_quiet();
    grant_shared.delete(x);
    check(count_req(`RBH_REQ_READ_SHARED, x) == 1, $sformatf("line %h was not read shared", x));
  end
  if (s.setup == X_DIRTY) fill_lines('{x}, 1, h);
  start_line = arch_line(x);

  // Keep every MSHR busy with plain load misses to other sets
  if (s.all_busy) begin
    hold_reads = 1;
    for (int i = 0; i < 16; i++) busy_lines.push_back(ln(x[37:7] + 1 + i, (x[6:0] + 1 + i) % 128));
    foreach (busy_lines[i]) t = load(h, ad(busy_lines[i], 0));
    for (int i = 0; i < 200 && req_log.size() < 16 + (s.setup == X_SHARED); i++) tick();
    check(req_log.size() == 16 + (s.setup == X_SHARED),
          $sformatf("%0d reads sent to make every MSHR busy, expected 16", req_log.size()));
  end

  // Bring in lines for the stores that keep the store pipe busy
  if (s.pipe_busy >= 0) begin
    for (int i = 0; i < 16; i++) hit_lines.push_back(ln(x[37:7] + 1 + i, (x[6:0] + 40 + i) % 128));
    fill_lines(hit_lines, 0, o);
  end

  // Present the older load, the plain stores and TBEGIN
  base = cyc + 4;
  at = base;
  if (s.load_code >= 0) begin
    t = load(h, ad(x, code_dw(s.load_code)), code_be(s.load_code), 0, 0, at);
    at++;
  end
  plain_line = start_line;
  foreach (plain[i]) begin
    data = rnd64();
    plain_tickets.push_back(store(h, ad(x, code_dw(plain[i])), data, code_be(plain[i]), 0, 0, at));
    last_plain_at = at;
    plain_line[64*code_dw(plain[i])+:64] = merge_bytes(plain_line[64*code_dw(plain[i])+:64], data,
                                                       code_be(plain[i]));
    at++;
  end
  if (s.tight) at--;
  tbegin_at = at;
  tbegin = command(h, `RBH_CMD_TBEGIN, 0, tbegin_at);
  foreach (txs[i]) tx_tickets.push_back(store(h, ad(x, code_dw(txs[i])), rnd64(), code_be(txs[i]), 1, 0, at + 1 + i));

  // Store plain from the other hart
  other_line = plain_line;
  foreach (other_dw[d]) other_dw[d] = 1'b0;
  foreach (others[i]) begin
    data = rnd64();
    other_tickets.push_back(store(o, ad(x, code_dw(others[i])), data, code_be(others[i]), 0, 0,
                                  tbegin_at + s.other_at + i));
    other_dw[code_dw(others[i])] = 1'b1;
    other_line[64*code_dw(others[i])+:64] = merge_bytes(other_line[64*code_dw(others[i])+:64], data,
                                                        code_be(others[i]));
  end

  // Present stores of the other hart to another line from the last plain store on
  // One store of each pair then waits in the skid register. The earlier
  // plain stores go alone, because the cycle after a wait closes the store
  // port and would let TBEGIN overtake them.
  if (s.beside)
    for (longint c = last_plain_at; c <= at + txs.size(); c++)
      t = store(o, ad(ln(x[37:7] + 77, x[6:0]), c % 8), rnd64(), 8'hff, 0, 0, c);

  // Keep the store pipe busy with partial stores to one bank, from the other hart where there is one
  if (s.pipe_busy >= 0)
    for (int i = 0; i < 48; i++) t = store(o, ad(hit_lines[i % 16], 2), rnd64(), 8'h0f, 0, 0, base + s.pipe_busy + i);

  // End the transaction
  if (s.ending == BY_COMMIT) begin
    follow_ticket = tx_tickets[tx_tickets.size() - 1];
    follow_hart = h;
    follow_gap = s.offset;
    follow_store = 1'b0;
  end else begin
    ending = command(h, `RBH_CMD_TABORT, 8'h5a, tbegin_at + s.offset);
  end

  // Free the MSHRs once the script is in
  if (s.all_busy) begin
    until_cycle(at + txs.size() + 20);
    release_reads();
  end

  // Wait for the outcome and return to idle
  for (int i = 0; i < 4000 && abort_log[h].size() == 0 && commit_log[h].size() == 0; i++) tick();
  follow_ticket = 0;
  check(abort_log[h].size() + commit_log[h].size() == 1,
        $sformatf("hart %0d: %0d aborts and %0d commits, expected one outcome", h, abort_log[h].size(),
                  commit_log[h].size()));
  if (s.ending == BY_COMMIT && others.size() == 0)
    check(commit_log[h].size() == 1, $sformatf("hart %0d: transaction did not commit", h));
  wait_core();
  if (hart_state[h] == HS_ABORTED) txn(h, `RBH_CMD_TACK);

  // Confirm the scripted order at the port
  foreach (plain_tickets[i])
    check(acc_cycle[plain_tickets[i]] <= acc_cycle[tbegin],
          $sformatf("plain store %0d accepted in %0d, after TBEGIN in %0d", i, acc_cycle[plain_tickets[i]],
                    acc_cycle[tbegin]));
  foreach (tx_tickets[i])
    check(acc_cycle[tx_tickets[i]] > acc_cycle[tbegin],
          $sformatf("transactional store %0d accepted in %0d, not after TBEGIN in %0d", i,
                    acc_cycle[tx_tickets[i]], acc_cycle[tbegin]));
  wait_quiet();
  foreach (other_tickets[i])
    $display("[%0d] hart %0d store %0d accepted in %0d, answered in %0d", cyc, o, i, acc_cycle[other_tickets[i]],
             rsp_cycle[other_tickets[i]]);

  // Check the clean copy of X against the plain stores
  answered = 1'b0;
  foreach (tx_tickets[i]) if (rsp_cycle.exists(tx_tickets[i])) answered = 1'b1;
  if (answered) for (int i = 0; i < 400 && find_wb(`RBH_REQ_WB_KEEP, x) < 0; i++) tick();
  copy = find_wb(`RBH_REQ_WB_KEEP, x);
  if (answered)
    check(copy >= 0, $sformatf("hart %0d: a transactional store to dirty line %h answered without a clean copy", h,
                               x));
  if (copy >= 0) begin
    clean = wb_log[copy].data;
    for (int d = 0; d < 8; d++) begin
      logic [63:0] got = clean[64*d+:64];
      bit ok = got == plain_line[64*d+:64] || (other_dw[d] && got == other_line[64*d+:64]);
      check(ok, $sformatf("hart %0d: clean copy of line %h sent in %0d holds %h in dw %0d, expected %h", h, x,
                          wb_log[copy].cycle, got, d, other_dw[d] ? other_line[64*d+:64] : plain_line[64*d+:64]));
    end
  end

  // Snoop X as another agent's read would, then check memory
  snoop_now(`RBH_SNP_SHARED, x, sr);
  if (sr.has_data)
    check(sr.data == arch_line(x), $sformatf("hart %0d: SnpShared of line %h returned %h, expected %h", h, x,
                                             sr.data, arch_line(x)));
  wait_quiet();
  check(mem_get(x) == arch_line(x), $sformatf("hart %0d: memory of line %h after the %s holds %h, expected %h",
                                               h, x, abort_log[h].size() != 0 ? "abort" : "commit", mem_get(x),
                                               arch_line(x)));

  // Read X back with plain loads of both harts
  for (int d = 0; d < 8; d++) t = load(h, ad(x, d));
  if (NH > 1) for (int d = 0; d < 8; d++) t = load(o, ad(x, d));
  wait_quiet();
  read_lat = 3;
endtask

// Two plain stores to doubleword 2 and transactional stores to doublewords 3 and 2
task automatic plain_order_pair(int h, logic [37:0] x, plain_script_t s);
  int none[$];
  plain_order_run(h, x, s, '{'h2ff, 'h20f}, '{'h3ff, 'h294}, none);
endtask

// TABORT at every offset after TBEGIN up to past the refill
task automatic test_plain_store_tbegin_abort_sweep();
  int latencies[$] = '{0, 1, 2, 3, 4, 6, 8, 10, 13, 16, 20, 24, 28, 33, 38, 44, 50, 55, 60};
  for (int h = 0; h < NH; h++)
    foreach (latencies[i])
      for (int offset = 1; offset <= latencies[i] + 24; offset++)
        plain_order_pair(h, ln(7000 + 100 * h + i, 40 + offset % 64), plain_script(X_ABSENT, latencies[i], BY_ABORT,
                                                                       offset));
  flush_check();
  end_checks();
endtask

// TCOMMIT at every offset after the last transactional store up to past the refill
task automatic test_plain_store_tbegin_commit_sweep();
  int latencies[$] = '{0, 1, 2, 3, 4, 6, 8, 10, 13, 16, 20, 24, 28, 33, 38, 44, 50, 55, 60};
  for (int h = 0; h < NH; h++)
    foreach (latencies[i])
      for (int offset = 1; offset <= latencies[i] + 20; offset++)
        plain_order_pair(h, ln(7400 + 100 * h + i, 40 + offset % 64), plain_script(X_ABSENT, latencies[i], BY_COMMIT,
                                                                       offset));
  flush_check();
  end_checks();
endtask

// Plain stores to a shared line, so that they wait for their Upgrade
task automatic test_plain_store_tbegin_upgrade();
  int latencies[$] = '{0, 1, 2, 3, 4, 6, 8, 10, 13, 16, 20, 24, 28, 33, 38, 44, 50, 55, 60};
  for (int h = 0; h < NH; h++)
    foreach (latencies[i])
      for (int offset = 1; offset <= latencies[i] + 20; offset += 3) begin
        plain_order_pair(h, ln(7800 + 100 * h + i, 50 + offset % 64), plain_script(X_SHARED, latencies[i], BY_ABORT,
                                                                       offset));
        plain_order_pair(h, ln(7850 + 100 * h + i, 50 + offset % 64), plain_script(X_SHARED, latencies[i],
                                                                       BY_COMMIT, offset));
      end
  flush_check();
  end_checks();
endtask

// One plain store accepted with TBEGIN, on an absent, shared or dirty line
task automatic test_plain_store_tbegin_same_cycle();
  plain_script_t s;
  int none[$];
  int latencies[$] = '{0, 3, 10, 20, 40, 60};
  for (int h = 0; h < NH; h++)
    for (int setup = X_ABSENT; setup <= X_DIRTY; setup++)
      foreach (latencies[i])
        for (int ending = BY_ABORT; ending <= BY_COMMIT; ending++)
          for (int offset = 1; offset <= 9; offset += 4) begin
            s = plain_script(setup, latencies[i], ending, offset);
            s.tight = 1'b1;
            plain_order_run(h, ln(8200 + 200 * h + 40 * setup + 2 * i + ending, 60 + offset), s, '{'h2ff},
                            '{'h2f0, 'h3ff}, none);
            plain_order_run(h, ln(8200 + 200 * h + 40 * setup + 2 * i + ending, 70 + offset), s, '{'h20f},
                            '{'h3ff, 'h2ff}, none);
          end
  flush_check();
  end_checks();
endtask

// Plain stores held for a free MSHR or MSHR slot, transactional stores to other doublewords
task automatic test_plain_store_tbegin_held_other_dw();
  plain_script_t s;
  int none[$];
  for (int h = 0; h < NH; h++)
    for (int ending = BY_ABORT; ending <= BY_COMMIT; ending++)
      for (int offset = 1; offset <= 40; offset += 3) begin
        s = plain_script(X_ABSENT, 30, ending, offset);
        plain_order_run(h, ln(8700 + 100 * h + 50 * ending, 80 + offset % 40), s,
                        '{'h2ff, 'h0ff, 'h1ff, 'h4ff, 'h5ff, 'h20f}, '{'h6ff, 'h7ff}, none);
        s.all_busy = 1'b1;
        plain_order_run(h, ln(8710 + 100 * h + 50 * ending, 80 + offset % 40), s, '{'h2ff, 'h20f}, '{'h3ff, 'h6ff},
                        none);
      end
  flush_check();
  end_checks();
endtask

// Plain store behind an older plain load of its bytes, parked or replayed
task automatic test_plain_store_tbegin_behind_load();
  plain_script_t s;
  int none[$];
  int latencies[$] = '{0, 5, 20, 40, 60};
  for (int h = 0; h < NH; h++)
    foreach (latencies[i])
      for (int ending = BY_ABORT; ending <= BY_COMMIT; ending++)
        for (int offset = 1; offset <= latencies[i] + 20; offset += 5)
          for (int busy = 0; busy <= 1; busy++) begin
            s = plain_script(X_ABSENT, latencies[i], ending, offset);
            s.load_code = 'h2ff;
            s.all_busy = busy;
            plain_order_run(h, ln(9000 + 100 * h + 10 * i + 2 * ending + busy, 90 + offset % 30), s, '{'h20f},
                            '{'h3ff, 'h2f0}, none);
          end
  flush_check();
  end_checks();
endtask

// Plain stores that merge in the store merge buffer of a dirty line, transactional stores beside them
task automatic test_plain_store_tbegin_merge();
  plain_script_t s;
  int none[$];
  for (int h = 0; h < NH; h++)
    for (int ending = BY_ABORT; ending <= BY_COMMIT; ending++)
      for (int offset = 1; offset <= 12; offset++)
        for (int tight = 0; tight <= 1; tight++) begin
          s = plain_script(X_DIRTY, 3, ending, offset);
          s.tight = tight;
          plain_order_run(h, ln(9400 + 100 * h + 50 * ending + tight, 100 + offset), s,
                          '{'h201, 'h202, 'h204, 'h508}, '{'h210, 'h5ff, 'h2ff}, none);
        end
  flush_check();
  end_checks();
endtask

// Woken stores of X that meet partial stores to one bank around the refill
task automatic test_plain_store_tbegin_busy_pipe();
  plain_script_t s;
  int latencies[$] = '{0, 10, 20, 40, 60};
  for (int h = 0; h < NH; h++)
    foreach (latencies[i])
      for (int ending = BY_ABORT; ending <= BY_COMMIT; ending++)
        for (int start = 0; start <= latencies[i] + 16; start += 4) begin
          s = plain_script(X_ABSENT, latencies[i], ending, ending == BY_COMMIT ? 2 : latencies[i] + 12);
          s.pipe_busy = start;
          plain_order_pair(h, ln(9500 + 100 * h + 10 * i + ending, start + 2), s);
        end
  flush_check();
  end_checks();
endtask

// Stores of one hart to X beside stores of the other hart to another line
task automatic test_smt2_plain_store_tbegin_skid_sweep();
  plain_script_t s;
  int none[$];
  int latencies[$] = '{0, 3, 10, 20, 40, 60};
  for (int h = 0; h < NH; h++)
    foreach (latencies[i])
      for (int ending = BY_ABORT; ending <= BY_COMMIT; ending++)
        for (int offset = 1; offset <= latencies[i] + 20; offset += 3)
          for (int tight = 0; tight <= 1; tight++) begin
            s = plain_script(X_ABSENT, latencies[i], ending, offset);
            s.beside = 1'b1;
            s.tight = tight;
            plain_order_run(h, ln(9900 + 100 * h + 10 * i + 2 * ending + tight, offset % 64), s, '{'h2ff, 'h20f},
                            '{'h3ff, 'h294}, none);
          end
  flush_check();
  end_checks();
endtask

// Plain stores of both harts to one line around one hart's TBEGIN
// The last three starts put the other hart's stores after the refill, on
// the write-set line, before the transaction ends.
task automatic test_smt2_plain_store_tbegin_both_harts();
  plain_script_t s;
  int latencies[$] = '{3, 20, 40};
  int starts[$];
  for (int h = 0; h < NH; h++)
    foreach (latencies[i])
      for (int ending = BY_ABORT; ending <= BY_COMMIT; ending++) begin
        starts = '{-3, -2, -1, 0, 1, 2, 3, 4, 5, 6};
        for (int k = 12; k <= 20; k += 4) starts.push_back(latencies[i] + k);
        foreach (starts[j]) begin
          s = plain_script(X_ABSENT, latencies[i], ending, latencies[i] + 30);
          s.other_at = starts[j];
          plain_order_run(h, ln(9600 + 100 * h + 10 * i + 5 * ending, 110 + j), s, '{'h2ff, 'h20f},
                          '{'h3ff, 'h294}, '{'h5ff, 'h6f0});
          s.setup = X_SHARED;
          plain_order_run(h, ln(9800 + 100 * h + 10 * i + 5 * ending, 110 + j), s, '{'h2ff, 'h20f},
                          '{'h3ff, 'h294}, '{'h50f, 'h7ff});
        end
      end
  flush_check();
  end_checks();
endtask

`DIR_TEST(plain_store_tbegin_abort_sweep)
`DIR_TEST(plain_store_tbegin_commit_sweep)
`DIR_TEST(plain_store_tbegin_upgrade)
`DIR_TEST(plain_store_tbegin_same_cycle)
`DIR_TEST(plain_store_tbegin_held_other_dw)
`DIR_TEST(plain_store_tbegin_behind_load)
`DIR_TEST(plain_store_tbegin_merge)
`DIR_TEST(plain_store_tbegin_busy_pipe)
`ifdef RBH_DIR_SMT2
`DIR_TEST(smt2_plain_store_tbegin_both_harts)
`DIR_TEST(smt2_plain_store_tbegin_skid_sweep)
`endif
