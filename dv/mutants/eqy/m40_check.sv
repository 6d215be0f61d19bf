// Run end of mutant 40 against the unchanged fetcher stream.
`include "vd_defines.vh"

module m40_check #(
    parameter ELEM_W      = 64,
    parameter ELEM_SHIFT  = 2,
    parameter BUF_BEATS   = 256,
    parameter MAX_BURST   = 32,
    parameter CNT_W       = 11,
    parameter RANGE_DEPTH = 8,
    parameter RANGE_ROOM  = 3,
    parameter QUEUE_DEPTH = 32,
    parameter PACKED      = 0
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     abort,
    input wire [ 2*`VD_ADDR_W-1:0] ctx_addr,
    input wire                     range_valid,
    input wire                     range_ctx,
    input wire                     range_packed,
    input wire [             31:0] range_start,
    input wire [        CNT_W-1:0] range_count,
    input wire [    `VD_LEN_W-1:0] range_items,
    input wire                     range_release,
    input wire                     rd_req_ready,
    input wire                     rd_resp_valid,
    input wire [`VD_BUSDATA_W-1:0] rd_resp_data,
    input wire                     rd_resp_err,
    input wire                     elem_ready,
    input wire                     rec_ready,
    input wire [              2:0] beat_room
);

  localparam REL_W = 33 - ELEM_SHIFT;

  // UNCHANGED STREAM
  vd_fetch_stream #(
      .ELEM_W     (ELEM_W),
      .ELEM_SHIFT (ELEM_SHIFT),
      .BUF_BEATS  (BUF_BEATS),
      .MAX_BURST  (MAX_BURST),
      .CNT_W      (CNT_W),
      .RANGE_DEPTH(RANGE_DEPTH),
      .RANGE_ROOM (RANGE_ROOM),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .PACKED     (PACKED)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .idle         (),
      .ctx_addr     (ctx_addr),
      .range_valid  (range_valid),
      .range_room   (),
      .range_ctx    (range_ctx),
      .range_packed (range_packed),
      .range_start  (range_start),
      .range_count  (range_count),
      .range_items  (range_items),
      .range_release(range_release),
      .rd_req_valid (),
      .rd_req_ready (rd_req_ready),
      .rd_req_addr  (),
      .rd_req_len   (),
      .rd_resp_valid(rd_resp_valid),
      .rd_resp_data (rd_resp_data),
      .rd_resp_err  (rd_resp_err),
      .elem_valid   (),
      .elem_ready   (elem_ready),
      .elem_data    (),
      .elem_err     (),
      .rec_valid    (),
      .rec_ready    (rec_ready),
      .rec_lane     (),
      .rec_bytes    (),
      .rec_items    (),
      .rec_shared   (),
      .beat_valid   (),
      .beat_room    (beat_room),
      .beat_data    (),
      .beat_err     ()
  );

  // MUTANT RUN END
  // The mutant's register, with its reset value and the unchanged stream's load.
  reg [REL_W-1:0] run_end_mutant;

  always @(posedge clk) begin
    if (dut.ctrl_rst) begin
      run_end_mutant <= {REL_W{1'b1}};
    end else if (dut.absorb && !dut.bound_bare) begin
      run_end_mutant <= dut.bound_last_reg;
    end
  end

  wire share_mutant = dut.same_job && (dut.bound_first_reg == run_end_mutant);

  // RESET
  reg  reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always @(*) begin
    if (!reset_seen) begin
      assume (!rst_n);
    end
  end

  // PROPERTIES
  // The share decision, the run end's only reader, is the same in both, and the two run ends
  // agree whenever the previous range is valid.
  always @(posedge clk) begin
    if (reset_seen && rst_n) begin
      assert (share_mutant == dut.share);
      if (dut.prev_valid_reg) begin
        assert (run_end_mutant == dut.run_end_reg);
      end
    end
  end

endmodule
