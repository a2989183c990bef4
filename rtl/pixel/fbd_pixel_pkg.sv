package fbd_pixel_pkg;

  import fbd_pkg::*;

  // gamma tables
  localparam int unsigned GAMMA_COPIES = 16;
  localparam int unsigned GAMMA_TABLES = 4;
  localparam int unsigned GAMMA_SEGMENTS = 128;
  localparam int unsigned GAMMA_SEGMENT_BITS = $clog2(GAMMA_SEGMENTS);
  localparam int unsigned GAMMA_TABLE_BITS = $clog2(GAMMA_TABLES);
  localparam int unsigned GAMMA_ADDR_BITS = GAMMA_TABLE_BITS + GAMMA_SEGMENT_BITS;
  localparam int unsigned GAMMA_ROW_BITS = 32;
  localparam int unsigned GAMMA_FRACTION_BITS = 12;
  localparam int unsigned GAMMA_HOST_ADDR_BITS = 10;

  // chroma filters
  localparam int unsigned DOWN_TAPS_HALF = 3;
  localparam int unsigned LINE_WIDTH_BITS = 14;

  // table row: slope in the high half, base in the low half
  typedef struct packed {
    logic signed [LANE_BITS-1:0] slope;
    logic [LANE_BITS-1:0] base;
  } gamma_row_t;

  // CHROMA_DOWN register
  typedef struct packed {
    logic [2:0] shift;
    logic signed [6:0] c3;
    logic signed [6:0] c2;
    logic signed [6:0] c1;
    logic signed [7:0] c0;
  } chroma_down_t;

  // CHROMA_UP register
  typedef struct packed {
    logic [3:0] shift;
    logic signed [7:0] u1;
    logic signed [7:0] u0;
  } chroma_up_t;

endpackage
