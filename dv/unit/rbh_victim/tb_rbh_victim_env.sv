// Victim choice test environment
`include "rbh_defs.vh"

// The model indexes with int and drives narrow ports from it.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

module tb_rbh_victim_env #(
    parameter string NAME      = "victim",
    parameter int    NUM_HARTS = 1,
    parameter int    WAYS      = `RBH_WAYS_DEF,
    parameter int    VECTORS   = 20000,
    parameter int    SEED      = 1
) (
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int WAY_W = $clog2(WAYS);
  localparam int LEVELS = WAY_W;
  localparam int PLRU_W = WAYS - 1;
  localparam int HART_BITS = NUM_HARTS * WAYS;

  // Stimulus
  logic [     WAYS-1:0] line_valid;
  logic [     WAYS-1:0] line_unique;
  logic [     WAYS-1:0] line_dirty;
  logic [HART_BITS-1:0] rbits;
  logic [HART_BITS-1:0] wbits;
  logic [   PLRU_W-1:0] plru;
  logic [     WAYS-1:0] excl;

  // Responses
  logic                 found;
  logic [    WAY_W-1:0] way;
  logic [`RBH_VK_W-1:0] kind;
  logic [NUM_HARTS-1:0] sig_insert;
  logic                 capacity;
  logic [NUM_HARTS-1:0] capacity_harts;

  rbh_victim #(
      .NUM_HARTS(NUM_HARTS),
      .WAYS     (WAYS)
  ) dut (
      .line_valid    (line_valid),
      .line_unique   (line_unique),
      .line_dirty    (line_dirty),
      .rbits         (rbits),
      .wbits         (wbits),
      .plru          (plru),
      .excl          (excl),
      .found         (found),
      .way           (way),
      .kind          (kind),
      .sig_insert    (sig_insert),
      .capacity      (capacity),
      .capacity_harts(capacity_harts)
  );

  int vectors;
  int event_count[string];

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic logic [WAYS-1:0] random_mask(int pct);
    logic [WAYS-1:0] mask;
    for (int w = 0; w < WAYS; w++) mask[w] = chance(pct);
    return mask;
  endfunction

  function automatic int bit_reverse(int value);
    int result = 0;
    for (int i = 0; i < LEVELS; i++) begin
      result = (result << 1) | ((value >> i) & 1);
    end
    return result;
  endfunction

  // Touch a way: every node on its path points to the other half
  function automatic logic [PLRU_W-1:0] touch(logic [PLRU_W-1:0] bits, int target);
    int node = 0;
    int low = 0;
    int size = WAYS;
    while (size > 1) begin
      int half = size / 2;
      bit upper = target >= low + half;
      bits[node] = !upper;
      node = 2 * node + (upper ? 2 : 1);
      if (upper) low += half;
      size = half;
    end
    return bits;
  endfunction

  // Descend the tree, leaving the PLRU direction only for an empty subtree
  function automatic int plru_walk(logic [WAYS-1:0] eligible, logic [PLRU_W-1:0] bits);
    int node = 0;
    int low = 0;
    int size = WAYS;
    while (size > 1) begin
      int half = size / 2;
      bit lower_open = 0;
      bit upper_open = 0;
      bit upper;
      for (int w = low; w < low + half; w++) lower_open |= eligible[w];
      for (int w = low + half; w < low + size; w++) upper_open |= eligible[w];
      upper = bits[node] ? upper_open : !lower_open;
      node  = 2 * node + (upper ? 2 : 1);
      if (upper) low += half;
      size = half;
    end
    return low;
  endfunction

  function automatic string kind_name(logic [`RBH_VK_W-1:0] value);
    case (value)
      `RBH_VK_NONE: return "free way";
      `RBH_VK_SILENT: return "silent drop";
      `RBH_VK_EVICT: return "evict";
      `RBH_VK_WB_RELEASE: return "write-back release";
      `RBH_VK_WB_KEEP: return "write-back keep";
      default: return "unknown kind";
    endcase
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("[%s] FAIL vector %0d: %s", NAME, vectors, what);
      end
    end
  endtask

  // Apply one vector and compare with the model
  task automatic apply();
    logic [WAYS-1:0] written;
    logic [WAYS-1:0] read;
    logic [WAYS-1:0] eligible;
    logic [WAYS-1:0] free;
    logic [NUM_HARTS-1:0] owners;
    logic [NUM_HARTS-1:0] exp_insert;
    logic [`RBH_VK_W-1:0] exp_kind;
    bit exp_found;
    bit exp_capacity;
    int exp_way;
    int plru_way;

    #1;
    vectors++;
    written = 0;
    read = 0;
    for (int h = 0; h < NUM_HARTS; h++) begin
      written |= wbits[h*WAYS+:WAYS];
      read |= rbits[h*WAYS+:WAYS];
      owners[h] = wbits[h*WAYS+:WAYS] != 0;
    end
    eligible = ~written & ~excl;
    free = eligible & ~line_valid;
    exp_found = eligible != 0;
    exp_capacity = &written;
    exp_way = 0;
    plru_way = plru_walk(eligible, plru);
    if (free != 0) begin
      for (int w = WAYS - 1; w >= 0; w--) begin
        if (free[w]) exp_way = w;
      end
    end else if (exp_found) begin
      exp_way = plru_way;
    end

    exp_kind   = `RBH_VK_NONE;
    exp_insert = 0;
    if (exp_found && line_valid[exp_way]) begin
      if (line_dirty[exp_way]) exp_kind = read[exp_way] ? `RBH_VK_WB_KEEP : `RBH_VK_WB_RELEASE;
      else exp_kind = read[exp_way] ? `RBH_VK_SILENT : `RBH_VK_EVICT;
      for (int h = 0; h < NUM_HARTS; h++) exp_insert[h] = rbits[h*WAYS+exp_way];
    end

    check(
        found === exp_found && capacity === exp_capacity &&
              capacity_harts === (exp_capacity ? owners : 0),
        $sformatf(
        "found %b capacity %b harts %b, model %b %b %b (w %b excl %b)",
        found,
        capacity,
        capacity_harts,
        exp_found,
        exp_capacity,
        exp_capacity ? owners : 0,
        wbits,
        excl
        ));
    if (exp_found) begin
      check(way === exp_way && kind === exp_kind && sig_insert === exp_insert, $sformatf(
            "way %0d kind %0d insert %b, model %0d %0d %b (v %b d %b r %b w %b excl %b plru %b)",
            way,
            kind,
            sig_insert,
            exp_way,
            exp_kind,
            exp_insert,
            line_valid,
            line_dirty,
            rbits,
            wbits,
            excl,
            plru
            ));
      event_count[kind_name(exp_kind)]++;
      if (free == 0 && !eligible[plru_walk({WAYS{1'b1}}, plru)]) begin
        event_count["PLRU way skipped"]++;
      end
    end else begin
      check(kind === `RBH_VK_NONE && sig_insert === 0, $sformatf(
            "no victim but kind %0d insert %b", kind, sig_insert));
      event_count[exp_capacity?"capacity" : "blocked by exclusions"]++;
    end
  endtask

  // Random set state with the given densities
  task automatic random_vector(int valid_pct, int w_pct, int excl_pct);
    line_valid  = random_mask(valid_pct);
    line_unique = random_mask(50);
    line_dirty  = random_mask(50);
    for (int h = 0; h < NUM_HARTS; h++) begin
      rbits[h*WAYS+:WAYS] = random_mask(30);
      wbits[h*WAYS+:WAYS] = random_mask(w_pct);
    end
    plru = {$urandom, $urandom};
    excl = random_mask(excl_pct);
  endtask

  initial begin
    done = 0;
    passed = 0;
    failed = 0;
    vectors = 0;
    void'($urandom(SEED));

    // Walk the victim order on a full set
    $display("[%s] victim order", NAME);
    line_valid = '1;
    line_unique = '1;
    line_dirty = '0;
    rbits = '0;
    wbits = '0;
    excl = '0;
    plru = '0;
    for (int w = 0; w < WAYS; w++) plru = touch(plru, w);
    for (int k = 0; k < 3 * WAYS; k++) begin
      apply();
      check(way == bit_reverse(k % WAYS), $sformatf(
            "victim %0d is way %0d, expected %0d", k, way, bit_reverse(k % WAYS)));
      plru = touch(plru, way);
    end

    // Fill the set with write-set lines
    $display("[%s] capacity", NAME);
    for (int i = 0; i < 200; i++) begin
      random_vector(100, 0, 30);
      for (int w = 0; w < WAYS; w++) begin
        wbits[$urandom_range(NUM_HARTS-1)*WAYS+w] = 1;
        if (chance(30)) wbits[$urandom_range(NUM_HARTS-1)*WAYS+w] = 1;
      end
      apply();
      wbits[$urandom_range(HART_BITS-1)] = 0;
      apply();
    end

    // Try every input when the set is small
    if (WAYS * (4 + 2 * NUM_HARTS) + PLRU_W <= 16) begin
      $display("[%s] exhaustive", NAME);
      for (int code = 0; code < (1 << (WAYS * (4 + 2 * NUM_HARTS) + PLRU_W)); code++) begin
        {line_valid, line_unique, line_dirty, rbits, wbits, plru, excl} = code;
        apply();
      end
    end

    // Random sets at several densities
    $display("[%s] random", NAME);
    for (int i = 0; i < VECTORS; i++) begin
      random_vector($urandom_range(0, 100), $urandom_range(0, 60), $urandom_range(0, 40));
      apply();
      if ((i + 1) % 10000 == 0) begin
        $display("[%s] random vector %0d: %0d passed, %0d failed", NAME, i + 1, passed, failed);
      end
    end

    foreach (event_count[name]) begin
      $display("[%s] covered %-24s %0d times", NAME, name, event_count[name]);
    end
    done = 1;
  end

endmodule
