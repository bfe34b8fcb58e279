// ----------------------------------------------------------------------------
// hfs_regs.h : Heifer-SCL registers and result record layout
// ----------------------------------------------------------------------------

#ifndef HFS_REGS_H
#define HFS_REGS_H

#include <stdint.h>

// ============================================================================
// Register offsets
// ============================================================================

#define HFS_ID                  0x000u
#define HFS_PARAM               0x004u
#define HFS_CTRL                0x008u
#define HFS_JOB_CFG             0x00Cu
#define HFS_STATUS              0x010u
#define HFS_IRQ_STATUS          0x014u
#define HFS_IRQ_ENABLE          0x018u
#define HFS_DESC_PUSH           0x01Cu
#define HFS_CNT_DECODED         0x020u
#define HFS_CNT_DUPLICATE       0x024u
#define HFS_CNT_SKIPPED         0x028u
#define HFS_CNT_INVALID         0x02Cu
#define HFS_CNT_CYCLES          0x030u
#define HFS_RNTI_BASE           0x100u
#define HFS_DESC_BASE           0x200u

#define HFS_RNTI(entry)         (HFS_RNTI_BASE + 4u * (uint32_t)(entry))
#define HFS_DESC(index)         (HFS_DESC_BASE + 4u * (uint32_t)(index))

// ============================================================================
// Block constants
// ============================================================================

#define HFS_ID_VALUE            0x48465343u
#define HFS_QUEUE_DEPTH         48u
#define HFS_CCE_DEPTH           32u
#define HFS_RNTI_ENTRIES        32u
#define HFS_RNTI_LISTS          4u
#define HFS_RNTI_PER_LIST       8u
#define HFS_LLRS_PER_CCE        108u
#define HFS_PAYLOAD_MIN         12u
#define HFS_PAYLOAD_MAX         140u
#define HFS_PBCH_PAYLOAD        32u
#define HFS_PBCH_CCES           8u

// ============================================================================
// Register fields
// ============================================================================
// Masks are in place. HFS_FIELD_GET and HFS_FIELD_PREP take the field name
// without its _MASK or _SHIFT suffix, for example HFS_FIELD_GET(v, STATUS_BUSY).

