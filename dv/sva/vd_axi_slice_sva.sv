// Checker for every vd_axi_slice instance.
module vd_axi_slice_sva #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             skid_valid_reg,
    input logic [WIDTH-1:0] skid_data_reg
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

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // REFERENCE QUEUE
  logic [WIDTH-1:0] words[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words.delete();
    end else begin
      if (pop) begin
        if (words.size() == 0) $error("%m: a_pop_known failed");
        else begin
          if (words[0] !== out_data) $error("%m: a_order failed");
          void'(words.pop_front());
        end
      end
      if (push) words.push_back(in_data);
    end
  end

  a_no_x :
  assert property (disable iff (!rst_n || !rst_q) !$isunknown(
      {in_valid, in_ready, out_valid, out_ready}
  ));

  // The skid register never takes a second word.
  a_skid_no_overflow :
  assert property (disable iff (!rst_n || !rst_q) skid_valid_reg |-> !in_ready);

  a_skid_needs_output :
  assert property (disable iff (!rst_n || !rst_q) skid_valid_reg |-> out_valid);

  a_occupancy :
  assert property (disable iff (!rst_n || !rst_q) words.size() == 32'(out_valid) + 32'(skid_valid_reg));

  a_out_held :
  assert property (disable iff (!rst_n || !rst_q) out_valid && !out_ready |=> out_valid);

  a_out_stable :
  assert property (disable iff (!rst_n || !rst_q) out_valid && !out_ready |=> $stable(out_data));

  a_skid_stable :
  assert property (disable iff (!rst_n || !rst_q) skid_valid_reg |=> !skid_valid_reg || $stable(
      skid_data_reg
  ));

  // Ready is low exactly while the skid register is full, so a draining output takes a word
  // every cycle.
  a_ready_skid :
  assert property (disable iff (!rst_n || !rst_q) $past(rst_n) |-> in_ready == !skid_valid_reg);

endmodule

bind vd_axi_slice vd_axi_slice_sva #(
    .WIDTH(WIDTH)
) u_axi_slice_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .in_ready      (in_ready),
    .in_data       (in_data),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .out_data      (out_data),
    .skid_valid_reg(skid_valid_reg),
    .skid_data_reg (skid_data_reg)
);
