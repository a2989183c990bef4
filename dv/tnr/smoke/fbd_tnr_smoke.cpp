#include <algorithm>
#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vfbd_tnr_top.h"
#include "verilated.h"

namespace {

constexpr int kWidth = 64;
constexpr int kHeight = 16;
constexpr int kLineBeats = kWidth / 4;
constexpr int kFrames = 2;
constexpr int kContainers = 8;
constexpr int kLinePeriod = 200;
constexpr int kMemoryLatency = 20;
constexpr uint64_t kCycleLimit = 100000;
constexpr int kMaxReported = 12;

// registers
constexpr uint32_t kRegCtrl = 0x000;
constexpr uint32_t kRegStatus = 0x004;
constexpr uint32_t kRegFrameCount = 0x00c;
constexpr uint32_t kRegWidth = 0x020;
constexpr uint32_t kRegHeight = 0x024;
constexpr uint32_t kRegOutputDelay = 0x028;
constexpr uint32_t kRegRefBase0 = 0x040;
constexpr uint32_t kRegRefBase1 = 0x044;
constexpr uint32_t kRegRefPitch = 0x048;
constexpr uint32_t kRegMvBase0 = 0x050;
constexpr uint32_t kRegMvBase1 = 0x054;
constexpr uint32_t kRegMvPitch = 0x058;
constexpr uint32_t kRegLumaWeight = 0x100;
constexpr uint32_t kRegChromaWeight = 0x180;
constexpr uint32_t kRegSadFactor = 0x200;
constexpr int kTableEntries = 32;

constexpr uint32_t kCtrlEnable = 1u << 0;
constexpr uint32_t kStatusLateLine = 1u << 1;
constexpr uint32_t kStatusErrors = 0x7c;  // line, frame, read, write and configuration errors

// frame layout in system memory
constexpr uint32_t kRefBase0 = 0x00100000;
constexpr uint32_t kRefBase1 = 0x00200000;
constexpr uint32_t kRefPitch = 0x100;
constexpr uint32_t kMvBase0 = 0x00300000;
constexpr uint32_t kMvBase1 = 0x00310000;
constexpr uint32_t kMvPitch = 0x100;

// With lines every P cycles the release delay must be at least 3 * P + WIDTH / 4 + WIDTH + 64 (744 here),
// and below 8 * P - 64 (1,536) to keep the output buffers from stalling the input.
constexpr uint32_t kOutputDelay = 1000;

using Containers = std::array<uint16_t, kContainers>;
using Word = std::array<uint32_t, 4>;

struct StreamBeat {
  Containers data{};
  bool last = false;
  bool user = false;
};

using Frame = std::vector<StreamBeat>;

struct ReadBurst {
  uint32_t address = 0;
  int beats = 0;
  int sent = 0;
  uint64_t due = 0;
};

struct WriteBurst {
  uint32_t address = 0;
  int beats = 0;
  int taken = 0;
};

Word pack(const Containers& data) {
  Word word{};
  for (int i = 0; i < kContainers; i++) word[i / 2] |= uint32_t(data[i]) << (16 * (i % 2));
  return word;
}

Containers unpack(const Word& word) {
  Containers data{};
  for (int i = 0; i < kContainers; i++) data[i] = uint16_t(word[i / 2] >> (16 * (i % 2)));
  return data;
}

// luma and chroma ramps that differ per frame, line and pixel, over the whole 10-bit range
Frame make_frame(int index) {
  Frame frame;
  for (int line = 0; line < kHeight; line++) {
    for (int beat = 0; beat < kLineBeats; beat++) {
      StreamBeat out;
      for (int pixel = 0; pixel < 4; pixel++) {
        int x = 4 * beat + pixel;
        out.data[2 * pixel] = uint16_t((x * 13 + line * 29 + index * 101) & 0x3ff);
        out.data[2 * pixel + 1] = uint16_t((1023 - x * 7 - line * 17 - index * 57) & 0x3ff);
      }
      out.last = beat == kLineBeats - 1;
      out.user = line == 0 && beat == 0;
      frame.push_back(out);
    }
  }
  return frame;
}

class Smoke {
 public:
  explicit Smoke(VerilatedContext* context) : context_(context), top_(new Vfbd_tnr_top{context}) {}
  ~Smoke() { top_->final(); }

  std::vector<std::string> errors;
  std::vector<Frame> input_frames;
  std::vector<Frame> output_frames;
  std::map<uint32_t, Word> memory;
  uint64_t cycle = 0;
  uint64_t reads = 0;
  uint64_t writes = 0;

  void error(const char* format, ...) {
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    if (errors.size() < kMaxReported) std::printf("  cycle %llu: %s\n", (unsigned long long)cycle, text);
    errors.push_back(text);
  }

