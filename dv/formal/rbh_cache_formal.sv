// Formal harness for the cache body
`include "rbh_defs.vh"

module rbh_cache_formal (
    input wire clk,
    input wire rst_n,

    // core port, one hart
    input wire                   s_ld_valid,
    input wire [  `RBH_PA_W-1:0] s_ld_addr,
    input wire [  `RBH_BE_W-1:0] s_ld_be,
    input wire [`RBH_CTAG_W-1:0] s_ld_tag,
    input wire                   s_ld_tx,
    input wire                   s_ld_uc,
    input wire                   s_st_valid,
    input wire [  `RBH_PA_W-1:0] s_st_addr,
    input wire [  `RBH_BE_W-1:0] s_st_be,
    input wire [`RBH_CTAG_W-1:0] s_st_tag,
    input wire [`RBH_DATA_W-1:0] s_st_data,
    input wire                   s_st_tx,
    input wire                   s_st_uc,
    input wire                   s_cmd_valid,
    input wire [ `RBH_CMD_W-1:0] s_cmd_op,
    input wire [`RBH_CODE_W-1:0] s_cmd_code,
    input wire                   irq,

    // home side of the coherence port
    input wire                      m_req_crd,
    input wire                      s_snp_valid,
    input wire [ `RBH_SNP_OP_W-1:0] s_snp_op,
    input wire [   `RBH_LINE_W-1:0] s_snp_addr,
    input wire [ `RBH_SNP_ID_W-1:0] s_snp_id,
    input wire                      m_rsp_crd,
    input wire                      s_rsp_valid,
    input wire [`RBH_RSPI_OP_W-1:0] s_rsp_op,
    input wire [    `RBH_TXN_W-1:0] s_rsp_txn,
    input wire                      m_dat_crd,
    input wire                      s_dat_valid,
    input wire [    `RBH_TXN_W-1:0] s_dat_txn,
    input wire                      s_dat_beat,
    input wire [     `RBH_ST_W-1:0] s_dat_state,
    input wire [   `RBH_BEAT_W-1:0] s_dat_data,

    // marker byte for transactional store data
    input wire [7:0] secret
);

  localparam SETS = 2;
  localparam WAYS = 2;
  localparam MSHRS = 2;
  localparam WBUF = 4;
  localparam LINES = SETS * WAYS;
  localparam LINE_IDX_W = 3;
  localparam SNP_IDS = 4;
  localparam SNP_BOUND = 12;
  localparam SNP_DATA_BOUND = 14;
  localparam TAG_W = `RBH_LINE_W - 1;
  localparam BEAT_BYTES = `RBH_BEAT_W / 8;
  localparam LINE_BYTES = `RBH_LINE_BITS / 8;
  localparam [1:0] DIR_E = 2'd2;

  localparam ADDR_LOW_W = `RBH_LINE_OFF_W + LINE_IDX_W;

  // Tie the address bits above the eight lines to zero
  wire [  `RBH_PA_W-1:0] ld_addr = {{(`RBH_PA_W - ADDR_LOW_W) {1'b0}}, s_ld_addr[ADDR_LOW_W-1:0]};
  wire [  `RBH_PA_W-1:0] st_addr = {{(`RBH_PA_W - ADDR_LOW_W) {1'b0}}, s_st_addr[ADDR_LOW_W-1:0]};
  wire [`RBH_LINE_W-1:0] snp_addr = {{(`RBH_LINE_W - LINE_IDX_W) {1'b0}}, s_snp_addr[LINE_IDX_W-1:0]};

  wire                      s_ld_ready;
  wire                      m_ldr_valid;
  wire [   `RBH_CTAG_W-1:0] m_ldr_tag;
  wire [   `RBH_DATA_W-1:0] m_ldr_data;
  wire                      m_ldr_err;
  wire                      s_st_ready;
  wire                      m_str_valid;
  wire [   `RBH_CTAG_W-1:0] m_str_tag;
  wire                      m_str_err;
  wire                      s_cmd_ready;
  wire                      m_evt_commit;
  wire                      m_evt_abort;
  wire [  `RBH_CAUSE_W-1:0] m_evt_cause;
  wire [   `RBH_CODE_W-1:0] m_evt_code;
  wire [   `RBH_LINE_W-1:0] m_evt_addr;
  wire                      m_req_valid;
  wire [ `RBH_REQ_OP_W-1:0] m_req_op;
  wire [   `RBH_LINE_W-1:0] m_req_addr;
  wire [    `RBH_TXN_W-1:0] m_req_txn;
  wire                      s_snp_crd;
  wire                      m_rsp_valid;
  wire [`RBH_RSPO_OP_W-1:0] m_rsp_op;
  wire [ `RBH_SNP_ID_W-1:0] m_rsp_id;
  wire [     `RBH_ST_W-1:0] m_rsp_state;
  wire                      m_rsp_data;
  wire                      s_rsp_crd;
  wire                      m_dat_valid;
  wire                      m_dat_src;
  wire [ `RBH_SNP_ID_W-1:0] m_dat_id;
  wire                      m_dat_beat;
  wire [   `RBH_BEAT_W-1:0] m_dat_data;
  wire                      s_dat_crd;
  wire [              31:0] s_apb_prdata;
  wire                      s_apb_pready;
  wire                      s_apb_pslverr;
  wire                      m_irq;

  rbh_cache #(
      .NUM_HARTS  (1),
      .SETS       (SETS),
      .WAYS       (WAYS),
      .MSHRS      (MSHRS),
      .WBUF       (WBUF),
      .SIG_BITS   (16),
      .SNP_CREDITS(2),
      .SMB_ENTRIES(4),
      .HOLD_ENTRIES(4)
  ) u_cache (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_ld_valid   (s_ld_valid),
      .s_ld_ready   (s_ld_ready),
      .s_ld_addr    (ld_addr),
      .s_ld_be      (s_ld_be),
      .s_ld_tag     (s_ld_tag),
      .s_ld_tx      (s_ld_tx),
      .s_ld_uc      (s_ld_uc),
      .m_ldr_valid  (m_ldr_valid),
      .m_ldr_tag    (m_ldr_tag),
      .m_ldr_data   (m_ldr_data),
      .m_ldr_err    (m_ldr_err),
      .s_st_valid   (s_st_valid),
      .s_st_ready   (s_st_ready),
      .s_st_addr    (st_addr),
      .s_st_be      (s_st_be),
      .s_st_tag     (s_st_tag),
      .s_st_data    (s_st_data),
      .s_st_tx      (s_st_tx),
      .s_st_uc      (s_st_uc),
      .m_str_valid  (m_str_valid),
      .m_str_tag    (m_str_tag),
      .m_str_err    (m_str_err),
      .s_cmd_valid  (s_cmd_valid),
      .s_cmd_ready  (s_cmd_ready),
      .s_cmd_op     (s_cmd_op),
      .s_cmd_code   (s_cmd_code),
      .irq          (irq),
      .m_evt_commit (m_evt_commit),
      .m_evt_abort  (m_evt_abort),
      .m_evt_cause  (m_evt_cause),
      .m_evt_code   (m_evt_code),
      .m_evt_addr   (m_evt_addr),
      .m_req_valid  (m_req_valid),
      .m_req_op     (m_req_op),
      .m_req_addr   (m_req_addr),
      .m_req_txn    (m_req_txn),
      .m_req_crd    (m_req_crd),
      .s_snp_valid  (s_snp_valid),
      .s_snp_op     (s_snp_op),
      .s_snp_addr   (snp_addr),
      .s_snp_id     (s_snp_id),
      .s_snp_crd    (s_snp_crd),
      .m_rsp_valid  (m_rsp_valid),
      .m_rsp_op     (m_rsp_op),
      .m_rsp_id     (m_rsp_id),
      .m_rsp_state  (m_rsp_state),
      .m_rsp_data   (m_rsp_data),
      .m_rsp_crd    (m_rsp_crd),
      .s_rsp_valid  (s_rsp_valid),
      .s_rsp_op     (s_rsp_op),
      .s_rsp_txn    (s_rsp_txn),
      .s_rsp_crd    (s_rsp_crd),
      .m_dat_valid  (m_dat_valid),
      .m_dat_src    (m_dat_src),
      .m_dat_id     (m_dat_id),
      .m_dat_beat   (m_dat_beat),
      .m_dat_data   (m_dat_data),
      .m_dat_crd    (m_dat_crd),
      .s_dat_valid  (s_dat_valid),
      .s_dat_txn    (s_dat_txn),
      .s_dat_beat   (s_dat_beat),
      .s_dat_state  (s_dat_state),
      .s_dat_data   (s_dat_data),
      .s_dat_crd    (s_dat_crd),
      .s_apb_psel   (1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite (1'b0),
      .s_apb_paddr  ({`RBH_APB_ADDR_W{1'b0}}),
      .s_apb_pwdata (32'd0),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .m_irq        (m_irq)
  );

  // Home node and directory
  wire [(1<<LINE_IDX_W)*2-1:0] dir_state;
  wire [          SNP_IDS-1:0] snp_busy;
  wire [          SNP_IDS-1:0] snp_rsp_done;
  wire [          SNP_IDS-1:0] snp_dat_wait;
  wire [          SNP_IDS-1:0] snp_dat_beat0;
  wire                         credits_ok;

  rbh_formal_home #(
      .MSHRS     (MSHRS),
      .WBUF      (WBUF),
      .LINE_IDX_W(LINE_IDX_W),
      .SNP_IDS   (SNP_IDS)
  ) u_home (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_req_valid  (m_req_valid),
      .m_req_op     (m_req_op),
      .m_req_addr   (m_req_addr),
      .m_req_txn    (m_req_txn),
      .m_req_crd    (m_req_crd),
      .m_rsp_valid  (m_rsp_valid),
      .m_rsp_op     (m_rsp_op),
      .m_rsp_id     (m_rsp_id),
      .m_rsp_state  (m_rsp_state),
      .m_rsp_data   (m_rsp_data),
      .m_rsp_crd    (m_rsp_crd),
      .m_dat_valid  (m_dat_valid),
      .m_dat_src    (m_dat_src),
      .m_dat_id     (m_dat_id),
      .m_dat_beat   (m_dat_beat),
      .m_dat_crd    (m_dat_crd),
      .s_snp_valid  (s_snp_valid),
      .s_snp_op     (s_snp_op),
      .s_snp_addr   (snp_addr),
      .s_snp_id     (s_snp_id),
      .s_snp_crd    (s_snp_crd),
      .s_rsp_valid  (s_rsp_valid),
      .s_rsp_op     (s_rsp_op),
      .s_rsp_txn    (s_rsp_txn),
      .s_rsp_crd    (s_rsp_crd),
      .s_dat_valid  (s_dat_valid),
      .s_dat_txn    (s_dat_txn),
      .s_dat_beat   (s_dat_beat),
      .s_dat_state  (s_dat_state),
      .s_dat_crd    (s_dat_crd),
      .dir_state    (dir_state),
      .snp_busy     (snp_busy),
      .snp_rsp_done (snp_rsp_done),
      .snp_dat_wait (snp_dat_wait),
      .snp_dat_beat0(snp_dat_beat0),
      .credits_ok   (credits_ok)
  );

  // Hold reset in the first cycle only
  reg started_reg = 1'b0;
  reg [7:0] secret_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    secret_reg  <= secret;
  end

  always @* begin
    assume (rst_n == started_reg);
    if (started_reg) assume (secret == secret_reg);
  end

  // Internal state of the body
  wire commit_point = u_cache.commit_point[0];
  wire abort_point = u_cache.abort_point[0];
  wire [LINES-1:0] line_valid = u_cache.u_arrays.valid_reg;
  wire [LINES-1:0] line_unique = u_cache.u_arrays.unique_reg;
  wire [LINES-1:0] line_dirty = u_cache.u_arrays.dirty_reg;
  wire [LINES-1:0] line_r = u_cache.u_arrays.rbits_reg;
  wire [LINES-1:0] line_w = u_cache.u_arrays.wbits_reg;
  wire [3:0] smb_valid = u_cache.u_stpipe.u_smb.valid_reg;
  wire [3:0] smb_tx = u_cache.u_stpipe.u_smb.tx_reg;
  wire [3:0] hold_live = u_cache.u_stpipe.u_hold.live_reg & ~u_cache.u_stpipe.u_hold.dead_reg;
  wire [3:0] hold_tx = u_cache.u_stpipe.u_hold.tx_reg;
  wire [WBUF-1:0] wbuf_valid = u_cache.u_wbuf.valid_reg;
  wire [WBUF-1:0] wbuf_data_valid = u_cache.u_wbuf.data_valid_reg;
  wire [WBUF*`RBH_LINE_BITS-1:0] wbuf_data = u_cache.u_wbuf.data_reg;

  // Track the core's view of its transaction
  wire cmd_take = s_cmd_valid && s_cmd_ready;
  wire tbegin_take = cmd_take && (s_cmd_op == `RBH_CMD_TBEGIN);
  wire tack_take = cmd_take && (s_cmd_op == `RBH_CMD_TACK);
  reg in_tx_reg;
  reg abort_seen_reg;
  reg commit_seen_reg;
  reg [2:0] tx_loads_reg;
  wire in_tx = in_tx_reg && !m_evt_commit;
  wire commit_seen = commit_seen_reg || commit_point;
  wire tx_load_take = s_ld_valid && s_ld_ready && s_ld_tag[0];
  wire tx_load_done = m_ldr_valid && m_ldr_tag[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      in_tx_reg       <= 1'b0;
      abort_seen_reg  <= 1'b0;
      commit_seen_reg <= 1'b0;
      tx_loads_reg    <= 3'd0;
    end else begin
      if (m_evt_commit || tack_take) in_tx_reg <= 1'b0;
      if (tbegin_take && !in_tx) in_tx_reg <= 1'b1;
      if (m_evt_abort) abort_seen_reg <= 1'b1;
      else if (tack_take) abort_seen_reg <= 1'b0;
      if (commit_point) commit_seen_reg <= 1'b1;
      if (m_evt_abort) tx_loads_reg <= 3'd0;
      else if (tx_load_take && !tx_load_done) tx_loads_reg <= tx_loads_reg + 1'b1;
      else if (!tx_load_take && tx_load_done && tx_loads_reg != 0) begin
        tx_loads_reg <= tx_loads_reg - 1'b1;
      end
    end
  end

  // Check a data word for the marker byte
  function automatic has_secret(input [`RBH_LINE_BITS-1:0] data, input integer bytes,
                                input [7:0] marker);
    integer b;
    begin
      has_secret = 1'b0;
      for (b = 0; b < bytes; b = b + 1) begin
        if (data[b*8+:8] == marker) has_secret = 1'b1;
      end
    end
  endfunction

  // Core follows the port rules on a small address range
  integer lane;

  always @* begin
    if (rst_n) begin
      if (s_ld_valid) begin
        assume (s_ld_tag == {{(`RBH_CTAG_W - 1) {1'b0}}, in_tx});
        assume (!in_tx || s_ld_tx);
        assume (tx_loads_reg != 3'd7);
      end
      if (s_st_valid) begin
        assume (!in_tx || s_st_tx);
        for (lane = 0; lane < `RBH_BE_W; lane = lane + 1) begin
          if (s_st_be[lane] && s_st_data[lane*8+:8] == secret) begin
            assume (s_st_tx && in_tx && !commit_seen);
          end
        end
      end
      if (s_cmd_valid && s_cmd_op == `RBH_CMD_TCOMMIT) assume (!in_tx || tx_loads_reg == 0);
      if (s_cmd_valid && s_cmd_op == `RBH_CMD_TACK) assume (abort_seen_reg);
      if (s_dat_valid && !commit_seen) begin
        assume (!has_secret({{`RBH_BEAT_W{1'b0}}, s_dat_data}, BEAT_BYTES, secret));
      end
    end
  end

  // Narrow the stimulus for the snoop and eviction searches
  // Only the cover_snoop and cover_eviction tasks keep these assumptions. Each
  // one removes legal traces and adds none, so a trace found under them is a
  // trace of every task.
  wire [LINE_IDX_W-1:0] st_line = st_addr[ADDR_LOW_W-1:`RBH_LINE_OFF_W];
  wire st_plain = !s_st_tx && !s_st_uc;

  always @* begin
    if (rst_n) begin
      focus_no_load : assume (!s_ld_valid);
      focus_no_cmd : assume (!s_cmd_valid && !irq);
      focus_req_crd : assume (m_req_crd == (u_home.req_crd_cnt < 14));
      focus_rsp_crd : assume (m_rsp_crd == (u_home.rsp_crd_cnt < 14));
      focus_dat_crd : assume (m_dat_crd == (u_home.dat_crd_cnt < 14));
      focus_snoop_store : assume (!s_st_valid || (st_plain && st_line == 0));
      focus_snoop_line : assume (!s_snp_valid || snp_addr == 0);
      focus_evict_store : assume (!s_st_valid || (st_plain && st_line[0] == 1'b0));
      focus_evict_no_snoop : assume (!s_snp_valid);
    end
  end

  // Shadow the tags written to copy A
  reg [TAG_W-1:0] tag_shadow[0:LINES-1];

  always @(posedge clk) begin
    if (u_cache.tw_gnt[0]) tag_shadow[{u_cache.tw_set, u_cache.tw_way}] <= u_cache.tw_tag;
  end

  // Registered history for the properties
  reg [LINES-1:0] line_w_past;
  reg commit_past;
  reg abort_past;
  reg [3:0] snp_age[0:SNP_IDS-1];
  reg [SNP_IDS-1:0] snp_starved;
  integer id;

  always @(posedge clk) begin
    line_w_past <= line_w;
    commit_past <= rst_n && commit_point;
    abort_past  <= rst_n && abort_point;
    for (id = 0; id < SNP_IDS; id = id + 1) begin
      if (s_snp_valid && s_snp_id == id) begin
        snp_age[id] <= 4'd0;
        snp_starved[id] <= !credits_ok;
      end else begin
        if (snp_age[id] != 4'd15) snp_age[id] <= snp_age[id] + 1'b1;
        if (!credits_ok) snp_starved[id] <= 1'b1;
      end
    end
  end

  wire started_past;
  reg  started_past_reg = 1'b0;

  always @(posedge clk) started_past_reg <= rst_n;
  assign started_past = started_past_reg;

  // Strong isolation
  always @* begin
    if (rst_n && m_dat_valid && !commit_seen) begin
      isolation_dat_clean :
      assert (!has_secret({{`RBH_BEAT_W{1'b0}}, m_dat_data}, BEAT_BYTES, secret));
    end
    if (rst_n && u_cache.snp_lr_req && u_cache.snp_lr_gnt) begin
      isolation_snoop_read : assert (!line_w[{u_cache.snp_lr_set, u_cache.snp_lr_way}]);
    end
    if (rst_n && u_cache.ev_lr_req && u_cache.ev_lr_gnt) begin
      isolation_evict_read : assert (!line_w[{u_cache.ev_lr_set, u_cache.ev_lr_way}]);
    end
  end

  // Atomic commit
  always @* begin
    if (rst_n && started_past) begin
      commit_w_clears : assert ((line_w_past & ~line_w) == 0 || commit_past || abort_past);
    end
  end

  // Abort cleanliness
  always @* begin
    if (rst_n && abort_past) begin
      abort_lines_gone : assert ((line_valid & line_w_past) == 0);
    end
  end

  // Flash clears at the commit and abort points
  always @* begin
    if (rst_n && commit_past) begin
      flash_commit_w : assert (line_w == 0);
    end
    if (rst_n && abort_past) begin
      flash_abort_bits : assert (line_w == 0 && line_r == 0);
      flash_abort_smb : assert ((smb_valid & smb_tx) == 0);
      flash_abort_hold : assert ((hold_live & hold_tx) == 0);
    end
  end

  genvar entry;

  generate
    for (entry = 0; entry < WBUF; entry = entry + 1) begin : g_wbuf
      wire held = rst_n && wbuf_valid[entry] && wbuf_data_valid[entry] && !commit_seen;
      wire marked = has_secret(wbuf_data[entry*`RBH_LINE_BITS+:`RBH_LINE_BITS], LINE_BYTES, secret);

      always @* begin
        if (held) isolation_wbuf_clean : assert (!marked);
        if (held && abort_past) abort_wbuf_clean : assert (!marked);
      end
    end
  endgenerate

  // Single writer or multiple readers
  genvar slot;

  generate
    for (slot = 0; slot < LINES; slot = slot + 1) begin : g_line
      wire [LINE_IDX_W-1:0] slot_line = {tag_shadow[slot][1:0], slot[1]};

      always @* begin
        if (rst_n && line_valid[slot]) begin
          swmr_unique_granted : assert (!line_unique[slot] || dir_state[slot_line*2+:2] == DIR_E);
          swmr_dirty_unique : assert (!line_dirty[slot] || line_unique[slot]);
        end
      end
    end
  endgenerate

  always @* begin
    if (rst_n) begin
      swmr_one_way_0 : assert (!(line_valid[0] && line_valid[1] && tag_shadow[0] == tag_shadow[1]));
      swmr_one_way_1 : assert (!(line_valid[2] && line_valid[3] && tag_shadow[2] == tag_shadow[3]));
    end
  end

  // Bounded snoop response
  genvar open_id;

  generate
    for (open_id = 0; open_id < SNP_IDS; open_id = open_id + 1) begin : g_snoop
      wire resp_now = m_rsp_valid && m_rsp_op == `RBH_RSPO_SNP_RESP && m_rsp_id == open_id;
      wire beat1_now = m_dat_valid && m_dat_src == `RBH_DATO_SRC_SNP && m_dat_id == open_id &&
          m_dat_beat;
      wire checked = rst_n && credits_ok && !snp_starved[open_id] && snp_busy[open_id];

      always @* begin
        if (checked && !snp_rsp_done[open_id] && !resp_now) begin
          snoop_response_bound : assert (snp_age[open_id] < SNP_BOUND);
        end
        if (checked && !beat1_now && (snp_dat_wait[open_id] || (resp_now && m_rsp_data))) begin
          snoop_data_bound : assert (snp_age[open_id] < SNP_DATA_BOUND);
        end
      end
    end
  endgenerate

  // Events that the bounded checks must reach
  wire [LINES-1:0] snp_hit_valid;

  generate
    for (slot = 0; slot < LINES; slot = slot + 1) begin : g_snp_hit
      assign snp_hit_valid[slot] = line_valid[slot] &&
          {tag_shadow[slot][1:0], slot[1]} == snp_addr[LINE_IDX_W-1:0];
    end
  endgenerate

  wire wb_dat_now = m_dat_valid && m_dat_src == `RBH_DATO_SRC_WB;
  wire [`RBH_VK_W-1:0] wb_dat_kind = u_cache.u_wbuf.kind_reg[m_dat_id[1:0]*`RBH_VK_W+:`RBH_VK_W];

  always @* begin
    if (rst_n) begin
      reach_commit_w : cover (commit_point && line_w != 0);
      reach_abort_w : cover (abort_point && line_w != 0);
      reach_refill_e : cover (s_dat_valid && s_dat_beat && s_dat_state == `RBH_ST_E);
      reach_inval_unique :
      cover (s_snp_valid && s_snp_op == `RBH_SNP_INVALIDATE && (snp_hit_valid & line_unique) != 0);
      reach_snoop_dirty : cover (s_snp_valid && (snp_hit_valid & line_dirty) != 0);
      reach_clean_copy_data : cover (wb_dat_now && wb_dat_kind == `RBH_VK_WB_KEEP);
      reach_eviction_data : cover (wb_dat_now && wb_dat_kind == `RBH_VK_WB_RELEASE);
      reach_snoop_data : cover (m_dat_valid && m_dat_src == `RBH_DATO_SRC_SNP);
    end
  end

endmodule
