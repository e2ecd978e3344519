// Victim choice unit testbench

module tb_rbh_victim;

  localparam int ENVS = 4;

  logic [ENVS-1:0] done;
  int              passed[ENVS];
  int              failed[ENVS];

  // Cover the shipped ways with one and two harts, and the smaller trees
  tb_rbh_victim_env #(
      .NAME     ("8 ways, 2 harts"),
      .NUM_HARTS(2),
      .WAYS     (8),
      .VECTORS  (40000),
      .SEED     (5)
  ) u_ways8_harts2 (
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  tb_rbh_victim_env #(
      .NAME     ("8 ways, 1 hart"),
      .NUM_HARTS(1),
      .WAYS     (8),
      .VECTORS  (20000),
      .SEED     (7)
  ) u_ways8_harts1 (
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  tb_rbh_victim_env #(
      .NAME     ("4 ways, 2 harts"),
      .NUM_HARTS(2),
      .WAYS     (4),
      .VECTORS  (20000),
      .SEED     (9)
  ) u_ways4_harts2 (
      .done  (done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  tb_rbh_victim_env #(
      .NAME     ("2 ways, 1 hart"),
      .NUM_HARTS(1),
      .WAYS     (2),
      .VECTORS  (5000),
      .SEED     (13)
  ) u_ways2_harts1 (
      .done  (done[3]),
      .passed(passed[3]),
      .failed(failed[3])
  );

  // Report once every environment is done
  initial begin
    int total_passed;
    int total_failed;
    total_passed = 0;
    total_failed = 0;
    wait (&done);
    foreach (passed[i]) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) begin
      $fatal(1, "victim unit test failed");
    end
    $finish;
  end

endmodule
