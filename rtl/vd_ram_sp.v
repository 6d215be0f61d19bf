// Single-port RAM wrapper with registered read.
module vd_ram_sp #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output reg  [ WIDTH-1:0] rdata
);

  // STORAGE
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // A write returns X on the read data, as the macros leave it undefined.
  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
        rdata     <= {WIDTH{1'bx}};
      end else begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