  // Clock a few cycles with rst_n high and assertions off before rst_n falls, so the synchronizer holds ones
  // and every asynchronous reset behind it sees a falling edge, whatever the random start state.
  void reset() {
    context_->assertOn(false);
    top_->test_mode = 0;
    top_->rst_n = 1;
    for (int step = 0; step < 8; step++) {
      top_->clk = step % 2;
      top_->eval();
      context_->timeInc(1);
    }
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
    context_->timeInc(1);
    context_->assertOn(true);
    for (int i = 0; i < 4; i++) tick();
    top_->rst_n = 1;
    for (int i = 0; i < 4; i++) tick();
  }

  void tick() {
    if (cycle > kCycleLimit) throw std::runtime_error("cycle limit reached");
    top_->clk = 0;
    drive();
    top_->eval();
    context_->timeInc(1);
    if (top_->rst_n) observe();
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycle++;
    if (context_->gotError()) throw std::runtime_error("assertion failed in the design");
  }

  void run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
    uint64_t start = cycle;
    while (!done()) {
      if (cycle - start > limit) throw std::runtime_error(std::string("time-out waiting for ") + what);
      tick();
    }
  }

  void host_write(uint32_t address, uint32_t data) {
    axil_write_ = true;
    axil_aw_pending_ = true;
    axil_w_pending_ = true;
    axil_address_ = address;
    axil_wdata_ = data;
    run_until([&] { return !axil_write_; }, 1000, "an AXI4-Lite write");
    if (axil_response_ != 0) error("write of 0x%08x to 0x%03x answered with response %u", data, address, axil_response_);
  }

  uint32_t host_read(uint32_t address) {
    axil_read_ = true;
    axil_ar_pending_ = true;
    axil_address_ = address;
    run_until([&] { return !axil_read_; }, 1000, "an AXI4-Lite read");
    if (axil_response_ != 0) error("read of 0x%03x answered with response %u", address, axil_response_);
    return axil_rdata_;
  }

  void send(const std::vector<Frame>& frames) {
    for (const auto& frame : frames) {
      input_frames.push_back(frame);
      for (const auto& beat : frame) pending_input_.push_back(beat);
    }
    line_due_ = cycle;
  }

  bool input_done() const { return pending_input_.empty(); }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vfbd_tnr_top> top_;

  // host slave
  bool axil_write_ = false;
  bool axil_read_ = false;
  bool axil_aw_pending_ = false;
  bool axil_w_pending_ = false;
  bool axil_ar_pending_ = false;
  uint32_t axil_address_ = 0;
  uint32_t axil_wdata_ = 0;
  uint32_t axil_rdata_ = 0;
  uint32_t axil_response_ = 0;

  // input stream, one line every kLinePeriod cycles at most
  std::deque<StreamBeat> pending_input_;
  uint64_t line_due_ = 0;

  // memory, in order, with a fixed latency
  std::deque<ReadBurst> read_bursts_;
  std::deque<WriteBurst> write_bursts_;
  std::deque<uint64_t> responses_due_;

  void drive() {
    top_->s_axil_awvalid = axil_aw_pending_;
    top_->s_axil_awaddr = axil_address_;
    top_->s_axil_awprot = 0;
    top_->s_axil_wvalid = axil_w_pending_;
    top_->s_axil_wdata = axil_wdata_;
    top_->s_axil_wstrb = 0xf;
    top_->s_axil_bready = axil_write_ && !axil_aw_pending_ && !axil_w_pending_;
    top_->s_axil_arvalid = axil_ar_pending_;
    top_->s_axil_araddr = axil_address_;
    top_->s_axil_arprot = 0;
    top_->s_axil_rready = axil_read_ && !axil_ar_pending_;

    bool offer = !pending_input_.empty() && cycle >= line_due_;
    top_->s_axis_tvalid = offer;
    Word word = offer ? pack(pending_input_.front().data) : Word{};
    for (int i = 0; i < 4; i++) top_->s_axis_tdata[i] = word[i];
    top_->s_axis_tlast = offer && pending_input_.front().last;
    top_->s_axis_tuser = offer && pending_input_.front().user;

    top_->m_axis_tready = 1;

    top_->m_axi_arready = 1;
    bool read_ready = !read_bursts_.empty() && read_bursts_.front().due <= cycle;
    top_->m_axi_rvalid = read_ready;
    top_->m_axi_rid = 0;
    top_->m_axi_rresp = 0;
    Word data{};
    if (read_ready) {
      const ReadBurst& burst = read_bursts_.front();
      auto found = memory.find(burst.address + 16u * uint32_t(burst.sent));
      if (found != memory.end()) data = found->second;
      top_->m_axi_rlast = burst.sent == burst.beats - 1;
    } else {
      top_->m_axi_rlast = 0;
    }
    for (int i = 0; i < 4; i++) top_->m_axi_rdata[i] = data[i];

    top_->m_axi_awready = 1;
    top_->m_axi_wready = 1;
    top_->m_axi_bvalid = !responses_due_.empty() && responses_due_.front() <= cycle;
    top_->m_axi_bid = 0;
    top_->m_axi_bresp = 0;
  }

