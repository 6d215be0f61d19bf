// Two-port RAM wrapper with a write enable for each lane of the word.
module vd_ram_1r1w_mask #(
    parameter WIDTH  = 256,
    parameter DEPTH  = 512,
    parameter LANES  = 8,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire [ LANES-1:0] wr_lanes,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  localparam LANE_W = WIDTH / LANES;

  wire             wr_en = |wr_lanes;
  wire [WIDTH-1:0] wr_bits;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_bits
      assign wr_bits[lane*LANE_W+:LANE_W] = {LANE_W{wr_lanes[lane]}};
    end
  endgenerate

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
          .ADDR_W(ADDR_W)
      ) u_grid (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .wr_bits(wr_bits),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );
    end else begin : g_array
      // STORAGE
      reg [WIDTH-1:0] mem         [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= (mem[wr_addr] & ~wr_bits) | (wr_data & wr_bits);
        end
      end

      // Reading the address being written gives X, so callers forward the new lanes themselves.
      always @(posedge clk) begin
        if (rd_en) begin
          if (wr_en && (wr_addr == rd_addr)) begin
            rd_data_reg <= {WIDTH{1'bx}};
          end else begin
            rd_data_reg <= mem[rd_addr];
          end
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
