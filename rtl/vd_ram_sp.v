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
    output wire [ WIDTH-1:0] rdata
);

  // Arrays over 4,096 bits are built from macros in the layout build and stay in flops otherwise.
`ifdef VD_RAM_MACROS
  localparam MAX_FLOP_BITS = 4096;
  localparam USE_MACROS = (WIDTH * DEPTH > MAX_FLOP_BITS);
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS) begin : g_macros
      vd_ram_grid_sp #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_grid (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end else begin : g_array
      // STORAGE
      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // A write returns X on the read data, as the macros leave it undefined.
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
            rdata_reg <= {WIDTH{1'bx}};
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
