// Fan-out walker giving one record per node for every beat and every expired read.
`include "vd_defines.vh"

module vd_mshr_walk #(
    parameter NUM_READS = 256,
    parameter INDEX_W   = $clog2(NUM_READS),
    parameter NODE_W    = $clog2(2 * NUM_READS),
    parameter FANOUT_W  = 6
) (
    input wire clk,
    input wire rst_n,
    input wire abort,
    input wire init_done,

    // Beats from the read master
    input  wire                     rb_valid,
    output wire                     rb_ready,
    input  wire [      INDEX_W-1:0] rb_entry,
    input  wire [   `VD_BEAT_W-1:0] rb_beat,
    input  wire [`VD_ROWDATA_W-1:0] rb_data,
    input  wire                     rb_err,
    input  wire                     rb_last,

    // Expired entries waiting for their timeout walk
    input  wire               timeout_valid,
    input  wire [INDEX_W-1:0] timeout_entry,
    output wire               timeout_pop,

    // Entry table
    input wire [         NUM_READS-1:0] entry_live,     // open or closed
    input wire [         NUM_READS-1:0] entry_expired,
    input wire [         NUM_READS-1:0] entry_poison,
    input wire [         NUM_READS-1:0] entry_done,     // last beat taken
    input wire [         NUM_READS-1:0] entry_pending,  // timeout walk owed
    input wire [  NUM_READS*NODE_W-1:0] entry_tail,
    input wire [NUM_READS*FANOUT_W-1:0] entry_fanout,

    // Entry updates, all for event_entry
    output wire [INDEX_W-1:0] event_entry,
    output wire               event_close,
    output wire               event_poison,
    output wire               event_done,
    output wire               event_clear_pending,
    output wire               event_free,

    // Node writes from the key match
    input wire                  node_wr_en,
    input wire [    NODE_W-1:0] node_wr_index,
    input wire [`VD_SLOT_W-1:0] node_wr_slot,
    input wire [ `VD_GEN_W-1:0] node_wr_gen,
    input wire [ `VD_WGT_W-1:0] node_wr_weight,
    input wire [`VD_MODE_W-1:0] node_wr_mode,
    input wire [ `VD_FMT_W-1:0] node_wr_fmt,
    input wire [`VD_FRAC_W-1:0] node_wr_frac,
    input wire [    NODE_W-1:0] node_wr_link,

    // Nodes handed back
    output wire              node_free_valid,
    output wire [NODE_W-1:0] node_free_index,

    // Fan-out records
    output wire                     pb_valid,
    input  wire                     pb_ready,
    output wire [   `VD_SLOT_W-1:0] pb_slot,
    output wire [    `VD_GEN_W-1:0] pb_gen,
    output wire [   `VD_BEAT_W-1:0] pb_beat,
    output wire [`VD_ROWDATA_W-1:0] pb_data,
    output wire [    `VD_WGT_W-1:0] pb_weight,
    output wire [   `VD_MODE_W-1:0] pb_mode,
    output wire [    `VD_FMT_W-1:0] pb_fmt,
    output wire [   `VD_FRAC_W-1:0] pb_frac,
    output wire [   `VD_QHDR_W-1:0] pb_qhdr,
    output wire [  `VD_CAUSE_W-1:0] pb_cause,
    output wire                     pb_last,

    output wire idle
);

  // NODE AND RECORD LAYOUT
  localparam NODE_COUNT = 2 * NUM_READS;
  localparam NODE_REC_W = NODE_W + `VD_SLOT_W + `VD_GEN_W + `VD_WGT_W + `VD_MODE_W + `VD_FMT_W +
      `VD_FRAC_W;
  localparam PB_W = `VD_SLOT_W + `VD_GEN_W + `VD_BEAT_W + `VD_ROWDATA_W + `VD_WGT_W +
      `VD_MODE_W + `VD_FMT_W + `VD_FRAC_W + `VD_QHDR_W + `VD_CAUSE_W + 1;
  localparam OUT_DEPTH = 2;
  localparam [`VD_CAUSE_W-1:0] CAUSE_NONE = {`VD_CAUSE_W{1'b0}};
  localparam [`VD_CAUSE_W-1:0] CAUSE_ROW_ERR = 1 << `VD_CAUSE_ROW_ERR;
  localparam [`VD_CAUSE_W-1:0] CAUSE_TIMEOUT = 1 << `VD_CAUSE_ROW_TIMEOUT;
  localparam [FANOUT_W-1:0] ONE_LEFT = 1;
  localparam [`VD_BEAT_W-1:0] FIRST_BEAT = 0;

  // JOB STAGE
  reg job_valid_reg;
  reg job_first_reg;
  reg [FANOUT_W-1:0] job_left_reg;  // nodes still to read
  reg job_one_left_reg;  // job_left_reg == ONE_LEFT
  reg [NODE_W-1:0] job_node_reg;  // newest node, where the walk starts
  reg [`VD_BEAT_W-1:0] job_beat_reg;
  reg [`VD_ROWDATA_W-1:0] job_data_reg;
  reg [`VD_CAUSE_W-1:0] job_cause_reg;
  reg job_last_reg;  // final record of every node, nodes are freed
  reg job_own_hdr_reg;  // header from the job's own data, not from the store

  // READ STAGE
  reg read_valid_reg;
  reg [`VD_BEAT_W-1:0] read_beat_reg;
  reg [`VD_ROWDATA_W-1:0] read_data_reg;
  reg [`VD_CAUSE_W-1:0] read_cause_reg;
  reg read_last_reg;
  reg [`VD_QHDR_W-1:0] read_qhdr_reg;

  reg prefer_timeout_reg;

  wire out_ready;
  wire [1:0] out_count;
  wire [NODE_REC_W-1:0] node_rd_data;

  // FLOW
  wire read_free = !read_valid_reg || out_ready;
  wire job_issue = job_valid_reg && read_free && !abort;
  wire load_ok = !job_valid_reg || (job_one_left_reg && read_free);

  // ENTRY VIEW
  wire [NODE_W-1:0] tail_array[0:NUM_READS-1];
  wire [FANOUT_W-1:0] fanout_array[0:NUM_READS-1];

  genvar entry;
  generate
    for (entry = 0; entry < NUM_READS; entry = entry + 1) begin : g_view
      assign tail_array[entry]   = entry_tail[entry*NODE_W+:NODE_W];
      assign fanout_array[entry] = entry_fanout[entry*FANOUT_W+:FANOUT_W];
    end
  endgenerate

  // JOB SELECTION
  // Beats and timeout walks take turns when both wait, to avoid starving either.
  assign rb_ready = init_done && load_ok && !(timeout_valid && prefer_timeout_reg);
  wire take_beat = rb_valid && rb_ready;
  wire take_timeout = init_done && load_ok && timeout_valid && (prefer_timeout_reg || !rb_valid);

  assign timeout_pop = take_timeout;
  assign event_entry = take_timeout ? timeout_entry : rb_entry;

  // Both candidates are looked up before the choice, which keeps the entry table's read
  // multiplexers off the path from the job stage to the free list.
  wire                beat_entry_live = entry_live[rb_entry];
  wire                beat_entry_poisoned = entry_poison[rb_entry] || rb_err;
  wire                beat_entry_pending = entry_pending[rb_entry];
  wire                timeout_entry_expired = entry_expired[timeout_entry];
  wire                timeout_entry_done = entry_done[timeout_entry];
  wire [  NODE_W-1:0] tail = take_timeout ? tail_array[timeout_entry] : tail_array[rb_entry];
  wire [FANOUT_W-1:0] fanout = take_timeout ? fanout_array[timeout_entry] : fanout_array[rb_entry];

  // Expired and stale entries only drain their beats.
  wire                beat_live = take_beat && beat_entry_live;
  wire                beat_walk = beat_live && (rb_last || !beat_entry_poisoned);
  wire                timeout_walk = take_timeout && timeout_entry_expired;
  wire                job_load = !abort && (beat_walk || timeout_walk);

  assign event_close = beat_live;
  assign event_poison = beat_live && rb_err;
  assign event_done = take_beat && rb_last;
  assign event_clear_pending = take_timeout;
  assign event_free = (take_beat && rb_last && (beat_entry_live || !beat_entry_pending)) ||
      (take_timeout && timeout_entry_done);

  always @(posedge clk) begin
    if (!rst_n) begin
      prefer_timeout_reg <= 1'b0;
    end else if (take_beat) begin
      prefer_timeout_reg <= 1'b1;
    end else if (take_timeout) begin
      prefer_timeout_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      job_valid_reg <= 1'b0;
    end else if (job_load) begin
      job_valid_reg <= 1'b1;
    end else if (job_issue && job_one_left_reg) begin
      job_valid_reg <= 1'b0;
    end
  end

  // HEADER STORE
  // A first beat writes its entry's word and any later beat reads it, so no word is read in the
  // cycle it is written and a second beat in the next cycle already sees it. The read word holds
  // until the next beat is taken, which is not before the job's last node read. First beats,
  // flagged records and timeout walks take their header from the job's own data.
  wire [`VD_QHDR_W-1:0] hdr_rd_data;
  wire                  take_first = take_beat && (rb_beat == FIRST_BEAT);

  vd_ram_1r1w #(
      .WIDTH(`VD_QHDR_W),
      .DEPTH(NUM_READS)
  ) u_hdr_ram (
      .clk    (clk),
      .wr_en  (rst_n && take_first),
      .wr_addr(rb_entry),
      .wr_data(rb_data[`VD_QHDR_W-1:0]),
      .rd_en  (rst_n && take_beat && !take_first),
      .rd_addr(rb_entry),
      .rd_data(hdr_rd_data)
  );

  always @(posedge clk) begin
    if (job_load) begin
      job_first_reg    <= 1'b1;
      job_left_reg     <= fanout;
      job_one_left_reg <= (fanout == ONE_LEFT);
      job_node_reg     <= tail;
      job_last_reg     <= timeout_walk || rb_last;
      job_own_hdr_reg  <= timeout_walk || beat_entry_poisoned || (rb_beat == FIRST_BEAT);
      if (timeout_walk) begin
        job_beat_reg  <= {`VD_BEAT_W{1'b0}};
        job_data_reg  <= {`VD_ROWDATA_W{1'b0}};
        job_cause_reg <= CAUSE_TIMEOUT;
      end else if (beat_entry_poisoned) begin
        job_beat_reg  <= rb_beat;
        job_data_reg  <= {`VD_ROWDATA_W{1'b0}};
        job_cause_reg <= CAUSE_ROW_ERR;
      end else begin
        job_beat_reg  <= rb_beat;
        job_data_reg  <= rb_data;
        job_cause_reg <= CAUSE_NONE;
      end
    end else if (job_issue) begin
      job_first_reg    <= 1'b0;
      job_left_reg     <= job_left_reg - 1'b1;
      job_one_left_reg <= (job_left_reg == ONE_LEFT + 1'b1);
    end
  end

  // NODE LIST READ
  // Lists are linked from the newest node back, and each node read gives the next address.
  wire [NODE_W-1:0] node_link = node_rd_data[NODE_REC_W-1-:NODE_W];
  wire [NODE_W-1:0] node_rd_addr = job_first_reg ? job_node_reg : node_link;
  wire [NODE_REC_W-1:0] node_wr_data = {
    node_wr_link, node_wr_slot, node_wr_gen, node_wr_weight, node_wr_mode, node_wr_fmt, node_wr_frac
  };

  vd_ram_1r1w #(
      .WIDTH(NODE_REC_W),
      .DEPTH(NODE_COUNT)
  ) u_node_ram (
      .clk    (clk),
      .wr_en  (rst_n && node_wr_en),
      .wr_addr(node_wr_index),
      .wr_data(node_wr_data),
      .rd_en  (rst_n && job_issue),
      .rd_addr(node_rd_addr),
      .rd_data(node_rd_data)
  );

  assign node_free_valid = job_issue && job_last_reg;
  assign node_free_index = node_rd_addr;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      read_valid_reg <= 1'b0;
    end else if (job_issue) begin
      read_valid_reg <= 1'b1;
    end else if (out_ready) begin
      read_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (job_issue) begin
      read_beat_reg  <= job_beat_reg;
      read_data_reg  <= job_data_reg;
      read_cause_reg <= job_cause_reg;
      read_last_reg  <= job_last_reg;
      read_qhdr_reg  <= job_own_hdr_reg ? job_data_reg[`VD_QHDR_W-1:0] : hdr_rd_data;
    end
  end

  // OUTPUT BUFFER
  wire [`VD_SLOT_W-1:0] node_slot;
  wire [ `VD_GEN_W-1:0] node_gen;
  wire [ `VD_WGT_W-1:0] node_weight;
  wire [`VD_MODE_W-1:0] node_mode;
  wire [ `VD_FMT_W-1:0] node_fmt;
  wire [`VD_FRAC_W-1:0] node_frac;
  wire [      PB_W-1:0] out_data;

  assign {node_slot, node_gen, node_weight, node_mode, node_fmt, node_frac} =
      node_rd_data[NODE_REC_W-NODE_W-1:0];

  vd_fifo #(
      .WIDTH(PB_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(read_valid_reg && !abort),
      .in_ready(out_ready),
      .in_data({
        node_slot,
        node_gen,
        read_beat_reg,
        read_data_reg,
        node_weight,
        node_mode,
        node_fmt,
        node_frac,
        read_qhdr_reg,
        read_cause_reg,
        read_last_reg
      }),
      .out_valid(pb_valid),
      .out_ready(pb_ready),
      .out_data(out_data),
      .count(out_count)
  );

  assign {pb_slot, pb_gen, pb_beat, pb_data, pb_weight, pb_mode, pb_fmt, pb_frac, pb_qhdr, pb_cause,
          pb_last} = out_data;

  assign idle = !job_valid_reg && !read_valid_reg && (out_count == 2'd0);

endmodule
