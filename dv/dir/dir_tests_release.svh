// Misses beside a waiting eviction and snoops behind a full copy queue

localparam int WAITING_HOLD = 120;

// First request of an op to a line, or -1
function automatic longint first_req(logic [2:0] op, logic [37:0] line);
  foreach (req_log[i]) if (req_log[i].op == op && req_log[i].line == line) return req_log[i].cycle;
  return -1;
endfunction

// Any read of a line, or -1
function automatic longint first_read(logic [37:0] line);
  foreach (req_log[i]) if (req_log[i].op <= `RBH_REQ_UPGRADE && req_log[i].line == line) return req_log[i].cycle;
  return -1;
endfunction

// Cycles from acceptance of a miss to its read at the REQ channel, or -1
function automatic longint miss_to_read(int ticket, logic [2:0] op, logic [37:0] line);
  longint r = first_req(op, line);
  if (!acc_cycle.exists(ticket) || r < 0) return -1;
  return r - acc_cycle[ticket];
endfunction

// Whether a WriteBack or Evict of a set was sent since request `from`
function automatic bit set_evicted(logic [6:0] set, int from);
  for (int j = from; j < req_log.size(); j++)
    if (req_log[j].op >= `RBH_REQ_WB_RELEASE && req_log[j].line[6:0] == set) return 1'b1;
  return 1'b0;
endfunction

// Wait until the open write-backs stay unchanged for a while
task automatic settle_writebacks(int quiet_cycles, int limit = 1000);
  int open = writebacks_open();
  int still = 0;
  for (int i = 0; i < limit && still < quiet_cycles; i++) begin
    tick();
    if (writebacks_open() == open) still++;
    else begin
      open = writebacks_open();
      still = 0;
    end
  end
endtask

