// Formal harness of the read master's port arbiter, from both ports' R pins to the beat register.
`include "vd_defines.vh"

module vd_axi_rd_arb_formal #(
    parameter NUM_READS = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                   rvalid0,
    input wire [`VD_ENTRY_W-1:0] rid0,
    input wire [            1:0] rresp0,
    input wire                   rlast0,
    input wire                   rvalid1,
    input wire [`VD_ENTRY_W-1:0] rid1,
    input wire [            1:0] rresp1,
    input wire                   rlast1,
    input wire                   rb_ready
);

  localparam SEQ_W = 8;

  // BEAT TAGS
  // Each port numbers the beats it accepts, and a beat carries its port and number in its
  // data, so the beat register shows where each beat came from and in which order.
  reg  [        SEQ_W-1:0] taken0;
  reg  [        SEQ_W-1:0] taken1;
  wire [`VD_ROWDATA_W-1:0] rdata0 = {{(`VD_ROWDATA_W - SEQ_W - 1) {1'b0}}, 1'b0, taken0};
  wire [`VD_ROWDATA_W-1:0] rdata1 = {{(`VD_ROWDATA_W - SEQ_W - 1) {1'b0}}, 1'b1, taken1};

  // DESIGN
  wire                     rready0;
  wire                     rready1;
  wire                     rb_valid;
  wire [  `VD_ENTRY_W-1:0] rb_entry;
  wire [   `VD_BEAT_W-1:0] rb_beat;
  wire [`VD_ROWDATA_W-1:0] rb_data;
  wire                     rb_err;
  wire                     rb_last;
  wire                     rb_load;
  wire [  `VD_ENTRY_W-1:0] rb_load_entry;

  // The AR side stays idle, and only the R channels and the beat register are exercised.
  /* verilator lint_off PINCONNECTEMPTY */
  vd_axi_rd #(
      .NUM_READS(NUM_READS),
      .ROW_PORTS(2)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .port_rst_n0       (rst_n),
      .port_rst_n1       (rst_n),
      .abort             (1'b0),
      .ar_valid          (1'b0),
      .ar_ready          (),
      .ar_entry          ({`VD_ENTRY_W{1'b0}}),
      .ar_addr           ({`VD_ADDR_W{1'b0}}),
      .ar_beats          (4'd1),
      .ar_port           (1'b0),
      .rb_valid          (rb_valid),
      .rb_ready          (rb_ready),
      .rb_entry          (rb_entry),
      .rb_beat           (rb_beat),
      .rb_data           (rb_data),
      .rb_err            (rb_err),
      .rb_last           (rb_last),
      .rb_load           (rb_load),
      .rb_load_entry     (rb_load_entry),
      .ar_start0         (),
      .ar_start0_entry   (),
      .ar_start1         (),
      .ar_start1_entry   (),
      .wd_valid          (),
      .wd_ready          (1'b1),
      .wd_entry          (),
      .row_pause         (),
      .evt_row_ar0       (),
      .evt_row_ar1       (),
      .evt_row_beat0     (),
      .evt_row_beat1     (),
      .evt_row_hold0     (),
      .evt_row_hold1     (),
      .m_axi_row0_arid   (),
      .m_axi_row0_araddr (),
      .m_axi_row0_arlen  (),
      .m_axi_row0_arsize (),
      .m_axi_row0_arburst(),
      .m_axi_row0_arvalid(),
      .m_axi_row0_arready(1'b1),
      .m_axi_row0_rid    (rid0),
      .m_axi_row0_rdata  (rdata0),
      .m_axi_row0_rresp  (rresp0),
      .m_axi_row0_rlast  (rlast0),
      .m_axi_row0_rvalid (rvalid0),
      .m_axi_row0_rready (rready0),
      .m_axi_row1_arid   (),
      .m_axi_row1_araddr (),
      .m_axi_row1_arlen  (),
      .m_axi_row1_arsize (),
      .m_axi_row1_arburst(),
      .m_axi_row1_arvalid(),
      .m_axi_row1_arready(1'b1),
      .m_axi_row1_rid    (rid1),
      .m_axi_row1_rdata  (rdata1),
      .m_axi_row1_rresp  (rresp1),
      .m_axi_row1_rlast  (rlast1),
      .m_axi_row1_rvalid (rvalid1),
      .m_axi_row1_rready (rready1)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RESET
  reg reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end
  wire                   checking = reset_seen && rst_n;

  // BOOKS
  // Each port's beats accepted at the pins and delivered from the beat register. A beat taken
  // from a port's side of the arbiter is still in the beat register until the walker takes it.
  wire                   pin0 = rvalid0 && rready0;
  wire                   pin1 = rvalid1 && rready1;
  wire                   out = rb_valid && rb_ready;
  wire                   out_port = rb_data[SEQ_W];
  wire [      SEQ_W-1:0] out_seq = rb_data[SEQ_W-1:0];
  reg  [      SEQ_W-1:0] given0;
  reg  [      SEQ_W-1:0] given1;
  reg                    passed0;  // port 0 offered a beat and the arbiter took port 1's
  reg                    passed1;
  reg  [`VD_ENTRY_W-1:0] id0_book                                                        [0:3];
  reg  [`VD_ENTRY_W-1:0] id1_book                                                        [0:3];
  wire                   offer0 = dut.beat0_valid;
  wire                   offer1 = dut.g_port1.beat1_valid;
  wire                   grant0 = offer0 && dut.beat0_ready;
  wire                   grant1 = rb_load && !grant0;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken0  <= {SEQ_W{1'b0}};
      taken1  <= {SEQ_W{1'b0}};
      given0  <= {SEQ_W{1'b0}};
      given1  <= {SEQ_W{1'b0}};
      passed0 <= 1'b0;
      passed1 <= 1'b0;
    end else begin
      if (pin0) begin
        taken0 <= taken0 + 1'b1;
        id0_book[taken0[1:0]] <= rid0;
      end
      if (pin1) begin
        taken1 <= taken1 + 1'b1;
        id1_book[taken1[1:0]] <= rid1;
      end
      if (out && !out_port) begin
        given0 <= given0 + 1'b1;
      end
      if (out && out_port) begin
        given1 <= given1 + 1'b1;
      end
      if (rb_load) begin
        passed0 <= offer0 && !grant0;
        passed1 <= offer1 && !grant1;
      end
    end
  end

  // ENVIRONMENT
  // AXI holds RVALID and the beat until the handshake, and IDs stay below NUM_READS.
  reg r0_hold;
  reg r1_hold;
  reg [`VD_ENTRY_W-1:0] rid0_last;
  reg [`VD_ENTRY_W-1:0] rid1_last;
  reg [1:0] rresp0_last;
  reg [1:0] rresp1_last;
  reg rlast0_last;
  reg rlast1_last;

  always @(posedge clk) begin
    r0_hold     <= rst_n && rvalid0 && !rready0;
    r1_hold     <= rst_n && rvalid1 && !rready1;
    rid0_last   <= rid0;
    rid1_last   <= rid1;
    rresp0_last <= rresp0;
    rresp1_last <= rresp1;
    rlast0_last <= rlast0;
    rlast1_last <= rlast1;
  end

  always @* begin
    assume (rid0 < NUM_READS);
    assume (rid1 < NUM_READS);
    if (r0_hold) begin
      assume (rvalid0 && (rid0 == rid0_last) && (rresp0 == rresp0_last) && (rlast0 == rlast0_last));
    end
    if (r1_hold) begin
      assume (rvalid1 && (rid1 == rid1_last) && (rresp1 == rresp1_last) && (rlast1 == rlast1_last));
    end
  end

  // PROPERTIES
  // Each port's beats leave the beat register once each, in the order the port accepted them,
  // with their own IDs. At most three of a port's beats are inside at once: its slice's two and
  // the beat register. A port that offers a beat is passed over at most once in a row.
  wire [SEQ_W-1:0] inside0 = taken0 - given0;
  wire [SEQ_W-1:0] inside1 = taken1 - given1;

  always @(posedge clk) begin
    if (checking) begin
      assert (inside0 <= 3);
      assert (inside1 <= 3);
      assert (!(grant0 && grant1));
      assert (rb_load == (grant0 || grant1));
      if (out) begin
        assert (out_seq == (out_port ? given1 : given0));
        assert (rb_entry == (out_port ? id1_book[given1[1:0]] : id0_book[given0[1:0]]));
        assert (out_port ? (inside1 != 0) : (inside0 != 0));
      end
      if (rb_load && passed0) begin
        assert (grant0 || !offer0);
      end
      if (rb_load && passed1) begin
        assert (grant1 || !offer1);
      end
    end
  end

  // INDUCTION INVARIANTS
  // The books agree with what each slice and the beat register hold: a port's beats inside
  // are its slice's output and skid words and, at most, the beat register's word, numbered on
  // from the next beat to leave.
  localparam R_W = `VD_ENTRY_W + `VD_ROWDATA_W + 2;
  localparam SEQ_LO = 2;  // the data field starts above the error and last bits

  wire             out0_valid = dut.u_port0.u_r_slice.out_valid_reg;
  wire             skid0_valid = dut.u_port0.u_r_slice.skid_valid_reg;
  wire [  R_W-1:0] out0_word = dut.u_port0.u_r_slice.out_data_reg;
  wire [  R_W-1:0] skid0_word = dut.u_port0.u_r_slice.skid_data_reg;
  wire             out1_valid = dut.g_port1.u_port1.u_r_slice.out_valid_reg;
  wire             skid1_valid = dut.g_port1.u_port1.u_r_slice.skid_valid_reg;
  wire [  R_W-1:0] out1_word = dut.g_port1.u_port1.u_r_slice.out_data_reg;
  wire [  R_W-1:0] skid1_word = dut.g_port1.u_port1.u_r_slice.skid_data_reg;
  wire             held0 = rb_valid && !out_port;
  wire             held1 = rb_valid && out_port;
  wire [SEQ_W-1:0] next0 = given0 + held0;
  wire [SEQ_W-1:0] next1 = given1 + held1;

  function automatic word_ok(input [R_W-1:0] word, input port, input [SEQ_W-1:0] seq,
                             input [`VD_ENTRY_W-1:0] id);
    word_ok = (word[SEQ_LO+SEQ_W] == port) && (word[SEQ_LO+:SEQ_W] == seq) &&
        (word[R_W-1-:`VD_ENTRY_W] == id);
  endfunction

  reg rst_last = 1'b0;
  always @(posedge clk) begin
    rst_last <= rst_n;
  end

  always @(posedge clk) begin
    if (checking) begin
      assert (inside0 == out0_valid + skid0_valid + held0);
      assert (inside1 == out1_valid + skid1_valid + held1);
      assert (!skid0_valid || out0_valid);
      assert (!skid1_valid || out1_valid);
      // Ready comes up in the second cycle out of reset.
      if (rst_last) begin
        assert (rready0 == !skid0_valid);
        assert (rready1 == !skid1_valid);
      end
      if (rb_valid) begin
        assert (out_seq == (out_port ? given1 : given0));
        assert (rb_entry == (out_port ? id1_book[given1[1:0]] : id0_book[given0[1:0]]));
      end
      if (out0_valid) begin
        assert (word_ok(out0_word, 1'b0, next0, id0_book[next0[1:0]]));
      end
      if (skid0_valid) begin
        assert (word_ok(skid0_word, 1'b0, next0 + 1'b1, id0_book[next0[1:0]+2'd1]));
      end
      if (out1_valid) begin
        assert (word_ok(out1_word, 1'b1, next1, id1_book[next1[1:0]]));
      end
      if (skid1_valid) begin
        assert (word_ok(skid1_word, 1'b1, next1 + 1'b1, id1_book[next1[1:0]+2'd1]));
      end
      if (passed0) begin
        assert (offer0 && !dut.g_port1.prefer1_reg);
      end
      if (passed1) begin
        assert (offer1 && dut.g_port1.prefer1_reg);
      end
    end
  end

  // COVERS
  always @(posedge clk) begin
    if (checking) begin
      cover (rb_load && offer0 && offer1);
      cover (inside0 == 3 && inside1 == 2);
      cover (out && out_port && given1 == 3 && given0 == 3);
    end
  end

endmodule
