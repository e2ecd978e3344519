// ASAP7 fakeram simulation models

module fakeram7_128x64 (
    output reg  [63:0] rd_out,
    input  wire [ 6:0] addr_in,
    input  wire        we_in,
    input  wire [63:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

  reg [63:0] mem[0:127];
  integer i;

  // Corrupt every word on an unknown enable or address, as a real macro may
  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in === 1'b1 && (^{we_in, addr_in} === 1'bx))) begin
      for (i = 0; i < 128; i = i + 1) begin
        mem[i] <= 64'bx;
      end
      rd_out <= 64'bx;
    end else if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end
  end

endmodule

module fakeram7_256x32 (
    output reg  [31:0] rd_out,
    input  wire [ 7:0] addr_in,
    input  wire        we_in,
    input  wire [31:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

  reg [31:0] mem[0:255];
  integer i;

  // Corrupt every word on an unknown enable or address
  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in === 1'b1 && (^{we_in, addr_in} === 1'bx))) begin
      for (i = 0; i < 256; i = i + 1) begin
        mem[i] <= 32'bx;
      end
      rd_out <= 32'bx;
    end else if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end
  end

endmodule