// Misses beside an eviction that waits for a write-back entry
// Nine sets are filled with dirty lines. With an empty buffer, each hart
// misses once on an empty set with a load and once with a store. The home then
// holds every acknowledgment, and misses to the full sets evict until one
// eviction waits for an entry with its read unsent. Each hart misses again on
// empty sets, and a later load misses on the set of the waiting eviction. The
// load misses must send their reads as fast as with the empty buffer. The
// stores must wait at the port, because fewer than three entries are free,
// and the later miss of the waiting set must send its read only after that
// set's eviction and the older miss's read.
task automatic test_miss_beside_waiting_eviction();
  logic [37:0] lines[$];
  logic [511:0] data[$];
  logic [37:0] misses[$];
  logic [37:0] later;
  int miss_loads[$];
  int empty_loads[NH];
  int empty_stores[NH];
  int wait_loads[NH];
  int wait_stores[NH];
  longint empty_load_lat[NH];
  longint empty_store_lat[NH];
  longint wait_load_lat[NH];
  longint wait_store_lat[NH];
  longint held_until;
  longint evict_req;
  longint older_read;
  longint later_read;
  int waiting = -1;
  int later_load;
  int reqs;
  int t;
  begin_test();
  wbfull_sets(7000, 40, 9, lines, data, misses);

  // Measure load and store misses with an empty buffer
  for (int h = 0; h < NH; h++) begin
    logic [37:0] load_line = ln(7100 + h, 60 + h);
    logic [37:0] store_line = ln(7110 + h, 70 + h);
    empty_loads[h] = load(h, ad(load_line, 2));
    wait_done(empty_loads[h], 500);
    empty_stores[h] = store(h, ad(store_line, 3), rnd64(), 8'hff);
    wait_done(empty_stores[h], 500);
    empty_load_lat[h] = miss_to_read(empty_loads[h], `RBH_REQ_READ_SHARED, load_line);
    empty_store_lat[h] = miss_to_read(empty_stores[h], `RBH_REQ_READ_UNIQUE, store_line);
    $display("[%0d] hart %0d, empty buffer: load miss read after %0d cycles, store miss after %0d", cyc, h,
             empty_load_lat[h], empty_store_lat[h]);
    check(empty_load_lat[h] > 0 && empty_store_lat[h] > 0,
          $sformatf("hart %0d: no read for a miss with the buffer empty", h));
  end
  wait_quiet();

  // Evict into the buffer until an eviction waits with its read unsent
  hold_wb_acks = 1;
  reqs = req_log.size();
  for (int i = 0; i < 8; i++) miss_loads.push_back(load(0, ad(misses[i], i)));
  settle_writebacks(60);
  for (int i = 8; i < 9 && writebacks_open() == 8; i++) begin
    miss_loads.push_back(load(0, ad(misses[i], 0)));
    settle_writebacks(60);
  end
  foreach (miss_loads[i]) begin
    if (set_evicted(misses[i][6:0], reqs)) continue;
    check(waiting < 0, $sformatf("evictions of sets %0d and %0d both wait", misses[waiting][6:0], misses[i][6:0]));
    if (waiting < 0) waiting = i;
  end
  $display("[%0d] %0d write-backs open, eviction of set %0d waits", cyc, writebacks_open(),
           waiting < 0 ? -1 : int'(misses[waiting][6:0]));
  if (waiting < 0) begin
    fail_check("no eviction waits for a write-back entry");
    release_wb_acks();
    wait_quiet();
    return;
  end

  // Miss on empty sets and behind the waiting eviction
  // The harts miss 20 cycles apart, as with the empty buffer, so that the
  // two misses do not meet in the skid register and the allocation pipe.
  for (int h = 0; h < NH; h++) begin
    wait_loads[h] = load(h, ad(ln(7120 + h, 80 + h), 2));
    until_cycle(cyc + 20);
  end
  for (int h = 0; h < NH; h++) wait_stores[h] = store(h, ad(ln(7130 + h, 90 + h), 3), rnd64(), 8'hff);
  later = ln(7011, misses[waiting][6:0]);
  later_load = load(0, ad(later, 4), 8'hff, 0, 0, cyc + 5);
  held_until = cyc + WAITING_HOLD;
  until_cycle(held_until);

  // Nothing of the waiting set leaves and no store enters while it waits
  check(!set_evicted(misses[waiting][6:0], reqs),
        $sformatf("the eviction stopped waiting with the acknowledgments held (%0d open)", writebacks_open()));
  check(first_read(later) < 0, $sformatf("miss to line %h read while the eviction of its set waits", later));
  for (int h = 0; h < NH; h++)
    check(!acc_cycle.exists(wait_stores[h]),
          $sformatf("hart %0d store accepted with %0d write-backs open", h, writebacks_open()));

  // Release the acknowledgments and let every miss finish
  release_wb_acks();
  foreach (miss_loads[i]) wait_done(miss_loads[i], 3000);
  wait_done(later_load, 3000);
  for (int h = 0; h < NH; h++) begin
    wait_done(wait_loads[h], 3000);
    wait_done(wait_stores[h], 3000);
  end
  wait_quiet(5000);

  // Compare the load misses with those of the empty buffer
  for (int h = 0; h < NH; h++) begin
    wait_load_lat[h] = miss_to_read(wait_loads[h], `RBH_REQ_READ_SHARED, ln(7120 + h, 80 + h));
    wait_store_lat[h] = miss_to_read(wait_stores[h], `RBH_REQ_READ_UNIQUE, ln(7130 + h, 90 + h));
    $display("[%0d] hart %0d, eviction waiting: load miss read after %0d cycles, store accepted %0d cycles after the release and read after %0d",
             cyc, h, wait_load_lat[h], acc_cycle[wait_stores[h]] - held_until, wait_store_lat[h]);
    measure($sformatf("miss_beside_waiting_eviction_load_empty_h%0d", h), $sformatf("%0d", empty_load_lat[h]),
            $sformatf("%0d", empty_load_lat[h]), empty_load_lat[h] > 0);
    measure($sformatf("miss_beside_waiting_eviction_load_waiting_h%0d", h), $sformatf("%0d", wait_load_lat[h]),
            $sformatf("%0d", empty_load_lat[h]), wait_load_lat[h] == empty_load_lat[h]);
  end

  // The waiting set keeps its order
  evict_req = -1;
  for (int j = reqs; j < req_log.size(); j++)
    if (evict_req < 0 && req_log[j].line[6:0] == misses[waiting][6:0] && req_log[j].op >= `RBH_REQ_WB_RELEASE)
      evict_req = req_log[j].cycle;
  older_read = first_read(misses[waiting]);
  later_read = first_read(later);
  $display("[%0d] waiting set %0d: eviction sent %0d, older read %0d, later read %0d, release %0d", cyc,
           misses[waiting][6:0], evict_req, older_read, later_read, held_until);
  check(evict_req >= 0 && older_read >= 0, $sformatf("set %0d: no eviction or no older read", misses[waiting][6:0]));
  check(later_read > evict_req && later_read > older_read,
        $sformatf("set %0d: later miss read in %0d before the eviction (%0d) or the older read (%0d)",
                  misses[waiting][6:0], later_read, evict_req, older_read));

  // Read the run back
  foreach (misses[i]) for (int d = 0; d < 8; d++) t = load(0, ad(misses[i], d));
  for (int d = 0; d < 8; d++) t = load(0, ad(later, d));
  wait_quiet();
  flush_check();
  end_checks();
endtask

// Snoop a write-set line whose clean copy is last behind a full copy queue
// The store port admits six transactional stores back to back before fewer
// than three write-back entries are free of reservations. Their clean copies
// fill the queue (from both harts on rbh_top_smt2), with the copy of D last.
// Byte stores leave a partial merge-buffer entry on every bank, loads stream
// over every bank, and `busy` earlier snoops of dirty lines hold snoop slots.
// The snoop to D comes `distance` cycles after the planned store to D.
localparam int QUEUE_COPIES = 6;

longint full_queue_resp_max = 0;
longint full_queue_beat_max = 0;
int     full_queue_runs_late = 0;

task automatic full_queue_run(logic op, int distance, int busy);
  logic [37:0] copy_lines[$];
  logic [37:0] d;
  logic [37:0] e = ln(7340, 30);
  logic [37:0] spare[$];
  logic [37:0] dirty[$];
  logic [37:0] busy_lines[$];
  logic [511:0] busy_data[$];
  logic [511:0] clean;
  int copy_hart[$];
  int copy_stores[$];
  int busy_seqs[$];
  abort_rec_t r;
  longint start;
  longint plan;
  longint sent;
  longint last_accept;
  longint last_store_rsp;
  bit store_first;
  bit snoop_first;
  bit aborted;
  int copies = QUEUE_COPIES;
  int s;
  int t;
  $display("[%0d] full copy queue run: op %0d, %0d copies, snoop %0d cycles after the store to D, %0d busy snoops",
           cyc, op, copies, distance, busy);
  for (int i = 0; i < copies; i++) copy_lines.push_back(ln(7300 + i, 10 + i));
  for (int i = copies; i < 8; i++) spare.push_back(ln(7320 + i, 20 + i));
  for (int i = 0; i < busy; i++) busy_lines.push_back(ln(7330 + i, 40 + i));
  d = copy_lines[copies-1];
  begin_test();
  dirty = copy_lines;
  foreach (spare[i]) dirty.push_back(spare[i]);
  foreach (busy_lines[i]) dirty.push_back(busy_lines[i]);
  fill_lines(dirty, 1);
  fill_lines('{e});

  // Leave a byte store on every bank and stream loads over the banks
  start = cyc + 10;
  for (int b = 0; b < 8; b++)
    t = store(0, ad(b < copies ? copy_lines[b] : spare[b-copies], b), rnd64(), 8'h01 << b, 0, 0, start + b);
  for (int i = 0; i < 80; i++) t = load(0, ad(e, i % 8), 8'hff, 0, 0, start + 1);

  // Begin, then one transactional store per copy line with D last
  // On rbh_top_smt2 hart 1 starts one cycle ahead, so D is alone in its cycle.
  for (int h = 0; h < NH; h++) t = command(h, `RBH_CMD_TBEGIN, 0, start + 7);
  for (int i = 0; i < QUEUE_COPIES; i++) begin
    int h = 0;
    longint at = start + 8 + i;
    if (NH == 2) begin
      h = i < QUEUE_COPIES / 2 ? 1 : 0;
      at = h == 1 ? start + 8 + i : start + 9 + i - QUEUE_COPIES / 2;
    end
    copy_hart.push_back(h);
    copy_stores.push_back(store(h, ad(copy_lines[i], 5), rnd64(), 8'hff, 1, 0, at));
    plan = at;
  end

  // Hold snoop slots with snoops of dirty lines, then snoop D
  foreach (busy_lines[i]) begin
    busy_data.push_back(arch_line(busy_lines[i]));
    busy_seqs.push_back(snoop_send(`RBH_SNP_SHARED, busy_lines[i], plan + distance - busy + i));
  end
  s = snoop_send(op, d, plan + distance);
  abort_any_ok[0] = 1'b1;
  wait_snoop(s);
  foreach (busy_seqs[i]) wait_snoop(busy_seqs[i]);
  tick(12);

  // Work out the order of the snoop and the store to D
  sent = snoops[s].sent;
  last_accept = acc_cycle.exists(copy_stores[copies-1]) ? acc_cycle[copy_stores[copies-1]] : -1;
  last_store_rsp = rsp_cycle.exists(copy_stores[copies-1]) ? rsp_cycle[copy_stores[copies-1]] : -1;
  foreach (copy_stores[i])
    if (acc_cycle.exists(copy_stores[i]))
      $display("  hart %0d store to copy line %0d accepted %0d (%0d after the snoop)", copy_hart[i], i,
               acc_cycle[copy_stores[i]], acc_cycle[copy_stores[i]] - sent);
    else $display("  hart %0d store to copy line %0d not accepted by the snoop", copy_hart[i], i);
  aborted = abort_log[0].size() != 0;
  snoop_first = last_accept < 0 || sent <= last_accept;
  store_first = last_store_rsp >= 0 && sent >= last_store_rsp;
  $display("[%0d] store to D accepted %0d, answered %0d, snoop accepted %0d, SnpResp +%0d, last beat +%0d, state %0d data %0d, abort %0d",
           cyc, last_accept, last_store_rsp, sent, snoops[s].resp - sent, snoops[s].last_beat - sent,
           snoops[s].state, snoops[s].has_data, aborted);

  // Check the answers against the reference model
  clean = arch_line(d);
  foreach (busy_seqs[i]) check_snoop(snoops[busy_seqs[i]], `RBH_ST_S, 1, busy_data[i], "busy slot:");
  if (snoop_first) check(!aborted, "snoop accepted before the store to D aborted the transaction");
  if (store_first) check(aborted, "snoop after the store response to D did not abort the transaction");
  if (aborted) begin
    r = abort_log[0][0];
    check(r.cause == `RBH_CAUSE_CONFLICT && r.line == d,
          $sformatf("abort cause %0d line %h, expected conflict on %h", r.cause, r.line, d));
    check(r.cycle - sent <= 6, $sformatf("abort event %0d cycles after the snoop", r.cycle - sent));
    check_snoop(snoops[s], `RBH_ST_I, 1, clean, "clean copy last in the queue:");
  end else begin
    check_snoop(snoops[s], op == `RBH_SNP_SHARED ? `RBH_ST_S : `RBH_ST_I, 1, clean, "dirty line:");
  end
  for (int h = 1; h < NH; h++) check(abort_log[h].size() == 0, "hart 1 aborted by a snoop of hart 0's line");

  // Measure the snoop from acceptance
  check(snoops[s].resp - sent <= 12, $sformatf("SnpResp of line %h %0d cycles after acceptance, bound 12", d,
                                              snoops[s].resp - sent));
  check(snoops[s].last_beat >= 0 && snoops[s].last_beat - sent <= 14,
        $sformatf("last snoop data beat of line %h %0d cycles after acceptance, bound 14", d,
                  snoops[s].last_beat - sent));
  if (snoops[s].resp - sent > full_queue_resp_max) full_queue_resp_max = snoops[s].resp - sent;
  if (snoops[s].last_beat - sent > full_queue_beat_max) full_queue_beat_max = snoops[s].last_beat - sent;
  if (snoops[s].last_beat - sent > 14) full_queue_runs_late++;

  // End both transactions and return the lines
  abort_any_ok[0] = 1'b0;
  for (int h = 0; h < NH; h++) begin
    if (abort_log[h].size() == 0) begin
      expect_abort(h, `RBH_CAUSE_EXPLICIT, '0, 8'h22);
      t = command(h, `RBH_CMD_TABORT, 8'h22);
      wait_abort(h, 0, r);
    end
    txn(h, `RBH_CMD_TACK);
  end
  wait_quiet();
  flush_check();
  touched.delete();
endtask

task automatic test_snoop_queued_copies_full();
  full_queue_resp_max = 0;
  full_queue_beat_max = 0;
  full_queue_runs_late = 0;
  for (int busy = 2; busy <= 3; busy++)
    for (int op = 0; op < 2; op++)
      for (int distance = 0; distance <= 4; distance++) full_queue_run(op[0], distance, busy);
  $display("[%0d] %0d of 20 runs past the data bound, SnpResp at most +%0d, last beat at most +%0d", cyc,
           full_queue_runs_late, full_queue_resp_max, full_queue_beat_max);
  measure("snoop_queued_copies_full_resp", $sformatf("%0d", full_queue_resp_max), "12", full_queue_resp_max <= 12);
  measure("snoop_queued_copies_full_last_beat", $sformatf("%0d", full_queue_beat_max), "14",
          full_queue_beat_max <= 14);
  end_checks();
endtask

`DIR_TEST(miss_beside_waiting_eviction)
`DIR_TEST(snoop_queued_copies_full)
