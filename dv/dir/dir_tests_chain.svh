// Disturbed same-doubleword streams

localparam int CHAIN_PAIRS = 600;
localparam int CHAIN_SLOT = CHAIN_PAIRS / 3;
localparam int CHAIN_TX_SLOTS = 100;
localparam int CHAIN_BUDGET = 8;
localparam int CHAIN_HOLD = 3;

localparam int CHAIN_SNOOP_SHARED = 0;
localparam int CHAIN_SNOOP_INVALIDATE = 1;
localparam int CHAIN_REFILL = 2;
localparam int CHAIN_LOAD_MISS = 3;
localparam int CHAIN_STORE_MISS = 4;
localparam int CHAIN_CLEAN_COPY = 5;
localparam int CHAIN_VICTIM = 6;
localparam int CHAIN_TXN = 7;

localparam int CHAIN_FULL = 0;
localparam int CHAIN_ROTATE = 1;
localparam int CHAIN_AHEAD = 2;

// Byte enables of slot k by pattern
// The rotating pattern loads the byte that the store of its own cycle writes,
// and the ahead pattern loads the byte that the store three cycles later writes.
function automatic logic [7:0] chain_store_be(int pattern, int k);
  return pattern == CHAIN_FULL ? 8'hff : 8'h01 << (k % 8);
endfunction

function automatic logic [7:0] chain_load_be(int pattern, int k);
  case (pattern)
    CHAIN_ROTATE: return 8'h01 << (k % 8);
    CHAIN_AHEAD: return 8'h01 << ((k + 3) % 8);
    default: return 8'hff;
  endcase
endfunction

// Queue stream slots from first to last, slot k presented in cycle at + k - first
task automatic chain_queue(int h, logic [43:0] addr, int pattern, int first, int last, longint at, bit tx,
                           ref int ld_tickets[$], ref int st_tickets[$]);
  for (int k = first; k <= last; k++) begin
    st_tickets.push_back(store(h, addr, rnd64(), chain_store_be(pattern, k), tx, 0, at + k - first));
    ld_tickets.push_back(load(h, addr, chain_load_be(pattern, k), tx, 0, at + k - first));
  end
endtask

// First slot from first to last that was not accepted in its planned cycle
function automatic int chain_first_late(int tickets[$], int first, int last, longint start);
  for (int k = first; k <= last; k++) if (acc_cycle[tickets[k]] != start + k) return k;
  return -1;
endfunction

// Latest acceptance among slots first to last
function automatic longint chain_last(int tickets[$], int first, int last);
  longint at = 0;
  for (int k = first; k <= last; k++) if (acc_cycle[tickets[k]] > at) at = acc_cycle[tickets[k]];
  return at;
endfunction

// Wait until every load of a slot range has responded and every store is accepted
task automatic chain_wait_tx_done(int ld_tickets[$], int st_tickets[$], int first, int last);
  bit done = 1'b0;
  for (int w = 0; w < 4000 && !done; w++) begin
    done = 1'b1;
    for (int k = first; k <= last; k++)
      if (!rsp_cycle.exists(ld_tickets[k]) || !acc_cycle.exists(st_tickets[k])) done = 1'b0;
    if (!done) tick();
  end
  if (!done) fatal_hang("the transactional loads to respond before TCOMMIT");
endtask

