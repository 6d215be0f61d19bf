// Assertions of the command processor.
`include "vd_defines.vh"

module vd_cmd_sva (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      abort,
    input wire                      cfg_abort_req,
    input wire                      cmd_clr_enable,
    input wire                      evt_abort_done,
    input wire                      evt_job_valid,
    input wire [`VD_RING_IDX_W-1:0] cmd_consumer,
    input wire                      rd_req_valid,
    input wire                      rd_req_ready,
    input wire [    `VD_ADDR_W-1:0] rd_req_addr,
    input wire [               7:0] rd_req_len,
    input wire                      tbl_wr_valid,
    input wire                      tbl_wr_bank,
    input wire                      fm_wr_valid,
    input wire                      fm_wr_bank,
    input wire                      job_valid,
    input wire                      ij_valid,
    input wire                      ij_bank,
    input wire                      job_ready,
    input wire                      job_bank,
    input wire [     `VD_JOB_W-1:0] job_data,
    input wire                      cj_valid,
    input wire                      cj_bank,
    input wire                      rec_valid,
    input wire                      rec_ready,
    input wire                      rec_bank,
    input wire [    `VD_ADDR_W-1:0] rec_addr,
    input wire [ `VD_BUSDATA_W-1:0] rec_data,
    input wire                      rec_done_valid,
    input wire                      launched,
    input wire                      aborting_reg,
    input wire                      flush_reg,
    input wire [               1:0] busy_reg,
    input wire [               1:0] running_reg,
    input wire                      head_reg,
    input wire                      load_bank,
    input wire [               1:0] seq_state_reg
);

  // rst_n at the last edge, low until the first reset. A disable condition reads rst_n after the
  // edge, so a reset of one edge needs this to cover the checks that span it, and a unit's reset
  // copy is unknown until the pin reaches it.
  logic reset_seen;
  logic rst_q;
  logic rst_qq;  // one more edge, for checks that look back a cycle
  initial begin
    reset_seen = 1'b0;
    rst_q = 1'b0;
    rst_qq = 1'b0;
  end
  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    rst_q  <= rst_n === 1'b1 && reset_seen;
    rst_qq <= rst_q && rst_n === 1'b1;
  end

  localparam [1:0] SEQ_WAIT = 2'd2;

  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) !$isunknown(
      {
        abort,
        cmd_clr_enable,
        evt_abort_done,
        evt_job_valid,
        rd_req_valid,
        tbl_wr_valid,
        fm_wr_valid,
        job_valid,
        rec_valid
      }
  ));

  // READ REQUESTS
  rd_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) rd_req_valid && !rd_req_ready |=>
      rd_req_valid && $stable(
      rd_req_addr
  ) && $stable(
      rd_req_len
  ));

  rd_req_burst :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) rd_req_valid |->
      (rd_req_len < 8'd32) && (rd_req_addr[4:0] == 5'd0) &&
      ({1'b0, rd_req_addr[11:0]} + {rd_req_len, 5'd0} + 13'd32 <= 13'd4096));

  no_read_while_aborting :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) $rose(
      rd_req_valid
  ) |-> !$past(
      aborting_reg || cfg_abort_req
  ));

  // JOB START
  // An abort may take back an offer that was not accepted.
  job_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) job_valid && !job_ready |=>
      (job_valid && $stable(
      job_data
  ) && $stable(
      job_bank
  )) || abort);

  job_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) job_valid |->
      busy_reg[job_bank] && !running_reg[job_bank] && (job_bank == load_bank));

  // BROADCASTS
  tables_to_idle_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) tbl_wr_valid |->
      !running_reg[tbl_wr_bank] && (tbl_wr_bank == load_bank));

  features_to_idle_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) fm_wr_valid |->
      !running_reg[fm_wr_bank] && (fm_wr_bank == load_bank));

  // RECORDS
  rec_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) rec_valid && !rec_ready |=>
      (rec_valid && $stable(
      rec_data
  ) && $stable(
      rec_addr
  ) && $stable(
      rec_bank
  )) || abort);

  rec_of_head :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) rec_valid |->
      busy_reg[rec_bank] && (rec_bank == head_reg) && (rec_addr[4:0] == 5'd0));

  // While an abort drains, only the aborted records of the flush may start.
  no_record_while_draining :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) $rose(
      rec_valid
  ) |-> !aborting_reg || flush_reg);

  rec_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) rec_done_valid |=>
      seq_state_reg == SEQ_WAIT);

  // TABLE SET TO THE CACHE
  cj_before_offer :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) cj_valid |=>
      (job_valid && (job_bank == $past(
      cj_bank
  ))) || (ij_valid && (ij_bank == $past(
      cj_bank
  ))));

  cj_after_tables :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) cj_valid |-> !tbl_wr_valid && !job_valid);

  // CONSUMER AND ABORT
  // The index before a reset of one edge is still the past value in the first cycle after it.
  consumer_steps :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q || !rst_qq) cmd_consumer != $past(
      cmd_consumer
  ) |-> evt_job_valid && (cmd_consumer == $past(
      cmd_consumer
  ) + 1'b1));

  abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) abort |=> !abort);

  abort_once :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) abort |-> $past(
      cfg_abort_req
  ) && !$past(
      aborting_reg
  ));

  no_launch_while_aborting :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) aborting_reg |-> !launched);

  abort_end :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) cmd_clr_enable |->
      evt_abort_done && !aborting_reg && (busy_reg == 2'b00));

endmodule

bind vd_cmd vd_cmd_sva u_sva (.*);
