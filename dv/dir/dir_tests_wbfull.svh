// Write-back buffer at full occupancy

localparam int WBFULL_ENTRIES = 8;
localparam int WBFULL_HOLD = 60;

// Release orders of the held acknowledgments
localparam int WBFULL_ALL = 0;
localparam int WBFULL_UP = 1;
localparam int WBFULL_DOWN = 2;
localparam int WBFULL_SHUFFLE = 3;
localparam int WBFULL_ONE_FIRST = 4;

function automatic string wbfull_order_name(int order);
  case (order)
    WBFULL_ALL: return "all at once";
    WBFULL_UP: return "by rising ID";
    WBFULL_DOWN: return "by falling ID";
    WBFULL_SHUFFLE: return "shuffled";
    default: return "one, then the rest shuffled";
  endcase
endfunction

// An entry may be released once no older held write-back of its line is open
// The home takes in the requests of one cache for one line in their order.
function automatic bit wbfull_releasable(int id);
  for (int j = 0; j < WBFULL_ENTRIES; j++)
    if (j != id && wb_ids[j].busy && !wb_ids[j].answered && wb_ids[j].line == wb_ids[id].line &&
        wb_ids[j].req < wb_ids[id].req && !wb_ack_release[j])
      return 1'b0;
  return 1'b1;
endfunction

// Release the write-backs held now, one ID every gap cycles in the given order
// Write-backs that enter later stay held until release_wb_acks.
task automatic wbfull_release(int order, int gap);
  int ids[$];
  for (int i = 0; i < WBFULL_ENTRIES; i++) if (wb_ids[i].busy && !wb_ids[i].answered) ids.push_back(i);
  if (order == WBFULL_DOWN) ids.reverse();
  if (order == WBFULL_SHUFFLE || order == WBFULL_ONE_FIRST) ids.shuffle();
  $display("[%0d] release %0d held acknowledgments %s", cyc, ids.size(), wbfull_order_name(order));
  if (order == WBFULL_ALL) begin
    release_wb_acks();
    return;
  end
  while (ids.size() != 0) begin
    int k = 0;
    while (k < ids.size() - 1 && !wbfull_releasable(ids[k])) k++;
    wb_ack_release[ids[k]] = 1'b1;
    if (trace) $display("[%0d] release ID %0d line %h", cyc, 16 + ids[k], wb_ids[ids[k]].line);
    ids.delete(k);
    tick(order == WBFULL_ONE_FIRST && ids.size() == 7 ? 80 : gap);
  end
endtask

// Wait until the home sees every entry open, and fail the run when it never does
task automatic wbfull_reach(string what, int limit = 600);
  for (int i = 0; i < limit && writebacks_open() < WBFULL_ENTRIES; i++) tick();
  check(writebacks_open() == WBFULL_ENTRIES,
        $sformatf("%s: %0d write-backs open at the home, expected %0d", what, writebacks_open(), WBFULL_ENTRIES));
  $display("[%0d] %s: %0d write-backs open", cyc, what, writebacks_open());
endtask

function automatic int wbfull_count(logic [2:0] op, int from);
  int n = 0;
  for (int j = from; j < req_log.size(); j++) if (req_log[j].op == op) n++;
  return n;
endfunction

// No store may enter in a cycle that follows one with six or more entries open
function automatic void wbfull_port_check(int tickets[$]);
  foreach (tickets[i]) begin
    longint c;
    if (!acc_cycle.exists(tickets[i])) continue;
    c = acc_cycle[tickets[i]] - 2;
    check(!edge_wb_open.exists(c) || edge_wb_open[c] <= 5,
          $sformatf("store accepted in %0d after %0d write-backs were open", c + 2, edge_wb_open[c]));
  end
endfunction

// Each full set writes back exactly one victim, once, with its data
// A set that a test loads again may write back a second victim.
function automatic void wbfull_victim_check(logic [37:0] lines[$], logic [511:0] data[$], int sets, int reqs,
                                            int logs, int reloaded = -1);
  for (int s = 0; s < sets; s++) begin
    int n = 0;
    for (int w = 0; w < 8; w++) begin
      logic [37:0] line = lines[8 * s + w];
      int count = 0;
      int k = -1;
      for (int j = reqs; j < req_log.size(); j++)
        if (req_log[j].line == line && req_log[j].op >= `RBH_REQ_WB_RELEASE) count++;
      for (int j = logs; j < wb_log.size(); j++) if (wb_log[j].line == line) k = j;
      n += count;
      check(count <= 1, $sformatf("dirty line %h written back %0d times", line, count));
      if (count == 1)
        check(k >= 0 && wb_log[k].op == `RBH_REQ_WB_RELEASE && wb_log[k].data == data[8 * s + w],
              $sformatf("dirty line %h left without a WriteBackRelease of its data", line));
    end
    check(n == 1 || (n == 2 && lines[8 * s][6:0] == reloaded),
          $sformatf("set %0d of full dirty lines wrote back %0d victims, expected 1", lines[8 * s][6:0], n));
  end
