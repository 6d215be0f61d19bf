// Checker for the requantizer's handshakes, queues and bag context.
`include "vd_defines.vh"

module vd_requant_sva (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   abort,
    input logic                   idle,
    input logic                   tbl_wr_valid,
    input logic                   tbl_wr_bank,
    input logic [            5:0] tbl_wr_index,
    input logic                   ro_valid,
    input logic                   ro_ready,
    input logic [            2:0] ro_beat,
    input logic                   ro_last,
    input logic                   ro_bank,
    input logic [            5:0] ro_table,
    input logic [           10:0] ro_count,
    input logic [            9:0] ro_recip_addr,
    input logic [`VD_CAUSE_W-1:0] ro_cause,
    input logic                   wq_valid,
    input logic                   wq_ready,
    input logic [          255:0] wq_data,
    input logic                   wq_first,
    input logic                   wq_last,
    input logic                   wq_bank,
    input logic [           63:0] wq_emb_addr,
    input logic [           63:0] wq_stat_addr,
    input logic [           31:0] wq_status,
    input logic                   wq_job_last,
    input logic                   table_rd_en,
    input logic                   lanes_valid,
    input logic                   out_in_ready,
    input logic [            3:0] out_used_reg,
    input logic                   hdr_push,
    input logic                   hdr_in_ready,
    input logic                   hdr_pop,
    input logic                   hdr_out_valid,
    input logic                   pend_take,
    input logic                   pend_valid_reg,
    input logic                   word_half_reg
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

  // OUTPUT HANDSHAKE
  a_wq_no_x :
  assert property (disable iff (!rst_n || !rst_q) !$isunknown(wq_valid));

  a_wq_held :
  assert property (disable iff (!rst_n || !rst_q) wq_valid && !wq_ready && !abort |=> wq_valid);

  a_wq_stable :
  assert property (disable iff (!rst_n || !rst_q) wq_valid && !wq_ready && !abort |=> $stable(
      {wq_data, wq_first, wq_last, wq_bank, wq_emb_addr, wq_stat_addr, wq_status, wq_job_last}
  ));

  // INPUT HANDSHAKE
  a_ro_ready_no_x :
  assert property (disable iff (!rst_n || !rst_q) !$isunknown(ro_ready));

  a_ro_held :
  assert property (disable iff (!rst_n || !rst_q) ro_valid && !ro_ready && !abort |=> ro_valid);

  a_ro_stable :
  assert property (disable iff (!rst_n || !rst_q) ro_valid && !ro_ready && !abort |=> $stable(
      {ro_beat, ro_last, ro_bank, ro_table, ro_count, ro_recip_addr, ro_cause}
  ));

  // the ROM address comes registered with the count and addresses the count's reciprocal
  a_recip_addr :
  assert property (disable iff (!rst_n || !rst_q) ro_valid |-> ro_recip_addr == 10'(ro_count - 11'd1));

  // QUEUES
  a_out_no_overflow :
  assert property (disable iff (!rst_n || !rst_q) lanes_valid |-> out_in_ready);

  a_credit_range :
  assert property (disable iff (!rst_n || !rst_q) out_used_reg <= 4'd8);

  a_hdr_no_overflow :
  assert property (disable iff (!rst_n || !rst_q) hdr_push |-> hdr_in_ready);

  a_hdr_no_underflow :
  assert property (disable iff (!rst_n || !rst_q) hdr_pop |-> hdr_out_valid);

  a_hdr_with_beat :
  assert property (disable iff (!rst_n || !rst_q) wq_valid |-> hdr_out_valid);

  // BAG CONTEXT
  a_first_half_has_context :
  assert property (disable iff (!rst_n || !rst_q) pend_take |-> pend_valid_reg);

  // a bag's context is taken with its first half only
  a_context_first_half :
  assert property (disable iff (!rst_n || !rst_q) pend_take |-> !word_half_reg);

  a_table_read_not_written :
  assert property (disable iff (!rst_n || !rst_q)
      table_rd_en && tbl_wr_valid |-> {tbl_wr_bank, tbl_wr_index} != {ro_bank, ro_table});

  // STATUS WORD
  a_status_reserved_zero :
  assert property (disable iff (!rst_n || !rst_q) wq_valid && wq_last |-> wq_status[15:`VD_CAUSE_W] == '0);

  a_flagged_bag_unsaturated :
  assert property (disable iff (!rst_n || !rst_q)
      wq_valid && wq_last && wq_status[`VD_SW_CAUSE] != '0 |-> wq_status[`VD_SW_SAT] == 16'h0000);

  a_sat_bound :
  assert property (disable iff (!rst_n || !rst_q) wq_valid && wq_last |-> wq_status[31:16] <= 16'd512);

  // ABORT
  a_abort_empties :
  assert property (disable iff (!rst_n || !rst_q) abort |=> idle);

  a_idle_quiet :
  assert property (disable iff (!rst_n || !rst_q) idle |-> !wq_valid);

  // COVER POINTS
  c_header_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_requant.hdr_in_ready);

  c_out_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_requant.out_in_ready);

  c_mean_waits :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_requant.word_valid_reg && vd_requant.mean_valid_reg);

endmodule

bind vd_requant vd_requant_sva u_sva (.*);
