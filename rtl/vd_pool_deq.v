// Dequantization of the pool's passes into signed terms, in three stages that advance together.
`include "vd_defines.vh"

module vd_pool_deq (
    input  wire                            clk,
    input  wire                            rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // port name shared by every unit of the top level
    input  wire                            abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                            busy,
    input  wire                            advance,
    input  wire                            in_valid,
    input  wire [       `VD_ROWDATA_W-1:0] in_data,
    input  wire [           `VD_FMT_W-1:0] in_fmt,
    input  wire [          `VD_FRAC_W-1:0] in_frac,
    input  wire [          `VD_QHDR_W-1:0] in_qhdr,
    input  wire [          `VD_BEAT_W-1:0] in_word,
    input  wire [           `VD_WGT_W-1:0] in_weight,
    input  wire [          `VD_MODE_W-1:0] in_mode,
    input  wire [         `VD_CAUSE_W-1:0] in_cause,
    input  wire                            in_last,
    input  wire [          `VD_SLOT_W-1:0] in_slot,
    input  wire [           `VD_GEN_W-1:0] in_gen,
    output wire                            out_valid,
    output wire [           `VD_FMT_W-1:0] out_fmt,
    output wire [          `VD_BEAT_W-1:0] out_word,
    output wire [           `VD_WGT_W-1:0] out_weight,
    output wire [          `VD_MODE_W-1:0] out_mode,
    output wire [         `VD_CAUSE_W-1:0] out_cause,
    output wire                            out_last,
    output wire [          `VD_SLOT_W-1:0] out_slot,
    output wire [           `VD_GEN_W-1:0] out_gen,
    output reg  [`VD_LANES*`VD_TERM_W-1:0] out_term,
    output reg  [           `VD_LANES-1:0] out_clamp
);

  // SIZES
  localparam LANES = `VD_LANES;
  localparam ELEM_W = 8;
  localparam NIBBLE_W = 4;
  localparam TERM_W = `VD_TERM_W;
  localparam FIXED_W = 32;  // S and B
  localparam BIAS_W = FIXED_W + 1;  // B with the rounding constant
  localparam PROD_W = ELEM_W + FIXED_W - 1;  // q * S, |q| <= 128
  localparam SUM_W = PROD_W + 1;
  localparam ROUND_SHIFT = `VD_DQ_GUARD;
  localparam HIGH_W = SUM_W - ROUND_SHIFT;
  localparam HEADER_LANES = 8;
  localparam HALF_W = `VD_ROWDATA_W / 2;
  localparam [FIXED_W-1:0] UNIT_SCALE = 1 << ROUND_SHIFT;  // 1.0 for the formats without a header
  localparam [BIAS_W-1:0] ROUND_HALF = (1 << (ROUND_SHIFT - 1)) - 1;
  localparam [FIXED_W-1:0] TERM_MAX = (1 << (TERM_W - 1)) - 1;
  localparam [FIXED_W-1:0] TERM_MIN = {{(FIXED_W - TERM_W + 1) {1'b1}}, {(TERM_W - 1) {1'b0}}};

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
  // and adding one less the rounding bit, so the rounding and the negation share one adder.
  function [FIXED_W-1:0] fixed_point;
    input [15:0] half;
    input [`VD_FRAC_W-1:0] frac;
    reg [ 4:0] exponent;
    reg [10:0] significand;
    reg [ 5:0] shift;
    /* verilator lint_off UNUSEDSIGNAL */
    // the bits below the rounding bit drop out
    reg [46:0] placed;
    /* verilator lint_on UNUSEDSIGNAL */
    reg        sign;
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
      if (shift > 6'd36) begin
        fixed_point = sign ? 32'h8000_0001 : 32'h7fff_ffff;
      end else begin
        fixed_point = ({FIXED_W{sign}} ^ {1'b0, placed[46:16]}) +
            {{(FIXED_W - 1) {1'b0}}, sign ^ placed[15]};
      end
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
    raw_qparam ? (8'd1 << `VD_CAUSE_ROW_QPARAM) : raw_cause,
    raw_side_reg[SIDE_LAST]
  };

  // ELEMENT STAGE
  reg                     elem_valid_reg;
  reg  [LANES*ELEM_W-1:0] elem_q_reg;
  reg  [     FIXED_W-1:0] elem_scale_reg;
  reg  [     FIXED_W-1:0] elem_bias_reg;
  reg  [HEADER_LANES-1:0] elem_header_reg;
  reg  [      SIDE_W-1:0] elem_side_reg;
  wire [      BIAS_W-1:0] elem_bias_round;
  reg  [LANES*PROD_W-1:0] elem_prod;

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
      elem_scale_reg <= raw_rowwise ? fixed_point(raw_qhdr_reg[15:0], raw_frac_reg) : UNIT_SCALE;
      elem_bias_reg <= raw_rowwise ? fixed_point(
          raw_qhdr_reg[31:16], raw_frac_reg
      ) : {FIXED_W{1'b0}};
      elem_header_reg <= {
        {(HEADER_LANES / 2) {raw_header && raw_nibble}}, {(HEADER_LANES / 2) {raw_header}}
      };
      elem_side_reg <= raw_side_next;
    end
  end

  // SCALE MULTIPLY
  // The rounding constant joins the bias here, beside the multiply, so the next stage holds
  // a single add ahead of its rounding.
  assign elem_bias_round = {elem_bias_reg[FIXED_W-1], elem_bias_reg} + ROUND_HALF;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      elem_prod[lane*PROD_W+:PROD_W] = $signed(elem_q_reg[lane*ELEM_W+:ELEM_W]) *
          $signed(elem_scale_reg);
    end
  end

  // PRODUCT STAGE
  reg [LANES*PROD_W-1:0] prod_reg;
  reg [      BIAS_W-1:0] prod_bias_reg;
  reg [HEADER_LANES-1:0] prod_header_reg;
  reg                    prod_valid_reg;
  reg [      SIDE_W-1:0] prod_side_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      prod_valid_reg <= 1'b0;
    end else if (advance) begin
      prod_valid_reg <= elem_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      prod_reg        <= elem_prod;
      prod_bias_reg   <= elem_bias_round;
      prod_header_reg <= elem_header_reg;
      prod_side_reg   <= elem_side_reg;
    end
  end

  // BIAS, ROUNDING AND CLAMP
  // The sum already holds 127, so adding one more to its upper part rounds a non-negative
  // value whose low byte is all ones, and a negative value never needs it.
  /* verilator lint_off UNUSEDSIGNAL */
  // the limited terms above bit 21 are read by the bound assertions only
  reg [LANES*FIXED_W-1:0] round_limited;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin : round_lanes
      reg [ SUM_W-1:0] sum;
      reg [HIGH_W-1:0] high;
      reg              carry_in;
      reg              over;
      reg              under;
      sum = {{(SUM_W - PROD_W) {prod_reg[lane*PROD_W+PROD_W-1]}}, prod_reg[lane*PROD_W+:PROD_W]} +
          {{(SUM_W - BIAS_W) {prod_bias_reg[BIAS_W-1]}}, prod_bias_reg};
      high = sum[SUM_W-1:ROUND_SHIFT];
      carry_in = (sum[ROUND_SHIFT-1:0] == {ROUND_SHIFT{1'b1}}) && !sum[SUM_W-1];
      over = !high[HIGH_W-1] && ((high[HIGH_W-2:TERM_W-1] != {(HIGH_W - TERM_W) {1'b0}}) ||
                                 ((high[TERM_W-2:0] == {(TERM_W - 1) {1'b1}}) && carry_in));
      under = high[HIGH_W-1] && (high[HIGH_W-2:TERM_W-1] != {(HIGH_W - TERM_W) {1'b1}});
      if (lane < HEADER_LANES && prod_header_reg[lane%HEADER_LANES]) begin
        round_limited[lane*FIXED_W+:FIXED_W] = {FIXED_W{1'b0}};
        out_clamp[lane] = 1'b0;
      end else if (over) begin
        round_limited[lane*FIXED_W+:FIXED_W] = TERM_MAX;
        out_clamp[lane] = 1'b1;
      end else if (under) begin
        round_limited[lane*FIXED_W+:FIXED_W] = TERM_MIN;
        out_clamp[lane] = 1'b1;
      end else begin
        round_limited[lane*FIXED_W+:FIXED_W] = high + {{(HIGH_W - 1) {1'b0}}, carry_in};
        out_clamp[lane] = 1'b0;
      end
      out_term[lane*TERM_W+:TERM_W] = round_limited[lane*FIXED_W+:TERM_W];
    end
  end

  // OUTPUTS
  assign out_valid = prod_valid_reg;
  assign out_fmt = prod_side_reg[SIDE_FMT+:`VD_FMT_W];
  assign out_word = prod_side_reg[SIDE_WORD+:`VD_BEAT_W];
  assign out_weight = prod_side_reg[SIDE_WEIGHT+:`VD_WGT_W];
  assign out_mode = prod_side_reg[SIDE_MODE+:`VD_MODE_W];
  assign out_cause = prod_side_reg[SIDE_CAUSE+:`VD_CAUSE_W];
  assign out_last = prod_side_reg[SIDE_LAST];
  assign out_slot = prod_side_reg[SIDE_SLOT+:`VD_SLOT_W];
  assign out_gen = prod_side_reg[SIDE_GEN+:`VD_GEN_W];

  assign busy = raw_valid_reg || elem_valid_reg || prod_valid_reg;

endmodule
