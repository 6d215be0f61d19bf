// 256-BIT MEMORY (AXI4 slave for reads and writes)
typedef struct {
  int id;
  longint unsigned address;
  int beats;
  int sent;
  longint ready;
  longint aw_cycle;
  longint aw_offer;
} axi_burst_t;

// A write burst as the port saw it, logged once its first data beat meets its AW
typedef struct {
  int id;
  longint unsigned address;
  int beats;
  longint aw_cycle;
  longint aw_offer;
  longint w_offer;
} axi_write_log_t;

typedef struct {
  logic [255:0] data;
  logic [31:0] strb;
  logic last;
  longint cycle;
} axi_wbeat_t;

typedef struct {
  int id;
  longint unsigned address;
  int beats;
  bit [1:0] resp;
  longint ready;
} axi_bresp_t;

typedef struct {
  longint unsigned lo;
  longint unsigned hi;
  bit [1:0] resp;
  bit on_read;
  bit on_write;
} axi_err_range_t;

typedef class vd_scoreboard;

class vd_axi_mem extends vd_stall_model;
  localparam int STALL_AR = 0;
  localparam int STALL_AW = 1;
  localparam int STALL_W = 2;
  localparam int STALL_R = 3;
  localparam int STALL_B = 4;

  // knobs
  int r_lat_min = 6;
  int r_lat_max = 30;
  int b_lat_min = 2;
  int b_lat_max = 20;
  int ar_stall_pct = 0;
  int ar_stall_run = 1;  // longest run of each stall pattern, in cycles
  int aw_stall_pct = 0;
  int aw_stall_run = 1;
  int w_stall_pct = 0;
  int w_stall_run = 1;
  int r_gap_pct = 0;
  int r_gap_run = 1;
  int b_gap_pct = 0;  // BVALID held low beyond the latency
  int b_gap_run = 1;
  int r_interleave_pct = 0;
  int r_err_ppm = 0;
  int r_err_id_mask = 4'b1100;  // random read errors only on the ID and weight streams
  int b_err_ppm = 0;
  longint b_hold_cycles = 0;  // B hold in each period, or the cycle the hold ends
  int b_hold_period = 0;
  int b_hold_mask = 4'b1111;  // write IDs whose B is held
  int r_extra_lat = 0;  // added to the latency of the read IDs in r_extra_mask
  int r_extra_mask = 0;
  longint aw_hold_until = -1;  // AWREADY low before this cycle
  longint w_hold_until = -1;  // WREADY low before this cycle
  bit log_writes;
  axi_write_log_t write_log[$];
  axi_err_range_t err_ranges[$];
  vd_scoreboard sb;

  // storage and logs
  bit [255:0] data[longint unsigned];
  bit [31:0] dut_mask[longint unsigned];
  byte read_seen[longint unsigned];  // block to 1 answered OKAY, 2 answered with an error
  int read_count[longint unsigned];  // beats delivered, keyed by block * 16 + stream ID
  longint stream_beats[16];  // R handshakes by read ID
  longint unsigned packed_lo[$];  // packed ID streams, whose random errors follow the address
  longint unsigned packed_hi[$];

  // channels
  axi_burst_t reads[16][$];
  axi_burst_t writes[$];
  axi_wbeat_t wbeats[$];
  axi_bresp_t bresps[$];
  int current;
  axi_rsp_t out;
  axi_rsp_t previous_out;  // answer presented while previous was sampled
  axi_req_t previous;
  longint write_bursts;
  longint read_bursts;
  longint aw_offer_cycle = -1;  // first cycle of the AW waiting for its handshake
  longint ar_run_start = 0;  // first cycle of the AR offers that run without a gap
  longint w_offer_cycle = -1;
  int max_early_beats;
  int b_index;  // response on B
  int b_open[16];  // bursts past their AW and not yet answered, by write ID
  int b_open_max[16];
  longint last_r_cycle = -1;

  function new();
    reset_state();
  endfunction

  function void reset_state();
    for (int id = 0; id < 16; id++) reads[id].delete();
    writes.delete();
    wbeats.delete();
    bresps.delete();
    foreach (b_open[id]) b_open[id] = 0;
    current = -1;
    out = '0;
    previous = '0;
    previous_out = '0;
    aw_offer_cycle = -1;
    w_offer_cycle = -1;
    clear_runs();
  endfunction

  // HOST ACCESS
  function bit [255:0] block_value(longint unsigned block);
    if (data.exists(block)) return data[block];
    return vd_ref::canary_block(block);
  endfunction

  function void host_write_byte(longint unsigned address, byte value);
    bit [255:0] block;
    block = block_value(address >> 5);
    block[8*address[4:0]+:8] = value;
    data[address>>5] = block;
  endfunction

  function void host_write(longint unsigned address, byte values[]);
    foreach (values[i]) host_write_byte(address + i, values[i]);
  endfunction

  function byte read_byte(longint unsigned address);
    bit [255:0] block;
    block = block_value(address >> 5);
    return byte'(block[8*address[4:0]+:8]);
  endfunction

  function bit [31:0] read32(longint unsigned address);
    bit [31:0] value;
    for (int i = 0; i < 4; i++) value[8*i+:8] = read_byte(address + i);
    return value;
  endfunction

  function bit written(longint unsigned address);
    if (!dut_mask.exists(address >> 5)) return 0;
    return dut_mask[address>>5][address[4:0]];
  endfunction

  function bit [1:0] range_error(longint unsigned address, int beats, bit is_write);
    foreach (err_ranges[i]) begin
      if ((is_write ? err_ranges[i].on_write : err_ranges[i].on_read) &&
          address < err_ranges[i].hi && address + 32 * beats > err_ranges[i].lo) begin
        return err_ranges[i].resp;
      end
    end
    return RESP_OKAY;
  endfunction

  function void add_error_range(longint unsigned lo, longint unsigned hi, bit on_read, bit on_write,
                                bit [1:0] resp = RESP_SLVERR);
    axi_err_range_t range;
    range.lo = lo;
    range.hi = hi;
    range.resp = resp;
    range.on_read = on_read;
    range.on_write = on_write;
    err_ranges.push_back(range);
  endfunction

  // A random error on a packed stream's beat is drawn from its block address, so every read of
  // the beat gets the same response and the model can follow each bag by address
  function void note_packed_stream(longint unsigned lo, longint unsigned hi);
    packed_lo.push_back(lo);
    packed_hi.push_back(hi);
  endfunction

  function bit in_packed_stream(longint unsigned address);
    foreach (packed_lo[i]) if (address >= packed_lo[i] && address < packed_hi[i]) return 1;
    return 0;
  endfunction

  function bit [1:0] address_error(longint unsigned block);
    longint unsigned draw;
    draw = vd_ref::mix64(block ^ PACKED_ERR_SALT);
    if (draw % 1_000_000 >= longint'(r_err_ppm)) return RESP_OKAY;
    return draw[40] ? RESP_SLVERR : RESP_DECERR;
  endfunction

  // CYCLE
  function axi_rsp_t tick(axi_req_t in, bit in_reset, bit after_reset, longint cycle);
    if (in_reset) begin
      reset_state();
      return out;
    end
    if ($isunknown({in.awvalid, in.wvalid, in.arvalid, in.bready, in.rready})) begin
      vd_log::error($sformatf("256-bit port: a valid or ready is unknown at cycle %0d", cycle));
    end
    if (after_reset) begin
      vd_log::check(in.rready === 1'b1, $sformatf("256-bit port: rready low at cycle %0d", cycle));
      vd_log::check(in.bready === 1'b1, $sformatf("256-bit port: bready low at cycle %0d", cycle));
    end
    stability_checks(in, cycle);

    // OFFERS STILL WAITING
    if (in.awvalid && aw_offer_cycle < 0) aw_offer_cycle = cycle;
    if (in.wvalid && w_offer_cycle < 0) w_offer_cycle = cycle;
    if (!in.arvalid) ar_run_start = cycle + 1;

    // HANDSHAKES OF THE CYCLE THAT ENDED
    if (out.rvalid && in.rready) accept_r(cycle);
    if (out.bvalid && in.bready) accept_b(cycle);
    if (out.arready && in.arvalid) accept_ar(in, cycle);
    if (out.awready && in.awvalid) accept_aw(in, cycle);
    if (out.wready && in.wvalid) begin
      axi_wbeat_t beat;
      beat.data = in.wdata;
      beat.strb = in.wstrb;
      beat.last = in.wlast;
      beat.cycle = w_offer_cycle;
      w_offer_cycle = -1;
      wbeats.push_back(beat);
      if (writes.size() == 0 && wbeats.size() > max_early_beats) max_early_beats = wbeats.size();
    end
    previous = in;
    previous_out = out;
    drain_writes(cycle);

    // NEXT OUTPUTS
    out.arready = !stall_draw(STALL_AR, ar_stall_pct, ar_stall_run);
    out.awready = !stall_draw(STALL_AW, aw_stall_pct, aw_stall_run) && cycle >= aw_hold_until;
    out.wready  = !stall_draw(STALL_W, w_stall_pct, w_stall_run) && cycle >= w_hold_until;
    if (!(out.rvalid && !in.rready)) present_r(cycle);
    if (!(out.bvalid && !in.bready)) begin
      out.bvalid = 0;
      b_index = -1;

      // The B pattern draws only when set, so cases without it keep their seeds' traffic
      if (b_gap_pct == 0 || !stall_draw(STALL_B, b_gap_pct, b_gap_run)) b_index = next_bresp(cycle);
      if (b_index >= 0 && bresps[b_index].ready <= cycle) begin
        out.bvalid = 1;
        out.bid = 4'(bresps[b_index].id);
        out.bresp = bresps[b_index].resp;
      end
    end
    return out;
  endfunction

  // B HOLD
  function bit b_held(int id, longint cycle);
    if (b_hold_cycles <= 0 || !b_hold_mask[id]) return 0;
    if (b_hold_period <= 0) return cycle < b_hold_cycles;
    return (cycle % b_hold_period) < b_hold_cycles;
  endfunction

  // Responses of other IDs may pass a held one, but one ID's responses keep their order
  function int next_bresp(longint cycle);
    foreach (bresps[i]) begin
      if (!b_held(bresps[i].id, cycle)) return i;
    end
    return -1;
  endfunction

  function void stability_checks(axi_req_t in, longint cycle);
    if (previous.arvalid && !previous_out.arready) begin
      vd_log::check(
          in.arvalid && in.araddr == previous.araddr && in.arid == previous.arid &&
                        in.arlen == previous.arlen,
          $sformatf("256-bit AR withdrawn or changed before its handshake at cycle %0d", cycle));
    end
    if (previous.awvalid && !previous_out.awready) begin
      vd_log::check(
          in.awvalid && in.awaddr == previous.awaddr && in.awid == previous.awid &&
                        in.awlen == previous.awlen,
          $sformatf("256-bit AW withdrawn or changed before its handshake at cycle %0d", cycle));
    end
    if (previous.wvalid && !previous_out.wready) begin
      vd_log::check(
          in.wvalid && in.wdata == previous.wdata && in.wstrb == previous.wstrb &&
                        in.wlast == previous.wlast,
          $sformatf("256-bit W withdrawn or changed before its handshake at cycle %0d", cycle));
    end
  endfunction

  function void check_burst(string channel, longint unsigned address, int length, int size,
                            int burst);
    vd_log::check(size == 5, $sformatf("%s: size %0d", channel, size));
    vd_log::check(burst == BURST_INCR, $sformatf("%s: burst type %0d", channel, burst));
    vd_log::check(length <= 31, $sformatf("%s: length %0d", channel, length));
    vd_log::check(address[11:0] + 32 * (length + 1) <= 4096 + address[4:0], $sformatf(
                  "%s: burst at 0x%0h of %0d beats crosses 4 KB", channel, address, length + 1));
  endfunction

  // READS
  function void accept_ar(axi_req_t in, longint cycle);
    axi_burst_t burst;
    check_burst("256-bit AR", in.araddr, in.arlen, in.arsize, in.arburst);
    vd_log::check(in.arid <= STREAM_PROJ, $sformatf("256-bit AR: ID %0d", in.arid));
    burst.id = in.arid;
    burst.address = in.araddr;
    burst.beats = in.arlen + 1;
    burst.sent = 0;
    burst.ready = cycle + $urandom_range(r_lat_max, r_lat_min);
    if (r_extra_mask[in.arid]) burst.ready += r_extra_lat;
    reads[in.arid].push_back(burst);
    vd_log::debug($sformatf("256-bit AR id %0d 0x%0h beats %0d", in.arid, in.araddr, burst.beats));
    read_bursts++;
    if (sb != null) begin
      sb.ar_run_start = ar_run_start;
      sb.on_stream_read(burst.id, burst.address, burst.beats, cycle);
    end
  endfunction

  function void present_r(longint cycle);
    int candidates[$];
    out.rvalid = 0;
    out.rlast  = 0;
    if (stall_draw(STALL_R, r_gap_pct, r_gap_run)) return;
    if (current >= 0 && reads[current].size() != 0 && reads[current][0].sent != 0 && $urandom_range(
            99
        ) >= r_interleave_pct) begin
      present_beat(current, cycle);
      return;
    end
    for (int id = 0; id < 16; id++) begin
      if (reads[id].size() != 0 && reads[id][0].ready <= cycle) candidates.push_back(id);
    end
    if (candidates.size() == 0) return;
    present_beat(candidates[$urandom_range(candidates.size()-1)], cycle);
  endfunction

  function void present_beat(int id, longint cycle);
    longint unsigned address;
    longint unsigned block;
    bit [1:0] resp;
    address = (reads[id][0].address & ~64'h1F) + 32 * reads[id][0].sent;
    block = address >> 5;
    resp = range_error(address, 1, 0);
    if (resp == RESP_OKAY && r_err_ppm != 0 && r_err_id_mask[id] && id == STREAM_IDS &&
        packed_lo.size() != 0 && in_packed_stream(address)) begin
      resp = address_error(block);
    end else if (resp == RESP_OKAY && r_err_ppm != 0 && r_err_id_mask[id] && $urandom_range(
            999_999
        ) < r_err_ppm) begin
      resp = $urandom_range(1) ? RESP_SLVERR : RESP_DECERR;
    end
    out.rvalid = 1;
    out.rid = 4'(id);
    out.rdata = block_value(block);
    out.rresp = resp;
    out.rlast = (reads[id][0].sent == reads[id][0].beats - 1);
    current = id;
  endfunction

  function void accept_r(longint cycle);
    int id;
    longint unsigned block;
    id = out.rid;
    last_r_cycle = cycle;
    block = ((reads[id][0].address & ~64'h1F) >> 5) + reads[id][0].sent;
    if (!read_seen.exists(block)) read_seen[block] = 0;
    read_seen[block] |= (out.rresp == RESP_OKAY) ? 8'd1 : 8'd2;
    read_count[block*16+id]++;
    stream_beats[id]++;
    if (sb != null) sb.on_stream_beat(id, block, out.rresp, cycle);
    reads[id][0].sent++;
    if (reads[id][0].sent == reads[id][0].beats) begin
      void'(reads[id].pop_front());
      current = -1;
    end
  endfunction

  // WRITES
  function void accept_aw(axi_req_t in, longint cycle);
    axi_burst_t burst;
    check_burst("256-bit AW", in.awaddr, in.awlen, in.awsize, in.awburst);
    vd_log::check(in.awid <= WRITE_INTER, $sformatf("256-bit AW: ID %0d", in.awid));
    burst.id = in.awid;
    burst.address = in.awaddr;
    burst.beats = in.awlen + 1;
    burst.sent = 0;
    burst.ready = 0;
    burst.aw_cycle = cycle;
    burst.aw_offer = aw_offer_cycle;
    writes.push_back(burst);
    vd_log::debug($sformatf("256-bit AW id %0d 0x%0h beats %0d", in.awid, in.awaddr, burst.beats));
    write_bursts++;
    b_open[burst.id]++;
    if (b_open[burst.id] > b_open_max[burst.id]) b_open_max[burst.id] = b_open[burst.id];
    if (sb != null) sb.on_write_aw(burst.id, burst.address, burst.beats, cycle, aw_offer_cycle);
    aw_offer_cycle = -1;
  endfunction

  function void drain_writes(longint cycle);
    while (writes.size() != 0 && wbeats.size() != 0) begin
      axi_wbeat_t beat;
      longint unsigned address;
      bit last_expected;
      beat = wbeats.pop_front();
      address = (writes[0].address & ~64'h1F) + 32 * writes[0].sent;
      last_expected = (writes[0].sent == writes[0].beats - 1);
      vd_log::check(beat.last == last_expected, $sformatf(
                    "256-bit W: wlast %0d on beat %0d of a %0d-beat burst at 0x%0h",
                    beat.last,
                    writes[0].sent,
                    writes[0].beats,
                    writes[0].address
                    ));
      if (writes[0].sent == 0 && sb != null)
        sb.on_write_first_beat(writes[0].id, writes[0].address, beat.cycle);
      if (writes[0].sent == 0) begin
        writes[0].ready = 0;
        if (log_writes) begin
          axi_write_log_t entry;
          entry.id = writes[0].id;
          entry.address = writes[0].address;
          entry.beats = writes[0].beats;
          entry.aw_cycle = writes[0].aw_cycle;
          entry.aw_offer = writes[0].aw_offer;
          entry.w_offer = beat.cycle;
          write_log.push_back(entry);
        end
      end
      if (range_error(writes[0].address, writes[0].beats, 1) == RESP_OKAY) begin
        bit [255:0] value;
        bit [ 31:0] mask;
        value = block_value(address >> 5);
        mask  = dut_mask.exists(address >> 5) ? dut_mask[address>>5] : 32'd0;
        for (int i = 0; i < 32; i++) begin
          if (beat.strb[i]) begin
            value[8*i+:8] = beat.data[8*i+:8];
            mask[i] = 1;
          end
        end
        data[address>>5] = value;
        dut_mask[address>>5] = mask;
        if (sb != null && beat.strb != 0) sb.on_write_data(writes[0].id, address, beat.strb, cycle);
      end
      writes[0].sent++;
      if (writes[0].sent == writes[0].beats) begin
        axi_bresp_t response;
        response.id = writes[0].id;
        response.address = writes[0].address;
        response.beats = writes[0].beats;
        response.resp = range_error(writes[0].address, writes[0].beats, 1);
        if (response.resp == RESP_OKAY && b_err_ppm != 0 && $urandom_range(
                999_999
            ) < b_err_ppm) begin
          response.resp = RESP_SLVERR;
        end
        response.ready = cycle + $urandom_range(b_lat_max, b_lat_min);
        bresps.push_back(response);
        void'(writes.pop_front());
      end
    end
  endfunction

  function void accept_b(longint cycle);
    axi_bresp_t response;
    response = bresps[b_index];
    bresps.delete(b_index);
    b_open[response.id]--;
    if (sb != null)
      sb.on_write_b(response.id, response.address, response.beats, response.resp, cycle);
  endfunction
endclass
