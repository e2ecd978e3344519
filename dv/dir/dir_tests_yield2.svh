// Load hits while allocations bounce

localparam int BOUNCE_HIT_BOUND = 30;
localparam int BOUNCE_HITS = 6;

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

// Every way of 23 sets is dirty and the home withholds every write-back
// acknowledgment. Eight misses leave seven WriteBackRelease messages open and
// one eviction waiting for an entry, then 15 misses to other dirty sets fill
// the MSHRs and bounce in the eviction stage until an acknowledgment comes.
// Loads of a present line on every hart must respond within
// BOUNCE_HIT_BOUND cycles of acceptance meanwhile.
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
    $display("[%0d] bounce: hit %0d on hart %0d answered %0d cycles after acceptance", cyc, k, h, wait_cycles);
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
  end_checks();
endtask

`DIR_TEST(hit_under_bounce)
