// Behaviour of the kit's register file macros, one read and one write port, as their Liberty views give it.
module vd_model_regfile #(
    parameter WORDS  = 64,
    parameter BITS   = 64,
    parameter ADDR_W = $clog2(WORDS)
) (
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output wire [  BITS-1:0] rdata_out,
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [  BITS-1:0] wdata_in,
    input  wire [  BITS-1:0] wmask_in
);

  reg [BITS-1:0] mem           [0:WORDS-1];
  reg [BITS-1:0] rdata_out_reg;

  // WRITE PORT
  // Bits whose mask is high take the new data.
  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      mem[waddr_in] <= {BITS{1'bx}};
    end
  end

  // READ PORT
  // A read of the word written at the same edge is undefined. The views do not say that the read
  // data holds while the macro is not read, so it turns unknown then, as in the kit's SRAM models.
  always @(posedge rclk) begin
    if (ren_in !== 1'b0) begin
      if (ren_in !== 1'b1 || (wen_in !== 1'b0 && (waddr_in == raddr_in) !== 1'b0)) begin
        rdata_out_reg <= {BITS{1'bx}};
      end else begin
        rdata_out_reg <= mem[raddr_in];
      end
    end else begin
      rdata_out_reg <= {BITS{1'bx}};
    end
  end

  assign rdata_out = rdata_out_reg;

endmodule
