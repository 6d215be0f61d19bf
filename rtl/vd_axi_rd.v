// Row read master routing reads to one or two ports and merging their beats by entry.
`include "vd_defines.vh"

module vd_axi_rd #(
    parameter NUM_READS = 256,
    parameter ROW_PORTS = 2     // 1 or 2
) (
    input wire clk,
    input wire rst_n,
    input wire port_rst_n0,  // port 0 slices
    // Port 1 has no slices in a one-port build.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire port_rst_n1,  // port 1 slices
    /* verilator lint_on UNUSEDSIGNAL */
    // Port name shared by every unit of the top level
    /* verilator lint_off SYMRSVDWORD */
    input wire abort,
    /* verilator lint_on SYMRSVDWORD */

    // Row reads from the miss tracker
    input  wire                   ar_valid,
    output wire                   ar_ready,
    input  wire [`VD_ENTRY_W-1:0] ar_entry,
    input  wire [ `VD_ADDR_W-1:0] ar_addr,
    input  wire [`VD_BEATS_W-1:0] ar_beats,
    // A one-port build sends every read to port 0.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                   ar_port,
    /* verilator lint_on UNUSEDSIGNAL */

    // Row beats to the miss tracker
    output wire                     rb_valid,
    input  wire                     rb_ready,
    output wire [  `VD_ENTRY_W-1:0] rb_entry,
    output wire [   `VD_BEAT_W-1:0] rb_beat,
    output wire [`VD_ROWDATA_W-1:0] rb_data,
    output wire                     rb_err,
    output wire                     rb_last,
    output wire                     rb_load,       // the beat register loads this cycle
    output wire [  `VD_ENTRY_W-1:0] rb_load_entry,

    output wire                   ar_start0,        // first burst accepted on port 0 last cycle
    output wire [`VD_ENTRY_W-1:0] ar_start0_entry,
    output wire                   ar_start1,        // first burst accepted on port 1 last cycle
    output wire [`VD_ENTRY_W-1:0] ar_start1_entry,

    // Reads withdrawn from the port queues at an abort
    output wire                   wd_valid,
    input  wire                   wd_ready,
    output wire [`VD_ENTRY_W-1:0] wd_entry,

    output wire row_pause,  // registered, one cycle behind the ports
    output wire evt_row_ar0,
    output wire evt_row_ar1,
    output wire evt_row_beat0,
    output wire evt_row_beat1,
    output wire evt_row_hold0,
    output wire evt_row_hold1,

    // AXI4 row read port 0
    output wire [  `VD_ENTRY_W-1:0] m_axi_row0_arid,
    output wire [   `VD_ADDR_W-1:0] m_axi_row0_araddr,
    output wire [              7:0] m_axi_row0_arlen,
    output wire [              2:0] m_axi_row0_arsize,
    output wire [              1:0] m_axi_row0_arburst,
    output wire                     m_axi_row0_arvalid,
    input  wire                     m_axi_row0_arready,
    input  wire [  `VD_ENTRY_W-1:0] m_axi_row0_rid,
    input  wire [`VD_ROWDATA_W-1:0] m_axi_row0_rdata,
    input  wire [              1:0] m_axi_row0_rresp,
    input  wire                     m_axi_row0_rlast,
    input  wire                     m_axi_row0_rvalid,
    output wire                     m_axi_row0_rready,

    // AXI4 row read port 1
    output wire [  `VD_ENTRY_W-1:0] m_axi_row1_arid,
    output wire [   `VD_ADDR_W-1:0] m_axi_row1_araddr,
    output wire [              7:0] m_axi_row1_arlen,
    output wire [              2:0] m_axi_row1_arsize,
    output wire [              1:0] m_axi_row1_arburst,
    output wire                     m_axi_row1_arvalid,
    // A one-port build ignores every input of port 1.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                     m_axi_row1_arready,
    input  wire [  `VD_ENTRY_W-1:0] m_axi_row1_rid,
    input  wire [`VD_ROWDATA_W-1:0] m_axi_row1_rdata,
    input  wire [              1:0] m_axi_row1_rresp,
    input  wire                     m_axi_row1_rlast,
    input  wire                     m_axi_row1_rvalid,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                     m_axi_row1_rready
);

  localparam INDEX_W = $clog2(NUM_READS);
  // Four reads a port cover a run of reads for one port while the other is being served.
  localparam QUEUE_DEPTH = (ROW_PORTS == 2) ? 4 : 0;

  // PORT 0
  wire                     rd0_valid;
  wire                     rd0_ready;
  wire                     wd0_valid;
  wire                     wd0_ready;
  wire [  `VD_ENTRY_W-1:0] wd0_entry;
  wire                     beat0_valid;
  wire                     beat0_ready;
  wire [  `VD_ENTRY_W-1:0] beat0_id;
  wire [`VD_ROWDATA_W-1:0] beat0_data;
  wire                     beat0_err;
  wire                     beat0_last;
  wire                     pin0_wait;
  wire                     pin0_take;

  vd_axi_rd_port #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_port0 (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_rst_n   (port_rst_n0),
      .abort        (abort),
      .rd_valid     (rd0_valid),
      .rd_ready     (rd0_ready),
      .rd_entry     (ar_entry),
      .rd_addr      (ar_addr),
      .rd_beats     (ar_beats),
      .wd_valid     (wd0_valid),
      .wd_ready     (wd0_ready),
      .wd_entry     (wd0_entry),
      .start        (ar_start0),
      .start_entry  (ar_start0_entry),
      .beat_valid   (beat0_valid),
      .beat_ready   (beat0_ready),
      .beat_id      (beat0_id),
      .beat_data    (beat0_data),
      .beat_err     (beat0_err),
      .beat_last    (beat0_last),
      .pin_wait     (pin0_wait),
      .pin_take     (pin0_take),
      .evt_ar       (evt_row_ar0),
      .evt_beat     (evt_row_beat0),
      .evt_hold     (evt_row_hold0),
      .m_axi_arid   (m_axi_row0_arid),
      .m_axi_araddr (m_axi_row0_araddr),
      .m_axi_arlen  (m_axi_row0_arlen),
      .m_axi_arsize (m_axi_row0_arsize),
      .m_axi_arburst(m_axi_row0_arburst),
      .m_axi_arvalid(m_axi_row0_arvalid),
      .m_axi_arready(m_axi_row0_arready),
      .m_axi_rid    (m_axi_row0_rid),
      .m_axi_rdata  (m_axi_row0_rdata),
      .m_axi_rresp  (m_axi_row0_rresp),
      .m_axi_rlast  (m_axi_row0_rlast),
      .m_axi_rvalid (m_axi_row0_rvalid),
      .m_axi_rready (m_axi_row0_rready)
  );

  // PORT 1, ROUTING AND ARBITER
  // The beat register takes one beat a cycle. With two ports it alternates between them
  // whenever both hold a beat, so neither waits behind more than one beat of the other.
  wire                     beat_free;
  wire [  `VD_ENTRY_W-1:0] sel_id;
  wire [`VD_ROWDATA_W-1:0] sel_data;
  wire                     sel_err;
  wire                     sel_last;
  wire                     r_fire;
  reg                      pause_reg;

  generate
    if (ROW_PORTS == 2) begin : g_port1
      wire                     rd1_ready;
      wire                     wd1_valid;
      wire [  `VD_ENTRY_W-1:0] wd1_entry;
      wire                     beat1_valid;
      wire [  `VD_ENTRY_W-1:0] beat1_id;
      wire [`VD_ROWDATA_W-1:0] beat1_data;
      wire                     beat1_err;
      wire                     beat1_last;
      wire                     pin1_wait;
      wire                     pin1_take;
      reg                      prefer1_reg;

      // The choice comes from flops alone, so the 512-bit select does not wait for rb_ready.
      wire                     take1 = beat1_valid && (!beat0_valid || prefer1_reg);

      vd_axi_rd_port #(
          .QUEUE_DEPTH(QUEUE_DEPTH)
      ) u_port1 (
          .clk          (clk),
          .rst_n        (rst_n),
          .port_rst_n   (port_rst_n1),
          .abort        (abort),
          .rd_valid     (ar_valid && ar_port),
          .rd_ready     (rd1_ready),
          .rd_entry     (ar_entry),
          .rd_addr      (ar_addr),
          .rd_beats     (ar_beats),
          .wd_valid     (wd1_valid),
          .wd_ready     (wd_ready && !wd0_valid),
          .wd_entry     (wd1_entry),
          .start        (ar_start1),
          .start_entry  (ar_start1_entry),
          .beat_valid   (beat1_valid),
          .beat_ready   (beat_free && take1),
          .beat_id      (beat1_id),
          .beat_data    (beat1_data),
          .beat_err     (beat1_err),
          .beat_last    (beat1_last),
          .pin_wait     (pin1_wait),
          .pin_take     (pin1_take),
          .evt_ar       (evt_row_ar1),
          .evt_beat     (evt_row_beat1),
          .evt_hold     (evt_row_hold1),
          .m_axi_arid   (m_axi_row1_arid),
          .m_axi_araddr (m_axi_row1_araddr),
          .m_axi_arlen  (m_axi_row1_arlen),
          .m_axi_arsize (m_axi_row1_arsize),
          .m_axi_arburst(m_axi_row1_arburst),
          .m_axi_arvalid(m_axi_row1_arvalid),
          .m_axi_arready(m_axi_row1_arready),
          .m_axi_rid    (m_axi_row1_rid),
          .m_axi_rdata  (m_axi_row1_rdata),
          .m_axi_rresp  (m_axi_row1_rresp),
          .m_axi_rlast  (m_axi_row1_rlast),
          .m_axi_rvalid (m_axi_row1_rvalid),
          .m_axi_rready (m_axi_row1_rready)
      );

      // In-order issue: a read for a full queue holds the next read for either port.
      assign rd0_valid = ar_valid && !ar_port;
      assign ar_ready = ar_port ? rd1_ready : rd0_ready;

      // Port 0 first, as the queues empty in a few cycles.
      assign wd_valid = wd0_valid || wd1_valid;
      assign wd_entry = wd0_valid ? wd0_entry : wd1_entry;
      assign wd0_ready = wd_ready;

      assign beat0_ready = beat_free && !take1;
      assign sel_id = take1 ? beat1_id : beat0_id;
      assign sel_data = take1 ? beat1_data : beat0_data;
      assign sel_err = take1 ? beat1_err : beat0_err;
      assign sel_last = take1 ? beat1_last : beat0_last;
      assign r_fire = beat_free && (beat0_valid || beat1_valid);

      always @(posedge clk) begin
        if (!rst_n) begin
          prefer1_reg <= 1'b0;
        end else if (r_fire) begin
          prefer1_reg <= !take1;
        end
      end

      // The watchdog pauses only while a beat waits at a port and neither port takes one.
      always @(posedge clk) begin
        if (!rst_n) begin
          pause_reg <= 1'b0;
        end else begin
          pause_reg <= (pin0_wait || pin1_wait) && !pin0_take && !pin1_take;
        end
      end
    end else begin : g_one_port
      assign rd0_valid   = ar_valid;
      assign ar_ready    = rd0_ready;
      assign wd_valid    = wd0_valid;
      assign wd_entry    = wd0_entry;
      assign wd0_ready   = wd_ready;
      assign beat0_ready = beat_free;
      assign sel_id      = beat0_id;
      assign sel_data    = beat0_data;
      assign sel_err     = beat0_err;
      assign sel_last    = beat0_last;
      assign r_fire      = beat_free && beat0_valid;

      always @(posedge clk) begin
        if (!rst_n) begin
          pause_reg <= 1'b0;
        end else begin
          pause_reg <= pin0_wait;
        end
      end

      assign ar_start1          = 1'b0;
      assign ar_start1_entry    = {`VD_ENTRY_W{1'b0}};
      assign evt_row_ar1        = 1'b0;
      assign evt_row_beat1      = 1'b0;
      assign evt_row_hold1      = 1'b0;
      assign m_axi_row1_arid    = {`VD_ENTRY_W{1'b0}};
      assign m_axi_row1_araddr  = {`VD_ADDR_W{1'b0}};
      assign m_axi_row1_arlen   = 8'd0;
      assign m_axi_row1_arsize  = `VD_AXI_SIZE_64B;
      assign m_axi_row1_arburst = `VD_AXI_BURST_INCR;
      assign m_axi_row1_arvalid = 1'b0;
      assign m_axi_row1_rready  = 1'b0;

      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_one_port = pin0_take;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  assign row_pause = pause_reg;

  // BEAT COUNTERS
  reg  [`VD_BEAT_W-1:0] next_beat_reg                                   [0:NUM_READS-1];
  reg  [`VD_BEAT_W-1:0] last_beat_reg                                   [0:NUM_READS-1];

  wire                  ar_fire = ar_valid && ar_ready;
  wire [   INDEX_W-1:0] r_index = sel_id[INDEX_W-1:0];
  wire [`VD_BEAT_W-1:0] r_beat = next_beat_reg[r_index];
  // The entry's beat count marks the row's last beat, and a last beat without RLAST poisons it.
  wire                  r_row_last = (r_beat == last_beat_reg[r_index]);

  genvar entry;
  generate
    for (entry = 0; entry < NUM_READS; entry = entry + 1) begin : g_entry
      always @(posedge clk) begin
        if (ar_fire && (ar_entry[INDEX_W-1:0] == entry)) begin
          next_beat_reg[entry] <= {`VD_BEAT_W{1'b0}};
          last_beat_reg[entry] <= ar_beats[`VD_BEAT_W-1:0] - 1'b1;
        end else if (r_fire && (r_index == entry)) begin
          next_beat_reg[entry] <= next_beat_reg[entry] + 1'b1;
        end
      end
    end
  endgenerate

  // BEAT REGISTER
  reg                     beat_valid_reg;
  reg [  `VD_ENTRY_W-1:0] beat_entry_reg;
  reg [   `VD_BEAT_W-1:0] beat_index_reg;
  reg [`VD_ROWDATA_W-1:0] beat_data_reg;
  reg                     beat_err_reg;
  reg                     beat_last_reg;

  assign beat_free = !beat_valid_reg || rb_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
    end else if (r_fire) begin
      beat_valid_reg <= 1'b1;
    end else if (rb_ready) begin
      beat_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (r_fire) begin
      beat_entry_reg <= sel_id;
      beat_index_reg <= r_beat;
      beat_data_reg  <= sel_data;
      beat_err_reg   <= sel_err || (r_row_last && !sel_last);
      beat_last_reg  <= r_row_last;
    end
  end

  assign rb_valid      = beat_valid_reg;
  assign rb_entry      = beat_entry_reg;
  assign rb_beat       = beat_index_reg;
  assign rb_data       = beat_data_reg;
  assign rb_err        = beat_err_reg;
  assign rb_last       = beat_last_reg;
  assign rb_load       = r_fire;
  assign rb_load_entry = sel_id;

endmodule
