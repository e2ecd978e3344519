// Signature unit testbench
`include "rbh_defs.vh"

module tb_rbh_sig;

  localparam SIG_BITS = `RBH_SIG_BITS_DEF;
  localparam LINE_W = `RBH_LINE_W;
  localparam FP_INSERTS = 256;
  localparam FP_QUERIES = 10000;
  localparam real FP_TARGET = 2.0;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic [31:0] seed0;
  logic [31:0] seed1;
  logic tx_active;
  logic clear;
  logic ins_valid;
  logic [LINE_W-1:0] ins_line;
  logic [2:0] q_valid;
  logic [LINE_W-1:0] q_line[3];
  logic [2:0] q_hit;

  rbh_sig #(
      .SIG_BITS(SIG_BITS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .seed0       (seed0),
      .seed1       (seed1),
      .tx_active   (tx_active),
      .clear       (clear),
      .ins_valid   (ins_valid),
      .ins_line    (ins_line),
      .snp_q_valid (q_valid[0]),
      .snp_q_line  (q_line[0]),
      .snp_q_hit   (q_hit[0]),
      .fill_q_valid(q_valid[1]),
      .fill_q_line (q_line[1]),
      .fill_q_hit  (q_hit[1]),
      .st_q_valid  (q_valid[2]),
      .st_q_line   (q_line[2]),
      .st_q_hit    (q_hit[2])
  );

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("sig: FAIL: %s", what);
    end
  endtask

  // Reference model of the hashes and the bit vector
  bit model_bits[SIG_BITS];
  bit [31:0] model_seed[2];
  bit [2:0] expect_hit;
  bit expect_known;

  function automatic int model_hash(bit k, bit [LINE_W-1:0] line);
    int index = 0;
    for (int i = 0; i < LINE_W; i++) begin
      longint unsigned mix = (64'h9E3779B9 * (longint'(i) + 64'd1)) % 64'h1_0000_0000;
      longint unsigned row = ({32'd0, model_seed[k]} ^ mix) >> ((i + 10 * int'(k)) % 20);
      if (line[i]) index = index ^ int'(row % SIG_BITS);
    end
    return index;
  endfunction

  function automatic bit model_member(bit [LINE_W-1:0] line);
    return model_bits[model_hash(0, line)] && model_bits[model_hash(1, line)];
  endfunction

  function automatic bit [LINE_W-1:0] random_line();
    return {6'($urandom), $urandom};
  endfunction

  // One clock cycle: drive at the falling edge, check the previous cycle's hits
  task automatic step();
    #1;
    if (expect_known) begin
      for (int q = 0; q < 3; q++) begin
        check(q_hit[q] == expect_hit[q], $sformatf(
              "query port %0d hit %0d expected %0d", q, q_hit[q], expect_hit[q]));
      end
    end

    // Expected hits: the vector of this cycle plus this cycle's insert
    for (int q = 0; q < 3; q++) begin
      int i0 = model_hash(0, q_line[q]);
      int i1 = model_hash(1, q_line[q]);
      bit b0 = model_bits[i0];
      bit b1 = model_bits[i1];
      if (ins_valid) begin
        int n0 = model_hash(0, ins_line);
        int n1 = model_hash(1, ins_line);
        b0 = b0 || i0 == n0 || i0 == n1;
        b1 = b1 || i1 == n0 || i1 == n1;
      end
      expect_hit[q] = q_valid[q] && b0 && b1 && !clear;
    end
    expect_known = rst_n;

    // Update the model at the clock edge
    if (!rst_n || clear) begin
      foreach (model_bits[b]) model_bits[b] = 0;
    end else if (ins_valid) begin
      model_bits[model_hash(0, ins_line)] = 1;
      model_bits[model_hash(1, ins_line)] = 1;
    end
    if (!rst_n) begin
      model_seed[0] = 0;
      model_seed[1] = 0;
    end else if (!tx_active) begin
      model_seed[0] = seed0;
      model_seed[1] = seed1;
    end
    @(negedge clk);
  endtask

  task automatic idle_inputs();
    clear = 0;
    ins_valid = 0;
    ins_line = random_line();
    q_valid = '0;
    for (int q = 0; q < 3; q++) q_line[q] = random_line();
  endtask

  int fp_hits;
  int fp_model;

  initial begin
    int seed = 1;
    bit [LINE_W-1:0] members[$];
    bit [LINE_W-1:0] line;

    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("sig: seed %0d", seed);
    expect_known = 0;
    rst_n = 0;
    tx_active = 0;
    seed0 = 32'h9E3779B9;
    seed1 = 32'h7F4A7C15;
    idle_inputs();
    @(negedge clk);
    repeat (3) step();
    rst_n = 1;
    step();

    // Directed: insert, same-cycle bypass, registered hit, clear
    $display("sig: directed insert, query and clear");
    tx_active = 1;
    line = random_line();
    ins_valid = 1;
    ins_line = line;
    q_valid = 3'b111;
    for (int q = 0; q < 3; q++) q_line[q] = line;
    step();
    check(q_hit == 3'b111, "same-cycle insert seen by every query port");
    ins_valid = 0;
    step();
    check(q_hit == 3'b111, "inserted line hits the cycle after its query");
    clear = 1;
    step();
    check(q_hit == 3'b000, "query in the clear cycle misses");
    clear = 0;
    step();
    check(q_hit == 3'b000, "cleared line misses");
    q_valid = 3'b000;
    step();
    check(q_hit == 3'b000, "no hit without a query");

    // Directed: seeds are held inside a transaction
    // The line goes in before the seed inputs change, so a query with
    // reloaded matrices would miss it.
    $display("sig: seed changes inside and outside a transaction");
    idle_inputs();
    ins_valid = 1;
    ins_line  = line;
    step();
    idle_inputs();
    seed0 = 32'h12345678;
    seed1 = 32'hCAFEF00D;
    q_valid = 3'b001;
    q_line[0] = line;
    step();
    step();
    check(q_hit[0], "old matrices kept while the transaction is active");

    // Leave the transaction without a clear, so the new matrices take over
    tx_active = 0;
    step();
    step();
    check(!q_hit[0] && !model_member(line), "new seeds taken outside a transaction");
    clear = 1;
    step();
    clear = 0;
    tx_active = 1;
    step();

    // Random traffic on every port
    $display("sig: random inserts, queries and clears");
    for (int c = 0; c < 20000; c++) begin
      idle_inputs();
      ins_valid = $urandom_range(99, 0) < 30;
      ins_line  = random_line();
      if (ins_valid) members.push_back(ins_line);
      for (int q = 0; q < 3; q++) begin
        q_valid[q] = $urandom_range(99, 0) < 60;
        if (members.size() > 0 && $urandom_range(99, 0) < 50) begin
          q_line[q] = members[$urandom_range(members.size()-1, 0)];
        end
      end
      clear = $urandom_range(999, 0) < 3;
      if (clear) members.delete();
      if ($urandom_range(999, 0) < 5) begin
        tx_active = !tx_active;
        seed0 = $urandom;
        seed1 = $urandom;
      end
      step();
      if (c % 5000 == 0) $display("sig: random cycle %0d, %0d checks passed", c, passed);
    end

    // Mid-traffic reset empties the signature
    $display("sig: reset in mid-traffic");
    rst_n = 0;
    idle_inputs();
    step();
    step();
    rst_n = 1;
    tx_active = 0;
    seed0 = 32'h9E3779B9;
    seed1 = 32'h7F4A7C15;
    q_valid = 3'b111;
    for (int q = 0; q < 3; q++) q_line[q] = members.size() > 0 ? members[0] : random_line();
    step();
    step();
    check(q_hit == 3'b000, "signature empty after reset");

    // False-positive rate with the reset seeds
    $display("sig: false positives, %0d inserts and %0d non-member queries", FP_INSERTS,
             FP_QUERIES);
    idle_inputs();
    clear = 1;
    step();
    clear = 0;
    tx_active = 1;
    members.delete();
    for (int n = 0; n < FP_INSERTS; n++) begin
      ins_valid = 1;
      ins_line  = random_line();
      members.push_back(ins_line);
      step();
    end
    ins_valid = 0;
    fp_hits   = 0;
    fp_model  = 0;
    for (int n = 0; n < FP_QUERIES; n++) begin
      bit member;
      do begin
        line   = random_line();
        member = 0;
        foreach (members[m]) if (members[m] == line) member = 1;
      end while (member);
      q_valid   = 3'b001;
      q_line[0] = line;
      fp_model += model_member(line);
      step();
      if (q_hit[0]) fp_hits++;
    end
    check(fp_hits == fp_model, $sformatf("false positives %0d, model %0d", fp_hits, fp_model));
    check(100.0 * fp_hits / FP_QUERIES <= FP_TARGET, "false-positive rate within target");

    // Query every inserted line, each must hit
    foreach (members[m]) begin
      q_valid   = 3'b001;
      q_line[0] = members[m];
      step();
      check(q_hit[0], $sformatf("inserted line %h missed", members[m]));
    end
    q_valid = '0;
    step();
    $display("MEASURE signature false positives %0d of %0d (%0.2f %%, target %0.1f %%)", fp_hits,
             FP_QUERIES, 100.0 * fp_hits / FP_QUERIES, FP_TARGET);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sig: %0d checks failed", failed);
    $finish;
  end

endmodule
