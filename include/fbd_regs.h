#ifndef FBD_REGS_H
#define FBD_REGS_H

#include <stdint.h>

/* host address map, byte offsets from the block's base */
#define FBD_CSR_BASE 0x00000u
#define FBD_IMEM_BASE 0x10000u
#define FBD_IMEM_BYTES 0x08000u
#define FBD_DMEM_BASE 0x20000u
#define FBD_DMEM_BYTES 0x20000u
#define FBD_TAS_BASE 0x40000u
#define FBD_FAA_BASE 0x41000u
#define FBD_SYNC_BYTES 0x01000u
#define FBD_GAMMA_BASE 0x50000u
#define FBD_GAMMA_BYTES 0x00800u

/* control registers */
#define FBD_ID 0x000u
#define FBD_PARAMS 0x004u
#define FBD_CTRL 0x008u
#define FBD_STATUS 0x00cu
#define FBD_START_PC 0x010u
#define FBD_PC 0x014u
#define FBD_CAUSE 0x018u
#define FBD_ERROR_PC 0x01cu
#define FBD_CYCLE_LO 0x020u
#define FBD_CYCLE_HI 0x024u
#define FBD_LINE_CYCLES 0x028u
#define FBD_IRQ_STATUS 0x02cu
#define FBD_IRQ_ENABLE 0x030u
#define FBD_ERROR_STATUS 0x034u
#define FBD_SCRATCH 0x038u
#define FBD_IN_FORMAT 0x040u
#define FBD_LINE_WIDTH 0x044u
#define FBD_WFL_THRESHOLD 0x048u
#define FBD_OUT_WIDTH 0x04cu
#define FBD_MOD_BASE 0x050u
#define FBD_MOD_SIZE 0x054u
#define FBD_STREAM_STATUS 0x058u
#define FBD_DMA_SRC 0x080u
#define FBD_DMA_DST 0x084u
#define FBD_DMA_LENGTH 0x088u
#define FBD_DMA_CTRL 0x08cu
#define FBD_DMA_STATUS 0x090u
#define FBD_DMA_ERROR_ADDR 0x094u
#define FBD_GAMMA_CTRL 0x0c0u
#define FBD_GAMMA_STATUS 0x0c4u
#define FBD_GAMMA_ZERO(table) (0x0c8u + (table) * 4u)
#define FBD_CHROMA_DOWN 0x0e0u
#define FBD_CHROMA_UP 0x0e4u
#define FBD_HOST_FAA_ADDEND 0x0f0u
#define FBD_COEF_BASE 0x400u
#define FBD_COEF_STRIDE 0x020u
#define FBD_COEF(set, word) (FBD_COEF_BASE + (set) * FBD_COEF_STRIDE + (word) * 4u)
#define FBD_COEF_SETS 16u

#define FBD_ID_VALUE 0xfbd00100u

/* PARAMS fields */
#define FBD_PARAMS_LANES(v) ((v) & 0xffu)
#define FBD_PARAMS_WIN_ROWS(v) (((v) >> 8) & 0xfu)
#define FBD_PARAMS_MAX_LINE(v) ((((v) >> 16) & 0xffffu) * 16u)

/* CTRL bits */
#define FBD_CTRL_RUN (1u << 0)
#define FBD_CTRL_HALT (1u << 1)
#define FBD_CTRL_CORE_RESET (1u << 2)
#define FBD_CTRL_DMA_RESET (1u << 3)

/* STATUS bits */
#define FBD_STATUS_RUNNING (1u << 0)
#define FBD_STATUS_HALTED (1u << 1)
#define FBD_STATUS_CORE_RESET (1u << 2)
#define FBD_STATUS_DMA_RESET (1u << 3)
#define FBD_STATUS_WAITING (1u << 4)
#define FBD_STATUS_ERROR (1u << 5)

/* IRQ_STATUS and IRQ_ENABLE bits */
#define FBD_IRQ_HALTED (1u << 0)
#define FBD_IRQ_PROGRAM_ERROR (1u << 1)
#define FBD_IRQ_STREAM_ERROR (1u << 2)
#define FBD_IRQ_IMEM_ERROR (1u << 3)
#define FBD_IRQ_DMA_DONE (1u << 4)
#define FBD_IRQ_DMA_ERROR (1u << 5)
#define FBD_IRQ_LINE (1u << 6)
#define FBD_IRQ_GAMMA_SWAP (1u << 7)

