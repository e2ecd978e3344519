// Reset, abort causes and APB

function automatic void core_withdraw();
  for (int h = 0; h < NH; h++) begin
    ld_queue[h].delete();
    st_queue[h].delete();
    cmd_queue[h].delete();
    ld_on[h] = 0;
    st_on[h] = 0;
    cmd_on[h] = 0;
  end
endfunction

// Reset asserted in the middle of traffic
task automatic test_reset_mid_traffic();
  int lengths[2] = '{1, 5};
  logic [37:0] pool[$];
  longint e;
  int t;
  begin_test();
  for (int i = 0; i < 16; i++) pool.push_back(ln(400 + i, i * 3));
  fill_lines(pool, 1);
  foreach (lengths[k]) begin
    int reqs;

    // Traffic with misses, hits, a transaction and snoops in flight. The snoops may meet lines that the
    // random transactional accesses have read, so a conflict abort is allowed until the reset.
    hold_wb_acks = 1;
    abort_any_ok[0] = 1;
    txn(0, `RBH_CMD_TBEGIN);
    for (int i = 0; i < 40; i++) begin
      logic [37:0] line = (i % 3 == 0) ? ln(420 + i + 50 * k, i) : pool[$urandom_range(15, 0)];
      if (i % 2) t = load(0, ad(line, i % 8), rnd_be(), i < 20);
      else t = store(0, ad(line, i % 8), rnd64(), rnd_be(), i < 20);
    end
    void'(snoop_send(`RBH_SNP_SHARED, pool[1], cyc + 6));
    void'(snoop_send(`RBH_SNP_INVALIDATE, pool[2], cyc + 9));
    tick(12 + 7 * k);
    $display("[%0d] reset for %0d cycles in mid-traffic", cyc, lengths[k]);
    core_withdraw();
    hold_wb_acks = 0;
    do_reset(lengths[k]);
    abort_any_ok[0] = 0;

    // The cache is empty
    reqs = req_log.size();
    foreach (pool[i]) t = load(0, ad(pool[i], 0));
    wait_quiet();
    foreach (pool[i]) begin
      int n = 0;
      for (int j = reqs; j < req_log.size(); j++)
        if (req_log[j].line == pool[i] && req_log[j].op <= `RBH_REQ_READ_UNIQUE) n++;
      check(n == 1, $sformatf("line %h hit after reset", pool[i]));
    end

    // The cache works
    txn(0, `RBH_CMD_TBEGIN);
    t = store(0, ad(pool[0], 2), rnd64(), 8'hff, 1);
    t = store(0, ad(pool[5], 2), rnd64(), 8'h0f, 1);
    wait_core();
    txn(0, `RBH_CMD_TCOMMIT);
    wait_commit(0, commit_log[0].size(), e);
    foreach (pool[i]) t = load(0, ad(pool[i], 2));
    wait_quiet();
  end
  flush_check();
  end_checks();
endtask

// Requests in the first cycle after reset
task automatic test_reset_first_cycle();
  logic [37:0] p = ln(440, 1);
  logic [37:0] q = ln(441, 2);
  longint first;
  longint e;
  int tl;
  int ts;
  int tc;
  int t;
  begin_test();
  first = cyc + 1 + 3;
  tl = load(0, ad(p, 0), 8'hff, 0, 0, first);
  ts = store(0, ad(q, 1), rnd64(), 8'hff, 0, 0, first);
  tc = command(0, `RBH_CMD_TBEGIN, 0, first);
  do_reset(3, 0);
  if (cyc != first) fail_check($sformatf("reset ended in cycle %0d, planned %0d", cyc, first));
  t = store(0, ad(q, 3), rnd64(), 8'hff, 1, 0, first + 1);
  wait_accepted(tc);
  wait_core();
  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, 0, e);
  $display("[%0d] first-cycle requests accepted in cycles %0d %0d %0d", cyc, acc_cycle[tl] - first,
           acc_cycle[ts] - first, acc_cycle[tc] - first);
  t = load(0, ad(q, 3));
  t = load(0, ad(q, 1));
  wait_quiet();
  flush_check();
  end_checks();
endtask

// Per-hart registers after an event
task automatic check_hart_regs(int h, logic [2:0] cause, logic [7:0] code, logic [37:0] line);
  logic [11:0] base = `RBH_REG_HART_BASE + `RBH_REG_HART_STRIDE * h;
  apb_expect(base + `RBH_REG_H_CAUSE, {16'h0, code, 5'h0, cause}, 0, "ABORT_CAUSE");
  apb_expect(base + `RBH_REG_H_ADDR_LO, {line[25:0], 6'h0}, 0, "ABORT_ADDR_LO");
  apb_expect(base + `RBH_REG_H_ADDR_HI, {20'h0, line[37:26]}, 0, "ABORT_ADDR_HI");
  apb_expect(base + `RBH_REG_H_ABORTS, abort_log[h].size(), 0, "ABORT_COUNT");
  apb_expect(base + `RBH_REG_H_COMMITS, commit_log[h].size(), 0, "COMMIT_COUNT");
endtask

task automatic wait_abort_checked(int h, int n, logic [2:0] cause, logic [7:0] code, logic [37:0] line,
                                  longint from);
  abort_rec_t r;
  wait_abort(h, n, r);
  check(r.cause == cause && r.code == code && r.line == line,
        $sformatf("abort cause %0d code %h line %h, expected %0d %h %h", r.cause, r.code, r.line, cause,
                  code, line));
  if (from >= 0) check(r.cycle - from <= 6, $sformatf("abort %0d cycles after its request", r.cycle - from));
  check_hart_regs(h, cause, code, line);
  txn(h, `RBH_CMD_TACK);
endtask

// Every abort cause with its event and registers
task automatic test_apb_abort_registers();
  logic [37:0] x = ln(31'h5a5a_1234, 77);
  logic [37:0] y = ln(31'h2bcd_0001, 78);
  logic [37:0] u = ln(31'h0123_4567, 79);
  logic [31:0] data;
  longint from;
  longint e;
  bit err;
  int t;
  int s;
  int n;
  begin_test();
  fill_lines('{x, y});

  // Explicit
  txn(0, `RBH_CMD_TBEGIN);
  n = abort_log[0].size();
  from = cyc + 2;
  t = command(0, `RBH_CMD_TABORT, 8'h77, from);
  wait_abort_checked(0, n, `RBH_CAUSE_EXPLICIT, 8'h77, '0, from);

  // Conflict with a high line address
  txn(0, `RBH_CMD_TBEGIN);
  t = load(0, ad(x, 0), 8'hff, 1);
  wait_core();
  expect_abort(0, `RBH_CAUSE_CONFLICT, x);
  n = abort_log[0].size();
  s = snoop_send(`RBH_SNP_INVALIDATE, x, cyc + 2);
  wait_snoop(s);
  wait_abort_checked(0, n, `RBH_CAUSE_CONFLICT, 8'h00, x, snoops[s].sent);

  // Flattened nesting and a commit
  txn(0, `RBH_CMD_TBEGIN);
  txn(0, `RBH_CMD_TBEGIN);
  t = store(0, ad(y, 0), rnd64(), 8'hff, 1);
  wait_core();
  txn(0, `RBH_CMD_TCOMMIT);
  tick(8);
  check(commit_log[0].size() == 0, "inner TCOMMIT committed");
  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, 0, e);
  tick(2);
  check_hart_regs(0, `RBH_CAUSE_CONFLICT, 8'h00, x);

  // Uncacheable access while active, then while idle
  txn(0, `RBH_CMD_TBEGIN);
  n = abort_log[0].size();
  from = cyc + 2;
  t = load(0, ad(u, 3), 8'hff, 1, 1, from);
  wait_abort_checked(0, n, `RBH_CAUSE_UNCACHE, 8'h00, u, -1);
  check(dropped.exists(t), "uncacheable transactional load answered");
  t = load(0, ad(u, 1), 8'h0f, 0, 1);
  wait_done(t);
  check(rsp_cycle[t] - acc_cycle[t] == 3, "uncacheable load error not 3 cycles after acceptance");
  t = store(0, ad(u, 1), rnd64(), 8'hff, 1, 1);
  wait_done(t);
  check(rsp_err[t] && rsp_cycle[t] - acc_cycle[t] == 3, "uncacheable store while idle");
  wait_quiet();

  // Interrupt while active, and no effect while idle
  irq[0] = 1'b1;
  tick(10);
  irq[0] = 1'b0;
  check(abort_log[0].size() == 3, "interrupt while idle raised an abort");
  txn(0, `RBH_CMD_TBEGIN);
  n = abort_log[0].size();
  from = cyc + 2;
  expect_abort(0, `RBH_CAUSE_INTERRUPT, '0);
  until_cycle(from);
  irq[0] = 1'b1;
  tick(4);
  irq[0] = 1'b0;
  wait_abort_checked(0, n, `RBH_CAUSE_INTERRUPT, 8'h00, '0, from);

  // Sixteenth TBEGIN
  for (int i = 0; i < 15; i++) txn(0, `RBH_CMD_TBEGIN);
  n = abort_log[0].size();
  from = cyc + 2;
  t = command(0, `RBH_CMD_TBEGIN, 0, from);
  wait_abort_checked(0, n, `RBH_CAUSE_NESTING, 8'h00, '0, from);

  // TM_EN clear
  apb_write(`RBH_REG_CTRL, 32'h0, err);
  n = abort_log[0].size();
  from = cyc + 2;
  t = command(0, `RBH_CMD_TBEGIN, 0, from);
  wait_abort_checked(0, n, `RBH_CAUSE_EXPLICIT, 8'h00, '0, from);
  apb_write(`RBH_REG_CTRL, (32'h1 << NH) - 1, err);

  // Interrupt and TABORT in one cycle: the lower encoding wins
  txn(0, `RBH_CMD_TBEGIN);
  n = abort_log[0].size();
  from = cyc + 3;
  expect_abort(0, `RBH_CAUSE_INTERRUPT, '0);
  t = command(0, `RBH_CMD_TABORT, 8'h99, from);
  until_cycle(from);
  irq[0] = 1'b1;
  tick(3);
  irq[0] = 1'b0;
  check(acc_cycle[t] == from, "TABORT not accepted in the planned cycle");
  wait_abort_checked(0, n, `RBH_CAUSE_INTERRUPT, 8'h00, '0, from);

  apb_read(`RBH_REG_STATUS, data, err);
  check(data == 0, $sformatf("STATUS %h after TACK", data));
  flush_check();
  end_checks();
endtask

// Register map, reset values and PSLVERR
task automatic test_apb_register_map();
  logic [11:0] bad[$] = '{12'h018, 12'h01c, 12'h03c, 12'h054, 12'h058, 12'h05c, 12'h074, 12'h078, 12'h07c,
                          12'h080, 12'h100, 12'hffc};
  logic [11:0] ro[$] = '{`RBH_REG_ID, `RBH_REG_STATUS};
  logic [31:0] ctrl_reset = (32'h1 << NH) - 1;
  logic [31:0] data;
  logic [31:0] seed_value;
  bit err;
  int t;
  begin_test();
  if (NH == 1) for (int a = 12'h060; a <= 12'h070; a += 4) bad.push_back(a[11:0]);
  for (int h = 0; h < NH; h++)
    for (int r = 0; r < 5; r++) ro.push_back(`RBH_REG_HART_BASE + `RBH_REG_HART_STRIDE * h + 4 * r);

  // Reset values
  apb_expect(`RBH_REG_ID, 32'h52424810 | NH, 0, "ID");
  apb_expect(`RBH_REG_CTRL, ctrl_reset, 0, "CTRL");
  apb_expect(`RBH_REG_STATUS, 0, 0, "STATUS");
  apb_expect(`RBH_REG_ERR, 0, 0, "ERR");
  apb_expect(`RBH_REG_SEED0, 32'h9e3779b9, 0, "SEED0");
  apb_expect(`RBH_REG_SEED1, 32'h7f4a7c15, 0, "SEED1");
  for (int h = 0; h < NH; h++) check_hart_regs(h, 0, 0, '0);

  // Read-write fields
  apb_write(`RBH_REG_CTRL, 32'hffff_ffff, err);
  check(!err, "CTRL write failed");
  apb_expect(`RBH_REG_CTRL, ctrl_reset | 32'h100, 0, "CTRL all ones");
  check(m_irq == 0, "m_irq high with ERR clear");
  apb_write(`RBH_REG_CTRL, 32'h0, err);
  apb_expect(`RBH_REG_CTRL, 0, 0, "CTRL zero");
  apb_write(`RBH_REG_CTRL, ctrl_reset, err);
  seed_value = $urandom();
  apb_write(`RBH_REG_SEED0, seed_value, err);
  apb_expect(`RBH_REG_SEED0, seed_value, 0, "SEED0 written");
  apb_write(`RBH_REG_SEED1, ~seed_value, err);
  apb_expect(`RBH_REG_SEED1, ~seed_value, 0, "SEED1 written");
  apb_write(`RBH_REG_ERR, 32'h0, err);
  check(!err, "ERR write of zero failed");

  // Offsets outside the map
  foreach (bad[i]) begin
    apb_expect(bad[i], 0, 1, "unmapped");
    apb_write(bad[i], 32'hffff_ffff, err);
    check(err, $sformatf("write to unmapped 0x%03h accepted", bad[i]));
  end

  // Read-only registers refuse writes
  foreach (ro[i]) begin
    logic [31:0] prior;
    apb_read(ro[i], prior, err);
    apb_write(ro[i], ~prior, err);
    check(err, $sformatf("write to read-only 0x%03h accepted", ro[i]));
    apb_expect(ro[i], prior, 0, "read-only after write");
  end

  // Misaligned addresses
  apb_expect(`RBH_REG_CTRL + 1, 0, 1, "misaligned CTRL");
  apb_write(`RBH_REG_CTRL + 2, 32'h0, err);
  check(err, "misaligned write accepted");
  apb_expect(`RBH_REG_CTRL, ctrl_reset, 0, "CTRL after misaligned write");

  // STATUS follows the transaction state
  txn(0, `RBH_CMD_TBEGIN);
  apb_expect(`RBH_REG_STATUS, 32'h1, 0, "STATUS active");
  t = command(0, `RBH_CMD_TABORT, 8'h12);
  tick(8);
  apb_expect(`RBH_REG_STATUS, 32'h10, 0, "STATUS aborted");
  txn(0, `RBH_CMD_TACK);
  apb_expect(`RBH_REG_STATUS, 32'h0, 0, "STATUS idle");
  end_checks();
endtask

// Protocol errors set ERR bits
task automatic test_apb_err_irq();
  logic [37:0] x = ln(460, 3);
  logic [31:0] data;
  bit err;
  int t;
  int s;
  errors_expected = 1'b1;
  lim_rsp = 0;
  begin_test();

  // Snoop to a line whose CompAck is blocked by RSP credits
  t = load(0, ad(x, 0));
  wait_req(`RBH_REQ_READ_SHARED, x);
  while (!line_in_grant_window(x) || dat_queue.size() != 0) tick();
  tick(6);
  credit_grant_check = 0;
  s = snoop_send(`RBH_SNP_SHARED, x, cyc + 2, 1);
  tick(8);
  apb_expect(`RBH_REG_ERR, 32'h4, 0, "ERR after snoop awaiting CompAck");
  check(have_snp == SNP_SLOTS, "dropped snoop did not return its credit");
  check(!snoops[s].responded, "dropped snoop was answered");
  snoop_by_id[snoops[s].id] = -1;
  snoops[s].done = 1'b1;
  credit_grant_check = 1;
  lim_rsp = 8;
  wait_quiet();

  // Interrupt output follows IRQ_EN and ERR
  check(m_irq == 0, "m_irq high with IRQ_EN clear");
  apb_write(`RBH_REG_CTRL, ((32'h1 << NH) - 1) | 32'h100, err);
  check(m_irq == 1, "m_irq low in the cycle after IRQ_EN was set with ERR not zero");
  tick();
  check(m_irq == 1, "m_irq low with IRQ_EN set and ERR not zero");
  apb_write(`RBH_REG_ERR, 32'h4, err);
  check(m_irq == 0, "m_irq high in the cycle after ERR was cleared");
  tick();
  check(m_irq == 0, "m_irq high after ERR was cleared");

  // Refill beat for an idle MSHR and for a wbuf ID
  dat_queue.push_back('{5'd3, 1'b0, `RBH_ST_E, {4{rnd64()}}, cyc + 1});
  tick(8);
  apb_expect(`RBH_REG_ERR, 32'h1, 0, "ERR after DAT-in for an idle MSHR");
  check(have_dat == DAT_SLOTS, "dropped beat did not return its credit");
  apb_write(`RBH_REG_ERR, 32'h1, err);
  dat_queue.push_back('{5'd18, 1'b0, `RBH_ST_E, {4{rnd64()}}, cyc + 1});
  tick(8);
  apb_expect(`RBH_REG_ERR, 32'h1, 0, "ERR after DAT-in for a wbuf ID");
  apb_write(`RBH_REG_ERR, 32'h1, err);

  // Responses nobody waits for
  rsp_queue.push_back('{`RBH_RSPI_WB_ACK, 5'd17, cyc + 1});
  tick(8);
  apb_expect(`RBH_REG_ERR, 32'h2, 0, "ERR after WriteBackAck for an idle entry");
  apb_write(`RBH_REG_ERR, 32'h2, err);
  rsp_queue.push_back('{`RBH_RSPI_UPG_GRANT, 5'd5, cyc + 1});
  tick(8);
  apb_expect(`RBH_REG_ERR, 32'h2, 0, "ERR after UpgradeGrant for an idle MSHR");
  rsp_queue.push_back('{`RBH_RSPI_EVICT_ACK, 5'd25, cyc + 1});
  tick(8);
  apb_expect(`RBH_REG_ERR, 32'h2, 0, "ERR after EvictAck for ID 25");
  check(have_rsp == RSP_SLOTS, "dropped responses did not return their credits");

  // Clear by writing ones
  apb_write(`RBH_REG_ERR, 32'h7, err);
  apb_expect(`RBH_REG_ERR, 32'h0, 0, "ERR after clear");
  check(m_irq == 0, "m_irq high with ERR clear");
  t = load(0, ad(x, 1));
  wait_quiet();
  flush_check();
endtask
