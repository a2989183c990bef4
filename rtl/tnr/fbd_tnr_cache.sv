module fbd_tnr_cache
  import fbd_tnr_pkg::*;
#(
    parameter int unsigned MAX_LINE = MAX_LINE_DEFAULT,
    parameter int unsigned RANGE_Y  = RANGE_Y_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode,
    input logic units_clear,

    // fill
    input logic         fetch_cache_write_valid,
    input cache_write_t fetch_cache_write,

    // window reads
    input  logic                        motion_cache_read_valid,
    input  cache_read_t                 motion_cache_read,
    input  logic        [SIZE_BITS-1:0] motion_cache_width,
    input  logic        [SIZE_BITS-1:0] motion_cache_height,
    output logic                        cache_read_valid,
    output logic        [TILE_BITS-1:0] cache_read_luma,
    output logic        [TILE_BITS-1:0] cache_read_chroma
);

  localparam int unsigned Slots = cache_slots(RANGE_Y);
  localparam int unsigned Parities = 2;
  localparam int unsigned BankDepth = MAX_LINE / (Parities * BLOCK_WIDTH);
  localparam int unsigned BankAddressBits = $clog2(BankDepth);
  localparam int unsigned LineSelectBits = $clog2(Parities * BLOCK_HEIGHT);
  localparam int unsigned ColumnSelectBits = $clog2(Parities * BLOCK_WIDTH);

  // read pipeline
  logic bank_read_valid_q;
  logic shift_valid_q;
  logic cache_read_valid_q;

  logic [Parities-1:0][BankAddressBits-1:0] request_luma_address_q;
  logic [Parities-1:0] request_luma_read_q;
  logic [Parities-1:0][BankAddressBits-1:0] request_chroma_address_q;
  logic [Parities-1:0] request_chroma_read_q;
  logic [Slots-1:0] request_even_slot_q;
  logic [Slots-1:0] request_odd_slot_q;
  logic [BLOCK_HEIGHT-1:0][LineSelectBits-1:0] request_line_select_q;
  logic [BLOCK_WIDTH-1:0][ColumnSelectBits-1:0] request_luma_column_select_q;
  logic [BLOCK_WIDTH-1:0][ColumnSelectBits-1:0] request_chroma_column_select_q;

  // banks
  logic [BankAddressBits-1:0] write_address;
  logic [Slots-1:0] slot_read;
  logic [Parities-1:0][Slots-1:0] luma_bank_read;
  logic [Parities-1:0][Slots-1:0] chroma_bank_read;
  logic [Parities-1:0][Slots-1:0] bank_write;
  logic [Parities-1:0][Slots-1:0][TILE_BITS-1:0] luma_bank_data;
  logic [Parities-1:0][Slots-1:0][TILE_BITS-1:0] chroma_bank_data;

  // The frame and tile row of a fill, the frame of a read and the column bits
  // above the bank address are used only by the bound checker.
  logic unused_tags;

  assign unused_tags = ^{
    motion_cache_read.frame,
    fetch_cache_write.row,
    fetch_cache_write.frame,
    fetch_cache_write.column
  };

  // valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_read_valid_q <= 1'b0;
      shift_valid_q <= 1'b0;
      cache_read_valid_q <= 1'b0;
    end else if (units_clear) begin
      bank_read_valid_q <= 1'b0;
      shift_valid_q <= 1'b0;
      cache_read_valid_q <= 1'b0;
    end else begin
      bank_read_valid_q <= motion_cache_read_valid;
      shift_valid_q <= bank_read_valid_q;
      cache_read_valid_q <= shift_valid_q;
    end
  end

  assign cache_read_valid = cache_read_valid_q;

  // request decode
  fbd_tnr_cache_request #(
      .MAX_LINE(MAX_LINE),
      .RANGE_Y (RANGE_Y)
  ) u_request (
      .clk                           (clk),
      .test_mode                     (test_mode),
      .motion_cache_read_valid       (motion_cache_read_valid),
      .motion_cache_read_x           (motion_cache_read.x),
      .motion_cache_read_y           (motion_cache_read.y),
      .motion_cache_read_chroma_x    (motion_cache_read.chroma_x),
      .motion_cache_read_row         (motion_cache_read.row),
      .motion_cache_read_row_slot    (motion_cache_read.row_slot),
      .motion_cache_width            (motion_cache_width),
      .motion_cache_height           (motion_cache_height),
      .request_luma_address_q        (request_luma_address_q),
      .request_luma_read_q           (request_luma_read_q),
      .request_chroma_address_q      (request_chroma_address_q),
      .request_chroma_read_q         (request_chroma_read_q),
      .request_even_slot_q           (request_even_slot_q),
      .request_odd_slot_q            (request_odd_slot_q),
      .request_line_select_q         (request_line_select_q),
      .request_luma_column_select_q  (request_luma_column_select_q),
      .request_chroma_column_select_q(request_chroma_column_select_q)
  );

  // bank enables
  assign write_address = BankAddressBits'(fetch_cache_write.column >> 1);
  assign slot_read = request_even_slot_q | request_odd_slot_q;

  for (genvar parity = 0; parity < Parities; parity++) begin : g_parity
    for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
      assign luma_bank_read[parity][slot] = bank_read_valid_q && request_luma_read_q[parity] &&
          slot_read[slot];
      assign chroma_bank_read[parity][slot] = bank_read_valid_q &&
          request_chroma_read_q[parity] && slot_read[slot];
      assign bank_write[parity][slot] = fetch_cache_write_valid &&
          (fetch_cache_write.column[0] == 1'(parity)) &&
          (fetch_cache_write.slot == SLOT_BITS'(slot));

      fbd_tnr_cache_bank #(
          .DEPTH(BankDepth),
          .WIDTH(TILE_BITS)
      ) u_luma_bank (
          .clk          (clk),
          .test_mode    (test_mode),
          .read_enable  (luma_bank_read[parity][slot]),
          .read_address (request_luma_address_q[parity]),
          .write_enable (bank_write[parity][slot]),
          .write_address(write_address),
          .write_data   (fetch_cache_write.luma),
          .read_data    (luma_bank_data[parity][slot])
      );

      fbd_tnr_cache_bank #(
          .DEPTH(BankDepth),
          .WIDTH(TILE_BITS)
      ) u_chroma_bank (
          .clk          (clk),
          .test_mode    (test_mode),
          .read_enable  (chroma_bank_read[parity][slot]),
          .read_address (request_chroma_address_q[parity]),
          .write_enable (bank_write[parity][slot]),
          .write_address(write_address),
          .write_data   (fetch_cache_write.chroma),
          .read_data    (chroma_bank_data[parity][slot])
      );
    end
  end

  // window shifters
  fbd_tnr_cache_shifter #(
      .SLOTS(Slots)
  ) u_luma_shifter (
      .clk           (clk),
      .test_mode     (test_mode),
      .select_load   (bank_read_valid_q),
      .even_slot     (request_even_slot_q),
      .odd_slot      (request_odd_slot_q),
      .line_select   (request_line_select_q),
      .column_select (request_luma_column_select_q),
      .window_load   (shift_valid_q),
      .bank_read_data(luma_bank_data),
      .window_q      (cache_read_luma)
  );

  fbd_tnr_cache_shifter #(
      .SLOTS(Slots)
  ) u_chroma_shifter (
      .clk           (clk),
      .test_mode     (test_mode),
      .select_load   (bank_read_valid_q),
      .even_slot     (request_even_slot_q),
      .odd_slot      (request_odd_slot_q),
      .line_select   (request_line_select_q),
      .column_select (request_chroma_column_select_q),
      .window_load   (shift_valid_q),
      .bank_read_data(chroma_bank_data),
      .window_q      (cache_read_chroma)
  );

endmodule
