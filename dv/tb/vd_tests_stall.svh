// Embedding jobs between interaction jobs that project, under the memory's stall plusargs
class vd_test_stall_mix extends vd_test_inter;
  function new(vd_env env);
    super.new(env, "stall_mix");
  endfunction

  virtual function void configure();
    super.configure();
    env.knobs.samples_min = 4;
    env.knobs.samples_max = 8;
    env.knobs.features_min = 2;
    env.knobs.features_max = 10;
    env.knobs.tables_max = 6;
    env.knobs.len_max = 16;
    env.knobs.oor_pct = 0;
    env.row.lat_min = 20;
    env.row.lat_max = 200;
    gen.project_pct = 100;
    gen.cols_max = 32;
    check_sample_count = 1;
    env.max_cycles = 2_000_000;
  endfunction

  virtual task body();
    int count;
    int embedding_every;
    count = env.arg("JOBS", 6);
    embedding_every = env.arg("EMB_EVERY", 3);
    env.setup_ring(3);
    for (int j = 0; j < count; j++) begin
      if (embedding_every > 0 && j % embedding_every == embedding_every - 1) submit(env.make_job());
      else submit(make_job(1, j));
      env.doorbell();
    end
    env.wait_done();
    check_all();
    report_stalls();
  endtask

  function void report_stalls();
    vd_log::info($sformatf("stall row AR: %s", env.row.describe_stalls(vd_row_mem::STALL_AR)));
    vd_log::info($sformatf("stall row R: %s", env.row.describe_stalls(vd_row_mem::STALL_R)));
    vd_log::info($sformatf("stall AR: %s", env.mem.describe_stalls(vd_axi_mem::STALL_AR)));
    vd_log::info($sformatf("stall R: %s", env.mem.describe_stalls(vd_axi_mem::STALL_R)));
    vd_log::info($sformatf("stall AW: %s", env.mem.describe_stalls(vd_axi_mem::STALL_AW)));
    vd_log::info($sformatf("stall W: %s", env.mem.describe_stalls(vd_axi_mem::STALL_W)));
    vd_log::info($sformatf("stall B: %s", env.mem.describe_stalls(vd_axi_mem::STALL_B)));
    for (int id = WRITE_EMBEDDING; id <= WRITE_INTER; id++) begin
      vd_log::info($sformatf(
                   "write ID %0d: %0d bursts waited for B at most", id, env.mem.b_open_max[id]));
    end
    vd_log::info($sformatf("row reads outstanding at most %0d", env.row.max_outstanding));
  endfunction
endclass

function vd_test make_stall_test(string name, vd_env env);
  vd_test_stall_mix mix;
  case (name)
    "stall_mix": begin
      mix = new(env);
      return mix;
    end
    default: return null;
  endcase
endfunction
