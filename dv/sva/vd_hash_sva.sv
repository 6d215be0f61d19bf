// Checker for the hash unit's read handshake, output FIFO and table copies.
`include "vd_defines.vh"

module vd_hash_sva #(
    parameter OUT_DEPTH = 32,
    parameter PEND_W = 6,
    parameter ROW_PORTS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire abort,
    input wire idle,

    input wire                 tbl_wr_valid,
    input wire                 tbl_wr_bank,
    input wire [`VD_TBL_W-1:0] tbl_wr_index,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the valid bit and the placement are checked
    input wire [ `VD_TD_W-1:0] tbl_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                 table_rd_en,
    input wire [  `VD_TBL_W:0] table_rd_addr,

    input wire                   hq_valid,
    input wire                   hq_ready,
    input wire [`VD_IFLAG_W-1:0] hq_flag,

    input wire                   rq_valid,
    input wire                   rq_ready,
    input wire [ `VD_SLOT_W-1:0] rq_slot,
    input wire [  `VD_GEN_W-1:0] rq_gen,
    input wire                   rq_bank,
    input wire [  `VD_TBL_W-1:0] rq_table,
    input wire [  `VD_ROW_W-1:0] rq_row,
    input wire [ `VD_ADDR_W-1:0] rq_addr,
    input wire                   rq_port,
    input wire [`VD_BEATS_W-1:0] rq_beats,
    input wire [  `VD_WGT_W-1:0] rq_weight,
    input wire [ `VD_MODE_W-1:0] rq_mode,
    input wire [  `VD_FMT_W-1:0] rq_fmt,
    input wire [ `VD_FRAC_W-1:0] rq_frac,
    input wire [  `VD_SET_W-1:0] rq_set,

    input wire                   hc_valid,
    input wire [`VD_CAUSE_W-1:0] hc_cause,
    input wire                   hc_zero,

    input wire              fifo_push,
    input wire              req_in_ready,
    input wire [PEND_W-1:0] fifo_count,
    input wire [PEND_W-1:0] inflight_reg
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

  localparam [`VD_CAUSE_W-1:0] OUTCOME_CAUSES = (1 << `VD_CAUSE_BAD_TABLE) |
      (1 << `VD_CAUSE_RANGE) | (1 << `VD_CAUSE_FETCH) | (1 << `VD_CAUSE_BAD_IDS);
  localparam [`VD_CAUSE_W-1:0] BAD_TABLE_CAUSE = 1 << `VD_CAUSE_BAD_TABLE;
  localparam [`VD_CAUSE_W-1:0] FETCH_CAUSE = 1 << `VD_CAUSE_FETCH;
  localparam [`VD_CAUSE_W-1:0] BAD_IDS_CAUSE = 1 << `VD_CAUSE_BAD_IDS;
  localparam ITEM_TO_OUTCOME = 3;  // cycles from acceptance to hc_valid
  localparam [PEND_W:0] CREDITS = OUT_DEPTH;

  // PAYLOAD AND HELPERS
  wire [`VD_SLOT_W+`VD_GEN_W+1+`VD_TBL_W+`VD_ROW_W+`VD_ADDR_W+1+`VD_BEATS_W+`VD_WGT_W+`VD_MODE_W+`VD_FMT_W+`VD_FRAC_W+`VD_SET_W-1:0]
      rq_payload;
  wire [PEND_W:0] credits_used;
  wire rq_waiting;
  wire cause_single;
  wire zero_single;
  wire [`VD_CAUSE_W-1:0] flag_causes;

  assign rq_payload = {
    rq_slot,
    rq_gen,
    rq_bank,
    rq_table,
    rq_row,
    rq_addr,
    rq_port,
    rq_beats,
    rq_weight,
    rq_mode,
    rq_fmt,
    rq_frac,
    rq_set
  };
  assign credits_used = {1'b0, inflight_reg} + {1'b0, fifo_count};
  assign rq_waiting = rq_valid && !rq_ready && !abort;
  // An item flagged both ways carries FETCH and BAD_IDS together.
  assign cause_single = !hc_zero && (hc_cause & ~OUTCOME_CAUSES) == '0 && ($onehot(
      hc_cause
  ) || hc_cause == (FETCH_CAUSE | BAD_IDS_CAUSE));
  assign zero_single = hc_zero && hc_cause == '0;
  assign flag_causes = (hq_flag[`VD_IFLAG_FETCH] ? FETCH_CAUSE : '0) |
      (hq_flag[`VD_IFLAG_BAD_IDS] ? BAD_IDS_CAUSE : '0);

  // READ HANDSHAKE
  // An abort flushes the FIFO, so it is the one legal way for a read to disappear.
  rq_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) rq_waiting |=> rq_valid);

  rq_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) rq_waiting |=> $stable(
      rq_payload
  ));

  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) !$isunknown(
      {hq_valid, rq_valid, hc_valid, hq_ready, idle}
  ));

  rq_legal :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      rq_valid |-> rq_beats >= 4'd1 && rq_beats <= 4'd8 && rq_addr[5:0] == 6'd0);

  rq_port_built :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) rq_valid |-> !$isunknown(
      rq_port
  ) && (ROW_PORTS > 1 || !rq_port));

  // OUTPUT FIFO AND CREDITS
  fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) fifo_push |-> req_in_ready);

  fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) rq_valid |-> fifo_count != '0);

  credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) credits_used <= CREDITS);

  // OUTCOMES
  outcome_single :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) hc_valid |-> zero_single || cause_single);

  // A flagged item reads no row and ends as an outcome with its flags' causes, unless its table
  // is bad.
  flagged_item_outcome :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q || abort)
      hq_valid && hq_ready && hq_flag != '0 |-> ##ITEM_TO_OUTCOME hc_valid &&
      (hc_cause == BAD_TABLE_CAUSE || hc_cause == $past(
      flag_causes, ITEM_TO_OUTCOME
  )));

  // TABLE COPY
  // The command processor marks a table bad when its placement names a port the build lacks.
  table_place_legal :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      tbl_wr_valid && tbl_wr_data[`VD_TD_VALID] |->
      tbl_wr_data[`VD_TD_PLACE] != `VD_PLACE_BAD &&
      (ROW_PORTS > 1 || tbl_wr_data[`VD_TD_PLACE] == `VD_PLACE_PORT0));

  // A bank is rewritten only while none of its items is in flight.
  table_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      !(tbl_wr_valid && table_rd_en && {tbl_wr_bank, tbl_wr_index} == table_rd_addr));

  // ABORT AND IDLE
  abort_to_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) abort |=> idle);

  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) idle |-> !rq_valid && !hc_valid);

  // COVER POINTS
  c_request_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_hash.req_in_ready);

  c_out_of_range :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_hash.s2_valid_reg && !vd_hash.s2_in_range_reg);

  c_flagged_bad_ids :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                hc_valid && hc_cause[`VD_CAUSE_BAD_IDS]);

  c_zero_row :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) vd_hash.hc_valid_reg && vd_hash.hc_zero_reg);

endmodule

bind vd_hash vd_hash_sva #(
    .OUT_DEPTH(OUT_DEPTH),
    .PEND_W   (PEND_W),
    .ROW_PORTS(ROW_PORTS)
) u_sva (.*);
