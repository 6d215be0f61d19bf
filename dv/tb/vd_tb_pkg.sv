// Constants, reference model and classes of the top-level testbench.
package vd_tb_pkg;

  // ARITHMETIC LIMITS
  localparam int INT_MIN = 32'sh8000_0000;
  localparam int INT_MAX = 32'sh7FFF_FFFF;
  localparam longint unsigned ROW_SALT = 64'h5DEE_CE66_D1B5_4A32;
  localparam longint unsigned CANARY_SALT = 64'hC0FF_EE00_A5A5_0F0F;
  localparam longint unsigned PACKED_ERR_SALT = 64'h9E37_79B9_7F4A_7C15;
  localparam longint unsigned PORT1_SALT = 64'hA076_1D64_78BD_642F;

  // POOLING AND POLICIES
  localparam int MODE_SUM = 0;
  localparam int MODE_WEIGHTED = 1;
  localparam int MODE_MEAN = 2;
  localparam int MODE_MAX = 3;
  localparam int POLICY_ZERO = 0;
  localparam int POLICY_CLAMP = 1;
  localparam int POLICY_ERROR = 2;
  localparam int MAX_BAG = 1024;
  localparam int MAX_FANOUT = 32;
  localparam int MAX_VARINT = 10;
  localparam int JC_PACKED = 5;  // job control bit of a packed ID stream

  // ROW FORMATS AND DEQUANTIZATION
  localparam int FMT_INT8 = 0;
  localparam int FMT_INT4 = 1;
  localparam int FMT_INT8_RW = 2;
  localparam int FMT_INT4_RW = 3;
  localparam int MAX_FRAC = 24;
  localparam int MAX_INT4_BEATS = 4;
  localparam int DQ_GUARD = 8;
  localparam int TERM_MIN = -(1 << 21);
  localparam int TERM_MAX = (1 << 21) - 1;
  localparam bit [15:0] FP16_LARGEST = 16'h7BFF;  // 65504
  localparam bit [15:0] FP16_INF = 16'h7C00;
  localparam bit [15:0] FP16_NAN = 16'h7E00;
  localparam longint unsigned HEADER_SALT = 64'h3C6E_F372_FE94_F82B;

  // HEADER CLASSES OF ROW-WISE ROWS (bits of the header class mask)
  localparam int HDR_RANGE = 0;  // positive scale, either sign of bias, both moderate
  localparam int HDR_ZERO = 1;  // a zero scale or bias of either sign
  localparam int HDR_NEGATIVE = 2;  // negative scale and bias
  localparam int HDR_SUBNORMAL = 3;  // a subnormal scale or bias
  localparam int HDR_LARGEST = 4;  // a scale or bias of 65504 or -65504
  localparam int HDR_ANY = 5;  // any finite bits
  localparam int NUM_HDR_CLASSES = 6;

  // STATUS WORD CAUSES
  localparam int CAUSE_BAD_LEN = 0;
  localparam int CAUSE_BAD_OFFSETS = 1;
  localparam int CAUSE_BAD_TABLE = 2;
  localparam int CAUSE_RANGE = 3;
  localparam int CAUSE_FETCH = 4;
  localparam int CAUSE_ROW_ERR = 5;
  localparam int CAUSE_ROW_TIMEOUT = 6;
  localparam int CAUSE_ROW_QPARAM = 7;
  localparam int CAUSE_BAD_IDS = 8;
  localparam int NUM_CAUSES = 9;

  // EVENTS THAT DECIDE A PACKED BAG'S DECODING
  localparam int EVENT_NONE = 0;
  localparam int EVENT_ERROR_BEAT = 1;  // a byte of a beat answered with an error
  localparam int EVENT_TENTH = 2;  // a tenth byte of 0x02 to 0x7F
  localparam int EVENT_ELEVEN = 3;  // a tenth byte with bit 7 set, a varint of 11 bytes or more
  localparam int EVENT_CUT_INSIDE = 4;  // the range ends inside a varint
  localparam int EVENT_MISSING = 5;  // the range ends before the n-th varint starts
  localparam int EVENT_LEFTOVER = 6;  // a byte left after the n-th varint

  // RESULT CODES
  localparam int RESULT_OK = 0;
  localparam int RESULT_BAGS_BAD = 1;
  localparam int RESULT_BAD_DESC = 2;
  localparam int RESULT_DESC_FETCH = 3;
  localparam int RESULT_WRITE_ERR = 4;
  localparam int RESULT_ABORTED = 5;

  // REGISTER OFFSETS
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CONFIG0 = 12'h004;
  localparam bit [11:0] REG_CONFIG1 = 12'h008;
  localparam bit [11:0] REG_VERSION = 12'h00C;
  localparam bit [11:0] REG_CONTROL = 12'h010;
  localparam bit [11:0] REG_STATUS = 12'h014;
  localparam bit [11:0] REG_RING_BASE_LO = 12'h018;
  localparam bit [11:0] REG_RING_BASE_HI = 12'h01C;
  localparam bit [11:0] REG_RING_LOG2 = 12'h020;
  localparam bit [11:0] REG_DOORBELL = 12'h024;
  localparam bit [11:0] REG_CONSUMER = 12'h028;
  localparam bit [11:0] REG_INT_STATUS = 12'h02C;
  localparam bit [11:0] REG_INT_ENABLE = 12'h030;
  localparam bit [11:0] REG_COAL_COUNT = 12'h034;
  localparam bit [11:0] REG_COAL_TIMER = 12'h038;
  localparam bit [11:0] REG_WDOG_CYCLES = 12'h03C;
  localparam bit [11:0] REG_CNT_BUSY = 12'h040;
  localparam bit [11:0] REG_CNT_ROW_AR = 12'h044;
  localparam bit [11:0] REG_CNT_ROW_BEATS = 12'h048;
  localparam bit [11:0] REG_CNT_MERGES = 12'h04C;
  localparam bit [11:0] REG_CNT_BAGS = 12'h050;
  localparam bit [11:0] REG_CNT_JOBS = 12'h054;
  localparam bit [11:0] REG_CNT_ITEMS = 12'h058;
  localparam bit [11:0] REG_CNT_ROW_HOLD = 12'h05C;
  localparam bit [11:0] REG_CNT_CACHE_HIT = 12'h060;
  localparam bit [11:0] REG_UNMAPPED_GAP = 12'h07C;  // the one word between the counter groups
  localparam bit [11:0] REG_ERR_BASE = 12'h080;  // counters of causes 0 to 6, in cause order
  localparam bit [11:0] REG_ERR_BAD_DESC = 12'h09C;
  localparam bit [11:0] REG_ERR_DESC_FETCH = 12'h0A0;
  localparam bit [11:0] REG_ERR_WRITE = 12'h0A4;
  localparam bit [11:0] REG_ERR_SAT = 12'h0A8;
  localparam bit [11:0] REG_ERR_RECORD = 12'h0AC;
  localparam bit [11:0] REG_ERR_INTER_SAT = 12'h0B0;
  localparam bit [11:0] REG_ERR_QPARAM = 12'h0B4;
  localparam bit [11:0] REG_CNT_DQ_CLAMP = 12'h0B8;
  localparam bit [11:0] REG_ERR_BAD_IDS = 12'h0BC;
  localparam bit [11:0] REG_CNT_ROW1_AR = 12'h0C0;
  localparam bit [11:0] REG_CNT_ROW1_BEATS = 12'h0C4;
  localparam bit [11:0] REG_CNT_ROW1_HOLD = 12'h0C8;
  localparam bit [11:0] REG_CONFIG2 = 12'h0CC;

  localparam bit [31:0] ID_VALUE = 32'h5644_454D;
  localparam bit [31:0] VERSION_VALUE = 32'h0001_0300;

  // CONTROL, STATUS AND INTERRUPT BITS
  localparam int CONTROL_ENABLE = 0;
  localparam int CONTROL_ABORT = 1;
  localparam int CONTROL_CLR_COUNTERS = 2;
  localparam int STATUS_BUSY = 0;
  localparam int STATUS_ABORTING = 1;
  localparam int STATUS_SWEEP = 2;
  localparam int STATUS_IDLE = 3;
  localparam int STATUS_ENABLED = 4;
  localparam int INT_JOB_DONE = 0;
  localparam int INT_JOB_ERROR = 1;
  localparam int INT_ABORT_DONE = 2;
  localparam int INT_RECORD_ERR = 3;

  // TABLE PLACEMENT ON THE ROW PORTS
  localparam int PLACE_PORT0 = 0;
  localparam int PLACE_PORT1 = 1;
  localparam int PLACE_STRIPED = 2;
  localparam int PLACE_BAD = 3;

  // RESET
  // The core takes rst_n through RESET_DEPTH registers, and the port VALID and READY flops stay
  // in reset until the core leaves it.
  localparam int RESET_DEPTH = 2;

  // AXI
  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;
  localparam bit [1:0] BURST_INCR = 2'b01;
  localparam int STREAM_CONTROL = 0;
  localparam int STREAM_OFFSETS = 1;
  localparam int STREAM_IDS = 2;
  localparam int STREAM_WEIGHTS = 3;
  localparam int WRITE_EMBEDDING = 0;
  localparam int WRITE_STATUS = 1;
  localparam int WRITE_RECORD = 2;

  // Counter of a status word cause; those of ROW_QPARAM and BAD_IDS stand apart from the others
  function automatic bit [11:0] cause_register(int cause);
    if (cause == CAUSE_BAD_IDS) return REG_ERR_BAD_IDS;
    return cause == CAUSE_ROW_QPARAM ? REG_ERR_QPARAM : REG_ERR_BASE + 12'(4 * cause);
  endfunction

  // PORT BUNDLES
  typedef struct packed {
    logic        arvalid;
    logic [7:0]  arid;
    logic [63:0] araddr;
    logic [7:0]  arlen;
    logic [2:0]  arsize;
    logic [1:0]  arburst;
    logic        rready;
  } row_req_t;

  typedef struct packed {
    logic         arready;
    logic         rvalid;
    logic [7:0]   rid;
    logic [511:0] rdata;
    logic [1:0]   rresp;
    logic         rlast;
  } row_rsp_t;

  typedef struct packed {
    logic [3:0]   awid;
    logic [63:0]  awaddr;
    logic [7:0]   awlen;
    logic [2:0]   awsize;
    logic [1:0]   awburst;
    logic         awvalid;
    logic [255:0] wdata;
    logic [31:0]  wstrb;
    logic         wlast;
    logic         wvalid;
    logic         bready;
    logic [3:0]   arid;
    logic [63:0]  araddr;
    logic [7:0]   arlen;
    logic [2:0]   arsize;
    logic [1:0]   arburst;
    logic         arvalid;
    logic         rready;
  } axi_req_t;

  typedef struct packed {
    logic         awready;
    logic         wready;
    logic [3:0]   bid;
    logic [1:0]   bresp;
    logic         bvalid;
    logic         arready;
    logic [3:0]   rid;
    logic [255:0] rdata;
    logic [1:0]   rresp;
    logic         rlast;
    logic         rvalid;
  } axi_rsp_t;

  typedef struct packed {
    logic [11:0] awaddr;
    logic        awvalid;
    logic [31:0] wdata;
    logic [3:0]  wstrb;
    logic        wvalid;
    logic        bready;
    logic [11:0] araddr;
    logic        arvalid;
    logic        rready;
  } lite_req_t;

  typedef struct packed {
    logic        awready;
    logic        wready;
    logic [1:0]  bresp;
    logic        bvalid;
    logic        arready;
    logic [31:0] rdata;
    logic [1:0]  rresp;
    logic        rvalid;
  } lite_rsp_t;

  typedef class vd_env;
  typedef class vd_inter_check;
  typedef class vd_cover;

  `include "vd_log.svh"
  `include "vd_cover_hits.svh"
  `include "vd_ref.svh"
  `include "vd_cache_gen.svh"
  `include "vd_inter_ref.svh"
  `include "vd_job.svh"
  `include "vd_inter_area.svh"
  `include "vd_row_mem.svh"
  `include "vd_axi_mem.svh"
  `include "vd_lite.svh"
  `include "vd_scoreboard.svh"
  `include "vd_inter_check.svh"
  `include "vd_cover.svh"
  `include "vd_env.svh"
  `include "vd_tests.svh"
  `include "vd_tests_cache.svh"
  `include "vd_tests_inter.svh"
  `include "vd_tests_gaps.svh"
  `include "vd_tests_zipf.svh"
  `include "vd_tests_review.svh"
  `include "vd_tests_corner.svh"
  `include "vd_tests_stall.svh"
  `include "vd_tests_abort.svh"
  `include "vd_tests_counters.svh"
  `include "vd_tests_format.svh"
  `include "vd_tests_reset.svh"
  `include "vd_tests_format_err.svh"
  `include "vd_tests_carry.svh"
  `include "vd_tests_packed.svh"
  `include "vd_tests_packed_err.svh"
  `include "vd_tests_stripe.svh"
  `include "vd_tests_stripe_err.svh"

endpackage
