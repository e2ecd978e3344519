// MSHR allocation and tag-write sequencer
`include "rbh_defs.vh"

module rbh_mshr_alloc #(
    parameter NUM_HARTS = 1,
    parameter SETS      = `RBH_SETS_DEF,
    parameter WAYS      = `RBH_WAYS_DEF,
    parameter MSHRS     = `RBH_MSHRS_DEF,
    parameter WBUF      = `RBH_WBUF_DEF,
    parameter SET_W     = $clog2(SETS),
    parameter WAY_W     = $clog2(WAYS),
    parameter TAG_W     = `RBH_LINE_W - SET_W,
    parameter MSHR_W    = $clog2(MSHRS),
    parameter WBUF_W    = $clog2(WBUF)
) (
    input wire clk,
    input wire rst_n,

    // entry state
    input wire [            MSHRS-1:0] alloc_want,
    input wire [            MSHRS-1:0] tag_want,
    input wire [MSHRS*`RBH_LINE_W-1:0] entry_line,
    input wire [      MSHRS*WAY_W-1:0] entry_way,
    input wire [            MSHRS-1:0] entry_held,
    input wire [            MSHRS-1:0] entry_valid,

    // allocation events
    output wire              alloc_take,
    output wire [MSHR_W-1:0] alloc_take_id,
    output wire              alloc_miss,
    output wire [MSHR_W-1:0] alloc_miss_id,
    output wire              alloc_fail,
    output wire              alloc_done,
    output wire [MSHR_W-1:0] alloc_id,
    output wire [ WAY_W-1:0] alloc_way,
    output wire              tag_take,
    output wire [MSHR_W-1:0] tag_take_id,
    output wire              tag_done,
    output wire [MSHR_W-1:0] tag_id,

    // pipe stages that can hit the victim
    input wire                   ld_l1_valid,
    input wire                   ld_l1_fresh,
    input wire                   ld_l1_woken,
    input wire [`RBH_LINE_W-1:0] ld_l2_line,
    input wire                   st_s2_valid,
    input wire [`RBH_LINE_W-1:0] st_s2_line,
    input wire                   snp_p1_valid,
    input wire [`RBH_LINE_W-1:0] snp_p1_line,

    // victim choice
    output wire [      SET_W-1:0] vic_set,
    output reg  [       WAYS-1:0] vic_excl,
    input  wire [       WAYS-1:0] cc_lock_mask,
    output wire                   vt_req,
    output wire [      SET_W-1:0] vt_set,
    input  wire                   vt_gnt,
    input  wire [ WAYS*TAG_W-1:0] vic_tags,
    input  wire                   vic_found,
    input  wire [      WAY_W-1:0] vic_way,
    input  wire [  `RBH_VK_W-1:0] vic_kind,
    input  wire [  NUM_HARTS-1:0] vic_sig_insert,
    input  wire                   vic_capacity,
    input  wire [  NUM_HARTS-1:0] vic_capacity_harts,
    output wire [  NUM_HARTS-1:0] cap_det,
    output wire [`RBH_LINE_W-1:0] cap_line,

    // victim invalidate, eviction and tag writes
    output wire             alloc_upd_valid,
    output wire [SET_W-1:0] alloc_upd_set,
    output wire [WAY_W-1:0] alloc_upd_way,
    output wire             ev_drain_valid,
    output wire [SET_W-1:0] ev_drain_set,
    output wire [WAY_W-1:0] ev_drain_way,
    input  wire             ev_drain_busy,
    output wire             ev_lr_req,
    output wire [SET_W-1:0] ev_lr_set,
    output wire [WAY_W-1:0] ev_lr_way,
    input  wire             ev_lr_gnt,
    output wire [      2:0] tw_req,
    output wire [SET_W-1:0] tw_set,
    output wire [WAY_W-1:0] tw_way,
    output wire [TAG_W-1:0] tw_tag,
    input  wire [      2:0] tw_gnt,

    // write-back buffer and signature
    output wire                   wbe_valid,
    output wire [  `RBH_VK_W-1:0] wbe_kind,
    output wire [`RBH_LINE_W-1:0] wbe_line,
    input  wire                   wbe_ready,
    input  wire [     WBUF_W-1:0] wbe_id,
    output wire                   wbe_cap_valid,
    output wire [     WBUF_W-1:0] wbe_cap_id,
    output wire [  NUM_HARTS-1:0] sig_ins_valid,
    output wire [`RBH_LINE_W-1:0] sig_ins_line,

    // transaction ends
    input wire [NUM_HARTS-1:0] commit_point,
    input wire [NUM_HARTS-1:0] abort_point
);

  localparam LINE_W = `RBH_LINE_W;
  localparam VT_WAIT_W = 5;
  localparam [VT_WAIT_W-1:0] VT_WAIT_MAX = 5'd20;
  localparam TW_WAIT_W = 4;
  localparam [TW_WAIT_W-1:0] TW_WAIT_MAX = 4'd15;

  // Tag read stage
  reg                     t_valid_reg;
  reg     [   MSHR_W-1:0] t_id_reg;
  reg     [    SET_W-1:0] t_set_reg;
  reg     [   LINE_W-1:0] t_line_reg;

  // Victim choice stage
  reg                     v_valid_reg;
  reg     [   MSHR_W-1:0] v_id_reg;
  reg     [    SET_W-1:0] v_set_reg;
  reg     [   LINE_W-1:0] v_line_reg;

  // Eviction stage
  reg                     e_valid_reg;
  reg     [   MSHR_W-1:0] e_id_reg;
  reg     [    SET_W-1:0] e_set_reg;
  reg     [    WAY_W-1:0] e_way_reg;
  reg     [`RBH_VK_W-1:0] e_kind_reg;
  reg     [NUM_HARTS-1:0] e_sig_reg;
  reg     [    TAG_W-1:0] e_tag_reg;
  reg                     e_touched_reg;

  // Waiting eviction
  reg                     wait_valid_reg;
  reg     [   MSHR_W-1:0] wait_id_reg;
  reg     [    SET_W-1:0] wait_set_reg;
  reg     [    WAY_W-1:0] wait_way_reg;
  reg     [`RBH_VK_W-1:0] wait_kind_reg;
  reg     [NUM_HARTS-1:0] wait_sig_reg;
  reg     [    TAG_W-1:0] wait_tag_reg;
  reg                     wait_touched_reg;

  // Capture strobe for the line read
  reg                     cap_valid_reg;
  reg     [   WBUF_W-1:0] cap_id_reg;

  // Tag-write slot
  reg                     ts_valid_reg;
  reg     [   MSHR_W-1:0] ts_id_reg;
  reg     [    SET_W-1:0] ts_set_reg;
  reg     [    WAY_W-1:0] ts_way_reg;
  reg     [    TAG_W-1:0] ts_tag_reg;
  reg     [          2:0] ts_pend_reg;

  reg     [    MSHRS-1:0] alloc_ready;
  reg     [   MSHR_W-1:0] pick_alloc;
  reg                     any_alloc;
  reg     [   MSHR_W-1:0] pick_tag;
  reg                     any_tag;
  reg     [   MSHR_W-1:0] rr_reg;
  integer                 i;

  wire    [          2:0] ts_pend_next = ts_pend_reg & ~tw_gnt;

  // Keep misses to the set of the waiting eviction out of the pipe
  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      alloc_ready[i] = alloc_want[i] &&
          !(wait_valid_reg && entry_line[i*LINE_W+:SET_W] == wait_set_reg);
    end
  end

  // Put entries that bounced behind the others
  // An entry whose eviction bounced cannot take an entry of the wbuf before
  // the waiting register empties, so a miss that can proceed, such as one to
  // a free way, goes first instead of waiting for its turn among them.
  reg  [MSHRS-1:0] bounced_reg;
  wire [MSHRS-1:0] alloc_fresh = alloc_ready & ~bounced_reg;
  wire [MSHRS-1:0] alloc_pool = alloc_fresh != {MSHRS{1'b0}} ? alloc_fresh : alloc_ready;

  // Pick the next entry for allocation, round robin
  always @* begin
    any_alloc  = 1'b0;
    pick_alloc = {MSHR_W{1'b0}};
    for (i = MSHRS; i >= 1; i = i - 1) begin
      if (alloc_pool[rr_reg+i[MSHR_W-1:0]]) begin
        any_alloc  = 1'b1;
        pick_alloc = rr_reg + i[MSHR_W-1:0];
      end
    end
  end

  // Pick the next entry for tag writes
  always @* begin
    any_tag  = 1'b0;
    pick_tag = {MSHR_W{1'b0}};
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (tag_want[i]) begin
        any_tag  = 1'b1;
        pick_tag = i[MSHR_W-1:0];
      end
    end
  end

  // Exclude ways held by entries or chosen by the allocation ahead
  always @* begin
    vic_excl = cc_lock_mask;
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (entry_held[i] && entry_line[i*LINE_W+:SET_W] == v_set_reg) begin
        vic_excl[entry_way[i*WAY_W+:WAY_W]] = 1'b1;
      end
    end
    if (e_valid_reg && e_set_reg == v_set_reg) begin
      vic_excl[e_way_reg] = 1'b1;
    end
    if (wait_valid_reg && wait_set_reg == v_set_reg) begin
      vic_excl[wait_way_reg] = 1'b1;
    end
  end

  // Track the pipe stages that can touch the victim line
  // The eviction is checked against the line addresses held in the L2, S2 and
  // P2 stage registers, in this cycle and in the victim-choice cycle, rather
  // than against their hit ways. The hit ways come late from the state read
  // and would put the eviction behind the store and snoop decisions.
  reg              l2_busy_reg;
  reg              l3_busy_reg;
  reg [LINE_W-1:0] l3_line_reg;
  reg              s3_busy_reg;
  reg [LINE_W-1:0] s3_line_reg;
  reg              p2_busy_reg;
  reg [LINE_W-1:0] p2_line_reg;
  reg              p3_busy_reg;
  reg [LINE_W-1:0] p3_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      l2_busy_reg <= 1'b0;
      l3_busy_reg <= 1'b0;
      s3_busy_reg <= 1'b0;
      p2_busy_reg <= 1'b0;
      p3_busy_reg <= 1'b0;
    end else begin
      l2_busy_reg <= ld_l1_valid;
      l3_busy_reg <= l2_busy_reg;
      s3_busy_reg <= st_s2_valid;
      p2_busy_reg <= snp_p1_valid;
      p3_busy_reg <= p2_busy_reg;
    end
  end

  always @(posedge clk) begin
    l3_line_reg <= ld_l2_line;
    s3_line_reg <= st_s2_line;
    p2_line_reg <= snp_p1_line;
    p3_line_reg <= p2_line_reg;
  end

  // Cancel an eviction whose line a pipe stage holds
  // An invalid way cannot be hit, so its allocation never yields.
  wire [LINE_W-1:0] e_line = {e_tag_reg, e_set_reg};
  wire e_touched = (l2_busy_reg && ld_l2_line == e_line) || (l3_busy_reg && l3_line_reg == e_line) ||
      (st_s2_valid && st_s2_line == e_line) || (s3_busy_reg && s3_line_reg == e_line) ||
      (p2_busy_reg && p2_line_reg == e_line) || (p3_busy_reg && p3_line_reg == e_line);

  wire [LINE_W-1:0] wait_line = {wait_tag_reg, wait_set_reg};
  wire wait_touched = (l2_busy_reg && ld_l2_line == wait_line) ||
      (l3_busy_reg && l3_line_reg == wait_line) || (st_s2_valid && st_s2_line == wait_line) ||
      (s3_busy_reg && s3_line_reg == wait_line) || (p2_busy_reg && p2_line_reg == wait_line) ||
      (p3_busy_reg && p3_line_reg == wait_line);

  // Give the event ports to the waiting eviction or to the eviction stage
  // The waiting eviction has them while the wbuf can take an entry or the
  // stage is empty. The choice reads flops and wbe_ready only, so the victim
  // address into the line decode of rbh_arrays stays off the grant path.
  wire wait_turn = wait_valid_reg && (wbe_ready || !e_valid_reg);
  wire e_turn = e_valid_reg && !wait_turn;

  // Retire the waiting eviction
  // A hit seen while the other side had the ports is kept until its turn.
  wire wait_dirty = wait_kind_reg == `RBH_VK_WB_RELEASE || wait_kind_reg == `RBH_VK_WB_KEEP;
  wire wait_hit = wait_touched || wait_touched_reg;
  wire wait_cancel = wait_turn && wait_hit;
  wire wait_go = wait_turn && !wait_hit && wbe_ready && (!wait_dirty || (!ev_drain_busy && ev_lr_gnt));

  // Resolve the eviction stage
  // An eviction that cannot take its entry now moves to the waiting register,
  // so the misses behind it go on. With that register full it is dropped and
  // its entry retries, because a second eviction could not take an entry either.
  wire e_dirty = e_kind_reg == `RBH_VK_WB_RELEASE || e_kind_reg == `RBH_VK_WB_KEEP;
  wire e_needs_wb = e_dirty || e_kind_reg == `RBH_VK_EVICT;
  wire e_hit = e_kind_reg != `RBH_VK_NONE && (e_touched || e_touched_reg);
  wire e_ready = !e_needs_wb ||
      (!wait_valid_reg && wbe_ready && (!e_dirty || (!ev_drain_busy && ev_lr_gnt)));
  wire e_cancel = e_turn && e_hit;
  wire e_go = e_turn && !e_hit && e_ready;
  wire e_park = e_turn && !e_hit && !e_ready && !wait_valid_reg;
  wire e_bounce = e_turn && !e_hit && !e_ready && wait_valid_reg;
  wire e_free = !e_valid_reg || e_turn;

  // Ask for the line read of the eviction that could go in this cycle
  wire wait_read = wait_turn && wait_dirty && !wait_hit;
  wire e_read = e_valid_reg && e_dirty && !e_hit;
  wire lr_want = (wait_valid_reg ? wait_read : e_read) && !ev_drain_busy && wbe_ready;

  // Forget the read set at a commit or abort point
  // The signature bits and a kind chosen for a read-set line are taken at
  // victim choice. A hart that commits or aborts before the eviction goes
  // clears its bit, and a line left in no read set is evicted as an ordinary
  // line. The point of the victim-choice cycle is applied to the capture,
  // because the R bits read in that cycle clear at its end. An insert made
  // in the point cycle itself is left to the signature, whose clear wins, to
  // keep the late commit point off the insert port.
  wire [NUM_HARTS-1:0] tx_end = commit_point | abort_point;
  wire [NUM_HARTS-1:0] v_sig = vic_sig_insert & ~tx_end;
  wire [NUM_HARTS-1:0] e_sig_left = e_sig_reg & ~tx_end;
  wire [NUM_HARTS-1:0] wait_sig_left = wait_sig_reg & ~tx_end;

  function [`RBH_VK_W-1:0] unread_kind;
    input [`RBH_VK_W-1:0] kind;
    input [NUM_HARTS-1:0] sig;
    begin
      unread_kind = kind;
      if (sig == {NUM_HARTS{1'b0}}) begin
        if (kind == `RBH_VK_WB_KEEP) begin
          unread_kind = `RBH_VK_WB_RELEASE;
        end else if (kind == `RBH_VK_SILENT) begin
          unread_kind = `RBH_VK_EVICT;
        end
      end
    end
  endfunction

  // Drop a victim that finds the eviction stage busy
  // Its tag read data is gone in the next cycle, so the entry retries. A victim
  // in the set of the waiting eviction, or of one moving there, retries too,
  // so that no miss passes an older eviction in its own set.
  wire v_blocked = (wait_valid_reg && wait_set_reg == v_set_reg) || (e_park && e_set_reg == v_set_reg);
  wire v_ok = v_valid_reg && vic_found && !vic_capacity && e_free && !v_blocked;
  wire v_fail = v_valid_reg && !v_ok;

  // Find whether the misses now in L2 and S2 can take the last free MSHRs
  wire [MSHRS-1:0] entry_idle = ~entry_valid;
  wire one_idle = (entry_idle & (entry_idle - 1'b1)) == {MSHRS{1'b0}};
  wire mshrs_taken = entry_idle == {MSHRS{1'b0}} || (one_idle && (l2_busy_reg || st_s2_valid));

  // Let fresh and woken loads have tag copy A for a while
  // A burst of misses then reaches the MSHRs on consecutive cycles and is
  // allocated one per cycle after it, instead of making its own loads replay.
  // A fresh load stops holding the victim read off once the MSHRs are taken,
  // and a replayed load never does, because a load that misses then waits
  // for these very allocations and would replay in nearly every cycle. A
  // woken load always may, because its entry has to finish. The wait is
  // bounded so a stream of hits cannot starve an allocation.
  reg [VT_WAIT_W-1:0] vt_wait_reg;
  wire vt_hold = (ld_l1_woken || (ld_l1_fresh && !mshrs_taken)) && vt_wait_reg != VT_WAIT_MAX;

  // Repay loads that lost copy A to a failed allocation
  // A victim read that refused a load and whose allocation then fails (dropped
  // at victim choice, cancelled or bounced) owes copy A to the next load.
  // Allocations retried while they cannot proceed, as when evictions bounce
  // while the home withholds its write-back acknowledgments, would otherwise
  // keep a replayed hit out. A successful allocation owes nothing, so misses
  // still allocate back to back.
  reg v_refused_reg;
  reg e_refused_reg;
  reg load_owed_reg;
  wire v_wasted = v_fail && v_refused_reg;
  wire e_wasted = (e_cancel || e_bounce) && e_refused_reg;
  wire vt_yield = vt_hold || (ld_l1_valid && load_owed_reg);
  wire t_move = t_valid_reg && vt_gnt;
  wire t_load = any_alloc && (!t_valid_reg || t_move);

  // Allocation pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      t_valid_reg   <= 1'b0;
      v_valid_reg   <= 1'b0;
      e_valid_reg   <= 1'b0;
      cap_valid_reg <= 1'b0;
      rr_reg        <= {MSHR_W{1'b0}};
      vt_wait_reg   <= {VT_WAIT_W{1'b0}};
      v_refused_reg <= 1'b0;
      e_refused_reg <= 1'b0;
      load_owed_reg <= 1'b0;
    end else begin
      if (t_load) begin
        t_valid_reg <= 1'b1;
        rr_reg      <= pick_alloc;
      end else if (t_move) begin
        t_valid_reg <= 1'b0;
      end
      if (!t_valid_reg || t_move) begin
        vt_wait_reg <= {VT_WAIT_W{1'b0}};
      end else if (vt_yield) begin
        vt_wait_reg <= vt_wait_reg + 1'b1;
      end
      v_valid_reg <= t_move;
      if (v_ok) begin
        e_valid_reg <= 1'b1;
      end else if (e_turn) begin
        e_valid_reg <= 1'b0;
      end
      cap_valid_reg <= (wait_go && wait_dirty) || (e_go && e_dirty);

      // Carry the refused load with the victim read and settle the debt
      v_refused_reg <= t_move && ld_l1_valid;
      if (v_ok) begin
        e_refused_reg <= v_refused_reg;
      end
      if (v_wasted || e_wasted) begin
        load_owed_reg <= 1'b1;
      end else if (ld_l1_valid && !vt_req && !tw_req[0]) begin
        load_owed_reg <= 1'b0;
      end
    end
  end

  // Mark bounced entries until the waiting register empties
  genvar b;
  generate
    for (b = 0; b < MSHRS; b = b + 1) begin : g_bounced
      localparam [MSHR_W-1:0] ENTRY_ID = b;

      always @(posedge clk) begin
        if (!rst_n || !wait_valid_reg || !entry_valid[b]) begin
          bounced_reg[b] <= 1'b0;
        end else if (e_bounce && e_id_reg == ENTRY_ID) begin
          bounced_reg[b] <= 1'b1;
        end
      end
    end
  endgenerate

  // Waiting eviction and the hits seen while a side waits for its turn
  always @(posedge clk) begin
    if (!rst_n) begin
      wait_valid_reg   <= 1'b0;
      wait_touched_reg <= 1'b0;
      e_touched_reg    <= 1'b0;
    end else begin
      if (e_park) begin
        wait_valid_reg <= 1'b1;
      end else if (wait_go || wait_cancel) begin
        wait_valid_reg <= 1'b0;
      end
      if (e_park) begin
        wait_touched_reg <= 1'b0;
      end else if (wait_valid_reg && !wait_turn && wait_touched) begin
        wait_touched_reg <= 1'b1;
      end
      if (v_ok) begin
        e_touched_reg <= 1'b0;
      end else if (e_valid_reg && !e_turn && e_touched) begin
        e_touched_reg <= 1'b1;
      end
    end
  end

  // Stage payloads
  always @(posedge clk) begin
    if (t_load) begin
      t_id_reg   <= pick_alloc;
      t_line_reg <= entry_line[pick_alloc*LINE_W+:LINE_W];
      t_set_reg  <= entry_line[pick_alloc*LINE_W+:SET_W];
    end
    if (t_move) begin
      v_id_reg   <= t_id_reg;
      v_set_reg  <= t_set_reg;
      v_line_reg <= t_line_reg;
    end
    if (v_ok) begin
      e_id_reg   <= v_id_reg;
      e_set_reg  <= v_set_reg;
      e_way_reg  <= vic_way;
      e_kind_reg <= unread_kind(vic_kind, v_sig);
      e_sig_reg  <= v_sig;
      e_tag_reg  <= vic_tags[vic_way*TAG_W+:TAG_W];
    end else begin
      e_kind_reg <= unread_kind(e_kind_reg, e_sig_left);
      e_sig_reg  <= e_sig_left;
    end
    if (e_park) begin
      wait_id_reg   <= e_id_reg;
      wait_set_reg  <= e_set_reg;
      wait_way_reg  <= e_way_reg;
      wait_kind_reg <= unread_kind(e_kind_reg, e_sig_left);
      wait_sig_reg  <= e_sig_left;
      wait_tag_reg  <= e_tag_reg;
    end else begin
      wait_kind_reg <= unread_kind(wait_kind_reg, wait_sig_left);
      wait_sig_reg  <= wait_sig_left;
    end
    if (wait_go || e_go) begin
      cap_id_reg <= wbe_id;
    end
  end

  // Let a victim tag read go ahead of a copy-A tag write, for a while
  // Misses are then not cut to one every two cycles, and the write only has to
  // land before the fill. The wait is bounded because fills, and the DAT
  // credits they return, wait for the write.
  reg [TW_WAIT_W-1:0] tw_wait_reg;
  wire tw_yield = vt_req && tw_wait_reg != TW_WAIT_MAX;

  always @(posedge clk) begin
    if (!rst_n || !ts_valid_reg || !ts_pend_reg[0]) begin
      tw_wait_reg <= {TW_WAIT_W{1'b0}};
    end else if (tw_yield) begin
      tw_wait_reg <= tw_wait_reg + 1'b1;
    end
  end

  // Tag-write slot
  always @(posedge clk) begin
    if (!rst_n) begin
      ts_valid_reg <= 1'b0;
      ts_pend_reg  <= 3'b000;
    end else if (!ts_valid_reg) begin
      ts_valid_reg <= any_tag;
      ts_pend_reg  <= any_tag ? 3'b111 : 3'b000;
    end else begin
      ts_pend_reg <= ts_pend_next;
      if (ts_pend_next == 3'b000) begin
        ts_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!ts_valid_reg && any_tag) begin
      ts_id_reg  <= pick_tag;
      ts_set_reg <= entry_line[pick_tag*LINE_W+:SET_W];
      ts_tag_reg <= entry_line[pick_tag*LINE_W+SET_W+:TAG_W];
      ts_way_reg <= entry_way[pick_tag*WAY_W+:WAY_W];
    end
  end

  assign alloc_take      = t_load;
  assign alloc_take_id   = pick_alloc;
  assign alloc_miss      = v_fail;
  assign alloc_miss_id   = v_id_reg;
  assign alloc_fail      = wait_cancel || e_cancel || e_bounce;
  assign alloc_done      = wait_go || e_go;
  assign alloc_id        = wait_turn ? wait_id_reg : e_id_reg;
  assign alloc_way       = wait_turn ? wait_way_reg : e_way_reg;
  assign tag_take        = !ts_valid_reg && any_tag;
  assign tag_take_id     = pick_tag;
  assign tag_done        = ts_valid_reg && ts_pend_next == 3'b000;
  assign tag_id          = ts_id_reg;

  assign vt_req          = t_valid_reg && !vt_yield;
  assign vt_set          = t_set_reg;
  assign vic_set         = v_set_reg;
  assign cap_det         = (v_valid_reg && vic_capacity) ? vic_capacity_harts : {NUM_HARTS{1'b0}};
  assign cap_line        = v_line_reg;

  assign alloc_upd_valid = wait_go || e_go;
  assign alloc_upd_set   = wait_turn ? wait_set_reg : e_set_reg;
  assign alloc_upd_way   = wait_turn ? wait_way_reg : e_way_reg;

  // Drain and read the line of the waiting eviction ahead of the stage's
  assign ev_drain_valid  = wait_valid_reg ? wait_dirty : e_valid_reg && e_dirty;
  assign ev_drain_set    = wait_valid_reg ? wait_set_reg : e_set_reg;
  assign ev_drain_way    = wait_valid_reg ? wait_way_reg : e_way_reg;
  assign ev_lr_req       = lr_want;
  assign ev_lr_set       = wait_valid_reg ? wait_set_reg : e_set_reg;
  assign ev_lr_way       = wait_valid_reg ? wait_way_reg : e_way_reg;
  assign tw_req          = ts_valid_reg ? ts_pend_reg & {2'b11, !tw_yield} : 3'b000;
  assign tw_set          = ts_set_reg;
  assign tw_way          = ts_way_reg;
  assign tw_tag          = ts_tag_reg;

  assign wbe_valid       = wait_go || (e_go && e_needs_wb);
  assign wbe_kind        = wait_valid_reg ? wait_kind_reg : e_kind_reg;
  assign wbe_line        = wait_valid_reg ? wait_line : e_line;
  assign wbe_cap_valid   = cap_valid_reg;
  assign wbe_cap_id      = cap_id_reg;
  assign sig_ins_valid   = wait_go ? wait_sig_reg : e_go ? e_sig_reg : {NUM_HARTS{1'b0}};
  assign sig_ins_line    = wait_turn ? wait_line : e_line;

endmodule
