#include "fbd_pixel.h"

#include <algorithm>

#include "fbd_vector.h"

namespace fbd {

namespace {

int64_t round_shift(int64_t total, int shift) {
  if (shift > 0) total += int64_t{1} << (shift - 1);
  return total >> shift;
}

uint16_t saturate(int64_t value) {
  return static_cast<uint16_t>(std::min<int64_t>(32767, std::max<int64_t>(-32768, value)));
}

}  // namespace

uint16_t gamma_value(const GammaTable &table, uint16_t x) {
  if (x == 0) return table.zero;
  int position = 15;
  while (!(x & (1u << position))) --position;
  uint32_t normalised = (static_cast<uint32_t>(x) << (15 - position)) & 0xffff;
  int segment = 8 * position + static_cast<int>((normalised >> 12) & 7);
  int64_t fraction = normalised & 0xfff;
  int64_t y = table.base[segment] + ((table.slope[segment] * fraction + 2048) >> 12);
  return static_cast<uint16_t>(std::min<int64_t>(65535, std::max<int64_t>(0, y)));
}

ChromaDownFields chroma_down_fields(uint32_t value) {
  ChromaDownFields fields;
  fields.c[0] = sign_extend(value, 8);
  fields.c[1] = sign_extend(value >> 8, 7);
  fields.c[2] = sign_extend(value >> 15, 7);
  fields.c[3] = sign_extend(value >> 22, 7);
  fields.shift = static_cast<int>((value >> 29) & 7);
  return fields;
}

ChromaUpFields chroma_up_fields(uint32_t value) {
  return {sign_extend(value, 8), sign_extend(value >> 8, 8), static_cast<int>((value >> 16) & 0xf)};
}

PixelSlot::PixelSlot(int lanes) : lanes_(lanes) { system_reset(); }

void PixelSlot::system_reset() {
  active_ = 0;
  armed_ = false;
  core_reset();
}

void PixelSlot::core_reset() {
  down_line_ = Line();
  up_lines_ = {Line(), Line()};
}

void PixelSlot::write_shadow(uint32_t word, uint32_t value) {
  GammaTable &table = banks_[1 - active_][(word >> 7) & 3];
  table.base[word & 0x7f] = static_cast<uint16_t>(value);
  table.slope[word & 0x7f] = static_cast<int16_t>(value >> 16);
}

void PixelSlot::write_zero(int table, uint32_t value) {
  banks_[1 - active_][table & 3].zero = static_cast<uint16_t>(value);
}

void PixelSlot::swap() {
  active_ = 1 - active_;
  armed_ = false;
}

std::vector<uint16_t> PixelSlot::gamma(int table, const std::vector<uint16_t> &source) const {
  std::vector<uint16_t> result(source.size());
  for (size_t i = 0; i < source.size(); ++i) result[i] = gamma_value(banks_[active_][table & 3], source[i]);
  return result;
}

void PixelSlot::start_line(Line &line, uint32_t line_width) {
  line = Line();
  line.started = true;
  line.width = std::max(1, static_cast<int>(line_width & 0x3fff));
}

int PixelSlot::sample(const Line &line, int component, int64_t index, int count) {
  const std::vector<int> &samples = line.samples[component];
  int64_t clamped = std::min<int64_t>(std::max<int64_t>(index, 0), count - 1);
  return clamped < static_cast<int64_t>(samples.size()) ? samples[static_cast<size_t>(clamped)] : 0;
}

// A filter without a line start since reset has an undefined result. Zeros stand in for it.
std::vector<uint16_t> PixelSlot::down(bool line_start, const std::vector<uint16_t> &cb,
                                      const std::vector<uint16_t> &cr, uint32_t fields, uint32_t line_width) {
  Line &line = down_line_;
  if (line_start) start_line(line, line_width);
  std::vector<uint16_t> result(static_cast<size_t>(lanes_), 0);
  if (!line.started) return result;

  // lanes at or past the width are never used, so they are not kept
  if (lanes_ * line.word < line.width) {
    for (int i = 0; i < lanes_; ++i) {
      line.samples[0].push_back(static_cast<int16_t>(cb[i]));
      line.samples[1].push_back(static_cast<int16_t>(cr[i]));
    }
  }

  ChromaDownFields f = chroma_down_fields(fields);
  int64_t word = line.word - 1;
  for (int i = 0; i < lanes_ / 2; ++i) {
    int64_t p = lanes_ * word + 2 * i;
    for (int component = 0; component < 2; ++component) {
      auto e = [&](int64_t j) { return static_cast<int64_t>(sample(line, component, j, line.width)); };
      int64_t total = f.c[0] * e(p) + f.c[1] * (e(p - 1) + e(p + 1)) + f.c[2] * (e(p - 2) + e(p + 2)) +
                      f.c[3] * (e(p - 3) + e(p + 3));
      result[static_cast<size_t>(2 * i + component)] = saturate(round_shift(total, f.shift));
    }
  }
  ++line.word;
  return result;
}

std::vector<uint16_t> PixelSlot::up(bool line_start, int component, const std::vector<uint16_t> &chroma,
                                    uint32_t fields, uint32_t line_width) {
  Line &line = up_lines_[component & 1];
  if (line_start) start_line(line, line_width);
  std::vector<uint16_t> result(static_cast<size_t>(lanes_), 0);
  if (!line.started) return result;

  int half = lanes_ / 2;
  int count = (line.width + 1) / 2;
  if (half * line.word < count) {
    for (int i = 0; i < half; ++i) line.samples[0].push_back(static_cast<int16_t>(chroma[2 * i + (component & 1)]));
  }

  ChromaUpFields f = chroma_up_fields(fields);
  auto c = [&](int64_t q) { return static_cast<int64_t>(sample(line, 0, q, count)); };
  int64_t word = line.word - 1;
  for (int i = 0; i < lanes_; ++i) {
    int64_t p = lanes_ * word + i;
    if ((p & 1) == 0) {
      result[static_cast<size_t>(i)] = static_cast<uint16_t>(c(p / 2));
    } else {
      int64_t q = (p - 1) >> 1;
      int64_t total = f.u0 * (c(q) + c(q + 1)) + f.u1 * (c(q - 1) + c(q + 2));
      result[static_cast<size_t>(i)] = saturate(round_shift(total, f.shift));
    }
  }
  ++line.word;
  return result;
}

std::vector<uint16_t> PixelSlot::pack(bool high, const std::vector<uint16_t> &luma,
                                      const std::vector<uint16_t> &chroma) const {
  std::vector<uint16_t> result(static_cast<size_t>(lanes_));
  int h = high ? lanes_ / 2 : 0;
  for (int i = 0; i < lanes_ / 2; ++i) {
    result[static_cast<size_t>(2 * i)] = luma[static_cast<size_t>(h + i)];
    result[static_cast<size_t>(2 * i + 1)] = chroma[static_cast<size_t>(h + i)];
  }
  return result;
}

std::vector<uint16_t> PixelSlot::unpack(bool chroma, const std::vector<uint16_t> &low,
                                        const std::vector<uint16_t> &high) const {
  std::vector<uint16_t> result(static_cast<size_t>(lanes_));
  int offset = chroma ? 1 : 0;
  for (int i = 0; i < lanes_ / 2; ++i) {
    result[static_cast<size_t>(i)] = low[static_cast<size_t>(2 * i + offset)];
    result[static_cast<size_t>(lanes_ / 2 + i)] = high[static_cast<size_t>(2 * i + offset)];
  }
  return result;
}

}  // namespace fbd
