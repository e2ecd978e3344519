// Behavioral MESI caching agent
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

module tb_agent
  import tb_pkg::*;
#(
    parameter int SOURCE = AGENT_SOURCE
) (
    input logic clk,
    input logic rst_n,

    output logic                       req_valid,
    output logic [  `RBH_REQ_OP_W-1:0] req_op,
    output logic [    `RBH_LINE_W-1:0] req_addr,
    output logic [     `RBH_TXN_W-1:0] req_txn,
    input  logic                       req_crd,

    input  logic                       snp_valid,
    input  logic [  `RBH_SNP_OP_W-1:0] snp_op,
    input  logic [    `RBH_LINE_W-1:0] snp_addr,
    input  logic [  `RBH_SNP_ID_W-1:0] snp_id,
    output logic                       snp_crd,

    output logic                       rsp_valid,
    output logic [ `RBH_RSPO_OP_W-1:0] rsp_op,
    output logic [  `RBH_SNP_ID_W-1:0] rsp_id,
    output logic [      `RBH_ST_W-1:0] rsp_state,
    output logic                       rsp_data,
    input  logic                       rsp_crd,

    input  logic                       rspi_valid,
    input  logic [ `RBH_RSPI_OP_W-1:0] rspi_op,
    input  logic [     `RBH_TXN_W-1:0] rspi_txn,
    output logic                       rspi_crd,

    output logic                       dat_valid,
    output logic                       dat_src,
    output logic [  `RBH_SNP_ID_W-1:0] dat_id,
    output logic                       dat_beat,
    output logic [    `RBH_BEAT_W-1:0] dat_data,
    input  logic                       dat_crd,

    input  logic                       dati_valid,
    input  logic [     `RBH_TXN_W-1:0] dati_txn,
    input  logic                       dati_beat,
    input  logic [      `RBH_ST_W-1:0] dati_state,
    input  logic [    `RBH_BEAT_W-1:0] dati_data,
    output logic                       dati_crd
);

  typedef struct {
    bit [2:0] op;
    line_t line;
    bit [4:0] txn;
  } request_t;

  typedef struct {
    bit op;
    bit [5:0] id;
    bit [1:0] state;
    bit data;
  } response_t;

  typedef struct {
    bit src;
    bit [5:0] id;
    bit beat;
    bit [255:0] data;
  } beat_t;

  typedef struct {
    bit op;
    line_t line;
    bit [5:0] id;
  } snoop_t;

  localparam int JOB_LOAD = 0;
  localparam int JOB_STORE = 1;
  localparam int JOB_EVICT = 2;
  localparam int JOB_RANDOM = 3;

  typedef struct {
    int kind;
    longint addr;
    bit [7:0] be;
    bit [63:0] value;
    int count;
    int gap;
    int id;
  } job_t;

  job_t jobs[$];
  int jobs_posted;
  bit job_finished[int];
  bit [63:0] job_value[int];

  // Knobs
  int snoop_delay_max = 2;
  int evict_percent = 8;
  int store_percent = 40;
  bit protect_counters = 1;
  line_t pool[$];

  // Line state
  bit [1:0] state[line_t];
  line_data_t data[line_t];
  bit line_busy[line_t];

  // Write-back entries
  bit wb_busy[8];
  bit wb_requested[8];
  bit snoop_answered[64];
  bit ack_pending;
  bit wb_has_data[8];
  line_t wb_line[8];
  line_data_t wb_data[8];

  // Read in progress on txn 0
  bit read_granted;
  bit read_has_data;
  bit [1:0] read_state;
  bit [1:0] read_beats;
  line_data_t read_data;

  // Credits
  int credits_req;
  int credits_rsp;
  int credits_dat;
  int grant_left[3];
  longint grant_return[3][$];
  int given[3];
  int taken[3];

  request_t request_queue[$];
  response_t response_queue[$];
  beat_t beat_queue[$];
  snoop_t snoop_queue[$];
  longint snoop_ready_at;

  tb_rng rng;
  int agent_epoch;
  int loads_done;
  int stores_done;
  bit running;

  initial begin
    if (rng == null) rng = new(64'(SOURCE));
  end

  function automatic void set_seed(bit [63:0] seed);
    rng = new(seed ^ (64'(SOURCE) << 32));
  endfunction

  function automatic void clear_state();
    agent_epoch++;
    state.delete();
    data.delete();
    line_busy.delete();
    for (int i = 0; i < 8; i++) wb_busy[i] = 0;
    read_granted = 0;
    read_has_data = 0;
    read_beats = 0;
    ack_pending = 0;
    credits_req = 0;
    credits_rsp = 0;
    credits_dat = 0;
    for (int c = 0; c < 3; c++) begin
      grant_left[c] = c == 0 ? `RBH_SNP_CREDITS_DEF : c == 1 ? `RBH_RSP_CREDITS_DEF :
          `RBH_RFB_BEATS_DEF;
      grant_return[c].delete();
      given[c] = 0;
      taken[c] = 0;
    end
    request_queue.delete();
    response_queue.delete();
    beat_queue.delete();
    snoop_queue.delete();
    foreach (jobs[i]) job_finished[jobs[i].id] = 1;
    jobs.delete();
  endfunction

  function automatic bit [1:0] line_state(line_t line);
    if (state.exists(line)) return state[line];
    return `RBH_ST_I;
  endfunction

  // Find a queued snoop of a line
  function automatic bit snoop_waits(line_t line);
    foreach (snoop_queue[i]) if (snoop_queue[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  // Answer the oldest snoop from the current line state
  function automatic void answer_snoop();
    snoop_t s = snoop_queue.pop_front();
    bit [1:0] current = line_state(s.line);
    bit with_data = 0;
    line_data_t value;
    bit [1:0] final_state = `RBH_ST_I;

    if (current == `RBH_ST_M) begin
      with_data = 1;
      value = data[s.line];
    end else if (current == `RBH_ST_I) begin
      for (int i = 0; i < 8; i++) begin
        if (wb_busy[i] && wb_has_data[i] && wb_line[i] == s.line) begin
          with_data = 1;
          value = wb_data[i];
        end
      end
    end
    if (s.op == `RBH_SNP_SHARED && current != `RBH_ST_I) final_state = `RBH_ST_S;
    state[s.line] = final_state;

    response_queue.push_back('{op: `RBH_RSPO_SNP_RESP, id: s.id, state: final_state,
                               data: with_data});
    if (with_data) begin
      beat_queue.push_back('{src: `RBH_DATO_SRC_SNP, id: s.id, beat: 1'b0, data: value[255:0]});
      beat_queue.push_back('{src: `RBH_DATO_SRC_SNP, id: s.id, beat: 1'b1, data: value[511:256]});
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_state();
      req_valid <= 1'b0;
      rsp_valid <= 1'b0;
      dat_valid <= 1'b0;
      snp_crd <= 1'b0;
      rspi_crd <= 1'b0;
      dati_crd <= 1'b0;
    end else begin
      // Credits from the home
      if (req_crd) credits_req++;
      if (rsp_crd) credits_rsp++;
      if (dat_crd) credits_dat++;
      if (snp_crd) given[0]++;
      if (rspi_crd) given[1]++;
      if (dati_crd) given[2]++;

      // Incoming messages
      if (snp_valid) begin
        taken[0]++;
        if (taken[0] > given[0]) fail($sformatf("agent %0d: snoop without a credit", SOURCE));
        snoop_queue.push_back('{op: snp_op, line: snp_addr, id: snp_id});
        snoop_answered[snp_id] = 0;
        if (snoop_queue.size() == 1) snoop_ready_at = cycle + rng.range(0, snoop_delay_max);
      end
      if (rspi_valid) begin
        taken[1]++;
        if (taken[1] > given[1]) fail($sformatf("agent %0d: response without a credit", SOURCE));
        grant_return[1].push_back(cycle + rng.range(1, 3));
        if (rspi_op == `RBH_RSPI_UPG_GRANT) begin
          if (rspi_txn != 0 || read_granted)
            fail($sformatf("agent %0d: unexpected UpgradeGrant", SOURCE));
          read_granted = 1;
        end else begin
          automatic int entry = int'(rspi_txn) - 16;
          if (entry < 0 || entry > 7 || !wb_busy[entry])
            fail($sformatf("agent %0d: unexpected acknowledgment for ID %0d", SOURCE, rspi_txn));
          else begin
            wb_busy[entry] = 0;
            line_busy[wb_line[entry]] = 0;
          end
        end
      end
      if (dati_valid) begin
        taken[2]++;
        if (taken[2] > given[2]) fail($sformatf("agent %0d: data without a credit", SOURCE));
        grant_return[2].push_back(cycle + rng.range(1, 3));
        if (dati_txn != 0 || read_beats[dati_beat])
          fail($sformatf("agent %0d: unexpected data beat", SOURCE));
        read_beats[dati_beat] = 1;
        read_data[dati_beat*256+:256] = dati_data;
        read_state = dati_state;
        if (read_beats == 2'b11) read_has_data = 1;
      end

      // Snoop answers
      if (snoop_queue.size() > 0 && cycle >= snoop_ready_at) begin
        answer_snoop();
        grant_return[0].push_back(cycle + rng.range(1, 3));
        if (snoop_queue.size() > 0) snoop_ready_at = cycle + rng.range(0, snoop_delay_max);
      end

      // Outgoing channels
      if (credits_req > 0 && request_queue.size() > 0) begin
        automatic request_t r = request_queue.pop_front();
        credits_req--;
        if (r.txn[4]) wb_requested[r.txn[2:0]] = 1;
        req_valid <= 1'b1;
        req_op <= r.op;
        req_addr <= r.line;
        req_txn <= r.txn;
      end else req_valid <= 1'b0;
      if (credits_rsp > 0 && response_queue.size() > 0) begin
        automatic response_t r = response_queue.pop_front();
        credits_rsp--;
        if (r.op == `RBH_RSPO_SNP_RESP) snoop_answered[r.id] = 1;
        else ack_pending = 0;
        rsp_valid <= 1'b1;
        rsp_op <= r.op;
        rsp_id <= r.id;
        rsp_state <= r.state;
        rsp_data <= r.data;
      end else rsp_valid <= 1'b0;
      if (credits_dat > 0 && beat_queue.size() > 0 &&
          (beat_queue[0].src == `RBH_DATO_SRC_SNP ? snoop_answered[beat_queue[0].id] :
           wb_requested[beat_queue[0].id[2:0]])) begin
        automatic beat_t b = beat_queue.pop_front();
        credits_dat--;
        if (b.src == `RBH_DATO_SRC_SNP && b.beat) snoop_answered[b.id] = 0;
        dat_valid <= 1'b1;
        dat_src <= b.src;
        dat_id <= b.id;
        dat_beat <= b.beat;
        dat_data <= b.data;
      end else dat_valid <= 1'b0;

      // Credit grants back to the home
      begin
        automatic bit [2:0] pulse = '0;
        for (int c = 0; c < 3; c++) begin
          while (grant_return[c].size() > 0 && grant_return[c][0] <= cycle) begin
            void'(grant_return[c].pop_front());
            grant_left[c]++;
          end
          if (grant_left[c] > 0) begin
            grant_left[c]--;
            pulse[c] = 1;
          end
        end
        snp_crd <= pulse[0];
        rspi_crd <= pulse[1];
        dati_crd <= pulse[2];
      end
    end
  end

`define AGENT_STEP(ep) \
    begin @(posedge clk); if ((ep) != agent_epoch) return; end

  // Obtain a line in a state that allows the access
  task automatic acquire(line_t line, bit unique_needed, int ep);
    bit [1:0] current;
    bit [2:0] op;
    while (line_busy.exists(line) && line_busy[line]) `AGENT_STEP(ep)
    current = line_state(line);
    if (current != `RBH_ST_I && (!unique_needed || current >= `RBH_ST_E)) return;
    op = !unique_needed ? `RBH_REQ_READ_SHARED : current == `RBH_ST_S ? `RBH_REQ_UPGRADE :
        `RBH_REQ_READ_UNIQUE;
    while (ack_pending) `AGENT_STEP(ep)
    line_busy[line] = 1;
    read_granted = 0;
    read_has_data = 0;
    read_beats = 0;
    request_queue.push_back('{op: op, line: line, txn: 5'd0});
    while (!read_granted && !read_has_data) `AGENT_STEP(ep)
    if (read_has_data) begin
      data[line] = read_data;
      state[line] = read_state;
      if (unique_needed && read_state != `RBH_ST_E)
        fail($sformatf("agent %0d: unique request granted state %0d", SOURCE, read_state));
    end else begin
      if (line_state(line) != `RBH_ST_S)
        fail($sformatf("agent %0d: UpgradeGrant after the copy was lost", SOURCE));
      state[line] = `RBH_ST_E;
    end
    response_queue.push_back('{op: `RBH_RSPO_COMP_ACK, id: 6'd0, state: 2'd0, data: 1'b0});
    ack_pending = 1;
    line_busy[line] = 0;
  endtask

  // Give a line back, dirty data through a WriteBack
  task automatic evict(line_t line, int ep);
    bit [1:0] current = line_state(line);
    int entry = -1;
    if (current == `RBH_ST_I || (line_busy.exists(line) && line_busy[line])) return;
    if (current != `RBH_ST_M && rng.chance(30)) begin
      state[line] = `RBH_ST_I;
      return;
    end

    // Wait for the CompAck of the last read
    // A WriteBack or Evict must leave in a later cycle than the CompAck of a
    // read of its line, and the agent has only one read, so any pending
    // CompAck holds it back.
    while (ack_pending) `AGENT_STEP(ep)

    while (entry < 0) begin
      for (int i = 0; i < 8; i++) if (!wb_busy[i]) entry = i;
      if (entry < 0) `AGENT_STEP(ep)
    end
    current = line_state(line);
    if (current == `RBH_ST_I) return;
    wb_busy[entry] = 1;
    wb_requested[entry] = 0;
    wb_line[entry] = line;
    wb_has_data[entry] = current == `RBH_ST_M;
    wb_data[entry] = data[line];
    line_busy[line] = 1;
    state[line] = `RBH_ST_I;
    request_queue.push_back('{op: current == `RBH_ST_M ? `RBH_REQ_WB_RELEASE : `RBH_REQ_EVICT,
                              line: line, txn: 5'(16 + entry)});
    if (current == `RBH_ST_M) begin
      beat_queue.push_back('{src: `RBH_DATO_SRC_WB, id: 6'(16 + entry), beat: 1'b0,
                             data: data[line][255:0]});
      beat_queue.push_back('{src: `RBH_DATO_SRC_WB, id: 6'(16 + entry), beat: 1'b1,
                             data: data[line][511:256]});
    end
  endtask

  // One access or eviction, the only path that requests lines
  task automatic perform(int kind, longint addr, bit [7:0] be, inout bit [63:0] value, input int ep);
    line_t line = line_t'(addr >> 6);
    int dw = int'(addr[5:3]);
    tb_write write;
    if (kind == JOB_EVICT) begin
      evict(line, ep);
      return;
    end
    // Wait for the accepted snoops of the line
    // A snoop is answered after a delay but as of its acceptance, so a store
    // made in between must not reach its data.
    do begin
      while (snoop_waits(line)) `AGENT_STEP(ep)
      acquire(line, kind == JOB_STORE, ep);
      if (ep != agent_epoch) return;
    end while (snoop_waits(line));
    if (kind == JOB_STORE) begin
      for (int i = 0; i < 8; i++) if (be[i]) data[line][dw*64+i*8+:8] = value[i*8+:8];
      state[line] = `RBH_ST_M;
      write = scoreboard.add_write(addr, be, value, cycle, cycle, SOURCE);
      stores_done++;
    end else begin
      value = 0;
      for (int i = 0; i < 8; i++) if (be[i]) value[i*8+:8] = data[line][dw*64+i*8+:8];
      void'(scoreboard.check_load(addr, be, value, SOURCE, cycle, cycle, $sformatf("agent %0d",
                                                                                     SOURCE)));
      loads_done++;
    end
  endtask

  // Jobs posted by the tests, run one at a time
  function automatic int post(int kind, longint addr, bit [7:0] be, bit [63:0] value, int count,
                              int gap);
    jobs.push_back('{kind: kind, addr: addr, be: be, value: value, count: count, gap: gap,
                     id: jobs_posted});
    return jobs_posted++;
  endfunction

  initial begin
    forever begin
      job_t job;
      int ep;
      @(posedge clk);
      if (jobs.size() == 0 || !rst_n) continue;
      job = jobs.pop_front();
      ep = agent_epoch;
      running = 1;
      for (int n = 0; n < job.count && ep == agent_epoch; n++) begin
        automatic int kind = job.kind;
        automatic longint addr = job.addr;
        automatic bit [7:0] be = job.be;
        automatic bit [63:0] value = job.value;
        if (kind == JOB_RANDOM) begin
          automatic line_t line = pool[rng.range(0, pool.size() - 1)];
          automatic int dw = rng.range(0, 7);
          be = 8'(rng.next());
          if (be == 0) be = 8'h01;
          value = {rng.next(), rng.next()};
          kind = rng.chance(evict_percent) ? JOB_EVICT : rng.chance(store_percent) ? JOB_STORE :
              JOB_LOAD;
          if (kind == JOB_STORE && protect_counters && dw == 0) dw = rng.range(1, 7);
          addr = 64'({line, 6'(dw * 8)});
        end
        perform(kind, addr, be, value, ep);
        job_value[job.id] = value;
        if (job.kind == JOB_RANDOM) repeat (rng.range(0, job.gap)) @(posedge clk);
      end
      job_finished[job.id] = 1;
      running = 0;
    end
  end

  function automatic bit idle();
    if (request_queue.size() || response_queue.size() || beat_queue.size() || snoop_queue.size())
      return 0;
    foreach (wb_busy[i]) if (wb_busy[i]) return 0;
    return !running && jobs.size() == 0;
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