// One hart streams a load and a store of one doubleword per cycle, disturbed once
task automatic chain_run(int h, int cause, int pattern);
  string causes[8] = '{"snoop_shared", "snoop_invalidate", "refill", "load_miss", "store_miss", "clean_copy",
                       "victim", "txn"};
  string patterns[3] = '{"full", "rotate", "ahead"};
  string label = {"same_dw_chain_", causes[cause], "_", patterns[pattern], hart_suffix(h)};
  int set = 24 + cause;
  logic [37:0] line = ln(1500 + cause, set);
  logic [37:0] other = ln(1600 + cause, set);
  logic [37:0] lines[$];
  logic [43:0] addr = ad(line, 5);
  int ld_tickets[$];
  int st_tickets[$];
  int miss = 0;
  int begin_ticket = 0;
  int commit_ticket = 0;
  int seq = -1;
  int late;
  int commits;
  longint start;
  longint post_start = 0;
  longint ld_idle = 0;
  longint st_idle = 0;
  longint ld_closed;
  longint st_closed;
  longint ld_cycles;
  longint st_cycles;
  longint limit;
  longint e;
  snoop_rec_t r;
  int t;
  begin_test();

  // Fill the lines that the disturbance needs
  if (cause == CHAIN_VICTIM)
    for (int w = 0; w < 7; w++) lines.push_back(ln(1700 + w, set));
  if (cause == CHAIN_SNOOP_SHARED || cause == CHAIN_SNOOP_INVALIDATE || cause == CHAIN_CLEAN_COPY)
    lines.push_back(other);
  lines.push_back(line);
  fill_lines(lines, 0, h);
  if (cause == CHAIN_VICTIM)
    for (int w = 0; w < 7; w++) t = store(h, ad(lines[w], 1), rnd64(), 8'hff);
  if (cause == CHAIN_SNOOP_SHARED || cause == CHAIN_CLEAN_COPY) t = store(h, ad(other, 1), rnd64(), 8'hff);

  // Make the stream line dirty, except for the clean copy, which needs it clean at TBEGIN
  if (cause != CHAIN_CLEAN_COPY) t = store(h, addr, rnd64(), 8'hff);
  wait_quiet();

  // Park a load miss whose read the home holds
  if (cause == CHAIN_REFILL) begin
    hold_reads = 1'b1;
    miss = load(h, ad(other, 2));
    wait_req(`RBH_REQ_READ_SHARED, other);
    tick(4);
  end

  if (cause == CHAIN_CLEAN_COPY) txn(h, `RBH_CMD_TBEGIN);
  $display("[%0d] %s: %0d loads and %0d stores of line %h on hart %0d, disturbed at slot %0d", cyc, label,
           CHAIN_PAIRS, CHAIN_PAIRS, line, h, CHAIN_SLOT);

  // Queue the stream
  start = cyc + 4;
  ld_closed = ld_stall_cycles[h];
  st_closed = st_stall_cycles[h];
  if (cause == CHAIN_TXN) begin
    chain_queue(h, addr, pattern, 0, CHAIN_SLOT - 1, start, 0, ld_tickets, st_tickets);
    chain_queue(h, addr, pattern, CHAIN_SLOT, CHAIN_SLOT + CHAIN_TX_SLOTS - 1, start + CHAIN_SLOT, 1, ld_tickets,
                st_tickets);
    begin_ticket = command(h, `RBH_CMD_TBEGIN, 0, start + CHAIN_SLOT);
  end else begin
    chain_queue(h, addr, pattern, 0, CHAIN_PAIRS - 1, start, cause == CHAIN_CLEAN_COPY, ld_tickets, st_tickets);
  end

  // Swap one slot for a miss or a store to the other line
  case (cause)
    CHAIN_LOAD_MISS, CHAIN_VICTIM: begin
      ld_queue[h][CHAIN_SLOT].addr = ad(other, 2);
      ld_queue[h][CHAIN_SLOT].be = 8'hff;
    end
    CHAIN_STORE_MISS, CHAIN_CLEAN_COPY: begin
      st_queue[h][CHAIN_SLOT].addr = ad(other, 2);
      st_queue[h][CHAIN_SLOT].be = 8'hff;
    end
    default: ;
  endcase

  // Send the snoop or release the refill in the disturbance slot
  if (cause == CHAIN_SNOOP_SHARED) seq = snoop_send(`RBH_SNP_SHARED, other, start + CHAIN_SLOT);
  if (cause == CHAIN_SNOOP_INVALIDATE) seq = snoop_send(`RBH_SNP_INVALIDATE, other, start + CHAIN_SLOT);
  if (cause == CHAIN_REFILL) begin
    until_cycle(start + CHAIN_SLOT - 1);
    release_reads();
  end

  // Commit in mid-stream as a core would, then queue the rest behind the TCOMMIT
  if (cause == CHAIN_TXN) begin
    chain_wait_tx_done(ld_tickets, st_tickets, CHAIN_SLOT, CHAIN_SLOT + CHAIN_TX_SLOTS - 1);
    commit_ticket = command(h, `RBH_CMD_TCOMMIT, 0, cyc + 1);
    wait_accepted(commit_ticket);
    post_start = cyc + 1;
    chain_queue(h, addr, pattern, CHAIN_SLOT + CHAIN_TX_SLOTS, CHAIN_PAIRS - 1, post_start, 0, ld_tickets,
                st_tickets);
    ld_idle = post_start - chain_last(ld_tickets, 0, CHAIN_SLOT + CHAIN_TX_SLOTS - 1) - 1;
    st_idle = post_start - chain_last(st_tickets, 0, CHAIN_SLOT + CHAIN_TX_SLOTS - 1) - 1;
    $display("[%0d] %s: TCOMMIT accepted in cycle %0d, stream resumes in cycle %0d", cyc, label,
             acc_cycle[commit_ticket], post_start);
  end
  wait_core(CHAIN_PAIRS * 20);
  ld_closed = ld_stall_cycles[h] - ld_closed;
  st_closed = st_stall_cycles[h] - st_closed;

  // Commit the clean-copy transaction after the stream
  if (cause == CHAIN_CLEAN_COPY) begin
    commits = commit_log[h].size();
    txn(h, `RBH_CMD_TCOMMIT);
    wait_commit(h, commits, e);
  end
  wait_quiet();

  // Check that the disturbance took place
  case (cause)
    CHAIN_SNOOP_SHARED, CHAIN_SNOOP_INVALIDATE: begin
      wait_snoop(seq);
      r = snoops[seq];
      check(r.has_data == (cause == CHAIN_SNOOP_SHARED),
            $sformatf("%s: snoop of line %h returned data %0d", label, other, r.has_data));
      $display("[%0d] %s: snoop accepted in cycle %0d", cyc, label, r.sent);
    end
    CHAIN_REFILL: check(rsp_cycle.exists(miss), $sformatf("%s: the parked load miss got no response", label));
    CHAIN_LOAD_MISS, CHAIN_VICTIM:
      check(count_req(`RBH_REQ_READ_SHARED, other) == 1, $sformatf("%s: no ReadShared of line %h", label, other));
    CHAIN_STORE_MISS:
      check(count_req(`RBH_REQ_READ_UNIQUE, other) == 1, $sformatf("%s: no ReadUnique of line %h", label, other));
    CHAIN_CLEAN_COPY:
      check(find_wb(`RBH_REQ_WB_KEEP, other) >= 0, $sformatf("%s: no clean copy of line %h", label, other));
    default: begin
      check(acc_cycle[begin_ticket] == start + CHAIN_SLOT,
            $sformatf("%s: TBEGIN accepted in cycle %0d, planned for %0d", label, acc_cycle[begin_ticket],
                      start + CHAIN_SLOT));
      check(commit_log[h].size() == 1, $sformatf("%s: %0d commits, expected 1", label, commit_log[h].size()));
    end
  endcase
  if (cause == CHAIN_VICTIM) begin
    int evictions = 0;
    foreach (wb_log[i]) if (wb_log[i].op == `RBH_REQ_WB_RELEASE && wb_log[i].line[6:0] == set) evictions++;
    check(evictions >= 1, $sformatf("%s: no dirty line of set %0d was evicted", label, set));
  end

  // Compare the stream with its plan
  late = chain_first_late(ld_tickets, 0, CHAIN_SLOT - 1, start);
  check(late < 0, $sformatf("%s: load of slot %0d accepted late, before the disturbance", label, late));
  late = chain_first_late(st_tickets, 0, CHAIN_SLOT - 1, start);
  check(late < 0, $sformatf("%s: store of slot %0d accepted late, before the disturbance", label, late));
  ld_cycles = last_accepted(ld_tickets) - start + 1 - ld_idle;
  st_cycles = last_accepted(st_tickets) - start + 1 - st_idle;
  limit = CHAIN_BUDGET + (cause == CHAIN_TXN ? CHAIN_HOLD : 0);
  $display("[%0d] %s: first late load at slot %0d, first late store at slot %0d, core idle %0d and %0d cycles",
           cyc, label, chain_first_late(ld_tickets, 0, CHAIN_PAIRS - 1, start),
           chain_first_late(st_tickets, 0, CHAIN_PAIRS - 1, start), ld_idle, st_idle);
  measure({label, "_load_cycles"}, $sformatf("%0d", ld_cycles), $sformatf("%0d", CHAIN_PAIRS + limit),
          ld_cycles <= CHAIN_PAIRS + limit);
  measure({label, "_store_cycles"}, $sformatf("%0d", st_cycles), $sformatf("%0d", CHAIN_PAIRS + limit),
          st_cycles <= CHAIN_PAIRS + limit);
  measure({label, "_load_closed"}, $sformatf("%0d", ld_closed), $sformatf("%0d", limit), ld_closed <= limit);
  measure({label, "_store_closed"}, $sformatf("%0d", st_closed), $sformatf("%0d", limit), st_closed <= limit);

  flush_check();
  end_checks();
endtask

// Run every pattern on every hart, the other hart idle
task automatic chain_cause(int cause);
  for (int h = 0; h < NH; h++)
    for (int pattern = 0; pattern < 3; pattern++) chain_run(h, cause, pattern);
endtask

task automatic test_same_dw_chain_snoop();
  chain_cause(CHAIN_SNOOP_SHARED);
  chain_cause(CHAIN_SNOOP_INVALIDATE);
endtask

task automatic test_same_dw_chain_refill();
  chain_cause(CHAIN_REFILL);
endtask

task automatic test_same_dw_chain_load_miss();
  chain_cause(CHAIN_LOAD_MISS);
endtask

task automatic test_same_dw_chain_store_miss();
  chain_cause(CHAIN_STORE_MISS);
endtask

task automatic test_same_dw_chain_clean_copy();
  chain_cause(CHAIN_CLEAN_COPY);
endtask

task automatic test_same_dw_chain_victim();
  chain_cause(CHAIN_VICTIM);
endtask

task automatic test_same_dw_chain_txn();
  chain_cause(CHAIN_TXN);
endtask

`DIR_TEST(same_dw_chain_snoop)
`DIR_TEST(same_dw_chain_refill)
`DIR_TEST(same_dw_chain_load_miss)
`DIR_TEST(same_dw_chain_store_miss)
`DIR_TEST(same_dw_chain_clean_copy)
`DIR_TEST(same_dw_chain_victim)
`DIR_TEST(same_dw_chain_txn)

// Refused loads of the other hart beside a stream
localparam int OTHER_PAIRS = 48;
localparam int OTHER_SNOOP_SLOT = 24;
localparam int OTHER_FIRST_OFFSET = -4;
localparam int OTHER_LAST_OFFSET = 12;

longint other_ld_closed = 0;
longint other_st_closed = 0;
bit     other_counting = 1'b0;

// Count cycles in which only hart 0's port is closed
// Skid registers and a closed port lower ready for both harts, so a cycle in
// which hart 1 sees ready high and hart 0 low is a port hold or a closure of
// hart 0 alone.
always @(posedge clk) begin
  if (other_counting && NH > 1) begin
    if (s_ld_valid[0] && !s_ld_ready[0] && s_ld_ready[NH-1]) other_ld_closed++;
    if (s_st_valid[0] && !s_st_ready[0] && s_st_ready[NH-1]) other_st_closed++;
  end
end

// Hart 0 streams while a snoop line read lands near a load of hart 1
// The load of hart 1 reads line Y, of the stream's set and doubleword index
// but another tag. The offset moves it against the snoop line read, so that
// in one of the runs the read refuses that load and none of hart 0.
task automatic other_run(int offset, output bit alone, output longint closed);
  string label = $sformatf("same_dw_chain_other_hart offset %0d", offset);
  int set = 44;
  logic [37:0] line = ln(1900, set);
  logic [37:0] other = ln(1901, set);
  logic [37:0] snooped = ln(1902, set + 1);
  logic [37:0] lines[$];
  logic [43:0] addr = ad(line, 5);
  int ld_tickets[$];
  int st_tickets[$];
  int other_ticket;
  int own_refused = 0;
  int other_wait = 0;
  bit other_refused;
  longint start;
  longint latency;
  snoop_rec_t r;
  int seq;
  int t;
  begin_test();

  // Fill the stream line and the snooped line dirty, and the other line for hart 1
  lines.push_back(line);
  lines.push_back(snooped);
  fill_lines(lines, 1, 0);
  lines.delete();
  lines.push_back(other);
  fill_lines(lines, 0, NH - 1);
  wait_quiet();

  // Queue the stream, the load of hart 1 and the snoop
  start = cyc + 4;
  chain_queue(0, addr, CHAIN_FULL, 0, OTHER_PAIRS - 1, start, 0, ld_tickets, st_tickets);
  other_ticket = load(NH - 1, ad(other, 5), 8'hff, 0, 0, start + OTHER_SNOOP_SLOT + offset);
  seq = snoop_send(`RBH_SNP_SHARED, snooped, start + OTHER_SNOOP_SLOT);

  // Run the stream and count the cycles closed for hart 0 alone
  until_cycle(start);
  other_ld_closed = 0;
  other_st_closed = 0;
  other_counting = 1'b1;
  wait_core(OTHER_PAIRS * 20);
  other_counting = 1'b0;
  wait_snoop(seq);
  r = snoops[seq];
  check(r.has_data, $sformatf("%s: snoop of dirty line %h returned no data", label, snooped));
  wait_quiet();

  // Find the replayed loads from their response times
  foreach (ld_tickets[k]) begin
    check(rsp_cycle.exists(ld_tickets[k]), $sformatf("%s: load of slot %0d got no response", label, k));
    if (rsp_cycle.exists(ld_tickets[k]) && rsp_cycle[ld_tickets[k]] - acc_cycle[ld_tickets[k]] > 3) own_refused++;
    if (acc_cycle[ld_tickets[k]] == acc_cycle[other_ticket]) other_wait = 1;
  end
  check(rsp_cycle.exists(other_ticket), $sformatf("%s: the load of hart 1 got no response", label));
  latency = rsp_cycle[other_ticket] - acc_cycle[other_ticket] - other_wait;
  other_refused = latency > 3;
  $display("[%0d] %s: snoop accepted in cycle %0d, hart 1 load accepted in cycle %0d and answered %0d cycles after entry",
           cyc, label, r.sent, acc_cycle[other_ticket], latency);
  $display("[%0d] %s: %0d replayed loads of hart 0, %0d load and %0d store cycles closed for hart 0 alone", cyc,
           label, own_refused, other_ld_closed, other_st_closed);

  // Allow a closure only for replayed loads of hart 0 itself
  check(other_ld_closed <= CHAIN_BUDGET * own_refused && other_st_closed <= CHAIN_BUDGET * own_refused,
        $sformatf("%s: hart 0 closed for %0d load and %0d store cycles with %0d loads of its own replayed", label,
                  other_ld_closed, other_st_closed, own_refused));
  alone = other_refused && own_refused == 0;
  closed = own_refused == 0 ? other_ld_closed + other_st_closed : 0;

  flush_check();
  end_checks();
endtask

task automatic test_same_dw_chain_other_hart();
  int runs_alone = 0;
  longint closed_alone = 0;
  bit alone;
  longint closed;
  if (NH < 2) begin
    fail_check("same_dw_chain_other_hart needs the two-hart build");
    return;
  end
  for (int offset = OTHER_FIRST_OFFSET; offset <= OTHER_LAST_OFFSET; offset++) begin
    other_run(offset, alone, closed);
    if (alone) begin
      runs_alone++;
      closed_alone += closed;
    end
  end

  // Require a run in which only the load of hart 1 was refused
  check(runs_alone > 0, "no run had the load of hart 1 refused and no load of hart 0 replayed");
  measure("same_dw_chain_other_hart_closed", $sformatf("%0d", closed_alone), "0", runs_alone > 0 && closed_alone == 0);
endtask

`DIR_TEST(same_dw_chain_other_hart)
