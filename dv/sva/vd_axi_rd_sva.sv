// Checkers for the row read master: each port's AXI channels, the routing and the port arbiter.
module vd_axi_rd_sva #(
    parameter int NUM_READS = 256,
    parameter int ROW_PORTS = 2
) (
    input logic         clk,
    input logic         rst_n,
    input logic         port_rst_n0,
    // Only the two-port checks look at the abort.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         abort,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         ar_valid,
    input logic         ar_ready,
    input logic [  7:0] ar_entry,
    input logic [  3:0] ar_beats,
    input logic         ar_port,
    input logic         ar_start0,
    input logic [  7:0] ar_start0_entry,
    input logic         ar_start1,
    input logic [  7:0] ar_start1_entry,
    input logic         wd_valid,
    input logic         wd_ready,
    input logic [  7:0] wd_entry,
    input logic         row_pause,
    input logic         rb_valid,
    input logic         rb_ready,
    input logic [  7:0] rb_entry,
    input logic [  2:0] rb_beat,
    input logic [511:0] rb_data,
    input logic         rb_err,
    input logic         rb_last,
    input logic         rb_load,
    input logic [  7:0] rb_load_entry,
    input logic [  7:0] m_axi_row0_arid,
    input logic [  7:0] m_axi_row0_arlen,
    input logic         m_axi_row0_arvalid,
    input logic         m_axi_row0_arready,
    input logic [  7:0] m_axi_row0_rid,
    input logic [511:0] m_axi_row0_rdata,
    input logic         m_axi_row0_rresp_err,
    input logic         m_axi_row0_rlast,
    input logic         m_axi_row0_rvalid,
    input logic         m_axi_row0_rready,
    input logic [  7:0] m_axi_row1_arid,
    input logic [  7:0] m_axi_row1_arlen,
    input logic         m_axi_row1_arvalid,
    input logic         m_axi_row1_arready,
    input logic [  7:0] m_axi_row1_rid,
    input logic [511:0] m_axi_row1_rdata,
    input logic         m_axi_row1_rresp_err,
    input logic         m_axi_row1_rlast,
    input logic         m_axi_row1_rvalid,
    input logic         m_axi_row1_rready
);

  // rst_n and port 0's reset copy at the last edge, low until the first reset. A disable
  // condition reads rst_n after the edge, so a reset of one edge needs this to cover the checks
  // that span it, and a unit's reset copy is unknown until the pin reaches it. The books start
  // at the first reset, because a port may see handshakes before it.
  logic reset_seen;
  logic rst_q;
  initial begin
    reset_seen = 1'b0;
    rst_q = 1'b0;
  end
  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    rst_q <= rst_n === 1'b1 && port_rst_n0 === 1'b1 && reset_seen;
  end

  default clocking cb @(posedge clk);
  endclocking

  int failures = 0;

  function automatic void report(string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  localparam int INDEX_W = $clog2(NUM_READS);

  typedef struct packed {
    logic [7:0]   id;
    logic [511:0] data;
    logic         err;
    logic         last;
  } beat_t;

  wire [1:0] ar_pin_fire = {
    m_axi_row1_arvalid && m_axi_row1_arready, m_axi_row0_arvalid && m_axi_row0_arready
  };
  wire [1:0] r_pin_fire = {
    m_axi_row1_rvalid && m_axi_row1_rready, m_axi_row0_rvalid && m_axi_row0_rready
  };
  wire [7:0] ar_pin_id[2];
  wire [7:0] ar_pin_len[2];
  wire [7:0] r_pin_id[2];
  beat_t r_pin_beat[2];

  assign ar_pin_id[0] = m_axi_row0_arid;
  assign ar_pin_id[1] = m_axi_row1_arid;
  assign ar_pin_len[0] = m_axi_row0_arlen;
  assign ar_pin_len[1] = m_axi_row1_arlen;
  assign r_pin_id[0] = m_axi_row0_rid;
  assign r_pin_id[1] = m_axi_row1_rid;
  assign r_pin_beat[0] = '{
          m_axi_row0_rid,
          m_axi_row0_rdata,
          m_axi_row0_rresp_err,
          m_axi_row0_rlast
      };
  assign r_pin_beat[1] = '{
          m_axi_row1_rid,
          m_axi_row1_rdata,
          m_axi_row1_rresp_err,
          m_axi_row1_rlast
      };

  wire ar_fire = ar_valid && ar_ready;
  wire wd_fire = wd_valid && wd_ready;

  // Port 1's flags exist only in a two-port build.
  logic [1:0] first_fire;  // a row's first burst accepted at the pins
  logic [1:0] offered;  // the port's R slice offers a beat to the arbiter
  logic [1:0] taken;  // and the arbiter takes it

  assign first_fire[0] = ar_pin_fire[0] && vd_axi_rd.u_port0.port_first;
  assign offered[0] = vd_axi_rd.beat0_valid;
  assign taken[0] = vd_axi_rd.beat0_valid && vd_axi_rd.beat0_ready;

  generate
    if (ROW_PORTS == 2) begin : g_port1_flags
      assign first_fire[1] = ar_pin_fire[1] && vd_axi_rd.g_port1.u_port1.port_first;
      assign offered[1] = vd_axi_rd.g_port1.beat1_valid;
      assign taken[1] = vd_axi_rd.g_port1.beat1_valid && vd_axi_rd.beat_free &&
          vd_axi_rd.g_port1.take1;
    end else begin : g_port1_none
      assign first_fire[1] = 1'b0;
      assign offered[1] = 1'b0;
      assign taken[1] = 1'b0;
    end
  endgenerate

  // BEATS OUTSTANDING PER ID AND PORT
  int outstanding[2][NUM_READS];

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      for (int port = 0; port < 2; port++)
      for (int id = 0; id < NUM_READS; id++) outstanding[port][id] <= 0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        for (int id = 0; id < NUM_READS; id++) begin
          outstanding[port][id] <= outstanding[port][id] +
              ((ar_pin_fire[port] && int'(ar_pin_id[port]) == id) ? int'(ar_pin_len[port]) + 1 : 0) -
              ((r_pin_fire[port] && int'(r_pin_id[port]) == id) ? 1 : 0);
        end
      end
    end
  end

  // ROWS ON THEIR WAY TO A PORT
  // Each read taken from the miss tracker leaves its own port in order, as one burst or as a
  // split pair under one ID, unless an abort withdraws it first.
  logic [7:0] rows[2][$];

  always @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      rows[0].delete();
      rows[1].delete();
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (first_fire[port]) begin
          if (rows[port].size() == 0 || ar_pin_id[port] != rows[port][0]) begin
            report($sformatf("a_row_order on port %0d", port));
          end else begin
            void'(rows[port].pop_front());
          end
        end
      end
      if (wd_fire) begin
        automatic bit found = 1'b0;
        for (int port = 0; port < 2 && !found; port++) begin
          for (int i = 0; i < rows[port].size(); i++) begin
            if (rows[port][i] == wd_entry) begin
              rows[port].delete(i);
              found = 1'b1;
              break;
            end
          end
        end
        if (!found) report("a_withdraw_queued");
      end
      if (ar_fire) rows[ROW_PORTS==2?int'(ar_port) : 0].push_back(ar_entry);
    end
  end

  // ID AND ROUTING
  // An ID is reused only once every beat of its earlier bursts is in, on either port.
  generate
    for (genvar port = 0; port < ROW_PORTS; port++) begin : g_port
      a_id_free :
      assert property (disable iff (!rst_n || !rst_q) first_fire[port] |->
                       outstanding[0][ar_pin_id[port][INDEX_W-1:0]] == 0 &&
                       outstanding[1][ar_pin_id[port][INDEX_W-1:0]] == 0 &&
                       int'(ar_pin_id[port]) < NUM_READS)
      else report($sformatf("a_id_free on port %0d", port));

      a_beat_expected :
      assert property (disable iff (!rst_n || !rst_q) r_pin_fire[port] |->
                       outstanding[port][r_pin_id[port][INDEX_W-1:0]] != 0)
      else report($sformatf("a_beat_expected on port %0d", port));
    end
  endgenerate

  a_ar_known :
  assert property (disable iff (!rst_n || !rst_q) ar_valid |-> !$isunknown(
      {ar_entry, ar_beats, ar_port}
  ))
  else report("a_ar_known");

  generate
    if (ROW_PORTS == 1) begin : g_one_port
      a_one_port_build :
      assert property (disable iff (!rst_n || !rst_q)
                       !m_axi_row1_arvalid && !m_axi_row1_rready && !ar_start1)
      else report("a_one_port_build");
    end
  endgenerate

  // Two starts in one cycle are of two reads.
  a_starts_differ :
  assert property (disable iff (!rst_n || !rst_q) ar_start0 && ar_start1 |->
                   ar_start0_entry != ar_start1_entry)
  else report("a_starts_differ");

  a_withdraw_known :
  assert property (disable iff (!rst_n || !rst_q) wd_valid |-> !$isunknown(
      wd_entry
  ) && int'(wd_entry) < NUM_READS)
  else report("a_withdraw_known");

  // PORT ARBITER
  // Every beat accepted at a port reaches the beat register once, in that port's order, with
  // its ID, data, error and RLAST. The arbiter hands over one beat a cycle and passes over a
  // waiting port at most once in a row.
  beat_t pin_beats[2][$];
  beat_t loaded;
  logic [1:0] passed;

  always @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      pin_beats[0].delete();
      pin_beats[1].delete();
      passed <= 2'b00;
    end else begin
      for (int port = 0; port < ROW_PORTS; port++) begin
        if (taken[port]) begin
          if (pin_beats[port].size() == 0) begin
            report($sformatf("a_beat_from_pins on port %0d", port));
          end else begin
            loaded <= pin_beats[port][0];
            void'(pin_beats[port].pop_front());
          end
        end
        if (offered[port] && rb_load && !taken[port]) begin
          if (passed[port]) report($sformatf("a_no_starve on port %0d", port));
          passed[port] <= 1'b1;
        end else if (taken[port]) begin
          passed[port] <= 1'b0;
        end
        if (r_pin_fire[port]) pin_beats[port].push_back(r_pin_beat[port]);
      end
    end
  end

  a_one_beat :
  assert property (disable iff (!rst_n || !rst_q) taken != 2'b11 && rb_load == (taken != 2'b00))
  else report("a_one_beat");

  // The fill context RAM is read with the ID of the beat being loaded.
  a_load_entry :
  assert property (disable iff (!rst_n || !rst_q) rb_load && pin_beats[taken[1]].size() != 0 |->
                   rb_load_entry == pin_beats[taken[1]][0].id)
  else report("a_load_entry");

  a_beat_order :
  assert property (disable iff (!rst_n || !rst_q) $past(
      rb_load
  ) |-> rb_entry == loaded.id && rb_data == loaded.data &&
      rb_err == (loaded.err || (rb_last && !loaded.last)))
  else report("a_beat_order");

  a_pin_beats_held :
  assert property (disable iff (!rst_n || !rst_q) pin_beats[0].size() <= 2 &&
                   pin_beats[1].size() <= 2)
  else report("a_pin_beats_held");

  // WATCHDOG PAUSE
  a_pause :
  assert property (disable iff (!rst_n || !rst_q) $past(
      rst_n
  ) |-> row_pause == $past(
      (m_axi_row0_rvalid && !m_axi_row0_rready || m_axi_row1_rvalid && !m_axi_row1_rready) &&
      r_pin_fire == 2'b00
  ))
  else report("a_pause");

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

  a_rb_no_x :
  assert property (disable iff (!rst_n || !rst_q) !$isunknown({rb_valid, ar_ready, wd_valid}))
  else report("a_rb_no_x");

  // COVER POINTS
  c_split_4k :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_axi_rd.u_port0.head_fire && vd_axi_rd.u_port0.split);

  c_split_one_beat_first :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_axi_rd.u_port0.head_fire && vd_axi_rd.u_port0.split &&
                vd_axi_rd.u_port0.first_beats == 1);

  c_split_second_stalled :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_axi_rd.u_port0.second_valid_reg && !m_axi_row0_arready);

  c_ar_stalled :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) m_axi_row0_arvalid && !m_axi_row0_arready);

  c_rb_stalled :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) rb_valid && !rb_ready);

  c_r_interleaved :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) r_pin_fire[0] && $past(
      r_pin_fire[0] && !m_axi_row0_rlast
  ) && m_axi_row0_rid != $past(
      m_axi_row0_rid
  ));

  c_withdraw :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) wd_valid && wd_ready);

  generate
    if (ROW_PORTS == 2) begin : g_two_ports
      c_port0_queue_full :
      cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                    !vd_axi_rd.u_port0.g_queue.queue_ready);

      c_port1_queue_full :
      cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                    !vd_axi_rd.g_port1.u_port1.g_queue.queue_ready);

      // A full queue holds back a read for the other port.
      c_queue_blocks_other :
      cover property (@(posedge clk) disable iff (!rst_n || !rst_q) ar_valid && !ar_ready && (ar_port ?
          vd_axi_rd.u_port0.g_queue.queue_ready : vd_axi_rd.g_port1.u_port1.g_queue.queue_ready));

      c_both_start :
      cover property (@(posedge clk) disable iff (!rst_n || !rst_q) ar_start0 && ar_start1);

      c_port0_held :
      cover property (@(posedge clk) disable iff (!rst_n || !rst_q) offered[0] && taken[1]);

      c_port1_held :
      cover property (@(posedge clk) disable iff (!rst_n || !rst_q) offered[1] && taken[0]);

      c_withdraw_both :
      cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                    vd_axi_rd.wd0_valid && vd_axi_rd.g_port1.wd1_valid);

      c_port1_split_4k :
      cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                    vd_axi_rd.g_port1.u_port1.head_fire && vd_axi_rd.g_port1.u_port1.split);
    end
  endgenerate

