// Checker for the two-port RAM wrapper.
module vd_ram_1r1w_sva #(
    parameter int DEPTH  = 256,
    parameter int ADDR_W = 8
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  // The wrapper has no reset, so checks start once the enables have been known for a cycle
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk) begin
    if (!$isunknown({wr_en, rd_en})) armed <= 1'b1;
  end

  a_wr_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      wr_en
  ) && (wr_en -> !$isunknown(
      wr_addr
  )));

  a_rd_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      rd_en
  ) && (rd_en -> !$isunknown(
      rd_addr
  )));

  a_wr_range :
  assert property (@(posedge clk) disable iff (!armed) wr_en |-> 32'(wr_addr) < DEPTH);

  a_rd_range :
  assert property (@(posedge clk) disable iff (!armed) rd_en |-> 32'(rd_addr) < DEPTH);

  // COVER POINTS
  c_read_during_write :
  cover property (@(posedge clk) disable iff (!armed) rd_en && wr_en && rd_addr == wr_addr);

endmodule

bind vd_ram_1r1w vd_ram_1r1w_sva #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_sva (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
