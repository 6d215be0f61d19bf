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

  localparam DIGIT_W = 16;
  localparam DIGITS = 4;
  localparam OPERAND_W = 64;
  localparam PART_W = 2 * DIGIT_W;
  localparam PROD_W = 128;
  localparam SECTION_W = 16;
  localparam SECTIONS = PROD_W / SECTION_W;

  integer i;
  integer j;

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

  // STAGE 1 OPERAND COPIES
  // Copy j of a meets digit j of b, and copy i of b meets digit i of a, so each
  // flop drives one partial product. The block is marked keep because synthesis
  // would otherwise join the equal copies again.
  reg [OPERAND_W-1:0] a_copy_reg[0:DIGITS-1];
  reg [OPERAND_W-1:0] b_copy_reg[0:DIGITS-1];

  (* keep *)
  always @(posedge clk) begin
    if (in_valid) begin
      for (i = 0; i < DIGITS; i = i + 1) begin
        a_copy_reg[i] <= in_a;
        b_copy_reg[i] <= in_b;
      end
    end
  end

  // STAGE 2 PARTIAL PRODUCTS
  // part_reg[4*j+i] holds digit i of a times digit j of b, weight 2^(16*(i+j)).
  reg [PART_W-1:0] part_reg[0:DIGITS*DIGITS-1];

  always @(posedge clk) begin
    if (valid1_reg) begin
      for (j = 0; j < DIGITS; j = j + 1) begin
        for (i = 0; i < DIGITS; i = i + 1) begin
          part_reg[DIGITS*j+i] <= a_copy_reg[j][DIGIT_W*i+:DIGIT_W] *
              b_copy_reg[i][DIGIT_W*j+:DIGIT_W];
        end
      end
    end
  end

  // STAGE 3 CARRY-SAVE TREE
  // Products of even and of odd a digits never overlap within one b digit, so each b digit
  // gives two 64-bit rows. Rows at offsets 0 and 64 share one operand, leaving seven.
  wire [PROD_W-1:0] operand0;
  wire [PROD_W-1:0] operand1;
  wire [PROD_W-1:0] operand2;
  wire [PROD_W-1:0] operand3;
  wire [PROD_W-1:0] operand4;
  wire [PROD_W-1:0] operand5;
  wire [PROD_W-1:0] operand6;

  assign operand0 = {part_reg[15], part_reg[13], part_reg[2], part_reg[0]};
  assign operand1 = {48'd0, part_reg[3], part_reg[1], 16'd0};
  assign operand2 = {48'd0, part_reg[6], part_reg[4], 16'd0};
  assign operand3 = {32'd0, part_reg[7], part_reg[5], 32'd0};
  assign operand4 = {32'd0, part_reg[10], part_reg[8], 32'd0};
  assign operand5 = {16'd0, part_reg[11], part_reg[9], 48'd0};
  assign operand6 = {16'd0, part_reg[14], part_reg[12], 48'd0};

  // level 1
  wire [PROD_W-1:0] sum1a = operand0 ^ operand1 ^ operand2;
  wire [PROD_W-1:0] carry1a = {
    (operand0[PROD_W-2:0] & operand1[PROD_W-2:0]) |
    (operand0[PROD_W-2:0] & operand2[PROD_W-2:0]) |
    (operand1[PROD_W-2:0] & operand2[PROD_W-2:0]),
    1'b0
  };
  wire [PROD_W-1:0] sum1b = operand3 ^ operand4 ^ operand5;
  wire [PROD_W-1:0] carry1b = {
    (operand3[PROD_W-2:0] & operand4[PROD_W-2:0]) |
    (operand3[PROD_W-2:0] & operand5[PROD_W-2:0]) |
    (operand4[PROD_W-2:0] & operand5[PROD_W-2:0]),
    1'b0
  };

  // level 2
  wire [PROD_W-1:0] sum2 = sum1a ^ carry1a ^ sum1b;
  wire [PROD_W-1:0] carry2 = {
    (sum1a[PROD_W-2:0] & carry1a[PROD_W-2:0]) |
    (sum1a[PROD_W-2:0] & sum1b[PROD_W-2:0]) |
    (carry1a[PROD_W-2:0] & sum1b[PROD_W-2:0]),
    1'b0
  };

  // level 3
  wire [PROD_W-1:0] sum3 = sum2 ^ carry2 ^ carry1b;
  wire [PROD_W-1:0] carry3 = {
    (sum2[PROD_W-2:0] & carry2[PROD_W-2:0]) |
    (sum2[PROD_W-2:0] & carry1b[PROD_W-2:0]) |
    (carry2[PROD_W-2:0] & carry1b[PROD_W-2:0]),
    1'b0
  };

  // level 4
  wire [PROD_W-1:0] sum4 = sum3 ^ carry3 ^ operand6;
  wire [PROD_W-1:0] carry4 = {
    (sum3[PROD_W-2:0] & carry3[PROD_W-2:0]) |
    (sum3[PROD_W-2:0] & operand6[PROD_W-2:0]) |
    (carry3[PROD_W-2:0] & operand6[PROD_W-2:0]),
    1'b0
  };

  // SECTION SUMS
  // Each 16-bit section is added for both carry-ins, so the last stage only selects.
  reg [SECTION_W:0] section_plain_reg[0:SECTIONS-1];  // carry-in 0
  reg [SECTION_W:0] section_inc_reg[0:SECTIONS-1];  // carry-in 1

  always @(posedge clk) begin
    if (valid2_reg) begin
      for (i = 0; i < SECTIONS; i = i + 1) begin
        section_plain_reg[i] <= {1'b0, sum4[SECTION_W*i+:SECTION_W]} +
            {1'b0, carry4[SECTION_W*i+:SECTION_W]};
        section_inc_reg[i] <= {1'b0, sum4[SECTION_W*i+:SECTION_W]} +
            {1'b0, carry4[SECTION_W*i+:SECTION_W]} + {{SECTION_W{1'b0}}, 1'b1};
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
