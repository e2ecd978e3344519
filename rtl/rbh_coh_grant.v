// Receiver credit grants
module rbh_coh_grant #(
    parameter CREDITS = 4,
    parameter CNT_W   = $clog2(CREDITS + 1) + 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [      1:0] returned,
    input  wire             taken,
    output wire             crd,
    output wire [CNT_W-1:0] held
);

  reg  [CNT_W-1:0] owed_reg;
  reg  [CNT_W-1:0] held_reg;
  wire [CNT_W-1:0] owed_next;
  wire             grant;

  // Grant one credit per cycle while any is owed
  // The grant is gated by rst_n rather than registered, so the first pulse
  // falls in the first cycle after reset.
  assign grant    = rst_n & (owed_reg != {CNT_W{1'b0}});
  assign owed_next = owed_reg + {{(CNT_W - 2) {1'b0}}, returned} -
      {{(CNT_W - 1) {1'b0}}, grant};

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg <= CREDITS[CNT_W-1:0];
    end else begin
      owed_reg <= owed_next;
    end
  end

  // Track credits the sender holds
  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= {CNT_W{1'b0}};
    end else if (grant && !taken) begin
      held_reg <= held_reg + 1'b1;
    end else if (!grant && taken) begin
      held_reg <= held_reg - 1'b1;
    end
  end

  assign crd  = grant;
  assign held = held_reg;

endmodule
