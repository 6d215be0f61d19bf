// Reset and register reads of the top-level netlist, started from unknown values.
`timescale 1ns / 1ps

module tb_gate #(
    parameter NUM_SLOTS = 64,
    parameter NUM_READS = 256,
    parameter CACHE_KB  = 256,
    parameter TILE_DIM  = 16
);
  localparam int ResetCycles = 16;
  localparam int KnownCycles = 200;
  localparam int SweepReads = 4000;
  localparam int ReplyCycles = 64;

  logic clk = 1'b0;
  logic rst_n;
  int   errors = 0;

  always #1.0417 clk = ~clk;

  // REGISTER SLAVE
  logic [11:0] s_axil_awaddr;
  logic s_axil_awvalid;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic s_axil_arvalid;
  logic s_axil_rready;
  wire s_axil_awready;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;

  // MEMORY PORTS
  // The engine stays disabled, so no request is answered.
  wire [7:0] m_axi_row0_arid;
  wire [63:0] m_axi_row0_araddr;
  wire [7:0] m_axi_row0_arlen;
  wire [2:0] m_axi_row0_arsize;
  wire [1:0] m_axi_row0_arburst;
  wire m_axi_row0_arvalid;
  wire m_axi_row0_rready;
  wire m_axi_row1_arvalid;
  wire m_axi_row1_rready;
  wire [3:0] m_axi_awid;
  wire [63:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awvalid;
  wire [255:0] m_axi_wdata;
  wire [31:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire [3:0] m_axi_arid;
  wire [63:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire irq;

  vd_top u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (3'd0),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (3'd0),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .m_axi_row0_arid   (m_axi_row0_arid),
      .m_axi_row0_araddr (m_axi_row0_araddr),
      .m_axi_row0_arlen  (m_axi_row0_arlen),
      .m_axi_row0_arsize (m_axi_row0_arsize),
      .m_axi_row0_arburst(m_axi_row0_arburst),
      .m_axi_row0_arvalid(m_axi_row0_arvalid),
      .m_axi_row0_arready(1'b0),
      .m_axi_row0_rid    (8'd0),
      .m_axi_row0_rdata  (512'd0),
      .m_axi_row0_rresp  (2'd0),
      .m_axi_row0_rlast  (1'b0),
      .m_axi_row0_rvalid (1'b0),
      .m_axi_row0_rready (m_axi_row0_rready),
      .m_axi_row1_arid   (),
      .m_axi_row1_araddr (),
      .m_axi_row1_arlen  (),
      .m_axi_row1_arsize (),
      .m_axi_row1_arburst(),
      .m_axi_row1_arvalid(m_axi_row1_arvalid),
      .m_axi_row1_arready(1'b0),
      .m_axi_row1_rid    (8'd0),
      .m_axi_row1_rdata  (512'd0),
      .m_axi_row1_rresp  (2'd0),
      .m_axi_row1_rlast  (1'b0),
      .m_axi_row1_rvalid (1'b0),
      .m_axi_row1_rready (m_axi_row1_rready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (1'b0),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (1'b0),
      .m_axi_bid        (4'd0),
      .m_axi_bresp      (2'd0),
      .m_axi_bvalid     (1'b0),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (1'b0),
      .m_axi_rid        (4'd0),
      .m_axi_rdata      (256'd0),
      .m_axi_rresp      (2'd0),
      .m_axi_rlast      (1'b0),
      .m_axi_rvalid     (1'b0),
      .m_axi_rready     (m_axi_rready),
      .irq              (irq)
  );

  // CONTROL OUTPUTS
  wire [13:0] valid_ready = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_row0_arvalid,
    m_axi_row0_rready,
    m_axi_row1_arvalid,
    m_axi_row1_rready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready
  };
  wire [14:0] control = {valid_ready, irq};

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic read_register(input logic [11:0] address, output logic [31:0] data,
                               output logic [1:0] response);
    int waited = 0;
    @(negedge clk);
    s_axil_araddr  = address;
    s_axil_arvalid = 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (s_axil_arready !== 1'b1 && waited < ReplyCycles);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    while (s_axil_rvalid !== 1'b1 && waited < ReplyCycles) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= ReplyCycles) fail($sformatf("no read reply from 0x%03h", address));
    data = s_axil_rdata;
    response = s_axil_rresp;
    @(posedge clk);
  endtask

  task automatic expect_register(input logic [11:0] address, input logic [31:0] mask,
                                 input logic [31:0] expected, input string name);
    logic [31:0] data;
    logic [ 1:0] response;
    read_register(address, data, response);
    if (response !== 2'b00) fail($sformatf("%s read response %b", name, response));
    if ((data & mask) !== (expected & mask))
      fail($sformatf("%s read 0x%08h, expected 0x%08h under mask 0x%08h", name, data, expected, mask
           ));
    else $display("%s = 0x%08h", name, data);
  endtask

  // KNOWN CONTROL OUTPUTS
  // Sampled at each falling edge from the first rising edge after reset.
  int   known_checks = 0;
  logic checking = 1'b0;
  always @(negedge clk) begin
    if (checking) begin
      known_checks++;
      if ($isunknown(control)) fail($sformatf("control outputs unknown after reset: %b", control));
      if (m_axi_wvalid === 1'b1 && $isunknown(m_axi_wlast)) fail("wlast unknown with wvalid high");
    end
  end

  // SEQUENCE
  initial begin
    logic [31:0] status;
    logic [1:0] response;
    int sweep_reads;
    rst_n = 1'b0;
    s_axil_awaddr = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b1;
    s_axil_araddr = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b1;

    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    if (valid_ready !== '0) fail($sformatf("valid or ready not low in reset: %b", valid_ready));
    rst_n = 1'b1;
    @(posedge clk);
    @(negedge clk);
    checking = 1'b1;
    repeat (KnownCycles) @(posedge clk);

    expect_register(12'h000, 32'hffff_ffff, 32'h5644_454d, "ID");
    expect_register(12'h00c, 32'hffff_ffff, 32'h0001_0300, "VERSION");
    expect_register(12'h004, 32'hffff_ffff, {NUM_SLOTS[15:0], NUM_READS[15:0]}, "CONFIG0");
    expect_register(12'h008, 32'h00ff_ffff, {8'd0, TILE_DIM[7:0], CACHE_KB[15:0]}, "CONFIG1");
    expect_register(12'h010, 32'hffff_ffff, 32'h0000_0000, "CONTROL");

    // The post-reset sweep ends with the engine idle
    sweep_reads = 0;
    do begin
      read_register(12'h014, status, response);
      sweep_reads++;
    end while (status[2] !== 1'b0 && sweep_reads < SweepReads);
    if (status[2] !== 1'b0 || status[3] !== 1'b1 || status[0] !== 1'b0)
      fail($sformatf("STATUS 0x%08h after the sweep, expected SWEEP and BUSY low, IDLE high", status
           ));
    else $display("STATUS = 0x%08h after the sweep", status);

    if (known_checks < KnownCycles) fail("too few cycles checked");
    $display("%0d cycles with every control output known, %0d errors", known_checks, errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end
endmodule
