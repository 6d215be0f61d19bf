// Checker for the single-port RAM wrapper.
module vd_ram_sp_sva #(
    parameter int DEPTH  = 256,
    parameter int ADDR_W = 8
) (
    input logic              clk,
    input logic              en,
    input logic [ADDR_W-1:0] addr
);

  // The wrapper has no reset, so checks start once the enables have been known for a cycle
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk) begin
    if (!$isunknown(en)) armed <= 1'b1;
  end

  a_en_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      en
  ) && (en -> !$isunknown(
      addr
  )));

  a_range :
  assert property (@(posedge clk) disable iff (!armed) en |-> 32'(addr) < DEPTH);

endmodule

bind vd_ram_sp vd_ram_sp_sva #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_sva (
    .clk (clk),
    .en  (en),
    .addr(addr)
);
