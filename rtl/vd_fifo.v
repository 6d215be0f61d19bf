// Synchronous first-word-fall-through FIFO in flops.
module vd_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,      // synchronous flush
    input  wire               in_valid,
    output wire               in_ready,
    input  wire [  WIDTH-1:0] in_data,
    output wire               out_valid,
    input  wire               out_ready,
    output wire [  WIDTH-1:0] out_data,
    output wire [COUNT_W-1:0] count
);

  // STORAGE
  // Wide FIFOs are kept as several arrays of at most 4,096 bits, the largest
  // the flow builds from flops.
  localparam MAX_BITS = 4096;
  localparam SLICE_W = (DEPTH >= MAX_BITS) ? 1 : ((WIDTH * DEPTH <= MAX_BITS) ? WIDTH : (MAX_BITS / DEPTH));
  localparam SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;

  reg [ADDR_W-1:0] wr_ptr_reg;
  reg [ADDR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] count_reg;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  assign in_ready  = (count_reg != DEPTH[COUNT_W-1:0]);
  assign out_valid = (count_reg != {COUNT_W{1'b0}});
  assign count     = count_reg;

  // POINTERS
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr_reg <= {ADDR_W{1'b0}};
      rd_ptr_reg <= {ADDR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      case ({
        push, pop
      })
        2'b10:   count_reg <= count_reg + 1'b1;
        2'b01:   count_reg <= count_reg - 1'b1;
        default: count_reg <= count_reg;
      endcase
    end
  end

  // DATA
  // Depths that are not a power of two leave pointer codes past the end, which read as zero
  wire rd_in_range = ((1 << ADDR_W) == DEPTH) || (rd_ptr_reg < DEPTH[ADDR_W-1:0]);

  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      localparam LO = slice * SLICE_W;
      localparam W = (LO + SLICE_W > WIDTH) ? (WIDTH - LO) : SLICE_W;

      reg [W-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (push) begin
          mem[wr_ptr_reg] <= in_data[LO+:W];
        end
      end

      assign out_data[LO+:W] = rd_in_range ? mem[rd_ptr_reg] : {W{1'b0}};
    end
  endgenerate

endmodule
