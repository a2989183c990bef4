module fbd_tnr_output
  import fbd_tnr_pkg::*;
#(
    parameter int unsigned MAX_LINE = MAX_LINE_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode,
    input logic units_clear,

    // output stream
    output logic                 m_axis_tvalid,
    input  logic                 m_axis_tready,
    output logic [AXIS_BITS-1:0] m_axis_tdata,
    output logic                 m_axis_tlast,
    output logic                 m_axis_tuser,

    // system memory writes
    output logic [    AXI_ID_BITS-1:0] m_axi_awid,
    output logic [  AXI_ADDR_BITS-1:0] m_axi_awaddr,
    output logic [                7:0] m_axi_awlen,
    output logic [                2:0] m_axi_awsize,
    output logic [                1:0] m_axi_awburst,
    output logic                       m_axi_awvalid,
    input  logic                       m_axi_awready,
    output logic [  AXI_DATA_BITS-1:0] m_axi_wdata,
    output logic [AXI_DATA_BITS/8-1:0] m_axi_wstrb,
    output logic                       m_axi_wlast,
    output logic                       m_axi_wvalid,
    input  logic                       m_axi_wready,
    input  logic [    AXI_ID_BITS-1:0] m_axi_bid,
    input  logic [                1:0] m_axi_bresp,
    input  logic                       m_axi_bvalid,
    output logic                       m_axi_bready,

    // host
    input  frame_set_t                         host_frame_set,
    input  logic       [FRAME_NUMBER_BITS-1:0] host_frame_number,
    input  logic                               host_frame_set_ready,
    output logic                               output_host_frame_done,
    output logic                               output_host_late_line,
    output logic                               output_host_write_error,
    output logic       [    AXI_ADDR_BITS-1:0] output_host_write_error_address,
    output logic                               output_host_drain_busy,
    output logic                               output_host_busy,

    // line arrival times
    input  logic input_output_line_start,
    output logic output_input_arrival_space,

    // output buffers
    input  logic                            blend_output_write_valid,
    input  logic                            blend_output_write_buffer,
    input  logic      [                1:0] blend_output_write_line,
    input  logic      [      BEAT_BITS-1:0] blend_output_write_beat,
    input  logic      [BEAT_PIXEL_BITS-1:0] blend_output_write_data,
    input  logic                            blend_output_row_done,
    input  logic                            blend_output_row_buffer,
    input  row_info_t                       blend_output_row_info,
    output logic      [                1:0] output_motion_buffer_free,

    // motion field write-back
    input logic        motion_output_vector_valid,
    input vector_out_t motion_output_vector,

    // write-back progress for the fetch
    output logic [COUNT_BITS-1:0]               output_fetch_line_count,
    output logic [           1:0]               output_fetch_line_error_valid,
    output logic [           1:0][ROW_BITS-1:0] output_fetch_line_error_row,
    output logic [COUNT_BITS-1:0]               output_fetch_vector_count,
    output logic [           1:0]               output_fetch_vector_error_valid,
    output logic [           1:0][ROW_BITS-1:0] output_fetch_vector_error_row
);

  localparam int unsigned LineBeats = MAX_LINE / PIXELS_PER_BEAT;
  localparam int unsigned LineBeatBits = $clog2(LineBeats);
  localparam int unsigned LineBits = $clog2(BLOCK_HEIGHT);
  localparam int unsigned BufferDepth = BLOCK_HEIGHT * LineBeats;
  localparam int unsigned BufferAddressBits = $clog2(BufferDepth);
  localparam int unsigned RamBits = 128;
  localparam int unsigned StreamDepth = 8;
  localparam int unsigned StreamCountBits = $clog2(StreamDepth) + 1;
  localparam int unsigned DueDepth = 4;
  localparam int unsigned ArrivalCountBits = $clog2(ARRIVAL_FIFO_DEPTH) + 1;
  localparam int unsigned DataDepth = 8;
  localparam int unsigned DataCountBits = $clog2(DataDepth) + 1;
  localparam logic [LineBits-1:0] RowLastLine = LineBits'(BLOCK_HEIGHT - 1);

  // one beat on its way to m_axis
  typedef struct packed {
    logic                       frame_last;
    logic                       frame_first;
    logic                       line_last;
    logic                       line_first;
    logic [BEAT_PIXEL_BITS-1:0] pixels;
  } stream_beat_t;

  // row bookkeeping
  logic                                 send_buffer_q;
  logic         [                  1:0] buffer_full_q;
  logic         [                  1:0] buffer_written_q;
  row_info_t                            buffer_info_q            [2];
  row_info_t                            send_info;
  logic                                 set_match;
  logic                                 row_start;
  logic                                 frame_capture;
  logic                                 row_active_q;
  row_info_t                            row_info_q;

  // frame set of the rows being read
  logic                                 capture_clk;
  logic         [        BEAT_BITS-1:0] set_last_beat_q;
  logic         [        TIME_BITS-1:0] set_delay_q;
  logic         [    AXI_ADDR_BITS-1:0] set_pitch_q;
  logic         [    AXI_ADDR_BITS-1:0] line_address_q;
  logic                                 set_write_q;

  // buffer reads
  logic         [         LineBits-1:0] read_line_q;
  logic         [        BEAT_BITS-1:0] read_beat_q;
  logic                                 read_line_start;
  logic                                 read_beat_last;
  logic                                 read_credit;
  logic                                 read_fire;
  logic                                 read_valid_q;
  logic                                 read_buffer_q;
  logic                                 read_write_q;
  stream_beat_t                         read_tag_q;
  stream_beat_t                         read_beat;

  // output buffers
  logic         [                  1:0] buffer_write;
  logic         [                  1:0] buffer_enable;
  logic         [                  1:0] buffer_clk;
  logic         [BufferAddressBits-1:0] buffer_address           [2];
  logic         [          RamBits-1:0] buffer_read_data         [2];
  logic         [          RamBits-1:0] read_data;

  // arrival times and release
  logic         [        TIME_BITS-1:0] time_q;
  logic                                 arrival_push;
  logic                                 arrival_valid;
  logic         [        TIME_BITS-1:0] arrival_time;
  logic         [ ArrivalCountBits-1:0] arrival_count;
  logic         [ ArrivalCountBits-1:0] arrival_free;
  logic                                 due_push_ready;
  logic                                 due_valid;
  logic                                 due_pop;
  logic         [        TIME_BITS-1:0] due_time;
  logic         [   $clog2(DueDepth):0] due_count;
  logic         [   $clog2(DueDepth):0] due_free;
  logic                                 armed_q;
  logic signed  [        TIME_BITS-1:0] countdown_q;
  logic                                 due_reached;
  logic                                 overdue;
  logic                                 late_reported_q;
  logic                                 late_event;
  logic                                 late_line_q;

  // stream fifo and m_axis
  logic                                 stream_push_ready;
  logic                                 stream_valid;
  stream_beat_t                         stream_head;
  logic         [  StreamCountBits-1:0] stream_count;
  logic         [  StreamCountBits-1:0] stream_free;
  logic                                 stream_load;
  logic                                 stream_first_load;
  logic                                 axis_clk;
  logic                                 tvalid_q;
  logic         [  BEAT_PIXEL_BITS-1:0] tpixels_q;
  logic                                 tlast_q;
  logic                                 tuser_q;
  logic                                 tframe_last_q;
  logic                                 frame_done_q;

  // write-back
  logic                                 output_write_job_valid;
  logic                                 write_output_job_ready;
  logic                                 output_write_data_valid;
  logic         [    DataCountBits-1:0] write_output_data_free;
  logic         [                  1:0] write_output_vector_busy;
  logic                                 write_output_busy;
  logic                                 unused_signals;

  // row hand-over from the blend
  assign send_info = buffer_info_q[send_buffer_q];
  assign set_match = host_frame_set_ready && host_frame_number == send_info.frame;
  assign row_start = !row_active_q && buffer_full_q[send_buffer_q] &&
      (!send_info.first_row || set_match) && !units_clear;
  assign frame_capture = row_start && send_info.first_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_full_q <= '0;
      buffer_written_q <= '0;
      buffer_info_q[0] <= '0;
      buffer_info_q[1] <= '0;
    end else if (units_clear) begin
      buffer_full_q <= '0;
      buffer_written_q <= '0;
      buffer_info_q[0] <= '0;
      buffer_info_q[1] <= '0;
    end else begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        if (blend_output_row_done && blend_output_row_buffer == 1'(buffer)) begin
          buffer_written_q[buffer] <= 1'b0;
        end else if (buffer_write[buffer]) begin
          buffer_written_q[buffer] <= 1'b1;
        end
        if (blend_output_row_done && blend_output_row_buffer == 1'(buffer)) begin
          buffer_full_q[buffer] <= 1'b1;
          buffer_info_q[buffer] <= blend_output_row_info;
        end else if (read_fire && read_beat_last && read_line_q == RowLastLine &&
                     send_buffer_q == 1'(buffer)) begin
          buffer_full_q[buffer] <= 1'b0;
        end
      end
    end
  end

  assign output_motion_buffer_free = ~buffer_full_q & ~buffer_written_q & ~write_output_vector_busy;

  // frame set, taken at the frame's first row
  fbd_clock_gate u_clock_gate_capture (
      .clk        (clk),
      .enable     (row_start || (read_fire && read_line_start)),
      .test_enable(test_mode),
      .gated_clk  (capture_clk)
  );

  always_ff @(posedge capture_clk) begin
    if (frame_capture) begin
      set_last_beat_q <= BEAT_BITS'((host_frame_set.width >> 2) - 1'b1);
      set_delay_q <= TIME_BITS'(host_frame_set.output_delay) - 1'b1;
      set_pitch_q <= host_frame_set.ref_pitch;
      line_address_q <= host_frame_set.ref_write_base;
    end else if (read_fire && read_line_start) begin
      line_address_q <= line_address_q + set_pitch_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_write_q <= 1'b0;
    end else if (units_clear) begin
      set_write_q <= 1'b0;
    end else if (frame_capture) begin
      set_write_q <= !host_frame_set.config_error;
    end
  end

  // row and line sequencing
  assign read_line_start = read_beat_q == '0;
  assign read_beat_last = read_beat_q == set_last_beat_q;
  assign read_credit = stream_free > StreamCountBits'(read_valid_q) &&
      (!set_write_q || write_output_data_free > DataCountBits'(read_valid_q));
  assign read_fire = row_active_q && read_credit && !units_clear &&
      (!read_line_start || (arrival_valid && due_push_ready &&
      (!set_write_q || write_output_job_ready)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_active_q <= 1'b0;
      row_info_q <= '0;
      send_buffer_q <= 1'b0;
      read_line_q <= '0;
      read_beat_q <= '0;
    end else if (units_clear) begin
      row_active_q <= 1'b0;
      row_info_q <= '0;
      send_buffer_q <= 1'b0;
      read_line_q <= '0;
      read_beat_q <= '0;
    end else if (row_start) begin
      row_active_q <= 1'b1;
      row_info_q   <= send_info;
      read_line_q  <= '0;
      read_beat_q  <= '0;
    end else if (read_fire) begin
      if (read_beat_last) begin
        read_beat_q <= '0;
        read_line_q <= read_line_q + 1'b1;
        if (read_line_q == RowLastLine) begin
          row_active_q  <= 1'b0;
          send_buffer_q <= !send_buffer_q;
        end
      end else begin
        read_beat_q <= read_beat_q + 1'b1;
      end
    end
  end

  assign output_write_job_valid = read_fire && read_line_start && set_write_q;

  // read tags, one cycle behind the buffer read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_buffer_q <= 1'b0;
      read_write_q <= 1'b0;
      read_tag_q <= '0;
    end else if (units_clear) begin
      read_valid_q <= 1'b0;
      read_buffer_q <= 1'b0;
      read_write_q <= 1'b0;
      read_tag_q <= '0;
    end else begin
      read_valid_q <= read_fire;
      if (read_fire) begin
        read_buffer_q <= send_buffer_q;
        read_write_q <= set_write_q;
        read_tag_q.frame_last <= row_info_q.last_row && read_line_q == RowLastLine &&
            read_beat_last;
        read_tag_q.frame_first <= row_info_q.first_row && read_line_q == '0 && read_line_start;
        read_tag_q.line_last <= read_beat_last;
        read_tag_q.line_first <= read_line_start;
      end
    end
  end

  assign read_data = buffer_read_data[read_buffer_q];

  always_comb begin
    read_beat = read_tag_q;
    read_beat.pixels = read_data[BEAT_PIXEL_BITS-1:0];
  end

  // output buffers, written by the blend and read for m_axis and write-back
  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    assign buffer_write[buffer] = blend_output_write_valid &&
        blend_output_write_buffer == 1'(buffer);
    assign buffer_enable[buffer] = buffer_write[buffer] ||
        (read_fire && send_buffer_q == 1'(buffer));
    assign buffer_address[buffer] = buffer_write[buffer] ?
        {blend_output_write_line, blend_output_write_beat[LineBeatBits-1:0]} :
        {read_line_q, read_beat_q[LineBeatBits-1:0]};

    fbd_clock_gate u_clock_gate_buffer (
        .clk        (clk),
        .enable     (buffer_enable[buffer]),
        .test_enable(test_mode),
        .gated_clk  (buffer_clk[buffer])
    );

    fbd_ram_sp #(
        .DEPTH(BufferDepth),
        .WIDTH(RamBits)
    ) u_buffer_ram (
        .clk  (buffer_clk[buffer]),
        .ce   (buffer_enable[buffer]),
        .we   (buffer_write[buffer]),
        .addr (buffer_address[buffer]),
        .wdata(RamBits'(blend_output_write_data)),
        .rdata(buffer_read_data[buffer])
    );
  end

  // arrival times
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= '0;
    end else if (units_clear) begin
      time_q <= '0;
    end else begin
      time_q <= time_q + 1'b1;
    end
  end

  assign arrival_push = input_output_line_start && !units_clear;

  fbd_fifo #(
      .WIDTH(TIME_BITS),
      .DEPTH(ARRIVAL_FIFO_DEPTH)
  ) u_arrival_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (units_clear),
      .push_valid(arrival_push),
      .push_ready(output_input_arrival_space),
      .push_data (time_q),
      .pop_valid (arrival_valid),
      .pop_ready (read_fire && read_line_start),
      .pop_data  (arrival_time),
      .count     (arrival_count),
      .free_count(arrival_free)
  );

  // the cycle before each line's first beat is due
  fbd_fifo #(
      .WIDTH(TIME_BITS),
      .DEPTH(DueDepth)
  ) u_due_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (units_clear),
      .push_valid(read_fire && read_line_start),
      .push_ready(due_push_ready),
      .push_data (TIME_BITS'(fbd_scalar_pkg::prefix_add(arrival_time, set_delay_q, 1'b0))),
      .pop_valid (due_valid),
      .pop_ready (due_pop),
      .pop_data  (due_time),
      .count     (due_count),
      .free_count(due_free)
  );

  // the countdown reaches 1 in the cycle before the line's first beat is due
  // and stops at 0 once the line is late
  assign due_pop = !armed_q && due_valid && !units_clear;
  assign due_reached = armed_q && countdown_q <= 1;
  assign overdue = armed_q && countdown_q <= 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      countdown_q <= '0;
      late_reported_q <= 1'b0;
    end else if (units_clear) begin
      armed_q <= 1'b0;
      countdown_q <= '0;
      late_reported_q <= 1'b0;
    end else begin
      if (due_pop) begin
        armed_q <= 1'b1;
        countdown_q <= TIME_BITS'(fbd_scalar_pkg::prefix_add(due_time, ~time_q, 1'b1));
      end else if (stream_first_load) begin
        armed_q <= 1'b0;
      end else if (armed_q && countdown_q > 0) begin
        countdown_q <= countdown_q - 1'b1;
      end

      if (stream_first_load) begin
        late_reported_q <= 1'b0;
      end else if (late_event) begin
        late_reported_q <= 1'b1;
      end
    end
  end

  assign late_event = armed_q && !late_reported_q &&
      (overdue || (countdown_q == 1 && !stream_first_load));

  // beats ahead of m_axis, so a line's first beat is waiting when it is due
  fbd_fifo #(
      .WIDTH($bits(stream_beat_t)),
      .DEPTH(StreamDepth)
  ) u_stream_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (units_clear),
      .push_valid(read_valid_q && !units_clear),
      .push_ready(stream_push_ready),
      .push_data (read_beat),
      .pop_valid (stream_valid),
      .pop_ready (stream_load),
      .pop_data  (stream_head),
      .count     (stream_count),
      .free_count(stream_free)
  );

  assign stream_load = (!tvalid_q || m_axis_tready) && stream_valid && !units_clear &&
      (!stream_head.line_first || due_reached);
  assign stream_first_load = stream_load && stream_head.line_first;

  // m_axis register, a beat on offer stays through a clear until it is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid_q <= 1'b0;
    end else if (stream_load) begin
      tvalid_q <= 1'b1;
    end else if (m_axis_tready) begin
      tvalid_q <= 1'b0;
    end
  end

  fbd_clock_gate u_clock_gate_axis (
      .clk        (clk),
      .enable     (stream_load),
      .test_enable(test_mode),
      .gated_clk  (axis_clk)
  );

  always_ff @(posedge axis_clk) begin
    if (stream_load) begin
      tpixels_q <= stream_head.pixels;
      tlast_q <= stream_head.line_last;
      tuser_q <= stream_head.frame_first;
      tframe_last_q <= stream_head.frame_last;
    end
  end

  always_comb begin
    m_axis_tdata = '0;
    for (int pixel = 0; pixel < PIXELS_PER_BEAT; pixel++) begin
      m_axis_tdata[2*pixel*CONTAINER_BITS+:SAMPLE_BITS] = tpixels_q[pixel*PIXEL_BITS+:SAMPLE_BITS];
      m_axis_tdata[(2*pixel+1)*CONTAINER_BITS+:SAMPLE_BITS] =
          tpixels_q[pixel*PIXEL_BITS+SAMPLE_BITS+:SAMPLE_BITS];
    end
  end

  assign m_axis_tvalid = tvalid_q;
  assign m_axis_tlast  = tlast_q;
  assign m_axis_tuser  = tuser_q;

  // status pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_done_q <= 1'b0;
      late_line_q  <= 1'b0;
    end else begin
      frame_done_q <= tvalid_q && m_axis_tready && tframe_last_q;
      late_line_q  <= late_event && !units_clear;
    end
  end

  assign output_host_frame_done  = frame_done_q;
  assign output_host_late_line   = late_line_q;

  // write-back of reference lines and motion field rows
  assign output_write_data_valid = read_valid_q && read_write_q && !units_clear;

  fbd_tnr_output_write #(
      .MAX_LINE  (MAX_LINE),
      .DATA_DEPTH(DataDepth)
  ) u_write (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .test_mode                      (test_mode),
      .units_clear                    (units_clear),
      .m_axi_awid                     (m_axi_awid),
      .m_axi_awaddr                   (m_axi_awaddr),
      .m_axi_awlen                    (m_axi_awlen),
      .m_axi_awsize                   (m_axi_awsize),
      .m_axi_awburst                  (m_axi_awburst),
      .m_axi_awvalid                  (m_axi_awvalid),
      .m_axi_awready                  (m_axi_awready),
      .m_axi_wdata                    (m_axi_wdata),
      .m_axi_wstrb                    (m_axi_wstrb),
      .m_axi_wlast                    (m_axi_wlast),
      .m_axi_wvalid                   (m_axi_wvalid),
      .m_axi_wready                   (m_axi_wready),
      .m_axi_bid                      (m_axi_bid),
      .m_axi_bresp                    (m_axi_bresp),
      .m_axi_bvalid                   (m_axi_bvalid),
      .m_axi_bready                   (m_axi_bready),
      .output_write_frame_start       (frame_capture),
      .output_write_frame_number      (send_info.frame),
      .output_write_job_valid         (output_write_job_valid),
      .output_write_job_address       (line_address_q),
      .output_write_job_last_beat     (set_last_beat_q),
      .output_write_job_row           (row_info_q.row),
      .output_write_job_frame         (row_info_q.frame),
      .write_output_job_ready         (write_output_job_ready),
      .output_write_data_valid        (output_write_data_valid),
      .output_write_data              (read_data[BEAT_PIXEL_BITS-1:0]),
      .write_output_data_free         (write_output_data_free),
      .motion_output_vector_valid     (motion_output_vector_valid),
      .motion_output_vector           (motion_output_vector),
      .write_output_vector_busy       (write_output_vector_busy),
      .output_host_write_error        (output_host_write_error),
      .output_host_write_error_address(output_host_write_error_address),
      .output_host_drain_busy         (output_host_drain_busy),
      .write_output_busy              (write_output_busy),
      .output_fetch_line_count        (output_fetch_line_count),
      .output_fetch_line_error_valid  (output_fetch_line_error_valid),
      .output_fetch_line_error_row    (output_fetch_line_error_row),
      .output_fetch_vector_count      (output_fetch_vector_count),
      .output_fetch_vector_error_valid(output_fetch_vector_error_valid),
      .output_fetch_vector_error_row  (output_fetch_vector_error_row)
  );

  assign output_host_busy = (|buffer_full_q) || (|buffer_written_q) || row_active_q ||
      read_valid_q || stream_valid || tvalid_q || due_valid || armed_q || write_output_busy;

  assign unused_signals = ^{
          host_frame_set,
          blend_output_write_beat,
          read_data,
          arrival_count,
          arrival_free,
          due_count,
          due_free,
          stream_push_ready,
          stream_count
      };

endmodule
