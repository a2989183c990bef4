#include "fbd_tnr_model.h"

#include <algorithm>
#include <cstdlib>
#include <stdexcept>
#include <string>

namespace fbd {
namespace tnr {

std::array<uint8_t, BEAT_BYTES> Memory::read_beat(uint32_t address) const {
  auto found = beats_.find(address & ~uint32_t(BEAT_BYTES - 1));
  return found == beats_.end() ? fill : found->second;
}

void Memory::write_beat(uint32_t address, const std::array<uint8_t, BEAT_BYTES>& data) {
  beats_[address & ~uint32_t(BEAT_BYTES - 1)] = data;
}

namespace {

constexpr int SAMPLE_MASK = 0x3ff;
constexpr int SAMPLE_MAX = 1023;
constexpr int RANGE_X = 64;
constexpr int BURST_BEATS = 16;
constexpr int PIXELS_PER_BEAT = 4;
constexpr int BLOCK_WIDTH = 8;
constexpr int BLOCK_HEIGHT = 4;
constexpr int VECTORS_PER_BEAT = 8;
constexpr int CANDIDATES = 7;

struct Vector {
  int x = 0;
  int y = 0;
};

const Vector UPDATE[16] = {{1, 0},  {-1, 0}, {0, 1},  {0, -1}, {2, 0}, {-2, 0}, {3, 0},  {-3, 0},
                           {0, 2},  {0, -2}, {1, 1},  {-1, -1}, {8, 0}, {-8, 0}, {1, -1}, {-1, 1}};

enum Kind { KIND_ZERO = 0, KIND_TEMPORAL = 1, KIND_SPATIAL = 2, KIND_UPDATE = 3 };

const Kind CANDIDATE_KIND[CANDIDATES] = {KIND_ZERO,   KIND_TEMPORAL, KIND_TEMPORAL, KIND_SPATIAL,
                                         KIND_UPDATE, KIND_SPATIAL,  KIND_UPDATE};

// luma and chroma of one frame, chroma holding Cb at even x and Cr at odd x
struct Picture {
  int width = 0;
  int height = 0;
  std::vector<int> luma;
  std::vector<int> chroma;

