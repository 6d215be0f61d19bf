// Fill of cache lines from returned row beats, with victim choice and tag commit.
`include "vd_defines.vh"

module vd_cache_fill #(
    parameter WORD_W = 10,
    parameter FIP_DEPTH = 8,
    parameter FIP_W_OUT = 3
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

    // pins of the set in stage 2
    input wire [`VD_WAYS-1:0] pinned,  // pins of the stage 1 set

    // hit pushed by the lookup, a pin the stage 1 read did not see
    input wire              hit_push_valid,
    input wire [WORD_W-1:0] hit_push_set,
    input wire [       1:0] hit_push_way,

    // a first beat in stage 2, seen by the lookup compare
    output wire              first_valid,
    output wire [WORD_W-1:0] first_set,

    // victim chosen, its valid bit clears
    output reg               evict_valid,
    output reg  [WORD_W-1:0] evict_set,
    output reg  [       1:0] evict_way,
    output wire              evict_held,   // the victim held a valid line

    // tag commit, held until the line's beats have left the write buffer
    output wire                  commit_pending,
    output wire                  commit_fire,
    output wire [    WORD_W-1:0] commit_set,
    output wire [           1:0] commit_way,
    output wire [`VD_CTAG_W-1:0] commit_tag,
    output wire [ FIP_W_OUT-1:0] commit_line,
    input  wire                  commit_held,

    // data bank writes
    output wire                     write_valid,
    output wire [              1:0] write_way,
    output wire [       WORD_W-1:0] write_word,
    output wire [`VD_ROWDATA_W-1:0] write_data,
    output wire [    FIP_W_OUT-1:0] write_line
);

  // SIZES
  localparam WAYS = `VD_WAYS;
  localparam FIP_W = $clog2(FIP_DEPTH);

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
      s2_entry_reg <= s1_entry_reg;
      s2_beat_reg  <= s1_beat_reg;
      s2_data_reg  <= s1_data_reg;
      s2_err_reg   <= s1_err_reg;
      s2_last_reg  <= s1_last_reg;
      s2_set_reg   <= s1_set;
      s2_tag_reg   <= s1_fctx_reg[CTX_TAG_LSB+:`VD_CTAG_W];
      s2_mask_reg  <= s1_fctx_reg[CTX_MASK_LSB+:WAYS];
      s2_epoch_reg <= s1_fctx_reg[CTX_EPOCH];
      s2_base_reg  <= s1_set * line_beats;
      s2_held_reg  <= probe_valid;
    end
    if (s1_expire_reg) begin
      s2_expire_entry_reg <= s1_expire_entry_reg;
    end
  end

  // FILL-IN-PROGRESS TABLE
  reg [  FIP_DEPTH-1:0] fip_busy_reg;
  reg [  FIP_DEPTH-1:0] fip_commit_reg;  // clean last beat seen, tag write due
  reg [  FIP_DEPTH-1:0] fip_poison_reg;
  reg [`VD_ENTRY_W-1:0] fip_entry_reg                                          [0:FIP_DEPTH-1];
  reg [     WORD_W-1:0] fip_set_reg                                            [0:FIP_DEPTH-1];
  reg [            1:0] fip_way_reg                                            [0:FIP_DEPTH-1];
  reg [ `VD_CTAG_W-1:0] fip_tag_reg                                            [0:FIP_DEPTH-1];

  // BEAT MATCH
  // The entry and set compares run in stage 1 against the table as it stands, and stage 2 adds
  // what the table took in the cycle between.
  reg [      FIP_W-1:0] match_index;
  reg                   match_found;
  reg [      FIP_W-1:0] expire_index;
  reg                   expire_found;
  reg [      FIP_W-1:0] free_index;
  reg                   free_found;
  reg [       WAYS-1:0] filling;
  reg [       WAYS-1:0] last_commit_ways;

  always @(*) begin
    match_index = {FIP_W{1'b0}};
    match_found = 1'b0;
    expire_index = {FIP_W{1'b0}};
    expire_found = 1'b0;
    free_index = {FIP_W{1'b0}};
    free_found = 1'b0;
    filling = {WAYS{1'b0}};
    for (k = FIP_DEPTH - 1; k >= 0; k = k - 1) begin
      if (fip_busy_reg[k] && !fip_commit_reg[k] && (fip_entry_reg[k] == s1_entry_reg)) begin
        match_index = k[FIP_W-1:0];
        match_found = 1'b1;
      end
      if (fip_busy_reg[k] && !fip_commit_reg[k] && (fip_entry_reg[k] == s2_expire_entry_reg)) begin
        expire_index = k[FIP_W-1:0];
        expire_found = 1'b1;
      end
      if (!fip_busy_reg[k]) begin
        free_index = k[FIP_W-1:0];
        free_found = 1'b1;
      end
      if (fip_busy_reg[k] && (fip_set_reg[k] == s1_set)) begin
        filling[fip_way_reg[k]] = 1'b1;
      end
    end
  end

  // VICTIM CHOICE
  // The valid bits were read a cycle ago, so a tag committed in that cycle is added back.
  reg               commit_seen_reg;
  reg  [WORD_W-1:0] commit_seen_set_reg;
  reg  [       1:0] commit_seen_way_reg;
  reg  [       1:0] rotate_reg;

  wire              beat_live = s2_valid_reg && (s2_epoch_reg == epoch) && !flush;
  wire              first_beat = beat_live && (s2_beat_reg == {`VD_BEAT_W{1'b0}});
  wire [  WAYS-1:0] held;
  reg               s2_match_found_reg;
  reg  [ FIP_W-1:0] s2_match_index_reg;
  reg  [  WAYS-1:0] s2_filling_reg;
  reg  [  WAYS-1:0] s2_pinned_reg;
  reg               last_alloc_reg;
  reg  [WORD_W-1:0] last_alloc_set_reg;
  reg  [       1:0] last_alloc_way_reg;
  reg               last_push_reg;
  reg  [WORD_W-1:0] last_push_set_reg;
  reg  [       1:0] last_push_way_reg;
  reg  [  WAYS-1:0] filling_now;
  reg  [  WAYS-1:0] pinned_now;

  always @(*) begin
    filling_now = s2_filling_reg;
    pinned_now  = s2_pinned_reg;
    if (last_alloc_reg && (last_alloc_set_reg == s2_set_reg)) begin
      filling_now[last_alloc_way_reg] = 1'b1;
    end
    if (last_push_reg && (last_push_set_reg == s2_set_reg)) begin
      pinned_now[last_push_way_reg] = 1'b1;
    end
  end

  wire [WAYS-1:0] candidates = s2_mask_reg & ~pinned_now & ~filling_now;
  wire [WAYS-1:0] free_ways = candidates & ~held;
  reg  [     1:0] choice;
  reg             choice_found;

  always @(*) begin
    last_commit_ways = {WAYS{1'b0}};
    if (commit_seen_reg && (commit_seen_set_reg == s2_set_reg)) begin
      last_commit_ways[commit_seen_way_reg] = 1'b1;
    end
  end

  assign held = s2_held_reg | last_commit_ways;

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

  // A first beat with an error allocates nothing, so the old line stays.
  wire allocate = first_beat && !s2_err_reg && free_found && choice_found;
  wire allocate_commit = allocate && s2_last_reg;
  wire continue_beat = beat_live && (s2_beat_reg != {`VD_BEAT_W{1'b0}}) && s2_match_found_reg;
  wire continue_poison = fip_poison_reg[s2_match_index_reg] || s2_err_reg;
  wire alloc_same_entry = allocate && (s2_entry_reg == s1_entry_reg);

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_match_found_reg <= match_found || alloc_same_entry;
      s2_match_index_reg <= alloc_same_entry ? free_index : match_index;
      s2_filling_reg <= filling;
      s2_pinned_reg <= pinned;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      last_alloc_reg <= 1'b0;
      last_push_reg  <= 1'b0;
    end else begin
      last_alloc_reg <= allocate;
      last_push_reg  <= hit_push_valid;
    end
  end

  always @(posedge clk) begin
    last_alloc_set_reg <= s2_set_reg;
    last_alloc_way_reg <= choice;
    last_push_set_reg  <= hit_push_set;
    last_push_way_reg  <= hit_push_way;
  end
  wire expire_hit = s2_expire_reg && expire_found && !flush;
  // COMMIT CANDIDATE
  // One entry due for its tag write is moved into registers, so the tag bank sees flops, and it
  // fires once none of its beats wait in the write buffer.
  reg cand_valid_reg;
  reg [FIP_W-1:0] cand_index_reg;
  reg [WORD_W-1:0] cand_set_reg;
  reg [1:0] cand_way_reg;
  reg [`VD_CTAG_W-1:0] cand_tag_reg;
  wire commit_now = cand_valid_reg && !commit_held && !flush;
  wire [FIP_DEPTH-1:0] due = fip_commit_reg & ~(commit_now ? (1 << cand_index_reg) : 0) &
      ~(cand_valid_reg ? (1 << cand_index_reg) : 0);
  reg [FIP_W-1:0] due_index;

  always @(*) begin
    due_index = {FIP_W{1'b0}};
    for (k = FIP_DEPTH - 1; k >= 0; k = k - 1) begin
      if (due[k]) begin
        due_index = k[FIP_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort || flush) begin
      cand_valid_reg <= 1'b0;
    end else if (!cand_valid_reg || commit_now) begin
      cand_valid_reg <= (due != {FIP_DEPTH{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (!cand_valid_reg || commit_now) begin
      cand_index_reg <= due_index;
      cand_set_reg   <= fip_set_reg[due_index];
      cand_way_reg   <= fip_way_reg[due_index];
      cand_tag_reg   <= fip_tag_reg[due_index];
    end
  end

  always @(*) begin
    evict_valid = allocate;
    evict_set   = s2_set_reg;
    evict_way   = choice;
  end

  assign evict_held = held[choice];

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      rotate_reg <= 2'd0;
    end else if (allocate && held[choice]) begin
      rotate_reg <= choice + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      commit_seen_reg <= 1'b0;
    end else begin
      commit_seen_reg <= commit_now && !flush;
    end
  end

  always @(posedge clk) begin
    commit_seen_set_reg <= cand_set_reg;
    commit_seen_way_reg <= cand_way_reg;
  end

  // TABLE UPDATE
  always @(posedge clk) begin
    if (!rst_n || abort || flush) begin
      fip_busy_reg   <= {FIP_DEPTH{1'b0}};
      fip_commit_reg <= {FIP_DEPTH{1'b0}};
    end else begin
      if (commit_now) begin
        fip_busy_reg[cand_index_reg]   <= 1'b0;
        fip_commit_reg[cand_index_reg] <= 1'b0;
      end
      if (continue_beat && s2_last_reg) begin
        if (continue_poison) begin
          fip_busy_reg[s2_match_index_reg] <= 1'b0;
        end else begin
          fip_commit_reg[s2_match_index_reg] <= 1'b1;
        end
      end
      if (expire_hit) begin
        fip_busy_reg[expire_index] <= 1'b0;
      end
      if (allocate) begin
        fip_busy_reg[free_index]   <= 1'b1;
        fip_commit_reg[free_index] <= allocate_commit;
      end
    end
  end

  always @(posedge clk) begin
    if (allocate) begin
      fip_entry_reg[free_index] <= s2_entry_reg;
      fip_set_reg[free_index] <= s2_set_reg;
      fip_way_reg[free_index] <= choice;
      fip_tag_reg[free_index] <= s2_tag_reg;
      fip_poison_reg[free_index] <= 1'b0;
    end
    if (continue_beat) begin
      fip_poison_reg[s2_match_index_reg] <= continue_poison;
    end
  end

  // OUTPUTS
  assign commit_pending = cand_valid_reg;
  assign commit_fire = commit_now;
  assign commit_set = cand_set_reg;
  assign commit_way = cand_way_reg;
  assign commit_tag = cand_tag_reg;
  assign commit_line = cand_index_reg;
  assign write_line = allocate ? free_index : s2_match_index_reg;

  assign write_valid = allocate || continue_beat;
  assign write_way = allocate ? choice : fip_way_reg[s2_match_index_reg];
  assign write_word = s2_base_reg + {{(WORD_W - `VD_BEAT_W) {1'b0}}, s2_beat_reg};
  assign write_data = s2_data_reg;

  assign first_valid = s2_valid_reg && (s2_beat_reg == {`VD_BEAT_W{1'b0}});
  assign first_set = s2_set_reg;

  assign idle = !s1_valid_reg && !s2_valid_reg && !s1_expire_reg && !s2_expire_reg &&
      (fip_busy_reg == {FIP_DEPTH{1'b0}});

endmodule
