module fbd_stream_in
  import fbd_pkg::*;
#(
    parameter int unsigned LANES    = LANES_DEFAULT,
    parameter int unsigned MAX_LINE = MAX_LINE_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode,

    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic [AXIS_BITS-1:0] s_axis_tdata,
    input  logic                 s_axis_tlast,
    input  logic                 s_axis_tuser,

    input logic [ 2:0] host_stream_in_components,
    input logic [13:0] host_stream_in_line_width,
    input logic [ 6:0] host_stream_in_wfl_threshold,

    input  logic                       scalar_stream_in_pop_e,
    input  logic                       scalar_stream_in_wff_wait,
    output logic                       stream_in_scalar_pop_ready,
    output logic [LANES*LANE_BITS-1:0] stream_in_scalar_pop_data,
    output logic                       stream_in_scalar_pop_frame_start,
    output logic                       stream_in_scalar_wfl_ready,
    output logic                       stream_in_scalar_wff_ready,
    output logic                       stream_in_host_line_short,
    output logic                       stream_in_host_line_long,
    output logic [                6:0] stream_in_host_fifo_count
);

  localparam int unsigned IndexBits = $clog2(IN_FIFO_DEPTH);
  localparam int unsigned CountBits = IndexBits + 1;
  localparam int unsigned GroupSlots = LANES * COMPONENTS_MAX / AXIS_LANES;
  localparam int unsigned SlotCountBits = $clog2(GroupSlots + 1);
  localparam int unsigned HeldBits = 7;
  localparam int unsigned LineContainerBits = 16;

  logic [                  2:0] components;
  logic [                 13:0] line_width;
  logic [LineContainerBits-1:0] line_containers;

  logic                         accept;
  logic                         keep;
  logic                         line_begins;
  logic [LineContainerBits-1:0] containers_left;
  logic                         width_reached;
  logic                         line_active_q;
  logic                         surplus_q;
  logic [LineContainerBits-1:0] containers_left_q;
  logic                         line_short_q;
  logic                         line_long_q;

  logic [        CountBits-1:0] write_pointer_q;
  logic [        CountBits-1:0] read_pointer_q;
  logic [        CountBits-1:0] fifo_count;
  logic [        CountBits-1:0] fifo_count_next;
  logic [    IN_FIFO_DEPTH-1:0] beat_last_q;
  logic [    IN_FIFO_DEPTH-1:0] beat_user_q;
  logic                         ready_q;

  logic                         unpacker_fifo_read;
  logic [        AXIS_BITS-1:0] fifo_unpacker_read_data;
  logic                         unpacker_held_release;
  logic [    SlotCountBits-1:0] unpacker_held_release_beats;
  logic                         unpacker_held_release_last;

  logic [         HeldBits-1:0] held_q;
  logic [         HeldBits-1:0] held_last_q;

  // components per pixel, out-of-range codes act as one
  always_comb begin
    unique case (host_stream_in_components)
      3'd2, 3'd3, 3'd4: components = host_stream_in_components;
      default: components = 3'd1;
    endcase
  end

  // line width as sampled at a line's first beat
  always_comb begin
    if (host_stream_in_line_width > 14'(MAX_LINE)) begin
      line_width = 14'(MAX_LINE);
    end else if (host_stream_in_line_width == '0) begin
      line_width = 14'd1;
    end else begin
      line_width = host_stream_in_line_width;
    end
  end

  always_comb begin
    unique case (components)
      3'd2: line_containers = {1'b0, line_width, 1'b0};
      3'd3: line_containers = {2'b0, line_width} + {1'b0, line_width, 1'b0};
      3'd4: line_containers = {line_width, 2'b0};
      default: line_containers = {2'b0, line_width};
    endcase
  end

  // line framing at the input
  // surplus beats of a long line are dropped before the fifo, so they never
  // count towards the wfl threshold, and a tuser beat always opens a line
  assign accept = s_axis_tvalid && s_axis_tready;
  assign keep = accept && (s_axis_tuser || !surplus_q);
  assign line_begins = s_axis_tuser || !line_active_q;
  assign containers_left = line_begins ? line_containers : containers_left_q;
  assign width_reached = containers_left <= LineContainerBits'(AXIS_LANES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_active_q <= 1'b0;
      surplus_q <= 1'b0;
      containers_left_q <= '0;
    end else if (keep) begin
      line_active_q <= !s_axis_tlast && !width_reached;
      surplus_q <= !s_axis_tlast && width_reached;
      containers_left_q <= containers_left - LineContainerBits'(AXIS_LANES);
    end else if (accept && s_axis_tlast) begin
      surplus_q <= 1'b0;
    end
  end

  // line length errors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_short_q <= 1'b0;
      line_long_q  <= 1'b0;
    end else begin
      line_short_q <= (accept && s_axis_tuser && line_active_q) ||
          (keep && s_axis_tlast && !width_reached);
      line_long_q <= keep && !s_axis_tlast && width_reached;
    end
  end

  assign stream_in_host_line_short = line_short_q;
  assign stream_in_host_line_long = line_long_q;

  // input fifo
  assign fifo_count = write_pointer_q - read_pointer_q;
  assign fifo_count_next = fifo_count + CountBits'(keep) - CountBits'(unpacker_fifo_read);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (keep) begin
      write_pointer_q <= write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (unpacker_fifo_read) begin
      read_pointer_q <= read_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= fifo_count_next != CountBits'(IN_FIFO_DEPTH);
    end
  end

  assign s_axis_tready = ready_q;
  assign stream_in_host_fifo_count = 7'(fifo_count);

  always_ff @(posedge clk) begin
    if (keep) begin
      beat_last_q[write_pointer_q[IndexBits-1:0]] <= s_axis_tlast;
      beat_user_q[write_pointer_q[IndexBits-1:0]] <= s_axis_tuser;
    end
  end

  // The unpacker takes the width from the line's first beat, so a width written
  // while beats are held changes only the lines that start after it.
  logic [IN_FIFO_DEPTH-1:0][13:0] beat_width_q;

  always_ff @(posedge clk) begin
    if (keep && line_begins) begin
      beat_width_q[write_pointer_q[IndexBits-1:0]] <= line_width;
    end
  end

  fbd_ram_1r1w #(
      .DEPTH(IN_FIFO_DEPTH),
      .WIDTH(AXIS_BITS)
  ) u_fifo_ram (
      .clk          (clk),
      .write_enable (keep),
      .write_address(write_pointer_q[IndexBits-1:0]),
      .write_data   (s_axis_tdata),
      .read_enable  (unpacker_fifo_read),
      .read_address (read_pointer_q[IndexBits-1:0]),
      .read_data    (fifo_unpacker_read_data)
  );

  fbd_unpacker #(
      .LANES(LANES)
  ) u_unpacker (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .test_mode                       (test_mode),
      .components                      (components),
      .line_width                      (beat_width_q[read_pointer_q[IndexBits-1:0]]),
      .fifo_unpacker_beat_valid        (fifo_count != '0),
      .fifo_unpacker_head_user         (beat_user_q[read_pointer_q[IndexBits-1:0]]),
      .fifo_unpacker_head_last         (beat_last_q[read_pointer_q[IndexBits-1:0]]),
      .unpacker_fifo_read              (unpacker_fifo_read),
      .fifo_unpacker_read_data         (fifo_unpacker_read_data),
      .scalar_stream_in_pop_e          (scalar_stream_in_pop_e),
      .scalar_stream_in_wff_wait       (scalar_stream_in_wff_wait),
      .stream_in_scalar_pop_ready      (stream_in_scalar_pop_ready),
      .stream_in_scalar_pop_data       (stream_in_scalar_pop_data),
      .stream_in_scalar_pop_frame_start(stream_in_scalar_pop_frame_start),
      .stream_in_scalar_wff_ready      (stream_in_scalar_wff_ready),
      .unpacker_held_release           (unpacker_held_release),
      .unpacker_held_release_beats     (unpacker_held_release_beats),
      .unpacker_held_release_last      (unpacker_held_release_last)
  );

  // beats held and not yet consumed, for wfl
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      held_last_q <= '0;
    end else begin
      held_q <= held_q + HeldBits'(keep) -
          (unpacker_held_release ? HeldBits'(unpacker_held_release_beats) : '0);
      held_last_q <= held_last_q + HeldBits'(keep && s_axis_tlast) -
          HeldBits'(unpacker_held_release && unpacker_held_release_last);
    end
  end

  assign stream_in_scalar_wfl_ready = (held_q >= host_stream_in_wfl_threshold) ||
      (held_last_q != '0);

endmodule
