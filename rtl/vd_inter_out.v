// Formats tile results into interaction output beats and their write bursts.
`include "vd_defines.vh"

module vd_inter_out (
    input  wire clk,
    input  wire rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // port name shared by every unit of the top level
    input  wire abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire idle,

    // oldest interaction job
    input  wire                  job_valid,
    output wire                  job_done,
    input  wire                  job_int32,
    input  wire [          31:0] job_mult,
    input  wire [           4:0] job_shift,
    input  wire [          15:0] job_samples,
    input  wire [           6:0] job_tri_beats,  // result beats of the triangle, ceil(T/8)
    input  wire [          15:0] job_stride,     // Si in bytes
    input  wire [`VD_ADDR_W-1:0] job_addr,
    input  wire                  job_bank,

    // tile results
    input  wire                     tr_valid,
    output wire                     tr_ready,
    input  wire [`VD_BUSDATA_W-1:0] tr_data,
    input  wire [              3:0] tr_count,
    input  wire                     tr_proj,
    input  wire                     tr_sample_last,
    input  wire [             31:0] tr_status,

    // writer
    output wire                     iw_valid,
    input  wire                     iw_ready,
    output wire [`VD_BUSDATA_W-1:0] iw_data,
    output wire [   `VD_ADDR_W-1:0] iw_addr,
    output wire                     iw_last,
    output wire                     iw_bank,
    output wire                     iw_job_last,
    output wire                     evt_sample,
    output wire [             15:0] evt_sample_sat  // sat field of the status word written
);

  localparam LANES = 8;
  localparam LAT = `VD_RQL_LAT;
  localparam DATA_W = `VD_BUSDATA_W;
  localparam OUT_DEPTH = 8;
  localparam OUT_CNT_W = 4;
  localparam OWED_W = 5;
  localparam META_W = `VD_ADDR_W + 4;
  localparam META_STATUS = 0;
  localparam META_JOB_LAST = 1;
  localparam META_LAST = 2;
  localparam META_BANK = 3;
  localparam META_ADDR = 4;
  localparam SIDE_W = DATA_W + 4 + 1 + 1 + 2;  // values, count, proj, sample last, status bits
  localparam PAGE_W = `VD_ADDR_W - 12;
  localparam BURST_MAX = 16;

  // ADDRESS STATES
  localparam [2:0] AD_LOAD = 3'd0;
  localparam [2:0] AD_LOW = 3'd1;
  localparam [2:0] AD_HIGH = 3'd2;
  localparam [2:0] AD_WAIT = 3'd3;
  localparam [2:0] AD_STEP = 3'd4;
  localparam [2:0] AD_READY = 3'd5;
  localparam PAGE_LOW_W = PAGE_W / 2;

  // Only FETCH and PROJ_ERR of the tile's word are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_status = &{1'b0, tr_status};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [2:0] ad_state_reg;
  reg status_hold_reg;
  reg [OWED_W-1:0] owed_reg;  // output beats reserved by results in the pipeline
  reg [3:0] lasts_reg;  // sample ends in the pipeline
  reg first_reg;  // the next result starts a sample
  wire [OUT_CNT_W-1:0] out_count;

  // ACCEPT
  // A sample's first result enters only after the previous sample has left the pipeline
  // and its successor's addresses are computed, so the last stage never has to wait.
  wire [5:0] used = {2'b0, out_count} + {1'b0, owed_reg} + {5'd0, status_hold_reg};
  wire room = (used + 6'd2 <= OUT_DEPTH[5:0]);
  wire start_ok = (lasts_reg == 4'd0) && !status_hold_reg && (ad_state_reg == AD_READY);

  assign tr_ready = !abort && job_valid && room && (!first_reg || start_ok);

  wire a_fire = tr_valid && tr_ready;

  reg a_valid_reg;
  reg [SIDE_W-1:0] a_side_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      a_valid_reg <= 1'b0;
      first_reg   <= 1'b1;
    end else begin
      a_valid_reg <= a_fire;
      if (a_fire) begin
        first_reg <= tr_sample_last;
      end
    end
  end

  always @(posedge clk) begin
    if (a_fire) begin
      a_side_reg <= {
        tr_status[`VD_IS_PROJ_ERR],
        tr_status[`VD_IS_FETCH],
        tr_sample_last,
        tr_proj,
        tr_count,
        tr_data
      };
    end
  end

  // REQUANTIZATION LANES
  wire [LANES*8-1:0] lane_q;
  wire [  LANES-1:0] lane_sat;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      vd_requant_lane u_lane (
          .clk  (clk),
          .acc  (a_side_reg[lane*32+:32]),
          .mult (job_mult),
          .shift(job_shift),
          .q    (lane_q[lane*8+:8]),
          .sat  (lane_sat[lane])
      );
    end
  endgenerate

  // side pipeline beside the lanes
  reg [LAT-1:0] pipe_valid_reg;
  reg [SIDE_W-1:0] pipe_side_reg[0:LAT-1];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      pipe_valid_reg <= {LAT{1'b0}};
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[LAT-2:0], a_valid_reg};
    end
  end

  always @(posedge clk) begin
    pipe_side_reg[0] <= a_side_reg;
    for (stage = 1; stage < LAT; stage = stage + 1) begin
      pipe_side_reg[stage] <= pipe_side_reg[stage-1];
    end
  end

  wire                     b_valid = pipe_valid_reg[LAT-1];
  wire    [    SIDE_W-1:0] b_side = pipe_side_reg[LAT-1];
  wire    [    DATA_W-1:0] b_values = b_side[DATA_W-1:0];
  wire    [           3:0] b_count = b_side[DATA_W+:4];
  wire                     b_proj = b_side[DATA_W+4];
  wire                     b_sample_last = b_side[DATA_W+5];
  wire                     b_fetch = b_side[DATA_W+6];
  wire                     b_proj_err = b_side[DATA_W+7];

  // LAST STAGE
  reg     [           6:0] tri_index_reg;
  reg     [           1:0] slot_reg;
  reg     [    DATA_W-1:0] pack_reg;
  reg     [          15:0] sat_reg;
  reg     [          15:0] sample_reg;
  reg     [           3:0] burst_len_reg;
  reg     [`VD_ADDR_W-1:0] burst_addr_reg;
  reg     [           6:0] offset_reg;  // beat in the 4 KB page of the next data beat
  reg     [    PAGE_W-1:0] page_reg;
  reg     [    PAGE_W-1:0] page_next_reg;
  reg     [  PAGE_LOW_W:0] page_low_inc_reg;  // low half of the page plus one, with its carry
  reg     [`VD_ADDR_W-1:0] base_reg;  // status word of the current sample
  reg     [          31:0] next_low_reg;
  reg                      next_carry_reg;
  reg     [          31:0] next_high_reg;
  reg     [          31:0] status_word_reg;
  reg                      status_job_last_reg;

  reg     [     LANES-1:0] lane_mask;
  reg     [    DATA_W-1:0] wide_values;
  reg     [          63:0] narrow_values;
  reg     [           3:0] sat_count;
  integer                  value;

  always @(*) begin
    wide_values   = {DATA_W{1'b0}};
    narrow_values = 64'd0;
    sat_count     = 4'd0;
    for (value = 0; value < LANES; value = value + 1) begin
      lane_mask[value] = (value < b_count);
      if (lane_mask[value]) begin
        wide_values[value*32+:32] = b_values[value*32+:32];
        narrow_values[value*8+:8] = lane_q[value*8+:8];
        sat_count = sat_count + {3'd0, lane_sat[value]};
      end
    end
  end

  wire              b_narrow = b_valid && !b_proj && !job_int32;
  wire              tri_last = (tri_index_reg == job_tri_beats - 1'b1);
  wire              pack_full = (slot_reg == 2'd3) || tri_last;
  wire [DATA_W-1:0] pack_base = (slot_reg == 2'd0) ? {DATA_W{1'b0}} : pack_reg;
  reg  [DATA_W-1:0] pack_data;

  always @(*) begin
    pack_data = pack_base;
    pack_data[slot_reg*64+:64] = narrow_values;
  end

  wire emit_data = b_valid && (!b_narrow || pack_full);
  wire [DATA_W-1:0] data_beat = b_narrow ? pack_data : wide_values;
  wire [`VD_ADDR_W-1:0] beat_addr = {page_reg, offset_reg, 5'd0};
  wire burst_first = (burst_len_reg == 4'd0);
  wire [`VD_ADDR_W-1:0] burst_start = burst_first ? beat_addr : burst_addr_reg;
  wire burst_end = (burst_len_reg == BURST_MAX[3:0] - 1'b1) || (offset_reg == 7'h7f) ||
      b_sample_last;
  wire [15:0] sat_total = sat_reg + (b_narrow ? {12'd0, sat_count} : 16'd0);
  wire job_end = status_hold_reg && status_job_last_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      tri_index_reg   <= 7'd0;
      slot_reg        <= 2'd0;
      sat_reg         <= 16'd0;
      sample_reg      <= 16'd0;
      burst_len_reg   <= 4'd0;
      status_hold_reg <= 1'b0;
    end else begin
      if (b_valid && !b_proj) begin
        tri_index_reg <= tri_last ? 7'd0 : tri_index_reg + 1'b1;
      end
      if (b_narrow) begin
        slot_reg <= pack_full ? 2'd0 : slot_reg + 1'b1;
      end
      if (b_valid) begin
        sat_reg <= b_sample_last ? 16'd0 : sat_total;
      end
      if (emit_data) begin
        burst_len_reg <= burst_end ? 4'd0 : burst_len_reg + 1'b1;
      end
      status_hold_reg <= b_valid && b_sample_last;
      if (status_hold_reg) begin
        sample_reg <= status_job_last_reg ? 16'd0 : sample_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (b_narrow) begin
      pack_reg <= pack_data;
    end
    if (emit_data) begin
      burst_addr_reg <= burst_start;
    end
    if (b_valid && b_sample_last) begin
      status_word_reg     <= {sat_total, 7'd0, b_proj_err, 3'd0, b_fetch, 4'd0};
      status_job_last_reg <= (sample_reg == job_samples - 1'b1);
    end
  end

  // SAMPLE ADDRESSES
  // The next sample's base is added in two halves while the current sample runs. The page
  // increment is also built in two halves and is ready two cycles after the page changes,
  // so a data beat only steps a 7-bit offset. A page ends at most every 128 beats, and a
  // sample starts from its status beat with one step, after the increment has settled.
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      ad_state_reg <= AD_LOAD;
    end else begin
      case (ad_state_reg)
        AD_LOAD: begin
          if (job_valid) begin
            ad_state_reg <= AD_LOW;
          end
        end
        AD_LOW:  ad_state_reg <= AD_HIGH;
        AD_HIGH: ad_state_reg <= AD_WAIT;
        AD_WAIT: ad_state_reg <= AD_STEP;
        AD_STEP: ad_state_reg <= AD_READY;
        AD_READY: begin
          if (status_hold_reg) begin
            ad_state_reg <= status_job_last_reg ? AD_LOAD : AD_LOW;
          end
        end
        default: ad_state_reg <= AD_LOAD;
      endcase
    end
  end

  wire page_step = (ad_state_reg == AD_STEP) || ((ad_state_reg == AD_READY) && emit_data);

  always @(posedge clk) begin
    page_low_inc_reg <= {1'b0, page_reg[PAGE_LOW_W-1:0]} + 1'b1;
    page_next_reg <= {
      page_reg[PAGE_W-1:PAGE_LOW_W] + {{(PAGE_W - PAGE_LOW_W - 1) {1'b0}},
                                                       page_low_inc_reg[PAGE_LOW_W]},
      page_low_inc_reg[PAGE_LOW_W-1:0]
    };
    if (page_step) begin
      offset_reg <= offset_reg + 1'b1;
      if (offset_reg == 7'h7f) begin
        page_reg <= page_next_reg;
      end
    end
    case (ad_state_reg)
      AD_LOAD: begin
        base_reg <= job_addr;
      end
      AD_LOW: begin
        {next_carry_reg, next_low_reg} <= {1'b0, base_reg[31:0]} + {17'd0, job_stride};
        offset_reg <= base_reg[11:5];
        page_reg <= base_reg[`VD_ADDR_W-1:12];
      end
      AD_HIGH: begin
        next_high_reg <= base_reg[63:32] + {31'd0, next_carry_reg};
      end
      AD_READY: begin
        if (status_hold_reg) begin
          base_reg <= {next_high_reg, next_low_reg};
        end
      end
      default: begin
      end
    endcase
  end

  // RESERVATIONS
  // Every result reserves one output beat, a sample's last result one more for its status.
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      owed_reg  <= {OWED_W{1'b0}};
      lasts_reg <= 4'd0;
    end else begin
      owed_reg <= owed_reg +
          (a_fire ? {{(OWED_W - 2) {1'b0}}, tr_sample_last, !tr_sample_last} : {OWED_W{1'b0}}) -
          (b_valid ? {{(OWED_W - 2) {1'b0}}, b_sample_last, !b_sample_last} : {OWED_W{1'b0}});
      lasts_reg <= lasts_reg + {3'd0, a_fire && tr_sample_last} - {3'd0, b_valid && b_sample_last};
    end
  end

  // OUTPUT QUEUE
  // Data and addresses sit in two FIFOs moving in step, each within the flop limit.
  wire out_push = emit_data || status_hold_reg;
  wire [DATA_W-1:0] out_data = status_hold_reg ? {224'd0, status_word_reg} : data_beat;
  wire [META_W-1:0] out_meta = status_hold_reg ?
      {base_reg, job_bank, 1'b1, status_job_last_reg, 1'b1} :
      {burst_start, job_bank, burst_end, 1'b0, 1'b0};
  wire out_valid;
  wire [META_W-1:0] head_meta;
  wire out_pop = out_valid && iw_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // the reservations keep both FIFOs from overflowing, as the checker confirms
  wire data_in_ready;
  wire meta_in_ready;
  wire meta_valid;
  wire [OUT_CNT_W-1:0] meta_count;
  /* verilator lint_on UNUSEDSIGNAL */

  vd_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(OUT_DEPTH)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abort),
      .in_valid (out_push),
      .in_ready (data_in_ready),
      .in_data  (out_data),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data (iw_data),
      .count    (out_count)
  );

  vd_fifo #(
      .WIDTH(META_W),
      .DEPTH(OUT_DEPTH)
  ) u_meta_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abort),
      .in_valid (out_push),
      .in_ready (meta_in_ready),
      .in_data  (out_meta),
      .out_valid(meta_valid),
      .out_ready(out_pop),
      .out_data (head_meta),
      .count    (meta_count)
  );

  assign iw_valid = out_valid;
  assign iw_addr = head_meta[META_ADDR+:`VD_ADDR_W];
  assign iw_bank = head_meta[META_BANK];
  assign iw_last = head_meta[META_LAST];
  assign iw_job_last = head_meta[META_JOB_LAST];
  assign evt_sample = out_pop && head_meta[META_STATUS];
  assign evt_sample_sat = iw_data[`VD_IS_SAT];
  assign job_done = job_end;

  assign idle = !a_valid_reg && (pipe_valid_reg == {LAT{1'b0}}) && !status_hold_reg && !out_valid;

endmodule
