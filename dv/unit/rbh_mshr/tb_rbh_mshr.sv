// MSHR and write-back buffer unit testbench
`include "rbh_defs.vh"

module tb_rbh_mshr;

    localparam NUM_HARTS = 1;
    localparam SETS = `RBH_SETS_DEF;
    localparam WAYS = `RBH_WAYS_DEF;
    localparam MSHRS = `RBH_MSHRS_DEF;
    localparam WBUF = `RBH_WBUF_DEF;
    localparam RFB_BEATS = `RBH_RFB_BEATS_DEF;
    localparam SET_W = $clog2(SETS);
    localparam WAY_W = $clog2(WAYS);
    localparam TAG_W = `RBH_LINE_W - SET_W;
    localparam MSHR_W = $clog2(MSHRS);
    localparam WBUF_W = $clog2(WBUF);
    localparam LINE_W = `RBH_LINE_W;
    localparam ACC_W = `RBH_ACC_W;

    // Request states in the testbench
    localparam int Q_WAIT = 0;
    localparam int Q_PARKED = 1;
    localparam int Q_FLIGHT = 2;
    localparam int Q_DONE = 3;
    localparam int Q_DROPPED = 4;

    logic clk = 1'b0;
    logic rst_n = 1'b0;
    always #5 clk = ~clk;

    // DUT ports
    logic ldm_valid, ldm_miss, ldm_match, ldm_park;
    logic [LINE_W-1:0] ldm_line;
    logic [ACC_W-1:0] ldm_acc;
    logic stm_valid, stm_miss, stm_shared, stm_match, stm_park;
    logic [WAY_W-1:0] stm_way;
    logic [LINE_W-1:0] stm_line;
    logic [ACC_W-1:0] stm_acc;
    logic ld_l1_valid, ld_l1_fresh, ld_l1_woken, st_s2_valid, snp_p1_valid;
    logic [LINE_W-1:0] snp_p1_line;
    logic [SET_W-1:0] vic_set;
    logic [WAYS-1:0] vic_excl, cc_lock_mask;
    logic vt_req, vt_gnt;
    logic [SET_W-1:0] vt_set;
    logic [WAYS*TAG_W-1:0] vic_tags;
    logic vic_found, vic_capacity;
    logic [WAY_W-1:0] vic_way;
    logic [`RBH_VK_W-1:0] vic_kind;
    logic [NUM_HARTS-1:0] vic_sig_insert, vic_capacity_harts;
    logic alloc_upd_valid;
    logic [SET_W-1:0] alloc_upd_set;
    logic [WAY_W-1:0] alloc_upd_way;
    logic ev_drain_valid, ev_drain_busy, ev_lr_req, ev_lr_gnt;
    logic [SET_W-1:0] ev_drain_set, ev_lr_set, tw_set, rf_set, fill_upd_set, upg_upd_set;
    logic [WAY_W-1:0] ev_drain_way, ev_lr_way, tw_way, rf_way, fill_upd_way, upg_upd_way;
    logic [2:0] tw_req, tw_gnt;
    logic [TAG_W-1:0] tw_tag;
    logic rf_req, rf_beat, rf_gnt;
    logic [`RBH_BEAT_W-1:0] rf_wdata;
    logic fill_upd_valid, fill_upd_unique, upg_upd_valid;
    logic [NUM_HARTS-1:0] fill_upd_rset;
    logic wbe_valid, wbe_ready, wbe_cap_valid, wbq_hit;
    logic [`RBH_VK_W-1:0] wbe_kind;
    logic [LINE_W-1:0] wbe_line, wbq_line;
    logic [WBUF_W-1:0] wbe_id, wbe_cap_id;
    logic [NUM_HARTS-1:0] sig_ins_valid, sfq_hit, tx_active, commit_point, abort_point, mshr_tx_busy, cap_det;
    logic [LINE_W-1:0] sig_ins_line, sfq_line, cap_line;
    logic sfq_valid;
    logic mreq_valid, mreq_ready, mack_valid, mack_ready, grant_valid;
    logic [`RBH_REQ_OP_W-1:0] mreq_op;
    logic [LINE_W-1:0] mreq_line;
    logic [MSHR_W-1:0] mreq_id, mack_id, grant_id, rfd_id;
    logic rfd_valid, rfd_beat, rfd_release;
    logic [`RBH_ST_W-1:0] rfd_state;
    logic [`RBH_BEAT_W-1:0] rfd_data;
    logic [MSHRS-1:0] exp_grant, exp_data;
    logic [MSHRS-1:0] stm_match_oh, st_room;
    logic st_free;
    logic [LINE_W-1:0] snq_line;
    logic snq_hit, snq_upg_pending, snq_data_recv, snl_valid;
    logic [MSHR_W-1:0] snq_id, snl_id;
    logic wkl_valid, wklf_valid, wklf_ok, wks_valid, wks_ready, wksf_valid, wksf_ok;
    logic [LINE_W-1:0] wkl_line, wks_line;
    logic [ACC_W-1:0] wkl_acc, wks_acc;
    logic [MSHR_W-1:0] wkl_id, wklf_id, wks_id, wksf_id;
    logic [2:0] wkl_slot, wklf_slot, wks_slot, wksf_slot;
    logic [`RBH_WKF_WHY_W-1:0] wklf_why, wksf_why;

    // Write-back buffer ports
    logic wb_rsv_ok, wreq_valid, wreq_ready, wdat_valid, wdat_ready, wack_valid, wack_evict;
    logic [WBUF_W-1:0] cc_alloc_id, wreq_id, wdat_id, wack_id, wsq_id;
    logic [`RBH_LINE_BITS-1:0] line_rdata, wsr_data;
    logic [`RBH_REQ_OP_W-1:0] wreq_op;
    logic [LINE_W-1:0] wreq_line;
    logic wdat_beat, wsq_hit, wsq_has_data, wsq_clean_copy, wsr_ready;
    logic [`RBH_BEAT_W-1:0] wdat_data;
    logic [WBUF-1:0] exp_ack, exp_evict_ack;

    // Write-back line checked against the open reads
    logic wbh_valid, wbh_hit;
    logic [LINE_W-1:0] wbh_line;
    assign wbh_valid = wreq_valid;
    assign wbh_line  = wreq_line;

    rbh_mshr #(
        .NUM_HARTS(NUM_HARTS)
    ) dut (
        .*
    );

    rbh_wbuf #(
        .WBUF(WBUF)
    ) wbuf (
        .clk           (clk),
        .rst_n         (rst_n),
        .wb_rsv_req    (1'b0),
        .wb_rsv_ok     (wb_rsv_ok),
        .wb_rsv_rel    (1'b0),
        .cc_alloc_valid(1'b0),
        .cc_alloc_line ('0),
        .cc_alloc_hart ('0),
        .commit_point  ('0),
        .abort_point   ('0),
        .cc_alloc_id   (cc_alloc_id),
        .cc_cap_valid  (1'b0),
        .cc_cap_id     ('0),
        .wbe_valid     (wbe_valid),
        .wbe_kind      (wbe_kind),
        .wbe_line      (wbe_line),
        .wbe_ready     (wbe_ready),
        .wbe_id        (wbe_id),
        .wbe_cap_valid (wbe_cap_valid),
        .wbe_cap_id    (wbe_cap_id),
        .line_rdata    (line_rdata),
        .wbq_line      (wbq_line),
        .wbq_hit       (wbq_hit),
        .wsq_line      (snq_line),
        .wsq_hit       (wsq_hit),
        .wsq_id        (wsq_id),
        .wsq_has_data  (wsq_has_data),
        .wsq_clean_copy(wsq_clean_copy),
        .wsr_id        (wsq_id),
        .wsr_ready     (wsr_ready),
        .wsr_data      (wsr_data),
        .wreq_valid    (wreq_valid),
        .wreq_ready    (wreq_ready),
        .wreq_op       (wreq_op),
        .wreq_line     (wreq_line),
        .wreq_id       (wreq_id),
        .wdat_valid    (wdat_valid),
        .wdat_ready    (wdat_ready),
        .wdat_id       (wdat_id),
        .wdat_beat     (wdat_beat),
        .wdat_data     (wdat_data),
        .wack_valid    (wack_valid),
        .wack_id       (wack_id),
        .wack_evict    (wack_evict),
        .exp_ack       (exp_ack),
        .exp_evict_ack (exp_evict_ack)
    );

    // ------------------------------------------------------------------
    // Reference state of the arrays
    logic m_valid[SETS][WAYS];
    logic m_unique[SETS][WAYS];
    logic m_dirty[SETS][WAYS];
    logic m_rbit[SETS][WAYS];
    logic m_wbit[SETS][WAYS];
    logic [TAG_W-1:0] m_tag[3][SETS][WAYS];
    logic [`RBH_LINE_BITS-1:0] m_data[SETS][WAYS];

    // Per-test knobs
    int p_vt = 80, p_tw = 70, p_lr = 70, p_rf = 70, p_drain = 20, p_hit = 5;
    int p_mreq = 70, p_mack = 70, p_wks = 80, p_fail = 10, p_wreq = 70, p_wdat = 70;
    int p_notfound = 0;
    int p_present = 60;
    bit aim_drain = 0;
    bit starve = 0;
    bit record_order = 0;
    int sent_order[$];
    bit grant_shared = 0;
    bit hold_wb_ack = 0;
    bit capacity_set_full = 0;
    int capacity_set = -1;
    int take_line = 0;
    int take_kind = 0;
    int rerequests = 0;
    bit hold_home = 0;
    int lose_at = -1;
    int p_lose = 0;
    int p_abort = 0;
    int aborts_seen = 0;
    int copies_lost = 0;
    bit [LINE_W-1:0] snoop_line = '0;
    bit copy_lost[bit [LINE_W-1:0]];
    bit abort_taken[bit [LINE_W-1:0]];

    // Pipe stage occupants, this cycle and the previous one
    bit ld_plan = 0, l2_plan = 0, l2_busy = 0, p2_busy = 0;
    bit [LINE_W-1:0] p2_line;
    bit prev_l2 = 0, prev_s2 = 0, prev_p2 = 0;
    bit [LINE_W-1:0] prev_l2_line, prev_s2_line, prev_p2_line;

    bit verbose = 0;
    int passed = 0, failed = 0;
    int cycle = 0;

    task automatic check(input bit cond, input string what);
        if (cond) passed++;
        else begin
            failed++;
            $display("  FAIL @%0d: %s", cycle, what);
        end
    endtask

    // Requests known to the testbench
    typedef struct {
        bit store;
        bit tx;
        bit [2:0] dw;
        bit [7:0] be;
        bit [63:0] data;
        bit [LINE_W-1:0] line;
        bit [4:0] tag;
        int state;
        bit [MSHR_W-1:0] id;
        bit [2:0] slot;
        int order;
    } req_t;

    req_t reqs[int];
    int tag_seq[32];
    int ldq[$];
    int stq[$];
    int next_seq = 0;
    int park_order = 0;

    // Per-line miss bookkeeping of the reference model
    typedef struct {
        bit active;
        bit created_shared;
        bit has_store;
        bit sent;
        int sends;
        bit grant_s;
        int first_store_seq;
        bit gone;
        int last_id;
    } line_t;
    line_t lines[bit [LINE_W-1:0]];

    // Home transactions by MSHR id
    typedef struct {
        bit busy;
        bit [LINE_W-1:0] line;
        bit [2:0] op;
        int delay;
        bit responded;
        bit lost;
    } txn_t;
    txn_t txns[MSHRS];

    // Write-back expectations
    typedef struct {
        bit busy;
        bit [LINE_W-1:0] line;
        bit [2:0] op;
        bit [`RBH_LINE_BITS-1:0] data;
        bit sent;
        int beats;
        int delay;
    } wbx_t;
    wbx_t wbx[WBUF];
    bit [`RBH_LINE_BITS-1:0] captured[WBUF];

    // Refill beats waiting for credits
    typedef struct {
        bit [MSHR_W-1:0] id;
        bit beat;
        bit [1:0] state;
        bit [`RBH_BEAT_W-1:0] data;
    } beat_t;
    beat_t beatq[$];
    int dat_credits;

    // Woken requests in the pipes
    typedef struct {
        int seq;
        int due;
        bit aborted;
    } fly_t;
    fly_t ld_fly[$];
    fly_t st_fly[$];

    function automatic bit [LINE_W-1:0] mkline(input int set, input int tag);
        return {TAG_W'(tag), SET_W'(set)};
    endfunction

    function automatic int find_way(input bit [LINE_W-1:0] line);
        int set = int'(line[SET_W-1:0]);
        for (int w = 0; w < WAYS; w++) begin
            if (m_valid[set][w] && m_tag[0][set][w] == line[LINE_W-1:SET_W]) return w;
        end
        return -1;
    endfunction

    // Victim choice model: invalid way first, then lowest clean or dirty way outside the write set
    always_comb begin
        int s;
        int inv;
        int pick;
        bit allw;
        s = int'(vic_set);
        inv = -1;
        pick = -1;
        allw = 1'b1;
        for (int w = WAYS - 1; w >= 0; w--) begin
            if (!m_wbit[s][w]) allw = 1'b0;
            if (!vic_excl[w] && !m_valid[s][w]) inv = w;
            if (!vic_excl[w] && m_valid[s][w] && !m_wbit[s][w]) pick = w;
        end
        if (inv >= 0) pick = inv;
        vic_capacity = allw;
        vic_capacity_harts = allw ? 1'b1 : 1'b0;
        vic_found = pick >= 0 && !allw && !(p_notfound > 0);
        vic_way = pick >= 0 ? WAY_W'(pick) : '0;
        vic_sig_insert = '0;
        vic_kind = `RBH_VK_NONE;
        if (pick >= 0 && m_valid[s][pick]) begin
            if (m_dirty[s][pick]) vic_kind = m_rbit[s][pick] ? `RBH_VK_WB_KEEP : `RBH_VK_WB_RELEASE;
            else vic_kind = m_rbit[s][pick] ? `RBH_VK_SILENT : `RBH_VK_EVICT;
            vic_sig_insert = m_rbit[s][pick] ? 1'b1 : 1'b0;
        end
    end

    // Random grants for this cycle
    bit g_vt, g_lr, g_rf, g_drain;
    bit [2:0] g_tw;
    assign vt_gnt = vt_req && g_vt;
    assign tw_gnt = tw_req & g_tw;
    assign ev_lr_gnt = ev_lr_req && g_lr;
    assign rf_gnt = rf_req && g_rf;
    assign ev_drain_busy = ev_drain_valid && g_drain;
    assign cc_lock_mask = '0;
    assign snq_line = snoop_line;

    // Registered array reads
    always @(posedge clk) begin
        for (int w = 0; w < WAYS; w++) vic_tags[w*TAG_W+:TAG_W] <= m_tag[0][vt_set][w];
        if (ev_lr_req && ev_lr_gnt) line_rdata <= m_data[ev_lr_set][ev_lr_way];
        sfq_hit <= sfq_valid ? NUM_HARTS'($urandom_range(0, 1)) : '0;
    end

    // ------------------------------------------------------------------
    // Request generation
    function automatic int new_req(input bit store, input bit tx, input bit [LINE_W-1:0] line,
                                   input int dw, input bit [7:0] be);
        req_t r;
        int seq;
        int tag;
        tag = -1;
        for (int t = 0; t < 32; t++) begin
            if (tag_seq[t] < 0) begin
                tag = t;
                break;
            end
        end
        if (tag < 0) return -1;
        seq = next_seq++;
        r.store = store;
        r.tx = tx;
        r.dw = 3'(dw);
        r.be = be;
        r.data = {$urandom, $urandom};
        r.line = line;
        r.tag = 5'(tag);
        r.state = Q_WAIT;
        r.id = '0;
        r.slot = '0;
        r.order = 0;
        reqs[seq] = r;
        tag_seq[tag] = seq;
        if (store) stq.push_back(seq);
        else ldq.push_back(seq);
        return seq;
    endfunction

    function automatic bit [ACC_W-1:0] pack(input int seq);
        bit [ACC_W-1:0] a;
        a = '0;
        a[`RBH_ACC_STORE] = reqs[seq].store;
        a[`RBH_ACC_HART] = 1'b0;
        a[`RBH_ACC_TAG] = reqs[seq].tag;
        a[`RBH_ACC_TX] = reqs[seq].tx;
        a[`RBH_ACC_DW] = reqs[seq].dw;
        a[`RBH_ACC_BE] = reqs[seq].be;
        a[`RBH_ACC_DATA] = reqs[seq].store ? reqs[seq].data : 64'd0;
        return a;
    endfunction

    // Conflict between two requests of one hart
    function automatic bit conflicts(input int a, input int b);
        return reqs[a].line == reqs[b].line && reqs[a].dw == reqs[b].dw &&
            (reqs[a].be & reqs[b].be) != 0 && (reqs[a].store || reqs[b].store);
    endfunction

    // ------------------------------------------------------------------
    // Per-cycle stimulus and checks
    int ld_present, st_present;
    bit [1:0] pending_abort;
    int abort_at = -1;
    bit abort_now;

    // Deferred array updates, applied at the next clock edge
    typedef struct {
        int kind;
        int set;
        int way;
        bit flag;
        bit [`RBH_LINE_BITS-1:0] data;
    } upd_t;
    upd_t upds[$];

    task automatic apply_updates();
        foreach (upds[n]) begin
            upd_t u = upds[n];
            case (u.kind)
                0: m_valid[u.set][u.way] = 1'b0;
                1: begin
                    m_valid[u.set][u.way] = 1'b1;
                    m_unique[u.set][u.way] = u.flag;
                    m_dirty[u.set][u.way] = 1'b0;
                    m_rbit[u.set][u.way] = 1'b0;
                    m_wbit[u.set][u.way] = 1'b0;
                end
                2: m_unique[u.set][u.way] = 1'b1;
                5: begin
                    m_valid[u.set][u.way] = 1'b0;
                    m_dirty[u.set][u.way] = 1'b0;
                    m_wbit[u.set][u.way] = 1'b0;
                end
                4: m_unique[u.set][u.way] = 1'b0;
                3: begin
                    m_data[u.set][u.way] = u.data;
                    m_dirty[u.set][u.way] = 1'b1;
                    m_wbit[u.set][u.way] = m_wbit[u.set][u.way] || u.flag;
                end
                default: ;
            endcase
        end
        upds.delete();
    endtask

    // The pipes park a store before every younger load of its line
    function automatic bit older_store_waits(input int seq);
        foreach (stq[i]) if (stq[i] < seq && reqs[stq[i]].line == reqs[seq].line) return 1;
        return 0;
    endfunction

    // A line of a random way in the victim-choice or eviction set
    // With aim_drain set, a third of the lines come from the set whose victim
    // is being drained, which is the set of a dirty eviction that waits.
    function automatic bit [LINE_W-1:0] aim_line();
        int set = $urandom_range(1) ? int'(vic_set) : int'(alloc_upd_set);
        int w = $urandom_range(WAYS - 1);
        if (aim_drain && $urandom_range(2) == 0) set = int'(ev_drain_set);
        return {m_tag[0][set][w], SET_W'(set)};
    endfunction

    task automatic drive();
        int s;
        // Random grants and stalls
        g_vt = $urandom_range(99) < p_vt;
        g_tw = {3{1'b0}};
        for (int c = 0; c < 3; c++) g_tw[c] = $urandom_range(99) < p_tw;
        g_lr = $urandom_range(99) < p_lr;
        g_rf = $urandom_range(99) < p_rf;
        g_drain = $urandom_range(99) < p_drain;
        if (p_notfound > 0) p_notfound--;

        // Advance the load and snoop stages, aim new ones at the allocation sets
        l2_busy = ld_l1_valid;
        l2_plan = ld_plan;
        p2_busy = snp_p1_valid;
        p2_line = snp_p1_line;
        ld_plan = ldq.size() > 0 && $urandom_range(99) < p_present;
        ld_l1_valid = ld_plan || $urandom_range(99) < p_hit;
        ld_l1_fresh = ld_plan || (ld_l1_valid && $urandom_range(1));
        ld_l1_woken = ld_l1_valid && !ld_l1_fresh && $urandom_range(1);
        snp_p1_valid = $urandom_range(99) < p_hit;
        snp_p1_line = aim_line();

        // Abort point
        if (p_abort > 0 && abort_at < cycle && $urandom_range(999) < p_abort) abort_at = cycle + 1;
        abort_now = (abort_at == cycle);
        abort_point = abort_now ? 1'b1 : 1'b0;
        commit_point = '0;

        // Park requests from the pipes
        ldm_valid = 1'b0;
        ldm_miss = 1'b0;
        ldm_line = '0;
        ldm_acc = '0;
        ld_present = -1;
        if (l2_busy) ldm_line = aim_line();
        if (ldq.size() > 0 && l2_plan && !older_store_waits(ldq[0]) && !(abort_now && reqs[ldq[0]].tx)) begin
            ld_present = ldq[0];
            ldm_valid = 1'b1;
            ldm_line = reqs[ld_present].line;
            ldm_miss = find_way(ldm_line) < 0;
            ldm_acc = pack(ld_present);
        end
        stm_valid = 1'b0;
        stm_miss = 1'b0;
        stm_shared = 1'b0;
        stm_way = '0;
        stm_line = '0;
        stm_acc = '0;
        st_present = -1;
        st_s2_valid = $urandom_range(99) < p_hit;
        if (st_s2_valid) stm_line = aim_line();
        if (stq.size() > 0 && $urandom_range(99) < p_present && !(abort_now && reqs[stq[0]].tx)) begin
            int w;
            st_present = stq[0];
            stm_valid = 1'b1;
            st_s2_valid = 1'b1;
            stm_line = reqs[st_present].line;
            w = find_way(stm_line);
            stm_miss = w < 0;
            stm_shared = w >= 0 && !m_unique[stm_line[SET_W-1:0]][w];
            stm_way = w >= 0 ? WAY_W'(w) : '0;
            stm_acc = pack(st_present);
        end

        // Wake-up returns, three cycles after issue
        wklf_valid = 1'b0;
        wklf_id = '0;
        wklf_slot = '0;
        wklf_ok = 1'b0;
        wklf_why = `RBH_WKF_RETRY;
        if (ld_fly.size() > 0 && ld_fly[0].due == cycle) begin
            fly_t f = ld_fly.pop_front();
            int w = find_way(reqs[f.seq].line);
            wklf_valid = 1'b1;
            wklf_id = reqs[f.seq].id;
            wklf_slot = reqs[f.seq].slot;
            if (f.aborted) wklf_ok = 1'b1;
            else begin
                check(w >= 0 || may_vanish(reqs[f.seq].line), $sformatf("woken load %0d finds its line", f.seq));
                wklf_ok = w >= 0 && $urandom_range(99) >= p_fail;
                if (w < 0) begin
                    wklf_why = `RBH_WKF_ABSENT;
                    lines[reqs[f.seq].line].gone = 1'b1;
                end
            end
            finish_wake(f.seq, wklf_ok, f.aborted);
        end
        wksf_valid = 1'b0;
        wksf_id = '0;
        wksf_slot = '0;
        wksf_ok = 1'b0;
        wksf_why = `RBH_WKF_RETRY;
        if (st_fly.size() > 0 && st_fly[0].due == cycle) begin
            fly_t f = st_fly.pop_front();
            int w = find_way(reqs[f.seq].line);
            int set = int'(reqs[f.seq].line[SET_W-1:0]);
            wksf_valid = 1'b1;
            wksf_id = reqs[f.seq].id;
            wksf_slot = reqs[f.seq].slot;
            if (f.aborted) wksf_ok = 1'b1;
            else begin
                check((w >= 0 && m_unique[set][w]) || may_vanish(reqs[f.seq].line),
                      $sformatf("woken store %0d finds its line unique", f.seq));
                wksf_ok = w >= 0 && m_unique[set][w] && $urandom_range(99) >= p_fail;
                if (w < 0 || !m_unique[set][w]) begin
                    wksf_why = w < 0 ? `RBH_WKF_ABSENT : `RBH_WKF_SHARED;
                    lines[reqs[f.seq].line].gone = 1'b1;
                end
                if (wksf_ok) begin
                    upd_t u;
                    bit [`RBH_LINE_BITS-1:0] d = m_data[set][w];
                    for (int b = 0; b < 8; b++) begin
                        if (reqs[f.seq].be[b]) d[reqs[f.seq].dw*64+b*8+:8] = reqs[f.seq].data[b*8+:8];
                    end
                    u.kind = 3;
                    u.set = set;
                    u.way = w;
                    u.flag = reqs[f.seq].tx;
                    u.data = d;
                    upds.push_back(u);
                end
            end
            finish_wake(f.seq, wksf_ok, f.aborted);
        end
        wks_ready = $urandom_range(99) < p_wks;

        // Coherence side: credits, grants and refill beats
        mreq_ready = !starve && $urandom_range(99) < p_mreq;
        mack_ready = !starve && $urandom_range(99) < p_mack;
        grant_valid = 1'b0;
        grant_id = '0;
        snl_valid = 1'b0;
        snl_id = '0;
        for (int i = 0; i < MSHRS; i++) begin
            if (txns[i].busy && !txns[i].responded && txns[i].delay > 0 && !hold_home) txns[i].delay--;
        end
        for (int i = 0; i < MSHRS; i++) begin
            if (txns[i].busy && !txns[i].responded && txns[i].delay == 0 && !hold_home) begin
                if (txns[i].op == `RBH_REQ_UPGRADE && !txns[i].lost) begin
                    if (!grant_valid) begin
                        grant_valid = 1'b1;
                        grant_id = MSHR_W'(i);
                        txns[i].responded = 1'b1;
                    end
                end else begin
                    bit [1:0] st;
                    bit [`RBH_LINE_BITS-1:0] d = {16{$urandom}};
                    st = (txns[i].op == `RBH_REQ_READ_SHARED && (grant_shared || $urandom_range(1))) ?
                        `RBH_ST_S : `RBH_ST_E;
                    lines[txns[i].line].grant_s = st == `RBH_ST_S;
                    beatq.push_back('{MSHR_W'(i), 1'b0, st, d[255:0]});
                    beatq.push_back('{MSHR_W'(i), 1'b1, st, d[511:256]});
                    txns[i].responded = 1'b1;
                end
            end
        end

        // Take shared copies of Upgrade lines by SnpInvalidate
        if (lose_at == cycle) begin
            check(snq_hit && snq_upg_pending, $sformatf("snoop to line %h sees the pending Upgrade", snoop_line));
            if (snq_hit && snq_upg_pending) take_copy();
        end else if (p_lose > 0) begin
            bit [LINE_W-1:0] active[$];
            if (snq_hit && snq_upg_pending && !home_answered(snoop_line) && $urandom_range(99) < p_lose) take_copy();
            foreach (lines[l]) if (lines[l].active && lines[l].created_shared) active.push_back(l);
            if (active.size() > 0) snoop_line = active[$urandom_range(active.size() - 1)];
        end

        rfd_valid = 1'b0;
        rfd_id = '0;
        rfd_beat = 1'b0;
        rfd_state = '0;
        rfd_data = '0;
        if (beatq.size() > 0 && dat_credits > 0 && !starve && $urandom_range(99) < 70) begin
            beat_t b = beatq.pop_front();
            check(exp_data[b.id], $sformatf("MSHR %0d expects the refill beat", b.id));
            rfd_valid = 1'b1;
            rfd_id = b.id;
            rfd_beat = b.beat;
            rfd_state = b.state;
            rfd_data = b.data;
            dat_credits--;
        end

        // Write-back channel
        wreq_ready = !hold_wb_ack && !wbh_hit && $urandom_range(99) < p_wreq;
        wdat_ready = $urandom_range(99) < p_wdat;
        wack_valid = 1'b0;
        wack_id = '0;
        wack_evict = 1'b0;
        for (int i = 0; i < WBUF; i++) begin
            bit done_data = wbx[i].op == `RBH_REQ_EVICT || wbx[i].beats == 2;
            if (wbx[i].busy && wbx[i].sent && done_data && !hold_wb_ack) begin
                if (wbx[i].delay > 0) wbx[i].delay--;
                else if (!wack_valid) begin
                    wack_valid = 1'b1;
                    wack_id = WBUF_W'(i);
                    wack_evict = wbx[i].op == `RBH_REQ_EVICT;
                    check(wack_evict ? exp_evict_ack[i] : exp_ack[i], $sformatf("wbuf %0d expects its ack", i));
                    wbx[i].busy = 1'b0;
                end
            end
        end
    endtask

    // Take the shared copy of the snooped line and tell the home
    task automatic take_copy();
        int w = find_way(snoop_line);
        snl_valid = 1'b1;
        snl_id = snq_id;
        if (w >= 0) upds.push_back('{0, int'(snoop_line[SET_W-1:0]), w, 1'b0, '0});
        copy_lost[snoop_line] = 1'b1;
        for (int i = 0; i < MSHRS; i++) begin
            if (txns[i].busy && !txns[i].responded && txns[i].line == snoop_line) txns[i].lost = 1'b1;
        end
        copies_lost++;
        if (verbose) $display("  @%0d shared copy of line %h lost", cycle, snoop_line);
    endtask

    // A woken line may be gone after a take-away test or an abort
    function automatic bit may_vanish(input bit [LINE_W-1:0] ln);
        return take_kind != 0 || abort_taken.exists(ln);
    endfunction

    // An abort can empty an entry with no request at the home, which then
    // frees itself once nothing is staged, so either match is allowed.
    function automatic bit emptied(input bit [LINE_W-1:0] ln);
        if (!lines.exists(ln) || !lines[ln].active) return 0;
        for (int i = 0; i < MSHRS; i++) if (txns[i].busy && txns[i].line == ln) return 0;
        foreach (reqs[q]) if (reqs[q].line == ln && reqs[q].state inside {Q_PARKED, Q_FLIGHT}) return 0;
        return 1;
    endfunction

    // The home never snoops a line it has answered before the CompAck
    function automatic bit home_answered(input bit [LINE_W-1:0] ln);
        for (int i = 0; i < MSHRS; i++) if (txns[i].busy && txns[i].responded && txns[i].line == ln) return 1;
        return 0;
    endfunction

    // Complete a woken request in the model
    task automatic finish_wake(input int seq, input bit ok, input bit aborted);
        if (ok) begin
            if (!aborted) begin
                foreach (reqs[o]) begin
                    if (reqs[o].order < reqs[seq].order && reqs[o].state inside {Q_PARKED, Q_FLIGHT} &&
                        conflicts(o, seq)) begin
                        check(0, $sformatf("request %0d completes before older %0d", seq, o));
                    end
                end
            end
            reqs[seq].state = aborted ? Q_DROPPED : Q_DONE;
            tag_seq[reqs[seq].tag] = -1;
        end else begin
            reqs[seq].state = Q_PARKED;
        end
    endtask

    // Observe this cycle's handshakes
    task automatic observe();
        // Requests to the home; a store parked in the sending cycle counts as late
        if (mreq_valid && mreq_ready) begin
            bit [2:0] want;
            line_t l;
            check(lines.exists(mreq_line) && lines[mreq_line].active, "request for an active line");
            l = lines[mreq_line];
            if (l.sends == 0) begin
                want = l.created_shared ? `RBH_REQ_UPGRADE : l.has_store ? `RBH_REQ_READ_UNIQUE : `RBH_REQ_READ_SHARED;
            end else if (l.gone) begin
                want = first_parked_store(mreq_line) >= 0 ? `RBH_REQ_READ_UNIQUE : `RBH_REQ_READ_SHARED;
                check(int'(mreq_id) == l.last_id, $sformatf("new request for line %h keeps its ID", mreq_line));
                lines[mreq_line].gone = 1'b0;
                rerequests++;
            end else begin
                want = `RBH_REQ_UPGRADE;
            end
            check(mreq_op == want, $sformatf("request op %0d for line %h, expected %0d", mreq_op, mreq_line, want));
            check(!txns[mreq_id].busy, "request on a free transaction id");
            for (int i = 0; i < MSHRS; i++) begin
                check(!(txns[i].busy && txns[i].line == mreq_line), "one request per line at the home");
            end
            for (int i = 0; i < WBUF; i++) begin
                check(!(wbx[i].busy && wbx[i].line == mreq_line), $sformatf("no request while the wbuf holds line %h", mreq_line));
            end
            if (verbose) $display("  @%0d request op %0d line %h id %0d", cycle, mreq_op, mreq_line, mreq_id);
            if (record_order) sent_order.push_back(int'(mreq_id));
            lines[mreq_line].sent = 1'b1;
            lines[mreq_line].last_id = int'(mreq_id);
            lines[mreq_line].sends++;
            txns[mreq_id] = '{1'b1, mreq_line, mreq_op, $urandom_range(1, 12), 1'b0,
                              copy_lost.exists(mreq_line)};
            copy_lost.delete(mreq_line);
        end

        // Line matches and parking
        if (ldm_valid) begin
            bit act = lines.exists(ldm_line) && lines[ldm_line].active;
            check(ldm_match == act || emptied(ldm_line), $sformatf("ldm_match for line %h", ldm_line));
        end
        if (stm_valid) begin
            bit act = lines.exists(stm_line) && lines[stm_line].active;
            check(stm_match == act || emptied(stm_line), $sformatf("stm_match for line %h", stm_line));
        end
        if (stm_valid && stm_park) begin
            if (!stm_match) begin
                lines[stm_line] = '{1'b1, stm_shared, 1'b1, 1'b0, 0, 1'b0, st_present, 1'b0, -1};
            end else if (!lines[stm_line].sent) begin
                lines[stm_line].has_store = 1'b1;
            end
            if (lines[stm_line].first_store_seq < 0) lines[stm_line].first_store_seq = st_present;
            reqs[st_present].state = Q_PARKED;
            reqs[st_present].order = park_order++;
            void'(stq.pop_front());
        end else if (stm_valid && !stm_match && !stm_miss && !stm_shared) begin
            reqs[st_present].state = Q_DONE;
            tag_seq[reqs[st_present].tag] = -1;
            void'(stq.pop_front());
        end
        if (ldm_valid && ldm_park) begin
            if (!ldm_match && !(stm_valid && stm_park && !stm_match && stm_line == ldm_line)) begin
                lines[ldm_line] = '{1'b1, 1'b0, 1'b0, 1'b0, 0, 1'b0, -1, 1'b0, -1};
            end
            reqs[ld_present].state = Q_PARKED;
            reqs[ld_present].order = park_order++;
            void'(ldq.pop_front());
        end else if (ldm_valid && !ldm_match && !ldm_miss) begin
            reqs[ld_present].state = Q_DONE;
            tag_seq[reqs[ld_present].tag] = -1;
            void'(ldq.pop_front());
        end

        // Abort: parked transactional requests are gone, woken ones come back dropped
        // A wake-up taken at the abort point was picked the cycle before, so its pipe drops it.
        if (abort_now) begin
            aborts_seen++;
            foreach (reqs[q]) begin
                if (reqs[q].tx && reqs[q].state == Q_PARKED &&
                    !(wkl_valid && wkl_acc[`RBH_ACC_TAG] == reqs[q].tag) &&
                    !(wks_valid && wks_ready && wks_acc[`RBH_ACC_TAG] == reqs[q].tag)) begin
                    reqs[q].state = Q_DROPPED;
                    tag_seq[reqs[q].tag] = -1;
                end
            end
            drop_queued(ldq);
            drop_queued(stq);
            foreach (lines[l]) begin
                if (lines[l].first_store_seq >= 0 && reqs[lines[l].first_store_seq].state == Q_DROPPED)
                    lines[l].first_store_seq = first_parked_store(l);
            end
            for (int s = 0; s < SETS; s++) begin
                for (int w = 0; w < WAYS; w++) begin
                    if (m_valid[s][w] && m_wbit[s][w]) begin
                        upds.push_back('{5, s, w, 1'b0, '0});
                        abort_taken[{m_tag[0][s][w], SET_W'(s)}] = 1'b1;
                    end
                end
            end
            foreach (ld_fly[n]) if (reqs[ld_fly[n].seq].tx) ld_fly[n].aborted = 1'b1;
            foreach (st_fly[n]) if (reqs[st_fly[n].seq].tx) st_fly[n].aborted = 1'b1;
        end

        // Wake-ups
        if (verbose && (wkl_valid || (wks_valid && wks_ready)))
            $display("  @%0d wake load %0b store %0b", cycle, wkl_valid, wks_valid && wks_ready);
        if (verbose && mack_valid && mack_ready) $display("  @%0d CompAck id %0d", cycle, mack_id);
        if (verbose && rfd_valid) $display("  @%0d beat %0d state %0d", cycle, rfd_beat, rfd_state);
        if (wkl_valid) begin
            int seq = tag_seq[wkl_acc[`RBH_ACC_TAG]];
            take_on_wake(wkl_line);
            check(seq >= 0 && reqs[seq].state == Q_PARKED, $sformatf("load wake-up of a parked request (tag %0d)", wkl_acc[`RBH_ACC_TAG]));
            if (seq >= 0) begin
                check(wkl_acc == pack(seq) && wkl_line == reqs[seq].line, "load wake-up record intact");
                reqs[seq].state = Q_FLIGHT;
                reqs[seq].id = wkl_id;
                reqs[seq].slot = wkl_slot;
                ld_fly.push_back('{seq, cycle + 3, abort_now && reqs[seq].tx});
                wake_checks(seq);
            end
        end
        if (wks_valid && wks_ready) begin
            int seq = tag_seq[wks_acc[`RBH_ACC_TAG]];
            take_on_wake(wks_line);
            check(seq >= 0 && reqs[seq].state == Q_PARKED, "store wake-up of a parked request");
            if (seq >= 0) begin
                check(wks_acc == pack(seq) && wks_line == reqs[seq].line, "store wake-up record intact");
                reqs[seq].state = Q_FLIGHT;
                reqs[seq].id = wks_id;
                reqs[seq].slot = wks_slot;
                st_fly.push_back('{seq, cycle + 3, abort_now && reqs[seq].tx});
                wake_checks(seq);
            end
        end

        // CompAck after every released wake-up has completed
        if (mack_valid && mack_ready) begin
            bit [LINE_W-1:0] ln = txns[mack_id].line;
            bit remaining = 0;
            check(txns[mack_id].busy && txns[mack_id].responded && beat_left(mack_id) == 0,
                  $sformatf("CompAck for MSHR %0d after its response", mack_id));
            foreach (reqs[q]) begin
                if (reqs[q].line == ln && reqs[q].state == Q_FLIGHT) check(0, $sformatf("CompAck with request %0d in flight", q));
                if (reqs[q].line == ln && reqs[q].state == Q_PARKED) begin
                    remaining = 1;
                    check(lines[ln].gone || lines[ln].grant_s && reqs[q].store ||
                          (lines[ln].first_store_seq >= 0 && reqs[q].order > reqs[lines[ln].first_store_seq].order),
                          $sformatf("CompAck leaves only requests from the first store on (%0d)", q));
                end
            end
            txns[mack_id].busy = 1'b0;
            if (!remaining) lines[ln].active = 1'b0;
            else lines[ln].first_store_seq = first_parked_store(ln);
        end

        // Array updates
        if (alloc_upd_valid && m_valid[alloc_upd_set][alloc_upd_way]) begin
            bit [LINE_W-1:0] v = {m_tag[0][alloc_upd_set][alloc_upd_way], alloc_upd_set};
            check(!(l2_busy && ldm_line == v) && !(st_s2_valid && stm_line == v) && !(p2_busy && p2_line == v) &&
                  !(prev_l2 && prev_l2_line == v) && !(prev_s2 && prev_s2_line == v) &&
                  !(prev_p2 && prev_p2_line == v), "no eviction of a line in L2, S2 or P2 now or in the cycle before");
        end
        prev_l2 = l2_busy;
        prev_l2_line = ldm_line;
        prev_s2 = st_s2_valid;
        prev_s2_line = stm_line;
        prev_p2 = p2_busy;
        prev_p2_line = p2_line;
        if (alloc_upd_valid) begin
            upds.push_back('{0, int'(alloc_upd_set), int'(alloc_upd_way), 1'b0, '0});
            if (wbe_valid) begin
                check(wbe_ready, "victim entry only when the wbuf is ready");
                check(wbe_line == {m_tag[0][alloc_upd_set][alloc_upd_way], alloc_upd_set}, "victim line");
                wbx[wbe_id] = '{1'b1, wbe_line, wbe_kind == `RBH_VK_WB_RELEASE ? `RBH_REQ_WB_RELEASE :
                    wbe_kind == `RBH_VK_WB_KEEP ? `RBH_REQ_WB_KEEP : `RBH_REQ_EVICT,
                    m_data[alloc_upd_set][alloc_upd_way], 1'b0, 0, $urandom_range(0, 6)};
            end
            check(wbe_valid == (m_valid[alloc_upd_set][alloc_upd_way] &&
                  !(m_rbit[alloc_upd_set][alloc_upd_way] && !m_dirty[alloc_upd_set][alloc_upd_way])),
                  "wbuf entry for every victim that needs one");
            check(sig_ins_valid == (m_valid[alloc_upd_set][alloc_upd_way] ?
                  m_rbit[alloc_upd_set][alloc_upd_way] && !abort_now : 1'b0),
                  "signature insert for read-set victims, none at the abort point");
        end
        for (int c = 0; c < 3; c++) begin
            if (tw_req[c] && tw_gnt[c]) m_tag[c][tw_set][tw_way] = tw_tag;
        end
        if (rf_req && rf_gnt) begin
            upd_t u;
            bit [`RBH_LINE_BITS-1:0] d = m_data[rf_set][rf_way];
            if (rf_beat) d[511:256] = rf_wdata;
            else d[255:0] = rf_wdata;
            m_data[rf_set][rf_way] = d;
        end
        if (rfd_release) dat_credits++;
        if (fill_upd_valid) begin
            for (int c = 0; c < 3; c++) begin
                check(m_tag[c][fill_upd_set][fill_upd_way] == m_tag[0][fill_upd_set][fill_upd_way] &&
                      m_tag[c][fill_upd_set][fill_upd_way] != '1, "every tag copy written before the fill");
            end
            check(fill_upd_rset == (sfq_hit & tx_active), "fill R bits from the signature lookup");
            upds.push_back('{1, int'(fill_upd_set), int'(fill_upd_way), fill_upd_unique, '0});
        end
        if (upg_upd_valid) begin
            upds.push_back('{2, int'(upg_upd_set), int'(upg_upd_way), 1'b1, '0});
        end
        if (cap_det != 0 && p_abort > 0) begin
            bit full = 1;
            for (int w = 0; w < WAYS; w++) if (!m_wbit[cap_line[SET_W-1:0]][w]) full = 0;
            check(full, $sformatf("capacity abort for set %0d full of write-set lines", cap_line[SET_W-1:0]));
            if (abort_at < cycle) abort_at = cycle + 1;
        end else if (cap_det != 0) begin
            check(capacity_set_full && int'(cap_line[SET_W-1:0]) == capacity_set, "capacity abort for the full set");
            check(lines.exists(cap_line) && lines[cap_line].active, "capacity line is a missing line");
        end

        // Write-back buffer traffic
        if (wbe_cap_valid) captured[wbe_cap_id] = line_rdata;
        if (wreq_valid && wreq_ready) begin
            check(wbx[wreq_id].busy && !wbx[wreq_id].sent, "WriteBack request for a live entry");
            check(wreq_op == wbx[wreq_id].op && wreq_line == wbx[wreq_id].line, "WriteBack op and line");
            wbx[wreq_id].sent = 1'b1;
        end
        if (wdat_valid && wdat_ready) begin
            check(wbx[wdat_id].sent && wbx[wdat_id].beats == int'(wdat_beat), "WriteBack beat order");
            check(wdat_data == (wdat_beat ? wbx[wdat_id].data[511:256] : wbx[wdat_id].data[255:0]),
                  "WriteBack data");
            wbx[wdat_id].beats++;
        end

        // Clear the read set at the end of the abort point, as the arrays do
        if (abort_now) begin
            for (int s = 0; s < SETS; s++) begin
                for (int w = 0; w < WAYS; w++) m_rbit[s][w] = 1'b0;
            end
        end
    endtask

    // The pipes discard transactional requests not yet presented
    task automatic drop_queued(ref int queue[$]);
        int keep[$];
        foreach (queue[n]) begin
            if (reqs[queue[n]].tx) begin
                reqs[queue[n]].state = Q_DROPPED;
                tag_seq[reqs[queue[n]].tag] = -1;
            end else begin
                keep.push_back(queue[n]);
            end
        end
        queue = keep;
    endtask

    function automatic int beat_left(input int id);
        int n = 0;
        foreach (beatq[b]) if (beatq[b].id == id) n++;
        return n;
    endfunction

    // Oldest parked store of a line, in park order
    function automatic int first_parked_store(input bit [LINE_W-1:0] ln);
        int first = -1;
        foreach (reqs[q]) begin
            if (reqs[q].line == ln && reqs[q].store && reqs[q].state == Q_PARKED &&
                (first < 0 || reqs[q].order < reqs[first].order)) first = q;
        end
        return first;
    endfunction

    // Wake-up rules: stores only on unique lines, and nothing behind the first store before an Upgrade grant
    task automatic wake_checks(input int seq);
        bit [LINE_W-1:0] ln = reqs[seq].line;
        int w = find_way(ln);
        if (may_vanish(ln)) begin
        end else if (reqs[seq].store) begin
            check(w >= 0 && m_unique[ln[SET_W-1:0]][w], $sformatf("store %0d woken on a unique line", seq));
        end else if (w >= 0 && !m_unique[ln[SET_W-1:0]][w] && lines[ln].first_store_seq >= 0) begin
            check(reqs[seq].order < reqs[lines[ln].first_store_seq].order,
                  $sformatf("load %0d behind a store woken before the Upgrade", seq));
        end
    endtask

    // Take a woken line away, as the other hart's abort or a downgrade would
    task automatic take_on_wake(input bit [LINE_W-1:0] ln);
        int w = find_way(ln);
        if (take_line > 0 && w >= 0 && (take_kind == 1 || m_unique[ln[SET_W-1:0]][w])) begin
            upds.push_back('{take_kind == 1 ? 0 : 4, int'(ln[SET_W-1:0]), w, 1'b0, '0});
            take_line--;
            if (verbose) $display("  @%0d line %h taken, kind %0d", cycle, ln, take_kind);
        end
    endtask

    // ------------------------------------------------------------------
    // Test control
    task automatic reset_model();
        for (int s = 0; s < SETS; s++) begin
            for (int w = 0; w < WAYS; w++) begin
                m_valid[s][w] = 1'b0;
                m_unique[s][w] = 1'b0;
                m_dirty[s][w] = 1'b0;
                m_rbit[s][w] = 1'b0;
                m_wbit[s][w] = 1'b0;
                for (int c = 0; c < 3; c++) m_tag[c][s][w] = '1;
                m_data[s][w] = '0;
            end
        end
        for (int t = 0; t < 32; t++) tag_seq[t] = -1;
        reqs.delete();
        lines.delete();
        ldq.delete();
        stq.delete();
        beatq.delete();
        ld_fly.delete();
        st_fly.delete();
        upds.delete();
        for (int i = 0; i < MSHRS; i++) txns[i] = '{default: '0};
        for (int i = 0; i < WBUF; i++) wbx[i] = '{default: '0};
        dat_credits = RFB_BEATS;
        abort_at = -1;
        lose_at = -1;
        hold_home = 0;
        snoop_line = '0;
        copy_lost.delete();
        abort_taken.delete();
        tx_active = '1;
    endtask

    task automatic preload(input int set, input int tag, input bit dirty, input bit rbit, input bit uniq);
        for (int w = 0; w < WAYS; w++) begin
            if (!m_valid[set][w]) begin
                m_valid[set][w] = 1'b1;
                m_unique[set][w] = uniq || dirty;
                m_dirty[set][w] = dirty;
                m_rbit[set][w] = rbit;
                for (int c = 0; c < 3; c++) m_tag[c][set][w] = TAG_W'(tag);
                m_data[set][w] = {16{$urandom}};
                return;
            end
        end
    endtask

    task automatic step();
        @(posedge clk);
        cycle++;
        apply_updates();
        #1;
        drive();
        #1;
        observe();
    endtask

    function automatic bit all_done();
        foreach (reqs[q]) if (!(reqs[q].state inside {Q_DONE, Q_DROPPED})) return 0;
        for (int i = 0; i < MSHRS; i++) if (txns[i].busy) return 0;
        return 1;
    endfunction

    task automatic run_until_idle(input string name, input int limit);
        int n = 0;
        while (!all_done() && n < limit) begin
            step();
            n++;
        end
        check(all_done(), $sformatf("%s: every request completed within %0d cycles", name, limit));
        for (int k = 0; k < 8; k++) step();
        check(mshr_tx_busy == 0 && exp_data == 0 && exp_grant == 0, $sformatf("%s: MSHRs idle", name));
        $display("%s: done in %0d cycles, %0d passed, %0d failed so far", name, n, passed, failed);
    endtask

    task automatic do_reset();
        rst_n = 1'b0;
        ldm_valid = 0;
        stm_valid = 0;
        ld_l1_valid = 0;
        ld_l1_fresh = 0;
        ld_l1_woken = 0;
        st_s2_valid = 0;
        snp_p1_valid = 0;
        snp_p1_line = '0;
        wklf_valid = 0;
        wksf_valid = 0;
        rfd_valid = 0;
        grant_valid = 0;
        snl_valid = 0;
        wack_valid = 0;
        abort_point = '0;
        commit_point = '0;
        repeat (3) @(posedge clk);
        #1;
        rst_n = 1'b1;
    endtask

    // DR-5: load miss, ReadShared sent, then a store and a second load merge; S grant
    task automatic test_upgrade_mark();
        bit [LINE_W-1:0] ln = mkline(5, 100);
        int l0, s0, l1;
        $display("upgrade_mark: load, late store and load, S grant");
        reset_model();
        do_reset();
        grant_shared = 1;
        p_fail = 0;
        verbose = 1;
        l0 = new_req(0, 0, ln, 2, 8'hff);
        while (!(lines.exists(ln) && lines[ln].sent)) step();
        s0 = new_req(1, 0, ln, 2, 8'h0f);
        l1 = new_req(0, 0, ln, 2, 8'hff);
        run_until_idle("upgrade_mark", 400);
        check(lines[ln].sends == 2, "ReadShared then Upgrade sent");
        check(reqs[l0].state == Q_DONE && reqs[s0].state == Q_DONE && reqs[l1].state == Q_DONE, "all three complete");
        grant_shared = 0;
        p_fail = 10;
        verbose = 0;
    endtask

    // Open the request channel until the line's request leaves, with no answer
    task automatic send_held(input bit [LINE_W-1:0] ln);
        int n = 0;
        hold_home = 1;
        starve = 0;
        while (!lines[ln].sent && n < 100) begin
            step();
            n++;
        end
    endtask

    // A SnpInvalidate takes the shared copy before or after the Upgrade leaves
    task automatic test_upgrade_lost(input string name, input bit sent);
        bit [LINE_W-1:0] ln = mkline(10, 450 + sent);
        int seqs[4];
        int id;
        int w;
        string when;
        if (sent) when = "after";
        else when = "before";
        $display("%s: the shared copy is lost %s the Upgrade is sent", name, when);
        reset_model();
        do_reset();
        p_fail = 0;
        preload(10, 450 + sent, 0, 0, 0);

        // Park stores and loads on the shared line while nothing leaves
        starve = 1;
        seqs[0] = new_req(1, 0, ln, 1, 8'h0f);
        seqs[1] = new_req(0, 0, ln, 1, 8'hff);
        seqs[2] = new_req(1, 0, ln, 5, 8'hff);
        seqs[3] = new_req(0, 0, ln, 6, 8'hff);
        for (int k = 0; k < 40; k++) step();
        check(ldq.size() + stq.size() == 0 && lines.exists(ln) && lines[ln].created_shared && !lines[ln].sent,
              $sformatf("%s: requests parked behind an unsent Upgrade", name));

        // Send the Upgrade first and keep the home from answering
        if (sent) begin
            send_held(ln);
            check(lines[ln].sent, $sformatf("%s: Upgrade sent", name));
            for (int k = 0; k < 4; k++) step();
        end

        // Take the copy with a snoop, then check the lookup no longer sees the Upgrade
        snoop_line = ln;
        lose_at = cycle + 1;
        step();
        step();
        check(snq_hit && !snq_upg_pending, $sformatf("%s: snoop after the loss finds no pending Upgrade", name));
        check(find_way(ln) < 0, $sformatf("%s: shared copy gone", name));
        for (int k = 0; k < 20; k++) step();
        check(lines[ln].sent == sent, $sformatf("%s: nothing sent while the channel is held", name));

        // Release the channel and check the wait expects data only
        send_held(ln);
        id = lines[ln].last_id;
        check(lines[ln].sent && txns[id].busy && txns[id].op == `RBH_REQ_UPGRADE,
              $sformatf("%s: the request is an Upgrade", name));
        step();
        check(exp_data[id] && !exp_grant[id], $sformatf("%s: MSHR %0d expects data and no UpgradeGrant", name, id));
        hold_home = 0;
        run_until_idle(name, 600);

        // Check the line is unique and dirty with every request done
        w = find_way(ln);
        check(lines[ln].sends == 1, $sformatf("%s: one request for the line", name));
        check(w >= 0 && m_unique[10][w] && m_dirty[10][w], $sformatf("%s: line unique and written", name));
        foreach (seqs[k]) check(reqs[seqs[k]].state == Q_DONE, $sformatf("%s: request %0d completes", name, k));
        snoop_line = '0;
        p_fail = 10;
    endtask

    // Merging: a store before the request makes it ReadUnique
    task automatic test_merge();
        bit [LINE_W-1:0] ln = mkline(6, 200);
        $display("merge: load and store miss on one line");
        reset_model();
        do_reset();
        starve = 1;
        void'(new_req(0, 0, ln, 0, 8'hff));
        void'(new_req(1, 0, ln, 1, 8'hff));
        void'(new_req(0, 0, ln, 1, 8'hff));
        void'(new_req(0, 0, ln, 3, 8'h01));
        void'(new_req(1, 0, ln, 3, 8'h01));
        for (int k = 0; k < 40; k++) step();
        starve = 0;
        run_until_idle("merge", 400);
        check(lines[ln].sends == 1, "one ReadUnique for the merged line");
    endtask

    // Abort discards parked transactional requests
    task automatic test_abort();
        $display("abort: transactional misses discarded at the abort point");
        reset_model();
        do_reset();
        starve = 1;
        for (int k = 0; k < 6; k++) void'(new_req(k % 2, 1, mkline(9 + k % 3, 300 + k), k % 8, 8'hff));
        void'(new_req(0, 0, mkline(9, 300), 7, 8'hff));
        for (int k = 0; k < 40; k++) step();
        check(mshr_tx_busy == 1'b1, "tx busy while transactional requests are parked");
        abort_at = cycle + 1;
        step();
        step();
        check(mshr_tx_busy == 1'b0, "tx busy clears after the abort point");
        starve = 0;
        run_until_idle("abort", 600);
    endtask

    // Capacity: every way of the set is in the write set
    task automatic test_capacity();
        bit [LINE_W-1:0] ln = mkline(12, 500);
        int n = 0;
        $display("capacity: miss to a set full of write-set lines");
        reset_model();
        do_reset();
        capacity_set_full = 1;
        capacity_set = 12;
        for (int w = 0; w < WAYS; w++) begin
            preload(12, 400 + w, 1, 0, 1);
            m_wbit[12][w] = 1'b1;
        end
        void'(new_req(1, 1, ln, 0, 8'hff));
        while (cap_det == 0 && n < 100) begin
            step();
            n++;
        end
        check(cap_det == 1'b1 && cap_line == ln, "capacity abort raised with the missing line");
        for (int k = 0; k < 5; k++) step();
        // The abort point removes the write set and the parked store
        for (int w = 0; w < WAYS; w++) begin
            m_valid[12][w] = 1'b0;
            m_wbit[12][w] = 1'b0;
        end
        abort_at = cycle + 1;
        capacity_set_full = 0;
        run_until_idle("capacity", 400);
    endtask

    // Retry when blocked: no victim, cancelling hits, held wbuf
    task automatic test_wbuf_order();
        bit [LINE_W-1:0] victim;
        $display("wbuf_order: a miss waits while the wbuf holds its line");
        reset_model();
        do_reset();
        for (int w = 0; w < WAYS; w++) preload(20, 600 + w, 1, 0, 1);
        victim = mkline(20, 600);
        hold_wb_ack = 1;
        p_notfound = 20;
        p_hit = 30;
        void'(new_req(0, 0, mkline(20, 700), 0, 8'hff));
        for (int k = 0; k < 80; k++) step();
        p_hit = 5;
        void'(new_req(0, 0, victim, 0, 8'hff));
        for (int k = 0; k < 60; k++) step();
        check(!(lines.exists(victim) && lines[victim].sent), "no request for a line held by the wbuf");
        hold_wb_ack = 0;
        run_until_idle("wbuf_order", 600);
    endtask

    // Grant every array port and request at once, with no hits on victims
    task automatic open_grants();
        p_vt = 100;
        p_tw = 100;
        p_lr = 100;
        p_hit = 0;
        p_mreq = 100;
    endtask

    // Restore the random grant rates
    task automatic default_grants();
        p_vt = 80;
        p_tw = 70;
        p_lr = 70;
        p_hit = 5;
        p_mreq = 70;
        p_present = 60;
    endtask

    // Slots freed by an abort take new requests, which stay behind the older ones
    task automatic test_slot_reuse();
        bit [LINE_W-1:0] ln = mkline(8, 350);
        int late[3];
        $display("slot_reuse: an abort frees three slots, three more requests park behind two");
        reset_model();
        do_reset();
        starve = 1;
        for (int k = 0; k < 3; k++) void'(new_req(k == 1, 1, ln, 4, 8'hff));
        for (int k = 0; k < 2; k++) void'(new_req(k == 0, 0, ln, 4, 8'hff));
        for (int k = 0; k < 40; k++) step();
        check(ldq.size() + stq.size() == 0, "slot_reuse: five requests parked");
        abort_at = cycle + 1;
        step();
        step();
        for (int k = 0; k < 3; k++) late[k] = new_req(k == 1, 0, ln, 4, 8'hff);
        for (int k = 0; k < 40; k++) step();
        check(ldq.size() + stq.size() == 0 && !lines[ln].sent,
              "slot_reuse: three more requests parked before the request is sent");
        starve = 0;
        run_until_idle("slot_reuse", 600);
        check(lines[ln].sends == 1, "slot_reuse: one request for the line");
        foreach (late[k]) check(reqs[late[k]].state == Q_DONE, $sformatf("slot_reuse: late request %0d completes", k));
    endtask

    // Misses to sixteen sets parked on consecutive cycles leave on consecutive cycles
    task automatic test_sixteen_misses();
        int park_at[$];
        int sent_at[$];
        int n = 0;
        $display("sixteen_misses: %0d load misses to different sets, back to back", MSHRS);
        reset_model();
        do_reset();
        open_grants();
        p_present = 100;
        for (int k = 0; k < MSHRS; k++) void'(new_req(0, 0, mkline(50 + k, 1200 + k), 0, 8'hff));
        while (sent_at.size() < MSHRS && n < 200) begin
            step();
            if (ldm_valid && ldm_park) park_at.push_back(cycle);
            if (mreq_valid && mreq_ready) sent_at.push_back(cycle);
            n++;
        end
        check(park_at.size() == MSHRS && park_at[MSHRS-1] - park_at[0] == MSHRS - 1,
              "sixteen_misses: the misses park on consecutive cycles");
        check(sent_at.size() == MSHRS, "sixteen_misses: every request sent");
        for (int k = 1; k < sent_at.size(); k++) begin
            check(sent_at[k] == sent_at[k-1] + 1, $sformatf("sixteen_misses: request %0d leaves %0d cycles after the one before",
                                                           k, sent_at[k] - sent_at[k-1]));
        end
        if (sent_at.size() > 0) begin
            $display("sixteen_misses: parked from cycle %0d, requests left in cycles %0d to %0d", park_at[0], sent_at[0],
                     sent_at[sent_at.size()-1]);
        end
        run_until_idle("sixteen_misses", 600);
        default_grants();
    endtask

    // A woken request finds its line gone: CompAck, then a new read in order
    task automatic test_line_gone(input string name, input int kind, input bit stores);
        bit [LINE_W-1:0] ln = mkline(7, 300 + kind * 2 + stores);
        int seqs[5];
        $display("%s: the line is taken at the first wake-up", name);
        reset_model();
        do_reset();
        p_fail = 0;
        starve = 1;
        rerequests = 0;
        for (int k = 0; k < 5; k++) seqs[k] = new_req(stores && k % 2 == 1, 0, ln, 2, k == 4 ? 8'h0f : 8'hff);
        for (int k = 0; k < 40; k++) step();
        check(lines.exists(ln) && lines[ln].active && ldq.size() + stq.size() == 0,
              $sformatf("%s: five requests parked in one entry", name));
        take_kind = kind;
        take_line = 1;
        starve = 0;
        run_until_idle(name, 600);
        check(rerequests == 1 && lines[ln].sends == 2, $sformatf("%s: one new read after the CompAck", name));
        foreach (seqs[k]) check(reqs[seqs[k]].state == Q_DONE, $sformatf("%s: request %0d completes", name, k));
        take_kind = 0;
        take_line = 0;
        p_fail = 10;
    endtask

    // Random traffic on a few crowded sets
    // With hold set, the home holds every write-back acknowledgment for 120
    // of every 300 cycles, so evictions wait for an entry while hits are aimed
    // at their lines.
    task automatic test_random(input int seed, input int count, input bit tx = 0, input bit hold = 0);
        int sent = 0;
        void'($urandom(seed));
        if (tx) $display("random seed %0d: %0d requests, transactional with aborts and lost copies", seed, count);
        else if (hold) $display("random seed %0d: %0d requests, write-back acknowledgments held in bursts", seed, count);
        else $display("random seed %0d: %0d requests", seed, count);
        aim_drain = hold;
        reset_model();
        do_reset();
        aborts_seen = 0;
        copies_lost = 0;
        for (int s = 30; s < 33; s++) begin
            for (int k = 0; k < 6; k++) preload(s, 800 + k * 3 + s, $urandom_range(1), $urandom_range(3) == 0, $urandom_range(1));
        end
        while (sent < count) begin
            if (ldq.size() + stq.size() < 6 && $urandom_range(99) < 40) begin
                int s = $urandom_range(30, 32);
                bit [LINE_W-1:0] ln = mkline(s, 800 + $urandom_range(0, 20));
                bit is_tx = tx && $urandom_range(1);
                if (new_req($urandom_range(2) == 0, is_tx, ln, $urandom_range(7), 8'($urandom_range(1, 255))) >= 0) sent++;
            end
            starve = (cycle % 200) > 180;
            if (hold) hold_wb_ack = (cycle % 300) >= 150 && (cycle % 300) < 270;
            step();
            if (sent % 100 == 0 && sent > 0 && ldq.size() + stq.size() == 0) $display("  random: %0d requests issued", sent);
        end
        starve = 0;
        hold_wb_ack = 0;
        aim_drain = 0;
        p_abort = 0;
        p_lose = 0;
        run_until_idle($sformatf("random seed %0d", seed), 4000);

        // Report the races the transactional run reached
        if (tx) begin
            $display("random seed %0d: %0d abort points, %0d shared copies lost", seed, aborts_seen, copies_lost);
            check(aborts_seen > 0 && copies_lost > 0, $sformatf("random seed %0d: aborts and lost copies reached", seed));
        end
    endtask

    // Round robin past a request the wbuf keeps cancelling
    task automatic test_request_fairness();
        bit [LINE_W-1:0] held = mkline(40, 900);
        bit [LINE_W-1:0] first = mkline(40, 1000);
        bit [LINE_W-1:0] waiting[MSHRS-1];
        int wait_cycles[MSHRS-1];
        int bound = 2 * MSHRS;
        int release_cycle;
        int worst = 0;
        int unsent = 0;
        int descents;
        int n = 0;
        bit in_wbuf = 0;
        $display("request_fairness: %0d misses wait beside a request the wbuf cancels", MSHRS - 1);
        reset_model();
        do_reset();
        open_grants();
        hold_wb_ack = 1;

        // Evict the dirty held line and keep its WriteBack in the wbuf
        for (int w = 0; w < WAYS; w++) preload(40, 900 + w, 1, 0, 1);
        void'(new_req(0, 0, first, 0, 8'hff));
        while (!all_done() && n < 400) begin
            step();
            n++;
        end
        for (int k = 0; k < 8; k++) step();
        for (int i = 0; i < WBUF; i++) if (wbx[i].busy && wbx[i].line == held) in_wbuf = 1;
        check(all_done() && in_wbuf, "request_fairness: held line evicted into the wbuf");
        $display("request_fairness: held line %h in the wbuf after %0d cycles", held, n);

        // Park the held line first, so it takes entry 0
        starve = 1;
        void'(new_req(0, 0, held, 0, 8'hff));
        n = 0;
        while (!(lines.exists(held) && lines[held].active) && n < 100) begin
            step();
            n++;
        end
        check(lines.exists(held) && lines[held].active, "request_fairness: held line parked");

        // Fill every other entry with a miss to a free set
        for (int k = 0; k < MSHRS - 1; k++) begin
            waiting[k] = mkline(41 + k, 1100 + k);
            wait_cycles[k] = -1;
            void'(new_req(0, 0, waiting[k], 0, 8'hff));
        end
        n = 0;
        while (ldq.size() > 0 && n < 400) begin
            step();
            n++;
        end
        check(ldq.size() == 0, "request_fairness: every miss parked");

        // Give victim choice and tag writes time to finish
        for (int k = 0; k < 200; k++) step();
        $display("request_fairness: %0d entries waiting, releasing the request channel", MSHRS);

        // Open the request channel and time every waiting miss
        // The held request is cancelled on every pick, so each pick lasts two cycles
        // and MSHRS picks after the release reach every other entry.
        starve = 0;
        release_cycle = cycle + 1;
        sent_order.delete();
        record_order = 1;
        for (int k = 0; k < 2 * bound; k++) begin
            step();
            for (int m = 0; m < MSHRS - 1; m++) begin
                if (wait_cycles[m] < 0 && lines[waiting[m]].sent) wait_cycles[m] = cycle - release_cycle;
            end
        end
        record_order = 0;

        // Check round-robin order, every waiting entry was ready at the release
        descents = 0;
        for (int k = 1; k < sent_order.size(); k++) if (sent_order[k] < sent_order[k-1]) descents++;
        check(sent_order.size() == MSHRS - 1 && descents <= 1,
              $sformatf("request_fairness: %0d requests sent in round-robin order of their IDs (%0d wraps)",
                        sent_order.size(), descents));

        // Check the bound
        for (int m = 0; m < MSHRS - 1; m++) begin
            check(wait_cycles[m] >= 0 && wait_cycles[m] <= bound,
                  $sformatf("request_fairness: line %h sent within %0d cycles of the release (waited %0d)",
                            waiting[m], bound, wait_cycles[m]));
            if (wait_cycles[m] < 0) unsent++;
            else if (wait_cycles[m] > worst) worst = wait_cycles[m];
        end
        $display("request_fairness: longest wait %0d cycles, bound %0d, %0d never sent", worst, bound, unsent);

        // Drain the wbuf so the held line can go
        hold_wb_ack = 0;
        run_until_idle("request_fairness", 1000);
        default_grants();
    endtask

    // Cycles from the park of a load miss to its request
    task automatic time_miss(input bit [LINE_W-1:0] ln, output int cycles);
        int seq = new_req(0, 0, ln, 0, 8'hff);
        int parked = -1;
        int n = 0;
        while (!(lines.exists(ln) && lines[ln].sent) && n < 200) begin
            step();
            if (parked < 0 && reqs[seq].state != Q_WAIT) parked = cycle;
            n++;
        end
        cycles = (parked >= 0 && lines.exists(ln) && lines[ln].sent) ? cycle - parked : -1;
    endtask

    function automatic int wbuf_open();
        int n = 0;
        for (int i = 0; i < WBUF; i++) if (wbx[i].busy) n++;
        return n;
    endfunction

    // Misses to free ways pass an eviction that waits for a wbuf entry
    // Seven dirty victims take every entry but the last, which no eviction
    // takes, and an eighth waits. A miss to an empty set must then send its
    // request as fast as with an empty wbuf. A second eviction that needs an
    // entry and a miss to the set of the waiting one wait with it, and the
    // waiting eviction's own read leaves before the one of the later miss to
    // its set.
    task automatic test_waiting_eviction();
        bit [LINE_W-1:0] waiting = mkline(77, 1500);
        bit [LINE_W-1:0] same_set = mkline(77, 1501);
        bit [LINE_W-1:0] second = mkline(78, 1500);
        bit [LINE_W-1:0] passing = mkline(79, 1500);
        int empty_cycles;
        int full_cycles;
        int waiting_sent = -1;
        int same_sent = -1;
        int n = 0;
        $display("waiting_eviction: misses to free ways pass an eviction that waits for a wbuf entry");
        reset_model();
        do_reset();
        open_grants();
        p_present = 100;
        for (int s = 70; s < 79; s++) for (int w = 0; w < WAYS; w++) preload(s, 1400 + w, 1, 0, 1);

        // Time a miss to an empty set with the wbuf empty
        time_miss(mkline(90, 1600), empty_cycles);
        run_until_idle("waiting_eviction: empty wbuf", 400);

        // Fill the wbuf up to its last entry
        hold_wb_ack = 1;
        for (int s = 70; s < 77; s++) void'(new_req(0, 0, mkline(s, 1500), 0, 8'hff));
        while (wbuf_open() < WBUF - 1 && n < 400) begin
            step();
            n++;
        end
        for (int k = 0; k < 20; k++) step();
        check(wbuf_open() == WBUF - 1, $sformatf("waiting_eviction: %0d wbuf entries open, expected %0d", wbuf_open(), WBUF - 1));

        // Park a miss whose dirty victim needs an entry
        void'(new_req(0, 0, waiting, 0, 8'hff));
        for (int k = 0; k < 40; k++) step();
        check(lines.exists(waiting) && !lines[waiting].sent && wbuf_open() == WBUF - 1,
              "waiting_eviction: the eviction of set 77 waits and its read is not sent");
        check(ev_drain_valid && int'(ev_drain_set) == 77, "waiting_eviction: the victim of set 77 is drained while it waits");

        // Time a miss to an empty set beside the waiting eviction
        time_miss(mkline(91, 1600), full_cycles);
        $display("waiting_eviction: miss to an empty set sent %0d cycles after it parked, %0d with the wbuf empty",
                 full_cycles, empty_cycles);
        check(full_cycles >= 0 && full_cycles <= empty_cycles,
              $sformatf("waiting_eviction: miss beside the waiting eviction sent after %0d cycles, %0d with the wbuf empty",
                        full_cycles, empty_cycles));

        // A second eviction and a miss to the waiting set wait, a miss to a free way passes them
        void'(new_req(0, 0, second, 0, 8'hff));
        void'(new_req(0, 0, same_set, 0, 8'hff));
        void'(new_req(0, 0, passing, 0, 8'hff));
        for (int k = 0; k < 60; k++) step();
        check(lines.exists(passing) && lines[passing].sent, "waiting_eviction: miss to a free way sent past two waiting ones");
        check(!lines[waiting].sent && !lines[second].sent && !lines[same_set].sent,
              "waiting_eviction: misses that need an entry or the waiting set are not sent");
        check(wbuf_open() == WBUF - 1, "waiting_eviction: no eviction takes the last wbuf entry");

        // Release the acknowledgments, the waiting eviction goes first in its set
        hold_wb_ack = 0;
        n = 0;
        while ((waiting_sent < 0 || same_sent < 0) && n < 600) begin
            step();
            if (waiting_sent < 0 && lines[waiting].sent) waiting_sent = cycle;
            if (same_sent < 0 && lines[same_set].sent) same_sent = cycle;
            n++;
        end
        check(waiting_sent >= 0 && same_sent > waiting_sent,
              $sformatf("waiting_eviction: read of the waiting miss in cycle %0d before the later miss to its set in %0d",
                        waiting_sent, same_sent));
        run_until_idle("waiting_eviction", 800);
        check(m_valid[77][0] && m_tag[0][77][0] == waiting[LINE_W-1:SET_W] && m_valid[77][1] &&
              m_tag[0][77][1] == same_set[LINE_W-1:SET_W], "waiting_eviction: set 77 holds both lines in the order of their misses");
        default_grants();
    endtask

    initial begin
        reset_model();
        do_reset();
        test_merge();
        test_upgrade_mark();
        test_upgrade_lost("upgrade_lost_before_send", 0);
        test_upgrade_lost("upgrade_lost_after_send", 1);
        test_abort();
        test_capacity();
        test_wbuf_order();
        test_line_gone("line_absent_store", 1, 1);
        test_line_gone("line_absent_loads", 1, 0);
        test_line_gone("line_shared_store", 2, 1);
        test_slot_reuse();
        test_sixteen_misses();
        test_random(1, 300);
        test_random(2, 300);
        test_random(3, 300);
        p_abort = 10;
        p_lose = 50;
        test_random(4, 300, 1);
        p_abort = 10;
        p_lose = 50;
        test_random(5, 300, 1);
        test_request_fairness();
        test_waiting_eviction();
        test_random(6, 300, 0, 1);
        p_abort = 10;
        p_lose = 50;
        test_random(7, 300, 1, 1);
        $display("%0d passed, %0d failed", passed, failed);
        if (failed != 0) $fatal(1, "rbh_mshr unit test failed");
        $finish;
    end

    // Watchdog
    initial begin
        #2000000;
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog expired");
    end

endmodule
