// Widths, record layouts and encodings shared by every unit.
`ifndef VD_DEFINES_VH
`define VD_DEFINES_VH

// WIDTHS
`define VD_ADDR_W 64
`define VD_KEY_W 64          // categorical ID
`define VD_ROW_W 32          // row index
`define VD_RCNT_W 33         // row count, 1 to 2^32
`define VD_TBL_W 6           // table number
`define VD_FEAT_W 6          // feature number
`define VD_SLOT_W 6          // slot index, NUM_SLOTS up to 64
`define VD_ENTRY_W 8         // miss entry index, NUM_READS up to 256
`define VD_GEN_W 3           // abort generation
`define VD_BEATS_W 4         // row beats, 1 to 8
`define VD_BEAT_W 3          // beat index in a row
`define VD_LEN_W 11          // bag length, 0 to 1024
`define VD_BAG_W 22          // bag number in a job
`define VD_WGT_W 8           // per-ID weight
`define VD_CAUSE_W 9         // status word cause bits
`define VD_SAT_W 10          // saturated lanes of one bag, 0 to 512
`define VD_SET_W 10          // cache set index
`define VD_SETS_W 11         // cache set count
`define VD_ROWDATA_W 512     // row port data
`define VD_BUSDATA_W 256     // 256-bit port data
`define VD_LANES 64          // INT32 lanes per row beat
`define VD_ACC_W 2048        // accumulator word, 64 lanes of 32 bits
`define VD_RING_IDX_W 16     // ring indices
`define VD_FMT_W 2           // row format
`define VD_FRAC_W 5          // dequantization fraction F, 0 to 24
`define VD_ELEMS_W 10        // output element count Df, 1 to 512 once resolved
`define VD_QHDR_W 32         // row-wise header, FP16 scale in 15:0 and FP16 bias in 31:16
`define VD_CLAMP_W 7         // clamped terms of one pass, 0 to 64
`define VD_BYTES_W 14        // byte length of a packed bag's range, 0 to 10240
`define VD_IFLAG_W 2         // item flags
`define VD_ROW1_W 32         // port-1 offset of a job, in 4 KB units
`define VD_PLACE_W 2         // table placement on the row ports

// LIMITS
`define VD_MAX_BAG_LEN 1024
`define VD_MAX_VARINT 10     // bytes of the longest varint
`define VD_MAX_FANOUT 32
`define VD_CREDIT_RESERVE 8
`define VD_RET_FIFO_DEPTH 16
`define VD_MAX_TABLES 64
`define VD_MAX_FEATURES 64
`define VD_MAX_FRAC 24
`define VD_MAX_INT4_BEATS 4  // INT4 row beats that fill a slot's 512 positions
`define VD_DQ_GUARD 8        // guard fraction bits G of the scale and bias
`define VD_TERM_W 22         // dequantized and weighted terms, signed

// POOLING MODES
`define VD_MODE_W 2
`define VD_MODE_SUM 2'd0
`define VD_MODE_WSUM 2'd1
`define VD_MODE_MEAN 2'd2
`define VD_MODE_MAX 2'd3

// ROW FORMATS
`define VD_FMT_INT8 2'd0
`define VD_FMT_INT4 2'd1
`define VD_FMT_INT8_RW 2'd2
`define VD_FMT_INT4_RW 2'd3
`define VD_FMT_NIBBLE 0      // format bit set for the INT4 formats
`define VD_FMT_ROWWISE 1     // format bit set for the formats with scale and bias

// TABLE PLACEMENT
`define VD_PLACE_PORT0 2'd0
`define VD_PLACE_PORT1 2'd1
`define VD_PLACE_STRIPED 2'd2
`define VD_PLACE_BAD 2'd3

// OUT-OF-RANGE POLICIES
`define VD_POL_W 2
`define VD_POL_ZERO 2'd0
`define VD_POL_CLAMP 2'd1
`define VD_POL_ERROR 2'd2

