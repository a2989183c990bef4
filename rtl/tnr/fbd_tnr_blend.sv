module fbd_tnr_blend
  import fbd_tnr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic test_mode,
    input logic units_clear,

    // frame set and tables
    input frame_set_t    host_frame_set,
    input weight_table_t host_luma_weights,
    input weight_table_t host_chroma_weights,
    input weight_table_t host_sad_factors,

    // decided blocks with their compensated windows
    input logic                         motion_blend_valid,
    input blend_block_t                 motion_blend_block,
    input logic         [TILE_BITS-1:0] cache_read_luma,
    input logic         [TILE_BITS-1:0] cache_read_chroma,

    // output buffers
    output logic                            blend_output_write_valid,
    output logic                            blend_output_write_buffer,
    output logic      [                1:0] blend_output_write_line,
    output logic      [      BEAT_BITS-1:0] blend_output_write_beat,
    output logic      [BEAT_PIXEL_BITS-1:0] blend_output_write_data,
    output logic                            blend_output_row_done,
    output logic                            blend_output_row_buffer,
    output row_info_t                       blend_output_row_info,
    output logic                            blend_host_busy
);

  localparam int unsigned LANES = PIXELS_PER_BEAT;
  localparam int unsigned DIFF_BITS = SAMPLE_BITS + 1;
  localparam int unsigned ACTIVITY_BITS = SAMPLE_BITS;
  localparam int unsigned SUM_BITS = SAMPLE_BITS + 2;
  localparam int unsigned SCALE_BITS = WEIGHT_BITS;
  localparam int unsigned PRODUCT_BITS = DIFF_BITS + SCALE_BITS;
  localparam int unsigned WEIGHT_PRODUCT_BITS = 2 * WEIGHT_BITS;
  localparam int unsigned ROUND_SHIFT = 6;
  localparam int unsigned LINE_BITS = 2;
  localparam int unsigned BEAT_COUNT_BITS = $clog2(BLOCK_CYCLES);
  localparam int unsigned COLUMN_INDEX_BITS = $clog2(BLOCK_WIDTH);
  localparam logic [BEAT_COUNT_BITS-1:0] LastBeat = BEAT_COUNT_BITS'(BLOCK_CYCLES - 1);

  typedef logic signed [DIFF_BITS-1:0] diff_t;
  typedef logic [SAMPLE_BITS-1:0] sample_t;

  // what travels with each beat
  typedef struct packed {
    logic                 buffer;
    logic [LINE_BITS-1:0] line;
    logic [BEAT_BITS-1:0] beat;
    logic                 row_done;
    row_info_t            info;
  } beat_tag_t;

  // block capture
  logic                                 capture_enable;
  logic                                 capture_clk;
  blend_block_t                         block_q;
  logic          [       TILE_BITS-1:0] block_luma_q;
  logic          [       TILE_BITS-1:0] block_chroma_q;
  logic                                 serial_active_q;
  logic          [ BEAT_COUNT_BITS-1:0] serial_beat_q;

  // difference stage
  logic                                 difference_clk;
  logic                                 difference_valid_q;
  beat_tag_t                            difference_tag_q;
  logic          [        SAD_BITS-1:0] difference_sad_q;
  logic                                 difference_load_q;
  diff_t                                difference_luma_q     [BLOCK_WIDTH];
  diff_t                                difference_chroma_q   [BLOCK_WIDTH];
  logic          [ BEAT_PIXEL_BITS-1:0] difference_current_q;
  beat_tag_t                            serial_tag;
  logic                                 serial_load;
  diff_t                                line_luma_diff        [BLOCK_WIDTH];
  diff_t                                line_chroma_diff      [BLOCK_WIDTH];
  logic          [ BEAT_PIXEL_BITS-1:0] line_current;

  // activity stage
  logic                                 activity_clk;
  logic                                 activity_valid_q;
  beat_tag_t                            activity_tag_q;
  logic          [        SAD_BITS-1:0] activity_sad_q;
  logic          [   ACTIVITY_BITS-1:0] activity_luma_q       [      LANES];
  logic          [   ACTIVITY_BITS-1:0] activity_chroma_q     [      LANES];
  diff_t                                activity_luma_diff_q  [      LANES];
  diff_t                                activity_chroma_diff_q[      LANES];
  logic          [ BEAT_PIXEL_BITS-1:0] activity_current_q;
  logic          [   ACTIVITY_BITS-1:0] lane_luma_activity    [      LANES];
  logic          [   ACTIVITY_BITS-1:0] lane_chroma_activity  [      LANES];
  diff_t                                lane_luma_diff        [      LANES];
  diff_t                                lane_chroma_diff      [      LANES];

  // frame tables
  logic                                 tables_load;
  logic                                 tables_clk;
  weight_table_t                        luma_weights_q;
  weight_table_t                        chroma_weights_q;
  weight_table_t                        sad_factors_q;
  logic          [SHIFT_FIELD_BITS-1:0] sad_shift_q;
  logic          [SHIFT_FIELD_BITS-1:0] activity_shift_q;

  // weight stage
  logic                                 weight_clk;
  logic                                 weight_valid_q;
  beat_tag_t                            weight_tag_q;
  logic          [     WEIGHT_BITS-1:0] weight_luma_q         [      LANES];
  logic          [     WEIGHT_BITS-1:0] weight_chroma_q       [      LANES];
  logic          [     WEIGHT_BITS-1:0] weight_factor_q;
  diff_t                                weight_luma_diff_q    [      LANES];
  diff_t                                weight_chroma_diff_q  [      LANES];
  logic          [ BEAT_PIXEL_BITS-1:0] weight_current_q;
  logic          [     WEIGHT_BITS-1:0] lane_luma_weight      [      LANES];
  logic          [     WEIGHT_BITS-1:0] lane_chroma_weight    [      LANES];
  logic          [     WEIGHT_BITS-1:0] block_factor;

  // scale stage
  logic                                 scale_clk;
  logic                                 scale_valid_q;
  beat_tag_t                            scale_tag_q;
  logic          [      SCALE_BITS-1:0] scale_luma_q          [      LANES];
  logic          [      SCALE_BITS-1:0] scale_chroma_q        [      LANES];
  diff_t                                scale_luma_diff_q     [      LANES];
  diff_t                                scale_chroma_diff_q   [      LANES];
  logic          [ BEAT_PIXEL_BITS-1:0] scale_current_q;
  logic          [      SCALE_BITS-1:0] lane_luma_scale       [      LANES];
  logic          [      SCALE_BITS-1:0] lane_chroma_scale     [      LANES];

  // product stage
  logic                                 product_clk;
  logic                                 product_valid_q;
  beat_tag_t                            product_tag_q;
  logic signed   [    PRODUCT_BITS-1:0] product_luma_q        [      LANES];
  logic signed   [    PRODUCT_BITS-1:0] product_chroma_q      [      LANES];
  logic          [ BEAT_PIXEL_BITS-1:0] product_current_q;

  // output write and row completion
  logic                                 write_clk;
  logic                                 write_valid_q;
  logic                                 write_buffer_q;
  logic          [       LINE_BITS-1:0] write_line_q;
  logic          [       BEAT_BITS-1:0] write_beat_q;
  logic                                 write_row_done_q;
  row_info_t                            write_info_q;
  logic          [ BEAT_PIXEL_BITS-1:0] write_data_q;
  logic          [ BEAT_PIXEL_BITS-1:0] result_data;
  logic                                 row_done_q;
  logic                                 row_buffer_q;
  row_info_t                            row_info_q;

  logic                                 unused_set;

  // activity, clamped table index
  function automatic logic [ACTIVITY_BITS-1:0] activity(input diff_t left, input diff_t center,
                                                        input diff_t right);
    logic [SUM_BITS-1:0] sum;
    sum = SUM_BITS'(magnitude(left)) + SUM_BITS'({magnitude(center), 1'b0}) +
        SUM_BITS'(magnitude(right));
    return ACTIVITY_BITS'(sum >> 2);
  endfunction

  function automatic logic [SAMPLE_BITS-1:0] magnitude(input diff_t value);
    return value[DIFF_BITS-1] ? SAMPLE_BITS'(-value) : SAMPLE_BITS'(value);
  endfunction

  // column of a neighbour, or the centre where it falls outside the block
  function automatic logic [COLUMN_INDEX_BITS-1:0] neighbour(input int centre, input int offset);
    int column;
    column = centre + offset;
    if (column < 0 || column >= BLOCK_WIDTH) begin
      return COLUMN_INDEX_BITS'(centre);
    end
    return COLUMN_INDEX_BITS'(column);
  endfunction

  function automatic logic [WEIGHT_BITS-1:0] table_entry(input weight_table_t entries,
                                                         input logic [SAD_BITS-1:0] value,
                                                         input logic [SHIFT_FIELD_BITS-1:0] shift);
    logic [SAD_BITS-1:0] shifted;
    logic [TABLE_INDEX_BITS-1:0] index;
    shifted = value >> shift;
    index = shifted > SAD_BITS'(TABLE_ENTRIES - 1) ? TABLE_INDEX_BITS'(TABLE_ENTRIES - 1) :
        TABLE_INDEX_BITS'(shifted);
    return entries[WEIGHT_BITS*index+:WEIGHT_BITS];
  endfunction

  function automatic logic [SCALE_BITS-1:0] scale(input logic [WEIGHT_BITS-1:0] weight,
                                                  input logic [WEIGHT_BITS-1:0] factor);
    logic [WEIGHT_PRODUCT_BITS-1:0] product;
    product = WEIGHT_PRODUCT_BITS'(weight) * WEIGHT_PRODUCT_BITS'(factor) +
        WEIGHT_PRODUCT_BITS'(1 << (ROUND_SHIFT - 1));
    return SCALE_BITS'(product >> ROUND_SHIFT);
  endfunction

  function automatic sample_t result(input sample_t current,
                                     input logic signed [PRODUCT_BITS-1:0] product);
    logic signed [PRODUCT_BITS-ROUND_SHIFT-1:0] rounded;
    logic signed [DIFF_BITS+1:0] sum;
    rounded = (PRODUCT_BITS - ROUND_SHIFT)'((product + PRODUCT_BITS'(1 << (ROUND_SHIFT - 1))) >>>
                                            ROUND_SHIFT);
    sum = $signed({2'b00, current}) + (DIFF_BITS + 2)'(rounded);
    if (sum < 0) begin
      return '0;
    end
    if (sum > (DIFF_BITS + 2)'(SAMPLE_MAX)) begin
      return sample_t'(SAMPLE_MAX);
    end
    return sample_t'(sum);
  endfunction

  // block capture
  assign capture_enable = motion_blend_valid && !units_clear;

  fbd_clock_gate u_clock_gate_capture (
      .clk        (clk),
      .enable     (capture_enable),
      .test_enable(test_mode),
      .gated_clk  (capture_clk)
  );

  always_ff @(posedge capture_clk) begin
    if (capture_enable) begin
      block_q        <= motion_blend_block;
      block_luma_q   <= cache_read_luma;
      block_chroma_q <= cache_read_chroma;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serial_active_q <= 1'b0;
      serial_beat_q   <= '0;
    end else if (units_clear) begin
      serial_active_q <= 1'b0;
      serial_beat_q   <= '0;
    end else if (capture_enable) begin
      serial_active_q <= 1'b1;
      serial_beat_q   <= '0;
    end else if (serial_active_q) begin
      serial_active_q <= serial_beat_q != LastBeat;
      serial_beat_q   <= serial_beat_q + 1'b1;
    end
  end

  // line differences
  always_comb begin
    logic [LINE_BITS-1:0] line;
    line = serial_beat_q[BEAT_COUNT_BITS-1:1];
    for (int j = 0; j < BLOCK_WIDTH; j++) begin
      int unsigned pixel;
      sample_t current_luma;
      sample_t current_chroma;
      pixel = BLOCK_WIDTH * int'(line) + j;
      current_luma = block_q.current[PIXEL_BITS*pixel+:SAMPLE_BITS];
      current_chroma = block_q.current[PIXEL_BITS*pixel+SAMPLE_BITS+:SAMPLE_BITS];
      if (block_q.pass) begin
        line_luma_diff[j]   = '0;
        line_chroma_diff[j] = '0;
      end else begin
        line_luma_diff[j] = $signed({1'b0, block_luma_q[SAMPLE_BITS*pixel+:SAMPLE_BITS]}) -
            $signed({1'b0, current_luma});
        line_chroma_diff[j] = $signed({1'b0, block_chroma_q[SAMPLE_BITS*pixel+:SAMPLE_BITS]}) -
            $signed({1'b0, current_chroma});
      end
    end
    line_current = block_q.current[BEAT_PIXEL_BITS*serial_beat_q+:BEAT_PIXEL_BITS];
  end

  always_comb begin
    serial_tag          = '0;
    serial_tag.buffer   = block_q.buffer;
    serial_tag.line     = serial_beat_q[BEAT_COUNT_BITS-1:1];
    serial_tag.beat     = {block_q.column, serial_beat_q[0]};
    serial_tag.row_done = block_q.last_block && serial_beat_q == LastBeat;
    serial_tag.info     = block_q.info;
    serial_load         = block_q.info.first_row && block_q.column == '0 && serial_beat_q == '0;
  end

  fbd_clock_gate u_clock_gate_difference (
      .clk        (clk),
      .enable     (serial_active_q),
      .test_enable(test_mode),
      .gated_clk  (difference_clk)
  );

  always_ff @(posedge difference_clk) begin
    if (serial_active_q) begin
      difference_tag_q     <= serial_tag;
      difference_sad_q     <= block_q.sad;
      difference_load_q    <= serial_load;
      difference_luma_q    <= line_luma_diff;
      difference_chroma_q  <= line_chroma_diff;
      difference_current_q <= line_current;
    end
  end

  // activity over each half, neighbours outside the block take the centre
  always_comb begin
    logic half;
    half = difference_tag_q.beat[0];
    for (int lane = 0; lane < LANES; lane++) begin
      int j;
      diff_t luma_left;
      diff_t luma_right;
      diff_t chroma_left;
      diff_t chroma_right;
      j = LANES * int'(half) + lane;
      luma_left = difference_luma_q[neighbour(j, -1)];
      luma_right = difference_luma_q[neighbour(j, 1)];
      chroma_left = difference_chroma_q[neighbour(j, -2)];
      chroma_right = difference_chroma_q[neighbour(j, 2)];
      lane_luma_activity[lane] = activity(luma_left, difference_luma_q[j], luma_right);
      lane_chroma_activity[lane] = activity(chroma_left, difference_chroma_q[j], chroma_right);
      lane_luma_diff[lane] = difference_luma_q[j];
      lane_chroma_diff[lane] = difference_chroma_q[j];
    end
  end

  fbd_clock_gate u_clock_gate_activity (
      .clk        (clk),
      .enable     (difference_valid_q),
      .test_enable(test_mode),
      .gated_clk  (activity_clk)
  );

  always_ff @(posedge activity_clk) begin
    if (difference_valid_q) begin
      activity_tag_q         <= difference_tag_q;
      activity_sad_q         <= difference_sad_q;
      activity_luma_q        <= lane_luma_activity;
      activity_chroma_q      <= lane_chroma_activity;
      activity_luma_diff_q   <= lane_luma_diff;
      activity_chroma_diff_q <= lane_chroma_diff;
      activity_current_q     <= difference_current_q;
    end
  end

  // The tables are loaded as the frame's first beat leaves the difference stage, not
  // when its block arrives, because the previous block still looks them up until then.
  // The host holds the set far longer than these two cycles.
  assign tables_load = difference_valid_q && difference_load_q;

  fbd_clock_gate u_clock_gate_tables (
      .clk        (clk),
      .enable     (tables_load),
      .test_enable(test_mode),
      .gated_clk  (tables_clk)
  );

  always_ff @(posedge tables_clk) begin
    if (tables_load) begin
      luma_weights_q   <= host_luma_weights;
      chroma_weights_q <= host_chroma_weights;
      sad_factors_q    <= host_sad_factors;
      sad_shift_q      <= host_frame_set.sad_shift;
      activity_shift_q <= host_frame_set.activity_shift;
    end
  end

  // table lookups
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_luma_weight[lane] =
          table_entry(luma_weights_q, SAD_BITS'(activity_luma_q[lane]), activity_shift_q);
      lane_chroma_weight[lane] =
          table_entry(chroma_weights_q, SAD_BITS'(activity_chroma_q[lane]), activity_shift_q);
    end
    block_factor = table_entry(sad_factors_q, activity_sad_q, sad_shift_q);
  end

  fbd_clock_gate u_clock_gate_weight (
      .clk        (clk),
      .enable     (activity_valid_q),
      .test_enable(test_mode),
      .gated_clk  (weight_clk)
  );

  always_ff @(posedge weight_clk) begin
    if (activity_valid_q) begin
      weight_tag_q         <= activity_tag_q;
      weight_luma_q        <= lane_luma_weight;
      weight_chroma_q      <= lane_chroma_weight;
      weight_factor_q      <= block_factor;
      weight_luma_diff_q   <= activity_luma_diff_q;
      weight_chroma_diff_q <= activity_chroma_diff_q;
      weight_current_q     <= activity_current_q;
    end
  end

  // blend factor per sample
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_luma_scale[lane]   = scale(weight_luma_q[lane], weight_factor_q);
      lane_chroma_scale[lane] = scale(weight_chroma_q[lane], weight_factor_q);
    end
  end

  fbd_clock_gate u_clock_gate_scale (
      .clk        (clk),
      .enable     (weight_valid_q),
      .test_enable(test_mode),
      .gated_clk  (scale_clk)
  );

  always_ff @(posedge scale_clk) begin
    if (weight_valid_q) begin
      scale_tag_q         <= weight_tag_q;
      scale_luma_q        <= lane_luma_scale;
      scale_chroma_q      <= lane_chroma_scale;
      scale_luma_diff_q   <= weight_luma_diff_q;
      scale_chroma_diff_q <= weight_chroma_diff_q;
      scale_current_q     <= weight_current_q;
    end
  end

  // weighted differences
  fbd_clock_gate u_clock_gate_product (
      .clk        (clk),
      .enable     (scale_valid_q),
      .test_enable(test_mode),
      .gated_clk  (product_clk)
  );

  always_ff @(posedge product_clk) begin
    if (scale_valid_q) begin
      product_tag_q     <= scale_tag_q;
      product_current_q <= scale_current_q;
      for (int lane = 0; lane < LANES; lane++) begin
        product_luma_q[lane] <= $signed(
            {1'b0, scale_luma_q[lane]}
        ) * PRODUCT_BITS'(scale_luma_diff_q[lane]);
        product_chroma_q[lane] <= $signed(
            {1'b0, scale_chroma_q[lane]}
        ) * PRODUCT_BITS'(scale_chroma_diff_q[lane]);
      end
    end
  end

  // rounded and clamped samples
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      result_data[PIXEL_BITS*lane+:SAMPLE_BITS] =
          result(product_current_q[PIXEL_BITS*lane+:SAMPLE_BITS], product_luma_q[lane]);
      result_data[PIXEL_BITS*lane+SAMPLE_BITS+:SAMPLE_BITS] = result(
          product_current_q[PIXEL_BITS*lane+SAMPLE_BITS+:SAMPLE_BITS], product_chroma_q[lane]);
    end
  end

  fbd_clock_gate u_clock_gate_write (
      .clk        (clk),
      .enable     (product_valid_q),
      .test_enable(test_mode),
      .gated_clk  (write_clk)
  );

  always_ff @(posedge write_clk) begin
    if (product_valid_q) begin
      write_buffer_q   <= product_tag_q.buffer;
      write_line_q     <= product_tag_q.line;
      write_beat_q     <= product_tag_q.beat;
      write_row_done_q <= product_tag_q.row_done;
      write_info_q     <= product_tag_q.info;
      write_data_q     <= result_data;
    end
  end

  // stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      difference_valid_q <= 1'b0;
      activity_valid_q   <= 1'b0;
      weight_valid_q     <= 1'b0;
      scale_valid_q      <= 1'b0;
      product_valid_q    <= 1'b0;
      write_valid_q      <= 1'b0;
    end else if (units_clear) begin
      difference_valid_q <= 1'b0;
      activity_valid_q   <= 1'b0;
      weight_valid_q     <= 1'b0;
      scale_valid_q      <= 1'b0;
      product_valid_q    <= 1'b0;
      write_valid_q      <= 1'b0;
    end else begin
      difference_valid_q <= serial_active_q;
      activity_valid_q   <= difference_valid_q;
      weight_valid_q     <= activity_valid_q;
      scale_valid_q      <= weight_valid_q;
      product_valid_q    <= scale_valid_q;
      write_valid_q      <= product_valid_q;
    end
  end

  // row completion, the cycle after the row's last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_done_q <= 1'b0;
    end else if (units_clear) begin
      row_done_q <= 1'b0;
    end else begin
      row_done_q <= write_valid_q && write_row_done_q;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid_q && write_row_done_q) begin
      row_buffer_q <= write_buffer_q;
      row_info_q   <= write_info_q;
    end
  end

  assign blend_output_write_valid = write_valid_q;
  assign blend_output_write_buffer = write_buffer_q;
  assign blend_output_write_line = write_line_q;
  assign blend_output_write_beat = write_beat_q;
  assign blend_output_write_data = write_data_q;
  assign blend_output_row_done = row_done_q;
  assign blend_output_row_buffer = row_buffer_q;
  assign blend_output_row_info = row_info_q;

  assign blend_host_busy = serial_active_q || difference_valid_q || activity_valid_q ||
      weight_valid_q || scale_valid_q || product_valid_q || write_valid_q || row_done_q;

  // only the blend shifts of the set are used here
  assign unused_set = ^{host_frame_set.width, host_frame_set.height, host_frame_set.output_delay,
                        host_frame_set.penalty, host_frame_set.ref_read_base,
                        host_frame_set.ref_write_base, host_frame_set.ref_pitch,
                        host_frame_set.mv_read_base, host_frame_set.mv_write_base,
                        host_frame_set.mv_pitch, host_frame_set.reference_valid,
                        host_frame_set.config_error, block_q.vector};

endmodule
