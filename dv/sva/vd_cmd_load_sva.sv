// Assertions of the command processor's loader.
`include "vd_defines.vh"

module vd_cmd_load_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       rd_resp_valid,
    input wire [7:0] outstanding_reg,
    input wire       req_valid_reg,
    input wire [3:0] state_reg,
    input wire       job_valid,
    input wire       quiet,
    input wire       tbl_wr_valid,
    input wire       fm_wr_valid
);

  // rst_n at the last edge. A disable condition reads rst_n after the edge, so a reset of one
  // edge needs this to cover the checks that span it.
  logic rst_q;
  always @(posedge clk) rst_q <= rst_n;

  localparam [3:0] LD_IDLE = 4'd0;

  // RESPONSE ACCOUNTING
  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) rd_resp_valid |-> outstanding_reg != 8'd0);

  idle_has_nothing_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) state_reg == LD_IDLE |->
      !req_valid_reg && quiet);

  // A job is offered only after its broadcasts are done.
  offer_after_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) job_valid |->
      quiet && !tbl_wr_valid && !fm_wr_valid);

  // COVER POINTS
  c_request_stalled :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_cmd_load.req_valid_reg && !vd_cmd_load.rd_req_ready);

  c_table_error :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) vd_cmd_load.table_err_reg);

  c_descriptor_bad :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) vd_cmd_load.desc_bad_reg);

endmodule

bind vd_cmd_load vd_cmd_load_sva u_sva (.*);
