// Checker for the interaction path's job queue, feature tap and tile handshakes.
module vd_inter_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         abort,
    input logic         idle,
    input logic         ij_valid,
    input logic         ij_ready,
    input logic         wq_valid,
    input logic         wq_ready,
    input logic         ww_valid,
    input logic         ww_ready,
    input logic         tj_valid,
    input logic         tj_ready,
    input logic [  5:0] tj_features,
    input logic [  3:0] tj_r0,
    input logic         tj_diag,
    input logic         tj_project,
    input logic [  8:0] tj_cols,
    input logic [ 15:0] tj_samples,
    input logic         fe_valid,
    input logic         fe_ready,
    input logic         dn_valid,
    input logic         wl_valid,
    input logic         wl_ready,
    input logic         wt_valid,
    input logic         tr_valid,
    input logic         tr_ready,
    input logic [255:0] tr_data,
    input logic [  3:0] tr_count,
    input logic         tr_proj,
    input logic         tr_sample_last,
    // only FETCH and PROJ_ERR of the tile's word are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ 31:0] tr_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         iw_valid,
    input logic         iw_ready,
    input logic [255:0] iw_data,
    input logic [ 63:0] iw_addr,
    input logic         iw_last,
    input logic         iw_job_last,
    input logic [  1:0] out_ptr_reg,
    input logic [  1:0] tj_ptr_reg,
    input logic [  1:0] dn_ptr_reg,
    input logic [  1:0] wt_ptr_reg,
    input logic [  1:0] queued,
    input logic         is_inter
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

  default clocking cb @(posedge clk);
  endclocking

  // JOB QUEUE
  // Every consumer is at or ahead of the output side, which frees entries.
  a_queue_bound :
  assert property (disable iff (!rst_n || !rst_q) queued <= 2'd2);

  a_consumers_ahead :
  assert property (disable iff (!rst_n || !rst_q)
      ((tj_ptr_reg - out_ptr_reg) <= queued) && ((dn_ptr_reg - out_ptr_reg) <= queued) &&
      ((wt_ptr_reg - out_ptr_reg) <= queued));

  a_ij_room :
  assert property (disable iff (!rst_n || !rst_q) ij_valid && ij_ready |-> queued != 2'd2);

  // FEATURE TAP
  // The writer and the tile take an interaction beat in the same cycle, or neither does.
  a_tap_joint :
  assert property (disable iff (!rst_n || !rst_q)
      wq_valid && wq_ready |-> ww_valid && ww_ready && (!is_inter || (fe_valid && fe_ready)));

  a_tap_only_together :
  assert property (disable iff (!rst_n || !rst_q)
      (ww_valid && ww_ready) || (fe_valid && fe_ready) |-> wq_valid && wq_ready);

  a_tap_plain_jobs :
  assert property (disable iff (!rst_n || !rst_q) fe_valid |-> is_inter);

  // TILE HANDSHAKES
  a_tj_held :
  assert property (disable iff (!rst_n || !rst_q) tj_valid && !tj_ready && !abort |=> tj_valid && $stable(
      {tj_features, tj_r0, tj_diag, tj_project, tj_cols, tj_samples}
  ));

  a_tj_fields :
  assert property (disable iff (!rst_n || !rst_q)
      tj_valid |-> tj_features >= 6'd1 && tj_features <= 6'd31 && tj_r0 >= 4'd1 && tj_r0 <= 4'd8);

  // an offered result or weight load request stays offered and unchanged
  a_tr_held :
  assert property (disable iff (!rst_n || !rst_q) tr_valid && !tr_ready && !abort |=> tr_valid && $stable(
      {tr_data, tr_count, tr_proj, tr_sample_last, tr_status[8], tr_status[4]}
  ));

  a_tr_count :
  assert property (disable iff (!rst_n || !rst_q) tr_valid |-> tr_count >= 4'd1 && tr_count <= 4'd8);

  a_wl_held :
  assert property (disable iff (!rst_n || !rst_q) wl_valid && !wl_ready && !abort |=> wl_valid);

  // Results are packed, so only the last beat of the triangle or of the projection is short.
  logic short_pending;
  logic short_proj;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      short_pending <= 1'b0;
    end else if (tr_valid && tr_ready) begin
      assert (!rst_q || !short_pending || tr_proj != short_proj)
      else $error("vd_inter_sva: a result beat of %0d values in the middle of a section", tr_count);
      short_pending <= (tr_count != 4'd8) && !tr_sample_last;
      short_proj    <= tr_proj;
    end
  end

  // WRITER
  a_iw_held :
  assert property (disable iff (!rst_n || !rst_q) iw_valid && !iw_ready && !abort |=> iw_valid && $stable(
      {iw_data, iw_addr, iw_last, iw_job_last}
  ));

  a_job_last_ends_burst :
  assert property (disable iff (!rst_n || !rst_q) iw_valid && iw_job_last |-> iw_last);

  // ABORT AND IDLE
  a_abort_quiet :
  assert property (disable iff (!rst_n || !rst_q)
      abort |=> !iw_valid && !dn_valid && !wt_valid && !tj_valid && !tr_ready && !wl_ready);

  a_idle_quiet :
  assert property (disable iff (!rst_n || !rst_q)
      idle |-> !iw_valid && !dn_valid && !wt_valid && !tj_valid && !fe_valid && queued == 2'd0);

  a_no_x :
  assert property (disable iff (!rst_n || !rst_q) !$isunknown(
      {
        ij_ready,
        wq_ready,
        ww_valid,
        fe_valid,
        tj_valid,
        dn_valid,
        wl_ready,
        wt_valid,
        tr_ready,
        iw_valid,
        idle
      }
  ));

  // COVER POINTS
  c_two_jobs_held :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) vd_inter.queued == 2);

  c_weights_skipped :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) vd_inter.wt_skip);

endmodule

bind vd_inter vd_inter_sva u_sva (.*);
