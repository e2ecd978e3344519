// Tests for added cover points

// Snoops of both kinds two cycles after a commit or abort event
task automatic test_cover_event_snoop_late();
  int lat;
  for (int aborting = 0; aborting < 2; aborting++)
    for (int write_set = 0; write_set < 2; write_set++) begin
      event_latency(aborting, write_set, lat);
      for (int op = 0; op < 2; op++) event_snoop_run(aborting, write_set, op, 2, lat);
    end
endtask

`DIR_TEST(cover_event_snoop_late)

// Capacity or uncacheable aborts swept across a second abort source
localparam int PAIR_SNOOP = 0;
localparam int PAIR_IRQ = 1;
localparam int PAIR_TABORT = 2;
localparam int PAIR_NEST = 3;
localparam int PAIR_UNCACHE = 4;
localparam int PAIR_CAPACITY = 5;

int pair_runs = 0;

task automatic pair_sweep_run(int internal, int other, int delay);
  string names[6] = '{"snoop", "irq", "TABORT", "nesting", "uncacheable", "capacity"};
  logic [2:0] causes[6] = '{`RBH_CAUSE_CONFLICT, `RBH_CAUSE_INTERRUPT, `RBH_CAUSE_EXPLICIT,
                            `RBH_CAUSE_NESTING, `RBH_CAUSE_UNCACHE, `RBH_CAUSE_CAPACITY};
  logic [37:0] lines[6];
  logic [7:0] codes[6];
  int set = 16 + pair_runs % 96;
  logic [37:0] x = ln(912, (set + 64) % 128);
  logic [37:0] m = ln(910, set);
  logic [37:0] u = ln(913, set);
  logic [37:0] w[$];
  abort_rec_t r;
  longint arrive;
  longint at;
  longint irq_at = -1;
  bit known;
  int t;
  pair_runs++;
  $display("[%0d] abort pair run: %s with %s at %0d cycles", cyc, names[internal], names[other], delay);
  begin_test();
  for (int i = 0; i < 8; i++) w.push_back(ln(900 + i, set));
  fill_lines('{x});
  if (internal == PAIR_CAPACITY) fill_lines(w);

  // Build the read set, and a full write set for a capacity miss
  txn(0, `RBH_CMD_TBEGIN);
  t = load(0, ad(x, 0), 8'hff, 1);
  if (internal == PAIR_CAPACITY) foreach (w[i]) t = store(0, ad(w[i], 0), rnd64(), 8'hff, 1);
  wait_core();
  if (other == PAIR_NEST) nest(14);
  tick(4);

  // Present the second source at a fixed cycle and the internal one around it
  lines = '{x, '0, '0, '0, u, m};
  codes = '{8'h00, 8'h00, 8'h5c, 8'h00, 8'h00, 8'h00};
  abort_any_ok[0] = 1'b1;
  arrive = cyc + 14;
  at = arrive + delay;
  case (other)
    PAIR_SNOOP: void'(snoop_send(`RBH_SNP_INVALIDATE, x, arrive - 2));
    PAIR_IRQ: irq_at = arrive;
    PAIR_TABORT: t = command(0, `RBH_CMD_TABORT, 8'h5c, arrive);
    PAIR_NEST: t = command(0, `RBH_CMD_TBEGIN, 0, arrive);
    default: t = store(0, ad(u, 1), rnd64(), 8'hff, 1, 1, arrive);
  endcase
  if (internal == PAIR_CAPACITY) t = load(0, ad(m, 0), 8'hff, 1, 0, at);
  else t = load(0, ad(u, 3), 8'hff, 1, 1, at);
  if (irq_at >= 0) begin
    until_cycle(irq_at);
    irq[0] = 1'b1;
    tick();
    irq[0] = 1'b0;
  end

  // Either source may win, and the event must carry that source's line and code
  wait_abort(0, 0, r, 3000);
  wait_quiet();
  abort_any_ok[0] = 1'b0;
  check(abort_log[0].size() == 1, "not exactly one abort event");
  known = 0;
  foreach (causes[i])
    if ((i == internal || i == other) && r.cause == causes[i])
      known = r.line == lines[i] && r.code == codes[i];
  check(known, $sformatf("abort cause %0d code %h line %h fits neither source", r.cause, r.code, r.line));
  txn(0, `RBH_CMD_TACK);
  flush_check();
  end_checks();
endtask

task automatic test_cover_abort_pairs();
  int others[5] = '{PAIR_SNOOP, PAIR_IRQ, PAIR_TABORT, PAIR_NEST, PAIR_UNCACHE};
  foreach (others[i]) begin
    for (int delay = -8; delay <= 1; delay++) begin
      if (others[i] != PAIR_UNCACHE) pair_sweep_run(PAIR_UNCACHE, others[i], delay);
      pair_sweep_run(PAIR_CAPACITY, others[i], delay);
    end
  end
endtask

`DIR_TEST(cover_abort_pairs)

// Clean copy pushed into the last free write-back-buffer entry
function automatic int writebacks_open();
  int n = 0;
  foreach (wb_ids[i]) if (wb_ids[i].busy) n++;
  return n;
endfunction

task automatic test_cover_clean_copy_wbuf_full();
  logic [37:0] y = ln(1600, 40);
  logic [37:0] dirty_lines[$];
  logic [37:0] misses[$];
  logic [511:0] prior;
  longint e;
  int plain;
  int tx_store;
  int t;
  begin_test();
  for (int w = 0; w < 8; w++) dirty_lines.push_back(ln(1601 + w, 41));
  for (int w = 0; w < 7; w++) misses.push_back(ln(1610 + w, 41));
  fill_lines(dirty_lines, 1);

  // Park a plain and then a transactional store on an absent line
  $display("[%0d] plain and transactional store parked on line %h", cyc, y);
  hold_reads = 1;
  hold_wb_acks = 1;
  plain = store(0, ad(y, 0), rnd64(), 8'hff);
  wait_req(`RBH_REQ_READ_UNIQUE, y);
  txn(0, `RBH_CMD_TBEGIN);
  tx_store = store(0, ad(y, 2), rnd64(), 8'hff, 1);
  wait_accepted(tx_store);

  // Fill seven entries with write-backs of dirty victims
  $display("[%0d] seven misses evict dirty lines of set 41", cyc);
  foreach (misses[i]) t = load(0, ad(misses[i], 0), 8'hff, 1);
  for (int i = 0; i < 500 && writebacks_open() < 7; i++) tick();
  tick(20);
  check(writebacks_open() == 7, $sformatf("%0d write-backs open before the refill, expected 7",
                                          writebacks_open()));

  // Refill the line so that the woken transactional store pushes its clean copy
  $display("[%0d] refill of line %h released", cyc, y);
  release_line(y, cyc + 1);
  wait_done(plain);
  wait_done(tx_store);
  prior = arch_line(y);
  wait_req(`RBH_REQ_WB_KEEP, y);
  tick(4);
  check(writebacks_open() == 8, $sformatf("%0d write-backs open after the clean copy, expected 8",
                                          writebacks_open()));

  // Drain the buffer, finish the misses and commit
  release_wb_acks();
  release_reads();
  wait_core();
  txn(0, `RBH_CMD_TCOMMIT);
  wait_commit(0, 0, e);
  wait_quiet();
  t = find_wb(`RBH_REQ_WB_KEEP, y);
  check(t >= 0 && wb_log[t].data == prior, "clean copy missing or not the line before the transactional store");
  for (int d = 0; d < 8; d++) t = load(0, ad(y, d));
  wait_quiet();
  flush_check();
  end_checks();
endtask

`DIR_TEST(cover_clean_copy_wbuf_full)
