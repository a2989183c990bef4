#include <cctype>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <iostream>
#include <map>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "fbd_tnr_model.h"

using namespace fbd::tnr;

namespace {

// flat JSON objects whose values are numbers or arrays of numbers
class FlatJson {
 public:
  explicit FlatJson(const std::string& text) : text_(text) {
    expect('{');
    if (peek() == '}') return;
    while (true) {
      std::string key = string();
      expect(':');
      values_[key] = value();
      if (peek() == ',') {
        ++position_;
        continue;
      }
      expect('}');
      return;
    }
  }

  bool has(const std::string& key) const { return values_.count(key) != 0; }

  long long number(const std::string& key) const {
    const auto& found = at(key);
    if (found.size() != 1) fail("'" + key + "' is not a number");
    return found[0];
  }

  std::vector<long long> array(const std::string& key) const { return at(key); }

 private:
  [[noreturn]] void fail(const std::string& what) const { throw std::runtime_error("json: " + what); }

  const std::vector<long long>& at(const std::string& key) const {
    auto found = values_.find(key);
    if (found == values_.end()) fail("missing '" + key + "'");
    return found->second;
  }

  char peek() {
    while (position_ < text_.size() && std::isspace(static_cast<unsigned char>(text_[position_]))) ++position_;
    if (position_ == text_.size()) fail("unexpected end");
    return text_[position_];
  }

  void expect(char wanted) {
    if (peek() != wanted) fail(std::string("expected '") + wanted + "' at offset " + std::to_string(position_));
    ++position_;
  }

  std::string string() {
    expect('"');
    size_t end = text_.find('"', position_);
    if (end == std::string::npos) fail("unterminated string");
    std::string result = text_.substr(position_, end - position_);
    position_ = end + 1;
    return result;
  }

  long long integer() {
    peek();
    size_t used = 0;
    long long result = std::stoll(text_.substr(position_), &used);
    if (position_ + used < text_.size() && std::strchr(".eE", text_[position_ + used])) fail("not an integer");
    position_ += used;
    return result;
  }

  std::vector<long long> value() {
    if (peek() != '[') return {integer()};
    ++position_;
    std::vector<long long> result;
    if (peek() == ']') {
      ++position_;
      return result;
    }
    while (true) {
      result.push_back(integer());
      if (peek() == ',') {
        ++position_;
        continue;
      }
      expect(']');
      return result;
    }
  }

  std::string text_;
  size_t position_ = 0;
  std::map<std::string, std::vector<long long>> values_;
};

std::string read_text(const std::string& path) {
  std::ifstream file(path);
  if (!file) throw std::runtime_error("cannot open " + path);
  std::stringstream text;
  text << file.rdbuf();
  return text.str();
}

void read_exact(std::istream& stream, void* data, size_t bytes, const std::string& what) {
  stream.read(static_cast<char*>(data), std::streamsize(bytes));
  if (size_t(stream.gcount()) != bytes) throw std::runtime_error("short read in " + what);
}

void fill_table(std::array<uint8_t, TABLE_ENTRIES>& table, const FlatJson& json, const std::string& key) {
  auto values = json.array(key);
  if (values.size() != TABLE_ENTRIES) throw std::runtime_error(key + " needs 32 entries");
  for (int i = 0; i < TABLE_ENTRIES; ++i) {
    if (values[i] < 0 || values[i] > 64) throw std::runtime_error(key + " entry out of 0..64");
    table[i] = uint8_t(values[i]);
  }
}

uint32_t round_up(uint32_t value, uint32_t step) { return (value + step - 1) / step * step; }

int usage() {
  std::cerr << "usage: tnr_model_run --sequence IN --registers JSON --output OUT --vectors VEC"
               " [--range-y N] [--max-line N]\n";
  return 2;
}

}  // namespace

