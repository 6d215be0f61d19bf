// ROW READ MEMORY (512-bit AXI4 read slave)
typedef struct {
  longint unsigned address;
  int beats;
  int sent;
  longint ready;
} row_burst_t;

localparam byte OUTCOME_GOOD = 1;
localparam byte OUTCOME_ERR = 2;
localparam byte OUTCOME_TIMEOUT = 4;

// Busy window over both row ports. It opens at the first AR of a measured row on either port and
// closes at the last beat, and counts beats and cycles with a beat.
class vd_row_window;
  longint unsigned measure_lo[2];
  longint unsigned measure_hi[2];
  longint start = -1;
  longint last = -1;
  longint beats;
  longint port_beats[2];
  longint busy_cycles;
  longint last_busy = -1;

  function void clear();
    start = -1;
    last = -1;
    beats = 0;
    port_beats = '{0, 0};
    busy_cycles = 0;
    last_busy = -1;
  endfunction

  function void on_ar(int port, longint unsigned address, longint cycle);
    if (start < 0 && address >= measure_lo[port] && address < measure_hi[port]) start = cycle;
  endfunction

  function void on_beat(int port, longint cycle);
    if (start < 0) return;
    beats++;
    port_beats[port]++;
    last = cycle;
    if (last_busy != cycle) begin
      busy_cycles++;
      last_busy = cycle;
    end
  endfunction

  function longint span();
    return (start < 0 || last < start) ? 0 : last - start + 1;
  endfunction

  function real share();
    return span() == 0 ? 0.0 : real'(beats) / real'(span());
  endfunction

  function real port_share(int port);
    return beats == 0 ? 0.0 : real'(port_beats[port]) / real'(beats);
  endfunction
endclass

// Observer of row reads for tests that follow read IDs
virtual class vd_row_watch;
  pure virtual function void on_read(int id, longint unsigned address, longint cycle);
  pure virtual function void on_done(int id, longint unsigned address, longint cycle);
endclass

// STALL RUNS
// A run of 1 to run_max stall cycles starts with the chance pct. Outside a run the pattern draws
// once a cycle, so a run of one gives the same traffic as a single-cycle stall for every seed.
// The state sits in the models themselves because a new object would take a seed from the
// process and shift the traffic of every case.
virtual class vd_stall_model;
  int stall_left[5];
  int stall_length[5];
  longint stall_cycles[5];  // stall cycles drawn since the start
  longint stall_longest[5];

  function bit stall_draw(int channel, int pct, int run_max);
    if (stall_left[channel] > 0) begin
      stall_left[channel]--;
      stall_count(channel);
      return 1;
    end
    if ($urandom_range(99) >= pct) begin
      stall_length[channel] = 0;
      return 0;
    end
    if (run_max > 1) stall_left[channel] = $urandom_range(run_max, 1) - 1;
    stall_count(channel);
    return 1;
  endfunction

  function void stall_count(int channel);
    stall_cycles[channel]++;
    stall_length[channel]++;
    if (stall_length[channel] > stall_longest[channel])
      stall_longest[channel] = stall_length[channel];
  endfunction

  function void clear_runs();
    foreach (stall_left[i]) stall_left[i] = 0;
  endfunction

  function string describe_stalls(int channel);
    return $sformatf("%0d cycles, longest run %0d", stall_cycles[channel], stall_longest[channel]);
  endfunction
endclass

