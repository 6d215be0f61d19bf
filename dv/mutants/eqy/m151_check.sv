// Row address and read address of mutant 151 in a one-port build.
`include "vd_defines.vh"

module m151_check (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   abort,
    input wire                   tbl_wr_valid,
    input wire                   tbl_wr_bank,
    input wire [  `VD_TBL_W-1:0] tbl_wr_index,
    input wire [   `VD_TD_W-1:0] tbl_wr_data,
    input wire [ `VD_ROW1_W-1:0] tbl_wr_row1,
    input wire                   hq_valid,
    input wire [ `VD_SLOT_W-1:0] hq_slot,
    input wire [  `VD_GEN_W-1:0] hq_gen,
    input wire                   hq_bank,
    input wire [  `VD_TBL_W-1:0] hq_table,
    input wire [ `VD_MODE_W-1:0] hq_mode,
    input wire [  `VD_FMT_W-1:0] hq_fmt,
    input wire [ `VD_FRAC_W-1:0] hq_frac,
    input wire [  `VD_KEY_W-1:0] hq_key,
    input wire [  `VD_WGT_W-1:0] hq_weight,
    input wire [`VD_IFLAG_W-1:0] hq_flag,
    input wire                   rq_ready
);

  // MUTATED HASH UNIT
  vd_hash #(
      .CACHE_KB (`M151_CACHE_KB),
      .ROW_PORTS(1)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (abort),
      .idle        (),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr_bank (tbl_wr_bank),
      .tbl_wr_index(tbl_wr_index),
      .tbl_wr_data (tbl_wr_data),
      .tbl_wr_row1 (tbl_wr_row1),
      .hq_valid    (hq_valid),
      .hq_ready    (),
      .hq_slot     (hq_slot),
      .hq_gen      (hq_gen),
      .hq_bank     (hq_bank),
      .hq_table    (hq_table),
      .hq_mode     (hq_mode),
      .hq_fmt      (hq_fmt),
      .hq_frac     (hq_frac),
      .hq_key      (hq_key),
      .hq_weight   (hq_weight),
      .hq_flag     (hq_flag),
      .rq_valid    (),
      .rq_ready    (rq_ready),
      .rq_slot     (),
      .rq_gen      (),
      .rq_bank     (),
      .rq_table    (),
      .rq_row      (),
      .rq_addr     (),
      .rq_port     (),
      .rq_beats    (),
      .rq_weight   (),
      .rq_mode     (),
      .rq_fmt      (),
      .rq_frac     (),
      .rq_set      (),
      .hc_valid    (),
      .hc_slot     (),
      .hc_gen      (),
      .hc_cause    (),
      .hc_zero     ()
  );

  // RESET
  reg reset_seen = 1'b0;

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
  // The unchanged one-port unit reads row_pipe at stage 17 and addr_pipe at stage 24.
  always @(posedge clk) begin
    if (reset_seen && dut.s17_valid_reg) begin
      assert (dut.addr_row == dut.row_pipe[17]);
    end
    if (reset_seen && dut.s24_valid_reg) begin
      assert (dut.port_addr == dut.addr_pipe[24]);
    end
  end

endmodule
