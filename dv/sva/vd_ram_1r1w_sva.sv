// Checker for the two-port RAM wrapper.
module vd_ram_1r1w_sva #(
    parameter int DEPTH  = 256,
    parameter int ADDR_W = 8,
    parameter int COPIES = 1,
    parameter bit REPORT = 1'b1  // 0 only counts failures, for the checker's own test
) (
    input logic                     clk,
    input logic [       COPIES-1:0] wr_en,
    input logic [COPIES*ADDR_W-1:0] wr_addr,
    input logic [       COPIES-1:0] rd_en,
    input logic [COPIES*ADDR_W-1:0] rd_addr
);

  // FIRST COPY
  wire               first_wr_en = wr_en[0];
  wire  [ADDR_W-1:0] first_wr_addr = wr_addr[ADDR_W-1:0];
  wire               first_rd_en = rd_en[0];
  wire  [ADDR_W-1:0] first_rd_addr = rd_addr[ADDR_W-1:0];

  // The wrapper has no reset, so checks start once the enables have been known for a cycle
  logic              armed;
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

  // REQUEST COPIES
  // Addresses need no reset, so their copies can differ after a random start. They are compared
  // from the first request of their port on, and the enables in every armed cycle.
  int failures = 0;

  function automatic void report(string name);
    failures++;
    if (REPORT) $error("%m: %s failed", name);
  endfunction

  // Copy registers start from arbitrary values after a random start, and they agree from their
  // first load on, one edge after the enables are known.
  if (COPIES > 1) begin : g_copies
    logic copies_armed;
    logic wr_seen;
    logic rd_seen;

    initial begin
      copies_armed = 1'b0;
      wr_seen = 1'b0;
      rd_seen = 1'b0;
    end

    always @(posedge clk) begin
      copies_armed <= armed;
      if (copies_armed && first_wr_en) wr_seen <= 1'b1;
      if (copies_armed && first_rd_en) rd_seen <= 1'b1;
    end

    for (genvar copy = 1; copy < COPIES; copy++) begin : g_copy
      a_wr_en_copy :
      assert property (@(posedge clk) disable iff (!copies_armed) wr_en[copy] === first_wr_en)
      else report("a_wr_en_copy");

      a_wr_addr_copy :
      assert property (@(posedge clk) disable iff (!copies_armed) (wr_seen || first_wr_en) |->
          wr_addr[copy*ADDR_W+:ADDR_W] === first_wr_addr)
      else report("a_wr_addr_copy");

      a_rd_en_copy :
      assert property (@(posedge clk) disable iff (!copies_armed) rd_en[copy] === first_rd_en)
      else report("a_rd_en_copy");

      a_rd_addr_copy :
      assert property (@(posedge clk) disable iff (!copies_armed) (rd_seen || first_rd_en) |->
          rd_addr[copy*ADDR_W+:ADDR_W] === first_rd_addr)
      else report("a_rd_addr_copy");
    end
  end

  // COVER POINTS
  c_read_during_write :
  cover property (@(posedge clk) disable iff (!armed) first_rd_en && first_wr_en &&
      first_rd_addr == first_wr_addr);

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
