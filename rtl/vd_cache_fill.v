// Fill of cache lines from returned row beats, with victim choice and line commit.
`include "vd_defines.vh"

module vd_cache_fill #(
    parameter WORD_W = 10
) (
    input wire clk,
    input wire rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // port name shared by every unit of the top level
    input wire abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire idle,
    input wire flush,
    input wire epoch,
    input wire [`VD_BEATS_W-1:0] line_beats,

    // fill beats and expiries from the miss tracker
    input wire                     fb_valid,
    input wire [  `VD_ENTRY_W-1:0] fb_entry,
    input wire [   `VD_BEAT_W-1:0] fb_beat,
    input wire [`VD_ROWDATA_W-1:0] fb_data,
    input wire                     fb_err,
    input wire                     fb_last,
    input wire [   `VD_FCTX_W-1:0] fb_fctx,
    input wire                     fx_valid,
    input wire [  `VD_ENTRY_W-1:0] fx_entry,

    // valid bits of the beat's set, read in stage 1
    output wire [  WORD_W-1:0] probe_set,
    input  wire [`VD_WAYS-1:0] probe_valid,

    // pins of the stage 1 set
    input wire [`VD_WAYS-1:0] pinned,

    // hits pushed by the lookup, pins the stage 1 read did not see
    input wire              hit_push_valid,
    input wire [WORD_W-1:0] hit_push_set,
    input wire [       1:0] hit_push_way,

    // a first beat in stage 3, seen by the lookup compare
    output wire              first_valid,
    output wire [WORD_W-1:0] first_set,

    // victim chosen, its valid bit clears
    output reg               evict_valid,
    output reg  [WORD_W-1:0] evict_set,
    output reg  [       1:0] evict_way,
    output wire              evict_held,   // the victim held a valid line

    // tag write of an allocated line, a cycle after its victim choice
    output wire                  tag_write,
    output wire [`VD_CTAG_W-1:0] tag_write_tag,

    // line commit, held until the line's beats have left the write buffer
    output wire                   commit_pending,
    output wire                   commit_fire,
    output wire [     WORD_W-1:0] commit_set,
    output wire [            1:0] commit_way,
    output wire [`VD_ENTRY_W-1:0] commit_line,
    input  wire                   commit_held,

    // data bank writes
    output wire                     write_valid,
    output wire [              1:0] write_way,
    output wire [       WORD_W-1:0] write_word,
    output wire [`VD_ROWDATA_W-1:0] write_data,
    output wire [  `VD_ENTRY_W-1:0] write_line
);

  // SIZES
  localparam WAYS = `VD_WAYS;
  localparam ENTRIES = 1 << `VD_ENTRY_W;  // one fill per miss entry
  localparam SETS = 1 << WORD_W;

  // FILL CONTEXT FIELDS
  localparam CTX_SET_LSB = 0;
  localparam CTX_TAG_LSB = `VD_SET_W;
  localparam CTX_MASK_LSB = CTX_TAG_LSB + `VD_CTAG_W;
  localparam CTX_EPOCH = CTX_MASK_LSB + WAYS;

  integer                     k;

  // STAGE 1
  reg                         s1_valid_reg;
  reg     [  `VD_ENTRY_W-1:0] s1_entry_reg;
  reg     [   `VD_BEAT_W-1:0] s1_beat_reg;
  reg     [`VD_ROWDATA_W-1:0] s1_data_reg;
  reg                         s1_err_reg;
  reg                         s1_last_reg;
  reg     [   `VD_FCTX_W-1:0] s1_fctx_reg;
  reg                         s1_expire_reg;
  reg     [  `VD_ENTRY_W-1:0] s1_expire_entry_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      s1_valid_reg  <= 1'b0;
      s1_expire_reg <= 1'b0;
    end else begin
      s1_valid_reg  <= fb_valid;
      s1_expire_reg <= fx_valid;
    end
  end

  always @(posedge clk) begin
    if (fb_valid) begin
      s1_entry_reg <= fb_entry;
      s1_beat_reg  <= fb_beat;
      s1_data_reg  <= fb_data;
      s1_err_reg   <= fb_err;
      s1_last_reg  <= fb_last;
      s1_fctx_reg  <= fb_fctx;
    end
    if (fx_valid) begin
      s1_expire_entry_reg <= fx_entry;
    end
  end

  wire [WORD_W-1:0] s1_set = s1_fctx_reg[CTX_SET_LSB+:WORD_W];

  assign probe_set = s1_set;

  // FILL TABLE
  // One entry per miss entry of the miss tracker, so a fill never waits for room.
  reg  [   ENTRIES-1:0] fill_busy_reg;
  reg  [   ENTRIES-1:0] fill_commit_reg;  // clean last beat seen, line commit due
  reg  [   ENTRIES-1:0] fill_poison_reg;
  reg  [    WORD_W-1:0] fill_set_reg                                               [0:ENTRIES-1];
  reg  [           1:0] fill_way_reg                                               [0:ENTRIES-1];

  // FILL-SIDE TAGS
  // A copy of the tags, written with the lookup's copy when a line is allocated, lets the
  // victim choice see the keys of its set without taking the lookup's tag port.
  wire                  alloc_write;
  wire [`VD_CTAG_W-1:0] alloc_write_tag;
  wire [`VD_CTAG_W-1:0] side_tag                                                   [   0:WAYS-1];

  // Every way has its own request registers, loaded a cycle ahead from the values that feed
  // stage 1 and the allocation history, so no flop drives more than one way's macros.
  reg  [      WAYS-1:0] side_rd_en_reg;
  reg  [    WORD_W-1:0] side_rd_addr_reg                                           [   0:WAYS-1];
  reg  [      WAYS-1:0] side_wr_en_reg;
  reg  [    WORD_W-1:0] side_wr_addr_reg                                           [   0:WAYS-1];
  reg  [`VD_CTAG_W-1:0] side_wr_data_reg                                           [   0:WAYS-1];
  wire                  side_rd_next = fb_valid && (fb_beat == {`VD_BEAT_W{1'b0}});
  wire [      WAYS-1:0] side_wr_next;

  // WAYS BEING FILLED IN THE STAGE 1 SET
  reg  [      WAYS-1:0] filling;

  always @(*) begin
    filling = {WAYS{1'b0}};
    for (k = 0; k < ENTRIES; k = k + 1) begin
      if (fill_busy_reg[k] && (fill_set_reg[k] == s1_set)) begin
        filling[fill_way_reg[k]] = 1'b1;
      end
    end
  end

  // STAGE 2
  reg                     s2_valid_reg;
  reg [  `VD_ENTRY_W-1:0] s2_entry_reg;
  reg [   `VD_BEAT_W-1:0] s2_beat_reg;
  reg [`VD_ROWDATA_W-1:0] s2_data_reg;
  reg                     s2_err_reg;
  reg                     s2_last_reg;
  reg [       WORD_W-1:0] s2_set_reg;
  reg [   `VD_CTAG_W-1:0] s2_tag_reg;
  reg [         WAYS-1:0] s2_mask_reg;
  reg                     s2_epoch_reg;
  reg [       WORD_W-1:0] s2_base_reg;
  reg [         WAYS-1:0] s2_held_reg;
  reg [         WAYS-1:0] s2_filling_reg;
  reg [         WAYS-1:0] s2_pinned_reg;
  reg                     s2_expire_reg;
  reg [  `VD_ENTRY_W-1:0] s2_expire_entry_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      s2_valid_reg  <= 1'b0;
      s2_expire_reg <= 1'b0;
    end else begin
      s2_valid_reg  <= s1_valid_reg;
      s2_expire_reg <= s1_expire_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_entry_reg   <= s1_entry_reg;
      s2_beat_reg    <= s1_beat_reg;
      s2_data_reg    <= s1_data_reg;
      s2_err_reg     <= s1_err_reg;
      s2_last_reg    <= s1_last_reg;
      s2_set_reg     <= s1_set;
      s2_tag_reg     <= s1_fctx_reg[CTX_TAG_LSB+:`VD_CTAG_W];
      s2_mask_reg    <= s1_fctx_reg[CTX_MASK_LSB+:WAYS];
      s2_epoch_reg   <= s1_fctx_reg[CTX_EPOCH];
      s2_base_reg    <= s1_set * line_beats;
      s2_held_reg    <= probe_valid;
      s2_filling_reg <= filling;
      s2_pinned_reg  <= pinned;
    end
    if (s1_expire_reg) begin
      s2_expire_entry_reg <= s1_expire_entry_reg;
    end
  end

  // KEY COMPARE
  reg [WAYS-1:0] side_match;

  always @(*) begin
    for (k = 0; k < WAYS; k = k + 1) begin
      side_match[k] = (side_tag[k] == s2_tag_reg);
    end
  end

  // EARLY HISTORY MATCH
  // Each history entry is compared with the value that will shift into it as the beat enters
  // stage 3, so stage 3 only gates the matches with the history's valid bits.
  wire [              2:0] alloc_set_next;
  wire [              2:0] alloc_key_next;
  wire [              1:0] commit_set_next;
  wire [              1:0] push_set_next;

  // EARLY ENTRY STATE
  // The stage 2 entry's busy and due bits are read here and take this cycle's table update,
  // which is what stage 3 would read from the table.
  wire                     entry_busy_next;
  wire                     entry_due_next;

  // STAGE 3
  reg                      s3_valid_reg;
  reg  [  `VD_ENTRY_W-1:0] s3_entry_reg;
  reg  [   `VD_BEAT_W-1:0] s3_beat_reg;
  reg  [`VD_ROWDATA_W-1:0] s3_data_reg;
  reg                      s3_err_reg;
  reg                      s3_last_reg;
  reg  [       WORD_W-1:0] s3_set_reg;
  reg  [   `VD_CTAG_W-1:0] s3_tag_reg;
  reg  [         WAYS-1:0] s3_mask_reg;
  reg                      s3_epoch_reg;
  reg  [       WORD_W-1:0] s3_base_reg;
  reg  [         WAYS-1:0] s3_held_reg;
  reg  [         WAYS-1:0] s3_filling_reg;
  reg  [         WAYS-1:0] s3_pinned_reg;
  reg  [         WAYS-1:0] s3_match_reg;
  reg                      s3_expire_reg;
  reg  [  `VD_ENTRY_W-1:0] s3_expire_entry_reg;
  reg  [              2:0] s3_alloc_set_reg;  // history set and key matches, by history entry
  reg  [              2:0] s3_alloc_key_reg;
  reg  [              1:0] s3_commit_set_reg;
  reg  [              1:0] s3_push_set_reg;
  reg                      s3_entry_busy_reg;
  reg                      s3_entry_due_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      s3_valid_reg  <= 1'b0;
      s3_expire_reg <= 1'b0;
    end else begin
      s3_valid_reg  <= s2_valid_reg;
      s3_expire_reg <= s2_expire_reg;
    end
  end

  // Only first beats read the side tags, so the match of a later beat is never used.
  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_entry_reg      <= s2_entry_reg;
      s3_beat_reg       <= s2_beat_reg;
      s3_data_reg       <= s2_data_reg;
      s3_err_reg        <= s2_err_reg;
      s3_last_reg       <= s2_last_reg;
      s3_set_reg        <= s2_set_reg;
      s3_tag_reg        <= s2_tag_reg;
      s3_mask_reg       <= s2_mask_reg;
      s3_epoch_reg      <= s2_epoch_reg;
      s3_base_reg       <= s2_base_reg;
      s3_held_reg       <= s2_held_reg;
      s3_filling_reg    <= s2_filling_reg;
      s3_pinned_reg     <= s2_pinned_reg;
      s3_match_reg      <= (s2_beat_reg == {`VD_BEAT_W{1'b0}}) ? side_match : {WAYS{1'b0}};
      s3_alloc_set_reg  <= alloc_set_next;
      s3_alloc_key_reg  <= alloc_key_next;
      s3_commit_set_reg <= commit_set_next;
      s3_push_set_reg   <= push_set_next;
      s3_entry_busy_reg <= entry_busy_next;
      s3_entry_due_reg  <= entry_due_next;
    end
    if (s2_expire_reg) begin
      s3_expire_entry_reg <= s2_expire_entry_reg;
    end
  end

  // COMMIT CANDIDATE REGISTERS
  reg                    cand_valid_reg;
  reg  [`VD_ENTRY_W-1:0] cand_index_reg;
  reg  [     WORD_W-1:0] cand_set_reg;
  reg  [            1:0] cand_way_reg;
  wire                   commit_now = cand_valid_reg && !commit_held && !flush;

  // EVENT HISTORY
  // Stage 1 read the table, valid bits and pins two cycles before the choice, and the side tags
  // miss writes of the three cycles before it, so the choice adds the allocations, commits and
  // hit pushes of those cycles. An allocation's side tag write follows its choice by a cycle.
  reg  [            2:0] hist_alloc_reg;
  reg  [     WORD_W-1:0] hist_set_reg                                                         [0:2];
  reg  [            1:0] hist_way_reg                                                         [0:2];
  reg  [ `VD_CTAG_W-1:0] hist_tag_reg                                                         [0:2];
  reg  [            1:0] hist_commit_reg;
  reg  [     WORD_W-1:0] hist_commit_set_reg                                                  [0:1];
  reg  [            1:0] hist_commit_way_reg                                                  [0:1];
  reg  [            1:0] hist_push_reg;
  reg  [     WORD_W-1:0] hist_push_set_reg                                                    [0:1];
  reg  [            1:0] hist_push_way_reg                                                    [0:1];

  reg  [       WAYS-1:0] recent_way;  // allocated in the last three cycles
  reg  [       WAYS-1:0] recent_key;  // allocated to this beat's key in the last three cycles
  reg  [       WAYS-1:0] held_now;
  reg  [       WAYS-1:0] pinned_now;

  always @(*) begin
    recent_way = {WAYS{1'b0}};
    recent_key = {WAYS{1'b0}};
    held_now   = s3_held_reg;
    pinned_now = s3_pinned_reg;
    for (k = 0; k < 3; k = k + 1) begin
      if (hist_alloc_reg[k] && s3_alloc_set_reg[k]) begin
        recent_way[hist_way_reg[k]] = 1'b1;
        if (s3_alloc_key_reg[k]) begin
          recent_key[hist_way_reg[k]] = 1'b1;
        end
      end
    end
    for (k = 0; k < 2; k = k + 1) begin
      if (hist_commit_reg[k] && s3_commit_set_reg[k]) begin
        held_now[hist_commit_way_reg[k]] = 1'b1;
      end
      if (hist_push_reg[k] && s3_push_set_reg[k]) begin
        pinned_now[hist_push_way_reg[k]] = 1'b1;
      end
    end
  end

  // VICTIM CHOICE
  // A row already valid or being filled in its set is not allocated again. A way allocated in
  // the last three cycles is judged by its new key, every other way by its side tag.
  wire [WAYS-1:0] filling_now = s3_filling_reg | recent_way;
  wire [WAYS-1:0] resident = (recent_way & recent_key) |
      (~recent_way & (held_now | s3_filling_reg) & s3_match_reg);
  wire key_resident = (resident != {WAYS{1'b0}});
  wire [WAYS-1:0] candidates = s3_mask_reg & ~pinned_now & ~filling_now;
  wire [WAYS-1:0] free_ways = candidates & ~held_now;
  reg [1:0] choice;
  reg choice_found;
  reg [1:0] rotate_reg;

  // An invalid way first, otherwise the first candidate at or after the rotating pointer.
  always @(*) begin
    choice = 2'd0;
    choice_found = 1'b0;
    for (k = WAYS - 1; k >= 0; k = k - 1) begin
      if (free_ways[k]) begin
        choice = k[1:0];
        choice_found = 1'b1;
      end
    end
    if (!choice_found) begin
      for (k = 2 * WAYS - 1; k >= 0; k = k - 1) begin
        if ((k >= {30'd0, rotate_reg}) && (k < {30'd0, rotate_reg} + WAYS) && candidates[k[1:0]]) begin
          choice = k[1:0];
          choice_found = 1'b1;
        end
      end
    end
  end

  // BEAT OUTCOME
  // A first beat with an error allocates nothing, so the old line stays. An entry whose last
  // line still waits for its commit takes no new line.
  wire beat_live = s3_valid_reg && (s3_epoch_reg == epoch) && !flush;
  wire first_beat = beat_live && (s3_beat_reg == {`VD_BEAT_W{1'b0}});
  wire entry_busy = s3_entry_busy_reg;
  // An expiry can reach stage 3 with a beat of its own entry, so that beat takes no line.
  wire expire_same = s3_expire_reg && (s3_expire_entry_reg == s3_entry_reg);
  wire entry_due = s3_entry_due_reg;
  wire allocate = first_beat && !s3_err_reg && !entry_busy && !key_resident && choice_found &&
      !expire_same;
  wire allocate_commit = allocate && s3_last_reg;
  wire continue_beat = beat_live && (s3_beat_reg != {`VD_BEAT_W{1'b0}}) && entry_busy && !entry_due &&
      !expire_same;
  wire continue_poison = fill_poison_reg[s3_entry_reg] || s3_err_reg;
  wire expire_hit = s3_expire_reg && fill_busy_reg[s3_expire_entry_reg] &&
      !fill_commit_reg[s3_expire_entry_reg] &&
      !(cand_valid_reg && (cand_index_reg == s3_expire_entry_reg)) && !flush;

  always @(posedge clk) begin
    if (!rst_n || abort || flush) begin
      hist_alloc_reg  <= 3'b000;
      hist_commit_reg <= 2'b00;
      hist_push_reg   <= 2'b00;
    end else begin
      hist_alloc_reg  <= {hist_alloc_reg[1:0], allocate};
      hist_commit_reg <= {hist_commit_reg[0], commit_now};
      hist_push_reg   <= {hist_push_reg[0], hit_push_valid};
    end
  end

  always @(posedge clk) begin
    hist_set_reg[0] <= s3_set_reg;
    hist_way_reg[0] <= choice;
    hist_tag_reg[0] <= s3_tag_reg;
    for (k = 1; k < 3; k = k + 1) begin
      hist_set_reg[k] <= hist_set_reg[k-1];
      hist_way_reg[k] <= hist_way_reg[k-1];
      hist_tag_reg[k] <= hist_tag_reg[k-1];
    end
    hist_commit_set_reg[0] <= cand_set_reg;
    hist_commit_way_reg[0] <= cand_way_reg;
    hist_commit_set_reg[1] <= hist_commit_set_reg[0];
    hist_commit_way_reg[1] <= hist_commit_way_reg[0];
    hist_push_set_reg[0]   <= hit_push_set;
    hist_push_way_reg[0]   <= hit_push_way;
    hist_push_set_reg[1]   <= hist_push_set_reg[0];
    hist_push_way_reg[1]   <= hist_push_way_reg[0];
  end

  assign alloc_write = hist_alloc_reg[0];
  assign alloc_write_tag = hist_tag_reg[0];

  // COMMIT CANDIDATE
  // One entry due for its commit is moved into registers, and it fires once none of its beats
  // wait in the write buffer. The move clears the entry's due bit, which keeps the candidate's
  // index off the path that picks the next one.
  wire [ENTRIES-1:0] due = fill_commit_reg;
  wire load_cand = !cand_valid_reg || commit_now;
  wire pick = load_cand && (due != {ENTRIES{1'b0}});
  wire [`VD_ENTRY_W-1:0] due_index;

  // The lowest due entry is found in two levels of 16, so the search stays short.
  localparam GROUPS = ENTRIES / 16;
  localparam GROUP_W = `VD_ENTRY_W - 4;
  reg [GROUPS-1:0] group_due;
  reg [3:0] group_first[0:GROUPS-1];
  reg [GROUP_W-1:0] first_group;
  integer g;

  always @(*) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_due[g]   = (due[g*16+:16] != 16'd0);
      group_first[g] = 4'd0;
      for (k = 15; k >= 0; k = k - 1) begin
        if (due[g*16+k]) begin
          group_first[g] = k[3:0];
        end
      end
    end
    first_group = {GROUP_W{1'b0}};
    for (g = GROUPS - 1; g >= 0; g = g - 1) begin
      if (group_due[g]) begin
        first_group = g[GROUP_W-1:0];
      end
    end
  end

  assign due_index = {first_group, group_first[first_group]};

  always @(posedge clk) begin
    if (!rst_n || abort || flush) begin
      cand_valid_reg <= 1'b0;
    end else if (load_cand) begin
      cand_valid_reg <= pick;
    end
  end

  always @(posedge clk) begin
    if (load_cand) begin
      cand_index_reg <= due_index;
      cand_set_reg   <= fill_set_reg[due_index];
      cand_way_reg   <= fill_way_reg[due_index];
    end
  end

  always @(*) begin
    evict_valid = allocate;
    evict_set   = s3_set_reg;
    evict_way   = choice;
  end

  assign evict_held = held_now[choice];

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      rotate_reg <= 2'd0;
    end else if (allocate && held_now[choice]) begin
      rotate_reg <= choice + 1'b1;
    end
  end

  // TABLE UPDATE
  always @(posedge clk) begin
    if (!rst_n || abort || flush) begin
      fill_busy_reg   <= {ENTRIES{1'b0}};
      fill_commit_reg <= {ENTRIES{1'b0}};
    end else begin
      if (commit_now) begin
        fill_busy_reg[cand_index_reg] <= 1'b0;
      end
      if (pick) begin
        fill_commit_reg[due_index] <= 1'b0;
      end
      if (continue_beat && s3_last_reg) begin
        if (continue_poison) begin
          fill_busy_reg[s3_entry_reg] <= 1'b0;
        end else begin
          fill_commit_reg[s3_entry_reg] <= 1'b1;
        end
      end
      if (expire_hit) begin
        fill_busy_reg[s3_expire_entry_reg] <= 1'b0;
      end
      if (allocate) begin
        fill_busy_reg[s3_entry_reg]   <= 1'b1;
        fill_commit_reg[s3_entry_reg] <= allocate_commit;
      end
    end
  end

  // EARLY MATCH AND ENTRY STATE
  assign alloc_set_next = {
    s2_set_reg == hist_set_reg[1], s2_set_reg == hist_set_reg[0], s2_set_reg == s3_set_reg
  };
  assign alloc_key_next = {
    s2_tag_reg == hist_tag_reg[1], s2_tag_reg == hist_tag_reg[0], s2_tag_reg == s3_tag_reg
  };
  assign commit_set_next = {s2_set_reg == hist_commit_set_reg[0], s2_set_reg == cand_set_reg};
  assign push_set_next = {s2_set_reg == hist_push_set_reg[0], s2_set_reg == hit_push_set};

  wire table_clear = !rst_n || abort || flush;
  wire entry_in_s3 = (s2_entry_reg == s3_entry_reg);
  wire cand_valid_next = !table_clear && (load_cand ? pick : cand_valid_reg);
  wire [`VD_ENTRY_W-1:0] cand_index_next = load_cand ? due_index : cand_index_reg;
  reg busy_next;
  reg commit_next;

  // The updates take the order of the table update above.
  always @(*) begin
    busy_next   = fill_busy_reg[s2_entry_reg];
    commit_next = fill_commit_reg[s2_entry_reg];
    if (commit_now && (cand_index_reg == s2_entry_reg)) begin
      busy_next = 1'b0;
    end
    if (pick && (due_index == s2_entry_reg)) begin
      commit_next = 1'b0;
    end
    if (continue_beat && s3_last_reg && entry_in_s3) begin
      if (continue_poison) begin
        busy_next = 1'b0;
      end else begin
        commit_next = 1'b1;
      end
    end
    if (expire_hit && (s3_expire_entry_reg == s2_entry_reg)) begin
      busy_next = 1'b0;
    end
    if (allocate && entry_in_s3) begin
      busy_next   = 1'b1;
      commit_next = allocate_commit;
    end
    if (table_clear) begin
      busy_next   = 1'b0;
      commit_next = 1'b0;
    end
  end

  assign entry_busy_next = busy_next;
  assign entry_due_next  = commit_next || (cand_valid_next && (cand_index_next == s2_entry_reg));

  always @(posedge clk) begin
    if (allocate) begin
      fill_set_reg[s3_entry_reg] <= s3_set_reg;
      fill_way_reg[s3_entry_reg] <= choice;
      fill_poison_reg[s3_entry_reg] <= 1'b0;
    end
    if (continue_beat) begin
      fill_poison_reg[s3_entry_reg] <= continue_poison;
    end
  end

  // SIDE TAG BANKS
  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_side
      // SIDE TAG READ COPY
      (* keep *)
      always @(posedge clk) begin
        if (!rst_n || abort) begin
          side_rd_en_reg[way] <= 1'b0;
        end else begin
          side_rd_en_reg[way] <= side_rd_next;
        end
      end

      (* keep *)
      always @(posedge clk) begin
        if (fb_valid) begin
          side_rd_addr_reg[way] <= fb_fctx[CTX_SET_LSB+:WORD_W];
        end
      end

      // SIDE TAG WRITE COPY
      (* keep *)
      always @(posedge clk) begin
        if (!rst_n || abort || flush) begin
          side_wr_en_reg[way] <= 1'b0;
        end else begin
          side_wr_en_reg[way] <= side_wr_next[way];
        end
      end

      (* keep *)
      always @(posedge clk) begin
        side_wr_addr_reg[way] <= s3_set_reg;
        side_wr_data_reg[way] <= s3_tag_reg;
      end

      vd_ram_1r1w #(
          .WIDTH(`VD_CTAG_W),
          .DEPTH(SETS)
      ) u_side_tag (
          .clk    (clk),
          .wr_en  (side_wr_en_reg[way]),
          .wr_addr(side_wr_addr_reg[way]),
          .wr_data(side_wr_data_reg[way]),
          .rd_en  (side_rd_en_reg[way]),
          .rd_addr(side_rd_addr_reg[way]),
          .rd_data(side_tag[way])
      );
    end
  endgenerate

  assign side_wr_next = {WAYS{allocate}} & (4'b0001 << choice);

  // OUTPUTS
  assign tag_write = alloc_write;
  assign tag_write_tag = alloc_write_tag;

  assign commit_pending = cand_valid_reg;
  assign commit_fire = commit_now;
  assign commit_set = cand_set_reg;
  assign commit_way = cand_way_reg;
  assign commit_line = cand_index_reg;
  assign write_line = s3_entry_reg;

  assign write_valid = allocate || continue_beat;
  assign write_way = allocate ? choice : fill_way_reg[s3_entry_reg];
  assign write_word = s3_base_reg + {{(WORD_W - `VD_BEAT_W) {1'b0}}, s3_beat_reg};
  assign write_data = s3_data_reg;

  assign first_valid = s3_valid_reg && (s3_beat_reg == {`VD_BEAT_W{1'b0}});
  assign first_set = s3_set_reg;

  assign idle = !s1_valid_reg && !s2_valid_reg && !s3_valid_reg && !s1_expire_reg &&
      !s2_expire_reg && !s3_expire_reg && !alloc_write && (fill_busy_reg == {ENTRIES{1'b0}});

endmodule
