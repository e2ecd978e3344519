// Hit under miss

// Load hits answered while misses of the same hart wait for their refills
task automatic test_load_hit_under_miss();
  logic [37:0] lines[$];
  begin_test();
  for (int i = 0; i < 16; i++) lines.push_back(ln(5, i * 7));
  fill_lines(lines, 1);
  if (NH > 1) fill_lines(lines, 0, 1);

  for (int tx = 0; tx < 2; tx++) begin
    logic [37:0] missing[2] = '{ln(6 + tx, 7), ln(6 + tx, 40)};
    int misses[$];
    int hits[$];
    int commits = commit_log[0].size();
    longint start;
    longint e;
    int t;

    // Hold the refills of two misses, one of them with a secondary miss
    $display("[%0d] %s misses held", cyc, tx ? "transactional" : "plain");
    if (tx) txn(0, `RBH_CMD_TBEGIN);
    hold_reads = 1;
    misses.push_back(load(0, ad(missing[0], 1), 8'hff, tx));
    misses.push_back(load(0, ad(missing[1], 2), 8'hff, tx));
    misses.push_back(load(0, ad(missing[0], 5), 8'h0f, tx));
    wait_req(`RBH_REQ_READ_SHARED, missing[0]);
    wait_req(`RBH_REQ_READ_SHARED, missing[1]);

    // Send spaced and back-to-back hits, one of them to the set of a miss
    for (int h = 0; h < NH; h++) begin
      ld_lat_max[h] = 0;
      ld_lat_min[h] = 1000;
    end
    check_hit_latency = 1'b1;
    start = cyc + 2;
    for (int i = 0; i < 48; i++) begin
      longint at = start + i + (i < 16 ? 3 * i : 48);
      hits.push_back(load(0, ad(lines[i % 16], i % 8), rnd_be(), tx, 0, at));
      if (NH > 1) hits.push_back(load(NH - 1, ad(lines[(i + 5) % 16], (i + 3) % 8), rnd_be(), 0, 0, at));
    end
    foreach (hits[i]) wait_done(hits[i]);
    check_hit_latency = 1'b0;

    // The misses are still waiting, so every hit was answered under them
    foreach (misses[i])
      check(!rsp_cycle.exists(misses[i]), $sformatf("miss %0d answered while its refill was held", i));
    if (NH > 1 && ld_lat_max[NH - 1] > ld_lat_max[0]) ld_lat_max[0] = ld_lat_max[NH - 1];
    if (NH > 1 && ld_lat_min[NH - 1] < ld_lat_min[0]) ld_lat_min[0] = ld_lat_min[NH - 1];
    $display("[%0d] %0d hits answered in %0d to %0d cycles", cyc, hits.size(), ld_lat_min[0], ld_lat_max[0]);
    measure(tx ? "load_to_use_under_tx_miss" : "load_to_use_under_miss", $sformatf("%0d", ld_lat_max[0]), "3",
            ld_lat_max[0] == 3 && ld_lat_min[0] == 3);

    // Release the refills and close the transaction
    release_reads();
    foreach (misses[i]) wait_done(misses[i]);
    if (tx) begin
      t = command(0, `RBH_CMD_TCOMMIT);
      wait_commit(0, commits, e);
    end
    wait_quiet();
  end

  flush_check();
  end_checks();
endtask
