module fbd_stream_out
  import fbd_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic core_rst_n,

    output logic                 m_axis_tvalid,
    input  logic                 m_axis_tready,
    output logic [AXIS_BITS-1:0] m_axis_tdata,
    output logic                 m_axis_tlast,
    output logic                 m_axis_tuser,

    input logic                       scalar_stream_out_push_e,
    input logic [                1:0] scalar_stream_out_flags_e,
    input logic [LANES*LANE_BITS-1:0] vector_lsu_rdata_e,
    input logic [               15:0] host_stream_out_width,

    output logic       stream_out_scalar_push_ready,
    output logic [4:0] stream_out_host_fifo_count
);

  localparam int unsigned VectorBeats = LANES / AXIS_LANES;
  localparam int unsigned BeatIndexBits = $clog2(VectorBeats);
  localparam int unsigned BeatCountBits = BeatIndexBits + 1;
  localparam int unsigned LaneIndexBits = $clog2(LANES);
  localparam int unsigned IndexBits = $clog2(OUT_FIFO_DEPTH);
  localparam int unsigned CountBits = IndexBits + 1;
  localparam int unsigned FlagEndOfLine = 0;
  localparam int unsigned FlagStartOfFrame = 1;

  typedef struct packed {
    logic user;
    logic last;
    logic [AXIS_BITS-1:0] data;
  } out_beat_t;

  out_beat_t                      storage_q         [OUT_FIFO_DEPTH];
  logic      [     CountBits-1:0] write_pointer_q;
  logic      [     CountBits-1:0] read_pointer_q;
  logic      [     CountBits-1:0] fifo_count;
  logic      [     CountBits-1:0] fifo_count_next;
  logic                           push_ready_q;

  logic      [ LaneIndexBits-1:0] last_lane;
  logic                           unused_width_high;
  logic      [ BeatCountBits-1:0] last_beats;
  logic      [ BeatCountBits-1:0] push_beats;
  logic      [     AXIS_BITS-1:0] vector_beat       [   VectorBeats];
  logic      [OUT_FIFO_DEPTH-1:0] entry_write;
  out_beat_t                      entry_beat        [OUT_FIFO_DEPTH];

  logic                           load;
  logic                           out_valid_q;
  logic                           out_last_q;
  logic                           out_user_q;
  logic      [     AXIS_BITS-1:0] out_data_q;

  // beats of this push
  // only the width modulo LANES matters
  assign last_lane = host_stream_out_width[LaneIndexBits-1:0] - 1'b1;
  assign last_beats = BeatCountBits'(last_lane >> 3) + 1'b1;
  assign unused_width_high = ^host_stream_out_width[15:LaneIndexBits];
  assign push_beats = scalar_stream_out_flags_e[FlagEndOfLine] ? last_beats :
      BeatCountBits'(VectorBeats);

  always_comb begin
    for (int beat = 0; beat < VectorBeats; beat++) begin
      vector_beat[beat] = vector_lsu_rdata_e[beat*AXIS_BITS+:AXIS_BITS];
    end
  end

  // every beat of a push is written in its cycle
  always_comb begin
    for (int entry = 0; entry < OUT_FIFO_DEPTH; entry++) begin
      logic [IndexBits-1:0] offset;

      offset = IndexBits'(entry) - write_pointer_q[IndexBits-1:0];
      entry_write[entry] = scalar_stream_out_push_e && (offset < IndexBits'(push_beats));
      entry_beat[entry].data = vector_beat[offset[BeatIndexBits-1:0]];
      entry_beat[entry].user = scalar_stream_out_flags_e[FlagStartOfFrame] && (offset == '0);
      entry_beat[entry].last = scalar_stream_out_flags_e[FlagEndOfLine] &&
          (offset == IndexBits'(push_beats - 1'b1));
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < OUT_FIFO_DEPTH; entry++) begin
      if (entry_write[entry]) begin
        storage_q[entry] <= entry_beat[entry];
      end
    end
  end

  // fifo pointers, in the core reset domain
  assign fifo_count = write_pointer_q - read_pointer_q;
  assign fifo_count_next = fifo_count +
      (scalar_stream_out_push_e ? CountBits'(push_beats) : '0) - CountBits'(load);

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      write_pointer_q <= '0;
    end else if (scalar_stream_out_push_e) begin
      write_pointer_q <= write_pointer_q + CountBits'(push_beats);
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      read_pointer_q <= '0;
    end else if (load) begin
      read_pointer_q <= read_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      push_ready_q <= 1'b0;
    end else begin
      push_ready_q <= (CountBits'(OUT_FIFO_DEPTH) - fifo_count_next) >= CountBits'(VectorBeats);
    end
  end

  assign stream_out_scalar_push_ready = push_ready_q;
  assign stream_out_host_fifo_count = 5'(fifo_count);

  // output register, on the system reset only so that a core soft reset
  // never withdraws a beat already offered
  assign load = (fifo_count != '0) && (!out_valid_q || m_axis_tready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_user_q  <= 1'b0;
    end else if (load) begin
      out_valid_q <= 1'b1;
      out_last_q  <= storage_q[read_pointer_q[IndexBits-1:0]].last;
      out_user_q  <= storage_q[read_pointer_q[IndexBits-1:0]].user;
    end else if (m_axis_tready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_data_q <= storage_q[read_pointer_q[IndexBits-1:0]].data;
    end
  end

  assign m_axis_tvalid = out_valid_q;
  assign m_axis_tdata  = out_data_q;
  assign m_axis_tlast  = out_last_q;
  assign m_axis_tuser  = out_user_q;

endmodule
