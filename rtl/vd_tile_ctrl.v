// Pass scheduler of the interaction tile.
module vd_tile_ctrl #(
    parameter TILE_DIM = 16,
    parameter ROW_W    = $clog2(TILE_DIM),
    parameter LIMIT_W  = $clog2(TILE_DIM + 1),
    parameter IDX_W    = 20,
    parameter RING_VALUES = 512 * TILE_DIM
) (
    input  wire               clk,
    input  wire               rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // port name shared by every unit of the top level
    input  wire               abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire               idle,
    // sample from the feature banks
    input  wire               sample_ready,
    input  wire [        4:0] sample_features,
    input  wire [        3:0] sample_r0,
    input  wire               sample_diag,
    input  wire               sample_project,
    input  wire [        8:0] sample_cols,
    input  wire               sample_job_last,
    input  wire               sample_fetch_err,
    output reg                sample_release,
    // weights
    input  wire               weights_ready,
    input  wire               weights_err,
    output reg                proj_done,
    // operand reads, one step per cycle, given a cycle ahead of the read
    output wire               rd_ahead_valid,
    output wire [        4:0] rd_ahead_row,
    output wire [        3:0] rd_ahead_beat,
    output reg                load_valid,
    output reg                load_col,
    output reg  [  ROW_W-1:0] load_index,
    output reg                w_valid,
    output reg  [       15:0] w_addr,
    output reg  [LIMIT_W-1:0] w_limit,
    // array control at row 0
    output wire               array_start,
    output wire               array_capture,
    // captured pass, for the drain
    output reg                cap_valid,
    output reg                cap_proj,
    output reg  [        1:0] cap_block_row,
    output reg  [        4:0] cap_block_col,
    output reg  [        5:0] cap_rows,
    output reg  [        8:0] cap_cols,
    output reg                cap_diag,
    output reg  [  IDX_W-1:0] cap_base,
    output reg  [       13:0] cap_row_base,
    output reg                cap_frontier_valid,
    output reg  [  IDX_W-4:0] cap_frontier,
    // sample descriptor for the reader
    output reg                desc_valid,
    input  wire               desc_space,
    output reg  [        6:0] desc_gram_words,
    output reg  [        3:0] desc_gram_last,
    output reg  [       10:0] desc_proj_words,
    output reg  [        3:0] desc_proj_last,
    output reg                desc_project,
    output reg                desc_fetch_err,
    output reg                desc_proj_err,
    // ring space
    input  wire [  IDX_W-4:0] read_word,
    output wire [  IDX_W-4:0] alloc_word
);

  localparam TOKEN_DELAY = TILE_DIM + 3;
  localparam TD_LESS_ONE = TILE_DIM - 1;
  localparam SLOT_ALL = 2 * TILE_DIM;

  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_SIZE = 2'd1;
  localparam [1:0] S_PLACE = 2'd2;
  localparam [1:0] S_RUN = 2'd3;

  // SAMPLE
  reg [1:0] state_reg;
  reg [5:0] rows_reg;  // F + 1
  reg [3:0] r0_reg;
  reg diag_reg;
  reg project_reg;
  reg [8:0] cols_reg;
  reg job_last_reg;
  reg fetch_err_reg;
  reg [2:0] blocks_reg;
  reg [5:0] col_blocks_reg;
  reg [9:0] gram_total_reg;
  reg [13:0] proj_total_reg;
  reg [IDX_W-1:0] gram_base_reg;
  reg [IDX_W-1:0] proj_base_reg;
  reg [IDX_W-1:0] alloc_reg;
  reg passes_left_reg;

  wire [5:0] rows_next = {1'b0, sample_features} + 6'd1;
  wire [10:0] gram_round = {1'b0, gram_total_reg} + 11'd7;
  wire [14:0] proj_round = {1'b0, proj_total_reg} + 15'd7;
  wire [IDX_W-1:0] gram_span = {{(IDX_W - 11) {1'b0}}, gram_round[10:3], 3'd0};
  wire [IDX_W-1:0] proj_span = {{(IDX_W - 15) {1'b0}}, proj_round[14:3], 3'd0};

  // PASS POSITION
  reg pos_proj_reg;
  reg [1:0] pos_row_reg;  // block row I
  reg [4:0] pos_col_reg;  // block column J, or column block of the projection

  // NEXT PASS
  reg [1:0] next_phase_reg;
  reg [5:0] next_row_end_reg;
  reg [5:0] next_row_start_reg;
  reg [13:0] next_end_reg;
  reg [13:0] next_row_base_reg;
  reg [IDX_W-1:0] next_end_global_reg;
  reg [IDX_W-4:0] next_frontier_reg;
  reg next_row_last_reg;
  reg next_sample_last_reg;
  reg [LIMIT_W-1:0] next_limit_reg;

  wire next_ready = (next_phase_reg == 2'd3);
  wire             pos_row_last = pos_proj_reg ? (pos_col_reg == col_blocks_reg[4:0] - 5'd1) :
      (pos_col_reg == {3'd0, pos_row_reg});
  wire pos_section_last = pos_row_last && ({1'b0, pos_row_reg} == blocks_reg - 3'd1);
  wire [8:0] pos_col_start = {4'd0, pos_col_reg} << ROW_W;
  wire [9:0] cols_left = {1'b0, cols_reg} - {1'b0, pos_col_start};

  // The product of two consecutive numbers is even, so its low bit is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  function [13:0] triangle(input [5:0] rows, input diag);
    reg [11:0] square;
    begin
      square   = {6'd0, rows} * {6'd0, rows - 6'd1};
      triangle = {3'd0, square[11:1]} + (diag ? {8'd0, rows} : 14'd0);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ACTIVE PASS
  reg act_valid_reg;
  reg [8:0] act_step_reg;
  reg act_proj_reg;
  reg [1:0] act_row_reg;
  reg [4:0] act_col_reg;
  reg [15:0] act_waddr_reg;
  reg [LIMIT_W-1:0] act_limit_reg;
  reg act_sample_last_reg;
  reg act_job_last_reg;
  reg act_capture_reg;
  reg acc_live_reg;

  wire [9:0] step_count = {r0_reg, 6'd0};
  wire [8:0] last_step = step_count[8:0] - 9'd1;
  wire act_last = act_valid_reg && (act_step_reg == last_step);
  wire [4:0] slot = act_step_reg[4:0];

  wire [IDX_W-1:0] space_used = next_end_global_reg - {read_word, 3'd0};
  wire space_ok = (space_used <= RING_VALUES[IDX_W-1:0]);
  wire first_proj = pos_proj_reg && (pos_row_reg == 2'd0) && (pos_col_reg == 5'd0);

  wire issue = (state_reg == S_RUN) && passes_left_reg && next_ready &&
      (!act_valid_reg || act_last) && space_ok && (!pos_proj_reg || weights_ready) &&
      (!first_proj || desc_space);
  wire flush = !act_valid_reg && acc_live_reg;
  wire launch = act_valid_reg && (act_step_reg == 9'd0) && act_capture_reg;
  wire place_desc = (state_reg == S_PLACE) && !project_reg;
  wire place_done = (state_reg == S_PLACE) && (project_reg || desc_space);

  wire [6:0] blocks_wide = ({1'b0, rows_reg} + TD_LESS_ONE[6:0]) >> ROW_W;
  wire [9:0] col_blocks_wide = ({1'b0, cols_reg} + TD_LESS_ONE[9:0]) >> ROW_W;
  wire [13:0] gram_triangle = triangle(rows_reg, diag_reg);

  // SAMPLE SEQUENCE
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      state_reg       <= S_IDLE;
      alloc_reg       <= {IDX_W{1'b0}};
      passes_left_reg <= 1'b0;
      next_phase_reg  <= 2'd0;
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (sample_ready && !sample_release) begin
            state_reg <= S_SIZE;
          end
        end
        S_SIZE: state_reg <= S_PLACE;
        S_PLACE: begin
          if (place_done) begin
            state_reg       <= S_RUN;
            alloc_reg       <= alloc_reg + gram_span + (project_reg ? proj_span : {IDX_W{1'b0}});
            passes_left_reg <= 1'b1;
            next_phase_reg  <= 2'd0;
          end
        end
        default: begin
          if (issue) begin
            next_phase_reg <= 2'd0;
            if (next_sample_last_reg) begin
              passes_left_reg <= 1'b0;
            end
          end else if (!next_ready && passes_left_reg) begin
            next_phase_reg <= next_phase_reg + 2'd1;
          end
          if (!passes_left_reg && act_last) begin
            state_reg <= S_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == S_IDLE) begin
      rows_reg      <= rows_next;
      r0_reg        <= sample_r0;
      diag_reg      <= sample_diag;
      project_reg   <= sample_project;
      cols_reg      <= sample_cols;
      job_last_reg  <= sample_job_last;
      fetch_err_reg <= sample_fetch_err;
    end
    if (state_reg == S_SIZE) begin
      blocks_reg     <= blocks_wide[2:0];
      col_blocks_reg <= col_blocks_wide[5:0];
      gram_total_reg <= gram_triangle[9:0];
      proj_total_reg <= rows_reg * cols_reg;
    end
    if (state_reg == S_PLACE) begin
      gram_base_reg <= alloc_reg;
      proj_base_reg <= alloc_reg + gram_span;
    end
  end

  // PASS ORDER
  // Gram blocks row by row over J <= I, then projection blocks row by row.
  always @(posedge clk) begin
    if (state_reg == S_PLACE) begin
      pos_proj_reg <= 1'b0;
      pos_row_reg  <= 2'd0;
      pos_col_reg  <= 5'd0;
    end else if (issue) begin
      if (!pos_row_last) begin
        pos_col_reg <= pos_col_reg + 5'd1;
      end else if (!pos_section_last) begin
        pos_row_reg <= pos_row_reg + 2'd1;
        pos_col_reg <= 5'd0;
      end else begin
        pos_proj_reg <= 1'b1;
        pos_row_reg  <= 2'd0;
        pos_col_reg  <= 5'd0;
      end
    end
  end

  wire [6:0] row_stop = ({5'd0, pos_row_reg} + 7'd1) << ROW_W;

  // NEXT PASS SIZES
  // Ready three cycles after each issue, well inside the 64 cycles of the shortest pass.
  wire [IDX_W-1:0] section_base = pos_proj_reg ? proj_base_reg : gram_base_reg;
  wire [IDX_W-1:0] section_span = pos_proj_reg ? proj_span : gram_span;

  always @(posedge clk) begin
    if (next_phase_reg == 2'd0) begin
      next_row_start_reg <= {4'd0, pos_row_reg} << ROW_W;
      next_row_end_reg <= (row_stop > {1'b0, rows_reg}) ? rows_reg : row_stop[5:0];
      next_row_last_reg <= pos_row_last;
      next_limit_reg     <= (cols_left >= TILE_DIM[9:0]) ? TILE_DIM[LIMIT_W-1:0] :
          cols_left[LIMIT_W-1:0];
      next_sample_last_reg <= pos_section_last && (pos_proj_reg || !project_reg);
    end
    if (next_phase_reg == 2'd1) begin
      next_end_reg <= pos_proj_reg ? next_row_end_reg * cols_reg : triangle(
          next_row_end_reg, diag_reg
      );
      next_row_base_reg <= pos_proj_reg ? next_row_start_reg * cols_reg : triangle(
          next_row_start_reg, diag_reg
      );
    end
  end

  wire [IDX_W-1:0] frontier_end = pos_section_last ? section_base + section_span :
      section_base + {{(IDX_W - 14) {1'b0}}, next_end_reg};

  always @(posedge clk) begin
    next_end_global_reg <= section_base + {{(IDX_W - 14) {1'b0}}, next_end_reg};
    next_frontier_reg   <= frontier_end[IDX_W-1:3];
  end

  // STEPS
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      act_valid_reg <= 1'b0;
      acc_live_reg  <= 1'b0;
    end else begin
      if (issue) begin
        act_valid_reg <= 1'b1;
      end else if (act_last) begin
        act_valid_reg <= 1'b0;
      end
      if (issue) begin
        acc_live_reg <= 1'b1;
      end else if (flush) begin
        acc_live_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      act_step_reg        <= 9'd0;
      act_proj_reg        <= pos_proj_reg;
      act_row_reg         <= pos_row_reg;
      act_col_reg         <= pos_col_reg;
      act_waddr_reg       <= {7'd0, pos_col_start};
      act_limit_reg       <= next_limit_reg;
      act_sample_last_reg <= next_sample_last_reg;
      act_job_last_reg    <= job_last_reg;
      act_capture_reg     <= act_valid_reg;
    end else begin
      act_step_reg  <= act_step_reg + 9'd1;
      act_waddr_reg <= act_waddr_reg + {7'd0, cols_reg};
    end
  end

  // Operand slots: rows of block I in slots 0 to TILE_DIM-1, rows of block J next (Gram only).
  wire                   slot_row = ({1'b0, slot} < TILE_DIM[5:0]);
  wire                   slot_col = !act_proj_reg && !slot_row && ({1'b0, slot} < SLOT_ALL[5:0]);
  wire [      ROW_W-1:0] slot_index = slot[ROW_W-1:0];
  wire [            5:0] row_block = slot_row ? {4'd0, act_row_reg} : {1'd0, act_col_reg};
  wire [            5:0] row_number = (row_block << ROW_W) | {{(6 - ROW_W) {1'b0}}, slot_index};

  reg  [TOKEN_DELAY-1:0] token_start_reg;
  reg  [TOKEN_DELAY-1:0] token_capture_reg;
  reg                    load_pending_reg;
  reg                    load_col_pending_reg;
  reg  [      ROW_W-1:0] load_index_pending_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      load_pending_reg  <= 1'b0;
      load_valid        <= 1'b0;
      w_valid           <= 1'b0;
      token_start_reg   <= {TOKEN_DELAY{1'b0}};
      token_capture_reg <= {TOKEN_DELAY{1'b0}};
      sample_release    <= 1'b0;
      proj_done         <= 1'b0;
      cap_valid         <= 1'b0;
      desc_valid        <= 1'b0;
    end else begin
      load_pending_reg <= act_valid_reg && (slot_row || slot_col);
      load_valid <= load_pending_reg;
      w_valid <= act_valid_reg && act_proj_reg;
      token_start_reg <= {
        token_start_reg[TOKEN_DELAY-2:0], (act_valid_reg && act_step_reg == 9'd0) || flush
      };
      token_capture_reg <= {token_capture_reg[TOKEN_DELAY-2:0], launch || flush};
      sample_release <= act_last && act_sample_last_reg;
      proj_done <= act_last && act_sample_last_reg && act_proj_reg && act_job_last_reg;
      cap_valid <= launch || flush;
      desc_valid <= (place_desc && desc_space) || (issue && first_proj);
    end
  end

  // The feature buffer registers the read itself, one cycle later. It gates the read with its own
  // reset copy, so that no reset of this region reaches the bank enables.
  assign rd_ahead_valid = !abort && act_valid_reg && (slot_row || slot_col) && (row_number < 6'd32);
  assign rd_ahead_row = row_number[4:0];
  assign rd_ahead_beat = act_step_reg[8:5];

  assign array_start = token_start_reg[TOKEN_DELAY-1];
  assign array_capture = token_capture_reg[TOKEN_DELAY-1];

  always @(posedge clk) begin
    load_col_pending_reg   <= !slot_row;
    load_index_pending_reg <= slot_index;
    load_col               <= load_col_pending_reg;
    load_index             <= load_index_pending_reg;
    w_addr                 <= act_waddr_reg;
    w_limit                <= act_limit_reg;
  end

  // PASS RECORDS
  // A record follows its pass from issue to the array, waits while the next pass runs if the two
  // are back to back, and moves to the drain with the capture token.
  localparam REC_W = 1 + 2 + 5 + IDX_W + 14 + 1 + (IDX_W - 3) + 6 + 9 + 1;

  wire [REC_W-1:0] next_rec = {
    pos_proj_reg,
    pos_row_reg,
    pos_col_reg,
    section_base,
    next_row_base_reg,
    next_row_last_reg,
    next_frontier_reg,
    rows_reg,
    cols_reg,
    diag_reg
  };
  reg [REC_W-1:0] acc_rec_reg;
  reg [REC_W-1:0] held_rec_reg;

  always @(posedge clk) begin
    if (issue) begin
      acc_rec_reg <= next_rec;
      if (act_valid_reg) begin
        held_rec_reg <= acc_rec_reg;
      end
    end
    if (flush || launch) begin
      {cap_proj, cap_block_row, cap_block_col, cap_base, cap_row_base, cap_frontier_valid,
       cap_frontier, cap_rows, cap_cols, cap_diag} <= flush ? acc_rec_reg : held_rec_reg;
    end
  end

  // DESCRIPTORS
  always @(posedge clk) begin
    if (place_desc || (issue && first_proj)) begin
      desc_gram_words <= gram_round[9:3];
      desc_gram_last  <= {1'b0, gram_total_reg[2:0] - 3'd1} + 4'd1;
      desc_proj_words <= proj_round[13:3];
      desc_proj_last  <= {1'b0, proj_total_reg[2:0] - 3'd1} + 4'd1;
      desc_project    <= project_reg;
      desc_fetch_err  <= fetch_err_reg;
      desc_proj_err   <= project_reg && weights_err;
    end
  end

  assign alloc_word = alloc_reg[IDX_W-1:3];

  // Sizes are narrower than their arithmetic, and sections start on whole words.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = ^{blocks_wide[6:3], col_blocks_wide[9:6], col_blocks_reg[5], gram_triangle[13:10],
                       frontier_end[2:0], step_count[9], alloc_reg[2:0], gram_round[2:0],
                       proj_round[2:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  assign idle = (state_reg == S_IDLE) && !act_valid_reg && !acc_live_reg &&
      (token_capture_reg == {TOKEN_DELAY{1'b0}}) && !sample_release && !cap_valid && !desc_valid;

endmodule
