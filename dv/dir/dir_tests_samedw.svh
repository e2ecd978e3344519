// Loads and stores of one doubleword

// Byte enables of the stream accesses by pattern
// Pattern 0 uses full doublewords, 1 rotates byte stores with byte loads three
// bytes ahead, and 2 stores bytes 0 to 3 while it loads bytes 4 to 7.
function automatic logic [7:0] samedw_store_be(int pattern, int k);
  case (pattern)
    0: return 8'hff;
    1: return 8'h01 << (k % 8);
    default: return 8'h01 << (k % 4);
  endcase
endfunction

function automatic logic [7:0] samedw_load_be(int pattern, int k);
  case (pattern)
    0: return 8'hff;
    1: return 8'h01 << ((k + 3) % 8);
    default: return 8'h10 << (k % 4);
  endcase
endfunction

// First slot accepted after its planned cycle, or the stream length when none
function automatic int samedw_first_late(int tickets[$], longint start);
  foreach (tickets[k]) if (acc_cycle[tickets[k]] != start + k) return k;
  return tickets.size();
endfunction

// Cycles from the first to the last closed cycle of a port
function automatic longint samedw_closed_span(int tickets[$]);
  longint first = -1;
  longint last = -1;
  for (int k = 1; k < tickets.size(); k++) begin
    if (acc_cycle[tickets[k]] - acc_cycle[tickets[k - 1]] > 1) begin
      if (first < 0) first = acc_cycle[tickets[k - 1]] + 1;
      last = acc_cycle[tickets[k]] - 1;
    end
  end
  return first < 0 ? 0 : last - first + 1;
endfunction

// Present a load and a store of one doubleword in every cycle
// The snoop, when asked for, takes a dirty line of another set in mid-stream,
// so its line read refuses one load of the stream.
task automatic samedw_run(int h, int pattern, bit with_snoop, int slack);
  localparam int N = 600;
  logic [37:0] lines[$];
  logic [43:0] addr;
  int ld_tickets[$];
  int st_tickets[$];
  longint start;
  longint ld_last;
  longint st_last;
  longint ld_closed;
  longint st_closed;
  longint ld_span;
  longint st_span;
  string name;
  string kinds[3] = '{"full", "rotate", "split"};
  snoop_rec_t r;
  int seq = -1;
  begin_test();
  lines.push_back(ln(1400 + pattern + 20 * h, 21));
  lines.push_back(ln(1410 + pattern + 20 * h, 86));
  fill_lines(lines, 1, h);
  addr = ad(lines[0], 5);
  start = cyc + 4;

  // Queue the stream, store and load in each cycle
  for (int k = 0; k < N; k++) begin
    st_tickets.push_back(store(h, addr, rnd64(), samedw_store_be(pattern, k), 0, 0, start + k));
    ld_tickets.push_back(load(h, addr, samedw_load_be(pattern, k), 0, 0, start + k));
  end
  if (with_snoop) seq = snoop_send(`RBH_SNP_SHARED, lines[1], start + N / 3);
  $display("[%0d] hart %0d, pattern %0d, %0d loads and %0d stores from cycle %0d%s", cyc, h, pattern, N, N,
           start, with_snoop ? ", snoop in mid-stream" : "");
  ld_closed = ld_stall_cycles[h];
  st_closed = st_stall_cycles[h];
  wait_core(N * 8);
  ld_closed = ld_stall_cycles[h] - ld_closed;
  st_closed = st_stall_cycles[h] - st_closed;
  if (with_snoop) begin
    wait_snoop(seq);
    r = snoops[seq];
    check(r.has_data, "snoop of the dirty line returned no data");
  end

  // Compare the last acceptance of each port with the stream length
  ld_last = last_accepted(ld_tickets);
  st_last = last_accepted(st_tickets);
  $display("[%0d] last load accepted in cycle %0d, last store in cycle %0d", cyc, ld_last, st_last);
  name = {"same_dw_", kinds[pattern]};
  if (with_snoop) name = {name, "_snoop"};
  name = {name, hart_suffix(h)};
  measure({name, "_load_cycles"}, $sformatf("%0d", ld_last - start + 1), $sformatf("%0d", N + slack),
          ld_last - start + 1 <= N + slack);
  measure({name, "_store_cycles"}, $sformatf("%0d", st_last - start + 1), $sformatf("%0d", N + slack),
          st_last - start + 1 <= N + slack);

  // Check that the ports closed only after the snoop and for at most the slack
  if (with_snoop) begin
    check(samedw_first_late(ld_tickets, start) >= N / 3 && samedw_first_late(st_tickets, start) >= N / 3,
          $sformatf("%s: load slot %0d or store slot %0d accepted late, before the snoop was sent", name,
                    samedw_first_late(ld_tickets, start), samedw_first_late(st_tickets, start)));
    ld_span = samedw_closed_span(ld_tickets);
    st_span = samedw_closed_span(st_tickets);
    $display("[%0d] %s: snoop accepted in cycle %0d, ports closed %0d and %0d cycles within spans of %0d and %0d",
             cyc, name, r.sent, ld_closed, st_closed, ld_span, st_span);
    measure({name, "_load_closed"}, $sformatf("%0d", ld_closed), $sformatf("%0d", slack), ld_closed <= slack);
    measure({name, "_store_closed"}, $sformatf("%0d", st_closed), $sformatf("%0d", slack), st_closed <= slack);
  end
  flush_check();
  end_checks();
endtask

task automatic test_same_dw_stream();
  for (int pattern = 0; pattern < 3; pattern++) samedw_run(0, pattern, 0, 0);
endtask

// Let a snoop line read refuse one load of the stream
// The held stores and replayed loads that follow must drain, so the stream
// may take at most 8 cycles more than its length. Each hart streams in turn.
task automatic test_same_dw_replay_drain();
  for (int h = 0; h < NH; h++) for (int pattern = 0; pattern < 2; pattern++) samedw_run(h, pattern, 1, 8);
endtask

`DIR_TEST(same_dw_stream)
`DIR_TEST(same_dw_replay_drain)
