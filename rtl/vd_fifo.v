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
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [ADDR_W-1:0] wr_ptr_reg;
  reg [ADDR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] count_reg;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  assign in_ready  = (count_reg != DEPTH[COUNT_W-1:0]);
  assign out_valid = (count_reg != {COUNT_W{1'b0}});
  assign count     = count_reg;

  // Depths that are not a power of two leave pointer codes past the end, which read as zero
  generate
    if ((1 << ADDR_W) == DEPTH) begin : g_pow2
      assign out_data = mem[rd_ptr_reg];
    end else begin : g_guard
      assign out_data = (rd_ptr_reg < DEPTH[ADDR_W-1:0]) ? mem[rd_ptr_reg] : {WIDTH{1'b0}};
    end
  endgenerate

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
  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_reg] <= in_data;
    end
  end

endmodule
