module fbd_tnr_cache_formal
  import fbd_tnr_pkg::*;
#(
    parameter  int unsigned MAX_LINE = 64,
    parameter  int unsigned RANGE_Y  = 4,
    parameter  int unsigned HEIGHT_LIMIT = HEIGHT_MAX,
    localparam int unsigned Slots    = cache_slots(RANGE_Y)
) (
    input logic clk,
    input logic rst_n,
    input logic units_clear,

    input logic         fetch_cache_write_valid,
    input cache_write_t fetch_cache_write,

    input logic                        motion_cache_read_valid,
    input cache_read_t                 motion_cache_read,
    input logic        [SIZE_BITS-1:0] motion_cache_width,
    input logic        [SIZE_BITS-1:0] motion_cache_height,

    input logic [Slots-1:0] slot_readable
);

  localparam int unsigned TileColumns = MAX_LINE / BLOCK_WIDTH;
  localparam int unsigned WideBits = COORD_BITS + 2;

  typedef logic signed [WideBits-1:0] wide_t;

  logic                 cache_read_valid;
  logic [TILE_BITS-1:0] cache_read_luma;
  logic [TILE_BITS-1:0] cache_read_chroma;

  fbd_tnr_cache #(
      .MAX_LINE(MAX_LINE),
      .RANGE_Y (RANGE_Y)
  ) u_cache (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .test_mode              (1'b0),
      .units_clear            (units_clear),
      .fetch_cache_write_valid(fetch_cache_write_valid),
      .fetch_cache_write      (fetch_cache_write),
      .motion_cache_read_valid(motion_cache_read_valid),
      .motion_cache_read      (motion_cache_read),
      .motion_cache_width     (motion_cache_width),
      .motion_cache_height    (motion_cache_height),
      .cache_read_valid       (cache_read_valid),
      .cache_read_luma        (cache_read_luma),
      .cache_read_chroma      (cache_read_chroma)
  );

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // slot of each window line by the specification's clamping and slot rule
  wide_t line_last;
  wide_t block_row;
  logic [SLOT_BITS-1:0] line_slot[BLOCK_HEIGHT];

  function automatic wide_t clamp(input wide_t value, input wide_t last);
    if (value < 0) begin
      return '0;
    end
    if (value > last) begin
      return last;
    end
    return value;
  endfunction

  assign line_last = wide_t'(motion_cache_height) - 1;
  assign block_row = wide_t'(motion_cache_read.row);

  for (genvar line = 0; line < BLOCK_HEIGHT; line++) begin : g_line
    wide_t source_line;
    wide_t slot_sum;

    assign source_line = clamp(wide_t'(motion_cache_read.y) + wide_t'(line), line_last);
    assign slot_sum = wide_t'(motion_cache_read.row_slot) + (source_line >>> 2) - block_row;
    assign line_slot[line] = (slot_sum < 0) ? SLOT_BITS'(slot_sum + wide_t'(Slots)) :
        (slot_sum >= wide_t'(Slots)) ? SLOT_BITS'(slot_sum - wide_t'(Slots)) : SLOT_BITS'(slot_sum);
  end

  // read protocol: legal frame, vector in range, and every slot it needs readable
  logic [Slots-1:0] readable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readable_q <= '0;
    end else begin
      readable_q <= slot_readable;
    end
  end

  always_comb begin
    if (rst_n && motion_cache_read_valid) begin
      assume (motion_cache_width[2:0] == '0);
      assume (motion_cache_width >= SIZE_BITS'(WIDTH_MIN));
      assume (motion_cache_width <= SIZE_BITS'(MAX_LINE));
      assume (motion_cache_height[1:0] == '0);
      assume (motion_cache_height >= SIZE_BITS'(HEIGHT_MIN));
      assume (motion_cache_height <= SIZE_BITS'(HEIGHT_LIMIT));
      assume (wide_t'(motion_cache_read.row) < wide_t'(motion_cache_height >> 2));
      assume (motion_cache_read.row_slot < SLOT_BITS'(Slots));
      assume (!motion_cache_read.chroma_x[0]);
      assume (wide_t'(motion_cache_read.x) >= -wide_t'(RANGE_X));
      assume (wide_t'(motion_cache_read.x) <= wide_t'(motion_cache_width) + wide_t'(RANGE_X));
      assume (motion_cache_read.chroma_x == {motion_cache_read.x[COORD_BITS-1:1], 1'b0});
      assume (wide_t'(motion_cache_read.y) >= 4 * block_row - wide_t'(RANGE_Y));
      assume (wide_t'(motion_cache_read.y) <= 4 * block_row + wide_t'(RANGE_Y));
      for (int line = 0; line < BLOCK_HEIGHT; line++) begin
        assume (slot_readable[line_slot[line]]);
      end
    end
  end

  // fill protocol: only slots that no read used in this or the last cycle
  always_comb begin
    if (rst_n && fetch_cache_write_valid) begin
      assume (fetch_cache_write.slot < SLOT_BITS'(Slots));
      assume (fetch_cache_write.column < COLUMN_BITS'(TileColumns));
      assume (!slot_readable[fetch_cache_write.slot]);
      assume (!readable_q[fetch_cache_write.slot]);
    end
  end

  // read valid, three cycles deep
  logic [CACHE_READ_LATENCY-1:0] expect_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q <= '0;
    end else if (units_clear) begin
      expect_valid_q <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[CACHE_READ_LATENCY-2:0], motion_cache_read_valid};
    end
  end

  // fixed latency, and no bank read and written in one cycle
  always_comb begin
    if (rst_n) begin
      assert (cache_read_valid == expect_valid_q[CACHE_READ_LATENCY-1]);
      assert (((u_cache.luma_bank_read | u_cache.chroma_bank_read) & u_cache.bank_write) == '0);
    end
  end

  logic unused_outputs;

  assign unused_outputs = ^{cache_read_luma, cache_read_chroma};

endmodule