class vd_row_mem extends vd_stall_model;
  localparam int STALL_AR = 0;
  localparam int STALL_R = 1;

  int port;
  string label = "row port 0";
  longint unsigned key_tag;  // sets port 1's row keys in the coverage apart from port 0's
  vd_row_mem other;  // the other port, for the ID rules across ports
  vd_row_window both;

  // knobs
  int lat_min = 20;
  int lat_max = 40;
  int ar_stall_pct = 0;
  int ar_stall_run = 1;  // longest run of ARREADY low
  int r_stall_pct = 0;
  int r_stall_run = 1;  // longest run of RVALID gaps
  int err_ppm = 0;
  int interleave_pct = 30;
  bit half_rate;  // at most one beat every two cycles
  bit ar_block;  // ARREADY held low
  int num_reads = 256;
  longint unsigned wdog = 100000;
  bit [1:0] poison[longint unsigned];  // beat address to response
  int slow[longint unsigned];  // row address to latency
  int beat_gap[longint unsigned];  // row address to cycles between its beats
  int row_expect[longint unsigned];  // row address to beats, from the scoreboard
  vd_row_watch watch;
  vd_cover cov;

  // outstanding reads, one a row port ID
  row_burst_t bursts[256][$];
  bit busy[256];
  bit second_pending[256];
  longint unsigned second_address[256];
  int second_beats[256];
  longint unsigned read_row[256];
  longint read_ar_counted[256];
  longint read_first_offer[256];
  longint read_ready[256];
  bit read_err[256];
  bit in_eligible[256];
  int eligible[$];
  int wheel[longint][$];
  int current;
  int outstanding;
  int ar_wait;  // cycles the AR on the bus has waited for ARREADY
  row_rsp_t out;
  row_rsp_t previous_out;  // answer presented while previous was sampled
  row_req_t previous;
  longint counted;

  // statistics
  longint ar_count;
  longint beat_count;
  longint hold_count;
  longint reads_count;
  longint last_beat_cycle;
  longint first_ar_cycle;
  int max_outstanding;
  longint unsigned measure_lo;
  longint unsigned measure_hi;
  longint window_start;
  longint window_last;
  longint window_beats;
  longint error_beats;
  longint abort_cycle = -1;  // handshake of the last abort's register write
  int ars_after_abort;  // AR handshakes after it
  byte outcome[longint unsigned];
  longint first_return[longint unsigned];  // row address to the last beat of its first read

  function new(int port = 0);
    this.port = port;
    label = $sformatf("row port %0d", port);
    key_tag = (port != 0) ? 64'h8000_0000_0000_0000 : 64'd0;
    reset_state();
    measure_lo = 0;
    measure_hi = 0;
  endfunction

  // Latency, stalls, errors and interleaving of another port
  function void follow(vd_row_mem from);
    lat_min = from.lat_min;
    lat_max = from.lat_max;
    ar_stall_pct = from.ar_stall_pct;
    ar_stall_run = from.ar_stall_run;
    r_stall_pct = from.r_stall_pct;
    r_stall_run = from.r_stall_run;
    err_ppm = from.err_ppm;
    interleave_pct = from.interleave_pct;
    num_reads = from.num_reads;
    wdog = from.wdog;
  endfunction

  function void reset_state();
    for (int id = 0; id < 256; id++) begin
      bursts[id].delete();
      busy[id] = 0;
      second_pending[id] = 0;
      in_eligible[id] = 0;
    end
    eligible.delete();
    wheel.delete();
    current = -1;
    outstanding = 0;
    ar_wait = 0;
    out = '0;
    previous = '0;
    previous_out = '0;
    counted = 0;
    clear_runs();
    ar_count = 0;
    beat_count = 0;
    hold_count = 0;
    reads_count = 0;
    last_beat_cycle = -1;
    first_ar_cycle = -1;
    max_outstanding = 0;
    window_start = -1;
    window_last = -1;
    window_beats = 0;
    error_beats = 0;
    first_return.delete();
  endfunction

  // Beat waiting and beat taken in the cycle that ended, for the watchdog pause of both ports
  function bit waiting(row_req_t in);
    return out.rvalid && !in.rready;
  endfunction

  function bit taken(row_req_t in);
    return out.rvalid && in.rready;
  endfunction

  // pause: some port had a beat waiting and neither port took one, so the engine's prescaler
  // did not count the cycle
  function row_rsp_t tick(row_req_t in, bit in_reset, longint cycle, bit pause);
    if (in_reset) begin
      reset_state();
      return out;
    end
    if ($isunknown(in.arvalid) || $isunknown(in.rready)) begin
      vd_log::error($sformatf("%s: arvalid or rready unknown at cycle %0d", label, cycle));
    end
    if (previous.arvalid && !previous_out.arready) begin
      vd_log::check(
          in.arvalid && in.arid == previous.arid && in.araddr == previous.araddr &&
                        in.arlen == previous.arlen,
          $sformatf("%s: AR withdrawn or changed before its handshake at cycle %0d", label, cycle));
    end

    if (in.arvalid && !out.arready) ar_wait++;
    else ar_wait = 0;

    // HANDSHAKES OF THE CYCLE THAT ENDED
    if (out.rvalid) begin
      if (in.rready) accept_beat(cycle);
      else hold_count++;
    end
    if (out.arready && in.arvalid) accept_ar(in, cycle);
    if (!pause) counted++;
    previous = in;
    previous_out = out;

    if (wheel.exists(cycle)) begin
      for (int i = 0; i < wheel[cycle].size(); i++) make_eligible(wheel[cycle][i], cycle);
      wheel.delete(cycle);
    end

    // NEXT OUTPUTS
    out.arready = ar_block ? 1'b0 : !stall_draw(STALL_AR, ar_stall_pct, ar_stall_run);
    if (!(out.rvalid && !in.rready)) begin
      int id;
      out.rvalid = 0;
      out.rlast  = 0;
      // The half rate skips the cycle after a beat, and the stall draw with it
      if (!(half_rate && last_beat_cycle == cycle) &&
          !stall_draw(STALL_R, r_stall_pct, r_stall_run)) begin
        id = pick(cycle);
        if (id >= 0) present(id);
      end
    end
    return out;
  endfunction

  function void make_eligible(int id, longint cycle);
    if (bursts[id].size() != 0 && bursts[id][0].ready <= cycle && !in_eligible[id]) begin
      in_eligible[id] = 1;
      eligible.push_back(id);
    end
  endfunction

  function int pick(longint cycle);
    if (current >= 0 && bursts[current].size() != 0 && bursts[current][0].sent != 0 &&
        bursts[current][0].ready <= cycle && $urandom_range(
            99
        ) >= interleave_pct) begin
      return current;
    end
    while (eligible.size() != 0) begin
      int index;
      int id;
      index = $urandom_range(eligible.size() - 1);
      id = eligible[index];
      if (bursts[id].size() != 0 && bursts[id][0].ready <= cycle) return id;
      eligible.delete(index);
      in_eligible[id] = 0;
    end
    return -1;
  endfunction

  function void present(int id);
    longint unsigned address;
    address = bursts[id][0].address + 64 * bursts[id][0].sent;
    out.rvalid = 1;
    out.rid = 8'(id);
    out.rdata = vd_ref::row_beat(address, port);
    out.rlast = (bursts[id][0].sent == bursts[id][0].beats - 1);
    out.rresp = RESP_OKAY;
    if (poison.exists(address)) out.rresp = poison[address];
    else if (err_ppm != 0 && $urandom_range(999_999) < err_ppm) begin
      out.rresp = $urandom_range(1) ? RESP_SLVERR : RESP_DECERR;
    end
    if (read_first_offer[id] < 0) read_first_offer[id] = counted - read_ar_counted[id];
    current = id;
  endfunction

  function void accept_beat(longint cycle);
    int id;
    id = out.rid;
    if (half_rate)
      vd_log::check(last_beat_cycle != cycle - 1, {label, ": two beats in a row at half rate"});
    beat_count++;
    last_beat_cycle = cycle;
    if (window_start >= 0) begin
      window_beats++;
      window_last = cycle;
    end
    if (both != null) both.on_beat(port, cycle);
    if (out.rresp != RESP_OKAY) begin
      read_err[id] = 1;
      error_beats++;
    end
    if (cov != null) cov.on_row_beat(id, out.rresp, cycle);
    bursts[id][0].sent++;
    if (beat_gap.exists(read_row[id]) && bursts[id][0].sent < bursts[id][0].beats) begin
      bursts[id][0].ready = cycle + beat_gap[read_row[id]];
      wheel[bursts[id][0].ready].push_back(id);
    end
    if (bursts[id][0].sent == bursts[id][0].beats) begin
      void'(bursts[id].pop_front());
      current = -1;
      if (bursts[id].size() == 0 && !second_pending[id]) begin
        if (!first_return.exists(read_row[id])) first_return[read_row[id]] = cycle;
        finish_read(id);
        if (watch != null) watch.on_done(id, read_row[id], cycle);
      end else make_eligible(id, cycle);
    end
  endfunction

  function void finish_read(int id);
    longint age_last;
    byte result;
    age_last = counted - read_ar_counted[id];
    result   = read_err[id] ? OUTCOME_ERR : OUTCOME_GOOD;
    if (wdog != 0) begin
      if (read_first_offer[id] > longint'(wdog + wdog / 8 + num_reads + 8))
        result = OUTCOME_TIMEOUT;
      else if (age_last + 8 >= longint'(wdog)) result |= OUTCOME_TIMEOUT;
    end
    if (outcome.exists(read_row[id])) outcome[read_row[id]] |= result;
    else outcome[read_row[id]] = result;
    busy[id] = 0;
    outstanding--;
    if (cov != null) cov.on_row_done(id, 0);
  endfunction

  function void accept_ar(row_req_t in, longint cycle);
    int id;
    int beats;
    longint unsigned address;
    row_burst_t burst;
    id = in.arid;
    address = in.araddr;
    beats = in.arlen + 1;
    ar_count++;
    if (abort_cycle >= 0 && cycle > abort_cycle) ars_after_abort++;
    if (first_ar_cycle < 0) first_ar_cycle = cycle;

    // PROTOCOL RULES
    vd_log::check(in.arsize == 3'd6, $sformatf("%s AR: arsize %0d", label, in.arsize));
    vd_log::check(in.arburst == BURST_INCR, $sformatf("%s AR: arburst %0d", label, in.arburst));
    vd_log::check(in.arlen <= 7, $sformatf("%s AR: arlen %0d", label, in.arlen));
    vd_log::check(address[5:0] == 0, $sformatf(
                  "%s AR: address 0x%0h not 64-byte aligned", label, address));
    vd_log::check(address[11:0] + 64 * beats <= 4096, $sformatf(
                  "%s AR: burst at 0x%0h of %0d beats crosses 4 KB", label, address, beats));
    vd_log::check(id < num_reads, $sformatf("%s AR: ARID %0d at or above NUM_READS", label, id));

    if (second_pending[id]) begin
      vd_log::check(address == second_address[id] && beats == second_beats[id], $sformatf(
                    "%s AR: ID %0d second half 0x%0h/%0d, expected 0x%0h/%0d",
                    label,
                    id,
                    address,
                    beats,
                    second_address[id],
                    second_beats[id]
                    ));
      second_pending[id] = 0;
    end else begin
      int total;
      int first_beats;
      vd_log::check(!busy[id], $sformatf(
                    "%s AR: ARID %0d reused while outstanding (0x%0h)", label, id, address));
      if (other != null) begin
        vd_log::check(!other.busy[id] && !other.second_pending[id], $sformatf(
                      "%s AR: ARID %0d at 0x%0h while outstanding on %s",
                      label,
                      id,
                      address,
                      other.label
                      ));
      end
      total = beats;
      if (row_expect.exists(address)) total = row_expect[address];
      else
        vd_log::error($sformatf(
                      "%s AR: address 0x%0h is not a row any bag asked for on this port",
                      label,
                      address
                      ));
      first_beats = total;
      if (address[11:0] + 64 * total > 4096) begin
        first_beats = (4096 - address[11:0]) / 64;
        second_pending[id] = 1;
        second_address[id] = address + 64 * first_beats;
        second_beats[id] = total - first_beats;
      end
      vd_log::check(beats == first_beats, $sformatf(
                    "%s AR: 0x%0h has %0d beats, expected %0d of a %0d-beat row",
                    label,
                    address,
                    beats,
                    first_beats,
                    total
                    ));
      busy[id] = 1;
      outstanding++;
      reads_count++;
      if (outstanding > max_outstanding) max_outstanding = outstanding;
      if (cov != null)
        cov.on_row_read(id, address ^ key_tag, outstanding + (other != null ? other.outstanding : 0),
                        cycle);
      vd_log::check(outstanding <= num_reads, {label, ": more reads outstanding than NUM_READS"});
      read_row[id] = address;
      if (watch != null) watch.on_read(id, address, cycle);
      read_ar_counted[id] = counted;
      read_first_offer[id] = -1;
      read_err[id] = 0;
      read_ready[id] = cycle +
          (slow.exists(address) ? slow[address] : $urandom_range(lat_max, lat_min));
      if (window_start < 0 && address >= measure_lo && address < measure_hi) window_start = cycle;
      if (both != null) both.on_ar(port, address, cycle);
    end
    burst.address = address;
    burst.beats = beats;
    burst.sent = 0;
    burst.ready = read_ready[id] > cycle ? read_ready[id] : cycle;
    bursts[id].push_back(burst);
    if (burst.ready <= cycle) make_eligible(id, cycle);
    else wheel[burst.ready].push_back(id);
  endfunction
endclass
