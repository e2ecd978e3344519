// Behavioral directory home node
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

module tb_home
  import tb_pkg::*;
#(
    parameter int PORTS = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic [PORTS-1:0]                         req_valid,
    input  logic [PORTS-1:0][  `RBH_REQ_OP_W-1:0]    req_op,
    input  logic [PORTS-1:0][    `RBH_LINE_W-1:0]    req_addr,
    input  logic [PORTS-1:0][     `RBH_TXN_W-1:0]    req_txn,
    output logic [PORTS-1:0]                         req_crd,

    output logic [PORTS-1:0]                         snp_valid,
    output logic [PORTS-1:0][  `RBH_SNP_OP_W-1:0]    snp_op,
    output logic [PORTS-1:0][    `RBH_LINE_W-1:0]    snp_addr,
    output logic [PORTS-1:0][  `RBH_SNP_ID_W-1:0]    snp_id,
    input  logic [PORTS-1:0]                         snp_crd,

    input  logic [PORTS-1:0]                         rsp_valid,
    input  logic [PORTS-1:0][ `RBH_RSPO_OP_W-1:0]    rsp_op,
    input  logic [PORTS-1:0][  `RBH_SNP_ID_W-1:0]    rsp_id,
    input  logic [PORTS-1:0][      `RBH_ST_W-1:0]    rsp_state,
    input  logic [PORTS-1:0]                         rsp_data,
    output logic [PORTS-1:0]                         rsp_crd,

    output logic [PORTS-1:0]                         rspi_valid,
    output logic [PORTS-1:0][ `RBH_RSPI_OP_W-1:0]    rspi_op,
    output logic [PORTS-1:0][     `RBH_TXN_W-1:0]    rspi_txn,
    input  logic [PORTS-1:0]                         rspi_crd,

    input  logic [PORTS-1:0]                         dat_valid,
    input  logic [PORTS-1:0]                         dat_src,
    input  logic [PORTS-1:0][  `RBH_SNP_ID_W-1:0]    dat_id,
    input  logic [PORTS-1:0]                         dat_beat,
    input  logic [PORTS-1:0][    `RBH_BEAT_W-1:0]    dat_data,
    output logic [PORTS-1:0]                         dat_crd,

    output logic [PORTS-1:0]                         dati_valid,
    output logic [PORTS-1:0][     `RBH_TXN_W-1:0]    dati_txn,
    output logic [PORTS-1:0]                         dati_beat,
    output logic [PORTS-1:0][      `RBH_ST_W-1:0]    dati_state,
    output logic [PORTS-1:0][    `RBH_BEAT_W-1:0]    dati_data,
    input  logic [PORTS-1:0]                         dati_crd
);

  localparam int IN_REQ = 0;
  localparam int IN_RSP = 1;
  localparam int IN_DAT = 2;
  localparam int OUT_SNP = 0;
  localparam int OUT_RSP = 1;
  localparam int OUT_DAT = 2;

  typedef struct {
    bit op;
    line_t line;
    bit [5:0] id;
  } snoop_msg_t;

  typedef struct {
    bit [1:0] op;
    bit [4:0] txn;
  } response_msg_t;

  typedef struct {
    bit [4:0] txn;
    bit beat;
    bit [1:0] state;
    bit [255:0] data;
  } beat_msg_t;

  // Message log kinds
  localparam int LOG_REQ = 0;
  localparam int LOG_SNP = 1;
  localparam int LOG_SNPRESP = 2;
  localparam int LOG_COMPACK = 3;
  localparam int LOG_GRANT = 4;
  localparam int LOG_DATA = 5;

  string kind_names[6] = '{"request", "snoop", "SnpResp", "CompAck", "grant", "data"};

  typedef struct {
    longint cycle;
    int port;
    int kind;
    int op;
    line_t line;
    int id;
    int state;
    bit data;
  } log_entry_t;

  // Knobs set by the tests
  int latency_max = 3;
  int grant_shared_percent = 20;
  int credit_gap_percent = 10;
  int starve_per_10k = 0;
  int starve_length = 80;
  int send_gap_percent = 10;
  int credit_limit[3] = '{4, 4, 8};
  bit logging = 1;
  bit snoop_data_check = 0;
  int snoops_checked;
  int ordering_faults;
  bit debug = 0;
  bit tracing = 0;
  line_t trace_line;
  bit hold_line[line_t];
  bit hold_data[line_t];

  // Loop bounds kept in variables so that the loops stay rolled
  int port_count = PORTS;
  int txn_ids = 32;
  int snoop_ids = 64;

  // Home state
  line_data_t memory[line_t];
  int owner[line_t];
  bit [PORTS-1:0] sharers[line_t];
  int unsigned ticket_next[line_t];
  int unsigned ticket_serve[line_t];
  int busy_lines;
  int transactions_done;
  log_entry_t message_log[$];

  tb_rng rng;
  int home_epoch;

  // Per-port transaction and snoop tables
  bit txn_busy[PORTS][32];
  bit txn_wait_ack[PORTS][32];
  int txn_acks[PORTS][32];
  longint txn_sent_edge[PORTS][32];
  bit [1:0] wb_beats[PORTS][32];
  line_data_t wb_data[PORTS][32];
  longint wb_req_edge[PORTS][32];
  bit wb_open[PORTS][32];

  bit snoop_busy[PORTS][64];
  bit snoop_answered[PORTS][64];
  bit [1:0] snoop_state[PORTS][64];
  bit snoop_has_data[PORTS][64];
  bit [1:0] snoop_beats[PORTS][64];
  line_data_t snoop_data[PORTS][64];
  longint snoop_resp_edge[PORTS][64];
  longint snoop_sent_edge[PORTS][64];
  line_t snoop_line[PORTS][64];

  // Credit accounting
  int grant_pool[3][PORTS];
  int granted[3][PORTS];
  int used[3][PORTS];
  longint credit_return[3][PORTS][$];
  longint starve_until[6][PORTS];
  int out_credits[3][PORTS];
  int max_cache_credits[3] = '{`RBH_SNP_CREDITS_DEF, `RBH_RSP_CREDITS_DEF, `RBH_RFB_BEATS_DEF};
  int cache_pulses[3][PORTS];

  snoop_msg_t snoop_queue[PORTS][$];
  response_msg_t response_queue[PORTS][$];
  beat_msg_t beat_queue[PORTS][$];

  // Data beats from the caches and agents, held for the leak check
  typedef struct {
    longint cycle;
    int port;
    bit src;
    line_t line;
    bit beat;
    bit [255:0] data;
  } beat_check_t;

  beat_check_t beat_checks[$];
  line_t wb_line[PORTS][32];
  int leaked_bytes;

  function automatic void set_seed(bit [63:0] seed);
    rng = new(seed ^ 64'h4845_4D45);
  endfunction

  initial begin
    if (rng == null) rng = new(1);
    debug = $test$plusargs("debug");
    tracing = $value$plusargs("trace_line=%h", trace_line);
  end

  // Print what happened to the traced line
  function automatic void trace(line_t line, string what, line_data_t value);
    if (!tracing || line != trace_line) return;
    note($sformatf("trace 0x%010h: %s, memory %h", line, what, value));
  endfunction

  function automatic line_data_t read_memory(line_t line);
    if (memory.exists(line)) return memory[line];
    return init_line(line);
  endfunction

  function automatic void log_message(int port, int kind, int op, line_t line, int id, int state,
                                      bit data);
    log_entry_t entry;
    if (debug)
      note($sformatf("home: port %0d %s op %0d line 0x%010h id %0d state %0d data %0d", port,
                     kind_names[kind], op, line, id, state, data));
    if (!logging) return;
    entry.cycle = cycle;
    entry.port = port;
    entry.kind = kind;
    entry.op = op;
    entry.line = line;
    entry.id = id;
    entry.state = state;
    entry.data = data;
    message_log.push_back(entry);
    if (message_log.size() > 20000) void'(message_log.pop_front());
  endfunction

  // Transaction ID of the latest logged request for a line
  function automatic int last_txn(int port, line_t line);
    int txn = -1;
    foreach (message_log[i])
      if (message_log[i].port == port && message_log[i].kind == LOG_REQ &&
          message_log[i].line == line)
        txn = message_log[i].id;
    return txn;
  endfunction

  // Count logged messages matching a pattern since a cycle
  function automatic int count_log(int port, int kind, int op, line_t line, longint since);
    int count = 0;
    foreach (message_log[i]) begin
      log_entry_t e = message_log[i];
      if (e.cycle >= since && e.port == port && e.kind == kind && (op < 0 || e.op == op) &&
          e.line == line)
        count++;
    end
    return count;
  endfunction

  function automatic int holders(line_t line);
    int result = 0;
    if (owner.exists(line) && owner[line] >= 0) result |= 1 << owner[line];
    if (sharers.exists(line)) result |= int'(sharers[line]);
    return result;
  endfunction

  function automatic void set_owner(line_t line, int port);
    owner[line] = port;
    sharers[line] = '0;
  endfunction

  function automatic void drop_holder(line_t line, int port);
    if (owner.exists(line) && owner[line] == port) owner[line] = -1;
    if (sharers.exists(line)) sharers[line][port] = 1'b0;
  endfunction

  function automatic void add_sharer(line_t line, int port);
    if (owner.exists(line) && owner[line] == port) owner[line] = -1;
    if (!sharers.exists(line)) sharers[line] = '0;
    sharers[line][port] = 1'b1;
  endfunction

  // Reset clears everything but memory
  function automatic void clear_state();
    home_epoch++;
    owner.delete();
    sharers.delete();
    ticket_next.delete();
    ticket_serve.delete();
    busy_lines = 0;
    for (int p = 0; p < port_count; p++) begin
      for (int t = 0; t < txn_ids; t++) begin
        txn_busy[p][t] = 0;
        txn_wait_ack[p][t] = 0;
        wb_beats[p][t] = 0;
        wb_req_edge[p][t] = NEVER;
        wb_open[p][t] = 0;
      end
      for (int s = 0; s < snoop_ids; s++) begin
        snoop_busy[p][s] = 0;
        snoop_answered[p][s] = 0;
        snoop_beats[p][s] = 0;
      end
      for (int c = 0; c < 3; c++) begin
        grant_pool[c][p] = credit_limit[c];
        granted[c][p] = 0;
        used[c][p] = 0;
        credit_return[c][p].delete();
        out_credits[c][p] = 0;
        cache_pulses[c][p] = 0;
      end
      for (int c = 0; c < 6; c++) starve_until[c][p] = 0;
      snoop_queue[p].delete();
      response_queue[p].delete();
      beat_queue[p].delete();
    end
    beat_checks.delete();
  endfunction

  // Wait one cycle and leave the task when a reset intervened
`define HOME_STEP(ep) \
    begin @(posedge clk); if ((ep) != home_epoch) return; end

  task automatic wait_turn(line_t line, int unsigned ticket, int ep);
    while (ticket_serve[line] != ticket) `HOME_STEP(ep)
  endtask

  function automatic int unsigned take_ticket(line_t line);
    if (!ticket_next.exists(line)) begin
      ticket_next[line] = 0;
      ticket_serve[line] = 0;
    end
    return ticket_next[line]++;
  endfunction

  // Snoop a set of ports and fold the answers into memory and the directory
  task automatic snoop_ports(line_t line, int targets, bit op, int ep);
    int ids[PORTS];
    bit pending;
    bit owner_snooped = !owner.exists(line) || owner[line] < 0 || targets[owner[line]];
    longint first_accept = NEVER;
    bit data_seen = 0;
    for (int p = 0; p < port_count; p++) begin
      if (!targets[p]) continue;
      ids[p] = -1;
      while (ids[p] < 0) begin
        for (int s = 0; s < snoop_ids; s++) begin
          if (!snoop_busy[p][s]) begin
            ids[p] = s;
            break;
          end
        end
        if (ids[p] < 0) `HOME_STEP(ep)
      end
      snoop_busy[p][ids[p]] = 1;
      snoop_answered[p][ids[p]] = 0;
      snoop_beats[p][ids[p]] = 0;
      snoop_line[p][ids[p]] = line;
      snoop_queue[p].push_back('{op: op, line: line, id: 6'(ids[p])});
    end

    // Wait for every answer and its data
    pending = 1;
    while (pending) begin
      pending = 0;
      for (int p = 0; p < port_count; p++) begin
        if (!targets[p]) continue;
        if (!snoop_answered[p][ids[p]] ||
            (snoop_has_data[p][ids[p]] && snoop_beats[p][ids[p]] != 2'b11))
          pending = 1;
      end
      if (pending) `HOME_STEP(ep)
    end

    for (int p = 0; p < port_count; p++) begin
      int s;
      if (!targets[p]) continue;
      s = ids[p];
      if (snoop_sent_edge[p][s] < first_accept) first_accept = snoop_sent_edge[p][s];
      if (snoop_has_data[p][s]) begin
        memory[line] = snoop_data[p][s];
        data_seen = 1;
        if (snoop_data_check)
          check_current_later(line, snoop_data[p][s], snoop_sent_edge[p][s],
                              $sformatf("port %0d snoop %0d data", p, s));
      end
      trace(line, $sformatf("port %0d SnpResp state %0d data %0d", p, snoop_state[p][s],
                            snoop_has_data[p][s]), read_memory(line));
      if (op == `RBH_SNP_INVALIDATE && snoop_state[p][s] != `RBH_ST_I)
        fail($sformatf("home: port %0d answered SnpInvalidate 0x%010h with state %0d", p, line,
                       snoop_state[p][s]));
      if (snoop_state[p][s] == `RBH_ST_S) add_sharer(line, p);
      else drop_holder(line, p);
      snoop_busy[p][s] = 0;
    end

    // Without data from the owner, memory must be current
    if (snoop_data_check && owner_snooped && !data_seen)
      check_current_later(line, read_memory(line), first_accept,
                          "memory after a snoop without data");
  endtask

  // Check three edges later, so that a commit event sampled with the answer has been published
  task automatic check_current_later(line_t line, line_data_t value, longint accept, string what);
    int ep = home_epoch;
    fork
      begin
        repeat (3) @(posedge clk);
        if (ep == home_epoch) check_current(line, value, accept, what);
      end
    join_none
  endtask

  // Compare a line that must be current with the reference model at a snoop's acceptance
  // A snoop is ordered before a store accepted after it and after one that responded before
  // it, so the window is the acceptance edge alone.
  function automatic void check_current(line_t line, line_data_t value, longint accept,
                                        string what);
    bit ok = 1;
    snoops_checked++;
    for (int j = 0; j < 64; j++) begin
      longint addr = {line, 6'(j)};
      if (!scoreboard.byte_ok(addr, value[j*8+:8], AGENT_SOURCE + 6, accept, accept)) begin
        ok = 0;
        fail($sformatf("home: %s for 0x%010h byte %0d is 0x%02h at snoop acceptance %0d %s",
                       what, line, j, value[j*8+:8], accept, scoreboard.describe(addr)));
      end
    end
    if (ok) pass();
  endfunction

  // Send a line to a requester and wait for its CompAck
  task automatic send_line(int port, bit [4:0] txn, line_t line, bit [1:0] state, int ep);
    line_data_t value;
    int acks;
    while (hold_data.exists(line) && hold_data[line]) `HOME_STEP(ep)
    value = read_memory(line);
    acks = txn_acks[port][txn];
    txn_wait_ack[port][txn] = 1;
    txn_sent_edge[port][txn] = NEVER;
    beat_queue[port].push_back('{txn: txn, beat: 1'b0, state: state, data: value[255:0]});
    beat_queue[port].push_back('{txn: txn, beat: 1'b1, state: state, data: value[511:256]});
    log_message(port, LOG_DATA, int'(state), line, int'(txn), int'(state), 1);
    trace(line, $sformatf("refill to port %0d txn %0d state %0d", port, txn, state), value);
    while (txn_acks[port][txn] == acks) `HOME_STEP(ep)
  endtask

  task automatic send_grant(int port, bit [4:0] txn, line_t line, int ep);
    int acks = txn_acks[port][txn];
    txn_wait_ack[port][txn] = 1;
    txn_sent_edge[port][txn] = NEVER;
    response_queue[port].push_back('{op: `RBH_RSPI_UPG_GRANT, txn: txn});
    log_message(port, LOG_GRANT, 0, line, int'(txn), 0, 0);
    while (txn_acks[port][txn] == acks) `HOME_STEP(ep)
  endtask

  // One coherence transaction
  task automatic handle_request(int port, bit [2:0] op, line_t line, bit [4:0] txn,
                                int unsigned ticket, int ep);
    int others;
    wait_turn(line, ticket, ep);
    if (ep != home_epoch) return;
    busy_lines++;
    repeat (rng.range(0, latency_max)) `HOME_STEP(ep)
    while (hold_line.exists(line) && hold_line[line]) `HOME_STEP(ep)
    if (!owner.exists(line)) owner[line] = -1;
    others = holders(line) & ~(1 << port);

    case (op)
      `RBH_REQ_READ_SHARED: begin
        if (owner[line] >= 0 && owner[line] != port) begin
          snoop_ports(line, 1 << owner[line], `RBH_SNP_SHARED, ep);
          if (ep != home_epoch) return;
        end
        others = holders(line) & ~(1 << port);
        if (others == 0 && !rng.chance(grant_shared_percent)) begin
          set_owner(line, port);
          send_line(port, txn, line, `RBH_ST_E, ep);
        end else begin
          add_sharer(line, port);
          send_line(port, txn, line, `RBH_ST_S, ep);
        end
      end

      `RBH_REQ_READ_UNIQUE, `RBH_REQ_UPGRADE: begin
        int current_holders = holders(line);
        bit was_holder = current_holders[port];
        if (others != 0) begin
          snoop_ports(line, others, `RBH_SNP_INVALIDATE, ep);
          if (ep != home_epoch) return;
        end
        set_owner(line, port);
        if (op == `RBH_REQ_UPGRADE && was_holder) send_grant(port, txn, line, ep);
        else send_line(port, txn, line, `RBH_ST_E, ep);
      end

      `RBH_REQ_WB_RELEASE, `RBH_REQ_WB_KEEP: begin
        while (wb_beats[port][txn] != 2'b11) `HOME_STEP(ep)
        if (owner[line] == port) begin
          memory[line] = wb_data[port][txn];
          if (op == `RBH_REQ_WB_RELEASE) drop_holder(line, port);
        end
        trace(line, $sformatf("port %0d WriteBack op %0d txn %0d %s, data %h", port, op, txn,
                              owner[line] == port ? "kept" : "dropped", wb_data[port][txn]),
              read_memory(line));
        wb_beats[port][txn] = 0;
        wb_req_edge[port][txn] = NEVER;
        txn_busy[port][txn] = 0;
        response_queue[port].push_back('{op: `RBH_RSPI_WB_ACK, txn: txn});
      end

      default: begin
        drop_holder(line, port);
        txn_busy[port][txn] = 0;
        response_queue[port].push_back('{op: `RBH_RSPI_EVICT_ACK, txn: txn});
      end
    endcase
    if (ep != home_epoch) return;

    busy_lines--;
    transactions_done++;
    ticket_serve[line]++;
  endtask

  // Snoop one port for a line outside any request, as another agent would
  task automatic snoop_request(int port, bit op, line_t line);
    int unsigned ticket = take_ticket(line);
    int ep = home_epoch;
    wait_turn(line, ticket, ep);
    if (ep != home_epoch) return;
    snoop_ports(line, 1 << port, op, ep);
    if (ep != home_epoch) return;
    ticket_serve[line]++;
  endtask

  // Snoop a port only where the directory allows it, as a request of another cache would: a
  // SnpShared to the recorded owner, a SnpInvalidate to any recorded holder
  task automatic snoop_holder(int port, bit op, line_t line);
    snoop_holder_turn(port, op, line, take_ticket(line), home_epoch);
  endtask

  // Take the line's turn now and snoop a recorded holder in it, so that requests that arrive
  // later wait behind the snoop
  task automatic snoop_holder_now(int port, bit op, line_t line);
    int unsigned ticket = take_ticket(line);
    int ep = home_epoch;
    fork
      snoop_holder_turn(port, op, line, ticket, ep);
    join_none
  endtask

  task automatic snoop_holder_turn(int port, bit op, line_t line, int unsigned ticket, int ep);
    int recorded;
    wait_turn(line, ticket, ep);
    if (ep != home_epoch) return;
    if (!owner.exists(line)) owner[line] = -1;
    recorded = op == `RBH_SNP_INVALIDATE ? holders(line) : (owner[line] >= 0 ? 1 << owner[line] : 0);
    if (recorded[port]) snoop_ports(line, 1 << port, op, ep);
    if (ep != home_epoch) return;
    ticket_serve[line]++;
  endtask

  // Jobs posted by the tests run in their own processes
  localparam int JOB_SNOOP = 0;
  localparam int JOB_REMOTE_STORE = 1;
  localparam int JOB_SNOOP_HOLDER = 2;

  typedef struct {
    int kind;
    int port;
    bit op;
    line_t line;
    int dw;
    bit [7:0] be;
    bit [63:0] value;
    int source;
    int id;
  } job_t;

  job_t jobs[$];
  int jobs_posted;
  bit job_finished[int];

  function automatic int post(int kind, int port, bit op, line_t line, int dw, bit [7:0] be,
                              bit [63:0] value, int source);
    jobs.push_back('{kind: kind, port: port, op: op, line: line, dw: dw, be: be, value: value,
                     source: source, id: jobs_posted});
    return jobs_posted++;
  endfunction

  task automatic run_job(job_t job);
    if (job.kind == JOB_SNOOP) snoop_request(job.port, job.op, job.line);
    else if (job.kind == JOB_SNOOP_HOLDER) snoop_holder(job.port, job.op, job.line);
    else remote_store(job.line, job.dw, job.be, job.value, job.source);
    job_finished[job.id] = 1;
  endtask

  initial begin
    forever begin
      @(posedge clk);
      while (rst_n && jobs.size() > 0) begin
        automatic job_t job = jobs.pop_front();
        fork
          run_job(job);
        join_none
      end
    end
  end

  // Fire a snoop without waiting for the line or the answer
  function automatic int snoop_now(int port, bit op, line_t line);
    for (int s = 0; s < snoop_ids; s++) begin
      if (!snoop_busy[port][s]) begin
        snoop_busy[port][s] = 1;
        snoop_answered[port][s] = 0;
        snoop_beats[port][s] = 0;
        snoop_line[port][s] = line;
        snoop_queue[port].push_back('{op: op, line: line, id: 6'(s)});
        return s;
      end
    end
    return -1;
  endfunction

  function automatic void release_snoop(int port, int id);
    if (snoop_has_data[port][id]) memory[snoop_line[port][id]] = snoop_data[port][id];
    trace(snoop_line[port][id], $sformatf("port %0d SnpResp state %0d data %0d", port,
                                          snoop_state[port][id], snoop_has_data[port][id]),
          read_memory(snoop_line[port][id]));
    if (snoop_state[port][id] == `RBH_ST_S) add_sharer(snoop_line[port][id], port);
    else drop_holder(snoop_line[port][id], port);
    snoop_busy[port][id] = 0;
  endfunction

  // Write a doubleword as a remote agent after invalidating every holder
  task automatic remote_store(line_t line, int dw, bit [7:0] be, bit [63:0] data, int source);
    int unsigned ticket = take_ticket(line);
    int ep = home_epoch;
    line_data_t value;
    tb_write write;
    wait_turn(line, ticket, ep);
    if (ep != home_epoch) return;
    if (!owner.exists(line)) owner[line] = -1;
    if (holders(line) != 0) snoop_ports(line, holders(line), `RBH_SNP_INVALIDATE, ep);
    if (ep != home_epoch) return;
    value = read_memory(line);
    for (int i = 0; i < 8; i++) if (be[i]) value[dw*64+i*8+:8] = data[i*8+:8];
    memory[line] = value;
    trace(line, $sformatf("remote store dw %0d be %02h", dw, be), value);
    write = scoreboard.add_write({line, 6'(dw * 8)}, be, data, cycle, cycle, source);
    ticket_serve[line]++;
  endtask

  // Inject messages that the cache must drop as protocol errors
  function automatic void inject_data(int port, bit [4:0] txn);
    beat_queue[port].push_back('{txn: txn, beat: 1'b0, state: `RBH_ST_E, data: {8{rng.next()}}});
  endfunction

  function automatic void inject_response(int port, bit [1:0] op, bit [4:0] txn);
    response_queue[port].push_back('{op: op, txn: txn});
  endfunction

  function automatic bit idle();
    if (busy_lines != 0) return 0;
    for (int p = 0; p < port_count; p++) begin
      if (snoop_queue[p].size() || response_queue[p].size() || beat_queue[p].size()) return 0;
      for (int t = 0; t < txn_ids; t++) if (txn_busy[p][t]) return 0;
      for (int i = 0; i < snoop_ids; i++) if (snoop_busy[p][i]) return 0;
    end
    return 1;
  endfunction

  function automatic void dump();
    for (int p = 0; p < port_count; p++) begin
      for (int t = 0; t < txn_ids; t++)
        if (txn_busy[p][t])
          note($sformatf("home: port %0d txn %0d busy, waiting ack %0d, wb beats %0b", p, t,
                         txn_wait_ack[p][t], wb_beats[p][t]));
      for (int s = 0; s < snoop_ids; s++)
        if (snoop_busy[p][s])
          note($sformatf("home: port %0d snoop %0d line 0x%010h answered %0d", p, s,
                         snoop_line[p][s], snoop_answered[p][s]));
      note($sformatf("home: port %0d queues snp %0d rsp %0d dat %0d, credits out %0d %0d %0d", p,
                     snoop_queue[p].size(), response_queue[p].size(), beat_queue[p].size(),
                     out_credits[0][p], out_credits[1][p], out_credits[2][p]));
    end
  endfunction

  // Check buffers left behind at the end of a test
  function automatic void final_check();
    for (int p = 0; p < port_count; p++) begin
      for (int t = 0; t < txn_ids; t++) begin
        if (wb_beats[p][t] != 0)
          fail($sformatf("home: port %0d left WriteBack data for txn %0d without a request", p, t));
        if (txn_busy[p][t]) fail($sformatf("home: port %0d txn %0d never completed", p, t));
      end
      for (int s = 0; s < snoop_ids; s++)
        if (snoop_busy[p][s]) fail($sformatf("home: port %0d snoop %0d never answered", p, s));
    end
  endfunction

  function automatic bit credit_allowed(int channel, int port);
    if (starve_per_10k > 0 && cycle >= starve_until[channel][port] &&
        rng.range(0, 9999) < starve_per_10k)
      starve_until[channel][port] = cycle + rng.range(starve_length / 4, starve_length);
    if (cycle < starve_until[channel][port]) return 0;
    return !rng.chance(credit_gap_percent);
  endfunction

  // No WriteBack or Evict of a line while a read of it from that cache waits for its CompAck,
  // and no read while a WriteBack or Evict of it waits for its acknowledgment. Responses are
  // taken before requests at an edge, so a CompAck in the cycle of the request counts as first,
  // and so does an acknowledgment driven in the cycle before.
  function automatic void check_ordering(int p, bit [2:0] op, line_t line, bit [4:0] txn);
    string names[6] = '{"ReadShared", "ReadUnique", "Upgrade", "WriteBackRelease",
                        "WriteBackKeep", "Evict"};
    if (op <= `RBH_REQ_UPGRADE) begin
      for (int t = 16; t < 24; t++) begin
        if (wb_open[p][t] && wb_line[p][t] == line) begin
          ordering_faults++;
          fail($sformatf("home: port %0d sent %s of 0x%010h (ID %0d) while its write-back ID %0d, requested in cycle %0d, waits for its acknowledgment",
                         p, names[op], line, txn, t, wb_req_edge[p][t]));
        end
      end
    end else begin
      for (int t = 0; t < 16; t++) begin
        if (txn_busy[p][t] && wb_line[p][t] == line) begin
          ordering_faults++;
          fail($sformatf("home: port %0d sent %s of 0x%010h (ID %0d) while its read ID %0d waits for its CompAck",
                         p, names[op], line, txn, t));
        end
      end
    end
  endfunction

  // Receive everything the caches sent at this edge
  task automatic receive_port(int p);
    // Count credits the port now holds
    for (int c = 0; c < 3; c++) begin
      bit pulse = c == IN_REQ ? req_crd[p] : c == IN_RSP ? rsp_crd[p] : dat_crd[p];
      if (pulse) granted[c][p]++;
    end

    // Responses
    if (rsp_valid[p]) begin
      if (used[IN_RSP][p] >= granted[IN_RSP][p])
        fail($sformatf("home: port %0d sent a response without a credit", p));
      used[IN_RSP][p]++;
      credit_return[IN_RSP][p].push_back(cycle + rng.range(0, 3));
      if (rsp_op[p] == `RBH_RSPO_COMP_ACK) begin
        int txn = int'(rsp_id[p]);
        log_message(p, LOG_COMPACK, 0, 0, txn, 0, 0);
        if (txn > 15 || !txn_busy[p][txn] || !txn_wait_ack[p][txn])
          fail($sformatf("home: port %0d sent an unexpected CompAck for ID %0d", p, txn));
        else if (txn_sent_edge[p][txn] >= cycle)
          fail($sformatf("home: port %0d sent CompAck for ID %0d before its data or grant", p,
                         txn));
        else begin
          txn_acks[p][txn]++;
          txn_wait_ack[p][txn] = 0;
          txn_busy[p][txn] = 0;
        end
        if (rsp_state[p] != 0 || rsp_data[p])
          fail($sformatf("home: port %0d CompAck with state or data flag set", p));
      end else begin
        int s = int'(rsp_id[p]);
        log_message(p, LOG_SNPRESP, int'(rsp_state[p]), snoop_line[p][s], s, int'(rsp_state[p]),
                    rsp_data[p]);
        if (!snoop_busy[p][s] || snoop_answered[p][s])
          fail($sformatf("home: port %0d answered snoop %0d that is not outstanding", p, s));
        else begin
          snoop_answered[p][s] = 1;
          snoop_state[p][s] = rsp_state[p];
          snoop_has_data[p][s] = rsp_data[p];
          snoop_resp_edge[p][s] = cycle;
          if (rsp_state[p] > `RBH_ST_S)
            fail($sformatf("home: port %0d SnpResp state %0d", p, rsp_state[p]));
          if (!rsp_data[p] && snoop_beats[p][s] != 0)
            fail($sformatf("home: port %0d snoop %0d data beats without a data flag", p, s));
        end
      end
    end

    // Requests
    if (req_valid[p]) begin
      bit [2:0] op = req_op[p];
      line_t line = req_addr[p];
      bit [4:0] txn = req_txn[p];
      bit bad = 0;
      if (used[IN_REQ][p] >= granted[IN_REQ][p])
        fail($sformatf("home: port %0d sent a request without a credit", p));
      used[IN_REQ][p]++;
      credit_return[IN_REQ][p].push_back(cycle + rng.range(0, 3));
      log_message(p, LOG_REQ, int'(op), line, int'(txn), 0, 0);
      if (op > `RBH_REQ_EVICT) begin
        fail($sformatf("home: port %0d sent request op %0d", p, op));
        bad = 1;
      end else if (op <= `RBH_REQ_UPGRADE && txn[4]) begin
        fail($sformatf("home: port %0d read or upgrade on write-back ID %0d", p, txn));
        bad = 1;
      end else if (op >= `RBH_REQ_WB_RELEASE && (!txn[4] || txn > 23)) begin
        fail($sformatf("home: port %0d write-back or evict on ID %0d", p, txn));
        bad = 1;
      end else if (txn_busy[p][txn]) begin
        fail($sformatf("home: port %0d reused ID %0d before its transaction ended", p, txn));
        bad = 1;
      end
      if (!bad) begin
        int unsigned ticket = take_ticket(line);
        int ep = home_epoch;
        int pp = p;
        check_ordering(p, op, line, txn);
        txn_busy[p][txn] = 1;
        wb_line[p][txn] = line;
        if (op >= `RBH_REQ_WB_RELEASE) wb_open[p][txn] = 1;
        if (op == `RBH_REQ_WB_RELEASE || op == `RBH_REQ_WB_KEEP) wb_req_edge[p][txn] = cycle;
        fork
          handle_request(pp, op, line, txn, ticket, ep);
        join_none
      end
    end

    // Data beats
    if (dat_valid[p]) begin
      int id = int'(dat_id[p]);
      int beat = int'(dat_beat[p]);
      if (used[IN_DAT][p] >= granted[IN_DAT][p])
        fail($sformatf("home: port %0d sent a data beat without a credit", p));
      used[IN_DAT][p]++;
      credit_return[IN_DAT][p].push_back(cycle + rng.range(0, 3));
      beat_checks.push_back('{cycle: cycle, port: p, src: dat_src[p], beat: dat_beat[p],
                              data: dat_data[p],
                              line: dat_src[p] == `RBH_DATO_SRC_SNP ? snoop_line[p][id] :
                                  wb_line[p][id[4:0]]});
      if (dat_src[p] == `RBH_DATO_SRC_SNP) begin
        if (!snoop_busy[p][id] || !snoop_answered[p][id] || !snoop_has_data[p][id])
          fail($sformatf("home: port %0d snoop data for ID %0d without a SnpResp with data", p,
                         id));
        else if (snoop_beats[p][id][beat] || (beat == 1 && !snoop_beats[p][id][0]))
          fail($sformatf("home: port %0d snoop %0d beat %0d out of order", p, id, beat));
        else begin
          snoop_beats[p][id][beat] = 1;
          snoop_data[p][id][beat*256+:256] = dat_data[p];
        end
      end else begin
        if (id < 16 || id > 23)
          fail($sformatf("home: port %0d WriteBack data on ID %0d", p, id));
        else if (wb_req_edge[p][id] > cycle)
          fail($sformatf("home: port %0d WriteBack data for ID %0d before its request", p, id));
        else if (wb_beats[p][id][beat] || (beat == 1 && !wb_beats[p][id][0]))
          fail($sformatf("home: port %0d WriteBack ID %0d beat %0d out of order", p, id, beat));
        else begin
          wb_beats[p][id][beat] = 1;
          wb_data[p][id][beat*256+:256] = dat_data[p];
        end
      end
    end

    // Credits the cache grants
    for (int c = 0; c < 3; c++) begin
      bit pulse = c == OUT_SNP ? snp_crd[p] : c == OUT_RSP ? rspi_crd[p] : dati_crd[p];
      if (pulse) begin
        out_credits[c][p]++;
        cache_pulses[c][p]++;
        if (out_credits[c][p] > max_cache_credits[c])
          fail($sformatf("home: port %0d holds %0d credits on channel %0d, more than granted", p,
                         out_credits[c][p], c));
      end
    end
  endtask

  // Send one message per channel and grant credits
  task automatic send_port(int p);
    // Snoops
    if (out_credits[OUT_SNP][p] > 0 && snoop_queue[p].size() > 0 &&
        !rng.chance(send_gap_percent)) begin
      snoop_msg_t m = snoop_queue[p].pop_front();
      out_credits[OUT_SNP][p]--;
      snp_valid[p] <= 1'b1;
      snp_op[p] <= m.op;
      snp_addr[p] <= m.line;
      snp_id[p] <= m.id;
      snoop_sent_edge[p][m.id] = cycle + 1;
      log_message(p, LOG_SNP, int'(m.op), m.line, int'(m.id), 0, 0);
    end else begin
      snp_valid[p] <= 1'b0;
    end

    // Responses
    if (out_credits[OUT_RSP][p] > 0 && response_queue[p].size() > 0 &&
        !rng.chance(send_gap_percent)) begin
      response_msg_t m = response_queue[p].pop_front();
      out_credits[OUT_RSP][p]--;
      rspi_valid[p] <= 1'b1;
      rspi_op[p] <= m.op;
      rspi_txn[p] <= m.txn;
      if (m.op == `RBH_RSPI_UPG_GRANT && !m.txn[4]) txn_sent_edge[p][m.txn] = cycle + 1;
      if (m.op != `RBH_RSPI_UPG_GRANT && m.txn[4]) wb_open[p][m.txn] = 0;
    end else begin
      rspi_valid[p] <= 1'b0;
    end

    // Refill beats
    if (out_credits[OUT_DAT][p] > 0 && beat_queue[p].size() > 0 &&
        !rng.chance(send_gap_percent)) begin
      beat_msg_t m = beat_queue[p].pop_front();
      out_credits[OUT_DAT][p]--;
      dati_valid[p] <= 1'b1;
      dati_txn[p] <= m.txn;
      dati_beat[p] <= m.beat;
      dati_state[p] <= m.state;
      dati_data[p] <= m.data;
      if (m.beat && !m.txn[4]) txn_sent_edge[p][m.txn] = cycle + 1;
    end else begin
      dati_valid[p] <= 1'b0;
    end

    // Credit grants, one pulse per cycle and channel
    for (int c = 0; c < 3; c++) begin
      bit pulse = 0;
      while (credit_return[c][p].size() > 0 && credit_return[c][p][0] <= cycle) begin
        void'(credit_return[c][p].pop_front());
        grant_pool[c][p]++;
      end
      if (grant_pool[c][p] > 0 && credit_allowed(c + 3, p)) begin
        grant_pool[c][p]--;
        pulse = 1;
      end
      case (c)
        IN_REQ: req_crd[p] <= pulse;
        IN_RSP: rsp_crd[p] <= pulse;
        default: dat_crd[p] <= pulse;
      endcase
    end
  endtask

  // Every byte that leaves a cache must have been held by memory or written by a performed store
  // or a committed transaction. The check waits two edges, so that a commit event sampled at the
  // same edge as the data has been published.
  function automatic void check_leaks();
    while (beat_checks.size() > 0 && beat_checks[0].cycle <= cycle - 2) begin
      beat_check_t b = beat_checks.pop_front();
      for (int j = 0; j < 32; j++) begin
        longint addr = {b.line, 6'(b.beat * 32 + j)};
        byte unsigned value = b.data[j*8+:8];
        if (!scoreboard.ever_held(addr, value)) begin
          leaked_bytes++;
          fail($sformatf("home: port %0d %s data byte 0x%011h is 0x%02h, which no store wrote %s",
                         b.port, b.src == `RBH_DATO_SRC_SNP ? "snoop" : "WriteBack", addr, value,
                         scoreboard.describe(addr)));
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_state();
      req_crd <= '0;
      snp_valid <= '0;
      rsp_crd <= '0;
      rspi_valid <= '0;
      dat_crd <= '0;
      dati_valid <= '0;
    end else begin
      check_leaks();
      for (int p = 0; p < port_count; p++) receive_port(p);
      for (int p = 0; p < port_count; p++) send_port(p);
    end
  end

  // Snoops sent outside any transaction settle here
  function automatic bit snoop_done(int port, int id);
    return snoop_answered[port][id] && (!snoop_has_data[port][id] || snoop_beats[port][id] == 2'b11);
  endfunction

endmodule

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
