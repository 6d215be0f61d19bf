// Top-level testbench of the embedding-bag engine.
module tb #(
    parameter NUM_SLOTS = 64,
    parameter NUM_READS = 256,
    parameter CACHE_KB  = 256,
    parameter TILE_DIM  = 16,
    parameter ROW_PORTS = 2
);
  import vd_tb_pkg::*;

  logic clk;
  logic rst_n;
  logic irq;

  // BUNDLES
  row_req_t row_req;
  row_rsp_t row_rsp;
  row_req_t row1_req;
  row_rsp_t row1_rsp;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  lite_req_t lite_req;
  lite_rsp_t lite_rsp;

  vd_clk_if clk_if (.clk(clk));

  // A netlist has its parameters built in, and the testbench's own must match them.
  vd_top #(
`ifndef VD_NETLIST
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_READS(NUM_READS),
      .CACHE_KB (CACHE_KB),
      .TILE_DIM (TILE_DIM),
      .ROW_PORTS(ROW_PORTS)
`endif
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awaddr     (lite_req.awaddr),
      .s_axil_awprot     (3'b000),
      .s_axil_awvalid    (lite_req.awvalid),
      .s_axil_awready    (lite_rsp.awready),
      .s_axil_wdata      (lite_req.wdata),
      .s_axil_wstrb      (lite_req.wstrb),
      .s_axil_wvalid     (lite_req.wvalid),
      .s_axil_wready     (lite_rsp.wready),
      .s_axil_bresp      (lite_rsp.bresp),
      .s_axil_bvalid     (lite_rsp.bvalid),
      .s_axil_bready     (lite_req.bready),
      .s_axil_araddr     (lite_req.araddr),
      .s_axil_arprot     (3'b000),
      .s_axil_arvalid    (lite_req.arvalid),
      .s_axil_arready    (lite_rsp.arready),
      .s_axil_rdata      (lite_rsp.rdata),
      .s_axil_rresp      (lite_rsp.rresp),
      .s_axil_rvalid     (lite_rsp.rvalid),
      .s_axil_rready     (lite_req.rready),
      .m_axi_row0_arid   (row_req.arid),
      .m_axi_row0_araddr (row_req.araddr),
      .m_axi_row0_arlen  (row_req.arlen),
      .m_axi_row0_arsize (row_req.arsize),
      .m_axi_row0_arburst(row_req.arburst),
      .m_axi_row0_arvalid(row_req.arvalid),
      .m_axi_row0_arready(row_rsp.arready),
      .m_axi_row0_rid    (row_rsp.rid),
      .m_axi_row0_rdata  (row_rsp.rdata),
      .m_axi_row0_rresp  (row_rsp.rresp),
      .m_axi_row0_rlast  (row_rsp.rlast),
      .m_axi_row0_rvalid (row_rsp.rvalid),
      .m_axi_row0_rready (row_req.rready),
      .m_axi_row1_arid   (row1_req.arid),
      .m_axi_row1_araddr (row1_req.araddr),
      .m_axi_row1_arlen  (row1_req.arlen),
      .m_axi_row1_arsize (row1_req.arsize),
      .m_axi_row1_arburst(row1_req.arburst),
      .m_axi_row1_arvalid(row1_req.arvalid),
      .m_axi_row1_arready(row1_rsp.arready),
      .m_axi_row1_rid    (row1_rsp.rid),
      .m_axi_row1_rdata  (row1_rsp.rdata),
      .m_axi_row1_rresp  (row1_rsp.rresp),
      .m_axi_row1_rlast  (row1_rsp.rlast),
      .m_axi_row1_rvalid (row1_rsp.rvalid),
      .m_axi_row1_rready (row1_req.rready),
      .m_axi_awid        (axi_req.awid),
      .m_axi_awaddr      (axi_req.awaddr),
      .m_axi_awlen       (axi_req.awlen),
      .m_axi_awsize      (axi_req.awsize),
      .m_axi_awburst     (axi_req.awburst),
      .m_axi_awvalid     (axi_req.awvalid),
      .m_axi_awready     (axi_rsp.awready),
      .m_axi_wdata       (axi_req.wdata),
      .m_axi_wstrb       (axi_req.wstrb),
      .m_axi_wlast       (axi_req.wlast),
      .m_axi_wvalid      (axi_req.wvalid),
      .m_axi_wready      (axi_rsp.wready),
      .m_axi_bid         (axi_rsp.bid),
      .m_axi_bresp       (axi_rsp.bresp),
      .m_axi_bvalid      (axi_rsp.bvalid),
      .m_axi_bready      (axi_req.bready),
      .m_axi_arid        (axi_req.arid),
      .m_axi_araddr      (axi_req.araddr),
      .m_axi_arlen       (axi_req.arlen),
      .m_axi_arsize      (axi_req.arsize),
      .m_axi_arburst     (axi_req.arburst),
      .m_axi_arvalid     (axi_req.arvalid),
      .m_axi_arready     (axi_rsp.arready),
      .m_axi_rid         (axi_rsp.rid),
      .m_axi_rdata       (axi_rsp.rdata),
      .m_axi_rresp       (axi_rsp.rresp),
      .m_axi_rlast       (axi_rsp.rlast),
      .m_axi_rvalid      (axi_rsp.rvalid),
      .m_axi_rready      (axi_req.rready),
      .irq               (irq)
  );

  // OUTPUT SAMPLES
  // The flops of a netlist change its outputs in the same time step as the rising edge, in a race
  // with the models, so the netlist build samples every output at the falling edge before it.
  row_req_t  row_seen;
  row_req_t  row1_seen;
  axi_req_t  axi_seen;
  lite_rsp_t lite_seen;
  logic      irq_seen;
`ifdef VD_NETLIST
  always @(negedge clk) begin : output_samples
    row_seen  <= row_req;
    row1_seen <= row1_req;
    axi_seen  <= axi_req;
    lite_seen <= lite_rsp;
    irq_seen  <= irq;
  end
`else
  assign row_seen  = row_req;
  assign row1_seen = row1_req;
  assign axi_seen  = axi_req;
  assign lite_seen = lite_rsp;
  assign irq_seen  = irq;
`endif

  // CLOCK
  initial begin
    clk = 0;
    forever #1 clk = ~clk;
  end

  vd_env env;
  bit    env_ready;
  bit    port1_ready;
  event  models_ticked;


  // MODELS
  always @(posedge clk) begin : models
    row_rsp_t  row_next;
    axi_rsp_t  axi_next;
    lite_req_t lite_next;
    bit        rst_n_next;
    env.tick(row_seen, row1_seen, axi_seen, lite_seen, irq_seen, row_next, axi_next, lite_next,
             rst_n_next);
    row_rsp  <= row_next;
    axi_rsp  <= axi_next;
    lite_req <= lite_next;
    rst_n    <= rst_n_next;
    ->models_ticked;
  end

  // BAGS IN FLIGHT
  // Bag headers and retirements come from the checker bound to the top, since no port shows them,
  // and so does the reset as the core sees it. A netlist has no checker inside, so its build goes
  // without this coverage.
`ifndef VD_NETLIST
  always @(posedge clk) begin : bags_in_flight
    if (env != null) begin
      if (dut.u_top_sva.ports_held || dut.u_top_sva.abort) env.cov.drop_bags();
      else begin
        if (dut.u_top_sva.rt_fire) env.cov.on_bag_retire(dut.u_top_sva.rt_emb_addr);
        if (dut.u_top_sva.hdr_fire) env.cov.on_bag_header(dut.u_top_sva.fq_emb_addr);
      end
    end
  end
`endif

  // COUNTER BACKDOOR
  // The counters are preloaded between edges so that the next count adds to the preloaded
  // value. The two saturation counters kept outside the register file and the checker's copy of
  // CNT_TILE_STALL take the same value. A netlist build has no such arrays and skips this.
`ifndef VD_NETLIST
  always @(negedge clk) begin : counter_backdoor
    if (env != null) begin
      env.counter_slots = $size(dut.u_regs.count_reg);
      foreach (env.counter_deposit[slot]) begin
        dut.u_regs.count_reg[slot] = env.counter_deposit[slot];
        if (slot == dut.u_regs.C_TILE_STALL) dut.u_top_sva.tile_stalls = env.counter_deposit[slot];
      end
      env.counter_deposit.delete();
      if (env.sat_deposit.exists(REG_ERR_SAT)) dut.u_regs.sat_reg = env.sat_deposit[REG_ERR_SAT];
      if (env.sat_deposit.exists(REG_ERR_INTER_SAT)) begin
        {dut.u_regs.inter_sat_high_reg, dut.u_regs.inter_sat_low_reg} =
            env.sat_deposit[REG_ERR_INTER_SAT];
        dut.u_regs.inter_sat_carry_reg = 1'b0;
      end
      env.sat_deposit.delete();
    end
  end
`endif

  // TEST
  initial begin
    string  name;
    vd_test test;
    rst_n = 0;
    row_rsp = '0;
    row1_rsp = '0;
    axi_rsp = '0;
    lite_req = '0;
    env = new(clk_if, NUM_SLOTS, NUM_READS, CACHE_KB, TILE_DIM, ROW_PORTS);
    env_ready = 1;
    wait (port1_ready);
    if (!$value$plusargs("CASE=%s", name)) name = "smoke";
    env.test_name = name;
    test = make_test(name, env);
    if (test == null) $fatal(1, "unknown test case %s", name);
    test.run();
  end

  // KNOWN PAYLOADS
  // The models turn port values into two-state numbers, so an unknown address, length, data byte
  // under its strobe or response at a handshake is caught here. The block comes after the test's
  // own process, so it leaves the seeds of the processes above unchanged.
  always @(posedge clk) begin : known_payloads
    if (env != null && rst_n === 1'b1) begin
      if (row_seen.arvalid === 1'b1 && row_rsp.arready && $isunknown(
              {row_seen.arid, row_seen.araddr, row_seen.arlen, row_seen.arsize, row_seen.arburst}
          )) begin
        vd_log::error($sformatf("row port 0: unknown AR payload at cycle %0d", env.cycle));
      end
      if (row1_seen.arvalid === 1'b1 && row1_rsp.arready && $isunknown(
              {row1_seen.arid, row1_seen.araddr, row1_seen.arlen, row1_seen.arsize, row1_seen.arburst}
          )) begin
        vd_log::error($sformatf("row port 1: unknown AR payload at cycle %0d", env.cycle));
      end
      if (axi_seen.arvalid === 1'b1 && axi_rsp.arready && $isunknown(
              {axi_seen.arid, axi_seen.araddr, axi_seen.arlen, axi_seen.arsize, axi_seen.arburst}
          )) begin
        vd_log::error($sformatf("256-bit port: unknown AR payload at cycle %0d", env.cycle));
      end
      if (axi_seen.awvalid === 1'b1 && axi_rsp.awready && $isunknown(
              {axi_seen.awid, axi_seen.awaddr, axi_seen.awlen, axi_seen.awsize, axi_seen.awburst}
          )) begin
        vd_log::error($sformatf("256-bit port: unknown AW payload at cycle %0d", env.cycle));
      end
      if (axi_seen.wvalid === 1'b1 && axi_rsp.wready) begin
        if ($isunknown({axi_seen.wstrb, axi_seen.wlast})) begin
          vd_log::error($sformatf("256-bit port: unknown wstrb or wlast at cycle %0d", env.cycle));
        end
        for (int i = 0; i < 32; i++) begin
          if (axi_seen.wstrb[i] === 1'b1 && $isunknown(axi_seen.wdata[8*i+:8])) begin
            vd_log::error(
                $sformatf(
                "256-bit port: unknown data in strobed byte %0d at cycle %0d", i, env.cycle));
          end
        end
      end
      if (lite_seen.rvalid === 1'b1 && lite_req.rready && $isunknown(
              {lite_seen.rdata, lite_seen.rresp}
          )) begin
        vd_log::error($sformatf("register slave: unknown read data at cycle %0d", env.cycle));
      end
      if (lite_seen.bvalid === 1'b1 && lite_req.bready && $isunknown(lite_seen.bresp)) begin
        vd_log::error($sformatf("register slave: unknown bresp at cycle %0d", env.cycle));
      end
    end
  end

  // ROW PORT 1
  // Port 1's model draws its latencies, stalls and errors in a process of its own, placed after
  // every other, so the draws of the older processes stay as they were. It answers after the
  // models block in each cycle, which works out the watchdog pause of both ports.
  initial begin : row_port1
    vd_row_mem    port1;
    vd_row_window window;
    wait (env_ready);
    port1  = new(1);
    window = new();
    env.attach_port1(port1, window);
    port1_ready = 1;
    forever begin
      @(models_ticked);
      row1_rsp <= env.tick_port1(row1_seen);
    end
  end
endmodule
