// Sender credit counter
module rbh_credit #(
    parameter CNT_W = 4
) (
    input  wire clk,
    input  wire rst_n,
    input  wire crd,
    input  wire spend,
    output wire avail
);

  reg [CNT_W-1:0] count_reg;

  // Count grants in and messages out
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {CNT_W{1'b0}};
    end else if (crd && !spend) begin
      count_reg <= count_reg + 1'b1;
    end else if (!crd && spend) begin
      count_reg <= count_reg - 1'b1;
    end
  end

  assign avail = (count_reg != {CNT_W{1'b0}});

endmodule
