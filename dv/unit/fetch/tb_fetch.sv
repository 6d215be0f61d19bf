// Unit testbench for the descriptor and index fetcher.
`include "vd_defines.vh"

module tb_fetch;

  localparam NUM_RD = `VD_NUM_RD_PORTS;
  localparam longint unsigned CMD_REGION = 64'h0000_7000_0000_0000;
  localparam int MAX_CYCLES_DEFAULT = 3_000_000;

  // KNOBS
  string           test_name;
  int              err_permille;
  int              latency_min;
  int              latency_jitter;
  int              ar_ready_percent;
  int              r_gap_percent;
  int              fq_ready_percent;
  int              cmd_percent;
  int              job_count;
  int              max_cycles;
  longint unsigned salt;

  // CLOCK AND RESET
  reg              clk;
  reg              rst_n;
  longint          cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle = 0;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = MAX_CYCLES_DEFAULT;
    #1;
    wait (cycle >= max_cycles);
    $fatal(1, "watchdog: test still running after %0d cycles", max_cycles);
  end

  // DUT SIGNALS
  reg                          abort;
  wire                         fetch_idle;
  wire                         mux_idle;
  reg                          job_valid;
  wire                         job_ready;
  reg                          job_bank;
  reg  [        `VD_JOB_W-1:0] job_data;
  reg                          fm_wr_valid;
  reg                          fm_wr_bank;
  reg  [       `VD_FEAT_W-1:0] fm_wr_index;
  reg  [         `VD_FM_W-1:0] fm_wr_data;
  wire [           NUM_RD-1:0] rd_req_valid;
  wire [           NUM_RD-1:0] rd_req_ready;
  wire [NUM_RD*`VD_ADDR_W-1:0] rd_req_addr;
  wire [         NUM_RD*8-1:0] rd_req_len;
  wire [           NUM_RD-1:0] rd_resp_valid;
  wire [    `VD_BUSDATA_W-1:0] rd_resp_data;
  wire                         rd_resp_err;
  wire                         rd_resp_last;
  reg                          cmd_req_valid;
  reg  [       `VD_ADDR_W-1:0] cmd_req_addr;
  reg  [                  7:0] cmd_req_len;
  wire                         fq_valid;
  reg                          fq_ready;
  wire                         fq_hdr;
  wire                         fq_bank;
  wire [        `VD_TBL_W-1:0] fq_table;
  wire [       `VD_MODE_W-1:0] fq_mode;
  wire [        `VD_FMT_W-1:0] fq_fmt;
  wire [       `VD_FRAC_W-1:0] fq_frac;
  wire [      `VD_BEATS_W-1:0] fq_beats;
  wire [      `VD_ELEMS_W-1:0] fq_elems;
  wire [      `VD_CAUSE_W-1:0] fq_cause;
  wire [        `VD_LEN_W-1:0] fq_count;
  wire [       `VD_ADDR_W-1:0] fq_emb_addr;
  wire [       `VD_ADDR_W-1:0] fq_stat_addr;
  wire                         fq_job_last;
  wire [        `VD_KEY_W-1:0] fq_key;
  wire [        `VD_WGT_W-1:0] fq_weight;
  wire                         fq_flag;
  wire [     `VD_BUS_ID_W-1:0] m_axi_arid;
  wire [       `VD_ADDR_W-1:0] m_axi_araddr;
  wire [                  7:0] m_axi_arlen;
  wire [                  2:0] m_axi_arsize;
  wire [                  1:0] m_axi_arburst;
  wire                         m_axi_arvalid;
  reg                          m_axi_arready;
  reg  [     `VD_BUS_ID_W-1:0] m_axi_rid;
  reg  [    `VD_BUSDATA_W-1:0] m_axi_rdata;
  reg  [                  1:0] m_axi_rresp;
  reg                          m_axi_rlast;
  reg                          m_axi_rvalid;
  wire                         m_axi_rready;

  assign rd_req_valid[0] = cmd_req_valid;
  assign rd_req_addr[0+:`VD_ADDR_W] = cmd_req_addr;
  assign rd_req_len[0+:8] = cmd_req_len;

  vd_fetch u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .idle         (fetch_idle),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job_bank     (job_bank),
      .job_data     (job_data),
      .fm_wr_valid  (fm_wr_valid),
      .fm_wr_bank   (fm_wr_bank),
      .fm_wr_index  (fm_wr_index),
      .fm_wr_data   (fm_wr_data),
      .rd_req_valid (rd_req_valid[3:1]),
      .rd_req_ready (rd_req_ready[3:1]),
      .rd_req_addr  (rd_req_addr[4*`VD_ADDR_W-1:1*`VD_ADDR_W]),
      .rd_req_len   (rd_req_len[4*8-1:1*8]),
      .rd_resp_valid(rd_resp_valid[3:1]),
      .rd_resp_data (rd_resp_data),
      .rd_resp_err  (rd_resp_err),
      .rd_resp_last (rd_resp_last),
      .fq_valid     (fq_valid),
      .fq_ready     (fq_ready),
      .fq_hdr       (fq_hdr),
      .fq_bank      (fq_bank),
      .fq_table     (fq_table),
      .fq_mode      (fq_mode),
      .fq_fmt       (fq_fmt),
      .fq_frac      (fq_frac),
      .fq_beats     (fq_beats),
      .fq_elems     (fq_elems),
      .fq_cause     (fq_cause),
      .fq_count     (fq_count),
      .fq_emb_addr  (fq_emb_addr),
      .fq_stat_addr (fq_stat_addr),
      .fq_job_last  (fq_job_last),
      .fq_key       (fq_key),
      .fq_weight    (fq_weight),
      .fq_flag      (fq_flag)
  );

  vd_axi_mux #(
      .NUM_PORTS(NUM_RD)
  ) u_mux (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_rst_n   (rst_n),
      .idle         (mux_idle),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req_addr  (rd_req_addr),
      .rd_req_len   (rd_req_len),
      .rd_resp_valid(rd_resp_valid),
      .rd_resp_data (rd_resp_data),
      .rd_resp_err  (rd_resp_err),
      .rd_resp_last (rd_resp_last),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // CHECK COUNTS
  int errors;
  int checks;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  // MEMORY CONTENTS
  // Unwritten beats hold a hash of their address, and the error outcome of a beat depends only
  // on its address, so every read of a beat gives the same answer.
  bit [255:0] memory[longint unsigned];
  bit poisoned[longint unsigned];

  function automatic longint unsigned mix64(longint unsigned value);
    longint unsigned z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic bit [255:0] beat_data(longint unsigned beat);
    bit [`VD_BUSDATA_W-1:0] data;
    if (memory.exists(beat)) return memory[beat];
    for (int word = 0; word < 4; word++) data[64*word+:64] = mix64(beat * 4 + word);
    return data;
  endfunction

  function automatic bit beat_err(longint unsigned beat);
    if (poisoned.exists(beat)) return 1'b1;
    if (err_permille == 0) return 1'b0;
    return (mix64(beat ^ salt) % 1000) < err_permille;
  endfunction

  function automatic void write_byte(longint unsigned addr, bit [7:0] value);
    bit [`VD_BUSDATA_W-1:0] data;
    data = beat_data(addr >> 5);
    data[8*addr[4:0]+:8] = value;
    memory[addr>>5] = data;
  endfunction

  function automatic bit [7:0] read_byte(longint unsigned addr);
    bit [`VD_BUSDATA_W-1:0] data;
    data = beat_data(addr >> 5);
    return data[8*addr[4:0]+:8];
  endfunction

  function automatic void write_word(longint unsigned addr, longint unsigned value, int bytes);
    for (int index = 0; index < bytes; index++) write_byte(addr + index, value[8*index+:8]);
  endfunction

  function automatic longint unsigned read_word(longint unsigned addr, int bytes);
    longint unsigned value;
    value = 0;
    for (int index = 0; index < bytes; index++) value[8*index+:8] = read_byte(addr + index);
    return value;
  endfunction

  // MEMORY PORT
  typedef struct {
    longint unsigned beat;
    int              left;
    longint          due;
  } burst_t;

  burst_t pending          [NUM_RD] [$];
  longint last_due         [NUM_RD];
  int     bursts_open      [NUM_RD];
  longint last_stream_beat;
  int     ar_count;
  int     r_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      for (int id = 0; id < NUM_RD; id++) begin
        pending[id].delete();
        bursts_open[id] = 0;
        last_due[id] = 0;
      end
    end else begin
      burst_t burst;
      int ready_ids[$];
      int pick;

      ready_ids.delete();

      // address channel
      if (m_axi_arvalid && m_axi_arready) begin
        ar_count++;
        if (m_axi_arsize != `VD_AXI_SIZE_32B || m_axi_arburst != `VD_AXI_BURST_INCR)
          fail($sformatf("AR size %0d burst %0d", m_axi_arsize, m_axi_arburst));
        if (m_axi_arlen > 31) fail($sformatf("AR length %0d", m_axi_arlen));
        if (m_axi_arid >= NUM_RD) fail($sformatf("AR ID %0d", m_axi_arid));
        if ((m_axi_araddr & 64'hFFF) + (m_axi_arlen + 1) * 32 > 4096)
          fail($sformatf("AR at %h length %0d crosses 4 KB", m_axi_araddr, m_axi_arlen));
        if (m_axi_arid != `VD_RID_CMD && m_axi_araddr[4:0] != 0)
          fail($sformatf("stream AR at %h not beat aligned", m_axi_araddr));
        burst.beat = m_axi_araddr >> 5;
        burst.left = m_axi_arlen + 1;
        burst.due  = cycle + latency_min + $urandom_range(latency_jitter, 0);
        if (burst.due < last_due[m_axi_arid]) burst.due = last_due[m_axi_arid];
        last_due[m_axi_arid] = burst.due;
        pending[m_axi_arid].push_back(burst);
        bursts_open[m_axi_arid]++;
      end
      m_axi_arready <= ($urandom_range(99, 0) < ar_ready_percent);

      // data channel: RREADY must stay high, beats of one ID in order
      if (m_axi_rvalid) begin
        if (m_axi_rready !== 1'b1) fail("RREADY low while RVALID");
        r_count++;
        if (m_axi_rid != `VD_RID_CMD) last_stream_beat = cycle;
        pending[m_axi_rid][0].beat++;
        pending[m_axi_rid][0].left--;
        if (pending[m_axi_rid][0].left == 0) begin
          void'(pending[m_axi_rid].pop_front());
          bursts_open[m_axi_rid]--;
        end
      end
      for (int id = 0; id < NUM_RD; id++) begin
        if (pending[id].size() != 0 && pending[id][0].due <= cycle) ready_ids.push_back(id);
      end
      if (ready_ids.size() != 0 && $urandom_range(99, 0) >= r_gap_percent) begin
        pick = ready_ids[$urandom_range(ready_ids.size()-1, 0)];
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= pick[`VD_BUS_ID_W-1:0];
        m_axi_rdata <= beat_data(pending[pick][0].beat);
        m_axi_rresp <= beat_err(
            pending[pick][0].beat
        ) ? ($urandom_range(
            1, 0
        ) ? `VD_AXI_SLVERR : `VD_AXI_DECERR) : ($urandom_range(
            3, 0
        ) == 0 ? `VD_AXI_EXOKAY : `VD_AXI_OKAY);
        m_axi_rlast <= (pending[pick][0].left == 1);
      end else begin
        m_axi_rvalid <= 1'b0;
      end
    end
  end

  function automatic int stream_bursts_open();
    return bursts_open[`VD_RID_OFFSETS] + bursts_open[`VD_RID_IDS] + bursts_open[`VD_RID_WEIGHTS];
  endfunction

  // COMMAND PORT TRAFFIC
  // Port 0 reads an unwritten region at random, to share the bus and check routing.
  typedef struct {
    bit [`VD_BUSDATA_W-1:0] data;
    bit                     err;
    bit                     last;
  } cmd_beat_t;

  cmd_beat_t cmd_expected[$];
  bit        cmd_enable;

  initial begin
    cmd_req_valid = 1'b0;
    cmd_req_addr  = '0;
    cmd_req_len   = '0;
    wait (rst_n === 1'b1);
    forever begin
      @(negedge clk);
      if (cmd_enable && $urandom_range(999, 0) < cmd_percent) begin
        longint unsigned beat;
        int length;
        beat   = (CMD_REGION >> 5) + $urandom_range(100000, 0);
        length = $urandom_range(32, 1);
        if ((beat % 128) + length > 128) length = 128 - (beat % 128);
        cmd_req_valid = 1'b1;
        cmd_req_addr  = beat << 5;
        cmd_req_len   = length - 1;
        @(posedge clk);
        while (!rd_req_ready[0]) @(posedge clk);
        for (int index = 0; index < length; index++) begin
          cmd_beat_t expected;
          expected.data = beat_data(beat + index);
          expected.err  = beat_err(beat + index);
          expected.last = (index == length - 1);
          cmd_expected.push_back(expected);
        end
        @(negedge clk);
        cmd_req_valid = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && rd_resp_valid[0]) begin
      cmd_beat_t expected;
      checks++;
      if (cmd_expected.size() == 0) begin
        fail("response on port 0 with nothing outstanding");
      end else begin
        expected = cmd_expected.pop_front();
        if (rd_resp_data !== expected.data || rd_resp_err !== expected.err ||
            rd_resp_last !== expected.last)
          fail($sformatf(
               "port 0 beat: err %b last %b, expected err %b last %b, data match %b",
               rd_resp_err,
               rd_resp_last,
               expected.err,
               expected.last,
               rd_resp_data === expected.data
               ));
      end
    end
  end

  // JOBS
  typedef struct {
    bit [5:0]             table_number;
    bit                   ok;
    bit [`VD_BEATS_W-1:0] beats;
    bit [`VD_MODE_W-1:0]  mode;
    bit [`VD_FMT_W-1:0]   fmt;
    bit [`VD_FRAC_W-1:0]  frac;
    bit [`VD_ELEMS_W-1:0] elems;
    bit [31:0]            offset;
  } feature_t;

  class fetch_job;
    rand int unsigned samples;
    rand int unsigned features;
    int unsigned      max_samples           = 6;
    int unsigned      max_features          = 8;
    int unsigned      bad_table_percent     = 10;
    int unsigned      bad_offset_percent    = 3;
    int unsigned      long_percent          = 3;
    int unsigned      min_length            = 0;
    int unsigned      max_length            = 40;
    int unsigned      poison_count          = 2;
    bit               all_weighted          = 0;
    bit               manual                = 0;

    bit               bank;
    feature_t         fm                [];
    longint unsigned  offsets_addr;
    longint unsigned  ids_addr;
    longint unsigned  weights_addr;
    longint unsigned  emb_addr;
    longint unsigned  status_addr;
    int unsigned      stride;
    int unsigned      num_ids;
    int unsigned      offsets           [];

    constraint shape_c {
      samples inside {[1 : max_samples]};
      features inside {[1 : max_features]};
    }

    function int unsigned bags();
      return samples * features;
    endfunction

    function void post_randomize();
      if (manual) return;
      make_features();
      make_offsets();
      place();
    endfunction

    function void make_features();
      fm = new[features];
      for (int f = 0; f < features; f++) begin
        fm[f].table_number = $urandom_range(63, 0);
        fm[f].ok = ($urandom_range(99, 0) >= bad_table_percent);
        fm[f].beats = $urandom_range(8, 1);
        fm[f].mode = all_weighted ? `VD_MODE_WSUM : $urandom_range(3, 0);
        fm[f].fmt = $urandom_range(3, 0);
        fm[f].frac = $urandom_range(`VD_MAX_FRAC, 0);
        fm[f].elems = $urandom_range(512, 1);
        fm[f].offset = 64 * $urandom_range(15, 0);
      end
      stride = 64 * $urandom_range(64, 16);
    endfunction

    // Lengths are mostly short, with a few long and over-long bags and some broken bounds.
    function void make_offsets();
      int unsigned cursor;
      int unsigned highest;
      bit beyond[];
      offsets = new[bags() + 1];
      beyond = new[bags() + 1];
      cursor = $urandom_range(40, 0);
      offsets[0] = cursor;
      highest = cursor;
      for (int k = 0; k < bags(); k++) begin
        int unsigned pick;
        pick = $urandom_range(99, 0);
        if (pick < bad_offset_percent) begin
          beyond[k+1] = 1'b1;
        end else if (pick < 2 * bad_offset_percent && cursor > 0) begin
          cursor = cursor - $urandom_range(cursor < 60 ? cursor : 60, 1);
          offsets[k+1] = cursor;
        end else if (pick < 2 * bad_offset_percent + long_percent) begin
          cursor = cursor + ($urandom_range(3, 0) == 0 ? 1024 : $urandom_range(1100, 300));
          offsets[k+1] = cursor;
        end else begin
          cursor = cursor + $urandom_range(max_length, min_length);
          offsets[k+1] = cursor;
        end
        if (cursor > highest) highest = cursor;
      end
      num_ids = highest + $urandom_range(8, 0);
      for (int k = 1; k <= bags(); k++) begin
        if (beyond[k]) offsets[k] = num_ids + $urandom_range(200, 1);
      end
    endfunction

    function void place();
      offsets_addr = next_region(4 * (bags() + 1)) & ~64'd3;
      ids_addr = next_region(8 * num_ids + 8) & ~64'd7;
      weights_addr = next_region(num_ids + 1);
      emb_addr = next_region(64) & ~64'd63;
      status_addr = next_region(4) & ~64'd3;
    endfunction

    function bit [`VD_JOB_W-1:0] record();
      bit [`VD_JOB_W-1:0] data;
      data[`VD_JOB_OFFSETS_ADDR] = offsets_addr;
      data[`VD_JOB_IDS_ADDR] = ids_addr;
      data[`VD_JOB_WEIGHTS_ADDR] = weights_addr;
      data[`VD_JOB_NUM_IDS] = num_ids;
      data[`VD_JOB_SAMPLES] = samples;
      data[`VD_JOB_FEATURES] = features;
      data[`VD_JOB_EMB_ADDR] = emb_addr;
      data[`VD_JOB_STRIDE] = stride;
      data[`VD_JOB_STATUS_ADDR] = status_addr;
      return data;
    endfunction
  endclass

  // Arrays are placed at rising addresses, some just below a 4 GB or 128 GB line so that the
  // address sums carry.
  longint unsigned region_cursor = 64'h0000_0010_0000_0000;

  function automatic longint unsigned next_region(longint unsigned bytes);
    longint unsigned base;
    longint unsigned line;
    if ($urandom_range(3, 0) == 0) begin
      line = ($urandom_range(3, 0) == 0) ? 37 : 32;
      base = (((region_cursor >> line) + 2) << line) - $urandom_range(4096, 1);
      if (base > region_cursor) region_cursor = base;
    end
    base = region_cursor + $urandom_range(255, 0);
    region_cursor = base + bytes + $urandom_range(8192, 64);
    return base;
  endfunction

  function automatic bit [`VD_FM_W-1:0] feature_record(feature_t feature);
    bit [`VD_FM_W-1:0] data;
    data[`VD_FM_TABLE] = feature.table_number;
    data[`VD_FM_OK] = feature.ok;
    data[`VD_FM_BEATS] = feature.beats;
    data[`VD_FM_MODE] = feature.mode;
    data[`VD_FM_FORMAT] = feature.fmt;
    data[`VD_FM_FRAC] = feature.frac;
    data[`VD_FM_ELEMS] = feature.elems;
    data[`VD_FM_OFFSET] = feature.offset;
    return data;
  endfunction

  // Stream contents go into memory, with a few beats of each array poisoned.
  function automatic void load_memory(fetch_job job);
    for (int k = 0; k <= job.bags(); k++) write_word(job.offsets_addr + 4 * k, job.offsets[k], 4);
    for (int i = 0; i < job.num_ids; i++) begin
      write_word(job.ids_addr + 8 * i, {$urandom, $urandom}, 8);
      write_byte(job.weights_addr + i, $urandom_range(255, 0));
    end
    for (int index = 0; index < job.poison_count; index++) begin
      if ($urandom_range(3, 0) == 0)
        poisoned[(job.offsets_addr+4*$urandom_range(job.bags(), 0))>>5] = 1'b1;
      if (job.num_ids != 0) begin
        poisoned[(job.ids_addr+8*$urandom_range(job.num_ids-1, 0))>>5]   = 1'b1;
        poisoned[(job.weights_addr+$urandom_range(job.num_ids-1, 0))>>5] = 1'b1;
      end
    end
  endfunction

  // REFERENCE MODEL
  typedef struct {
    bit                   hdr;
    bit                   bank;
    bit [5:0]             table_number;
    bit [`VD_MODE_W-1:0]  mode;
    bit [`VD_FMT_W-1:0]   fmt;
    bit [`VD_FRAC_W-1:0]  frac;
    bit [`VD_BEATS_W-1:0] beats;
    bit [`VD_ELEMS_W-1:0] elems;
    bit [`VD_CAUSE_W-1:0] cause;
    bit [10:0]            count;
    longint unsigned      emb_addr;
    longint unsigned      stat_addr;
    bit                   job_last;
    longint unsigned      key;
    bit [`VD_WGT_W-1:0]   weight;
    bit                   flag;
    bit                   job_first;
    bit                   job_end;
  } fq_item_t;

  fq_item_t expected[$];

  // Causes follow the validation order. BAD_TABLE is kept when an offset beat also failed,
  // since FETCH never shares a status word with bits 0 to 2.
  function automatic void model_job(fetch_job job);
    longint unsigned sample_base;
    sample_base = job.emb_addr;
    for (int k = 0; k < job.bags(); k++) begin
      int unsigned f;
      int unsigned low;
      int unsigned high;
      bit offset_err;
      bit table_bad;
      fq_item_t header;
      f = k % job.features;
      low = job.offsets[k];
      high = job.offsets[k+1];
      offset_err = beat_err((job.offsets_addr + 4 * k) >> 5) ||
          beat_err((job.offsets_addr + 4 * (k + 1)) >> 5);
      table_bad = !job.fm[f].ok;
      header = '{default: 0};
      header.hdr = 1'b1;
      header.bank = job.bank;
      header.table_number = job.fm[f].table_number;
      header.mode = job.fm[f].mode;
      header.beats = job.fm[f].beats;
      header.fmt = job.fm[f].fmt;
      header.frac = job.fm[f].frac;
      header.elems = job.fm[f].elems;
      if (table_bad) header.cause[`VD_CAUSE_BAD_TABLE] = 1'b1;
      if (offset_err) begin
        if (!table_bad) header.cause[`VD_CAUSE_FETCH] = 1'b1;
      end else if (high < low || high > job.num_ids) begin
        header.cause[`VD_CAUSE_BAD_OFFSETS] = 1'b1;
      end else if (high - low > `VD_MAX_BAG_LEN) begin
        header.cause[`VD_CAUSE_BAD_LEN] = 1'b1;
      end
      header.count = (header.cause == 0) ? high - low : 0;
      header.emb_addr = sample_base + job.fm[f].offset;
      header.stat_addr = job.status_addr + 4 * k;
      header.job_last = (k == job.bags() - 1);
      header.job_first = (k == 0);
      header.job_end = header.job_last && header.count == 0;
      expected.push_back(header);
      for (int unsigned i = low; header.count != 0 && i < high; i++) begin
        fq_item_t item;
        bit weighted;
        item = '{default: 0};
        item.fmt = job.fm[f].fmt;
        item.frac = job.fm[f].frac;
        weighted = (job.fm[f].mode == `VD_MODE_WSUM);
        item.key = read_word(job.ids_addr + 8 * i, 8);
        item.weight = weighted ? read_byte(job.weights_addr + i) : 8'd0;
        item.flag = beat_err((job.ids_addr + 8 * i) >> 5) ||
            (weighted && beat_err((job.weights_addr + i) >> 5));
        item.job_end = header.job_last && (i == high - 1);
        expected.push_back(item);
      end
      if (f == job.features - 1) sample_base = sample_base + job.stride;
    end
  endfunction

  // SCOREBOARD
  int     jobs_done;
  int     items_seen;
  int     headers_seen;
  int     flagged_seen;
  int     bad_seen;
  longint first_item_cycle;
  longint last_item_cycle;
  longint job_end_cycle;
  longint job_gap;
  bit     aborted;

  function automatic string describe(fq_item_t item);
    if (item.hdr)
      return $sformatf(
          "header bank %0d table %0d mode %0d format %0d F %0d beats %0d elements %0d cause %h count %0d emb %h stat %h last %0d",
          item.bank,
          item.table_number,
          item.mode,
          item.fmt,
          item.frac,
          item.beats,
          item.elems,
          item.cause,
          item.count,
          item.emb_addr,
          item.stat_addr,
          item.job_last
      );
    return $sformatf(
        "item key %h weight %h flag %0d format %0d F %0d",
        item.key,
        item.weight,
        item.flag,
        item.fmt,
        item.frac
    );
  endfunction

  always @(posedge clk) begin
    if (rst_n && !abort && fq_valid && fq_ready) begin
      fq_item_t seen;
      fq_item_t want;
      bit match;
      seen = '{default: 0};
      seen.hdr = fq_hdr;
      seen.bank = fq_bank;
      seen.table_number = fq_table;
      seen.mode = fq_mode;
      seen.beats = fq_beats;
      seen.fmt = fq_fmt;
      seen.frac = fq_frac;
      seen.elems = fq_elems;
      seen.cause = fq_cause;
      seen.count = fq_count;
      seen.emb_addr = fq_emb_addr;
      seen.stat_addr = fq_stat_addr;
      seen.job_last = fq_job_last;
      seen.key = fq_key;
      seen.weight = fq_weight;
      seen.flag = fq_flag;
      checks++;
      if (expected.size() == 0) begin
        fail($sformatf("unexpected %s", describe(seen)));
      end else begin
        want = expected.pop_front();
        if (want.hdr) begin
          match = seen.hdr && seen.bank == want.bank && seen.table_number == want.table_number &&
              seen.mode == want.mode && seen.beats == want.beats && seen.cause == want.cause &&
              seen.count == want.count && seen.emb_addr == want.emb_addr &&
              seen.stat_addr == want.stat_addr && seen.job_last == want.job_last &&
              seen.fmt == want.fmt && seen.frac == want.frac && seen.elems == want.elems;
          headers_seen++;
          if (want.cause != 0) bad_seen++;
        end else begin
          // The key and weight of a flagged item carry no data.
          match = !seen.hdr && seen.flag == want.flag && seen.fmt == want.fmt &&
              seen.frac == want.frac &&
              (want.flag || (seen.key == want.key && seen.weight == want.weight));
          items_seen++;
          if (want.flag) flagged_seen++;
          if (first_item_cycle < 0) first_item_cycle = cycle;
          last_item_cycle = cycle;
        end
        if ($isunknown(
                {fq_hdr, fq_cause, fq_count, fq_flag, fq_key, fq_weight, fq_emb_addr}
            ) && !want.flag)
          match = 1'b0;
        if (!match) fail($sformatf("saw %s, expected %s", describe(seen), describe(want)));
        if (want.job_first && job_end_cycle >= 0 && cycle - job_end_cycle > job_gap)
          job_gap = cycle - job_end_cycle;
        if (want.job_end) begin
          jobs_done++;
          job_end_cycle = cycle;
        end
      end
    end
  end

  // JOB DRIVER
  // Bank b of job n is written only after job n-2, the last user of that bank, has left.
  task automatic run_job(fetch_job job, int number);
    job.bank = number % 2;
    while (jobs_done < number - 1) begin
      if (aborted) return;
      @(posedge clk);
    end
    for (int f = 0; f < job.features; f++) begin
      @(negedge clk);
      if (aborted) begin
        fm_wr_valid = 1'b0;
        return;
      end
      fm_wr_valid = 1'b1;
      fm_wr_bank  = job.bank;
      fm_wr_index = f;
      fm_wr_data  = feature_record(job.fm[f]);
    end
    @(negedge clk);
    fm_wr_valid = 1'b0;
    if (aborted) return;
    model_job(job);
    job_valid = 1'b1;
    job_bank  = job.bank;
    job_data  = job.record();
    @(posedge clk);
    while (!job_ready && !aborted) @(posedge clk);
    @(negedge clk);
    job_valid = 1'b0;
    job_data  = 'x;
  endtask

  function automatic fetch_job new_job();
    fetch_job job;
    job = new();
    return job;
  endfunction

  task automatic run_jobs(int count, int max_samples, int max_features);
    for (int number = 0; number < count && !aborted; number++) begin
      fetch_job job;
      job = new_job();
      job.max_samples = max_samples;
      job.max_features = max_features;
      if (!job.randomize()) fail("job randomization failed");
      load_memory(job);
      run_job(job, number);
    end
  endtask

  task automatic wait_drained(int limit);
    int waited;
    waited = 0;
    cmd_enable = 1'b0;
    while ((expected.size() != 0 || cmd_expected.size() != 0 || !fetch_idle || !mux_idle) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit)
      fail($sformatf(
           "not drained: %0d items left, fetch idle %b, mux idle %b",
           expected.size(),
           fetch_idle,
           mux_idle
           ));
  endtask

  // READY PATTERN
  always @(negedge clk) begin
    fq_ready <= ($urandom_range(99, 0) < fq_ready_percent);
  end

  // IDLE CHECK
  // Idle must never be raised while a stream burst is still open.
  always @(posedge clk) begin
    if (rst_n && fetch_idle && stream_bursts_open() != 0)
      fail($sformatf("fetcher idle with %0d stream bursts open", stream_bursts_open()));
  end

  // DIRECTED JOBS
  function automatic fetch_job manual_job(int unsigned samples, int unsigned features,
                                          int unsigned lengths[], bit weighted);
    fetch_job job;
    int unsigned cursor;
    job = new_job();
    job.manual = 1;
    job.samples = samples;
    job.features = features;
    job.all_weighted = weighted;
    job.make_features();
    for (int f = 0; f < features; f++) job.fm[f].ok = 1'b1;
    job.offsets = new[samples * features + 1];
    cursor = $urandom_range(7, 0);
    job.offsets[0] = cursor;
    for (int k = 0; k < samples * features; k++) begin
      cursor = cursor + lengths[k%lengths.size()];
      job.offsets[k+1] = cursor;
    end
    job.num_ids = cursor;
    job.place();
    job.poison_count = 0;
    return job;
  endfunction

  task automatic directed_jobs();
    fetch_job job;
    int unsigned lengths[];
    int number;
    number = 0;

    // single IDs sharing beats, and empty bags between them
    lengths = {1, 0, 1, 1, 0, 0, 3, 1, 2, 5};
    job = manual_job(4, 5, lengths, 1'b1);
    load_memory(job);
    run_job(job, number++);

    // one bag, longest legal length, then one over
    lengths = {1024};
    job = manual_job(1, 1, lengths, 1'b1);
    load_memory(job);
    run_job(job, number++);
    lengths = {1025, 7};
    job = manual_job(1, 2, lengths, 1'b0);
    load_memory(job);
    run_job(job, number++);

    // reversed and out-of-range bounds, a bad table, an offset beat error on a bad table
    lengths = {5, 9, 2, 17};
    job = manual_job(3, 4, lengths, 1'b0);
    job.offsets[3] = job.offsets[2] - 1;
    job.offsets[6] = job.num_ids + 1;
    job.fm[1].ok = 1'b0;
    job.fm[2].mode = `VD_MODE_WSUM;
    load_memory(job);
    poisoned[(job.offsets_addr+4*9)>>5] = 1'b1;
    run_job(job, number++);

    // every row format with the extremes of F and of the element count, on good and bad
    // features alike
    lengths = {2, 1, 0, 3, 1, 4, 2, 1};
    job = manual_job(2, 8, lengths, 1'b0);
    for (int f = 0; f < 8; f++) begin
      job.fm[f].fmt   = f % 4;
      job.fm[f].frac  = (f < 4) ? 0 : `VD_MAX_FRAC;
      job.fm[f].elems = (f % 2 == 0) ? 1 : 512;
    end
    job.fm[5].ok = 1'b0;
    load_memory(job);
    run_job(job, number++);

    // sixty-four features, offsets array across a 4 KB line
    lengths = {3, 0, 8, 1};
    job = manual_job(2, 64, lengths, 1'b0);
    job.offsets_addr = ((next_region(12288) >> 12) << 12) + 8192 - 40;
    load_memory(job);
    run_job(job, number++);

    // every array across a 128 GB line and the outputs across a 4 GB line, so that each split
    // address sum carries
    lengths = {9, 30, 1, 17, 4};
    job = manual_job(3, 5, lengths, 1'b1);
    begin
      longint unsigned line;
      line = ((region_cursor >> 37) + 1) << 37;
      job.ids_addr = line - 8 * 37;
      job.offsets_addr = line + (64'd1 << 37) - 4 * 9;
      job.weights_addr = line + (64'd2 << 37) - 13;
      job.emb_addr = line + (64'd3 << 37) + (64'd1 << 32) - 64 * 3;
      job.status_addr = line + (64'd4 << 37) + (64'd1 << 32) - 4 * 5;
      region_cursor = line + (64'd5 << 37);
    end
    load_memory(job);
    run_job(job, number++);

    // weighted bags with poisoned ID and weight beats inside a long bag
    lengths = {700, 300, 24};
    job = manual_job(2, 3, lengths, 1'b1);
    load_memory(job);
    poisoned[(job.ids_addr+8*(job.offsets[0]+100))>>5] = 1'b1;
    poisoned[(job.weights_addr+job.offsets[0]+500)>>5] = 1'b1;
    run_job(job, number++);
  endtask

  // ABORT
  task automatic abort_now();
    @(negedge clk);
    abort   = 1'b1;
    aborted = 1'b1;
    expected.delete();
    @(negedge clk);
    abort = 1'b0;
  endtask

  // Idle must follow the last stream beat closely, and nothing may leave the fetcher meanwhile.
  task automatic check_abort_drain();
    longint start;
    start = cycle;
    while (!fetch_idle) begin
      @(posedge clk);
      checks++;
      if (fq_valid) fail("bag stream active after abort");
      if (cycle - start > 200000) begin
        fail("no idle after abort");
        return;
      end
    end
    if (stream_bursts_open() != 0) fail("idle while bursts are open");
    if (cycle - last_stream_beat > 2000 && last_stream_beat > start)
      fail($sformatf("idle %0d cycles after the last stream beat", cycle - last_stream_beat));
    $display("abort drained in %0d cycles, %0d after the last stream beat", cycle - start,
             last_stream_beat > start ? cycle - last_stream_beat : 0);
  endtask

  task automatic abort_rounds(int rounds);
    for (int round = 0; round < rounds; round++) begin
      int delay;
      delay = $urandom_range(2500, 20);
      fork
        begin
          run_jobs(3, 6, 8);
        end
        begin
          repeat (delay) @(posedge clk);
          if (!aborted) abort_now();
        end
      join
      if (!aborted) abort_now();
      check_abort_drain();
      repeat ($urandom_range(20, 0)) @(posedge clk);
      aborted   = 1'b0;
      jobs_done = 0;
    end
  endtask

  // PERFORMANCE
  // Items per cycle from the first to the last item of one long job with fq_ready high.
  task automatic measure(string name, int unsigned min_length, int unsigned max_length, real goal);
    fetch_job job;
    real rate;
    real bound;
    job = new_job();
    job.max_samples = 16;
    job.max_features = 8;
    job.bad_table_percent = 0;
    job.bad_offset_percent = 0;
    job.long_percent = 0;
    job.min_length = min_length;
    job.max_length = max_length;
    job.poison_count = 0;
    if (!job.randomize() with {
          samples == 16;
          features == 8;
        })
      fail("job randomization failed");
    for (int f = 0; f < job.features; f++) job.fm[f].ok = 1'b1;
    load_memory(job);
    first_item_cycle = -1;
    items_seen = 0;
    headers_seen = 0;
    jobs_done = 0;
    run_job(job, 0);
    wait_drained(2_000_000);
    rate  = real'(items_seen) / real'(last_item_cycle - first_item_cycle + 1);
    bound = real'(items_seen) / real'(items_seen + headers_seen);
    $display("MEASURE %s %0.4f", name, rate);
    $display("%s: %0d items in %0d bags, header bound %0.4f", name, items_seen, headers_seen,
             bound);
    checks++;
    if (rate < goal) fail($sformatf("%s: %0.4f items per cycle, goal %0.4f", name, rate, goal));
  endtask

  // Cycles from one job's last transfer to the next job's header, jobs back to back.
  task automatic measure_job_gap(int count, int goal);
    job_end_cycle = -1;
    job_gap = 0;
    jobs_done = 0;
    for (int number = 0; number < count; number++) begin
      fetch_job job;
      job = new_job();
      job.bad_table_percent = 0;
      job.bad_offset_percent = 0;
      job.long_percent = 0;
      job.min_length = 20;
      job.max_length = 20;
      job.poison_count = 0;
      if (!job.randomize() with {
            samples == 4;
            features == 8;
          })
        fail("job randomization failed");
      load_memory(job);
      run_job(job, number);
    end
    wait_drained(2_000_000);
    $display("MEASURE fetch_job_gap_cycles %0d", job_gap);
    checks++;
    if (jobs_done != count) fail($sformatf("%0d of %0d jobs seen", jobs_done, count));
    if (job_gap > goal) fail($sformatf("gap of %0d cycles between jobs, goal %0d", job_gap, goal));
  endtask

  // MAIN
  initial begin
    string dump_file;
    if ($value$plusargs("DUMP=%s", dump_file)) begin
      $dumpfile(dump_file);
      $dumpvars(0, tb_fetch);
    end
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("ERR_PERMILLE=%d", err_permille)) err_permille = 5;
    if (!$value$plusargs("LATENCY=%d", latency_min)) latency_min = 40;
    if (!$value$plusargs("JITTER=%d", latency_jitter)) latency_jitter = 60;
    if (!$value$plusargs("AR_READY=%d", ar_ready_percent)) ar_ready_percent = 70;
    if (!$value$plusargs("R_GAP=%d", r_gap_percent)) r_gap_percent = 10;
    if (!$value$plusargs("FQ_READY=%d", fq_ready_percent)) fq_ready_percent = 70;
    if (!$value$plusargs("CMD=%d", cmd_percent)) cmd_percent = 20;
    if (!$value$plusargs("JOBS=%d", job_count)) job_count = 10;
    salt = {$urandom, $urandom};
    first_item_cycle = -1;
    cmd_enable = 1'b1;

    rst_n = 1'b0;
    abort = 1'b0;
    job_valid = 1'b0;
    job_bank = 1'b0;
    job_data = '0;
    fm_wr_valid = 1'b0;
    fm_wr_bank = 1'b0;
    fm_wr_index = '0;
    fm_wr_data = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "random": begin
        run_jobs(job_count, 6, 8);
        wait_drained(500_000);
      end
      "directed": begin
        directed_jobs();
        wait_drained(500_000);
      end
      "abort": begin
        abort_rounds(job_count);
        run_jobs(3, 4, 8);
        wait_drained(500_000);
      end
      "perf": begin
        cmd_enable = 1'b0;
        measure("fetch_items_per_cycle_long_bags", 200, 1024, 0.95);
        measure("fetch_items_per_cycle_pooling_20", 20, 20, 0.90);
        measure_job_gap(4, 16);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("checks %0d, jobs %0d, headers %0d (%0d bad), items %0d (%0d flagged), AR %0d, R %0d",
             checks, jobs_done, headers_seen, bad_seen, items_seen, flagged_seen, ar_count,
             r_count);
    if (checks == 0) fail("no checks ran");
    if (items_seen == 0) fail("no items seen");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
