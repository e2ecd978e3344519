// Snoop data bound under merge-buffer ranking

typedef struct {
  logic [37:0] line;
  int          owner;
  int          writer;
  int          dw;
  logic [7:0]  partial_be;
  logic [7:0]  held_be;
} rank_line_t;

typedef struct {
  int index;
  bit held;
} rank_step_t;

typedef struct {
  string name;
  int    seed;
  int    sets;
  bit    one_bank;
  int    copies;
  int    dirty;
  int    max_gap;
  int    runs;
} rank_profile_t;

int     rank_runs = 0;
longint rank_profile_max = 0;
longint rank_release_at = -1;

// Serve the held reads in the chosen cycle while the test waits for the commit
always @(posedge clk) begin
  if (rank_release_at >= 0 && cyc >= rank_release_at) begin
    rank_release_at = -1;
    release_reads();
  end
end

// Name a line by its place in the run and its entries
function automatic string rank_label(rank_line_t lines[$], int i);
  string what = lines[i].owner >= 0 ? $sformatf("copy of hart %0d", lines[i].owner) : "no copy";
  if (lines[i].writer >= 0) what = {what, $sformatf(", partial by hart %0d", lines[i].writer)};
  return $sformatf("L%0d (set %0d, dw %0d, %s)", i, lines[i].line[6:0], lines[i].dw, what);
endfunction

function automatic string rank_steps_text(rank_step_t steps[$]);
  string s = "";
  foreach (steps[i]) s = {s, i == 0 ? "" : " ", steps[i].held ? "H" : "P", $sformatf("%0d", steps[i].index)};
  return s;
endfunction

