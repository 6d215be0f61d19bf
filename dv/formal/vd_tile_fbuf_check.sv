// Feature-bank ownership check around one copy of the tile feature buffer.
module vd_tile_fbuf_check #(
    parameter FEATURE_BANKS = 4,
    parameter BANK_W        = $clog2(FEATURE_BANKS)
) (
    input wire         clk,
    input wire         rst_n,
    input wire         abort,
    input wire         tj_valid,
    input wire [  5:0] tj_features,
    input wire [  3:0] tj_r0,
    input wire         tj_diag,
    input wire         tj_project,
    input wire [  8:0] tj_cols,
    input wire [ 15:0] tj_samples,
    input wire         fe_valid,
    input wire [255:0] fe_data,
    input wire [  3:0] fe_beats,
    input wire         fe_first,
    input wire         fe_last,
    input wire         dn_valid,
    input wire [255:0] dn_data,
    input wire         dn_err,
    input wire         dn_last,
    input wire         sample_release,
    input wire         rd_ahead_valid,
    input wire [  4:0] rd_ahead_row,
    input wire [  3:0] rd_ahead_beat
);

  // DESIGN
  wire                     idle;
  wire                     tj_ready;
  wire                     job_announce;
  wire                     fe_ready;
  wire                     evt_tile_stall;
  wire                     dn_release;
  wire                     sample_ready;
  wire [              4:0] sample_features;
  wire [              3:0] sample_r0;
  wire                     sample_diag;
  wire                     sample_project;
  wire [              8:0] sample_cols;
  wire                     sample_job_last;
  wire                     sample_fetch_err;
  wire [            255:0] rd_data;
  wire [FEATURE_BANKS-1:0] bank_full;
  wire [       BANK_W-1:0] bank_write_sel;
  wire [       BANK_W-1:0] bank_read_sel;
  wire [FEATURE_BANKS-1:0] dense_full;

  vd_tile_fbuf #(
      .FEATURE_BANKS(FEATURE_BANKS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .abort           (abort),
      .idle            (idle),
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

  // RESET
  reg reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire checking = reset_seen && rst_n;

  // A read given a cycle ahead takes place in the next cycle
  reg  rd_valid = 1'b0;

  always @(posedge clk) begin
    rd_valid <= rst_n && !abort && rd_ahead_valid;
  end

  // SCHEDULER AND DENSE SOURCE
  // The scheduler reads and releases only a sample it was handed, and dense beats come only
  // into a free entry.
  always @(*) begin
    if (!reset_seen) begin
      assume (!rst_n);
    end
    if (sample_release) begin
      assume (sample_ready);
    end
    if (rd_valid) begin
      assume (sample_ready);
    end
    if (dn_valid) begin
      assume (!dut.dense_full_reg[dut.dense_write_reg]);
    end
  end

  // EXPECTED FULL BANKS
  wire meet = (bank_write_sel == bank_read_sel);
  wire wrapped = (bank_write_sel < bank_read_sel);
  wire all_full = meet && bank_full[bank_read_sel];
  wire [FEATURE_BANKS-1:0] expected_full;

  genvar b;
  generate
    for (b = 0; b < FEATURE_BANKS; b = b + 1) begin : g_expect
      wire at_or_after_read = (b >= bank_read_sel);
      wire before_write = (b < bank_write_sel);
      assign expected_full[b] = all_full ||
          (wrapped ? (at_or_after_read || before_write) : (at_or_after_read && before_write));
    end
  endgenerate

  // OWNERSHIP
  wire fe_fire = fe_valid && fe_ready;

  always @(*) begin
    if (checking) begin
      assert (bank_write_sel <= FEATURE_BANKS - 1);
      assert (bank_read_sel <= FEATURE_BANKS - 1);
      assert (bank_full == expected_full);
      if (fe_fire) begin
        assert (!bank_full[bank_write_sel]);
      end
      if (fe_fire && rd_valid) begin
        assert (bank_write_sel != bank_read_sel);
      end
      if (!abort && !tj_ready) begin
        assert (fe_ready == !(&bank_full));
        assert (evt_tile_stall == (fe_valid && (&bank_full)));
      end
    end
  end

endmodule
