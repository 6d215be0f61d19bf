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
    input wire                 tbl_wr_valid,
    input wire                 tbl_wr_bank,
    input wire [`VD_TBL_W-1:0] tbl_wr_index,
    /* verilator lint_off UNUSEDSIGNAL */
    // multiplier, shift, policy and mode do not matter to the cache
    input wire [ `VD_TD_W-1:0] tbl_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */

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
  localparam REC_W = `VD_ADDR_W + `VD_RCNT_W + 64 + `VD_BEATS_W + 1 + `VD_WAYS;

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
      tw_rec_reg <= {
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

  // ENABLED TABLES AND LINE LENGTH PER COPY
  reg [     TABLES-1:0] slot_enabled_reg[0:SLOT_CODES-1];
  reg [`VD_BEATS_W-1:0] slot_line_reg   [0:SLOT_CODES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < SLOT_CODES; k = k + 1) begin
        slot_enabled_reg[k] <= {TABLES{1'b0}};
        slot_line_reg[k] <= {`VD_BEATS_W{1'b0}};
      end
    end else if (tw_valid_reg) begin
      if (tw_first) begin
        slot_enabled_reg[write_slot] <= {{(TABLES - 1) {1'b0}}, tw_enabled_reg};
        slot_line_reg[write_slot] <= tw_enabled_reg ? tw_beats : {`VD_BEATS_W{1'b0}};
      end else begin
        slot_enabled_reg[write_slot][tw_index_reg] <= tw_enabled_reg;
        if (tw_enabled_reg && (tw_beats > slot_line_reg[write_slot])) begin
          slot_line_reg[write_slot] <= tw_beats;
        end
      end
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
  reg [STATE_W-1:0] state_reg;
  reg decide_bank_reg;
  reg refuse_reg;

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

  // Without a resident set every lookup needs a decision, even one that no job start announced.
  assign look_pending = pending_reg[look_bank] || !resident_valid_reg;

  // COPY RAMS
  reg  [`VD_TBL_W-1:0] walk_index_reg;
  wire                 walk_read = (state_reg == ST_WALK);
  wire [    REC_W-1:0] slot_rd_data                       [0:SLOT_CODES-1];

  assign slot_rd_data[SLOTS] = {REC_W{1'b0}};

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_copy
      vd_ram_1r1w #(
          .WIDTH(REC_W),
          .DEPTH(TABLES)
      ) u_copy (
          .clk    (clk),
          .wr_en  (tw_valid_reg && (write_slot == slot)),
          .wr_addr(tw_index_reg),
          .wr_data(tw_rec_reg),
          .rd_en  (walk_read),
          .rd_addr(walk_index_reg),
          .rd_data(slot_rd_data[slot])
      );
    end
  endgenerate

  // DECISION
  wire [SLOT_W-1:0] job_slot = bank_slot_reg[decide_bank_reg];
  wire quick_refuse = !keep_reg[look_bank] || !resident_valid_reg ||
      (slot_line_reg[bank_slot_reg[look_bank]] != slot_line_reg[resident_slot_reg]);
  wire walk_last = (walk_index_reg == TABLES[`VD_TBL_W-1:0] - 1'b1);

  reg [1:0] drain_reg;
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
            refuse_reg <= quick_refuse;
            walk_index_reg <= {`VD_TBL_W{1'b0}};
            state_reg <= quick_refuse ? ST_RESULT : ST_WALK;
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
            state_reg <= ST_RESULT;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
      if (cmp_valid_reg && cmp_job_enabled_reg &&
          (!cmp_resident_enabled_reg || (cmp_job_reg != cmp_resident_reg))) begin
        refuse_reg <= 1'b1;
      end
    end
  end

  // Read data is registered once before the compare, which leaves the 170-bit equality alone
  // in its stage.
  always @(posedge clk) begin
    if (!rst_n || abort) begin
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
