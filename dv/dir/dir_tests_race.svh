// Races around commit, abort and reset

localparam int STORE_CLEAN = 0;
localparam int STORE_DIRTY = 1;
localparam int STORE_WRITTEN = 2;
localparam int STORE_ABSENT = 3;

function automatic int count_wb_from(logic [2:0] op, logic [37:0] line, int from);
  int n = 0;
  for (int i = from; i < wb_log.size(); i++) if (wb_log[i].op == op && wb_log[i].line == line) n++;
  return n;
endfunction

function automatic int first_wb_from(logic [2:0] op, logic [37:0] line, int from);
  for (int i = from; i < wb_log.size(); i++) if (wb_log[i].op == op && wb_log[i].line == line) return i;
  return -1;
endfunction

// Transactional store with TCOMMIT while an allocation and a snoop use the same set
task automatic commit_store_run(int kind, int alloc_offset, int snoop_offset);
  string names[3] = '{"clean", "dirty", "written"};
  logic [37:0] x = ln(930 + kind, 40 + alloc_offset + 12);
  logic [37:0] z = ln(935, x[6:0]);
  logic [37:0] m = ln(936 + kind, x[6:0]);
  logic [37:0] p = ln(937, x[6:0] + 1);
  logic [37:0] fillers[$];
  logic [511:0] clean;
  longint tcommit;
  longint e;
  int s;
  int tc;
  int ts;
  int t;
  int lat;
  $display("[%0d] commit-with-store run: %s line, miss at %0d, snoop at %0d", cyc, names[kind], alloc_offset,
           snoop_offset);
  begin_test();
  for (int i = 0; i < 6; i++) fillers.push_back(ln(940 + i, x[6:0]));
  fill_lines(fillers);
  fill_lines('{x}, kind == STORE_DIRTY);
  fill_lines('{z, p});
  clean = arch_line(x);

  // Open the write set
  txn(0, `RBH_CMD_TBEGIN);
  t = store(0, ad(p, 0), rnd64(), 8'hff, 1);
  if (kind == STORE_WRITTEN) t = store(0, ad(x, 5), rnd64(), 8'hff, 1);
  wait_core();
  tick(4);

  // Present a plain miss, TCOMMIT with a store and a snoop in the set
  tcommit = cyc + 12;
  t = load(0, ad(m, 0), 8'hff, 0, 0, tcommit + alloc_offset);
  tc = command(0, `RBH_CMD_TCOMMIT, 0, tcommit);
  ts = store(0, ad(x, 2), rnd64(), rnd_be(), 1, 0, tcommit);
  s = snoop_send(`RBH_SNP_SHARED, z, tcommit + snoop_offset);
  wait_commit(0, 0, e);
  check(acc_cycle[ts] == tcommit && acc_cycle[tc] == tcommit, "store and TCOMMIT not accepted together");
  lat = int'(e - 1 - tcommit);
  check(lat <= 3, $sformatf("commit point %0d cycles after TCOMMIT", lat));
  wait_snoop(s);
  check_snoop(snoops[s], `RBH_ST_S, 0, '0, "clean neighbour");
  wait_quiet();

  // Check the clean copy against the data from before TBEGIN
  if (kind == STORE_DIRTY) begin
    int k = find_wb(`RBH_REQ_WB_KEEP, x);
    check(k >= 0 && wb_log[k].data == clean, "clean copy missing or not the data from before TBEGIN");
  end else check(find_wb(`RBH_REQ_WB_KEEP, x) < 0, "clean copy pushed for a line clean at TBEGIN");
  t = load(0, ad(x, 2));
  t = load(0, ad(m, 0));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_tx_commit_with_store();
  for (int kind = STORE_CLEAN; kind <= STORE_WRITTEN; kind++)
    for (int alloc = -10; alloc <= 0; alloc++) commit_store_run(kind, alloc, (alloc + 10) % 5 - 2);
endtask

// First transactional stores to dirty lines, once committed and once aborted
task automatic test_tx_clean_copy_push();
  logic [37:0] d[$];
  logic [37:0] c = ln(955, 55);
  logic [511:0] prior[$];
  logic [7:0] masks[4] = '{8'hff, 8'h0f, 8'h80, 8'h3c};
  abort_rec_t r;
  longint e;
  int from;
  int t;
  begin_test();
  for (int i = 0; i < 4; i++) d.push_back(ln(950 + i, 50 + i));
  fill_lines(d, 1);
  fill_lines('{c});
  for (int round = 0; round < 2; round++) begin
    $display("[%0d] clean-copy round: %s", cyc, round == 0 ? "commit" : "abort");
    prior.delete();
    foreach (d[i]) prior.push_back(arch_line(d[i]));
    from = wb_log.size();
    txn(0, `RBH_CMD_TBEGIN);
    foreach (d[i]) t = store(0, ad(d[i], i), rnd64(), masks[i], 1);
    t = store(0, ad(d[0], 7), rnd64(), 8'hff, 1);
    t = store(0, ad(d[2], 3), rnd64(), 8'h01, 1);
    t = store(0, ad(c, 1), rnd64(), 8'hff, 1);
    if (round == 1) begin
      d.push_back(c);
      prior.push_back(arch_line(c));
    end
    wait_core();
    if (round == 0) begin
      txn(0, `RBH_CMD_TCOMMIT);
      wait_commit(0, 0, e);
    end else begin
      t = command(0, `RBH_CMD_TABORT, 8'h21);
      wait_abort(0, 0, r);
      txn(0, `RBH_CMD_TACK);
    end
    wait_quiet();

    // Expect one WriteBackKeep per dirty line, with the data from before TBEGIN
    foreach (d[i]) begin
      int k = first_wb_from(`RBH_REQ_WB_KEEP, d[i], from);
      check(count_wb_from(`RBH_REQ_WB_KEEP, d[i], from) == 1,
            $sformatf("%0d clean copies of line %h", count_wb_from(`RBH_REQ_WB_KEEP, d[i], from), d[i]));
      check(k >= 0 && wb_log[k].data == prior[i], $sformatf("clean copy of line %h is not its data from before TBEGIN", d[i]));
    end
    if (round == 0) check(count_wb_from(`RBH_REQ_WB_KEEP, c, from) == 0, "clean copy pushed for a clean line");

    // Load the committed data, or the data from before TBEGIN after the abort
    foreach (d[i]) for (int w = 0; w < 8; w++) t = load(0, ad(d[i], w));
    if (round == 0) t = load(0, ad(c, 1));
    wait_quiet();
  end
  flush_check();
  end_checks();
endtask

// Credits after reset, under starvation and after traffic
function automatic bit credits_home();
  return have_snp == SNP_SLOTS && have_rsp == RSP_SLOTS && have_dat == DAT_SLOTS;
endfunction

task automatic test_credit_grants();
  logic [37:0] d[$];
  int seqs[$];
  int sent;
  int reqs;
  int t;
  lim_req = 2;
  lim_rsp = 2;
  lim_dat = 2;
  begin_test();
  snoop_bound_check = 0;
  for (int i = 0; i < 8; i++) d.push_back(ln(1010 + i, 100 + i));
  fill_lines(d, 1);
  check(credits_home(), "cache credits not all granted after the fill");

  // Starve RSP-out while snoops arrive
  $display("[%0d] RSP-out starved", cyc);
  starve_rsp = 1;
  foreach (d[i]) seqs.push_back(snoop_send(`RBH_SNP_SHARED, d[i]));
  tick(60);
  sent = 0;
  foreach (seqs[i]) if (snoops[seqs[i]].sent >= 0) sent++;
  check(crd_rsp == 0 && have_snp == 0 && sent >= SNP_SLOTS,
        $sformatf("RSP-out starved: %0d snoops sent, %0d SNP credits left, %0d RSP credits", sent, have_snp, crd_rsp));
  starve_rsp = 0;
  foreach (seqs[i]) wait_snoop(seqs[i], 2000);
  wait_quiet();
  check(credits_home(), "credits not returned after the RSP-out stall");

  // Starve DAT-out while snoops of dirty lines arrive
  $display("[%0d] DAT-out starved", cyc);
  foreach (d[i]) t = store(0, ad(d[i], 2), rnd64());
  wait_quiet();
  starve_dat = 1;
  seqs.delete();
  foreach (d[i]) seqs.push_back(snoop_send(`RBH_SNP_SHARED, d[i]));
  tick(60);
  sent = 0;
  foreach (seqs[i]) if (snoops[seqs[i]].responded && !snoops[seqs[i]].done) sent++;
  check(crd_dat == 0 && sent >= 1, $sformatf("DAT-out starved: %0d snoops wait for data, %0d DAT credits", sent, crd_dat));
  starve_dat = 0;
  foreach (seqs[i]) wait_snoop(seqs[i], 2000);
  wait_quiet();
  check(credits_home(), "credits not returned after the DAT-out stall");

  // Starve REQ while misses wait
  $display("[%0d] REQ starved", cyc);
  starve_req = 1;
  tick(2);
  reqs = req_log.size() + crd_req;
  for (int i = 0; i < 6; i++) t = load(0, ad(ln(1020 + i, 110 + i), 0));
  tick(60);
  check(req_log.size() == reqs, $sformatf("%0d requests sent with %0d credits", req_log.size(), reqs));
  starve_req = 0;
  wait_quiet();

  // Send refills through the four DAT-in credits
  $display("[%0d] refill burst", cyc);
  hold_reads = 1;
  for (int i = 0; i < 8; i++) t = load(0, ad(ln(1030 + i, 120 + i), 0));
  tick(60);
  release_reads();
  wait_quiet();
  check(credits_home(), "credits not returned after the refill burst");
  lim_req = 8;
  lim_rsp = 8;
  lim_dat = 8;
  snoop_bound_check = 1;
  flush_check();
  end_checks();
endtask

// Snoops of both kinds around the commit and the abort of a read or write set
task automatic event_snoop_run(bit aborting, bit write_set, logic op, int offset, int lat);
  logic [37:0] x = ln(960 + 2 * aborting + write_set, 60 + offset + 8);
  logic [511:0] committed;
  abort_rec_t r;
  longint tcmd;
  longint predicted;
  bit conflict = write_set || op == `RBH_SNP_INVALIDATE;
  bit live;
  bit by_snoop;
  int s;
  int t;
  $display("[%0d] event snoop run: %s, %s set, snoop %0d at E%0d", cyc, aborting ? "abort" : "commit",
           write_set ? "write" : "read", op, offset);
  begin_test();
  fill_lines('{x});
  txn(0, `RBH_CMD_TBEGIN);
  if (write_set) t = store(0, ad(x, 2), rnd64(), 8'hff, 1);
  else t = load(0, ad(x, 2), 8'hff, 1);
  wait_core();
  tick(4);

  // Predict the cause, the first request wins and the lower cause in a tie
  tcmd = cyc + 8;
  predicted = tcmd + lat;
  live = offset <= -4;
  by_snoop = conflict && live && (!aborting || predicted + offset + 2 <= tcmd);
  if (by_snoop) expect_abort(0, `RBH_CAUSE_CONFLICT, x, 0, predicted + offset + 6);
  else if (aborting) expect_abort(0, `RBH_CAUSE_EXPLICIT, '0, 8'h3e);
  t = command(0, aborting ? `RBH_CMD_TABORT : `RBH_CMD_TCOMMIT, 8'h3e, tcmd);
  s = snoop_send(op, x, predicted + offset);
  wait_snoop(s);
  tick(12);
  check(acc_cycle[t] == tcmd && snoops[s].sent == predicted + offset, "command or snoop not accepted as planned");
  check(commit_log[0].size() + abort_log[0].size() == 1, "not exactly one commit or abort event");
  if (aborting || by_snoop) begin
    check(abort_log[0].size() == 1, "transaction did not abort");
    if (abort_log[0].size() == 1 && !by_snoop)
      check(abort_log[0][0].cycle == predicted, $sformatf("abort event at %0d, placed for %0d", abort_log[0][0].cycle, predicted));
    txn(0, `RBH_CMD_TACK);
  end else begin
    check(commit_log[0].size() == 1 && commit_log[0][0] == predicted, "commit not at its placed cycle");
  end

  // Check the answer, data only from a committed write set
  committed = arch_line(x);
  if (write_set && !aborting && !by_snoop)
    check_snoop(snoops[s], op == `RBH_SNP_SHARED ? `RBH_ST_S : `RBH_ST_I, 1, committed, "committed write set");
  else if (write_set || op == `RBH_SNP_INVALIDATE) check_snoop(snoops[s], `RBH_ST_I, 0, '0, "untouched");
  else check_snoop(snoops[s], `RBH_ST_S, 0, '0, "read set");
  t = load(0, ad(x, 2));
  wait_quiet();
  flush_check();
  end_checks();
endtask

// Cycles from the command to the event without a snoop
task automatic event_latency(bit aborting, bit write_set, output int lat);
  logic [37:0] x = ln(968 + write_set, 20 + 2 * aborting + write_set);
  abort_rec_t r;
  longint tcmd;
  longint e;
  int t;
  begin_test();
  fill_lines('{x});
  txn(0, `RBH_CMD_TBEGIN);
  if (write_set) t = store(0, ad(x, 2), rnd64(), 8'hff, 1);
  else t = load(0, ad(x, 2), 8'hff, 1);
  wait_core();
  tick(4);
  tcmd = cyc + 8;
  if (aborting) expect_abort(0, `RBH_CAUSE_EXPLICIT, '0, 8'h3e);
  t = command(0, aborting ? `RBH_CMD_TABORT : `RBH_CMD_TCOMMIT, 8'h3e, tcmd);
  if (aborting) begin
    wait_abort(0, 0, r);
    e = r.cycle;
    txn(0, `RBH_CMD_TACK);
  end else wait_commit(0, 0, e);
  lat = int'(e - tcmd);
  check(lat <= (aborting ? 6 : 4), $sformatf("event %0d cycles after the command", lat));
  $display("[%0d] %s of a %s set: event %0d cycles after the command", cyc, aborting ? "abort" : "commit",
           write_set ? "write" : "read", lat);
  wait_quiet();
endtask

task automatic test_snoop_event_cycle_sets();
  int lat;
  for (int aborting = 0; aborting < 2; aborting++)
    for (int write_set = 0; write_set < 2; write_set++) begin
      event_latency(aborting, write_set, lat);
      for (int op = 0; op < 2; op++)
        for (int offset = -6; offset <= 1; offset++) event_snoop_run(aborting, write_set, op, offset, lat);
    end
endtask

// Reset while a write-back, a snoop answer or a fill is in flight, then requests in the first cycle
localparam int FLIGHT_WB_DATA = 0;
localparam int FLIGHT_WB_ACK = 1;
localparam int FLIGHT_SNP_RSP = 2;
localparam int FLIGHT_SNP_DATA = 3;
localparam int FLIGHT_FILL_BEAT = 4;
localparam int FLIGHT_FILL_DONE = 5;

task automatic reset_flight_run(int kind, int cycles);
  string names[6] = '{"WriteBack data", "WriteBack acknowledgment", "SnpResp", "snoop data", "second refill beat",
                      "refilled line"};
  logic [37:0] x = ln(1040 + kind, 30 + kind);
  logic [37:0] y = ln(1047, 30 + kind);
  logic [37:0] q = ln(1048, 40 + kind);
  longint first;
  longint e;
  int reqs;
  int s;
  int tl;
  int t;
  $display("[%0d] reset run: %s in flight, reset for %0d cycles", cyc, names[kind], cycles);
  lim_rsp = kind == FLIGHT_SNP_RSP ? 1 : 8;
  lim_dat = kind == FLIGHT_SNP_DATA || kind == FLIGHT_WB_DATA ? 2 : 8;
  begin_test();
  if (kind <= FLIGHT_SNP_DATA) fill_lines('{x, y}, 1);

  // Bring the message into flight
  case (kind)
    FLIGHT_WB_DATA, FLIGHT_WB_ACK: begin
      if (kind == FLIGHT_WB_DATA) begin
        starve_dat = 1;
        s = snoop_send(`RBH_SNP_SHARED, y);
        wait_snoop(s);
      end else hold_wb_acks = 1;
      for (int i = 0; i < 8; i++) t = load(0, ad(ln(1050 + i, x[6:0]), 0));
      wait_req(`RBH_REQ_WB_RELEASE, x, 2000);
      if (kind == FLIGHT_WB_ACK) wait_wb(`RBH_REQ_WB_RELEASE, x);
      tick(3);
      check(kind == FLIGHT_WB_ACK || find_wb(`RBH_REQ_WB_RELEASE, x) < 0, "WriteBack data sent without credits");
    end
    FLIGHT_SNP_RSP, FLIGHT_SNP_DATA: begin
      if (kind == FLIGHT_SNP_RSP) starve_rsp = 1;
      else starve_dat = 1;
      s = snoop_send(`RBH_SNP_SHARED, y);
      tick(20);
      s = snoop_send(`RBH_SNP_SHARED, x);
      tick(20);
      check(snoops[s].sent >= 0 && !snoops[s].done, "snoop answered in full before the reset");
    end
    default: begin
      check(kind == FLIGHT_FILL_BEAT || kind == FLIGHT_FILL_DONE, "unknown reset run");
      tl = load(0, ad(x, 0));
      while (!(s_dat_valid && s_dat_beat == 1'b0)) tick();
      if (kind == FLIGHT_FILL_DONE) tick();
    end
  endcase

  // Reset with requests waiting for the first cycle after it
  core_withdraw();
  first = cyc + 1 + cycles;
  reqs = req_log.size();
  tl = load(0, ad(x, 0), 8'hff, 0, 0, first);
  t = store(0, ad(q, 1), rnd64(), 8'hff, 0, 0, first);
  t = command(0, `RBH_CMD_TBEGIN, 0, first);
  t = store(0, ad(y, 3), rnd64(), 8'hff, 1, 0, first + 1);
  tick();
  rst_n = 1'b0;
  starve_rsp = 0;
  starve_dat = 0;
  hold_wb_acks = 0;
  lim_rsp = 8;
  lim_dat = 8;
  tick(cycles);
  rst_n = 1'b1;
  if (cyc != first) fail_check($sformatf("reset ended in cycle %0d, planned %0d", cyc, first));
  tick(9);
  check(credits_home(), "credits after reset not all granted within 8 cycles");
  wait_core();
  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, 0, e);
  wait_quiet();
  check(count_after(`RBH_REQ_READ_SHARED, x, reqs) == 1, "line in flight at reset was not read again");
  flush_check();
  end_checks();
endtask

task automatic test_reset_in_flight();
  for (int kind = FLIGHT_WB_DATA; kind <= FLIGHT_FILL_DONE; kind++) begin
    reset_flight_run(kind, 1);
    reset_flight_run(kind, 3);
  end
endtask

// Transactional store in S1 or S2 when the abort request arrives
localparam int TRIGGER_TABORT = 0;
localparam int TRIGGER_IRQ = 1;
localparam int TRIGGER_SNOOP = 2;

task automatic abort_store_run(int kind, int trigger, int offset);
  string names[4] = '{"clean", "dirty", "written", "absent"};
  string triggers[3] = '{"TABORT", "interrupt", "conflicting snoop"};
  logic [37:0] x = ln(1060 + kind, 80 + offset + 3);
  logic [37:0] other = ln(1065, 92 + offset + 3);
  logic [511:0] prior;
  snoop_rec_t sr;
  abort_rec_t r;
  longint at;
  longint e;
  int ts;
  int tc;
  int t;
  $display("[%0d] abort-store run: %s line, %s request %0d cycles after the store", cyc, names[kind],
           triggers[trigger], offset);
  begin_test();
  if (kind != STORE_ABSENT) fill_lines('{x}, kind == STORE_DIRTY);
  fill_lines('{other});
  prior = arch_line(x);
  hold_wb_acks = kind == STORE_DIRTY;
  txn(0, `RBH_CMD_TBEGIN);
  t = load(0, ad(other, 0), 8'hff, 1);
  if (kind == STORE_WRITTEN) t = store(0, ad(x, 5), rnd64(), 8'hff, 1);
  wait_core();
  tick(4);

  // Raise the abort request before, with or after the store's acceptance
  at = cyc + 8;
  ts = store(0, ad(x, 1), 64'hdead_beef_0bad_f00d, 8'hff, 1, 0, at);
  case (trigger)
    TRIGGER_TABORT: begin
      expect_abort(0, `RBH_CAUSE_EXPLICIT, '0, 8'h77);
      tc = command(0, `RBH_CMD_TABORT, 8'h77, at + offset);
    end
    TRIGGER_IRQ: begin
      expect_abort(0, `RBH_CAUSE_INTERRUPT, '0);
      until_cycle(at + offset);
      irq[0] = 1'b1;
      tick(4);
      irq[0] = 1'b0;
    end
    default: begin
      expect_abort(0, `RBH_CAUSE_CONFLICT, other);
      tc = snoop_send(`RBH_SNP_INVALIDATE, other, at + offset - 2);
    end
  endcase
  wait_abort(0, 0, r);
  check(r.cycle - (at + offset) <= 6, $sformatf("abort event %0d cycles after its request", r.cycle - at - offset));
  wait_accepted(ts);
  check(acc_cycle[ts] == at, "store not accepted as planned");
  if (trigger == TRIGGER_TABORT) check(acc_cycle[tc] == at + offset, "TABORT not accepted as planned");
  if (trigger == TRIGGER_SNOOP) check(snoops[tc].sent == at + offset - 2, "snoop not accepted as planned");
  if (rsp_cycle.exists(ts)) $display("[%0d] store answered %0d cycles before the abort event", cyc, r.cycle - rsp_cycle[ts]);
  txn(0, `RBH_CMD_TACK);

  // Snoop the line in a new transaction, which a surviving W bit would abort
  txn(0, `RBH_CMD_TBEGIN);
  t = load(0, ad(other, 0), 8'hff, 1);
  wait_core();
  snoop_now(`RBH_SNP_SHARED, x, sr);
  check(sr.has_data == (kind == STORE_DIRTY) && (!sr.has_data || sr.data == prior),
        $sformatf("snoop after the abort: data %0d %h, expected data %0d %h", sr.has_data, sr.data,
                  kind == STORE_DIRTY, prior));
  if (kind == STORE_WRITTEN) check(sr.state == `RBH_ST_I, "write-set line still valid after the abort");
  snoop_now(`RBH_SNP_INVALIDATE, x, sr);
  check(!sr.has_data || sr.data == prior, "second snoop after the abort carried data");
  tick(8);
  check(abort_log[0].size() == 1, "snoops after the abort aborted the next transaction");
  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, 0, e);
  release_wb_acks();

  // Load the line, which never shows the store's bytes
  for (int w = 0; w < 8; w++) t = load(0, ad(x, w));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_tx_abort_store_in_pipe();
  for (int kind = STORE_CLEAN; kind <= STORE_ABSENT; kind++)
    for (int trigger = TRIGGER_TABORT; trigger <= TRIGGER_SNOOP; trigger++)
      for (int offset = -3; offset <= 4; offset++) abort_store_run(kind, trigger, offset);
endtask

// Two-hart: stores of both harts to one line in one cycle, for every line state
task automatic pair_store_run(int state, bit tx, bit same_dw);
  string names[4] = '{"absent", "shared", "clean", "dirty"};
  logic [37:0] x = ln(1070 + state, 100 + 4 * state + 2 * tx + same_dw);
  abort_rec_t r;
  longint at;
  longint e;
  int t0;
  int t1;
  int first;
  int second;
  int t;
  $display("[%0d] same-line store run: %s line, transactional %0d, same doubleword %0d", cyc, names[state], tx,
           same_dw);
  begin_test();
  if (state == 1) begin
    grant_shared[x] = 1'b1;
    t = load(0, ad(x, 0));
    wait_quiet();
    grant_shared.delete();
  end else if (state >= 2) fill_lines('{x}, state == 3);
  if (tx) begin
    txn(0, `RBH_CMD_TBEGIN);
    txn(1, `RBH_CMD_TBEGIN);
    for (int h = 0; h < NH; h++) abort_any_ok[h] = 1;
  end
  at = cyc + 3;
  t0 = store(0, ad(x, 1), rnd64(), 8'h0f, tx, 0, at);
  t1 = store(1, ad(x, same_dw ? 1 : 4), rnd64(), 8'h3c, tx, 0, at);
  wait_accepted(t0);
  wait_accepted(t1);
  check(acc_cycle[t0] == acc_cycle[t1], "the two stores were not accepted in one cycle");
  // With no load accepted beside them, hart 0's store enters first
  first = acc_cycle[t0] <= acc_cycle[t1] ? 0 : 1;
  second = 1 - first;
  if (tx) begin
    wait_abort(first, 0, r);
    check(r.cause == `RBH_CAUSE_CONFLICT && r.line == x, "earlier hart aborted with the wrong cause or line");
    txn(first, `RBH_CMD_TACK);
    wait_core();
    tick(20);
    check(abort_log[second].size() == 0, "the later store's hart aborted");
    if (abort_log[second].size() == 0) begin
      txn(second, `RBH_CMD_TCOMMIT);
      wait_commit(second, 0, e);
    end else txn(second, `RBH_CMD_TACK);
    for (int h = 0; h < NH; h++) abort_any_ok[h] = 0;
  end
  wait_quiet();
  for (int h = 0; h < NH; h++) begin
    t = load(h, ad(x, 1));
    t = load(h, ad(x, 4));
  end
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_smt2_same_line_store_states();
  for (int state = 0; state < 4; state++)
    for (int tx = 0; tx < 2; tx++)
      for (int same_dw = 0; same_dw < 2; same_dw++) pair_store_run(state, tx, same_dw);
endtask