// STATUS WORD CAUSE BITS
`define VD_CAUSE_BAD_LEN 0
`define VD_CAUSE_BAD_OFFSETS 1
`define VD_CAUSE_BAD_TABLE 2
`define VD_CAUSE_RANGE 3
`define VD_CAUSE_FETCH 4
`define VD_CAUSE_ROW_ERR 5
`define VD_CAUSE_ROW_TIMEOUT 6
`define VD_CAUSE_ROW_QPARAM 7
`define VD_CAUSE_BAD_IDS 8

// ITEM FLAGS (an item that reads no row)
`define VD_IFLAG_FETCH 0
`define VD_IFLAG_BAD_IDS 1

// STATUS WORD FIELDS
`define VD_SW_CAUSE 8:0
`define VD_SW_SAT 31:16

// JOB RESULT CODES (status record)
`define VD_JOB_RES_W 8
`define VD_JOB_OK 8'd0
`define VD_JOB_BAGS_BAD 8'd1
`define VD_JOB_BAD_DESC 8'd2
`define VD_JOB_DESC_FETCH 8'd3
`define VD_JOB_WRITE_ERR 8'd4
`define VD_JOB_ABORTED 8'd5

// AXI
`define VD_AXI_OKAY 2'b00
`define VD_AXI_EXOKAY 2'b01
`define VD_AXI_SLVERR 2'b10
`define VD_AXI_DECERR 2'b11
`define VD_AXI_BURST_INCR 2'b01
`define VD_AXI_SIZE_64B 3'b110
`define VD_AXI_SIZE_32B 3'b101

// 256-BIT PORT STREAM IDS
`define VD_BUS_ID_W 4
`define VD_RID_CMD 4'd0
`define VD_RID_OFFSETS 4'd1
`define VD_RID_IDS 4'd2
`define VD_RID_WEIGHTS 4'd3
`define VD_RID_DENSE 4'd4
`define VD_RID_PROJ 4'd5
`define VD_WID_EMB 4'd0
`define VD_WID_STATUS 4'd1
`define VD_WID_RECORD 4'd2
`define VD_WID_INTER 4'd3
`define VD_NUM_RD_PORTS 4    // cmd, offsets, IDs, weights
`define VD_NUM_RD_ALL 6      // with dense vectors and projection weights

// JOB DESCRIPTOR (128 bytes, byte offsets)
`define VD_JD_BYTES 128
`define VD_JD_CONTROL 8'h00
`define VD_JD_SAMPLES 8'h04
`define VD_JD_FEATURES 8'h08
`define VD_JD_TABLES 8'h09
`define VD_JD_PROJ_COLS 8'h0A
`define VD_JD_STRIDE 8'h0C
`define VD_JD_TABLE_ADDR 8'h10
`define VD_JD_FMAP_ADDR 8'h18
`define VD_JD_OFFSETS_ADDR 8'h20
`define VD_JD_IDS_ADDR 8'h28
`define VD_JD_WEIGHTS_ADDR 8'h30
`define VD_JD_NUM_IDS 8'h38
`define VD_JD_ID_BYTES 8'h3C
`define VD_JD_EMB_ADDR 8'h40
`define VD_JD_STATUS_ADDR 8'h48
`define VD_JD_RECORD_ADDR 8'h50
`define VD_JD_DENSE_ADDR 8'h58
`define VD_JD_INTER_ADDR 8'h60
`define VD_JD_PROJ_ADDR 8'h68
`define VD_JD_INTER_MULT 8'h70
`define VD_JD_INTER_SHIFT 8'h74
`define VD_JD_TAG 8'h78
`define VD_JD_ROW1_OFFSET 8'h7C

// JOB CONTROL FLAGS
`define VD_JC_INTERACT 0
`define VD_JC_PROJECT 1
`define VD_JC_INTER_INT32 2
`define VD_JC_KEEP_CACHE 3
`define VD_JC_GRAM_DIAG 4
`define VD_JC_PACKED_IDS 5
`define VD_JC_DEFINED_MASK 32'h0000_003F

// TABLE DESCRIPTOR IN MEMORY (32 bytes, bit positions in the 256-bit beat)
`define VD_TDM_BASE 63:0
`define VD_TDM_ROWS 127:64
`define VD_TDM_SEED 191:128
`define VD_TDM_MULT 223:192
`define VD_TDM_SHIFT 231:224
`define VD_TDM_BEATS 235:232
`define VD_TDM_HASHED 236
`define VD_TDM_POLICY 238:237
`define VD_TDM_RSVD0 239
`define VD_TDM_MODE 241:240
`define VD_TDM_FORMAT 243:242
`define VD_TDM_MASK 247:244
`define VD_TDM_FRAC 252:248
`define VD_TDM_RSVD2 255
`define VD_TDM_PLACE 254:253

