// Port skid register
module rbh_skid #(
    parameter WIDTH = 1
) (
    input wire clk,
    input wire rst_n,

    input  wire             load,
    input  wire [WIDTH-1:0] load_data,
    output wire             valid,
    output wire [WIDTH-1:0] data
);

  reg             valid_reg;
  reg [WIDTH-1:0] data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= load;
    end
  end

  always @(posedge clk) begin
    if (load) data_reg <= load_data;
  end

  // Empty register reads as zero
  assign valid = valid_reg;
  assign data  = {WIDTH{valid_reg}} & data_reg;

endmodule
