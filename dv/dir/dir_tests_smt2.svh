// Two-hart arbitration and shared MSHR entries

// Both harts present a load and a store in every cycle
task automatic test_smt2_round_robin();
  localparam int N = 2000;
  logic [37:0] lines[2][2][$];
  int ld_tickets[2][$];
  int st_tickets[2][$];
  int owner[longint];
  longint first_cycle;
  longint last_cycle;
  int bad;
  int t;
  begin_test();
  for (int h = 0; h < 2; h++)
    for (int i = 0; i < 16; i++) begin
      lines[h][0].push_back(ln(1040 + 16 * h + i, 8 * i + h));
      lines[h][1].push_back(ln(1080 + 16 * h + i, 8 * i + 2 + h));
    end

  // Hart 0 goes first after reset
  first_cycle = cyc + 3;
  for (int h = 0; h < 2; h++) begin
    ld_tickets[h].push_back(load(h, ad(lines[h][0][0], 0), 8'hff, 0, 0, first_cycle));
    st_tickets[h].push_back(store(h, ad(lines[h][1][0], 0), rnd64(), 8'hff, 0, 0, first_cycle));
  end
  wait_quiet();
  check(acc_cycle[ld_tickets[0][0]] < acc_cycle[ld_tickets[1][0]], "hart 1 load accepted first after reset");
  check(acc_cycle[st_tickets[0][0]] < acc_cycle[st_tickets[1][0]], "hart 1 store accepted first after reset");
  for (int h = 0; h < 2; h++) begin
    fill_lines(lines[h][0], 0, h);
    fill_lines(lines[h][1], 1, h);
    ld_tickets[h].delete();
    st_tickets[h].delete();
  end

  // Stream from both harts in every cycle
  // Hart 1 made the last transfers of the fill with hart 0 idle, so it holds
  // both turns and goes first.
  first_cycle = cyc + 4;
  for (int k = 0; k < N; k++)
    for (int h = 0; h < 2; h++) begin
      ld_tickets[h].push_back(load(h, ad(lines[h][0][$urandom_range(15, 0)], $urandom_range(7, 0)), rnd_be(), 0,
                                   0, first_cycle));
      st_tickets[h].push_back(store(h, ad(lines[h][1][$urandom_range(15, 0)], $urandom_range(7, 0)), rnd64(),
                                    8'hff, 0, 0, first_cycle));
    end
  $display("[%0d] %0d loads and %0d stores per hart from cycle %0d", cyc, N, N, first_cycle);
  wait_core(N * 8);

  // One transfer per channel and cycle, alternating between the harts
  for (int channel = 0; channel < 2; channel++) begin
    owner.delete();
    bad = 0;
    last_cycle = 0;
    for (int h = 0; h < 2; h++)
      for (int i = 0; i < N; i++) begin
        longint c = acc_cycle[channel == 0 ? ld_tickets[h][i] : st_tickets[h][i]];
        if (owner.exists(c)) bad++;
        owner[c] = h;
        if (c > last_cycle) last_cycle = c;
      end
    for (longint c = first_cycle; c <= last_cycle; c++) begin
      if (!owner.exists(c) || (c > first_cycle && owner.exists(c - 1) && owner[c - 1] == owner[c])) begin
        if (bad < 4) $display("  %s channel: cycle %0d has no transfer or repeats a hart", channel ? "store" : "load", c);
        bad++;
      end
    end
    check(owner[first_cycle] == 1 && bad == 0, $sformatf("%s channel: %0d cycles break the alternation",
                                                       channel ? "store" : "load", bad));
    measure(channel ? "smt2_store_throughput" : "smt2_load_throughput",
            $sformatf("%.4f", real'(2 * N) / real'(last_cycle - first_cycle + 1)), "1.0000",
            last_cycle == first_cycle + 2 * N - 1);
  end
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
