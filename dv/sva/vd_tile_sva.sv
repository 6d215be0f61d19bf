// Checker for the interaction tile's buffers, handshakes and result order.
module vd_tile_sva #(
    parameter int TILE_DIM      = 16,
    parameter int FEATURE_BANKS = 4,
    parameter int RING_W        = $clog2(64 * TILE_DIM),
    parameter int BANK_W        = $clog2(FEATURE_BANKS),
    parameter int RING_COPIES   = 8
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              abort,
    input logic                              idle,
    input logic                              tj_valid,
    input logic                              tj_ready,
    input logic [                       5:0] tj_features,
    input logic [                       3:0] tj_r0,
    input logic [                       8:0] tj_cols,
    input logic [                      15:0] tj_samples,
    input logic                              fe_valid,
    input logic                              fe_ready,
    input logic [                     255:0] fe_data,
    input logic                              fe_first,
    input logic                              fe_last,
    input logic                              dn_valid,
    input logic                              dn_release,
    input logic                              wl_valid,
    input logic                              wl_ready,
    input logic                              wt_valid,
    input logic                              wt_done,
    input logic                              tr_valid,
    input logic                              tr_ready,
    input logic [                     255:0] tr_data,
    input logic [                       3:0] tr_count,
    input logic                              tr_proj,
    input logic                              tr_sample_last,
    input logic [                      31:0] tr_status,
    input logic                              evt_tile_stall,
    input logic [         FEATURE_BANKS-1:0] bank_full,
    input logic [                BANK_W-1:0] bank_write_sel,
    input logic [                BANK_W-1:0] bank_read_sel,
    input logic                              sample_release,
    input logic [         FEATURE_BANKS-1:0] dense_full,
    input logic [                BANK_W-1:0] dense_write_sel,
    input logic                              bank_read,
    input logic                              weights_reading,
    input logic                              weights_ready,
    input logic                              proj_read,
    input logic                              cap_valid,
    input logic                              flush,
    input logic                              ring_full,
    input logic                              projection_waits,
    input logic                              draining,
    input logic                              drain_start,
    input logic                              drain_active,
    input logic [      $clog2(TILE_DIM)-1:0] drain_row,
    input logic                              capture_waiting,
    // copies past the first are compared by the wrappers' checkers
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [         8*RING_COPIES-1:0] ring_even_lanes,
    input logic [RING_COPIES*(RING_W-1)-1:0] ring_even_word,
    input logic [         8*RING_COPIES-1:0] ring_odd_lanes,
    input logic [RING_COPIES*(RING_W-1)-1:0] ring_odd_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              ring_read,
    input logic [                RING_W-1:0] ring_read_addr
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // FEATURE BANK OWNERSHIP
  initial begin
    if (FEATURE_BANKS < 2) $error("FEATURE_BANKS is %0d, at least 2 are needed", FEATURE_BANKS);
  end

  // Full banks, expected from the two ring pointers: the run from the read pointer up to the
  // write pointer, or every bank when the pointers meet on a full bank.
  function automatic logic [FEATURE_BANKS-1:0] ring_span(int write_sel, int read_sel,
                                                         logic all_full);
    logic [FEATURE_BANKS-1:0] span;
    int count;
    span  = '0;
    count = (write_sel - read_sel + FEATURE_BANKS) % FEATURE_BANKS;
    if (all_full) count = FEATURE_BANKS;
    for (int n = 0; n < count; n++) span[(read_sel+n)%FEATURE_BANKS] = 1'b1;
    return span;
  endfunction

  a_pointers_in_range :
  assert property (int'(bank_write_sel) < FEATURE_BANKS && int'(bank_read_sel) < FEATURE_BANKS);

  a_ring_order :
  assert property (bank_full == ring_span(
      int'(bank_write_sel),
      int'(bank_read_sel),
      bank_full[bank_read_sel] && bank_write_sel == bank_read_sel
  ));

  a_write_owns_bank :
  assert property (fe_valid && fe_ready |-> !bank_full[bank_write_sel]);

  a_read_owns_bank :
  assert property (bank_read |-> bank_full[bank_read_sel]);

  a_banks_apart :
  assert property (fe_valid && fe_ready && bank_read |-> bank_write_sel != bank_read_sel);

  // A feature beat reaches its bank a cycle after it is taken
  a_bank_late_write_apart :
  assert property ($past(
      fe_valid && fe_ready
  ) && bank_read |-> $past(
      bank_write_sel
  ) != bank_read_sel);

  // A bank leaves the scheduler only by its release, so retirement never writes a bank in use.
  a_read_bank_kept :
  assert property (bank_full[bank_read_sel] && !sample_release && !abort |=> $stable(
      bank_read_sel
  ) && bank_full[bank_read_sel]);

  a_release_of_full_bank :
  assert property (sample_release && !abort |-> bank_full[bank_read_sel]);

  a_ready_unless_full :
  assert property (fe_valid && !fe_ready && !abort && tj_ready == 1'b0 |-> &bank_full);

  a_stall_event :
  assert property (evt_tile_stall |-> fe_valid && !fe_ready && bank_full[bank_write_sel]);

  a_stall_counted :
  assert property (fe_valid && !fe_ready && !abort && !tj_ready |-> evt_tile_stall);

  // DENSE BUFFER
  a_dense_no_overflow :
  assert property (dn_valid && !abort |-> !dense_full[dense_write_sel]);

  a_release_of_full :
  assert property (dn_release |-> $past(dense_full) != '0);

  // WEIGHT SCRATCHPAD
  a_no_load_while_reading :
  assert property (wt_valid |-> !weights_reading);

  a_request_after_reads :
  assert property (wl_valid |-> !weights_reading && !weights_ready);

  a_projection_has_weights :
  assert property (proj_read |-> weights_ready);

  // DRAIN AND RING
  a_one_capture_in_flight :
  assert property (cap_valid |=> !cap_valid [* 60]);

  // The ring banks take their first request copy here, the wrappers' checkers holding the rest
  wire ring_even_write = ring_even_lanes[7:0] != 8'd0;
  wire ring_odd_write = ring_odd_lanes[7:0] != 8'd0;

  a_ring_no_collision_even :
  assert property (ring_even_write && ring_read && !ring_read_addr[0] |->
      ring_even_word[RING_W-2:0] != ring_read_addr[RING_W-1:1]);

  a_ring_no_collision_odd :
  assert property (ring_odd_write && ring_read && ring_read_addr[0] |->
      ring_odd_word[RING_W-2:0] != ring_read_addr[RING_W-1:1]);

  // A drain that outlives the next capture must read each shadow row before the new capture
  // token reaches that row, TILE_DIM + 4 + row cycles after the capture leaves the scheduler.
  int   since_capture;
  logic drain_overtaken;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      since_capture   <= 0;
      drain_overtaken <= 1'b0;
    end else begin
      since_capture <= cap_valid ? 0 : since_capture + 1;
      if (drain_start) drain_overtaken <= 1'b0;
      else if (cap_valid && drain_active) drain_overtaken <= 1'b1;
    end
  end

  a_drain_before_recapture :
  assert property (drain_active && drain_overtaken |->
      since_capture <= TILE_DIM + 4 + int'(drain_row));

  a_one_capture_waiting :
  assert property (cap_valid |-> !capture_waiting);

  // RESULT HANDSHAKE
  a_tr_no_x :
  assert property (!$isunknown(
      tr_valid
  ) && (tr_valid -> !$isunknown(
      {tr_count, tr_proj, tr_sample_last, tr_status}
  )));

  a_tr_held :
  assert property (tr_valid && !tr_ready && !abort |=> tr_valid);

  a_tr_stable :
  assert property (tr_valid && !tr_ready && !abort |=> $stable(
      {tr_data, tr_count, tr_proj, tr_sample_last, tr_status}
  ));

  a_tr_count :
  assert property (tr_valid |-> tr_count >= 4'd1 && tr_count <= 4'd8);

  a_tr_status_bits :
  assert property (tr_valid |-> (tr_status & ~32'h0000_0110) == 32'd0);

  // RESULT ORDER
  // A sample is its triangle and then its projection, and only a section's last beat is partial.
  logic prev_valid;
  logic prev_proj;
  logic prev_last;
  logic prev_partial;
  logic [31:0] prev_status;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      prev_valid <= 1'b0;
    end else if (tr_valid && tr_ready) begin
      prev_valid   <= 1'b1;
      prev_proj    <= tr_proj;
      prev_last    <= tr_sample_last;
      prev_partial <= (tr_count != 4'd8);
      prev_status  <= tr_status;
    end
  end

  a_sample_starts_with_gram :
  assert property (tr_valid && prev_valid && prev_last && !abort |-> !tr_proj);

  a_projection_runs_to_end :
  assert property (tr_valid && prev_valid && prev_proj && !prev_last && !abort |-> tr_proj);

  a_partial_ends_section :
  assert property (tr_valid && prev_valid && prev_partial && !prev_last && !abort |->
      !prev_proj && tr_proj);

  a_status_per_sample :
  assert property (tr_valid && prev_valid && !prev_last && !abort |-> tr_status == prev_status);

  // INPUT HANDSHAKES
  // A source may drop its offer in the abort cycle, as every unit does.
  a_tj_held :
  assert property (tj_valid && !tj_ready && !abort |=> abort || (tj_valid && $stable(
      {tj_features, tj_r0, tj_cols, tj_samples}
  )));

  a_fe_held :
  assert property (fe_valid && !fe_ready && !abort |=> abort || (fe_valid && $stable(
      {fe_data, fe_first, fe_last}
  )));

  a_wl_held :
  assert property (wl_valid && !wl_ready && !abort |=> abort || wl_valid);

  a_done_alone :
  assert property (wt_done |-> !wt_valid);

  // COVER
  c_all_banks_full :
  cover property (fe_valid && &bank_full);

  c_dense_all_full :
  cover property (&dense_full);

  c_load_waits_for_reads :
  cover property (weights_reading && !weights_ready && !wl_valid);

  c_ring_full :
  cover property (ring_full);

  c_projection_waits :
  cover property (projection_waits);

  c_back_to_back_capture :
  cover property (cap_valid && !$past(flush));

  // Hit counts of the cover points, which the testbench requires per case.
  int ring_full_hits;
  int projection_wait_hits;
  int back_to_back_hits;
  int all_full_hits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_full_hits       <= 0;
      projection_wait_hits <= 0;
      back_to_back_hits    <= 0;
      all_full_hits        <= 0;
    end else begin
      if (ring_full) ring_full_hits <= ring_full_hits + 1;
      if (projection_waits) projection_wait_hits <= projection_wait_hits + 1;
      if (cap_valid && !$past(flush)) back_to_back_hits <= back_to_back_hits + 1;
      if (fe_valid && &bank_full) all_full_hits <= all_full_hits + 1;
    end
  end

  // ABORT
  a_abort_empties :
  assert property (abort |=> idle);

  a_idle_quiet :
  assert property (idle |-> !tr_valid && !draining && !wl_valid);

  // COVER POINTS
  c_descriptor_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) !vd_tile.u_out.desc_in_ready);

  c_beat_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) !vd_tile.u_out.beat_in_ready);

  c_result_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) tr_valid && !tr_ready);

