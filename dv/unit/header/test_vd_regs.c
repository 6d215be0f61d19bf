#include <stddef.h>

#include "vd_regs.h"

/* CHECK HELPERS */
#define WIDE(x) ((unsigned long long)(x))
#define CONTIGUOUS(mask, shift)                                   \
  (((WIDE(mask) >> (shift)) & 1ull) &&                            \
   (((WIDE(mask) >> (shift)) & ((WIDE(mask) >> (shift)) + 1ull)) == 0ull) && \
   ((WIDE(mask) & ((1ull << (shift)) - 1ull)) == 0ull))
#define FIELD_OK(field) CONTIGUOUS(field##_MASK, field##_SHIFT)
#define CHECK_FIELD(field) _Static_assert(FIELD_OK(field), #field " is not one run of bits at its shift")

/* Masks of at most 32 bits are disjoint exactly when their sum equals their union. */
#define DISJOINT3(a, b, c) (WIDE(a) + WIDE(b) + WIDE(c) == (WIDE(a) | WIDE(b) | WIDE(c)))
#define DISJOINT4(a, b, c, d) (WIDE(a) + WIDE(b) + WIDE(c) + WIDE(d) == (WIDE(a) | WIDE(b) | WIDE(c) | WIDE(d)))
#define DISJOINT5(a, b, c, d, e) (DISJOINT4(a, b, c, d) && ((WIDE(a) | WIDE(b) | WIDE(c) | WIDE(d)) & WIDE(e)) == 0ull)
#define DISJOINT6(a, b, c, d, e, f) \
  (DISJOINT5(a, b, c, d, e) && ((WIDE(a) | WIDE(b) | WIDE(c) | WIDE(d) | WIDE(e)) & WIDE(f)) == 0ull)

