// Top-level tests

  // Address helpers
  function automatic line_t make_line(int set, int tag);
    return {31'(tag), 7'(set)};
  endfunction

  function automatic longint byte_addr(line_t line, int dw);
    return {line, 6'(dw * 8)};
  endfunction

  function automatic bit [63:0] memory_dw(line_t line, int dw);
    line_data_t value = u_home.read_memory(line);
    return value[dw*64+:64];
  endfunction

  // Reset everything and restart the reference model from home memory
  task automatic reset_system(int length = 4, bit first_cycle_requests = 0);
    @(negedge clk);
    rst_n = 0;
    repeat (length) @(posedge clk);
    #1;
    fallback_busy = 0;

    // Present plain requests so that they meet the first cycle after reset
    if (first_cycle_requests) begin
      foreach (cores[i]) begin
        line_t line;
        if (cores[i] == null || cores[i].pool.size() == 0) continue;
        line = cores[i].pool[cores[i].rng.range(0, cores[i].pool.size() - 1)];
        void'(cores[i].issue(1, byte_addr(line, 4), 8'hF0, cores[i].rng.wide(), 0, 0));
        void'(cores[i].issue(0, byte_addr(line, 5), 8'hFF, 0, 0, 0));
      end
    end
    @(negedge clk);

    // Read home memory only here, because a home process woken at the first reset edge can
    // still finish a memory write in that edge
    scoreboard.clear();
    foreach (u_home.memory[line]) scoreboard.base[line] = u_home.memory[line];
    foreach (counter_expect[addr])
      counter_expect[addr] = longint'(memory_dw(line_t'(addr >> 6), int'(addr[5:3])));
    rst_n = 1;
  endtask

  // APB access, returning read data and the error flag
  localparam int APB_WAIT_LIMIT = 16;

  task automatic apb(int c, bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                     output bit err);
    int waits = 0;
    @(negedge clk);
    apb_psel[c] = 1;
    apb_penable[c] = 0;
    apb_pwrite[c] = write;
    apb_paddr[c] = addr;
    apb_pwdata[c] = wdata;
    @(negedge clk);
    apb_penable[c] = 1;

    // Hold the access phase until pready
    @(posedge clk);
    while (!apb_pready[c] && waits < APB_WAIT_LIMIT) begin
      waits++;
      @(posedge clk);
    end
    if (!apb_pready[c])
      fail($sformatf("cache %0d: APB access to 0x%03h not completed after %0d wait states", c, addr,
                     waits));
    rdata = apb_prdata[c];
    err = apb_pslverr[c];
    @(negedge clk);
    apb_psel[c] = 0;
    apb_penable[c] = 0;
  endtask

  task automatic apb_read(int c, bit [11:0] addr, output bit [31:0] rdata);
    bit err;
    apb(c, 0, addr, 0, rdata, err);
    if (err) fail($sformatf("cache %0d: APB read 0x%03h flagged an error", c, addr));
  endtask

  task automatic apb_write(int c, bit [11:0] addr, bit [31:0] wdata);
    bit [31:0] rdata;
    bit err;
    apb(c, 1, addr, wdata, rdata, err);
    if (err) fail($sformatf("cache %0d: APB write 0x%03h flagged an error", c, addr));
  endtask

  // Agent and home jobs
  task automatic agent_job(int agent, int kind, longint addr, bit [7:0] be, bit [63:0] value,
                           int count, int gap, output bit [63:0] result);
    int id = agent == 0 ? gen_agent[0].u_agent.post(kind, addr, be, value, count, gap) :
        gen_agent[1].u_agent.post(kind, addr, be, value, count, gap);
    while (agent == 0 ? !gen_agent[0].u_agent.job_finished.exists(id) :
           !gen_agent[1].u_agent.job_finished.exists(id))
      @(posedge clk);
    result = agent == 0 ? gen_agent[0].u_agent.job_value[id] : gen_agent[1].u_agent.job_value[id];
  endtask

  task automatic agent_load(int agent, longint addr, bit [7:0] be, output bit [63:0] value);
    agent_job(agent, 0, addr, be, 0, 1, 0, value);
  endtask

  task automatic agent_store(int agent, longint addr, bit [7:0] be, bit [63:0] value);
    bit [63:0] unused;
    agent_job(agent, 1, addr, be, value, 1, 0, unused);
  endtask

  task automatic agent_evict(int agent, line_t line);
    bit [63:0] unused;
    agent_job(agent, 2, {line, 6'b0}, 8'hFF, 0, 1, 0, unused);
  endtask

  task automatic agent_random(int agent, int count, int gap);
    bit [63:0] unused;
    agent_job(agent, 3, 0, 0, 0, count, gap, unused);
  endtask

  task automatic home_job(int kind, int port, bit op, line_t line, int dw, bit [7:0] be,
                          bit [63:0] value);
    int id = u_home.post(kind, port, op, line, dw, be, value, AGENT_SOURCE + 4);
    while (!u_home.job_finished.exists(id)) @(posedge clk);
  endtask

  // Snoop one cache as another agent would, line locked at the home
  task automatic home_snoop(int port, bit op, line_t line);
    home_job(0, port, op, line, 0, 0, 0);
  endtask

  // Store through the home after invalidating every holder
  task automatic remote_store(line_t line, int dw, bit [7:0] be, bit [63:0] value);
    home_job(1, 0, 0, line, dw, be, value);
  endtask

  function automatic bit system_busy();
    foreach (cores[i]) if (cores[i] != null && cores[i].outstanding()) return 1;
    if (!gen_agent[0].u_agent.idle() || !gen_agent[1].u_agent.idle()) return 1;
    return !u_home.idle();
  endfunction

  // Wait until the home is idle and no cache has sent anything for a while
  task automatic quiesce(int limit = 40000);
    int waited = 0;
    int quiet = 0;
    u_home.starve_per_10k = 0;
    u_home.credit_gap_percent = 0;
    u_home.send_gap_percent = 0;
    while (quiet < 200) begin
      if (system_busy() || req_valid[1:0] != 0 || rsp_valid[1:0] != 0 || dat_valid[1:0] != 0)
        quiet = 0;
      else quiet++;
      @(posedge clk);
      if (++waited == limit) begin
        fail($sformatf("system not idle after %0d cycles", limit));
        foreach (cores[i]) if (cores[i] != null) cores[i].final_check();
        u_home.final_check();
        end_test();
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // Counters read back through an agent must match the commits
  task automatic check_counters();
    foreach (counter_expect[addr]) begin
      bit [63:0] value;
      agent_load(0, addr, 8'hFF, value);
      if (value != 64'(counter_expect[addr]))
        fail($sformatf("counter 0x%011h reads %0d, %0d increments expected", addr, value,
                       counter_expect[addr]));
      else pass();
    end
  endtask

  task automatic final_checks();
    quiesce();
    foreach (cores[i]) if (cores[i] != null) cores[i].final_check();
    u_home.final_check();
    check_counters();
  endtask

  // Read every doubleword of the pool through an agent, which checks each one
  task automatic sweep_pool();
    line_t lines[$] = gen_agent[0].u_agent.pool;
    int failures = failed;
    foreach (lines[i]) begin
      for (int dw = 0; dw < 8; dw++) begin
        bit [63:0] value;
        agent_load(0, byte_addr(lines[i], dw), 8'hFF, value);
      end
    end
    quiesce();
    note($sformatf("random: final sweep read %0d lines, %0d mismatches, %0d leaked bytes",
                   lines.size(), failed - failures, u_home.leaked_bytes));
  endtask

  // Pool of lines over a few sets, with counters in doubleword 0
  task automatic setup_pool(int sets, int tags, int counter_lines);
    line_t pool[$];
    for (int s = 0; s < sets; s++)
      for (int t = 0; t < tags; t++) pool.push_back(make_line(s * 5 + 3, 16 + t));
    counter_expect.delete();
    for (int i = 0; i < counter_lines; i++) begin
      longint addr = byte_addr(pool[i * 3], 0);
      counter_expect[addr] = longint'(memory_dw(pool[i * 3], 0));
    end
    foreach (cores[i]) begin
      if (cores[i] == null) continue;
      cores[i].pool = pool;
      cores[i].counters.delete();
      foreach (counter_expect[addr]) cores[i].counters.push_back(addr);
    end
    gen_agent[0].u_agent.pool = pool;
    gen_agent[1].u_agent.pool = pool;
    gen_agent[0].u_agent.pool.push_back(line_t'(LOCK_ADDR >> 6));
  endtask

  task automatic run_everyone(int items, int agent_operations, int agent_gap);
    fork
      if (cores[0] != null) cores[0].run_random(items);
      if (cores[1] != null) cores[1].run_random(items);
      if (cores[2] != null) cores[2].run_random(items);
      if (cores[3] != null) cores[3].run_random(items);
      agent_random(0, agent_operations, agent_gap);
      agent_random(1, agent_operations, agent_gap);
    join
  endtask

  task automatic report_core_stats();
    foreach (cores[i]) begin
      if (cores[i] == null) continue;
      note($sformatf("%s: %0d commits, %0d aborts (conflict %0d capacity %0d interrupt %0d explicit %0d), %0d fallbacks, %0d plain loads checked",
                     cores[i].name, cores[i].commits, cores[i].aborts, cores[i].cause_count[1],
                     cores[i].cause_count[2], cores[i].cause_count[4], cores[i].cause_count[6],
                     cores[i].fallbacks, cores[i].loads_checked));
    end
  endtask

  // Home node and agents on their own, caches idle
  task automatic test_agents_only();
    setup_pool(4, 12, 0);
    foreach (cores[i]) cores[i] = null;
    port_checks = 0;
    u_home.starve_per_10k = 20;
    reset_system();
    note("agents: random plain traffic");
    fork
      agent_random(0, 4000, 2);
      agent_random(1, 4000, 2);
    join
    quiesce();
    u_home.final_check();
    note($sformatf("agents: %0d home transactions, %0d bytes checked",
                   u_home.transactions_done, scoreboard.checked_bytes));
    expect_true(u_home.transactions_done > 1000, "agents: too few home transactions");
  endtask

  // One CompAck for a read of the line, after its data and before its ID is used again
  task automatic check_compack(line_t line);
    int txn = u_home.last_txn(0, line);
    longint data_cycle = -1;
    int acks = 0;
    foreach (u_home.message_log[i]) begin
      int kind = u_home.message_log[i].kind;
      longint at = u_home.message_log[i].cycle;
      if (u_home.message_log[i].port != 0 || u_home.message_log[i].id != txn) continue;
      if (kind == 5 && u_home.message_log[i].line == line) data_cycle = at;
      else if (kind == 3 && data_cycle >= 0) acks++;
      else if (kind == 0 && data_cycle >= 0 && at > data_cycle) break;
    end
    expect_true(data_cycle >= 0 && acks == 1, $sformatf(
                "smoke: %0d CompAcks with ID %0d after the refill of 0x%010h", acks, txn, line));
  endtask

  // Plain loads and stores that miss and hit
  task automatic test_smoke();
    tb_access a;
    line_t line = make_line(9, 100);
    reset_system();
    note("smoke: store miss, store hit, load hit, load miss");
    cores[0].store(byte_addr(line, 1), 8'hFF, 64'h1122_3344_5566_7788, 0, 0, a);
    expect_true(u_home.count_log(0, 0, `RBH_REQ_READ_UNIQUE, line, 0) == 1,
                "smoke: store miss did not send one ReadUnique");
    cores[0].store(byte_addr(line, 2), 8'h0F, 64'hAAAA_BBBB_CCCC_DDDD, 0, 0, a);
    expect_true(a.response - a.accept == 3, $sformatf(
                "smoke: store hit responded after %0d cycles", a.response - a.accept));
    cores[0].load(byte_addr(line, 1), 8'hFF, 0, 0, a);
    expect_true(a.rdata == 64'h1122_3344_5566_7788, $sformatf("smoke: load read 0x%016h",
                                                              a.rdata));
    expect_true(a.response - a.accept == 3, $sformatf(
                "smoke: load hit responded after %0d cycles", a.response - a.accept));
    cores[0].load(byte_addr(line, 2), 8'h3C, 0, 0, a);
    expect_true(a.rdata == (64'h0000_0000_CCCC_0000 | (64'(init_byte(byte_addr(line, 2) + 4)) << 32)
                            | (64'(init_byte(byte_addr(line, 2) + 5)) << 40)),
                $sformatf("smoke: partial load read 0x%016h", a.rdata));
    cores[0].load(byte_addr(make_line(9, 101), 0), 8'hFF, 0, 0, a);
    expect_true(u_home.count_log(0, 0, `RBH_REQ_READ_SHARED, make_line(9, 101), 0) == 1,
                "smoke: load miss did not send one ReadShared");
    edges(10);
    check_compack(line);
    check_compack(make_line(9, 101));
    agent_load(0, byte_addr(line, 1), 8'hFF, a.rdata);
    expect_true(a.rdata == 64'h1122_3344_5566_7788, "smoke: agent did not see the store");
    final_checks();
  endtask

  // Presentation pattern of every core, the streaming hart picked by the seed
  task automatic set_presentation(int pattern);
    foreach (cores[i]) if (cores[i] != null) begin
      cores[i].presentation = pattern;
      cores[i].streaming = i % 2 == seed % 2;
    end
    note($sformatf("cores present in pattern %0d", pattern));
  endtask

  // Random traffic from every core and agent
  task automatic test_random(int items, int pressure, bit errors, int resets,
                             int pattern = PRESENT_EVERY);
    setup_pool(6, 11, 6);
    set_presentation(pattern);
    if (pressure == 1) begin
      u_home.credit_gap_percent = 30;
      u_home.send_gap_percent = 30;
      u_home.latency_max = 8;
      foreach (cores[i]) if (cores[i] != null) begin
        cores[i].load_gap_percent = 20;
        cores[i].store_gap_percent = 20;
        cores[i].withdraw_percent = 10;
      end
    end else if (pressure == 2) begin
      u_home.credit_limit = '{1, 1, 1};
      u_home.starve_per_10k = 40;
      u_home.starve_length = 200;
    end
    foreach (cores[i]) if (cores[i] != null) begin
      cores[i].irq_per_1000 = 2;
      cores[i].uc_in_tx = 1;
    end
    reset_system();
    note("random: traffic started");
    if (errors) begin
      fork
        run_everyone(items, items * 4, 4);
        inject_errors(items * 20);
      join
    end else if (resets > 0) begin
      for (int phase = 0; phase < items / 5; phase++) begin
        fork
          run_everyone(items / 10, items / 2, 4);
          begin
            int length;
            edges(core(0).rng.range(100, 500));
            length = core(0).rng.range(1, 5);
            note($sformatf("random: reset %0d in mid-traffic for %0d cycles", phase + 1, length));
            reset_system(length, resets == 2);
          end
        join
      end
      note("random: last phase after the resets");
      run_everyone(items / 4, items, 4);
    end else begin
      run_everyone(items, items * 4, 4);
    end
    final_checks();
    sweep_pool();
    report_core_stats();
  endtask

  // Pairs of same-line stores of both harts, by kind: plain and plain, both transactional,
  // hart 0 transactional, hart 1 transactional
  int pair_count[4];
  int pair_together[4];
  int pair_commits;
  int pair_aborts;
  string pair_names[4] = '{"plain", "transactional", "hart 0 transactional",
                          "hart 1 transactional"};

  // Access second of the other hart was performed after access first to one line. Every access
  // is performed in the cycle before its response, and of a load and a store performed in one
  // cycle the load comes first.
  function automatic bit performed_after(tb_access first, tb_access second);
    if (second.response != first.response) return second.response > first.response;
    return second.store && !first.store;
  endfunction

  // A committed hart must not have seen an access of the other hart that was performed after
  // one of its own transactional accesses to the line and before its commit point. A store on a
  // read-set line gets the slack of the commit window of the load checks.
  task automatic check_requester_wins(int c, int h, tb_access own[$], tb_access other[$],
                                      longint point);
    foreach (own[i]) begin
      foreach (other[j]) begin
        tb_access t = own[i];
        tb_access o = other[j];
        int slack = t.store ? 0 : 3;
        if (t.response < 0 || o.response < 0 || !(t.store || o.store)) continue;
        if (!performed_after(t, o)) continue;
        if (o.response + slack < point)
          fail($sformatf("cache %0d: hart %0d committed at %0d after hart %0d's %s to 0x%011h entered in %0d and was performed in %0d, behind its own %s that entered in %0d and was performed in %0d",
                         c, h, point, 1 - h, o.store ? "store" : "load", o.addr, o.entry,
                         o.response - 1, t.store ? "store" : "load", t.entry, t.response - 1));
        else pass();
      end
    end
  endtask

  // One pair of stores to one line, presented together by both harts of a cache
  task automatic store_pair(int c, tb_rng rng);
    tb_core harts[2];
    tb_access stores[2];
    tb_access loads[2];
    tb_access own[2][$];
    tb_access seen[2][$];
    bit tx[2];
    bit committed[2];
    longint points[2];
    line_t line;
    int kind = rng.range(0, 3);
    int dw[2];
    harts[0] = core(c, 0);
    harts[1] = core(c, 1);
    line = harts[0].pool[rng.range(0, harts[0].pool.size() - 1)];
    tx[0] = kind == 1 || kind == 2;
    tx[1] = kind == 1 || kind == 3;
    dw[0] = rng.range(1, 7);
    dw[1] = rng.chance(60) ? dw[0] : rng.range(1, 7);
    committed = '{0, 0};
    points = '{-1, -1};

    // Open the transactions together
    fork
      if (tx[0]) tbegin(harts[0]);
      if (tx[1]) tbegin(harts[1]);
    join

    // Read the line into the read set now and then
    for (int h = 0; h < 2; h++) begin
      loads[h] = null;
      if (tx[h] && !harts[h].abort_seen && rng.chance(40))
        loads[h] = harts[h].issue(0, byte_addr(line, rng.range(1, 7)), 8'hFF, 0, 1, 0);
    end
    fork
      if (loads[0] != null) harts[0].wait_access(loads[0]);
      if (loads[1] != null) harts[1].wait_access(loads[1]);
    join
    for (int h = 0; h < 2; h++) if (loads[h] != null) own[h].push_back(loads[h]);

    // Present both stores in one cycle
    for (int h = 0; h < 2; h++) begin
      bit [7:0] be = 8'(rng.next()) | 8'h18;
      if (tx[h] && harts[h].abort_seen) stores[h] = null;
      else stores[h] = harts[h].issue(1, byte_addr(line, dw[h]), be, rng.wide(), tx[h], 0);
    end
    fork
      if (stores[0] != null) harts[0].wait_accepted(stores[0]);
      if (stores[1] != null) harts[1].wait_accepted(stores[1]);
    join
    for (int h = 0; h < 2; h++) begin
      if (stores[h] == null) continue;
      seen[h].push_back(stores[h]);
      if (tx[h]) own[h].push_back(stores[h]);
    end
    if (stores[0] != null && stores[1] != null) begin
      pair_count[kind]++;
      if (stores[0].accept >= 0 && stores[0].accept == stores[1].accept) pair_together[kind]++;
    end

    // Read the line back in both harts now and then
    for (int h = 0; h < 2; h++) begin
      loads[h] = null;
      if (rng.chance(50) && !(tx[h] && harts[h].abort_seen))
        loads[h] = harts[h].issue(0, byte_addr(line, dw[rng.range(0, 1)]), 8'hFF, 0, tx[h], 0);
    end
    fork
      if (loads[0] != null) harts[0].wait_access(loads[0]);
      if (loads[1] != null) harts[1].wait_access(loads[1]);
      if (stores[0] != null && !tx[0]) harts[0].wait_access(stores[0]);
      if (stores[1] != null && !tx[1]) harts[1].wait_access(stores[1]);
    join
    for (int h = 0; h < 2; h++) if (loads[h] != null) seen[h].push_back(loads[h]);

    // Commit, or now and then abort explicitly
    fork
      if (tx[0] && !harts[0].abort_seen) finish_pair_tx(harts[0], rng.chance(5), committed[0]);
      if (tx[1] && !harts[1].abort_seen) finish_pair_tx(harts[1], rng.chance(5), committed[1]);
    join
    for (int h = 0; h < 2; h++) begin
      if (committed[h]) begin
        points[h] = harts[h].commit_edge - 1;
        pair_commits++;
      end else if (tx[h]) begin
        harts[h].acknowledge();
        pair_aborts++;
      end
    end

    // Check the requester-wins outcome
    for (int h = 0; h < 2; h++)
      if (committed[h]) check_requester_wins(c, h, own[h], seen[1-h], points[h]);
  endtask

  task automatic finish_pair_tx(tb_core k, bit explicit_abort, output bit committed);
    tb_command c;
    committed = 0;
    if (explicit_abort) begin
      k.command(`RBH_CMD_TABORT, 8'h5C, c);
      k.wait_abort();
    end else begin
      tcommit(k, committed);
    end
  endtask

  task automatic pair_driver(int c, int items);
    tb_rng rng = new(64'(seed) ^ (64'(c + 1) << 32) ^ 64'h5455_524E);
    for (int n = 0; n < items; n++) begin
      store_pair(c, rng);
      edges(rng.range(0, 3));
    end
  endtask

  // Same-line stores of both harts in one cycle, plain and transactional, with agent traffic
  task automatic test_random_turns(int items);
    int pattern = seed % 3 == 0 ? PRESENT_BURSTS : PRESENT_EVERY;
    if (HARTS < 2) begin
      fail("random_turns needs the two-hart build");
      return;
    end
    setup_pool(2, 4, 0);
    set_presentation(pattern);
    foreach (cores[i]) if (cores[i] != null) cores[i].irq_per_1000 = 1;
    pair_count = '{0, 0, 0, 0};
    pair_together = '{0, 0, 0, 0};
    pair_commits = 0;
    pair_aborts = 0;
    reset_system();
    note("turns: traffic started");
    fork
      pair_driver(0, items);
      pair_driver(1, items);
      agent_random(0, items, 12);
      agent_random(1, items, 12);
    join
    final_checks();
    sweep_pool();
    report_core_stats();
    foreach (pair_count[kind])
      note($sformatf("turns: %0d %s pairs, %0d accepted in one cycle", pair_count[kind],
                     pair_names[kind], pair_together[kind]));
    note($sformatf("turns: %0d pair transactions committed, %0d aborted", pair_commits,
                   pair_aborts));
    expect_true(pair_count[1] > 0 && pair_commits > 0 && pair_aborts > 0,
                "turns: no transactional pair, commit or abort");
  endtask

  // Race stimulus of random_races
  bit races_on;
  int race_posts;
  int race_resets[3];
  string race_point_names[3] = '{"WriteBack beat", "SnpResp", "commit or abort event"};

  // Wait for a cache to send a WriteBack beat or a SnpResp, or for a transaction to end
  task automatic wait_race_point(int kind, output bit seen);
    seen = 0;
    for (int waited = 0; waited < 4000 && !seen; waited++) begin
      @(posedge clk);
      for (int c = 0; c < 2; c++) begin
        case (kind)
          0: seen |= dat_valid[c] && dat_src[c] == `RBH_DATO_SRC_WB;
          1: seen |= rsp_valid[c] && rsp_op[c] == `RBH_RSPO_SNP_RESP;
          default: seen |= (|c_evt_commit[c]) || (|c_evt_abort[c]);
        endcase
      end
    end
  endtask

  // Snoop the committing cache or store through the home as a TCOMMIT is accepted
  task automatic race_commits(tb_rng rng, int percent);
    while (races_on) begin
      @(posedge clk);
      if (!rst_n) continue;
      for (int c = 0; c < 2; c++) begin
        for (int h = 0; h < HARTS; h++) begin
          tb_core k = cores[c*2+h];
          line_t line;
          if (!c_cmd_valid[c][h] || !c_cmd_ready[c][h] ||
              c_cmd_op[c][h*`RBH_CMD_W+:`RBH_CMD_W] != `RBH_CMD_TCOMMIT || !rng.chance(percent))
            continue;

          // Aim at a line the transaction touched
          line = k.pool[rng.range(0, k.pool.size() - 1)];
          if (k.attempt_accesses.size() > 0)
            line = line_t'(k.attempt_accesses[rng.range(0, k.attempt_accesses.size() - 1)].addr >> 6);
          if (rng.chance(60))
            void'(u_home.post(2, c, rng.chance(50), line, 0, 0, 0, AGENT_SOURCE + 4));
          else
            void'(u_home.post(1, 0, 0, line, rng.range(1, 7), 8'(rng.next()) | 8'h01, rng.wide(),
                              AGENT_SOURCE + 4));
          race_posts++;
        end
      end
    end
  endtask

  // Random traffic on few lines, snoops and stores at commits, resets at write-backs and snoop
  // answers
  task automatic test_random_races(int items, bit resets);
    tb_rng rng = new(64'(seed) ^ 64'h5241_4345);
    setup_pool(2, 10, 2);
    u_home.latency_max = 2;
    foreach (cores[i]) if (cores[i] != null) begin
      cores[i].tx_percent = 75;
      cores[i].fallback_after = 6;
      cores[i].irq_per_1000 = 1;
    end
    race_posts = 0;
    race_resets = '{0, 0, 0};
    reset_system();
    note("races: traffic started");
    races_on = 1;
    fork
      race_commits(rng, 40);
    join_none
    if (resets) begin
      for (int phase = 0; phase < 24; phase++) begin
        fork
          run_everyone(items / 8, items / 2, 2);
          begin
            int kind = phase % 3;
            bit seen;
            edges(rng.range(60, 400));
            wait_race_point(kind, seen);
            if (seen) race_resets[kind]++;
            note($sformatf("races: reset %0d at a %s (%0d)", phase + 1, race_point_names[kind], seen));
            reset_system(rng.range(1, 3), rng.chance(50));
          end
        join
      end
      note("races: last phase after the resets");
    end
    run_everyone(items, items * 2, 2);
    races_on = 0;
    final_checks();
    sweep_pool();
    report_core_stats();
    note($sformatf("races: %0d snoops and stores at TCOMMIT, resets at %0d WriteBack beats, %0d SnpResps, %0d transaction ends",
                   race_posts, race_resets[0], race_resets[1], race_resets[2]));
    expect_true(race_posts > 0, "races: no snoop or store met a TCOMMIT");
    if (resets)
      foreach (race_resets[kind])
        expect_true(race_resets[kind] > 0, $sformatf("races: no reset at a %s", race_point_names[kind]));
  endtask

  // Drop messages the caches must reject and check their ERR bits
  task automatic inject_errors(int span);
    bit [31:0] value;
    int injections = 6;
    for (int n = 0; n < injections; n++) begin
      int c = n % 2;
      repeat (span / 8) @(posedge clk);
      if (n % 3 == 0) u_home.inject_data(c, 5'(16 + n));
      else if (n % 3 == 1) u_home.inject_response(c, `RBH_RSPI_WB_ACK, 5'(n));
      else u_home.inject_response(c, `RBH_RSPI_UPG_GRANT, 5'(17 + n));
      repeat (20) @(posedge clk);
      apb_read(c, `RBH_REG_ERR, value);
      if (n % 3 == 0) expect_true(value[0], $sformatf("cache %0d: ERR bit 0 not set", c));
      else expect_true(value[1], $sformatf("cache %0d: ERR bit 1 not set", c));
      apb_write(c, `RBH_REG_ERR, 32'h7);
      apb_read(c, `RBH_REG_ERR, value);
      expect_true(value == 0, $sformatf("cache %0d: ERR reads 0x%0h after clearing", c, value));
    end
  endtask

  // Raise the watchdog for long tests unless it was given on the command line
  function automatic void watchdog_extend(longint cycles);
    if (!$test$plusargs("watchdog=") && watchdog < cycles) watchdog = cycles;
  endfunction

  // Directed test helpers
  function automatic tb_core core(int c, int h = 0);
    return cores[c*2+h];
  endfunction

  task automatic edges(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_log(int port, int kind, int op, line_t line, longint since,
                          int limit = 3000);
    int waited = 0;
    while (u_home.count_log(port, kind, op, line, since) == 0) begin
      @(posedge clk);
      if (++waited == limit) begin
        fail($sformatf("home never saw message kind %0d op %0d for line 0x%010h from port %0d",
                       kind, op, line, port));
        return;
      end
    end
  endtask

  task automatic tbegin(tb_core k);
    tb_command c;
    k.command(`RBH_CMD_TBEGIN, 0, c);
  endtask

  task automatic tcommit(tb_core k, output bit committed);
    tb_command c;
    k.command(`RBH_CMD_TCOMMIT, 0, c);
    k.wait_outcome(committed);
  endtask

  task automatic tabort(tb_core k, bit [7:0] code);
    tb_command c;
    k.command(`RBH_CMD_TABORT, code, c);
    k.wait_abort();
  endtask

  // Bring a line in owned and dirty, or shared or clean, with plain accesses
  task automatic own_line(tb_core k, line_t line);
    tb_access a;
    k.store(byte_addr(line, 7), 8'h80, {8'(line[7:0] ^ 8'h5A), 56'h0}, 0, 0, a);
  endtask

  task automatic read_line(tb_core k, line_t line);
    tb_access a;
    k.load(byte_addr(line, 0), 8'hFF, 0, 0, a);
  endtask

  task automatic expect_abort(tb_core k, int cause, line_t line, string what);
    k.wait_abort();
    expect_true(k.abort_cause == cause, $sformatf("%s: abort cause %0d, expected %0d", what,
                                                  k.abort_cause, cause));
    expect_true(k.abort_line == line, $sformatf(
                "%s: abort address 0x%010h, expected 0x%010h", what, k.abort_line, line));
  endtask

  task automatic measure(string name, longint value, longint target, bit ok);
    $display("MEASURE %s %0d %0d %s", name, value, target, ok ? "PASS" : "FAIL");
    expect_true(ok, $sformatf("target %s: %0d against %0d", name, value, target));
  endtask

  // Snoop a cache right now, bypassing the line lock, and wait for the answer
  task automatic snoop_now(int port, bit op, line_t line, output int id);
    int waited = 0;
    id = u_home.snoop_now(port, op, line);
    while (!u_home.snoop_done(port, id)) begin
      @(posedge clk);
      if (++waited == 2000) begin
        fail($sformatf("cache %0d never answered the snoop of 0x%010h", port, line));
        end_test();
      end
    end
  endtask

  function automatic int snoop_state_of(int port, int id);
    return int'(u_home.snoop_state[port][id]);
  endfunction

  function automatic line_data_t snoop_data_of(int port, int id);
    return u_home.snoop_data[port][id];
  endfunction

  // Secondary misses merge into one request
  task automatic test_secondary_miss();
    tb_access list[$];
    line_t line = make_line(20, 300);
    longint start;
    reset_system();
    note("secondary: loads and stores to one missing line");
    u_home.hold_data[line] = 1;
    start = cycle;
    list.push_back(core(0).issue(0, byte_addr(line, 0), 8'hFF, 0, 0, 0));
    list.push_back(core(0).issue(1, byte_addr(line, 1), 8'hFF, 64'h0101_0202_0303_0404, 0, 0));
    list.push_back(core(0).issue(0, byte_addr(line, 1), 8'hF0, 0, 0, 0));
    list.push_back(core(0).issue(1, byte_addr(line, 0), 8'h0F, 64'hDEAD_BEEF_CAFE_F00D, 0, 0));
    list.push_back(core(0).issue(0, byte_addr(line, 0), 8'hFF, 0, 0, 0));
    edges(60);
    u_home.hold_data[line] = 0;
    foreach (list[i]) core(0).wait_access(list[i]);
    expect_true(u_home.count_log(0, 0, `RBH_REQ_READ_SHARED, line, start) +
                u_home.count_log(0, 0, `RBH_REQ_READ_UNIQUE, line, start) == 1,
                "secondary: more than one read request for the line");
    expect_true(list[2].rdata == 64'h0101_0202_0000_0000, $sformatf(
                "secondary: load after store read 0x%016h", list[2].rdata));
    expect_true(list[4].rdata[31:0] == 32'hCAFE_F00D, $sformatf(
                "secondary: last load read 0x%016h", list[4].rdata));

    note("secondary: load hit, then a store and a load to one doubleword in one cycle");
    begin
      tb_access hit;
      tb_access store;
      tb_access load;
      core(0).load(byte_addr(line, 1), 8'hFF, 0, 0, hit);
      expect_true(hit.rdata == 64'h0101_0202_0303_0404 && hit.response - hit.accept == 3,
                  $sformatf("secondary: hit read 0x%016h after %0d cycles", hit.rdata,
                            hit.response - hit.accept));
      store = core(0).issue(1, byte_addr(line, 1), 8'h0F, 64'h1234_5678_9ABC_DEF0, 0, 0);
      load = core(0).issue(0, byte_addr(line, 1), 8'hFF, 0, 0, 0);
      core(0).wait_access(store);
      core(0).wait_access(load);
      expect_true(store.accept == load.accept, $sformatf(
                  "secondary: store accepted in cycle %0d, load in cycle %0d", store.accept,
                  load.accept));
      expect_true(load.rdata == 64'h0101_0202_9ABC_DEF0, $sformatf(
                  "secondary: load with the store in its cycle read 0x%016h", load.rdata));
    end
    final_checks();
  endtask

  // Evictions send WriteBack for dirty and Evict for clean victims
  task automatic test_evict_writeback();
    tb_access a;
    longint start;
    reset_system();
    start = cycle;
    note("evict: twelve dirty lines in set 30");
    for (int t = 0; t < 12; t++) own_line(core(0), make_line(30, 400 + t));
    note("evict: twelve clean lines in set 31");
    for (int t = 0; t < 12; t++) read_line(core(0), make_line(31, 400 + t));
    begin
      int writebacks = 0;
      int evicts = 0;
      for (int t = 0; t < 12; t++) begin
        writebacks += u_home.count_log(0, 0, `RBH_REQ_WB_RELEASE, make_line(30, 400 + t), start);
        evicts += u_home.count_log(0, 0, `RBH_REQ_EVICT, make_line(31, 400 + t), start);
      end
      expect_true(writebacks >= 4, $sformatf("evict: %0d WriteBacks for 12 dirty lines",
                                             writebacks));
      expect_true(evicts >= 4, $sformatf("evict: %0d Evicts for 12 clean lines", evicts));
    end
    note("evict: read everything back");
    for (int t = 0; t < 12; t++) read_line(core(0), make_line(30, 400 + t));
    for (int t = 0; t < 12; t++) begin
      bit [63:0] value;
      agent_load(1, byte_addr(make_line(30, 400 + t), 7), 8'h80, value);
    end

    // Fill set 32 with dirty read-set lines, so the next miss to it evicts one of them
    note("evict: dirty read-set line of set 32 in a transaction");
    for (int t = 0; t < 8; t++) own_line(core(0), make_line(32, 400 + t));
    tbegin(core(0));
    for (int t = 0; t < 8; t++) core(0).load(byte_addr(make_line(32, 400 + t), 0), 8'hFF, 1, 0, a);
    start = cycle;
    core(0).load(byte_addr(make_line(32, 408), 0), 8'hFF, 1, 0, a);
    edges(40);
    begin
      int keeps = 0;
      int others = 0;
      int id;
      line_t evicted = make_line(32, 400);
      for (int t = 0; t < 8; t++) begin
        line_t line = make_line(32, 400 + t);
        if (u_home.count_log(0, 0, `RBH_REQ_WB_KEEP, line, start) != 0) evicted = line;
        keeps += u_home.count_log(0, 0, `RBH_REQ_WB_KEEP, line, start);
        others += u_home.count_log(0, 0, `RBH_REQ_WB_RELEASE, line, start) +
            u_home.count_log(0, 0, `RBH_REQ_EVICT, line, start);
      end
      expect_true(keeps == 1 && others == 0, $sformatf(
                  "evict: %0d WriteBackKeep and %0d other requests for one dirty read-set victim",
                  keeps, others));

      // Check that the victim went into the signature
      snoop_now(0, `RBH_SNP_SHARED, evicted, id);
      expect_true(snoop_state_of(0, id) == `RBH_ST_S, $sformatf(
                  "evict: SnpShared on the evicted read-set line answered state %0d",
                  snoop_state_of(0, id)));
      u_home.release_snoop(0, id);
      edges(8);
      expect_true(!core(0).abort_seen, "evict: SnpShared on a signature line aborted");
      snoop_now(0, `RBH_SNP_INVALIDATE, evicted, id);
      expect_true(snoop_state_of(0, id) == `RBH_ST_I, "evict: SnpInvalidate did not answer I");
      u_home.release_snoop(0, id);
      expect_abort(core(0), `RBH_CAUSE_CONFLICT, evicted, "evict: signature conflict");
      core(0).acknowledge();
    end
    final_checks();
  endtask

  // Snoops against lines, MSHRs and the write-back buffer
  task automatic test_snoop_states();
    int id;
    tb_access a;
    line_t dirty = make_line(40, 500);
    line_t clean = make_line(41, 500);
    line_t victim = make_line(43, 500);
    reset_system();
    u_home.grant_shared_percent = 0;
    own_line(core(0), dirty);
    read_line(core(0), clean);
    own_line(core(0), victim);

    note("snoop: SnpShared on an M line");
    home_snoop(0, `RBH_SNP_SHARED, dirty);
    expect_true(u_home.count_log(0, 2, `RBH_ST_S, dirty, 0) == 1,
                "snoop: M line did not answer S");
    expect_true(memory_dw(dirty, 7)[63:56] == 8'(dirty[7:0] ^ 8'h5A),
                "snoop: M line data did not reach memory");

    note("snoop: SnpShared on an E line, SnpInvalidate on an S line");
    snoop_now(0, `RBH_SNP_SHARED, clean, id);
    expect_true(snoop_state_of(0, id) == `RBH_ST_S && !u_home.snoop_has_data[0][id],
                "snoop: E line should answer S without data");
    u_home.release_snoop(0, id);
    snoop_now(0, `RBH_SNP_INVALIDATE, clean, id);
    expect_true(snoop_state_of(0, id) == `RBH_ST_I && !u_home.snoop_has_data[0][id],
                "snoop: S line should answer I without data");
    u_home.release_snoop(0, id);
    begin
      longint start = cycle;
      read_line(core(0), clean);
      expect_true(u_home.count_log(0, 0, `RBH_REQ_READ_SHARED, clean, start) == 1,
                  "snoop: invalidated line did not miss");
    end

    note("snoop: SnpShared on a read-set line");
    tbegin(core(0));
    core(0).load(byte_addr(clean, 1), 8'hFF, 1, 0, a);
    snoop_now(0, `RBH_SNP_SHARED, clean, id);
    expect_true(snoop_state_of(0, id) == `RBH_ST_S && !u_home.snoop_has_data[0][id],
                "snoop: read-set line should answer S without data");
    u_home.release_snoop(0, id);
    edges(8);
    expect_true(!core(0).abort_seen, "snoop: SnpShared on a read-set line aborted");

    // Leave the dirty victim as the only way of its set outside the write set, so the next
    // miss to the set must evict it whatever the replacement order
    note("snoop: line waiting in the write-back buffer");
    for (int t = 1; t <= 7; t++)
      core(0).store(byte_addr(make_line(43, 500 + t), 1), 8'hFF, 64'(t), 1, 0, a);
    u_home.hold_line[victim] = 1;
    begin
      longint start = cycle;
      core(0).load(byte_addr(make_line(43, 508), 0), 8'hFF, 1, 0, a);
      wait_log(0, 0, `RBH_REQ_WB_RELEASE, victim, start, 200);
      expect_true(u_home.count_log(0, 0, `RBH_REQ_WB_RELEASE, victim, start) == 1,
                  "snoop: victim not evicted by a miss to a set with seven write-set lines");
      snoop_now(0, `RBH_SNP_SHARED, victim, id);
      expect_true(snoop_state_of(0, id) == `RBH_ST_I && u_home.snoop_has_data[0][id],
                  "snoop: write-back buffer hit should answer I with data");
      expect_true(snoop_data_of(0, id)[7*64+56+:8] == 8'(victim[7:0] ^ 8'h5A),
                  "snoop: write-back buffer answered stale data");
      u_home.release_snoop(0, id);
    end
    u_home.hold_line[victim] = 0;
    edges(8);
    expect_true(!core(0).abort_seen, "snoop: write-back buffer hit aborted the transaction");
    begin
      bit committed;
      tcommit(core(0), committed);
      expect_true(committed, "snoop: transaction around the eviction did not commit");
    end
    final_checks();
  endtask

  // Snoop to a line whose read is outstanding
  task automatic test_snoop_refill_race();
    tb_access a;
    int id;
    line_t pending = make_line(42, 500);
    reset_system();
    note("snoop: line with a read outstanding");
    u_home.hold_data[pending] = 1;
    a = core(0).issue(0, byte_addr(pending, 2), 8'hFF, 0, 0, 0);
    wait_log(0, 0, `RBH_REQ_READ_SHARED, pending, 0);
    snoop_now(0, `RBH_SNP_INVALIDATE, pending, id);
    expect_true(snoop_state_of(0, id) == `RBH_ST_I && !u_home.snoop_has_data[0][id],
                "snoop: line with a read outstanding should answer I without data");
    u_home.release_snoop(0, id);
    u_home.hold_data[pending] = 0;
    core(0).wait_access(a);

    final_checks();
  endtask

  // A store to a shared line upgrades it
  task automatic test_upgrade();
    tb_access a;
    bit [63:0] value;
    line_t line = make_line(50, 600);
    longint start;
    reset_system();
    agent_load(0, byte_addr(line, 3), 8'hFF, value);
    read_line(core(0), line);
    start = cycle;
    note("upgrade: store to a shared line");
    core(0).store(byte_addr(line, 3), 8'hFF, 64'h5555_6666_7777_8888, 0, 0, a);
    expect_true(u_home.count_log(0, 0, `RBH_REQ_UPGRADE, line, start) == 1,
                "upgrade: no Upgrade request");
    expect_true(u_home.count_log(0, 4, 0, line, start) == 1, "upgrade: no UpgradeGrant");
    agent_load(0, byte_addr(line, 3), 8'hFF, value);
    expect_true(value == 64'h5555_6666_7777_8888, "upgrade: agent did not see the store");
    final_checks();
  endtask

  // Transactions that commit, and that abort on a conflicting snoop
  task automatic test_tx_commit_conflict();
    tb_access a;
    bit committed;
    bit [63:0] value;
    line_t read_set = make_line(60, 700);
    line_t write_set = make_line(61, 700);
    reset_system();
    own_line(core(0), write_set);
    read_line(core(0), read_set);

    note("transaction: read one line, write another, commit");
    tbegin(core(0));
    core(0).load(byte_addr(read_set, 1), 8'hFF, 1, 0, a);
    core(0).store(byte_addr(write_set, 1), 8'hFF, 64'h1111_2222_3333_4444, 1, 0, a);
    tcommit(core(0), committed);
    expect_true(committed, "transaction: did not commit");
    agent_load(0, byte_addr(write_set, 1), 8'hFF, value);
    expect_true(value == 64'h1111_2222_3333_4444, "transaction: committed store not visible");

    note("transaction: SnpShared on a write-set line aborts");
    own_line(core(0), write_set);
    tbegin(core(0));
    core(0).store(byte_addr(write_set, 2), 8'hFF, 64'h9999_AAAA_BBBB_CCCC, 1, 0, a);
    agent_load(1, byte_addr(write_set, 2), 8'hFF, value);
    expect_abort(core(0), `RBH_CAUSE_CONFLICT, write_set, "transaction");
    expect_true(value != 64'h9999_AAAA_BBBB_CCCC, "transaction: uncommitted store leaked");
    core(0).acknowledge();

    note("transaction: SnpInvalidate on a read-set line aborts");
    read_line(core(0), read_set);
    tbegin(core(0));
    core(0).load(byte_addr(read_set, 4), 8'hFF, 1, 0, a);
    agent_store(1, byte_addr(read_set, 4), 8'hFF, 64'h7);
    expect_abort(core(0), `RBH_CAUSE_CONFLICT, read_set, "transaction");
    core(0).acknowledge();
    final_checks();
  endtask

  // Every abort cause with its code, address and registers
  task automatic test_abort_causes();
    tb_access a;
    bit [31:0] value;
    tb_command c;
    line_t line = make_line(70, 800);
    int base = `RBH_REG_HART_BASE;
    reset_system();
    own_line(core(0), line);

    note("causes: explicit");
    tbegin(core(0));
    core(0).store(byte_addr(line, 0), 8'hFF, 64'h1, 1, 0, a);
    tabort(core(0), 8'h5A);
    expect_abort(core(0), `RBH_CAUSE_EXPLICIT, 0, "explicit");
    expect_true(core(0).abort_code == 8'h5A, "explicit: wrong code");
    apb_read(0, 12'(base + `RBH_REG_H_CAUSE), value);
    expect_true(value == {16'h0, 8'h5A, 5'h0, 3'(`RBH_CAUSE_EXPLICIT)}, $sformatf(
                "explicit: ABORT_CAUSE reads 0x%08h", value));
    apb_read(0, `RBH_REG_STATUS, value);
    expect_true(value == 32'h10, $sformatf("explicit: STATUS reads 0x%08h while aborted", value));
    core(0).acknowledge();
    apb_read(0, `RBH_REG_STATUS, value);
    expect_true(value == 0, $sformatf("explicit: STATUS reads 0x%08h after TACK", value));

    note("causes: uncacheable");
    tbegin(core(0));
    apb_read(0, `RBH_REG_STATUS, value);
    expect_true(value == 32'h1, $sformatf("uncacheable: STATUS reads 0x%08h while active", value));
    a = core(0).issue(0, byte_addr(line, 3), 8'hFF, 0, 1, 1);
    expect_abort(core(0), `RBH_CAUSE_UNCACHE, line, "uncacheable");
    apb_read(0, 12'(base + `RBH_REG_H_ADDR_LO), value);
    expect_true(value == {line[25:0], 6'b0}, "uncacheable: ABORT_ADDR_LO");
    apb_read(0, 12'(base + `RBH_REG_H_ADDR_HI), value);
    expect_true(value == 32'(line[37:26]), "uncacheable: ABORT_ADDR_HI");
    core(0).acknowledge();

    note("causes: interrupt");
    tbegin(core(0));
    core(0).irq_level = 1;
    edges(2);
    core(0).irq_level = 0;
    expect_abort(core(0), `RBH_CAUSE_INTERRUPT, 0, "interrupt");
    core(0).acknowledge();

    note("causes: nesting overflow");
    for (int d = 0; d < 16; d++) tbegin(core(0));
    expect_abort(core(0), `RBH_CAUSE_NESTING, 0, "nesting");
    core(0).acknowledge();

    note("causes: TBEGIN with TM_EN clear");
    apb_write(0, `RBH_REG_CTRL, 32'h0);
    tbegin(core(0));
    expect_abort(core(0), `RBH_CAUSE_EXPLICIT, 0, "tm_en");
    expect_true(core(0).abort_code == 0, "tm_en: code not zero");
    core(0).acknowledge();
    apb_write(0, `RBH_REG_CTRL, 32'((1 << HARTS) - 1));

    note("causes: nested commit then outer commit");
    begin
      bit committed;
      tbegin(core(0));
      tbegin(core(0));
      core(0).store(byte_addr(line, 5), 8'hFF, 64'h55, 1, 0, a);
      core(0).command(`RBH_CMD_TCOMMIT, 0, c);
      edges(8);
      expect_true(core(0).commits == 0, "nesting: inner TCOMMIT committed");
      tcommit(core(0), committed);
      expect_true(committed, "nesting: outer TCOMMIT did not commit");
    end

    apb_read(0, 12'(base + `RBH_REG_H_ABORTS), value);
    expect_true(value == 5, $sformatf("causes: ABORT_COUNT reads %0d, 5 expected", value));
    apb_read(0, 12'(base + `RBH_REG_H_COMMITS), value);
    expect_true(value == 1, $sformatf("causes: COMMIT_COUNT reads %0d, 1 expected", value));

    note("causes: uncacheable access outside a transaction");
    core(0).load(byte_addr(line, 3), 8'hFF, 0, 1, a);
    expect_true(a.err && a.response - a.accept == 3, "uncacheable: plain load not an error after 3 cycles");
    core(0).store(byte_addr(line, 3), 8'hFF, 64'h0, 1, 1, a);
    expect_true(a.err, "uncacheable: idle transactional store not an error");
    final_checks();
  endtask

  // Register map and slave errors
  task automatic test_apb_registers();
    bit [31:0] value;
    bit err;
    int hart_block_end = `RBH_REG_HART_BASE + `RBH_REG_HART_STRIDE * HARTS;
    bit [11:0] bad_offsets[8] = '{12'h018, 12'h03C, 12'h054, 12'h05C, 12'h100, 12'hFFC, 12'h001,
                                  12'h006};
    reset_system();
    apb_read(0, `RBH_REG_ID, value);
    expect_true(value == {24'h524248, 4'h1, 4'(HARTS)}, $sformatf("apb: ID reads 0x%08h", value));
    apb_read(0, `RBH_REG_CTRL, value);
    expect_true(value == 32'((1 << HARTS) - 1), $sformatf("apb: CTRL reset 0x%08h", value));
    apb_write(0, `RBH_REG_CTRL, 32'hFFFF_FFFF);
    apb_read(0, `RBH_REG_CTRL, value);
    expect_true(value == 32'h100 | 32'((1 << HARTS) - 1), $sformatf(
                "apb: CTRL after writing ones 0x%08h", value));
    apb_write(0, `RBH_REG_CTRL, 32'((1 << HARTS) - 1));
    apb_read(0, `RBH_REG_SEED0, value);
    expect_true(value == 32'h9E37_79B9, $sformatf("apb: SEED0 reset 0x%08h", value));
    apb_read(0, `RBH_REG_SEED1, value);
    expect_true(value == 32'h7F4A_7C15, $sformatf("apb: SEED1 reset 0x%08h", value));
    apb_write(0, `RBH_REG_SEED0, 32'h1234_5678);
    apb_read(0, `RBH_REG_SEED0, value);
    expect_true(value == 32'h1234_5678, "apb: SEED0 not writable");
    apb_write(0, `RBH_REG_SEED0, 32'h9E37_79B9);
    apb_read(0, `RBH_REG_ERR, value);
    expect_true(value == 0, "apb: ERR not zero after reset");
    for (int h = 0; h < HARTS; h++) begin
      for (int r = 0; r < 5; r++) begin
        apb_read(0, 12'(`RBH_REG_HART_BASE + `RBH_REG_HART_STRIDE * h + 4 * r), value);
        expect_true(value == 0, $sformatf("apb: hart %0d register %0d not zero after reset", h,
                                          r));
      end
    end

    note("apb: slave errors");
    foreach (bad_offsets[i]) begin
      bit [11:0] addr = bad_offsets[i];
      apb(0, 0, addr, 0, value, err);
      expect_true(err && value == 0, $sformatf("apb: read 0x%03h gave err %0d data 0x%0h", addr,
                                               err, value));
    end
    apb(0, 0, 12'(hart_block_end), 0, value, err);
    expect_true(err, $sformatf("apb: read of absent hart block 0x%03h did not fail",
                               hart_block_end));
    apb(0, 1, `RBH_REG_ID, 32'h0, value, err);
    expect_true(err, "apb: write to ID did not fail");
    apb(0, 1, `RBH_REG_STATUS, 32'h0, value, err);
    expect_true(err, "apb: write to STATUS did not fail");
    apb(0, 1, 12'(`RBH_REG_HART_BASE + `RBH_REG_H_ABORTS), 32'h7, value, err);
    expect_true(err, "apb: write to ABORT_COUNT did not fail");
    apb(0, 1, 12'(`RBH_REG_SEED1 + 1), 32'h0, value, err);
    expect_true(err, "apb: misaligned write did not fail");
    apb_read(0, `RBH_REG_SEED1, value);
    expect_true(value == 32'h7F4A_7C15, "apb: failed write changed SEED1");
  endtask

  // Snoops around the commit point
  task automatic test_snoop_commit_cycle();
    tb_access a;
    int id;
    int sees_live = 0;
    int sees_committed = 0;
    line_t line = make_line(80, 900);
    reset_system();
    u_home.send_gap_percent = 0;
    u_home.credit_gap_percent = 0;
    for (int offset = -6; offset < 4; offset++) begin
      bit committed;
      longint accept_edge;
      longint event_edge;
      bit [7:0] old_byte;
      bit [7:0] new_byte = 8'(8'h40 + offset);
      tb_command c;
      own_line(core(0), line);
      old_byte = 8'(line[7:0] ^ 8'h5A);
      tbegin(core(0));
      core(0).store(byte_addr(line, 7), 8'h80, {new_byte, 56'h0}, 1, 0, a);
      edges(4);

      // Fire the snoop a few cycles before or after the TCOMMIT
      if (offset < 0) begin
        id = u_home.snoop_now(0, `RBH_SNP_SHARED, line);
        edges(-offset);
        c = core(0).issue_command(`RBH_CMD_TCOMMIT, 0);
      end else begin
        c = core(0).issue_command(`RBH_CMD_TCOMMIT, 0);
        edges(offset);
        id = u_home.snoop_now(0, `RBH_SNP_SHARED, line);
      end
      core(0).wait_outcome(committed);
      while (!u_home.snoop_done(0, id)) @(posedge clk);
      accept_edge = snoop_accept_edge[0][id];
      event_edge = committed ? core(0).commit_edge : core(0).abort_edge;
      note($sformatf("commit cycle: snoop accepted in E%0d, %s", accept_edge - event_edge,
                     committed ? "committed" : "aborted"));
      if (committed) begin
        sees_committed++;
        expect_true(accept_edge >= event_edge - 3,
                    "commit cycle: snoop in E-4 or earlier did not cancel the commit");
        expect_true(snoop_data_of(0, id)[7*64+56+:8] == new_byte,
                    "commit cycle: snoop after the commit point missed the committed data");
      end else begin
        sees_live++;
        expect_true(core(0).abort_cause == `RBH_CAUSE_CONFLICT && core(0).abort_line == line,
                    "commit cycle: abort not a conflict on the snooped line");
        expect_true(accept_edge <= event_edge - 4, "commit cycle: snoop in E-3 or later aborted");
        expect_true(!u_home.snoop_has_data[0][id] ||
                    snoop_data_of(0, id)[7*64+56+:8] == old_byte,
                    "commit cycle: aborted transaction's data left the cache");
        core(0).acknowledge();
      end
      u_home.release_snoop(0, id);
    end
    expect_true(sees_live > 0 && sees_committed > 0,
                "commit cycle: the sweep did not reach both sides of the commit point");
    final_checks();
  endtask

  // Refill for a miss whose transaction aborted
  task automatic test_refill_after_abort();
    tb_access a;
    tb_access late;
    bit committed;
    int id;
    longint start;
    line_t line = make_line(90, 1000);
    reset_system();
    u_home.hold_data[line] = 1;
    tbegin(core(0));
    late = core(0).issue(0, byte_addr(line, 2), 8'hFF, 0, 1, 0);
    wait_log(0, 0, `RBH_REQ_READ_SHARED, line, 0);
    tabort(core(0), 8'h01);
    core(0).acknowledge();
    note("refill after abort: releasing the refill");
    u_home.hold_data[line] = 0;
    wait_log(0, 3, -1, 0, 0);
    edges(20);
    expect_true(late.response < 0, "refill after abort: discarded load got a response");
    start = cycle;
    core(0).load(byte_addr(line, 2), 8'hFF, 0, 0, a);
    expect_true(u_home.count_log(0, 0, -1, line, start) == 0,
                "refill after abort: line was not installed");
    tbegin(core(0));
    snoop_now(0, `RBH_SNP_INVALIDATE, line, id);
    u_home.release_snoop(0, id);
    tcommit(core(0), committed);
    expect_true(committed, "refill after abort: installed line carried a read bit");
    final_checks();
  endtask

  // Clean copy still in the write-back buffer when a snoop hits the line
  task automatic test_clean_copy_snoop();
    tb_access a;
    int id;
    bit [63:0] value;
    line_t line = make_line(100, 1100);
    longint start;
    reset_system();
    own_line(core(0), line);
    u_home.hold_line[line] = 1;
    start = cycle;
    tbegin(core(0));
    core(0).store(byte_addr(line, 7), 8'h80, {8'hC3, 56'h0}, 1, 0, a);
    wait_log(0, 0, `RBH_REQ_WB_KEEP, line, start);
    snoop_now(0, `RBH_SNP_INVALIDATE, line, id);
    expect_abort(core(0), `RBH_CAUSE_CONFLICT, line, "clean copy");
    expect_true(u_home.snoop_has_data[0][id] &&
                snoop_data_of(0, id)[7*64+56+:8] == 8'(line[7:0] ^ 8'h5A),
                "clean copy: snoop not answered with the clean copy");
    u_home.release_snoop(0, id);
    u_home.hold_line[line] = 0;
    core(0).acknowledge();
    agent_load(0, byte_addr(line, 7), 8'h80, value);
    expect_true(value[63:56] == 8'(line[7:0] ^ 8'h5A), "clean copy: memory lost the clean copy");
    final_checks();
  endtask

  // Every way of a set in the write set while another miss waits on the set
  task automatic test_capacity_set_full();
    tb_access first;
    tb_access second;
    tb_access other;
    line_t missing = make_line(110, 1300);
    reset_system();
    for (int t = 0; t < 8; t++) own_line(core(0), make_line(110, 1200 + t));
    tbegin(core(0));
    for (int t = 0; t < 8; t++)
      core(0).store(byte_addr(make_line(110, 1200 + t), 1), 8'hFF, 64'(t), 1, 0, first);
    u_home.hold_data[missing] = 1;
    first = core(0).issue(0, byte_addr(missing, 0), 8'hFF, 0, 1, 0);
    second = core(0).issue(0, byte_addr(missing, 1), 8'hFF, 0, 1, 0);
    if (HARTS == 2) other = core(0, 1).issue(0, byte_addr(missing, 2), 8'hFF, 0, 0, 0);
    edges(30);
    u_home.hold_data[missing] = 0;
    expect_abort(core(0), `RBH_CAUSE_CAPACITY, missing, "capacity");
    core(0).acknowledge();
    if (HARTS == 2) core(0, 1).wait_access(other);
    for (int t = 0; t < 8; t++) read_line(core(0), make_line(110, 1200 + t));
    read_line(core(0), missing);
    final_checks();
  endtask

  // Both harts store to one line in the same cycle
  // Stores of both harts to one line take effect in entry order: 1 when hart 0's goes first
  function automatic int same_line_order(tb_access a0, tb_access a1);
    if (a0.entry < a1.entry) return 1;
    if (a0.entry > a1.entry) return 0;
    return -1;
  endfunction

  task automatic test_smt2_same_line_store();
    tb_access a0;
    tb_access a1;
    int order;
    bit committed0;
    bit committed1;
    line_t line = make_line(120, 1400);
    reset_system();
    own_line(core(0), line);
    note("same line: plain stores of both harts");
    a0 = core(0, 0).issue(1, byte_addr(line, 0), 8'hFF, 64'hA0, 0, 0);
    a1 = core(0, 1).issue(1, byte_addr(line, 0), 8'hFF, 64'hB1, 0, 0);
    core(0, 0).wait_access(a0);
    core(0, 1).wait_access(a1);
    order = same_line_order(a0, a1);
    note($sformatf("same line: plain stores accepted in cycles %0d and %0d", a0.accept,
                   a1.accept));
    for (int h = 0; h < 2; h++) begin
      tb_access value;
      core(0, h).load(byte_addr(line, 0), 8'hFF, 0, 0, value);
      if (order >= 0)
        expect_true(value.rdata == (order == 1 ? 64'hB1 : 64'hA0), $sformatf(
                    "same line: hart %0d read 0x%0h after the stores of both harts", h,
                    value.rdata));
    end

    note("same line: transactional stores of both harts");
    tbegin(core(0, 0));
    tbegin(core(0, 1));
    a0 = core(0, 0).issue(1, byte_addr(line, 1), 8'hFF, 64'hA1, 1, 0);
    a1 = core(0, 1).issue(1, byte_addr(line, 2), 8'hFF, 64'hB2, 1, 0);
    core(0, 0).wait_accepted(a0);
    core(0, 1).wait_accepted(a1);
    edges(10);
    fork
      begin
        if (!core(0, 0).abort_seen) tcommit(core(0, 0), committed0);
        else committed0 = 0;
      end
      begin
        if (!core(0, 1).abort_seen) tcommit(core(0, 1), committed1);
        else committed1 = 0;
      end
    join
    expect_true(!(committed0 && committed1), "same line: both transactions committed");
    expect_true(committed0 || committed1, "same line: neither transaction committed");
    order = same_line_order(a0, a1);
    note($sformatf("same line: transactional stores accepted in cycles %0d and %0d", a0.accept,
                   a1.accept));
    if (order == 1) expect_true(!committed0, "same line: hart 0 committed although hart 1 won");
    if (order == 0) expect_true(!committed1, "same line: hart 1 committed although hart 0 won");
    if (!committed0) begin
      expect_true(core(0, 0).abort_cause == `RBH_CAUSE_CONFLICT && core(0, 0).abort_line == line,
                  "same line: hart 0 abort not a conflict on the line");
      core(0, 0).acknowledge();
    end
    if (!committed1) begin
      expect_true(core(0, 1).abort_cause == `RBH_CAUSE_CONFLICT && core(0, 1).abort_line == line,
                  "same line: hart 1 abort not a conflict on the line");
      core(0, 1).acknowledge();
    end
    read_line(core(0, 0), line);
    final_checks();
  endtask

  // Fill one set with transactional reads so the first line overflows
  task automatic overflow_line(tb_core k, line_t line, int first_tag);
    tb_access a;
    for (int t = 0; t < 24; t++)
      k.load(byte_addr(make_line(int'(line[6:0]), first_tag + t), 0), 8'hFF, 1, 0, a);
  endtask

  // DR-1: SnpShared must see the signature
  task automatic test_dr1();
    tb_access a;
    bit [63:0] value;
    bit committed;
    line_t line = make_line(5, 1500);
    longint start;
    reset_system();
    u_home.grant_shared_percent = 0;
    tbegin(core(0));
    core(0).load(byte_addr(line, 0), 8'hFF, 1, 0, a);
    overflow_line(core(0), line, 1600);
    start = cycle;
    agent_load(0, byte_addr(line, 1), 8'hFF, value);
    expect_true(u_home.count_log(0, 2, `RBH_ST_S, line, start) == 1,
                "dr1: overflowed read-set line not answered S");
    agent_store(0, byte_addr(line, 1), 8'hFF, 64'hD1);
    edges(10);
    if (!core(0).abort_seen) begin
      tcommit(core(0), committed);
      expect_true(!committed, "dr1: transaction committed after a remote write to its read set");
    end else begin
      expect_abort(core(0), `RBH_CAUSE_CONFLICT, line, "dr1");
    end
    core(0).acknowledge();
    final_checks();
  endtask

  // DR-2: snoop after commit while the clean copy waits at the home
  task automatic test_dr2();
    for (int variant = 0; variant < 2; variant++) begin
      tb_access a;
      int id;
      bit committed;
      bit [63:0] value;
      line_t line = make_line(6, 1700 + variant);
      bit op = variant == 0 ? `RBH_SNP_INVALIDATE : `RBH_SNP_SHARED;
      longint start;
      if (variant == 0) reset_system();
      own_line(core(0), line);
      u_home.hold_line[line] = 1;
      start = cycle;
      tbegin(core(0));
      core(0).store(byte_addr(line, 7), 8'h80, {8'hE7, 56'h0}, 1, 0, a);
      wait_log(0, 0, `RBH_REQ_WB_KEEP, line, start);
      tcommit(core(0), committed);
      expect_true(committed, "dr2: transaction did not commit");
      snoop_now(0, op, line, id);
      expect_true(u_home.snoop_has_data[0][id] && snoop_data_of(0, id)[7*64+56+:8] == 8'hE7,
                  $sformatf("dr2: snoop %0d after commit did not carry the committed data", op));
      u_home.release_snoop(0, id);
      u_home.hold_line[line] = 0;
      agent_load(1, byte_addr(line, 7), 8'h80, value);
      expect_true(value[63:56] == 8'hE7, "dr2: committed data lost");
    end
    final_checks();
  endtask

  // DR-4: two misses to one set in adjacent cycles from both pipes
  task automatic test_dr4();
    tb_access load;
    tb_access store;
    tb_access a;
    int id;
    line_t line_a = make_line(7, 1800);
    line_t line_b = make_line(7, 1801);
    longint start;
    reset_system();
    load = core(0).issue(0, byte_addr(line_a, 1), 8'hFF, 0, 0, 0);
    store = core(0).issue(1, byte_addr(line_b, 1), 8'hFF, 64'h4444, 0, 0);
    core(0).wait_access(load);
    core(0).wait_access(store);
    start = cycle;
    core(0).load(byte_addr(line_a, 1), 8'hFF, 0, 0, a);
    core(0).load(byte_addr(line_b, 1), 8'hFF, 0, 0, a);
    expect_true(a.rdata == 64'h4444, "dr4: second line lost its store");
    expect_true(u_home.count_log(0, 0, -1, line_a, start) == 0 &&
                u_home.count_log(0, 0, -1, line_b, start) == 0,
                "dr4: lines missed again after their fills");
    snoop_now(0, `RBH_SNP_SHARED, line_b, id);
    expect_true(u_home.snoop_has_data[0][id] && snoop_data_of(0, id)[64+:64] == 64'h4444,
                "dr4: snoop of the stored line missed its data");
    u_home.release_snoop(0, id);
    snoop_now(0, `RBH_SNP_SHARED, line_a, id);
    expect_true(snoop_state_of(0, id) == `RBH_ST_S, "dr4: snoop of the loaded line not S");
    u_home.release_snoop(0, id);
    final_checks();
  endtask

  // DR-5: Upgrade marked on an MSHR granted S
  task automatic test_dr5();
    tb_access first;
    tb_access store;
    tb_access second;
    bit [63:0] value;
    line_t line = make_line(8, 1900);
    longint start;
    reset_system();
    agent_load(1, byte_addr(line, 0), 8'hFF, value);
    u_home.hold_data[line] = 1;
    start = cycle;
    first = core(0).issue(0, byte_addr(line, 0), 8'hFF, 0, 0, 0);
    wait_log(0, 0, `RBH_REQ_READ_SHARED, line, start);
    store = core(0).issue(1, byte_addr(line, 0), 8'hFF, 64'h5A5A_0000_1111_2222, 0, 0);
    second = core(0).issue(0, byte_addr(line, 0), 8'hFF, 0, 0, 0);
    edges(30);
    u_home.hold_data[line] = 0;
    core(0).wait_access(first);
    core(0).wait_access(store);
    core(0).wait_access(second);
    expect_true(second.rdata == 64'h5A5A_0000_1111_2222, $sformatf(
                "dr5: load behind the store read 0x%016h", second.rdata));
    expect_true(first.rdata == value, "dr5: first load did not read the old value");
    final_checks();
  endtask

  // Eight stores and eight loads parked on one missing line
  task automatic test_secondary_miss_overflow();
    tb_access list[$];
    line_t line = make_line(9, 2000);
    reset_system();
    note("secondary overflow: eight stores and eight loads to one missing line");
    u_home.hold_data[line] = 1;
    for (int i = 0; i < 8; i++)
      list.push_back(core(0).issue(1, byte_addr(line, i), 8'hFF, 64'(i * 3 + 1), 0, 0));
    for (int i = 0; i < 8; i++)
      list.push_back(core(0).issue(0, byte_addr(line, 7 - i), 8'hFF, 0, 0, 0));
    edges(40);
    u_home.hold_data[line] = 0;
    foreach (list[i]) core(0).wait_access(list[i]);
    // Check the loads accepted after their store, the scoreboard covers the rest
    for (int i = 0; i < 8; i++)
      if (list[7-i].accept <= list[8+i].accept)
        expect_true(list[8+i].rdata == 64'((7 - i) * 3 + 1), $sformatf(
                    "secondary overflow: load of doubleword %0d read 0x%0h", 7 - i,
                    list[8+i].rdata));
    final_checks();
  endtask

  // More misses than MSHRs while the home holds the refills
  task automatic test_all_mshrs_busy();
    tb_access list[$];
    reset_system();
    note("mshrs: twenty misses with sixteen MSHRs");
    for (int i = 0; i < 20; i++) u_home.hold_data[make_line(10 + i, 2100)] = 1;
    for (int i = 0; i < 20; i++) begin
      list.push_back(core(0).issue(i % 2, byte_addr(make_line(10 + i, 2100), 1), 8'hFF,
                                   64'(i), 0, 0));
      list.push_back(core(0).issue(0, byte_addr(make_line(10 + i, 2100), 2), 8'hFF, 0, 0, 0));
    end
    edges(60);
    for (int i = 0; i < 20; i++) u_home.hold_data[make_line(10 + i, 2100)] = 0;
    foreach (list[i]) core(0).wait_access(list[i]);
    final_checks();
  endtask

  // DR-7: a store hit to a line in the other hart's signature
  task automatic test_dr7();
    tb_access a;
    line_t line = make_line(11, 2200);
    reset_system();
    tbegin(core(0, 0));
    core(0, 0).load(byte_addr(line, 0), 8'hFF, 1, 0, a);
    overflow_line(core(0, 0), line, 2300);
    core(0, 1).load(byte_addr(line, 1), 8'hFF, 0, 0, a);
    core(0, 1).store(byte_addr(line, 1), 8'hFF, 64'h77, 0, 0, a);
    expect_abort(core(0, 0), `RBH_CAUSE_CONFLICT, line, "dr7");
    core(0, 0).acknowledge();
    final_checks();
  endtask

  // DR-3: transactional load and the other hart's store in one cycle
  task automatic test_dr3();
    line_t line = make_line(12, 2400);
    reset_system();
    own_line(core(0, 0), line);
    for (int variant = 0; variant < 2; variant++) begin
      int tries = 0;
      bit done = 0;
      while (!done && tries < 8) begin
        tb_access load;
        tb_access store;
        bit committed;
        tries++;
        if (variant == 1) tbegin(core(0, 0));
        tbegin(core(0, 1));
        load = core(0, 1).issue(0, byte_addr(line, 2), 8'hFF, 0, 1, 0);
        store = core(0, 0).issue(1, byte_addr(line, 3), 8'hFF, 64'(tries), variant, 0);
        core(0, 0).wait_accepted(store);
        core(0, 1).wait_accepted(load);
        edges(10);
        if (load.entry == store.entry) begin
          done = 1;
          expect_abort(core(0, 1), `RBH_CAUSE_CONFLICT, line, "dr3");
        end
        if (variant == 1) begin
          if (!core(0, 0).abort_seen) tcommit(core(0, 0), committed);
          else core(0, 0).acknowledge();
        end
        if (core(0, 1).abort_seen) core(0, 1).acknowledge();
        else tcommit(core(0, 1), committed);
      end
      expect_true(done, "dr3: could not present the load and store in one cycle");
    end
    final_checks();
  endtask

  // DR-8: commands and transactional accesses between the abort and TACK
  task automatic test_dr8();
    tb_access a;
    tb_access stale[$];
    bit committed;
    bit [63:0] value;
    line_t line = make_line(13, 2500);
    reset_system();
    own_line(core(0), line);
    tbegin(core(0));
    tbegin(core(0));
    core(0).store(byte_addr(line, 0), 8'hFF, 64'h1, 1, 0, a);
    core(0).issue_command(`RBH_CMD_TABORT, 8'h22);
    for (int n = 0; n < 8; n++) begin
      void'(core(0).issue_command(`RBH_CMD_TBEGIN, 0));
      stale.push_back(core(0).issue(1, byte_addr(line, 1), 8'hFF, 64'hBAD, 1, 0));
      stale.push_back(core(0).issue(0, byte_addr(line, 1), 8'hFF, 0, 1, 0));
      edges(1);
    end
    core(0).wait_abort();
    for (int n = 0; n < 8; n++) begin
      void'(core(0).issue_command(n % 2 ? `RBH_CMD_TBEGIN : `RBH_CMD_TABORT, 8'h33));
      stale.push_back(core(0).issue(1, byte_addr(line, 1), 8'hFF, 64'hBAD, 1, 0));
      edges(1);
    end
    edges(10);
    core(0).withdraw();
    core(0).acknowledge();
    foreach (stale[i])
      expect_true(stale[i].response < 0, "dr8: access after the abort got a response");
    tbegin(core(0));
    core(0).store(byte_addr(line, 2), 8'hFF, 64'h2, 1, 0, a);
    tcommit(core(0), committed);
    expect_true(committed, "dr8: retry after TACK did not commit at depth 1");
    agent_load(0, byte_addr(line, 1), 8'hFF, value);
    expect_true(value != 64'hBAD, "dr8: dropped store took effect");
    final_checks();
  endtask

  // Accesses presented in reset and in the first cycle after it
  task automatic test_reset_first_cycle();
    tb_access a;
    tb_access b;
    line_t line = make_line(14, 2600);
    reset_first_strict = 1;
    reset_system();
    own_line(core(0), line);
    @(negedge clk);
    rst_n = 0;
    edges(3);
    scoreboard.clear();
    foreach (u_home.memory[l]) scoreboard.base[l] = u_home.memory[l];
    a = core(0).issue(1, byte_addr(line, 0), 8'hFF, 64'hF1F1, 0, 0);
    b = core(0).issue(0, byte_addr(line, 0), 8'hFF, 0, 0, 0);
    edges(3);
    expect_true(a.accept < 0 && b.accept < 0, "reset: access accepted during reset");
    @(negedge clk);
    rst_n = 1;
    note("reset: released with a load and a store presented");
    core(0).wait_access(a);
    core(0).wait_access(b);
    expect_true(b.rdata == 64'hF1F1, "reset: load after the first store read the wrong value");
    note($sformatf("reset: store accepted %0d cycles after reset", a.accept - reset_release));
    final_checks();
  endtask

  // Line k of a footprint spread over every set
  function automatic line_t footprint_line(int k);
    return make_line(k % 128, 3000 + k / 128);
  endfunction

  // Load-to-use of hits with every class of byte enables
  task automatic test_load_hit_latency();
    tb_access list[$];
    bit [7:0] classes[6] = '{8'hFF, 8'h01, 8'h80, 8'h0F, 8'hF0, 8'h3C};
    int worst = 0;
    int best = 99;
    reset_system();
    for (int k = 0; k < 16; k++) own_line(core(0), footprint_line(k));
    for (int n = 0; n < 240; n++) begin
      bit [7:0] be = n < 120 ? classes[n % 6] : 8'(core(0).rng.next()) | 8'h10;
      list.push_back(core(0).issue(0, byte_addr(footprint_line(n % 16), n % 8), be, 0, 0, 0));
    end
    foreach (list[i]) begin
      int latency;
      core(0).wait_access(list[i]);
      latency = int'(list[i].response - list[i].accept);
      if (latency > worst) worst = latency;
      if (latency < best) best = latency;
    end
    expect_true(best == 3, $sformatf("load hit latency: shortest %0d cycles", best));
    measure("load_to_use", worst, 3, worst == 3);
    final_checks();
  endtask

  // One load and one store per cycle at 100 % hits
  task automatic test_measure_throughput();
    tb_access loads[$];
    tb_access stores[$];
    int count = 2000;
    int stall_reports = 0;
    int stored_dw[$];
    longint first;
    longint last;
    int rate;
    reset_system();
    for (int k = 0; k < 64; k++) own_line(core(0), footprint_line(k));
    note("throughput: mixed stream");
    for (int n = 0; n < count; n++) begin
      int line_index = core(0).rng.range(0, 63);
      int dw = core(0).rng.range(0, 7);
      int load_dw;
      bit [7:0] be = core(0).rng.chance(50) ? 8'hFF : 8'(core(0).rng.next());
      bit clash;
      if (be == 0) be = 8'h01;
      stores.push_back(core(0).issue(1, byte_addr(footprint_line(line_index), dw), be,
                                     core(0).rng.wide(), 0, 0));
      stored_dw.push_back(line_index * 8 + dw);
      do begin
        load_dw = core(0).rng.range(0, 511);
        clash = 0;
        for (int back = 0; back < 5 && back <= n; back++)
          if (stored_dw[n-back] == load_dw) clash = 1;
      end while (clash);
      loads.push_back(core(0).issue(0, byte_addr(footprint_line(load_dw / 8), load_dw % 8),
                                    8'(core(0).rng.next()) | 8'h01, 0, 0, 0));
    end
    core(0).load_stalls = 0;
    core(0).store_stalls = 0;
    foreach (loads[i]) core(0).wait_access(loads[i]);
    foreach (stores[i]) core(0).wait_access(stores[i]);
    note($sformatf("throughput: %0d cycles with a load refused, %0d with a store refused",
                   core(0).load_stalls, core(0).store_stalls));
    for (int n = 101; n < count; n++)
      if (loads[n].accept != loads[n-1].accept + 1 && stall_reports++ < 5)
        note($sformatf("throughput: load %0d to 0x%011h waited %0d cycles, store in the same cycle to 0x%011h",
                       n, loads[n].addr, loads[n].accept - loads[n-1].accept - 1,
                       stores[n].addr));
    first = loads[100].accept;
    last = loads[count-1].accept;
    rate = int'(1000 * (count - 100) / (last - first + 1));
    measure("loads_per_1000_cycles", rate, 1000, rate >= 1000);
    first = stores[100].accept;
    last = stores[count-1].accept;
    rate = int'(1000 * (count - 100) / (last - first + 1));
    measure("stores_per_1000_cycles", rate, 1000, rate >= 1000);

    final_checks();
  endtask

  // Load every doubleword of the first lines of the footprint
  task automatic read_footprint(int lines);
    tb_access a;
    for (int k = 0; k < lines; k++)
      for (int dw = 0; dw < 8; dw++) core(0).load(byte_addr(footprint_line(k), dw), 8'hFF, 0, 0, a);
  endtask

  // Byte stores to one doubleword
  task automatic test_store_byte_burst();
    tb_access stores[$];
    int rate;
    reset_system();
    for (int k = 0; k < 64; k++) own_line(core(0), footprint_line(k));
    note("byte burst: eight byte stores per doubleword");
    for (int n = 0; n < 800; n++)
      stores.push_back(core(0).issue(1, byte_addr(footprint_line((n / 8) % 64), (n / 64) % 8),
                                     8'(1 << (n % 8)), core(0).rng.wide(), 0, 0));
    foreach (stores[i]) core(0).wait_access(stores[i]);
    rate = int'(1000 * 700 / (stores[799].accept - stores[100].accept + 1));
    measure("byte_burst_stores_per_1000_cycles", rate, 1000, rate >= 1000);
    read_footprint(64);
    final_checks();
  endtask

  // Word stores at a line stride
  task automatic test_store_strided_rate();
    tb_access stores[$];
    int rate;
    reset_system();
    for (int k = 0; k < 64; k++) own_line(core(0), footprint_line(k));
    note("strided stores: 4-byte stores at a 64-byte stride");
    for (int n = 0; n < 800; n++)
      stores.push_back(core(0).issue(1, byte_addr(footprint_line(n % 64), 2), 8'h0F << (4 * (n / 64 % 2)),
                                     core(0).rng.wide(), 0, 0));
    foreach (stores[i]) core(0).wait_access(stores[i]);
    rate = int'(1000 * 700 / (stores[799].accept - stores[100].accept + 1));
    measure("stride_stores_per_1000_cycles", rate, 1000, rate >= 1000);
    read_footprint(64);
    final_checks();
  endtask

  // Abort latency and cleanliness for growing footprints
  task automatic test_measure_abort_latency();
    int sizes[4] = '{1, 64, 512, 1024};
    int worst_snoop = 0;
    int worst_abort = 0;
    reset_system();
    u_home.grant_shared_percent = 0;
    u_home.send_gap_percent = 0;
    u_home.credit_gap_percent = 0;
    u_home.latency_max = 0;
    watchdog_extend(400000);
    foreach (sizes[n]) begin
      int size = sizes[n];
      for (int trigger = 0; trigger < 2; trigger++) begin
        tb_access a;
        int id;
        int latency;
        bit committed;
        longint start;
        note($sformatf("abort latency: footprint %0d, %s", size, trigger ? "TABORT" : "snoop"));
        for (int k = 0; k < size; k++) read_line(core(0), footprint_line(k));
        tbegin(core(0));
        for (int k = 0; k < size; k++) begin
          if (k % 2 == 0 || size == 1)
            a = core(0).issue(1, byte_addr(footprint_line(k), 3), 8'hFF, 64'hAB00 + k, 1, 0);
          else a = core(0).issue(0, byte_addr(footprint_line(k), 3), 8'hFF, 0, 1, 0);
        end
        core(0).wait_access(a);
        edges(10);
        if (trigger == 0) begin
          line_t target = footprint_line(size == 1 ? 0 : 1);
          snoop_now(0, `RBH_SNP_INVALIDATE, target, id);
          core(0).wait_abort();
          latency = int'(core(0).abort_edge - snoop_accept_edge[0][id]);
          u_home.release_snoop(0, id);
          if (latency > worst_snoop) worst_snoop = latency;
          expect_true(core(0).abort_cause == `RBH_CAUSE_CONFLICT && core(0).abort_line == target,
                      "abort latency: snoop abort cause or address");
        end else begin
          tb_command c;
          core(0).command(`RBH_CMD_TABORT, 8'h44, c);
          core(0).wait_abort();
          latency = int'(core(0).abort_edge - c.accept);
          if (latency > worst_abort) worst_abort = latency;
        end
        core(0).acknowledge();

        // Write-set lines must miss and read bits must be clear
        start = cycle;
        read_line(core(0), footprint_line(0));
        expect_true(u_home.count_log(0, 0, -1, footprint_line(0), start) == 1,
                    "abort latency: write-set line still valid after the abort");
        if (size > 2) begin
          tbegin(core(0));
          core(0).load(byte_addr(footprint_line(size - 2), 0), 8'hFF, 1, 0, a);
          snoop_now(0, `RBH_SNP_INVALIDATE, footprint_line(size - 1), id);
          u_home.release_snoop(0, id);
          tcommit(core(0), committed);
          expect_true(committed, "abort latency: read bit survived the abort");
        end
      end
    end
    measure("abort_latency_snoop", worst_snoop, 6, worst_snoop <= 6);
    measure("abort_latency_tabort", worst_abort, 6, worst_abort <= 6);
    final_checks();
  endtask

  // Commit latency with a store accepted with TCOMMIT, a snoop and a clean copy
  task automatic test_measure_commit_latency();
    int sizes[4] = '{1, 64, 512, 1024};
    int worst = 0;
    reset_system();
    u_home.grant_shared_percent = 0;
    u_home.send_gap_percent = 0;
    u_home.credit_gap_percent = 0;
    watchdog_extend(400000);
    foreach (sizes[n]) begin
      int size = sizes[n];
      tb_access a;
      tb_access last;
      tb_command c;
      int id;
      int latency;
      bit committed;
      line_t dirty = footprint_line(size - 1);
      note($sformatf("commit latency: footprint %0d", size));
      for (int k = 0; k < size - 1; k++) read_line(core(0), footprint_line(k));
      own_line(core(0), dirty);
      tbegin(core(0));
      for (int k = 0; k < size - 1; k++)
        a = core(0).issue(1, byte_addr(footprint_line(k), 5), 8'hFF, 64'hC000 + k, 1, 0);
      if (size > 1) core(0).wait_access(a);
      edges(5);
      @(posedge clk);
      last = core(0).issue(1, byte_addr(dirty, 5), 8'hFF, 64'hC0FF, 1, 0);
      c = core(0).issue_command(`RBH_CMD_TCOMMIT, 0);
      id = u_home.snoop_now(0, `RBH_SNP_SHARED, make_line(size % 128, 3950));
      note($sformatf("commit latency: footprint %0d, TCOMMIT presented", size));
      core(0).wait_outcome(committed);
      expect_true(committed, "commit latency: transaction aborted");
      expect_true(last.accept == c.accept, "commit latency: store not accepted with TCOMMIT");
      latency = int'(core(0).commit_edge - 1 - c.accept);
      if (latency > worst) worst = latency;
      while (!u_home.snoop_done(0, id)) @(posedge clk);
      u_home.release_snoop(0, id);
    end
    measure("commit_latency", worst, 3, worst <= 3);
    if (HARTS > 1) skid_commit_latency();
    final_checks();
  endtask

  // Commit latency with the committing hart's store in the store skid register
  // The other hart's load and store are accepted with TCOMMIT. Hart 1 also has a
  // plain load of its own accepted then, and hart 0 has none, so the store of the
  // committing hart enters second in both cases.
  task automatic skid_commit_latency();
    int worst = 0;
    for (int h = 0; h < HARTS; h++) begin
      tb_core k = core(0, h);
      tb_core other = core(0, 1 - h);
      tb_access own;
      tb_access beside;
      tb_access load_other;
      tb_access load_own;
      tb_command c;
      int latency;
      bit committed;
      line_t line = footprint_line(40 + h);
      line_t other_line = footprint_line(50 + h);
      line_t spare = footprint_line(60 + h);
      note($sformatf("commit latency: hart %0d store waits in the skid register", h));
      own_line(k, line);
      own_line(other, other_line);
      read_line(other, spare);
      read_line(k, spare);
      tbegin(k);
      own = k.issue(1, byte_addr(line, 2), 8'hFF, 64'hC100 + h, 1, 0);
      k.wait_access(own);
      edges(5);

      // Present every request of the cycle at one falling edge
      @(posedge clk);
      own = k.issue(1, byte_addr(line, 6), 8'hFF, 64'hC200 + h, 1, 0);
      c = k.issue_command(`RBH_CMD_TCOMMIT, 0);
      beside = other.issue(1, byte_addr(other_line, 1), 8'hFF, 64'hC300 + h, 0, 0);
      load_other = other.issue(0, byte_addr(spare, 3), 8'hFF, 0, 0, 0);
      load_own = h == 1 ? k.issue(0, byte_addr(spare, 4), 8'hFF, 0, 0, 0) : null;
      k.wait_outcome(committed);
      expect_true(committed, "commit latency: transaction with a waiting store aborted");
      expect_true(own.accept == c.accept && beside.accept == c.accept && load_other.accept == c.accept &&
                  (load_own == null || load_own.accept == c.accept),
                  "commit latency: the stores, loads and TCOMMIT were not accepted in one cycle");
      expect_true(own.entry == own.accept + 1, "commit latency: the committing hart's store did not wait");
      latency = int'(k.commit_edge - 1 - c.accept);
      note($sformatf("commit latency: hart %0d, commit point %0d cycles after TCOMMIT", h, latency));
      expect_true(latency <= 4, "commit latency: commit point more than 4 cycles after TCOMMIT with a waiting store");
      if (latency > worst) worst = latency;
      other.wait_access(beside);
      other.wait_access(load_other);
      if (load_own != null) k.wait_access(load_own);
    end
    measure("commit_latency_waiting_store", worst, 3, worst <= 3);
  endtask

  // Snoop answer bound with credits always available
  task automatic test_measure_snoop_answer();
    int id;
    u_home.send_gap_percent = 0;
    u_home.credit_gap_percent = 0;
    u_home.credit_limit = '{8, 15, 15};
    reset_system();
    snoop_bound_check = 1;
    for (int k = 0; k < 64; k++) begin
      if (k % 3 == 0) own_line(core(0), footprint_line(k));
      else if (k % 3 == 1) read_line(core(0), footprint_line(k));
    end
    for (int round = 0; round < 4; round++) begin
      for (int k = 0; k < 64; k++) begin
        snoop_now(0, (k + round) % 2 == 0 ? `RBH_SNP_SHARED : `RBH_SNP_INVALIDATE,
                  footprint_line(k), id);
        u_home.release_snoop(0, id);
      end
      for (int k = 0; k < 64; k += 2) own_line(core(0), footprint_line(k));
    end
    measure("snoop_answer_cycles", snoop_latency_max[0], 12, snoop_latency_max[0] <= 12);
    measure("snoop_last_beat_cycles", snoop_beat_latency_max[0], 14,
            snoop_beat_latency_max[0] <= 14);
    final_checks();
  endtask

  // Reset lengths of 1, 2 and 10 cycles with requests presented throughout
  task automatic test_reset_outputs();
    int lengths[3] = '{1, 2, 10};
    bit [31:0] value;
    reset_first_strict = 1;
    reset_system();
    foreach (lengths[n]) begin
      tb_access a;
      tb_access b;
      tb_command c;
      line_t line = make_line(15, 2700 + n);
      own_line(core(0), line);
      note($sformatf("reset outputs: reset for %0d cycles", lengths[n]));
      @(negedge clk);
      rst_n = 0;
      @(posedge clk);
      // Issue after the core models have sampled this edge, which clears them
      #1;
      scoreboard.clear();
      foreach (u_home.memory[l]) scoreboard.base[l] = u_home.memory[l];
      a = core(0).issue(0, byte_addr(line, 0), 8'hFF, 0, 0, 0);
      b = core(0).issue(1, byte_addr(line, 1), 8'hFF, 64'h1234, 0, 0);
      c = core(0).issue_command(`RBH_CMD_TBEGIN, 0);
      apb_psel[0] = 1;
      apb_pwrite[0] = 1;
      apb_paddr[0] = `RBH_REG_SEED0;
      apb_pwdata[0] = 32'h0;
      apb_penable[0] = 1;
      edges(lengths[n] - 1);
      @(negedge clk);
      apb_psel[0] = 0;
      apb_penable[0] = 0;
      expect_true(a.accept < 0 && b.accept < 0 && c.accept < 0,
                  "reset outputs: request accepted in reset");
      rst_n = 1;
      apb_read(0, `RBH_REG_SEED0, value);
      expect_true(value == 32'h9E37_79B9, "reset outputs: APB write taken in reset");
      apb_read(0, `RBH_REG_CTRL, value);
      expect_true(value == 32'((1 << HARTS) - 1), "reset outputs: CTRL not at its reset value");
      core(0).wait_access(a);
      core(0).wait_access(b);
      core(0).wait_command(c);
      begin
        bit committed;
        tcommit(core(0), committed);
        expect_true(committed, "reset outputs: TBEGIN of the first cycle did not open a transaction");
      end
    end
    final_checks();
  endtask

  // Protocol errors on DAT-in and RSP-in
  task automatic test_proto_err(bit response);
    bit [31:0] value;
    tb_access a;
    line_t line = make_line(16, 2800);
    reset_system();
    own_line(core(0), line);
    for (int n = 0; n < 4; n++) begin
      int delay = 0;
      bit [4:0] data_ids[4] = '{5'd16, 5'd5, 5'd20, 5'd29};
      edges(20);
      if (!response) u_home.inject_data(0, data_ids[n]);
      else if (n % 2 == 0) u_home.inject_response(0, `RBH_RSPI_WB_ACK, 5'(3 * n));
      else u_home.inject_response(0, `RBH_RSPI_UPG_GRANT, 5'(17 + n));
      edges(8);
      apb_read(0, `RBH_REG_ERR, value);
      expect_true(value == (response ? 32'h2 : 32'h1), $sformatf(
                  "protocol error: ERR reads 0x%0h after injection %0d", value, n));
      apb_write(0, `RBH_REG_CTRL, 32'h100 | 32'((1 << HARTS) - 1));
      edges(1);
      while (!cache_irq[0] && delay < 8) begin
        edges(1);
        delay++;
      end
      expect_true(delay == 0, $sformatf(
                  "protocol error: m_irq rose %0d cycles after the cycle that followed the IRQ_EN write",
                  delay));
      apb_write(0, `RBH_REG_ERR, value);
      apb_read(0, `RBH_REG_ERR, value);
      expect_true(value == 0, "protocol error: ERR not cleared by writing ones");
      edges(1);
      expect_true(!cache_irq[0], "protocol error: m_irq high with ERR clear");
      apb_write(0, `RBH_REG_CTRL, 32'((1 << HARTS) - 1));

      // Credits must have come back, so traffic keeps flowing
      for (int k = 0; k < 6; k++) read_line(core(0), make_line(16, 2801 + n * 6 + k));
    end

    // Inject while a read holds the targeted MSHR
    if (response) begin
      line_t held = make_line(16, 2900);
      int txn;
      longint start = cycle;
      note("protocol error: acknowledgment for an MSHR with a read outstanding");
      u_home.hold_data[held] = 1;
      a = core(0).issue(0, byte_addr(held, 0), 8'hFF, 0, 0, 0);
      wait_log(0, 0, `RBH_REQ_READ_SHARED, held, start);
      txn = u_home.last_txn(0, held);
      u_home.inject_response(0, `RBH_RSPI_WB_ACK, 5'(txn));
      u_home.inject_response(0, `RBH_RSPI_EVICT_ACK, 5'(txn));
      edges(10);
      u_home.hold_data[held] = 0;
      core(0).wait_access(a);
      apb_read(0, `RBH_REG_ERR, value);
      expect_true(value == 32'h2, $sformatf("protocol error: ERR reads 0x%0h", value));
    end
    final_checks();
  endtask

  task automatic check_plain_uncacheable(line_t line, string state);
    tb_access a;
    core(0).load(byte_addr(line, 3), 8'hFF, 0, 1, a);
    expect_true(a.err && a.rdata == 0 && a.response - a.accept == 3, $sformatf(
                "uncacheable: plain load while %s not an error response after 3 cycles", state));
    core(0).store(byte_addr(line, 3), 8'hFF, 64'hBAD, 0, 1, a);
    expect_true(a.err && a.response - a.accept == 3, $sformatf(
                "uncacheable: plain store while %s not an error response after 3 cycles", state));
  endtask

  // Every row of the uncacheable table
  task automatic test_uncacheable_access();
    tb_access a;
    line_t line = make_line(17, 2900);
    reset_system();
    own_line(core(0), line);
    note("uncacheable: plain and idle transactional accesses");
    for (int tx = 0; tx < 2; tx++) begin
      core(0).load(byte_addr(line, 0), 8'hFF, tx, 1, a);
      expect_true(a.err && a.rdata == 0 && a.response - a.accept == 3,
                  "uncacheable: load not an error response after 3 cycles");
      core(0).store(byte_addr(line, 0), 8'hFF, 64'hBAD, tx, 1, a);
      expect_true(a.err && a.response - a.accept == 3,
                  "uncacheable: store not an error response after 3 cycles");
    end
    note("uncacheable: plain access while active");
    tbegin(core(0));
    core(0).load(byte_addr(make_line(17, 2901), 0), 8'hFF, 1, 0, a);
    check_plain_uncacheable(line, "active");
    edges(8);
    expect_true(!core(0).abort_seen, "uncacheable: plain access aborted the transaction");
    note("uncacheable: transactional store while active");
    a = core(0).issue(1, byte_addr(line, 1), 8'hFF, 64'hBAD, 1, 1);
    expect_abort(core(0), `RBH_CAUSE_UNCACHE, line, "uncacheable");
    note("uncacheable: transactional access while aborted");
    a = core(0).issue(0, byte_addr(line, 2), 8'hFF, 0, 1, 1);
    edges(10);
    core(0).withdraw();
    check_plain_uncacheable(line, "aborted");
    core(0).acknowledge();
    expect_true(a.response < 0, "uncacheable: access while aborted got a response");
    read_line(core(0), line);
    final_checks();
  endtask

  // Nesting to depth 15, and the sixteenth TBEGIN
  task automatic test_tx_nesting_depth();
    tb_access a;
    tb_command c;
    bit committed;
    line_t line = make_line(18, 3000);
    reset_system();
    own_line(core(0), line);
    for (int d = 0; d < 15; d++) tbegin(core(0));
    core(0).store(byte_addr(line, 0), 8'hFF, 64'h15, 1, 0, a);
    for (int d = 0; d < 14; d++) core(0).command(`RBH_CMD_TCOMMIT, 0, c);
    edges(8);
    expect_true(core(0).commits == 0 && !core(0).abort_seen,
                "nesting: inner TCOMMIT ended the transaction");
    tcommit(core(0), committed);
    expect_true(committed, "nesting: outermost TCOMMIT did not commit");
    for (int d = 0; d < 16; d++) tbegin(core(0));
    expect_abort(core(0), `RBH_CAUSE_NESTING, 0, "nesting");
    core(0).acknowledge();
    final_checks();
  endtask

  // TBEGIN with TM_EN clear, and TM_EN cleared during a transaction
  task automatic test_tx_tm_disabled();
    tb_access a;
    bit committed;
    line_t line = make_line(19, 3100);
    reset_system();
    own_line(core(0), line);
    apb_write(0, `RBH_REG_CTRL, 32'((1 << HARTS) - 2));
    tbegin(core(0));
    expect_abort(core(0), `RBH_CAUSE_EXPLICIT, 0, "tm_en");
    expect_true(core(0).abort_code == 0, "tm_en: code not zero");
    core(0).acknowledge();
    apb_write(0, `RBH_REG_CTRL, 32'((1 << HARTS) - 1));
    tbegin(core(0));
    core(0).store(byte_addr(line, 0), 8'hFF, 64'h77, 1, 0, a);
    apb_write(0, `RBH_REG_CTRL, 32'((1 << HARTS) - 2));
    tcommit(core(0), committed);
    expect_true(committed, "tm_en: clearing TM_EN aborted the live transaction");
    apb_write(0, `RBH_REG_CTRL, 32'((1 << HARTS) - 1));
    final_checks();
  endtask

  // TABORT with random codes at several depths
  task automatic test_tx_abort_explicit();
    tb_access a;
    tb_command c;
    int worst = 0;
    line_t line = make_line(20, 3200);
    reset_system();
    own_line(core(0), line);
    for (int n = 0; n < 8; n++) begin
      bit [7:0] code = 8'(core(0).rng.next());
      for (int d = 0; d <= n % 4; d++) tbegin(core(0));
      core(0).store(byte_addr(line, n), 8'hFF, 64'(n), 1, 0, a);
      core(0).command(`RBH_CMD_TABORT, code, c);
      expect_abort(core(0), `RBH_CAUSE_EXPLICIT, 0, "explicit");
      expect_true(core(0).abort_code == code, "explicit: wrong code");
      if (core(0).abort_edge - c.accept > worst) worst = int'(core(0).abort_edge - c.accept);
      core(0).acknowledge();
    end
    expect_true(worst <= 6, $sformatf("explicit: abort event %0d cycles after TABORT", worst));
    read_line(core(0), line);
    final_checks();
  endtask

  // Interrupts in idle, while active and in the aborted state
  task automatic test_tx_abort_interrupt();
    tb_access a;
    bit committed;
    line_t line = make_line(21, 3300);
    reset_system();
    own_line(core(0), line);
    core(0).irq_level = 1;
    edges(5);
    core(0).irq_level = 0;
    expect_true(core(0).aborts == 0, "interrupt: irq in idle caused an abort");

    // The hart is still idle in the cycle of its TBEGIN
    note("interrupt: irq high only in the TBEGIN cycle");
    begin
      tb_command c = core(0).issue_command(`RBH_CMD_TBEGIN, 0);
      longint raised;
      core(0).irq_level = 1;
      @(posedge clk);
      raised = cycle;
      #1;
      core(0).irq_level = 0;
      core(0).wait_command(c);
      expect_true(c.accept == raised, $sformatf(
                  "interrupt: TBEGIN accepted in cycle %0d, irq high in cycle %0d", c.accept,
                  raised));
      core(0).store(byte_addr(line, 2), 8'hFF, 64'h3, 1, 0, a);
      edges(8);
      expect_true(core(0).aborts == 0, "interrupt: irq in the TBEGIN cycle caused an abort");
      tcommit(core(0), committed);
      expect_true(committed, "interrupt: transaction begun with irq high did not commit");
    end
    note("interrupt: irq while active");
    tbegin(core(0));
    core(0).store(byte_addr(line, 0), 8'hFF, 64'h1, 1, 0, a);
    core(0).irq_level = 1;
    @(posedge clk);
    begin
      longint raised = cycle;
      edges(2);
      core(0).irq_level = 0;
      expect_abort(core(0), `RBH_CAUSE_INTERRUPT, 0, "interrupt");
      expect_true(core(0).abort_edge - raised <= 6, "interrupt: abort event later than 6 cycles");
    end
    core(0).irq_level = 1;
    edges(3);
    core(0).irq_level = 0;
    core(0).acknowledge();
    expect_true(core(0).aborts == 1, "interrupt: irq in the aborted state caused another abort");
    tbegin(core(0));
    core(0).store(byte_addr(line, 1), 8'hFF, 64'h2, 1, 0, a);
    tcommit(core(0), committed);
    expect_true(committed, "interrupt: transaction after the interrupt did not commit");
    final_checks();
  endtask

  // Plain loads and stores presented in every cycle after an outermost TCOMMIT
  task automatic test_tx_port_hold_commit();
    tb_access a;
    tb_access plain[$];
    tb_command c;
    bit committed;
    line_t line = make_line(22, 3400);
    reset_system();
    own_line(core(0), line);
    read_line(core(0), make_line(22, 3401));
    tbegin(core(0));
    core(0).store(byte_addr(line, 0), 8'hFF, 64'hAA, 1, 0, a);
    c = core(0).issue_command(`RBH_CMD_TCOMMIT, 0);
    core(0).wait_command(c);
    for (int n = 0; n < 6; n++) begin
      plain.push_back(core(0).issue(0, byte_addr(make_line(22, 3401), n), 8'hFF, 0, 0, 0));
      plain.push_back(core(0).issue(1, byte_addr(make_line(22, 3401), n), 8'hFF, 64'(n), 0, 0));
    end
    core(0).wait_outcome(committed);
    expect_true(committed, "port hold: transaction did not commit");
    foreach (plain[i]) begin
      core(0).wait_access(plain[i]);
      expect_true(plain[i].accept >= core(0).commit_edge,
                  "port hold: plain access accepted before the commit event");
    end
    final_checks();
  endtask

  // A miss on a line whose WriteBack the home holds back
  task automatic test_wbuf_same_line_order();
    tb_access a;
    line_t line = make_line(23, 3500);
    longint start;
    reset_system();
    own_line(core(0), line);
    u_home.hold_line[line] = 1;
    start = cycle;
    for (int t = 1; t <= 10; t++) own_line(core(0), make_line(23, 3500 + t));
    if (u_home.count_log(0, 0, `RBH_REQ_WB_RELEASE, line, start) == 0)
      fail("wbuf order: the line was not evicted");
    a = core(0).issue(0, byte_addr(line, 7), 8'hFF, 0, 0, 0);
    edges(50);
    expect_true(u_home.count_log(0, 0, `RBH_REQ_READ_SHARED, line, start) == 0,
                "wbuf order: read sent while the WriteBack was outstanding");
    u_home.hold_line[line] = 0;
    core(0).wait_access(a);
    expect_true(a.rdata[63:56] == 8'(line[7:0] ^ 8'h5A), "wbuf order: read missed the written-back data");
    final_checks();
  endtask

  // SnpInvalidate takes the shared copy while an Upgrade is outstanding
  task automatic test_upgrade_lost_copy();
    tb_access a;
    int id;
    bit [63:0] value;
    line_t line = make_line(24, 3600);
    longint start;
    reset_system();
    agent_load(0, byte_addr(line, 0), 8'hFF, value);
    read_line(core(0), line);
    u_home.hold_line[line] = 1;
    start = cycle;
    a = core(0).issue(1, byte_addr(line, 2), 8'hFF, 64'h2468, 0, 0);
    wait_log(0, 0, `RBH_REQ_UPGRADE, line, start);
    snoop_now(0, `RBH_SNP_INVALIDATE, line, id);
    expect_true(snoop_state_of(0, id) == `RBH_ST_I && !u_home.snoop_has_data[0][id],
                "lost copy: shared line not answered I without data");
    u_home.release_snoop(0, id);
    u_home.hold_line[line] = 0;
    core(0).wait_access(a);
    expect_true(u_home.count_log(0, 5, -1, line, start) == 1, "lost copy: Upgrade not answered with data");
    agent_load(1, byte_addr(line, 2), 8'hFF, value);
    expect_true(value == 64'h2468, "lost copy: store lost");
    final_checks();
  endtask

  // Count woken requests of cache 0 that come back without completing
  int wake_failures;

  task automatic count_wake_failures();
    forever begin
      @(posedge clk);
      if (gen_cache[0].u_cache.u_cache.wklf_valid && !gen_cache[0].u_cache.u_cache.wklf_ok)
        wake_failures++;
      if (gen_cache[0].u_cache.u_cache.wksf_valid && !gen_cache[0].u_cache.u_cache.wksf_ok)
        wake_failures++;
    end
  endtask

  // A lost Upgrade answered with data wakes a store and loads while a snoop line read takes
  // the banks, so some woken request retries. The stores must survive.
  task automatic test_upgrade_lost_copy_wake();
    tb_access stores[$];
    tb_access loads[$];
    tb_access a;
    int id;
    int reached = 0;
    int failures;
    bit committed;
    bit [63:0] value;
    line_t line = make_line(24, 3610);
    line_t dirty = make_line(29, 3620);
    longint start;
    reset_system();
    u_home.latency_max = 0;
    u_home.send_gap_percent = 0;
    u_home.credit_gap_percent = 0;
    fork
      count_wake_failures();
    join_none

    for (int round = 0; round < 32; round++) begin
      bit tx = round[0];
      bit [63:0] data = 64'h5A5A_0000_0000_0000 | 64'(round);
      int delay = round / 2;

      // Share the line, own a dirty line for the snoop read
      agent_load(0, byte_addr(line, 0), 8'hFF, value);
      read_line(core(0), line);
      own_line(core(0), dirty);

      // Park a store and three loads behind the Upgrade, then take the shared copy
      u_home.hold_line[line] = 1;
      start = cycle;
      if (tx) tbegin(core(0));
      stores = {};
      loads = {};
      stores.push_back(core(0).issue(1, byte_addr(line, 2), 8'hA5, data, tx, 0));
      wait_log(0, 0, `RBH_REQ_UPGRADE, line, start);
      for (int dw = 4; dw < 7; dw++) loads.push_back(core(0).issue(0, byte_addr(line, dw), 8'hFF, 0, tx, 0));
      stores.push_back(core(0).issue(1, byte_addr(line, 7), 8'hFF, ~data, tx, 0));
      edges(6);
      snoop_now(0, `RBH_SNP_INVALIDATE, line, id);
      u_home.release_snoop(0, id);

      // Release the Upgrade and read the dirty line while the woken requests run
      u_home.hold_line[line] = 0;
      wait_log(0, 5, -1, line, start);
      failures = wake_failures;
      edges(delay);
      id = u_home.snoop_now(0, `RBH_SNP_SHARED, dirty);
      foreach (stores[i]) core(0).wait_access(stores[i]);
      foreach (loads[i]) core(0).wait_access(loads[i]);
      while (!u_home.snoop_done(0, id)) edges(1);
      u_home.release_snoop(0, id);
      if (tx) tcommit(core(0), committed);
      else committed = 1;

      // Count rounds where a woken request retried after the data
      if (wake_failures > failures) reached++;

      // Read back through an agent, which checks against the reference model
      agent_load(1, byte_addr(line, 2), 8'hFF, value);
      agent_load(1, byte_addr(line, 7), 8'hFF, value);
      if (committed) begin
        expect_true(value == ~data, $sformatf("lost copy wake: round %0d store of dw 7 lost", round));
      end
    end
    note($sformatf("lost copy wake: %0d of 32 rounds retried a woken request after the data",
                   reached));
    expect_true(reached > 0, "lost copy wake: no woken request retried after the data");
    final_checks();
  endtask

  // Two-hart cross checks: loads on the other hart's W lines
  task automatic test_smt2_load_hits_other_w();
    tb_access a;
    line_t line = make_line(25, 3700);
    reset_system();
    own_line(core(0, 0), line);
    for (int tx = 0; tx < 2; tx++) begin
      tbegin(core(0, 0));
      core(0, 0).store(byte_addr(line, 1), 8'hFF, 64'hAB, 1, 0, a);
      if (tx) tbegin(core(0, 1));
      core(0, 1).load(byte_addr(line, 1), 8'hFF, tx, 0, a);
      expect_abort(core(0, 0), `RBH_CAUSE_CONFLICT, line, "other w");
      expect_true(a.rdata != 64'hAB, "other w: load saw the aborted store");
      core(0, 0).acknowledge();
      if (tx) begin
        bit committed;
        tcommit(core(0, 1), committed);
      end
    end
    final_checks();
  endtask

  // Two-hart cross checks: stores on the other hart's R and W lines
  task automatic test_smt2_store_hits_other_set();
    tb_access a;
    line_t line = make_line(26, 3800);
    reset_system();
    own_line(core(0, 0), line);
    for (int kind = 0; kind < 2; kind++) begin
      tbegin(core(0, 0));
      if (kind == 0) core(0, 0).load(byte_addr(line, 1), 8'hFF, 1, 0, a);
      else core(0, 0).store(byte_addr(line, 1), 8'hFF, 64'hCD, 1, 0, a);
      core(0, 1).store(byte_addr(line, 2), 8'hFF, 64'(kind + 5), 0, 0, a);
      expect_abort(core(0, 0), `RBH_CAUSE_CONFLICT, line, "other set");
      core(0, 0).acknowledge();
    end
    read_line(core(0, 0), line);
    final_checks();
  endtask

  // Two-hart cross checks: a store miss on a line in the other hart's signature
  task automatic test_smt2_store_miss_signature();
    tb_access a;
    line_t line = make_line(27, 3900);
    reset_system();
    tbegin(core(0, 0));
    core(0, 0).load(byte_addr(line, 0), 8'hFF, 1, 0, a);
    overflow_line(core(0, 0), line, 4100);
    core(0, 1).store(byte_addr(line, 1), 8'hFF, 64'h99, 0, 0, a);
    expect_abort(core(0, 0), `RBH_CAUSE_CONFLICT, line, "store miss signature");
    core(0, 0).acknowledge();
    final_checks();
  endtask

  // H3 hash of the signature, from the register description
  function automatic bit [11:0] signature_hash(int k, bit [31:0] seed, line_t line);
    bit [11:0] hash = 0;
    for (int i = 0; i < 38; i++) begin
      if (line[i]) begin
        bit [31:0] row = (seed ^ (32'h9E37_79B9 * 32'(i + 1))) >> ((i + 10 * k) % 20);
        hash ^= row[11:0];
      end
    end
    return hash;
  endfunction

  // False conflicts of SnpShared against 256 overflowed lines
  task automatic test_measure_sig_false_conflicts();
    bit signature[4096];
    int shared = 0;
    int unpredicted = 0;
    tb_rng picker = new(64'h5167);
    tb_access a;
    bit committed;
    reset_system();
    u_home.send_gap_percent = 0;
    u_home.credit_gap_percent = 0;
    u_home.latency_max = 0;
    tbegin(core(0));
    for (int t = 0; t < 264; t++) begin
      line_t line = make_line(33, 5000 + t);
      core(0).load(byte_addr(line, 0), 8'hFF, 1, 0, a);
      signature[signature_hash(0, 32'h9E37_79B9, line)] = 1;
      signature[signature_hash(1, 32'h7F4A_7C15, line)] = 1;
    end
    note("signature: 264 lines read, sending 10000 SnpShared");
    for (int n = 0; n < 10000; n++) begin
      int id;
      bit [31:0] tag = picker.next();
      line_t line = {tag[30:0], 7'(picker.range(34, 127))};
      bit predicted = signature[signature_hash(0, 32'h9E37_79B9, line)] &&
          signature[signature_hash(1, 32'h7F4A_7C15, line)];
      snoop_now(0, `RBH_SNP_SHARED, line, id);
      if (snoop_state_of(0, id) == `RBH_ST_S) begin
        shared++;
        if (!predicted) unpredicted++;
      end
      u_home.release_snoop(0, id);
    end
    expect_true(unpredicted == 0, $sformatf("signature: %0d S answers not predicted by the hash",
                                            unpredicted));
    expect_true(!core(0).abort_seen, "signature: SnpShared aborted the transaction");
    tcommit(core(0), committed);
    measure("sig_false_conflicts_per_10000", shared, 200, shared <= 200);
    final_checks();
  endtask

  // Clean copies of dirty lines, with snoops while they wait in the write-back buffer
  bit copies_on;
  bit copy_misses;
  int copy_span = 4;
  int copy_last_percent = 70;
  int copy_other_percent = 35;
  bit copy_extra;
  tb_access copy_store[bit [38:0]];
  int copy_source[bit [38:0]];
  bit copy_open[2][32];
  bit copy_snoop_id[2][64];
  int copy_arrivals[2];
  longint copy_last_edge[2] = '{-100, -100};
  int copy_last_source[2];
  int copies_made;
  int copies_by_source[4];
  int copies_close;
  int copies_both_harts;
  int copy_snoops;
  int copy_snoops_queued;
  int copy_snoop_data;
  int copy_queue_max;
  int copy_snoops_posted;
  int copy_agent_requests;

  function automatic bit [38:0] copy_key(int c, line_t line);
    return {1'(c), line};
  endfunction

  // A live transaction of the cache has a store to the line accepted before this edge
  function automatic bit copy_written_live(int c, line_t line);
    for (int h = 0; h < HARTS; h++) begin
      tb_core k = cores[c*2+h];
      if (k == null || k.tx_state != ACTIVE || k.abort_seen) continue;
      foreach (k.attempt_accesses[i]) begin
        tb_access a = k.attempt_accesses[i];
        if (a.store && a.accept >= 0 && a.accept < cycle && line_t'(a.addr >> 6) == line)
          return 1;
      end
    end
    return 0;
  endfunction

  // Clean copies of the cache made and not yet acknowledged, as far as the port shows
  function automatic int copies_queued(int c);
    int count = 0;
    for (int t = 16; t < 24; t++) if (copy_open[c][t]) count++;
    foreach (copy_store[key])
      if (key[38] == c && copy_store[key].accept >= 0 && copy_store[key].accept < cycle) count++;
    return count;
  endfunction

  // Count clean copies and the snoops that meet them
  always @(posedge clk) begin
    if (copies_on && rst_n) begin
      for (int c = 0; c < 2; c++) begin
        if (req_valid[c] && req_op[c] == `RBH_REQ_WB_KEEP &&
            copy_store.exists(copy_key(c, req_addr[c]))) begin
          automatic int source = copy_source[copy_key(c, req_addr[c])];
          copies_made++;
          copies_by_source[source]++;
          if (cycle - copy_last_edge[c] <= 8) begin
            copies_close++;
            if (copy_last_source[c] != source) copies_both_harts++;
          end
          copy_last_edge[c] = cycle;
          copy_last_source[c] = source;
          copy_open[c][req_txn[c]] = 1;
          copy_store.delete(copy_key(c, req_addr[c]));
        end
        if (rspi_valid[c] && rspi_op[c] == `RBH_RSPI_WB_ACK) copy_open[c][rspi_txn[c]] = 0;
        if (snp_valid[c]) begin
          copy_snoop_id[c][snp_id[c]] = 0;
          if (copy_written_live(c, snp_addr[c])) begin
            automatic int queued = copies_queued(c);
            copy_snoops++;
            copy_snoop_id[c][snp_id[c]] = 1;
            if (queued >= 2) copy_snoops_queued++;
            if (queued > copy_queue_max) copy_queue_max = queued;
          end
        end
        if (rsp_valid[c] && rsp_op[c] == `RBH_RSPO_SNP_RESP && rsp_data[c] &&
            copy_snoop_id[c][rsp_id[c]])
          copy_snoop_data++;
      end
    end
  end

  // Wait for the other hart of the cache to reach the same round
  task automatic copy_barrier(int c, int round);
    copy_arrivals[c]++;
    while (copy_arrivals[c] < (round + 1) * HARTS) @(posedge clk);
  endtask

  function automatic bit [7:0] partial_enables(tb_rng rng);
    bit [7:0] be = 8'(rng.next()) & 8'(rng.next());
    return be == 0 ? 8'h01 << rng.range(0, 7) : be;
  endfunction

  // Snoop a written line a few cycles after its store, through the home or an agent
  task automatic copy_snoop(int c, tb_access store, line_t line, int delay, int how);
    bit [63:0] unused;
    while (store.accept < 0 && !store.discarded) @(posedge clk);
    edges(delay);
    if (how == 0) begin
      u_home.snoop_holder_now(c, `RBH_SNP_SHARED, line);
      copy_snoops_posted++;
    end else if (how == 1) begin
      u_home.snoop_holder_now(c, `RBH_SNP_INVALIDATE, line);
      copy_snoops_posted++;
    end else begin
      copy_agent_requests++;
      if (how == 2) agent_load(c, byte_addr(line, 0), 8'hFF, unused);
      else agent_store(c, byte_addr(line, 1), 8'h0F, 64'h0BAD_C0DE_0000_0000 | 64'(cycle));
    end
  endtask

  // One round of a hart: own lines dirty, then the first transactional stores to them
  task automatic copy_round(tb_core k, int c, int round, tb_rng rng, line_t own[$],
                            line_t others[$]);
    tb_access plain[$];
    tb_access stores[$];
    tb_access loads[$];
    tb_access extra[$];
    line_t picked[$];
    tb_command cmd;
    int bank = rng.range(0, 7);
    int count = rng.range(2, own.size() < 4 ? own.size() : 4);
    line_t stream;
    bit committed;

    // Pick distinct lines of this hart
    while (picked.size() < count) begin
      line_t line = own[rng.range(0, own.size() - 1)];
      bit seen = 0;
      foreach (picked[i]) if (picked[i] == line) seen = 1;
      if (!seen) picked.push_back(line);
    end
    foreach (picked[i]) copy_store.delete(copy_key(c, picked[i]));

    // Make the lines dirty, and read a line of another hart now and then
    foreach (picked[i])
      plain.push_back(k.issue(1, byte_addr(picked[i], rng.range(0, 7)), partial_enables(rng),
                              rng.wide(), 0, 0));
    if (rng.chance(30))
      loads.push_back(k.issue(0, byte_addr(others[rng.range(0, others.size() - 1)],
                                           rng.range(0, 7)), 8'hFF, 0, 0, 0));
    foreach (plain[i]) k.wait_access(plain[i]);
    foreach (loads[i]) k.wait_access(loads[i]);
    plain.delete();
    loads.delete();

    // Start together with the other hart of the cache
    copy_barrier(c, round);

    // Leave byte stores to one bank in the merge buffer and open the transaction behind them
    foreach (picked[i])
      if (rng.chance(60))
        plain.push_back(k.issue(1, byte_addr(picked[i], bank), 8'h01 << rng.range(0, 7),
                                rng.wide(), 0, 0));

    // Take some lines away and store twice to one doubleword of each, so the second store waits on the miss
    if (copy_misses)
      foreach (picked[i])
        if (rng.chance(50)) begin
          int dw = rng.range(0, 7);
          home_snoop(c, `RBH_SNP_INVALIDATE, picked[i]);
          plain.push_back(k.issue(1, byte_addr(picked[i], dw), 8'hFF, rng.wide(), 0, 0));
          plain.push_back(k.issue(1, byte_addr(picked[i], dw), partial_enables(rng), rng.wide(), 0, 0));
        end
    foreach (plain[i]) k.wait_accepted(plain[i]);
    tbegin(k);

    // First transactional stores on consecutive cycles, loads of the same bank beside them
    stream = own[rng.range(0, own.size() - 1)];
    foreach (picked[i]) begin
      tb_access store = k.issue(1, byte_addr(picked[i], rng.chance(50) ? bank : rng.range(0, 7)),
                                partial_enables(rng), rng.wide(), 1, 0);
      stores.push_back(store);
      copy_store[copy_key(c, picked[i])] = store;
      copy_source[copy_key(c, picked[i])] = k.source;
    end

    // Add a second partial transactional store to some lines
    if (copy_extra)
      foreach (picked[i])
        if (rng.chance(50))
          extra.push_back(k.issue(1, byte_addr(picked[i], rng.range(0, 7)), partial_enables(rng), rng.wide(), 1, 0));
    for (int n = rng.range(6, 16); n > 0; n--) begin
      line_t line = rng.chance(20) ? picked[rng.range(0, picked.size() - 1)] : stream;
      loads.push_back(k.issue(0, byte_addr(line, rng.chance(85) ? bank : rng.range(0, 7)),
                              partial_enables(rng), 0, 1, 0));
    end

    // Snoop some written lines while their copies wait, the last one most often
    foreach (picked[i]) begin
      if (rng.chance(i == picked.size() - 1 ? copy_last_percent : copy_other_percent)) begin
        automatic tb_access store = stores[i];
        automatic line_t line = picked[i];
        automatic int delay = rng.range(0, copy_span);
        automatic int how = rng.chance(80) ? rng.range(0, 1) : rng.range(2, 3);
        fork
          copy_snoop(c, store, line, delay, how);
        join_none
      end
    end

    foreach (stores[i]) k.wait_accepted(stores[i]);
    foreach (extra[i]) k.wait_accepted(extra[i]);
    foreach (loads[i]) k.wait_access(loads[i]);
    foreach (plain[i]) k.wait_access(plain[i]);
    k.step(rng.range(0, 6));

    // Commit, or abort by hand now and then
    if (!k.abort_seen && rng.chance(15)) begin
      k.command(`RBH_CMD_TABORT, 8'h3C, cmd);
      k.wait_abort();
    end else if (!k.abort_seen) begin
      k.command(`RBH_CMD_TCOMMIT, 0, cmd);
      k.wait_outcome(committed);
    end
    if (k.abort_seen) k.acknowledge();
    k.step(rng.range(0, 6));
  endtask

  task automatic copy_driver(int c, int h, int rounds, line_t own[$], line_t others[$]);
    tb_core k = core(c, h);
    tb_rng rng = new(64'(seed) ^ (64'(c * 2 + h + 1) << 32) ^ 64'h434F_5059);
    for (int round = 0; round < rounds; round++) begin
      copy_round(k, c, round, rng, own, others);
      if ((round + 1) % 20 == 0)
        note($sformatf("copies: %s round %0d, %0d clean copies, %0d snoops to written lines so far",
                       k.name, round + 1, copies_made, copy_snoops));
    end
  endtask

  // Many first transactional stores to dirty lines, with snoops at the written lines
  // A dense run uses three lines per hart, snoops up to 30 cycles after the
  // store and adds second transactional stores.
  task automatic test_random_clean_copy_snoops(int rounds, bit misses = 0, int latency = 2, bit dense = 0);
    line_t own[4][$];
    line_t every[$];
    int harts_total = 2 * HARTS;
    int total_rounds = rounds * harts_total;
    int commits = 0;
    int aborts = 0;
    int conflicts = 0;
    int worst_response = 0;
    int worst_beat = 0;

    // Ten lines of each hart over many sets, or three in a dense run
    for (int i = 0; i < 4; i++)
      for (int j = 0; j < (dense ? 3 : 10); j++) begin
        own[i].push_back(make_line((i * 29 + j * 11 + 5) % 128, 300 + j));
        every.push_back(own[i][j]);
      end
    counter_expect.delete();
    gen_agent[0].u_agent.pool = every;
    gen_agent[1].u_agent.pool = every;
    u_home.latency_max = latency;
    u_home.credit_gap_percent = 0;
    u_home.send_gap_percent = 0;
    u_home.credit_limit = '{15, 15, 15};
    u_home.snoop_data_check = 1;
    reset_system();
    snoop_bound_check = 1;
    copies_on = 1;
    copy_misses = misses;
    copy_extra = dense;
    copy_span = dense ? 30 : 4;
    copy_last_percent = dense ? 90 : 70;
    copy_other_percent = dense ? 70 : 35;
    note($sformatf("copies: %0d rounds on each of %0d harts", rounds, harts_total));

    fork
      copy_driver(0, 0, rounds, own[0], own[2]);
      if (HARTS == 2) copy_driver(0, 1, rounds, own[1], own[3]);
      copy_driver(1, 0, rounds, own[2], own[0]);
      if (HARTS == 2) copy_driver(1, 1, rounds, own[3], own[1]);
      agent_random(0, rounds * 4, 12);
      agent_random(1, rounds * 4, 12);
    join
    final_checks();
    sweep_pool();
    copies_on = 0;
    copy_misses = 0;
    copy_extra = 0;
    copy_span = 4;
    copy_last_percent = 70;
    copy_other_percent = 35;
    report_core_stats();

    // Figures of the run
    foreach (cores[i]) if (cores[i] != null) begin
      commits += cores[i].commits;
      aborts += cores[i].aborts;
      conflicts += cores[i].cause_count[`RBH_CAUSE_CONFLICT];
    end
    for (int c = 0; c < 2; c++) begin
      if (snoop_bounded_latency_max[c] > worst_response) worst_response = snoop_bounded_latency_max[c];
      if (snoop_bounded_beat_max[c] > worst_beat) worst_beat = snoop_bounded_beat_max[c];
    end
    note($sformatf("copies: %0d clean copies (by hart %0d %0d %0d %0d), %0d within 8 cycles of the cache's last one, %0d of them after the other hart's",
                   copies_made, copies_by_source[0], copies_by_source[1], copies_by_source[2],
                   copies_by_source[3], copies_close, copies_both_harts));
    note($sformatf("copies: %0d snoops to written lines, %0d with 2 or more copies queued (at most %0d), %0d answered with data, from %0d home snoops and %0d agent requests",
                   copy_snoops, copy_snoops_queued, copy_queue_max, copy_snoop_data,
                   copy_snoops_posted, copy_agent_requests));
    note($sformatf("copies: %0d commits, %0d aborts (%0d conflicts), %0d snoop data and memory checks",
                   commits, aborts, conflicts, u_home.snoops_checked));
    note($sformatf("copies: worst SnpResp %0d cycles and last data beat %0d cycles after acceptance over %0d bounded snoops, %0d snoops short of credits",
                   worst_response, worst_beat, snoops_bounded[0] + snoops_bounded[1],
                   snoops_excused[0] + snoops_excused[1]));

    // The run must have reached the case often enough
    expect_true(copies_made >= total_rounds, $sformatf("copies: %0d clean copies, at least %0d expected",
                                                       copies_made, total_rounds));
    expect_true(copies_close >= total_rounds / 2, $sformatf(
                "copies: %0d clean copies close together, at least %0d expected", copies_close,
                total_rounds / 2));
    if (HARTS == 2)
      expect_true(copies_both_harts >= total_rounds / 8, $sformatf(
                  "copies: %0d clean copies right after the other hart's, at least %0d expected",
                  copies_both_harts, total_rounds / 8));
    expect_true(copy_snoops >= total_rounds / 4, $sformatf(
                "copies: %0d snoops to written lines, at least %0d expected", copy_snoops,
                total_rounds / 4));
    expect_true(copy_snoop_data >= total_rounds / 8, $sformatf(
                "copies: %0d snoops answered from a clean copy, at least %0d expected",
                copy_snoop_data, total_rounds / 8));
    expect_true(copy_snoops_queued >= total_rounds / 16, $sformatf(
                "copies: %0d snoops with 2 or more copies queued, at least %0d expected",
                copy_snoops_queued, total_rounds / 16));
    expect_true(conflicts >= total_rounds / 8, $sformatf(
                "copies: %0d conflict aborts, at least %0d expected", conflicts, total_rounds / 8));
    expect_true(snoops_bounded[0] + snoops_bounded[1] > 0, "copies: no snoop had its credits");
  endtask

  // Dense plain stores, TBEGIN and an early TABORT or TCOMMIT on few lines
  int plain_rounds_pending;
  int plain_rounds_missed;

  task automatic plain_tbegin_round(tb_core k, int c, tb_rng rng, line_t lines[$]);
    tb_access plain[$];
    tb_access txs[$];
    tb_access loads[$];
    tb_command cmd;
    bit committed;
    bit overlap;
    line_t first = lines[rng.range(0, lines.size() - 1)];
    line_t second = lines[rng.range(0, lines.size() - 1)];

    // Take a line away now and then, so that the plain stores miss or upgrade
    // The snoop goes only to a recorded holder, as the home-node contract
    // has it. A cache that has lost the line can still answer from a stale
    // write-back entry, which the snoop data check would flag.
    if (rng.chance(40)) begin
      home_job(2, c, rng.chance(60) ? `RBH_SNP_INVALIDATE : `RBH_SNP_SHARED, first, 0, 0, 0);
      plain_rounds_missed++;
    end

    // Plain stores back to back, TBEGIN in the cycle after the last
    for (int n = rng.range(1, 4); n > 0; n--)
      plain.push_back(k.issue(1, byte_addr(rng.chance(75) ? first : second, rng.range(0, 7)),
                              partial_enables(rng), rng.wide(), 0, 0));
    k.wait_accepted(plain[plain.size() - 1]);
    tbegin(k);

    // Transactional stores to the same lines, on the plain stores' doublewords or others
    for (int n = rng.range(1, 3); n > 0; n--) begin
      longint addr = rng.chance(50) ? plain[rng.range(0, plain.size() - 1)].addr :
          byte_addr(rng.chance(75) ? first : second, rng.range(0, 7));
      txs.push_back(k.issue(1, addr, partial_enables(rng), rng.wide(), 1, 0));
    end

    // End early or late, by hand or with a commit
    k.step(rng.range(0, 40));
    if (!k.abort_seen && rng.chance(50)) begin
      k.command(`RBH_CMD_TABORT, 8'h51, cmd);
      k.wait_abort();
    end else begin
      foreach (txs[i]) k.wait_accepted(txs[i]);
      if (!k.abort_seen) begin
        k.command(`RBH_CMD_TCOMMIT, 0, cmd);
        k.wait_outcome(committed);
      end
    end
    if (k.abort_seen) k.acknowledge();
    foreach (plain[i]) k.wait_access(plain[i]);

    // Count the rounds in which a plain store answered after a transactional store was accepted
    foreach (plain[i])
      foreach (txs[j]) if (txs[j].accept >= 0 && plain[i].response > txs[j].accept) overlap = 1;
    if (overlap) plain_rounds_pending++;

    // Read the plain stores back
    foreach (plain[i]) loads.push_back(k.issue(0, plain[i].addr, 8'hFF, 0, 0, 0));
    foreach (loads[i]) k.wait_access(loads[i]);
    k.step(rng.range(0, 4));
  endtask

  task automatic plain_tbegin_driver(int c, int h, int rounds, line_t lines[$]);
    tb_core k = core(c, h);
    tb_rng rng = new(64'(seed) ^ (64'(c * 2 + h + 1) << 32) ^ 64'h504C_4149);
    for (int round = 0; round < rounds; round++) begin
      plain_tbegin_round(k, c, rng, lines);
      if ((round + 1) % 50 == 0)
        note($sformatf("plain: %s round %0d, %0d rounds with a plain store answered after a transactional one was accepted so far",
                       k.name, round + 1, plain_rounds_pending));
    end
  endtask

  // Plain stores ahead of TBEGIN on three lines that every hart of both caches writes
  task automatic test_random_plain_tbegin(int rounds);
    line_t lines[$];
    int total_rounds = rounds * 2 * HARTS;
    int commits = 0;
    int aborts = 0;
    int explicit_aborts = 0;
    for (int i = 0; i < 3; i++) lines.push_back(make_line(40 + 9 * i, 700 + i));
    counter_expect.delete();
    gen_agent[0].u_agent.pool = lines;
    gen_agent[1].u_agent.pool = lines;
    u_home.latency_max = 30;
    u_home.credit_gap_percent = 0;
    u_home.send_gap_percent = 0;
    u_home.snoop_data_check = 1;
    reset_system();
    plain_rounds_pending = 0;
    plain_rounds_missed = 0;
    note($sformatf("plain: %0d rounds on each of %0d harts over %0d lines", rounds, 2 * HARTS, lines.size()));

    fork
      plain_tbegin_driver(0, 0, rounds, lines);
      if (HARTS == 2) plain_tbegin_driver(0, 1, rounds, lines);
      plain_tbegin_driver(1, 0, rounds, lines);
      if (HARTS == 2) plain_tbegin_driver(1, 1, rounds, lines);
    join
    final_checks();
    sweep_pool();
    report_core_stats();

    // Figures of the run
    foreach (cores[i]) if (cores[i] != null) begin
      commits += cores[i].commits;
      aborts += cores[i].aborts;
      explicit_aborts += cores[i].cause_count[`RBH_CAUSE_EXPLICIT];
    end
    note($sformatf("plain: %0d rounds, %0d with a plain store answered after a transactional one was accepted, %0d after a home snoop to a holder, %0d commits, %0d aborts (%0d explicit)",
                   total_rounds, plain_rounds_pending, plain_rounds_missed, commits, aborts, explicit_aborts));

    // The run must have reached the case often enough
    expect_true(plain_rounds_pending >= total_rounds / 8, $sformatf(
                "plain: %0d rounds with a plain store answered after a transactional one was accepted, at least %0d expected",
                plain_rounds_pending, total_rounds / 8));
    expect_true(commits >= total_rounds / 16, $sformatf("plain: %0d commits, at least %0d expected", commits,
                                                        total_rounds / 16));
    expect_true(explicit_aborts >= total_rounds / 16, $sformatf(
                "plain: %0d explicit aborts, at least %0d expected", explicit_aborts, total_rounds / 16));
  endtask

  // Items per core of a random test, +items=N for long runs
  function automatic int random_items(int items);
    void'($value$plusargs("items=%d", items));
    watchdog_extend(longint'(items) * 1000);
    return items;
  endfunction

  task automatic run_test(string name);
    case (name)
      "agents_only": test_agents_only();
      "reset_outputs": test_reset_outputs();
      "reset_first_cycle": test_reset_first_cycle();
      "load_hit_latency": test_load_hit_latency();
      "access_order_same_hart": test_secondary_miss();
      "uncacheable_access": test_uncacheable_access();
      "store_byte_burst": test_store_byte_burst();
      "store_strided_rate": test_store_strided_rate();
      "apb_register_map": test_apb_registers();
      "apb_abort_registers": test_abort_causes();
      "miss_refill_basic": test_smoke();
      "upgrade_grant": test_upgrade();
      "upgrade_lost_copy": test_upgrade_lost_copy();
      "upgrade_lost_copy_wake": test_upgrade_lost_copy_wake();
      "upgrade_wake_order": test_dr5();
      "two_misses_one_set": test_dr4();
      "secondary_miss_overflow": test_secondary_miss_overflow();
      "all_mshrs_busy": test_all_mshrs_busy();
      "eviction_kinds": test_evict_writeback();
      "wbuf_same_line_order": test_wbuf_same_line_order();
      "snoop_state_matrix": test_snoop_states();
      "snoop_signature_shared": test_dr1();
      "snoop_clean_copy_race": test_clean_copy_snoop();
      "snoop_after_commit_stale_copy": test_dr2();
      "snoop_commit_cycle": test_snoop_commit_cycle();
      "snoop_refill_race": test_snoop_refill_race();
      "proto_err_dat_in": test_proto_err(0);
      "proto_err_rsp_in": test_proto_err(1);
      "tx_commit_basic": test_tx_commit_conflict();
      "tx_nesting_depth": test_tx_nesting_depth();
      "tx_tm_disabled": test_tx_tm_disabled();
      "tx_abort_explicit": test_tx_abort_explicit();
      "tx_abort_interrupt": test_tx_abort_interrupt();
      "tx_aborted_state_drop": test_dr8();
      "tx_refill_after_abort": test_refill_after_abort();
      "tx_port_hold_commit": test_tx_port_hold_commit();
      "tx_capacity_abort": test_capacity_set_full();
      "smt2_load_hits_other_w": test_smt2_load_hits_other_w();
      "smt2_store_hits_other_set": test_smt2_store_hits_other_set();
      "smt2_same_cycle_load_store": test_dr3();
      "smt2_signature_store_hit": test_dr7();
      "smt2_store_miss_signature": test_smt2_store_miss_signature();
      "smt2_same_line_stores": test_smt2_same_line_store();
      "random_mixed": test_random(random_items(150), 0, 0, 0);
      "random_backpressure": test_random(random_items(120), 1, 0, 0);
      "random_credit_starvation": test_random(random_items(120), 2, 0, 0);
      "random_proto_errors": test_random(random_items(120), 1, 1, 0);
      "random_reset": test_random(random_items(100), 0, 0, 1);
      "random_first_cycle": test_random(random_items(100), 0, 0, 2);
      "random_races": test_random_races(random_items(100), 0);
      "random_races_reset": test_random_races(random_items(100), 1);
      "random_alternate": test_random(random_items(150), 0, 0, 0, PRESENT_ALTERNATE);
      "random_bursts": test_random(random_items(150), 0, 0, 0, PRESENT_BURSTS);
      "random_stream": test_random(random_items(150), 0, 0, 0, PRESENT_STREAM);
      "random_turns": test_random_turns(random_items(300));
      "random_clean_copy_snoops": test_random_clean_copy_snoops(random_items(60));
      "random_clean_copy_misses": test_random_clean_copy_snoops(random_items(60), 1, 20);
      "random_snoop_partial": test_random_clean_copy_snoops(random_items(60), 0, 2, 1);
      "random_plain_tbegin": test_random_plain_tbegin(random_items(200));
      "measure_throughput": test_measure_throughput();
      "measure_abort_latency": test_measure_abort_latency();
      "measure_commit_latency": test_measure_commit_latency();
      "measure_snoop_bound": test_measure_snoop_answer();
      "measure_sig_false_conflicts": test_measure_sig_false_conflicts();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
