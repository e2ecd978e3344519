// Snoop pipeline and response slots
`include "rbh_defs.vh"

module rbh_snoop #(
    parameter NUM_HARTS   = 1,
    parameter SETS        = `RBH_SETS_DEF,
    parameter WAYS        = `RBH_WAYS_DEF,
    parameter MSHRS       = `RBH_MSHRS_DEF,
    parameter WBUF        = `RBH_WBUF_DEF,
    parameter SNP_CREDITS = `RBH_SNP_CREDITS_DEF,
    parameter SET_W       = $clog2(SETS),
    parameter WAY_W       = $clog2(WAYS),
    parameter TAG_W       = `RBH_LINE_W - SET_W,
    parameter MSHR_W      = $clog2(MSHRS),
    parameter WBUF_W      = $clog2(WBUF)
) (
    input wire clk,
    input wire rst_n,

    // snoop accepted on a granted credit (P0), slot release
    input  wire                     sin_valid,
    input  wire [`RBH_SNP_OP_W-1:0] sin_op,
    input  wire [  `RBH_LINE_W-1:0] sin_line,
    input  wire [`RBH_SNP_ID_W-1:0] sin_id,
    output wire                     slot_release,

    // snoop response and data
    output wire                     srsp_valid,
    input  wire                     srsp_ready,
    output wire [`RBH_SNP_ID_W-1:0] srsp_id,
    output wire [    `RBH_ST_W-1:0] srsp_state,
    output wire                     srsp_data,
    output wire                     sdat_valid,
    input  wire                     sdat_ready,
    output wire [`RBH_SNP_ID_W-1:0] sdat_id,
    output wire                     sdat_beat,
    output wire [  `RBH_BEAT_W-1:0] sdat_data,

    // tag copy C and line state, both set in P1 and read in P2
    output wire                      snp_tag_req,
    output wire [         SET_W-1:0] snp_tag_set,
    input  wire [    WAYS*TAG_W-1:0] snp_tag_rdata,
    output wire [         SET_W-1:0] snp_st_set,
    input  wire [          WAYS-1:0] snp_st_valid,
    input  wire [          WAYS-1:0] snp_st_unique,
    input  wire [          WAYS-1:0] snp_st_dirty,
    input  wire [NUM_HARTS*WAYS-1:0] snp_st_r,
    input  wire [NUM_HARTS*WAYS-1:0] snp_st_w,
    output wire                      snp_upd_valid,
    output wire                      snp_upd_inv,
    output wire [         SET_W-1:0] snp_upd_set,
    output wire [         WAY_W-1:0] snp_upd_way,

    // P2 hit broadcast to the store pipe and the MSHRs
    output wire             p2_hit_valid,
    output wire             p2_hit_inv,
    output wire [SET_W-1:0] p2_hit_set,
    output wire [WAY_W-1:0] p2_hit_way,

    // line reads for snoop data, and the merge-buffer drain of the line
    output wire [      SNP_CREDITS-1:0] snp_drain_valid,
    output wire [SNP_CREDITS*SET_W-1:0] snp_drain_set,
    output wire [SNP_CREDITS*WAY_W-1:0] snp_drain_way,
    input  wire [      SNP_CREDITS-1:0] snp_drain_busy,
    output wire [      SNP_CREDITS-1:0] snp_drain_copy,

    // queued clean copies of the slot lines, and the copies a line read takes
    output wire [       SNP_CREDITS-1:0] snp_copy_by_id,
    output wire [SNP_CREDITS*WBUF_W-1:0] snp_copy_id,
    input  wire [       SNP_CREDITS-1:0] snp_copy_present,
    input  wire [ SNP_CREDITS*SET_W-1:0] snp_copy_set,
    input  wire [ SNP_CREDITS*WAY_W-1:0] snp_copy_way,
    output wire [       SNP_CREDITS-1:0] snp_copy_read,
    output wire [              WAYS-1:0] snp_drain_ways,
    output wire                      snp_lr_req,
    output wire [         SET_W-1:0] snp_lr_set,
    output wire [         WAY_W-1:0] snp_lr_way,
    output wire                      snp_lr_held,
    input  wire                      snp_lr_gnt,
    input  wire [`RBH_LINE_BITS-1:0] line_rdata,

    // R bits set by a load in L2 this cycle
    input wire                   l2_hit_valid,
    input wire [      SET_W-1:0] l2_hit_set,
    input wire [      WAY_W-1:0] l2_hit_way,
    input wire                   l2_hit_tx,
    input wire [`RBH_HART_W-1:0] l2_hit_hart,

    // signature query in P1, hit in P2
    output wire                   ssq_valid,
    output wire [`RBH_LINE_W-1:0] ssq_line,
    input  wire [  NUM_HARTS-1:0] ssq_hit,

    // MSHR lookup in P2 (comb) and lost shared copy
    output wire [`RBH_LINE_W-1:0] snq_line,
    input  wire                   snq_hit,
    input  wire [     MSHR_W-1:0] snq_id,
    input  wire                   snq_upg_pending,
    input  wire                   snq_data_recv,
    output wire                   snl_valid,
    output wire [     MSHR_W-1:0] snl_id,

    // write-back buffer lookup in P2 and data read (comb)
    output wire [   `RBH_LINE_W-1:0] wsq_line,
    input  wire                      wsq_hit,
    input  wire [        WBUF_W-1:0] wsq_id,
    input  wire                      wsq_has_data,
    input  wire                      wsq_clean_copy,
    output wire [        WBUF_W-1:0] wsr_id,
    input  wire                      wsr_ready,
    input  wire [`RBH_LINE_BITS-1:0] wsr_data,

    // transactions
    input  wire [  NUM_HARTS-1:0] tx_active,
    input  wire [  NUM_HARTS-1:0] commit_point,
    input  wire [  NUM_HARTS-1:0] abort_point,
    output wire [  NUM_HARTS-1:0] conf_det,
    output wire [`RBH_LINE_W-1:0] conf_line,

    // ways invalidated by a snoop whose line read is still pending
    input  wire [SET_W-1:0] vic_set,
    output wire [ WAYS-1:0] snp_lock_mask,

    // protocol error: snoop to a line whose data arrived and awaits CompAck
    output wire proto_err
);

  localparam SLOTS = SNP_CREDITS;
  localparam SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam REL_W = $clog2(SLOTS + 1) + 1;
  localparam ID_W = `RBH_SNP_ID_W;
  localparam LINE_W = `RBH_LINE_W;
  localparam LINE_BITS = `RBH_LINE_BITS;
  localparam BEAT_W = `RBH_BEAT_W;
  localparam ST_W = `RBH_ST_W;

  // Slot records
  reg [    SLOTS-1:0] busy_reg;
  reg [    SLOTS-1:0] older_reg     [0:SLOTS-1];
  reg [    SLOTS-1:0] rsp_reg;
  reg [    SLOTS-1:0] dat_reg;
  reg [    SLOTS-1:0] ready_reg;
  reg [    SLOTS-1:0] beat_reg;
  reg [    SLOTS-1:0] lr_wait_reg;
  reg [    SLOTS-1:0] wb_wait_reg;
  reg [    SLOTS-1:0] copy_wait_reg;
  reg [    SLOTS-1:0] copy_by_id_reg;
  reg [    SLOTS-1:0] fold_reg;
  reg [     ID_W-1:0] slot_id_reg   [0:SLOTS-1];
  reg [     ST_W-1:0] slot_state_reg[0:SLOTS-1];
  reg [    SET_W-1:0] slot_set_reg  [0:SLOTS-1];
  reg [    WAY_W-1:0] slot_way_reg  [0:SLOTS-1];
  reg [   WBUF_W-1:0] slot_wbuf_reg [0:SLOTS-1];
  reg [LINE_BITS-1:0] slot_data_reg [0:SLOTS-1];

  // P0: take the lowest free slot
  reg [    SLOTS-1:0] alloc_onehot;
  reg [   SLOT_W-1:0] alloc_slot;

  always @* begin : b_alloc
    integer i;

    alloc_onehot = {SLOTS{1'b0}};
    alloc_slot   = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (!busy_reg[i]) begin
        alloc_onehot = {SLOTS{1'b0}};
        alloc_onehot[i] = sin_valid;
        alloc_slot = i[SLOT_W-1:0];
      end
    end
  end

  // P1 and P2 stage registers
  reg              p1_valid_reg;
  reg              p1_op_reg;
  reg [LINE_W-1:0] p1_line_reg;
  reg [  ID_W-1:0] p1_id_reg;
  reg [SLOT_W-1:0] p1_slot_reg;
  reg              p2_valid_reg;
  reg              p2_op_reg;
  reg [LINE_W-1:0] p2_line_reg;
  reg [  ID_W-1:0] p2_id_reg;
  reg [SLOT_W-1:0] p2_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= sin_valid;
      p2_valid_reg <= p1_valid_reg;
    end
  end

  always @(posedge clk) begin
    p1_op_reg   <= sin_op;
    p1_line_reg <= sin_line;
    p1_id_reg   <= sin_id;
    p1_slot_reg <= alloc_slot;
    p2_op_reg   <= p1_op_reg;
    p2_line_reg <= p1_line_reg;
    p2_id_reg   <= p1_id_reg;
    p2_slot_reg <= p1_slot_reg;
  end

  // P1: read tag copy C and query the signatures
  assign snp_tag_req = p1_valid_reg;
  assign snp_tag_set = p1_line_reg[SET_W-1:0];
  assign snp_st_set  = p1_line_reg[SET_W-1:0];
  assign ssq_valid   = p1_valid_reg;
  assign ssq_line    = p1_line_reg;

  // P2: compare tags
  wire [SET_W-1:0] p2_set;
  wire [TAG_W-1:0] p2_tag;
  reg  [ WAYS-1:0] way_match;
  reg  [WAY_W-1:0] hit_way;
  wire             line_hit;
  wire             line_dirty;

  assign p2_set = p2_line_reg[SET_W-1:0];
  assign p2_tag = p2_line_reg[LINE_W-1:SET_W];

  always @* begin : b_tags
    integer i;

    hit_way = {WAY_W{1'b0}};
    for (i = 0; i < WAYS; i = i + 1) begin
      way_match[i] = snp_st_valid[i] & (snp_tag_rdata[i*TAG_W+:TAG_W] == p2_tag);
      if (way_match[i]) begin
        hit_way = i[WAY_W-1:0];
      end
    end
  end

  assign line_hit   = |way_match;
  assign line_dirty = |(way_match & snp_st_unique & snp_st_dirty);

  // P2: collect R and W bits per hart, with the load setting R this cycle
  reg  [NUM_HARTS-1:0] r_hit;
  reg  [NUM_HARTS-1:0] w_hit;
  wire                 l2_same_line;
  wire [NUM_HARTS-1:0] live;
  wire                 w_dead;
  wire                 line_present;
  wire                 w_live;
  wire                 sig_live;
  wire                 dropped;

  assign l2_same_line = l2_hit_valid & l2_hit_tx & (l2_hit_set == p2_set) & way_match[l2_hit_way];

  always @* begin : b_bits
    integer i;

    for (i = 0; i < NUM_HARTS; i = i + 1) begin
      r_hit[i] = (|(snp_st_r[i*WAYS+:WAYS] & way_match)) |
          (l2_same_line & ({{(32 - `RBH_HART_W) {1'b0}}, l2_hit_hart} == i));
      w_hit[i] = |(snp_st_w[i*WAYS+:WAYS] & way_match);
    end
  end

  // A hart at its commit point counts as committed, at its abort point as
  // aborted with its W lines already gone.
  assign live         = tx_active & ~commit_point & ~abort_point;
  assign w_dead       = |(w_hit & abort_point);
  assign line_present = line_hit & ~w_dead;
  assign w_live       = |(w_hit & live);
  assign sig_live     = |(ssq_hit & live);
  assign dropped      = snq_hit & snq_data_recv;

  // P2: detect conflicts
  reg [NUM_HARTS-1:0] conflict;

  always @* begin : b_conflict
    integer i;

    for (i = 0; i < NUM_HARTS; i = i + 1) begin
      if (p2_op_reg == `RBH_SNP_INVALIDATE) begin
        conflict[i] = (line_present & (r_hit[i] | w_hit[i])) | ssq_hit[i];
      end else begin
        conflict[i] = line_present & w_hit[i];
      end
    end
  end

  assign conf_det = {NUM_HARTS{p2_valid_reg & ~dropped}} & live & conflict;
  assign conf_line = p2_line_reg;
  assign proto_err = p2_valid_reg & dropped;

  // P2: look up the MSHRs and the wbuf
  assign snq_line = p2_line_reg;
  assign wsq_line = p2_line_reg;
  assign snl_valid = p2_valid_reg & ~dropped & (p2_op_reg == `RBH_SNP_INVALIDATE) &
      snq_hit & snq_upg_pending;
  assign snl_id = snq_id;

  // P2: choose the answer
  wire [ST_W-1:0] answer_state;
  wire            answer_array;
  wire            answer_wbuf;
  wire            answer_upd;
  wire            answer_inv;

  rbh_coh_mesi u_mesi (
      .snoop_inv      (p2_op_reg == `RBH_SNP_INVALIDATE),
      .line_present   (line_present),
      .line_dirty     (line_dirty),
      .write_set_live (w_live),
      .read_set_sig   (sig_live),
      .wbuf_hit       (wsq_hit),
      .wbuf_has_data  (wsq_has_data),
      .wbuf_clean_copy(wsq_clean_copy),
      .dropped        (dropped),
      .final_state    (answer_state),
      .data_array     (answer_array),
      .data_wbuf      (answer_wbuf),
      .upd_valid      (answer_upd),
      .upd_inv        (answer_inv)
  );

  // P2: change the line state at the end of the cycle
  assign snp_upd_valid = p2_valid_reg & answer_upd;
  assign snp_upd_inv   = answer_inv;
  assign snp_upd_set   = p2_set;
  assign snp_upd_way   = hit_way;
  assign p2_hit_valid  = snp_upd_valid;
  assign p2_hit_inv    = answer_inv;
  assign p2_hit_set    = p2_set;
  assign p2_hit_way    = hit_way;

  // Pick the oldest slot of a candidate set
  function [SLOTS-1:0] oldest;
    input [SLOTS-1:0] candidates;
    integer k;
    begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        oldest[k] = candidates[k] & ~|(candidates & older_reg[k]);
      end
    end
  endfunction

  // Line reads
  // A slot reads its line once, oldest first, without waiting for the
  // merge-buffer entries of the line. The merge buffer lays their bytes over
  // the read data in the capture cycle, so the data is complete there. The
  // line still drains, and the slot keeps its way locked until the drain
  // ends, because a refill must not meet a late write of the line.
  //
  // A line with a queued clean copy is read first as that copy, and the read
  // goes to the write-back buffer as well. A slot that waits for the copy
  // takes the copy bytes. A slot that needs the line as it is now takes the
  // held entries too. Neither waits for the copies queued ahead of its own.
  reg               cap_valid_reg;
  reg  [ SLOTS-1:0] p3_onehot_reg;
  reg  [SLOT_W-1:0] cap_slot_reg;
  wire [ SLOTS-1:0] copy_mode;

  wire [ SLOTS-1:0] cap_now;
  wire [ SLOTS-1:0] fold_done;
  wire [ SLOTS-1:0] plain_read;
  wire [ SLOTS-1:0] lr_ready;
  wire [ SLOTS-1:0] lr_pick;
  wire              lr_done;
  reg  [SLOT_W-1:0] lr_pick_slot;
  reg  [ SET_W-1:0] lr_pick_set;
  reg  [ WAY_W-1:0] lr_pick_way;

  genvar drain;

  generate
    for (drain = 0; drain < SLOTS; drain = drain + 1) begin : g_drain
      assign snp_drain_valid[drain] = lr_wait_reg[drain] || fold_reg[drain] ||
          (copy_wait_reg[drain] && !copy_by_id_reg[drain]);
      assign snp_drain_copy[drain] = copy_wait_reg[drain] && !p3_onehot_reg[drain];
      assign snp_drain_set[drain*SET_W+:SET_W] = slot_set_reg[drain];
      assign snp_drain_way[drain*WAY_W+:WAY_W] = slot_way_reg[drain];
      assign snp_copy_by_id[drain] = copy_by_id_reg[drain];
      assign snp_copy_id[drain*WBUF_W+:WBUF_W] = slot_wbuf_reg[drain];
    end
  endgenerate

  // A line that was invalid in P2 may still have its copy queued, because
  // an abort turns the copy into a write-back without reading it. Such a
  // slot finds the copy by its write-back entry and
  // takes the copy's set and way in P3.
  //
  // A live write-set line keeps its W bit until the abort point in P3, so
  // the copy read waits one cycle after P2.
  assign copy_mode = copy_wait_reg & snp_copy_present & ~p3_onehot_reg;
  assign plain_read = lr_wait_reg & ~(copy_wait_reg & snp_copy_present);
  assign lr_ready = plain_read | copy_mode;
  assign lr_pick = oldest(lr_ready);

  always @* begin : b_lr_pick
    integer i;

    lr_pick_slot = {SLOT_W{1'b0}};
    lr_pick_set  = {SET_W{1'b0}};
    lr_pick_way  = {WAY_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (lr_pick[i]) begin
        lr_pick_slot = i[SLOT_W-1:0];
        lr_pick_set  = slot_set_reg[i];
        lr_pick_way  = slot_way_reg[i];
      end
    end
  end

  assign snp_lr_req = |lr_ready;
  assign snp_lr_set = lr_pick_set;
  assign snp_lr_way = lr_pick_way;
  assign snp_lr_held = |(lr_pick & lr_wait_reg);
  assign lr_done    = snp_lr_req & snp_lr_gnt;
  assign snp_copy_read = lr_pick & copy_mode & {SLOTS{lr_done}};

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_valid_reg <= 1'b0;
    end else begin
      cap_valid_reg <= lr_done;
    end
  end

  always @(posedge clk) begin
    cap_slot_reg <= lr_pick_slot;
  end

  // Find the capture cycle and the end of each fold
  genvar fold;

  generate
    for (fold = 0; fold < SLOTS; fold = fold + 1) begin : g_fold
      localparam [SLOT_W-1:0] SLOT_IDX = fold;

      assign cap_now[fold]   = cap_valid_reg && (cap_slot_reg == SLOT_IDX);
      assign fold_done[fold] = fold_reg[fold] && !snp_drain_busy[fold];
    end
  endgenerate

  // Wbuf data read
  wire [ SLOTS-1:0] wb_pick;
  reg  [WBUF_W-1:0] wb_pick_id;
  wire              wb_take;

  // Read the wbuf in P2 when its data is there
  // A sent entry can be acknowledged and freed right after P2, so its data is
  // taken at once. An entry whose data is still missing has not been sent yet
  // and cannot be freed, so a slot may wait for it.
  wire              p2_wb_now;
  wire              p2_wb_ready;

  assign p2_wb_now = p2_valid_reg & answer_wbuf;
  assign p2_wb_ready = p2_wb_now & wsr_ready;
  assign wb_pick = oldest(wb_wait_reg);
  assign wb_take = ~p2_wb_now & (|wb_wait_reg) & wsr_ready;

  always @* begin : b_wb_pick
    integer i;

    wb_pick_id = {WBUF_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (wb_pick[i]) begin
        wb_pick_id = slot_wbuf_reg[i];
      end
    end
  end

  assign wsr_id = p2_wb_now ? wsq_id : wb_pick_id;

  // Response out, oldest first
  wire [SLOTS-1:0] rsp_pick;
  reg  [ ID_W-1:0] rsp_pick_id;
  reg  [ ST_W-1:0] rsp_pick_state;
  wire             rsp_done;

  assign rsp_pick = oldest(rsp_reg);
  assign rsp_done = srsp_valid & srsp_ready;

  always @* begin : b_rsp_pick
    integer i;

    rsp_pick_id    = {ID_W{1'b0}};
    rsp_pick_state = `RBH_ST_I;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (rsp_pick[i]) begin
        rsp_pick_id    = slot_id_reg[i];
        rsp_pick_state = slot_state_reg[i];
      end
    end
  end

  assign srsp_valid = |rsp_reg;
  assign srsp_id    = rsp_pick_id;
  assign srsp_state = rsp_pick_state;
  assign srsp_data  = |(rsp_pick & dat_reg);

  // Data beats out, after the response and oldest first
  wire [ SLOTS-1:0] dat_cand;
  wire [ SLOTS-1:0] dat_pick;
  reg  [  ID_W-1:0] dat_pick_id;
  reg               dat_pick_beat;
  reg  [BEAT_W-1:0] dat_pick_data;
  wire              dat_done;

  // A read sends its first beat in the capture cycle
  wire [ SLOTS-1:0] dat_ready;

  assign dat_ready = ready_reg | cap_now;
  assign dat_cand  = dat_reg & dat_ready & ~rsp_reg;
  assign dat_pick = oldest(dat_cand);
  assign dat_done = sdat_valid & sdat_ready;

  always @* begin : b_dat_pick
    integer i;

    dat_pick_id   = {ID_W{1'b0}};
    dat_pick_beat = 1'b0;
    dat_pick_data = {BEAT_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (dat_pick[i]) begin
        dat_pick_id = slot_id_reg[i];
        dat_pick_beat = beat_reg[i];
        dat_pick_data = beat_reg[i] ? slot_data_reg[i][LINE_BITS-1:BEAT_W] :
            cap_now[i] ? line_rdata[BEAT_W-1:0] : slot_data_reg[i][BEAT_W-1:0];
      end
    end
  end

  assign sdat_valid = |dat_cand;
  assign sdat_id    = dat_pick_id;
  assign sdat_beat  = dat_pick_beat;
  assign sdat_data  = dat_pick_data;

  // Lock ways whose snoop line read or fold is pending
  reg [WAYS-1:0] lock_mask;

  always @* begin : b_lock
    integer i;

    lock_mask = {WAYS{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if ((lr_wait_reg[i] || fold_reg[i]) && slot_set_reg[i] == vic_set) begin
        lock_mask[slot_way_reg[i]] = 1'b1;
      end
    end
  end

  assign snp_lock_mask = lock_mask;

  // Collect the ways with a snoop drain in progress, in any set
  // Each way of a bank is its own macro, so a refill beat, a clean-copy read
  // or an eviction read on that way would delay the drain and the line read.
  reg [WAYS-1:0] drain_ways;

  always @* begin : b_drain_ways
    integer i;

    drain_ways = {WAYS{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (snp_drain_valid[i]) begin
        drain_ways[slot_way_reg[i]] = 1'b1;
      end
    end
  end

  assign snp_drain_ways = drain_ways;

  // Locate the P2 slot
  reg [SLOTS-1:0] p2_onehot;

  always @* begin : b_p2_slot
    integer i;

    p2_onehot = {SLOTS{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      p2_onehot[i] = p2_valid_reg & (p2_slot_reg == i[SLOT_W-1:0]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      p3_onehot_reg <= {SLOTS{1'b0}};
    end else begin
      p3_onehot_reg <= p2_onehot;
    end
  end

  // Free a slot once its response and data have left and its line drained
  wire [SLOTS-1:0] free_now;
  wire [SLOTS-1:0] fold_left;

  assign fold_left = fold_reg & ~fold_done;
  assign free_now = (rsp_pick & {SLOTS{rsp_done}} & ~dat_reg) |
      (dat_pick & {SLOTS{dat_done}} & beat_reg & ~fold_left) |
      (fold_done & busy_reg & ~rsp_reg & ~dat_reg) | (p2_onehot & {SLOTS{dropped}});

  // Update the slot records
  always @(posedge clk) begin : b_slots
    integer i;

    if (!rst_n) begin
      busy_reg    <= {SLOTS{1'b0}};
      rsp_reg     <= {SLOTS{1'b0}};
      dat_reg     <= {SLOTS{1'b0}};
      ready_reg   <= {SLOTS{1'b0}};
      beat_reg    <= {SLOTS{1'b0}};
      lr_wait_reg <= {SLOTS{1'b0}};
      wb_wait_reg <= {SLOTS{1'b0}};
      copy_wait_reg <= {SLOTS{1'b0}};
      copy_by_id_reg <= {SLOTS{1'b0}};
      fold_reg       <= {SLOTS{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        older_reg[i] <= {SLOTS{1'b0}};
      end
    end else begin
      busy_reg <= (busy_reg & ~free_now) | alloc_onehot;

      // Rank a new slot behind every other
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (alloc_onehot[i]) begin
          older_reg[i] <= ~alloc_onehot;
        end else begin
          older_reg[i] <= older_reg[i] & ~alloc_onehot;
        end
      end

      for (i = 0; i < SLOTS; i = i + 1) begin
        // Record the P2 answer
        if (p2_onehot[i]) begin
          rsp_reg[i]     <= ~dropped;
          dat_reg[i]     <= answer_array | answer_wbuf;
          ready_reg[i]   <= p2_wb_ready;
          beat_reg[i]    <= 1'b0;
          lr_wait_reg[i] <= answer_array;
          wb_wait_reg[i] <= answer_wbuf & ~p2_wb_ready;
          copy_wait_reg[i] <= (line_hit & answer_array) |
              (answer_wbuf & ~p2_wb_ready & (wsq_clean_copy | ~line_hit));
          copy_by_id_reg[i] <= ~line_hit & answer_wbuf & ~p2_wb_ready;
          fold_reg[i] <= 1'b0;
        end

        // Take the line of a copy found by its write-back entry in P3
        if (!p2_onehot[i] && copy_by_id_reg[i]) begin
          copy_by_id_reg[i] <= 1'b0;
        end

        // Retire the response
        if (rsp_pick[i] && rsp_done) begin
          rsp_reg[i] <= 1'b0;
        end

        // Retire the line read, or the copy read ahead of it
        // A copy read folds as well. The plain entries laid over the copy
        // still name the way, and without the lock a refill could take the
        // way before they write.
        if (!p2_onehot[i] && copy_wait_reg[i] && !snp_copy_present[i]) begin
          copy_wait_reg[i] <= 1'b0;
        end
        if (lr_pick[i] && lr_done) begin
          if (copy_mode[i]) begin
            copy_wait_reg[i] <= 1'b0;
            wb_wait_reg[i]   <= 1'b0;
          end
          lr_wait_reg[i] <= 1'b0;
          fold_reg[i]    <= lr_wait_reg[i] | copy_mode[i];
        end

        // Capture line data, and end the fold once the drain is done
        if (cap_now[i]) begin
          ready_reg[i] <= 1'b1;
        end
        if (fold_done[i]) begin
          fold_reg[i] <= 1'b0;
        end
        if (wb_pick[i] && wb_take) begin
          ready_reg[i]     <= 1'b1;
          wb_wait_reg[i]   <= 1'b0;
          copy_wait_reg[i] <= 1'b0;
        end

        // Advance the data beats
        if (dat_pick[i] && dat_done) begin
          beat_reg[i] <= 1'b1;
          if (beat_reg[i]) begin
            dat_reg[i] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin : b_slot_data
    integer i;

    for (i = 0; i < SLOTS; i = i + 1) begin
      if (p2_onehot[i]) begin
        slot_id_reg[i]    <= p2_id_reg;
        slot_state_reg[i] <= answer_state;
        slot_set_reg[i]   <= p2_set;
        slot_way_reg[i]   <= hit_way;
        slot_wbuf_reg[i]  <= wsq_id;
      end else if (copy_by_id_reg[i]) begin
        slot_set_reg[i] <= snp_copy_set[i*SET_W+:SET_W];
        slot_way_reg[i] <= snp_copy_way[i*WAY_W+:WAY_W];
      end
      if (cap_now[i]) begin
        slot_data_reg[i] <= line_rdata;
      end else if (p2_onehot[i] && p2_wb_ready) begin
        slot_data_reg[i] <= wsr_data;
      end else if (wb_pick[i] && wb_take) begin
        slot_data_reg[i] <= wsr_data;
      end
    end
  end

  // Return one credit per cycle for the freed slots
  reg [REL_W-1:0] release_count_reg;
  reg [REL_W-1:0] freed_count;

  always @* begin : b_freed
    integer j;

    freed_count = {REL_W{1'b0}};
    for (j = 0; j < SLOTS; j = j + 1) begin
      freed_count = freed_count + {{(REL_W - 1) {1'b0}}, free_now[j]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      release_count_reg <= {REL_W{1'b0}};
    end else begin
      release_count_reg <= release_count_reg + freed_count - {{(REL_W - 1) {1'b0}}, slot_release};
    end
  end

  assign slot_release = (release_count_reg != {REL_W{1'b0}});

endmodule