  Picture(int picture_width, int picture_height)
      : width(picture_width),
        height(picture_height),
        luma(size_t(picture_width) * picture_height, 0),
        chroma(size_t(picture_width) * picture_height, 0) {}
  int& y(int line, int column) { return luma[size_t(line) * width + column]; }
  int& c(int line, int column) { return chroma[size_t(line) * width + column]; }
  int y(int line, int column) const { return luma[size_t(line) * width + column]; }
  int c(int line, int column) const { return chroma[size_t(line) * width + column]; }
};

int clamp(int value, int low, int high) { return std::min(std::max(value, low), high); }

int floor_div2(int value) { return value >= 0 ? value / 2 : -((1 - value) / 2); }

Vector clamp_vector(Vector vector, int range_y) {
  return {clamp(vector.x, -RANGE_X, RANGE_X), clamp(vector.y, -range_y, range_y)};
}

Vector decode_vector(uint16_t raw) {
  return {int(int8_t(raw & 0xff)), int(int8_t(raw >> 8))};
}

uint16_t encode_vector(Vector vector) {
  return uint16_t(uint8_t(int8_t(vector.x)) | (uint16_t(uint8_t(int8_t(vector.y))) << 8));
}

// window reads clamp to the frame, chroma by Cb/Cr pairs
struct Clamp {
  int width;
  int height;
  int line(int value) const { return clamp(value, 0, height - 1); }
  int column(int value) const { return clamp(value, 0, width - 1); }
  int chroma_column(int value) const {
    int pair = clamp(floor_div2(value), 0, width / 2 - 1);
    return 2 * pair + (value & 1);
  }
};

uint16_t container(const std::array<uint8_t, BEAT_BYTES>& bytes, int index) {
  return uint16_t(bytes[2 * index] | (bytes[2 * index + 1] << 8));
}

std::array<uint8_t, BEAT_BYTES> beat_bytes(const std::array<uint16_t, CONTAINERS>& containers) {
  std::array<uint8_t, BEAT_BYTES> bytes{};
  for (int k = 0; k < CONTAINERS; ++k) {
    bytes[2 * k] = uint8_t(containers[k] & 0xff);
    bytes[2 * k + 1] = uint8_t(containers[k] >> 8);
  }
  return bytes;
}

// bursts of 16 beats at the start plus multiples of 256 bytes, the last one shorter
template <class Visit>
void for_each_burst(uint32_t start, int beats, Visit visit) {
  for (int first = 0; first < beats; first += BURST_BEATS) {
    visit(start + uint32_t(first) * BEAT_BYTES, first, std::min(BURST_BEATS, beats - first));
  }
}

void check_registers(const FrameRegisters& registers, const ModelConfig& config) {
  auto fail = [](const std::string& what) { throw std::invalid_argument("fbd_tnr model: " + what); };
  if (registers.width % 8 != 0 || registers.width < 64 || registers.width > uint32_t(config.max_line)) {
    fail("WIDTH out of range");
  }
  if (registers.height % 4 != 0 || registers.height < 16 || registers.height > 8192) fail("HEIGHT out of range");
  if ((registers.blend_shift & ~0xf0fu) != 0) fail("BLEND_SHIFT has bits outside its fields");
  uint32_t aligned = registers.ref_base[0] | registers.ref_base[1] | registers.ref_pitch | registers.mv_base[0] |
                     registers.mv_base[1] | registers.mv_pitch;
  if ((aligned & 0xff) != 0) fail("a base or pitch has bits 7:0 set");
  for (int i = 0; i < TABLE_ENTRIES; ++i) {
    if (registers.luma_weight[i] > 64 || registers.chroma_weight[i] > 64 || registers.sad_factor[i] > 64) {
      fail("table entry above 64");
    }
  }
}

bool configuration_error(const FrameRegisters& registers) {
  const uint64_t limit = uint64_t(1) << 32;
  uint64_t line_bytes = 4 * uint64_t(registers.width);
  uint64_t row_bytes = 16 * ((uint64_t(registers.width) / 8 + 7) / 8);
  uint64_t rows = registers.height / 4;
  if (registers.ref_pitch < line_bytes) return true;
  if (registers.mv_pitch < row_bytes) return true;
  for (int k = 0; k < 2; ++k) {
    if (registers.ref_base[k] + (registers.height - 1) * uint64_t(registers.ref_pitch) + line_bytes > limit) {
      return true;
    }
    if (registers.mv_base[k] + (rows - 1) * uint64_t(registers.mv_pitch) + row_bytes > limit) return true;
  }
  return false;
}

bool same_layout(const FrameRegisters& a, const FrameRegisters& b) {
  return a.width == b.width && a.height == b.height && a.ref_pitch == b.ref_pitch && a.mv_pitch == b.mv_pitch &&
         a.ref_base == b.ref_base && a.mv_base == b.mv_base;
}

// a padded beat repeats the last pixel of the beat before it, Y3 for luma and Cb2/Cr2 for chroma
Beat padding_beat(const Beat& last) {
  Beat beat;
  for (int p = 0; p < PIXELS_PER_BEAT; ++p) {
    beat.data[2 * p] = last.data[6];
    beat.data[2 * p + 1] = last.data[p % 2 == 0 ? 5 : 7];
  }
  return beat;
}

struct Framing {
  std::vector<std::vector<Beat>> lines;
  uint32_t status = 0;
};

Framing frame_lines(const std::vector<Beat>& beats, int width, int height) {
  const size_t line_beats = size_t(width) / PIXELS_PER_BEAT;
  Framing framing;
  std::vector<Beat> line;
  bool dropping = false;

  for (const Beat& beat : beats) {
    if (dropping) {
      if (beat.last) dropping = false;
      continue;
    }
    if (int(framing.lines.size()) == height) {
      framing.status |= STATUS_FRAME_ERROR;
      continue;
    }
    line.push_back(beat);
    if (line.size() == line_beats) {
      if (!beat.last) {
        framing.status |= STATUS_LINE_ERROR;
        dropping = true;
      }
      framing.lines.push_back(line);
      line.clear();
    } else if (beat.last) {
      while (line.size() < line_beats) line.push_back(padding_beat(line.back()));
      framing.status |= STATUS_LINE_ERROR;
      framing.lines.push_back(line);
      line.clear();
    }
  }

  // early frame start
  if (int(framing.lines.size()) < height) {
    if (!line.empty()) {
      while (line.size() < line_beats) line.push_back(padding_beat(line.back()));
      framing.status |= STATUS_LINE_ERROR;
      framing.lines.push_back(line);
    }
    framing.status |= STATUS_FRAME_ERROR;
    while (int(framing.lines.size()) < height) framing.lines.push_back(framing.lines.back());
  }
  return framing;
}

Picture picture_from_lines(const std::vector<std::vector<Beat>>& lines, int width, int height) {
  Picture picture(width, height);
  for (int line = 0; line < height; ++line) {
    for (int x = 0; x < width; ++x) {
      const Beat& beat = lines[line][x / PIXELS_PER_BEAT];
      int p = x % PIXELS_PER_BEAT;
      picture.y(line, x) = beat.data[2 * p] & SAMPLE_MASK;
      picture.c(line, x) = beat.data[2 * p + 1] & SAMPLE_MASK;
    }
  }
  return picture;
}

int block_sad(const Picture& current, const Picture& reference, const Clamp& bounds, int x0, int y0, Vector v) {
  int sad = 0;
  for (int i = 0; i < BLOCK_HEIGHT; ++i) {
    int line = bounds.line(y0 + v.y + i);
    for (int j = 0; j < BLOCK_WIDTH; ++j) {
      sad += std::abs(current.y(y0 + i, x0 + j) - reference.y(line, bounds.column(x0 + v.x + j)));
    }
  }
  return sad;
}

struct BlendTables {
  const std::array<uint8_t, TABLE_ENTRIES>* weight;
  int activity_shift;
  int factor;
};

// blend of one block line, s being the neighbour step
void blend_line(const int* p, const int* q, int s, const BlendTables& tables, int* out) {
  int d[BLOCK_WIDTH];
  for (int j = 0; j < BLOCK_WIDTH; ++j) d[j] = q[j] - p[j];

  for (int j = 0; j < BLOCK_WIDTH; ++j) {
    int left = j - s >= 0 ? d[j - s] : d[j];
    int right = j + s < BLOCK_WIDTH ? d[j + s] : d[j];
    int activity = (std::abs(left) + 2 * std::abs(d[j]) + std::abs(right)) >> 2;
    int weight = (*tables.weight)[std::min(31, activity >> tables.activity_shift)];
    int k = (weight * tables.factor + 32) >> 6;
    // arithmetic shift of a negative product rounds halves upwards
    int step = (k * d[j] + 32) >> 6;
    out[j] = clamp(p[j] + step, 0, SAMPLE_MAX);
  }
}

}  // namespace

Model::Model(const ModelConfig& config) : config_(config) {
  if (config_.range_y <= 0 || config_.range_y % 4 != 0) throw std::invalid_argument("fbd_tnr model: RANGE_Y");
  if (config_.max_line < 64 || config_.max_line % 8 != 0) throw std::invalid_argument("fbd_tnr model: MAX_LINE");
}

void Model::reset() {
  have_previous_ = false;
  previous_config_error_ = false;
  frame_select_ = false;
  previous_write_error_lines_.clear();
  previous_write_error_vector_rows_.clear();
}

void Model::enable_rise() {
  have_previous_ = false;
  previous_write_error_lines_.clear();
  previous_write_error_vector_rows_.clear();
}

uint32_t Model::drop_stray(const std::vector<Beat>& beats) { return beats.empty() ? 0 : STATUS_FRAME_ERROR; }

FrameResult Model::run_frame(const FrameRegisters& registers, const std::vector<Beat>& beats, Memory& memory,
                             const ErrorRule& error_rule) {
  check_registers(registers, config_);
  if (beats.empty()) throw std::invalid_argument("fbd_tnr model: a frame needs its first beat");

  const int width = int(registers.width);
  const int height = int(registers.height);
  const int blocks_x = width / BLOCK_WIDTH;
  const int blocks_y = height / BLOCK_HEIGHT;
  const int line_beats = width / PIXELS_PER_BEAT;
  const int row_beats = (blocks_x + VECTORS_PER_BEAT - 1) / VECTORS_PER_BEAT;
  const int range_y = config_.range_y;
  const int reach = range_y / 4;
  const Clamp bounds{width, height};

  FrameResult result;
  result.width = width;
  result.height = height;

  // frame select, taken before it toggles
  const int write_buffer = frame_select_ ? 1 : 0;
  const int read_buffer = 1 - write_buffer;
  frame_select_ = !frame_select_;

  Framing framing = frame_lines(beats, width, height);
  result.status |= framing.status;
  const Picture current = picture_from_lines(framing.lines, width, height);

  result.config_error = configuration_error(registers);
  result.reference_valid =
      have_previous_ && !previous_config_error_ && !result.config_error && same_layout(previous_, registers);
  const bool reads = result.reference_valid;
  const bool writes = !result.config_error;
  if (result.config_error) result.status |= STATUS_CONFIG_ERROR;

  // first block row passed through, blocks_y when none is
  int pass_from = reads ? blocks_y : 0;
  auto pass_tile_row = [&](int tile_row) { pass_from = std::min(pass_from, std::max(0, tile_row - reach)); };
  auto pass_vector_row = [&](int vector_row) { pass_from = std::min(pass_from, std::max(0, vector_row - 1)); };

  // reference and motion field reads
  Picture reference(width, height);
  std::vector<uint16_t> previous_vectors(size_t(blocks_x) * blocks_y, 0);
  if (reads) {
    const uint32_t ref_base = registers.ref_base[read_buffer];
    const uint32_t mv_base = registers.mv_base[read_buffer];
    auto read_error = [&](uint32_t address) {
      if (!result.read_error) {
        result.read_error = true;
        result.read_error_address = address;
      }
      result.status |= STATUS_READ_ERROR;
    };

    // reference reads strip by strip, 16 beats of the tile row's four lines at a time
    for (int tile_row = 0; tile_row < blocks_y; ++tile_row) {
      for (int first = 0; first < line_beats; first += BURST_BEATS) {
        const int count = std::min(BURST_BEATS, line_beats - first);
        for (int line = BLOCK_HEIGHT * tile_row; line < BLOCK_HEIGHT * (tile_row + 1); ++line) {
          const uint32_t address = ref_base + uint32_t(line) * registers.ref_pitch + uint32_t(first) * BEAT_BYTES;
          const bool error = error_rule && error_rule(address, false);
          result.reads.push_back({address, count, error});
          if (error) {
            read_error(address);
            pass_tile_row(tile_row);
            continue;
          }
          for (int b = first; b < first + count; ++b) {
            auto bytes = memory.read_beat(address + uint32_t(b - first) * BEAT_BYTES);
            for (int p = 0; p < PIXELS_PER_BEAT; ++p) {
              const int x = PIXELS_PER_BEAT * b + p;
              reference.y(line, x) = container(bytes, 2 * p) & SAMPLE_MASK;
              reference.c(line, x) = container(bytes, 2 * p + 1) & SAMPLE_MASK;
            }
          }
        }
      }

      for_each_burst(mv_base + uint32_t(tile_row) * registers.mv_pitch, row_beats,
                     [&](uint32_t address, int first, int count) {
                       bool error = error_rule && error_rule(address, false);
                       result.reads.push_back({address, count, error});
                       if (error) {
                         read_error(address);
                         pass_vector_row(tile_row);
                         return;
                       }
                       for (int k = first; k < first + count; ++k) {
                         auto bytes = memory.read_beat(address + uint32_t(k - first) * BEAT_BYTES);
                         for (int c = 0; c < VECTORS_PER_BEAT; ++c) {
                           int b = VECTORS_PER_BEAT * k + c;
                           if (b < blocks_x) previous_vectors[size_t(tile_row) * blocks_x + b] = container(bytes, c);
                         }
                       }
                     });
    }

    // the previous frame's write errors act as read errors here
    for (int line : previous_write_error_lines_) pass_tile_row(line / BLOCK_HEIGHT);
    for (int row : previous_write_error_vector_rows_) pass_vector_row(row);
  }

  // estimation and blend
  Picture output = current;
  std::vector<Vector> decided(size_t(blocks_x) * blocks_y);
  result.sads.assign(size_t(blocks_x) * blocks_y, 0);
  result.row_passed.assign(blocks_y, false);
  const int sad_shift = registers.blend_shift & 0xf;
  const int activity_shift = (registers.blend_shift >> 8) & 0xf;

  for (int r = 0; r < blocks_y; ++r) {
    if (r >= pass_from) {
      result.row_passed[r] = true;
      continue;
    }
    for (int b = 0; b < blocks_x; ++b) {
      const int n = r * blocks_x + b;
      const int x0 = BLOCK_WIDTH * b;
      const int y0 = BLOCK_HEIGHT * r;
      auto previous = [&](int row, int column) {
        return clamp_vector(decode_vector(previous_vectors[size_t(row) * blocks_x + column]), range_y);
      };

      Vector candidate[CANDIDATES];
      candidate[0] = {0, 0};
      candidate[1] = previous(r, b);
      candidate[2] = r + 1 < blocks_y ? previous(r + 1, b) : Vector{0, 0};
      candidate[3] = r > 0 && b + 1 < blocks_x ? decided[size_t(r - 1) * blocks_x + b + 1] : Vector{0, 0};
      candidate[4] = clamp_vector({candidate[3].x + UPDATE[n % 16].x, candidate[3].y + UPDATE[n % 16].y}, range_y);
      candidate[5] = b > 0 ? decided[size_t(r) * blocks_x + b - 1] : Vector{0, 0};
      candidate[6] = clamp_vector(
          {candidate[5].x + UPDATE[(n + 8) % 16].x, candidate[5].y + UPDATE[(n + 8) % 16].y}, range_y);

      int best = 0;
      int best_cost = 0;
      int best_sad = 0;
      for (int index = 0; index < CANDIDATES; ++index) {
        int sad = block_sad(current, reference, bounds, x0, y0, candidate[index]);
        int cost = sad + int((registers.penalty >> (8 * CANDIDATE_KIND[index])) & 0xff);
        if (index == 0 || cost < best_cost) {
          best = index;
          best_cost = cost;
          best_sad = sad;
        }
      }
      const Vector v = candidate[best];
      decided[size_t(n)] = v;
      result.sads[size_t(n)] = uint32_t(best_sad);

      // blend of the block, chroma at the vector's x rounded down to even
      const int factor = registers.sad_factor[std::min(31, best_sad >> sad_shift)];
      const BlendTables luma_tables{&registers.luma_weight, activity_shift, factor};
      const BlendTables chroma_tables{&registers.chroma_weight, activity_shift, factor};
      const int even_x = v.x & ~1;
      for (int i = 0; i < BLOCK_HEIGHT; ++i) {
        const int y = y0 + i;
        const int line = bounds.line(y + v.y);
        int p[BLOCK_WIDTH];
        int q[BLOCK_WIDTH];
        int out[BLOCK_WIDTH];

        for (int j = 0; j < BLOCK_WIDTH; ++j) {
          p[j] = current.y(y, x0 + j);
          q[j] = reference.y(line, bounds.column(x0 + j + v.x));
        }
        blend_line(p, q, 1, luma_tables, out);
        for (int j = 0; j < BLOCK_WIDTH; ++j) output.y(y, x0 + j) = out[j];

        for (int j = 0; j < BLOCK_WIDTH; ++j) {
          p[j] = current.c(y, x0 + j);
          q[j] = reference.c(line, bounds.chroma_column(x0 + j + even_x));
        }
        blend_line(p, q, 2, chroma_tables, out);
        for (int j = 0; j < BLOCK_WIDTH; ++j) output.c(y, x0 + j) = out[j];
      }
    }
  }

  result.vectors.resize(decided.size());
  for (size_t i = 0; i < decided.size(); ++i) result.vectors[i] = encode_vector(decided[i]);
  result.luma.assign(output.luma.begin(), output.luma.end());
  result.chroma.assign(output.chroma.begin(), output.chroma.end());

  // output beats
  std::vector<std::vector<std::array<uint16_t, CONTAINERS>>> lines(
      height, std::vector<std::array<uint16_t, CONTAINERS>>(line_beats));
  for (int line = 0; line < height; ++line) {
    for (int b = 0; b < line_beats; ++b) {
      Beat beat;
      for (int p = 0; p < PIXELS_PER_BEAT; ++p) {
        beat.data[2 * p] = uint16_t(output.y(line, PIXELS_PER_BEAT * b + p));
        beat.data[2 * p + 1] = uint16_t(output.c(line, PIXELS_PER_BEAT * b + p));
      }
      beat.last = b == line_beats - 1;
      beat.user = line == 0 && b == 0;
      lines[line][b] = beat.data;
      result.output.push_back(beat);
    }
  }
  result.status |= STATUS_FRAME_DONE;

  // reference and motion field writes, block row by block row
  std::vector<int> write_error_lines;
  std::vector<int> write_error_vector_rows;
  if (writes) {
    const uint32_t ref_base = registers.ref_base[write_buffer];
    const uint32_t mv_base = registers.mv_base[write_buffer];
    auto write_error = [&](uint32_t address) {
      if (!result.write_error) {
        result.write_error = true;
        result.write_error_address = address;
      }
      result.status |= STATUS_WRITE_ERROR;
    };

    for (int r = 0; r < blocks_y; ++r) {
      for (int line = BLOCK_HEIGHT * r; line < BLOCK_HEIGHT * (r + 1); ++line) {
        bool line_failed = false;
        for_each_burst(ref_base + uint32_t(line) * registers.ref_pitch, line_beats,
                       [&](uint32_t address, int first, int count) {
                         bool error = error_rule && error_rule(address, true);
                         result.writes.push_back({address, count, error});
                         if (error) {
                           write_error(address);
                           line_failed = true;
                           return;
                         }
                         for (int b = first; b < first + count; ++b) {
                           memory.write_beat(address + uint32_t(b - first) * BEAT_BYTES, beat_bytes(lines[line][b]));
                         }
                       });
        if (line_failed) write_error_lines.push_back(line);
      }

      bool row_failed = false;
      const uint32_t row_address = mv_base + uint32_t(r) * registers.mv_pitch;
      for_each_burst(row_address, row_beats, [&](uint32_t address, int first, int count) {
        bool error = error_rule && error_rule(address, true);
        result.writes.push_back({address, count, error});
        if (error) {
          write_error(address);
          row_failed = true;
          return;
        }
        for (int k = first; k < first + count; ++k) {
          std::array<uint16_t, CONTAINERS> containers{};
          for (int c = 0; c < VECTORS_PER_BEAT; ++c) {
            int b = VECTORS_PER_BEAT * k + c;
            containers[c] = b < blocks_x ? result.vectors[size_t(r) * blocks_x + b] : 0;
          }
          memory.write_beat(address + uint32_t(k - first) * BEAT_BYTES, beat_bytes(containers));
        }
      });
      if (row_failed) write_error_vector_rows.push_back(r);
    }
  }

  have_previous_ = true;
  previous_ = registers;
  previous_config_error_ = result.config_error;
  previous_write_error_lines_ = write_error_lines;
  previous_write_error_vector_rows_ = write_error_vector_rows;
  return result;
}

}  // namespace tnr
}  // namespace fbd
