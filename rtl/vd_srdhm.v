// Saturating rounding doubling high multiply of two INT32 values.
`include "vd_defines.vh"

module vd_srdhm (
    input  wire        clk,
    input  wire [31:0] a,
    input  wire [31:0] b,
    output wire [31:0] result  // of the operands two cycles earlier
);

  localparam W = 32;
  localparam ROW_W = 64;  // product bits 62:0, moved up one bit
  localparam ROWS = W + 1;  // one row per bit of b and the constant row
  localparam LEVELS = 8;  // 3:2 levels that take 33 rows to 2
  localparam SECTION_W = 8;
  localparam SECTIONS = ROW_W / SECTION_W;
  localparam LOW_SECTIONS = SECTIONS / 2;
  localparam HIGH_SECTIONS = SECTIONS - LOW_SECTIONS;
  localparam [W-1:0] INT32_MIN = 32'h8000_0000;
  localparam [W-1:0] INT32_MAX = 32'h7fff_ffff;

  // Baugh-Wooley correction 2^32 and the rounding nudge 2^30, both moved up one bit.
  // The correction 2^63 falls outside the kept bits.
  localparam [ROW_W-1:0] CONSTANTS = (64'd1 << 33) | (64'd1 << 31);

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

  integer         i;
  integer         j;
  integer         k;
  integer         level;

  // STAGE 1 OPERANDS
  // The block is marked keep so that synthesis does not join the operand
  // registers of lanes that share a multiplier, which would bring back the
  // fan-out that this stage removes.
  reg     [W-1:0] a_reg;
  reg     [W-1:0] b_reg;
  reg             special_reg;  // both operands are INT32_MIN

  (* keep *)
  always @(posedge clk) begin
    a_reg       <= a;
    b_reg       <= b;
    special_reg <= (a == INT32_MIN) && (b == INT32_MIN);
  end

  // STAGE 2 PARTIAL PRODUCTS
  // Signed rows in the Baugh-Wooley form: a product of exactly one sign bit
  // is inverted. Moving everything up one bit puts result bit 0 at bit 32,
  // the start of a section.
  reg [ROW_W-1:0] tree[0:ROWS-1];
  reg [ROW_W-1:0] row_sum;
  reg [ROW_W-1:0] row_carry;

  always @(*) begin
    for (j = 0; j < W; j = j + 1) begin
      tree[j] = {ROW_W{1'b0}};
      for (i = 0; i < W; i = i + 1) begin
        tree[j][i+j+1] = (a_reg[i] & b_reg[j]) ^ ((i == W - 1) != (j == W - 1));
      end
    end
    tree[W] = CONSTANTS;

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
  // Each section is added for both carry-ins. Below the result only the
  // carries are kept.
  reg [SECTIONS*(SECTION_W+1)-1:0] section_plain;
  reg [SECTIONS*(SECTION_W+1)-1:0] section_inc;

  always @(*) begin
    for (k = 0; k < SECTIONS; k = k + 1) begin
      section_plain[(SECTION_W+1)*k+:SECTION_W+1] = {1'b0, tree[0][SECTION_W*k+:SECTION_W]} +
          {1'b0, tree[1][SECTION_W*k+:SECTION_W]};
      section_inc[(SECTION_W+1)*k+:SECTION_W+1] = {1'b0, tree[0][SECTION_W*k+:SECTION_W]} +
          {1'b0, tree[1][SECTION_W*k+:SECTION_W]} + {{SECTION_W{1'b0}}, 1'b1};
    end
  end

  reg [HIGH_SECTIONS*(SECTION_W+1)-1:0] high_plain_reg;
  reg [HIGH_SECTIONS*(SECTION_W+1)-1:0] high_inc_reg;
  reg [               LOW_SECTIONS-1:0] low_plain_reg;  // carry out
  reg [               LOW_SECTIONS-1:0] low_inc_reg;  // carry out
  reg                                   special2_reg;

  always @(posedge clk) begin
    for (k = 0; k < LOW_SECTIONS; k = k + 1) begin
      low_plain_reg[k] <= section_plain[(SECTION_W+1)*k+SECTION_W];
      low_inc_reg[k]   <= section_inc[(SECTION_W+1)*k+SECTION_W];
    end
    high_plain_reg <= section_plain[SECTIONS*(SECTION_W+1)-1:LOW_SECTIONS*(SECTION_W+1)];
    high_inc_reg   <= section_inc[SECTIONS*(SECTION_W+1)-1:LOW_SECTIONS*(SECTION_W+1)];
    special2_reg   <= special_reg;
  end

  // CARRY SELECT
  reg [W-1:0] high_bits;
  reg         carry;

  always @(*) begin
    carry = low_plain_reg[0];
    for (k = 1; k < LOW_SECTIONS; k = k + 1) begin
      carry = carry ? low_inc_reg[k] : low_plain_reg[k];
    end
    for (k = 0; k < HIGH_SECTIONS; k = k + 1) begin
      high_bits[SECTION_W*k+:SECTION_W] = carry ?
          high_inc_reg[(SECTION_W+1)*k+:SECTION_W] : high_plain_reg[(SECTION_W+1)*k+:SECTION_W];
      carry = carry ? high_inc_reg[(SECTION_W+1)*k+SECTION_W] :
          high_plain_reg[(SECTION_W+1)*k+SECTION_W];
    end
  end

  assign result = special2_reg ? INT32_MAX : high_bits;

endmodule