endmodule

// One port's AXI channels, split, events and the reads it may still issue after an abort.
// The read master's checkers share one file.
/* verilator lint_off DECLFILENAME */
module vd_axi_rd_port_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        port_rst_n,
    input logic        abort,
    input logic        rd_valid,
    input logic        rd_ready,
    input logic [ 3:0] rd_beats,
    input logic        wd_valid,
    input logic        wd_ready,
    input logic        head_fire,
    input logic        split,
    // Kept for the bind's connection list; the split checks follow the slice's own order.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        second_valid_reg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        port_first,
    input logic        start,
    input logic [ 7:0] start_entry,
    input logic [ 7:0] m_axi_arid,
    input logic [63:0] m_axi_araddr,
    input logic [ 7:0] m_axi_arlen,
    input logic [ 2:0] m_axi_arsize,
    input logic [ 1:0] m_axi_arburst,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic        m_axi_rvalid,
    input logic        m_axi_rready,
    input logic        evt_ar,
    input logic        evt_beat,
    input logic        evt_hold
);

  // rst_n and port_rst_n at the last edge, low until the first reset. A disable condition reads
  // rst_n after the edge, so a reset of one edge needs this to cover the checks that span it, and
  // a unit's reset copy is unknown until the pin reaches it. The port flops leave reset with the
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

  // Reads in the slice or a split's second half when an abort comes, and nothing newer
  localparam int ABORT_ARS = 3;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;

  // AR CHANNEL
  a_no_x :
  assert property (disable iff (!rst_n || !rst_q) !$isunknown(
      {m_axi_arvalid, m_axi_rready, rd_ready, wd_valid}
  ))
  else report("a_no_x");

  a_ar_held :
  assert property (disable iff (!rst_n || !rst_q) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid)
  else report("a_ar_held");

  a_ar_stable :
  assert property (disable iff (!rst_n || !rst_q) m_axi_arvalid && !m_axi_arready |=> $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ))
  else report("a_ar_stable");

  a_ar_shape :
  assert property (disable iff (!rst_n || !rst_q)
                   m_axi_arvalid |-> m_axi_arsize == 3'b110 && m_axi_arburst == 2'b01 &&
                   m_axi_arlen <= 8'd7 && m_axi_araddr[5:0] == 6'd0)
  else report("a_ar_shape");

  a_ar_page :
  assert property (disable iff (!rst_n || !rst_q)
                   m_axi_arvalid |-> {1'b0, m_axi_araddr[11:0]} +
                   {1'b0, m_axi_arlen[5:0], 6'd0} + 13'd64 <= 13'd4096)
  else report("a_ar_page");

  // The slices hold ARVALID and RREADY low while the port's own reset copy is low.
  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && port_rst_n === 1'b0 |=> !m_axi_arvalid && !m_axi_rready)
  else report("a_reset_quiet");

  a_beat_count :
  assert property (disable iff (!rst_n || !rst_q) rd_valid |-> rd_beats != 4'd0 && rd_beats <= 4'd8)
  else report("a_beat_count");

  // SPLIT
  // Rows enter the slice in order, and the second half of a split row follows its first half
  // under the same ID.
  logic splits[$];
  logic second_due;
  logic [7:0] second_id;

  always @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      splits.delete();
      second_due <= 1'b0;
    end else begin
      if (ar_fire) begin
        if (second_due) begin
          if (port_first || m_axi_arid != second_id) report("a_split_follows");
          second_due <= 1'b0;
        end else if (!port_first || splits.size() == 0) begin
          report("a_split_first");
        end else begin
          second_due <= splits[0];
          second_id  <= m_axi_arid;
          void'(splits.pop_front());
        end
      end
      if (head_fire) splits.push_back(split);
    end
  end

  // AGE START
  a_start :
  assert property (disable iff (!rst_n || !rst_q) start == $past(ar_fire && port_first && rst_n))
  else report("a_start");

  a_start_entry :
  assert property (disable iff (!rst_n || !rst_q) start |-> start_entry == $past(m_axi_arid))
  else report("a_start_entry");

  // EVENTS
  a_events :
  assert property (disable iff (!rst_n || !rst_q) $past(
      rst_n
  ) |-> evt_ar == $past(
      ar_fire
  ) && evt_beat == $past(
      r_fire
  ) && evt_hold == $past(
      m_axi_rvalid && !m_axi_rready
  ))
  else report("a_events");

  // ABORT
  // Nothing enters the split in the abort cycle, and a withdrawal only follows an abort.
  a_abort_holds_head :
  assert property (disable iff (!rst_n || !rst_q) abort |-> !head_fire && !(rd_valid && rd_ready))
  else report("a_abort_holds_head");

  a_withdraw_after_abort :
  assert property (disable iff (!rst_n || !rst_q) wd_valid && !$past(wd_valid) |-> $past(abort))
  else report("a_withdraw_after_abort");

  a_withdraw_held :
  assert property (disable iff (!rst_n || !rst_q) wd_valid && !wd_ready && !abort |=> wd_valid)
  else report("a_withdraw_held");

  a_withdraw_blocks :
  assert property (disable iff (!rst_n || !rst_q) wd_valid |-> !head_fire && !rd_ready)
  else report("a_withdraw_blocks");

  // From the abort cycle until the port takes its next read, only the reads in its AR slice and
  // a split's second half may be accepted.
  int unsigned abort_ars;
  logic abort_window;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      abort_window <= 1'b0;
      abort_ars <= 0;
    end else if (abort) begin
      abort_window <= 1'b1;
      abort_ars <= ar_fire ? 1 : 0;
    end else if (rd_valid && rd_ready) begin
      abort_window <= 1'b0;
    end else if (abort_window && ar_fire) begin
      abort_ars <= abort_ars + 1;
    end
  end

  a_abort_ars :
  assert property (disable iff (!rst_n || !rst_q) abort_ars <= ABORT_ARS)
  else report("a_abort_ars");

endmodule

bind vd_axi_rd_port vd_axi_rd_port_sva u_axi_rd_port_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .port_rst_n      (port_rst_n),
    .abort           (abort),
    .rd_valid        (rd_valid),
    .rd_ready        (rd_ready),
    .rd_beats        (rd_beats),
    .wd_valid        (wd_valid),
    .wd_ready        (wd_ready),
    .head_fire       (head_fire),
    .split           (split),
    .second_valid_reg(second_valid_reg),
    .port_first      (port_first),
    .start           (start),
    .start_entry     (start_entry),
    .m_axi_arid      (m_axi_arid),
    .m_axi_araddr    (m_axi_araddr),
    .m_axi_arlen     (m_axi_arlen),
    .m_axi_arsize    (m_axi_arsize),
    .m_axi_arburst   (m_axi_arburst),
    .m_axi_arvalid   (m_axi_arvalid),
    .m_axi_arready   (m_axi_arready),
    .m_axi_rvalid    (m_axi_rvalid),
    .m_axi_rready    (m_axi_rready),
    .evt_ar          (evt_ar),
    .evt_beat        (evt_beat),
    .evt_hold        (evt_hold)
);