// Build the entries of the lines in step order, commit, then snoop them in a burst
// Every line is filled and made dirty first. A P step is a plain store of the
// line's writer to its doubleword, which leaves a partial entry. An H step is
// the first transactional store of the owner to the same doubleword, which
// pushes the clean copy and leaves a held entry. Each hart that owns a line
// begins its transaction two cycles before its first H step and commits after
// its last one. Loads of line E on the same bank from `loader` keep the
// partial entries from writing early. The snoops start `delay` cycles after
// the last commit event and follow in `order`, `gaps` cycles apart.
// The lines are filled in the order of their H steps, so the line of the first
// copy takes way 0 of its set. With `refills` at 0 or more, six reads of lines
// alone in their sets are held and served that many cycles after the first H
// step, and their beats into way 0 keep that copy queued longer.
task automatic rank_run(string title, rank_line_t lines[$], rank_step_t steps[$], int order[$], logic ops[$],
                        int gaps[$], int delay, int refills, int loader, logic [37:0] e);
  logic [37:0] fill[$];
  logic [37:0] misses[$];
  bit filled[$];
  longint first_held;
  int seqs[$];
  int last_step[NH];
  int last_ticket[NH];
  bit begun[NH];
  longint committed;
  longint commit_at;
  longint first_at;
  longint at;
  longint start;
  longint keep_at;
  int follower;
  int copies_late;
  int copies;
  int t;

  rank_runs++;
  $display("[%0d] rank run %0d: %s, steps %s, delay %0d, refills %0d", cyc, rank_runs, title, rank_steps_text(steps),
           delay, refills);
  foreach (lines[i]) begin
    string bytes = "";
    if (lines[i].writer >= 0) bytes = $sformatf(", partial be %h", lines[i].partial_be);
    if (lines[i].owner >= 0) bytes = {bytes, $sformatf(", held be %h", lines[i].held_be)};
    $display("  %s%s", rank_label(lines, i), bytes);
  end

  // Fill the lines and dirty them
  begin_test();
  lim_dat = 15;
  lim_rsp = 15;
  snoop_bound_check = 1'b0;
  foreach (lines[i]) filled.push_back(1'b0);
  foreach (steps[k])
    if (steps[k].held) begin
      fill.push_back(lines[steps[k].index].line);
      filled[steps[k].index] = 1'b1;
    end
  foreach (lines[i]) if (!filled[i]) fill.push_back(lines[i].line);
  fill.push_back(e);
  fill_lines(fill, 1);
  if (refills >= 0) begin
    for (int i = 0; i < 6; i++) misses.push_back(ln(40000 + 8 * rank_runs + i, 50 + i));
    hold_refills(misses);
  end

  // Load the bank of the entries in every cycle
  start = cyc + 10;
  for (int i = 0; i < 120; i++) t = load(loader, ad(e, lines[0].dw), 8'hff, 0, 0, start + 1);

  // Create the entries one step per cycle
  for (int h = 0; h < NH; h++) begin
    last_step[h] = -1;
    begun[h] = 1'b0;
  end
  first_held = -1;
  foreach (steps[k])
    if (steps[k].held) begin
      if (last_step[lines[steps[k].index].owner] < 0) last_step[lines[steps[k].index].owner] = k;
      if (first_held < 0) first_held = start + 2 + k;
    end
  foreach (steps[k]) begin
    rank_line_t l = lines[steps[k].index];
    if (steps[k].held) begin
      if (!begun[l.owner]) t = command(l.owner, `RBH_CMD_TBEGIN, 0, start + k);
      begun[l.owner] = 1'b1;
      t = store(l.owner, ad(l.line, l.dw), rnd64(), l.held_be, 1, 0, start + 2 + k);
      last_ticket[l.owner] = t;
      last_step[l.owner] = k;
    end else begin
      t = store(l.writer, ad(l.line, l.dw), rnd64(), l.partial_be, 0, 0, start + 2 + k);
      if (begun[l.writer] || last_step[l.writer] >= 0) begin
        last_ticket[l.writer] = t;
        last_step[l.writer] = k;
      end
    end
  end

  // Serve the held reads into way 0 after the first push
  if (refills >= 0) rank_release_at = first_held + refills;

  // Commit each transaction right after its last store
  follower = -1;
  for (int h = 0; h < NH; h++)
    if (last_step[h] >= 0 && (follower < 0 || last_step[h] > last_step[follower])) follower = h;
  if (follower >= 0) begin
    follow_ticket = last_ticket[follower];
    follow_hart = follower;
    follow_gap = 1;
    follow_store = 1'b0;
    for (int h = 0; h < NH; h++)
      if (h != follower && last_step[h] >= 0) begin
        wait_accepted(last_ticket[h]);
        t = command(h, `RBH_CMD_TCOMMIT, 0, cyc + 1);
      end
    commit_at = 0;
    for (int h = 0; h < NH; h++)
      if (last_step[h] >= 0) begin
        wait_commit(h, 0, committed);
        if (committed > commit_at) commit_at = committed;
      end
    follow_ticket = 0;
  end else begin
    wait_core();
  end

  // Snoop the lines in their order
  if (delay > 0) tick(delay);
  first_at = cyc;
  at = cyc;
  bound_credit_low = 0;
  bound_credit_watch = 1'b1;
  foreach (order[i]) begin
    if (i > 0) at += 1 + gaps[i];
    seqs.push_back(snoop_send(ops[i], lines[order[i]].line, at));
  end
  foreach (seqs[i]) wait_snoop(seqs[i]);
  tick(12);
  bound_credit_watch = 1'b0;

  // Check every answer against the model and record its timing
  check(bound_credit_low == 0,
        $sformatf("home credits ran low in %0d cycles with snoops open, so the bound did not apply", bound_credit_low));
  for (int h = 0; h < NH; h++) check(abort_log[h].size() == 0, $sformatf("hart %0d aborted, but nothing conflicted", h));
  copies = 0;
  copies_late = 0;
  foreach (seqs[i]) begin
    snoop_rec_t r = snoops[seqs[i]];
    rank_line_t l = lines[order[i]];
    longint resp = r.resp - r.sent;
    longint beat = r.last_beat >= 0 ? r.last_beat - r.sent : 999;
    string keep = "none";
    string late = "";
    keep_at = -1;
    foreach (req_log[k])
      if (req_log[k].op == `RBH_REQ_WB_KEEP && req_log[k].line == l.line && keep_at < 0) keep_at = req_log[k].cycle;
    if (keep_at >= first_at) keep = $sformatf("+%0d", keep_at - first_at);
    else if (keep_at >= 0) keep = $sformatf("-%0d", first_at - keep_at);
    if (beat > SNOOP_DATA_BOUND) late = ", past the bound";
    if (l.owner >= 0) begin
      copies++;
      if (keep_at >= first_at) copies_late++;
    end
    check_snoop(r, ops[i] == `RBH_SNP_SHARED ? `RBH_ST_S : `RBH_ST_I, 1, arch_line(l.line), rank_label(lines, order[i]));
    $display("  snoop %0d op %0d of %s accepted %0d (+%0d), SnpResp +%0d, second beat +%0d, WriteBackKeep %s%s", i,
             ops[i], rank_label(lines, order[i]), r.sent, r.sent - first_at, resp, beat, keep, late);
    if (beat > rank_profile_max) rank_profile_max = beat;
    bound_snoops++;
    if (beat > SNOOP_DATA_BOUND) bound_late++;
    if (resp > bound_resp_max) bound_resp_max = resp;
    if (beat > bound_beat_max) begin
      bound_beat_max = beat;
      bound_worst = $sformatf("run %0d (%s, steps %s, delay %0d, refills %0d), snoop %0d of %s at +%0d", rank_runs,
                              title, rank_steps_text(steps), delay, refills, i, rank_label(lines, order[i]), beat);
    end
  end
  $display("  %0d of %0d copies sent to the home after the first snoop was accepted", copies_late, copies);
  bound_runs++;

  // Return the lines
  snoop_bound_check = 1'b1;
  wait_quiet();
  flush_check();
  touched.delete();
  lim_dat = 8;
  lim_rsp = 8;
endtask

// Order the held and partial steps of a directed case
// With `interleave` each line's H step follows its P step, otherwise every P
// step comes first in `partial_order` and the H steps follow in `held_order`.
function automatic void rank_order_steps(int partial_order[$], int held_order[$], bit interleave,
                                         output rank_step_t steps[$]);
  steps.delete();
  if (interleave) begin
    foreach (partial_order[i]) begin
      steps.push_back('{partial_order[i], 1'b0});
      steps.push_back('{partial_order[i], 1'b1});
    end
  end else begin
    foreach (partial_order[i]) steps.push_back('{partial_order[i], 1'b0});
    foreach (held_order[i]) steps.push_back('{held_order[i], 1'b1});
  end
