#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace fbd {

constexpr int GAMMA_TABLES = 4;
constexpr int GAMMA_SEGMENTS = 128;

struct GammaTable {
  std::array<uint16_t, GAMMA_SEGMENTS> base{};
  std::array<int16_t, GAMMA_SEGMENTS> slope{};
  uint16_t zero = 0;
};

uint16_t gamma_value(const GammaTable &table, uint16_t x);

struct ChromaDownFields {
  int c[4];
  int shift;
};

struct ChromaUpFields {
  int u0;
  int u1;
  int shift;
};

ChromaDownFields chroma_down_fields(uint32_t value);
ChromaUpFields chroma_up_fields(uint32_t value);

// gamma banks, the swap arm and the chroma line state
class PixelSlot {
 public:
  explicit PixelSlot(int lanes);

  void system_reset();
  void core_reset();

  // word is {t, s} of the host window
  void write_shadow(uint32_t word, uint32_t value);
  void write_zero(int table, uint32_t value);
  const GammaTable &table(int bank, int index) const { return banks_[bank][index]; }

  int active_bank() const { return active_; }
  bool armed() const { return armed_; }
  void set_arm(bool armed) { armed_ = armed; }
  void swap();

  std::vector<uint16_t> gamma(int table, const std::vector<uint16_t> &source) const;
  std::vector<uint16_t> down(bool line_start, const std::vector<uint16_t> &cb, const std::vector<uint16_t> &cr,
                             uint32_t fields, uint32_t line_width);
  std::vector<uint16_t> up(bool line_start, int component, const std::vector<uint16_t> &chroma, uint32_t fields,
                           uint32_t line_width);
  std::vector<uint16_t> pack(bool high, const std::vector<uint16_t> &luma, const std::vector<uint16_t> &chroma) const;
  std::vector<uint16_t> unpack(bool chroma, const std::vector<uint16_t> &low,
                               const std::vector<uint16_t> &high) const;

 private:
  struct Line {
    bool started = false;
    int width = 1;
    int64_t word = 0;
    std::vector<int> samples[2];
  };

  static void start_line(Line &line, uint32_t line_width);
  static int sample(const Line &line, int component, int64_t index, int count);

  int lanes_;
  std::array<std::array<GammaTable, GAMMA_TABLES>, 2> banks_{};
  int active_ = 0;
  bool armed_ = false;
  Line down_line_;
  std::array<Line, 2> up_lines_;
};

}  // namespace fbd
