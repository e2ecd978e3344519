// Port monitors

  // Snoop timing per cache
  longint snoop_accept_edge[2][64];
  int snoop_latency_max[2];
  int snoop_beat_latency_max[2];
  int snoop_answers[2];
  int snoop_beats_seen[2][64];
  bit snoop_bound_check = 0;

  // Credits that each cache holds for RSP out and DAT out, and the snoops that lacked them
  int rsp_credits_held[2];
  int dat_credits_held[2];
  bit snoop_open[2][64];
  bit snoop_answered_seen[2][64];
  bit snoop_short[2][64];
  int snoops_bounded[2];
  int snoops_excused[2];
  int snoop_bounded_latency_max[2];
  int snoop_bounded_beat_max[2];
  bit port_checks = 1;

  // The first cycle of a reset is checked only where a test asks for it
  bit reset_first_strict = 0;
  logic rst_n_last = 1;
  bit reset_checked;

  always @(posedge clk) rst_n_last <= rst_n;
  assign reset_checked = port_checks && !rst_n && (reset_first_strict || !rst_n_last);

  // Credit pulses after the last reset
  longint reset_release;
  int credit_pulses[2][3];
  bit credit_check_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_release = cycle + 1;
      credit_check_done = 0;
      for (int c = 0; c < 2; c++) for (int k = 0; k < 3; k++) credit_pulses[c][k] = 0;
      for (int c = 0; c < 2; c++) begin
        rsp_credits_held[c] = 0;
        dat_credits_held[c] = 0;
        for (int s = 0; s < 64; s++) snoop_open[c][s] = 0;
      end
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (snp_crd[c]) credit_pulses[c][0]++;
        if (rspi_crd[c]) credit_pulses[c][1]++;
        if (dati_crd[c]) credit_pulses[c][2]++;
        if (rsp_crd[c]) rsp_credits_held[c]++;
        if (dat_crd[c]) dat_credits_held[c]++;
        if (rsp_valid[c]) rsp_credits_held[c]--;
        if (dat_valid[c]) dat_credits_held[c]--;
        if (snp_valid[c]) begin
          snoop_accept_edge[c][snp_id[c]] = cycle;
          snoop_beats_seen[c][snp_id[c]] = 0;
          snoop_open[c][snp_id[c]] = 1;
          snoop_answered_seen[c][snp_id[c]] = 0;
          snoop_short[c][snp_id[c]] = 0;
        end

        // The bound holds only while the home keeps one RSP and two DAT credits available
        if (snoop_bound_check && rsp_valid[c] && rsp_op[c] == `RBH_RSPO_SNP_RESP)
          snoop_bound_close(c, int'(rsp_id[c]), 1, rsp_data[c]);
        if (snoop_bound_check && dat_valid[c] && dat_src[c] == `RBH_DATO_SRC_SNP && dat_beat[c])
          snoop_bound_close(c, int'(dat_id[c]), 0, 0);
        for (int s = 0; s < 64; s++)
          if (snoop_open[c][s] && ((!snoop_answered_seen[c][s] && rsp_credits_held[c] < 1) ||
                                   dat_credits_held[c] < 2))
            snoop_short[c][s] = 1;

        if (rsp_valid[c] && rsp_op[c] == `RBH_RSPO_SNP_RESP) begin
          automatic int latency = int'(cycle - snoop_accept_edge[c][rsp_id[c]]);
          snoop_answers[c]++;
          if (latency > snoop_latency_max[c]) snoop_latency_max[c] = latency;
        end
        if (dat_valid[c] && dat_src[c] == `RBH_DATO_SRC_SNP && dat_beat[c]) begin
          automatic int latency = int'(cycle - snoop_accept_edge[c][dat_id[c]]);
          if (latency > snoop_beat_latency_max[c]) snoop_beat_latency_max[c] = latency;
        end
      end
      if (port_checks && !credit_check_done && cycle == reset_release + 8) begin
        credit_check_done = 1;
        for (int c = 0; c < 2; c++) begin
          expect_true(credit_pulses[c][0] >= `RBH_SNP_CREDITS_DEF,
                      $sformatf("cache %0d: %0d SNP credits within 8 cycles of reset", c,
                                credit_pulses[c][0]));
          expect_true(credit_pulses[c][1] >= `RBH_RSP_CREDITS_DEF,
                      $sformatf("cache %0d: %0d RSP credits within 8 cycles of reset", c,
                                credit_pulses[c][1]));
          expect_true(credit_pulses[c][2] >= `RBH_RFB_BEATS_DEF,
                      $sformatf("cache %0d: %0d DAT credits within 8 cycles of reset", c,
                                credit_pulses[c][2]));
        end
      end
    end
  end

  // Check the SnpResp or the last data beat of a snoop against its bound
  function automatic void snoop_bound_close(int c, int id, bit response, bit with_data);
    int latency = int'(cycle - snoop_accept_edge[c][id]);
    int bound = response ? 12 : 14;
    if (!snoop_short[c][id]) begin
      if (response && latency > snoop_bounded_latency_max[c])
        snoop_bounded_latency_max[c] = latency;
      if (!response && latency > snoop_bounded_beat_max[c]) snoop_bounded_beat_max[c] = latency;
      if (latency > bound)
        fail($sformatf("cache %0d: %s of snoop %0d came %0d cycles after its acceptance, bound %0d",
                       c, response ? "SnpResp" : "last data beat", id, latency, bound));
      else pass();
    end
    if (response) snoop_answered_seen[c][id] = 1;
    if (response && with_data) return;
    if (snoop_short[c][id]) snoops_excused[c]++;
    else snoops_bounded[c]++;
    snoop_open[c][id] = 0;
  endfunction

  // Outputs while reset is asserted
  for (genvar c = 0; c < 2; c++) begin : gen_reset_check
    assert property (@(posedge clk) reset_checked |-> c_ld_ready[c] == 0 && c_st_ready[c] == 0 &&
                     c_cmd_ready[c] == 0)
    else fail($sformatf("cache %0d: core ready high in reset", c));
    assert property (@(posedge clk) reset_checked |-> !snp_crd[c] && !rspi_crd[c] && !dati_crd[c])
    else fail($sformatf("cache %0d: credit pulse in reset", c));
    assert property (@(posedge clk) reset_checked |-> c_ldr_valid[c] == 0 && c_str_valid[c] == 0 &&
                     c_evt_commit[c] == 0 && c_evt_abort[c] == 0)
    else
      fail($sformatf("cache %0d: core response or event in reset (ldr %b str %b commit %b abort %b)",
                     c, c_ldr_valid[c], c_str_valid[c], c_evt_commit[c], c_evt_abort[c]));
    assert property (@(posedge clk) reset_checked |-> !req_valid[c] && !rsp_valid[c] && !dat_valid[c] &&
                     !cache_irq[c])
    else
      fail($sformatf("cache %0d: coherence valid or irq in reset (req %b rsp %b dat %b irq %b)", c,
                     req_valid[c], rsp_valid[c], dat_valid[c], cache_irq[c]));
  end

  // Give the PSLVERR that the register map asks of an access
  function automatic bit apb_error_expected(bit write, bit [11:0] addr);
    int hart;
    int offset;
    if (addr[1:0] != 2'b00) return 1;

    // Common registers, ID and STATUS read-only
    if (addr <= 12'h014) return write && (addr == 12'h000 || addr == 12'h008);

    // Per-hart blocks, every register read-only
    if (addr < 12'h040) return 1;
    hart = (int'(addr) - 'h40) / 'h20;
    offset = (int'(addr) - 'h40) % 'h20;
    if (hart >= HARTS || offset > 'h10) return 1;
    return write;
  endfunction

  // Check every completed APB access against the register map
  always @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (port_checks && apb_psel[c] && apb_penable[c] && apb_pready[c]) begin
        if (rst_n)
          expect_true(apb_pslverr[c] == apb_error_expected(apb_pwrite[c], apb_paddr[c]),
                      $sformatf("cache %0d: APB %s of 0x%03h gave pslverr %b against the register map",
                                c, apb_pwrite[c] ? "write" : "read", apb_paddr[c], apb_pslverr[c]));
        if (!apb_pwrite[c] && (!rst_n || apb_pslverr[c]))
          expect_true(apb_prdata[c] == 0, $sformatf(
                      "cache %0d: APB read of 0x%03h returned %h with pslverr %b in reset %b", c,
                      apb_paddr[c], apb_prdata[c], apb_pslverr[c], !rst_n));
      end
    end
  end

  // Progress watchdog: a run fails when nothing moves while work is outstanding
  longint last_progress;
  bit progress_seen;

  always_comb begin
    progress_seen = |req_valid || |rsp_valid || |dat_valid || |snp_valid || |rspi_valid ||
        |dati_valid;
    for (int c = 0; c < 2; c++)
      progress_seen |= |c_ldr_valid[c] || |c_str_valid[c] || |c_evt_commit[c] ||
          |c_evt_abort[c];
  end

  always @(posedge clk) begin
    if (!rst_n || progress_seen || !system_busy()) last_progress <= cycle;
    else if (cycle - last_progress > 2000) begin
      fail($sformatf("progress watchdog: nothing moved for 2000 cycles with work outstanding"));
      u_home.dump();
      foreach (cores[i]) if (cores[i] != null) cores[i].final_check();
      end_test();
    end
  end
