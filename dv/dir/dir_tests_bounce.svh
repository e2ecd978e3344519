// Accesses beside bouncing evictions

localparam int BOUNCE_FIRST_SET = 20;
localparam int BOUNCE_HIT_WAIT = 300;
localparam int BOUNCE_DRAIN_LIMIT = 6000;

// Snoops, tag writes and allocations that succeed can each cost a hit a
// further replay, outside the 6-cycle bound of hit_under_bounce.
localparam int BOUNCE_MIXED_HIT_BOUND = 30;

// Name a figure after the hart that misses and the hart that is timed
function automatic string bounce_label(string base, int miss_hart, int h);
  return NH > 1 ? $sformatf("%s_m%0d_h%0d", base, miss_hart, h) : base;
endfunction

function automatic longint read_cycle(logic [37:0] line);
  foreach (req_log[i])
    if (req_log[i].line == line && req_log[i].op <= `RBH_REQ_UPGRADE) return req_log[i].cycle;
  return -1;
endfunction

function automatic int read_count(logic [37:0] line);
  return count_req(`RBH_REQ_READ_SHARED, line) + count_req(`RBH_REQ_READ_UNIQUE, line) +
         count_req(`RBH_REQ_UPGRADE, line);
endfunction

// First write-back request of a set from a given point of the request log
function automatic longint set_writeback_cycle(int set, int from);
  for (int j = from; j < req_log.size(); j++)
    if (req_log[j].op >= `RBH_REQ_WB_RELEASE && req_log[j].line[6:0] == set[6:0]) return req_log[j].cycle;
  return -1;
endfunction

// Fill 8 + extra sets with dirty lines and bring one miss per set into the cache from one hart
// The home holds every write-back acknowledgment. Seven misses take the seven
// entries that evictions may use and finish, the eighth waits for an entry
// with its read unsent, and the extra misses wait behind it.
task automatic bounce_build(int miss_hart, int tag, int extra, output logic [37:0] lines[$],
                            output logic [511:0] data[$], output logic [37:0] misses[$], output int tickets[$],
                            output int waiting);
  int done = 0;
  tickets.delete();
  wbfull_sets(tag, BOUNCE_FIRST_SET, 8 + extra, lines, data, misses);

  // Open seven write-backs and leave one eviction waiting
  hold_wb_acks = 1;
  for (int i = 0; i < 8; i++) tickets.push_back(load(miss_hart, ad(misses[i], i % 8)));
  for (int i = 0; i < 2000 && !(done >= 7 && writebacks_open() == 7); i++) begin
    tick();
    done = count_done(tickets);
  end
  tick(20);
  waiting = -1;
  for (int i = 0; i < 8; i++) if (waiting < 0 && !rsp_cycle.exists(tickets[i])) waiting = i;
  check(count_done(tickets) == 7 && writebacks_open() == 7 && waiting >= 0 && read_count(misses[waiting]) == 0,
        $sformatf("%0d of 8 misses done and %0d write-backs open, expected 7 and 7 with one read unsent",
                  count_done(tickets), writebacks_open()));
  if (waiting < 0) waiting = 7;

  // Add the misses that wait behind it
  for (int i = 8; i < 8 + extra; i++) tickets.push_back(load(miss_hart, ad(misses[i], i % 8)));
  tick(60);
  check(writebacks_open() == 7, $sformatf("%0d write-backs open with the later misses waiting", writebacks_open()));
  for (int i = 8; i < 8 + extra; i++)
    check(read_count(misses[i]) == 0 && !rsp_cycle.exists(tickets[i]),
          $sformatf("miss %0d to a full dirty set sent its read with no entry free", i));
  $display("[%0d] bounce: hart %0d has %0d misses waiting, set %0d first, %0d write-backs open", cyc, miss_hart,
           extra + 1, misses[waiting][6:0], writebacks_open());
endtask

// Time loads of one line on one hart, one after another
// A load that gets no response within BOUNCE_HIT_WAIT cycles stops the series,
// because it keeps the load port of its hart closed.
task automatic bounce_hits(int h, logic [37:0] line, bit tx, int count, inout longint worst, inout int stuck,
                           inout int tickets[$]);
  string kind = "plain";
  if (tx) kind = "transactional";
  for (int k = 0; k < count; k++) begin
    int t = load(h, ad(line, k), rnd_be(), tx);
    tickets.push_back(t);
    for (int i = 0; i < BOUNCE_HIT_WAIT && !rsp_cycle.exists(t); i++) tick();
    if (!rsp_cycle.exists(t)) begin
      string state = "not accepted";
      if (acc_cycle.exists(t)) state = "accepted";
      $display("[%0d] bounce: %s load %0d of hart %0d %s, no response in %0d cycles", cyc, kind, k, h, state,
               BOUNCE_HIT_WAIT);
      stuck++;
      return;
    end
    if (rsp_cycle[t] - acc_cycle[t] > worst) worst = rsp_cycle[t] - acc_cycle[t];
    $display("[%0d] bounce: %s load %0d of hart %0d answered %0d cycles after acceptance", cyc, kind, k, h,
             rsp_cycle[t] - acc_cycle[t]);
    tick(3 + k);
  end
endtask

function automatic void bounce_hit_measure(string name, longint worst, int stuck);
  string value = stuck != 0 ? $sformatf(">%0d", BOUNCE_HIT_WAIT) : $sformatf("%0d", worst);
  measure(name, value, $sformatf("%0d", BOUNCE_MIXED_HIT_BOUND), stuck == 0 && worst <= BOUNCE_MIXED_HIT_BOUND);
endfunction

// Release the acknowledgments and wait for every access of the list
task automatic bounce_drain(int tickets[$]);
  longint from = cyc;
  release_wb_acks();
  foreach (tickets[i]) wait_done(tickets[i], BOUNCE_DRAIN_LIMIT);
  $display("[%0d] bounce: %0d accesses answered %0d cycles after the release", cyc, tickets.size(), cyc - from);
endtask

// Plain and transactional hits of every hart while 16 misses wait
// Each hart times plain loads of a clean line, begins a transaction, times
// transactional loads of a dirty line and presents a transactional store to
// that line. Fewer than three entries are free, so the store must wait at the
// port until the acknowledgments come. Every transaction then commits.
task automatic bounce_kinds_run(int miss_hart);
  logic [37:0] lines[$];
  logic [511:0] data[$];
  logic [37:0] misses[$];
  logic [37:0] clean[$];
  logic [37:0] dirty[$];
  int miss_tickets[$];
  int accesses[$];
  int stores[NH];
  int waiting;
  longint e;
  $display("[%0d] bounce kinds: misses from hart %0d", cyc, miss_hart);
  begin_test();
  for (int h = 0; h < NH; h++) begin
    clean.push_back(ln(6400 + h, 100 + h));
    dirty.push_back(ln(6410 + h, 104 + h));
  end
  fill_lines(clean);
  fill_lines(dirty, 1);
  bounce_build(miss_hart, 6000, 15, lines, data, misses, miss_tickets, waiting);

  // Time plain and transactional hits on every hart
  for (int h = 0; h < NH; h++) begin
    longint plain_worst = 0;
    longint tx_worst = 0;
    int plain_stuck = 0;
    int tx_stuck = 0;
    bounce_hits(h, clean[h], 0, 4, plain_worst, plain_stuck, accesses);
    txn(h, `RBH_CMD_TBEGIN);
    bounce_hits(h, dirty[h], 1, 4, tx_worst, tx_stuck, accesses);
    stores[h] = store(h, ad(dirty[h], 6), rnd64(), 8'hff, 1);
    bounce_hit_measure(bounce_label("bounce_kinds_plain_hit_latency", miss_hart, h), plain_worst, plain_stuck);
    bounce_hit_measure(bounce_label("bounce_kinds_tx_hit_latency", miss_hart, h), tx_worst, tx_stuck);
  end

  // Check that nothing moved at the port that must wait
  tick(20);
  for (int h = 0; h < NH; h++)
    check(!acc_cycle.exists(stores[h]), $sformatf("hart %0d store accepted with %0d write-backs open", h,
                                                  writebacks_open()));
  check(count_done(miss_tickets) == 7, $sformatf("%0d misses answered while the home held every entry",
                                                count_done(miss_tickets) - 7));

  // Drain, then commit every transaction
  foreach (miss_tickets[i]) accesses.push_back(miss_tickets[i]);
  for (int h = 0; h < NH; h++) accesses.push_back(stores[h]);
  bounce_drain(accesses);
  for (int h = 0; h < NH; h++) begin
    int tc = command(h, `RBH_CMD_TCOMMIT);
    wait_commit(h, 0, e, 500);
    check(e - 1 - acc_cycle[tc] <= 3, $sformatf("hart %0d commit point %0d cycles after TCOMMIT", h,
                                                e - 1 - acc_cycle[tc]));
  end
  wait_quiet();
  flush_check();
endtask

task automatic test_bounce_hit_kinds();
  for (int miss_hart = 0; miss_hart < NH; miss_hart++) bounce_kinds_run(miss_hart);
  end_checks();
endtask

// Hits and a miss to an empty set while 15 misses wait, one MSHR left
// The miss to an empty set needs no entry, so its read must leave as soon
// after acceptance as it does with the write-back buffer empty.
task automatic bounce_nearly_full_run(int miss_hart);
  logic [37:0] lines[$];
  logic [511:0] data[$];
  logic [37:0] misses[$];
  logic [37:0] clean[$];
  int miss_tickets[$];
  int accesses[$];
  longint alone[NH];
  int waiting;
  int t;
  $display("[%0d] bounce with one MSHR free: misses from hart %0d", cyc, miss_hart);
  begin_test();

  // Time the read of a miss to an empty set with the buffer empty
  for (int h = 0; h < NH; h++) begin
    logic [37:0] line = ln(6500 + h, 70 + h);
    t = load(h, ad(line, 1));
    wait_done(t, 500);
    alone[h] = read_cycle(line) - acc_cycle[t];
    $display("[%0d] bounce: hart %0d miss alone sends its read %0d cycles after acceptance", cyc, h, alone[h]);
  end
  for (int h = 0; h < NH; h++) clean.push_back(ln(6400 + h, 100 + h));
  fill_lines(clean);
  bounce_build(miss_hart, 6000, 14, lines, data, misses, miss_tickets, waiting);

  // Miss to an empty set, then hits, on every hart
  for (int h = 0; h < NH; h++) begin
    logic [37:0] line = ln(6510 + h, 80 + h);
    longint delay = -1;
    longint worst = 0;
    int stuck = 0;
    t = load(h, ad(line, 2));
    accesses.push_back(t);
    for (int i = 0; i < BOUNCE_HIT_WAIT && read_count(line) == 0; i++) tick();
    if (read_count(line) != 0 && acc_cycle.exists(t)) delay = read_cycle(line) - acc_cycle[t];
    $display("[%0d] bounce: hart %0d miss to an empty set sent its read %0d cycles after acceptance", cyc, h, delay);
    measure(bounce_label("bounce_nearly_full_read_delay", miss_hart, h),
            delay < 0 ? $sformatf(">%0d", BOUNCE_HIT_WAIT) : $sformatf("%0d", delay), $sformatf("%0d", alone[h]),
            delay >= 0 && delay <= alone[h]);
    for (int i = 0; i < BOUNCE_HIT_WAIT && !rsp_cycle.exists(t); i++) tick();
    bounce_hits(h, clean[h], 0, 4, worst, stuck, accesses);
    bounce_hit_measure(bounce_label("bounce_nearly_full_hit_latency", miss_hart, h), worst, stuck);
  end
  check(count_done(miss_tickets) == 7, $sformatf("%0d misses answered while the home held every entry",
                                                count_done(miss_tickets) - 7));

  // Drain
  foreach (miss_tickets[i]) accesses.push_back(miss_tickets[i]);
  bounce_drain(accesses);
  wait_quiet();
  flush_check();
endtask

task automatic test_bounce_hit_nearly_full();
  for (int miss_hart = 0; miss_hart < NH; miss_hart++) bounce_nearly_full_run(miss_hart);
  end_checks();
endtask

// Snoops answered while 16 misses wait
// The snoops hit a dirty line in the array, lines whose WriteBackRelease the
// home holds, a line whose miss waits and dirty lines of the waiting sets,
// which a waiting eviction may have chosen. Every SnpResp must come within
// 12 cycles and every second data beat within 14. Loads of a clean line are
// timed on every hart meanwhile.
task automatic bounce_snoop_run(int miss_hart, inout longint resp_worst, inout longint data_worst);
  logic [37:0] lines[$];
  logic [511:0] data[$];
  logic [37:0] misses[$];
  logic [37:0] clean[$];
  logic [37:0] hot = ln(6420, 110);
  logic [37:0] spare = ln(6430, 111);
  logic [37:0] held[$];
  logic [511:0] held_data[$];
  logic [37:0] targets[$];
  logic [1:0] states[$];
  logic [511:0] expected[$];
  bit has_data[$];
  bit ops[$];
  int miss_tickets[$];
  int accesses[$];
  int seqs[$];
  int waiting;
  int reqs;
  int first_waiting;
  $display("[%0d] bounce snoops: misses from hart %0d", cyc, miss_hart);
  begin_test();
  for (int h = 0; h < NH; h++) clean.push_back(ln(6400 + h, 100 + h));
  clean.push_back(spare);
  fill_lines(clean);
  fill_lines('{hot}, 1);
  reqs = req_log.size();
  bounce_build(miss_hart, 6000, 15, lines, data, misses, miss_tickets, waiting);

  // Lines whose WriteBackRelease is held, with their data
  for (int j = reqs; j < req_log.size(); j++)
    if (req_log[j].op == `RBH_REQ_WB_RELEASE)
      foreach (lines[w])
        if (lines[w] == req_log[j].line) begin
          held.push_back(lines[w]);
          held_data.push_back(data[w]);
        end
  check(held.size() == 7, $sformatf("%0d WriteBackRelease messages held, expected 7", held.size()));
  if (held.size() < 2) begin
    release_wb_acks();
    wait_quiet();
    return;
  end

  // Choose the snoops and their answers from the snoop answer table
  first_waiting = misses[waiting][6:0] - BOUNCE_FIRST_SET;
  targets = '{hot, held[0], held[1], misses[9], lines[8 * 10 + 2], lines[8 * first_waiting + 1],
              lines[8 * first_waiting + 5], spare};
  ops = '{`RBH_SNP_SHARED, `RBH_SNP_INVALIDATE, `RBH_SNP_SHARED, `RBH_SNP_SHARED, `RBH_SNP_INVALIDATE,
          `RBH_SNP_INVALIDATE, `RBH_SNP_SHARED, `RBH_SNP_INVALIDATE};
  states = '{`RBH_ST_S, `RBH_ST_I, `RBH_ST_I, `RBH_ST_I, `RBH_ST_I, `RBH_ST_I, `RBH_ST_S, `RBH_ST_I};
  has_data = '{1, 1, 1, 0, 1, 1, 1, 0};
  expected = '{arch_line(hot), held_data[0], held_data[1], 512'h0, data[8 * 10 + 2], data[8 * first_waiting + 1],
               data[8 * first_waiting + 5], 512'h0};

  // Send the snoops and time hits meanwhile
  snoop_bound_check = 1'b0;
  foreach (targets[i]) seqs.push_back(snoop_send(ops[i], targets[i]));
  for (int h = 0; h < NH; h++) begin
    longint worst = 0;
    int stuck = 0;
    bounce_hits(h, clean[h], 0, 3, worst, stuck, accesses);
    bounce_hit_measure(bounce_label("bounce_snoop_hit_latency", miss_hart, h), worst, stuck);
  end
  foreach (seqs[i]) wait_snoop(seqs[i], 500);
  snoop_bound_check = 1'b1;
  foreach (seqs[i]) begin
    snoop_rec_t r = snoops[seqs[i]];
    check_snoop(r, states[i], has_data[i], expected[i], $sformatf("snoop %0d beside waiting misses:", i));
    if (r.resp - r.sent > resp_worst) resp_worst = r.resp - r.sent;
    if (r.has_data && r.last_beat - r.sent > data_worst) data_worst = r.last_beat - r.sent;
    $display("[%0d] bounce: snoop %0d of line %h answered after %0d cycles, last beat after %0d", cyc, i, r.line,
             r.resp - r.sent, r.has_data ? r.last_beat - r.sent : 0);
  end

  // Drain
  foreach (miss_tickets[i]) accesses.push_back(miss_tickets[i]);
  bounce_drain(accesses);
  wait_quiet();
  flush_check();
endtask

task automatic test_bounce_snoops();
  longint resp_worst = 0;
  longint data_worst = 0;
  for (int miss_hart = 0; miss_hart < NH; miss_hart++) bounce_snoop_run(miss_hart, resp_worst, data_worst);
  measure("bounce_snoop_response_cycles", $sformatf("%0d", resp_worst), "12", resp_worst <= 12);
  measure("bounce_snoop_data_cycles", $sformatf("%0d", data_worst), "14", data_worst <= 14);
  end_checks();
endtask

// Misses and stores beyond the MSHRs drain once the acknowledgments come
// With 16 misses waiting, every hart presents two load misses to empty sets,
// two plain stores to one doubleword of an absent line and a store miss to
// another absent line, and the other hart a load miss to the first waiting
// set. The acknowledgments are then released by rising ID. The load of the
// waiting set must send its read after that set's eviction, every line must
// be read once, and each full set must write back one victim with its data.
task automatic bounce_drain_run(int miss_hart);
  logic [37:0] lines[$];
  logic [511:0] data[$];
  logic [37:0] misses[$];
  logic [37:0] late[$];
  logic [37:0] stored[$];
  logic [37:0] set_line;
  int miss_tickets[$];
  int accesses[$];
  int late_tickets[$];
  int stores[$];
  int waiting;
  int reqs;
  int logs;
  int set_load;
  int inversions = 0;
  int t;
  longint release_at;
  longint set_read;
  longint set_wb;
  $display("[%0d] bounce drain: misses from hart %0d", cyc, miss_hart);
  begin_test();
  reqs = req_log.size();
  logs = wb_log.size();
  bounce_build(miss_hart, 6000, 15, lines, data, misses, miss_tickets, waiting);

  // Present accesses beyond the MSHRs on every hart
  for (int h = 0; h < NH; h++) begin
    logic [37:0] a = ln(7100 + h, 50 + h);
    logic [37:0] b = ln(7110 + h, 52 + h);
    for (int j = 0; j < 2; j++) begin
      late.push_back(ln(7120 + 2 * h + j, 54 + 2 * h + j));
      late_tickets.push_back(load(h, ad(late[late.size() - 1], j + 3)));
    end
    stores.push_back(store(h, ad(a, 0), rnd64(), 8'hff));
    stores.push_back(store(h, ad(a, 0), rnd64(), 8'h3c));
    stores.push_back(store(h, ad(b, 1), rnd64(), 8'hff));
    stored.push_back(a);
    stored.push_back(b);
  end
  set_line = ln(6040, misses[waiting][6:0]);
  set_load = load((miss_hart + 1) % NH, ad(set_line, 4));
  tick(60);
  foreach (stores[i]) check(!acc_cycle.exists(stores[i]), $sformatf("store %0d accepted with 7 write-backs open", i));
  foreach (late[i])
    $display("[%0d] bounce: late miss %0d accepted %0d, read sent %0d", cyc, i, acc_cycle.exists(late_tickets[i]),
             read_count(late[i]) != 0);

  // Release the acknowledgments by rising ID and drain
  release_at = cyc;
  wbfull_release(WBFULL_UP, 4);
  foreach (miss_tickets[i]) accesses.push_back(miss_tickets[i]);
  foreach (late_tickets[i]) accesses.push_back(late_tickets[i]);
  foreach (stores[i]) accesses.push_back(stores[i]);
  accesses.push_back(set_load);
  bounce_drain(accesses);
  wait_quiet();

  // The waiting set's eviction before the later read of that set
  set_wb = set_writeback_cycle(misses[waiting][6:0], reqs);
  set_read = read_cycle(set_line);
  $display("[%0d] bounce: waiting set %0d wrote back in cycle %0d, later miss of the set read in cycle %0d", cyc,
           misses[waiting][6:0], set_wb, set_read);
  check(set_wb >= release_at && set_read > set_wb,
        $sformatf("later miss to waiting set %0d read in cycle %0d, the set's eviction left in cycle %0d",
                  misses[waiting][6:0], set_read, set_wb));
  check(read_cycle(misses[waiting]) > release_at,
        $sformatf("waiting miss read in cycle %0d, before the release in %0d", read_cycle(misses[waiting]), release_at));

  // One read per line, and the order in which the waiting misses read
  foreach (misses[i]) check(read_count(misses[i]) == 1, $sformatf("line %h read %0d times", misses[i],
                                                                   read_count(misses[i])));
  foreach (late[i]) check(read_count(late[i]) == 1, $sformatf("line %h read %0d times", late[i], read_count(late[i])));
  foreach (stored[i]) check(read_count(stored[i]) == 1, $sformatf("line %h read %0d times", stored[i],
                                                                  read_count(stored[i])));
  for (int i = 9; i < misses.size(); i++) if (read_cycle(misses[i]) < read_cycle(misses[i - 1])) inversions++;
  rate_info($sformatf("bounce_drain_read_inversions%s", NH > 1 ? $sformatf("_m%0d", miss_hart) : ""),
            $sformatf("%0d", inversions));
  wbfull_victim_check(lines, data, misses.size(), reqs, logs, misses[waiting][6:0]);

  // Read the stored lines back
  foreach (stored[i]) for (int d = 0; d < 2; d++) t = load(i / 2 % NH, ad(stored[i], d));
  wait_quiet();
  flush_check();
endtask

task automatic test_bounce_drain_order();
  for (int miss_hart = 0; miss_hart < NH; miss_hart++) bounce_drain_run(miss_hart);
  end_checks();
endtask

// Misses to empty sets on consecutive cycles beside held write-backs
// Seven WriteBackRelease messages are held, and with waiting_miss one more
// miss waits for an entry. Misses to empty sets then come one per cycle, 16
// or the 15 that the MSHRs leave, from one hart or from the harts in turn.
// They need no entry, so their reads must leave on consecutive cycles and
// the last no later after the first acceptance than with the buffer empty.
task automatic bounce_burst(int mode, int count, bit held, bit waiting_miss, output longint gap,
                            output longint last, output int reads);
  logic [37:0] lines[$];
  logic [511:0] data[$];
  logic [37:0] misses[$];
  logic [37:0] burst[$];
  int first[$];
  int tickets[$];
  longint at[$];
  longint acc_first = -1;
  longint start;
  int done = 0;
  lim_req = 15;
  begin_test();

  // Hold seven write-backs, and with waiting_miss one more eviction
  if (held) begin
    wbfull_sets(6000, BOUNCE_FIRST_SET, 8, lines, data, misses);
    hold_wb_acks = 1;
    for (int i = 0; i < (waiting_miss ? 8 : 7); i++) first.push_back(load(0, ad(misses[i], i)));
    for (int i = 0; i < 2000 && !(done >= 7 && writebacks_open() == 7); i++) begin
      tick();
      done = count_done(first);
    end
    tick(20);
    check(count_done(first) == 7 && writebacks_open() == 7,
          $sformatf("%0d misses done and %0d write-backs open, expected 7 and 7", count_done(first),
                    writebacks_open()));
  end

  // Misses to empty sets on consecutive cycles
  read_lat = 60;
  for (int i = 0; i < 200 && crd_req < 15; i++) tick();
  start = cyc + 3;
  for (int i = 0; i < count; i++) begin
    int h = mode < NH ? mode : i % NH;
    burst.push_back(ln(6800 + i, 40 + i * 5));
    tickets.push_back(load(h, ad(burst[i], i % 8), 8'hff, 0, 0, start + i));
  end
  for (int i = 0; i < 400 && at.size() < count; i++) begin
    tick();
    at.delete();
    foreach (burst[k]) if (read_count(burst[k]) != 0) at.push_back(read_cycle(burst[k]));
  end
  at.sort();
  foreach (tickets[i])
    if (acc_cycle.exists(tickets[i]) && (acc_first < 0 || acc_cycle[tickets[i]] < acc_first))
      acc_first = acc_cycle[tickets[i]];
  reads = at.size();
  gap = 0;
  for (int i = 1; i < at.size(); i++) if (at[i] - at[i - 1] > gap) gap = at[i] - at[i - 1];
  last = at.size() != 0 ? at[at.size() - 1] - acc_first : -1;
  $display("[%0d] bounce burst: %0d reads %0d to %0d cycles after the first acceptance, largest gap %0d", cyc,
           at.size(), at.size() != 0 ? at[0] - acc_first : -1, last, gap);

  // Drain
  read_lat = 3;
  foreach (first[i]) tickets.push_back(first[i]);
  bounce_drain(tickets);
  lim_req = 8;
  wait_quiet();
  flush_check();
endtask

task automatic bounce_burst_run(int mode, bit waiting_miss);
  string name;
  int count = waiting_miss ? 15 : 16;
  longint alone_gap;
  longint alone_last;
  longint gap;
  longint last;
  int reads;
  name = "bounce_burst";
  if (waiting_miss) name = {name, "_waiting"};
  if (NH > 1 && mode < NH) name = $sformatf("%s_h%0d", name, mode);
  if (NH > 1 && mode == NH) name = {name, "_alternate"};
  $display("[%0d] %s: %0d misses to empty sets, with the buffer empty and beside held write-backs", cyc, name, count);
  bounce_burst(mode, count, 0, 0, alone_gap, alone_last, reads);
  bounce_burst(mode, count, 1, waiting_miss, gap, last, reads);
  measure({name, "_read_gap"}, reads == count ? $sformatf("%0d", gap) : $sformatf("%0d_of_%0d_reads", reads, count),
          "1", reads == count && gap == 1);
  measure({name, "_last_read_delay"}, $sformatf("%0d", last), $sformatf("%0d", alone_last),
          reads == count && last <= alone_last);
endtask

task automatic test_bounce_back_to_back();
  for (int waiting_miss = 0; waiting_miss < 2; waiting_miss++) begin
    for (int mode = 0; mode < (NH > 1 ? NH + 1 : 1); mode++) bounce_burst_run(mode, waiting_miss);
  end
  end_checks();
endtask

// Time one access of a hart from acceptance to response, -1 when none comes
task automatic full_mshr_access(int h, bit is_store, logic [43:0] addr, bit tx, output longint latency);
  int t = is_store ? store(h, addr, rnd64(), rnd_be(), tx) : load(h, addr, rnd_be(), tx);
  string kind = "load";
  if (is_store) kind = "store";
  latency = -1;
  for (int i = 0; i < BOUNCE_HIT_WAIT && !rsp_cycle.exists(t); i++) tick();
  if (rsp_cycle.exists(t)) latency = rsp_cycle[t] - acc_cycle[t];
  $display("[%0d] full MSHRs: hart %0d %s of dw %h tx %0d accepted in %0d, answered after %0d", cyc, h, kind,
           addr[43:3], tx, acc_cycle.exists(t) ? acc_cycle[t] : -1, latency);
  tick(2);
endtask

// Keep the worst latency, counting an access without response past the wait
function automatic void full_mshr_note(longint latency, inout longint worst);
  check(latency < 0 || latency >= 3, $sformatf("hit answered %0d cycles after acceptance", latency));
  if (latency < 0) worst = BOUNCE_HIT_WAIT + 1;
  else if (latency > worst) worst = latency;
endfunction

// Hits of every hart while the home holds the reads of 16 misses
// The write-back buffer is empty, so the store port stays open. Every load
// and store hit must respond 3 cycles after entry, and a transaction of hits
// must commit within 3 cycles. A store miss then waits for an MSHR in the
// held-store buffer, and the plain hits are timed again beside it.
task automatic full_mshr_run(int miss_hart, inout longint load_worst, inout longint store_worst,
                             inout longint held_load_worst, inout longint held_store_worst);
  logic [37:0] clean[$];
  logic [37:0] dirty[$];
  logic [37:0] empty[$];
  logic [37:0] store_line = ln(7300, 126);
  int tickets[$];
  int store_miss;
  longint latency;
  longint e;
  $display("[%0d] full MSHRs: 16 reads of hart %0d held", cyc, miss_hart);
  begin_test();
  for (int h = 0; h < NH; h++) begin
    clean.push_back(ln(7200 + h, 110 + h));
    dirty.push_back(ln(7210 + h, 114 + h));
  end
  fill_lines(clean);
  fill_lines(dirty, 1);

  // Fill every MSHR with a held read
  hold_reads = 1;
  for (int i = 0; i < 16; i++) begin
    empty.push_back(ln(7220 + i, 60 + i * 3));
    tickets.push_back(load(miss_hart, ad(empty[i], i % 8)));
  end
  for (int i = 0; i < 300; i++) begin
    int sent = 0;
    foreach (empty[k]) if (read_count(empty[k]) != 0) sent++;
    if (sent == 16) break;
    tick();
  end
  foreach (empty[k]) check(read_count(empty[k]) == 1, $sformatf("line %h read %0d times with the reads held", empty[k],
                                                                read_count(empty[k])));

  // Time plain and transactional hits of every hart
  for (int h = 0; h < NH; h++) begin
    int tc;
    for (int k = 0; k < 3; k++) begin
      full_mshr_access(h, 0, ad(clean[h], k), 0, latency);
      full_mshr_note(latency, load_worst);
      full_mshr_access(h, 1, ad(dirty[h], 4 + k), 0, latency);
      full_mshr_note(latency, store_worst);
    end
    txn(h, `RBH_CMD_TBEGIN);
    for (int k = 0; k < 3; k++) begin
      full_mshr_access(h, 0, ad(dirty[h], k), 1, latency);
      full_mshr_note(latency, load_worst);
      full_mshr_access(h, 1, ad(clean[h], 4 + k), 1, latency);
      full_mshr_note(latency, store_worst);
    end
    tc = command(h, `RBH_CMD_TCOMMIT);
    wait_commit(h, 0, e, 500);
    check(e - 1 - acc_cycle[tc] <= 3, $sformatf("hart %0d commit point %0d cycles after TCOMMIT with every MSHR busy",
                                                h, e - 1 - acc_cycle[tc]));
    $display("[%0d] full MSHRs: hart %0d hits timed, worst load %0d and store %0d, commit %0d cycles after TCOMMIT",
             cyc, h, load_worst, store_worst, e - 1 - acc_cycle[tc]);
  end

  // Hold a store miss for an MSHR and time plain hits beside it
  store_miss = store(miss_hart, ad(store_line, 3), rnd64(), 8'hff);
  wait_accepted(store_miss, 500);
  for (int h = 0; h < NH; h++) begin
    for (int k = 0; k < 3; k++) begin
      full_mshr_access(h, 0, ad(clean[h], 4 + k), 0, latency);
      full_mshr_note(latency, held_load_worst);
      full_mshr_access(h, 1, ad(dirty[h], k), 0, latency);
      full_mshr_note(latency, held_store_worst);
    end
  end
  check(count_done(tickets) == 0 && !rsp_cycle.exists(store_miss),
        $sformatf("%0d held misses answered before their reads were served", count_done(tickets)));

  // Serve the reads
  tickets.push_back(store_miss);
  release_reads();
  hold_reads = 0;
  foreach (tickets[i]) wait_done(tickets[i], BOUNCE_DRAIN_LIMIT);
  wait_quiet();
  flush_check();
endtask

task automatic test_full_mshr_hits();
  longint load_worst = 0;
  longint store_worst = 0;
  longint held_load_worst = 0;
  longint held_store_worst = 0;
  for (int miss_hart = 0; miss_hart < NH; miss_hart++)
    full_mshr_run(miss_hart, load_worst, store_worst, held_load_worst, held_store_worst);
  measure("full_mshr_load_hit_latency", $sformatf("%0d", load_worst), "3", load_worst == 3);
  measure("full_mshr_store_hit_latency", $sformatf("%0d", store_worst), "3", store_worst == 3);
  measure("full_mshr_held_load_hit_latency", $sformatf("%0d", held_load_worst), "3", held_load_worst == 3);
  measure("full_mshr_held_store_hit_latency", $sformatf("%0d", held_store_worst), "3", held_store_worst == 3);
  end_checks();
endtask

`DIR_TEST(bounce_hit_kinds)
`DIR_TEST(bounce_hit_nearly_full)
`DIR_TEST(bounce_snoops)
`DIR_TEST(bounce_drain_order)
`DIR_TEST(bounce_back_to_back)
`DIR_TEST(full_mshr_hits)
