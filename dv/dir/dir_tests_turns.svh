// Turn taking and same-cycle acceptance

localparam int PAT_ALTERNATE = 0;
localparam int PAT_BURSTS = 1;
localparam int PAT_STREAM0 = 2;
localparam int PAT_STREAM1 = 3;

// A request waits at most one cycle in a skid register, and only in the two-hart build
localparam int TURN_WAIT_MAX = NH - 1;

// Port watch, one set of figures per channel (0 loads, 1 stores)
bit     port_watch = 1'b0;
bit     reset_watch = 1'b0;
longint watch_busy[2];
longint watch_accepted[2];
longint watch_lost[2];
longint watch_pairs[2];
longint watch_ready_wrong[2];
longint watch_wait_max[2];
int     watch_held[2];
int     watch_held_max[2];
longint watch_since[2][NH];

function automatic void watch_clear();
  for (int ch = 0; ch < 2; ch++) begin
    watch_busy[ch] = 0;
    watch_accepted[ch] = 0;
    watch_lost[ch] = 0;
    watch_pairs[ch] = 0;
    watch_ready_wrong[ch] = 0;
    watch_wait_max[ch] = 0;
    watch_held[ch] = 0;
    watch_held_max[ch] = 0;
    for (int h = 0; h < NH; h++) watch_since[ch][h] = -1;
  end
endfunction

// Count busy cycles and acceptances per channel
// The held count is the backlog that one entry per busy cycle leaves, so a
// negative count is a lost cycle. With no stall and no port hold, ready must
// be high for every hart exactly when nothing is held.
always @(posedge clk) begin
  if (reset_watch && !rst_n && (s_ld_ready != 0 || s_st_ready != 0 || s_cmd_ready != 0))
    fail_check($sformatf("ready high in reset: loads %b stores %b commands %b", s_ld_ready, s_st_ready,
                         s_cmd_ready));
  if (port_watch && rst_n) begin
    for (int ch = 0; ch < 2; ch++) begin
      automatic int presented = 0;
      automatic int accepted = 0;
      for (int h = 0; h < NH; h++) begin
        automatic bit valid = ch == 0 ? s_ld_valid[h] : s_st_valid[h];
        automatic bit ready = ch == 0 ? s_ld_ready[h] : s_st_ready[h];
        if (ready != (watch_held[ch] == 0)) begin
          if (watch_ready_wrong[ch] < 4)
            $display("[%0d] %0s channel: hart %0d ready %0d with %0d held", cyc, ch ? "store" : "load", h, ready,
                     watch_held[ch]);
          watch_ready_wrong[ch]++;
        end
        if (!valid) begin
          watch_since[ch][h] = -1;
          continue;
        end
        presented++;
        if (watch_since[ch][h] < 0) watch_since[ch][h] = cyc;
        if (ready) begin
          accepted++;
          if (cyc - watch_since[ch][h] > watch_wait_max[ch]) watch_wait_max[ch] = cyc - watch_since[ch][h];
          watch_since[ch][h] = -1;
        end
      end
      watch_accepted[ch] += accepted;
      if (accepted > 1) watch_pairs[ch]++;
      if (presented != 0 || watch_held[ch] != 0) begin
        watch_busy[ch]++;
        watch_held[ch] += accepted - 1;
      end
      if (watch_held[ch] < 0) begin
        if (watch_lost[ch] < 4)
          $display("[%0d] %0s channel: request presented, none accepted and none held", cyc, ch ? "store" : "load");
        watch_lost[ch]++;
        watch_held[ch] = 0;
      end
      if (watch_held[ch] > watch_held_max[ch]) watch_held_max[ch] = watch_held[ch];
    end
  end
end

// Run a planned stream with the port watch and the hit latency checks on
task automatic watch_stream(longint start, int limit);
  watch_clear();
  for (int h = 0; h < NH; h++) begin
    st_lat_max[h] = 0;
    st_lat_min[h] = 1000;
  end
  until_cycle(start - 1);
  port_watch = 1'b1;
  check_hit_latency = 1'b1;
  wait_core(limit);
  port_watch = 1'b0;
  check_hit_latency = 1'b0;
