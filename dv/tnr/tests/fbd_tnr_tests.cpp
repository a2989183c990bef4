#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "tnr_tests.h"

namespace fbd {
namespace tnr {
namespace tests {

std::vector<TestEntry> &registry() {
  static std::vector<TestEntry> entries;
  return entries;
}

namespace {

int clamp_sample(double value) { return std::min(1023, std::max(0, static_cast<int>(std::lround(value)))); }

// value noise: a random lattice at this spacing, bilinearly interpolated over the canvas
void add_lattice(Bench &bench, std::vector<double> &plane, int width, int height, int spacing, double amplitude) {
  int columns = width / spacing;
  int rows = height / spacing;
  std::vector<double> lattice(static_cast<size_t>(columns * rows));
  for (double &value : lattice) value = amplitude * (2.0 * bench.random(1u << 16) / 65536.0 - 1.0);
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      int column = x / spacing;
      int row = y / spacing;
      double u = static_cast<double>(x % spacing) / spacing;
      double v = static_cast<double>(y % spacing) / spacing;
      auto at = [&](int c, int r) { return lattice[static_cast<size_t>((r % rows) * columns + (c % columns))]; };
      double top = at(column, row) * (1 - u) + at(column + 1, row) * u;
      double bottom = at(column, row + 1) * (1 - u) + at(column + 1, row + 1) * u;
      plane[static_cast<size_t>(y * width + x)] += top * (1 - v) + bottom * v;
    }
  }
}

}  // namespace

Texture::Texture(Bench &bench, int detail) {
  size_t size = static_cast<size_t>(WIDTH * HEIGHT);
  std::vector<double> luma(size, 512.0);
  std::vector<double> blue(size, 512.0);
  std::vector<double> red(size, 512.0);
  add_lattice(bench, luma, WIDTH, HEIGHT, 32, 250.0);
  add_lattice(bench, luma, WIDTH, HEIGHT, 8, 120.0);
  add_lattice(bench, luma, WIDTH, HEIGHT, 2, 10.0 * detail);
  add_lattice(bench, blue, WIDTH, HEIGHT, 16, 150.0);
  add_lattice(bench, blue, WIDTH, HEIGHT, 4, 40.0);
  add_lattice(bench, red, WIDTH, HEIGHT, 16, 150.0);
  add_lattice(bench, red, WIDTH, HEIGHT, 4, 40.0);
  luma_.resize(size);
  blue_.resize(size);
  red_.resize(size);
  for (size_t index = 0; index < size; ++index) {
    luma_[index] = static_cast<uint16_t>(clamp_sample(luma[index]));
    blue_[index] = static_cast<uint16_t>(clamp_sample(blue[index]));
    red_[index] = static_cast<uint16_t>(clamp_sample(red[index]));
  }
}

int Texture::luma(int x, int y) const {
  x = ((x % WIDTH) + WIDTH) % WIDTH;
  y = ((y % HEIGHT) + HEIGHT) % HEIGHT;
  return luma_[static_cast<size_t>(y * WIDTH + x)];
}

int Texture::chroma(int x, int y) const {
  bool red = (x & 1) != 0;
  x = ((x % WIDTH) + WIDTH) % WIDTH;
  y = ((y % HEIGHT) + HEIGHT) % HEIGHT;
  return (red ? red_ : blue_)[static_cast<size_t>(y * WIDTH + x)];
}

Picture render(Bench &bench, const Texture &texture, int width, int height, int left, int top, double sigma) {
  Picture picture;
  picture.width = width;
  picture.height = height;
  picture.luma.resize(static_cast<size_t>(width * height));
  picture.chroma.resize(static_cast<size_t>(width * height));
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      size_t index = static_cast<size_t>(y * width + x);
      // Cb stays at even x and Cr at odd x whatever the pan
      int source_x = left + x;
      if ((source_x & 1) != (x & 1)) source_x += 1;
      double noise = sigma > 0 ? bench.gaussian(sigma) : 0.0;
      picture.luma[index] = static_cast<uint16_t>(clamp_sample(texture.luma(left + x, top + y) + noise));
      noise = sigma > 0 ? bench.gaussian(sigma / 2) : 0.0;
      picture.chroma[index] = static_cast<uint16_t>(clamp_sample(texture.chroma(source_x, top + y) + noise));
    }
  }
  return picture;
}

void paste(Bench &bench, Picture &picture, const Texture &texture, int x, int y, int width, int height, double sigma) {
  for (int row = std::max(0, y); row < std::min(picture.height, y + height); ++row) {
    for (int column = std::max(0, x); column < std::min(picture.width, x + width); ++column) {
      size_t index = static_cast<size_t>(row * picture.width + column);
      int source_x = column - x;
      if ((source_x & 1) != (column & 1)) source_x += 1;
      picture.luma[index] =
          static_cast<uint16_t>(clamp_sample(texture.luma(column - x, row - y) + (sigma > 0 ? bench.gaussian(sigma) : 0.0)));
      picture.chroma[index] = static_cast<uint16_t>(clamp_sample(texture.chroma(source_x, row - y)));
    }
  }
}

Picture random_picture(Bench &bench, int width, int height) {
  Picture picture;
  picture.width = width;
  picture.height = height;
  picture.luma.resize(static_cast<size_t>(width * height));
  picture.chroma.resize(static_cast<size_t>(width * height));
  for (uint16_t &value : picture.luma) value = static_cast<uint16_t>(bench.random(1024));
  for (uint16_t &value : picture.chroma) value = static_cast<uint16_t>(bench.random(1024));
  return picture;
}

