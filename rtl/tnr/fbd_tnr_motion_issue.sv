module fbd_tnr_motion_issue
  import fbd_tnr_pkg::*;
#(
    parameter int unsigned MAX_LINE = MAX_LINE_DEFAULT,
    parameter int unsigned RANGE_Y = RANGE_Y_DEFAULT,
    localparam int unsigned BlockCountBits = COLUMN_BITS + 1,
    localparam int unsigned VectorBeats = MAX_LINE / (BLOCK_WIDTH * VECTORS_PER_BEAT),
    localparam int unsigned VectorBeatBits = $clog2(VectorBeats)
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode,
    input logic units_clear,

    // row from the row control
    input  logic                           row_start,
    output logic                           row_done,
    input  row_info_t                      row_info,
    input  logic                           row_input_buffer,
    input  logic                           row_pass,
    input  logic                           row_below_valid,
    input  logic      [BlockCountBits-1:0] row_blocks,
    input  logic      [     SLOT_BITS-1:0] row_tile_slot,
    input  logic      [4*PENALTY_BITS-1:0] row_penalty,

    // current block pixels
    output logic                 motion_input_row_release,
    output logic                 motion_input_read_enable,
    output logic                 motion_input_read_buffer,
    output logic [          1:0] motion_input_read_line,
    output logic [BEAT_BITS-1:0] motion_input_read_beat,
    output logic                 pixel_capture,
    output logic [          2:0] pixel_capture_lane,
    output logic                 pixel_block_load,
    output logic                 pixel_blend_load,

    // vector rows
    output logic                         previous_read,
    output logic    [VectorBeatBits-1:0] previous_read_beat,
    output logic                         above_read,
    output logic    [VectorBeatBits-1:0] above_read_beat,
    input  logic    [     AXIS_BITS-1:0] previous_beat,
    input  logic    [     AXIS_BITS-1:0] below_beat,
    input  logic    [     AXIS_BITS-1:0] above_beat,
    input  vector_t                      decided_vector,

    // cache reads and the slot each one carries down the pipeline
    output logic                           motion_cache_read_valid,
    output cache_read_t                    motion_cache_read,
    output logic                           issue_valid,
    output logic        [             2:0] issue_candidate,
    output vector_t                        issue_vector,
    output logic        [PENALTY_BITS-1:0] issue_penalty,
    output logic        [ COLUMN_BITS-1:0] issue_column,
    output logic                           issue_last_block
);

  localparam logic [2:0] BlendPhase = 3'(BLOCK_CYCLES - 1);
  localparam logic signed [COMPONENT_BITS-1:0] RangeX = COMPONENT_BITS'(RANGE_X);
  localparam logic signed [COMPONENT_BITS-1:0] RangeY = COMPONENT_BITS'(RANGE_Y);

  function automatic logic signed [COMPONENT_BITS-1:0] clamp_component(
      input logic signed [COMPONENT_BITS-1:0] value, input logic signed [COMPONENT_BITS-1:0] limit);
    if (value > limit) begin
      return limit;
    end else if (value < -limit) begin
      return -limit;
    end
    return value;
  endfunction

  function automatic vector_t clamp_vector(input vector_t value);
    return '{y: clamp_component(value.y, RangeY), x: clamp_component(value.x, RangeX)};
  endfunction

  function automatic vector_t add_update(input vector_t value, input logic [3:0] index);
    vector_t update;
    update = update_vector(index);
    return clamp_vector('{y: value.y + update.y, x: value.x + update.x});
  endfunction

  function automatic vector_t beat_lane(input logic [AXIS_BITS-1:0] beat, input logic [2:0] lane);
    return vector_t'(beat[lane*VECTOR_BITS+:VECTOR_BITS]);
  endfunction

  // block sequencer, period_q is the block number plus one
  logic                      run_q;
  logic [BlockCountBits-1:0] period_q;
  logic [               2:0] phase_q;
  logic [               3:0] block_number_q;
  logic [BlockCountBits-1:0] next_period;
  logic [               2:0] next_phase;
  logic [BlockCountBits-1:0] next_block;

  assign next_phase = phase_q + 1'b1;
  assign next_period = (phase_q == 3'd7) ? period_q + 1'b1 : period_q;
  assign next_block = next_period - 1'b1;
  assign row_done = run_q && (period_q == row_blocks + BlockCountBits'(2)) && (phase_q == 3'd3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q    <= 1'b0;
      period_q <= '0;
      phase_q  <= '0;
    end else if (units_clear) begin
      run_q    <= 1'b0;
      period_q <= '0;
      phase_q  <= '0;
    end else if (row_start) begin
      run_q    <= 1'b1;
      period_q <= '0;
      phase_q  <= '0;
    end else if (run_q) begin
      run_q    <= !row_done;
      period_q <= next_period;
      phase_q  <= next_phase;
    end
  end

  // block number in the frame, modulo the update table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_number_q <= '0;
    end else if (units_clear) begin
      block_number_q <= '0;
    end else if (row_start && row_info.first_row) begin
      block_number_q <= '0;
    end else if (run_q && phase_q == 3'd6 && period_q != '0 && period_q <= row_blocks) begin
      block_number_q <= block_number_q + 1'b1;
    end
  end

  // Beat k of block b is read in cycle 8b - 7 + k, the only order in which the
  // staging lanes fill between two copies at phase 2.
  logic                      input_read;
  logic [BlockCountBits-1:0] input_block;
  logic [               2:0] input_index;

  always_comb begin
    input_index = next_phase - 1'b1;
    if (next_phase == 3'd0) begin
      input_block = next_block;
      input_read  = (next_period != '0) && (next_period <= row_blocks);
    end else begin
      input_block = next_period;
      input_read  = (next_period < row_blocks);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      motion_input_read_enable <= 1'b0;
      motion_input_read_line   <= '0;
      motion_input_read_beat   <= '0;
      pixel_capture            <= 1'b0;
      pixel_capture_lane       <= '0;
      pixel_block_load         <= 1'b0;
      pixel_blend_load         <= 1'b0;
      motion_input_row_release <= 1'b0;
    end else if (units_clear) begin
      motion_input_read_enable <= 1'b0;
      motion_input_read_line   <= '0;
      motion_input_read_beat   <= '0;
      pixel_capture            <= 1'b0;
      pixel_capture_lane       <= '0;
      pixel_block_load         <= 1'b0;
      pixel_blend_load         <= 1'b0;
      motion_input_row_release <= 1'b0;
    end else begin
      motion_input_read_enable <= run_q && input_read;
      if (run_q && input_read) begin
        motion_input_read_line <= input_index[2:1];
        motion_input_read_beat <= BEAT_BITS'({input_block, input_index[0]});
      end
      pixel_capture <= motion_input_read_enable;
      pixel_capture_lane <= {motion_input_read_line, motion_input_read_beat[0]};
      pixel_block_load <= run_q && (next_phase == 3'd2) && (next_period != '0) &&
          (next_period <= row_blocks);
      pixel_blend_load <= run_q && (next_phase == 3'd2) && (next_period >= BlockCountBits'(2)) &&
          (next_period <= row_blocks + 1'b1);
      motion_input_row_release <= run_q && (next_phase == 3'd2) && (next_period == row_blocks);
    end
  end

  assign motion_input_read_buffer = row_input_buffer;

  logic unused_info;

  assign unused_info = row_info.last_row;

  // vector row reads, one beat ahead of the blocks that use it
  logic [BlockCountBits-1:0] above_beat_index;
  logic [BlockCountBits-1:0] row_beats;

  assign above_beat_index = (next_period + 1'b1) >> 3;
  assign row_beats = (row_blocks + BlockCountBits'(7)) >> 3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_read      <= 1'b0;
      previous_read_beat <= '0;
      above_read         <= 1'b0;
      above_read_beat    <= '0;
    end else if (units_clear) begin
      previous_read      <= 1'b0;
      previous_read_beat <= '0;
      above_read         <= 1'b0;
      above_read_beat    <= '0;
    end else begin
      previous_read <= run_q && !row_pass && (next_phase == 3'd3) && (next_period[2:0] == 3'd0) &&
          (next_period < row_blocks);
      above_read <= run_q && !row_pass && (row_info.row != '0) && (next_phase == 3'd3) &&
          ((next_period == '0) || (next_period[2:0] == 3'd7)) && (above_beat_index < row_beats);
      if (run_q && next_phase == 3'd3) begin
        previous_read_beat <= VectorBeatBits'(next_period >> 3);
        above_read_beat    <= VectorBeatBits'(above_beat_index);
      end
    end
  end

  // candidate of the next slot
  logic                         candidate_slot;
  logic                         blend_slot;
  logic                         last_block;
  vector_t                      candidate;
  logic    [  PENALTY_BITS-1:0] penalty;
  logic    [BlockCountBits-1:0] slot_block;

  assign candidate_slot = (next_phase != BlendPhase) && (next_period != '0) && (next_period <= row_blocks);
  assign blend_slot = (next_phase == BlendPhase) && (next_period >= BlockCountBits'(2)) &&
      (next_period <= row_blocks + 1'b1);
  assign slot_block = (next_phase == BlendPhase) ? next_block - 1'b1 : next_block;
  assign last_block = (slot_block == row_blocks - 1'b1);

  logic above_valid;

  assign above_valid = (row_info.row != '0) && !last_block;

  // The left block's decision is registered in the cycle that forms candidate 5,
  // six cycles after its own last candidate went out, so no cycle is spare here.
  always_comb begin
    case (next_phase)
      3'd1: candidate = clamp_vector(beat_lane(previous_beat, next_block[2:0]));
      3'd2: candidate = row_below_valid ? clamp_vector(beat_lane(below_beat, next_block[2:0])) : '0;
      3'd3: candidate = above_valid ? beat_lane(above_beat, next_period[2:0]) : '0;
      3'd4: candidate = add_update(issue_vector, block_number_q);
      3'd5: candidate = (next_block != '0) ? decided_vector : '0;
      3'd6: candidate = add_update(issue_vector, block_number_q + 4'd8);
      3'd7: candidate = decided_vector;
      default: candidate = '0;
    endcase
  end

  always_comb begin
    case (next_phase)
      3'd0: penalty = row_penalty[0*PENALTY_BITS+:PENALTY_BITS];
      3'd1, 3'd2: penalty = row_penalty[1*PENALTY_BITS+:PENALTY_BITS];
      3'd3, 3'd5: penalty = row_penalty[2*PENALTY_BITS+:PENALTY_BITS];
      default: penalty = row_penalty[3*PENALTY_BITS+:PENALTY_BITS];
    endcase
  end

  // slot control, also run in rows passed through
  logic issue_valid_q;
  logic cache_read_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q      <= 1'b0;
      cache_read_valid_q <= 1'b0;
      issue_candidate    <= '0;
      issue_penalty      <= '0;
      issue_column       <= '0;
      issue_last_block   <= 1'b0;
    end else if (units_clear) begin
      issue_valid_q      <= 1'b0;
      cache_read_valid_q <= 1'b0;
      issue_candidate    <= '0;
      issue_penalty      <= '0;
      issue_column       <= '0;
      issue_last_block   <= 1'b0;
    end else begin
      issue_valid_q      <= run_q && (candidate_slot || blend_slot);
      cache_read_valid_q <= run_q && (candidate_slot || blend_slot) && !row_pass;
      if (run_q && (candidate_slot || blend_slot)) begin
        issue_candidate  <= next_phase;
        issue_penalty    <= penalty;
        issue_column     <= COLUMN_BITS'(slot_block);
        issue_last_block <= last_block;
      end
    end
  end

  assign issue_valid = issue_valid_q;
  assign motion_cache_read_valid = cache_read_valid_q;

  // read address, held while the unit is idle or passing a row through
  logic                         address_load;
  logic                         address_clk;
  logic signed [COORD_BITS-1:0] block_x;
  logic signed [COORD_BITS-1:0] block_y;
  logic signed [COORD_BITS-1:0] offset_x;
  logic signed [COORD_BITS-1:0] offset_y;
  logic signed [COORD_BITS-1:0] offset_chroma_x;
  vector_t                      issue_vector_q;
  cache_read_t                  cache_read_q;

  assign address_load = run_q && (candidate_slot || blend_slot) && !row_pass;
  assign block_x = COORD_BITS'({slot_block, 3'b000});
  assign block_y = COORD_BITS'({row_info.row, 2'b00});
  assign offset_x = {{(COORD_BITS - COMPONENT_BITS) {candidate.x[COMPONENT_BITS-1]}}, candidate.x};
  assign offset_y = {{(COORD_BITS - COMPONENT_BITS) {candidate.y[COMPONENT_BITS-1]}}, candidate.y};
  assign offset_chroma_x = {offset_x[COORD_BITS-1:1], 1'b0};

  fbd_clock_gate u_clock_gate_address (
      .clk        (clk),
      .enable     (address_load),
      .test_enable(test_mode),
      .gated_clk  (address_clk)
  );

  always_ff @(posedge address_clk) begin
    if (address_load) begin
      issue_vector_q        <= candidate;
      cache_read_q.x        <= block_x + offset_x;
      cache_read_q.y        <= block_y + offset_y;
      cache_read_q.chroma_x <= block_x + offset_chroma_x;
      cache_read_q.row      <= row_info.row;
      cache_read_q.row_slot <= row_tile_slot;
      cache_read_q.frame    <= row_info.frame;
    end
  end

  assign issue_vector = issue_vector_q;
  assign motion_cache_read = cache_read_q;

endmodule
