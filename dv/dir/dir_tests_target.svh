// Target measurements

function automatic logic [37:0] footprint_line(int base, int i);
  return ln(base + i / 128, i % 128);
endfunction

// Load-to-use on hits
task automatic test_load_hit_latency();
  logic [37:0] lines[$];
  int t;
  begin_test();
  for (int i = 0; i < 16; i++) lines.push_back(ln(1, i * 5));
  fill_lines(lines, 1);

  // Issue spaced and back-to-back hits
  $display("[%0d] hit loads", cyc);
  ld_lat_max[0] = 0;
  ld_lat_min[0] = 1000;
  check_hit_latency = 1'b1;
  for (int i = 0; i < 64; i++) t = load(0, ad(lines[i % 16], $urandom_range(7, 0)), rnd_be(), 0, 0, cyc + 2 + i + (i < 16 ? 4 * i : 64));
  wait_core();
  check_hit_latency = 1'b0;
  measure("load_to_use", $sformatf("%0d", ld_lat_max[0]), "3", ld_lat_max[0] == 3 && ld_lat_min[0] == 3);

  flush_check();
  end_checks();
endtask

// One load and one store every cycle at 100 % hits
task automatic test_measure_throughput();
  localparam int N = 10000;
  logic [37:0] lines[$];
  logic [40:0] recent[$];
  int ld_tickets[$];
  int st_tickets[$];
  longint start;
  longint ld_last = 0;
  longint st_last = 0;
  int burst_left = 0;
  logic [40:0] burst_dw;
  int t;
  begin_test();
  for (int i = 0; i < 64; i++) lines.push_back(ln(2, i * 2));
  fill_lines(lines, 1);
  if (NH > 1) fill_lines(lines, 1, 1);

  // Plan the stream, keeping loads off doublewords stored in the last four cycles
  start = cyc + 4;
  for (int h = 0; h < NH; h++) begin
    ld_lat_max[h] = 0;
    ld_lat_min[h] = 1000;
  end
  check_hit_latency = 1'b1;
  for (int k = 0; k < N; k++) begin
    logic [40:0] sdw;
    logic [7:0] sbe;
    logic [40:0] ldw;
    int sh = (NH > 1) ? (k + 1) % 2 : 0;
    int lh = (NH > 1) ? k % 2 : 0;
    bit clash;
    if (burst_left == 0 && k % 150 == 75) begin
      burst_left = 16;
      burst_dw = {lines[$urandom_range(63, 0)], 3'($urandom())};
      $display("byte-store burst to dw %h from cycle %0d", burst_dw, start + k);
    end
    if (burst_left != 0) begin
      sdw = burst_dw;
      sbe = 8'h01 << (burst_left % 8);
      burst_left--;
    end else begin
      sdw = {lines[$urandom_range(63, 0)], 3'($urandom())};
      sbe = rnd_be();
    end
    st_tickets.push_back(store(sh, {sdw, 3'b000}, rnd64(), sbe, 0, 0, start + k));
    recent.push_back(sdw);
    if (recent.size() > 5) void'(recent.pop_front());
    do begin
      ldw = {lines[$urandom_range(63, 0)], 3'($urandom())};
      clash = 0;
      foreach (recent[i]) if (recent[i] == ldw) clash = 1;
    end while (clash);
    ld_tickets.push_back(load(lh, {ldw, 3'b000}, rnd_be(), 0, 0, start + k));
  end
  $display("[%0d] stream of %0d loads and %0d stores from cycle %0d", cyc, N, N, start);
  wait_core(N * 4);
  check_hit_latency = 1'b0;
  if (NH > 1 && ld_lat_max[NH - 1] > ld_lat_max[0]) ld_lat_max[0] = ld_lat_max[NH - 1];

  // Count the cycles the stream took
  foreach (ld_tickets[i]) if (acc_cycle[ld_tickets[i]] > ld_last) ld_last = acc_cycle[ld_tickets[i]];
  foreach (st_tickets[i]) if (acc_cycle[st_tickets[i]] > st_last) st_last = acc_cycle[st_tickets[i]];
  measure("load_throughput", $sformatf("%.4f", real'(N) / real'(ld_last - start + 1)), "1.0000",
          ld_last == start + N - 1);
  measure("store_throughput", $sformatf("%.4f", real'(N) / real'(st_last - start + 1)), "1.0000",
          st_last == start + N - 1);
  measure("load_to_use_streaming", $sformatf("%0d", ld_lat_max[0]), "3", ld_lat_max[0] == 3);

  flush_check();
  end_checks();
endtask

// Abort latency for one footprint and one trigger
localparam int TRIG_SNOOP = 0;
localparam int TRIG_TABORT = 1;
localparam int TRIG_IRQ = 2;

task automatic abort_run(int footprint, int trigger);
  string names[3] = '{"snoop", "tabort", "irq"};
  logic [37:0] wlines[$];
  logic [37:0] rlines[$];
  logic [37:0] all[$];
  abort_rec_t r;
  snoop_rec_t sr;
  longint from;
  int seq;
  int t;
  int lat;
  $display("[%0d] abort run: footprint %0d, trigger %s", cyc, footprint, names[trigger]);
  begin_test();
  for (int i = 0; i < footprint; i++) wlines.push_back(footprint_line(8, i));
  if (footprint < 1024) for (int i = 0; i < 8; i++) rlines.push_back(ln(40, 100 + i));
  all = {wlines, rlines};
  fill_lines(all);

  // Dirty a few write-set lines so that they push clean copies
  for (int i = 5; i < footprint; i += 64) t = store(0, ad(wlines[i], 1), rnd64());
  wait_quiet();

  // Build the transaction
  txn(0, `RBH_CMD_TBEGIN);
  foreach (rlines[i]) t = load(0, ad(rlines[i], 2), 8'hff, 1);
  for (int i = 0; i < footprint && i < 8; i++) t = load(0, ad(wlines[i], 3), 8'hff, 1);
  foreach (wlines[i]) t = store(0, ad(wlines[i], 0), rnd64(), rnd_be(), 1);
  wait_core(footprint * 8 + 2000);
  wait_quiet(footprint * 8 + 2000);
  $display("[%0d] transaction holds %0d written and %0d read lines", cyc, footprint, rlines.size());

  // Trigger the abort
  from = cyc + 2;
  case (trigger)
    TRIG_SNOOP: begin
      expect_abort(0, `RBH_CAUSE_CONFLICT, wlines[0]);
      seq = snoop_send(`RBH_SNP_INVALIDATE, wlines[0], from);
    end
    TRIG_TABORT: t = command(0, `RBH_CMD_TABORT, 8'h5a, from);
    default: expect_abort(0, `RBH_CAUSE_INTERRUPT, '0);
  endcase
  until_cycle(from);
  if (trigger == TRIG_IRQ) irq[0] = 1'b1;
  wait_abort(0, 0, r);
  irq[0] = 1'b0;
  if (trigger == TRIG_SNOOP) from = snoops[seq].sent;
  if (trigger == TRIG_TABORT) from = acc_cycle[t];
  lat = int'(r.cycle - from);
  measure($sformatf("abort_latency_%s_%0d", names[trigger], footprint), $sformatf("%0d", lat), "6", lat <= 6);
  if (trigger == TRIG_SNOOP) begin
    wait_snoop(seq);
    check_snoop(snoops[seq], `RBH_ST_I, 0, '0, "conflicting");
  end
  txn(0, `RBH_CMD_TACK);

  // Former write-set lines are gone
  if (footprint > 1) begin
    snoop_now(`RBH_SNP_SHARED, wlines[footprint - 1], sr);
    check_snoop(sr, `RBH_ST_I, 0, '0, "former write-set");
  end

  // Former read-set lines carry no read bit
  txn(0, `RBH_CMD_TBEGIN);
  foreach (rlines[i]) begin
    snoop_now(`RBH_SNP_INVALIDATE, rlines[i], sr);
    check_snoop(sr, `RBH_ST_I, 0, '0, "former read-set");
  end
  tick(10);
  check(abort_log[0].size() == 1, "a snoop to a former read-set line aborted the new transaction");
  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, 0, from);

  // Write-set lines read back their old data
  foreach (wlines[i]) begin
    t = load(0, ad(wlines[i], 0));
    t = load(0, ad(wlines[i], 1));
  end
  wait_quiet(footprint * 20 + 2000);
  flush_check();
  end_checks();
endtask

task automatic test_measure_abort_latency();
  int sizes[4] = '{1, 64, 512, 1024};
  for (int trig = 0; trig < 3; trig++) foreach (sizes[i]) abort_run(sizes[i], trig);
endtask

// Commit latency for one footprint
// With skid set, the other hart's store and load come in the TCOMMIT cycle, so
// the committing hart's store waits in the skid register. Hart 1 then also
// presents a plain load of its own, and hart 0 presents none.
task automatic commit_run(int footprint, int h, bit skid, output int lat);
  logic [37:0] wlines[$];
  logic [37:0] last;
  logic [37:0] extra = ln(300, 3);
  logic [37:0] absent = ln(301, 5);
  logic [37:0] beside = ln(302, 6);
  logic [37:0] spare = ln(303, 7);
  int other = 1 - h;
  int ts;
  logic [511:0] clean;
  snoop_rec_t sr;
  longint tcommit;
  longint e;
  int t;
  bit found = 0;
  $display("[%0d] commit run: footprint %0d, hart %0d%0s", cyc, footprint, h,
           skid ? ", its store waits in the skid register" : "");
  begin_test();
  for (int i = 0; i < footprint; i++) wlines.push_back(footprint_line(8, i));
  last = wlines[footprint - 1];
  fill_lines(wlines, 0, h);
  if (skid) fill_lines('{beside, spare}, 1, other);

  // Dirty the line stored with TCOMMIT
  t = store(h, ad(last, 1), rnd64());
  wait_quiet();
  clean = arch_line(last);

  // Write every other line of the footprint
  txn(h, `RBH_CMD_TBEGIN);
  for (int i = 0; i < footprint - 1; i++) t = store(h, ad(wlines[i], 0), rnd64(), rnd_be(), 1);
  wait_core(footprint * 8 + 2000);

  // TCOMMIT with a store, a snoop and an allocation around it
  tcommit = cyc + 3;
  if (footprint < 1024) t = load(h, ad(extra, 0), 8'hff, 0, 0, tcommit - 1);
  t = command(h, `RBH_CMD_TCOMMIT, 0, tcommit);
  ts = store(h, ad(last, 2), rnd64(), 8'hff, 1, 0, tcommit);
  void'(snoop_send(`RBH_SNP_SHARED, absent, tcommit));
  if (skid) begin
    t = store(other, ad(beside, 3), rnd64(), 8'hff, 0, 0, tcommit);
    t = load(other, ad(spare, 4), 8'hff, 0, 0, tcommit);
    if (h == 1) t = load(h, ad(spare, 5), 8'hff, 0, 0, tcommit);
  end
  wait_commit(h, 0, e);
  check(acc_cycle[ts] == tcommit, "store was not accepted together with TCOMMIT");
  if (skid) check(acc_cycle[t] == tcommit && st_wait[h][st_tag_cur[h]] == 1,
                  "the committing hart's store did not wait in the skid register beside the other hart's store");
  lat = int'(e - 1 - tcommit);
  $display("  commit point %0d cycles after TCOMMIT", lat);
  wait_quiet(footprint * 8 + 2000);

  // The clean copy carries the data from before TBEGIN
  wait_wb(`RBH_REQ_WB_KEEP, last, 200);
  foreach (wb_log[i]) begin
    if (wb_log[i].line == last && wb_log[i].op == `RBH_REQ_WB_KEEP) begin
      found = 1;
      check(wb_log[i].data == clean, "clean copy differs from the line before TBEGIN");
    end
  end
  check(found, "no WriteBackKeep was sent for the clean copy");

  // Committed data is visible to loads and snoops
  for (int i = 0; i < footprint; i += (footprint > 64 ? 37 : 1)) t = load(h, ad(wlines[i], 0));
  wait_quiet();
  snoop_now(`RBH_SNP_SHARED, wlines[0], sr);
  check_snoop(sr, `RBH_ST_S, 1, arch_line(wlines[0]), "committed");
  flush_check();
  end_checks();
endtask

task automatic test_measure_commit_latency();
  int sizes[4] = '{1, 64, 512, 1024};
  int skid_sizes[2] = '{1, 512};
  int lat;
  foreach (sizes[i]) begin
    commit_run(sizes[i], 0, 0, lat);
    measure($sformatf("commit_latency_%0d", sizes[i]), $sformatf("%0d", lat), "3", lat <= 3);
  end

  // Two-hart build: the committing hart's store waits in the skid register
  if (NH > 1)
    for (int h = 0; h < NH; h++)
      foreach (skid_sizes[i]) begin
        commit_run(skid_sizes[i], h, 1, lat);
        measure($sformatf("commit_latency_waiting_store_hart%0d_%0d", h, skid_sizes[i]), $sformatf("%0d", lat), "3",
                lat <= 3);
      end
endtask

// Conflicting snoops of every kind
task automatic test_measure_snoop_bound();
  logic [37:0] a = ln(60, 1);
  logic [37:0] b = ln(60, 2);
  logic [37:0] c = ln(60, 3);
  logic [37:0] d = ln(60, 4);
  logic [511:0] clean;
  abort_rec_t r;
  int s;
  int t;
  begin_test();
  fill_lines('{a, b, c, d});
  t = store(0, ad(c, 0), rnd64());
  t = store(0, ad(d, 0), rnd64());
  wait_quiet();
  snoop_lat_max = 0;

  // SnpInvalidate to a read-set line
  txn(0, `RBH_CMD_TBEGIN);
  t = load(0, ad(a, 0), 8'hff, 1);
  wait_core();
  expect_abort(0, `RBH_CAUSE_CONFLICT, a);
  s = snoop_send(`RBH_SNP_INVALIDATE, a);
  wait_snoop(s);
  check_snoop(snoops[s], `RBH_ST_I, 0, '0, "read-set");
  wait_abort(0, 0, r);
  check(r.cycle - snoops[s].sent <= 6, "abort after a read-set snoop took more than 6 cycles");
  txn(0, `RBH_CMD_TACK);

  // SnpShared to a write-set line that was clean
  txn(0, `RBH_CMD_TBEGIN);
  t = store(0, ad(b, 0), rnd64(), 8'hff, 1);
  wait_core();
  expect_abort(0, `RBH_CAUSE_CONFLICT, b);
  s = snoop_send(`RBH_SNP_SHARED, b);
  wait_snoop(s);
  check_snoop(snoops[s], `RBH_ST_I, 0, '0, "clean write-set");
  wait_abort(0, 1, r);
  txn(0, `RBH_CMD_TACK);

  // SnpShared to a write-set line whose clean copy waits in the wbuf
  clean = arch_line(c);
  hold_wb_acks = 1;
  txn(0, `RBH_CMD_TBEGIN);
  t = store(0, ad(c, 4), rnd64(), 8'hff, 1);
  wait_core();
  tick(8);
  expect_abort(0, `RBH_CAUSE_CONFLICT, c);
  s = snoop_send(`RBH_SNP_SHARED, c);
  wait_snoop(s);
  check_snoop(snoops[s], `RBH_ST_I, 1, clean, "held clean copy");
  wait_abort(0, 2, r);
  release_wb_acks();
  txn(0, `RBH_CMD_TACK);

  // SnpInvalidate to a dirty line outside any transaction
  s = snoop_send(`RBH_SNP_INVALIDATE, d);
  wait_snoop(s);
  check_snoop(snoops[s], `RBH_ST_I, 1, arch_line(d), "dirty");

  measure("snoop_response_latency", $sformatf("%0d", snoop_lat_max), "12", snoop_lat_max <= 12);
  flush_check();
  end_checks();
endtask

// Signature model after the hash formula of the specification
function automatic logic [11:0] sig_hash(int k, logic [31:0] seed_value, logic [37:0] line);
  logic [11:0] h = '0;
  for (int i = 0; i < `RBH_LINE_W; i++) begin
    logic [31:0] row = seed_value ^ (32'h9e3779b9 * (i + 1));
    if (line[i]) h = h ^ 12'(row >> ((i + 10 * k) % 20));
  end
  return h;
endfunction

// False conflicts of the read-set signature
task automatic sig_false_conflict_run(int h);
  localparam int LINES = 264;
  localparam int SNOOPS = 10000;
  bit model[4096];
  int tested = 0;
  int false_aborts = 0;
  int unpredicted = 0;
  int rounds = 0;
  int t;
  $display("[%0d] signature of hart %0d", cyc, h);
  read_lat = 1;
  begin_test();
  abort_any_ok[h] = 1'b1;

  // Every line that can overflow is placed in the model
  for (int i = 0; i < LINES; i++) begin
    model[sig_hash(0, 32'h9e3779b9, ln(16 + i, 5))] = 1'b1;
    model[sig_hash(1, 32'h7f4a7c15, ln(16 + i, 5))] = 1'b1;
  end

  while (tested < SNOOPS) begin
    int seqs[$];
    int tickets[logic [37:0]];
    int evicts = 0;
    int req_before = req_log.size();
    int aborts_before = abort_log[h].size();
    bit aborted = 0;
    longint e = 0;

    // Read 264 lines of one set, so that 256 of them overflow
    rounds++;
    txn(h, `RBH_CMD_TBEGIN);
    for (int i = 0; i < LINES; i++) tickets[ln(16 + i, 5)] = load(h, ad(ln(16 + i, 5), 0), 8'hff, 1);
    wait_core(LINES * 40);

    // A line read in this transaction must leave silently
    for (int i = req_before; i < req_log.size(); i++)
      if (req_log[i].op == `RBH_REQ_EVICT && tickets.exists(req_log[i].line) &&
          rsp_cycle.exists(tickets[req_log[i].line]) && rsp_cycle[tickets[req_log[i].line]] < req_log[i].cycle)
        evicts++;
    check(evicts == 0, $sformatf("%0d read-set lines left through Evict instead of silently", evicts));
    if (abort_log[h].size() != aborts_before) begin
      fail_check("transaction aborted while its read set was built");
      break;
    end

    // Snoop random lines that were never read until a false conflict hits
    while (tested + seqs.size() < SNOOPS && abort_log[h].size() == aborts_before) begin
      if (snp_queue.size() == 0 && snoops_open() < SNP_SLOTS)
        seqs.push_back(snoop_send(`RBH_SNP_INVALIDATE, ln(4096 + $urandom_range(1 << 20, 0), $urandom_range(127, 0))));
      tick();
    end
    tick(8);
    foreach (seqs[i]) wait_snoop(seqs[i]);
    tick(8);

    // Only snoops accepted by E-4 saw the transaction live
    if (abort_log[h].size() != aborts_before) begin
      abort_rec_t r = abort_log[h][aborts_before];
      bit mine = 0;
      aborted = 1;
      e = r.cycle;
      false_aborts++;
      foreach (seqs[i]) if (snoops[seqs[i]].sent <= e - 4 && snoops[seqs[i]].line == r.line) mine = 1;
      check(r.cause == `RBH_CAUSE_CONFLICT && mine, $sformatf("abort cause %0d line %h matches no snoop", r.cause,
                                                                r.line));
      if (!model[sig_hash(0, 32'h9e3779b9, r.line)] || !model[sig_hash(1, 32'h7f4a7c15, r.line)]) unpredicted++;
    end
    foreach (seqs[i]) if (!aborted || snoops[seqs[i]].sent <= e - 4) tested++;
    if (aborted) txn(h, `RBH_CMD_TACK);
    else begin
      int n = commit_log[h].size();
      txn(h, `RBH_CMD_TCOMMIT);
      wait_commit(h, n, e);
    end
    if (rounds % 10 == 0 || tested >= SNOOPS)
      $display("[%0d] round %0d: %0d snoops tested, %0d false conflicts", cyc, rounds, tested, false_aborts);
  end
  read_lat = 3;
  check(unpredicted == 0, $sformatf("%0d signature hits not predicted by the hash formula", unpredicted));
  measure(h == 0 ? "sig_false_conflict_pct" : $sformatf("sig_false_conflict_pct_hart%0d", h),
          $sformatf("%.2f", 100.0 * false_aborts / tested), "2.00", false_aborts * 50 <= tested && tested >= SNOOPS);
  end_checks();
endtask

task automatic test_measure_sig_false_conflicts();
  for (int h = 0; h < NH; h++) sig_false_conflict_run(h);
endtask

// Byte stores to one doubleword
task automatic test_store_byte_burst();
  localparam int N = 1024;
  logic [37:0] lines[$];
  int tickets[$];
  longint start;
  longint last = 0;
  int t;
  begin_test();
  for (int i = 0; i < 64; i++) lines.push_back(ln(3, i * 2));
  fill_lines(lines, 1);
  start = cyc + 4;
  for (int k = 0; k < N; k++) begin
    logic [40:0] dw = {lines[(k / 8) % 64], 3'((k / 64) % 8)};
    tickets.push_back(store(0, {dw, 3'b000}, rnd64(), 8'h01 << (k % 8), 0, 0, start + k));
  end
  wait_core(N * 4);
  foreach (tickets[i]) if (acc_cycle[tickets[i]] > last) last = acc_cycle[tickets[i]];
  measure("store_byte_burst_throughput", $sformatf("%.3f", real'(N) / real'(last - start + 1)), "1.000",
          last == start + N - 1);
  foreach (lines[i]) for (int d = 0; d < 8; d++) t = load(0, ad(lines[i], d));
  wait_quiet();
  flush_check();
  end_checks();
endtask

// 4-byte stores at a 64-byte stride
task automatic test_store_strided_rate();
  localparam int N = 1024;
  logic [37:0] lines[$];
  int tickets[$];
  longint start;
  longint last = 0;
  int t;
  begin_test();
  for (int i = 0; i < 64; i++) lines.push_back(ln(3, i * 2));
  fill_lines(lines, 1);
  start = cyc + 4;
  for (int k = 0; k < N; k++)
    tickets.push_back(store(0, ad(lines[k % 64], (k / 64) % 8), rnd64(), (k % 2) ? 8'hf0 : 8'h0f, 0, 0,
                            start + k));
  wait_core(N * 4);
  foreach (tickets[i]) if (acc_cycle[tickets[i]] > last) last = acc_cycle[tickets[i]];
  measure("store_strided_throughput", $sformatf("%.3f", real'(N) / real'(last - start + 1)), "1.000",
          last == start + N - 1);
  foreach (lines[i]) for (int d = 0; d < 8; d++) t = load(0, ad(lines[i], d));
  wait_quiet();
  flush_check();
  end_checks();
endtask

// Same-hart load and store pairs to one doubleword at 100 % hits
task automatic test_same_dw_pairs();
  localparam int N = 6000;
  logic [37:0] pair_lines[$];
  logic [37:0] load_lines[$];
  logic [37:0] store_lines[$];
  bit ld_set[N];
  bit st_set[N];
  int ld_hart[N];
  int st_hart[N];
  logic [43:0] ld_addr[N];
  logic [43:0] st_addr[N];
  logic [7:0] ld_be[N];
  logic [7:0] st_be[N];
  int ld_tickets[$];
  int st_tickets[$];
  int pairs[2][5];
  longint start;
  longint ld_last = 0;
  longint st_last = 0;
  longint lat_max = 0;
  int t;
  begin_test();
  for (int i = 0; i < 32; i++) begin
    pair_lines.push_back(ln(900 + i, i * 4));
    load_lines.push_back(ln(940 + i, i * 4 + 1));
    store_lines.push_back(ln(980 + i, i * 4 + 2));
  end
  for (int h = 0; h < NH; h++) begin
    fill_lines(pair_lines, 1, h);
    fill_lines(load_lines, 0, h);
    fill_lines(store_lines, 1, h);
  end
  start = cyc + 4;

  // Plan pairs on one hart, fill the remaining slots with accesses that never meet.
  // In the two-hart build each hart has its own pair lines, because the order of
  // one hart's store and the other hart's load is free until the store responds.
  for (int k = 0; k < N; k++) begin
    for (int first = 0; first < 2; first++) begin
      bit is_set = first == 0 ? ld_set[k] : st_set[k];
      int gap = $urandom_range(4, first == 0 ? 0 : 1);
      bit free_second = k + gap < N && (first == 0 ? !st_set[k + gap] : !ld_set[k + gap]);
      int h = $urandom_range(NH - 1, 0);
      if (is_set) continue;
      if ($urandom_range(2, 0) != 0 && free_second) begin
        logic [43:0] a = ad(pair_lines[h * 16 + $urandom_range(NH == 1 ? 31 : 15, 0)], $urandom_range(7, 0));
        int ld_slot = first == 0 ? k : k + gap;
        int st_slot = first == 0 ? k + gap : k;
        ld_hart[ld_slot] = h;
        ld_addr[ld_slot] = a;
        ld_be[ld_slot] = rnd_be();
        st_hart[st_slot] = h;
        st_addr[st_slot] = a;
        st_be[st_slot] = rnd_be();
        ld_set[ld_slot] = 1;
        st_set[st_slot] = 1;
        pairs[first][gap]++;
      end else if (first == 0) begin
        ld_hart[k] = h;
        ld_addr[k] = ad(load_lines[$urandom_range(31, 0)], $urandom_range(7, 0));
        ld_be[k] = rnd_be();
        ld_set[k] = 1;
      end else begin
        st_hart[k] = h;
        st_addr[k] = ad(store_lines[$urandom_range(31, 0)], $urandom_range(7, 0));
        st_be[k] = 8'hff;
        st_set[k] = 1;
      end
    end
  end

  // Queue the plan in slot order
  // The core model presents each hart's requests in queue order, so a pair's
  // second access queued ahead of earlier slots would hold them back.
  for (int k = 0; k < N; k++) begin
    ld_tickets.push_back(load(ld_hart[k], ld_addr[k], ld_be[k], 0, 0, start + k));
    st_tickets.push_back(store(st_hart[k], st_addr[k], rnd64(), st_be[k], 0, 0, start + k));
  end
  for (int first = 0; first < 2; first++)
    $display("pairs with the %s first at distances 0 to 4: %0d %0d %0d %0d %0d", first ? "store" : "load",
             pairs[first][0], pairs[first][1], pairs[first][2], pairs[first][3], pairs[first][4]);

  // Run the stream and count the cycles it took
  $display("[%0d] stream of %0d loads and %0d stores from cycle %0d", cyc, ld_tickets.size(), st_tickets.size(),
           start);
  wait_core(N * 6);
  foreach (ld_tickets[i]) begin
    if (acc_cycle[ld_tickets[i]] > ld_last) ld_last = acc_cycle[ld_tickets[i]];
    if (rsp_cycle[ld_tickets[i]] - acc_cycle[ld_tickets[i]] > lat_max)
      lat_max = rsp_cycle[ld_tickets[i]] - acc_cycle[ld_tickets[i]];
  end
  foreach (st_tickets[i]) if (acc_cycle[st_tickets[i]] > st_last) st_last = acc_cycle[st_tickets[i]];
  $display("longest load-to-use %0d cycles", lat_max);
  measure("same_dw_load_throughput", $sformatf("%.4f", real'(N) / real'(ld_last - start + 1)), "1.0000",
          ld_last == start + N - 1);
  measure("same_dw_store_throughput", $sformatf("%.4f", real'(N) / real'(st_last - start + 1)), "1.0000",
          st_last == start + N - 1);
  flush_check();
  end_checks();
endtask

// Sixteen misses to sixteen sets on consecutive cycles
task automatic test_sixteen_misses_back_to_back();
  logic [37:0] lines[$];
  longint req_at[$];
  longint acc_first = -1;
  longint acc_last = 0;
  longint gap = 0;
  int tickets[$];
  longint start;
  lim_req = 15;
  begin_test();
  while (crd_req < 15) tick();
  start = cyc + 3;
  for (int i = 0; i < 16; i++) begin
    lines.push_back(ln(1020 + i, i * 8 + 3));
    tickets.push_back(load(0, ad(lines[i], i % 8), 8'hff, 0, 0, start + i));
  end
  wait_quiet();

  // Find each request and the widest gap between neighbours
  foreach (lines[i]) begin
    foreach (req_log[j]) if (req_log[j].line == lines[i] && req_log[j].op == `RBH_REQ_READ_SHARED)
      req_at.push_back(req_log[j].cycle);
    if (acc_first < 0 || acc_cycle[tickets[i]] < acc_first) acc_first = acc_cycle[tickets[i]];
    if (acc_cycle[tickets[i]] > acc_last) acc_last = acc_cycle[tickets[i]];
  end
  req_at.sort();
  for (int i = 1; i < req_at.size(); i++) begin
    $display("  request %0d sent %0d cycles after the one before", i, req_at[i] - req_at[i - 1]);
    if (req_at[i] - req_at[i - 1] > gap) gap = req_at[i] - req_at[i - 1];
  end
  $display("misses accepted over %0d cycles, requests sent from cycle %0d to %0d", acc_last - acc_first + 1,
           req_at[0], req_at[req_at.size() - 1]);
  check(req_at.size() == 16, $sformatf("%0d ReadShared requests for 16 misses", req_at.size()));
  measure("miss_request_spacing", $sformatf("%0d", gap), "1", gap == 1 && req_at.size() == 16);
  lim_req = 8;
  flush_check();
  end_checks();
endtask
