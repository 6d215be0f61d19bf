// Unit testbench for the interaction path around the tile.
`include "vd_defines.vh"

// The models mix int arithmetic with vectors of the design on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_inter;

  localparam int WATCHDOG_CYCLES = 4000000;
  localparam int ABORT_BOUND = 400;
  localparam longint PAGE = 4096;
  localparam int DENSE_ENTRIES = 4;
  localparam int SIZE_MIXED = 99;  // job sizes drawn per job

  // DUT SIGNALS
  logic                     clk;
  logic                     rst_n;
  logic                     abort;
  wire                      idle;
  logic                     ij_valid;
  wire                      ij_ready;
  logic                     ij_bank;
  logic [     `VD_IJ_W-1:0] ij_data;
  wire                      pe_valid;
  wire                      pe_bank;
  logic                     wq_valid;
  wire                      wq_ready;
  logic [`VD_BUSDATA_W-1:0] wq_data;
  logic                     wq_first;
  logic                     wq_last;
  logic                     wq_bank;
  logic [  `VD_BEATS_W-1:0] wq_beats;
  logic                     wq_job_last;
  wire                      ww_valid;
  logic                     ww_ready;
  wire                      tj_valid;
  logic                     tj_ready;
  wire  [              5:0] tj_features;
  wire  [              3:0] tj_r0;
  wire                      tj_diag;
  wire                      tj_project;
  wire  [              8:0] tj_cols;
  wire  [             15:0] tj_samples;
  wire                      fe_valid;
  logic                     fe_ready;
  wire  [`VD_BUSDATA_W-1:0] fe_data;
  wire  [  `VD_BEATS_W-1:0] fe_beats;
  wire                      fe_first;
  wire                      fe_last;
  wire                      dn_valid;
  wire  [`VD_BUSDATA_W-1:0] dn_data;
  wire                      dn_err;
  wire                      dn_last;
  logic                     dn_release;
  logic                     wl_valid;
  wire                      wl_ready;
  wire                      wt_valid;
  wire  [             10:0] wt_addr;
  wire  [`VD_BUSDATA_W-1:0] wt_data;
  wire                      wt_err;
  wire                      wt_done;
  wire                      wt_done_err;
  logic                     tr_valid;
  wire                      tr_ready;
  logic [`VD_BUSDATA_W-1:0] tr_data;
  logic [              3:0] tr_count;
  logic                     tr_proj;
  logic                     tr_sample_last;
  logic [             31:0] tr_status;
  wire  [              1:0] rd_req_valid;
  logic [              1:0] rd_req_ready;
  wire  [            127:0] rd_req_addr;
  wire  [             15:0] rd_req_len;
  logic [              1:0] rd_resp_valid;
  logic [`VD_BUSDATA_W-1:0] rd_resp_data;
  logic                     rd_resp_err;
  logic                     rd_resp_last;
  wire                      iw_valid;
  logic                     iw_ready;
  wire  [`VD_BUSDATA_W-1:0] iw_data;
  wire  [   `VD_ADDR_W-1:0] iw_addr;
  wire                      iw_last;
  wire                      iw_bank;
  wire                      iw_job_last;
  wire                      evt_sample;

  vd_inter #(
      .FEATURE_BANKS(DENSE_ENTRIES)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (abort),
      .idle          (idle),
      .ij_valid      (ij_valid),
      .ij_ready      (ij_ready),
      .ij_bank       (ij_bank),
      .ij_data       (ij_data),
      .pe_valid      (pe_valid),
      .pe_bank       (pe_bank),
      .wq_valid      (wq_valid),
      .wq_ready      (wq_ready),
      .wq_data       (wq_data),
      .wq_first      (wq_first),
      .wq_last       (wq_last),
      .wq_bank       (wq_bank),
      .wq_beats      (wq_beats),
      .wq_job_last   (wq_job_last),
      .ww_valid      (ww_valid),
      .ww_ready      (ww_ready),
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
      .rd_req_valid  (rd_req_valid),
      .rd_req_ready  (rd_req_ready),
      .rd_req_addr   (rd_req_addr),
      .rd_req_len    (rd_req_len),
      .rd_resp_valid (rd_resp_valid),
      .rd_resp_data  (rd_resp_data),
      .rd_resp_err   (rd_resp_err),
      .rd_resp_last  (rd_resp_last),
      .iw_valid      (iw_valid),
      .iw_ready      (iw_ready),
      .iw_data       (iw_data),
      .iw_addr       (iw_addr),
      .iw_last       (iw_last),
      .iw_bank       (iw_bank),
      .iw_job_last   (iw_job_last),
      .evt_sample    (evt_sample)
  );

  int errors;
  int checks;
  longint cycle;

  task automatic fail(string text);
    $error("%0d: %s", cycle, text);
    errors++;
  endtask

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // MEMORY
  // Read data is a fixed function of the address, and error beats are listed by beat address.
  bit read_err[longint];

  function automatic bit [7:0] mem_byte(longint addr);
    bit [63:0] z = addr * 64'h9E37_79B9_7F4A_7C15;
    return z[47:40] ^ z[23:16];
  endfunction

  function automatic bit [255:0] mem_beat(longint addr);
    bit [`VD_BUSDATA_W-1:0] data;
    for (int b = 0; b < 32; b++) data[8*b+:8] = mem_byte(addr + b);
    return data;
  endfunction

  // REQUANTIZATION
  function automatic int requant(int acc, int mult, int shift, output bit sat);
    longint p;
    longint nudge;
    longint x;
    longint mask;
    longint rem;
    longint threshold;
    longint r;
    if (acc == -2147483648 && mult == -2147483648) begin
      x = 2147483647;
    end else begin
      p = longint'(acc) * longint'(mult);
      nudge = (p >= 0) ? (longint'(1) << 30) : (1 - (longint'(1) << 30));
      x = (p + nudge) / (longint'(1) << 31);
    end
    mask = (longint'(1) << shift) - 1;
    rem = x & mask;
    threshold = (mask >> 1) + ((x < 0) ? 1 : 0);
    r = (x >>> shift) + ((rem > threshold) ? 1 : 0);
    sat = (r > 127) || (r < -128);
    if (r > 127) r = 127;
    if (r < -128) r = -128;
    return int'(r);
  endfunction

  // JOBS
  class job_t;
    int index;
    bit bank;
    bit inter;
    bit project;
    bit int32;
    bit diag;
    int features;
    int r0;
    int cols;
    int samples;
    longint dense_addr;
    longint inter_addr;
    longint proj_addr;
    int mult;
    int shift;
    int rf[];
    bit [7:0] emb[][][];  // sample, feature, byte
    bit dense_err[];
    bit weight_err;
    bit aborted;
    bit done;
    int written;

    function int rows();
      return features + 1;
    endfunction
    function int depth();
      return 64 * r0;
    endfunction
    function int tri_count();
      return rows() * features / 2 + (diag ? rows() : 0);
    endfunction
    function int tri_bytes();
      return 32 * ((tri_count() * (int32 ? 4 : 1) + 31) / 32);
    endfunction
    function int proj_bytes();
      return project ? 32 * ((rows() * cols * 4 + 31) / 32) : 0;
    endfunction
    function int stride();
      return 32 + tri_bytes() + proj_bytes();
    endfunction

    function bit [`VD_IJ_W-1:0] record();
      bit [`VD_IJ_W-1:0] value = 0;
      value[`VD_IJ_PROJECT] = project;
      value[`VD_IJ_INT32] = int32;
      value[`VD_IJ_DIAG] = diag;
      value[`VD_IJ_FEATURES] = features;
      value[`VD_IJ_R0] = r0;
      value[`VD_IJ_COLS] = cols;
      value[`VD_IJ_SAMPLES] = samples;
      value[`VD_IJ_SHIFT] = shift;
      value[`VD_IJ_MULT] = mult;
      value[`VD_IJ_DENSE_ADDR] = dense_addr;
      value[`VD_IJ_INTER_ADDR] = inter_addr;
      value[`VD_IJ_PROJ_ADDR] = proj_addr;
      return value;
    endfunction

    // row i of X for sample s, zero padded to 64*R0
    function int x_value(int s, int i, int k);
      if (i == 0) return $signed(mem_byte(dense_addr + longint'(s) * depth() + k));
      if (k >= 64 * rf[i-1]) return 0;
      return $signed(emb[s][i-1][k]);
    endfunction

    function int w_value(int k, int p);
      return $signed(mem_byte(proj_addr + longint'(k) * cols + p));
    endfunction
  endclass

  longint area_next;

  function automatic longint take_area(longint bytes, int align);
    longint addr;
    addr = (area_next + align - 1) & ~longint'(align - 1);
    if (chance(30)) begin
      // start just below a 4 KB page so the first transfers cross or meet it
      addr = ((addr + PAGE) & ~(PAGE - 1)) - align * $urandom_range(1, 4);
      if (addr < area_next) addr += PAGE;
    end
    area_next = addr + bytes + 256;
    return addr;
  endfunction

  function automatic job_t make_job(int index, int size);
    job_t job = new();
    int   largest_cols;
    job.index = index;
    job.bank = index[0];
    job.inter = (size >= 0);
    job.samples = $urandom_range(1, 5);
    job.features = (size > 1) ? $urandom_range(24, 31) : $urandom_range(1, (size == 1) ? 12 : 4);
    job.r0 = $urandom_range(1, (size > 1) ? 8 : 3);
    job.project = chance(60);
    job.int32 = chance(50);
    job.diag = chance(50);
    largest_cols = 1024 / job.r0;
    if (largest_cols > 256) largest_cols = 256;
    if (size <= 1 && largest_cols > 40) largest_cols = 40;
    job.cols  = chance(15) ? largest_cols : $urandom_range(1, largest_cols);

    // small multipliers give both saturated and in-range outputs
    job.mult  = chance(50) ? $urandom_range(1, 1 << 22) : $urandom;
    job.shift = $urandom_range(0, 31);
    if (chance(10)) job.mult = -2147483648;
    job.rf = new[job.features];
    foreach (job.rf[f]) job.rf[f] = $urandom_range(1, job.r0);
    job.rf[$urandom_range(job.features-1)] = job.r0;
    job.emb = new[job.samples];
    foreach (job.emb[s]) begin
      job.emb[s] = new[job.features];
      foreach (job.emb[s][f]) begin
        job.emb[s][f] = new[64 * job.rf[f]];

        // a bad bag retires as zeros
        foreach (job.emb[s][f][b]) job.emb[s][f][b] = chance(3) ? 8'd0 : 8'($urandom);
      end
    end
    job.dense_err = new[job.samples];
    if (job.inter) begin
      job.dense_addr = take_area(longint'(job.samples) * job.depth(), 64);
      job.inter_addr = take_area(longint'(job.samples) * job.stride(), 32);
      job.proj_addr  = take_area(longint'(job.depth()) * job.cols, 64);
      foreach (job.dense_err[s]) begin
        job.dense_err[s] = chance(10);
        if (job.dense_err[s]) begin
          read_err[(job.dense_addr+longint'(s)*job.depth())/32+$urandom_range(2*job.r0-1)] = 1;
        end
      end
      job.weight_err = job.project && chance(15);
      if (job.weight_err) begin
        read_err[job.proj_addr/32+$urandom_range(2*job.r0*job.cols-1)] = 1;
      end
    end
    return job;
  endfunction

  job_t jobs[$];
  job_t inter_jobs[$];  // interaction jobs in order, for the tile and the output checks
  int samples_expected;
  int samples_counted;
  int pe_expected;
  int pe_seen;
  bit stop_traffic;

  // COMMAND SIDE AND BAG SOURCE
  bit ij_fired;
  bit wq_fired;

  always @(posedge clk) begin
    ij_fired <= ij_valid && ij_ready;
    wq_fired <= wq_valid && wq_ready;
  end

  task automatic run_job(job_t job);
    if (job.inter) begin
      ij_valid = 1'b1;
      ij_bank  = job.bank;
      ij_data  = job.record();
      do @(negedge clk); while (!ij_fired && !stop_traffic);
      ij_valid = 1'b0;
      if (stop_traffic) return;
      samples_expected += job.samples;
      if (job.weight_err) pe_expected++;
    end
    repeat ($urandom_range(0, 20)) @(negedge clk);
    for (int s = 0; s < job.samples; s++) begin
      for (int f = 0; f < job.features; f++) begin
        for (int beat = 0; beat < 2 * job.rf[f]; beat++) begin
          while (chance(
              20
          )) begin
            @(negedge clk);
            if (stop_traffic) return;
          end
          wq_valid = 1'b1;
          for (int b = 0; b < 32; b++) wq_data[8*b+:8] = job.emb[s][f][32*beat+b];
          wq_first    = (beat == 0);
          wq_last     = (beat == 2 * job.rf[f] - 1);
          wq_bank     = job.bank;
          wq_beats    = job.rf[f];
          wq_job_last = (s == job.samples - 1) && (f == job.features - 1);
          do begin
            @(negedge clk);
            if (stop_traffic) begin
              wq_valid = 1'b0;
              return;
            end
          end while (!wq_fired);
          wq_valid = 1'b0;
        end
      end
    end
  endtask

  // The writer and the tile take a beat of an interaction job together.
  always @(posedge clk) begin
    if (rst_n && wq_valid && wq_ready) begin
      checks++;
      if (!ww_valid || !ww_ready) fail("bag beat taken without the writer");
    end
    if (rst_n && fe_valid && !(wq_valid && wq_ready && fe_ready)) begin
      if (fe_ready) fail("feature beat offered without the requantizer's beat taken");
    end
  end

  // TILE MODEL
  typedef struct {
    int job;
    int sample;
  } sample_ref_t;

  int tile_jobs[$];  // interaction jobs whose config the tile took
  int fe_job;  // position in tile_jobs of the job receiving features
  int fe_sample;
  int fe_feature;
  int fe_beat;
  int fe_bank_samples;  // samples held in the two feature banks
  sample_ref_t feature_done[$];
  int dn_job;
  int dn_sample;
  int dn_beat;
  bit dn_sample_err;
  int dense_entries;
  bit dense_done_err[$];
  int taken_count[int];  // samples of each job whose features the tile took
  int wl_job;  // position in tile_jobs of the next projection job to load
  int wt_job;  // job whose weights are arriving, -1 when none
  int wt_expect;
  bit wt_seen_err;
  bit weights_loaded[int];
  bit weights_failed[int];
  int projected_job;  // last projection job whose samples all left
  bit [`VD_BUSDATA_W-1:0] tr_queue_data[$];
  int tr_queue_count[$];
  bit tr_queue_proj[$];
  bit tr_queue_last[$];
  bit [31:0] tr_queue_status[$];
  int release_due;
  int tr_percent;
  int fe_percent;

  function automatic void tile_reset();
    tile_jobs.delete();
    fe_job = 0;
    fe_sample = 0;
    fe_feature = 0;
    fe_beat = 0;
    fe_bank_samples = 0;
    feature_done.delete();
    dn_job = 0;
    dn_sample = 0;
    dn_beat = 0;
    dn_sample_err = 0;
    dense_entries = 0;
    dense_done_err.delete();
    taken_count.delete();
    wl_job = 0;
    wt_job = -1;
    wt_seen_err = 0;
    projected_job = -1;
    tr_queue_data.delete();
    tr_queue_count.delete();
    tr_queue_proj.delete();
    tr_queue_last.delete();
    tr_queue_status.delete();
    release_due = 0;
  endfunction

  // earlier projection job of the tile, -1 when none
  function automatic int previous_projection(int position);
    for (int p = position - 1; p >= 0; p--)
    if (inter_jobs[tile_jobs[p]].project) return tile_jobs[p];
    return -1;
  endfunction

  function automatic void compute_sample(int position, int s, bit dense_bad);
    job_t job = inter_jobs[position];
    int values[$];
    int proj_values[$];
    int x[32][512];
    bit proj_bad;
    bit [31:0] status = 0;
    proj_bad = job.project && weights_failed[position];
    for (int i = 0; i < job.rows(); i++) begin
      for (int k = 0; k < job.depth(); k++) x[i][k] = job.x_value(s, i, k);
    end
    for (int i = 0; i < job.rows(); i++) begin
      for (int j = 0; j <= i; j++) begin
        int sum = 0;
        if (j == i && !job.diag) continue;
        for (int k = 0; k < job.depth(); k++) sum += x[i][k] * x[j][k];
        values.push_back(dense_bad ? 0 : sum);
      end
    end
    if (job.project) begin
      for (int i = 0; i < job.rows(); i++) begin
        for (int p = 0; p < job.cols; p++) begin
          int sum = 0;
          if (!dense_bad && !proj_bad) begin
            for (int k = 0; k < job.depth(); k++) sum += x[i][k] * job.w_value(k, p);
          end
          proj_values.push_back(sum);
        end
      end
    end
    status[`VD_IS_FETCH] = dense_bad;
    status[`VD_IS_PROJ_ERR] = proj_bad;
    // eight values a beat, the triangle first, garbage in unused lanes
    for (int section = 0; section < 2; section++) begin
      int list[$];
      list = (section == 0) ? values : proj_values;
      for (int start = 0; start < list.size(); start += 8) begin
        bit [`VD_BUSDATA_W-1:0] data = {8{$urandom}};
        int count = (list.size() - start < 8) ? list.size() - start : 8;
        for (int e = 0; e < count; e++) data[32*e+:32] = list[start+e];
        tr_queue_data.push_back(data);
        tr_queue_count.push_back(count);
        tr_queue_proj.push_back(section);
        tr_queue_last.push_back(0);
        tr_queue_status.push_back(status);
      end
    end
    tr_queue_last[tr_queue_last.size()-1] = 1;
  endfunction

  // Inputs are sampled at the rising edge, outputs change at the falling edge.
  bit tj_fired;
  bit fe_fired;
  bit tr_fired;
  bit wl_fired;

  always @(posedge clk) begin
    tj_fired <= tj_valid && tj_ready;
    fe_fired <= fe_valid && fe_ready;
    tr_fired <= tr_valid && tr_ready;
    wl_fired <= wl_valid && wl_ready;
    if (!rst_n || abort) begin
      tile_reset();
    end else begin
      // job configs in job order
      if (tj_valid && tj_ready) begin
        job_t job;
        checks++;
        if (tile_jobs.size() >= inter_jobs.size()) begin
          fail("tile config with no interaction job");
        end else begin
          job = inter_jobs[tile_jobs.size()];
          if (tj_features !== 6'(job.features) || tj_r0 !== 4'(job.r0) ||
              tj_diag !== job.diag || tj_project !== job.project || tj_cols !== 9'(job.cols) ||
              tj_samples !== 16'(job.samples)) begin
            fail($sformatf("job %0d tile config differs", job.index));
          end
          tile_jobs.push_back(tile_jobs.size());
        end
      end

      // feature beats, F bags a sample
      if (fe_valid && fe_ready) begin
        job_t job;
        checks++;
        if (fe_job >= tile_jobs.size()) begin
          fail("feature beat before its job config");
        end else begin
          job = inter_jobs[tile_jobs[fe_job]];
          for (int b = 0; b < 32; b++) begin
            if (fe_data[8*b+:8] !== job.emb[fe_sample][fe_feature][32*fe_beat+b]) begin
              fail($sformatf(
                   "job %0d sample %0d feature %0d beat %0d data differs",
                   job.index,
                   fe_sample,
                   fe_feature,
                   fe_beat
                   ));
              break;
            end
          end
          if (fe_first !== (fe_beat == 0) || fe_beats !== 4'(job.rf[fe_feature]) ||
              fe_last !== (fe_beat == 2 * job.rf[fe_feature] - 1)) begin
            fail("feature beat framing differs");
          end
          fe_beat++;
          if (fe_beat == 2 * job.rf[fe_feature]) begin
            fe_beat = 0;
            fe_feature++;
            if (fe_feature == job.features) begin
              sample_ref_t done;
              done.job = tile_jobs[fe_job];
              done.sample = fe_sample;
              feature_done.push_back(done);
              taken_count[done.job] = taken_count.exists(done.job) ? taken_count[done.job] + 1 : 1;
              fe_bank_samples++;
              fe_feature = 0;
              fe_sample++;
              if (fe_sample == job.samples) begin
                fe_sample = 0;
                fe_job++;
              end
            end
          end
        end
      end

      // dense vectors in sample order, into reserved entries only, possibly ahead of the
      // job's config
      if (dn_valid) begin
        job_t job;
        checks++;
        if (dn_job >= inter_jobs.size()) begin
          fail("dense beat with no interaction job");
        end else begin
          job = inter_jobs[dn_job];
          if (dn_beat == 0) begin
            if (dense_entries == DENSE_ENTRIES) fail("dense vector with every entry in use");
            dense_entries++;
          end
          if (dn_data !== mem_beat(
                  job.dense_addr + longint'(dn_sample) * job.depth() + 32 * dn_beat
              )) begin
            fail($sformatf(
                 "job %0d sample %0d dense beat %0d data differs", job.index, dn_sample, dn_beat));
          end
          if (dn_err !== read_err.exists(
                  (job.dense_addr + longint'(dn_sample) * job.depth()) / 32 + dn_beat
              )) begin
            fail("dense error flag differs");
          end
          dn_sample_err |= dn_err;
          if (dn_last !== (dn_beat == 2 * job.r0 - 1)) fail("dense last flag differs");
          dn_beat++;
          if (dn_beat == 2 * job.r0) begin
            dense_done_err.push_back(dn_sample_err);
            if (dn_sample_err !== job.dense_err[dn_sample]) fail("dense error of a sample differs");
            dn_beat = 0;
            dn_sample_err = 0;
            dn_sample++;
            if (dn_sample == job.samples) begin
              dn_sample = 0;
              dn_job++;
            end
          end
        end
      end

      // weights after the load request, in beat order
      if (wl_valid && wl_ready) begin
        checks++;
        wt_job = tile_jobs[wl_job];
        wt_expect = 0;
        wt_seen_err = 0;
        wl_job++;
      end
      if (wt_valid) begin
        job_t job;
        checks++;
        if (wt_job < 0) begin
          fail("weight beat without a load");
        end else begin
          job = inter_jobs[wt_job];
          if (wt_addr !== 11'(wt_expect))
            fail($sformatf("weight beat %0d, expected %0d", wt_addr, wt_expect));
          if (wt_data !== mem_beat(job.proj_addr + 32 * longint'(wt_expect))) begin
            fail($sformatf("job %0d weight beat %0d data differs", job.index, wt_expect));
          end
          if (wt_err !== read_err.exists(job.proj_addr / 32 + wt_expect))
            fail("weight error differs");
          wt_seen_err |= wt_err;
          wt_expect++;
        end
      end
      if (pe_valid && !wt_done) fail("projection error without a weight load ending");
      if (wt_done) begin
        job_t job;
        checks++;
        if (wt_job < 0) begin
          fail("weight done without a load");
        end else begin
          job = inter_jobs[wt_job];
          if (wt_expect != 2 * job.r0 * job.cols) begin
            fail($sformatf(
                 "job %0d: %0d weight beats, expected %0d",
                 job.index,
                 wt_expect,
                 2 * job.r0 * job.cols
                 ));
          end
          if (wt_done_err !== wt_seen_err || wt_seen_err !== job.weight_err) begin
            fail("weight done error differs");
          end

          // the command processor hears of the failed load with the job's bank
          if (pe_valid !== wt_done_err || (pe_valid && pe_bank !== job.bank)) begin
            fail("projection error report differs");
          end
          weights_loaded[wt_job] = 1;
          weights_failed[wt_job] = wt_done_err;
          wt_job = -1;
        end
      end

      // results of the oldest sample whose inputs are all in
      if (tr_valid && tr_ready) begin
        void'(tr_queue_data.pop_front());
        void'(tr_queue_count.pop_front());
        void'(tr_queue_proj.pop_front());
        void'(tr_queue_status.pop_front());
        if (tr_queue_last.pop_front()) begin
          sample_ref_t done;
          done = feature_done.pop_front();
          void'(dense_done_err.pop_front());
          fe_bank_samples--;
          release_due = 1;
          if (inter_jobs[done.job].project && done.sample == inter_jobs[done.job].samples - 1) begin
            projected_job = done.job;
          end
        end
      end
      if (tr_queue_data.size() == 0 && feature_done.size() != 0 && dense_done_err.size() != 0) begin
        job_t job;
        job = inter_jobs[feature_done[0].job];
        if (!job.project || weights_loaded.exists(feature_done[0].job)) begin
          compute_sample(feature_done[0].job, feature_done[0].sample, dense_done_err[0]);
        end
      end
    end
  end

  // tile handshakes and pulses
  always @(negedge clk) begin
    tj_ready = rst_n && chance(50);
    fe_ready = rst_n && (fe_job < tile_jobs.size()) && (fe_bank_samples < 2) && chance(fe_percent);
    dn_release = 0;
    if (release_due && rst_n) begin
      dn_release  = 1;
      release_due = 0;
      dense_entries--;
    end

    // the next projection job's weights load once the previous one is projected
    if (wl_fired || !rst_n) wl_valid = 0;
    if (rst_n && !wl_valid && wt_job < 0 && wl_job < tile_jobs.size()) begin
      while (wl_job < tile_jobs.size() && !inter_jobs[tile_jobs[wl_job]].project) wl_job++;
      if (wl_job < tile_jobs.size()) begin
        int previous;
        previous = previous_projection(wl_job);
        wl_valid = (previous < 0 || projected_job >= previous) && chance(60);
      end
    end

    // a result offered stays offered until it is taken
    if (tr_fired || !rst_n || tr_queue_data.size() == 0) tr_valid = 0;
    if (!tr_valid) tr_valid = rst_n && tr_queue_data.size() != 0 && chance(tr_percent);
    if (tr_queue_data.size() != 0) begin
      tr_data = tr_queue_data[0];
      tr_count = tr_queue_count[0];
      tr_proj = tr_queue_proj[0];
      tr_sample_last = tr_queue_last[0];
      tr_status = tr_queue_status[0] | ($urandom & ~32'h0000_0110);
    end
  end

  // READ PORTS
  typedef struct {
    int port;
    longint addr;
    int beats;
    longint due;
  } burst_t;

  burst_t bursts[2][$];
  int read_bursts;
  int split_reads;
  int dense_order_checks;

  // The dense read of sample s must wait until the tile has taken every embedding of s-3.
  function automatic void check_dense_order(longint addr);
    foreach (inter_jobs[j]) begin
      job_t job = inter_jobs[j];
      longint offset = addr - job.dense_addr;
      int s;
      if (addr < job.dense_addr || offset >= longint'(job.samples) * job.depth()) continue;
      if (offset % job.depth() != 0) return;
      s = offset / job.depth();
      if (s < 3) return;
      dense_order_checks++;
      if (!taken_count.exists(j) || taken_count[j] < s - 2) begin
        fail($sformatf(
             "job %0d: dense read of sample %0d before the embeddings of sample %0d",
             job.index,
             s,
             s - 3
             ));
      end
      return;
    end
    fail($sformatf("dense read at %h outside every job's dense vectors", addr));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      bursts[0].delete();
      bursts[1].delete();
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (rd_req_valid[port] && rd_req_ready[port]) begin
          burst_t burst;
          checks++;
          read_bursts++;
          burst.port  = port;
          burst.addr  = rd_req_addr[64*port+:64];
          burst.beats = rd_req_len[8*port+:8] + 1;
          burst.due   = cycle + $urandom_range(4, 60);
          if (bursts[port].size() != 0 && burst.due < bursts[port][$].due) begin
            burst.due = bursts[port][$].due;
          end
          if (burst.addr % 32 != 0 || burst.beats > 32) fail("read burst malformed");
          if (burst.addr / PAGE != (burst.addr + 32 * burst.beats - 1) / PAGE) begin
            fail($sformatf("read at %h of %0d beats crosses 4 KB", burst.addr, burst.beats));
          end
          if ((burst.addr + 32 * burst.beats) % PAGE == 0 && port == 0) split_reads++;
          if (port == 0) check_dense_order(burst.addr);
          bursts[port].push_back(burst);
        end
      end
    end
  end

  always @(negedge clk) begin
    rd_req_ready  = {chance(70), chance(70)};
    rd_resp_valid = 2'b00;
    rd_resp_data  = {8{$urandom}};
    rd_resp_err   = $urandom;
    rd_resp_last  = $urandom;
    if (rst_n && chance(85)) begin
      int port = $urandom_range(1);
      if (bursts[port].size() == 0 || bursts[port][0].due > cycle) port = 1 - port;
      if (bursts[port].size() != 0 && bursts[port][0].due <= cycle) begin
        rd_resp_valid[port] = 1;
        rd_resp_data = mem_beat(bursts[port][0].addr);
        rd_resp_err = read_err.exists(bursts[port][0].addr / 32);
        rd_resp_last = (bursts[port][0].beats == 1);
        bursts[port][0].addr += 32;
        bursts[port][0].beats--;
        if (bursts[port][0].beats == 0) void'(bursts[port].pop_front());
      end
    end
  end

  // WRITER MODEL
  bit [7:0] out_mem[longint];
  int out_count[longint];
  int iw_beat;
  longint iw_start;
  int iw_job;  // position in inter_jobs of the job being written
  int iw_percent;
  int iw_bursts;

  function automatic void check_output(job_t job);
    int wrong;
    int missing;
    longint base;
    bit [7:0] expected[];
    wrong   = 0;
    missing = 0;
    checks++;
    for (int s = 0; s < job.samples; s++) begin
      int values[$];
      int proj_values[$];
      int x[32][512];
      bit dense_bad = job.dense_err[s];
      bit proj_bad = job.project && job.weight_err;
      int sat = 0;
      expected = new[job.stride()];
      foreach (expected[b]) expected[b] = 0;
      for (int i = 0; i < job.rows(); i++) begin
        for (int k = 0; k < job.depth(); k++) x[i][k] = job.x_value(s, i, k);
      end
      for (int i = 0; i < job.rows(); i++) begin
        for (int j = 0; j <= i; j++) begin
          int sum = 0;
          if (j == i && !job.diag) continue;
          if (!dense_bad) for (int k = 0; k < job.depth(); k++) sum += x[i][k] * x[j][k];
          values.push_back(sum);
        end
      end
      foreach (values[t]) begin
        if (job.int32) begin
          for (int b = 0; b < 4; b++) expected[32+4*t+b] = values[t] >> (8 * b);
        end else begin
          bit saturated;
          expected[32+t] = requant(values[t], job.mult, job.shift, saturated);
          sat += saturated;
        end
      end
      if (job.project) begin
        for (int i = 0; i < job.rows(); i++) begin
          for (int p = 0; p < job.cols; p++) begin
            int sum = 0;
            int offset = 32 + job.tri_bytes() + 4 * (i * job.cols + p);
            if (!dense_bad && !proj_bad) begin
              for (int k = 0; k < job.depth(); k++) sum += x[i][k] * job.w_value(k, p);
            end
            for (int b = 0; b < 4; b++) expected[offset+b] = sum >> (8 * b);
          end
        end
      end
      expected[0] = dense_bad ? 8'h10 : 8'h00;
      expected[1] = proj_bad ? 8'h01 : 8'h00;
      expected[2] = sat[7:0];
      expected[3] = sat[15:8];
      base = job.inter_addr + longint'(s) * job.stride();
      foreach (expected[b]) begin
        if (!out_count.exists(base + b)) begin
          missing++;
        end else if (out_count[base+b] != 1 || out_mem[base+b] !== expected[b]) begin
          if (wrong < 4) begin
            $display("job %0d sample %0d byte %0d: %h written %0d times, expected %h", job.index,
                     s, b, out_mem[base+b], out_count[base+b], expected[b]);
          end
          wrong++;
        end
      end
    end
    if (job.written != job.samples * job.stride()) begin
      fail($sformatf(
           "job %0d: %0d bytes written, expected %0d",
           job.index,
           job.written,
           job.samples * job.stride()
           ));
    end
    if (wrong != 0 || missing != 0) begin
      fail($sformatf(
           "job %0d (F %0d R0 %0d P %0d int32 %0d diag %0d): %0d bytes wrong, %0d missing",
           job.index,
           job.features,
           job.r0,
           job.project ? job.cols : 0,
           job.int32,
           job.diag,
           wrong,
           missing
           ));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      iw_beat = 0;
    end else if (iw_valid && iw_ready) begin
      job_t   job;
      longint addr;
      checks++;
      if (iw_job >= inter_jobs.size()) begin
        fail("interaction beat with no job");
      end else begin
        job = inter_jobs[iw_job];
        if (iw_beat == 0) iw_start = iw_addr;
        addr = iw_start + 32 * iw_beat;
        if (iw_addr !== iw_start || iw_bank !== job.bank)
          fail("burst fields change inside a burst");
        if (iw_start % 32 != 0 || iw_beat >= 16) fail("interaction burst malformed");
        if (iw_start / PAGE != addr / PAGE) fail("interaction burst crosses 4 KB");
        if (addr < job.inter_addr || addr + 32 > job.inter_addr + job.samples * job.stride()) begin
          fail($sformatf("job %0d beat written at %h, outside its output", job.index, addr));
        end
        for (int b = 0; b < 32; b++) begin
          out_mem[addr+b]   = iw_data[8*b+:8];
          out_count[addr+b] = out_count.exists(addr + b) ? out_count[addr+b] + 1 : 1;
        end
        job.written += 32;
        iw_beat = iw_last ? 0 : iw_beat + 1;
        if (iw_last) iw_bursts++;
        if (iw_job_last && !iw_last) fail("job's last flag inside a burst");
        if (iw_job_last) begin
          check_output(job);
          job.done = 1;
          iw_job++;
        end
      end
    end
    if (rst_n && !abort && evt_sample) samples_counted++;
    if (rst_n && !abort && pe_valid) pe_seen++;
  end

  always @(negedge clk) iw_ready = rst_n && chance(iw_percent);


  // CLOCK, CYCLE COUNT, WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle++;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // SEQUENCES
  // Jobs in order on alternating banks, a bank reused once its job has written everything.
  task automatic run_jobs(int count, int size);
    $display("%0d: %0d jobs of size %0d from job %0d", cycle, count, size, jobs.size());
    for (int n = 0; n < count; n++) begin
      job_t job;
      int   job_size;
      if (size != SIZE_MIXED) job_size = size;
      else if (n % 9 == 4) job_size = 2;
      else job_size = int'($urandom_range(0, 2)) - 1;
      job = make_job(jobs.size(), job_size);
      if (jobs.size() >= 2) begin
        job_t older;
        older = jobs[jobs.size()-2];
        while (older.inter && !older.done && !older.aborted) @(negedge clk);
      end
      jobs.push_back(job);
      if (job.inter) inter_jobs.push_back(job);
      run_job(job);
    end
    foreach (jobs[j]) while (jobs[j].inter && !jobs[j].done && !jobs[j].aborted) @(negedge clk);
  endtask

  task automatic wait_idle(int limit, string label);
    int start = cycle;
    while (!idle) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("%s: not idle after %0d cycles", label, limit));
        return;
      end
    end
  endtask

  // Abort while jobs run, then check that nothing more comes out and idle follows.
  task automatic run_abort(int delay);
    fork
      begin
        fork
          run_jobs(3, 1);
        join_none
        repeat (delay) @(negedge clk);
        stop_traffic = 1;
        abort = 1;
        @(negedge clk);
        abort = 0;
        disable fork;
      end
    join
    wq_valid = 0;
    ij_valid = 0;
    foreach (jobs[j]) if (!jobs[j].done) jobs[j].aborted = 1;
    for (int n = 0; n < ABORT_BOUND; n++) begin
      if (idle) break;
      if (iw_valid || dn_valid || wt_valid || tj_valid || tr_ready || wl_ready) begin
        fail("output after the abort");
        break;
      end
      @(negedge clk);
    end
    wait_idle(ABORT_BOUND, "abort");

    // reads from before the abort still arrive and must be dropped
    while (bursts[0].size() != 0 || bursts[1].size() != 0) begin
      if (dn_valid || wt_valid) fail("read data passed on after the abort");
      @(negedge clk);
    end
    wait_idle(50, "after the late reads");
    stop_traffic = 0;

    // later jobs start from a clean queue
    inter_jobs.delete();
    iw_job = 0;
    samples_expected = samples_counted;
    pe_expected = pe_seen;
    weights_loaded.delete();
    weights_failed.delete();
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    area_next = 64'h0000_0010_0000_0000;
    rst_n = 0;
    abort = 0;
    ij_valid = 0;
    ij_bank = 0;
    ij_data = '0;
    wq_valid = 0;
    wq_data = '0;
    wq_first = 0;
    wq_last = 0;
    wq_bank = 0;
    wq_beats = 0;
    wq_job_last = 0;
    ww_ready = 1;
    tr_valid = 0;
    tr_data = '0;
    tr_count = 0;
    tr_proj = 0;
    tr_sample_last = 0;
    tr_status = 0;
    iw_job = 0;
    iw_percent = 80;
    tr_percent = 80;
    fe_percent = 90;
    stop_traffic = 0;
    samples_expected = 0;
    samples_counted = 0;
    pe_expected = 0;
    pe_seen = 0;
    tile_reset();
    repeat (4) @(negedge clk);
    rst_n = 1;

    fork
      forever begin
        @(negedge clk);
        ww_ready = chance(85);
      end
    join_none

    run_jobs(12, 0);
    run_jobs(10, 1);
    iw_percent = 30;
    tr_percent = 100;
    run_jobs(6, 1);
    iw_percent = 100;
    fe_percent = 40;
    run_jobs(4, 2);
    fe_percent = 90;
    run_jobs(12, SIZE_MIXED);
    wait_idle(2000, "end of the jobs");
    run_abort($urandom_range(50, 400));
    run_abort($urandom_range(400, 3000));
    run_jobs(6, 1);
    wait_idle(2000, "end of the test");
    repeat (20) @(negedge clk);

    checks++;
    if (samples_counted != samples_expected) begin
      fail($sformatf("%0d samples counted, expected %0d", samples_counted, samples_expected));
    end
    if (pe_seen != pe_expected)
      fail($sformatf("%0d projection errors, expected %0d", pe_seen, pe_expected));
    $display("checks %0d, jobs %0d, samples %0d, read bursts %0d, dense reads at a page end %0d",
             checks, jobs.size(), samples_counted, read_bursts, split_reads);
    $display(
        "interaction bursts %0d, projection errors %0d, dense reads checked against the tile %0d",
        iw_bursts, pe_seen, dense_order_checks);
    if (samples_counted < 40 || pe_seen == 0 || split_reads == 0 || dense_order_checks == 0)
      fail("a case was not reached");
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    $finish;
  end

endmodule
