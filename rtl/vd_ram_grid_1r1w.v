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
  wire [GROUPS*WORD_W-1:0] wr_word;
  wire [GROUPS*WORD_W-1:0] rd_word;
  wire [ GROUPS*ROW_W-1:0] wr_row;
  wire [ GROUPS*ROW_W-1:0] rd_row;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_split
      wire [ADDR_W-1:0] group_wr_addr = wr_addr[group*ADDR_W+:ADDR_W];
      wire [ADDR_W-1:0] group_rd_addr = rd_addr[group*ADDR_W+:ADDR_W];

      if (ROWS > 1) begin : g_rows
        assign wr_word[group*WORD_W+:WORD_W] = group_wr_addr[WORD_W-1:0];
        assign rd_word[group*WORD_W+:WORD_W] = group_rd_addr[WORD_W-1:0];
        assign wr_row[group*ROW_W+:ROW_W]    = group_wr_addr[ADDR_W-1:WORD_W];
        assign rd_row[group*ROW_W+:ROW_W]    = group_rd_addr[ADDR_W-1:WORD_W];
      end else if (WORD_W > ADDR_W) begin : g_short
        assign wr_word[group*WORD_W+:WORD_W] = {{(WORD_W - ADDR_W) {1'b0}}, group_wr_addr};
        assign rd_word[group*WORD_W+:WORD_W] = {{(WORD_W - ADDR_W) {1'b0}}, group_rd_addr};
        assign wr_row[group*ROW_W+:ROW_W]    = 1'b0;
        assign rd_row[group*ROW_W+:ROW_W]    = 1'b0;
      end else begin : g_full
        assign wr_word[group*WORD_W+:WORD_W] = group_wr_addr;
        assign rd_word[group*WORD_W+:WORD_W] = group_rd_addr;
        assign wr_row[group*ROW_W+:ROW_W]    = 1'b0;
        assign rd_row[group*ROW_W+:ROW_W]    = 1'b0;
      end
    end
  endgenerate

  // ROW DECODE
  // One enable for each group and each row that the group holds, so that no decode gate drives
  // macros of two groups. Rows outside a group are tied off.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GROUPS*ROWS-1:0] wr_row_en;
  wire [GROUPS*ROWS-1:0] rd_row_en;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar row;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_decode
      localparam GROUP_START = group * GROUP_MACROS;
      localparam GROUP_END = (GROUP_START + GROUP_MACROS < GRID_MACROS) ?
          GROUP_START + GROUP_MACROS : GRID_MACROS;
      localparam FIRST_ROW = GROUP_START / COLS;
      localparam LAST_ROW = (GROUP_END - 1) / COLS;
      wire [ROW_W-1:0] group_wr_row = wr_row[group*ROW_W+:ROW_W];
      wire [ROW_W-1:0] group_rd_row = rd_row[group*ROW_W+:ROW_W];

      for (row = 0; row < ROWS; row = row + 1) begin : g_group_row
        localparam [ROW_W-1:0] ROW_INDEX = row;

        if (row >= FIRST_ROW && row <= LAST_ROW) begin : g_held
          assign wr_row_en[group*ROWS+row] = wr_en[group] && (group_wr_row == ROW_INDEX);
          assign rd_row_en[group*ROWS+row] = rd_en[group] && (group_rd_row == ROW_INDEX);
        end else begin : g_other
          assign wr_row_en[group*ROWS+row] = 1'b0;
          assign rd_row_en[group*ROWS+row] = 1'b0;
        end
      end
    end
  endgenerate

  // WORD PADDING
  // Bits past the word are tied to zero and masked off.
  // Each group's mask copy spans the word, of which the group takes its own columns.
  wire [       COLS*BITS-1:0] wr_data_pad;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GROUPS*COLS*BITS-1:0] wr_bits_pad;
  wire [  ROWS*COLS*BITS-1:0] grid_data;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (PAD_W > 0) begin : g_pad
      assign wr_data_pad = {{PAD_W{1'b0}}, wr_data};
    end else begin : g_no_pad
      assign wr_data_pad = wr_data;
    end

    for (group = 0; group < GROUPS; group = group + 1) begin : g_mask
      if (PAD_W > 0) begin : g_mask_pad
        assign wr_bits_pad[group*COLS*BITS+:COLS*BITS] = {
          {PAD_W{1'b0}}, wr_bits[group*WIDTH+:WIDTH]
        };
      end else begin : g_mask_full
        assign wr_bits_pad[group*COLS*BITS+:COLS*BITS] = wr_bits[group*WIDTH+:WIDTH];
      end
    end
  endgenerate

  // MACROS
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        localparam GROUP = (row * COLS + col) / GROUP_MACROS;
        wire              macro_wr_en = wr_row_en[GROUP*ROWS+row];
        wire              macro_rd_en = rd_row_en[GROUP*ROWS+row];
        wire [WORD_W-1:0] macro_wr_word = wr_word[GROUP*WORD_W+:WORD_W];
        wire [WORD_W-1:0] macro_rd_word = rd_word[GROUP*WORD_W+:WORD_W];
        wire [  BITS-1:0] data = wr_data_pad[col*BITS+:BITS];
        wire [  BITS-1:0] mask = wr_bits_pad[GROUP*COLS*BITS+col*BITS+:BITS];
        wire [  BITS-1:0] rdata;

        if (MACRO == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (macro_rd_en),
              .raddr_in (macro_rd_word),
              .rdata_out(rdata),
              .wen_in   (macro_wr_en),
              .waddr_in (macro_wr_word),
              .wdata_in (data),
              .wmask_in (mask)
          );
        end else if (MACRO == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (macro_rd_en),
              .raddr_in (macro_rd_word),
              .rdata_out(rdata),
              .wen_in   (macro_wr_en),
              .waddr_in (macro_wr_word),
              .wdata_in (data),
              .wmask_in (mask)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (macro_rd_en),
              .raddr_in (macro_rd_word),
              .rdata_out(rdata),
              .wen_in   (macro_wr_en),
              .waddr_in (macro_wr_word),
              .wdata_in (data),
              .wmask_in (mask)
          );
        end

        assign grid_data[(row*COLS+col)*BITS+:BITS] = rdata;
      end
    end
  endgenerate

  // READ SELECT AND HOLD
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
        read_reg <= rd_en[SLICE_GROUP];
      end

      if (ROWS > 1) begin : g_select
        reg  [                 ROW_W-1:0] rd_row_reg;
        wire [SELECT_ROWS*SLICE_BITS-1:0] select_data;

        (* keep *)
        always @(posedge clk) begin
          if (rd_en[SLICE_GROUP]) begin
            rd_row_reg <= rd_row[SLICE_GROUP*ROW_W+:ROW_W];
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

      assign rd_data[FIRST_BIT+:SLICE_BITS] = read_reg ? fresh_data : hold_reg;
    end
  endgenerate

  // UNUSED COPIES
  generate
    if (GROUPS < COPIES) begin : g_unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_copies = ^{
        wr_en[COPIES-1:GROUPS],
        wr_addr[COPIES*ADDR_W-1:GROUPS*ADDR_W],
        wr_bits[COPIES*WIDTH-1:GROUPS*WIDTH],
        rd_en[COPIES-1:GROUPS],
        rd_addr[COPIES*ADDR_W-1:GROUPS*ADDR_W]
      };
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
