// Pooling unit accumulating fan-out beats into slot words and reading bags out.
`include "vd_defines.vh"

module vd_pool #(
    parameter NUM_SLOTS = 64  // bags in flight, 16 to 64
) (
    input  wire                     clk,
    input  wire                     rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // port name shared by every unit of the top level
    input  wire                     abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                     idle,
    input  wire [    `VD_GEN_W-1:0] cur_gen,
    input  wire                     pb_valid,
    output wire                     pb_ready,
    input  wire [   `VD_SLOT_W-1:0] pb_slot,
    input  wire [    `VD_GEN_W-1:0] pb_gen,
    input  wire [   `VD_BEAT_W-1:0] pb_beat,
    input  wire [`VD_ROWDATA_W-1:0] pb_data,
    input  wire [    `VD_WGT_W-1:0] pb_weight,
    input  wire [   `VD_MODE_W-1:0] pb_mode,
    input  wire [  `VD_CAUSE_W-1:0] pb_cause,
    input  wire                     pb_last,
    output wire                     pc_valid,
    output wire [   `VD_SLOT_W-1:0] pc_slot,
    output wire [    `VD_GEN_W-1:0] pc_gen,
    output wire [  `VD_CAUSE_W-1:0] pc_cause,
    input  wire                     rt_valid,
    output wire                     rt_ready,
    input  wire [   `VD_SLOT_W-1:0] rt_slot,
    input  wire                     rt_bank,
    input  wire [    `VD_TBL_W-1:0] rt_table,
    input  wire [   `VD_MODE_W-1:0] rt_mode,
    input  wire [  `VD_BEATS_W-1:0] rt_beats,
    input  wire [  `VD_CAUSE_W-1:0] rt_cause,
    input  wire [    `VD_LEN_W-1:0] rt_count,
    input  wire                     rt_zero_seen,
    input  wire [   `VD_ADDR_W-1:0] rt_emb_addr,
    input  wire [   `VD_ADDR_W-1:0] rt_stat_addr,
    input  wire                     rt_job_last,
    output wire                     rt_free_valid,
    output wire [   `VD_SLOT_W-1:0] rt_free_slot,
    output wire                     ro_valid,
    input  wire                     ro_ready,
    output wire [    `VD_ACC_W-1:0] ro_data,
    output wire [   `VD_BEAT_W-1:0] ro_beat,
    output wire                     ro_last,
    output wire                     ro_bank,
    output wire [    `VD_TBL_W-1:0] ro_table,
    output wire [   `VD_MODE_W-1:0] ro_mode,
    output wire [  `VD_BEATS_W-1:0] ro_beats,
    output wire [  `VD_CAUSE_W-1:0] ro_cause,
    output wire [    `VD_LEN_W-1:0] ro_count,
    output wire [              9:0] ro_recip_addr,
    output wire [   `VD_ADDR_W-1:0] ro_emb_addr,
    output wire [   `VD_ADDR_W-1:0] ro_stat_addr,
    output wire                     ro_job_last
);

  // SIZES
  localparam LANES = `VD_LANES;
  localparam LANE_W = 32;
  localparam HALF_W = LANE_W / 2;
  localparam ELEM_W = 8;
  localparam CONTRIB_W = 16;  // INT8 element times INT8 weight
  localparam CONTRIB_ALL_W = LANES * CONTRIB_W;
  localparam BEATS_PER_SLOT = 1 << `VD_BEAT_W;
  localparam SLOT_AW = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam ACC_AW = SLOT_AW + `VD_BEAT_W;
  localparam ACC_DEPTH = NUM_SLOTS * BEATS_PER_SLOT;
  localparam RET_DEPTH = `VD_RET_FIFO_DEPTH;
  localparam RET_CNT_W = $clog2(RET_DEPTH + 1);
  localparam ACC_COPIES = 16;  // 256 macros of the layout grid, 16 on each copy
  localparam RECIP_W = 10;

  // RETURN FIFO FIELDS
  localparam RET_DATA = 0;
  localparam RET_LAST = RET_DATA + `VD_ROWDATA_W;
  localparam RET_CAUSE = RET_LAST + 1;
  localparam RET_MODE = RET_CAUSE + `VD_CAUSE_W;
  localparam RET_WEIGHT = RET_MODE + `VD_MODE_W;
  localparam RET_BEAT = RET_WEIGHT + `VD_WGT_W;
  localparam RET_GEN = RET_BEAT + `VD_BEAT_W;
  localparam RET_SLOT = RET_GEN + `VD_GEN_W;
  localparam RET_W = RET_SLOT + `VD_SLOT_W;

  // RETURN FIFO
  wire                 ret_out_valid;
  wire [    RET_W-1:0] ret_out_data;
  wire                 ret_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // fill level read by the bound assertions only
  wire [RET_CNT_W-1:0] ret_count;
  /* verilator lint_on UNUSEDSIGNAL */

  vd_fifo #(
      .WIDTH(RET_W),
      .DEPTH(RET_DEPTH)
  ) u_ret_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abort),
      .in_valid (pb_valid),
      .in_ready (pb_ready),
      .in_data  ({pb_slot, pb_gen, pb_beat, pb_weight, pb_mode, pb_cause, pb_last, pb_data}),
      .out_valid(ret_out_valid),
      .out_ready(ret_pop),
      .out_data (ret_out_data),
      .count    (ret_count)
  );

  // RETURN HEAD
  // The FIFO's head is registered ahead of the weight multiply, so the FIFO's read select and
  // the multiply sit in different cycles.
  reg              head_valid_reg;
  reg  [RET_W-1:0] head_reg;
  wire             head_pop;

  assign ret_pop = ret_out_valid && (!head_valid_reg || head_pop) && !abort;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      head_valid_reg <= 1'b0;
    end else if (!head_valid_reg || head_pop) begin
      head_valid_reg <= ret_out_valid;
    end
  end

  always @(posedge clk) begin
    if (ret_pop) begin
      head_reg <= ret_out_data;
    end
  end

  wire    [   `VD_SLOT_W-1:0] head_slot = head_reg[RET_SLOT+:`VD_SLOT_W];
  wire    [    `VD_GEN_W-1:0] head_gen = head_reg[RET_GEN+:`VD_GEN_W];
  wire    [   `VD_BEAT_W-1:0] head_beat = head_reg[RET_BEAT+:`VD_BEAT_W];
  wire    [    `VD_WGT_W-1:0] head_weight = head_reg[RET_WEIGHT+:`VD_WGT_W];
  wire    [   `VD_MODE_W-1:0] head_mode = head_reg[RET_MODE+:`VD_MODE_W];
  wire    [  `VD_CAUSE_W-1:0] head_cause = head_reg[RET_CAUSE+:`VD_CAUSE_W];
  wire                        head_last = head_reg[RET_LAST];
  wire    [`VD_ROWDATA_W-1:0] head_data = head_reg[RET_DATA+:`VD_ROWDATA_W];
  wire                        head_stale = (head_gen != cur_gen);

  // WEIGHT MULTIPLY
  reg     [CONTRIB_ALL_W-1:0] head_contrib;
  integer                     lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (head_mode == `VD_MODE_WSUM) begin
        head_contrib[lane*CONTRIB_W+:CONTRIB_W] = $signed(head_data[lane*ELEM_W+:ELEM_W]) *
            $signed(head_weight);
      end else begin
        head_contrib[lane*CONTRIB_W+:CONTRIB_W] = {
          {(CONTRIB_W - ELEM_W) {head_data[lane*ELEM_W+ELEM_W-1]}}, head_data[lane*ELEM_W+:ELEM_W]
        };
      end
    end
  end

  // CONTRIBUTION STAGE
  // The stage reads the accumulator in the cycle it holds a beat. Its request is registered
  // as the beat leaves the head, which yields to a readout read chosen for the same cycle.
  wire                     head_flag = (head_cause != {`VD_CAUSE_W{1'b0}});
  wire [       ACC_AW-1:0] head_addr = {head_slot[SLOT_AW-1:0], head_beat};
  reg                      mul_valid_reg;
  reg                      mul_flag_reg;  // carries a cause, touches no word
  reg  [  `VD_CAUSE_W-1:0] mul_cause_reg;
  reg                      mul_last_reg;
  reg  [   `VD_SLOT_W-1:0] mul_slot_reg;
  reg  [    `VD_GEN_W-1:0] mul_gen_reg;
  reg  [       ACC_AW-1:0] mul_addr_reg;
  reg                      mul_max_reg;
  reg  [CONTRIB_ALL_W-1:0] mul_contrib_reg;
  wire                     read_issue;  // readout takes the read port next cycle

  assign head_pop = head_valid_reg && (head_stale || head_flag || !read_issue) && !abort;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      mul_valid_reg <= 1'b0;
    end else begin
      mul_valid_reg <= head_pop && !head_stale;
    end
  end

  always @(posedge clk) begin
    mul_flag_reg    <= head_flag;
    mul_cause_reg   <= head_cause;
    mul_last_reg    <= head_last;
    mul_slot_reg    <= head_slot;
    mul_gen_reg     <= head_gen;
    mul_addr_reg    <= head_addr;
    mul_max_reg     <= (head_mode == `VD_MODE_MAX);
    mul_contrib_reg <= head_contrib;
  end

  // FIRST-WRITE BITS
  reg     [BEATS_PER_SLOT-1:0] written_reg   [0:NUM_SLOTS-1];
  wire                         rmw_read;
  wire                         read_last;
  reg     [    `VD_SLOT_W-1:0] read_slot_reg;
  reg     [    `VD_BEAT_W-1:0] read_beat_reg;
  integer                      slot;

  assign rmw_read = mul_valid_reg && !mul_flag_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
        written_reg[slot] <= {BEATS_PER_SLOT{1'b0}};
      end
    end else begin
      if (read_last) begin
        written_reg[read_slot_reg[SLOT_AW-1:0]] <= {BEATS_PER_SLOT{1'b0}};
      end
      if (rmw_read) begin
        written_reg[mul_addr_reg[ACC_AW-1:`VD_BEAT_W]][mul_addr_reg[`VD_BEAT_W-1:0]] <= 1'b1;
      end
    end
  end

  // ACCUMULATOR REQUESTS
  reg  [       ACC_COPIES-1:0] acc_rd_en_reg;
  reg  [ACC_COPIES*ACC_AW-1:0] acc_rd_addr_reg;
  reg  [       ACC_COPIES-1:0] acc_wr_en_reg;
  reg  [ACC_COPIES*ACC_AW-1:0] acc_wr_addr_reg;
  wire                         acc_rd_en_next;
  wire [           ACC_AW-1:0] acc_rd_addr_next;
  wire                         acc_wr_en_next;
  wire [           ACC_AW-1:0] read_addr;
  wire [        `VD_ACC_W-1:0] acc_rd_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // the write enable as the RAM sees it, read by the bound assertions only
  wire                         acc_wr_en;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [           ACC_AW-1:0] sum_addr_reg;
  reg  [        `VD_ACC_W-1:0] sum_data_reg;  // lanes with their lower-half carries not yet added
  reg  [            LANES-1:0] sum_carry_reg;
  reg  [        `VD_ACC_W-1:0] sum_word;  // the same lanes with the carries added
  reg                          add_valid_reg;
  reg                          add_flag_reg;
  reg  [           ACC_AW-1:0] add_addr_reg;

  assign read_addr        = {read_slot_reg[SLOT_AW-1:0], read_beat_reg};
  assign acc_rd_en_next   = read_issue || (head_pop && !head_stale && !head_flag);
  assign acc_rd_addr_next = read_issue ? read_addr : head_addr;
  assign acc_wr_en_next   = add_valid_reg && !add_flag_reg;
  assign acc_wr_en        = acc_wr_en_reg[0];

  // Each copy drives its own 16 macros of the layout grid, so synthesis must keep the copies
  // apart. Enables are reset, which keeps the RAM free of X accesses in reset.
  (* keep *)
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      acc_rd_en_reg <= {ACC_COPIES{1'b0}};
      acc_wr_en_reg <= {ACC_COPIES{1'b0}};
    end else begin
      acc_rd_en_reg <= {ACC_COPIES{acc_rd_en_next}};
      acc_wr_en_reg <= {ACC_COPIES{acc_wr_en_next}};
    end
  end

  (* keep *)
  always @(posedge clk) begin
    acc_rd_addr_reg <= {ACC_COPIES{acc_rd_addr_next}};
    acc_wr_addr_reg <= {ACC_COPIES{add_addr_reg}};
  end

  vd_ram_1r1w #(
      .WIDTH (`VD_ACC_W),
      .DEPTH (ACC_DEPTH),
      .COPIES(ACC_COPIES)
  ) u_acc (
      .clk    (clk),
      .wr_en  (acc_wr_en_reg),
      .wr_addr(acc_wr_addr_reg),
      .wr_data(sum_word),
      .rd_en  (acc_rd_en_reg),
      .rd_addr(acc_rd_addr_reg),
      .rd_data(acc_rd_data)
  );

  // RMW PIPELINE
  // Read, old value, add or max, write, then one stage that remembers the
  // write, because the RAM returns X for a word written in the cycle it is read.
  reg                      old_valid_reg;
  reg                      old_flag_reg;
  reg  [  `VD_CAUSE_W-1:0] old_cause_reg;
  reg                      old_last_reg;
  reg  [   `VD_SLOT_W-1:0] old_slot_reg;
  reg  [    `VD_GEN_W-1:0] old_gen_reg;
  reg  [       ACC_AW-1:0] old_addr_reg;
  reg                      old_max_reg;
  reg                      old_written_reg;
  reg  [CONTRIB_ALL_W-1:0] old_contrib_reg;

  reg                      old_match_sum_reg;  // sum stage writes this word
  reg                      old_match_done_reg;  // done stage wrote this word

  reg  [  `VD_CAUSE_W-1:0] add_cause_reg;
  reg                      add_last_reg;
  reg  [   `VD_SLOT_W-1:0] add_slot_reg;
  reg  [    `VD_GEN_W-1:0] add_gen_reg;
  reg                      add_max_reg;
  reg  [CONTRIB_ALL_W-1:0] add_contrib_reg;
  reg  [    `VD_ACC_W-1:0] add_old_reg;
  reg  [        LANES-1:0] add_old_carry_reg;
  reg                      add_has_old_reg;

  reg                      sum_valid_reg;
  reg                      sum_flag_reg;
  reg  [  `VD_CAUSE_W-1:0] sum_cause_reg;
  reg                      sum_last_reg;
  reg  [   `VD_SLOT_W-1:0] sum_slot_reg;
  reg  [    `VD_GEN_W-1:0] sum_gen_reg;

  reg                      done_valid_reg;
  reg  [  `VD_CAUSE_W-1:0] done_cause_reg;
  reg                      done_last_reg;
  reg  [   `VD_SLOT_W-1:0] done_slot_reg;
  reg  [    `VD_GEN_W-1:0] done_gen_reg;
  reg  [    `VD_ACC_W-1:0] done_data_reg;

  wire                     mul_match_add;
  wire                     mul_match_sum;
  wire                     old_match_add;
  wire                     old_has_old;
  reg  [    `VD_ACC_W-1:0] add_result;
  reg  [        LANES-1:0] add_carry;

  // FORWARDING MATCHES
  // The sum and done matches are taken one stage ahead from the registered addresses of the
  // stages behind, so their 2,048-bit selects start from flops. A word that the add stage is
  // forming for the same address is taken from its result as the old value is registered,
  // so the add stage starts from add_old_reg alone.
  assign mul_match_add = add_valid_reg && !add_flag_reg && (add_addr_reg == mul_addr_reg);
  assign mul_match_sum = sum_valid_reg && !sum_flag_reg && (sum_addr_reg == mul_addr_reg);
  assign old_match_add = add_valid_reg && !add_flag_reg && (add_addr_reg == old_addr_reg);
  assign old_has_old = old_written_reg || old_match_sum_reg || old_match_done_reg || old_match_add;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      old_match_sum_reg  <= 1'b0;
      old_match_done_reg <= 1'b0;
      add_has_old_reg    <= 1'b0;
    end else begin
      old_match_sum_reg  <= mul_match_add;
      old_match_done_reg <= mul_match_sum;
      add_has_old_reg    <= old_has_old;
    end
  end

  // ADD OR MAX
  // A sum keeps each lane as two halves and the carry out of the lower half, which the next
  // add or the sum stage adds into the upper half, so no carry chain in the add stage runs
  // over more than 16 bits. The max compare is taken in halves for the same reason. Max
  // results, first writes and words from the RAM or the done stage carry nothing.
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin : add_lanes
      reg signed [LANE_W-1:0] old_lane;
      reg signed [LANE_W-1:0] new_lane;
      reg        [  HALF_W:0] low_sum;
      reg        [HALF_W-1:0] high_sum;
      reg                     new_greater;
      old_lane = add_old_reg[lane*LANE_W+:LANE_W];
      new_lane = {
        {(LANE_W - CONTRIB_W) {add_contrib_reg[lane*CONTRIB_W+CONTRIB_W-1]}},
        add_contrib_reg[lane*CONTRIB_W+:CONTRIB_W]
      };
      low_sum = {1'b0, old_lane[HALF_W-1:0]} + {1'b0, new_lane[HALF_W-1:0]};
      high_sum = old_lane[LANE_W-1:HALF_W] + new_lane[LANE_W-1:HALF_W] +
          {{(HALF_W - 1) {1'b0}}, add_old_carry_reg[lane]};
      new_greater = ($signed(new_lane[LANE_W-1:HALF_W]) > $signed(old_lane[LANE_W-1:HALF_W])) ||
          ((new_lane[LANE_W-1:HALF_W] == old_lane[LANE_W-1:HALF_W]) &&
           (new_lane[HALF_W-1:0] > old_lane[HALF_W-1:0]));
      if (!add_has_old_reg) begin
        add_result[lane*LANE_W+:LANE_W] = new_lane;
        add_carry[lane] = 1'b0;
      end else if (add_max_reg) begin
        add_result[lane*LANE_W+:LANE_W] = new_greater ? new_lane : old_lane;
        add_carry[lane] = 1'b0;
      end else begin
        add_result[lane*LANE_W+:LANE_W] = {high_sum, low_sum[HALF_W-1:0]};
        add_carry[lane] = low_sum[HALF_W];
      end
    end
  end

  // SUM WORD
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      sum_word[lane*LANE_W+:LANE_W] = {
        sum_data_reg[lane*LANE_W+HALF_W+:HALF_W] + {{(HALF_W - 1) {1'b0}}, sum_carry_reg[lane]},
        sum_data_reg[lane*LANE_W+:HALF_W]
      };
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      old_valid_reg  <= 1'b0;
      add_valid_reg  <= 1'b0;
      sum_valid_reg  <= 1'b0;
      done_valid_reg <= 1'b0;
    end else begin
      old_valid_reg  <= mul_valid_reg;
      add_valid_reg  <= old_valid_reg;
      sum_valid_reg  <= add_valid_reg;
      done_valid_reg <= sum_valid_reg;
    end
  end

  always @(posedge clk) begin
    // read
    old_flag_reg <= mul_flag_reg;
    old_cause_reg <= mul_cause_reg;
    old_last_reg <= mul_last_reg;
    old_slot_reg <= mul_slot_reg;
    old_gen_reg <= mul_gen_reg;
    old_addr_reg <= mul_addr_reg;
    old_max_reg <= mul_max_reg;
    old_written_reg <= written_reg[mul_addr_reg[ACC_AW-1:`VD_BEAT_W]][mul_addr_reg[`VD_BEAT_W-1:0]];
    old_contrib_reg <= mul_contrib_reg;

    // old value, newest write first
    add_flag_reg <= old_flag_reg;
    add_cause_reg <= old_cause_reg;
    add_last_reg <= old_last_reg;
    add_slot_reg <= old_slot_reg;
    add_gen_reg <= old_gen_reg;
    add_addr_reg <= old_addr_reg;
    add_max_reg <= old_max_reg;
    add_contrib_reg <= old_contrib_reg;
    if (old_match_add) begin
      add_old_reg       <= add_result;
      add_old_carry_reg <= add_carry;
    end else if (old_match_sum_reg) begin
      add_old_reg       <= sum_data_reg;
      add_old_carry_reg <= sum_carry_reg;
    end else if (old_match_done_reg) begin
      add_old_reg       <= done_data_reg;
      add_old_carry_reg <= {LANES{1'b0}};
    end else begin
      add_old_reg       <= acc_rd_data;
      add_old_carry_reg <= {LANES{1'b0}};
    end

    // add or max
    sum_flag_reg <= add_flag_reg;
    sum_cause_reg <= add_cause_reg;
    sum_last_reg <= add_last_reg;
    sum_slot_reg <= add_slot_reg;
    sum_gen_reg <= add_gen_reg;
    sum_addr_reg <= add_addr_reg;
    sum_data_reg <= add_result;
    sum_carry_reg <= add_carry;

    // write landed
    done_cause_reg <= sum_cause_reg;
    done_last_reg <= sum_last_reg;
    done_slot_reg <= sum_slot_reg;
    done_gen_reg <= sum_gen_reg;
    done_data_reg <= sum_word;
  end

  // CONTRIBUTIONS
  assign pc_valid = done_valid_reg && done_last_reg;
  assign pc_slot  = done_slot_reg;
  assign pc_gen   = done_gen_reg;
  assign pc_cause = done_cause_reg;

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
  localparam TAG_W = TAG_BEAT + `VD_BEAT_W;

  reg                    read_active_reg;
  reg  [`VD_BEATS_W-1:0] read_beats_reg;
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
  wire                   rt_fire;

  assign rt_ready = !read_active_reg;
  assign rt_fire = rt_valid && rt_ready && !abort;
  assign read_last = read_issue && ({1'b0, read_beat_reg} == read_beats_reg - 1'b1);

  assign read_tag = {
    read_beat_reg,
    read_last,
    written_reg[read_slot_reg[SLOT_AW-1:0]][read_beat_reg],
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
      free_valid_reg  <= 1'b0;
    end else begin
      if (rt_fire) begin
        read_active_reg <= 1'b1;
      end else if (read_last) begin
        read_active_reg <= 1'b0;
      end
      free_valid_reg <= read_last;
    end
  end

  always @(posedge clk) begin
    if (rt_fire) begin
      read_slot_reg      <= rt_slot;
      read_beat_reg      <= {`VD_BEAT_W{1'b0}};
      read_beats_reg     <= rt_beats;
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
    end else if (read_issue) begin
      read_beat_reg <= read_beat_reg + 1'b1;
    end
    if (read_last) begin
      free_slot_reg <= read_slot_reg;
    end
  end

  assign rt_free_valid = free_valid_reg;
  assign rt_free_slot  = free_slot_reg;

  // READOUT ISSUE
  // A read is chosen a cycle before it reaches the port, so it goes only when the output word
  // and the spare word behind it can hold every word in flight whatever ro_ready does next.
  // Reads never go in two cycles running, which leaves every other cycle to the RMW reads.
  reg              read_req_reg;  // readout read on the port this cycle
  reg  [TAG_W-1:0] read_req_tag_reg;
  reg              fetch_valid_reg;  // readout word on the RAM output
  reg  [TAG_W-1:0] fetch_tag_reg;
  reg              out_valid_reg;
  reg              skid_valid_reg;
  wire [      1:0] read_pending;
  wire             out_pop;
  wire             out_take;
  wire             skid_load;

  assign read_pending = {1'b0, out_valid_reg} + {1'b0, skid_valid_reg} + {1'b0, fetch_valid_reg};
  assign out_pop = out_valid_reg && ro_ready;
  assign out_take = !out_valid_reg || ro_ready;
  assign skid_load = fetch_valid_reg && (skid_valid_reg || !out_take);
  assign read_issue = read_active_reg && !read_req_reg &&
                      ((read_pending < 2'd2) || (out_pop && (read_pending == 2'd2)));

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      read_req_reg    <= 1'b0;
      fetch_valid_reg <= 1'b0;
    end else begin
      read_req_reg    <= read_issue;
      fetch_valid_reg <= read_req_reg;
    end
  end

  always @(posedge clk) begin
    read_req_tag_reg <= read_tag;
    fetch_tag_reg    <= read_req_tag_reg;
  end

  // READOUT WORD
  reg  [`VD_ACC_W-1:0] fetch_word;
  reg  [`VD_ACC_W-1:0] out_data_reg;
  reg  [    TAG_W-1:0] out_tag_reg;
  reg  [`VD_ACC_W-1:0] skid_data_reg;
  reg  [    TAG_W-1:0] skid_tag_reg;
  wire                 fetch_written = fetch_tag_reg[TAG_WRITTEN];
  wire                 fetch_zero = fetch_tag_reg[TAG_ZERO];

  // An unwritten word reads as zero, and a max bag that saw a zero row takes
  // part as zeros, so its negative lanes read as zero.
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (!fetch_written || (fetch_zero && acc_rd_data[lane*LANE_W+LANE_W-1])) begin
        fetch_word[lane*LANE_W+:LANE_W] = {LANE_W{1'b0}};
      end else begin
        fetch_word[lane*LANE_W+:LANE_W] = acc_rd_data[lane*LANE_W+:LANE_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      out_valid_reg  <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      if (out_take) begin
        out_valid_reg <= skid_valid_reg || fetch_valid_reg;
      end
      if (out_take) begin
        skid_valid_reg <= skid_valid_reg && fetch_valid_reg;
      end else if (fetch_valid_reg) begin
        skid_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (out_take) begin
      out_data_reg <= skid_valid_reg ? skid_data_reg : fetch_word;
      out_tag_reg  <= skid_valid_reg ? skid_tag_reg : fetch_tag_reg;
    end
    if (skid_load) begin
      skid_data_reg <= fetch_word;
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

  assign idle = !ret_out_valid && !head_valid_reg && !mul_valid_reg && !old_valid_reg &&
                !add_valid_reg && !sum_valid_reg && !done_valid_reg && !read_active_reg &&
                !read_req_reg && !fetch_valid_reg && !out_valid_reg && !skid_valid_reg &&
                !free_valid_reg;

endmodule
