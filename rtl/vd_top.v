// Valdivia-EMB top level.
`include "vd_defines.vh"

module vd_top #(
    parameter NUM_SLOTS = 64,   // bags in flight, 16 to 64
    parameter NUM_READS = 256,  // row reads in flight, 32 to 256
    parameter CACHE_KB  = 256,  // 0 (no cache), 64 or 256
    parameter TILE_DIM  = 16,   // 8 or 16
    parameter ROW_PORTS = 2     // row read ports, 1 or 2
) (
    input wire clk,
    input wire rst_n, // synchronous, also the AXI interfaces' reset

    // AXI4-Lite register slave
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    // AXI4 512-bit row read master, port 0
    output wire [  7:0] m_axi_row0_arid,
    output wire [ 63:0] m_axi_row0_araddr,
    output wire [  7:0] m_axi_row0_arlen,
    output wire [  2:0] m_axi_row0_arsize,   // always 3'b110 (64 bytes)
    output wire [  1:0] m_axi_row0_arburst,  // always INCR
    output wire         m_axi_row0_arvalid,
    input  wire         m_axi_row0_arready,
    input  wire [  7:0] m_axi_row0_rid,
    input  wire [511:0] m_axi_row0_rdata,
    input  wire [  1:0] m_axi_row0_rresp,
    input  wire         m_axi_row0_rlast,
    input  wire         m_axi_row0_rvalid,
    output wire         m_axi_row0_rready,

    // AXI4 512-bit row read master, port 1
    output wire [  7:0] m_axi_row1_arid,
    output wire [ 63:0] m_axi_row1_araddr,
    output wire [  7:0] m_axi_row1_arlen,
    output wire [  2:0] m_axi_row1_arsize,   // always 3'b110 (64 bytes)
    output wire [  1:0] m_axi_row1_arburst,  // always INCR
    output wire         m_axi_row1_arvalid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire         m_axi_row1_arready,
    input  wire [  7:0] m_axi_row1_rid,
    input  wire [511:0] m_axi_row1_rdata,
    input  wire [  1:0] m_axi_row1_rresp,
    input  wire         m_axi_row1_rlast,
    input  wire         m_axi_row1_rvalid,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire         m_axi_row1_rready,

    // AXI4 256-bit master
    output wire [  3:0] m_axi_awid,
    output wire [ 63:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,   // always 3'b101 (32 bytes)
    output wire [  1:0] m_axi_awburst,  // always INCR
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [255:0] m_axi_wdata,
    output wire [ 31:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    output wire [  3:0] m_axi_arid,
    output wire [ 63:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,   // always 3'b101
    output wire [  1:0] m_axi_arburst,  // always INCR
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [  3:0] m_axi_rid,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,

    output wire irq
);

  localparam NUM_RD = `VD_NUM_RD_ALL;
  localparam FEATURE_BANKS = 4;  // samples the tile holds, each with its dense entry

  // RESET DISTRIBUTION
  // The pin loads the first stage and the port handshake flops alone. Every unit and every region
  // that one copy cannot reach within a period takes its own copy of the first stage, so each
  // reset is two flops from the pin. The copies are equal from reset on, so they are kept apart.
  reg first_rst_n_reg;
  reg regs_rst_n_reg;
  reg cmd_rst_n_reg;
  reg fetch_rst_n_reg;
  reg seq_rst_n_reg;
  reg hash_rst_n_reg;
  reg mshr_rst_n_reg;
  reg beat_arb_rst_n_reg;
  reg axi_rd_rst_n_reg;
  reg pool_rst_n_reg;
  reg requant_rst_n_reg;
  reg writer_rst_n_reg;
  reg inter_rst_n_reg;
  reg tile_rst_n_reg;
  reg tile_array_rst_n_reg;
  reg tile_bank_rst_n_reg;
  reg axi_mux_rst_n_reg;

  always @(posedge clk) begin
    first_rst_n_reg <= rst_n;
  end

  (* keep *)
  always @(posedge clk) begin
    regs_rst_n_reg       <= first_rst_n_reg;
    cmd_rst_n_reg        <= first_rst_n_reg;
    fetch_rst_n_reg      <= first_rst_n_reg;
    seq_rst_n_reg        <= first_rst_n_reg;
    hash_rst_n_reg       <= first_rst_n_reg;
    mshr_rst_n_reg       <= first_rst_n_reg;
    beat_arb_rst_n_reg   <= first_rst_n_reg;
    axi_rd_rst_n_reg     <= first_rst_n_reg;
    pool_rst_n_reg       <= first_rst_n_reg;
    requant_rst_n_reg    <= first_rst_n_reg;
    writer_rst_n_reg     <= first_rst_n_reg;
    inter_rst_n_reg      <= first_rst_n_reg;
    tile_rst_n_reg       <= first_rst_n_reg;
    tile_array_rst_n_reg <= first_rst_n_reg;
    tile_bank_rst_n_reg  <= first_rst_n_reg;
    axi_mux_rst_n_reg    <= first_rst_n_reg;
  end

  // The port handshake flops reset from the edge that first samples the pin low and stay in
  // reset until their unit leaves it. A port that left reset before its unit could issue a
  // request that the unit then forgets.
  wire                 regs_port_rst_n = rst_n && first_rst_n_reg && regs_rst_n_reg;
  wire                 axi_rd_port_rst_n = rst_n && first_rst_n_reg && axi_rd_rst_n_reg;
  wire                 writer_port_rst_n = rst_n && first_rst_n_reg && writer_rst_n_reg;
  wire                 axi_mux_port_rst_n = rst_n && first_rst_n_reg && axi_mux_rst_n_reg;

  // RESET AND ABORT
  wire                 abort;
  wire [`VD_GEN_W-1:0] cur_gen;
  wire                 mshr_init_done;
  wire                 fetch_idle;
  wire                 seq_idle;
  wire                 hash_idle;
  wire                 mshr_idle;
  wire                 pool_idle;
  wire                 requant_idle;
  wire                 writer_idle;
  wire                 mux_idle;
  wire                 inter_idle;
  wire                 tile_idle;
  wire                 cache_idle;
  wire                 units_idle;

  assign units_idle = fetch_idle && seq_idle && hash_idle && cache_idle && mshr_idle &&
                      pool_idle && requant_idle && writer_idle && mux_idle && inter_idle &&
                      tile_idle;

  // REGISTER FILE TO COMMAND PROCESSOR
  wire                         cfg_enable;
  wire [       `VD_ADDR_W-1:0] cfg_ring_base;
  wire [                  3:0] cfg_ring_log2;
  wire [   `VD_RING_IDX_W-1:0] cfg_doorbell;
  wire                         cfg_abort_req;
  wire [                 31:0] cfg_wdog_cycles;
  wire                         cmd_busy;
  wire                         cmd_aborting;
  wire                         cmd_sweep;
  wire                         cmd_idle;
  wire [   `VD_RING_IDX_W-1:0] cmd_consumer;
  wire                         cmd_clr_enable;
  wire                         evt_job_valid;
  wire [    `VD_JOB_RES_W-1:0] evt_job_result;
  wire                         evt_abort_done;
  wire                         evt_record_err;

  // 256-BIT READ PORTS
  wire [           NUM_RD-1:0] rd_req_valid;
  wire [           NUM_RD-1:0] rd_req_ready;
  wire [NUM_RD*`VD_ADDR_W-1:0] rd_req_addr;
  wire [         NUM_RD*8-1:0] rd_req_len;
  wire [           NUM_RD-1:0] rd_resp_valid;
  wire [    `VD_BUSDATA_W-1:0] rd_resp_data;
  wire                         rd_resp_err;
  wire                         rd_resp_last;

  // TABLE AND FEATURE BROADCAST
  wire                         tbl_wr_valid;
  wire                         tbl_wr_bank;
  wire [        `VD_TBL_W-1:0] tbl_wr_index;
  wire [         `VD_TD_W-1:0] tbl_wr_data;
  // Read by the address stage once it places rows on port 1.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       `VD_ROW1_W-1:0] tbl_wr_row1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                         fm_wr_valid;
  wire                         fm_wr_bank;
  wire [       `VD_FEAT_W-1:0] fm_wr_index;
  wire [         `VD_FM_W-1:0] fm_wr_data;

  // JOB START
  wire                         job_valid;
  wire                         job_ready;
  wire                         job_bank;
  wire [        `VD_JOB_W-1:0] job_data;

  // FETCHER TO SEQUENCER
  wire                         fq_valid;
  wire                         fq_ready;
  wire                         fq_hdr;
  wire                         fq_bank;
  wire [        `VD_TBL_W-1:0] fq_table;
  wire [       `VD_MODE_W-1:0] fq_mode;
  wire [        `VD_FMT_W-1:0] fq_fmt;
  wire [       `VD_FRAC_W-1:0] fq_frac;
  wire [      `VD_BEATS_W-1:0] fq_beats;
  wire [      `VD_ELEMS_W-1:0] fq_elems;
  wire [      `VD_CAUSE_W-1:0] fq_cause;
  wire [        `VD_LEN_W-1:0] fq_count;
  wire [       `VD_ADDR_W-1:0] fq_emb_addr;
  wire [       `VD_ADDR_W-1:0] fq_stat_addr;
  wire                         fq_job_last;
  wire [        `VD_KEY_W-1:0] fq_key;
  wire [        `VD_WGT_W-1:0] fq_weight;
  wire [      `VD_IFLAG_W-1:0] fq_flag;

  // SEQUENCER TO HASH
  wire                         hq_valid;
  wire                         hq_ready;
  wire [       `VD_SLOT_W-1:0] hq_slot;
  wire [        `VD_GEN_W-1:0] hq_gen;
  wire                         hq_bank;
  wire [        `VD_TBL_W-1:0] hq_table;
  wire [       `VD_MODE_W-1:0] hq_mode;
  wire [        `VD_FMT_W-1:0] hq_fmt;
  wire [       `VD_FRAC_W-1:0] hq_frac;
  wire [        `VD_KEY_W-1:0] hq_key;
  wire [        `VD_WGT_W-1:0] hq_weight;
  wire [      `VD_IFLAG_W-1:0] hq_flag;

  // HASH TO MISS TRACKER
  wire                         rq_valid;
  wire                         rq_ready;
  wire [       `VD_SLOT_W-1:0] rq_slot;
  wire [        `VD_GEN_W-1:0] rq_gen;
  wire                         rq_bank;
  wire [        `VD_TBL_W-1:0] rq_table;
  wire [        `VD_ROW_W-1:0] rq_row;
  wire [       `VD_ADDR_W-1:0] rq_addr;
  wire [      `VD_BEATS_W-1:0] rq_beats;
  wire [        `VD_WGT_W-1:0] rq_weight;
  wire [       `VD_MODE_W-1:0] rq_mode;
  wire [        `VD_FMT_W-1:0] rq_fmt;
  wire [       `VD_FRAC_W-1:0] rq_frac;
  wire [        `VD_SET_W-1:0] rq_set;

  // CACHE TO MISS TRACKER
  wire                         mq_valid;
  wire                         mq_ready;
  wire [       `VD_SLOT_W-1:0] mq_slot;
  wire [        `VD_GEN_W-1:0] mq_gen;
  wire                         mq_bank;
  wire [        `VD_TBL_W-1:0] mq_table;
  wire [        `VD_ROW_W-1:0] mq_row;
  wire [       `VD_ADDR_W-1:0] mq_addr;
  wire [      `VD_BEATS_W-1:0] mq_beats;
  wire [        `VD_WGT_W-1:0] mq_weight;
  wire [       `VD_MODE_W-1:0] mq_mode;
  wire [        `VD_FMT_W-1:0] mq_fmt;
  wire [       `VD_FRAC_W-1:0] mq_frac;
  wire                         mq_fill;
  wire [       `VD_FCTX_W-1:0] mq_fctx;
  wire                         mq_epoch;

  // MISS TRACKER TO CACHE, FILL BEATS AND EXPIRIES
  wire                         fb_valid;
  wire [      `VD_ENTRY_W-1:0] fb_entry;
  wire [       `VD_BEAT_W-1:0] fb_beat;
  wire [    `VD_ROWDATA_W-1:0] fb_data;
  wire                         fb_err;
  wire                         fb_last;
  wire [       `VD_FCTX_W-1:0] fb_fctx;
  wire                         fx_valid;
  wire [      `VD_ENTRY_W-1:0] fx_entry;

  // TABLE SET TO THE CACHE
  wire                         cj_valid;
  wire                         cj_bank;
  wire                         cj_keep;

  // HASH TO SEQUENCER, OUTCOMES WITHOUT A READ
  wire                         hc_valid;
  wire [       `VD_SLOT_W-1:0] hc_slot;
  wire [        `VD_GEN_W-1:0] hc_gen;
  wire [      `VD_CAUSE_W-1:0] hc_cause;
  wire                         hc_zero;

  // OLDEST BAG
  wire                         oldest_valid;
  wire [       `VD_SLOT_W-1:0] oldest_slot;

  // MISS TRACKER AND READ MASTER
  wire                         ar_valid;
  wire                         ar_ready;
  wire [      `VD_ENTRY_W-1:0] ar_entry;
  wire [       `VD_ADDR_W-1:0] ar_addr;
  wire [      `VD_BEATS_W-1:0] ar_beats;
  wire                         ar_start;
  wire [      `VD_ENTRY_W-1:0] ar_start_entry;
  wire                         rb_valid;
  wire                         rb_ready;
  wire [      `VD_ENTRY_W-1:0] rb_entry;
  wire [       `VD_BEAT_W-1:0] rb_beat;
  wire [    `VD_ROWDATA_W-1:0] rb_data;
  wire                         rb_err;
  wire                         rb_last;
  wire                         rb_load;
  wire [      `VD_ENTRY_W-1:0] rb_load_entry;

  // WALKER BEATS TO THE BEAT ARBITER
  wire                         wb_valid;
  wire                         wb_ready;
  wire [       `VD_SLOT_W-1:0] wb_slot;
  wire [        `VD_GEN_W-1:0] wb_gen;
  wire [       `VD_BEAT_W-1:0] wb_beat;
  wire [    `VD_ROWDATA_W-1:0] wb_data;
  wire [        `VD_WGT_W-1:0] wb_weight;
  wire [       `VD_MODE_W-1:0] wb_mode;
  wire [        `VD_FMT_W-1:0] wb_fmt;
  wire [       `VD_FRAC_W-1:0] wb_frac;
  wire [       `VD_QHDR_W-1:0] wb_qhdr;
  wire [      `VD_CAUSE_W-1:0] wb_cause;
  wire                         wb_last;

  // CACHE HIT BEATS TO THE BEAT ARBITER
  wire                         hb_valid;
  wire                         hb_ready;
  wire [       `VD_SLOT_W-1:0] hb_slot;
  wire [        `VD_GEN_W-1:0] hb_gen;
  wire [       `VD_BEAT_W-1:0] hb_beat;
  wire [    `VD_ROWDATA_W-1:0] hb_data;
  wire [        `VD_WGT_W-1:0] hb_weight;
  wire [       `VD_MODE_W-1:0] hb_mode;
  wire [        `VD_FMT_W-1:0] hb_fmt;
  wire [       `VD_FRAC_W-1:0] hb_frac;
  wire [       `VD_QHDR_W-1:0] hb_qhdr;
  wire [      `VD_CAUSE_W-1:0] hb_cause;
  wire                         hb_last;

  // FAN-OUT BEATS TO POOLING
  wire                         pb_valid;
  wire                         pb_ready;
  wire [       `VD_SLOT_W-1:0] pb_slot;
  wire [        `VD_GEN_W-1:0] pb_gen;
  wire [       `VD_BEAT_W-1:0] pb_beat;
  wire [    `VD_ROWDATA_W-1:0] pb_data;
  wire [        `VD_WGT_W-1:0] pb_weight;
  wire [       `VD_MODE_W-1:0] pb_mode;
  wire [        `VD_FMT_W-1:0] pb_fmt;
  wire [       `VD_FRAC_W-1:0] pb_frac;
  wire [       `VD_QHDR_W-1:0] pb_qhdr;
  wire [      `VD_CAUSE_W-1:0] pb_cause;
  wire                         pb_last;

  // CONTRIBUTIONS COUNTED
  wire                         pc_valid;
  wire [       `VD_SLOT_W-1:0] pc_slot;
  wire [        `VD_GEN_W-1:0] pc_gen;
  wire [      `VD_CAUSE_W-1:0] pc_cause;

  // RETIREMENT
  wire                         rt_valid;
  wire                         rt_ready;
  wire [       `VD_SLOT_W-1:0] rt_slot;
  wire                         rt_bank;
  wire [        `VD_TBL_W-1:0] rt_table;
  wire [       `VD_MODE_W-1:0] rt_mode;
  wire [        `VD_FMT_W-1:0] rt_fmt;
  wire [      `VD_BEATS_W-1:0] rt_beats;
  wire [      `VD_ELEMS_W-1:0] rt_elems;
  wire [      `VD_CAUSE_W-1:0] rt_cause;
  wire [        `VD_LEN_W-1:0] rt_count;
  wire                         rt_zero_seen;
  wire [       `VD_ADDR_W-1:0] rt_emb_addr;
  wire [       `VD_ADDR_W-1:0] rt_stat_addr;
  wire                         rt_job_last;
  wire                         rt_free_valid;
  wire [       `VD_SLOT_W-1:0] rt_free_slot;

  // ACCUMULATOR READOUT TO REQUANTIZER
  wire                         ro_valid;
  wire                         ro_ready;
  wire [        `VD_ACC_W-1:0] ro_data;
  wire [       `VD_BEAT_W-1:0] ro_beat;
  wire                         ro_last;
  wire                         ro_bank;
  wire [        `VD_TBL_W-1:0] ro_table;
  wire [       `VD_MODE_W-1:0] ro_mode;
  wire [      `VD_BEATS_W-1:0] ro_beats;
  wire [      `VD_CAUSE_W-1:0] ro_cause;
  wire [        `VD_LEN_W-1:0] ro_count;
  wire [                  9:0] ro_recip_addr;
  wire [       `VD_ADDR_W-1:0] ro_emb_addr;
  wire [       `VD_ADDR_W-1:0] ro_stat_addr;
  wire                         ro_job_last;

  // REQUANTIZED BEATS TO WRITER
  wire                         wq_valid;
  wire                         wq_ready;
  wire [    `VD_BUSDATA_W-1:0] wq_data;
  wire                         wq_first;
  wire                         wq_last;
  wire                         wq_bank;
  wire [      `VD_BEATS_W-1:0] wq_beats;
  wire [       `VD_ADDR_W-1:0] wq_emb_addr;
  wire [       `VD_ADDR_W-1:0] wq_stat_addr;
  wire [                 31:0] wq_status;
  wire                         wq_job_last;
  wire                         ww_valid;
  wire                         ww_ready;

  // INTERACTION JOBS
  wire                         ij_valid;
  wire                         ij_ready;
  wire                         ij_bank;
  wire [         `VD_IJ_W-1:0] ij_data;
  wire                         pe_valid;
  wire                         pe_bank;

  // INTERACTION PATH AND TILE
  wire                         tj_valid;
  wire                         tj_ready;
  wire [                  5:0] tj_features;
  wire [                  3:0] tj_r0;
  wire                         tj_diag;
  wire                         tj_project;
  wire [                  8:0] tj_cols;
  wire [                 15:0] tj_samples;
  wire                         fe_valid;
  wire                         fe_ready;
  wire [    `VD_BUSDATA_W-1:0] fe_data;
  wire [                  3:0] fe_beats;
  wire                         fe_first;
  wire                         fe_last;
  wire                         dn_valid;
  wire [    `VD_BUSDATA_W-1:0] dn_data;
  wire                         dn_err;
  wire                         dn_last;
  wire                         dn_release;
  wire                         wl_valid;
  wire                         wl_ready;
  wire                         wt_valid;
  wire [                 10:0] wt_addr;
  wire [    `VD_BUSDATA_W-1:0] wt_data;
  wire                         wt_err;
  wire                         wt_done;
  wire                         wt_done_err;
  wire                         tr_valid;
  wire                         tr_ready;
  wire [    `VD_BUSDATA_W-1:0] tr_data;
  wire [                  3:0] tr_count;
  wire                         tr_proj;
  wire                         tr_sample_last;
  wire [                 31:0] tr_status;

  // INTERACTION OUTPUT TO WRITER
  wire                         iw_valid;
  wire                         iw_ready;
  wire [    `VD_BUSDATA_W-1:0] iw_data;
  wire [       `VD_ADDR_W-1:0] iw_addr;
  wire                         iw_last;
  wire                         iw_bank;
  wire                         iw_job_last;

  // WRITER AND COMMAND PROCESSOR
  wire                         bag_done_valid;
  wire                         bag_done_bank;
  wire [                 31:0] bag_done_status;
  wire                         job_drained_valid;
  wire                         job_drained_bank;
  wire                         job_drained_err;
  wire                         rec_valid;
  wire                         rec_ready;
  wire                         rec_bank;
  wire [       `VD_ADDR_W-1:0] rec_addr;
  wire [    `VD_BUSDATA_W-1:0] rec_data;
  wire                         rec_done_valid;
  wire                         rec_done_bank;
  wire                         rec_done_err;

  // PERFORMANCE EVENTS
  wire                         evt_row_ar;
  wire                         evt_row_beat;
  wire                         evt_row_hold;
  wire                         evt_merge;
  wire                         evt_expire;
  wire                         evt_tile_stall;
  wire                         evt_sample;
  wire [                 15:0] evt_sample_sat;
  wire [      `VD_CLAMP_W-1:0] evt_dq_clamp;
  wire                         evt_cache_hit;
  wire                         evt_cache_miss;
  wire                         evt_cache_fill;
  wire                         evt_cache_evict;
  wire                         evt_cache_flush;

  // REGISTER FILE
  vd_regs #(
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_READS(NUM_READS),
      .CACHE_KB (CACHE_KB),
      .TILE_DIM (TILE_DIM),
      .ROW_PORTS(ROW_PORTS)
  ) u_regs (
      .clk            (clk),
      .rst_n          (regs_rst_n_reg),
      .port_rst_n     (regs_port_rst_n),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (s_axil_awprot),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (s_axil_arprot),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .cfg_enable     (cfg_enable),
      .cfg_ring_base  (cfg_ring_base),
      .cfg_ring_log2  (cfg_ring_log2),
      .cfg_doorbell   (cfg_doorbell),
      .cfg_abort_req  (cfg_abort_req),
      .cfg_wdog_cycles(cfg_wdog_cycles),
      .cmd_busy       (cmd_busy),
      .cmd_aborting   (cmd_aborting),
      .cmd_sweep      (cmd_sweep),
      .cmd_idle       (cmd_idle),
      .cmd_consumer   (cmd_consumer),
      .cmd_clr_enable (cmd_clr_enable),
      .evt_job_valid  (evt_job_valid),
      .evt_job_result (evt_job_result),
      .evt_abort_done (evt_abort_done),
      .evt_record_err (evt_record_err),
      .evt_bag_valid  (bag_done_valid),
      .evt_bag_status (bag_done_status),
      .evt_item       (fq_valid && fq_ready && !fq_hdr),
      .evt_row_ar     (evt_row_ar),
      .evt_row_beat   (evt_row_beat),
      .evt_row_hold   (evt_row_hold),
      .evt_row_ar1    (1'b0),
      .evt_row_beat1  (1'b0),
      .evt_row_hold1  (1'b0),
      .evt_merge      (evt_merge),
      .evt_expire     (evt_expire),
      .evt_cache_hit  (evt_cache_hit),
      .evt_cache_miss (evt_cache_miss),
      .evt_cache_fill (evt_cache_fill),
      .evt_cache_evict(evt_cache_evict),
      .evt_cache_flush(evt_cache_flush),
      .evt_tile_stall (evt_tile_stall),
      .evt_sample     (evt_sample),
      .evt_sample_sat (evt_sample_sat),
      .evt_dq_clamp   (evt_dq_clamp),
      .irq            (irq)
  );

  // COMMAND PROCESSOR
  vd_cmd #(
      .ROW_PORTS(ROW_PORTS)
  ) u_cmd (
      .clk              (clk),
      .rst_n            (cmd_rst_n_reg),
      .cfg_enable       (cfg_enable),
      .cfg_ring_base    (cfg_ring_base),
      .cfg_ring_log2    (cfg_ring_log2),
      .cfg_doorbell     (cfg_doorbell),
      .cfg_abort_req    (cfg_abort_req),
      .cmd_busy         (cmd_busy),
      .cmd_aborting     (cmd_aborting),
      .cmd_sweep        (cmd_sweep),
      .cmd_idle         (cmd_idle),
      .cmd_consumer     (cmd_consumer),
      .cmd_clr_enable   (cmd_clr_enable),
      .evt_job_valid    (evt_job_valid),
      .evt_job_result   (evt_job_result),
      .evt_abort_done   (evt_abort_done),
      .evt_record_err   (evt_record_err),
      .init_done        (mshr_init_done),
      .units_idle       (units_idle),
      .abort            (abort),
      .rd_req_valid     (rd_req_valid[0]),
      .rd_req_ready     (rd_req_ready[0]),
      .rd_req_addr      (rd_req_addr[0*`VD_ADDR_W+:`VD_ADDR_W]),
      .rd_req_len       (rd_req_len[0*8+:8]),
      .rd_resp_valid    (rd_resp_valid[0]),
      .rd_resp_data     (rd_resp_data),
      .rd_resp_err      (rd_resp_err),
      .rd_resp_last     (rd_resp_last),
      .tbl_wr_valid     (tbl_wr_valid),
      .tbl_wr_bank      (tbl_wr_bank),
      .tbl_wr_index     (tbl_wr_index),
      .tbl_wr_data      (tbl_wr_data),
      .tbl_wr_row1      (tbl_wr_row1),
      .fm_wr_valid      (fm_wr_valid),
      .fm_wr_bank       (fm_wr_bank),
      .fm_wr_index      (fm_wr_index),
      .fm_wr_data       (fm_wr_data),
      .job_valid        (job_valid),
      .job_ready        (job_ready),
      .job_bank         (job_bank),
      .job_data         (job_data),
      .ij_valid         (ij_valid),
      .ij_ready         (ij_ready),
      .ij_bank          (ij_bank),
      .ij_data          (ij_data),
      .pe_valid         (pe_valid),
      .pe_bank          (pe_bank),
      .cj_valid         (cj_valid),
      .cj_bank          (cj_bank),
      .cj_keep          (cj_keep),
      .bag_done_valid   (bag_done_valid),
      .bag_done_bank    (bag_done_bank),
      .bag_done_status  (bag_done_status),
      .job_drained_valid(job_drained_valid),
      .job_drained_bank (job_drained_bank),
      .job_drained_err  (job_drained_err),
      .rec_valid        (rec_valid),
      .rec_ready        (rec_ready),
      .rec_bank         (rec_bank),
      .rec_addr         (rec_addr),
      .rec_data         (rec_data),
      .rec_done_valid   (rec_done_valid),
      .rec_done_bank    (rec_done_bank),
      .rec_done_err     (rec_done_err)
  );

  // DESCRIPTOR AND INDEX FETCHER
  vd_fetch u_fetch (
      .clk          (clk),
      .rst_n        (fetch_rst_n_reg),
      .abort        (abort),
      .idle         (fetch_idle),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job_bank     (job_bank),
      .job_data     (job_data),
      .fm_wr_valid  (fm_wr_valid),
      .fm_wr_bank   (fm_wr_bank),
      .fm_wr_index  (fm_wr_index),
      .fm_wr_data   (fm_wr_data),
      .rd_req_valid (rd_req_valid[3:1]),
      .rd_req_ready (rd_req_ready[3:1]),
      .rd_req_addr  (rd_req_addr[4*`VD_ADDR_W-1:1*`VD_ADDR_W]),
      .rd_req_len   (rd_req_len[4*8-1:1*8]),
      .rd_resp_valid(rd_resp_valid[3:1]),
      .rd_resp_data (rd_resp_data),
      .rd_resp_err  (rd_resp_err),
      .rd_resp_last (rd_resp_last),
      .fq_valid     (fq_valid),
      .fq_ready     (fq_ready),
      .fq_hdr       (fq_hdr),
      .fq_bank      (fq_bank),
      .fq_table     (fq_table),
      .fq_mode      (fq_mode),
      .fq_fmt       (fq_fmt),
      .fq_frac      (fq_frac),
      .fq_beats     (fq_beats),
      .fq_elems     (fq_elems),
      .fq_cause     (fq_cause),
      .fq_count     (fq_count),
      .fq_emb_addr  (fq_emb_addr),
      .fq_stat_addr (fq_stat_addr),
      .fq_job_last  (fq_job_last),
      .fq_key       (fq_key),
      .fq_weight    (fq_weight),
      .fq_flag      (fq_flag)
  );

  // OUT-OF-ORDER SEQUENCER
  vd_seq #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_seq (
      .clk          (clk),
      .rst_n        (seq_rst_n_reg),
      .abort        (abort),
      .idle         (seq_idle),
      .cur_gen      (cur_gen),
      .fq_valid     (fq_valid),
      .fq_ready     (fq_ready),
      .fq_hdr       (fq_hdr),
      .fq_bank      (fq_bank),
      .fq_table     (fq_table),
      .fq_mode      (fq_mode),
      .fq_fmt       (fq_fmt),
      .fq_frac      (fq_frac),
      .fq_beats     (fq_beats),
      .fq_elems     (fq_elems),
      .fq_cause     (fq_cause),
      .fq_count     (fq_count),
      .fq_emb_addr  (fq_emb_addr),
      .fq_stat_addr (fq_stat_addr),
      .fq_job_last  (fq_job_last),
      .fq_key       (fq_key),
      .fq_weight    (fq_weight),
      .fq_flag      (fq_flag),
      .hq_valid     (hq_valid),
      .hq_ready     (hq_ready),
      .hq_slot      (hq_slot),
      .hq_gen       (hq_gen),
      .hq_bank      (hq_bank),
      .hq_table     (hq_table),
      .hq_mode      (hq_mode),
      .hq_fmt       (hq_fmt),
      .hq_frac      (hq_frac),
      .hq_key       (hq_key),
      .hq_weight    (hq_weight),
      .hq_flag      (hq_flag),
      .hc_valid     (hc_valid),
      .hc_slot      (hc_slot),
      .hc_gen       (hc_gen),
      .hc_cause     (hc_cause),
      .hc_zero      (hc_zero),
      .pc_valid     (pc_valid),
      .pc_slot      (pc_slot),
      .pc_gen       (pc_gen),
      .pc_cause     (pc_cause),
      .oldest_valid (oldest_valid),
      .oldest_slot  (oldest_slot),
      .rt_valid     (rt_valid),
      .rt_ready     (rt_ready),
      .rt_slot      (rt_slot),
      .rt_bank      (rt_bank),
      .rt_table     (rt_table),
      .rt_mode      (rt_mode),
      .rt_fmt       (rt_fmt),
      .rt_beats     (rt_beats),
      .rt_elems     (rt_elems),
      .rt_cause     (rt_cause),
      .rt_count     (rt_count),
      .rt_zero_seen (rt_zero_seen),
      .rt_emb_addr  (rt_emb_addr),
      .rt_stat_addr (rt_stat_addr),
      .rt_job_last  (rt_job_last),
      .rt_free_valid(rt_free_valid),
      .rt_free_slot (rt_free_slot)
  );

  // HASH UNIT
  vd_hash #(
      .CACHE_KB(CACHE_KB)
  ) u_hash (
      .clk         (clk),
      .rst_n       (hash_rst_n_reg),
      .abort       (abort),
      .idle        (hash_idle),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr_bank (tbl_wr_bank),
      .tbl_wr_index(tbl_wr_index),
      .tbl_wr_data (tbl_wr_data),
      .hq_valid    (hq_valid),
      .hq_ready    (hq_ready),
      .hq_slot     (hq_slot),
      .hq_gen      (hq_gen),
      .hq_bank     (hq_bank),
      .hq_table    (hq_table),
      .hq_mode     (hq_mode),
      .hq_fmt      (hq_fmt),
      .hq_frac     (hq_frac),
      .hq_key      (hq_key),
      .hq_weight   (hq_weight),
      .hq_flag     (hq_flag),
      .rq_valid    (rq_valid),
      .rq_ready    (rq_ready),
      .rq_slot     (rq_slot),
      .rq_gen      (rq_gen),
      .rq_bank     (rq_bank),
      .rq_table    (rq_table),
      .rq_row      (rq_row),
      .rq_addr     (rq_addr),
      .rq_beats    (rq_beats),
      .rq_weight   (rq_weight),
      .rq_mode     (rq_mode),
      .rq_fmt      (rq_fmt),
      .rq_frac     (rq_frac),
      .rq_set      (rq_set),
      .hc_valid    (hc_valid),
      .hc_slot     (hc_slot),
      .hc_gen      (hc_gen),
      .hc_cause    (hc_cause),
      .hc_zero     (hc_zero)
  );

  // HOT-ROW CACHE
  generate
    if (CACHE_KB != 0) begin : g_cache
      // The miss tracker keys its entries by table and row, so it has no use for the set.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`VD_SET_W-1:0] mq_set;
      /* verilator lint_on UNUSEDSIGNAL */

      // The cache core and each way's tag and data banks take their own copies.
      reg                  cache_rst_n_reg;
      reg  [ `VD_WAYS-1:0] cache_way_rst_n_reg;

      (* keep *)
      always @(posedge clk) begin
        cache_rst_n_reg     <= first_rst_n_reg;
        cache_way_rst_n_reg <= {`VD_WAYS{first_rst_n_reg}};
      end

      vd_cache #(
          .CACHE_KB(CACHE_KB)
      ) u_cache (
          .clk            (clk),
          .rst_n          (cache_rst_n_reg),
          .way_rst_n      (cache_way_rst_n_reg),
          .abort          (abort),
          .idle           (cache_idle),
          .tbl_wr_valid   (tbl_wr_valid),
          .tbl_wr_bank    (tbl_wr_bank),
          .tbl_wr_index   (tbl_wr_index),
          .tbl_wr_data    (tbl_wr_data),
          .cj_valid       (cj_valid),
          .cj_bank        (cj_bank),
          .cj_keep        (cj_keep),
          .rq_valid       (rq_valid),
          .rq_ready       (rq_ready),
          .rq_slot        (rq_slot),
          .rq_gen         (rq_gen),
          .rq_bank        (rq_bank),
          .rq_table       (rq_table),
          .rq_row         (rq_row),
          .rq_addr        (rq_addr),
          .rq_beats       (rq_beats),
          .rq_weight      (rq_weight),
          .rq_mode        (rq_mode),
          .rq_fmt         (rq_fmt),
          .rq_frac        (rq_frac),
          .rq_set         (rq_set),
          .mq_valid       (mq_valid),
          .mq_ready       (mq_ready),
          .mq_slot        (mq_slot),
          .mq_gen         (mq_gen),
          .mq_bank        (mq_bank),
          .mq_table       (mq_table),
          .mq_row         (mq_row),
          .mq_addr        (mq_addr),
          .mq_beats       (mq_beats),
          .mq_weight      (mq_weight),
          .mq_mode        (mq_mode),
          .mq_fmt         (mq_fmt),
          .mq_frac        (mq_frac),
          .mq_set         (mq_set),
          .mq_fill        (mq_fill),
          .mq_fctx        (mq_fctx),
          .mq_epoch       (mq_epoch),
          .fb_valid       (fb_valid),
          .fb_entry       (fb_entry),
          .fb_beat        (fb_beat),
          .fb_data        (fb_data),
          .fb_err         (fb_err),
          .fb_last        (fb_last),
          .fb_fctx        (fb_fctx),
          .fx_valid       (fx_valid),
          .fx_entry       (fx_entry),
          .hb_valid       (hb_valid),
          .hb_ready       (hb_ready),
          .hb_slot        (hb_slot),
          .hb_gen         (hb_gen),
          .hb_beat        (hb_beat),
          .hb_data        (hb_data),
          .hb_weight      (hb_weight),
          .hb_mode        (hb_mode),
          .hb_fmt         (hb_fmt),
          .hb_frac        (hb_frac),
          .hb_qhdr        (hb_qhdr),
          .hb_cause       (hb_cause),
          .hb_last        (hb_last),
          .evt_cache_hit  (evt_cache_hit),
          .evt_cache_miss (evt_cache_miss),
          .evt_cache_fill (evt_cache_fill),
          .evt_cache_evict(evt_cache_evict),
          .evt_cache_flush(evt_cache_flush)
      );
    end else begin : g_no_cache
      // Every request goes to the miss tracker as a plain read.
      assign cache_idle      = 1'b1;
      assign mq_valid        = rq_valid;
      assign rq_ready        = mq_ready;
      assign mq_slot         = rq_slot;
      assign mq_gen          = rq_gen;
      assign mq_bank         = rq_bank;
      assign mq_table        = rq_table;
      assign mq_row          = rq_row;
      assign mq_addr         = rq_addr;
      assign mq_beats        = rq_beats;
      assign mq_weight       = rq_weight;
      assign mq_mode         = rq_mode;
      assign mq_fmt          = rq_fmt;
      assign mq_frac         = rq_frac;
      assign mq_fill         = 1'b0;
      assign mq_fctx         = {`VD_FCTX_W{1'b0}};
      assign mq_epoch        = 1'b0;
      assign hb_valid        = 1'b0;
      assign hb_slot         = {`VD_SLOT_W{1'b0}};
      assign hb_gen          = {`VD_GEN_W{1'b0}};
      assign hb_beat         = {`VD_BEAT_W{1'b0}};
      assign hb_data         = {`VD_ROWDATA_W{1'b0}};
      assign hb_weight       = {`VD_WGT_W{1'b0}};
      assign hb_mode         = {`VD_MODE_W{1'b0}};
      assign hb_fmt          = {`VD_FMT_W{1'b0}};
      assign hb_frac         = {`VD_FRAC_W{1'b0}};
      assign hb_qhdr         = {`VD_QHDR_W{1'b0}};
      assign hb_cause        = {`VD_CAUSE_W{1'b0}};
      assign hb_last         = 1'b0;
      assign evt_cache_hit   = 1'b0;
      assign evt_cache_miss  = 1'b0;
      assign evt_cache_fill  = 1'b0;
      assign evt_cache_evict = 1'b0;
      assign evt_cache_flush = 1'b0;

      // The fill tap, the table-set signal and the set index have no consumer here.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_cache = &{1'b0, fb_valid, fb_entry, fb_beat, fb_data, fb_err, fb_last, fb_fctx,
                            fx_valid, fx_entry, cj_valid, cj_bank, cj_keep, hb_ready, rq_set};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // MISS TRACKER
  vd_mshr #(
      .NUM_READS(NUM_READS)
  ) u_mshr (
      .clk            (clk),
      .rst_n          (mshr_rst_n_reg),
      .abort          (abort),
      .idle           (mshr_idle),
      .init_done      (mshr_init_done),
      .cfg_wdog_cycles(cfg_wdog_cycles),
      .oldest_valid   (oldest_valid),
      .oldest_slot    (oldest_slot),
      .mq_valid       (mq_valid),
      .mq_ready       (mq_ready),
      .mq_slot        (mq_slot),
      .mq_gen         (mq_gen),
      .mq_bank        (mq_bank),
      .mq_table       (mq_table),
      .mq_row         (mq_row),
      .mq_addr        (mq_addr),
      .mq_beats       (mq_beats),
      .mq_weight      (mq_weight),
      .mq_mode        (mq_mode),
      .mq_fmt         (mq_fmt),
      .mq_frac        (mq_frac),
      .mq_fill        (mq_fill),
      .mq_fctx        (mq_fctx),
      .mq_epoch       (mq_epoch),
      .ar_valid       (ar_valid),
      .ar_ready       (ar_ready),
      .ar_entry       (ar_entry),
      .ar_addr        (ar_addr),
      .ar_beats       (ar_beats),
      .ar_start       (ar_start),
      .ar_start_entry (ar_start_entry),
      .rb_valid       (rb_valid),
      .rb_ready       (rb_ready),
      .rb_entry       (rb_entry),
      .rb_beat        (rb_beat),
      .rb_data        (rb_data),
      .rb_err         (rb_err),
      .rb_last        (rb_last),
      .row_hold       (evt_row_hold),
      .rb_load        (rb_load),
      .rb_load_entry  (rb_load_entry),
      .pb_valid       (wb_valid),
      .pb_ready       (wb_ready),
      .pb_slot        (wb_slot),
      .pb_gen         (wb_gen),
      .pb_beat        (wb_beat),
      .pb_data        (wb_data),
      .pb_weight      (wb_weight),
      .pb_mode        (wb_mode),
      .pb_fmt         (wb_fmt),
      .pb_frac        (wb_frac),
      .pb_qhdr        (wb_qhdr),
      .pb_cause       (wb_cause),
      .pb_last        (wb_last),
      .fb_valid       (fb_valid),
      .fb_entry       (fb_entry),
      .fb_beat        (fb_beat),
      .fb_data        (fb_data),
      .fb_err         (fb_err),
      .fb_last        (fb_last),
      .fb_fctx        (fb_fctx),
      .fx_valid       (fx_valid),
      .fx_entry       (fx_entry),
      .evt_merge      (evt_merge),
      .evt_expire     (evt_expire)
  );

  // BEAT ARBITER
  vd_beat_arb u_beat_arb (
      .clk      (clk),
      .rst_n    (beat_arb_rst_n_reg),
      .abort    (abort),
      .wb_valid (wb_valid),
      .wb_ready (wb_ready),
      .wb_slot  (wb_slot),
      .wb_gen   (wb_gen),
      .wb_beat  (wb_beat),
      .wb_data  (wb_data),
      .wb_weight(wb_weight),
      .wb_mode  (wb_mode),
      .wb_fmt   (wb_fmt),
      .wb_frac  (wb_frac),
      .wb_qhdr  (wb_qhdr),
      .wb_cause (wb_cause),
      .wb_last  (wb_last),
      .hb_valid (hb_valid),
      .hb_ready (hb_ready),
      .hb_slot  (hb_slot),
      .hb_gen   (hb_gen),
      .hb_beat  (hb_beat),
      .hb_data  (hb_data),
      .hb_weight(hb_weight),
      .hb_mode  (hb_mode),
      .hb_fmt   (hb_fmt),
      .hb_frac  (hb_frac),
      .hb_qhdr  (hb_qhdr),
      .hb_cause (hb_cause),
      .hb_last  (hb_last),
      .pb_valid (pb_valid),
      .pb_ready (pb_ready),
      .pb_slot  (pb_slot),
      .pb_gen   (pb_gen),
      .pb_beat  (pb_beat),
      .pb_data  (pb_data),
      .pb_weight(pb_weight),
      .pb_mode  (pb_mode),
      .pb_fmt   (pb_fmt),
      .pb_frac  (pb_frac),
      .pb_qhdr  (pb_qhdr),
      .pb_cause (pb_cause),
      .pb_last  (pb_last)
  );

  // ROW READ MASTER
  vd_axi_rd #(
      .NUM_READS(NUM_READS)
  ) u_axi_rd (
      .clk              (clk),
      .rst_n            (axi_rd_rst_n_reg),
      .port_rst_n       (axi_rd_port_rst_n),
      .ar_valid         (ar_valid),
      .ar_ready         (ar_ready),
      .ar_entry         (ar_entry),
      .ar_addr          (ar_addr),
      .ar_beats         (ar_beats),
      .rb_valid         (rb_valid),
      .rb_ready         (rb_ready),
      .rb_entry         (rb_entry),
      .rb_beat          (rb_beat),
      .rb_data          (rb_data),
      .rb_err           (rb_err),
      .rb_last          (rb_last),
      .rb_load          (rb_load),
      .rb_load_entry    (rb_load_entry),
      .ar_start         (ar_start),
      .ar_start_entry   (ar_start_entry),
      .row_hold         (evt_row_hold),
      .evt_row_ar       (evt_row_ar),
      .evt_row_beat     (evt_row_beat),
      .m_axi_row0_arid   (m_axi_row0_arid),
      .m_axi_row0_araddr (m_axi_row0_araddr),
      .m_axi_row0_arlen  (m_axi_row0_arlen),
      .m_axi_row0_arsize (m_axi_row0_arsize),
      .m_axi_row0_arburst(m_axi_row0_arburst),
      .m_axi_row0_arvalid(m_axi_row0_arvalid),
      .m_axi_row0_arready(m_axi_row0_arready),
      .m_axi_row0_rid    (m_axi_row0_rid),
      .m_axi_row0_rdata  (m_axi_row0_rdata),
      .m_axi_row0_rresp  (m_axi_row0_rresp),
      .m_axi_row0_rlast  (m_axi_row0_rlast),
      .m_axi_row0_rvalid (m_axi_row0_rvalid),
      .m_axi_row0_rready (m_axi_row0_rready)
  );

  // ROW PORT 1
  // Port 1 carries no reads yet, so its outputs are held low and its inputs are ignored.
  assign m_axi_row1_arid    = 8'd0;
  assign m_axi_row1_araddr  = 64'd0;
  assign m_axi_row1_arlen   = 8'd0;
  assign m_axi_row1_arsize  = `VD_AXI_SIZE_64B;
  assign m_axi_row1_arburst = `VD_AXI_BURST_INCR;
  assign m_axi_row1_arvalid = 1'b0;
  assign m_axi_row1_rready  = 1'b0;

  // POOLING UNIT
  vd_pool #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_pool (
      .clk          (clk),
      .rst_n        (pool_rst_n_reg),
      .abort        (abort),
      .idle         (pool_idle),
      .cur_gen      (cur_gen),
      .pb_valid     (pb_valid),
      .pb_ready     (pb_ready),
      .pb_slot      (pb_slot),
      .pb_gen       (pb_gen),
      .pb_beat      (pb_beat),
      .pb_data      (pb_data),
      .pb_weight    (pb_weight),
      .pb_mode      (pb_mode),
      .pb_cause     (pb_cause),
      .pb_last      (pb_last),
      .pb_fmt       (pb_fmt),
      .pb_frac      (pb_frac),
      .pb_qhdr      (pb_qhdr),
      .pc_valid     (pc_valid),
      .pc_slot      (pc_slot),
      .pc_gen       (pc_gen),
      .pc_cause     (pc_cause),
      .evt_dq_clamp (evt_dq_clamp),
      .rt_valid     (rt_valid),
      .rt_ready     (rt_ready),
      .rt_slot      (rt_slot),
      .rt_bank      (rt_bank),
      .rt_table     (rt_table),
      .rt_mode      (rt_mode),
      .rt_beats     (rt_beats),
      .rt_fmt       (rt_fmt),
      .rt_elems     (rt_elems),
      .rt_cause     (rt_cause),
      .rt_count     (rt_count),
      .rt_zero_seen (rt_zero_seen),
      .rt_emb_addr  (rt_emb_addr),
      .rt_stat_addr (rt_stat_addr),
      .rt_job_last  (rt_job_last),
      .rt_free_valid(rt_free_valid),
      .rt_free_slot (rt_free_slot),
      .ro_valid     (ro_valid),
      .ro_ready     (ro_ready),
      .ro_data      (ro_data),
      .ro_beat      (ro_beat),
      .ro_last      (ro_last),
      .ro_bank      (ro_bank),
      .ro_table     (ro_table),
      .ro_mode      (ro_mode),
      .ro_beats     (ro_beats),
      .ro_cause     (ro_cause),
      .ro_count     (ro_count),
      .ro_recip_addr(ro_recip_addr),
      .ro_emb_addr  (ro_emb_addr),
      .ro_stat_addr (ro_stat_addr),
      .ro_job_last  (ro_job_last)
  );

  // REQUANTIZER
  vd_requant u_requant (
      .clk          (clk),
      .rst_n        (requant_rst_n_reg),
      .abort        (abort),
      .idle         (requant_idle),
      .tbl_wr_valid (tbl_wr_valid),
      .tbl_wr_bank  (tbl_wr_bank),
      .tbl_wr_index (tbl_wr_index),
      .tbl_wr_data  (tbl_wr_data),
      .ro_valid     (ro_valid),
      .ro_ready     (ro_ready),
      .ro_data      (ro_data),
      .ro_beat      (ro_beat),
      .ro_last      (ro_last),
      .ro_bank      (ro_bank),
      .ro_table     (ro_table),
      .ro_mode      (ro_mode),
      .ro_beats     (ro_beats),
      .ro_cause     (ro_cause),
      .ro_count     (ro_count),
      .ro_recip_addr(ro_recip_addr),
      .ro_emb_addr  (ro_emb_addr),
      .ro_stat_addr (ro_stat_addr),
      .ro_job_last  (ro_job_last),
      .wq_valid     (wq_valid),
      .wq_ready     (wq_ready),
      .wq_data      (wq_data),
      .wq_first     (wq_first),
      .wq_last      (wq_last),
      .wq_bank      (wq_bank),
      .wq_beats     (wq_beats),
      .wq_emb_addr  (wq_emb_addr),
      .wq_stat_addr (wq_stat_addr),
      .wq_status    (wq_status),
      .wq_job_last  (wq_job_last)
  );

  // RESULT WRITER
  vd_writer u_writer (
      .clk              (clk),
      .rst_n            (writer_rst_n_reg),
      .port_rst_n       (writer_port_rst_n),
      .abort            (abort),
      .idle             (writer_idle),
      .wq_valid         (ww_valid),
      .wq_ready         (ww_ready),
      .wq_data          (wq_data),
      .wq_first         (wq_first),
      .wq_last          (wq_last),
      .wq_bank          (wq_bank),
      .wq_beats         (wq_beats),
      .wq_emb_addr      (wq_emb_addr),
      .wq_stat_addr     (wq_stat_addr),
      .wq_status        (wq_status),
      .wq_job_last      (wq_job_last),
      .iw_valid         (iw_valid),
      .iw_ready         (iw_ready),
      .iw_data          (iw_data),
      .iw_addr          (iw_addr),
      .iw_last          (iw_last),
      .iw_bank          (iw_bank),
      .iw_job_last      (iw_job_last),
      .inter_open_valid (ij_valid && ij_ready),
      .inter_open_bank  (ij_bank),
      .bag_done_valid   (bag_done_valid),
      .bag_done_bank    (bag_done_bank),
      .bag_done_status  (bag_done_status),
      .job_drained_valid(job_drained_valid),
      .job_drained_bank (job_drained_bank),
      .job_drained_err  (job_drained_err),
      .rec_valid        (rec_valid),
      .rec_ready        (rec_ready),
      .rec_bank         (rec_bank),
      .rec_addr         (rec_addr),
      .rec_data         (rec_data),
      .rec_done_valid   (rec_done_valid),
      .rec_done_bank    (rec_done_bank),
      .rec_done_err     (rec_done_err),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready)
  );

  // INTERACTION PATH
  vd_inter #(
      .FEATURE_BANKS(FEATURE_BANKS)
  ) u_inter (
      .clk           (clk),
      .rst_n         (inter_rst_n_reg),
      .abort         (abort),
      .idle          (inter_idle),
      .ij_valid      (ij_valid),
      .ij_ready      (ij_ready),
      .ij_bank       (ij_bank),
      .ij_data       (ij_data),
      .pe_valid      (pe_valid),
      .pe_bank       (pe_bank),
      .wq_valid      (wq_valid),
      .wq_ready      (wq_ready),
      .wq_data       (wq_data),
      .wq_first      (wq_first),
      .wq_last       (wq_last),
      .wq_bank       (wq_bank),
      .wq_beats      (wq_beats),
      .wq_job_last   (wq_job_last),
      .ww_valid      (ww_valid),
      .ww_ready      (ww_ready),
      .tj_valid      (tj_valid),
      .tj_ready      (tj_ready),
      .tj_features   (tj_features),
      .tj_r0         (tj_r0),
      .tj_diag       (tj_diag),
      .tj_project    (tj_project),
      .tj_cols       (tj_cols),
      .tj_samples    (tj_samples),
      .fe_valid      (fe_valid),
      .fe_ready      (fe_ready),
      .fe_data       (fe_data),
      .fe_beats      (fe_beats),
      .fe_first      (fe_first),
      .fe_last       (fe_last),
      .dn_valid      (dn_valid),
      .dn_data       (dn_data),
      .dn_err        (dn_err),
      .dn_last       (dn_last),
      .dn_release    (dn_release),
      .wl_valid      (wl_valid),
      .wl_ready      (wl_ready),
      .wt_valid      (wt_valid),
      .wt_addr       (wt_addr),
      .wt_data       (wt_data),
      .wt_err        (wt_err),
      .wt_done       (wt_done),
      .wt_done_err   (wt_done_err),
      .tr_valid      (tr_valid),
      .tr_ready      (tr_ready),
      .tr_data       (tr_data),
      .tr_count      (tr_count),
      .tr_proj       (tr_proj),
      .tr_sample_last(tr_sample_last),
      .tr_status     (tr_status),
      .rd_req_valid  (rd_req_valid[5:4]),
      .rd_req_ready  (rd_req_ready[5:4]),
      .rd_req_addr   (rd_req_addr[6*`VD_ADDR_W-1:4*`VD_ADDR_W]),
      .rd_req_len    (rd_req_len[6*8-1:4*8]),
      .rd_resp_valid (rd_resp_valid[5:4]),
      .rd_resp_data  (rd_resp_data),
      .rd_resp_err   (rd_resp_err),
      .rd_resp_last  (rd_resp_last),
      .iw_valid      (iw_valid),
      .iw_ready      (iw_ready),
      .iw_data       (iw_data),
      .iw_addr       (iw_addr),
      .iw_last       (iw_last),
      .iw_bank       (iw_bank),
      .iw_job_last   (iw_job_last),
      .evt_sample    (evt_sample),
      .evt_sample_sat(evt_sample_sat)
  );

  // INTERACTION TILE
  vd_tile #(
      .TILE_DIM     (TILE_DIM),
      .FEATURE_BANKS(FEATURE_BANKS)
  ) u_tile (
      .clk           (clk),
      .rst_n         (tile_rst_n_reg),
      .array_rst_n   (tile_array_rst_n_reg),
      .bank_rst_n    (tile_bank_rst_n_reg),
      .abort         (abort),
      .idle          (tile_idle),
      .tj_valid      (tj_valid),
      .tj_ready      (tj_ready),
      .tj_features   (tj_features),
      .tj_r0         (tj_r0),
      .tj_diag       (tj_diag),
      .tj_project    (tj_project),
      .tj_cols       (tj_cols),
      .tj_samples    (tj_samples),
      .fe_valid      (fe_valid),
      .fe_ready      (fe_ready),
      .fe_data       (fe_data),
      .fe_beats      (fe_beats),
      .fe_first      (fe_first),
      .fe_last       (fe_last),
      .dn_valid      (dn_valid),
      .dn_data       (dn_data),
      .dn_err        (dn_err),
      .dn_last       (dn_last),
      .dn_release    (dn_release),
      .wl_valid      (wl_valid),
      .wl_ready      (wl_ready),
      .wt_valid      (wt_valid),
      .wt_addr       (wt_addr),
      .wt_data       (wt_data),
      .wt_err        (wt_err),
      .wt_done       (wt_done),
      .wt_done_err   (wt_done_err),
      .tr_valid      (tr_valid),
      .tr_ready      (tr_ready),
      .tr_data       (tr_data),
      .tr_count      (tr_count),
      .tr_proj       (tr_proj),
      .tr_sample_last(tr_sample_last),
      .tr_status     (tr_status),
      .evt_tile_stall(evt_tile_stall)
  );

  // 256-BIT READ ARBITER
  vd_axi_mux #(
      .NUM_PORTS(NUM_RD)
  ) u_axi_mux (
      .clk          (clk),
      .rst_n        (axi_mux_rst_n_reg),
      .port_rst_n   (axi_mux_port_rst_n),
      .idle         (mux_idle),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req_addr  (rd_req_addr),
      .rd_req_len   (rd_req_len),
      .rd_resp_valid(rd_resp_valid),
      .rd_resp_data (rd_resp_data),
      .rd_resp_err  (rd_resp_err),
      .rd_resp_last (rd_resp_last),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

endmodule
