module fbd_stream_out_formal
  import fbd_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic clk,
    input logic rst_n,
    input logic core_rst_n,

    input logic                       m_axis_tready,
    input logic                       scalar_stream_out_push_e,
    input logic [                1:0] scalar_stream_out_flags_e,
    input logic [LANES*LANE_BITS-1:0] vector_lsu_rdata_e,
    input logic [               15:0] host_stream_out_width,
    input logic                       pick,
    input logic [                1:0] pick_offset
);

  localparam int unsigned VectorBeats = LANES / AXIS_LANES;
  localparam int unsigned IndexBits = $clog2(OUT_FIFO_DEPTH);
  localparam int unsigned CountBits = IndexBits + 1;

  logic                 m_axis_tvalid;
  logic [AXIS_BITS-1:0] m_axis_tdata;
  logic                 m_axis_tlast;
  logic                 m_axis_tuser;
  logic                 stream_out_scalar_push_ready;
  logic [          4:0] stream_out_host_fifo_count;

  fbd_stream_out #(
      .LANES(LANES)
  ) u_stream_out (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .core_rst_n                  (core_rst_n),
      .m_axis_tvalid               (m_axis_tvalid),
      .m_axis_tready               (m_axis_tready),
      .m_axis_tdata                (m_axis_tdata),
      .m_axis_tlast                (m_axis_tlast),
      .m_axis_tuser                (m_axis_tuser),
      .scalar_stream_out_push_e    (scalar_stream_out_push_e),
      .scalar_stream_out_flags_e   (scalar_stream_out_flags_e),
      .vector_lsu_rdata_e          (vector_lsu_rdata_e),
      .host_stream_out_width       (host_stream_out_width),
      .stream_out_scalar_push_ready(stream_out_scalar_push_ready),
      .stream_out_host_fifo_count  (stream_out_host_fifo_count)
  );

  // reset in the first cycle only, the core reset at any time and with the system reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
    assume (rst_n || !core_rst_n);
  end

  // the core pushes only when ready, and never in its own reset
  always_comb begin
    if (rst_n) begin
      assume (!scalar_stream_out_push_e || (stream_out_scalar_push_ready && core_rst_n));
    end
  end

  // one beat picked at any push
  logic [CountBits-1:0] fifo_count;
  logic [CountBits-1:0] push_beats;
  logic                 tracked_push;
  logic                 tracked_q;
  logic                 tracked_out_q;
  logic [CountBits-1:0] tracked_number_q;
  logic [AXIS_BITS-1:0] tracked_data_q;
  logic                 tracked_last_q;
  logic                 tracked_user_q;
  logic [CountBits-1:0] ahead;
  logic                 tracked_load;
  logic                 handshake;

  assign fifo_count = u_stream_out.fifo_count;
  assign push_beats = CountBits'(u_stream_out.push_beats);
  assign tracked_push = scalar_stream_out_push_e && pick && !tracked_q && !tracked_out_q &&
      CountBits'(pick_offset) < push_beats;
  assign ahead = tracked_number_q - u_stream_out.read_pointer_q;
  assign tracked_load = tracked_q && u_stream_out.load && ahead == '0;
  assign handshake = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q     <= 1'b0;
      tracked_out_q <= 1'b0;
    end else begin
      if (!core_rst_n || tracked_load) begin
        tracked_q <= 1'b0;
      end else if (tracked_push) begin
        tracked_q <= 1'b1;
      end
      if (tracked_load) begin
        tracked_out_q <= 1'b1;
      end else if (handshake) begin
        tracked_out_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tracked_push) begin
      tracked_number_q <= u_stream_out.write_pointer_q + CountBits'(pick_offset);
      tracked_data_q <= vector_lsu_rdata_e[pick_offset[$clog2(
          VectorBeats
      )-1:0]*AXIS_BITS+:AXIS_BITS];
      tracked_last_q   <= scalar_stream_out_flags_e[0] && CountBits'(pick_offset) == push_beats - 1'b1;
      tracked_user_q <= scalar_stream_out_flags_e[1] && pick_offset == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && core_rst_n) begin
      // no push without room for every beat, no load from an empty fifo
      assert (fifo_count <= CountBits'(OUT_FIFO_DEPTH));
      assert (!scalar_stream_out_push_e || fifo_count + push_beats <= CountBits'(OUT_FIFO_DEPTH));
      assert (!u_stream_out.load || fifo_count != '0);
    end
    if (rst_n) begin
      // the picked beat leaves at its own turn, unchanged and once
      assert (!(tracked_out_q && m_axis_tvalid) || (m_axis_tdata == tracked_data_q &&
              m_axis_tlast == tracked_last_q && m_axis_tuser == tracked_user_q));
      assert (!tracked_out_q || m_axis_tvalid);
      assert (!(tracked_q && tracked_out_q));

    end
    if (rst_n && core_rst_n) begin
      // inductive strengthening
      assert (!tracked_q || ahead < fifo_count);
      assert (!tracked_q || u_stream_out.storage_q[tracked_number_q[IndexBits-1:0]] ==
              {tracked_user_q, tracked_last_q, tracked_data_q});
    end
  end

endmodule
