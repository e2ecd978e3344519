// Core drivers and scoreboard

typedef struct {
  logic [43:0] addr;
  logic [7:0]  be;
  logic [63:0] data;
  logic        tx;
  logic        uc;
  longint      at;
  int          ticket;
} access_t;

typedef struct {
  logic [1:0] op;
  logic [7:0] code;
  longint     at;
  int         ticket;
} command_t;

typedef struct {
  bit          busy;
  int          ticket;
  bit          tx;
  bit          err;
  logic [63:0] data;
  logic [40:0] dw;
  longint      accepted;
} pending_t;

typedef struct {
  longint     cycle;
  logic [2:0] cause;
  logic [7:0] code;
  logic [37:0] line;
} abort_rec_t;

localparam int HS_IDLE = 0;
localparam int HS_ACTIVE = 1;
localparam int HS_COMMITTING = 2;
localparam int HS_ABORTED = 3;

// Request queues and the requests on the wires
access_t  ld_queue [NH][$];
access_t  st_queue [NH][$];
command_t cmd_queue[NH][$];
access_t  ld_cur   [NH];
access_t  st_cur   [NH];
command_t cmd_cur  [NH];
bit       ld_on    [NH];
bit       st_on    [NH];
bit       cmd_on   [NH];
logic [4:0] ld_tag_cur[NH];
logic [4:0] st_tag_cur[NH];

// Outstanding accesses by tag
pending_t ld_pend[NH][32];
pending_t st_pend[NH][32];
int       ld_busy_count[NH];
int       st_busy_count[NH];

// Per-ticket results
int          ticket_next = 1;
longint      acc_cycle[int];
longint      rsp_cycle[int];
logic [63:0] rsp_data[int];
bit          rsp_err[int];
bit          dropped[int];

// Transaction model
int          hart_state[NH];
int          depth[NH];
bit          tm_en[NH];
bit          hold[NH];
longint      hold_from[NH];
longint      hold_cmd_seen[NH];
longint      tcommit_cycle[NH];
longint      last_tx_ld_rsp[NH];
longint      last_tx_st_rsp[NH];
bit          last_tx_st_beside[NH];
bit          exp_abort[NH];
logic [2:0]  exp_cause[NH];
logic [7:0]  exp_code[NH];
logic [37:0] exp_line[NH];
longint      exp_by[NH];
bit          abort_any_ok[NH];
abort_rec_t  abort_log[NH][$];
longint      commit_log[NH][$];
int          ld_accepted[NH];
int          st_accepted[NH];
longint      ld_stall_cycles[NH];
longint      st_stall_cycles[NH];
longint      ld_lat_max[NH];
longint      ld_lat_min[NH];
longint      st_lat_max[NH];
longint      st_lat_min[NH];
bit          check_hit_latency = 1'b0;

// Cycles an accepted request waits in its channel's skid register
int          ld_wait[NH][32];
int          st_wait[NH][32];

// TCOMMIT presented a fixed number of cycles after a chosen store is accepted
// The core may send TCOMMIT only after its last store was accepted, and a
// test cannot plan that cycle while stores of the design can close the port.
// With follow_store set, the next queued store of that hart, queued for a far
// cycle, is presented together with the TCOMMIT.
int          follow_ticket = 0;
int          follow_hart = 0;
int          follow_gap = 1;
int          follow_command = 0;
bit          follow_store = 1'b0;

function automatic bit hart_live(int h);
  return hart_state[h] == HS_ACTIVE || hart_state[h] == HS_COMMITTING;
endfunction

// Queue requests for the drivers
function automatic int load(int h, logic [43:0] addr, logic [7:0] be = 8'hff, bit tx = 0,
                            bit uc = 0, longint at = 0);
  access_t a;
  a.addr = addr;
  a.be = be;
  a.data = '0;
  a.tx = tx;
  a.uc = uc;
  a.at = at;
  a.ticket = ticket_next++;
  ld_queue[h].push_back(a);
  return a.ticket;
endfunction

function automatic int store(int h, logic [43:0] addr, logic [63:0] data, logic [7:0] be = 8'hff,
                             bit tx = 0, bit uc = 0, longint at = 0);
  access_t a;
  a.addr = addr;
  a.be = be;
  a.data = data;
  a.tx = tx;
  a.uc = uc;
  a.at = at;
  a.ticket = ticket_next++;
  st_queue[h].push_back(a);
  return a.ticket;
endfunction

function automatic int command(int h, logic [1:0] op, logic [7:0] code = 0, longint at = 0);
  command_t c;
  c.op = op;
  c.code = code;
  c.at = at;
  c.ticket = ticket_next++;
  cmd_queue[h].push_back(c);
  return c.ticket;
