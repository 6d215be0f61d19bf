// Checker for every vd_fifo instance.
module vd_fifo_sva #(
    parameter int DEPTH   = 4,
    parameter int COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [COUNT_W-1:0] count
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

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) 32'(count) <= DEPTH);

  a_no_x_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) !$isunknown(
      {in_valid, out_ready}
  ));

  a_push_tracks :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
                   !clear && in_valid && in_ready && !(out_valid && out_ready) |=> count == $past(
      count
  ) + 1);

  a_pop_tracks :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
                   !clear && out_valid && out_ready && !(in_valid && in_ready) |=> count == $past(
      count
  ) - 1);

  a_full_blocks :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) 32'(count) == DEPTH |-> !in_ready);

  a_empty_blocks :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) count == 0 |-> !out_valid);

endmodule

bind vd_fifo vd_fifo_sva #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count    (count)
);
