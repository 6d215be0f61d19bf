// Checker for the two-port RAM wrapper.
module vd_ram_1r1w_sva #(
    parameter int DEPTH  = 256,
    parameter int ADDR_W = 8,
    parameter int COPIES = 1
) (
    input logic                     clk,
    input logic [       COPIES-1:0] wr_en,
    input logic [COPIES*ADDR_W-1:0] wr_addr,
    input logic [       COPIES-1:0] rd_en,
    input logic [COPIES*ADDR_W-1:0] rd_addr
);

  // The wrapper has no reset, so checks start once the enables have been known for a cycle
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk) begin
    if (!$isunknown({wr_en, rd_en})) armed <= 1'b1;
  end

  // Copies may differ in any start state, so their comparison waits until every enable is low.
  logic copies_armed;
  initial copies_armed = 1'b0;
  always @(posedge clk) begin
    if ({wr_en, rd_en} == '0) copies_armed <= 1'b1;
  end

  a_wr_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      wr_en
  ) && (wr_en[0] -> !$isunknown(
      wr_addr
  )));

  a_rd_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      rd_en
  ) && (rd_en[0] -> !$isunknown(
      rd_addr
  )));

  a_wr_range :
  assert property (@(posedge clk) disable iff (!armed) wr_en[0] |-> 32'(wr_addr[ADDR_W-1:0]) < DEPTH);

  a_rd_range :
  assert property (@(posedge clk) disable iff (!armed) rd_en[0] |-> 32'(rd_addr[ADDR_W-1:0]) < DEPTH);

  // every group of macros sees the same request
  a_wr_copies :
  assert property (@(posedge clk) disable iff (!copies_armed)
      wr_en == {COPIES{wr_en[0]}} && (wr_en[0] -> wr_addr == {COPIES{wr_addr[ADDR_W-1:0]}}));

  a_rd_copies :
  assert property (@(posedge clk) disable iff (!copies_armed)
      rd_en == {COPIES{rd_en[0]}} && (rd_en[0] -> rd_addr == {COPIES{rd_addr[ADDR_W-1:0]}}));

  // COVER POINTS
  c_read_during_write :
  cover property (@(posedge clk) disable iff (!armed)
      rd_en[0] && wr_en[0] && rd_addr[ADDR_W-1:0] == wr_addr[ADDR_W-1:0]);

endmodule

bind vd_ram_1r1w vd_ram_1r1w_sva #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W),
    .COPIES(COPIES)
) u_ram_sva (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
