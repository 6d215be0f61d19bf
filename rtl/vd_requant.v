// Requantizer turning accumulator words into INT8 beats and status words.
`include "vd_defines.vh"

module vd_requant (
    input  wire                     clk,
    input  wire                     rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // port name shared by every unit of the top level
    input  wire                     abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                     idle,
    input  wire                     tbl_wr_valid,
    input  wire                     tbl_wr_bank,
    input  wire [    `VD_TBL_W-1:0] tbl_wr_index,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the multiplier and the shift of the record are kept here
    input  wire [     `VD_TD_W-1:0] tbl_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     ro_valid,
    output wire                     ro_ready,
    input  wire [    `VD_ACC_W-1:0] ro_data,
    input  wire [   `VD_BEAT_W-1:0] ro_beat,
    input  wire                     ro_last,
    input  wire                     ro_bank,
    input  wire [    `VD_TBL_W-1:0] ro_table,
    input  wire [   `VD_MODE_W-1:0] ro_mode,
    input  wire [  `VD_BEATS_W-1:0] ro_beats,
    input  wire [  `VD_CAUSE_W-1:0] ro_cause,
    input  wire [    `VD_LEN_W-1:0] ro_count,
    input  wire [              9:0] ro_recip_addr,
    input  wire [   `VD_ADDR_W-1:0] ro_emb_addr,
    input  wire [   `VD_ADDR_W-1:0] ro_stat_addr,
    input  wire                     ro_job_last,
    output wire                     wq_valid,
    input  wire                     wq_ready,
    output wire [`VD_BUSDATA_W-1:0] wq_data,
    output wire                     wq_first,
    output wire                     wq_last,
    output wire                     wq_bank,
    output wire [  `VD_BEATS_W-1:0] wq_beats,
    output wire [   `VD_ADDR_W-1:0] wq_emb_addr,
    output wire [   `VD_ADDR_W-1:0] wq_stat_addr,
    output wire [             31:0] wq_status,
    output wire                     wq_job_last
);

  // SIZES
  localparam LANES = 32;
  localparam LANE_W = 32;
  localparam HALF_W = LANES * LANE_W;
  localparam BYTE_W = 8;
  localparam SHIFT_W = 5;
  localparam MULT_W = 32;
  localparam LAT = `VD_RQL_LAT;
  localparam TABLE_W = MULT_W + SHIFT_W;
  localparam TABLE_DEPTH = 2 * `VD_MAX_TABLES;
  localparam OUT_DEPTH = 8;  // beats in the pipeline and the output FIFO together
  localparam OUT_CNT_W = 4;
  localparam OUT_W = 1 + 1 + `VD_SAT_W + `VD_BUSDATA_W;
  localparam HDR_DEPTH = 6;
  localparam HDR_W = 1 + `VD_BEATS_W + 2 * `VD_ADDR_W + `VD_CAUSE_W + 1;
  localparam HDR_JOB_LAST = 0;
  localparam HDR_CAUSE = 1;
  localparam HDR_STAT = HDR_CAUSE + `VD_CAUSE_W;
  localparam HDR_EMB = HDR_STAT + `VD_ADDR_W;
  localparam HDR_BEATS = HDR_EMB + `VD_ADDR_W;
  localparam HDR_BANK = HDR_BEATS + `VD_BEATS_W;
  localparam CTRL_FIRST = 0;  // first beat of the bag
  localparam CTRL_LAST = 1;  // last beat of the bag
  localparam CTRL_ZERO = 2;  // bag outputs zeros
  localparam CTRL_W = 3;

  // TABLE COPY
  wire               table_rd_en;
  wire [TABLE_W-1:0] table_rd_data;
  wire [ MULT_W-1:0] table_mult;
  wire [SHIFT_W-1:0] table_shift;

  vd_ram_1r1w #(
      .WIDTH(TABLE_W),
      .DEPTH(TABLE_DEPTH)
  ) u_table (
      .clk    (clk),
      .wr_en  (tbl_wr_valid),
      .wr_addr({tbl_wr_bank, tbl_wr_index}),
      .wr_data({tbl_wr_data[`VD_TD_SHIFT], tbl_wr_data[`VD_TD_MULT]}),
      .rd_en  (table_rd_en),
      .rd_addr({ro_bank, ro_table}),
      .rd_data(table_rd_data)
  );

  assign table_mult  = table_rd_data[MULT_W-1:0];
  assign table_shift = table_rd_data[TABLE_W-1:MULT_W];

  // RECIPROCAL ROM
  // The pool registers the address (the count less one) beside the count, so the ROM's decode
  // starts from a flop of its own.
  wire [31:0] recip_data;

  vd_rom_recip u_recip (
      .clk (clk),
      .en  (table_rd_en),
      .addr(ro_recip_addr),
      .data(recip_data)
  );

  // INPUT WORD
  reg                word_valid_reg;
  reg                word_half_reg;  // 1 once the low half has gone
  reg  [ HALF_W-1:0] word_lower_reg;
  reg  [ HALF_W-1:0] word_upper_reg;
  reg                word_first_reg;
  reg                word_last_reg;
  reg                word_zero_reg;  // flagged or empty bag
  wire               word_accept;
  wire               issue;
  wire               head_first;

  // BAG CONTEXT LOOKUP
  // The multiplier of the bag at the head of the readout is looked up while
  // the previous word is still being issued, so only mean bags can stall.
  reg                launched_reg;
  reg                look_valid_reg;
  reg                look_mean_reg;
  reg                mean_valid_reg;  // operands in the multiply
  reg                mean_done_reg;  // product at the multiply output
  reg  [SHIFT_W-1:0] mean_shift_reg;
  wire [ MULT_W-1:0] mean_mult;
  reg                pend_valid_reg;
  reg  [ MULT_W-1:0] pend_mult_reg;
  reg  [SHIFT_W-1:0] pend_shift_reg;
  reg  [ MULT_W-1:0] cur_mult_reg;
  reg  [SHIFT_W-1:0] cur_shift_reg;
  reg  [ MULT_W-1:0] pend_mult_next;
  wire [ MULT_W-1:0] cur_mult_next;
  wire               lookup_free;
  wire               pend_take;

  assign head_first = (ro_beat == {`VD_BEAT_W{1'b0}});
  assign pend_take = issue && word_first_reg && !word_half_reg;
  assign lookup_free = !look_valid_reg && !mean_valid_reg && !mean_done_reg &&
                       (!pend_valid_reg || pend_take);
  assign table_rd_en = ro_valid && head_first && !launched_reg && lookup_free && !abort;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      launched_reg   <= 1'b0;
      look_valid_reg <= 1'b0;
      mean_valid_reg <= 1'b0;
      mean_done_reg  <= 1'b0;
      pend_valid_reg <= 1'b0;
    end else begin
      if (word_accept) begin
        launched_reg <= 1'b0;
      end else if (table_rd_en) begin
        launched_reg <= 1'b1;
      end
      look_valid_reg <= table_rd_en;
      mean_valid_reg <= look_valid_reg && look_mean_reg;
      mean_done_reg  <= mean_valid_reg;
      if ((look_valid_reg && !look_mean_reg) || mean_done_reg) begin
        pend_valid_reg <= 1'b1;
      end else if (pend_take) begin
        pend_valid_reg <= 1'b0;
      end
    end
  end

  always @(*) begin
    if (look_valid_reg && !look_mean_reg) begin
      pend_mult_next = table_mult;
    end else if (mean_done_reg) begin
      pend_mult_next = mean_mult;
    end else begin
      pend_mult_next = pend_mult_reg;
    end
  end

  assign cur_mult_next = pend_take ? pend_mult_reg : cur_mult_reg;

  // The mean multiplier takes its operands straight from the table copy and
  // the ROM, which hold them in the cycle after the lookup.
  vd_srdhm u_mean_mult (
      .clk   (clk),
      .a     (table_mult),
      .b     (recip_data),
      .result(mean_mult)
  );

  always @(posedge clk) begin
    if (table_rd_en) begin
      look_mean_reg <= (ro_mode == `VD_MODE_MEAN);
    end
    if (look_valid_reg) begin
      mean_shift_reg <= table_shift;
    end
    if (look_valid_reg && !look_mean_reg) begin
      pend_shift_reg <= table_shift;
    end else if (mean_done_reg) begin
      pend_shift_reg <= mean_shift_reg;
    end
    pend_mult_reg <= pend_mult_next;
    cur_mult_reg  <= cur_mult_next;
    if (pend_take) begin
      cur_shift_reg <= pend_shift_reg;
    end
  end

  // HEADER FIFO
  wire             hdr_in_ready;
  wire             hdr_out_valid;
  wire [HDR_W-1:0] hdr_out_data;
  wire             hdr_push;
  wire             hdr_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // fill level read by the bound assertions only
  wire [      2:0] hdr_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign hdr_push = word_accept && head_first;

  vd_fifo #(
      .WIDTH(HDR_W),
      .DEPTH(HDR_DEPTH)
  ) u_hdr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abort),
      .in_valid (hdr_push),
      .in_ready (hdr_in_ready),
      .in_data  ({ro_bank, ro_beats, ro_emb_addr, ro_stat_addr, ro_cause, ro_job_last}),
      .out_valid(hdr_out_valid),
      .out_ready(hdr_pop),
      .out_data (hdr_out_data),
      .count    (hdr_count)
  );

  // WORD ACCEPT AND HALF ISSUE
  reg  [OUT_CNT_W-1:0] out_used_reg;
  wire                 credit_ok;
  wire                 word_free;

  assign credit_ok = (out_used_reg != OUT_DEPTH[OUT_CNT_W-1:0]);
  assign issue = word_valid_reg && credit_ok &&
                 (!word_first_reg || word_half_reg || pend_valid_reg);
  assign word_free = !word_valid_reg || (issue && word_half_reg);
  // Readout fields are unknown while ro_valid is low, so they must not reach ready
  assign ro_ready = word_free && (!ro_valid || !head_first || (launched_reg && hdr_in_ready));
  assign word_accept = ro_valid && ro_ready && !abort;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      word_valid_reg <= 1'b0;
      word_half_reg  <= 1'b0;
    end else begin
      if (word_accept) begin
        word_valid_reg <= 1'b1;
        word_half_reg  <= 1'b0;
      end else if (issue) begin
        word_valid_reg <= !word_half_reg;
        word_half_reg  <= !word_half_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (word_accept) begin
      word_lower_reg <= ro_data[HALF_W-1:0];
      word_upper_reg <= ro_data[2*HALF_W-1:HALF_W];
    end
  end

  always @(posedge clk) begin
    if (word_accept) begin
      word_first_reg <= head_first;
      word_last_reg  <= ro_last;
      word_zero_reg  <= (ro_cause != {`VD_CAUSE_W{1'b0}}) || (ro_count == {`VD_LEN_W{1'b0}});
    end
  end

  // LANE PIPELINE CONTROL
  reg     [    LAT-1:0] lane_valid_reg;
  reg     [ CTRL_W-1:0] lane_ctrl_reg  [0:LAT-1];
  wire                  lanes_valid;
  wire    [ CTRL_W-1:0] lanes_ctrl;
  wire    [ HALF_W-1:0] issue_lanes;
  wire    [ MULT_W-1:0] issue_mult;
  wire    [SHIFT_W-1:0] issue_shift;
  integer               index;

  assign issue_lanes = word_half_reg ? word_upper_reg : word_lower_reg;
  assign issue_mult  = pend_take ? pend_mult_reg : cur_mult_reg;
  assign issue_shift = pend_take ? pend_shift_reg : cur_shift_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      lane_valid_reg <= {LAT{1'b0}};
    end else begin
      lane_valid_reg <= {lane_valid_reg[LAT-2:0], issue};
    end
  end

  always @(posedge clk) begin
    lane_ctrl_reg[0][CTRL_FIRST] <= pend_take;
    lane_ctrl_reg[0][CTRL_LAST]  <= word_last_reg && word_half_reg;
    lane_ctrl_reg[0][CTRL_ZERO]  <= word_zero_reg;
    for (index = 1; index < LAT; index = index + 1) begin
      lane_ctrl_reg[index] <= lane_ctrl_reg[index-1];
    end
  end

  assign lanes_valid = lane_valid_reg[LAT-1];
  assign lanes_ctrl  = lane_ctrl_reg[LAT-1];

  // LANES
  // A flagged or empty bag writes zeros whatever its accumulator words hold.
  wire [LANES*BYTE_W-1:0] lanes_bytes;
  wire [       LANES-1:0] lanes_sat;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [BYTE_W-1:0] q;
      wire              sat;

      vd_requant_lane u_lane (
          .clk  (clk),
          .acc  (issue_lanes[lane*LANE_W+:LANE_W]),
          .mult (issue_mult),
          .shift(issue_shift),
          .q    (q),
          .sat  (sat)
      );

      assign lanes_bytes[lane*BYTE_W+:BYTE_W] = lanes_ctrl[CTRL_ZERO] ? {BYTE_W{1'b0}} : q;
      assign lanes_sat[lane] = sat && !lanes_ctrl[CTRL_ZERO];
    end
  endgenerate

  // SATURATION COUNT
  reg  [`VD_SAT_W-1:0] sat_count_reg;
  reg  [          5:0] sat_lanes;
  wire [`VD_SAT_W-1:0] sat_total;

  always @(*) begin
    sat_lanes = 6'd0;
    for (index = 0; index < LANES; index = index + 1) begin
      sat_lanes = sat_lanes + {5'd0, lanes_sat[index]};
    end
  end

  assign sat_total = (lanes_ctrl[CTRL_FIRST] ? {`VD_SAT_W{1'b0}} : sat_count_reg) +
                     {{(`VD_SAT_W - 6) {1'b0}}, sat_lanes};

  always @(posedge clk) begin
    if (lanes_valid) begin
      sat_count_reg <= sat_total;
    end
  end

  // OUTPUT FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  // the credit count keeps this FIFO from filling, which the assertions check
  wire             out_in_ready;
  wire [      3:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             out_valid;
  wire [OUT_W-1:0] out_data;
  wire             out_pop;

  vd_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(abort),
      .in_valid(lanes_valid),
      .in_ready(out_in_ready),
      .in_data({lanes_ctrl[CTRL_FIRST], lanes_ctrl[CTRL_LAST], sat_total, lanes_bytes}),
      .out_valid(out_valid),
      .out_ready(wq_ready),
      .out_data(out_data),
      .count(out_count)
  );

  assign out_pop = out_valid && wq_ready;
  assign hdr_pop = out_pop && wq_last;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      out_used_reg <= {OUT_CNT_W{1'b0}};
    end else begin
      case ({
        issue, out_pop
      })
        2'b10:   out_used_reg <= out_used_reg + 1'b1;
        2'b01:   out_used_reg <= out_used_reg - 1'b1;
        default: out_used_reg <= out_used_reg;
      endcase
    end
  end

  // OUTPUTS
  assign wq_valid = out_valid;
  assign wq_first = out_data[OUT_W-1];
  assign wq_last = out_data[OUT_W-2];
  assign wq_data = out_data[`VD_BUSDATA_W-1:0];
  assign wq_bank = hdr_out_data[HDR_BANK];
  assign wq_beats = hdr_out_data[HDR_BEATS+:`VD_BEATS_W];
  assign wq_emb_addr = hdr_out_data[HDR_EMB+:`VD_ADDR_W];
  assign wq_stat_addr = hdr_out_data[HDR_STAT+:`VD_ADDR_W];
  assign wq_job_last = hdr_out_data[HDR_JOB_LAST];
  assign wq_status = {
    {(16 - `VD_SAT_W) {1'b0}},
    out_data[`VD_BUSDATA_W+:`VD_SAT_W],
    {(16 - `VD_CAUSE_W) {1'b0}},
    hdr_out_data[HDR_CAUSE+:`VD_CAUSE_W]
  };

  assign idle = !word_valid_reg && !launched_reg && !look_valid_reg && !mean_valid_reg &&
                !mean_done_reg && !pend_valid_reg && (lane_valid_reg == {LAT{1'b0}}) &&
                !out_valid && !hdr_out_valid;

endmodule
