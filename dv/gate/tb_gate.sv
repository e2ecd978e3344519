// Gate-level reset and smoke test
`timescale 1ns / 1ps
`include "rbh_defs.vh"

`ifdef RBH_GATE_SMT2
`define RBH_GATE_TOP rbh_top_smt2
`else
`define RBH_GATE_TOP rbh_top_st
`endif

module tb_gate;

`ifdef RBH_GATE_SMT2
  localparam NUM_HARTS = 2;
`else
  localparam NUM_HARTS = 1;
`endif
  localparam HALF_PERIOD = 1.3;
  localparam RESET_CYCLES = 8;
  localparam SETTLE_CYCLES = 24;
  localparam TIMEOUT = 300;
  localparam SNOOP_BOUND = 12;
  localparam COMMIT_BOUND = 4;
  localparam HIT_LATENCY = 3;
  localparam [31:0] ID_VALUE = {24'h524248, 4'd1, NUM_HARTS[3:0]};

  reg                               clk = 1'b0;
  reg                               rst_n = 1'b0;

  reg  [             NUM_HARTS-1:0] s_ld_valid = 0;
  wire [             NUM_HARTS-1:0] s_ld_ready;
  reg  [   NUM_HARTS*`RBH_PA_W-1:0] s_ld_addr = 0;
  reg  [   NUM_HARTS*`RBH_BE_W-1:0] s_ld_be = 0;
  reg  [ NUM_HARTS*`RBH_CTAG_W-1:0] s_ld_tag = 0;
  reg  [             NUM_HARTS-1:0] s_ld_tx = 0;
  reg  [             NUM_HARTS-1:0] s_ld_uc = 0;
  wire [             NUM_HARTS-1:0] m_ldr_valid;
  wire [ NUM_HARTS*`RBH_CTAG_W-1:0] m_ldr_tag;
  wire [ NUM_HARTS*`RBH_DATA_W-1:0] m_ldr_data;
  wire [             NUM_HARTS-1:0] m_ldr_err;
  reg  [             NUM_HARTS-1:0] s_st_valid = 0;
  wire [             NUM_HARTS-1:0] s_st_ready;
  reg  [   NUM_HARTS*`RBH_PA_W-1:0] s_st_addr = 0;
  reg  [   NUM_HARTS*`RBH_BE_W-1:0] s_st_be = 0;
  reg  [ NUM_HARTS*`RBH_CTAG_W-1:0] s_st_tag = 0;
  reg  [ NUM_HARTS*`RBH_DATA_W-1:0] s_st_data = 0;
  reg  [             NUM_HARTS-1:0] s_st_tx = 0;
  reg  [             NUM_HARTS-1:0] s_st_uc = 0;
  wire [             NUM_HARTS-1:0] m_str_valid;
  wire [ NUM_HARTS*`RBH_CTAG_W-1:0] m_str_tag;
  wire [             NUM_HARTS-1:0] m_str_err;
  reg  [             NUM_HARTS-1:0] s_cmd_valid = 0;
  wire [             NUM_HARTS-1:0] s_cmd_ready;
  reg  [  NUM_HARTS*`RBH_CMD_W-1:0] s_cmd_op = 0;
  reg  [ NUM_HARTS*`RBH_CODE_W-1:0] s_cmd_code = 0;
  reg  [             NUM_HARTS-1:0] irq = 0;
  wire [             NUM_HARTS-1:0] m_evt_commit;
  wire [             NUM_HARTS-1:0] m_evt_abort;
  wire [NUM_HARTS*`RBH_CAUSE_W-1:0] m_evt_cause;
  wire [ NUM_HARTS*`RBH_CODE_W-1:0] m_evt_code;
  wire [ NUM_HARTS*`RBH_LINE_W-1:0] m_evt_addr;

  wire                              m_req_valid;
  wire [         `RBH_REQ_OP_W-1:0] m_req_op;
  wire [           `RBH_LINE_W-1:0] m_req_addr;
  wire [            `RBH_TXN_W-1:0] m_req_txn;
  reg                               m_req_crd = 0;
  reg                               s_snp_valid = 0;
  reg  [         `RBH_SNP_OP_W-1:0] s_snp_op = 0;
  reg  [           `RBH_LINE_W-1:0] s_snp_addr = 0;
  reg  [         `RBH_SNP_ID_W-1:0] s_snp_id = 0;
  wire                              s_snp_crd;
  wire                              m_rsp_valid;
  wire [        `RBH_RSPO_OP_W-1:0] m_rsp_op;
  wire [         `RBH_SNP_ID_W-1:0] m_rsp_id;
  wire [             `RBH_ST_W-1:0] m_rsp_state;
  wire                              m_rsp_data;
  reg                               m_rsp_crd = 0;
  reg                               s_rsp_valid = 0;
  reg  [        `RBH_RSPI_OP_W-1:0] s_rsp_op = 0;
  reg  [            `RBH_TXN_W-1:0] s_rsp_txn = 0;
  wire                              s_rsp_crd;
  wire                              m_dat_valid;
  wire                              m_dat_src;
  wire [         `RBH_SNP_ID_W-1:0] m_dat_id;
  wire                              m_dat_beat;
  wire [           `RBH_BEAT_W-1:0] m_dat_data;
  reg                               m_dat_crd = 0;
  reg                               s_dat_valid = 0;
  reg  [            `RBH_TXN_W-1:0] s_dat_txn = 0;
  reg                               s_dat_beat = 0;
  reg  [             `RBH_ST_W-1:0] s_dat_state = 0;
  reg  [           `RBH_BEAT_W-1:0] s_dat_data = 0;
  wire                              s_dat_crd;

  reg                               s_apb_psel = 0;
  reg                               s_apb_penable = 0;
  reg                               s_apb_pwrite = 0;
  reg  [       `RBH_APB_ADDR_W-1:0] s_apb_paddr = 0;
  reg  [                      31:0] s_apb_pwdata = 0;
  wire [                      31:0] s_apb_prdata;
  wire                              s_apb_pready;
  wire                              s_apb_pslverr;
  wire                              m_irq;

