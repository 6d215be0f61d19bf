// Row read master issuing ARs with the 4 KB split and routing R beats by entry.
`include "vd_defines.vh"

module vd_axi_rd #(
    parameter NUM_READS = 256
) (
    input wire clk,
    input wire rst_n,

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

    output wire row_hold,
    output wire evt_row_ar,
    output wire evt_row_beat,

    // AXI4 row read port
    output wire [  `VD_ENTRY_W-1:0] m_axi_row_arid,
    output wire [   `VD_ADDR_W-1:0] m_axi_row_araddr,
    output wire [              7:0] m_axi_row_arlen,
    output wire [              2:0] m_axi_row_arsize,
    output wire [              1:0] m_axi_row_arburst,
    output wire                     m_axi_row_arvalid,
    input  wire                     m_axi_row_arready,
    // IDs at or above NUM_READS are never issued, which leaves the top bits unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `VD_ENTRY_W-1:0] m_axi_row_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`VD_ROWDATA_W-1:0] m_axi_row_rdata,
    // Bit 1 of RRESP alone tells SLVERR and DECERR from OKAY and EXOKAY.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              1:0] m_axi_row_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     m_axi_row_rlast,
    input  wire                     m_axi_row_rvalid,
    output wire                     m_axi_row_rready
);

  localparam INDEX_W = $clog2(NUM_READS);
  localparam PAGE_W = 12;
  localparam BEAT_SHIFT = 6;  // 64-byte beats
  localparam ROOM_W = PAGE_W - BEAT_SHIFT + 1;
  localparam [ROOM_W-1:0] PAGE_BEATS = 1 << (PAGE_W - BEAT_SHIFT);

  // AR SPLIT
  // The first burst goes out straight from the tracker's register to start the entry's age at
  // its AR handshake. The second half of a split row follows from a local register.
  reg                    second_valid_reg;
  reg  [`VD_ENTRY_W-1:0] second_entry_reg;
  reg  [ `VD_ADDR_W-1:0] second_addr_reg;
  reg  [`VD_BEATS_W-1:0] second_beats_reg;

  wire [     ROOM_W-1:0] room = PAGE_BEATS - {1'b0, ar_addr[PAGE_W-1:BEAT_SHIFT]};
  wire                   split = {{(ROOM_W - `VD_BEATS_W) {1'b0}}, ar_beats} > room;
  wire [`VD_BEATS_W-1:0] first_beats = split ? room[`VD_BEATS_W-1:0] : ar_beats;
  wire [`VD_BEATS_W-1:0] burst_beats = second_valid_reg ? second_beats_reg : first_beats;
  wire                   ar_fire = ar_valid && ar_ready;

  assign ar_ready = !second_valid_reg && m_axi_row_arready;

  always @(posedge clk) begin
    if (!rst_n) begin
      second_valid_reg <= 1'b0;
    end else if (ar_fire && split) begin
      second_valid_reg <= 1'b1;
    end else if (m_axi_row_arready) begin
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

  assign m_axi_row_arvalid = second_valid_reg || ar_valid;
  assign m_axi_row_arid = second_valid_reg ? second_entry_reg : ar_entry;
  assign m_axi_row_araddr = second_valid_reg ? second_addr_reg : ar_addr;
  assign m_axi_row_arlen = {{(8 - `VD_BEATS_W) {1'b0}}, burst_beats - 1'b1};
  assign m_axi_row_arsize = `VD_AXI_SIZE_64B;
  assign m_axi_row_arburst = `VD_AXI_BURST_INCR;

  // BEAT COUNTERS
  reg  [`VD_BEAT_W-1:0] next_beat_reg                                   [0:NUM_READS-1];
  reg  [`VD_BEAT_W-1:0] last_beat_reg                                   [0:NUM_READS-1];

  wire [   INDEX_W-1:0] r_index = m_axi_row_rid[INDEX_W-1:0];
  wire [`VD_BEAT_W-1:0] r_beat = next_beat_reg[r_index];
  wire                  r_fire = m_axi_row_rvalid && m_axi_row_rready;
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
  reg                     run_reg;
  reg                     beat_valid_reg;
  reg [  `VD_ENTRY_W-1:0] beat_entry_reg;
  reg [   `VD_BEAT_W-1:0] beat_index_reg;
  reg [`VD_ROWDATA_W-1:0] beat_data_reg;
  reg                     beat_err_reg;
  reg                     beat_last_reg;

  assign m_axi_row_rready = run_reg && (!beat_valid_reg || rb_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg        <= 1'b0;
      beat_valid_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
      if (r_fire) begin
        beat_valid_reg <= 1'b1;
      end else if (rb_ready) begin
        beat_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (r_fire) begin
      beat_entry_reg <= m_axi_row_rid;
      beat_index_reg <= r_beat;
      beat_data_reg  <= m_axi_row_rdata;
      beat_err_reg   <= m_axi_row_rresp[1] || (r_row_last && !m_axi_row_rlast);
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
  assign rb_load_entry = m_axi_row_rid;

  // EVENTS
  assign row_hold      = m_axi_row_rvalid && !m_axi_row_rready;
  assign evt_row_ar    = m_axi_row_arvalid && m_axi_row_arready;
  assign evt_row_beat  = r_fire;

endmodule
