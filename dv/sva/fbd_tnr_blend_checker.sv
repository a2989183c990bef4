module fbd_tnr_blend_checker
  import fbd_tnr_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        units_clear,
    input logic                        motion_blend_valid,
    input logic      [COLUMN_BITS-1:0] motion_blend_column,
    input logic                        motion_blend_buffer,
    input logic                        motion_blend_last_block,
    input row_info_t                   motion_blend_info,
    input logic                        blend_output_write_valid,
    input logic                        blend_output_write_buffer,
    input logic      [            1:0] blend_output_write_line,
    input logic      [  BEAT_BITS-1:0] blend_output_write_beat,
    input logic                        blend_output_row_done,
    input logic                        blend_output_row_buffer,
    input row_info_t                   blend_output_row_info,
    input logic                        blend_host_busy
);

  localparam int unsigned WRITE_LATENCY = 7;
  localparam int unsigned GAP_BITS = 4;
  localparam logic [GAP_BITS-1:0] GapFull = GAP_BITS'(BLOCK_CYCLES);

  logic      [GAP_BITS-1:0] gap_q;
  logic                     first_beat;
  logic                     last_beat;
  logic                     writing_last_q;
  row_info_t                writing_info_q;

  // cycles since the last block, saturating at the block period
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= GapFull;
    end else if (motion_blend_valid) begin
      gap_q <= 1;
    end else if (gap_q != GapFull) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  assign first_beat = blend_output_write_valid && blend_output_write_line == 2'd0 &&
      !blend_output_write_beat[0];
  assign last_beat = blend_output_write_valid && blend_output_write_line == 2'd3 &&
      blend_output_write_beat[0];

  // the block being written
  always_ff @(posedge clk) begin
    if (first_beat) begin
      writing_last_q <= $past(motion_blend_last_block, WRITE_LATENCY);
      writing_info_q <= $past(motion_blend_info, WRITE_LATENCY);
    end
  end

  // block rate
  assert_block_period :
  assert property (@(posedge clk) disable iff (!rst_n) motion_blend_valid |-> gap_q == GapFull);

  // beats of a block, in order and in the block's own columns
  assert_first_beat_of_block :
  assert property (@(posedge clk) disable iff (!rst_n) first_beat |-> $past(
      motion_blend_valid, WRITE_LATENCY
  ) && blend_output_write_beat[BEAT_BITS-1:1] == $past(
      motion_blend_column, WRITE_LATENCY
  ) && blend_output_write_buffer == $past(
      motion_blend_buffer, WRITE_LATENCY
  ));

  assert_beats_follow :
  assert property (@(posedge clk) disable iff (!rst_n || units_clear)
      blend_output_write_valid && !last_beat |=> blend_output_write_valid &&
      blend_output_write_beat[BEAT_BITS-1:1] == $past(
      blend_output_write_beat[BEAT_BITS-1:1]
  ) && blend_output_write_buffer == $past(
      blend_output_write_buffer
  ) && {blend_output_write_line, blend_output_write_beat[0]} == $past(
      {blend_output_write_line, blend_output_write_beat[0]}
  ) + 3'd1);

  // row completion
  assert_row_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) blend_output_row_done |-> $past(
      last_beat
  ) && blend_output_row_buffer == $past(
      blend_output_write_buffer
  ));

  assert_row_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      blend_output_row_done |=> !blend_output_row_done);

  assert_row_done_last_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      blend_output_row_done |-> writing_last_q && blend_output_row_info == writing_info_q);

  assert_row_done_follows :
  assert property (@(posedge clk) disable iff (!rst_n || units_clear)
      last_beat && writing_last_q |=> blend_output_row_done);

  // busy covers every block in flight
  assert_busy_while_writing :
  assert property (@(posedge clk) disable iff (!rst_n)
      blend_output_write_valid || blend_output_row_done |-> blend_host_busy);

  assert_busy_after_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      motion_blend_valid && !units_clear |=> blend_host_busy);

  assert_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {blend_output_write_valid, blend_output_row_done, blend_host_busy}
  ));

  assert_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) blend_output_write_valid |-> !$isunknown(
      {blend_output_write_buffer, blend_output_write_line, blend_output_write_beat}
  ));

  assert_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !blend_output_write_valid && !blend_output_row_done);

  assert_quiet_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      units_clear |=> !blend_output_write_valid && !blend_output_row_done && !blend_host_busy);

endmodule

bind fbd_tnr_blend fbd_tnr_blend_checker u_fbd_tnr_blend_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .units_clear              (units_clear),
    .motion_blend_valid       (motion_blend_valid),
    .motion_blend_column      (motion_blend_block.column),
    .motion_blend_buffer      (motion_blend_block.buffer),
    .motion_blend_last_block  (motion_blend_block.last_block),
    .motion_blend_info        (motion_blend_block.info),
    .blend_output_write_valid (blend_output_write_valid),
    .blend_output_write_buffer(blend_output_write_buffer),
    .blend_output_write_line  (blend_output_write_line),
    .blend_output_write_beat  (blend_output_write_beat),
    .blend_output_row_done    (blend_output_row_done),
    .blend_output_row_buffer  (blend_output_row_buffer),
    .blend_output_row_info    (blend_output_row_info),
    .blend_host_busy          (blend_host_busy)
);
