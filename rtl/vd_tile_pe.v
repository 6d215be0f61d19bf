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
  reg  [ACC_W-1:0] acc_reg;
  reg  [ACC_W-1:0] shadow_reg;
  wire [ACC_W-1:0] product_ext = {{(ACC_W - 16) {product_reg[15]}}, product_reg};

  // The finished sum moves to the shadow in the cycle the next pass's first product arrives.
  always @(posedge clk) begin
    acc_reg <= start_mul_reg ? product_ext : acc_reg + product_ext;
    if (capture_mul_reg) begin
      shadow_reg <= acc_reg;
    end
  end

  assign result = shadow_reg;

endmodule
