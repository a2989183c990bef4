#include "fbd_tnr_sequence.h"

#include <cstdio>
#include <cstdlib>
#include <fstream>

namespace fbd {
namespace tnr {
namespace tb {

namespace {

const char SEQUENCE_MAGIC[] = "FBDSEQ1";
const char VECTOR_MAGIC[] = "FBDVEC1";

// the integer after "key": in a one-line JSON object, -1 when absent
long json_integer(const std::string &line, const std::string &key) {
  size_t at = line.find("\"" + key + "\"");
  if (at == std::string::npos) return -1;
  at = line.find(':', at);
  if (at == std::string::npos) return -1;
  char *end = nullptr;
  long value = std::strtol(line.c_str() + at + 1, &end, 10);
  return end == line.c_str() + at + 1 ? -1 : value;
}

template <typename T>
void put(std::ofstream &file, const std::vector<T> &values) {
  for (T value : values) {
    for (size_t byte = 0; byte < sizeof(T); ++byte) file.put(static_cast<char>((value >> (8 * byte)) & 0xff));
  }
}

}  // namespace

std::vector<Beat> picture_beats(const Picture &picture) {
  std::vector<Beat> beats;
  beats.reserve(static_cast<size_t>(picture.width / 4 * picture.height));
  for (int y = 0; y < picture.height; ++y) {
    for (int x = 0; x < picture.width; x += 4) {
      Beat beat;
      for (int pixel = 0; pixel < 4; ++pixel) {
        size_t index = static_cast<size_t>(y * picture.width + x + pixel);
        beat.data[static_cast<size_t>(2 * pixel)] = picture.luma[index];
        beat.data[static_cast<size_t>(2 * pixel + 1)] = picture.chroma[index];
      }
      beat.last = x + 4 == picture.width;
      beat.user = y == 0 && x == 0;
      beats.push_back(beat);
    }
  }
  return beats;
}

Picture beats_picture(const std::vector<Beat> &beats, int width, int height) {
  Picture picture;
  picture.width = width;
  picture.height = height;
  picture.luma.assign(static_cast<size_t>(width * height), 0);
  picture.chroma.assign(static_cast<size_t>(width * height), 0);
  for (size_t beat = 0; beat < beats.size() && beat * 4 < picture.luma.size(); ++beat) {
    for (int pixel = 0; pixel < 4; ++pixel) {
      picture.luma[beat * 4 + static_cast<size_t>(pixel)] = beats[beat].data[static_cast<size_t>(2 * pixel)];
      picture.chroma[beat * 4 + static_cast<size_t>(pixel)] = beats[beat].data[static_cast<size_t>(2 * pixel + 1)];
    }
  }
  return picture;
}

bool read_sequence(const std::string &path, std::vector<Picture> &pictures, std::string &error) {
  std::ifstream file(path, std::ios::binary);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  std::string magic;
  std::string header;
  if (!std::getline(file, magic) || magic != SEQUENCE_MAGIC || !std::getline(file, header)) {
    error = path + ": not an FBDSEQ1 file";
    return false;
  }
  long width = json_integer(header, "width");
  long height = json_integer(header, "height");
  long frames = json_integer(header, "frames");
  if (width <= 0 || height <= 0 || frames <= 0 || width % 8 || height % 4) {
    error = path + ": bad header '" + header + "'";
    return false;
  }
  pictures.clear();
  size_t samples = static_cast<size_t>(width * height);
  std::vector<uint8_t> bytes(2 * samples);
  for (long frame = 0; frame < frames; ++frame) {
    Picture picture;
    picture.width = static_cast<int>(width);
    picture.height = static_cast<int>(height);
    for (std::vector<uint16_t> *plane : {&picture.luma, &picture.chroma}) {
      if (!file.read(reinterpret_cast<char *>(bytes.data()), static_cast<std::streamsize>(bytes.size()))) {
        error = path + ": frame " + std::to_string(frame) + " is cut short";
        return false;
      }
      plane->resize(samples);
      for (size_t index = 0; index < samples; ++index)
        (*plane)[index] = static_cast<uint16_t>(bytes[2 * index] | (bytes[2 * index + 1] << 8));
    }
    pictures.push_back(std::move(picture));
  }
  char extra;
  if (file.read(&extra, 1)) {
    error = path + ": data past the last frame";
    return false;
  }
  return true;
}

bool write_sequence(const std::string &path, const std::vector<Picture> &pictures, std::string &error) {
  std::ofstream file(path, std::ios::binary);
  if (!file || pictures.empty()) {
    error = "cannot write " + path;
    return false;
  }
  file << SEQUENCE_MAGIC << "\n{\"width\": " << pictures.front().width << ", \"height\": " << pictures.front().height
       << ", \"frames\": " << pictures.size() << "}\n";
  for (const Picture &picture : pictures) {
    put(file, picture.luma);
    put(file, picture.chroma);
  }
  if (!file) error = "write to " + path + " failed";
  return static_cast<bool>(file);
}

bool write_vectors(const std::string &path, int columns, int rows, const std::vector<VectorFrame> &frames,
                   std::string &error) {
  std::ofstream file(path, std::ios::binary);
  if (!file) {
    error = "cannot write " + path;
    return false;
  }
  file << VECTOR_MAGIC << "\n{\"wb\": " << columns << ", \"hb\": " << rows << ", \"frames\": " << frames.size()
       << "}\n";
  for (const VectorFrame &frame : frames) {
    put(file, frame.vectors);
    put(file, frame.sads);
    put(file, frame.row_passed);
  }
  if (!file) error = "write to " + path + " failed";
  return static_cast<bool>(file);
}

}  // namespace tb
}  // namespace tnr
}  // namespace fbd
