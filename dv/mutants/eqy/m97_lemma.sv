// The rounding add of the pool's dequantization before and after mutant 97.
module m97_lemma (
    input  wire [31:0] high,
    input  wire        carry_in,
    output wire        same
);

  localparam HIGH_W = 32;
  localparam FIXED_W = 32;

  reg [FIXED_W-1:0] gold;
  reg [FIXED_W-1:0] gate;

  always @(*) begin
    gold = high + {{(HIGH_W - 1) {1'b0}}, carry_in};
    gate = high + {{(HIGH_W + 1) {1'b0}}, carry_in};
  end

  assign same = (gold == gate);

endmodule
