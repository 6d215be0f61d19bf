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
    input  wire [    `VD_FMT_W-1:0] pb_fmt,
    input  wire [   `VD_FRAC_W-1:0] pb_frac,
    input  wire [   `VD_QHDR_W-1:0] pb_qhdr,
    output wire                     pc_valid,
    output wire [   `VD_SLOT_W-1:0] pc_slot,
    output wire [    `VD_GEN_W-1:0] pc_gen,
    output wire [  `VD_CAUSE_W-1:0] pc_cause,
    output wire [  `VD_CLAMP_W-1:0] evt_dq_clamp,
    input  wire                     rt_valid,
    output wire                     rt_ready,
    input  wire [   `VD_SLOT_W-1:0] rt_slot,
    input  wire                     rt_bank,
    input  wire [    `VD_TBL_W-1:0] rt_table,
    input  wire [   `VD_MODE_W-1:0] rt_mode,
    input  wire [  `VD_BEATS_W-1:0] rt_beats,
    input  wire [    `VD_FMT_W-1:0] rt_fmt,
    input  wire [  `VD_ELEMS_W-1:0] rt_elems,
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
  localparam CONTRIB_W = `VD_TERM_W;
  localparam CONTRIB_ALL_W = LANES * CONTRIB_W;
  localparam WEIGHTED_W = CONTRIB_W + `VD_WGT_W;
  localparam LOWER_W = WEIGHTED_W / 2;  // lower section of a weighted product
  localparam UPPER_W = WEIGHTED_W - LOWER_W;
  localparam LOWER_ALL_W = LANES * (LOWER_W + 1);  // with the carry out of each lower section
  localparam UPPER_ALL_W = LANES * UPPER_W;
  localparam [WEIGHTED_W-1:0] WEIGHTED_MAX = (1 << (CONTRIB_W - 1)) - 1;
  localparam [WEIGHTED_W-1:0] WEIGHTED_MIN = {
    {(WEIGHTED_W - CONTRIB_W + 1) {1'b1}}, {(CONTRIB_W - 1) {1'b0}}
  };
  localparam GROUP_LANES = 8;  // lanes of one partial clamp count
  localparam GROUPS = LANES / GROUP_LANES;
  localparam GROUP_W = 4;
  localparam BEATS_PER_SLOT = 1 << `VD_BEAT_W;
  localparam SLOT_AW = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam ACC_AW = SLOT_AW + `VD_BEAT_W;
  localparam ACC_DEPTH = NUM_SLOTS * BEATS_PER_SLOT;
  localparam RET_DEPTH = `VD_RET_FIFO_DEPTH;
  localparam RET_CNT_W = $clog2(RET_DEPTH + 1);
  localparam ACC_COPIES = 16;  // 256 macros of the layout grid, 16 on each copy

  // RETURN FIFO FIELDS
  localparam RET_DATA = 0;
  localparam RET_LAST = RET_DATA + `VD_ROWDATA_W;
  localparam RET_CAUSE = RET_LAST + 1;
  localparam RET_MODE = RET_CAUSE + `VD_CAUSE_W;
  localparam RET_WEIGHT = RET_MODE + `VD_MODE_W;
  localparam RET_WORD = RET_WEIGHT + `VD_WGT_W;
  localparam RET_GEN = RET_WORD + `VD_BEAT_W;
  localparam RET_SLOT = RET_GEN + `VD_GEN_W;
  localparam RET_FMT = RET_SLOT + `VD_SLOT_W;
  localparam RET_FRAC = RET_FMT + `VD_FMT_W;
  localparam RET_QHDR = RET_FRAC + `VD_FRAC_W;
  localparam RET_W = RET_QHDR + `VD_QHDR_W;

  // INT4 PASSES
  // An INT4 record enters the return FIFO as two passes, each a FIFO entry, and pb_ready
  // stays low for the first, so the source holds the record for the second. The format is
  // read only with a record offered, because the fields of an empty source are unknown.
  reg                   second_pass_reg;
  wire                  ret_in_ready;
  wire                  in_nibble = pb_fmt[`VD_FMT_NIBBLE];
  wire [`VD_BEAT_W-1:0] in_word = in_nibble ? {pb_beat[`VD_BEAT_W-2:0], second_pass_reg} : pb_beat;
  wire                  in_last = pb_last && (!in_nibble || second_pass_reg);

  assign pb_ready = ret_in_ready && !(pb_valid && in_nibble && !second_pass_reg);

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      second_pass_reg <= 1'b0;
    end else if (pb_valid && ret_in_ready && in_nibble) begin
      second_pass_reg <= !second_pass_reg;
    end
  end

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
      .clk(clk),
      .rst_n(rst_n),
      .clear(abort),
      .in_valid(pb_valid),
      .in_ready(ret_in_ready),
      .in_data({
        pb_qhdr,
        pb_frac,
        pb_fmt,
        pb_slot,
        pb_gen,
        in_word,
        pb_weight,
        pb_mode,
        pb_cause,
        in_last,
        pb_data
      }),
      .out_valid(ret_out_valid),
      .out_ready(ret_pop),
      .out_data(ret_out_data),
      .count(ret_count)
  );

  wire [   `VD_SLOT_W-1:0] ret_slot = ret_out_data[RET_SLOT+:`VD_SLOT_W];
  wire [    `VD_GEN_W-1:0] ret_gen = ret_out_data[RET_GEN+:`VD_GEN_W];
  wire [   `VD_BEAT_W-1:0] ret_word = ret_out_data[RET_WORD+:`VD_BEAT_W];
  wire [    `VD_WGT_W-1:0] ret_weight = ret_out_data[RET_WEIGHT+:`VD_WGT_W];
  wire [   `VD_MODE_W-1:0] ret_mode = ret_out_data[RET_MODE+:`VD_MODE_W];
  wire [  `VD_CAUSE_W-1:0] ret_cause = ret_out_data[RET_CAUSE+:`VD_CAUSE_W];
  wire                     ret_last = ret_out_data[RET_LAST];
  wire [`VD_ROWDATA_W-1:0] ret_data = ret_out_data[RET_DATA+:`VD_ROWDATA_W];
  wire [    `VD_FMT_W-1:0] ret_fmt = ret_out_data[RET_FMT+:`VD_FMT_W];
  wire [   `VD_FRAC_W-1:0] ret_frac = ret_out_data[RET_FRAC+:`VD_FRAC_W];
  wire [   `VD_QHDR_W-1:0] ret_qhdr = ret_out_data[RET_QHDR+:`VD_QHDR_W];

  // DEQUANTIZATION
  // The five stages and the head advance together, so a readout read that holds the head
  // holds them too, and the head still sees one pass a cycle otherwise.
  reg                      head_valid_reg;
  wire                     head_pop;
  wire                     deq_advance = !head_valid_reg || head_pop;
  wire                     deq_busy;
  wire                     deq_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // the format is read by the bound assertions only
  wire [    `VD_FMT_W-1:0] deq_fmt;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   `VD_BEAT_W-1:0] deq_word;
  wire [    `VD_WGT_W-1:0] deq_weight;
  wire [   `VD_MODE_W-1:0] deq_mode;
  wire [  `VD_CAUSE_W-1:0] deq_cause;
  wire                     deq_last;
  wire [   `VD_SLOT_W-1:0] deq_slot;
  wire [    `VD_GEN_W-1:0] deq_gen;
  wire [CONTRIB_ALL_W-1:0] deq_term;
  wire [        LANES-1:0] deq_clamp;
  wire [  LOWER_ALL_W-1:0] deq_product_low;
  wire [  UPPER_ALL_W-1:0] deq_product_plain;
  wire [  UPPER_ALL_W-1:0] deq_product_inc;

  assign ret_pop = ret_out_valid && deq_advance && !abort;

  vd_pool_deq u_deq (
      .clk              (clk),
      .rst_n            (rst_n),
      .abort            (abort),
      .busy             (deq_busy),
      .advance          (deq_advance),
      .in_valid         (ret_out_valid),
      .in_data          (ret_data),
      .in_fmt           (ret_fmt),
      .in_frac          (ret_frac),
      .in_qhdr          (ret_qhdr),
      .in_word          (ret_word),
      .in_weight        (ret_weight),
      .in_mode          (ret_mode),
      .in_cause         (ret_cause),
      .in_last          (ret_last),
      .in_slot          (ret_slot),
      .in_gen           (ret_gen),
      .out_valid        (deq_valid),
      .out_fmt          (deq_fmt),
      .out_word         (deq_word),
      .out_weight       (deq_weight),
      .out_mode         (deq_mode),
      .out_cause        (deq_cause),
      .out_last         (deq_last),
      .out_slot         (deq_slot),
      .out_gen          (deq_gen),
      .out_term         (deq_term),
      .out_clamp        (deq_clamp),
      .out_product_low  (deq_product_low),
      .out_product_plain(deq_product_plain),
      .out_product_inc  (deq_product_inc)
  );

  // HEAD
  /* verilator lint_off UNUSEDSIGNAL */
  // the format is read by the bound assertions only
  reg  [    `VD_FMT_W-1:0] head_fmt_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [   `VD_SLOT_W-1:0] head_slot_reg;
  reg  [    `VD_GEN_W-1:0] head_gen_reg;
  reg  [   `VD_BEAT_W-1:0] head_word_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // the weight is read by the bound assertions only
  reg  [    `VD_WGT_W-1:0] head_weight_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [   `VD_MODE_W-1:0] head_mode_reg;
  reg  [  `VD_CAUSE_W-1:0] head_cause_reg;
  reg                      head_last_reg;
  reg  [CONTRIB_ALL_W-1:0] head_term_reg;
  reg  [        LANES-1:0] head_clamp_reg;
  reg  [  LOWER_ALL_W-1:0] head_product_low_reg;
  reg  [  UPPER_ALL_W-1:0] head_product_plain_reg;
  reg  [  UPPER_ALL_W-1:0] head_product_inc_reg;
  wire                     head_stale = (head_gen_reg != cur_gen);

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      head_valid_reg <= 1'b0;
    end else if (deq_advance) begin
      head_valid_reg <= deq_valid;
    end
  end

  always @(posedge clk) begin
    if (deq_advance) begin
      head_fmt_reg           <= deq_fmt;
      head_slot_reg          <= deq_slot;
      head_gen_reg           <= deq_gen;
      head_word_reg          <= deq_word;
      head_weight_reg        <= deq_weight;
      head_mode_reg          <= deq_mode;
      head_cause_reg         <= deq_cause;
      head_last_reg          <= deq_last;
      head_term_reg          <= deq_term;
      head_clamp_reg         <= deq_clamp;
      head_product_low_reg   <= deq_product_low;
      head_product_plain_reg <= deq_product_plain;
      head_product_inc_reg   <= deq_product_inc;
    end
  end

  // WEIGHT CLAMP AND MODE
  // The carry out of the lower section picks the upper section of the product.
  reg     [   CONTRIB_ALL_W-1:0] head_contrib;
  reg     [           LANES-1:0] head_clamped;
  /* verilator lint_off UNUSEDSIGNAL */
  // the limited products above bit 21 are read by the bound assertions only
  reg     [LANES*WEIGHTED_W-1:0] head_weighted;
  /* verilator lint_on UNUSEDSIGNAL */
  integer                        lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin : weight_lanes
      reg [WEIGHTED_W-1:0] product;
      reg                  over;
      reg                  under;
      product = {
        head_product_low_reg[lane*(LOWER_W+1)+LOWER_W] ?
            head_product_inc_reg[lane*UPPER_W+:UPPER_W] :
            head_product_plain_reg[lane*UPPER_W+:UPPER_W],
        head_product_low_reg[lane*(LOWER_W+1)+:LOWER_W]
      };
      over = !product[WEIGHTED_W-1] &&
          (product[WEIGHTED_W-2:CONTRIB_W-1] != {(WEIGHTED_W - CONTRIB_W) {1'b0}});
      under = product[WEIGHTED_W-1] &&
          (product[WEIGHTED_W-2:CONTRIB_W-1] != {(WEIGHTED_W - CONTRIB_W) {1'b1}});
      if (over) begin
        head_weighted[lane*WEIGHTED_W+:WEIGHTED_W] = WEIGHTED_MAX;
      end else if (under) begin
        head_weighted[lane*WEIGHTED_W+:WEIGHTED_W] = WEIGHTED_MIN;
      end else begin
        head_weighted[lane*WEIGHTED_W+:WEIGHTED_W] = product;
      end
      if (head_mode_reg == `VD_MODE_WSUM) begin
        head_contrib[lane*CONTRIB_W+:CONTRIB_W] = head_weighted[lane*WEIGHTED_W+:CONTRIB_W];
        head_clamped[lane] = head_clamp_reg[lane] || over || under;
      end else begin
        head_contrib[lane*CONTRIB_W+:CONTRIB_W] = head_term_reg[lane*CONTRIB_W+:CONTRIB_W];
        head_clamped[lane] = head_clamp_reg[lane];
      end
    end
  end

  // CONTRIBUTION STAGE
  // The stage reads the accumulator in the cycle it holds a pass. Its request is registered
  // as the pass leaves the head, which yields to a readout read chosen for the same cycle.
  wire                     head_flag = (head_cause_reg != {`VD_CAUSE_W{1'b0}});
  wire [       ACC_AW-1:0] head_addr = {head_slot_reg[SLOT_AW-1:0], head_word_reg};
  reg                      mul_valid_reg;
  reg                      mul_flag_reg;  // carries a cause, touches no word
  reg  [  `VD_CAUSE_W-1:0] mul_cause_reg;
  reg                      mul_last_reg;
  reg  [   `VD_SLOT_W-1:0] mul_slot_reg;
  reg  [    `VD_GEN_W-1:0] mul_gen_reg;
  reg  [       ACC_AW-1:0] mul_addr_reg;
  reg                      mul_max_reg;
  reg  [CONTRIB_ALL_W-1:0] mul_contrib_reg;
  reg  [        LANES-1:0] mul_clamp_reg;
  wire                     read_issue;  // readout takes the read port next cycle
  /* verilator lint_off UNUSEDSIGNAL */
  // pool throughput, read by the testbench's tap only
  wire                     pass_taken;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_pop   = head_valid_reg && (head_stale || head_flag || !read_issue) && !abort;
  assign pass_taken = head_pop && !head_stale;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      mul_valid_reg <= 1'b0;
    end else begin
      mul_valid_reg <= head_pop && !head_stale;
    end
  end

  always @(posedge clk) begin
    mul_flag_reg    <= head_flag;
    mul_cause_reg   <= head_cause_reg;
    mul_last_reg    <= head_last_reg;
    mul_slot_reg    <= head_slot_reg;
    mul_gen_reg     <= head_gen_reg;
    mul_addr_reg    <= head_addr;
    mul_max_reg     <= (head_mode_reg == `VD_MODE_MAX);
    mul_contrib_reg <= head_contrib;
    mul_clamp_reg   <= head_clamped;
  end

  // CLAMP COUNT
  // Lanes are counted in groups of eight here and the groups summed in the next stage.
  reg     [GROUPS*GROUP_W-1:0] mul_clamp_groups;
  reg     [GROUPS*GROUP_W-1:0] old_clamp_groups_reg;
  reg     [   `VD_CLAMP_W-1:0] old_clamp_count;
  reg     [   `VD_CLAMP_W-1:0] add_clamp_reg;
  reg     [   `VD_CLAMP_W-1:0] sum_clamp_reg;
  reg     [   `VD_CLAMP_W-1:0] done_clamp_reg;
  integer                      group;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin : clamp_groups
      integer member;
      mul_clamp_groups[group*GROUP_W+:GROUP_W] = {GROUP_W{1'b0}};
      for (member = 0; member < GROUP_LANES; member = member + 1) begin
        mul_clamp_groups[group*GROUP_W+:GROUP_W] = mul_clamp_groups[group*GROUP_W+:GROUP_W] +
            {{(GROUP_W - 1) {1'b0}}, mul_clamp_reg[group*GROUP_LANES+member]};
      end
    end
    old_clamp_count = {`VD_CLAMP_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      old_clamp_count = old_clamp_count +
          {{(`VD_CLAMP_W - GROUP_W) {1'b0}}, old_clamp_groups_reg[group*GROUP_W+:GROUP_W]};
    end
  end

  // Flagged passes count nothing, and the count follows the pass to the write.
  always @(posedge clk) begin
    old_clamp_groups_reg <= mul_flag_reg ? {(GROUPS * GROUP_W) {1'b0}} : mul_clamp_groups;
    add_clamp_reg <= old_clamp_count;
    sum_clamp_reg <= add_clamp_reg;
    done_clamp_reg <= sum_clamp_reg;
  end

  // FIRST-WRITE BITS
  reg     [BEATS_PER_SLOT-1:0] written_reg[0:NUM_SLOTS-1];
  wire                         rmw_read;
  wire                         read_last;
  wire    [       SLOT_AW-1:0] read_slot;
  wire    [    `VD_BEAT_W-1:0] read_word;
  integer                      slot;

  assign rmw_read = mul_valid_reg && !mul_flag_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
        written_reg[slot] <= {BEATS_PER_SLOT{1'b0}};
      end
    end else begin
      if (read_last) begin
        written_reg[read_slot] <= {BEATS_PER_SLOT{1'b0}};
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

  assign read_addr        = {read_slot, read_word};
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
  assign pc_slot = done_slot_reg;
  assign pc_gen = done_gen_reg;
  assign pc_cause = done_cause_reg;

  assign evt_dq_clamp = done_valid_reg ? done_clamp_reg : {`VD_CLAMP_W{1'b0}};

  // READOUT
  wire read_idle;

  vd_pool_read #(
      .SLOT_AW(SLOT_AW)
  ) u_read (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .idle         (read_idle),
      .rt_valid     (rt_valid),
      .rt_ready     (rt_ready),
      .rt_slot      (rt_slot),
      .rt_bank      (rt_bank),
      .rt_table     (rt_table),
      .rt_mode      (rt_mode),
      .rt_beats     (rt_beats),
      .rt_fmt       (rt_fmt),
      .rt_elems     (rt_elems),
      .rt_cause     (rt_cause),
      .rt_count     (rt_count),
      .rt_zero_seen (rt_zero_seen),
      .rt_emb_addr  (rt_emb_addr),
      .rt_stat_addr (rt_stat_addr),
      .rt_job_last  (rt_job_last),
      .rt_free_valid(rt_free_valid),
      .rt_free_slot (rt_free_slot),
      .read_issue   (read_issue),
      .read_last    (read_last),
      .read_slot    (read_slot),
      .read_word    (read_word),
      .read_written (written_reg[read_slot][read_word]),
      .acc_rd_data  (acc_rd_data),
      .ro_valid     (ro_valid),
      .ro_ready     (ro_ready),
      .ro_data      (ro_data),
      .ro_beat      (ro_beat),
      .ro_last      (ro_last),
      .ro_bank      (ro_bank),
      .ro_table     (ro_table),
      .ro_mode      (ro_mode),
      .ro_beats     (ro_beats),
      .ro_cause     (ro_cause),
      .ro_count     (ro_count),
      .ro_recip_addr(ro_recip_addr),
      .ro_emb_addr  (ro_emb_addr),
      .ro_stat_addr (ro_stat_addr),
      .ro_job_last  (ro_job_last)
  );

  assign idle = !ret_out_valid && !deq_busy && !head_valid_reg && !mul_valid_reg &&
                !old_valid_reg && !add_valid_reg && !sum_valid_reg && !done_valid_reg && read_idle;

endmodule
