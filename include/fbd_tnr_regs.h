#ifndef FBD_TNR_REGS_H
#define FBD_TNR_REGS_H

#include <stdint.h>

/* registers, byte offsets from the block's base */
#define FBD_TNR_CTRL 0x000u
#define FBD_TNR_STATUS 0x004u
#define FBD_TNR_IRQ_ENABLE 0x008u
#define FBD_TNR_FRAME_COUNT 0x00cu
#define FBD_TNR_READ_ERROR_ADDRESS 0x010u
#define FBD_TNR_WRITE_ERROR_ADDRESS 0x014u
#define FBD_TNR_PARAMS 0x018u
#define FBD_TNR_WIDTH 0x020u
#define FBD_TNR_HEIGHT 0x024u
#define FBD_TNR_OUTPUT_DELAY 0x028u
#define FBD_TNR_PENALTY 0x02cu
#define FBD_TNR_BLEND_SHIFT 0x030u
#define FBD_TNR_REF_BASE0 0x040u
#define FBD_TNR_REF_BASE1 0x044u
#define FBD_TNR_REF_PITCH 0x048u
#define FBD_TNR_MV_BASE0 0x050u
#define FBD_TNR_MV_BASE1 0x054u
#define FBD_TNR_MV_PITCH 0x058u
#define FBD_TNR_LUMA_WEIGHT(entry) (0x100u + (entry) * 4u)
#define FBD_TNR_CHROMA_WEIGHT(entry) (0x180u + (entry) * 4u)
#define FBD_TNR_SAD_FACTOR(entry) (0x200u + (entry) * 4u)
#define FBD_TNR_TABLE_ENTRIES 32u

/* CTRL bits */
#define FBD_TNR_CTRL_ENABLE (1u << 0)
#define FBD_TNR_CTRL_SOFT_RESET (1u << 1)
#define FBD_TNR_CTRL_MASK 0x00000003u

/* STATUS bits, 6:0 sticky and cleared by writing 1, the rest read-only */
#define FBD_TNR_STATUS_FRAME_DONE (1u << 0)
#define FBD_TNR_STATUS_LATE_LINE (1u << 1)
#define FBD_TNR_STATUS_LINE_ERROR (1u << 2)
#define FBD_TNR_STATUS_FRAME_ERROR (1u << 3)
#define FBD_TNR_STATUS_READ_ERROR (1u << 4)
#define FBD_TNR_STATUS_WRITE_ERROR (1u << 5)
#define FBD_TNR_STATUS_CONFIG_ERROR (1u << 6)
#define FBD_TNR_STATUS_STICKY_MASK 0x0000007fu
#define FBD_TNR_STATUS_BUSY (1u << 8)
#define FBD_TNR_STATUS_RESET_ACTIVE (1u << 9)
#define FBD_TNR_STATUS_REFERENCE_VALID (1u << 10)

/* IRQ_ENABLE takes the sticky STATUS bits */
#define FBD_TNR_IRQ_ENABLE_MASK 0x0000007fu

/* PARAMS fields */
#define FBD_TNR_PARAMS_MAX_LINE(v) ((v) & 0xffffu)
#define FBD_TNR_PARAMS_RANGE_Y(v) (((v) >> 16) & 0xffu)
#define FBD_TNR_PARAMS_RANGE_X(v) (((v) >> 24) & 0xffu)

/* frame size: WIDTH a multiple of 8 from 64 to MAX_LINE, HEIGHT a multiple of 4 from 16 to 8192 */
#define FBD_TNR_SIZE_MASK 0x00003fffu
#define FBD_TNR_WIDTH_MIN 64u
#define FBD_TNR_WIDTH_ALIGN 8u
#define FBD_TNR_HEIGHT_MIN 16u
#define FBD_TNR_HEIGHT_MAX 8192u
#define FBD_TNR_HEIGHT_ALIGN 4u

/* OUTPUT_DELAY in cycles */
#define FBD_TNR_OUTPUT_DELAY_MASK 0x00ffffffu

/* PENALTY fields, one byte per candidate kind */
#define FBD_TNR_PENALTY_ZERO(v) ((uint32_t)(v) & 0xffu)
#define FBD_TNR_PENALTY_TEMPORAL(v) (((uint32_t)(v) & 0xffu) << 8)
#define FBD_TNR_PENALTY_SPATIAL(v) (((uint32_t)(v) & 0xffu) << 16)
#define FBD_TNR_PENALTY_UPDATE(v) (((uint32_t)(v) & 0xffu) << 24)

/* BLEND_SHIFT fields */
#define FBD_TNR_BLEND_SHIFT_SAD(v) ((uint32_t)(v) & 0xfu)
#define FBD_TNR_BLEND_SHIFT_ACTIVITY(v) (((uint32_t)(v) & 0xfu) << 8)
#define FBD_TNR_BLEND_SHIFT_MASK 0x00000f0fu

/* buffer bases and pitches are multiples of 256 bytes */
#define FBD_TNR_ADDRESS_MASK 0xffffff00u
#define FBD_TNR_ADDRESS_ALIGN 256u

/* table entries, 64 takes the reference and 0 keeps the current sample */
#define FBD_TNR_WEIGHT_MASK 0x0000007fu
#define FBD_TNR_WEIGHT_ONE 64u

/* the motion field holds one vector per block of 8 x 4 pixels, x in bits 7:0 and y in 15:8 */
#define FBD_TNR_VECTOR_X(v) ((int8_t)((v) & 0xffu))
#define FBD_TNR_VECTOR_Y(v) ((int8_t)(((v) >> 8) & 0xffu))

#endif
