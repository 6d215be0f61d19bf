// Miter of the unchanged and the mutated miss-tracker watchdog.
module m81_miter #(
    parameter NUM_READS = 256,
    parameter INDEX_W   = $clog2(NUM_READS)
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 abort,
    input wire [         31:0] cfg_wdog_cycles,
    input wire                 pause,
    input wire                 start0_valid,
    input wire [  INDEX_W-1:0] start0_entry,
    input wire                 start1_valid,
    input wire [  INDEX_W-1:0] start1_entry,
    input wire [NUM_READS-1:0] outstanding,
    input wire                 last_valid,
    input wire [  INDEX_W-1:0] last_entry
);

  // RESET AND TRACKER SIDE
  // Both copies start from the same state with reset asserted. An entry is outstanding only once
  // issued, and the tracker's reset clears every issued flag, so no read is outstanding in the
  // cycle after reset.
  reg first = 1'b1;
  reg after_reset_reg = 1'b0;

  always @(posedge clk) begin
    first <= 1'b0;
    after_reset_reg <= !rst_n;
  end

  // UNCHANGED AND MUTATED WATCHDOG
  wire               gold_valid;
  wire [INDEX_W-1:0] gold_entry;
  wire               gate_valid;
  wire [INDEX_W-1:0] gate_entry;

  vd_mshr_expire #(
      .NUM_READS(NUM_READS),
      .INDEX_W  (INDEX_W)
  ) gold (
      .clk(clk),
      .rst_n(rst_n),
      .abort(abort),
      .cfg_wdog_cycles(cfg_wdog_cycles),
      .pause(pause),
      .start0_valid(start0_valid),
      .start0_entry(start0_entry),
      .start1_valid(start1_valid),
      .start1_entry(start1_entry),
      .outstanding(outstanding),
      .last_valid(last_valid),
      .last_entry(last_entry),
      .expire_valid(gold_valid),
      .expire_entry(gold_entry)
  );

  vd_mshr_expire_mutant #(
      .NUM_READS(NUM_READS),
      .INDEX_W  (INDEX_W)
  ) gate (
      .clk(clk),
      .rst_n(rst_n),
      .abort(abort),
      .cfg_wdog_cycles(cfg_wdog_cycles),
      .pause(pause),
      .start0_valid(start0_valid),
      .start0_entry(start0_entry),
      .start1_valid(start1_valid),
      .start1_entry(start1_entry),
      .outstanding(outstanding),
      .last_valid(last_valid),
      .last_entry(last_entry),
      .expire_valid(gate_valid),
      .expire_entry(gate_entry)
  );

  // EQUAL STATE
  // The enables differ only in the cycle after reset, and every other register is equal.
  genvar entry;
  generate
    for (entry = 0; entry < NUM_READS; entry = entry + 1) begin : g_age
      always @* begin
        if (first) assume (gold.age_reg[entry] == gate.age_reg[entry]);
        if (!first) assert (gold.age_reg[entry] == gate.age_reg[entry]);
      end
    end
  endgenerate

  // OUTPUTS
  always @* begin
    if (first) begin
      assume (!rst_n);
      assume (gold.enable_reg == gate.enable_reg);
      assume (gold.step_reg == gate.step_reg);
      assume (gold.reload_reg == gate.reload_reg);
      assume (gold.prescale_reg == gate.prescale_reg);
      assume (gold.scan_reg == gate.scan_reg);
    end
    if (after_reset_reg) assume (outstanding == {NUM_READS{1'b0}});
    if (!first) begin
      assert (gold.step_reg == gate.step_reg);
      assert (gold.reload_reg == gate.reload_reg);
      assert (gold.prescale_reg == gate.prescale_reg);
      assert (gold.scan_reg == gate.scan_reg);
      assert ((gold.enable_reg == gate.enable_reg) || (!gold.enable_reg && after_reset_reg));
      assert (gold_valid == gate_valid);
      assert (gold_entry == gate_entry);
    end
  end

endmodule
