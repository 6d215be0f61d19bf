// Context flags and bags in flight of the unchanged fetcher, for mutant 52.
`include "vd_defines.vh"

module m52_check (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     abort,
    input wire                     job_valid,
    input wire                     job_bank,
    input wire [    `VD_JOB_W-1:0] job_data,
    input wire                     fm_wr_valid,
    input wire                     fm_wr_bank,
    input wire [   `VD_FEAT_W-1:0] fm_wr_index,
    input wire [     `VD_FM_W-1:0] fm_wr_data,
    input wire [              2:0] rd_req_ready,
    input wire [              2:0] rd_resp_valid,
    input wire [`VD_BUSDATA_W-1:0] rd_resp_data,
    input wire                     rd_resp_err,
    input wire                     rd_resp_last,
    input wire                     fq_ready
);

  // UNCHANGED FETCHER
  vd_fetch dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .idle         (),
      .job_valid    (job_valid),
      .job_ready    (),
      .job_bank     (job_bank),
      .job_data     (job_data),
      .fm_wr_valid  (fm_wr_valid),
      .fm_wr_bank   (fm_wr_bank),
      .fm_wr_index  (fm_wr_index),
      .fm_wr_data   (fm_wr_data),
      .rd_req_valid (),
      .rd_req_ready (rd_req_ready),
      .rd_req_addr  (),
      .rd_req_len   (),
      .rd_resp_valid(rd_resp_valid),
      .rd_resp_data (rd_resp_data),
      .rd_resp_err  (rd_resp_err),
      .rd_resp_last (rd_resp_last),
      .fq_valid     (),
      .fq_ready     (fq_ready),
      .fq_hdr       (),
      .fq_bank      (),
      .fq_table     (),
      .fq_mode      (),
      .fq_beats     (),
      .fq_cause     (),
      .fq_count     (),
      .fq_emb_addr  (),
      .fq_stat_addr (),
      .fq_job_last  (),
      .fq_key       (),
      .fq_weight    (),
      .fq_flag      ()
  );

  // RESET AND JOB SHAPE
  reg reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire [15:0] job_samples = job_data[`VD_JOB_SAMPLES];
  wire [ 6:0] job_features = job_data[`VD_JOB_FEATURES];

  always @(*) begin
    if (!reset_seen) begin
      assume (!rst_n);
    end
    if (job_valid) begin
      assume (job_samples != 16'd0);
      assume (job_features != 7'd0 && job_features <= 7'd64);
    end
  end

  // CONTEXTS
  wire [1:0] loaded = dut.ctx_loaded;
  wire [1:0] validated = dut.ctx_validated;
  wire [1:0] taken = dut.ctx_taken;
  wire [1:0] ready = loaded & ~validated;
  wire check_ctx = dut.u_check.val_ctx_reg;
  wire peek_ctx = dut.peek_ctx_reg;
  wire held = dut.peek_state_reg == dut.PEEK_HELD;
  wire next_peek_ctx = held ? !peek_ctx : peek_ctx;
  wire [1:0] ready_count = {1'b0, ready[0]} + {1'b0, ready[1]};

  always @(*) begin
    if (reset_seen) begin
      // abort
      if (dut.u_offsets.abort_reg) begin
        assert (dut.aborting_reg);
      end
      if (dut.aborting_reg) begin
        assert (dut.peek_state_reg == dut.PEEK_IDLE && loaded == 2'b00 && !dut.job_open_reg);
        assert (dut.u_check.first_reg && !peek_ctx && !check_ctx);
      end

      // context flags
      assert ((validated & ~loaded) == 2'b00);
      assert ((taken & ~loaded) == 2'b00);
      assert (taken == (dut.job_open_reg ? (dut.open_ctx_reg ? 2'b10 : 2'b01) : 2'b00));
      if (dut.peek_state_reg == dut.PEEK_COUNT || dut.peek_state_reg == dut.PEEK_PUSH) begin
        assert (!loaded[peek_ctx]);
      end
      if (held) begin
        assert (loaded[peek_ctx] && !taken[peek_ctx]);
      end

      // order of the contexts
      if (ready_count == 2'd1) begin
        assert (ready[check_ctx]);
      end
      assert ((next_peek_ctx == check_ctx) == (ready_count != 2'd1));
      if (!ready[check_ctx]) begin
        assert (dut.u_check.first_reg);
      end
    end
  end

  // BAGS IN FLIGHT
  // Oldest first: the emitter's next bag, the bag queue, the checker's two compare stages and
  // the checker's own context. Each bag after a job's last bag belongs to the other context.
  localparam BAG_DEPTH = 64;

  wire [6:0] bag_count = dut.u_bag_fifo.count_reg;
  wire [5:0] bag_rd = dut.u_bag_fifo.rd_ptr_reg;
  wire [5:0] bag_wr = dut.u_bag_fifo.wr_ptr_reg;
  wire emit_open = dut.u_emit.job_open_reg;
  wire emit_marker = dut.u_emit.items_reg && dut.u_emit.job_last_reg;
  wire [1:0] out_count = dut.u_emit.u_out_fifo.count_reg;
  wire out_rd = dut.u_emit.u_out_fifo.rd_ptr_reg;
  wire out_wr = dut.u_emit.u_out_fifo.wr_ptr_reg;
  wire out_end_head = dut.u_emit.u_out_fifo.g_slice[0].mem[out_rd][254];  // job end flag
  wire out_end_tail = dut.u_emit.u_out_fifo.g_slice[0].mem[!out_rd][254];
  wire [1:0] out_markers = {1'b0, out_count >= 2'd1 && out_end_head} +
      {1'b0, out_count == 2'd2 && out_end_tail};
  wire any_emit_marker = emit_marker || out_markers != 2'd0;
  wire chain_start = (emit_open || (dut.job_open_reg && !any_emit_marker)) ?
      dut.open_ctx_reg : peek_ctx;

  wire next_valid = dut.u_emit.next_valid_reg;
  wire next_last = dut.u_emit.next_job_last_reg;
  wire next_ctx = dut.u_emit.next_ctx_reg;
  wire after_next = (next_valid && next_last) ? !chain_start : chain_start;

  wire [BAG_DEPTH:0] entry_ctx_expected;
  wire [BAG_DEPTH-1:0] entry_ok;
  wire [7:0] entry_markers[0:BAG_DEPTH][0:1];

  assign entry_ctx_expected[0] = after_next;
  assign entry_markers[0][0]   = 8'd0;
  assign entry_markers[0][1]   = 8'd0;

  genvar k;
  generate
    for (k = 0; k < BAG_DEPTH; k = k + 1) begin : g_entry
      wire [5:0] slot = bag_rd + k[5:0];
      // The bag queue is wider than one flop array, so its words span two slices.
      wire [80:0] entry = {
        dut.u_bag_fifo.g_slice[1].mem[slot], dut.u_bag_fifo.g_slice[0].mem[slot]
      };
      wire valid = k < bag_count;
      wire last = entry[29];  // job_last
      wire ctx = entry[80];  // bag context
      assign entry_ok[k] = !valid || (ctx == entry_ctx_expected[k]);
      assign entry_ctx_expected[k+1] = (valid && last) ? !entry_ctx_expected[k] :
          entry_ctx_expected[k];
      assign entry_markers[k+1][0] = entry_markers[k][0] + {7'd0, valid && last && !ctx};
      assign entry_markers[k+1][1] = entry_markers[k][1] + {7'd0, valid && last && ctx};
    end
  endgenerate

  wire after_queue = entry_ctx_expected[BAG_DEPTH];
  wire cause_valid = dut.u_check.cause_valid_reg;
  wire cause_last = dut.u_check.cause_job_last_reg;
  wire cause_ctx = dut.u_check.cause_ctx_reg;
  wire after_cause = (cause_valid && cause_last) ? !after_queue : after_queue;
  wire pair_valid = dut.u_check.pair_valid_reg;
  wire pair_last = dut.u_check.pair_job_last_reg;
  wire pair_ctx = dut.u_check.pair_ctx_reg;
  wire after_pair = (pair_valid && pair_last) ? !after_cause : after_cause;

  function [7:0] markers_of(input c);
    markers_of = entry_markers[BAG_DEPTH][c] +
        {7'd0, next_valid && next_last && next_ctx == c} +
        {7'd0, cause_valid && cause_last && cause_ctx == c} +
        {7'd0, pair_valid && pair_last && pair_ctx == c} +
        ((dut.open_ctx_reg == c) ? {7'd0, emit_marker} + {6'd0, out_markers} : 8'd0);
  endfunction

  always @(*) begin
    if (reset_seen) begin
      // the emitter frees a context only once its check is done
      if (dut.sent) begin
        assert (dut.job_open_reg && validated[dut.open_ctx_reg]);
      end

      // queues
      assert (bag_count <= 7'd64 && out_count <= 2'd2);
      assert (bag_wr == bag_rd + bag_count[5:0]);
      assert (out_wr == (out_rd ^ (out_count == 2'd1)));
      assert ({1'b0, bag_count} + {7'd0, pair_valid} + {7'd0, cause_valid} <= 8'd64);

      // order of the bags
      if (emit_open) begin
        assert (dut.job_open_reg && !any_emit_marker);
      end
      if (any_emit_marker) begin
        assert (dut.job_open_reg);
      end
      if (dut.job_open_reg) begin
        assert (dut.open_ctx_reg == !peek_ctx);
      end
      if (next_valid) begin
        assert (next_ctx == chain_start);
      end
      assert (&entry_ok);
      if (cause_valid) begin
        assert (cause_ctx == after_queue);
      end
      if (pair_valid) begin
        assert (pair_ctx == after_cause);
      end
      assert (check_ctx == after_pair);

      // one last bag in flight for each checked context
      assert (markers_of(0) == {7'd0, validated[0]});
      assert (markers_of(1) == {7'd0, validated[1]});
    end
  end

endmodule