/* ERROR_STATUS bits */
#define FBD_ERROR_LINE_SHORT (1u << 0)
#define FBD_ERROR_LINE_LONG (1u << 1)
#define FBD_ERROR_IMEM_ACCESS (1u << 2)
#define FBD_ERROR_DMA_RESPONSE (1u << 3)

/* CAUSE codes */
#define FBD_CAUSE_NONE 0u
#define FBD_CAUSE_ILLEGAL 1u
#define FBD_CAUSE_LOOP_OVERFLOW 2u
#define FBD_CAUSE_LOOP_NEST 3u
#define FBD_CAUSE_MISALIGNED 4u
#define FBD_CAUSE_ADDR_RANGE 5u
#define FBD_CAUSE_ADDR_REGION 6u
#define FBD_CAUSE_ADV_INTERVAL 7u
#define FBD_CAUSE_WRITE_CONFLICT 8u
#define FBD_CAUSE_FETCH_RANGE 9u
#define FBD_CAUSE_BOUND 10u

/* coefficient set words */
#define FBD_COEF_C0_C1 0u
#define FBD_COEF_C2_C3 1u
#define FBD_COEF_C4_SHIFT 2u
#define FBD_COEF_BIAS 3u
#define FBD_COEF_SATURATION 4u
#define FBD_COEF_PAIR(low, high) (((uint32_t)(low) & 0xfffu) | (((uint32_t)(high) & 0xfffu) << 16))
#define FBD_COEF_LAST(c4, shift) (((uint32_t)(c4) & 0xfffu) | (((uint32_t)(shift) & 0x1fu) << 16))
#define FBD_COEF_BOUNDS(lo, hi) (((uint32_t)(lo) & 0xffffu) | (((uint32_t)(hi) & 0xffffu) << 16))

/* DMA_CTRL fields; DMA_SRC, DMA_DST and DMA_LENGTH ignore bits [3:0] */
#define FBD_DMA_START (1u << 0)
#define FBD_DMA_DIRECTION(d) (((uint32_t)(d) & 3u) << 1)
#define FBD_DMA_TO_IMEM 0u
#define FBD_DMA_TO_DMEM 1u
#define FBD_DMA_TO_GAMMA 2u
#define FBD_DMA_FROM_DMEM 3u
#define FBD_DMA_LENGTH_MASK 0x1fffffu

/* DMA_STATUS fields */
#define FBD_DMA_BUSY (1u << 0)
#define FBD_DMA_DONE (1u << 1)
#define FBD_DMA_ERROR (1u << 2)
#define FBD_DMA_ERROR_WRITE (1u << 3)
#define FBD_DMA_KIND(v) (((v) >> 4) & 3u)
#define FBD_DMA_KIND_NONE 0u
#define FBD_DMA_KIND_RESPONSE 1u
#define FBD_DMA_KIND_HALT 2u
#define FBD_DMA_KIND_RANGE 3u

/* GAMMA_CTRL and GAMMA_STATUS bits */
#define FBD_GAMMA_ARM (1u << 0)
#define FBD_GAMMA_BANK (1u << 0)

/* gamma shadow bank: segment s of table t, [15:0] base, [31:16] slope */
#define FBD_GAMMA_SEGMENT(table, segment) (FBD_GAMMA_BASE + (table) * 512u + (segment) * 4u)

/* data memory: byte a at FBD_DMEM_BASE + a; atomics on word w of the synchronisation window */
#define FBD_SYNC_OFFSET 0x1f000u
#define FBD_TAS_WORD(w) (FBD_TAS_BASE + (w) * 4u)
#define FBD_FAA_WORD(w) (FBD_FAA_BASE + (w) * 4u)

/* instruction memory: bundle n at FBD_IMEM_BASE + 16n, word 0 holds bits [31:0], word 3 commits */
#define FBD_IMEM_BUNDLE(n, word) (FBD_IMEM_BASE + (n) * 16u + (word) * 4u)

#endif
