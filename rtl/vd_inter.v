// Interaction path around the tile: job queue, feature tap, reads and result output.
`include "vd_defines.vh"

module vd_inter #(
    parameter FEATURE_BANKS = 4  // of the tile
) (
    input  wire clk,
    input  wire rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // port name shared by every unit of the top level
    input  wire abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire idle,

    // interaction jobs from the command processor
    input  wire                ij_valid,
    output wire                ij_ready,
    input  wire                ij_bank,
    input  wire [`VD_IJ_W-1:0] ij_data,
    output wire                pe_valid,
    output wire                pe_bank,

    // requantized beats on their way to the writer
    input  wire                     wq_valid,
    output wire                     wq_ready,
    input  wire [`VD_BUSDATA_W-1:0] wq_data,
    input  wire                     wq_first,
    input  wire                     wq_last,
    input  wire                     wq_bank,
    input  wire [  `VD_BEATS_W-1:0] wq_beats,
    input  wire                     wq_job_last,
    output wire                     ww_valid,
    input  wire                     ww_ready,

    // tile
    output wire                     tj_valid,
    input  wire                     tj_ready,
    output wire [              5:0] tj_features,
    output wire [              3:0] tj_r0,
    output wire                     tj_diag,
    output wire                     tj_project,
    output wire [              8:0] tj_cols,
    output wire [             15:0] tj_samples,
    output wire                     fe_valid,
    input  wire                     fe_ready,
    output wire [`VD_BUSDATA_W-1:0] fe_data,
    output wire [              3:0] fe_beats,
    output wire                     fe_first,
    output wire                     fe_last,
    output wire                     dn_valid,
    output wire [`VD_BUSDATA_W-1:0] dn_data,
    output wire                     dn_err,
    output wire                     dn_last,
    input  wire                     dn_release,
    input  wire                     wl_valid,
    output wire                     wl_ready,
    output wire                     wt_valid,
    output wire [             10:0] wt_addr,
    output wire [`VD_BUSDATA_W-1:0] wt_data,
    output wire                     wt_err,
    output wire                     wt_done,
    output wire                     wt_done_err,
    input  wire                     tr_valid,
    output wire                     tr_ready,
    input  wire [`VD_BUSDATA_W-1:0] tr_data,
    input  wire [              3:0] tr_count,
    input  wire                     tr_proj,
    input  wire                     tr_sample_last,
    input  wire [             31:0] tr_status,

    // read ports 4 and 5 of the 256-bit arbiter
    output wire [              1:0] rd_req_valid,
    input  wire [              1:0] rd_req_ready,
    output wire [ 2*`VD_ADDR_W-1:0] rd_req_addr,
    output wire [             15:0] rd_req_len,
    input  wire [              1:0] rd_resp_valid,
    input  wire [`VD_BUSDATA_W-1:0] rd_resp_data,
    input  wire                     rd_resp_err,
    input  wire                     rd_resp_last,

    // interaction output to the writer
    output wire                     iw_valid,
    input  wire                     iw_ready,
    output wire [`VD_BUSDATA_W-1:0] iw_data,
    output wire [   `VD_ADDR_W-1:0] iw_addr,
    output wire                     iw_last,
    output wire                     iw_bank,
    output wire                     iw_job_last,

    output wire        evt_sample,
    output wire [15:0] evt_sample_sat
);

  localparam ENTRIES = 2;  // one job per bank
  localparam PTR_W = 2;  // entry index and wrap bit

  // JOB INTAKE
  // The sizes each consumer needs are worked out once, in three short stages.
  reg                 in_valid_reg;
  reg                 in_bank_reg;
  reg  [`VD_IJ_W-1:0] in_rec_reg;
  reg                 s1_valid_reg;
  reg  [         5:0] s1_rows_reg;
  reg  [         8:0] s1_half_pairs_reg;  // rows * (rows - 1) / 2
  reg  [        13:0] s1_proj_values_reg;
  reg  [        10:0] s1_weight_beats_reg;  // R0 * P, at most 1,024 by the descriptor rules
  reg                 s2_valid_reg;
  reg  [         9:0] s2_tri_reg;  // T
  reg  [        10:0] s2_proj_beats_reg;
  reg                 q_push_reg;
  reg  [         6:0] q_tri_beats_reg;
  reg  [        15:0] q_stride_reg;
  reg  [        11:0] q_weight_beats_reg;
  reg  [   PTR_W-1:0] wr_ptr_reg;
  reg  [   PTR_W-1:0] out_ptr_reg;

  wire [   PTR_W-1:0] queued = wr_ptr_reg - out_ptr_reg;
  wire                intake_busy = in_valid_reg || s1_valid_reg || s2_valid_reg || q_push_reg;

  assign ij_ready = !abort && !intake_busy && (queued != ENTRIES[PTR_W-1:0]);

  wire ij_fire = ij_valid && ij_ready;
  wire [5:0] in_features = in_rec_reg[`VD_IJ_FEATURES];
  wire [5:0] in_rows = in_features + 1'b1;
  wire [8:0] in_cols = in_rec_reg[`VD_IJ_COLS];
  wire [3:0] in_r0 = in_rec_reg[`VD_IJ_R0];
  wire in_int32 = in_rec_reg[`VD_IJ_INT32];
  wire in_project = in_rec_reg[`VD_IJ_PROJECT];
  wire in_diag = in_rec_reg[`VD_IJ_DIAG];
  wire [9:0] tri_with_diag = {1'b0, s1_half_pairs_reg} + (in_diag ? {4'd0, s1_rows_reg} : 10'd0);

  // A product of a row count and its predecessor is even, and R0 * P fits 11 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] pairs = {4'd0, in_rows} * {4'd0, in_features};
  wire [12:0] weight_beats = {9'd0, in_r0} * {4'd0, in_cols};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 10:0] proj_beats = in_project ? (s1_proj_values_reg[13:3] +
      {10'd0, (s1_proj_values_reg[2:0] != 3'd0)}) : 11'd0;
  wire [6:0] tri_beats = s2_tri_reg[9:3] + {6'd0, (s2_tri_reg[2:0] != 3'd0)};
  wire [  6:0] tri_out_beats = in_int32 ? tri_beats :
      ({2'd0, s2_tri_reg[9:5]} + {6'd0, (s2_tri_reg[4:0] != 5'd0)});
  wire [10:0] stride_beats = 11'd1 + {4'd0, tri_out_beats} + s2_proj_beats_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      in_valid_reg <= 1'b0;
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      q_push_reg   <= 1'b0;
    end else begin
      in_valid_reg <= ij_fire;
      s1_valid_reg <= in_valid_reg;
      s2_valid_reg <= s1_valid_reg;
      q_push_reg   <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (ij_fire) begin
      in_rec_reg  <= ij_data;
      in_bank_reg <= ij_bank;
    end
    if (in_valid_reg) begin
      s1_rows_reg         <= in_rows;
      s1_half_pairs_reg   <= pairs[9:1];
      s1_proj_values_reg  <= {8'd0, in_rows} * {5'd0, in_cols};
      s1_weight_beats_reg <= weight_beats[10:0];
    end
    if (s1_valid_reg) begin
      s2_tri_reg        <= tri_with_diag;
      s2_proj_beats_reg <= proj_beats;
    end
    if (s2_valid_reg) begin
      q_tri_beats_reg    <= tri_beats;
      q_stride_reg       <= {stride_beats, 5'd0};
      q_weight_beats_reg <= {s1_weight_beats_reg, 1'b0};
    end
  end

  // JOB QUEUE
  // Every consumer walks the queue in job order with its own pointer. The output side
  // frees an entry, and it is the last to finish a job.
  reg [`VD_IJ_W-1:0] rec_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] bank_reg;
  reg [6:0] tri_beats_reg[0:ENTRIES-1];
  reg [15:0] stride_reg[0:ENTRIES-1];
  reg [11:0] weight_beats_reg[0:ENTRIES-1];
  reg [PTR_W-1:0] tj_ptr_reg;
  reg [PTR_W-1:0] dn_ptr_reg;
  reg [PTR_W-1:0] wt_ptr_reg;
  wire job_done;
  wire dj_take;
  wire wj_take;
  wire tj_fire = tj_valid && tj_ready;

  always @(posedge clk) begin
    if (q_push_reg) begin
      rec_reg[wr_ptr_reg[0]]          <= in_rec_reg;
      bank_reg[wr_ptr_reg[0]]         <= in_bank_reg;
      tri_beats_reg[wr_ptr_reg[0]]    <= q_tri_beats_reg;
      stride_reg[wr_ptr_reg[0]]       <= q_stride_reg;
      weight_beats_reg[wr_ptr_reg[0]] <= q_weight_beats_reg;
    end
  end

  wire tj_any = (tj_ptr_reg != wr_ptr_reg);
  wire dn_any = (dn_ptr_reg != wr_ptr_reg);
  wire wt_any = (wt_ptr_reg != wr_ptr_reg);
  wire out_any = (out_ptr_reg != wr_ptr_reg);
  wire wt_project = rec_reg[wt_ptr_reg[0]][`VD_IJ_PROJECT];
  wire wt_skip = wt_any && !wt_project;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      wr_ptr_reg  <= {PTR_W{1'b0}};
      out_ptr_reg <= {PTR_W{1'b0}};
      tj_ptr_reg  <= {PTR_W{1'b0}};
      dn_ptr_reg  <= {PTR_W{1'b0}};
      wt_ptr_reg  <= {PTR_W{1'b0}};
    end else begin
      if (q_push_reg) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (job_done) begin
        out_ptr_reg <= out_ptr_reg + 1'b1;
      end
      if (tj_fire) begin
        tj_ptr_reg <= tj_ptr_reg + 1'b1;
      end
      if (dj_take) begin
        dn_ptr_reg <= dn_ptr_reg + 1'b1;
      end
      if (wj_take || wt_skip) begin
        wt_ptr_reg <= wt_ptr_reg + 1'b1;
      end
    end
  end

  // TILE JOB CONFIG
  assign tj_valid    = tj_any;
  assign tj_features = rec_reg[tj_ptr_reg[0]][`VD_IJ_FEATURES];
  assign tj_r0       = rec_reg[tj_ptr_reg[0]][`VD_IJ_R0];
  assign tj_diag     = rec_reg[tj_ptr_reg[0]][`VD_IJ_DIAG];
  assign tj_project  = rec_reg[tj_ptr_reg[0]][`VD_IJ_PROJECT];
  assign tj_cols     = rec_reg[tj_ptr_reg[0]][`VD_IJ_COLS];
  assign tj_samples  = rec_reg[tj_ptr_reg[0]][`VD_IJ_SAMPLES];

  // FEATURE TAP
  // A beat of an interaction job goes to the writer and the tile in the same cycle.
  // The bank of an idle requantizer output can be unknown, so it is looked at only with a beat.
  reg [1:0] inter_bank_reg;
  wire is_inter = wq_valid && inter_bank_reg[wq_bank];

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      inter_bank_reg <= 2'b00;
    end else begin
      if (ij_fire) begin
        inter_bank_reg[ij_bank] <= 1'b1;
      end
      if (wq_valid && wq_ready && wq_last && wq_job_last) begin
        inter_bank_reg[wq_bank] <= 1'b0;
      end
    end
  end

  assign ww_valid = wq_valid && (!is_inter || fe_ready);
  assign fe_valid = wq_valid && is_inter && ww_ready;
  assign wq_ready = ww_ready && (!is_inter || fe_ready);
  assign fe_data  = wq_data;
  assign fe_beats = wq_beats;
  assign fe_first = wq_first;
  assign fe_last  = wq_last;

  // SAMPLES TAKEN BY THE TILE
  // The tile takes a job's beats only after the previous job's last one, so the features of
  // the last configuration taken frame the samples of the beats.
  reg  [4:0] tap_features_reg;
  reg  [4:0] tap_feature_reg;
  reg        sample_taken_reg;
  wire       tap_beat_last = fe_valid && fe_ready && fe_last;
  wire       tap_feature_last = (tap_feature_reg == tap_features_reg - 5'd1);

  always @(posedge clk) begin
    if (tj_fire) begin
      tap_features_reg <= tj_features[4:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      tap_feature_reg  <= 5'd0;
      sample_taken_reg <= 1'b0;
    end else begin
      sample_taken_reg <= tap_beat_last && tap_feature_last;
      if (tap_beat_last) begin
        tap_feature_reg <= tap_feature_last ? 5'd0 : tap_feature_reg + 5'd1;
      end
    end
  end

  // READS
  wire rd_idle;

  vd_inter_rd #(
      .DENSE_ENTRIES(FEATURE_BANKS)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .idle         (rd_idle),
      .dj_valid     (dn_any),
      .dj_take      (dj_take),
      .dj_addr      (rec_reg[dn_ptr_reg[0]][`VD_IJ_DENSE_ADDR]),
      .dj_r0        (rec_reg[dn_ptr_reg[0]][`VD_IJ_R0]),
      .dj_samples   (rec_reg[dn_ptr_reg[0]][`VD_IJ_SAMPLES]),
      .wj_valid     (wt_any && wt_project),
      .wj_take      (wj_take),
      .wj_addr      (rec_reg[wt_ptr_reg[0]][`VD_IJ_PROJ_ADDR]),
      .wj_beats     (weight_beats_reg[wt_ptr_reg[0]]),
      .wj_bank      (bank_reg[wt_ptr_reg[0]]),
      .dn_valid     (dn_valid),
      .dn_data      (dn_data),
      .dn_err       (dn_err),
      .dn_last      (dn_last),
      .dn_release   (dn_release),
      .sample_taken (sample_taken_reg),
      .wl_valid     (wl_valid),
      .wl_ready     (wl_ready),
      .wt_valid     (wt_valid),
      .wt_addr      (wt_addr),
      .wt_data      (wt_data),
      .wt_err       (wt_err),
      .wt_done      (wt_done),
      .wt_done_err  (wt_done_err),
      .pe_valid     (pe_valid),
      .pe_bank      (pe_bank),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req_addr  (rd_req_addr),
      .rd_req_len   (rd_req_len),
      .rd_resp_valid(rd_resp_valid),
      .rd_resp_data (rd_resp_data),
      .rd_resp_err  (rd_resp_err),
      .rd_resp_last (rd_resp_last)
  );

  // RESULTS
  wire out_idle;

  vd_inter_out u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (abort),
      .idle          (out_idle),
      .job_valid     (out_any),
      .job_done      (job_done),
      .job_int32     (rec_reg[out_ptr_reg[0]][`VD_IJ_INT32]),
      .job_mult      (rec_reg[out_ptr_reg[0]][`VD_IJ_MULT]),
      .job_shift     (rec_reg[out_ptr_reg[0]][`VD_IJ_SHIFT]),
      .job_samples   (rec_reg[out_ptr_reg[0]][`VD_IJ_SAMPLES]),
      .job_tri_beats (tri_beats_reg[out_ptr_reg[0]]),
      .job_stride    (stride_reg[out_ptr_reg[0]]),
      .job_addr      (rec_reg[out_ptr_reg[0]][`VD_IJ_INTER_ADDR]),
      .job_bank      (bank_reg[out_ptr_reg[0]]),
      .tr_valid      (tr_valid),
      .tr_ready      (tr_ready),
      .tr_data       (tr_data),
      .tr_count      (tr_count),
      .tr_proj       (tr_proj),
      .tr_sample_last(tr_sample_last),
      .tr_status     (tr_status),
      .iw_valid      (iw_valid),
      .iw_ready      (iw_ready),
      .iw_data       (iw_data),
      .iw_addr       (iw_addr),
      .iw_last       (iw_last),
      .iw_bank       (iw_bank),
      .iw_job_last   (iw_job_last),
      .evt_sample    (evt_sample),
      .evt_sample_sat(evt_sample_sat)
  );

  assign idle = rd_idle && out_idle && !intake_busy && (queued == {PTR_W{1'b0}}) &&
      (inter_bank_reg == 2'b00);

endmodule
