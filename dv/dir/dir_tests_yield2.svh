// Load hits while allocations bounce

localparam int BOUNCE_HIT_BOUND = 6;
localparam int BOUNCE_HITS = 6;
localparam int BOUNCE_HOLD = 3000;

// Probe the allocation pipe
function automatic bit eviction_waiting();
  return dut.u_cache.u_mshr.u_alloc.wait_valid_reg;
endfunction

function automatic int mshrs_valid();
  int n = 0;
  for (int i = 0; i < 16; i++) if (dut.u_cache.u_mshr.u_alloc.entry_valid[i]) n++;
  return n;
endfunction

function automatic int count_done(int tickets[$]);
  int n = 0;
  foreach (tickets[i]) if (rsp_cycle.exists(tickets[i])) n++;
  return n;
endfunction

function automatic int count_accepted(int tickets[$]);
  int n = 0;
  foreach (tickets[i]) if (acc_cycle.exists(tickets[i])) n++;
  return n;
endfunction

// Build the bounce from one hart and time its hit on the present line
// The hart's stores make every way of 23 sets dirty and its load brings in a
// clean line of another set. The home holds every write-back acknowledgment
// for BOUNCE_HOLD cycles. Seven misses take the seven entries that evictions
// may use and are answered. Sixteen misses to the other dirty sets, presented
// on consecutive cycles, then take every MSHR, one waiting for an entry and
// the others bouncing, and the hart loads the present line 60 cycles after
// the last of them is accepted.
task automatic hit_under_bounce_burst(int h);
  string label = NH > 1 ? $sformatf("hit_under_bounce_burst_h%0d", h) : "hit_under_bounce_burst";
  logic [37:0] lines[$];
  logic [37:0] misses[$];
  logic [37:0] present = ln(6310 + h, 100);
  int first[$];
  int tickets[$];
  longint hold_start;
  longint last_miss = 0;
  longint latency;
  int reads = 0;
  int t;
  begin_test();

  // Dirty every way of 23 sets and bring in the clean line, all from hart h
  for (int s = 0; s < 23; s++) begin
    for (int w = 0; w < 8; w++) lines.push_back(ln(6020 + 20 * h + w, 20 + s));
    misses.push_back(ln(6030 + 20 * h, 20 + s));
  end
  fill_lines(lines, 1, h);
  fill_lines('{present}, 0, h);
  $display("[%0d] %s: 23 dirty sets and line %h present on hart %0d", cyc, label, present, h);

  // Open seven write-backs and wait for their misses
  hold_wb_acks = 1;
  hold_start = cyc;
  for (int i = 0; i < 7; i++) first.push_back(load(h, ad(misses[i], i % 8)));
  for (int i = 0; i < 2000 && !(count_done(first) == 7 && writebacks_open() == 7); i++) tick();
  check(count_done(first) == 7 && writebacks_open() == 7,
        $sformatf("%s: %0d of 7 misses answered and %0d write-backs open, expected 7 and 7", label,
                  count_done(first), writebacks_open()));
  $display("[%0d] %s: 7 misses answered, %0d write-backs open", cyc, label, writebacks_open());

  // Present sixteen misses on consecutive cycles
  for (int i = 7; i < 23; i++) tickets.push_back(load(h, ad(misses[i], i % 8), 8'hff, 0, 0, cyc + 2 + i - 7));
  for (int i = 0; i < 200 && count_accepted(tickets) < 16; i++) tick();
  foreach (tickets[i]) if (acc_cycle.exists(tickets[i]) && acc_cycle[tickets[i]] > last_miss)
    last_miss = acc_cycle[tickets[i]];
  check(count_accepted(tickets) == 16, $sformatf("%s: %0d of 16 misses accepted", label, count_accepted(tickets)));
  if (acc_cycle.exists(tickets[0]))
    $display("[%0d] %s: 16 misses accepted in cycles %0d to %0d", cyc, label, acc_cycle[tickets[0]], last_miss);
  until_cycle(last_miss + 59);
  foreach (misses[i]) if (i >= 7) reads += read_count(misses[i]);
  check(mshrs_valid() == 16 && eviction_waiting() && reads == 0 && count_done(tickets) == 0,
        $sformatf("%s: %0d MSHRs valid, eviction waiting %0d, %0d reads sent and %0d misses answered", label,
                  mshrs_valid(), eviction_waiting(), reads, count_done(tickets)));

  // Time the hit from its entry
  // It is the only load presented, so it enters in its acceptance cycle.
  t = load(h, ad(present, 3), 8'hff, 0, 0, last_miss + 60);
  for (int i = 0; i < 2000 && !rsp_cycle.exists(t); i++) tick();
  latency = rsp_cycle.exists(t) && acc_cycle.exists(t) ? rsp_cycle[t] - acc_cycle[t] : 2000;
  if (acc_cycle.exists(t))
    $display("[%0d] %s: hit entered %0d cycles after presentation and answered %0d cycles after entry, %0d cycles into the hold",
             cyc, label, acc_cycle[t] - (last_miss + 60), latency, cyc - hold_start);
  measure({label, "_latency"}, rsp_cycle.exists(t) ? $sformatf("%0d", latency) : ">2000",
          $sformatf("%0d", BOUNCE_HIT_BOUND), rsp_cycle.exists(t) && latency <= BOUNCE_HIT_BOUND);

  // Hold the acknowledgments to the end of the hold, then drain
  until_cycle(hold_start + BOUNCE_HOLD);
  check(count_done(tickets) == 0 && writebacks_open() == 7,
        $sformatf("%s: %0d of the 16 misses answered and %0d write-backs open after %0d cycles of hold", label,
                  count_done(tickets), writebacks_open(), BOUNCE_HOLD));
  release_wb_acks();
  foreach (tickets[i]) wait_done(tickets[i], 5000);
  $display("[%0d] %s: every miss answered %0d cycles after the release", cyc, label, cyc - hold_start - BOUNCE_HOLD);
  flush_check();
endtask

// Every way of 23 sets is dirty and the home withholds every write-back
// acknowledgment. Eight misses leave seven WriteBackRelease messages open and
// one eviction waiting for an entry, then 15 misses to other dirty sets fill
// the MSHRs and bounce in the eviction stage until an acknowledgment comes.
// Loads of a present line on every hart must respond within
// BOUNCE_HIT_BOUND cycles of entry meanwhile. Each is the only load presented,
// so it enters in its acceptance cycle.
task automatic test_hit_under_bounce();
  logic [37:0] lines[$];
  logic [511:0] data[$];
  logic [37:0] misses[$];
  logic [37:0] present[$];
  int first[$];
  int tickets[$];
  int hits[$];
  int done;
  longint worst = 0;
  int t;
  begin_test();

  // Fill the dirty sets and one clean line to hit
  present.push_back(ln(6300, 100));
  fill_lines(present);
  wbfull_sets(6000, 20, 23, lines, data, misses);
  $display("[%0d] bounce: 23 dirty sets and line %h present", cyc, present[0]);

  // Open seven write-backs and leave the eighth eviction waiting
  hold_wb_acks = 1;
  for (int i = 0; i < 8; i++) first.push_back(load(0, ad(misses[i], i % 8)));
  for (int i = 0; i < 2000; i++) begin
    done = 0;
    foreach (first[k]) if (rsp_cycle.exists(first[k])) done++;
    if (done >= 7 && eviction_waiting()) break;
    tick();
  end
  check(done == 7 && eviction_waiting() && writebacks_open() == 7,
        $sformatf("%0d of 8 misses done, %0d write-backs open, eviction waiting %0d", done, writebacks_open(),
                  eviction_waiting()));
  $display("[%0d] bounce: %0d write-backs open, one eviction waiting", cyc, writebacks_open());

  // Fill the MSHRs with misses whose evictions bounce
  for (int i = 8; i < 23; i++) tickets.push_back(load(0, ad(misses[i], i % 8)));
  tick(60);
  check(mshrs_valid() == 16, $sformatf("%0d MSHRs valid after 16 misses", mshrs_valid()));
  $display("[%0d] bounce: %0d MSHRs valid, %0d misses answered", cyc, mshrs_valid(), count_done(tickets));

  // Time loads of the present line on every hart in turn
  for (int k = 0; k < BOUNCE_HITS; k++) begin
    longint wait_cycles;
    int h = k % NH;
    t = load(h, ad(present[0], k % 8));
    hits.push_back(t);
    for (int i = 0; i < 2000 && !rsp_cycle.exists(t); i++) tick();
    if (!rsp_cycle.exists(t)) begin
      worst = acc_cycle.exists(t) ? cyc - acc_cycle[t] : 2000;
      $display("[%0d] bounce: hit %0d on hart %0d got no response in 2000 cycles", cyc, k, h);
      break;
    end
    wait_cycles = rsp_cycle[t] - acc_cycle[t];
    if (wait_cycles > worst) worst = wait_cycles;
    $display("[%0d] bounce: hit %0d on hart %0d answered %0d cycles after entry", cyc, k, h, wait_cycles);
    tick(7 + k);
  end
  check(count_done(tickets) == 0, $sformatf("%0d bouncing misses answered with the home holding", count_done(tickets)));
  measure("hit_under_bounce_latency", $sformatf("%0d", worst), $sformatf("%0d", BOUNCE_HIT_BOUND),
          hits.size() == BOUNCE_HITS && worst <= BOUNCE_HIT_BOUND);

  // Release the acknowledgments and let the misses finish
  release_wb_acks();
  hold_wb_acks = 0;
  foreach (tickets[i]) wait_done(tickets[i], 5000);
  foreach (first[i]) wait_done(first[i], 5000);
  $display("[%0d] bounce: every miss answered", cyc);
  flush_check();
  for (int h = 0; h < NH; h++) hit_under_bounce_burst(h);
  end_checks();
endtask

`DIR_TEST(hit_under_bounce)