bind vd_axi_rd vd_axi_rd_sva #(
    .NUM_READS(NUM_READS),
    .ROW_PORTS(ROW_PORTS)
) u_axi_rd_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .port_rst_n0         (port_rst_n0),
    .abort               (abort),
    .ar_valid            (ar_valid),
    .ar_ready            (ar_ready),
    .ar_entry            (ar_entry),
    .ar_beats            (ar_beats),
    .ar_port             (ar_port),
    .ar_start0           (ar_start0),
    .ar_start0_entry     (ar_start0_entry),
    .ar_start1           (ar_start1),
    .ar_start1_entry     (ar_start1_entry),
    .wd_valid            (wd_valid),
    .wd_ready            (wd_ready),
    .wd_entry            (wd_entry),
    .row_pause           (row_pause),
    .rb_valid            (rb_valid),
    .rb_ready            (rb_ready),
    .rb_entry            (rb_entry),
    .rb_beat             (rb_beat),
    .rb_data             (rb_data),
    .rb_err              (rb_err),
    .rb_last             (rb_last),
    .rb_load             (rb_load),
    .rb_load_entry       (rb_load_entry),
    .m_axi_row0_arid     (m_axi_row0_arid),
    .m_axi_row0_arlen    (m_axi_row0_arlen),
    .m_axi_row0_arvalid  (m_axi_row0_arvalid),
    .m_axi_row0_arready  (m_axi_row0_arready),
    .m_axi_row0_rid      (m_axi_row0_rid),
    .m_axi_row0_rdata    (m_axi_row0_rdata),
    .m_axi_row0_rresp_err(m_axi_row0_rresp[1]),
    .m_axi_row0_rlast    (m_axi_row0_rlast),
    .m_axi_row0_rvalid   (m_axi_row0_rvalid),
    .m_axi_row0_rready   (m_axi_row0_rready),
    .m_axi_row1_arid     (m_axi_row1_arid),
    .m_axi_row1_arlen    (m_axi_row1_arlen),
    .m_axi_row1_arvalid  (m_axi_row1_arvalid),
    .m_axi_row1_arready  (m_axi_row1_arready),
    .m_axi_row1_rid      (m_axi_row1_rid),
    .m_axi_row1_rdata    (m_axi_row1_rdata),
    .m_axi_row1_rresp_err(m_axi_row1_rresp[1]),
    .m_axi_row1_rlast    (m_axi_row1_rlast),
    .m_axi_row1_rvalid   (m_axi_row1_rvalid),
    .m_axi_row1_rready   (m_axi_row1_rready)
);
