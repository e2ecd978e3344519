// Hart turn for a core port
module rbh_port_turn #(
    parameter NUM_HARTS = 1
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [NUM_HARTS-1:0] presenting,
    input  wire                 take,
    output wire [NUM_HARTS-1:0] turn
);

  reg  [NUM_HARTS-1:0] turn_reg;
  wire [NUM_HARTS-1:0] turn_rotated;

  // Rotate to the next hart
  generate
    if (NUM_HARTS > 1) begin : g_rotate
      assign turn_rotated = {turn_reg[NUM_HARTS-2:0], turn_reg[NUM_HARTS-1]};
    end else begin : g_single
      assign turn_rotated = turn_reg;
    end
  endgenerate

  // Pass the turn once the holder transferred or presented nothing
  wire others_wait = |(presenting & ~turn_reg);
  wire holder_done = take || !(|(presenting & turn_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg <= {{(NUM_HARTS - 1) {1'b0}}, 1'b1};
    end else if (others_wait && holder_done) begin
      turn_reg <= turn_rotated;
    end
  end

  assign turn = turn_reg;

endmodule
