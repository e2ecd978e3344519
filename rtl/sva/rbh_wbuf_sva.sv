// Write-back buffer checks
`include "rbh_defs.vh"

module rbh_wbuf_sva #(
    parameter WBUF   = `RBH_WBUF_DEF,
    parameter WBUF_W = $clog2(WBUF),
    parameter CNT_W  = $clog2(WBUF + 1)
) (
    input wire              clk,
    input wire              rst_n,
    input wire [  WBUF-1:0] valid_reg,
    input wire [  WBUF-1:0] data_valid_reg,
    input wire [ CNT_W-1:0] rsv_reg,
    input wire [ CNT_W-1:0] free_count,
    input wire              wb_rsv_req,
    input wire              wb_rsv_ok,
    input wire              wb_rsv_rel,
    input wire              cc_alloc_valid,
    input wire [WBUF_W-1:0] cc_alloc_id,
    input wire              cc_cap_valid,
    input wire              wbe_valid,
    input wire              wbe_ready,
    input wire [WBUF_W-1:0] wbe_id,
    input wire              wbe_cap_valid,
    input wire              wreq_valid,
    input wire [WBUF_W-1:0] wreq_id,
    input wire              wdat_valid,
    input wire [WBUF_W-1:0] wdat_id,
    input wire              wack_valid,
    input wire [WBUF_W-1:0] wack_id,
    input wire              wack_evict,
    input wire [  WBUF-1:0] exp_ack,
    input wire [  WBUF-1:0] exp_evict_ack
);

  // Check the buffer size
  // IDs 16 to 23 name at most eight entries. Below four, the reservations of
  // stores in S0 to S2 can keep a victim from its two unreserved entries.
  if (WBUF < 4 || WBUF > 8) begin : g_size
    $fatal(1, "rbh_wbuf: WBUF must be 4 to 8, not %0d", WBUF);
  end

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> rst_n || (!wreq_valid && !wdat_valid && !wbe_ready && !wb_rsv_ok));

  // Allocation
  a_victim_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) wbe_valid && wbe_ready |-> !valid_reg[wbe_id]);

  a_clean_copy_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) cc_alloc_valid |-> !valid_reg[cc_alloc_id]);

  a_clean_copy_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) cc_alloc_valid |-> rsv_reg != {CNT_W{1'b0}});

  a_two_allocations_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
        cc_alloc_valid && wbe_valid && wbe_ready |-> cc_alloc_id != wbe_id);

  a_reservations_fit :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_reg <= free_count);

  a_release_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
        wb_rsv_rel |-> rsv_reg != {CNT_W{1'b0}} || wb_rsv_req);

  a_one_capture :
  assert property (@(posedge clk) disable iff (!rst_n) !(cc_cap_valid && wbe_cap_valid));

  // Requests and acknowledgments
  a_request_has_data :
  assert property (@(posedge clk) disable iff (!rst_n) wreq_valid |-> data_valid_reg[wreq_id]);

  a_ack_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
        wack_valid |-> (wack_evict ? exp_evict_ack[wack_id] : exp_ack[wack_id]));

  a_ack_after_beats :
  assert property (@(posedge clk) disable iff (!rst_n) wack_valid |-> !(wdat_valid && wdat_id == wack_id));

  a_expect_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) (exp_ack & exp_evict_ack) == {WBUF{1'b0}});

endmodule

bind rbh_wbuf rbh_wbuf_sva #(
    .WBUF(WBUF)
) u_rbh_wbuf_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .valid_reg     (valid_reg),
    .data_valid_reg(data_valid_reg),
    .rsv_reg       (rsv_reg),
    .free_count    (free_count),
    .wb_rsv_req    (wb_rsv_req),
    .wb_rsv_ok     (wb_rsv_ok),
    .wb_rsv_rel    (wb_rsv_rel),
    .cc_alloc_valid(cc_alloc_valid),
    .cc_alloc_id   (cc_alloc_id),
    .cc_cap_valid  (cc_cap_valid),
    .wbe_valid     (wbe_valid),
    .wbe_ready     (wbe_ready),
    .wbe_id        (wbe_id),
    .wbe_cap_valid (wbe_cap_valid),
    .wreq_valid    (wreq_valid),
    .wreq_id       (wreq_id),
    .wdat_valid    (wdat_valid),
    .wdat_id       (wdat_id),
    .wack_valid    (wack_valid),
    .wack_id       (wack_id),
    .wack_evict    (wack_evict),
    .exp_ack       (exp_ack),
    .exp_evict_ack (exp_evict_ack)
);
