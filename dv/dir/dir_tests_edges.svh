// Cycles around held stores, commits and snoop drains

// Last CompAck seen at the home
longint edge_last_compack = -1;

always @(posedge clk) begin
  if (!rst_n) edge_last_compack = -1;
  else if (m_rsp_valid && m_rsp_op == `RBH_RSPO_COMP_ACK) edge_last_compack = cyc;
end

// Write-backs open at the home in each cycle, and their peak
// The home frees an ID one cycle before its acknowledgment reaches the
// cache, so the count never exceeds the entries the cache holds.
bit edge_wb_watch = 1'b0;
int edge_wb_peak = 0;
int edge_wb_open[longint];

always @(posedge clk) begin
  #1;
  if (edge_wb_watch) begin
    automatic int n = 0;
    foreach (wb_ids[i]) if (wb_ids[i].busy) n++;
    if (n > edge_wb_peak) edge_wb_peak = n;
    edge_wb_open[cyc - 1] = n;
  end
end

// TCOMMIT queued a set number of cycles after hart 0's last load responds
// The core may send TCOMMIT only once every load of the transaction has
// responded, and which load is last depends on the design, so the TCOMMIT is
// planned on the falling edge before that response is sampled.
bit edge_commit_armed = 1'b0;
int edge_commit_gap = 1;
int edge_commit_ticket = 0;
longint edge_last_load = -1;

always @(negedge clk) begin
  if (edge_commit_armed && rst_n && m_ldr_valid[0] && ld_busy_count[0] == 1 && ld_queue[0].size() == 0 &&
      !ld_on[0]) begin
    edge_last_load = cyc;
    edge_commit_ticket = command(0, `RBH_CMD_TCOMMIT, 0, cyc + edge_commit_gap);
    edge_commit_armed = 1'b0;
  end
end

