module fbd_tnr_cache_cover
  import fbd_tnr_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         units_clear,
    input logic                         motion_cache_read_valid,
    input logic signed [COORD_BITS-1:0] motion_cache_read_x,
    input logic signed [COORD_BITS-1:0] motion_cache_read_y,
    input logic        [ SIZE_BITS-1:0] motion_cache_width,
    input logic        [ SIZE_BITS-1:0] motion_cache_height
);

  localparam int unsigned WideBits = COORD_BITS + 2;

  typedef logic signed [WideBits-1:0] wide_t;

  wide_t left;
  wide_t top;
  wide_t width;
  wide_t height;
  logic  clamp_left;
  logic  clamp_right;
  logic  clamp_top;
  logic  clamp_bottom;

  assign left = wide_t'(motion_cache_read_x);
  assign top = wide_t'(motion_cache_read_y);
  assign width = wide_t'({1'b0, motion_cache_width});
  assign height = wide_t'({1'b0, motion_cache_height});

  assign clamp_left = left < 0;
  assign clamp_right = left + wide_t'(BLOCK_WIDTH) > width;
  assign clamp_top = top < 0;
  assign clamp_bottom = top + wide_t'(BLOCK_HEIGHT) > height;

  // windows that clamp, at each border
  cover_clamp_left :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      motion_cache_read_valid && clamp_left);

  cover_clamp_right :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      motion_cache_read_valid && clamp_right);

  cover_clamp_top :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      motion_cache_read_valid && clamp_top);

  cover_clamp_bottom :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      motion_cache_read_valid && clamp_bottom);

  // An unaligned window spans two tiles unless clamping folds both halves into the border
  // tile, which the cache then reads once.
  cover_halves_share_column_tile :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      motion_cache_read_valid && left[2:0] != '0 &&
      (clamp_left || left > width - wide_t'(BLOCK_WIDTH)));

  cover_halves_share_row_tile :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      motion_cache_read_valid && top[1:0] != '0 &&
      (clamp_top || top > height - wide_t'(BLOCK_HEIGHT)));

endmodule

bind fbd_tnr_cache fbd_tnr_cache_cover u_fbd_tnr_cache_cover (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .units_clear            (units_clear),
    .motion_cache_read_valid(motion_cache_read_valid),
    .motion_cache_read_x    (motion_cache_read.x),
    .motion_cache_read_y    (motion_cache_read.y),
    .motion_cache_width     (motion_cache_width),
    .motion_cache_height    (motion_cache_height)
);
