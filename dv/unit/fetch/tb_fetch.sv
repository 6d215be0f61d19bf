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
  int              packed_percent;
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
  wire [      `VD_IFLAG_W-1:0] fq_flag;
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

  // A broken fetcher can fail every cycle until the watchdog, so the run stops at a hundred.
  task automatic fail(string message);
    errors++;
    $error("%s", message);
    if (errors >= 100) $fatal(1, "stopped after %0d failures", errors);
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

  // ID STREAM READS OF PACKED JOBS
  // A packed stream's beat may be read more than once, and read_poison fails one read of it
  // alone (beat * 16 + read number), so each bag must see the answer of its own read.
  int id_reads_seen [longint unsigned];
  int id_reads_model[longint unsigned];
  int id_reads_other[longint unsigned];  // the same if an empty good bag ended the shared beat
  bit packed_beat   [longint unsigned];
  bit read_poison   [longint unsigned];

  function automatic bit id_read_err(longint unsigned beat, int number);
    return beat_err(beat) || read_poison.exists(beat * 16 + number);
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
        if (m_axi_rid == `VD_RID_IDS) begin
          longint unsigned beat;
          beat = pending[m_axi_rid][0].beat;
          id_reads_seen[beat] = id_reads_seen.exists(beat) ? id_reads_seen[beat] + 1 : 1;
        end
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
        m_axi_rresp <= stream_err(
            pick, pending[pick][0].beat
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

  function automatic bit stream_err(int id, longint unsigned beat);
    if (id != `VD_RID_IDS) return beat_err(beat);
    return id_read_err(beat, id_reads_seen.exists(beat) ? id_reads_seen[beat] : 0);
  endfunction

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
    int unsigned      max_samples             = 6;
    int unsigned      max_features            = 8;
    int unsigned      bad_table_percent       = 10;
    int unsigned      bad_offset_percent      = 3;
    int unsigned      long_percent            = 3;
    int unsigned      min_length              = 0;
    int unsigned      max_length              = 40;
    int unsigned      poison_count            = 2;
    bit               all_weighted            = 0;
    bit               manual                  = 0;
    bit               packed_ids              = 0;
    int unsigned      varint_length           = 0;  // 0 draws a length for each varint
    int unsigned      malformed_percent       = 8;
    int unsigned      gap_percent             = 3;
    int unsigned      step_back_percent       = 4;
    int unsigned      beyond_percent          = 3;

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
    int unsigned      byte_offsets      [];
    byte unsigned     stream            [$ ];
    int unsigned      id_bytes;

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
      if (packed_ids) make_stream();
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

    // PACKED STREAM
    // Bags with good bounds take their n varints where the last bag ended. A few ranges are
    // malformed, padded past 10n so that the next bag starts after a gap, or end before they
    // start so that the next bag steps back to an earlier varint. The decoder of the model,
    // not this generator, gives every outcome.
    int unsigned starts[$];  // varint boundaries of the unbroken run that ends the stream

    function int unsigned varint_size();
      if (varint_length != 0) return varint_length;
      case ($urandom_range(
          9, 0
      ))
        0, 1, 2, 3: return 1;
        4, 5: return 2;
        6: return 3;
        7: return $urandom_range(9, 4);
        default: return 10;
      endcase
    endfunction

    function void push_varint(int unsigned size);
      longint unsigned value;
      value = {$urandom, $urandom};
      if (size < 10) value = value & ((64'd1 << (7 * size)) - 1);
      starts.push_back(stream.size());
      for (int i = 0; i < size; i++)
      stream.push_back(8'(value >> (7 * i)) & 8'h7F | (i < size - 1 ? 8'h80 : 8'h00));
    endfunction

    function void push_junk(int unsigned count);
      repeat (count) stream.push_back($urandom_range(255, 0));
      starts.delete();
    endfunction

    function void make_stream();
      int unsigned position;
      int unsigned at;
      bit beyond[];
      stream.delete();
      starts.delete();
      byte_offsets = new[bags() + 1];
      beyond = new[bags() + 1];
      push_junk($urandom_range(3, 0));
      byte_offsets[0] = stream.size();
      position = stream.size();
      at = 0;
      for (int k = 0; k < bags(); k++) begin
        int unsigned n;
        int unsigned pick;
        bit bounded;
        bounded = offsets[k+1] >= offsets[k] && offsets[k+1] <= num_ids &&
            offsets[k+1] - offsets[k] <= `VD_MAX_BAG_LEN;
        n = bounded ? offsets[k+1] - offsets[k] : 0;
        pick = $urandom_range(99, 0);

        // step back to an earlier varint, which makes this bag BAD_OFFSETS
        if (pick < step_back_percent && starts.size() != 0 && starts[0] < position) begin
          int unsigned index;
          index = $urandom_range(starts.size() - 1, 0);
          while (starts[index] >= position) index--;
          byte_offsets[k+1] = starts[index];
          position = starts[index];
          at = index;
          continue;
        end
        if (pick < step_back_percent + beyond_percent && k + 1 < bags()) begin
          beyond[k+1] = 1'b1;
          byte_offsets[k+1] = position;
          continue;
        end

        // inside the stream, behind a step back, bags walk the varints that are there
        if (position < stream.size()) begin
          at = at + (bounded ? n : 0);
          while (at > starts.size()) push_varint(varint_size());
          position = (at < starts.size()) ? starts[at] : stream.size();
          byte_offsets[k+1] = position;
          continue;
        end

        if (!bounded) begin
          repeat ($urandom_range(4, 0)) push_varint(varint_size());
        end else if (pick >= 100 - malformed_percent) begin
          case ($urandom_range(
              6, 0
          ))
            0: begin
              // short of n bytes
              if (n != 0) repeat ($urandom_range(n - 1, 0)) push_varint(1);
            end
            1: push_junk(10 * n + $urandom_range(20, 1));
            2: begin
              // a tenth byte above 0x01, sometimes with bit 7 and an eleventh byte
              int unsigned bad;
              bad = $urandom_range(n == 0 ? 0 : n - 1, 0);
              for (int j = 0; j < bad; j++) push_varint($urandom_range(3, 1));
              repeat (9) stream.push_back(8'h80 | $urandom_range(127, 0));
              case ($urandom_range(
                  3, 0
              ))
                0: stream.push_back(8'h02);
                1: stream.push_back(8'h80);
                2: stream.push_back(8'hFF);
                default: stream.push_back($urandom_range(255, 2));
              endcase
              if (stream[stream.size()-1][7]) stream.push_back($urandom_range(127, 0));
              starts.delete();
              for (int j = bad + 1; j < n; j++) push_varint(1);
            end
            3: begin
              // the range ends inside its last varint, whose tail starts the next range
              if (n != 0) begin
                int unsigned size;
                for (int j = 0; j + 1 < n; j++) push_varint(varint_size());
                size = $urandom_range(10, 2);
                push_varint(size);
                position = stream.size() - $urandom_range(size - 1, 1);
                starts.delete();
                starts.push_back(position);
                at = 0;
                byte_offsets[k+1] = position;
                continue;
              end
            end
            4: begin
              // one varint fewer than n, the first two bytes long
              for (int j = 0; j + 1 < n; j++) push_varint(j == 0 ? 2 : varint_size());
            end
            5: begin
              // one varint more than n
              for (int j = 0; j <= n; j++) push_varint($urandom_range(3, 1));
            end
            default: begin
              // n varints and a stray byte or two
              for (int j = 0; j < n; j++) push_varint(varint_size());
              push_junk($urandom_range(2, 1));
            end
          endcase
        end else if (pick >= 100 - malformed_percent - gap_percent) begin
          // padded past 10n, so the next good bag starts after a gap
          for (int j = 0; j < n; j++) push_varint(varint_size());
          push_junk(9 * n + $urandom_range(40, 1));
        end else begin
          for (int j = 0; j < n; j++) push_varint(varint_size());
        end
        position = stream.size();
        at = starts.size();
        byte_offsets[k+1] = position;
      end
      id_bytes = stream.size() + $urandom_range(3, 0);
      push_junk(id_bytes - stream.size());
      for (int k = 1; k <= bags(); k++) begin
        if (beyond[k]) byte_offsets[k] = id_bytes + $urandom_range(20, 1);
      end
    endfunction

    function void place();
      offsets_addr = next_region((packed_ids ? 8 : 4) * (bags() + 1)) &
          (packed_ids ? ~64'd7 : ~64'd3);
      ids_addr = packed_ids ? next_region(id_bytes + 1) : next_region(8 * num_ids + 8) & ~64'd7;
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
      data[`VD_JOB_PACKED] = packed_ids;
      data[`VD_JOB_ID_BYTES] = packed_ids ? id_bytes : $urandom;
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
    if (job.packed_ids) begin
      load_packed(job);
      return;
    end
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

  function automatic void load_packed(fetch_job job);
    for (int k = 0; k <= job.bags(); k++) begin
      write_word(job.offsets_addr + 8 * k, job.offsets[k], 4);
      write_word(job.offsets_addr + 8 * k + 4, job.byte_offsets[k], 4);
    end
    foreach (job.stream[i]) write_byte(job.ids_addr + i, job.stream[i]);
    for (int i = 0; i < job.num_ids; i++) write_byte(job.weights_addr + i, $urandom_range(255, 0));

    // Beats a little past the stream are watched too, for reads outside it.
    for (
        longint unsigned beat = job.ids_addr >> 5;
        beat <= (job.ids_addr + job.id_bytes + 32) >> 5;
        beat++
    )
    packed_beat[beat] = 1'b1;
    for (int index = 0; index < job.poison_count; index++) begin
      if ($urandom_range(3, 0) == 0)
        poisoned[(job.offsets_addr+8*$urandom_range(job.bags(), 0))>>5] = 1'b1;
      if (job.id_bytes != 0 && $urandom_range(1, 0) == 0)
        poisoned[(job.ids_addr+$urandom_range(job.id_bytes-1, 0))>>5] = 1'b1;
      if (job.num_ids != 0) poisoned[(job.weights_addr+$urandom_range(job.num_ids-1, 0))>>5] = 1'b1;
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
    bit [`VD_IFLAG_W-1:0] flag;
    bit                   job_first;
    bit                   job_end;
  } fq_item_t;

  fq_item_t expected[$];

  // Causes follow the validation order. BAD_TABLE is kept when an offset beat also failed,
  // since FETCH never shares a status word with bits 0 to 2.
  function automatic void model_job(fetch_job job);
    longint unsigned sample_base;
    if (job.packed_ids) begin
      model_packed_job(job);
      return;
    end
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
        item.flag[`VD_IFLAG_FETCH] = beat_err((job.ids_addr + 8 * i) >> 5) ||
            (weighted && beat_err((job.weights_addr + i) >> 5));
        item.job_end = header.job_last && (i == high - 1);
        expected.push_back(item);
      end
      if (f == job.features - 1) sample_base = sample_base + job.stride;
    end
  endfunction

  // PACKED JOBS
  // Validation adds BAD_IDS on the byte length. The range of a good bag is then decoded in byte
  // order, each byte with the answer of the read that served it: a bag whose range starts in
  // the last beat read for the previous good bag of the job shares that read, and every other
  // beat is a new read. The specification leaves open whether an empty good bag ends the
  // sharing. Errors follow the reading in which it does not, and the read counts may follow
  // either, so no directed case puts an empty good bag before a shared beat.
  localparam bit [`VD_IFLAG_W-1:0] FLAG_FETCH = 1 << `VD_IFLAG_FETCH;
  localparam bit [`VD_IFLAG_W-1:0] FLAG_BAD_IDS = 1 << `VD_IFLAG_BAD_IDS;

  longint                   packed_last_beat;
  int                       packed_last_read;
  longint                   other_last_beat;
  int                       packed_items;
  int                       packed_bad_ids_items;
  int                       packed_fetch_items;
  int                       packed_bad_ids_bags;

  // outcome of each bag of the last packed job modelled: cause, first flagged item, its flag
  bit     [`VD_CAUSE_W-1:0] outcome_cause        [$];
  int                       outcome_item         [$];
  bit     [`VD_IFLAG_W-1:0] outcome_flag         [$];

  function automatic longint unsigned unzigzag(longint unsigned value);
    return (value >> 1) ^ (-(value & 64'd1));
  endfunction

  // Items of a good bag: keys, and the flags from the first event in byte order
  function automatic void decode_bag(fetch_job job, int unsigned low, int unsigned high,
                                     int unsigned count, ref longint unsigned keys[],
                                     ref bit [`VD_IFLAG_W-1:0] flags[]);
    int read_of[longint unsigned];
    longint unsigned first;
    longint unsigned last;
    longint unsigned id;
    int unsigned position;
    int event_item;
    bit [`VD_IFLAG_W-1:0] event_flag;
    bit leftover;
    keys  = new[count];
    flags = new[count];
    foreach (flags[j]) flags[j] = '0;
    if (count == 0) begin
      other_last_beat = -1;
      return;
    end

    first = (job.ids_addr + low) >> 5;
    last  = (job.ids_addr + high - 1) >> 5;
    for (longint unsigned beat = first; beat <= last; beat++) begin
      if (beat != first || longint'(beat) != other_last_beat)
        id_reads_other[beat] = id_reads_other.exists(beat) ? id_reads_other[beat] + 1 : 1;
      if (beat == first && longint'(beat) == packed_last_beat) begin
        read_of[beat] = packed_last_read;
      end else begin
        read_of[beat] = id_reads_model.exists(beat) ? id_reads_model[beat] : 0;
        id_reads_model[beat] = read_of[beat] + 1;
      end
    end
    packed_last_beat = last;
    packed_last_read = read_of[last];
    other_last_beat = last;

    position = low;
    id = 0;
    event_item = count;
    leftover = 1'b0;
    for (int j = 0; j < count && event_item == count; j++) begin
      longint unsigned value;
      int size;
      bit more;
      value = 0;
      size  = 0;
      more  = 1'b1;
      while (more) begin
        longint unsigned beat;
        bit [7:0] data;
        if (position >= high) begin
          event_item = j;
          event_flag = FLAG_BAD_IDS;
          break;
        end
        beat = (job.ids_addr + position) >> 5;
        if (id_read_err(beat, read_of[beat])) begin
          event_item = j;
          event_flag = FLAG_FETCH;
          break;
        end
        data = read_byte(job.ids_addr + position);
        position++;
        size++;
        if (size == `VD_MAX_VARINT && data > 8'h01) begin
          event_item = j;
          event_flag = FLAG_BAD_IDS;
          break;
        end
        value = value | (longint'(data[6:0]) << (7 * (size - 1)));
        more  = data[7];
      end
      if (event_item == count) begin
        id = id + unzigzag(value);
        keys[j] = id;
      end
    end
    if (event_item == count && position < high) begin
      event_item = count - 1;
      leftover = 1'b1;
      event_flag = id_read_err((job.ids_addr + position) >> 5,
                               read_of[(job.ids_addr+position)>>5]) ? FLAG_FETCH : FLAG_BAD_IDS;
    end
    for (int j = event_item; j < count; j++) begin
      if (!leftover || j == count - 1) flags[j] = event_flag;
    end
    if (event_item < count) begin
      outcome_item[$] = event_item;
      outcome_flag[$] = event_flag;
    end
  endfunction

  function automatic void model_packed_job(fetch_job job);
    longint unsigned sample_base;
    sample_base = job.emb_addr;
    packed_last_beat = -1;
    other_last_beat = -1;
    outcome_cause.delete();
    outcome_item.delete();
    outcome_flag.delete();
    for (int k = 0; k < job.bags(); k++) begin
      int unsigned f;
      int unsigned low;
      int unsigned high;
      int unsigned first_byte;
      int unsigned end_byte;
      int unsigned count;
      bit offset_err;
      bit table_bad;
      fq_item_t header;
      longint unsigned keys[];
      bit [`VD_IFLAG_W-1:0] flags[];
      f = k % job.features;
      low = job.offsets[k];
      high = job.offsets[k+1];
      first_byte = job.byte_offsets[k];
      end_byte = job.byte_offsets[k+1];
      offset_err = beat_err((job.offsets_addr + 8 * k) >> 5) ||
          beat_err((job.offsets_addr + 8 * (k + 1)) >> 5);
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
      end else if (high < low || end_byte < first_byte || high > job.num_ids ||
                   end_byte > job.id_bytes) begin
        header.cause[`VD_CAUSE_BAD_OFFSETS] = 1'b1;
      end else if (high - low > `VD_MAX_BAG_LEN) begin
        header.cause[`VD_CAUSE_BAD_LEN] = 1'b1;
      end else if (end_byte - first_byte < high - low ||
                   end_byte - first_byte > `VD_MAX_VARINT * (high - low)) begin
        header.cause[`VD_CAUSE_BAD_IDS] = 1'b1;
      end
      count = (header.cause == 0) ? high - low : 0;
      header.count = count;
      header.emb_addr = sample_base + job.fm[f].offset;
      header.stat_addr = job.status_addr + 4 * k;
      header.job_last = (k == job.bags() - 1);
      header.job_first = (k == 0);
      header.job_end = header.job_last && count == 0;
      expected.push_back(header);
      outcome_cause.push_back(header.cause);
      outcome_item.push_back(-1);
      outcome_flag.push_back('0);
      decode_bag(job, first_byte, end_byte, count, keys, flags);
      for (int j = 0; j < count; j++) begin
        fq_item_t item;
        bit weighted;
        item = '{default: 0};
        item.fmt = job.fm[f].fmt;
        item.frac = job.fm[f].frac;
        weighted = (job.fm[f].mode == `VD_MODE_WSUM);
        item.key = keys[j];
        item.weight = weighted ? read_byte(job.weights_addr + low + j) : 8'd0;
        item.flag = flags[j];
        if (weighted && beat_err((job.weights_addr + low + j) >> 5))
          item.flag[`VD_IFLAG_FETCH] = 1'b1;
        item.job_end = header.job_last && (j == count - 1);
        expected.push_back(item);
        packed_items++;
        if (flags[j][`VD_IFLAG_BAD_IDS]) packed_bad_ids_items++;
        if (flags[j][`VD_IFLAG_FETCH]) packed_fetch_items++;
      end
      if (header.cause[`VD_CAUSE_BAD_IDS]) packed_bad_ids_bags++;
      if (f == job.features - 1) sample_base = sample_base + job.stride;
    end
  endfunction

  // Every watched beat of the packed streams read as often as the sharing rule says, under
  // either reading of an empty good bag
  task automatic check_id_reads();
    int reported;
    int differ;
    reported = 0;
    differ   = 0;
    foreach (packed_beat[beat]) begin
      int seen;
      int want;
      int other;
      seen  = id_reads_seen.exists(beat) ? id_reads_seen[beat] : 0;
      want  = id_reads_model.exists(beat) ? id_reads_model[beat] : 0;
      other = id_reads_other.exists(beat) ? id_reads_other[beat] : 0;
      checks++;
      if (want != other) differ++;
      if (seen != want && seen != other && reported < 8) begin
        reported++;
        fail($sformatf(
             "packed stream beat at %h read %0d times, expected %0d%s",
             beat << 5,
             seen,
             want,
             want == other ? "" : $sformatf(
                 " or %0d", other
             )
             ));
      end
    end
    $display("packed stream beats checked %0d, %0d of them read differently by the two readings",
             packed_beat.size(), differ);
  endtask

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
              (want.flag != 0 || (seen.key == want.key && seen.weight == want.weight));
          items_seen++;
          if (want.flag != 0) flagged_seen++;
          if (first_item_cycle < 0) first_item_cycle = cycle;
          last_item_cycle = cycle;
        end
        if ($isunknown(
                {fq_hdr, fq_cause, fq_count, fq_flag, fq_key, fq_weight, fq_emb_addr}
            ) && want.flag == 0)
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
      job.packed_ids = ($urandom_range(99, 0) < packed_percent);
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

  // DIRECTED PACKED JOBS
  // A job is built bag by bag: bag k takes n IDs and its bytes go at the end of the stream,
  // where its range ends. It starts where bag k-1 ended, unless a case sets the bounds by hand.
  function automatic fetch_job packed_manual(int unsigned samples, int unsigned features,
                                             bit weighted);
    fetch_job job;
    job = new_job();
    job.manual = 1;
    job.packed_ids = 1;
    job.samples = samples;
    job.features = features;
    job.all_weighted = weighted;
    job.make_features();
    for (int f = 0; f < features; f++) job.fm[f].ok = 1'b1;
    job.offsets = new[samples * features + 1];
    job.byte_offsets = new[samples * features + 1];
    job.offsets[0] = $urandom_range(7, 0);
    job.byte_offsets[0] = 0;
    job.num_ids = job.offsets[0];
    job.stream.delete();
    job.poison_count = 0;
    return job;
  endfunction

  function automatic void packed_bag(fetch_job job, int k, int unsigned count,
                                     ref byte unsigned bytes[$]);
    job.offsets[k+1] = job.offsets[k] + count;
    if (job.offsets[k+1] > job.num_ids) job.num_ids = job.offsets[k+1];
    foreach (bytes[i]) job.stream.push_back(bytes[i]);
    job.byte_offsets[k+1] = job.stream.size();
    bytes.delete();
  endfunction

  // L is the stream's length plus extra, and stream byte `index` lands at byte `lane` of a
  // beat, or just before a 4 KB boundary when lane is 32.
  function automatic void packed_place(fetch_job job, int unsigned extra, int unsigned index,
                                       int unsigned lane);
    longint unsigned base;
    job.id_bytes = job.stream.size() + extra;
    while (job.stream.size() < job.id_bytes) job.stream.push_back($urandom_range(255, 0));
    job.place();
    base = next_region(job.id_bytes + 8192);
    if (lane >= 32) job.ids_addr = ((base + index + 4096) & ~64'hFFF) - index - 1;
    else job.ids_addr = ((base + 64) & ~64'h1F) + lane - index % 32;
  endfunction

  // Beat of stream byte `index`, once placed
  function automatic longint unsigned beat_of(fetch_job job, int unsigned index);
    return (job.ids_addr + index) >> 5;
  endfunction

  // Varints of random values, each exactly `size` bytes long
  function automatic void varints(ref byte unsigned bytes[$], input int count, input int size);
    for (int j = 0; j < count; j++) begin
      longint unsigned value;
      value = {$urandom, $urandom};
      if (size < 10) value = value & ((64'd1 << (7 * size)) - 1);
      for (int i = 0; i < size; i++)
      bytes.push_back(8'(value >> (7 * i)) & 8'h7F | (i < size - 1 ? 8'h80 : 8'h00));
    end
  endfunction

  // A varint whose tenth byte is `tenth`, followed by `more` when that has bit 7 set
  function automatic void bad_varint(ref byte unsigned bytes[$], input bit [7:0] tenth,
                                     input bit [7:0] more = 8'h00);
    repeat (9) bytes.push_back(8'h80 | $urandom_range(127, 0));
    bytes.push_back(tenth);
    if (tenth[7]) bytes.push_back(more);
  endfunction

  // The model's outcome of a bag against the case's intent
  task automatic intend(string name, int k, int cause, int item, int flag = 0);
    checks++;
    if (k >= outcome_cause.size()) begin
      fail($sformatf("%s: no bag %0d in the model", name, k));
      return;
    end
    if (outcome_cause[k] != cause || outcome_item[k] != item ||
        (item >= 0 && outcome_flag[k] != flag))
      fail($sformatf(
           "%s: bag %0d modelled with cause %h, flag %0d from item %0d; the case means cause %h, flag %0d from item %0d",
           name,
           k,
           outcome_cause[k],
           outcome_flag[k],
           outcome_item[k],
           cause,
           flag,
           item
           ));
  endtask

  localparam int CAUSE_OFFSETS = 1 << `VD_CAUSE_BAD_OFFSETS;
  localparam int CAUSE_IDS = 1 << `VD_CAUSE_BAD_IDS;
  localparam int CAUSE_LEN = 1 << `VD_CAUSE_BAD_LEN;

  // LIMITS
  // Bags of 0, 1 and 1,024 IDs, 1,024 ten-byte varints across 1 KB bursts and 4 KB lines,
  // byte lengths of n - 1, n, 10n and 10n + 1, n of 1,025, and a last range ending at L
  task automatic packed_limits(inout int number);
    fetch_job job;
    byte unsigned bytes[$];
    job = packed_manual(1, 10, 1'b1);
    packed_bag(job, 0, 0, bytes);
    varints(bytes, 1, 1);
    packed_bag(job, 1, 1, bytes);
    varints(bytes, 1024, 1);
    packed_bag(job, 2, 1024, bytes);
    varints(bytes, 1024, 10);
    packed_bag(job, 3, 1024, bytes);
    varints(bytes, 2, 1);
    packed_bag(job, 4, 3, bytes);
    varints(bytes, 3, 1);
    packed_bag(job, 5, 3, bytes);
    varints(bytes, 3, 10);
    packed_bag(job, 6, 3, bytes);
    varints(bytes, 3, 10);
    bytes.push_back(8'h00);
    packed_bag(job, 7, 3, bytes);
    varints(bytes, 1025, 1);
    packed_bag(job, 8, 1025, bytes);
    varints(bytes, 2, 3);
    packed_bag(job, 9, 2, bytes);
    packed_place(job, 0, job.byte_offsets[3] + 100, 32);
    load_memory(job);
    run_job(job, number++);
    intend("limits, empty bag", 0, 0, -1);
    intend("limits, 1,024 one-byte varints", 2, 0, -1);
    intend("limits, 1,024 ten-byte varints", 3, 0, -1);
    intend("limits, n - 1 bytes", 4, CAUSE_IDS, -1);
    intend("limits, n bytes", 5, 0, -1);
    intend("limits, 10n bytes", 6, 0, -1);
    intend("limits, 10n + 1 bytes", 7, CAUSE_IDS, -1);
    intend("limits, 1,025 IDs", 8, CAUSE_LEN, -1);
    intend("limits, range ending at L", 9, 0, -1);
  endtask

  // One half of the pair monotone and the other not, both ways, a step back to an earlier
  // range, and b one above L
  task automatic packed_bounds(inout int number);
    fetch_job job;
    byte unsigned bytes[$];
    job = packed_manual(1, 8, 1'b0);
    for (int k = 0; k < 3; k++) begin
      varints(bytes, 2, 2);
      packed_bag(job, k, 2, bytes);
    end
    job.offsets[2] = job.offsets[1] - 1;
    job.offsets[3] = job.offsets[2] + 2;
    job.offsets[4] = job.offsets[3] + 2;
    job.byte_offsets[4] = job.byte_offsets[2];
    job.offsets[5] = job.offsets[4] + 2;
    job.byte_offsets[5] = job.byte_offsets[3];
    varints(bytes, 2, 2);
    job.offsets[6] = job.offsets[5] + 2;
    foreach (bytes[i]) job.stream.push_back(bytes[i]);
    bytes.delete();
    job.byte_offsets[6] = job.stream.size();
    job.offsets[7] = job.offsets[6] + 1;
    job.offsets[8] = job.offsets[7] + 1;
    job.num_ids = job.offsets[8];
    packed_place(job, 2, 0, 7);
    job.byte_offsets[7] = job.id_bytes + 1;
    job.byte_offsets[8] = job.id_bytes;
    load_memory(job);
    run_job(job, number++);
    intend("bounds, o falls and b rises", 1, CAUSE_OFFSETS, -1);
    intend("bounds, after o fell", 2, 0, -1);
    intend("bounds, b falls and o rises", 3, CAUSE_OFFSETS, -1);
    intend("bounds, stepped back", 4, 0, -1);
    intend("bounds, b[k+1] one above L", 6, CAUSE_OFFSETS, -1);
    intend("bounds, b[k] one above L", 7, CAUSE_OFFSETS, -1);
  endtask

  // V1: a bag of two IDs whose range is 0x80 0x80, ending in the last byte of the last beat any
  // range needs, at the end of the stream
  task automatic packed_end_of_stream(inout int number);
    fetch_job job;
    byte unsigned bytes[$];
    job = packed_manual(1, 2, 1'b0);
    varints(bytes, 5, 2);
    packed_bag(job, 0, 5, bytes);
    bytes = '{8'h80, 8'h80};
    packed_bag(job, 1, 2, bytes);
    packed_place(job, 0, 11, 31);
    load_memory(job);
    run_job(job, number++);
    intend("V1 0x80 0x80 at the stream end", 1, 0, 0, FLAG_BAD_IDS);
  endtask

  // V1: ten ten-byte varints that end a bag of 10, at a beat end or inside a beat, a range cut
  // inside a varint whose tail starts the next bag, fewer and more varints than the count, and
  // a last range cut inside a varint, at the end of the stream or before it
  task automatic packed_cut_ranges(inout int number, input int variant);
    fetch_job job;
    byte unsigned bytes[$];
    job = packed_manual(2, 4, 1'b1);
    varints(bytes, 10, 10);
    packed_bag(job, 0, 10, bytes);
    varints(bytes, 2, 1);
    packed_bag(job, 1, 2, bytes);
    varints(bytes, 1, 3);
    varints(bytes, 1, 6);
    packed_bag(job, 2, 2, bytes);
    job.byte_offsets[3] -= 4;
    varints(bytes, 1, 2);
    packed_bag(job, 3, 2, bytes);
    varints(bytes, 2, 2);
    packed_bag(job, 4, 3, bytes);
    varints(bytes, 4, 2);
    packed_bag(job, 5, 3, bytes);
    varints(bytes, 1, 1);
    packed_bag(job, 6, 1, bytes);
    varints(bytes, 2, 4);
    packed_bag(job, 7, 2, bytes);
    job.byte_offsets[8] -= 2;
    if (variant == 0) begin
      void'(job.stream.pop_back());
      void'(job.stream.pop_back());
    end
    packed_place(job, variant == 0 ? 0 : 5, 99, variant == 0 ? 31 : 17);
    load_memory(job);
    run_job(job, number++);
    intend("V1 ten ten-byte varints", 0, 0, -1);
    intend("V1 after ten ten-byte varints", 1, 0, -1);
    intend("V1 cut inside a varint", 2, 0, 1, FLAG_BAD_IDS);
    intend("V1 after a cut", 3, 0, -1);
    intend("V1 fewer varints", 4, 0, 2, FLAG_BAD_IDS);
    intend("V1 more varints", 5, 0, 2, FLAG_BAD_IDS);
    intend("V1 after more varints", 6, 0, -1);
    intend("V1 last range cut", 7, 0, 1, FLAG_BAD_IDS);
  endtask

  // V2: bag 0 in bytes 0 and 1, bag 1 of one ID in bytes 2 to 13 (BAD_IDS), bag 2 in byte 14.
  // Bag 3 has twenty five-byte varints, bag 4 steps back to bag 3's second varint and bag 5
  // decodes three of them, which reads two beats again. Bag 6 steps back inside the last beat
  // read for bag 5, so bag 7 shares it. Bag 8 pads past 10n, and 16 bags of one ten-byte varint
  // follow. `poison` fails the first or the second read of the beat that both bag 3 and bag 5
  // read.
  task automatic packed_steps(inout int number, input int poison);
    fetch_job job;
    byte unsigned bytes[$];
    int unsigned start;
    job = packed_manual(1, 25, 1'b1);
    varints(bytes, 2, 1);
    packed_bag(job, 0, 2, bytes);
    varints(bytes, 1, 10);
    varints(bytes, 2, 1);
    packed_bag(job, 1, 1, bytes);
    varints(bytes, 1, 1);
    packed_bag(job, 2, 1, bytes);
    start = job.stream.size();
    varints(bytes, 20, 5);
    packed_bag(job, 3, 20, bytes);
    packed_bag(job, 4, 0, bytes);
    job.byte_offsets[5] = start + 5;
    job.offsets[6] = job.offsets[5] + 3;
    job.byte_offsets[6] = start + 20;
    job.offsets[7] = job.offsets[6];
    job.byte_offsets[7] = start + 15;
    job.offsets[8] = job.offsets[7] + 1;
    job.byte_offsets[8] = start + 20;
    job.offsets[9] = job.offsets[8];
    job.byte_offsets[9] = job.stream.size();
    for (int k = 9; k < 25; k++) begin
      varints(bytes, 1, 10);
      packed_bag(job, k, 1, bytes);
    end
    packed_place(job, 3, start, 0);
    if (poison != 0) read_poison[beat_of(job, start+5)*16+poison-1] = 1'b1;
    load_memory(job);
    run_job(job, number++);
    intend("V2 before a gap", 0, 0, -1);
    intend("V2 gap, BAD_IDS", 1, CAUSE_IDS, -1);
    intend("V2 after a gap", 2, 0, -1);
    intend("V2 read once", 3, 0, poison == 1 ? 0 : -1, FLAG_FETCH);
    intend("V2 step back, BAD_OFFSETS", 4, CAUSE_OFFSETS, -1);
    intend("V2 after a step back", 5, 0, poison == 2 ? 0 : -1, FLAG_FETCH);
    intend("V2 step back inside the last beat", 6, CAUSE_OFFSETS, -1);
    intend("V2 sharing the last beat", 7, 0, poison == 2 ? 0 : -1, FLAG_FETCH);
    intend("V2 padded past 10n", 8, CAUSE_IDS, -1);
    intend("V2 one-ID bags", 24, 0, -1);
  endtask

  // V3: a bag of one ID holding 0x02 and one or two more bytes, with an error beat before, at
  // or after the break, and a varint whose tenth byte is 0x02 likewise. Bag 0 ends in the beat
  // before, and bag 2 starts in the beat after, so bag 2 shares it.
  task automatic packed_error_beats(inout int number, input int variant);
    fetch_job job;
    byte unsigned bytes[$];
    int unsigned lane;
    int unsigned index;
    int poisoned_byte;
    job = packed_manual(1, 3, 1'b0);
    varints(bytes, 2, 1);
    packed_bag(job, 0, 2, bytes);
    case (variant)
      0, 1, 2: begin
        bytes = '{8'h02, $urandom_range(255, 0)};
        packed_bag(job, 1, 1, bytes);
        index = 2;
        lane  = 31;
      end
      3: begin
        bytes = '{8'h02, $urandom_range(255, 0), $urandom_range(255, 0)};
        packed_bag(job, 1, 1, bytes);
        index = 3;
        lane  = 31;
      end
      default: begin
        varints(bytes, 1, 1);
        bad_varint(bytes, 8'h02);
        packed_bag(job, 1, 2, bytes);
        index = (variant == 6) ? 12 : 11;
        lane  = 31;
      end
    endcase
    varints(bytes, 2, 1);
    packed_bag(job, 2, 2, bytes);
    packed_place(job, 0, index, lane);
    case (variant)
      0: poisoned_byte = 2;  // before: the varint's own byte
      1, 3: poisoned_byte = index + 1;  // at the break, or past the first leftover byte
      2: poisoned_byte = -1;
      4: poisoned_byte = 2;  // before: the first varint's byte
      5: poisoned_byte = 12;  // at: the tenth byte
      default: poisoned_byte = 13;  // after the tenth byte
    endcase
    if (poisoned_byte >= 0) poisoned[beat_of(job, poisoned_byte)] = 1'b1;
    load_memory(job);
    run_job(job, number++);
    case (variant)
      0: begin
        intend("V3 error before the break", 0, 0, 0, FLAG_FETCH);
        intend("V3 error before the break", 1, 0, 0, FLAG_FETCH);
        intend("V3 error before the break", 2, 0, -1);
      end
      1: begin
        intend("V3 error at the break", 0, 0, -1);
        intend("V3 error at the break", 1, 0, 0, FLAG_FETCH);
        intend("V3 error at the break, shared beat", 2, 0, 0, FLAG_FETCH);
      end
      2: intend("V3 leftover byte", 1, 0, 0, FLAG_BAD_IDS);
      3: begin
        intend("V3 error after the break", 1, 0, 0, FLAG_BAD_IDS);
        intend("V3 error after the break, shared beat", 2, 0, 0, FLAG_FETCH);
      end
      4: intend("V3 tenth byte, error before", 1, 0, 0, FLAG_FETCH);
      5: intend("V3 tenth byte, error at", 1, 0, 1, FLAG_FETCH);
      default: intend("V3 tenth byte, error after", 1, 0, 1, FLAG_BAD_IDS);
    endcase
  endtask

  // V4: 1,024 ten-byte varints broken at the first, by a tenth byte of 0x02 or an eleventh
  // byte, then good bags
  task automatic packed_broken_long(inout int number, input bit eleven);
    fetch_job job;
    byte unsigned bytes[$];
    job = packed_manual(1, 4, 1'b1);
    varints(bytes, 3, 2);
    packed_bag(job, 0, 3, bytes);
    bad_varint(bytes, eleven ? 8'h80 : 8'h02);
    varints(bytes, 1023, eleven ? 9 : 10);
    packed_bag(job, 1, 1024, bytes);
    varints(bytes, 30, 3);
    packed_bag(job, 2, 30, bytes);
    varints(bytes, 1, 10);
    packed_bag(job, 3, 1, bytes);
    packed_place(job, 0, 0, $urandom_range(31, 0));
    load_memory(job);
    run_job(job, number++);
    intend("V4 broken at the first varint", 1, 0, 0, FLAG_BAD_IDS);
    intend("V4 after the broken bag", 2, 0, -1);
  endtask

  // Streams at every alignment modulo 32, each with redundant forms and a zigzag of -1
  task automatic packed_alignments(inout int number);
    for (int lane = 0; lane < 32; lane++) begin
      fetch_job job;
      byte unsigned bytes[$];
      int counts[4] = '{1, 3, 4, 4};
      job = packed_manual(2, 2, lane % 2);
      for (int k = 0; k < 4; k++) begin
        varints(bytes, 1 + k, 1 + (lane + k) % 10);
        if (k == 1) bytes.push_back(8'h01);
        if (k == 2) begin
          bytes.push_back(8'h80);
          bytes.push_back(8'h00);
        end
        packed_bag(job, k, counts[k], bytes);
      end
      packed_place(job, 1, 0, lane);
      load_memory(job);
      run_job(job, number++);
      for (int k = 0; k < 4; k++) intend($sformatf("alignment %0d", lane), k, 0, -1);
    end
  endtask

  task automatic packed_directed_jobs();
    int number;
    number = 0;
    packed_limits(number);
    packed_bounds(number);
    packed_end_of_stream(number);
    packed_cut_ranges(number, 0);
    packed_cut_ranges(number, 1);
    for (int poison = 0; poison < 3; poison++) packed_steps(number, poison);
    for (int variant = 0; variant < 7; variant++) packed_error_beats(number, variant);
    packed_broken_long(number, 1'b0);
    packed_broken_long(number, 1'b1);
    packed_alignments(number);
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

  // An abort while a bag of 1,024 ten-byte varints is decoded, its range half read
  task automatic abort_mid_decode();
    fetch_job job;
    byte unsigned bytes[$];
    job = packed_manual(1, 3, 1'b1);
    varints(bytes, 1024, 10);
    packed_bag(job, 0, 1024, bytes);
    varints(bytes, 1024, 10);
    packed_bag(job, 1, 1024, bytes);
    varints(bytes, 4, 3);
    packed_bag(job, 2, 4, bytes);
    packed_place(job, 0, 0, $urandom_range(31, 0));
    load_memory(job);
    items_seen = 0;
    fork
      run_job(job, 0);
      begin
        while (items_seen < 300 + $urandom_range(400, 0)) @(posedge clk);
        abort_now();
      end
    join
    check_abort_drain();
    aborted   = 1'b0;
    jobs_done = 0;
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
    rate = real'(items_seen) / real'(last_item_cycle - first_item_cycle + 1);
    bound = real'(items_seen) / real'(items_seen + headers_seen);
    last_rate = rate;
    $display("MEASURE %s %0.4f", name, rate);
    $display("%s: %0d items in %0d bags, header bound %0.4f", name, items_seen, headers_seen,
             bound);
    checks++;
    if (rate < goal) fail($sformatf("%s: %0.4f items per cycle, goal %0.4f", name, rate, goal));
  endtask

  // Items per cycle of packed jobs whose varints all have one length, from the first to the
  // last item with fq_ready high. Ranges are adjacent, so the fetcher must pass a header or an
  // item in every cycle: items per cycle must reach the header bound, or `floor` where that is
  // given. Bags of one ID are held by the offset stream, so raw bags of one ID set their floor.
  real last_rate;

  task automatic measure_packed(string name, int unsigned size, int unsigned min_length,
                                int unsigned max_length, real floor = -1.0);
    fetch_job job;
    real rate;
    real bound;
    job = new_job();
    job.max_samples = 16;
    job.max_features = 8;
    job.packed_ids = 1;
    job.varint_length = size;
    job.malformed_percent = 0;
    job.gap_percent = 0;
    job.step_back_percent = 0;
    job.beyond_percent = 0;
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
    run_measured(job);
    rate  = real'(items_seen) / real'(last_item_cycle - first_item_cycle + 1);
    bound = real'(items_seen) / real'(items_seen + headers_seen);
    $display("MEASURE %s %0.4f", name, rate);
    $display("%s: %0d items in %0d bags, header bound %0.4f", name, items_seen, headers_seen,
             bound);
    checks++;
    if (floor < 0.0) floor = bound;
    if (rate < floor - 0.01)
      fail($sformatf("%s: %0.4f items per cycle, against %0.4f", name, rate, floor));
  endtask

  // A bag decided at its first varint issues its flagged items at one a cycle too
  task automatic measure_decided(string name);
    fetch_job job;
    byte unsigned bytes[$];
    real rate;
    job = packed_manual(1, 4, 1'b1);
    for (int k = 0; k < 4; k++) begin
      bad_varint(bytes, 8'h02);
      varints(bytes, 1023, 10);
      packed_bag(job, k, 1024, bytes);
    end
    packed_place(job, 0, 0, 0);
    load_memory(job);
    run_measured(job);
    rate = real'(items_seen) / real'(last_item_cycle - first_item_cycle + 1);
    $display("MEASURE %s %0.4f", name, rate);
    $display("%s: %0d items, %0d flagged", name, items_seen, flagged_seen);
    checks++;
    if (flagged_seen != items_seen)
      fail($sformatf("%s: %0d of %0d items flagged", name, flagged_seen, items_seen));
    if (rate < 0.99) fail($sformatf("%s: %0.4f items per cycle", name, rate));
  endtask

  task automatic run_measured(fetch_job job);
    first_item_cycle = -1;
    items_seen = 0;
    headers_seen = 0;
    flagged_seen = 0;
    jobs_done = 0;
    run_job(job, 0);
    wait_drained(2_000_000);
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
    if (!$value$plusargs("PACKED=%d", packed_percent)) packed_percent = 0;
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
        check_id_reads();
      end
      "directed": begin
        directed_jobs();
        wait_drained(500_000);
      end
      "packed_directed": begin
        packed_directed_jobs();
        wait_drained(500_000);
        check_id_reads();
        $display(
            "packed: %0d items, %0d with BAD_IDS, %0d with FETCH; %0d bags BAD_IDS in validation",
            packed_items, packed_bad_ids_items, packed_fetch_items, packed_bad_ids_bags);
      end
      "abort": begin
        if (packed_percent != 0) abort_mid_decode();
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
      "packed_perf": begin
        cmd_enable = 1'b0;
        for (int size = 1; size <= `VD_MAX_VARINT; size++) begin
          measure_packed($sformatf("fetch_packed_items_per_cycle_v%0d", size), size, 1, 40);
        end
        measure("fetch_items_per_cycle_one_id_raw", 1, 1, 0.0);
        measure_packed("fetch_packed_items_per_cycle_v10_one_id", 10, 1, 1, last_rate);
        measure("fetch_items_per_cycle_one_id_raw", 1, 1, 0.0);
        measure_packed("fetch_packed_items_per_cycle_v1_one_id", 1, 1, 1, last_rate);
        measure_packed("fetch_packed_items_per_cycle_v10_long", 10, 200, 1024);
        measure_decided("fetch_packed_items_per_cycle_decided");
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("checks %0d, jobs %0d, headers %0d (%0d bad), items %0d (%0d flagged), AR %0d, R %0d",
             checks, jobs_done, headers_seen, bad_seen, items_seen, flagged_seen, ar_count,
             r_count);
    if (checks == 0) fail("no checks ran");
    if (items_seen == 0) fail("no items seen");
    if (packed_percent != 0 && packed_items == 0) fail("no packed items modelled");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
