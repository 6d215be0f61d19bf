// One row read port with its AR queue, 4 KB split, register slices and port events.
`include "vd_defines.vh"

module vd_axi_rd_port #(
    parameter QUEUE_DEPTH = 4  // 0 takes the tracker's read straight into the split
) (
    input wire clk,
    input wire rst_n,
    input wire port_rst_n,  // port slices
    // Port name shared by every unit of the top level
    /* verilator lint_off SYMRSVDWORD */
    input wire abort,
    /* verilator lint_on SYMRSVDWORD */

    // Row reads routed to this port
    input  wire                   rd_valid,
    output wire                   rd_ready,
    input  wire [`VD_ENTRY_W-1:0] rd_entry,
    input  wire [ `VD_ADDR_W-1:0] rd_addr,
    input  wire [`VD_BEATS_W-1:0] rd_beats,

    // Reads withdrawn from the queue at an abort
    output wire                   wd_valid,
    input  wire                   wd_ready,
    output wire [`VD_ENTRY_W-1:0] wd_entry,

    output wire                   start,       // first burst accepted last cycle
    output wire [`VD_ENTRY_W-1:0] start_entry,

    // Beats to the port arbiter
    output wire                     beat_valid,
    input  wire                     beat_ready,
    output wire [  `VD_ENTRY_W-1:0] beat_id,
    output wire [`VD_ROWDATA_W-1:0] beat_data,
    output wire                     beat_err,    // SLVERR or DECERR
    output wire                     beat_last,   // RLAST

    output wire pin_wait,  // R beat held at the pins this cycle
    output wire pin_take,  // R handshake this cycle
    output wire evt_ar,
    output wire evt_beat,
    output wire evt_hold,

    // AXI4 row read port
    output wire [  `VD_ENTRY_W-1:0] m_axi_arid,
    output wire [   `VD_ADDR_W-1:0] m_axi_araddr,
    output wire [              7:0] m_axi_arlen,
    output wire [              2:0] m_axi_arsize,
    output wire [              1:0] m_axi_arburst,
    output wire                     m_axi_arvalid,
    input  wire                     m_axi_arready,
    input  wire [  `VD_ENTRY_W-1:0] m_axi_rid,
    input  wire [`VD_ROWDATA_W-1:0] m_axi_rdata,
    // Bit 1 of RRESP alone tells SLVERR and DECERR from OKAY and EXOKAY.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     m_axi_rlast,
    input  wire                     m_axi_rvalid,
    output wire                     m_axi_rready
);

  localparam PAGE_W = 12;
  localparam BEAT_SHIFT = 6;  // 64-byte beats
  localparam ROOM_W = PAGE_W - BEAT_SHIFT + 1;
  localparam [ROOM_W-1:0] PAGE_BEATS = 1 << (PAGE_W - BEAT_SHIFT);
  localparam READ_W = `VD_ENTRY_W + `VD_ADDR_W + `VD_BEATS_W;
  localparam AR_W = 1 + `VD_ENTRY_W + `VD_ADDR_W + 8;
  localparam R_W = `VD_ENTRY_W + `VD_ROWDATA_W + 2;

  // READ AT THE HEAD
  // The split takes the head of the port's queue, or the tracker's read where there is none.
  // A read is withheld in the abort cycle, so that only the slice and a split's second half
  // can still reach the pins afterwards.
  reg                        second_wait_reg;  // low half of the next page being formed
  reg                        second_high_reg;  // high half of the next page being formed
  reg                        second_valid_reg;
  reg  [    `VD_ENTRY_W-1:0] second_entry_reg;
  reg  [`VD_ADDR_W-1:PAGE_W] second_page_reg;  // page of the first half
  reg  [     `VD_ADDR_W-1:0] second_addr_reg;
  reg  [    `VD_BEATS_W-1:0] second_beats_reg;
  wire                       second_busy = second_wait_reg || second_high_reg || second_valid_reg;

  wire                       ar_slice_ready;
  wire                       head_valid;
  wire                       head_hold;
  wire [    `VD_ENTRY_W-1:0] head_entry;
  wire [     `VD_ADDR_W-1:0] head_addr;
  wire [    `VD_BEATS_W-1:0] head_beats;
  wire                       head_go = head_valid && !head_hold && !second_busy && !abort;
  wire                       head_fire = head_go && ar_slice_ready;

  generate
    if (QUEUE_DEPTH > 0) begin : g_queue
      // AR QUEUE
      // An abort withdraws every read still queued. Their entries go back to the tracker's
      // free list one a cycle, and nothing is pushed until the queue is empty.
      reg                              withdraw_reg;
      wire                             queue_valid;
      wire                             queue_ready;
      wire [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
      wire                             wd_fire = withdraw_reg && wd_ready;
      wire                             queue_last = (queue_count == 1);

      assign rd_ready = queue_ready && !withdraw_reg && !abort;

      vd_fifo #(
          .WIDTH(READ_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_ar_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (1'b0),
          .in_valid (rd_valid && rd_ready),
          .in_ready (queue_ready),
          .in_data  ({rd_entry, rd_addr, rd_beats}),
          .out_valid(queue_valid),
          .out_ready(head_fire || wd_fire),
          .out_data ({head_entry, head_addr, head_beats}),
          .count    (queue_count)
      );

      always @(posedge clk) begin
        if (!rst_n) begin
          withdraw_reg <= 1'b0;
        end else if (abort) begin
          withdraw_reg <= queue_valid && !(wd_fire && queue_last);
        end else if (wd_fire && queue_last) begin
          withdraw_reg <= 1'b0;
        end
      end

      assign head_valid = queue_valid;
      assign head_hold  = withdraw_reg;
      assign wd_valid   = withdraw_reg;
      assign wd_entry   = head_entry;
    end else begin : g_direct
      assign rd_ready   = !second_busy && ar_slice_ready && !abort;
      assign head_valid = rd_valid;
      assign head_hold  = 1'b0;
      assign head_entry = rd_entry;
      assign head_addr  = rd_addr;
      assign head_beats = rd_beats;
      assign wd_valid   = 1'b0;
      assign wd_entry   = {`VD_ENTRY_W{1'b0}};

      // Nothing is queued here, so nothing is withdrawn.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_direct = wd_ready;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // AR SPLIT
  // The second half of a split row follows from a local register. Both halves enter the port
  // slice, whose registered ready is all the queue sees of ARREADY.
  wire [     ROOM_W-1:0] room = PAGE_BEATS - {1'b0, head_addr[PAGE_W-1:BEAT_SHIFT]};
  wire                   split = {{(ROOM_W - `VD_BEATS_W) {1'b0}}, head_beats} > room;
  wire [`VD_BEATS_W-1:0] first_beats = split ? room[`VD_BEATS_W-1:0] : head_beats;
  wire [`VD_BEATS_W-1:0] burst_beats = second_valid_reg ? second_beats_reg : first_beats;

  // The second half waits two cycles while its page is incremented in two 26-bit sections
  // between registers, because synthesis builds a long add as one ripple chain. Rows that
  // cross a page are rare.
  localparam PAGE_BITS = `VD_ADDR_W - PAGE_W;
  localparam PAGE_LOW_W = PAGE_BITS / 2;
  wire [PAGE_LOW_W:0] page_low_next = {1'b0, second_page_reg[PAGE_W+:PAGE_LOW_W]} + 1'b1;
  wire [`VD_ADDR_W-1:PAGE_W+PAGE_LOW_W] page_high = second_page_reg[`VD_ADDR_W-1:PAGE_W+PAGE_LOW_W];
  reg page_carry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      second_wait_reg  <= 1'b0;
      second_high_reg  <= 1'b0;
      second_valid_reg <= 1'b0;
    end else begin
      second_wait_reg <= head_fire && split;
      second_high_reg <= second_wait_reg;
      if (second_high_reg) begin
        second_valid_reg <= 1'b1;
      end else if (ar_slice_ready) begin
        second_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (head_fire && split) begin
      second_entry_reg <= head_entry;
      second_page_reg  <= head_addr[`VD_ADDR_W-1:PAGE_W];
      second_beats_reg <= head_beats - first_beats;
    end
    if (second_wait_reg) begin
      second_page_reg[PAGE_W+:PAGE_LOW_W] <= page_low_next[PAGE_LOW_W-1:0];
      page_carry_reg <= page_low_next[PAGE_LOW_W];
    end
    if (second_high_reg) begin
      second_addr_reg <= {
        page_high + {{(PAGE_BITS - PAGE_LOW_W - 1) {1'b0}}, page_carry_reg},
        second_page_reg[PAGE_W+:PAGE_LOW_W],
        {PAGE_W{1'b0}}
      };
    end
  end

  // AR SLICE
  // Each burst carries a flag marking the row's first burst, whose handshake starts the age.
  wire                   burst_first = !second_valid_reg;
  wire [`VD_ENTRY_W-1:0] burst_entry = second_valid_reg ? second_entry_reg : head_entry;
  wire [ `VD_ADDR_W-1:0] burst_addr = second_valid_reg ? second_addr_reg : head_addr;
  wire [            7:0] burst_len = {{(8 - `VD_BEATS_W) {1'b0}}, burst_beats - 1'b1};
  wire                   port_first;
  wire                   port_ar_fire = m_axi_arvalid && m_axi_arready;

  vd_axi_slice #(
      .WIDTH(AR_W)
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (port_rst_n),
      .in_valid (second_valid_reg || head_go),
      .in_ready (ar_slice_ready),
      .in_data  ({burst_first, burst_entry, burst_addr, burst_len}),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data ({port_first, m_axi_arid, m_axi_araddr, m_axi_arlen})
  );

  assign m_axi_arsize  = `VD_AXI_SIZE_64B;
  assign m_axi_arburst = `VD_AXI_BURST_INCR;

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
    start_entry_reg <= m_axi_arid;
  end

  assign start       = start_reg;
  assign start_entry = start_entry_reg;

  // R SLICE
  // Its output register holds the port's beat while the arbiter serves the other port.
  vd_axi_slice #(
      .WIDTH(R_W)
  ) u_r_slice (
      .clk      (clk),
      .rst_n    (port_rst_n),
      .in_valid (m_axi_rvalid),
      .in_ready (m_axi_rready),
      .in_data  ({m_axi_rid, m_axi_rdata, m_axi_rresp[1], m_axi_rlast}),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data ({beat_id, beat_data, beat_err, beat_last})
  );

  // EVENTS
  // Port events are registered, so the watchdog prescaler and the counters see them one cycle
  // late. The prescaler's age start is delayed by the same cycle.
  reg hold_reg;
  reg ar_reg;
  reg beat_reg;

  assign pin_wait = m_axi_rvalid && !m_axi_rready;
  assign pin_take = m_axi_rvalid && m_axi_rready;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg <= 1'b0;
      ar_reg   <= 1'b0;
      beat_reg <= 1'b0;
    end else begin
      hold_reg <= pin_wait;
      ar_reg   <= port_ar_fire;
      beat_reg <= pin_take;
    end
  end

  assign evt_ar   = ar_reg;
  assign evt_beat = beat_reg;
  assign evt_hold = hold_reg;

endmodule
