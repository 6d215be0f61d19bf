// Assertions for the fetcher: job handshake, bag stream and read ports.
`include "vd_defines.vh"

module vd_fetch_sva (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    abort,
    input wire                    idle,
    // the job handshake is checked on ready alone
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                    job_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                    job_ready,
    input wire                    fm_wr_valid,
    input wire                    fm_wr_bank,
    input wire [             2:0] rd_req_valid,
    input wire [             2:0] rd_req_ready,
    input wire [3*`VD_ADDR_W-1:0] rd_req_addr,
    input wire [         3*8-1:0] rd_req_len,
    input wire                    fq_valid,
    input wire                    fq_ready,
    input wire                    fq_hdr,
    input wire                    fq_bank,
    input wire [   `VD_TBL_W-1:0] fq_table,
    input wire [  `VD_MODE_W-1:0] fq_mode,
    input wire [   `VD_FMT_W-1:0] fq_fmt,
    input wire [  `VD_FRAC_W-1:0] fq_frac,
    input wire [ `VD_BEATS_W-1:0] fq_beats,
    input wire [ `VD_ELEMS_W-1:0] fq_elems,
    input wire [ `VD_CAUSE_W-1:0] fq_cause,
    input wire [   `VD_LEN_W-1:0] fq_count,
    input wire [  `VD_ADDR_W-1:0] fq_emb_addr,
    input wire [  `VD_ADDR_W-1:0] fq_stat_addr,
    input wire                    fq_job_last,
    input wire [   `VD_KEY_W-1:0] fq_key,
    input wire [   `VD_WGT_W-1:0] fq_weight,
    input wire [ `VD_IFLAG_W-1:0] fq_flag,
    input wire                    job_open_reg,
    input wire                    open_ctx_reg,
    input wire                    sent,
    input wire [             1:0] ctx_loaded,
    input wire [             1:0] ctx_validated,
    input wire [             1:0] ctx_taken,
    input wire [             1:0] ctx_bank,
    input wire                    check_done_ctx,  // the context the checker is on
    input wire                    off_valid,
    input wire                    bag_push,
    input wire                    bag_in_ready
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

  localparam [`VD_CAUSE_W-1:0] TABLE_CAUSES = (1 << `VD_CAUSE_BAD_LEN) |
      (1 << `VD_CAUSE_BAD_OFFSETS) | (1 << `VD_CAUSE_BAD_TABLE);
  localparam [`VD_CAUSE_W-1:0] FETCH_CAUSE = 1 << `VD_CAUSE_FETCH;
  localparam [`VD_CAUSE_W-1:0] IDS_CAUSE = 1 << `VD_CAUSE_BAD_IDS;

  wire fq_done = fq_valid && fq_ready;
  wire [`VD_CAUSE_W-1:0] offset_causes = fq_cause & TABLE_CAUSES;

  // JOB HANDSHAKE
  job_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) job_ready |-> !job_open_reg);

  job_no_unknown :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) !$isunknown({job_ready, idle}));

  feature_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      fm_wr_valid |-> !(ctx_loaded[0] && ctx_bank[0] == fm_wr_bank) &&
      !(ctx_loaded[1] && ctx_bank[1] == fm_wr_bank));

  // A context is handed to the emitter only while it holds a loaded job, and all three flags
  // clear together when its last bag is sent.
  context_taken_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) (ctx_taken & ~ctx_loaded) == 2'b00);

  // The emitter frees the open context only after the checker has finished it.
  context_sent_checked :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q || abort)
      sent |-> job_open_reg && ctx_validated[open_ctx_reg]);

  bag_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) bag_push |-> bag_in_ready);

  // The checker comes back to a checked context only once the other is checked, and that
  // context's next offsets are read only after it is freed, so no offset waits for it.
  checked_context_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q || abort)
      ctx_validated[check_done_ctx] |-> !off_valid);

  // BAG COUNTS
  // The checker must close a job at the last of the bags requested for it, because the offsets
  // stream holds exactly that many offsets and the next job's follow at once.
  reg [`VD_BAG_W:0] requested_reg[0:1];
  reg [`VD_BAG_W:0] closed_reg;

  always @(posedge clk) begin
    if (vd_fetch.peek_push) begin
      requested_reg[vd_fetch.peek_ctx_reg] <= vd_fetch.bags_reg;
    end
    if (!rst_n || abort) begin
      closed_reg <= '0;
    end else if (vd_fetch.u_check.bag_pop) begin
      closed_reg <= vd_fetch.u_check.job_last ? '0 : closed_reg + 1'b1;
    end
  end

  job_closed_at_count :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q || abort)
      vd_fetch.u_check.bag_pop |-> vd_fetch.u_check.job_last ==
      (closed_reg == requested_reg[vd_fetch.u_check.val_ctx_reg] - 1'b1));

  // BAG STREAM
  fq_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      fq_valid && !fq_ready && !abort |=> fq_valid &&
      $stable(
      {fq_hdr, fq_bank, fq_table, fq_mode, fq_fmt, fq_frac, fq_beats, fq_elems, fq_cause,
               fq_count, fq_emb_addr, fq_stat_addr, fq_job_last, fq_key, fq_weight, fq_flag}
  ));

  fq_no_unknown :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) !$isunknown(fq_valid));

  fq_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) fq_valid |-> !$isunknown(
      {fq_hdr, fq_cause, fq_count, fq_job_last, fq_flag}
  ));

  // A header carries the causes of validation alone, and BAD_IDS only after the length checks.
  header_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      fq_valid && fq_hdr |-> fq_count <= `VD_MAX_BAG_LEN &&
      (fq_cause == '0 || fq_count == '0) &&
      (fq_cause & ~(TABLE_CAUSES | FETCH_CAUSE | IDS_CAUSE)) == '0 &&
      !(offset_causes != '0 && (fq_cause & FETCH_CAUSE) != '0) &&
      !(fq_cause[`VD_CAUSE_BAD_LEN] && fq_cause[`VD_CAUSE_BAD_OFFSETS]) &&
      !(fq_cause[`VD_CAUSE_BAD_IDS] && (fq_cause[`VD_CAUSE_FETCH] ||
      fq_cause[`VD_CAUSE_BAD_OFFSETS] || fq_cause[`VD_CAUSE_BAD_LEN])) &&
      fq_emb_addr[5:0] == 6'd0);

  // Exactly fq_count items follow each header.
  reg [ `VD_LEN_W-1:0] items_left_reg;
  reg                  weighted_reg;
  reg [ `VD_FMT_W-1:0] bag_fmt_reg;
  reg [`VD_FRAC_W-1:0] bag_frac_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      items_left_reg <= '0;
      weighted_reg   <= 1'b0;
    end else if (fq_done && fq_hdr) begin
      items_left_reg <= fq_count;
      weighted_reg   <= fq_mode == `VD_MODE_WSUM;
      bag_fmt_reg    <= fq_fmt;
      bag_frac_reg   <= fq_frac;
    end else if (fq_done) begin
      items_left_reg <= items_left_reg - 1'b1;
    end
  end

  header_after_items :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q || abort)
      fq_valid && fq_hdr |-> items_left_reg == '0);

  item_after_header :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q || abort)
      fq_valid && !fq_hdr |-> items_left_reg != '0);

  item_format_of_bag :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q || abort)
      fq_valid && !fq_hdr |-> fq_fmt == bag_fmt_reg && fq_frac == bag_frac_reg);

  header_elements_known :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) fq_valid && fq_hdr |-> !$isunknown(
      {fq_fmt, fq_frac, fq_elems}
  ));

  weight_only_weighted :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q || abort)
      fq_valid && !fq_hdr && !weighted_reg |-> fq_weight == '0);

  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      idle |-> !fq_valid && rd_req_valid == 3'b000 && !job_open_reg);

  // READ PORTS
  genvar port;
  generate
    // Sampled functions take the slices directly, because Verilator mixes up generate-local
    // wires inside them.
    for (port = 0; port < 3; port = port + 1) begin : g_port
      // only the offset within a 4 KB page is checked
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`VD_ADDR_W-1:0] addr = rd_req_addr[port*`VD_ADDR_W+:`VD_ADDR_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [7:0] len = rd_req_len[port*8+:8];

      req_held :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
          rd_req_valid[port] && !rd_req_ready[port] |=>
          rd_req_valid[port] && $stable(
          rd_req_addr[port*`VD_ADDR_W+:`VD_ADDR_W]
      ) && $stable(
          rd_req_len[port*8+:8]
      ));

      req_shape :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
          rd_req_valid[port] |-> addr[4:0] == 5'd0 && len <= 8'd31 &&
          {1'b0, addr[11:5]} + {1'b0, len} < 9'd128);

      req_no_unknown :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_q) !$isunknown(
          rd_req_valid[port]
      ));
    end
  endgenerate

  // PRECOMPUTED VALUES
  wire [31:0] header_stride = vd_fetch.u_emit.next_ctx_reg ?
      vd_fetch.u_emit.ctx_stride[63:32] : vd_fetch.u_emit.ctx_stride[31:0];

  stride_late :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      vd_fetch.u_emit.header_go |-> vd_fetch.u_emit.stride_reg == header_stride);

  bags_product_late :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      vd_fetch.peek_state_reg == vd_fetch.PEEK_COUNT |->
      {3'd0, vd_fetch.bags_low_reg} + {vd_fetch.bags_high_reg, 4'd0} ==
      vd_fetch.job_samples * vd_fetch.job_features);

  length_low_late :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      vd_fetch.u_check.pair_valid_reg |-> vd_fetch.u_check.pair_low_diff_reg ==
      {1'b0, vd_fetch.u_check.pair_high_reg[15:0]} - {1'b0, vd_fetch.u_check.pair_low_reg[15:0]});

  length_late :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      vd_fetch.u_check.pair_valid_reg |=> vd_fetch.u_check.cause_length_reg ==
      $past(
      vd_fetch.u_check.pair_high_reg - vd_fetch.u_check.pair_low_reg
  ));

  // COVER POINTS
  c_bag_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_fetch.u_bag_fifo.in_ready);

  c_emit_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_fetch.u_emit.u_out_fifo.in_ready);

  c_offset_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_fetch.u_offsets.u_queue.in_ready);

  c_id_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_fetch.u_ids.u_queue.in_ready);

  c_weight_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_fetch.u_weights.u_queue.in_ready);

  c_offset_ranges_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_fetch.u_offsets.u_range_fifo.in_ready);

  c_id_ranges_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_fetch.u_ids.u_range_fifo.in_ready);

  c_weight_ranges_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_fetch.u_weights.u_range_fifo.in_ready);

  // A packed bag's range after a gap or behind the last beat read starts a new run.
  c_packed_run_gap :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
      vd_fetch.u_ids.run_start && vd_fetch.u_ids.bound_packed_reg && vd_fetch.u_ids.same_job &&
      vd_fetch.u_ids.bound_first_reg > vd_fetch.u_ids.run_after_reg);

  c_packed_run_back :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
      vd_fetch.u_ids.run_start && vd_fetch.u_ids.bound_packed_reg && vd_fetch.u_ids.same_job &&
      vd_fetch.u_ids.bound_first_reg < vd_fetch.u_ids.run_end_reg);

  c_packed_share :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
      vd_fetch.u_ids.absorb && vd_fetch.u_ids.bound_packed_reg && vd_fetch.u_ids.share);

  c_packed_abut :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
      vd_fetch.u_ids.absorb && vd_fetch.u_ids.bound_packed_reg && vd_fetch.u_ids.abut);

  c_id_elements_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_fetch.u_ids.u_elem_fifo.in_ready);

endmodule

bind vd_fetch vd_fetch_sva u_sva (.*);
