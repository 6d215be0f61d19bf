// Assertions of the command processor's loader.
`include "vd_defines.vh"

module vd_cmd_load_sva #(
    parameter ROW_PORTS = 2
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  rd_resp_valid,
    input wire [           7:0] outstanding_reg,
    input wire                  req_valid_reg,
    input wire [           3:0] state_reg,
    input wire                  job_valid,
    // only the packed flag and the two stream addresses are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ `VD_JOB_W-1:0] job_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                  quiet,
    input wire                  tbl_wr_valid,
    // only the valid flag and the place are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  `VD_TD_W-1:0] tbl_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`VD_ROW1_W-1:0] tbl_wr_row1,
    input wire                  fm_wr_valid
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

  localparam [3:0] LD_IDLE = 4'd0;
  localparam [3:0] LD_DESC_WAIT = 4'd3;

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

  // A packed job's offsets are 8-byte pairs and its ID stream has any alignment, while a raw
  // job has 4-byte offsets and 8-byte IDs.
  offer_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) job_valid |->
      (job_data[`VD_JOB_PACKED] ? job_data[`VD_JOB_OFFSETS_ADDR] % 8 == 0 :
       job_data[`VD_JOB_OFFSETS_ADDR] % 4 == 0 && job_data[`VD_JOB_IDS_ADDR] % 8 == 0));

  // TABLE RECORDS
  valid_table_placed :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      tbl_wr_valid && tbl_wr_data[`VD_TD_VALID] |->
      tbl_wr_data[`VD_TD_PLACE] != `VD_PLACE_BAD &&
      (ROW_PORTS == 2 || tbl_wr_data[`VD_TD_PLACE] == `VD_PLACE_PORT0));

  // The offset changes only while a descriptor arrives, which is after the previous job's last
  // table write and before the next job's first.
  row1_changes_with_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) $changed(
      tbl_wr_row1
  ) |-> state_reg == LD_DESC_WAIT && !tbl_wr_valid);

  // COVER POINTS
  c_request_stalled :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_cmd_load.req_valid_reg && !vd_cmd_load.rd_req_ready);

  c_table_error :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) vd_cmd_load.table_err_reg);

  c_descriptor_bad :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) vd_cmd_load.desc_bad_reg);

  c_packed_offer :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) job_valid && job_data[`VD_JOB_PACKED]);

endmodule

bind vd_cmd_load vd_cmd_load_sva #(.ROW_PORTS(ROW_PORTS)) u_sva (.*);
