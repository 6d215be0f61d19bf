// Round-robin read arbiter for the 256-bit port, with R beats routed back by ID.
`include "vd_defines.vh"

module vd_axi_mux #(
    parameter NUM_PORTS = 4
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            port_rst_n,     // port slices
    output wire                            idle,
    input  wire [           NUM_PORTS-1:0] rd_req_valid,
    output wire [           NUM_PORTS-1:0] rd_req_ready,
    input  wire [NUM_PORTS*`VD_ADDR_W-1:0] rd_req_addr,
    input  wire [         NUM_PORTS*8-1:0] rd_req_len,
    output wire [           NUM_PORTS-1:0] rd_resp_valid,
    output wire [       `VD_BUSDATA_W-1:0] rd_resp_data,
    output wire                            rd_resp_err,
    output wire                            rd_resp_last,
    output wire [        `VD_BUS_ID_W-1:0] m_axi_arid,
    output wire [          `VD_ADDR_W-1:0] m_axi_araddr,
    output wire [                     7:0] m_axi_arlen,
    output wire [                     2:0] m_axi_arsize,
    output wire [                     1:0] m_axi_arburst,
    output wire                            m_axi_arvalid,
    input  wire                            m_axi_arready,
    input  wire [        `VD_BUS_ID_W-1:0] m_axi_rid,
    input  wire [       `VD_BUSDATA_W-1:0] m_axi_rdata,
    // Bit 1 of RRESP alone tells SLVERR and DECERR from OKAY and EXOKAY.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                     1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                            m_axi_rlast,
    input  wire                            m_axi_rvalid,
    output wire                            m_axi_rready
);

  localparam ID_W = `VD_BUS_ID_W;
  localparam AR_W = ID_W + `VD_ADDR_W + 8;
  localparam OUTSTANDING_W = 10;  // bursts in flight, bounded by the requesters' buffers

  // ROUND-ROBIN GRANT
  reg     [NUM_PORTS-1:0] grant;
  reg     [     ID_W-1:0] grant_port;
  reg     [     ID_W-1:0] next_port_reg;
  reg     [NUM_PORTS-1:0] upper_grant;
  reg     [NUM_PORTS-1:0] lower_grant;
  reg     [     ID_W-1:0] upper_port;
  reg     [     ID_W-1:0] lower_port;
  reg                     upper_found;
  reg                     lower_found;
  integer                 port;

  always @(*) begin
    upper_grant = {NUM_PORTS{1'b0}};
    lower_grant = {NUM_PORTS{1'b0}};
    upper_port  = {ID_W{1'b0}};
    lower_port  = {ID_W{1'b0}};
    upper_found = 1'b0;
    lower_found = 1'b0;
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      if (rd_req_valid[port] && !upper_found && (port[ID_W-1:0] >= next_port_reg)) begin
        upper_grant[port] = 1'b1;
        upper_port        = port[ID_W-1:0];
        upper_found       = 1'b1;
      end
      if (rd_req_valid[port] && !lower_found) begin
        lower_grant[port] = 1'b1;
        lower_port        = port[ID_W-1:0];
        lower_found       = 1'b1;
      end
    end
    grant      = upper_found ? upper_grant : lower_grant;
    grant_port = upper_found ? upper_port : lower_port;
  end

  // AR QUEUE
  // A two-word register slice, so the AR outputs come from flops and ARREADY meets only flops.
  wire                  ar_in_ready;
  wire                  ar_push;
  wire                  ar_out_valid;
  wire [      AR_W-1:0] ar_out_data;
  reg  [`VD_ADDR_W-1:0] grant_addr;
  reg  [           7:0] grant_len;

  always @(*) begin
    grant_addr = {`VD_ADDR_W{1'b0}};
    grant_len  = 8'd0;
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      grant_addr = grant_addr | ({`VD_ADDR_W{grant[port]}} & rd_req_addr[port*`VD_ADDR_W+:`VD_ADDR_W]);
      grant_len = grant_len | ({8{grant[port]}} & rd_req_len[port*8+:8]);
    end
  end
  assign ar_push      = (|rd_req_valid) && ar_in_ready;
  assign rd_req_ready = ar_in_ready ? grant : {NUM_PORTS{1'b0}};

  vd_axi_slice #(
      .WIDTH(AR_W)
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (port_rst_n),
      .in_valid (ar_push),
      .in_ready (ar_in_ready),
      .in_data  ({grant_port, grant_addr, grant_len}),
      .out_valid(ar_out_valid),
      .out_ready(m_axi_arready),
      .out_data (ar_out_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      next_port_reg <= {ID_W{1'b0}};
    end else if (ar_push) begin
      next_port_reg <= (grant_port == NUM_PORTS - 1) ? {ID_W{1'b0}} : grant_port + 1'b1;
    end
  end

  assign m_axi_arvalid = ar_out_valid;
  assign m_axi_arid    = ar_out_data[AR_W-1-:ID_W];
  assign m_axi_araddr  = ar_out_data[8+:`VD_ADDR_W];
  assign m_axi_arlen   = ar_out_data[7:0];
  assign m_axi_arsize  = `VD_AXI_SIZE_32B;
  assign m_axi_arburst = `VD_AXI_BURST_INCR;

  // R SLICE
  // The slice sits at the pins and the response register behind it feeds the requesters.
  // Every requester reserves space before it asks, so R is never held and RREADY stays high.
  localparam R_W = ID_W + `VD_BUSDATA_W + 2;

  wire                     r_valid;
  wire [         ID_W-1:0] r_id;
  wire [`VD_BUSDATA_W-1:0] r_data;
  wire                     r_resp_err;
  wire                     r_last;

  vd_axi_slice #(
      .WIDTH(R_W)
  ) u_r_slice (
      .clk      (clk),
      .rst_n    (port_rst_n),
      .in_valid (m_axi_rvalid),
      .in_ready (m_axi_rready),
      .in_data  ({m_axi_rid, m_axi_rdata, m_axi_rresp[1], m_axi_rlast}),
      .out_valid(r_valid),
      .out_ready(1'b1),
      .out_data ({r_id, r_data, r_resp_err, r_last})
  );

  // BURSTS IN FLIGHT
  // The AR handshake is registered before it is counted, so ARREADY meets one flop only. Its
  // first beat leaves the R slice two cycles after the handshake at the earliest.
  reg                      ar_done_reg;
  wire                     ar_done;
  wire                     burst_done;
  reg  [OUTSTANDING_W-1:0] outstanding_reg;

  assign ar_done    = ar_done_reg;
  assign burst_done = r_valid && r_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_done_reg     <= 1'b0;
      outstanding_reg <= {OUTSTANDING_W{1'b0}};
    end else begin
      ar_done_reg <= m_axi_arvalid && m_axi_arready;
      case ({
        ar_done, burst_done
      })
        2'b10:   outstanding_reg <= outstanding_reg + 1'b1;
        2'b01:   outstanding_reg <= outstanding_reg - 1'b1;
        default: outstanding_reg <= outstanding_reg;
      endcase
    end
  end

  // RESPONSE REGISTER
  reg                     resp_valid_reg;
  reg [         ID_W-1:0] resp_id_reg;
  reg [`VD_BUSDATA_W-1:0] resp_data_reg;
  reg                     resp_err_reg;
  reg                     resp_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_reg <= 1'b0;
    end else begin
      resp_valid_reg <= r_valid;
    end
  end

  always @(posedge clk) begin
    if (r_valid) begin
      resp_id_reg   <= r_id;
      resp_data_reg <= r_data;
      resp_err_reg  <= r_resp_err;
      resp_last_reg <= r_last;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < NUM_PORTS; lane = lane + 1) begin : g_route
      localparam [ID_W-1:0] PORT_ID = lane;
      assign rd_resp_valid[lane] = resp_valid_reg && (resp_id_reg == PORT_ID);
    end
  endgenerate

  assign rd_resp_data = resp_data_reg;
  assign rd_resp_err = resp_err_reg;
  assign rd_resp_last = resp_last_reg;
  assign idle = (outstanding_reg == {OUTSTANDING_W{1'b0}}) && !ar_out_valid && !ar_done_reg &&
      !r_valid &&
      !resp_valid_reg;

endmodule
