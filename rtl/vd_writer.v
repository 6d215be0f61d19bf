// Result writer for embeddings, packed status words, interaction output and status records.
`include "vd_defines.vh"

module vd_writer (
    input wire clk,
    input wire rst_n,
    input wire port_rst_n,  // port slices
    /* verilator lint_off SYMRSVDWORD */
    // port name shared by every unit of the top level
    input wire abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire idle,
    input wire wq_valid,
    output wire wq_ready,
    input wire [`VD_BUSDATA_W-1:0] wq_data,
    input wire wq_first,
    input wire wq_last,
    input wire wq_bank,
    /* verilator lint_off UNUSEDSIGNAL */
    // the burst length comes from the beats counted, the checker compares both
    input wire [`VD_BEATS_W-1:0] wq_beats,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`VD_ADDR_W-1:0] wq_emb_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    // status words are 4-byte aligned
    input wire [`VD_ADDR_W-1:0] wq_stat_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [31:0] wq_status,
    input wire wq_job_last,
    input wire iw_valid,
    output wire iw_ready,
    input wire [`VD_BUSDATA_W-1:0] iw_data,
    input wire [`VD_ADDR_W-1:0] iw_addr,  // first beat of the burst
    input wire iw_last,  // last beat of the burst
    input wire iw_bank,
    input wire iw_job_last,  // last burst of the job's interaction output
    input wire inter_open_valid,  // an interaction job of the bank started
    input wire inter_open_bank,
    output wire bag_done_valid,
    output wire bag_done_bank,
    output wire [31:0] bag_done_status,
    output wire job_drained_valid,
    output wire job_drained_bank,
    output wire job_drained_err,
    input wire rec_valid,
    output wire rec_ready,
    input wire rec_bank,
    input wire [`VD_ADDR_W-1:0] rec_addr,
    input wire [`VD_BUSDATA_W-1:0] rec_data,
    output wire rec_done_valid,
    output wire rec_done_bank,
    output wire rec_done_err,
    output wire [`VD_BUS_ID_W-1:0] m_axi_awid,
    output wire [`VD_ADDR_W-1:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [`VD_BUSDATA_W-1:0] m_axi_wdata,
    output wire [31:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [`VD_BUS_ID_W-1:0] m_axi_bid,
    /* verilator lint_off UNUSEDSIGNAL */
    // only SLVERR and DECERR count, which share bit 1
    input wire [1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire m_axi_bvalid,
    output wire m_axi_bready
);

  // SIZES
  localparam DATA_W = `VD_BUSDATA_W;
  localparam STRB_W = DATA_W / 8;
  localparam WORD_W = 32;
  localparam WORD_IDX_W = 3;
  localparam WORD_CNT_W = 4;
  localparam LINE_SHIFT = 5;  // 32-byte lines and beats
  localparam LINE_ADDR_W = `VD_ADDR_W - LINE_SHIFT;
  localparam PAGE_SHIFT = 12;  // 4 KB
  localparam PAGE_BEATS_W = PAGE_SHIFT - LINE_SHIFT + 1;
  localparam BURST_W = 5;  // beats of one bag, 2 to 16
  localparam EMB_DEPTH = 32;
  localparam EMB_AW = 5;
  localparam EMB_PTR_W = EMB_AW + 1;
  localparam PF_DEPTH = 3;
  localparam PF_CNT_W = 2;
  localparam CMD_DEPTH = 4;
  localparam CMD_CNT_W = 3;
  localparam WORDER_DEPTH = 4;
  localparam BID_DEPTH = 16;  // outstanding bursts per write ID
  localparam REC_DEPTH = 2;
  localparam OUT_CNT_W = 6;
  localparam BAG_DEPTH = 16;
  localparam BAG_AW = 4;
  localparam BAG_PTR_W = BAG_AW + 1;
  localparam BAG_W = 1 + WORD_W;
  localparam INTER_DEPTH = 16;  // beats, a full buffer always holds a whole burst
  localparam INTER_CNT_W = 5;
  localparam ICMD_DEPTH = 4;
  localparam ICMD_CNT_W = 3;

  // COMMAND FIELDS
  localparam CMD_DATA = 0;
  localparam CMD_STRB = CMD_DATA + DATA_W;
  localparam CMD_WORDS = CMD_STRB + STRB_W;
  localparam CMD_JOB_LAST = CMD_WORDS + WORD_CNT_W;
  localparam CMD_BANK = CMD_JOB_LAST + 1;
  localparam CMD_BEATS = CMD_BANK + 1;
  localparam CMD_ADDR = CMD_BEATS + BURST_W;
  localparam CMD_STATUS = CMD_ADDR + `VD_ADDR_W;
  localparam CMD_W = CMD_STATUS + 1;

  // W ORDER FIELDS
  localparam WO_DATA = 0;
  localparam WO_STRB = WO_DATA + DATA_W;
  localparam WO_BEATS = WO_STRB + STRB_W;
  localparam WO_EMB = WO_BEATS + BURST_W;
  localparam WO_INTER = WO_EMB + 1;
  localparam WO_W = WO_INTER + 1;

  // INTERACTION BURST FIELDS
  localparam IC_JOB_LAST = 0;
  localparam IC_BANK = 1;
  localparam IC_BEATS = 2;
  localparam IC_ADDR = IC_BEATS + BURST_W;
  localparam IC_W = IC_ADDR + `VD_ADDR_W;

  // INPUT BAG
  reg  [    BURST_W-1:0] bag_beats_reg;
  reg                    line_open_reg;
  reg  [LINE_ADDR_W-1:0] line_addr_reg;
  reg                    line_bank_reg;
  reg  [     DATA_W-1:0] line_data_reg;
  reg  [     STRB_W-1:0] line_strb_reg;
  reg  [ WORD_CNT_W-1:0] line_words_reg;
  reg                    flush_pending_reg;  // job's last bag merged, line goes next cycle
  wire                   wq_fire;
  wire                   line_change;
  wire                   flush_now;
  wire [ WORD_IDX_W-1:0] word_index;
  wire [  EMB_PTR_W-1:0] emb_count;
  wire [  CMD_CNT_W-1:0] cmd_count;
  wire [  BAG_PTR_W-1:0] bag_count;
  reg  [  EMB_PTR_W-1:0] emb_wr_ptr_reg;
  reg  [  EMB_PTR_W-1:0] emb_aw_ptr_reg;  // end of the data of committed bursts
  reg  [  EMB_PTR_W-1:0] emb_rd_ptr_reg;

  assign emb_count = emb_wr_ptr_reg - emb_rd_ptr_reg;
  assign wq_ready = !abort && !flush_pending_reg && (emb_count != EMB_DEPTH[EMB_PTR_W-1:0]) &&
                    (cmd_count < CMD_DEPTH - 1) && (bag_count != BAG_DEPTH[BAG_PTR_W-1:0]);
  assign wq_fire = wq_valid && wq_ready;
  assign line_change = wq_fire && wq_first && line_open_reg &&
                       (line_addr_reg != wq_stat_addr[`VD_ADDR_W-1:LINE_SHIFT]);
  assign flush_now = flush_pending_reg;
  assign word_index = wq_stat_addr[LINE_SHIFT-1:2];

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      bag_beats_reg     <= {BURST_W{1'b0}};
      line_open_reg     <= 1'b0;
      flush_pending_reg <= 1'b0;
    end else begin
      if (wq_fire) begin
        bag_beats_reg <= wq_last ? {BURST_W{1'b0}} : bag_beats_reg + 1'b1;
      end
      if (wq_fire && wq_last) begin
        line_open_reg     <= 1'b1;
        flush_pending_reg <= wq_job_last;
      end else if (line_change || flush_now) begin
        line_open_reg     <= 1'b0;
        flush_pending_reg <= 1'b0;
      end
    end
  end

  // status word merge
  always @(posedge clk) begin
    if (wq_fire && wq_last) begin
      line_addr_reg <= wq_stat_addr[`VD_ADDR_W-1:LINE_SHIFT];
      line_bank_reg <= wq_bank;
      if (line_open_reg) begin
        line_data_reg[word_index*WORD_W+:WORD_W] <= wq_status;
        line_strb_reg[word_index*4+:4]           <= 4'hf;
        line_words_reg                           <= line_words_reg + 1'b1;
      end else begin
        line_data_reg                            <= {DATA_W{1'b0}};
        line_data_reg[word_index*WORD_W+:WORD_W] <= wq_status;
        line_strb_reg                            <= {STRB_W{1'b0}};
        line_strb_reg[word_index*4+:4]           <= 4'hf;
        line_words_reg                           <= {{(WORD_CNT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // EMBEDDING BUFFER
  wire              pf_read;
  wire [DATA_W-1:0] emb_rd_data;

  vd_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(EMB_DEPTH)
  ) u_emb (
      .clk    (clk),
      .wr_en  (wq_fire),
      .wr_addr(emb_wr_ptr_reg[EMB_AW-1:0]),
      .wr_data(wq_data),
      .rd_en  (pf_read),
      .rd_addr(emb_rd_ptr_reg[EMB_AW-1:0]),
      .rd_data(emb_rd_data)
  );

  // COMMAND QUEUE
  // Embedding bursts and status lines in bag order, so a status line is
  // committed only after the bursts of every bag whose word it holds.
  wire             cmd_push;
  wire [CMD_W-1:0] cmd_in_data;
  wire             cmd_out_valid;
  wire [CMD_W-1:0] cmd_out_data;
  wire             cmd_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // the ready is implied by the count check on the input, as asserted
  wire             cmd_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             emb_push;
  wire             line_push;

  assign emb_push = wq_fire && wq_last;
  assign line_push = line_change || flush_now;
  assign cmd_push = emb_push || line_push;
  assign cmd_in_data = emb_push ?
      {1'b0, wq_emb_addr, bag_beats_reg + 1'b1, wq_bank, 1'b0, {WORD_CNT_W{1'b0}},
       {STRB_W{1'b1}}, {DATA_W{1'b0}}} :
      {1'b1, line_addr_reg, {LINE_SHIFT{1'b0}}, {{(BURST_W - 1) {1'b0}}, 1'b1}, line_bank_reg,
       flush_now, line_words_reg, line_strb_reg, line_data_reg};

  vd_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abort),
      .in_valid (cmd_push),
      .in_ready (cmd_in_ready),
      .in_data  (cmd_in_data),
      .out_valid(cmd_out_valid),
      .out_ready(cmd_pop),
      .out_data (cmd_out_data),
      .count    (cmd_count)
  );

  wire                    head_status = cmd_out_data[CMD_STATUS];
  wire [  `VD_ADDR_W-1:0] head_addr = cmd_out_data[CMD_ADDR+:`VD_ADDR_W];
  wire [     BURST_W-1:0] head_beats = cmd_out_data[CMD_BEATS+:BURST_W];
  wire                    head_bank = cmd_out_data[CMD_BANK];
  wire                    head_job_last = cmd_out_data[CMD_JOB_LAST];
  wire [  WORD_CNT_W-1:0] head_words = cmd_out_data[CMD_WORDS+:WORD_CNT_W];
  wire [      STRB_W-1:0] head_strb = cmd_out_data[CMD_STRB+:STRB_W];
  wire [      DATA_W-1:0] head_data = cmd_out_data[CMD_DATA+:DATA_W];

  // 4 KB SPLIT
  reg                     split_reg;  // second burst of the head is next
  reg  [     BURST_W-1:0] split_beats_reg;
  wire [PAGE_BEATS_W-1:0] page_beats;
  wire                    crosses;
  wire [     BURST_W-1:0] part_beats;
  wire [  `VD_ADDR_W-1:0] part_addr;
  wire                    part_final;

  assign page_beats = {1'b1, {(PAGE_BEATS_W - 1) {1'b0}}} -
                      {1'b0, head_addr[PAGE_SHIFT-1:LINE_SHIFT]};
  assign crosses = !head_status && ({{(PAGE_BEATS_W - BURST_W) {1'b0}}, head_beats} > page_beats);
  assign part_beats = split_reg ? head_beats - split_beats_reg :
                      (crosses ? page_beats[BURST_W-1:0] : head_beats);
  assign part_addr = split_reg ?
      {head_addr[`VD_ADDR_W-1:PAGE_SHIFT] + 1'b1, {PAGE_SHIFT{1'b0}}} : head_addr;
  assign part_final = split_reg || !crosses;

  // RECORD
  reg                  rec_pending_reg;
  reg                  rec_bank_reg;
  reg [`VD_ADDR_W-1:0] rec_addr_reg;
  reg [    DATA_W-1:0] rec_data_reg;

  assign rec_ready = !rec_pending_reg;

  // INTERACTION BEATS
  // Beats wait in their own FIFO, and a burst is queued for commit once its last beat is in.
  reg  [    BURST_W-1:0] iw_beats_reg;
  reg  [INTER_CNT_W-1:0] inter_pending_reg;  // beats of bursts not yet committed
  reg  [INTER_CNT_W-1:0] inter_drop_reg;  // uncommitted beats left behind by an abort
  wire                   iw_fire;
  wire                   inter_in_ready;
  wire                   inter_out_valid;
  wire [     DATA_W-1:0] inter_out_data;
  wire                   inter_pop;
  wire                   inter_drop;
  wire [INTER_CNT_W-1:0] inter_count;
  wire                   icmd_push;
  wire                   icmd_valid;
  wire [       IC_W-1:0] icmd_data;
  wire                   icmd_pop;
  wire [ ICMD_CNT_W-1:0] icmd_count;
  wire                   commit_inter;

  assign iw_ready = !abort && inter_in_ready && (icmd_count != ICMD_DEPTH[ICMD_CNT_W-1:0]) &&
                    (inter_drop_reg == {INTER_CNT_W{1'b0}});
  assign iw_fire = iw_valid && iw_ready;
  assign icmd_push = iw_fire && iw_last;
  assign inter_drop = (inter_drop_reg != {INTER_CNT_W{1'b0}}) && (inter_count == inter_drop_reg);

  vd_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(INTER_DEPTH)
  ) u_inter_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (iw_fire),
      .in_ready (inter_in_ready),
      .in_data  (iw_data),
      .out_valid(inter_out_valid),
      .out_ready(inter_pop),
      .out_data (inter_out_data),
      .count    (inter_count)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // the count check on the input stands in for the ready
  wire icmd_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  vd_fifo #(
      .WIDTH(IC_W),
      .DEPTH(ICMD_DEPTH)
  ) u_icmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abort),
      .in_valid (icmd_push),
      .in_ready (icmd_in_ready),
      .in_data  ({iw_addr, iw_beats_reg + 1'b1, iw_bank, iw_job_last}),
      .out_valid(icmd_valid),
      .out_ready(icmd_pop),
      .out_data (icmd_data),
      .count    (icmd_count)
  );

  wire [`VD_ADDR_W-1:0] ihead_addr = icmd_data[IC_ADDR+:`VD_ADDR_W];
  wire [   BURST_W-1:0] ihead_beats = icmd_data[IC_BEATS+:BURST_W];
  wire                  ihead_bank = icmd_data[IC_BANK];
  wire                  ihead_job_last = icmd_data[IC_JOB_LAST];

  assign icmd_pop = commit_inter;

  // An abort drops the beats of bursts that were not committed. They sit behind the
  // committed ones, so they are popped once only they are left.
  always @(posedge clk) begin
    if (!rst_n) begin
      iw_beats_reg      <= {BURST_W{1'b0}};
      inter_pending_reg <= {INTER_CNT_W{1'b0}};
      inter_drop_reg    <= {INTER_CNT_W{1'b0}};
    end else if (abort) begin
      iw_beats_reg      <= {BURST_W{1'b0}};
      inter_pending_reg <= {INTER_CNT_W{1'b0}};
      inter_drop_reg    <= inter_drop_reg + inter_pending_reg;
    end else begin
      if (iw_fire) begin
        iw_beats_reg <= iw_last ? {BURST_W{1'b0}} : iw_beats_reg + 1'b1;
      end
      inter_pending_reg <= inter_pending_reg + {{(INTER_CNT_W - 1) {1'b0}}, iw_fire} -
          (commit_inter ? ihead_beats : {BURST_W{1'b0}});
      if (inter_drop) begin
        inter_drop_reg <= inter_drop_reg - 1'b1;
      end
    end
  end

  // AW COMMIT
  // A burst is committed when it enters the AW register, because the register and the port
  // slice behind it hold it until AWREADY; its W beats may go out ahead of the handshake.
  reg                     aw_valid_reg;
  reg  [`VD_BUS_ID_W-1:0] aw_id_reg;
  reg  [  `VD_ADDR_W-1:0] aw_addr_reg;
  reg  [             7:0] aw_len_reg;
  wire                    aw_free;
  wire                    aw_slice_ready;
  wire                    worder_in_ready;
  wire                    emb_bid_ready;
  wire                    status_bid_ready;
  wire                    rec_bid_ready;
  wire                    inter_bid_ready;
  wire                    commit_rec;
  wire                    cmd_can;
  wire                    inter_can;
  reg                     prefer_inter_reg;
  wire                    commit_cmd;
  wire                    commit_emb;
  wire                    commit_line;
  wire                    job_in_ready;

  assign aw_free = !aw_valid_reg || aw_slice_ready;
  assign commit_rec = aw_free && rec_pending_reg && worder_in_ready && rec_bid_ready;
  assign cmd_can = aw_free && !commit_rec && !abort && cmd_out_valid && worder_in_ready &&
                   (head_status ? status_bid_ready && (job_in_ready || !head_job_last) :
                                  emb_bid_ready);
  assign inter_can = aw_free && !commit_rec && !abort && icmd_valid && worder_in_ready &&
                     inter_bid_ready;
  assign commit_cmd = cmd_can && !(inter_can && prefer_inter_reg);
  assign commit_inter = inter_can && !(cmd_can && !prefer_inter_reg);
  assign commit_emb = commit_cmd && !head_status;
  assign commit_line = commit_cmd && head_status;
  assign cmd_pop = commit_cmd && part_final;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg     <= 1'b0;
      rec_pending_reg  <= 1'b0;
      split_reg        <= 1'b0;
      prefer_inter_reg <= 1'b0;
    end else begin
      if (commit_cmd) begin
        prefer_inter_reg <= 1'b1;
      end else if (commit_inter) begin
        prefer_inter_reg <= 1'b0;
      end
      if (commit_rec || commit_cmd || commit_inter) begin
        aw_valid_reg <= 1'b1;
      end else if (aw_slice_ready) begin
        aw_valid_reg <= 1'b0;
      end
      if (rec_valid && rec_ready) begin
        rec_pending_reg <= 1'b1;
      end else if (commit_rec) begin
        rec_pending_reg <= 1'b0;
      end
      if (abort) begin
        split_reg <= 1'b0;
      end else if (commit_emb) begin
        split_reg <= !part_final;
      end
    end
  end

  always @(posedge clk) begin
    if (rec_valid && rec_ready) begin
      rec_bank_reg <= rec_bank;
      rec_addr_reg <= rec_addr;
      rec_data_reg <= rec_data;
    end
    if (commit_emb && !part_final) begin
      split_beats_reg <= part_beats;
    end
    if (commit_rec) begin
      aw_id_reg   <= `VD_WID_RECORD;
      aw_addr_reg <= rec_addr_reg;
      aw_len_reg  <= 8'd0;
    end else if (commit_cmd) begin
      aw_id_reg   <= head_status ? `VD_WID_STATUS : `VD_WID_EMB;
      aw_addr_reg <= part_addr;
      aw_len_reg  <= {{(8 - BURST_W) {1'b0}}, part_beats - 1'b1};
    end else if (commit_inter) begin
      aw_id_reg   <= `VD_WID_INTER;
      aw_addr_reg <= ihead_addr;
      aw_len_reg  <= {{(8 - BURST_W) {1'b0}}, ihead_beats - 1'b1};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      emb_wr_ptr_reg <= {EMB_PTR_W{1'b0}};
      emb_aw_ptr_reg <= {EMB_PTR_W{1'b0}};
    end else begin
      if (abort) begin
        emb_wr_ptr_reg <= emb_aw_ptr_reg;
      end else if (wq_fire) begin
        emb_wr_ptr_reg <= emb_wr_ptr_reg + 1'b1;
      end
      if (commit_emb) begin
        emb_aw_ptr_reg <= emb_aw_ptr_reg + {1'b0, part_beats};
      end
    end
  end

  // AW SLICE
  vd_axi_slice #(
      .WIDTH(`VD_BUS_ID_W + `VD_ADDR_W + 8)
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (port_rst_n),
      .in_valid (aw_valid_reg),
      .in_ready (aw_slice_ready),
      .in_data  ({aw_id_reg, aw_addr_reg, aw_len_reg}),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data ({m_axi_awid, m_axi_awaddr, m_axi_awlen})
  );

  // W ORDER
  wire            worder_push;
  wire [WO_W-1:0] worder_in_data;
  wire            worder_out_valid;
  wire [WO_W-1:0] worder_out_data;
  wire            worder_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // fill level read by the bound assertions only
  wire [     2:0] worder_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign worder_push = commit_rec || commit_cmd || commit_inter;
  assign worder_in_data = commit_rec ? {2'b00, {{(BURST_W - 1) {1'b0}}, 1'b1}, {STRB_W{1'b1}},
                                        rec_data_reg} :
      commit_inter ? {2'b10, ihead_beats, {STRB_W{1'b1}}, {DATA_W{1'b0}}} :
      {1'b0, !head_status, part_beats, head_strb, head_data};

  vd_fifo #(
      .WIDTH(WO_W),
      .DEPTH(WORDER_DEPTH)
  ) u_worder_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (worder_push),
      .in_ready (worder_in_ready),
      .in_data  (worder_in_data),
      .out_valid(worder_out_valid),
      .out_ready(worder_pop),
      .out_data (worder_out_data),
      .count    (worder_count)
  );

  wire                wo_emb = worder_out_data[WO_EMB];
  wire                wo_inter = worder_out_data[WO_INTER];
  wire                wo_stream = wo_emb || wo_inter;
  wire [ BURST_W-1:0] wo_beats = worder_out_data[WO_BEATS+:BURST_W];
  wire [  STRB_W-1:0] wo_strb = worder_out_data[WO_STRB+:STRB_W];
  wire [  DATA_W-1:0] wo_data = worder_out_data[WO_DATA+:DATA_W];

  // EMBEDDING PREFETCH
  reg  [PF_CNT_W-1:0] pf_used_reg;  // reads in flight and beats held
  reg                 pf_fill_reg;
  wire                pf_out_valid;
  wire [  DATA_W-1:0] pf_out_data;
  wire                pf_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // the used count keeps this FIFO from filling, which the assertions check
  wire                pf_in_ready;
  wire [         1:0] pf_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pf_read = rst_n && (emb_rd_ptr_reg != emb_aw_ptr_reg) &&
                   (pf_used_reg != PF_DEPTH[PF_CNT_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      emb_rd_ptr_reg <= {EMB_PTR_W{1'b0}};
      pf_used_reg    <= {PF_CNT_W{1'b0}};
      pf_fill_reg    <= 1'b0;
    end else begin
      if (pf_read) begin
        emb_rd_ptr_reg <= emb_rd_ptr_reg + 1'b1;
      end
      case ({
        pf_read, pf_pop
      })
        2'b10:   pf_used_reg <= pf_used_reg + 1'b1;
        2'b01:   pf_used_reg <= pf_used_reg - 1'b1;
        default: pf_used_reg <= pf_used_reg;
      endcase
      pf_fill_reg <= pf_read;
    end
  end

  vd_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(PF_DEPTH)
  ) u_pf_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (pf_fill_reg),
      .in_ready (pf_in_ready),
      .in_data  (emb_rd_data),
      .out_valid(pf_out_valid),
      .out_ready(pf_pop),
      .out_data (pf_out_data),
      .count    (pf_count)
  );

  // W CHANNEL
  reg                w_valid_reg;
  reg  [ DATA_W-1:0] w_data_reg;
  reg  [ STRB_W-1:0] w_strb_reg;
  reg                w_last_reg;
  reg  [BURST_W-1:0] w_beat_reg;
  wire               w_free;
  wire               w_slice_ready;
  wire               w_load;
  wire               w_final;

  assign w_free = !w_valid_reg || w_slice_ready;
  assign w_load     = w_free && worder_out_valid &&
                      (wo_emb ? pf_out_valid : (!wo_inter || inter_out_valid));
  assign w_final = !wo_stream || (w_beat_reg == wo_beats - 1'b1);
  assign worder_pop = w_load && w_final;
  assign pf_pop = w_load && wo_emb;
  assign inter_pop = (w_load && wo_inter) || inter_drop;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_valid_reg <= 1'b0;
      w_beat_reg  <= {BURST_W{1'b0}};
    end else begin
      if (w_load) begin
        w_valid_reg <= 1'b1;
        w_beat_reg  <= w_final ? {BURST_W{1'b0}} : w_beat_reg + 1'b1;
      end else if (w_slice_ready) begin
        w_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (w_load) begin
      w_data_reg <= wo_emb ? pf_out_data : (wo_inter ? inter_out_data : wo_data);
      w_strb_reg <= wo_stream ? {STRB_W{1'b1}} : wo_strb;
      w_last_reg <= w_final;
    end
  end

  // W SLICE
  vd_axi_slice #(
      .WIDTH(DATA_W + STRB_W + 1)
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (port_rst_n),
      .in_valid (w_valid_reg),
      .in_ready (w_slice_ready),
      .in_data  ({w_data_reg, w_strb_reg, w_last_reg}),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  // B SLICE
  // The B accounting takes a response in every cycle, so the slice never holds one and BREADY
  // stays high.
  wire                    b_valid;
  wire [`VD_BUS_ID_W-1:0] b_id;
  wire                    b_resp_err;

  vd_axi_slice #(
      .WIDTH(`VD_BUS_ID_W + 1)
  ) u_b_slice (
      .clk      (clk),
      .rst_n    (port_rst_n),
      .in_valid (m_axi_bvalid),
      .in_ready (m_axi_bready),
      .in_data  ({m_axi_bid, m_axi_bresp[1]}),
      .out_valid(b_valid),
      .out_ready(1'b1),
      .out_data ({b_id, b_resp_err})
  );

  // B ROUTING
  wire       b_fire;
  wire       b_err;
  wire       b_emb;
  wire       b_status;
  wire       b_record;
  wire       b_inter;
  wire       inter_bid_bank;
  wire       emb_bid_bank;
  wire       status_bid_bank;
  wire       rec_bid_bank;
  /* verilator lint_off UNUSEDSIGNAL */
  // queue flags and fill levels read by the bound assertions only
  wire       emb_bid_valid;
  wire       status_bid_valid;
  wire       rec_bid_valid;
  wire       inter_bid_valid;
  wire [4:0] inter_bid_count;
  wire [4:0] emb_bid_count;
  wire [4:0] status_bid_count;
  wire [1:0] rec_bid_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign b_fire   = b_valid;
  assign b_err    = b_resp_err;
  assign b_emb    = b_fire && (b_id == `VD_WID_EMB);
  assign b_status = b_fire && (b_id == `VD_WID_STATUS);
  assign b_record = b_fire && (b_id == `VD_WID_RECORD);
  assign b_inter  = b_fire && (b_id == `VD_WID_INTER);

  vd_fifo #(
      .WIDTH(1),
      .DEPTH(BID_DEPTH)
  ) u_emb_bid_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (commit_emb),
      .in_ready (emb_bid_ready),
      .in_data  (head_bank),
      .out_valid(emb_bid_valid),
      .out_ready(b_emb),
      .out_data (emb_bid_bank),
      .count    (emb_bid_count)
  );

  vd_fifo #(
      .WIDTH(1),
      .DEPTH(BID_DEPTH)
  ) u_status_bid_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (commit_line),
      .in_ready (status_bid_ready),
      .in_data  (head_bank),
      .out_valid(status_bid_valid),
      .out_ready(b_status),
      .out_data (status_bid_bank),
      .count    (status_bid_count)
  );

  vd_fifo #(
      .WIDTH(1),
      .DEPTH(BID_DEPTH)
  ) u_inter_bid_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (commit_inter),
      .in_ready (inter_bid_ready),
      .in_data  (ihead_bank),
      .out_valid(inter_bid_valid),
      .out_ready(b_inter),
      .out_data (inter_bid_bank),
      .count    (inter_bid_count)
  );

  vd_fifo #(
      .WIDTH(1),
      .DEPTH(REC_DEPTH)
  ) u_rec_bid_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (commit_rec),
      .in_ready (rec_bid_ready),
      .in_data  (rec_bank_reg),
      .out_valid(rec_bid_valid),
      .out_ready(b_record),
      .out_data (rec_bid_bank),
      .count    (rec_bid_count)
  );

  // RECORD DONE
  reg rec_done_valid_reg;
  reg rec_done_bank_reg;
  reg rec_done_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_done_valid_reg <= 1'b0;
    end else begin
      rec_done_valid_reg <= b_record;
    end
  end

  always @(posedge clk) begin
    if (b_record) begin
      rec_done_bank_reg <= rec_bid_bank;
      rec_done_err_reg  <= b_err;
    end
  end

  // BAG DONE
  // A bag is reported once its status line is committed, which is after
  // its embedding bursts.
  reg  [    BAG_W-1:0] bag_mem            [0:BAG_DEPTH-1];
  reg  [BAG_PTR_W-1:0] bag_wr_ptr_reg;
  reg  [BAG_PTR_W-1:0] bag_rd_ptr_reg;
  reg  [BAG_PTR_W-1:0] released_reg;
  reg                  bag_done_valid_reg;
  reg  [    BAG_W-1:0] bag_done_reg;
  wire                 bag_pop;

  assign bag_count = bag_wr_ptr_reg - bag_rd_ptr_reg;
  assign bag_pop   = (released_reg != {BAG_PTR_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      bag_wr_ptr_reg     <= {BAG_PTR_W{1'b0}};
      bag_rd_ptr_reg     <= {BAG_PTR_W{1'b0}};
      released_reg       <= {BAG_PTR_W{1'b0}};
      bag_done_valid_reg <= 1'b0;
    end else begin
      // words of lines not committed are dropped on abort
      if (abort) begin
        bag_wr_ptr_reg <= bag_rd_ptr_reg + released_reg;
      end else if (emb_push) begin
        bag_wr_ptr_reg <= bag_wr_ptr_reg + 1'b1;
      end
      if (bag_pop) begin
        bag_rd_ptr_reg <= bag_rd_ptr_reg + 1'b1;
      end
      released_reg <= released_reg - {{(BAG_PTR_W - 1) {1'b0}}, bag_pop} +
                      (commit_line ? {1'b0, head_words} : {BAG_PTR_W{1'b0}});
      bag_done_valid_reg <= bag_pop;
    end
  end

  always @(posedge clk) begin
    if (emb_push) begin
      bag_mem[bag_wr_ptr_reg[BAG_AW-1:0]] <= {wq_bank, wq_status};
    end
    if (bag_pop) begin
      bag_done_reg <= bag_mem[bag_rd_ptr_reg[BAG_AW-1:0]];
    end
  end

  // B ACCOUNTING PER BANK
  reg [OUT_CNT_W-1:0] outstanding_reg[0:1];
  reg [1:0] err_reg;
  reg [1:0] inter_wait_reg;  // interaction job whose last burst is not committed
  reg draining_reg;  // abort seen, old responses still due
  reg drained_valid_reg;
  reg drained_bank_reg;
  reg drained_err_reg;
  wire b_write;
  wire b_bank;
  wire job_head_valid;
  wire job_head_bank;
  wire job_drained;
  /* verilator lint_off UNUSEDSIGNAL */
  // queue ready and fill level read by the bound assertions only
  wire [1:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */
  integer bank;

  assign b_write = b_emb || b_status || b_inter;
  assign b_bank = b_emb ? emb_bid_bank : (b_status ? status_bid_bank : inter_bid_bank);
  assign job_drained = job_head_valid && (outstanding_reg[job_head_bank] == {OUT_CNT_W{1'b0}}) &&
                       (released_reg == {BAG_PTR_W{1'b0}}) && !inter_wait_reg[job_head_bank] &&
                       !abort;

  // jobs whose last status line is committed, oldest first
  vd_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abort),
      .in_valid (commit_line && head_job_last),
      .in_ready (job_in_ready),
      .in_data  (head_bank),
      .out_valid(job_head_valid),
      .out_ready(job_drained),
      .out_data (job_head_bank),
      .count    (job_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      for (bank = 0; bank < 2; bank = bank + 1) begin
        outstanding_reg[bank] <= {OUT_CNT_W{1'b0}};
      end
      err_reg           <= 2'b00;
      inter_wait_reg    <= 2'b00;
      draining_reg      <= 1'b0;
      drained_valid_reg <= 1'b0;
    end else begin
      for (bank = 0; bank < 2; bank = bank + 1) begin
        case ({
          (commit_cmd && (head_bank == bank[0])) || (commit_inter && (ihead_bank == bank[0])),
          b_write && (b_bank == bank[0])
        })
          2'b10:   outstanding_reg[bank] <= outstanding_reg[bank] + 1'b1;
          2'b01:   outstanding_reg[bank] <= outstanding_reg[bank] - 1'b1;
          default: outstanding_reg[bank] <= outstanding_reg[bank];
        endcase
      end
      for (bank = 0; bank < 2; bank = bank + 1) begin
        if (abort) begin
          inter_wait_reg[bank] <= 1'b0;
        end else if (inter_open_valid && (inter_open_bank == bank[0])) begin
          inter_wait_reg[bank] <= 1'b1;
        end else if (commit_inter && ihead_job_last && (ihead_bank == bank[0])) begin
          inter_wait_reg[bank] <= 1'b0;
        end
      end
      if (abort) begin
        err_reg      <= 2'b00;
        draining_reg <= 1'b1;
      end else begin
        if (b_write && b_err && !draining_reg) begin
          err_reg[b_bank] <= 1'b1;
        end
        if (job_drained) begin
          err_reg[job_head_bank] <= 1'b0;
        end
        if ((outstanding_reg[0] == {OUT_CNT_W{1'b0}}) &&
            (outstanding_reg[1] == {OUT_CNT_W{1'b0}})) begin
          draining_reg <= 1'b0;
        end
      end
      drained_valid_reg <= job_drained;
    end
  end

  always @(posedge clk) begin
    if (job_drained) begin
      drained_bank_reg <= job_head_bank;
      drained_err_reg  <= err_reg[job_head_bank];
    end
  end

  // OUTPUTS
  assign m_axi_awsize = `VD_AXI_SIZE_32B;
  assign m_axi_awburst = `VD_AXI_BURST_INCR;

  assign bag_done_valid = bag_done_valid_reg;
  assign bag_done_bank = bag_done_reg[BAG_W-1];
  assign bag_done_status = bag_done_reg[WORD_W-1:0];
  assign job_drained_valid = drained_valid_reg;
  assign job_drained_bank = drained_bank_reg;
  assign job_drained_err = drained_err_reg;
  assign rec_done_valid = rec_done_valid_reg;
  assign rec_done_bank = rec_done_bank_reg;
  assign rec_done_err = rec_done_err_reg;

  assign idle = (bag_beats_reg == {BURST_W{1'b0}}) && !line_open_reg && !flush_pending_reg &&
                !cmd_out_valid && (emb_wr_ptr_reg == emb_rd_ptr_reg) &&
                (pf_used_reg == {PF_CNT_W{1'b0}}) && !worder_out_valid && !w_valid_reg &&
                !m_axi_wvalid && !aw_valid_reg && !m_axi_awvalid && !b_valid && !rec_pending_reg && !rec_bid_valid && !emb_bid_valid &&
                !status_bid_valid && (bag_count == {BAG_PTR_W{1'b0}}) && !bag_done_valid_reg &&
                !job_head_valid && !drained_valid_reg && !rec_done_valid_reg &&
                (iw_beats_reg == {BURST_W{1'b0}}) && !inter_out_valid && !icmd_valid &&
                !inter_bid_valid && (inter_drop_reg == {INTER_CNT_W{1'b0}});

endmodule
