#include <cstdio>
#include <functional>
#include <sstream>
#include <string>
#include <vector>

#include "fbd_tnr_model.h"

using namespace fbd::tnr;

namespace {

int passed = 0;
int failed = 0;

void check(bool ok, const std::string& name, const std::string& detail = "") {
  if (ok) {
    ++passed;
    return;
  }
  ++failed;
  std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
}

template <class Got, class Want>
void expect_eq(const Got& got, const Want& want, const std::string& name) {
  std::ostringstream text;
  text << "got " << static_cast<long long>(got) << " want " << static_cast<long long>(want);
  check(static_cast<long long>(got) == static_cast<long long>(want), name, text.str());
}

void expect_list(const std::vector<int>& got, const std::vector<int>& want, const std::string& name) {
  std::ostringstream text;
  text << "got [";
  for (int value : got) text << " " << value;
  text << " ] want [";
  for (int value : want) text << " " << value;
  text << " ]";
  check(got == want, name, text.str());
}

const ErrorRule NO_ERRORS = [](uint32_t, bool) { return false; };

// a plane of samples, row-major
struct Plane {
  int width;
  int height;
  std::vector<int> samples;
  Plane(int plane_width, int plane_height, std::function<int(int, int)> value)
      : width(plane_width), height(plane_height), samples(size_t(plane_width) * plane_height) {
    for (int y = 0; y < height; ++y) {
      for (int x = 0; x < width; ++x) samples[size_t(y) * width + x] = value(x, y);
    }
  }
  int& at(int x, int y) { return samples[size_t(y) * width + x]; }
};

std::vector<Beat> line_beats(const Plane& luma, const Plane& chroma, int y) {
  std::vector<Beat> beats(luma.width / 4);
  for (int b = 0; b < luma.width / 4; ++b) {
    for (int p = 0; p < 4; ++p) {
      beats[b].data[2 * p] = uint16_t(luma.samples[size_t(y) * luma.width + 4 * b + p]);
      beats[b].data[2 * p + 1] = uint16_t(chroma.samples[size_t(y) * luma.width + 4 * b + p]);
    }
  }
  beats.back().last = true;
  return beats;
}

std::vector<Beat> frame_beats(const Plane& luma, const Plane& chroma) {
  std::vector<Beat> beats;
  for (int y = 0; y < luma.height; ++y) {
    auto line = line_beats(luma, chroma, y);
    beats.insert(beats.end(), line.begin(), line.end());
  }
  beats.front().user = true;
  return beats;
}

FrameRegisters layout(int width, int height) {
  FrameRegisters registers;
  registers.width = uint32_t(width);
  registers.height = uint32_t(height);
  registers.ref_base = {0x100000, 0x200000};
  registers.ref_pitch = uint32_t((4 * width + 255) / 256 * 256);
  registers.mv_base = {0x300000, 0x310000};
  registers.mv_pitch = 256;
  return registers;
}

int luma_at(const FrameResult& result, int x, int y) { return result.luma[size_t(y) * result.width + x]; }
int chroma_at(const FrameResult& result, int x, int y) { return result.chroma[size_t(y) * result.width + x]; }

std::vector<int> luma_row(const FrameResult& result, int x0, int y) {
  std::vector<int> row;
  for (int j = 0; j < 8; ++j) row.push_back(luma_at(result, x0 + j, y));
  return row;
}

std::vector<int> chroma_row(const FrameResult& result, int x0, int y) {
  std::vector<int> row;
  for (int j = 0; j < 8; ++j) row.push_back(chroma_at(result, x0 + j, y));
  return row;
}

int vector_x(const FrameResult& result, int r, int b) {
  return int8_t(result.vectors[size_t(r) * (result.width / 8) + b] & 0xff);
}

int vector_y(const FrameResult& result, int r, int b) {
  return int8_t(result.vectors[size_t(r) * (result.width / 8) + b] >> 8);
}

uint32_t sad_at(const FrameResult& result, int r, int b) { return result.sads[size_t(r) * (result.width / 8) + b]; }

std::vector<int> passed_rows(const FrameResult& result) {
  std::vector<int> rows;
  for (size_t r = 0; r < result.row_passed.size(); ++r) {
    if (result.row_passed[r]) rows.push_back(int(r));
  }
  return rows;
}

// frame 0 passes through and becomes the reference of frame 1
struct Pair {
  Model model;
  Memory memory;
  FrameResult first;
  FrameResult second;
  explicit Pair(int range_y = 4) : model(ModelConfig{4096, range_y}) {}
  void run(const FrameRegisters& registers, const Plane& ref_luma, const Plane& ref_chroma, const Plane& luma,
           const Plane& chroma, std::function<void(Memory&)> edit = nullptr) {
    first = model.run_frame(registers, frame_beats(ref_luma, ref_chroma), memory, NO_ERRORS);
    if (edit) edit(memory);
    second = model.run_frame(registers, frame_beats(luma, chroma), memory, NO_ERRORS);
  }
};

void set_vector(Memory& memory, uint32_t address, int x, int y) {
  auto bytes = memory.read_beat(address & ~15u);
  int offset = int(address & 15u);
  bytes[offset] = uint8_t(int8_t(x));
  bytes[offset + 1] = uint8_t(int8_t(y));
  memory.write_beat(address & ~15u, bytes);
}

void test_decision() {
  const int width = 64;
  const int height = 16;
  Plane ref_luma(width, height, [](int x, int y) { return 4 * x + y; });
  Plane shifted(width, height, [](int x, int y) { return 4 * std::min(x + 1, 63) + y; });
  Plane chroma(width, height, [](int, int) { return 512; });

  // no penalties
  {
    Pair pair;
    FrameRegisters registers = layout(width, height);
    pair.run(registers, ref_luma, chroma, shifted, chroma);
    check(pair.second.reference_valid, "decision: second frame has a reference");
    // candidate 4 is zero plus U[0] = (1, 0), the exact shift
    expect_eq(vector_x(pair.second, 0, 0), 1, "decision: block (0,0) x from U[0]");
    expect_eq(vector_y(pair.second, 0, 0), 0, "decision: block (0,0) y");
    expect_eq(sad_at(pair.second, 0, 0), 0, "decision: block (0,0) SAD at the true shift");
    // candidate 5 carries (1, 0) from the left, earlier candidates cost 128 or more
    expect_eq(vector_x(pair.second, 0, 1), 1, "decision: block (0,1) x from the left neighbour");
    expect_eq(sad_at(pair.second, 0, 1), 0, "decision: block (0,1) SAD");
    // zero weights keep the current samples
    expect_eq(luma_at(pair.second, 5, 2), 4 * 6 + 2, "decision: zero weight keeps the current sample");
  }

  // a third frame moved one more pixel finds (1, 0) in the motion field that frame 1 wrote, while spatial
  // and update penalties of 255 leave only the temporal candidates below the zero vector's 128
  {
    Pair pair;
    FrameRegisters registers = layout(width, height);
    pair.run(registers, ref_luma, chroma, shifted, chroma);
    registers.penalty = 0xffff0000u;
    Plane moved(width, height, [](int x, int y) { return 4 * std::min(x + 2, 63) + y; });
    FrameResult third = pair.model.run_frame(registers, frame_beats(moved, chroma), pair.memory, NO_ERRORS);
    expect_eq(vector_x(third, 0, 0), 1, "temporal: vector of frame 1 read back from the motion field");
    expect_eq(sad_at(third, 0, 0), 0, "temporal: SAD at the carried vector");
  }

  // update penalty 127 still beats the zero vector's SAD of 32 * 4 = 128
  {
    Pair pair;
    FrameRegisters registers = layout(width, height);
    registers.penalty = 127u << 24;
    pair.run(registers, ref_luma, chroma, shifted, chroma);
    expect_eq(vector_x(pair.second, 0, 0), 1, "penalty: update 127 beats zero vector at 128");
  }

  // update penalty 128 ties candidate 4 with the zero vector at 128, and the lower index wins
  // spatial penalty 255 keeps candidates 3 and 5 out of the tie
  {
    Pair pair;
    FrameRegisters registers = layout(width, height);
    registers.penalty = (128u << 24) | (255u << 16);
    pair.run(registers, ref_luma, chroma, shifted, chroma);
    expect_eq(vector_x(pair.second, 0, 0), 0, "tie: zero vector wins at equal cost 128");
    expect_eq(sad_at(pair.second, 0, 0), 128, "tie: SAD of the zero vector is 32 * 4");
  }

  // spatial penalty 200 moves block (0,1) to candidate 6 = (1,0) + U[9] = (1,-2), SAD 8 * (0+1+2+2) = 40
  {
    Pair pair;
    FrameRegisters registers = layout(width, height);
    registers.penalty = 200u << 16;
    pair.run(registers, ref_luma, chroma, shifted, chroma);
    expect_eq(vector_x(pair.second, 0, 1), 1, "penalty: spatial 200 moves block (0,1) to candidate 6, x");
    expect_eq(vector_y(pair.second, 0, 1), -2, "penalty: spatial 200 moves block (0,1) to candidate 6, y");
    expect_eq(sad_at(pair.second, 0, 1), 40, "penalty: candidate 6 SAD with lines clamped to 0");
  }
}

void test_borders() {
  const int width = 64;
  const int height = 16;
  Plane ref(width, height, [](int x, int y) { return 64 * y + x; });
  Plane current(width, height, [](int x, int y) { return 64 * y + x; });
  Plane zero(width, height, [](int, int) { return 0; });

  // block (0,0) at (-3,-2) reads columns max(0, j - 3) of lines 0 0 0 1
  for (int i = 0; i < 4; ++i) {
    for (int j = 0; j < 8; ++j) current.at(j, i) = 64 * (i == 3 ? 1 : 0) + std::max(0, j - 3);
  }
  // block (1,0) at (-100,-9) clamps to (-64,-4) and reads column 0 of lines 0 to 3
  for (int i = 0; i < 4; ++i) {
    for (int j = 0; j < 8; ++j) current.at(j, 4 + i) = 64 * i;
  }
  // block (3,7) at (5,3) reads columns min(63, 61 + j) of line 15
  for (int i = 0; i < 4; ++i) {
    for (int j = 0; j < 8; ++j) current.at(56 + j, 12 + i) = 64 * 15 + std::min(63, 61 + j);
  }

  FrameRegisters registers = layout(width, height);
  registers.penalty = 0xffff00ffu;
  registers.luma_weight.fill(64);
  registers.chroma_weight.fill(64);
  Pair pair;
  pair.run(registers, ref, ref, current, zero, [&](Memory& memory) {
    set_vector(memory, registers.mv_base[0], -3, -2);
    set_vector(memory, registers.mv_base[0] + registers.mv_pitch, -100, -9);
    set_vector(memory, registers.mv_base[0] + 3 * registers.mv_pitch + 14, 5, 3);
  });
  const FrameResult& result = pair.second;

  // temporal candidate with SAD 0 and no penalty
  expect_eq(vector_x(result, 0, 0), -3, "border: top left vector x");
  expect_eq(vector_y(result, 0, 0), -2, "border: top left vector y");
  expect_eq(sad_at(result, 0, 0), 0, "border: top left reads clamp per pixel");
  expect_eq(vector_x(result, 1, 0), -64, "border: vector x clamped to -64 as read");
  expect_eq(vector_y(result, 1, 0), -4, "border: vector y clamped to -RANGE_Y as read");
  expect_eq(sad_at(result, 1, 0), 0, "border: left column and line 0 to 3");
  expect_eq(vector_x(result, 3, 7), 5, "border: bottom right vector x");
  expect_eq(vector_y(result, 3, 7), 3, "border: bottom right vector y");
  expect_eq(sad_at(result, 3, 7), 0, "border: bottom right reads clamp per pixel");

  // weight 64 takes the reference chroma, x = -3 rounds down to -4 and pairs below 0 clamp to pair 0
  expect_list(chroma_row(result, 0, 0), {0, 1, 0, 1, 0, 1, 2, 3}, "border: chroma top left, line 0");
  expect_list(chroma_row(result, 0, 3), {64, 65, 64, 65, 64, 65, 66, 67}, "border: chroma top left, line 1");
  // x = -64 reads pair 0 for every column
  expect_list(chroma_row(result, 0, 6), {128, 129, 128, 129, 128, 129, 128, 129}, "border: chroma at x -64");
  // x = 5 rounds down to 4, and columns 64 to 67 clamp to pair 31 (Cb 62, Cr 63)
  expect_list(chroma_row(result, 56, 13), {1020, 1021, 1022, 1023, 1022, 1023, 1022, 1023},
              "border: chroma bottom right");
  // weight 64 takes the reference luma, equal here to the current block
  expect_list(luma_row(result, 56, 12), {1021, 1022, 1023, 1023, 1023, 1023, 1023, 1023},
              "border: luma bottom right");
}

void test_blend_samples() {
  const int width = 64;
  const int height = 16;
  Plane ref_luma(width, height, [](int, int) { return 500; });
  Plane ref_chroma(width, height, [](int, int) { return 512; });
  Plane luma(width, height, [](int, int) { return 500; });
  const int row[8] = {497, 499, 500, 501, 502, 503, 500, 500};
  for (int j = 0; j < 8; ++j) luma.at(j, 0) = row[j];

  // a flat reference makes every candidate equal, so the zero vector decides with SAD 10
  auto run = [&](int weight) {
    FrameRegisters registers = layout(width, height);
    registers.luma_weight.fill(uint8_t(weight));
    Pair pair;
    pair.run(registers, ref_luma, ref_chroma, luma, ref_chroma);
    return pair.second;
  };

  FrameResult keep = run(0);
  expect_eq(sad_at(keep, 0, 0), 10, "blend: SAD of the sample row");
  expect_list(luma_row(keep, 0, 0), {497, 499, 500, 501, 502, 503, 500, 500}, "blend: k = 0 keeps p");

  FrameResult take = run(64);
  expect_list(luma_row(take, 0, 0), {500, 500, 500, 500, 500, 500, 500, 500}, "blend: k = 64 takes q");

  // k = (32 * 64 + 32) >> 6 = 32, so d 3 -> +2, d 1 -> +1, d -1 -> 0, d -2 -> -1, d -3 -> -1
  FrameResult half = run(32);
  expect_list(luma_row(half, 0, 0), {499, 500, 500, 501, 501, 502, 500, 500},
              "blend: k = 32 rounds halves upwards");
}

void test_blend_activity() {
  const int width = 64;
  const int height = 16;
  Plane ref_luma(width, height, [](int, int) { return 500; });
  Plane ref_chroma(width, height, [](int, int) { return 512; });
  Plane luma(width, height, [](int, int) { return 500; });
  Plane chroma(width, height, [](int, int) { return 512; });
  luma.at(1, 0) = 490;
  luma.at(7, 0) = 480;
  luma.at(3, 1) = 300;
  chroma.at(0, 0) = 500;
  chroma.at(2, 0) = 502;

  FrameRegisters registers = layout(width, height);
  for (int i = 0; i < 32; ++i) {
    registers.luma_weight[i] = uint8_t(2 * i);
    registers.chroma_weight[i] = uint8_t(64 - 2 * i);
    registers.sad_factor[i] = uint8_t(64 - 2 * i);
  }
  registers.blend_shift = 4;
  Pair pair;
  pair.run(registers, ref_luma, ref_chroma, luma, chroma);
  const FrameResult& result = pair.second;

  // luma SAD 10 + 20 + 200 = 230, 230 >> 4 = 14, factor 64 - 28 = 36
  expect_eq(sad_at(result, 0, 0), 230, "activity: block SAD");
  // j1 has A 5, w 10, k 6, step +1
  // j7 has A (40 + 20) >> 2 = 15 with d[7] for the missing neighbour, w 30, k 17, step +5
  expect_list(luma_row(result, 0, 0), {500, 491, 500, 500, 500, 500, 500, 485}, "activity: luma line 0");
  // j3 has A 100, which saturates to entry 31, w 62, k 35, and 200 * 35 / 64 rounds to 109
  expect_list(luma_row(result, 0, 1), {500, 500, 500, 409, 500, 500, 500, 500}, "activity: luma line 1");
  // chroma neighbours are 2 apart, j0 has A 11, w 42, k 24, step +5
  // j2 has A 8, w 48, k 27, step +4
  expect_list(chroma_row(result, 0, 0), {505, 512, 506, 512, 512, 512, 512, 512}, "activity: chroma line 0");
}

void test_framing() {
  const int width = 64;
  const int height = 16;
  Plane luma(width, height, [](int x, int y) { return 64 * y + x; });
  Plane chroma(width, height, [](int x, int y) { return 1023 - (64 * y + x); });
  FrameRegisters registers = layout(width, height);

  // clean frame, upper container bits set
  {
    Model model(ModelConfig{});
    Memory memory;
    auto beats = frame_beats(luma, chroma);
    beats[5].data[2] |= 0xfc00;
    FrameResult result = model.run_frame(registers, beats, memory, NO_ERRORS);
    expect_eq(result.status, STATUS_FRAME_DONE, "framing: clean frame raises only FRAME_DONE");
    expect_eq(result.output.size(), 256, "framing: 16 lines of 16 beats");
    expect_eq(result.output[5].data[2], 21, "framing: upper six bits dropped");
    int users = 0;
    int lasts = 0;
    for (size_t i = 0; i < result.output.size(); ++i) {
      users += result.output[i].user;
      lasts += result.output[i].last && i % 16 == 15;
      lasts -= result.output[i].last && i % 16 != 15;
    }
    expect_eq(users, 1, "framing: tuser on the first beat only");
    check(result.output[0].user, "framing: tuser on beat 0");
    expect_eq(lasts, 16, "framing: tlast on every 16th beat only");
  }

  // line 3 ends after 10 beats, line 5 runs to 20 beats
  {
    Model model(ModelConfig{});
    Memory memory;
    std::vector<Beat> beats;
    for (int y = 0; y < height; ++y) {
      auto line = line_beats(luma, chroma, y);
      if (y == 3) {
        line.resize(10);
        line.back().last = true;
      }
      if (y == 5) {
        line.back().last = false;
        for (int k = 0; k < 4; ++k) {
          Beat extra;
          extra.data.fill(7);
          line.push_back(extra);
        }
        line.back().last = true;
      }
      beats.insert(beats.end(), line.begin(), line.end());
    }
    beats.front().user = true;
    FrameResult result = model.run_frame(registers, beats, memory, NO_ERRORS);
    expect_eq(result.status, STATUS_FRAME_DONE | STATUS_LINE_ERROR, "framing: short and long lines");
    // beat 9 holds x 36 to 39, with Y3 at 39, Cb2 at 38 and Cr2 at 39
    expect_eq(luma_at(result, 39, 3), 64 * 3 + 39, "framing: short line keeps its own beats");
    expect_eq(luma_at(result, 40, 3), 64 * 3 + 39, "framing: short line padded with Y3");
    expect_eq(luma_at(result, 63, 3), 64 * 3 + 39, "framing: short line padded to the end");
    expect_eq(chroma_at(result, 40, 3), 1023 - (64 * 3 + 38), "framing: even padding takes Cb2");
    expect_eq(chroma_at(result, 63, 3), 1023 - (64 * 3 + 39), "framing: odd padding takes Cr2");
    expect_eq(luma_at(result, 63, 5), 64 * 5 + 63, "framing: long line keeps its first 16 beats");
    expect_eq(luma_at(result, 0, 6), 64 * 6, "framing: the line after a long line is intact");
    expect_eq(luma_at(result, 63, 15), 64 * 15 + 63, "framing: last line intact");
  }

  // the next frame starts after 6 lines and 5 beats
  {
    Model model(ModelConfig{});
    Memory memory;
    std::vector<Beat> beats;
    for (int y = 0; y < 7; ++y) {
      auto line = line_beats(luma, chroma, y);
      if (y == 6) line.resize(5);
      beats.insert(beats.end(), line.begin(), line.end());
    }
    beats.front().user = true;
    FrameResult result = model.run_frame(registers, beats, memory, NO_ERRORS);
    expect_eq(result.status, STATUS_FRAME_DONE | STATUS_LINE_ERROR | STATUS_FRAME_ERROR,
              "framing: early frame start");
    expect_eq(result.output.size(), 256, "framing: early frame still has 16 lines");
    // beat 4 holds x 16 to 19
    expect_eq(luma_at(result, 19, 6), 64 * 6 + 19, "framing: line in progress keeps its beats");
    expect_eq(luma_at(result, 20, 6), 64 * 6 + 19, "framing: line in progress padded with Y3");
    expect_eq(luma_at(result, 20, 15), 64 * 6 + 19, "framing: last line repeated to the end");
    expect_eq(chroma_at(result, 33, 11), 1023 - (64 * 6 + 19), "framing: repeated line keeps Cr2 padding");
    expect_eq(luma_at(result, 5, 5), 64 * 5 + 5, "framing: lines before the cut intact");
  }

  // beats after the 16th line
  {
    Model model(ModelConfig{});
    Memory memory;
    auto beats = frame_beats(luma, chroma);
    auto extra = line_beats(luma, chroma, 0);
    beats.insert(beats.end(), extra.begin(), extra.begin() + 3);
    FrameResult result = model.run_frame(registers, beats, memory, NO_ERRORS);
    expect_eq(result.status, STATUS_FRAME_DONE | STATUS_FRAME_ERROR, "framing: beats past HEIGHT lines");
    expect_eq(luma_at(result, 63, 15), 64 * 15 + 63, "framing: stray beats do not touch the frame");
    expect_eq(model.drop_stray(extra), STATUS_FRAME_ERROR, "framing: stray beats before a frame");
    expect_eq(model.drop_stray({}), 0, "framing: no stray beats");
  }
}

void test_configuration() {
  const int width = 64;
  const int height = 16;
  Plane luma(width, height, [](int x, int y) { return 64 * y + x; });
  Plane chroma(width, height, [](int, int) { return 512; });
  auto beats = frame_beats(luma, chroma);

  struct Case {
    const char* name;
    std::function<void(FrameRegisters&)> edit;
    bool error;
  };
  const std::vector<Case> cases = {
      {"REF_PITCH below 4 * WIDTH", [](FrameRegisters& r) { r.ref_pitch = 0; }, true},
      {"MV_PITCH below one beat", [](FrameRegisters& r) { r.mv_pitch = 0; }, true},
      // 0xfffff000 + 15 * 256 + 256 is exactly 2^32
      {"REF_BASE1 ending at 2^32", [](FrameRegisters& r) { r.ref_base[1] = 0xfffff000u; }, false},
      {"REF_BASE1 past 2^32", [](FrameRegisters& r) { r.ref_base[1] = 0xfffff100u; }, true},
      // 0xfffffc00 + 3 * 256 + 16 ends below 2^32, 0xfffffd00 ends 16 bytes past it
      {"MV_BASE0 below 2^32", [](FrameRegisters& r) { r.mv_base[0] = 0xfffffc00u; }, false},
      {"MV_BASE0 past 2^32", [](FrameRegisters& r) { r.mv_base[0] = 0xfffffd00u; }, true},
  };
  for (const Case& item : cases) {
    FrameRegisters registers = layout(width, height);
    item.edit(registers);
    Model model(ModelConfig{});
    Memory memory;
    FrameResult first = model.run_frame(registers, beats, memory, NO_ERRORS);
    FrameResult second = model.run_frame(registers, beats, memory, NO_ERRORS);
    std::string name = std::string("config: ") + item.name;
    check(second.config_error == item.error, name);
    if (item.error) {
      check(first.reads.empty() && first.writes.empty() && memory.beats().empty(), name + ", no memory traffic");
      expect_eq(second.status, STATUS_FRAME_DONE | STATUS_CONFIG_ERROR, name + ", status");
      check(!second.reference_valid, name + ", no reference");
      expect_eq(passed_rows(second).size(), 4, name + ", every row passed");
      check(second.luma == first.luma && second.luma[70] == 70, name + ", output is the input");
    } else {
      check(second.reference_valid, name + ", reference");
    }
  }

  // a good frame after a configuration error has no reference
  {
    Model model(ModelConfig{});
    Memory memory;
    FrameRegisters good = layout(width, height);
    FrameRegisters bad = good;
    bad.ref_pitch = 0;
    model.run_frame(good, beats, memory, NO_ERRORS);
    model.run_frame(bad, beats, memory, NO_ERRORS);
    FrameResult after = model.run_frame(good, beats, memory, NO_ERRORS);
    check(!after.reference_valid && after.reads.empty(), "config: frame after an error has no reference");
    // the select toggled at both earlier frames, so this frame writes buffer 0 again
    expect_eq(after.writes.front().address, good.ref_base[0], "config: error frame still toggles the select");
  }
}

void test_validity() {
  const int width = 64;
  const int height = 16;
  Plane luma(width, height, [](int x, int y) { return 64 * y + x; });
  Plane chroma(width, height, [](int, int) { return 512; });
  Plane wide_luma(128, height, [](int x, int y) { return 64 * y + x / 2; });
  Plane wide_chroma(128, height, [](int, int) { return 512; });
  auto beats = frame_beats(luma, chroma);
  auto wide_beats = frame_beats(wide_luma, wide_chroma);
  FrameRegisters narrow = layout(width, height);
  FrameRegisters wide = layout(128, height);
  wide.ref_pitch = narrow.ref_pitch = 512;

  Model model(ModelConfig{});
  Memory memory;
  std::vector<FrameResult> results;
  results.push_back(model.run_frame(narrow, beats, memory, NO_ERRORS));
  results.push_back(model.run_frame(narrow, beats, memory, NO_ERRORS));
  results.push_back(model.run_frame(wide, wide_beats, memory, NO_ERRORS));
  results.push_back(model.run_frame(wide, wide_beats, memory, NO_ERRORS));
  model.enable_rise();
  results.push_back(model.run_frame(wide, wide_beats, memory, NO_ERRORS));
  results.push_back(model.run_frame(wide, wide_beats, memory, NO_ERRORS));
  FrameRegisters moved = wide;
  moved.mv_base[1] += 0x1000;
  results.push_back(model.run_frame(moved, wide_beats, memory, NO_ERRORS));
  model.reset();
  results.push_back(model.run_frame(moved, wide_beats, memory, NO_ERRORS));
  results.push_back(model.run_frame(moved, wide_beats, memory, NO_ERRORS));

  const bool valid[] = {false, true, false, true, false, true, false, false, true};
  // select toggles every frame and clears at reset, not at an enable rise
  const int write_buffer[] = {0, 1, 0, 1, 0, 1, 0, 0, 1};
  for (size_t n = 0; n < results.size(); ++n) {
    std::string name = "validity: frame " + std::to_string(n);
    expect_eq(results[n].reference_valid, valid[n], name + " reference");
    expect_eq(results[n].reads.empty(), !valid[n], name + " reads only with a reference");
    uint32_t base = n < 2 ? narrow.ref_base[write_buffer[n]] : wide.ref_base[write_buffer[n]];
    expect_eq(results[n].writes.front().address, base, name + " write buffer");
    if (valid[n]) {
      expect_eq(results[n].reads.front().address, narrow.ref_base[1 - write_buffer[n]], name + " read buffer");
    }
    expect_eq(passed_rows(results[n]).size(), valid[n] ? 0 : 4, name + " rows passed");
  }
}

void test_bursts() {
  // 72 pixels: 18 beats a line in bursts of 16 and 2, motion field row of 9 vectors in 2 beats
  const int width = 72;
  const int height = 16;
  Plane luma(width, height, [](int x, int y) { return 64 * y + x; });
  Plane chroma(width, height, [](int, int) { return 512; });
  FrameRegisters registers = layout(width, height);
  Model model(ModelConfig{});
  Memory memory;
  memory.fill.fill(0xee);
  FrameResult result = model.run_frame(registers, frame_beats(luma, chroma), memory, NO_ERRORS);

  expect_eq(result.writes.size(), 16 * 2 + 4, "bursts: two per line, one per motion field row");
  expect_eq(result.writes[0].address, registers.ref_base[0], "bursts: line 0 first burst");
  expect_eq(result.writes[0].beats, 16, "bursts: first burst of 16 beats");
  expect_eq(result.writes[1].address, registers.ref_base[0] + 256, "bursts: second burst at +256");
  expect_eq(result.writes[1].beats, 2, "bursts: last burst shorter");
  expect_eq(result.writes[2].address, registers.ref_base[0] + registers.ref_pitch, "bursts: line 1 at the pitch");
  expect_eq(result.writes[8].address, registers.mv_base[0], "bursts: motion field row after its four lines");
  expect_eq(result.writes[8].beats, 2, "bursts: motion field row of 2 beats");

  // reads go strip by strip, 16 beats of lines 0 to 3, then their last 2 beats, then motion field row 0
  FrameResult next = model.run_frame(registers, frame_beats(luma, chroma), memory, NO_ERRORS);
  std::vector<int> order;
  for (size_t i = 0; i < 9; ++i) order.push_back(int(next.reads[i].address - registers.ref_base[0]));
  const int pitch = int(registers.ref_pitch);
  expect_list(order, {0, pitch, 2 * pitch, 3 * pitch, 256, pitch + 256, 2 * pitch + 256, 3 * pitch + 256,
                      int(registers.mv_base[0] - registers.ref_base[0])},
              "bursts: read order of tile row 0");
  expect_eq(next.reads[4].beats, 2, "bursts: second strip of 2 beats");

  // Cb at container 1, Cr at container 3 of the written beat
  auto beat = memory.read_beat(registers.ref_base[0] + registers.ref_pitch + 16);
  expect_eq(beat[0] | (beat[1] << 8), 64 + 4, "bursts: Y0 of line 1 beat 1");
  expect_eq(beat[2] | (beat[3] << 8), 512, "bursts: Cb0 in container 1");
  auto vectors = memory.read_beat(registers.mv_base[0] + 16);
  bool zero = true;
  for (uint8_t byte : vectors) zero = zero && byte == 0;
  check(zero, "bursts: vectors past Wb written as zero");
}

void test_errors() {
  // 128 by 32 gives two bursts a line and 8 tile rows
  const int width = 128;
  const int height = 32;
  Plane luma(width, height, [](int x, int y) { return (37 * x + 11 * y) % 1024; });
  Plane shifted(width, height, [](int x, int y) { return (37 * std::min(x + 1, 127) + 11 * y) % 1024; });
  Plane chroma(width, height, [](int, int) { return 512; });
  FrameRegisters registers = layout(width, height);
  registers.luma_weight.fill(32);

  auto run = [&](int range_y, const ErrorRule& second_rule, const ErrorRule& third_rule) {
    Model model(ModelConfig{4096, range_y});
    Memory memory;
    std::vector<FrameResult> results;
    results.push_back(model.run_frame(registers, frame_beats(luma, chroma), memory, NO_ERRORS));
    results.push_back(model.run_frame(registers, frame_beats(shifted, chroma), memory, second_rule));
    results.push_back(model.run_frame(registers, frame_beats(luma, chroma), memory, third_rule));
    return results;
  };
  auto read_at = [](uint32_t target) {
    return ErrorRule([target](uint32_t address, bool write) { return !write && address == target; });
  };
  auto write_at = [](uint32_t target) {
    return ErrorRule([target](uint32_t address, bool write) { return write && address == target; });
  };
  const uint32_t pitch = registers.ref_pitch;

  // line 9 is in tile row 2, so rows from 2 - 1 pass
  {
    uint32_t address = registers.ref_base[0] + 9 * pitch + 256;
    auto results = run(4, read_at(address), NO_ERRORS);
    const FrameResult& result = results[1];
    expect_list(passed_rows(result), {1, 2, 3, 4, 5, 6, 7}, "errors: reference line 9, K 1");
    check(result.read_error && result.read_error_address == address, "errors: read error address");
    expect_eq(result.status, STATUS_FRAME_DONE | STATUS_READ_ERROR, "errors: read error status");
    expect_eq(result.reads.size(), 32 * 2 + 8, "errors: every line still read once");
    expect_eq(vector_x(result, 0, 0), 1, "errors: row 0 still estimated");
    bool zero = true;
    for (int b = 0; b < width / 8; ++b) zero = zero && result.vectors[16 + b] == 0 && result.sads[16 + b] == 0;
    check(zero, "errors: passed row has zero vectors and SADs");
    expect_eq(luma_at(result, 17, 5), shifted.at(17, 5), "errors: passed row keeps the current sample");
    check(results[2].reference_valid && results[2].status == STATUS_FRAME_DONE,
          "errors: the next frame reads normally");
  }
  // two failing lines, where line 9 is read before line 20 and decides the address
  {
    uint32_t early = registers.ref_base[0] + 9 * pitch;
    uint32_t late = registers.ref_base[0] + 20 * pitch;
    auto both = ErrorRule([=](uint32_t address, bool write) {
      return !write && (address == late || address == early);
    });
    auto results = run(4, both, NO_ERRORS);
    expect_list(passed_rows(results[1]), {1, 2, 3, 4, 5, 6, 7}, "errors: two lines, the earlier tile row decides");
    expect_eq(results[1].read_error_address, early, "errors: first failing read in issue order");
  }
  // with RANGE_Y 8, line 21 in tile row 5 passes rows from 3
  {
    auto results = run(8, read_at(registers.ref_base[0] + 21 * pitch), NO_ERRORS);
    expect_list(passed_rows(results[1]), {3, 4, 5, 6, 7}, "errors: reference line 21, K 2");
  }
  // the last tile row passes only row 6 on
  {
    auto results = run(4, read_at(registers.ref_base[0] + 31 * pitch), NO_ERRORS);
    expect_list(passed_rows(results[1]), {6, 7}, "errors: reference line 31, K 1");
  }
  // motion field row 3 passes rows from 2, row 0 from 0
  {
    auto results = run(4, read_at(registers.mv_base[0] + 3 * registers.mv_pitch), NO_ERRORS);
    expect_list(passed_rows(results[1]), {2, 3, 4, 5, 6, 7}, "errors: motion field row 3");
    auto first = run(4, read_at(registers.mv_base[0]), NO_ERRORS);
    expect_list(passed_rows(first[1]), {0, 1, 2, 3, 4, 5, 6, 7}, "errors: motion field row 0");
  }
  // a write error on line 13 (tile row 3) in frame 1 passes rows from 2 in frame 2
  {
    uint32_t address = registers.ref_base[1] + 13 * pitch;
    Model model(ModelConfig{});
    Memory memory;
    model.run_frame(registers, frame_beats(luma, chroma), memory, NO_ERRORS);
    FrameResult written = model.run_frame(registers, frame_beats(shifted, chroma), memory, write_at(address));
    check(written.write_error && written.write_error_address == address, "errors: write error address");
    expect_eq(written.status, STATUS_FRAME_DONE | STATUS_WRITE_ERROR, "errors: write error status");
    check(memory.beats().count(address) == 0, "errors: failed write burst leaves memory unchanged");
    check(memory.beats().count(address + 256) == 1, "errors: other burst of the line written");
    FrameResult next = model.run_frame(registers, frame_beats(luma, chroma), memory, NO_ERRORS);
    expect_list(passed_rows(next), {2, 3, 4, 5, 6, 7}, "errors: write error on line 13 read as tile row 3");
    expect_eq(next.status, STATUS_FRAME_DONE, "errors: earlier write error sets no read error");
  }
  // a write error on motion field row 5 passes rows from 4 in the next frame
  {
    auto results = run(4, write_at(registers.mv_base[1] + 5 * registers.mv_pitch), NO_ERRORS);
    expect_list(passed_rows(results[2]), {4, 5, 6, 7}, "errors: write error on motion field row 5");
  }
}

}  // namespace

int main() {
  test_decision();
  test_borders();
  test_blend_samples();
  test_blend_activity();
  test_framing();
  test_configuration();
  test_validity();
  test_bursts();
  test_errors();
  std::printf("tnr model: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
