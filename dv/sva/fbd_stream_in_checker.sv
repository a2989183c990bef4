module fbd_stream_in_checker
  import fbd_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT,
    localparam int unsigned Entries = 3,
    localparam int unsigned RingBeats = Entries * LANES * COMPONENTS_MAX / AXIS_LANES
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       test_mode,
    input logic                       s_axis_tvalid,
    input logic                       s_axis_tready,
    input logic [      AXIS_BITS-1:0] s_axis_tdata,
    input logic                       s_axis_tlast,
    input logic                       s_axis_tuser,
    input logic [                2:0] components,
    input logic [               13:0] line_width,
    input logic                       pop_e,
    input logic                       wff_wait,
    input logic                       pop_ready,
    input logic [LANES*LANE_BITS-1:0] pop_data,
    input logic                       pop_frame_start,
    input logic                       wfl_ready,
    input logic                       wff_ready,
    input logic                       line_short,
    input logic                       line_long,
    input logic [                6:0] fifo_count,
    input logic [                6:0] held,
    input logic [                6:0] held_last,

    input logic [1:0] read_pointer,
    input logic [1:0] write_pointer,
    input logic [1:0] op_entry,
    input logic       capture,
    input logic       finish,

    input logic [RingBeats-1:0]                ring_enable,
    input logic [RingBeats-1:0]                ring_clk,
    input logic [RingBeats-1:0][AXIS_BITS-1:0] ring_data
);

  localparam int unsigned HeldMax = IN_FIFO_DEPTH + 3 * LANES * COMPONENTS_MAX / AXIS_LANES;

  // input side, including the upstream source's own rules
  fbd_axis_checker #(
      .DATA_BITS    (AXIS_BITS),
      .COUNT_BITS   (7),
      .COUNT_MAX    (IN_FIFO_DEPTH),
      .ENQUEUE_SPACE(1)
  ) u_s_axis_checker (
      .clk          (clk),
      .rst_n        (rst_n),
      .tvalid       (s_axis_tvalid),
      .tready       (s_axis_tready),
      .tdata        (s_axis_tdata),
      .tlast        (s_axis_tlast),
      .tuser        (s_axis_tuser),
      .count        (fifo_count),
      .enqueue      (s_axis_tvalid && s_axis_tready),
      .enqueue_ready(s_axis_tready)
  );

  assert_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready && !pop_ready);

  // tready comes up one cycle after reset, then follows the fifo
  assert_ready_unless_full :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> s_axis_tready == (fifo_count != 7'(IN_FIFO_DEPTH)));

  // pop port
  assert_pop_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pop_e |-> pop_ready);

  assert_no_pop_in_wff :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop_e && wff_wait));

  assert_pop_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_ready && !pop_e && !wff_wait |=> pop_ready);

  assert_pop_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) pop_ready && !pop_e && !wff_wait ##1 $stable(
      components
  ) && $stable(
      line_width
  ) |-> $stable(
      pop_data
  ) && $stable(
      pop_frame_start
  ));

  assert_pop_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pop_e, wff_wait, pop_ready, wfl_ready, wff_ready, line_short, line_long}
  ));

  // the unpacker's entry indices never reach 3
  assert_read_pointer_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) read_pointer < 2'(Entries));

  assert_write_pointer_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) write_pointer < 2'(Entries));

  assert_op_entry_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) capture || finish |-> op_entry < 2'(Entries));

  // The toggles are read through this vector, because the simulator took a wrong sampled value of a
  // generate-local flop in $changed and $stable.
  logic [RingBeats-1:0] pulse;

  // group ring clock gates, one per beat
  for (genvar beat = 0; beat < RingBeats; beat++) begin : g_ring_beat
    logic pulse_q;

    // The toggle has no reset, so that it changes only on a gated pulse. Its first pulse turns an
    // unknown start value into a one.
    always_ff @(posedge ring_clk[beat]) begin
      pulse_q <= pulse_q !== 1'b1;
    end

    assign pulse[beat] = pulse_q;

    assert_ring_gate_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_enable[beat] || test_mode |=> $changed(
        pulse[beat]
    ));

    assert_ring_gate_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ring_enable[beat] && !test_mode |=> $stable(
        pulse[beat]
    ));

    assert_ring_beat_held :
    assert property (@(posedge clk) disable iff (!rst_n) !ring_enable[beat] |=> $stable(
        ring_data[beat]
    ));
  end

  // held beats, fifo beats included
  assert_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      held >= fifo_count && held <= 7'(HeldMax) && held_last <= held);

endmodule

bind fbd_stream_in fbd_stream_in_checker #(
    .LANES(LANES)
) u_fbd_stream_in_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .test_mode      (test_mode),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tdata   (s_axis_tdata),
    .s_axis_tlast   (s_axis_tlast),
    .s_axis_tuser   (s_axis_tuser),
    .components     (host_stream_in_components),
    .line_width     (host_stream_in_line_width),
    .pop_e          (scalar_stream_in_pop_e),
    .wff_wait       (scalar_stream_in_wff_wait),
    .pop_ready      (stream_in_scalar_pop_ready),
    .pop_data       (stream_in_scalar_pop_data),
    .pop_frame_start(stream_in_scalar_pop_frame_start),
    .wfl_ready      (stream_in_scalar_wfl_ready),
    .wff_ready      (stream_in_scalar_wff_ready),
    .line_short     (stream_in_host_line_short),
    .line_long      (stream_in_host_line_long),
    .fifo_count     (stream_in_host_fifo_count),
    .held           (held_q),
    .held_last      (held_last_q),
    .read_pointer   (u_unpacker.read_pointer_q),
    .write_pointer  (u_unpacker.write_pointer_q),
    .op_entry       (u_unpacker.op_entry_q),
    .capture        (u_unpacker.capture_q),
    .finish         (u_unpacker.finish_q),
    .ring_enable    (u_unpacker.beat_capture),
    .ring_clk       (u_unpacker.beat_clk),
    .ring_data      (u_unpacker.group_data)
);
