// Saturating rounding doubling high multiply of two INT32 values.
`include "vd_defines.vh"

module vd_srdhm (
    input  wire        clk,
    input  wire [31:0] a,
    input  wire [31:0] b,
    output wire [31:0] result  // of the operands two cycles earlier
);

  localparam W = 32;
  localparam DIGITS = W / 2;  // radix-4 Booth digits of b
  localparam ROW_W = 64;  // product bits 62:0, moved up one bit
  localparam ROWS = DIGITS + 1;  // one row per digit and the constant row
  localparam LEVELS = 6;  // 3:2 levels that take 17 rows to 2
  localparam SECTION_W = 8;
  localparam SECTIONS = ROW_W / SECTION_W;
  localparam LOW_SECTIONS = SECTIONS / 2;
  localparam HIGH_SECTIONS = SECTIONS - LOW_SECTIONS;
  localparam [W-1:0] INT32_MIN = 32'h8000_0000;
  localparam [W-1:0] INT32_MAX = 32'h7fff_ffff;

  // Each row carries its sign inverted at bit 32, and the constant row takes
  // back 2^32 for every digit (-0x5555_5555 * 2^32) modulo 2^64.
  localparam [ROW_W-1:0] SIGN_CONSTANT = 64'haaaa_aaab_0000_0000;
  localparam [ROW_W-1:0] NUDGE = 64'h0000_0000_4000_0000;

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

  integer              i;
  integer              k;
  integer              level;

  // STAGE 1 OPERANDS AND BOOTH DIGITS
  reg     [       W:0] b_low;  // b with a zero below bit 0
  reg     [DIGITS-1:0] digit_neg;
  reg     [DIGITS-1:0] digit_one;
  reg     [DIGITS-1:0] digit_two;

  always @(*) begin
    b_low = {b, 1'b0};
    for (k = 0; k < DIGITS; k = k + 1) begin
      digit_neg[k] = b_low[2*k+2];
      digit_one[k] = b_low[2*k+1] ^ b_low[2*k];
      digit_two[k] = (b_low[2*k+2] && !b_low[2*k+1] && !b_low[2*k]) ||
          (!b_low[2*k+2] && b_low[2*k+1] && b_low[2*k]);
    end
  end

  // The block is marked keep so that synthesis does not join the operand
  // registers of lanes that share a multiplier, which would bring back the
  // fan-out that this stage removes.
  reg [     W-1:0] a_reg;
  reg [DIGITS-1:0] neg_reg;  // digit is negative
  reg [DIGITS-1:0] one_reg;  // magnitude 1
  reg [DIGITS-1:0] two_reg;  // magnitude 2
  reg              special_reg;  // both operands are INT32_MIN

  (* keep *)
  always @(posedge clk) begin
    a_reg       <= a;
    neg_reg     <= digit_neg;
    one_reg     <= digit_one;
    two_reg     <= digit_two;
    special_reg <= (a == INT32_MIN) && (b == INT32_MIN);
  end

  // STAGE 2 PARTIAL PRODUCTS
  // Digit k gives a 33-bit row at bit 2k, inverted for a negative digit. The
  // +1 of that negation goes into the free low bits of row k+1, and the one
  // of the last digit rides in the constant row beside the rounding nudge.
  // Moving everything up one bit puts result bit 0 at bit 32, the start of a
  // section.
  reg [ROW_W-1:0] tree                                 [0:ROWS-1];
  reg [ROW_W-1:0] row_sum;
  reg [ROW_W-1:0] row_carry;
  reg [      W:0] a_wide;  // a with a zero below bit 0

  always @(*) begin
    a_wide = {a_reg, 1'b0};
    for (k = 0; k < DIGITS; k = k + 1) begin
      tree[k] = {ROW_W{1'b0}};
      for (i = 0; i < W; i = i + 1) begin
        tree[k][2*k+i+1] = ((one_reg[k] && a_wide[i+1]) || (two_reg[k] && a_wide[i])) ^ neg_reg[k];
      end
      tree[k][2*k+W+1] = !(((one_reg[k] || two_reg[k]) && a_reg[W-1]) ^ neg_reg[k]);
      if (k > 0) begin
        tree[k][2*k-1] = neg_reg[k-1];
      end
    end
    tree[DIGITS] = (SIGN_CONSTANT | (neg_reg[DIGITS-1] ? NUDGE << 1 : NUDGE)) << 1;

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

  // STAGE 2 SECTION SUMS
  // Each section keeps its sum without carry-in, its carry out and whether it
  // passes a carry through (all bits of the two rows differ). Below the
  // result only the carries are kept.
  reg [SECTIONS*(SECTION_W+1)-1:0] section_sum;
  reg [              SECTIONS-1:0] section_pass;

  always @(*) begin
    for (k = 0; k < SECTIONS; k = k + 1) begin
      section_sum[(SECTION_W+1)*k+:SECTION_W+1] = {1'b0, tree[0][SECTION_W*k+:SECTION_W]} +
          {1'b0, tree[1][SECTION_W*k+:SECTION_W]};
      section_pass[k] = &(tree[0][SECTION_W*k+:SECTION_W] ^ tree[1][SECTION_W*k+:SECTION_W]);
    end
  end

  reg [HIGH_SECTIONS*SECTION_W-1:0] high_sum_reg;
  reg [               SECTIONS-1:0] carry_out_reg;
  reg [               SECTIONS-1:0] pass_reg;
  reg                               special2_reg;

  always @(posedge clk) begin
    for (k = 0; k < SECTIONS; k = k + 1) begin
      carry_out_reg[k] <= section_sum[(SECTION_W+1)*k+SECTION_W];
      if (k >= LOW_SECTIONS) begin
        high_sum_reg[SECTION_W*(k-LOW_SECTIONS)+:SECTION_W] <=
            section_sum[(SECTION_W+1)*k+:SECTION_W];
      end
    end
    pass_reg     <= section_pass;
    special2_reg <= special_reg;
  end

  // CARRY INCREMENT
  reg [W-1:0] high_bits;
  reg         carry;

  always @(*) begin
    carry = 1'b0;
    for (k = 0; k < SECTIONS; k = k + 1) begin
      if (k >= LOW_SECTIONS) begin
        high_bits[SECTION_W*(k-LOW_SECTIONS)+:SECTION_W] =
            high_sum_reg[SECTION_W*(k-LOW_SECTIONS)+:SECTION_W] + {{(SECTION_W - 1) {1'b0}}, carry};
      end
      carry = carry_out_reg[k] || (pass_reg[k] && carry);
    end
  end

  assign result = special2_reg ? INT32_MAX : high_bits;

endmodule
