// Directed port-level testbench
`include "rbh_defs.vh"

module tb_dir;

  // Testbench arithmetic mixes int, longint and field widths on purpose, and the model
  // state is updated with blocking assignments in clocked processes.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off PROCASSINIT */

`ifdef RBH_DIR_SMT2
  localparam int NH = 2;
`else
  localparam int NH = 1;
`endif

  localparam int PA = `RBH_PA_W;
  localparam int LW = `RBH_LINE_W;
  localparam int TW = `RBH_CTAG_W;
  localparam int DW = `RBH_DATA_W;
  localparam int BW = `RBH_BE_W;
  localparam int CDW = `RBH_CODE_W;
  localparam int CAW = `RBH_CAUSE_W;
  localparam int SNP_SLOTS = `RBH_SNP_CREDITS_DEF;
  localparam int RSP_SLOTS = `RBH_RSP_CREDITS_DEF;
  localparam int DAT_SLOTS = `RBH_RFB_BEATS_DEF;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cyc = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  // Core port
  logic [   NH-1:0] s_ld_valid = '0;
  wire  [   NH-1:0] s_ld_ready;
  logic [NH*PA-1:0] s_ld_addr = '0;
  logic [NH*BW-1:0] s_ld_be = '0;
  logic [NH*TW-1:0] s_ld_tag = '0;
  logic [   NH-1:0] s_ld_tx = '0;
  logic [   NH-1:0] s_ld_uc = '0;
  wire  [   NH-1:0] m_ldr_valid;
  wire  [NH*TW-1:0] m_ldr_tag;
  wire  [NH*DW-1:0] m_ldr_data;
  wire  [   NH-1:0] m_ldr_err;

  logic [   NH-1:0] s_st_valid = '0;
  wire  [   NH-1:0] s_st_ready;
  logic [NH*PA-1:0] s_st_addr = '0;
  logic [NH*BW-1:0] s_st_be = '0;
  logic [NH*TW-1:0] s_st_tag = '0;
  logic [NH*DW-1:0] s_st_data = '0;
  logic [   NH-1:0] s_st_tx = '0;
  logic [   NH-1:0] s_st_uc = '0;
  wire  [   NH-1:0] m_str_valid;
  wire  [NH*TW-1:0] m_str_tag;
  wire  [   NH-1:0] m_str_err;

  logic [    NH-1:0] s_cmd_valid = '0;
  wire  [    NH-1:0] s_cmd_ready;
  logic [  NH*2-1:0] s_cmd_op = '0;
  logic [NH*CDW-1:0] s_cmd_code = '0;
  logic [    NH-1:0] irq = '0;
  wire  [    NH-1:0] m_evt_commit;
  wire  [    NH-1:0] m_evt_abort;
  wire  [NH*CAW-1:0] m_evt_cause;
  wire  [NH*CDW-1:0] m_evt_code;
  wire  [ NH*LW-1:0] m_evt_addr;

  // Coherence port
  wire                        m_req_valid;
  wire  [`RBH_REQ_OP_W-1:0]   m_req_op;
  wire  [           LW-1:0]   m_req_addr;
  wire  [  `RBH_TXN_W-1:0]    m_req_txn;
  logic                       m_req_crd = 1'b0;
  logic                       s_snp_valid = 1'b0;
  logic [`RBH_SNP_OP_W-1:0]   s_snp_op = '0;
  logic [           LW-1:0]   s_snp_addr = '0;
  logic [`RBH_SNP_ID_W-1:0]   s_snp_id = '0;
  wire                        s_snp_crd;
  wire                        m_rsp_valid;
  wire  [`RBH_RSPO_OP_W-1:0]  m_rsp_op;
  wire  [`RBH_SNP_ID_W-1:0]   m_rsp_id;
  wire  [    `RBH_ST_W-1:0]   m_rsp_state;
  wire                        m_rsp_data;
  logic                       m_rsp_crd = 1'b0;
  logic                       s_rsp_valid = 1'b0;
  logic [`RBH_RSPI_OP_W-1:0]  s_rsp_op = '0;
  logic [  `RBH_TXN_W-1:0]    s_rsp_txn = '0;
  wire                        s_rsp_crd;
  wire                        m_dat_valid;
  wire                        m_dat_src;
  wire  [`RBH_SNP_ID_W-1:0]   m_dat_id;
  wire                        m_dat_beat;
  wire  [ `RBH_BEAT_W-1:0]    m_dat_data;
  logic                       m_dat_crd = 1'b0;
  logic                       s_dat_valid = 1'b0;
  logic [  `RBH_TXN_W-1:0]    s_dat_txn = '0;
  logic                       s_dat_beat = 1'b0;
  logic [    `RBH_ST_W-1:0]   s_dat_state = '0;
  logic [ `RBH_BEAT_W-1:0]    s_dat_data = '0;
  wire                        s_dat_crd;

  // APB
  logic                       s_apb_psel = 1'b0;
  logic                       s_apb_penable = 1'b0;
  logic                       s_apb_pwrite = 1'b0;
  logic [`RBH_APB_ADDR_W-1:0] s_apb_paddr = '0;
  logic [               31:0] s_apb_pwdata = '0;
  wire  [               31:0] s_apb_prdata;
  wire                        s_apb_pready;
  wire                        s_apb_pslverr;
  wire                        m_irq;

  // Design under test
`ifdef RBH_DIR_SMT2
  rbh_top_smt2 dut (.*);
`else
  rbh_top_st dut (.*);
`endif

  // Check bookkeeping
  int     passed = 0;
  int     failed = 0;
  string  test_name = "";
  int     seed = 1;
  longint watchdog = 3000000;
  bit     trace = 1'b0;

  function automatic void pass_check();
    passed++;
  endfunction

  function automatic void fail_check(string msg);
    failed++;
    $display("ERROR [%0d] %s", cyc, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    if (ok) passed++;
    else fail_check(msg);
  endfunction

  function automatic void measure(string name, string value, string target, bit ok);
    $display("MEASURE %s %s %s %s", name, value, target, ok ? "PASS" : "FAIL");
    check(ok, $sformatf("target %s missed: %s against %s", name, value, target));
  endfunction

  function automatic void finish_run();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "test %s failed", test_name);
    $finish;
  endfunction

  // Stop a hung test
  always @(posedge clk) begin
    if (cyc > watchdog) begin
      fail_check($sformatf("watchdog expired after %0d cycles", watchdog));
      finish_run();
    end
  end

  `include "dir_data.svh"
  `include "dir_core.svh"
  `include "dir_home.svh"
  `include "dir_apb.svh"
  `include "dir_util.svh"
  `include "dir_tests_target.svh"
  `include "dir_tests_corner.svh"
  `include "dir_tests_misc.svh"
  `include "dir_tests_coherence.svh"
  `include "dir_tests_txn.svh"
  `include "dir_tests_smt2.svh"
  `include "dir_tests_model.svh"
  `include "dir_tests_race.svh"
  `include "dir_tests_turns.svh"
  `include "dir_tests_pair.svh"
  `include "dir_tests_gaps.svh"
  `include "dir_tests_stport.svh"
  `include "dir_tests_review.svh"
  `include "dir_tests_open.svh"
  `include "dir_tests_mutants.svh"
  `include "dir_tests_hold.svh"
  `include "dir_tests_order.svh"
  `include "dir_tests_wake.svh"
  `include "dir_trace.svh"

  // Pick the test
  bit started = 1'b0;
  bit known = 1'b0;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "load_hit_latency";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("watchdog=%d", watchdog));
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("test %s seed %0d harts %0d", test_name, seed, NH);
    started = 1'b1;
    #1;
    if (!known) begin
      fail_check($sformatf("unknown test %s", test_name));
      finish_run();
    end
  end

  // Run each test in its own process to keep the generated code small
  `define DIR_TEST(name) \
    initial begin \
      wait (started); \
      if (test_name == `"name`") begin \
        known = 1'b1; \
        test_``name(); \
        $display("test %s done", test_name); \
        finish_run(); \
      end \
    end

  `DIR_TEST(load_hit_latency)
  `DIR_TEST(measure_throughput)
  `DIR_TEST(store_byte_burst)
  `DIR_TEST(store_strided_rate)
  `DIR_TEST(measure_abort_latency)
  `DIR_TEST(measure_commit_latency)
  `DIR_TEST(measure_snoop_bound)
  `DIR_TEST(measure_sig_false_conflicts)
  `DIR_TEST(snoop_commit_cycle)
  `DIR_TEST(tx_refill_after_abort)
  `DIR_TEST(snoop_clean_copy_race)
  `DIR_TEST(tx_capacity_abort)
  `DIR_TEST(snoop_signature_shared)
  `DIR_TEST(snoop_after_commit_stale_copy)
  `DIR_TEST(two_misses_one_set)
  `DIR_TEST(upgrade_wake_order)
  `DIR_TEST(upgrade_lost_copy)
  `DIR_TEST(secondary_miss_overflow)
  `DIR_TEST(all_mshrs_busy)
  `DIR_TEST(random_credit_starvation)
  `DIR_TEST(tx_aborted_state_drop)
  `DIR_TEST(tx_smb_plain_then_tx)
  `DIR_TEST(snoop_absent_wbuf_data)
  `DIR_TEST(tx_port_hold_commit)
  `DIR_TEST(tx_port_hold_abort)
  `DIR_TEST(tx_wbuf_reservation)
  `DIR_TEST(reset_mid_traffic)
  `DIR_TEST(reset_first_cycle)
  `DIR_TEST(apb_abort_registers)
  `DIR_TEST(apb_register_map)
  `DIR_TEST(apb_err_irq)
  `include "dir_tests_cover.svh"
  `include "dir_tests_formal.svh"
  `include "dir_tests_race2.svh"
  `include "dir_tests_cover2.svh"
  `include "dir_tests_both.svh"
  `include "dir_tests_edges.svh"
  `include "dir_tests_edges2.svh"
  `include "dir_tests_wbfull.svh"
  `include "dir_tests_gap.svh"
  `include "dir_tests_f12.svh"
  `include "dir_tests_snoopbound.svh"
  `include "dir_tests_spec.svh"
  `include "dir_tests_release.svh"
  `include "dir_tests_yield.svh"
  `include "dir_tests_yield2.svh"
  `include "dir_tests_mshrfix.svh"
  `include "dir_tests_endorder.svh"
  `include "dir_tests_forward.svh"
  `include "dir_tests_plain.svh"
  `include "dir_tests_rates.svh"
  `include "dir_tests_samedw.svh"
  `include "dir_tests_chain.svh"
  `include "dir_tests_bounce.svh"
  `include "dir_tests_bound.svh"
  `include "dir_tests_rank.svh"
  `include "dir_tests_reuse.svh"
  `DIR_TEST(apb_seed_change)
  `DIR_TEST(eviction_cancel_on_hit)
  `DIR_TEST(snoop_store_same_cycle)
  `DIR_TEST(snoop_load_same_cycle)
  `DIR_TEST(snoop_abort_cycle)
  `DIR_TEST(proto_err_snoop_compack)
  `DIR_TEST(tx_command_matrix)
  `DIR_TEST(tx_abort_priority)
  `DIR_TEST(tx_abort_discards_outstanding)
  `DIR_TEST(woken_line_own_abort)
  `DIR_TEST(smb_stale_way)
  `DIR_TEST(same_dw_pairs)
  `DIR_TEST(sixteen_misses_back_to_back)
  `DIR_TEST(model_stale_clean_copy)
  `DIR_TEST(model_upgrade_lost_before_send)
  `DIR_TEST(model_store_passes_replayed_load)
  `DIR_TEST(model_woken_store_passes_load)
  `DIR_TEST(model_clean_copy_after_abort)
  `DIR_TEST(tx_commit_with_store)
  `DIR_TEST(tx_clean_copy_push)
  `DIR_TEST(credit_grants)
  `DIR_TEST(snoop_event_cycle_sets)
  `DIR_TEST(reset_in_flight)
  `DIR_TEST(tx_abort_store_in_pipe)
  `DIR_TEST(turn_taking_throughput)
  `DIR_TEST(load_hit_under_miss)
  `DIR_TEST(store_wake_throughput)
  `DIR_TEST(store_hold_retry_throughput)
  `DIR_TEST(proto_err_dat_late_beat)
  `DIR_TEST(miss_refill_interleave)
  `DIR_TEST(wb_ack_before_data)
  `DIR_TEST(upgrade_grant_then_data)
  `DIR_TEST(upgrade_grant_twice)
  `DIR_TEST(upgrade_grant_with_data)
  `DIR_TEST(held_store_order)
  `DIR_TEST(clean_copy_held_load)
  `DIR_TEST(hold_commit_allocation)
  `DIR_TEST(hold_retry_wake_storm)
  `DIR_TEST(held_load_pair_order)
  `DIR_TEST(clean_copy_eviction_order)
  `DIR_TEST(woken_store_abort)

