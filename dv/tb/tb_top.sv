// Ribadeo-HTM top-level testbench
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

module tb_top;
  import tb_pkg::*;
  import tb_core_pkg::*;

`ifdef RBH_TB_SMT2
  localparam int HARTS = 2;
`else
  localparam int HARTS = 1;
`endif
  localparam int PORTS = 4;

  logic clk = 0;
  logic rst_n = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Coherence channels, caches on ports 0 and 1, agents on 2 and 3
  wire [PORTS-1:0]                           req_valid;
  wire [PORTS-1:0][  `RBH_REQ_OP_W-1:0]      req_op;
  wire [PORTS-1:0][    `RBH_LINE_W-1:0]      req_addr;
  wire [PORTS-1:0][     `RBH_TXN_W-1:0]      req_txn;
  wire [PORTS-1:0]                           req_crd;
  wire [PORTS-1:0]                           snp_valid;
  wire [PORTS-1:0][  `RBH_SNP_OP_W-1:0]      snp_op;
  wire [PORTS-1:0][    `RBH_LINE_W-1:0]      snp_addr;
  wire [PORTS-1:0][  `RBH_SNP_ID_W-1:0]      snp_id;
  wire [PORTS-1:0]                           snp_crd;
  wire [PORTS-1:0]                           rsp_valid;
  wire [PORTS-1:0][ `RBH_RSPO_OP_W-1:0]      rsp_op;
  wire [PORTS-1:0][  `RBH_SNP_ID_W-1:0]      rsp_id;
  wire [PORTS-1:0][      `RBH_ST_W-1:0]      rsp_state;
  wire [PORTS-1:0]                           rsp_data;
  wire [PORTS-1:0]                           rsp_crd;
  wire [PORTS-1:0]                           rspi_valid;
  wire [PORTS-1:0][ `RBH_RSPI_OP_W-1:0]      rspi_op;
  wire [PORTS-1:0][     `RBH_TXN_W-1:0]      rspi_txn;
  wire [PORTS-1:0]                           rspi_crd;
  wire [PORTS-1:0]                           dat_valid;
  wire [PORTS-1:0]                           dat_src;
  wire [PORTS-1:0][  `RBH_SNP_ID_W-1:0]      dat_id;
  wire [PORTS-1:0]                           dat_beat;
  wire [PORTS-1:0][    `RBH_BEAT_W-1:0]      dat_data;
  wire [PORTS-1:0]                           dat_crd;
  wire [PORTS-1:0]                           dati_valid;
  wire [PORTS-1:0][     `RBH_TXN_W-1:0]      dati_txn;
  wire [PORTS-1:0]                           dati_beat;
  wire [PORTS-1:0][      `RBH_ST_W-1:0]      dati_state;
  wire [PORTS-1:0][    `RBH_BEAT_W-1:0]      dati_data;
  wire [PORTS-1:0]                           dati_crd;

  // APB per cache
  logic        apb_psel   [2];
  logic        apb_penable[2];
  logic        apb_pwrite [2];
  logic [11:0] apb_paddr  [2];
  logic [31:0] apb_pwdata [2];
  wire  [31:0] apb_prdata [2];
  wire         apb_pready [2];
  wire         apb_pslverr[2];
  wire         cache_irq  [2];

  // Core ports, one interface per hart
  wire [HARTS-1:0]                  c_ld_valid  [2];
  wire [HARTS-1:0]                  c_ld_ready  [2];
  wire [HARTS*`RBH_PA_W-1:0]        c_ld_addr   [2];
  wire [HARTS*`RBH_BE_W-1:0]        c_ld_be     [2];
  wire [HARTS*`RBH_CTAG_W-1:0]      c_ld_tag    [2];
  wire [HARTS-1:0]                  c_ld_tx     [2];
  wire [HARTS-1:0]                  c_ld_uc     [2];
  wire [HARTS-1:0]                  c_ldr_valid [2];
  wire [HARTS*`RBH_CTAG_W-1:0]      c_ldr_tag   [2];
  wire [HARTS*`RBH_DATA_W-1:0]      c_ldr_data  [2];
  wire [HARTS-1:0]                  c_ldr_err   [2];
  wire [HARTS-1:0]                  c_st_valid  [2];
  wire [HARTS-1:0]                  c_st_ready  [2];
  wire [HARTS*`RBH_PA_W-1:0]        c_st_addr   [2];
  wire [HARTS*`RBH_BE_W-1:0]        c_st_be     [2];
  wire [HARTS*`RBH_CTAG_W-1:0]      c_st_tag    [2];
  wire [HARTS*`RBH_DATA_W-1:0]      c_st_data   [2];
  wire [HARTS-1:0]                  c_st_tx     [2];
  wire [HARTS-1:0]                  c_st_uc     [2];
  wire [HARTS-1:0]                  c_str_valid [2];
  wire [HARTS*`RBH_CTAG_W-1:0]      c_str_tag   [2];
  wire [HARTS-1:0]                  c_str_err   [2];
  wire [HARTS-1:0]                  c_cmd_valid [2];
  wire [HARTS-1:0]                  c_cmd_ready [2];
  wire [HARTS*`RBH_CMD_W-1:0]       c_cmd_op    [2];
  wire [HARTS*`RBH_CODE_W-1:0]      c_cmd_code  [2];
  wire [HARTS-1:0]                  c_irq       [2];
  wire [HARTS-1:0]                  c_evt_commit[2];
  wire [HARTS-1:0]                  c_evt_abort [2];
  wire [HARTS*`RBH_CAUSE_W-1:0]     c_evt_cause [2];
  wire [HARTS*`RBH_CODE_W-1:0]      c_evt_code  [2];
  wire [HARTS*`RBH_LINE_W-1:0]      c_evt_addr  [2];

  virtual tb_core_if core_ports[4];
  tb_core cores[4];

  for (genvar c = 0; c < 2; c++) begin : gen_cache
    for (genvar h = 0; h < HARTS; h++) begin : gen_hart
      tb_core_if port (
          .clk  (clk),
          .rst_n(rst_n)
      );

      assign c_ld_valid[c][h] = port.ld_valid;
      assign c_ld_addr[c][h*`RBH_PA_W+:`RBH_PA_W] = port.ld_addr;
      assign c_ld_be[c][h*`RBH_BE_W+:`RBH_BE_W] = port.ld_be;
      assign c_ld_tag[c][h*`RBH_CTAG_W+:`RBH_CTAG_W] = port.ld_tag;
      assign c_ld_tx[c][h] = port.ld_tx;
      assign c_ld_uc[c][h] = port.ld_uc;
      assign c_st_valid[c][h] = port.st_valid;
      assign c_st_addr[c][h*`RBH_PA_W+:`RBH_PA_W] = port.st_addr;
      assign c_st_be[c][h*`RBH_BE_W+:`RBH_BE_W] = port.st_be;
      assign c_st_tag[c][h*`RBH_CTAG_W+:`RBH_CTAG_W] = port.st_tag;
      assign c_st_data[c][h*`RBH_DATA_W+:`RBH_DATA_W] = port.st_data;
      assign c_st_tx[c][h] = port.st_tx;
      assign c_st_uc[c][h] = port.st_uc;
      assign c_cmd_valid[c][h] = port.cmd_valid;
      assign c_cmd_op[c][h*`RBH_CMD_W+:`RBH_CMD_W] = port.cmd_op;
      assign c_cmd_code[c][h*`RBH_CODE_W+:`RBH_CODE_W] = port.cmd_code;
      assign c_irq[c][h] = port.irq;

      assign port.ld_ready = c_ld_ready[c][h];
      assign port.ldr_valid = c_ldr_valid[c][h];
      assign port.ldr_tag = c_ldr_tag[c][h*`RBH_CTAG_W+:`RBH_CTAG_W];
      assign port.ldr_data = c_ldr_data[c][h*`RBH_DATA_W+:`RBH_DATA_W];
      assign port.ldr_err = c_ldr_err[c][h];
      assign port.st_ready = c_st_ready[c][h];
      assign port.str_valid = c_str_valid[c][h];
      assign port.str_tag = c_str_tag[c][h*`RBH_CTAG_W+:`RBH_CTAG_W];
      assign port.str_err = c_str_err[c][h];
      assign port.cmd_ready = c_cmd_ready[c][h];
      assign port.evt_commit = c_evt_commit[c][h];
      assign port.evt_abort = c_evt_abort[c][h];
      assign port.evt_cause = c_evt_cause[c][h*`RBH_CAUSE_W+:`RBH_CAUSE_W];
      assign port.evt_code = c_evt_code[c][h*`RBH_CODE_W+:`RBH_CODE_W];
      assign port.evt_addr = c_evt_addr[c][h*`RBH_LINE_W+:`RBH_LINE_W];

      initial begin
        port.ld_valid = 0;
        port.st_valid = 0;
        port.cmd_valid = 0;
        port.irq = 0;
        port.ld_addr = 0;
        port.ld_be = 0;
        port.ld_tag = 0;
        port.ld_tx = 0;
        port.ld_uc = 0;
        port.st_addr = 0;
        port.st_be = 0;
        port.st_tag = 0;
        port.st_data = 0;
        port.st_tx = 0;
        port.st_uc = 0;
        port.cmd_op = 0;
        port.cmd_code = 0;
        core_ports[c*2+h] = port;
      end
    end