endtask

// Judge each channel of a watched stream
function automatic void watch_judge(string label, int presented[2]);
  string channels[2] = '{"load", "store"};
  for (int ch = 0; ch < 2; ch++) begin
    longint entered = watch_accepted[ch] - watch_held[ch];
    $display("%0s channel: %0d accepted, %0d busy cycles, %0d lost, %0d cycles with two acceptances, held at most %0d, longest wait %0d, %0d wrong readies",
             channels[ch], watch_accepted[ch], watch_busy[ch], watch_lost[ch], watch_pairs[ch], watch_held_max[ch],
             watch_wait_max[ch], watch_ready_wrong[ch]);
    check(watch_accepted[ch] == presented[ch], $sformatf("%0s channel: %0d of %0d requests accepted", channels[ch],
                                                         watch_accepted[ch], presented[ch]));
    check(watch_held_max[ch] <= NH - 1, $sformatf("%0s channel: %0d requests held over at once", channels[ch],
                                                  watch_held_max[ch]));
    check(watch_ready_wrong[ch] == 0, $sformatf("%0s channel: ready wrong in %0d cycles", channels[ch],
                                                watch_ready_wrong[ch]));
    measure($sformatf("%0s_%0s_per_busy_cycle", label, channels[ch]),
            $sformatf("%.4f", real'(entered) / real'(watch_busy[ch])), "1.0000", watch_lost[ch] == 0);
    measure($sformatf("%0s_%0s_wait", label, channels[ch]), $sformatf("%0d", watch_wait_max[ch]),
            $sformatf("%0d", TURN_WAIT_MAX), watch_wait_max[ch] <= TURN_WAIT_MAX);
  end
  for (int h = 0; h < NH; h++)
    check(st_lat_max[h] == 3 && st_lat_min[h] == 3,
          $sformatf("hart %0d store hits answered %0d to %0d cycles after entry, expected 3", h, st_lat_min[h],
                    st_lat_max[h]));
endfunction

// Present loads and stores of every hart after one pattern
logic [37:0] turn_load_lines[$];
logic [37:0] turn_store_lines[NH][$];

task automatic turn_run(int pattern, int cycles);
  string names[4] = '{"alternate", "bursts", "stream0", "stream1"};
  int run_left[2][NH];
  int gap_left[2][NH];
  int presented[2];
  longint start;
  int t;
  $display("[%0d] turn pattern %0s over %0d cycles", cyc, names[pattern], cycles);
  for (int ch = 0; ch < 2; ch++) begin
    presented[ch] = 0;
    for (int h = 0; h < NH; h++) begin
      run_left[ch][h] = 0;
      gap_left[ch][h] = $urandom_range(3, 0);
    end
  end

  // Plan every cycle of both channels
  start = cyc + 4;
  for (int k = 0; k < cycles; k++) begin
    for (int ch = 0; ch < 2; ch++) begin
      for (int h = 0; h < NH; h++) begin
        bit on;
        case (pattern)
          PAT_ALTERNATE: on = k % 2 == h;
          PAT_BURSTS: begin
            if (run_left[ch][h] == 0 && gap_left[ch][h] == 0) begin
              run_left[ch][h] = $urandom_range(12, 1);
              gap_left[ch][h] = $urandom_range(6, 0);
            end
            on = run_left[ch][h] != 0;
            if (on) run_left[ch][h]--;
            else gap_left[ch][h]--;
          end
          default: on = h == pattern - PAT_STREAM0 || $urandom_range(5, 0) == 0;
        endcase
        if (!on) continue;
        presented[ch]++;
        if (ch == 0)
          t = load(h, ad(turn_load_lines[$urandom_range(turn_load_lines.size() - 1, 0)], $urandom_range(7, 0)),
                   rnd_be(), 0, 0, start + k);
        else
          t = store(h, ad(turn_store_lines[h][$urandom_range(turn_store_lines[h].size() - 1, 0)],
                          $urandom_range(7, 0)), rnd64(), rnd_be(), 0, 0, start + k);
      end
    end
  end
  $display("[%0d] %0d loads and %0d stores planned from cycle %0d", cyc, presented[0], presented[1], start);

  // Run the stream and judge each channel
  watch_stream(start, cycles * 4 + 1000);
  watch_judge($sformatf("turn_%0s", names[pattern]), presented);
