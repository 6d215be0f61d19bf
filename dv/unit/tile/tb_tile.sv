// Unit testbench for the interaction tile.
`include "vd_defines.vh"

module tb_tile #(
    parameter int TILE_DIM      = 16,
    parameter int FEATURE_BANKS = 4
);

  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int IDLE_LIMIT = 300;

  // DUT SIGNALS
  logic                     clk;
  logic                     rst_n;
  logic                     abort;
  wire                      idle;
  logic                     tj_valid;
  wire                      tj_ready;
  logic [              5:0] tj_features;
  logic [              3:0] tj_r0;
  logic                     tj_diag;
  logic                     tj_project;
  logic [              8:0] tj_cols;
  logic [             15:0] tj_samples;
  logic                     fe_valid;
  wire                      fe_ready;
  logic [`VD_BUSDATA_W-1:0] fe_data;
  logic [  `VD_BEATS_W-1:0] fe_beats;
  logic                     fe_first;
  logic                     fe_last;
  logic                     fe_sample_end;  // testbench only, marks a sample's last beat
  logic                     dn_valid;
  logic [`VD_BUSDATA_W-1:0] dn_data;
  logic                     dn_err;
  logic                     dn_last;
  wire                      dn_release;
  wire                      wl_valid;
  logic                     wl_ready;
  logic                     wt_valid;
  logic [             10:0] wt_addr;
  logic [`VD_BUSDATA_W-1:0] wt_data;
  logic                     wt_err;
  logic                     wt_done;
  logic                     wt_done_err;
  wire                      tr_valid;
  logic                     tr_ready;
  wire  [`VD_BUSDATA_W-1:0] tr_data;
  wire  [              3:0] tr_count;
  wire                      tr_proj;
  wire                      tr_sample_last;
  wire  [             31:0] tr_status;
  wire                      evt_tile_stall;

  vd_tile #(
      .TILE_DIM     (TILE_DIM),
      .FEATURE_BANKS(FEATURE_BANKS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .array_rst_n   (rst_n),
      .bank_rst_n    (rst_n),
      .abort         (abort),
      .idle          (idle),
      .tj_valid      (tj_valid),
      .tj_ready      (tj_ready),
      .tj_features   (tj_features),
      .tj_r0         (tj_r0),
      .tj_diag       (tj_diag),
      .tj_project    (tj_project),
      .tj_cols       (tj_cols),
      .tj_samples    (tj_samples),
      .fe_valid      (fe_valid),
      .fe_ready      (fe_ready),
      .fe_data       (fe_data),
      .fe_beats      (fe_beats),
      .fe_first      (fe_first),
      .fe_last       (fe_last),
      .dn_valid      (dn_valid),
      .dn_data       (dn_data),
      .dn_err        (dn_err),
      .dn_last       (dn_last),
      .dn_release    (dn_release),
      .wl_valid      (wl_valid),
      .wl_ready      (wl_ready),
      .wt_valid      (wt_valid),
      .wt_addr       (wt_addr),
      .wt_data       (wt_data),
      .wt_err        (wt_err),
      .wt_done       (wt_done),
      .wt_done_err   (wt_done_err),
      .tr_valid      (tr_valid),
      .tr_ready      (tr_ready),
      .tr_data       (tr_data),
      .tr_count      (tr_count),
      .tr_proj       (tr_proj),
      .tr_sample_last(tr_sample_last),
      .tr_status     (tr_status),
      .evt_tile_stall(evt_tile_stall)
  );

  // EXPECTED BEAT
  typedef struct {
    int values[8];
    int count;
    bit proj;
    bit sample_last;
    bit [31:0] status;
  } beat_t;

  // JOB
  class tile_job;
    int features;  // F
    int r0;
    bit diag;
    bit project;
    int cols;  // P
    int samples;
    int rf[];
    byte dense[][];  // [sample][D]
    byte emb[][][];  // [sample][feature][64 * Rf]
    bit dense_err[];
    byte weight[];  // D x P, row-major
    bit weight_beat_err[];
    int data_style;

    function new(int features, int r0, bit diag, bit project, int cols, int samples,
                 bit mixed_rf = 1, int data_style = 0);
      this.features = features;
      this.r0 = r0;
      this.diag = diag;
      this.project = project;
      this.cols = cols;
      this.samples = samples;
      this.data_style = data_style;
      rf = new[features];
      foreach (rf[f]) rf[f] = mixed_rf ? $urandom_range(r0, 1) : r0;
      if (mixed_rf) rf[$urandom_range(features-1)] = r0;
      dense = new[samples];
      emb = new[samples];
      dense_err = new[samples];
      for (int s = 0; s < samples; s++) begin
        dense[s] = new[64 * r0];
        for (int k = 0; k < 64 * r0; k++) dense[s][k] = pick_byte();
        emb[s] = new[features];
        for (int f = 0; f < features; f++) begin
          emb[s][f] = new[64 * rf[f]];
          for (int k = 0; k < 64 * rf[f]; k++) emb[s][f][k] = pick_byte();
        end
        dense_err[s] = 1'b0;
      end
      weight = new[project ? 64 * r0 * cols : 0];
      foreach (weight[k]) weight[k] = pick_byte();
      weight_beat_err = new[weight.size() / 32];
    endfunction

    function byte pick_byte();
      case (data_style)
        1: return -128;
        2: return ($urandom_range(1) == 0) ? -128 : 127;
        default: return $urandom();
      endcase
    endfunction

    function int depth();
      return 64 * r0;
    endfunction

    function bit weight_failed();
      foreach (weight_beat_err[b]) if (weight_beat_err[b]) return 1'b1;
      return 1'b0;
    endfunction

    // X row i of sample s, element k
    function int x_value(int s, int i, int k);
      if (i == 0) return dense[s][k];
      if (k >= 64 * rf[i-1]) return 0;
      return emb[s][i-1][k];
    endfunction
  endclass

  // REFERENCE MODEL
  // Plain loops over X and W
  function automatic void expect_sample(tile_job job, int s, ref beat_t beats[$]);
    int rows;
    int values[$];
    int proj_values[$];
    bit fetch;
    bit proj_err;
    bit [31:0] status;
    rows = job.features + 1;
    fetch = job.dense_err[s];
    proj_err = job.project && job.weight_failed();
    status = 32'd0;
    status[`VD_IS_FETCH] = fetch;
    status[`VD_IS_PROJ_ERR] = proj_err;
    for (int i = 0; i < rows; i++) begin
      for (int j = 0; j < (job.diag ? i + 1 : i); j++) begin
        int sum;
        sum = 0;
        for (int k = 0; k < job.depth(); k++) sum += job.x_value(s, i, k) * job.x_value(s, j, k);
        values.push_back(fetch ? 0 : sum);
      end
    end
    if (job.project) begin
      for (int i = 0; i < rows; i++) begin
        for (int p = 0; p < job.cols; p++) begin
          int sum;
          sum = 0;
          for (int k = 0; k < job.depth(); k++) begin
            sum += job.x_value(s, i, k) * job.weight[k*job.cols+p];
          end
          proj_values.push_back((fetch || proj_err) ? 0 : sum);
        end
      end
    end
    pack(values, 1'b0, !job.project, status, beats);
    if (job.project) pack(proj_values, 1'b1, 1'b1, status, beats);
  endfunction

  function automatic void pack(int values[$], bit proj, bit last_section, bit [31:0] status,
                               ref beat_t beats[$]);
    beat_t beat;
    int total;
    total = values.size();
    for (int first = 0; first < total; first += 8) begin
      beat.count = (total - first < 8) ? total - first : 8;
      for (int e = 0; e < 8; e++) beat.values[e] = (e < beat.count) ? values[first+e] : 0;
      beat.proj = proj;
      beat.sample_last = last_section && (first + 8 >= total);
      beat.status = status;
      beats.push_back(beat);
    end
  endfunction

  // STATE
  tile_job jobs[$];
  tile_job weight_jobs[$];
  beat_t expected[$];
  int sample_end_cycle[$];
  int errors;
  int beats_checked;
  int samples_checked;
  int cycle;
  int epoch;  // bumped by abort and reset so that drivers stop
  int tr_percent;
  int fe_percent;
  int dn_percent;
  int stall_cycles;
  int max_abort_idle;
  int busy_interrupts;

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles, %0d beats outstanding", WATCHDOG_CYCLES,
           expected.size());
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (evt_tile_stall) stall_cycles <= stall_cycles + 1;
  end

  // FEATURE BUFFER OCCUPANCY
  // A sample is counted in when its last feature beat is taken and out with its dense release.
  // That release comes a cycle after the bank is freed, so the ready check subtracts a release
  // seen in the same cycle.
  int held;
  int most_held;
  int occupancy_errors;

  always @(posedge clk) begin
    int now_held;
    if (!rst_n || abort) begin
      held <= 0;
    end else begin
      now_held = held + ((fe_valid && fe_ready && fe_sample_end) ? 1 : 0) - (dn_release ? 1 : 0);
      held <= now_held;
      if (now_held > most_held) most_held <= now_held;
      if (now_held > FEATURE_BANKS || now_held < 0) begin
        $error("%0d samples held in %0d feature banks", now_held, FEATURE_BANKS);
        occupancy_errors++;
      end
      if (fe_valid && !tj_ready && fe_ready != (held - (dn_release ? 1 : 0) < FEATURE_BANKS)) begin
        $error("fe_ready %b with %0d of %0d feature banks held", fe_ready,
               held - (dn_release ? 1 : 0), FEATURE_BANKS);
        occupancy_errors++;
      end
    end
  end

  // Drivers act one time unit after a rising edge and learn of handshakes from these flags,
  // registered at the edge, so that they never race the design's own updates.
  logic tj_fired;
  logic fe_fired;
  logic wl_fired;

  always @(posedge clk) begin
    tj_fired <= tj_valid && tj_ready;
    fe_fired <= fe_valid && fe_ready;
    wl_fired <= wl_valid && wl_ready;
  end

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // JOB CONFIG DRIVER
  task automatic drive_job_config(tile_job job, int my_epoch);
    tj_valid    = 1'b1;
    tj_features = job.features[5:0];
    tj_r0       = job.r0[3:0];
    tj_diag     = job.diag;
    tj_project  = job.project;
    tj_cols     = job.cols[8:0];
    tj_samples  = job.samples[15:0];
    do tick(); while (!tj_fired && epoch == my_epoch);
    tj_valid = 1'b0;
  endtask

  // FEATURE DRIVER
  task automatic drive_features(tile_job job, int my_epoch);
    for (int s = 0; s < job.samples; s++) begin
      for (int f = 0; f < job.features; f++) begin
        for (int b = 0; b < 2 * job.rf[f]; b++) begin
          while ($urandom_range(
              99
          ) >= fe_percent) begin
            tick();
            if (epoch != my_epoch) return;
          end
          fe_valid = 1'b1;
          for (int e = 0; e < 32; e++) fe_data[8*e+:8] = job.emb[s][f][32*b+e];
          fe_beats = job.rf[f][3:0];
          fe_first = (b == 0);
          fe_last = (b == 2 * job.rf[f] - 1);
          fe_sample_end = fe_last && (f == job.features - 1);
          do begin
            tick();
            if (epoch != my_epoch) begin
              fe_valid = 1'b0;
              return;
            end
          end while (!fe_fired);
          fe_valid = 1'b0;
        end
      end
    end
  endtask

  task automatic run_job_inputs(int my_epoch);
    int index;
    index = 0;
    while (index < jobs.size() && epoch == my_epoch) begin
      drive_job_config(jobs[index], my_epoch);
      if (epoch != my_epoch) return;
      drive_features(jobs[index], my_epoch);
      index++;
    end
  endtask

  // DENSE DRIVER
  // One entry per feature bank is free after reset and abort, and each release returns one.
  int dense_released;

  always @(posedge clk) begin
    if (dn_release) dense_released <= dense_released + 1;
  end

  task automatic run_dense(int my_epoch);
    int released_before;
    int sent;
    released_before = dense_released;
    sent = 0;
    foreach (jobs[j]) begin
      for (int s = 0; s < jobs[j].samples; s++) begin
        int bad_beat;
        while (FEATURE_BANKS + dense_released - released_before - sent == 0 || $urandom_range(
            99
        ) >= dn_percent) begin
          tick();
          if (epoch != my_epoch) return;
        end
        sent++;
        bad_beat = jobs[j].dense_err[s] ? $urandom_range(2 * jobs[j].r0 - 1) : -1;
        for (int b = 0; b < 2 * jobs[j].r0; b++) begin
          dn_valid = 1'b1;
          for (int e = 0; e < 32; e++) dn_data[8*e+:8] = jobs[j].dense[s][32*b+e];
          dn_err  = (b == bad_beat);
          dn_last = (b == 2 * jobs[j].r0 - 1);
          tick();
          dn_valid = 1'b0;
          if (epoch != my_epoch) return;
          if ($urandom_range(3) == 0) tick();
        end
      end
    end
  endtask

  // WEIGHT LOADER
  task automatic run_weights(int my_epoch);
    while (weight_jobs.size() != 0 && epoch == my_epoch) begin
      tile_job job;
      int order[$];
      int beats;
      bit any_err;
      job = weight_jobs.pop_front();
      while (!wl_valid) begin
        tick();
        if (epoch != my_epoch) return;
      end
      repeat ($urandom_range(
          6
      )) begin
        tick();
        if (epoch != my_epoch) return;
      end
      wl_ready = 1'b1;
      do begin
        tick();
        if (epoch != my_epoch) begin
          wl_ready = 1'b0;
          return;
        end
      end while (!wl_fired);
      wl_ready = 1'b0;
      beats = job.weight.size() / 32;
      for (int b = 0; b < beats; b++) order.push_back(b);
      order.shuffle();
      any_err = 1'b0;
      foreach (order[n]) begin
        int b;
        b = order[n];
        wt_valid = 1'b1;
        wt_addr = b[10:0];
        for (int e = 0; e < 32; e++) wt_data[8*e+:8] = job.weight[32*b+e];
        wt_err = job.weight_beat_err[b];
        any_err |= job.weight_beat_err[b];
        tick();
        wt_valid = 1'b0;
        if (epoch != my_epoch) return;
        if ($urandom_range(7) == 0) tick();
      end
      repeat ($urandom_range(3)) tick();
      wt_done = 1'b1;
      wt_done_err = any_err;
      tick();
      wt_done = 1'b0;
      wt_done_err = 1'b0;
    end
  endtask

  // RESULT MONITOR
  always @(posedge clk) begin
    if (rst_n && !abort && tr_valid && tr_ready) begin
      beat_t beat;
      beats_checked++;
      if (expected.size() == 0) begin
        $error("result beat with none expected: count %0d proj %b", tr_count, tr_proj);
        errors++;
      end else begin
        beat = expected.pop_front();
        if (tr_count != beat.count || tr_proj != beat.proj || tr_sample_last != beat.sample_last ||
            tr_status != beat.status) begin
          $error("beat framing count %0d proj %b last %b status %h, expected %0d %b %b %h",
                 tr_count, tr_proj, tr_sample_last, tr_status, beat.count, beat.proj,
                 beat.sample_last, beat.status);
          errors++;
        end
        for (int e = 0; e < beat.count; e++) begin
          if ($signed(tr_data[32*e+:32]) !== beat.values[e]) begin
            $error("beat value %0d is %0d, expected %0d (proj %b)", e, $signed(tr_data[32*e+:32]),
                   beat.values[e], beat.proj);
            errors++;
          end
        end
        if (tr_sample_last) begin
          samples_checked++;
          sample_end_cycle.push_back(cycle);
        end
      end
    end
  end

  initial begin
    tr_ready = 1'b0;
    forever begin
      @(posedge clk);
      #1 tr_ready = ($urandom_range(99) < tr_percent);
    end
  end

  // SEQUENCES
  task automatic idle_inputs();
    tj_valid = 1'b0;
    tj_features = '0;
    tj_r0 = '0;
    tj_diag = 1'b0;
    tj_project = 1'b0;
    tj_cols = '0;
    tj_samples = '0;
    fe_valid = 1'b0;
    fe_data = '0;
    fe_beats = '0;
    fe_first = 1'b0;
    fe_last = 1'b0;
    fe_sample_end = 1'b0;
    dn_valid = 1'b0;
    dn_data = '0;
    dn_err = 1'b0;
    dn_last = 1'b0;
    wl_ready = 1'b0;
    wt_valid = 1'b0;
    wt_addr = '0;
    wt_data = '0;
    wt_err = 1'b0;
    wt_done = 1'b0;
    wt_done_err = 1'b0;
  endtask

  task automatic add_job(tile_job job);
    jobs.push_back(job);
    if (job.project) weight_jobs.push_back(job);
    for (int s = 0; s < job.samples; s++) expect_sample(job, s, expected);
  endtask

  task automatic wait_done(int limit);
    int guard;
    guard = 0;
    while (expected.size() != 0 || !idle) begin
      tick();
      guard++;
      if (guard > limit) begin
        $error("no drain after %0d cycles: %0d beats outstanding, idle %b", limit, expected.size(),
               idle);
        errors++;
        break;
      end
    end
  endtask

  // Runs the queued jobs to the end.
  task automatic run_all(int limit = 1000000);
    int my_epoch;
    my_epoch = epoch;
    fork
      run_job_inputs(my_epoch);
      run_dense(my_epoch);
      run_weights(my_epoch);
    join
    wait_done(limit);
    jobs.delete();
    weight_jobs.delete();
  endtask

  // Stops everything after a random delay with an abort or a reset.
  task automatic run_interrupted(bit use_reset, int delay);
    int my_epoch;
    int waited;
    my_epoch = epoch;
    fork
      begin
        fork
          run_job_inputs(my_epoch);
          run_dense(my_epoch);
          run_weights(my_epoch);
        join
      end
      begin
        repeat (delay) tick();
        if (!idle) busy_interrupts++;
        if (use_reset) rst_n = 1'b0;
        else abort = 1'b1;

        // Sources may drop their offers in the abort cycle or in the next one.
        if ($urandom_range(1)) #1;
        epoch++;
        tick();
        idle_inputs();
        abort = 1'b0;
        expected.delete();
        if (use_reset) begin
          repeat (3) tick();
          rst_n = 1'b1;
        end
      end
    join
    jobs.delete();
    weight_jobs.delete();
    expected.delete();
    waited = 0;
    while (!idle || tr_valid) begin
      tick();
      waited++;
      if (waited > IDLE_LIMIT) begin
        $error("not idle %0d cycles after %s", IDLE_LIMIT, use_reset ? "reset" : "abort");
        errors++;
        break;
      end
    end
    if (waited > max_abort_idle) max_abort_idle = waited;
  endtask

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  function automatic int budget(tile_job job);
    int blocks;
    int passes;
    blocks = ceil_div(job.features + 1, TILE_DIM);
    passes = blocks * (blocks + 1) / 2;
    if (job.project) passes += blocks * ceil_div(job.cols, TILE_DIM);
    return passes * job.depth() + 100;
  endfunction

  // Steady-state cycles per sample, from the interval between sample ends.
  task automatic measure(string label, tile_job job);
    int first;
    int last;
    int per_sample;
    sample_end_cycle.delete();
    tr_percent = 100;
    fe_percent = 100;
    dn_percent = 100;
    add_job(job);
    run_all();
    if (sample_end_cycle.size() != job.samples) begin
      $error("%s: %0d sample ends seen", label, sample_end_cycle.size());
      errors++;
      return;
    end
    first = sample_end_cycle[2];
    last = sample_end_cycle[job.samples-1];
    per_sample = (last - first) / (job.samples - 3);
    $display("PERF %s TILE_DIM=%0d F+1=%0d R0=%0d P=%0d: %0d cycles per sample, budget %0d", label,
             TILE_DIM, job.features + 1, job.r0, job.project ? job.cols : 0, per_sample, budget(job
             ));
    if (per_sample > budget(job)) begin
      $error("%s: %0d cycles per sample over the budget of %0d", label, per_sample, budget(job));
      errors++;
    end
  endtask

  function automatic tile_job job_of(int features, int r0, bit diag, bit project, int cols,
                                     int samples, bit mixed_rf = 1, int data_style = 0);
    tile_job job;
    job = new(features, r0, diag, project, cols, samples, mixed_rf, data_style);
    return job;
  endfunction

  function automatic tile_job random_job(int max_samples);
    tile_job job;
    int features;
    int r0;
    bit project;
    int cols;
    features = ($urandom_range(3) == 0) ? 31 : $urandom_range(31, 1);
    r0 = $urandom_range(8, 1);
    project = $urandom_range(1);
    cols = $urandom_range(256, 1);
    while (64 * r0 * cols > 65536) cols = $urandom_range(cols, 1);
    job = new(features, r0, $urandom_range(1), project, cols, $urandom_range(max_samples, 1));
    return job;
  endfunction

  // CASES
  task automatic case_small();
    // F + 1 = 2, diagonal off and on, Gram alone and with P = 1 and P = 16
    add_job(job_of(1, 1, 0, 0, 1, 3));
    add_job(job_of(1, 2, 1, 0, 1, 2));
    add_job(job_of(1, 1, 0, 1, 1, 2));
    add_job(job_of(1, 3, 1, 1, 16, 2));
    run_all();
  endtask

  task automatic case_full();
    // F + 1 = 32, mixed Rf up to R0 = 8, diagonal off and on
    add_job(job_of(31, 8, 0, 0, 1, 2));
    add_job(job_of(31, 8, 1, 0, 1, 2));
    add_job(job_of(31, 5, 1, 1, 16, 2));
    add_job(job_of(31, 1, 0, 0, 1, 3, 1, 1));
    add_job(job_of(31, 2, 1, 1, 24, 1, 0, 2));
    run_all();
  endtask

  task automatic case_proj();
    // P = 16, P = 1, P not a multiple of the tile, P = 256 at small R0
    add_job(job_of(9, 2, 0, 1, 16, 2));
    add_job(job_of(20, 3, 1, 1, 1, 2));
    add_job(job_of(13, 2, 0, 1, 23, 2));
    add_job(job_of(31, 1, 1, 1, 100, 1));
    add_job(job_of(17, 1, 0, 1, 256, 1));
    add_job(job_of(5, 4, 1, 1, 256, 1));

    // the whole scratchpad: 64 * 8 * 128 bytes
    add_job(job_of(31, 8, 0, 1, 128, 1));
    run_all();
  endtask

  task automatic case_errors();
    tile_job job;

    // dense errors on some samples
    job = new(11, 2, 1, 1, 20, 4);
    job.dense_err[1] = 1'b1;
    job.dense_err[3] = 1'b1;
    add_job(job);

    // weight error on one beat, with a dense error as well
    job = new(6, 2, 0, 1, 9, 3);
    job.weight_beat_err[$urandom_range(job.weight_beat_err.size()-1)] = 1'b1;
    job.dense_err[2] = 1'b1;
    add_job(job);

    // next job's weights are clean again
    add_job(job_of(6, 2, 0, 1, 9, 2));
    run_all();
  endtask

  task automatic case_back_to_back();
    // two projection jobs with different weights, then a Gram job and a third projection
    add_job(job_of(15, 2, 0, 1, 32, 3));
    add_job(job_of(15, 2, 0, 1, 32, 3));
    add_job(job_of(3, 1, 1, 0, 1, 2));
    add_job(job_of(7, 4, 1, 1, 40, 2));
    run_all();
  endtask

  task automatic case_backpressure();
    tr_percent = 15;
    fe_percent = 60;
    dn_percent = 40;
    add_job(job_of(31, 2, 1, 1, 48, 3));
    add_job(job_of(31, 1, 1, 1, 256, 3));
    fork
      run_all();
      begin
        // results held back long enough to fill the ring
        repeat (1500) @(posedge clk);
        tr_percent = 0;
        repeat (12000) @(posedge clk);
        tr_percent = 15;
      end
    join
    tr_percent = 100;
    fe_percent = 100;
    dn_percent = 100;
  endtask

  task automatic case_random(int jobs_count);
    for (int n = 0; n < jobs_count; n++) begin
      tr_percent = $urandom_range(100, 20);
      fe_percent = $urandom_range(100, 40);
      dn_percent = $urandom_range(100, 30);
      add_job(random_job(3));
      if ($urandom_range(1)) add_job(random_job(2));
      run_all();
    end
  endtask

  task automatic case_interrupt(bit use_reset);
    busy_interrupts = 0;
    for (int n = 0; n < 4; n++) begin
      // slow readers too, so that some interruptions find the result ring full
      tr_percent = (n % 2 == 0) ? 5 : 90;
      add_job(job_of(31, 4, 1, 1, 40, 3));
      add_job(job_of(9, 2, 0, 1, 16, 2));
      run_interrupted(use_reset, $urandom_range(3000, 50));

      // the tile must come back clean
      add_job(job_of(12, 2, 1, 1, 19, 2));
      run_all();
    end
    if (busy_interrupts != 4) begin
      $error("only %0d of 4 interruptions found the tile busy", busy_interrupts);
      errors++;
    end
  endtask

  task automatic case_perf();
    measure("gram", job_of(31, 2, 1, 0, 1, 10, 0));
    measure("proj16", job_of(31, 2, 1, 1, 16, 10, 0));
    measure("gram_r8", job_of(25, 8, 0, 0, 1, 6, 0));
    measure("small", job_of(7, 1, 0, 0, 1, 12, 0));
  endtask

  task automatic case_stall();
    // The feature source outruns the tile, so every bank fills and retirement waits.
    tr_percent = 100;
    fe_percent = 100;
    dn_percent = 100;
    add_job(job_of(26, 2, 0, 0, 1, 3 * FEATURE_BANKS, 0));
    add_job(job_of(26, 2, 0, 1, 16, 2 * FEATURE_BANKS, 0));
    add_job(job_of(5, 1, 1, 0, 1, FEATURE_BANKS + 1));
    run_all();
    if (stall_cycles == 0) begin
      $error("the feature source was never stalled");
      errors++;
    end
    if (most_held != FEATURE_BANKS) begin
      $error("at most %0d samples held, %0d banks expected full", most_held, FEATURE_BANKS);
      errors++;
    end
  endtask

  function automatic void require_hits(string what, int hits);
    if (hits == 0) begin
      $error("the case never reached: %s", what);
      errors++;
    end
  endfunction

  // MAIN
  initial begin
    string name;
    if (!$value$plusargs("CASE=%s", name)) name = "small";
    errors = 0;
    beats_checked = 0;
    samples_checked = 0;
    epoch = 0;
    cycle = 0;
    stall_cycles = 0;
    most_held = 0;
    occupancy_errors = 0;
    max_abort_idle = 0;
    tr_percent = 80;
    fe_percent = 90;
    dn_percent = 80;
    rst_n = 1'b0;
    abort = 1'b0;
    idle_inputs();
    repeat (5) tick();
    rst_n = 1'b1;
    tick();

    case (name)
      "small": case_small();
      "full": case_full();
      "proj": case_proj();
      "errors": case_errors();
      "back_to_back": case_back_to_back();
      "backpressure": case_backpressure();
      "random": case_random(12);
      "abort": case_interrupt(1'b0);
      "reset": case_interrupt(1'b1);
      "perf": case_perf();
      "stall": case_stall();
      default: $fatal(1, "unknown case %s", name);
    endcase

    // situations each case is there to reach, counted by the checker
    if (name == "backpressure") require_hits("ring full", dut.u_sva.ring_full_hits);
    if (name == "back_to_back")
      require_hits("projection waiting for weights", dut.u_sva.projection_wait_hits);
    if (name == "full") begin
      require_hits("back-to-back capture", dut.u_sva.back_to_back_hits);
      require_hits("all feature banks full", dut.u_sva.all_full_hits);
    end
    if (name == "stall") require_hits("all feature banks full", dut.u_sva.all_full_hits);
    errors += occupancy_errors;

    if (samples_checked == 0) begin
      $error("no sample was checked");
      errors++;
    end
    $display("case %s TILE_DIM=%0d FEATURE_BANKS=%0d: %0d samples, %0d beats checked", name,
             TILE_DIM, FEATURE_BANKS, samples_checked, beats_checked);
    $display("%0d stall cycles, %0d errors", stall_cycles, errors);
    if (name == "abort" || name == "reset") begin
      $display("idle at most %0d cycles after each %s", max_abort_idle, name);
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