// Fill every slot of the MSHR of an absent line with loads of doublewords 1 to 5
// Only that read is held, so later misses are served as usual.
task automatic edge_fill_slots(logic [37:0] x, bit tx);
  int t;
  hold_reads = 1;
  for (int d = 1; d <= STPORT_SLOTS; d++) t = load(0, ad(x, d), 8'hff, tx);
  wait_req(`RBH_REQ_READ_SHARED, x);
  hold_reads = 0;
endtask

// Commit after the home has gone quiet, so no transactional miss is outstanding
task automatic edge_commit_quiet();
  longint e;
  int n = commit_log[0].size();
  int t;
  wait_quiet();
  t = command(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, n, e);
  check(e - 1 - acc_cycle[t] <= 3, $sformatf("commit point %0d cycles after TCOMMIT with no miss outstanding, bound 3",
                                             e - 1 - acc_cycle[t]));
endtask

// Loads around a store held for a full MSHR
// The store to doubleword 0 of absent line X finds every slot of X's MSHR
// taken and is held. A load to its bytes, to other bytes of its doubleword
// or to another doubleword of X is accepted from 2 cycles before to 4 cycles
// after the store, or from 1 cycle before to 10 cycles after the refill is
// released, each in a run of its own.
localparam int EDGE_SAME = 0;
localparam int EDGE_LINE = 3;

string      edge_kind_names[4] = '{"same bytes", "overlapping bytes", "other bytes of the doubleword",
                                   "other doubleword"};
logic [7:0] edge_store_be[4] = '{8'hff, 8'h0f, 8'h0f, 8'hff};
logic [7:0] edge_load_be[4] = '{8'hff, 8'h3c, 8'hf0, 8'hff};

task automatic held_loads_run(int kind, bit tx, bit after_refill, int offset);
  logic [37:0] x = ln(5000, 10 + kind);
  longint at;
  longint refill_at;
  int ts;
  int tl;
  int t;
  $display("[%0d] held-store load run: %0s load, %0s, %0d cycles after the %0s", cyc, tx ? "transactional" : "plain",
           edge_kind_names[kind], offset, after_refill ? "refill release" : "held store");
  begin_test();
  if (tx) txn(0, `RBH_CMD_TBEGIN);
  edge_fill_slots(x, tx);

  // Hold the store, place the load and release the refill
  at = cyc + 4;
  refill_at = at + 8;
  ts = store(0, ad(x, 0), rnd64(), edge_store_be[kind], tx, 0, at);
  tl = load(0, ad(x, kind == EDGE_LINE ? 6 : 0), edge_load_be[kind], tx, 0, (after_refill ? refill_at : at) + offset);
  release_line(x, refill_at);
  wait_core();
  $display("  store accepted %0d answered %0d, load accepted %0d answered %0d", acc_cycle[ts] - at,
           rsp_cycle[ts] - at, acc_cycle[tl] - at, rsp_cycle[tl] - at);
  if (tx) edge_commit_quiet();

  // Read the doublewords back
  t = load(0, ad(x, 0));
  t = load(0, ad(x, 6));
  wait_quiet();
endtask

task automatic test_edge_held_store_loads();
  for (int kind = EDGE_SAME; kind <= EDGE_LINE; kind++)
    for (int tx = 0; tx < 2; tx++) begin
      for (int offset = -2; offset <= 4; offset++) held_loads_run(kind, tx, 0, offset);
      for (int offset = -1; offset <= 10; offset++) held_loads_run(kind, tx, 1, offset);
    end
  flush_check();
  end_checks();
endtask

// Store to another line beside a held store
// The store to X is held for a full MSHR, and a store hit to line Y is
// accepted from 2 cycles before to 6 cycles after it, or from 1 cycle before
// to 10 cycles after the refill of X is released. A load of Y's doubleword
// follows the Y store by one cycle.
task automatic beside_held_run(bit tx, bit after_refill, int offset);
  logic [37:0] x = ln(5100, 20);
  logic [37:0] y = ln(5101, 21);
  longint at;
  longint refill_at;
  longint planned;
  int ts;
  int ty;
  int t;
  $display("[%0d] store-beside-held run: %0s, Y store %0d cycles after the %0s", cyc, tx ? "transactional" : "plain",
           offset, after_refill ? "refill release" : "held store");
  begin_test();
  fill_lines('{y}, !tx);
  if (tx) txn(0, `RBH_CMD_TBEGIN);
  edge_fill_slots(x, tx);

  // Queue the two stores in their planned order
  at = cyc + 4;
  refill_at = at + 8;
  planned = (after_refill ? refill_at : at) + offset;
  if (planned < at) ty = store(0, ad(y, 2), rnd64(), 8'hff, tx, 0, planned);
  ts = store(0, ad(x, 0), rnd64(), 8'hff, tx, 0, at);
  if (planned >= at) ty = store(0, ad(y, 2), rnd64(), 8'hff, tx, 0, planned);
  t = load(0, ad(y, 2), 8'hff, tx, 0, planned + 1);
  release_line(x, refill_at);
  wait_core();

  // The Y store hits a unique line and is held for none of the reasons
  $display("  X store accepted %0d answered %0d, Y store accepted %0d (planned %0d) answered after %0d",
           acc_cycle[ts] - at, rsp_cycle[ts] - at, acc_cycle[ty] - at, planned - at, rsp_cycle[ty] - acc_cycle[ty]);
  check(rsp_cycle[ty] - acc_cycle[ty] == 3, $sformatf("Y store hit answered %0d cycles after entry, expected 3",
                                                      rsp_cycle[ty] - acc_cycle[ty]));
  if (tx) edge_commit_quiet();

  // Read both lines back
  t = load(0, ad(x, 0));
  t = load(0, ad(y, 2));
  wait_quiet();
endtask

// Store held behind an older load of its hart
// The load to doubleword 0 of X replays for want of an MSHR slot, and a store
// to its doubleword is accepted 0 to 3 cycles after it, followed by a second
// load. The refill comes 4 to 10 cycles after the first load.
task automatic behind_load_run(bit tx, int gap, int delay);
  logic [37:0] x = ln(5110, 22);
  longint at;
  int tl;
  int ts;
  int tn;
  int t;
  $display("[%0d] store-behind-load run: %0s, store %0d cycles after the load, refill %0d cycles after it", cyc,
           tx ? "transactional" : "plain", gap, 4 + delay);
  begin_test();
  if (tx) txn(0, `RBH_CMD_TBEGIN);
  edge_fill_slots(x, tx);
  at = cyc + 4;
  tl = load(0, ad(x, 0), 8'hff, tx, 0, at);
  ts = store(0, ad(x, 0), rnd64(), gap == 0 ? 8'hff : 8'h3c, tx, 0, at + gap);
  tn = load(0, ad(x, 0), 8'h0f, tx, 0, at + gap + 1);
  release_line(x, at + 4 + delay);
  wait_core();
  $display("  load answered %0d, store %0d, second load %0d", rsp_cycle[tl] - at, rsp_cycle[ts] - at,
           rsp_cycle[tn] - at);
  if (tx) edge_commit_quiet();
  t = load(0, ad(x, 0));
  wait_quiet();
endtask

task automatic test_edge_store_beside_held();
  for (int tx = 0; tx < 2; tx++) begin
    for (int offset = -2; offset <= 6; offset++) beside_held_run(tx, 0, offset);
    for (int offset = -1; offset <= 10; offset++) beside_held_run(tx, 1, offset);
    for (int gap = 0; gap <= 3; gap++)
      for (int delay = 0; delay <= 6; delay++) behind_load_run(tx, gap, delay);
  end
  flush_check();
  end_checks();
endtask

// TCOMMIT around the last store of a transaction
// Three transactional store hits stream into line W and the last store goes
// to line Z, which is clean and unique, dirty (the store pushes a clean
// copy) or absent (a transactional miss). TCOMMIT is accepted with the last
// store or 1 to 3 cycles after it.
localparam int LAST_HIT = 0;
localparam int LAST_COPY = 1;
localparam int LAST_MISS = 2;

string last_kind_names[3] = '{"hit", "clean-copy push", "miss"};

task automatic last_store_run(int kind, int gap);
  logic [37:0] w = ln(5200, 30);
  logic [37:0] z = ln(5201, 31);
  logic [511:0] prior;
  logic [4:0] id;
  longint at;
  longint refill = -1;
  longint e;
  int tz;
  int tc;
  int lat;
  int t;
  $display("[%0d] last-store run: %0s, TCOMMIT %0d cycles after the last store", cyc, last_kind_names[kind], gap);
  begin_test();
  fill_lines('{w});
  if (kind != LAST_MISS) fill_lines('{z}, kind == LAST_COPY);
  prior = arch_line(z);
  txn(0, `RBH_CMD_TBEGIN);

  // Stream the stores, the last one with or before TCOMMIT
  if (kind == LAST_MISS) hold_reads = 1;
  at = cyc + 6;
  for (int k = 0; k < 3; k++) t = store(0, ad(w, k), rnd64(), 8'hff, 1, 0, at + k);
  tz = store(0, ad(z, 5), rnd64(), 8'h7e, 1, 0, at + 3);
  if (gap == 0) tc = command(0, `RBH_CMD_TCOMMIT, 0, at + 3);
  else begin
    follow_ticket = tz;
    follow_hart = 0;
    follow_gap = gap;
  end
  if (kind == LAST_MISS) begin
    wait_req(`RBH_REQ_READ_UNIQUE, z);
    id = read_txn(`RBH_REQ_READ_UNIQUE, z);
    release_line(z, cyc + 6);
  end
  wait_commit(0, 0, e);
  if (gap != 0) tc = follow_command;
  follow_ticket = 0;

  // Bound the commit point, or order it after the refill
  lat = int'(e - 1 - acc_cycle[tc]);
  $display("  last store accepted %0d answered %0d, TCOMMIT accepted %0d, commit point %0d cycles after it",
           acc_cycle[tz] - at, rsp_cycle[tz] - at, acc_cycle[tc] - at, lat);
  check(acc_cycle[tc] - acc_cycle[tz] == gap, $sformatf("TCOMMIT accepted %0d cycles after the last store, planned %0d",
                                                        acc_cycle[tc] - acc_cycle[tz], gap));
  if (kind == LAST_MISS) begin
    refill = mshr_ids[id].last_sent;
    check(refill >= 0 && e - 1 >= refill, $sformatf("commit point %0d before the refill beat of the transactional miss in %0d",
                                     e - 1, refill));
  end else check(lat <= 3, $sformatf("commit point %0d cycles after TCOMMIT, bound 3", lat));

  // A clean copy holds the line from before the transaction
  // The clean copy may be sent after the commit event, so wait for it.
  if (kind == LAST_COPY) wait_wb(`RBH_REQ_WB_KEEP, z);
  wait_quiet();
  if (kind == LAST_COPY) begin
    t = find_wb(`RBH_REQ_WB_KEEP, z);
    if (t < 0) fail_check("no clean copy of Z reached the home");
    else begin
      for (int d = 0; d < 8; d++)
        if (wb_log[t].data[64*d+:64] != prior[64*d+:64])
          $display("  clean copy dw %0d holds %h, before the transaction %h, committed %h", d,
                   wb_log[t].data[64*d+:64], prior[64*d+:64], arch_get({z, d[2:0]}));
      check(wb_log[t].data == prior, "clean copy of Z is not the line from before the transaction");
    end
  end
  for (int d = 0; d < 8; d++) t = load(0, ad(z, d));
  for (int k = 0; k < 3; k++) t = load(0, ad(w, k));
  wait_quiet();
endtask

// TCOMMIT around the retry of a held transactional store
// The transactional store to Y waits behind an older load of its doubleword
// that replays for want of an MSHR slot. TCOMMIT is accepted 1 to 5 cycles
// after the last load of the transaction responds, which is when the store
// may retry.
task automatic held_commit_run(int gap, int delay);
  logic [37:0] y = ln(5210, 32);
  longint at;
  longint e;
  int tl;
  int ts;
  int tc;
  int lat;
  int t;
  $display("[%0d] held-commit run: TCOMMIT %0d cycles after the last load, refill %0d cycles after the store", cyc,
           gap, 6 + delay);
  begin_test();
  txn(0, `RBH_CMD_TBEGIN);
  edge_fill_slots(y, 1);
  at = cyc + 4;
  tl = load(0, ad(y, 0), 8'hff, 1, 0, at);
  ts = store(0, ad(y, 0), rnd64(), 8'hc3, 1, 0, at + 1);
  edge_commit_gap = gap;
  edge_commit_armed = 1'b1;
  release_line(y, at + 6 + delay);
  wait_commit(0, 0, e);
  edge_commit_armed = 1'b0;
  tc = edge_commit_ticket;

  // Bound the commit point once the miss has completed
  lat = int'(e - 1 - acc_cycle[tc]);
  $display("  last load answered %0d, CompAck %0d, store answered %0d, TCOMMIT accepted %0d, commit point %0d after it",
           edge_last_load - at, edge_last_compack - at, rsp_cycle[ts] - at, acc_cycle[tc] - at, lat);
  check(acc_cycle[tc] - edge_last_load == gap, $sformatf("TCOMMIT accepted %0d cycles after the last load, planned %0d",
                                                         acc_cycle[tc] - edge_last_load, gap));
  if (acc_cycle[tc] > edge_last_compack)
    check(lat <= 3, $sformatf("commit point %0d cycles after TCOMMIT with no miss outstanding, bound 3", lat));
  wait_quiet();
  t = load(0, ad(y, 0));
  wait_quiet();
endtask

task automatic test_edge_commit_last_store();
  for (int kind = LAST_HIT; kind <= LAST_MISS; kind++)
    for (int gap = 0; gap <= 3; gap++) last_store_run(kind, gap);
  for (int gap = 1; gap <= 5; gap++)
    for (int delay = 0; delay <= 4; delay += 2) held_commit_run(gap, delay);
  flush_check();
  end_checks();
endtask

// TABORT or a conflicting snoop around a held transactional store
// The transaction holds line R in its read set and line W, dirty before
// TBEGIN, in its write set. Two transactional stores to absent line X are
// held for a full MSHR. The TABORT, a SnpInvalidate of R or a SnpShared of W
// comes from 1 cycle before to 6 cycles after the first held store, or from
// 1 cycle before to 10 cycles after the refill of X is released.
localparam int HELD_TABORT = 0;
localparam int HELD_SNOOP_READ = 1;
localparam int HELD_SNOOP_WRITE = 2;

string held_event_names[3] = '{"TABORT", "SnpInvalidate of a read-set line", "SnpShared of a write-set line"};

task automatic abort_held_run(int kind, bit after_refill, int offset);
  logic [37:0] x = ln(5300, 40);
  logic [37:0] r = ln(5301, 41);
  logic [37:0] w = ln(5302, 42);
  logic [511:0] prior_w;
  abort_rec_t ab;
  longint at;
  longint refill_at;
  longint ev;
  longint start;
  int s = -1;
  int tc = 0;
  int ts[2];
  int t;
  $display("[%0d] held-abort run: %0s %0d cycles after the %0s", cyc, held_event_names[kind], offset,
           after_refill ? "refill release" : "held store");
  begin_test();
  fill_lines('{r});
  fill_lines('{w}, 1);
  prior_w = arch_line(w);

  // Open the read and write sets, then hold two stores to X
  txn(0, `RBH_CMD_TBEGIN);
  t = load(0, ad(r, 0), 8'hff, 1);
  t = store(0, ad(w, 1), rnd64(), 8'hff, 1);
  wait_done(t);
  edge_fill_slots(x, 1);
  at = cyc + 4;
  refill_at = at + 8;
  ts[0] = store(0, ad(x, 0), rnd64(), 8'hff, 1, 0, at);
  ts[1] = store(0, ad(x, 1), rnd64(), 8'h0f, 1, 0, at + 1);
  release_line(x, refill_at);

  // Place the abort request
  ev = (after_refill ? refill_at : at) + offset;
  case (kind)
    HELD_TABORT: tc = command(0, `RBH_CMD_TABORT, 8'h5a, ev);
    HELD_SNOOP_READ: begin
      s = snoop_send(`RBH_SNP_INVALIDATE, r, ev);
      expect_abort(0, `RBH_CAUSE_CONFLICT, r);
    end
    default: begin
      s = snoop_send(`RBH_SNP_SHARED, w, ev);
      expect_abort(0, `RBH_CAUSE_CONFLICT, w);
    end
  endcase
  wait_abort(0, 0, ab, 3000);
  start = kind == HELD_TABORT ? acc_cycle[tc] : snoops[s].sent;
  $display("  stores accepted %0d and %0d, abort event %0d cycles after the request, request %0d cycles after plan",
           acc_cycle[ts[0]] - at, acc_cycle[ts[1]] - at, ab.cycle - start, start - ev);
  check(ab.cycle - start <= 6, $sformatf("abort event %0d cycles after the request, bound 6", ab.cycle - start));
  txn(0, `RBH_CMD_TACK);
  wait_quiet();

  // Nothing of the transaction is answered late or survives in the snoop data
  foreach (ts[i])
    check(dropped.exists(ts[i]) || rsp_cycle[ts[i]] < ab.cycle - 1,
          $sformatf("held store %0d answered in or after the abort point", i));
  if (kind == HELD_SNOOP_READ) check_snoop(snoops[s], `RBH_ST_I, 0, '0, "read-set line");
  if (kind == HELD_SNOOP_WRITE)
    check(snoops[s].state == `RBH_ST_I && (!snoops[s].has_data || snoops[s].data == prior_w),
          $sformatf("SnpShared of the write-set line answered state %0d data %0d %h, expected I and the clean copy",
                    snoops[s].state, snoops[s].has_data, snoops[s].data));

  // Read every line back with plain loads
  for (int d = 0; d < 8; d++) t = load(0, ad(x, d));
  t = load(0, ad(w, 1));
  t = load(0, ad(r, 0));
  wait_quiet();
endtask

task automatic test_edge_abort_held_store();
  for (int kind = HELD_TABORT; kind <= HELD_SNOOP_WRITE; kind++) begin
    for (int offset = -1; offset <= 6; offset++) abort_held_run(kind, 0, offset);
    for (int offset = -1; offset <= 10; offset++) abort_held_run(kind, 1, offset);
  end
  flush_check();
  end_checks();
endtask

// Write-back buffer full while stores that need an entry keep arriving
// Eight load misses, each to a set of eight dirty lines, fill the write-back
// buffer with evictions while the home withholds every acknowledgment. From
// 30 cycles later, four store misses to four more such sets alternate with
// first transactional stores to ten other dirty lines, which push clean
// copies. The store port must stay closed while fewer than three entries
// are free, so no store may be accepted in a cycle that follows one with six
// or more write-backs open. The home releases
// the acknowledgments at a set cycle and then answers each 30 cycles after
// its data. The misses are plain, with TCOMMIT one cycle after the last
// store, or transactional, with TCOMMIT once every access has responded.
task automatic edge_check_evictions(logic [37:0] lines[$], logic [511:0] data[$], int logs, int reqs);
  foreach (lines[i]) begin
    int n = 0;
    int k = -1;
    for (int j = reqs; j < req_log.size(); j++)
      if (req_log[j].line == lines[i] && req_log[j].op >= `RBH_REQ_WB_RELEASE) n++;
    for (int j = logs; j < wb_log.size(); j++) if (wb_log[j].line == lines[i]) k = j;
    check(n <= 1, $sformatf("dirty line %h written back %0d times", lines[i], n));
    if (n == 1)
      check(k >= 0 && wb_log[k].op == `RBH_REQ_WB_RELEASE && wb_log[k].data == data[i],
            $sformatf("dirty line %h left without a WriteBackRelease of its data", lines[i]));
  end
endtask

task automatic wbuf_full_run(bit tx_miss, int delay);
  logic [37:0] load_set[$];
  logic [37:0] store_set[$];
  logic [37:0] load_misses[$];
  logic [37:0] store_misses[$];
  logic [37:0] dirty[$];
  logic [511:0] load_set_data[$];
  logic [511:0] store_set_data[$];
  logic [511:0] clean[$];
  longint start;
  longint e;
  int reqs;
  int logs;
  int evicted = 0;
  int stream[$];
  int last;
  int tc;
  int lat;
  int k;
  int t;
  $display("[%0d] full write-back buffer run: %0s misses, acknowledgments held for %0d cycles", cyc,
           tx_miss ? "transactional" : "plain", delay);
  begin_test();
  for (int i = 0; i < 8; i++) begin
    for (int w = 0; w < 8; w++) load_set.push_back(ln(5400 + w, 40 + i));
    load_misses.push_back(ln(5410, 40 + i));
  end
  for (int i = 0; i < 4; i++) begin
    for (int w = 0; w < 8; w++) store_set.push_back(ln(5420 + w, 50 + i));
    store_misses.push_back(ln(5430, 50 + i));
  end
  for (int i = 0; i < 10; i++) dirty.push_back(ln(5440 + i, 70 + i));
  fill_lines(load_set, 1);
  fill_lines(store_set, 1);
  fill_lines(dirty, 1);
  foreach (load_set[i]) load_set_data.push_back(arch_line(load_set[i]));
  foreach (store_set[i]) store_set_data.push_back(arch_line(store_set[i]));
  foreach (dirty[i]) clean.push_back(arch_line(dirty[i]));
  reqs = req_log.size();
  logs = wb_log.size();

  // Fill the buffer with evictions, then stream the stores against a silent home
  hold_wb_acks = 1;
  ack_lat = 30;
  edge_wb_peak = 0;
  edge_wb_open.delete();
  edge_wb_watch = 1'b1;
  txn(0, `RBH_CMD_TBEGIN);
  start = cyc + 4;
  foreach (load_misses[i]) t = load(0, ad(load_misses[i], i), 8'hff, tx_miss, 0, start + i);
  for (int i = 0; i < 10; i++) begin
    if (i < 4) stream.push_back(store(0, ad(store_misses[i], i), rnd64(), 8'hff, tx_miss, 0, start + 30 + 2 * i));
    last = store(0, ad(dirty[i], 3), rnd64(), 8'hff, 1, 0, start + 31 + 2 * i);
    stream.push_back(last);
  end
  if (!tx_miss) begin
    follow_ticket = last;
    follow_hart = 0;
    follow_gap = 1;
  end
  until_cycle(start + delay);
  release_wb_acks();
  if (tx_miss) begin
    wait_core(5000);
    tc = command(0, `RBH_CMD_TCOMMIT);
  end
  wait_commit(0, 0, e, 5000);
  if (!tx_miss) tc = follow_command;
  follow_ticket = 0;
  lat = int'(e - 1 - acc_cycle[tc]);
  $display("  last store accepted %0d cycles after the start, commit point %0d cycles after TCOMMIT, %0d write-backs open at most",
           acc_cycle[last] - start, lat, edge_wb_peak);
  if (!tx_miss) check(lat <= 3, $sformatf("commit point %0d cycles after TCOMMIT, bound 3", lat));
  wait_quiet();
  ack_lat = 2;
  edge_wb_watch = 1'b0;
  if (delay >= 40) check(edge_wb_peak >= 6, $sformatf("%0d write-backs open at most, the port rule was not reached",
                                                      edge_wb_peak));
  foreach (stream[i]) begin
    longint c = acc_cycle[stream[i]] - 2;
    check(!edge_wb_open.exists(c) || edge_wb_open[c] <= 5,
          $sformatf("store accepted in %0d after %0d write-backs were open", c + 2, edge_wb_open[c]));
  end

  // Each clean copy once with the data from before the transaction
  foreach (dirty[i]) begin
    int n = 0;
    for (int j = reqs; j < req_log.size(); j++)
      if (req_log[j].line == dirty[i] && req_log[j].op >= `RBH_REQ_WB_RELEASE) n++;
    k = find_wb(`RBH_REQ_WB_KEEP, dirty[i]);
    check(n == 1 && k >= 0 && wb_log[k].data == clean[i],
          $sformatf("line %h: %0d write-backs, expected one clean copy with the data from before TBEGIN", dirty[i], n));
  end

  // Every dirty victim leaves once with its data, and each miss found a way
  edge_check_evictions(load_set, load_set_data, logs, reqs);
  edge_check_evictions(store_set, store_set_data, logs, reqs);
  for (int j = reqs; j < req_log.size(); j++) if (req_log[j].op == `RBH_REQ_WB_RELEASE) evicted++;
  $display("  %0d WriteBackRelease messages from the full sets", evicted);
  check(evicted == 12, $sformatf("%0d dirty victims written back, expected one from each of the 12 full sets", evicted));

  // Read the lines back
  foreach (load_misses[i]) t = load(0, ad(load_misses[i], i));
  foreach (store_misses[i]) t = load(0, ad(store_misses[i], i));
  foreach (dirty[i]) t = load(0, ad(dirty[i], 3));
  wait_quiet();
endtask

task automatic test_edge_wbuf_full_stream();
  int delays[5] = '{0, 6, 20, 60, 200};
  for (int tx_miss = 0; tx_miss < 2; tx_miss++) foreach (delays[i]) wbuf_full_run(tx_miss, delays[i]);
  flush_check();
  end_checks();
endtask

// Snoops of lines with stores in the merge buffer
// Four lines each take a full store, two partial stores to one doubleword
// and a byte store, on banks that differ from line to line, while store hits
// to other lines fill every other cycle (the other hart streams them in the
// two-hart build). Each line is snooped from the cycle of its first store to
// 6 cycles after its last one. A store that responded before the snoop must be in the
// data, one accepted in or after the snoop's cycle must not, and one in
// between may be. A clean line answers without data only while no store
// must be in it.
localparam int MERGE_LINES = 4;

typedef struct {
  int          ticket;
  int          line;
  int          dw;
  logic [7:0]  be;
  logic [63:0] data;
} merge_store_t;

task automatic snoop_merge_run(int offset);
  int source = NH - 1;
  logic [37:0] p[MERGE_LINES];
  logic [37:0] q[$];
  logic [511:0] base[MERGE_LINES];
  merge_store_t plan[$];
  int seqs[MERGE_LINES];
  int dws[4];
  logic [7:0] bes[4] = '{8'hff, 8'h0f, 8'hf0, 8'h80};
  longint start;
  longint worst_rsp = 0;
  longint worst_beat = 0;
  int t;
  $display("[%0d] merge-buffer snoop run: snoop %0d cycles after each line's last store", cyc, offset);
  begin_test();
  for (int i = 0; i < MERGE_LINES; i++) p[i] = ln(5500 + i, 80 + i);
  for (int i = 0; i < 8; i++) q.push_back(ln(5510 + i, 90 + i));
  fill_lines(q, 1, source);
  for (int i = 0; i < MERGE_LINES; i++) begin
    fill_lines('{p[i]}, i % 2);
    base[i] = arch_line(p[i]);
  end

  // Stream the stores of each line, with store hits to other lines in between
  start = cyc + 8;
  for (int i = 0; i < MERGE_LINES; i++) begin
    dws = '{(2 * i) % 8, (2 * i + 1) % 8, (2 * i + 1) % 8, (2 * i + 5) % 8};
    for (int j = 0; j < 6; j++) begin
      longint c = start + 6 * i + j;
      if (j < 4) begin
        merge_store_t m;
        m.line = i;
        m.dw = dws[j];
        m.be = bes[j];
        m.data = rnd64();
        m.ticket = store(0, ad(p[i], m.dw), m.data, m.be, 0, 0, c);
        plan.push_back(m);
      end
      if (j >= 4 || NH > 1) t = store(source, ad(q[(i + j) % 8], j), rnd64(), 8'hff, 0, 0, c);
    end
    seqs[i] = snoop_send(i % 2 ? `RBH_SNP_INVALIDATE : `RBH_SNP_SHARED, p[i], start + 6 * i + 3 + offset);
  end
  for (int i = 0; i < MERGE_LINES; i++) wait_snoop(seqs[i]);
  wait_quiet();

  // Every doubleword holds a value of its stores allowed by the snoop's cycle
  for (int i = 0; i < MERGE_LINES; i++) begin
    snoop_rec_t r = snoops[seqs[i]];
    bit bad = 1'b0;
    bit need = i % 2 == 1;
    if (r.resp - r.sent > worst_rsp) worst_rsp = r.resp - r.sent;
    if (r.last_beat - r.sent > worst_beat) worst_beat = r.last_beat - r.sent;
    check(r.resp - r.sent <= 12 && r.last_beat - r.sent <= 14,
          $sformatf("snoop of line %h answered after %0d cycles, last beat after %0d", p[i], r.resp - r.sent,
                    r.last_beat - r.sent));
    check(r.state == (r.op == `RBH_SNP_SHARED ? `RBH_ST_S : `RBH_ST_I),
          $sformatf("snoop %0d of line %h answered state %0d", r.op, p[i], r.state));
    for (int d = 0; d < 8; d++) begin
      logic [63:0] value = base[i][64*d+:64];
      logic [63:0] got = r.data[64*d+:64];
      bit ok;
      int must = 0;
      int may = 0;
      logic [63:0] seen[$];
      seen.push_back(value);
      foreach (plan[k]) begin
        if (plan[k].line != i || plan[k].dw != d) continue;
        value = merge_bytes(value, plan[k].data, plan[k].be);
        seen.push_back(value);
        if (rsp_cycle[plan[k].ticket] <= r.sent) must = seen.size() - 1;
        if (acc_cycle[plan[k].ticket] < r.sent) may = seen.size() - 1;
      end
      if (must > 0) need = 1'b1;
      ok = 1'b0;
      for (int v = must; v <= may; v++) if (seen[v] == got) ok = 1'b1;
      if (!ok && r.has_data) begin
        bad = 1'b1;
        $display("  line %h dw %0d holds %h, allowed values %0d to %0d of %0d", p[i], d, got, must, may, seen.size());
      end
    end
    check(r.has_data || !need, $sformatf("snoop of dirty line %h answered without data", p[i]));
    check(!bad, $sformatf("snoop of line %h carried data no order of its stores allows", p[i]));
  end
  $display("  SnpResp after at most %0d cycles, last beat after at most %0d", worst_rsp, worst_beat);

  // Read the lines back
  for (int i = 0; i < MERGE_LINES; i++) for (int d = 0; d < 8; d++) t = load(0, ad(p[i], d));
  wait_quiet();
endtask

task automatic test_edge_snoop_merge_banks();
  for (int offset = -3; offset <= 6; offset++) snoop_merge_run(offset);
  flush_check();
  end_checks();
endtask

`DIR_TEST(edge_held_store_loads)
`DIR_TEST(edge_store_beside_held)
`DIR_TEST(edge_commit_last_store)
`DIR_TEST(edge_abort_held_store)
`DIR_TEST(edge_wbuf_full_stream)
`DIR_TEST(edge_snoop_merge_banks)
