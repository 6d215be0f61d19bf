// Single-port RAM wrapper with registered read.
module vd_ram_sp #(
    parameter WIDTH = 32,
    parameter DEPTH = 256,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter COPIES = 1  // equal copies of the request, one for each group of macros
) (
    input  wire                     clk,
    input  wire [       COPIES-1:0] en,
    input  wire [       COPIES-1:0] we,
    input  wire [COPIES*ADDR_W-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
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
          .ADDR_W(ADDR_W),
          .COPIES(COPIES)
      ) u_grid (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end else begin : g_array
      // The flop array takes the first copy of the request.
      wire              array_en = en[0];
      wire              array_we = we[0];
      wire [ADDR_W-1:0] array_addr = addr[ADDR_W-1:0];

      // STORAGE
      reg  [ WIDTH-1:0] mem                           [0:DEPTH-1];
      reg  [ WIDTH-1:0] rdata_reg;

      // A write returns X on the read data, as the macros leave it undefined.
      always @(posedge clk) begin
        if (array_en) begin
          if (array_we) begin
            mem[array_addr] <= wdata;
            rdata_reg <= {WIDTH{1'bx}};
          end else begin
            rdata_reg <= mem[array_addr];
          end
        end
      end

      assign rdata = rdata_reg;

      if (COPIES > 1) begin : g_unused
        /* verilator lint_off UNUSEDSIGNAL */
        wire unused_copies = ^{en[COPIES-1:1], we[COPIES-1:1], addr[COPIES*ADDR_W-1:ADDR_W]};
        /* verilator lint_on UNUSEDSIGNAL */
      end
    end
  endgenerate

endmodule
