// Checker for bag validation: the offset pairs, the ranking of the causes and the ranges handed on.
`include "vd_defines.vh"

module vd_fetch_check_sva (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   abort,
    input wire [            1:0] ctx_packed,
    input wire [       2*32-1:0] ctx_num_ids,
    input wire [       2*32-1:0] ctx_id_bytes,
    input wire                   done_valid,
    input wire                   done_ctx,
    input wire                   off_valid,
    input wire                   off_ready,
    input wire [           31:0] off_data,
    input wire                   off_err,
    input wire                   bag_pop,
    input wire                   bag_valid,
    input wire [`VD_CAUSE_W-1:0] bag_cause,
    input wire                   bag_packed,
    input wire [  `VD_LEN_W-1:0] bag_count,
    input wire                   bag_job_last,
    input wire                   id_valid,
    input wire                   id_packed,
    input wire [           31:0] id_start,
    input wire [`VD_BYTES_W-1:0] id_count,
    input wire [  `VD_LEN_W-1:0] id_items,
    input wire                   wt_valid,
    input wire [           31:0] wt_start,
    input wire [  `VD_LEN_W-1:0] wt_count
);

  // rst_n at the last edge, low until the first reset. A disable condition reads rst_n after the
  // edge, so a reset of one edge needs this to cover the checks that span it, and a unit's reset
  // copy is unknown until the pin reaches it.
  logic reset_seen;
  logic rst_q;
  initial begin
    reset_seen = 1'b0;
    rst_q = 1'b0;
  end
  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    rst_q <= rst_n === 1'b1 && reset_seen;
  end

  localparam longint unsigned MAX_LEN = `VD_MAX_BAG_LEN;
  localparam longint unsigned MAX_BYTES_PER_ID = `VD_MAX_VARINT;

  // OFFSET ELEMENTS
  // A packed job sends o[k] and then b[k], so only every second element of a packed job closes
  // a pair, and the first pair of a job only opens it.
  logic        open_reg;  // first pair of the job taken
  logic        half_reg;  // o[k] of a packed pair taken
  logic [31:0] hold_off_reg;
  logic        hold_err_reg;
  logic [31:0] prev_off_reg;
  logic [31:0] prev_bytes_reg;
  logic        prev_err_reg;
  wire         take = off_valid && off_ready;
  wire         packed_job = ctx_packed[done_ctx];
  wire         closes = take && !(packed_job && !half_reg);
  wire  [31:0] close_off = packed_job ? hold_off_reg : off_data;
  wire         close_err = off_err || (packed_job && hold_err_reg);

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      open_reg <= 1'b0;
      half_reg <= 1'b0;
    end else begin
      if (take && packed_job) half_reg <= !half_reg;
      if (closes) open_reg <= 1'b1;
      if (done_valid) open_reg <= 1'b0;
    end
    if (take && packed_job && !half_reg) begin
      hold_off_reg <= off_data;
      hold_err_reg <= off_err;
    end
    if (closes) begin
      prev_off_reg   <= close_off;
      prev_bytes_reg <= off_data;
      prev_err_reg   <= close_err;
    end
  end

  pair_closes_bag :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) bag_pop == (closes && open_reg));

  // EXPECTED BAG
  // The rules are evaluated on whole values, two cycles ahead of the bag they describe.
  typedef struct packed {
    logic        packed_ids;
    logic        err;
    logic        order;
    logic        too_long;
    logic        ids_bad;
    logic [31:0] items;
    logic [31:0] bytes;
    logic [31:0] first_id;
    logic [31:0] first_byte;
    logic        short_range;
  } expect_t;

  expect_t expect_next;
  expect_t expect1_reg;
  expect_t expect2_reg;
  logic    expect1_valid_reg;
  logic    expect2_valid_reg;

  always @(*) begin
    longint unsigned low_id;
    longint unsigned high_id;
    longint unsigned low_byte;
    longint unsigned high_byte;
    longint unsigned items;
    longint unsigned bytes;
    low_id = {32'd0, prev_off_reg};
    high_id = {32'd0, close_off};
    low_byte = {32'd0, prev_bytes_reg};
    high_byte = {32'd0, off_data};
    items = high_id - low_id;
    bytes = high_byte - low_byte;
    expect_next.packed_ids = packed_job;
    expect_next.err = prev_err_reg || close_err;
    expect_next.order = high_id < low_id || high_id > {32'd0, ctx_num_ids[done_ctx*32+:32]} ||
        (packed_job && (high_byte < low_byte || high_byte > {32'd0, ctx_id_bytes[done_ctx*32+:32]}));
    expect_next.too_long = items > MAX_LEN;
    expect_next.short_range = bytes < items;
    expect_next.ids_bad = packed_job && (bytes < items || bytes > MAX_BYTES_PER_ID * items);
    expect_next.items = items[31:0];
    expect_next.bytes = bytes[31:0];
    expect_next.first_id = prev_off_reg;
    expect_next.first_byte = prev_bytes_reg;
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      expect1_valid_reg <= 1'b0;
      expect2_valid_reg <= 1'b0;
    end else begin
      expect1_valid_reg <= bag_pop;
      expect2_valid_reg <= expect1_valid_reg;
    end
    if (bag_pop) expect1_reg <= expect_next;
    expect2_reg <= expect1_reg;
  end

  // CAUSES
  // The feature's table is not modelled here, so BAD_TABLE is taken from the bag itself.
  wire table_bad = bag_cause[`VD_CAUSE_BAD_TABLE];
  wire exp_err = expect2_reg.err;
  wire exp_order = !exp_err && expect2_reg.order;
  wire exp_too_long = !exp_err && !expect2_reg.order && expect2_reg.too_long;
  wire exp_ids_bad = !exp_err && !expect2_reg.order && !expect2_reg.too_long && expect2_reg.ids_bad;
  wire exp_good = !table_bad && !exp_err && !exp_order && !exp_too_long && !exp_ids_bad;
  wire exp_ids = exp_good && expect2_reg.items != 32'd0;

  bag_follows_pair :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) bag_valid == expect2_valid_reg);

  bag_causes :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) bag_valid |->
      bag_cause[`VD_CAUSE_FETCH] == (exp_err && !table_bad) &&
      bag_cause[`VD_CAUSE_BAD_OFFSETS] == exp_order &&
      bag_cause[`VD_CAUSE_BAD_LEN] == exp_too_long &&
      bag_cause[`VD_CAUSE_BAD_IDS] == exp_ids_bad &&
      !bag_cause[`VD_CAUSE_RANGE] && !bag_cause[`VD_CAUSE_ROW_ERR] &&
      !bag_cause[`VD_CAUSE_ROW_TIMEOUT] && !bag_cause[`VD_CAUSE_ROW_QPARAM]);

  bag_form :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) bag_valid |->
      bag_packed == expect2_reg.packed_ids && id_packed == expect2_reg.packed_ids &&
      bag_count == (exp_good ? expect2_reg.items[`VD_LEN_W-1:0] : '0));

  // RANGES
  id_range :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) bag_valid |->
      id_valid == (exp_ids || bag_job_last) &&
      id_items == (exp_ids ? expect2_reg.items[`VD_LEN_W-1:0] : '0) &&
      id_count == (!exp_ids ? '0 : expect2_reg.packed_ids ? expect2_reg.bytes[`VD_BYTES_W-1:0] :
                   expect2_reg.items[`VD_BYTES_W-1:0]) &&
      (!exp_ids || id_start == (expect2_reg.packed_ids ? expect2_reg.first_byte :
                                expect2_reg.first_id)));

  // Weights are read by ID offset in both forms.
  weight_start :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      bag_valid && wt_valid && wt_count != '0 |-> wt_start == expect2_reg.first_id);

  bad_ids_no_range :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      bag_valid && bag_cause[`VD_CAUSE_BAD_IDS] |->
      bag_packed && id_count == '0 && id_items == '0 && wt_count == '0);

  raw_ids_never_bad :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      bag_valid && !bag_packed |-> !bag_cause[`VD_CAUSE_BAD_IDS]);

  // COVER POINTS
  c_bad_ids_short :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                bag_valid && bag_cause[`VD_CAUSE_BAD_IDS] && expect2_reg.short_range);

  c_bad_ids_long :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                bag_valid && bag_cause[`VD_CAUSE_BAD_IDS] && !expect2_reg.short_range);

endmodule

bind vd_fetch_check vd_fetch_check_sva u_sva (.*);
