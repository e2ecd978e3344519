// Two-hart arbitration and shared MSHR entries

// Both harts present a load and a store in every cycle
task automatic test_smt2_round_robin();
  localparam int N = 2000;
  string channels[2] = '{"load", "store"};
  logic [37:0] lines[2][2][$];
  int tickets[2][2][$];
  int presented[2];
  int owner[longint];
  longint first_cycle;
  longint entry;
  int bad_accept;
  int bad_entry;
  begin_test();
  for (int h = 0; h < 2; h++)
    for (int i = 0; i < 16; i++) begin
      lines[h][0].push_back(ln(1040 + 16 * h + i, 8 * i + h));
      lines[h][1].push_back(ln(1080 + 16 * h + i, 8 * i + 2 + h));
    end

  // Present one load and one store of each hart in the first cycles after reset
  first_cycle = cyc + 3;
  for (int h = 0; h < 2; h++) begin
    tickets[h][0].push_back(load(h, ad(lines[h][0][0], 0), 8'hff, 0, 0, first_cycle));
    tickets[h][1].push_back(store(h, ad(lines[h][1][0], 0), rnd64(), 8'hff, 0, 0, first_cycle));
  end
  wait_quiet();
  for (int h = 0; h < 2; h++)
    for (int ch = 0; ch < 2; ch++)
      check(acc_cycle[tickets[h][ch][0]] == first_cycle,
            $sformatf("hart %0d %0s after reset accepted in cycle %0d, presented in %0d", h, channels[ch],
                      acc_cycle[tickets[h][ch][0]], first_cycle));

  // Bring the lines in, loads clean and stores unique
  for (int h = 0; h < 2; h++) begin
    fill_lines(lines[h][0], 0, h);
    fill_lines(lines[h][1], 1, h);
    tickets[h][0].delete();
    tickets[h][1].delete();
  end

  // Stream from both harts in every cycle
  first_cycle = cyc + 4;
  for (int k = 0; k < N; k++)
    for (int h = 0; h < 2; h++) begin
      tickets[h][0].push_back(load(h, ad(lines[h][0][$urandom_range(15, 0)], $urandom_range(7, 0)), rnd_be(), 0,
                                   0, first_cycle));
      tickets[h][1].push_back(store(h, ad(lines[h][1][$urandom_range(15, 0)], $urandom_range(7, 0)), rnd64(),
                                    rnd_be(), 0, 0, first_cycle));
    end
  presented = '{2 * N, 2 * N};
  $display("[%0d] %0d loads and %0d stores per hart from cycle %0d", cyc, N, N, first_cycle);
  watch_stream(first_cycle, N * 8);
  watch_judge("smt2_round_robin", presented);

  // Check acceptances in pairs and entries from the hit latency
  // Every hit responds 3 cycles after entry, which the latency checks above
  // hold to the entry order of the skid rule, so a response dates its entry.
  for (int ch = 0; ch < 2; ch++) begin
    owner.delete();
    bad_accept = 0;
    bad_entry = 0;
    for (int h = 0; h < 2; h++)
      for (int k = 0; k < N; k++) begin
        int ticket = tickets[h][ch][k];
        if (acc_cycle[ticket] != first_cycle + 2 * k) begin
          if (bad_accept < 4)
            $display("  %0s %0d of hart %0d accepted in cycle %0d, expected %0d", channels[ch], k, h,
                     acc_cycle[ticket], first_cycle + 2 * k);
          bad_accept++;
        end
        if (!rsp_cycle.exists(ticket)) begin
          bad_entry++;
          continue;
        end
        entry = rsp_cycle[ticket] - 3;
        if (entry - acc_cycle[ticket] != h || owner.exists(entry)) begin
          if (bad_entry < 4)
            $display("  %0s %0d of hart %0d accepted in cycle %0d entered in %0d", channels[ch], k, h,
                     acc_cycle[ticket], entry);
          bad_entry++;
        end
        owner[entry] = h;
      end

    // Expect hart 0 first, then one entry per cycle alternating between the harts
    for (longint c = first_cycle; c < first_cycle + 4 * N; c++) begin
      int expected = c < first_cycle + 2 * N ? int'(c - first_cycle) % 2 : -1;
      int seen = owner.exists(c) ? owner[c] : -1;
      if (seen != expected) begin
        if (bad_entry < 4)
          $display("  %0s channel: cycle %0d entered hart %0d, expected hart %0d", channels[ch], c, seen, expected);
        bad_entry++;
      end
    end
    $display("%0s channel: %0d acceptances off the paired pattern, %0d entries off the alternation", channels[ch],
             bad_accept, bad_entry);
    check(bad_accept == 0, $sformatf("%0s channel: %0d requests not accepted together with the other hart",
                                     channels[ch], bad_accept));
    check(bad_entry == 0, $sformatf("%0s channel: %0d entries break the alternation from hart 0", channels[ch],
                                    bad_entry));
  end
  wait_quiet();
  flush_check();
  end_checks();
endtask

// Stores of both harts parked in one MSHR, hart 1's store aborts hart 0
task automatic test_smt2_woken_line_invalid();
  logic [37:0] x = ln(1120, 33);
  abort_rec_t r;
  int acks;
  int reads = 0;
  int ids[$];
  int t0;
  int t1;
  int t;
  begin_test();
  hold_reads = 1;
  acks = compack_count;
  txn(0, `RBH_CMD_TBEGIN);
  t0 = store(0, ad(x, 0), rnd64(), 8'hff, 1);
  wait_req(`RBH_REQ_READ_UNIQUE, x);
  t1 = store(1, ad(x, 1), rnd64(), 8'hff);
  wait_accepted(t1);
  tick(4);

  // The fill wakes hart 0's store first, then hart 1's store hits its write set
  expect_abort(0, `RBH_CAUSE_CONFLICT, x);
  release_reads();
  wait_abort(0, 0, r);
  wait_done(t1);
  txn(0, `RBH_CMD_TACK);
  wait_quiet();
  check(rsp_cycle.exists(t1) && !rsp_err[t1], "hart 1 store did not complete");
  check(rsp_cycle.exists(t0) || dropped.exists(t0), "hart 0 store neither answered nor discarded");

  // CompAck, then a new read with the same ID
  foreach (req_log[i]) if (req_log[i].line == x && req_log[i].op <= `RBH_REQ_UPGRADE) ids.push_back(req_log[i].txn);
  $display("[%0d] %0d reads of the line, hart 0 store answered %0d", cyc, ids.size(), rsp_cycle.exists(t0));
  check(compack_count - acks == ids.size(), $sformatf("%0d CompAcks for %0d reads", compack_count - acks, ids.size()));
  if (rsp_cycle.exists(t0)) check(ids.size() == 2, "line invalidated by the abort was not read again");
  if (ids.size() == 2) check(ids[0] == ids[1], "line read again with another ID");
  t = load(1, ad(x, 1));
  t = load(1, ad(x, 0));
  t = load(0, ad(x, 0));
  wait_quiet();
  flush_check();
  end_checks();
endtask

// Hart 1's plain load parks behind hart 0's transactional store miss to one line
// The entry wakes the two harts' requests independently, so either may be
// performed first. Hart 0 must commit exactly when the load came first.
task automatic test_smt2_load_passes_parked_store();
  logic [37:0] x = ln(1160, 37);
  logic [43:0] addr = ad(x, 2);
  abort_rec_t r;
  longint first;
  longint event_cycle;
  int st;
  int ld;
  int t;
  begin_test();
  hold_reads = 1;
  abort_any_ok[0] = 1'b1;

  // Present the store, then the load one cycle later, both missing
  txn(0, `RBH_CMD_TBEGIN);
  first = cyc + 4;
  st = store(0, addr, rnd64(), 8'hff, 1, 0, first);
  ld = load(1, addr, 8'hff, 0, 0, first + 1);
  wait_req(`RBH_REQ_READ_UNIQUE, x);
  wait_accepted(ld);
  tick(6);
  $display("[%0d] store accepted in %0d, load in %0d, read held", cyc, acc_cycle[st], acc_cycle[ld]);
  check(acc_cycle[ld] == acc_cycle[st] + 1, "load not accepted one cycle after the store");
  check(count_req(`RBH_REQ_READ_UNIQUE, x) == 1 && count_req(`RBH_REQ_READ_SHARED, x) == 0,
        "load and store of the line did not share one MSHR");
  check(!rsp_cycle.exists(st) && !rsp_cycle.exists(ld), "store or load answered before the refill");

  // Let the refill wake both requests
  release_reads();
  wait_done(ld);
  wait_done(st);
  tick(8);

  // Commit when no abort came, and judge the outcome by the perform order
  if (abort_log[0].size() == 0) begin
    txn(0, `RBH_CMD_TCOMMIT);
    wait_commit(0, 0, event_cycle);
    $display("[%0d] load performed in %0d, store in %0d, commit event in %0d", cyc, rsp_cycle[ld] - 1,
             rsp_cycle[st] - 1, event_cycle);
    check(rsp_cycle[ld] <= rsp_cycle[st], "hart 0 committed although hart 1's load was performed after its store");
  end else begin
    r = abort_log[0][0];
    txn(0, `RBH_CMD_TACK);
    $display("[%0d] hart 0 aborted in %0d, load performed in %0d", cyc, r.cycle, rsp_cycle[ld] - 1);
    check(r.cause == `RBH_CAUSE_CONFLICT && r.line == x, "hart 0 aborted for another cause or line");
    check(rsp_cycle.exists(st) && rsp_cycle[st] < rsp_cycle[ld],
          "hart 0 aborted although its store was not performed before hart 1's load");
  end

  // Read the line back in both harts
  t = load(0, addr);
  t = load(1, addr);
  wait_quiet();
  flush_check();
  end_checks();
endtask