endfunction

// Set the abort a test expects next
function automatic void expect_abort(int h, logic [2:0] cause, logic [37:0] line,
                                     logic [7:0] code = 0, longint by = 0);
  if (exp_abort[h]) return;
  exp_abort[h] = 1'b1;
  exp_cause[h] = cause;
  exp_code[h] = code;
  exp_line[h] = line;
  exp_by[h] = by;
endfunction

// Forget outstanding accesses and transactions, keep requests not yet presented
function automatic void core_reset();
  for (int h = 0; h < NH; h++) begin
    for (int t = 0; t < 32; t++) begin
      ld_pend[h][t].busy = 0;
      st_pend[h][t].busy = 0;
    end
    ld_busy_count[h] = 0;
    st_busy_count[h] = 0;
    hart_state[h] = HS_IDLE;
    depth[h] = 0;
    tm_en[h] = 1'b1;
    hold[h] = 0;
    hold_cmd_seen[h] = -1;
    exp_abort[h] = 0;
    last_tx_ld_rsp[h] = -10;
    last_tx_st_rsp[h] = -10;
    last_tx_st_beside[h] = 1'b0;
    ovl_data[h].delete();
    ovl_mask[h].delete();
  end

  // Dirty lines are lost, so the memory holds the data again
  arch.delete();
  foreach (mem[line]) for (int d = 0; d < 8; d++) arch[{line, d[2:0]}] = mem[line][64*d+:64];
endfunction

// Accepted requests
function automatic void store_accepted(int h);
  access_t a = st_cur[h];
  logic [40:0] dw = a.addr[43:3];
  logic [4:0] tag = st_tag_cur[h];
  bit live = hart_live(h);
  acc_cycle[a.ticket] = cyc;
  st_accepted[h]++;
  if (a.ticket == follow_ticket) begin
    follow_command = command(follow_hart, `RBH_CMD_TCOMMIT, 0, cyc + follow_gap);
    if (follow_store && st_queue[follow_hart].size() != 0) st_queue[follow_hart][0].at = cyc + follow_gap;
    drive_next(follow_hart);
  end
  if (trace) $display("[%0d] hart %0d store dw %h be %h data %h tx %0d uc %0d", cyc, h, dw, a.be, a.data, a.tx, a.uc);
  touched[a.addr[43:6]] = 1'b1;
  if (a.tx && hart_state[h] == HS_ABORTED) begin
    dropped[a.ticket] = 1'b1;
    return;
  end
  if (a.uc) begin
    if (a.tx && live) begin
      dropped[a.ticket] = 1'b1;
      expect_abort(h, `RBH_CAUSE_UNCACHE, a.addr[43:6], 0, cyc + 60);
      return;
    end
    st_pend[h][tag] = '{1'b1, a.ticket, 1'b0, 1'b1, 64'h0, dw, cyc};
    st_busy_count[h]++;
    return;
  end
  st_pend[h][tag] = '{1'b1, a.ticket, a.tx && live, 1'b0, 64'h0, dw, cyc};
  st_busy_count[h]++;
  if (a.tx && live) begin
    if (!ovl_mask[h].exists(dw)) begin
      ovl_mask[h][dw] = 8'h00;
      ovl_data[h][dw] = 64'h0;
    end
    ovl_data[h][dw] = merge_bytes(ovl_data[h][dw], a.data, a.be);
    ovl_mask[h][dw] = ovl_mask[h][dw] | a.be;
  end else begin
    arch[dw] = merge_bytes(arch_get(dw), a.data, a.be);
    line_store_cycle[a.addr[43:6]] = cyc;
  end
endfunction

