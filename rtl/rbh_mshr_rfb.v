// MSHR refill buffer and fill stage
`include "rbh_defs.vh"

module rbh_mshr_rfb #(
    parameter NUM_HARTS = 1,
    parameter SETS      = `RBH_SETS_DEF,
    parameter WAYS      = `RBH_WAYS_DEF,
    parameter MSHRS     = `RBH_MSHRS_DEF,
    parameter RFB_BEATS = `RBH_RFB_BEATS_DEF,
    parameter SET_W     = $clog2(SETS),
    parameter WAY_W     = $clog2(WAYS),
    parameter MSHR_W    = $clog2(MSHRS)
) (
    input wire clk,
    input wire rst_n,

    // beats from the coherence engine
    input  wire                   rfd_valid,
    input  wire [     MSHR_W-1:0] rfd_id,
    input  wire                   rfd_beat,
    input  wire [`RBH_BEAT_W-1:0] rfd_data,
    output wire                   rfd_release,

    // entry state
    input wire [MSHRS*`RBH_LINE_W-1:0] entry_line,
    input wire [      MSHRS*WAY_W-1:0] entry_way,
    input wire [            MSHRS-1:0] entry_tags_ok,
    input wire [            MSHRS-1:0] entry_unique,

    // bank writes
    output wire                   rf_req,
    output wire                   rf_beat,
    output wire [      SET_W-1:0] rf_set,
    output wire [      WAY_W-1:0] rf_way,
    output wire [`RBH_BEAT_W-1:0] rf_wdata,
    input  wire                   rf_gnt,

    // signature lookup and fill
    output wire                   sfq_valid,
    output wire [`RBH_LINE_W-1:0] sfq_line,
    input  wire [  NUM_HARTS-1:0] sfq_hit,
    input  wire [  NUM_HARTS-1:0] tx_active,
    output wire                   fill_upd_valid,
    output wire                   fill_upd_unique,
    output wire [      SET_W-1:0] fill_upd_set,
    output wire [      WAY_W-1:0] fill_upd_way,
    output wire [  NUM_HARTS-1:0] fill_upd_rset,
    output wire                   fill_done,
    output wire [     MSHR_W-1:0] fill_id,

    // occupancy for checks
    output wire [$clog2(RFB_BEATS+1)-1:0] rfb_count
);

  localparam LINE_W = `RBH_LINE_W;
  localparam PTR_W = (RFB_BEATS > 1) ? $clog2(RFB_BEATS) : 1;
  localparam CNT_W = $clog2(RFB_BEATS + 1);
  localparam integer LAST = RFB_BEATS - 1;

  reg [`RBH_BEAT_W-1:0] data_mem[0:RFB_BEATS-1];
  reg [MSHR_W-1:0] id_mem[0:RFB_BEATS-1];
  reg beat_mem[0:RFB_BEATS-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [CNT_W-1:0] count_reg;
  reg fill_valid_reg;
  reg [MSHR_W-1:0] fill_id_reg;

  wire [MSHR_W-1:0] head_id = id_mem[rd_ptr_reg];
  wire head_beat = beat_mem[rd_ptr_reg];
  wire head_valid = count_reg != {CNT_W{1'b0}};

  // Hold the last beat until every tag copy holds the new tag
  wire head_ready = head_valid && (!head_beat || entry_tags_ok[head_id]);
  wire pop = head_ready && rf_gnt;

  // Advance a pointer with wrap
  function [PTR_W-1:0] ptr_inc;
    input [PTR_W-1:0] ptr;
    begin
      if (ptr == LAST[PTR_W-1:0]) begin
        ptr_inc = {PTR_W{1'b0}};
      end else begin
        ptr_inc = ptr + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
    end
  endfunction

  // Beat FIFO
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else begin
      if (rfd_valid) begin
        wr_ptr_reg <= ptr_inc(wr_ptr_reg);
      end
      if (pop) begin
        rd_ptr_reg <= ptr_inc(rd_ptr_reg);
      end
      count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, rfd_valid} - {{(CNT_W - 1) {1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (rfd_valid) begin
      data_mem[wr_ptr_reg] <= rfd_data;
      id_mem[wr_ptr_reg]   <= rfd_id;
      beat_mem[wr_ptr_reg] <= rfd_beat;
    end
  end

  // Fill stage, one cycle after the last beat is written
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_valid_reg <= 1'b0;
    end else begin
      fill_valid_reg <= pop && head_beat;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      fill_id_reg <= head_id;
    end
  end

  assign rfd_release     = pop;
  assign rf_req          = head_ready;
  assign rf_beat         = head_beat;
  assign rf_set          = entry_line[head_id*LINE_W+:SET_W];
  assign rf_way          = entry_way[head_id*WAY_W+:WAY_W];
  assign rf_wdata        = data_mem[rd_ptr_reg];

  assign sfq_valid       = pop && head_beat;
  assign sfq_line        = entry_line[head_id*LINE_W+:LINE_W];

  assign fill_upd_valid  = fill_valid_reg;
  assign fill_upd_unique = entry_unique[fill_id_reg];
  assign fill_upd_set    = entry_line[fill_id_reg*LINE_W+:SET_W];
  assign fill_upd_way    = entry_way[fill_id_reg*WAY_W+:WAY_W];
  assign fill_upd_rset   = fill_valid_reg ? (sfq_hit & tx_active) : {NUM_HARTS{1'b0}};
  assign fill_done       = fill_valid_reg;
  assign fill_id         = fill_id_reg;
  assign rfb_count       = count_reg;

endmodule
