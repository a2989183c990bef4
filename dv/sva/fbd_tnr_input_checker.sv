module fbd_tnr_input_checker
  import fbd_tnr_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 units_clear,
    input logic                 s_axis_tvalid,
    input logic                 s_axis_tready,
    input logic                 s_axis_tuser,
    input logic                 host_input_enable,
    input logic                 input_host_frame_start,
    input logic                 input_output_line_start,
    input logic                 output_input_arrival_space,
    input logic                 input_motion_row_valid,
    input logic                 input_motion_row_buffer,
    input logic                 motion_input_row_release,
    input logic                 motion_input_read_enable,
    input logic                 motion_input_read_buffer,
    input logic                 frame_open_q,
    input logic                 in_line_q,
    input logic [SIZE_BITS-1:0] line_q,
    input logic                 fill_buffer_q,
    input logic [          1:0] buffer_full_q,
    input logic                 write_valid_q,
    input logic                 write_buffer_q,
    input logic                 write_copy_q,
    input logic                 write_from_copy_q,
    input logic                 write_row_end_q,
    input logic                 copy_write,
    input logic                 repeat_read
);

  logic started_q;
  logic clear_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      clear_seen_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
      clear_seen_q <= units_clear;
    end
  end

  // handshake
  assert_handshake_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({s_axis_tvalid, s_axis_tready}));

  assert_not_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !started_q |-> !s_axis_tready);

  assert_not_ready_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      units_clear || clear_seen_q |-> !s_axis_tready);

  assert_frame_start_inside_frame_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && s_axis_tready && s_axis_tuser |-> !frame_open_q);

  assert_frame_start_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      input_host_frame_start |-> host_input_enable);

  assert_frame_start_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      input_host_frame_start |-> line_q == '0 && !in_line_q);

  // arrival fifo space
  assert_line_start_has_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      input_output_line_start |-> output_input_arrival_space && !units_clear);

  // current buffers
  assert_write_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid_q |-> !buffer_full_q[write_buffer_q]);

  assert_read_full_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      motion_input_read_enable |-> buffer_full_q[motion_input_read_buffer]);

  assert_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      motion_input_read_enable && write_valid_q |-> motion_input_read_buffer != write_buffer_q);

  assert_release_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      motion_input_row_release |-> input_motion_row_valid);

  assert_row_buffer_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      input_motion_row_valid |-> buffer_full_q[input_motion_row_buffer]);

  assert_fill_after_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      &buffer_full_q |-> fill_buffer_q == input_motion_row_buffer);

  // last line copy is one port
  assert_copy_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(copy_write && repeat_read));


  // write stage empty after a soft reset
  assert_write_stage_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) units_clear |=> !write_valid_q && !write_copy_q &&
                   !write_from_copy_q && !write_row_end_q);

endmodule

bind fbd_tnr_input fbd_tnr_input_checker u_fbd_tnr_input_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .units_clear               (units_clear),
    .s_axis_tvalid             (s_axis_tvalid),
    .s_axis_tready             (s_axis_tready),
    .s_axis_tuser              (s_axis_tuser),
    .host_input_enable         (host_input_enable),
    .input_host_frame_start    (input_host_frame_start),
    .input_output_line_start   (input_output_line_start),
    .output_input_arrival_space(output_input_arrival_space),
    .input_motion_row_valid    (input_motion_row_valid),
    .input_motion_row_buffer   (input_motion_row_buffer),
    .motion_input_row_release  (motion_input_row_release),
    .motion_input_read_enable  (motion_input_read_enable),
    .motion_input_read_buffer  (motion_input_read_buffer),
    .frame_open_q              (frame_open_q),
    .in_line_q                 (in_line_q),
    .line_q                    (line_q),
    .fill_buffer_q             (fill_buffer_q),
    .buffer_full_q             (buffer_full_q),
    .write_valid_q             (write_valid_q),
    .write_buffer_q            (write_buffer_q),
    .write_copy_q              (write_copy_q),
    .write_from_copy_q         (write_from_copy_q),
    .write_row_end_q           (write_row_end_q),
    .copy_write                (copy_write),
    .repeat_read               (repeat_read)
);