function automatic void load_accepted(int h);
  access_t a = ld_cur[h];
  logic [40:0] dw = a.addr[43:3];
  logic [4:0] tag = ld_tag_cur[h];
  bit live = hart_live(h);
  acc_cycle[a.ticket] = cyc;
  ld_accepted[h]++;
  if (trace) $display("[%0d] hart %0d load dw %h be %h tx %0d uc %0d", cyc, h, dw, a.be, a.tx, a.uc);
  touched[a.addr[43:6]] = 1'b1;
  if (a.tx && hart_state[h] == HS_ABORTED) begin
    dropped[a.ticket] = 1'b1;
    return;
  end
  if (a.uc) begin
    if (a.tx && live) begin
      dropped[a.ticket] = 1'b1;
      expect_abort(h, `RBH_CAUSE_UNCACHE, a.addr[43:6], 0, cyc + 60);
      return;
    end
    ld_pend[h][tag] = '{1'b1, a.ticket, 1'b0, 1'b1, 64'h0, dw, cyc};
    ld_busy_count[h]++;
    return;
  end
  ld_pend[h][tag] = '{1'b1, a.ticket, a.tx && live, 1'b0, mask_bytes(view_get(h, dw), a.be), dw, cyc};
  ld_busy_count[h]++;
endfunction

function automatic void command_accepted(int h);
  command_t c = cmd_cur[h];
  acc_cycle[c.ticket] = cyc;
  case (c.op)
    `RBH_CMD_TBEGIN: begin
      if (hart_state[h] == HS_IDLE) begin
        hart_state[h] = HS_ACTIVE;
        depth[h] = 1;
        if (!tm_en[h]) expect_abort(h, `RBH_CAUSE_EXPLICIT, '0, 0, cyc + 6);
      end else if (hart_state[h] == HS_ACTIVE) begin
        if (depth[h] == `RBH_MAX_DEPTH) expect_abort(h, `RBH_CAUSE_NESTING, '0, 0, cyc + 6);
        else depth[h]++;
      end
    end
    `RBH_CMD_TCOMMIT: begin
      if (hart_state[h] == HS_ACTIVE) begin
        if (depth[h] > 1) depth[h]--;
        else begin
          hart_state[h] = HS_COMMITTING;
          tcommit_cycle[h] = cyc;
          hold[h] = 1'b1;
          hold_from[h] = cyc + 1;
          hold_cmd_seen[h] = -1;
        end
      end else if (hart_state[h] == HS_ABORTED) begin
        hold[h] = 1'b1;
        hold_from[h] = cyc + 1;
        hold_cmd_seen[h] = -1;
      end
    end
    `RBH_CMD_TABORT: begin
      if (hart_state[h] == HS_ACTIVE) expect_abort(h, `RBH_CAUSE_EXPLICIT, '0, c.code, cyc + 6);
    end
    default: begin
      if (hart_state[h] == HS_ABORTED) begin
        hart_state[h] = HS_IDLE;
        depth[h] = 0;
        hold[h] = 1'b0;
      end
    end
  endcase
endfunction

// Responses and events
function automatic void load_response(int h);
  logic [4:0] tag = m_ldr_tag[h*TW+:TW];
  logic [63:0] data = m_ldr_data[h*DW+:DW];
  pending_t p = ld_pend[h][tag];
  longint lat;
  if (!p.busy) begin
    fail_check($sformatf("hart %0d load response with tag %0d that has no load outstanding", h, tag));
    return;
  end
  ld_pend[h][tag].busy = 0;
  ld_busy_count[h]--;
  rsp_cycle[p.ticket] = cyc;
  rsp_data[p.ticket] = data;
  rsp_err[p.ticket] = m_ldr_err[h];
  if (p.tx) last_tx_ld_rsp[h] = cyc;
  lat = cyc - p.accepted - ld_wait[h][tag];
  if (lat > ld_lat_max[h]) ld_lat_max[h] = lat;
  if (lat < ld_lat_min[h]) ld_lat_min[h] = lat;
  if (m_ldr_err[h] !== p.err || data !== p.data) begin
    fail_check($sformatf("hart %0d load dw %h tag %0d: got err %b data %h, expected err %b data %h",
                         h, p.dw, tag, m_ldr_err[h], data, p.err, p.data));
  end else pass_check();
  if (check_hit_latency && lat != 3)
    fail_check($sformatf("hart %0d load dw %h answered %0d cycles after entry, expected 3", h, p.dw, lat));
endfunction

function automatic void store_response(int h);
  logic [4:0] tag = m_str_tag[h*TW+:TW];
  pending_t p = st_pend[h][tag];
  longint lat = cyc - p.accepted - st_wait[h][tag];
  if (!p.busy) begin
    fail_check($sformatf("hart %0d store response with tag %0d that has no store outstanding", h, tag));
    return;
  end
  st_pend[h][tag].busy = 0;
  st_busy_count[h]--;
  rsp_cycle[p.ticket] = cyc;
  rsp_err[p.ticket] = m_str_err[h];
  if (p.tx) begin
    last_tx_st_rsp[h] = cyc;
    last_tx_st_beside[h] = st_wait[h][tag] != 0 && p.accepted == tcommit_cycle[h];
  end
  if (lat > st_lat_max[h]) st_lat_max[h] = lat;
  if (lat < st_lat_min[h]) st_lat_min[h] = lat;
  check(m_str_err[h] === p.err, $sformatf("hart %0d store dw %h: err %b, expected %b", h, p.dw,
                                          m_str_err[h], p.err));
endfunction

function automatic void abort_event(int h);
  abort_rec_t r;
  r.cycle = cyc;
  r.cause = m_evt_cause[h*CAW+:CAW];
  r.code = m_evt_code[h*CDW+:CDW];
  r.line = m_evt_addr[h*LW+:LW];
  $display("[%0d] hart %0d abort cause %0d code %h line %h", cyc, h, r.cause, r.code, r.line);
  if (!hart_live(h)) fail_check($sformatf("hart %0d abort event without a live transaction", h));
  if (exp_abort[h] && !abort_any_ok[h]) begin
    check(r.cause == exp_cause[h] && r.code == exp_code[h] && r.line == exp_line[h],
          $sformatf("hart %0d abort cause %0d code %h line %h, expected %0d %h %h", h, r.cause,
                    r.code, r.line, exp_cause[h], exp_code[h], exp_line[h]));
    if (exp_by[h] != 0)
      check(cyc <= exp_by[h], $sformatf("hart %0d abort event at %0d, due by %0d", h, cyc, exp_by[h]));
  end else if (!exp_abort[h] && !abort_any_ok[h]) begin
    fail_check($sformatf("hart %0d unexpected abort cause %0d line %h", h, r.cause, r.line));
  end
  check(last_tx_ld_rsp[h] < cyc - 1 && last_tx_st_rsp[h] < cyc - 1,
        $sformatf("hart %0d transactional response in or after the abort point", h));
  if (hold[h] && hold_cmd_seen[h] >= 0 && hold_cmd_seen[h] < cyc - 1)
    fail_check($sformatf("hart %0d command ready high during commit hold at %0d", h, hold_cmd_seen[h]));
  hold_cmd_seen[h] = -1;
  for (int t = 0; t < 32; t++) begin
    if (ld_pend[h][t].busy && ld_pend[h][t].tx) begin
      ld_pend[h][t].busy = 0;
      ld_busy_count[h]--;
      dropped[ld_pend[h][t].ticket] = 1'b1;
    end
    if (st_pend[h][t].busy && st_pend[h][t].tx) begin
      st_pend[h][t].busy = 0;
      st_busy_count[h]--;
      dropped[st_pend[h][t].ticket] = 1'b1;
    end
  end
  ovl_data[h].delete();
  ovl_mask[h].delete();
  hart_state[h] = HS_ABORTED;
  depth[h] = 0;
  exp_abort[h] = 0;
  abort_log[h].push_back(r);
endfunction

function automatic void commit_event(int h);
  $display("[%0d] hart %0d commit", cyc, h);
  if (hart_state[h] != HS_COMMITTING) begin
    fail_check($sformatf("hart %0d commit event without an outermost TCOMMIT", h));
    return;
  end
  for (int t = 0; t < 32; t++) begin
    if (st_pend[h][t].busy && st_pend[h][t].tx)
      fail_check($sformatf("hart %0d commit with transactional store dw %h unanswered", h,
                           st_pend[h][t].dw));
  end
  // A store that waited beside the outermost TCOMMIT may answer with the commit event
  check(last_tx_st_rsp[h] < cyc || (last_tx_st_rsp[h] == cyc && last_tx_st_beside[h]),
        $sformatf("hart %0d transactional store answered after the commit point", h));
  check(hold_cmd_seen[h] < 0, $sformatf("hart %0d command ready high during commit hold at %0d", h,
                                        hold_cmd_seen[h]));
  foreach (ovl_mask[h][dw]) arch[dw] = merge_bytes(arch_get(dw), ovl_data[h][dw], ovl_mask[h][dw]);
  ovl_data[h].delete();
  ovl_mask[h].delete();
  hart_state[h] = HS_IDLE;
  depth[h] = 0;
  hold[h] = 0;
  commit_log[h].push_back(cyc);
endfunction

function automatic void hold_check(int h);
  if (!hold[h] || cyc < hold_from[h]) return;
  if (s_ld_ready[h] || s_st_ready[h])
    fail_check($sformatf("hart %0d load or store ready high during the port hold", h));
  if (s_cmd_ready[h] && hart_state[h] == HS_COMMITTING && hold_cmd_seen[h] < 0) hold_cmd_seen[h] = cyc;
endfunction

function automatic bit free_tag(pending_t pend[32], output logic [4:0] tag);
  for (int t = 0; t < 32; t++) begin
    if (!pend[t].busy) begin
      tag = t[4:0];
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Drive the next request of every channel
function automatic void drive_next(int h);
  logic [4:0] tag;
  if (!ld_on[h] && ld_queue[h].size() != 0 && ld_queue[h][0].at <= cyc + 1 &&
      free_tag(ld_pend[h], tag)) begin
    ld_cur[h] = ld_queue[h].pop_front();
    ld_tag_cur[h] = tag;
    ld_on[h] = 1'b1;
  end
  if (!st_on[h] && st_queue[h].size() != 0 && st_queue[h][0].at <= cyc + 1 &&
      free_tag(st_pend[h], tag)) begin
    st_cur[h] = st_queue[h].pop_front();
    st_tag_cur[h] = tag;
    st_on[h] = 1'b1;
  end
  if (!cmd_on[h] && cmd_queue[h].size() != 0 && cmd_queue[h][0].at <= cyc + 1) begin
    cmd_cur[h] = cmd_queue[h].pop_front();
    cmd_on[h] = 1'b1;
  end
  s_ld_valid[h] <= ld_on[h];
  s_ld_addr[h*PA+:PA] <= ld_cur[h].addr;
  s_ld_be[h*BW+:BW] <= ld_cur[h].be;
  s_ld_tag[h*TW+:TW] <= ld_tag_cur[h];
  s_ld_tx[h] <= ld_cur[h].tx;
  s_ld_uc[h] <= ld_cur[h].uc;
  s_st_valid[h] <= st_on[h];
  s_st_addr[h*PA+:PA] <= st_cur[h].addr;
  s_st_be[h*BW+:BW] <= st_cur[h].be;
  s_st_tag[h*TW+:TW] <= st_tag_cur[h];
  s_st_data[h*DW+:DW] <= st_cur[h].data;
  s_st_tx[h] <= st_cur[h].tx;
  s_st_uc[h] <= st_cur[h].uc;
  s_cmd_valid[h] <= cmd_on[h];
  s_cmd_op[h*2+:2] <= cmd_cur[h].op;
  s_cmd_code[h*CDW+:CDW] <= cmd_cur[h].code;
endfunction

// Skid waits of the requests accepted in this cycle
// Two loads accepted together enter hart 0 first. Two stores enter hart 0
// first unless only hart 1's load was accepted with them.
function automatic bit stores_hart1_first();
  if (NH < 2 || !(&(s_st_valid & s_st_ready))) return 1'b0;
  return s_ld_valid[NH-1] && s_ld_ready[NH-1] && !(s_ld_valid[0] && s_ld_ready[0]);
endfunction

function automatic int load_skid_wait(int h);
  return NH > 1 && h == NH - 1 && (&(s_ld_valid & s_ld_ready)) ? 1 : 0;
endfunction

function automatic int store_skid_wait(int h);
  if (NH < 2 || !(&(s_st_valid & s_st_ready))) return 0;
  return (h == 0) == stores_hart1_first() ? 1 : 0;
endfunction

// Core model, one step per clock
// Stores of both harts accepted in one cycle are taken in their entry order.
always @(posedge clk) begin
  if (!rst_n) begin
    core_reset();
    for (int h = 0; h < NH; h++) drive_next(h);
  end else begin
    automatic bit reverse = stores_hart1_first();
    for (int i = 0; i < NH; i++) begin
      automatic int h = reverse ? NH - 1 - i : i;
      if (m_str_valid[h]) store_response(h);
      if (m_ldr_valid[h]) load_response(h);
      if (m_evt_commit[h]) commit_event(h);
      if (m_evt_abort[h]) abort_event(h);
      if (m_evt_commit[h] && m_evt_abort[h]) fail_check($sformatf("hart %0d commit and abort together", h));
      hold_check(h);
      if (s_ld_valid[h] && !s_ld_ready[h]) ld_stall_cycles[h]++;
      if (s_st_valid[h] && !s_st_ready[h]) st_stall_cycles[h]++;
      if (s_st_valid[h] && s_st_ready[h]) begin
        store_accepted(h);
        st_wait[h][st_tag_cur[h]] = store_skid_wait(h);
        st_on[h] = 1'b0;
      end
      if (s_ld_valid[h] && s_ld_ready[h]) begin
        load_accepted(h);
        ld_wait[h][ld_tag_cur[h]] = load_skid_wait(h);
        ld_on[h] = 1'b0;
      end
      if (s_cmd_valid[h] && s_cmd_ready[h]) begin
        command_accepted(h);
        cmd_on[h] = 1'b0;
      end
      drive_next(h);
    end
  end
end