endfunction

// Sets of eight dirty lines and the line that misses on each
task automatic wbfull_sets(int tag, int first_set, int sets, output logic [37:0] lines[$],
                           output logic [511:0] data[$], output logic [37:0] misses[$]);
  lines.delete();
  data.delete();
  misses.delete();
  for (int s = 0; s < sets; s++) begin
    for (int w = 0; w < 8; w++) lines.push_back(ln(tag + w, first_set + s));
    misses.push_back(ln(tag + 10, first_set + s));
  end
  fill_lines(lines, 1);
  foreach (lines[i]) data.push_back(arch_line(lines[i]));
endtask

// Evictions and a clean copy fill the buffer, then traffic of every kind meets it
// A plain and then a transactional store park on each of two absent lines Y0
// and Y1. Eight load misses to sets of dirty lines then evict while the home
// holds every acknowledgment, and the refills of Y0 and Y1 are released, so
// the woken transactional stores push clean copies and the buffer fills. An
// eviction may leave the last entry to them. With every entry open come two
// more misses that need an eviction, load hits, a load miss to an empty set,
// a load of a line whose WriteBackRelease is held, plain and transactional
// stores, and snoops of a dirty line in the array and of two evicted lines
// in the buffer. The stores must wait at the port. The transaction commits,
// or a SnpInvalidate of its read set or a SnpShared of the clean copy of Y0
// aborts it. The acknowledgments are then released in the given order.
localparam int WBFULL_COMMIT = 0;
localparam int WBFULL_READ_SET = 1;
localparam int WBFULL_CLEAN_COPY = 2;

