module fbd_tnr_motion_cover #(
    parameter int RANGE_X = 64,
    parameter int RANGE_Y = 4
) (
    input logic clk,
    input logic rst_n,
    input logic units_clear,

    // decided blocks at the blend
    input logic              motion_blend_valid,
    input logic signed [7:0] motion_blend_vector_x,
    input logic signed [7:0] motion_blend_vector_y,
    input logic              motion_blend_pass,
    input logic              motion_blend_first_column,
    input logic              motion_blend_last_block,
    input logic              motion_blend_first_row,
    input logic              motion_blend_last_row,

    // pass-through decision and its causes
    input logic row_start,
    input logic row_pass,
    input logic reference_valid,
    input logic config_error,
    input logic tile_error,
    input logic vector_error,

    // running minimum
    input logic       compare_load,
    input logic       decide,
    input logic       take_new,
    input logic [2:0] compare_candidate,
    input logic       cost_equal,
    input logic       vector_equal
);

  localparam logic signed [7:0] RangeX = 8'(RANGE_X);
  localparam logic signed [7:0] RangeY = 8'(RANGE_Y);

  // winner of the block being compared, and whether a candidate with another vector had the
  // same cost as the best one
  logic [2:0] best_candidate_q;
  logic       tie_q;
  logic [2:0] winner;
  logic       tie_now;
  logic       tie;
  logic       decided;

  assign tie_now = !take_new && cost_equal && !vector_equal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_candidate_q <= '0;
      tie_q <= 1'b0;
    end else if (compare_load) begin
      if (take_new) begin
        best_candidate_q <= compare_candidate;
        tie_q <= 1'b0;
      end else if (tie_now) begin
        tie_q <= 1'b1;
      end
    end
  end

  assign decided = decide && !row_pass;
  assign winner = take_new ? compare_candidate : best_candidate_q;
  assign tie = !take_new && (tie_q || tie_now);

  // decided vectors that are not passed through
  logic blocks;

  assign blocks = motion_blend_valid && !motion_blend_pass;

  // vectors that point out of the frame at each border
  cover_border_left :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      blocks && motion_blend_first_column && motion_blend_vector_x < 0);

  cover_border_right :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      blocks && motion_blend_last_block && motion_blend_vector_x > 0);

  cover_border_top :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      blocks && motion_blend_first_row && motion_blend_vector_y < 0);

  cover_border_bottom :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      blocks && motion_blend_last_row && motion_blend_vector_y > 0);

  // vectors at the range limits
  cover_range_x_positive :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      blocks && motion_blend_vector_x == RangeX);

  cover_range_x_negative :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      blocks && motion_blend_vector_x == -RangeX);

  cover_range_y_positive :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      blocks && motion_blend_vector_y == RangeY);

  cover_range_y_negative :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      blocks && motion_blend_vector_y == -RangeY);

  // each kind of candidate decided, and a tie between two vectors kept by the lower index
  cover_winner_zero :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear) decided && winner == 3'd0);

  cover_winner_temporal :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      decided && (winner == 3'd1 || winner == 3'd2));

  cover_winner_spatial :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      decided && (winner == 3'd3 || winner == 3'd5));

  cover_winner_update :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      decided && (winner == 3'd4 || winner == 3'd6));

  cover_tie :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear) decided && tie);

  // Rows passed through, one cause at a time. The decision is taken in the cycle before the row
  // starts, and its inputs hold until then.
  cover_pass_invalid_reference :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      row_start && row_pass && !reference_valid && !config_error);

  cover_pass_config_error :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      row_start && row_pass && config_error);

  cover_pass_tile_error :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      row_start && row_pass && reference_valid && !config_error && tile_error && !vector_error);

  cover_pass_vector_error :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      row_start && row_pass && reference_valid && !config_error && vector_error && !tile_error);

endmodule

bind fbd_tnr_motion fbd_tnr_motion_cover #(
    .RANGE_Y(RANGE_Y)
) u_fbd_tnr_motion_cover (
    .clk(clk),
    .rst_n(rst_n),
    .units_clear(units_clear),
    .motion_blend_valid(motion_blend_valid),
    .motion_blend_vector_x(motion_blend_block.vector.x),
    .motion_blend_vector_y(motion_blend_block.vector.y),
    .motion_blend_pass(motion_blend_block.pass),
    .motion_blend_first_column(motion_blend_block.column == '0),
    .motion_blend_last_block(motion_blend_block.last_block),
    .motion_blend_first_row(motion_blend_block.info.first_row),
    .motion_blend_last_row(motion_blend_block.info.last_row),
    .row_start(row_start),
    .row_pass(row_pass),
    .reference_valid(u_rows.reference_valid_q),
    .config_error(u_rows.config_error_q),
    .tile_error(fetch_motion_slot_error[u_rows.lead_slot_q]),
    .vector_error(fetch_motion_vector_slot_error[u_rows.vector_below_slot_q]),
    .compare_load(u_decide.compare_load),
    .decide(u_decide.decide),
    .take_new(u_decide.take_new),
    .compare_candidate(u_decide.stage_candidate_q[u_decide.CompareStage]),
    .cost_equal(u_decide.cost_q == u_decide.best_cost_q),
    .vector_equal(u_decide.stage_vector_q[u_decide.CompareStage] == u_decide.best_vector_q)
);
