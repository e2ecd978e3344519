// Tests for coverage gaps

// Both snoop kinds against a line in I, S, E and M
task automatic test_cover_snoop_states();
  logic ops[2] = '{`RBH_SNP_SHARED, `RBH_SNP_INVALIDATE};
  snoop_rec_t sr;
  int t;
  begin_test();
  foreach (ops[k]) begin
    logic [37:0] absent = ln(200 + 4 * k, 40);
    logic [37:0] shared = ln(201 + 4 * k, 41);
    logic [37:0] exclusive = ln(202 + 4 * k, 42);
    logic [37:0] modified = ln(203 + 4 * k, 43);
    logic [1:0] kept = ops[k] == `RBH_SNP_SHARED ? `RBH_ST_S : `RBH_ST_I;
    logic [511:0] value;

    // Bring the lines in, one of them granted shared
    grant_shared[shared] = 1'b1;
    fill_lines('{shared, exclusive, modified});
    t = store(0, ad(modified, 2), rnd64(), 8'hff);
    wait_quiet();
    grant_shared.delete(shared);

    // Snoop each state and compare with the snoop answer table
    snoop_now(ops[k], absent, sr);
    check_snoop(sr, `RBH_ST_I, 0, '0, "absent");
    snoop_now(ops[k], shared, sr);
    check_snoop(sr, kept, 0, '0, "shared");
    snoop_now(ops[k], exclusive, sr);
    check_snoop(sr, kept, 0, '0, "exclusive");
    value = arch_line(modified);
    snoop_now(ops[k], modified, sr);
    check_snoop(sr, kept, 1, value, "modified");

    // Load every line again and check the values
    t = load(0, ad(shared, 0));
    t = load(0, ad(exclusive, 0));
    t = load(0, ad(modified, 2));
    wait_quiet();
  end
  flush_check();
  end_checks();
endtask

`DIR_TEST(cover_snoop_states)

// A ninth line in a set of eight dirty lines evicts one with a WriteBack
task automatic test_cover_dirty_eviction();
  logic [37:0] lines[$];
  logic [37:0] extra = ln(308, 44);
  int released = 0;
  int t;
  begin_test();
  for (int i = 0; i < 8; i++) lines.push_back(ln(300 + i, 44));
  fill_lines(lines, 1);

  // Bring in the ninth line and let the eviction finish
  t = load(0, ad(extra, 0));
  wait_done(t);
  wait_quiet();
  foreach (lines[i]) released += count_req(`RBH_REQ_WB_RELEASE, lines[i]);
  check(released == 1, $sformatf("%0d WriteBacks for one dirty eviction", released));
  check(count_req(`RBH_REQ_EVICT, extra) == 0 && count_req(`RBH_REQ_WB_RELEASE, extra) == 0,
        "the new line was evicted");

  // Read every line back and compare memory with the model
  foreach (lines[i]) t = load(0, ad(lines[i], 1));
  wait_quiet();
  flush_check();
  end_checks();
endtask

`DIR_TEST(cover_dirty_eviction)
