// Store port and refill protocol

localparam int STPORT_SLOTS = `RBH_SLOTS_DEF;

// Transaction ID of the latest read of a line
function automatic logic [4:0] read_txn(logic [2:0] op, logic [37:0] line);
  logic [4:0] id = '0;
  foreach (req_log[i]) if (req_log[i].op == op && req_log[i].line == line) id = req_log[i].txn;
  return id;
endfunction

// Give a line fresh random contents in memory and in the model
function automatic void scramble_line(logic [37:0] line);
  for (int d = 0; d < 8; d++) remote_write({line, d[2:0]}, rnd64());
endfunction

function automatic void stport_info(string name, string value);
  $display("MEASURE %s %s none INFO", name, value);
endfunction

function automatic int taken_between(int tickets[$], longint from, longint upto);
  int n = 0;
  foreach (tickets[i])
    if (acc_cycle.exists(tickets[i]) && acc_cycle[tickets[i]] >= from && acc_cycle[tickets[i]] < upto) n++;
  return n;
endfunction

function automatic longint last_accepted(int tickets[$]);
  longint last = 0;
  foreach (tickets[i]) if (acc_cycle.exists(tickets[i]) && acc_cycle[tickets[i]] > last) last = acc_cycle[tickets[i]];
  return last;
endfunction

// Modified lines in every fourth set, starting at set offset
task automatic stport_hit_lines(int tag, int offset, output logic [37:0] lines[$]);
  lines.delete();
  for (int i = 0; i < 32; i++) lines.push_back(ln(tag, 4 * i + offset));
  fill_lines(lines, 1);
endtask

// Woken stores against a stream of store hits
task automatic test_store_wake_throughput();
  localparam int N = 400;
  localparam int MISSES = 4;
  localparam int PER_MISS = 4;
  logic [37:0] hits[$];
  logic [37:0] missing[MISSES];
  logic [4:0] ids[MISSES];
  int parked[$];
  int parked_line[$];
  int stream[$];
  longint start;
  longint last;
  int closed;
  int lat;
  int lat_max = 0;
  int lat_sum = 0;
  int answered = 0;
  begin_test();
  stport_hit_lines(1300, 0, hits);

  // Park four stores in each of four held misses
  hold_reads = 1;
  for (int i = 0; i < MISSES; i++) begin
    missing[i] = ln(1301 + i, 2 + 8 * i);
    scramble_line(missing[i]);
    for (int k = 0; k < PER_MISS; k++) begin
      parked.push_back(store(0, ad(missing[i], k == PER_MISS - 1 ? 0 : k), rnd64(),
                             k == PER_MISS - 1 ? 8'h3c : 8'hff));
      parked_line.push_back(i);
    end
  end
  foreach (missing[i]) begin
    wait_req(`RBH_REQ_READ_UNIQUE, missing[i]);
    ids[i] = read_txn(`RBH_REQ_READ_UNIQUE, missing[i]);
  end
  wait_accepted(parked[parked.size() - 1]);
  hold_reads = 0;
  $display("[%0d] %0d stores parked in %0d misses", cyc, parked.size(), MISSES);

  // Stream one store hit per cycle and release one refill every 80 cycles
  start = cyc + 4;
  for (int k = 0; k < N; k++)
    stream.push_back(store(NH > 1 ? k % 2 : 0, ad(hits[$urandom_range(31, 0)], $urandom_range(7, 0)), rnd64(),
                           8'hff, 0, 0, start + k));
  for (int i = 0; i < MISSES; i++) begin
    until_cycle(start + 60 + 80 * i);
    $display("[%0d] release refill of line %h", cyc, missing[i]);
    release_line(missing[i], cyc + 1);
  end
  wait_core(N * 4 + 2000);

  // Port cycles lost to wake-ups and allocations
  last = last_accepted(stream);
  closed = int'(last - start + 1) - N;
  foreach (parked[i]) begin
    if (!rsp_cycle.exists(parked[i])) continue;
    answered++;
    lat = int'(rsp_cycle[parked[i]] - mshr_ids[ids[parked_line[i]]].last_sent);
    lat_sum += lat;
    if (lat > lat_max) lat_max = lat;
  end
  check(answered == parked.size(), $sformatf("%0d of %0d woken stores answered", answered, parked.size()));
  foreach (parked[i])
    check(!rsp_cycle.exists(parked[i]) || rsp_cycle[parked[i]] < last,
          $sformatf("woken store %0d answered after the stream ended, outside the measured window", i));
  $display("[%0d] %0d stream stores in %0d cycles, %0d woken stores, %0d refills", cyc, N, last - start + 1,
           parked.size(), MISSES);
  measure("store_wake_closed_cycles", $sformatf("%0d", closed), $sformatf("%0d", parked.size() + MISSES),
          closed <= parked.size() + MISSES);
  stport_info("store_wake_port_rate", $sformatf("%.4f", real'(N) / real'(last - start + 1)));
  stport_info("store_wake_latency_max", $sformatf("%0d", lat_max));
  stport_info("store_wake_latency_mean", $sformatf("%.1f", real'(lat_sum) / real'(answered == 0 ? 1 : answered)));

  // Every byte of the refilled lines
  foreach (missing[i]) for (int d = 0; d < 8; d++) void'(load(0, ad(missing[i], d)));
  wait_quiet();
  foreach (missing[i])
    check(count_req(`RBH_REQ_READ_UNIQUE, missing[i]) == 1, $sformatf("line %h read more than once", missing[i]));
  flush_check();
  end_checks();