/* REGISTER OFFSETS IN ORDER */
#define IN_ORDER(first, second) \
  _Static_assert((first) < (second) && (first) % 4u == 0u && (second) % 4u == 0u, #first " is not below " #second)

IN_ORDER(VD_REG_ID, VD_REG_CONFIG0);
IN_ORDER(VD_REG_CONFIG0, VD_REG_CONFIG1);
IN_ORDER(VD_REG_CONFIG1, VD_REG_VERSION);
IN_ORDER(VD_REG_VERSION, VD_REG_CONTROL);
IN_ORDER(VD_REG_CONTROL, VD_REG_STATUS);
IN_ORDER(VD_REG_STATUS, VD_REG_RING_BASE_LO);
IN_ORDER(VD_REG_RING_BASE_LO, VD_REG_RING_BASE_HI);
IN_ORDER(VD_REG_RING_BASE_HI, VD_REG_RING_LOG2);
IN_ORDER(VD_REG_RING_LOG2, VD_REG_DOORBELL);
IN_ORDER(VD_REG_DOORBELL, VD_REG_CONSUMER);
IN_ORDER(VD_REG_CONSUMER, VD_REG_INT_STATUS);
IN_ORDER(VD_REG_INT_STATUS, VD_REG_INT_ENABLE);
IN_ORDER(VD_REG_INT_ENABLE, VD_REG_COAL_COUNT);
IN_ORDER(VD_REG_COAL_COUNT, VD_REG_COAL_TIMER);
IN_ORDER(VD_REG_COAL_TIMER, VD_REG_WDOG_CYCLES);
IN_ORDER(VD_REG_WDOG_CYCLES, VD_REG_CNT_BUSY);
IN_ORDER(VD_REG_CNT_BUSY, VD_REG_CNT_ROW_AR);
IN_ORDER(VD_REG_CNT_ROW_AR, VD_REG_CNT_ROW_BEATS);
IN_ORDER(VD_REG_CNT_ROW_BEATS, VD_REG_CNT_MERGES);
IN_ORDER(VD_REG_CNT_MERGES, VD_REG_CNT_BAGS);
IN_ORDER(VD_REG_CNT_BAGS, VD_REG_CNT_JOBS);
IN_ORDER(VD_REG_CNT_JOBS, VD_REG_CNT_ITEMS);
IN_ORDER(VD_REG_CNT_ITEMS, VD_REG_CNT_ROW_HOLD);
IN_ORDER(VD_REG_CNT_ROW_HOLD, VD_REG_CNT_CACHE_HIT);
IN_ORDER(VD_REG_CNT_CACHE_HIT, VD_REG_CNT_CACHE_MISS);
IN_ORDER(VD_REG_CNT_CACHE_MISS, VD_REG_CNT_CACHE_FILL);
IN_ORDER(VD_REG_CNT_CACHE_FILL, VD_REG_CNT_CACHE_EVICT);
IN_ORDER(VD_REG_CNT_CACHE_EVICT, VD_REG_CNT_CACHE_FLUSH);
IN_ORDER(VD_REG_CNT_CACHE_FLUSH, VD_REG_CNT_TILE_STALL);
IN_ORDER(VD_REG_CNT_TILE_STALL, VD_REG_CNT_SAMPLES);
IN_ORDER(VD_REG_CNT_SAMPLES, VD_REG_ERR_BAD_LEN);
IN_ORDER(VD_REG_ERR_BAD_LEN, VD_REG_ERR_BAD_OFFSETS);
IN_ORDER(VD_REG_ERR_BAD_OFFSETS, VD_REG_ERR_BAD_TABLE);
IN_ORDER(VD_REG_ERR_BAD_TABLE, VD_REG_ERR_RANGE);
IN_ORDER(VD_REG_ERR_RANGE, VD_REG_ERR_FETCH);
IN_ORDER(VD_REG_ERR_FETCH, VD_REG_ERR_ROW);
IN_ORDER(VD_REG_ERR_ROW, VD_REG_ERR_TIMEOUT);
IN_ORDER(VD_REG_ERR_TIMEOUT, VD_REG_ERR_BAD_DESC);
IN_ORDER(VD_REG_ERR_BAD_DESC, VD_REG_ERR_DESC_FETCH);
IN_ORDER(VD_REG_ERR_DESC_FETCH, VD_REG_ERR_WRITE);
IN_ORDER(VD_REG_ERR_WRITE, VD_REG_ERR_SAT);
IN_ORDER(VD_REG_ERR_SAT, VD_REG_ERR_RECORD);
IN_ORDER(VD_REG_ERR_RECORD, VD_REG_ERR_INTER_SAT);
IN_ORDER(VD_REG_ERR_INTER_SAT, VD_REG_ERR_QPARAM);
IN_ORDER(VD_REG_ERR_QPARAM, VD_REG_CNT_DQ_CLAMP);
IN_ORDER(VD_REG_CNT_DQ_CLAMP, VD_REG_ERR_BAD_IDS);
IN_ORDER(VD_REG_ERR_BAD_IDS, VD_REG_CNT_ROW1_AR);
IN_ORDER(VD_REG_CNT_ROW1_AR, VD_REG_CNT_ROW1_BEATS);
IN_ORDER(VD_REG_CNT_ROW1_BEATS, VD_REG_CNT_ROW1_HOLD);
IN_ORDER(VD_REG_CNT_ROW1_HOLD, VD_REG_CONFIG2);
IN_ORDER(VD_REG_CONFIG2, 0x1000u);
_Static_assert(VD_REG_ERR_INTER_SAT == VD_REG_ERR_RECORD + 4u, "ERR_INTER_SAT does not follow ERR_RECORD");
_Static_assert(VD_REG_ERR_QPARAM == VD_REG_ERR_INTER_SAT + 4u, "ERR_QPARAM does not follow ERR_INTER_SAT");
_Static_assert(VD_REG_CNT_DQ_CLAMP == VD_REG_ERR_QPARAM + 4u, "CNT_DQ_CLAMP does not follow ERR_QPARAM");
_Static_assert(VD_REG_ERR_BAD_IDS == VD_REG_CNT_DQ_CLAMP + 4u, "ERR_BAD_IDS does not follow CNT_DQ_CLAMP");
_Static_assert(VD_REG_CNT_ROW1_AR == VD_REG_ERR_BAD_IDS + 4u, "CNT_ROW1_AR does not follow ERR_BAD_IDS");
_Static_assert(VD_REG_CNT_ROW1_BEATS == VD_REG_CNT_ROW1_AR + 4u, "CNT_ROW1_BEATS does not follow CNT_ROW1_AR");
_Static_assert(VD_REG_CNT_ROW1_HOLD == VD_REG_CNT_ROW1_BEATS + 4u, "CNT_ROW1_HOLD does not follow CNT_ROW1_BEATS");
_Static_assert(VD_REG_CONFIG2 == VD_REG_CNT_ROW1_HOLD + 4u, "CONFIG2 does not follow CNT_ROW1_HOLD");

/* REGISTER FIELDS */
CHECK_FIELD(VD_CONFIG0_NUM_READS);
CHECK_FIELD(VD_CONFIG0_NUM_SLOTS);
_Static_assert(DISJOINT3(VD_CONFIG0_NUM_READS_MASK, VD_CONFIG0_NUM_SLOTS_MASK, 0u), "CONFIG0 fields overlap");

CHECK_FIELD(VD_CONFIG1_CACHE_KB);
CHECK_FIELD(VD_CONFIG1_TILE_DIM);
CHECK_FIELD(VD_CONFIG1_MAX_FANOUT);
_Static_assert(DISJOINT3(VD_CONFIG1_CACHE_KB_MASK, VD_CONFIG1_TILE_DIM_MASK, VD_CONFIG1_MAX_FANOUT_MASK),
               "CONFIG1 fields overlap");

CHECK_FIELD(VD_VERSION_PATCH);
CHECK_FIELD(VD_VERSION_MINOR);
CHECK_FIELD(VD_VERSION_MAJOR);
_Static_assert(DISJOINT3(VD_VERSION_PATCH_MASK, VD_VERSION_MINOR_MASK, VD_VERSION_MAJOR_MASK),
               "VERSION fields overlap");
_Static_assert(VD_FIELD_GET(VD_VERSION_VALUE, VD_VERSION_MAJOR) == 1u, "VERSION major is not 1");
_Static_assert(VD_FIELD_GET(VD_VERSION_VALUE, VD_VERSION_MINOR) == 3u, "VERSION minor is not 3");

CHECK_FIELD(VD_CONFIG2_ROW_PORTS);
_Static_assert((VD_CONFIG2_ROW_PORTS_MASK >> VD_CONFIG2_ROW_PORTS_SHIFT) >= 2u, "CONFIG2 ROW_PORTS too narrow");

CHECK_FIELD(VD_CONTROL_ENABLE);
CHECK_FIELD(VD_CONTROL_ABORT);
CHECK_FIELD(VD_CONTROL_CLR_COUNTERS);
_Static_assert(DISJOINT3(VD_CONTROL_ENABLE_MASK, VD_CONTROL_ABORT_MASK, VD_CONTROL_CLR_COUNTERS_MASK),
               "CONTROL fields overlap");

CHECK_FIELD(VD_STATUS_BUSY);
CHECK_FIELD(VD_STATUS_ABORTING);
CHECK_FIELD(VD_STATUS_SWEEP);
CHECK_FIELD(VD_STATUS_IDLE);
CHECK_FIELD(VD_STATUS_ENABLED);
_Static_assert(DISJOINT5(VD_STATUS_BUSY_MASK, VD_STATUS_ABORTING_MASK, VD_STATUS_SWEEP_MASK, VD_STATUS_IDLE_MASK,
                         VD_STATUS_ENABLED_MASK),
               "STATUS fields overlap");

_Static_assert(VD_RING_BASE_LO_ADDR_MASK == ~(VD_RING_ALIGN - 1u), "ring base mask does not match its alignment");
CHECK_FIELD(VD_RING_LOG2_LOG2);
_Static_assert(VD_RING_LOG2_MAX <= (VD_RING_LOG2_LOG2_MASK >> VD_RING_LOG2_LOG2_SHIFT), "RING_LOG2 too narrow");
CHECK_FIELD(VD_DOORBELL_INDEX);
CHECK_FIELD(VD_CONSUMER_INDEX);

CHECK_FIELD(VD_INT_JOB_DONE);
CHECK_FIELD(VD_INT_JOB_ERROR);
CHECK_FIELD(VD_INT_ABORT_DONE);
CHECK_FIELD(VD_INT_RECORD_ERR);
_Static_assert(DISJOINT4(VD_INT_JOB_DONE_MASK, VD_INT_JOB_ERROR_MASK, VD_INT_ABORT_DONE_MASK, VD_INT_RECORD_ERR_MASK),
               "interrupt bits overlap");
_Static_assert((VD_INT_JOB_DONE_MASK | VD_INT_JOB_ERROR_MASK | VD_INT_ABORT_DONE_MASK | VD_INT_RECORD_ERR_MASK) ==
                   VD_INT_ALL_MASK,
               "VD_INT_ALL_MASK is not the union of the interrupt bits");
CHECK_FIELD(VD_COAL_COUNT_COUNT);

/* JOB DESCRIPTOR */
#define AT(type, member, offset) \
  _Static_assert(offsetof(struct type, member) == (offset), #type "." #member " is not at " #offset)

_Static_assert(sizeof(struct vd_job_desc) == VD_JD_BYTES, "job descriptor size");
_Static_assert(VD_JD_BYTES == VD_RING_ENTRY_BYTES, "ring entry size");
AT(vd_job_desc, control, VD_JD_CONTROL);
AT(vd_job_desc, samples, VD_JD_SAMPLES);
AT(vd_job_desc, features, VD_JD_FEATURES);
AT(vd_job_desc, tables, VD_JD_TABLES);
AT(vd_job_desc, proj_cols, VD_JD_PROJ_COLS);
AT(vd_job_desc, stride, VD_JD_STRIDE);
AT(vd_job_desc, table_addr, VD_JD_TABLE_ADDR);
AT(vd_job_desc, fmap_addr, VD_JD_FMAP_ADDR);
AT(vd_job_desc, offsets_addr, VD_JD_OFFSETS_ADDR);
AT(vd_job_desc, ids_addr, VD_JD_IDS_ADDR);
AT(vd_job_desc, weights_addr, VD_JD_WEIGHTS_ADDR);
AT(vd_job_desc, num_ids, VD_JD_NUM_IDS);
AT(vd_job_desc, id_bytes, VD_JD_ID_BYTES);
AT(vd_job_desc, emb_addr, VD_JD_EMB_ADDR);
AT(vd_job_desc, status_addr, VD_JD_STATUS_ADDR);
AT(vd_job_desc, record_addr, VD_JD_RECORD_ADDR);
AT(vd_job_desc, dense_addr, VD_JD_DENSE_ADDR);
AT(vd_job_desc, inter_addr, VD_JD_INTER_ADDR);
AT(vd_job_desc, proj_addr, VD_JD_PROJ_ADDR);
AT(vd_job_desc, inter_mult, VD_JD_INTER_MULT);
AT(vd_job_desc, inter_shift, VD_JD_INTER_SHIFT);
AT(vd_job_desc, reserved_75, 0x75u);
AT(vd_job_desc, tag, VD_JD_TAG);
AT(vd_job_desc, row1_offset, VD_JD_ROW1_OFFSET);
_Static_assert(VD_JD_ROW1_OFFSET == 0x7Cu, "row1_offset is not the reserved word of release 1.2");
_Static_assert(VD_JD_ROW1_OFFSET + sizeof(uint32_t) == VD_JD_BYTES, "row1_offset is not the last word");
_Static_assert(VD_JD_ROW1_OFFSET_UNIT == 4096u, "row1_offset is not in 4 KB units");

CHECK_FIELD(VD_JD_CONTROL_INTERACT);
CHECK_FIELD(VD_JD_CONTROL_PROJECT);
CHECK_FIELD(VD_JD_CONTROL_INTER_INT32);
CHECK_FIELD(VD_JD_CONTROL_KEEP_CACHE);
CHECK_FIELD(VD_JD_CONTROL_GRAM_DIAG);
CHECK_FIELD(VD_JD_CONTROL_PACKED_IDS);
_Static_assert(DISJOINT6(VD_JD_CONTROL_INTERACT_MASK, VD_JD_CONTROL_PROJECT_MASK, VD_JD_CONTROL_INTER_INT32_MASK,
                         VD_JD_CONTROL_KEEP_CACHE_MASK, VD_JD_CONTROL_GRAM_DIAG_MASK, VD_JD_CONTROL_PACKED_IDS_MASK),
               "descriptor control bits overlap");
_Static_assert((VD_JD_CONTROL_INTERACT_MASK | VD_JD_CONTROL_PROJECT_MASK | VD_JD_CONTROL_INTER_INT32_MASK |
                VD_JD_CONTROL_KEEP_CACHE_MASK | VD_JD_CONTROL_GRAM_DIAG_MASK | VD_JD_CONTROL_PACKED_IDS_MASK) ==
                   VD_JD_CONTROL_DEFINED_MASK,
               "descriptor control defined mask");

/* FEATURE MAP ENTRY */
CHECK_FIELD(VD_FMAP_TABLE);
CHECK_FIELD(VD_FMAP_BEATS);
CHECK_FIELD(VD_FMAP_ELEMS);
CHECK_FIELD(VD_FMAP_RESERVED);
CHECK_FIELD(VD_FMAP_OFFSET);
_Static_assert((VD_FMAP_TABLE_MASK & VD_FMAP_BEATS_MASK) == 0u && (VD_FMAP_TABLE_MASK & VD_FMAP_ELEMS_MASK) == 0u &&
                   (VD_FMAP_TABLE_MASK & VD_FMAP_RESERVED_MASK) == 0u &&
                   (VD_FMAP_TABLE_MASK & VD_FMAP_OFFSET_MASK) == 0u &&
                   (VD_FMAP_BEATS_MASK & VD_FMAP_ELEMS_MASK) == 0u &&
                   (VD_FMAP_BEATS_MASK & VD_FMAP_RESERVED_MASK) == 0u &&
                   (VD_FMAP_BEATS_MASK & VD_FMAP_OFFSET_MASK) == 0u &&
                   (VD_FMAP_ELEMS_MASK & VD_FMAP_RESERVED_MASK) == 0u &&
                   (VD_FMAP_ELEMS_MASK & VD_FMAP_OFFSET_MASK) == 0u &&
                   (VD_FMAP_RESERVED_MASK & VD_FMAP_OFFSET_MASK) == 0u,
               "feature map fields overlap");
_Static_assert((VD_FMAP_TABLE_MASK | VD_FMAP_BEATS_MASK | VD_FMAP_ELEMS_MASK | VD_FMAP_RESERVED_MASK |
                VD_FMAP_OFFSET_MASK) == ~0ull,
               "feature map fields leave a gap");
_Static_assert(VD_MAX_ROW_ELEMS <= (VD_FMAP_ELEMS_MASK >> VD_FMAP_ELEMS_SHIFT), "elems field too narrow");
_Static_assert(VD_FMAP_BYTES == sizeof(unsigned long long), "feature map entry size");

/* TABLE DESCRIPTOR */
_Static_assert(sizeof(struct vd_table_desc) == VD_TD_BYTES, "table descriptor size");
AT(vd_table_desc, base, VD_TD_BASE);
AT(vd_table_desc, rows, VD_TD_ROWS);
AT(vd_table_desc, seed, VD_TD_SEED);
AT(vd_table_desc, mult, VD_TD_MULT);
AT(vd_table_desc, shift, VD_TD_SHIFT);
AT(vd_table_desc, format, VD_TD_FORMAT);
AT(vd_table_desc, pooling, VD_TD_POOLING);
AT(vd_table_desc, dequant, VD_TD_DEQUANT);

CHECK_FIELD(VD_TD_FORMAT_BEATS);
CHECK_FIELD(VD_TD_FORMAT_HASHED);
CHECK_FIELD(VD_TD_FORMAT_POLICY);
CHECK_FIELD(VD_TD_FORMAT_RESERVED);
_Static_assert(DISJOINT4(VD_TD_FORMAT_BEATS_MASK, VD_TD_FORMAT_HASHED_MASK, VD_TD_FORMAT_POLICY_MASK,
                         VD_TD_FORMAT_RESERVED_MASK),
               "table format fields overlap");
_Static_assert((VD_TD_FORMAT_BEATS_MASK | VD_TD_FORMAT_HASHED_MASK | VD_TD_FORMAT_POLICY_MASK |
                VD_TD_FORMAT_RESERVED_MASK) == 0xFFu,
               "table format fields leave a gap");
CHECK_FIELD(VD_TD_POOLING_MODE);
CHECK_FIELD(VD_TD_POOLING_FORMAT);
CHECK_FIELD(VD_TD_POOLING_CACHE_MASK);
_Static_assert(DISJOINT3(VD_TD_POOLING_MODE_MASK, VD_TD_POOLING_FORMAT_MASK, VD_TD_POOLING_CACHE_MASK_MASK),
               "table pooling fields overlap");
_Static_assert((VD_TD_POOLING_MODE_MASK | VD_TD_POOLING_FORMAT_MASK | VD_TD_POOLING_CACHE_MASK_MASK) == 0xFFu,
               "table pooling fields leave a gap");
CHECK_FIELD(VD_TD_DEQUANT_FRAC);
CHECK_FIELD(VD_TD_DEQUANT_PLACE);
CHECK_FIELD(VD_TD_DEQUANT_RESERVED);
_Static_assert(DISJOINT3(VD_TD_DEQUANT_FRAC_MASK, VD_TD_DEQUANT_PLACE_MASK, VD_TD_DEQUANT_RESERVED_MASK),
               "table dequantization fields overlap");
_Static_assert((VD_TD_DEQUANT_FRAC_MASK | VD_TD_DEQUANT_PLACE_MASK | VD_TD_DEQUANT_RESERVED_MASK) == 0xFFu,
               "table dequantization fields leave a gap");
_Static_assert(VD_FORMAT_INT4_ROWWISE <= (VD_TD_POOLING_FORMAT_MASK >> VD_TD_POOLING_FORMAT_SHIFT),
               "format field too narrow");
_Static_assert(VD_TD_FRAC_MAX <= (VD_TD_DEQUANT_FRAC_MASK >> VD_TD_DEQUANT_FRAC_SHIFT), "frac field too narrow");
_Static_assert(VD_PLACE_STRIPED <= (VD_TD_DEQUANT_PLACE_MASK >> VD_TD_DEQUANT_PLACE_SHIFT), "place field too narrow");
_Static_assert(VD_PLACE_PORT0 == 0u, "a release 1.2 descriptor does not place its table on port 0");
_Static_assert(VD_MAX_INT4_ROW_BEATS * 2u * VD_ROW_BEAT_BYTES == VD_MAX_ROW_ELEMS, "INT4 rows do not fill a slot");
_Static_assert(VD_MODE_MAX <= (VD_TD_POOLING_MODE_MASK >> VD_TD_POOLING_MODE_SHIFT), "mode field too narrow");
_Static_assert(VD_POLICY_ERROR <= (VD_TD_FORMAT_POLICY_MASK >> VD_TD_FORMAT_POLICY_SHIFT), "policy field too narrow");
_Static_assert(VD_MAX_ROW_BEATS <= (VD_TD_FORMAT_BEATS_MASK >> VD_TD_FORMAT_BEATS_SHIFT), "beats field too narrow");

/* STATUS WORD */
CHECK_FIELD(VD_SW_BAD_LEN);
CHECK_FIELD(VD_SW_BAD_OFFSETS);
CHECK_FIELD(VD_SW_BAD_TABLE);
CHECK_FIELD(VD_SW_RANGE);
CHECK_FIELD(VD_SW_FETCH);
CHECK_FIELD(VD_SW_ROW_ERR);
CHECK_FIELD(VD_SW_ROW_TIMEOUT);
CHECK_FIELD(VD_SW_ROW_QPARAM);
CHECK_FIELD(VD_SW_BAD_IDS);
CHECK_FIELD(VD_SW_RESERVED);
CHECK_FIELD(VD_SW_SAT);
#define SW_CAUSES                                                                                           \
  (WIDE(VD_SW_BAD_LEN_MASK) + WIDE(VD_SW_BAD_OFFSETS_MASK) + WIDE(VD_SW_BAD_TABLE_MASK) + WIDE(VD_SW_RANGE_MASK) + \
   WIDE(VD_SW_FETCH_MASK) + WIDE(VD_SW_ROW_ERR_MASK) + WIDE(VD_SW_ROW_TIMEOUT_MASK) + WIDE(VD_SW_ROW_QPARAM_MASK) + \
   WIDE(VD_SW_BAD_IDS_MASK))
_Static_assert(SW_CAUSES == VD_SW_CAUSE_MASK, "cause bits overlap or differ from the cause mask");
_Static_assert(DISJOINT3(VD_SW_CAUSE_MASK, VD_SW_RESERVED_MASK, VD_SW_SAT_MASK), "status word fields overlap");
_Static_assert((VD_SW_CAUSE_MASK | VD_SW_RESERVED_MASK | VD_SW_SAT_MASK) == 0xFFFFFFFFu,
               "status word fields leave a gap");

/* STATUS RECORD */
_Static_assert(sizeof(struct vd_status_record) == VD_SR_BYTES, "status record size");
AT(vd_status_record, tag, VD_SR_TAG);
AT(vd_status_record, result, VD_SR_RESULT);
AT(vd_status_record, bags, VD_SR_BAGS);
AT(vd_status_record, bad_bags, VD_SR_BAD_BAGS);
AT(vd_status_record, sat, VD_SR_SAT);
AT(vd_status_record, cycles, VD_SR_CYCLES);
AT(vd_status_record, ring_index, VD_SR_RING_INDEX);
AT(vd_status_record, reserved, VD_SR_RESERVED);
CHECK_FIELD(VD_SR_RESULT_CODE);
CHECK_FIELD(VD_SR_RING_INDEX_INDEX);
_Static_assert(VD_RESULT_ABORTED <= (VD_SR_RESULT_CODE_MASK >> VD_SR_RESULT_CODE_SHIFT), "result field too narrow");
CHECK_FIELD(VD_SR_RESULT_PROJ_ERR);
_Static_assert((VD_SR_RESULT_CODE_MASK & VD_SR_RESULT_PROJ_ERR_MASK) == 0u, "result fields overlap");

/* INTERACTION STATUS WORD */
CHECK_FIELD(VD_ISW_FETCH);
CHECK_FIELD(VD_ISW_PROJ_ERR);
CHECK_FIELD(VD_ISW_SAT);
_Static_assert(DISJOINT4(VD_ISW_FETCH_MASK, VD_ISW_PROJ_ERR_MASK, VD_ISW_SAT_MASK, VD_ISW_RESERVED_MASK),
               "interaction status word fields overlap");
_Static_assert((VD_ISW_FETCH_MASK | VD_ISW_PROJ_ERR_MASK | VD_ISW_SAT_MASK | VD_ISW_RESERVED_MASK) == 0xFFFFFFFFu,
               "interaction status word fields leave a gap");
_Static_assert(VD_ISW_BYTES == VD_BUS_BEAT_BYTES, "interaction status word takes one bus beat");
