// Write-back and eviction buffer
`include "rbh_defs.vh"

module rbh_wbuf #(
    parameter NUM_HARTS = 1,
    parameter WBUF      = `RBH_WBUF_DEF,
    parameter WBUF_W    = $clog2(WBUF)
) (
    input wire clk,
    input wire rst_n,

    // store pipe reservations and clean-copy entries
    input  wire                   wb_rsv_req,
    output wire                   wb_rsv_ok,
    output wire                   wb_rsv_room,
    input  wire                   wb_rsv_rel,
    input  wire                   cc_alloc_valid,
    input  wire [`RBH_LINE_W-1:0] cc_alloc_line,
    input  wire [`RBH_HART_W-1:0] cc_alloc_hart,
    input  wire [  NUM_HARTS-1:0] commit_point,
    input  wire [  NUM_HARTS-1:0] abort_point,
    output wire [     WBUF_W-1:0] cc_alloc_id,
    input  wire                   cc_cap_valid,
    input  wire [     WBUF_W-1:0] cc_cap_id,

    // victim entries from the MSHRs
    input  wire                   wbe_valid,
    input  wire [  `RBH_VK_W-1:0] wbe_kind,
    input  wire [`RBH_LINE_W-1:0] wbe_line,
    output wire                   wbe_ready,
    output wire [     WBUF_W-1:0] wbe_id,
    input  wire                   wbe_cap_valid,
    input  wire [     WBUF_W-1:0] wbe_cap_id,

    // line data read by rbh_arrays the cycle after a granted line read
    input wire [`RBH_LINE_BITS-1:0] line_rdata,

    // same-line check before an MSHR request is sent (comb)
    input  wire [`RBH_LINE_W-1:0] wbq_line,
    output wire                   wbq_hit,

    // snoop P2 lookup of the youngest same-line entry, and its data (comb)
    input  wire [   `RBH_LINE_W-1:0] wsq_line,
    output wire                      wsq_hit,
    output wire [        WBUF_W-1:0] wsq_id,
    output wire                      wsq_has_data,
    output wire                      wsq_clean_copy,
    input  wire [        WBUF_W-1:0] wsr_id,
    output wire                      wsr_ready,
    output wire [`RBH_LINE_BITS-1:0] wsr_data,

    // coherence requests, data and acknowledgments
    output wire                     wreq_valid,
    input  wire                     wreq_ready,
    output wire [`RBH_REQ_OP_W-1:0] wreq_op,
    output wire [  `RBH_LINE_W-1:0] wreq_line,
    output wire [       WBUF_W-1:0] wreq_id,
    output wire                     wdat_valid,
    input  wire                     wdat_ready,
    output wire [       WBUF_W-1:0] wdat_id,
    output wire                     wdat_beat,
    output wire [  `RBH_BEAT_W-1:0] wdat_data,
    input  wire                     wack_valid,
    input  wire [       WBUF_W-1:0] wack_id,
    /* verilator lint_off UNUSEDSIGNAL */
    // The engine has already checked the kind against exp_ack and exp_evict_ack.
    input  wire                     wack_evict,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [         WBUF-1:0] exp_ack,
    output wire [         WBUF-1:0] exp_evict_ack
);

  localparam LINE_W = `RBH_LINE_W;
  localparam BITS = `RBH_LINE_BITS;
  localparam BEAT_W = `RBH_BEAT_W;
  localparam CNT_W = $clog2(WBUF + 1);

  reg     [          WBUF-1:0] valid_reg;
  reg     [   WBUF*LINE_W-1:0] line_reg;
  reg     [WBUF*`RBH_VK_W-1:0] kind_reg;
  reg     [          WBUF-1:0] clean_reg;
  reg     [          WBUF-1:0] stale_reg;
  reg     [          WBUF-1:0] cc_hart_reg;
  reg     [          WBUF-1:0] data_valid_reg;
  reg     [          WBUF-1:0] sent_reg;
  reg     [        WBUF*2-1:0] beats_reg;
  reg     [     WBUF*WBUF-1:0] older_reg;
  reg     [     WBUF*BITS-1:0] data_reg;
  reg     [         CNT_W-1:0] rsv_reg;

  reg     [          WBUF-1:0] line_hit;
  reg     [          WBUF-1:0] snoop_hit;
  reg     [          WBUF-1:0] cc_match;
  reg     [          WBUF-1:0] ev_match;
  reg     [          WBUF-1:0] is_wb;
  reg     [          WBUF-1:0] can_send;
  reg     [          WBUF-1:0] need_data;
  reg     [          WBUF-1:0] data_done;
  reg     [          WBUF-1:0] youngest;
  reg     [          WBUF-1:0] release_vec;
  reg     [        WBUF_W-1:0] free_low;
  reg     [        WBUF_W-1:0] free_high;
  reg     [        WBUF_W-1:0] send_pick;
  reg     [        WBUF_W-1:0] data_pick;
  reg     [        WBUF_W-1:0] snoop_pick;
  reg     [         CNT_W-1:0] free_count;
  integer                      i;
  integer                      j;

  // Decode the entries
  always @* begin
    free_count = {CNT_W{1'b0}};
    for (i = 0; i < WBUF; i = i + 1) begin
      is_wb[i]     = kind_reg[i*`RBH_VK_W+:`RBH_VK_W] != `RBH_VK_EVICT;
      line_hit[i]  = valid_reg[i] && line_reg[i*LINE_W+:LINE_W] == wbq_line;
      snoop_hit[i] = valid_reg[i] && !stale_reg[i] && line_reg[i*LINE_W+:LINE_W] == wsq_line;
      cc_match[i]  = valid_reg[i] && line_reg[i*LINE_W+:LINE_W] == cc_alloc_line;
      ev_match[i]  = valid_reg[i] && line_reg[i*LINE_W+:LINE_W] == wbe_line;
      free_count   = free_count + {{(CNT_W - 1) {1'b0}}, !valid_reg[i]};
    end

    for (i = 0; i < WBUF; i = i + 1) begin
      can_send[i]  = valid_reg[i] && data_valid_reg[i] && !sent_reg[i];
      need_data[i] = valid_reg[i] && sent_reg[i] && is_wb[i] && beats_reg[i*2+:2] != 2'd2;
      data_done[i] = beats_reg[i*2+:2] == 2'd2;
      youngest[i]  = snoop_hit[i];
      for (j = 0; j < WBUF; j = j + 1) begin
        if (older_reg[i*WBUF+j] && valid_reg[j] && !sent_reg[j]) begin
          can_send[i] = 1'b0;
        end
        if (older_reg[j*WBUF+i] && snoop_hit[j]) begin
          youngest[i] = 1'b0;
        end
      end
    end
  end

  // Pick free entries, the next request, the next beat and the snoop entry
  always @* begin
    free_low   = {WBUF_W{1'b0}};
    free_high  = {WBUF_W{1'b0}};
    send_pick  = {WBUF_W{1'b0}};
    data_pick  = {WBUF_W{1'b0}};
    snoop_pick = {WBUF_W{1'b0}};
    for (i = WBUF - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) begin
        free_low = i[WBUF_W-1:0];
      end
      if (can_send[i]) begin
        send_pick = i[WBUF_W-1:0];
      end
      if (need_data[i]) begin
        data_pick = i[WBUF_W-1:0];
      end
    end
    for (i = 0; i < WBUF; i = i + 1) begin
      if (!valid_reg[i]) begin
        free_high = i[WBUF_W-1:0];
      end
      if (youngest[i]) begin
        snoop_pick = i[WBUF_W-1:0];
      end
    end
  end

  // Reservations; victims need one spare entry beyond them
  wire [CNT_W-1:0] unreserved = free_count - rsv_reg;
  wire cc_take = cc_alloc_valid;
  wire ev_take = wbe_valid && wbe_ready;
  wire send_fire = wreq_valid && wreq_ready;
  wire data_fire = wdat_valid && wdat_ready;

  // A clean copy pushed in its hart's commit point starts stale
  wire [NUM_HARTS-1:0] cc_hart_oh = {{(NUM_HARTS - 1) {1'b0}}, 1'b1} << cc_alloc_hart;
  wire cc_committed = |(commit_point & cc_hart_oh);

  // A clean copy and a victim of one line in one cycle: the clean copy is older
  wire [WBUF-1:0]  cc_same = (cc_take && cc_alloc_line == wbe_line) ?
        ({{(WBUF - 1) {1'b0}}, 1'b1} << free_low) : {WBUF{1'b0}};

  // Free an entry on its acknowledgment
  // A WriteBack is acknowledged only after both beats have left, because an
  // earlier WriteBackAck is refused as unexpected.
  always @* begin
    for (i = 0; i < WBUF; i = i + 1) begin
      release_vec[i] = valid_reg[i] && wack_valid && wack_id == i[WBUF_W-1:0];
    end
  end

  // Entry control
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {WBUF{1'b0}};
      rsv_reg   <= {CNT_W{1'b0}};
    end else begin
      rsv_reg <= rsv_reg + {{(CNT_W - 1) {1'b0}}, wb_rsv_req} -
                {{(CNT_W - 1) {1'b0}}, wb_rsv_rel} - {{(CNT_W - 1) {1'b0}}, cc_take};
      for (i = 0; i < WBUF; i = i + 1) begin
        if (release_vec[i]) begin
          valid_reg[i] <= 1'b0;
        end
        if ((cc_take && free_low == i[WBUF_W-1:0]) || (ev_take && free_high == i[WBUF_W-1:0])) begin
          valid_reg[i] <= 1'b1;
        end
      end
    end
  end

  // Entry state
  always @(posedge clk) begin
    if (!rst_n) begin
      clean_reg      <= {WBUF{1'b0}};
      stale_reg      <= {WBUF{1'b0}};
      data_valid_reg <= {WBUF{1'b0}};
      sent_reg       <= {WBUF{1'b0}};
      beats_reg      <= {(WBUF * 2) {1'b0}};
      older_reg      <= {(WBUF * WBUF) {1'b0}};
    end else begin
      for (i = 0; i < WBUF; i = i + 1) begin
        if (send_fire && send_pick == i[WBUF_W-1:0]) begin
          sent_reg[i] <= 1'b1;
        end
        if (data_fire && data_pick == i[WBUF_W-1:0]) begin
          beats_reg[i*2+:2] <= beats_reg[i*2+:2] + 2'd1;
        end
        if ((cc_cap_valid && cc_cap_id == i[WBUF_W-1:0]) ||
                    (wbe_cap_valid && wbe_cap_id == i[WBUF_W-1:0])) begin
          data_valid_reg[i] <= 1'b1;
        end
        for (j = 0; j < WBUF; j = j + 1) begin
          if (release_vec[j]) begin
            older_reg[i*WBUF+j] <= 1'b0;
          end
        end

        // Settle a clean copy at the end of its transaction
        // At the commit point it stops answering snoops, because the line then
        // holds the committed data and a later silent drop must not let the
        // pre-transaction data reach a snooper. At the abort point it becomes
        // an ordinary WriteBackKeep, because it then holds the current data.
        for (j = 0; j < NUM_HARTS; j = j + 1) begin
          if (commit_point[j] && clean_reg[i] && cc_hart_reg[i] == j[0]) begin
            stale_reg[i] <= 1'b1;
          end
          if (abort_point[j] && clean_reg[i] && cc_hart_reg[i] == j[0]) begin
            clean_reg[i] <= 1'b0;
          end
        end

        if (cc_take && free_low == i[WBUF_W-1:0]) begin
          clean_reg[i]            <= 1'b1;
          stale_reg[i]            <= cc_committed;
          data_valid_reg[i]       <= 1'b0;
          sent_reg[i]             <= 1'b0;
          beats_reg[i*2+:2]       <= 2'd0;
          older_reg[i*WBUF+:WBUF] <= cc_match & ~release_vec;
        end
        if (ev_take && free_high == i[WBUF_W-1:0]) begin
          clean_reg[i]            <= 1'b0;
          stale_reg[i]            <= 1'b0;
          data_valid_reg[i]       <= wbe_kind == `RBH_VK_EVICT;
          sent_reg[i]             <= 1'b0;
          beats_reg[i*2+:2]       <= 2'd0;
          older_reg[i*WBUF+:WBUF] <= (ev_match & ~release_vec) | cc_same;
        end
      end
    end
  end

  // Entry payload
  always @(posedge clk) begin
    for (i = 0; i < WBUF; i = i + 1) begin
      if ((cc_cap_valid && cc_cap_id == i[WBUF_W-1:0]) ||
                (wbe_cap_valid && wbe_cap_id == i[WBUF_W-1:0])) begin
        data_reg[i*BITS+:BITS] <= line_rdata;
      end
      if (cc_take && free_low == i[WBUF_W-1:0]) begin
        cc_hart_reg[i]                   <= cc_alloc_hart;
        line_reg[i*LINE_W+:LINE_W]       <= cc_alloc_line;
        kind_reg[i*`RBH_VK_W+:`RBH_VK_W] <= `RBH_VK_WB_KEEP;
      end
      if (ev_take && free_high == i[WBUF_W-1:0]) begin
        line_reg[i*LINE_W+:LINE_W]       <= wbe_line;
        kind_reg[i*`RBH_VK_W+:`RBH_VK_W] <= wbe_kind;
      end
    end
  end

  // Request opcode from the entry kind
  function [`RBH_REQ_OP_W-1:0] kind_op;
    input [`RBH_VK_W-1:0] kind;
    begin
      case (kind)
        `RBH_VK_WB_RELEASE: kind_op = `RBH_REQ_WB_RELEASE;
        `RBH_VK_WB_KEEP:    kind_op = `RBH_REQ_WB_KEEP;
        default:            kind_op = `RBH_REQ_EVICT;
      endcase
    end
  endfunction

  // Refuse every allocation while in reset
  assign wb_rsv_ok = rst_n && unreserved != {CNT_W{1'b0}};

  // Promise a reservation for the next cycle
  // A reservation and a victim entry can each take one entry in this cycle.
  assign wb_rsv_room = rst_n && unreserved > {{(CNT_W - 2) {1'b0}}, 2'd2};
  assign wbe_ready = rst_n && unreserved > {{(CNT_W - 1) {1'b0}}, 1'b1};
  assign wbe_id = free_high;
  assign cc_alloc_id = free_low;

  assign wbq_hit = |line_hit;

  assign wsq_hit = |snoop_hit;
  assign wsq_id = snoop_pick;
  assign wsq_has_data = is_wb[snoop_pick];
  assign wsq_clean_copy = clean_reg[snoop_pick];
  assign wsr_ready = valid_reg[wsr_id] && data_valid_reg[wsr_id];
  assign wsr_data = data_reg[wsr_id*BITS+:BITS];

  assign wreq_valid = |can_send;
  assign wreq_op = kind_op(kind_reg[send_pick*`RBH_VK_W+:`RBH_VK_W]);
  assign wreq_line = line_reg[send_pick*LINE_W+:LINE_W];
  assign wreq_id = send_pick;

  assign wdat_valid = |need_data;
  assign wdat_id = data_pick;
  assign wdat_beat = beats_reg[data_pick*2];
  assign wdat_data      = beats_reg[data_pick*2] ? data_reg[data_pick*BITS+BEAT_W+:BEAT_W] :
        data_reg[data_pick*BITS+:BEAT_W];

  assign exp_ack = valid_reg & sent_reg & is_wb & data_done;
  assign exp_evict_ack = valid_reg & sent_reg & ~is_wb;

endmodule
