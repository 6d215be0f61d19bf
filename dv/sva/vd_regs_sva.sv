// Assertions of the register file and its AXI4-Lite slave.
`include "vd_defines.vh"

module vd_regs_sva (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 port_rst_n,
    input wire                 s_axil_awvalid,
    input wire                 s_axil_awready,
    input wire                 s_axil_wvalid,
    input wire                 s_axil_wready,
    input wire [          1:0] s_axil_bresp,
    input wire                 s_axil_bvalid,
    input wire                 s_axil_bready,
    input wire                 s_axil_arvalid,
    input wire                 s_axil_arready,
    input wire [         31:0] s_axil_rdata,
    input wire [          1:0] s_axil_rresp,
    input wire                 s_axil_rvalid,
    input wire                 s_axil_rready,
    input wire                 cfg_enable,
    input wire                 cfg_abort_req,
    input wire                 cmd_clr_enable,
    input wire                 evt_abort_done,
    input wire                 evt_record_err,
    input wire                 aw_full_reg,
    input wire                 w_full_reg,
    input wire                 wr_fire,
    input wire [`VD_INT_W-1:0] int_status_reg,
    input wire [`VD_INT_W-1:0] int_enable_reg,
    input wire                 irq
);

  // rst_n and port_rst_n at the last edge, low until the first reset. A disable condition reads
  // rst_n after the edge, so a reset of one edge needs this to cover the checks that span it, and a
  // unit's reset copy is unknown until the pin reaches it. The port flops leave reset with the
  // copy but enter it two edges ahead of it.
  logic reset_seen;
  logic rst_q;
  initial begin
    reset_seen = 1'b0;
    rst_q = 1'b0;
  end
  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    rst_q <= rst_n === 1'b1 && port_rst_n === 1'b1 && reset_seen;
  end

  // RESET
  // Every ready and valid is low in the cycle after an edge with reset asserted. The edge at which
  // the readies rise again is counted from rst_n at the pin, so the top's checker holds it.
  // The outputs come from flops, which hold their power-up values until the first edge.
  logic clocked;
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  reset_quiet :
  assert property (@(posedge clk) clocked && $past(
      !rst_n
  ) |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);

  handshakes_known :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) !$isunknown(
      {
        s_axil_awready,
        s_axil_wready,
        s_axil_bvalid,
        s_axil_arready,
        s_axil_rvalid,
        cfg_enable,
        cfg_abort_req,
        irq
      }
  ));

  // HANDSHAKES
  // The master keeps its requests up until they are taken.
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) s_axil_awvalid && !s_axil_awready |=>
      s_axil_awvalid);

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid);

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) s_axil_arvalid && !s_axil_arready |=>
      s_axil_arvalid);

  b_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) s_axil_bvalid && !s_axil_bready |=>
      s_axil_bvalid);

  r_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  responses_okay :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      (s_axil_bresp == `VD_AXI_OKAY) && (s_axil_rresp == `VD_AXI_OKAY));

  // A read samples the registers in the cycle after its AR handshake, and RVALID rises in the
  // cycle after the sample. No second AR is taken until the R handshake.
  read_sample_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) s_axil_arvalid && s_axil_arready |=>
      vd_regs.rd_sample_reg);

  read_data_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) vd_regs.rd_sample_reg |=> s_axil_rvalid);

  read_data_cause :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) $rose(
      s_axil_rvalid
  ) |-> $past(
      vd_regs.rd_sample_reg
  ));

  one_read :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) vd_regs.rd_sample_reg || s_axil_rvalid |->
      !s_axil_arready);

  ready_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) s_axil_rvalid && s_axil_rready |=>
      s_axil_arready);

  one_write :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) s_axil_bvalid |-> !wr_fire);

  write_needs_both :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) wr_fire |-> aw_full_reg && w_full_reg);

  // INVARIANTS
  abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) cfg_abort_req |=> !cfg_abort_req);

  enable_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) cmd_clr_enable |=> !cfg_enable);

  irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) 1'b1 |=> irq == $past(
      |(int_status_reg & int_enable_reg)
  ));

  abort_done_set :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) evt_abort_done |=>
      int_status_reg[`VD_INT_ABORT_DONE]);

  record_err_set :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) evt_record_err |=>
      int_status_reg[`VD_INT_RECORD_ERR]);

  abort_done_cause :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) $rose(
      int_status_reg[`VD_INT_ABORT_DONE]
  ) |-> $past(
      evt_abort_done
  ));

  // COVER POINTS
  c_address_before_data :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) aw_full_reg && !w_full_reg);

  c_data_before_address :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) w_full_reg && !aw_full_reg);

  // A write lands in the cycle a read samples, so the read returns the old value.
  c_read_and_write :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) wr_fire && vd_regs.rd_sample_reg);

  // The read samples in the cycle after the write lands and returns the new value.
  c_read_after_write :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) vd_regs.rd_sample_reg && $past(
      wr_fire
  ));

  c_b_stalled :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) s_axil_bvalid && !s_axil_bready);

  c_r_stalled :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) s_axil_rvalid && !s_axil_rready);

  c_coalesce_count :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) vd_regs.count_hit);

  c_coalesce_timer :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) vd_regs.timer_hit && !vd_regs.count_hit);

endmodule

bind vd_regs vd_regs_sva u_sva (.*);
