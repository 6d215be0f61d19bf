// Grid of ASAP7 register file macros with one write and one registered read port.
module vd_ram_grid_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter COPIES = 1
) (
    input  wire                     clk,
    input  wire [       COPIES-1:0] wr_en,
    input  wire [COPIES*ADDR_W-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire [ COPIES*WIDTH-1:0] wr_bits,  // bits written
    input  wire [       COPIES-1:0] rd_en,
    input  wire [COPIES*ADDR_W-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  // MACRO TABLE
  // Words, bits and LEF size in nm of each register file of the kit.
  localparam MACROS = 3;
  // Every macro is charged its LEF area with the kit's 2 um placement rows halo on each side, so
  // a grid of many small macros does not win over a few large ones by a sliver of area.
  localparam HALO = 2000;

  function integer macro_words(input integer macro);
    case (macro)
      0: macro_words = 128;
      1: macro_words = 64;
      default: macro_words = 32;
    endcase
  endfunction

  function integer macro_bits(input integer macro);
    case (macro)
      0: macro_bits = 64;
      1: macro_bits = 64;
      default: macro_bits = 46;
    endcase
  endfunction

  function integer macro_x(input integer macro);
    case (macro)
      0: macro_x = 8360;
      1: macro_x = 8360;
      default: macro_x = 6080;
    endcase
  endfunction

  function integer macro_y(input integer macro);
    case (macro)
      0: macro_y = 33600;
      1: macro_y = 28000;
      default: macro_y = 16800;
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

  // The 128-word register file is never chosen. Its signal pins sit 24 nm from its M4 supply
  // rails, and the router leaves end-of-line and spacing faults at nearly every one of them.
  localparam FIRST_MACRO = 1;
  localparam MACRO = best_macro(FIRST_MACRO);
  localparam WORDS = macro_words(MACRO);
  localparam BITS = macro_bits(MACRO);
  localparam WORD_W = $clog2(WORDS);
  localparam ROWS = (DEPTH + WORDS - 1) / WORDS;
  localparam COLS = (WIDTH + BITS - 1) / BITS;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_W = COLS * BITS - WIDTH;

  // FIRST COPY
  wire [ADDR_W-1:0] first_wr_addr = wr_addr[ADDR_W-1:0];
  wire [ADDR_W-1:0] first_rd_addr = rd_addr[ADDR_W-1:0];

  // ADDRESS SPLIT
  // The upper address bits pick the grid row; the read row is kept for the output select.
  wire [WORD_W-1:0] wr_word;
  wire [WORD_W-1:0] rd_word;
  wire [ ROW_W-1:0] wr_row;
  wire [ ROW_W-1:0] rd_row;

  generate
    if (ROWS > 1) begin : g_rows
      assign wr_word = first_wr_addr[WORD_W-1:0];
      assign rd_word = first_rd_addr[WORD_W-1:0];
      assign wr_row  = first_wr_addr[ADDR_W-1:WORD_W];
      assign rd_row  = first_rd_addr[ADDR_W-1:WORD_W];
    end else if (WORD_W > ADDR_W) begin : g_short
      assign wr_word = {{(WORD_W - ADDR_W) {1'b0}}, first_wr_addr};
      assign rd_word = {{(WORD_W - ADDR_W) {1'b0}}, first_rd_addr};
      assign wr_row  = 1'b0;
      assign rd_row  = 1'b0;
    end else begin : g_full
      assign wr_word = first_wr_addr;
      assign rd_word = first_rd_addr;
      assign wr_row  = 1'b0;
      assign rd_row  = 1'b0;
    end
  endgenerate

  // WORD PADDING
  // Bits past the word are tied to zero and masked off.
  wire [     COLS*BITS-1:0] wr_data_pad;
  wire [     COLS*BITS-1:0] wr_bits_pad;
  wire [ROWS*COLS*BITS-1:0] grid_data;

  generate
    if (PAD_W > 0) begin : g_pad
      assign wr_data_pad = {{PAD_W{1'b0}}, wr_data};
      assign wr_bits_pad = {{PAD_W{1'b0}}, wr_bits[WIDTH-1:0]};
    end else begin : g_no_pad
      assign wr_data_pad = wr_data;
      assign wr_bits_pad = wr_bits[WIDTH-1:0];
    end
  endgenerate

  // MACROS
  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      localparam [ROW_W-1:0] ROW_INDEX = row;
      wire row_wr_en = wr_en[0] && (wr_row == ROW_INDEX);
      wire row_rd_en = rd_en[0] && (rd_row == ROW_INDEX);

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        wire [BITS-1:0] data = wr_data_pad[col*BITS+:BITS];
        wire [BITS-1:0] mask = wr_bits_pad[col*BITS+:BITS];
        wire [BITS-1:0] rdata;

        if (MACRO == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_word),
              .rdata_out(rdata),
              .wen_in   (row_wr_en),
              .waddr_in (wr_word),
              .wdata_in (data),
              .wmask_in (mask)
          );
        end else if (MACRO == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_word),
              .rdata_out(rdata),
              .wen_in   (row_wr_en),
              .waddr_in (wr_word),
              .wdata_in (data),
              .wmask_in (mask)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_word),
              .rdata_out(rdata),
              .wen_in   (row_wr_en),
              .waddr_in (wr_word),
              .wdata_in (data),
              .wmask_in (mask)
          );
        end

        assign grid_data[(row*COLS+col)*BITS+:BITS] = rdata;
      end
    end
  endgenerate

  // READ SELECT
  // The select spans every row code, so a row past the end of a grid whose row count is not a
  // power of two reads zero instead of indexing beyond the grid.
  localparam SELECT_ROWS = 1 << ROW_W;
  wire [COLS*BITS-1:0] rd_data_pad;

  generate
    if (ROWS > 1) begin : g_select
      reg  [                ROW_W-1:0] rd_row_reg;
      wire [SELECT_ROWS*COLS*BITS-1:0] select_data;

      always @(posedge clk) begin
        if (rd_en[0]) begin
          rd_row_reg <= rd_row;
        end
      end

      if (SELECT_ROWS > ROWS) begin : g_past_end
        assign select_data = {{((SELECT_ROWS - ROWS) * COLS * BITS) {1'b0}}, grid_data};
      end else begin : g_all_rows
        assign select_data = grid_data;
      end

      assign rd_data_pad = select_data[rd_row_reg*COLS*BITS+:COLS*BITS];
    end else begin : g_no_select
      assign rd_data_pad = grid_data;
    end
  endgenerate

  assign rd_data = rd_data_pad[WIDTH-1:0];

  generate
    if (PAD_W > 0) begin : g_unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_bits = ^rd_data_pad[COLS*BITS-1:WIDTH];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
