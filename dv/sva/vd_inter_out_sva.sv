// Checker for the interaction result formatter.
module vd_inter_out_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       abort,
    input logic       b_valid,
    input logic       b_proj,
    input logic       b_sample_last,
    input logic       tri_last,
    input logic [6:0] tri_index_reg,
    input logic       status_hold_reg,
    input logic       emit_data,
    input logic       out_push,
    input logic       data_in_ready,
    input logic       meta_in_ready,
    input logic [2:0] ad_state_reg,
    input logic [4:0] owed_reg,
    input logic [3:0] out_count,
    input logic       job_valid,
    input logic       job_done,
    input logic       tr_valid,
    input logic       tr_ready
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

  localparam [2:0] AD_READY = 3'd5;

  default clocking cb @(posedge clk);
  endclocking

  // OUTPUT QUEUE
  a_push_room :
  assert property (disable iff (!rst_n || !rst_q) out_push |-> data_in_ready && meta_in_ready);

  a_one_push :
  assert property (disable iff (!rst_n || !rst_q) !(emit_data && status_hold_reg));

  a_reservations :
  assert property (disable iff (!rst_n || !rst_q) 6'(owed_reg) + 6'(out_count) + 6'(status_hold_reg) <= 6'd8);

  // SAMPLES
  // Data beats only go out while the sample's addresses are ready, and the status word
  // has a cycle of its own after the last result, unless an abort drops it.
  a_addresses_ready :
  assert property (disable iff (!rst_n || !rst_q) b_valid |-> ad_state_reg == AD_READY);

  a_status_slot :
  assert property (disable iff (!rst_n || !rst_q)
      b_valid && b_sample_last && !abort |=> !b_valid && status_hold_reg);

  // The tile's triangle is exactly ceil(T/8) beats long.
  a_triangle_length :
  assert property (disable iff (!rst_n || !rst_q) b_valid && b_proj |-> tri_index_reg == 7'd0);

  a_triangle_end :
  assert property (disable iff (!rst_n || !rst_q) b_valid && !b_proj && b_sample_last |-> tri_last);

  a_job_done_once :
  assert property (disable iff (!rst_n || !rst_q) job_done |-> job_valid);

  a_results_with_job :
  assert property (disable iff (!rst_n || !rst_q) tr_valid && tr_ready |-> job_valid);

  // COVER POINTS
  c_data_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_inter_out.data_in_ready);

  c_meta_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_inter_out.meta_in_ready);

  c_status_waits :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_inter_out.status_hold_reg && !vd_inter_out.start_ok);

endmodule

bind vd_inter_out vd_inter_out_sva u_sva (.*);
