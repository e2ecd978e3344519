// Refill-to-response bound and STATUS at the events

localparam int SPEC_REFILL_BOUND = 8;
localparam int SPEC_LOAD_BUSY_BOUND = 9;
localparam int SPEC_STORE_BUSY_BOUND = 10;

// Cycle of the last refill beat of each line
longint spec_beat1[logic [37:0]];

always @(posedge clk) begin
  if (rst_n && s_dat_valid && s_dat_beat && !s_dat_txn[`RBH_TXN_WBUF_BIT])
    spec_beat1[mshr_ids[s_dat_txn[3:0]].line] = cyc;
end

// One miss, its refill timed from beat 1 on DAT-in to the response
// The load or store misses on an absent line. In the quiet and busy modes
// the home holds the read until the MSHR has settled, and in the busy mode
// hits to other lines are presented on the same port in every cycle from
// before the refill until after the response. In the fast mode the home
// sends the refill in the cycle after the request.
localparam int SPEC_QUIET = 0;
localparam int SPEC_BUSY = 1;
localparam int SPEC_FAST = 2;

task automatic spec_refill_run(bit is_store, bit tx, int mode, output longint delay);
  logic [37:0] x = ln(7000 + 8 * is_store + 4 * tx + mode, 40);
  logic [37:0] hot[$];
  int ticket;
  int hits[$];
  int t;
  longint e;
  $display("[%0d] refill to response: %0s %0s miss, %0s", cyc, tx ? "transactional" : "plain",
           is_store ? "store" : "load", mode == SPEC_BUSY ? "port busy with hits" :
           mode == SPEC_FAST ? "refill right after the request" : "quiet");
  begin_test();
  for (int i = 0; i < 4; i++) hot.push_back(ln(7100 + i, 41 + i));
  fill_lines(hot);
  spec_beat1.delete();

  // Miss and wait in the MSHR
  hold_reads = mode != SPEC_FAST;
  read_lat = mode == SPEC_FAST ? 0 : 3;
  if (tx) txn(0, `RBH_CMD_TBEGIN);
  if (is_store) ticket = store(0, ad(x, 1), rnd64(), 8'hff, tx);
  else ticket = load(0, ad(x, 1), 8'hff, tx);
  if (mode != SPEC_FAST) begin
    wait_req(is_store ? `RBH_REQ_READ_UNIQUE : `RBH_REQ_READ_SHARED, x);
    tick(10);
  end

  // Hits in every cycle around the refill
  if (mode == SPEC_BUSY) begin
    for (int i = 0; i < 60; i++) begin
      if (is_store) hits.push_back(store(0, ad(hot[i % 4], i % 8), rnd64(), 8'hff));
      else hits.push_back(load(0, ad(hot[i % 4], i % 8)));
    end
    tick(8);
  end

  // Release the refill and time the response
  release_reads();
  wait_done(ticket, 500);
  read_lat = 3;
  check(spec_beat1.exists(x), $sformatf("no refill beat 1 of line %h", x));
  delay = spec_beat1.exists(x) ? rsp_cycle[ticket] - spec_beat1[x] : 0;
  $display("[%0d] response %0d cycles after refill beat 1", cyc, delay);
  wait_core(2000);
  if (tx) begin
    t = command(0, `RBH_CMD_TCOMMIT);
    wait_commit(0, 0, e);
  end
  wait_quiet();
  flush_check();
  touched.delete();
endtask

task automatic test_refill_response_bound();
  longint delay;
  longint worst[2][2];
  longint busy_worst[2];
  string names[2] = '{"load", "store"};
  for (int kind = 0; kind < 2; kind++) begin
    busy_worst[kind] = 0;
    for (int tx = 0; tx < 2; tx++) begin
      worst[kind][tx] = 0;
      for (int mode = SPEC_QUIET; mode <= SPEC_FAST; mode++) begin
        spec_refill_run(kind[0], tx[0], mode, delay);
        if (mode == SPEC_BUSY && delay > busy_worst[kind]) busy_worst[kind] = delay;
        if (mode != SPEC_BUSY && delay > worst[kind][tx]) worst[kind][tx] = delay;
      end
    end
  end

  // Nothing else on the pipes, each kind on its own
  foreach (names[k]) begin
    measure($sformatf("refill_to_tx_%0s_response", names[k]), $sformatf("%0d", worst[k][1]),
            $sformatf("%0d", SPEC_REFILL_BOUND), worst[k][1] <= SPEC_REFILL_BOUND);
    measure($sformatf("refill_to_plain_%0s_response", names[k]), $sformatf("%0d", worst[k][0]),
            $sformatf("%0d", SPEC_REFILL_BOUND), worst[k][0] <= SPEC_REFILL_BOUND);
  end

  // A port access in every cycle
  measure("refill_to_load_response_port_busy", $sformatf("%0d", busy_worst[0]),
          $sformatf("%0d", SPEC_LOAD_BUSY_BOUND), busy_worst[0] <= SPEC_LOAD_BUSY_BOUND);
  measure("refill_to_store_response_port_busy", $sformatf("%0d", busy_worst[1]),
          $sformatf("%0d", SPEC_STORE_BUSY_BOUND), busy_worst[1] <= SPEC_STORE_BUSY_BOUND);
  end_checks();
endtask

// Read STATUS with its access cycle at a chosen offset from an event
// A TCOMMIT or TABORT is presented in a planned cycle, and the APB read is
// started so that its access cycle falls from 4 cycles before to 2 after the
// event, one transaction per offset. Active must read 1 up to and including
// the cycle of m_evt_commit, and up to the abort point only. Aborted must
// read 1 from the cycle of m_evt_abort.
task automatic spec_status_run(bit abort, int start, output int offset);
  logic [37:0] line = ln(7200, 50);
  logic [31:0] data;
  bit err;
  longint plan;
  longint access;
  longint e;
  int event_count;
  int st;
  int tc;
  abort_rec_t r;
  txn(0, `RBH_CMD_TBEGIN);
  st = store(0, ad(line, start & 7), rnd64(), 8'hff, 1);
  wait_done(st, 200);
  tick(2);

  // Plan the command, then start the read
  event_count = abort ? abort_log[0].size() : commit_log[0].size();
  plan = cyc + 4;
  tc = command(0, abort ? `RBH_CMD_TABORT : `RBH_CMD_TCOMMIT, 8'h5a, plan);
  if (start > 0) tick(start);
  access = cyc + 2;
  apb_read(`RBH_REG_STATUS, data, err);
  if (abort) begin
    wait_abort(0, event_count, r, 100);
    e = r.cycle;
  end else begin
    wait_commit(0, event_count, e, 100);
  end
  offset = int'(access - e);
  check(acc_cycle.exists(tc) && acc_cycle[tc] == plan,
        $sformatf("command accepted in %0d, planned for %0d", acc_cycle.exists(tc) ? acc_cycle[tc] : -1, plan));
  $display("[%0d] STATUS %h read at event %0s %0d", cyc, data, offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);

  // Compare with the register map
  if (abort) begin
    check(data[0] == (offset <= -1) && data[4] == (offset >= 0) && !err,
          $sformatf("STATUS %h read at abort event %0d, expected active %0d aborted %0d", data, offset,
                    offset <= -1, offset >= 0));
    txn(0, `RBH_CMD_TACK);
  end else begin
    check(data[0] == (offset <= 0) && data[4] == 1'b0 && !err,
          $sformatf("STATUS %h read at commit event %0d, expected active %0d", data, offset, offset <= 0));
  end
  tick(4);
endtask

task automatic test_status_event_cycle();
  int offset;
  bit seen[2][int];
  logic [37:0] lines[$];
  begin_test();
  lines.push_back(ln(7200, 50));
  fill_lines(lines);
  for (int abort = 0; abort < 2; abort++) begin
    for (int start = 0; start <= 6; start++) begin
      spec_status_run(abort[0], start, offset);
      seen[abort][offset] = 1'b1;
    end
  end

  // The reads must have sampled in the event cycles themselves
  check(seen[0].exists(0), "no STATUS read sampled in the cycle of m_evt_commit");
  check(seen[1].exists(0) && seen[1].exists(-1), "no STATUS read sampled in the abort point and event cycles");
  wait_quiet();
  flush_check();
  end_checks();
endtask

`DIR_TEST(refill_response_bound)
`DIR_TEST(status_event_cycle)
