module fbd_tnr_top_cover
  import fbd_tnr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic units_clear,

    // output stream
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic m_axis_tlast,
    input logic output_host_late_line,

    // system memory
    input logic                       m_axi_arvalid,
    input logic                       m_axi_arready,
    input logic [                7:0] m_axi_arlen,
    input logic                       m_axi_rvalid,
    input logic                       m_axi_rready,
    input logic                       m_axi_rlast,
    input logic                       m_axi_awvalid,
    input logic                       m_axi_awready,
    input logic [                7:0] m_axi_awlen,
    input logic                       m_axi_wvalid,
    input logic                       m_axi_wready,
    input logic                       m_axi_wlast,
    input logic [AXI_DATA_BITS/8-1:0] m_axi_wstrb,

    // frame starts
    input logic                 input_host_frame_start,
    input logic                 host_input_enable,
    input logic [          5:0] host_input_width_low,
    input logic [SIZE_BITS-1:0] host_input_height,

    // fill and estimation
    input logic                         fetch_cache_write_valid,
    input logic [FRAME_NUMBER_BITS-1:0] fetch_cache_write_frame,
    input logic                         motion_cache_read_valid,
    input logic [FRAME_NUMBER_BITS-1:0] motion_cache_read_frame
);

  localparam int unsigned OutstandingBits = $clog2(READS_OUTSTANDING_MAX + 1) + 1;
  localparam logic [7:0] FullBurstLength = 8'(BURST_BEATS_MAX - 1);

  // reads and W bursts in flight, counted at the ports
  logic [OutstandingBits-1:0] reads_outstanding_q;
  logic [OutstandingBits-1:0] writes_owed_q;
  logic                       ar_accept;
  logic                       r_last_accept;
  logic                       aw_accept;
  logic                       w_last_accept;

  assign ar_accept = m_axi_arvalid && m_axi_arready;
  assign r_last_accept = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign aw_accept = m_axi_awvalid && m_axi_awready;
  assign w_last_accept = m_axi_wvalid && m_axi_wready && m_axi_wlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_outstanding_q <= '0;
      writes_owed_q <= '0;
    end else begin
      reads_outstanding_q <= reads_outstanding_q + OutstandingBits'(ar_accept) -
          OutstandingBits'(r_last_accept);
      writes_owed_q <= writes_owed_q + OutstandingBits'(aw_accept) -
          OutstandingBits'(w_last_accept);
    end
  end

  // output line position
  logic in_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_line_q <= 1'b0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      in_line_q <= !m_axis_tlast;
    end
  end

  // enable history
  logic enable_q;
  logic frame_seen_q;
  logic enable_rose_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      frame_seen_q <= 1'b0;
      enable_rose_q <= 1'b0;
    end else begin
      enable_q <= host_input_enable;
      if (input_host_frame_start) begin
        frame_seen_q  <= 1'b1;
        enable_rose_q <= 1'b0;
      end else if (host_input_enable && !enable_q && frame_seen_q) begin
        enable_rose_q <= 1'b1;
      end
    end
  end

  // soft reset in mid-traffic
  cover_soft_reset_reads_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) units_clear && reads_outstanding_q != '0);

  cover_soft_reset_w_beats_owed :
  cover property (@(posedge clk) disable iff (!rst_n) units_clear && writes_owed_q != '0);

  cover_soft_reset_zero_strobe_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
      units_clear && m_axi_wvalid && m_axi_wready && m_axi_wstrb == '0);

  // read and write bursts
  cover_twelve_reads_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n)
      reads_outstanding_q == OutstandingBits'(READS_OUTSTANDING_MAX));

  cover_short_read_burst :
  cover property (@(posedge clk) disable iff (!rst_n) ar_accept && m_axi_arlen != FullBurstLength);

  cover_short_write_burst :
  cover property (@(posedge clk) disable iff (!rst_n) aw_accept && m_axi_awlen != FullBurstLength);

  // output stream
  cover_backpressure_mid_line_released :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready && in_line_q && !m_axis_tlast ##1 m_axis_tready);

  cover_late_line :
  cover property (@(posedge clk) disable iff (!rst_n) output_host_late_line);

  // frame starts
  cover_first_frame_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) input_host_frame_start && !frame_seen_q);

  cover_first_frame_after_enable :
  cover property (@(posedge clk) disable iff (!rst_n) input_host_frame_start && enable_rose_q);

  cover_width_not_multiple_of_64 :
  cover property (@(posedge clk) disable iff (!rst_n)
      input_host_frame_start && host_input_width_low != '0);

  cover_height_16 :
  cover property (@(posedge clk) disable iff (!rst_n)
      input_host_frame_start && host_input_height == SIZE_BITS'(HEIGHT_MIN));

  // the next frame's first fill while estimation still reads the previous frame
  cover_back_to_back_fill :
  cover property (@(posedge clk) disable iff (!rst_n)
      fetch_cache_write_valid && motion_cache_read_valid &&
      fetch_cache_write_frame != motion_cache_read_frame);

endmodule

bind fbd_tnr_top fbd_tnr_top_cover u_fbd_tnr_top_cover (
    .clk                    (clk),
    .rst_n                  (system_rst_n),
    .units_clear            (host_units_clear),
    .m_axis_tvalid          (m_axis_tvalid),
    .m_axis_tready          (m_axis_tready),
    .m_axis_tlast           (m_axis_tlast),
    .output_host_late_line  (output_host_late_line),
    .m_axi_arvalid          (m_axi_arvalid),
    .m_axi_arready          (m_axi_arready),
    .m_axi_arlen            (m_axi_arlen),
    .m_axi_rvalid           (m_axi_rvalid),
    .m_axi_rready           (m_axi_rready),
    .m_axi_rlast            (m_axi_rlast),
    .m_axi_awvalid          (m_axi_awvalid),
    .m_axi_awready          (m_axi_awready),
    .m_axi_awlen            (m_axi_awlen),
    .m_axi_wvalid           (m_axi_wvalid),
    .m_axi_wready           (m_axi_wready),
    .m_axi_wlast            (m_axi_wlast),
    .m_axi_wstrb            (m_axi_wstrb),
    .input_host_frame_start (input_host_frame_start),
    .host_input_enable      (host_input_enable),
    .host_input_width_low   (host_input_width[5:0]),
    .host_input_height      (host_input_height),
    .fetch_cache_write_valid(fetch_cache_write_valid),
    .fetch_cache_write_frame(fetch_cache_write.frame),
    .motion_cache_read_valid(motion_cache_read_valid),
    .motion_cache_read_frame(motion_cache_read.frame)
);
