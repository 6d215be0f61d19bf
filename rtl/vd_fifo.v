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
  // The read mux spans every pointer code, so depths that are not a power of two read zero past
  // the end instead of indexing beyond the array.
  localparam CODES = 1 << ADDR_W;

  genvar slice;
  genvar code;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      localparam LO = slice * SLICE_W;
      localparam W = (LO + SLICE_W > WIDTH) ? (WIDTH - LO) : SLICE_W;

      reg  [      W-1:0] mem        [0:DEPTH-1];
      wire [CODES*W-1:0] read_words;

      always @(posedge clk) begin
        if (push) begin
          mem[wr_ptr_reg] <= in_data[LO+:W];
        end
      end

      for (code = 0; code < CODES; code = code + 1) begin : g_code
        if (code < DEPTH) begin : g_word
          assign read_words[code*W+:W] = mem[code];
        end else begin : g_past_end
          assign read_words[code*W+:W] = {W{1'b0}};
        end
      end

      assign out_data[LO+:W] = read_words[rd_ptr_reg*W+:W];
    end
  endgenerate

endmodule
