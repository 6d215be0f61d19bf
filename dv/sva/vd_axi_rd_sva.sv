// Checker for the row read master's AXI port and beat channel.
module vd_axi_rd_sva #(
    parameter int NUM_READS = 256
) (
    input logic         clk,
    input logic         rst_n,
    input logic         port_rst_n,
    input logic         ar_valid,
    input logic         ar_ready,
    input logic [  7:0] ar_entry,
    input logic [  3:0] ar_beats,
    input logic         split,
    input logic         port_first,
    input logic         ar_start,
    input logic [  7:0] ar_start_entry,
    input logic         rb_valid,
    input logic         rb_ready,
    input logic [  7:0] rb_entry,
    input logic [  2:0] rb_beat,
    input logic [511:0] rb_data,
    input logic         rb_err,
    input logic         rb_last,
    input logic [  7:0] m_axi_row0_arid,
    input logic [ 63:0] m_axi_row0_araddr,
    input logic [  7:0] m_axi_row0_arlen,
    input logic [  2:0] m_axi_row0_arsize,
    input logic [  1:0] m_axi_row0_arburst,
    input logic         m_axi_row0_arvalid,
    input logic         m_axi_row0_arready,
    input logic [  7:0] m_axi_row0_rid,
    input logic         m_axi_row0_rvalid,
    input logic         m_axi_row0_rready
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

  default clocking cb @(posedge clk);
  endclocking

  int failures = 0;

  function automatic void report(string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  localparam int INDEX_W = $clog2(NUM_READS);

  wire ar_fire = m_axi_row0_arvalid && m_axi_row0_arready;
  wire [INDEX_W-1:0] ar_index = m_axi_row0_arid[INDEX_W-1:0];
  wire [INDEX_W-1:0] r_index = m_axi_row0_rid[INDEX_W-1:0];
  wire r_fire = m_axi_row0_rvalid && m_axi_row0_rready;

  // BEATS OUTSTANDING PER ID
  int outstanding[NUM_READS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < NUM_READS; id++) outstanding[id] <= 0;
    end else begin
      for (int id = 0; id < NUM_READS; id++) begin
        outstanding[id] <= outstanding[id] +
            ((ar_fire && int'(m_axi_row0_arid) == id) ? int'(m_axi_row0_arlen) + 1 : 0) -
            ((r_fire && int'(m_axi_row0_rid) == id) ? 1 : 0);
      end
    end
  end

  // ROWS IN FLIGHT TO THE PORT
  // Each row taken from the miss tracker leaves the port in order, as one burst or as a split
  // pair with one ID.
  logic [8:0] rows[$];
  bit second_due;
  logic [7:0] second_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows.delete();
      second_due <= 1'b0;
    end else begin
      if (ar_fire) begin
        if (second_due) begin
          if (port_first || m_axi_row0_arid != second_id) $error("%m: a_split_follows failed");
          second_due <= 1'b0;
        end else if (rows.size() == 0 || !port_first || m_axi_row0_arid != rows[0][7:0]) begin
          $error("%m: a_row_order failed");
        end else begin
          second_due <= rows[0][8];
          second_id  <= rows[0][7:0];
          void'(rows.pop_front());
        end
      end
      if (ar_valid && ar_ready) rows.push_back({split, ar_entry});
    end
  end

  // AR CHANNEL
  a_ar_no_x :
  assert property (disable iff (!rst_n || !rst_q) !$isunknown(
      {m_axi_row0_arvalid, m_axi_row0_rready, rb_valid}
  ))
  else report("a_ar_no_x");

  a_ar_held :
  assert property (disable iff (!rst_n || !rst_q) m_axi_row0_arvalid && !m_axi_row0_arready |=> m_axi_row0_arvalid)
  else report("a_ar_held");

  a_ar_stable :
  assert property (disable iff (!rst_n || !rst_q) m_axi_row0_arvalid && !m_axi_row0_arready |=> $stable(
      {m_axi_row0_arid, m_axi_row0_araddr, m_axi_row0_arlen, m_axi_row0_arsize, m_axi_row0_arburst}
  ))
  else report("a_ar_stable");

  a_ar_shape :
  assert property (disable iff (!rst_n || !rst_q)
                   m_axi_row0_arvalid |-> m_axi_row0_arsize == 3'b110 && m_axi_row0_arburst == 2'b01 &&
                   m_axi_row0_arlen <= 8'd7 && m_axi_row0_araddr[5:0] == 6'd0 &&
                   int'(m_axi_row0_arid) < NUM_READS)
  else report("a_ar_shape");

  a_ar_page :
  assert property (disable iff (!rst_n || !rst_q)
                   m_axi_row0_arvalid |-> {1'b0, m_axi_row0_araddr[11:0]} +
                   {1'b0, m_axi_row0_arlen[5:0], 6'd0} + 13'd64 <= 13'd4096)
  else report("a_ar_page");

  // The age starts in the cycle after a row's first burst is accepted.
  a_start :
  assert property (disable iff (!rst_n || !rst_q) ar_start == $past(ar_fire && port_first && rst_n))
  else report("a_start");

  a_start_entry :
  assert property (disable iff (!rst_n || !rst_q) ar_start |-> ar_start_entry == $past(
      m_axi_row0_arid
  ))
  else report("a_start_entry");

  // An ID is reused only once every beat of its earlier bursts is in.
  a_id_free :
  assert property (disable iff (!rst_n || !rst_q) ar_fire && port_first |-> outstanding[ar_index] == 0)
  else report("a_id_free");

  a_beat_expected :
  assert property (disable iff (!rst_n || !rst_q) r_fire |-> outstanding[r_index] != 0)
  else report("a_beat_expected");

  // BEAT CHANNEL
  a_rb_held :
  assert property (disable iff (!rst_n || !rst_q) rb_valid && !rb_ready |=> rb_valid)
  else report("a_rb_held");

  a_rb_stable :
  assert property (disable iff (!rst_n || !rst_q) rb_valid && !rb_ready |=> $stable(
      {rb_entry, rb_beat, rb_data, rb_err, rb_last}
  ))
  else report("a_rb_stable");

  a_rb_known :
  assert property (disable iff (!rst_n || !rst_q) rb_valid |-> !$isunknown(
      {rb_entry, rb_beat, rb_err, rb_last}
  ))
  else report("a_rb_known");

  a_beat_count :
  assert property (disable iff (!rst_n || !rst_q) ar_valid |-> ar_beats != 4'd0 && ar_beats <= 4'd8)
  else report("a_beat_count");

  // COVER POINTS
  c_split_4k :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) ar_valid && ar_ready && split);

  c_split_one_beat_first :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                ar_valid && ar_ready && split && vd_axi_rd.first_beats == 1);

  c_split_second_stalled :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_axi_rd.second_valid_reg && !m_axi_row0_arready);

  c_ar_stalled :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) m_axi_row0_arvalid && !m_axi_row0_arready);

  c_rb_stalled :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) rb_valid && !rb_ready);

  c_r_interleaved :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) m_axi_row0_rvalid && m_axi_row0_rready && $past(
      m_axi_row0_rvalid && m_axi_row0_rready && !vd_axi_rd.r_row_last
  ) && m_axi_row0_rid != $past(
      m_axi_row0_rid
  ));

