#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <vector>

namespace motion {

struct Vector {
  int x = 0;
  int y = 0;
  bool operator==(const Vector& other) const { return x == other.x && y == other.y; }
};

// one frame as the unit sees it: its set, its pictures and the previous frame's motion field
struct Frame {
  int index = 0;  // frames since reset, the unit sees it modulo 4
  int width = 64;
  int height = 16;
  uint32_t penalty = 0;
  bool reference_valid = false;
  bool config_error = false;
  uint32_t vector_base = 0;
  uint32_t vector_pitch = 0;
  int tile_error_row = -1;    // first tile row with a read error, -1 for none
  int vector_error_row = -1;  // first motion field row with a read error, -1 for none
  std::vector<uint16_t> reference;
  std::vector<uint16_t> luma;
  std::vector<uint16_t> chroma;
  std::vector<Vector> previous;  // raw previous-frame vectors, as stored in memory
  int tile_base = 0;             // global tile row index of tile row 0

  int blocks() const { return width / 8; }
  int rows() const { return height / 4; }
};

struct Read {
  int x = 0;
  int y = 0;
  int chroma_x = 0;
  int row = 0;
  int slot = 0;
  int frame = 0;
  int offset = 0;  // cycles after the row's first read
};

struct Block {
  Vector vector;
  uint32_t sad = 0;
  int winner = 0;
  bool tie = false;  // a later candidate had the same cost
};

struct Row {
  int frame = 0;  // index into the frame list
  int row = 0;
  bool first = false;
  bool last = false;
  bool pass = false;
  int buffer = 0;
  std::vector<Read> reads;
  std::vector<Block> blocks;
};

// update table of the specification, entry 0 first
inline Vector update(int index) {
  static const int table[16][2] = {{1, 0}, {-1, 0}, {0, 1}, {0, -1}, {2, 0},   {-2, 0}, {3, 0},  {-3, 0},
                                   {0, 2}, {0, -2}, {1, 1}, {-1, -1}, {8, 0}, {-8, 0}, {1, -1}, {-1, 1}};
  return {table[index & 15][0], table[index & 15][1]};
}

inline Vector clamp(Vector value, int range_y) {
  value.x = std::min(std::max(value.x, -64), 64);
  value.y = std::min(std::max(value.y, -range_y), range_y);
  return value;
}

inline uint32_t block_sad(const Frame& frame, int row, int column, Vector vector) {
  uint32_t sum = 0;
  for (int i = 0; i < 4; i++) {
    for (int j = 0; j < 8; j++) {
      int y = 4 * row + i;
      int x = 8 * column + j;
      int ry = std::min(std::max(y + vector.y, 0), frame.height - 1);
      int rx = std::min(std::max(x + vector.x, 0), frame.width - 1);
      int current = frame.luma[y * frame.width + x];
      int reference = frame.reference[ry * frame.width + rx];
      sum += static_cast<uint32_t>(std::abs(current - reference));
    }
  }
  return sum;
}

// expected rows of one frame, in the order the unit must process them
inline std::vector<Row> estimate(const Frame& frame, int range_y, int& row_counter) {
  const int lead = range_y / 4;
  const int slots = range_y / 2 + 2;
  const int wb = frame.blocks();
  const int hb = frame.rows();
  std::vector<Row> rows;
  std::vector<Vector> above(wb);
  for (int r = 0; r < hb; r++) {
    Row row;
    row.frame = frame.index;
    row.row = r;
    row.first = (r == 0);
    row.last = (r == hb - 1);
    row.buffer = row_counter++ & 1;
    int lead_row = std::min(hb - 1, r + lead);
    int below_row = std::min(hb - 1, r + 1);
    row.pass = !frame.reference_valid || frame.config_error ||
               (frame.tile_error_row >= 0 && lead_row >= frame.tile_error_row) ||
               (frame.vector_error_row >= 0 && below_row >= frame.vector_error_row);
    std::vector<Vector> decided(wb);
    for (int b = 0; b < wb; b++) {
      Block block;
      if (!row.pass) {
        int n = r * wb + b;
        std::array<Vector, 7> candidate{};
        candidate[1] = clamp(frame.previous[r * wb + b], range_y);
        if (r < hb - 1) candidate[2] = clamp(frame.previous[(r + 1) * wb + b], range_y);
        if (r > 0 && b < wb - 1) candidate[3] = above[b + 1];
        Vector u = update(n);
        candidate[4] = clamp({candidate[3].x + u.x, candidate[3].y + u.y}, range_y);
        if (b > 0) candidate[5] = decided[b - 1];
        u = update(n + 8);
        candidate[6] = clamp({candidate[5].x + u.x, candidate[5].y + u.y}, range_y);
        static const int kind[7] = {0, 1, 1, 2, 3, 2, 3};
        uint32_t best_cost = 0;
        for (int i = 0; i < 7; i++) {
          uint32_t sad = block_sad(frame, r, b, candidate[i]);
          uint32_t cost = sad + ((frame.penalty >> (8 * kind[i])) & 0xff);
          if (i == 0 || cost < best_cost) {
            best_cost = cost;
            block.vector = candidate[i];
            block.sad = sad;
            block.winner = i;
            block.tie = false;
          } else if (cost == best_cost && !(candidate[i] == block.vector)) {
            block.tie = true;
          }
          Read read;
          read.x = 8 * b + candidate[i].x;
          read.y = 4 * r + candidate[i].y;
          read.chroma_x = 8 * b + (candidate[i].x & ~1);
          read.offset = 8 * b + i;
          row.reads.push_back(read);
        }
        if (b > 0) {
          Read read;
          read.x = 8 * (b - 1) + decided[b - 1].x;
          read.y = 4 * r + decided[b - 1].y;
          read.chroma_x = 8 * (b - 1) + (decided[b - 1].x & ~1);
          read.offset = 8 * b + 7;
          row.reads.push_back(read);
        }
      }
      decided[b] = block.vector;
      row.blocks.push_back(block);
    }
    if (!row.pass) {
      Read read;
      read.x = 8 * (wb - 1) + decided[wb - 1].x;
      read.y = 4 * r + decided[wb - 1].y;
      read.chroma_x = 8 * (wb - 1) + (decided[wb - 1].x & ~1);
      read.offset = 8 * wb + 7;
      row.reads.push_back(read);
    }
    for (Read& read : row.reads) {
      read.row = r;
      read.slot = (frame.tile_base + r) % slots;
      read.frame = frame.index & 3;
    }
    above = decided;
    rows.push_back(row);
  }
  return rows;
}

}  // namespace motion
