// ABORT IN THE INTERACTION PATH
// Two projection jobs, an abort at one point of the first, then a clean projection job
class vd_test_inter_abort_at extends vd_test_inter;
  string  point;
  vd_job  first;
  longint abort_done_cycle;

  function new(vd_env env, string point);
    super.new(env, {"abort_", point});
    this.point = point;
  endfunction

  virtual function void configure();
    super.configure();
    env.knobs.samples_min = 4;
    env.knobs.samples_max = 6;
    env.knobs.features_min = 5;
    env.knobs.features_max = 8;
    env.knobs.beats_min = 2;
    env.knobs.beats_max = 4;
    env.knobs.len_max = 3;
    gen.project_pct = 100;
    gen.cols_min = 16;
    gen.cols_max = 40;
    env.mem.log_writes = 1;

    // Two row blocks and many projection passes a sample, so one sample's results fill the ring
    if (point == "ring") begin
      env.knobs.samples_min = 3;
      env.knobs.samples_max = 3;
      env.knobs.features_min = 17;
      env.knobs.features_max = 20;
      env.knobs.beats_min = 1;
      env.knobs.beats_max = 1;
      gen.cols_min = 48;
      gen.cols_max = 64;
    end

    // Dense and weight data come late, so their beats arrive after the abort
    if (point == "reads") begin
      env.mem.r_extra_mask = 1 << STREAM_DENSE | 1 << STREAM_PROJ;
      env.mem.r_extra_lat  = env.arg("READ_DELAY", 400);
    end
  endfunction

  virtual task body();
    env.setup_ring(3);
    first = make_job(1, 0);
    submit(first);
    submit(make_job(1, 1));
    env.doorbell();

    case (point)
      "reads":  wait_reads();
      "tile":   wait_tile();
      "writer": wait_writer();
      "ring":   wait_ring();
      default:  vd_log::error({"unknown abort point ", point});
    endcase

    // The write port reopens a few cycles after the abort is accepted
    if (env.mem.aw_hold_until > env.cycle) begin
      env.mem.aw_hold_until = env.cycle + 24;
      env.mem.w_hold_until  = env.cycle + 24;
    end
    if (env.mem.b_hold_cycles > env.cycle) env.mem.b_hold_cycles = env.cycle + 24;
    abort_and_wait();
    abort_done_cycle = env.irq_rise_cycle;
    env.mem.r_extra_lat = 0;
    check_writes_after_abort();
    check_first_aborted();

    enable();
    submit(make_job(1, 2));
    env.doorbell();
    env.wait_done();
    check_all();
    check_no_write_after_done();

    vd_cover_hits::require("vd_top_sva.c_abort_interaction");
    case (point)
      "reads":  vd_cover_hits::require("vd_inter_rd_sva.c_beat_dropped");
      "writer": vd_cover_hits::require("vd_writer_sva.c_abort_drops_beats");
      "ring":   if (env.tile_dim == 8) vd_cover_hits::require("vd_tile_sva.c_ring_full");
      default:  ;
    endcase
  endtask

  // WAITS FOR THE ABORT POINT
  function int beats_to_come(int id);
    int count = 0;
    for (int i = 0; i < env.mem.reads[id].size(); i++) begin
      count += env.mem.reads[id][i].beats - env.mem.reads[id][i].sent;
    end
    return count;
  endfunction

  // a dense read and a weight read both issued and unanswered
  task wait_reads();
    longint start;
    start = env.cycle;
    while (!(beats_to_come(
        STREAM_DENSE
    ) != 0 && beats_to_come(
        STREAM_PROJ
    ) != 0) && env.cycle - start < 50_000) begin
      @(posedge env.vif.clk);
    end
    env.wait_cycles($urandom_range(32, 0));
    vd_log::info($sformatf(
                 "abort point: %0d dense and %0d weight beats to come",
                 beats_to_come(
                     STREAM_DENSE
                 ),
                 beats_to_come(
                     STREAM_PROJ
                 )
                 ));
    vd_log::check(beats_to_come(STREAM_DENSE) != 0 && beats_to_come(STREAM_PROJ) != 0,
                  "no dense and weight reads outstanding together");
  endtask

  // The first sample's triangle is written before its projection passes end
  task wait_tile();
    longint start;
    int delay;
    start = env.cycle;
    while (env.sb.inter.first_write_cycle < 0 && env.cycle - start < 100_000)
      @(posedge env.vif.clk);
    vd_log::check(env.sb.inter.first_write_cycle >= 0, "no interaction write before the abort");
    delay = env.arg("TILE_DELAY", $urandom_range(64 * first.r0(), 0));
    vd_log::info($sformatf("abort point: %0d cycles after the first interaction write", delay));
    env.wait_cycles(delay);
  endtask

  // AW and W held from the first interaction write, so interaction beats pile up in the writer.
  // The abort comes once beats of a burst whose last beat is not in have waited 32 cycles.
  task wait_writer();
    longint start;
    int waited;
    start = env.cycle;
    while (env.sb.inter.first_write_cycle < 0 && env.cycle - start < 100_000)
      @(posedge env.vif.clk);
    vd_log::check(env.sb.inter.first_write_cycle >= 0, "no interaction write before the hold");
    env.mem.aw_hold_until = 64'h7FFF_FFFF_FFFF_FFFF;
    env.mem.w_hold_until = 64'h7FFF_FFFF_FFFF_FFFF;
    start = env.cycle;
    waited = 0;
    while (waited < 32 && env.cycle - start < env.arg(
        "HOLD", 6000
    )) begin
      @(posedge env.vif.clk);
      waited = vd_cover_hits::level("writer_uncommitted_beats") ? waited + 1 : 0;
    end
    vd_log::info($sformatf(
                 "abort point: write port held for %0d cycles, beats of an open burst waiting %0d",
                 env.cycle - start,
                 waited
                 ));
  endtask

  // B of the interaction bursts held, so the interaction output backs up into the tile while the
  // embeddings still flow. At TILE_DIM 8 the tile then has a pass ready and no room in its result
  // ring. At TILE_DIM 16 it stops with room left, so the abort comes after a fixed hold there.
  task wait_ring();
    longint start;
    int hold;
    start = env.cycle;
    while (env.sb.inter.first_write_cycle < 0 && env.cycle - start < 100_000)
      @(posedge env.vif.clk);
    vd_log::check(env.sb.inter.first_write_cycle >= 0, "no interaction write before the hold");
    env.mem.b_hold_mask = 1 << WRITE_INTER;
    env.mem.b_hold_period = 0;
    env.mem.b_hold_cycles = 64'h7FFF_FFFF_FFFF_FFFF;
    hold = env.tile_dim == 8 ? 50_000 : env.arg("HOLD", 6000);
    start = env.cycle;
    while (vd_cover_hits::count(
        "vd_tile_sva.c_ring_full"
    ) == 0 && env.cycle - start < hold)
      @(posedge env.vif.clk);
    vd_log::info($sformatf(
                 "abort point: interaction B held for %0d cycles, tile result ring %s",
                 env.cycle - start,
                 vd_cover_hits::count(
                     "vd_tile_sva.c_ring_full"
                 ) != 0 ? "full" : "not full"
                 ));
    env.wait_cycles($urandom_range(32, 0));
  endtask

  // CHECKS
  // After the abort only bursts already committed complete, besides the records. The AW
  // slice's skid register and the AW register behind it can hold two committed bursts that
  // reach the port only after the abort.
  localparam int HIDDEN_BURSTS = 2;

  function void check_writes_after_abort();
    int late;
    int completed;
    foreach (env.mem.write_log[i]) begin
      axi_write_log_t entry;
      entry = env.mem.write_log[i];
      if (entry.aw_cycle <= env.sb.abort_hi) continue;
      if (entry.id == WRITE_RECORD) begin
        vd_log::check(entry.aw_cycle < abort_done_cycle, $sformatf(
                      "record at 0x%0h written at %0d, after ABORT_DONE at %0d",
                      entry.address,
                      entry.aw_cycle,
                      abort_done_cycle
                      ));
        continue;
      end
      if ((entry.aw_offer >= 0 && entry.aw_offer <= env.sb.abort_hi) ||
          (entry.w_offer >= 0 && entry.w_offer <= env.sb.abort_hi)) begin
        completed++;
        continue;
      end
      late++;
      vd_log::info($sformatf(
                   "write ID %0d at 0x%0h (%0d beats) first offered at AW %0d, W %0d, after the abort at %0d",
                   entry.id,
                   entry.address,
                   entry.beats,
                   entry.aw_offer,
                   entry.w_offer,
                   env.sb.abort_hi
                   ));
    end
    vd_log::info(
        $sformatf(
        "after the abort: %0d issued bursts completed, %0d first offered later", completed, late));
    vd_log::check(late <= HIDDEN_BURSTS, $sformatf(
                  "%0d bursts first offered after the abort, at most %0d were committed before it",
                  late,
                  HIDDEN_BURSTS
                  ));
  endfunction

  function void check_first_aborted();
    bit [31:0] result;
    result = env.mem.read32((first.record_addr & ~64'h1F) + 4);
    vd_log::check(first.record_aw_cycle > env.sb.abort_hi, $sformatf(
                  "job %0d: record at %0d, before the abort", first.index, first.record_aw_cycle));
    vd_log::check_eq($sformatf("job %0d record result", first.index), result[7:0], RESULT_ABORTED);
  endfunction

  // Nothing is written between ABORT_DONE and the next job's first descriptor read
  function void check_no_write_after_done();
    longint next_fetch = 64'h7FFF_FFFF_FFFF_FFFF;
    foreach (env.sb.jobs[j]) begin
      if (env.sb.jobs[j].desc_ar_cycle > abort_done_cycle &&
          env.sb.jobs[j].desc_ar_cycle < next_fetch) begin
        next_fetch = env.sb.jobs[j].desc_ar_cycle;
      end
    end
    foreach (env.mem.write_log[i]) begin
      vd_log::check(
          !(env.mem.write_log[i].aw_cycle > abort_done_cycle &&
            env.mem.write_log[i].aw_cycle < next_fetch),
          $sformatf(
          "write ID %0d at 0x%0h at %0d, between ABORT_DONE and the next descriptor read",
          env.mem.write_log[i].id,
          env.mem.write_log[i].address,
          env.mem.write_log[i].aw_cycle
          ));
    end
  endfunction
endclass

function vd_test make_abort_test(string name, vd_env env);
  vd_test_inter_abort_at inter_abort_at;
  case (name)
    "inter_abort_reads", "inter_abort_tile", "inter_abort_writer", "inter_abort_ring": begin
      inter_abort_at = new(env, name.substr(12, name.len() - 1));
      return inter_abort_at;
    end
    default: return null;
  endcase
endfunction
