// Feature map buffer, checks and broadcast of the command processor.
`include "vd_defines.vh"

module vd_cmd_fmap (
    input wire clk,
    input wire rst_n,

    // job being loaded
    input wire                restart,
    input wire                bank,
    input wire [ `VD_TBL_W:0] tables,
    input wire [`VD_FEAT_W:0] feature_last,
    input wire [        31:0] stride,

    // parsed table descriptors
    input wire                   table_valid,
    input wire [  `VD_TBL_W-1:0] table_index,
    input wire                   table_ok,
    input wire [`VD_BEATS_W-1:0] table_beats,
    input wire [ `VD_MODE_W-1:0] table_mode,
    input wire [  `VD_FMT_W-1:0] table_format,
    input wire [ `VD_FRAC_W-1:0] table_frac,

    // feature map beats
    input wire                     beat_valid,
    input wire [`VD_BUSDATA_W-1:0] beat_data,
    input wire                     beat_err,

    // feature broadcast
    output wire                  fm_wr_valid,
    output wire                  fm_wr_bank,
    output wire [`VD_FEAT_W-1:0] fm_wr_index,
    output wire [  `VD_FM_W-1:0] fm_wr_data,

    output wire                   fmap_bad,
    output wire                   fmap_err,
    output wire [`VD_BEATS_W-1:0] max_beats,  // R0, the largest Rf of the job
    output wire                   busy
);

  localparam COUNT_W = `VD_FEAT_W + 1;  // features of a job, 1 to 64

  // feature map entries as kept in the beat buffer
  localparam FM_TABLE_W = 8;
  localparam FM_OFFSET_W = 32;
  localparam FM_ENTRY_W = FM_TABLE_W + `VD_BEATS_W + `VD_ELEMS_W + FM_OFFSET_W;
  localparam FM_RAW_W = 64;  // entry size in memory
  localparam FM_PER_BEAT = `VD_BUSDATA_W / FM_RAW_W;
  localparam FM_BUF_W = FM_PER_BEAT * FM_ENTRY_W + 1;
  localparam FM_BUF_DEPTH = `VD_MAX_FEATURES / FM_PER_BEAT;
  localparam FM_BUF_COUNT_W = $clog2(FM_BUF_DEPTH + 1);

  // table summary: valid, beats, mode, format, F
  localparam SUM_W = 1 + `VD_BEATS_W + `VD_MODE_W + `VD_FMT_W + `VD_FRAC_W;
  localparam SUM_FRAC_LSB = 0;
  localparam SUM_FORMAT_LSB = SUM_FRAC_LSB + `VD_FRAC_W;
  localparam SUM_MODE_LSB = SUM_FORMAT_LSB + `VD_FMT_W;
  localparam SUM_BEATS_LSB = SUM_MODE_LSB + `VD_MODE_W;

  // row-wise header of the INT8 and INT4 formats, in element positions
  localparam [`VD_ELEMS_W-1:0] HEADER_INT8 = 10'd4;
  localparam [`VD_ELEMS_W-1:0] HEADER_INT4 = 10'd8;

  reg                    fmap_bad_reg;
  reg                    fmap_err_reg;
  reg  [`VD_BEATS_W-1:0] max_beats_reg;

  // TABLE SUMMARY
  wire                   summary_rd_en;
  wire [  `VD_TBL_W-1:0] summary_rd_addr;
  wire [      SUM_W-1:0] summary_rd_data;

  vd_ram_1r1w #(
      .WIDTH(SUM_W),
      .DEPTH(`VD_MAX_TABLES)
  ) u_summary (
      .clk    (clk),
      .wr_en  (table_valid),
      .wr_addr(table_index),
      .wr_data({table_ok, table_beats, table_mode, table_format, table_frac}),
      .rd_en  (summary_rd_en),
      .rd_addr(summary_rd_addr),
      .rd_data(summary_rd_data)
  );

  // FEATURE MAP BUFFER
  // Entries are kept without their reserved bits, which the specification ignores.
  reg [FM_BUF_W-1:0] fmap_push_data;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [FM_RAW_W-1:0] raw_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  integer lane;
  always @(*) begin
    fmap_push_data = {FM_BUF_W{1'b0}};
    for (lane = 0; lane < FM_PER_BEAT; lane = lane + 1) begin
      raw_entry = beat_data[lane*FM_RAW_W+:FM_RAW_W];
      fmap_push_data[lane*FM_ENTRY_W+:FM_ENTRY_W] = {
        raw_entry[`VD_FMM_OFFSET],
        raw_entry[`VD_FMM_ELEMS],
        raw_entry[`VD_FMM_BEATS],
        raw_entry[`VD_FMM_TABLE]
      };
    end
    fmap_push_data[FM_BUF_W-1] = beat_err;
  end

  wire                      fmap_buf_ready;
  wire                      fmap_buf_valid;
  wire                      fmap_buf_pop;
  wire [      FM_BUF_W-1:0] fmap_buf_data;
  wire [FM_BUF_COUNT_W-1:0] fmap_buf_count;

  vd_fifo #(
      .WIDTH(FM_BUF_W),
      .DEPTH(FM_BUF_DEPTH)
  ) u_fmap_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (beat_valid),
      .in_ready (fmap_buf_ready),
      .in_data  (fmap_push_data),
      .out_valid(fmap_buf_valid),
      .out_ready(fmap_buf_pop),
      .out_data (fmap_buf_data),
      .count    (fmap_buf_count)
  );

  // FEATURE SELECT
  reg  [           1:0] fm_lane_reg;
  reg  [   COUNT_W-1:0] fm_index_reg;
  wire [FM_ENTRY_W-1:0] fm_entry = fmap_buf_data[fm_lane_reg*FM_ENTRY_W+:FM_ENTRY_W];
  wire                  fm_last = (fm_index_reg == feature_last);
  wire                  fm_take = fmap_buf_valid;

  assign fmap_buf_pop    = fm_take && ((fm_lane_reg == 2'd3) || fm_last);
  assign summary_rd_en   = fm_take;
  assign summary_rd_addr = fm_entry[`VD_TBL_W-1:0];

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      fm_lane_reg  <= 2'd0;
      fm_index_reg <= {COUNT_W{1'b0}};
    end else if (fm_take) begin
      fm_lane_reg  <= fmap_buf_pop ? 2'd0 : fm_lane_reg + 1'b1;
      fm_index_reg <= fm_index_reg + 1'b1;
    end
  end

  // FEATURE CHECK, STAGE 1
  reg                   f1_valid_reg;
  reg [ `VD_FEAT_W-1:0] f1_index_reg;
  reg [ FM_TABLE_W-1:0] f1_table_reg;
  reg [`VD_BEATS_W-1:0] f1_beats_reg;
  reg [`VD_ELEMS_W-1:0] f1_elems_reg;
  reg [FM_OFFSET_W-1:0] f1_offset_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_reg <= 1'b0;
    end else begin
      f1_valid_reg <= fm_take;
    end
  end

  always @(posedge clk) begin
    if (fm_take) begin
      f1_index_reg  <= fm_index_reg[`VD_FEAT_W-1:0];
      f1_table_reg  <= fm_entry[FM_TABLE_W-1:0];
      f1_beats_reg  <= fm_entry[FM_TABLE_W+:`VD_BEATS_W];
      f1_elems_reg  <= fm_entry[FM_TABLE_W+`VD_BEATS_W+:`VD_ELEMS_W];
      f1_offset_reg <= fm_entry[FM_ENTRY_W-1-:FM_OFFSET_W];
    end
  end

  wire summary_valid = summary_rd_data[SUM_W-1];
  wire [`VD_BEATS_W-1:0] summary_beats = summary_rd_data[SUM_BEATS_LSB+:`VD_BEATS_W];
  wire [`VD_MODE_W-1:0] summary_mode = summary_rd_data[SUM_MODE_LSB+:`VD_MODE_W];
  wire [`VD_FMT_W-1:0] summary_format = summary_rd_data[SUM_FORMAT_LSB+:`VD_FMT_W];
  wire [`VD_FRAC_W-1:0] summary_frac = summary_rd_data[SUM_FRAC_LSB+:`VD_FRAC_W];
  wire f1_table_known = (f1_table_reg < {1'b0, tables});

  // ROW SIZE AND ELEMENT COUNT
  // The capacity and the count check of every format come from the entry's flops, so the
  // summary read only selects among them. A feature of an unknown table resolves as INT8.
  wire [`VD_FMT_W-1:0] f1_format = f1_table_known ? summary_format : `VD_FMT_INT8;
  wire [`VD_BEATS_W:0] summary_row_beats = summary_format[`VD_FMT_NIBBLE] ?
      {summary_beats, 1'b0} : {1'b0, summary_beats};
  wire [`VD_ELEMS_W-1:0] f1_positions = {f1_beats_reg, 6'd0};
  wire [`VD_ELEMS_W-1:0] f1_room_int8 = f1_positions - HEADER_INT8;
  wire [`VD_ELEMS_W-1:0] f1_room_int4 = f1_positions - HEADER_INT4;
  wire f1_over_plain = (f1_elems_reg > f1_positions);
  wire f1_over_int8 = (f1_elems_reg > f1_room_int8);
  wire f1_over_int4 = (f1_elems_reg > f1_room_int4);
  reg [`VD_ELEMS_W-1:0] f1_capacity;
  reg f1_elems_over;

  always @(*) begin
    case (f1_format)
      `VD_FMT_INT8_RW: begin
        f1_capacity   = f1_room_int8;
        f1_elems_over = f1_over_int8;
      end
      `VD_FMT_INT4_RW: begin
        f1_capacity   = f1_room_int4;
        f1_elems_over = f1_over_int4;
      end
      default: begin
        f1_capacity   = f1_positions;
        f1_elems_over = f1_over_plain;
      end
    endcase
  end

  wire [`VD_ELEMS_W-1:0] f1_elems = (f1_elems_reg == {`VD_ELEMS_W{1'b0}}) ?
      f1_capacity : f1_elems_reg;
  wire f1_ok = f1_table_known && summary_valid && (summary_row_beats == {1'b0, f1_beats_reg}) &&
      !f1_elems_over;
  wire [32:0] f1_end = {1'b0, f1_offset_reg} + {23'd0, f1_beats_reg, 6'd0};
  wire                   f1_rule_ok = (f1_beats_reg != 4'd0) && (f1_beats_reg <= 4'd8) &&
      (f1_offset_reg[5:0] == 6'd0);

  // FEATURE CHECK, STAGE 2
  reg f2_valid_reg;
  reg [`VD_FEAT_W-1:0] f2_index_reg;
  reg [`VD_FM_W-1:0] f2_record_reg;
  reg [32:0] f2_end_reg;
  reg f2_rule_ok_reg;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      max_beats_reg <= {`VD_BEATS_W{1'b0}};
    end else if (f1_valid_reg && (f1_beats_reg > max_beats_reg)) begin
      max_beats_reg <= f1_beats_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      f2_valid_reg <= 1'b0;
    end else begin
      f2_valid_reg <= f1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (f1_valid_reg) begin
      f2_index_reg                 <= f1_index_reg;
      f2_record_reg                <= {`VD_FM_W{1'b0}};
      f2_record_reg[`VD_FM_TABLE]  <= f1_table_reg[`VD_TBL_W-1:0];
      f2_record_reg[`VD_FM_OK]     <= f1_ok;
      f2_record_reg[`VD_FM_BEATS]  <= f1_beats_reg;
      f2_record_reg[`VD_FM_MODE]   <= f1_table_known ? summary_mode : {`VD_MODE_W{1'b0}};
      f2_record_reg[`VD_FM_OFFSET] <= f1_offset_reg;
      f2_record_reg[`VD_FM_FORMAT] <= f1_format;
      f2_record_reg[`VD_FM_FRAC]   <= f1_table_known ? summary_frac : {`VD_FRAC_W{1'b0}};
      f2_record_reg[`VD_FM_ELEMS]  <= f1_elems;
      f2_end_reg                   <= f1_end;
      f2_rule_ok_reg               <= f1_rule_ok;
    end
  end

  wire                  f2_bad = !f2_rule_ok_reg || (f2_end_reg > {1'b0, stride});

  // FEATURE BROADCAST
  reg                   fm_valid_reg;
  reg  [`VD_FEAT_W-1:0] fm_index_out_reg;
  reg  [  `VD_FM_W-1:0] fm_data_reg;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      fm_valid_reg <= 1'b0;
      fmap_bad_reg <= 1'b0;
      fmap_err_reg <= 1'b0;
    end else begin
      fm_valid_reg <= f2_valid_reg;
      if (f2_valid_reg && f2_bad) begin
        fmap_bad_reg <= 1'b1;
      end
      if (beat_valid && beat_err) begin
        fmap_err_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (f2_valid_reg) begin
      fm_index_out_reg <= f2_index_reg;
      fm_data_reg      <= f2_record_reg;
    end
  end

  assign fm_wr_valid = fm_valid_reg;
  assign fm_wr_bank  = bank;
  assign fm_wr_index = fm_index_out_reg;
  assign fm_wr_data  = fm_data_reg;

  // The buffer holds a whole feature map, so a push never meets a full buffer.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ready = fmap_buf_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fmap_bad = fmap_bad_reg;
  assign fmap_err = fmap_err_reg;
  assign max_beats = max_beats_reg;
  assign busy = (fmap_buf_count != {FM_BUF_COUNT_W{1'b0}}) || f1_valid_reg || f2_valid_reg ||
      fm_valid_reg;

endmodule