`ifdef RBH_DIR_SMT2
  `DIR_TEST(smt2_same_line_stores)
  `DIR_TEST(smt2_same_cycle_load_store)
  `DIR_TEST(smt2_signature_store_hit)
  `DIR_TEST(smt2_round_robin)
  `DIR_TEST(smt2_woken_line_invalid)
  `DIR_TEST(smt2_same_line_store_states)
  `DIR_TEST(smt2_same_cycle_stores)
  `DIR_TEST(smt2_skid_order)
  `DIR_TEST(smt2_skid_abort)
  `DIR_TEST(smt2_skid_commit)
  `DIR_TEST(smt2_commit_latency_skid)
  `DIR_TEST(smt2_skid_snoop)
  `DIR_TEST(smt2_skid_reset)
  `DIR_TEST(smt2_pair_set_stores)
  `DIR_TEST(smt2_pair_commit_stores)
  `DIR_TEST(smt2_pair_commit_window)
  `DIR_TEST(smt2_pair_last_slot)
  `DIR_TEST(smt2_pair_both_read)
  `DIR_TEST(smt2_pair_commit_miss)
  `DIR_TEST(smt2_skid_uncacheable)
  `DIR_TEST(smt2_load_passes_parked_store)
  `DIR_TEST(smt2_replayed_load_order)
  `DIR_TEST(smt2_pair_commit_miss_commit)
  `DIR_TEST(smt2_access_in_commit_cycle)
  `DIR_TEST(smt2_hold_commit_other_store)
  `DIR_TEST(smt2_skid_commit_events)
`else
  initial begin
    wait (started);
    if (test_name inside {"smt2_same_line_stores", "smt2_same_cycle_load_store", "smt2_signature_store_hit",
                          "smt2_round_robin", "smt2_woken_line_invalid", "smt2_same_line_store_states",
                          "smt2_same_cycle_stores", "smt2_skid_order", "smt2_skid_abort", "smt2_skid_commit", "smt2_commit_latency_skid",
                          "smt2_skid_snoop", "smt2_skid_reset", "smt2_pair_set_stores", "smt2_pair_commit_stores",
                          "smt2_pair_commit_window", "smt2_pair_last_slot", "smt2_pair_both_read",
                          "smt2_pair_commit_miss", "smt2_skid_uncacheable",
                          "smt2_load_passes_parked_store", "smt2_replayed_load_order",
                          "smt2_pair_commit_miss_commit", "smt2_access_in_commit_cycle",
                          "smt2_hold_commit_other_store", "smt2_skid_commit_events",
                          "smt2_snoop_both_harts", "smt2_capacity_both_harts", "smt2_hart_registers", "smt2_seed_per_hart",
                          "smt2_snoop_commit_pair", "smt2_plain_store_before_tbegin_skid",
                          "smt2_plain_store_tbegin_both_harts", "smt2_plain_store_tbegin_skid_sweep"}) begin
      known = 1'b1;
      fail_check($sformatf("test %s needs the two-hart build", test_name));
      finish_run();
    end
  end
`endif

endmodule