endtask

// Stores that overflow the slots of one miss wait in the hold FIFO
task automatic hold_slots_run(int held);
  localparam int N = 400;
  localparam int WAIT = 150;
  logic [37:0] hits[$];
  logic [37:0] m = ln(1320 + held, 6);
  int parked[$];
  int all[$];
  longint start;
  longint release_at;
  longint last;
  int closed_wait;
  int closed_after;
  $display("[%0d] hold run: %0d stores past the last slot", cyc, held);
  begin_test();
  stport_hit_lines(1310 + held, 1, hits);
  scramble_line(m);

  // Fill every slot of the miss, then the hold FIFO, then stream hits
  hold_reads = 1;
  start = cyc + 4;
  for (int k = 0; k < STPORT_SLOTS + held; k++) parked.push_back(store(0, ad(m, k % 8), rnd64(), 8'hff, 0, 0, start));
  all = parked;
  for (int k = 0; k < N; k++)
    all.push_back(store(NH > 1 ? (k + 1) % 2 : 0, ad(hits[$urandom_range(31, 0)], $urandom_range(7, 0)), rnd64(),
                        8'hff, 0, 0, start + k));
  wait_req(`RBH_REQ_READ_UNIQUE, m);
  hold_reads = 0;
  release_at = start + WAIT;
  until_cycle(release_at);
  $display("[%0d] release refill of line %h", cyc, m);
  release_line(m, cyc + 1);
  wait_core(N * 4 + 2000);

  // Compare the port before and after the refill
  last = last_accepted(all);
  closed_wait = int'(release_at - start) - taken_between(all, start, release_at);
  closed_after = int'(last - release_at + 1) - taken_between(all, release_at, last + 1);
  $display("[%0d] %0d stores accepted before the refill in %0d cycles, the rest by cycle %0d", cyc,
           taken_between(all, start, release_at), WAIT, last);
  measure($sformatf("store_hold%0d_closed_while_waiting", held), $sformatf("%0d", closed_wait),
          $sformatf("%0d", held), closed_wait <= held);
  measure($sformatf("store_hold%0d_closed_after_refill", held), $sformatf("%0d", closed_after),
          $sformatf("%0d", STPORT_SLOTS + held + 1), closed_after <= STPORT_SLOTS + held + 1);
  stport_info($sformatf("store_hold%0d_port_rate", held), $sformatf("%.4f", real'(all.size()) / real'(last - start + 1)));

  // Every byte of the line after the held stores
  for (int d = 0; d < 8; d++) void'(load(0, ad(m, d)));
  wait_quiet();
  check(count_req(`RBH_REQ_READ_UNIQUE, m) == 1, $sformatf("line %h read more than once", m));
  flush_check();
  end_checks();
endtask

// Stores to the bytes of a load that replays behind a refill write
task automatic hold_replay_run();
  localparam int N = 400;
  localparam int MISSES = 4;
  logic [37:0] hits[$];
  logic [37:0] missing[MISSES];
  int parked[$];
  int loads[$];
  int stores[$];
  logic [40:0] previous;
  longint start;
  longint last;
  int replayed = 0;
  int closed;
  $display("[%0d] hold run: stores behind replayed loads", cyc);
  begin_test();
  stport_hit_lines(1330, 3, hits);

  hold_reads = 1;
  for (int i = 0; i < MISSES; i++) begin
    missing[i] = ln(1331 + i, 2 + 8 * i);
    scramble_line(missing[i]);
    parked.push_back(store(0, ad(missing[i], i), rnd64()));
    parked.push_back(store(0, ad(missing[i], i + 4), rnd64(), 8'hf0));
  end
  foreach (missing[i]) wait_req(`RBH_REQ_READ_UNIQUE, missing[i]);
  wait_accepted(parked[parked.size() - 1]);
  hold_reads = 0;

  // Each store writes the doubleword that the load of the previous cycle read
  start = cyc + 4;
  previous = {hits[0], 3'd0};
  for (int k = 0; k < N; k++) begin
    logic [40:0] dw = {hits[$urandom_range(31, 0)], 3'($urandom())};
    loads.push_back(load(0, {dw, 3'b000}, 8'hff, 0, 0, start + k));
    if (k > 0) stores.push_back(store(0, {previous, 3'b000}, rnd64(), 8'hff, 0, 0, start + k));
    previous = dw;
  end
  for (int i = 0; i < MISSES; i++) begin
    until_cycle(start + 50 + 80 * i);
    release_line(missing[i], cyc + 1);
  end
  wait_core(N * 4 + 2000);

  // Replayed loads may each hold one store
  foreach (loads[i]) if (rsp_cycle.exists(loads[i]) && rsp_cycle[loads[i]] - acc_cycle[loads[i]] > 3) replayed++;
  last = last_accepted(stores);
  closed = int'(last - start) - stores.size();
  $display("[%0d] %0d stores in %0d cycles, %0d loads replayed, %0d stores woken, %0d refills", cyc, stores.size(),
           last - start, replayed, parked.size(), MISSES);
  stport_info("store_hold_replayed_loads", $sformatf("%0d", replayed));
  measure("store_hold_replay_closed_cycles", $sformatf("%0d", closed),
          $sformatf("%0d", parked.size() + MISSES + replayed), closed <= parked.size() + MISSES + replayed);
  stport_info("store_hold_replay_port_rate", $sformatf("%.4f", real'(stores.size()) / real'(last - start)));

  foreach (missing[i]) for (int d = 0; d < 8; d++) void'(load(0, ad(missing[i], d)));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_store_hold_retry_throughput();
  hold_slots_run(1);
  hold_slots_run(2);
  hold_replay_run();
endtask

// A data beat after both refill beats and before CompAck
task automatic late_beat_run(bit store_miss, bit beat);
  logic [37:0] x = ln(1340 + 2 * store_miss + beat, 20 + 2 * store_miss + beat);
  logic [2:0] op = store_miss ? `RBH_REQ_READ_UNIQUE : `RBH_REQ_READ_SHARED;
  logic [511:0] v;
  logic [4:0] id;
  snoop_rec_t sr;
  longint late_at;
  longint raised = -1;
  int acks;
  int reqs;
  int t;
  bit err;
  $display("[%0d] late beat run: %s miss, extra beat %0d", cyc, store_miss ? "store" : "load", beat);
  lim_rsp = 1;
  begin_test();
  apb_write(`RBH_REG_CTRL, ((32'h1 << NH) - 1) | 32'h100, err);

  // Hold CompAck back by spending the last RSP-out credit on a snoop
  lim_rsp = 0;
  tick(2);
  while (crd_rsp != 0) snoop_now(`RBH_SNP_SHARED, ln(1350, 21), sr);

  // Park requests behind a held miss
  scramble_line(x);
  hold_reads = 1;
  reqs = req_log.size();
  if (store_miss) t = store(0, ad(x, 6), rnd64(), 8'h5a);
  t = load(0, ad(x, 1));
  t = load(0, ad(x, 6));
  if (store_miss) t = store(0, ad(x, 2), rnd64());
  t = load(0, ad(x, 2), 8'h0f);
  wait_req(op, x);
  wait_accepted(t);
  hold_reads = 0;
  id = read_txn(op, x);
  tick(2);
  check(m_irq == 0, "ERR set before the refill");

  // Send both beats and a third one right behind them
  acks = compack_count;
  v = mem_get(x);
  mshr_ids[id].stage = 1;
  dir[x] = DIR_OWNER;
  dat_queue.push_back('{id, 1'b0, `RBH_ST_E, v[255:0], cyc + 1});
  dat_queue.push_back('{id, 1'b1, `RBH_ST_E, v[511:256], cyc + 1});
  dat_queue.push_back('{id, beat, `RBH_ST_E, {4{rnd64()}}, cyc + 1});
  while (dat_queue.size() != 0) begin
    if (m_irq && raised < 0) raised = cyc;
    tick();
  end
  late_at = cyc;
  while (cyc < late_at + 10) begin
    if (m_irq && raised < 0) raised = cyc;
    tick();
  end
  $display("[%0d] extra beat on ID %0d in cycle %0d, m_irq from %0d", cyc, id, late_at, raised);
  check(compack_count == acks, "CompAck sent before the extra beat arrived");
  check(raised >= late_at && raised - late_at <= 5,
        $sformatf("ERR bit 0 seen %0d cycles after the extra beat", raised - late_at));
  apb_expect(`RBH_REG_ERR, 32'h1, 0, "ERR after a beat behind a complete refill");

  // CompAck follows, and the line holds the refill with the parked stores
  lim_rsp = 8;
  wait_core();
  wait_quiet();
  check(compack_count == acks + 1, $sformatf("%0d CompAcks for one refill", compack_count - acks));
  check(count_after(op, x, reqs) == 1, "line read again after the extra beat");
  check(credits_home(), $sformatf("credits held after the extra beat: DAT-in %0d", have_dat));
  for (int d = 0; d < 8; d++) t = load(0, ad(x, d));
  wait_quiet();
  apb_write(`RBH_REG_ERR, 32'h1, err);
  apb_expect(`RBH_REG_ERR, 32'h0, 0, "ERR after clear");
  apb_write(`RBH_REG_CTRL, (32'h1 << NH) - 1, err);
  flush_check();
  end_checks();
endtask

task automatic test_proto_err_dat_late_beat();
  late_beat_run(0, 1);
  late_beat_run(0, 0);
  late_beat_run(1, 1);
  late_beat_run(1, 0);
endtask

// Refill beats of several misses interleaved on DAT-in
task automatic interleave_run(int order[$]);
  int count = order.size() / 2;
  logic [37:0] lines[$];
  logic [2:0] ops[$];
  logic [4:0] ids[$];
  string text = "";
  int acks;
  int reqs;
  int t;
  foreach (order[i]) text = {text, $sformatf(" %c%0d", 8'(65 + order[i] / 2), order[i] % 2)};
  $display("[%0d] interleave run:%s", cyc, text);
  begin_test();
  hold_reads = 1;
  reqs = req_log.size();

  // Loads miss on even lines, stores on odd ones, with parked requests behind
  for (int i = 0; i < count; i++) begin
    lines.push_back(ln(1360 + order.size(), 40 + 9 * i));
    ops.push_back(i % 2 ? `RBH_REQ_READ_UNIQUE : `RBH_REQ_READ_SHARED);
    scramble_line(lines[i]);
    if (i % 2) begin
      t = store(0, ad(lines[i], 3), rnd64());
      t = store(0, ad(lines[i], 5), rnd64(), 8'hc3);
      t = load(0, ad(lines[i], 5));
    end else begin
      t = load(0, ad(lines[i], 0));
      t = load(0, ad(lines[i], 7), 8'h81);
    end
  end
  foreach (lines[i]) begin
    wait_req(ops[i], lines[i]);
    ids.push_back(read_txn(ops[i], lines[i]));
  end
  wait_accepted(t);
  hold_reads = 0;
  tick(2);

  // Send the beats in the order given
  acks = compack_count;
  foreach (lines[i]) begin
    mshr_ids[ids[i]].stage = 1;
    dir[lines[i]] = DIR_OWNER;
  end
  foreach (order[i]) begin
    int n = order[i] / 2;
    logic [511:0] v = mem_get(lines[n]);
    dat_queue.push_back('{ids[n], 1'(order[i] % 2), `RBH_ST_E, order[i] % 2 ? v[511:256] : v[255:0], cyc + 1});
  end
  wait_core(2000);
  wait_quiet(2000);
  check(compack_count == acks + count, $sformatf("%0d CompAcks for %0d refills", compack_count - acks, count));
  foreach (lines[i])
    check(count_after(ops[i], lines[i], reqs) == 1, $sformatf("line %h read %0d times", lines[i],
                                                            count_after(ops[i], lines[i], reqs)));
  check(credits_home(), "credits missing after the interleaved refills");

  // Every byte of every line against the model
  foreach (lines[i]) for (int d = 0; d < 8; d++) t = load(0, ad(lines[i], d));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_miss_refill_interleave();
  interleave_run('{0, 2, 1, 3});
  interleave_run('{2, 0, 1, 3});
  interleave_run('{0, 2, 3, 1});
  interleave_run('{2, 0, 3, 1});
  interleave_run('{0, 2, 1, 4, 3, 6, 5, 7});
  interleave_run('{6, 4, 2, 0, 7, 5, 3, 1});
  interleave_run('{0, 2, 4, 6, 1, 3, 5, 7});
endtask
