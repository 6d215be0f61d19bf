// Checker for the pool's dequantization stages.
`include "vd_defines.vh"
module vd_pool_deq_sva (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            abort,
    input logic                            advance,
    input logic                            in_valid,
    input logic                            raw_valid_reg,
    input logic                            raw_qparam,
    input logic                            elem_valid_reg,
    input logic                            prod_valid_reg,
    input logic [                     7:0] prod_header_reg,
    input logic [        `VD_LANES*32-1:0] round_limited,
    /* verilator lint_off UNUSEDSIGNAL */
    // the header lanes alone are checked here
    input logic [`VD_LANES*`VD_TERM_W-1:0] out_term,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [           `VD_LANES-1:0] out_clamp
);

  default clocking cb @(posedge clk);
  endclocking

  localparam int LANES = `VD_LANES;
  localparam int TERM_W = `VD_TERM_W;

  // STAGES
  a_stages_hold :
  assert property (disable iff (!rst_n) !advance && !abort |=> $stable(
      {raw_valid_reg, elem_valid_reg, prod_valid_reg}
  ));

  a_stages_move :
  assert property (disable iff (!rst_n) advance && !abort |=> raw_valid_reg == $past(
      in_valid
  ) && elem_valid_reg == $past(
      raw_valid_reg
  ) && prod_valid_reg == $past(
      elem_valid_reg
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
  assert property (disable iff (!rst_n) prod_valid_reg |-> limited_in_range(round_limited));

  function automatic logic header_clean(logic [8*TERM_W-1:0] terms, logic [7:0] clamp,
                                        logic [7:0] header);
    for (int lane = 0; lane < 8; lane++) begin
      if (header[lane] && (terms[lane*TERM_W+:TERM_W] != '0 || clamp[lane])) return 1'b0;
    end
    return 1'b1;
  endfunction

  // header positions give zero and never clamp
  a_header_zero :
  assert property (disable iff (!rst_n) prod_valid_reg |-> header_clean(
      out_term[8*TERM_W-1:0], out_clamp[7:0], prod_header_reg
  ));

  c_qparam :
  cover property (@(posedge clk) disable iff (!rst_n) raw_valid_reg && raw_qparam);

  c_term_clamped :
  cover property (@(posedge clk) disable iff (!rst_n) prod_valid_reg && out_clamp != 0);

endmodule

bind vd_pool_deq vd_pool_deq_sva u_sva (.*);