int main(int argc, char** argv) {
  std::map<std::string, std::string> options = {{"--range-y", "4"}, {"--max-line", "4096"}};
  for (int i = 1; i + 1 < argc; i += 2) options[argv[i]] = argv[i + 1];
  if (argc % 2 == 0) return usage();
  for (const char* required : {"--sequence", "--registers", "--output", "--vectors"}) {
    if (!options.count(required)) return usage();
  }

  try {
    ModelConfig config;
    config.range_y = std::stoi(options["--range-y"]);
    config.max_line = std::stoi(options["--max-line"]);

    std::ifstream input(options["--sequence"], std::ios::binary);
    if (!input) throw std::runtime_error("cannot open " + options["--sequence"]);
    std::string magic;
    std::string header;
    std::getline(input, magic);
    std::getline(input, header);
    if (magic != "FBDSEQ1") throw std::runtime_error("not a sequence file");
    FlatJson size(header);
    const int width = int(size.number("width"));
    const int height = int(size.number("height"));
    const int frames = int(size.number("frames"));

    FlatJson json(read_text(options["--registers"]));
    FrameRegisters registers;
    registers.width = uint32_t(width);
    registers.height = uint32_t(height);
    fill_table(registers.luma_weight, json, "luma_weight");
    fill_table(registers.chroma_weight, json, "chroma_weight");
    fill_table(registers.sad_factor, json, "sad_factor");
    registers.blend_shift = uint32_t(json.number("sad_shift") | (json.number("activity_shift") << 8));
    if (json.has("penalty")) {
      auto penalty = json.array("penalty");
      if (penalty.size() != 4) throw std::runtime_error("penalty needs zero, temporal, spatial and update");
      for (int k = 0; k < 4; ++k) registers.penalty |= uint32_t(penalty[k] & 0xff) << (8 * k);
    }
    registers.ref_pitch = round_up(4 * uint32_t(width), 256);
    registers.mv_pitch = round_up(16 * ((uint32_t(width) / 8 + 7) / 8), 256);
    registers.ref_base = {0x10000000, 0x20000000};
    registers.mv_base = {0x30000000, 0x38000000};

    std::ofstream output(options["--output"], std::ios::binary);
    std::ofstream vectors(options["--vectors"], std::ios::binary);
    if (!output || !vectors) throw std::runtime_error("cannot write the outputs");
    output << "FBDSEQ1\n"
           << "{\"width\": " << width << ", \"height\": " << height << ", \"frames\": " << frames << "}\n";
    vectors << "FBDVEC1\n"
            << "{\"wb\": " << width / 8 << ", \"hb\": " << height / 4 << ", \"frames\": " << frames << "}\n";

    Model model(config);
    Memory memory;
    const ErrorRule no_errors = [](uint32_t, bool) { return false; };
    const size_t samples = size_t(width) * height;
    std::vector<uint16_t> luma(samples);
    std::vector<uint16_t> chroma(samples);

    for (int frame = 0; frame < frames; ++frame) {
      read_exact(input, luma.data(), 2 * samples, "frame " + std::to_string(frame));
      read_exact(input, chroma.data(), 2 * samples, "frame " + std::to_string(frame));

      std::vector<Beat> beats(samples / 4);
      for (size_t b = 0; b < beats.size(); ++b) {
        for (int p = 0; p < 4; ++p) {
          beats[b].data[2 * p] = luma[4 * b + p];
          beats[b].data[2 * p + 1] = chroma[4 * b + p];
        }
        beats[b].last = (b + 1) % size_t(width / 4) == 0;
      }
      beats[0].user = true;

      FrameResult result = model.run_frame(registers, beats, memory, no_errors);
      output.write(reinterpret_cast<const char*>(result.luma.data()), std::streamsize(2 * samples));
      output.write(reinterpret_cast<const char*>(result.chroma.data()), std::streamsize(2 * samples));
      vectors.write(reinterpret_cast<const char*>(result.vectors.data()), std::streamsize(2 * result.vectors.size()));
      vectors.write(reinterpret_cast<const char*>(result.sads.data()), std::streamsize(4 * result.sads.size()));
      for (bool passed : result.row_passed) vectors.put(passed ? 1 : 0);

      int passed_rows = 0;
      for (bool passed : result.row_passed) passed_rows += passed;
      std::printf("frame %d: reference %s, rows passed %d of %d, status 0x%x\n", frame,
                  result.reference_valid ? "valid" : "invalid", passed_rows, height / 4, result.status);
    }
    if (!output || !vectors) throw std::runtime_error("write failed");
  } catch (const std::exception& error) {
    std::fprintf(stderr, "tnr_model_run: %s\n", error.what());
    return 1;
  }
  return 0;
}
