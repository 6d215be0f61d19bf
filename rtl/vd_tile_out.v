// Result ring of the interaction tile, filled from the array and read out in packed order.
`include "vd_defines.vh"

module vd_tile_out #(
    parameter TILE_DIM = 16,
    parameter ACC_W    = 32,
    parameter ROW_W    = $clog2(TILE_DIM),
    parameter IDX_W    = 20
) (
    input  wire                      clk,
    input  wire                      rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // port name shared by every unit of the top level
    input  wire                      abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                      idle,
    // captured pass
    input  wire                      cap_valid,
    input  wire                      cap_proj,
    input  wire [               1:0] cap_block_row,
    input  wire [               4:0] cap_block_col,
    input  wire [               5:0] cap_rows,
    input  wire [               8:0] cap_cols,
    input  wire                      cap_diag,
    input  wire [         IDX_W-1:0] cap_base,
    input  wire [              13:0] cap_row_base,
    input  wire                      cap_frontier_valid,
    input  wire [         IDX_W-4:0] cap_frontier,
    output wire [         ROW_W-1:0] result_row,
    input  wire [ACC_W*TILE_DIM-1:0] result_data,
    // sample descriptors
    input  wire                      desc_valid,
    output wire                      desc_space,
    input  wire [               6:0] desc_gram_words,
    input  wire [               3:0] desc_gram_last,
    input  wire [              10:0] desc_proj_words,
    input  wire [               3:0] desc_proj_last,
    input  wire                      desc_project,
    input  wire                      desc_fetch_err,
    input  wire                      desc_proj_err,
    output wire [         IDX_W-4:0] read_word,
    // results
    output wire                      tr_valid,
    input  wire                      tr_ready,
    output wire [             255:0] tr_data,
    output wire [               3:0] tr_count,
    output wire                      tr_proj,
    output wire                      tr_sample_last,
    output wire [              31:0] tr_status,
    // drain activity, for the checker
    output wire                      draining
);

  localparam RING_WORDS = 64 * TILE_DIM;
  localparam RING_W = $clog2(RING_WORDS);
  localparam CHUNKS = TILE_DIM / 8;
  localparam CHUNK_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam CHUNK_SHIFT = (CHUNKS > 1) ? $clog2(CHUNKS) : 0;
  localparam CHUNK_LAST = CHUNKS - 1;
  localparam STEPS = TILE_DIM * CHUNKS;
  localparam STEP_W = $clog2(STEPS + 1);
  // Every cell holds its sum 3 * TILE_DIM + 4 cycles after the capture is launched.
  localparam DRAIN_WAIT = 3 * TILE_DIM + 4;
  localparam WAIT_W = $clog2(DRAIN_WAIT + 1);
  localparam DESC_W = 7 + 4 + 11 + 4 + 3;
  localparam BEAT_W = 256 + 4 + 1 + 1 + 32;
  localparam STEP_LAST = STEPS - 1;

  // DRAIN CONTROL
  // A captured record waits in the first register set while the previous one may still drain.
  localparam REC_W = 1 + 2 + 5 + 6 + 9 + 1 + IDX_W + 14 + 1 + (IDX_W - 3);

  reg               wait_active_reg;
  reg  [WAIT_W-1:0] wait_count_reg;
  reg               drain_active_reg;
  reg  [STEP_W-1:0] drain_step_reg;
  reg  [ REC_W-1:0] wait_rec_reg;
  reg  [REC_W-15:0] drain_rec_reg;
  reg  [      13:0] row_base_reg;

  wire              rec_proj;
  wire [       1:0] rec_block_row;
  wire [       4:0] rec_block_col;
  wire [       5:0] rec_rows;
  wire [       8:0] rec_cols;
  wire              rec_diag;
  wire [ IDX_W-1:0] rec_base;
  wire              rec_frontier_valid;
  wire [ IDX_W-4:0] rec_frontier;
  wire [      13:0] wait_row_base = wait_rec_reg[IDX_W-3+14:IDX_W-3+1];

  assign {rec_proj, rec_block_row, rec_block_col, rec_rows, rec_cols, rec_diag, rec_base,
          rec_frontier_valid, rec_frontier} = drain_rec_reg;

  wire [STEP_W-1:0] drain_row_wide = drain_step_reg >> CHUNK_SHIFT;
  wire [ROW_W-1:0] drain_row = drain_row_wide[ROW_W-1:0];
  wire [5:0] drain_index = ({4'd0, rec_block_row} << ROW_W) | {{(6 - ROW_W) {1'b0}}, drain_row};
  wire [CHUNK_W-1:0] drain_chunk = (CHUNKS > 1) ? drain_step_reg[CHUNK_W-1:0] : {CHUNK_W{1'b0}};
  wire drain_row_end = (drain_chunk == CHUNK_LAST[CHUNK_W-1:0]);
  wire drain_last = drain_active_reg && (drain_step_reg == STEP_LAST[STEP_W-1:0]);
  wire wait_done = wait_active_reg && (wait_count_reg == {{(WAIT_W - 1) {1'b0}}, 1'b1});

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      wait_active_reg  <= 1'b0;
      wait_count_reg   <= {WAIT_W{1'b0}};
      drain_active_reg <= 1'b0;
      drain_step_reg   <= {STEP_W{1'b0}};
    end else begin
      if (cap_valid) begin
        wait_active_reg <= 1'b1;
        wait_count_reg  <= DRAIN_WAIT[WAIT_W-1:0];
      end else if (wait_active_reg) begin
        wait_count_reg <= wait_count_reg - 1'b1;
        if (wait_done) begin
          wait_active_reg <= 1'b0;
        end
      end
      if (wait_done) begin
        drain_active_reg <= 1'b1;
        drain_step_reg   <= {STEP_W{1'b0}};
      end else if (drain_active_reg) begin
        drain_step_reg <= drain_step_reg + 1'b1;
        if (drain_last) begin
          drain_active_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cap_valid) begin
      wait_rec_reg <= {
        cap_proj,
        cap_block_row,
        cap_block_col,
        cap_rows,
        cap_cols,
        cap_diag,
        cap_base,
        cap_row_base,
        cap_frontier_valid,
        cap_frontier
      };
    end
    if (wait_done) begin
      drain_rec_reg <= {wait_rec_reg[REC_W-1:IDX_W-3+15], wait_rec_reg[IDX_W-3:0]};
      row_base_reg  <= wait_row_base;
    end else if (drain_active_reg && drain_row_end) begin
      row_base_reg <= row_base_reg + (rec_proj ? {5'd0, rec_cols} :
          {8'd0, drain_index} + {13'd0, rec_diag});
    end
  end

  // DRAIN SELECT
  wire [ 9:0] chunk_col = ({5'd0, rec_block_col} << ROW_W) + ({{(10 - CHUNK_W) {1'b0}}, drain_chunk} << 3);
  wire [9:0] col_limit = rec_proj ? {1'b0, rec_cols} : {4'd0, drain_index} + {9'd0, rec_diag};
  wire [9:0] cols_left = col_limit - chunk_col;
  wire row_inside = drain_index < rec_rows;
  wire [ 3:0] chunk_count = !row_inside || (col_limit <= chunk_col) ? 4'd0 :
      (cols_left >= 10'd8) ? 4'd8 : cols_left[3:0];
  wire [IDX_W-1:0] chunk_index = rec_base + {{(IDX_W - 14) {1'b0}}, row_base_reg} +
      {{(IDX_W - 10) {1'b0}}, chunk_col};

  assign result_row = drain_row;

  wire [8*ACC_W-1:0] chunk_values;

  generate
    if (CHUNKS > 1) begin : g_chunks
      assign chunk_values = result_data[8*ACC_W*drain_chunk+:8*ACC_W];
    end else begin : g_one_chunk
      assign chunk_values = result_data;
    end
  endgenerate

  reg               sel_valid_reg;
  reg               sel_last_reg;
  reg [        3:0] sel_count_reg;
  reg [  IDX_W-1:0] sel_index_reg;
  reg [8*ACC_W-1:0] sel_values_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      sel_valid_reg <= 1'b0;
      sel_last_reg  <= 1'b0;
    end else begin
      sel_valid_reg <= drain_active_reg;
      sel_last_reg  <= drain_last;
    end
  end

  always @(posedge clk) begin
    sel_count_reg  <= chunk_count;
    sel_index_reg  <= chunk_index;
    sel_values_reg <= chunk_values;
  end

  // LANE ROTATE
  // Value e of a chunk lands in lane (index + e) mod 8, one word further on when it wraps.
  reg     [       7:0] lane_en_reg;
  reg     [ ACC_W-1:0] lane_data_reg                          [0:7];
  reg                  lane_last_reg;
  wire    [       2:0] first_lane = sel_index_reg[2:0];
  wire    [RING_W-1:0] first_word = sel_index_reg[RING_W+2:3];

  integer              lane;
  wire    [       7:0] lane_offsets_ok;

  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < 8; lane_index = lane_index + 1) begin : g_lane_en
      wire [2:0] offset = lane_index[2:0] - first_lane;
      assign lane_offsets_ok[lane_index] = ({1'b0, offset} < sel_count_reg);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      lane_en_reg <= 8'd0;
    end else begin
      lane_en_reg <= sel_valid_reg ? lane_offsets_ok : 8'd0;
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      lane_data_reg[lane] <= sel_values_reg[ACC_W*lane_offset(lane[2:0], first_lane)+:ACC_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      lane_last_reg <= 1'b0;
    end else begin
      lane_last_reg <= sel_valid_reg && sel_last_reg;
    end
  end

  function [2:0] lane_offset(input [2:0] lane_number, input [2:0] first);
    begin
      lane_offset = lane_number - first;
    end
  endfunction

  // FRONTIER
  reg [IDX_W-4:0] frontier_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      frontier_reg <= {(IDX_W - 3) {1'b0}};
    end else if (lane_last_reg && rec_frontier_valid) begin
      frontier_reg <= rec_frontier;
    end
  end

  // DESCRIPTORS
  wire              desc_in_ready;
  wire              desc_out_valid;
  wire [DESC_W-1:0] desc_out;
  wire              desc_pop;
  wire [       2:0] desc_count;

  vd_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(4)
  ) u_desc (
      .clk(clk),
      .rst_n(rst_n),
      .clear(abort),
      .in_valid(desc_valid),
      .in_ready(desc_in_ready),
      .in_data({
        desc_gram_words,
        desc_gram_last,
        desc_proj_words,
        desc_proj_last,
        desc_project,
        desc_fetch_err,
        desc_proj_err
      }),
      .out_valid(desc_out_valid),
      .out_ready(desc_pop),
      .out_data(desc_out),
      .count(desc_count)
  );

  assign desc_space = desc_in_ready && !desc_valid;

  wire [      6:0] head_gram_words = desc_out[DESC_W-1-:7];
  wire [      3:0] head_gram_last = desc_out[DESC_W-8-:4];
  wire [     10:0] head_proj_words = desc_out[DESC_W-12-:11];
  wire [      3:0] head_proj_last = desc_out[DESC_W-23-:4];
  wire             head_project = desc_out[2];
  wire             head_fetch_err = desc_out[1];
  wire             head_proj_err = desc_out[0];

  // READER
  reg              phase_proj_reg;
  reg  [     10:0] word_in_section_reg;
  reg  [IDX_W-4:0] read_word_reg;
  reg              read_valid_reg;
  reg  [      3:0] read_count_reg;
  reg              read_proj_reg;
  reg              read_last_reg;
  reg              read_zero_reg;
  reg  [     31:0] read_status_reg;

  wire [      2:0] beat_count;
  wire             credit = ({1'b0, beat_count} + {3'd0, read_valid_reg}) < 4'd4;
  wire             read_issue = desc_out_valid && (read_word_reg != frontier_reg) && credit;
  wire [     10:0] section_words = phase_proj_reg ? head_proj_words : {4'd0, head_gram_words};
  wire             section_end = (word_in_section_reg == section_words - 11'd1);
  wire             sample_end = section_end && (phase_proj_reg || !head_project);

  assign desc_pop = read_issue && sample_end;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      phase_proj_reg      <= 1'b0;
      word_in_section_reg <= 11'd0;
      read_word_reg       <= {(IDX_W - 3) {1'b0}};
      read_valid_reg      <= 1'b0;
    end else begin
      read_valid_reg <= read_issue;
      if (read_issue) begin
        read_word_reg <= read_word_reg + 1'b1;
        if (section_end) begin
          word_in_section_reg <= 11'd0;
          phase_proj_reg      <= !sample_end;
        end else begin
          word_in_section_reg <= word_in_section_reg + 11'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (read_issue) begin
      read_count_reg <= !section_end ? 4'd8 : (phase_proj_reg ? head_proj_last : head_gram_last);
      read_proj_reg <= phase_proj_reg;
      read_last_reg <= sample_end;
      read_zero_reg <= head_fetch_err || (phase_proj_reg && head_proj_err);
      read_status_reg <= ({31'd0, head_fetch_err} << `VD_IS_FETCH) |
          ({31'd0, head_proj_err} << `VD_IS_PROJ_ERR);
    end
  end

  // RING
  // Even and odd words sit in two banks of 8 lanes, so the two words of a rotated group are
  // written in one cycle under a lane mask. Lane 7 always writes the group's first word and
  // lane 0 the next word when the group wraps.
  localparam BANK_WORDS = RING_WORDS / 2;
  localparam BANK_W = RING_W - 1;
  // Each request copy serves one macro row of a bank at TILE_DIM 16, so that a lane flop drives
  // only the 32 mask pins of its lane in one register file.
  localparam RING_COPIES = 8;

  wire [ RING_W-1:0] ring_read_addr = read_word_reg[RING_W-1:0];
  wire [8*ACC_W-1:0] group_data;
  wire [8*ACC_W-1:0] bank_rdata                                 [0:1];
  reg                read_odd_reg;

  genvar lane_bit;
  generate
    for (lane_bit = 0; lane_bit < 8; lane_bit = lane_bit + 1) begin : g_group
      assign group_data[ACC_W*lane_bit+:ACC_W] = lane_data_reg[lane_bit];
    end
  endgenerate

  always @(posedge clk) begin
    if (read_issue) begin
      read_odd_reg <= ring_read_addr[0];
    end
  end

  // RING REQUESTS
  // Each bank's request is worked out a cycle ahead, beside the lane registers, and held in one
  // copy for each group of its macros. A group writes its first word from lane 7 and the next
  // word from lane 0, and lane l writes the next word where l is below the first lane.
  wire write_wraps = (first_lane != 3'd0);
  wire [RING_W-1:0] write_next_word = first_word + {{(RING_W - 1) {1'b0}}, write_wraps};
  wire [7:0] write_lanes_next = (!rst_n || abort || !sel_valid_reg) ? 8'd0 : lane_offsets_ok;
  wire [7:0] write_wrapped = (8'd1 << first_lane) - 8'd1;
  wire [7:0] write_odd_next = write_wrapped ^ {8{first_word[0]}};

  // The banks read whenever a descriptor is queued or arriving, not only at an issued read,
  // because the issue decision comes too late to be registered. Only the bank of the next word
  // reads, and its data is taken only in the cycle after an issue.
  wire [RING_W-1:0] read_word_next = (!rst_n || abort) ? {RING_W{1'b0}} :
      ring_read_addr + {{(RING_W - 1) {1'b0}}, read_issue};
  wire read_busy_next = !rst_n || abort ? 1'b0 : (desc_out_valid || desc_valid);

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire [RING_W-1:0] write_word = (first_word[0] == bank[0]) ? first_word : write_next_word;
      wire [7:0] bank_lanes_next = write_lanes_next & (bank[0] ? write_odd_next : ~write_odd_next);
      wire bank_read_next = read_busy_next && (read_word_next[0] == bank[0]);

      reg [RING_COPIES*8-1:0] wr_lanes_reg;
      reg [RING_COPIES*BANK_W-1:0] wr_addr_reg;
      reg [RING_COPIES-1:0] rd_en_reg;
      reg [RING_COPIES*BANK_W-1:0] rd_addr_reg;

      (* keep *)
      always @(posedge clk) begin
        if (!rst_n || abort) begin
          wr_lanes_reg <= {(RING_COPIES * 8) {1'b0}};
          rd_en_reg    <= {RING_COPIES{1'b0}};
        end else begin
          wr_lanes_reg <= {RING_COPIES{bank_lanes_next}};
          rd_en_reg    <= {RING_COPIES{bank_read_next}};
        end
      end

      (* keep *)
      always @(posedge clk) begin
        wr_addr_reg <= {RING_COPIES{write_word[RING_W-1:1]}};
        rd_addr_reg <= {RING_COPIES{read_word_next[RING_W-1:1]}};
      end

      vd_ram_1r1w_mask #(
          .WIDTH (8 * ACC_W),
          .DEPTH (BANK_WORDS),
          .LANES (8),
          .COPIES(RING_COPIES)
      ) u_ring (
          .clk     (clk),
          .wr_lanes(wr_lanes_reg),
          .wr_addr (wr_addr_reg),
          .wr_data (group_data),
          .rd_en   (rd_en_reg),
          .rd_addr (rd_addr_reg),
          .rd_data (bank_rdata[bank])
      );

      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_word = write_word[0];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  wire [8*ACC_W-1:0] ring_word = bank_rdata[read_odd_reg];
  wire [ACC_W-1:0] ring_rdata[0:7];

  generate
    for (lane_bit = 0; lane_bit < 8; lane_bit = lane_bit + 1) begin : g_read_lane
      assign ring_rdata[lane_bit] = ring_word[ACC_W*lane_bit+:ACC_W];
    end
  endgenerate

  // OUTPUT BEATS
  reg [255:0] beat_data;
  integer value;
  always @(*) begin
    for (value = 0; value < 8; value = value + 1) begin
      beat_data[32*value+:32] = (read_zero_reg || (value >= read_count_reg)) ? 32'd0 : ring_rdata[value];
    end
  end

  wire [BEAT_W-1:0] beat_out;
  wire              beat_in_ready;

  vd_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(4)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abort),
      .in_valid (read_valid_reg),
      .in_ready (beat_in_ready),
      .in_data  ({beat_data, read_count_reg, read_proj_reg, read_last_reg, read_status_reg}),
      .out_valid(tr_valid),
      .out_ready(tr_ready),
      .out_data (beat_out),
      .count    (beat_count)
  );

  assign tr_data        = beat_out[BEAT_W-1-:256];
  assign tr_count       = beat_out[37:34];
  assign tr_proj        = beat_out[33];
  assign tr_sample_last = beat_out[32];
  assign tr_status      = beat_out[31:0];

  assign read_word      = read_word_reg;

  // Reads are issued against credits, so the beat queue's ready flag and the descriptor count
  // are only watched by the checker, as is the ring word of an issued read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = ^{beat_in_ready, desc_count, sel_index_reg[IDX_W-1:RING_W+3],
                       drain_row_wide[STEP_W-1:ROW_W], ring_read_addr[RING_W-1:1]};
  /* verilator lint_on UNUSEDSIGNAL */
  assign draining  = wait_active_reg || drain_active_reg || sel_valid_reg || (lane_en_reg != 8'd0) ||
      lane_last_reg;
  assign idle = !draining && !desc_out_valid && !read_valid_reg && !tr_valid;

endmodule