`ifdef RBH_TB_SMT2
    rbh_top_smt2 u_cache (
`else
    rbh_top_st u_cache (
`endif
        .clk          (clk),
        .rst_n        (rst_n),
        .s_ld_valid   (c_ld_valid[c]),
        .s_ld_ready   (c_ld_ready[c]),
        .s_ld_addr    (c_ld_addr[c]),
        .s_ld_be      (c_ld_be[c]),
        .s_ld_tag     (c_ld_tag[c]),
        .s_ld_tx      (c_ld_tx[c]),
        .s_ld_uc      (c_ld_uc[c]),
        .m_ldr_valid  (c_ldr_valid[c]),
        .m_ldr_tag    (c_ldr_tag[c]),
        .m_ldr_data   (c_ldr_data[c]),
        .m_ldr_err    (c_ldr_err[c]),
        .s_st_valid   (c_st_valid[c]),
        .s_st_ready   (c_st_ready[c]),
        .s_st_addr    (c_st_addr[c]),
        .s_st_be      (c_st_be[c]),
        .s_st_tag     (c_st_tag[c]),
        .s_st_data    (c_st_data[c]),
        .s_st_tx      (c_st_tx[c]),
        .s_st_uc      (c_st_uc[c]),
        .m_str_valid  (c_str_valid[c]),
        .m_str_tag    (c_str_tag[c]),
        .m_str_err    (c_str_err[c]),
        .s_cmd_valid  (c_cmd_valid[c]),
        .s_cmd_ready  (c_cmd_ready[c]),
        .s_cmd_op     (c_cmd_op[c]),
        .s_cmd_code   (c_cmd_code[c]),
        .irq          (c_irq[c]),
        .m_evt_commit (c_evt_commit[c]),
        .m_evt_abort  (c_evt_abort[c]),
        .m_evt_cause  (c_evt_cause[c]),
        .m_evt_code   (c_evt_code[c]),
        .m_evt_addr   (c_evt_addr[c]),
        .m_req_valid  (req_valid[c]),
        .m_req_op     (req_op[c]),
        .m_req_addr   (req_addr[c]),
        .m_req_txn    (req_txn[c]),
        .m_req_crd    (req_crd[c]),
        .s_snp_valid  (snp_valid[c]),
        .s_snp_op     (snp_op[c]),
        .s_snp_addr   (snp_addr[c]),
        .s_snp_id     (snp_id[c]),
        .s_snp_crd    (snp_crd[c]),
        .m_rsp_valid  (rsp_valid[c]),
        .m_rsp_op     (rsp_op[c]),
        .m_rsp_id     (rsp_id[c]),
        .m_rsp_state  (rsp_state[c]),
        .m_rsp_data   (rsp_data[c]),
        .m_rsp_crd    (rsp_crd[c]),
        .s_rsp_valid  (rspi_valid[c]),
        .s_rsp_op     (rspi_op[c]),
        .s_rsp_txn    (rspi_txn[c]),
        .s_rsp_crd    (rspi_crd[c]),
        .m_dat_valid  (dat_valid[c]),
        .m_dat_src    (dat_src[c]),
        .m_dat_id     (dat_id[c]),
        .m_dat_beat   (dat_beat[c]),
        .m_dat_data   (dat_data[c]),
        .m_dat_crd    (dat_crd[c]),
        .s_dat_valid  (dati_valid[c]),
        .s_dat_txn    (dati_txn[c]),
        .s_dat_beat   (dati_beat[c]),
        .s_dat_state  (dati_state[c]),
        .s_dat_data   (dati_data[c]),
        .s_dat_crd    (dati_crd[c]),
        .s_apb_psel   (apb_psel[c]),
        .s_apb_penable(apb_penable[c]),
        .s_apb_pwrite (apb_pwrite[c]),
        .s_apb_paddr  (apb_paddr[c]),
        .s_apb_pwdata (apb_pwdata[c]),
        .s_apb_prdata (apb_prdata[c]),
        .s_apb_pready (apb_pready[c]),
        .s_apb_pslverr(apb_pslverr[c]),
        .m_irq        (cache_irq[c])
    );
  end

  for (genvar a = 0; a < 2; a++) begin : gen_agent
    tb_agent #(
        .SOURCE(AGENT_SOURCE + a)
    ) u_agent (
        .clk       (clk),
        .rst_n     (rst_n),
        .req_valid (req_valid[2+a]),
        .req_op    (req_op[2+a]),
        .req_addr  (req_addr[2+a]),
        .req_txn   (req_txn[2+a]),
        .req_crd   (req_crd[2+a]),
        .snp_valid (snp_valid[2+a]),
        .snp_op    (snp_op[2+a]),
        .snp_addr  (snp_addr[2+a]),
        .snp_id    (snp_id[2+a]),
        .snp_crd   (snp_crd[2+a]),
        .rsp_valid (rsp_valid[2+a]),
        .rsp_op    (rsp_op[2+a]),
        .rsp_id    (rsp_id[2+a]),
        .rsp_state (rsp_state[2+a]),
        .rsp_data  (rsp_data[2+a]),
        .rsp_crd   (rsp_crd[2+a]),
        .rspi_valid(rspi_valid[2+a]),
        .rspi_op   (rspi_op[2+a]),
        .rspi_txn  (rspi_txn[2+a]),
        .rspi_crd  (rspi_crd[2+a]),
        .dat_valid (dat_valid[2+a]),
        .dat_src   (dat_src[2+a]),
        .dat_id    (dat_id[2+a]),
        .dat_beat  (dat_beat[2+a]),
        .dat_data  (dat_data[2+a]),
        .dat_crd   (dat_crd[2+a]),
        .dati_valid(dati_valid[2+a]),
        .dati_txn  (dati_txn[2+a]),
        .dati_beat (dati_beat[2+a]),
        .dati_state(dati_state[2+a]),
        .dati_data (dati_data[2+a]),
        .dati_crd  (dati_crd[2+a])
    );
  end

  tb_home #(
      .PORTS(PORTS)
  ) u_home (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (req_valid),
      .req_op    (req_op),
      .req_addr  (req_addr),
      .req_txn   (req_txn),
      .req_crd   (req_crd),
      .snp_valid (snp_valid),
      .snp_op    (snp_op),
      .snp_addr  (snp_addr),
      .snp_id    (snp_id),
      .snp_crd   (snp_crd),
      .rsp_valid (rsp_valid),
      .rsp_op    (rsp_op),
      .rsp_id    (rsp_id),
      .rsp_state (rsp_state),
      .rsp_data  (rsp_data),
      .rsp_crd   (rsp_crd),
      .rspi_valid(rspi_valid),
      .rspi_op   (rspi_op),
      .rspi_txn  (rspi_txn),
      .rspi_crd  (rspi_crd),
      .dat_valid (dat_valid),
      .dat_src   (dat_src),
      .dat_id    (dat_id),
      .dat_beat  (dat_beat),
      .dat_data  (dat_data),
      .dat_crd   (dat_crd),
      .dati_valid(dati_valid),
      .dati_txn  (dati_txn),
      .dati_beat (dati_beat),
      .dati_state(dati_state),
      .dati_data (dati_data),
      .dati_crd  (dati_crd)
  );

  // Sample the core ports at the rising edge, drive them at the falling edge
  always @(posedge clk) begin
    foreach (cores[i]) if (cores[i] != null) cores[i].sample();
    if (HARTS == 2)
      for (int c = 0; c < 2; c++)
        if (cores[c*2] != null && cores[c*2+1] != null) cores[c*2].assign_entries(cores[c*2+1]);
  end

  always @(negedge clk) begin
    foreach (cores[i]) if (cores[i] != null) cores[i].drive();
  end

  string test_name;
  int seed;
  longint watchdog;

  // Port monitors and measurements
  `include "tb_monitor.svh"

  // Directed, random and measurement tests
  `include "tb_tests.svh"

  initial begin
    for (int c = 0; c < 2; c++) begin
      apb_psel[c] = 0;
      apb_penable[c] = 0;
      apb_pwrite[c] = 0;
      apb_paddr[c] = 0;
      apb_pwdata[c] = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 400000;
    #1;
    for (int c = 0; c < 2; c++) begin
      for (int h = 0; h < HARTS; h++) begin
        cores[c*2+h] = new(core_ports[c*2+h], c * 2 + h, $sformatf("core%0d.%0d", c, h));
        cores[c*2+h].set_seed(64'(seed));
        cores[c*2+h].debug = $test$plusargs("debug");
      end
    end
    u_home.set_seed(64'(seed));
    gen_agent[0].u_agent.set_seed(64'(seed));
    gen_agent[1].u_agent.set_seed(64'(seed));
    note($sformatf("test %s seed %0d harts %0d", test_name, seed, HARTS));
    run_test(test_name);
    end_test();
  end

  initial begin
    wait (cycle >= watchdog);
    fail($sformatf("watchdog expired after %0d cycles", watchdog));
    u_home.dump();
    end_test();
  end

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