// FEATURE MAP ENTRY IN MEMORY (8 bytes)
`define VD_FMM_TABLE 7:0
`define VD_FMM_BEATS 11:8
`define VD_FMM_ELEMS 21:12
`define VD_FMM_RSVD 31:22
`define VD_FMM_OFFSET 63:32

// PARSED TABLE RECORD (table RAM copies, broadcast by the command processor)
`define VD_TD_W 214
`define VD_TD_BASE 63:0
`define VD_TD_ROWS 96:64
`define VD_TD_SEED 160:97
`define VD_TD_MULT 192:161
`define VD_TD_SHIFT 197:193
`define VD_TD_BEATS 201:198
`define VD_TD_HASHED 202
`define VD_TD_POLICY 204:203
`define VD_TD_MODE 206:205
`define VD_TD_MASK 210:207
`define VD_TD_VALID 211
`define VD_TD_PLACE 213:212

// PARSED FEATURE RECORD (broadcast to the fetcher)
`define VD_FM_W 62
`define VD_FM_TABLE 5:0
`define VD_FM_OK 6           // table number, descriptor, row size and element count all good
`define VD_FM_BEATS 10:7     // output row beats given by the host
`define VD_FM_MODE 12:11
`define VD_FM_OFFSET 44:13   // byte offset in the sample
`define VD_FM_FORMAT 46:45   // the table's row format
`define VD_FM_FRAC 51:47     // the table's F
`define VD_FM_ELEMS 61:52    // Df, with 0 resolved to the row's element capacity

// JOB RECORD (command processor to fetcher)
`define VD_JOB_W 440
`define VD_JOB_OFFSETS_ADDR 63:0
`define VD_JOB_IDS_ADDR 127:64
`define VD_JOB_WEIGHTS_ADDR 191:128
`define VD_JOB_NUM_IDS 223:192
`define VD_JOB_SAMPLES 239:224   // 1 to 65535
`define VD_JOB_FEATURES 246:240  // 1 to 64
`define VD_JOB_EMB_ADDR 310:247
`define VD_JOB_STRIDE 342:311
`define VD_JOB_STATUS_ADDR 406:343
`define VD_JOB_PACKED 407         // delta-varint ID stream
`define VD_JOB_ID_BYTES 439:408   // packed stream length L in bytes

// INTERACTION JOB RECORD (command processor to interaction path)
`define VD_IJ_W 267
`define VD_IJ_PROJECT 0
`define VD_IJ_INT32 1
`define VD_IJ_DIAG 2
`define VD_IJ_FEATURES 8:3       // F, 1 to 31
`define VD_IJ_R0 12:9            // largest Rf of the job
`define VD_IJ_COLS 21:13         // P, 1 to 256
`define VD_IJ_SAMPLES 37:22
`define VD_IJ_SHIFT 42:38
`define VD_IJ_MULT 74:43
`define VD_IJ_DENSE_ADDR 138:75
`define VD_IJ_INTER_ADDR 202:139
`define VD_IJ_PROJ_ADDR 266:203

// STATUS RECORD (32 bytes, bit positions in the 256-bit beat)
`define VD_SR_TAG 31:0
`define VD_SR_RESULT 39:32
`define VD_SR_BAGS 95:64
`define VD_SR_BAD_BAGS 127:96
`define VD_SR_SAT 159:128
`define VD_SR_CYCLES 191:160
`define VD_SR_RING_IDX 207:192
`define VD_SR_PROJ_ERR 40    // result bit 8, projection weights got an error response

// INTERACTION STATUS WORD
`define VD_IS_FETCH 4        // dense vector read error, sample results zeroed
`define VD_IS_PROJ_ERR 8     // projection weights read error, projection zeroed
`define VD_IS_SAT 31:16      // saturated INT8 interaction outputs

// CACHE
`define VD_WAYS 4
`define VD_CTAG_W 38         // cache tag, table and row
`define VD_FCTX_W 56         // fill context carried by a miss entry, opaque to the miss tracker

