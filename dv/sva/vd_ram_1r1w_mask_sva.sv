// Checker of the lane-masked wrapper's lane copies, bound beside the two-port checker.
module vd_ram_1r1w_mask_sva #(
    parameter int LANES  = 8,
    parameter int COPIES = 1,
    parameter bit REPORT = 1'b1  // 0 only counts failures, for the checker's own test
) (
    input logic                    clk,
    input logic [COPIES*LANES-1:0] wr_lanes
);

  // LANE COPIES
  int failures = 0;

  function automatic void report(string name);
    failures++;
    if (REPORT) $error("%m: %s failed", name);
  endfunction

  if (COPIES > 1) begin : g_copies
    wire  [LANES-1:0] first_wr_lanes = wr_lanes[LANES-1:0];

    // The wrapper has no reset, so checks start once the lanes have been known for a cycle
    logic             armed;
    initial armed = 1'b0;
    always @(posedge clk) begin
      if (!$isunknown(first_wr_lanes)) armed <= 1'b1;
    end

    for (genvar copy = 1; copy < COPIES; copy++) begin : g_copy
      a_wr_lanes_copy :
      assert property (@(posedge clk) disable iff (!$sampled(
          armed
      )) wr_lanes[copy*LANES+:LANES] === first_wr_lanes)
      else report("a_wr_lanes_copy");
    end
  end

endmodule

bind vd_ram_1r1w_mask vd_ram_1r1w_sva #(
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

bind vd_ram_1r1w_mask vd_ram_1r1w_mask_sva #(
    .LANES (LANES),
    .COPIES(COPIES)
) u_mask_sva (
    .clk     (clk),
    .wr_lanes(wr_lanes)
);
