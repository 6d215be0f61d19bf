// Assertions for one fetcher stream: space, buffer and handshakes.
`include "vd_defines.vh"

module vd_fetch_stream_sva #(
    parameter ELEM_W    = 64,
    parameter BUF_BEATS = 256,
    parameter MAX_BURST = 32
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  abort,
    input wire                  abort_reg,
    input wire                  idle,
    input wire                  halt,
    input wire                  range_valid,
    input wire                  range_in_ready,
    input wire                  absorb,
    input wire                  queue_in_ready,
    input wire                  load,
    input wire                  queue_out_valid,
    input wire                  queue_share,
    input wire                  queue_bare,
    input wire                  hold_now,
    input wire                  emit,
    input wire                  emit_wrap,
    input wire                  emit_last,
    input wire                  release_cur_reg,
    input wire                  load_release,
    input wire                  release_beat,
    input wire                  unpack_valid_reg,
    input wire                  elem_in_ready,
    input wire                  issue,
    input wire [           7:0] issue_len,
    input wire [           8:0] free_reg,
    input wire [           8:0] avail_reg,
    input wire [           8:0] outstanding_reg,
    input wire                  rd_req_valid,
    input wire                  rd_req_ready,
    input wire [`VD_ADDR_W-1:0] rd_req_addr,
    input wire [           7:0] rd_req_len,
    input wire                  rd_resp_valid,
    input wire                  elem_valid,
    input wire                  elem_ready,
    input wire [    ELEM_W-1:0] elem_data,
    input wire                  elem_err
);

  localparam [8:0] ALL = BUF_BEATS;

  // QUEUES
  range_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) range_valid && !halt |-> range_in_ready);

  queue_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) absorb |-> queue_in_ready);

  queue_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> queue_out_valid);

  elem_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) unpack_valid_reg |-> elem_in_ready);

  // SPACE
  space_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_reg <= ALL && avail_reg + outstanding_reg <= ALL - free_reg);

  burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> issue_len != 8'd0 && issue_len <= MAX_BURST && {1'b0, issue_len} <= free_reg);

  beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_resp_valid |-> outstanding_reg != 9'd0 && avail_reg < ALL);

  // UNPACKER
  emit_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> avail_reg != 9'd0);

  share_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      load && queue_share && !queue_bare |-> hold_now);

  one_release :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {emit_wrap, emit_last && release_cur_reg, load_release}
  ));

  release_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n) release_beat |-> avail_reg != 9'd0);

  // READ PORT
  req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req_addr
  ) && $stable(
      rd_req_len
  ));

  req_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> rd_req_addr[4:0] == 5'd0 && rd_req_len < MAX_BURST &&
      {1'b0, rd_req_addr[11:5]} + {1'b0, rd_req_len} < 9'd128);

  no_request_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_reg && !rd_req_valid |=> !rd_req_valid);

  // ELEMENTS
  elem_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      elem_valid && !elem_ready && !abort |=> elem_valid && $stable(
      elem_data
  ) && $stable(
      elem_err
  ));

  no_unknown :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rd_req_valid, elem_valid, idle}
  ));

  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> !rd_req_valid && !elem_valid && outstanding_reg == 9'd0);

endmodule

bind vd_fetch_stream vd_fetch_stream_sva #(
    .ELEM_W   (ELEM_W),
    .BUF_BEATS(BUF_BEATS),
    .MAX_BURST(MAX_BURST)
) u_sva (.*);
