// Grid of ASAP7 single-port SRAM macros with a registered read.
module vd_ram_grid_sp #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter COPIES = 1
) (
    input  wire                     clk,
    input  wire [       COPIES-1:0] en,
    input  wire [       COPIES-1:0] we,
    input  wire [COPIES*ADDR_W-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  // MACRO TABLE
  // Words, bits and LEF size in nm of each single-port SRAM of the kit.
  localparam MACROS = 9;
  // Every macro is charged its LEF area with the kit's 2 um placement rows halo on each side, so
  // a grid of many small macros does not win over a few large ones by a sliver of area.
  localparam HALO = 2000;

  function integer macro_words(input integer macro);
    case (macro)
      0: macro_words = 2048;
      1: macro_words = 256;
      2: macro_words = 256;
      3: macro_words = 256;
      4: macro_words = 128;
      5: macro_words = 64;
      6: macro_words = 64;
      7: macro_words = 64;
      default: macro_words = 64;
    endcase
  endfunction

  function integer macro_bits(input integer macro);
    case (macro)
      0: macro_bits = 39;
      1: macro_bits = 256;
      2: macro_bits = 32;
      3: macro_bits = 34;
      4: macro_bits = 64;
      5: macro_bits = 256;
      6: macro_bits = 21;
      7: macro_bits = 25;
      default: macro_bits = 28;
    endcase
  endfunction

  function integer macro_x(input integer macro);
    case (macro)
      0: macro_x = 20330;
      1: macro_x = 33250;
      2: macro_x = 8360;
      3: macro_x = 8930;
      4: macro_x = 16720;
      5: macro_x = 33250;
      6: macro_x = 5510;
      7: macro_x = 13110;
      default: macro_x = 14630;
    endcase
  endfunction

  function integer macro_y(input integer macro);
    case (macro)
      0: macro_y = 166600;
      1: macro_y = 84000;
      2: macro_y = 42000;
      3: macro_y = 42000;
      4: macro_y = 21600;
      5: macro_y = 46800;
      6: macro_y = 11200;
      7: macro_y = 6000;
      default: macro_y = 6000;
    endcase
  endfunction

  // MACRO CHOICE
  // Cost in units of 0.01 um2, the cheapest grid first in table order.
  function integer grid_cost(input integer macro);
    grid_cost = ((DEPTH + macro_words(macro) - 1) / macro_words(macro)) *
        ((WIDTH + macro_bits(macro) - 1) / macro_bits(macro)) *
        (((macro_x(macro) + 2 * HALO) / 10) * ((macro_y(macro) + 2 * HALO) / 10) / 100);
  endfunction

  function integer best_macro(input integer first);
    integer macro;
    begin
      best_macro = first;
      for (macro = first + 1; macro < MACROS; macro = macro + 1) begin
        if (grid_cost(macro) < grid_cost(best_macro)) begin
          best_macro = macro;
        end
      end
    end
  endfunction

  localparam MACRO = best_macro(0);
  localparam WORDS = macro_words(MACRO);
  localparam BITS = macro_bits(MACRO);
  localparam WORD_W = $clog2(WORDS);
  localparam ROWS = (DEPTH + WORDS - 1) / WORDS;
  localparam COLS = (WIDTH + BITS - 1) / BITS;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_W = COLS * BITS - WIDTH;

  // FIRST COPY
  wire [ADDR_W-1:0] first_addr = addr[ADDR_W-1:0];

  // ADDRESS SPLIT
  // The upper address bits pick the grid row. The row of every access is kept for the output
  // select, so that a write shows the written macro's undefined read data as the wrapper does.
  wire [WORD_W-1:0] word;
  wire [ ROW_W-1:0] row_index;

  generate
    if (ROWS > 1) begin : g_rows
      assign word      = first_addr[WORD_W-1:0];
      assign row_index = first_addr[ADDR_W-1:WORD_W];
    end else if (WORD_W > ADDR_W) begin : g_short
      assign word      = {{(WORD_W - ADDR_W) {1'b0}}, first_addr};
      assign row_index = 1'b0;
    end else begin : g_full
      assign word      = first_addr;
      assign row_index = 1'b0;
    end
  endgenerate

  // WORD PADDING
  // Bits past the word are written with zeros.
  wire [     COLS*BITS-1:0] wdata_pad;
  wire [ROWS*COLS*BITS-1:0] grid_data;

  generate
    if (PAD_W > 0) begin : g_pad
      assign wdata_pad = {{PAD_W{1'b0}}, wdata};
    end else begin : g_no_pad
      assign wdata_pad = wdata;
    end
  endgenerate

  // MACROS
  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      localparam [ROW_W-1:0] ROW_INDEX = row;
      wire row_en = en[0] && (row_index == ROW_INDEX);

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        wire [BITS-1:0] data = wdata_pad[col*BITS+:BITS];
        wire [BITS-1:0] rd_out;

        if (MACRO == 0) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we[0]),
              .addr_in(word),
              .wd_in  (data),
              .rd_out (rd_out)
          );
        end else if (MACRO == 1) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we[0]),
              .addr_in(word),
              .wd_in  (data),
              .rd_out (rd_out)
          );
        end else if (MACRO == 2) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we[0]),
              .addr_in(word),
              .wd_in  (data),
              .rd_out (rd_out)
          );
        end else if (MACRO == 3) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we[0]),
              .addr_in(word),
              .wd_in  (data),
              .rd_out (rd_out)
          );
        end else if (MACRO == 4) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we[0]),
              .addr_in(word),
              .wd_in  (data),
              .rd_out (rd_out)
          );
        end else if (MACRO == 5) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we[0]),
              .addr_in(word),
              .wd_in  (data),
              .rd_out (rd_out)
          );
        end else if (MACRO == 6) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we[0]),
              .addr_in(word),
              .wd_in  (data),
              .rd_out (rd_out)
          );
        end else if (MACRO == 7) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we[0]),
              .addr_in(word),
              .wd_in  (data),
              .rd_out (rd_out)
          );
        end else begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we[0]),
              .addr_in(word),
              .wd_in  (data),
              .rd_out (rd_out)
          );
        end

        assign grid_data[(row*COLS+col)*BITS+:BITS] = rd_out;
      end
    end
  endgenerate

  // READ SELECT
  // The select spans every row code, so a row past the end of a grid whose row count is not a
  // power of two reads zero instead of indexing beyond the grid.
  localparam SELECT_ROWS = 1 << ROW_W;
  wire [COLS*BITS-1:0] rdata_pad;

  generate
    if (ROWS > 1) begin : g_select
      reg  [                ROW_W-1:0] rd_row_reg;
      wire [SELECT_ROWS*COLS*BITS-1:0] select_data;

      always @(posedge clk) begin
        if (en[0]) begin
          rd_row_reg <= row_index;
        end
      end

      if (SELECT_ROWS > ROWS) begin : g_past_end
        assign select_data = {{((SELECT_ROWS - ROWS) * COLS * BITS) {1'b0}}, grid_data};
      end else begin : g_all_rows
        assign select_data = grid_data;
      end

      assign rdata_pad = select_data[rd_row_reg*COLS*BITS+:COLS*BITS];
    end else begin : g_no_select
      assign rdata_pad = grid_data;
    end
  endgenerate

  assign rdata = rdata_pad[WIDTH-1:0];

  generate
    if (PAD_W > 0) begin : g_unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_bits = ^rdata_pad[COLS*BITS-1:WIDTH];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
