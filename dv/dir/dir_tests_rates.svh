// Same-doubleword streams and miss bursts

localparam int SAME_DW_PAIRS = 600;
localparam int STREAM_FULL = 0;
localparam int STREAM_ROTATE = 1;
localparam int STREAM_HALVES = 2;

function automatic string hart_suffix(int h);
  return NH > 1 ? $sformatf("_h%0d", h) : "";
endfunction

function automatic void rate_info(string name, string value);
  $display("MEASURE %s %s none INFO", name, value);
endfunction

// First of a list of tickets accepted later than planned
function automatic longint first_late(int tickets[$], longint start);
  foreach (tickets[k]) if (acc_cycle[tickets[k]] != start + k) return acc_cycle[tickets[k]];
  return -1;
endfunction

// One hart streams a load and a store of one doubleword in every cycle
task automatic same_dw_stream_run(int h, int kind);
  string names[3] = '{"full", "rotate", "halves"};
  string label = {"same_dw_", names[kind], hart_suffix(h)};
  logic [37:0] line = ln(1400 + kind, 37);
  logic [43:0] addr = ad(line, 5);
  int ld_tickets[$];
  int st_tickets[$];
  longint ld_closed_before;
  longint st_closed_before;
  longint ld_closed;
  longint st_closed;
  longint start;
  longint ld_last = 0;
  longint st_last = 0;
  int t;
  begin_test();

  // Make the line unique with a store and let the miss finish
  t = store(h, addr, rnd64(), 8'hff);
  wait_done(t, 2000);
  wait_quiet();
  $display("[%0d] %s: line %h unique, stream of %0d loads and %0d stores on hart %0d", cyc, label, line,
           SAME_DW_PAIRS, SAME_DW_PAIRS, h);

  // Queue one load and one store for every cycle
  start = cyc + 4;
  for (int k = 0; k < SAME_DW_PAIRS; k++) begin
    logic [7:0] st_be = 8'hff;
    logic [7:0] ld_be = 8'hff;
    if (kind == STREAM_ROTATE) begin
      st_be = 8'h01 << (k % 8);
      ld_be = 8'h01 << ((k + 3) % 8);
    end else if (kind == STREAM_HALVES) begin
      st_be = 8'h0f;
      ld_be = 8'hf0;
    end
    st_tickets.push_back(store(h, addr, rnd64(), st_be, 0, 0, start + k));
    ld_tickets.push_back(load(h, addr, ld_be, 0, 0, start + k));
  end
  ld_closed_before = ld_stall_cycles[h];
  st_closed_before = st_stall_cycles[h];
  wait_core(SAME_DW_PAIRS * 20);
  ld_closed = ld_stall_cycles[h] - ld_closed_before;
  st_closed = st_stall_cycles[h] - st_closed_before;

  // Count the cycles the stream took
  foreach (ld_tickets[k]) if (acc_cycle[ld_tickets[k]] > ld_last) ld_last = acc_cycle[ld_tickets[k]];
  foreach (st_tickets[k]) if (acc_cycle[st_tickets[k]] > st_last) st_last = acc_cycle[st_tickets[k]];
  $display("[%0d] %s: first late load accepted in cycle %0d, first late store in cycle %0d (stream from %0d)",
           cyc, label, first_late(ld_tickets, start), first_late(st_tickets, start), start);
  measure({label, "_load_closed"}, $sformatf("%0d", ld_closed), "0", ld_closed == 0);
  measure({label, "_store_closed"}, $sformatf("%0d", st_closed), "0", st_closed == 0);
  rate_info({label, "_load_rate"}, $sformatf("%.4f", real'(SAME_DW_PAIRS) / real'(ld_last - start + 1)));
  rate_info({label, "_store_rate"}, $sformatf("%.4f", real'(SAME_DW_PAIRS) / real'(st_last - start + 1)));

  // Read the doubleword back and compare memory with the model
  t = load(h, addr);
  wait_done(t, 2000);
  flush_check();
  end_checks();
endtask

// Run every hart in turn, the other hart idle
task automatic same_dw_stream(int kind);
  for (int h = 0; h < NH; h++) same_dw_stream_run(h, kind);
endtask

task automatic test_same_dw_stream_full();
  same_dw_stream(STREAM_FULL);
endtask

task automatic test_same_dw_stream_rotate();
  same_dw_stream(STREAM_ROTATE);
endtask

task automatic test_same_dw_stream_halves();
  same_dw_stream(STREAM_HALVES);
endtask

// Reads sent for a list of lines, oldest first
function automatic void read_cycles(logic [37:0] lines[$], ref longint at[$]);
  bit mine[logic [37:0]];
  at.delete();
  foreach (lines[i]) mine[lines[i]] = 1'b1;
  foreach (req_log[j])
    if (mine.exists(req_log[j].line) &&
        (req_log[j].op == `RBH_REQ_READ_SHARED || req_log[j].op == `RBH_REQ_READ_UNIQUE))
      at.push_back(req_log[j].cycle);
  at.sort();
endfunction

// Misses to different absent sets on consecutive cycles, stores every third
// cycle when mixed, then the first 16 reads timed against the first acceptance
task automatic miss_burst(int h, int count, bit mixed, int base, output longint first, output longint last,
                          output longint gap, output int reads);
  logic [37:0] lines[$];
  int tickets[$];
  longint at[$];
  longint acc_first = -1;
  longint acc_last = -1;
  longint start;
  int stores = 0;
  begin_test();
  lim_req = 15;
  read_lat = 60;
  while (crd_req < 15) tick();
  start = cyc + 3;

  // Queue the misses
  for (int i = 0; i < count; i++) begin
    lines.push_back(ln(base + i, (i * 5 + 2) % 128));
    if (mixed && i % 3 == 1) begin
      tickets.push_back(store(h, ad(lines[i], i % 8), rnd64(), 8'hff, 0, 0, start + i));
      stores++;
    end else begin
      tickets.push_back(load(h, ad(lines[i], i % 8), 8'hff, 0, 0, start + i));
    end
  end
  $display("[%0d] %0d misses on hart %0d (%0d stores) from cycle %0d, home latency %0d", cyc, count, h, stores,
           start, read_lat);
  wait_quiet(20000);

  // Time the reads against the first acceptance
  foreach (tickets[i]) if (acc_first < 0 || acc_cycle[tickets[i]] < acc_first) acc_first = acc_cycle[tickets[i]];
  foreach (tickets[i]) if (acc_cycle[tickets[i]] > acc_last) acc_last = acc_cycle[tickets[i]];
  $display("[%0d] %0d misses accepted over %0d cycles", cyc, count, acc_last - acc_first + 1);
  read_cycles(lines, at);
  reads = at.size();
  check(reads == count, $sformatf("%0d reads for %0d misses to different lines", reads, count));
  first = -1;
  last = -1;
  gap = -1;
  if (at.size() >= 16) begin
    first = at[0] - acc_first;
    last = at[15] - acc_first;
    gap = 0;
    for (int i = 1; i < 16; i++) if (at[i] - at[i - 1] > gap) gap = at[i] - at[i - 1];
  end
  $display("[%0d] first miss accepted in cycle %0d, reads sent in cycles %0d to %0d", cyc, acc_first,
           at.size() != 0 ? at[0] : -1, at.size() != 0 ? at[at.size() - 1] : -1);
  for (int i = 1; i < at.size(); i++)
    if (at[i] - at[i - 1] > 1) $display("  read %0d sent %0d cycles after the one before", i, at[i] - at[i - 1]);

  read_lat = 3;
  lim_req = 8;
  flush_check();
  end_checks();
endtask

// Sixteen misses alone, then the burst, on every hart
task automatic miss_burst_test(string name, int count, bit mixed);
  longint first;
  longint last;
  longint gap;
  longint alone_first;
  longint alone_last;
  longint alone_gap;
  longint gap_target;
  int reads;
  for (int h = 0; h < NH; h++) begin
    string label = {name, hart_suffix(h)};
    miss_burst(h, 16, mixed, 1500, alone_first, alone_last, alone_gap, reads);
    $display("[%0d] %s: 16 misses alone send reads %0d to %0d cycles after the first acceptance, largest gap %0d",
             cyc, label, alone_first, alone_last, alone_gap);
    miss_burst(h, count, mixed, 1600, first, last, gap, reads);
    rate_info({label, "_first_read"}, $sformatf("%0d", first));
    rate_info({label, "_sixteenth_read"}, $sformatf("%0d", last));

    // A store miss sends its read sooner than a load miss, so in the mixed
    // burst the reads of the first sixteen are spaced as with them alone.
    gap_target = mixed ? alone_gap : 1;
    measure({label, "_read_gap"}, $sformatf("%0d", gap), $sformatf("%0d", gap_target),
            gap >= 1 && gap <= gap_target);
    measure({label, "_sixteenth_read_delay"}, $sformatf("%0d", last), $sformatf("%0d", alone_last),
            last >= 0 && last <= alone_last);
  end
endtask

task automatic test_miss_burst_20();
  miss_burst_test("miss_burst_20", 20, 0);
endtask

task automatic test_miss_burst_32();
  miss_burst_test("miss_burst_32", 32, 0);
endtask

task automatic test_miss_burst_mixed();
  miss_burst_test("miss_burst_mixed", 24, 1);
endtask

`DIR_TEST(same_dw_stream_full)
`DIR_TEST(same_dw_stream_rotate)
`DIR_TEST(same_dw_stream_halves)
`DIR_TEST(miss_burst_20)
`DIR_TEST(miss_burst_32)
`DIR_TEST(miss_burst_mixed)
