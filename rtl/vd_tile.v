// Interaction tile computing the Gram matrix and projection of each sample.
module vd_tile #(
    parameter TILE_DIM      = 16,  // array side, 8 or 16
    parameter FEATURE_BANKS = 4    // at least 2
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         array_rst_n,     // copies of rst_n for the array and the feature banks
    input  wire         bank_rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // port name shared by every unit of the top level
    input  wire         abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire         idle,
    input  wire         tj_valid,
    output wire         tj_ready,
    input  wire [  5:0] tj_features,
    input  wire [  3:0] tj_r0,
    input  wire         tj_diag,
    input  wire         tj_project,
    input  wire [  8:0] tj_cols,
    input  wire [ 15:0] tj_samples,
    input  wire         fe_valid,
    output wire         fe_ready,
    input  wire [255:0] fe_data,
    input  wire [  3:0] fe_beats,
    input  wire         fe_first,
    input  wire         fe_last,
    input  wire         dn_valid,
    input  wire [255:0] dn_data,
    input  wire         dn_err,
    input  wire         dn_last,
    output wire         dn_release,
    output wire         wl_valid,
    input  wire         wl_ready,
    input  wire         wt_valid,
    input  wire [ 10:0] wt_addr,
    input  wire [255:0] wt_data,
    input  wire         wt_err,
    input  wire         wt_done,
    input  wire         wt_done_err,
    output wire         tr_valid,
    input  wire         tr_ready,
    output wire [255:0] tr_data,
    output wire [  3:0] tr_count,
    output wire         tr_proj,
    output wire         tr_sample_last,
    output wire [ 31:0] tr_status,
    output wire         evt_tile_stall
);

  localparam ACC_W = 32;
  localparam ROW_W = $clog2(TILE_DIM);
  localparam LIMIT_W = $clog2(TILE_DIM + 1);
  localparam IDX_W = 20;
  localparam BANK_W = $clog2(FEATURE_BANKS);

  // FEATURE BANKS
  wire                     fbuf_idle;
  wire                     job_announce;
  wire                     sample_ready;
  wire [              4:0] sample_features;
  wire [              3:0] sample_r0;
  wire                     sample_diag;
  wire                     sample_project;
  wire [              8:0] sample_cols;
  wire                     sample_job_last;
  wire                     sample_fetch_err;
  wire                     sample_release;
  wire                     rd_ahead_valid;
  wire [              4:0] rd_ahead_row;
  wire [              3:0] rd_ahead_beat;
  wire [            255:0] rd_data;
  // Ownership flags, watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FEATURE_BANKS-1:0] bank_full;
  wire [       BANK_W-1:0] bank_write_sel;
  wire [       BANK_W-1:0] bank_read_sel;
  wire [FEATURE_BANKS-1:0] dense_full;
  /* verilator lint_on UNUSEDSIGNAL */

  vd_tile_fbuf #(
      .FEATURE_BANKS(FEATURE_BANKS)
  ) u_fbuf (
      .clk             (clk),
      .rst_n           (bank_rst_n),
      .abort           (abort),
      .idle            (fbuf_idle),
      .tj_valid        (tj_valid),
      .tj_ready        (tj_ready),
      .tj_features     (tj_features),
      .tj_r0           (tj_r0),
      .tj_diag         (tj_diag),
      .tj_project      (tj_project),
      .tj_cols         (tj_cols),
      .tj_samples      (tj_samples),
      .job_announce    (job_announce),
      .fe_valid        (fe_valid),
      .fe_ready        (fe_ready),
      .fe_data         (fe_data),
      .fe_beats        (fe_beats),
      .fe_first        (fe_first),
      .fe_last         (fe_last),
      .evt_tile_stall  (evt_tile_stall),
      .dn_valid        (dn_valid),
      .dn_data         (dn_data),
      .dn_err          (dn_err),
      .dn_last         (dn_last),
      .dn_release      (dn_release),
      .sample_ready    (sample_ready),
      .sample_features (sample_features),
      .sample_r0       (sample_r0),
      .sample_diag     (sample_diag),
      .sample_project  (sample_project),
      .sample_cols     (sample_cols),
      .sample_job_last (sample_job_last),
      .sample_fetch_err(sample_fetch_err),
      .sample_release  (sample_release),
      .rd_ahead_valid  (rd_ahead_valid),
      .rd_ahead_row    (rd_ahead_row),
      .rd_ahead_beat   (rd_ahead_beat),
      .rd_data         (rd_data),
      .bank_full       (bank_full),
      .bank_write_sel  (bank_write_sel),
      .bank_read_sel   (bank_read_sel),
      .dense_full      (dense_full)
  );

  // WEIGHT SCRATCHPAD
  wire                  wbuf_idle;
  wire                  weights_ready;
  wire                  weights_err;
  wire                  proj_done;
  wire                  w_valid;
  wire [          15:0] w_addr;
  wire [   LIMIT_W-1:0] w_limit;
  wire [8*TILE_DIM-1:0] window;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  weights_reading;  // watched by the checker
  /* verilator lint_on UNUSEDSIGNAL */

  vd_tile_wbuf #(
      .TILE_DIM(TILE_DIM)
  ) u_wbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .idle         (wbuf_idle),
      .job_announce (job_announce),
      .wl_valid     (wl_valid),
      .wl_ready     (wl_ready),
      .wt_valid     (wt_valid),
      .wt_addr      (wt_addr),
      .wt_data      (wt_data),
      .wt_err       (wt_err),
      .wt_done      (wt_done),
      .wt_done_err  (wt_done_err),
      .weights_ready(weights_ready),
      .weights_err  (weights_err),
      .proj_done    (proj_done),
      .rd_valid     (w_valid),
      .rd_addr      (w_addr),
      .rd_limit     (w_limit),
      .window       (window),
      .reading      (weights_reading)
  );

  // SCHEDULER
  wire             ctrl_idle;
  wire             load_valid;
  wire             load_col;
  wire [ROW_W-1:0] load_index;
  wire             array_start;
  wire             array_capture;
  wire             cap_valid;
  wire             cap_proj;
  wire [      1:0] cap_block_row;
  wire [      4:0] cap_block_col;
  wire [      5:0] cap_rows;
  wire [      8:0] cap_cols;
  wire             cap_diag;
  wire [IDX_W-1:0] cap_base;
  wire [     13:0] cap_row_base;
  wire             cap_frontier_valid;
  wire [IDX_W-4:0] cap_frontier;
  wire             desc_valid;
  wire             desc_space;
  wire [      6:0] desc_gram_words;
  wire [      3:0] desc_gram_last;
  wire [     10:0] desc_proj_words;
  wire [      3:0] desc_proj_last;
  wire             desc_project;
  wire             desc_fetch_err;
  wire             desc_proj_err;
  wire [IDX_W-4:0] read_word;
  wire [IDX_W-4:0] alloc_word;

  vd_tile_ctrl #(
      .TILE_DIM(TILE_DIM),
      .IDX_W   (IDX_W)
  ) u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort             (abort),
      .idle              (ctrl_idle),
      .sample_ready      (sample_ready),
      .sample_features   (sample_features),
      .sample_r0         (sample_r0),
      .sample_diag       (sample_diag),
      .sample_project    (sample_project),
      .sample_cols       (sample_cols),
      .sample_job_last   (sample_job_last),
      .sample_fetch_err  (sample_fetch_err),
      .sample_release    (sample_release),
      .weights_ready     (weights_ready),
      .weights_err       (weights_err),
      .proj_done         (proj_done),
      .rd_ahead_valid    (rd_ahead_valid),
      .rd_ahead_row      (rd_ahead_row),
      .rd_ahead_beat     (rd_ahead_beat),
      .load_valid        (load_valid),
      .load_col          (load_col),
      .load_index        (load_index),
      .w_valid           (w_valid),
      .w_addr            (w_addr),
      .w_limit           (w_limit),
      .array_start       (array_start),
      .array_capture     (array_capture),
      .cap_valid         (cap_valid),
      .cap_proj          (cap_proj),
      .cap_block_row     (cap_block_row),
      .cap_block_col     (cap_block_col),
      .cap_rows          (cap_rows),
      .cap_cols          (cap_cols),
      .cap_diag          (cap_diag),
      .cap_base          (cap_base),
      .cap_row_base      (cap_row_base),
      .cap_frontier_valid(cap_frontier_valid),
      .cap_frontier      (cap_frontier),
      .desc_valid        (desc_valid),
      .desc_space        (desc_space),
      .desc_gram_words   (desc_gram_words),
      .desc_gram_last    (desc_gram_last),
      .desc_proj_words   (desc_proj_words),
      .desc_proj_last    (desc_proj_last),
      .desc_project      (desc_project),
      .desc_fetch_err    (desc_fetch_err),
      .desc_proj_err     (desc_proj_err),
      .read_word         (read_word),
      .alloc_word        (alloc_word)
  );

  // OPERAND FEED AND ARRAY
  wire [    8*TILE_DIM-1:0] row_data;
  wire [    8*TILE_DIM-1:0] col_data;
  wire [         ROW_W-1:0] result_row;
  wire [ACC_W*TILE_DIM-1:0] result_data;

  vd_tile_feed #(
      .TILE_DIM(TILE_DIM)
  ) u_feed (
      .clk       (clk),
      .load_valid(load_valid),
      .load_col  (load_col),
      .load_index(load_index),
      .load_data (rd_data),
      .window    (window),
      .row_data  (row_data),
      .col_data  (col_data)
  );

  vd_tile_array #(
      .TILE_DIM(TILE_DIM),
      .ACC_W   (ACC_W)
  ) u_array (
      .clk        (clk),
      .rst_n      (array_rst_n),
      .row_data   (row_data),
      .col_data   (col_data),
      .start      (array_start),
      .capture    (array_capture),
      .result_row (result_row),
      .result_data(result_data)
  );

  // RESULTS
  wire out_idle;
  /* verilator lint_off UNUSEDSIGNAL */
  wire draining;  // watched by the checker
  /* verilator lint_on UNUSEDSIGNAL */

  vd_tile_out #(
      .TILE_DIM(TILE_DIM),
      .ACC_W   (ACC_W),
      .IDX_W   (IDX_W)
  ) u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort             (abort),
      .idle              (out_idle),
      .cap_valid         (cap_valid),
      .cap_proj          (cap_proj),
      .cap_block_row     (cap_block_row),
      .cap_block_col     (cap_block_col),
      .cap_rows          (cap_rows),
      .cap_cols          (cap_cols),
      .cap_diag          (cap_diag),
      .cap_base          (cap_base),
      .cap_row_base      (cap_row_base),
      .cap_frontier_valid(cap_frontier_valid),
      .cap_frontier      (cap_frontier),
      .result_row        (result_row),
      .result_data       (result_data),
      .desc_valid        (desc_valid),
      .desc_space        (desc_space),
      .desc_gram_words   (desc_gram_words),
      .desc_gram_last    (desc_gram_last),
      .desc_proj_words   (desc_proj_words),
      .desc_proj_last    (desc_proj_last),
      .desc_project      (desc_project),
      .desc_fetch_err    (desc_fetch_err),
      .desc_proj_err     (desc_proj_err),
      .read_word         (read_word),
      .tr_valid          (tr_valid),
      .tr_ready          (tr_ready),
      .tr_data           (tr_data),
      .tr_count          (tr_count),
      .tr_proj           (tr_proj),
      .tr_sample_last    (tr_sample_last),
      .tr_status         (tr_status),
      .draining          (draining)
  );

  assign idle = fbuf_idle && wbuf_idle && ctrl_idle && out_idle && (read_word == alloc_word);

endmodule
