// Tags, line state and array grants
`include "rbh_defs.vh"

module rbh_arrays_tag #(
    parameter NUM_HARTS = 1,
    parameter SETS      = `RBH_SETS_DEF,
    parameter WAYS      = `RBH_WAYS_DEF,
    parameter SET_W     = $clog2(SETS),
    parameter WAY_W     = $clog2(WAYS),
    parameter TAG_W     = `RBH_LINE_W - SET_W
) (
    input wire clk,
    input wire rst_n,

    // tag copy A, load lookup (grant comb, data next cycle)
    input  wire                  ld_tag_req,
    input  wire                  ld_tag_fresh,
    input  wire [     SET_W-1:0] ld_tag_set,
    output wire                  ld_tag_gnt,
    output wire [WAYS*TAG_W-1:0] ld_tag_rdata,

    // tag copy A, victim tag read for allocation (data on ld_tag_rdata)
    input  wire             vt_req,
    input  wire [SET_W-1:0] vt_set,
    output wire             vt_gnt,

    // tag copy B, store lookup
    input  wire                  st_tag_req,
    input  wire                  st_tag_commit_prio,
    input  wire [     SET_W-1:0] st_tag_set,
    output wire                  st_tag_gnt,
    output wire [WAYS*TAG_W-1:0] st_tag_rdata,
    output wire                  st_tag_wait,

    // tag copy C, snoop lookup (always granted)
    input  wire                  snp_tag_req,
    input  wire [     SET_W-1:0] snp_tag_set,
    output wire [WAYS*TAG_W-1:0] snp_tag_rdata,

    // allocation tag write, one request bit per copy A, B, C
    input  wire [      2:0] tw_req,
    input  wire [SET_W-1:0] tw_set,
    input  wire [WAY_W-1:0] tw_way,
    input  wire [TAG_W-1:0] tw_tag,
    output wire [      2:0] tw_gnt,

    // load bank read, all ways of one bank
    input  wire                        ld_bank_req,
    input  wire [           SET_W-1:0] ld_bank_set,
    input  wire [   `RBH_DW_IDX_W-1:0] ld_bank_idx,
    output wire                        ld_bank_gnt,
    output wire [WAYS*`RBH_DATA_W-1:0] ld_bank_rdata,

    // store merge buffer grants, one read and one write per bank
    input  wire [      `RBH_BANKS-1:0] smb_aged,
    input  wire [      `RBH_BANKS-1:0] smb_rd_req,
    input  wire [`RBH_BANKS*SET_W-1:0] smb_rd_set,
    input  wire [`RBH_BANKS*WAY_W-1:0] smb_rd_way,
    output wire [      `RBH_BANKS-1:0] smb_rd_gnt,
    input  wire [      `RBH_BANKS-1:0] smb_wr_req,
    input  wire [`RBH_BANKS*SET_W-1:0] smb_wr_set,
    input  wire [`RBH_BANKS*WAY_W-1:0] smb_wr_way,
    output wire [      `RBH_BANKS-1:0] smb_wr_gnt,

    // whole-line read grants: snoop, eviction, clean copy
    input  wire             snp_lr_req,
    input  wire [SET_W-1:0] snp_lr_set,
    input  wire [WAY_W-1:0] snp_lr_way,
    output wire             snp_lr_gnt,
    input  wire             ev_lr_req,
    input  wire [SET_W-1:0] ev_lr_set,
    input  wire [WAY_W-1:0] ev_lr_way,
    output wire             ev_lr_gnt,
    input  wire             cc_lr_req,
    input  wire [SET_W-1:0] cc_lr_set,
    input  wire [WAY_W-1:0] cc_lr_way,
    output wire             cc_lr_gnt,

    // ways with a snoop drain in progress
    input wire [WAYS-1:0] snp_drain_ways,

    // refill beat grant
    input  wire             rf_req,
    input  wire             rf_beat,
    input  wire [WAY_W-1:0] rf_way,
    output wire             rf_gnt,

    // bank controls and read data
    output wire [                 `RBH_BANKS-1:0] bank_ld_read,
    output wire [                 `RBH_BANKS-1:0] bank_rf_write,
    output wire                                   bank_lr_gnt,
    output wire [                      SET_W-1:0] bank_lr_set,
    output wire [                      WAY_W-1:0] bank_lr_way,
    input  wire [`RBH_BANKS*WAYS*`RBH_DATA_W-1:0] bank_ld_rdata,

    // line state read ports, the snoop port a cycle after its set
    input  wire [         SET_W-1:0] ld_st_set,
    output wire [          WAYS-1:0] ld_st_valid,
    output wire [          WAYS-1:0] ld_st_unique,
    output wire [          WAYS-1:0] ld_st_dirty,
    output wire [NUM_HARTS*WAYS-1:0] ld_st_r,
    output wire [NUM_HARTS*WAYS-1:0] ld_st_w,
    input  wire [         SET_W-1:0] st_st_set,
    output wire [          WAYS-1:0] st_st_valid,
    output wire [          WAYS-1:0] st_st_unique,
    output wire [          WAYS-1:0] st_st_dirty,
    output wire [NUM_HARTS*WAYS-1:0] st_st_r,
    output wire [NUM_HARTS*WAYS-1:0] st_st_w,
    input  wire [         SET_W-1:0] snp_st_set,
    output wire [          WAYS-1:0] snp_st_valid,
    output wire [          WAYS-1:0] snp_st_unique,
    output wire [          WAYS-1:0] snp_st_dirty,
    output wire [NUM_HARTS*WAYS-1:0] snp_st_r,
    output wire [NUM_HARTS*WAYS-1:0] snp_st_w,
    input  wire [         SET_W-1:0] vic_st_set,
    output wire [          WAYS-1:0] vic_st_valid,
    output wire [          WAYS-1:0] vic_st_unique,
    output wire [          WAYS-1:0] vic_st_dirty,
    output wire [NUM_HARTS*WAYS-1:0] vic_st_r,
    output wire [NUM_HARTS*WAYS-1:0] vic_st_w,
    output wire [          WAYS-2:0] vic_st_plru,

    // line state updates (end of cycle)
    input wire                 ld_upd_valid,
    input wire [    SET_W-1:0] ld_upd_set,
    input wire [    WAY_W-1:0] ld_upd_way,
    input wire [NUM_HARTS-1:0] ld_upd_rset,
    input wire                 st_upd_valid,
    input wire [    SET_W-1:0] st_upd_set,
    input wire [    WAY_W-1:0] st_upd_way,
    input wire [NUM_HARTS-1:0] st_upd_wset,
    input wire                 snp_upd_valid,
    input wire                 snp_upd_inv,
    input wire [    SET_W-1:0] snp_upd_set,
    input wire [    WAY_W-1:0] snp_upd_way,
    input wire                 fill_upd_valid,
    input wire                 fill_upd_unique,
    input wire [    SET_W-1:0] fill_upd_set,
    input wire [    WAY_W-1:0] fill_upd_way,
    input wire [NUM_HARTS-1:0] fill_upd_rset,
    input wire                 upg_upd_valid,
    input wire [    SET_W-1:0] upg_upd_set,
    input wire [    WAY_W-1:0] upg_upd_way,
    input wire                 alloc_upd_valid,
    input wire [    SET_W-1:0] alloc_upd_set,
    input wire [    WAY_W-1:0] alloc_upd_way,

    // flash clears
    input wire [NUM_HARTS-1:0] commit_point,
    input wire [NUM_HARTS-1:0] abort_point
);

  localparam BANKS = `RBH_BANKS;
  localparam BANK_W = `RBH_DW_IDX_W;
  localparam DATA_W = `RBH_DATA_W;
  localparam BEAT_BANKS = `RBH_BEAT_W / `RBH_DATA_W;
  localparam COPIES = 3;
  localparam COPY_A = 0;
  localparam COPY_B = 1;
  localparam COPY_C = 2;
  localparam PLRU_W = WAYS - 1;
  localparam LEVELS = WAY_W;
  localparam LINES = SETS * WAYS;
  localparam AGE_W = 3;
  localparam [AGE_W-1:0] TW_AGE_LIMIT = 3'd4;
  localparam [WAYS-1:0] WAY_ONE = 1;
  localparam [BANKS-1:0] BANK_ONE = 1;
  localparam [LINES-1:0] LINE_ONE = 1;
  localparam [SETS-1:0] SET_ONE = 1;
  localparam [BANKS-1:0] BEAT0_BANKS = {BANKS{1'b1}} >> (BANKS - BEAT_BANKS);
  localparam [BANKS-1:0] BEAT1_BANKS = BEAT0_BANKS << BEAT_BANKS;

  // Tree PLRU, nodes numbered as a heap: node n has children 2n+1 (lower
  // ways) and 2n+2 (upper ways). A node bit of 0 points the victim to the
  // lower half and 1 to the upper half, and a touch points every node on
  // the way's path away from it. rbh_victim walks the same tree.
  function [PLRU_W-1:0] plru_touch;
    input [PLRU_W-1:0] bits;
    input [WAY_W-1:0] way;
    integer level;
    integer node;
    begin
      plru_touch = bits;
      node = 0;
      for (level = 0; level < LEVELS; level = level + 1) begin
        plru_touch[node] = ~way[LEVELS-1-level];
        node = 2 * node + 1 + way[LEVELS-1-level];
      end
    end
  endfunction

  // Grant tag copy A
  // An allocation tag write lets one port load go first. The write only has
  // to land before the fill, and the tag writes that trail a burst of misses
  // would otherwise make the hits behind the burst replay. Replayed and woken
  // loads never hold it off.
  reg tw_a_waited_reg;

  assign tw_gnt[COPY_A] = tw_req[COPY_A] & (~ld_tag_fresh | vt_req | tw_a_waited_reg);
  assign vt_gnt = vt_req & ~tw_req[COPY_A];
  assign ld_tag_gnt = ld_tag_req & ~tw_gnt[COPY_A] & ~vt_req;

  // Remember the turn until the write is granted
  always @(posedge clk) begin
    if (!rst_n || tw_gnt[COPY_A]) begin
      tw_a_waited_reg <= 1'b0;
    end else if (tw_req[COPY_A]) begin
      tw_a_waited_reg <= 1'b1;
    end
  end

  // Grant tag copy B
  reg  [AGE_W-1:0] tw_b_age_reg;
  wire             tw_b_overdue;

  assign tw_b_overdue = (tw_b_age_reg == TW_AGE_LIMIT) & ~st_tag_commit_prio;
  assign st_tag_gnt = st_tag_req & ~(tw_req[COPY_B] & tw_b_overdue);
  assign tw_gnt[COPY_B] = tw_req[COPY_B] & (~st_tag_req | tw_b_overdue);
  assign st_tag_wait = tw_b_age_reg != {AGE_W{1'b0}};

  // Age the waiting copy-B write
  always @(posedge clk) begin
    if (!rst_n) begin
      tw_b_age_reg <= {AGE_W{1'b0}};
    end else if (!tw_req[COPY_B] || tw_gnt[COPY_B]) begin
      tw_b_age_reg <= {AGE_W{1'b0}};
    end else if (tw_b_age_reg != TW_AGE_LIMIT) begin
      tw_b_age_reg <= tw_b_age_reg + 1'b1;
    end
  end

  // Grant tag copy C
  assign tw_gnt[COPY_C] = tw_req[COPY_C] & ~snp_tag_req;

  // Select tag RAM reads
  wire [           COPIES-1:0] tag_read;
  wire [     COPIES*SET_W-1:0] tag_read_set;
  wire [             WAYS-1:0] tw_way_dec;
  wire [COPIES*WAYS*TAG_W-1:0] tag_rdata;

  assign tag_read[COPY_A] = vt_gnt | ld_tag_gnt;
  assign tag_read[COPY_B] = st_tag_gnt;
  assign tag_read[COPY_C] = snp_tag_req;
  assign tag_read_set[COPY_A*SET_W+:SET_W] = vt_req ? vt_set : ld_tag_set;
  assign tag_read_set[COPY_B*SET_W+:SET_W] = st_tag_set;
  assign tag_read_set[COPY_C*SET_W+:SET_W] = snp_tag_set;
  assign tw_way_dec = WAY_ONE << tw_way;

  // Build tag RAMs per copy and way
  genvar copy;
  genvar way;
  genvar bank;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      wire [SET_W-1:0] tag_addr;

      assign tag_addr = tw_gnt[copy] ? tw_set : tag_read_set[copy*SET_W+:SET_W];

      for (way = 0; way < WAYS; way = way + 1) begin : g_way
        wire tag_write;

        assign tag_write = tw_gnt[copy] & tw_way_dec[way];

        rbh_ram_sp #(
            .DEPTH(SETS),
            .WIDTH(TAG_W)
        ) u_tag_ram (
            .clk  (clk),
            .ce   (tag_read[copy] | tag_write),
            .we   (tag_write),
            .addr (tag_addr),
            .wdata(tw_tag),
            .rdata(tag_rdata[(copy*WAYS+way)*TAG_W+:TAG_W])
        );
      end
    end
  endgenerate

  assign ld_tag_rdata  = tag_rdata[COPY_A*WAYS*TAG_W+:WAYS*TAG_W];
  assign st_tag_rdata  = tag_rdata[COPY_B*WAYS*TAG_W+:WAYS*TAG_W];
  assign snp_tag_rdata = tag_rdata[COPY_C*WAYS*TAG_W+:WAYS*TAG_W];

  // Pick one line read
  wire             lr_gnt;
  wire [SET_W-1:0] lr_set;
  wire [WAY_W-1:0] lr_way;
  wire [ WAYS-1:0] lr_way_dec;

  // Keep line reads and refill beats off a way that a snoop drains
  // The drained entries and the snoop line read must not wait for the macro,
  // so a refill beat stays in the refill buffer with its credit.
  wire rf_drain_way = snp_drain_ways[rf_way];
  wire cc_drain_way = snp_drain_ways[cc_lr_way];
  wire ev_drain_way = snp_drain_ways[ev_lr_way];
  wire rf_held = rf_req & ~snp_lr_req & ~rf_drain_way;

  assign snp_lr_gnt = snp_lr_req;
  // A snoop may wait for a clean copy, so its read goes ahead of an eviction
  assign cc_lr_gnt = cc_lr_req & ~snp_lr_req & ~rf_held & ~cc_drain_way;
  assign ev_lr_gnt = ev_lr_req & ~snp_lr_req & ~rf_held & ~cc_lr_req & ~ev_drain_way;
  assign lr_gnt = snp_lr_gnt | ev_lr_gnt | cc_lr_gnt;
  assign lr_set = snp_lr_req ? snp_lr_set : (cc_lr_req ? cc_lr_set : ev_lr_set);
  assign lr_way = snp_lr_req ? snp_lr_way : (cc_lr_req ? cc_lr_way : ev_lr_way);
  assign lr_way_dec = WAY_ONE << lr_way;

  // Grant the refill beat
  wire [BANKS-1:0] rf_banks;
  wire [ WAYS-1:0] rf_way_dec;

  assign rf_gnt = rf_held;
  assign rf_banks = rf_gnt ? (rf_beat ? BEAT1_BANKS : BEAT0_BANKS) : {BANKS{1'b0}};
  assign rf_way_dec = WAY_ONE << rf_way;

  // Compare the merge-buffer sets with the load's
  wire [BANKS-1:0] rd_same;
  wire [BANKS-1:0] wr_same;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_same
      assign rd_same[bank] = smb_rd_set[bank*SET_W+:SET_W] == ld_bank_set;
      assign wr_same[bank] = smb_wr_set[bank*SET_W+:SET_W] == ld_bank_set;
    end
  endgenerate

  // Grant the load per bank
  // A load reads every way of its bank, so a line read or refill beat on any
  // way of that bank keeps it out. A merge-buffer read or write on the load's
  // set shares the cycle, because every macro then has one address. Only an
  // aged operation on another set keeps the load out.
  wire [BANKS-1:0] upper_busy;
  wire [BANKS-1:0] ld_bank_dec;
  wire [BANKS-1:0] ld_banks;
  wire [BANKS-1:0] smb_apart;

  assign upper_busy = {BANKS{lr_gnt}} | rf_banks;
  assign ld_bank_dec = BANK_ONE << ld_bank_idx;
  assign smb_apart = (smb_rd_req & ~rd_same) | (smb_wr_req & ~wr_same);
  assign ld_bank_gnt = ld_bank_req & ~|(ld_bank_dec & (upper_busy | (smb_apart & smb_aged)));
  assign ld_banks = ld_bank_gnt ? ld_bank_dec : {BANKS{1'b0}};

  // Grant the merge-buffer read and write per bank
  // Each way of a bank is its own macro. Merge-buffer operations are granted
  // per macro, the write ahead of the read when both name one way.
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [WAYS-1:0] rd_way_dec;
      wire [WAYS-1:0] wr_way_dec;
      wire [WAYS-1:0] upper_ways;
      wire            ld_here;
      wire            rd_turn;
      wire            wr_turn;

      assign rd_way_dec = WAY_ONE << smb_rd_way[bank*WAY_W+:WAY_W];
      assign wr_way_dec = WAY_ONE << smb_wr_way[bank*WAY_W+:WAY_W];
      assign upper_ways = ({WAYS{lr_gnt}} & lr_way_dec) | ({WAYS{rf_banks[bank]}} & rf_way_dec);

      assign ld_here = ld_bank_req & ld_bank_dec[bank];
      assign rd_turn = smb_aged[bank] | ~ld_here | rd_same[bank];
      assign wr_turn = smb_aged[bank] | ~ld_here | wr_same[bank];
      assign smb_wr_gnt[bank] = smb_wr_req[bank] & wr_turn & ~|(wr_way_dec & upper_ways);
      assign smb_rd_gnt[bank] = smb_rd_req[bank] & rd_turn &
          ~|(rd_way_dec & (upper_ways | {WAYS{smb_wr_gnt[bank]}} & wr_way_dec));
    end
  endgenerate

  // Drive the banks
  assign bank_ld_read  = ld_banks;
  assign bank_rf_write = rf_banks;
  assign bank_lr_gnt   = lr_gnt;
  assign bank_lr_set   = lr_set;
  assign bank_lr_way   = lr_way;

  // Pick the load's bank a cycle later
  reg [BANK_W-1:0] ld_bank_idx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ld_bank_idx_reg <= {BANK_W{1'b0}};
    end else begin
      ld_bank_idx_reg <= ld_bank_idx;
    end
  end

  assign ld_bank_rdata = bank_ld_rdata[ld_bank_idx_reg*WAYS*DATA_W+:WAYS*DATA_W];

  // Decode the updated lines
  wire [LINES-1:0] ld_line;
  wire [LINES-1:0] st_line;
  wire [LINES-1:0] snp_line;
  wire [LINES-1:0] fill_line;
  wire [LINES-1:0] upg_line;
  wire [LINES-1:0] alloc_line;

  assign ld_line = ld_upd_valid ? (LINE_ONE << {ld_upd_set, ld_upd_way}) : {LINES{1'b0}};
  assign st_line = st_upd_valid ? (LINE_ONE << {st_upd_set, st_upd_way}) : {LINES{1'b0}};
  assign snp_line = snp_upd_valid ? (LINE_ONE << {snp_upd_set, snp_upd_way}) : {LINES{1'b0}};
  assign fill_line = fill_upd_valid ? (LINE_ONE << {fill_upd_set, fill_upd_way}) : {LINES{1'b0}};
  assign upg_line = upg_upd_valid ? (LINE_ONE << {upg_upd_set, upg_upd_way}) : {LINES{1'b0}};
  assign alloc_line = alloc_upd_valid ? (LINE_ONE << {alloc_upd_set, alloc_upd_way}) :
                                        {LINES{1'b0}};

  // Line state flops, R and W kept hart by hart
  reg     [          LINES-1:0] valid_reg;
  reg     [          LINES-1:0] unique_reg;
  reg     [          LINES-1:0] dirty_reg;
  reg     [NUM_HARTS*LINES-1:0] rbits_reg;
  reg     [NUM_HARTS*LINES-1:0] wbits_reg;
  reg     [          LINES-1:0] valid_next;
  reg     [          LINES-1:0] unique_next;
  reg     [          LINES-1:0] dirty_next;
  reg     [NUM_HARTS*LINES-1:0] rbits_next;
  reg     [NUM_HARTS*LINES-1:0] wbits_next;
  reg     [          LINES-1:0] dropped;
  integer                       hart;

  // Apply same-line updates, the later one winning
  always @* begin
    valid_next  = valid_reg;
    unique_next = unique_reg;
    dirty_next  = dirty_reg;
    rbits_next  = rbits_reg;
    wbits_next  = wbits_reg;

    // Set load R bits
    for (hart = 0; hart < NUM_HARTS; hart = hart + 1) begin
      if (ld_upd_rset[hart]) begin
        rbits_next[hart*LINES+:LINES] = rbits_next[hart*LINES+:LINES] | ld_line;
      end
    end

    // Set store dirty and W bits
    dirty_next = dirty_next | st_line;
    for (hart = 0; hart < NUM_HARTS; hart = hart + 1) begin
      if (st_upd_wset[hart]) begin
        wbits_next[hart*LINES+:LINES] = wbits_next[hart*LINES+:LINES] | st_line;
      end
    end

    // Mark upgraded lines unique
    unique_next = unique_next | upg_line;

    // Install the fill
    valid_next  = valid_next | fill_line;
    unique_next = fill_upd_unique ? (unique_next | fill_line) : (unique_next & ~fill_line);
    dirty_next  = dirty_next & ~fill_line;
    for (hart = 0; hart < NUM_HARTS; hart = hart + 1) begin
      rbits_next[hart*LINES+:LINES] = rbits_next[hart*LINES+:LINES] & ~fill_line;
      if (fill_upd_rset[hart]) begin
        rbits_next[hart*LINES+:LINES] = rbits_next[hart*LINES+:LINES] | fill_line;
      end
      wbits_next[hart*LINES+:LINES] = wbits_next[hart*LINES+:LINES] & ~fill_line;
    end

    // Invalidate or downgrade for a snoop
    if (snp_upd_inv) begin
      valid_next = valid_next & ~snp_line;
    end
    unique_next = unique_next & ~snp_line;
    dirty_next  = dirty_next & ~snp_line;

    // Clear the allocated victim
    valid_next  = valid_next & ~alloc_line;
    unique_next = unique_next & ~alloc_line;
    dirty_next  = dirty_next & ~alloc_line;
    for (hart = 0; hart < NUM_HARTS; hart = hart + 1) begin
      rbits_next[hart*LINES+:LINES] = rbits_next[hart*LINES+:LINES] & ~alloc_line;
      wbits_next[hart*LINES+:LINES] = wbits_next[hart*LINES+:LINES] & ~alloc_line;
    end

    // Flash-clear on abort and commit
    for (hart = 0; hart < NUM_HARTS; hart = hart + 1) begin
      dropped = abort_point[hart] ? wbits_next[hart*LINES+:LINES] : {LINES{1'b0}};
      valid_next = valid_next & ~dropped;
      unique_next = unique_next & ~dropped;
      dirty_next = dirty_next & ~dropped;
      if (abort_point[hart] || commit_point[hart]) begin
        rbits_next[hart*LINES+:LINES] = {LINES{1'b0}};
        wbits_next[hart*LINES+:LINES] = {LINES{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= {LINES{1'b0}};
      unique_reg <= {LINES{1'b0}};
      dirty_reg  <= {LINES{1'b0}};
      rbits_reg  <= {(NUM_HARTS * LINES) {1'b0}};
      wbits_reg  <= {(NUM_HARTS * LINES) {1'b0}};
    end else begin
      valid_reg  <= valid_next;
      unique_reg <= unique_next;
      dirty_reg  <= dirty_next;
      rbits_reg  <= rbits_next;
      wbits_reg  <= wbits_next;
    end
  end

  // Record the PLRU touches of this cycle
  // The touches land in the PLRU flops a cycle late, so the update
  // enables, which come late from the pipes, only reach these few flops.
  // The victim reads every set through the pending touches, so it sees
  // exactly the PLRU that an immediate update would give.
  reg             ld_touch_reg;
  reg [SET_W-1:0] ld_touch_set_reg;
  reg [WAY_W-1:0] ld_touch_way_reg;
  reg             st_touch_reg;
  reg [SET_W-1:0] st_touch_set_reg;
  reg [WAY_W-1:0] st_touch_way_reg;
  reg             fill_touch_reg;
  reg [SET_W-1:0] fill_touch_set_reg;
  reg [WAY_W-1:0] fill_touch_way_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ld_touch_reg   <= 1'b0;
      st_touch_reg   <= 1'b0;
      fill_touch_reg <= 1'b0;
    end else begin
      ld_touch_reg   <= ld_upd_valid;
      st_touch_reg   <= st_upd_valid;
      fill_touch_reg <= fill_upd_valid;
    end
  end

  always @(posedge clk) begin
    ld_touch_set_reg   <= ld_upd_set;
    ld_touch_way_reg   <= ld_upd_way;
    st_touch_set_reg   <= st_upd_set;
    st_touch_way_reg   <= st_upd_way;
    fill_touch_set_reg <= fill_upd_set;
    fill_touch_way_reg <= fill_upd_way;
  end

  // Keep PLRU per set
  wire [SETS*PLRU_W-1:0] set_plru;

  genvar set;
  generate
    for (set = 0; set < SETS; set = set + 1) begin : g_set
      reg [PLRU_W-1:0] plru_reg;
      reg [PLRU_W-1:0] plru_view;

      // Apply the pending load, store and fill touches in turn
      always @* begin
        plru_view = plru_reg;
        if (ld_touch_reg && ld_touch_set_reg == set[SET_W-1:0]) begin
          plru_view = plru_touch(plru_view, ld_touch_way_reg);
        end
        if (st_touch_reg && st_touch_set_reg == set[SET_W-1:0]) begin
          plru_view = plru_touch(plru_view, st_touch_way_reg);
        end
        if (fill_touch_reg && fill_touch_set_reg == set[SET_W-1:0]) begin
          plru_view = plru_touch(plru_view, fill_touch_way_reg);
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          plru_reg <= {PLRU_W{1'b0}};
        end else begin
          plru_reg <= plru_view;
        end
      end

      assign set_plru[set*PLRU_W+:PLRU_W] = plru_view;
    end
  endgenerate

  // Decode the snoop set a cycle ahead
  // The snoop sends its P2 set in P1 with its tag read, so the wide set
  // mux becomes an AND-OR on a registered one-hot and stays off the late
  // snoop answer.
  reg [SETS-1:0] snp_sel_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      snp_sel_reg <= {SETS{1'b0}};
    end else begin
      snp_sel_reg <= SET_ONE << snp_st_set;
    end
  end

  // Read line state by set
  assign ld_st_valid   = valid_reg[ld_st_set*WAYS+:WAYS];
  assign ld_st_unique  = unique_reg[ld_st_set*WAYS+:WAYS];
  assign ld_st_dirty   = dirty_reg[ld_st_set*WAYS+:WAYS];
  assign st_st_valid   = valid_reg[st_st_set*WAYS+:WAYS];
  assign st_st_unique  = unique_reg[st_st_set*WAYS+:WAYS];
  assign st_st_dirty   = dirty_reg[st_st_set*WAYS+:WAYS];
  assign vic_st_valid  = valid_reg[vic_st_set*WAYS+:WAYS];
  assign vic_st_unique = unique_reg[vic_st_set*WAYS+:WAYS];
  assign vic_st_dirty  = dirty_reg[vic_st_set*WAYS+:WAYS];
  assign vic_st_plru   = set_plru[vic_st_set*PLRU_W+:PLRU_W];

  genvar hart_id;
  generate
    for (hart_id = 0; hart_id < NUM_HARTS; hart_id = hart_id + 1) begin : g_hart
      wire [LINES-1:0] hart_rbits;
      wire [LINES-1:0] hart_wbits;

      assign hart_rbits = rbits_reg[hart_id*LINES+:LINES];
      assign hart_wbits = wbits_reg[hart_id*LINES+:LINES];
      assign ld_st_r[hart_id*WAYS+:WAYS] = hart_rbits[ld_st_set*WAYS+:WAYS];
      assign ld_st_w[hart_id*WAYS+:WAYS] = hart_wbits[ld_st_set*WAYS+:WAYS];
      assign st_st_r[hart_id*WAYS+:WAYS] = hart_rbits[st_st_set*WAYS+:WAYS];
      assign st_st_w[hart_id*WAYS+:WAYS] = hart_wbits[st_st_set*WAYS+:WAYS];
      assign vic_st_r[hart_id*WAYS+:WAYS] = hart_rbits[vic_st_set*WAYS+:WAYS];
      assign vic_st_w[hart_id*WAYS+:WAYS] = hart_wbits[vic_st_set*WAYS+:WAYS];
    end
  endgenerate

  // Read the snoop set through its one-hot
  reg     [          WAYS-1:0] snp_valid_or;
  reg     [          WAYS-1:0] snp_unique_or;
  reg     [          WAYS-1:0] snp_dirty_or;
  reg     [NUM_HARTS*WAYS-1:0] snp_r_or;
  reg     [NUM_HARTS*WAYS-1:0] snp_w_or;
  integer                      snp_set;
  integer                      snp_hart;

  always @* begin
    snp_valid_or  = {WAYS{1'b0}};
    snp_unique_or = {WAYS{1'b0}};
    snp_dirty_or  = {WAYS{1'b0}};
    snp_r_or      = {(NUM_HARTS * WAYS) {1'b0}};
    snp_w_or      = {(NUM_HARTS * WAYS) {1'b0}};
    for (snp_set = 0; snp_set < SETS; snp_set = snp_set + 1) begin
      if (snp_sel_reg[snp_set]) begin
        snp_valid_or  = snp_valid_or | valid_reg[snp_set*WAYS+:WAYS];
        snp_unique_or = snp_unique_or | unique_reg[snp_set*WAYS+:WAYS];
        snp_dirty_or  = snp_dirty_or | dirty_reg[snp_set*WAYS+:WAYS];
        for (snp_hart = 0; snp_hart < NUM_HARTS; snp_hart = snp_hart + 1) begin
          snp_r_or[snp_hart*WAYS+:WAYS] = snp_r_or[snp_hart*WAYS+:WAYS] |
              rbits_reg[snp_hart*LINES+snp_set*WAYS+:WAYS];
          snp_w_or[snp_hart*WAYS+:WAYS] = snp_w_or[snp_hart*WAYS+:WAYS] |
              wbits_reg[snp_hart*LINES+snp_set*WAYS+:WAYS];
        end
      end
    end
  end

  assign snp_st_valid  = snp_valid_or;
  assign snp_st_unique = snp_unique_or;
  assign snp_st_dirty  = snp_dirty_or;
  assign snp_st_r      = snp_r_or;
  assign snp_st_w      = snp_w_or;

endmodule