task automatic wbfull_mix_run(int order, int ending);
  logic [37:0] lines[$];
  logic [511:0] data[$];
  logic [37:0] misses[$];
  logic [37:0] hot[$];
  logic [37:0] ys[2];
  logic [511:0] y_prior[2];
  int y_tx[2];
  int y_plain[2];
  logic [37:0] victims[$];
  logic [511:0] victim_data[$];
  logic [37:0] empty_line = ln(6130, 31);
  logic [37:0] store_line = ln(6131, 32);
  logic [511:0] hot_data;
  logic [511:0] clean_data;
  int loads[$];
  int stores[$];
  int snoop_seqs[3];
  int conflict = -1;
  int tx_load;
  int tx_store = 0;
  int hit_load;
  int empty_load;
  int far_load;
  int reqs;
  int logs;
  int wbs;
  int tc;
  int k;
  int t;
  longint e;
  abort_rec_t r;
  $display("[%0d] full write-back buffer with mixed traffic, release %s, %0s", cyc, wbfull_order_name(order),
           ending == WBFULL_COMMIT ? "commit" : ending == WBFULL_CLEAN_COPY ? "conflict on the clean copy" :
           "read-set conflict");
  begin_test();
  ys = '{ln(6140, 33), ln(6141, 34)};
  for (int i = 0; i < 4; i++) hot.push_back(ln(6120 + i, 30));
  wbfull_sets(6100, 20, 10, lines, data, misses);
  fill_lines(hot, 1);
  reqs = req_log.size();
  logs = wb_log.size();

  // Park a plain and then a transactional store on each of Y0 and Y1
  hold_reads = 1;
  foreach (ys[i]) begin
    y_plain[i] = store(0, ad(ys[i], 0), rnd64(), 8'hff);
    wait_req(`RBH_REQ_READ_UNIQUE, ys[i]);
  end
  hold_reads = 0;
  clean_data = arch_line(hot[3]);
  txn(0, `RBH_CMD_TBEGIN);
  foreach (ys[i]) y_tx[i] = store(0, ad(ys[i], 2 + i), rnd64(), 8'hff, 1);
  wait_accepted(y_tx[1]);

  // Evict into the buffer, then wake the transactional stores
  hold_wb_acks = 1;
  edge_wb_peak = 0;
  edge_wb_open.delete();
  edge_wb_watch = 1'b1;
  for (int i = 0; i < 8; i++) loads.push_back(load(0, ad(misses[i], i)));
  for (int i = 0; i < 600 && writebacks_open() < WBFULL_ENTRIES - 1; i++) tick();
  tick(20);
  $display("[%0d] %0d write-backs open before the refills of Y0 and Y1", cyc, writebacks_open());
  foreach (ys[i]) begin
    release_line(ys[i], cyc + 1);
    wait_done(y_plain[i], 500);
    y_prior[i] = arch_line(ys[i]);
  end
  wbfull_reach("evictions and clean copies");
  for (int j = reqs; j < req_log.size(); j++)
    if (req_log[j].op == `RBH_REQ_WB_RELEASE) victims.push_back(req_log[j].line);
  if (victims.size() < 3) begin
    fail_check($sformatf("%0d WriteBackRelease messages with the buffer full", victims.size()));
    release_wb_acks();
    wait_quiet();
    edge_wb_watch = 1'b0;
    return;
  end
  foreach (victims[i]) foreach (lines[w]) if (lines[w] == victims[i]) victim_data.push_back(data[w]);
  $display("[%0d] full: %0d evictions, clean copies of Y0 %0d and Y1 %0d", cyc, victims.size(),
           count_req(`RBH_REQ_WB_KEEP, ys[0]), count_req(`RBH_REQ_WB_KEEP, ys[1]));

  // Load hits, a read-set load, two misses that need an eviction, one that needs none
  tx_load = load(0, ad(hot[2], 1), 8'hff, 1);
  hit_load = load(0, ad(hot[1], 0));
  loads.push_back(load(0, ad(misses[8], 3)));
  loads.push_back(load(0, ad(misses[9], 4)));
  empty_load = load(0, ad(empty_line, 5));
  far_load = load(0, ad(victims[2], 6));

  // Stores that the port must hold back
  stores.push_back(store(0, ad(hot[1], 2), rnd64(), 8'hff));
  stores.push_back(store(0, ad(store_line, 1), rnd64(), 8'h3c));
  if (ending == WBFULL_COMMIT) begin
    tx_store = store(0, ad(hot[3], 4), rnd64(), 8'hff, 1);
    stores.push_back(tx_store);
  end

  // Snoops of a dirty line in the array and of two lines in the buffer
  hot_data = arch_line(hot[0]);
  snoop_seqs[0] = snoop_send(`RBH_SNP_SHARED, hot[0]);
  snoop_seqs[1] = snoop_send(`RBH_SNP_INVALIDATE, victims[0]);
  snoop_seqs[2] = snoop_send(`RBH_SNP_SHARED, victims[1]);
  foreach (snoop_seqs[i]) wait_snoop(snoop_seqs[i], 200);
  check_snoop(snoops[snoop_seqs[0]], `RBH_ST_S, 1, hot_data, "dirty line in the array, buffer full:");
  check_snoop(snoops[snoop_seqs[1]], `RBH_ST_I, 1, victim_data[0], "line in the full buffer:");
  check_snoop(snoops[snoop_seqs[2]], `RBH_ST_I, 1, victim_data[1], "line in the full buffer:");

  // Abort the transaction through its read set or its clean copy
  wait_done(tx_load, 200);
  if (ending != WBFULL_COMMIT) begin
    logic [37:0] line = ending == WBFULL_READ_SET ? hot[2] : ys[0];
    if (ending == WBFULL_READ_SET) conflict = snoop_send(`RBH_SNP_INVALIDATE, line);
    else conflict = snoop_send(`RBH_SNP_SHARED, line);
    expect_abort(0, `RBH_CAUSE_CONFLICT, line);
    wait_abort(0, 0, r, 200);
    wait_snoop(conflict, 200);
    check(r.cycle - snoops[conflict].sent <= 6,
          $sformatf("abort event %0d cycles after the conflicting snoop", r.cycle - snoops[conflict].sent));
    if (ending == WBFULL_READ_SET) check_snoop(snoops[conflict], `RBH_ST_I, 1, arch_line(line), "read-set line:");
    else check_snoop(snoops[conflict], `RBH_ST_I, 1, y_prior[0], "clean copy in the full buffer:");
    txn(0, `RBH_CMD_TACK);
  end

  // Nothing more leaves and no store enters while the home holds every entry
  until_cycle(snoops[snoop_seqs[0]].sent + WBFULL_HOLD);
  wbs = wbfull_count(`RBH_REQ_WB_RELEASE, reqs) + wbfull_count(`RBH_REQ_WB_KEEP, reqs) +
        wbfull_count(`RBH_REQ_EVICT, reqs);
  check(wbs == WBFULL_ENTRIES, $sformatf("%0d write-backs sent while the buffer was full, expected %0d", wbs,
                                         WBFULL_ENTRIES));
  check(writebacks_open() == WBFULL_ENTRIES, $sformatf("%0d write-backs open before the release", writebacks_open()));
  foreach (stores[i])
    check(!acc_cycle.exists(stores[i]), $sformatf("store %0d accepted with every entry open", i));
  check(!rsp_cycle.exists(far_load), "load of a line whose WriteBackRelease is held answered before the acknowledgment");
  $display("[%0d] while full: load hit %0s, miss to an empty set %0s, misses that evict %0s", cyc,
           rsp_cycle.exists(hit_load) ? "answered" : "waiting", rsp_cycle.exists(empty_load) ? "answered" : "waiting",
           rsp_cycle.exists(loads[8]) && rsp_cycle.exists(loads[9]) ? "answered" : "waiting");

  // Release the acknowledgments and let everything finish
  wbfull_release(order, 8);
  if (ending == WBFULL_COMMIT) begin
    wait_done(tx_store, 3000);
    foreach (ys[i]) wait_done(y_tx[i], 3000);
    tc = command(0, `RBH_CMD_TCOMMIT);
    wait_commit(0, 0, e, 500);
    check(e - 1 - acc_cycle[tc] <= 3, $sformatf("commit point %0d cycles after TCOMMIT", e - 1 - acc_cycle[tc]));
  end
  wait_core(3000);
  release_wb_acks();
  wait_quiet(5000);
  edge_wb_watch = 1'b0;
  $display("[%0d] %0d write-backs open at most", cyc, edge_wb_peak);
  check(edge_wb_peak == WBFULL_ENTRIES, $sformatf("%0d write-backs open at most", edge_wb_peak));
  wbfull_port_check(stores);

  // Every victim once with its data, the reloaded line's set may evict again
  wbfull_victim_check(lines, data, 10, reqs, logs, victims[2][6:0]);

  // Each clean copy once with the data from before its transactional store
  foreach (ys[i]) begin
    int n = count_req(`RBH_REQ_WB_KEEP, ys[i]);
    k = find_wb(`RBH_REQ_WB_KEEP, ys[i]);
    check(count_req(`RBH_REQ_WB_RELEASE, ys[i]) == 0 && n <= 1 && (n == 1 || ending != WBFULL_COMMIT),
          $sformatf("line %h sent %0d clean copies and %0d evictions", ys[i], n, count_req(`RBH_REQ_WB_RELEASE, ys[i])));
    if (n == 1) check(k >= 0 && wb_log[k].data == y_prior[i], $sformatf("clean copy of line %h holds other data", ys[i]));
  end
  if (ending == WBFULL_COMMIT) begin
    k = find_wb(`RBH_REQ_WB_KEEP, hot[3]);
    check(count_req(`RBH_REQ_WB_KEEP, hot[3]) == 1 && k >= logs && wb_log[k].data == clean_data,
          $sformatf("line %h: %0d clean copies, expected one with the data from before TBEGIN", hot[3],
                    count_req(`RBH_REQ_WB_KEEP, hot[3])));
  end

  // Read every line of the run back
  foreach (victims[i]) for (int d = 0; d < 8; d++) t = load(0, ad(victims[i], d));
  foreach (hot[i]) for (int d = 0; d < 8; d++) t = load(0, ad(hot[i], d));
  foreach (ys[i]) for (int d = 0; d < 8; d++) t = load(0, ad(ys[i], d));
  t = load(0, ad(store_line, 1));
  wait_quiet();
  flush_check();
endtask

task automatic test_wbuf_full_mix();
  for (int order = WBFULL_ALL; order <= WBFULL_ONE_FIRST; order++) wbfull_mix_run(order, order % 3);
  end_checks();
endtask

// A woken transactional store needs a clean copy while the buffer is full
// A plain and then a transactional store park on absent line Y, so the woken
// transactional store finds Y dirty and must push a clean copy. Eight load
// misses to sets of dirty lines then fill the buffer. When the refill of Y
// is released and no entry is free, the clean copy must wait. Releasing one
// eviction lets it in, which fills the buffer again. A SnpShared then hits
// the clean copy in the full buffer and aborts the transaction, or the
// transaction commits, and the other acknowledgments follow in the given order.
task automatic wbfull_clean_run(int order, bit snoop);
  logic [37:0] lines[$];
  logic [511:0] data[$];
  logic [37:0] misses[$];
  logic [37:0] y = ln(6220, 70);
  logic [511:0] prior;
  int open_before;
  int plain;
  int tx_store;
  int loads[$];
  int s;
  int k;
  int reqs;
  int logs;
  int tc;
  int t;
  longint e;
  abort_rec_t r;
  $display("[%0d] clean copy into a full write-back buffer, release %s, %0s", cyc, wbfull_order_name(order),
           snoop ? "snoop on the clean copy" : "commit");
  begin_test();
  wbfull_sets(6200, 60, 8, lines, data, misses);
  reqs = req_log.size();
  logs = wb_log.size();

  // Park a plain and then a transactional store on Y
  hold_reads = 1;
  plain = store(0, ad(y, 0), rnd64(), 8'hff);
  wait_req(`RBH_REQ_READ_UNIQUE, y);
  hold_reads = 0;
  txn(0, `RBH_CMD_TBEGIN);
  tx_store = store(0, ad(y, 2), rnd64(), 8'hff, 1);
  wait_accepted(tx_store);

  // Fill the buffer with evictions
  hold_wb_acks = 1;
  edge_wb_peak = 0;
  edge_wb_open.delete();
  edge_wb_watch = 1'b1;
  foreach (misses[i]) loads.push_back(load(0, ad(misses[i], i)));
  for (int i = 0; i < 600 && writebacks_open() < WBFULL_ENTRIES; i++) tick();
  tick(20);
  open_before = writebacks_open();
  $display("[%0d] %0d evictions open before the refill of Y", cyc, open_before);

  // Refill Y, the woken transactional store needs an entry
  release_line(y, cyc + 1);
  wait_done(plain, 500);
  prior = arch_line(y);
  tick(WBFULL_HOLD);
  if (open_before == WBFULL_ENTRIES) begin
    check(count_req(`RBH_REQ_WB_KEEP, y) == 0, "clean copy sent while every entry was open");
    check(!rsp_cycle.exists(tx_store), "transactional store performed without its clean copy");
    for (int i = 0; i < WBFULL_ENTRIES; i++) begin
      if (wb_ids[i].busy && !wb_ids[i].answered) begin
        $display("[%0d] release ID %0d alone", cyc, 16 + i);
        wb_ack_release[i] = 1'b1;
        break;
      end
    end
  end
  wait_req(`RBH_REQ_WB_KEEP, y, 500);
  wbfull_reach("clean copy entered", 50);
  wait_wb(`RBH_REQ_WB_KEEP, y, 200);
  k = find_wb(`RBH_REQ_WB_KEEP, y);
  check(k >= 0 && wb_log[k].data == prior, "clean copy does not hold the line before the transactional store");

  // Snoop the clean copy in the full buffer, or commit
  if (snoop) begin
    s = snoop_send(`RBH_SNP_SHARED, y);
    expect_abort(0, `RBH_CAUSE_CONFLICT, y);
    wait_abort(0, 0, r, 200);
    wait_snoop(s, 200);
    check(r.cycle - snoops[s].sent <= 6,
          $sformatf("abort event %0d cycles after the conflicting snoop", r.cycle - snoops[s].sent));
    check_snoop(snoops[s], `RBH_ST_I, 1, prior, "clean copy in the full buffer:");
    txn(0, `RBH_CMD_TACK);
  end else begin
    wait_done(tx_store, 500);
    tc = command(0, `RBH_CMD_TCOMMIT);
    wait_commit(0, 0, e, 500);
    check(e - 1 - acc_cycle[tc] <= 3, $sformatf("commit point %0d cycles after TCOMMIT", e - 1 - acc_cycle[tc]));
  end

  // Release the rest and check every write-back
  wbfull_release(order, 6);
  wait_core(3000);
  release_wb_acks();
  wait_quiet(5000);
  edge_wb_watch = 1'b0;
  $display("[%0d] %0d write-backs open at most", cyc, edge_wb_peak);
  check(edge_wb_peak == WBFULL_ENTRIES, $sformatf("%0d write-backs open at most", edge_wb_peak));
  wbfull_victim_check(lines, data, 8, reqs, logs);
  check(count_req(`RBH_REQ_WB_KEEP, y) == 1 && count_req(`RBH_REQ_WB_RELEASE, y) == 0,
        $sformatf("line %h sent %0d clean copies and %0d evictions, expected one clean copy", y,
                  count_req(`RBH_REQ_WB_KEEP, y), count_req(`RBH_REQ_WB_RELEASE, y)));
  for (int d = 0; d < 8; d++) t = load(0, ad(y, d));
  wait_quiet();
  flush_check();
endtask

task automatic test_wbuf_full_clean_copy();
  for (int order = WBFULL_UP; order <= WBFULL_ONE_FIRST; order++) wbfull_clean_run(order, order % 2);
  wbfull_clean_run(WBFULL_ALL, 1);
  end_checks();
endtask

`DIR_TEST(wbuf_full_mix)
`DIR_TEST(wbuf_full_clean_copy)
