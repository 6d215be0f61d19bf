// Table copies of the cache and the keep-cache decision at a job's first lookup.
`include "vd_defines.vh"

module vd_cache_keep (
    input wire clk,
    input wire rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // port name shared by every unit of the top level
    input wire abort,
    /* verilator lint_on SYMRSVDWORD */

    // table copy writes
    input wire                  tbl_wr_valid,
    input wire                  tbl_wr_bank,
    input wire [ `VD_TBL_W-1:0] tbl_wr_index,
    /* verilator lint_off UNUSEDSIGNAL */
    // multiplier, shift, policy and mode do not matter to the cache
    input wire [  `VD_TD_W-1:0] tbl_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`VD_ROW1_W-1:0] tbl_wr_row1,

    // job start
    input wire cj_valid,
    input wire cj_bank,
    input wire cj_keep,

    // lookup side
    input  wire                   mask_bank,
    input  wire [  `VD_TBL_W-1:0] mask_table,
    output wire [   `VD_WAYS-1:0] mask,
    input  wire                   look_bank,
    output wire                   look_pending,  // bank still waits for its decision
    input  wire                   decide_req,
    output wire                   flush,         // invalidate everything this cycle
    output wire [`VD_BEATS_W-1:0] line_beats,    // L of the resident set
    output wire                   busy
);

  // SIZES
  localparam TABLES = `VD_MAX_TABLES;
  localparam SLOTS = 3;
  localparam SLOT_W = 2;
  localparam SLOT_CODES = 4;  // the fourth code names no copy and reads as empty
  localparam REC_W = `VD_ADDR_W + `VD_RCNT_W + 64 + `VD_BEATS_W + 1 + `VD_WAYS + `VD_PLACE_W;

  // DECISION STATES
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_WALK = 2'd1;
  localparam [STATE_W-1:0] ST_DRAIN = 2'd2;
  localparam [STATE_W-1:0] ST_RESULT = 2'd3;

  integer k;

  // BROADCAST REGISTER
  reg tw_valid_reg;
  reg tw_bank_reg;
  reg [`VD_TBL_W-1:0] tw_index_reg;
  reg [REC_W-1:0] tw_rec_reg;
  reg tw_enabled_reg;
  reg tw_port1_reg;  // enabled and on port 1
  reg [`VD_ROW1_W-1:0] tw_row1_reg;

  wire wr_enabled = tbl_wr_data[`VD_TD_VALID] && (tbl_wr_data[`VD_TD_MASK] != {`VD_WAYS{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      tw_valid_reg <= 1'b0;
    end else begin
      tw_valid_reg <= tbl_wr_valid;
    end
  end

  always @(posedge clk) begin
    if (tbl_wr_valid) begin
      tw_bank_reg <= tbl_wr_bank;
      tw_index_reg <= tbl_wr_index;
      tw_enabled_reg <= wr_enabled;
      tw_port1_reg <= wr_enabled && (tbl_wr_data[`VD_TD_PLACE] != `VD_PLACE_PORT0);
      tw_row1_reg <= tbl_wr_row1;
      tw_rec_reg <= {
        tbl_wr_data[`VD_TD_PLACE],
        tbl_wr_data[`VD_TD_BASE],
        tbl_wr_data[`VD_TD_ROWS],
        tbl_wr_data[`VD_TD_SEED],
        tbl_wr_data[`VD_TD_BEATS],
        tbl_wr_data[`VD_TD_HASHED],
        tbl_wr_data[`VD_TD_MASK]
      };
    end
  end

  wire [`VD_BEATS_W-1:0] tw_beats = tw_rec_reg[`VD_WAYS+1+:`VD_BEATS_W];
  wire [   `VD_WAYS-1:0] tw_mask = tw_rec_reg[`VD_WAYS-1:0];
  wire                   tw_first = (tw_index_reg == {`VD_TBL_W{1'b0}});

  // SLOT ASSIGNMENT
  // Three copies hold the two banks and the resident set. A bank that starts a new table set
  // takes the copy that neither the other bank nor the resident set uses.
  reg  [     SLOT_W-1:0] bank_slot_reg                                  [0:1];
  reg  [     SLOT_W-1:0] resident_slot_reg;
  reg                    resident_valid_reg;
  reg  [     SLOT_W-1:0] fresh_slot;
  wire [     SLOT_W-1:0] write_slot;

  always @(*) begin
    fresh_slot = 2'd2;
    for (k = SLOTS - 1; k >= 0; k = k - 1) begin
      if ((k[SLOT_W-1:0] != bank_slot_reg[!tw_bank_reg]) &&
          !(resident_valid_reg && (k[SLOT_W-1:0] == resident_slot_reg))) begin
        fresh_slot = k[SLOT_W-1:0];
      end
    end
  end

  assign write_slot = tw_first ? fresh_slot : bank_slot_reg[tw_bank_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_slot_reg[0] <= 2'd0;
      bank_slot_reg[1] <= 2'd1;
    end else if (tw_valid_reg && tw_first) begin
      bank_slot_reg[tw_bank_reg] <= fresh_slot;
    end
  end

  // ENABLED TABLES, LINE LENGTH AND PORT 1 PER COPY
  reg [     TABLES-1:0] slot_enabled_reg[0:SLOT_CODES-1];
  reg [`VD_BEATS_W-1:0] slot_line_reg   [0:SLOT_CODES-1];
  reg [ SLOT_CODES-1:0] slot_port1_reg;
  reg [ `VD_ROW1_W-1:0] slot_row1_reg   [0:SLOT_CODES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < SLOT_CODES; k = k + 1) begin
        slot_enabled_reg[k] <= {TABLES{1'b0}};
        slot_line_reg[k] <= {`VD_BEATS_W{1'b0}};
      end
      slot_port1_reg <= {SLOT_CODES{1'b0}};
    end else if (tw_valid_reg) begin
      if (tw_first) begin
        slot_enabled_reg[write_slot] <= {{(TABLES - 1) {1'b0}}, tw_enabled_reg};
        slot_line_reg[write_slot] <= tw_enabled_reg ? tw_beats : {`VD_BEATS_W{1'b0}};
        slot_port1_reg[write_slot] <= tw_port1_reg;
      end else begin
        slot_enabled_reg[write_slot][tw_index_reg] <= tw_enabled_reg;
        if (tw_enabled_reg && (tw_beats > slot_line_reg[write_slot])) begin
          slot_line_reg[write_slot] <= tw_beats;
        end
        if (tw_port1_reg) begin
          slot_port1_reg[write_slot] <= 1'b1;
        end
      end
    end
  end

  // Every record of a job carries the job's offset, and a copy is read only once its job has
  // written it.
  always @(posedge clk) begin
    if (tw_valid_reg) begin
      slot_row1_reg[write_slot] <= tw_row1_reg;
    end
  end

  // MASKS FOR LOOKUPS
  reg [`VD_WAYS-1:0] mask_reg[0:2*TABLES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < 2 * TABLES; k = k + 1) begin
        mask_reg[k] <= {`VD_WAYS{1'b0}};
      end
    end else if (tw_valid_reg) begin
      mask_reg[{tw_bank_reg, tw_index_reg}] <= tw_enabled_reg ? tw_mask : {`VD_WAYS{1'b0}};
    end
  end

  assign mask = mask_reg[{mask_bank, mask_table}];

  // JOB START FLAGS
  reg [1:0] pending_reg;
  reg [1:0] keep_reg;
  reg [1:0] early_valid_reg;  // compare already done against the present resident set
  reg [1:0] early_refuse_reg;
  reg [STATE_W-1:0] state_reg;
  reg decide_bank_reg;
  reg refuse_reg;
  reg early_reg;  // the walk runs ahead of the job's first lookup
  reg [1:0] drain_reg;
  wire walk_done;
  wire walk_cancel;
  wire resident_change = (state_reg == ST_RESULT) && refuse_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      pending_reg <= 2'b00;
      keep_reg <= 2'b00;
    end else begin
      if (state_reg == ST_RESULT) begin
        pending_reg[decide_bank_reg] <= 1'b0;
      end
      if (cj_valid) begin
        pending_reg[cj_bank] <= 1'b1;
        keep_reg[cj_bank] <= cj_keep;
      end
    end
  end

  // EARLY COMPARE
  // A job that asks to keep the cache is compared with the resident set as soon as it starts,
  // so its first lookup usually finds the answer waiting. The answer is dropped when the
  // resident set or the bank's tables change before that lookup.
  always @(posedge clk) begin
    if (!rst_n || abort || resident_change) begin
      early_valid_reg <= 2'b00;
    end else begin
      if (walk_done && early_reg) begin
        early_valid_reg[decide_bank_reg]  <= 1'b1;
        early_refuse_reg[decide_bank_reg] <= refuse_reg;
      end
      if (tw_valid_reg && tw_first) begin
        early_valid_reg[tw_bank_reg] <= 1'b0;
      end
      if (cj_valid) begin
        early_valid_reg[cj_bank] <= 1'b0;
      end
    end
  end

  // Without a resident set every lookup needs a decision, even one that no job start announced.
  assign look_pending = pending_reg[look_bank] || !resident_valid_reg;

  // COPY RAMS
  reg  [`VD_TBL_W-1:0] walk_index_reg;
  wire                 walk_read = (state_reg == ST_WALK);
  wire [    REC_W-1:0] slot_rd_data                       [0:SLOT_CODES-1];

  assign slot_rd_data[SLOTS] = {REC_W{1'b0}};

  // COPY REQUESTS
  // Each copy has its own request registers, loaded a cycle ahead. The write's copy is chosen
  // from the slot assignment and resident set as this cycle's updates leave them.
  wire [SLOT_W-1:0] job_slot = bank_slot_reg[decide_bank_reg];
  wire walk_start;
  wire walk_more;
  wire walk_read_next = walk_start || walk_more;
  wire [`VD_TBL_W-1:0] walk_index_next;
  reg [SLOT_W-1:0] bank_slot_next[0:1];
  reg resident_valid_next;
  reg [SLOT_W-1:0] resident_slot_next;
  reg [SLOT_W-1:0] fresh_slot_next;
  wire [SLOT_W-1:0] write_slot_next;

  always @(*) begin
    for (k = 0; k < 2; k = k + 1) begin
      bank_slot_next[k] = bank_slot_reg[k];
      if (tw_valid_reg && tw_first && (tw_bank_reg == k[0])) begin
        bank_slot_next[k] = fresh_slot;
      end
    end
    resident_valid_next = resident_valid_reg;
    resident_slot_next  = resident_slot_reg;
    if (abort) begin
      resident_valid_next = 1'b0;
      resident_slot_next  = 2'd2;
    end else if (flush) begin
      resident_valid_next = 1'b1;
      resident_slot_next  = job_slot;
    end
    fresh_slot_next = 2'd2;
    for (k = SLOTS - 1; k >= 0; k = k - 1) begin
      if ((k[SLOT_W-1:0] != bank_slot_next[!tbl_wr_bank]) &&
          !(resident_valid_next && (k[SLOT_W-1:0] == resident_slot_next))) begin
        fresh_slot_next = k[SLOT_W-1:0];
      end
    end
  end

  assign write_slot_next = (tbl_wr_index == {`VD_TBL_W{1'b0}}) ? fresh_slot_next :
      bank_slot_next[tbl_wr_bank];

  reg [SLOTS-1:0] copy_wr_en_reg;
  reg [`VD_TBL_W-1:0] copy_wr_addr_reg[0:SLOTS-1];
  reg [SLOTS-1:0] copy_rd_en_reg;
  reg [`VD_TBL_W-1:0] copy_rd_addr_reg[0:SLOTS-1];

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_copy
      (* keep *)
      always @(posedge clk) begin
        if (!rst_n) begin
          copy_wr_en_reg[slot] <= 1'b0;
        end else begin
          copy_wr_en_reg[slot] <= tbl_wr_valid && (write_slot_next == slot);
        end
      end

      (* keep *)
      always @(posedge clk) begin
        if (!rst_n || abort) begin
          copy_rd_en_reg[slot] <= 1'b0;
        end else begin
          copy_rd_en_reg[slot] <= walk_read_next;
        end
      end

      (* keep *)
      always @(posedge clk) begin
        if (tbl_wr_valid) begin
          copy_wr_addr_reg[slot] <= tbl_wr_index;
        end
        copy_rd_addr_reg[slot] <= walk_index_next;
      end

      vd_ram_1r1w #(
          .WIDTH(REC_W),
          .DEPTH(TABLES)
      ) u_copy (
          .clk    (clk),
          .wr_en  (copy_wr_en_reg[slot]),
          .wr_addr(copy_wr_addr_reg[slot]),
          .wr_data(tw_rec_reg),
          .rd_en  (copy_rd_en_reg[slot]),
          .rd_addr(copy_rd_addr_reg[slot]),
          .rd_data(slot_rd_data[slot])
      );
    end
  endgenerate

  // DECISION
  // A copy matches the resident set on its own flags when its L is the same and, if it reads
  // port 1, so is its offset. The tables are compared by the walk.
  wire [1:0] early_want;
  wire early_bank = !early_want[0];
  wire [SLOT_W-1:0] look_slot = bank_slot_reg[look_bank];
  wire [SLOT_W-1:0] early_slot = bank_slot_reg[early_bank];
  wire look_matches = (slot_line_reg[look_slot] == slot_line_reg[resident_slot_reg]) &&
      (!slot_port1_reg[look_slot] ||
       (slot_row1_reg[look_slot] == slot_row1_reg[resident_slot_reg]));
  wire early_matches = (slot_line_reg[early_slot] == slot_line_reg[resident_slot_reg]) &&
      (!slot_port1_reg[early_slot] ||
       (slot_row1_reg[early_slot] == slot_row1_reg[resident_slot_reg]));

  wire quick_refuse = !keep_reg[look_bank] || !resident_valid_reg || !look_matches;
  wire walk_last = (walk_index_reg == TABLES[`VD_TBL_W-1:0] - 1'b1);
  wire early_line_ok = resident_valid_reg && early_matches;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_early
      assign early_want[bank] = pending_reg[bank] && keep_reg[bank] && !early_valid_reg[bank] &&
          !(cj_valid && (cj_bank == bank)) && !(tw_valid_reg && tw_first && (tw_bank_reg == bank));
    end
  endgenerate

  // An early walk gives way to a lookup of the other bank, and stops when its bank's tables or
  // job start change under it.
  assign walk_cancel = early_reg && ((state_reg == ST_WALK) || (state_reg == ST_DRAIN)) &&
      ((decide_req && (look_bank != decide_bank_reg)) ||
       (cj_valid && (cj_bank == decide_bank_reg)) ||
       (tw_valid_reg && tw_first && (tw_bank_reg == decide_bank_reg)));
  assign walk_done = (state_reg == ST_DRAIN) && (drain_reg == 2'd0) && !walk_cancel;

  // WALK STEP
  // The state machine below moves on the same terms.
  wire idle_decide = (state_reg == ST_IDLE) && decide_req;
  wire idle_early = (state_reg == ST_IDLE) && !decide_req && (early_want != 2'b00) && early_line_ok;

  assign walk_start = (idle_decide && !quick_refuse && !early_valid_reg[look_bank]) || idle_early;
  assign walk_more = (state_reg == ST_WALK) && !walk_last && !walk_cancel;
  assign walk_index_next = (!rst_n || abort || idle_decide || idle_early) ?
      {`VD_TBL_W{1'b0}} : (state_reg == ST_WALK) ? walk_index_reg + 1'b1 : walk_index_reg;

  reg cmp_valid_reg;
  reg [REC_W-1:0] cmp_job_reg;
  reg [REC_W-1:0] cmp_resident_reg;
  reg cmp_job_enabled_reg;
  reg cmp_resident_enabled_reg;
  reg read_valid_reg;
  reg [`VD_TBL_W-1:0] read_index_reg;
  reg [`VD_BEATS_W-1:0] line_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      state_reg <= ST_IDLE;
      refuse_reg <= 1'b0;
      walk_index_reg <= {`VD_TBL_W{1'b0}};
      drain_reg <= 2'd0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (decide_req) begin
            decide_bank_reg <= look_bank;
            early_reg <= 1'b0;
            walk_index_reg <= {`VD_TBL_W{1'b0}};
            if (quick_refuse) begin
              refuse_reg <= 1'b1;
              state_reg  <= ST_RESULT;
            end else if (early_valid_reg[look_bank]) begin
              refuse_reg <= early_refuse_reg[look_bank];
              state_reg  <= ST_RESULT;
            end else begin
              refuse_reg <= 1'b0;
              state_reg  <= ST_WALK;
            end
          end else if ((early_want != 2'b00) && early_line_ok) begin
            decide_bank_reg <= early_bank;
            early_reg <= 1'b1;
            refuse_reg <= 1'b0;
            walk_index_reg <= {`VD_TBL_W{1'b0}};
            state_reg <= ST_WALK;
          end
        end
        ST_WALK: begin
          walk_index_reg <= walk_index_reg + 1'b1;
          if (walk_last) begin
            drain_reg <= 2'd2;
            state_reg <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          drain_reg <= drain_reg - 1'b1;
          if (drain_reg == 2'd0) begin
            state_reg <= early_reg ? ST_IDLE : ST_RESULT;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
      if (walk_cancel) begin
        state_reg <= ST_IDLE;
      end
      if (cmp_valid_reg && cmp_job_enabled_reg &&
          (!cmp_resident_enabled_reg || (cmp_job_reg != cmp_resident_reg))) begin
        refuse_reg <= 1'b1;
      end
    end
  end

  // Read data is registered once before the compare, which leaves the 172-bit equality alone
  // in its stage.
  always @(posedge clk) begin
    if (!rst_n || abort || walk_cancel) begin
      read_valid_reg <= 1'b0;
      cmp_valid_reg  <= 1'b0;
    end else begin
      read_valid_reg <= walk_read;
      cmp_valid_reg  <= read_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (walk_read) begin
      read_index_reg <= walk_index_reg;
    end
    if (read_valid_reg) begin
      cmp_job_reg <= slot_rd_data[job_slot];
      cmp_resident_reg <= slot_rd_data[resident_slot_reg];
      cmp_job_enabled_reg <= slot_enabled_reg[job_slot][read_index_reg];
      cmp_resident_enabled_reg <= slot_enabled_reg[resident_slot_reg][read_index_reg];
    end
  end

  // RESIDENT SET
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      resident_valid_reg <= 1'b0;
      resident_slot_reg <= 2'd2;
      line_reg <= {`VD_BEATS_W{1'b0}};
    end else if ((state_reg == ST_RESULT) && refuse_reg) begin
      resident_valid_reg <= 1'b1;
      resident_slot_reg <= job_slot;
      line_reg <= slot_line_reg[job_slot];
    end
  end

  assign flush = (state_reg == ST_RESULT) && refuse_reg;
  assign line_beats = line_reg;
  assign busy = (state_reg != ST_IDLE);

endmodule
