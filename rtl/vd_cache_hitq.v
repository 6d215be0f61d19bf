// Hit queue, data banks with their fill write buffers, and the hit beat output.
`include "vd_defines.vh"

module vd_cache_hitq #(
    parameter WAY_WORDS = 1024,
    parameter WORD_W = 10,
    parameter DEPTH = 8,
    parameter COUNT_W = 4,
    parameter LINE_W = 5
) (
    input  wire clk,
    input  wire rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // port name shared by every unit of the top level
    input  wire abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire idle,
    input  wire epoch,

    // copies of rst_n for each way's data bank
    input wire [`VD_WAYS-1:0] way_rst_n,

    // hits from the compare stage
    input  wire                   push_valid,
    input  wire [ `VD_SLOT_W-1:0] push_slot,
    input  wire [  `VD_GEN_W-1:0] push_gen,
    input  wire [  `VD_WGT_W-1:0] push_weight,
    input  wire [ `VD_MODE_W-1:0] push_mode,
    input  wire [  `VD_FMT_W-1:0] push_fmt,
    input  wire [ `VD_FRAC_W-1:0] push_frac,
    input  wire [`VD_BEATS_W-1:0] push_beats,
    input  wire [     WORD_W-1:0] push_set,
    input  wire [            1:0] push_way,
    input  wire [     WORD_W-1:0] push_base,
    input  wire                   push_epoch,
    output wire [    COUNT_W-1:0] count,

    // pins seen by the victim choice
    input  wire [  WORD_W-1:0] pin_set,
    output reg  [`VD_WAYS-1:0] pin_ways,

    // fill beats
    input wire                     fill_valid,
    input wire [              1:0] fill_way,
    input wire [       WORD_W-1:0] fill_word,
    input wire [       LINE_W-1:0] fill_line,   // fill-in-progress entry of the beat
    input wire [`VD_ROWDATA_W-1:0] fill_data,

    // a tag commit waits until no beat of its line is buffered
    input  wire              commit_wait,
    input  wire [       1:0] commit_way,
    input  wire [LINE_W-1:0] commit_line,
    output reg               commit_held,

    // hit beats
    output wire                     hb_valid,
    input  wire                     hb_ready,
    output wire [   `VD_SLOT_W-1:0] hb_slot,
    output wire [    `VD_GEN_W-1:0] hb_gen,
    output wire [   `VD_BEAT_W-1:0] hb_beat,
    output wire [`VD_ROWDATA_W-1:0] hb_data,
    output wire [    `VD_WGT_W-1:0] hb_weight,
    output wire [   `VD_MODE_W-1:0] hb_mode,
    output wire [    `VD_FMT_W-1:0] hb_fmt,
    output wire [   `VD_FRAC_W-1:0] hb_frac,
    output wire [   `VD_QHDR_W-1:0] hb_qhdr,
    output wire [  `VD_CAUSE_W-1:0] hb_cause,
    output wire                     hb_last
);

  // SIZES
  localparam WAYS = `VD_WAYS;
  localparam PTR_W = $clog2(DEPTH);
  localparam BUF_DEPTH = 2;
  localparam OUT_DEPTH = 4;  // a power of two keeps the output select short
  localparam OUT_COUNT_W = 3;
  localparam OUT_W = `VD_SLOT_W + `VD_GEN_W + `VD_BEAT_W + `VD_WGT_W + `VD_MODE_W + `VD_FMT_W +
      `VD_FRAC_W + `VD_QHDR_W + 1 + `VD_ROWDATA_W;
  localparam [`VD_BEAT_W-1:0] FIRST_BEAT = 0;

  integer k;

  // HIT QUEUE
  reg [DEPTH-1:0] hit_valid_reg;
  reg [`VD_SLOT_W-1:0] hit_slot_reg[0:DEPTH-1];
  reg [`VD_GEN_W-1:0] hit_gen_reg[0:DEPTH-1];
  reg [`VD_WGT_W-1:0] hit_weight_reg[0:DEPTH-1];
  reg [`VD_MODE_W-1:0] hit_mode_reg[0:DEPTH-1];
  reg [`VD_FMT_W-1:0] hit_fmt_reg[0:DEPTH-1];
  reg [`VD_FRAC_W-1:0] hit_frac_reg[0:DEPTH-1];
  reg [`VD_BEATS_W-1:0] hit_beats_reg[0:DEPTH-1];
  reg [WORD_W-1:0] hit_set_reg[0:DEPTH-1];
  reg [1:0] hit_way_reg[0:DEPTH-1];
  reg [WORD_W-1:0] hit_base_reg[0:DEPTH-1];
  reg [DEPTH-1:0] hit_epoch_reg;
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [`VD_BEAT_W-1:0] beat_reg;

  wire head_valid = hit_valid_reg[head_reg];
  wire read_issue;
  wire pop;

  // HEAD WORD
  // The head's way, word and remaining beats are kept in registers, so the data bank address
  // starts from flops rather than from the queue's read mux and an adder.
  reg [WORD_W-1:0] head_word_reg;
  reg [1:0] head_way_reg;
  reg [`VD_BEAT_W-1:0] head_left_reg;  // beats after the current one
  wire [PTR_W-1:0] next_head = head_reg + 1'b1;
  wire push_at_next = push_valid && (tail_reg == next_head);
  wire push_at_head = push_valid && (tail_reg == head_reg);
  wire [WORD_W-1:0] head_word = head_word_reg;
  wire [1:0] head_way = head_way_reg;
  wire head_last = (head_left_reg == {`VD_BEAT_W{1'b0}});

  assign pop = read_issue && head_last;

  always @(posedge clk) begin
    if (pop) begin
      head_word_reg <= push_at_next ? push_base : hit_base_reg[next_head];
      head_way_reg <= push_at_next ? push_way : hit_way_reg[next_head];
      head_left_reg <= push_at_next ? push_beats[`VD_BEAT_W-1:0] - 1'b1 :
          hit_beats_reg[next_head][`VD_BEAT_W-1:0] - 1'b1;
    end else if (read_issue) begin
      head_word_reg <= head_word_reg + 1'b1;
      head_left_reg <= head_left_reg - 1'b1;
    end else if (!head_valid && push_at_head) begin
      head_word_reg <= push_base;
      head_way_reg  <= push_way;
      head_left_reg <= push_beats[`VD_BEAT_W-1:0] - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      hit_valid_reg <= {DEPTH{1'b0}};
      head_reg <= {PTR_W{1'b0}};
      tail_reg <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      beat_reg <= {`VD_BEAT_W{1'b0}};
    end else begin
      if (push_valid) begin
        hit_valid_reg[tail_reg] <= 1'b1;
        tail_reg <= tail_reg + 1'b1;
      end
      if (pop) begin
        hit_valid_reg[head_reg] <= 1'b0;
        head_reg <= head_reg + 1'b1;
        beat_reg <= {`VD_BEAT_W{1'b0}};
      end else if (read_issue) begin
        beat_reg <= beat_reg + 1'b1;
      end
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, push_valid} - {{(COUNT_W - 1) {1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (push_valid) begin
      hit_slot_reg[tail_reg] <= push_slot;
      hit_gen_reg[tail_reg] <= push_gen;
      hit_weight_reg[tail_reg] <= push_weight;
      hit_mode_reg[tail_reg] <= push_mode;
      hit_fmt_reg[tail_reg] <= push_fmt;
      hit_frac_reg[tail_reg] <= push_frac;
      hit_beats_reg[tail_reg] <= push_beats;
      hit_set_reg[tail_reg] <= push_set;
      hit_way_reg[tail_reg] <= push_way;
      hit_base_reg[tail_reg] <= push_base;
      hit_epoch_reg[tail_reg] <= push_epoch;
    end
  end

  assign count = count_reg;

  // PINS
  // A hit of an older epoch pins its whole way, because its set index was taken with another
  // line length and may overlap any set of the current one.
  always @(*) begin
    pin_ways = {WAYS{1'b0}};
    for (k = 0; k < DEPTH; k = k + 1) begin
      if (hit_valid_reg[k] && ((hit_epoch_reg[k] != epoch) || (hit_set_reg[k] == pin_set))) begin
        pin_ways[hit_way_reg[k]] = 1'b1;
      end
    end
  end

  // WRITE BUFFERS
  // Hits take the data port first. A buffer writes when its way is not read, when it is full,
  // or when a tag commit waits for it. A line is committed only once its beats are in the
  // bank, so a hit never reads a word that is still buffered.
  reg [    BUF_DEPTH-1:0] buf_valid_reg[0:WAYS-1];
  reg [       WORD_W-1:0] buf_word_reg [0:WAYS-1] [0:BUF_DEPTH-1];
  reg [       LINE_W-1:0] buf_line_reg [0:WAYS-1] [0:BUF_DEPTH-1];
  reg [`VD_ROWDATA_W-1:0] buf_data_reg [0:WAYS-1] [0:BUF_DEPTH-1];
  reg [         WAYS-1:0] buf_full;
  reg [         WAYS-1:0] buf_write;
  reg [         WAYS-1:0] way_read;
  reg [         WAYS-1:0] buf_empty;

  always @(*) begin
    for (k = 0; k < WAYS; k = k + 1) begin
      buf_full[k]  = &buf_valid_reg[k];
      buf_empty[k] = ~|buf_valid_reg[k];
    end
    commit_held = (buf_valid_reg[commit_way][0] && (buf_line_reg[commit_way][0] == commit_line)) ||
        (buf_valid_reg[commit_way][1] && (buf_line_reg[commit_way][1] == commit_line));
  end

  // HIT READS
  reg [OUT_COUNT_W-1:0] out_count;
  reg rd_valid_reg;
  reg data_valid_reg;
  wire out_room = ({1'b0, out_count} + {{OUT_COUNT_W{1'b0}}, rd_valid_reg} +
      {{OUT_COUNT_W{1'b0}}, data_valid_reg}) < OUT_DEPTH;
  wire head_blocked = buf_full[head_way] || (commit_wait && (commit_way == head_way));

  assign read_issue = head_valid && out_room && !head_blocked;

  always @(*) begin
    for (k = 0; k < WAYS; k = k + 1) begin
      way_read[k]  = read_issue && (head_way == k[1:0]);
      buf_write[k] = !buf_empty[k] && !way_read[k];
    end
  end

  // The buffer is a two-entry shift register, oldest in entry 0.
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      for (k = 0; k < WAYS; k = k + 1) begin
        buf_valid_reg[k] <= {BUF_DEPTH{1'b0}};
      end
    end else begin
      for (k = 0; k < WAYS; k = k + 1) begin
        if (buf_write[k]) begin
          buf_valid_reg[k] <= {1'b0, buf_valid_reg[k][1]};
          if (fill_valid && (fill_way == k[1:0])) begin
            buf_valid_reg[k][buf_valid_reg[k][1]] <= 1'b1;
          end
        end else if (fill_valid && (fill_way == k[1:0])) begin
          buf_valid_reg[k][buf_valid_reg[k][0]] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < WAYS; k = k + 1) begin
      if (buf_write[k]) begin
        buf_word_reg[k][0] <= buf_word_reg[k][1];
        buf_line_reg[k][0] <= buf_line_reg[k][1];
        buf_data_reg[k][0] <= buf_data_reg[k][1];
        if (fill_valid && (fill_way == k[1:0])) begin
          buf_word_reg[k][buf_valid_reg[k][1]] <= fill_word;
          buf_line_reg[k][buf_valid_reg[k][1]] <= fill_line;
          buf_data_reg[k][buf_valid_reg[k][1]] <= fill_data;
        end
      end else if (fill_valid && (fill_way == k[1:0])) begin
        buf_word_reg[k][buf_valid_reg[k][0]] <= fill_word;
        buf_line_reg[k][buf_valid_reg[k][0]] <= fill_line;
        buf_data_reg[k][buf_valid_reg[k][0]] <= fill_data;
      end
    end
  end

  // DATA BANKS
  // The port's requests are registered in each way's own copy and reach the bank a cycle after
  // they are chosen, so the read data follows a read issue by two cycles.
  wire [`VD_ROWDATA_W-1:0] bank_rdata    [0:WAYS-1];
  reg  [         WAYS-1:0] bank_en_reg;
  reg  [         WAYS-1:0] bank_we_reg;
  reg  [       WORD_W-1:0] bank_addr_reg [0:WAYS-1];
  reg  [`VD_ROWDATA_W-1:0] bank_wdata_reg[0:WAYS-1];

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_bank
      (* keep *)
      always @(posedge clk) begin
        if (!way_rst_n[way]) begin
          bank_en_reg[way] <= 1'b0;
          bank_we_reg[way] <= 1'b0;
        end else begin
          bank_en_reg[way] <= buf_write[way] || way_read[way];
          bank_we_reg[way] <= buf_write[way];
        end
      end

      (* keep *)
      always @(posedge clk) begin
        bank_addr_reg[way] <= buf_write[way] ? buf_word_reg[way][0] : head_word;
        if (buf_write[way]) begin
          bank_wdata_reg[way] <= buf_data_reg[way][0];
        end
      end

      vd_ram_sp #(
          .WIDTH(`VD_ROWDATA_W),
          .DEPTH(WAY_WORDS)
      ) u_data (
          .clk  (clk),
          .en   (bank_en_reg[way]),
          .we   (bank_we_reg[way]),
          .addr (bank_addr_reg[way]),
          .wdata(bank_wdata_reg[way]),
          .rdata(bank_rdata[way])
      );
    end
  endgenerate

  // OUTPUT
  reg  [ `VD_SLOT_W-1:0] rd_slot_reg;
  reg  [  `VD_GEN_W-1:0] rd_gen_reg;
  reg  [ `VD_BEAT_W-1:0] rd_beat_reg;
  reg  [  `VD_WGT_W-1:0] rd_weight_reg;
  reg  [ `VD_MODE_W-1:0] rd_mode_reg;
  reg  [  `VD_FMT_W-1:0] rd_fmt_reg;
  reg  [ `VD_FRAC_W-1:0] rd_frac_reg;
  reg                    rd_last_reg;
  reg  [            1:0] rd_way_reg;
  reg  [ `VD_SLOT_W-1:0] data_slot_reg;
  reg  [  `VD_GEN_W-1:0] data_gen_reg;
  reg  [ `VD_BEAT_W-1:0] data_beat_reg;
  reg  [  `VD_WGT_W-1:0] data_weight_reg;
  reg  [ `VD_MODE_W-1:0] data_mode_reg;
  reg  [  `VD_FMT_W-1:0] data_fmt_reg;
  reg  [ `VD_FRAC_W-1:0] data_frac_reg;
  reg                    data_last_reg;
  reg  [            1:0] data_way_reg;
  wire [      OUT_W-1:0] out_data;
  wire [OUT_COUNT_W-1:0] out_fifo_count;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      rd_valid_reg   <= 1'b0;
      data_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg   <= read_issue;
      data_valid_reg <= rd_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (read_issue) begin
      rd_slot_reg <= hit_slot_reg[head_reg];
      rd_gen_reg <= hit_gen_reg[head_reg];
      rd_beat_reg <= beat_reg;
      rd_weight_reg <= hit_weight_reg[head_reg];
      rd_mode_reg <= hit_mode_reg[head_reg];
      rd_fmt_reg <= hit_fmt_reg[head_reg];
      rd_frac_reg <= hit_frac_reg[head_reg];
      rd_last_reg <= head_last;
      rd_way_reg <= head_way;
    end
    if (rd_valid_reg) begin
      data_slot_reg   <= rd_slot_reg;
      data_gen_reg    <= rd_gen_reg;
      data_beat_reg   <= rd_beat_reg;
      data_weight_reg <= rd_weight_reg;
      data_mode_reg   <= rd_mode_reg;
      data_fmt_reg    <= rd_fmt_reg;
      data_frac_reg   <= rd_frac_reg;
      data_last_reg   <= rd_last_reg;
      data_way_reg    <= rd_way_reg;
    end
  end

  always @(*) begin
    out_count = out_fifo_count;
  end

  // ROW HEADER
  // A hit's beats reach this stage in order and the next hit starts at beat 0, so one register
  // keeps the header of the row in flight.
  wire [`VD_ROWDATA_W-1:0] data_word = bank_rdata[data_way_reg];
  wire                     data_first = (data_beat_reg == FIRST_BEAT);
  reg  [   `VD_QHDR_W-1:0] hdr_reg;
  wire [   `VD_QHDR_W-1:0] data_qhdr = data_first ? data_word[`VD_QHDR_W-1:0] : hdr_reg;

  always @(posedge clk) begin
    if (data_valid_reg && data_first) begin
      hdr_reg <= data_word[`VD_QHDR_W-1:0];
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  vd_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .clear(abort),
      .in_valid(data_valid_reg),
      .in_ready(),
      .in_data({
        data_slot_reg,
        data_gen_reg,
        data_beat_reg,
        data_weight_reg,
        data_mode_reg,
        data_fmt_reg,
        data_frac_reg,
        data_qhdr,
        data_last_reg,
        data_word
      }),
      .out_valid(hb_valid),
      .out_ready(hb_ready),
      .out_data(out_data),
      .count(out_fifo_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {hb_slot, hb_gen, hb_beat, hb_weight, hb_mode, hb_fmt, hb_frac, hb_qhdr, hb_last,
          hb_data} = out_data;
  assign hb_cause = {`VD_CAUSE_W{1'b0}};

  assign idle = (count_reg == {COUNT_W{1'b0}}) && !rd_valid_reg && !data_valid_reg && !hb_valid &&
      buf_empty[0] && buf_empty[1] && buf_empty[2] && buf_empty[3];

endmodule
