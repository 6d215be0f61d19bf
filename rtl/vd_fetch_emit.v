// Bag header and item emitter with the output addresses of each bag.
`include "vd_defines.vh"

module vd_fetch_emit (
    input  wire                    clk,
    input  wire                    rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // The name is fixed by the top level.
    input  wire                    abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                    idle,
    input  wire [             1:0] ctx_taken,
    input  wire [2*`VD_ADDR_W-1:0] ctx_emb,
    input  wire [        2*32-1:0] ctx_stride,
    input  wire [2*`VD_ADDR_W-1:0] ctx_status,
    output wire                    sent_valid,      // last transfer of a job
    input  wire                    bag_valid,
    output wire                    bag_ready,
    input  wire                    bag_ctx,
    input  wire                    bag_bank,
    input  wire [   `VD_TBL_W-1:0] bag_table,
    input  wire [  `VD_MODE_W-1:0] bag_mode,
    input  wire [   `VD_FMT_W-1:0] bag_fmt,
    input  wire [  `VD_FRAC_W-1:0] bag_frac,
    input  wire [ `VD_BEATS_W-1:0] bag_beats,
    input  wire [ `VD_ELEMS_W-1:0] bag_elems,
    input  wire [ `VD_CAUSE_W-1:0] bag_cause,
    input  wire [   `VD_LEN_W-1:0] bag_count,
    input  wire                    bag_job_last,
    input  wire                    bag_sample_end,
    input  wire                    bag_weighted,
    input  wire                    bag_packed,
    input  wire [            25:0] bag_offset,
    input  wire                    id_valid,
    output wire                    id_ready,
    input  wire [   `VD_KEY_W-1:0] id_data,
    input  wire                    id_err,
    input  wire                    dec_valid,
    output wire                    dec_ready,
    input  wire [   `VD_KEY_W-1:0] dec_key,
    input  wire [ `VD_IFLAG_W-1:0] dec_flag,
    input  wire                    wt_valid,
    output wire                    wt_ready,
    input  wire [   `VD_WGT_W-1:0] wt_data,
    input  wire                    wt_err,
    output wire                    fq_valid,
    input  wire                    fq_ready,
    output wire                    fq_hdr,
    output wire                    fq_bank,
    output wire [   `VD_TBL_W-1:0] fq_table,
    output wire [  `VD_MODE_W-1:0] fq_mode,
    output wire [   `VD_FMT_W-1:0] fq_fmt,
    output wire [  `VD_FRAC_W-1:0] fq_frac,
    output wire [ `VD_BEATS_W-1:0] fq_beats,
    output wire [ `VD_ELEMS_W-1:0] fq_elems,
    output wire [ `VD_CAUSE_W-1:0] fq_cause,
    output wire [   `VD_LEN_W-1:0] fq_count,
    output wire [  `VD_ADDR_W-1:0] fq_emb_addr,
    output wire [  `VD_ADDR_W-1:0] fq_stat_addr,
    output wire                    fq_job_last,
    output wire [   `VD_KEY_W-1:0] fq_key,
    output wire [   `VD_WGT_W-1:0] fq_weight,
    output wire [ `VD_IFLAG_W-1:0] fq_flag
);

  localparam OUT_W = 2 + 1 + `VD_TBL_W + `VD_MODE_W + `VD_FMT_W + `VD_FRAC_W + `VD_BEATS_W +
      `VD_ELEMS_W + `VD_CAUSE_W + `VD_LEN_W + 2 * `VD_ADDR_W + 1 + `VD_KEY_W + `VD_WGT_W +
      `VD_IFLAG_W;
  localparam OUT_DEPTH = 2;

  // NEXT BAG
  reg                    next_valid_reg;
  reg                    next_ctx_reg;
  reg                    next_bank_reg;
  reg  [  `VD_TBL_W-1:0] next_table_reg;
  reg  [ `VD_MODE_W-1:0] next_mode_reg;
  reg  [  `VD_FMT_W-1:0] next_fmt_reg;
  reg  [ `VD_FRAC_W-1:0] next_frac_reg;
  reg  [`VD_BEATS_W-1:0] next_beats_reg;
  reg  [`VD_ELEMS_W-1:0] next_elems_reg;
  reg  [`VD_CAUSE_W-1:0] next_cause_reg;
  reg  [  `VD_LEN_W-1:0] next_count_reg;
  reg                    next_job_last_reg;
  reg                    next_sample_end_reg;
  reg                    next_weighted_reg;
  reg                    next_packed_reg;
  reg  [           25:0] next_offset_reg;
  reg  [  `VD_FMT_W-1:0] item_fmt_reg;  // format and F of the open bag, for its items
  reg  [ `VD_FRAC_W-1:0] item_frac_reg;
  wire                   header_go;

  assign bag_ready = !next_valid_reg || header_go;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      next_valid_reg <= 1'b0;
    end else if (bag_ready) begin
      next_valid_reg <= bag_valid;
    end
  end

  always @(posedge clk) begin
    if (bag_ready && bag_valid) begin
      next_ctx_reg        <= bag_ctx;
      next_bank_reg       <= bag_bank;
      next_table_reg      <= bag_table;
      next_mode_reg       <= bag_mode;
      next_fmt_reg        <= bag_fmt;
      next_frac_reg       <= bag_frac;
      next_beats_reg      <= bag_beats;
      next_elems_reg      <= bag_elems;
      next_cause_reg      <= bag_cause;
      next_count_reg      <= bag_count;
      next_job_last_reg   <= bag_job_last;
      next_sample_end_reg <= bag_sample_end;
      next_weighted_reg   <= bag_weighted;
      next_packed_reg     <= bag_packed;
      next_offset_reg     <= bag_offset;
    end
  end

  // OUTPUT ADDRESSES
  // Each 64-bit sum adds two 16-bit sections of the low word for both
  // carry-ins and picks the upper word or its increment by the carries, so no
  // carry runs further than 16 bits. The job's addresses are loaded into the
  // running registers a cycle before its first header, so every adder starts
  // from a flop.
  function [`VD_ADDR_W-1:0] add_low;
    input [`VD_ADDR_W-1:0] a;
    input [31:0] b;
    reg [16:0] low;
    reg [16:0] mid_plain;
    reg [16:0] mid_inc;
    reg [16:0] mid;
    begin
      low = {1'b0, a[15:0]} + {1'b0, b[15:0]};
      mid_plain = {1'b0, a[31:16]} + {1'b0, b[31:16]};
      mid_inc = {1'b0, a[31:16]} + {1'b0, b[31:16]} + 17'd1;
      mid = low[16] ? mid_inc : mid_plain;
      add_low = {mid[16] ? a[63:32] + 32'd1 : a[63:32], mid[15:0], low[15:0]};
    end
  endfunction

  reg                   job_open_reg;  // addresses of the next header loaded
  reg  [`VD_ADDR_W-1:0] sample_base_reg;
  reg  [`VD_ADDR_W-1:0] stat_addr_reg;
  reg  [          31:0] stride_reg;  // sample stride of the open job
  wire                  job_load;
  wire [`VD_ADDR_W-1:0] base;
  wire [`VD_ADDR_W-1:0] stat;
  wire [          31:0] stride;
  wire [          31:0] step;
  wire [`VD_ADDR_W-1:0] emb;
  wire [`VD_ADDR_W-1:0] sample_base_next;
  wire [`VD_ADDR_W-1:0] stat_next;

  assign job_load = !job_open_reg && next_valid_reg && ctx_taken[next_ctx_reg];
  assign base = sample_base_reg;
  assign stat = stat_addr_reg;
  assign stride = stride_reg;
  assign step = next_sample_end_reg ? stride : 32'd0;
  assign emb = add_low(base, {next_offset_reg[25:0], 6'd0});
  assign sample_base_next = add_low(base, step);
  assign stat_next = add_low(stat, 32'd4);

  // HEADERS AND ITEMS
  reg                    items_reg;
  reg  [  `VD_LEN_W-1:0] remaining_reg;
  reg                    weighted_reg;
  reg                    packed_reg;  // items come from the decoder
  reg                    job_last_reg;
  wire                   out_in_ready;
  wire                   item_go;
  wire                   item_last;
  wire                   push;
  wire [      OUT_W-1:0] header_word;
  wire [      OUT_W-1:0] item_word;
  wire                   key_valid;
  wire [  `VD_KEY_W-1:0] key;
  wire [`VD_IFLAG_W-1:0] key_flag;
  wire [`VD_IFLAG_W-1:0] weight_flag;

  assign header_go = !items_reg && next_valid_reg && out_in_ready && !abort && job_open_reg;
  assign key_valid = packed_reg ? dec_valid : id_valid;
  assign item_go = items_reg && out_in_ready && !abort && key_valid && (!weighted_reg || wt_valid);
  assign item_last = (remaining_reg == {{(`VD_LEN_W - 1) {1'b0}}, 1'b1});
  assign id_ready = item_go && !packed_reg;
  assign dec_ready = item_go && packed_reg;
  assign wt_ready = item_go && weighted_reg;
  assign push = header_go || item_go;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      items_reg    <= 1'b0;
      job_open_reg <= 1'b0;
    end else begin
      if (job_load) begin
        job_open_reg    <= 1'b1;
        sample_base_reg <= ctx_emb[next_ctx_reg*`VD_ADDR_W+:`VD_ADDR_W];
        stat_addr_reg   <= ctx_status[next_ctx_reg*`VD_ADDR_W+:`VD_ADDR_W];
        stride_reg      <= ctx_stride[next_ctx_reg*32+:32];
      end
      if (header_go) begin
        job_open_reg    <= !next_job_last_reg;
        sample_base_reg <= sample_base_next;
        stat_addr_reg   <= stat_next;
        items_reg       <= (next_count_reg != {`VD_LEN_W{1'b0}});
        remaining_reg   <= next_count_reg;
        weighted_reg    <= next_weighted_reg;
        packed_reg      <= next_packed_reg;
        item_fmt_reg    <= next_fmt_reg;
        item_frac_reg   <= next_frac_reg;
        job_last_reg    <= next_job_last_reg;
      end else if (item_go) begin
        remaining_reg <= remaining_reg - 1'b1;
        if (item_last) begin
          items_reg <= 1'b0;
        end
      end
    end
  end

  assign header_word = {
    next_job_last_reg && (next_count_reg == {`VD_LEN_W{1'b0}}),
    1'b1,
    next_bank_reg,
    next_table_reg,
    next_mode_reg,
    next_fmt_reg,
    next_frac_reg,
    next_beats_reg,
    next_elems_reg,
    next_cause_reg,
    next_count_reg,
    emb,
    stat,
    next_job_last_reg,
    {`VD_KEY_W{1'b0}},
    {`VD_WGT_W{1'b0}},
    {`VD_IFLAG_W{1'b0}}
  };

  // A weight's error response flags its item FETCH whatever the item's decoding.
  assign key = packed_reg ? dec_key : id_data;
  assign key_flag[`VD_IFLAG_FETCH] = packed_reg ? dec_flag[`VD_IFLAG_FETCH] : id_err;
  assign key_flag[`VD_IFLAG_BAD_IDS] = packed_reg && dec_flag[`VD_IFLAG_BAD_IDS];
  assign weight_flag[`VD_IFLAG_FETCH] = weighted_reg && wt_err;
  assign weight_flag[`VD_IFLAG_BAD_IDS] = 1'b0;

  assign item_word = {
    job_last_reg && item_last,
    1'b0,
    1'b0,
    {`VD_TBL_W{1'b0}},
    {`VD_MODE_W{1'b0}},
    item_fmt_reg,
    item_frac_reg,
    {`VD_BEATS_W{1'b0}},
    {`VD_ELEMS_W{1'b0}},
    {`VD_CAUSE_W{1'b0}},
    {`VD_LEN_W{1'b0}},
    {`VD_ADDR_W{1'b0}},
    {`VD_ADDR_W{1'b0}},
    1'b0,
    key,
    weighted_reg ? wt_data : {`VD_WGT_W{1'b0}},
    key_flag | weight_flag
  };

  // OUTPUT QUEUE
  wire                               out_valid;
  wire [                  OUT_W-1:0] out_data;
  wire                               out_job_end;
  // Only the flags of the queue are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(OUT_DEPTH + 1) - 1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  vd_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abort),
      .in_valid (push),
      .in_ready (out_in_ready),
      .in_data  (header_go ? header_word : item_word),
      .out_valid(out_valid),
      .out_ready(fq_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign {out_job_end, fq_hdr, fq_bank, fq_table, fq_mode, fq_fmt, fq_frac, fq_beats, fq_elems,
          fq_cause, fq_count, fq_emb_addr, fq_stat_addr, fq_job_last, fq_key, fq_weight,
          fq_flag} = out_data;
  assign fq_valid = out_valid;
  assign sent_valid = out_valid && fq_ready && out_job_end;
  assign idle = !next_valid_reg && !items_reg && !job_open_reg && !out_valid;

endmodule
