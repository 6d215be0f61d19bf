// Row read watchdog with coarse ages and an expiry walk over the miss entries.
`include "vd_defines.vh"

module vd_mshr_expire #(
    parameter NUM_READS = 256,
    parameter INDEX_W   = $clog2(NUM_READS)
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 abort,
    input  wire [         31:0] cfg_wdog_cycles,
    input  wire                 pause,            // a row beat waits and none is taken
    input  wire                 start0_valid,     // AR handshake on port 0, the age restarts
    input  wire [  INDEX_W-1:0] start0_entry,
    input  wire                 start1_valid,     // AR handshake on port 1
    input  wire [  INDEX_W-1:0] start1_entry,
    input  wire [NUM_READS-1:0] outstanding,      // issued, live and still missing beats
    input  wire                 last_valid,       // last beat taken this cycle
    input  wire [  INDEX_W-1:0] last_entry,
    output wire                 expire_valid,
    output wire [  INDEX_W-1:0] expire_entry
);

  localparam AGE_W = 4;
  localparam PERIOD_W = 30;
  // A read expires on its ninth step, because its first step can come right after the AR.
  localparam [AGE_W-1:0] AGE_LIMIT = 4'd9;
  localparam integer LAST = NUM_READS - 1;
  localparam [INDEX_W-1:0] LAST_ENTRY = LAST[INDEX_W-1:0];

  // PRESCALER
  // One step is WDOG_CYCLES / 8 rounded up, to keep eight steps from falling short of it.
  reg  [PERIOD_W-1:0] step_reg;
  reg  [PERIOD_W-1:0] reload_reg;
  reg                 enable_reg;
  reg  [PERIOD_W-1:0] prescale_reg;

  wire                counted = enable_reg && !pause;
  wire                tick = counted && (prescale_reg == {PERIOD_W{1'b0}});

  // A shorter setting takes effect at once, a longer one at the next step.
  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg     <= {PERIOD_W{1'b0}};
      reload_reg   <= {PERIOD_W{1'b0}};
      enable_reg   <= 1'b0;
      prescale_reg <= {PERIOD_W{1'b0}};
    end else begin
      step_reg <= {1'b0, cfg_wdog_cycles[31:3]} + {{(PERIOD_W - 1) {1'b0}}, |cfg_wdog_cycles[2:0]};
      reload_reg <= step_reg - 1'b1;
      enable_reg <= (step_reg != {PERIOD_W{1'b0}});
      if (!enable_reg || tick || (prescale_reg > reload_reg)) begin
        prescale_reg <= reload_reg;
      end else if (counted) begin
        prescale_reg <= prescale_reg - 1'b1;
      end
    end
  end

  // AGES
  // Both ports can start a read in one cycle, always of two different entries.
  reg [AGE_W-1:0] age_reg[0:NUM_READS-1];

  genvar entry;
  generate
    for (entry = 0; entry < NUM_READS; entry = entry + 1) begin : g_age
      always @(posedge clk) begin
        if ((start0_valid && (start0_entry == entry)) || (start1_valid && (start1_entry == entry)))
        begin
          age_reg[entry] <= {AGE_W{1'b0}};
        end else if (tick && outstanding[entry] && (age_reg[entry] != AGE_LIMIT)) begin
          age_reg[entry] <= age_reg[entry] + 1'b1;
        end
      end
    end
  endgenerate

  // EXPIRY WALK
  reg  [INDEX_W-1:0] scan_reg;

  // A last beat taken in the visiting cycle wins, and the entry is not expired.
  wire               due = outstanding[scan_reg] && (age_reg[scan_reg] == AGE_LIMIT);
  wire               racing = last_valid && (last_entry == scan_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_reg <= {INDEX_W{1'b0}};
    end else begin
      scan_reg <= (scan_reg == LAST_ENTRY) ? {INDEX_W{1'b0}} : scan_reg + 1'b1;
    end
  end

  assign expire_valid = enable_reg && !abort && due && !racing;
  assign expire_entry = scan_reg;

endmodule
