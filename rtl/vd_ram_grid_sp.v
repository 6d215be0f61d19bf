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

  // MACRO GROUPS
  // Group k of the macros, in row-major order, takes copy k of the request. Copies past the last
  // group are left unused, which happens where COPIES exceeds the macro count or does not divide
  // it. They are not refused, because a caller sets COPIES for its default parameters and the
  // grid shrinks at smaller ones.
  localparam GRID_MACROS = ROWS * COLS;
  localparam GROUP_MACROS = (GRID_MACROS + COPIES - 1) / COPIES;
  localparam GROUPS = (GRID_MACROS + GROUP_MACROS - 1) / GROUP_MACROS;

  // ADDRESS SPLIT
  // The upper address bits pick the grid row, split from each group's own copy.
  wire [GROUPS*WORD_W-1:0] word;
  wire [ GROUPS*ROW_W-1:0] row_index;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_split
      wire [ADDR_W-1:0] group_addr = addr[group*ADDR_W+:ADDR_W];

      if (ROWS > 1) begin : g_rows
        assign word[group*WORD_W+:WORD_W]    = group_addr[WORD_W-1:0];
        assign row_index[group*ROW_W+:ROW_W] = group_addr[ADDR_W-1:WORD_W];
      end else if (WORD_W > ADDR_W) begin : g_short
        assign word[group*WORD_W+:WORD_W]    = {{(WORD_W - ADDR_W) {1'b0}}, group_addr};
        assign row_index[group*ROW_W+:ROW_W] = 1'b0;
      end else begin : g_full
        assign word[group*WORD_W+:WORD_W]    = group_addr;
        assign row_index[group*ROW_W+:ROW_W] = 1'b0;
      end
    end
  endgenerate

  // ROW DECODE
  // One enable for each group and each row that the group holds, so that no decode gate drives
  // macros of two groups. Rows outside a group are tied off.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GROUPS*ROWS-1:0] row_en;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar row;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_decode
      localparam GROUP_START = group * GROUP_MACROS;
      localparam GROUP_END = (GROUP_START + GROUP_MACROS < GRID_MACROS) ?
          GROUP_START + GROUP_MACROS : GRID_MACROS;
      localparam FIRST_ROW = GROUP_START / COLS;
      localparam LAST_ROW = (GROUP_END - 1) / COLS;
      wire [ROW_W-1:0] group_row = row_index[group*ROW_W+:ROW_W];

      for (row = 0; row < ROWS; row = row + 1) begin : g_group_row
        localparam [ROW_W-1:0] ROW_INDEX = row;

        if (row >= FIRST_ROW && row <= LAST_ROW) begin : g_held
          assign row_en[group*ROWS+row] = en[group] && (group_row == ROW_INDEX);
        end else begin : g_other
          assign row_en[group*ROWS+row] = 1'b0;
        end
      end
    end
  endgenerate

  // WORD PADDING
  // Bits past the word are written with zeros.
  wire [     COLS*BITS-1:0] wdata_pad;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROWS*COLS*BITS-1:0] grid_data;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (PAD_W > 0) begin : g_pad
      assign wdata_pad = {{PAD_W{1'b0}}, wdata};
    end else begin : g_no_pad
      assign wdata_pad = wdata;
    end
  endgenerate

  // MACROS
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        localparam GROUP = (row * COLS + col) / GROUP_MACROS;
        wire              macro_en = row_en[GROUP*ROWS+row];
        wire              macro_we = we[GROUP];
        wire [WORD_W-1:0] macro_word = word[GROUP*WORD_W+:WORD_W];
        wire [  BITS-1:0] data = wdata_pad[col*BITS+:BITS];
        wire [  BITS-1:0] rd_out;

        if (MACRO == 0) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (macro_en),
              .we_in  (macro_we),
              .addr_in(macro_word),
              .wd_in  (data),
              .rd_out (rd_out)
          );
        end else if (MACRO == 1) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (macro_en),
              .we_in  (macro_we),
              .addr_in(macro_word),
              .wd_in  (data),
              .rd_out (rd_out)
          );
        end else if (MACRO == 2) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (macro_en),
              .we_in  (macro_we),
              .addr_in(macro_word),
              .wd_in  (data),
              .rd_out (rd_out)
          );
        end else if (MACRO == 3) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (macro_en),
              .we_in  (macro_we),
              .addr_in(macro_word),
              .wd_in  (data),
              .rd_out (rd_out)
          );
        end else if (MACRO == 4) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (macro_en),
              .we_in  (macro_we),
              .addr_in(macro_word),
              .wd_in  (data),
              .rd_out (rd_out)
          );
        end else if (MACRO == 5) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (macro_en),
              .we_in  (macro_we),
              .addr_in(macro_word),
              .wd_in  (data),
              .rd_out (rd_out)
          );
        end else if (MACRO == 6) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (macro_en),
              .we_in  (macro_we),
              .addr_in(macro_word),
              .wd_in  (data),
              .rd_out (rd_out)
          );
        end else if (MACRO == 7) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (macro_en),
              .we_in  (macro_we),
              .addr_in(macro_word),
              .wd_in  (data),
              .rd_out (rd_out)
          );
        end else begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (macro_en),
              .we_in  (macro_we),
              .addr_in(macro_word),
              .wd_in  (data),
              .rd_out (rd_out)
          );
        end

        assign grid_data[(row*COLS+col)*BITS+:BITS] = rd_out;
      end
    end
  endgenerate

  // READ SELECT AND HOLD
  // The row of every access is kept, so that a write shows the written macro's undefined read
  // data as the wrapper does.
  // The kit does not state that a macro keeps its read data while it is not read, so each
  // slice keeps the last word it read and shows it until the next read. The row and the read
  // flag are kept in one register for every 64 bits of the word, so that no select flop drives
  // more than 64 select cells. Slice s loads from the group that holds its column's macro in row
  // s mod ROWS, which spreads the loads over the groups. The select spans every row code, so a
  // row past the end of a grid whose row count is not a power of two reads zero.
  localparam SELECT_ROWS = 1 << ROW_W;
  localparam SLICE_W = 64;
  localparam SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;

  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      localparam FIRST_BIT = slice * SLICE_W;
      localparam SLICE_BITS = (WIDTH - FIRST_BIT < SLICE_W) ? WIDTH - FIRST_BIT : SLICE_W;
      localparam SLICE_GROUP = ((slice % ROWS) * COLS + FIRST_BIT / BITS) / GROUP_MACROS;
      reg                   read_reg;  // the macros were read at the last edge
      reg  [SLICE_BITS-1:0] hold_reg;
      wire [SLICE_BITS-1:0] fresh_data;

      (* keep *)
      always @(posedge clk) begin
        read_reg <= en[SLICE_GROUP];
      end

      if (ROWS > 1) begin : g_select
        reg  [                 ROW_W-1:0] rd_row_reg;
        wire [SELECT_ROWS*SLICE_BITS-1:0] select_data;

        (* keep *)
        always @(posedge clk) begin
          if (en[SLICE_GROUP]) begin
            rd_row_reg <= row_index[SLICE_GROUP*ROW_W+:ROW_W];
          end
        end

        for (row = 0; row < SELECT_ROWS; row = row + 1) begin : g_select_row
          if (row < ROWS) begin : g_held
            assign select_data[row*SLICE_BITS+:SLICE_BITS] =
                grid_data[row*COLS*BITS+FIRST_BIT+:SLICE_BITS];
          end else begin : g_past_end
            assign select_data[row*SLICE_BITS+:SLICE_BITS] = {SLICE_BITS{1'b0}};
          end
        end

        assign fresh_data = select_data[rd_row_reg*SLICE_BITS+:SLICE_BITS];
      end else begin : g_no_select
        assign fresh_data = grid_data[FIRST_BIT+:SLICE_BITS];
      end

      always @(posedge clk) begin
        if (read_reg) begin
          hold_reg <= fresh_data;
        end
      end

      assign rdata[FIRST_BIT+:SLICE_BITS] = read_reg ? fresh_data : hold_reg;
    end
  endgenerate

  // UNUSED COPIES
  generate
    if (GROUPS < COPIES) begin : g_unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_copies = ^{
        en[COPIES-1:GROUPS], we[COPIES-1:GROUPS], addr[COPIES*ADDR_W-1:GROUPS*ADDR_W]
      };
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