endfunction

// Run the directed cases of lines in one set, snooped in line order
// Hart `owner[i]` pushes the copy of line i, and `writer[i]` makes its
// partial entry. Partial entries sit on bytes 0 to 3 of doubleword 3 and the
// held entries on bytes 4 to 7.
task automatic rank_sweep(string mode, int owner[4], int writer[4], int loader, int delays);
  rank_line_t lines[$];
  rank_step_t steps[$];
  int snoop_order[$];
  int reverse_order[$];
  int partial_order[$];
  int held_order[$];
  logic ops[$];
  int gaps[$];
  string title;
  string partial_text;
  string held_text;
  int refill_list[$] = '{-1, 0, 1, 2, 3, 4, 5};
  for (int op = 0; op < 2; op++)
    for (int ways = 3; ways <= 4; ways++)
      for (int partial_reverse = 1; partial_reverse >= 0; partial_reverse--)
        for (int held = 0; held < 3; held++)
          foreach (refill_list[r])
            for (int delay = 0; delay < delays; delay++) begin
              lines.delete();
              snoop_order.delete();
              reverse_order.delete();
              ops.delete();
              gaps.delete();
              for (int i = 0; i < ways; i++) begin
                lines.push_back('{ln(20000 + 8 * rank_runs + i, 40), owner[i], writer[i], 3, 8'h01 << i, 8'hf0});
                snoop_order.push_back(i);
                reverse_order.push_front(i);
                ops.push_back(op[0]);
                gaps.push_back(0);
              end
              partial_order = partial_reverse ? reverse_order : snoop_order;
              held_order = held == 1 ? snoop_order : reverse_order;
              rank_order_steps(partial_order, held_order, held == 2, steps);
              partial_text = "in snoop order";
              if (partial_reverse) partial_text = "reverse";
              held_text = "after, reverse";
              if (held == 1) held_text = "after, in snoop order";
              if (held == 2) held_text = "interleaved";
              title = $sformatf("%s, op %0d, %0d ways, partial %s, held %s", mode, op, ways, partial_text, held_text);
              rank_run(title, lines, steps, snoop_order, ops, gaps, delay, refill_list[r], loader,
                       ln(20000 + 8 * rank_runs + 7, 100));
            end
endtask

// Sweep the lines of hart 0 with its own partial entries
task automatic test_snoop_rank();
  bound_start();
  rank_runs = 0;
  rank_sweep("hart 0", '{0, 0, 0, 0}, '{0, 0, 0, 0}, NH - 1, 3);
  bound_finish("snoop_rank");
endtask

// Draw lines, entries and bursts from a named profile
// The lines sit in `sets` sets of a fixed pool, so lines of one set take
// different ways. A line with a copy gets the held entry of its owner and,
// in three runs of four, a partial entry of a random writer before it. The
// steps come in a random order that keeps every line's P step first.
task automatic rank_random_run(rank_profile_t p);
  rank_line_t lines[$];
  rank_step_t steps[$];
  rank_step_t pending[$];
  int order[$];
  logic ops[$];
  int gaps[$];
  int pool[$] = '{44, 45, 46};
  int count = p.copies + p.dirty;
  int bank = $urandom_range(7, 0);
  int pick;
  int delay;
  int refills;
  for (int i = 0; i < count; i++) begin
    rank_line_t l;
    l.line = ln(30000 + 8 * rank_runs + i, pool[$urandom_range(p.sets - 1, 0)]);
    l.owner = i < p.copies ? $urandom_range(NH - 1, 0) : -1;
    l.writer = (i >= p.copies || $urandom_range(3, 0) != 0) ? $urandom_range(NH - 1, 0) : -1;
    l.dw = p.one_bank ? bank : $urandom_range(7, 0);
    l.partial_be = 8'($urandom_range(254, 1));
    l.held_be = 8'($urandom_range(255, 1));
    lines.push_back(l);
    order.push_back(i);
  end
  order.shuffle();

  // Shuffle the steps, a line's H step only after its P step
  foreach (lines[i]) begin
    if (lines[i].writer >= 0) pending.push_back('{i, 1'b0});
    else if (lines[i].owner >= 0) pending.push_back('{i, 1'b1});
  end
  while (pending.size() != 0) begin
    pick = $urandom_range(pending.size() - 1, 0);
    steps.push_back(pending[pick]);
    if (!pending[pick].held && lines[pending[pick].index].owner >= 0) pending[pick].held = 1'b1;
    else pending.delete(pick);
  end

  foreach (order[i]) begin
    ops.push_back($urandom_range(1, 0));
    gaps.push_back($urandom_range(p.max_gap, 0));
  end
  delay = $urandom_range(3, 0);
  refills = $urandom_range(2, 0) == 0 ? $urandom_range(4, 0) : -1;
  rank_run($sformatf("profile %s", p.name), lines, steps, order, ops, gaps, delay, refills, $urandom_range(NH - 1, 0),
           ln(30000 + 8 * rank_runs + 7, 100));
