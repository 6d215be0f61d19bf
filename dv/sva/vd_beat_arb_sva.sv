// Checkers for the beat arbiter's three handshakes and its fairness.
module vd_beat_arb_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         abort,
    input logic         wb_valid,
    input logic         wb_ready,
    input logic [  5:0] wb_slot,
    input logic [  2:0] wb_gen,
    input logic [  2:0] wb_beat,
    input logic [511:0] wb_data,
    input logic [  7:0] wb_weight,
    input logic [  1:0] wb_mode,
    input logic [  1:0] wb_fmt,
    input logic [  4:0] wb_frac,
    input logic [ 31:0] wb_qhdr,
    input logic [  8:0] wb_cause,
    input logic         wb_last,
    input logic         hb_valid,
    input logic         hb_ready,
    input logic [  5:0] hb_slot,
    input logic [  2:0] hb_gen,
    input logic [  2:0] hb_beat,
    input logic [511:0] hb_data,
    input logic [  7:0] hb_weight,
    input logic [  1:0] hb_mode,
    input logic [  1:0] hb_fmt,
    input logic [  4:0] hb_frac,
    input logic [ 31:0] hb_qhdr,
    input logic [  8:0] hb_cause,
    input logic         hb_last,
    input logic         pb_valid,
    input logic         pb_ready,
    input logic [  5:0] pb_slot,
    input logic [  2:0] pb_gen,
    input logic [  2:0] pb_beat,
    input logic [511:0] pb_data,
    input logic [  7:0] pb_weight,
    input logic [  1:0] pb_mode,
    input logic [  1:0] pb_fmt,
    input logic [  4:0] pb_frac,
    input logic [ 31:0] pb_qhdr,
    input logic [  8:0] pb_cause,
    input logic         pb_last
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

  int failures = 0;

  function automatic void report(string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  wire wb_fire = wb_valid && wb_ready;
  wire hb_fire = hb_valid && hb_ready;
  wire pb_fire = pb_valid && pb_ready;
  wire [582:0] wb_fields = {
    wb_fmt,
    wb_frac,
    wb_qhdr,
    wb_slot,
    wb_gen,
    wb_beat,
    wb_data,
    wb_weight,
    wb_mode,
    wb_cause,
    wb_last
  };
  wire [582:0] hb_fields = {
    hb_fmt,
    hb_frac,
    hb_qhdr,
    hb_slot,
    hb_gen,
    hb_beat,
    hb_data,
    hb_weight,
    hb_mode,
    hb_cause,
    hb_last
  };
  wire [582:0] pb_fields = {
    pb_fmt,
    pb_frac,
    pb_qhdr,
    pb_slot,
    pb_gen,
    pb_beat,
    pb_data,
    pb_weight,
    pb_mode,
    pb_cause,
    pb_last
  };

  // HANDSHAKES
  a_known :
  assert property (disable iff (!rst_n || !rst_q) !$isunknown({wb_ready, hb_ready, pb_valid}))
  else report("a_known");

  a_pb_held :
  assert property (disable iff (!rst_n || !rst_q) pb_valid && !pb_ready && !abort |=> pb_valid)
  else report("a_pb_held");

  a_pb_stable :
  assert property (disable iff (!rst_n || !rst_q) pb_valid && !pb_ready && !abort |=> $stable(
      pb_fields
  ))
  else report("a_pb_stable");

  a_wb_held :
  assert property (disable iff (!rst_n || !rst_q) wb_valid && !wb_ready && !abort |=> wb_valid && $stable(
      wb_fields
  ))
  else report("a_wb_held");

  a_hb_held :
  assert property (disable iff (!rst_n || !rst_q) hb_valid && !hb_ready && !abort |=> hb_valid && $stable(
      hb_fields
  ))
  else report("a_hb_held");

  a_ready_needs_pool :
  assert property (disable iff (!rst_n || !rst_q) !pb_ready |-> !wb_ready && !hb_ready)
  else report("a_ready_needs_pool");

  // TRANSFERS
  a_one_source :
  assert property (disable iff (!rst_n || !rst_q) !(wb_fire && hb_fire))
  else report("a_one_source");

  a_fire_passes :
  assert property (disable iff (!rst_n || !rst_q) pb_fire == (wb_fire || hb_fire))
  else report("a_fire_passes");

  a_wb_fields :
  assert property (disable iff (!rst_n || !rst_q) wb_fire |-> pb_fields == wb_fields)
  else report("a_wb_fields");

  a_hb_fields :
  assert property (disable iff (!rst_n || !rst_q) hb_fire |-> pb_fields == hb_fields)
  else report("a_hb_fields");

  // FAIRNESS
  // A side that keeps offering sees at most one transfer of the other side before its own.
  // An abort may withdraw offers, so it starts the count again.
  int hit_passed;
  int walk_passed;

  always @(posedge clk) begin
    if (!rst_n || abort || !hb_valid || hb_fire) hit_passed <= 0;
    else if (wb_fire) hit_passed <= hit_passed + 1;
    if (!rst_n || abort || !wb_valid || wb_fire) walk_passed <= 0;
    else if (hb_fire) walk_passed <= walk_passed + 1;
  end

  a_hit_served :
  assert property (disable iff (!rst_n || !rst_q) hit_passed <= 1)
  else report("a_hit_served");

  a_walk_served :
  assert property (disable iff (!rst_n || !rst_q) walk_passed <= 1)
  else report("a_walk_served");

  // COVER POINTS
  c_both_offer :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) vd_beat_arb.wb_valid && vd_beat_arb.hb_valid);

  c_both_offer_stalled :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_beat_arb.wb_valid && vd_beat_arb.hb_valid && !vd_beat_arb.pb_ready);

  c_hold_hit :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_beat_arb.held && vd_beat_arb.held_hit_reg && vd_beat_arb.wb_valid);

  c_hold_walker :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_beat_arb.held && !vd_beat_arb.held_hit_reg && vd_beat_arb.hb_valid);

endmodule

bind vd_beat_arb vd_beat_arb_sva u_beat_arb_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .abort    (abort),
    .wb_valid (wb_valid),
    .wb_ready (wb_ready),
    .wb_slot  (wb_slot),
    .wb_gen   (wb_gen),
    .wb_beat  (wb_beat),
    .wb_data  (wb_data),
    .wb_weight(wb_weight),
    .wb_mode  (wb_mode),
    .wb_fmt   (wb_fmt),
    .wb_frac  (wb_frac),
    .wb_qhdr  (wb_qhdr),
    .wb_cause (wb_cause),
    .wb_last  (wb_last),
    .hb_valid (hb_valid),
    .hb_ready (hb_ready),
    .hb_slot  (hb_slot),
    .hb_gen   (hb_gen),
    .hb_beat  (hb_beat),
    .hb_data  (hb_data),
    .hb_weight(hb_weight),
    .hb_mode  (hb_mode),
    .hb_fmt   (hb_fmt),
    .hb_frac  (hb_frac),
    .hb_qhdr  (hb_qhdr),
    .hb_cause (hb_cause),
    .hb_last  (hb_last),
    .pb_valid (pb_valid),
    .pb_ready (pb_ready),
    .pb_slot  (pb_slot),
    .pb_gen   (pb_gen),
    .pb_beat  (pb_beat),
    .pb_data  (pb_data),
    .pb_weight(pb_weight),
    .pb_mode  (pb_mode),
    .pb_fmt   (pb_fmt),
    .pb_frac  (pb_frac),
    .pb_qhdr  (pb_qhdr),
    .pb_cause (pb_cause),
    .pb_last  (pb_last)
);
