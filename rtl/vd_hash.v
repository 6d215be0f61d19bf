// Hash unit turning stamped ID items into row reads or outcomes without a read.
`include "vd_defines.vh"

module vd_hash #(
    parameter CACHE_KB  = 256,  // 0, 64 or 256
    parameter ROW_PORTS = 2     // row read ports, 1 or 2
) (
    input  wire clk,
    input  wire rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // port name shared by every unit of the top level
    input  wire abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire idle,

    // table copy writes
    input wire                  tbl_wr_valid,
    input wire                  tbl_wr_bank,
    input wire [ `VD_TBL_W-1:0] tbl_wr_index,
    /* verilator lint_off UNUSEDSIGNAL */
    // multiplier, shift and mode of the record belong to the requantizer, and a one-port build
    // has no use for the placement and the port-1 offset
    input wire [  `VD_TD_W-1:0] tbl_wr_data,
    input wire [`VD_ROW1_W-1:0] tbl_wr_row1,
    /* verilator lint_on UNUSEDSIGNAL */

    // stamped items
    input  wire                   hq_valid,
    output wire                   hq_ready,
    input  wire [ `VD_SLOT_W-1:0] hq_slot,
    input  wire [  `VD_GEN_W-1:0] hq_gen,
    input  wire                   hq_bank,
    input  wire [  `VD_TBL_W-1:0] hq_table,
    input  wire [ `VD_MODE_W-1:0] hq_mode,
    input  wire [  `VD_FMT_W-1:0] hq_fmt,
    input  wire [ `VD_FRAC_W-1:0] hq_frac,
    input  wire [  `VD_KEY_W-1:0] hq_key,
    input  wire [  `VD_WGT_W-1:0] hq_weight,
    input  wire [`VD_IFLAG_W-1:0] hq_flag,

    // row reads
    output wire                   rq_valid,
    input  wire                   rq_ready,
    output wire [ `VD_SLOT_W-1:0] rq_slot,
    output wire [  `VD_GEN_W-1:0] rq_gen,
    output wire                   rq_bank,
    output wire [  `VD_TBL_W-1:0] rq_table,
    output wire [  `VD_ROW_W-1:0] rq_row,
    output wire [ `VD_ADDR_W-1:0] rq_addr,
    output wire                   rq_port,
    output wire [`VD_BEATS_W-1:0] rq_beats,
    output wire [  `VD_WGT_W-1:0] rq_weight,
    output wire [ `VD_MODE_W-1:0] rq_mode,
    output wire [  `VD_FMT_W-1:0] rq_fmt,
    output wire [ `VD_FRAC_W-1:0] rq_frac,
    output wire [  `VD_SET_W-1:0] rq_set,

    // outcomes without a read
    output wire                   hc_valid,
    output wire [ `VD_SLOT_W-1:0] hc_slot,
    output wire [  `VD_GEN_W-1:0] hc_gen,
    output wire [`VD_CAUSE_W-1:0] hc_cause,
    output wire                   hc_zero
);

  // CONSTANTS
  localparam [63:0] MIX1 = 64'hBF58_476D_1CE4_E5B9;
  localparam [63:0] MIX2 = 64'h94D0_49BB_1331_11EB;
  localparam [63:0] GOLDEN = 64'h9E37_79B9_7F4A_7C15;

  localparam BANKS = 2;
  localparam TABLES = `VD_MAX_TABLES;
  localparam TRAM_DEPTH = BANKS * TABLES;
  localparam TRAM_ADDR_W = 1 + `VD_TBL_W;

  localparam LINE_SHIFT = 6;  // 64-byte row beats
  localparam BASE_W = `VD_ADDR_W - LINE_SHIFT;  // base address in beats
  localparam SCALED_W = `VD_ROW_W + 3;  // row times beats, beats up to 8
  localparam BASE_UPPER_W = BASE_W - SCALED_W;
  localparam HALF_W = 32;
  localparam SET_TOTAL_W = HALF_W + `VD_SETS_W;
  localparam SECTION_W = 16;  // sections of the set sum
  localparam SET_KEEP_W = HALF_W + `VD_SET_W;  // product bits up to the set's top bit

  // sets per way for each line length, from W = CACHE_KB * 1024 / (4 * 64) beats per way
  localparam integer WAY_BEATS_ALL = CACHE_KB * 4;
  localparam [`VD_SETS_W-1:0] WAY_BEATS = WAY_BEATS_ALL[`VD_SETS_W-1:0];
  localparam [`VD_SETS_W-1:0] SETS_L1 = WAY_BEATS / 11'd1;
  localparam [`VD_SETS_W-1:0] SETS_L2 = WAY_BEATS / 11'd2;
  localparam [`VD_SETS_W-1:0] SETS_L3 = WAY_BEATS / 11'd3;
  localparam [`VD_SETS_W-1:0] SETS_L4 = WAY_BEATS / 11'd4;
  localparam [`VD_SETS_W-1:0] SETS_L5 = WAY_BEATS / 11'd5;
  localparam [`VD_SETS_W-1:0] SETS_L6 = WAY_BEATS / 11'd6;
  localparam [`VD_SETS_W-1:0] SETS_L7 = WAY_BEATS / 11'd7;
  localparam [`VD_SETS_W-1:0] SETS_L8 = WAY_BEATS / 11'd8;

  // pipeline stages, counted in cycles after the item is accepted
  localparam MUL_LATENCY = 4;
  localparam ST_FOLD = 2;
  localparam ST_SHIFT1 = ST_FOLD + MUL_LATENCY + 1;
  localparam ST_SHIFT2 = ST_SHIFT1 + MUL_LATENCY + 1;
  localparam ST_REDUCE_OUT = ST_SHIFT2 + MUL_LATENCY;
  localparam ST_ROW = ST_REDUCE_OUT + 1;
  localparam ST_SCALE = ST_ROW + 1;
  localparam ST_ADDR = ST_SCALE + 1;
  localparam ST_SET_OUT = ST_ROW + MUL_LATENCY;
  localparam ST_SET_PART = ST_SET_OUT + 1;
  localparam ST_SET_SECT = ST_SET_PART + 1;
  localparam ST_SET_SUM = ST_SET_SECT + 1;

  // The port-1 offset is added in two stages behind the address, within the set's latency.
  localparam ST_OFFSET = ST_ADDR + 1;
  localparam ST_OFFSET_HIGH = ST_OFFSET + 1;
  localparam ST_OFFSET_UPPER = ST_OFFSET_HIGH + 1;
  localparam ADDR_LAST = (ROW_PORTS > 1) ? ST_ADDR : ST_SET_SUM;

  // Every item in flight may still need a FIFO entry, so the FIFO covers the whole pipeline
  // (25 stages from acceptance to the FIFO) and one more entry for full rate.
  localparam OUT_DEPTH = 26;
  localparam PEND_W = $clog2(OUT_DEPTH + 1);

  // item fields that travel to the FIFO
  localparam ITEM_W = `VD_SLOT_W + `VD_GEN_W + 1 + `VD_TBL_W + `VD_MODE_W + `VD_FMT_W +
      `VD_FRAC_W + `VD_WGT_W + `VD_BEATS_W;
  localparam ITEM_BEATS_LSB = 0;
  localparam ITEM_TABLE_LSB = `VD_BEATS_W + `VD_WGT_W + `VD_FRAC_W + `VD_FMT_W + `VD_MODE_W;
  localparam ITEM_BANK = ITEM_TABLE_LSB + `VD_TBL_W;
  localparam ITEM_GEN_LSB = ITEM_BANK + 1;
  localparam ITEM_SLOT_LSB = ITEM_GEN_LSB + `VD_GEN_W;
  localparam ADDR_SECTION_W = 8;
  localparam ADDR_SECTIONS = (SCALED_W + ADDR_SECTION_W) / ADDR_SECTION_W;  // with the carry out
  localparam LOW_PAD_W = ADDR_SECTIONS * ADDR_SECTION_W;
  localparam DIRECT_W = 1 + `VD_ROW_W;
  localparam PORT_BITS = ROW_PORTS - 1;  // port of the read in the FIFO
  localparam REQ_W = ITEM_W + `VD_ROW_W + `VD_SET_W + BASE_W + PORT_BITS;
  localparam PAGE_SHIFT = 6;  // 4 KB pages, in beats
  localparam OFFSET_TOP = PAGE_SHIFT + `VD_ROW1_W;  // address bits above the offset

  // table record fields kept in the copy
  localparam PLACE_BITS = (ROW_PORTS > 1) ? `VD_PLACE_W : 0;
  localparam TREC_W = 1 + BASE_W + `VD_RCNT_W + 64 + `VD_BEATS_W + 1 + `VD_POL_W + PLACE_BITS;

  integer                   k;

  // TABLE COPY
  wire                      table_wr_en = tbl_wr_valid;
  wire    [TRAM_ADDR_W-1:0] table_wr_addr = {tbl_wr_bank, tbl_wr_index};
  wire    [     TREC_W-1:0] table_wr_word;
  wire                      table_rd_en;
  wire    [TRAM_ADDR_W-1:0] table_rd_addr = {hq_bank, hq_table};
  wire    [     TREC_W-1:0] table_rd_word;

  wire                      rec_valid;
  wire    [     BASE_W-1:0] rec_base;
  wire    [ `VD_RCNT_W-1:0] rec_rows;
  wire    [           63:0] rec_seed;
  wire    [`VD_BEATS_W-1:0] rec_beats;
  wire                      rec_hashed;
  wire    [  `VD_POL_W-1:0] rec_policy;
  /* verilator lint_off UNUSEDSIGNAL */
  // a one-port build places every table on port 0
  wire    [`VD_PLACE_W-1:0] rec_place;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  // a legal base is 64-byte aligned, so its low bits are dropped
  wire    [ `VD_ADDR_W-1:0] wr_base = tbl_wr_data[`VD_TD_BASE];
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (ROW_PORTS > 1) begin : g_place_copy
      assign table_wr_word = {
        tbl_wr_data[`VD_TD_VALID],
        wr_base[`VD_ADDR_W-1:LINE_SHIFT],
        tbl_wr_data[`VD_TD_ROWS],
        tbl_wr_data[`VD_TD_SEED],
        tbl_wr_data[`VD_TD_BEATS],
        tbl_wr_data[`VD_TD_HASHED],
        tbl_wr_data[`VD_TD_POLICY],
        tbl_wr_data[`VD_TD_PLACE]
      };

      assign {rec_valid, rec_base, rec_rows, rec_seed, rec_beats, rec_hashed, rec_policy,
              rec_place} = table_rd_word;
    end else begin : g_copy
      assign table_wr_word = {
        tbl_wr_data[`VD_TD_VALID],
        wr_base[`VD_ADDR_W-1:LINE_SHIFT],
        tbl_wr_data[`VD_TD_ROWS],
        tbl_wr_data[`VD_TD_SEED],
        tbl_wr_data[`VD_TD_BEATS],
        tbl_wr_data[`VD_TD_HASHED],
        tbl_wr_data[`VD_TD_POLICY]
      };

      assign {rec_valid, rec_base, rec_rows, rec_seed, rec_beats, rec_hashed, rec_policy} =
          table_rd_word;
      assign rec_place = `VD_PLACE_PORT0;
    end
  endgenerate

  vd_ram_1r1w #(
      .WIDTH(TREC_W),
      .DEPTH(TRAM_DEPTH)
  ) u_table_ram (
      .clk    (clk),
      .wr_en  (table_wr_en),
      .wr_addr(table_wr_addr),
      .wr_data(table_wr_word),
      .rd_en  (table_rd_en),
      .rd_addr(table_rd_addr),
      .rd_data(table_rd_word)
  );

  // LINE LENGTH PER BANK
  // A bank load starts at index 0, so that write restarts the running maximum.
  reg  [`VD_BEATS_W-1:0] line_beats_reg[0:BANKS-1];
  wire [`VD_BEATS_W-1:0] wr_line_beats;

  assign wr_line_beats = (tbl_wr_data[`VD_TD_VALID] && (tbl_wr_data[`VD_TD_MASK] != 0)) ?
      tbl_wr_data[`VD_TD_BEATS] : {`VD_BEATS_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      line_beats_reg[0] <= {`VD_BEATS_W{1'b0}};
      line_beats_reg[1] <= {`VD_BEATS_W{1'b0}};
    end else if (tbl_wr_valid) begin
      if (tbl_wr_index == {`VD_TBL_W{1'b0}} || wr_line_beats > line_beats_reg[tbl_wr_bank]) begin
        line_beats_reg[tbl_wr_bank] <= wr_line_beats;
      end
    end
  end

  function [`VD_SETS_W-1:0] sets_for_line;
    input [`VD_BEATS_W-1:0] line_beats;
    begin
      case (line_beats)
        4'd1: sets_for_line = SETS_L1;
        4'd2: sets_for_line = SETS_L2;
        4'd3: sets_for_line = SETS_L3;
        4'd4: sets_for_line = SETS_L4;
        4'd5: sets_for_line = SETS_L5;
        4'd6: sets_for_line = SETS_L6;
        4'd7: sets_for_line = SETS_L7;
        4'd8: sets_for_line = SETS_L8;
        default: sets_for_line = {`VD_SETS_W{1'b0}};
      endcase
    end
  endfunction

  // CREDITS
  // An item holds a credit from its acceptance until it leaves without a read or sits in the FIFO.
  reg  [PEND_W-1:0] inflight_reg;
  wire [PEND_W-1:0] fifo_count;
  wire              accept = hq_valid && hq_ready;
  wire              early_exit;  // item leaves at the classify stage without a read
  wire              fifo_push;
  wire              fifo_take;

  assign hq_ready    = (inflight_reg + fifo_count) < OUT_DEPTH[PEND_W-1:0];
  // Reset gates the table read, so its enable is known from the first reset edge.
  assign table_rd_en = rst_n && accept;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      inflight_reg <= {PEND_W{1'b0}};
    end else begin
      inflight_reg <= inflight_reg + {{(PEND_W - 1) {1'b0}}, accept} -
          {{(PEND_W - 1) {1'b0}}, early_exit} - {{(PEND_W - 1) {1'b0}}, fifo_take};
    end
  end

  // STAGE 1 TABLE READ
  reg                   s1_valid_reg;
  reg [ `VD_SLOT_W-1:0] s1_slot_reg;
  reg [  `VD_GEN_W-1:0] s1_gen_reg;
  reg                   s1_bank_reg;
  reg [  `VD_TBL_W-1:0] s1_table_reg;
  reg [ `VD_MODE_W-1:0] s1_mode_reg;
  reg [  `VD_FMT_W-1:0] s1_fmt_reg;
  reg [ `VD_FRAC_W-1:0] s1_frac_reg;
  reg [  `VD_KEY_W-1:0] s1_key_reg;
  reg [  `VD_WGT_W-1:0] s1_weight_reg;
  reg [`VD_IFLAG_W-1:0] s1_flag_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= accept;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      s1_slot_reg   <= hq_slot;
      s1_gen_reg    <= hq_gen;
      s1_bank_reg   <= hq_bank;
      s1_table_reg  <= hq_table;
      s1_mode_reg   <= hq_mode;
      s1_fmt_reg    <= hq_fmt;
      s1_frac_reg   <= hq_frac;
      s1_key_reg    <= hq_key;
      s1_weight_reg <= hq_weight;
      s1_flag_reg   <= hq_flag;
    end
  end

  // STAGE 2 SEED FOLD AND RANGE
  wire [           63:0] seeded = s1_key_reg ^ rec_seed;

  reg                    s2_valid_reg;
  reg  [     ITEM_W-1:0] s2_item_reg;
  reg  [           63:0] s2_fold_reg;
  reg                    s2_in_range_reg;
  reg  [  `VD_ROW_W-1:0] s2_key_row_reg;
  reg  [  `VD_ROW_W-1:0] s2_last_row_reg;
  reg  [ `VD_RCNT_W-1:0] s2_rows_reg;
  reg                    s2_table_ok_reg;
  reg                    s2_hashed_reg;
  reg  [  `VD_POL_W-1:0] s2_policy_reg;
  reg  [`VD_IFLAG_W-1:0] s2_flag_reg;
  reg  [     BASE_W-1:0] s2_base_reg;
  reg  [ `VD_SETS_W-1:0] s2_sets_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_item_reg <= {
        s1_slot_reg,
        s1_gen_reg,
        s1_bank_reg,
        s1_table_reg,
        s1_mode_reg,
        s1_fmt_reg,
        s1_frac_reg,
        s1_weight_reg,
        rec_beats
      };
      s2_fold_reg <= seeded ^ (seeded >> 30);
      s2_in_range_reg <= (s1_key_reg[`VD_KEY_W-1:`VD_RCNT_W] == 0) &&
          (s1_key_reg[`VD_RCNT_W-1:0] < rec_rows);
      s2_key_row_reg <= s1_key_reg[`VD_ROW_W-1:0];
      s2_last_row_reg <= rec_rows[`VD_ROW_W-1:0] - {{(`VD_ROW_W - 1) {1'b0}}, 1'b1};
      s2_rows_reg <= rec_rows;
      s2_table_ok_reg <= rec_valid;
      s2_hashed_reg <= rec_hashed;
      s2_policy_reg <= rec_policy;
      s2_flag_reg <= s1_flag_reg;
      s2_base_reg <= rec_base;
      s2_sets_reg <= sets_for_line(line_beats_reg[s1_bank_reg]);
    end
  end

  // CLASSIFY
  wire s2_flagged = (s2_flag_reg != {`VD_IFLAG_W{1'b0}});
  wire s2_read = s2_table_ok_reg && !s2_flagged &&
      (s2_hashed_reg || s2_in_range_reg || (s2_policy_reg == `VD_POL_CLAMP));
  wire [`VD_ROW_W-1:0] s2_direct_row = s2_in_range_reg ? s2_key_row_reg : s2_last_row_reg;

  reg [`VD_CAUSE_W-1:0] s2_cause;
  reg s2_zero;

  always @(*) begin
    s2_cause = {`VD_CAUSE_W{1'b0}};
    s2_zero  = 1'b0;
    if (!s2_table_ok_reg) begin
      s2_cause[`VD_CAUSE_BAD_TABLE] = 1'b1;
    end else if (s2_flagged) begin
      s2_cause[`VD_CAUSE_FETCH]   = s2_flag_reg[`VD_IFLAG_FETCH];
      s2_cause[`VD_CAUSE_BAD_IDS] = s2_flag_reg[`VD_IFLAG_BAD_IDS];
    end else if (s2_policy_reg == `VD_POL_ZERO) begin
      s2_zero = 1'b1;
    end else begin
      s2_cause[`VD_CAUSE_RANGE] = 1'b1;
    end
  end

  assign early_exit = s2_valid_reg && !s2_read;

  // OUTCOMES WITHOUT A READ
  reg                   hc_valid_reg;
  reg [ `VD_SLOT_W-1:0] hc_slot_reg;
  reg [  `VD_GEN_W-1:0] hc_gen_reg;
  reg [`VD_CAUSE_W-1:0] hc_cause_reg;
  reg                   hc_zero_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      hc_valid_reg <= 1'b0;
    end else begin
      hc_valid_reg <= early_exit;
    end
  end

  always @(posedge clk) begin
    if (early_exit) begin
      hc_slot_reg  <= s2_item_reg[ITEM_SLOT_LSB+:`VD_SLOT_W];
      hc_gen_reg   <= s2_item_reg[ITEM_GEN_LSB+:`VD_GEN_W];
      hc_cause_reg <= s2_cause;
      hc_zero_reg  <= s2_zero;
    end
  end

  assign hc_valid = hc_valid_reg;
  assign hc_slot  = hc_slot_reg;
  assign hc_gen   = hc_gen_reg;
  assign hc_cause = hc_cause_reg;
  assign hc_zero  = hc_zero_reg;

  // MULTIPLIER RESULTS
  /* verilator lint_off UNUSEDSIGNAL */
  // each step keeps only its own slice of the 128-bit product
  wire [         127:0] mix1_product;
  wire [         127:0] mix2_product;
  wire [         127:0] reduce_product;
  wire [         127:0] set_product;
  /* verilator lint_on UNUSEDSIGNAL */

  // SIDE PIPELINES
  // These shift every cycle, and the valid bits of the main path qualify them.
  reg  [    ITEM_W-1:0] item_pipe      [   ST_FOLD+1:ST_SET_SUM];
  reg  [`VD_RCNT_W-1:0] rows_pipe      [    ST_FOLD+1:ST_SHIFT2];
  reg  [  DIRECT_W-1:0] direct_pipe    [ST_FOLD+1:ST_REDUCE_OUT];
  reg  [    BASE_W-1:0] base_pipe      [     ST_FOLD+1:ST_SCALE];
  reg  [`VD_SETS_W-1:0] sets_pipe      [   ST_FOLD+1:ST_SET_OUT];

  always @(posedge clk) begin
    item_pipe[ST_FOLD+1]   <= s2_item_reg;
    rows_pipe[ST_FOLD+1]   <= s2_rows_reg;
    direct_pipe[ST_FOLD+1] <= {s2_hashed_reg, s2_direct_row};
    base_pipe[ST_FOLD+1]   <= s2_base_reg;
    sets_pipe[ST_FOLD+1]   <= s2_sets_reg;
    for (k = ST_FOLD + 2; k <= ST_SET_SUM; k = k + 1) begin
      item_pipe[k] <= item_pipe[k-1];
    end
    for (k = ST_FOLD + 2; k <= ST_SHIFT2; k = k + 1) begin
      rows_pipe[k] <= rows_pipe[k-1];
    end
    for (k = ST_FOLD + 2; k <= ST_REDUCE_OUT; k = k + 1) begin
      direct_pipe[k] <= direct_pipe[k-1];
    end
    for (k = ST_FOLD + 2; k <= ST_SCALE; k = k + 1) begin
      base_pipe[k] <= base_pipe[k-1];
    end
    for (k = ST_FOLD + 2; k <= ST_SET_OUT; k = k + 1) begin
      sets_pipe[k] <= sets_pipe[k-1];
    end
  end

  // MIX MULTIPLY 1
  wire mix1_valid;

  vd_mul64 u_mix1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (abort),
      .in_valid   (s2_valid_reg && s2_read),
      .in_a       (s2_fold_reg),
      .in_b       (MIX1),
      .out_valid  (mix1_valid),
      .out_product(mix1_product)
  );

  // STAGE 7 XOR SHIFT
  wire [63:0] mix1_low = mix1_product[63:0];
  reg         s7_valid_reg;
  reg  [63:0] s7_mixed_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      s7_valid_reg <= 1'b0;
    end else begin
      s7_valid_reg <= mix1_valid;
    end
  end

  always @(posedge clk) begin
    if (mix1_valid) begin
      s7_mixed_reg <= mix1_low ^ (mix1_low >> 27);
    end
  end

  // MIX MULTIPLY 2
  wire mix2_valid;

  vd_mul64 u_mix2 (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (abort),
      .in_valid   (s7_valid_reg),
      .in_a       (s7_mixed_reg),
      .in_b       (MIX2),
      .out_valid  (mix2_valid),
      .out_product(mix2_product)
  );

  // STAGE 12 XOR SHIFT
  wire [63:0] mix2_low = mix2_product[63:0];
  reg         s12_valid_reg;
  reg  [63:0] s12_mixed_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      s12_valid_reg <= 1'b0;
    end else begin
      s12_valid_reg <= mix2_valid;
    end
  end

  always @(posedge clk) begin
    if (mix2_valid) begin
      s12_mixed_reg <= mix2_low ^ (mix2_low >> 31);
    end
  end

  // REDUCTION MULTIPLY
  wire reduce_valid;

  vd_mul64 u_reduce (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (abort),
      .in_valid   (s12_valid_reg),
      .in_a       (s12_mixed_reg),
      .in_b       ({{(64 - `VD_RCNT_W) {1'b0}}, rows_pipe[ST_SHIFT2]}),
      .out_valid  (reduce_valid),
      .out_product(reduce_product)
  );

  // STAGE 17 ROW SELECT
  wire                 direct_hashed = direct_pipe[ST_REDUCE_OUT][`VD_ROW_W];
  wire [`VD_ROW_W-1:0] direct_row = direct_pipe[ST_REDUCE_OUT][`VD_ROW_W-1:0];
  reg                  s17_valid_reg;
  reg  [`VD_ROW_W-1:0] row_pipe                                               [ST_ROW:ST_SET_SUM];

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      s17_valid_reg <= 1'b0;
    end else begin
      s17_valid_reg <= reduce_valid;
    end
  end

  wire [`VD_ROW_W-1:0] row_select = direct_hashed ? reduce_product[64+:`VD_ROW_W] : direct_row;

  always @(posedge clk) begin
    row_pipe[ST_ROW] <= row_select;
    for (k = ST_ROW + 1; k <= ST_SET_SUM; k = k + 1) begin
      row_pipe[k] <= row_pipe[k-1];
    end
  end

  // ROW ADDRESS
  // Stage 18 adds the low part of base and the row's index on its port times its beats in
  // carry-save form and sums 8-bit sections. Stage 19 passes the section carries along, and the
  // carry out of the low part goes into the upper part of base.
  wire [`VD_ROW_W-1:0] addr_row;
  wire [`VD_BEATS_W-1:0] row_beats = item_pipe[ST_ROW][ITEM_BEATS_LSB+:`VD_BEATS_W];
  wire [`VD_TBL_W-1:0] row_table = item_pipe[ST_ROW][ITEM_TABLE_LSB+:`VD_TBL_W];
  reg [LOW_PAD_W-1:0] addr_term;
  reg [LOW_PAD_W-1:0] addr_sum;
  reg [LOW_PAD_W-1:0] addr_carry;
  reg [LOW_PAD_W-1:0] addr_next_carry;

  reg [LOW_PAD_W-1:0] s18_sum_reg;  // section sums without their carry-in
  reg [ADDR_SECTIONS-1:0] s18_carry_reg;  // section carries out
  reg [ADDR_SECTIONS-1:0] s18_pass_reg;  // section passes a carry through
  reg [BASE_W-1:0] addr_pipe[ST_ADDR:ADDR_LAST];

  always @(*) begin
    addr_sum   = {{(LOW_PAD_W - SCALED_W) {1'b0}}, base_pipe[ST_ROW][SCALED_W-1:0]};
    addr_carry = {LOW_PAD_W{1'b0}};
    for (k = 0; k < `VD_BEATS_W; k = k + 1) begin
      addr_term = row_beats[k] ? ({{(LOW_PAD_W - `VD_ROW_W) {1'b0}}, addr_row} << k) :
          {LOW_PAD_W{1'b0}};
      addr_next_carry = ((addr_sum & addr_carry) | (addr_sum & addr_term) |
                         (addr_carry & addr_term)) << 1;
      addr_sum = addr_sum ^ addr_carry ^ addr_term;
      addr_carry = addr_next_carry;
    end
  end

  reg [ADDR_SECTIONS*(ADDR_SECTION_W+1)-1:0] addr_sections;

  always @(*) begin
    for (k = 0; k < ADDR_SECTIONS; k = k + 1) begin
      addr_sections[(ADDR_SECTION_W+1)*k+:ADDR_SECTION_W+1] =
          {1'b0, addr_sum[ADDR_SECTION_W*k+:ADDR_SECTION_W]} +
          {1'b0, addr_carry[ADDR_SECTION_W*k+:ADDR_SECTION_W]};
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < ADDR_SECTIONS; k = k + 1) begin
      s18_sum_reg[ADDR_SECTION_W*k+:ADDR_SECTION_W] <=
          addr_sections[(ADDR_SECTION_W+1)*k+:ADDR_SECTION_W];
      s18_carry_reg[k] <= addr_sections[(ADDR_SECTION_W+1)*k+ADDR_SECTION_W];
      s18_pass_reg[k] <= &(addr_sum[ADDR_SECTION_W*k+:ADDR_SECTION_W] ^
                           addr_carry[ADDR_SECTION_W*k+:ADDR_SECTION_W]);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // the low part of base is already in the section sums
  wire [BASE_W-1:0] addr_base = base_pipe[ST_SCALE];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LOW_PAD_W-1:0] addr_low;
  reg addr_section_carry;

  always @(*) begin
    addr_section_carry = 1'b0;
    for (k = 0; k < ADDR_SECTIONS; k = k + 1) begin
      addr_low[ADDR_SECTION_W*k+:ADDR_SECTION_W] = s18_sum_reg[ADDR_SECTION_W*k+:ADDR_SECTION_W] +
          {{(ADDR_SECTION_W - 1) {1'b0}}, addr_section_carry};
      addr_section_carry = s18_carry_reg[k] || (s18_pass_reg[k] && addr_section_carry);
    end
  end

  always @(posedge clk) begin
    addr_pipe[ST_ADDR] <= {
      addr_base[BASE_W-1:SCALED_W] + {{(BASE_UPPER_W - 1) {1'b0}}, addr_low[SCALED_W]},
      addr_low[SCALED_W-1:0]
    };
    for (k = ST_ADDR + 1; k <= ADDR_LAST; k = k + 1) begin
      addr_pipe[k] <= addr_pipe[k-1];
    end
  end

  // ROW PORTS
  // A striped table keeps odd rows on port 1 and even rows on port 0, each port packed from base
  // by r >> 1. Every read on port 1 adds its job's offset, which is a whole number of 4 KB pages,
  // so only the address bits above the page change.
  wire [BASE_W-1:0] port_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  // a one-port build leaves the port out of the FIFO
  wire port_out;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (ROW_PORTS > 1) begin : g_ports
      reg [`VD_ROW1_W-1:0] row1_offset_reg[0:1];

      always @(posedge clk) begin
        if (tbl_wr_valid) begin
          row1_offset_reg[tbl_wr_bank] <= tbl_wr_row1;
        end
      end

      // placement beside the multiplies
      reg [`VD_PLACE_W-1:0] s2_place_reg;
      reg [`VD_PLACE_W-1:0] place_pipe[ST_FOLD+1:ST_REDUCE_OUT];

      always @(posedge clk) begin
        if (s1_valid_reg) begin
          s2_place_reg <= rec_place;
        end
      end

      always @(posedge clk) begin
        place_pipe[ST_FOLD+1] <= s2_place_reg;
        for (k = ST_FOLD + 2; k <= ST_REDUCE_OUT; k = k + 1) begin
          place_pipe[k] <= place_pipe[k-1];
        end
      end

      // stage 17 port and row on the port
      wire [`VD_PLACE_W-1:0] row_place = place_pipe[ST_REDUCE_OUT];
      wire row_striped = (row_place == `VD_PLACE_STRIPED);
      reg [`VD_ROW_W-1:0] s17_addr_row_reg;
      reg port_pipe[ST_ROW:ST_SET_SUM];

      always @(posedge clk) begin
        s17_addr_row_reg  <= row_striped ? {1'b0, row_select[`VD_ROW_W-1:1]} : row_select;
        port_pipe[ST_ROW] <= (row_place == `VD_PLACE_PORT1) || (row_striped && row_select[0]);
        for (k = ST_ROW + 1; k <= ST_SET_SUM; k = k + 1) begin
          port_pipe[k] <= port_pipe[k-1];
        end
      end

      assign addr_row = s17_addr_row_reg;

      // stage 19 offset of the read's job, beside the address
      // The bank select and the port gate are registered here, so stage 20 is a bare add.
      reg [`VD_ROW1_W-1:0] offset_add_reg;
      wire offset_bank = item_pipe[ST_SCALE][ITEM_BANK];

      always @(posedge clk) begin
        offset_add_reg <= port_pipe[ST_SCALE] ? row1_offset_reg[offset_bank] : {`VD_ROW1_W{1'b0}};
      end

      // stage 20 offset into the low 32 page bits, as two 16-bit sections
      // Each section's carry is added in the next stage, because synthesis builds a long add
      // between two registers as one ripple chain.
      localparam OFFSET_SECTION_W = `VD_ROW1_W / 2;
      localparam OFFSET_SECTION_TOP = PAGE_SHIFT + OFFSET_SECTION_W;
      wire [BASE_W-1:0] page_addr = addr_pipe[ST_ADDR];
      wire [OFFSET_SECTION_W:0] offset_low = {1'b0, page_addr[PAGE_SHIFT+:OFFSET_SECTION_W]} +
          {1'b0, offset_add_reg[OFFSET_SECTION_W-1:0]};
      wire [OFFSET_SECTION_W:0] offset_high = {1'b0, page_addr[OFFSET_SECTION_TOP+:OFFSET_SECTION_W]} +
          {1'b0, offset_add_reg[`VD_ROW1_W-1:OFFSET_SECTION_W]};
      // The high section's bits travel in s20_high_reg, so these bits of the word are not read.
      /* verilator lint_off UNUSEDSIGNAL */
      reg [BASE_W-1:0] s20_addr_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [OFFSET_SECTION_W:0] s20_high_reg;
      reg s20_carry_reg;

      always @(posedge clk) begin
        s20_addr_reg <= {
          page_addr[BASE_W-1:OFFSET_SECTION_TOP],
          offset_low[OFFSET_SECTION_W-1:0],
          page_addr[PAGE_SHIFT-1:0]
        };
        s20_high_reg <= offset_high;
        s20_carry_reg <= offset_low[OFFSET_SECTION_W];
      end

      // stage 21 carry into the high section
      wire [OFFSET_SECTION_W:0] high_sum = s20_high_reg + {{OFFSET_SECTION_W{1'b0}}, s20_carry_reg};
      reg [BASE_W-1:0] s21_addr_reg;
      reg s21_carry_reg;

      always @(posedge clk) begin
        s21_addr_reg <= {
          s20_addr_reg[BASE_W-1:OFFSET_TOP],
          high_sum[OFFSET_SECTION_W-1:0],
          s20_addr_reg[OFFSET_SECTION_TOP-1:0]
        };
        s21_carry_reg <= high_sum[OFFSET_SECTION_W];
      end

      // stage 22 carry into the upper page bits
      reg [BASE_W-1:0] port_addr_pipe[ST_OFFSET_UPPER:ST_SET_SUM];

      always @(posedge clk) begin
        port_addr_pipe[ST_OFFSET_UPPER] <= {
          s21_addr_reg[BASE_W-1:OFFSET_TOP] + {{(BASE_W - OFFSET_TOP - 1) {1'b0}}, s21_carry_reg},
          s21_addr_reg[OFFSET_TOP-1:0]
        };
        for (k = ST_OFFSET_UPPER + 1; k <= ST_SET_SUM; k = k + 1) begin
          port_addr_pipe[k] <= port_addr_pipe[k-1];
        end
      end

      assign port_addr = port_addr_pipe[ST_SET_SUM];
      assign port_out  = port_pipe[ST_SET_SUM];
    end else begin : g_one_port
      assign addr_row  = row_pipe[ST_ROW];
      assign port_addr = addr_pipe[ST_SET_SUM];
      assign port_out  = 1'b0;
    end
  endgenerate

  // SET HASH MULTIPLY
  wire set_valid;

  vd_mul64 u_set_hash (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (abort),
      .in_valid   (s17_valid_reg),
      .in_a       ({{(64 - HALF_W - `VD_TBL_W) {1'b0}}, row_table, row_pipe[ST_ROW]}),
      .in_b       (GOLDEN),
      .out_valid  (set_valid),
      .out_product(set_product)
  );

  // STAGE 22 SET SCALING ROWS
  // The set is bits 41:32 of the 32 x 11 product of the hash and the set count. Stage 22
  // reduces the eleven rows of the product to two in carry-save form, stage 23 adds them in
  // 16-bit sections and stage 24 adds the carry into the set bits, so no stage holds a carry
  // chain longer than 16 bits. The sum of all rows stays below 2^43, so the carries that the
  // shifts drop never count.
  function [SET_TOTAL_W-1:0] csa_sum;
    input [SET_TOTAL_W-1:0] a;
    input [SET_TOTAL_W-1:0] b;
    input [SET_TOTAL_W-1:0] c;
    begin
      csa_sum = a ^ b ^ c;
    end
  endfunction

  function [SET_TOTAL_W-1:0] csa_carry;
    input [SET_TOTAL_W-1:0] a;
    input [SET_TOTAL_W-1:0] b;
    input [SET_TOTAL_W-1:0] c;
    begin
      csa_carry = ((a & b) | (a & c) | (b & c)) << 1;
    end
  endfunction

  wire [     HALF_W-1:0] hash_high = set_product[HALF_W+:HALF_W];
  wire [ `VD_SETS_W-1:0] set_count = sets_pipe[ST_SET_OUT];
  reg  [SET_TOTAL_W-1:0] set_rows                                [0:`VD_SETS_W-1];
  reg  [SET_TOTAL_W-1:0] level1                                  [           0:7];
  reg  [SET_TOTAL_W-1:0] level2                                  [           0:5];
  reg  [SET_TOTAL_W-1:0] level3                                  [           0:3];
  reg  [SET_TOTAL_W-1:0] level4                                  [           0:2];

  // eleven rows to eight, six, four, three and two
  always @(*) begin
    for (k = 0; k < `VD_SETS_W; k = k + 1) begin
      set_rows[k] = set_count[k] ? ({{`VD_SETS_W{1'b0}}, hash_high} << k) : {SET_TOTAL_W{1'b0}};
    end
    for (k = 0; k < 3; k = k + 1) begin
      level1[2*k]   = csa_sum(set_rows[3*k], set_rows[3*k+1], set_rows[3*k+2]);
      level1[2*k+1] = csa_carry(set_rows[3*k], set_rows[3*k+1], set_rows[3*k+2]);
    end
    level1[6] = set_rows[9];
    level1[7] = set_rows[10];
    for (k = 0; k < 2; k = k + 1) begin
      level2[2*k]   = csa_sum(level1[3*k], level1[3*k+1], level1[3*k+2]);
      level2[2*k+1] = csa_carry(level1[3*k], level1[3*k+1], level1[3*k+2]);
    end
    level2[4] = level1[6];
    level2[5] = level1[7];
    for (k = 0; k < 2; k = k + 1) begin
      level3[2*k]   = csa_sum(level2[3*k], level2[3*k+1], level2[3*k+2]);
      level3[2*k+1] = csa_carry(level2[3*k], level2[3*k+1], level2[3*k+2]);
    end
    level4[0] = csa_sum(level3[0], level3[1], level3[2]);
    level4[1] = csa_carry(level3[0], level3[1], level3[2]);
    level4[2] = level3[3];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // bit 42 is above the set
  wire [SET_TOTAL_W-1:0] level5_sum = csa_sum(level4[0], level4[1], level4[2]);
  wire [SET_TOTAL_W-1:0] level5_carry = csa_carry(level4[0], level4[1], level4[2]);
  /* verilator lint_on UNUSEDSIGNAL */

  reg                    s22_valid_reg;
  reg  [ SET_KEEP_W-1:0] s22_sum_reg;
  reg  [ SET_KEEP_W-1:0] s22_carry_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      s22_valid_reg <= 1'b0;
    end else begin
      s22_valid_reg <= set_valid;
    end
  end

  always @(posedge clk) begin
    if (set_valid) begin
      s22_sum_reg   <= level5_sum[SET_KEEP_W-1:0];
      s22_carry_reg <= level5_carry[SET_KEEP_W-1:0];
    end
  end

  // STAGE 23 SET SECTIONS
  // Bits 15:0 give only their carry, bits 31:16 their sum and carry, bits 41:32 the set
  // before the carry from below.
  reg s23_valid_reg;
  reg s23_low_carry_reg;
  reg [SECTION_W:0] s23_mid_reg;
  reg [`VD_SET_W-1:0] s23_high_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [SECTION_W:0] low_sum = {1'b0, s22_sum_reg[SECTION_W-1:0]} +
      {1'b0, s22_carry_reg[SECTION_W-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      s23_valid_reg <= 1'b0;
    end else begin
      s23_valid_reg <= s22_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s22_valid_reg) begin
      s23_low_carry_reg <= low_sum[SECTION_W];
      s23_mid_reg <= {1'b0, s22_sum_reg[SECTION_W+:SECTION_W]} +
          {1'b0, s22_carry_reg[SECTION_W+:SECTION_W]};
      s23_high_reg <= s22_sum_reg[HALF_W+:`VD_SET_W] + s22_carry_reg[HALF_W+:`VD_SET_W];
    end
  end

  // STAGE 24 SET
  reg s24_valid_reg;
  reg [`VD_SET_W-1:0] s24_set_reg;
  wire carry_32 = s23_mid_reg[SECTION_W] || (&s23_mid_reg[SECTION_W-1:0] && s23_low_carry_reg);

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      s24_valid_reg <= 1'b0;
    end else begin
      s24_valid_reg <= s23_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s23_valid_reg) begin
      s24_set_reg <= s23_high_reg + {{(`VD_SET_W - 1) {1'b0}}, carry_32};
    end
  end

  // OUTPUT FIFO
  wire req_in_ready;
  wire req_out_valid;
  wire [REQ_W-1:0] req_in_data;
  wire [REQ_W-1:0] req_out_data;
  wire fifo_pop;

  wire [ITEM_W-1:0] out_item;
  wire [BASE_W-1:0] out_addr;

  wire [REQ_W-PORT_BITS-1:0] req_in_read = {
    item_pipe[ST_SET_SUM], row_pipe[ST_SET_SUM], s24_set_reg, port_addr
  };
  wire [REQ_W-PORT_BITS-1:0] req_out_read;

  assign fifo_push = s24_valid_reg;
  assign fifo_take = fifo_push && req_in_ready;
  assign fifo_pop  = rq_valid && rq_ready;

  vd_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(OUT_DEPTH)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abort),
      .in_valid (fifo_push),
      .in_ready (req_in_ready),
      .in_data  (req_in_data),
      .out_valid(req_out_valid),
      .out_ready(fifo_pop),
      .out_data (req_out_data),
      .count    (fifo_count)
  );

  generate
    if (ROW_PORTS > 1) begin : g_port_fifo
      assign req_in_data = {port_out, req_in_read};
      assign {rq_port, req_out_read} = req_out_data;
    end else begin : g_fifo
      assign req_in_data = req_in_read;
      assign req_out_read = req_out_data;
      assign rq_port = 1'b0;
    end
  endgenerate

  assign {out_item, rq_row, rq_set, out_addr} = req_out_read;
  assign {rq_slot, rq_gen, rq_bank, rq_table, rq_mode, rq_fmt, rq_frac, rq_weight, rq_beats} =
      out_item;
  assign rq_addr = {out_addr, {LINE_SHIFT{1'b0}}};
  assign rq_valid = req_out_valid;

  assign idle = (inflight_reg == {PEND_W{1'b0}}) && (fifo_count == {PEND_W{1'b0}}) && !hc_valid_reg;

endmodule
