// APB register unit testbench
`include "rbh_defs.vh"

module tb_rbh_csr;

  logic clk;
  logic start_single;
  logic start_dual;
  logic done_single;
  logic done_dual;
  int   passed_single;
  int   failed_single;
  int   passed_dual;
  int   failed_dual;

  tb_rbh_csr_bench #(
      .NUM_HARTS(1)
  ) u_single (
      .clk   (clk),
      .start (start_single),
      .done  (done_single),
      .passed(passed_single),
      .failed(failed_single)
  );

  tb_rbh_csr_bench #(
      .NUM_HARTS(2)
  ) u_dual (
      .clk   (clk),
      .start (start_dual),
      .done  (done_dual),
      .passed(passed_dual),
      .failed(failed_dual)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Run the one-hart build, then the two-hart build
  initial begin
    start_single = 0;
    start_dual   = 0;
    #2;
    start_single = 1;
    wait (done_single);
    start_dual = 1;
    wait (done_dual);
    $display("%0d passed, %0d failed", passed_single + passed_dual, failed_single + failed_dual);
    if (failed_single + failed_dual != 0) $fatal(1, "rbh_csr unit test failed");
    $finish;
  end

endmodule
