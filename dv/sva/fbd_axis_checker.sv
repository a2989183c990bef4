module fbd_axis_checker #(
    parameter int unsigned DATA_BITS = 128,
    parameter int unsigned COUNT_BITS = 7,
    parameter int unsigned COUNT_MAX = 64,
    parameter int unsigned ENQUEUE_SPACE = 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  tvalid,
    input logic                  tready,
    input logic [ DATA_BITS-1:0] tdata,
    input logic                  tlast,
    input logic                  tuser,
    input logic [COUNT_BITS-1:0] count,
    input logic                  enqueue,
    input logic                  enqueue_ready
);

  localparam logic [COUNT_BITS-1:0] CountMax = COUNT_BITS'(COUNT_MAX);
  localparam logic [COUNT_BITS-1:0] ReadyLimit = COUNT_BITS'(COUNT_MAX - ENQUEUE_SPACE);

  // source stability
  assert_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid);

  assert_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tlast
  ) && $stable(
      tuser
  ));

  assert_handshake_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({tvalid, tready}));

  assert_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown({tlast, tuser}));

  // buffer occupancy
  assert_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountMax);

  assert_enqueue_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) enqueue |-> enqueue_ready);

  assert_ready_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) enqueue_ready |-> count <= ReadyLimit);

endmodule

bind fbd_stream_out fbd_axis_checker #(
    .DATA_BITS    (AXIS_BITS),
    .COUNT_BITS   (5),
    .COUNT_MAX    (OUT_FIFO_DEPTH),
    .ENQUEUE_SPACE(LANES / AXIS_LANES)
) u_fbd_axis_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .tvalid       (m_axis_tvalid),
    .tready       (m_axis_tready),
    .tdata        (m_axis_tdata),
    .tlast        (m_axis_tlast),
    .tuser        (m_axis_tuser),
    .count        (stream_out_host_fifo_count),
    .enqueue      (scalar_stream_out_push_e),
    .enqueue_ready(stream_out_scalar_push_ready)
);
