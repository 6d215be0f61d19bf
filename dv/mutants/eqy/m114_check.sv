// Operand rows of the unchanged pass scheduler stay below 32, for mutant 114.
module m114_check #(
    parameter TILE_DIM = 16
) (
    input wire        clk,
    input wire        rst_n,
    input wire        abort,
    input wire        sample_ready,
    input wire [ 4:0] sample_features,
    input wire [ 3:0] sample_r0,
    input wire        sample_diag,
    input wire        sample_project,
    input wire [ 8:0] sample_cols,
    input wire        sample_job_last,
    input wire        sample_fetch_err,
    input wire        weights_ready,
    input wire        weights_err,
    input wire        desc_space,
    input wire [16:0] read_word
);

  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_RUN = 2'd3;
  localparam [2:0] BLOCKS_MAX = 32 / TILE_DIM;

  // UNCHANGED SCHEDULER
  vd_tile_ctrl #(
      .TILE_DIM(TILE_DIM),
      .IDX_W   (20)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort             (abort),
      .idle              (),
      .sample_ready      (sample_ready),
      .sample_features   (sample_features),
      .sample_r0         (sample_r0),
      .sample_diag       (sample_diag),
      .sample_project    (sample_project),
      .sample_cols       (sample_cols),
      .sample_job_last   (sample_job_last),
      .sample_fetch_err  (sample_fetch_err),
      .sample_release    (),
      .weights_ready     (weights_ready),
      .weights_err       (weights_err),
      .proj_done         (),
      .rd_ahead_valid    (),
      .rd_ahead_row      (),
      .rd_ahead_beat     (),
      .load_valid        (),
      .load_col          (),
      .load_index        (),
      .w_valid           (),
      .w_addr            (),
      .w_limit           (),
      .array_start       (),
      .array_capture     (),
      .cap_valid         (),
      .cap_proj          (),
      .cap_block_row     (),
      .cap_block_col     (),
      .cap_rows          (),
      .cap_cols          (),
      .cap_diag          (),
      .cap_base          (),
      .cap_row_base      (),
      .cap_frontier_valid(),
      .cap_frontier      (),
      .desc_valid        (),
      .desc_space        (desc_space),
      .desc_gram_words   (),
      .desc_gram_last    (),
      .desc_proj_words   (),
      .desc_proj_last    (),
      .desc_project      (),
      .desc_fetch_err    (),
      .desc_proj_err     (),
      .read_word         (read_word),
      .alloc_word        ()
  );

  // RESET
  // The only assumption: the run starts in reset. Every other input is free. The sample's
  // features port is 5 bits wide, so F + 1 <= 32 (the descriptor rule of the interaction job)
  // holds for every value and needs no assumption.
  reg reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always @(*) begin
    if (!reset_seen) begin
      assume (!rst_n);
    end
  end

  // PROPERTIES
  wire busy = (dut.state_reg != S_IDLE);
  wire sized = busy && (dut.state_reg != 2'd1);
  wire run = (dut.state_reg == S_RUN);

  always @(posedge clk) begin
    if (reset_seen) begin
      // sample rows, F + 1
      if (busy) begin
        assert ((dut.rows_reg != 6'd0) && (dut.rows_reg <= 6'd32));
      end
      // row blocks, 1 to 32 / TILE_DIM
      if (sized) begin
        assert ((dut.blocks_reg != 3'd0) && (dut.blocks_reg <= BLOCKS_MAX));
      end
      // next pass position
      if (run) begin
        assert ({1'b0, dut.pos_row_reg} < dut.blocks_reg);
        assert (dut.pos_proj_reg || (dut.pos_col_reg <= {3'd0, dut.pos_row_reg}));
      end
      // active pass position
      if (dut.act_valid_reg) begin
        assert (run);
        assert ({1'b0, dut.act_row_reg} < dut.blocks_reg);
        assert (dut.act_proj_reg || (dut.act_col_reg <= {3'd0, dut.act_row_reg}));
      end
      // operand row, where the mutant compares
      if (dut.act_valid_reg && (dut.slot_row || dut.slot_col)) begin
        assert (dut.row_number < 6'd32);
      end
    end
  end

endmodule
