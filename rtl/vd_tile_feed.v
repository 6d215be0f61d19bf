// Operand shift registers and skew lines in front of the interaction array.
module vd_tile_feed #(
    parameter TILE_DIM = 16,
    parameter ROW_W    = $clog2(TILE_DIM)
) (
    input  wire                  clk,
    input  wire                  load_valid,
    input  wire                  load_col,    // 0 row operand, 1 column operand
    input  wire [     ROW_W-1:0] load_index,
    input  wire [         255:0] load_data,
    input  wire [8*TILE_DIM-1:0] window,      // weight columns of one step
    output wire [8*TILE_DIM-1:0] row_data,
    output wire [8*TILE_DIM-1:0] col_data
);

  // Row operands are loaded in slots 0 to TILE_DIM-1 of each 32-cycle beat period and column
  // operands in the next TILE_DIM slots, so rows wait TILE_DIM extra cycles to meet them.

  genvar index;
  generate
    for (index = 0; index < TILE_DIM; index = index + 1) begin : g_lane

      // ROW OPERAND
      reg [255:0] row_shift_reg;
      reg [8*TILE_DIM-1:0] row_delay_reg;

      always @(posedge clk) begin
        if (load_valid && !load_col && (load_index == index)) begin
          row_shift_reg <= load_data;
        end else begin
          row_shift_reg <= {8'd0, row_shift_reg[255:8]};
        end
        row_delay_reg <= {row_delay_reg[8*TILE_DIM-9:0], row_shift_reg[7:0]};
      end

      assign row_data[8*index+:8] = row_delay_reg[8*TILE_DIM-1-:8];

      // COLUMN OPERAND
      reg [255:0] col_shift_reg;

      always @(posedge clk) begin
        if (load_valid && load_col && (load_index == index)) begin
          col_shift_reg <= load_data;
        end else begin
          col_shift_reg <= {8'd0, col_shift_reg[255:8]};
        end
      end

      // WEIGHT SKEW
      // Gram and weight columns never overlap in time and each is zero outside its pass, so they
      // are merged with an OR.
      if (index == 0) begin : g_direct
        assign col_data[7:0] = col_shift_reg[7:0] | window[7:0];
      end else begin : g_skew
        reg [8*index-1:0] skew_reg;
        if (index == 1) begin : g_one
          always @(posedge clk) skew_reg <= window[15:8];
        end else begin : g_many
          always @(posedge clk) skew_reg <= {skew_reg[8*index-9:0], window[8*index+:8]};
        end
        assign col_data[8*index+:8] = col_shift_reg[7:0] | skew_reg[8*index-1-:8];
      end
    end
  endgenerate

endmodule
