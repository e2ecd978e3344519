// Victim choice checker
`include "rbh_defs.vh"

module rbh_victim_sva #(
    parameter NUM_HARTS = 1,
    parameter WAYS      = `RBH_WAYS_DEF,
    parameter WAY_W     = $clog2(WAYS)
) (
    input logic [          WAYS-1:0] line_valid,
    input logic [NUM_HARTS*WAYS-1:0] rbits,
    input logic [NUM_HARTS*WAYS-1:0] wbits,
    input logic [          WAYS-1:0] excl,
    input logic                      found,
    input logic [         WAY_W-1:0] way,
    input logic [     `RBH_VK_W-1:0] kind,
    input logic [     NUM_HARTS-1:0] sig_insert,
    input logic                      capacity,
    input logic [     NUM_HARTS-1:0] capacity_harts
);

  // The unit has no clock, so its rules are checked as deferred immediate
  // assertions, which ignore zero-delay glitches on the inputs.
  logic [WAYS-1:0] written;
  logic [WAYS-1:0] read;
  logic [NUM_HARTS-1:0] owners;
  logic [NUM_HARTS-1:0] readers;

  always_comb begin
    written = '0;
    read = '0;
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      written = written | wbits[hart*WAYS+:WAYS];
      read = read | rbits[hart*WAYS+:WAYS];
      owners[hart] = |wbits[hart*WAYS+:WAYS];
      readers[hart] = rbits[hart*WAYS+int'(way)];
    end
  end

  // Check the choice
  always_comb begin
    a_found_eligible : assert final (found == |(~written & ~excl));
    a_no_w_victim : assert final (!found || !written[way]);
    a_no_excl_victim : assert final (!found || !excl[way]);
    a_found_or_capacity : assert final (!(found && capacity));
    a_capacity_full : assert final (capacity == &written);
    a_capacity_harts : assert final (capacity_harts == (capacity ? owners : '0));
    a_free_kind : assert final (!found || line_valid[way] || kind == `RBH_VK_NONE);
    a_free_first :
    assert final (!found || !(|(~written & ~excl & ~line_valid)) || !line_valid[way]);
    a_sig_readers : assert final ((sig_insert & ~readers) == '0);
  end

endmodule

bind rbh_victim rbh_victim_sva #(
    .NUM_HARTS(NUM_HARTS),
    .WAYS     (WAYS)
) u_victim_sva (
    .line_valid    (line_valid),
    .rbits         (rbits),
    .wbits         (wbits),
    .excl          (excl),
    .found         (found),
    .way           (way),
    .kind          (kind),
    .sig_insert    (sig_insert),
    .capacity      (capacity),
    .capacity_harts(capacity_harts)
);