endtask

// Loads and stores of every hart after each turn-taking pattern, all hits
task automatic test_turn_taking_throughput();
  localparam int CYCLES = 3000;
  begin_test();
  turn_load_lines.delete();
  for (int i = 0; i < 32; i++) turn_load_lines.push_back(ln(1300 + i, i * 4));
  for (int h = 0; h < NH; h++) begin
    turn_store_lines[h].delete();
    for (int i = 0; i < 16; i++) turn_store_lines[h].push_back(ln(1340 + 20 * h + i, i * 8 + 2 + h));
    fill_lines(turn_load_lines, 0, h);
    fill_lines(turn_store_lines[h], 1, h);
  end
  for (int pattern = PAT_ALTERNATE; pattern <= (NH > 1 ? PAT_STREAM1 : PAT_STREAM0); pattern++)
    turn_run(pattern, CYCLES);
  wait_quiet();
  flush_check();
  end_checks();
endtask

// Both harts store to one line in one cycle
localparam int PAIR_HIT_E = 0;
localparam int PAIR_HIT_M = 1;
localparam int PAIR_MISS = 2;
localparam int PAIR_MERGE = 3;

function automatic int keep_with(logic [37:0] line, logic [511:0] data, int from);
  int n = 0;
  for (int i = from; i < wb_log.size(); i++)
    if (wb_log[i].op == `RBH_REQ_WB_KEEP && wb_log[i].line == line && wb_log[i].data == data) n++;
  return n;
endfunction

task automatic store_pair_run(int state, bit tx0, bit tx1, int first);
  string names[4] = '{"hit E", "hit M", "miss", "MSHR merge"};
  logic [37:0] x = ln(1400 + state, 8 * state + 4 * first + 2 * tx0 + tx1);
  logic [37:0] y = ln(1405, 40 + 8 * state + 4 * first + 2 * tx0 + tx1);
  int second = 1 - first;
  logic [63:0] data[2];
  logic [7:0] be[2] = '{8'h0f, 8'h3c};
  logic [511:0] prior;
  logic [511:0] after_first;
  bit tx[2];
  abort_rec_t r;
  longint at;
  longint e;
  int tickets[2];
  int reqs;
  int wbs;
  int t;
  tx[0] = tx0;
  tx[1] = tx1;
  $display("[%0d] same-cycle store pair: %0s line, hart 0 %0s, hart 1 %0s, hart %0d enters first", cyc, names[state],
           tx0 ? "transactional" : "plain", tx1 ? "transactional" : "plain", first);
  begin_test();

  // Bring the line to its state, with a miss in progress for the merge case
  fill_lines('{y});
  if (state == PAIR_HIT_E || state == PAIR_HIT_M) fill_lines('{x}, state == PAIR_HIT_M);
  if (state == PAIR_MERGE) begin
    hold_reads = 1;
    t = load(0, ad(x, 6));
    wait_req(`RBH_REQ_READ_SHARED, x);
  end
  for (int h = 0; h < 2; h++) if (tx[h]) txn(h, `RBH_CMD_TBEGIN);
  prior = arch_line(x);
  reqs = req_log.size();
  wbs = wb_log.size();

  // Present both stores for one cycle, overlapping bytes of one doubleword.
  // A load of hart 1 alone in that cycle lets hart 1's store enter first.
  if (tx[first]) expect_abort(first, `RBH_CAUSE_CONFLICT, x);
  at = cyc + 3;
  for (int h = 0; h < 2; h++) data[h] = rnd64();
  if (first == 1) t = load(1, ad(y, 2), 8'hff, 0, 0, at);
  for (int h = 0; h < 2; h++) tickets[h] = store(h, ad(x, 1), data[h], be[h], tx[h], 0, at);
  after_first = prior;
  after_first[64+:64] = merge_bytes(prior[64+:64], data[first], be[first]);
  wait_accepted(tickets[0]);
  wait_accepted(tickets[1]);
  check(acc_cycle[tickets[0]] == at && acc_cycle[tickets[1]] == at,
        $sformatf("stores accepted in cycles %0d and %0d, both planned for %0d", acc_cycle[tickets[0]],
                  acc_cycle[tickets[1]], at));
  if (state == PAIR_MERGE) begin
    tick(4);
    release_reads();
  end

  // The first store's transaction loses to the second store
  if (tx[first]) begin
    wait_abort(first, 0, r);
    check(rsp_cycle.exists(tickets[first]) && rsp_cycle[tickets[first]] < r.cycle - 1,
          "the first store did not respond before its hart's abort point");
    txn(first, `RBH_CMD_TACK);
  end
  wait_core();
  if (tx[second]) begin
    txn(second, `RBH_CMD_TCOMMIT);
    wait_commit(second, 0, e);
  end
  tick(20);
  check(abort_log[second].size() == 0, $sformatf("hart %0d, whose store entered second, aborted", second));
  check(rsp_cycle.exists(tickets[second]) && !rsp_err[tickets[second]], "the second store got no good response");
  if (!tx[first] && !tx[second] && state <= PAIR_HIT_M)
    foreach (tickets[h])
      check(rsp_cycle[tickets[h]] - at == 3 + (h != first),
            $sformatf("hart %0d store answered %0d cycles after acceptance", h, rsp_cycle[tickets[h]] - at));

  // Clean copies and line requests as the order gives them
  wait_quiet();
  if (!tx[first] && tx[second])
    check(keep_with(x, after_first, wbs) == 1, "no clean copy holding the first store's bytes");
  if (tx[first] && state == PAIR_HIT_M)
    check(keep_with(x, prior, wbs) == 1, "no clean copy holding the line from before the transaction");
  if (state == PAIR_MISS)
    check(count_after(`RBH_REQ_READ_UNIQUE, x, reqs) + count_after(`RBH_REQ_UPGRADE, x, reqs) == 1 + tx[first],
          $sformatf("%0d ReadUnique or Upgrade requests for the line",
                    count_after(`RBH_REQ_READ_UNIQUE, x, reqs) + count_after(`RBH_REQ_UPGRADE, x, reqs)));

  // Read back from both harts, then flush
  for (int h = 0; h < 2; h++) begin
    t = load(h, ad(x, 1));
    t = load(h, ad(x, 6));
  end
  wait_quiet();
  $display("[%0d] doubleword holds %h", cyc, arch_get({x, 3'd1}));
  flush_check();
  end_checks();
endtask

task automatic test_smt2_same_cycle_stores();
  for (int state = PAIR_HIT_E; state <= PAIR_MERGE; state++)
    for (int first = 0; first < 2; first++)
      for (int tx0 = 0; tx0 < 2; tx0++)
        for (int tx1 = 0; tx1 < 2; tx1++) store_pair_run(state, tx0, tx1, first);
endtask

// Present a store of each hart in one cycle so that the given hart's store waits
function automatic void store_pair_waiting(int hart, logic [43:0] addr[2], logic [63:0] data[2], logic [7:0] be,
                                           bit tx[2], logic [37:0] spare, longint at, output int tickets[2]);
  int t;
  if (hart == 0) t = load(1, ad(spare, 7), 8'hff, 0, 0, at);
  for (int h = 0; h < 2; h++) tickets[h] = store(h, addr[h], data[h], be, tx[h], 0, at);
endfunction

// Skid rules: a hart's access, then its own access to the same doubleword
task automatic skid_order_run(bit store_first, int distance, int waiting);
  logic [37:0] lines[2];
  logic [37:0] spare = ln(1422, 97);
  logic [43:0] addr[2];
  logic [63:0] data[2];
  bit tx[2] = '{1'b0, 1'b0};
  int tickets[2][2];
  int firsts[2];
  longint at;
  int t;
  $display("[%0d] skid order run: %0s first, hart %0d waits, second access %0d cycles later", cyc,
           store_first ? "store" : "load", waiting, distance);
  begin_test();
  for (int h = 0; h < 2; h++) lines[h] = ln(1420 + h, 90 + 2 * store_first + h);
  fill_lines('{lines[0], lines[1], spare}, 1);

  // Both harts present the first access together, then their own second one
  at = cyc + 3;
  for (int h = 0; h < 2; h++) begin
    addr[h] = ad(lines[h], 2);
    data[h] = rnd64();
  end
  if (store_first) begin
    store_pair_waiting(waiting, addr, data, 8'h5a, tx, spare, at, firsts);
    for (int h = 0; h < 2; h++) t = load(h, addr[h], 8'hff, 0, 0, at + distance);
  end else begin
    for (int h = 0; h < 2; h++) firsts[h] = load(h, addr[h], 8'hff, 0, 0, at);
    for (int h = 0; h < 2; h++) t = store(h, addr[h], data[h], 8'h5a, 0, 0, at + distance);
  end
  wait_quiet();
  for (int h = 0; h < 2; h++) begin
    check(acc_cycle[firsts[h]] == at, $sformatf("hart %0d first access accepted in %0d, planned %0d", h,
                                                acc_cycle[firsts[h]], at));
    $display("  hart %0d: first access answered %0d cycles after acceptance", h, rsp_cycle[firsts[h]] - at);
  end
  for (int h = 0; h < 2; h++) t = load(h, addr[h]);
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_smt2_skid_order();
  for (int distance = 0; distance <= 2; distance++) begin
    skid_order_run(0, distance, 1);
    skid_order_run(1, distance, 1);

    // Loads of both harts in the stores' cycle would let hart 0's store enter first
    if (distance > 0) skid_order_run(1, distance, 0);
  end
endtask

// Skid rules: transactional store waiting when its hart's abort request comes
task automatic skid_abort_run(int hart, int offset, bit by_snoop);
  int other = 1 - hart;
  logic [37:0] x = ln(1430 + hart, 100 + offset + 6);
  logic [37:0] read_line = ln(1432, 110 + hart);
  logic [37:0] other_line = ln(1433, 112 + hart);
  logic [37:0] spare = ln(1434, 114);
  logic [511:0] prior;
  logic [43:0] addr[2];
  logic [63:0] data[2];
  bit tx[2];
  snoop_rec_t sr;
  abort_rec_t r;
  longint at;
  longint e;
  int tickets[2];
  int ts;
  int tc;
  int t;
  $display("[%0d] skid abort run: hart %0d store waits, %0s %0d cycles from its acceptance", cyc, hart,
           by_snoop ? "conflicting snoop" : "TABORT", offset);
  begin_test();
  fill_lines('{x, read_line, other_line, spare}, 1);
  prior = arch_line(x);
  txn(hart, `RBH_CMD_TBEGIN);
  t = load(hart, ad(read_line, 0), 8'hff, 1);
  wait_core();

  // The other hart streams stores around the transactional one
  at = cyc + 12;
  addr[hart] = ad(x, 3);
  addr[other] = ad(other_line, 0);
  data[hart] = 64'hdead_beef_0bad_f00d;
  data[other] = rnd64();
  tx[hart] = 1'b1;
  tx[other] = 1'b0;
  for (int k = -2; k < 0; k++) t = store(other, ad(other_line, k + 4), rnd64(), 8'hff, 0, 0, at + k);
  store_pair_waiting(hart, addr, data, 8'hff, tx, spare, at, tickets);
  for (int k = 1; k < 4; k++) t = store(other, ad(other_line, k), rnd64(), 8'hff, 0, 0, at + k);
  ts = tickets[hart];
  if (by_snoop) begin
    expect_abort(hart, `RBH_CAUSE_CONFLICT, read_line);
    tc = snoop_send(`RBH_SNP_INVALIDATE, read_line, at + offset - 2);
  end else begin
    expect_abort(hart, `RBH_CAUSE_EXPLICIT, '0, 8'h3b);
    tc = command(hart, `RBH_CMD_TABORT, 8'h3b, at + offset);
  end
  wait_abort(hart, 0, r);
  wait_accepted(ts);
  wait_accepted(tickets[other]);
  check(acc_cycle[ts] == at && acc_cycle[tickets[other]] == at,
        $sformatf("stores accepted in %0d and %0d, planned %0d", acc_cycle[ts], acc_cycle[tickets[other]], at));
  if (by_snoop) check(snoops[tc].sent == at + offset - 2, "snoop not accepted as planned");
  else check(acc_cycle[tc] == at + offset, "TABORT not accepted as planned");
  $display("  abort point %0d cycles after the store's acceptance, store %0s", r.cycle - 1 - at,
           rsp_cycle.exists(ts) ? "answered" : "discarded");
  if (r.cycle - 1 <= at + 1) check(!rsp_cycle.exists(ts), "store answered though its abort point came by its entry");
  txn(hart, `RBH_CMD_TACK);
  wait_core();

  // No W bit survives, and the line keeps its data from before the store
  txn(hart, `RBH_CMD_TBEGIN);
  t = load(hart, ad(read_line, 1), 8'hff, 1);
  wait_core();
  snoop_now(`RBH_SNP_SHARED, x, sr);
  check(!sr.has_data || sr.data == prior, $sformatf("snoop after the abort carried %h, expected %h", sr.data, prior));
  tick(8);
  check(abort_log[hart].size() == 1, "snoop after the abort aborted the next transaction");
  txn(hart, `RBH_CMD_TCOMMIT);
  wait_commit(hart, 0, e);
  for (int h = 0; h < 2; h++) t = load(h, ad(x, 3));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_smt2_skid_abort();
  for (int hart = 0; hart < 2; hart++)
    for (int by_snoop = 0; by_snoop < 2; by_snoop++)
      for (int offset = -6; offset <= 1; offset++) skid_abort_run(hart, offset, by_snoop);
endtask

// Skid rules: TCOMMIT with or right after the hart's waiting store
task automatic skid_commit_run(int hart, int offset, bit dirty, output int lat);
  int other = 1 - hart;
  logic [37:0] x = ln(1440 + hart, 120 + 2 * offset + dirty);
  logic [37:0] other_line = ln(1442, 124 + hart);
  logic [37:0] spare = ln(1443, 126);
  logic [43:0] addr[2];
  logic [63:0] data[2];
  bit tx[2];
  snoop_rec_t sr;
  longint at;
  longint e;
  int tickets[2];
  int ts;
  int tc;
  int t;
  int bound;
  $display("[%0d] skid commit run: hart %0d store waits, TCOMMIT %0d cycles after it, %0s line", cyc, hart, offset,
           dirty ? "dirty" : "clean");
  begin_test();
  fill_lines('{x, other_line, spare}, dirty);
  txn(hart, `RBH_CMD_TBEGIN);
  t = store(hart, ad(x, 0), rnd64(), 8'hff, 1);
  wait_core();
  tick(4);

  // Stores of both harts in one cycle, TCOMMIT with them or right after
  at = cyc + 3;
  addr[hart] = ad(x, 4);
  addr[other] = ad(other_line, 0);
  foreach (data[h]) data[h] = rnd64();
  tx[hart] = 1'b1;
  tx[other] = 1'b0;
  store_pair_waiting(hart, addr, data, 8'hf0, tx, spare, at, tickets);
  ts = tickets[hart];
  tc = command(hart, `RBH_CMD_TCOMMIT, 0, at + offset);
  wait_commit(hart, 0, e);
  check(acc_cycle[ts] == at && acc_cycle[tickets[other]] == at && acc_cycle[tc] == at + offset,
        $sformatf("stores and TCOMMIT accepted in %0d, %0d and %0d, planned %0d and %0d", acc_cycle[ts],
                  acc_cycle[tickets[other]], acc_cycle[tc], at, at + offset));
  lat = int'(e - 1 - acc_cycle[tc]);
  bound = 3;
  check(lat <= bound, $sformatf("commit point %0d cycles after TCOMMIT, bound %0d", lat, bound));

  // A store waiting beside TCOMMIT may be performed in the commit point and respond with the event
  check(rsp_cycle.exists(ts) && rsp_cycle[ts] <= (offset == 0 ? e : e - 1),
        "waiting store answered after the commit point");
  $display("  commit point %0d cycles after TCOMMIT, store answered %0d cycles after acceptance", lat,
           rsp_cycle[ts] - at);

  // The other hart and a snoop see the committed store
  wait_quiet();
  t = load(other, ad(x, 4));
  wait_quiet();
  snoop_now(`RBH_SNP_SHARED, x, sr);
  check_snoop(sr, `RBH_ST_S, 1, arch_line(x), "committed");
  flush_check();
  end_checks();
endtask

task automatic test_smt2_skid_commit();
  int lat;
  for (int hart = 0; hart < 2; hart++)
    for (int offset = 0; offset <= 1; offset++)
      for (int dirty = 0; dirty < 2; dirty++) skid_commit_run(hart, offset, dirty, lat);
endtask

// Commit latency with a waiting store accepted together with TCOMMIT
task automatic test_smt2_commit_latency_skid();
  int lat;
  int worst = 0;
  for (int hart = 0; hart < 2; hart++)
    for (int dirty = 0; dirty < 2; dirty++) begin
      skid_commit_run(hart, 0, dirty, lat);
      if (lat > worst) worst = lat;
    end

  // Hart 1 commits with its own load and hart 0's load accepted in the same cycle
  commit_run(1, 1, 1, lat);
  check(lat <= 4, $sformatf("commit point %0d cycles after TCOMMIT, bound 4 with a waiting store", lat));
  if (lat > worst) worst = lat;
  measure("commit_latency_waiting_store", $sformatf("%0d", worst), "3", worst <= 3);
endtask

// Skid rules: snoop to the line of a waiting store
task automatic skid_snoop_run(int hart, bit tx, logic op, int offset);
  int other = 1 - hart;
  logic [37:0] x = ln(1450 + hart, 2 + 8 * offset + 2 * tx + op);
  logic [37:0] other_line = ln(1452, 3 + 8 * offset + 2 * tx + op);
  logic [37:0] read_line = ln(1453, 4 + 8 * offset + 2 * tx + op);
  logic [37:0] spare = ln(1454, 5 + 8 * offset + 2 * tx + op);
  logic [511:0] prior;
  logic [511:0] after;
  logic [43:0] addr[2];
  logic [63:0] data[2];
  bit txs[2];
  longint at;
  longint e;
  int tickets[2];
  int s;
  int ts;
  int t;
  $display("[%0d] skid snoop run: hart %0d %0s store waits, snoop %0d %0d cycles after its acceptance", cyc, hart,
           tx ? "transactional" : "plain", op, offset);
  begin_test();
  fill_lines('{x, other_line, read_line, spare}, 1);
  if (tx) begin
    txn(hart, `RBH_CMD_TBEGIN);
    t = load(hart, ad(read_line, 0), 8'hff, 1);
    wait_core();
    abort_any_ok[hart] = 1'b1;
  end
  prior = arch_line(x);

  // Stores of both harts in one cycle, the snoop with them or after
  at = cyc + 3;
  addr[hart] = ad(x, 5);
  addr[other] = ad(other_line, 0);
  foreach (data[h]) data[h] = rnd64();
  txs[hart] = tx;
  txs[other] = 1'b0;
  store_pair_waiting(hart, addr, data, 8'h3c, txs, spare, at, tickets);
  ts = tickets[hart];
  after = prior;
  after[64*5+:64] = merge_bytes(prior[64*5+:64], data[hart], 8'h3c);
  s = snoop_send(op, x, at + offset);
  wait_snoop(s);
  wait_accepted(ts);
  check(acc_cycle[ts] == at && snoops[s].sent == at + offset,
        $sformatf("store accepted in %0d, snoop in %0d, planned %0d and %0d", acc_cycle[ts], snoops[s].sent, at,
                  at + offset));

  // A snoop with the store comes first, one in or after its entry cycle may come either side
  if (tx) begin
    tick(10);
    check(!snoops[s].has_data || snoops[s].data == prior,
          $sformatf("snoop carried %h of a live transaction, expected %h", snoops[s].data, prior));
    if (abort_log[hart].size() != 0)
      check(offset != 0 && snoops[s].state == `RBH_ST_I, "snoop ordered after a store accepted with it, or answered S");
    else check_snoop(snoops[s], op ? `RBH_ST_I : `RBH_ST_S, 1, prior, "store target");
    $display("  snoop ordered %0s the store", abort_log[hart].size() != 0 ? "after" : "before");
    if (abort_log[hart].size() != 0) txn(hart, `RBH_CMD_TACK);
    else begin
      wait_core();
      txn(hart, `RBH_CMD_TCOMMIT);
      wait_commit(hart, 0, e);
    end
    abort_any_ok[hart] = 1'b0;
  end else if (offset == 0) check_snoop(snoops[s], op ? `RBH_ST_I : `RBH_ST_S, 1, prior, "store target");
  else begin
    check(snoops[s].has_data && (snoops[s].data == prior || snoops[s].data == after),
          $sformatf("snoop data %h is neither the line before nor after the store", snoops[s].data));
    $display("  snoop ordered %0s the store", snoops[s].data == prior ? "before" : "after");
  end
  wait_quiet();
  for (int h = 0; h < 2; h++) t = load(h, ad(x, 5));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_smt2_skid_snoop();
  logic ops[2] = '{`RBH_SNP_SHARED, `RBH_SNP_INVALIDATE};
  for (int hart = 0; hart < 2; hart++)
    for (int tx = 0; tx < 2; tx++)
      foreach (ops[k])
        for (int offset = 0; offset <= 2; offset++) skid_snoop_run(hart, tx, ops[k], offset);
endtask

// Skid rules: reset while both harts stream, then accesses in the first cycle after it
task automatic skid_reset_run(int length, int into);
  logic [37:0] lines[2];
  logic [37:0] fresh = ln(1462, 30 + 8 * length + into);
  longint at;
  longint first;
  longint e;
  int reqs;
  int tickets[$];
  int t;
  $display("[%0d] skid reset run: reset for %0d cycles, %0d cycles into the stream", cyc, length, into);
  begin_test();
  for (int h = 0; h < 2; h++) lines[h] = ln(1460 + h, 20 + 2 * length + h);
  fill_lines('{lines[0], lines[1]}, 1);

  // Both harts present a load and a store in every cycle
  at = cyc + 3;
  for (int k = 0; k < 40; k++)
    for (int h = 0; h < 2; h++) begin
      t = load(h, ad(lines[h], (k + 3) % 8), 8'hff, 0, 0, at + k);
      t = store(h, ad(lines[h], k % 8), rnd64(), rnd_be(), 0, 0, at + k);
    end
  until_cycle(at + into);

  // Reset with requests of both harts waiting for the first cycle after it
  reset_watch = 1'b1;
  core_withdraw();
  first = cyc + 1 + length;
  reqs = req_log.size();
  for (int h = 0; h < 2; h++) begin
    tickets.push_back(load(h, ad(lines[h], 3), 8'hff, 0, 0, first));
    tickets.push_back(store(h, ad(fresh, 2 + h), rnd64(), 8'hff, 0, 0, first));
  end
  t = command(0, `RBH_CMD_TBEGIN, 0, first);
  tick();
  rst_n = 1'b0;
  tick(length);
  rst_n = 1'b1;
  if (cyc != first) fail_check($sformatf("reset ended in cycle %0d, planned %0d", cyc, first));
  wait_core();
  reset_watch = 1'b0;
  foreach (tickets[i])
    $display("  first-cycle request %0d accepted %0d cycles after reset", i, acc_cycle[tickets[i]] - first);
  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, 0, e);
  wait_quiet();

  // The reset left no line valid and no waiting store performed
  for (int h = 0; h < 2; h++)
    check(count_after(`RBH_REQ_READ_SHARED, lines[h], reqs) + count_after(`RBH_REQ_READ_UNIQUE, lines[h], reqs) == 1,
          $sformatf("line of hart %0d not read again after reset", h));
  for (int h = 0; h < 2; h++)
    for (int d = 0; d < 8; d++) t = load(h, ad(lines[h], d));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_smt2_skid_reset();
  for (int length = 1; length <= 3; length += 2)
    for (int into = 1; into <= 4; into++) skid_reset_run(length, into);
endtask
