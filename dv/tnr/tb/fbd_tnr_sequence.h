#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "fbd_tnr_model.h"

namespace fbd {
namespace tnr {
namespace tb {

// one frame as planes, chroma holding Cb at even x and Cr at odd x
struct Picture {
  int width = 0;
  int height = 0;
  std::vector<uint16_t> luma;
  std::vector<uint16_t> chroma;
};

struct VectorFrame {
  std::vector<uint16_t> vectors;
  std::vector<uint32_t> sads;
  std::vector<uint8_t> row_passed;
};

std::vector<Beat> picture_beats(const Picture &picture);
Picture beats_picture(const std::vector<Beat> &beats, int width, int height);

// FBDSEQ1 and FBDVEC1 files, little-endian, false with a message on any error
bool read_sequence(const std::string &path, std::vector<Picture> &pictures, std::string &error);
bool write_sequence(const std::string &path, const std::vector<Picture> &pictures, std::string &error);
bool write_vectors(const std::string &path, int columns, int rows, const std::vector<VectorFrame> &frames,
                   std::string &error);

}  // namespace tb
}  // namespace tnr
}  // namespace fbd