endtask

// Draw sets, ways, banks and bursts for a fixed list of named seeds
task automatic test_snoop_bound_random();
  rank_profile_t profiles[$];
  bound_start();
  rank_runs = 0;
  profiles.push_back('{"one_set_one_bank", 17, 1, 1, 4, 0, 0, 16});
  profiles.push_back('{"one_set_mixed_banks", 29, 1, 0, 4, 0, 1, 16});
  profiles.push_back('{"two_sets_one_bank", 41, 2, 1, 4, 0, 0, 16});
  profiles.push_back('{"copies_beside_dirty", 53, 1, 1, 2, 2, 0, 16});
  profiles.push_back('{"three_sets_spaced", 67, 3, 0, 3, 1, 2, 16});
  profiles.push_back('{"six_lines_one_set", 79, 1, 1, 4, 2, 1, 16});
  foreach (profiles[i]) begin
    rank_profile_max = 0;
    void'($urandom(profiles[i].seed + 1000 * (seed - 1)));
    $display("[%0d] profile %s, seed %0d", cyc, profiles[i].name, profiles[i].seed + 1000 * (seed - 1));
    for (int r = 0; r < profiles[i].runs; r++) rank_random_run(profiles[i]);
    $display("[%0d] profile %s: second beat at most +%0d", cyc, profiles[i].name, rank_profile_max);
  end
  bound_finish("snoop_bound_random");
endtask

`DIR_TEST(snoop_rank)
`DIR_TEST(snoop_bound_random)

`ifdef RBH_DIR_SMT2

// Sweep the lines of hart 1 with loads from hart 0
task automatic test_snoop_rank_hart1();
  bound_start();
  rank_runs = 0;
  rank_sweep("hart 1", '{1, 1, 1, 1}, '{1, 1, 1, 1}, 0, 3);
  bound_finish("snoop_rank_hart1");
endtask

// Put the partial entries of one hart under the transaction of the other
task automatic test_snoop_rank_both_harts();
  bound_start();
  rank_runs = 0;
  rank_sweep("copies of hart 0, partial by hart 1", '{0, 0, 0, 0}, '{1, 1, 1, 1}, 1, 2);
  rank_sweep("copies of hart 1, partial by hart 0", '{1, 1, 1, 1}, '{0, 0, 0, 0}, 0, 2);
  rank_sweep("copies of both harts, partial by the other", '{0, 1, 0, 1}, '{1, 0, 1, 0}, 1, 2);
  bound_finish("snoop_rank_both_harts");
endtask

`DIR_TEST(snoop_rank_hart1)
`DIR_TEST(snoop_rank_both_harts)

`endif
