#pragma once

#include <cstdint>
#include <vector>

namespace fbd {

int64_t wrap40(int64_t value);
int16_t round_shift_clamp(int64_t sum, int shift, int sat_lo, int sat_hi);
int sign_extend(uint32_t value, int bits);

// lane-wise vector ALU, opcodes 0x04 to 0x14 except the dot products
std::vector<uint16_t> vector_alu(uint32_t op, const std::vector<uint16_t> &va, const std::vector<uint16_t> &vb,
                                 const std::vector<uint16_t> &vc, uint32_t fields, uint32_t scalar);

}  // namespace fbd
