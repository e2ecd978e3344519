// Way reuse after a snoop reads a clean copy

// Reuse the way of a snooped clean copy while its older entries may still wait
// Lines Y1 to Y3 and X are dirty and get a byte store each on bank 3 before
// the transaction, while loads of line E keep bank 3 busy. Transactional
// stores push the copies of Y1, Y2, Y3 and X. A SnpInvalidate of Y1 aborts
// the hart, and the snoop of X comes `distance` cycles later and finds X
// invalid. Ways 1 to 7 of X's set hold lines Z1 to Z7, so a store to a new
// line Y of that set (`reuse`) can only refill X's way. Without `reuse` the
// store goes to Z1. A load of Y's doubleword 3 and the flush then compare Y
// and X with the model.
task automatic copy_way_reuse_run(int h, int distance, int offset, bit reuse);
  logic [37:0] lines[$];
  logic [37:0] others[$];
  logic [37:0] x;
  logic [37:0] y;
  logic [37:0] e;
  abort_rec_t r;
  longint start;
  int aborts;
  int sy;
  int sx;
  int t;
  int id;

  // Pick lines of sets 20 to 24
  id = 200 * h + 100 * reuse + 10 * distance + offset;
  e = ln(9000 + id, 20);
  for (int i = 0; i < 4; i++) lines.push_back(ln(10000 + 8 * id + i, 21 + i));
  x = lines[3];
  for (int i = 0; i < 7; i++) others.push_back(ln(20000 + 8 * id + i, 24));
  y = ln(30000 + id, 24);
  $display("[%0d] copy way reuse: hart %0d distance %0d offset %0d reuse %0d x %h y %h", cyc, h, distance,
           offset, reuse, x, y);
  begin_test();

  // Fill X's set behind X
  fill_lines('{lines[0], lines[1], lines[2], lines[3], e}, 1, h);
  fill_lines(others, 1, h);

  // Leave partial entries on bank 3 behind a stream of loads
  start = cyc + 10;
  for (int i = 0; i < 4; i++) t = store(h, ad(lines[i], 3), rnd64(), 8'h01 << i, 0, 0, start + i);
  for (int i = 0; i < 60; i++) t = load(h, ad(e, 3), 8'hff, 0, 0, start + 1);

  // Push the four clean copies
  t = command(h, `RBH_CMD_TBEGIN, 0, start + 5);
  for (int i = 0; i < 4; i++) t = store(h, ad(lines[i], 5), rnd64(), 8'hff, 1, 0, start + 8 + i);

  // Abort on Y1 and snoop X after it
  aborts = abort_log[h].size();
  abort_any_ok[h] = 1'b1;
  sy = snoop_send(`RBH_SNP_INVALIDATE, lines[0], start + 13);
  sx = snoop_send(`RBH_SNP_INVALIDATE, x, start + 13 + distance);
  wait_abort(h, aborts, r);
  t = command(h, `RBH_CMD_TACK, 0, 0);

  // Store into X's set while X's entry may still wait
  if (reuse) t = store(h, ad(y, 6), rnd64(), 8'hff, 0, 0, start + offset);
  else t = store(h, ad(others[0], 6), rnd64(), 8'hff, 0, 0, start + offset);
  wait_snoop(sy);
  wait_snoop(sx);
  tick(40);
  check_snoop(snoops[sx], `RBH_ST_I, 1, arch_line(x), "clean copy after the abort");
  abort_any_ok[h] = 1'b0;

  // Read Y back and compare memory
  t = load(h, ad(y, 3), 8'hff, 0, 0, 0);
  wait_quiet();
  flush_check();
  touched.delete();
endtask

// Sweep the snoop distance and the store time on every hart
task automatic test_snoop_copy_way_reuse();
  for (int h = 0; h < NH; h++)
    for (int reuse = 0; reuse < 2; reuse++)
      for (int distance = 2; distance <= 6; distance += 2)
        for (int offset = 18; offset <= 34; offset += 4) copy_way_reuse_run(h, distance, offset, reuse);
  end_checks();
endtask

`DIR_TEST(snoop_copy_way_reuse)
