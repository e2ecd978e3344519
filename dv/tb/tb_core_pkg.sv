// Core model of one hart
`timescale 1ns / 1ps
`include "rbh_defs.vh"

// Testbench code mixes widths and keeps unused model fields on purpose.
// Its models use blocking writes in clocked processes, local names that
// shadow package names, initialized declarations, several classes in one
// file and functions called for their side effects alone, which these
// warnings flag.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off BLKSEQ */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off IGNOREDRETURN */

package tb_core_pkg;
  import tb_pkg::*;

  localparam int IDLE = 0;
  localparam int ACTIVE = 1;
  localparam int ABORTED = 2;

  // Presentation patterns of new requests
  localparam int PRESENT_EVERY = 0;
  localparam int PRESENT_ALTERNATE = 1;
  localparam int PRESENT_BURSTS = 2;
  localparam int PRESENT_STREAM = 3;

  // Lines shared by the random workloads
  localparam longint LOCK_ADDR = 64'h0_0F00_0000;

  // Software lock shared by the fallback paths of every hart
  bit fallback_busy;

  class tb_access;
    bit store;
    longint addr;
    bit [7:0] be;
    bit [63:0] data;
    bit tx;
    bit uc;
    int tag = -1;
    longint accept = -1;
    longint entry = -1;
    longint response = -1;
    int responses;
    bit [63:0] rdata;
    bit err;
    bit in_tx;
    bit discarded;
    int attempt;
    int epoch;
    tb_write write;
  endclass

  class tb_command;
    bit [1:0] op;
    bit [7:0] code;
    longint accept = -1;
    bit withdrawn;
  endclass

  class tb_core;
    virtual tb_core_if vif;
    int source;
    string name;
    tb_rng rng;
    int core_epoch;
    bit was_reset;

    // Presentation and flight
    tb_access load_queue[$];
    tb_access store_queue[$];
    tb_command command_queue[$];
    tb_access load_current;
    tb_access store_current;
    tb_command command_current;
    tb_access load_flight[32];
    tb_access store_flight[32];
    int load_gap_percent;
    int store_gap_percent;
    int withdraw_percent;
    int timeout_cycles = 20000;
    int presentation = PRESENT_EVERY;
    bit streaming;
    int stream_percent = 8;
    int burst_left;
    int idle_left;

    // Requests accepted at the last edge, and cycles in which a skid register holds one
    tb_access load_taken;
    tb_access store_taken;
    longint load_skid_cycle = -1;
    longint store_skid_cycle = -1;

    // Transaction model
    int tx_state;
    int depth;
    int attempt;
    bit commit_pending;
    tb_access attempt_accesses[$];
    bit abort_seen;
    bit commit_seen;
    longint begin_edge;
    longint tcommit_edge;

    // Events
    int commits;
    int aborts;
    longint commit_edge;
    longint abort_edge;
    int abort_cause;
    int abort_code;
    line_t abort_line;
    int cause_count[8];
    bit irq_level;
    int irq_per_1000;
    bit hold_check = 1;
    bit debug;
    longint hold_command_edge = -1;

    // Random workload
    longint counters[$];
    line_t pool[$];
    int tx_percent = 50;
    int fallback_after = 4;
    int uc_percent = 2;
    bit uc_in_tx;
    int fallbacks;
    int loads_checked;
    int load_stalls;
    int store_stalls;

    function new(virtual tb_core_if vif, int source, string name);
      this.vif = vif;
      this.source = source;
      this.name = name;
      rng = new(64'(source) + 17);
    endfunction

    function void set_seed(bit [63:0] seed);
      rng = new(seed ^ (64'(source + 1) << 40));
    endfunction

    function void reset_model();
      core_epoch++;
      load_queue.delete();
      store_queue.delete();
      command_queue.delete();
      load_current = null;
      store_current = null;
      command_current = null;
      for (int t = 0; t < 32; t++) begin
        load_flight[t] = null;
        store_flight[t] = null;
      end
      tx_state = IDLE;
      depth = 0;
      commit_pending = 0;
      attempt_accesses.delete();
      abort_seen = 0;
      commit_seen = 0;
      irq_level = 0;
    endfunction

    // Accesses and commands are queued here and presented at the next falling edge
    function tb_access issue(bit store, longint addr, bit [7:0] be, bit [63:0] data, bit tx,
                             bit uc);
      tb_access a = new();
      a.store = store;
      a.addr = addr & ~64'h7;
      a.be = be;
      a.data = data;
      a.tx = tx;
      a.uc = uc;
      a.attempt = attempt;
      a.epoch = core_epoch;
      if (store) store_queue.push_back(a);
      else load_queue.push_back(a);
      return a;
    endfunction

    function tb_command issue_command(bit [1:0] op, bit [7:0] code);
      tb_command c = new();
      c.op = op;
      c.code = code;
      command_queue.push_back(c);
      return c;
    endfunction

    // Start a new request in this cycle, as the presentation pattern allows
    function bit may_start();
      case (presentation)
        PRESENT_ALTERNATE: return int'(cycle % 2) == source % 2;
        PRESENT_BURSTS: begin
          if (idle_left > 0) begin
            idle_left--;
            return 0;
          end
          if (burst_left == 0) burst_left = rng.range(1, 16);
          burst_left--;
          if (burst_left == 0) idle_left = rng.range(1, 12);
          return 1;
        end
        PRESENT_STREAM: return streaming || rng.chance(stream_percent);
        default: return 1;
      endcase
    endfunction

    function int free_tag(bit store);
      for (int t = 0; t < 32; t++) begin
        if (store && store_flight[t] == null && (store_current == null || store_current.tag != t))
          return t;
        if (!store && load_flight[t] == null && (load_current == null || load_current.tag != t))
          return t;
      end
      return -1;
    endfunction

    // Drive the port for the coming rising edge
    // The pattern only gates new requests. A started one stays presented outside the pattern's
    // cycles, because a hart that withdrew it there could starve behind the other hart's turn.
    function void drive();
      bit start = may_start();
      if (load_current != null && !load_current.tx && rng.chance(withdraw_percent)) begin
        load_queue.push_front(load_current);
        load_current = null;
      end
      if (store_current != null && !store_current.tx && rng.chance(withdraw_percent)) begin
        store_queue.push_front(store_current);
        store_current = null;
      end
      if (load_current == null && load_queue.size() > 0 && start &&
          !rng.chance(load_gap_percent)) begin
        int tag = free_tag(0);
        if (tag >= 0) begin
          load_current = load_queue.pop_front();
          load_current.tag = tag;
        end
      end
      if (store_current == null && store_queue.size() > 0 && start &&
          !rng.chance(store_gap_percent)) begin
        int tag = free_tag(1);
        if (tag >= 0) begin
          store_current = store_queue.pop_front();
          store_current.tag = tag;
        end
      end
      if (command_current == null && command_queue.size() > 0)
        command_current = command_queue.pop_front();

      vif.ld_valid = load_current != null;
      if (load_current != null) begin
        vif.ld_addr = load_current.addr[43:0];
        vif.ld_be = load_current.be;
        vif.ld_tag = 5'(load_current.tag);
        vif.ld_tx = load_current.tx;
        vif.ld_uc = load_current.uc;
      end
      vif.st_valid = store_current != null;
      if (store_current != null) begin
        vif.st_addr = store_current.addr[43:0];
        vif.st_be = store_current.be;
        vif.st_tag = 5'(store_current.tag);
        vif.st_data = store_current.data;
        vif.st_tx = store_current.tx;
        vif.st_uc = store_current.uc;
      end
      vif.cmd_valid = command_current != null;
      if (command_current != null) begin
        vif.cmd_op = command_current.op;
        vif.cmd_code = command_current.code;
      end
      if (irq_per_1000 > 0) irq_level = rng.range(0, 999) < irq_per_1000;
      vif.irq = irq_level;
    endfunction

    // Sample the port at a rising edge
    function void sample();
      load_taken = null;
      store_taken = null;
      if (!vif.rst_n) begin
        if (!was_reset) reset_model();
        was_reset = 1;
        return;
      end
      was_reset = 0;

      // Keep ready low on a channel while the other hart's request waits in its skid register
      if (cycle == load_skid_cycle && vif.ld_ready)
        fail($sformatf("%s: load ready while a load waits in the skid register", name));
      if (cycle == store_skid_cycle && vif.st_ready)
        fail($sformatf("%s: store ready while a store waits in the skid register", name));

      if (vif.ldr_valid) load_response(int'(vif.ldr_tag), vif.ldr_data, vif.ldr_err);
      if (vif.str_valid) store_response(int'(vif.str_tag), vif.str_err);
      check_hold();
      if (vif.ld_valid && !vif.ld_ready) load_stalls++;
      if (vif.st_valid && !vif.st_ready) store_stalls++;
      if (store_current != null && vif.st_valid && vif.st_ready) begin
        accepted(store_current);
        store_taken = store_current;
        if (!store_current.discarded) store_flight[store_current.tag] = store_current;
        store_current = null;
      end
      if (load_current != null && vif.ld_valid && vif.ld_ready) begin
        accepted(load_current);
        load_taken = load_current;
        if (!load_current.discarded) load_flight[load_current.tag] = load_current;
        load_current = null;
      end
      if (command_current != null && vif.cmd_valid && vif.cmd_ready) begin
        command_accepted(command_current);
        command_current = null;
      end
      if (vif.evt_commit) commit_event();
      if (vif.evt_abort) abort_event();
      if (vif.evt_commit && vif.evt_abort) fail($sformatf("%s: commit and abort events together",
                                                          name));
    endfunction

    // Order the requests that this hart 0 and its hart 1 transferred at this edge. One request
    // of each channel enters now and the other waits one cycle in the channel's skid register.
    // Handle writes of a plain function called in an always block are lost in Verilator 5.052
    function void assign_entries(tb_core hart1);
      if (load_taken != null && hart1.load_taken != null) begin
        hart1.load_taken.entry = cycle + 1;
        if (!load_taken.discarded && !hart1.load_taken.discarded) begin
          load_skid_cycle = cycle + 1;
          hart1.load_skid_cycle = cycle + 1;
        end
      end
      if (store_taken != null && hart1.store_taken != null) begin
        if (hart1.load_taken != null && load_taken == null) store_taken.entry = cycle + 1;
        else hart1.store_taken.entry = cycle + 1;
        if (!store_taken.discarded && !hart1.store_taken.discarded) begin
          store_skid_cycle = cycle + 1;
          hart1.store_skid_cycle = cycle + 1;
        end
      end
    endfunction

    // Ready must stay low while the port hold lasts
    function void check_hold();
      if (!hold_check || !commit_pending || vif.evt_commit) return;
      if (vif.ld_ready || vif.st_ready)
        fail($sformatf("%s: load or store ready during the commit port hold", name));
      if (vif.cmd_ready && tx_state != ABORTED && hold_command_edge < 0) hold_command_edge = cycle;
    endfunction

    function void accepted(tb_access a);
      a.accept = cycle;
      a.entry = cycle;
      a.in_tx = a.tx && tx_state != IDLE;
      if (a.in_tx) begin
        a.attempt = attempt;
        if (tx_state == ABORTED || abort_seen) a.discarded = 1;
        else attempt_accesses.push_back(a);
        if (a.uc && tx_state == ACTIVE) a.discarded = 1;
      end else if (a.store && !a.uc) begin
        a.write = scoreboard.add_write(a.addr, a.be, a.data, cycle, NEVER, source);
      end
    endfunction

    function void load_response(int tag, bit [63:0] value, bit err);
      tb_access a = load_flight[tag];
      if (a == null) begin
        fail($sformatf("%s: load response for tag %0d with no load outstanding", name, tag));
        return;
      end
      load_flight[tag] = null;
      a.responses++;
      a.response = cycle;
      a.rdata = value;
      a.err = err;
      if (a.discarded) fail($sformatf("%s: response to discarded load tag %0d", name, tag));
      for (int i = 0; i < 8; i++)
        if (!a.be[i] && value[i*8+:8] != 0)
          fail($sformatf("%s: load 0x%011h byte %0d outside the enables is 0x%02h", name, a.addr,
                         i, value[i*8+:8]));
      if (err && value != 0) fail($sformatf("%s: error response with nonzero data", name));
      if (a.uc) begin
        expect_true(err, $sformatf("%s: uncacheable load 0x%011h got no error", name, a.addr));
        if (a.in_tx) fail($sformatf("%s: uncacheable transactional load got a response", name));
      end else if (err) begin
        fail($sformatf("%s: load 0x%011h error response", name, a.addr));
      end else if (!a.in_tx) begin
        void'(scoreboard.check_load(a.addr, a.be, value, source, a.accept, cycle, name));
        loads_checked++;
      end
    endfunction

    function void store_response(int tag, bit err);
      tb_access a = store_flight[tag];
      if (a == null) begin
        fail($sformatf("%s: store response for tag %0d with no store outstanding", name, tag));
        return;
      end
      store_flight[tag] = null;
      a.responses++;
      a.response = cycle;
      a.err = err;
      if (a.discarded) fail($sformatf("%s: response to discarded store tag %0d", name, tag));
      if (a.uc) begin
        expect_true(err, $sformatf("%s: uncacheable store 0x%011h got no error", name, a.addr));
        if (a.in_tx) fail($sformatf("%s: uncacheable transactional store got a response", name));
      end else if (err) begin
        fail($sformatf("%s: store 0x%011h error response", name, a.addr));
        if (a.write != null) a.write.valid = 0;
      end else if (a.write != null) begin
        a.write.done = cycle;
        if (counter_expect.exists(a.addr)) counter_expect[a.addr]++;
      end
    endfunction

    function void command_accepted(tb_command c);
      c.accept = cycle;
      if (debug) note($sformatf("%s: command %0d accepted in state %0d", name, c.op, tx_state));
      case (c.op)
        `RBH_CMD_TBEGIN: begin
          if (tx_state == IDLE) begin
            tx_state = ACTIVE;
            depth = 1;
            attempt++;
            attempt_accesses.delete();
            abort_seen = 0;
            commit_seen = 0;
            begin_edge = cycle;
          end else if (tx_state == ACTIVE) depth++;
        end
        `RBH_CMD_TCOMMIT: begin
          if (tx_state == ACTIVE && depth > 1) depth--;
          else if (tx_state != IDLE) begin
            commit_pending = 1;
            tcommit_edge = cycle;
            hold_command_edge = -1;
          end
        end
        `RBH_CMD_TACK: begin
          if (tx_state == ABORTED) begin
            tx_state = IDLE;
            commit_pending = 0;
          end
        end
        default: ;
      endcase
    endfunction

    // Check a transactional load against its own older stores, then against the window
    function void check_tx_load(tb_access a, longint from, longint to, string what, string why);
      for (int b = 0; b < 8; b++) begin
        tb_access own = null;
        if (!a.be[b]) continue;
        foreach (attempt_accesses[j]) begin
          tb_access s = attempt_accesses[j];
          if (s.store && s.addr == a.addr && s.be[b] && s.accept <= a.accept) own = s;
        end
        if (own != null) begin
          if (a.rdata[b*8+:8] != own.data[b*8+:8])
            fail($sformatf("%s: transactional load 0x%011h byte %0d read 0x%02h, own store wrote 0x%02h",
                           name, a.addr, b, a.rdata[b*8+:8], own.data[b*8+:8]));
          else pass();
        end else if (!scoreboard.byte_ok(a.addr + b, a.rdata[b*8+:8], source, from, to))
          fail($sformatf("%s: %s 0x%011h byte %0d read 0x%02h, %s %s", name, what, a.addr, b,
                         a.rdata[b*8+:8], why, scoreboard.describe(a.addr + b)));
        else pass();
      end
    endfunction

    // Loads of a committed transaction must read the state at the commit point
    function void commit_event();
      longint point = cycle - 1;
      commits++;
      if (debug) note($sformatf("%s: commit event", name));
      commit_edge = cycle;
      commit_seen = 1;
      if (tx_state != ACTIVE) begin
        fail($sformatf("%s: commit event without an active transaction", name));
        return;
      end
      if (hold_command_edge >= 0)
        fail($sformatf("%s: command ready during the commit port hold", name));

      foreach (attempt_accesses[i]) begin
        tb_access a = attempt_accesses[i];
        if (a.store) begin
          // A store that waited beside the outermost TCOMMIT responds with the event
          longint last = point;
          if (a.entry > a.accept && a.accept == tcommit_edge) last = point + 1;
          if (a.response < 0 || a.response > last)
            fail($sformatf("%s: transactional store 0x%011h not responded by the commit point",
                           name, a.addr));
          continue;
        end
        if (a.response < 0) begin
          fail($sformatf("%s: transactional load 0x%011h not responded at commit", name, a.addr));
          continue;
        end
        if (!a.uc) check_tx_load(a, point - 3, point, "committed load", "stale at commit");
      end

      // Publish the write set at the commit point
      foreach (attempt_accesses[i]) begin
        tb_access a = attempt_accesses[i];
        if (a.store && !a.uc) begin
          void'(scoreboard.add_write(a.addr, a.be, a.data, point - 2, point, source));
          if (counter_expect.exists(a.addr)) counter_expect[a.addr]++;
        end
      end
      tx_state = IDLE;
      depth = 0;
      commit_pending = 0;
      attempt_accesses.delete();
    endfunction

    function void abort_event();
      aborts++;
      if (debug) note($sformatf("%s: abort event, cause %0d", name, vif.evt_cause));
      abort_edge = cycle;
      abort_seen = 1;
      abort_cause = int'(vif.evt_cause);
      abort_code = int'(vif.evt_code);
      abort_line = vif.evt_addr;
      cause_count[abort_cause]++;
      if (tx_state == IDLE) fail($sformatf("%s: abort event while idle", name));
      if (hold_command_edge >= 0 && hold_command_edge < cycle - 1)
        fail($sformatf("%s: command ready during the commit port hold", name));
      hold_command_edge = -1;
      if (abort_cause < 1 || abort_cause > 6)
        fail($sformatf("%s: abort cause %0d", name, abort_cause));
      if (abort_cause != `RBH_CAUSE_EXPLICIT && abort_code != 0)
        fail($sformatf("%s: abort code %0d with cause %0d", name, abort_code, abort_cause));
      foreach (attempt_accesses[i]) begin
        tb_access a = attempt_accesses[i];
        if (a.response >= cycle - 1)
          fail($sformatf("%s: transactional response in or after the abort point", name));
        if (a.response < 0) a.discarded = 1;
        else if (!a.store && !a.uc)
          check_tx_load(a, a.accept, a.response, "load of an aborted transaction",
                        "which no older store or commit explains");
      end
      for (int t = 0; t < 32; t++) begin
        if (load_flight[t] != null && load_flight[t].discarded) load_flight[t] = null;
        if (store_flight[t] != null && store_flight[t].discarded) store_flight[t] = null;
      end
      withdraw();
      tx_state = ABORTED;
      attempt_accesses.delete();
    endfunction

    // Withdraw transactional requests that were not transferred
    function void withdraw();
      tb_access keep[$];
      if (load_current != null && load_current.tx) begin
        load_current.discarded = 1;
        load_current = null;
      end
      if (store_current != null && store_current.tx) begin
        store_current.discarded = 1;
        store_current = null;
      end
      foreach (load_queue[i]) if (load_queue[i].tx) load_queue[i].discarded = 1;
      else keep.push_back(load_queue[i]);
      load_queue = keep;
      keep.delete();
      foreach (store_queue[i]) if (store_queue[i].tx) store_queue[i].discarded = 1;
      else keep.push_back(store_queue[i]);
      store_queue = keep;
      if (command_current != null && command_current.op != `RBH_CMD_TACK) begin
        command_current.withdrawn = 1;
        command_current = null;
      end
      foreach (command_queue[i]) command_queue[i].withdrawn = 1;
      command_queue.delete();
    endfunction

    function bit outstanding();
      if (load_queue.size() || store_queue.size() || command_queue.size()) return 1;
      if (load_current != null || store_current != null || command_current != null) return 1;
      for (int t = 0; t < 32; t++) if (load_flight[t] != null || store_flight[t] != null) return 1;
      return 0;
    endfunction

    function void final_check();
      for (int t = 0; t < 32; t++) begin
        if (load_flight[t] != null)
          fail($sformatf("%s: load 0x%011h tag %0d never responded", name, load_flight[t].addr, t));
        if (store_flight[t] != null)
          fail($sformatf("%s: store 0x%011h tag %0d never responded", name, store_flight[t].addr,
                         t));
      end
    endfunction

    // Blocking helpers for the tests
    task automatic step(int count = 1);
      repeat (count) @(posedge vif.clk);
    endtask

    task automatic wait_access(tb_access a);
      int ep = a.epoch;
      int waited = 0;
      while (a.response < 0 && !a.discarded && ep == core_epoch) begin
        if (a.in_tx && abort_seen && a.attempt == attempt && a.accept >= 0) break;
        @(posedge vif.clk);
        if (++waited == timeout_cycles) begin
          fail($sformatf("%s: %s 0x%011h got no response in %0d cycles", name,
                         a.store ? "store" : "load", a.addr, timeout_cycles));
          end_test();
        end
      end
    endtask

    task automatic wait_accepted(tb_access a);
      int ep = a.epoch;
      int waited = 0;
      while (a.accept < 0 && !a.discarded && ep == core_epoch) begin
        @(posedge vif.clk);
        if (++waited == timeout_cycles) begin
          fail($sformatf("%s: %s 0x%011h never accepted", name, a.store ? "store" : "load",
                         a.addr));
          end_test();
        end
      end
    endtask

    task automatic load(longint addr, bit [7:0] be, bit tx, bit uc, output tb_access a);
      a = issue(0, addr, be, 0, tx, uc);
      wait_access(a);
    endtask

    task automatic store(longint addr, bit [7:0] be, bit [63:0] data, bit tx, bit uc,
                         output tb_access a);
      a = issue(1, addr, be, data, tx, uc);
      wait_access(a);
    endtask

    task automatic command(bit [1:0] op, bit [7:0] code, output tb_command c);
      int ep = core_epoch;
      int waited = 0;
      c = issue_command(op, code);
      while (c.accept < 0 && !c.withdrawn && ep == core_epoch) begin
        @(posedge vif.clk);
        if (++waited == timeout_cycles) begin
          fail($sformatf("%s: command %0d never accepted", name, op));
          end_test();
        end
      end
    endtask

    task automatic wait_command(tb_command c);
      int ep = core_epoch;
      int waited = 0;
      while (c.accept < 0 && !c.withdrawn && ep == core_epoch) begin
        @(posedge vif.clk);
        if (++waited == timeout_cycles) begin
          fail($sformatf("%s: command %0d never accepted", name, c.op));
          end_test();
        end
      end
    endtask

    // Wait for the commit or abort event of the current attempt
    task automatic wait_outcome(output bit committed);
      int ep = core_epoch;
      int waited = 0;
      while (!commit_seen && !abort_seen && ep == core_epoch) begin
        @(posedge vif.clk);
        if (++waited == timeout_cycles) begin
          fail($sformatf("%s: no commit or abort event after TCOMMIT", name));
          end_test();
        end
      end
      committed = commit_seen;
    endtask

    task automatic wait_abort();
      int ep = core_epoch;
      int waited = 0;
      while (!abort_seen && ep == core_epoch) begin
        @(posedge vif.clk);
        if (++waited == timeout_cycles) begin
          fail($sformatf("%s: no abort event", name));
          end_test();
        end
      end
    endtask

    task automatic acknowledge();
      tb_command c;
      wait_abort();
      command(`RBH_CMD_TACK, 0, c);
    endtask

    // Random plain accesses
    task automatic plain_burst();
      tb_access list[$];
      int ep = core_epoch;
      int count = rng.range(1, 6);
      for (int n = 0; n < count && ep == core_epoch; n++) begin
        line_t line = pool[rng.range(0, pool.size() - 1)];
        int dw = rng.range(1, 7);
        bit [7:0] be = 8'(rng.next());
        bit uc = rng.chance(uc_percent);
        if (be == 0) be = 8'h80;
        if (rng.chance(45)) list.push_back(issue(1, {line, 6'(dw * 8)}, be, rng.wide(), 0, uc));
        else list.push_back(issue(0, {line, 6'(dw * 8)}, be, 0, rng.chance(10), uc));
        if (rng.chance(30)) step(rng.range(1, 3));
      end
      foreach (list[i]) wait_access(list[i]);
    endtask

    // Fallback path under the software lock
    task automatic fallback(longint targets[$]);
      tb_access a;
      int ep = core_epoch;
      while (fallback_busy) begin
        step();
        if (ep != core_epoch) return;
      end
      fallback_busy = 1;
      fallbacks++;
      store(LOCK_ADDR, 8'hFF, 64'd1, 0, 0, a);
      foreach (targets[i]) begin
        tb_access value;
        if (ep != core_epoch) break;
        load(targets[i], 8'hFF, 0, 0, value);
        if (ep != core_epoch) break;
        store(targets[i], 8'hFF, value.rdata + 1, 0, 0, a);
        if (ep != core_epoch) break;
      end
      if (ep == core_epoch) store(LOCK_ADDR, 8'hFF, 64'd0, 0, 0, a);
      fallback_busy = 0;
    endtask

    // One transaction over a few counters, retried and finally run under the lock
    task automatic random_transaction();
      longint targets[$];
      int ep = core_epoch;
      int tries = 0;
      int picks = rng.range(1, 3);
      for (int n = 0; n < picks; n++) begin
        longint c = counters[rng.range(0, counters.size() - 1)];
        bit seen = 0;
        foreach (targets[i]) if (targets[i] == c) seen = 1;
        if (!seen) targets.push_back(c);
      end

      while (ep == core_epoch) begin
        tb_command c;
        tb_access lock;
        tb_access values[$];
        tb_access extra[$];
        bit nested = rng.chance(20);
        bit explicit_abort = 0;
        bit committed;

        if (tries >= fallback_after) begin
          fallback(targets);
          return;
        end
        tries++;

        // Open the transaction and read the lock first
        command(`RBH_CMD_TBEGIN, 0, c);
        if (ep != core_epoch) return;
        if (nested) command(`RBH_CMD_TBEGIN, 0, c);
        if (ep != core_epoch) return;
        lock = issue(0, LOCK_ADDR, 8'hFF, 0, 1, 0);
        wait_access(lock);
        if (ep != core_epoch) return;
        if (!abort_seen && lock.response >= 0 && lock.rdata != 0) begin
          command(`RBH_CMD_TABORT, 8'hA5, c);
          explicit_abort = 1;
          if (ep != core_epoch) return;
        end

        // Read the counters and touch the pool
        if (!abort_seen && !explicit_abort) begin
          foreach (targets[i]) values.push_back(issue(0, targets[i], 8'hFF, 0, 1, 0));
          for (int n = rng.range(0, 4); n > 0; n--) begin
            line_t line = pool[rng.range(0, pool.size() - 1)];
            int dw = rng.range(1, 7);
            bit [7:0] be = 8'(rng.next());
            if (be == 0) be = 8'h01;
            if (rng.chance(50)) extra.push_back(issue(1, {line, 6'(dw * 8)}, be, rng.wide(), 1, 0));
            else extra.push_back(issue(0, {line, 6'(dw * 8)}, be, 0, 1, 0));
          end
          if (uc_in_tx && rng.chance(uc_percent))
            extra.push_back(issue(0, {pool[0], 6'b0}, 8'hFF, 0, 1, 1));
          foreach (values[i]) wait_access(values[i]);
          foreach (extra[i]) if (!extra[i].store) wait_access(extra[i]);
        end

        // Stop when a reset took the transaction, because the counters read before it are stale
        if (ep != core_epoch) return;

        // Write the counters back and commit
        if (!abort_seen && !explicit_abort) begin
          tb_access writes[$];
          foreach (targets[i])
            writes.push_back(issue(1, targets[i], 8'hFF, values[i].rdata + 1, 1, 0));
          foreach (writes[i]) wait_accepted(writes[i]);
          foreach (extra[i]) if (extra[i].store) wait_accepted(extra[i]);
          if (ep != core_epoch) return;
          if (nested && !abort_seen) command(`RBH_CMD_TCOMMIT, 0, c);
          if (ep != core_epoch) return;
          if (!abort_seen) command(`RBH_CMD_TCOMMIT, 0, c);
          if (ep != core_epoch) return;
          wait_outcome(committed);
          if (committed) return;
        end

        // Roll back and retry after a pause
        if (ep != core_epoch) return;
        acknowledge();
        if (explicit_abort && abort_cause == `RBH_CAUSE_EXPLICIT && abort_code != 8'hA5)
          fail($sformatf("%s: explicit abort code %0d, sent 0xA5", name, abort_code));
        step(rng.range(1, 20 * tries));
      end
    endtask

    task automatic run_random(int items);
      int ep = core_epoch;
      for (int n = 0; n < items && ep == core_epoch; n++) begin
        if (counters.size() > 0 && rng.chance(tx_percent)) random_transaction();
        else plain_burst();
        if (ep == core_epoch) step(rng.range(0, 8));
      end
    endtask
  endclass

endpackage

/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on BLKSEQ */
/* verilator lint_on VARHIDDEN */
/* verilator lint_on DECLFILENAME */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on IGNOREDRETURN */
