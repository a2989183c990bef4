module fbd_tnr_motion
  import fbd_tnr_pkg::*;
#(
    parameter int unsigned MAX_LINE = MAX_LINE_DEFAULT,
    parameter int unsigned RANGE_Y  = RANGE_Y_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode,
    input logic units_clear,

    // host
    input  frame_set_t                         host_frame_set,
    input  logic       [FRAME_NUMBER_BITS-1:0] host_frame_number,
    input  logic                               host_frame_set_ready,
    output logic                               motion_host_busy,

    // current block rows
    input  logic                            input_motion_row_valid,
    input  logic                            input_motion_row_buffer,
    input  row_info_t                       input_motion_row_info,
    output logic                            motion_input_row_release,
    output logic                            motion_input_read_enable,
    output logic                            motion_input_read_buffer,
    output logic      [                1:0] motion_input_read_line,
    output logic      [      BEAT_BITS-1:0] motion_input_read_beat,
    input  logic      [BEAT_PIXEL_BITS-1:0] input_motion_read_data,

    // tile rows
    input  logic [COUNT_BITS-1:0] fetch_motion_fill_count,
    input  logic [ SLOTS_MAX-1:0] fetch_motion_slot_error,
    output logic [COUNT_BITS-1:0] motion_fetch_release_count,

    // previous-frame vector rows
    input  logic                        fetch_motion_vector_write_valid,
    input  logic [                 1:0] fetch_motion_vector_write_slot,
    input  logic [VECTOR_BEAT_BITS-1:0] fetch_motion_vector_write_beat,
    input  logic [       AXIS_BITS-1:0] fetch_motion_vector_write_data,
    input  logic [      COUNT_BITS-1:0] fetch_motion_vector_fill_count,
    input  logic [VECTOR_ROW_SLOTS-1:0] fetch_motion_vector_slot_error,
    output logic [      COUNT_BITS-1:0] motion_fetch_vector_release_count,

    // tile cache
    output logic                        motion_cache_read_valid,
    output cache_read_t                 motion_cache_read,
    output logic        [SIZE_BITS-1:0] motion_cache_width,
    output logic        [SIZE_BITS-1:0] motion_cache_height,
    input  logic                        cache_read_valid,
    input  logic        [TILE_BITS-1:0] cache_read_luma,

    // output buffers, blend and write-back
    input  logic         [1:0] output_motion_buffer_free,
    output logic               motion_blend_valid,
    output blend_block_t       motion_blend_block,
    output logic               motion_output_vector_valid,
    output vector_out_t        motion_output_vector
);

  localparam int unsigned BlockCountBits = COLUMN_BITS + 1;
  localparam int unsigned VectorBeats = MAX_LINE / (BLOCK_WIDTH * VECTORS_PER_BEAT);
  localparam int unsigned VectorBeatBits = $clog2(VectorBeats);

  // row control
  logic                           row_start;
  logic                           row_done;
  row_info_t                      row_info;
  logic                           row_input_buffer;
  logic                           row_output_buffer;
  logic                           row_pass;
  logic                           row_below_valid;
  logic      [BlockCountBits-1:0] row_blocks;
  logic      [     SLOT_BITS-1:0] row_tile_slot;
  logic      [               1:0] row_vector_slot;
  logic      [               1:0] row_vector_below_slot;
  logic                           row_vector_half;
  logic      [4*PENALTY_BITS-1:0] row_penalty;
  logic                           row_vector_write;
  logic      [ AXI_ADDR_BITS-1:0] row_vector_address;

  fbd_tnr_motion_rows #(
      .RANGE_Y(RANGE_Y)
  ) u_rows (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .units_clear                      (units_clear),
      .host_frame_set                   (host_frame_set),
      .host_frame_number                (host_frame_number),
      .host_frame_set_ready             (host_frame_set_ready),
      .motion_host_busy                 (motion_host_busy),
      .input_motion_row_valid           (input_motion_row_valid),
      .input_motion_row_buffer          (input_motion_row_buffer),
      .input_motion_row_info            (input_motion_row_info),
      .fetch_motion_fill_count          (fetch_motion_fill_count),
      .fetch_motion_slot_error          (fetch_motion_slot_error),
      .motion_fetch_release_count       (motion_fetch_release_count),
      .fetch_motion_vector_fill_count   (fetch_motion_vector_fill_count),
      .fetch_motion_vector_slot_error   (fetch_motion_vector_slot_error),
      .motion_fetch_vector_release_count(motion_fetch_vector_release_count),
      .output_motion_buffer_free        (output_motion_buffer_free),
      .row_start                        (row_start),
      .row_done                         (row_done),
      .row_info                         (row_info),
      .row_input_buffer                 (row_input_buffer),
      .row_output_buffer                (row_output_buffer),
      .row_pass                         (row_pass),
      .row_below_valid                  (row_below_valid),
      .row_blocks                       (row_blocks),
      .row_tile_slot                    (row_tile_slot),
      .row_vector_slot                  (row_vector_slot),
      .row_vector_below_slot            (row_vector_below_slot),
      .row_vector_half                  (row_vector_half),
      .row_penalty                      (row_penalty),
      .row_vector_write                 (row_vector_write),
      .row_vector_address               (row_vector_address),
      .row_width                        (motion_cache_width),
      .row_height                       (motion_cache_height)
  );

  // block sequencer and candidates
  logic                         pixel_capture;
  logic    [               2:0] pixel_capture_lane;
  logic                         pixel_block_load;
  logic                         pixel_blend_load;
  logic                         previous_read;
  logic    [VectorBeatBits-1:0] previous_read_beat;
  logic                         above_read;
  logic    [VectorBeatBits-1:0] above_read_beat;
  logic    [     AXIS_BITS-1:0] previous_beat;
  logic    [     AXIS_BITS-1:0] below_beat;
  logic    [     AXIS_BITS-1:0] above_beat;
  logic                         issue_valid;
  logic    [               2:0] issue_candidate;
  vector_t                      issue_vector;
  logic    [  PENALTY_BITS-1:0] issue_penalty;
  logic    [   COLUMN_BITS-1:0] issue_column;
  logic                         issue_last_block;
  logic                         decided_valid;
  vector_t                      decided_vector;
  logic    [   COLUMN_BITS-1:0] decided_column;
  logic                         decided_last_block;

  fbd_tnr_motion_issue #(
      .MAX_LINE(MAX_LINE),
      .RANGE_Y (RANGE_Y)
  ) u_issue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .test_mode               (test_mode),
      .units_clear             (units_clear),
      .row_start               (row_start),
      .row_done                (row_done),
      .row_info                (row_info),
      .row_input_buffer        (row_input_buffer),
      .row_pass                (row_pass),
      .row_below_valid         (row_below_valid),
      .row_blocks              (row_blocks),
      .row_tile_slot           (row_tile_slot),
      .row_penalty             (row_penalty),
      .motion_input_row_release(motion_input_row_release),
      .motion_input_read_enable(motion_input_read_enable),
      .motion_input_read_buffer(motion_input_read_buffer),
      .motion_input_read_line  (motion_input_read_line),
      .motion_input_read_beat  (motion_input_read_beat),
      .pixel_capture           (pixel_capture),
      .pixel_capture_lane      (pixel_capture_lane),
      .pixel_block_load        (pixel_block_load),
      .pixel_blend_load        (pixel_blend_load),
      .previous_read           (previous_read),
      .previous_read_beat      (previous_read_beat),
      .above_read              (above_read),
      .above_read_beat         (above_read_beat),
      .previous_beat           (previous_beat),
      .below_beat              (below_beat),
      .above_beat              (above_beat),
      .decided_vector          (decided_vector),
      .motion_cache_read_valid (motion_cache_read_valid),
      .motion_cache_read       (motion_cache_read),
      .issue_valid             (issue_valid),
      .issue_candidate         (issue_candidate),
      .issue_vector            (issue_vector),
      .issue_penalty           (issue_penalty),
      .issue_column            (issue_column),
      .issue_last_block        (issue_last_block)
  );

  // vector rows
  fbd_tnr_motion_vectors #(
      .MAX_LINE(MAX_LINE)
  ) u_vectors (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .test_mode                      (test_mode),
      .units_clear                    (units_clear),
      .fetch_motion_vector_write_valid(fetch_motion_vector_write_valid),
      .fetch_motion_vector_write_slot (fetch_motion_vector_write_slot),
      .fetch_motion_vector_write_beat (fetch_motion_vector_write_beat),
      .fetch_motion_vector_write_data (fetch_motion_vector_write_data),
      .row_below_valid                (row_below_valid),
      .row_vector_slot                (row_vector_slot),
      .row_vector_below_slot          (row_vector_below_slot),
      .row_vector_half                (row_vector_half),
      .previous_read                  (previous_read),
      .previous_read_beat             (previous_read_beat),
      .above_read                     (above_read),
      .above_read_beat                (above_read_beat),
      .previous_beat                  (previous_beat),
      .below_beat                     (below_beat),
      .above_beat                     (above_beat),
      .decided_valid                  (decided_valid),
      .decided_vector                 (decided_vector),
      .decided_column                 (decided_column),
      .decided_last_block             (decided_last_block)
  );

  // sad, decision, blend block and write-back
  fbd_tnr_motion_decide u_decide (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .test_mode                 (test_mode),
      .units_clear               (units_clear),
      .row_info                  (row_info),
      .row_pass                  (row_pass),
      .row_output_buffer         (row_output_buffer),
      .row_vector_write          (row_vector_write),
      .row_vector_address        (row_vector_address),
      .input_motion_read_data    (input_motion_read_data),
      .pixel_capture             (pixel_capture),
      .pixel_capture_lane        (pixel_capture_lane),
      .pixel_block_load          (pixel_block_load),
      .pixel_blend_load          (pixel_blend_load),
      .issue_valid               (issue_valid),
      .issue_candidate           (issue_candidate),
      .issue_vector              (issue_vector),
      .issue_penalty             (issue_penalty),
      .issue_column              (issue_column),
      .issue_last_block          (issue_last_block),
      .cache_read_luma           (cache_read_luma),
      .decided_valid             (decided_valid),
      .decided_vector            (decided_vector),
      .decided_column            (decided_column),
      .decided_last_block        (decided_last_block),
      .motion_blend_valid        (motion_blend_valid),
      .motion_blend_block        (motion_blend_block),
      .motion_output_vector_valid(motion_output_vector_valid),
      .motion_output_vector      (motion_output_vector)
  );

  // the blend takes its valid from the slot pipeline, the cache's own flag is checked against it
  logic unused_cache_valid;

  assign unused_cache_valid = cache_read_valid;

endmodule
