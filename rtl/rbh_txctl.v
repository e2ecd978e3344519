// Transaction sequencer of one hart
`include "rbh_defs.vh"

module rbh_txctl (
    input wire clk,
    input wire rst_n,

    // command channel
    input  wire                   s_cmd_valid,
    output wire                   s_cmd_ready,
    input  wire [ `RBH_CMD_W-1:0] s_cmd_op,
    input  wire [`RBH_CODE_W-1:0] s_cmd_code,
    input  wire                   irq,
    input  wire                   tm_en,

    // abort detections (comb from the units, registered here)
    input wire                   snp_conf_det,
    input wire [`RBH_LINE_W-1:0] snp_conf_line,
    input wire                   ld_xhart_det,
    input wire [`RBH_LINE_W-1:0] ld_xhart_line,
    input wire                   st_xhart_det,
    input wire [`RBH_LINE_W-1:0] st_xhart_line,
    input wire                   cap_det,
    input wire [`RBH_LINE_W-1:0] cap_line,
    input wire                   ld_uc_det,
    input wire [`RBH_LINE_W-1:0] ld_uc_line,
    input wire                   st_uc_det,
    input wire [`RBH_LINE_W-1:0] st_uc_line,

    // outstanding transactional work
    input wire st_tx_busy,
    input wire st_late_only,
    input wire st_late_now,
    input wire mshr_tx_busy,

    // state to the units
    output wire tx_active,
    output wire tx_aborted,
    output wire commit_pending,
    output wire commit_point,
    output wire commit_early,
    output wire abort_point,
    output wire port_hold,

    // events, the cycle after the commit or abort point
    output wire                    m_evt_commit,
    output wire                    m_evt_abort,
    output wire [`RBH_CAUSE_W-1:0] m_evt_cause,
    output wire [ `RBH_CODE_W-1:0] m_evt_code,
    output wire [ `RBH_LINE_W-1:0] m_evt_line
);

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_ACTIVE = 2'd1;
  localparam [STATE_W-1:0] ST_ABORTED = 2'd2;

  localparam DEPTH_W = 4;
  localparam [DEPTH_W-1:0] DEPTH_NONE = 4'd0;
  localparam [DEPTH_W-1:0] DEPTH_OUTER = 4'd1;
  localparam [DEPTH_W-1:0] DEPTH_MAX = `RBH_MAX_DEPTH;

  reg  [     STATE_W-1:0] state_reg;
  reg  [     STATE_W-1:0] state_next;
  reg  [     DEPTH_W-1:0] depth_reg;
  reg  [     DEPTH_W-1:0] depth_next;
  reg                     pending_reg;
  reg                     pending_next;
  reg                     hold_reg;
  reg                     hold_next;
  reg                     commit_reg;
  reg  [             1:0] commit_age_reg;
  reg                     late_reg;
  reg                     abort_reg;
  reg  [`RBH_CAUSE_W-1:0] cause_reg;
  reg  [`RBH_CAUSE_W-1:0] cause_next;
  reg  [ `RBH_CODE_W-1:0] code_reg;
  reg  [ `RBH_CODE_W-1:0] code_next;
  reg  [ `RBH_LINE_W-1:0] line_reg;
  reg  [ `RBH_LINE_W-1:0] line_next;
  reg                     evt_commit_reg;
  reg                     evt_abort_reg;

  wire                    idle;
  wire                    active;
  wire                    aborted;
  wire                    live;
  wire                    cmd_fire;
  wire                    cmd_begin;
  wire                    cmd_commit;
  wire                    cmd_abort;
  wire                    cmd_ack;
  wire                    conflict_hit;
  wire                    capacity_hit;
  wire                    uncache_hit;
  wire                    interrupt_hit;
  wire                    nesting_hit;
  wire                    explicit_hit;
  wire                    disabled_begin;
  wire                    abort_next;
  wire                    outer_commit;
  wire                    commit_next;
  wire                    late_next;
  wire                    commit_now;
  wire                    commit_any;

  assign idle = state_reg == ST_IDLE;
  assign active = state_reg == ST_ACTIVE;
  assign aborted = state_reg == ST_ABORTED;

  // A hart at its abort or commit point is already leaving the transaction,
  // so nothing seen in that cycle can start a second abort or commit.
  assign live = active & ~abort_reg & ~commit_reg;

  // Decode accepted command
  assign s_cmd_ready = rst_n & (~hold_reg | aborted);
  assign cmd_fire = s_cmd_valid & s_cmd_ready;
  assign cmd_begin = cmd_fire & (s_cmd_op == `RBH_CMD_TBEGIN);
  assign cmd_commit = cmd_fire & (s_cmd_op == `RBH_CMD_TCOMMIT);
  assign cmd_abort = cmd_fire & (s_cmd_op == `RBH_CMD_TABORT);
  assign cmd_ack = cmd_fire & (s_cmd_op == `RBH_CMD_TACK);

  // Qualify abort sources
  assign conflict_hit = live & (snp_conf_det | ld_xhart_det | st_xhart_det);
  assign capacity_hit = live & cap_det;
  assign uncache_hit = live & (ld_uc_det | st_uc_det);
  assign interrupt_hit = live & irq;
  assign nesting_hit = live & cmd_begin & (depth_reg == DEPTH_MAX);
  assign explicit_hit = live & cmd_abort;
  assign disabled_begin = idle & cmd_begin & ~tm_en;

  assign abort_next = conflict_hit | capacity_hit | uncache_hit | interrupt_hit |
        nesting_hit | explicit_hit | disabled_begin;

  // Pick cause, code and line
  always @(*) begin
    cause_next = cause_reg;
    code_next  = code_reg;
    line_next  = line_reg;
    if (abort_next) begin
      code_next = {`RBH_CODE_W{1'b0}};
      line_next = {`RBH_LINE_W{1'b0}};
      if (conflict_hit) begin
        cause_next = `RBH_CAUSE_CONFLICT;
        if (snp_conf_det) begin
          line_next = snp_conf_line;
        end else if (ld_xhart_det) begin
          line_next = ld_xhart_line;
        end else begin
          line_next = st_xhart_line;
        end
      end else if (capacity_hit) begin
        cause_next = `RBH_CAUSE_CAPACITY;
        line_next  = cap_line;
      end else if (uncache_hit) begin
        cause_next = `RBH_CAUSE_UNCACHE;
        line_next  = ld_uc_det ? ld_uc_line : st_uc_line;
      end else if (interrupt_hit) begin
        cause_next = `RBH_CAUSE_INTERRUPT;
      end else if (nesting_hit) begin
        cause_next = `RBH_CAUSE_NESTING;
      end else begin
        cause_next = `RBH_CAUSE_EXPLICIT;
        if (explicit_hit) begin
          code_next = s_cmd_code;
        end
      end
    end
  end

  // Decide commit point one cycle ahead
  assign outer_commit = live & cmd_commit & (depth_reg == DEPTH_OUTER);
  assign commit_next = ((live & pending_reg) | outer_commit) & ~st_tx_busy & ~mshr_tx_busy &
        ~abort_next & ~late_reg;

  // Commit with a store that waited beside the TCOMMIT
  // Such a store performs 3 cycles after the TCOMMIT, so the commit point is
  // taken in its perform cycle and the store counts as committed. Any abort
  // request in that cycle wins, and a store that does not perform moves the
  // commit to the normal path.
  assign late_next = live & pending_reg & commit_age_reg[1] & st_late_only & ~mshr_tx_busy &
        ~abort_next;
  assign commit_now = late_reg & st_late_now & ~abort_next;
  assign commit_any = commit_reg | commit_now;

  // Advance state and depth
  always @(*) begin
    state_next   = state_reg;
    depth_next   = depth_reg;
    pending_next = pending_reg;
    if (abort_reg) begin
      state_next   = ST_ABORTED;
      depth_next   = DEPTH_NONE;
      pending_next = 1'b0;
    end else if (commit_any) begin
      state_next   = ST_IDLE;
      depth_next   = DEPTH_NONE;
      pending_next = 1'b0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (cmd_begin) begin
            if (tm_en) begin
              state_next = ST_ACTIVE;
              depth_next = DEPTH_OUTER;
            end else begin
              state_next = ST_ABORTED;
            end
          end
        end
        ST_ACTIVE: begin
          if (cmd_begin && depth_reg != DEPTH_MAX) begin
            depth_next = depth_reg + 1'b1;
          end
          if (cmd_commit && depth_reg != DEPTH_OUTER) begin
            depth_next = depth_reg - 1'b1;
          end
          if (outer_commit) begin
            pending_next = 1'b1;
          end
        end
        ST_ABORTED: begin
          if (cmd_ack) begin
            state_next = ST_IDLE;
          end
        end
        default: begin
          state_next = ST_IDLE;
          depth_next = DEPTH_NONE;
        end
      endcase
    end
  end

  // Hold the access ports
  always @(*) begin
    hold_next = hold_reg;
    if (commit_any || (cmd_ack && aborted)) begin
      hold_next = 1'b0;
    end
    if (cmd_commit && (aborted || abort_reg || outer_commit)) begin
      hold_next = 1'b1;
    end
  end

  // Update registers
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      depth_reg      <= DEPTH_NONE;
      pending_reg    <= 1'b0;
      hold_reg       <= 1'b0;
      commit_reg     <= 1'b0;
      commit_age_reg <= 2'b00;
      late_reg       <= 1'b0;
      abort_reg      <= 1'b0;
      cause_reg      <= `RBH_CAUSE_NONE;
      code_reg       <= {`RBH_CODE_W{1'b0}};
      line_reg       <= {`RBH_LINE_W{1'b0}};
      evt_commit_reg <= 1'b0;
      evt_abort_reg  <= 1'b0;
    end else begin
      state_reg      <= state_next;
      depth_reg      <= depth_next;
      pending_reg    <= pending_next;
      hold_reg       <= hold_next;
      commit_reg     <= commit_next;
      commit_age_reg <= {commit_age_reg[0], outer_commit};
      late_reg       <= late_next;
      abort_reg      <= abort_next;
      cause_reg      <= cause_next;
      code_reg       <= code_next;
      line_reg       <= line_next;
      evt_commit_reg <= commit_any;
      evt_abort_reg  <= abort_reg;
    end
  end

  // Drive outputs
  assign tx_active = active;
  assign tx_aborted = aborted;
  assign commit_pending = pending_reg;
  assign commit_point = commit_any;
  assign commit_early = commit_reg;
  assign abort_point = abort_reg;
  assign port_hold = hold_reg;

  // Gate the events with reset because the flops are unknown until the first reset edge.
  assign m_evt_commit = rst_n & evt_commit_reg;
  assign m_evt_abort = rst_n & evt_abort_reg;
  assign m_evt_cause = cause_reg;
  assign m_evt_code = code_reg;
  assign m_evt_line = line_reg;

endmodule
