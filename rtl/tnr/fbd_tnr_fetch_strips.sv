module fbd_tnr_fetch_strips
  import fbd_tnr_pkg::*;
#(
    localparam int unsigned StripBits = $clog2(STRIPS),
    localparam int unsigned LineBits = $clog2(STRIP_LINES),
    localparam int unsigned TileBits = $clog2(STRIP_BEATS / BLOCK_BEATS),
    localparam int unsigned BeatBits = $clog2(STRIP_BEATS),
    localparam int unsigned StripColumnBits = COLUMN_BITS - TileBits
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode,
    input logic units_clear,

    // strip allocation, one strip per 16-beat column of a tile row
    input  logic                         issue_strips_allocate,
    input  logic [        SLOT_BITS-1:0] issue_strips_slot,
    input  logic [         ROW_BITS-1:0] issue_strips_row,
    input  logic [  StripColumnBits-1:0] issue_strips_column,
    input  logic [FRAME_NUMBER_BITS-1:0] issue_strips_frame,
    input  logic [         TileBits-1:0] issue_strips_last_tile,
    input  logic                         issue_strips_last_column,
    input  logic                         issue_strips_frame_first,
    input  logic                         issue_strips_write_error,
    output logic [        StripBits-1:0] strips_issue_next,
    output logic                         strips_issue_free,

    // reference beats
    input logic                     response_strips_valid,
    input logic [    StripBits-1:0] response_strips_strip,
    input logic [     LineBits-1:0] response_strips_line,
    input logic [     BeatBits-1:0] response_strips_beat,
    input logic                     response_strips_last,
    input logic                     response_strips_error,
    input logic [AXI_DATA_BITS-1:0] response_strips_data,

    // tile writes and finished tile rows
    output logic                         fetch_cache_write_valid,
    output cache_write_t                 fetch_cache_write,
    output logic                         strips_fill_row_done,
    output logic         [SLOT_BITS-1:0] strips_fill_row_slot,
    output logic                         strips_fill_row_error
);

  localparam int unsigned LinePixelBits = BLOCK_WIDTH * SAMPLE_BITS;
  localparam int unsigned BeatSampleBits = PIXELS_PER_BEAT * SAMPLE_BITS;
  localparam int unsigned EntryBits = 2 * LinePixelBits;
  localparam int unsigned EntryAddressBits = StripBits + TileBits;
  localparam int unsigned StripDepth = STRIPS * (STRIP_BEATS / BLOCK_BEATS);
  localparam int unsigned StripViews = 2 ** StripBits;

  typedef struct packed {
    logic [SLOT_BITS-1:0]         slot;
    logic [ROW_BITS-1:0]          row;
    logic [StripColumnBits-1:0]   column;
    logic [FRAME_NUMBER_BITS-1:0] frame;
    logic [TileBits-1:0]          last_tile;
    logic                         last_column;
    logic                         frame_first;
    logic                         write_error;
  } strip_info_t;

  // strip state
  logic        [   STRIPS-1:0] strip_busy_q;
  logic        [   STRIPS-1:0] strip_full_q;
  logic        [   STRIPS-1:0] strip_error_q;
  logic        [ LineBits-1:0] strip_lines_q      [STRIPS];
  strip_info_t                 strip_info_q       [STRIPS];
  strip_info_t                 allocate_info;
  logic        [StripBits-1:0] next_strip_q;

  // tile writer
  logic        [StripBits-1:0] writer_strip_q;
  logic        [ TileBits-1:0] writer_tile_q;
  logic                        writer_read;
  logic                        writer_strip_end;
  logic                        writer_row_error_q;
  logic                        writer_row_error;
  strip_info_t                 writer_info;

  assign allocate_info = '{
          slot: issue_strips_slot,
          row: issue_strips_row,
          column: issue_strips_column,
          frame: issue_strips_frame,
          last_tile: issue_strips_last_tile,
          last_column: issue_strips_last_column,
          frame_first: issue_strips_frame_first,
          write_error: issue_strips_write_error
      };

  // The strip indices wrap after the last strip. The spare view entries repeat it, so
  // that no read through an index can pass the end of an array.
  logic        [StripViews-1:0] strip_busy_view;
  logic        [StripViews-1:0] strip_full_view;
  logic        [StripViews-1:0] strip_error_view;
  strip_info_t                  strip_info_view  [StripViews];

  for (genvar view = 0; view < StripViews; view++) begin : g_strip_view
    localparam int unsigned Source = (view < STRIPS) ? view : STRIPS - 1;

    assign strip_busy_view[view]  = strip_busy_q[Source];
    assign strip_full_view[view]  = strip_full_q[Source];
    assign strip_error_view[view] = strip_error_q[Source];
    assign strip_info_view[view]  = strip_info_q[Source];
  end

  assign strips_issue_next = next_strip_q;
  assign strips_issue_free = !strip_busy_view[next_strip_q];

  assign writer_info = strip_info_view[writer_strip_q];
  assign writer_read = strip_full_view[writer_strip_q];
  assign writer_strip_end = writer_read && writer_tile_q == writer_info.last_tile;

  // allocation order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_strip_q <= '0;
    end else if (units_clear) begin
      next_strip_q <= '0;
    end else if (issue_strips_allocate) begin
      next_strip_q <= (next_strip_q == StripBits'(STRIPS - 1)) ? '0 : next_strip_q + 1'b1;
    end
  end

  // strip status
  for (genvar strip = 0; strip < STRIPS; strip++) begin : g_strip
    logic allocate;
    logic beat;
    logic release_strip;

    assign allocate = issue_strips_allocate && next_strip_q == StripBits'(strip);
    assign beat = response_strips_valid && response_strips_strip == StripBits'(strip);
    assign release_strip = writer_strip_end && writer_strip_q == StripBits'(strip);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        strip_busy_q[strip]  <= 1'b0;
        strip_full_q[strip]  <= 1'b0;
        strip_error_q[strip] <= 1'b0;
        strip_lines_q[strip] <= '0;
      end else if (units_clear || release_strip) begin
        strip_busy_q[strip]  <= 1'b0;
        strip_full_q[strip]  <= 1'b0;
        strip_error_q[strip] <= 1'b0;
        strip_lines_q[strip] <= '0;
      end else begin
        if (allocate) begin
          strip_busy_q[strip] <= 1'b1;
        end
        if (beat && response_strips_error) begin
          strip_error_q[strip] <= 1'b1;
        end
        if (beat && response_strips_last) begin
          strip_lines_q[strip] <= strip_lines_q[strip] + 1'b1;
          if (strip_lines_q[strip] == LineBits'(STRIP_LINES - 1)) begin
            strip_full_q[strip] <= 1'b1;
          end
        end
      end
    end
  end

  // strip descriptors
  logic info_clk;

  fbd_clock_gate u_clock_gate_info (
      .clk        (clk),
      .enable     (issue_strips_allocate),
      .test_enable(test_mode),
      .gated_clk  (info_clk)
  );

  for (genvar strip = 0; strip < STRIPS; strip++) begin : g_info
    always_ff @(posedge info_clk) begin
      if (issue_strips_allocate && next_strip_q == StripBits'(strip)) begin
        strip_info_q[strip] <= allocate_info;
      end
    end
  end

  // beat pairing
  logic [BeatSampleBits-1:0] beat_luma;
  logic [BeatSampleBits-1:0] beat_chroma;
  logic pair_capture;
  logic pair_write;
  logic pair_clk;
  logic [BeatSampleBits-1:0] pair_luma_q;
  logic [BeatSampleBits-1:0] pair_chroma_q;

  logic [2*PIXELS_PER_BEAT-1:0] unused_container_bits;

  for (genvar pixel = 0; pixel < PIXELS_PER_BEAT; pixel++) begin : g_unpack
    assign beat_luma[pixel*SAMPLE_BITS+:SAMPLE_BITS] =
        response_strips_data[(2*pixel)*CONTAINER_BITS+:SAMPLE_BITS];
    assign beat_chroma[pixel*SAMPLE_BITS+:SAMPLE_BITS] =
        response_strips_data[(2*pixel+1)*CONTAINER_BITS+:SAMPLE_BITS];
    assign unused_container_bits[2*pixel] =
        ^response_strips_data[(2*pixel)*CONTAINER_BITS+SAMPLE_BITS+:CONTAINER_BITS-SAMPLE_BITS];
    assign unused_container_bits[2*pixel+1] =
        ^response_strips_data[(2*pixel+1)*CONTAINER_BITS+SAMPLE_BITS+:CONTAINER_BITS-SAMPLE_BITS];
  end

  // bursts of one ID are never interleaved and every column has an even beat count,
  // so the even beat is held here and written with the odd one as a whole tile line.
  assign pair_capture = response_strips_valid && !response_strips_beat[0];
  assign pair_write   = response_strips_valid && response_strips_beat[0];

  fbd_clock_gate u_clock_gate_pair (
      .clk        (clk),
      .enable     (pair_capture),
      .test_enable(test_mode),
      .gated_clk  (pair_clk)
  );

  always_ff @(posedge pair_clk) begin
    if (pair_capture) begin
      pair_luma_q   <= beat_luma;
      pair_chroma_q <= beat_chroma;
    end
  end

  // assembly memory, one per tile line, addressed by strip and tile
  logic ram_clk;
  logic [EntryAddressBits-1:0] ram_write_address;
  logic [EntryBits-1:0] ram_write_data;
  logic [EntryAddressBits-1:0] ram_read_address;
  logic [STRIP_LINES-1:0][EntryBits-1:0] ram_read_data;

  assign ram_write_address = {response_strips_strip, response_strips_beat[BeatBits-1:1]};
  assign ram_write_data = {beat_chroma, pair_chroma_q, beat_luma, pair_luma_q};
  assign ram_read_address = {writer_strip_q, writer_tile_q};

  fbd_clock_gate u_clock_gate_ram (
      .clk        (clk),
      .enable     (pair_write || writer_read),
      .test_enable(test_mode),
      .gated_clk  (ram_clk)
  );

  for (genvar line = 0; line < STRIP_LINES; line++) begin : g_line
    fbd_ram_1r1w #(
        .DEPTH(StripDepth),
        .WIDTH(EntryBits)
    ) u_ram (
        .clk          (ram_clk),
        .write_enable (pair_write && response_strips_line == LineBits'(line)),
        .write_address(ram_write_address),
        .write_data   (ram_write_data),
        .read_enable  (writer_read),
        .read_address (ram_read_address),
        .read_data    (ram_read_data[line])
    );
  end

  // tile writer, strips in allocation order
  assign writer_row_error = (writer_info.frame_first ? 1'b0 : writer_row_error_q) ||
      strip_error_view[writer_strip_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_strip_q <= '0;
      writer_tile_q <= '0;
      writer_row_error_q <= 1'b0;
    end else if (units_clear) begin
      writer_strip_q <= '0;
      writer_tile_q <= '0;
      writer_row_error_q <= 1'b0;
    end else if (writer_strip_end) begin
      writer_strip_q <= (writer_strip_q == StripBits'(STRIPS - 1)) ? '0 : writer_strip_q + 1'b1;
      writer_tile_q <= '0;
      writer_row_error_q <= writer_row_error;
    end else if (writer_read) begin
      writer_tile_q <= writer_tile_q + 1'b1;
    end
  end

  // tile write stage
  logic write_clk;
  logic [SLOT_BITS-1:0] write_slot_q;
  logic [COLUMN_BITS-1:0] write_column_q;
  logic [ROW_BITS-1:0] write_row_q;
  logic [FRAME_NUMBER_BITS-1:0] write_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_cache_write_valid <= 1'b0;
      strips_fill_row_done <= 1'b0;
      strips_fill_row_slot <= '0;
      strips_fill_row_error <= 1'b0;
    end else if (units_clear) begin
      fetch_cache_write_valid <= 1'b0;
      strips_fill_row_done <= 1'b0;
      strips_fill_row_slot <= '0;
      strips_fill_row_error <= 1'b0;
    end else begin
      fetch_cache_write_valid <= writer_read;
      strips_fill_row_done <= writer_strip_end && writer_info.last_column;
      if (writer_strip_end && writer_info.last_column) begin
        strips_fill_row_slot  <= writer_info.slot;
        strips_fill_row_error <= writer_row_error || writer_info.write_error;
      end
    end
  end

  fbd_clock_gate u_clock_gate_write (
      .clk        (clk),
      .enable     (writer_read),
      .test_enable(test_mode),
      .gated_clk  (write_clk)
  );

  always_ff @(posedge write_clk) begin
    if (writer_read) begin
      write_slot_q   <= writer_info.slot;
      write_column_q <= {writer_info.column, writer_tile_q};
      write_row_q    <= writer_info.row;
      write_frame_q  <= writer_info.frame;
    end
  end

  // the tiles leave straight from the assembly memory outputs
  always_comb begin
    fetch_cache_write.slot   = write_slot_q;
    fetch_cache_write.column = write_column_q;
    fetch_cache_write.row    = write_row_q;
    fetch_cache_write.frame  = write_frame_q;
    for (int line = 0; line < STRIP_LINES; line++) begin
      fetch_cache_write.luma[line*LinePixelBits+:LinePixelBits] =
          ram_read_data[line][0+:LinePixelBits];
      fetch_cache_write.chroma[line*LinePixelBits+:LinePixelBits] =
          ram_read_data[line][LinePixelBits+:LinePixelBits];
    end
  end

endmodule
