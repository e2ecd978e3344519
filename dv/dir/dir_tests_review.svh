// Unexpected messages during a transfer

// WriteBackAck that arrives before the WriteBack data has left
task automatic test_wb_ack_before_data();
  logic [37:0] x = ln(1500, 21);
  longint e;
  bit err;
  int id;
  int t;
  errors_expected = 1'b1;
  starve_dat = 1;
  begin_test();
  fill_lines('{x}, 1);

  // Push a clean copy that cannot send its data
  $display("[%0d] clean copy of line %h with no DAT-out credit", cyc, x);
  txn(0, `RBH_CMD_TBEGIN);
  t = store(0, ad(x, 3), rnd64(), 8'hff, 1);
  wait_core();
  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, 0, e);
  wait_req(`RBH_REQ_WB_KEEP, x);
  foreach (req_log[i]) if (req_log[i].op == `RBH_REQ_WB_KEEP && req_log[i].line == x) id = req_log[i].txn;
  tick(4);
  check(find_wb(`RBH_REQ_WB_KEEP, x) < 0, "WriteBack data left without a DAT-out credit");

  // Acknowledge the entry while it still has both beats to send
  $display("[%0d] WriteBackAck for ID %0d before its data", cyc, id);
  rsp_queue.push_back('{`RBH_RSPI_WB_ACK, 5'(id), cyc + 1});
  tick(8);
  apb_expect(`RBH_REG_ERR, 32'h2, 0, "ERR after a WriteBackAck for an entry still sending");
  check(have_rsp == RSP_SLOTS, "early WriteBackAck did not return its credit");
  apb_write(`RBH_REG_ERR, 32'h7, err);

  // Let the data go and the home answer as usual
  $display("[%0d] DAT-out credits released", cyc);
  starve_dat = 0;
  wait_wb(`RBH_REQ_WB_KEEP, x, 200);
  wait_quiet();
  tick(8);
  apb_expect(`RBH_REG_ERR, 32'h0, 0, "ERR after the home acknowledged the complete WriteBack");
  for (int d = 0; d < 8; d++) t = load(0, ad(x, d));
  wait_quiet();
  flush_check();
endtask

// Store to a shared line whose Upgrade the home holds until the test answers
task automatic hold_upgrade_store(input logic [37:0] x, input int dw, output int id, output int t);
  grant_shared[x] = 1;
  fill_lines('{x});

  // Hold the Upgrade of a plain store to the shared line
  $display("[%0d] store to shared line %h waits for its Upgrade", cyc, x);
  hold_upgrades = 1;
  t = store(0, ad(x, dw), rnd64(), 8'hff);
  wait_req(`RBH_REQ_UPGRADE, x);
  id = -1;
  foreach (req_log[i]) if (req_log[i].op == `RBH_REQ_UPGRADE && req_log[i].line == x) id = req_log[i].txn;

  // Mark the line owned in the home model
  mshr_ids[id].stage = 1;
  dir[x] = DIR_OWNER;
  grant_shared.delete(x);
endtask

// Refill beat that arrives the cycle after an UpgradeGrant
task automatic test_upgrade_grant_then_data();
  logic [37:0] x = ln(1510, 22);
  longint at;
  bit err;
  int id;
  int t;
  errors_expected = 1'b1;
  begin_test();
  hold_upgrade_store(x, 1, id, t);

  // Answer with a grant and then a stray beat of junk
  at = cyc + 3;
  $display("[%0d] UpgradeGrant for ID %0d in cycle %0d, beat 0 in cycle %0d", cyc, id, at, at + 1);
  rsp_queue.push_back('{`RBH_RSPI_UPG_GRANT, 5'(id), at});
  dat_queue.push_back('{5'(id), 1'b0, `RBH_ST_E, {4{64'hdead_beef_0bad_f00d}}, at + 1});
  wait_done(t);
  tick(10);
  apb_expect(`RBH_REG_ERR, 32'h1, 0, "ERR after a refill beat that followed the UpgradeGrant");
  check(have_dat == DAT_SLOTS, "stray beat did not return its credit");
  apb_write(`RBH_REG_ERR, 32'h7, err);

  // Read the whole line back
  for (int d = 0; d < 8; d++) t = load(0, ad(x, d));
  wait_quiet();
  flush_check();
endtask

// Second UpgradeGrant the cycle after the first
task automatic test_upgrade_grant_twice();
  logic [37:0] x = ln(1520, 23);
  longint at;
  bit err;
  int id;
  int t;
  errors_expected = 1'b1;
  begin_test();
  hold_upgrade_store(x, 2, id, t);

  // Answer with two grants in back-to-back cycles
  at = cyc + 3;
  $display("[%0d] UpgradeGrant for ID %0d in cycles %0d and %0d", cyc, id, at, at + 1);
  rsp_queue.push_back('{`RBH_RSPI_UPG_GRANT, 5'(id), at});
  rsp_queue.push_back('{`RBH_RSPI_UPG_GRANT, 5'(id), at + 1});
  wait_done(t);
  tick(10);
  apb_expect(`RBH_REG_ERR, 32'h2, 0, "ERR after a second UpgradeGrant for one Upgrade");
  check(have_rsp == RSP_SLOTS, "second UpgradeGrant did not return its credit");
  apb_write(`RBH_REG_ERR, 32'h7, err);

  // Read the whole line back
  for (int d = 0; d < 8; d++) t = load(0, ad(x, d));
  wait_quiet();
  flush_check();
endtask

// Refill beat that arrives in the same cycle as the UpgradeGrant
task automatic test_upgrade_grant_with_data();
  logic [37:0] x = ln(1530, 24);
  longint at;
  bit together = 1'b0;
  bit err;
  int id;
  int t;
  errors_expected = 1'b1;
  begin_test();
  hold_upgrade_store(x, 3, id, t);

  // Send the grant and a beat of junk in one cycle
  at = cyc + 3;
  $display("[%0d] UpgradeGrant and beat 0 for ID %0d in cycle %0d", cyc, id, at);
  rsp_queue.push_back('{`RBH_RSPI_UPG_GRANT, 5'(id), at});
  dat_queue.push_back('{5'(id), 1'b0, `RBH_ST_E, {4{64'hdead_beef_0bad_f00d}}, at});
  while (cyc <= at + 1) begin
    tick();
    if (s_rsp_valid && s_dat_valid && s_rsp_txn == 5'(id) && s_dat_txn == 5'(id)) together = 1'b1;
  end
  check(together, "grant and beat did not reach the port in one cycle");

  // The grant is kept and the beat is refused
  wait_done(t);
  tick(10);
  apb_expect(`RBH_REG_ERR, 32'h1, 0, "ERR after a refill beat beside the UpgradeGrant");
  check(have_dat == DAT_SLOTS, "refused beat did not return its credit");
  check(have_rsp == RSP_SLOTS, "UpgradeGrant credit not returned");
  apb_write(`RBH_REG_ERR, 32'h7, err);

  // Read the whole line back
  for (int d = 0; d < 8; d++) t = load(0, ad(x, d));
  wait_quiet();
  flush_check();
endtask
