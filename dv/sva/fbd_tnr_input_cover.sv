module fbd_tnr_input_cover (
    input logic clk,
    input logic rst_n,
    input logic units_clear,
    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic s_axis_tuser,
    input logic frame_open,
    input logic in_line,
    input logic repeating,
    input logic short_line,
    input logic long_line,
    input logic complete_trigger,
    input logic drop_stray,
    input logic drop_surplus
);

  // framing errors
  cover_short_line :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear) short_line);

  cover_long_line :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear) long_line);

  cover_long_line_surplus_dropped :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear) drop_surplus);

  cover_early_frame_start_mid_line :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear) complete_trigger && in_line);

  cover_early_frame_start_between_lines :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear) complete_trigger && !in_line);

  cover_stray_beat :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear) drop_stray);

  // backpressure inside a frame
  cover_line_start_held :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      frame_open && !in_line && !repeating && s_axis_tvalid && !s_axis_tuser && !s_axis_tready);

  cover_held_while_repeating :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      repeating && s_axis_tvalid && !s_axis_tready);

endmodule

bind fbd_tnr_input fbd_tnr_input_cover u_fbd_tnr_input_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .units_clear     (units_clear),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .s_axis_tuser    (s_axis_tuser),
    .frame_open      (frame_open_q),
    .in_line         (in_line_q),
    .repeating       (mode_q == MODE_REPEAT),
    .short_line      (short_line),
    .long_line       (keep && beat_is_last && !s_axis_tlast),
    .complete_trigger(complete_trigger),
    .drop_stray      (drop_stray),
    .drop_surplus    (drop_surplus)
);
