// Assertions for one fetcher stream: space, buffer and handshakes.
`include "vd_defines.vh"

module vd_fetch_stream_sva #(
    parameter ELEM_W     = 64,
    parameter ELEM_SHIFT = 2,
    parameter BUF_BEATS  = 256,
    parameter MAX_BURST  = 32,
    parameter COPIES     = 1,
    parameter PACKED     = 0,
    parameter ROOM_W     = 3
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire                                clear_now,
    input wire [            2*`VD_ADDR_W-1:0] ctx_addr,
    input wire [                        31:0] range_start,
    input wire                                range_packed,
    input wire                                range_pop,
    input wire                                in_ctx,
    input wire                                in_packed,
    input wire [                        32:0] in_first,
    input wire [                        58:0] run_base_reg,
    input wire [                        26:0] run_high_up_reg,
    input wire                                run_start,
    input wire                                bound_ctx_reg,
    input wire [             32-ELEM_SHIFT:0] run_beat_reg,
    input wire [             32-ELEM_SHIFT:0] run_next_reg,
    input wire                                issue_full,
    input wire                                issue_short,
    input wire [             32-ELEM_SHIFT:0] run_next_full,
    input wire [             32-ELEM_SHIFT:0] run_next_short,
    input wire                                req1_valid_reg,
    input wire [                        16:0] req1_low_reg,
    input wire [                        16:0] req1_mid_reg,
    input wire [                        16:0] req1_mid_up_reg,
    input wire [                        16:0] req1_mid,
    input wire [                        26:0] req1_high,
    input wire [                        26:0] req1_high_reg,
    input wire [                        26:0] req1_high_up_reg,
    input wire [                  COPIES-1:0] beat_wr_en_reg,
    input wire [                  COPIES-1:0] beat_rd_en_reg,
    input wire [COPIES*$clog2(BUF_BEATS)-1:0] beat_wr_slot_reg,
    input wire [COPIES*$clog2(BUF_BEATS)-1:0] beat_rd_slot_reg,
    input wire [       $clog2(BUF_BEATS)-1:0] write_slot_reg,
    input wire [       $clog2(BUF_BEATS)-1:0] head_reg,
    input wire                                active_reg,
    input wire                                abort,
    input wire                                abort_reg,
    input wire                                idle,
    input wire                                halt,
    input wire                                range_valid,
    input wire                                range_in_ready,
    input wire                                absorb,
    input wire                                queue_in_ready,
    input wire                                load,
    input wire                                queue_out_valid,
    input wire                                queue_share,
    input wire                                queue_packed,
    input wire                                queue_bare,
    input wire                                packed_reg,
    input wire                                emit_pass,
    input wire                                hold_now,
    input wire                                emit,
    input wire                                emit_wrap,
    input wire                                emit_last,
    input wire                                release_cur_reg,
    input wire                                load_release,
    input wire                                release_beat,
    input wire                                unpack_valid_reg,
    input wire                                unpack_packed_reg,
    input wire                                elem_in_ready,
    input wire                                issue,
    input wire [                         7:0] issue_len,
    input wire [                         8:0] free_reg,
    input wire [                         8:0] avail_reg,
    input wire [                         8:0] outstanding_reg,
    input wire                                rd_req_valid,
    input wire                                rd_req_ready,
    input wire [              `VD_ADDR_W-1:0] rd_req_addr,
    input wire [                         7:0] rd_req_len,
    input wire                                rd_resp_valid,
    input wire                                elem_valid,
    input wire                                elem_ready,
    input wire [                  ELEM_W-1:0] elem_data,
    input wire                                elem_err,
    input wire                                rec_valid,
    input wire                                rec_ready,
    input wire                                beat_valid,
    input wire [                  ROOM_W-1:0] beat_room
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

  localparam [8:0] ALL = BUF_BEATS;
  localparam REL_W = 33 - ELEM_SHIFT;
  localparam SHADOW_DEPTH = 16;

  // The run's context, tracked here since the stream keeps only its base.
  logic run_ctx;

  always @(posedge clk) begin
    if (!rst_n || clear_now) begin
      run_ctx <= 1'b0;
    end else if (run_start) begin
      run_ctx <= bound_ctx_reg;
    end
  end

  wire [58:0] ctx_base = ctx_addr[run_ctx*`VD_ADDR_W+5+:59];

  // QUEUES
  range_push_room :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) range_valid && !halt |-> range_in_ready);

  queue_push_room :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) absorb |-> queue_in_ready);

  queue_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) load |-> queue_out_valid);

  elem_push_room :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      unpack_valid_reg && !unpack_packed_reg |-> elem_in_ready);

  // SPACE
  space_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      free_reg <= ALL && avail_reg + outstanding_reg <= ALL - free_reg);

  burst_length :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      issue |-> issue_len != 8'd0 && issue_len <= MAX_BURST && {1'b0, issue_len} <= free_reg);

  beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      rd_resp_valid |-> outstanding_reg != 9'd0 && avail_reg < ALL);

  // PRECOMPUTED VALUES
  // A shadow of the queued range starts gives the lane sum as the queue's reader would form it.
  logic [31:0] shadow_start [0:SHADOW_DEPTH-1];
  logic        shadow_packed[0:SHADOW_DEPTH-1];
  logic [ 3:0] shadow_wr;
  logic [ 3:0] shadow_rd;

  always @(posedge clk) begin
    if (!rst_n || clear_now) begin
      shadow_wr <= 4'd0;
      shadow_rd <= 4'd0;
    end else begin
      if (range_valid && !halt) begin
        shadow_start[shadow_wr] <= range_start;
        shadow_packed[shadow_wr] <= PACKED != 0 && range_packed;
        shadow_wr <= shadow_wr + 4'd1;
      end
      if (range_pop) begin
        shadow_rd <= shadow_rd + 4'd1;
      end
    end
  end

  // A packed range's start is a byte offset, so the whole lane offset of the base is added.
  range_first_late :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      range_pop |-> in_packed == shadow_packed[shadow_rd] && in_first ==
      {1'b0, shadow_start[shadow_rd]} + (in_packed ? 33'(ctx_addr[in_ctx*`VD_ADDR_W+:5]) :
      33'(ctx_addr[in_ctx*`VD_ADDR_W+5-ELEM_SHIFT+:ELEM_SHIFT])));

  run_next_sums :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      (issue_full |-> run_next_full == run_next_reg + REL_W'(issue_len)) and
      (issue_short |-> run_next_short == run_next_reg + REL_W'(issue_len)));

  run_beat_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) run_beat_reg == run_next_reg);

  run_base_late :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      issue |-> run_base_reg == ctx_base && run_high_up_reg == run_base_reg[58:32] + 27'd1);

  req1_address_late :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      issue |=> {req1_high, req1_mid[15:0], req1_low_reg[15:0]} ==
      $past(
      ctx_base + 59'(run_next_reg)
  ));

  req1_section_carries :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) issue |=> req1_low_reg == $past(
      {1'b0, ctx_base[15:0]} + {1'b0, run_next_reg[15:0]}
  ) && req1_mid == $past(
      {1'b0, ctx_base[31:16]} + 17'(run_next_reg >> 16) + 17'(ctx_base[15:0] + run_next_reg[15:0] > 17'hffff)
  ));

  req1_up_values :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      req1_valid_reg |-> req1_high_up_reg == req1_high_reg + 27'd1 &&
      req1_mid_up_reg == req1_mid_reg + 17'd1);

  // BUFFER REQUEST COPIES
  // The copies are loaded from next-state values and must equal the registers they track.
  buffer_write_early :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      beat_wr_en_reg == {COPIES{outstanding_reg != 9'd0}} &&
      beat_wr_slot_reg == {COPIES{write_slot_reg}});

  buffer_read_early :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      beat_rd_en_reg == {COPIES{active_reg}} && beat_rd_slot_reg == {COPIES{head_reg}});

  beat_written :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) rd_resp_valid |-> beat_wr_en_reg[0]);

  beat_read :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) emit |-> beat_rd_en_reg[0]);

  // UNPACKER
  emit_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) emit |-> avail_reg != 9'd0);

  share_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      load && queue_share && !queue_bare && !queue_packed |-> hold_now);

  one_release :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) $onehot0(
      {emit_wrap, emit_last && release_cur_reg && !packed_reg, load_release, emit_pass}
  ));

  // A packed range never holds a beat, so a raw range after it never waits for one.
  packed_holds_nothing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) emit && packed_reg |-> !hold_now);

  // DECODER PORTS
  record_room :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) rec_valid |-> rec_ready);

  beat_room_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) beat_valid |-> beat_room != '0);

  record_packed_only :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      rec_valid |-> queue_packed && !queue_bare);

  release_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) release_beat |-> avail_reg != 9'd0);

  // READ PORT
  req_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req_addr
  ) && $stable(
      rd_req_len
  ));

  req_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      rd_req_valid |-> rd_req_addr[4:0] == 5'd0 && rd_req_len < MAX_BURST &&
      {1'b0, rd_req_addr[11:5]} + {1'b0, rd_req_len} < 9'd128);

  no_request_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      abort_reg && !rd_req_valid |=> !rd_req_valid);

  // ELEMENTS
  elem_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      elem_valid && !elem_ready && !abort |=> elem_valid && $stable(
      elem_data
  ) && $stable(
      elem_err
  ));

  no_unknown :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) !$isunknown(
      {rd_req_valid, elem_valid, idle}
  ));

  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      idle |-> !rd_req_valid && !elem_valid && outstanding_reg == 9'd0);

endmodule

bind vd_fetch_stream vd_fetch_stream_sva #(
    .ELEM_W    (ELEM_W),
    .ELEM_SHIFT(ELEM_SHIFT),
    .BUF_BEATS (BUF_BEATS),
    .MAX_BURST (MAX_BURST),
    .COPIES    (COPIES),
    .PACKED    (PACKED),
    .ROOM_W    (ROOM_W)
) u_sva (.*);
