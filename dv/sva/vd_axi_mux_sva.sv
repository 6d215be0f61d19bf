// Assertions for the 256-bit read arbiter.
`include "vd_defines.vh"

module vd_axi_mux_sva #(
    parameter NUM_PORTS = 4
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            port_rst_n,
    input wire                            idle,
    input wire [           NUM_PORTS-1:0] rd_req_valid,
    input wire [           NUM_PORTS-1:0] rd_req_ready,
    input wire [NUM_PORTS*`VD_ADDR_W-1:0] rd_req_addr,
    input wire [         NUM_PORTS*8-1:0] rd_req_len,
    input wire [           NUM_PORTS-1:0] rd_resp_valid,
    input wire [        `VD_BUS_ID_W-1:0] m_axi_arid,
    input wire [          `VD_ADDR_W-1:0] m_axi_araddr,
    input wire [                     7:0] m_axi_arlen,
    input wire [                     2:0] m_axi_arsize,
    input wire [                     1:0] m_axi_arburst,
    input wire                            m_axi_arvalid,
    input wire                            m_axi_arready,
    input wire [        `VD_BUS_ID_W-1:0] m_axi_rid,
    input wire                            m_axi_rvalid,
    input wire                            m_axi_rready,
    input wire                            ar_push,
    input wire                            ar_in_ready,
    input wire                            ar_done,
    input wire                            burst_done,
    input wire [                     9:0] outstanding_reg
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

  // AR CHANNEL
  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

  ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      m_axi_arvalid |-> m_axi_arsize == `VD_AXI_SIZE_32B && m_axi_arburst == `VD_AXI_BURST_INCR &&
      m_axi_arlen <= 8'd31 && m_axi_arid < NUM_PORTS);

  ar_within_4kb :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      m_axi_arvalid |-> ({1'b0, m_axi_araddr[11:0]} + ({5'd0, m_axi_arlen} + 13'd1) * 13'd32) <= 13'd4096);

  ar_queue_push :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) ar_push |-> ar_in_ready);

  // R CHANNEL
  rready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) $past(rst_n) |-> m_axi_rready);

  r_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) m_axi_rvalid |-> m_axi_rid < NUM_PORTS);

  r_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      vd_axi_mux.r_valid |-> outstanding_reg != 10'd0);

  outstanding_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      ar_done && !burst_done |-> outstanding_reg != 10'h3FF);

  resp_routed_once :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) $onehot0(rd_resp_valid));

  no_unknown :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) !$isunknown(
      {m_axi_arvalid, m_axi_rready, rd_req_ready, rd_resp_valid, idle}
  ));

  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) idle |-> !m_axi_arvalid);

  // REQUEST PORTS
  grant_single :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) $onehot0(
      rd_req_ready
  ) && ((rd_req_ready & ~rd_req_valid) == '0));

  genvar port;
  generate
    // Sampled functions take the slices directly, because Verilator mixes up generate-local
    // wires inside them.
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      // only the offset within a 4 KB page is checked
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`VD_ADDR_W-1:0] addr = rd_req_addr[port*`VD_ADDR_W+:`VD_ADDR_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [7:0] len = rd_req_len[port*8+:8];
      reg [7:0] passed_reg;  // grants to other ports while this one waits

      always @(posedge clk) begin
        if (!rst_n || !rd_req_valid[port] || rd_req_ready[port]) begin
          passed_reg <= 8'd0;
        end else if (|rd_req_ready) begin
          passed_reg <= passed_reg + 8'd1;
        end
      end

      req_held :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
          rd_req_valid[port] && !rd_req_ready[port] |=>
          rd_req_valid[port] && $stable(
          rd_req_addr[port*`VD_ADDR_W+:`VD_ADDR_W]
      ) && $stable(
          rd_req_len[port*8+:8]
      ));

      req_fields :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
          rd_req_valid[port] |-> len <= 8'd31 &&
          ({1'b0, addr[11:0]} + ({5'd0, len} + 13'd1) * 13'd32) <= 13'd4096);

      req_fair :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_q) passed_reg < NUM_PORTS);

      req_no_unknown :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_q) !$isunknown(
          rd_req_valid[port]
      ));
    end
  endgenerate

  // COVER POINTS
  c_ar_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_axi_mux.ar_in_ready);

  c_ports_contend :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) $countones(rd_req_valid) > 1);

  c_ar_stalled :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_axi_mux.m_axi_arvalid && !vd_axi_mux.m_axi_arready);

  c_r_interleaved :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) m_axi_rvalid && m_axi_rready && $past(
      m_axi_rvalid && m_axi_rready && !vd_axi_mux.m_axi_rlast
  ) && m_axi_rid != $past(
      m_axi_rid
  ));

endmodule

bind vd_axi_mux vd_axi_mux_sva #(.NUM_PORTS(NUM_PORTS)) u_sva (.*);
