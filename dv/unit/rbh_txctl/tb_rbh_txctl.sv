// Transaction sequencer unit testbench
`include "rbh_defs.vh"

module tb_rbh_txctl;

  localparam int LINE_W = `RBH_LINE_W;
  localparam int CODE_W = `RBH_CODE_W;
  localparam int CAUSE_W = `RBH_CAUSE_W;
  localparam int MAX_DEPTH = `RBH_MAX_DEPTH;

  localparam logic [1:0] TBEGIN = `RBH_CMD_TBEGIN;
  localparam logic [1:0] TCOMMIT = `RBH_CMD_TCOMMIT;
  localparam logic [1:0] TABORT = `RBH_CMD_TABORT;
  localparam logic [1:0] TACK = `RBH_CMD_TACK;

  localparam logic [2:0] CONFLICT = `RBH_CAUSE_CONFLICT;
  localparam logic [2:0] CAPACITY = `RBH_CAUSE_CAPACITY;
  localparam logic [2:0] UNCACHE = `RBH_CAUSE_UNCACHE;
  localparam logic [2:0] INTERRUPT = `RBH_CAUSE_INTERRUPT;
  localparam logic [2:0] NESTING = `RBH_CAUSE_NESTING;
  localparam logic [2:0] EXPLICIT = `RBH_CAUSE_EXPLICIT;

  // Detection sources, in the order of the det vector below
  localparam int SRC_SNP = 0;
  localparam int SRC_LDX = 1;
  localparam int SRC_STX = 2;
  localparam int SRC_CAP = 3;
  localparam int SRC_LDUC = 4;
  localparam int SRC_STUC = 5;
  localparam int NUM_SRC = 6;

  logic clk;
  logic rst_n;

  logic s_cmd_valid;
  logic [1:0] s_cmd_op;
  logic [CODE_W-1:0] s_cmd_code;
  logic irq;
  logic tm_en;
  logic [NUM_SRC-1:0] det;
  logic [LINE_W-1:0] det_line[NUM_SRC];
  logic st_tx_busy;
  logic st_late_only;
  logic st_late_now;
  logic mshr_tx_busy;

  wire s_cmd_ready;
  wire tx_active;
  wire tx_aborted;
  wire commit_pending;
  wire commit_point;
  wire abort_point;
  wire port_hold;
  wire m_evt_commit;
  wire m_evt_abort;
  wire [CAUSE_W-1:0] m_evt_cause;
  wire [CODE_W-1:0] m_evt_code;
  wire [LINE_W-1:0] m_evt_line;

  rbh_txctl dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_cmd_valid   (s_cmd_valid),
      .s_cmd_ready   (s_cmd_ready),
      .s_cmd_op      (s_cmd_op),
      .s_cmd_code    (s_cmd_code),
      .irq           (irq),
      .tm_en         (tm_en),
      .snp_conf_det  (det[SRC_SNP]),
      .snp_conf_line (det_line[SRC_SNP]),
      .ld_xhart_det  (det[SRC_LDX]),
      .ld_xhart_line (det_line[SRC_LDX]),
      .st_xhart_det  (det[SRC_STX]),
      .st_xhart_line (det_line[SRC_STX]),
      .cap_det       (det[SRC_CAP]),
      .cap_line      (det_line[SRC_CAP]),
      .ld_uc_det     (det[SRC_LDUC]),
      .ld_uc_line    (det_line[SRC_LDUC]),
      .st_uc_det     (det[SRC_STUC]),
      .st_uc_line    (det_line[SRC_STUC]),
      .st_tx_busy    (st_tx_busy),
      .st_late_only  (st_late_only),
      .st_late_now   (st_late_now),
      .mshr_tx_busy  (mshr_tx_busy),
      .tx_active     (tx_active),
      .tx_aborted    (tx_aborted),
      .commit_pending(commit_pending),
      .commit_point  (commit_point),
      .commit_early  (),
      .abort_point   (abort_point),
      .port_hold     (port_hold),
      .m_evt_commit  (m_evt_commit),
      .m_evt_abort   (m_evt_abort),
      .m_evt_cause   (m_evt_cause),
      .m_evt_code    (m_evt_code),
      .m_evt_line    (m_evt_line)
  );

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
  end

  always #5 clk = ~clk;

  // Bookkeeping
  int errors = 0;
  int passed = 0;
  int failed = 0;
  int test_errors_start = 0;
  string test_name = "";
  longint cycle;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors < 40) $display("  ERROR [%s] cycle %0d: %s", test_name, cycle, message);
    end
  endtask

  task automatic begin_test(input string name);
    test_name = name;
    test_errors_start = errors;
    $display("[%0d] running %s", cycle, name);
  endtask

  task automatic end_test();
    if (errors == test_errors_start) begin
      passed++;
      $display("[%0d]   %s passed", cycle, test_name);
    end else begin
      failed++;
      $display("[%0d]   %s FAILED (%0d errors)", cycle, test_name, errors - test_errors_start);
    end
  endtask

  // Deterministic generator so that every seed gives the same run on every simulator
  int unsigned rng_state = 32'h1;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(input int percent);
    return (rnd() % 100) < percent;
  endfunction

  function automatic bit chance_pm(input int per_mille);
    return (rnd() % 1000) < per_mille;
  endfunction

  function automatic logic [LINE_W-1:0] rnd_line();
    return LINE_W'({rnd(), rnd()});
  endfunction

  // Reference model, written from the transaction rules of the interface
  typedef enum int {
    M_IDLE,
    M_ACTIVE,
    M_ABORTED
  } mstate_e;

  mstate_e m_state;
  int m_depth;
  bit m_pending;
  bit m_hold;
  bit m_abort_pt;
  bit m_commit_pt;
  bit m_evt_abort_q;
  bit m_evt_commit_q;
  bit m_late;
  bit [CAUSE_W-1:0] m_pt_cause;
  bit [CODE_W-1:0] m_pt_code;
  bit [LINE_W-1:0] m_pt_line;
  bit [CAUSE_W-1:0] m_ev_cause;
  bit [CODE_W-1:0] m_ev_code;
  bit [LINE_W-1:0] m_ev_line;

  // Coverage of the model, read by the random test
  int cov_cause[8];
  int cov_commits;
  int cov_max_depth;
  int cov_disabled;
  int cov_aborted_cmds;

  task automatic model_reset();
    m_state = M_IDLE;
    m_depth = 0;
    m_pending = 0;
    m_hold = 0;
    m_abort_pt = 0;
    m_commit_pt = 0;
    m_evt_abort_q = 0;
    m_evt_commit_q = 0;
    m_late = 0;
  endtask

  function automatic bit model_ready();
    return (m_state == M_ABORTED) || !m_hold;
  endfunction

  // Commit in the perform cycle of a store that waited beside TCOMMIT
  // The commit point is taken in the same cycle as st_late_now, and only when
  // no abort request arrives in that cycle.
  function automatic bit model_late_commit();
    bit fire;
    fire = s_cmd_valid && model_ready();
    if (!m_late || !st_late_now || m_commit_pt || m_abort_pt || m_state != M_ACTIVE) return 0;
    if (irq || det != 0) return 0;
    if (fire && (s_cmd_op == TABORT || (s_cmd_op == TBEGIN && m_depth == MAX_DEPTH))) return 0;
    return 1;
  endfunction

  // Keep the lowest cause, the later call winning a tie
  logic [CAUSE_W-1:0] best_cause;
  bit   [ CODE_W-1:0] best_code;
  bit   [ LINE_W-1:0] best_line;

  task automatic consider(input logic [CAUSE_W-1:0] cause, input bit [CODE_W-1:0] code,
                          input bit [LINE_W-1:0] line);
    if (best_cause == 0 || cause <= best_cause) begin
      best_cause = cause;
      best_code  = code;
      best_line  = line;
    end
  endtask

  task automatic model_compare();
    check(s_cmd_ready === model_ready(), $sformatf(
          "s_cmd_ready %b, model %b", s_cmd_ready, model_ready()));
    check(tx_active === (m_state == M_ACTIVE), $sformatf(
          "tx_active %b, model state %s", tx_active, m_state.name()));
    check(tx_aborted === (m_state == M_ABORTED), $sformatf(
          "tx_aborted %b, model state %s", tx_aborted, m_state.name()));
    check(commit_pending === m_pending, $sformatf(
          "commit_pending %b, model %b", commit_pending, m_pending));
    check(port_hold === m_hold, $sformatf("port_hold %b, model %b", port_hold, m_hold));
    check(abort_point === m_abort_pt, $sformatf("abort_point %b, model %b", abort_point, m_abort_pt
          ));
    check(commit_point === (m_commit_pt || model_late_commit()), $sformatf(
          "commit_point %b, model %b", commit_point, m_commit_pt || model_late_commit()));
    check(m_evt_abort === m_evt_abort_q, $sformatf(
          "m_evt_abort %b, model %b", m_evt_abort, m_evt_abort_q));
    check(m_evt_commit === m_evt_commit_q, $sformatf(
          "m_evt_commit %b, model %b", m_evt_commit, m_evt_commit_q));
    check(dut.depth_reg === 4'(m_depth), $sformatf("depth %0d, model %0d", dut.depth_reg, m_depth));
    if (m_evt_abort_q) begin
      check(m_evt_cause === m_ev_cause, $sformatf("cause %0d, model %0d", m_evt_cause, m_ev_cause));
      check(m_evt_code === m_ev_code, $sformatf("code %h, model %h", m_evt_code, m_ev_code));
      check(m_evt_line === m_ev_line, $sformatf("line %h, model %h", m_evt_line, m_ev_line));
    end
  endtask

  task automatic model_advance();
    bit fire;
    bit in_tx;
    bit any_det;
    bit outer;
    bit commit_next;
    bit late;
    mstate_e next_state;
    int next_depth;
    bit next_pending;
    bit next_hold;

    fire = s_cmd_valid && model_ready();
    late = model_late_commit();
    in_tx = (m_state == M_ACTIVE) && !m_abort_pt && !m_commit_pt && !late;
    any_det = |det;

    // Abort requests of this cycle
    best_cause = 0;
    best_code = '0;
    best_line = '0;
    if (in_tx) begin
      if (fire && s_cmd_op == TABORT) consider(EXPLICIT, s_cmd_code, '0);
      if (fire && s_cmd_op == TBEGIN && m_depth == MAX_DEPTH) consider(NESTING, '0, '0);
      if (irq) consider(INTERRUPT, '0, '0);
      if (det[SRC_STUC]) consider(UNCACHE, '0, det_line[SRC_STUC]);
      if (det[SRC_LDUC]) consider(UNCACHE, '0, det_line[SRC_LDUC]);
      if (det[SRC_CAP]) consider(CAPACITY, '0, det_line[SRC_CAP]);
      if (det[SRC_STX]) consider(CONFLICT, '0, det_line[SRC_STX]);
      if (det[SRC_LDX]) consider(CONFLICT, '0, det_line[SRC_LDX]);
      if (det[SRC_SNP]) consider(CONFLICT, '0, det_line[SRC_SNP]);
    end
    if (m_state == M_IDLE && fire && s_cmd_op == TBEGIN && !tm_en) begin
      consider(EXPLICIT, '0, '0);
      cov_disabled++;
    end

    // Commit decision for the next cycle
    outer = in_tx && fire && s_cmd_op == TCOMMIT && m_depth == 1;
    commit_next = ((m_pending && !m_commit_pt && !m_abort_pt) || outer) && !st_tx_busy &&
        !mshr_tx_busy && !any_det && !irq && best_cause == 0 && !late;

    // State after this cycle
    next_state = m_state;
    next_depth = m_depth;
    next_pending = m_pending;
    next_hold = m_hold;
    if (m_abort_pt) begin
      next_state   = M_ABORTED;
      next_depth   = 0;
      next_pending = 0;
      if (fire && s_cmd_op == TCOMMIT) next_hold = 1;
    end else if (m_commit_pt || late) begin
      next_state = M_IDLE;
      next_depth = 0;
      next_pending = 0;
      next_hold = 0;
    end else begin
      case (m_state)
        M_IDLE: begin
          if (fire && s_cmd_op == TBEGIN) begin
            if (tm_en) begin
              next_state = M_ACTIVE;
              next_depth = 1;
            end else begin
              next_state = M_ABORTED;
            end
          end
        end
        M_ACTIVE: begin
          if (fire && s_cmd_op == TBEGIN && m_depth < MAX_DEPTH) next_depth = m_depth + 1;
          if (fire && s_cmd_op == TCOMMIT) begin
            if (m_depth > 1) begin
              next_depth = m_depth - 1;
            end else begin
              next_pending = 1;
              next_hold = 1;
            end
          end
        end
        default: begin
          if (fire) cov_aborted_cmds++;
          if (fire && s_cmd_op == TCOMMIT) next_hold = 1;
          if (fire && s_cmd_op == TACK) begin
            next_state = M_IDLE;
            next_hold  = 0;
          end
        end
      endcase
    end

    // Events follow their points by one cycle
    m_evt_abort_q  = m_abort_pt;
    m_evt_commit_q = m_commit_pt || late;
    if (m_abort_pt) begin
      m_ev_cause = m_pt_cause;
      m_ev_code  = m_pt_code;
      m_ev_line  = m_pt_line;
      cov_cause[m_pt_cause]++;
    end
    if (m_commit_pt || late) cov_commits++;
    if (next_depth > cov_max_depth) cov_max_depth = next_depth;

    m_late = m_pending && !m_commit_pt && !m_abort_pt && !late && st_late_only && !mshr_tx_busy;
    m_abort_pt = best_cause != 0;
    m_pt_cause = best_cause;
    m_pt_code = best_code;
    m_pt_line = best_line;
    m_commit_pt = commit_next;
    m_state = next_state;
    m_depth = next_depth;
    m_pending = next_pending;
    m_hold = next_hold;
  endtask

  // Compare and advance once per cycle, mid-cycle when everything is settled
  always @(negedge clk) begin
    if (!rst_n) begin
      check(s_cmd_ready === 1'b0, "s_cmd_ready high in reset");
      check(m_evt_abort === 1'b0 && m_evt_commit === 1'b0, "event asserted in reset");
      model_reset();
    end else begin
      model_compare();
      model_advance();
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Stimulus helpers
  task automatic tick(input int count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic quiet_inputs();
    s_cmd_valid = 0;
    s_cmd_op = TBEGIN;
    s_cmd_code = '0;
    irq = 0;
    det = '0;
    for (int i = 0; i < NUM_SRC; i++) det_line[i] = '0;
    st_tx_busy   = 0;
    st_late_only = 0;
    st_late_now  = 0;
    mshr_tx_busy = 0;
  endtask

  task automatic do_reset();
    quiet_inputs();
    tm_en = 1;
    rst_n = 0;
    tick(2);
    rst_n = 1;
  endtask

  // Present one command for one cycle and report whether it was accepted
  task automatic present(input logic [1:0] op, input logic [CODE_W-1:0] code, output bit taken);
    s_cmd_valid = 1;
    s_cmd_op = op;
    s_cmd_code = code;
    #1;
    taken = s_cmd_ready;
    tick();
    s_cmd_valid = 0;
  endtask

  // Send a command that must be accepted in this cycle
  task automatic send(input logic [1:0] op, input logic [CODE_W-1:0] code = '0);
    bit taken;
    present(op, code, taken);
    check(taken, $sformatf("command %0d not accepted", op));
  endtask

  task automatic open_depth(input int depth);
    for (int i = 0; i < depth; i++) send(TBEGIN);
    check(tx_active && dut.depth_reg == 4'(depth), $sformatf("depth %0d not reached", depth));
  endtask

  // Expect an abort point now and its event in the next cycle
  task automatic expect_abort(input logic [2:0] cause, input logic [CODE_W-1:0] code,
                              input logic [LINE_W-1:0] line);
    check(abort_point, "abort point missing");
    check(!commit_point, "commit point with abort point");
    tick();
    check(m_evt_abort, "abort event missing");
    check(m_evt_cause == cause, $sformatf("cause %0d, expected %0d", m_evt_cause, cause));
    check(m_evt_code == code, $sformatf("code %h, expected %h", m_evt_code, code));
    check(m_evt_line == line, $sformatf("line %h, expected %h", m_evt_line, line));
    check(tx_aborted && !tx_active, "not aborted after abort point");
    tick();
  endtask

  // Watch a few cycles for any point or event
  task automatic expect_nothing(input int count, input string where);
    for (int i = 0; i < count; i++) begin
      check(!abort_point && !commit_point && !m_evt_abort && !m_evt_commit, $sformatf(
            "unexpected point or event %s", where));
      tick();
    end
  endtask

  task automatic set_source(input int source, input logic [LINE_W-1:0] line);
    for (int i = 0; i < NUM_SRC; i++) begin
      if (i == source) begin
        det[i] = 1;
        det_line[i] = line;
      end
    end
  endtask

  function automatic logic [2:0] source_cause(input int source);
    case (source)
      SRC_SNP, SRC_LDX, SRC_STX: return CONFLICT;
      SRC_CAP: return CAPACITY;
      default: return UNCACHE;
    endcase
  endfunction

  // Directed tests
  task automatic test_reset();
    bit taken;
    begin_test("reset and first cycle");

    // Hold reset with a command waiting
    quiet_inputs();
    tm_en = 1;
    rst_n = 0;
    s_cmd_valid = 1;
    s_cmd_op = TBEGIN;
    #1;
    for (int i = 0; i < 3; i++) begin
      check(!s_cmd_ready, "ready high in reset");
      tick();
    end

    // Accept in the first cycle after reset
    rst_n = 1;
    #1;
    check(s_cmd_ready, "ready low in first cycle after reset");
    tick();
    s_cmd_valid = 0;
    check(tx_active && dut.depth_reg == 1, "TBEGIN in first cycle not taken");

    // Reset with a commit pending
    send(TBEGIN);
    send(TCOMMIT);
    mshr_tx_busy = 1;
    send(TCOMMIT);
    tick(2);
    check(commit_pending && port_hold && !s_cmd_ready, "commit not pending");
    rst_n = 0;
    tick();
    check(!s_cmd_ready, "ready high in reset");
    mshr_tx_busy = 0;
    rst_n = 1;
    check(!tx_active && !tx_aborted && !port_hold && !commit_pending, "state left by reset");
    present(TBEGIN, '0, taken);
    check(taken && tx_active, "TBEGIN after reset not taken");

    // Reset in the abort point drops the event
    send(TABORT, 8'h5a);
    check(abort_point, "no abort point");
    rst_n = 0;
    tick();
    rst_n = 1;
    expect_nothing(4, "after reset in abort point");
    check(!tx_aborted && !tx_active, "not idle after reset");
    end_test();
  endtask

  task automatic test_idle_commands();
    begin_test("commands in idle");
    do_reset();
    send(TCOMMIT);
    expect_nothing(3, "after TCOMMIT in idle");
    check(!tx_active && !tx_aborted && !port_hold, "TCOMMIT in idle changed state");
    send(TABORT, 8'h33);
    expect_nothing(3, "after TABORT in idle");
    check(!tx_active && !tx_aborted, "TABORT in idle changed state");
    send(TACK);
    expect_nothing(3, "after TACK in idle");
    check(!tx_active && !tx_aborted, "TACK in idle changed state");
    send(TBEGIN);
    check(tx_active && dut.depth_reg == 1 && !commit_pending, "TBEGIN in idle");
    end_test();
  endtask

  task automatic test_active_commands();
    int depths[5] = '{1, 2, 7, 14, 15};
    begin_test("commands in active");
    foreach (depths[i]) begin
      // TBEGIN
      do_reset();
      open_depth(depths[i]);
      send(TBEGIN);
      if (depths[i] < MAX_DEPTH) begin
        check(tx_active && dut.depth_reg == 4'(depths[i] + 1), "TBEGIN did not nest");
        check(!abort_point, "TBEGIN aborted below the limit");
      end else begin
        expect_abort(NESTING, '0, '0);
      end

      // TCOMMIT
      do_reset();
      open_depth(depths[i]);
      send(TCOMMIT);
      if (depths[i] > 1) begin
        check(tx_active && dut.depth_reg == 4'(depths[i] - 1) && !commit_pending, "inner TCOMMIT");
        check(!port_hold && s_cmd_ready, "inner TCOMMIT held the port");
        expect_nothing(3, "after inner TCOMMIT");
      end else begin
        check(commit_pending && port_hold && !s_cmd_ready, "outermost TCOMMIT not pending");
        check(commit_point, "no commit point one cycle after TCOMMIT");
        tick();
        check(m_evt_commit && !tx_active && !port_hold && s_cmd_ready, "commit event");
      end

      // TABORT
      do_reset();
      open_depth(depths[i]);
      send(TABORT, 8'(depths[i] * 17));
      expect_abort(EXPLICIT, 8'(depths[i] * 17), '0);

      // TACK
      do_reset();
      open_depth(depths[i]);
      send(TACK);
      check(tx_active && dut.depth_reg == 4'(depths[i]), "TACK in active changed state");
      expect_nothing(3, "after TACK in active");
    end
    end_test();
  endtask

  task automatic test_aborted_commands();
    logic [1:0] ops[3] = '{TBEGIN, TCOMMIT, TABORT};
    begin_test("commands in aborted");
    foreach (ops[i]) begin
      do_reset();
      open_depth(2);
      send(TABORT, 8'h11);
      expect_abort(EXPLICIT, 8'h11, '0);
      send(ops[i], 8'h22);
      check(tx_aborted && s_cmd_ready, "aborted hart left aborted state");
      check(port_hold == (ops[i] == TCOMMIT), "port hold after command in aborted");
      expect_nothing(4, "after command in aborted");
      check(tx_aborted, "aborted hart left aborted state");
      send(TACK);
      check(!tx_aborted && !tx_active && !port_hold, "TACK did not return to idle");
      send(TBEGIN);
      check(tx_active && dut.depth_reg == 1, "TBEGIN after TACK");
    end
    end_test();
  endtask

  task automatic test_pending_commands();
    logic [1:0] ops[4] = '{TBEGIN, TCOMMIT, TABORT, TACK};
    bit taken;
    begin_test("commands while commit pending");
    foreach (ops[i]) begin
      do_reset();
      open_depth(1);
      mshr_tx_busy = 1;
      send(TCOMMIT);
      for (int k = 0; k < 4; k++) begin
        present(ops[i], 8'h44, taken);
        check(!taken, "command accepted while commit pending");
        check(tx_active && commit_pending && dut.depth_reg == 1, "state changed while pending");
        check(!abort_point && !commit_point, "point while busy");
      end
      mshr_tx_busy = 0;
      tick();
      check(commit_point, "commit point after busy dropped");
      tick();
      check(m_evt_commit && !tx_active, "commit event");
    end
    end_test();
  endtask

  task automatic test_each_cause();
    logic [LINE_W-1:0] line;
    begin_test("every abort cause");
    for (int s = 0; s < NUM_SRC; s++) begin
      do_reset();
      open_depth(3);
      line = rnd_line();
      set_source(s, line);
      tick();
      det = '0;
      expect_abort(source_cause(s), '0, line);
    end

    // Interrupt, sampled high for one cycle
    do_reset();
    open_depth(1);
    irq = 1;
    tick();
    irq = 0;
    expect_abort(INTERRUPT, '0, '0);

    // Interrupt held high until the acknowledgment
    do_reset();
    open_depth(2);
    irq = 1;
    tick();
    expect_abort(INTERRUPT, '0, '0);
    expect_nothing(3, "with irq held while aborted");
    send(TACK);
    expect_nothing(3, "with irq held while idle");
    irq = 0;

    // Nesting and explicit
    do_reset();
    open_depth(MAX_DEPTH);
    send(TBEGIN);
    expect_abort(NESTING, '0, '0);
    do_reset();
    open_depth(1);
    send(TABORT, 8'hff);
    expect_abort(EXPLICIT, 8'hff, '0);
    end_test();
  endtask

  // Every combination of detections, irq and one abort command
  task automatic test_priority();
    logic [LINE_W-1:0] lines[NUM_SRC];
    logic [2:0] cause;
    logic [LINE_W-1:0] line;
    logic [CODE_W-1:0] code;
    begin_test("cause priority");
    for (int command = 0; command < 3; command++) begin
      for (int mask = 0; mask < (1 << (NUM_SRC + 1)); mask++) begin
        if (mask == 0 && command == 0) continue;
        do_reset();
        open_depth(command == 2 ? MAX_DEPTH : 4);
        for (int s = 0; s < NUM_SRC; s++) begin
          lines[s] = rnd_line();
          if (mask[s]) set_source(s, lines[s]);
        end
        irq  = mask[NUM_SRC];

        // Expected winner by the fixed order of the causes
        code = '0;
        line = '0;
        if (mask[SRC_SNP] || mask[SRC_LDX] || mask[SRC_STX]) begin
          cause = CONFLICT;
          line  = mask[SRC_SNP] ? lines[SRC_SNP] : mask[SRC_LDX] ? lines[SRC_LDX] : lines[SRC_STX];
        end else if (mask[SRC_CAP]) begin
          cause = CAPACITY;
          line  = lines[SRC_CAP];
        end else if (mask[SRC_LDUC] || mask[SRC_STUC]) begin
          cause = UNCACHE;
          line  = mask[SRC_LDUC] ? lines[SRC_LDUC] : lines[SRC_STUC];
        end else if (mask[NUM_SRC]) begin
          cause = INTERRUPT;
        end else if (command == 2) begin
          cause = NESTING;
        end else begin
          cause = EXPLICIT;
          code  = 8'h9c;
        end

        if (command == 1) send(TABORT, 8'h9c);
        else if (command == 2) send(TBEGIN);
        else tick();
        det = '0;
        irq = 0;
        expect_abort(cause, code, line);
        expect_nothing(2, "after priority abort");
      end
    end
    end_test();
  endtask

  task automatic test_ignored_detections();
    begin_test("detections outside a transaction");

    // Idle hart
    do_reset();
    det = '1;
    irq = 1;
    expect_nothing(5, "for an idle hart");
    check(!tx_active && !tx_aborted, "idle hart changed state");
    quiet_inputs();

    // Aborted hart
    open_depth(1);
    send(TABORT, 8'h01);
    expect_abort(EXPLICIT, 8'h01, '0);
    det = '1;
    irq = 1;
    expect_nothing(6, "for an aborted hart");
    check(tx_aborted, "aborted hart changed state");
    quiet_inputs();

    // Detections in the abort point itself
    do_reset();
    open_depth(2);
    set_source(SRC_CAP, 38'h1234);
    tick();
    set_source(SRC_SNP, 38'h777);
    irq = 1;
    check(abort_point, "no abort point");
    tick();
    quiet_inputs();
    check(m_evt_abort && m_evt_cause == CAPACITY && m_evt_line == 38'h1234,
          "first abort lost its cause");
    check(!abort_point, "second abort point");
    tick();
    expect_nothing(4, "after a single abort");
    end_test();
  endtask

  // Raise each abort source once in every cycle from TCOMMIT to the cycle
  // after the commit point
  task automatic test_abort_vs_commit();
    int sources[5] = '{SRC_SNP, SRC_STX, SRC_CAP, SRC_STUC, -1};
    begin_test("abort against commit");
    foreach (sources[i]) begin
      for (int busy = 0; busy < 3; busy++) begin
        // Without any abort the commit point is at TCOMMIT + 1 + busy
        for (int at = 0; at <= busy + 2; at++) begin
          bit expect_commit;
          expect_commit = at > busy;
          do_reset();
          open_depth(1);
          for (int c = 0; c <= busy + 3; c++) begin
            s_cmd_valid = (c == 0);
            s_cmd_op = TCOMMIT;
            mshr_tx_busy = c < busy;
            if (c == at) begin
              if (sources[i] < 0) irq = 1;
              else set_source(sources[i], 38'h2a2a);
            end
            if (c == busy + 1) begin
              check(commit_point == expect_commit, $sformatf(
                    "commit point %b with source %0d at %0d busy %0d",
                    commit_point,
                    sources[i],
                    at,
                    busy
                    ));
            end
            tick();
            quiet_inputs();
          end
          tick(2);
          check(tx_aborted == !expect_commit, "final state after abort against commit");
          check(!tx_active, "still active after commit or abort");
        end
      end
    end
    end_test();
  endtask

  task automatic test_nesting();
    begin_test("nesting overflow");
    do_reset();
    open_depth(MAX_DEPTH);
    expect_nothing(2, "at full depth");
    for (int d = MAX_DEPTH; d > 1; d--) begin
      send(TCOMMIT);
      check(dut.depth_reg == 4'(d - 1) && !commit_pending, "unnesting");
    end
    send(TCOMMIT);
    check(commit_point, "outermost commit after full depth");
    tick();
    check(m_evt_commit, "commit event after full depth");

    do_reset();
    open_depth(MAX_DEPTH);
    send(TBEGIN);
    expect_abort(NESTING, '0, '0);
    tick();
    send(TACK);
    check(!tx_aborted, "TACK after nesting abort");
    end_test();
  endtask

  task automatic test_tm_disabled();
    begin_test("TM_EN clear");
    do_reset();
    tm_en = 0;
    send(TBEGIN);
    check(!tx_active, "active with TM_EN clear");
    check(tx_aborted, "not aborted straight away");
    expect_abort(EXPLICIT, '0, '0);
    check(!tx_active, "active with TM_EN clear");
    send(TBEGIN);
    send(TCOMMIT);
    check(tx_aborted && !commit_point, "commands while aborted by TM_EN");
    send(TACK);
    check(!tx_aborted && !tx_active && !port_hold, "TACK after TM_EN abort");

    // Clearing TM_EN inside a transaction does not affect nesting
    tm_en = 1;
    open_depth(2);
    tm_en = 0;
    send(TBEGIN);
    check(tx_active && dut.depth_reg == 3 && !abort_point, "nested TBEGIN with TM_EN clear");
    send(TCOMMIT);
    send(TCOMMIT);
    send(TCOMMIT);
    check(commit_point, "commit with TM_EN clear");
    tm_en = 1;
    tick(2);
    end_test();
  endtask

  task automatic test_port_hold();
    int hold_cycles;
    begin_test("port hold");

    // Outermost TCOMMIT holds the ports until the commit event
    do_reset();
    open_depth(2);
    send(TCOMMIT);
    check(!port_hold, "hold after inner TCOMMIT");
    mshr_tx_busy = 1;
    s_cmd_valid = 1;
    s_cmd_op = TCOMMIT;
    check(!port_hold, "hold in TCOMMIT acceptance cycle");
    tick();
    s_cmd_valid = 0;
    hold_cycles = 0;
    repeat (3) begin
      check(port_hold && !s_cmd_ready, "hold while commit pending");
      hold_cycles++;
      tick();
    end
    mshr_tx_busy = 0;
    tick();
    check(commit_point && port_hold && !s_cmd_ready, "hold in commit point");
    tick();
    check(m_evt_commit && !port_hold && s_cmd_ready, "hold released in commit event cycle");

    // Abort while pending keeps the hold until TACK
    do_reset();
    open_depth(1);
    mshr_tx_busy = 1;
    send(TCOMMIT);
    set_source(SRC_SNP, 38'h5);
    tick();
    quiet_inputs();
    expect_abort(CONFLICT, '0, 38'h5);
    for (int i = 0; i < 4; i++) begin
      check(port_hold && s_cmd_ready && tx_aborted, "hold while aborted after commit");
      tick();
    end
    send(TACK);
    check(!port_hold && !tx_aborted, "hold released by TACK");

    // TCOMMIT in aborted state
    do_reset();
    open_depth(1);
    send(TABORT, 8'h3);
    expect_abort(EXPLICIT, 8'h3, '0);
    send(TCOMMIT);
    check(port_hold && s_cmd_ready, "TCOMMIT in aborted state sets hold only");
    send(TBEGIN);
    send(TABORT);
    check(port_hold && tx_aborted, "hold lost while aborted");
    send(TACK);
    check(!port_hold && !tx_aborted, "hold released by TACK");

    // TCOMMIT accepted in the abort point itself
    do_reset();
    open_depth(1);
    set_source(SRC_CAP, 38'h99);
    tick();
    det = '0;
    check(abort_point && s_cmd_ready, "abort point");
    send(TCOMMIT);
    check(port_hold && tx_aborted && m_evt_abort && !commit_point, "TCOMMIT in abort point");
    tick();
    send(TACK);
    check(!port_hold, "hold released by TACK");
    end_test();
  endtask

  // Stale commands and accesses reach an aborted hart in every cycle until TACK
  task automatic test_dr8();
    logic [1:0] stale[3] = '{TBEGIN, TCOMMIT, TABORT};
    begin_test("aborted until TACK under stale traffic");
    for (int round = 0; round < 4; round++) begin
      do_reset();
      open_depth(2);
      set_source(SRC_SNP, 38'h3_0000 + LINE_W'(round));
      tick();
      quiet_inputs();

      // Stale inner TBEGIN in the abort point
      check(abort_point, "abort point");
      send(TBEGIN);
      check(m_evt_abort && tx_aborted, "abort event");
      for (int i = 0; i < 12 + round * 5; i++) begin
        s_cmd_valid = 1;
        s_cmd_op = stale[rnd()%3];
        s_cmd_code = 8'(rnd());
        det = NUM_SRC'(rnd());
        irq = chance(50);
        st_tx_busy = chance(50);
        mshr_tx_busy = chance(50);
        check(s_cmd_ready, "command not accepted while aborted");
        tick();
        check(tx_aborted && !tx_active, "left aborted state before TACK");
        check(!abort_point && !commit_point && !m_evt_abort && !m_evt_commit,
              "point or event while aborted");
      end
      quiet_inputs();
      send(TACK);
      check(!tx_aborted && !tx_active, "TACK did not return to idle");

      // The real retry is an outermost transaction that commits
      send(TBEGIN);
      check(dut.depth_reg == 1, "retry not at depth 1");
      send(TCOMMIT);
      check(commit_point, "retry did not commit");
      tick();
      check(m_evt_commit, "retry commit event");
    end
    end_test();
  endtask

  // Drive st_tx_busy from a small store pipe (accepted, S1, S2 while not performing)
  bit sp_s1;
  bit sp_s2;
  int sp_stall;

  task automatic store_pipe_step(input bit accept);
    bit s2_busy;
    s2_busy = sp_s2 && sp_stall > 0;
    st_tx_busy = accept || sp_s1 || s2_busy;
  endtask

  task automatic store_pipe_advance(input bit accept);
    if (sp_s2 && sp_stall > 0) begin
      sp_stall--;
    end else begin
      sp_s2 = sp_s1;
      sp_s1 = accept;
    end
  endtask

  task automatic run_commit_timing(input int store_offset, input int stall, input int mshr_cycles,
                                   input int expected);
    int commit_cycle;
    do_reset();
    open_depth(1);
    sp_s1 = 0;
    sp_s2 = 0;
    sp_stall = stall;
    commit_cycle = -1;

    // Cycle 0 is the TCOMMIT acceptance cycle
    for (int c = (store_offset < 0 ? store_offset : 0); c <= 12; c++) begin
      bit accept;
      accept = (c == store_offset) && store_offset <= 0;
      s_cmd_valid = (c == 0);
      s_cmd_op = TCOMMIT;
      mshr_tx_busy = (c >= 0 && c < mshr_cycles);
      store_pipe_step(accept);
      if (commit_point && commit_cycle < 0) commit_cycle = c;
      tick();
      store_pipe_advance(accept);
    end
    quiet_inputs();
    check(commit_cycle == expected, $sformatf(
          "store at %0d stall %0d mshr %0d: commit point at %0d, expected %0d",
          store_offset,
          stall,
          mshr_cycles,
          commit_cycle,
          expected
          ));
  endtask

  task automatic test_commit_timing();
    begin_test("commit timing with busy inputs");
    // Commit one cycle after TCOMMIT without stores or misses
    run_commit_timing(1, 0, 0, 1);
    // Store accepted with TCOMMIT passes S2 at +2, commit point at +3
    run_commit_timing(0, 0, 0, 3);
    // Store accepted one cycle earlier
    run_commit_timing(-1, 0, 0, 2);
    run_commit_timing(-2, 0, 0, 1);
    // Store held in S2 for some cycles
    for (int k = 1; k <= 3; k++) run_commit_timing(0, k, 0, 3 + k);
    // Transactional miss outstanding
    for (int m = 1; m <= 5; m++) run_commit_timing(1, 0, m, m + 1);
    run_commit_timing(0, 0, 4, 5);
    run_commit_timing(0, 2, 1, 5);
    end_test();
  endtask

  // Commit of a store that waited beside TCOMMIT
  // Cycle 0 accepts TCOMMIT, the store sits in S1 in cycle 2 and performs in
  // cycle 3, which becomes the commit point. An abort request in that cycle
  // aborts the hart instead.
  localparam int LATE_NONE = 0;
  localparam int LATE_IRQ = 1;
  localparam int LATE_SNOOP = 2;
  localparam int LATE_LOAD = 3;
  localparam int LATE_STORE = 4;
  localparam int LATE_HELD = 5;
  localparam int LATE_MISS = 6;

  string late_names[7] = '{"no event", "interrupt", "snoop conflict", "load conflict", "store conflict",
                           "store held", "miss outstanding"};

  task automatic run_late_commit(input int kind, input int at, input int expect_commit, input int expect_abort);
    int commit_cycle;
    int abort_cycle;
    logic [LINE_W-1:0] line;
    logic [2:0] cause;
    line = rnd_line();
    cause = kind == LATE_IRQ ? INTERRUPT : CONFLICT;
    commit_cycle = -1;
    abort_cycle = -1;
    do_reset();
    open_depth(1);
    for (int c = 0; c <= 10; c++) begin
      s_cmd_valid = (c == 0);
      s_cmd_op = TCOMMIT;
      st_tx_busy = kind == LATE_HELD ? c <= 5 : c <= 2;
      st_late_only = (c == 2);
      st_late_now = (c == 3) && kind != LATE_HELD;
      mshr_tx_busy = kind == LATE_MISS && c <= 2;
      irq = kind == LATE_IRQ && c == at;
      det = '0;
      if (c == at && kind == LATE_SNOOP) set_source(SRC_SNP, line);
      if (c == at && kind == LATE_LOAD) set_source(SRC_LDX, line);
      if (c == at && kind == LATE_STORE) set_source(SRC_STX, line);
      #1;
      if (commit_point && commit_cycle < 0) commit_cycle = c;
      if (abort_point && abort_cycle < 0) abort_cycle = c;
      if (m_evt_abort)
        check(m_evt_cause == cause && m_evt_line == (kind == LATE_IRQ ? '0 : line), $sformatf(
              "%s: abort cause %0d line %h, expected %0d %h", late_names[kind], m_evt_cause, m_evt_line, cause,
              kind == LATE_IRQ ? '0 : line));
      check(!(m_evt_commit && m_evt_abort), "commit and abort events together");
      @(posedge clk);
      #1;
    end
    quiet_inputs();
    check(commit_cycle == expect_commit && abort_cycle == expect_abort, $sformatf(
          "%s in cycle %0d: commit point %0d, abort point %0d, expected %0d and %0d", late_names[kind], at,
          commit_cycle, abort_cycle, expect_commit, expect_abort));
  endtask

  task automatic test_late_commit();
    begin_test("commit in the perform cycle of a waiting store");
    run_late_commit(LATE_NONE, 0, 3, -1);
    for (int kind = LATE_IRQ; kind <= LATE_STORE; kind++) begin
      run_late_commit(kind, 2, -1, 3);
      run_late_commit(kind, 3, -1, 4);
      run_late_commit(kind, 4, 3, -1);
    end
    run_late_commit(LATE_HELD, 0, 7, -1);
    run_late_commit(LATE_MISS, 0, 4, -1);
    end_test();
  endtask

  // Random traffic against the model on fixed seeds
  task automatic test_random(input int unsigned seed, input int cycles);
    int phase;
    int cmd_percent;
    int op_pick;
    int det_per_mille;
    begin_test($sformatf("random seed %0d", seed));
    rng_state = seed;
    foreach (cov_cause[i]) cov_cause[i] = 0;
    cov_commits = 0;
    cov_max_depth = 0;
    cov_disabled = 0;
    cov_aborted_cmds = 0;
    do_reset();
    for (int c = 0; c < cycles; c++) begin
      // Vary the mix in phases of deep nesting, mixed traffic and commits
      phase = (c / 500) % 3;
      cmd_percent = phase == 1 ? 25 : 60;
      det_per_mille = phase == 0 ? 1 : phase == 1 ? 10 : 5;
      s_cmd_valid = chance(cmd_percent);
      op_pick = int'(rnd() % 100);
      if (phase == 0) begin
        s_cmd_op = op_pick < 80 ? TBEGIN : op_pick < 90 ? TCOMMIT : op_pick < 92 ? TABORT : TACK;
      end else if (phase == 1) begin
        s_cmd_op = op_pick < 40 ? TBEGIN : op_pick < 70 ? TCOMMIT : op_pick < 80 ? TABORT : TACK;
      end else begin
        s_cmd_op = op_pick < 40 ? TBEGIN : op_pick < 90 ? TCOMMIT : op_pick < 95 ? TABORT : TACK;
      end
      s_cmd_code = 8'(rnd());
      for (int s = 0; s < NUM_SRC; s++) begin
        det[s] = chance_pm(det_per_mille);
        det_line[s] = rnd_line();
      end
      irq = chance_pm(det_per_mille);
      st_tx_busy = chance(30);
      mshr_tx_busy = chance(20);
      if (chance(1)) tm_en = chance(80);
      if (c % 4999 == 4998) begin
        rst_n = 0;
        tick();
        rst_n = 1;
      end
      tick();
    end
    quiet_inputs();
    tm_en = 1;
    tick(3);
    $display("    commits %0d, aborts by cause %0d %0d %0d %0d %0d %0d, max depth %0d",
             cov_commits, cov_cause[1], cov_cause[2], cov_cause[3], cov_cause[4], cov_cause[5],
             cov_cause[6], cov_max_depth);
    for (int k = 1; k <= 6; k++) check(cov_cause[k] > 0, $sformatf("cause %0d never seen", k));
    check(cov_commits > 20, "too few commits");
    check(cov_max_depth == MAX_DEPTH, "full depth never reached");
    check(cov_disabled > 0, "TM_EN abort never seen");
    check(cov_aborted_cmds > 0, "no command in aborted state");
    end_test();
  endtask

  initial begin
    quiet_inputs();
    tm_en = 1;
    test_reset();
    test_idle_commands();
    test_active_commands();
    test_aborted_commands();
    test_pending_commands();
    test_each_cause();
    test_priority();
    test_ignored_detections();
    test_abort_vs_commit();
    test_nesting();
    test_tm_disabled();
    test_port_hold();
    test_dr8();
    test_commit_timing();
    test_late_commit();
    test_random(32'h0000_0001, 20000);
    test_random(32'h1357_9bdf, 20000);
    test_random(32'hdead_beef, 20000);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "rbh_txctl unit test failed");
    $finish;
  end

endmodule