// REQUANTIZER LANE
`define VD_RQL_LAT 3          // cycles from operands to result in vd_requant_lane

// REGISTER OFFSETS
`define VD_REG_ADDR_W 12
`define VD_REG_ID 12'h000
`define VD_REG_CONFIG0 12'h004
`define VD_REG_CONFIG1 12'h008
`define VD_REG_VERSION 12'h00C
`define VD_REG_CONTROL 12'h010
`define VD_REG_STATUS 12'h014
`define VD_REG_RING_BASE_LO 12'h018
`define VD_REG_RING_BASE_HI 12'h01C
`define VD_REG_RING_LOG2 12'h020
`define VD_REG_DOORBELL 12'h024
`define VD_REG_CONSUMER 12'h028
`define VD_REG_INT_STATUS 12'h02C
`define VD_REG_INT_ENABLE 12'h030
`define VD_REG_COAL_COUNT 12'h034
`define VD_REG_COAL_TIMER 12'h038
`define VD_REG_WDOG_CYCLES 12'h03C
`define VD_REG_CNT_BUSY 12'h040
`define VD_REG_CNT_ROW_AR 12'h044
`define VD_REG_CNT_ROW_BEATS 12'h048
`define VD_REG_CNT_MERGES 12'h04C
`define VD_REG_CNT_BAGS 12'h050
`define VD_REG_CNT_JOBS 12'h054
`define VD_REG_CNT_ITEMS 12'h058
`define VD_REG_CNT_ROW_HOLD 12'h05C
`define VD_REG_CNT_CACHE_HIT 12'h060
`define VD_REG_CNT_CACHE_MISS 12'h064
`define VD_REG_CNT_CACHE_FILL 12'h068
`define VD_REG_CNT_CACHE_EVICT 12'h06C
`define VD_REG_CNT_CACHE_FLUSH 12'h070
`define VD_REG_CNT_TILE_STALL 12'h074
`define VD_REG_CNT_SAMPLES 12'h078
`define VD_REG_ERR_BAD_LEN 12'h080
`define VD_REG_ERR_BAD_OFFSETS 12'h084
`define VD_REG_ERR_BAD_TABLE 12'h088
`define VD_REG_ERR_RANGE 12'h08C
`define VD_REG_ERR_FETCH 12'h090
`define VD_REG_ERR_ROW 12'h094
`define VD_REG_ERR_TIMEOUT 12'h098
`define VD_REG_ERR_BAD_DESC 12'h09C
`define VD_REG_ERR_DESC_FETCH 12'h0A0
`define VD_REG_ERR_WRITE 12'h0A4
`define VD_REG_ERR_SAT 12'h0A8
`define VD_REG_ERR_RECORD 12'h0AC
`define VD_REG_ERR_INTER_SAT 12'h0B0
`define VD_REG_ERR_QPARAM 12'h0B4
`define VD_REG_CNT_DQ_CLAMP 12'h0B8
`define VD_REG_ERR_BAD_IDS 12'h0BC
`define VD_REG_CNT_ROW1_AR 12'h0C0
`define VD_REG_CNT_ROW1_BEATS 12'h0C4
`define VD_REG_CNT_ROW1_HOLD 12'h0C8
`define VD_REG_CONFIG2 12'h0CC

// REGISTER FIELDS
`define VD_ID_VALUE 32'h5644_454D        // "VDEM"
`define VD_VERSION_VALUE 32'h0001_0300
`define VD_CTRL_ENABLE 0
`define VD_CTRL_ABORT 1
`define VD_CTRL_CLR_COUNTERS 2
`define VD_STAT_BUSY 0
`define VD_STAT_ABORTING 1
`define VD_STAT_SWEEP 2
`define VD_STAT_IDLE 3
`define VD_STAT_ENABLED 4
`define VD_INT_JOB_DONE 0
`define VD_INT_JOB_ERROR 1
`define VD_INT_ABORT_DONE 2
`define VD_INT_RECORD_ERR 3
`define VD_INT_W 4
`define VD_WDOG_DEFAULT 32'd100000

`endif
