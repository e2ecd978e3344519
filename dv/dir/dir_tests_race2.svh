// Races with interrupts, resets, registers and refills

// Interrupt sampled in the cycles around the commit point
task automatic irq_commit_run(bit write_set, int offset, int lat);
  logic [37:0] x = ln(1100 + write_set, 12 + offset);
  longint tcmd;
  longint commit_at;
  longint irq_at;
  bit aborting;
  int tc;
  int t;
  $display("[%0d] interrupt-commit run: %s set, irq at TCOMMIT offset %0d", cyc, write_set ? "write" : "read", offset);
  begin_test();
  fill_lines('{x});
  txn(0, `RBH_CMD_TBEGIN);
  if (write_set) t = store(0, ad(x, 2), rnd64(), 8'hff, 1);
  else t = load(0, ad(x, 2), 8'hff, 1);
  wait_core();
  tick(4);

  // Abort only when the interrupt arrives before the commit-point cycle
  tcmd = cyc + 8;
  commit_at = tcmd + lat;
  irq_at = tcmd + offset;
  aborting = irq_at < commit_at - 1;
  if (aborting) expect_abort(0, `RBH_CAUSE_INTERRUPT, '0, 0, irq_at + 6);
  tc = command(0, `RBH_CMD_TCOMMIT, 0, tcmd);
  until_cycle(irq_at);
  irq[0] = 1'b1;
  tick();
  irq[0] = 1'b0;
  tick(12);

  // Check the single event
  check(acc_cycle.exists(tc) && acc_cycle[tc] == tcmd, "TCOMMIT not accepted as planned");
  if (aborting) begin
    check(abort_log[0].size() == 1 && commit_log[0].size() == 0,
          $sformatf("interrupt before the commit point: %0d aborts, %0d commits", abort_log[0].size(),
                    commit_log[0].size()));
    txn(0, `RBH_CMD_TACK);
  end else begin
    check(abort_log[0].size() == 0 && commit_log[0].size() == 1,
          $sformatf("interrupt in or after the commit point: %0d aborts, %0d commits", abort_log[0].size(),
                    commit_log[0].size()));
    if (commit_log[0].size() == 1)
      check(commit_log[0][0] == commit_at, $sformatf("commit event at %0d, placed for %0d", commit_log[0][0],
                                                     commit_at));
  end

  // Read the line back and flush it
  t = load(0, ad(x, 2));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_irq_commit_cycle();
  int lat;
  for (int write_set = 0; write_set < 2; write_set++) begin
    event_latency(0, write_set, lat);
    for (int offset = -2; offset <= lat + 1; offset++) irq_commit_run(write_set, offset, lat);
  end
endtask

// Reset asserted between a TCOMMIT or TABORT and its event, or while aborted
task automatic reset_event_run(bit aborting, int offset, int lat);
  logic [37:0] x = ln(1110, 20);
  logic [37:0] d = ln(1111, 21);
  logic [37:0] y = ln(1112, 22);
  logic [37:0] q = ln(1113, 23);
  logic [511:0] x_mem;
  logic [511:0] d_mem;
  logic [511:0] d_prior;
  logic [11:0] regs = `RBH_REG_HART_BASE;
  longint tcmd;
  longint event_at;
  longint reset_at;
  longint first;
  longint e;
  bit seen;
  int tl;
  int tc;
  int t;
  $display("[%0d] reset-event run: %s, reset at command offset %0d", cyc, aborting ? "TABORT" : "TCOMMIT", offset);
  begin_test();
  fill_lines('{x, y, q});
  fill_lines('{d}, 1);
  x_mem = mem_get(x);
  d_mem = mem_get(d);
  d_prior = arch_line(d);

  // Write a clean line and a dirty one, read a third
  txn(0, `RBH_CMD_TBEGIN);
  t = store(0, ad(x, 1), rnd64(), 8'hff, 1);
  t = store(0, ad(d, 2), rnd64(), 8'hff, 1);
  t = load(0, ad(y, 0), 8'hff, 1);
  wait_core();
  tick(4);

  // End the transaction with a snoop in flight and reset it
  tcmd = cyc + 8;
  event_at = tcmd + lat;
  reset_at = tcmd + offset;
  first = reset_at + 2;
  if (aborting) expect_abort(0, `RBH_CAUSE_EXPLICIT, '0, 8'h4d);
  tc = command(0, aborting ? `RBH_CMD_TABORT : `RBH_CMD_TCOMMIT, 8'h4d, tcmd);
  void'(snoop_send(`RBH_SNP_SHARED, q, reset_at - 3));
  until_cycle(reset_at);
  check(acc_cycle.exists(tc) && acc_cycle[tc] == tcmd, "command not accepted as planned");
  seen = aborting ? abort_log[0].size() != 0 : commit_log[0].size() != 0;
  check(seen == (reset_at > event_at), $sformatf("event seen %0d before a reset in cycle %0d, event due %0d", seen,
                                                 reset_at, event_at));
  core_withdraw();
  rst_n = 1'b0;
  tl = load(0, ad(x, 1), 8'hff, 0, 0, first);
  t = command(0, `RBH_CMD_TBEGIN, 0, first);
  t = store(0, ad(q, 3), rnd64(), 8'hff, 1, 0, first + 1);
  t = load(0, ad(d, 2), 8'hff, 1, 0, first + 1);
  tick(2);
  rst_n = 1'b1;
  if (cyc != first) fail_check($sformatf("reset ended in cycle %0d, planned %0d", cyc, first));

  // Nothing written by the transaction reached the home
  check(mem_get(x) == x_mem, "home memory holds transactional data of the clean line");
  check(mem_get(d) == d_mem || mem_get(d) == d_prior, "home memory holds transactional data of the dirty line");
  tick(9);
  check(credits_home(), "credits after reset not all granted within 8 cycles");

  // The port hold is gone and a new transaction commits
  wait_core();
  $display("[%0d] first-cycle load accepted %0d cycles after reset", cyc, acc_cycle[tl] - first);
  check(aborting ? abort_log[0].size() == (reset_at > event_at) : commit_log[0].size() == (reset_at > event_at),
        "event after the reset");
  apb_expect(`RBH_REG_STATUS, 32'h1, 0, "STATUS in the first transaction after reset");
  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, commit_log[0].size(), e);
  tick(2);
  apb_expect(regs + `RBH_REG_H_COMMITS, 32'h1, 0, "COMMIT_COUNT after reset and one commit");
  apb_expect(regs + `RBH_REG_H_ABORTS, 32'h0, 0, "ABORT_COUNT after reset");
  apb_expect(regs + `RBH_REG_H_CAUSE, 32'h0, 0, "ABORT_CAUSE after reset");
  for (int w = 0; w < 8; w++) t = load(0, ad(x, w));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_reset_event_window();
  int lat;
  for (int aborting = 0; aborting < 2; aborting++) begin
    event_latency(aborting, 1, lat);
    for (int offset = 1; offset <= lat + 3; offset++) reset_event_run(aborting, offset, lat);
  end
endtask

// CTRL write whose access cycle is near the TBEGIN acceptance
task automatic tm_en_run(bit enable, int offset);
  logic [37:0] x = ln(1120 + enable, 30 + offset);
  logic [31:0] all = (32'h1 << NH) - 1;
  longint access;
  longint e;
  bit expect_active;
  bit err;
  int tb;
  int t;
  $display("[%0d] TM_EN run: %s, TBEGIN at access offset %0d", cyc, enable ? "set" : "clear", offset);
  begin_test();
  fill_lines('{x});
  if (enable) apb_write(`RBH_REG_CTRL, all & ~32'h1, err);
  tick(2);

  // Place the TBEGIN against the access cycle of the write
  access = cyc + 10;
  expect_active = enable ? offset > 0 : offset <= 0;
  tb = command(0, `RBH_CMD_TBEGIN, 0, access + offset);
  if (NH > 1) void'(command(NH - 1, `RBH_CMD_TBEGIN, 0, access + offset));
  until_cycle(access - 2);
  apb_write(`RBH_REG_CTRL, enable ? all : all & ~32'h1, err);
  wait_accepted(tb);
  check(acc_cycle[tb] == access + offset, "TBEGIN not accepted as planned");
  tick(10);
  check(abort_log[0].size() == !expect_active, $sformatf("TBEGIN at access offset %0d: %0d aborts", offset,
                                                          abort_log[0].size()));
  if (abort_log[0].size() != 0) txn(0, `RBH_CMD_TACK);

  // A live transaction keeps running with TM_EN clear, nested TBEGIN included
  if (expect_active) begin
    if (enable) apb_write(`RBH_REG_CTRL, all & ~32'h1, err);
    txn(0, `RBH_CMD_TBEGIN);
    t = store(0, ad(x, 3), rnd64(), 8'hff, 1);
    wait_core();
    txn(0, `RBH_CMD_TCOMMIT);
    tick(4);
    check(commit_log[0].size() == 0 && abort_log[0].size() == 0, "nested TCOMMIT ended the transaction");
    txn(0, `RBH_CMD_TCOMMIT);
    wait_commit(0, 0, e);
  end

  // The other hart keeps its own enable
  if (NH > 1) begin
    check(abort_log[NH-1].size() == 0, "hart 1 aborted by the CTRL bit of hart 0");
    txn(NH - 1, `RBH_CMD_TCOMMIT);
    wait_commit(NH - 1, 0, e);
  end
  apb_write(`RBH_REG_CTRL, all, err);
  t = load(0, ad(x, 3));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_apb_tm_en_tbegin_cycle();
  for (int enable = 0; enable < 2; enable++)
    for (int offset = -3; offset <= 3; offset++) tm_en_run(enable, offset);
endtask

// STATUS and the event counters read in the cycles around an event
task automatic register_event_run(bit aborting, int offset, int lat);
  logic [37:0] x = ln(1130 + aborting, 40 + offset);
  logic [11:0] count_reg = `RBH_REG_HART_BASE + (aborting ? `RBH_REG_H_ABORTS : `RBH_REG_H_COMMITS);
  logic [31:0] status;
  logic [31:0] count;
  logic [31:0] status_exp;
  longint tcmd;
  longint event_at;
  bit err;
  int t;
  $display("[%0d] register-event run: %s, read at event offset %0d", cyc, aborting ? "abort" : "commit", offset);
  begin_test();
  fill_lines('{x});
  for (int round = 0; round < 2; round++) begin
    txn(0, `RBH_CMD_TBEGIN);
    t = store(0, ad(x, round), rnd64(), 8'hff, 1);
    wait_core();
    tick(4);

    // Place the access cycle of the read at the event plus offset
    tcmd = cyc + 10;
    event_at = tcmd + lat;
    if (aborting) expect_abort(0, `RBH_CAUSE_EXPLICIT, '0, 8'h19);
    t = command(0, aborting ? `RBH_CMD_TABORT : `RBH_CMD_TCOMMIT, 8'h19, tcmd);
    until_cycle(event_at + offset - 2);
    if (round == 0) apb_read(`RBH_REG_STATUS, status, err);
    else apb_read(count_reg, count, err);
    tick(8);
    if (aborting) check(abort_log[0].size() == round + 1 && abort_log[0][round].cycle == event_at,
                        "abort event not at its placed cycle");
    else check(commit_log[0].size() == round + 1 && commit_log[0][round] == event_at,
               "commit event not at its placed cycle");

    // STATUS shows the previous cycle, the counters change from the cycle after the event
    if (round == 0) begin
      if (aborting) status_exp = offset >= 0 ? 32'h10 : 32'h1;
      else status_exp = offset >= 1 ? 32'h0 : 32'h1;
      check(status == status_exp && !err, $sformatf("STATUS read at event offset %0d: %h, expected %h", offset, status,
                                                    status_exp));
    end else begin
      check(count == (offset >= 1 ? 2 : 1) && !err, $sformatf("count read at event offset %0d: %0d, expected %0d",
                                                               offset, count, offset >= 1 ? 2 : 1));
    end
    if (aborting) txn(0, `RBH_CMD_TACK);
    wait_quiet();
  end
  flush_check();
  end_checks();
endtask

task automatic test_apb_event_register_cycle();
  int lat;
  for (int aborting = 0; aborting < 2; aborting++) begin
    event_latency(aborting, 1, lat);
    for (int offset = -2; offset <= 2; offset++) register_event_run(aborting, offset, lat);
  end
endtask

// Unexpected messages while a transaction is live and a refill arrives
task automatic test_proto_err_in_txn();
  logic [37:0] x = ln(1140, 50);
  logic [37:0] y = ln(1141, 51);
  logic [37:0] m = ln(1142, 52);
  logic [31:0] data;
  longint arrive;
  longint e;
  bit err;
  int idle = -1;
  int busy;
  int tm;
  int t;
  errors_expected = 1'b1;
  begin_test();
  fill_lines('{x, y});

  // Open a transaction with a read set, a write set and a held miss
  txn(0, `RBH_CMD_TBEGIN);
  t = load(0, ad(y, 0), 8'hff, 1);
  t = store(0, ad(x, 4), rnd64(), 8'hff, 1);
  hold_reads = 1;
  tm = load(0, ad(m, 2), 8'hff, 1);
  wait_req(`RBH_REQ_READ_SHARED, m);
  for (int i = 15; i >= 0; i--) if (!mshr_ids[i].busy) idle = i;
  busy = req_log[req_log.size() - 1].txn;
  $display("[%0d] miss on ID %0d, unexpected beats to ID %0d", cyc, busy, idle);

  // Put unexpected beats and responses between the refill beats
  rsp_queue.push_back('{`RBH_RSPI_WB_ACK, 5'd17, cyc + 1});
  rsp_queue.push_back('{`RBH_RSPI_UPG_GRANT, 5'(idle), cyc + 1});
  release_reads();
  for (int n = 0; n < 200 && dat_queue.size() != 1; n++) tick();
  check(dat_queue.size() == 1, "refill beats not seen leaving the home");
  dat_queue.push_front('{5'(idle), 1'b1, `RBH_ST_E, {4{rnd64()}}, cyc + 1});
  dat_queue.push_front('{5'd20, 1'b0, `RBH_ST_E, {4{rnd64()}}, cyc + 1});
  wait_done(tm);
  tick(10);
  check(abort_log[0].size() == 0, "protocol errors aborted the transaction");
  apb_expect(`RBH_REG_ERR, 32'h3, 0, "ERR after unexpected beats and responses");
  check(credits_home(), "dropped messages did not return their credits");

  // The transaction still commits with its data
  t = store(0, ad(m, 5), rnd64(), 8'h0f, 1);
  wait_core();
  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, 0, e);
  apb_write(`RBH_REG_ERR, 32'h7, err);

  // Clear the bit in the cycles around a new unexpected beat
  for (int offset = -2; offset <= 8; offset++) begin
    arrive = cyc + 6;
    dat_queue.push_back('{5'(idle), 1'b0, `RBH_ST_S, {4{rnd64()}}, arrive});
    until_cycle(arrive + offset - 2);
    apb_write(`RBH_REG_ERR, 32'h1, err);
    tick(6);
    apb_read(`RBH_REG_ERR, data, err);
    $display("[%0d] ERR %h after a clear at arrival offset %0d", cyc, data, offset);
    if (offset < 0) check(data == 32'h1, $sformatf("clear at arrival offset %0d left ERR %h", offset, data));
    if (offset > 5) check(data == 32'h0, $sformatf("clear at arrival offset %0d left ERR %h", offset, data));
    apb_write(`RBH_REG_ERR, 32'h1, err);
    tick(4);
  end
  for (int w = 0; w < 8; w++) begin
    t = load(0, ad(x, w));
    t = load(0, ad(m, w));
  end
  wait_quiet();
  flush_check();
endtask

// Snoop of a line whose read is outstanding without data
localparam int PENDING_LOAD = 0;
localparam int PENDING_TX_LOAD = 1;
localparam int PENDING_STORE = 2;
localparam int PENDING_TX_STORE = 3;

task automatic pending_read_run(int kind, logic op);
  string names[4] = '{"load", "transactional load", "store", "transactional store"};
  logic [37:0] m = ln(1150 + kind, 60 + 2 * kind + op);
  logic [63:0] remote = rnd64();
  bit tx = kind == PENDING_TX_LOAD || kind == PENDING_TX_STORE;
  bit is_load = kind < PENDING_STORE;
  snoop_rec_t sr;
  longint e;
  int reqs;
  int ta;
  int t;
  $display("[%0d] pending-read run: %s, snoop %0d", cyc, names[kind], op);
  begin_test();
  hold_reads = 1;
  if (tx) txn(0, `RBH_CMD_TBEGIN);
  reqs = req_log.size();
  if (is_load) ta = load(0, ad(m, 2), 8'hff, tx);
  else ta = store(0, ad(m, 2), rnd64(), 8'h3c, tx);
  wait_req(is_load ? `RBH_REQ_READ_SHARED : `RBH_REQ_READ_UNIQUE, m);
  tick(2);

  // Answered as absent, with no abort
  snoop_now(op, m, sr);
  check_snoop(sr, `RBH_ST_I, 0, '0, "pending read");
  tick(8);
  check(abort_log[0].size() == 0, "snoop of a line with a read outstanding aborted the transaction");

  // Another cache writes the line, and the refill brings its data
  remote_write({m, 3'd2}, remote);
  if (is_load)
    for (int g = 0; g < 32; g++)
      if (ld_pend[0][g].busy && ld_pend[0][g].ticket == ta) ld_pend[0][g].data = remote;

  // A plain store performs on the refilled line, over the other cache's data
  if (!is_load && !tx) arch[{m, 3'd2}] = merge_bytes(remote, st_cur[0].data, 8'h3c);
  release_reads();
  wait_core();
  check(count_after(is_load ? `RBH_REQ_READ_SHARED : `RBH_REQ_READ_UNIQUE, m, reqs) == 1,
        "read sent again after the snoop");
  if (tx) begin
    txn(0, `RBH_CMD_TCOMMIT);
    wait_commit(0, 0, e);
  end
  for (int w = 0; w < 8; w++) t = load(0, ad(m, w));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_snoop_pending_read();
  for (int kind = PENDING_LOAD; kind <= PENDING_TX_STORE; kind++)
    for (int op = 0; op < 2; op++) pending_read_run(kind, op);
endtask

// A line leaves through the write-back buffer while it is accessed again
localparam int AGAIN_LOAD = 0;
localparam int AGAIN_STORE = 1;
localparam int AGAIN_TX_STORE = 2;

task automatic writeback_miss_run(bit dirty, int kind, int offset, inout logic [37:0] victim);
  string names[3] = '{"load", "store", "transactional store"};
  logic [37:0] lines[$];
  logic [37:0] z = ln(1169, 70 + dirty);
  logic [37:0] v;
  logic [2:0] wb_op = dirty ? `RBH_REQ_WB_RELEASE : `RBH_REQ_EVICT;
  longint at;
  longint e;
  longint wb_at;
  int ack_at;
  int tz;
  int t;
  if (offset >= 0)
    $display("[%0d] write-back-miss run: %s lines, %s of the victim %0d cycles after the new miss", cyc,
             dirty ? "dirty" : "clean", names[kind], offset);
  begin_test();
  for (int i = 0; i < 8; i++) lines.push_back(ln(1160 + i, 70 + dirty));
  fill_lines(lines, dirty);
  hold_wb_acks = 1;
  if (kind == AGAIN_TX_STORE) txn(0, `RBH_CMD_TBEGIN);

  // Miss on a ninth line and access the expected victim
  at = cyc + 4;
  tz = load(0, ad(z, 0), 8'hff, 0, 0, at);
  if (offset >= 0) begin
    if (kind == AGAIN_LOAD) t = load(0, ad(victim, 1), 8'hff, 0, 0, at + offset);
    else t = store(0, ad(victim, 1), rnd64(), 8'h5a, kind != AGAIN_STORE, 0, at + offset);
  end

  // Find the line that left
  v = '0;
  for (int n = 0; n < 2000 && v == '0; n++) begin
    tick();
    foreach (req_log[i])
      if (v == '0 && req_log[i].op == wb_op && req_log[i].line[6:0] == z[6:0]) begin
        v = req_log[i].line;
        wb_at = req_log[i].cycle;
      end
  end
  check(v != '0, "no line of the set left through the write-back buffer");
  if (offset < 0) begin
    victim = v;
    $display("[%0d] victim of set %0d is line %h", cyc, z[6:0], v);
  end
  tick(30);
  ack_at = cyc;
  release_wb_acks();
  wait_core();

  // A read of the line may only follow the acknowledgment
  foreach (req_log[i])
    if (req_log[i].line == v && req_log[i].op <= `RBH_REQ_UPGRADE && req_log[i].cycle > wb_at)
      check(req_log[i].cycle > ack_at, $sformatf("read of line %h at %0d before its write-back was acknowledged",
                                                 v, req_log[i].cycle));
  if (kind == AGAIN_TX_STORE) begin
    txn(0, `RBH_CMD_TCOMMIT);
    wait_commit(0, 0, e);
  end
  for (int w = 0; w < 8; w++) t = load(0, ad(victim, w));
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_miss_after_writeback();
  logic [37:0] victim;
  for (int dirty = 0; dirty < 2; dirty++) begin
    writeback_miss_run(dirty, AGAIN_LOAD, -1, victim);
    for (int kind = AGAIN_LOAD; kind <= AGAIN_TX_STORE; kind++)
      for (int offset = 0; offset <= 12; offset++) writeback_miss_run(dirty, kind, offset, victim);
  end
endtask

// SEED0 write whose access cycle is near the TBEGIN acceptance
task automatic seed_tbegin_run(int offset);
  logic [37:0] x = ln(1190, 95 + offset);
  logic [31:0] old0 = 32'h9e3779b9;
  logic [31:0] new0 = 32'h0badf00d;
  logic [31:0] seed1 = 32'h7f4a7c15;
  logic [31:0] want0 = offset > 0 ? new0 : old0;
  logic [31:0] skip0 = offset > 0 ? old0 : new0;
  logic [37:0] member = sig_alias(x, want0, seed1, skip0, seed1);
  logic [37:0] stranger = sig_alias(x, skip0, seed1, want0, seed1);
  snoop_rec_t sr;
  longint access;
  longint e;
  bit err;
  int tb;
  int t;
  $display("[%0d] seed-TBEGIN run: TBEGIN at access offset %0d, member %h, non-member %h", cyc, offset, member,
           stranger);
  begin_test();
  check(member != 0 && stranger != 0, "no alias line found for the seeds");

  // Place the TBEGIN against the access cycle of the write
  access = cyc + 10;
  tb = command(0, `RBH_CMD_TBEGIN, 0, access + offset);
  until_cycle(access - 2);
  apb_write(`RBH_REG_SEED0, new0, err);
  wait_accepted(tb);
  check(acc_cycle[tb] == access + offset, "TBEGIN not accepted as planned");

  // Overflow one read-set line into the signature
  t = load(0, ad(x, 0), 8'hff, 1);
  for (int i = 1; i < 8; i++) t = store(0, ad(ln(1190 + i, x[6:0]), 0), rnd64(), 8'hff, 1);
  wait_core();
  t = load(0, ad(ln(1198, x[6:0]), 0), 8'hff, 1);
  wait_core();
  wait_quiet();
  check(count_req(`RBH_REQ_EVICT, x) == 0, "read-set line left through Evict");

  // The signature hashes with the seeds read at TBEGIN
  snoop_now(`RBH_SNP_SHARED, member, sr);
  check_snoop(sr, `RBH_ST_S, 0, '0, "member under the seeds of TBEGIN");
  snoop_now(`RBH_SNP_SHARED, stranger, sr);
  check_snoop(sr, `RBH_ST_I, 0, '0, "member under the other seeds only");
  tick(8);
  check(abort_log[0].size() == 0, "SnpShared aborted the transaction");
  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, 0, e);
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_apb_seed_tbegin_cycle();
  for (int offset = -2; offset <= 2; offset++) seed_tbegin_run(offset);
endtask

// Per-hart counters and cause read back to back while transactions end
bit counter_traffic_done = 1'b0;

function automatic logic [31:0] events_before(bit aborts, longint access);
  logic [31:0] n = 0;
  if (aborts) foreach (abort_log[0][i]) n += abort_log[0][i].cycle < access;
  else foreach (commit_log[0][i]) n += commit_log[0][i] < access;
  return n;
endfunction

function automatic logic [31:0] cause_before(longint access);
  logic [31:0] v = 0;
  foreach (abort_log[0][i]) if (abort_log[0][i].cycle < access) v = {16'h0, abort_log[0][i].code, 5'h0, abort_log[0][i].cause};
  return v;
endfunction

task automatic test_apb_counters_under_traffic();
  logic [11:0] base = `RBH_REG_HART_BASE;
  logic [11:0] offsets[3] = '{`RBH_REG_H_COMMITS, `RBH_REG_H_ABORTS, `RBH_REG_H_CAUSE};
  logic [37:0] pool[$];
  logic [31:0] data;
  logic [31:0] want;
  longint access;
  bit err;
  int reads = 0;
  begin_test();
  for (int i = 0; i < 8; i++) pool.push_back(ln(1200 + i, 100 + i));
  fill_lines(pool);
  counter_traffic_done = 0;

  // Commits, explicit aborts and conflict aborts, back to back
  fork
    begin
      abort_rec_t r;
      longint e;
      int t;
      for (int k = 0; k < 30; k++) begin
        logic [37:0] w = pool[(k + 3) % 8];
        int commits = commit_log[0].size();
        int aborts = abort_log[0].size();
        txn(0, `RBH_CMD_TBEGIN);
        t = load(0, ad(pool[k % 8], k % 8), 8'hff, 1);
        t = store(0, ad(w, k % 8), rnd64(), 8'hff, 1);
        wait_core();
        case (k % 3)
          0: begin
            txn(0, `RBH_CMD_TCOMMIT);
            wait_commit(0, commits, e);
          end
          1: begin
            expect_abort(0, `RBH_CAUSE_EXPLICIT, '0, 8'(k));
            t = command(0, `RBH_CMD_TABORT, 8'(k));
            wait_abort(0, aborts, r);
            txn(0, `RBH_CMD_TACK);
          end
          default: begin
            expect_abort(0, `RBH_CAUSE_CONFLICT, w);
            void'(snoop_send(`RBH_SNP_INVALIDATE, w));
            wait_abort(0, aborts, r);
            txn(0, `RBH_CMD_TACK);
          end
        endcase
      end
      counter_traffic_done = 1;
    end
  join_none

  // Read the registers while the events happen
  while (!counter_traffic_done) begin
    logic [11:0] offset = offsets[reads % 3];
    apb_read(base + offset, data, err);
    access = cyc - 1;
    if (offset == `RBH_REG_H_CAUSE) want = cause_before(access);
    else want = events_before(offset == `RBH_REG_H_ABORTS, access);
    check(data == want && !err, $sformatf("register 0x%03h read in cycle %0d: %h, expected %h", base + offset,
                                          access, data, want));
    reads++;
  end
  wait fork;
  $display("[%0d] %0d register reads over %0d commits and %0d aborts", cyc, reads, commit_log[0].size(),
           abort_log[0].size());
  wait_quiet();
  flush_check();
  end_checks();
endtask

`ifdef RBH_DIR_SMT2
// Two-hart: the other hart touches a write-set line while the transaction commits or aborts
task automatic window_access_run(bit aborting, bit is_load, int offset, int lat);
  logic [37:0] x = ln(1180 + 2 * aborting + is_load, 80 + offset);
  logic [40:0] dw = {x, 3'd1};
  logic [63:0] data = rnd64();
  abort_rec_t r;
  longint tcmd;
  longint event_at;
  longint e;
  bit committed;
  int ta;
  int t;
  $display("[%0d] window run: hart 1 %s at event offset %0d of a %s", cyc, is_load ? "load" : "store", offset,
           aborting ? "TABORT" : "TCOMMIT");
  begin_test();
  fill_lines('{x});
  txn(0, `RBH_CMD_TBEGIN);
  t = store(0, ad(x, 1), rnd64(), 8'hff, 1);
  t = store(0, ad(x, 6), rnd64(), 8'hff, 1);
  wait_core();
  tick(4);

  // Either event may follow, the access of hart 1 wins while the transaction is live
  tcmd = cyc + 10;
  event_at = tcmd + lat;
  abort_any_ok[0] = 1;
  t = command(0, aborting ? `RBH_CMD_TABORT : `RBH_CMD_TCOMMIT, 8'h2a, tcmd);
  if (is_load) ta = load(1, ad(x, 1), 8'hff, 0, 0, event_at + offset);
  else ta = store(1, ad(x, 1), data, 8'h0f, 0, 0, event_at + offset);
  for (int n = 0; n < 200 && commit_log[0].size() + abort_log[0].size() == 0; n++) tick();
  check(commit_log[0].size() + abort_log[0].size() == 1, "no event for hart 0");
  committed = commit_log[0].size() == 1;
  e = committed ? commit_log[0][0] : abort_log[0][0].cycle;

  // An access accepted before the commit event is ordered after the commit
  if (committed && !is_load && rsp_cycle.exists(ta))
    check(rsp_cycle[ta] >= e - 1, "hart 1 store performed before the commit point");
  if (committed && acc_cycle.exists(ta) && acc_cycle[ta] < e) begin
    if (is_load) begin
      check(!rsp_cycle.exists(ta), "hart 1 load answered before the commit event");
      for (int g = 0; g < 32; g++)
        if (ld_pend[1][g].busy && ld_pend[1][g].ticket == ta) ld_pend[1][g].data = arch_get(dw);
    end else arch[dw] = merge_bytes(arch_get(dw), data, 8'h0f);
  end
  wait_done(ta);
  tick(8);
  check(commit_log[0].size() + abort_log[0].size() == 1, "second event for hart 0");
  if (!committed) begin
    r = abort_log[0][0];
    check((r.cause == `RBH_CAUSE_CONFLICT && r.line == x) || (aborting && r.cause == `RBH_CAUSE_EXPLICIT),
          $sformatf("hart 0 abort cause %0d line %h", r.cause, r.line));
    txn(0, `RBH_CMD_TACK);
  end else check(!aborting, "TABORT ended in a commit");
  $display("[%0d] hart 1 access accepted at event offset %0d, hart 0 %s", cyc, acc_cycle[ta] - e,
           committed ? "committed" : "aborted");
  abort_any_ok[0] = 0;

  // Both harts read the line back
  for (int h = 0; h < NH; h++) begin
    t = load(h, ad(x, 1));
    t = load(h, ad(x, 6));
  end
  wait_quiet();
  flush_check();
  end_checks();
endtask

task automatic test_smt2_access_commit_window();
  int lat;
  for (int aborting = 0; aborting < 2; aborting++) begin
    event_latency(aborting, 1, lat);
    for (int is_load = 0; is_load < 2; is_load++)
      for (int offset = -7; offset <= 1; offset++) window_access_run(aborting, is_load, offset, lat);
  end
endtask
`endif

`DIR_TEST(irq_commit_cycle)
`DIR_TEST(reset_event_window)
`DIR_TEST(apb_tm_en_tbegin_cycle)
`DIR_TEST(apb_event_register_cycle)
`DIR_TEST(proto_err_in_txn)
`DIR_TEST(snoop_pending_read)
`DIR_TEST(miss_after_writeback)
`DIR_TEST(apb_seed_tbegin_cycle)
`DIR_TEST(apb_counters_under_traffic)
`ifdef RBH_DIR_SMT2
`DIR_TEST(smt2_access_commit_window)
`else
initial begin
  wait (started);
  if (test_name == "smt2_access_commit_window") begin
    known = 1'b1;
    fail_check("test smt2_access_commit_window needs the two-hart build");
    finish_run();
  end
end
`endif
