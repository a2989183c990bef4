#include <cstdlib>
#include <fstream>
#include <sstream>

#include "tnr_tests.h"

namespace fbd {
namespace tnr {
namespace tests {

namespace {

// the integers after "key": in a JSON text, one for a number and several for a list
std::vector<long> json_numbers(const std::string &text, const std::string &key) {
  std::vector<long> numbers;
  size_t at = text.find("\"" + key + "\"");
  if (at == std::string::npos) return numbers;
  at = text.find(':', at) + 1;
  while (at < text.size() && (text[at] == ' ' || text[at] == '\n')) ++at;
  bool list = at < text.size() && text[at] == '[';
  size_t end = list ? text.find(']', at) : at;
  if (list) ++at;
  do {
    char *next = nullptr;
    long value = std::strtol(text.c_str() + at, &next, 10);
    if (next == text.c_str() + at) break;
    numbers.push_back(value);
    at = static_cast<size_t>(next - text.c_str());
    while (at < text.size() && (text[at] == ',' || text[at] == ' ' || text[at] == '\n')) ++at;
  } while (list && at < end);
  return numbers;
}

// tables, shifts and penalties of a register file written with the sequence
bool load_registers(const std::string &path, FrameRegisters &registers, std::string &error) {
  std::ifstream file(path);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  std::stringstream buffer;
  buffer << file.rdbuf();
  std::string text = buffer.str();
  const std::pair<const char *, std::array<uint8_t, TABLE_ENTRIES> *> tables[] = {
      {"luma_weight", &registers.luma_weight},
      {"chroma_weight", &registers.chroma_weight},
      {"sad_factor", &registers.sad_factor}};
  for (const auto &table : tables) {
    std::vector<long> values = json_numbers(text, table.first);
    if (values.size() != TABLE_ENTRIES) {
      error = path + ": " + table.first + " does not hold 32 entries";
      return false;
    }
    for (size_t entry = 0; entry < values.size(); ++entry) (*table.second)[entry] = static_cast<uint8_t>(values[entry]);
  }
  std::vector<long> sad_shift = json_numbers(text, "sad_shift");
  std::vector<long> activity_shift = json_numbers(text, "activity_shift");
  std::vector<long> penalty = json_numbers(text, "penalty");
  if (sad_shift.size() != 1 || activity_shift.size() != 1 || penalty.size() != 4) {
    error = path + ": sad_shift, activity_shift or the four penalties missing";
    return false;
  }
  registers.blend_shift = static_cast<uint32_t>(sad_shift[0] | (activity_shift[0] << 8));
  registers.penalty = 0;
  for (size_t kind = 0; kind < 4; ++kind) registers.penalty |= static_cast<uint32_t>(penalty[kind]) << (8 * kind);
  return true;
}

}  // namespace

// a sequence file through the design with the realistic setup, and the design's output and motion field written
// back for the picture-quality checks
TNR_TEST(sequence) {
  if (options.sequence.empty()) {
    bench.fail("the sequence test needs --sequence FILE");
    return;
  }
  std::vector<Picture> pictures;
  std::string error;
  if (!tb::read_sequence(options.sequence, pictures, error)) {
    bench.fail(error);
    return;
  }
  const int width = pictures.front().width;
  const int height = pictures.front().height;
  if (width < 64 || width > bench.config().max_line || height < 16) {
    bench.fail("a sequence of " + std::to_string(width) + "x" + std::to_string(height) + " does not fit this build");
    return;
  }

  FrameRegisters registers = frame_setup(width, height);
  if (!options.registers.empty() && !load_registers(options.registers, registers, error)) {
    bench.fail(error);
    return;
  }
  set_memory(bench, 100, 50, 80);
  bench.source.set_random(95);
  start(bench, registers);
  for (const Picture &picture : pictures) bench.send_frame(tb::picture_beats(picture), 100);
  bench.drain(20000000);

  // SADs and passed rows are not visible at the ports, so they come from the model. The vectors are read back
  // from the motion field the design wrote.
  std::vector<Picture> outputs;
  std::vector<tb::VectorFrame> fields;
  for (const tb::FrameRecord &frame : bench.board.frames()) {
    outputs.push_back(tb::beats_picture(frame.received, width, height));
    tb::VectorFrame field;
    field.vectors = frame.vectors;
    field.sads = frame.expected.sads;
    for (bool passed : frame.expected.row_passed) field.row_passed.push_back(passed ? 1 : 0);
    size_t blocks = static_cast<size_t>(width / 8 * (height / 4));
    if (field.vectors.size() != blocks || field.sads.size() != blocks ||
        field.row_passed.size() != static_cast<size_t>(height / 4))
      bench.fail("frame " + std::to_string(frame.index) + ": motion field, SADs or passed rows of the wrong size");
    fields.push_back(std::move(field));
  }
  if (outputs.size() != pictures.size()) bench.fail("fewer output frames than input frames");
  if (!options.output.empty() && !tb::write_sequence(options.output, outputs, error)) bench.fail(error);
  if (!options.vectors.empty() && !tb::write_vectors(options.vectors, width / 8, height / 4, fields, error))
    bench.fail(error);
}

}  // namespace tests
}  // namespace tnr
}  // namespace fbd
