// Single-port RAM wrapper

module rbh_ram_sp #(
    parameter DEPTH  = 128,
    parameter WIDTH  = 64,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifdef RBH_SYNTH_MACROS
  localparam USE_MACROS = 1;
`else
  localparam USE_MACROS = 0;
`endif
  localparam USE_128X64 = USE_MACROS && DEPTH == 128 && WIDTH == 64;
  localparam USE_256X32 = USE_MACROS && DEPTH == 128 && WIDTH <= 32;

  generate
    if (USE_128X64) begin : g_macro_128x64
`ifdef RBH_SYNTH_MACROS
      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
`endif
    end else if (USE_256X32) begin : g_macro_256x32
`ifdef RBH_SYNTH_MACROS
      localparam MACRO_W = 32;

      wire [MACRO_W-1:0] macro_wdata;
      wire [MACRO_W-1:0] macro_rdata;

      // Pad the data to the macro width
      assign macro_wdata[WIDTH-1:0] = wdata;
      if (WIDTH < MACRO_W) begin : g_pad
        assign macro_wdata[MACRO_W-1:WIDTH] = {(MACRO_W - WIDTH) {1'b0}};
      end

      // Use the lower 128 words only
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in({1'b0, addr}),
          .wd_in  (macro_wdata),
          .rd_out (macro_rdata)
      );

      assign rdata = macro_rdata[WIDTH-1:0];
`endif
    end else begin : g_model
      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // Read before write, as the macros do
      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            mem[addr] <= wdata;
          end
          rdata_reg <= mem[addr];
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
