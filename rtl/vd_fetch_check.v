// Bag validation from the offsets stream and the feature records.
`include "vd_defines.vh"

module vd_fetch_check (
    input  wire                    clk,
    input  wire                    rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // The name is fixed by the top level.
    input  wire                    abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                    idle,
    input  wire                    fm_wr_valid,
    input  wire                    fm_wr_bank,
    input  wire [  `VD_FEAT_W-1:0] fm_wr_index,
    input  wire [    `VD_FM_W-1:0] fm_wr_data,
    input  wire [             1:0] ctx_ready,         // loaded and not yet validated
    input  wire [             1:0] ctx_bank,
    input  wire [        2*32-1:0] ctx_num_ids,
    input  wire [             1:0] ctx_packed,
    input  wire [        2*32-1:0] ctx_id_bytes,
    input  wire [        2*16-1:0] ctx_last_sample,   // samples - 1
    input  wire [2*`VD_FEAT_W-1:0] ctx_last_feature,  // features - 1
    output wire                    done_valid,
    output wire                    done_ctx,
    input  wire                    off_valid,
    output wire                    off_ready,
    input  wire [            31:0] off_data,
    input  wire                    off_err,
    input  wire                    bag_room,
    output wire                    bag_valid,
    output wire                    bag_ctx,
    output wire                    bag_bank,
    output wire [   `VD_TBL_W-1:0] bag_table,
    output wire [  `VD_MODE_W-1:0] bag_mode,
    output wire [   `VD_FMT_W-1:0] bag_fmt,
    output wire [  `VD_FRAC_W-1:0] bag_frac,
    output wire [ `VD_BEATS_W-1:0] bag_beats,
    output wire [ `VD_ELEMS_W-1:0] bag_elems,
    output wire [ `VD_CAUSE_W-1:0] bag_cause,
    output wire                    bag_packed,
    output wire [   `VD_LEN_W-1:0] bag_count,
    output wire                    bag_job_last,
    output wire                    bag_sample_end,
    output wire                    bag_weighted,
    output wire [            25:0] bag_offset,        // feature offset in 64-byte units
    input  wire                    id_room,
    output wire                    id_valid,
    output wire                    id_ctx,
    output wire                    id_packed,
    output wire [            31:0] id_start,          // ID index, or byte offset when packed
    output wire [ `VD_BYTES_W-1:0] id_count,          // IDs, or bytes when packed
    output wire [   `VD_LEN_W-1:0] id_items,
    output wire                    id_release,
    input  wire                    wt_room,
    output wire                    wt_valid,
    output wire                    wt_ctx,
    output wire [            31:0] wt_start,
    output wire [   `VD_LEN_W-1:0] wt_count,
    output wire                    wt_release
);

  localparam FM_ADDR_W = 1 + `VD_FEAT_W;
  localparam [31:0] MAX_LEN = `VD_MAX_BAG_LEN;

  // FEATURE RECORDS
  wire                 fm_rd_en;
  wire [FM_ADDR_W-1:0] fm_rd_addr;
  wire [ `VD_FM_W-1:0] fm_rd_data;

  vd_ram_1r1w #(
      .WIDTH(`VD_FM_W),
      .DEPTH(2 * `VD_MAX_FEATURES)
  ) u_features (
      .clk    (clk),
      .wr_en  (fm_wr_valid),
      .wr_addr({fm_wr_bank, fm_wr_index}),
      .wr_data(fm_wr_data),
      .rd_en  (fm_rd_en),
      .rd_addr(fm_rd_addr),
      .rd_data(fm_rd_data)
  );

  // OFFSET PAIRS
  // The first offset of a job only opens it, and every later one closes a bag. A packed job
  // sends each pair as two elements, the ID offset and then the byte offset, and the byte
  // offset closes.
  reg                   val_ctx_reg;
  reg                   first_reg;
  reg                   half_reg;  // ID offset of a packed pair taken
  reg  [`VD_FEAT_W-1:0] feature_reg;
  reg  [          15:0] sample_reg;
  reg  [          31:0] hold_off_reg;
  reg                   hold_err_reg;
  reg  [          31:0] prev_off_reg;
  reg  [          31:0] prev_bytes_reg;
  reg                   prev_err_reg;
  wire                  packed_job;
  wire                  pop;
  wire                  close;
  wire                  bag_pop;
  wire [          31:0] close_off;
  wire                  close_err;
  wire                  feature_last;
  wire                  sample_last;
  wire                  job_last;

  assign packed_job = ctx_packed[val_ctx_reg];
  assign pop = ctx_ready[val_ctx_reg] && off_valid && bag_room && id_room && wt_room && !abort;
  assign close = pop && (!packed_job || half_reg);
  assign bag_pop = close && !first_reg;
  assign close_off = packed_job ? hold_off_reg : off_data;
  assign close_err = off_err || (packed_job && hold_err_reg);
  assign feature_last = (feature_reg == ctx_last_feature[val_ctx_reg*`VD_FEAT_W+:`VD_FEAT_W]);
  assign sample_last = (sample_reg == ctx_last_sample[val_ctx_reg*16+:16]);
  assign job_last = feature_last && sample_last;
  assign off_ready = pop;
  assign fm_rd_en = bag_pop;
  assign fm_rd_addr = {ctx_bank[val_ctx_reg], feature_reg};
  assign done_valid = bag_pop && job_last;
  assign done_ctx = val_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      val_ctx_reg  <= 1'b0;
      first_reg    <= 1'b1;
      half_reg     <= 1'b0;
      feature_reg  <= {`VD_FEAT_W{1'b0}};
      sample_reg   <= 16'd0;
      prev_err_reg <= 1'b0;
    end else begin
      if (pop && packed_job) begin
        half_reg <= !half_reg;
      end
      if (close) begin
        prev_err_reg <= close_err;
        if (first_reg) begin
          first_reg <= 1'b0;
        end else if (job_last) begin
          first_reg   <= 1'b1;
          val_ctx_reg <= !val_ctx_reg;
          feature_reg <= {`VD_FEAT_W{1'b0}};
          sample_reg  <= 16'd0;
        end else if (feature_last) begin
          feature_reg <= {`VD_FEAT_W{1'b0}};
          sample_reg  <= sample_reg + 1'b1;
        end else begin
          feature_reg <= feature_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (pop && packed_job && !half_reg) begin
      hold_off_reg <= off_data;
      hold_err_reg <= off_err;
    end
    if (close) begin
      prev_off_reg   <= close_off;
      prev_bytes_reg <= off_data;
    end
  end

  // COMPARES
  // Both lengths are subtracted in two halves, the low half with the pair.
  reg         pair_valid_reg;
  reg         pair_ctx_reg;
  reg         pair_bank_reg;
  reg         pair_packed_reg;
  reg  [31:0] pair_low_reg;
  reg  [31:0] pair_high_reg;
  reg  [16:0] pair_low_diff_reg;  // borrow and low half of high minus low
  reg  [31:0] pair_byte_low_reg;
  reg  [31:0] pair_byte_high_reg;
  reg  [16:0] pair_byte_diff_reg;  // the same for the byte offsets
  reg         pair_err_reg;
  reg         pair_job_last_reg;
  reg         pair_sample_end_reg;
  wire [31:0] pair_num_ids;
  wire [31:0] pair_id_bytes;

  assign pair_num_ids  = ctx_num_ids[pair_ctx_reg*32+:32];
  assign pair_id_bytes = ctx_id_bytes[pair_ctx_reg*32+:32];

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      pair_valid_reg <= 1'b0;
    end else begin
      pair_valid_reg <= bag_pop;
    end
  end

  always @(posedge clk) begin
    if (bag_pop) begin
      pair_ctx_reg        <= val_ctx_reg;
      pair_bank_reg       <= ctx_bank[val_ctx_reg];
      pair_packed_reg     <= packed_job;
      pair_low_reg        <= prev_off_reg;
      pair_high_reg       <= close_off;
      pair_low_diff_reg   <= {1'b0, close_off[15:0]} - {1'b0, prev_off_reg[15:0]};
      pair_byte_low_reg   <= prev_bytes_reg;
      pair_byte_high_reg  <= off_data;
      pair_byte_diff_reg  <= {1'b0, off_data[15:0]} - {1'b0, prev_bytes_reg[15:0]};
      pair_err_reg        <= prev_err_reg || close_err;
      pair_job_last_reg   <= job_last;
      pair_sample_end_reg <= feature_last;
    end
  end

  // BYTE LENGTH RULE
  // The rule is checked against the low bits of n, which are all of n once BAD_LEN is ruled
  // out. A byte length of 2^14 or more exceeds 10n for every such n.
  wire [           15:0] byte_high_diff;
  wire                   bytes_wide;
  wire [  `VD_LEN_W-1:0] pair_items;
  wire [`VD_BYTES_W-1:0] pair_bytes;
  wire [`VD_BYTES_W-1:0] bytes_most;
  wire                   bytes_short;
  wire                   bytes_long;

  assign byte_high_diff = pair_byte_high_reg[31:16] - pair_byte_low_reg[31:16] -
      {15'd0, pair_byte_diff_reg[16]};
  assign bytes_wide = (|byte_high_diff) || (|pair_byte_diff_reg[15:`VD_BYTES_W]);
  assign pair_items = pair_low_diff_reg[`VD_LEN_W-1:0];
  assign pair_bytes = pair_byte_diff_reg[`VD_BYTES_W-1:0];
  assign bytes_most = {pair_items, 3'd0} + {2'd0, pair_items, 1'b0};
  assign bytes_short = (pair_bytes < {{(`VD_BYTES_W - `VD_LEN_W) {1'b0}}, pair_items});
  assign bytes_long = bytes_wide || (pair_bytes > bytes_most);

  // CAUSES
  reg                    cause_valid_reg;
  reg                    cause_ctx_reg;
  reg                    cause_bank_reg;
  reg                    cause_packed_reg;
  reg  [           31:0] cause_low_reg;
  reg  [           31:0] cause_start_reg;  // first ID, or first byte when packed
  reg  [           31:0] cause_length_reg;
  reg  [`VD_BYTES_W-1:0] cause_bytes_reg;
  reg                    cause_err_reg;
  reg                    cause_order_reg;  // reversed or beyond N or L
  reg                    cause_ids_reg;  // byte length outside n to 10n
  reg                    cause_job_last_reg;
  reg                    cause_sample_end_reg;
  reg  [   `VD_FM_W-1:0] cause_feature_reg;
  wire                   too_long;
  wire                   table_bad;
  wire                   good;
  wire [`VD_CAUSE_W-1:0] cause;
  wire [           15:0] pair_high_diff;
  wire                   ids_reversed;
  wire                   bytes_reversed;
  wire                   wants_ids;
  wire                   weighted;
  // Feature offsets are multiples of 64 bytes.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           31:0] feature_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  assign feature_offset = cause_feature_reg[`VD_FM_OFFSET];
  assign pair_high_diff = pair_high_reg[31:16] - pair_low_reg[31:16] -
      {15'd0, pair_low_diff_reg[16]};
  assign ids_reversed = (pair_high_reg < pair_low_reg) || (pair_high_reg > pair_num_ids);
  assign bytes_reversed = (pair_byte_high_reg < pair_byte_low_reg) ||
      (pair_byte_high_reg > pair_id_bytes);

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      cause_valid_reg <= 1'b0;
    end else begin
      cause_valid_reg <= pair_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (pair_valid_reg) begin
      cause_ctx_reg        <= pair_ctx_reg;
      cause_bank_reg       <= pair_bank_reg;
      cause_packed_reg     <= pair_packed_reg;
      cause_low_reg        <= pair_low_reg;
      cause_start_reg      <= pair_packed_reg ? pair_byte_low_reg : pair_low_reg;
      cause_length_reg     <= {pair_high_diff, pair_low_diff_reg[15:0]};
      cause_bytes_reg      <= pair_bytes;
      cause_err_reg        <= pair_err_reg;
      cause_order_reg      <= ids_reversed || (pair_packed_reg && bytes_reversed);
      cause_ids_reg        <= pair_packed_reg && (bytes_short || bytes_long);
      cause_job_last_reg   <= pair_job_last_reg;
      cause_sample_end_reg <= pair_sample_end_reg;
      cause_feature_reg    <= fm_rd_data;
    end
  end

  // A bad table outranks an offset fetch error, because the status word never carries
  // BAD_TABLE together with FETCH. The offset rules rank as the specification lists them.
  assign too_long = (cause_length_reg > MAX_LEN);
  assign table_bad = !cause_feature_reg[`VD_FM_OK];
  assign cause[`VD_CAUSE_FETCH] = cause_err_reg && !table_bad;
  assign cause[`VD_CAUSE_BAD_OFFSETS] = !cause_err_reg && cause_order_reg;
  assign cause[`VD_CAUSE_BAD_LEN] = !cause_err_reg && !cause_order_reg && too_long;
  assign cause[`VD_CAUSE_BAD_IDS] = !cause_err_reg && !cause_order_reg && !too_long &&
      cause_ids_reg;
  assign cause[`VD_CAUSE_BAD_TABLE] = table_bad;
  assign cause[`VD_CAUSE_RANGE] = 1'b0;
  assign cause[`VD_CAUSE_ROW_ERR] = 1'b0;
  assign cause[`VD_CAUSE_ROW_TIMEOUT] = 1'b0;
  assign cause[`VD_CAUSE_ROW_QPARAM] = 1'b0;
  assign good = (cause == {`VD_CAUSE_W{1'b0}});
  assign wants_ids = good && (cause_length_reg != 32'd0);
  assign weighted = wants_ids && (cause_feature_reg[`VD_FM_MODE] == `VD_MODE_WSUM);

  // PUSHES
  assign bag_valid = cause_valid_reg;
  assign bag_ctx = cause_ctx_reg;
  assign bag_bank = cause_bank_reg;
  assign bag_table = cause_feature_reg[`VD_FM_TABLE];
  assign bag_mode = cause_feature_reg[`VD_FM_MODE];
  assign bag_fmt = cause_feature_reg[`VD_FM_FORMAT];
  assign bag_frac = cause_feature_reg[`VD_FM_FRAC];
  assign bag_beats = cause_feature_reg[`VD_FM_BEATS];
  assign bag_elems = cause_feature_reg[`VD_FM_ELEMS];
  assign bag_cause = cause;
  assign bag_packed = cause_packed_reg;
  assign bag_count = good ? cause_length_reg[`VD_LEN_W-1:0] : {`VD_LEN_W{1'b0}};
  assign bag_job_last = cause_job_last_reg;
  assign bag_sample_end = cause_sample_end_reg;
  assign bag_weighted = weighted;
  assign bag_offset = feature_offset[31:6];

  // A good bag with IDs has a nonempty range in either form, because n <= length <= 10n.
  assign id_valid = cause_valid_reg && (wants_ids || cause_job_last_reg);
  assign id_ctx = cause_ctx_reg;
  assign id_packed = cause_packed_reg;
  assign id_start = cause_start_reg;
  assign id_count = !wants_ids ? {`VD_BYTES_W{1'b0}} :
      cause_packed_reg ? cause_bytes_reg :
      {{(`VD_BYTES_W - `VD_LEN_W) {1'b0}}, cause_length_reg[`VD_LEN_W-1:0]};
  assign id_items = wants_ids ? cause_length_reg[`VD_LEN_W-1:0] : {`VD_LEN_W{1'b0}};
  assign id_release = cause_job_last_reg;

  assign wt_valid = cause_valid_reg && (weighted || cause_job_last_reg);
  assign wt_ctx = cause_ctx_reg;
  assign wt_start = cause_low_reg;
  assign wt_count = weighted ? cause_length_reg[`VD_LEN_W-1:0] : {`VD_LEN_W{1'b0}};
  assign wt_release = cause_job_last_reg;

  assign idle = first_reg && !half_reg && !pair_valid_reg && !cause_valid_reg;

endmodule
