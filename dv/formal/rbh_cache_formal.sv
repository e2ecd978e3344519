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
    input wire [   `RBH_BEAT_W-1:0] s_dat_data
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
  localparam [7:0] MARKER = 8'h5a;
  localparam [1:0] DIR_S = 2'd1;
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
  wire [ (1<<LINE_IDX_W)-1:0] line_busy;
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
      .line_busy    (line_busy),
      .credits_ok   (credits_ok)
  );

  // Hold reset in the first cycle only
  reg started_reg = 1'b0;
  reg started_past_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    started_past_reg <= rst_n;
  end

  always @* assume (rst_n == started_reg);

  wire started_past = started_past_reg;
  wire first_cycle = rst_n && !started_past;

  // References into the body
  // Every name inside rbh_cache that the harness uses is listed here and in
  // the RAM block below. The store pipe and write-back buffer names are the
  // ones most likely to move.
  wire commit_point = u_cache.commit_point[0];
  wire abort_point = u_cache.abort_point[0];
  wire [LINES-1:0] line_valid = u_cache.u_arrays.u_tag.valid_reg;
  wire [LINES-1:0] line_unique = u_cache.u_arrays.u_tag.unique_reg;
  wire [LINES-1:0] line_dirty = u_cache.u_arrays.u_tag.dirty_reg;
  wire [LINES-1:0] line_r = u_cache.u_arrays.u_tag.rbits_reg;
  wire [LINES-1:0] line_w = u_cache.u_arrays.u_tag.wbits_reg;
  wire tag_write_pending = u_cache.tw_req != 3'b000;
  wire snoop_read = u_cache.snp_lr_req && u_cache.snp_lr_gnt;
  wire [LINE_IDX_W-2:0] snoop_read_slot = {u_cache.snp_lr_set, u_cache.snp_lr_way};
  wire evict_read = u_cache.ev_lr_req && u_cache.ev_lr_gnt;
  wire [LINE_IDX_W-2:0] evict_read_slot = {u_cache.ev_lr_set, u_cache.ev_lr_way};
  wire [3:0] smb_valid = u_cache.u_smb.valid_reg;
  wire [3:0] smb_tx = u_cache.u_smb.tx_reg;
  wire [3:0] hold_live = u_cache.u_stpipe.u_hold.live_reg & ~u_cache.u_stpipe.u_hold.dead_reg;
  wire [3:0] hold_tx = u_cache.u_stpipe.u_hold.tx_reg;
  wire [3:0] ccq_valid = u_cache.u_stpipe.u_ccq.valid_reg;
  wire [7:0] ccq_slot_match = u_cache.u_stpipe.u_ccq.slot_match;
  wire [3:0] ccq_first = 4'b0001 << u_cache.u_stpipe.u_ccq.rd_ptr_reg;
  wire [1:0] snoop_copy_wait = u_cache.u_snoop.copy_wait_reg;
  wire [1:0] snoop_behind;
  assign snoop_behind[0] = snoop_copy_wait[0] && (ccq_slot_match[3:0] & ~ccq_first) != 0;
  assign snoop_behind[1] = snoop_copy_wait[1] && (ccq_slot_match[7:4] & ~ccq_first) != 0;
  wire snoop_queued_copy = snoop_behind != 0 && (ccq_valid & ccq_first) != 0;
  wire [WBUF-1:0] wbuf_valid = u_cache.u_wbuf.valid_reg;
  wire [WBUF-1:0] wbuf_data_valid = u_cache.u_wbuf.data_valid_reg;
  wire [WBUF*`RBH_LINE_BITS-1:0] wbuf_data = u_cache.u_wbuf.data_reg;
  wire [WBUF*`RBH_VK_W-1:0] wbuf_kind = u_cache.u_wbuf.kind_reg;
  wire clean_copy_push = u_cache.cc_alloc_valid;
  wire [`RBH_LINE_W-1:0] clean_copy_line = u_cache.cc_alloc_line;
  wire victim_push = u_cache.wbe_valid && u_cache.wbe_ready;
  wire [`RBH_LINE_W-1:0] victim_line = u_cache.wbe_line;
  wire beat_take = u_cache.u_coh.dat_fire;
  wire beat_snoop = u_cache.u_coh.dat_pick_snoop;
  wire [`RBH_BEAT_W-1:0] snoop_beat = u_cache.sdat_data;
  wire [`RBH_BEAT_W-1:0] wb_beat = u_cache.wdat_data;

  // Tags of copies A, B and C and data of every line, from the RAM models
  wire [TAG_W-1:0] tag_a[0:LINES-1];
  wire [TAG_W-1:0] tag_b[0:LINES-1];
  wire [TAG_W-1:0] tag_c[0:LINES-1];
  wire [`RBH_LINE_BITS-1:0] line_data[0:LINES-1];

  genvar set;
  genvar way;
  genvar bank;

  generate
    for (set = 0; set < SETS; set = set + 1) begin : g_set
      for (way = 0; way < WAYS; way = way + 1) begin : g_way
        assign tag_a[set*WAYS+way] = u_cache.u_arrays.u_tag.g_copy[0].g_way[way].u_tag_ram.g_model.mem[set];
        assign tag_b[set*WAYS+way] = u_cache.u_arrays.u_tag.g_copy[1].g_way[way].u_tag_ram.g_model.mem[set];
        assign tag_c[set*WAYS+way] = u_cache.u_arrays.u_tag.g_copy[2].g_way[way].u_tag_ram.g_model.mem[set];
        for (bank = 0; bank < `RBH_BANKS; bank = bank + 1) begin : g_bank
          assign line_data[set*WAYS+way][bank*`RBH_DATA_W+:`RBH_DATA_W] =
              u_cache.u_arrays.g_bank[bank].u_bank.g_way[way].u_data_ram.g_model.mem[set];
        end
      end
    end
  endgenerate

  // Track the core's view of its transaction
  wire cmd_take = s_cmd_valid && s_cmd_ready;
  wire tbegin_take = cmd_take && (s_cmd_op == `RBH_CMD_TBEGIN);
  wire tack_take = cmd_take && (s_cmd_op == `RBH_CMD_TACK);
  reg in_tx_reg;
  reg abort_seen_reg;
  reg commit_seen_reg;
  reg marker_stored_reg;
  reg [2:0] tx_loads_reg;
  wire in_tx = in_tx_reg && !m_evt_commit;
  wire commit_seen = commit_seen_reg || commit_point;
  wire tx_load_take = s_ld_valid && s_ld_ready && s_ld_tag[0];
  wire tx_load_done = m_ldr_valid && m_ldr_tag[0];
  wire marker_live = marker_stored_reg && !commit_seen;

  // Check a data word for the marker byte
  function automatic has_marker(input [`RBH_LINE_BITS-1:0] data, input integer bytes);
    integer b;
    begin
      has_marker = 1'b0;
      for (b = 0; b < bytes; b = b + 1) begin
        if (data[b*8+:8] == MARKER) has_marker = 1'b1;
      end
    end
  endfunction

  reg marker_store;
  integer lane;

  always @* begin
    marker_store = 1'b0;
    for (lane = 0; lane < `RBH_BE_W; lane = lane + 1) begin
      if (s_st_be[lane] && s_st_data[lane*8+:8] == MARKER) marker_store = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_tx_reg         <= 1'b0;
      abort_seen_reg    <= 1'b0;
      commit_seen_reg   <= 1'b0;
      marker_stored_reg <= 1'b0;
      tx_loads_reg      <= 3'd0;
    end else begin
      if (m_evt_commit || tack_take) in_tx_reg <= 1'b0;
      if (tbegin_take && !in_tx) in_tx_reg <= 1'b1;
      if (m_evt_abort) abort_seen_reg <= 1'b1;
      else if (tack_take) abort_seen_reg <= 1'b0;
      if (commit_point) commit_seen_reg <= 1'b1;
      if (s_st_valid && s_st_ready && marker_store) marker_stored_reg <= 1'b1;
      if (m_evt_abort) tx_loads_reg <= 3'd0;
      else if (tx_load_take && !tx_load_done) tx_loads_reg <= tx_loads_reg + 1'b1;
      else if (!tx_load_take && tx_load_done && tx_loads_reg != 0) begin
        tx_loads_reg <= tx_loads_reg - 1'b1;
      end
    end
  end

  // Core follows the port rules on a small address range
  always @* begin
    if (rst_n) begin
      if (s_ld_valid) begin
        assume (s_ld_tag == {{(`RBH_CTAG_W - 1) {1'b0}}, in_tx});
        assume (!in_tx || s_ld_tx);
        assume (tx_loads_reg != 3'd7);
      end
      if (s_st_valid) begin
        assume (!in_tx || s_st_tx);
        if (marker_store) assume (s_st_tx && in_tx && !commit_seen);
      end
      if (s_cmd_valid && s_cmd_op == `RBH_CMD_TCOMMIT) assume (!in_tx || tx_loads_reg == 0);
      if (s_cmd_valid && s_cmd_op == `RBH_CMD_TACK) assume (abort_seen_reg);
      if (s_dat_valid && !commit_seen) begin
        assume (!has_marker({{`RBH_BEAT_W{1'b0}}, s_dat_data}, BEAT_BYTES));
      end
    end
  end

  // Find the lines that an incoming snoop hits
  wire [LINE_IDX_W-1:0] slot_line[0:LINES-1];
  wire [LINES-1:0] snp_hit_valid;
  genvar slot;

  generate
    for (slot = 0; slot < LINES; slot = slot + 1) begin : g_snp_hit
      assign slot_line[slot] = {tag_a[slot][1:0], slot[1]};
      assign snp_hit_valid[slot] = line_valid[slot] &&
          slot_line[slot] == snp_addr[LINE_IDX_W-1:0];
    end
  endgenerate

  wire inval_unique_now = s_snp_valid && s_snp_op == `RBH_SNP_INVALIDATE &&
      (snp_hit_valid & line_unique) != 0;

  // Registered history for the properties
  reg [LINES-1:0] line_w_past;
  reg [LINES-1:0] line_valid_past;
  reg commit_past;
  reg abort_past;
  reg [3:0] snp_age[0:SNP_IDS-1];
  reg [SNP_IDS-1:0] snp_starved;
  reg [SNP_IDS-1:0] snp_inval_unique;
  integer id;

  always @(posedge clk) begin
    line_w_past <= line_w;
    line_valid_past <= line_valid;
    commit_past <= rst_n && commit_point;
    abort_past  <= rst_n && abort_point;
    for (id = 0; id < SNP_IDS; id = id + 1) begin
      if (s_snp_valid && s_snp_id == id) begin
        snp_age[id] <= 4'd0;
        snp_starved[id] <= !credits_ok;
        snp_inval_unique[id] <= inval_unique_now;
      end else begin
        if (snp_age[id] != 4'd15) snp_age[id] <= snp_age[id] + 1'b1;
        if (!credits_ok) snp_starved[id] <= 1'b1;
      end
    end
  end

  // Legal line state
  // The line state, tags, data, PLRU and directory record are free in the
  // first cycle after reset, while every other register is reset. Each
  // warm_ assumption below holds them to a rule that the assertion of the
  // same rule checks in every later cycle. The data rule has no assertion,
  // to keep the data task within its time limit.
  wire [LINES-1:0] slot_legal;
  wire [LINES-1:0] slot_granted;
  wire [LINES-1:0] slot_listed;
  wire [LINES-1:0] slot_tags_agree;
  wire [LINES-1:0] slot_clean;

  generate
    for (slot = 0; slot < LINES; slot = slot + 1) begin : g_line
      wire [1:0] dir = dir_state[slot_line[slot]*2+:2];

      assign slot_legal[slot] = line_valid[slot] ?
          (!line_dirty[slot] || line_unique[slot]) : !(line_unique[slot] || line_dirty[slot]);
      assign slot_granted[slot] = !line_valid[slot] || !line_unique[slot] || dir == DIR_E;
      assign slot_listed[slot] = !line_valid[slot] || line_unique[slot] ||
          line_busy[slot_line[slot]] || dir == DIR_S;
      assign slot_tags_agree[slot] = !line_valid[slot] || tag_write_pending ||
          (tag_b[slot] == tag_a[slot] && tag_c[slot] == tag_a[slot] &&
           tag_a[slot][TAG_W-1:2] == 0);
      assign slot_clean[slot] = !line_valid[slot] || line_w[slot] || commit_seen ||
          !has_marker(line_data[slot], LINE_BYTES);

      always @* begin
        if (first_cycle) begin
          warm_legal : assume (slot_legal[slot]);
          warm_granted : assume (slot_granted[slot]);
          warm_listed : assume (slot_listed[slot]);
          warm_tags : assume (slot_tags_agree[slot]);
          warm_data_clean : assume (slot_clean[slot]);
        end
        if (rst_n) begin
          swmr_legal : assert (slot_legal[slot]);
          swmr_unique_granted : assert (slot_granted[slot]);
          swmr_shared_listed : assert (slot_listed[slot]);
          swmr_tags_agree : assert (slot_tags_agree[slot]);
        end
      end
    end
  endgenerate

  wire [SETS-1:0] set_distinct;

  generate
    for (set = 0; set < SETS; set = set + 1) begin : g_distinct
      assign set_distinct[set] = !(line_valid[set*WAYS] && line_valid[set*WAYS+1] &&
                                   tag_a[set*WAYS] == tag_a[set*WAYS+1]);

      always @* begin
        if (first_cycle) warm_one_way : assume (set_distinct[set]);
        if (rst_n) swmr_one_way : assert (set_distinct[set]);
      end
    end
  endgenerate

  // Copy each source's beat as the port engine takes it
  // The data checks then see one source each, because a check on DAT-out
  // alone carries both data paths and took over an hour to depth 12.
  reg [`RBH_BEAT_W-1:0] snoop_beat_reg;
  reg [`RBH_BEAT_W-1:0] wb_beat_reg;

  always @(posedge clk) begin
    if (beat_take && beat_snoop) snoop_beat_reg <= snoop_beat;
    if (beat_take && !beat_snoop) wb_beat_reg <= wb_beat;
  end

  // Strong isolation
  always @* begin
    if (rst_n && m_dat_valid && !commit_seen && m_dat_src == `RBH_DATO_SRC_SNP) begin
      isolation_dat_snoop_clean :
      assert (!has_marker({{`RBH_BEAT_W{1'b0}}, snoop_beat_reg}, BEAT_BYTES));
    end
    if (rst_n && m_dat_valid && !commit_seen && m_dat_src == `RBH_DATO_SRC_WB) begin
      isolation_dat_wb_clean :
      assert (!has_marker({{`RBH_BEAT_W{1'b0}}, wb_beat_reg}, BEAT_BYTES));
    end
    if (rst_n && m_dat_valid) begin
      isolation_dat_path :
      assert (m_dat_data == (m_dat_src == `RBH_DATO_SRC_SNP ? snoop_beat_reg : wb_beat_reg));
    end
    if (rst_n && snoop_read) isolation_snoop_read : assert (!line_w[snoop_read_slot]);
    if (rst_n && evict_read) isolation_evict_read : assert (!line_w[evict_read_slot]);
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
      // Skip an Evict entry, which is marked as holding data but never fills
      // or sends its data register.
      wire [`RBH_VK_W-1:0] kind = wbuf_kind[entry*`RBH_VK_W+:`RBH_VK_W];
      wire held = rst_n && wbuf_valid[entry] && wbuf_data_valid[entry] &&
          kind != `RBH_VK_EVICT && !commit_seen;
      wire marked = has_marker(wbuf_data[entry*`RBH_LINE_BITS+:`RBH_LINE_BITS], LINE_BYTES);

      always @* begin
        if (held) isolation_wbuf_clean : assert (!marked);
        if (held && abort_past) abort_wbuf_clean : assert (!marked);
      end
    end
  endgenerate

  // Bounded snoop response
  // A snoop accepted in cycle c has age 0 in cycle c+1, so a response still
  // missing at age SNP_BOUND is one cycle late.
  genvar open_id;

  generate
    for (open_id = 0; open_id < SNP_IDS; open_id = open_id + 1) begin : g_snoop
      wire resp_now = m_rsp_valid && m_rsp_op == `RBH_RSPO_SNP_RESP && m_rsp_id == open_id;
      wire checked = rst_n && credits_ok && !snp_starved[open_id] && snp_busy[open_id];

      always @* begin
        if (checked && !snp_rsp_done[open_id]) begin
          snoop_response_bound : assert (snp_age[open_id] < SNP_BOUND);
        end
        if (checked && (snp_dat_wait[open_id] || (resp_now && m_rsp_data))) begin
          snoop_data_bound : assert (snp_age[open_id] < SNP_DATA_BOUND);
        end
      end
    end
  endgenerate

  // Clean copy beside an eviction of its line
  // An eviction leaves the allocation pipe only when no store in S2 names its
  // line, and every store in S2 takes part in that check except a woken one.
  // The checks below hold a woken store to the line of its own entry, which
  // stays in its wake-up phase until every woken request has returned.
  localparam SLOTS = `RBH_SLOTS_DEF;
  localparam [2:0] PH_IDLE = 3'd0;
  localparam [2:0] PH_ALLOC = 3'd1;
  localparam [2:0] PH_WAKE = 3'd4;
  localparam [2:0] PH_ACK = 3'd5;
  localparam WOKEN_STORES = 4;
  localparam WOKEN_STAGES = 9;

  wire [2:0] entry_phase[0:MSHRS-1];
  wire [MSHRS-1:0] entry_held;
  wire [`RBH_LINE_W-1:0] entry_line[0:MSHRS-1];
  wire [SLOTS-1:0] entry_fly[0:MSHRS-1];
  wire [SLOTS-1:0] entry_live[0:MSHRS-1];
  wire [SLOTS-1:0] entry_store[0:MSHRS-1];
  wire [SLOTS*SLOTS-1:0] entry_older[0:MSHRS-1];

  assign entry_phase[0] = u_cache.u_mshr.g_entry[0].u_entry.phase_reg;
  assign entry_phase[1] = u_cache.u_mshr.g_entry[1].u_entry.phase_reg;
  assign entry_held[0] = u_cache.u_mshr.g_entry[0].u_entry.held_reg;
  assign entry_held[1] = u_cache.u_mshr.g_entry[1].u_entry.held_reg;
  assign entry_line[0] = u_cache.u_mshr.g_entry[0].u_entry.line_reg;
  assign entry_line[1] = u_cache.u_mshr.g_entry[1].u_entry.line_reg;
  assign entry_fly[0] = u_cache.u_mshr.g_entry[0].u_entry.fly_reg;
  assign entry_fly[1] = u_cache.u_mshr.g_entry[1].u_entry.fly_reg;
  assign entry_live[0] = u_cache.u_mshr.g_entry[0].u_entry.live_reg;
  assign entry_live[1] = u_cache.u_mshr.g_entry[1].u_entry.live_reg;
  assign entry_store[0] = u_cache.u_mshr.g_entry[0].u_entry.slot_store;
  assign entry_store[1] = u_cache.u_mshr.g_entry[1].u_entry.slot_store;
  assign entry_older[0] = u_cache.u_mshr.g_entry[0].u_entry.older_reg;
  assign entry_older[1] = u_cache.u_mshr.g_entry[1].u_entry.older_reg;

  // Woken requests, stores in stages 0 to 3 and loads in stages 4 to 8
  // The stages are the store wake-up register, S1, S2 and S3, then the load
  // wake-up register, the L0 skid register, L1, L2 and L3.
  wire [WOKEN_STAGES-1:0] woken_valid;
  wire [0:0] woken_id[0:WOKEN_STAGES-1];
  wire [2:0] woken_slot[0:WOKEN_STAGES-1];
  wire [`RBH_LINE_W-1:0] woken_line[0:WOKEN_STORES-1];

  assign woken_valid[0] = u_cache.u_mshr.u_wake.st_valid_reg;
  assign woken_id[0] = u_cache.u_mshr.u_wake.st_id_reg;
  assign woken_slot[0] = u_cache.u_mshr.u_wake.st_slot_reg;
  assign woken_line[0] = u_cache.u_mshr.u_wake.st_line_reg;
  assign woken_valid[1] = u_cache.u_stpipe.s1_valid_reg && u_cache.u_stpipe.s1_wake_reg;
  assign woken_id[1] = u_cache.u_stpipe.s1_wk_id_reg;
  assign woken_slot[1] = u_cache.u_stpipe.s1_wk_slot_reg;
  assign woken_line[1] = u_cache.u_stpipe.s1_dwa_reg[`RBH_DWA_W-1:`RBH_DW_IDX_W];
  assign woken_valid[2] = u_cache.u_stpipe.s2_valid_reg && u_cache.u_stpipe.s2_wake_reg;
  assign woken_id[2] = u_cache.u_stpipe.s2_wk_id_reg;
  assign woken_slot[2] = u_cache.u_stpipe.s2_wk_slot_reg;
  assign woken_line[2] = u_cache.u_stpipe.s2_dwa_reg[`RBH_DWA_W-1:`RBH_DW_IDX_W];
  assign woken_valid[3] = u_cache.u_stpipe.s3_wake_reg;
  assign woken_id[3] = u_cache.u_stpipe.s3_wk_id_reg;
  assign woken_slot[3] = u_cache.u_stpipe.s3_wk_slot_reg;
  assign woken_line[3] = u_cache.u_stpipe.s3_line_reg;
  assign woken_valid[4] = u_cache.u_mshr.u_wake.ld_valid_reg;
  assign woken_id[4] = u_cache.u_mshr.u_wake.ld_id_reg;
  assign woken_slot[4] = u_cache.u_mshr.u_wake.ld_slot_reg;
  assign woken_valid[5] = u_cache.u_ldpipe.skid_valid_reg;
  assign woken_id[5] = u_cache.u_ldpipe.skid_id_reg;
  assign woken_slot[5] = u_cache.u_ldpipe.skid_slot_reg;
  assign woken_valid[6] = u_cache.u_ldpipe.l1_valid_reg && u_cache.u_ldpipe.l1_woken_reg;
  assign woken_id[6] = u_cache.u_ldpipe.l1_mshr_id_reg;
  assign woken_slot[6] = u_cache.u_ldpipe.l1_slot_reg;
  assign woken_valid[7] = u_cache.u_ldpipe.l2_valid_reg && u_cache.u_ldpipe.l2_woken_reg;
  assign woken_id[7] = u_cache.u_ldpipe.l2_mshr_id_reg;
  assign woken_slot[7] = u_cache.u_ldpipe.l2_slot_reg;
  assign woken_valid[8] = u_cache.u_ldpipe.l3_woken_reg;
  assign woken_id[8] = u_cache.u_ldpipe.l3_mshr_id_reg;
  assign woken_slot[8] = u_cache.u_ldpipe.l3_slot_reg;

  // Store in S2 that the eviction check sees
  wire store_s2_seen = u_cache.stblk_valid;
  wire store_s2_woken = u_cache.u_stpipe.s2_wake_reg;
  wire [`RBH_LINE_W-1:0] store_s2_line = u_cache.stm_line;

  genvar stage;
  genvar other;

  generate
    for (entry = 0; entry < MSHRS; entry = entry + 1) begin : g_order_entry
      always @* begin
        if (rst_n) begin
          order_phase_known : assert (entry_phase[entry] <= PH_ACK);
          order_alloc_free : assert (entry_phase[entry] != PH_ALLOC || !entry_held[entry]);
          order_held_phase :
          assert (entry_phase[entry] == PH_IDLE || entry_phase[entry] == PH_ALLOC ||
                  entry_held[entry]);
        end
      end

      // Order every two live slots one way only
      for (stage = 0; stage < SLOTS; stage = stage + 1) begin : g_slot
        always @* begin
          if (rst_n && entry_live[entry][stage]) begin
            order_age_self : assert (!entry_older[entry][stage*SLOTS+stage]);
          end
        end
        for (other = stage + 1; other < SLOTS; other = other + 1) begin : g_pair
          always @* begin
            if (rst_n && entry_live[entry][stage] && entry_live[entry][other]) begin
              order_age_pair :
              assert (entry_older[entry][stage*SLOTS+other] != entry_older[entry][other*SLOTS+stage]);
            end
          end
        end
      end
    end

    for (stage = 0; stage < WOKEN_STAGES; stage = stage + 1) begin : g_order_woken
      always @* begin
        if (rst_n && woken_valid[stage]) begin
          order_woken_slot : assert (woken_slot[stage] < SLOTS);
          order_woken_wake : assert (entry_phase[woken_id[stage]] == PH_WAKE);
          order_woken_fly : assert (entry_fly[woken_id[stage]][woken_slot[stage]]);
          order_woken_live : assert (entry_live[woken_id[stage]][woken_slot[stage]]);
          order_woken_kind :
          assert (entry_store[woken_id[stage]][woken_slot[stage]] == (stage < WOKEN_STORES));
        end
      end
      if (stage < WOKEN_STORES) begin : g_store
        always @* begin
          if (rst_n && woken_valid[stage]) begin
            order_woken_line : assert (entry_line[woken_id[stage]] == woken_line[stage]);
          end
        end
      end
      for (other = stage + 1; other < WOKEN_STAGES; other = other + 1) begin : g_other
        always @* begin
          if (rst_n && woken_valid[stage] && woken_valid[other]) begin
            order_woken_distinct :
            assert (woken_id[stage] != woken_id[other] || woken_slot[stage] != woken_slot[other]);
          end
        end
      end
    end
  endgenerate

  // Push a clean copy only from a store in S2 that the eviction check sees,
  // or from a woken store
  always @* begin
    if (rst_n) begin
      order_clean_copy_seen : assert (!clean_copy_push || store_s2_seen || store_s2_woken);
      order_victim_unseen : assert (!(victim_push && store_s2_seen && store_s2_line == victim_line));
    end
  end

  // Events that the bounded checks must reach
  wire snp_resp_now = m_rsp_valid && m_rsp_op == `RBH_RSPO_SNP_RESP;
  wire snp_resp_inval_unique = snp_resp_now && snp_inval_unique[m_rsp_id[1:0]];

  wire wb_dat_now = m_dat_valid && m_dat_src == `RBH_DATO_SRC_WB;
  wire [`RBH_VK_W-1:0] wb_dat_kind = wbuf_kind[m_dat_id[1:0]*`RBH_VK_W+:`RBH_VK_W];

  always @* begin
    if (rst_n) begin
      reach_commit_w : cover (commit_point && line_w != 0);
      reach_abort_w : cover (abort_point && line_w != 0);
      reach_abort_hold : cover (abort_point && (hold_live & hold_tx) != 0);
      reach_refill_e : cover (started_past && (line_valid & line_unique & ~line_valid_past) != 0);
      reach_inval_unique : cover (inval_unique_now);
      reach_inval_unique_resp : cover (snp_resp_inval_unique);
      reach_snoop_read : cover (snoop_read);
      reach_evict_read : cover (evict_read);
      reach_snoop_dirty : cover (s_snp_valid && (snp_hit_valid & line_dirty) != 0);
      reach_clean_copy_data :
      cover (marker_live && wb_dat_now && wb_dat_kind == `RBH_VK_WB_KEEP);
      reach_eviction_data :
      cover (marker_live && wb_dat_now && wb_dat_kind == `RBH_VK_WB_RELEASE);
      reach_snoop_data : cover (marker_live && m_dat_valid && m_dat_src == `RBH_DATO_SRC_SNP);
      reach_woken_store : cover (woken_valid[2]);
      reach_snoop_queued_copy : cover (snoop_queued_copy);
      reach_clean_copy_victim :
      cover (clean_copy_push && victim_push && clean_copy_line == victim_line);
    end
  end

endmodule