#define HFS_FIELD_GET(value, field) \
  (((uint32_t)(value) & HFS_##field##_MASK) >> HFS_##field##_SHIFT)
#define HFS_FIELD_PREP(field, value) \
  (((uint32_t)(value) << HFS_##field##_SHIFT) & HFS_##field##_MASK)

// PARAM
#define HFS_PARAM_L_MAX_SHIFT           0u
#define HFS_PARAM_L_MAX_MASK            0x0000000Fu
#define HFS_PARAM_QUEUE_DEPTH_SHIFT     16u
#define HFS_PARAM_QUEUE_DEPTH_MASK      0x003F0000u
#define HFS_PARAM_CCE_DEPTH_SHIFT       24u
#define HFS_PARAM_CCE_DEPTH_MASK        0x3F000000u

// CTRL, one command a write
#define HFS_CTRL_START_SHIFT            0u
#define HFS_CTRL_START_MASK             0x00000001u
#define HFS_CTRL_DISCARD_SHIFT          1u
#define HFS_CTRL_DISCARD_MASK           0x00000002u
#define HFS_CTRL_CLEAR_QUEUE_SHIFT      2u
#define HFS_CTRL_CLEAR_QUEUE_MASK       0x00000004u

// JOB_CFG
#define HFS_JOB_CFG_MODE_SHIFT          0u
#define HFS_JOB_CFG_MODE_MASK           0x00000003u
#define HFS_JOB_CFG_LIST_SIZE_SHIFT     8u
#define HFS_JOB_CFG_LIST_SIZE_MASK      0x00000F00u
#define HFS_JOB_CFG_BUDGET_SHIFT        16u
#define HFS_JOB_CFG_BUDGET_MASK         0x003F0000u

// STATUS
#define HFS_STATUS_BUSY_SHIFT           0u
#define HFS_STATUS_BUSY_MASK            0x00000001u
#define HFS_STATUS_LOADED_SHIFT         1u
#define HFS_STATUS_LOADED_MASK          0x00000002u
#define HFS_STATUS_RECEIVING_SHIFT      2u
#define HFS_STATUS_RECEIVING_MASK       0x00000004u
#define HFS_STATUS_CCE_COUNT_SHIFT      8u
#define HFS_STATUS_CCE_COUNT_MASK       0x00003F00u
#define HFS_STATUS_QUEUE_COUNT_SHIFT    16u
#define HFS_STATUS_QUEUE_COUNT_MASK     0x003F0000u

// IRQ_STATUS (W1C) and IRQ_ENABLE
#define HFS_IRQ_JOB_DONE_SHIFT          0u
#define HFS_IRQ_JOB_DONE_MASK           0x00000001u
#define HFS_IRQ_STREAM_ERR_SHIFT        1u
#define HFS_IRQ_STREAM_ERR_MASK         0x00000002u
#define HFS_IRQ_CONFIG_ERR_SHIFT        2u
#define HFS_IRQ_CONFIG_ERR_MASK         0x00000004u

// DESC_PUSH and DESC[i]
#define HFS_DESC_FIRST_CCE_SHIFT        0u
#define HFS_DESC_FIRST_CCE_MASK         0x0000001Fu
#define HFS_DESC_AGG_LEVEL_SHIFT        8u
#define HFS_DESC_AGG_LEVEL_MASK         0x00001F00u
#define HFS_DESC_PAYLOAD_SHIFT          16u
#define HFS_DESC_PAYLOAD_MASK           0x00FF0000u
#define HFS_DESC_RNTI_LIST_SHIFT        24u
#define HFS_DESC_RNTI_LIST_MASK         0x03000000u

// RNTI[e]
#define HFS_RNTI_VALUE_SHIFT            0u
#define HFS_RNTI_VALUE_MASK             0x0000FFFFu
#define HFS_RNTI_ENABLE_SHIFT           16u
#define HFS_RNTI_ENABLE_MASK            0x00010000u

// Reset values
#define HFS_JOB_CFG_RESET               0x00300100u

// ============================================================================
// Enumerations
// ============================================================================

enum hfs_mode {
  HFS_MODE_PDCCH = 0,
  HFS_MODE_PBCH  = 1
};

enum hfs_record_status {
  HFS_REC_FOUND     = 0,
  HFS_REC_NOT_FOUND = 1,
  HFS_REC_SKIPPED   = 2,
  HFS_REC_INVALID   = 3
};

// ============================================================================
// Result record header
// ============================================================================
// The header is the first 64-bit beat of a record. A FOUND record is followed
// by HFS_PAYLOAD_BEATS(A) beats, payload bit a_i in beat i / 64, bit i % 64.

#define HFS_HDR_GET(header, field) \
  ((uint32_t)(((uint64_t)(header) & HFS_HDR_##field##_MASK) >> HFS_HDR_##field##_SHIFT))

#define HFS_HDR_INDEX_SHIFT             0u
#define HFS_HDR_INDEX_MASK              0x000000000000003FULL
#define HFS_HDR_STATUS_SHIFT            6u
#define HFS_HDR_STATUS_MASK             0x00000000000000C0ULL
#define HFS_HDR_FIRST_MEMBER_SHIFT      8u
#define HFS_HDR_FIRST_MEMBER_MASK       0x0000000000003F00ULL
#define HFS_HDR_RNTI_LIST_SHIFT         14u
#define HFS_HDR_RNTI_LIST_MASK          0x000000000000C000ULL
#define HFS_HDR_RNTI_ENTRY_SHIFT        16u
#define HFS_HDR_RNTI_ENTRY_MASK         0x0000000000070000ULL
#define HFS_HDR_PBCH_SHIFT              19u
#define HFS_HDR_PBCH_MASK               0x0000000000080000ULL
#define HFS_HDR_PAYLOAD_SHIFT           20u
#define HFS_HDR_PAYLOAD_MASK            0x000000000FF00000ULL
#define HFS_HDR_AGG_LEVEL_SHIFT         32u
#define HFS_HDR_AGG_LEVEL_MASK          0x0000001F00000000ULL
#define HFS_HDR_FIRST_CCE_SHIFT         40u
#define HFS_HDR_FIRST_CCE_MASK          0x00001F0000000000ULL
#define HFS_HDR_METRIC_SHIFT            48u
#define HFS_HDR_METRIC_MASK             0xFFFF000000000000ULL

#define HFS_PAYLOAD_BEATS(payload)      (((uint32_t)(payload) + 63u) / 64u)
#define HFS_PAYLOAD_BIT(beats, i) \
  ((uint32_t)(((beats)[(i) / 64u] >> ((i) % 64u)) & 1u))

#endif