endmodule

bind vd_axi_rd vd_axi_rd_sva #(
    .NUM_READS(NUM_READS)
) u_axi_rd_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .port_rst_n       (port_rst_n),
    .ar_valid         (ar_valid),
    .ar_ready         (ar_ready),
    .ar_entry         (ar_entry),
    .ar_beats         (ar_beats),
    .split            (split),
    .port_first       (port_first),
    .ar_start         (ar_start),
    .ar_start_entry   (ar_start_entry),
    .rb_valid         (rb_valid),
    .rb_ready         (rb_ready),
    .rb_entry         (rb_entry),
    .rb_beat          (rb_beat),
    .rb_data          (rb_data),
    .rb_err           (rb_err),
    .rb_last          (rb_last),
    .m_axi_row0_arid   (m_axi_row0_arid),
    .m_axi_row0_araddr (m_axi_row0_araddr),
    .m_axi_row0_arlen  (m_axi_row0_arlen),
    .m_axi_row0_arsize (m_axi_row0_arsize),
    .m_axi_row0_arburst(m_axi_row0_arburst),
    .m_axi_row0_arvalid(m_axi_row0_arvalid),
    .m_axi_row0_arready(m_axi_row0_arready),
    .m_axi_row0_rid    (m_axi_row0_rid),
    .m_axi_row0_rvalid (m_axi_row0_rvalid),
    .m_axi_row0_rready (m_axi_row0_rready)
);
