// Unsigned 64 x 64 multiplier with a 128-bit product and four pipeline stages.
`include "vd_defines.vh"

module vd_mul64 (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         flush,       // drops every operand pair in flight
    input  wire         in_valid,
    input  wire [ 63:0] in_a,
    input  wire [ 63:0] in_b,
    output wire         out_valid,
    output wire [127:0] out_product
);

  localparam OPERAND_W = 64;
  localparam DIGITS = OPERAND_W / 2 + 1;  // radix-4 Booth digits of b, with a zero above
  localparam ROW_BITS = OPERAND_W + 1;  // magnitude bits of a row, up to 2a
  localparam ROWS = DIGITS + 1;  // one row per digit and the constant row
  localparam LEVELS = 8;  // 3:2 levels that take 34 rows to 2
  localparam COPIES = 2;  // copies of a, one per group of rows
  localparam GROUP_ROWS = (DIGITS + COPIES - 1) / COPIES;
  localparam PROD_W = 128;
  localparam SECTION_W = 16;
  localparam SECTIONS = PROD_W / SECTION_W;

  // Each row carries its sign inverted above its magnitude, and the constant
  // row takes back 2^65 for every digit modulo 2^128.
  localparam [PROD_W-1:0] SIGN_CONSTANT = 128'h5555_5555_5555_5556_0000_0000_0000_0000;

  function integer rows_after;
    input integer levels;
    integer step;
    begin
      rows_after = ROWS;
      for (step = 0; step < levels; step = step + 1) begin
        rows_after = 2 * (rows_after / 3) + rows_after % 3;
      end
    end
  endfunction

  integer i;
  integer k;
  integer level;

  // VALID CHAIN
  reg valid1_reg;
  reg valid2_reg;
  reg valid3_reg;
  reg valid4_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid1_reg <= 1'b0;
      valid2_reg <= 1'b0;
      valid3_reg <= 1'b0;
      valid4_reg <= 1'b0;
    end else begin
      valid1_reg <= in_valid;
      valid2_reg <= valid1_reg;
      valid3_reg <= valid2_reg;
      valid4_reg <= valid3_reg;
    end
  end

  // BOOTH DIGITS
  reg [OPERAND_W+2:0] b_wide;  // b with a zero below and two above
  reg [   DIGITS-1:0] digit_neg;
  reg [   DIGITS-1:0] digit_one;
  reg [   DIGITS-1:0] digit_two;

  always @(*) begin
    b_wide = {2'b00, in_b, 1'b0};
    for (k = 0; k < DIGITS; k = k + 1) begin
      digit_neg[k] = b_wide[2*k+2];
      digit_one[k] = b_wide[2*k+1] ^ b_wide[2*k];
      digit_two[k] = (b_wide[2*k+2] && !b_wide[2*k+1] && !b_wide[2*k]) ||
          (!b_wide[2*k+2] && b_wide[2*k+1] && b_wide[2*k]);
    end
  end

  // STAGE 1 OPERAND COPIES
  // Each group of rows reads its own copy of a, and the low and high halves
  // of every row read their own copy of the digit, so no flop drives more
  // than about 35 partial product bits. The block is marked keep because
  // synthesis would otherwise join the equal copies again.
  reg [OPERAND_W-1:0] a_copy_reg  [0:COPIES-1];
  reg [   DIGITS-1:0] neg_copy_reg[       0:1];
  reg [   DIGITS-1:0] one_copy_reg[       0:1];
  reg [   DIGITS-1:0] two_copy_reg[       0:1];

  (* keep *)
  always @(posedge clk) begin
    if (in_valid) begin
      for (i = 0; i < COPIES; i = i + 1) begin
        a_copy_reg[i] <= in_a;
      end
      for (i = 0; i < 2; i = i + 1) begin
        neg_copy_reg[i] <= digit_neg;
        one_copy_reg[i] <= digit_one;
        two_copy_reg[i] <= digit_two;
      end
    end
  end

  // STAGE 2 PARTIAL PRODUCTS
  // Digit k gives a row at bit 2k, inverted for a negative digit. The +1 of
  // that negation goes into the free low bits of row k+1. The top digit is
  // never negative, because b is unsigned.
  reg [   PROD_W-1:0] tree                                     [0:ROWS-1];
  reg [   PROD_W-1:0] row_sum;
  reg [   PROD_W-1:0] row_carry;
  reg [OPERAND_W+1:0] a_wide;  // a with a zero below and above
  reg                 half;

  always @(*) begin
    for (k = 0; k < DIGITS; k = k + 1) begin
      a_wide  = {1'b0, a_copy_reg[k/GROUP_ROWS], 1'b0};
      tree[k] = {PROD_W{1'b0}};
      for (i = 0; i < ROW_BITS; i = i + 1) begin
        half = (i >= ROW_BITS / 2);
        if (2 * k + i < PROD_W) begin
          tree[k][2*k+i] = ((one_copy_reg[half][k] && a_wide[i+1]) ||
                            (two_copy_reg[half][k] && a_wide[i])) ^ neg_copy_reg[half][k];
        end
      end
      if (2 * k + ROW_BITS < PROD_W) begin
        tree[k][2*k+ROW_BITS] = !neg_copy_reg[1][k];
      end
      if (k > 0) begin
        tree[k][2*k-2] = neg_copy_reg[0][k-1];
      end
    end
    tree[DIGITS] = SIGN_CONSTANT;

    // carry-save tree
    for (level = 0; level < LEVELS; level = level + 1) begin
      for (k = 0; k < ROWS / 3; k = k + 1) begin
        if (3 * k + 2 < rows_after(level)) begin
          row_sum = tree[3*k] ^ tree[3*k+1] ^ tree[3*k+2];
          row_carry = ((tree[3*k] & tree[3*k+1]) | (tree[3*k] & tree[3*k+2]) |
                       (tree[3*k+1] & tree[3*k+2])) << 1;
          tree[2*k] = row_sum;
          tree[2*k+1] = row_carry;
        end
      end
      for (k = 0; k < 2; k = k + 1) begin
        if (k < rows_after(level) % 3) begin
          tree[2*(rows_after(level)/3)+k] = tree[3*(rows_after(level)/3)+k];
        end
      end
    end
  end

  reg [PROD_W-1:0] sum_reg;
  reg [PROD_W-1:0] carry_reg;

  always @(posedge clk) begin
    if (valid1_reg) begin
      sum_reg   <= tree[0];
      carry_reg <= tree[1];
    end
  end

  // SECTION SUMS
  // Each 16-bit section is added for both carry-ins, so the last stage only selects.
  reg [SECTION_W:0] section_plain_reg[0:SECTIONS-1];  // carry-in 0
  reg [SECTION_W:0] section_inc_reg  [0:SECTIONS-1];  // carry-in 1

  always @(posedge clk) begin
    if (valid2_reg) begin
      for (i = 0; i < SECTIONS; i = i + 1) begin
        section_plain_reg[i] <= {1'b0, sum_reg[SECTION_W*i+:SECTION_W]} +
            {1'b0, carry_reg[SECTION_W*i+:SECTION_W]};
        section_inc_reg[i] <= {1'b0, sum_reg[SECTION_W*i+:SECTION_W]} +
            {1'b0, carry_reg[SECTION_W*i+:SECTION_W]} + {{SECTION_W{1'b0}}, 1'b1};
      end
    end
  end

  // STAGE 4 CARRY SELECT
  reg [PROD_W-1:0] product_reg;
  reg [PROD_W-1:0] product_next;
  reg              carry_in;

  always @(*) begin
    carry_in = 1'b0;
    for (i = 0; i < SECTIONS; i = i + 1) begin
      if (carry_in) begin
        product_next[SECTION_W*i+:SECTION_W] = section_inc_reg[i][SECTION_W-1:0];
        carry_in = section_inc_reg[i][SECTION_W];
      end else begin
        product_next[SECTION_W*i+:SECTION_W] = section_plain_reg[i][SECTION_W-1:0];
        carry_in = section_plain_reg[i][SECTION_W];
      end
    end
  end

  always @(posedge clk) begin
    if (valid3_reg) begin
      product_reg <= product_next;
    end
  end

  assign out_valid   = valid4_reg;
  assign out_product = product_reg;

endmodule
