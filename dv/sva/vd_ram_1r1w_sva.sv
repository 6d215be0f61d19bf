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

  // FIRST COPY
  logic              first_wr_en;
  logic [ADDR_W-1:0] first_wr_addr;
  logic              first_rd_en;
  logic [ADDR_W-1:0] first_rd_addr;

  assign first_wr_en   = wr_en[0];
  assign first_wr_addr = wr_addr[ADDR_W-1:0];
  assign first_rd_en   = rd_en[0];
  assign first_rd_addr = rd_addr[ADDR_W-1:0];

  // The wrapper has no reset, so checks start once the enables have been known for a cycle
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk) begin
    if (!$isunknown({first_wr_en, first_rd_en})) armed <= 1'b1;
  end

  a_wr_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      first_wr_en
  ) && (first_wr_en -> !$isunknown(
      first_wr_addr
  )));

  a_rd_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      first_rd_en
  ) && (first_rd_en -> !$isunknown(
      first_rd_addr
  )));

  a_wr_range :
  assert property (@(posedge clk) disable iff (!armed) first_wr_en |-> 32'(first_wr_addr) < DEPTH);

  a_rd_range :
  assert property (@(posedge clk) disable iff (!armed) first_rd_en |-> 32'(first_rd_addr) < DEPTH);

  // Every group of macros must see the same request as the first. The copy registers start
  // from arbitrary values and agree from their first load on, one edge after the enables are known.
  logic copies_armed;
  initial copies_armed = 1'b0;
  always @(posedge clk) begin
    copies_armed <= armed;
  end

  a_copies_equal :
  assert property (@(posedge clk) disable iff (!copies_armed)
      wr_en == {COPIES{first_wr_en}} && rd_en == {COPIES{first_rd_en}} &&
      (first_wr_en -> wr_addr == {COPIES{first_wr_addr}}) &&
      (first_rd_en -> rd_addr == {COPIES{first_rd_addr}}));

  // COVER POINTS
  c_read_during_write :
  cover property (@(posedge clk) disable iff (!armed) first_rd_en && first_wr_en && first_rd_addr == first_wr_addr);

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
