module fbd_tnr_cache_request
  import fbd_tnr_pkg::*;
#(
    parameter int unsigned MAX_LINE = MAX_LINE_DEFAULT,
    parameter int unsigned RANGE_Y = RANGE_Y_DEFAULT,
    localparam int unsigned Slots = cache_slots(RANGE_Y),
    localparam int unsigned Parities = 2,
    localparam int unsigned BankAddressBits = $clog2(MAX_LINE / (Parities * BLOCK_WIDTH)),
    localparam int unsigned LineSelectBits = $clog2(Parities * BLOCK_HEIGHT),
    localparam int unsigned ColumnSelectBits = $clog2(Parities * BLOCK_WIDTH)
) (
    input logic clk,
    input logic test_mode,

    input logic                         motion_cache_read_valid,
    input logic signed [COORD_BITS-1:0] motion_cache_read_x,
    input logic signed [COORD_BITS-1:0] motion_cache_read_y,
    input logic signed [COORD_BITS-1:0] motion_cache_read_chroma_x,
    input logic        [  ROW_BITS-1:0] motion_cache_read_row,
    input logic        [ SLOT_BITS-1:0] motion_cache_read_row_slot,
    input logic        [ SIZE_BITS-1:0] motion_cache_width,
    input logic        [ SIZE_BITS-1:0] motion_cache_height,

    output logic [Parities-1:0][BankAddressBits-1:0] request_luma_address_q,
    output logic [Parities-1:0]                      request_luma_read_q,
    output logic [Parities-1:0][BankAddressBits-1:0] request_chroma_address_q,
    output logic [Parities-1:0]                      request_chroma_read_q,
    output logic [   Slots-1:0]                      request_even_slot_q,
    output logic [   Slots-1:0]                      request_odd_slot_q,

    output logic [BLOCK_HEIGHT-1:0][  LineSelectBits-1:0] request_line_select_q,
    output logic [ BLOCK_WIDTH-1:0][ColumnSelectBits-1:0] request_luma_column_select_q,
    output logic [ BLOCK_WIDTH-1:0][ColumnSelectBits-1:0] request_chroma_column_select_q
);

  localparam int unsigned WideBits = COORD_BITS + 1;
  localparam int unsigned TileColumnBits = $clog2(MAX_LINE / BLOCK_WIDTH);
  localparam int unsigned PairsPerTile = BLOCK_WIDTH / 2;
  localparam int unsigned PairSelectBits = ColumnSelectBits - 1;
  localparam int unsigned OffsetBits = SLOT_BITS + 2;
  localparam int unsigned ColumnInTileBits = $clog2(BLOCK_WIDTH);
  localparam int unsigned PairInTileBits = $clog2(PairsPerTile);
  localparam int unsigned LineInTileBits = $clog2(BLOCK_HEIGHT);

  typedef logic signed [WideBits-1:0] wide_t;
  typedef logic signed [OffsetBits-1:0] offset_t;

  // clamp to [0, last]
  function automatic logic [SIZE_BITS-1:0] clamp(input wide_t value, input wide_t last);
    if (value < 0) begin
      return '0;
    end
    if (value > last) begin
      return SIZE_BITS'(last);
    end
    return SIZE_BITS'(value);
  endfunction

  // Only the low bits of a tile row offset are kept, which is exact because a
  // read stays within RANGE_Y / 4 tile rows of its block row. The clamp compare
  // then selects among three short subtractions.
  function automatic offset_t tile_offset(input wide_t line, input wide_t last,
                                          input logic [ROW_BITS-1:0] block_row);
    if (line < 0) begin
      return offset_t'(-block_row);
    end
    if (line > last) begin
      return offset_t'(ROW_BITS'(last >>> LineInTileBits) - block_row);
    end
    return offset_t'(ROW_BITS'(line >>> LineInTileBits) - block_row);
  endfunction

  function automatic logic [SLOT_BITS-1:0] slot_of(input offset_t offset,
                                                   input logic [SLOT_BITS-1:0] block_slot);
    offset_t sum;
    sum = offset + offset_t'({1'b0, block_slot});
    if (sum < 0) begin
      sum = sum + offset_t'(Slots);
    end else if (sum >= offset_t'(Slots)) begin
      sum = sum - offset_t'(Slots);
    end
    return SLOT_BITS'(sum);
  endfunction

  function automatic logic [Slots-1:0] slot_decode(input logic [SLOT_BITS-1:0] slot);
    logic [Slots-1:0] onehot;
    onehot = '0;
    for (int unsigned index = 0; index < Slots; index++) begin
      onehot[index] = (slot == SLOT_BITS'(index));
    end
    return onehot;
  endfunction

  logic request_clk;

  // frame limits
  wide_t luma_last;
  wide_t pair_last;
  wide_t line_last;

  // luma window
  wide_t luma_left;
  logic [SIZE_BITS-1:0] luma_first_column;
  logic [SIZE_BITS-1:0] luma_final_column;
  logic [TileColumnBits-1:0] luma_left_tile;
  logic [TileColumnBits-1:0] luma_right_tile;
  logic [BLOCK_WIDTH-1:0][ColumnSelectBits-1:0] luma_column_select;

  // chroma window
  wide_t pair_left;
  logic [SIZE_BITS-1:0] chroma_first_pair;
  logic [SIZE_BITS-1:0] chroma_final_pair;
  logic [TileColumnBits-1:0] chroma_left_tile;
  logic [TileColumnBits-1:0] chroma_right_tile;
  logic [PairsPerTile-1:0][PairSelectBits-1:0] pair_select;
  logic [BLOCK_WIDTH-1:0][ColumnSelectBits-1:0] chroma_column_select;

  // lines and slots
  wide_t line_top;
  wide_t line_bottom;
  offset_t top_offset;
  offset_t bottom_offset;
  logic top_odd;
  logic bottom_odd;
  logic [SLOT_BITS-1:0] top_slot;
  logic [SLOT_BITS-1:0] bottom_slot;
  logic [Slots-1:0] top_slot_onehot;
  logic [Slots-1:0] bottom_slot_onehot;
  logic [Slots-1:0] even_slot;
  logic [Slots-1:0] odd_slot;
  logic [BLOCK_HEIGHT-1:0][LineSelectBits-1:0] line_select;

  // bank addresses
  logic [Parities-1:0][BankAddressBits-1:0] luma_address;
  logic [Parities-1:0] luma_read;
  logic [Parities-1:0][BankAddressBits-1:0] chroma_address;
  logic [Parities-1:0] chroma_read;

  assign luma_last = wide_t'({1'b0, motion_cache_width}) - wide_t'(1);
  assign pair_last = wide_t'({2'b0, motion_cache_width[SIZE_BITS-1:1]}) - wide_t'(1);
  assign line_last = wide_t'({1'b0, motion_cache_height}) - wide_t'(1);

  // luma columns
  assign luma_left = wide_t'(motion_cache_read_x);

  for (genvar column = 0; column < BLOCK_WIDTH; column++) begin : g_luma_column
    assign luma_column_select[column] = ColumnSelectBits'(clamp(
        luma_left + wide_t'(column), luma_last
    ));
  end

  assign luma_first_column = clamp(luma_left, luma_last);
  assign luma_final_column = clamp(luma_left + wide_t'(BLOCK_WIDTH - 1), luma_last);
  assign luma_left_tile = TileColumnBits'(luma_first_column >> ColumnInTileBits);
  assign luma_right_tile = TileColumnBits'(luma_final_column >> ColumnInTileBits);

  // chroma columns, clamped by pairs so that cb stays cb
  assign pair_left = wide_t'(motion_cache_read_chroma_x) >>> 1;

  for (genvar pair = 0; pair < PairsPerTile; pair++) begin : g_chroma_pair
    assign pair_select[pair] = PairSelectBits'(clamp(pair_left + wide_t'(pair), pair_last));
    assign chroma_column_select[2*pair] = {pair_select[pair], 1'b0};
    assign chroma_column_select[2*pair+1] = {pair_select[pair], 1'b1};
  end

  assign chroma_first_pair = clamp(pair_left, pair_last);
  assign chroma_final_pair = clamp(pair_left + wide_t'(PairsPerTile - 1), pair_last);
  assign chroma_left_tile = TileColumnBits'(chroma_first_pair >> PairInTileBits);
  assign chroma_right_tile = TileColumnBits'(chroma_final_pair >> PairInTileBits);

  // window lines
  assign line_top = wide_t'(motion_cache_read_y);

  for (genvar line = 0; line < BLOCK_HEIGHT; line++) begin : g_line
    assign line_select[line] = LineSelectBits'(clamp(line_top + wide_t'(line), line_last));
  end

  // slots by tile row parity
  assign line_bottom = line_top + wide_t'(BLOCK_HEIGHT - 1);
  assign top_offset = tile_offset(line_top, line_last, motion_cache_read_row);
  assign bottom_offset = tile_offset(line_bottom, line_last, motion_cache_read_row);
  assign top_slot = slot_of(top_offset, motion_cache_read_row_slot);
  assign bottom_slot = slot_of(bottom_offset, motion_cache_read_row_slot);
  assign top_slot_onehot = slot_decode(top_slot);
  assign bottom_slot_onehot = slot_decode(bottom_slot);

  assign top_odd = line_select[0][LineSelectBits-1];
  assign bottom_odd = line_select[BLOCK_HEIGHT-1][LineSelectBits-1];
  assign even_slot = (top_odd ? '0 : top_slot_onehot) | (bottom_odd ? '0 : bottom_slot_onehot);
  assign odd_slot = (top_odd ? top_slot_onehot : '0) | (bottom_odd ? bottom_slot_onehot : '0);

  // bank address per column parity
  for (genvar parity = 0; parity < Parities; parity++) begin : g_parity
    assign luma_read[parity] = (luma_left_tile[0] == 1'(parity)) ||
        (luma_right_tile[0] == 1'(parity));
    assign luma_address[parity] = (luma_left_tile[0] == 1'(parity)) ?
        BankAddressBits'(luma_left_tile >> 1) : BankAddressBits'(luma_right_tile >> 1);

    assign chroma_read[parity] = (chroma_left_tile[0] == 1'(parity)) ||
        (chroma_right_tile[0] == 1'(parity));
    assign chroma_address[parity] = (chroma_left_tile[0] == 1'(parity)) ?
        BankAddressBits'(chroma_left_tile >> 1) : BankAddressBits'(chroma_right_tile >> 1);
  end

  // request registers
  fbd_clock_gate u_clock_gate_request (
      .clk        (clk),
      .enable     (motion_cache_read_valid),
      .test_enable(test_mode),
      .gated_clk  (request_clk)
  );

  always_ff @(posedge request_clk) begin
    if (motion_cache_read_valid) begin
      request_luma_address_q <= luma_address;
      request_luma_read_q <= luma_read;
      request_chroma_address_q <= chroma_address;
      request_chroma_read_q <= chroma_read;
      request_even_slot_q <= even_slot;
      request_odd_slot_q <= odd_slot;
      request_line_select_q <= line_select;
      request_luma_column_select_q <= luma_column_select;
      request_chroma_column_select_q <= chroma_column_select;
    end
  end

endmodule
