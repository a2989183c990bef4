#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <vector>

namespace fbd {
namespace tnr {

constexpr int BEAT_BYTES = 16;
constexpr int CONTAINERS = 8;
constexpr int TABLE_ENTRIES = 32;

// status bits, as in the STATUS register
constexpr uint32_t STATUS_FRAME_DONE = 1u << 0;
constexpr uint32_t STATUS_LATE_LINE = 1u << 1;
constexpr uint32_t STATUS_LINE_ERROR = 1u << 2;
constexpr uint32_t STATUS_FRAME_ERROR = 1u << 3;
constexpr uint32_t STATUS_READ_ERROR = 1u << 4;
constexpr uint32_t STATUS_WRITE_ERROR = 1u << 5;
constexpr uint32_t STATUS_CONFIG_ERROR = 1u << 6;

struct ModelConfig {
  int max_line = 4096;
  int range_y = 4;
};

// register values taken at a frame start
struct FrameRegisters {
  uint32_t width = 64;
  uint32_t height = 16;
  uint32_t output_delay = 0;
  uint32_t penalty = 0;
  uint32_t blend_shift = 0;
  std::array<uint32_t, 2> ref_base{};
  uint32_t ref_pitch = 0;
  std::array<uint32_t, 2> mv_base{};
  uint32_t mv_pitch = 0;
  std::array<uint8_t, TABLE_ENTRIES> luma_weight{};
  std::array<uint8_t, TABLE_ENTRIES> chroma_weight{};
  std::array<uint8_t, TABLE_ENTRIES> sad_factor{};
  FrameRegisters() { sad_factor.fill(64); }
};

// one stream beat: containers from the least significant, Y0 Cb0 Y1 Cr0 Y2 Cb2 Y3 Cr2
struct Beat {
  std::array<uint16_t, CONTAINERS> data{};
  bool last = false;
  bool user = false;
};

// a burst on the memory bus, reads and writes alike
struct Burst {
  uint32_t address = 0;
  int beats = 0;
  bool error = false;
};

// byte-addressed system memory, kept as whole beats
class Memory {
 public:
  std::array<uint8_t, BEAT_BYTES> read_beat(uint32_t address) const;
  void write_beat(uint32_t address, const std::array<uint8_t, BEAT_BYTES>& data);
  const std::map<uint32_t, std::array<uint8_t, BEAT_BYTES>>& beats() const { return beats_; }
  std::array<uint8_t, BEAT_BYTES> fill{};  // contents of a beat never written

 private:
  std::map<uint32_t, std::array<uint8_t, BEAT_BYTES>> beats_;
};

// true when the burst at this address answers with an error response; a write burst that errs leaves memory
// unchanged, a read burst that errs returns data the block must not use
using ErrorRule = std::function<bool(uint32_t address, bool write)>;

struct FrameResult {
  int width = 0;
  int height = 0;
  std::vector<Beat> output;          // every output beat of the frame, with last and user set
  std::vector<uint16_t> luma;        // width * height, row-major
  std::vector<uint16_t> chroma;      // width * height, Cb at even x and Cr at odd x
  std::vector<uint16_t> vectors;     // (width / 8) * (height / 4), raw 16-bit, x in bits 7:0 and y in 15:8
  std::vector<uint32_t> sads;        // SAD of each decided vector, 0 in rows passed through
  std::vector<bool> row_passed;      // height / 4 entries, true where the block row was passed through
  bool reference_valid = false;
  bool config_error = false;
  uint32_t status = 0;               // sticky status bits raised by this frame
  bool read_error = false;
  uint32_t read_error_address = 0;   // first read burst with an error in this frame
  bool write_error = false;
  uint32_t write_error_address = 0;  // first write burst with an error in this frame
  std::vector<Burst> reads;          // reference and motion field reads, in the order the model makes them
  std::vector<Burst> writes;         // reference and motion field writes
};

class Model {
 public:
  explicit Model(const ModelConfig& config);

  // rst_n or a soft reset: no valid reference, frame-select bit 0
  void reset();
  // a rise of CTRL.ENABLE: the next frame has no valid reference
  void enable_rise();

  // beats accepted outside a frame (before the first frame start, or after a frame's HEIGHT lines): dropped,
  // returns the status bits they raise
  uint32_t drop_stray(const std::vector<Beat>& beats);

  // one frame: its beats from the beat with user set up to, not including, the next frame's first beat. The
  // framing rules (padding, dropping, repeating the last line) are applied here. memory is read for the
  // reference and written with the output and motion field.
  FrameResult run_frame(const FrameRegisters& registers, const std::vector<Beat>& beats, Memory& memory,
                        const ErrorRule& error_rule);

  const ModelConfig& config() const { return config_; }

 private:
  ModelConfig config_;
  bool have_previous_ = false;
  FrameRegisters previous_;
  bool previous_config_error_ = false;
  bool frame_select_ = false;
  // tile rows and motion field rows whose writes erred in the previous frame
  std::vector<int> previous_write_error_lines_;
  std::vector<int> previous_write_error_vector_rows_;
};

}  // namespace tnr
}  // namespace fbd
