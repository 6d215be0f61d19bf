// FUNCTIONAL COVERAGE
// A bag between its header and its retirement, as the top-level checker sees it
class vd_cover_bag;
  vd_job job;
  int k;
  int want[longint unsigned];  // row address to requests of the bag
endclass

class vd_cover;
  int num_slots;
  int num_reads;
  int cache_kb;
  int tile_dim;

  // TABLE OF A BAG
  int mode;
  int beats;
  int hashed;
  int policy;
  int format;
  int format_rows;  // format * 8 + R - 1, the formats' legal row sizes

  covergroup cg_table;
    cp_mode: coverpoint mode {
      bins sum = {MODE_SUM};
      bins weighted = {MODE_WEIGHTED};
      bins mean = {MODE_MEAN};
      bins max = {MODE_MAX};
    }
    cp_rows: coverpoint beats {
      bins r1 = {1};
      bins r2 = {2};
      bins r3 = {3};
      bins r4 = {4};
      bins r5 = {5};
      bins r6 = {6};
      bins r7 = {7};
      bins r8 = {8};
    }
    cp_index: coverpoint hashed {bins direct = {0}; bins hashed = {1};}
    cp_policy: coverpoint policy {
      bins zero_row = {POLICY_ZERO}; bins clamp = {POLICY_CLAMP}; bins error = {POLICY_ERROR};
    }
    cp_format: coverpoint format {
      bins int8 = {FMT_INT8}; bins int4 = {FMT_INT4}; bins int8_rw = {FMT_INT8_RW};
      bins int4_rw = {FMT_INT4_RW};
    }
    cp_format_rows: coverpoint format_rows {
      bins int8_r[] = {[0 : 7]};
      bins int4_r[] = {[8 : 11]};
      bins int8_rw_r[] = {[16 : 23]};
      bins int4_rw_r[] = {[24 : 27]};
    }
    x_table: cross cp_mode, cp_rows, cp_index, cp_policy;
    x_format: cross cp_format, cp_mode, cp_index, cp_policy;
  endgroup

  // ROW FORMATS OF A GOOD BAG
  int int4_passes;  // pool passes of each row of an INT4 format, 2R
  int realign;  // 1, 2 for h = 4 in one output word or carried from the next; 3, 4 for h = 8
  int elems_kind;  // Df 0, Df = C, Df = 1, Df from 2 to C - 1
  int clamp_kind;  // a term clamped high, low, or by the weight
  int qparam_kind;  // ROW_QPARAM alone, or with another cause

  covergroup cg_format;
    cp_int4_passes: coverpoint int4_passes {
      bins passes_2 = {2}; bins passes_4 = {4}; bins passes_6 = {6}; bins passes_8 = {8};
    }
    cp_realign: coverpoint realign {
      bins h4_one_word = {1}; bins h4_carry = {2}; bins h8_one_word = {3}; bins h8_carry = {4};
    }
    cp_elems: coverpoint elems_kind {
      bins capacity_by_zero = {1}; bins capacity_given = {2}; bins one = {3};
      bins below_capacity = {4};
    }
  endgroup

  covergroup cg_clamp;
    cp_clamp: coverpoint clamp_kind {bins high = {1}; bins low = {2}; bins weighted = {3};}
  endgroup

  covergroup cg_qparam;
    cp_qparam: coverpoint qparam_kind {bins alone = {1}; bins with_other_causes = {2};}
  endgroup

  // PACKED ID STREAMS
  // Varint lengths of good bags, 11 for a tenth byte of 0x01, and the BAD_IDS kinds. Each
  // sample leaves the other point at 0, outside its bins.
  int varint_length;
  int bad_ids_kind;  // 1 and 2 in validation, EVENT_* + 1 in decoding

  covergroup cg_packed;
    cp_varint_length: coverpoint varint_length {
      bins bytes_1 = {1};
      bins bytes_2 = {2};
      bins bytes_3 = {3};
      bins bytes_4 = {4};
      bins bytes_5 = {5};
      bins bytes_6 = {6};
      bins bytes_7 = {7};
      bins bytes_8 = {8};
      bins bytes_9 = {9};
      bins bytes_10 = {10};
      bins tenth_byte_one = {11};
    }
    cp_bad_ids: coverpoint bad_ids_kind {
      bins range_below_n = {1};
      bins range_above_10n = {2};
      bins tenth_byte_above_one = {EVENT_TENTH + 1};
      bins varint_of_11_bytes = {EVENT_ELEVEN + 1};
      bins range_ends_inside = {EVENT_CUT_INSIDE + 1};
      bins varint_missing = {EVENT_MISSING + 1};
      bins byte_left_over = {EVENT_LEFTOVER + 1};
    }
  endgroup

  // ROW PORTS
  // The place of a good bag's table, or 4 plus the place of a BAD_TABLE bag whose table breaks
  // no rule but its place, and the port-1 offset of a job that reads port 1
  int place_kind;
  int row1_kind;  // 0 zero, 1 nonzero, 2 within 255 of 2^32 - 1

  covergroup cg_place;
    cp_place: coverpoint place_kind {
      bins port0 = {PLACE_PORT0};
      bins port1 = {PLACE_PORT1};
      bins striped = {PLACE_STRIPED};
      bins bad_place3 = {4 + PLACE_BAD};
      bins one_port_port1 = {4 + PLACE_PORT1};
      bins one_port_striped = {4 + PLACE_STRIPED};
    }
  endgroup

  covergroup cg_row1;
    cp_offset: coverpoint row1_kind {bins zero = {0}; bins nonzero = {1}; bins near_top = {2};}
  endgroup

  // BAG LENGTH, CAUSES AND RESULTS
  int bag_length;
  int cause;
  int result;

  covergroup cg_bag_length;
    cp_length: coverpoint bag_length {
      bins zero = {0};
      bins one = {1};
      bins short_2_19 = {[2 : 19]};
      bins pool_20_32 = {[20 : 32]};
      bins long_33_1023 = {[33 : 1023]};
      bins max_1024 = {1024};
    }
  endgroup

  covergroup cg_status;
    cp_cause: coverpoint cause {
      bins bad_len = {CAUSE_BAD_LEN};
      bins bad_offsets = {CAUSE_BAD_OFFSETS};
      bins bad_table = {CAUSE_BAD_TABLE};
      bins range = {CAUSE_RANGE};
      bins fetch = {CAUSE_FETCH};
      bins row_err = {CAUSE_ROW_ERR};
      bins row_timeout = {CAUSE_ROW_TIMEOUT};
      bins row_qparam = {CAUSE_ROW_QPARAM};
      bins bad_ids = {CAUSE_BAD_IDS};
    }
  endgroup

  covergroup cg_result;
    cp_result: coverpoint result {
      bins ok = {RESULT_OK};
      bins bags_bad = {RESULT_BAGS_BAD};
      bins bad_desc = {RESULT_BAD_DESC};
      bins desc_fetch = {RESULT_DESC_FETCH};
      bins write_err = {RESULT_WRITE_ERR};
      bins aborted = {RESULT_ABORTED};
    }
  endgroup

  // ROW READS
  int read_resp;  // 0 OKAY, 1 SLVERR, 2 DECERR
  int read_merged;
  int reads_level;
  int slots_level;
  int requesters;

  covergroup cg_row_read;
    cp_resp: coverpoint read_resp {bins okay = {0}; bins slverr = {1}; bins decerr = {2};}
    cp_merged: coverpoint read_merged {bins one_bag = {0}; bins merged = {1};}
    x_resp_merged: cross cp_resp, cp_merged;
  endgroup

  // Levels are relative to the parameters: 1, below half, half to one short of full, full
  covergroup cg_reads_outstanding;
    cp_reads: coverpoint reads_level {
      bins one = {1}; bins below_half = {2}; bins half_to_full = {3}; bins full = {4};
    }
  endgroup

  covergroup cg_bags_in_flight;
    cp_bags: coverpoint slots_level {
      bins one = {1}; bins below_half = {2}; bins half_to_full = {3}; bins full = {4};
    }
  endgroup

  covergroup cg_fanout;
    cp_requesters: coverpoint requesters {
      bins one = {1};
      bins few_2_7 = {[2 : 7]};
      bins many_8_31 = {[8 : 31]};
      bins limit_32 = {MAX_FANOUT};
    }
  endgroup

  // CACHE
  // Bins 1 to 3 hit and 4 to 6 miss, by one way, some ways and all ways. Bin 7 is a table
  // without a mask.
  int cache_code;

  covergroup cg_cache;
    cp_outcome_mask: coverpoint cache_code {
      bins hit_one_way = {1};
      bins hit_some_ways = {2};
      bins hit_all_ways = {3};
      bins miss_one_way = {4};
      bins miss_some_ways = {5};
      bins miss_all_ways = {6};
      bins no_lookup_mask_none = {7};
    }
  endgroup

  // INTERACTION
  int inter_diag;
  int inter_int32;
  int inter_proj;  // 0 none, 1 P a multiple of TILE_DIM, 2 not
  int inter_rows;

  covergroup cg_inter;
    cp_diag: coverpoint inter_diag {bins without_diag = {0}; bins with_diag = {1};}
    cp_output: coverpoint inter_int32 {bins int8 = {0}; bins int32 = {1};}
    cp_proj: coverpoint inter_proj {
      bins no_proj = {0}; bins p_multiple_of_tile = {1}; bins p_not_multiple = {2};
    }
    cp_rows: coverpoint inter_rows {bins rows_2 = {2}; bins rows_17 = {17}; bins rows_32 = {32};}
    x_diag_output: cross cp_diag, cp_output;
    x_output_proj: cross cp_output, cp_proj;
  endgroup

  // SATURATION
  int emb_sat;  // 0 none, 1 some lanes, 2 every lane
  int inter_sat;

  covergroup cg_emb_sat;
    cp_emb_sat: coverpoint emb_sat {bins none = {0}; bins some_lanes = {1}; bins all_lanes = {2};}
  endgroup

  covergroup cg_inter_sat;
    cp_inter_sat: coverpoint inter_sat {
      bins none = {0}; bins some_values = {1}; bins all_values = {2};
    }
  endgroup

  // ABORT AND INTERRUPTS
  int abort_reads;
  int abort_late;
  int coalesce;  // 0 by count, 1 by timer

  covergroup cg_abort;
    cp_reads_at_abort: coverpoint abort_reads {
      bins below_200 = {[0 : 199]}; bins from_200 = {[200 : 256]};
    }
    cp_late_returns: coverpoint abort_late {bins none = {0}; bins late_returns = {1};}
  endgroup

  covergroup cg_irq;
    cp_coalesce: coverpoint coalesce {bins by_count = {0}; bins by_timer = {1};}
  endgroup

  // CORNER CASES
  // Each is sampled with 1 when the case is reached
  int corner_hot_row;
  int corner_merged_error;
  int corner_bag_extremes;
  int corner_abort_full;
  int corner_evict_race;

  covergroup cg_corner_hot_row;
    cp_reached: coverpoint corner_hot_row {bins bags_32_and_repeat = {1};}
  endgroup
  covergroup cg_corner_merged_error;
    cp_reached: coverpoint corner_merged_error {bins error_on_merged_read = {1};}
  endgroup
  covergroup cg_corner_bag_extremes;
    cp_reached: coverpoint corner_bag_extremes {bins zero_and_1024_in_job = {1};}
  endgroup
  covergroup cg_corner_abort_full;
    cp_reached: coverpoint corner_abort_full {bins full_reads_late_returns = {1};}
  endgroup
  covergroup cg_corner_evict_race;
    cp_reached: coverpoint corner_evict_race {bins hits_and_evictions_one_set = {1};}
  endgroup

  // MONITOR STATE
  vd_cover_bag bags[longint unsigned];  // bags in flight by embedding address
  int wanting[longint unsigned];  // bags in flight that want a row
  int checker_bags;  // headers less retirements, as the checker counts them
  longint headers;
  longint unknown_headers;  // headers whose embedding address names no bag of a job in flight
  int read_bags[256];  // bags that wanted the row of a read while it was outstanding
  int read_err[256];
  longint unsigned read_address[256];
  bit read_open[256];
  int reads_of_row[longint unsigned];
  longint good_requests[longint unsigned];  // requests of good bags on rows no lookup serves
  bit looked_up[longint unsigned];  // table regions with a lookup
  int region_kind[longint unsigned];  // mask kind of a table region, -1 when mixed
  bit error_merged_seen;
  longint abort_cycle = -1;
  int abort_outstanding;
  int late_beats;
  longint completions;
  longint completions_at_rise;
  longint first_completion = -1;
  vd_scoreboard sb;

  function new(int num_slots, int num_reads, int cache_kb, int tile_dim);
    this.num_slots = num_slots;
    this.num_reads = num_reads;
    this.cache_kb = cache_kb;
    this.tile_dim = tile_dim;
    cg_table = new();
    cg_format = new();
    cg_clamp = new();
    cg_qparam = new();
    cg_packed = new();
    cg_bag_length = new();
    cg_status = new();
    cg_result = new();
    cg_row_read = new();
    cg_reads_outstanding = new();
    cg_bags_in_flight = new();
    cg_fanout = new();
    cg_cache = new();
    cg_inter = new();
    cg_emb_sat = new();
    cg_inter_sat = new();
    cg_abort = new();
    cg_irq = new();
    cg_corner_hot_row = new();
    cg_corner_merged_error = new();
    cg_corner_bag_extremes = new();
    cg_corner_abort_full = new();
    cg_corner_evict_race = new();
    cg_place = new();
    cg_row1 = new();
  endfunction

  // BIN NAMES FOR THE LOG
  // The simulator without coverage counting gets each sampled bin by name in its log
  int unsigned bin_hits[string];

  function void note(string group, string point, string bin);
    string name;
    name = {group, ".", point, ".", bin};
    if (bin_hits.exists(name)) bin_hits[name]++;
    else bin_hits[name] = 1;
  endfunction

  static function string pick(int value, string names[$]);
    if (value < 0 || value >= names.size()) return "none";
    return names[value];
  endfunction

  static function string length_bin(int length);
    if (length == 0) return "zero";
    if (length == 1) return "one";
    if (length < 20) return "short_2_19";
    if (length <= 32) return "pool_20_32";
    if (length < MAX_BAG) return "long_33_1023";
    return "max_1024";
  endfunction

  static function string requesters_bin(int value);
    if (value == 1) return "one";
    if (value < 8) return "few_2_7";
    if (value < 32) return "many_8_31";
    return "limit_32";
  endfunction

  static function int level(int value, int full);
    if (value <= 0) return 0;
    if (value == 1) return 1;
    if (value >= full) return 4;
    if (value < full / 2) return 2;
    return 3;
  endfunction

  static function int mask_kind(bit [3:0] mask);
    case ($countones(
        mask
    ))
      0: return 0;
      1: return 1;
      4: return 3;
      default: return 2;
    endcase
  endfunction

  // Rows are counted by address, with bit 63 set apart for port 1 as the row memory does
  static function longint unsigned row_key(row_site_t site);
    return site.port ? site.address ^ 64'h8000_0000_0000_0000 : site.address;
  endfunction

  // A reset or an abort drops every bag in flight
  function void drop_bags();
    checker_bags = 0;
    bags.delete();
    wanting.delete();
  endfunction

  function void on_reset();
    drop_bags();
    foreach (read_open[id]) read_open[id] = 0;
    abort_cycle = -1;
    completions_at_rise = completions;
  endfunction

  // BAGS IN FLIGHT, FROM THE CHECKER BOUND TO THE TOP
  function vd_cover_bag find_bag(longint unsigned address);
    vd_cover_bag bag;
    foreach (sb.jobs[j]) begin
      vd_job job = sb.jobs[j];
      longint unsigned span;
      longint unsigned position;
      int s;
      if (!job.fetched || job.desc_bad() || job.stride == 0) continue;
      span = longint'(job.samples) * job.stride;
      if (address < job.emb_addr || address >= job.emb_addr + span) continue;
      s = (address - job.emb_addr) / job.stride;
      position = (address - job.emb_addr) % job.stride;
      for (int f = 0; f < job.features; f++) begin
        if (job.fmap_offset[f] == position) begin
          bag = new();
          bag.job = job;
          bag.k = s * job.features + f;
          return bag;
        end
      end
    end
    return null;
  endfunction

  function void bag_rows(vd_cover_bag bag);
    vd_job job = bag.job;
    int table_number;
    vd_table table_desc;
    longint unsigned list[$];
    table_number = job.fmap_table[bag.k%job.features];
    if (table_number >= job.tables) return;
    table_desc = job.tbl[table_number];
    if (table_desc.bad()) return;
    if (!job.bounds_ok(bag.k)) return;
    job.bag_ids(bag.k, list);
    foreach (list[i]) begin
      row_site_t site;
      longint unsigned address;
      if (vd_scoreboard::locate_row(job, table_desc, list[i], site)) begin
        address = row_key(site);
        if (bag.want.exists(address)) bag.want[address]++;
        else bag.want[address] = 1;
      end
    end
  endfunction

  function void on_bag_header(longint unsigned address);
    vd_cover_bag bag;
    checker_bags++;
    vd_log::check(checker_bags <= num_slots, $sformatf(
                  "%0d bags in flight, above NUM_SLOTS", checker_bags));
    slots_level = level(checker_bags, num_slots);
    if (slots_level != 0) begin
      cg_bags_in_flight.sample();
      note("cg_bags_in_flight", "cp_bags", pick(
           slots_level, {"none", "one", "below_half", "half_to_full", "full"}));
    end
    bag = find_bag(address);
    headers++;
    if (bag == null) begin
      unknown_headers++;
      return;
    end
    bag_rows(bag);
    bags[address] = bag;
    foreach (bag.want[row]) begin
      if (wanting.exists(row)) wanting[row]++;
      else wanting[row] = 1;

      // every open read of the row gains a bag
      for (int id = 0; id < 256; id++) begin
        if (read_open[id] && read_address[id] == row) read_bags[id]++;
      end
      if (wanting[row] >= 32) begin
        foreach (bags[other]) begin
          if (bags[other].want.exists(row) && bags[other].want[row] >= 2) begin
            corner_hot_row = 1;
            cg_corner_hot_row.sample();
            note("cg_corner_hot_row", "cp_reached", "bags_32_and_repeat");
            break;
          end
        end
      end
    end
  endfunction

  function void on_bag_retire(longint unsigned address);
    if (checker_bags > 0) checker_bags--;
    if (!bags.exists(address)) return;
    foreach (bags[address].want[row]) begin
      if (wanting.exists(row)) begin
        wanting[row]--;
        if (wanting[row] <= 0) wanting.delete(row);
      end
    end
    bags.delete(address);
  endfunction

  // ROW PORT
  function void on_row_read(int id, longint unsigned address, int outstanding, longint cycle);
    reads_level = level(outstanding, num_reads);
    cg_reads_outstanding.sample();
    note("cg_reads_outstanding", "cp_reads", pick(
         reads_level, {"none", "one", "below_half", "half_to_full", "full"}));
    read_open[id] = 1;
    read_address[id] = address;
    read_err[id] = 0;
    read_bags[id] = wanting.exists(address) ? wanting[address] : 0;
    if (reads_of_row.exists(address)) reads_of_row[address]++;
    else reads_of_row[address] = 1;
    if (cache_kb != 0 && region_kind.exists(address >> 42)) begin
      if (region_kind[address>>42] > 0) begin
        cache_code = 3 + region_kind[address>>42];
        cg_cache.sample();
        note_cache();
      end
    end
  endfunction

  function void on_row_beat(int id, bit [1:0] resp, longint cycle);
    if (resp == RESP_DECERR) read_err[id] = 2;
    else if (resp == RESP_SLVERR && read_err[id] == 0) read_err[id] = 1;
    if (abort_cycle >= 0 && cycle > abort_cycle) late_beats++;
  endfunction

  function void on_row_done(int id, longint cycle);
    if (!read_open[id]) return;
    read_open[id] = 0;

    // a read no bag in flight wanted belongs to a dropped bag
    if (read_bags[id] == 0) return;
    read_resp   = read_err[id];
    read_merged = read_bags[id] >= 2;
    cg_row_read.sample();
    note("cg_row_read", "x_resp_merged", {
         pick(read_resp, '{"okay", "slverr", "decerr"}), "_x_", read_merged ? "merged" : "one_bag"
         });
    if (read_resp != 0 && read_merged) begin
      error_merged_seen   = 1;
      corner_merged_error = 1;
      cg_corner_merged_error.sample();
      note("cg_corner_merged_error", "cp_reached", "error_on_merged_read");
    end
  endfunction

  // SCOREBOARD TRANSACTIONS
  function void on_job_added(vd_job job);
    if (job.desc_bad()) return;
    if (job.uses_port1()) begin
      row1_kind = job.row1_offset == 0 ? 0 : (job.row1_offset >= 32'hFFFF_FF00 ? 2 : 1);
      cg_row1.sample();
      note("cg_row1", "cp_offset", pick(row1_kind, '{"zero", "nonzero", "near_top"}));
    end
    foreach (job.tbl[t]) begin
      longint unsigned region;
      int kind;
      if (job.tbl[t].bad()) continue;
      region = job.tbl[t].base >> 42;
      kind   = mask_kind(job.tbl[t].mask);
      if (!region_kind.exists(region)) region_kind[region] = kind;
      else if (region_kind[region] != kind) region_kind[region] = -1;
    end
  endfunction

  function void on_bag(vd_job job, int k, bit [31:0] word, vd_bag_result expected);
    int table_number;
    vd_table table_desc;
    bit valid_table;
    int lo;
    int hi;
    lo = job.offsets[k];
    hi = job.offsets[k+1];
    table_number = job.fmap_table[k%job.features];
    valid_table = table_number < job.tables;
    if (valid_table) begin
      table_desc  = job.tbl[table_number];
      valid_table = job.feature_table_ok(k % job.features);
    end
    if (valid_table) begin
      mode   = table_desc.mode;
      beats  = table_desc.beats;
      hashed = table_desc.hashed;
      policy = table_desc.policy;
      format = table_desc.format;
      format_rows = 8 * format + beats - 1;
      cg_table.sample();
      note("cg_table", "x_table", {
           pick(mode, '{"sum", "weighted", "mean", "max"}),
           $sformatf("_x_r%0d_x_", beats),
           hashed ? "hashed" : "direct",
           "_x_",
           pick(policy, '{"zero_row", "clamp", "error"})
           });
      note("cg_table", "x_format", {
           pick(format, '{"int8", "int4", "int8_rw", "int4_rw"}),
           "_x_",
           pick(mode, '{"sum", "weighted", "mean", "max"}),
           "_x_",
           hashed ? "hashed" : "direct",
           "_x_",
           pick(policy, '{"zero_row", "clamp", "error"})
           });
      note("cg_table", "cp_format_rows", $sformatf(
           "%s_r[%0d]", pick(format, '{"int8", "int4", "int8_rw", "int4_rw"}), beats - 1));
    end
    if (table_number < job.tables) on_place(job.tbl[table_number], word, valid_table);
    if (word[CAUSE_ROW_QPARAM]) begin
      qparam_kind = (word[NUM_CAUSES-1:0] == 1 << CAUSE_ROW_QPARAM) ? 1 : 2;
      cg_qparam.sample();
      note("cg_qparam", "cp_qparam", qparam_kind == 1 ? "alone" : "with_other_causes");
    end
    if (hi >= lo && hi <= job.num_ids && hi - lo <= MAX_BAG) begin
      bag_length = hi - lo;
      cg_bag_length.sample();
      note("cg_bag_length", "cp_length", length_bin(bag_length));
    end
    for (int c = 0; c < NUM_CAUSES; c++) begin
      if (word[c]) begin
        cause = c;
        cg_status.sample();
        note("cg_status", "cp_cause", pick(
             c, '{
                 "bad_len",
                 "bad_offsets",
                 "bad_table",
                 "range",
                 "fetch",
                 "row_err",
                 "row_timeout",
                 "row_qparam",
                 "bad_ids"
             }
             ));
      end
    end
    if (job.is_packed()) on_packed_bag(job, k, word, expected);
    if (word[NUM_CAUSES-1:0] == 0 && valid_table) begin
      emb_sat = word[31:16] == 0 ? 0 : (word[31:16] >= 64 * table_desc.out_beats() ? 2 : 1);
      cg_emb_sat.sample();
      note("cg_emb_sat", "cp_emb_sat", pick(emb_sat, '{"none", "some_lanes", "all_lanes"}));
      count_good_requests(table_desc, job, k, lo, hi);
      on_format_bag(job, k, table_desc, expected, hi > lo);
    end
  endfunction

  function void on_place(vd_table table_desc, bit [31:0] word, bit valid_table);
    string names[8] = '{
        "port0", "port1", "striped", "", "", "one_port_port1", "one_port_striped", "bad_place3"
    };
    if (valid_table && word[NUM_CAUSES-1:0] == 0) place_kind = table_desc.place;
    else if (word[CAUSE_BAD_TABLE] && table_desc.place_bad() && !table_desc.bad_fields())
      place_kind = 4 + table_desc.place;
    else return;
    cg_place.sample();
    note("cg_place", "cp_place", names[place_kind]);
  endfunction

  function void on_packed_bag(vd_job job, int k, bit [31:0] word, vd_bag_result expected);
    string names[7] = '{
        "range_below_n",
        "range_above_10n",
        "tenth_byte_above_one",
        "varint_of_11_bytes",
        "range_ends_inside",
        "varint_missing",
        "byte_left_over"
    };
    if (word[NUM_CAUSES-1:0] == 0 && expected.outcome != null) begin
      longint unsigned previous = 0;
      bad_ids_kind = 0;
      foreach (expected.outcome.sizes[j]) begin
        longint unsigned delta;
        varint_length = expected.outcome.sizes[j];
        cg_packed.sample();
        note("cg_packed", "cp_varint_length", $sformatf("bytes_%0d", varint_length));
        delta = expected.outcome.ids[j] - previous;
        previous = expected.outcome.ids[j];
        if (varint_length == MAX_VARINT && delta[63] != delta[62]) begin
          varint_length = 11;
          cg_packed.sample();
          note("cg_packed", "cp_varint_length", "tenth_byte_one");
        end
      end
    end
    if (!word[CAUSE_BAD_IDS]) return;
    bad_ids_kind = 0;
    if (job.packed_bounds(k) == CAUSE_BAD_IDS) begin
      bad_ids_kind = (job.byte_offsets[k+1] - job.byte_offsets[k] < job.offsets[k+1] - job.offsets[k]) ?
          1 : 2;
    end else if (expected.outcome != null && expected.outcome.cause == CAUSE_BAD_IDS) begin
      bad_ids_kind = expected.outcome.kind + 1;
    end
    if (bad_ids_kind == 0) return;
    varint_length = 0;
    cg_packed.sample();
    note("cg_packed", "cp_bad_ids", names[bad_ids_kind-1]);
  endfunction

  function void on_format_bag(vd_job job, int k, vd_table table_desc, vd_bag_result expected,
                              bit has_ids);
    int elems;
    elems = job.feature_elems(k % job.features);
    int4_passes = (table_desc.format[0] && has_ids) ? 2 * table_desc.beats : 0;
    realign = 0;
    if (table_desc.rowwise() && has_ids)
      realign = (table_desc.format[0] ? 3 : 1) + (table_desc.out_beats() > 1);
    if (elems == 0) elems_kind = 1;
    else if (elems == table_desc.capacity()) elems_kind = 2;
    else if (elems == 1) elems_kind = 3;
    else elems_kind = 4;
    cg_format.sample();
    if (int4_passes != 0) note("cg_format", "cp_int4_passes", $sformatf("passes_%0d", int4_passes));
    if (realign != 0) begin
      note("cg_format", "cp_realign", pick(
           realign, '{"none", "h4_one_word", "h4_carry", "h8_one_word", "h8_carry"}));
    end
    note("cg_format", "cp_elems", pick(
         elems_kind, '{"none", "capacity_by_zero", "capacity_given", "one", "below_capacity"}));
    for (int kind = 0; kind < 3; kind++) begin
      if (!expected.clamp_kinds[kind]) continue;
      clamp_kind = kind + 1;
      cg_clamp.sample();
      note("cg_clamp", "cp_clamp", pick(kind, '{"high", "low", "weighted"}));
    end
  endfunction

  // Requests of a good bag were all served by row reads unless a lookup could serve them
  function void count_good_requests(vd_table table_desc, vd_job job, int k, int lo, int hi);
    longint unsigned list[$];
    if (cache_kb != 0 && table_desc.mask != 0) begin
      looked_up[table_desc.base>>42] = 1;
      return;
    end
    if (hi > lo) begin
      cache_code = 7;
      cg_cache.sample();
      note_cache();
    end
    job.bag_ids(k, list);
    foreach (list[i]) begin
      row_site_t site;
      longint unsigned address;
      if (vd_scoreboard::locate_row(job, table_desc, list[i], site)) begin
        address = row_key(site);
        if (good_requests.exists(address)) good_requests[address]++;
        else good_requests[address] = 1;
      end
    end
  endfunction

  function void on_result(int record_result);
    result = record_result;
    cg_result.sample();
    note("cg_result", "cp_result", pick(
         result, '{"ok", "bags_bad", "bad_desc", "desc_fetch", "write_err", "aborted"}));
  endfunction

  function void on_job_done(vd_job job);
    bit has_zero;
    bit has_max;
    for (int k = 0; k < job.bags(); k++) begin
      if (job.offsets[k+1] == job.offsets[k]) has_zero = 1;
      if (job.offsets[k+1] - job.offsets[k] == MAX_BAG && job.offsets[k+1] > job.offsets[k])
        has_max = 1;
    end
    if (has_zero && has_max && job.evaluated) begin
      corner_bag_extremes = 1;
      cg_corner_bag_extremes.sample();
      note("cg_corner_bag_extremes", "cp_reached", "zero_and_1024_in_job");
    end
  endfunction

  function void on_inter_job(vd_job job);
    vd_inter_shape shape;
    shape = job.inter_shape();
    inter_diag = shape.diag;
    inter_int32 = shape.int32;
    inter_proj = !shape.project ? 0 : (shape.cols % tile_dim == 0 ? 1 : 2);
    inter_rows = shape.rows();
    cg_inter.sample();
    note("cg_inter", "x_diag_output", {
         inter_diag ? "with_diag" : "without_diag", "_x_", inter_int32 ? "int32" : "int8"});
    note("cg_inter", "x_output_proj", {
         inter_int32 ? "int32" : "int8",
         "_x_",
         pick(inter_proj, '{"no_proj", "p_multiple_of_tile", "p_not_multiple"})
         });
    if (inter_rows inside {2, 17, 32})
      note("cg_inter", "cp_rows", $sformatf("rows_%0d", inter_rows));
  endfunction

  function void on_inter_sample(vd_inter_shape shape, bit dense_err, int saturated);
    if (shape.int32 || dense_err) return;
    inter_sat = saturated == 0 ? 0 : (saturated >= shape.tri_count() ? 2 : 1);
    cg_inter_sat.sample();
    note("cg_inter_sat", "cp_inter_sat", pick(inter_sat, '{"none", "some_values", "all_values"}));
  endfunction

  // END OF A TEST
  // A read serves at most MAX_FANOUT requests, and ceil(requests / reads) is a lower bound on
  // the busiest read of a row, so it must never pass that limit.
  function void finish_rows();
    foreach (good_requests[address]) begin
      int reads;
      longint bound;
      reads = reads_of_row.exists(address) ? reads_of_row[address] : 0;
      vd_log::check(reads > 0, $sformatf("row 0x%0h served good bags without a read", address));
      if (reads == 0) continue;
      bound = (good_requests[address] + reads - 1) / reads;
      vd_log::check(bound <= MAX_FANOUT, $sformatf(
                    "row 0x%0h: %0d requests of good bags on %0d reads, above MAX_FANOUT a read",
                    address,
                    good_requests[address],
                    reads
                    ));
      requesters = bound > MAX_FANOUT ? MAX_FANOUT : int'(bound);
      cg_fanout.sample();
      note("cg_fanout", "cp_requesters", requesters_bin(requesters));
    end
    good_requests.delete();
  endfunction

  // Hits are known from CNT_CACHE_HIT only and are attributed when every table with a lookup
  // has one mask kind. Misses come from the row reads themselves.
  function void on_cache_counts(longint hits, longint misses);
    int kinds[int];
    foreach (looked_up[region]) begin
      if (region_kind.exists(region)) kinds[region_kind[region]] = 1;
    end
    if (hits != 0 && kinds.num() == 1) begin
      foreach (kinds[kind]) begin
        if (kind > 0) begin
          cache_code = kind;
          cg_cache.sample();
          note_cache();
        end
      end
    end
  endfunction

  function void on_abort(int outstanding, longint cycle);
    abort_cycle = cycle;
    abort_outstanding = outstanding;
    late_beats = 0;
    drop_bags();
  endfunction

  function void on_abort_done();
    abort_reads = abort_outstanding;
    abort_late  = late_beats != 0;
    cg_abort.sample();
    note("cg_abort", "cp_reads_at_abort", abort_reads < 200 ? "below_200" : "from_200");
    note("cg_abort", "cp_late_returns", abort_late ? "late_returns" : "none");
    if (abort_outstanding >= num_reads && late_beats != 0) begin
      corner_abort_full = 1;
      cg_corner_abort_full.sample();
      note("cg_corner_abort_full", "cp_reached", "full_reads_late_returns");
    end
    abort_cycle = -1;
  endfunction

  function void on_evict_race(longint hits, longint evictions, int sets);
    if (hits != 0 && evictions != 0 && sets == 1) begin
      corner_evict_race = 1;
      cg_corner_evict_race.sample();
      note("cg_corner_evict_race", "cp_reached", "hits_and_evictions_one_set");
    end
  endfunction

  // The simulator without coverage counting still reports each group's share
  function void report();
`ifndef VERILATOR
    $display("cover table %0.1f bag_length %0.1f status %0.1f result %0.1f row_read %0.1f",
             cg_table.get_inst_coverage(), cg_bag_length.get_inst_coverage(),
             cg_status.get_inst_coverage(), cg_result.get_inst_coverage(),
             cg_row_read.get_inst_coverage());
    $display("cover reads %0.1f bags %0.1f fanout %0.1f cache %0.1f inter %0.1f",
             cg_reads_outstanding.get_inst_coverage(), cg_bags_in_flight.get_inst_coverage(),
             cg_fanout.get_inst_coverage(), cg_cache.get_inst_coverage(),
             cg_inter.get_inst_coverage());
    $display("cover emb_sat %0.1f inter_sat %0.1f abort %0.1f irq %0.1f",
             cg_emb_sat.get_inst_coverage(), cg_inter_sat.get_inst_coverage(),
             cg_abort.get_inst_coverage(), cg_irq.get_inst_coverage());
    $display("cover format %0.1f clamp %0.1f qparam %0.1f packed %0.1f",
             cg_format.get_inst_coverage(), cg_clamp.get_inst_coverage(),
             cg_qparam.get_inst_coverage(), cg_packed.get_inst_coverage());
    $display("cover place %0.1f row1 %0.1f", cg_place.get_inst_coverage(),
             cg_row1.get_inst_coverage());
    $display("cover bag headers %0d, %0d not matched to a bag", headers, unknown_headers);
    foreach (bin_hits[name]) $display("COVER_BIN %s %0d", name, bin_hits[name]);
    $display(
        "cover corners hot_row %0d merged_error %0d bag_extremes %0d abort_full %0d evict_race %0d",
        corner_hot_row, corner_merged_error, corner_bag_extremes, corner_abort_full,
        corner_evict_race);
`endif
  endfunction

  function void note_cache();
    note("cg_cache", "cp_outcome_mask", pick(
         cache_code,
         '{
             "none",
             "hit_one_way",
             "hit_some_ways",
             "hit_all_ways",
             "miss_one_way",
             "miss_some_ways",
             "miss_all_ways",
             "no_lookup_mask_none"
         }
         ));
  endfunction

  // INTERRUPT COALESCING
  // A rise is put down to the count when the completions since the last rise reach
  // COAL_COUNT (but not twice over), and to the timer when they fall short
  function void on_completion(longint cycle);
    if (completions == completions_at_rise) first_completion = cycle;
    completions++;
  endfunction

  function void on_irq_rise(int coal_count, bit [31:0] coal_timer, bit [31:0] enables);
    longint since;
    since = completions - completions_at_rise;
    completions_at_rise = completions;
    if (enables != (1 << INT_JOB_DONE) || coal_count <= 1 || since == 0) return;
    if (since >= coal_count && since < 2 * coal_count) begin
      coalesce = 0;
      cg_irq.sample();
      note("cg_irq", "cp_coalesce", "by_count");
    end else if (since < coal_count && coal_timer != 0) begin
      coalesce = 1;
      cg_irq.sample();
      note("cg_irq", "cp_coalesce", "by_timer");
    end
  endfunction
endclass
