// H3 hash
module rbh_h3 #(
    parameter KEY_W  = 38,
    parameter HASH_W = 12
) (
    input  wire [KEY_W*HASH_W-1:0] rows,
    input  wire [       KEY_W-1:0] key,
    output wire [      HASH_W-1:0] hash
);

  reg [HASH_W-1:0] hash_comb;
  integer i;

  // XOR the rows selected by the key bits
  always @* begin
    hash_comb = {HASH_W{1'b0}};
    for (i = 0; i < KEY_W; i = i + 1) begin
      hash_comb = hash_comb ^ (rows[i*HASH_W+:HASH_W] & {HASH_W{key[i]}});
    end
  end

  assign hash = hash_comb;

endmodule
