// Snoop data bound on committed lines with queued copies

// Bounds of the interface specification, section Snoop timing
localparam int SNOOP_RESP_BOUND = 12;
localparam int SNOOP_DATA_BOUND = 14;

typedef struct {
  logic op;
  int   copies;
  int   dirty;
  int   position;
  int   permutation;
  int   delay;
  bit   second;
  int   refills;
  bit   traffic;
  bit   one_set;
} bound_case_t;

longint bound_beat_max = 0;
longint bound_resp_max = 0;
int     bound_snoops = 0;
int     bound_late = 0;
int     bound_runs = 0;
string  bound_worst = "";
bit     bound_credit_watch = 1'b0;
int     bound_credit_low = 0;

// Count cycles in which an open snoop could stall on the home's credits
always @(posedge clk) begin
  if (bound_credit_watch && rst_n && snoops_open() != 0 && (crd_dat < 2 || crd_rsp < 1)) bound_credit_low++;
end

// Space the snoops of seed 1 back to back and those of other seeds at random
function automatic int bound_gap();
  if (seed == 1) return 0;
  return $urandom_range(1, 0);
endfunction

function automatic string bound_describe(bound_case_t c);
  return $sformatf("op %0d, %0d committed copies, %0d dirty lines, X at %0d, order %0d, delay %0d, second push %0d, refills %0d, traffic %0d, one set %0d",
                   c.op, c.copies, c.dirty, c.position, c.permutation, c.delay, c.second, c.refills, c.traffic,
                   c.one_set);
endfunction

