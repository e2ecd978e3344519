// MSHR entry
`include "rbh_defs.vh"

module rbh_mshr_entry #(
    parameter NUM_HARTS = 1,
    parameter WAY_W     = 3,
    parameter SLOTS     = `RBH_SLOTS_DEF
) (
    input wire clk,
    input wire rst_n,

    // creation and parking
    input  wire                   create,
    input  wire [`RBH_LINE_W-1:0] create_line,
    input  wire                   create_upgrade,
    input  wire [      WAY_W-1:0] create_way,
    input  wire                   park_st,
    input  wire [ `RBH_ACC_W-1:0] park_st_acc,
    input  wire                   park_ld,
    input  wire [ `RBH_ACC_W-1:0] park_ld_acc,
    output wire                   room_one,
    output wire                   room_two,

    // allocation and tag writes
    output wire             alloc_want,
    input  wire             alloc_take,
    input  wire             alloc_fail,
    input  wire             alloc_done,
    input  wire [WAY_W-1:0] alloc_way,
    output wire             tag_want,
    input  wire             tag_take,
    input  wire             tag_done,

    // request and CompAck
    output wire req_want,
    input  wire req_stage,
    input  wire req_unstage,
    input  wire req_sent,
    output wire ack_want,
    input  wire ack_sent,

    // write-back waiting at the REQ arbitration
    input  wire                   wbh_valid,
    input  wire [`RBH_LINE_W-1:0] wbh_line,
    output wire                   wbh_hit,

    // refill, fill and grant
    input wire                 beat_rcv,
    input wire [`RBH_ST_W-1:0] beat_state,
    input wire                 fill_done,
    input wire                 grant_take,
    input wire                 grant_done,
    input wire                 snl,

    // wake-ups and their returns
    input  wire                      ld_issue,
    input  wire [               2:0] ld_issue_slot,
    input  wire                      st_issue,
    input  wire [               2:0] st_issue_slot,
    input  wire                      st_drop,
    input  wire [               2:0] st_drop_slot,
    input  wire                      ld_ret,
    input  wire [               2:0] ld_ret_slot,
    input  wire                      ld_ret_ok,
    input  wire [`RBH_WKF_WHY_W-1:0] ld_ret_why,
    input  wire                      st_ret,
    input  wire [               2:0] st_ret_slot,
    input  wire                      st_ret_ok,
    input  wire [`RBH_WKF_WHY_W-1:0] st_ret_why,
    output reg                       ld_cand,
    output reg  [               2:0] ld_cand_slot,
    output reg  [    `RBH_ACC_W-1:0] ld_cand_acc,
    output reg                       st_cand,
    output reg  [               2:0] st_cand_slot,
    output reg  [    `RBH_ACC_W-1:0] st_cand_acc,

    // transactions
    input  wire [NUM_HARTS-1:0] abort_point,
    output reg  [NUM_HARTS-1:0] tx_busy,

    // state seen by the rest of the file
    output wire                     valid,
    output wire [  `RBH_LINE_W-1:0] line,
    output wire [        WAY_W-1:0] way,
    output wire                     way_held,
    output wire [`RBH_REQ_OP_W-1:0] op,
    output wire                     granted_unique,
    output wire                     tags_ok,
    output wire                     exp_grant,
    output wire                     exp_data,
    output wire                     upg_pending,
    output wire                     data_recv,
    output wire                     read_open,
    output wire                     yielding,
    output wire [        SLOTS-1:0] slot_live,
    output wire [        SLOTS-1:0] slot_fly
);

  localparam ACC_W = `RBH_ACC_W;

  localparam [2:0] PH_IDLE = 3'd0;
  localparam [2:0] PH_ALLOC = 3'd1;
  localparam [2:0] PH_REQ = 3'd2;
  localparam [2:0] PH_WAIT = 3'd3;
  localparam [2:0] PH_WAKE = 3'd4;
  localparam [2:0] PH_ACK = 3'd5;

  localparam [1:0] BACKOFF = 2'd3;

  reg [2:0] phase_reg;
  reg [2:0] phase_next;
  reg [`RBH_LINE_W-1:0] line_reg;
  reg [WAY_W-1:0] way_reg;
  reg [WAY_W-1:0] way_next;
  reg held_reg;
  reg held_next;
  reg [2:0] op_reg;
  reg [2:0] op_next;
  reg upg_mark_reg;
  reg upg_mark_next;
  reg unique_reg;
  reg unique_next;
  reg lost_reg;
  reg lost_next;
  reg rereq_reg;
  reg rereq_next;
  reg got_resp_reg;
  reg got_resp_next;
  reg granted_reg;
  reg tags_ok_reg;
  reg tags_ok_next;
  reg tag_busy_reg;
  reg in_alloc_reg;
  reg staged_reg;
  reg acked_reg;
  reg acked_next;
  reg yield_reg;
  reg [1:0] backoff_reg;
  reg [1:0] beats_reg;
  reg [SLOTS-1:0] live_reg;
  reg [SLOTS-1:0] live_next;
  reg [SLOTS-1:0] fly_reg;
  reg [SLOTS-1:0] fly_next;
  reg [SLOTS*ACC_W-1:0] acc_reg;
  reg [SLOTS*ACC_W-1:0] acc_next;
  reg [SLOTS*SLOTS-1:0] older_reg;
  reg [SLOTS*SLOTS-1:0] older_next;
  reg [SLOTS-1:0] spent_reg;
  reg [SLOTS-1:0] spent_next;

  reg [SLOTS-1:0] released;
  reg [SLOTS-1:0] released_kept;
  reg [SLOTS-1:0] fly_kept;
  reg [SLOTS-1:0] wakeable;
  reg [SLOTS-1:0] slot_abort;
  reg [SLOTS-1:0] store_before;
  reg [SLOTS-1:0] store_before_next;
  reg [SLOTS-1:0] next_store;
  reg need_upg_next;
  reg [SLOTS-1:0] resume;
  reg live_store;
  reg [SLOTS-1:0] ld_first;
  reg [SLOTS-1:0] st_first;
  integer k;
  integer j;
  integer h;

  wire need_upg = upg_mark_reg && !unique_reg;

  // Read open from the request to the CompAck
  wire open = (phase_reg == PH_WAIT || phase_reg == PH_WAKE || phase_reg == PH_ACK) && !acked_reg;

  // Yield to a write-back of this line
  // The write-back is held until the CompAck, so the entry stops waking its
  // parked requests and sends the CompAck first. A woken transactional store
  // needs a write-back entry, and the buffer cannot drain past the held one,
  // so the wake-up unit parks such a store again while it waits (st_drop).
  wire yield = yield_reg && !acked_reg;

  // Free slots, lowest first
  wire [SLOTS-1:0] free_slots = ~live_reg & ~spent_reg;
  wire [SLOTS-1:0] free_rest = free_slots & (free_slots - 1'b1);
  wire [SLOTS-1:0] free_one = free_slots & ~free_rest;
  wire [SLOTS-1:0] free_two = free_rest & ~(free_rest & (free_rest - 1'b1));
  wire [SLOTS-1:0] st_put = park_st ? free_one : {SLOTS{1'b0}};
  wire [SLOTS-1:0] ld_put = !park_ld ? {SLOTS{1'b0}} : park_st ? free_two : free_one;

  // Record fields per slot
  wire [SLOTS-1:0] slot_store;
  wire [SLOTS-1:0] slot_tx;
  wire [SLOTS-1:0] slot_hart;
  wire [SLOTS*`RBH_DW_IDX_W-1:0] slot_dw;
  wire [SLOTS*`RBH_BE_W-1:0] slot_be;

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      /* verilator lint_off UNUSEDSIGNAL */
      // Store data rides along in the record and is not inspected here.
      wire [ACC_W-1:0] acc = acc_reg[s*ACC_W+:ACC_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign slot_store[s] = acc[`RBH_ACC_STORE];
      assign slot_tx[s] = acc[`RBH_ACC_TX];
      assign slot_hart[s] = acc[`RBH_ACC_HART];
      assign slot_dw[s*`RBH_DW_IDX_W+:`RBH_DW_IDX_W] = acc[`RBH_ACC_DW];
      assign slot_be[s*`RBH_BE_W+:`RBH_BE_W] = acc[`RBH_ACC_BE];
    end
  endgenerate

  // Order two requests of one hart
  // Overlapping bytes with a store order a pair. A transactional store also
  // waits for every older plain store of its hart, wherever its bytes are,
  // because it turns the line into a write-set line and an abort would then
  // discard the plain bytes performed after it.
  function conflict;
    input integer older;
    input integer younger;
    conflict = slot_hart[older] == slot_hart[younger] &&
            ((slot_dw[older*`RBH_DW_IDX_W+:`RBH_DW_IDX_W] ==
              slot_dw[younger*`RBH_DW_IDX_W+:`RBH_DW_IDX_W] &&
              |(slot_be[older*`RBH_BE_W+:`RBH_BE_W] & slot_be[younger*`RBH_BE_W+:`RBH_BE_W]) &&
              (slot_store[older] || slot_store[younger])) ||
             (slot_store[older] && !slot_tx[older] && slot_store[younger] && slot_tx[younger]));
  endfunction

  // Tell which parked requests an abort discards
  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      slot_abort[k] = 1'b0;
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        if (slot_hart[k] == h[0] && abort_point[h] && slot_tx[k]) begin
          slot_abort[k] = 1'b1;
        end
      end
    end
  end

  // Update the slots
  always @* begin
    live_next  = live_reg;
    fly_next   = fly_reg;
    acc_next   = acc_reg;
    rereq_next = rereq_reg;
    older_next = older_reg;

    for (k = 0; k < SLOTS; k = k + 1) begin
      // Park a store cut from the wake-up register again
      if (st_drop && st_drop_slot == k[2:0]) begin
        fly_next[k] = 1'b0;
      end

      if (live_reg[k] && slot_abort[k] && (!fly_reg[k] || (st_drop && st_drop_slot == k[2:0])))
      begin
        live_next[k] = 1'b0;
        fly_next[k]  = 1'b0;
      end

      if ((ld_ret && ld_ret_slot == k[2:0]) || (st_ret && st_ret_slot == k[2:0])) begin
        fly_next[k] = 1'b0;
        if ((ld_ret && ld_ret_slot == k[2:0] && ld_ret_ok) ||
                    (st_ret && st_ret_slot == k[2:0] && st_ret_ok) || slot_abort[k]) begin
          live_next[k] = 1'b0;
        end else if (phase_reg == PH_WAKE &&
                     ((ld_ret && ld_ret_slot == k[2:0] && ld_ret_why != `RBH_WKF_RETRY) ||
                      (st_ret && st_ret_slot == k[2:0] && st_ret_why != `RBH_WKF_RETRY))) begin
          rereq_next = 1'b1;
        end
      end

      next_store[k] = slot_store[k];
      if (st_put[k]) begin
        next_store[k]            = 1'b1;
        live_next[k]             = 1'b1;
        fly_next[k]              = 1'b0;
        acc_next[k*ACC_W+:ACC_W] = park_st_acc;
      end
      if (ld_put[k]) begin
        next_store[k]            = 1'b0;
        live_next[k]             = 1'b1;
        fly_next[k]              = 1'b0;
        acc_next[k*ACC_W+:ACC_W] = park_ld_acc;
      end
    end

    // Mark woken slots in flight
    // No other update of this cycle touches a woken slot, because it is live,
    // not in flight, and not discarded. The phase change reads fly_kept and
    // the issue strobes, which keeps the wake-up choice off its path.
    fly_kept = fly_next;
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (ld_issue && ld_issue_slot == k[2:0]) begin
        fly_next[k] = 1'b1;
      end
      if (st_issue && st_issue_slot == k[2:0]) begin
        fly_next[k] = 1'b1;
      end
    end

    // Order a new request behind every live one, and a load behind a store
    // parked in the same cycle
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (st_put[k]) begin
        for (j = 0; j < SLOTS; j = j + 1) begin
          older_next[j*SLOTS+k] = live_reg[j];
          older_next[k*SLOTS+j] = 1'b0;
        end
      end
    end
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (ld_put[k]) begin
        for (j = 0; j < SLOTS; j = j + 1) begin
          older_next[j*SLOTS+k] = live_reg[j] || st_put[j];
          older_next[k*SLOTS+j] = 1'b0;
        end
      end
    end

    // Keep slots freed during the wake-up spent until it ends, which bounds
    // the requests served before CompAck.
    spent_next = spent_reg | (live_reg & ~live_next & {SLOTS{phase_reg == PH_WAKE}});

    if (phase_reg == PH_ACK && (ack_sent || acked_reg)) begin
      rereq_next = 1'b0;
    end
  end

  // Find wake-up candidates
  // Discarded slots stay candidates here, because abort_point arrives late.
  // The wake-up unit cancels such a pick after its round robin.
  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      store_before[k] = live_reg[k] && slot_store[k];
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (older_reg[j*SLOTS+k] && live_reg[j] && slot_store[j]) begin
          store_before[k] = 1'b1;
        end
      end
      released[k] = live_reg[k] && !fly_reg[k] && !(need_upg && store_before[k]) && !rereq_reg &&
          !yield;
    end

    for (k = 0; k < SLOTS; k = k + 1) begin
      wakeable[k] = phase_reg == PH_WAKE && released[k];
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (older_reg[j*SLOTS+k] && live_reg[j] && conflict(j, k)) begin
          wakeable[k] = 1'b0;
        end
      end
    end

    // Take the oldest wakeable load and the oldest wakeable store
    for (k = 0; k < SLOTS; k = k + 1) begin
      ld_first[k] = wakeable[k] && !slot_store[k];
      st_first[k] = wakeable[k] && slot_store[k];
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (older_reg[j*SLOTS+k] && wakeable[j]) begin
          if (!slot_store[j]) begin
            ld_first[k] = 1'b0;
          end else begin
            st_first[k] = 1'b0;
          end
        end
      end
    end

    ld_cand      = 1'b0;
    ld_cand_slot = 3'd0;
    ld_cand_acc  = {ACC_W{1'b0}};
    st_cand      = 1'b0;
    st_cand_slot = 3'd0;
    st_cand_acc  = {ACC_W{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (ld_first[k]) begin
        ld_cand      = 1'b1;
        ld_cand_slot = ld_cand_slot | k[2:0];
        ld_cand_acc  = ld_cand_acc | acc_reg[k*ACC_W+:ACC_W];
      end
      if (st_first[k]) begin
        st_cand      = 1'b1;
        st_cand_slot = st_cand_slot | k[2:0];
        st_cand_acc  = st_cand_acc | acc_reg[k*ACC_W+:ACC_W];
      end
    end
  end

  // Count transactional requests per hart
  always @* begin
    tx_busy = {NUM_HARTS{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        if (live_reg[k] && slot_tx[k] && slot_hart[k] == h[0]) begin
          tx_busy[h] = 1'b1;
        end
      end
    end
  end

  // Sequence the entry
  always @* begin
    phase_next    = phase_reg;
    way_next      = way_reg;
    held_next     = held_reg;
    op_next       = op_reg;
    upg_mark_next = upg_mark_reg;
    unique_next   = unique_reg;
    lost_next     = lost_reg || snl;
    got_resp_next = got_resp_reg;
    tags_ok_next  = tags_ok_reg;

    // Late stores turn a read into ReadUnique or mark an Upgrade
    // The create strobe is left out, because it waits for the load's valid
    // and an idle entry, the only kind created, ignores a parked store here.
    if (park_st) begin
      case (phase_reg)
        PH_ALLOC, PH_REQ: begin
          if (op_reg == `RBH_REQ_READ_SHARED) begin
            if (req_sent) begin
              upg_mark_next = 1'b1;
            end else begin
              op_next = `RBH_REQ_READ_UNIQUE;
            end
          end
        end
        PH_WAIT: begin
          if (op_reg == `RBH_REQ_READ_SHARED) begin
            upg_mark_next = 1'b1;
          end
        end
        PH_WAKE: begin
          if (!unique_reg) begin
            upg_mark_next = 1'b1;
          end
        end
        default: begin
        end
      endcase
    end

    if (tag_done) begin
      tags_ok_next = 1'b1;
    end
    if (beat_rcv) begin
      got_resp_next = 1'b1;
      unique_next   = beat_state == `RBH_ST_E;
    end
    if (ack_sent) begin
      got_resp_next = 1'b0;
    end

    need_upg_next = upg_mark_next && !unique_next;
    for (k = 0; k < SLOTS; k = k + 1) begin
      store_before_next[k] = live_next[k] && next_store[k];
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (older_next[j*SLOTS+k] && live_next[j] && next_store[j]) begin
          store_before_next[k] = 1'b1;
        end
      end
      released_kept[k] = live_next[k] && !fly_kept[k] &&
          !(need_upg_next && store_before_next[k]) && !rereq_next && !yield;
      resume[k] = live_next[k] && !(need_upg_next && store_before_next[k]);
    end

    live_store = 1'b0;
    for (k = 0; k < SLOTS; k = k + 1) begin
      live_store = live_store || (live_next[k] && next_store[k]);
    end

    case (phase_reg)
      PH_IDLE: begin
        if (create) begin
          phase_next    = create_upgrade ? PH_REQ : PH_ALLOC;
          way_next      = create_way;
          held_next     = create_upgrade;
          tags_ok_next  = create_upgrade;
          upg_mark_next = 1'b0;
          unique_next   = 1'b0;
          lost_next     = 1'b0;
          got_resp_next = 1'b0;
          if (create_upgrade) begin
            op_next = `RBH_REQ_UPGRADE;
          end else if (park_st) begin
            op_next = `RBH_REQ_READ_UNIQUE;
          end else begin
            op_next = `RBH_REQ_READ_SHARED;
          end
        end
      end
      PH_ALLOC: begin
        if (alloc_done) begin
          phase_next   = PH_REQ;
          way_next     = alloc_way;
          held_next    = 1'b1;
          tags_ok_next = 1'b0;
        end else if (live_next == {SLOTS{1'b0}} && !in_alloc_reg && !alloc_take) begin
          phase_next = PH_IDLE;
        end
      end
      PH_REQ: begin
        // Carry a copy lost before the send into the wait, because the home
        // then answers the Upgrade with data and a grant would be an error.
        if (req_sent) begin
          phase_next    = PH_WAIT;
          unique_next   = 1'b0;
          got_resp_next = 1'b0;
          if (op_reg == `RBH_REQ_UPGRADE) begin
            upg_mark_next = 1'b0;
          end
        end else if (live_next == {SLOTS{1'b0}} && !staged_reg && !req_stage &&
                             !tag_busy_reg && !tag_take) begin
          phase_next = PH_IDLE;
        end
      end
      PH_WAIT: begin
        if (grant_done) begin
          phase_next    = PH_WAKE;
          unique_next   = 1'b1;
          got_resp_next = 1'b1;
        end else if (fill_done) begin
          phase_next = PH_WAKE;
          // Forget a copy lost before the data, because the fill is current.
          // A stale loss would read the line again over stores woken since.
          lost_next  = 1'b0;
        end
      end
      PH_WAKE: begin
        if (!ld_issue && !st_issue && fly_kept == {SLOTS{1'b0}} &&
            released_kept == {SLOTS{1'b0}}) begin
          phase_next = PH_ACK;
        end
      end
      PH_ACK: begin
        // Wake the requests that a yield left parked, on the line still held
        if (ack_sent || acked_reg) begin
          if (live_next == {SLOTS{1'b0}}) begin
            phase_next = PH_IDLE;
          end else if (!rereq_reg && |resume) begin
            phase_next = PH_WAKE;
          end else begin
            phase_next = PH_REQ;
            lost_next  = snl;
            if (rereq_reg) begin
              op_next       = live_store ? `RBH_REQ_READ_UNIQUE : `RBH_REQ_READ_SHARED;
              upg_mark_next = 1'b0;
            end else begin
              op_next = `RBH_REQ_UPGRADE;
            end
          end
        end
      end
      default: phase_next = PH_IDLE;
    endcase

    if (phase_next == PH_IDLE) begin
      held_next = 1'b0;
    end

    // Keep the CompAck sent through the wake-up after a yield
    acked_next = (phase_next == PH_WAKE || phase_next == PH_ACK) && (acked_reg || ack_sent);
  end

  // Entry state
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg    <= PH_IDLE;
      held_reg     <= 1'b0;
      op_reg       <= `RBH_REQ_READ_SHARED;
      upg_mark_reg <= 1'b0;
      unique_reg   <= 1'b0;
      lost_reg     <= 1'b0;
      rereq_reg    <= 1'b0;
      got_resp_reg <= 1'b0;
      granted_reg  <= 1'b0;
      tags_ok_reg  <= 1'b0;
      tag_busy_reg <= 1'b0;
      in_alloc_reg <= 1'b0;
      staged_reg   <= 1'b0;
      acked_reg    <= 1'b0;
      yield_reg    <= 1'b0;
      backoff_reg  <= 2'd0;
      beats_reg    <= 2'd0;
      live_reg     <= {SLOTS{1'b0}};
      fly_reg      <= {SLOTS{1'b0}};
      older_reg    <= {SLOTS * SLOTS{1'b0}};
      spent_reg    <= {SLOTS{1'b0}};
    end else begin
      phase_reg    <= phase_next;
      held_reg     <= held_next;
      op_reg       <= op_next;
      upg_mark_reg <= upg_mark_next;
      unique_reg   <= unique_next;
      lost_reg     <= lost_next;
      rereq_reg    <= rereq_next;
      got_resp_reg <= got_resp_next;
      tags_ok_reg  <= tags_ok_next;
      acked_reg    <= acked_next;
      yield_reg    <= wbh_valid && wbh_hit;
      live_reg     <= live_next;
      fly_reg      <= fly_next;
      older_reg    <= older_next;
      spent_reg    <= phase_next == PH_WAKE ? spent_next : {SLOTS{1'b0}};

      if (tag_take) begin
        tag_busy_reg <= 1'b1;
      end else if (tag_done) begin
        tag_busy_reg <= 1'b0;
      end

      if (alloc_take) begin
        in_alloc_reg <= 1'b1;
      end else if (alloc_fail || alloc_done) begin
        in_alloc_reg <= 1'b0;
      end

      if (alloc_fail) begin
        backoff_reg <= BACKOFF;
      end else if (backoff_reg != 2'd0) begin
        backoff_reg <= backoff_reg - 2'd1;
      end

      if (req_stage) begin
        staged_reg <= 1'b1;
      end else if (req_unstage || req_sent) begin
        staged_reg <= 1'b0;
      end

      // Mark a grant as soon as RSP in accepts it, because the entry leaves
      // PH_WAIT two cycles later and must refuse data or a second grant meanwhile.
      if (req_sent) begin
        granted_reg <= 1'b0;
      end else if (grant_take) begin
        granted_reg <= 1'b1;
      end

      if (req_sent) begin
        beats_reg <= 2'd0;
      end else if (beat_rcv) begin
        beats_reg <= beats_reg + 2'd1;
      end
    end
  end

  // Line, way and record payload
  always @(posedge clk) begin
    if (create) begin
      line_reg <= create_line;
    end
    way_reg <= way_next;
    acc_reg <= acc_next;
  end

  assign room_one = (phase_reg != PH_IDLE) && (phase_reg != PH_ACK) && |free_slots;
  assign room_two = (phase_reg != PH_IDLE) && (phase_reg != PH_ACK) && |free_rest;
  assign alloc_want = phase_reg == PH_ALLOC && !in_alloc_reg && backoff_reg == 2'd0 && |live_reg;
  assign tag_want = held_reg && !tags_ok_reg && !tag_busy_reg && phase_reg != PH_IDLE;
  assign req_want = phase_reg == PH_REQ && !staged_reg && |live_reg;
  assign ack_want = phase_reg == PH_ACK && !acked_reg;
  assign wbh_hit = open && line_reg == wbh_line;

  assign valid = phase_reg != PH_IDLE;
  assign line = line_reg;
  assign way = way_reg;
  assign way_held = held_reg;
  assign op = op_reg;
  assign granted_unique = unique_reg;
  assign tags_ok = tags_ok_reg;
  assign exp_grant = phase_reg == PH_WAIT && op_reg == `RBH_REQ_UPGRADE && !lost_reg &&
        beats_reg == 2'd0 && !granted_reg;
  // An Upgrade also accepts data: a snoop that raced the request can leave the
  // home without this cache as a sharer before the entry saw the loss. A beat
  // that arrives with the UpgradeGrant is refused, because the grant is kept.
  assign exp_data = phase_reg == PH_WAIT && beats_reg != 2'd2 && !granted_reg && !grant_take;
  assign upg_pending = (phase_reg == PH_REQ || phase_reg == PH_WAIT) &&
        op_reg == `RBH_REQ_UPGRADE && !lost_reg;
  assign data_recv   = got_resp_reg &&
        (phase_reg == PH_WAIT || phase_reg == PH_WAKE || phase_reg == PH_ACK);
  assign read_open = open;
  assign yielding = yield;
  assign slot_live = live_reg;
  assign slot_fly = fly_reg;

endmodule
