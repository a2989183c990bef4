module fbd_stream_out_checker
  import fbd_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                core_rst_n,
    input logic                                push,
    input logic [                         1:0] flags,
    input logic [         LANES*LANE_BITS-1:0] vector,
    input logic [$clog2(LANES / AXIS_LANES):0] push_beats,
    input logic                                load,
    input logic                                m_axis_tvalid,
    input logic                                m_axis_tready,
    input logic [               AXIS_BITS-1:0] m_axis_tdata,
    input logic                                m_axis_tlast,
    input logic                                m_axis_tuser
);

  localparam int unsigned VectorBeats = LANES / AXIS_LANES;
  localparam int unsigned ShadowDepth = 2 * OUT_FIFO_DEPTH;
  localparam int unsigned ShadowBits = $clog2(ShadowDepth);

  typedef struct packed {
    logic user;
    logic last;
    logic [AXIS_BITS-1:0] data;
  } beat_t;

  // beats in push order, checked against the output in load order
  beat_t                  shadow_q       [ShadowDepth];
  beat_t                  expected_q;
  logic  [ShadowBits-1:0] shadow_write_q;
  logic  [ShadowBits-1:0] shadow_read_q;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      shadow_write_q <= '0;
      shadow_read_q  <= '0;
    end else begin
      if (push) begin
        shadow_write_q <= shadow_write_q + ShadowBits'(push_beats);
      end
      if (load) begin
        shadow_read_q <= shadow_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int beat = 0; beat < VectorBeats; beat++) begin
      if (push && beat < int'(push_beats)) begin
        shadow_q[shadow_write_q+ShadowBits'(beat)] <= '{
            user: flags[1] && beat == 0,
            last: flags[0] && beat == int'(push_beats) - 1,
            data: vector[beat*AXIS_BITS+:AXIS_BITS]
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      expected_q <= shadow_q[shadow_read_q];
    end
  end

  assert_beat_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> {m_axis_tuser, m_axis_tlast, m_axis_tdata} == expected_q);

  assert_no_load_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n)
      load |-> shadow_write_q != shadow_read_q);

  logic unused_ready;
  assign unused_ready = m_axis_tready;

endmodule

bind fbd_stream_out fbd_stream_out_checker #(
    .LANES(LANES)
) u_fbd_stream_out_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .core_rst_n   (core_rst_n),
    .push         (scalar_stream_out_push_e),
    .flags        (scalar_stream_out_flags_e),
    .vector       (vector_lsu_rdata_e),
    .push_beats   (push_beats),
    .load         (load),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tuser (m_axis_tuser)
);
