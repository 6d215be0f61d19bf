// Checker for the pool's dequantization stages.
`include "vd_defines.vh"
module vd_pool_deq_sva (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              abort,
    input logic                                              advance,
    input logic                                              in_valid,
    input logic                                              raw_valid_reg,
    input logic                                              raw_qparam,
    input logic                                              elem_valid_reg,
    input logic [                           `VD_LANES*8-1:0] elem_q_reg,
    input logic [                          `VD_LANES*12-1:0] elem_digit_low_reg,
    input logic [                          `VD_LANES*12-1:0] elem_digit_high_reg,
    input logic [                        `VD_LANES/4*32-1:0] elem_scale_reg,
    input logic                                              part_valid_reg,
    input logic [                          `VD_LANES*13-1:0] part_low_base_reg,
    input logic [                          `VD_LANES*13-1:0] part_low_top_reg,
    input logic [                          `VD_LANES*13-1:0] part_high_base_reg,
    input logic [                          `VD_LANES*12-1:0] part_high_top_reg,
    input logic [                        `VD_LANES/8*33-1:0] part_bias_reg,
    input logic                                              sum_valid_reg,
    input logic [                             `VD_LANES-1:0] sum_ones_reg,
    input logic [                             `VD_LANES-1:0] sum_carry_reg,
    input logic [                          `VD_LANES*17-1:0] sum_middle_plain_reg,
    input logic [                          `VD_LANES*17-1:0] sum_middle_inc_reg,
    input logic [                          `VD_LANES*16-1:0] sum_top_plain_reg,
    input logic [                          `VD_LANES*16-1:0] sum_top_inc_reg,
    input logic [                                       7:0] sum_header_reg,
    input logic [                          `VD_LANES*32-1:0] round_limited,
    /* verilator lint_off UNUSEDSIGNAL */
    // the header lanes alone are checked here
    input logic [                  `VD_LANES*`VD_TERM_W-1:0] round_term,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [                             `VD_LANES-1:0] round_clamp,
    input logic                                              term_valid_reg,
    input logic [                  `VD_LANES*`VD_TERM_W-1:0] term_reg,
    input logic [                          `VD_LANES*12-1:0] term_digit_low_reg,
    input logic [                          `VD_LANES*12-1:0] term_digit_high_reg,
    input logic [                             `VD_WGT_W-1:0] out_weight,
    input logic [`VD_LANES*((`VD_TERM_W+`VD_WGT_W)/2+1)-1:0] out_product_low,
    input logic [`VD_LANES*((`VD_TERM_W+`VD_WGT_W+1)/2)-1:0] out_product_plain,
    input logic [`VD_LANES*((`VD_TERM_W+`VD_WGT_W+1)/2)-1:0] out_product_inc
);

  // rst_n at the last edge, low until the first reset. A disable condition reads rst_n after the
  // edge, so a reset of one edge needs this to cover the checks that span it, and a unit's reset
  // copy is unknown until the pin reaches it.
  logic reset_seen;
  logic rst_q;
  initial begin
    reset_seen = 1'b0;
    rst_q = 1'b0;
  end
  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    rst_q <= rst_n === 1'b1 && reset_seen;
  end

  default clocking cb @(posedge clk);
  endclocking

  localparam int LANES = `VD_LANES;
  localparam int TERM_W = `VD_TERM_W;
  localparam int WEIGHTED_W = `VD_TERM_W + `VD_WGT_W;

  // STAGES
  a_stages_hold :
  assert property (disable iff (!rst_n || !rst_q) !advance && !abort |=> $stable(
      {raw_valid_reg, elem_valid_reg, part_valid_reg, sum_valid_reg, term_valid_reg}
  ));

  a_stages_move :
  assert property (disable iff (!rst_n || !rst_q) advance && !abort |=> raw_valid_reg == $past(
      in_valid
  ) && elem_valid_reg == $past(
      raw_valid_reg
  ) && part_valid_reg == $past(
      elem_valid_reg
  ) && sum_valid_reg == $past(
      part_valid_reg
  ) && term_valid_reg == $past(
      sum_valid_reg
  ));

  // COPIES AND BOOTH DIGITS
  // Radix-4 digits as sign, magnitude 1 and magnitude 2, four to a lane.
  function automatic int digits_value(logic [11:0] digits);
    int value;
    value = 0;
    for (int digit = 3; digit >= 0; digit--) begin
      int magnitude;
      magnitude = digits[digit*3+1] ? 1 : (digits[digit*3] ? 2 : 0);
      if (digits[digit*3+1] && digits[digit*3]) magnitude = 3;  // not a digit
      value = value * 4 + (digits[digit*3+2] ? -magnitude : magnitude);
    end
    return value;
  endfunction

  function automatic logic digits_encode(logic [LANES*12-1:0] digits, logic [LANES*8-1:0] values);
    for (int lane = 0; lane < LANES; lane++) begin
      if (digits_value(digits[lane*12+:12]) != int'($signed(values[lane*8+:8]))) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic scales_agree(logic [LANES/4*32-1:0] scales);
    for (int copy = 1; copy < LANES / 4; copy++) begin
      if (scales[copy*32+:32] != scales[31:0]) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_elem_copies :
  assert property (disable iff (!rst_n || !rst_q) elem_valid_reg |->
      elem_digit_low_reg == elem_digit_high_reg && digits_encode(
      elem_digit_low_reg, elem_q_reg
  ) && scales_agree(
      elem_scale_reg
  ));

  a_bias_copies :
  assert property (disable iff (!rst_n || !rst_q) part_valid_reg |->
      part_bias_reg == {(LANES / 8) {part_bias_reg[32:0]}});

  a_weight_digits :
  assert property (disable iff (!rst_n || !rst_q) term_valid_reg |->
      term_digit_low_reg == term_digit_high_reg &&
      digits_encode(
      term_digit_low_reg, {LANES{out_weight}}
  ));

  // SPLIT PRODUCTS
  // The two partial products of a lane add up to the whole product of the element stage.
  function automatic logic [LANES*40-1:0] whole_products(logic [LANES*8-1:0] elements,
                                                         logic [31:0] scale);
    logic [LANES*40-1:0] result;
    for (int lane = 0; lane < LANES; lane++) begin
      result[lane*40+:40] = 40'(longint'($signed(elements[lane*8+:8])) * longint'($signed(scale)));
    end
    return result;
  endfunction

  // the partial products from their lower sections, carries and upper sections
  function automatic logic [LANES*25-1:0] resolved_lower(logic [LANES*13-1:0] base,
                                                         logic [LANES*13-1:0] top);
    logic [LANES*25-1:0] result;
    for (int lane = 0; lane < LANES; lane++) begin
      result[lane*25+:25] = {top[lane*13+:13] + 13'(base[lane*13+12]), base[lane*13+:12]};
    end
    return result;
  endfunction

  function automatic logic [LANES*24-1:0] resolved_upper(logic [LANES*13-1:0] base,
                                                         logic [LANES*12-1:0] top);
    logic [LANES*24-1:0] result;
    for (int lane = 0; lane < LANES; lane++) begin
      result[lane*24+:24] = {top[lane*12+:12] + 12'(base[lane*13+12]), base[lane*13+:12]};
    end
    return result;
  endfunction

  function automatic logic [LANES*40-1:0] joined_products(logic [LANES*25-1:0] lower,
                                                          logic [LANES*24-1:0] upper);
    logic [LANES*40-1:0] result;
    for (int lane = 0; lane < LANES; lane++) begin
      result[lane*40+:40] = {upper[lane*24+:24], 16'd0} +
          {{15{lower[lane*25+24]}}, lower[lane*25+:25]};
    end
    return result;
  endfunction

  logic [LANES*40-1:0] expected_products;
  always_ff @(posedge clk) begin
    if (advance) expected_products <= whole_products(elem_q_reg, elem_scale_reg[31:0]);
  end

  logic [LANES*25-1:0] part_lower;
  logic [LANES*24-1:0] part_upper;
  assign part_lower = resolved_lower(part_low_base_reg, part_low_top_reg);
  assign part_upper = resolved_upper(part_high_base_reg, part_high_top_reg);

  a_split_products :
  assert property (disable iff (!rst_n || !rst_q) part_valid_reg |-> joined_products(
      part_lower, part_upper
  ) == expected_products);

  // SUM SECTIONS
  // The sections of q * S + B and its rounding bits agree with the whole sum of the part stage.
  function automatic logic [LANES*40-1:0] biased_sums(logic [LANES*40-1:0] products,
                                                      logic [32:0] bias);
    logic [LANES*40-1:0] result;
    for (int lane = 0; lane < LANES; lane++) begin
      result[lane*40+:40] = products[lane*40+:40] + {{7{bias[32]}}, bias};
    end
    return result;
  endfunction

  function automatic logic sections_hold(
      logic [LANES*40-1:0] sums, logic [LANES-1:0] ones, logic [LANES-1:0] carry,
      logic [LANES*17-1:0] middle_plain, logic [LANES*17-1:0] middle_inc,
      logic [LANES*16-1:0] top_plain, logic [LANES*16-1:0] top_inc);
    for (int lane = 0; lane < LANES; lane++) begin
      logic [16:0] middle;
      logic [31:0] high;
      middle = carry[lane] ? middle_inc[lane*17+:17] : middle_plain[lane*17+:17];
      high   = {middle[16] ? top_inc[lane*16+:16] : top_plain[lane*16+:16], middle[15:0]};
      if (high != sums[lane*40+8+:32] || ones[lane] != (sums[lane*40+:8] == 8'hff)) return 1'b0;
      if (middle_inc[lane*17+:17] != middle_plain[lane*17+:17] + 17'd1) return 1'b0;
      if (top_inc[lane*16+:16] != top_plain[lane*16+:16] + 16'd1) return 1'b0;
    end
    return 1'b1;
  endfunction

  logic [LANES*40-1:0] expected_sums;
  always_ff @(posedge clk) begin
    if (advance) begin
      expected_sums <= biased_sums(joined_products(part_lower, part_upper), part_bias_reg[32:0]);
    end
  end

  a_sum_sections :
  assert property (disable iff (!rst_n || !rst_q) sum_valid_reg |-> sections_hold(
      expected_sums,
      sum_ones_reg,
      sum_carry_reg,
      sum_middle_plain_reg,
      sum_middle_inc_reg,
      sum_top_plain_reg,
      sum_top_inc_reg
  ));

  // The weighted product is exact before the pool clamps it. Its lower section's carry picks
  // one of the two upper sections.
  localparam int LOWER_W = WEIGHTED_W / 2;
  localparam int UPPER_W = WEIGHTED_W - LOWER_W;

  function automatic logic [LANES*WEIGHTED_W-1:0] weigh_wide(logic [LANES*TERM_W-1:0] terms,
                                                             logic [`VD_WGT_W-1:0] weight);
    logic [LANES*WEIGHTED_W-1:0] result;
    for (int lane = 0; lane < LANES; lane++) begin
      result[lane*WEIGHTED_W+:WEIGHTED_W] =
          WEIGHTED_W'(longint'($signed(terms[lane*TERM_W+:TERM_W])) * longint'($signed(weight)));
    end
    return result;
  endfunction

  function automatic logic [LANES*WEIGHTED_W-1:0] selected_products(
      logic [LANES*(LOWER_W+1)-1:0] lower, logic [LANES*UPPER_W-1:0] plain,
      logic [LANES*UPPER_W-1:0] incremented);
    logic [LANES*WEIGHTED_W-1:0] result;
    for (int lane = 0; lane < LANES; lane++) begin
      result[lane*WEIGHTED_W+:WEIGHTED_W] = {
        lower[lane*(LOWER_W+1)+LOWER_W] ?
            incremented[lane*UPPER_W+:UPPER_W] : plain[lane*UPPER_W+:UPPER_W],
        lower[lane*(LOWER_W+1)+:LOWER_W]
      };
    end
    return result;
  endfunction

  function automatic logic sections_agree(logic [LANES*UPPER_W-1:0] plain,
                                          logic [LANES*UPPER_W-1:0] incremented);
    for (int lane = 0; lane < LANES; lane++) begin
      if (incremented[lane*UPPER_W+:UPPER_W] != UPPER_W'(plain[lane*UPPER_W+:UPPER_W] + 1))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  a_weight_product :
  assert property (disable iff (!rst_n || !rst_q) term_valid_reg |-> selected_products(
      out_product_low, out_product_plain, out_product_inc
  ) == weigh_wide(
      term_reg, out_weight
  ));

  // the upper section for a carry-in is one more than the one without
  a_weight_sections :
  assert property (disable iff (!rst_n || !rst_q) term_valid_reg |-> sections_agree(
      out_product_plain, out_product_inc
  ));

  // TERMS
  function automatic logic limited_in_range(logic [LANES*32-1:0] values);
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [31:0] value;
      value = values[lane*32+:32];
      if (value > (1 <<< (TERM_W - 1)) - 1 || value < -(1 <<< (TERM_W - 1))) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_term_range :
  assert property (disable iff (!rst_n || !rst_q) sum_valid_reg |-> limited_in_range(
      round_limited
  ));

  function automatic logic header_clean(logic [8*TERM_W-1:0] terms, logic [7:0] clamp,
                                        logic [7:0] header);
    for (int lane = 0; lane < 8; lane++) begin
      if (header[lane] && (terms[lane*TERM_W+:TERM_W] != '0 || clamp[lane])) return 1'b0;
    end
    return 1'b1;
  endfunction

  // header positions give zero and never clamp
  a_header_zero :
  assert property (disable iff (!rst_n || !rst_q) sum_valid_reg |-> header_clean(
      round_term[8*TERM_W-1:0], round_clamp[7:0], sum_header_reg
  ));

  c_qparam :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) raw_valid_reg && raw_qparam);

  c_term_clamped :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) sum_valid_reg && round_clamp != 0);

endmodule

bind vd_pool_deq vd_pool_deq_sva u_sva (.*);
