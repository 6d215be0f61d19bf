// Feature banks and dense buffer of the interaction tile.
module vd_tile_fbuf #(
    parameter FEATURE_BANKS = 4,  // samples held ahead of the scheduler, at least 2
    parameter BANK_W = $clog2(FEATURE_BANKS)
) (
    input  wire                     clk,
    input  wire                     rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // port name shared by every unit of the top level
    input  wire                     abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                     idle,
    // job configuration
    input  wire                     tj_valid,
    output wire                     tj_ready,
    input  wire [              5:0] tj_features,
    input  wire [              3:0] tj_r0,
    input  wire                     tj_diag,
    input  wire                     tj_project,
    input  wire [              8:0] tj_cols,
    input  wire [             15:0] tj_samples,
    output wire                     job_announce,      // a projecting job was taken
    // feature beats
    input  wire                     fe_valid,
    output wire                     fe_ready,
    input  wire [            255:0] fe_data,
    input  wire [              3:0] fe_beats,
    input  wire                     fe_first,
    input  wire                     fe_last,
    output wire                     evt_tile_stall,
    // dense beats
    input  wire                     dn_valid,
    input  wire [            255:0] dn_data,
    input  wire                     dn_err,
    input  wire                     dn_last,
    output wire                     dn_release,
    // sample handed to the scheduler
    output wire                     sample_ready,
    output wire [              4:0] sample_features,
    output wire [              3:0] sample_r0,
    output wire                     sample_diag,
    output wire                     sample_project,
    output wire [              8:0] sample_cols,
    output wire                     sample_job_last,
    output wire                     sample_fetch_err,
    input  wire                     sample_release,
    // operand reads given a cycle ahead, data two cycles later
    input  wire                     rd_ahead_valid,
    input  wire [              4:0] rd_ahead_row,
    input  wire [              3:0] rd_ahead_beat,
    output wire [            255:0] rd_data,
    // ownership, for the checker
    output wire [FEATURE_BANKS-1:0] bank_full,
    output wire [       BANK_W-1:0] bank_write_sel,
    output wire [       BANK_W-1:0] bank_read_sel,
    output wire [FEATURE_BANKS-1:0] dense_full
);

  localparam BANK_DEPTH = 512;  // 32 rows of 16 beats
  localparam DENSE_DEPTH = 16 * FEATURE_BANKS;  // one entry of 16 beats per bank
  localparam META_W = 5 + 4 + 1 + 1 + 9 + 1;
  localparam LAST_INDEX = FEATURE_BANKS - 1;
  localparam [BANK_W-1:0] LAST_BANK = LAST_INDEX[BANK_W-1:0];
  localparam [FEATURE_BANKS-1:0] NO_BANKS = {FEATURE_BANKS{1'b0}};

  // WRITE JOB
  reg         job_active_reg;
  reg  [ 4:0] job_features_reg;
  reg  [ 3:0] job_r0_reg;
  reg         job_diag_reg;
  reg         job_project_reg;
  reg  [ 8:0] job_cols_reg;
  reg  [15:0] job_samples_reg;

  wire        tj_fire = tj_valid && tj_ready;
  assign tj_ready     = !job_active_reg && !abort;
  assign job_announce = tj_fire && tj_project;

  // FEATURE WRITES
  reg [       BANK_W-1:0] write_bank_reg;
  reg [       BANK_W-1:0] read_bank_reg;
  reg [FEATURE_BANKS-1:0] bank_full_reg;
  reg [              4:0] write_feature_reg;
  reg [              3:0] write_beat_reg;
  reg [             15:0] write_sample_reg;

  assign fe_ready       = job_active_reg && !bank_full_reg[write_bank_reg] && !abort;
  assign evt_tile_stall = fe_valid && job_active_reg && bank_full_reg[write_bank_reg] && !abort;

  wire fe_fire = fe_valid && fe_ready;
  wire [3:0] write_beat = fe_first ? 4'd0 : write_beat_reg;
  wire last_feature = (write_feature_reg == job_features_reg - 5'd1);
  wire last_sample = (write_sample_reg == job_samples_reg - 16'd1);
  wire sample_done = fe_fire && fe_last && last_feature;

  reg [3:0] row_beats_reg[0:FEATURE_BANKS-1][0:31];  // Rf of each row, later beats read as zero
  reg [META_W-1:0] meta_reg[0:FEATURE_BANKS-1];

  // ring pointers
  wire [BANK_W-1:0] write_bank_next = (write_bank_reg == LAST_BANK) ? {BANK_W{1'b0}} :
      write_bank_reg + 1'b1;
  wire [BANK_W-1:0] read_bank_next = (read_bank_reg == LAST_BANK) ? {BANK_W{1'b0}} :
      read_bank_reg + 1'b1;
  wire [FEATURE_BANKS-1:0] bank_filled = {{(FEATURE_BANKS - 1) {1'b0}}, sample_done} <<
      write_bank_reg;
  wire [FEATURE_BANKS-1:0] bank_emptied = {{(FEATURE_BANKS - 1) {1'b0}}, sample_release} <<
      read_bank_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      job_active_reg    <= 1'b0;
      write_bank_reg    <= {BANK_W{1'b0}};
      read_bank_reg     <= {BANK_W{1'b0}};
      bank_full_reg     <= NO_BANKS;
      write_feature_reg <= 5'd0;
      write_beat_reg    <= 4'd0;
      write_sample_reg  <= 16'd0;
    end else begin
      if (tj_fire) begin
        job_active_reg   <= 1'b1;
        write_sample_reg <= 16'd0;
      end
      if (fe_fire) begin
        write_beat_reg <= write_beat + 4'd1;
        if (fe_last) begin
          write_feature_reg <= last_feature ? 5'd0 : write_feature_reg + 5'd1;
        end
      end
      if (sample_done) begin
        write_bank_reg   <= write_bank_next;
        write_sample_reg <= write_sample_reg + 16'd1;
        if (last_sample) begin
          job_active_reg <= 1'b0;
        end
      end
      if (sample_release) begin
        read_bank_reg <= read_bank_next;
      end
      bank_full_reg <= (bank_full_reg | bank_filled) & ~bank_emptied;
    end
  end

  always @(posedge clk) begin
    if (tj_fire) begin
      job_features_reg <= tj_features[4:0];
      job_r0_reg       <= tj_r0;
      job_diag_reg     <= tj_diag;
      job_project_reg  <= tj_project;
      job_cols_reg     <= tj_cols;
      job_samples_reg  <= tj_samples;
    end
    if (fe_fire && fe_first) begin
      row_beats_reg[write_bank_reg][write_feature_reg] <= fe_beats;
    end
    if (sample_done) begin
      meta_reg[write_bank_reg] <= {
        job_features_reg, job_r0_reg, job_diag_reg, job_project_reg, job_cols_reg, last_sample
      };
    end
  end

  // DENSE WRITES
  // Entry k holds the dense vector of the sample in bank k. Both rings advance in sample order
  // and empty together at a release, so the entries share the bank read pointer.
  reg [BANK_W-1:0] dense_write_reg;
  reg [FEATURE_BANKS-1:0] dense_full_reg;
  reg [FEATURE_BANKS-1:0] dense_err_reg;
  reg [3:0] dense_beat_reg;
  reg release_reg;

  wire [BANK_W-1:0] dense_write_next = (dense_write_reg == LAST_BANK) ? {BANK_W{1'b0}} :
      dense_write_reg + 1'b1;
  wire [FEATURE_BANKS-1:0] dense_written = {{(FEATURE_BANKS - 1) {1'b0}}, dn_valid && dn_last} <<
      dense_write_reg;
  wire [FEATURE_BANKS-1:0] dense_failed = {{(FEATURE_BANKS - 1) {1'b0}}, dn_valid && dn_err} <<
      dense_write_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      dense_write_reg <= {BANK_W{1'b0}};
      dense_full_reg  <= NO_BANKS;
      dense_err_reg   <= NO_BANKS;
      dense_beat_reg  <= 4'd0;
      release_reg     <= 1'b0;
    end else begin
      release_reg <= sample_release;
      if (dn_valid) begin
        dense_beat_reg <= dn_last ? 4'd0 : dense_beat_reg + 4'd1;
        if (dn_last) begin
          dense_write_reg <= dense_write_next;
        end
      end
      dense_full_reg <= (dense_full_reg | dense_written) & ~bank_emptied;
      dense_err_reg  <= (dense_err_reg | dense_failed) & ~bank_emptied;
    end
  end

  assign dn_release = release_reg;

  // SAMPLE HAND-OVER
  wire [META_W-1:0] read_meta = meta_reg[read_bank_reg];

  assign sample_ready     = bank_full_reg[read_bank_reg] && dense_full_reg[read_bank_reg];
  assign sample_features  = read_meta[META_W-1-:5];
  assign sample_r0        = read_meta[META_W-6-:4];
  assign sample_diag      = read_meta[11];
  assign sample_project   = read_meta[10];
  assign sample_cols      = read_meta[9:1];
  assign sample_job_last  = read_meta[0];
  assign sample_fetch_err = dense_err_reg[read_bank_reg];

  // OPERAND READS
  // The scheduler gives each read a cycle ahead, so that the RAM requests come from registers.
  // The read bank of the next cycle and its row lengths are settled by then, since a bank is
  // read only once it is full.
  wire [BANK_W-1:0] read_bank_ahead = (!rst_n || abort) ? {BANK_W{1'b0}} :
      (sample_release ? read_bank_next : read_bank_reg);
  wire [4:0] ahead_features = meta_reg[read_bank_ahead][META_W-1-:5];
  wire [4:0] ahead_feature = rd_ahead_row - 5'd1;
  wire ahead_valid = rd_ahead_valid && rst_n && !abort;
  wire ahead_dense = ahead_valid && (rd_ahead_row == 5'd0);
  wire ahead_bank = ahead_valid && (rd_ahead_row != 5'd0) && (rd_ahead_row <= ahead_features) &&
      ({1'b0, rd_ahead_beat[3:1]} < row_beats_reg[read_bank_ahead][ahead_feature]);

  reg rd_dense_req_reg;
  reg rd_bank_req_reg;
  reg rd_dense_reg;
  reg rd_bank_reg;
  reg [BANK_W-1:0] rd_bank_sel_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      rd_dense_req_reg <= 1'b0;
      rd_bank_req_reg  <= 1'b0;
    end else begin
      rd_dense_req_reg <= ahead_dense;
      rd_bank_req_reg  <= ahead_bank;
    end
  end

  always @(posedge clk) begin
    rd_dense_reg    <= rd_dense_req_reg;
    rd_bank_reg     <= rd_bank_req_reg;
    rd_bank_sel_reg <= read_bank_reg;
  end

  // BANK REQUESTS
  // Each bank takes its request from registers of its own. A feature beat is written a cycle
  // after it is taken, which never meets a read of its bank, since the bank fills first.
  reg [255:0] write_data_reg;

  always @(posedge clk) begin
    write_data_reg <= fe_data;
  end

  // RAMS
  wire [255:0] bank_rdata  [0:FEATURE_BANKS-1];
  wire [255:0] dense_rdata;

  genvar bank;
  generate
    for (bank = 0; bank < FEATURE_BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] INDEX = bank;
      wire write_here = fe_fire && (write_bank_reg == INDEX);
      wire read_here = ahead_bank && (read_bank_ahead == INDEX);

      reg en_reg;
      reg we_reg;
      reg [8:0] addr_reg;

      (* keep *)
      always @(posedge clk) begin
        if (!rst_n || abort) begin
          en_reg <= 1'b0;
          we_reg <= 1'b0;
        end else begin
          en_reg <= write_here || read_here;
          we_reg <= write_here;
        end
      end

      (* keep *)
      always @(posedge clk) begin
        addr_reg <= write_here ? {write_feature_reg, write_beat} : {ahead_feature, rd_ahead_beat};
      end

      vd_ram_sp #(
          .WIDTH(256),
          .DEPTH(BANK_DEPTH)
      ) u_bank (
          .clk  (clk),
          .en   (en_reg),
          .we   (we_reg),
          .addr (addr_reg),
          .wdata(write_data_reg),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // The dense buffer's write comes from registers already.
  reg                dense_rd_en_reg;
  reg [BANK_W+4-1:0] dense_rd_addr_reg;

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      dense_rd_en_reg <= 1'b0;
    end else begin
      dense_rd_en_reg <= ahead_dense;
    end
  end

  (* keep *)
  always @(posedge clk) begin
    dense_rd_addr_reg <= {read_bank_ahead, rd_ahead_beat};
  end

  vd_ram_1r1w #(
      .WIDTH(256),
      .DEPTH(DENSE_DEPTH)
  ) u_dense (
      .clk    (clk),
      .wr_en  (dn_valid),
      .wr_addr({dense_write_reg, dense_beat_reg}),
      .wr_data(dn_data),
      .rd_en  (dense_rd_en_reg),
      .rd_addr(dense_rd_addr_reg),
      .rd_data(dense_rdata)
  );

  assign rd_data = rd_dense_reg ? dense_rdata : (rd_bank_reg ? bank_rdata[rd_bank_sel_reg] : 256'd0);

  assign idle = !job_active_reg && (bank_full_reg == NO_BANKS) && (dense_full_reg == NO_BANKS) &&
      (dense_beat_reg == 4'd0) && !release_reg;

  // F is at most 31
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = tj_features[5];
  /* verilator lint_on UNUSEDSIGNAL */

  assign bank_full      = bank_full_reg;
  assign bank_write_sel = write_bank_reg;
  assign bank_read_sel  = read_bank_reg;
  assign dense_full     = dense_full_reg;

endmodule
