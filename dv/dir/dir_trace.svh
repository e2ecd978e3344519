// Port ready trace

// Enable with +trace_ready
// The core trace is switched on as well, because +trace matches this plusarg
// as a prefix, so every acceptance is printed next to the lost cycles.
bit trace_ready = 1'b0;
initial trace_ready = $test$plusargs("trace_ready");

always @(posedge clk) begin
  if (trace_ready && dut.rst_n) begin
    // Print each hart held off a port
    for (int h = 0; h < NH; h++) begin
      if (s_ld_valid[h] && !s_ld_ready[h])
        $display("[%0d] LDLOST h%0d open=%b pskid=%b hold=%b skid=%b qfree=%0d", cyc, h,
                 dut.u_cache.u_ldpipe.open_reg, dut.u_cache.u_ldpipe.port_skid_valid, dut.u_cache.u_ldpipe.port_hold,
                 dut.u_cache.u_ldpipe.skid_valid_reg, dut.u_cache.u_ldpipe.queue_free);
      if (s_st_valid[h] && !s_st_ready[h])
        $display("[%0d] STLOST h%0d open=%b pskid=%b hold=%b smb_used=%0d hold_count=%0d", cyc, h,
                 dut.u_cache.u_stpipe.u_port.open_reg, dut.u_cache.u_stpipe.port_skid_valid, dut.u_cache.u_stpipe.port_hold,
                 dut.u_cache.u_stpipe.smb_used, dut.u_cache.u_stpipe.hold_count);
    end
    // Print why a port closes for the next cycle
    if (!dut.u_cache.u_ldpipe.open_next)
      $display("[%0d] LDCLOSE wk=%b take=%b skid=%b push=%b pop=%b qnext=%0d l2: woken=%b fresh=%b retry=%b uc=%b chk=%b hit=%b go=%b hitway=%h xhart=%b park=%b ldm_match=%b served=%b",
               cyc, dut.u_cache.u_ldpipe.wk_valid, dut.u_cache.u_ldpipe.port_take,
               dut.u_cache.u_ldpipe.skid_valid_reg, dut.u_cache.u_ldpipe.queue_push,
               dut.u_cache.u_ldpipe.replay_pop, dut.u_cache.u_ldpipe.queue_used_next,
               dut.u_cache.u_ldpipe.l2_woken_reg, dut.u_cache.u_ldpipe.l2_fresh_reg,
               dut.u_cache.u_ldpipe.l2_retry_reg, dut.u_cache.u_ldpipe.l2_uc_reg,
               dut.u_cache.u_ldpipe.ldchk_hit, dut.u_cache.u_ldpipe.l2_hit, dut.u_cache.u_ldpipe.l2_go,
               dut.u_cache.u_ldpipe.hit_way, dut.u_cache.u_ldpipe.l2_xhart, dut.u_cache.u_ldpipe.l2_parked,
               dut.u_cache.u_ldpipe.ldm_match, dut.u_cache.u_ldpipe.l2_served);
    if (!dut.u_cache.u_stpipe.u_port.open_next)
      $display("[%0d] STCLOSE smb_next=%0d hold_next=%0d rsv=%b wk=%b wake_take=%b retry_want=%b retry_go=%b hold_push=%b take=%b",
               cyc, dut.u_cache.u_stpipe.u_port.smb_claim_next, dut.u_cache.u_stpipe.u_port.hold_claim_next,
               dut.u_cache.u_stpipe.wb_rsv_room, dut.u_cache.u_stpipe.wk_valid,
               dut.u_cache.u_stpipe.u_port.wake_take, dut.u_cache.u_stpipe.u_port.retry_want, dut.u_cache.u_stpipe.retry_go,
               dut.u_cache.u_stpipe.hold_push, dut.u_cache.u_stpipe.u_port.port_take);
  end
end
