#pragma once

#include <cstdint>

namespace fbd {
namespace enc {

// build defaults
constexpr int LANES_DEFAULT = 32;
constexpr int WIN_ROWS_DEFAULT = 5;
constexpr int MAX_LINE_DEFAULT = 4096;

// memories and fetch
constexpr uint32_t IMEM_DEPTH = 2048;
constexpr int LOOP_LEVELS = 3;
constexpr int LOOP_BUFFER_DEPTH = 64;
constexpr uint32_t DMEM_BYTES = 131072;
constexpr uint32_t SYNC_BYTES = 4096;
constexpr uint32_t SYNC_BASE = DMEM_BYTES - SYNC_BYTES;
constexpr int COEF_SETS = 16;
constexpr int IN_FIFO_DEPTH = 64;
constexpr int OUT_FIFO_DEPTH = 16;

// latencies in issue cycles
constexpr int L_LD = 8;
constexpr int L_ST = 7;
constexpr int L_LDS = 18;
constexpr int L_STS = 17;
constexpr int L_AT = 20;
constexpr int L_ALU = 1;
constexpr int L_POP = 1;
constexpr int L_VALU = 2;
constexpr int L_DOT = 5;
constexpr int L_GAMMA = 6;
constexpr int L_CHROMA = 3;
constexpr int L_PACK = 2;

// scalar opcodes
constexpr uint32_t SOP_NOP = 0x00;
constexpr uint32_t SOP_ADD = 0x01;
constexpr uint32_t SOP_SUB = 0x02;
constexpr uint32_t SOP_AND = 0x03;
constexpr uint32_t SOP_OR = 0x04;
constexpr uint32_t SOP_XOR = 0x05;
constexpr uint32_t SOP_SLL = 0x06;
constexpr uint32_t SOP_SRL = 0x07;
constexpr uint32_t SOP_SRA = 0x08;
constexpr uint32_t SOP_SLT = 0x09;
constexpr uint32_t SOP_SLTU = 0x0a;
constexpr uint32_t SOP_MIN = 0x0b;
constexpr uint32_t SOP_MAX = 0x0c;
constexpr uint32_t SOP_ADDI = 0x10;
constexpr uint32_t SOP_ANDI = 0x11;
constexpr uint32_t SOP_ORI = 0x12;
constexpr uint32_t SOP_XORI = 0x13;
constexpr uint32_t SOP_SLLI = 0x14;
constexpr uint32_t SOP_SRLI = 0x15;
constexpr uint32_t SOP_SRAI = 0x16;
constexpr uint32_t SOP_SLTI = 0x17;
constexpr uint32_t SOP_LI = 0x18;
constexpr uint32_t SOP_LUI = 0x19;
constexpr uint32_t SOP_CSRR = 0x1c;
constexpr uint32_t SOP_CSRW = 0x1d;
constexpr uint32_t SOP_BEQ = 0x20;
constexpr uint32_t SOP_BNE = 0x21;
constexpr uint32_t SOP_BLT = 0x22;
constexpr uint32_t SOP_BGE = 0x23;
constexpr uint32_t SOP_BLTU = 0x24;
constexpr uint32_t SOP_BGEU = 0x25;
constexpr uint32_t SOP_J = 0x26;
constexpr uint32_t SOP_LOOP = 0x28;
constexpr uint32_t SOP_LOOPR = 0x29;
constexpr uint32_t SOP_HALT = 0x2a;
constexpr uint32_t SOP_WFL = 0x2b;
constexpr uint32_t SOP_WFF = 0x2c;
constexpr uint32_t SOP_POP = 0x2d;
constexpr uint32_t SOP_PUSH = 0x2e;
constexpr uint32_t SOP_ADV = 0x2f;
constexpr uint32_t SOP_LW = 0x30;
constexpr uint32_t SOP_SW = 0x31;
constexpr uint32_t SOP_VLD = 0x32;
constexpr uint32_t SOP_VST = 0x33;
constexpr uint32_t SOP_LWS = 0x34;
constexpr uint32_t SOP_SWS = 0x35;
constexpr uint32_t SOP_TAS = 0x36;
constexpr uint32_t SOP_FAA = 0x37;

// vector opcodes
constexpr uint32_t VOP_NOP = 0x00;
constexpr uint32_t VOP_DOTH = 0x01;
constexpr uint32_t VOP_DOTV = 0x02;
constexpr uint32_t VOP_DOTR = 0x03;
constexpr uint32_t VOP_VADD = 0x04;
constexpr uint32_t VOP_VSUB = 0x05;
constexpr uint32_t VOP_VMIN = 0x06;
constexpr uint32_t VOP_VMAX = 0x07;
constexpr uint32_t VOP_VAND = 0x08;
constexpr uint32_t VOP_VOR = 0x09;
constexpr uint32_t VOP_VXOR = 0x0a;
constexpr uint32_t VOP_VSHL = 0x0b;
constexpr uint32_t VOP_VSRA = 0x0c;
constexpr uint32_t VOP_VSRL = 0x0d;
constexpr uint32_t VOP_VSEL = 0x0e;
constexpr uint32_t VOP_VMOV = 0x0f;
constexpr uint32_t VOP_VBCAST = 0x10;
constexpr uint32_t VOP_VBCASTI = 0x11;
constexpr uint32_t VOP_VSLIDE = 0x12;
constexpr uint32_t VOP_VADDS = 0x13;
constexpr uint32_t VOP_VSUBS = 0x14;

// pixel opcodes
constexpr uint32_t POP_NOP = 0x00;
constexpr uint32_t POP_GAMMA = 0x01;
constexpr uint32_t POP_DOWN = 0x02;
constexpr uint32_t POP_UP = 0x03;
constexpr uint32_t POP_PACKLO = 0x04;
constexpr uint32_t POP_PACKHI = 0x05;
constexpr uint32_t POP_UNPACKY = 0x06;
constexpr uint32_t POP_UNPACKC = 0x07;

// field encodings
constexpr uint32_t AMODE_OFFSET = 0;
constexpr uint32_t AMODE_POSTINC = 1;
constexpr uint32_t AMODE_MODULO = 2;
constexpr uint32_t AMODE_RSVD = 3;

constexpr uint32_t ADV_NORMAL = 0;
constexpr uint32_t ADV_FIRST = 1;
constexpr uint32_t ADV_FLUSH = 2;
constexpr uint32_t ADV_RSVD = 3;

constexpr uint32_t DOT_BASE_ZERO = 0;
constexpr uint32_t DOT_BASE_BIAS = 1;
constexpr uint32_t DOT_BASE_ACC = 2;
constexpr uint32_t DOT_BASE_RSVD = 3;

constexpr uint32_t CAUSE_NONE = 0x0;
constexpr uint32_t CAUSE_ILLEGAL = 0x1;
constexpr uint32_t CAUSE_LOOP_OVERFLOW = 0x2;
constexpr uint32_t CAUSE_LOOP_NEST = 0x3;
constexpr uint32_t CAUSE_MISALIGNED = 0x4;
constexpr uint32_t CAUSE_ADDR_RANGE = 0x5;
constexpr uint32_t CAUSE_ADDR_REGION = 0x6;
constexpr uint32_t CAUSE_ADV_INTERVAL = 0x7;
constexpr uint32_t CAUSE_WRITE_CONFLICT = 0x8;
constexpr uint32_t CAUSE_FETCH_RANGE = 0x9;
constexpr uint32_t CAUSE_BOUND = 0xa;

// control page, byte offsets
constexpr uint32_t CSR_ID = 0x000;
constexpr uint32_t CSR_PARAMS = 0x004;
constexpr uint32_t CSR_CTRL = 0x008;
constexpr uint32_t CSR_STATUS = 0x00c;
constexpr uint32_t CSR_START_PC = 0x010;
constexpr uint32_t CSR_PC = 0x014;
constexpr uint32_t CSR_CAUSE = 0x018;
constexpr uint32_t CSR_ERROR_PC = 0x01c;
constexpr uint32_t CSR_CYCLE_LO = 0x020;
constexpr uint32_t CSR_CYCLE_HI = 0x024;
constexpr uint32_t CSR_LINE_CYCLES = 0x028;
constexpr uint32_t CSR_IRQ_STATUS = 0x02c;
constexpr uint32_t CSR_IRQ_ENABLE = 0x030;
constexpr uint32_t CSR_ERROR_STATUS = 0x034;
constexpr uint32_t CSR_SCRATCH = 0x038;
constexpr uint32_t CSR_IN_FORMAT = 0x040;
constexpr uint32_t CSR_LINE_WIDTH = 0x044;
constexpr uint32_t CSR_WFL_THRESHOLD = 0x048;
constexpr uint32_t CSR_OUT_WIDTH = 0x04c;
constexpr uint32_t CSR_MOD_BASE = 0x050;
constexpr uint32_t CSR_MOD_SIZE = 0x054;
constexpr uint32_t CSR_STREAM_STATUS = 0x058;
constexpr uint32_t CSR_HOST_FAA_ADDEND = 0x0f0;
constexpr uint32_t CSR_COEF_BASE = 0x400;
constexpr uint32_t COEF_SET_STRIDE = 32;
constexpr uint32_t FBD_ID_VALUE = 0xfbd00100;

constexpr uint32_t coef_offset(int set, int word) {
  return CSR_COEF_BASE + COEF_SET_STRIDE * static_cast<uint32_t>(set) + 4 * static_cast<uint32_t>(word);
}

// coefficient words as the control page packs them
constexpr uint32_t coef_pair(int low, int high) {
  return (static_cast<uint32_t>(low) & 0xfff) | ((static_cast<uint32_t>(high) & 0xfff) << 16);
}
constexpr uint32_t coef_c4_shift(int c4, int shift) {
  return (static_cast<uint32_t>(c4) & 0xfff) | ((static_cast<uint32_t>(shift) & 0x1f) << 16);
}
constexpr uint32_t coef_saturation(int sat_lo, int sat_hi) {
  return (static_cast<uint32_t>(sat_lo) & 0xffff) | ((static_cast<uint32_t>(sat_hi) & 0xffff) << 16);
}

// register bits
constexpr int CTRL_RUN = 0;
constexpr int CTRL_HALT = 1;
constexpr int CTRL_CORE_RESET = 2;
constexpr int CTRL_DMA_RESET = 3;

constexpr int STATUS_RUNNING = 0;
constexpr int STATUS_HALTED = 1;
constexpr int STATUS_CORE_RESET = 2;
constexpr int STATUS_DMA_RESET = 3;
constexpr int STATUS_WAITING = 4;
constexpr int STATUS_ERROR = 5;

constexpr int IRQ_HALTED = 0;
constexpr int IRQ_PROGRAM_ERROR = 1;
constexpr int IRQ_STREAM_ERROR = 2;
constexpr int IRQ_IMEM_ERROR = 3;
constexpr int IRQ_DMA_DONE = 4;
constexpr int IRQ_DMA_ERROR = 5;
constexpr int IRQ_LINE = 6;
constexpr int IRQ_GAMMA_SWAP = 7;

constexpr int ERROR_LINE_SHORT = 0;
constexpr int ERROR_LINE_LONG = 1;
constexpr int ERROR_IMEM_WRITE = 2;
constexpr int ERROR_DMA_RESPONSE = 3;

// host map, byte addresses
constexpr uint32_t HOST_CSR_BASE = 0x00000;
constexpr uint32_t HOST_IMEM_BASE = 0x10000;
constexpr uint32_t HOST_DMEM_BASE = 0x20000;
constexpr uint32_t HOST_TAS_BASE = 0x40000;
constexpr uint32_t HOST_FAA_BASE = 0x41000;
constexpr uint32_t HOST_GAMMA_BASE = 0x50000;

struct Bundle {
  uint32_t word[4];
};

constexpr uint64_t SLOT48_MASK = (uint64_t{1} << 48) - 1;

inline Bundle bundle(uint64_t scalar48 = 0, uint64_t vector48 = 0, uint32_t pixel32 = 0) {
  scalar48 &= SLOT48_MASK;
  vector48 &= SLOT48_MASK;
  Bundle result;
  result.word[0] = pixel32;
  result.word[1] = static_cast<uint32_t>(vector48);
  result.word[2] = static_cast<uint32_t>(vector48 >> 32) | (static_cast<uint32_t>(scalar48) << 16);
  result.word[3] = static_cast<uint32_t>(scalar48 >> 16);
  return result;
}

inline uint64_t scalar_slot(const Bundle &b) {
  return (static_cast<uint64_t>(b.word[3]) << 16) | (b.word[2] >> 16);
}
inline uint64_t vector_slot(const Bundle &b) {
  return (static_cast<uint64_t>(b.word[2] & 0xffff) << 32) | b.word[1];
}
inline uint32_t pixel_slot(const Bundle &b) { return b.word[0]; }

inline uint64_t field(uint64_t value, int lsb, int width) {
  return (value >> lsb) & ((uint64_t{1} << width) - 1);
}

// scalar slot
inline uint64_t s_raw(uint32_t op, uint32_t rd, uint32_t ra, uint32_t rb, uint32_t amode, uint32_t target,
                      uint32_t imm) {
  return (static_cast<uint64_t>(op & 0x3f) << 42) | (static_cast<uint64_t>(rd & 0x1f) << 37) |
         (static_cast<uint64_t>(ra & 0xf) << 33) | (static_cast<uint64_t>(rb & 0xf) << 29) |
         (static_cast<uint64_t>(amode & 0x3) << 27) | (static_cast<uint64_t>(target & 0x7ff) << 16) |
         static_cast<uint64_t>(imm & 0xffff);
}

inline uint64_t s_nop() { return 0; }

inline uint64_t s_alu(uint32_t op, int rd, int ra, int rb) { return s_raw(op, rd, ra, rb, 0, 0, 0); }
inline uint64_t s_add(int rd, int ra, int rb) { return s_alu(SOP_ADD, rd, ra, rb); }
inline uint64_t s_sub(int rd, int ra, int rb) { return s_alu(SOP_SUB, rd, ra, rb); }
inline uint64_t s_and(int rd, int ra, int rb) { return s_alu(SOP_AND, rd, ra, rb); }
inline uint64_t s_or(int rd, int ra, int rb) { return s_alu(SOP_OR, rd, ra, rb); }
inline uint64_t s_xor(int rd, int ra, int rb) { return s_alu(SOP_XOR, rd, ra, rb); }
inline uint64_t s_sll(int rd, int ra, int rb) { return s_alu(SOP_SLL, rd, ra, rb); }
inline uint64_t s_srl(int rd, int ra, int rb) { return s_alu(SOP_SRL, rd, ra, rb); }
inline uint64_t s_sra(int rd, int ra, int rb) { return s_alu(SOP_SRA, rd, ra, rb); }
inline uint64_t s_slt(int rd, int ra, int rb) { return s_alu(SOP_SLT, rd, ra, rb); }
inline uint64_t s_sltu(int rd, int ra, int rb) { return s_alu(SOP_SLTU, rd, ra, rb); }
inline uint64_t s_min(int rd, int ra, int rb) { return s_alu(SOP_MIN, rd, ra, rb); }
inline uint64_t s_max(int rd, int ra, int rb) { return s_alu(SOP_MAX, rd, ra, rb); }

inline uint64_t s_imm(uint32_t op, int rd, int ra, int32_t imm) {
  return s_raw(op, rd, ra, 0, 0, 0, static_cast<uint32_t>(imm));
}
inline uint64_t s_addi(int rd, int ra, int32_t imm) { return s_imm(SOP_ADDI, rd, ra, imm); }
inline uint64_t s_andi(int rd, int ra, int32_t imm) { return s_imm(SOP_ANDI, rd, ra, imm); }
inline uint64_t s_ori(int rd, int ra, int32_t imm) { return s_imm(SOP_ORI, rd, ra, imm); }
inline uint64_t s_xori(int rd, int ra, int32_t imm) { return s_imm(SOP_XORI, rd, ra, imm); }
inline uint64_t s_slli(int rd, int ra, int32_t imm) { return s_imm(SOP_SLLI, rd, ra, imm); }
inline uint64_t s_srli(int rd, int ra, int32_t imm) { return s_imm(SOP_SRLI, rd, ra, imm); }
inline uint64_t s_srai(int rd, int ra, int32_t imm) { return s_imm(SOP_SRAI, rd, ra, imm); }
inline uint64_t s_slti(int rd, int ra, int32_t imm) { return s_imm(SOP_SLTI, rd, ra, imm); }
inline uint64_t s_li(int rd, int32_t imm) { return s_imm(SOP_LI, rd, 0, imm); }
inline uint64_t s_lui(int rd, uint32_t imm) { return s_imm(SOP_LUI, rd, 0, static_cast<int32_t>(imm)); }

// control registers are addressed by word, imm[9:0] = byte_offset / 4
inline uint64_t s_csrr(int rd, uint32_t byte_offset) { return s_raw(SOP_CSRR, rd, 0, 0, 0, 0, byte_offset >> 2); }
inline uint64_t s_csrw(uint32_t byte_offset, int ra) { return s_raw(SOP_CSRW, 0, ra, 0, 0, 0, byte_offset >> 2); }

inline uint64_t s_branch(uint32_t op, int ra, int rb, uint32_t target) { return s_raw(op, 0, ra, rb, 0, target, 0); }
inline uint64_t s_beq(int ra, int rb, uint32_t target) { return s_branch(SOP_BEQ, ra, rb, target); }
inline uint64_t s_bne(int ra, int rb, uint32_t target) { return s_branch(SOP_BNE, ra, rb, target); }
inline uint64_t s_blt(int ra, int rb, uint32_t target) { return s_branch(SOP_BLT, ra, rb, target); }
inline uint64_t s_bge(int ra, int rb, uint32_t target) { return s_branch(SOP_BGE, ra, rb, target); }
inline uint64_t s_bltu(int ra, int rb, uint32_t target) { return s_branch(SOP_BLTU, ra, rb, target); }
inline uint64_t s_bgeu(int ra, int rb, uint32_t target) { return s_branch(SOP_BGEU, ra, rb, target); }
inline uint64_t s_j(uint32_t target) { return s_branch(SOP_J, 0, 0, target); }

inline uint64_t s_loop(uint32_t count, uint32_t end) { return s_raw(SOP_LOOP, 0, 0, 0, 0, end, count); }
inline uint64_t s_loopr(int ra, uint32_t end) { return s_raw(SOP_LOOPR, 0, ra, 0, 0, end, 0); }

inline uint64_t s_halt() { return s_raw(SOP_HALT, 0, 0, 0, 0, 0, 0); }
inline uint64_t s_wfl() { return s_raw(SOP_WFL, 0, 0, 0, 0, 0, 0); }
inline uint64_t s_wff() { return s_raw(SOP_WFF, 0, 0, 0, 0, 0, 0); }

inline uint64_t s_pop(int vd) { return s_raw(SOP_POP, vd, 0, 0, 0, 0, 0); }
inline uint64_t s_push(int vs, bool eol = false, bool sof = false) {
  return s_raw(SOP_PUSH, vs, 0, 0, 0, 0, (eol ? 1u : 0u) | (sof ? 2u : 0u));
}
inline uint64_t s_adv(int vs, uint32_t mode = ADV_NORMAL) { return s_raw(SOP_ADV, vs, 0, 0, 0, 0, mode); }

inline uint64_t s_mem(uint32_t op, int rd, int ra, int rb, int32_t imm, uint32_t amode) {
  return s_raw(op, rd, ra, rb, amode, 0, static_cast<uint32_t>(imm));
}
inline uint64_t s_lw(int rd, int ra, int32_t imm = 0, uint32_t amode = AMODE_OFFSET) {
  return s_mem(SOP_LW, rd, ra, 0, imm, amode);
}
inline uint64_t s_sw(int rb, int ra, int32_t imm = 0, uint32_t amode = AMODE_OFFSET) {
  return s_mem(SOP_SW, 0, ra, rb, imm, amode);
}
inline uint64_t s_vld(int vd, int ra, int32_t imm = 0, uint32_t amode = AMODE_OFFSET) {
  return s_mem(SOP_VLD, vd, ra, 0, imm, amode);
}
inline uint64_t s_vst(int vs, int ra, int32_t imm = 0, uint32_t amode = AMODE_OFFSET) {
  return s_mem(SOP_VST, vs, ra, 0, imm, amode);
}
inline uint64_t s_lws(int rd, int ra, int32_t imm = 0, uint32_t amode = AMODE_OFFSET) {
  return s_mem(SOP_LWS, rd, ra, 0, imm, amode);
}
inline uint64_t s_sws(int rb, int ra, int32_t imm = 0, uint32_t amode = AMODE_OFFSET) {
  return s_mem(SOP_SWS, 0, ra, rb, imm, amode);
}
inline uint64_t s_tas(int rd, int ra, int32_t imm = 0) { return s_mem(SOP_TAS, rd, ra, 0, imm, AMODE_OFFSET); }
inline uint64_t s_faa(int rd, int ra, int rb, int32_t imm = 0) {
  return s_mem(SOP_FAA, rd, ra, rb, imm, AMODE_OFFSET);
}

// vector slot
inline uint64_t v_raw(uint32_t op, uint32_t vd, uint32_t va, uint32_t vb, uint32_t vc, uint32_t fields) {
  return (static_cast<uint64_t>(op & 0x1f) << 43) | (static_cast<uint64_t>(vd & 0x1f) << 38) |
         (static_cast<uint64_t>(va & 0x1f) << 33) | (static_cast<uint64_t>(vb & 0x1f) << 28) |
         (static_cast<uint64_t>(vc & 0x1f) << 23) | static_cast<uint64_t>(fields & 0x7fffff);
}

inline uint32_t dot_fields(int set, bool terms5, uint32_t base, int acc, bool acc_write, bool write_back, int row,
                           int column) {
  return ((static_cast<uint32_t>(set) & 0xf) << 19) | ((terms5 ? 1u : 0u) << 18) | ((base & 0x3) << 16) |
         ((static_cast<uint32_t>(acc) & 0x3) << 14) | ((acc_write ? 1u : 0u) << 13) |
         ((write_back ? 1u : 0u) << 12) | ((static_cast<uint32_t>(row) & 0xf) << 8) |
         ((static_cast<uint32_t>(column) & 0xf) << 4);
}

inline uint64_t v_nop() { return 0; }
inline uint64_t v_doth(int vd, int set, bool terms5, uint32_t base, int acc, bool acc_write, bool write_back,
                       int row, int column) {
  return v_raw(VOP_DOTH, vd, 0, 0, 0, dot_fields(set, terms5, base, acc, acc_write, write_back, row, column));
}
inline uint64_t v_dotv(int vd, int set, bool terms5, uint32_t base, int acc, bool acc_write, bool write_back,
                       int row, int column) {
  return v_raw(VOP_DOTV, vd, 0, 0, 0, dot_fields(set, terms5, base, acc, acc_write, write_back, row, column));
}
inline uint64_t v_dotr(int vd, int va, int vb, int vc, int set, uint32_t base, int acc, bool acc_write,
                       bool write_back) {
  return v_raw(VOP_DOTR, vd, va, vb, vc, dot_fields(set, false, base, acc, acc_write, write_back, 0, 0));
}

inline uint64_t v_add(int vd, int va, int vb) { return v_raw(VOP_VADD, vd, va, vb, 0, 0); }
inline uint64_t v_sub(int vd, int va, int vb) { return v_raw(VOP_VSUB, vd, va, vb, 0, 0); }
inline uint64_t v_min(int vd, int va, int vb) { return v_raw(VOP_VMIN, vd, va, vb, 0, 0); }
inline uint64_t v_max(int vd, int va, int vb) { return v_raw(VOP_VMAX, vd, va, vb, 0, 0); }
inline uint64_t v_and(int vd, int va, int vb) { return v_raw(VOP_VAND, vd, va, vb, 0, 0); }
inline uint64_t v_or(int vd, int va, int vb) { return v_raw(VOP_VOR, vd, va, vb, 0, 0); }
inline uint64_t v_xor(int vd, int va, int vb) { return v_raw(VOP_VXOR, vd, va, vb, 0, 0); }
inline uint64_t v_shl(int vd, int va, int amount) { return v_raw(VOP_VSHL, vd, va, 0, 0, amount & 0xf); }
inline uint64_t v_sra(int vd, int va, int amount) { return v_raw(VOP_VSRA, vd, va, 0, 0, amount & 0xf); }
inline uint64_t v_srl(int vd, int va, int amount) { return v_raw(VOP_VSRL, vd, va, 0, 0, amount & 0xf); }
inline uint64_t v_sel(int vd, int va, int vb, int vc) { return v_raw(VOP_VSEL, vd, va, vb, vc, 0); }
inline uint64_t v_mov(int vd, int va) { return v_raw(VOP_VMOV, vd, va, 0, 0, 0); }
inline uint64_t v_bcast(int vd, int rs) { return v_raw(VOP_VBCAST, vd, 0, 0, 0, rs & 0xf); }
inline uint64_t v_bcasti(int vd, uint32_t imm) { return v_raw(VOP_VBCASTI, vd, 0, 0, 0, imm & 0xffff); }
inline uint64_t v_slide(int vd, int va, int vb, int k) { return v_raw(VOP_VSLIDE, vd, va, vb, 0, k & 0x3f); }
inline uint64_t v_adds(int vd, int va, int vb) { return v_raw(VOP_VADDS, vd, va, vb, 0, 0); }
inline uint64_t v_subs(int vd, int va, int vb) { return v_raw(VOP_VSUBS, vd, va, vb, 0, 0); }

// pixel slot
inline uint32_t p_raw(uint32_t op, uint32_t vd, uint32_t va, uint32_t vb, uint32_t table = 0,
                      bool line_start = false, uint32_t component = 0) {
  return ((op & 0x1f) << 27) | ((vd & 0x1f) << 22) | ((va & 0x1f) << 17) | ((vb & 0x1f) << 12) |
         ((table & 0x3) << 10) | ((line_start ? 1u : 0u) << 9) | ((component & 0x1) << 8);
}

}  // namespace enc
}  // namespace fbd
