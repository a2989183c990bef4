module fbd_tnr_cache_checker
  import fbd_tnr_pkg::*;
#(
    parameter int unsigned MAX_LINE = MAX_LINE_DEFAULT,
    parameter int unsigned RANGE_Y = RANGE_Y_DEFAULT,
    localparam int unsigned Slots = cache_slots(RANGE_Y),
    localparam int unsigned Parities = 2
) (
    input logic clk,
    input logic rst_n,
    input logic units_clear,

    input logic                         fetch_cache_write_valid,
    input logic [        SLOT_BITS-1:0] fetch_cache_write_slot,
    input logic [      COLUMN_BITS-1:0] fetch_cache_write_column,
    input logic [         ROW_BITS-1:0] fetch_cache_write_row,
    input logic [FRAME_NUMBER_BITS-1:0] fetch_cache_write_frame,

    input logic                        motion_cache_read_valid,
    input cache_read_t                 motion_cache_read,
    input logic        [SIZE_BITS-1:0] motion_cache_width,
    input logic        [SIZE_BITS-1:0] motion_cache_height,
    input logic                        cache_read_valid,

    // bank activity
    input logic                           bank_read_valid,
    input logic [   Slots-1:0]            slot_read,
    input logic [Parities-1:0][Slots-1:0] luma_bank_read,
    input logic [Parities-1:0][Slots-1:0] chroma_bank_read,
    input logic [Parities-1:0][Slots-1:0] bank_write
);

  localparam int K = int'(RANGE_Y) / 4;
  localparam int TileColumns = int'(MAX_LINE) / BLOCK_WIDTH;
  localparam int TileColumnBits = $clog2(TileColumns);
  localparam int SlotEntries = 1 << SLOT_BITS;
  localparam int TileWidth = int'(BLOCK_WIDTH);
  localparam int TilePairs = TileWidth / 2;

  // tile row and frame of the last fill of each slot, and its tiles written so far
  logic [SlotEntries-1:0] slot_filled_q;
  logic [ROW_BITS-1:0] slot_row_q[SlotEntries];
  logic [FRAME_NUMBER_BITS-1:0] slot_frame_q[SlotEntries];
  logic [TileColumns-1:0] slot_columns_q[SlotEntries];
  logic write_new_row;

  // tile rows a read needs, taken while its banks are read
  int top_line;
  int bottom_line;
  int top_row;
  int bottom_row;
  logic [SLOT_BITS-1:0] top_slot;
  logic [SLOT_BITS-1:0] bottom_slot;
  logic check_valid_q;
  logic [ROW_BITS-1:0] top_row_q;
  logic [ROW_BITS-1:0] bottom_row_q;
  logic [SLOT_BITS-1:0] top_slot_q;
  logic [SLOT_BITS-1:0] bottom_slot_q;
  logic [FRAME_NUMBER_BITS-1:0] frame_q;
  logic [Slots-1:0] expected_slot_read;

  // tiles a read needs, one bank read per tile row and tile column touched
  int luma_left;
  int luma_right;
  int chroma_left;
  int chroma_right;
  logic [TileColumnBits-1:0] luma_left_q;
  logic [TileColumnBits-1:0] luma_right_q;
  logic [TileColumnBits-1:0] chroma_left_q;
  logic [TileColumnBits-1:0] chroma_right_q;
  int luma_columns;
  int chroma_columns;
  int banks_per_column;
  int luma_banks_q;
  int chroma_banks_q;

  logic [CACHE_READ_LATENCY-1:0] read_history_q;

  function automatic int clamp(int value, int last);
    if (value < 0) return 0;
    if (value > last) return last;
    return value;
  endfunction

  function automatic int slot_of(int tile_row, int block_row, int block_slot);
    int slot;
    slot = (block_slot + tile_row - block_row) % int'(Slots);
    return (slot < 0) ? slot + int'(Slots) : slot;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_filled_q <= '0;
    end else if (units_clear) begin
      slot_filled_q <= '0;
    end else if (fetch_cache_write_valid && fetch_cache_write_slot < SLOT_BITS'(Slots)) begin
      slot_filled_q[fetch_cache_write_slot] <= 1'b1;
    end
  end

  assign write_new_row = !slot_filled_q[fetch_cache_write_slot] ||
      slot_row_q[fetch_cache_write_slot] != fetch_cache_write_row ||
      slot_frame_q[fetch_cache_write_slot] != fetch_cache_write_frame;

  always_ff @(posedge clk) begin
    if (fetch_cache_write_valid && fetch_cache_write_slot < SLOT_BITS'(Slots)) begin
      slot_row_q[fetch_cache_write_slot] <= fetch_cache_write_row;
      slot_frame_q[fetch_cache_write_slot] <= fetch_cache_write_frame;
      slot_columns_q[fetch_cache_write_slot] <=
          (write_new_row ? '0 : slot_columns_q[fetch_cache_write_slot]) |
          (TileColumns'(1) << fetch_cache_write_column);
    end
  end

  // expected tile rows and slots
  always_comb begin
    top_line = clamp(int'(motion_cache_read.y), int'(motion_cache_height) - 1);
    bottom_line =
        clamp(int'(motion_cache_read.y) + BLOCK_HEIGHT - 1, int'(motion_cache_height) - 1);
    top_row = top_line / BLOCK_HEIGHT;
    bottom_row = bottom_line / BLOCK_HEIGHT;
    top_slot =
        SLOT_BITS'(slot_of(top_row, int'(motion_cache_read.row), int'(motion_cache_read.row_slot)));
    bottom_slot = SLOT_BITS
        '(slot_of(bottom_row, int'(motion_cache_read.row), int'(motion_cache_read.row_slot)));
  end

  always_comb begin
    int luma_last;
    int pair_last;
    int pair_left;
    luma_last = int'(motion_cache_width) - 1;
    pair_last = int'(motion_cache_width) / 2 - 1;
    pair_left = int'(motion_cache_read.chroma_x) / 2;
    luma_left = clamp(int'(motion_cache_read.x), luma_last) / TileWidth;
    luma_right = clamp(int'(motion_cache_read.x) + TileWidth - 1, luma_last) / TileWidth;
    chroma_left = clamp(pair_left, pair_last) / TilePairs;
    chroma_right = clamp(pair_left + TilePairs - 1, pair_last) / TilePairs;
    luma_columns = (luma_left == luma_right) ? 1 : 2;
    chroma_columns = (chroma_left == chroma_right) ? 1 : 2;
    banks_per_column = (top_row == bottom_row) ? 1 : 2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q  <= 1'b0;
      read_history_q <= '0;
    end else if (units_clear) begin
      check_valid_q  <= 1'b0;
      read_history_q <= '0;
    end else begin
      check_valid_q  <= motion_cache_read_valid;
      read_history_q <= {read_history_q[CACHE_READ_LATENCY-2:0], motion_cache_read_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (motion_cache_read_valid) begin
      top_row_q <= ROW_BITS'(top_row);
      bottom_row_q <= ROW_BITS'(bottom_row);
      top_slot_q <= top_slot;
      bottom_slot_q <= bottom_slot;
      frame_q <= motion_cache_read.frame;
      luma_left_q <= TileColumnBits'(luma_left);
      luma_right_q <= TileColumnBits'(luma_right);
      chroma_left_q <= TileColumnBits'(chroma_left);
      chroma_right_q <= TileColumnBits'(chroma_right);
      luma_banks_q <= luma_columns * banks_per_column;
      chroma_banks_q <= chroma_columns * banks_per_column;
    end
  end

  always_comb begin
    for (int slot = 0; slot < int'(Slots); slot++) begin
      expected_slot_read[slot] = (top_slot_q == SLOT_BITS'(slot)) ||
          (bottom_slot_q == SLOT_BITS'(slot));
    end
  end

  // read requests
  assert_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {motion_cache_read_valid, fetch_cache_write_valid}
  ));

  assert_read_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) motion_cache_read_valid |-> !$isunknown(
      {motion_cache_read, motion_cache_width, motion_cache_height}
  ));

  assert_read_chroma_even :
  assert property (@(posedge clk) disable iff (!rst_n)
      motion_cache_read_valid |-> !motion_cache_read.chroma_x[0]);

  assert_read_row_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      motion_cache_read_valid |-> motion_cache_read.row_slot < SLOT_BITS'(Slots));

  assert_read_frame_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      motion_cache_read_valid |-> motion_cache_width >= SIZE_BITS'(WIDTH_MIN) &&
      motion_cache_width <= SIZE_BITS'(MAX_LINE) && motion_cache_width[2:0] == '0 &&
      motion_cache_height >= SIZE_BITS'(HEIGHT_MIN) &&
      motion_cache_height <= SIZE_BITS'(HEIGHT_MAX) && motion_cache_height[1:0] == '0);

  assert_read_rows_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      motion_cache_read_valid |-> top_row >= int'(motion_cache_read.row) - K &&
      bottom_row <= int'(motion_cache_read.row) + K);

  // every slot a read uses holds the expected tile row of the expected frame
  assert_read_slot_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid_q |-> slot_filled_q[top_slot_q] && slot_filled_q[bottom_slot_q] &&
      slot_row_q[top_slot_q] == top_row_q && slot_row_q[bottom_slot_q] == bottom_row_q &&
      slot_frame_q[top_slot_q] == frame_q && slot_frame_q[bottom_slot_q] == frame_q);

  assert_read_tiles_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid_q |-> slot_columns_q[top_slot_q][luma_left_q] &&
      slot_columns_q[top_slot_q][luma_right_q] && slot_columns_q[top_slot_q][chroma_left_q] &&
      slot_columns_q[top_slot_q][chroma_right_q] && slot_columns_q[bottom_slot_q][luma_left_q] &&
      slot_columns_q[bottom_slot_q][luma_right_q] && slot_columns_q[bottom_slot_q][chroma_left_q] &&
      slot_columns_q[bottom_slot_q][chroma_right_q]);

  assert_read_slots_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid_q |-> bank_read_valid && slot_read == expected_slot_read);

  // halves that clamp into one tile share a bank read
  assert_read_bank_count :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid_q |-> $countones(
      luma_bank_read
  ) == luma_banks_q && $countones(
      chroma_bank_read
  ) == chroma_banks_q);

  // fill writes
  assert_write_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_cache_write_valid |-> !$isunknown(
      {
        fetch_cache_write_slot,
        fetch_cache_write_column,
        fetch_cache_write_row,
        fetch_cache_write_frame
      }
  ));

  assert_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_cache_write_valid |-> fetch_cache_write_slot < SLOT_BITS'(Slots) &&
      int'(fetch_cache_write_column) < TileColumns);

  assert_write_not_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_cache_write_valid && check_valid_q |->
      fetch_cache_write_slot != top_slot_q && fetch_cache_write_slot != bottom_slot_q);

  assert_bank_read_or_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((luma_bank_read | chroma_bank_read) & bank_write) == '0);

  // fixed read latency
  assert_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      cache_read_valid == read_history_q[CACHE_READ_LATENCY-1]);

endmodule

bind fbd_tnr_cache fbd_tnr_cache_checker #(
    .MAX_LINE(MAX_LINE),
    .RANGE_Y (RANGE_Y)
) u_cache_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .units_clear             (units_clear),
    .fetch_cache_write_valid (fetch_cache_write_valid),
    .fetch_cache_write_slot  (fetch_cache_write.slot),
    .fetch_cache_write_column(fetch_cache_write.column),
    .fetch_cache_write_row   (fetch_cache_write.row),
    .fetch_cache_write_frame (fetch_cache_write.frame),
    .motion_cache_read_valid (motion_cache_read_valid),
    .motion_cache_read       (motion_cache_read),
    .motion_cache_width      (motion_cache_width),
    .motion_cache_height     (motion_cache_height),
    .cache_read_valid        (cache_read_valid),
    .bank_read_valid         (bank_read_valid_q),
    .slot_read               (slot_read),
    .luma_bank_read          (luma_bank_read),
    .chroma_bank_read        (chroma_bank_read),
    .bank_write              (bank_write)
);
