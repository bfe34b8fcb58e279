// ----------------------------------------------------------------------------
// hfs_demod_regs.h : PDCCH demodulator registers and image layout
// ----------------------------------------------------------------------------

#ifndef HFS_DEMOD_REGS_H
#define HFS_DEMOD_REGS_H

#include <stdint.h>

// ============================================================================
// Register offsets
// ============================================================================

#define HFS_DEMOD_ID                    0x000u
#define HFS_DEMOD_PARAM                 0x004u
#define HFS_DEMOD_CTRL                  0x008u
#define HFS_DEMOD_STATUS                0x00Cu
#define HFS_DEMOD_IRQ_STATUS            0x010u
#define HFS_DEMOD_IRQ_ENABLE            0x014u
#define HFS_DEMOD_IMAGE_ID              0x018u
#define HFS_DEMOD_IMAGE_CMD             0x01Cu
#define HFS_DEMOD_MAP_LO                0x020u
#define HFS_DEMOD_MAP_HI                0x024u
#define HFS_DEMOD_CORESET               0x028u
#define HFS_DEMOD_POSITION              0x02Cu
#define HFS_DEMOD_SCRAMBLE              0x030u
#define HFS_DEMOD_DEMOD                 0x034u
#define HFS_DEMOD_FALLBACK              0x038u
#define HFS_DEMOD_NOISE_ENERGY_LO       0x040u
#define HFS_DEMOD_NOISE_ENERGY_HI       0x044u
#define HFS_DEMOD_NOISE_WEIGHT          0x048u
#define HFS_DEMOD_SIGNAL_POWER_LO       0x04Cu
#define HFS_DEMOD_SIGNAL_POWER_HI       0x050u
#define HFS_DEMOD_PILOT_COUNT           0x054u
#define HFS_DEMOD_GAIN                  0x058u

// ============================================================================
// Block constants
// ============================================================================

#define HFS_DEMOD_ID_VALUE              0x4846444Du
#define HFS_DEMOD_QUEUE_DEPTH           8u
#define HFS_DEMOD_ANTENNAS              4u
#define HFS_DEMOD_CCE_DEPTH             32u
#define HFS_DEMOD_GROUPS                45u
#define HFS_DEMOD_RBS_PER_GROUP         6u
#define HFS_DEMOD_SHIFT_MAX                     1007u
#define HFS_DEMOD_LLRS_PER_CCE          108u
#define HFS_DEMOD_LLRS_PER_BEAT         8u
#define HFS_DEMOD_LLR_BITS              6u

// ============================================================================
// Register fields
// ============================================================================
// Masks are in place. HFS_DEMOD_FIELD_GET and HFS_DEMOD_FIELD_PREP take the
// field name without its _MASK or _SHIFT suffix, for example
// HFS_DEMOD_FIELD_GET(v, STATUS_READY).

