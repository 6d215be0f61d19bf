// Unit testbench for the beat arbiter.
`include "vd_defines.vh"

module tb_beat_arb;

  localparam int BEATS = 20000;
  localparam int WATCHDOG_CYCLES = 200000;

  reg                      clk;
  reg                      rst_n;
  reg                      abort;
  reg                      wb_valid;
  wire                     wb_ready;
  reg  [             63:0] wb_tag;
  reg                      hb_valid;
  wire                     hb_ready;
  reg  [             63:0] hb_tag;
  wire                     pb_valid;
  reg                      pb_ready;
  wire [   `VD_SLOT_W-1:0] pb_slot;
  wire [    `VD_GEN_W-1:0] pb_gen;
  wire [   `VD_BEAT_W-1:0] pb_beat;
  wire [`VD_ROWDATA_W-1:0] pb_data;
  wire [    `VD_WGT_W-1:0] pb_weight;
  wire [   `VD_MODE_W-1:0] pb_mode;
  wire [    `VD_FMT_W-1:0] pb_fmt;
  wire [   `VD_FRAC_W-1:0] pb_frac;
  wire [   `VD_QHDR_W-1:0] pb_qhdr;
  wire [  `VD_CAUSE_W-1:0] pb_cause;
  wire                     pb_last;

  // Each beat carries its source and serial number in the data, and the other fields are
  // derived from them, so a beat mixed from both sources is caught.
  function automatic bit [582:0] fields_of(bit [63:0] tag);
    bit [`VD_ROWDATA_W-1:0] data;
    data = {8{tag ^ 64'h5A5A_0F0F_3C3C_9696}};
    data[63:0] = tag;
    return {
      tag[2:1],
      tag[7:3],
      tag[31:0] ^ 32'hC3A5_1E96,
      tag[5:0],
      tag[8:6],
      tag[11:9],
      data,
      tag[19:12],
      tag[21:20],
      tag[30:22],
      tag[31]
    };
  endfunction

  wire [582:0] wb_fields = fields_of(wb_tag);
  wire [582:0] hb_fields = fields_of(hb_tag);

  vd_beat_arb u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .abort    (abort),
      .wb_valid (wb_valid),
      .wb_ready (wb_ready),
      .wb_slot  (wb_fields[543:538]),
      .wb_gen   (wb_fields[537:535]),
      .wb_beat  (wb_fields[534:532]),
      .wb_data  (wb_fields[531:20]),
      .wb_weight(wb_fields[19:12]),
      .wb_mode  (wb_fields[11:10]),
      .wb_fmt   (wb_fields[582:581]),
      .wb_frac  (wb_fields[580:576]),
      .wb_qhdr  (wb_fields[575:544]),
      .wb_cause (wb_fields[9:1]),
      .wb_last  (wb_fields[0]),
      .hb_valid (hb_valid),
      .hb_ready (hb_ready),
      .hb_slot  (hb_fields[543:538]),
      .hb_gen   (hb_fields[537:535]),
      .hb_beat  (hb_fields[534:532]),
      .hb_data  (hb_fields[531:20]),
      .hb_weight(hb_fields[19:12]),
      .hb_mode  (hb_fields[11:10]),
      .hb_fmt   (hb_fields[582:581]),
      .hb_frac  (hb_fields[580:576]),
      .hb_qhdr  (hb_fields[575:544]),
      .hb_cause (hb_fields[9:1]),
      .hb_last  (hb_fields[0]),
      .pb_valid (pb_valid),
      .pb_ready (pb_ready),
      .pb_slot  (pb_slot),
      .pb_gen   (pb_gen),
      .pb_beat  (pb_beat),
      .pb_data  (pb_data),
      .pb_weight(pb_weight),
      .pb_mode  (pb_mode),
      .pb_fmt   (pb_fmt),
      .pb_frac  (pb_frac),
      .pb_qhdr  (pb_qhdr),
      .pb_cause (pb_cause),
      .pb_last  (pb_last)
  );

  // STATE
  int            errors;
  int            checks;
  longint        cycle;
  int            received;
  int            from_walker;
  int            from_hits;
  int            withdrawn;
  int            both_waiting;
  int            walker_percent;
  int            hit_percent;
  int            ready_percent;
  int            abort_per_mille;
  bit     [63:0] wb_next;
  bit     [63:0] hb_next;
  bit     [63:0] expected_walker;
  bit     [63:0] expected_hit;
  bit            wb_taken;
  bit            hb_taken;

  function automatic void fail(string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // MONITOR
  // Beats of one source arrive in order. After an abort a source may drop its offer, and the
  // dropped beats are skipped on both sides.
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (wb_valid && hb_valid && !(wb_ready || hb_ready)) both_waiting++;
      if (pb_valid && pb_ready) begin
        bit [63:0] tag;
        checks++;
        tag = pb_data[63:0];
        if ({
              pb_fmt,
              pb_frac,
              pb_qhdr,
              pb_slot,
              pb_gen,
              pb_beat,
              pb_data,
              pb_weight,
              pb_mode,
              pb_cause,
              pb_last
            } !== fields_of(
                tag
            ))
          fail($sformatf("beat %h arrived with mixed fields", tag));
        if (tag[63]) begin
          if (tag != expected_hit) fail($sformatf("hit beat %h, expected %h", tag, expected_hit));
          expected_hit = tag + 1;
          from_hits++;
        end else begin
          if (tag != expected_walker)
            fail($sformatf("walker beat %h, expected %h", tag, expected_walker));
          expected_walker = tag + 1;
          from_walker++;
        end
        received++;
      end
      wb_taken = wb_valid && wb_ready;
      hb_taken = hb_valid && hb_ready;
      if (wb_valid && wb_ready && !(pb_valid && pb_ready && !pb_data[63]))
        fail("walker beat taken without reaching the pool");
      if (hb_valid && hb_ready && !(pb_valid && pb_ready && pb_data[63]))
        fail("hit beat taken without reaching the pool");
    end
  end

  // SOURCES AND SINK
  always @(negedge clk) begin
    if (!rst_n) begin
      wb_valid = 0;
      hb_valid = 0;
      pb_ready = 0;
      abort    = 0;
    end else begin
      if (wb_taken) wb_next++;
      if (hb_taken) hb_next++;

      // Sources clear their queues at the edge that samples the abort, as the units do.
      if (abort) begin
        if (wb_valid && !wb_taken && $urandom_range(1, 0) == 1) begin
          wb_valid = 0;
          wb_next++;
          expected_walker = wb_next;
          withdrawn++;
        end
        if (hb_valid && !hb_taken && $urandom_range(1, 0) == 1) begin
          hb_valid = 0;
          hb_next++;
          expected_hit = hb_next;
          withdrawn++;
        end
      end
      abort = $urandom_range(999, 0) < abort_per_mille;
      if (!wb_valid || wb_taken) wb_valid = $urandom_range(99, 0) < walker_percent;
      if (!hb_valid || hb_taken) hb_valid = $urandom_range(99, 0) < hit_percent;
      wb_taken = 0;
      hb_taken = 0;
      wb_tag   = wb_next;
      hb_tag   = hb_next;
      pb_ready = $urandom_range(99, 0) < ready_percent;
    end
  end

  task automatic run_phase(string name, int walker, int hit, int ready, int aborts, int beats);
    int start;
    walker_percent  = walker;
    hit_percent     = hit;
    ready_percent   = ready;
    abort_per_mille = aborts;
    start           = received;
    while (received - start < beats) @(negedge clk);
    $display("%s: %0d beats, %0d from the walker, %0d hits", name, beats, from_walker, from_hits);
  endtask

  initial begin
    errors          = 0;
    checks          = 0;
    cycle           = 0;
    received        = 0;
    from_walker     = 0;
    from_hits       = 0;
    withdrawn       = 0;
    both_waiting    = 0;
    wb_next         = 64'd0;
    hb_next         = 64'h8000_0000_0000_0000;
    expected_walker = wb_next;
    expected_hit    = hb_next;
    wb_taken        = 0;
    hb_taken        = 0;
    rst_n           = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;

    run_phase("both busy", 100, 100, 100, 0, BEATS / 4);
    run_phase("both busy, pool stalls", 100, 100, 40, 0, BEATS / 4);
    run_phase("random", 50, 50, 70, 0, BEATS / 4);
    run_phase("random with aborts", 60, 60, 50, 20, BEATS / 4);
    walker_percent = 0;
    hit_percent    = 0;
    repeat (10) @(negedge clk);

    $display("checks %0d, both waiting %0d cycles, offers withdrawn %0d", checks, both_waiting,
             withdrawn);
    if (from_walker < BEATS / 4 || from_hits < BEATS / 4 || withdrawn == 0 || both_waiting == 0)
      fail("a scenario was not reached");
    if (u_arb.u_beat_arb_sva.failures != 0)
      fail($sformatf("%0d assertion failures", u_arb.u_beat_arb_sva.failures));
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
