// Dense vector and projection weight reads of the interaction path.
`include "vd_defines.vh"

module vd_inter_rd #(
    parameter DENSE_ENTRIES = 4  // dense entries of the tile, one per feature bank
) (
    input  wire clk,
    input  wire rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // port name shared by every unit of the top level
    input  wire abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire idle,

    // dense vectors of the next job in order
    input  wire                   dj_valid,
    output wire                   dj_take,
    input  wire [ `VD_ADDR_W-1:0] dj_addr,
    input  wire [`VD_BEATS_W-1:0] dj_r0,
    input  wire [           15:0] dj_samples,

    // weights of the next projection job in order
    input  wire                  wj_valid,
    output wire                  wj_take,
    input  wire [`VD_ADDR_W-1:0] wj_addr,
    input  wire [          11:0] wj_beats,  // 2 * R0 * P
    input  wire                  wj_bank,

    // tile
    output wire                     dn_valid,
    output wire [`VD_BUSDATA_W-1:0] dn_data,
    output wire                     dn_err,
    output wire                     dn_last,
    input  wire                     dn_release,
    input  wire                     sample_taken,  // every embedding of a sample is in the tile
    input  wire                     wl_valid,
    output wire                     wl_ready,
    output wire                     wt_valid,
    output wire [             10:0] wt_addr,
    output wire [`VD_BUSDATA_W-1:0] wt_data,
    output wire                     wt_err,
    output wire                     wt_done,
    output wire                     wt_done_err,

    // projection error to the command processor
    output wire pe_valid,
    output wire pe_bank,

    // read ports 4 (dense) and 5 (projection) of the 256-bit arbiter
    output wire [              1:0] rd_req_valid,
    input  wire [              1:0] rd_req_ready,
    output wire [ 2*`VD_ADDR_W-1:0] rd_req_addr,
    output wire [             15:0] rd_req_len,
    input  wire [              1:0] rd_resp_valid,
    input  wire [`VD_BUSDATA_W-1:0] rd_resp_data,
    input  wire                     rd_resp_err,
    /* verilator lint_off UNUSEDSIGNAL */
    // beats are counted here, the last flag is implied
    input  wire                     rd_resp_last
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam BEAT_SHIFT = 5;
  localparam PAGE_BEATS = 128;
  localparam MAX_BURST = 32;
  localparam SAMPLE_BEATS_W = 5;  // 2 * R0, up to 16
  localparam WBEATS_W = 12;
  localparam CREDIT_W = $clog2(DENSE_ENTRIES + 1);
  localparam LEAD = 3;  // dense reads allowed past the samples the tile has taken
  localparam LEAD_W = $clog2(LEAD + DENSE_ENTRIES + 1);

  // DENSE STATES
  localparam [2:0] DN_IDLE = 3'd0;
  localparam [2:0] DN_WAIT = 3'd1;
  localparam [2:0] DN_SIZE = 3'd2;
  localparam [2:0] DN_REQ = 3'd3;
  localparam [2:0] DN_CARRY = 3'd4;

  // WEIGHT STATES
  localparam [2:0] WT_IDLE = 3'd0;
  localparam [2:0] WT_SIZE = 3'd1;
  localparam [2:0] WT_REQ = 3'd2;
  localparam [2:0] WT_CARRY = 3'd3;
  localparam [2:0] WT_WAIT = 3'd4;

  // DENSE REQUESTS
  reg [2:0] dn_state_reg;
  reg [`VD_ADDR_W-1:0] dn_addr_reg;
  reg dn_carry_reg;
  reg [15:0] dn_samples_reg;
  reg [SAMPLE_BEATS_W-1:0] dn_sample_beats_reg;
  reg [SAMPLE_BEATS_W-1:0] dn_remain_reg;
  reg [SAMPLE_BEATS_W-1:0] dn_len_reg;
  reg dn_req_valid_reg;
  reg [CREDIT_W-1:0] credit_reg;
  reg [LEAD_W-1:0] lead_reg;
  wire dn_req_take = rd_req_valid[0] && rd_req_ready[0];
  wire dn_start = (dn_state_reg == DN_WAIT) && (credit_reg != {CREDIT_W{1'b0}}) &&
      (lead_reg != {LEAD_W{1'b0}});

  wire [7:0] dn_page_room = PAGE_BEATS[7:0] - {1'b0, dn_addr_reg[11:BEAT_SHIFT]};
  wire [SAMPLE_BEATS_W-1:0] dn_size = ({3'd0, dn_remain_reg} > dn_page_room) ?
      dn_page_room[SAMPLE_BEATS_W-1:0] : dn_remain_reg;

  assign dj_take = (dn_state_reg == DN_IDLE) && dj_valid && !abort;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      dn_state_reg     <= DN_IDLE;
      dn_req_valid_reg <= 1'b0;
    end else begin
      case (dn_state_reg)
        DN_IDLE: begin
          if (dj_take) begin
            dn_state_reg <= DN_WAIT;
          end
        end

        // one dense entry of the tile is reserved for every sample read, and sample s waits
        // until the tile has taken the embeddings of sample s-3
        DN_WAIT: begin
          if (dn_start) begin
            dn_state_reg <= DN_SIZE;
          end
        end

        DN_SIZE: begin
          dn_state_reg     <= DN_REQ;
          dn_req_valid_reg <= 1'b1;
        end

        DN_REQ: begin
          if (dn_req_take) begin
            dn_state_reg     <= DN_CARRY;
            dn_req_valid_reg <= 1'b0;
          end
        end

        DN_CARRY: begin
          if (dn_remain_reg != {SAMPLE_BEATS_W{1'b0}}) begin
            dn_state_reg <= DN_SIZE;
          end else if (dn_samples_reg == 16'd0) begin
            dn_state_reg <= DN_IDLE;
          end else begin
            dn_state_reg <= DN_WAIT;
          end
        end

        default: dn_state_reg <= DN_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    case (dn_state_reg)
      DN_IDLE: begin
        dn_addr_reg         <= dj_addr;
        dn_samples_reg      <= dj_samples;
        dn_sample_beats_reg <= {dj_r0, 1'b0};
      end
      DN_WAIT: begin
        dn_remain_reg <= dn_sample_beats_reg;
        if (dn_start) begin
          dn_samples_reg <= dn_samples_reg - 1'b1;
        end
      end
      DN_SIZE: begin
        dn_len_reg <= dn_size;
      end
      DN_REQ: begin
        if (dn_req_take) begin
          {dn_carry_reg, dn_addr_reg[31:0]} <= {1'b0, dn_addr_reg[31:0]} +
              {23'd0, dn_len_reg, 5'd0};
          dn_remain_reg <= dn_remain_reg - dn_len_reg;
        end
      end
      DN_CARRY: begin
        dn_addr_reg[63:32] <= dn_addr_reg[63:32] + {31'd0, dn_carry_reg};
      end
      default: begin
      end
    endcase
  end

  // ENTRY CREDITS AND EMBEDDING LEAD
  // The lead runs across jobs, so a job's first samples also wait for the embeddings of the
  // previous job's last samples, which is stricter than the ordering rule asks.
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      credit_reg <= DENSE_ENTRIES[CREDIT_W-1:0];
      lead_reg   <= LEAD[LEAD_W-1:0];
    end else begin
      case ({
        dn_start, dn_release
      })
        2'b10:   credit_reg <= credit_reg - 1'b1;
        2'b01:   credit_reg <= credit_reg + 1'b1;
        default: credit_reg <= credit_reg;
      endcase
      case ({
        dn_start, sample_taken
      })
        2'b10:   lead_reg <= lead_reg - 1'b1;
        2'b01:   lead_reg <= lead_reg + 1'b1;
        default: lead_reg <= lead_reg;
      endcase
    end
  end

  // WEIGHT REQUESTS
  reg [2:0] wt_state_reg;
  reg [`VD_ADDR_W-1:0] wt_addr_reg;
  reg wt_carry_reg;
  reg [WBEATS_W-1:0] wt_remain_reg;
  reg [WBEATS_W-1:0] wt_total_reg;
  reg [5:0] wt_len_reg;
  reg wt_req_valid_reg;
  reg wt_bank_reg;
  wire wt_req_take = rd_req_valid[1] && rd_req_ready[1];

  wire [7:0] wt_page_room = PAGE_BEATS[7:0] - {1'b0, wt_addr_reg[11:BEAT_SHIFT]};
  wire [         7:0] wt_remain_cap = (wt_remain_reg > MAX_BURST[WBEATS_W-1:0]) ?
      MAX_BURST[7:0] : wt_remain_reg[7:0];
  wire [5:0] wt_size = (wt_page_room < wt_remain_cap) ? wt_page_room[5:0] : wt_remain_cap[5:0];

  reg [WBEATS_W-1:0] wt_count_reg;  // beats received
  reg wt_err_reg;
  reg wt_done_reg;
  reg wt_done_err_reg;
  wire wt_all_in = (wt_state_reg == WT_WAIT) && (wt_count_reg == wt_total_reg);

  assign wl_ready = (wt_state_reg == WT_IDLE) && wj_valid && !abort;
  assign wj_take  = wl_valid && wl_ready;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      wt_state_reg     <= WT_IDLE;
      wt_req_valid_reg <= 1'b0;
    end else begin
      case (wt_state_reg)
        WT_IDLE: begin
          if (wj_take) begin
            wt_state_reg <= WT_SIZE;
          end
        end

        WT_SIZE: begin
          wt_state_reg     <= WT_REQ;
          wt_req_valid_reg <= 1'b1;
        end

        WT_REQ: begin
          if (wt_req_take) begin
            wt_state_reg     <= WT_CARRY;
            wt_req_valid_reg <= 1'b0;
          end
        end

        WT_CARRY: begin
          wt_state_reg <= (wt_remain_reg != {WBEATS_W{1'b0}}) ? WT_SIZE : WT_WAIT;
        end

        WT_WAIT: begin
          if (wt_all_in) begin
            wt_state_reg <= WT_IDLE;
          end
        end

        default: wt_state_reg <= WT_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    case (wt_state_reg)
      WT_IDLE: begin
        wt_addr_reg   <= wj_addr;
        wt_remain_reg <= wj_beats;
        wt_total_reg  <= wj_beats;
        wt_bank_reg   <= wj_bank;
      end
      WT_SIZE: begin
        wt_len_reg <= wt_size;
      end
      WT_REQ: begin
        if (wt_req_take) begin
          {wt_carry_reg, wt_addr_reg[31:0]} <= {1'b0, wt_addr_reg[31:0]} +
              {22'd0, wt_len_reg, 5'd0};
          wt_remain_reg <= wt_remain_reg - {6'd0, wt_len_reg};
        end
      end
      WT_CARRY: begin
        wt_addr_reg[63:32] <= wt_addr_reg[63:32] + {31'd0, wt_carry_reg};
      end
      default: begin
      end
    endcase
  end

  // A request still waiting when an abort starts is withdrawn at once, so no read of this
  // path enters the arbiter after the abort.
  assign rd_req_valid = {wt_req_valid_reg && !abort, dn_req_valid_reg && !abort};
  assign rd_req_addr  = {wt_addr_reg, dn_addr_reg};
  assign rd_req_len   = {2'd0, wt_len_reg - 1'b1, 3'd0, dn_len_reg - 1'b1};

  // RESPONSES
  // Beats of reads issued before an abort still arrive and are dropped.
  reg  [WBEATS_W-1:0] dn_out_reg;  // beats requested and not yet received
  reg  [WBEATS_W-1:0] wt_out_reg;
  reg                 drop_reg;
  wire                dn_beat = rd_resp_valid[0];
  wire                wt_beat = rd_resp_valid[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      dn_out_reg <= {WBEATS_W{1'b0}};
      wt_out_reg <= {WBEATS_W{1'b0}};
      drop_reg   <= 1'b0;
    end else begin
      dn_out_reg <= dn_out_reg + (dn_req_take ? {7'd0, dn_len_reg} : {WBEATS_W{1'b0}}) -
          {{(WBEATS_W - 1) {1'b0}}, dn_beat};
      wt_out_reg <= wt_out_reg + (wt_req_take ? {6'd0, wt_len_reg} : {WBEATS_W{1'b0}}) -
          {{(WBEATS_W - 1) {1'b0}}, wt_beat};
      if (abort) begin
        drop_reg <= 1'b1;
      end else if ((dn_out_reg == {WBEATS_W{1'b0}}) && (wt_out_reg == {WBEATS_W{1'b0}})) begin
        drop_reg <= 1'b0;
      end
    end
  end

  // dense beats per sample in flight, at most one per dense entry
  wire [SAMPLE_BEATS_W-1:0] sb_beats;
  wire                      sb_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // credits bound the queue and responses follow requests, which the checker confirms
  wire                      sb_valid;
  wire                      sb_in_ready;
  wire [      CREDIT_W-1:0] sb_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [SAMPLE_BEATS_W-1:0] dn_rbeat_reg;
  wire                      dn_live = dn_beat && !drop_reg && !abort;

  vd_fifo #(
      .WIDTH(SAMPLE_BEATS_W),
      .DEPTH(DENSE_ENTRIES)
  ) u_sample_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abort),
      .in_valid (dn_start),
      .in_ready (sb_in_ready),
      .in_data  (dn_sample_beats_reg),
      .out_valid(sb_valid),
      .out_ready(sb_pop),
      .out_data (sb_beats),
      .count    (sb_count)
  );

  wire dn_final = (dn_rbeat_reg + 1'b1 == sb_beats);
  assign sb_pop = dn_live && dn_final;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      dn_rbeat_reg <= {SAMPLE_BEATS_W{1'b0}};
    end else if (dn_live) begin
      dn_rbeat_reg <= dn_final ? {SAMPLE_BEATS_W{1'b0}} : dn_rbeat_reg + 1'b1;
    end
  end

  assign dn_valid = dn_live;
  assign dn_data  = rd_resp_data;
  assign dn_err   = rd_resp_err;
  assign dn_last  = dn_final;

  // weight beats in address order, then the done pulse
  wire wt_live = wt_beat && !drop_reg && !abort;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      wt_count_reg    <= {WBEATS_W{1'b0}};
      wt_err_reg      <= 1'b0;
      wt_done_reg     <= 1'b0;
      wt_done_err_reg <= 1'b0;
    end else begin
      wt_done_reg     <= wt_all_in;
      wt_done_err_reg <= wt_all_in && wt_err_reg;
      if (wt_all_in) begin
        wt_count_reg <= {WBEATS_W{1'b0}};
        wt_err_reg   <= 1'b0;
      end else if (wt_live) begin
        wt_count_reg <= wt_count_reg + 1'b1;
        wt_err_reg   <= wt_err_reg || rd_resp_err;
      end
    end
  end

  reg pe_bank_reg;
  always @(posedge clk) begin
    if (wt_all_in) begin
      pe_bank_reg <= wt_bank_reg;
    end
  end

  assign wt_valid = wt_live;
  assign wt_addr = wt_count_reg[10:0];
  assign wt_data = rd_resp_data;
  assign wt_err = rd_resp_err;
  assign wt_done = wt_done_reg;
  assign wt_done_err = wt_done_err_reg;
  assign pe_valid = wt_done_err_reg;
  assign pe_bank = pe_bank_reg;

  assign idle = (dn_state_reg == DN_IDLE) && (wt_state_reg == WT_IDLE) && !drop_reg &&
      (dn_out_reg == {WBEATS_W{1'b0}}) && (wt_out_reg == {WBEATS_W{1'b0}}) && !wt_done_reg;

endmodule
