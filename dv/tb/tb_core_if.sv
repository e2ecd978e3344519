// Core port of one hart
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

interface tb_core_if (
    input logic clk,
    input logic rst_n
);
  logic                      ld_valid;
  logic                      ld_ready;
  logic [    `RBH_PA_W-1:0]  ld_addr;
  logic [    `RBH_BE_W-1:0]  ld_be;
  logic [  `RBH_CTAG_W-1:0]  ld_tag;
  logic                      ld_tx;
  logic                      ld_uc;
  logic                      ldr_valid;
  logic [  `RBH_CTAG_W-1:0]  ldr_tag;
  logic [  `RBH_DATA_W-1:0]  ldr_data;
  logic                      ldr_err;

  logic                      st_valid;
  logic                      st_ready;
  logic [    `RBH_PA_W-1:0]  st_addr;
  logic [    `RBH_BE_W-1:0]  st_be;
  logic [  `RBH_CTAG_W-1:0]  st_tag;
  logic [  `RBH_DATA_W-1:0]  st_data;
  logic                      st_tx;
  logic                      st_uc;
  logic                      str_valid;
  logic [  `RBH_CTAG_W-1:0]  str_tag;
  logic                      str_err;

  logic                      cmd_valid;
  logic                      cmd_ready;
  logic [   `RBH_CMD_W-1:0]  cmd_op;
  logic [  `RBH_CODE_W-1:0]  cmd_code;
  logic                      irq;

  logic                      evt_commit;
  logic                      evt_abort;
  logic [ `RBH_CAUSE_W-1:0]  evt_cause;
  logic [  `RBH_CODE_W-1:0]  evt_code;
  logic [  `RBH_LINE_W-1:0]  evt_addr;
endinterface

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