  void observe() {
    // host slave
    if (top_->s_axil_awvalid && top_->s_axil_awready) axil_aw_pending_ = false;
    if (top_->s_axil_wvalid && top_->s_axil_wready) axil_w_pending_ = false;
    if (top_->s_axil_bvalid && top_->s_axil_bready) {
      axil_response_ = top_->s_axil_bresp;
      axil_write_ = false;
    }
    if (top_->s_axil_arvalid && top_->s_axil_arready) axil_ar_pending_ = false;
    if (top_->s_axil_rvalid && top_->s_axil_rready) {
      axil_response_ = top_->s_axil_rresp;
      axil_rdata_ = top_->s_axil_rdata;
      axil_read_ = false;
    }

    // input stream
    if (top_->s_axis_tvalid && top_->s_axis_tready) {
      if (pending_input_.front().last) line_due_ += kLinePeriod;
      pending_input_.pop_front();
    }

    // output stream
    if (top_->m_axis_tvalid && top_->m_axis_tready) {
      Word word{};
      for (int i = 0; i < 4; i++) word[i] = top_->m_axis_tdata[i];
      StreamBeat beat{unpack(word), bool(top_->m_axis_tlast), bool(top_->m_axis_tuser)};
      if (beat.user) output_frames.emplace_back();
      if (output_frames.empty()) {
        error("output beat before the first tuser");
      } else {
        output_frames.back().push_back(beat);
      }
    }

    // memory reads
    if (top_->m_axi_rvalid && top_->m_axi_rready) {
      ReadBurst& burst = read_bursts_.front();
      if (++burst.sent == burst.beats) read_bursts_.pop_front();
    }
    if (top_->m_axi_arvalid && top_->m_axi_arready) {
      read_bursts_.push_back({top_->m_axi_araddr, int(top_->m_axi_arlen) + 1, 0, cycle + kMemoryLatency});
      reads++;
    }

    // memory writes
    if (top_->m_axi_awvalid && top_->m_axi_awready) {
      write_bursts_.push_back({top_->m_axi_awaddr, int(top_->m_axi_awlen) + 1, 0});
      writes++;
    }
    if (top_->m_axi_wvalid && top_->m_axi_wready) {
      if (write_bursts_.empty()) {
        error("W beat with no AW");
      } else {
        WriteBurst& burst = write_bursts_.front();
        Word& target = memory[burst.address + 16u * uint32_t(burst.taken)];
        uint32_t strobe = top_->m_axi_wstrb;
        for (int byte = 0; byte < 16; byte++) {
          if (!((strobe >> byte) & 1)) continue;
          uint32_t shift = 8 * (byte % 4);
          uint32_t value = (top_->m_axi_wdata[byte / 4] >> shift) & 0xff;
          target[byte / 4] = (target[byte / 4] & ~(0xffu << shift)) | (value << shift);
        }
        if (++burst.taken == burst.beats) {
          write_bursts_.pop_front();
          responses_due_.push_back(cycle + kMemoryLatency);
        }
      }
    }
    if (top_->m_axi_bvalid && top_->m_axi_bready) responses_due_.pop_front();
  }
};

const char* describe(const StreamBeat& beat, char* text, size_t size) {
  std::snprintf(text, size, "%03x %03x %03x %03x %03x %03x %03x %03x%s%s", beat.data[0], beat.data[1], beat.data[2],
                beat.data[3], beat.data[4], beat.data[5], beat.data[6], beat.data[7], beat.user ? " user" : "",
                beat.last ? " last" : "");
  return text;
}

void compare_frame(Smoke& smoke, int index, const Frame& expected, const Frame& seen) {
  if (seen.size() != expected.size())
    smoke.error("output frame %d has %zu beats, expected %zu", index, seen.size(), expected.size());
  int mismatches = 0;
  for (size_t i = 0; i < std::min(seen.size(), expected.size()); i++) {
    const StreamBeat& a = expected[i];
    const StreamBeat& b = seen[i];
    if (a.data == b.data && a.last == b.last && a.user == b.user) continue;
    if (mismatches++ < 4) {
      char want[96], got[96];
      smoke.error("frame %d line %zu beat %zu: expected %s, seen %s", index, i / kLineBeats, i % kLineBeats,
                  describe(a, want, sizeof want), describe(b, got, sizeof got));
    }
  }
  if (mismatches > 4) smoke.error("frame %d: %d beats differ in all", index, mismatches);
}

