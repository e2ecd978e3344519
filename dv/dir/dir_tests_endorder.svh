// Plain stores ahead of TBEGIN and evictions across a transaction end

// Store codes name the doubleword in bits 11:8 and the byte enables in bits 7:0
function automatic int code_dw(int code);
  return (code >> 8) & 7;
endfunction

function automatic logic [7:0] code_be(int code);
  return code[7:0];
endfunction

// End a transaction with plain stores before it on line X and check them
// The clean copy must hold every plain store, and after the abort the
// snoop, the loads and memory must hold them and none of the
// transactional bytes.
task automatic plain_stores_abort_check(int h, logic [37:0] x, int plain[$], int tbegin, int txs[$]);
  logic [511:0] clean;
  snoop_rec_t sr;
  abort_rec_t r;
  int aborts;
  int copy;
  int t;

  // Confirm the scripted order at the port
  wait_core();
  foreach (plain[i])
    check(acc_cycle[plain[i]] <= acc_cycle[tbegin],
          $sformatf("plain store %0d accepted in %0d, after TBEGIN in %0d", i, acc_cycle[plain[i]],
                    acc_cycle[tbegin]));
  foreach (txs[i])
    check(acc_cycle[txs[i]] > acc_cycle[tbegin],
          $sformatf("transactional store %0d accepted in %0d, not after TBEGIN in %0d", i, acc_cycle[txs[i]],
                    acc_cycle[tbegin]));
  clean = arch_line(x);

  // Wait for the clean copy of X
  for (int i = 0; i < 400 && find_wb(`RBH_REQ_WB_KEEP, x) < 0; i++) tick();
  copy = find_wb(`RBH_REQ_WB_KEEP, x);
  check(copy >= 0, $sformatf("hart %0d: no clean copy of line %h was written back", h, x));
  if (copy >= 0) begin
    check(wb_log[copy].data == clean, $sformatf("hart %0d: clean copy of line %h holds %h, expected %h", h, x,
                                                wb_log[copy].data, clean));
    for (int d = 0; d < 8; d++)
      if (wb_log[copy].data[64*d+:64] != clean[64*d+:64])
        $display("  clean copy dw %0d holds %h, expected %h", d, wb_log[copy].data[64*d+:64], clean[64*d+:64]);
  end

  // Abort and return to idle
  aborts = abort_log[h].size();
  t = command(h, `RBH_CMD_TABORT, 8'h2c);
  wait_abort(h, aborts, r);
  txn(h, `RBH_CMD_TACK);

  // Snoop X as another agent's read would
  snoop_now(`RBH_SNP_SHARED, x, sr);
  check(sr.state == `RBH_ST_I, $sformatf("hart %0d: SnpShared of line %h after the abort answered %0d", h, x,
                                         sr.state));
  if (sr.has_data)
    check(sr.data == clean, $sformatf("hart %0d: SnpShared of line %h after the abort returned %h, expected %h", h,
                                      x, sr.data, clean));
  wait_quiet();
  check(mem_get(x) == clean, $sformatf("hart %0d: memory of line %h after the abort holds %h, expected %h", h, x,
                                       mem_get(x), clean));

  // Read X back with plain loads
  for (int d = 0; d < 8; d++) t = load(h, ad(x, d));
  wait_quiet();
endtask

// Plain stores to missing line X, TBEGIN, then transactional stores to X
// The plain stores are presented on consecutive cycles, the first at the
// base cycle and the others `gap` cycles later. TBEGIN follows one cycle
// after the last, or with it when `tight` is set, and the transactional
// stores one cycle after TBEGIN, or two cycles when `tight` is clear.
task automatic plain_then_tx_run(int h, logic [37:0] x, int plain[$], int txs[$], int latency, int gap = 0,
                                 bit tight = 0, bit all_busy = 0, int pipe_busy = -1);
  logic [37:0] busy_lines[$];
  logic [37:0] hit_lines[$];
  int plain_tickets[$];
  int tx_tickets[$];
  longint base;
  longint at;
  int tbegin;
  string tbegin_when = tight ? "with the last" : "after the last";
  string mshrs = all_busy ? ", every MSHR busy" : "";
  string pipe = pipe_busy >= 0 ? $sformatf(", store pipe busy from %0d", pipe_busy) : "";
  int t;
  $display("[%0d] hart %0d line %h: %0d plain stores, gap %0d, TBEGIN %s, %0d transactional stores, latency %0d%s%s",
           cyc, h, x, plain.size(), gap, tbegin_when, txs.size(), latency, mshrs, pipe);
  read_lat = latency;
  begin_test();

  // Keep every MSHR busy with plain load misses to other sets
  if (all_busy) begin
    hold_reads = 1;
    for (int i = 0; i < 16; i++) busy_lines.push_back(ln(x[37:7] + 1 + i, (x[6:0] + 1 + i) % 128));
    foreach (busy_lines[i]) t = load(h, ad(busy_lines[i], 0));
    for (int i = 0; i < 200 && req_log.size() < 16; i++) tick();
    check(req_log.size() == 16, $sformatf("%0d reads sent to make every MSHR busy, expected 16", req_log.size()));
  end

  // Bring in lines for the stores that keep the store pipe busy
  if (pipe_busy >= 0) begin
    for (int i = 0; i < 16; i++) hit_lines.push_back(ln(x[37:7] + 1 + i, (x[6:0] + 40 + i) % 128));
    fill_lines(hit_lines, 0, h);
  end

  // Present the script
  base = cyc + 4;
  at = base;
  foreach (plain[i]) begin
    plain_tickets.push_back(store(h, ad(x, code_dw(plain[i])), rnd64(), code_be(plain[i]), 0, 0, at));
    at = at + (i == 0 ? 1 + gap : 1);
  end
  if (tight) at--;
  tbegin = command(h, `RBH_CMD_TBEGIN, 0, at);
  at = at + (tight ? 1 : 2);
  foreach (txs[i]) tx_tickets.push_back(store(h, ad(x, code_dw(txs[i])), rnd64(), code_be(txs[i]), 1, 0, at + i));

  // Keep the store pipe busy with partial stores to one bank from `pipe_busy` cycles after the base
  if (pipe_busy >= 0)
    for (int i = 0; i < 48; i++) t = store(h, ad(hit_lines[i % 16], 0), rnd64(), 8'h0f, 0, 0, base + pipe_busy + i);

  // Free the MSHRs once the script is in
  if (all_busy) begin
    until_cycle(at + txs.size() + 20);
    release_reads();
  end
  plain_stores_abort_check(h, x, plain_tickets, tbegin, tx_tickets);
  read_lat = 3;
endtask

task automatic test_plain_store_before_tbegin();
  for (int h = 0; h < NH; h++) plain_then_tx_run(h, ln(5000 + h, 20), '{'h2ff, 'h20f}, '{'h3ff, 'h294}, 40);
  flush_check();
  end_checks();
endtask

// Waiting plain stores on one doubleword, transactional stores on others
task automatic test_plain_store_before_tbegin_other_dw();
  for (int h = 0; h < NH; h++) begin
    plain_then_tx_run(h, ln(5010 + 8 * h, 21), '{'h1ff, 'h1f0}, '{'h4ff}, 40);
    plain_then_tx_run(h, ln(5011 + 8 * h, 21), '{'h1ff, 'h10f, 'h3ff}, '{'h30f, 'h6ff}, 40);
    plain_then_tx_run(h, ln(5012 + 8 * h, 21), '{'h0ff, 'h0ff, 'h0ff}, '{'h7ff}, 40);
    plain_then_tx_run(h, ln(5013 + 8 * h, 21), '{'h2ff, 'h20f, 'h5ff}, '{'h6ff, 'h53c}, 40);
    plain_then_tx_run(h, ln(5014 + 8 * h, 21), '{'h2ff, 'h20f}, '{'h3ff, 'h294}, 40, 0, 1);
  end
  flush_check();
  end_checks();
endtask

// Transactional store in the last parked-request slot, or plain stores held for a free MSHR
task automatic test_plain_store_before_tbegin_held();
  for (int h = 0; h < NH; h++) begin
    plain_then_tx_run(h, ln(5032 + 8 * h, 22), '{'h2ff, 'h20f, 'h0ff, 'h1ff}, '{'h3ff, 'h294}, 40);
    plain_then_tx_run(h, ln(5033 + 8 * h, 22), '{'h2ff, 'h20f}, '{'h3ff, 'h294}, 40, 0, 0, 1);
  end
  flush_check();
  end_checks();
endtask

// Plain store held because the MSHR of the line has no free slot
task automatic test_plain_store_before_tbegin_slot_full();
  for (int h = 0; h < NH; h++) begin
    plain_then_tx_run(h, ln(5030 + 8 * h, 22), '{'h2ff, 'h0ff, 'h1ff, 'h4ff, 'h5ff, 'h20f}, '{'h3ff, 'h294}, 40);
    plain_then_tx_run(h, ln(5031 + 8 * h, 22), '{'h2ff, 'h20f, 'h0ff, 'h1ff, 'h4ff, 'h5ff}, '{'h6ff}, 40);
  end
  flush_check();
  end_checks();
endtask

// The second plain store, TBEGIN and the transactional stores around the refill
task automatic test_plain_store_before_tbegin_refill();
  for (int h = 0; h < NH; h++)
    for (int gap = 0; gap <= 32; gap++)
      plain_then_tx_run(h, ln(5100 + 40 * h + gap, 23), '{'h2ff, 'h20f}, '{'h3ff, 'h294}, 20, gap);
  flush_check();
  end_checks();
endtask

// Woken stores that meet partial stores to one bank around the refill
task automatic test_plain_store_before_tbegin_busy_pipe();
  for (int h = 0; h < NH; h++)
    for (int start = 20; start <= 44; start += 4)
      plain_then_tx_run(h, ln(5300 + 40 * h + start, 27), '{'h2ff, 'h20f}, '{'h3ff, 'h294}, 40, 0, 0, 0, start);
  flush_check();
  end_checks();
endtask

// The same script once the first plain store has brought the line in
task automatic test_plain_store_before_tbegin_hit();
  for (int h = 0; h < NH; h++)
    for (int gap = 40; gap <= 56; gap += 2)
      plain_then_tx_run(h, ln(5200 + 40 * h + gap, 26), '{'h2ff, 'h20f}, '{'h3ff, 'h294}, 20, gap);
  flush_check();
  end_checks();
endtask

// Plain store of one hart in the skid register beside the other hart's store
// The other hart's store goes to another line so that the two harts never
// meet on X.
task automatic skid_plain_run(int h, logic [37:0] x, logic [37:0] y, bit tight);
  int plain_tickets[$];
  int tx_tickets[$];
  longint base;
  longint at;
  int tbegin;
  string tbegin_when = tight ? "in the same cycle" : "one cycle later";
  int t;
  $display("[%0d] hart %0d line %h: plain store beside the other hart's store, TBEGIN %s", cyc, h, x, tbegin_when);
  read_lat = 40;
  begin_test();
  base = cyc + 4;
  plain_tickets.push_back(store(h, ad(x, 2), rnd64(), 8'hff, 0, 0, base));
  plain_tickets.push_back(store(h, ad(x, 2), rnd64(), 8'h0f, 0, 0, base + 1));
  t = store(1 - h, ad(y, 2), rnd64(), 8'hff, 0, 0, base + 1);
  at = tight ? base + 1 : base + 2;
  tbegin = command(h, `RBH_CMD_TBEGIN, 0, at);
  tx_tickets.push_back(store(h, ad(x, 3), rnd64(), 8'hff, 1, 0, at + 1));
  tx_tickets.push_back(store(h, ad(x, 2), rnd64(), 8'h94, 1, 0, at + 2));
  plain_stores_abort_check(h, x, plain_tickets, tbegin, tx_tickets);
  read_lat = 3;
endtask

task automatic test_smt2_plain_store_before_tbegin_skid();
  for (int h = 0; h < NH; h++) begin
    skid_plain_run(h, ln(5200 + 4 * h, 24), ln(5201 + 4 * h, 25), 0);
    skid_plain_run(h, ln(5202 + 4 * h, 24), ln(5203 + 4 * h, 25), 1);
  end
  flush_check();
  end_checks();
endtask

// Line other than X whose two signature bits are those of X at the reset seeds
// The hashes are linear, so X plus any nonzero sum of address bits whose
// rows cancel in both hashes gives such a line.
function automatic logic [37:0] signature_twin(logic [37:0] x);
  logic [23:0] basis[24];
  logic [37:0] basis_bits[24];
  bit          used[24];
  foreach (used[b]) used[b] = 1'b0;
  for (int i = 0; i < `RBH_LINE_W; i++) begin
    logic [37:0] bits = 38'd1 << i;
    logic [23:0] v = {sig_hash(1, 32'h7f4a7c15, bits), sig_hash(0, 32'h9e3779b9, bits)};
    for (int b = 23; b >= 0 && v != 0; b--) begin
      if (!v[b]) continue;
      if (!used[b]) begin
        basis[b] = v;
        basis_bits[b] = bits;
        used[b] = 1'b1;
        break;
      end
      v = v ^ basis[b];
      bits = bits ^ basis_bits[b];
    end
    if (v == 0) return x ^ bits;
  end
  return x;
endfunction

// Eviction of read-set line X around the end of its transaction
// X is the first line of an empty set and is touched by the transactional
// load before the seven plain misses fill the other ways, so tree PLRU
// names X as the victim of the eighth miss. The transaction ends `offset`
// cycles after that miss is presented, and a negative offset checks only
// that X is the victim. A dirty X waits for its write-back entry across the
// end, because seven write-backs of another set hold the other entries.
task automatic eviction_end_run(int h, int offset, bit dirty, bit commit);
  int tag = 6000 + 2000 * h + 1000 * dirty + 500 * commit + 20 * (offset + 1);
  logic [37:0] x = ln(tag, 30);
  logic [37:0] y = ln(tag, 31);
  logic [37:0] z = signature_twin(x);
  logic [37:0] fills[$];
  logic [37:0] written[$];
  snoop_rec_t sr;
  abort_rec_t r;
  longint e;
  longint at;
  int miss;
  int ending;
  int commits;
  int t;
  string kind = dirty ? "dirty" : "clean";
  string command_name = commit ? "TCOMMIT" : "TABORT";
  $display("[%0d] hart %0d eviction of %s read-set line %h, %s %0d cycles after the miss", cyc, h, kind, x,
           command_name, offset);
  read_lat = 3;
  begin_test();
  check(z != x && sig_hash(0, 32'h9e3779b9, z) == sig_hash(0, 32'h9e3779b9, x) &&
        sig_hash(1, 32'h7f4a7c15, z) == sig_hash(1, 32'h7f4a7c15, x),
        $sformatf("no line shares the signature bits of %h", x));
  fill_lines('{x}, dirty, h);

  // Hold seven write-backs of set 32 open for a dirty X
  if (dirty) begin
    for (int i = 0; i < 8; i++) written.push_back(ln(tag + i, 32));
    fill_lines(written, 1, h);
    hold_wb_acks = 1;
    for (int i = 8; i < 15; i++) t = load(h, ad(ln(tag + i, 32), 0));
    for (int i = 0; i < 500 && open_writebacks() < 7; i++) tick();
    wait_core();
    check(open_writebacks() == 7, $sformatf("%0d write-backs open, expected 7", open_writebacks()));
  end

  // Read X in a transaction, then fill the rest of its set
  txn(h, `RBH_CMD_TBEGIN);
  t = load(h, ad(x, 3), 8'hff, 1);
  wait_done(t);
  for (int i = 1; i < 8; i++) begin
    t = load(h, ad(ln(tag + i, 30), 0));
    wait_done(t);
  end
  tick(4);

  // Miss once more and end the transaction beside the eviction
  at = cyc + 4;
  miss = load(h, ad(ln(tag + 8, 30), 0), 8'hff, 0, 0, at);
  if (offset < 0) begin
    wait_accepted(miss);
    tick(20);
    if (dirty) release_wb_acks();
    wait_done(miss);
    wait_quiet();
    commits = commit_log[h].size();
    txn(h, `RBH_CMD_TCOMMIT);
    wait_commit(h, commits, e);
    if (dirty) begin
      check(find_wb(`RBH_REQ_WB_KEEP, x) >= 0, $sformatf("no WriteBackKeep of read-set line %h after the eighth miss",
                                                         x));
    end else begin
      t = load(h, ad(x, 3));
      wait_quiet();
      check(count_req(`RBH_REQ_READ_SHARED, x) == 2, $sformatf("line %h was not the victim of the eighth miss", x));
    end
    return;
  end
  ending = command(h, commit ? `RBH_CMD_TCOMMIT : `RBH_CMD_TABORT, 8'h4e, at + offset);
  wait_accepted(ending, 200);
  $display("[%0d] miss accepted in %0d, %s in %0d", cyc, acc_cycle[miss], command_name, acc_cycle[ending]);
  if (commit) begin
    wait_commit(h, 0, e);
  end else begin
    wait_abort(h, 0, r);
    txn(h, `RBH_CMD_TACK);
  end
  tick(20);
  if (dirty) release_wb_acks();
  wait_quiet();

  // No signature holds X once its hart is idle
  snoop_now(`RBH_SNP_SHARED, x, sr);
  check_snoop(sr, `RBH_ST_I, 0, '0, "idle hart, evicted line");
  snoop_now(`RBH_SNP_SHARED, z, sr);
  check_snoop(sr, `RBH_ST_I, 0, '0, "idle hart, untouched line with the signature bits of the evicted line");

  // Start a new transaction that touches only Y and snoop X
  commits = commit_log[h].size();
  txn(h, `RBH_CMD_TBEGIN);
  t = store(h, ad(y, 0), rnd64(), 8'hff, 1);
  wait_done(t);
  snoop_now(`RBH_SNP_SHARED, x, sr);
  check_snoop(sr, `RBH_ST_I, 0, '0, "new transaction, evicted line");
  snoop_now(`RBH_SNP_SHARED, z, sr);
  check_snoop(sr, `RBH_ST_I, 0, '0, "new transaction, untouched line with the signature bits of the evicted line");
  snoop_now(`RBH_SNP_INVALIDATE, x, sr);
  check_snoop(sr, `RBH_ST_I, 0, '0, "new transaction, evicted line");
  tick(8);
  check(abort_log[h].size() == (commit ? 0 : 1),
        $sformatf("hart %0d: SnpInvalidate of line %h aborted the new transaction", h, x));

  // Close the new transaction
  if (hart_state[h] == HS_ABORTED) begin
    txn(h, `RBH_CMD_TACK);
  end else begin
    txn(h, `RBH_CMD_TCOMMIT);
    wait_commit(h, commits, e);
  end
  wait_quiet();
endtask

task automatic eviction_end_sweep(bit dirty, bit commit);
  for (int h = 0; h < NH; h++) begin
    eviction_end_run(h, -1, dirty, commit);
    for (int offset = 0; offset <= 19; offset++) eviction_end_run(h, offset, dirty, commit);
  end
endtask

task automatic test_eviction_across_abort();
  eviction_end_sweep(0, 0);
  flush_check();
  end_checks();
endtask

task automatic test_eviction_across_abort_dirty();
  eviction_end_sweep(1, 0);
  flush_check();
  end_checks();
endtask

task automatic test_eviction_across_commit();
  eviction_end_sweep(0, 1);
  eviction_end_sweep(1, 1);
  flush_check();
  end_checks();
endtask

`DIR_TEST(plain_store_before_tbegin)
`DIR_TEST(plain_store_before_tbegin_other_dw)
`DIR_TEST(plain_store_before_tbegin_held)
`DIR_TEST(plain_store_before_tbegin_slot_full)
`DIR_TEST(plain_store_before_tbegin_refill)
`DIR_TEST(plain_store_before_tbegin_hit)
`DIR_TEST(plain_store_before_tbegin_busy_pipe)
`DIR_TEST(eviction_across_abort)
`DIR_TEST(eviction_across_abort_dirty)
`DIR_TEST(eviction_across_commit)
`ifdef RBH_DIR_SMT2
`DIR_TEST(smt2_plain_store_before_tbegin_skid)
`endif
