module fbd_tnr_output_checker
  import fbd_tnr_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              units_clear,
    input logic                                              m_axis_tvalid,
    input logic                                              m_axis_tready,
    input logic [      AXIS_BITS-1:0]                        m_axis_tdata,
    input logic                                              m_axis_tlast,
    input logic                                              m_axis_tuser,
    input logic [  AXI_ADDR_BITS-1:0]                        m_axi_awaddr,
    input logic [                7:0]                        m_axi_awlen,
    input logic                                              m_axi_awvalid,
    input logic                                              m_axi_awready,
    input logic [  AXI_DATA_BITS-1:0]                        m_axi_wdata,
    input logic [AXI_DATA_BITS/8-1:0]                        m_axi_wstrb,
    input logic                                              m_axi_wlast,
    input logic                                              m_axi_wvalid,
    input logic                                              m_axi_wready,
    input logic                                              m_axi_bvalid,
    input logic                                              m_axi_bready,
    input logic                                              input_output_line_start,
    input logic                                              output_input_arrival_space,
    input logic                                              blend_output_write_valid,
    input logic                                              blend_output_write_buffer,
    input logic                                              blend_output_row_done,
    input logic                                              blend_output_row_buffer,
    input logic [                1:0]                        buffer_full_q,
    input logic                                              frame_capture,
    input logic [      SIZE_BITS-1:0]                        frame_width,
    input logic [      SIZE_BITS-1:0]                        frame_height,
    input logic                                              read_valid_q,
    input logic                                              stream_push_ready,
    input logic                                              motion_output_vector_valid,
    input logic                                              vector_row_first,
    input logic                                              vector_area,
    input logic [                1:0]                        vector_busy,
    input logic [                1:0][FRAME_NUMBER_BITS-1:0] line_error_frame,
    input logic [                1:0][FRAME_NUMBER_BITS-1:0] vector_error_frame
);

  localparam int unsigned QueueDepth = 64;
  localparam int unsigned QueueBits = $clog2(QueueDepth);
  localparam int unsigned ShapeDepth = 4;
  localparam int unsigned ShapeBits = $clog2(ShapeDepth);

  // stream payload held
  assert_stream_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);

  assert_stream_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));

  assert_stream_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_axis_tvalid));

  assert_stream_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      {m_axis_tlast, m_axis_tuser}
  ));

  // arrival fifo never overflows
  assert_arrival_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      input_output_line_start && !units_clear |-> output_input_arrival_space);

  // buffers
  assert_blend_writes_free_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      blend_output_write_valid |-> !buffer_full_q[blend_output_write_buffer]);

  assert_row_done_free_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      blend_output_row_done |-> !buffer_full_q[blend_output_row_buffer]);

  assert_stream_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_q |-> stream_push_ready);

  assert_vector_area_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      motion_output_vector_valid && vector_row_first |-> !vector_busy[vector_area]);

  // write address and data held
  assert_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));

  assert_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  assert_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_axi_awvalid, m_axi_wvalid, m_axi_bready}
  ));

  // W beats against accepted AWs, kept through a clear
  logic [QueueBits:0] aw_pushed_q;
  logic [QueueBits:0] aw_finished_q;
  logic [        7:0] aw_length_q   [QueueDepth];
  logic [        7:0] w_beat_q;
  logic [QueueBits:0] b_owed_q;
  logic               aw_accept;
  logic               w_accept;
  logic               b_accept;
  logic [        7:0] w_length;

  assign aw_accept = m_axi_awvalid && m_axi_awready;
  assign w_accept  = m_axi_wvalid && m_axi_wready;
  assign b_accept  = m_axi_bvalid && m_axi_bready;
  assign w_length  = aw_length_q[aw_finished_q[QueueBits-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_pushed_q <= '0;
      aw_finished_q <= '0;
      w_beat_q <= '0;
      b_owed_q <= '0;
    end else begin
      if (aw_accept) begin
        aw_pushed_q <= aw_pushed_q + 1'b1;
      end
      if (w_accept) begin
        if (m_axi_wlast) begin
          aw_finished_q <= aw_finished_q + 1'b1;
          w_beat_q <= '0;
        end else begin
          w_beat_q <= w_beat_q + 1'b1;
        end
      end
      b_owed_q <= b_owed_q + (QueueBits + 1)'(aw_accept) - (QueueBits + 1)'(b_accept);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_accept) begin
      aw_length_q[aw_pushed_q[QueueBits-1:0]] <= m_axi_awlen;
    end
  end

  assert_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_accept |-> aw_pushed_q != aw_finished_q);

  assert_wlast_in_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_accept |-> m_axi_wlast == (w_beat_q == w_length));

  assert_aw_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (QueueBits + 1)'(aw_pushed_q - aw_finished_q) < (QueueBits + 1)'(QueueDepth));

  assert_b_for_aw :
  assert property (@(posedge clk) disable iff (!rst_n) b_accept |-> b_owed_q != '0);

  // frame shape for frames no clear cuts
  logic [SIZE_BITS-1:0] shape_width_q  [ShapeDepth];
  logic [SIZE_BITS-1:0] shape_height_q [ShapeDepth];
  logic [  ShapeBits:0] shape_pushed_q;
  logic [  ShapeBits:0] shape_popped_q;
  logic                 cut_q;
  logic                 in_frame_q;
  logic [SIZE_BITS-1:0] beat_q;
  logic [SIZE_BITS-1:0] line_q;
  logic [SIZE_BITS-1:0] last_beat_q;
  logic [SIZE_BITS-1:0] last_line_q;
  logic                 stream_accept;
  logic [SIZE_BITS-1:0] head_width;
  logic [SIZE_BITS-1:0] head_height;

  assign stream_accept = m_axis_tvalid && m_axis_tready;
  assign head_width = shape_width_q[shape_popped_q[ShapeBits-1:0]];
  assign head_height = shape_height_q[shape_popped_q[ShapeBits-1:0]];

  always_ff @(posedge clk) begin
    if (frame_capture && !units_clear) begin
      shape_width_q[shape_pushed_q[ShapeBits-1:0]]  <= frame_width;
      shape_height_q[shape_pushed_q[ShapeBits-1:0]] <= frame_height;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shape_pushed_q <= '0;
      shape_popped_q <= '0;
      cut_q <= 1'b0;
      in_frame_q <= 1'b0;
      beat_q <= '0;
      line_q <= '0;
      last_beat_q <= '0;
      last_line_q <= '0;
    end else if (units_clear) begin
      shape_pushed_q <= '0;
      shape_popped_q <= '0;
      cut_q <= 1'b1;
      in_frame_q <= 1'b0;
    end else begin
      if (frame_capture) begin
        shape_pushed_q <= shape_pushed_q + 1'b1;
      end
      if (stream_accept && m_axis_tuser) begin
        shape_popped_q <= shape_popped_q + 1'b1;
        cut_q <= 1'b0;
        in_frame_q <= 1'b1;
        last_beat_q <= (head_width >> 2) - 1'b1;
        last_line_q <= head_height - 1'b1;
        beat_q <= SIZE_BITS'(1);
        line_q <= '0;
        if (m_axis_tlast) begin
          beat_q <= '0;
          line_q <= SIZE_BITS'(1);
        end
      end else if (stream_accept && in_frame_q) begin
        if (m_axis_tlast) begin
          beat_q <= '0;
          line_q <= line_q + 1'b1;
          if (line_q == last_line_q) begin
            in_frame_q <= 1'b0;
          end
        end else begin
          beat_q <= beat_q + 1'b1;
        end
      end
    end
  end

  assert_frame_has_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_accept && m_axis_tuser && !units_clear |-> shape_pushed_q != shape_popped_q);

  assert_frame_complete_before_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_accept && m_axis_tuser && !units_clear |-> !in_frame_q);

  assert_no_beat_outside_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_accept && !m_axis_tuser && !units_clear && !cut_q |-> in_frame_q);

  assert_tuser_first_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_accept && in_frame_q && !units_clear |-> !m_axis_tuser);

  assert_tlast_in_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_accept && in_frame_q && !units_clear |-> m_axis_tlast == (beat_q == last_beat_q));


  // error tracking starts from zero after a reset and after a soft reset
  assert_error_frames_reset :
  assert property (@(posedge clk) !$past(
      rst_n
  ) && rst_n |-> line_error_frame == '0 && vector_error_frame == '0);

  assert_error_frames_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      units_clear |=> line_error_frame == '0 && vector_error_frame == '0);