void set_size(FrameRegisters &registers, int width, int height) {
  registers.width = static_cast<uint32_t>(width);
  registers.height = static_cast<uint32_t>(height);
  uint32_t line_bytes = 4 * registers.width;
  // a spare 256 bytes after every line and motion field row catch a write past its end
  registers.ref_pitch = ((line_bytes + 255) & ~255u) + 256;
  uint32_t row_bytes = 16 * ((registers.width / 8 + 7) / 8);
  registers.mv_pitch = ((row_bytes + 255) & ~255u) + 256;
}

FrameRegisters frame_setup(int width, int height) {
  FrameRegisters registers;
  set_size(registers, width, height);
  registers.ref_base = {0x10000000u, 0x18000000u};
  registers.mv_base = {0x20000000u, 0x20800000u};
  registers.output_delay = 0;
  // zero, temporal, spatial and update candidates
  registers.penalty = 0u | (8u << 8) | (8u << 16) | (24u << 24);
  // SAD_SHIFT 5, ACTIVITY_SHIFT 2
  registers.blend_shift = 5u | (2u << 8);
  for (int entry = 0; entry < TABLE_ENTRIES; ++entry) {
    size_t index = static_cast<size_t>(entry);
    registers.luma_weight[index] = static_cast<uint8_t>(entry <= 5 ? 52 : std::max(0, 52 - 4 * (entry - 5)));
    registers.chroma_weight[index] = static_cast<uint8_t>(entry <= 4 ? 56 : std::max(0, 56 - 5 * (entry - 4)));
    registers.sad_factor[index] = static_cast<uint8_t>(entry <= 14 ? 64 : std::max(0, 64 - 4 * (entry - 14)));
  }
  return registers;
}

uint32_t release_delay(int width, uint64_t period, uint32_t allowance) {
  return static_cast<uint32_t>(3 * period + static_cast<uint64_t>(width / 4 + width + 64) + allowance);
}

uint64_t release_period(int width, uint32_t allowance) {
  // 3P + W/4 + W + 64 + allowance must stay below 8P - 64, and the input no faster than 36% of the stream
  uint64_t period = (static_cast<uint64_t>(width / 4 + width + 128) + allowance) / 5 + 64;
  uint64_t rate_bound = static_cast<uint64_t>(width / 4) * 100 / 36 + 1;
  return std::max(period, rate_bound);
}

void start(Bench &bench, const FrameRegisters &registers) {
  bench.power_on_reset();
  bench.write_frame_registers(registers);
  bench.set_enable(true);
}

void set_memory(Bench &bench, int latency, int spread, int ready_percent) {
  tb::AxiMemory::Timing timing;
  timing.read_latency = latency;
  timing.read_spread = spread;
  timing.ar_ready_percent = ready_percent;
  timing.aw_ready_percent = ready_percent;
  timing.w_ready_percent = std::min(100, ready_percent + 20);
  bench.memory.set_timing(timing);
}

}  // namespace tests
}  // namespace tnr
}  // namespace fbd

int main(int argc, char **argv) {
  using fbd::tnr::tests::registry;
  std::string name;
  uint64_t seed = 1;
  fbd::tnr::tests::Options options;
  std::vector<char *> passed{argv[0]};
  for (int index = 1; index < argc; ++index) {
    auto value = [&](std::string &target) {
      if (index + 1 >= argc) {
        std::printf("FAIL %s needs a value\n", argv[index]);
        std::exit(2);
      }
      target = argv[++index];
    };
    if (!std::strcmp(argv[index], "--test")) {
      value(name);
    } else if (!std::strcmp(argv[index], "--seed")) {
      std::string text;
      value(text);
      seed = std::strtoull(text.c_str(), nullptr, 0);
    } else if (!std::strcmp(argv[index], "--sequence")) {
      value(options.sequence);
    } else if (!std::strcmp(argv[index], "--dump")) {
      std::string prefix;
      value(prefix);
      options.output = prefix + ".seq";
      options.vectors = prefix + ".vec";
    } else if (!std::strcmp(argv[index], "--output")) {
      value(options.output);
    } else if (!std::strcmp(argv[index], "--vectors")) {
      value(options.vectors);
    } else if (!std::strcmp(argv[index], "--registers")) {
      value(options.registers);
    } else if (!std::strcmp(argv[index], "--list")) {
      for (const auto &entry : registry()) std::printf("%s\n", entry.name);
      return 0;
    } else if (argv[index][0] == '+') {
      passed.push_back(argv[index]);
    } else {
      std::printf("FAIL unknown argument '%s'\n", argv[index]);
      return 2;
    }
  }

  const fbd::tnr::tests::TestEntry *found = nullptr;
  for (const auto &entry : registry())
    if (name == entry.name) found = &entry;
  if (!found) {
    std::printf("FAIL unknown test '%s'\n", name.c_str());
    return 2;
  }

  fbd::tnr::tb::BuildConfig config = fbd::tnr::tb::build_config();
  char label[32];
  std::snprintf(label, sizeof label, "m%dr%d", config.max_line, config.range_y);
  bool ok = false;
  {
    fbd::tnr::tb::Bench bench(name, seed, static_cast<int>(passed.size()), passed.data());
    try {
      found->run(bench, options);
      bench.finish();
      ok = !bench.failed();
    } catch (const fbd::tnr::tb::TestAbort &abort) {
      std::printf("FAIL %s seed %llu: stopped (%s)\n", name.c_str(), static_cast<unsigned long long>(seed),
                  abort.what());
    } catch (const std::exception &error) {
      std::printf("FAIL %s seed %llu: %s\n", name.c_str(), static_cast<unsigned long long>(seed), error.what());
    }
  }
  std::printf("%s tnr_%s %s seed %llu\n", ok ? "PASS" : "FAIL", label, name.c_str(),
              static_cast<unsigned long long>(seed));
  return ok ? 0 : 1;
}
