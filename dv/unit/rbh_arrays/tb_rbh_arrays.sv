// Storage unit testbench

module tb_rbh_arrays;

  logic clk;
  logic shipped_done;
  logic proof_done;
  int   shipped_passed;
  int   shipped_failed;
  int   proof_passed;
  int   proof_failed;

  initial clk = 0;
  always #5 clk = ~clk;

  // Run the two-hart shipped size and the proof size side by side
  tb_rbh_arrays_env #(
      .NAME     ("shipped"),
      .NUM_HARTS(2),
      .SETS     (128),
      .WAYS     (8),
      .CYCLES   (40000),
      .SEED     (11)
  ) u_shipped (
      .clk   (clk),
      .done  (shipped_done),
      .passed(shipped_passed),
      .failed(shipped_failed)
  );

  tb_rbh_arrays_env #(
      .NAME     ("proof"),
      .NUM_HARTS(1),
      .SETS     (2),
      .WAYS     (2),
      .CYCLES   (40000),
      .SEED     (23)
  ) u_proof (
      .clk   (clk),
      .done  (proof_done),
      .passed(proof_passed),
      .failed(proof_failed)
  );

  // Report once both are done
  initial begin
    wait (shipped_done && proof_done);
    $display("%0d passed, %0d failed", shipped_passed + proof_passed,
             shipped_failed + proof_failed);
    if (shipped_failed + proof_failed != 0) begin
      $fatal(1, "storage unit test failed");
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #50000000;
    $fatal(1, "storage unit test timed out");
  end

endmodule