endmodule

bind vd_tile vd_tile_sva #(
    .TILE_DIM(TILE_DIM),
    .FEATURE_BANKS(FEATURE_BANKS)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .abort(abort),
    .idle(idle),
    .tj_valid(tj_valid),
    .tj_ready(tj_ready),
    .tj_features(tj_features),
    .tj_r0(tj_r0),
    .tj_cols(tj_cols),
    .tj_samples(tj_samples),
    .fe_valid(fe_valid),
    .fe_ready(fe_ready),
    .fe_data(fe_data),
    .fe_first(fe_first),
    .fe_last(fe_last),
    .dn_valid(dn_valid),
    .dn_release(dn_release),
    .wl_valid(wl_valid),
    .wl_ready(wl_ready),
    .wt_valid(wt_valid),
    .wt_done(wt_done),
    .tr_valid(tr_valid),
    .tr_ready(tr_ready),
    .tr_data(tr_data),
    .tr_count(tr_count),
    .tr_proj(tr_proj),
    .tr_sample_last(tr_sample_last),
    .tr_status(tr_status),
    .evt_tile_stall(evt_tile_stall),
    .bank_full(bank_full),
    .bank_write_sel(bank_write_sel),
    .bank_read_sel(bank_read_sel),
    .sample_release(sample_release),
    .dense_full(dense_full),
    .dense_write_sel(u_fbuf.dense_write_reg),
    .bank_read(u_fbuf.rd_bank_req_reg),
    .weights_reading(weights_reading),
    .weights_ready(weights_ready),
    .proj_read(w_valid),
    .cap_valid(cap_valid),
    .flush(u_ctrl.flush),
    .ring_full(u_ctrl.next_ready && u_ctrl.passes_left_reg && !u_ctrl.space_ok),
    .projection_waits(u_ctrl.next_ready && u_ctrl.passes_left_reg && u_ctrl.pos_proj_reg &&
                      !weights_ready),
    .draining(draining),
    .drain_start(u_out.wait_done),
    .drain_active(u_out.drain_active_reg),
    .drain_row(u_out.drain_row),
    .capture_waiting(u_out.wait_active_reg),
    .ring_even_lanes(u_out.g_bank[0].wr_lanes_reg),
    .ring_even_word(u_out.g_bank[0].wr_addr_reg),
    .ring_odd_lanes(u_out.g_bank[1].wr_lanes_reg),
    .ring_odd_word(u_out.g_bank[1].wr_addr_reg),
    .ring_read(u_out.read_issue),
    .ring_read_addr(u_out.ring_read_addr)
);
