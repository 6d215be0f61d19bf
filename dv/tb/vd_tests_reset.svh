// Row reads of the run before a reset, which no row AR after it may name
class vd_row_fence extends vd_row_watch;
  bit old_rows[longint unsigned];
  longint stale;

  function new(int row_expect[longint unsigned]);
    foreach (row_expect[address]) old_rows[address] = 1;
  endfunction

  virtual function void on_read(int id, longint unsigned address, longint cycle);
    if (!old_rows.exists(address)) return;
    stale++;
    vd_log::error($sformatf(
                  "row AR ID %0d at 0x%0h of the run before the reset, at cycle %0d",
                  id,
                  address,
                  cycle
                  ));
  endfunction

  virtual function void on_done(int id, longint unsigned address, longint cycle);
  endfunction
endclass

// Reset pulses under traffic, each with a read and a write offered in its first cycle
virtual class vd_reset_test extends vd_test;
  vd_lite_txn id_read;
  vd_lite_txn base_write;
  bit [31:0] base_value;

  function new(vd_env env);
    super.new(env);
  endfunction

  // The accesses are posted in the same time step as the pulse is set, so the driver holds them
  // for the reset whichever process runs first at the edge.
  task pulse(int edges);
    @(posedge env.vif.clk);
    env.reset_left = edges + 1;
    base_value = $urandom;
    id_read = env.lite.post(0, REG_ID, 0, 0, 1);
    base_write = env.lite.post(1, REG_RING_BASE_HI, base_value, 4'hF, 1);
    while (env.reset_left > 0) @(posedge env.vif.clk);
    vd_log::info($sformatf("rst_n low at %0d edges up to cycle %0d", edges, env.release_cycle));

    // HOST STATE OF THE NEW RUN
    env.sb.new_epoch();
    env.cov.on_reset();
    env.producer = 0;
    env.enable_expected = 0;
    env.abort_done_expected = 0;
    env.counter_preload.delete();
    env.counter_raw.delete();
    env.wdog_cycles = 100_000;
    env.row.wdog = env.wdog_cycles;
    env.coal_count = 1;
    env.coal_timer = 0;
    env.int_enable = 0;
    env.cycle_counter_clear = env.cycle;
  endtask

  task check_first_cycle();
    longint start;
    start = env.cycle;
    while ((!id_read.done || !base_write.done) && env.cycle - start < 200) begin
      @(posedge env.vif.clk);
    end
    vd_log::check(id_read.done && base_write.done, $sformatf(
                  "first-cycle accesses unanswered 200 cycles after the reset (read %0d, write %0d)",
                  id_read.done,
                  base_write.done
                  ));
    env.check_first_accept(id_read, "ID read");
    env.check_first_accept(base_write, "RING_BASE_HI write");
    vd_log::check_eq("ID read in the first cycle after reset", id_read.rdata, ID_VALUE);
    env.expect_reg(REG_RING_BASE_HI, base_value, '1, "RING_BASE_HI written in the first cycle");
  endtask

  // Nothing goes out of a master port after reset while ENABLE is clear
  task check_quiet_run();
    env.wait_cycles(env.num_reads + RESET_DEPTH + 48);
    vd_log::check(env.master_offers == 0, $sformatf(
                  "%0d cycles with a VALID on a master port after the reset, ENABLE clear",
                  env.master_offers
                  ));
    env.expect_reg(REG_STATUS, 1 << STATUS_IDLE, 32'h1F, "STATUS after the sweep");
    env.expect_reg(REG_CONSUMER, 0, '1, "CONSUMER after reset");
    env.expect_reg(REG_CNT_ROW_AR, 0, '1, "CNT_ROW_AR after reset");
  endtask
endclass

// Review finding F1: a one-edge pulse with row ARs queued behind ARREADY, a 256-bit read and write
// in flight and a register write whose W has not arrived, then a job on a new ring
class vd_test_reset_pulse extends vd_reset_test;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.knobs.samples_min = 16;
    env.knobs.samples_max = 16;
    env.knobs.features_min = 4;
    env.knobs.features_max = 4;
    env.knobs.len_min = 8;
    env.knobs.len_max = 16;
    env.row.lat_min = 60;
    env.row.lat_max = 120;
    env.mem.b_lat_min = 60;
    env.mem.b_lat_max = 120;
  endfunction

  function bit stream_read_open();
    foreach (env.mem.reads[id]) if (env.mem.reads[id].size() != 0) return 1;
    return 0;
  endfunction

  virtual task body();
    vd_lite_txn held_write;
    vd_lite_txn held_read;
    vd_row_fence fence;
    longint start;
    bit ready;

    // TRAFFIC UP TO THE FIRST OUTPUT WRITE
    env.setup_ring(3);
    for (int j = 0; j < 3; j++) env.submit(env.make_job());
    env.doorbell();
    start = env.cycle;
    while (env.mem.write_bursts == 0 && env.cycle - start < 50_000) @(posedge env.vif.clk);
    vd_log::check(env.mem.write_bursts != 0, "no output write before the reset");

    // EVERY PORT HELD
    // Reads and writes taken from now on stay open, and ARREADY of the row port stays low.
    env.row.ar_stall_pct = 100;
    env.mem.r_lat_min = 100_000;
    env.mem.r_lat_max = 100_000;
    env.mem.w_hold_until = 64'h7FFF_FFFF_FFFF_FFFF;
    held_write = env.lite.post(1, REG_COAL_COUNT, 32'h0000_0055, 4'hF, 1);
    held_write.w_delay = 1_000_000;
    held_read = env.lite.post(0, REG_CONFIG0, 0, 0, 1);
    held_read.ready_delay = 1_000_000;
    start = env.cycle;
    ready = 0;
    while (!ready && env.cycle - start < 20_000) begin
      @(posedge env.vif.clk);
      ready = env.row.ar_wait >= 32 && stream_read_open() && env.mem.writes.size() != 0 &&
          env.lite.write_current == held_write && env.lite.aw_done && held_read.accept_cycle >= 0;
    end
    vd_log::check(env.row.ar_wait >= 32, "no row AR waiting for ARREADY at the reset");
    vd_log::check(stream_read_open(), "no 256-bit read open at the reset");
    vd_log::check(env.mem.writes.size() != 0, "no 256-bit write waiting for its data at the reset");
    vd_log::check(env.lite.aw_done && !env.lite.w_done,
                  "register write not half accepted at the reset");
    vd_log::check(held_read.accept_cycle >= 0, "register read not accepted before the reset");
    vd_log::info($sformatf(
                 "reset with a row AR waiting %0d cycles, %0d row reads and %0d 256-bit writes open",
                 env.row.ar_wait,
                 env.row.outstanding,
                 env.mem.writes.size()
                 ));

    // ONE EDGE OF RESET
    fence = new(env.row.row_expect);
    pulse(1);
    env.row.ar_stall_pct = 0;
    env.mem.r_lat_min = 6;
    env.mem.r_lat_max = 30;
    env.mem.w_hold_until = -1;
    vd_log::check(held_write.dropped && held_write.accept_cycle < 0,
                  "register write with its W outstanding not dropped by the reset");
    vd_log::check(held_read.dropped && !held_read.done,
                  "register read with its R outstanding not dropped by the reset");
    check_first_cycle();
    check_quiet_run();
    env.expect_reg(REG_COAL_COUNT, 1, 32'hFFFF, "COAL_COUNT, whose W the reset dropped");

    // A JOB ON A NEW RING
    env.row.watch = fence;
    run_and_check(2, 3);
    vd_log::info($sformatf("%0d row ARs of the old run after the reset", fence.stale));
  endtask
endclass

// Pulses of 1 to RESET_DEPTH + 1 edges under traffic, each followed by a job
class vd_test_reset_pulse_lengths extends vd_reset_test;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.knobs.samples_min = 8;
    env.knobs.samples_max = 8;
    env.knobs.features_min = 4;
    env.knobs.features_max = 4;
    env.knobs.len_min = 4;
    env.knobs.len_max = 8;
    env.row.lat_min = 100;
    env.row.lat_max = 300;
  endfunction

  virtual task body();
    vd_row_fence fence;
    for (int edges = 1; edges <= RESET_DEPTH + 1; edges++) begin
      env.row.watch = null;
      env.row.lat_min = 100;
      env.row.lat_max = 300;
      env.setup_ring(3);
      for (int j = 0; j < 2; j++) env.submit(env.make_job());
      env.doorbell();
      wait_outstanding(env.num_reads / 8, 20_000);
      vd_log::check(env.row.outstanding > 0, "no row reads outstanding at the reset");

      fence = new(env.row.row_expect);
      pulse(edges);
      check_first_cycle();
      check_quiet_run();

      env.row.watch = fence;
      env.row.lat_min = 20;
      env.row.lat_max = 60;
      run_and_check(1, 3);
    end
  endtask
endclass

function vd_test make_reset_test(string name, vd_env env);
  vd_test_reset_pulse pulse;
  vd_test_reset_pulse_lengths lengths;
  case (name)
    "reset_pulse": begin
      pulse = new(env);
      return pulse;
    end
    "reset_pulse_lengths": begin
      lengths = new(env);
      return lengths;
    end
    default: return null;
  endcase
endfunction
