// Round-robin read arbiter for the 256-bit port, with R beats routed back by ID.
`include "vd_defines.vh"

module vd_axi_mux #(
    parameter NUM_PORTS = 4
) (
    input  wire                            clk,
    input  wire                            rst_n,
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
    input  wire [                     1:0] m_axi_rresp,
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
      .rst_n    (rst_n),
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

  // BURSTS IN FLIGHT
  wire                     ar_done;
  wire                     r_done;
  wire                     burst_done;
  reg  [OUTSTANDING_W-1:0] outstanding_reg;

  assign ar_done    = m_axi_arvalid && m_axi_arready;
  assign r_done     = m_axi_rvalid && m_axi_rready;
  assign burst_done = r_done && m_axi_rlast;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {OUTSTANDING_W{1'b0}};
    end else begin
      case ({
        ar_done, burst_done
      })
        2'b10:   outstanding_reg <= outstanding_reg + 1'b1;
        2'b01:   outstanding_reg <= outstanding_reg - 1'b1;
        default: outstanding_reg <= outstanding_reg;
      endcase
    end
  end

  // R STAGE
  // Every requester reserves space before it asks, so R is never held.
  reg                     rready_reg;
  reg                     resp_valid_reg;
  reg [         ID_W-1:0] resp_id_reg;
  reg [`VD_BUSDATA_W-1:0] resp_data_reg;
  reg                     resp_err_reg;
  reg                     resp_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rready_reg     <= 1'b0;
      resp_valid_reg <= 1'b0;
    end else begin
      rready_reg     <= 1'b1;
      resp_valid_reg <= r_done;
    end
  end

  always @(posedge clk) begin
    if (r_done) begin
      resp_id_reg   <= m_axi_rid;
      resp_data_reg <= m_axi_rdata;
      resp_err_reg  <= (m_axi_rresp == `VD_AXI_SLVERR) || (m_axi_rresp == `VD_AXI_DECERR);
      resp_last_reg <= m_axi_rlast;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < NUM_PORTS; lane = lane + 1) begin : g_route
      localparam [ID_W-1:0] PORT_ID = lane;
      assign rd_resp_valid[lane] = resp_valid_reg && (resp_id_reg == PORT_ID);
    end
  endgenerate

  assign m_axi_rready = rready_reg;
  assign rd_resp_data = resp_data_reg;
  assign rd_resp_err = resp_err_reg;
  assign rd_resp_last = resp_last_reg;
  assign idle = (outstanding_reg == {OUTSTANDING_W{1'b0}}) && !ar_out_valid && !resp_valid_reg;

endmodule