endmodule

bind fbd_tnr_output fbd_tnr_output_checker u_fbd_tnr_output_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .units_clear               (units_clear),
    .m_axis_tvalid             (m_axis_tvalid),
    .m_axis_tready             (m_axis_tready),
    .m_axis_tdata              (m_axis_tdata),
    .m_axis_tlast              (m_axis_tlast),
    .m_axis_tuser              (m_axis_tuser),
    .m_axi_awaddr              (m_axi_awaddr),
    .m_axi_awlen               (m_axi_awlen),
    .m_axi_awvalid             (m_axi_awvalid),
    .m_axi_awready             (m_axi_awready),
    .m_axi_wdata               (m_axi_wdata),
    .m_axi_wstrb               (m_axi_wstrb),
    .m_axi_wlast               (m_axi_wlast),
    .m_axi_wvalid              (m_axi_wvalid),
    .m_axi_wready              (m_axi_wready),
    .m_axi_bvalid              (m_axi_bvalid),
    .m_axi_bready              (m_axi_bready),
    .input_output_line_start   (input_output_line_start),
    .output_input_arrival_space(output_input_arrival_space),
    .blend_output_write_valid  (blend_output_write_valid),
    .blend_output_write_buffer (blend_output_write_buffer),
    .blend_output_row_done     (blend_output_row_done),
    .blend_output_row_buffer   (blend_output_row_buffer),
    .buffer_full_q             (buffer_full_q),
    .frame_capture             (frame_capture),
    .frame_width               (host_frame_set.width),
    .frame_height              (host_frame_set.height),
    .read_valid_q              (read_valid_q),
    .stream_push_ready         (stream_push_ready),
    .motion_output_vector_valid(motion_output_vector_valid),
    .vector_row_first          (u_write.pack_index_q == '0 && u_write.pack_beat_q == '0),
    .vector_area               (u_write.pack_area_q),
    .vector_busy               (write_output_vector_busy),
    .line_error_frame          (u_write.line_error_frame_q),
    .vector_error_frame        (u_write.vector_error_frame_q)
);
