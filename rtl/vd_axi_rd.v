// Row read master issuing ARs with the 4 KB split and routing R beats by entry.
`include "vd_defines.vh"

module vd_axi_rd #(
    parameter NUM_READS = 256
) (
    input wire clk,
    input wire rst_n,
    input wire port_rst_n, // port slices

    // Row reads from the miss tracker
    input  wire                   ar_valid,
    output wire                   ar_ready,
    input  wire [`VD_ENTRY_W-1:0] ar_entry,
    input  wire [ `VD_ADDR_W-1:0] ar_addr,
    input  wire [`VD_BEATS_W-1:0] ar_beats,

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

    output wire                   ar_start,       // first burst accepted last cycle
    output wire [`VD_ENTRY_W-1:0] ar_start_entry,

    output wire row_hold,  // registered, one cycle behind the port
    output wire evt_row_ar,
    output wire evt_row_beat,

    // AXI4 row read port
    output wire [  `VD_ENTRY_W-1:0] m_axi_row0_arid,
    output wire [   `VD_ADDR_W-1:0] m_axi_row0_araddr,
    output wire [              7:0] m_axi_row0_arlen,
    output wire [              2:0] m_axi_row0_arsize,
    output wire [              1:0] m_axi_row0_arburst,
    output wire                     m_axi_row0_arvalid,
    input  wire                     m_axi_row0_arready,
    // IDs at or above NUM_READS are never issued, which leaves the top bits unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `VD_ENTRY_W-1:0] m_axi_row0_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`VD_ROWDATA_W-1:0] m_axi_row0_rdata,
    // Bit 1 of RRESP alone tells SLVERR and DECERR from OKAY and EXOKAY.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              1:0] m_axi_row0_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     m_axi_row0_rlast,
    input  wire                     m_axi_row0_rvalid,
    output wire                     m_axi_row0_rready
);

  localparam INDEX_W = $clog2(NUM_READS);
  localparam PAGE_W = 12;
  localparam BEAT_SHIFT = 6;  // 64-byte beats
  localparam ROOM_W = PAGE_W - BEAT_SHIFT + 1;
  localparam [ROOM_W-1:0] PAGE_BEATS = 1 << (PAGE_W - BEAT_SHIFT);
  localparam AR_W = 1 + `VD_ENTRY_W + `VD_ADDR_W + 8;
  localparam R_W = `VD_ENTRY_W + `VD_ROWDATA_W + 2;

  // AR SPLIT
  // The second half of a split row follows from a local register. Both halves enter the port
  // slice, whose registered ready is all the miss tracker sees of ARREADY.
  reg                    second_valid_reg;
  reg  [`VD_ENTRY_W-1:0] second_entry_reg;
  reg  [ `VD_ADDR_W-1:0] second_addr_reg;
  reg  [`VD_BEATS_W-1:0] second_beats_reg;

  wire                   ar_slice_ready;
  wire [     ROOM_W-1:0] room = PAGE_BEATS - {1'b0, ar_addr[PAGE_W-1:BEAT_SHIFT]};
  wire                   split = {{(ROOM_W - `VD_BEATS_W) {1'b0}}, ar_beats} > room;
  wire [`VD_BEATS_W-1:0] first_beats = split ? room[`VD_BEATS_W-1:0] : ar_beats;
  wire [`VD_BEATS_W-1:0] burst_beats = second_valid_reg ? second_beats_reg : first_beats;
  wire                   ar_fire = ar_valid && ar_ready;

  assign ar_ready = !second_valid_reg && ar_slice_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      second_valid_reg <= 1'b0;
    end else if (ar_fire && split) begin
      second_valid_reg <= 1'b1;
    end else if (ar_slice_ready) begin
      second_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_fire && split) begin
      second_entry_reg <= ar_entry;
      second_addr_reg  <= {ar_addr[`VD_ADDR_W-1:PAGE_W] + 1'b1, {PAGE_W{1'b0}}};
      second_beats_reg <= ar_beats - first_beats;
    end
  end

  // AR SLICE
  // Each burst carries a flag marking the row's first burst, whose handshake starts the age.
  wire                   burst_first = !second_valid_reg;
  wire [`VD_ENTRY_W-1:0] burst_entry = second_valid_reg ? second_entry_reg : ar_entry;
  wire [ `VD_ADDR_W-1:0] burst_addr = second_valid_reg ? second_addr_reg : ar_addr;
  wire [            7:0] burst_len = {{(8 - `VD_BEATS_W) {1'b0}}, burst_beats - 1'b1};
  wire                   port_first;
  wire                   port_ar_fire = m_axi_row0_arvalid && m_axi_row0_arready;

  vd_axi_slice #(
      .WIDTH(AR_W)
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (port_rst_n),
      .in_valid (second_valid_reg || ar_valid),
      .in_ready (ar_slice_ready),
      .in_data  ({burst_first, burst_entry, burst_addr, burst_len}),
      .out_valid(m_axi_row0_arvalid),
      .out_ready(m_axi_row0_arready),
      .out_data ({port_first, m_axi_row0_arid, m_axi_row0_araddr, m_axi_row0_arlen})
  );

  assign m_axi_row0_arsize  = `VD_AXI_SIZE_64B;
  assign m_axi_row0_arburst = `VD_AXI_BURST_INCR;

  // AGE START
  reg                   start_reg;
  reg [`VD_ENTRY_W-1:0] start_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_reg <= 1'b0;
    end else begin
      start_reg <= port_ar_fire && port_first;
    end
  end

  always @(posedge clk) begin
    start_entry_reg <= m_axi_row0_arid;
  end

  assign ar_start       = start_reg;
  assign ar_start_entry = start_entry_reg;

  // R SLICE
  wire                     r_valid;
  wire                     r_ready;
  wire [  `VD_ENTRY_W-1:0] r_id;
  wire [`VD_ROWDATA_W-1:0] r_data;
  wire                     r_resp_err;
  wire                     r_last;

  vd_axi_slice #(
      .WIDTH(R_W)
  ) u_r_slice (
      .clk      (clk),
      .rst_n    (port_rst_n),
      .in_valid (m_axi_row0_rvalid),
      .in_ready (m_axi_row0_rready),
      .in_data  ({m_axi_row0_rid, m_axi_row0_rdata, m_axi_row0_rresp[1], m_axi_row0_rlast}),
      .out_valid(r_valid),
      .out_ready(r_ready),
      .out_data ({r_id, r_data, r_resp_err, r_last})
  );

  // BEAT COUNTERS
  reg  [`VD_BEAT_W-1:0] next_beat_reg                                   [0:NUM_READS-1];
  reg  [`VD_BEAT_W-1:0] last_beat_reg                                   [0:NUM_READS-1];

  wire [   INDEX_W-1:0] r_index = r_id[INDEX_W-1:0];
  wire [`VD_BEAT_W-1:0] r_beat = next_beat_reg[r_index];
  wire                  r_fire = r_valid && r_ready;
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

  assign r_ready = !beat_valid_reg || rb_ready;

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
      beat_entry_reg <= r_id;
      beat_index_reg <= r_beat;
      beat_data_reg  <= r_data;
      beat_err_reg   <= r_resp_err || (r_row_last && !r_last);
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
  assign rb_load_entry = r_id;

  // EVENTS
  // Port events are registered, so the watchdog prescaler and the counters see them one cycle
  // late. The prescaler's age start is delayed by the same cycle.
  reg row_hold_reg;
  reg row_ar_reg;
  reg row_beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      row_hold_reg <= 1'b0;
      row_ar_reg   <= 1'b0;
      row_beat_reg <= 1'b0;
    end else begin
      row_hold_reg <= m_axi_row0_rvalid && !m_axi_row0_rready;
      row_ar_reg   <= port_ar_fire;
      row_beat_reg <= m_axi_row0_rvalid && m_axi_row0_rready;
    end
  end

  assign row_hold     = row_hold_reg;
  assign evt_row_ar   = row_ar_reg;
  assign evt_row_beat = row_beat_reg;

endmodule
