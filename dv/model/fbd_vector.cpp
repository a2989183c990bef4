#include "fbd_vector.h"

#include <algorithm>

#include "fbd_encode.h"

namespace fbd {

int sign_extend(uint32_t value, int bits) {
  uint32_t mask = bits >= 32 ? 0xffffffffu : (1u << bits) - 1;
  value &= mask;
  uint32_t sign = 1u << (bits - 1);
  return static_cast<int>(static_cast<int64_t>(value ^ sign) - static_cast<int64_t>(sign));
}

int64_t wrap40(int64_t value) {
  uint64_t bits = static_cast<uint64_t>(value) & ((uint64_t{1} << 40) - 1);
  if (bits & (uint64_t{1} << 39)) return static_cast<int64_t>(bits) - (int64_t{1} << 40);
  return static_cast<int64_t>(bits);
}

int16_t round_shift_clamp(int64_t sum, int shift, int sat_lo, int sat_hi) {
  int64_t rounded = shift > 0 ? sum + (int64_t{1} << (shift - 1)) : sum;
  int64_t shifted = rounded >> shift;
  int64_t clamped = std::min<int64_t>(std::max<int64_t>(shifted, sat_lo), sat_hi);
  return static_cast<int16_t>(clamped);
}

std::vector<uint16_t> vector_alu(uint32_t op, const std::vector<uint16_t> &va, const std::vector<uint16_t> &vb,
                                 const std::vector<uint16_t> &vc, uint32_t fields, uint32_t scalar) {
  size_t lanes = va.size();
  std::vector<uint16_t> result(lanes, 0);
  int amount = fields & 0xf;
  for (size_t i = 0; i < lanes; ++i) {
    int a = static_cast<int16_t>(va[i]);
    int b = static_cast<int16_t>(vb[i]);
    int value = 0;
    switch (op) {
      case enc::VOP_VADD: value = a + b; break;
      case enc::VOP_VSUB: value = a - b; break;
      case enc::VOP_VMIN: value = std::min(a, b); break;
      case enc::VOP_VMAX: value = std::max(a, b); break;
      case enc::VOP_VAND: value = va[i] & vb[i]; break;
      case enc::VOP_VOR: value = va[i] | vb[i]; break;
      case enc::VOP_VXOR: value = va[i] ^ vb[i]; break;
      case enc::VOP_VSHL: value = va[i] << amount; break;
      case enc::VOP_VSRA: value = a >> amount; break;
      case enc::VOP_VSRL: value = va[i] >> amount; break;
      case enc::VOP_VSEL: value = vc[i] != 0 ? va[i] : vb[i]; break;
      case enc::VOP_VMOV: value = va[i]; break;
      case enc::VOP_VBCAST: value = scalar & 0xffff; break;
      case enc::VOP_VBCASTI: value = fields & 0xffff; break;
      case enc::VOP_VSLIDE: {
        size_t index = i + (fields & 0x3f);
        value = index < lanes ? va[index] : vb[index - lanes];
        break;
      }
      case enc::VOP_VADDS: value = std::min(32767, std::max(-32768, a + b)); break;
      case enc::VOP_VSUBS: value = std::min(32767, std::max(-32768, a - b)); break;
      default: break;
    }
    result[i] = static_cast<uint16_t>(value);
  }
  return result;
}

}  // namespace fbd
