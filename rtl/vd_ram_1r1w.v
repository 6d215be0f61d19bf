// Two-port RAM wrapper, one write and one registered read port.
module vd_ram_1r1w #(
    parameter WIDTH = 32,
    parameter DEPTH = 256,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter COPIES = 1  // equal copies of the request, one for each group of macros
) (
    input  wire                     clk,
    input  wire [       COPIES-1:0] wr_en,
    input  wire [COPIES*ADDR_W-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire [       COPIES-1:0] rd_en,
    input  wire [COPIES*ADDR_W-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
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
      vd_ram_grid_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W),
          .COPIES(COPIES)
      ) u_grid (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .wr_bits({(COPIES * WIDTH) {1'b1}}),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );
    end else begin : g_array
      // The flop array takes the first copy of the request.
      wire              array_wr_en = wr_en[0];
      wire [ADDR_W-1:0] array_wr_addr = wr_addr[ADDR_W-1:0];
      wire              array_rd_en = rd_en[0];
      wire [ADDR_W-1:0] array_rd_addr = rd_addr[ADDR_W-1:0];

      // STORAGE
      reg  [ WIDTH-1:0] mem                                 [0:DEPTH-1];
      reg  [ WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (array_wr_en) begin
          mem[array_wr_addr] <= wr_data;
        end
      end

      // Reading the address being written gives X, so callers forward the new word themselves.
      always @(posedge clk) begin
        if (array_rd_en) begin
          if (array_wr_en && (array_wr_addr == array_rd_addr)) begin
            rd_data_reg <= {WIDTH{1'bx}};
          end else begin
            rd_data_reg <= mem[array_rd_addr];
          end
        end
      end

      assign rd_data = rd_data_reg;

      if (COPIES > 1) begin : g_unused
        /* verilator lint_off UNUSEDSIGNAL */
        wire unused_copies = ^{
          wr_en[COPIES-1:1],
          wr_addr[COPIES*ADDR_W-1:ADDR_W],
          rd_en[COPIES-1:1],
          rd_addr[COPIES*ADDR_W-1:ADDR_W]
        };
        /* verilator lint_on UNUSEDSIGNAL */
      end
    end
  endgenerate

endmodule