`ifdef RBH_GATE_SMALL
  `RBH_GATE_TOP #(
      .SETS    (2),
      .WAYS    (2),
      .MSHRS   (2),
      .WBUF    (4),
      .SIG_BITS(16)
  ) u_dut (
`else
  `RBH_GATE_TOP u_dut (
`endif
      .clk          (clk),
      .rst_n        (rst_n),
      .s_ld_valid   (s_ld_valid),
      .s_ld_ready   (s_ld_ready),
      .s_ld_addr    (s_ld_addr),
      .s_ld_be      (s_ld_be),
      .s_ld_tag     (s_ld_tag),
      .s_ld_tx      (s_ld_tx),
      .s_ld_uc      (s_ld_uc),
      .m_ldr_valid  (m_ldr_valid),
      .m_ldr_tag    (m_ldr_tag),
      .m_ldr_data   (m_ldr_data),
      .m_ldr_err    (m_ldr_err),
      .s_st_valid   (s_st_valid),
      .s_st_ready   (s_st_ready),
      .s_st_addr    (s_st_addr),
      .s_st_be      (s_st_be),
      .s_st_tag     (s_st_tag),
      .s_st_data    (s_st_data),
      .s_st_tx      (s_st_tx),
      .s_st_uc      (s_st_uc),
      .m_str_valid  (m_str_valid),
      .m_str_tag    (m_str_tag),
      .m_str_err    (m_str_err),
      .s_cmd_valid  (s_cmd_valid),
      .s_cmd_ready  (s_cmd_ready),
      .s_cmd_op     (s_cmd_op),
      .s_cmd_code   (s_cmd_code),
      .irq          (irq),
      .m_evt_commit (m_evt_commit),
      .m_evt_abort  (m_evt_abort),
      .m_evt_cause  (m_evt_cause),
      .m_evt_code   (m_evt_code),
      .m_evt_addr   (m_evt_addr),
      .m_req_valid  (m_req_valid),
      .m_req_op     (m_req_op),
      .m_req_addr   (m_req_addr),
      .m_req_txn    (m_req_txn),
      .m_req_crd    (m_req_crd),
      .s_snp_valid  (s_snp_valid),
      .s_snp_op     (s_snp_op),
      .s_snp_addr   (s_snp_addr),
      .s_snp_id     (s_snp_id),
      .s_snp_crd    (s_snp_crd),
      .m_rsp_valid  (m_rsp_valid),
      .m_rsp_op     (m_rsp_op),
      .m_rsp_id     (m_rsp_id),
      .m_rsp_state  (m_rsp_state),
      .m_rsp_data   (m_rsp_data),
      .m_rsp_crd    (m_rsp_crd),
      .s_rsp_valid  (s_rsp_valid),
      .s_rsp_op     (s_rsp_op),
      .s_rsp_txn    (s_rsp_txn),
      .s_rsp_crd    (s_rsp_crd),
      .m_dat_valid  (m_dat_valid),
      .m_dat_src    (m_dat_src),
      .m_dat_id     (m_dat_id),
      .m_dat_beat   (m_dat_beat),
      .m_dat_data   (m_dat_data),
      .m_dat_crd    (m_dat_crd),
      .s_dat_valid  (s_dat_valid),
      .s_dat_txn    (s_dat_txn),
      .s_dat_beat   (s_dat_beat),
      .s_dat_state  (s_dat_state),
      .s_dat_data   (s_dat_data),
      .s_dat_crd    (s_dat_crd),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .m_irq        (m_irq)
  );

  always #(HALF_PERIOD) clk = ~clk;

  integer passed = 0;
  integer failed = 0;
  integer cycle = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
      $display("[%0d] pass: %s", cycle, what);
    end else begin
      failed++;
      $display("[%0d] FAIL: %s", cycle, what);
    end
  endtask

  // Control outputs that must be known after reset
  localparam CONTROL_W = 7 * NUM_HARTS + 9;

  wire [CONTROL_W-1:0] control = {
    s_ld_ready,
    s_st_ready,
    s_cmd_ready,
    m_ldr_valid,
    m_str_valid,
    m_evt_commit,
    m_evt_abort,
    s_snp_crd,
    s_rsp_crd,
    s_dat_crd,
    m_req_valid,
    m_rsp_valid,
    m_dat_valid,
    s_apb_pready,
    s_apb_pslverr,
    m_irq
  };

  // Outputs that must be low in every reset cycle
  wire [7*NUM_HARTS+6:0] reset_low = {
    s_ld_ready,
    s_st_ready,
    s_cmd_ready,
    m_ldr_valid,
    m_str_valid,
    m_evt_commit,
    m_evt_abort,
    s_snp_crd,
    s_rsp_crd,
    s_dat_crd,
    m_req_valid,
    m_rsp_valid,
    m_dat_valid,
    m_irq
  };

  // Sample the port half a cycle before each edge
  bit in_reset = 1'b1;
  integer x_cycles = 0;
  integer snp_credits = 0;
  integer rsp_in_credits = 0;
  integer dat_in_credits = 0;
  bit ld_fire;
  bit st_fire;
  bit cmd_fire;

  event sampled;

  always @(negedge clk) begin
    cycle++;
    ld_fire  = s_ld_valid[0] & s_ld_ready[0];
    st_fire  = s_st_valid[0] & s_st_ready[0];
    cmd_fire = s_cmd_valid[0] & s_cmd_ready[0];
    -> sampled;
    if (!in_reset) begin
      if ($isunknown(control)) begin
        x_cycles++;
        if (x_cycles <= 4) begin
          $display("[%0d] unknown control output: %b", cycle, control);
        end
      end
      snp_credits = snp_credits + (s_snp_crd === 1'b1) - (s_snp_valid ? 1 : 0);
      rsp_in_credits = rsp_in_credits + (s_rsp_crd === 1'b1) - (s_rsp_valid ? 1 : 0);
      dat_in_credits = dat_in_credits + (s_dat_crd === 1'b1) - (s_dat_valid ? 1 : 0);
    end
  end

  // Record responses and requests
  bit     [   `RBH_CTAG_W-1:0] ldr_tag;
  bit     [   `RBH_DATA_W-1:0] ldr_data;
  integer                      ldr_cycle = -1;
  bit     [   `RBH_CTAG_W-1:0] str_tag;
  integer                      str_cycle = -1;
  integer                      commit_cycle = -1;
  integer                      abort_cycle = -1;
  bit     [ `RBH_REQ_OP_W-1:0] req_op;
  bit     [   `RBH_LINE_W-1:0] req_addr;
  bit     [    `RBH_TXN_W-1:0] req_txn;
  integer                      req_cycle = -1;
  bit     [`RBH_RSPO_OP_W-1:0] rsp_op;
  bit     [ `RBH_SNP_ID_W-1:0] rsp_id;
  bit     [     `RBH_ST_W-1:0] rsp_state;
  bit                          rsp_data;
  integer                      rsp_cycle = -1;
  bit     [`RBH_LINE_BITS-1:0] dat_line;
  bit     [ `RBH_SNP_ID_W-1:0] dat_id;
  bit                          dat_src;
  integer                      dat_beats = 0;
  integer                      dat_cycle = -1;

  // Record after the cycle count of this edge, because two blocks on one
  // edge run in no fixed order.
  always @(sampled) begin
    if (!in_reset) begin
      if (m_ldr_valid[0] === 1'b1) begin
        ldr_tag   = m_ldr_tag[`RBH_CTAG_W-1:0];
        ldr_data  = m_ldr_data[`RBH_DATA_W-1:0];
        ldr_cycle = cycle;
      end
      if (m_str_valid[0] === 1'b1) begin
        str_tag   = m_str_tag[`RBH_CTAG_W-1:0];
        str_cycle = cycle;
      end
      if (m_evt_commit[0] === 1'b1) begin
        commit_cycle = cycle;
      end
      if (m_evt_abort[0] === 1'b1) begin
        abort_cycle = cycle;
      end
      if (m_req_valid === 1'b1) begin
        req_op    = m_req_op;
        req_addr  = m_req_addr;
        req_txn   = m_req_txn;
        req_cycle = cycle;
      end
      if (m_rsp_valid === 1'b1) begin
        rsp_op    = m_rsp_op;
        rsp_id    = m_rsp_id;
        rsp_state = m_rsp_state;
        rsp_data  = m_rsp_data;
        rsp_cycle = cycle;
      end
      if (m_dat_valid === 1'b1) begin
        dat_id = m_dat_id;
        dat_src = m_dat_src;
        dat_line[m_dat_beat*`RBH_BEAT_W+:`RBH_BEAT_W] = m_dat_data;
        dat_beats++;
        dat_cycle = cycle;
      end
    end
  end

  // Advance to just after the next edge
  task automatic tick;
    @(posedge clk);
    #0.1;
  endtask

  // Wait until an event is recorded after a start cycle
  `define WAIT_FOR(stamp, after, what) \
    while ((stamp) <= (after) && cycle - (after) < TIMEOUT) tick(); \
    check((stamp) > (after), what);

  // Refill data: doubleword d of line l
  function automatic [`RBH_DATA_W-1:0] pattern(input [`RBH_LINE_W-1:0] line, input integer d);
    pattern = {line[23:0], 8'hA5, 24'h5A0000, d[7:0]};
  endfunction

  function automatic [`RBH_LINE_BITS-1:0] line_pattern(input [`RBH_LINE_W-1:0] line);
    integer d;
    for (d = 0; d < `RBH_BANKS; d++) begin
      line_pattern[d*`RBH_DATA_W+:`RBH_DATA_W] = pattern(line, d);
    end
  endfunction

  // Core port drivers
  task automatic load(input [`RBH_PA_W-1:0] addr, input [`RBH_CTAG_W-1:0] tag, input bit tx,
                      output integer accepted);
    s_ld_valid[0] = 1'b1;
    s_ld_addr[`RBH_PA_W-1:0] = addr;
    s_ld_be[`RBH_BE_W-1:0] = 8'hFF;
    s_ld_tag[`RBH_CTAG_W-1:0] = tag;
    s_ld_tx[0] = tx;
    do begin
      tick();
    end while (!ld_fire);
    accepted = cycle;
    s_ld_valid[0] = 1'b0;
  endtask

  task automatic store(input [`RBH_PA_W-1:0] addr, input [`RBH_CTAG_W-1:0] tag,
                       input [`RBH_DATA_W-1:0] data, input bit tx);
    s_st_valid[0] = 1'b1;
    s_st_addr[`RBH_PA_W-1:0] = addr;
    s_st_be[`RBH_BE_W-1:0] = 8'hFF;
    s_st_tag[`RBH_CTAG_W-1:0] = tag;
    s_st_data[`RBH_DATA_W-1:0] = data;
    s_st_tx[0] = tx;
    do begin
      tick();
    end while (!st_fire);
    s_st_valid[0] = 1'b0;
  endtask

  task automatic command(input [`RBH_CMD_W-1:0] op, output integer accepted);
    s_cmd_valid[0] = 1'b1;
    s_cmd_op[`RBH_CMD_W-1:0] = op;
    do begin
      tick();
    end while (!cmd_fire);
    accepted = cycle;
    s_cmd_valid[0] = 1'b0;
  endtask

  // Home side: grant credits and send refill beats
  task automatic grant_home_credits(input integer count);
    repeat (count) begin
      m_req_crd = 1'b1;
      m_rsp_crd = 1'b1;
      m_dat_crd = 1'b1;
      tick();
    end
    m_req_crd = 1'b0;
    m_rsp_crd = 1'b0;
    m_dat_crd = 1'b0;
  endtask

  task automatic refill(input [`RBH_TXN_W-1:0] txn, input [`RBH_LINE_W-1:0] line);
    bit [`RBH_LINE_BITS-1:0] data;
    integer beat;
    data = line_pattern(line);
    for (beat = 0; beat < 2; beat++) begin
      while (dat_in_credits == 0) begin
        tick();
      end
      s_dat_valid = 1'b1;
      s_dat_txn   = txn;
      s_dat_beat  = beat[0];
      s_dat_state = `RBH_ST_E;
      s_dat_data  = data[beat*`RBH_BEAT_W+:`RBH_BEAT_W];
      tick();
      s_dat_valid = 1'b0;
    end
  endtask

  task automatic apb_read(input [`RBH_APB_ADDR_W-1:0] addr, output [31:0] data);
    s_apb_psel  = 1'b1;
    s_apb_paddr = addr;
    tick();
    s_apb_penable = 1'b1;
    @(negedge clk);
    data = s_apb_prdata;
    tick();
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
  endtask

  localparam [`RBH_PA_W-1:0] ADDR = 44'h0_0123_4567_40;
  localparam [`RBH_LINE_W-1:0] LINE = ADDR[`RBH_PA_W-1:`RBH_LINE_OFF_W];
  localparam [`RBH_DATA_W-1:0] STORE_DATA = 64'h0123_4567_89AB_CDEF;
  localparam [`RBH_SNP_ID_W-1:0] SNOOP_ID = 6'd9;

  initial begin
    integer start;
    integer accepted;
    integer i;
    integer low_cycles;
    bit [31:0] word;
    bit [`RBH_LINE_BITS-1:0] expect_line;

    // Hold reset from time zero with every flop unknown
    $display("gatesim: reset for %0d cycles", RESET_CYCLES);
    low_cycles = 0;
    for (i = 0; i < RESET_CYCLES; i++) begin
      @(negedge clk);
      low_cycles += (reset_low === {(7 * NUM_HARTS + 7) {1'b0}});
    end
    check(low_cycles == RESET_CYCLES, "ready, credit and valid outputs low in every reset cycle");
    tick();
    rst_n = 1'b1;
    in_reset = 1'b0;

    // Let the cache grant its credits
    $display("gatesim: %0d cycles after reset", SETTLE_CYCLES);
    repeat (SETTLE_CYCLES) tick();
    check(x_cycles == 0, "every control output known after reset");
    check(
        snp_credits == `RBH_SNP_CREDITS_DEF && rsp_in_credits == `RBH_RSP_CREDITS_DEF &&
          dat_in_credits == `RBH_RFB_BEATS_DEF,
        "SNP, RSP and DAT credits granted");
    apb_read(`RBH_REG_ID, word);
    check(word === ID_VALUE, $sformatf("ID register reads %h", word));
    grant_home_credits(4);

    // Miss, refill and CompAck
    $display("gatesim: load miss on line %h", LINE);
    start = cycle;
    load(ADDR + 8, 5'd3, 1'b0, accepted);
    `WAIT_FOR(req_cycle, start, "ReadShared sent")
    check(req_op == `RBH_REQ_READ_SHARED && req_addr == LINE, "ReadShared names the line");
    refill(req_txn, LINE);
    `WAIT_FOR(ldr_cycle, start, "load response after refill")
    check(ldr_tag == 5'd3 && ldr_data === pattern(LINE, 1), "miss returns refill data");
    `WAIT_FOR(rsp_cycle, start, "CompAck sent")
    check(rsp_op == `RBH_RSPO_COMP_ACK && rsp_id == {1'b0, req_txn}, "CompAck names the read");

    // Hit latency
    $display("gatesim: load hit");
    start = cycle;
    load(ADDR + 40, 5'd4, 1'b0, accepted);
    `WAIT_FOR(ldr_cycle, start, "hit responds")
    check(ldr_cycle - accepted == HIT_LATENCY && ldr_data === pattern(LINE, 5), $sformatf(
          "hit responds after %0d cycles with refill data", ldr_cycle - accepted));

    // Transaction with one store, committed
    $display("gatesim: transaction");
    command(`RBH_CMD_TBEGIN, accepted);
    start = cycle;
    store(ADDR + 16, 5'd7, STORE_DATA, 1'b1);
    `WAIT_FOR(str_cycle, start, "transactional store responds")
    start = cycle;
    command(`RBH_CMD_TCOMMIT, accepted);
    `WAIT_FOR(commit_cycle, start, "commit event")
    check(commit_cycle - accepted <= COMMIT_BOUND, $sformatf(
          "commit event %0d cycles after TCOMMIT", commit_cycle - accepted));
    check(abort_cycle < 0, "no abort event");
    start = cycle;
    load(ADDR + 16, 5'd8, 1'b0, accepted);
    `WAIT_FOR(ldr_cycle, start, "load after commit responds")
    check(ldr_data === STORE_DATA, "committed store visible");

    // Invalidating snoop takes the dirty line
    $display("gatesim: SnpInvalidate");
    while (snp_credits == 0) tick();
    start = cycle;
    s_snp_valid = 1'b1;
    s_snp_op    = `RBH_SNP_INVALIDATE;
    s_snp_addr  = LINE;
    s_snp_id    = SNOOP_ID;
    tick();
    s_snp_valid = 1'b0;
    `WAIT_FOR(rsp_cycle, start, "SnpResp sent")
    check(rsp_cycle - start <= SNOOP_BOUND, $sformatf(
          "SnpResp %0d cycles after the snoop", rsp_cycle - start));
    check(rsp_op == `RBH_RSPO_SNP_RESP && rsp_id == SNOOP_ID && rsp_state == `RBH_ST_I && rsp_data,
          "SnpResp is I with data");
    while (dat_beats < 2 && cycle - start < TIMEOUT) tick();
    expect_line = line_pattern(LINE);
    expect_line[2*`RBH_DATA_W+:`RBH_DATA_W] = STORE_DATA;
    check(
        dat_beats == 2 && dat_src == `RBH_DATO_SRC_SNP && dat_id == SNOOP_ID &&
          dat_line === expect_line,
        "snoop data holds the committed line");

    repeat (8) tick();
    check(x_cycles == 0, "every control output known through the test");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