// the reference written by a frame is its output, line L at base + L * pitch
bool reference_holds(const Smoke& smoke, uint32_t base, const Frame& frame) {
  for (int line = 0; line < kHeight; line++) {
    for (int beat = 0; beat < kLineBeats; beat++) {
      auto found = smoke.memory.find(base + uint32_t(line) * kRefPitch + 16u * uint32_t(beat));
      if (found == smoke.memory.end()) return false;
      if (unpack(found->second) != frame[size_t(line * kLineBeats + beat)].data) return false;
    }
  }
  return true;
}

void run_smoke(Smoke& smoke) {
  smoke.reset();

  smoke.host_write(kRegWidth, kWidth);
  smoke.host_write(kRegHeight, kHeight);
  smoke.host_write(kRegOutputDelay, kOutputDelay);
  smoke.host_write(kRegRefBase0, kRefBase0);
  smoke.host_write(kRegRefBase1, kRefBase1);
  smoke.host_write(kRegRefPitch, kRefPitch);
  smoke.host_write(kRegMvBase0, kMvBase0);
  smoke.host_write(kRegMvBase1, kMvBase1);
  smoke.host_write(kRegMvPitch, kMvPitch);

  // every weight 0 gives k = 0, so each output sample equals its input sample
  for (int entry = 0; entry < kTableEntries; entry++) {
    smoke.host_write(kRegLumaWeight + 4u * entry, 0);
    smoke.host_write(kRegChromaWeight + 4u * entry, 0);
    smoke.host_write(kRegSadFactor + 4u * entry, 0);
  }
  smoke.host_write(kRegCtrl, kCtrlEnable);

  std::vector<Frame> frames;
  for (int index = 0; index < kFrames; index++) frames.push_back(make_frame(index));
  smoke.send(frames);

  uint64_t budget = uint64_t(kFrames * kHeight + 8) * kLinePeriod + kOutputDelay + 20000;
  smoke.run_until(
      [&] {
        return smoke.input_done() && smoke.output_frames.size() == size_t(kFrames) &&
               smoke.output_frames.back().size() == frames.back().size();
      },
      budget, "the output frames");
  for (int i = 0; i < 200; i++) smoke.tick();

  if (smoke.output_frames.size() != size_t(kFrames))
    smoke.error("%zu output frames, expected %d", smoke.output_frames.size(), kFrames);
  for (size_t index = 0; index < std::min(smoke.output_frames.size(), frames.size()); index++)
    compare_frame(smoke, int(index), frames[index], smoke.output_frames[index]);

  bool first_written = reference_holds(smoke, kRefBase0, frames[0]) || reference_holds(smoke, kRefBase1, frames[0]);
  bool second_written = reference_holds(smoke, kRefBase0, frames[1]) || reference_holds(smoke, kRefBase1, frames[1]);
  if (!first_written) smoke.error("frame 0 is not in either reference buffer");
  if (!second_written) smoke.error("frame 1 is not in either reference buffer");

  uint32_t status = smoke.host_read(kRegStatus);
  uint32_t frame_count = smoke.host_read(kRegFrameCount);
  std::printf("status 0x%03x, frame count %u, %llu read bursts, %llu write bursts, %llu cycles\n", status,
              frame_count, (unsigned long long)smoke.reads, (unsigned long long)smoke.writes,
              (unsigned long long)smoke.cycle);
  if (status & kStatusErrors) smoke.error("error bits set in STATUS 0x%03x", status);
  if (status & kStatusLateLine) smoke.error("a line was late with OUTPUT_DELAY at %u", kOutputDelay);
  if (frame_count != uint32_t(kFrames)) smoke.error("FRAME_COUNT %u, expected %d", frame_count, kFrames);
  if (smoke.reads == 0) smoke.error("the second frame read no reference");
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  int failed = 0;
  {
    Smoke smoke(context.get());
    std::printf("two frames of %d x %d with zero weights\n", kWidth, kHeight);
    try {
      run_smoke(smoke);
    } catch (const std::exception& exception) {
      smoke.error("aborted: %s", exception.what());
    }
    failed = smoke.errors.empty() ? 0 : 1;
    std::printf("- %s: smoke (%zu errors)\n", failed ? "FAIL" : "pass", smoke.errors.size());
  }
  std::printf("tnr_smoke: %d passed, %d failed\n", 1 - failed, failed);
  return failed;
}
