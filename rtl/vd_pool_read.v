// Readout of retired bags from the pool's accumulator, realigned past a row-wise header.
`include "vd_defines.vh"

module vd_pool_read #(
    parameter SLOT_AW = 6  // slot bits of an accumulator address
) (
    input  wire                   clk,
    input  wire                   rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // port name shared by every unit of the top level
    input  wire                   abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                   idle,
    input  wire                   rt_valid,
    output wire                   rt_ready,
    input  wire [ `VD_SLOT_W-1:0] rt_slot,
    input  wire                   rt_bank,
    input  wire [  `VD_TBL_W-1:0] rt_table,
    input  wire [ `VD_MODE_W-1:0] rt_mode,
    input  wire [`VD_BEATS_W-1:0] rt_beats,
    input  wire [  `VD_FMT_W-1:0] rt_fmt,
    input  wire [`VD_ELEMS_W-1:0] rt_elems,
    input  wire [`VD_CAUSE_W-1:0] rt_cause,
    input  wire [  `VD_LEN_W-1:0] rt_count,
    input  wire                   rt_zero_seen,
    input  wire [ `VD_ADDR_W-1:0] rt_emb_addr,
    input  wire [ `VD_ADDR_W-1:0] rt_stat_addr,
    input  wire                   rt_job_last,
    output wire                   rt_free_valid,
    output wire [ `VD_SLOT_W-1:0] rt_free_slot,
    output wire                   read_issue,     // readout takes the read port next cycle
    output wire                   read_last,      // the bag's last read of the port
    output wire [    SLOT_AW-1:0] read_slot,
    output wire [ `VD_BEAT_W-1:0] read_word,
    input  wire                   read_written,   // first-write bit of the word read
    input  wire [  `VD_ACC_W-1:0] acc_rd_data,
    output wire                   ro_valid,
    input  wire                   ro_ready,
    output wire [  `VD_ACC_W-1:0] ro_data,
    output wire [ `VD_BEAT_W-1:0] ro_beat,
    output wire                   ro_last,
    output wire                   ro_bank,
    output wire [  `VD_TBL_W-1:0] ro_table,
    output wire [ `VD_MODE_W-1:0] ro_mode,
    output wire [`VD_BEATS_W-1:0] ro_beats,
    output wire [`VD_CAUSE_W-1:0] ro_cause,
    output wire [  `VD_LEN_W-1:0] ro_count,
    output wire [            9:0] ro_recip_addr,
    output wire [ `VD_ADDR_W-1:0] ro_emb_addr,
    output wire [ `VD_ADDR_W-1:0] ro_stat_addr,
    output wire                   ro_job_last
);

  // SIZES
  localparam LANES = `VD_LANES;
  localparam LANE_W = 32;
  localparam RECIP_W = 10;
  localparam LIMIT_W = 7;  // live lanes of an output word, 0 to 64
  localparam CARRY_LO = 4 * LANE_W;  // the lowest lanes are never carried

  // READOUT CONTEXT
  localparam TAG_JOB_LAST = 0;
  localparam TAG_STAT = TAG_JOB_LAST + 1;
  localparam TAG_EMB = TAG_STAT + `VD_ADDR_W;
  localparam TAG_RECIP = TAG_EMB + `VD_ADDR_W;
  localparam TAG_COUNT = TAG_RECIP + RECIP_W;
  localparam TAG_CAUSE = TAG_COUNT + `VD_LEN_W;
  localparam TAG_BEATS = TAG_CAUSE + `VD_CAUSE_W;
  localparam TAG_MODE = TAG_BEATS + `VD_BEATS_W;
  localparam TAG_TABLE = TAG_MODE + `VD_MODE_W;
  localparam TAG_BANK = TAG_TABLE + `VD_TBL_W;
  localparam TAG_ZERO = TAG_BANK + 1;  // max bag that saw a zero row
  localparam TAG_WRITTEN = TAG_ZERO + 1;
  localparam TAG_LAST = TAG_WRITTEN + 1;
  localparam TAG_BEAT = TAG_LAST + 1;
  localparam TAG_EMIT = TAG_BEAT + `VD_BEAT_W;  // step yields an output word
  localparam TAG_SHIFT4 = TAG_EMIT + 1;
  localparam TAG_SHIFT8 = TAG_SHIFT4 + 1;
  localparam TAG_LIMIT = TAG_SHIFT8 + 1;
  localparam TAG_W = TAG_LIMIT + LIMIT_W;

  reg                    read_active_reg;
  reg  [ `VD_SLOT_W-1:0] read_slot_reg;
  reg  [ `VD_BEAT_W-1:0] read_beat_reg;  // next accumulator word
  reg  [ `VD_BEAT_W-1:0] read_out_reg;  // next output word
  reg  [`VD_BEATS_W-1:0] read_beats_reg;
  reg                    read_shift4_reg;
  reg                    read_shift8_reg;
  reg                    read_flush_reg;  // last output word still to form from the carry
  reg  [`VD_ELEMS_W-1:0] read_left_reg;  // elements of the bag not yet in an output word
  reg                    read_zero_reg;
  reg                    read_bank_reg;
  reg  [  `VD_TBL_W-1:0] read_table_reg;
  reg  [ `VD_MODE_W-1:0] read_mode_reg;
  reg  [`VD_CAUSE_W-1:0] read_cause_reg;
  reg  [  `VD_LEN_W-1:0] read_count_reg;
  reg  [    RECIP_W-1:0] read_recip_reg;  // reciprocal table address, count less one
  reg  [ `VD_ADDR_W-1:0] read_emb_addr_reg;
  reg  [ `VD_ADDR_W-1:0] read_stat_addr_reg;
  reg                    read_job_last_reg;
  reg                    free_valid_reg;
  reg  [ `VD_SLOT_W-1:0] free_slot_reg;
  wire [      TAG_W-1:0] read_tag;
  wire                   read_step;  // a read, or the flush of a shifted bag
  wire                   read_shifted = read_shift4_reg || read_shift8_reg;
  wire                   read_emit;
  wire                   read_done;
  wire [    LIMIT_W-1:0] read_limit;
  wire                   rt_fire;
  wire                   rt_rowwise = rt_fmt[`VD_FMT_ROWWISE];

  assign rt_ready = !read_active_reg;
  assign rt_fire = rt_valid && rt_ready && !abort;
  assign read_last = read_issue && ({1'b0, read_beat_reg} == read_beats_reg - 1'b1);
  assign read_done = read_shifted ? (read_step && read_flush_reg) : read_last;
  assign read_emit = !read_shifted || read_flush_reg || (read_beat_reg != {`VD_BEAT_W{1'b0}});
  assign read_limit = (read_left_reg >= LANES) ? LANES : {1'b0, read_left_reg[LIMIT_W-2:0]};
  assign read_slot = read_slot_reg[SLOT_AW-1:0];
  assign read_word = read_beat_reg;

  assign read_tag = {
    read_limit,
    read_shift8_reg,
    read_shift4_reg,
    read_emit,
    read_out_reg,
    {1'b0, read_out_reg} == read_beats_reg - 1'b1,
    read_written && !read_flush_reg,
    read_zero_reg,
    read_bank_reg,
    read_table_reg,
    read_mode_reg,
    read_beats_reg,
    read_cause_reg,
    read_count_reg,
    read_recip_reg,
    read_emb_addr_reg,
    read_stat_addr_reg,
    read_job_last_reg
  };

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      read_active_reg <= 1'b0;
      read_flush_reg  <= 1'b0;
      free_valid_reg  <= 1'b0;
    end else begin
      if (rt_fire) begin
        read_active_reg <= 1'b1;
      end else if (read_done) begin
        read_active_reg <= 1'b0;
      end
      if (read_last && read_shifted) begin
        read_flush_reg <= 1'b1;
      end else if (read_done) begin
        read_flush_reg <= 1'b0;
      end
      free_valid_reg <= read_last;
    end
  end

  always @(posedge clk) begin
    if (rt_fire) begin
      read_slot_reg      <= rt_slot;
      read_beat_reg      <= {`VD_BEAT_W{1'b0}};
      read_out_reg       <= {`VD_BEAT_W{1'b0}};
      read_beats_reg     <= rt_beats;
      read_shift4_reg    <= rt_rowwise && !rt_fmt[`VD_FMT_NIBBLE];
      read_shift8_reg    <= rt_rowwise && rt_fmt[`VD_FMT_NIBBLE];
      read_left_reg      <= rt_elems;
      read_zero_reg      <= rt_zero_seen && (rt_mode == `VD_MODE_MAX);
      read_bank_reg      <= rt_bank;
      read_table_reg     <= rt_table;
      read_mode_reg      <= rt_mode;
      read_cause_reg     <= rt_cause;
      read_count_reg     <= rt_count;
      read_recip_reg     <= rt_count[RECIP_W-1:0] - 1'b1;
      read_emb_addr_reg  <= rt_emb_addr;
      read_stat_addr_reg <= rt_stat_addr;
      read_job_last_reg  <= rt_job_last;
    end else begin
      if (read_issue) begin
        read_beat_reg <= read_beat_reg + 1'b1;
      end
      if (read_step && read_emit) begin
        read_out_reg  <= read_out_reg + 1'b1;
        read_left_reg <= (read_left_reg >= LANES) ? read_left_reg - LANES : {`VD_ELEMS_W{1'b0}};
      end
    end
    if (read_last) begin
      free_slot_reg <= read_slot_reg;
    end
  end

  assign rt_free_valid = free_valid_reg;
  assign rt_free_slot  = free_slot_reg;

  // READOUT ISSUE
  // A step is chosen a cycle before its read reaches the port, so it goes only when the output
  // word and the spare word behind it can hold every step in flight whatever ro_ready does
  // next. Reads never go in two cycles running, which leaves every other cycle to the RMW
  // reads. The flush of a shifted bag reads nothing and may follow its last read at once.
  reg              read_req_reg;  // readout read on the port this cycle
  reg              step_valid_reg;  // step of either kind one cycle after its choice
  reg  [TAG_W-1:0] read_req_tag_reg;
  reg              fetch_valid_reg;  // step at the RAM output
  reg  [TAG_W-1:0] fetch_tag_reg;
  reg              out_valid_reg;
  reg              skid_valid_reg;
  wire [      2:0] read_pending;
  wire             fetch_emit;
  wire             out_pop;
  wire             out_take;
  wire             skid_load;

  assign read_pending = {2'b0, out_valid_reg} + {2'b0, skid_valid_reg} + {2'b0, fetch_valid_reg} +
      {2'b0, step_valid_reg};
  assign fetch_emit = fetch_valid_reg && fetch_tag_reg[TAG_EMIT];
  assign out_pop = out_valid_reg && ro_ready;
  assign out_take = !out_valid_reg || ro_ready;
  assign skid_load = fetch_emit && (skid_valid_reg || !out_take);
  assign read_step = read_active_reg && (read_flush_reg || !read_req_reg) &&
                     ((read_pending < 3'd2) || (out_pop && (read_pending == 3'd2)));
  assign read_issue = read_step && !read_flush_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      read_req_reg    <= 1'b0;
      step_valid_reg  <= 1'b0;
      fetch_valid_reg <= 1'b0;
    end else begin
      read_req_reg    <= read_issue;
      step_valid_reg  <= read_step;
      fetch_valid_reg <= step_valid_reg;
    end
  end

  always @(posedge clk) begin
    read_req_tag_reg <= read_tag;
    fetch_tag_reg    <= read_req_tag_reg;
  end

  // READOUT WORD
  reg     [       `VD_ACC_W-1:0] fetch_word;
  reg     [       `VD_ACC_W-1:0] aligned_word;
  reg     [       `VD_ACC_W-1:0] kept_word;
  reg     [`VD_ACC_W-1:CARRY_LO] carry_reg;  // previous word of the bag, for a shifted bag
  reg     [       `VD_ACC_W-1:0] out_data_reg;
  reg     [           TAG_W-1:0] out_tag_reg;
  reg     [       `VD_ACC_W-1:0] skid_data_reg;
  reg     [           TAG_W-1:0] skid_tag_reg;
  wire                           fetch_written = fetch_tag_reg[TAG_WRITTEN];
  wire                           fetch_zero = fetch_tag_reg[TAG_ZERO];
  wire                           fetch_shift4 = fetch_tag_reg[TAG_SHIFT4];
  wire                           fetch_shift8 = fetch_tag_reg[TAG_SHIFT8];
  wire    [         LIMIT_W-1:0] fetch_limit = fetch_tag_reg[TAG_LIMIT+:LIMIT_W];
  integer                        lane;

  // An unwritten word and the flush step read as zero, and a max bag that saw a zero row
  // takes part as zeros, so its negative lanes read as zero.
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (!fetch_written || (fetch_zero && acc_rd_data[lane*LANE_W+LANE_W-1])) begin
        fetch_word[lane*LANE_W+:LANE_W] = {LANE_W{1'b0}};
      end else begin
        fetch_word[lane*LANE_W+:LANE_W] = acc_rd_data[lane*LANE_W+:LANE_W];
      end
    end
  end

  // A shifted bag's output word k is lanes h to 63 of word k and lanes 0 to h-1 of word k+1,
  // so it is formed as word k+1 arrives. Lanes past the bag's element count read as zero.
  always @(*) begin
    aligned_word = fetch_word;
    if (fetch_shift8) begin
      aligned_word[(LANES-8)*LANE_W-1:0] = carry_reg[`VD_ACC_W-1:8*LANE_W];
      aligned_word[`VD_ACC_W-1:(LANES-8)*LANE_W] = fetch_word[8*LANE_W-1:0];
    end else if (fetch_shift4) begin
      aligned_word[(LANES-4)*LANE_W-1:0] = carry_reg[`VD_ACC_W-1:4*LANE_W];
      aligned_word[`VD_ACC_W-1:(LANES-4)*LANE_W] = fetch_word[4*LANE_W-1:0];
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane < fetch_limit) begin
        kept_word[lane*LANE_W+:LANE_W] = aligned_word[lane*LANE_W+:LANE_W];
      end else begin
        kept_word[lane*LANE_W+:LANE_W] = {LANE_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (fetch_valid_reg) begin
      carry_reg <= fetch_word[`VD_ACC_W-1:CARRY_LO];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      out_valid_reg  <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      if (out_take) begin
        out_valid_reg <= skid_valid_reg || fetch_emit;
      end
      if (out_take) begin
        skid_valid_reg <= skid_valid_reg && fetch_emit;
      end else if (fetch_emit) begin
        skid_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (out_take) begin
      out_data_reg <= skid_valid_reg ? skid_data_reg : kept_word;
      out_tag_reg  <= skid_valid_reg ? skid_tag_reg : fetch_tag_reg;
    end
    if (skid_load) begin
      skid_data_reg <= kept_word;
      skid_tag_reg  <= fetch_tag_reg;
    end
  end

  // OUTPUTS
  assign ro_valid = out_valid_reg;
  assign ro_data = out_data_reg;
  assign ro_beat = out_tag_reg[TAG_BEAT+:`VD_BEAT_W];
  assign ro_last = out_tag_reg[TAG_LAST];
  assign ro_bank = out_tag_reg[TAG_BANK];
  assign ro_table = out_tag_reg[TAG_TABLE+:`VD_TBL_W];
  assign ro_mode = out_tag_reg[TAG_MODE+:`VD_MODE_W];
  assign ro_beats = out_tag_reg[TAG_BEATS+:`VD_BEATS_W];
  assign ro_cause = out_tag_reg[TAG_CAUSE+:`VD_CAUSE_W];
  assign ro_count = out_tag_reg[TAG_COUNT+:`VD_LEN_W];
  assign ro_recip_addr = out_tag_reg[TAG_RECIP+:RECIP_W];
  assign ro_emb_addr = out_tag_reg[TAG_EMB+:`VD_ADDR_W];
  assign ro_stat_addr = out_tag_reg[TAG_STAT+:`VD_ADDR_W];
  assign ro_job_last = out_tag_reg[TAG_JOB_LAST];

  assign idle = !read_active_reg && !step_valid_reg && !fetch_valid_reg && !out_valid_reg &&
                !skid_valid_reg && !free_valid_reg;

endmodule
