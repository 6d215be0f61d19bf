// One multiply-accumulate cell of the interaction array.
module vd_tile_pe #(
    parameter ACC_W = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [      7:0] row_in,
    input  wire [      7:0] col_in,
    input  wire             start_in,
    input  wire             capture_in,
    output wire [      7:0] row_out,
    output wire [      7:0] col_out,
    output wire             start_out,
    output wire             capture_out,
    output wire [ACC_W-1:0] result
);

  // OPERANDS
  reg [7:0] row_reg;
  reg [7:0] col_reg;
  reg       start_reg;
  reg       capture_reg;

  always @(posedge clk) begin
    row_reg <= row_in;
    col_reg <= col_in;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      start_reg   <= 1'b0;
      capture_reg <= 1'b0;
    end else begin
      start_reg   <= start_in;
      capture_reg <= capture_in;
    end
  end

  assign row_out     = row_reg;
  assign col_out     = col_reg;
  assign start_out   = start_reg;
  assign capture_out = capture_reg;

  // MULTIPLY
  reg signed [15:0] product_reg;
  reg               start_mul_reg;
  reg               capture_mul_reg;

  always @(posedge clk) begin
    product_reg <= $signed(row_reg) * $signed(col_reg);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      start_mul_reg   <= 1'b0;
      capture_mul_reg <= 1'b0;
    end else begin
      start_mul_reg   <= start_reg;
      capture_mul_reg <= capture_reg;
    end
  end

  // ACCUMULATE
  // The sum is kept as a 16-bit low half and a high half that takes the low half's carry and
  // the product's sign one cycle later, so no stage holds more than a 16-bit add behind the
  // start select. The shadow folds the pending carry and sign in when it captures.
  localparam HIGH_W = ACC_W - 16;

  reg  [      15:0] low_reg;
  reg  [HIGH_W-1:0] high_reg;
  reg               carry_reg;
  reg               sign_reg;
  reg  [ ACC_W-1:0] shadow_reg;
  wire [      15:0] low_base = start_mul_reg ? 16'd0 : low_reg;
  wire [      16:0] low_sum = {1'b0, low_base} + {1'b0, product_reg};
  wire [HIGH_W-1:0] high_sum = high_reg + {HIGH_W{sign_reg}} + {{(HIGH_W - 1) {1'b0}}, carry_reg};

  always @(posedge clk) begin
    low_reg   <= low_sum[15:0];
    carry_reg <= low_sum[16];
    sign_reg  <= product_reg[15];
    high_reg  <= start_mul_reg ? {HIGH_W{1'b0}} : high_sum;
    if (capture_mul_reg) begin
      shadow_reg <= {high_sum, low_reg};
    end
  end

  assign result = shadow_reg;

endmodule
