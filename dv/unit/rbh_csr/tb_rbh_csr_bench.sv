// APB register bench for one hart count
`include "rbh_defs.vh"

module tb_rbh_csr_bench #(
    parameter int NUM_HARTS = 1
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int LINE_W = `RBH_LINE_W;
  localparam int CODE_W = `RBH_CODE_W;
  localparam int CAUSE_W = `RBH_CAUSE_W;
  localparam int ADDR_W = `RBH_APB_ADDR_W;

  // Register map as the interface gives it
  localparam logic [ADDR_W-1:0] A_ID = 12'h000;
  localparam logic [ADDR_W-1:0] A_CTRL = 12'h004;
  localparam logic [ADDR_W-1:0] A_STATUS = 12'h008;
  localparam logic [ADDR_W-1:0] A_ERR = 12'h00C;
  localparam logic [ADDR_W-1:0] A_SEED0 = 12'h010;
  localparam logic [ADDR_W-1:0] A_SEED1 = 12'h014;
  localparam logic [ADDR_W-1:0] A_HART0 = 12'h040;
  localparam int HART_STRIDE = 'h20;
  localparam logic [31:0] SEED0_RESET = 32'h9E3779B9;
  localparam logic [31:0] SEED1_RESET = 32'h7F4A7C15;

  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  wire [31:0] prdata;
  wire pslverr;

  wire [NUM_HARTS-1:0] tm_en;
  wire [31:0] seed0;
  wire [31:0] seed1;
  wire m_irq;

  logic [NUM_HARTS-1:0] tx_active;
  logic [NUM_HARTS-1:0] tx_aborted;
  logic [NUM_HARTS-1:0] evt_commit;
  logic [NUM_HARTS-1:0] evt_abort;
  logic [NUM_HARTS*CAUSE_W-1:0] evt_cause;
  logic [NUM_HARTS*CODE_W-1:0] evt_code;
  logic [NUM_HARTS*LINE_W-1:0] evt_line;
  logic [2:0] proto_err;

  rbh_csr #(
      .NUM_HARTS(NUM_HARTS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (psel),
      .s_apb_penable(penable),
      .s_apb_pwrite (pwrite),
      .s_apb_paddr  (paddr),
      .s_apb_pwdata (pwdata),
      .s_apb_prdata (prdata),
      .s_apb_pready (),
      .s_apb_pslverr(pslverr),
      .tm_en        (tm_en),
      .seed0        (seed0),
      .seed1        (seed1),
      .m_irq        (m_irq),
      .tx_active    (tx_active),
      .tx_aborted   (tx_aborted),
      .evt_commit   (evt_commit),
      .evt_abort    (evt_abort),
      .evt_cause    (evt_cause),
      .evt_code     (evt_code),
      .evt_line     (evt_line),
      .proto_err    (proto_err)
  );

  // Bookkeeping
  int errors;
  int test_errors_start;
  string test_name;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors < 40) $display("  ERROR [harts %0d, %s] %s", NUM_HARTS, test_name, message);
    end
  endtask

  task automatic begin_test(input string name);
    test_name = name;
    test_errors_start = errors;
    $display("[%0t] running %s with %0d hart(s)", $time, name, NUM_HARTS);
  endtask

  task automatic end_test();
    if (errors == test_errors_start) begin
      passed++;
      $display("[%0t]   %s passed", $time, test_name);
    end else begin
      failed++;
      $display("[%0t]   %s FAILED (%0d errors)", $time, test_name, errors - test_errors_start);
    end
  endtask

  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  // Reference model of the register file
  bit [NUM_HARTS-1:0] m_tm_en;
  bit m_irq_en;
  bit [2:0] m_err;
  bit [31:0] m_seed0;
  bit [31:0] m_seed1;
  bit [CAUSE_W-1:0] m_cause[NUM_HARTS];
  bit [CODE_W-1:0] m_code[NUM_HARTS];
  bit [LINE_W-1:0] m_line[NUM_HARTS];
  bit [31:0] m_aborts[NUM_HARTS];
  bit [31:0] m_commits[NUM_HARTS];
  int model_checks;

  task automatic model_reset();
    m_tm_en = '1;
    m_irq_en = 0;
    m_err = 0;
    m_seed0 = SEED0_RESET;
    m_seed1 = SEED1_RESET;
    for (int h = 0; h < NUM_HARTS; h++) begin
      m_cause[h] = 0;
      m_code[h] = 0;
      m_line[h] = 0;
      m_aborts[h] = 0;
      m_commits[h] = 0;
    end
  endtask

  // Which hart block an address falls in, or -1
  function automatic int hart_of(input logic [ADDR_W-1:0] addr);
    int rel;
    rel = int'(addr) - int'(A_HART0);
    if (rel < 0 || rel >= NUM_HARTS * HART_STRIDE) return -1;
    return rel / HART_STRIDE;
  endfunction

  function automatic bit spec_error(input logic [ADDR_W-1:0] addr, input bit write);
    int hart;
    int offset;
    if (addr[1:0] != 0) return 1;
    case (addr)
      A_ID, A_STATUS: return write;
      A_CTRL, A_ERR, A_SEED0, A_SEED1: return 0;
      default: ;
    endcase
    hart = hart_of(addr);
    if (hart < 0) return 1;
    offset = int'(addr) - int'(A_HART0) - hart * HART_STRIDE;
    if (offset > 'h10) return 1;
    return write;
  endfunction

  function automatic bit [31:0] spec_read(input logic [ADDR_W-1:0] addr);
    int hart;
    int offset;
    bit [31:0] value;
    bit [43:0] byte_addr;
    value = 0;
    case (addr)
      A_ID: return {24'h524248, 4'd1, 4'(NUM_HARTS)};
      A_CTRL: begin
        value[NUM_HARTS-1:0] = m_tm_en;
        value[8] = m_irq_en;
        return value;
      end
      A_STATUS: begin
        for (int h = 0; h < NUM_HARTS; h++) begin
          value[h]   = tx_active[h] | evt_commit[h];
          value[4+h] = tx_aborted[h];
        end
        return value;
      end
      A_ERR: return {29'd0, m_err};
      A_SEED0: return m_seed0;
      A_SEED1: return m_seed1;
      default: ;
    endcase
    hart = hart_of(addr);
    offset = int'(addr) - int'(A_HART0) - hart * HART_STRIDE;
    byte_addr = {m_line[hart], 6'd0};
    case (offset)
      'h00: return {16'd0, m_code[hart], 5'd0, m_cause[hart]};
      'h04: return byte_addr[31:0];
      'h08: return {20'd0, byte_addr[43:32]};
      'h0C: return m_aborts[hart];
      default: return m_commits[hart];
    endcase
  endfunction

  task automatic model_cycle();
    bit [ 2:0] clear;
    bit [31:0] wdata;
    bit        exp_err;
    bit [31:0] exp_rdata;

    // Outputs of this cycle
    check(tm_en === m_tm_en, $sformatf("tm_en %b, model %b", tm_en, m_tm_en));
    check(seed0 === m_seed0 && seed1 === m_seed1, "seed outputs");
    check(m_irq === (m_irq_en && m_err != 0), $sformatf("m_irq %b, model %b", m_irq, m_irq_en && m_err != 0));
    if (psel && penable) begin
      model_checks++;
      exp_err   = spec_error(paddr, pwrite);
      exp_rdata = (!pwrite && !exp_err) ? spec_read(paddr) : 0;
      check(pslverr === exp_err, $sformatf(
            "pslverr %b, model %b at %h (%s)", pslverr, exp_err, paddr, pwrite ? "write" : "read"
            ));
      check(prdata === exp_rdata, $sformatf(
            "prdata %h, model %h at %h", prdata, exp_rdata, paddr));
    end else begin
      check(pslverr === 1'b0, "pslverr outside access phase");
    end

    // Updates at the end of this cycle
    clear   = 0;
    if (psel && penable && pwrite && !spec_error(paddr, 1)) begin
      wdata = pwdata;
      case (paddr)
        A_CTRL: begin
          m_tm_en  = wdata[NUM_HARTS-1:0];
          m_irq_en = wdata[8];
        end
        A_ERR:   clear = wdata[2:0];
        A_SEED0: m_seed0 = wdata;
        A_SEED1: m_seed1 = wdata;
        default: check(0, "model: write to unexpected register");
      endcase
    end
    m_err = (m_err & ~clear) | proto_err;
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (evt_abort[h]) begin
        m_cause[h] = evt_cause[h*CAUSE_W+:CAUSE_W];
        m_code[h]  = evt_code[h*CODE_W+:CODE_W];
        m_line[h]  = evt_line[h*LINE_W+:LINE_W];
        m_aborts[h]++;
      end
      if (evt_commit[h]) m_commits[h]++;
    end
  endtask

  // Reads return zero and the interrupt stays low in reset
  task automatic reset_cycle();
    if (psel && penable) begin
      check(prdata === 32'd0, $sformatf("prdata %h in reset at %h", prdata, paddr));
    end
    check(m_irq === 1'b0, "m_irq in reset");
    model_reset();
  endtask

  always @(negedge clk) begin
    if (!rst_n) reset_cycle();
    else model_cycle();
  end

  // Stimulus helpers
  task automatic tick(input int count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic quiet_inputs();
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    tx_active = 0;
    tx_aborted = 0;
    evt_commit = 0;
    evt_abort = 0;
    evt_cause = 0;
    evt_code = 0;
    evt_line = 0;
    proto_err = 0;
  endtask

  task automatic do_reset();
    quiet_inputs();
    rst_n = 0;
    tick(2);
    rst_n = 1;
  endtask

  task automatic apb_access(input bit write, input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output bit err);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    tick();
    penable = 1;
    #1;
    rdata = prdata;
    err   = pslverr;
    tick();
    psel = 0;
    penable = 0;
  endtask

  task automatic apb_write(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                           input bit expect_err = 0);
    logic [31:0] rdata;
    bit err;
    apb_access(1, addr, data, rdata, err);
    check(err == expect_err, $sformatf("write %h: pslverr %b, expected %b", addr, err, expect_err));
    check(rdata == 0, $sformatf("write %h drove prdata %h", addr, rdata));
  endtask

  task automatic apb_read(input logic [ADDR_W-1:0] addr, output logic [31:0] rdata,
                          input bit expect_err = 0);
    bit err;
    apb_access(0, addr, 32'h0, rdata, err);
    check(err == expect_err, $sformatf("read %h: pslverr %b, expected %b", addr, err, expect_err));
  endtask

  task automatic expect_read(input logic [ADDR_W-1:0] addr, input logic [31:0] value);
    logic [31:0] rdata;
    apb_read(addr, rdata);
    check(rdata == value, $sformatf("read %h = %h, expected %h", addr, rdata, value));
  endtask

  function automatic logic [ADDR_W-1:0] hart_reg(input int hart, input int offset);
    return ADDR_W'(int'(A_HART0) + hart * HART_STRIDE + offset);
  endfunction

  task automatic pulse_abort(input int hart, input logic [2:0] cause, input logic [7:0] code,
                             input logic [LINE_W-1:0] line);
    evt_abort[hart] = 1;
    evt_cause[hart*CAUSE_W+:CAUSE_W] = cause;
    evt_code[hart*CODE_W+:CODE_W] = code;
    evt_line[hart*LINE_W+:LINE_W] = line;
    tick();
    evt_abort = 0;
  endtask

  // Tests
  task automatic test_reset_values();
    logic [31:0] all_harts;
    begin_test("reset values");
    do_reset();
    all_harts = (32'd1 << NUM_HARTS) - 1;
    check(tm_en == NUM_HARTS'(all_harts) && seed0 == SEED0_RESET && seed1 == SEED1_RESET && !m_irq,
          "control outputs after reset");
    expect_read(A_ID, {24'h524248, 4'd1, 4'(NUM_HARTS)});
    expect_read(A_CTRL, all_harts);
    expect_read(A_STATUS, 0);
    expect_read(A_ERR, 0);
    expect_read(A_SEED0, SEED0_RESET);
    expect_read(A_SEED1, SEED1_RESET);
    for (int h = 0; h < NUM_HARTS; h++) begin
      for (int offset = 0; offset <= 'h10; offset += 4) expect_read(hart_reg(h, offset), 0);
    end
    end_test();
  endtask

  task automatic test_access_types();
    logic [ADDR_W-1:0] ro_regs[$];
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] ctrl_mask;
    begin_test("access types");
    do_reset();
    ctrl_mask = 32'h100 | ((32'd1 << NUM_HARTS) - 1);

    // Read-write registers keep exactly their defined bits
    apb_write(A_CTRL, 32'hffff_ffff);
    expect_read(A_CTRL, ctrl_mask);
    check(tm_en == '1, "tm_en after write of ones");
    apb_write(A_CTRL, 32'h0);
    expect_read(A_CTRL, 0);
    check(tm_en == '0, "tm_en after write of zeros");
    apb_write(A_CTRL, 32'h0000_0102);
    expect_read(A_CTRL, 32'h0000_0102 & ctrl_mask);
    apb_write(A_SEED0, 32'h0123_4567);
    apb_write(A_SEED1, 32'hfedc_ba98);
    expect_read(A_SEED0, 32'h0123_4567);
    expect_read(A_SEED1, 32'hfedc_ba98);
    check(seed0 == 32'h0123_4567 && seed1 == 32'hfedc_ba98, "seed outputs");
    apb_write(A_SEED0, 32'hffff_ffff);
    apb_write(A_SEED1, 32'h0);
    expect_read(A_SEED0, 32'hffff_ffff);
    expect_read(A_SEED1, 32'h0);

    // Read-only registers reject writes and keep their value
    ro_regs.push_back(A_ID);
    ro_regs.push_back(A_STATUS);
    for (int h = 0; h < NUM_HARTS; h++) begin
      for (int offset = 0; offset <= 'h10; offset += 4) ro_regs.push_back(hart_reg(h, offset));
    end
    for (int h = 0; h < NUM_HARTS; h++) begin
      pulse_abort(h, 3'd2, 8'(h + 5), LINE_W'(38'h12_3456_789a + h));
      evt_commit[h] = 1;
      tick();
      evt_commit = 0;
    end
    foreach (ro_regs[i]) begin
      apb_read(ro_regs[i], old_value);
      apb_write(ro_regs[i], ~old_value, 1);
      apb_read(ro_regs[i], new_value);
      check(old_value == new_value, $sformatf("read-only %h changed by write", ro_regs[i]));
    end

    // ERR is write-one-to-clear and never set by a write
    apb_write(A_ERR, 32'hffff_ffff);
    expect_read(A_ERR, 0);
    end_test();
  endtask

  // Every address, read and write, against the map
  task automatic test_slverr_sweep();
    logic [31:0] rdata;
    bit err;
    begin_test("PSLVERR on every address");
    do_reset();
    rng_state = 32'h5eed_0001;
    for (int a = 0; a < (1 << ADDR_W); a++) begin
      // Read, then write random data
      apb_access(0, ADDR_W'(a), 0, rdata, err);
      check(err == spec_error(ADDR_W'(a), 0), $sformatf("read %h pslverr %b", a, err));
      if (err) check(rdata == 0, $sformatf("failed read %h returned %h", a, rdata));
      apb_access(1, ADDR_W'(a), (a == int'(A_ERR)) ? 32'h0 : rnd(), rdata, err);
      check(err == spec_error(ADDR_W'(a), 1), $sformatf("write %h pslverr %b", a, err));
    end
    end_test();
  endtask

  task automatic test_err_w1c();
    begin_test("ERR write-one-to-clear and interrupt");
    do_reset();
    for (int bit_index = 0; bit_index < 3; bit_index++) begin
      proto_err = 3'(1 << bit_index);
      tick();
      proto_err = 0;
      expect_read(A_ERR, 32'(1 << bit_index));
      check(!m_irq, "irq with IRQ_EN clear");
      apb_write(A_ERR, 32'(1 << bit_index));
      expect_read(A_ERR, 0);
    end

    // Clear one bit of several
    proto_err = 3'b111;
    tick();
    proto_err = 0;
    apb_write(A_ERR, 32'h0000_0002);
    expect_read(A_ERR, 32'h5);
    apb_write(A_ERR, 32'h0);
    expect_read(A_ERR, 32'h5);

    // Interrupt follows enable and error bits one cycle later
    apb_write(A_CTRL, 32'h100 | ((32'd1 << NUM_HARTS) - 1));
    tick();
    check(m_irq, "irq with error and IRQ_EN");
    apb_write(A_ERR, 32'h7);
    tick();
    check(!m_irq, "irq after clearing ERR");

    // A new error in the clearing cycle survives
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = A_ERR;
    pwdata = 32'h7;
    tick();
    penable   = 1;
    proto_err = 3'b010;
    tick();
    psel = 0;
    penable = 0;
    proto_err = 0;
    expect_read(A_ERR, 32'h2);
    tick();
    check(m_irq, "irq after error that raced a clear");
    apb_write(A_CTRL, 32'h0);
    tick();
    check(!m_irq, "irq after IRQ_EN clear");
    end_test();
  endtask

  task automatic test_capture();
    logic [LINE_W-1:0] line;
    logic [43:0] byte_addr;
    int aborts[NUM_HARTS];
    int commits[NUM_HARTS];
    begin_test("capture and counters");
    do_reset();
    rng_state = 32'h00c0_ffee;
    for (int h = 0; h < NUM_HARTS; h++) begin
      aborts[h]  = 0;
      commits[h] = 0;
    end
    for (int round = 0; round < 40; round++) begin
      int h;
      h = int'(rnd() % NUM_HARTS);
      line = LINE_W'({rnd(), rnd()});
      byte_addr = {line, 6'd0};
      if (rnd() % 3 == 0) begin
        evt_commit[h] = 1;
        tick();
        evt_commit = 0;
        commits[h]++;
      end
      pulse_abort(h, 3'(1 + rnd() % 6), 8'(rnd()), line);
      aborts[h]++;
      expect_read(hart_reg(h, 'h00), {
                  16'd0, evt_code[h*CODE_W+:CODE_W], 5'd0, evt_cause[h*CAUSE_W+:CAUSE_W]});
      expect_read(hart_reg(h, 'h04), byte_addr[31:0]);
      expect_read(hart_reg(h, 'h08), {20'd0, byte_addr[43:32]});
      expect_read(hart_reg(h, 'h0C), aborts[h]);
      expect_read(hart_reg(h, 'h10), commits[h]);
    end

    // Both harts in one cycle, and a long burst of back-to-back events
    evt_abort  = '1;
    evt_commit = '1;
    for (int h = 0; h < NUM_HARTS; h++) begin
      evt_cause[h*CAUSE_W+:CAUSE_W] = 3'(h + 1);
      evt_code[h*CODE_W+:CODE_W] = 8'h0;
      evt_line[h*LINE_W+:LINE_W] = 38'h3f_ffff_fffe + LINE_W'(h);
    end
    tick(100);
    evt_abort  = 0;
    evt_commit = 0;
    for (int h = 0; h < NUM_HARTS; h++) begin
      aborts[h] += 100;
      commits[h] += 100;
      expect_read(hart_reg(h, 'h0C), aborts[h]);
      expect_read(hart_reg(h, 'h10), commits[h]);
      expect_read(hart_reg(h, 'h00), 32'(h + 1));
    end

    // Status reflects the harts
    for (int pattern = 0; pattern < (1 << (2 * NUM_HARTS)); pattern++) begin
      logic [31:0] expected;
      tx_active  = NUM_HARTS'(pattern);
      tx_aborted = NUM_HARTS'(pattern >> NUM_HARTS);
      expected   = 0;
      for (int h = 0; h < NUM_HARTS; h++) begin
        expected[h]   = tx_active[h];
        expected[4+h] = tx_aborted[h];
      end
      expect_read(A_STATUS, expected);
    end
    tx_active  = 0;
    tx_aborted = 0;

    // Read a count in the access cycle after an event in its setup cycle
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = hart_reg(0, 'h0C);
    evt_abort[0] = 1;
    tick();
    evt_abort = 0;
    penable = 1;
    #1;
    aborts[0]++;
    check(prdata == aborts[0], $sformatf("count read after a setup-cycle event %h, expected %h",
                                        prdata, aborts[0]));
    tick();
    quiet_inputs();
    expect_read(hart_reg(0, 'h0C), aborts[0]);
    end_test();
  endtask

  // Preload the counters near the top and count through the wrap
  task automatic test_wrap();
    begin_test("counter wrap");
    do_reset();
    @(negedge clk);
    dut.aborts_reg[31:0] = 32'hffff_fffe;
    dut.commits_reg[31:0] = 32'hffff_ffff;
    m_aborts[0] = 32'hffff_fffe;
    m_commits[0] = 32'hffff_ffff;
    @(posedge clk);
    #1;
    pulse_abort(0, 3'd1, 8'd0, '0);
    pulse_abort(0, 3'd1, 8'd0, '0);
    evt_commit[0] = 1;
    tick();
    evt_commit = 0;
    expect_read(hart_reg(0, 'h0C), 0);
    expect_read(hart_reg(0, 'h10), 0);
    end_test();
  endtask

  task automatic test_reset_traffic();
    logic [31:0] rdata;
    bit err;
    begin_test("reset in mid-traffic");
    do_reset();
    apb_write(A_SEED0, 32'h1111_2222);
    apb_write(A_CTRL, 32'h100);
    proto_err = 3'b100;
    pulse_abort(0, 3'd3, 8'h44, 38'h55);
    proto_err = 0;

    // Reset in the access phase of a write
    psel = 1;
    pwrite = 1;
    paddr = A_SEED1;
    pwdata = 32'hdead_beef;
    tick();
    penable = 1;
    rst_n = 0;
    evt_commit = '1;
    tick();
    quiet_inputs();
    rst_n = 1;

    // Access in the first cycle after reset
    apb_access(0, A_SEED1, 0, rdata, err);
    check(!err && rdata == SEED1_RESET, "SEED1 after reset");
    expect_read(A_SEED0, SEED0_RESET);
    expect_read(A_CTRL, (32'd1 << NUM_HARTS) - 1);
    expect_read(A_ERR, 0);
    expect_read(hart_reg(0, 'h00), 0);
    expect_read(hart_reg(0, 'h0C), 0);
    expect_read(hart_reg(0, 'h10), 0);
    check(!m_irq, "irq after reset");
    end_test();
  endtask

  // Access every register while reset is held
  // The first reset cycle reads SEED0 and SEED1 while they still hold the
  // written values, because the registers clear only at the next edge.
  task automatic test_access_in_reset();
    logic [ADDR_W-1:0] addrs[$];
    logic [31:0] rdata;
    bit err;
    begin_test("APB access in reset");
    do_reset();
    apb_write(A_SEED0, 32'h0bad_cafe);
    apb_write(A_SEED1, 32'h1234_5678);
    apb_write(A_CTRL, 32'h100);
    proto_err = 3'b011;
    pulse_abort(0, 3'd4, 8'h21, 38'h2_4680);
    proto_err = 0;
    check(m_irq, "irq before reset");

    // Start reset in the access phase of a read
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = A_SEED0;
    tick();
    penable = 1;
    rst_n = 0;
    tick();

    // Read and write the map back to back
    addrs = '{A_SEED1, A_ID, A_CTRL, A_STATUS, A_ERR, A_SEED0};
    for (int h = 0; h < NUM_HARTS; h++) begin
      for (int offset = 0; offset <= 'h10; offset += 4) addrs.push_back(hart_reg(h, offset));
    end
    foreach (addrs[i]) begin
      apb_access(0, addrs[i], 0, rdata, err);
      apb_access(1, addrs[i], ~32'(i), rdata, err);
    end
    quiet_inputs();
    rst_n = 1;

    // Nothing written in reset is kept
    apb_access(0, A_SEED0, 0, rdata, err);
    check(!err && rdata == SEED0_RESET, $sformatf("SEED0 after reset %h", rdata));
    expect_read(A_SEED1, SEED1_RESET);
    expect_read(A_CTRL, (32'd1 << NUM_HARTS) - 1);
    expect_read(A_ERR, 0);
    expect_read(hart_reg(0, 'h00), 0);
    expect_read(hart_reg(0, 'h0C), 0);
    end_test();
  endtask

  // Random APB traffic, events and errors against the model
  task automatic test_random(input int unsigned seed, input int transfers);
    logic [ADDR_W-1:0] addr;
    int start_checks;
    begin_test($sformatf("random seed %0d", seed));
    do_reset();
    rng_state = seed;
    start_checks = model_checks;
    for (int i = 0; i < transfers; i++) begin
      case (rnd() % 4)
        0: addr = ADDR_W'((rnd() % 8) * 4);
        1: addr = hart_reg(int'(rnd() % 2), int'((rnd() % 8) * 4));
        2: addr = ADDR_W'(rnd());
        default: addr = A_ERR;
      endcase
      psel = 1;
      penable = 0;
      pwrite = rnd() % 2 == 0;
      paddr = addr;
      pwdata = rnd();
      if (addr == A_CTRL && rnd() % 4 != 0) pwdata[NUM_HARTS-1:0] = '1;
      repeat (2) begin
        tx_active  = NUM_HARTS'(rnd());
        tx_aborted = NUM_HARTS'(rnd());
        evt_abort  = NUM_HARTS'(rnd() % 4 == 0 ? rnd() : 0);
        evt_commit = NUM_HARTS'(rnd() % 4 == 0 ? rnd() : 0);
        for (int h = 0; h < NUM_HARTS; h++) begin
          evt_cause[h*CAUSE_W+:CAUSE_W] = 3'(rnd());
          evt_code[h*CODE_W+:CODE_W] = 8'(rnd());
          evt_line[h*LINE_W+:LINE_W] = LINE_W'({rnd(), rnd()});
        end
        proto_err = rnd() % 8 == 0 ? 3'(rnd()) : 3'b0;
        tick();
        penable = 1;
      end
      penable = 0;
      if (rnd() % 3 == 0) begin
        psel = 0;
        tick();
      end
    end
    quiet_inputs();
    tick(2);
    check(model_checks - start_checks == transfers, "not every transfer was checked");
    end_test();
  endtask

  initial begin
    done = 0;
    passed = 0;
    failed = 0;
    errors = 0;
    model_checks = 0;
    rst_n = 0;
    quiet_inputs();
    wait (start);
    test_reset_values();
    test_access_types();
    test_slverr_sweep();
    test_err_w1c();
    test_capture();
    test_wrap();
    test_reset_traffic();
    test_access_in_reset();
    test_random(32'h0000_0001, 3000);
    test_random(32'h2468_ace0, 3000);
    done = 1;
  end

endmodule
