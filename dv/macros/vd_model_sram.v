// Behaviour of the kit's single-port SRAM macros as their Liberty views give it.
module vd_model_sram #(
    parameter WORDS  = 64,
    parameter BITS   = 32,
    parameter ADDR_W = $clog2(WORDS)
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [  BITS-1:0] wd_in,
    output wire [  BITS-1:0] rd_out
);

  reg [BITS-1:0] mem        [0:WORDS-1];
  reg [BITS-1:0] rd_out_reg;

  // A write leaves the read data undefined, and an unknown enable spoils the read data and, when
  // it may be a write, the addressed word. The read data turns unknown while the macro is not
  // enabled, as in the kit's own models.
  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (ce_in !== 1'b1 || we_in !== 1'b0) begin
        rd_out_reg <= {BITS{1'bx}};
      end else begin
        rd_out_reg <= mem[addr_in];
      end
      if (ce_in === 1'b1 && we_in === 1'b1) begin
        mem[addr_in] <= wd_in;
      end else if (we_in !== 1'b0) begin
        mem[addr_in] <= {BITS{1'bx}};
      end
    end else begin
      rd_out_reg <= {BITS{1'bx}};
    end
  end

  assign rd_out = rd_out_reg;

endmodule
