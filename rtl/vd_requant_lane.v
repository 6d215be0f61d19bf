// One requantizer lane taking an INT32 value to a clamped INT8.
`include "vd_defines.vh"

module vd_requant_lane (
    input  wire        clk,
    input  wire [31:0] acc,
    input  wire [31:0] mult,   // effective multiplier
    input  wire [ 4:0] shift,
    output wire [ 7:0] q,
    output wire        sat     // value before clamping outside -128 to 127
);

  localparam W = 32;
  localparam SHIFT_W = 5;
  localparam BYTE_W = 8;
  localparam [BYTE_W-1:0] INT8_MAX = 8'h7f;
  localparam [BYTE_W-1:0] INT8_MIN = 8'h80;

  // DOUBLING HIGH MULTIPLY
  wire [W-1:0] value;

  vd_srdhm u_srdhm (
      .clk   (clk),
      .a     (acc),
      .b     (mult),
      .result(value)
  );

  reg [SHIFT_W-1:0] shift1_reg;
  reg [SHIFT_W-1:0] shift2_reg;

  always @(posedge clk) begin
    shift1_reg <= shift;
    shift2_reg <= shift1_reg;
  end

  // ROUNDING SHIFT
  // The remainder exceeds its threshold exactly when its top bit is set and,
  // for a negative value, some lower bit too, which needs no add or compare.
  wire [W-1:0] mask;
  wire         half_bit;
  wire         below_half;
  wire         round_up;
  wire [W-1:0] shifted;

  assign mask       = ~({W{1'b1}} << shift2_reg);
  assign half_bit   = |(value & mask & ~(mask >> 1));
  assign below_half = |(value & (mask >> 1));
  assign round_up   = half_bit && (!value[W-1] || below_half);
  assign shifted    = $signed(value) >>> shift2_reg;

  // CLAMP
  // Saturation is decided on the shifted value with the rounding increment
  // folded into the compares, so only the low byte is incremented.
  wire at_max;  // shifted is 127
  wire at_below_min;  // shifted is -129
  wire over;
  wire under;

  assign at_max = (shifted[W-2:BYTE_W-1] == {(W - BYTE_W) {1'b0}}) && (&shifted[BYTE_W-2:0]);
  assign at_below_min = (&shifted[W-2:BYTE_W]) && !shifted[BYTE_W-1] && (&shifted[BYTE_W-2:0]);
  assign over = !shifted[W-1] && ((|shifted[W-2:BYTE_W-1]) || (at_max && round_up));
  assign under = shifted[W-1] && !(&shifted[W-2:BYTE_W-1]) && !(at_below_min && round_up);

  reg [BYTE_W-1:0] q_reg;
  reg              sat_reg;

  always @(posedge clk) begin
    q_reg   <= over ? INT8_MAX : (under ? INT8_MIN : shifted[BYTE_W-1:0] + {7'd0, round_up});
    sat_reg <= over || under;
  end

  assign q   = q_reg;
  assign sat = sat_reg;

endmodule
