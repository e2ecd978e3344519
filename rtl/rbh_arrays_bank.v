// One data bank
`include "rbh_defs.vh"

module rbh_arrays_bank #(
    parameter SETS  = `RBH_SETS_DEF,
    parameter WAYS  = `RBH_WAYS_DEF,
    parameter SET_W = $clog2(SETS),
    parameter WAY_W = $clog2(WAYS)
) (
    input wire clk,
    input wire rst_n,

    // load read, every way (granted)
    input  wire                        ld_read,
    input  wire [           SET_W-1:0] ld_set,
    output wire [WAYS*`RBH_DATA_W-1:0] ld_rdata,

    // store merge buffer read and write (granted)
    input  wire                   smb_rd_gnt,
    input  wire [      SET_W-1:0] smb_rd_set,
    input  wire [      WAY_W-1:0] smb_rd_way,
    output wire [`RBH_DATA_W-1:0] smb_rdata,
    input  wire                   smb_wr_gnt,
    input  wire [      SET_W-1:0] smb_wr_set,
    input  wire [      WAY_W-1:0] smb_wr_way,
    input  wire [`RBH_DATA_W-1:0] smb_wdata,

    // whole-line read (granted)
    input  wire                   lr_gnt,
    input  wire [      SET_W-1:0] lr_set,
    input  wire [      WAY_W-1:0] lr_way,
    output wire [`RBH_DATA_W-1:0] line_rdata,

    // refill beat write (granted)
    input wire                   rf_write,
    input wire [      SET_W-1:0] rf_set,
    input wire [      WAY_W-1:0] rf_way,
    input wire [`RBH_DATA_W-1:0] rf_wdata
);

  localparam DATA_W = `RBH_DATA_W;
  localparam [WAYS-1:0] WAY_ONE = 1;

  // Decode the granted ways
  wire [WAYS-1:0] lr_here;
  wire [WAYS-1:0] rf_here;
  wire [WAYS-1:0] wr_here;
  wire [WAYS-1:0] rd_here;

  assign lr_here = lr_gnt ? (WAY_ONE << lr_way) : {WAYS{1'b0}};
  assign rf_here = rf_write ? (WAY_ONE << rf_way) : {WAYS{1'b0}};
  assign wr_here = smb_wr_gnt ? (WAY_ONE << smb_wr_way) : {WAYS{1'b0}};
  assign rd_here = smb_rd_gnt ? (WAY_ONE << smb_rd_way) : {WAYS{1'b0}};

  // Build one RAM per way
  wire [WAYS*DATA_W-1:0] way_rdata;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      wire [ SET_W-1:0] macro_addr;
      wire              macro_read;
      wire              macro_write;
      wire [DATA_W-1:0] macro_wdata;

      assign macro_addr = lr_here[way] ? lr_set : rf_here[way] ? rf_set :
                          wr_here[way] ? smb_wr_set : rd_here[way] ? smb_rd_set : ld_set;
      assign macro_read = lr_here[way] | rd_here[way] | ld_read;
      assign macro_write = rf_here[way] | wr_here[way];
      assign macro_wdata = rf_here[way] ? rf_wdata : smb_wdata;

      rbh_ram_sp #(
          .DEPTH(SETS),
          .WIDTH(DATA_W)
      ) u_data_ram (
          .clk  (clk),
          .ce   (macro_read | macro_write),
          .we   (macro_write),
          .addr (macro_addr),
          .wdata(macro_wdata),
          .rdata(way_rdata[way*DATA_W+:DATA_W])
      );
    end
  endgenerate

  // Remember which ways the reads named
  reg [WAY_W-1:0] smb_way_reg;
  reg [WAY_W-1:0] lr_way_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      smb_way_reg <= {WAY_W{1'b0}};
      lr_way_reg  <= {WAY_W{1'b0}};
    end else begin
      smb_way_reg <= smb_rd_way;
      lr_way_reg  <= lr_way;
    end
  end

  // Keep a merge-buffer write that shares its bank with the load
  // The grant gives both one set, and the written macro returns no read data,
  // so the load takes that way's doubleword from this register instead.
  reg              byp_valid_reg;
  reg [ WAY_W-1:0] byp_way_reg;
  reg [DATA_W-1:0] byp_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      byp_valid_reg <= 1'b0;
    end else begin
      byp_valid_reg <= smb_wr_gnt & ld_read;
    end
  end

  always @(posedge clk) begin
    if (smb_wr_gnt & ld_read) begin
      byp_way_reg  <= smb_wr_way;
      byp_data_reg <= smb_wdata;
    end
  end

  // Select the read data by way
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_ld_data
      wire take_byp = byp_valid_reg && (byp_way_reg == way);

      assign ld_rdata[way*DATA_W+:DATA_W] = take_byp ? byp_data_reg : way_rdata[way*DATA_W+:DATA_W];
    end
  endgenerate

  assign smb_rdata  = way_rdata[smb_way_reg*DATA_W+:DATA_W];
  assign line_rdata = way_rdata[lr_way_reg*DATA_W+:DATA_W];

endmodule
