// Dequantization of the pool's passes into signed terms, in five stages that advance together.
`include "vd_defines.vh"

module vd_pool_deq (
    input  wire                                              clk,
    input  wire                                              rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // port name shared by every unit of the top level
    input  wire                                              abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                                              busy,
    input  wire                                              advance,
    input  wire                                              in_valid,
    input  wire [                         `VD_ROWDATA_W-1:0] in_data,
    input  wire [                             `VD_FMT_W-1:0] in_fmt,
    input  wire [                            `VD_FRAC_W-1:0] in_frac,
    input  wire [                            `VD_QHDR_W-1:0] in_qhdr,
    input  wire [                            `VD_BEAT_W-1:0] in_word,
    input  wire [                             `VD_WGT_W-1:0] in_weight,
    input  wire [                            `VD_MODE_W-1:0] in_mode,
    input  wire [                           `VD_CAUSE_W-1:0] in_cause,
    input  wire                                              in_last,
    input  wire [                            `VD_SLOT_W-1:0] in_slot,
    input  wire [                             `VD_GEN_W-1:0] in_gen,
    output wire                                              out_valid,
    output wire [                             `VD_FMT_W-1:0] out_fmt,
    output wire [                            `VD_BEAT_W-1:0] out_word,
    output wire [                             `VD_WGT_W-1:0] out_weight,
    output wire [                            `VD_MODE_W-1:0] out_mode,
    output wire [                           `VD_CAUSE_W-1:0] out_cause,
    output wire                                              out_last,
    output wire [                            `VD_SLOT_W-1:0] out_slot,
    output wire [                             `VD_GEN_W-1:0] out_gen,
    output wire [                  `VD_LANES*`VD_TERM_W-1:0] out_term,
    output wire [                             `VD_LANES-1:0] out_clamp,
    output reg  [`VD_LANES*((`VD_TERM_W+`VD_WGT_W)/2+1)-1:0] out_product_low,
    output reg  [`VD_LANES*((`VD_TERM_W+`VD_WGT_W+1)/2)-1:0] out_product_plain,
    output reg  [`VD_LANES*((`VD_TERM_W+`VD_WGT_W+1)/2)-1:0] out_product_inc
);

  // SIZES
  localparam LANES = `VD_LANES;
  localparam ELEM_W = 8;
  localparam NIBBLE_W = 4;
  localparam TERM_W = `VD_TERM_W;
  localparam WGT_W = `VD_WGT_W;
  localparam WEIGHTED_W = TERM_W + WGT_W;
  localparam FIXED_W = 32;  // S and B
  localparam SCALE_HALF_W = FIXED_W / 2;
  localparam BIAS_W = FIXED_W + 1;  // B with the rounding constant
  localparam PART_W = ELEM_W + SCALE_HALF_W;  // q times one half of S
  localparam SUM_W = ELEM_W + FIXED_W;  // q * S + B
  localparam ROUND_SHIFT = `VD_DQ_GUARD;
  localparam HIGH_W = SUM_W - ROUND_SHIFT;
  localparam HEADER_LANES = 8;
  localparam HALF_W = `VD_ROWDATA_W / 2;
  localparam [FIXED_W-1:0] UNIT_SCALE = 1 << ROUND_SHIFT;  // 1.0 for the formats without a header
  localparam [BIAS_W-1:0] ROUND_HALF = (1 << (ROUND_SHIFT - 1)) - 1;
  localparam [FIXED_W-1:0] TERM_MAX = (1 << (TERM_W - 1)) - 1;
  localparam [FIXED_W-1:0] TERM_MIN = {{(FIXED_W - TERM_W + 1) {1'b1}}, {(TERM_W - 1) {1'b0}}};
  localparam [`VD_CAUSE_W-1:0] CAUSE_QPARAM = 1 << `VD_CAUSE_ROW_QPARAM;

  // FLOP COPIES
  // The scale and bias reach every lane, so each group of lanes takes its own copy.
  localparam SCALE_LANES = 4;
  localparam SCALE_COPIES = LANES / SCALE_LANES;
  localparam BIAS_LANES = 8;
  localparam BIAS_COPIES = LANES / BIAS_LANES;

  // MULTIPLIERS
  // Both multiplies take radix-4 Booth digits of an 8-bit operand, registered a stage ahead,
  // reduce the rows in carry-save form and add the result in sections whose carries the next
  // stage takes in.
  localparam DIGITS = 4;
  localparam DIGIT_W = 3;  // sign, magnitude 1, magnitude 2
  localparam DIGITS_W = DIGITS * DIGIT_W;
  localparam ROW_W = WEIGHTED_W;  // the wider of the two products
  localparam ROW_LOW_W = ROW_W / 2;  // row bits that read the lower copy of a digit
  localparam LOW_PART_W = PART_W + 1;  // q times the lower half, kept one bit wider
  localparam PART_BASE_W = PART_W / 2;  // lower section of a partial product
  localparam LOW_TOP_W = LOW_PART_W - PART_BASE_W;
  localparam HIGH_TOP_W = PART_W - PART_BASE_W;
  localparam MIDDLE_W = 16;  // sections of q * S + B above the rounding bits
  localparam TOP_W = HIGH_W - MIDDLE_W;
  // The lower product and the bias enter the sum with their sign bits inverted and this
  // constant in place of their sign extensions.
  localparam [SUM_W-1:0] SIGN_CONSTANT = -(({{(SUM_W - 1) {1'b0}}, 1'b1} << (LOW_PART_W - 1)) +
                                           ({{(SUM_W - 1) {1'b0}}, 1'b1} << (BIAS_W - 1)));
  localparam WEIGHTED_LOW_W = WEIGHTED_W / 2;  // sections of the weighted product
  localparam WEIGHTED_HIGH_W = WEIGHTED_W - WEIGHTED_LOW_W;

  // SIDE FIELDS
  localparam SIDE_LAST = 0;
  localparam SIDE_CAUSE = SIDE_LAST + 1;
  localparam SIDE_MODE = SIDE_CAUSE + `VD_CAUSE_W;
  localparam SIDE_WEIGHT = SIDE_MODE + `VD_MODE_W;
  localparam SIDE_WORD = SIDE_WEIGHT + `VD_WGT_W;
  localparam SIDE_GEN = SIDE_WORD + `VD_BEAT_W;
  localparam SIDE_SLOT = SIDE_GEN + `VD_GEN_W;
  localparam SIDE_FMT = SIDE_SLOT + `VD_SLOT_W;
  localparam SIDE_W = SIDE_FMT + `VD_FMT_W;

  // FP16 TO FIXED POINT
  // The significand is placed 16 bits higher than its weight, so one left shift serves both
  // signs of the exponent and bit 15 is the rounding bit. The sign is applied by inverting
  // and adding one less the rounding bit, so the rounding and the negation share one
  // increment, taken in two 16-bit halves.
  function [FIXED_W-1:0] fixed_point;
    input [15:0] half;
    input [`VD_FRAC_W-1:0] frac;
    reg [           4:0] exponent;
    reg [          10:0] significand;
    reg [           5:0] shift;
    /* verilator lint_off UNUSEDSIGNAL */
    // the bits below the rounding bit drop out
    reg [          46:0] placed;
    /* verilator lint_on UNUSEDSIGNAL */
    reg                  sign;
    reg [   FIXED_W-1:0] inverted;
    reg [SCALE_HALF_W:0] low;
    begin
      sign = half[15];
      exponent = half[14:10];
      significand = {exponent != 5'd0, half[9:0]};
      if (exponent == 5'd0) begin
        shift = {1'b0, frac};
      end else begin
        shift = {1'b0, exponent} + {1'b0, frac} - 6'd1;
      end
      placed = {36'd0, significand} << shift;
      inverted = {FIXED_W{sign}} ^ {1'b0, placed[46:16]};
      low = {1'b0, inverted[SCALE_HALF_W-1:0]} + {{SCALE_HALF_W{1'b0}}, sign ^ placed[15]};
      if (shift > 6'd36) begin
        fixed_point = sign ? 32'h8000_0001 : 32'h7fff_ffff;
      end else if (low[SCALE_HALF_W]) begin
        fixed_point = {inverted[FIXED_W-1:SCALE_HALF_W] + 1'b1, low[SCALE_HALF_W-1:0]};
      end else begin
        fixed_point = {inverted[FIXED_W-1:SCALE_HALF_W], low[SCALE_HALF_W-1:0]};
      end
    end
  endfunction

  // BOOTH DIGITS
  function [DIGITS_W-1:0] booth_digits;
    input [ELEM_W-1:0] value;
    reg     [ELEM_W:0] wide;  // the value with a zero below
    integer            digit;
    begin
      wide = {value, 1'b0};
      booth_digits = {DIGITS_W{1'b0}};
      for (digit = 0; digit < DIGITS; digit = digit + 1) begin
        booth_digits[digit*DIGIT_W+2] = wide[2*digit+2];
        booth_digits[digit*DIGIT_W+1] = wide[2*digit+1] ^ wide[2*digit];
        booth_digits[digit*DIGIT_W] = (wide[2*digit+2] && !wide[2*digit+1] && !wide[2*digit]) ||
            (!wide[2*digit+2] && wide[2*digit+1] && wide[2*digit]);
      end
    end
  endfunction

  // BOOTH ROWS
  // Each digit gives a row of the extended value, inverted for a negative digit, whose +1 goes
  // into a fifth row. Three 3:2 levels leave the product, modulo 2^ROW_W, as a sum and a carry.
  // The lower and upper halves of the rows may read separate copies of the digits.
  function [2*ROW_W-1:0] booth_product;
    input [ROW_W-1:0] value;  // the other operand, extended to ROW_W bits
    input [DIGITS_W-1:0] digits_low;
    input [DIGITS_W-1:0] digits_high;
    reg     [DIGITS*ROW_W-1:0] rows;
    reg     [       ROW_W-1:0] negations;
    reg     [       ROW_W-1:0] magnitude;
    reg     [       ROW_W-1:0] negative;
    reg     [       ROW_W-1:0] single;
    reg     [       ROW_W-1:0] double;
    reg     [       ROW_W-1:0] sum1;
    reg     [       ROW_W-1:0] carry1;
    reg     [       ROW_W-1:0] sum2;
    reg     [       ROW_W-1:0] carry2;
    integer                    digit;
    begin
      negations = {ROW_W{1'b0}};
      for (digit = 0; digit < DIGITS; digit = digit + 1) begin
        negative = {
          {(ROW_W - ROW_LOW_W) {digits_high[digit*DIGIT_W+2]}},
          {ROW_LOW_W{digits_low[digit*DIGIT_W+2]}}
        };
        single = {
          {(ROW_W - ROW_LOW_W) {digits_high[digit*DIGIT_W+1]}},
          {ROW_LOW_W{digits_low[digit*DIGIT_W+1]}}
        };
        double = {
          {(ROW_W - ROW_LOW_W) {digits_high[digit*DIGIT_W]}}, {ROW_LOW_W{digits_low[digit*DIGIT_W]}}
        };
        magnitude = (single & value) | (double & {value[ROW_W-2:0], 1'b0});
        rows[digit*ROW_W+:ROW_W] = (magnitude ^ negative) << (2 * digit);
        negations[2*digit] = digits_low[digit*DIGIT_W+2];
      end
      sum1 = rows[0+:ROW_W] ^ rows[ROW_W+:ROW_W] ^ rows[2*ROW_W+:ROW_W];
      carry1 = ((rows[0+:ROW_W] & rows[ROW_W+:ROW_W]) | (rows[0+:ROW_W] & rows[2*ROW_W+:ROW_W]) |
                (rows[ROW_W+:ROW_W] & rows[2*ROW_W+:ROW_W])) << 1;
      sum2 = sum1 ^ carry1 ^ rows[3*ROW_W+:ROW_W];
      carry2 = ((sum1 & carry1) | (sum1 & rows[3*ROW_W+:ROW_W]) |
                (carry1 & rows[3*ROW_W+:ROW_W])) << 1;
      booth_product = {
        ((sum2 & carry2) | (sum2 & negations) | (carry2 & negations)) << 1,
        sum2 ^ carry2 ^ negations
      };
    end
  endfunction

  // PART SECTIONS
  // The lower section's sum with its carry, and the upper section's sum without it.
  function [LOW_PART_W:0] section_sums;
    /* verilator lint_off UNUSEDSIGNAL */
    // a partial product keeps its low 25 bits
    input [2*ROW_W-1:0] rows;  // carry and sum
    /* verilator lint_on UNUSEDSIGNAL */
    reg [LOW_PART_W-1:0] sum;
    reg [LOW_PART_W-1:0] carry;
    begin
      sum = rows[0+:LOW_PART_W];
      carry = rows[ROW_W+:LOW_PART_W];
      section_sums = {
        {1'b0, sum[0+:PART_BASE_W]} + {1'b0, carry[0+:PART_BASE_W]},
        sum[LOW_PART_W-1-:LOW_TOP_W] + carry[LOW_PART_W-1-:LOW_TOP_W]
      };
    end
  endfunction

  // SECTION PAIRS
  // A 16-bit section's sum for carry-in 0 and for carry-in 1, each with its carry out. The
  // second is formed from other operands, a + b + 1 as (a ^ b ^ 1) + 2 * maj(a, b, 1), so that
  // synthesis builds two adders side by side rather than an increment after the first.
  function [2*MIDDLE_W+1:0] section_pair;
    input [MIDDLE_W-1:0] first;
    input [MIDDLE_W-1:0] second;
    begin
      section_pair = {
        {1'b0, first} + {1'b0, second},
        {1'b0, first[MIDDLE_W-1:1] ^ second[MIDDLE_W-1:1], !(first[0] ^ second[0])} +
            {first[MIDDLE_W-1:1] & second[MIDDLE_W-1:1], first[0] || second[0], 1'b0}
      };
    end
  endfunction

  // RAW STAGE
  reg                     raw_valid_reg;
  reg [`VD_ROWDATA_W-1:0] raw_data_reg;
  reg [   `VD_FRAC_W-1:0] raw_frac_reg;
  reg [   `VD_QHDR_W-1:0] raw_qhdr_reg;
  reg [       SIDE_W-1:0] raw_side_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      raw_valid_reg <= 1'b0;
    end else if (advance) begin
      raw_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      raw_data_reg <= in_data;
      raw_frac_reg <= in_frac;
      raw_qhdr_reg <= in_qhdr;
      raw_side_reg <= {in_fmt, in_slot, in_gen, in_word, in_weight, in_mode, in_cause, in_last};
    end
  end

  wire [`VD_FMT_W-1:0] raw_fmt = raw_side_reg[SIDE_FMT+:`VD_FMT_W];
  wire [`VD_BEAT_W-1:0] raw_word = raw_side_reg[SIDE_WORD+:`VD_BEAT_W];
  wire [`VD_CAUSE_W-1:0] raw_cause = raw_side_reg[SIDE_CAUSE+:`VD_CAUSE_W];
  wire raw_nibble = raw_fmt[`VD_FMT_NIBBLE];
  wire raw_rowwise = raw_fmt[`VD_FMT_ROWWISE];
  wire [HALF_W-1:0] raw_half = raw_word[0] ? raw_data_reg[HALF_W+:HALF_W] : raw_data_reg[0+:HALF_W];
  wire raw_header = raw_rowwise && (raw_word == {`VD_BEAT_W{1'b0}});
  wire raw_qparam;
  wire [SIDE_W-1:0] raw_side_next;
  wire [FIXED_W-1:0] raw_scale;
  wire [FIXED_W-1:0] raw_bias;

  // ELEMENTS
  reg [LANES*ELEM_W-1:0] raw_elems;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (raw_nibble) begin
        raw_elems[lane*ELEM_W+:ELEM_W] = {
          {(ELEM_W - NIBBLE_W) {raw_half[lane*NIBBLE_W+NIBBLE_W-1]}},
          raw_half[lane*NIBBLE_W+:NIBBLE_W]
        };
      end else begin
        raw_elems[lane*ELEM_W+:ELEM_W] = raw_data_reg[lane*ELEM_W+:ELEM_W];
      end
    end
  end

  // ROW HEADER
  // A scale or bias that is not finite flags a record that has no cause yet.
  assign raw_qparam = raw_rowwise && (raw_cause == {`VD_CAUSE_W{1'b0}}) &&
      ((raw_qhdr_reg[14:10] == 5'h1f) || (raw_qhdr_reg[30:26] == 5'h1f));
  assign raw_side_next = {
    raw_side_reg[SIDE_W-1:SIDE_CAUSE+`VD_CAUSE_W],
    raw_qparam ? CAUSE_QPARAM : raw_cause,
    raw_side_reg[SIDE_LAST]
  };
  assign raw_scale = raw_rowwise ? fixed_point(raw_qhdr_reg[15:0], raw_frac_reg) : UNIT_SCALE;
  assign raw_bias = raw_rowwise ? fixed_point(raw_qhdr_reg[31:16], raw_frac_reg) : {FIXED_W{1'b0}};

  // ELEMENT STAGE
  // Each half of the scale multiply reads its own copy of the elements' Booth digits.
  reg                              elem_valid_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // the elements are read by the bound assertions only
  reg  [         LANES*ELEM_W-1:0] elem_q_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [       LANES*DIGITS_W-1:0] elem_digit_low_reg;
  reg  [       LANES*DIGITS_W-1:0] elem_digit_high_reg;
  reg  [ SCALE_COPIES*FIXED_W-1:0] elem_scale_reg;
  reg  [              FIXED_W-1:0] elem_bias_reg;
  reg  [         HEADER_LANES-1:0] elem_header_reg;
  reg  [               SIDE_W-1:0] elem_side_reg;
  reg  [       LANES*DIGITS_W-1:0] raw_digits;
  wire [               BIAS_W-1:0] elem_bias_round;
  reg  [LANES*(PART_BASE_W+1)-1:0] elem_low_base;
  reg  [      LANES*LOW_TOP_W-1:0] elem_low_top;
  reg  [LANES*(PART_BASE_W+1)-1:0] elem_high_base;
  reg  [     LANES*HIGH_TOP_W-1:0] elem_high_top;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      raw_digits[lane*DIGITS_W+:DIGITS_W] = booth_digits(raw_elems[lane*ELEM_W+:ELEM_W]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      elem_valid_reg <= 1'b0;
    end else if (advance) begin
      elem_valid_reg <= raw_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      elem_q_reg <= raw_elems;
      elem_bias_reg <= raw_bias;
      elem_header_reg <= {
        {(HEADER_LANES / 2) {raw_header && raw_nibble}}, {(HEADER_LANES / 2) {raw_header}}
      };
      elem_side_reg <= raw_side_next;
    end
  end

  (* keep *)
  always @(posedge clk) begin
    if (advance) begin
      elem_digit_low_reg  <= raw_digits;
      elem_digit_high_reg <= raw_digits;
      elem_scale_reg      <= {SCALE_COPIES{raw_scale}};
    end
  end

  // SCALE PARTIAL PRODUCTS
  // q * S is formed as q times each 16-bit half of S, the lower half unsigned. Each product is
  // added as a 12-bit lower section with its carry and the upper section without it, and the
  // next stage adds the carry. The rounding constant joins the bias here, beside the
  // multiplies.
  assign elem_bias_round = {elem_bias_reg[FIXED_W-1], elem_bias_reg} + ROUND_HALF;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin : part_lanes
      reg [ FIXED_W-1:0] scale;
      reg [ 2*ROW_W-1:0] low_rows;
      reg [ 2*ROW_W-1:0] high_rows;
      /* verilator lint_off UNUSEDSIGNAL */
      // the upper product keeps 24 bits
      reg [LOW_PART_W:0] high_sections;
      /* verilator lint_on UNUSEDSIGNAL */
      scale = elem_scale_reg[(lane/SCALE_LANES)*FIXED_W+:FIXED_W];
      low_rows = booth_product(
        {
          {(ROW_W - SCALE_HALF_W) {1'b0}}, scale[SCALE_HALF_W-1:0]
        },
        elem_digit_low_reg[lane*DIGITS_W+:DIGITS_W],
        elem_digit_low_reg[lane*DIGITS_W+:DIGITS_W]
      );
      high_rows = booth_product(
        {
          {(ROW_W - SCALE_HALF_W) {scale[FIXED_W-1]}}, scale[FIXED_W-1:SCALE_HALF_W]
        },
        elem_digit_high_reg[lane*DIGITS_W+:DIGITS_W],
        elem_digit_high_reg[lane*DIGITS_W+:DIGITS_W]
      );
      {
        elem_low_base[lane*(PART_BASE_W+1)+:PART_BASE_W+1], elem_low_top[lane*LOW_TOP_W+:LOW_TOP_W]
      } = section_sums(low_rows);
      high_sections = section_sums(high_rows);
      elem_high_base[lane*(PART_BASE_W+1)+:PART_BASE_W+1] = high_sections[LOW_PART_W-:PART_BASE_W+1];
      elem_high_top[lane*HIGH_TOP_W+:HIGH_TOP_W] = high_sections[HIGH_TOP_W-1:0];
    end
  end

  // PART STAGE
  reg                             part_valid_reg;
  reg [LANES*(PART_BASE_W+1)-1:0] part_low_base_reg;
  reg [      LANES*LOW_TOP_W-1:0] part_low_top_reg;
  reg [LANES*(PART_BASE_W+1)-1:0] part_high_base_reg;
  reg [     LANES*HIGH_TOP_W-1:0] part_high_top_reg;
  reg [   BIAS_COPIES*BIAS_W-1:0] part_bias_reg;
  reg [         HEADER_LANES-1:0] part_header_reg;
  reg [               SIDE_W-1:0] part_side_reg;
  reg [                LANES-1:0] part_sum_ones;
  reg [                LANES-1:0] part_sum_carry;
  reg [   LANES*(MIDDLE_W+1)-1:0] part_middle_plain;
  reg [   LANES*(MIDDLE_W+1)-1:0] part_middle_inc;
  reg [          LANES*TOP_W-1:0] part_top_plain;
  reg [          LANES*TOP_W-1:0] part_top_inc;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      part_valid_reg <= 1'b0;
    end else if (advance) begin
      part_valid_reg <= elem_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      part_low_base_reg  <= elem_low_base;
      part_low_top_reg   <= elem_low_top;
      part_high_base_reg <= elem_high_base;
      part_high_top_reg  <= elem_high_top;
      part_header_reg    <= elem_header_reg;
      part_side_reg      <= elem_side_reg;
    end
  end

  (* keep *)
  always @(posedge clk) begin
    if (advance) begin
      part_bias_reg <= {BIAS_COPIES{elem_bias_round}};
    end
  end

  // PRODUCT AND BIAS
  // The products, their section carries, the bias and the sign constant meet in two 3:2
  // levels. Each carry sits in a free bit of another row. The rounding bits are added alone,
  // and the two sections above them for both carry-ins, which the next stage picks.
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin : sum_lanes
      reg [ PART_BASE_W:0] low_base;
      reg [ LOW_TOP_W-1:0] low_top;
      reg [ PART_BASE_W:0] high_base;
      reg [HIGH_TOP_W-1:0] high_top;
      reg [    BIAS_W-1:0] bias;
      reg [     SUM_W-1:0] row_upper;
      reg [     SUM_W-1:0] row_lower;
      reg [     SUM_W-1:0] row_bias;
      reg [     SUM_W-1:0] sum1;
      reg [     SUM_W-1:0] carry1;
      reg [     SUM_W-1:0] save_sum;
      reg [     SUM_W-1:0] save_carry;
      reg [ ROUND_SHIFT:0] rounding;
      reg [2*MIDDLE_W+1:0] middle;
      /* verilator lint_off UNUSEDSIGNAL */
      // the carries out of the top section drop out
      reg [2*MIDDLE_W+1:0] top;
      /* verilator lint_on UNUSEDSIGNAL */
      low_base = part_low_base_reg[lane*(PART_BASE_W+1)+:PART_BASE_W+1];
      low_top = part_low_top_reg[lane*LOW_TOP_W+:LOW_TOP_W];
      high_base = part_high_base_reg[lane*(PART_BASE_W+1)+:PART_BASE_W+1];
      high_top = part_high_top_reg[lane*HIGH_TOP_W+:HIGH_TOP_W];
      bias = part_bias_reg[(lane/BIAS_LANES)*BIAS_W+:BIAS_W];
      row_upper = {
        high_top,
        high_base[PART_BASE_W-1:0],
        {(SCALE_HALF_W - PART_BASE_W - 1) {1'b0}},
        low_base[PART_BASE_W],
        {PART_BASE_W{1'b0}}
      };
      row_lower = {
        {(SUM_W - SCALE_HALF_W - PART_BASE_W - 1) {1'b0}},
        high_base[PART_BASE_W],
        {(SCALE_HALF_W + PART_BASE_W - LOW_PART_W) {1'b0}},
        !low_top[LOW_TOP_W-1],
        low_top[LOW_TOP_W-2:0],
        low_base[PART_BASE_W-1:0]
      };
      row_bias = {{(SUM_W - BIAS_W) {1'b0}}, !bias[BIAS_W-1], bias[BIAS_W-2:0]};
      sum1 = row_upper ^ row_lower ^ row_bias;
      carry1 = ((row_upper & row_lower) | (row_upper & row_bias) | (row_lower & row_bias)) << 1;
      save_sum = sum1 ^ carry1 ^ SIGN_CONSTANT;
      save_carry = ((sum1 & carry1) | (sum1 & SIGN_CONSTANT) | (carry1 & SIGN_CONSTANT)) << 1;
      rounding = {1'b0, save_sum[0+:ROUND_SHIFT]} + {1'b0, save_carry[0+:ROUND_SHIFT]};
      middle = section_pair(save_sum[ROUND_SHIFT+:MIDDLE_W], save_carry[ROUND_SHIFT+:MIDDLE_W]);
      top = section_pair(save_sum[SUM_W-1-:TOP_W], save_carry[SUM_W-1-:TOP_W]);
      part_sum_ones[lane] = (rounding[ROUND_SHIFT-1:0] == {ROUND_SHIFT{1'b1}});
      part_sum_carry[lane] = rounding[ROUND_SHIFT];
      part_middle_plain[lane*(MIDDLE_W+1)+:MIDDLE_W+1] = middle[2*MIDDLE_W+1-:MIDDLE_W+1];
      part_middle_inc[lane*(MIDDLE_W+1)+:MIDDLE_W+1] = middle[MIDDLE_W:0];
      part_top_plain[lane*TOP_W+:TOP_W] = top[2*MIDDLE_W:MIDDLE_W+1];
      part_top_inc[lane*TOP_W+:TOP_W] = top[TOP_W-1:0];
    end
  end

  // SUM STAGE
  reg                          sum_valid_reg;
  reg [             LANES-1:0] sum_ones_reg;
  reg [             LANES-1:0] sum_carry_reg;
  reg [LANES*(MIDDLE_W+1)-1:0] sum_middle_plain_reg;
  reg [LANES*(MIDDLE_W+1)-1:0] sum_middle_inc_reg;
  reg [       LANES*TOP_W-1:0] sum_top_plain_reg;
  reg [       LANES*TOP_W-1:0] sum_top_inc_reg;
  reg [      HEADER_LANES-1:0] sum_header_reg;
  reg [            SIDE_W-1:0] sum_side_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      sum_valid_reg <= 1'b0;
    end else if (advance) begin
      sum_valid_reg <= part_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      sum_ones_reg         <= part_sum_ones;
      sum_carry_reg        <= part_sum_carry;
      sum_middle_plain_reg <= part_middle_plain;
      sum_middle_inc_reg   <= part_middle_inc;
      sum_top_plain_reg    <= part_top_plain;
      sum_top_inc_reg      <= part_top_inc;
      sum_header_reg       <= part_header_reg;
      sum_side_reg         <= part_side_reg;
    end
  end

  // ROUNDING AND CLAMP
  // The sum already holds 127, so one more rounds a non-negative value whose low byte is all
  // ones, and a negative value never needs it. That one and the carry out of the rounding bits
  // never come together, so either picks the sections for carry-in 1. The sign is taken from
  // the sections that the carry alone picks.
  /* verilator lint_off UNUSEDSIGNAL */
  // the limited terms above bit 21 are read by the bound assertions only
  reg [LANES*FIXED_W-1:0] round_limited;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ LANES*TERM_W-1:0] round_term;
  reg [        LANES-1:0] round_clamp;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin : round_lanes
      reg [MIDDLE_W:0] middle_plain;
      reg [MIDDLE_W:0] middle_inc;
      reg [ TOP_W-1:0] top_plain;
      reg [ TOP_W-1:0] top_inc;
      reg              sign;
      reg              carry_in;
      reg [MIDDLE_W:0] middle;
      reg [HIGH_W-1:0] high;
      reg              over;
      reg              under;
      middle_plain = sum_middle_plain_reg[lane*(MIDDLE_W+1)+:MIDDLE_W+1];
      middle_inc = sum_middle_inc_reg[lane*(MIDDLE_W+1)+:MIDDLE_W+1];
      top_plain = sum_top_plain_reg[lane*TOP_W+:TOP_W];
      top_inc = sum_top_inc_reg[lane*TOP_W+:TOP_W];
      if (sum_carry_reg[lane] ? middle_inc[MIDDLE_W] : middle_plain[MIDDLE_W]) begin
        sign = top_inc[TOP_W-1];
      end else begin
        sign = top_plain[TOP_W-1];
      end
      carry_in = sum_carry_reg[lane] || (sum_ones_reg[lane] && !sign);
      middle = carry_in ? middle_inc : middle_plain;
      high = {middle[MIDDLE_W] ? top_inc : top_plain, middle[MIDDLE_W-1:0]};
      over = !high[HIGH_W-1] && (high[HIGH_W-2:TERM_W-1] != {(HIGH_W - TERM_W) {1'b0}});
      under = high[HIGH_W-1] && (high[HIGH_W-2:TERM_W-1] != {(HIGH_W - TERM_W) {1'b1}});
      if (lane < HEADER_LANES && sum_header_reg[lane%HEADER_LANES]) begin
        round_limited[lane*FIXED_W+:FIXED_W] = {FIXED_W{1'b0}};
        round_clamp[lane] = 1'b0;
      end else if (over) begin
        round_limited[lane*FIXED_W+:FIXED_W] = TERM_MAX;
        round_clamp[lane] = 1'b1;
      end else if (under) begin
        round_limited[lane*FIXED_W+:FIXED_W] = TERM_MIN;
        round_clamp[lane] = 1'b1;
      end else begin
        round_limited[lane*FIXED_W+:FIXED_W] = high;
        round_clamp[lane] = 1'b0;
      end
      round_term[lane*TERM_W+:TERM_W] = round_limited[lane*FIXED_W+:TERM_W];
    end
  end

  // TERM STAGE
  // Every lane takes two copies of the weight's Booth digits, one for each half of its rows.
  reg                       term_valid_reg;
  reg  [  LANES*TERM_W-1:0] term_reg;
  reg  [         LANES-1:0] term_clamp_reg;
  reg  [LANES*DIGITS_W-1:0] term_digit_low_reg;
  reg  [LANES*DIGITS_W-1:0] term_digit_high_reg;
  reg  [        SIDE_W-1:0] term_side_reg;
  wire [      DIGITS_W-1:0] sum_weight_digits = booth_digits(sum_side_reg[SIDE_WEIGHT+:WGT_W]);

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      term_valid_reg <= 1'b0;
    end else if (advance) begin
      term_valid_reg <= sum_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      term_reg       <= round_term;
      term_clamp_reg <= round_clamp;
      term_side_reg  <= sum_side_reg;
    end
  end

  (* keep *)
  always @(posedge clk) begin
    if (advance) begin
      term_digit_low_reg  <= {LANES{sum_weight_digits}};
      term_digit_high_reg <= {LANES{sum_weight_digits}};
    end
  end

  // WEIGHT PRODUCT
  // The product is formed for every mode. It leaves as its lower section with the carry out
  // and its upper section for both carry-ins, so the pool selects the upper section, clamps
  // and takes the mode a stage later.
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin : weight_lanes
      reg [2*ROW_W-1:0] rows;
      rows = booth_product(
        {
          {(ROW_W - TERM_W) {term_reg[lane*TERM_W+TERM_W-1]}}, term_reg[lane*TERM_W+:TERM_W]
        },
        term_digit_low_reg[lane*DIGITS_W+:DIGITS_W],
        term_digit_high_reg[lane*DIGITS_W+:DIGITS_W]
      );
      out_product_low[lane*(WEIGHTED_LOW_W+1)+:WEIGHTED_LOW_W+1] =
          {1'b0, rows[0+:WEIGHTED_LOW_W]} + {1'b0, rows[ROW_W+:WEIGHTED_LOW_W]};
      out_product_plain[lane*WEIGHTED_HIGH_W+:WEIGHTED_HIGH_W] =
          rows[ROW_W-1-:WEIGHTED_HIGH_W] + rows[2*ROW_W-1-:WEIGHTED_HIGH_W];
      out_product_inc[lane*WEIGHTED_HIGH_W+:WEIGHTED_HIGH_W] =
          rows[ROW_W-1-:WEIGHTED_HIGH_W] + rows[2*ROW_W-1-:WEIGHTED_HIGH_W] + 1'b1;
    end
  end

  // OUTPUTS
  assign out_valid = term_valid_reg;
  assign out_fmt = term_side_reg[SIDE_FMT+:`VD_FMT_W];
  assign out_word = term_side_reg[SIDE_WORD+:`VD_BEAT_W];
  assign out_weight = term_side_reg[SIDE_WEIGHT+:`VD_WGT_W];
  assign out_mode = term_side_reg[SIDE_MODE+:`VD_MODE_W];
  assign out_cause = term_side_reg[SIDE_CAUSE+:`VD_CAUSE_W];
  assign out_last = term_side_reg[SIDE_LAST];
  assign out_slot = term_side_reg[SIDE_SLOT+:`VD_SLOT_W];
  assign out_gen = term_side_reg[SIDE_GEN+:`VD_GEN_W];
  assign out_term = term_reg;
  assign out_clamp = term_clamp_reg;

  assign busy = raw_valid_reg || elem_valid_reg || part_valid_reg || sum_valid_reg ||
      term_valid_reg;

endmodule
