// Unit testbench for the command processor.
`include "vd_defines.vh"

// The models mix int arithmetic with vectors of the design on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_cmd #(
    parameter NUM_READS = 256,
    parameter ROW_PORTS = 2
);

  localparam WATCHDOG_CYCLES = 3000000;
  localparam STALL_LIMIT = 40000;
  localparam SWEEP_CYCLES = NUM_READS + 8;

  // result codes
  localparam [7:0] RES_OK = 0;
  localparam [7:0] RES_BAGS_BAD = 1;
  localparam [7:0] RES_BAD_DESC = 2;
  localparam [7:0] RES_DESC_FETCH = 3;
  localparam [7:0] RES_WRITE_ERR = 4;
  localparam [7:0] RES_ABORTED = 5;

  // register offsets
  localparam [11:0] REG_CONTROL = 'h010;
  localparam [11:0] REG_STATUS = 'h014;
  localparam [11:0] REG_RING_LO = 'h018;
  localparam [11:0] REG_RING_HI = 'h01C;
  localparam [11:0] REG_RING_LOG2 = 'h020;
  localparam [11:0] REG_DOORBELL = 'h024;
  localparam [11:0] REG_CONSUMER = 'h028;
  localparam [11:0] REG_INT_STATUS = 'h02C;
  localparam [11:0] REG_INT_ENABLE = 'h030;
  localparam [11:0] REG_COAL_COUNT = 'h034;
  localparam [11:0] REG_COAL_TIMER = 'h038;

  // register bits
  localparam [31:0] CONTROL_ENABLE = 32'h1;
  localparam [31:0] CONTROL_ABORT = 32'h2;
  localparam [31:0] INT_JOB_DONE = 32'h1;
  localparam [31:0] INT_ABORT_DONE = 32'h4;
  localparam [31:0] INT_ALL = 32'hF;

  reg clk;
  reg rst_n;

  // AXI4-Lite
  reg [11:0] s_axil_awaddr;
  reg s_axil_awvalid;
  wire s_axil_awready;
  reg [31:0] s_axil_wdata;
  reg [3:0] s_axil_wstrb;
  reg s_axil_wvalid;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  reg s_axil_bready;
  reg [11:0] s_axil_araddr;
  reg s_axil_arvalid;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  reg s_axil_rready;
  wire irq;

  // register file to command processor
  wire cfg_enable;
  wire [63:0] cfg_ring_base;
  wire [3:0] cfg_ring_log2;
  wire [15:0] cfg_doorbell;
  wire cfg_abort_req;
  wire [31:0] cfg_wdog_cycles;
  wire cmd_busy;
  wire cmd_aborting;
  wire cmd_sweep;
  wire cmd_idle;
  wire [15:0] cmd_consumer;
  wire cmd_clr_enable;
  wire evt_job_valid;
  wire [7:0] evt_job_result;
  wire evt_abort_done;
  wire evt_record_err;

  // played by the testbench
  reg init_done;
  reg units_idle;
  wire abort;
  wire rd_req_valid;
  reg rd_req_ready;
  wire [`VD_ADDR_W-1:0] rd_req_addr;
  wire [7:0] rd_req_len;
  reg rd_resp_valid;
  reg [`VD_BUSDATA_W-1:0] rd_resp_data;
  reg rd_resp_err;
  reg rd_resp_last;
  wire tbl_wr_valid;
  wire tbl_wr_bank;
  wire [`VD_TBL_W-1:0] tbl_wr_index;
  wire [`VD_TD_W-1:0] tbl_wr_data;
  wire [`VD_ROW1_W-1:0] tbl_wr_row1;
  wire fm_wr_valid;
  wire fm_wr_bank;
  wire [`VD_FEAT_W-1:0] fm_wr_index;
  wire [`VD_FM_W-1:0] fm_wr_data;
  wire job_valid;
  reg job_ready;
  wire job_bank;
  wire [`VD_JOB_W-1:0] job_data;
  wire ij_valid;
  reg ij_ready;
  wire ij_bank;
  wire [`VD_IJ_W-1:0] ij_data;
  reg pe_valid;
  reg pe_bank;
  wire cj_valid;
  wire cj_bank;
  wire cj_keep;
  reg bag_done_valid;
  reg bag_done_bank;
  reg [31:0] bag_done_status;
  reg job_drained_valid;
  reg job_drained_bank;
  reg job_drained_err;
  wire rec_valid;
  reg rec_ready;
  wire rec_bank;
  wire [`VD_ADDR_W-1:0] rec_addr;
  wire [`VD_BUSDATA_W-1:0] rec_data;
  reg rec_done_valid;
  reg rec_done_bank;
  reg rec_done_err;

  vd_regs #(
      .NUM_READS(NUM_READS),
      .ROW_PORTS(ROW_PORTS)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_rst_n     (rst_n),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (3'd0),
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
      .s_axil_arprot  (3'd0),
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
      .evt_item       (1'b0),
      .evt_row_ar     (1'b0),
      .evt_row_beat   (1'b0),
      .evt_row_hold   (1'b0),
      .evt_row_ar1    (1'b0),
      .evt_row_beat1  (1'b0),
      .evt_row_hold1  (1'b0),
      .evt_merge      (1'b0),
      .evt_expire     (1'b0),
      .evt_cache_hit  (1'b0),
      .evt_cache_miss (1'b0),
      .evt_cache_fill (1'b0),
      .evt_cache_evict(1'b0),
      .evt_cache_flush(1'b0),
      .evt_tile_stall (1'b0),
      .evt_sample     (1'b0),
      .evt_sample_sat (16'd0),
      .evt_dq_clamp   ({`VD_CLAMP_W{1'b0}}),
      .irq            (irq)
  );

  vd_cmd #(
      .ROW_PORTS(ROW_PORTS)
  ) u_cmd (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .init_done        (init_done),
      .units_idle       (units_idle),
      .abort            (abort),
      .rd_req_valid     (rd_req_valid),
      .rd_req_ready     (rd_req_ready),
      .rd_req_addr      (rd_req_addr),
      .rd_req_len       (rd_req_len),
      .rd_resp_valid    (rd_resp_valid),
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

  // MEMORY MODEL
  // Beats of 32 bytes with an error flag each, keyed by the beat address.
  bit [`VD_BUSDATA_W-1:0] mem_data[bit [63:0]];
  bit mem_err[bit [63:0]];

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic bit [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  // JOB MODEL
  typedef enum {
    OUT_RUN,
    OUT_BAD_DESC,
    OUT_DESC_FETCH,
    OUT_NO_RECORD
  } outcome_t;

  class job_t;
    int index;
    bit [1023:0] desc;
    bit [255:0] tables[$];
    bit [63:0] fmap[$];
    int desc_err_beat;
    int table_err_beat;
    int fmap_err_beat;
    string label;

    // run time
    int bank;
    bit launched;
    bit aborted;
    bit job_seen;
    bit cj_seen;
    bit rec_taken;
    bit rec_done;
    bit rec_err;
    bit drained;
    bit drain_err;
    bit ij_seen;
    bit proj_err;
    longint desc_cycle;
    longint rec_rise_cycle;
    int bags;
    int bad_bags;
    longint sat;
    bit [63:0] tables_seen;
    bit [63:0] features_seen;
    int features_compared;
    int tables_compared;

    function new(int index_in);
      index = index_in;
      desc_err_beat = -1;
      table_err_beat = -1;
      fmap_err_beat = -1;
      label = "good";
    endfunction

    // descriptor fields by byte offset
    function bit [63:0] field(int offset, int bytes);
      bit [63:0] value = 0;
      for (int b = 0; b < bytes; b++) value[b*8+:8] = desc[(offset+b)*8+:8];
      return value;
    endfunction

    function void set_field(int offset, int bytes, bit [63:0] value);
      for (int b = 0; b < bytes; b++) desc[(offset+b)*8+:8] = value[b*8+:8];
    endfunction

    function bit [31:0] control();
      return field('h00, 4);
    endfunction
    function bit [31:0] samples();
      return field('h04, 4);
    endfunction
    function int features();
      return field('h08, 1);
    endfunction
    function int table_count();
      return field('h09, 1);
    endfunction
    function bit [31:0] stride();
      return field('h0C, 4);
    endfunction
    function bit [63:0] table_addr();
      return field('h10, 8);
    endfunction
    function bit [63:0] fmap_addr();
      return field('h18, 8);
    endfunction
    function bit [63:0] record_addr();
      return field('h50, 8);
    endfunction
    function bit [31:0] tag();
      return field('h78, 4);
    endfunction
    function bit [31:0] row1_offset();
      return field('h7C, 4);
    endfunction
    function int fmap_beats();
      return (features() + 3) / 4;
    endfunction
    function bit interact();
      return control() [0];
    endfunction
    function bit project();
      return control() [1];
    endfunction
    function int cols();
      return field('h0A, 2);
    endfunction

    // R0, the largest Rf of the feature map
    function int r0();
      int largest = 0;
      for (int f = 0; f < features(); f++) if (fmap[f][11:8] > largest) largest = fmap[f][11:8];
      return largest;
    endfunction

    // descriptor rules in their specified order
    function bit desc_ok();
      bit [31:0] ctl = control();
      if ((ctl & ~32'h3F) != 0) return 0;
      if (ctl[1] && !ctl[0]) return 0;
      if (ctl[0] && features() > 31) return 0;
      if (ctl[1] && (cols() == 0 || cols() > 256)) return 0;
      if (ctl[0] && (field('h58, 8) % 64 != 0 || field('h60, 8) % 32 != 0)) return 0;
      if (ctl[0] && field('h74, 1) > 31) return 0;
      if (ctl[1] && field('h68, 8) % 64 != 0) return 0;
      if (samples() == 0 || samples() > 65535) return 0;
      if (features() == 0 || features() > 64) return 0;
      if (table_count() == 0 || table_count() > 64) return 0;
      if (stride() == 0 || stride() % 64 != 0) return 0;
      if (table_addr() % 32 != 0 || fmap_addr() % 32 != 0) return 0;
      if (ctl[5] && field('h20, 8) % 8 != 0) return 0;
      if (!ctl[5] && (field('h20, 8) % 4 != 0 || field('h28, 8) % 8 != 0)) return 0;
      if (field('h40, 8) % 64 != 0 || field('h48, 8) % 32 != 0 || record_addr() % 32 != 0) begin
        return 0;
      end
      return 1;
    endfunction

    function bit fmap_ok();
      for (int f = 0; f < features(); f++) begin
        int beats = fmap[f][11:8];
        longint offset = fmap[f][63:32];
        if (beats < 1 || beats > 8) return 0;
        if (offset % 64 != 0) return 0;
        if (offset + 64 * beats > longint'(stride())) return 0;
      end
      if (project() && 64 * r0() * cols() > 65536) return 0;
      return 1;
    endfunction

    static function bit table_ok(bit [255:0] raw);
      bit [63:0] rows = raw[127:64];
      bit [ 7:0] shift = raw[231:224];
      bit [ 7:0] byte29 = raw[239:232];
      bit [ 7:0] byte30 = raw[247:240];
      bit [ 7:0] byte31 = raw[255:248];
      if (raw[5:0] != 0) return 0;
      if (rows == 0 || rows > 64'h1_0000_0000) return 0;
      if (shift > 31) return 0;
      if (byte29[3:0] < 1 || byte29[3:0] > 8) return 0;
      if (byte29[6:5] == 3 || byte29[7]) return 0;
      if (byte31[4:0] > `VD_MAX_FRAC || byte31[7]) return 0;
      if (!place_ok(byte31[6:5])) return 0;
      if (byte30[2] && byte29[3:0] > 4) return 0;
      return 1;
    endfunction

    // Place 3 is bad in every build, and a one-port build takes place 0 only.
    static function bit place_ok(bit [1:0] place);
      return (ROW_PORTS == 2) ? place != 3 : place == 0;
    endfunction

    // row-wise header in element positions: 4 bytes, or 8 nibbles
    static function int header_positions(bit [1:0] format);
      case (format)
        2: return 4;
        3: return 8;
        default: return 0;
      endcase
    endfunction

    function outcome_t outcome();
      if (desc_err_beat >= 0) return OUT_NO_RECORD;
      if (!desc_ok()) return OUT_BAD_DESC;
      if (table_err_beat >= 0 || fmap_err_beat >= 0) return OUT_DESC_FETCH;
      if (!fmap_ok()) return OUT_BAD_DESC;
      return OUT_RUN;
    endfunction

    function bit [7:0] result();
      outcome_t kind = outcome();
      if (aborted && kind != OUT_NO_RECORD) return RES_ABORTED;
      case (kind)
        OUT_NO_RECORD, OUT_DESC_FETCH: return RES_DESC_FETCH;
        OUT_BAD_DESC: return RES_BAD_DESC;
        default: begin
          if (drain_err) return RES_WRITE_ERR;
          if (bad_bags != 0) return RES_BAGS_BAD;
          return RES_OK;
        end
      endcase
    endfunction

    // parsed table record from the descriptor bytes
    static function bit [`VD_TD_W-1:0] table_record(bit [255:0] raw);
      bit [`VD_TD_W-1:0] record = 0;
      bit [63:0] rows = raw[127:64];
      record[`VD_TD_BASE]   = raw[63:0];
      record[`VD_TD_ROWS]   = rows[32:0];
      record[`VD_TD_SEED]   = raw[191:128];
      record[`VD_TD_MULT]   = raw[223:192];
      record[`VD_TD_SHIFT]  = raw[228:224];
      record[`VD_TD_BEATS]  = raw[235:232];
      record[`VD_TD_HASHED] = raw[236];
      record[`VD_TD_POLICY] = raw[238:237];
      record[`VD_TD_MODE]   = raw[241:240];
      record[`VD_TD_MASK]   = raw[247:244];
      record[`VD_TD_VALID]  = table_ok(raw);
      record[`VD_TD_PLACE]  = raw[254:253];
      return record;
    endfunction

    // The table's fields, the row size Rf (R, or 2R for INT4) and the element count Df against
    // the capacity Rf*64 less the row-wise header, with Df = 0 meaning the capacity.
    function bit [`VD_FM_W-1:0] feature_record(int f, output bit table_known);
      bit [`VD_FM_W-1:0] record = 0;
      int table_number = fmap[f][7:0];
      int beats = fmap[f][11:8];
      int elements = fmap[f][21:12];
      table_known = table_number < table_count();
      record[`VD_FM_TABLE] = table_number;
      record[`VD_FM_BEATS] = beats;
      record[`VD_FM_OFFSET] = fmap[f][63:32];
      if (table_known) begin
        bit [255:0] raw = tables[table_number];
        bit [1:0] format = raw[243:242];
        int row_beats = format[0] ? 2 * raw[235:232] : raw[235:232];
        int capacity = 64 * beats - header_positions(format);
        record[`VD_FM_MODE] = raw[241:240];
        record[`VD_FM_FORMAT] = format;
        record[`VD_FM_FRAC] = raw[252:248];
        record[`VD_FM_ELEMS] = (elements == 0) ? capacity : elements;
        record[`VD_FM_OK] = table_ok(raw) && beats == row_beats && elements <= capacity;
      end
      return record;
    endfunction

    // interaction job record from the descriptor bytes
    function bit [`VD_IJ_W-1:0] ij_record();
      bit [`VD_IJ_W-1:0] record = 0;
      record[`VD_IJ_PROJECT] = project();
      record[`VD_IJ_INT32] = control() [2];
      record[`VD_IJ_DIAG] = control() [4];
      record[`VD_IJ_FEATURES] = features();
      record[`VD_IJ_R0] = r0();
      record[`VD_IJ_COLS] = cols();
      record[`VD_IJ_SAMPLES] = samples();
      record[`VD_IJ_SHIFT] = field('h74, 1);
      record[`VD_IJ_MULT] = field('h70, 4);
      record[`VD_IJ_DENSE_ADDR] = field('h58, 8);
      record[`VD_IJ_INTER_ADDR] = field('h60, 8);
      record[`VD_IJ_PROJ_ADDR] = field('h68, 8);
      return record;
    endfunction

    function bit [`VD_JOB_W-1:0] job_record();
      bit [`VD_JOB_W-1:0] record = 0;
      record[`VD_JOB_OFFSETS_ADDR] = field('h20, 8);
      record[`VD_JOB_IDS_ADDR] = field('h28, 8);
      record[`VD_JOB_WEIGHTS_ADDR] = field('h30, 8);
      record[`VD_JOB_NUM_IDS] = field('h38, 4);
      record[`VD_JOB_SAMPLES] = samples();
      record[`VD_JOB_FEATURES] = features();
      record[`VD_JOB_EMB_ADDR] = field('h40, 8);
      record[`VD_JOB_STRIDE] = stride();
      record[`VD_JOB_STATUS_ADDR] = field('h48, 8);
      record[`VD_JOB_PACKED] = control() [5];
      // carried in every job, and read by the fetcher in packed jobs only
      record[`VD_JOB_ID_BYTES] = field('h3C, 4);
      return record;
    endfunction
  endclass

  // address of an area, sometimes just below a 4 KB page or the 4 GB line
  function automatic bit [63:0] random_area(int bytes, int align);
    bit [63:0] address = random64();
    int pick = $urandom_range(9);
    if (pick < 2) address[11:0] = 4096 - align * $urandom_range(1, (bytes + align - 1) / align);
    else if (pick < 3)
      address[31:0] = 32'h0 - align * $urandom_range(1, (bytes + align - 1) / align);
    address = address & ~(64'(align) - 1);
    return address;
  endfunction

  function automatic int small_count(int limit);
    int pick = $urandom_range(9);
    if (pick < 6) return $urandom_range(1, (limit < 8) ? limit : 8);
    if (pick < 8) return $urandom_range(1, limit);
    return limit;
  endfunction

  // Element counts around the capacity, mostly legal
  function automatic int random_elements(int capacity);
    case ($urandom_range(
        19
    ))
      0, 1, 2, 3, 4, 5, 6, 7: return 0;
      8: return 1;
      9: return capacity;
      10: return capacity + 1;
      11: return $urandom_range(capacity + 1, 1023);
      default: return $urandom_range(1, capacity);
    endcase
  endfunction

  // A job that breaks no rule, with bad tables and unknown table numbers at low rates.
  function automatic job_t make_job(int index, bit force_inter = 0);
    job_t job = new(index);
    bit inter = force_inter || chance(30);
    int features = small_count(inter ? 31 : 64);
    int table_count = small_count(64);
    int stride_rows = $urandom_range(8, 40);
    int beats_of[$];  // Rf of each table
    int format_of[$];
    job.desc = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    job.set_field('h00, 4, $urandom & 32'h3C);
    job.set_field('h04, 4, $urandom_range(1, 65535));
    job.set_field('h08, 1, features);
    job.set_field('h09, 1, table_count);
    job.set_field('h0C, 4, 64 * stride_rows);
    job.set_field('h10, 8, random_area(32 * table_count, 32));
    job.set_field('h18, 8, random_area(8 * features, 32));
    if (job.control() [5]) begin
      job.set_field('h20, 8, random64() & ~64'h7);
      job.set_field('h28, 8, random64());
    end else begin
      job.set_field('h20, 8, random64() & ~64'h3);
      job.set_field('h28, 8, random64() & ~64'h7);
    end
    job.set_field('h40, 8, random64() & ~64'h3F);
    job.set_field('h48, 8, random64() & ~64'h1F);
    job.set_field('h50, 8, random64() & ~64'h1F);
    for (int t = 0; t < table_count; t++) begin
      bit [255:0] raw = {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
      raw[5:0] = 0;
      raw[127:64] = chance(10) ? 64'h1_0000_0000 : {32'd0, $urandom_range(1, 32'hFFFF_FFFF)};
      raw[231:224] = $urandom_range(31);
      raw[235:232] = $urandom_range(1, 8);
      raw[238:237] = $urandom_range(2);
      raw[239] = 0;
      raw[243:242] = $urandom_range(3);
      raw[252:248] = $urandom_range(`VD_MAX_FRAC);
      raw[255:253] = (ROW_PORTS == 2) ? $urandom_range(2) : 0;
      if (raw[242]) raw[235:232] = $urandom_range(1, 4);
      if (chance(8)) begin
        case ($urandom_range(
            10
        ))
          0: raw[5:0] = $urandom_range(1, 63);
          1: raw[127:64] = 0;
          2: raw[127:64] = 64'h1_0000_0001 + $urandom;
          3: raw[231:224] = $urandom_range(32, 255);
          4: raw[235:232] = 0;
          5: raw[235:232] = $urandom_range(9, 15);
          6: raw[238:237] = 3;
          7: raw[239] = 1;
          8: raw[252:248] = $urandom_range(`VD_MAX_FRAC + 1, 31);
          9: begin
            raw[242] = 1;
            raw[235:232] = $urandom_range(5, 8);
          end
          default: raw[255:253] = $urandom_range(1, 7);
        endcase
      end
      job.tables.push_back(raw);
      beats_of.push_back(raw[242] ? 2 * raw[235:232] : raw[235:232]);
      format_of.push_back(raw[243:242]);
    end
    for (int f = 0; f < features; f++) begin
      bit [63:0] entry = random64();
      int table_number = $urandom_range(table_count - 1);
      int beats = (beats_of[table_number] >= 1 && beats_of[table_number] <= 8) ?
          beats_of[table_number] : $urandom_range(
          1, 8
      );
      if (chance(5)) table_number = $urandom_range(table_count, 255);
      if (chance(5)) beats = $urandom_range(1, 8);
      entry[7:0] = table_number;
      entry[11:8] = beats;
      entry[21:12] = random_elements(
          64 * beats - job_t::header_positions(format_of[table_number%table_count]));
      entry[63:32] = 64 * $urandom_range(0, stride_rows - beats);
      job.fmap.push_back(entry);
    end
    if (inter) make_inter(job, chance(50));
    return job;
  endfunction

  // Interaction fields that break no rule, with a projection if asked.
  function automatic void make_inter(job_t job, bit project);
    int largest_cols;
    job.set_field('h00, 4, job.control() | 32'h1 | (project ? 32'h2 : 32'h0));
    job.set_field('h58, 8, random64() & ~64'h3F);
    job.set_field('h60, 8, random64() & ~64'h1F);
    job.set_field('h68, 8, random64() & ~64'h3F);
    job.set_field('h70, 4, $urandom);
    job.set_field('h74, 1, $urandom_range(31));
    largest_cols = 1024 / job.r0();
    if (largest_cols > 256) largest_cols = 256;
    job.set_field('h0A, 2, chance(20) ? largest_cols : $urandom_range(1, largest_cols));
    job.label = project ? "projection" : "interaction";
  endfunction

  // Exactly one descriptor or feature map rule broken.
  function automatic job_t make_bad_job(int index, int rule);
    job_t job = make_job(index);
    int   f = $urandom_range(job.features() - 1);
    case (rule)
      0:  job.set_field('h00, 4, job.control() | (32'h40 << $urandom_range(25)));
      1:  job.set_field('h00, 4, (job.control() & ~32'h1) | 32'h2);
      2: begin
        job.set_field('h00, 4, job.control() | 32'h1);
        job.set_field('h08, 1, $urandom_range(32, 64));
      end
      3:  job.set_field('h04, 4, 0);
      4:  job.set_field('h04, 4, 65536 + $urandom_range(1000));
      5:  job.set_field('h08, 1, 0);
      6:  job.set_field('h08, 1, $urandom_range(65, 255));
      7:  job.set_field('h09, 1, 0);
      8:  job.set_field('h09, 1, $urandom_range(65, 255));
      9:  job.set_field('h0C, 4, 0);
      10: job.set_field('h0C, 4, job.stride() + $urandom_range(1, 63));
      11: job.set_field('h10, 8, job.table_addr() + $urandom_range(1, 31));
      12: job.set_field('h18, 8, job.fmap_addr() + $urandom_range(1, 31));
      13: begin
        if (chance(50)) begin
          job.set_field('h20, 8, job.field('h20, 8) + $urandom_range(1, 3));
        end else begin
          // offset pairs of a packed job want 8 bytes
          job.set_field('h00, 4, job.control() | 32'h20);
          job.set_field('h20, 8, (job.field('h20, 8) & ~64'h7) + 4);
        end
      end
      14: begin
        // a packed stream may start at any byte, so only a raw job breaks this rule
        job.set_field('h00, 4, job.control() & ~32'h20);
        job.set_field('h28, 8, (job.field('h28, 8) & ~64'h7) + $urandom_range(1, 7));
      end
      15: job.set_field('h40, 8, job.field('h40, 8) + $urandom_range(1, 63));
      16: job.set_field('h48, 8, job.field('h48, 8) + $urandom_range(1, 31));
      17: job.set_field('h50, 8, job.record_addr() + $urandom_range(1, 31));
      18: job.fmap[f][11:8] = 0;
      19: job.fmap[f][11:8] = $urandom_range(9, 15);
      20: job.fmap[f][63:32] = job.fmap[f][63:32] + $urandom_range(1, 63);
      21: job.fmap[f][63:32] = job.stride() - 64 * job.fmap[f][11:8] + 64;
      default: begin
        // interaction rules on a job that otherwise keeps them all
        job = make_job(index, 1);
        make_inter(job, rule >= 25);
        case (rule)
          22: job.set_field('h58, 8, job.field('h58, 8) + $urandom_range(1, 63));
          23: job.set_field('h60, 8, job.field('h60, 8) + $urandom_range(1, 31));
          24: job.set_field('h74, 1, $urandom_range(32, 255));
          25: job.set_field('h0A, 2, 0);
          26: job.set_field('h0A, 2, $urandom_range(257, 65535));
          27: job.set_field('h68, 8, job.field('h68, 8) + $urandom_range(1, 63));
          default: begin
            // a feature of eight beats makes R0 = 8, so 129 columns overflow the scratchpad
            f = $urandom_range(job.features() - 1);
            job.fmap[f][11:8] = 8;
            job.fmap[f][63:32] = 64 * $urandom_range(0, job.stride() / 64 - 8);
            job.set_field('h0A, 2, $urandom_range(129, 256));
          end
        endcase
      end
    endcase
    job.label = $sformatf("rule %0d", rule);
    return job;
  endfunction

  localparam NUM_RULES = 29;

  // STATE SHARED BY THE MODELS
  job_t jobs[int];  // by ring index
  job_t in_flight[$];  // launched and not completed, ring order
  job_t loading;  // job whose loads are on the read port
  job_t unit_jobs[$];  // accepted by the fetcher, bags to send
  job_t drain_jobs[$];  // bags sent, drain to report
  longint drain_due[$];
  job_t rec_pending;  // record accepted, done to report
  longint rec_due;
  int launches;
  int produced;
  int rung;
  int completed;
  longint cycle;
  longint last_progress;
  int errors;
  int checks;
  bit aborting;
  longint abort_start;
  bit idle_since_abort;
  longint abort_idle_cycle;
  bit fetch_stall;
  bit writer_stall;
  bit slow_done;
  bit drain_hold;
  longint last_drain;
  longint drain_release;
  int writer_stall_percent;
  bit [63:0] ring_base;
  int ring_log2;

  // expected read phases of the loading job
  bit [`VD_ADDR_W-1:0] phase_addr[$];
  int phase_beats[$];

  // tallies for the counters
  int tally_jobs;
  int tally_result[8];
  int tally_record_err;
  int tally_bags;
  int tally_cause[7];
  longint tally_sat;
  longint tally_busy;

  // coverage
  int cover_two_in_flight;
  int cover_bank_swap;
  int cover_abort_offer;
  int cover_abort_record_offer;
  int cover_abort_record_wait;
  int cover_abort_reads;
  int cover_abort_idle;
  int cover_abort_running;
  int cover_split_bursts;
  int cover_no_record;
  int cover_record_race;
  int cover_ij;
  int cover_proj_err;
  int cover_cj_keep[2];
  int cover_row1_two_jobs;
  int cover_place[4];

  task automatic fail(string text);
    $error("%0d: %s", cycle, text);
    errors++;
  endtask

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  always @(posedge clk) begin
    if (cycle > last_progress + STALL_LIMIT) begin
      $display("stalls %b %b, job_valid %b rec_valid %b units %0d drains %0d", fetch_stall,
               writer_stall, job_valid, rec_valid, unit_jobs.size(), drain_jobs.size());
      $fatal(
          1,
          "no job completed for %0d cycles: %0d in flight, %0d of %0d done, enable %b, doorbell %0d, aborting %b",
          STALL_LIMIT, in_flight.size(), completed, produced, cfg_enable, cfg_doorbell, aborting);
      foreach (in_flight[i])
      $display(
          "job %0d %s launched %b seen %b drained %b rec %b/%b",
          in_flight[i].index,
          in_flight[i].label,
          in_flight[i].launched,
          in_flight[i].job_seen,
          in_flight[i].drained,
          in_flight[i].rec_taken,
          in_flight[i].rec_done
      );
    end
  end

  // READ PORT MODEL
  // Requests are answered in order after a random latency, one beat per cycle at most.
  bit [`VD_ADDR_W-1:0] burst_addr[$];
  int burst_beats[$];
  longint burst_due[$];
  int beat_in_burst;
  bit prev_rd_req_valid;
  bit desc_wait;

  function automatic bit [63:0] ring_slot(int index);
    return ring_base + 128 * (index % (1 << ring_log2));
  endfunction

  // set up the read phases that follow a descriptor
  function automatic void plan_loads(job_t job);
    phase_addr.delete();
    phase_beats.delete();
    if (job.desc_err_beat >= 0 || !job.desc_ok()) return;
    phase_addr.push_back(job.table_addr());
    phase_beats.push_back(job.table_count());
    phase_addr.push_back(job.fmap_addr());
    phase_beats.push_back(job.fmap_beats());
  endfunction

  task automatic monitor_reads();
    // launch: a descriptor request appears
    if (rd_req_valid && !prev_rd_req_valid && !desc_wait && phase_addr.size() == 0) begin
      int index;
      index = completed + in_flight.size();
      if (!init_done) fail("read before the reset sweep ended");
      if (aborting) fail("descriptor fetch during an abort");
      if (!jobs.exists(index)) begin
        fail($sformatf("descriptor fetch for job %0d, which was never written", index));
      end else begin
        job_t job;
        job = jobs[index];
        if (rd_req_addr !== ring_slot(index) || rd_req_len !== 8'd3) begin
          fail($sformatf(
               "job %0d: descriptor read %h len %0d, expected %h",
               index,
               rd_req_addr,
               rd_req_len,
               ring_slot(
                   index
               )
               ));
        end
        job.launched = 1;
        job.bank = launches % 2;
        in_flight.push_back(job);
        loading = job;
        launches++;
        desc_wait = 1;
        plan_loads(job);
        if (in_flight.size() == 2) cover_two_in_flight++;
        if (in_flight.size() > 2) fail("three jobs in flight");
      end
    end else if (rd_req_valid && !prev_rd_req_valid && aborting) begin
      fail("read request raised during an abort");
    end

    if (rd_req_valid && rd_req_ready) begin
      checks++;
      if (rd_req_len > 31) fail("read burst longer than 32 beats");
      if (rd_req_addr[4:0] != 0) fail("read address not 32-byte aligned");
      if ({1'b0, rd_req_addr[11:0]} + 32 * (rd_req_len + 1) > 4096) begin
        fail($sformatf("read %h len %0d crosses 4 KB", rd_req_addr, rd_req_len));
      end
      if (desc_wait) begin
        loading.desc_cycle = cycle;
        desc_wait = 0;
      end else if (phase_addr.size() == 0) begin
        fail($sformatf("unexpected read %h len %0d", rd_req_addr, rd_req_len));
      end else begin
        if (rd_req_addr !== phase_addr[0] || rd_req_len + 1 > phase_beats[0]) begin
          fail($sformatf(
               "read %h len %0d, expected %h with %0d beats left",
               rd_req_addr,
               rd_req_len,
               phase_addr[0],
               phase_beats[0]
               ));
        end
        if (rd_req_len + 1 < phase_beats[0] && rd_req_len != 31) cover_split_bursts++;
        phase_addr[0] += 32 * (rd_req_len + 1);
        phase_beats[0] -= rd_req_len + 1;
        if (phase_beats[0] <= 0) begin
          void'(phase_addr.pop_front());
          void'(phase_beats.pop_front());
        end
      end
      burst_addr.push_back(rd_req_addr);
      burst_beats.push_back(rd_req_len + 1);
      burst_due.push_back(cycle + $urandom_range(2, 40));
    end
    if (rd_resp_valid) begin
      beat_in_burst++;
      if (beat_in_burst == burst_beats[0]) begin
        void'(burst_addr.pop_front());
        void'(burst_beats.pop_front());
        void'(burst_due.pop_front());
        beat_in_burst = 0;
      end
    end
    prev_rd_req_valid = rd_req_valid;
  endtask

  task automatic drive_read_port();
    bit [63:0] key;
    rd_req_ready  = chance(70);
    rd_resp_valid = 0;
    rd_resp_err   = chance(50);
    rd_resp_last  = chance(50);
    rd_resp_data  = {8{$urandom}};
    if (rst_n && burst_addr.size() != 0 && cycle >= burst_due[0] && chance(80)) begin
      key = (burst_addr[0] >> 5) + beat_in_burst;
      rd_resp_valid = 1;
      rd_resp_last = (beat_in_burst == burst_beats[0] - 1);
      if (mem_data.exists(key)) begin
        rd_resp_data = mem_data[key];
        rd_resp_err  = mem_err[key];
      end else begin
        fail($sformatf("read of unwritten memory at %h", key << 5));
        rd_resp_err = 0;
      end
    end
  endtask

  // BROADCAST MONITOR
  task automatic monitor_broadcasts();
    bit [`VD_TD_W-1:0] table_expected;
    bit [`VD_TD_W-1:0] table_mask;
    bit [`VD_FM_W-1:0] feature_expected;
    bit [`VD_FM_W-1:0] mask;
    bit table_known;
    if (tbl_wr_valid) begin
      checks++;
      if (loading != null && loading.cj_seen) fail("table write after the table set was closed");
      if (loading == null || tbl_wr_bank !== loading.bank[0]) begin
        fail("table write to the wrong bank");
      end else if (tbl_wr_index >= loading.table_count()) begin
        fail("table write beyond the table count");
      end else begin
        // A job with a read error never runs, so its records are not compared. Place is given
        // for valid tables only.
        table_expected = job_t::table_record(loading.tables[tbl_wr_index]);
        table_mask = {`VD_TD_W{1'b1}};
        if (!table_expected[`VD_TD_VALID]) table_mask[`VD_TD_PLACE] = 0;
        if (loading.outcome() == OUT_RUN) loading.tables_compared++;
        if (loading.outcome() == OUT_RUN &&
            (tbl_wr_data & table_mask) !== (table_expected & table_mask)) begin
          fail($sformatf(
               "job %0d table %0d: %h, expected %h",
               loading.index,
               tbl_wr_index,
               tbl_wr_data,
               table_expected
               ));
        end

        // every table write carries its own job's port-1 offset
        if (tbl_wr_row1 !== loading.row1_offset()) begin
          fail($sformatf(
               "job %0d table %0d: row1_offset %h, expected %h",
               loading.index,
               tbl_wr_index,
               tbl_wr_row1,
               loading.row1_offset()
               ));
        end
        if (in_flight.size() == 2 && in_flight[1] == loading &&
            in_flight[0].row1_offset() != loading.row1_offset()) begin
          cover_row1_two_jobs++;
        end
        if (table_expected[`VD_TD_VALID]) cover_place[table_expected[`VD_TD_PLACE]]++;
        if (loading.tables_seen[tbl_wr_index]) fail("table written twice");
        loading.tables_seen[tbl_wr_index] = 1;
      end
    end
    if (fm_wr_valid) begin
      checks++;
      if (loading == null || fm_wr_bank !== loading.bank[0]) begin
        fail("feature write to the wrong bank");
      end else if (fm_wr_index >= loading.features()) begin
        fail("feature write beyond the feature count");
      end else begin
        feature_expected = loading.feature_record(fm_wr_index, table_known);
        mask = {`VD_FM_W{1'b1}};
        if (!table_known) begin
          mask[`VD_FM_MODE]   = 0;
          mask[`VD_FM_FORMAT] = 0;
          mask[`VD_FM_FRAC]   = 0;
          mask[`VD_FM_ELEMS]  = 0;
        end
        if (loading.outcome() == OUT_RUN) loading.features_compared++;
        if (loading.outcome() == OUT_RUN && (fm_wr_data & mask) !== (feature_expected & mask)) begin
          fail($sformatf(
               "job %0d feature %0d: %h, expected %h",
               loading.index,
               fm_wr_index,
               fm_wr_data,
               feature_expected
               ));
        end
        if (loading.features_seen[fm_wr_index]) fail("feature written twice");
        loading.features_seen[fm_wr_index] = 1;
      end
    end
  endtask

  // TABLE SET TO THE CACHE
  task automatic monitor_cj();
    if (cj_valid) begin
      checks++;
      if (loading == null || loading.outcome() != OUT_RUN || loading.cj_seen || loading.job_seen)
      begin
        fail("table set closed for a job that does not run, or twice");
      end else begin
        if (cj_bank !== loading.bank[0]) fail("table set closed on the wrong bank");
        if (cj_keep !== loading.control() [3]) fail("keep flag differs from control bit 3");
        for (int t = 0; t < loading.table_count(); t++) begin
          if (!loading.tables_seen[t]) fail($sformatf("table set closed before table %0d", t));
        end
        loading.cj_seen = 1;
        cover_cj_keep[loading.control() [3]]++;
      end
    end
    if (job_valid && loading != null && loading.outcome() == OUT_RUN && !loading.cj_seen) begin
      fail("job offered before its table set was closed");
    end
  endtask

  // FETCHER
  task automatic monitor_job();
    if (job_valid && job_ready) begin
      checks++;
      if (loading == null || loading.outcome() != OUT_RUN || loading.job_seen) begin
        fail("job offered that should not run");
      end else begin
        if (job_bank !== loading.bank[0]) fail("job offered on the wrong bank");
        if (loading.interact() && !loading.ij_seen) begin
          fail($sformatf("job %0d started before its interaction record", loading.index));
        end
        if (job_data !== loading.job_record()) begin
          fail($sformatf(
               "job %0d record %h, expected %h", loading.index, job_data, loading.job_record()));
        end
        for (int t = 0; t < loading.table_count(); t++) begin
          if (!loading.tables_seen[t]) begin
            fail($sformatf("job %0d table %0d not written", loading.index, t));
          end
        end
        for (int f = 0; f < loading.features(); f++) begin
          if (!loading.features_seen[f]) begin
            fail($sformatf("job %0d feature %0d not written", loading.index, f));
          end
        end
        loading.job_seen = 1;
        unit_jobs.push_back(loading);
      end
    end
    if (job_valid && loading != null && loading.outcome() != OUT_RUN) begin
      fail("job offered for a job that failed its loads");
    end
    if (ij_valid && ij_ready) begin
      checks++;
      if (loading == null || loading.outcome() != OUT_RUN || !loading.interact() ||
          loading.ij_seen) begin
        fail("interaction record for a job that should not send one");
      end else begin
        if (ij_bank !== loading.bank[0]) fail("interaction record on the wrong bank");
        if (ij_data !== loading.ij_record()) begin
          fail($sformatf(
               "job %0d interaction record %h, expected %h",
               loading.index,
               ij_data,
               loading.ij_record()
               ));
        end
        loading.ij_seen = 1;
        cover_ij++;
      end
    end
    if (ij_valid && aborting) fail("interaction record offered during an abort");
  endtask

  // UNITS
  // Bags of the accepted jobs in order, then each job's drain report after a delay.
  int bags_left;
  longint next_bag;

  task automatic drive_units();
    job_t job;
    bit [`VD_CAUSE_W-1:0] cause;
    bit [15:0] sat;
    bag_done_valid    = 0;
    bag_done_bank     = $urandom;
    bag_done_status   = $urandom;
    job_drained_valid = 0;
    job_drained_bank  = $urandom;
    job_drained_err   = $urandom;
    pe_valid          = 0;
    pe_bank           = $urandom;

    // a failed weight read is reported while the projection job runs
    if (rst_n && !aborting && unit_jobs.size() != 0 && unit_jobs[0].project() && chance(3)) begin
      pe_valid = 1;
      pe_bank  = unit_jobs[0].bank[0];
      if (!unit_jobs[0].proj_err) cover_proj_err++;
      unit_jobs[0].proj_err = 1;
    end
    if (rst_n && !aborting && unit_jobs.size() != 0 && cycle >= next_bag) begin
      job = unit_jobs[0];
      if (bags_left < 0) bags_left = $urandom_range(0, 30);
      if (bags_left == 0) begin
        drain_jobs.push_back(job);
        drain_due.push_back(cycle + $urandom_range(1, 80));
        void'(unit_jobs.pop_front());
        bags_left = -1;
      end else begin
        cause = 0;
        if (chance(25))
          cause = 8'(1 << $urandom_range(6)) | (chance(30) ? 8'($urandom) & 8'h7F : 8'd0);
        sat = (cause == 0) ? 16'($urandom_range(0, 512)) : 16'd0;
        bag_done_valid = 1;
        bag_done_bank = job.bank[0];
        bag_done_status = {sat, {(16 - `VD_CAUSE_W) {1'b0}}, cause};
        job.bags++;
        job.bad_bags += (cause != 0);
        job.sat += sat;
        tally_bags++;
        tally_sat += sat;
        for (int c = 0; c < 7; c++) tally_cause[c] += cause[c];
        bags_left--;
        next_bag = cycle + $urandom_range(0, 12);
      end
    end
    if (rst_n && !aborting && drain_jobs.size() != 0 && cycle >= drain_due[0] &&
        (!drain_hold || cycle >= drain_release)) begin
      job = drain_jobs.pop_front();
      void'(drain_due.pop_front());
      job_drained_valid = 1;
      job_drained_bank = job.bank[0];
      job_drained_err = chance(10);
      job.drained = 1;
      job.drain_err = job_drained_err;
      last_drain = cycle;
    end
    units_idle = rst_n && unit_jobs.size() == 0 && drain_jobs.size() == 0 && rec_pending == null &&
        !(aborting && cycle < abort_idle_cycle);
    job_ready = rst_n && !fetch_stall && unit_jobs.size() == 0 && chance(30);
    ij_ready = rst_n && chance(40);
  endtask

  // WRITER
  bit prev_rec_valid;

  task automatic drive_writer();
    rec_ready = rst_n && !writer_stall && chance(writer_stall_percent);
    rec_done_valid = 0;
    rec_done_bank = $urandom;
    rec_done_err = $urandom;
    if (rst_n && rec_pending != null && cycle >= rec_due) begin
      rec_done_valid = 1;
      rec_done_bank = rec_pending.bank[0];
      rec_done_err = chance(10);
      rec_pending.rec_done = 1;
      rec_pending.rec_err = rec_done_err;
      if (rec_done_err) tally_record_err++;
      rec_pending = null;
    end
  endtask

  task automatic monitor_records();
    job_t job;
    bit [255:0] expected;
    longint expected_cycles;
    bit [31:0] cycles;
    if (rec_valid && !prev_rec_valid && in_flight.size() != 0) begin
      in_flight[0].rec_rise_cycle = cycle;
      if (aborting && !idle_since_abort) fail("aborted record before the units were idle");
    end
    prev_rec_valid = rec_valid;
    if (!(rec_valid && rec_ready)) return;
    checks++;
    if (in_flight.size() == 0) begin
      fail("record with no job in flight");
      return;
    end
    job = in_flight[0];
    expected = 0;
    // counted from the cycle the descriptor read is accepted to the cycle before the record is
    // offered, in which its data is fixed
    expected_cycles = job.rec_rise_cycle - job.desc_cycle - 1;
    cycles = rec_data[191:160];
    if (job.outcome() == OUT_NO_RECORD) fail($sformatf("record for job %0d", job.index));
    if (job.outcome() == OUT_RUN && !job.aborted && !job.drained) begin
      fail($sformatf("record of job %0d before its drain", job.index));
    end
    if (rec_pending != null) fail("record before the previous record was done");
    if (rec_bank !== job.bank[0]) fail("record on the wrong bank");
    if (rec_addr !== (job.record_addr() & ~64'h1F)) begin
      fail($sformatf("job %0d record address %h", job.index, rec_addr));
    end
    expected[31:0] = job.tag();
    expected[39:32] = job.result();
    expected[95:64] = job.bags;
    expected[127:96] = job.bad_bags;
    expected[159:128] = job.sat;
    expected[207:192] = job.index;
    expected[40] = job.proj_err && !job.aborted && job.outcome() == OUT_RUN;
    if ({rec_data[255:192], rec_data[159:0]} !== {expected[255:192], expected[159:0]}) begin
      fail($sformatf(
           "job %0d (%s) record\n  %h\n  expected\n  %h", job.index, job.label, rec_data, expected
           ));
    end
    if (cycles !== 32'(expected_cycles)) begin
      fail($sformatf("job %0d cycles %0d, expected %0d", job.index, cycles, expected_cycles));
    end
    job.rec_taken = 1;
    rec_pending = job;
    rec_due = cycle + (slow_done ? 60 : $urandom_range(1, 40));
  endtask

  // COMPLETIONS AND ABORT
  bit prev_bank_seen;
  int prev_bank;
  bit prev_abort_req;
  bit prev_aborting;

  task automatic monitor_completions();
    job_t job;
    bit [7:0] result;
    if (evt_job_valid) begin
      checks++;
      if (in_flight.size() == 0) begin
        fail("completion with no job in flight");
      end else begin
        job = in_flight.pop_front();
        result = job.result();
        if (evt_job_result !== result) begin
          fail($sformatf(
               "job %0d (%s) completed with %0d, expected %0d",
               job.index,
               job.label,
               evt_job_result,
               result
               ));
        end
        if (job.outcome() != OUT_NO_RECORD && !job.rec_done) begin
          fail($sformatf("job %0d completed before its record was done", job.index));
        end
        if (evt_record_err !== (job.outcome() != OUT_NO_RECORD && job.rec_err)) begin
          fail("record error event differs");
        end
        if (cmd_consumer !== 16'(completed + 1)) begin
          fail($sformatf("consumer %0d after job %0d", cmd_consumer, job.index));
        end
        if (prev_bank_seen && job.bank != 1 - prev_bank) fail("banks do not alternate");
        if (prev_bank_seen) cover_bank_swap++;
        prev_bank_seen = 1;
        prev_bank = job.bank;
        if (job.outcome() == OUT_NO_RECORD) cover_no_record++;
        if (aborting && job.aborted && !idle_since_abort) begin
          fail("aborted job completed before the units were idle");
        end
        completed++;
        last_progress = cycle;
        tally_jobs++;
        tally_result[result]++;
      end
    end else if (evt_record_err) begin
      fail("record error without a completion");
    end
    if (cmd_busy !== (in_flight.size() != 0)) fail("STATUS.BUSY differs from the jobs in flight");
    if (in_flight.size() != 0) tally_busy++;
  endtask

  task automatic monitor_abort();
    if (abort !== (prev_abort_req && !prev_aborting)) fail("abort pulse differs");

    // an abort that ends lets a request of the same cycle start the next one
    if (evt_abort_done) begin
      checks++;
      if (!aborting) fail("abort done without an abort");
      if (in_flight.size() != 0) fail("abort done with jobs in flight");
      if (!cmd_clr_enable) fail("abort done without clearing ENABLE");
      if (rd_req_valid || burst_addr.size() != 0) fail("abort done with reads outstanding");
      phase_addr.delete();
      phase_beats.delete();
      desc_wait = 0;
      aborting  = 0;
    end

    if (cfg_abort_req && !aborting) begin
      aborting = 1;
      abort_start = cycle;
      if (drain_hold && cycle - last_drain <= 3) cover_record_race++;
      idle_since_abort = 0;
      abort_idle_cycle = cycle + $urandom_range(0, 60);
      if (in_flight.size() == 0) cover_abort_idle++;
      if (job_valid && !job_ready) cover_abort_offer++;
      if (rec_valid && !rec_ready) cover_abort_record_offer++;
      if (rec_pending != null) cover_abort_record_wait++;
      if (burst_addr.size() != 0 || rd_req_valid) cover_abort_reads++;
      if (unit_jobs.size() != 0 || drain_jobs.size() != 0) cover_abort_running++;

      // a record taken in this very cycle was requested before the abort
      foreach (in_flight[i]) begin
        if (!in_flight[i].rec_taken) in_flight[i].aborted = 1;
      end
      unit_jobs.delete();
      drain_jobs.delete();
      drain_due.delete();
      bags_left = -1;
    end else if (aborting && job_valid) begin
      fail("job offered during an abort");
    end

    if (aborting && cycle > abort_start + 1 && units_idle) idle_since_abort = 1;
    if (cmd_aborting !== aborting && cycle != abort_start && !evt_abort_done) begin
      fail("STATUS.ABORTING differs");
    end
    prev_abort_req = cfg_abort_req;
    prev_aborting  = cmd_aborting;
  endtask

  // One block in a fixed order, so that the models see each cycle's events consistently.
  always @(posedge clk) begin
    if (rst_n) begin
      monitor_reads();
      monitor_broadcasts();
      monitor_cj();
      monitor_job();
      monitor_records();
      monitor_completions();
      monitor_abort();
    end
    cycle++;
  end

  always @(negedge clk) begin
    drive_read_port();
    drive_units();
    drive_writer();
  end

  // HOST
  task automatic write_reg(bit [11:0] address, bit [31:0] data);
    @(negedge clk);
    s_axil_awaddr  = address;
    s_axil_awvalid = 1;
    s_axil_wdata   = data;
    s_axil_wstrb   = 4'hF;
    s_axil_wvalid  = 1;
    s_axil_bready  = 1;
    fork
      begin
        do @(posedge clk); while (!s_axil_awready);
        @(negedge clk) s_axil_awvalid = 0;
      end
      begin
        do @(posedge clk); while (!s_axil_wready);
        @(negedge clk) s_axil_wvalid = 0;
      end
    join
    while (!s_axil_bvalid) @(negedge clk);
    @(negedge clk) s_axil_bready = 0;
  endtask

  task automatic read_reg(bit [11:0] address, output bit [31:0] data);
    @(negedge clk);
    s_axil_araddr  = address;
    s_axil_arvalid = 1;
    do @(posedge clk); while (!s_axil_arready);
    @(negedge clk) s_axil_arvalid = 0;
    s_axil_rready = 1;
    while (!s_axil_rvalid) @(negedge clk);
    data = s_axil_rdata;
    @(negedge clk) s_axil_rready = 0;
  endtask

  task automatic expect_reg(bit [11:0] address, bit [31:0] expected, bit [31:0] mask, string label);
    bit [31:0] data;
    read_reg(address, data);
    checks++;
    if ((data & mask) !== (expected & mask)) begin
      fail($sformatf("%s: register %03h reads %h, expected %h", label, address, data, expected));
    end
  endtask


  // write the descriptor and its tables and feature map into memory
  task automatic place_job(job_t job);
    bit [63:0] slot = ring_slot(job.index);
    for (int beat = 0; beat < 4; beat++) begin
      mem_data[(slot>>5)+beat] = job.desc[beat*256+:256];
      mem_err[(slot>>5)+beat]  = (beat == job.desc_err_beat);
    end
    if (job.desc_ok()) begin
      for (int t = 0; t < job.table_count(); t++) begin
        mem_data[(job.table_addr()>>5)+t] = job.tables[t];
        mem_err[(job.table_addr()>>5)+t]  = (t == job.table_err_beat);
      end
      for (int beat = 0; beat < job.fmap_beats(); beat++) begin
        bit [`VD_BUSDATA_W-1:0] data = {8{$urandom}};
        for (int lane = 0; lane < 4; lane++) begin
          if (beat * 4 + lane < job.features()) data[lane*64+:64] = job.fmap[beat*4+lane];
        end
        mem_data[(job.fmap_addr()>>5)+beat] = data;
        mem_err[(job.fmap_addr()>>5)+beat]  = (beat == job.fmap_err_beat);
      end
    end
    jobs[job.index] = job;
  endtask

  // hand jobs to the engine, keeping the ring from overflowing
  task automatic submit(job_t batch[$]);
    foreach (batch[i]) begin
      if (batch[i].index - completed >= (1 << ring_log2) - 1 && rung != produced) begin
        write_reg(REG_DOORBELL, produced);
        rung = produced;
      end
      while (batch[i].index - completed >= (1 << ring_log2) - 1) @(negedge clk);
      place_job(batch[i]);
      produced = batch[i].index + 1;
      if (i == batch.size() - 1 || chance(40)) begin
        write_reg(REG_DOORBELL, produced);
        rung = produced;
      end
    end
  endtask

  task automatic wait_done(int count = 0);
    int target = (count == 0) ? produced : count;
    while (completed < target || aborting) @(negedge clk);
    repeat (5) @(negedge clk);
  endtask

  task automatic run_random_jobs(int count);
    job_t batch[$];
    for (int n = 0; n < count; n++) batch.push_back(make_job(produced + n));
    submit(batch);
  endtask

  task automatic configure_ring(bit [63:0] base, int log2);
    ring_base = base;
    ring_log2 = log2;
    write_reg(REG_RING_LO, base[31:0]);
    write_reg(REG_RING_HI, base[63:32]);
    write_reg(REG_RING_LOG2, log2);
  endtask

  // SEQUENCES
  task automatic sweep_phase();
    job_t batch[$];

    // the doorbell lands while the miss tracker is still sweeping
    configure_ring(random64() & ~64'h7F, 3);
    write_reg(REG_CONTROL, 1);
    for (int n = 0; n < 3; n++) batch.push_back(make_job(n));
    submit(batch);
    checks++;
    if (init_done) fail("doorbell written after the sweep, the test is too slow");
    expect_reg(REG_STATUS, 32'h14, 32'h17, "status during the sweep");
    wait (init_done);
    wait_done();
  endtask

  task automatic rules_phase();
    job_t batch[$];
    for (int rule = 0; rule < NUM_RULES; rule++) begin
      batch.push_back(make_bad_job(produced + batch.size(), rule));
      if (chance(50)) batch.push_back(make_job(produced + batch.size()));
    end

    // errors on each descriptor beat, a table beat and a feature map beat
    for (int beat = 0; beat < 4; beat++) begin
      job_t job = make_job(produced + batch.size());
      job.desc_err_beat = beat;
      job.label = $sformatf("descriptor beat %0d error", beat);
      batch.push_back(job);
    end
    for (int n = 0; n < 3; n++) begin
      job_t job = make_job(produced + batch.size());
      job.table_err_beat = $urandom_range(job.table_count() - 1);
      job.label = "table beat error";
      batch.push_back(job);
      job = make_job(produced + batch.size());
      job.fmap_err_beat = $urandom_range(job.fmap_beats() - 1);
      job.label = "feature map beat error";
      batch.push_back(job);
    end
    batch.shuffle();
    foreach (batch[i]) batch[i].index = produced + i;
    submit(batch);
    wait_done();
  endtask

  // ROW FORMATS
  // One table per feature. The expected flag and element count of each case are worked out
  // by hand from the row format rules, and the reference model must agree with them before the
  // job runs.
  typedef struct {
    int format;
    int beats;  // R
    int frac;
    int reserved;  // byte 31 bits 7:5
    int row_beats;  // Rf of the feature map entry
    int elements;  // Df of the entry
    bit ok;
    int resolved;
  } format_case_t;

  localparam format_case_t FORMAT_CASES[] = '{
      // table descriptor rules
      '{
          0,
          1,
          0,
          0,
          1,
          0,
          1,
          64
      },
      '{0, 8, 24, 0, 8, 0, 1, 512},
      '{0, 2, 25, 0, 2, 0, 0, 128},
      '{1, 4, 0, 0, 8, 0, 1, 512},
      '{1, 5, 0, 0, 8, 0, 0, 512},
      '{3, 4, 24, 0, 8, 0, 1, 504},
      '{3, 5, 0, 0, 8, 0, 0, 504},
      '{2, 3, 12, 0, 3, 0, 1, 188},
      '{0, 1, 0, 3, 1, 0, 0, 64},
      '{2, 1, 0, 4, 1, 0, 0, 60},
      '{1, 1, 31, 0, 2, 0, 0, 128},
      // element counts around the capacity
      '{
          0,
          2,
          3,
          0,
          2,
          1,
          1,
          1
      },
      '{0, 2, 3, 0, 2, 63, 1, 63},
      '{0, 2, 3, 0, 2, 64, 1, 64},
      '{0, 2, 3, 0, 2, 128, 1, 128},
      '{0, 2, 3, 0, 2, 129, 0, 129},
      '{1, 2, 5, 0, 4, 256, 1, 256},
      '{1, 2, 5, 0, 4, 257, 0, 257},
      '{1, 2, 5, 0, 4, 0, 1, 256},
      '{2, 1, 7, 0, 1, 60, 1, 60},
      '{2, 1, 7, 0, 1, 61, 0, 61},
      '{2, 1, 7, 0, 1, 0, 1, 60},
      '{2, 1, 7, 0, 1, 63, 0, 63},
      '{2, 1, 7, 0, 1, 64, 0, 64},
      '{2, 1, 7, 0, 1, 1, 1, 1},
      '{3, 1, 9, 0, 2, 120, 1, 120},
      '{3, 1, 9, 0, 2, 121, 0, 121},
      '{3, 1, 9, 0, 2, 0, 1, 120},
      '{3, 1, 9, 0, 2, 63, 1, 63},
      '{3, 1, 9, 0, 2, 64, 1, 64},
      '{3, 4, 0, 0, 8, 505, 0, 505},
      '{3, 4, 0, 0, 8, 1023, 0, 1023},
      // row size of the entry, R against 2R
      '{
          1,
          2,
          0,
          0,
          2,
          0,
          0,
          128
      },
      '{0, 2, 0, 0, 4, 0, 0, 256},
      '{2, 3, 0, 0, 3, 0, 1, 188},
      '{3, 3, 0, 0, 3, 0, 0, 184},
      '{3, 3, 0, 0, 6, 0, 1, 376},
      '{2, 3, 0, 0, 6, 0, 0, 380}
  };

  function automatic job_t make_format_job(int index, bit reverse);
    job_t job = make_job(index);
    int   cases = FORMAT_CASES.size();
    job.set_field('h00, 4, job.control() & ~32'h3);
    job.set_field('h08, 1, cases);
    job.set_field('h09, 1, cases);
    job.set_field('h0C, 4, 64 * 8);
    job.set_field('h10, 8, random_area(32 * cases, 32));
    job.set_field('h18, 8, random_area(8 * cases, 32));
    job.tables.delete();
    job.fmap.delete();
    for (int n = 0; n < cases; n++) begin
      format_case_t c = FORMAT_CASES[reverse?cases-1-n : n];
      bit [255:0] raw = {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
      bit [63:0] entry = random64();
      raw[5:0] = 0;
      raw[127:64] = {32'd0, $urandom_range(1, 32'hFFFF_FFFF)};
      raw[231:224] = $urandom_range(31);
      raw[235:232] = c.beats;
      raw[238:237] = $urandom_range(2);
      raw[239] = 0;
      raw[243:242] = c.format;
      raw[252:248] = c.frac;
      raw[255:253] = c.reserved;
      job.tables.push_back(raw);
      entry[7:0]   = n;
      entry[11:8]  = c.row_beats;
      entry[21:12] = c.elements;
      entry[63:32] = 0;
      job.fmap.push_back(entry);
    end
    job.label = "row formats";
    return job;
  endfunction

  task automatic format_phase();
    job_t batch[$];
    for (int copy = 0; copy < 2; copy++) begin
      job_t job = make_format_job(produced + copy, copy);
      for (int f = 0; f < job.features(); f++) begin
        format_case_t c = FORMAT_CASES[copy?job.features()-1-f : f];
        bit [`VD_FM_W-1:0] record;
        bit known;
        record = job.feature_record(f, known);
        checks++;
        if (!known || record[`VD_FM_OK] !== c.ok || record[`VD_FM_ELEMS] !== c.resolved ||
            record[`VD_FM_FORMAT] !== c.format || record[`VD_FM_FRAC] !== c.frac) begin
          fail($sformatf(
               "format case %0d: model gives ok %0d elements %0d, expected %0d %0d",
               f,
               record[`VD_FM_OK],
               record[`VD_FM_ELEMS],
               c.ok,
               c.resolved
               ));
        end
      end
      batch.push_back(job);
    end
    submit(batch);
    wait_done();
    foreach (batch[i]) begin
      checks++;
      if (batch[i].outcome() != OUT_RUN || batch[i].features_compared != batch[i].features()) begin
        fail($sformatf(
             "format job %0d: %0d of %0d feature records compared",
             batch[i].index,
             batch[i].features_compared,
             batch[i].features()
             ));
      end
    end
  endtask

  // TABLE PLACEMENT
  // Byte 31 bits 7:5 of a table, and whether the table is valid in a two-port and in a one-port
  // build, worked out by hand from the placement rules.
  typedef struct {
    int bits;
    bit ok_two;
    bit ok_one;
  } place_case_t;

  localparam place_case_t PLACE_CASES[] = '{
      '{0, 1, 1},
      '{1, 1, 0},
      '{2, 1, 0},
      '{3, 0, 0},
      '{4, 0, 0},
      '{5, 0, 0},
      '{6, 0, 0},
      '{7, 0, 0}
  };

  // Every case twice in a shuffled order, one feature a table, and the given port-1 offset.
  function automatic job_t make_place_job(int index, bit [31:0] row1_offset);
    job_t job = make_job(index);
    int order[$];
    for (int n = 0; n < 2 * PLACE_CASES.size(); n++) order.push_back(n % PLACE_CASES.size());
    order.shuffle();
    job.set_field('h00, 4, job.control() & ~32'h3);
    job.set_field('h08, 1, order.size());
    job.set_field('h09, 1, order.size());
    job.set_field('h0C, 4, 64 * 8);
    job.set_field('h10, 8, random_area(32 * order.size(), 32));
    job.set_field('h18, 8, random_area(8 * order.size(), 32));
    job.set_field('h7C, 4, row1_offset);
    job.tables.delete();
    job.fmap.delete();
    foreach (order[n]) begin
      bit [255:0] raw = {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
      bit [63:0] entry = random64();
      raw[5:0] = 0;
      raw[127:64] = {32'd0, $urandom_range(1, 32'hFFFF_FFFF)};
      raw[231:224] = $urandom_range(31);
      raw[235:232] = $urandom_range(1, 8);
      raw[238:237] = $urandom_range(2);
      raw[239] = 0;
      raw[243:242] = 0;
      raw[252:248] = $urandom_range(`VD_MAX_FRAC);
      raw[255:253] = PLACE_CASES[order[n]].bits;
      job.tables.push_back(raw);
      entry[7:0]   = n;
      entry[11:8]  = raw[235:232];
      entry[21:12] = 0;
      entry[63:32] = 0;
      job.fmap.push_back(entry);
    end
    job.label = "placement";
    return job;
  endfunction

  // Three jobs back to back, so that each loads its tables while the one before drains, with
  // offsets of all zeros, all ones and a random value.
  task automatic place_phase();
    job_t batch[$];
    bit [31:0] offsets[3];
    offsets[0] = 32'h0;
    offsets[1] = 32'hFFFF_FFFF;
    offsets[2] = $urandom;
    for (int copy = 0; copy < 3; copy++) begin
      job_t job = make_place_job(produced + copy, offsets[copy]);
      for (int t = 0; t < job.table_count(); t++) begin
        bit [2:0] bits = job.tables[t][255:253];
        bit expected_ok = 0;
        foreach (PLACE_CASES[n]) begin
          if (PLACE_CASES[n].bits == bits) begin
            expected_ok = (ROW_PORTS == 2) ? PLACE_CASES[n].ok_two : PLACE_CASES[n].ok_one;
          end
        end
        checks++;
        if (job_t::table_ok(job.tables[t]) !== expected_ok) begin
          fail($sformatf(
               "place bits %0d: model gives valid %0d, expected %0d",
               bits,
               job_t::table_ok(
                   job.tables[t]
               ),
               expected_ok
               ));
        end
      end
      batch.push_back(job);
    end
    submit(batch);
    wait_done();
    foreach (batch[i]) begin
      checks++;
      if (batch[i].outcome() != OUT_RUN || batch[i].tables_compared != batch[i].table_count() ||
          batch[i].features_compared != batch[i].features()) begin
        fail($sformatf(
             "placement job %0d: %0d of %0d table and %0d of %0d feature records compared",
             batch[i].index,
             batch[i].tables_compared,
             batch[i].table_count(),
             batch[i].features_compared,
             batch[i].features()
             ));
      end
    end
  endtask

  task automatic interrupt_phase();
    job_t batch[$];
    bit [31:0] data;
    longint done_cycle;
    write_reg(REG_INT_STATUS, INT_ALL);
    write_reg(REG_INT_ENABLE, INT_JOB_DONE);
    write_reg(REG_COAL_COUNT, 3);
    write_reg(REG_COAL_TIMER, 0);
    for (int n = 0; n < 3; n++) begin
      batch.delete();
      batch.push_back(make_job(produced));
      submit(batch);
      wait_done();
      expect_reg(REG_INT_STATUS, (n == 2) ? INT_JOB_DONE : 32'h0, INT_JOB_DONE,
                 "coalescing by count");
    end
    repeat (3) @(negedge clk);
    checks++;
    if (irq !== 1'b1) fail("no interrupt after three completions");
    write_reg(REG_INT_STATUS, INT_JOB_DONE);
    expect_reg(REG_INT_STATUS, 32'h0, INT_JOB_DONE, "JOB_DONE cleared");
    repeat (3) @(negedge clk);
    if (irq !== 1'b0) fail("interrupt still high after W1C");

    // by timer
    write_reg(REG_COAL_COUNT, 100);
    write_reg(REG_COAL_TIMER, 300);
    batch.delete();
    batch.push_back(make_job(produced));
    submit(batch);
    while (completed < produced) @(negedge clk);
    done_cycle = cycle;
    expect_reg(REG_INT_STATUS, 32'h0, INT_JOB_DONE, "timer running");
    while (!irq && cycle < done_cycle + 400) @(negedge clk);
    checks++;
    if (cycle < done_cycle + 300 || cycle > done_cycle + 305) begin
      fail($sformatf("timer interrupt %0d cycles after the completion", cycle - done_cycle));
    end
    write_reg(REG_INT_STATUS, INT_JOB_DONE);
    write_reg(REG_INT_ENABLE, 32'h0);
    write_reg(REG_COAL_COUNT, 1);
    write_reg(REG_COAL_TIMER, 0);
    repeat (5) @(negedge clk);
  endtask

  // ABORT MODES
  localparam ABORT_AFTER_DELAY = 0;
  localparam ABORT_RECORD_WAITING = 1;  // a record waits for its done
  localparam ABORT_RECORD_OFFERED = 2;  // a record offered and not taken
  localparam ABORT_JOB_OFFERED = 3;  // a job offered and not taken
  localparam ABORT_LOADING = 4;  // during the table and feature map loads
  localparam ABORT_DRAIN_RACE = 5;  // the drain report wait_cycles after the abort write starts

  task automatic abort_once(int mode, int wait_cycles, int jobs_count);
    int guard;
    write_reg(REG_INT_STATUS, INT_ABORT_DONE);
    drain_hold = (mode == ABORT_DRAIN_RACE);
    drain_release = 64'h7FFF_FFFF_FFFF_FFFF;
    if (jobs_count != 0) run_random_jobs(jobs_count);
    fetch_stall  = (mode == ABORT_JOB_OFFERED) || (mode == ABORT_AFTER_DELAY && chance(25));
    writer_stall = (mode == ABORT_RECORD_OFFERED) || (mode == ABORT_AFTER_DELAY && chance(25));
    slow_done    = (mode == ABORT_RECORD_WAITING);
    guard = 0;
    case (mode)
      ABORT_RECORD_WAITING: while (rec_pending == null && guard++ < 5000) @(negedge clk);
      ABORT_RECORD_OFFERED: while (!rec_valid && guard++ < 5000) @(negedge clk);
      ABORT_JOB_OFFERED: while (!job_valid && guard++ < 5000) @(negedge clk);
      ABORT_LOADING: while (phase_addr.size() == 0 && guard++ < 5000) @(negedge clk);
      ABORT_DRAIN_RACE: begin
        while (drain_jobs.size() == 0 && guard++ < 5000) @(negedge clk);
        drain_release = cycle + wait_cycles;
        drain_due[0]  = drain_release;
      end
      default: repeat (wait_cycles) @(negedge clk);
    endcase
    if (guard >= 5000) fail($sformatf("abort mode %0d: condition not reached", mode));
    write_reg(REG_CONTROL, CONTROL_ABORT | CONTROL_ENABLE);
    if (chance(30)) write_reg(REG_CONTROL, CONTROL_ABORT | CONTROL_ENABLE);
    fetch_stall  = 0;
    writer_stall = 0;
    slow_done    = 0;
    drain_hold   = 0;
    while (aborting) @(negedge clk);
    repeat (3) @(negedge clk);
    expect_reg(REG_CONTROL, 32'h0, CONTROL_ENABLE, "ENABLE after the abort");
    expect_reg(REG_INT_STATUS, INT_ABORT_DONE, INT_ABORT_DONE, "ABORT_DONE");
    expect_reg(REG_STATUS, 32'h0, 32'h3, "not busy or aborting after the abort");
    expect_reg(REG_CONSUMER, completed, 32'hFFFF, "consumer after the abort");
    write_reg(REG_CONTROL, CONTROL_ENABLE);
  endtask

  task automatic abort_phase();
    abort_once(ABORT_AFTER_DELAY, 0, 0);
    for (int n = 0; n < 12; n++)
      abort_once(ABORT_AFTER_DELAY, $urandom_range(0, 700), $urandom_range(1, 4));
    for (int mode = ABORT_RECORD_WAITING; mode <= ABORT_LOADING; mode++) begin
      abort_once(mode, 0, 3);
      abort_once(mode, 0, 1);
    end
    for (int offset = 0; offset < 8; offset++) abort_once(ABORT_DRAIN_RACE, offset, 1);
    abort_once(ABORT_AFTER_DELAY, 0, 3);
    abort_once(ABORT_AFTER_DELAY, 5, 2);
    wait_done();
  endtask

  task automatic final_checks();
    bit [31:0] data;
    repeat (20) @(negedge clk);
    expect_reg(REG_STATUS, 32'h18, 32'h1F, "idle at the end");
    expect_reg(REG_CONSUMER, completed, 32'hFFFF, "consumer at the end");
    expect_reg('h040, tally_busy, 32'hFFFF_FFFF, "CNT_BUSY");
    expect_reg('h050, tally_bags, 32'hFFFF_FFFF, "CNT_BAGS");
    expect_reg('h054, tally_jobs, 32'hFFFF_FFFF, "CNT_JOBS");
    for (int c = 0; c < 7; c++)
      expect_reg('h080 + 4 * c, tally_cause[c], 32'hFFFF_FFFF, "ERR cause");
    expect_reg('h09C, tally_result[RES_BAD_DESC], 32'hFFFF_FFFF, "ERR_BAD_DESC");
    expect_reg('h0A0, tally_result[RES_DESC_FETCH], 32'hFFFF_FFFF, "ERR_DESC_FETCH");
    expect_reg('h0A4, tally_result[RES_WRITE_ERR], 32'hFFFF_FFFF, "ERR_WRITE");
    expect_reg('h0A8, tally_sat, 32'hFFFF_FFFF, "ERR_SAT");
    expect_reg('h0AC, tally_record_err, 32'hFFFF_FFFF, "ERR_RECORD");
  endtask

  // MAIN
  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    launches = 0;
    completed = 0;
    produced = 0;
    rung = 0;
    aborting = 0;
    fetch_stall = 0;
    writer_stall = 0;
    slow_done = 0;
    drain_hold = 0;
    drain_release = 0;
    writer_stall_percent = 40;
    bags_left = -1;
    next_bag = 0;
    desc_wait = 0;
    prev_rd_req_valid = 0;
    prev_rec_valid = 0;
    prev_abort_req = 0;
    prev_aborting = 0;
    beat_in_burst = 0;
    rec_pending = null;
    loading = null;
    last_progress = 0;
    s_axil_awvalid = 0;
    s_axil_wvalid = 0;
    s_axil_arvalid = 0;
    s_axil_bready = 0;
    s_axil_rready = 0;
    s_axil_awaddr = 0;
    s_axil_araddr = 0;
    s_axil_wdata = 0;
    s_axil_wstrb = 0;
    init_done = 0;
    rst_n = 0;
    repeat (4) @(negedge clk);
    rst_n = 1;

    fork
      begin
        repeat (SWEEP_CYCLES) @(negedge clk);
        init_done = 1;
      end
      sweep_phase();
    join

    run_random_jobs(40);
    wait_done();
    rules_phase();
    format_phase();
    place_phase();
    interrupt_phase();
    abort_phase();

    // a second ring placed across the 4 GB line, then a ring of two entries
    configure_ring({$urandom, 32'hFFFF_FF00}, 4);
    run_random_jobs(20);
    wait_done();
    configure_ring(random64() & ~64'h7F, 1);
    run_random_jobs(6);
    wait_done();
    configure_ring(random64() & ~64'h7F, 12);
    writer_stall_percent = 90;
    run_random_jobs(30);
    wait_done();
    final_checks();

    $display("checks %0d, jobs %0d, two in flight %0d, bank swaps %0d, split bursts %0d", checks,
             completed, cover_two_in_flight, cover_bank_swap, cover_split_bursts);
    $display(
        "aborts: idle %0d, running %0d, reads %0d, offer %0d, record offer %0d, record wait %0d",
        cover_abort_idle, cover_abort_running, cover_abort_reads, cover_abort_offer,
        cover_abort_record_offer, cover_abort_record_wait);
    $display("interaction records %0d, projection errors %0d", cover_ij, cover_proj_err);
    $display("results: ok %0d, bags bad %0d, bad desc %0d, desc fetch %0d, write %0d, aborted %0d",
             tally_result[0], tally_result[1], tally_result[2], tally_result[3], tally_result[4],
             tally_result[5]);
    $display("table sets closed: keep %0d, no keep %0d", cover_cj_keep[1], cover_cj_keep[0]);
    $display("valid tables by place: %0d %0d %0d, offsets differing with two in flight %0d",
             cover_place[0], cover_place[1], cover_place[2], cover_row1_two_jobs);
    if (cover_two_in_flight == 0 || cover_split_bursts == 0 || cover_abort_idle == 0 ||
        cover_abort_running == 0 || cover_abort_reads == 0 || cover_no_record < 4 ||
        cover_abort_offer == 0 || cover_abort_record_offer == 0 || cover_abort_record_wait == 0 ||
        cover_record_race == 0 || cover_cj_keep[0] == 0 || cover_cj_keep[1] == 0 || cover_ij < 10 || cover_proj_err < 3 ||
        cover_row1_two_jobs == 0 || cover_place[0] == 0 || cover_place[3] != 0 ||
        (ROW_PORTS == 2 && (cover_place[1] == 0 || cover_place[2] == 0)) ||
        (ROW_PORTS == 1 && (cover_place[1] != 0 || cover_place[2] != 0)) ||
        tally_result[RES_BAD_DESC] < NUM_RULES || tally_result[RES_ABORTED] == 0 ||
        tally_result[RES_WRITE_ERR] == 0 || tally_result[RES_BAGS_BAD] == 0) begin
      fail("a scenario was not reached");
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    $finish;
  end

endmodule
