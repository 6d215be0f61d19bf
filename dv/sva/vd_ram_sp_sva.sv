// Checker for the single-port RAM wrapper.
module vd_ram_sp_sva #(
    parameter int DEPTH  = 256,
    parameter int ADDR_W = 8,
    parameter int COPIES = 1,
    parameter bit REPORT = 1'b1  // 0 only counts failures, for the checker's own test
) (
    input logic                     clk,
    input logic [       COPIES-1:0] en,
    // compared between copies only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [       COPIES-1:0] we,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [COPIES*ADDR_W-1:0] addr
);

  // FIRST COPY
  wire               first_en = en[0];
  wire  [ADDR_W-1:0] first_addr = addr[ADDR_W-1:0];

  // The wrapper has no reset, so checks start once the enables have been known for a cycle
  logic              armed;
  initial armed = 1'b0;
  always @(posedge clk) begin
    if (!$isunknown(first_en)) armed <= 1'b1;
  end

  a_en_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      first_en
  ) && (first_en -> !$isunknown(
      first_addr
  )));

  a_range :
  assert property (@(posedge clk) disable iff (!armed) first_en |-> 32'(first_addr) < DEPTH);

  // REQUEST COPIES
  // The write enable and the address may go without reset, so their copies can differ after a
  // random start. They are compared from the first access on, the enables in every armed cycle.
  int failures = 0;

  function automatic void report(string name);
    failures++;
    if (REPORT) $error("%m: %s failed", name);
  endfunction

  if (COPIES > 1) begin : g_copies
    wire  first_we = we[0];
    logic seen;

    initial seen = 1'b0;
    always @(posedge clk) begin
      if (armed && first_en) seen <= 1'b1;
    end

    for (genvar copy = 1; copy < COPIES; copy++) begin : g_copy
      a_en_copy :
      assert property (@(posedge clk) disable iff (!$sampled(armed)) en[copy] === first_en)
      else report("a_en_copy");

      a_we_copy :
      assert property (@(posedge clk) disable iff (!$sampled(
          armed
      )) (seen || first_en) |-> we[copy] === first_we)
      else report("a_we_copy");

      a_addr_copy :
      assert property (@(posedge clk) disable iff (!$sampled(
          armed
      )) (seen || first_en) |-> addr[copy*ADDR_W+:ADDR_W] === first_addr)
      else report("a_addr_copy");
    end
  end

endmodule

bind vd_ram_sp vd_ram_sp_sva #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W),
    .COPIES(COPIES)
) u_ram_sva (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);