#define HFS_DEMOD_FIELD_GET(value, field) \
  (((uint32_t)(value) & HFS_DEMOD_##field##_MASK) >> HFS_DEMOD_##field##_SHIFT)
#define HFS_DEMOD_FIELD_PREP(field, value) \
  (((uint32_t)(value) << HFS_DEMOD_##field##_SHIFT) & HFS_DEMOD_##field##_MASK)

// PARAM
#define HFS_DEMOD_PARAM_QUEUE_DEPTH_SHIFT         0u
#define HFS_DEMOD_PARAM_QUEUE_DEPTH_MASK          0x0000000Fu
#define HFS_DEMOD_PARAM_ANTENNAS_SHIFT            8u
#define HFS_DEMOD_PARAM_ANTENNAS_MASK             0x00000700u
#define HFS_DEMOD_PARAM_CCE_DEPTH_SHIFT           16u
#define HFS_DEMOD_PARAM_CCE_DEPTH_MASK            0x003F0000u

// CTRL, one command a write
#define HFS_DEMOD_CTRL_START_SHIFT                0u
#define HFS_DEMOD_CTRL_START_MASK                 0x00000001u
#define HFS_DEMOD_CTRL_ABORT_SHIFT                1u
#define HFS_DEMOD_CTRL_ABORT_MASK                 0x00000002u

// STATUS
#define HFS_DEMOD_STATUS_LOADING_SHIFT            0u
#define HFS_DEMOD_STATUS_LOADING_MASK             0x00000001u
#define HFS_DEMOD_STATUS_READY_SHIFT              1u
#define HFS_DEMOD_STATUS_READY_MASK               0x00000002u
#define HFS_DEMOD_STATUS_IMAGING_SHIFT            2u
#define HFS_DEMOD_STATUS_IMAGING_MASK             0x00000004u
#define HFS_DEMOD_STATUS_DRAINING_SHIFT           3u
#define HFS_DEMOD_STATUS_DRAINING_MASK            0x00000008u
#define HFS_DEMOD_STATUS_QUEUE_COUNT_SHIFT        8u
#define HFS_DEMOD_STATUS_QUEUE_COUNT_MASK         0x00000F00u
#define HFS_DEMOD_STATUS_CCE_COUNT_SHIFT          16u
#define HFS_DEMOD_STATUS_CCE_COUNT_MASK           0x003F0000u

// IRQ_STATUS (W1C) and IRQ_ENABLE
#define HFS_DEMOD_IRQ_LOAD_DONE_SHIFT             0u
#define HFS_DEMOD_IRQ_LOAD_DONE_MASK              0x00000001u
#define HFS_DEMOD_IRQ_IMAGE_DONE_SHIFT            1u
#define HFS_DEMOD_IRQ_IMAGE_DONE_MASK             0x00000002u
#define HFS_DEMOD_IRQ_CONFIG_ERROR_SHIFT          2u
#define HFS_DEMOD_IRQ_CONFIG_ERROR_MASK           0x00000004u
#define HFS_DEMOD_IRQ_LENGTH_ERROR_SHIFT          3u
#define HFS_DEMOD_IRQ_LENGTH_ERROR_MASK           0x00000008u
#define HFS_DEMOD_IRQ_IMAGE_ERROR_SHIFT           4u
#define HFS_DEMOD_IRQ_IMAGE_ERROR_MASK            0x00000010u
#define HFS_DEMOD_IRQ_NOISE_ZERO_SHIFT            5u
#define HFS_DEMOD_IRQ_NOISE_ZERO_MASK             0x00000020u
#define HFS_DEMOD_IRQ_NOISE_FALLBACK_SHIFT        6u
#define HFS_DEMOD_IRQ_NOISE_FALLBACK_MASK         0x00000040u
#define HFS_DEMOD_IRQ_ALL_MASK                    0x0000007Fu

// IMAGE_ID
#define HFS_DEMOD_IMAGE_ID_N_ID_SHIFT             0u
#define HFS_DEMOD_IMAGE_ID_N_ID_MASK              0x0000FFFFu

// IMAGE_CMD
#define HFS_DEMOD_IMAGE_CMD_LEVEL_SHIFT           0u
#define HFS_DEMOD_IMAGE_CMD_LEVEL_MASK            0x0000001Fu
#define HFS_DEMOD_IMAGE_CMD_RNTI_SHIFT            16u
#define HFS_DEMOD_IMAGE_CMD_RNTI_MASK             0xFFFF0000u

// MAP_HI, groups 32 to 44
#define HFS_DEMOD_MAP_HI_GROUPS_SHIFT             0u
#define HFS_DEMOD_MAP_HI_GROUPS_MASK              0x00001FFFu

// CORESET
#define HFS_DEMOD_CORESET_DURATION_SHIFT          0u
#define HFS_DEMOD_CORESET_DURATION_MASK           0x00000003u
#define HFS_DEMOD_CORESET_FIRST_SYMBOL_SHIFT      4u
#define HFS_DEMOD_CORESET_FIRST_SYMBOL_MASK       0x000000F0u
#define HFS_DEMOD_CORESET_EXTENDED_CP_SHIFT       8u
#define HFS_DEMOD_CORESET_EXTENDED_CP_MASK        0x00000100u
#define HFS_DEMOD_CORESET_INTERLEAVED_SHIFT       12u
#define HFS_DEMOD_CORESET_INTERLEAVED_MASK        0x00001000u
#define HFS_DEMOD_CORESET_BUNDLE_SIZE_SHIFT       16u
#define HFS_DEMOD_CORESET_BUNDLE_SIZE_MASK        0x00070000u
#define HFS_DEMOD_CORESET_INTERLEAVER_SIZE_SHIFT  20u
#define HFS_DEMOD_CORESET_INTERLEAVER_SIZE_MASK   0x00700000u
#define HFS_DEMOD_CORESET_PRECODER_ALL_SHIFT      24u
#define HFS_DEMOD_CORESET_PRECODER_ALL_MASK       0x01000000u
#define HFS_DEMOD_CORESET_ANTENNAS_SHIFT          28u
#define HFS_DEMOD_CORESET_ANTENNAS_MASK           0x70000000u

// POSITION
#define HFS_DEMOD_POSITION_CRB_OFFSET_SHIFT       0u
#define HFS_DEMOD_POSITION_CRB_OFFSET_MASK        0x000001FFu
#define HFS_DEMOD_POSITION_SLOT_SHIFT             16u
#define HFS_DEMOD_POSITION_SLOT_MASK              0x03FF0000u

// SCRAMBLE
#define HFS_DEMOD_SCRAMBLE_DMRS_ID_SHIFT          0u
#define HFS_DEMOD_SCRAMBLE_DMRS_ID_MASK           0x0000FFFFu
#define HFS_DEMOD_SCRAMBLE_SHIFT_SHIFT            16u
#define HFS_DEMOD_SCRAMBLE_SHIFT_MASK             0x03FF0000u

// DEMOD
#define HFS_DEMOD_DEMOD_WINDOW_SHIFT              0u
#define HFS_DEMOD_DEMOD_WINDOW_MASK               0x00000007u
#define HFS_DEMOD_DEMOD_LLR_SCALE_SHIFT           8u
#define HFS_DEMOD_DEMOD_LLR_SCALE_MASK            0x0000FF00u

// Measurements, high words of the 48-bit values
#define HFS_DEMOD_HIGH_WORD_SHIFT                 0u
#define HFS_DEMOD_HIGH_WORD_MASK                  0x0000FFFFu
#define HFS_DEMOD_NOISE_WEIGHT_SHIFT              0u
#define HFS_DEMOD_NOISE_WEIGHT_MASK               0x00FFFFFFu
#define HFS_DEMOD_PILOT_COUNT_SHIFT               0u
#define HFS_DEMOD_PILOT_COUNT_MASK                0x00000FFFu

// GAIN, the shift is seven bits of two's complement
#define HFS_DEMOD_GAIN_MANTISSA_SHIFT             0u
#define HFS_DEMOD_GAIN_MANTISSA_MASK              0x0000FFFFu
#define HFS_DEMOD_GAIN_SHIFT_SHIFT                16u
#define HFS_DEMOD_GAIN_SHIFT_MASK                 0x007F0000u

#define HFS_DEMOD_GAIN_SHIFT_VALUE(gain) \
  ((int32_t)(HFS_DEMOD_FIELD_GET(gain, GAIN_SHIFT) ^ 0x40u) - 0x40)

// Reset values
#define HFS_DEMOD_CORESET_RESET                   0x10260001u
#define HFS_DEMOD_DEMOD_RESET                     0x00001001u

// ============================================================================
// Image layout
// ============================================================================
// An image of n_cce CCEs is HFS_DEMOD_IMAGE_BEATS(n_cce) beats of eight
// 6-bit LLRs, LLR m of a beat in bits 6m+5:6m.

#define HFS_DEMOD_IMAGE_BEATS(n_cce) \
  ((HFS_DEMOD_LLRS_PER_CCE * (uint32_t)(n_cce) + 7u) / 8u)

#endif
