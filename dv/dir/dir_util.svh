// Test helpers

bit errors_expected = 1'b0;

function automatic logic [37:0] ln(int tag, int set);
  return {tag[30:0], set[6:0]};
endfunction

function automatic logic [43:0] ad(logic [37:0] line, int dw = 0);
  return {line, dw[2:0], 3'b000};
endfunction

function automatic logic [63:0] rnd64();
  return {$urandom(), $urandom()};
endfunction

function automatic logic [7:0] rnd_be();
  logic [7:0] be = 8'($urandom());
  if ($urandom_range(1, 0) == 0 || be == 0) be = 8'hff;
  return be;
endfunction

function automatic void fatal_hang(string what);
  fail_check($sformatf("timeout waiting for %s", what));
  dump_state();
  finish_run();
endfunction

function automatic void dump_state();
  for (int h = 0; h < NH; h++)
    $display("  hart %0d state %0d depth %0d loads out %0d stores out %0d queued %0d/%0d/%0d", h,
             hart_state[h], depth[h], ld_busy_count[h], st_busy_count[h], ld_queue[h].size(),
             st_queue[h].size(), cmd_queue[h].size());
  for (int i = 0; i < 16; i++)
    if (mshr_ids[i].busy)
      $display("  home ID %0d op %0d line %h stage %0d held %0d", i, mshr_ids[i].op, mshr_ids[i].line,
               mshr_ids[i].stage, mshr_ids[i].held);
  for (int i = 0; i < 8; i++)
    if (wb_ids[i].busy)
      $display("  home ID %0d op %0d line %h beats %0d", 16 + i, wb_ids[i].op, wb_ids[i].line, wb_ids[i].beats);
  $display("  home credits held snp %0d rsp %0d dat %0d, cache credits req %0d rsp %0d dat %0d, snoops open %0d",
           have_snp, have_rsp, have_dat, crd_req, crd_rsp, crd_dat, snoops_open());
endfunction

// Reset the block, the core model and the home together
task automatic do_reset(int cycles = 4, bit check_credits = 1);
  tick();
  rst_n = 1'b0;
  tick(cycles);
  rst_n = 1'b1;
  if (check_credits) begin
    tick(9);
    check(have_snp == SNP_SLOTS && have_rsp == RSP_SLOTS && have_dat == DAT_SLOTS,
          $sformatf("credits after reset: snp %0d rsp %0d dat %0d", have_snp, have_rsp, have_dat));
  end
endtask

function automatic bit core_quiet();
  for (int h = 0; h < NH; h++) begin
    if (ld_queue[h].size() != 0 || st_queue[h].size() != 0 || cmd_queue[h].size() != 0) return 0;
    if (ld_on[h] || st_on[h] || cmd_on[h] || ld_busy_count[h] != 0 || st_busy_count[h] != 0) return 0;
  end
  return 1;
endfunction

function automatic bit home_quiet();
  if (snp_queue.size() != 0 || rsp_queue.size() != 0 || dat_queue.size() != 0 || snoops_open() != 0) return 0;
  for (int i = 0; i < 16; i++) if (mshr_ids[i].busy) return 0;
  for (int i = 0; i < 8; i++) if (wb_ids[i].busy && !hold_wb_acks) return 0;
  return 1;
endfunction

// Waits are served by one process, which keeps the inlined code of every call small
localparam int W_CYCLE = 0;
localparam int W_CORE = 1;
localparam int W_QUIET = 2;
localparam int W_DONE = 3;
localparam int W_ACCEPTED = 4;
localparam int W_SNOOP = 5;
localparam int W_ABORT = 6;
localparam int W_COMMIT = 7;
localparam int W_REQ = 8;
localparam int W_WB = 9;

int     wait_kind = 0;
longint wait_a = 0;
longint wait_b = 0;
longint wait_limit = 0;
longint wait_count = 0;
bit     wait_busy = 1'b0;

function automatic int count_req(logic [2:0] op, logic [37:0] line);
  int n = 0;
  foreach (req_log[i]) if (req_log[i].op == op && req_log[i].line == line) n++;
  return n;
endfunction

function automatic int find_wb(logic [2:0] op, logic [37:0] line);
  foreach (wb_log[i]) if (wb_log[i].op == op && wb_log[i].line == line) return i;
  return -1;
endfunction

function automatic bit wait_met();
  case (wait_kind)
    W_CYCLE: return cyc >= wait_a;
    W_CORE: return core_quiet();
    W_QUIET: return core_quiet() && home_quiet();
    W_DONE: return rsp_cycle.exists(int'(wait_a)) || dropped.exists(int'(wait_a));
    W_ACCEPTED: return acc_cycle.exists(int'(wait_a));
    W_SNOOP: return snoops[int'(wait_a)].done;
    W_ABORT: return abort_log[int'(wait_a)].size() > wait_b;
    W_COMMIT: return commit_log[int'(wait_a)].size() > wait_b;
    W_REQ: return count_req(wait_b[2:0], wait_a[37:0]) != 0;
    default: return find_wb(wait_b[2:0], wait_a[37:0]) >= 0;
  endcase
endfunction

always @(posedge clk) begin
  #1;
  if (wait_busy) begin
    if (wait_met()) wait_busy = 1'b0;
    else if (++wait_count > wait_limit) fatal_hang($sformatf("wait kind %0d (%0d, %0d)", wait_kind, wait_a, wait_b));
  end
end

task automatic wait_for(int kind, longint a, longint b, longint limit);
  wait_kind = kind;
  wait_a = a;
  wait_b = b;
  wait_limit = limit;
  wait_count = 0;
  wait_busy = 1'b1;
  wait (!wait_busy);
endtask

// Step to a point just after the next clock edge
task automatic tick(int n = 1);
  wait_for(W_CYCLE, cyc + n, 0, n + 1);
endtask

task automatic until_cycle(longint c);
  if (cyc < c) wait_for(W_CYCLE, c, 0, c - cyc + 1);
endtask


task automatic wait_core(int limit = 20000);
  wait_for(W_CORE, 0, 0, limit);
endtask

task automatic wait_quiet(int limit = 20000);
  wait_for(W_QUIET, 0, 0, limit);
  tick(2);
endtask

task automatic wait_done(int ticket, int limit = 5000);
  wait_for(W_DONE, ticket, 0, limit);
endtask

task automatic wait_accepted(int ticket, int limit = 5000);
  wait_for(W_ACCEPTED, ticket, 0, limit);
endtask

task automatic wait_snoop(int seq, int limit = 2000);
  wait_for(W_SNOOP, seq, 0, limit);
endtask

task automatic wait_req(logic [2:0] op, logic [37:0] line, int limit = 500);
  wait_for(W_REQ, line, op, limit);
endtask

task automatic wait_wb(logic [2:0] op, logic [37:0] line, int limit = 500);
  wait_for(W_WB, line, op, limit);
endtask

// Wait for the next abort or commit event of a hart
task automatic wait_abort(int h, int count_before, output abort_rec_t r, input int limit = 2000);
  wait_for(W_ABORT, h, count_before, limit);
  r = abort_log[h][count_before];
endtask

task automatic wait_commit(int h, int count_before, output longint e, input int limit = 2000);
  wait_for(W_COMMIT, h, count_before, limit);
  e = commit_log[h][count_before];
endtask

// Send one snoop and wait for its whole answer
task automatic snoop_now(input logic op, input logic [37:0] line, output snoop_rec_t r);
  int s = snoop_send(op, line);
  wait_snoop(s);
  r = snoops[s];
endtask

function automatic void check_snoop(snoop_rec_t r, logic [1:0] state, bit has_data,
                                    logic [511:0] data = '0, string what = "");
  check(r.state == state && r.has_data == has_data,
        $sformatf("%s snoop %0d of line %h: state %0d data %0d, expected state %0d data %0d", what, r.op,
                  r.line, r.state, r.has_data, state, has_data));
  if (has_data && r.has_data)
    check(r.data == data, $sformatf("%s snoop of line %h returned %h, expected %h", what, r.line, r.data,
                                    data));
endfunction

// Bring lines in with plain loads, then dirty some with plain stores
task automatic fill_lines(logic [37:0] lines[$], bit dirty = 0, int h = 0);
  int t;
  foreach (lines[i]) t = load(h, ad(lines[i], 0));
  if (dirty) foreach (lines[i]) t = store(h, ad(lines[i], 1), rnd64(), 8'hff);
  wait_quiet(20 * lines.size() + 2000);
endtask

task automatic txn(int h, logic [1:0] op, logic [7:0] code = 0);
  int t = command(h, op, code);
  wait_accepted(t);
endtask

// Return every line to the home and compare its memory with the model
task automatic flush_check();
  int seqs[$];
  int bad = 0;
  wait_quiet();
  foreach (touched[line]) seqs.push_back(snoop_send(`RBH_SNP_INVALIDATE, line));
  foreach (seqs[i]) wait_snoop(seqs[i], 20000);
  release_wb_acks();
  wait_quiet();
  foreach (touched[line]) begin
    for (int d = 0; d < 8; d++) begin
      logic [40:0] dw = {line, d[2:0]};
      if (mem_dw(dw) !== arch_get(dw)) begin
        bad++;
        if (bad <= 4) $display("  memory dw %h holds %h, expected %h", dw, mem_dw(dw), arch_get(dw));
      end
    end
  end
  check(bad == 0, $sformatf("%0d doublewords differ from the model after the final flush", bad));
  $display("[%0d] flushed %0d lines", cyc, seqs.size());
endtask

task automatic end_checks();
  logic [31:0] data;
  bit err;
  apb_read(`RBH_REG_ERR, data, err);
  if (!errors_expected) check(data == 0 && !err, $sformatf("ERR register holds %h at the end", data));
endtask

// Fresh start of a test
task automatic begin_test();
  for (int h = 0; h < NH; h++) begin
    ld_lat_max[h] = 0;
    ld_lat_min[h] = 1000;
    st_lat_max[h] = 0;
    st_lat_min[h] = 1000;
    abort_log[h].delete();
    commit_log[h].delete();
    abort_any_ok[h] = 0;
  end
  req_log.delete();
  wb_log.delete();
  hold_reads = 0;
  hold_wb_acks = 0;
  hold_upgrades = 0;
  do_reset();
endtask
