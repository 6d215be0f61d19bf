// Output-stationary systolic array of INT8 multipliers with INT32 sums.
module vd_tile_array #(
    parameter TILE_DIM = 16,
    parameter ACC_W    = 32,
    parameter ROW_W    = $clog2(TILE_DIM)
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [    8*TILE_DIM-1:0] row_data,    // byte a enters row a
    input  wire [    8*TILE_DIM-1:0] col_data,    // byte b enters column b
    input  wire                      start,       // first element of a pass at row 0
    input  wire                      capture,
    input  wire [         ROW_W-1:0] result_row,
    output wire [ACC_W*TILE_DIM-1:0] result_data
);

  // LEFT EDGE CONTROL
  // Row a sees the control bits a cycles after row 0, as its operands are skewed.
  reg  [TILE_DIM-2:0] edge_start_reg;
  reg  [TILE_DIM-2:0] edge_capture_reg;
  wire [TILE_DIM-1:0] edge_start = {edge_start_reg, start};
  wire [TILE_DIM-1:0] edge_capture = {edge_capture_reg, capture};

  always @(posedge clk) begin
    if (!rst_n) begin
      edge_start_reg   <= {(TILE_DIM - 1) {1'b0}};
      edge_capture_reg <= {(TILE_DIM - 1) {1'b0}};
    end else begin
      edge_start_reg   <= edge_start[TILE_DIM-2:0];
      edge_capture_reg <= edge_capture[TILE_DIM-2:0];
    end
  end

  // CELLS
  wire [               7:0] row_link    [0:TILE_DIM-1] [  0:TILE_DIM];
  wire [               7:0] col_link    [  0:TILE_DIM] [0:TILE_DIM-1];
  wire                      start_link  [0:TILE_DIM-1] [  0:TILE_DIM];
  wire                      capture_link[0:TILE_DIM-1] [  0:TILE_DIM];
  wire [ACC_W*TILE_DIM-1:0] row_results [0:TILE_DIM-1];

  genvar a;
  genvar b;
  generate
    for (a = 0; a < TILE_DIM; a = a + 1) begin : g_edge_row
      assign row_link[a][0]     = row_data[8*a+:8];
      assign start_link[a][0]   = edge_start[a];
      assign capture_link[a][0] = edge_capture[a];
    end
    for (b = 0; b < TILE_DIM; b = b + 1) begin : g_edge_col
      assign col_link[0][b] = col_data[8*b+:8];
    end
    for (a = 0; a < TILE_DIM; a = a + 1) begin : g_row
      for (b = 0; b < TILE_DIM; b = b + 1) begin : g_col
        vd_tile_pe #(
            .ACC_W(ACC_W)
        ) u_pe (
            .clk        (clk),
            .rst_n      (rst_n),
            .row_in     (row_link[a][b]),
            .col_in     (col_link[a][b]),
            .start_in   (start_link[a][b]),
            .capture_in (capture_link[a][b]),
            .row_out    (row_link[a][b+1]),
            .col_out    (col_link[a+1][b]),
            .start_out  (start_link[a][b+1]),
            .capture_out(capture_link[a][b+1]),
            .result     (row_results[a][ACC_W*b+:ACC_W])
        );
      end
    end
  endgenerate

  // RESULT ROW SELECT
  assign result_data = row_results[result_row];

endmodule
