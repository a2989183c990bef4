module fbd_stream_in_formal
  import fbd_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                 s_axis_tvalid,
    input logic [AXIS_BITS-1:0] s_axis_tdata,
    input logic                 s_axis_tlast,
    input logic                 s_axis_tuser,

    input logic [ 2:0] host_stream_in_components,
    input logic [13:0] host_stream_in_line_width,
    input logic [ 6:0] host_stream_in_wfl_threshold,
    input logic        scalar_stream_in_pop_e,
    input logic        scalar_stream_in_wff_wait,
    input logic        pick
);

  localparam int unsigned IndexBits = $clog2(IN_FIFO_DEPTH);
  localparam int unsigned CountBits = IndexBits + 1;

  logic                       s_axis_tready;
  logic                       stream_in_scalar_pop_ready;
  logic [LANES*LANE_BITS-1:0] stream_in_scalar_pop_data;
  logic                       stream_in_scalar_pop_frame_start;
  logic                       stream_in_scalar_wfl_ready;
  logic                       stream_in_scalar_wff_ready;
  logic                       stream_in_host_line_short;
  logic                       stream_in_host_line_long;
  logic [                6:0] stream_in_host_fifo_count;

  fbd_stream_in #(
      .LANES(LANES)
  ) u_stream_in (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .test_mode                       (1'b0),
      .s_axis_tvalid                   (s_axis_tvalid),
      .s_axis_tready                   (s_axis_tready),
      .s_axis_tdata                    (s_axis_tdata),
      .s_axis_tlast                    (s_axis_tlast),
      .s_axis_tuser                    (s_axis_tuser),
      .host_stream_in_components       (host_stream_in_components),
      .host_stream_in_line_width       (host_stream_in_line_width),
      .host_stream_in_wfl_threshold    (host_stream_in_wfl_threshold),
      .scalar_stream_in_pop_e          (scalar_stream_in_pop_e),
      .scalar_stream_in_wff_wait       (scalar_stream_in_wff_wait),
      .stream_in_scalar_pop_ready      (stream_in_scalar_pop_ready),
      .stream_in_scalar_pop_data       (stream_in_scalar_pop_data),
      .stream_in_scalar_pop_frame_start(stream_in_scalar_pop_frame_start),
      .stream_in_scalar_wfl_ready      (stream_in_scalar_wfl_ready),
      .stream_in_scalar_wff_ready      (stream_in_scalar_wff_ready),
      .stream_in_host_line_short       (stream_in_host_line_short),
      .stream_in_host_line_long        (stream_in_host_line_long),
      .stream_in_host_fifo_count       (stream_in_host_fifo_count)
  );

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // one kept beat picked at a push to the tracked row
  logic                 keep;
  logic                 read;
  logic [CountBits-1:0] fifo_count;
  logic                 tracked_push;
  logic                 tracked_read;
  logic                 tracked_q;
  logic                 tracked_read_q;
  logic [CountBits-1:0] tracked_number_q;
  logic [AXIS_BITS-1:0] tracked_data_q;
  logic                 tracked_last_q;
  logic                 tracked_user_q;
  logic [CountBits-1:0] ahead;

  assign keep = u_stream_in.keep;
  assign read = u_stream_in.unpacker_fifo_read;
  assign fifo_count = u_stream_in.fifo_count;
  assign tracked_push = keep && pick && !tracked_q && !tracked_read_q &&
      u_stream_in.write_pointer_q[IndexBits-1:0] == u_stream_in.u_fifo_ram.tracked_address;
  assign ahead = tracked_number_q - u_stream_in.read_pointer_q;
  assign tracked_read = tracked_q && read && ahead == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q      <= 1'b0;
      tracked_read_q <= 1'b0;
    end else begin
      if (tracked_read) begin
        tracked_q <= 1'b0;
      end else if (tracked_push) begin
        tracked_q <= 1'b1;
      end
      tracked_read_q <= tracked_read;
    end
  end

  always_ff @(posedge clk) begin
    if (tracked_push) begin
      tracked_number_q <= u_stream_in.write_pointer_q;
      tracked_data_q   <= s_axis_tdata;
      tracked_last_q   <= s_axis_tlast;
      tracked_user_q   <= s_axis_tuser;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // no write into a full fifo, no read from an empty one
      assert (fifo_count <= CountBits'(IN_FIFO_DEPTH));
      assert (!keep || fifo_count != CountBits'(IN_FIFO_DEPTH));
      assert (!read || fifo_count != '0);

      // the picked beat is read at its own turn with its flags, and its data follows
      assert (!tracked_read || (u_stream_in.beat_last_q[u_stream_in.read_pointer_q[IndexBits-1:0]] == tracked_last_q &&
                                u_stream_in.beat_user_q[u_stream_in.read_pointer_q[IndexBits-1:0]] == tracked_user_q));
      assert (!tracked_read_q || u_stream_in.fifo_unpacker_read_data == tracked_data_q);

      // inductive strengthening
      assert (!tracked_q || ahead < fifo_count);
      assert (!tracked_q || tracked_number_q[IndexBits-1:0] == u_stream_in.u_fifo_ram.tracked_address);
      assert (!tracked_q || u_stream_in.u_fifo_ram.tracked_q == tracked_data_q);
      assert (!tracked_q || (u_stream_in.beat_last_q[tracked_number_q[IndexBits-1:0]] == tracked_last_q &&
                             u_stream_in.beat_user_q[tracked_number_q[IndexBits-1:0]] == tracked_user_q));
    end
  end

endmodule
