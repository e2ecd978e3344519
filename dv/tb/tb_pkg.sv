// Testbench shared types and scoreboard
`timescale 1ns / 1ps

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

package tb_pkg;

  typedef bit [37:0] line_t;
  typedef bit [511:0] line_data_t;

  localparam longint NEVER = 64'sh3FFF_FFFF_FFFF_FFFF;

  // Scoreboard sources: cores are 2*cache+hart, agents follow
  localparam int AGENT_SOURCE = 8;

  longint cycle;
  int passed;
  int failed;
  int fail_prints;
  int epoch;

  function automatic void note(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  function automatic void pass();
    passed++;
  endfunction

  function automatic void fail(string text);
    failed++;
    if (fail_prints < 60) $display("[%0d] FAIL %s", cycle, text);
    else if (fail_prints == 60) $display("[%0d] FAIL (further failures not printed)", cycle);
    fail_prints++;
  endfunction

  function automatic void end_test();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "test failed");
    $finish;
  endfunction

  function automatic void expect_true(bit condition, string text);
    if (condition) passed++;
    else fail(text);
  endfunction

  // Memory contents before any write
  function automatic byte unsigned init_byte(longint addr);
    bit [63:0] mixed;
    mixed = 64'(addr) * 64'h9E37_79B9_7F4A_7C15;
    return mixed[47:40] ^ mixed[15:8];
  endfunction

  function automatic line_data_t init_line(line_t line);
    line_data_t value;
    for (int i = 0; i < 64; i++) value[i*8+:8] = init_byte({line, 6'b0} + i);
    return value;
  endfunction

  // Deterministic random source, one per component
  class tb_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      void'(next());
      void'(next());
    endfunction

    function bit [31:0] next();
      bit [63:0] product;
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      product = state * 64'h2545_F491_4F6C_DD1D;
      return product[63:32];
    endfunction

    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(next() % 32'(high - low + 1));
    endfunction

    function bit chance(int percent);
      return int'(next() % 100) < percent;
    endfunction

    function bit [63:0] wide();
      return {next(), next()};
    endfunction
  endclass

  // One performed or pending write of a doubleword
  class tb_write;
    longint accept;
    longint done;
    int source;
    bit [63:0] data;
    bit [7:0] be;
    bit valid;

    function new(longint accept, longint done, int source, bit [63:0] data, bit [7:0] be);
      this.accept = accept;
      this.done = done;
      this.source = source;
      this.data = data;
      this.be = be;
      this.valid = 1;
    endfunction
  endclass

  // Sources that are the two harts of one cache
  function automatic bit other_hart(int first, int second);
    return first < AGENT_SOURCE && second < AGENT_SOURCE && first / 2 == second / 2 &&
        first != second;
  endfunction

  // Per-byte write history and the coherence window check
  class tb_scoreboard;
    tb_write history[longint][$];
    line_data_t base[line_t];
    bit [255:0] written[longint];
    int depth = 32;
    int checked_bytes;

    function void clear();
      history.delete();
      base.delete();
      written.delete();
    endfunction

    function byte unsigned initial_value(longint addr);
      line_t line = line_t'(addr >> 6);
      if (base.exists(line)) return base[line][(addr%64)*8+:8];
      return init_byte(addr);
    endfunction

    function tb_write add_write(longint dw_addr, bit [7:0] be, bit [63:0] data, longint accept,
                                longint done, int source);
      tb_write write = new(accept, done, source, data, be);
      for (int i = 0; i < 8; i++) begin
        if (be[i]) begin
          longint addr = (dw_addr & ~64'h7) + i;
          history[addr].push_back(write);
          if (history[addr].size() > depth) void'(history[addr].pop_front());
          if (!written.exists(addr)) written[addr] = '0;
          written[addr][data[i*8+:8]] = 1'b1;
        end
      end
      return write;
    endfunction

    // A byte value that memory or a data message may carry at any time, stale or not
    function bit ever_held(longint addr, byte unsigned value);
      if (initial_value(addr) == value) return 1;
      return written.exists(addr) && written[addr][value];
    endfunction

    // Write w2 is known to follow w. Plain stores of the two harts of one cache take effect in
    // the order in which they are performed, each in the cycle before its response.
    function bit after(tb_write w, tb_write w2);
      if (w == null) return 1;
      if (w.done < w2.accept) return 1;
      if (w.source == w2.source && w.accept < w2.accept) return 1;
      if (other_hart(w.source, w2.source) && w.done < w2.done) return 1;
      return 0;
    endfunction

    // Write w2 is known to precede a load of source accepted in cycle accept
    function bit before_load(tb_write w2, int source, longint accept);
      if (w2.done < accept) return 1;
      if (w2.source == source && w2.accept <= accept) return 1;
      return 0;
    endfunction

    function bit byte_ok(longint addr, byte unsigned value, int source, longint accept,
                         longint response);
      tb_write list[$];
      int offset = int'(addr % 8);
      bit superseded;
      checked_bytes++;
      if (history.exists(addr)) list = history[addr];

      // Try the initial value
      if (initial_value(addr) == value) begin
        superseded = 0;
        foreach (list[j]) if (list[j].valid && before_load(list[j], source, accept)) superseded = 1;
        if (!superseded) return 1;
      end

      // Try every logged write
      foreach (list[i]) begin
        tb_write w = list[i];
        if (!w.valid || w.data[offset*8+:8] != value) continue;
        if (w.source == source && w.accept > accept) continue;
        if (w.source != source && w.accept > response) continue;
        superseded = 0;
        foreach (list[j]) begin
          if (j != i && list[j].valid && after(w, list[j]) &&
              before_load(list[j], source, accept))
            superseded = 1;
        end
        if (!superseded) return 1;
      end
      return 0;
    endfunction

    function bit check_load(longint dw_addr, bit [7:0] be, bit [63:0] data, int source,
                            longint accept, longint response, string who);
      bit ok = 1;
      for (int i = 0; i < 8; i++) begin
        if (be[i]) begin
          longint addr = (dw_addr & ~64'h7) + i;
          if (!byte_ok(addr, data[i*8+:8], source, accept, response)) begin
            ok = 0;
            fail($sformatf("%s load 0x%011h byte %0d read 0x%02h, no write explains it %s", who,
                           dw_addr, i, data[i*8+:8], describe(addr)));
          end
        end
      end
      if (ok) passed++;
      return ok;
    endfunction

    function string describe(longint addr);
      string text = $sformatf("(initial 0x%02h", initial_value(addr));
      if (history.exists(addr)) begin
        foreach (history[addr][i]) begin
          tb_write w = history[addr][i];
          if (i + 5 < history[addr].size()) continue;
          text = {text, $sformatf(", src %0d val 0x%02h acc %0d done %0d", w.source,
                                  w.data[(addr%8)*8+:8], w.accept, w.done)};
        end
      end
      return {text, ")"};
    endfunction
  endclass

  tb_scoreboard scoreboard = new();

  // Shared counters incremented by transactions and the fallback path
  longint counter_expect[longint];

endpackage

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
