// PACKED ID STREAMS UNDER LIMITS, MALFORMED RANGES, ERROR BEATS, ABORT AND RESET
// Each case states the outcome it means for its key bags, and the model must agree with it,
// so a stream built wrongly fails the case instead of testing something else.
class vd_packed_cases extends vd_test;
  string variant;
  vd_job intents_job[$];
  int intents_bag[$];
  int intents_must[$];
  int intents_kind[$];  // EVENT_* of the decoding, or -1 when the bag is not decoded
  int intents_item[$];
  string intents_name[$];

  function new(vd_env env, string variant);
    super.new(env);
    this.variant = variant;
  endfunction

  virtual function void configure();
    vd_knobs k = env.knobs;
    k.hashed_pct = 100;
    k.empty_pct = 0;
    k.oor_pct = 0;
    k.repeat_pct = 0;
    k.beats_max = 2;
    k.tables_min = 2;
    k.tables_max = 3;
    k.stream_lead_max = 0;
    k.stream_tail_max = 0;
    env.row.lat_min = 20;
    env.row.lat_max = 120;
    case (variant)
      "packed_long_broken": begin
        env.row.lat_min = env.arg("LAT", 192) - 64;
        env.row.lat_max = env.arg("LAT", 192) + 64;
        env.mem.r_lat_min = env.row.lat_min;
        env.mem.r_lat_max = env.row.lat_max;
        env.max_cycles = 1_500_000;
      end
      "packed_abort": begin
        env.row.lat_min = 300;
        env.row.lat_max = 600;
        env.mem.r_lat_min = 200;
        env.mem.r_lat_max = 400;
        env.max_cycles = 800_000;
      end
      default: env.max_cycles = 800_000;
    endcase
  endfunction

  // SHAPING
  // A job of the given samples and features with bag k of lengths[k] IDs, coded in their
  // shortest varints. The weights are drawn again for the new count, and the stream is placed
  // again by the coding.
  function vd_job shaped(int samples, int features, int lengths[$]);
    vd_job job;
    int total;
    env.knobs.samples_min = samples;
    env.knobs.samples_max = samples;
    env.knobs.features_min = features;
    env.knobs.features_max = features;
    env.knobs.packed_pct = 0;
    job = env.make_job();
    total = job.offsets[0];
    job.offsets.delete();
    job.offsets.push_back(total);
    for (int k = 0; k < job.bags(); k++) begin
      total += lengths[k%lengths.size()];
      job.offsets.push_back(total);
    end
    job.num_ids = total + $urandom_range(3, 0);
    job.ids.delete();
    job.weights.delete();
    for (int i = 0; i < job.num_ids; i++) begin
      job.ids.push_back({$urandom, $urandom});
      job.weights.push_back(byte'($urandom));
    end
    job.weights_addr = env.alloc.take(job.num_ids + 1, 1);
    job.pack_ids();
    return job;
  endfunction

  static function longint unsigned unzigzag(longint unsigned value);
    return (value >> 1) ^ (value[0] ? 64'hFFFF_FFFF_FFFF_FFFF : 64'd0);
  endfunction

  // Varints whose shortest form is exactly `size` bytes, of IDs drawn for them
  static function void sized_varints(inout byte code[$], input int count, input int size,
                                     output longint unsigned ids[$]);
    longint unsigned previous = 0;
    ids.delete();
    repeat (count) begin
      longint unsigned value;
      value = {$urandom, $urandom};
      if (size < MAX_VARINT) value = (value & ((64'd1 << (7 * size)) - 1)) | (64'd1 << (7 * size - 1));
      else value[63] = 1;
      vd_varint::append(code, value, size);
      previous = previous + unzigzag(value);
      ids.push_back(previous);
    end
  endfunction

  // Bag k coded with varints of exactly `size` bytes
  function void code_sized(vd_job job, int k, int size);
    byte code[$];
    longint unsigned list[$];
    sized_varints(code, job.offsets[k+1] - job.offsets[k], size, list);
    foreach (list[j]) job.ids[job.offsets[k]+j] = list[j];
    job.set_bag_code(k, code);
  endfunction

  // A varint whose tenth byte is `tenth`, and one more byte when that byte has bit 7 set
  static function void bad_varint(inout byte code[$], input bit [7:0] tenth);
    repeat (9) code.push_back(byte'(8'h80 | $urandom_range(127, 0)));
    code.push_back(byte'(tenth));
    if (tenth[7]) code.push_back(byte'($urandom_range(127, 0)));
  endfunction

  // Bytes first to last - 1 of bag k's own range. The stream itself cannot be copied behind a
  // step back, because the bag after the step back has already been written over it.
  static function void code_part(vd_job job, int k, int first, int last, inout byte code[$]);
    for (int i = first; i < last; i++) code.push_back(job.bag_codes[k].code[i]);
  endfunction

  // Random bytes, for ranges that are never read
  static function void junk(inout byte code[$], input int count);
    repeat (count) code.push_back(byte'($urandom));
  endfunction

  // PLACEMENT
  // The stream is moved so that its byte `index` lands at byte `lane` of a beat, or on the last
  // byte before a 4 KB line when lane is 32. Call it after the last change to the ranges.
  function void place_stream(vd_job job, int index, int lane);
    longint unsigned base;
    longint unsigned room;
    room = job.id_stream.size() + 8192 + index;
    base = env.alloc.take(room, 4096);
    if (lane >= 32) job.ids_addr = base + ((index + 4096) / 4096) * 4096 - index - 1;
    else job.ids_addr = base + 64 + lane - index % 32;
    job.ids_room = base + room - job.ids_addr;
  endfunction

  // Error response on the beat of stream byte `index`
  function void fail_byte(vd_job job, int index, bit [1:0] resp = RESP_SLVERR);
    longint unsigned block;
    block = (job.ids_addr + index) & ~64'h1F;
    env.mem.add_error_range(block, block + 32, 1, 0, resp);
  endfunction

  function void fail_pair(vd_job job, int k);
    longint unsigned block;
    block = (job.offsets_addr + 8 * k) & ~64'h1F;
    env.mem.add_error_range(block, block + 32, 1, 0, RESP_DECERR);
  endfunction

  function bit pair_failed(vd_job job, int k);
    return env.mem.range_error((job.offsets_addr + 8 * k) & ~64'h1F, 1, 0) != RESP_OKAY ||
        env.mem.range_error((job.offsets_addr + 8 * (k + 1)) & ~64'h1F, 1, 0) != RESP_OKAY;
  endfunction

  // Feature f of the job gets a table number past the job's tables
  static function void break_table(vd_job job, int f);
    job.fmap_table[f] = 8'(job.tables + 1);
  endfunction

  // INTENTS
  function void intend(string name, vd_job job, int k, int must, int kind = -1, int item = -1);
    intents_name.push_back(name);
    intents_job.push_back(job);
    intents_bag.push_back(k);
    intents_must.push_back(must);
    intents_kind.push_back(kind);
    intents_item.push_back(item);
  endfunction

  function void check_intents();
    foreach (intents_job[i]) begin
      vd_bag_result result;
      int kind;
      int item;
      result = env.sb.evaluate_bag(intents_job[i], intents_bag[i], 1);
      kind = (result.outcome == null) ? -1 : result.outcome.kind;
      item = (result.outcome == null) ? -1 : result.outcome.flagged;
      if (intents_kind[i] < 0 && kind == EVENT_NONE) kind = -1;
      vd_log::check(
          int'(result.must) == intents_must[i] && result.may == 0 && kind == intents_kind[i] &&
              item == intents_item[i],
          $sformatf(
          "%s (job %0d bag %0d): the model gives causes 0x%0h (may 0x%0h), event %0d at item %0d; the case means 0x%0h, event %0d at item %0d",
          intents_name[i],
          intents_job[i].index,
          intents_bag[i],
          result.must,
          result.may,
          kind,
          item,
          intents_must[i],
          intents_kind[i],
          intents_item[i]
          ));
    end
    vd_log::info($sformatf("%0d intents checked against the model", intents_job.size()));
  endfunction

  task run_all(vd_job jobs[$]);
    foreach (jobs[j]) begin
      env.submit(jobs[j]);
      env.doorbell();
    end
    env.wait_done();
    check_intents();
    env.final_checks();
  endtask

  localparam int GOOD = 0;
  localparam int IDS = 1 << CAUSE_BAD_IDS;
  localparam int OFFSETS = 1 << CAUSE_BAD_OFFSETS;
  localparam int LEN = 1 << CAUSE_BAD_LEN;
  localparam int TABLE = 1 << CAUSE_BAD_TABLE;
  localparam int FETCH = 1 << CAUSE_FETCH;

  // LIMITS
  // Bags of 0, 1 and 1,024 IDs, 1,024 ten-byte varints (10,240 bytes) across 1 KB bursts and a
  // 4 KB line, the last range ending at L, then the same with b[k+1] one above L; and small
  // streams at every alignment modulo 32.
  task limits_body();
    vd_job jobs[$];
    for (int variant = 0; variant < 2; variant++) begin
      vd_job job;
      job = shaped(1, 6, '{0, 1, 1024, 1024, 3, 5});
      code_sized(job, 2, 1);
      code_sized(job, 3, MAX_VARINT);
      code_sized(job, 4, 1 + variant);
      place_stream(job, job.byte_offsets[3] + 4000 + 1500 * variant, 32);
      if (variant == 1) job.byte_offsets[6] = job.id_bytes + 1;
      intend("empty bag", job, 0, GOOD);
      intend("one ID", job, 1, GOOD);
      intend("1,024 one-byte varints", job, 2, GOOD);
      intend("1,024 ten-byte varints", job, 3, GOOD);
      intend(variant == 0 ? "range ending at L" : "b[k+1] one above L", job, 5,
             variant == 0 ? GOOD : OFFSETS);
      jobs.push_back(job);
    end
    for (int lane = 0; lane < 32; lane++) begin
      vd_job job;
      job = shaped(1, 2, '{1 + lane % 3, 2 + lane % 5});
      code_sized(job, 0, 1 + lane % MAX_VARINT);
      code_sized(job, 1, 1 + (lane + 3) % MAX_VARINT);
      place_stream(job, 0, lane);
      intend($sformatf("stream at lane %0d", lane), job, 0, GOOD);
      intend($sformatf("stream at lane %0d", lane), job, 1, GOOD);
      jobs.push_back(job);
    end
    env.setup_ring(3);
    run_all(jobs);
  endtask

  // VALIDATION
  // Byte lengths of n - 1, n, 10n and 10n + 1; each cause against the later ones: BAD_TABLE with
  // BAD_IDS, BAD_OFFSETS over BAD_LEN and BAD_IDS, BAD_LEN over BAD_IDS; the pair rising in one
  // half and falling in the other, both ways; o beyond N; and an error on a pair beat over a
  // bad byte length.
  task validation_body();
    vd_job jobs[$];
    vd_job job;
    byte code[$];
    longint unsigned list[$];

    job = shaped(1, 4, '{3, 3, 3, 3});
    code.delete();
    sized_varints(code, 2, 1, list);
    job.set_bag_code(0, code);
    code_sized(job, 1, 1);
    code_sized(job, 2, MAX_VARINT);
    code.delete();
    sized_varints(code, 3, MAX_VARINT, list);
    code.push_back(8'h00);
    job.set_bag_code(3, code);
    place_stream(job, 0, $urandom_range(31));
    intend("n - 1 bytes", job, 0, IDS);
    intend("n bytes", job, 1, GOOD);
    intend("10n bytes", job, 2, GOOD);
    intend("10n + 1 bytes", job, 3, IDS);
    jobs.push_back(job);

    // Bag 0 has a bad table and one byte for two IDs. Bags 1 and 3 end before they start in b,
    // so bags 2 and 4 start on earlier bytes: bag 2 on bag 0's byte, which it writes over, and
    // bag 4 on bag 2's last varint, which it codes again. Bag 5 has 1,025 IDs and no bytes, and
    // bag 8 ends past N in o.
    job = shaped(1, 12, '{2, 2, 2, 2, 2, 1025, 2, 3, 2, 2, 2, 2});
    break_table(job, 0);
    for (int k = 1; k < 12; k++) if (k != 5) code_sized(job, k, 2);
    code = '{8'h01};
    job.set_bag_code(0, code);
    code.delete();
    job.set_bag_code(1, code, 1);
    job.set_bag_code(3, code, 1);
    code_part(job, 2, 3, 4, code);
    sized_varints(code, 1, 2, list);
    job.set_bag_code(4, code);
    code.delete();
    job.set_bag_code(5, code);
    job.offsets[9] = job.num_ids + 5;
    place_stream(job, 0, $urandom_range(31));
    intend("BAD_TABLE with BAD_IDS", job, 0, TABLE | IDS);
    intend("b falls, o rises", job, 1, OFFSETS);
    intend("after b fell", job, 2, GOOD);
    intend("b falls by one, BAD_IDS aside", job, 3, OFFSETS);
    intend("on the last varint again", job, 4, GOOD);
    intend("BAD_LEN over BAD_IDS", job, 5, LEN);
    intend("o beyond N", job, 8, OFFSETS);
    intend("o falls from beyond N, b rises", job, 9, OFFSETS);
    intend("after both", job, 10, GOOD);
    jobs.push_back(job);

    // o falls while b rises, so bag 2 has four IDs; bag 3 has 1,025 IDs and steps back over bag
    // 2's last two varints, which bag 4 codes again
    job = shaped(1, 6, '{2, 0, 3, 1025, 2, 2});
    job.offsets[2] = job.offsets[1] - 1;
    code_sized(job, 0, 1);
    code = '{8'h7F};
    job.set_bag_code(1, code);
    code_sized(job, 2, 1);
    code.delete();
    job.set_bag_code(3, code, 2);
    code_part(job, 2, 2, 4, code);
    job.set_bag_code(4, code);
    code_sized(job, 5, 1);
    place_stream(job, 0, $urandom_range(31));
    intend("o falls, b rises", job, 1, OFFSETS);
    intend("after o fell", job, 2, GOOD);
    intend("BAD_OFFSETS over BAD_LEN", job, 3, OFFSETS);
    intend("after BAD_OFFSETS over BAD_LEN", job, 4, GOOD);
    jobs.push_back(job);

    // An error response on a pair beat: FETCH wins over a bad byte length but not over BAD_TABLE,
    // and the bags it fails make a gap before the next good bag
    job = shaped(1, 16, '{2});
    for (int k = 0; k < 16; k++) code_sized(job, k, 1 + k % 3);
    fail_pair(job, 9);
    for (int k = 0; k < 16; k++) begin
      if (!pair_failed(job, k)) begin
        if (k > 0 && pair_failed(job, k - 1)) intend("after a pair beat error", job, k, GOOD);
        continue;
      end
      if (k % 2 == 0) begin
        code.delete();
        sized_varints(code, 1, 1, list);
        job.set_bag_code(k, code);
        intend("FETCH over BAD_IDS", job, k, FETCH);
      end else begin
        break_table(job, k);
        intend("BAD_TABLE over FETCH", job, k, TABLE);
      end
    end
    place_stream(job, 0, $urandom_range(31));
    jobs.push_back(job);
    env.setup_ring(3);
    env.sb.items_exact = 0;
    run_all(jobs);
  endtask

  // DECODING
  // Every malformed kind, each followed by a good bag: an 11-byte varint, tenth bytes of 0x02 and
  // 0xFF, a range cut inside a varint in the middle of the stream (the next bag starts with the
  // tail), one varint fewer and one more than n, a stray byte, ten ten-byte varints filling a
  // bag of 10 exactly, and a last range cut inside a varint at the end of the stream.
  task decode_body();
    vd_job jobs[$];
    for (int variant = 0; variant < 2; variant++) begin
      vd_job job;
      byte code[$];
      longint unsigned list[$];
      int cut;
      job = shaped(1, 20, '{3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 10, 2, 3, 2, 4, 3});
      for (int k = 0; k < 20; k++) code_sized(job, k, 1 + k % 4);

      // 11 bytes, tenth bytes 0x02 and 0xFF
      code.delete();
      sized_varints(code, 1, 2, list);
      bad_varint(code, 8'h80);
      sized_varints(code, 1, 1, list);
      job.set_bag_code(0, code);
      code.delete();
      bad_varint(code, 8'h02);
      sized_varints(code, 2, 1, list);
      job.set_bag_code(2, code);
      code.delete();
      sized_varints(code, 2, 1, list);
      bad_varint(code, 8'hFF);
      job.set_bag_code(4, code);

      // cut inside a varint, the tail starting bag 7
      cut = 3 + variant;
      code.delete();
      sized_varints(code, 2, 2, list);
      sized_varints(code, 1, 8, list);
      job.set_bag_code(6, code, cut);
      code.delete();
      code_part(job, 6, job.bag_codes[6].code.size() - cut, job.bag_codes[6].code.size(), code);
      sized_varints(code, 1, 3, list);
      job.set_bag_code(7, code);

      // fewer, more, a stray byte
      code.delete();
      sized_varints(code, 2, 2, list);
      job.set_bag_code(8, code);
      code.delete();
      sized_varints(code, 4, 1, list);
      job.set_bag_code(10, code);
      code.delete();
      sized_varints(code, 3, 3, list);
      code.push_back(8'h05);
      job.set_bag_code(12, code);

      // ten ten-byte varints, and the last range cut inside its last varint
      code_sized(job, 14, MAX_VARINT);
      code.delete();
      sized_varints(code, 2, 2, list);
      sized_varints(code, 1, 6, list);
      job.set_bag_code(19, code, 2);
      if (variant == 0) begin
        void'(job.id_stream.pop_back());
        void'(job.id_stream.pop_back());
        job.id_bytes = job.id_stream.size();
      end
      place_stream(job, job.byte_offsets[15] - 1, variant == 0 ? 31 : 14);
      intend("11-byte varint", job, 0, IDS, EVENT_ELEVEN, 1);
      intend("tenth byte 0x02", job, 2, IDS, EVENT_TENTH, 0);
      intend("tenth byte 0xFF", job, 4, IDS, EVENT_ELEVEN, 2);
      intend("cut inside a varint", job, 6, IDS, EVENT_CUT_INSIDE, 2);
      intend("starting on the tail", job, 7, GOOD);
      intend("one varint fewer", job, 8, IDS, EVENT_MISSING, 2);
      intend("one varint more", job, 10, IDS, EVENT_LEFTOVER, 2);
      intend("a stray byte", job, 12, IDS, EVENT_LEFTOVER, 2);
      intend("ten ten-byte varints", job, 14, GOOD);
      intend("after ten ten-byte varints", job, 15, GOOD);
      intend(variant == 0 ? "cut at the stream end" : "cut before the stream end", job, 19, IDS,
             EVENT_CUT_INSIDE, 2);
      for (int k = 1; k < 19; k += 2) if (k != 7) intend("after a malformed range", job, k, GOOD);
      jobs.push_back(job);
    end

    // A bag of two IDs whose range is 0x80 0x80, ending in the last byte of the last beat any
    // range needs, at the end of the stream
    begin
      vd_job job;
      byte code[$];
      job = shaped(1, 3, '{5, 3, 2});
      code_sized(job, 0, 2);
      code_sized(job, 1, 1);
      code = '{8'h80, 8'h80};
      job.set_bag_code(2, code);
      place_stream(job, job.id_stream.size() - 1, 31);
      intend("0x80 0x80 at the end of the stream", job, 2, IDS, EVENT_CUT_INSIDE, 0);
      jobs.push_back(job);
    end
    env.setup_ring(3);
    run_all(jobs);
  endtask

  // GAPS AND STEPS BACK (V2)
  // Bag 0 in bytes 0 and 1, bag 1 of one ID in bytes 2 to 13 (BAD_IDS), bag 2 in byte 14. Bag 3
  // has twenty five-byte varints, bag 4 steps back to bag 3's second varint, beats before the
  // last beat read, and bag 5 decodes three of them. Bag 6 steps back inside the last beat read
  // for bag 5, and bag 7 decodes one varint there. Bag 8 covers the rest of bag 3's bytes with
  // no IDs (BAD_IDS), and 16 bags of one ten-byte varint follow. A second job puts a bad table,
  // BAD_LEN and BAD_IDS between good bags, and random jobs every validation cause and steps
  // back.
  task gaps_body();
    vd_job jobs[$];
    vd_job job;
    byte code[$];
    longint unsigned list[$];
    int lengths[$];
    lengths = '{2, 1, 1, 20, 0, 3, 0, 1, 0};
    repeat (16) lengths.push_back(1);
    job = shaped(1, 25, lengths);
    code_sized(job, 0, 1);
    code.delete();
    sized_varints(code, 1, MAX_VARINT, list);
    sized_varints(code, 2, 1, list);
    job.set_bag_code(1, code);
    code_sized(job, 2, 1);
    code_sized(job, 3, 5);
    code.delete();
    job.set_bag_code(4, code, 95);
    code_part(job, 3, 5, 20, code);
    job.set_bag_code(5, code);
    code.delete();
    job.set_bag_code(6, code, 5);
    code_part(job, 3, 15, 20, code);
    job.set_bag_code(7, code);
    code.delete();
    code_part(job, 3, 20, 100, code);
    job.set_bag_code(8, code);
    for (int k = 9; k < 25; k++) code_sized(job, k, MAX_VARINT);
    place_stream(job, job.byte_offsets[3], 0);
    intend("bytes 0 and 1", job, 0, GOOD);
    intend("bytes 2 to 13 for one ID", job, 1, IDS);
    intend("byte 14", job, 2, GOOD);
    intend("twenty five-byte varints", job, 3, GOOD);
    intend("step back", job, 4, OFFSETS);
    intend("after a step back", job, 5, GOOD);
    intend("step back inside the last beat", job, 6, OFFSETS);
    intend("after a step back inside the last beat", job, 7, GOOD);
    intend("no IDs in 80 bytes", job, 8, IDS);
    for (int k = 9; k < 25; k++) intend("one ten-byte varint", job, k, GOOD);
    jobs.push_back(job);

    job = shaped(1, 9, '{3, 2, 3, 1025, 3, 2, 3, 2, 3});
    for (int k = 0; k < 9; k++) if (k != 3) code_sized(job, k, 1 + k % 3);
    break_table(job, 1);
    break_table(job, 7);
    code.delete();
    junk(code, 7);
    job.set_bag_code(1, code);
    code.delete();
    junk(code, 5);
    job.set_bag_code(3, code);
    code.delete();
    junk(code, 25);
    job.set_bag_code(5, code);
    code.delete();
    junk(code, 30);
    job.set_bag_code(7, code);
    place_stream(job, 0, $urandom_range(31));
    for (int k = 0; k < 9; k += 2) intend("between gaps", job, k, GOOD);
    intend("bad table", job, 1, TABLE);
    intend("1,025 IDs", job, 3, LEN);
    intend("25 bytes for two IDs", job, 5, IDS);
    intend("bad table and 30 bytes for two IDs", job, 7, TABLE | IDS);
    jobs.push_back(job);

    // random jobs with gaps behind bad tables, BAD_OFFSETS, BAD_LEN and junk ranges, and steps
    // back, the last with runs of one-ID bags of ten-byte varints
    env.knobs.bad_table_num_pct = 8;
    env.knobs.malformed_pm = 60;
    env.knobs.range_gap_pct = 30;
    env.knobs.range_back_pct = 15;
    env.knobs.overlong_pct = 30;
    env.knobs.packed_pct = 100;
    env.knobs.samples_min = 6;
    env.knobs.samples_max = 6;
    env.knobs.features_min = 6;
    env.knobs.features_max = 8;
    for (int j = 0; j < 4; j++) begin
      env.knobs.len_min = 1;
      env.knobs.len_max = (j == 3) ? 1 : 12;
      env.knobs.varint_lengths = (j == 3) ? 1 << MAX_VARINT : 0;
      jobs.push_back(env.make_job());
    end
    env.setup_ring(3);
    run_all(jobs);
    count_gaps(jobs);
  endtask

  // Good bags after each kind of gap, and after a step back
  function void count_gaps(vd_job jobs[$]);
    int after[string];
    foreach (jobs[j]) begin
      vd_job job = jobs[j];
      int previous_end;
      string reason;
      previous_end = -1;
      reason = "";
      if (!job.evaluated) continue;
      for (int k = 0; k < job.bags(); k++) begin
        bit [31:0] word = job.status_words[k];
        if (word[NUM_CAUSES-1:0] != 0 && reason == "") begin
          if (word[CAUSE_BAD_TABLE]) reason = "BAD_TABLE";
          else if (word[CAUSE_BAD_OFFSETS]) reason = "BAD_OFFSETS";
          else if (word[CAUSE_BAD_LEN]) reason = "BAD_LEN";
          else if (job.packed_bounds(k) == CAUSE_BAD_IDS) reason = "BAD_IDS";
        end
        if (word[NUM_CAUSES-1:0] == 0 && job.offsets[k+1] > job.offsets[k]) begin
          if (previous_end >= 0 && job.byte_offsets[k] < previous_end) reason = "step back";
          if (previous_end >= 0 && job.byte_offsets[k] != previous_end && reason != "") begin
            after[reason] = after.exists(reason) ? after[reason] + 1 : 1;
          end
          previous_end = job.byte_offsets[k+1];
          reason = "";
        end
      end
    end
    foreach (after[reason]) vd_log::info($sformatf("good bags after %s: %0d", reason, after[reason]));
    vd_log::check(after.exists("step back"), "no good bag after a step back");
    vd_log::check(after.exists("BAD_IDS"), "no good bag after a BAD_IDS gap");
    vd_log::check(after.exists("BAD_OFFSETS"), "no good bag after a BAD_OFFSETS gap");
    vd_log::check(after.exists("BAD_TABLE"), "no good bag after a BAD_TABLE gap");
    vd_log::check(after.exists("BAD_LEN"), "no good bag after a BAD_LEN gap");
  endfunction

  // ERROR RESPONSES ON ID BEATS (V3)
  // Bag 1 holds 0x02 and one or two more bytes, or a varint whose tenth byte is 0x02, placed
  // on a beat boundary. The error beat is before the break, at it, after it, or holds only
  // leftover bytes. Bag 0 ends in the beat before bag 1's break and bag 2 starts in the beat
  // after, so a failed beat there is shared by two bags.
  task stream_err_body();
    vd_job jobs[$];
    for (int variant = 0; variant < 8; variant++) begin
      vd_job job;
      byte code[$];
      longint unsigned list[$];
      int index;
      job = shaped(1, 3, '{2, variant < 4 ? 1 : 2, 2});
      code_sized(job, 0, 1);
      code.delete();
      case (variant)
        0, 1, 2: begin
          code = '{8'h02, byte'($urandom)};
          index = 0;
        end
        3: begin
          code = '{8'h02, byte'($urandom), byte'($urandom)};
          index = 1;
        end
        default: begin
          sized_varints(code, 1, 1, list);
          bad_varint(code, 8'h02);
          index = (variant == 7) ? 10 : 9;
        end
      endcase
      job.set_bag_code(1, code);
      code_sized(job, 2, 1);
      if (variant == 2) job.tbl[job.fmap_table[1]].mode = MODE_WEIGHTED;
      index += job.byte_offsets[1];
      place_stream(job, index, 31);
      case (variant)
        0: begin
          fail_byte(job, job.byte_offsets[1]);
          intend("error before the break, bag 0 sharing it", job, 0, FETCH, EVENT_ERROR_BEAT, 0);
          intend("error before the break", job, 1, FETCH, EVENT_ERROR_BEAT, 0);
          intend("after an error before the break", job, 2, GOOD);
        end
        1: begin
          fail_byte(job, index + 1);
          intend("before an error at the break", job, 0, GOOD);
          intend("error at the break, on leftover bytes only", job, 1, FETCH, EVENT_ERROR_BEAT, 0);
          intend("error at the break, bag 2 sharing it", job, 2, FETCH, EVENT_ERROR_BEAT, 0);
        end
        2: begin
          env.mem.add_error_range((job.weights_addr + job.offsets[1]) & ~64'h1F,
                                  ((job.weights_addr + job.offsets[1]) & ~64'h1F) + 32, 1, 0);
          intend("leftover byte and a failed weight", job, 1, IDS | FETCH, EVENT_LEFTOVER, 0);
        end
        3: begin
          fail_byte(job, index + 1);
          intend("error after the break", job, 1, IDS, EVENT_LEFTOVER, 0);
          intend("after an error after the break", job, 2, FETCH, EVENT_ERROR_BEAT, 0);
        end
        4: begin
          fail_byte(job, job.byte_offsets[1]);
          intend("tenth byte, error before the break", job, 1, FETCH, EVENT_ERROR_BEAT, 0);
        end
        5: begin
          fail_byte(job, index + 1, RESP_DECERR);
          intend("tenth byte, error at the break", job, 1, FETCH, EVENT_ERROR_BEAT, 1);
        end
        6: begin
          intend("tenth byte, no error", job, 1, IDS, EVENT_TENTH, 1);
          intend("after the tenth byte, sharing its beat", job, 2, GOOD);
        end
        default: begin
          fail_byte(job, index + 1);
          intend("tenth byte, error after the break", job, 1, IDS, EVENT_TENTH, 1);
          intend("tenth byte, bag 2 on the failed beat", job, 2, FETCH, EVENT_ERROR_BEAT, 0);
        end
      endcase
      jobs.push_back(job);
    end
    env.setup_ring(3);
    env.sb.items_exact = 0;
    run_all(jobs);
  endtask

  // A BROKEN LONG BAG (V4)
  // A bag of 1,024 ten-byte varints broken at its first, by a tenth byte of 0x02 or an eleventh
  // byte, between good bags; the oldest-bag bound is checked throughout.
  task long_broken_body();
    vd_job jobs[$];
    for (int variant = 0; variant < 2; variant++) begin
      vd_job job;
      byte code[$];
      longint unsigned list[$];
      job = shaped(2, 4, '{20, 1024, 20, 12});
      code_sized(job, 0, 3);
      code_sized(job, 2, 2);
      code_sized(job, 3, MAX_VARINT);
      code_sized(job, 4, 1);
      code.delete();
      bad_varint(code, variant == 0 ? 8'h02 : 8'h80);
      sized_varints(code, 1023, variant == 0 ? MAX_VARINT : 9, list);
      job.set_bag_code(1, code);
      code_sized(job, 5, MAX_VARINT);
      code_sized(job, 6, 4);
      code_sized(job, 7, 1);
      place_stream(job, 0, $urandom_range(31));
      intend("1,024 varints broken at the first", job, 1, IDS,
             variant == 0 ? EVENT_TENTH : EVENT_ELEVEN, 0);
      intend("after the broken bag", job, 2, GOOD);
      intend("1,024 ten-byte varints", job, 5, GOOD);
      jobs.push_back(job);
    end
    env.setup_ring(3);
    run_all(jobs);
  endtask

  // ABORT IN MID-DECODE
  // Two jobs of 1,024-ID bags of ten-byte varints; the abort comes while the ID stream has
  // delivered part of the first range, then a packed job must come out exact.
  task abort_body();
    vd_job next;
    longint start;
    longint beats;
    env.setup_ring(3);
    for (int j = 0; j < 2; j++) begin
      vd_job job;
      job = shaped(2, 3, '{1024, 700, 1024});
      for (int k = 0; k < job.bags(); k++) code_sized(job, k, MAX_VARINT);
      place_stream(job, 0, $urandom_range(31));
      env.submit(job);
    end
    beats = env.mem.stream_beats[STREAM_IDS];
    env.doorbell();
    start = env.cycle;
    while (env.mem.stream_beats[STREAM_IDS] - beats < 40 + $urandom_range(120) &&
           env.cycle - start < 100_000)
      @(posedge env.vif.clk);
    vd_log::info($sformatf("abort after %0d ID stream beats", env.mem.stream_beats[STREAM_IDS] -
                                                                beats));
    abort_and_wait();
    begin
      int aborted = 0;
      foreach (env.sb.jobs[j]) begin
        vd_job job = env.sb.jobs[j];
        if (job.record_seen && !job.record_err &&
            env.mem.read32((job.record_addr & ~64'h1F) + 4) [7:0] == RESULT_ABORTED)
          aborted++;
      end
      vd_log::check(aborted != 0, "no job recorded ABORTED");
    end
    env.row.lat_min = 20;
    env.row.lat_max = 80;
    enable();
    next = shaped(2, 3, '{40, 1, 300});
    code_sized(next, 1, MAX_VARINT);
    code_sized(next, 4, 7);
    place_stream(next, 0, $urandom_range(31));
    env.submit(next);
    env.doorbell();
    env.wait_done();
    env.final_checks();
    vd_log::check(next.evaluated, "the job after the abort was not checked bag by bag");
  endtask

  virtual task body();
    case (variant)
      "packed_limits": limits_body();
      "packed_validation": validation_body();
      "packed_decode": decode_body();
      "packed_gaps": gaps_body();
      "packed_stream_err": stream_err_body();
      "packed_long_broken": long_broken_body();
      "packed_abort": abort_body();
      default: vd_log::error({"no packed case ", variant});
    endcase
  endtask
endclass

// RESET IN MID-DECODE
// A reset of one edge while the ID stream delivers a range of 1,024 ten-byte varints, then a
// job on a new ring
class vd_test_packed_reset extends vd_reset_test;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.knobs.hashed_pct = 100;
    env.knobs.oor_pct = 0;
    env.knobs.samples_min = 2;
    env.knobs.samples_max = 2;
    env.knobs.features_min = 3;
    env.knobs.features_max = 3;
    env.knobs.len_min = 300;
    env.knobs.len_max = 1024;
    env.knobs.empty_pct = 0;
    env.knobs.packed_pct = 100;
    env.knobs.varint_lengths = 1 << MAX_VARINT;
    env.row.lat_min = 100;
    env.row.lat_max = 300;
    env.mem.r_lat_min = 100;
    env.mem.r_lat_max = 200;
  endfunction

  virtual task body();
    vd_row_fence fence;
    longint beats;
    longint start;
    env.setup_ring(3);
    for (int j = 0; j < 2; j++) env.submit(env.make_job());
    beats = env.mem.stream_beats[STREAM_IDS];
    env.doorbell();
    start = env.cycle;
    while (env.mem.stream_beats[STREAM_IDS] - beats < 30 + $urandom_range(60) &&
           env.cycle - start < 100_000)
      @(posedge env.vif.clk);
    vd_log::check(env.mem.stream_beats[STREAM_IDS] != beats, "no ID stream beat before the reset");
    fence = new(env.row.row_expect);
    pulse(1);
    check_first_cycle();
    check_quiet_run();

    env.row.watch = fence;
    env.knobs.len_min = 1;
    env.knobs.len_max = 40;
    env.knobs.varint_lengths = 0;
    env.knobs.overlong_pct = 30;
    run_and_check(2, 3);
  endtask
endclass

// PACKED ERROR WORKLOAD
// The error workload on packed jobs: 1% malformed bags, half of them malformed varints, 1% of
// row reads and of ID and weight beats answered with an error, and an abort under traffic
class vd_test_packed_error_workload extends vd_test_error_workload;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    env.knobs.packed_pct = 100;
    env.knobs.malformed_pm = 5;
    env.knobs.overlong_pct = 20;
    env.knobs.wide_delta_pct = 5;
    env.knobs.range_back_pct = 2;
    env.knobs.range_gap_pct = 2;
    env.mem.r_err_ppm = 10_000;
  endfunction

  // One in 200 bags of good bounds gets a malformed range of its own count
  function void malform(vd_job job, ref int malformed);
    for (int k = 0; k < job.bags(); k++) begin
      byte code[$];
      longint unsigned list[$];
      int count;
      if (!job.bounds_ok(k) || $urandom_range(199) != 0) continue;
      if (k > 0 && job.bag_codes[k-1].back != 0) continue;
      if (job.bag_codes[k].back != 0) continue;
      count = job.offsets[k+1] - job.offsets[k];
      if (count == 0) continue;
      case ($urandom_range(4))
        0: begin
          vd_packed_cases::sized_varints(code, count - 1, 2, list);
          vd_packed_cases::bad_varint(code, 8'h02);
        end
        1: begin
          vd_packed_cases::bad_varint(code, 8'h80);
          vd_packed_cases::sized_varints(code, count - 1, 1, list);
        end
        2: begin
          vd_packed_cases::sized_varints(code, count, 3, list);
          void'(code.pop_back());
        end
        3: vd_packed_cases::sized_varints(code, count + 1, 1, list);
        default: begin
          vd_packed_cases::sized_varints(code, count, 2, list);
          code.push_back(8'h00);
        end
      endcase
      job.set_bag_code(k, code);
      malformed++;
    end
  endfunction

  virtual task body();
    longint unsigned rows[$];
    int malformed;
    env.sb.items_exact = 0;
    env.setup_ring(3);
    for (int j = 0; j < 6; j++) begin
      vd_job job;
      job = env.make_job();
      malform(job, malformed);
      env.submit(job);
    end
    foreach (env.row.row_expect[address]) rows.push_back(address);
    foreach (rows[i]) if ($urandom_range(199) == 0) env.row.poison[rows[i]] = RESP_SLVERR;
    env.doorbell();
    while (env.sb.finished_count() < 4) env.wait_cycles(64);
    abort_and_wait();
    enable();
    env.wait_done();
    env.final_checks();
    vd_log::info($sformatf("%0d malformed ranges", malformed));
    vd_log::check(malformed != 0, "no malformed range");
    vd_log::check(env.sb.cause_count[CAUSE_BAD_IDS] != 0, "no BAD_IDS bag");
    vd_log::check(env.sb.cause_count[CAUSE_FETCH] != 0, "no FETCH bag");
    vd_log::check(env.sb.cause_count[CAUSE_ROW_ERR] != 0, "no ROW_ERR bag");
  endtask
endclass

function vd_test make_packed_err_test(string name, vd_env env);
  vd_packed_cases cases;
  vd_test_packed_reset reset;
  vd_test_packed_error_workload workload;
  case (name)
    "packed_reset": begin
      reset = new(env);
      return reset;
    end
    "packed_error_workload": begin
      workload = new(env);
      return workload;
    end
    default: begin
      cases = new(env, name);
      return cases;
    end
  endcase
endfunction
