module fbd_tnr_top_checker
  import fbd_tnr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic units_clear,

    // streams
    input logic                 s_axis_tready,
    input logic                 m_axis_tvalid,
    input logic                 m_axis_tready,
    input logic [AXIS_BITS-1:0] m_axis_tdata,
    input logic                 m_axis_tlast,
    input logic                 m_axis_tuser,

    // host slave
    input logic                      s_axil_awready,
    input logic                      s_axil_wready,
    input logic [               1:0] s_axil_bresp,
    input logic                      s_axil_bvalid,
    input logic                      s_axil_bready,
    input logic                      s_axil_arready,
    input logic [AXIL_DATA_BITS-1:0] s_axil_rdata,
    input logic [               1:0] s_axil_rresp,
    input logic                      s_axil_rvalid,
    input logic                      s_axil_rready,

    // frame sets and the units that take them
    input logic                         input_host_frame_start,
    input logic [        SIZE_BITS-1:0] host_frame_width,
    input logic [        SIZE_BITS-1:0] host_frame_height,
    input logic [FRAME_NUMBER_BITS-1:0] host_frame_number,
    input logic                         host_frame_set_ready,
    input logic [       COUNT_BITS-1:0] fetch_motion_fill_count,
    input logic                         motion_blend_valid,
    input logic [FRAME_NUMBER_BITS-1:0] motion_blend_frame,
    input logic                         blend_output_row_done,
    input logic [FRAME_NUMBER_BITS-1:0] blend_output_row_frame
);

  localparam int unsigned SET_LATENCY_MAX = 8;
  localparam int unsigned SIZE_QUEUE_DEPTH = 4;
  localparam int unsigned SIZE_QUEUE_BITS = $clog2(SIZE_QUEUE_DEPTH);
  localparam int unsigned FRAME_COUNT_BITS = 8;

  logic out_of_reset_q;
  logic clear_q;
  logic m_axis_pending_q;
  logic m_axis_beat;
  logic m_axis_new_offer;

  assign m_axis_beat = m_axis_tvalid && m_axis_tready;
  assign m_axis_new_offer = m_axis_tvalid && !m_axis_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
      clear_q <= 1'b0;
      m_axis_pending_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
      clear_q <= units_clear;
      m_axis_pending_q <= m_axis_tvalid && !m_axis_tready;
    end
  end

  // no port ready in reset or in the first cycle after it
  assert_ports_idle_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !s_axis_tready && !s_axil_awready && !s_axil_wready && !s_axil_arready && !m_axis_tvalid);

  assert_ports_idle_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !out_of_reset_q |->
      !s_axis_tready && !s_axil_awready && !s_axil_wready && !s_axil_arready);

  assert_input_idle_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) units_clear |-> !s_axis_tready);

  assert_stream_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({s_axis_tready, m_axis_tvalid}));

  // output stream stability
  assert_m_axis_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));

  assert_m_axis_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      {m_axis_tlast, m_axis_tuser}
  ));

  // Only samples of 10 bits leave the block, so the top six bits of every container are zero.
  logic [AXIS_BITS-1:0] container_pad_mask;

  always_comb begin
    container_pad_mask = '0;
    for (int unsigned index = 0; index < AXIS_BITS / CONTAINER_BITS; index++) begin
      container_pad_mask[index*CONTAINER_BITS+SAMPLE_BITS+:CONTAINER_BITS-SAMPLE_BITS] = '1;
    end
  end

  assert_m_axis_padding_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |->
      (m_axis_tdata & container_pad_mask) == '0);

  // no new output beat once a soft reset has begun
  assert_m_axis_quiet_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) units_clear && clear_q && m_axis_tvalid |->
      m_axis_pending_q);

  // host slave responses held until taken
  assert_axil_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=>
      s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  assert_axil_r_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ));

  assert_axil_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid}
  ));

  // frame sets, from each frame start to the set being ready
  logic set_pending_q;
  logic [3:0] set_wait_q;
  logic set_capture;
  logic [FRAME_COUNT_BITS-1:0] frames_started_q;
  logic [COUNT_BITS-1:0] fill_base_q;
  logic [COUNT_BITS-1:0] fill_start_q;
  logic [ROW_BITS:0] height_blocks_q;
  logic [ROW_BITS:0] set_height_blocks;

  assign set_capture = set_pending_q && host_frame_set_ready;
  assign set_height_blocks = host_frame_height[SIZE_BITS-1:2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_pending_q <= 1'b0;
      set_wait_q <= '0;
      frames_started_q <= '0;
      fill_base_q <= '0;
      fill_start_q <= '0;
      height_blocks_q <= '0;
    end else if (units_clear) begin
      set_pending_q <= 1'b0;
      set_wait_q <= '0;
      frames_started_q <= '0;
      fill_base_q <= fetch_motion_fill_count;
      fill_start_q <= fetch_motion_fill_count;
      height_blocks_q <= '0;
    end else begin
      if (input_host_frame_start) begin
        set_pending_q <= 1'b1;
        set_wait_q <= '0;
        frames_started_q <= frames_started_q + 1'b1;
      end else if (set_capture) begin
        set_pending_q <= 1'b0;
      end else if (set_pending_q) begin
        set_wait_q <= set_wait_q + 1'b1;
      end
      if (set_capture) begin
        fill_start_q <= fill_base_q;
        fill_base_q <= fill_base_q + COUNT_BITS'(set_height_blocks);
        height_blocks_q <= set_height_blocks;
      end
    end
  end

  assert_set_dropped_after_start :
  assert property (@(posedge clk) disable iff (!rst_n || units_clear) input_host_frame_start |=>
      !host_frame_set_ready);

  assert_set_ready_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(set_wait_q) < SET_LATENCY_MAX);

  assert_set_number :
  assert property (@(posedge clk) disable iff (!rst_n) set_capture |->
      host_frame_number == FRAME_NUMBER_BITS'(frames_started_q - 1'b1));

  // frame numbers seen at the motion and blend boundaries
  logic motion_seen_q;
  logic [FRAME_NUMBER_BITS-1:0] motion_frame_q;
  logic blend_seen_q;
  logic [FRAME_NUMBER_BITS-1:0] blend_frame_q;
  logic [FRAME_COUNT_BITS-1:0] output_frames_begun_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      motion_seen_q <= 1'b0;
      motion_frame_q <= '0;
      blend_seen_q <= 1'b0;
      blend_frame_q <= '0;
      output_frames_begun_q <= '0;
    end else if (units_clear) begin
      motion_seen_q <= 1'b0;
      motion_frame_q <= '0;
      blend_seen_q <= 1'b0;
      blend_frame_q <= '0;
      output_frames_begun_q <= '0;
    end else begin
      if (motion_blend_valid) begin
        motion_seen_q  <= 1'b1;
        motion_frame_q <= motion_blend_frame;
      end
      if (blend_output_row_done) begin
        blend_seen_q  <= 1'b1;
        blend_frame_q <= blend_output_row_frame;
      end
      if (m_axis_new_offer && m_axis_tuser) begin
        output_frames_begun_q <= output_frames_begun_q + 1'b1;
      end
    end
  end

  assert_motion_frames_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || units_clear) motion_blend_valid &&
      motion_seen_q |-> motion_blend_frame == motion_frame_q ||
      motion_blend_frame == motion_frame_q + 1'b1);

  assert_blend_frames_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || units_clear) blend_output_row_done &&
      blend_seen_q |-> blend_output_row_frame == blend_frame_q ||
      blend_output_row_frame == blend_frame_q + 1'b1);

  // A new frame start replaces the host's set, so every unit must have taken the current one.
  // The fetch has taken it once a tile row of the frame is counted as filled.
  logic [COUNT_BITS-1:0] fill_progress;

  assign fill_progress = fetch_motion_fill_count - fill_start_q;

  assert_set_taken_before_replaced :
  assert property (@(posedge clk) disable iff (!rst_n || units_clear) input_host_frame_start &&
      frames_started_q != '0 |->
      host_frame_set_ready && !set_pending_q &&
      motion_seen_q && motion_frame_q == host_frame_number &&
      blend_seen_q && blend_frame_q == host_frame_number &&
      output_frames_begun_q == frames_started_q &&
      fill_progress != '0 && 32'(fill_progress) <= 32'(height_blocks_q));

  // output frame shape, with the sizes of the sets in start order
  logic [SIZE_BITS-1:0] queue_width_q[SIZE_QUEUE_DEPTH];
  logic [SIZE_BITS-1:0] queue_height_q[SIZE_QUEUE_DEPTH];
  logic [SIZE_QUEUE_BITS:0] queue_head_q;
  logic [SIZE_QUEUE_BITS:0] queue_tail_q;
  logic queue_empty;
  logic [SIZE_QUEUE_BITS:0] queue_count;

  assign queue_empty = queue_head_q == queue_tail_q;
  assign queue_count = queue_tail_q - queue_head_q;

  always_ff @(posedge clk) begin
    if (set_capture && !units_clear) begin
      queue_width_q[queue_tail_q[SIZE_QUEUE_BITS-1:0]]  <= host_frame_width;
      queue_height_q[queue_tail_q[SIZE_QUEUE_BITS-1:0]] <= host_frame_height;
    end
  end

  // A beat held across a soft reset belongs to the cut frame and is not checked.
  logic frame_active_q;
  logic cut_beat_q;
  logic [SIZE_BITS-1:0] line_beats_q;
  logic [SIZE_BITS-1:0] frame_lines_q;
  logic [SIZE_BITS-1:0] beat_q;
  logic [SIZE_BITS-1:0] line_q;
  logic shape_checked;
  logic [SIZE_BITS-1:0] expected_beats;
  logic last_beat_of_line;

  assign shape_checked = m_axis_beat && !units_clear && !cut_beat_q;
  assign expected_beats = frame_active_q ? line_beats_q :
      queue_width_q[queue_head_q[SIZE_QUEUE_BITS-1:0]] >> 2;
  assign last_beat_of_line = beat_q == expected_beats - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q <= '0;
      queue_tail_q <= '0;
      frame_active_q <= 1'b0;
      cut_beat_q <= 1'b0;
      line_beats_q <= '0;
      frame_lines_q <= '0;
      beat_q <= '0;
      line_q <= '0;
    end else if (units_clear) begin
      queue_head_q <= '0;
      queue_tail_q <= '0;
      frame_active_q <= 1'b0;
      cut_beat_q <= m_axis_tvalid && !m_axis_tready;
      beat_q <= '0;
      line_q <= '0;
    end else begin
      if (set_capture) begin
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (m_axis_beat && cut_beat_q) begin
        cut_beat_q <= 1'b0;
      end
      if (shape_checked) begin
        if (!frame_active_q) begin
          queue_head_q  <= queue_head_q + 1'b1;
          line_beats_q  <= expected_beats;
          frame_lines_q <= queue_height_q[queue_head_q[SIZE_QUEUE_BITS-1:0]];
        end
        if (last_beat_of_line) begin
          beat_q <= '0;
          line_q <= line_q + 1'b1;
          if (line_q == (frame_active_q ? frame_lines_q :
                         queue_height_q[queue_head_q[SIZE_QUEUE_BITS-1:0]]) - 1'b1) begin
            frame_active_q <= 1'b0;
            line_q <= '0;
          end else begin
            frame_active_q <= 1'b1;
          end
        end else begin
          beat_q <= beat_q + 1'b1;
          frame_active_q <= 1'b1;
        end
      end
    end
  end

  assert_size_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) < SIZE_QUEUE_DEPTH);

  assert_frame_has_set :
  assert property (@(posedge clk) disable iff (!rst_n) shape_checked && !frame_active_q |->
      !queue_empty);

  assert_tuser_on_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) shape_checked |->
      m_axis_tuser == !frame_active_q);

  assert_tlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) shape_checked |->
      m_axis_tlast == last_beat_of_line);

  cover_frame_complete :
  cover property (@(posedge clk) disable iff (!rst_n) shape_checked && last_beat_of_line &&
      frame_active_q && line_q == frame_lines_q - 1'b1);

endmodule

bind fbd_tnr_top fbd_tnr_top_checker u_fbd_tnr_top_checker (
    .clk                    (clk),
    .rst_n                  (system_rst_n),
    .units_clear            (host_units_clear),
    .s_axis_tready          (s_axis_tready),
    .m_axis_tvalid          (m_axis_tvalid),
    .m_axis_tready          (m_axis_tready),
    .m_axis_tdata           (m_axis_tdata),
    .m_axis_tlast           (m_axis_tlast),
    .m_axis_tuser           (m_axis_tuser),
    .s_axil_awready         (s_axil_awready),
    .s_axil_wready          (s_axil_wready),
    .s_axil_bresp           (s_axil_bresp),
    .s_axil_bvalid          (s_axil_bvalid),
    .s_axil_bready          (s_axil_bready),
    .s_axil_arready         (s_axil_arready),
    .s_axil_rdata           (s_axil_rdata),
    .s_axil_rresp           (s_axil_rresp),
    .s_axil_rvalid          (s_axil_rvalid),
    .s_axil_rready          (s_axil_rready),
    .input_host_frame_start (input_host_frame_start),
    .host_frame_width       (host_frame_set.width),
    .host_frame_height      (host_frame_set.height),
    .host_frame_number      (host_frame_number),
    .host_frame_set_ready   (host_frame_set_ready),
    .fetch_motion_fill_count(fetch_motion_fill_count),
    .motion_blend_valid     (motion_blend_valid),
    .motion_blend_frame     (motion_blend_block.info.frame),
    .blend_output_row_done  (blend_output_row_done),
    .blend_output_row_frame (blend_output_row_info.frame)
);
