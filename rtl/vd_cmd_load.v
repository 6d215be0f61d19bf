// Descriptor, table and feature map loader of the command processor.
`include "vd_defines.vh"

module vd_cmd_load #(
    parameter ROW_PORTS = 2
) (
    input wire clk,
    input wire rst_n,

    // launch control from the command processor
    input  wire                      launch_ok,
    input  wire [`VD_RING_IDX_W-1:0] launch_index,
    input  wire                      launch_bank,
    input  wire                      stop,
    input  wire [    `VD_ADDR_W-1:0] cfg_ring_base,
    input  wire [               3:0] cfg_ring_log2,
    output wire                      launched,
    output wire                      desc_sent,
    output wire                      desc_done,
    output wire                      desc_err,
    output wire                      desc_bad,
    output wire [              31:0] desc_tag,
    output wire [    `VD_ADDR_W-1:0] desc_record_addr,
    output wire                      load_fail,
    output wire                      load_fail_fetch,
    output wire                      job_taken,
    output wire                      load_bank,
    output wire                      idle,

    // read port 0 of the 256-bit arbiter
    output wire                     rd_req_valid,
    input  wire                     rd_req_ready,
    output wire [   `VD_ADDR_W-1:0] rd_req_addr,
    output wire [              7:0] rd_req_len,
    input  wire                     rd_resp_valid,
    input  wire [`VD_BUSDATA_W-1:0] rd_resp_data,
    input  wire                     rd_resp_err,
    input  wire                     rd_resp_last,

    // table and feature broadcast
    output wire                  tbl_wr_valid,
    output wire                  tbl_wr_bank,
    output wire [ `VD_TBL_W-1:0] tbl_wr_index,
    output wire [  `VD_TD_W-1:0] tbl_wr_data,
    output wire [`VD_ROW1_W-1:0] tbl_wr_row1,
    output wire                  fm_wr_valid,
    output wire                  fm_wr_bank,
    output wire [`VD_FEAT_W-1:0] fm_wr_index,
    output wire [  `VD_FM_W-1:0] fm_wr_data,

    // job start
    output wire                 job_valid,
    input  wire                 job_ready,
    output wire                 job_bank,
    output wire [`VD_JOB_W-1:0] job_data,

    // interaction job, offered ahead of the job start
    output wire                ij_valid,
    input  wire                ij_ready,
    output wire                ij_bank,
    output wire [`VD_IJ_W-1:0] ij_data,
    // table set complete, to the cache
    output wire                cj_valid,
    output wire                cj_keep
);

  localparam BEAT_BYTES = `VD_BUSDATA_W / 8;
  localparam DESC_BEATS = `VD_JD_BYTES / BEAT_BYTES;
  localparam BEAT_SHIFT = 5;  // log2 of the beat size in bytes
  localparam PAGE_BEATS = 128;  // beats in a 4 KB page
  localparam MAX_BURST = 32;
  localparam BURST_W = 6;
  localparam COUNT_W = 7;  // beats of one phase, 0 to 64
  localparam OUTSTANDING_W = 8;

  // descriptor fields, beat number and bit position in the beat
  // Each helper looks at its own part of the byte offset only.
  /* verilator lint_off UNUSEDSIGNAL */
  function integer beat_of;
    input [7:0] byte_offset;
    begin
      beat_of = {29'd0, byte_offset[7:BEAT_SHIFT]};
    end
  endfunction

  function integer lsb_of;
    input [7:0] byte_offset;
    begin
      lsb_of = {24'd0, byte_offset[BEAT_SHIFT-1:0], 3'd0};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam CONTROL_BEAT = beat_of(`VD_JD_CONTROL);
  localparam CONTROL_LSB = lsb_of(`VD_JD_CONTROL);
  localparam SAMPLES_BEAT = beat_of(`VD_JD_SAMPLES);
  localparam SAMPLES_LSB = lsb_of(`VD_JD_SAMPLES);
  localparam FEATURES_BEAT = beat_of(`VD_JD_FEATURES);
  localparam FEATURES_LSB = lsb_of(`VD_JD_FEATURES);
  localparam TABLES_BEAT = beat_of(`VD_JD_TABLES);
  localparam TABLES_LSB = lsb_of(`VD_JD_TABLES);
  localparam STRIDE_BEAT = beat_of(`VD_JD_STRIDE);
  localparam STRIDE_LSB = lsb_of(`VD_JD_STRIDE);
  localparam TABLE_ADDR_BEAT = beat_of(`VD_JD_TABLE_ADDR);
  localparam TABLE_ADDR_LSB = lsb_of(`VD_JD_TABLE_ADDR);
  localparam FMAP_ADDR_BEAT = beat_of(`VD_JD_FMAP_ADDR);
  localparam FMAP_ADDR_LSB = lsb_of(`VD_JD_FMAP_ADDR);
  localparam OFFSETS_BEAT = beat_of(`VD_JD_OFFSETS_ADDR);
  localparam OFFSETS_LSB = lsb_of(`VD_JD_OFFSETS_ADDR);
  localparam IDS_BEAT = beat_of(`VD_JD_IDS_ADDR);
  localparam IDS_LSB = lsb_of(`VD_JD_IDS_ADDR);
  localparam WEIGHTS_BEAT = beat_of(`VD_JD_WEIGHTS_ADDR);
  localparam WEIGHTS_LSB = lsb_of(`VD_JD_WEIGHTS_ADDR);
  localparam NUM_IDS_BEAT = beat_of(`VD_JD_NUM_IDS);
  localparam NUM_IDS_LSB = lsb_of(`VD_JD_NUM_IDS);
  localparam ID_BYTES_BEAT = beat_of(`VD_JD_ID_BYTES);
  localparam ID_BYTES_LSB = lsb_of(`VD_JD_ID_BYTES);
  localparam EMB_BEAT = beat_of(`VD_JD_EMB_ADDR);
  localparam EMB_LSB = lsb_of(`VD_JD_EMB_ADDR);
  localparam STATUS_BEAT = beat_of(`VD_JD_STATUS_ADDR);
  localparam STATUS_LSB = lsb_of(`VD_JD_STATUS_ADDR);
  localparam RECORD_BEAT = beat_of(`VD_JD_RECORD_ADDR);
  localparam RECORD_LSB = lsb_of(`VD_JD_RECORD_ADDR);
  localparam TAG_BEAT = beat_of(`VD_JD_TAG);
  localparam TAG_LSB = lsb_of(`VD_JD_TAG);
  localparam COLS_BEAT = beat_of(`VD_JD_PROJ_COLS);
  localparam COLS_LSB = lsb_of(`VD_JD_PROJ_COLS);
  localparam DENSE_BEAT = beat_of(`VD_JD_DENSE_ADDR);
  localparam DENSE_LSB = lsb_of(`VD_JD_DENSE_ADDR);
  localparam INTER_BEAT = beat_of(`VD_JD_INTER_ADDR);
  localparam INTER_LSB = lsb_of(`VD_JD_INTER_ADDR);
  localparam PROJ_BEAT = beat_of(`VD_JD_PROJ_ADDR);
  localparam PROJ_LSB = lsb_of(`VD_JD_PROJ_ADDR);
  localparam MULT_BEAT = beat_of(`VD_JD_INTER_MULT);
  localparam MULT_LSB = lsb_of(`VD_JD_INTER_MULT);
  localparam SHIFT_BEAT = beat_of(`VD_JD_INTER_SHIFT);
  localparam SHIFT_LSB = lsb_of(`VD_JD_INTER_SHIFT);
  localparam ROW1_BEAT = beat_of(`VD_JD_ROW1_OFFSET);
  localparam ROW1_LSB = lsb_of(`VD_JD_ROW1_OFFSET);

  localparam [31:0] MAX_SAMPLES = 32'd65535;
  localparam [7:0] MAX_TABLES = `VD_MAX_TABLES;
  localparam [7:0] MAX_FEATURES = `VD_MAX_FEATURES;
  localparam [7:0] MAX_INTER_FEATURES = 8'd31;  // F + 1 rows in the Gram matrix, at most 32
  localparam [15:0] MAX_COLS = 16'd256;
  localparam [12:0] MAX_PROJ_BEATS = 13'd1024;  // R0 * P, the 64 KB weight scratchpad

  // LOADER STATES
  localparam [3:0] LD_IDLE = 4'd0;
  localparam [3:0] LD_RING = 4'd1;
  localparam [3:0] LD_DESC_REQ = 4'd2;
  localparam [3:0] LD_DESC_WAIT = 4'd3;
  localparam [3:0] LD_SIZE = 4'd4;
  localparam [3:0] LD_REQ = 4'd5;
  localparam [3:0] LD_STEP = 4'd6;
  localparam [3:0] LD_WAIT = 4'd7;
  localparam [3:0] LD_OFFER = 4'd8;
  localparam [3:0] LD_DRAIN = 4'd9;
  localparam [3:0] LD_INTER = 4'd10;

  // The last flag is implied by the beat count, so it is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_last = rd_resp_last;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [3:0] state_reg;
  reg bank_reg;
  reg fmap_phase_reg;
  reg [`VD_ADDR_W-1:0] addr_reg;
  reg carry_reg;
  reg [COUNT_W-1:0] remain_reg;
  reg [BURST_W-1:0] burst_reg;
  reg [OUTSTANDING_W-1:0] outstanding_reg;
  reg req_valid_reg;
  reg [7:0] req_len_reg;
  reg job_valid_reg;
  reg [`VD_RING_IDX_W-1:0] ring_mask_reg;

  // captured descriptor
  reg [`VD_ADDR_W-1:0] table_addr_reg;
  reg [`VD_ADDR_W-1:0] fmap_addr_reg;
  reg [`VD_ADDR_W-1:0] offsets_addr_reg;
  reg [`VD_ADDR_W-1:0] ids_addr_reg;
  reg [`VD_ADDR_W-1:0] weights_addr_reg;
  reg [31:0] num_ids_reg;
  reg packed_reg;
  reg [31:0] id_bytes_reg;
  reg [15:0] samples_reg;
  reg [COUNT_W-1:0] features_reg;
  reg [COUNT_W-1:0] tables_reg;
  reg [COUNT_W-1:0] fmap_beats_reg;
  reg [COUNT_W-1:0] feature_last_reg;
  reg [31:0] stride_reg;
  reg [`VD_ADDR_W-1:0] emb_addr_reg;
  reg [`VD_ADDR_W-1:0] status_addr_reg;
  reg [`VD_ADDR_W-1:0] record_addr_reg;
  reg [31:0] tag_reg;
  reg interact_reg;
  reg project_reg;
  reg int32_reg;
  reg diag_reg;
  reg [8:0] cols_reg;
  reg [`VD_ADDR_W-1:0] dense_addr_reg;
  reg [`VD_ADDR_W-1:0] inter_addr_reg;
  reg [`VD_ADDR_W-1:0] proj_addr_reg;
  reg [31:0] inter_mult_reg;
  reg [4:0] inter_shift_reg;
  reg [`VD_ROW1_W-1:0] row1_reg;
  reg proj_over_reg;
  reg ij_valid_reg;
  wire [`VD_BEATS_W-1:0] max_beats;
  reg keep_reg;

  // response side
  reg resp_valid_reg;
  reg [`VD_BUSDATA_W-1:0] resp_data_reg;
  reg resp_err_reg;
  reg [2:0] desc_beats_reg;
  reg [COUNT_W-1:0] table_beats_reg;
  reg desc_err_reg;
  reg desc_bad_reg;
  reg table_err_reg;
  wire fmap_err;
  wire fmap_bad;

  wire quiet;
  wire stream_ok = !desc_err_reg && !desc_bad_reg;

  // RING ADDRESS
  // The mask is registered because the ring size only changes while the ring is idle.
  always @(posedge clk) begin
    if (!rst_n) begin
      ring_mask_reg <= {`VD_RING_IDX_W{1'b0}};
    end else begin
      ring_mask_reg <= ~({`VD_RING_IDX_W{1'b1}} << cfg_ring_log2);
    end
  end

  wire [31:0] ring_offset = {9'd0, launch_index & ring_mask_reg, 7'd0};

  // BURST SIZE
  wire [7:0] page_room = PAGE_BEATS[7:0] - {1'b0, addr_reg[11:BEAT_SHIFT]};
  wire [                  7:0] remain_cap = (remain_reg > MAX_BURST[COUNT_W-1:0]) ?
      MAX_BURST[7:0] : {1'b0, remain_reg};
  wire [7:0] burst_size = (page_room < remain_cap) ? page_room : remain_cap;
  wire [31:0] burst_bytes = {21'd0, burst_reg, 5'd0};

  wire req_take = req_valid_reg && rd_req_ready;
  wire [`VD_BUSDATA_W-1:0] resp_beat = resp_data_reg;
  wire desc_beat = resp_valid_reg && (desc_beats_reg != DESC_BEATS[2:0]);
  wire table_beat = resp_valid_reg && !desc_beat && (table_beats_reg != tables_reg);
  wire fmap_beat = resp_valid_reg && !desc_beat && !table_beat;

  // LOADER
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= LD_IDLE;
      bank_reg        <= 1'b0;
      fmap_phase_reg  <= 1'b0;
      remain_reg      <= {COUNT_W{1'b0}};
      burst_reg       <= {BURST_W{1'b0}};
      outstanding_reg <= {OUTSTANDING_W{1'b0}};
      req_valid_reg   <= 1'b0;
      job_valid_reg   <= 1'b0;
      ij_valid_reg    <= 1'b0;
    end else begin
      if (req_take) begin
        req_valid_reg <= 1'b0;
      end
      outstanding_reg <= outstanding_reg +
          (req_take ? req_len_reg + 1'b1 : {OUTSTANDING_W{1'b0}}) -
          {{(OUTSTANDING_W - 1) {1'b0}}, rd_resp_valid};

      case (state_reg)
        LD_IDLE: begin
          if (launch_ok && !stop) begin
            state_reg <= LD_RING;
            bank_reg  <= launch_bank;
          end
        end

        LD_RING: begin
          if (launch_ok && !stop) begin
            state_reg     <= LD_DESC_REQ;
            req_valid_reg <= 1'b1;
          end else begin
            state_reg <= LD_IDLE;
          end
        end

        LD_DESC_REQ: begin
          if (req_take) begin
            state_reg <= LD_DESC_WAIT;
          end
        end

        LD_DESC_WAIT: begin
          if (desc_beats_reg == DESC_BEATS[2:0]) begin
            if (stream_ok && !stop) begin
              state_reg      <= LD_SIZE;
              fmap_phase_reg <= 1'b0;
              remain_reg     <= tables_reg;
            end else begin
              state_reg <= LD_DRAIN;
            end
          end
        end

        LD_SIZE: begin
          if (stop) begin
            state_reg <= LD_DRAIN;
          end else begin
            state_reg     <= LD_REQ;
            burst_reg     <= burst_size[BURST_W-1:0];
            req_valid_reg <= 1'b1;
          end
        end

        LD_REQ: begin
          if (req_take) begin
            state_reg  <= LD_STEP;
            remain_reg <= remain_reg - {1'b0, burst_reg};
          end
        end

        LD_STEP: begin
          if (remain_reg != {COUNT_W{1'b0}}) begin
            state_reg <= LD_SIZE;
          end else if (!fmap_phase_reg) begin
            state_reg      <= LD_SIZE;
            fmap_phase_reg <= 1'b1;
            remain_reg     <= fmap_beats_reg;
          end else begin
            state_reg <= LD_WAIT;
          end
        end

        LD_WAIT: begin
          if (quiet) begin
            if (stop || table_err_reg || fmap_err || fmap_bad || proj_over_reg) begin
              state_reg <= LD_IDLE;
            end else if (interact_reg) begin
              state_reg    <= LD_INTER;
              ij_valid_reg <= 1'b1;
            end else begin
              state_reg     <= LD_OFFER;
              job_valid_reg <= 1'b1;
            end
          end
        end

        // The interaction path learns of the job before any of its bags can retire.
        LD_INTER: begin
          if (stop) begin
            state_reg    <= LD_IDLE;
            ij_valid_reg <= 1'b0;
          end else if (ij_ready) begin
            state_reg     <= LD_OFFER;
            ij_valid_reg  <= 1'b0;
            job_valid_reg <= 1'b1;
          end
        end

        // An abort withdraws the offer, as the fetcher drops its work anyway.
        LD_OFFER: begin
          if (job_ready || stop) begin
            state_reg     <= LD_IDLE;
            job_valid_reg <= 1'b0;
          end
        end

        LD_DRAIN: begin
          if (quiet) begin
            state_reg <= LD_IDLE;
          end
        end

        default: state_reg <= LD_IDLE;
      endcase
    end
  end

  // ADDRESS AND LENGTH
  // Addresses advance in two steps, the low word with its carry and then the high word.
  always @(posedge clk) begin
    case (state_reg)
      LD_IDLE: begin
        {carry_reg, addr_reg[31:0]} <= {1'b0, cfg_ring_base[31:0]} + {1'b0, ring_offset};
        addr_reg[63:32] <= cfg_ring_base[63:32];
        req_len_reg <= DESC_BEATS[7:0] - 1'b1;
      end
      LD_RING: begin
        addr_reg[63:32] <= addr_reg[63:32] + {31'd0, carry_reg};
      end
      LD_DESC_WAIT: begin
        addr_reg <= table_addr_reg;
      end
      LD_SIZE: begin
        req_len_reg <= burst_size - 1'b1;
      end
      LD_REQ: begin
        if (req_take) begin
          {carry_reg, addr_reg[31:0]} <= {1'b0, addr_reg[31:0]} + {1'b0, burst_bytes};
        end
      end
      LD_STEP: begin
        if (remain_reg != {COUNT_W{1'b0}}) begin
          addr_reg[63:32] <= addr_reg[63:32] + {31'd0, carry_reg};
        end else begin
          addr_reg <= fmap_addr_reg;
        end
      end
      default: begin
      end
    endcase
  end

  assign rd_req_valid = req_valid_reg;
  assign rd_req_addr  = addr_reg;
  assign rd_req_len   = req_len_reg;

  // RESPONSES
  always @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_reg <= 1'b0;
    end else begin
      resp_valid_reg <= rd_resp_valid;
    end
  end

  always @(posedge clk) begin
    if (rd_resp_valid) begin
      resp_data_reg <= rd_resp_data;
      resp_err_reg  <= rd_resp_err;
    end
  end

  // DESCRIPTOR CAPTURE
  wire [31:0] beat_control = resp_beat[CONTROL_LSB+:32];
  wire [31:0] beat_samples = resp_beat[SAMPLES_LSB+:32];
  wire [7:0] beat_features = resp_beat[FEATURES_LSB+:8];
  wire [7:0] beat_tables = resp_beat[TABLES_LSB+:8];
  wire [31:0] beat_stride = resp_beat[STRIDE_LSB+:32];
  wire [15:0] beat_cols = resp_beat[COLS_LSB+:16];
  wire [7:0] beat_shift = resp_beat[SHIFT_LSB+:8];
  wire beat_interact = beat_control[`VD_JC_INTERACT];
  wire beat_project = beat_control[`VD_JC_PROJECT];
  wire [2:0] beat_offsets_low = resp_beat[OFFSETS_LSB+:3];
  wire [2:0] beat_ids_low = resp_beat[IDS_LSB+:3];

  function in_range;
    input [7:0] value;
    input [7:0] limit;
    begin
      in_range = (value != 8'd0) && (value <= limit);
    end
  endfunction

  wire [31:0] desc_index = {29'd0, desc_beats_reg};
  reg desc_rule_broken;
  always @(*) begin
    desc_rule_broken = 1'b0;
    if (desc_index == CONTROL_BEAT) begin
      desc_rule_broken = desc_rule_broken || ((beat_control & ~`VD_JC_DEFINED_MASK) != 32'd0) ||
          (beat_project && !beat_interact);
    end
    if (desc_index == FEATURES_BEAT) begin
      desc_rule_broken = desc_rule_broken || (beat_interact && (beat_features > MAX_INTER_FEATURES));
    end
    if (desc_index == COLS_BEAT) begin
      desc_rule_broken = desc_rule_broken ||
          (beat_project && ((beat_cols == 16'd0) || (beat_cols > MAX_COLS)));
    end
    if (desc_index == DENSE_BEAT) begin
      desc_rule_broken = desc_rule_broken || (interact_reg && (resp_beat[DENSE_LSB+:6] != 6'd0));
    end
    if (desc_index == INTER_BEAT) begin
      desc_rule_broken = desc_rule_broken || (interact_reg && (resp_beat[INTER_LSB+:5] != 5'd0));
    end
    if (desc_index == PROJ_BEAT) begin
      desc_rule_broken = desc_rule_broken || (project_reg && (resp_beat[PROJ_LSB+:6] != 6'd0));
    end
    if (desc_index == SHIFT_BEAT) begin
      desc_rule_broken = desc_rule_broken || (interact_reg && (beat_shift[7:5] != 3'd0));
    end
    if (desc_index == SAMPLES_BEAT) begin
      desc_rule_broken = desc_rule_broken || (beat_samples == 32'd0) ||
          (beat_samples > MAX_SAMPLES);
    end
    if (desc_index == FEATURES_BEAT) begin
      desc_rule_broken = desc_rule_broken || !in_range(beat_features, MAX_FEATURES);
    end
    if (desc_index == TABLES_BEAT) begin
      desc_rule_broken = desc_rule_broken || !in_range(beat_tables, MAX_TABLES);
    end
    if (desc_index == STRIDE_BEAT) begin
      desc_rule_broken = desc_rule_broken || (beat_stride == 32'd0) || (beat_stride[5:0] != 6'd0);
    end
    if (desc_index == TABLE_ADDR_BEAT) begin
      desc_rule_broken = desc_rule_broken || (resp_beat[TABLE_ADDR_LSB+:5] != 5'd0);
    end
    if (desc_index == FMAP_ADDR_BEAT) begin
      desc_rule_broken = desc_rule_broken || (resp_beat[FMAP_ADDR_LSB+:5] != 5'd0);
    end
    // Packed offsets come in 8-byte pairs, and a packed ID stream may start at any byte.
    if (desc_index == OFFSETS_BEAT) begin
      desc_rule_broken = desc_rule_broken || (beat_offsets_low[1:0] != 2'd0) ||
          (packed_reg && beat_offsets_low[2]);
    end
    if (desc_index == IDS_BEAT) begin
      desc_rule_broken = desc_rule_broken || (!packed_reg && (beat_ids_low != 3'd0));
    end
    if (desc_index == EMB_BEAT) begin
      desc_rule_broken = desc_rule_broken || (resp_beat[EMB_LSB+:6] != 6'd0);
    end
    if (desc_index == STATUS_BEAT) begin
      desc_rule_broken = desc_rule_broken || (resp_beat[STATUS_LSB+:5] != 5'd0);
    end
    if (desc_index == RECORD_BEAT) begin
      desc_rule_broken = desc_rule_broken || (resp_beat[RECORD_LSB+:5] != 5'd0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || state_reg == LD_RING) begin
      desc_beats_reg  <= 3'd0;
      table_beats_reg <= {COUNT_W{1'b0}};
      desc_err_reg    <= 1'b0;
      desc_bad_reg    <= 1'b0;
      table_err_reg   <= 1'b0;
    end else begin
      if (desc_beat) begin
        desc_beats_reg <= desc_beats_reg + 1'b1;
        desc_err_reg   <= desc_err_reg || resp_err_reg;
        desc_bad_reg   <= desc_bad_reg || desc_rule_broken;
      end
      if (table_beat) begin
        table_beats_reg <= table_beats_reg + 1'b1;
        table_err_reg   <= table_err_reg || resp_err_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (desc_beat) begin
      if (desc_index == CONTROL_BEAT) begin
        keep_reg <= beat_control[`VD_JC_KEEP_CACHE];
      end
      if (desc_index == SAMPLES_BEAT) begin
        samples_reg <= beat_samples[15:0];
      end
      if (desc_index == FEATURES_BEAT) begin
        features_reg <= beat_features[COUNT_W-1:0];
        feature_last_reg <= beat_features[COUNT_W-1:0] - 1'b1;
        fmap_beats_reg   <= {2'd0, beat_features[COUNT_W-1:2]} +
            {{(COUNT_W - 1) {1'b0}}, (beat_features[1:0] != 2'd0)};
      end
      if (desc_index == TABLES_BEAT) begin
        tables_reg <= beat_tables[COUNT_W-1:0];
      end
      if (desc_index == STRIDE_BEAT) begin
        stride_reg <= beat_stride;
      end
      if (desc_index == TABLE_ADDR_BEAT) begin
        table_addr_reg <= resp_beat[TABLE_ADDR_LSB+:64];
      end
      if (desc_index == FMAP_ADDR_BEAT) begin
        fmap_addr_reg <= resp_beat[FMAP_ADDR_LSB+:64];
      end
      if (desc_index == OFFSETS_BEAT) begin
        offsets_addr_reg <= resp_beat[OFFSETS_LSB+:64];
      end
      if (desc_index == IDS_BEAT) begin
        ids_addr_reg <= resp_beat[IDS_LSB+:64];
      end
      if (desc_index == WEIGHTS_BEAT) begin
        weights_addr_reg <= resp_beat[WEIGHTS_LSB+:64];
      end
      if (desc_index == NUM_IDS_BEAT) begin
        num_ids_reg <= resp_beat[NUM_IDS_LSB+:32];
      end
      if (desc_index == ID_BYTES_BEAT) begin
        id_bytes_reg <= resp_beat[ID_BYTES_LSB+:32];
      end
      if (desc_index == EMB_BEAT) begin
        emb_addr_reg <= resp_beat[EMB_LSB+:64];
      end
      if (desc_index == STATUS_BEAT) begin
        status_addr_reg <= resp_beat[STATUS_LSB+:64];
      end
      if (desc_index == RECORD_BEAT) begin
        record_addr_reg <= resp_beat[RECORD_LSB+:64];
      end
      if (desc_index == TAG_BEAT) begin
        tag_reg <= resp_beat[TAG_LSB+:32];
      end
      if (desc_index == CONTROL_BEAT) begin
        interact_reg <= beat_interact;
        project_reg  <= beat_project;
        int32_reg    <= beat_control[`VD_JC_INTER_INT32];
        diag_reg     <= beat_control[`VD_JC_GRAM_DIAG];
        packed_reg   <= beat_control[`VD_JC_PACKED_IDS];
      end
      if (desc_index == COLS_BEAT) begin
        cols_reg <= beat_cols[8:0];
      end
      if (desc_index == DENSE_BEAT) begin
        dense_addr_reg <= resp_beat[DENSE_LSB+:64];
      end
      if (desc_index == INTER_BEAT) begin
        inter_addr_reg <= resp_beat[INTER_LSB+:64];
      end
      if (desc_index == PROJ_BEAT) begin
        proj_addr_reg <= resp_beat[PROJ_LSB+:64];
      end
      if (desc_index == MULT_BEAT) begin
        inter_mult_reg <= resp_beat[MULT_LSB+:32];
      end
      if (desc_index == SHIFT_BEAT) begin
        inter_shift_reg <= beat_shift[4:0];
      end
      if (desc_index == ROW1_BEAT) begin
        row1_reg <= resp_beat[ROW1_LSB+:`VD_ROW1_W];
      end
    end
  end

  // PROJECTION SIZE RULE
  // R0 is known only once the feature map has passed, and the loader waits for that anyway.
  wire [12:0] proj_beats = cols_reg * max_beats;

  always @(posedge clk) begin
    proj_over_reg <= interact_reg && project_reg && (proj_beats > MAX_PROJ_BEATS);
  end

  // TABLE PARSE
  wire [63:0] rows_raw = resp_beat[`VD_TDM_ROWS];
  wire [7:0] shift_raw = resp_beat[`VD_TDM_SHIFT];
  wire [`VD_BEATS_W-1:0] table_row_beats = resp_beat[`VD_TDM_BEATS];
  wire [`VD_POL_W-1:0] table_policy = resp_beat[`VD_TDM_POLICY];
  wire [`VD_MODE_W-1:0] table_mode = resp_beat[`VD_TDM_MODE];
  wire [`VD_FMT_W-1:0] table_format = resp_beat[`VD_TDM_FORMAT];
  wire [`VD_FRAC_W-1:0] table_frac = resp_beat[`VD_TDM_FRAC];
  wire [`VD_PLACE_W-1:0] table_place = resp_beat[`VD_TDM_PLACE];
  wire rows_ok = (rows_raw != 64'd0) && (rows_raw[63:33] == 31'd0) &&
      !(rows_raw[32] && (rows_raw[31:0] != 32'd0));
  wire beats_ok = (table_row_beats != 4'd0) && (table_row_beats <= 4'd8);
  wire format_ok = !table_format[`VD_FMT_NIBBLE] || (table_row_beats <= `VD_MAX_INT4_BEATS);
  wire frac_ok = (table_frac <= `VD_MAX_FRAC);
  wire place_ok = (ROW_PORTS == 2) ? (table_place != `VD_PLACE_BAD) :
      (table_place == `VD_PLACE_PORT0);
  wire table_ok = !resp_err_reg && (resp_beat[5:0] == 6'd0) && rows_ok &&
      (shift_raw[7:5] == 3'd0) && beats_ok && (table_policy != 2'd3) &&
      !resp_beat[`VD_TDM_RSVD0] && format_ok && frac_ok && !resp_beat[`VD_TDM_RSVD2] && place_ok;

  reg [`VD_TD_W-1:0] table_record;
  always @(*) begin
    table_record                = {`VD_TD_W{1'b0}};
    table_record[`VD_TD_BASE]   = resp_beat[`VD_TDM_BASE];
    table_record[`VD_TD_ROWS]   = rows_raw[`VD_RCNT_W-1:0];
    table_record[`VD_TD_SEED]   = resp_beat[`VD_TDM_SEED];
    table_record[`VD_TD_MULT]   = resp_beat[`VD_TDM_MULT];
    table_record[`VD_TD_SHIFT]  = shift_raw[4:0];
    table_record[`VD_TD_BEATS]  = table_row_beats;
    table_record[`VD_TD_HASHED] = resp_beat[`VD_TDM_HASHED];
    table_record[`VD_TD_POLICY] = table_policy;
    table_record[`VD_TD_MODE]   = table_mode;
    table_record[`VD_TD_MASK]   = resp_beat[`VD_TDM_MASK];
    table_record[`VD_TD_VALID]  = table_ok;
    table_record[`VD_TD_PLACE]  = table_place;
  end

  reg                 tbl_valid_reg;
  reg [`VD_TBL_W-1:0] tbl_index_reg;
  reg [ `VD_TD_W-1:0] tbl_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_valid_reg <= 1'b0;
    end else begin
      tbl_valid_reg <= table_beat;
    end
  end

  always @(posedge clk) begin
    if (table_beat) begin
      tbl_index_reg <= table_beats_reg[`VD_TBL_W-1:0];
      tbl_data_reg  <= table_record;
    end
  end

  assign tbl_wr_valid = tbl_valid_reg;
  assign tbl_wr_bank  = bank_reg;
  assign tbl_wr_index = tbl_index_reg;
  assign tbl_wr_data  = tbl_data_reg;

  // One job loads at a time, and its table writes have all left before the next descriptor is read.
  assign tbl_wr_row1  = row1_reg;

  // FEATURE MAP
  wire fmap_busy;

  vd_cmd_fmap u_fmap (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (state_reg == LD_RING),
      .bank        (bank_reg),
      .tables      (tables_reg),
      .feature_last(feature_last_reg),
      .stride      (stride_reg),
      .table_valid (table_beat),
      .table_index (table_beats_reg[`VD_TBL_W-1:0]),
      .table_ok    (table_ok),
      .table_beats (table_row_beats),
      .table_mode  (table_mode),
      .table_format(table_format),
      .table_frac  (table_frac),
      .beat_valid  (fmap_beat),
      .beat_data   (resp_beat),
      .beat_err    (resp_err_reg),
      .fm_wr_valid (fm_wr_valid),
      .fm_wr_bank  (fm_wr_bank),
      .fm_wr_index (fm_wr_index),
      .fm_wr_data  (fm_wr_data),
      .fmap_bad    (fmap_bad),
      .fmap_err    (fmap_err),
      .max_beats   (max_beats),
      .busy        (fmap_busy)
  );

  assign quiet = (outstanding_reg == {OUTSTANDING_W{1'b0}}) && !req_valid_reg &&
      !resp_valid_reg && !tbl_valid_reg && !fmap_busy;

  // JOB RECORD
  reg [`VD_JOB_W-1:0] job_record;
  always @(*) begin
    job_record                       = {`VD_JOB_W{1'b0}};
    job_record[`VD_JOB_OFFSETS_ADDR] = offsets_addr_reg;
    job_record[`VD_JOB_IDS_ADDR]     = ids_addr_reg;
    job_record[`VD_JOB_WEIGHTS_ADDR] = weights_addr_reg;
    job_record[`VD_JOB_NUM_IDS]      = num_ids_reg;
    job_record[`VD_JOB_SAMPLES]      = samples_reg;
    job_record[`VD_JOB_FEATURES]     = features_reg;
    job_record[`VD_JOB_EMB_ADDR]     = emb_addr_reg;
    job_record[`VD_JOB_STRIDE]       = stride_reg;
    job_record[`VD_JOB_STATUS_ADDR]  = status_addr_reg;
    job_record[`VD_JOB_PACKED]       = packed_reg;
    job_record[`VD_JOB_ID_BYTES]     = id_bytes_reg;
  end

  assign job_valid = job_valid_reg;
  assign job_bank  = bank_reg;
  assign job_data  = job_record;

  // INTERACTION JOB RECORD
  reg [`VD_IJ_W-1:0] ij_record;
  always @(*) begin
    ij_record                    = {`VD_IJ_W{1'b0}};
    ij_record[`VD_IJ_PROJECT]    = project_reg;
    ij_record[`VD_IJ_INT32]      = int32_reg;
    ij_record[`VD_IJ_DIAG]       = diag_reg;
    ij_record[`VD_IJ_FEATURES]   = features_reg[5:0];
    ij_record[`VD_IJ_R0]         = max_beats;
    ij_record[`VD_IJ_COLS]       = cols_reg;
    ij_record[`VD_IJ_SAMPLES]    = samples_reg;
    ij_record[`VD_IJ_SHIFT]      = inter_shift_reg;
    ij_record[`VD_IJ_MULT]       = inter_mult_reg;
    ij_record[`VD_IJ_DENSE_ADDR] = dense_addr_reg;
    ij_record[`VD_IJ_INTER_ADDR] = inter_addr_reg;
    ij_record[`VD_IJ_PROJ_ADDR]  = proj_addr_reg;
  end

  assign ij_valid = ij_valid_reg;
  assign ij_bank = bank_reg;
  assign ij_data = ij_record;

  // EVENTS TO THE COMMAND PROCESSOR
  assign launched = (state_reg == LD_RING) && launch_ok && !stop;
  assign desc_sent = (state_reg == LD_DESC_REQ) && req_take;
  assign desc_done = (state_reg == LD_DESC_WAIT) && (desc_beats_reg == DESC_BEATS[2:0]);
  assign desc_err = desc_err_reg;
  assign desc_bad = desc_bad_reg;
  assign desc_tag = tag_reg;
  assign desc_record_addr = record_addr_reg;
  assign load_fail = (state_reg == LD_WAIT) && quiet && !stop &&
      (table_err_reg || fmap_err || fmap_bad || proj_over_reg);
  assign load_fail_fetch = table_err_reg || fmap_err;
  assign job_taken = (state_reg == LD_OFFER) && job_ready;

  // Sent as the offer is made, when every table write has left, so it precedes the job record.
  assign cj_valid = (state_reg == LD_WAIT) && quiet && !stop &&
      !(table_err_reg || fmap_err || fmap_bad || proj_over_reg);
  assign cj_keep = keep_reg;
  assign load_bank = bank_reg;
  assign idle = (state_reg == LD_IDLE) && quiet;

endmodule
