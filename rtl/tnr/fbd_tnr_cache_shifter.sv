module fbd_tnr_cache_shifter
  import fbd_tnr_pkg::*;
#(
    parameter int unsigned SLOTS = 4,
    localparam int unsigned Parities = 2,
    localparam int unsigned LineSelectBits = $clog2(Parities * BLOCK_HEIGHT),
    localparam int unsigned ColumnSelectBits = $clog2(Parities * BLOCK_WIDTH)
) (
    input logic clk,
    input logic test_mode,

    // select codes of the request, taken while the banks are read
    input logic                                          select_load,
    input logic [       SLOTS-1:0]                       even_slot,
    input logic [       SLOTS-1:0]                       odd_slot,
    input logic [BLOCK_HEIGHT-1:0][  LineSelectBits-1:0] line_select,
    input logic [ BLOCK_WIDTH-1:0][ColumnSelectBits-1:0] column_select,

    // bank outputs and window
    input  logic                                           window_load,
    input  logic [ Parities-1:0][SLOTS-1:0][TILE_BITS-1:0] bank_read_data,
    output logic [TILE_BITS-1:0]                           window_q
);

  localparam int unsigned LineBits = BLOCK_WIDTH * SAMPLE_BITS;

  logic select_clk;
  logic window_clk;

  logic [SLOTS-1:0] even_slot_q;
  logic [SLOTS-1:0] odd_slot_q;
  logic [BLOCK_HEIGHT-1:0][LineSelectBits-1:0] line_select_q;
  logic [BLOCK_WIDTH-1:0][ColumnSelectBits-1:0] column_select_q;

  logic [Parities-1:0][1:0][TILE_BITS-1:0] tile;
  logic [BLOCK_HEIGHT-1:0][Parities-1:0][LineBits-1:0] line;
  logic [TILE_BITS-1:0] window;

  // select registers
  fbd_clock_gate u_clock_gate_select (
      .clk        (clk),
      .enable     (select_load),
      .test_enable(test_mode),
      .gated_clk  (select_clk)
  );

  always_ff @(posedge select_clk) begin
    if (select_load) begin
      even_slot_q <= even_slot;
      odd_slot_q <= odd_slot;
      line_select_q <= line_select;
      column_select_q <= column_select;
    end
  end

  // Banks that were not read hold stale or unknown data. The slot select is
  // therefore an and-or with a zero select for them, not an index.
  always_comb begin
    tile = '0;
    for (int parity = 0; parity < Parities; parity++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        tile[parity][0] |= {TILE_BITS{even_slot_q[slot]}} & bank_read_data[parity][slot];
        tile[parity][1] |= {TILE_BITS{odd_slot_q[slot]}} & bank_read_data[parity][slot];
      end
    end
  end

  // line of 8 candidates, then column of 16
  always_comb begin
    for (int row = 0; row < BLOCK_HEIGHT; row++) begin
      for (int parity = 0; parity < Parities; parity++) begin
        line[row][parity] = tile[parity][line_select_q[row][LineSelectBits-1]]
            [line_select_q[row][LineSelectBits-2:0]*LineBits+:LineBits];
      end
    end
  end

  always_comb begin
    for (int row = 0; row < BLOCK_HEIGHT; row++) begin
      for (int column = 0; column < BLOCK_WIDTH; column++) begin
        window[(row*BLOCK_WIDTH+column)*SAMPLE_BITS+:SAMPLE_BITS] =
            line[row][column_select_q[column][ColumnSelectBits-1]]
            [column_select_q[column][ColumnSelectBits-2:0]*SAMPLE_BITS+:SAMPLE_BITS];
      end
    end
  end

  // window register
  fbd_clock_gate u_clock_gate_window (
      .clk        (clk),
      .enable     (window_load),
      .test_enable(test_mode),
      .gated_clk  (window_clk)
  );

  always_ff @(posedge window_clk) begin
    if (window_load) begin
      window_q <= window;
    end
  end

endmodule
