module fbd_tnr_motion_decide
  import fbd_tnr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic test_mode,
    input logic units_clear,

    // row
    input row_info_t                     row_info,
    input logic                          row_pass,
    input logic                          row_output_buffer,
    input logic                          row_vector_write,
    input logic      [AXI_ADDR_BITS-1:0] row_vector_address,

    // current block pixels
    input logic [BEAT_PIXEL_BITS-1:0] input_motion_read_data,
    input logic                       pixel_capture,
    input logic [                2:0] pixel_capture_lane,
    input logic                       pixel_block_load,
    input logic                       pixel_blend_load,

    // slots as issued, and the cache answer three cycles later
    input logic                       issue_valid,
    input logic    [             2:0] issue_candidate,
    input vector_t                    issue_vector,
    input logic    [PENALTY_BITS-1:0] issue_penalty,
    input logic    [ COLUMN_BITS-1:0] issue_column,
    input logic                       issue_last_block,
    input logic    [   TILE_BITS-1:0] cache_read_luma,

    // decided vectors
    output logic                      decided_valid,
    output vector_t                   decided_vector,
    output logic    [COLUMN_BITS-1:0] decided_column,
    output logic                      decided_last_block,

    // blend and write-back
    output logic         motion_blend_valid,
    output blend_block_t motion_blend_block,
    output logic         motion_output_vector_valid,
    output vector_out_t  motion_output_vector
);

  localparam logic [2:0] BlendCandidate = 3'(BLOCK_CYCLES - 1);
  localparam logic [2:0] LastCandidate = 3'(CANDIDATES - 1);
  localparam int unsigned Groups = BLOCK_PIXELS / 4;
  localparam int unsigned GroupBits = SAMPLE_BITS + 2;
  localparam int unsigned LaneBits = BEAT_PIXEL_BITS;

  // slot pipeline, stage n is n cycles after the issue
  localparam int unsigned DataStage = CACHE_READ_LATENCY;
  localparam int unsigned CostStage = DataStage + 1;
  localparam int unsigned CompareStage = DataStage + 2;
  localparam int unsigned BlendStage = DataStage - 1;
  localparam int unsigned Stages = CompareStage;

  logic    [Stages:1]                   stage_valid_q;
  logic    [Stages:1][             2:0] stage_candidate_q;
  logic    [Stages:1][ COLUMN_BITS-1:0] stage_column_q;
  logic    [Stages:1]                   stage_last_q;
  vector_t [Stages:1]                   stage_vector_q;
  logic    [Stages:1][PENALTY_BITS-1:0] stage_penalty_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q     <= '0;
      stage_candidate_q <= '0;
      stage_column_q    <= '0;
      stage_last_q      <= '0;
    end else if (units_clear) begin
      stage_valid_q     <= '0;
      stage_candidate_q <= '0;
      stage_column_q    <= '0;
      stage_last_q      <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[Stages-1:1], issue_valid};
      for (int stage = 1; stage <= Stages; stage++) begin
        if (stage == 1 ? issue_valid : stage_valid_q[stage-1]) begin
          stage_candidate_q[stage] <= (stage == 1) ? issue_candidate : stage_candidate_q[stage-1];
          stage_column_q[stage]    <= (stage == 1) ? issue_column : stage_column_q[stage-1];
          stage_last_q[stage]      <= (stage == 1) ? issue_last_block : stage_last_q[stage-1];
        end
      end
    end
  end

  // vector and penalty ride along only in rows that read the cache
  logic [Stages:1] stage_load;
  logic            stage_clk;

  assign stage_load[1] = issue_valid && !row_pass;
  assign stage_load[Stages:2] = stage_valid_q[Stages-1:1] & {(Stages - 1) {!row_pass}};

  fbd_clock_gate u_clock_gate_stage (
      .clk        (clk),
      .enable     (|stage_load),
      .test_enable(test_mode),
      .gated_clk  (stage_clk)
  );

  always_ff @(posedge stage_clk) begin
    for (int stage = 1; stage <= Stages; stage++) begin
      if (stage_load[stage]) begin
        stage_vector_q[stage]  <= (stage == 1) ? issue_vector : stage_vector_q[stage-1];
        stage_penalty_q[stage] <= (stage == 1) ? issue_penalty : stage_penalty_q[stage-1];
      end
    end
  end

  // current pixels, staged one block ahead
  logic [BLOCK_BEATS*BLOCK_HEIGHT-1:0][LaneBits-1:0] staging_q;
  logic [        BLOCK_PIXEL_BITS-1:0]               block_pixels_q;
  logic                                              staging_clk;
  logic                                              block_clk;

  fbd_clock_gate u_clock_gate_staging (
      .clk        (clk),
      .enable     (pixel_capture),
      .test_enable(test_mode),
      .gated_clk  (staging_clk)
  );

  always_ff @(posedge staging_clk) begin
    if (pixel_capture) begin
      staging_q[pixel_capture_lane] <= input_motion_read_data;
    end
  end

  fbd_clock_gate u_clock_gate_block (
      .clk        (clk),
      .enable     (pixel_block_load),
      .test_enable(test_mode),
      .gated_clk  (block_clk)
  );

  always_ff @(posedge block_clk) begin
    if (pixel_block_load) begin
      block_pixels_q <= staging_q;
    end
  end

  // absolute differences in groups of four
  logic                                     sad_load;
  logic                                     cost_load;
  logic                                     sad_clk;
  logic [      Groups-1:0][  GroupBits-1:0] group_sum;
  logic [      Groups-1:0][  GroupBits-1:0] group_sum_q;
  logic [    SAD_BITS-1:0]                  sad;
  logic [    SAD_BITS-1:0]                  sad_q;
  logic [   COST_BITS-1:0]                  cost_q;
  logic [BLOCK_PIXELS-1:0][SAMPLE_BITS-1:0] difference;

  assign sad_load  = stage_valid_q[DataStage] && !row_pass && (stage_candidate_q[DataStage] != BlendCandidate);
  assign cost_load = stage_valid_q[CostStage] && !row_pass && (stage_candidate_q[CostStage] != BlendCandidate);

  always_comb begin
    for (int pixel = 0; pixel < BLOCK_PIXELS; pixel++) begin
      if (block_pixels_q[pixel*PIXEL_BITS+:SAMPLE_BITS] > cache_read_luma[pixel*SAMPLE_BITS+:SAMPLE_BITS]) begin
        difference[pixel] = block_pixels_q[pixel*PIXEL_BITS+:SAMPLE_BITS] -
            cache_read_luma[pixel*SAMPLE_BITS+:SAMPLE_BITS];
      end else begin
        difference[pixel] = cache_read_luma[pixel*SAMPLE_BITS+:SAMPLE_BITS] -
            block_pixels_q[pixel*PIXEL_BITS+:SAMPLE_BITS];
      end
    end
    for (int group = 0; group < Groups; group++) begin
      group_sum[group] = GroupBits'(difference[4*group]) + GroupBits'(difference[4*group+1]) +
          GroupBits'(difference[4*group+2]) + GroupBits'(difference[4*group+3]);
    end
  end

  // sum of the groups and the penalty
  always_comb begin
    sad = '0;
    for (int group = 0; group < Groups; group++) begin
      sad += SAD_BITS'(group_sum_q[group]);
    end
  end

  fbd_clock_gate u_clock_gate_sad (
      .clk        (clk),
      .enable     (sad_load || cost_load),
      .test_enable(test_mode),
      .gated_clk  (sad_clk)
  );

  always_ff @(posedge sad_clk) begin
    if (sad_load) begin
      group_sum_q <= group_sum;
    end
    if (cost_load) begin
      sad_q  <= sad;
      cost_q <= COST_BITS'(sad) + COST_BITS'(stage_penalty_q[CostStage]);
    end
  end

  // running minimum, ties keep the earlier candidate
  logic                      compare_load;
  logic                      decide;
  logic                      take_new;
  logic                      best_clk;
  logic                      decided_clk;
  vector_t                   best_vector_q;
  logic    [   SAD_BITS-1:0] best_sad_q;
  logic    [  COST_BITS-1:0] best_cost_q;
  vector_t                   decided_vector_q;
  logic    [   SAD_BITS-1:0] decided_sad_q;
  logic                      decided_valid_q;
  logic    [COLUMN_BITS-1:0] decided_column_q;
  logic                      decided_last_q;

  assign compare_load = stage_valid_q[CompareStage] && !row_pass && (stage_candidate_q[CompareStage] != BlendCandidate);
  assign decide = stage_valid_q[CompareStage] && (stage_candidate_q[CompareStage] == LastCandidate);
  assign take_new = (stage_candidate_q[CompareStage] == 3'd0) || (cost_q < best_cost_q);

  fbd_clock_gate u_clock_gate_best (
      .clk        (clk),
      .enable     (compare_load),
      .test_enable(test_mode),
      .gated_clk  (best_clk)
  );

  always_ff @(posedge best_clk) begin
    if (compare_load && take_new) begin
      best_vector_q <= stage_vector_q[CompareStage];
      best_sad_q    <= sad_q;
      best_cost_q   <= cost_q;
    end
  end

  fbd_clock_gate u_clock_gate_decided (
      .clk        (clk),
      .enable     (decide),
      .test_enable(test_mode),
      .gated_clk  (decided_clk)
  );

  always_ff @(posedge decided_clk) begin
    if (decide) begin
      if (row_pass) begin
        decided_vector_q <= '0;
        decided_sad_q    <= '0;
      end else if (take_new) begin
        decided_vector_q <= stage_vector_q[CompareStage];
        decided_sad_q    <= sad_q;
      end else begin
        decided_vector_q <= best_vector_q;
        decided_sad_q    <= best_sad_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_valid_q  <= 1'b0;
      decided_column_q <= '0;
      decided_last_q   <= 1'b0;
    end else if (units_clear) begin
      decided_valid_q  <= 1'b0;
      decided_column_q <= '0;
      decided_last_q   <= 1'b0;
    end else begin
      decided_valid_q <= decide;
      if (decide) begin
        decided_column_q <= stage_column_q[CompareStage];
        decided_last_q   <= stage_last_q[CompareStage];
      end
    end
  end

  assign decided_valid = decided_valid_q;
  assign decided_vector = decided_vector_q;
  assign decided_column = decided_column_q;
  assign decided_last_block = decided_last_q;

  // decided vectors to the motion field write-back
  assign motion_output_vector_valid = decided_valid_q;
  assign motion_output_vector = '{
          vector: decided_vector_q,
          last_in_row: decided_last_q,
          write: row_vector_write,
          row_address: row_vector_address,
          row: row_info.row,
          frame: row_info.frame
      };

  // block to the blend, valid with the cache answer of its read
  logic         blend_load;
  logic         blend_valid_q;
  logic         blend_clk;
  blend_block_t blend_block_q;

  assign blend_load = stage_valid_q[BlendStage] && (stage_candidate_q[BlendStage] == BlendCandidate);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blend_valid_q <= 1'b0;
    end else if (units_clear) begin
      blend_valid_q <= 1'b0;
    end else begin
      blend_valid_q <= blend_load;
    end
  end

  fbd_clock_gate u_clock_gate_blend (
      .clk        (clk),
      .enable     (blend_load || pixel_blend_load),
      .test_enable(test_mode),
      .gated_clk  (blend_clk)
  );

  // The pixels are loaded a block ahead of the other fields, at the end of the
  // previous block's valid cycle, because block_pixels_q takes the next block then.
  always_ff @(posedge blend_clk) begin
    if (blend_load) begin
      blend_block_q.vector     <= decided_vector_q;
      blend_block_q.sad        <= decided_sad_q;
      blend_block_q.pass       <= row_pass;
      blend_block_q.buffer     <= row_output_buffer;
      blend_block_q.column     <= stage_column_q[BlendStage];
      blend_block_q.last_block <= stage_last_q[BlendStage];
      blend_block_q.info       <= row_info;
    end
    if (pixel_blend_load) begin
      blend_block_q.current <= block_pixels_q;
    end
  end

  assign motion_blend_valid = blend_valid_q;
  assign motion_blend_block = blend_block_q;

endmodule
