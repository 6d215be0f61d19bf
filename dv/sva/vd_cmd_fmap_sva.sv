// Assertions of the command processor's feature map path.
`include "vd_defines.vh"

module vd_cmd_fmap_sva (
    input wire clk,
    input wire rst_n,
    input wire beat_valid,
    input wire fmap_buf_ready,
    input wire fmap_buf_pop,
    input wire fmap_buf_valid,
    input wire table_valid,
    input wire fm_take,
    input wire restart,
    input wire busy,
    input wire fm_wr_valid,
    // only the row beats, the element count and the flag are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`VD_FM_W-1:0] fm_wr_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  wire [`VD_ELEMS_W-1:0] record_elems = fm_wr_data[`VD_FM_ELEMS];
  wire [`VD_ELEMS_W-1:0] record_positions = {fm_wr_data[`VD_FM_BEATS], 6'd0};

  // FEATURE MAP BUFFER
  buffer_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> fmap_buf_ready);

  buffer_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fmap_buf_pop |-> fmap_buf_valid);

  // INVARIANTS
  // The summary is written from table beats and read for features, never in one cycle.
  summary_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(table_valid && fm_take));

  // A good feature has its element count resolved and within its output row.
  record_elements_in_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      fm_wr_valid && fm_wr_data[`VD_FM_OK] |-> record_elems != '0 &&
      record_elems <= record_positions);

  restart_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) restart |-> !busy);

  // COVER POINTS
  c_fmap_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) !vd_cmd_fmap.fmap_buf_ready);

  c_fmap_bad :
  cover property (@(posedge clk) disable iff (!rst_n)
                vd_cmd_fmap.f2_valid_reg && vd_cmd_fmap.f2_bad);

endmodule

bind vd_cmd_fmap vd_cmd_fmap_sva u_sva (.*);
