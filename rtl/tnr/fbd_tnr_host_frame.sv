module fbd_tnr_host_frame
  import fbd_tnr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic test_mode,

    // control
    input logic regs_frame_clear,
    input logic regs_frame_enable_rise,
    input logic input_host_frame_start,

    // live frame registers
    input logic          [       SIZE_BITS-1:0] regs_frame_width,
    input logic          [       SIZE_BITS-1:0] regs_frame_height,
    input logic          [      DELAY_BITS-1:0] regs_frame_output_delay,
    input logic          [  4*PENALTY_BITS-1:0] regs_frame_penalty,
    input logic          [SHIFT_FIELD_BITS-1:0] regs_frame_sad_shift,
    input logic          [SHIFT_FIELD_BITS-1:0] regs_frame_activity_shift,
    input logic          [   AXI_ADDR_BITS-1:0] regs_frame_ref_base0,
    input logic          [   AXI_ADDR_BITS-1:0] regs_frame_ref_base1,
    input logic          [   AXI_ADDR_BITS-1:0] regs_frame_ref_pitch,
    input logic          [   AXI_ADDR_BITS-1:0] regs_frame_mv_base0,
    input logic          [   AXI_ADDR_BITS-1:0] regs_frame_mv_base1,
    input logic          [   AXI_ADDR_BITS-1:0] regs_frame_mv_pitch,
    input weight_table_t                        regs_frame_luma_weights,
    input weight_table_t                        regs_frame_chroma_weights,
    input weight_table_t                        regs_frame_sad_factors,

    // checks for the status
    output logic frame_regs_config_error,
    output logic frame_regs_reference_valid,

    // the set of the newest frame
    output frame_set_t                            host_frame_set,
    output logic          [FRAME_NUMBER_BITS-1:0] host_frame_number,
    output logic                                  host_frame_set_ready,
    output weight_table_t                         host_luma_weights,
    output weight_table_t                         host_chroma_weights,
    output weight_table_t                         host_sad_factors
);

  localparam int unsigned PITCH_BITS = AXI_ADDR_BITS - BUFFER_ALIGN_BITS;
  localparam int unsigned LINES_BITS = SIZE_BITS - 1;
  localparam int unsigned BLOCK_ROWS_BITS = LINES_BITS - 2;
  localparam int unsigned PITCH_SPLIT = PITCH_BITS / 2;
  localparam int unsigned SPAN_BITS = PITCH_BITS + LINES_BITS;
  localparam int unsigned REF_PART_BITS = LINES_BITS + PITCH_SPLIT;
  localparam int unsigned MV_PART_BITS = BLOCK_ROWS_BITS + PITCH_SPLIT;
  localparam int unsigned END_BITS = AXI_ADDR_BITS + 1;
  localparam int unsigned TOTAL_BITS = AXI_ADDR_BITS + 2;
  localparam int unsigned SPAN_LOW_BITS = END_BITS - BUFFER_ALIGN_BITS;
  localparam int unsigned LINE_BYTES_BITS = SIZE_BITS + 2;
  localparam int unsigned ROW_BYTES_SHIFT = 4;
  localparam int unsigned BLOCKS_PER_BEAT_SHIFT = 6;
  localparam logic [TOTAL_BITS-1:0] AddressSpace = TOTAL_BITS'(64'h1_0000_0000);
  localparam int unsigned CHECK_STAGES = 4;

  // what decides whether the previous frame's reference fits this one
  typedef struct packed {
    logic [SIZE_BITS-1:0]     width;
    logic [SIZE_BITS-1:0]     height;
    logic [AXI_ADDR_BITS-1:0] ref_pitch;
    logic [AXI_ADDR_BITS-1:0] mv_pitch;
    logic [AXI_ADDR_BITS-1:0] ref_base0;
    logic [AXI_ADDR_BITS-1:0] ref_base1;
    logic [AXI_ADDR_BITS-1:0] mv_base0;
    logic [AXI_ADDR_BITS-1:0] mv_base1;
  } geometry_t;

  logic                                  frame_start;
  geometry_t                             live_geometry;

  // frame sequence state
  logic                                  select_q;
  logic          [FRAME_NUMBER_BITS-1:0] next_number_q;
  logic          [FRAME_NUMBER_BITS-1:0] frame_number_q;
  logic                                  previous_started_q;
  logic                                  set_ready_q;
  logic          [     CHECK_STAGES-1:0] check_valid_q;
  logic                                  reference_valid_q;
  logic                                  config_error_q;
  logic                                  config_error_event_q;

  // captured set
  frame_set_t                            set_q;
  frame_set_t                            set_capture;
  weight_table_t                         luma_weights_q;
  weight_table_t                         chroma_weights_q;
  weight_table_t                         sad_factors_q;
  geometry_t                             geometry_q;
  logic                                  same_geometry_q;
  logic                                  previous_error_q;
  logic          [       LINES_BITS-1:0] last_line_q;
  logic          [  BLOCK_ROWS_BITS-1:0] last_block_row_q;
  logic          [  LINE_BYTES_BITS-1:0] line_bytes_q;
  logic          [  LINE_BYTES_BITS-1:0] vector_row_bytes_q;
  logic          [       PITCH_BITS-1:0] ref_pitch_units_q;
  logic          [       PITCH_BITS-1:0] mv_pitch_units_q;

  // partial products
  logic          [    REF_PART_BITS-1:0] ref_low_q;
  logic          [    REF_PART_BITS-1:0] ref_high_q;
  logic          [     MV_PART_BITS-1:0] mv_low_q;
  logic          [     MV_PART_BITS-1:0] mv_high_q;

  // spans and last lines of the buffers
  logic          [        SPAN_BITS-1:0] ref_span_q;
  logic          [        SPAN_BITS-1:0] mv_span_q;
  logic          [         END_BITS-1:0] ref_read_end_q;
  logic          [         END_BITS-1:0] ref_write_end_q;
  logic          [         END_BITS-1:0] mv_read_end_q;
  logic          [         END_BITS-1:0] mv_write_end_q;
  logic                                  pitch_error_q;

  // buffer tops
  logic          [       TOTAL_BITS-1:0] ref_read_top_q;
  logic          [       TOTAL_BITS-1:0] ref_write_top_q;
  logic          [       TOTAL_BITS-1:0] mv_read_top_q;
  logic          [       TOTAL_BITS-1:0] mv_write_top_q;
  logic                                  span_overflow_q;

  logic                                  config_error;

  // gated clocks
  logic                                  set_clk;
  logic                                  tables_clk;
  logic                                  products_clk;
  logic                                  spans_clk;
  logic                                  tops_clk;

  assign frame_start = input_host_frame_start && !regs_frame_clear;

  assign live_geometry = '{
          width: regs_frame_width,
          height: regs_frame_height,
          ref_pitch: regs_frame_ref_pitch,
          mv_pitch: regs_frame_mv_pitch,
          ref_base0: regs_frame_ref_base0,
          ref_base1: regs_frame_ref_base1,
          mv_base0: regs_frame_mv_base0,
          mv_base1: regs_frame_mv_base1
      };

  // frame sequence, the select bit names the buffer this frame writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q       <= 1'b0;
      next_number_q  <= '0;
      frame_number_q <= '0;
    end else if (regs_frame_clear) begin
      select_q       <= 1'b0;
      next_number_q  <= '0;
      frame_number_q <= '0;
    end else if (frame_start) begin
      select_q       <= !select_q;
      next_number_q  <= next_number_q + 1'b1;
      frame_number_q <= next_number_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_started_q <= 1'b0;
    end else if (regs_frame_clear || regs_frame_enable_rise) begin
      previous_started_q <= 1'b0;
    end else if (frame_start) begin
      previous_started_q <= 1'b1;
    end
  end

  // set capture, the checks fill in the last two fields
  always_comb begin
    set_capture                = '0;
    set_capture.width          = regs_frame_width;
    set_capture.height         = regs_frame_height;
    set_capture.output_delay   = regs_frame_output_delay;
    set_capture.penalty        = regs_frame_penalty;
    set_capture.sad_shift      = regs_frame_sad_shift;
    set_capture.activity_shift = regs_frame_activity_shift;
    set_capture.ref_read_base  = select_q ? regs_frame_ref_base0 : regs_frame_ref_base1;
    set_capture.ref_write_base = select_q ? regs_frame_ref_base1 : regs_frame_ref_base0;
    set_capture.ref_pitch      = regs_frame_ref_pitch;
    set_capture.mv_read_base   = select_q ? regs_frame_mv_base0 : regs_frame_mv_base1;
    set_capture.mv_write_base  = select_q ? regs_frame_mv_base1 : regs_frame_mv_base0;
    set_capture.mv_pitch       = regs_frame_mv_pitch;
  end

  fbd_clock_gate u_clock_gate_set (
      .clk        (clk),
      .enable     (frame_start),
      .test_enable(test_mode),
      .gated_clk  (set_clk)
  );

  always_ff @(posedge set_clk) begin
    if (frame_start) begin
      set_q <= set_capture;
      geometry_q <= live_geometry;
      same_geometry_q <= previous_started_q && live_geometry == geometry_q;
      previous_error_q <= config_error_q;
      last_line_q <= LINES_BITS'(regs_frame_height - 1'b1);
      last_block_row_q <= BLOCK_ROWS_BITS'(regs_frame_height[SIZE_BITS-1:2] - 1'b1);
      line_bytes_q <= LINE_BYTES_BITS'({regs_frame_width, 2'b00});
      vector_row_bytes_q   <= LINE_BYTES_BITS'(
          (LINE_BYTES_BITS'(regs_frame_width) + LINE_BYTES_BITS'((1 << BLOCKS_PER_BEAT_SHIFT) - 1))
          >> BLOCKS_PER_BEAT_SHIFT) << ROW_BYTES_SHIFT;
      // The span products read their own pitch copies, because set_q also drives every unit.
      ref_pitch_units_q <= regs_frame_ref_pitch[AXI_ADDR_BITS-1:BUFFER_ALIGN_BITS];
      mv_pitch_units_q <= regs_frame_mv_pitch[AXI_ADDR_BITS-1:BUFFER_ALIGN_BITS];
    end
  end

  fbd_clock_gate u_clock_gate_tables (
      .clk        (clk),
      .enable     (frame_start),
      .test_enable(test_mode),
      .gated_clk  (tables_clk)
  );

  always_ff @(posedge tables_clk) begin
    if (frame_start) begin
      luma_weights_q <= regs_frame_luma_weights;
      chroma_weights_q <= regs_frame_chroma_weights;
      sad_factors_q <= regs_frame_sad_factors;
    end
  end

  // The buffer spans need (HEIGHT - 1) * REF_PITCH and (Hb - 1) * MV_PITCH in 46 bits.
  // Each product is split at the middle of the pitch into two partial products here
  // and summed in the next stage to keep every stage within one multiply or one add.
  // The captured set stays put until the next frame start, so later stages read it directly.
  fbd_clock_gate u_clock_gate_products (
      .clk        (clk),
      .enable     (check_valid_q[0]),
      .test_enable(test_mode),
      .gated_clk  (products_clk)
  );

  always_ff @(posedge products_clk) begin
    if (check_valid_q[0]) begin
      ref_low_q <= REF_PART_BITS'(last_line_q) * REF_PART_BITS'(ref_pitch_units_q[PITCH_SPLIT-1:0]);
      ref_high_q <= REF_PART_BITS'(last_line_q) *
          REF_PART_BITS'(ref_pitch_units_q[PITCH_BITS-1:PITCH_SPLIT]);
      mv_low_q <= MV_PART_BITS'(last_block_row_q) *
          MV_PART_BITS'(mv_pitch_units_q[PITCH_SPLIT-1:0]);
      mv_high_q <= MV_PART_BITS'(last_block_row_q) *
          MV_PART_BITS'(mv_pitch_units_q[PITCH_BITS-1:PITCH_SPLIT]);
    end
  end

  fbd_clock_gate u_clock_gate_spans (
      .clk        (clk),
      .enable     (check_valid_q[1]),
      .test_enable(test_mode),
      .gated_clk  (spans_clk)
  );

  always_ff @(posedge spans_clk) begin
    if (check_valid_q[1]) begin
      ref_span_q <= SPAN_BITS'(ref_low_q) + (SPAN_BITS'(ref_high_q) << PITCH_SPLIT);
      mv_span_q <= SPAN_BITS'(mv_low_q) + (SPAN_BITS'(mv_high_q) << PITCH_SPLIT);
      ref_read_end_q <= END_BITS'(set_q.ref_read_base) + END_BITS'(line_bytes_q);
      ref_write_end_q <= END_BITS'(set_q.ref_write_base) + END_BITS'(line_bytes_q);
      mv_read_end_q <= END_BITS'(set_q.mv_read_base) + END_BITS'(vector_row_bytes_q);
      mv_write_end_q <= END_BITS'(set_q.mv_write_base) + END_BITS'(vector_row_bytes_q);
      pitch_error_q <= set_q.ref_pitch < AXI_ADDR_BITS'(line_bytes_q) ||
          set_q.mv_pitch < AXI_ADDR_BITS'(vector_row_bytes_q);
    end
  end

  fbd_clock_gate u_clock_gate_tops (
      .clk        (clk),
      .enable     (check_valid_q[2]),
      .test_enable(test_mode),
      .gated_clk  (tops_clk)
  );

  // a span of 2^33 bytes or more passes the top whatever the base
  always_ff @(posedge tops_clk) begin
    if (check_valid_q[2]) begin
      ref_read_top_q <= TOTAL_BITS'(ref_read_end_q) +
          TOTAL_BITS'({ref_span_q[SPAN_LOW_BITS-1:0], BUFFER_ALIGN_BITS'(0)});
      ref_write_top_q <= TOTAL_BITS'(ref_write_end_q) +
          TOTAL_BITS'({ref_span_q[SPAN_LOW_BITS-1:0], BUFFER_ALIGN_BITS'(0)});
      mv_read_top_q <= TOTAL_BITS'(mv_read_end_q) +
          TOTAL_BITS'({mv_span_q[SPAN_LOW_BITS-1:0], BUFFER_ALIGN_BITS'(0)});
      mv_write_top_q <= TOTAL_BITS'(mv_write_end_q) +
          TOTAL_BITS'({mv_span_q[SPAN_LOW_BITS-1:0], BUFFER_ALIGN_BITS'(0)});
      span_overflow_q <= ref_span_q[SPAN_BITS-1:SPAN_LOW_BITS] != '0 ||
          mv_span_q[SPAN_BITS-1:SPAN_LOW_BITS] != '0;
    end
  end

  assign config_error = pitch_error_q || span_overflow_q ||
      ref_read_top_q > AddressSpace || ref_write_top_q > AddressSpace ||
      mv_read_top_q > AddressSpace || mv_write_top_q > AddressSpace;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= '0;
    end else if (regs_frame_clear) begin
      check_valid_q <= '0;
    end else begin
      check_valid_q <= {check_valid_q[CHECK_STAGES-2:0], frame_start};
    end
  end

  // results, ready once both are known
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_ready_q          <= 1'b0;
      config_error_q       <= 1'b0;
      reference_valid_q    <= 1'b0;
      config_error_event_q <= 1'b0;
    end else if (regs_frame_clear) begin
      set_ready_q          <= 1'b0;
      config_error_q       <= 1'b0;
      reference_valid_q    <= 1'b0;
      config_error_event_q <= 1'b0;
    end else begin
      config_error_event_q <= check_valid_q[CHECK_STAGES-1] && config_error;
      if (frame_start) begin
        set_ready_q <= 1'b0;
      end else if (check_valid_q[CHECK_STAGES-1]) begin
        set_ready_q       <= 1'b1;
        config_error_q    <= config_error;
        reference_valid_q <= same_geometry_q && !previous_error_q && !config_error;
      end
    end
  end

  always_comb begin
    host_frame_set                 = set_q;
    host_frame_set.config_error    = config_error_q;
    host_frame_set.reference_valid = reference_valid_q;
  end

  assign host_frame_number = frame_number_q;
  assign host_frame_set_ready = set_ready_q;
  assign host_luma_weights = luma_weights_q;
  assign host_chroma_weights = chroma_weights_q;
  assign host_sad_factors = sad_factors_q;

  assign frame_regs_config_error = config_error_event_q;
  assign frame_regs_reference_valid = reference_valid_q;

endmodule