// Snoop lines whose transaction committed while their clean copies are queued
// The copy lines and the dirty lines are alone in their sets, so they all sit
// in way 0. With `one_set`, the copy lines share one set and sit in its ways. A byte store to doubleword 3 of each leaves a partial entry on bank
// 3, and loads of line E keep that bank busy from the same cycle on.
// Transactional stores to doubleword 3 of the copy lines push their copies,
// X's last, so X's held entry shares the doubleword of its older plain entry.
// With `second`, X's copy alone goes in the first transaction. A plain byte
// store to the same doubleword of X follows, and a second transaction pushes
// the copies of the other lines and a second copy of X, X's last. The snoops
// of all lines go out back to back after the last commit, with X's snoop at
// `position`, or the copy lines in the order that `permutation` numbers.
task automatic bound_run(bound_case_t c);
  logic [37:0] copy_lines[$];
  logic [37:0] dirty_lines[$];
  logic [37:0] order[$];
  logic [37:0] pool[$];
  logic [37:0] misses[$];
  logic [37:0] x;
  logic [37:0] e;
  logic [37:0] s_line;
  logic [511:0] expected;
  longint start;
  longint committed;
  longint first_at;
  longint at;
  string label;
  int seqs[$];
  int loader = NH - 1;
  int code;
  int pick;
  int base = 8000 + 40 * bound_runs;
  int t;

  bound_runs++;
  $display("[%0d] bound run %0d: %s", cyc, bound_runs, bound_describe(c));
  for (int i = 0; i < c.copies; i++) copy_lines.push_back(ln(base + i, c.one_set ? 10 : 10 + i));
  for (int i = 0; i < c.dirty; i++) dirty_lines.push_back(ln(base + 4 + i, 14 + i));
  for (int i = 0; i < 6; i++) misses.push_back(ln(base + 8 + i, 30 + i));
  x = copy_lines[c.copies-1];
  e = ln(base + 16, 20);
  s_line = ln(base + 17, 21);

  // Fill the lines and take the reads of the misses
  begin_test();
  lim_dat = 15;
  lim_rsp = 15;
  snoop_bound_check = 1'b0;
  order = copy_lines;
  foreach (dirty_lines[i]) order.push_back(dirty_lines[i]);
  order.push_back(e);
  order.push_back(s_line);
  fill_lines(order, 1);
  if (c.refills >= 0) hold_refills(misses);

  // Leave a partial entry on bank 3 of every line and load that bank
  start = cyc + 10;
  for (int i = 0; i < c.copies; i++) t = store(0, ad(copy_lines[i], 3), rnd64(), 8'h01 << i, 0, 0, start + i);
  foreach (dirty_lines[i]) t = store(0, ad(dirty_lines[i], 3), rnd64(), 8'h10 << i, 0, 0, start + 4 + i);
  for (int i = 0; i < 120; i++) t = load(loader, ad(e, 3), 8'hff, 0, 0, start + 1);

  // Push the copies with X's last, then commit
  t = command(0, `RBH_CMD_TBEGIN, 0, start + 7);
  for (int i = c.second ? c.copies - 1 : 0; i < c.copies; i++)
    t = store(0, ad(copy_lines[i], 3), rnd64(), 8'hf0, 1, 0, start + 8 + i);
  follow_ticket = t;
  follow_hart = 0;
  follow_gap = 1;
  follow_store = 1'b0;
  wait_commit(0, 0, committed);
  follow_ticket = 0;

  // Store plain to X's doubleword, then push the other copies and a second one of X
  if (c.second) begin
    t = store(0, ad(x, 3), rnd64(), 8'h02, 0, 0, cyc + 1);
    t = command(0, `RBH_CMD_TBEGIN, 0, cyc + 1);
    for (int i = 0; i < c.copies - 1; i++) t = store(0, ad(copy_lines[i], 3), rnd64(), 8'hf0, 1, 0, cyc + 2 + i);
    t = store(0, ad(x, 3), rnd64(), 8'h04, 1, 0, cyc + 1 + c.copies);
    follow_ticket = t;
    wait_commit(0, 1, committed);
    follow_ticket = 0;
  end

  // Store in every cycle to another line
  if (c.traffic)
    for (int i = 0; i < 40; i++) t = store(loader, ad(s_line, $urandom_range(7, 0)), rnd64(), rnd_be(), 0, 0, cyc + 1);

  // Snoop every line back to back, X at its position
  order.delete();
  for (int i = 0; i < c.copies - 1; i++) order.push_back(copy_lines[i]);
  foreach (dirty_lines[i]) order.push_back(dirty_lines[i]);
  order.insert(c.position < order.size() ? c.position : order.size(), x);

  // Decode the permutation number into an order of the copy lines
  if (c.permutation >= 0) begin
    pool = copy_lines;
    order.delete();
    code = c.permutation;
    for (int k = pool.size(); k > 0; k--) begin
      pick = code % k;
      code = code / k;
      order.push_back(pool[pick]);
      pool.delete(pick);
    end
  end
  if (c.delay > 0) tick(c.delay);
  first_at = cyc;
  at = cyc;
  bound_credit_low = 0;
  bound_credit_watch = 1'b1;
  foreach (order[i]) begin
    if (i > 0) at += 1 + bound_gap();
    seqs.push_back(snoop_send(c.op, order[i], at));
  end
  if (c.refills >= 0) begin
    until_cycle(first_at + c.refills);
    release_reads();
  end
  foreach (seqs[i]) wait_snoop(seqs[i]);
  tick(12);
  bound_credit_watch = 1'b0;

  // Check every answer against the model and record its timing
  check(bound_credit_low == 0,
        $sformatf("home credits ran low in %0d cycles with snoops open, so the bound did not apply", bound_credit_low));
  for (int h = 0; h < NH; h++) check(abort_log[h].size() == 0, $sformatf("hart %0d aborted, but nothing conflicted", h));
  foreach (seqs[i]) begin
    snoop_rec_t r = snoops[seqs[i]];
    longint resp = r.resp - r.sent;
    longint beat = r.last_beat >= 0 ? r.last_beat - r.sent : 999;
    label = "dirty line";
    foreach (copy_lines[k]) if (r.line == copy_lines[k]) label = $sformatf("copy line L%0d", k);
    if (r.line == x) label = $sformatf("X (L%0d)", c.copies - 1);
    expected = arch_line(r.line);
    check_snoop(r, c.op == `RBH_SNP_SHARED ? `RBH_ST_S : `RBH_ST_I, 1, expected, label);
    $display("  snoop %0d of %s %h accepted %0d (+%0d), SnpResp +%0d, second beat +%0d%s", i, label, r.line, r.sent,
             r.sent - first_at, resp, beat, beat > SNOOP_DATA_BOUND ? ", past the bound" : "");
    bound_snoops++;
    if (beat > SNOOP_DATA_BOUND) bound_late++;
    if (resp > bound_resp_max) bound_resp_max = resp;
    if (beat > bound_beat_max) begin
      bound_beat_max = beat;
      bound_worst = $sformatf("%s, snoop %0d of %s", bound_describe(c), i, label);
    end
  end

  // Return the lines
  snoop_bound_check = 1'b1;
  wait_quiet();
  flush_check();
  touched.delete();
  lim_dat = 8;
  lim_rsp = 8;
endtask

function automatic void bound_start();
  bound_beat_max = 0;
  bound_resp_max = 0;
  bound_snoops = 0;
  bound_late = 0;
  bound_runs = 0;
  bound_worst = "";
endfunction

// Print the worst snoop of the test against both bounds
task automatic bound_finish(string name);
  $display("[%0d] %0d snoops in %0d runs, %0d past the data bound, SnpResp at most +%0d, second beat at most +%0d",
           cyc, bound_snoops, bound_runs, bound_late, bound_resp_max, bound_beat_max);
  $display("  worst: %s", bound_worst);
  measure({name, "_resp"}, $sformatf("%0d", bound_resp_max), $sformatf("%0d", SNOOP_RESP_BOUND),
          bound_resp_max <= SNOOP_RESP_BOUND);
  measure({name, "_last_beat"}, $sformatf("%0d", bound_beat_max), $sformatf("%0d", SNOOP_DATA_BOUND),
          bound_beat_max <= SNOOP_DATA_BOUND);
  end_checks();
endtask

function automatic bound_case_t bound_case(logic op, int copies, int dirty, int position, int delay, bit second,
                                           int refills, bit traffic);
  bound_case_t c;
  c.op = op;
  c.copies = copies;
  c.dirty = dirty;
  c.position = position;
  c.permutation = -1;
  c.delay = delay;
  c.second = second;
  c.refills = refills;
  c.traffic = traffic;
  c.one_set = 1'b0;
  return c;
endfunction

// Sweep two to four committed lines in every snoop order
task automatic test_snoop_bound_commit_burst();
  bound_case_t c;
  int orders;
  bound_start();
  for (int op = 0; op < 2; op++)
    for (int copies = 2; copies <= 4; copies++) begin
      orders = copies == 2 ? 2 : (copies == 3 ? 6 : 24);
      for (int permutation = 0; permutation < orders; permutation++)
        for (int delay = 0; delay <= 2; delay++) begin
          c = bound_case(op[0], copies, 0, 0, delay, 0, -1, 0);
          c.permutation = permutation;
          bound_run(c);
        end
    end
  bound_finish("snoop_bound_commit_burst");
endtask

// Snoop four committed lines of one set, one per way, in every order
// The partial entries of bank 3 are created in line order, ahead of every
// held entry, so every order of the snoops that is not the line order meets
// entries ranked by creation rather than by snoop age.
task automatic test_snoop_bound_four_ways();
  bound_case_t c;
  bound_start();
  for (int op = 0; op < 2; op++)
    for (int permutation = 0; permutation < 24; permutation++)
      for (int delay = 0; delay <= 1; delay++) begin
        c = bound_case(op[0], 4, 0, 0, delay, 0, -1, 0);
        c.permutation = permutation;
        c.one_set = 1'b1;
        bound_run(c);
      end
  bound_finish("snoop_bound_four_ways");
endtask

// Fill the other slots with dirty lines that drain, X at every position
task automatic test_snoop_bound_mixed_slots();
  bound_start();
  for (int op = 0; op < 2; op++)
    for (int copies = 1; copies <= 2; copies++)
      for (int position = 0; position < 4; position++)
        for (int delay = 0; delay <= 2; delay++)
          bound_run(bound_case(op[0], copies, 4 - copies, position, delay, 0, -1, 0));
  bound_finish("snoop_bound_mixed_slots");
endtask

// Push a second copy of X after a plain store to its doubleword
task automatic test_snoop_bound_class_change();
  bound_start();
  for (int op = 0; op < 2; op++)
    for (int delay = 0; delay <= 3; delay++) begin
      bound_run(bound_case(op[0], 1, 0, 0, delay, 1, -1, 0));
      bound_run(bound_case(op[0], 4, 0, 0, delay, 1, -1, 0));
      bound_run(bound_case(op[0], 4, 0, 3, delay, 1, -1, 0));
    end
  bound_finish("snoop_bound_class_change");
endtask

// Add refills into way 0 and a store in every cycle
task automatic test_snoop_bound_refill_traffic();
  bound_start();
  for (int op = 0; op < 2; op++)
    for (int second = 0; second < 2; second++)
      for (int refills = 0; refills <= 5; refills++)
        bound_run(bound_case(op[0], 4, 0, 3, 0, second[0], refills, 1));
  bound_finish("snoop_bound_refill_traffic");
endtask

`DIR_TEST(snoop_bound_commit_burst)
`DIR_TEST(snoop_bound_four_ways)
`DIR_TEST(snoop_bound_mixed_slots)
`DIR_TEST(snoop_bound_class_change)
`DIR_TEST(snoop_bound_refill_traffic)
