module fbd_stream_out_cover (
    input logic clk,
    input logic rst_n,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic m_axis_tlast,
    input logic stream_out_scalar_push_ready
);

  typedef enum logic [1:0] {
    BEAT_FIRST,
    BEAT_MIDDLE,
    BEAT_LAST
  } beat_place_e;

  logic        in_line_q;
  beat_place_e beat_place;

  // a line is open from its first beat to its tlast beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_line_q <= 1'b0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      in_line_q <= !m_axis_tlast;
    end
  end

  always_comb begin
    if (!in_line_q) begin
      beat_place = BEAT_FIRST;
    end else if (m_axis_tlast) begin
      beat_place = BEAT_LAST;
    end else begin
      beat_place = BEAT_MIDDLE;
    end
  end

  // back-pressure on a beat offered, by its place in the line and whether the core is held
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup backpressure_cg @(posedge clk iff (rst_n && m_axis_tvalid && !m_axis_tready));
    beat_place_cp: coverpoint beat_place {
      bins first = {BEAT_FIRST}; bins middle = {BEAT_MIDDLE}; bins last = {BEAT_LAST};
    }
    push_cp: coverpoint stream_out_scalar_push_ready {bins held = {1'b0}; bins open = {1'b1};}
    place_by_push: cross beat_place_cp, push_cp;
  endgroup
  /* verilator lint_on UNUSEDSIGNAL */

  backpressure_cg backpressure = new();

  cover_backpressure_mid_line_released :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready && beat_place == BEAT_MIDDLE ##1 m_axis_tready);

endmodule

bind fbd_stream_out fbd_stream_out_cover u_stream_out_cover (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .m_axis_tvalid               (m_axis_tvalid),
    .m_axis_tready               (m_axis_tready),
    .m_axis_tlast                (m_axis_tlast),
    .stream_out_scalar_push_ready(stream_out_scalar_push_ready)
);
