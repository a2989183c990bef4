module fbd_tnr_input
  import fbd_tnr_pkg::*;
#(
    parameter int unsigned MAX_LINE = MAX_LINE_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode,
    input logic units_clear,

    // input stream
    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic [AXIS_BITS-1:0] s_axis_tdata,
    input  logic                 s_axis_tlast,
    input  logic                 s_axis_tuser,

    // host
    input  logic                 host_input_enable,
    input  logic [SIZE_BITS-1:0] host_input_width,
    input  logic [SIZE_BITS-1:0] host_input_height,
    output logic                 input_host_frame_start,
    output logic                 input_host_line_error,
    output logic                 input_host_frame_error,
    output logic                 input_host_busy,

    // line arrival times
    output logic input_output_line_start,
    input  logic output_input_arrival_space,

    // block rows to motion estimation
    output logic      input_motion_row_valid,
    output logic      input_motion_row_buffer,
    output row_info_t input_motion_row_info,
    input  logic      motion_input_row_release,

    // current block reads
    input  logic                       motion_input_read_enable,
    input  logic                       motion_input_read_buffer,
    input  logic [                1:0] motion_input_read_line,
    input  logic [      BEAT_BITS-1:0] motion_input_read_beat,
    output logic [BEAT_PIXEL_BITS-1:0] input_motion_read_data
);

  localparam int unsigned LineBeats = MAX_LINE / PIXELS_PER_BEAT;
  localparam int unsigned LineBeatBits = $clog2(LineBeats);
  localparam int unsigned LineBits = $clog2(BLOCK_HEIGHT);
  localparam int unsigned BufferDepth = BLOCK_HEIGHT * LineBeats;
  localparam int unsigned BufferAddressBits = $clog2(BufferDepth);
  localparam int unsigned RamBits = 128;
  localparam logic [LineBits-1:0] RowLastLine = LineBits'(BLOCK_HEIGHT - 1);

  typedef enum logic [1:0] {
    MODE_STREAM,
    MODE_PAD,
    MODE_REPEAT
  } mode_e;

  // framing state
  logic                              ready_enable_q;
  logic                              frame_open_q;
  logic                              in_line_q;
  logic                              drop_q;
  logic                              complete_q;
  mode_e                             mode_q;
  logic      [     LineBeatBits-1:0] beat_q;
  logic      [        SIZE_BITS-1:0] line_q;
  logic      [     LineBeatBits-1:0] last_beat_q;
  logic      [        SIZE_BITS-1:0] last_line_q;
  logic      [FRAME_NUMBER_BITS-1:0] frame_number_q;
  logic      [FRAME_NUMBER_BITS-1:0] next_frame_number_q;
  logic                              line_error_q;
  logic                              frame_error_q;

  // buffer bookkeeping
  logic                              fill_buffer_q;
  logic                              release_buffer_q;
  logic      [                  1:0] buffer_full_q;
  row_info_t                         buffer_info_q       [2];
  row_info_t                         fill_info;

  // write stage
  logic                              write_valid_q;
  logic                              write_buffer_q;
  logic      [BufferAddressBits-1:0] write_address_q;
  logic                              write_copy_q;
  logic                              write_from_copy_q;
  logic                              write_row_end_q;
  logic      [  BEAT_PIXEL_BITS-1:0] write_data_q;
  logic      [  BEAT_PIXEL_BITS-1:0] pad_data_q;
  logic      [  BEAT_PIXEL_BITS-1:0] write_data;
  logic                              write_clk;

  // stream decode
  logic                              accept;
  logic                              start_ready;
  logic                              stream_enable;
  logic                              frame_begin;
  logic                              keep;
  logic                              drop_surplus;
  logic                              drop_stray;
  logic                              complete_trigger;
  logic                              pad_beat;
  logic                              repeat_start_ready;
  logic                              repeat_read;
  logic                              produce;
  logic                              beat_is_last;
  logic                              line_is_last;
  logic                              short_line;
  logic      [  BEAT_PIXEL_BITS-1:0] stream_pixels;
  logic      [  BEAT_PIXEL_BITS-1:0] stream_pad;

  // memories
  logic      [                  1:0] buffer_enable;
  logic      [                  1:0] buffer_write;
  logic      [                  1:0] buffer_clk;
  logic      [BufferAddressBits-1:0] buffer_address      [2];
  logic      [          RamBits-1:0] buffer_read_data    [2];
  logic                              read_buffer_q;
  logic                              copy_enable;
  logic                              copy_write;
  logic                              copy_clk;
  logic      [     LineBeatBits-1:0] copy_address;
  logic      [          RamBits-1:0] copy_read_data;
  logic                              unused_inputs;

  // containers to pixels, luma low and chroma high
  always_comb begin
    for (int pixel = 0; pixel < PIXELS_PER_BEAT; pixel++) begin
      stream_pixels[pixel*PIXEL_BITS+:SAMPLE_BITS] =
          s_axis_tdata[2*pixel*CONTAINER_BITS+:SAMPLE_BITS];
      stream_pixels[pixel*PIXEL_BITS+SAMPLE_BITS+:SAMPLE_BITS] =
          s_axis_tdata[(2*pixel+1)*CONTAINER_BITS+:SAMPLE_BITS];
    end
  end

  // a pad beat repeats the last pixel, with Y3 in every pixel, Cb2 in the even
  // pixels and Cr2 in the odd ones
  always_comb begin
    for (int pixel = 0; pixel < PIXELS_PER_BEAT; pixel++) begin
      stream_pad[pixel*PIXEL_BITS+:SAMPLE_BITS] = stream_pixels[3*PIXEL_BITS+:SAMPLE_BITS];
      stream_pad[pixel*PIXEL_BITS+SAMPLE_BITS+:SAMPLE_BITS] =
          stream_pixels[(2+pixel%2)*PIXEL_BITS+SAMPLE_BITS+:SAMPLE_BITS];
    end
  end

  // stream handshake
  assign start_ready   = output_input_arrival_space && !buffer_full_q[fill_buffer_q];
  assign stream_enable = ready_enable_q && !units_clear && mode_q == MODE_STREAM && !complete_q;

  // tready looks at tuser in the same cycle, to hold back a frame start that
  // arrives before the open frame has all its lines
  always_comb begin
    if (!stream_enable) begin
      s_axis_tready = 1'b0;
    end else if (frame_open_q) begin
      s_axis_tready = !s_axis_tuser && (in_line_q || drop_q || start_ready);
    end else if (s_axis_tuser) begin
      s_axis_tready = host_input_enable && start_ready;
    end else begin
      s_axis_tready = drop_q || host_input_enable;
    end
  end

  assign accept = s_axis_tvalid && s_axis_tready;
  assign frame_begin = accept && !frame_open_q && s_axis_tuser;
  assign keep = frame_begin || (accept && frame_open_q && !drop_q);
  assign drop_surplus = accept && drop_q && !s_axis_tuser;
  assign drop_stray = accept && !frame_open_q && !drop_q && !s_axis_tuser;
  assign complete_trigger = stream_enable && frame_open_q && s_axis_tvalid && s_axis_tuser;

  // generated beats
  assign pad_beat = mode_q == MODE_PAD;
  assign repeat_start_ready = start_ready && !(write_valid_q && write_copy_q);
  assign repeat_read = mode_q == MODE_REPEAT && (in_line_q || repeat_start_ready);
  assign produce = keep || pad_beat || repeat_read;

  // line position of the produced beat
  assign beat_is_last = !frame_begin && beat_q == last_beat_q;
  assign line_is_last = line_q == last_line_q;
  assign short_line = keep && s_axis_tlast && !beat_is_last;

  assign fill_info = '{
          frame: frame_number_q,
          row: ROW_BITS'(line_q[SIZE_BITS-1:LineBits]),
          first_row: line_q[SIZE_BITS-1:LineBits] == '0,
          last_row: line_is_last
      };

  // handshake enable, low in the first cycle after a reset or clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_enable_q <= 1'b0;
    end else begin
      ready_enable_q <= !units_clear;
    end
  end

  // frame size and number
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_beat_q <= '0;
      last_line_q <= '0;
      frame_number_q <= '0;
      next_frame_number_q <= '0;
    end else if (units_clear) begin
      last_beat_q <= '0;
      last_line_q <= '0;
      frame_number_q <= '0;
      next_frame_number_q <= '0;
    end else if (frame_begin) begin
      last_beat_q <= LineBeatBits'((host_input_width >> 2) - 1'b1);
      last_line_q <= host_input_height - 1'b1;
      frame_number_q <= next_frame_number_q;
      next_frame_number_q <= next_frame_number_q + 1'b1;
    end
  end

  // line and beat position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
      in_line_q <= 1'b0;
      beat_q <= '0;
      line_q <= '0;
      fill_buffer_q <= 1'b0;
    end else if (units_clear) begin
      frame_open_q <= 1'b0;
      in_line_q <= 1'b0;
      beat_q <= '0;
      line_q <= '0;
      fill_buffer_q <= 1'b0;
    end else if (produce) begin
      if (frame_begin) begin
        frame_open_q <= 1'b1;
      end
      if (beat_is_last) begin
        in_line_q <= 1'b0;
        beat_q <= '0;
        line_q <= line_is_last ? '0 : line_q + 1'b1;
        if (line_q[LineBits-1:0] == RowLastLine) begin
          fill_buffer_q <= !fill_buffer_q;
        end
        if (line_is_last) begin
          frame_open_q <= 1'b0;
        end
      end else begin
        in_line_q <= 1'b1;
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // padding, repetition and long lines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= MODE_STREAM;
      complete_q <= 1'b0;
      drop_q <= 1'b0;
    end else if (units_clear) begin
      mode_q <= MODE_STREAM;
      complete_q <= 1'b0;
      drop_q <= 1'b0;
    end else begin
      if (complete_trigger || frame_begin) begin
        drop_q <= 1'b0;
      end else if (keep && beat_is_last) begin
        drop_q <= !s_axis_tlast;
      end else if (drop_surplus && s_axis_tlast) begin
        drop_q <= 1'b0;
      end

      unique case (mode_q)
        MODE_STREAM: begin
          if (complete_trigger) begin
            complete_q <= 1'b1;
            mode_q <= in_line_q ? MODE_PAD : MODE_REPEAT;
          end else if (short_line) begin
            mode_q <= MODE_PAD;
          end
        end
        MODE_PAD: begin
          if (beat_is_last) begin
            if (complete_q && !line_is_last) begin
              mode_q <= MODE_REPEAT;
            end else begin
              complete_q <= 1'b0;
              mode_q <= MODE_STREAM;
            end
          end
        end
        MODE_REPEAT: begin
          if (repeat_read && beat_is_last && line_is_last) begin
            complete_q <= 1'b0;
            mode_q <= MODE_STREAM;
          end
        end
        default: mode_q <= MODE_STREAM;
      endcase
    end
  end

  // error pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_error_q  <= 1'b0;
      frame_error_q <= 1'b0;
    end else begin
      line_error_q <= !units_clear && (short_line || (keep && beat_is_last && !s_axis_tlast) ||
          (complete_trigger && in_line_q));
      frame_error_q <= !units_clear && (complete_trigger || drop_stray);
    end
  end

  assign input_host_frame_start  = frame_begin;
  assign input_host_line_error   = line_error_q;
  assign input_host_frame_error  = frame_error_q;
  assign input_output_line_start = produce && !in_line_q;

  // write stage control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      write_buffer_q <= 1'b0;
      write_address_q <= '0;
      write_copy_q <= 1'b0;
      write_from_copy_q <= 1'b0;
      write_row_end_q <= 1'b0;
    end else if (units_clear) begin
      write_valid_q <= 1'b0;
      write_buffer_q <= 1'b0;
      write_address_q <= '0;
      write_copy_q <= 1'b0;
      write_from_copy_q <= 1'b0;
      write_row_end_q <= 1'b0;
    end else begin
      write_valid_q <= produce;
      if (produce) begin
        write_buffer_q <= fill_buffer_q;
        write_address_q <= {line_q[LineBits-1:0], beat_q};
        write_copy_q <= !repeat_read;
        write_from_copy_q <= repeat_read;
        write_row_end_q <= beat_is_last && line_q[LineBits-1:0] == RowLastLine;
      end
    end
  end

  // write stage data
  fbd_clock_gate u_clock_gate_write (
      .clk        (clk),
      .enable     (keep || pad_beat),
      .test_enable(test_mode),
      .gated_clk  (write_clk)
  );

  always_ff @(posedge write_clk) begin
    if (keep || pad_beat) begin
      write_data_q <= keep ? stream_pixels : pad_data_q;
    end
    if (keep) begin
      pad_data_q <= stream_pad;
    end
  end

  assign write_data = write_from_copy_q ? copy_read_data[BEAT_PIXEL_BITS-1:0] : write_data_q;

  // full buffers, set by the row's last write so motion never reads a buffer
  // in the cycle it is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_full_q <= '0;
      release_buffer_q <= 1'b0;
    end else if (units_clear) begin
      buffer_full_q <= '0;
      release_buffer_q <= 1'b0;
    end else begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        if (write_valid_q && write_row_end_q && write_buffer_q == 1'(buffer)) begin
          buffer_full_q[buffer] <= 1'b1;
        end else if (motion_input_row_release && release_buffer_q == 1'(buffer)) begin
          buffer_full_q[buffer] <= 1'b0;
        end
      end
      if (motion_input_row_release) begin
        release_buffer_q <= !release_buffer_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_info_q[0] <= '0;
      buffer_info_q[1] <= '0;
    end else if (units_clear) begin
      buffer_info_q[0] <= '0;
      buffer_info_q[1] <= '0;
    end else if (produce && beat_is_last && line_q[LineBits-1:0] == RowLastLine) begin
      buffer_info_q[fill_buffer_q] <= fill_info;
    end
  end

  assign input_motion_row_valid = buffer_full_q[release_buffer_q];
  assign input_motion_row_buffer = release_buffer_q;
  assign input_motion_row_info = buffer_info_q[release_buffer_q];
  assign input_host_busy = frame_open_q || complete_q || mode_q != MODE_STREAM ||
      (|buffer_full_q) || write_valid_q;

  // current buffers
  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    assign buffer_write[buffer] = write_valid_q && write_buffer_q == 1'(buffer);
    assign buffer_enable[buffer] = buffer_write[buffer] ||
        (motion_input_read_enable && motion_input_read_buffer == 1'(buffer));
    assign buffer_address[buffer] = buffer_write[buffer] ? write_address_q :
        {motion_input_read_line, motion_input_read_beat[LineBeatBits-1:0]};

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
        .wdata(RamBits'(write_data)),
        .rdata(buffer_read_data[buffer])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_buffer_q <= 1'b0;
    end else if (motion_input_read_enable) begin
      read_buffer_q <= motion_input_read_buffer;
    end
  end

  assign input_motion_read_data = buffer_read_data[read_buffer_q][BEAT_PIXEL_BITS-1:0];

  // copy of the last complete line, read back to repeat it
  assign copy_write = write_valid_q && write_copy_q;
  assign copy_enable = copy_write || repeat_read;
  assign copy_address = copy_write ? write_address_q[LineBeatBits-1:0] : beat_q;

  fbd_clock_gate u_clock_gate_copy (
      .clk        (clk),
      .enable     (copy_enable),
      .test_enable(test_mode),
      .gated_clk  (copy_clk)
  );

  fbd_ram_sp #(
      .DEPTH(LineBeats),
      .WIDTH(RamBits)
  ) u_copy_ram (
      .clk  (copy_clk),
      .ce   (copy_enable),
      .we   (copy_write),
      .addr (copy_address),
      .wdata(RamBits'(write_data_q)),
      .rdata(copy_read_data)
  );

  assign unused_inputs = ^{
          s_axis_tdata,
          motion_input_read_beat,
          host_input_width[1:0],
          buffer_read_data[0][RamBits-1:BEAT_PIXEL_BITS],
          buffer_read_data[1][RamBits-1:BEAT_PIXEL_BITS],
          copy_read_data[RamBits-1:BEAT_PIXEL_BITS]
      };

endmodule
