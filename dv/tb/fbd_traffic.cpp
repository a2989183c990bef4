#include "fbd_traffic.h"

#include <cstdio>

namespace fbd {
namespace tb {

namespace {

Config traffic_config(const BuildConfig &config) {
  Config result;
  result.lanes = config.lanes;
  result.win_rows = config.win_rows;
  result.max_line = config.max_line;
  result.has_data_memory = true;
  return result;
}

}  // namespace

HostTraffic::HostTraffic(Bench &bench) : bench_(bench), model_(traffic_config(bench.config())) {}

void HostTraffic::own(const std::vector<uint32_t> &plain, const std::vector<uint32_t> &sync) {
  plain_ = plain;
  sync_ = sync;
}

void HostTraffic::initialize() {
  for (const std::vector<uint32_t> *words : {&plain_, &sync_}) {
    for (uint32_t address : *words) {
      uint32_t value = static_cast<uint32_t>(bench_.rng()());
      model_.host_write(enc::HOST_DMEM_BASE + address, value);
      bench_.host.post_write(enc::HOST_DMEM_BASE + address, value);
    }
  }
  model_.host_write(enc::CSR_HOST_FAA_ADDEND, 1);
  bench_.host.post_write(enc::CSR_HOST_FAA_ADDEND, 1);
  bench_.tick_until([&] { return bench_.host.idle(); }, 20000, "host traffic initialisation");
}

void HostTraffic::start(int percent) {
  percent_ = percent;
  bench_.on_tick = [this] { tick(); };
}

void HostTraffic::stop() {
  bench_.on_tick = nullptr;
  if (op_) {
    bench_.host.wait(op_);
    finish();
  }
}

std::string HostTraffic::summary() const {
  char text[128];
  std::snprintf(text, sizeof text, "%zu host accesses, %zu atomics, %zu refused", completed_, atomics_, refused_);
  return text;
}

void HostTraffic::tick() {
  if (op_ && op_->done) finish();
  if (!op_ && bench_.chance(percent_)) post();
}

void HostTraffic::finish() {
  if (check_data_ && op_->read_data != expected_) {
    char text[160];
    std::snprintf(text, sizeof text, "host read at 0x%05x: expected 0x%08x, seen 0x%08x", op_->address, expected_,
                  op_->read_data);
    bench_.fail(text);
  }
  ++completed_;
  op_.reset();
}

void HostTraffic::post() {
  bool sync = !sync_.empty() && (plain_.empty() || bench_.chance(50));
  const std::vector<uint32_t> &words = sync ? sync_ : plain_;
  if (words.empty()) return;
  uint32_t address = words[bench_.random(static_cast<uint32_t>(words.size()))];
  uint32_t offset = 0;
  bool write = false;
  uint32_t value = static_cast<uint32_t>(bench_.rng()());
  uint8_t strobe = 0xf;

  // mix of plain reads and writes, atomics through the aliases, refused writes and the addend register
  enum Kind { Read, Write, Partial, Tas, Faa, AliasWrite, AddendWrite, AddendRead };
  static const Kind plain_kinds[] = {Read, Read, Read, Read, Write, Write, Write, Write, Partial, AddendRead};
  static const Kind sync_kinds[] = {Read,  Read, Read,       Write,       Write,     Tas, Tas,
                                    Faa,   Faa,  Faa,        Partial,     AliasWrite, AddendWrite, AddendRead};
  Kind kind = sync ? sync_kinds[bench_.random(sizeof sync_kinds / sizeof sync_kinds[0])]
                   : plain_kinds[bench_.random(sizeof plain_kinds / sizeof plain_kinds[0])];
  uint32_t window = address - (sync ? enc::SYNC_BASE : 0);
  switch (kind) {
    case Read: offset = enc::HOST_DMEM_BASE + address; break;
    case Write:
      offset = enc::HOST_DMEM_BASE + address;
      write = true;
      break;
    case Partial:
      offset = enc::HOST_DMEM_BASE + address;
      write = true;
      strobe = static_cast<uint8_t>(1u + bench_.random(14));
      break;
    case Tas:
      offset = enc::HOST_TAS_BASE + window;
      ++atomics_;
      break;
    case Faa:
      offset = enc::HOST_FAA_BASE + window;
      ++atomics_;
      break;
    case AliasWrite:
      offset = (bench_.chance(50) ? enc::HOST_TAS_BASE : enc::HOST_FAA_BASE) + window;
      write = true;
      break;
    case AddendWrite:
      offset = enc::CSR_HOST_FAA_ADDEND;
      write = true;
      break;
    case AddendRead: offset = enc::CSR_HOST_FAA_ADDEND; break;
  }

  if (write) {
    model_.host_write(offset, value, strobe);
    Response response = model_.host_error() ? Response::SlvErr : Response::Okay;
    if (model_.host_error()) ++refused_;
    op_ = bench_.host.post_write(offset, value, response, strobe);
    check_data_ = false;
  } else {
    expected_ = model_.host_read(offset);
    Response response = model_.host_error() ? Response::SlvErr : Response::Okay;
    op_ = bench_.host.post_read(offset, response);
    check_data_ = true;
  }
}

}  // namespace tb
}  // namespace fbd
