module fbd_window_cover
  import fbd_pkg::*;
#(
    parameter int LANES = LANES_DEFAULT
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     adv_accept,
    input logic                     first_advance,
    input logic [              4:0] line_width_low,
    input logic                     window_shift,
    input logic                     left_border,
    input logic                     end_of_pass,
    input logic [$clog2(LANES)-1:0] last_lane,
    input logic                     first_line,
    input logic                     flush
);

  typedef enum logic [1:0] {
    END_NONE,
    END_LEFT,
    END_PARTIAL,
    END_RIGHT
  } line_end_e;

  typedef enum logic [1:0] {
    PASS_NORMAL,
    PASS_FIRST_LINE,
    PASS_FLUSH
  } pass_mode_e;

  logic       [4:0] pass_width_low_q;
  logic             odd_width;
  line_end_e        line_end;
  pass_mode_e       pass_mode;

  // width of the pass in progress, as sampled at its advance 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_width_low_q <= '0;
    end else if (adv_accept && first_advance) begin
      pass_width_low_q <= line_width_low;
    end
  end

  assign odd_width = pass_width_low_q != '0;

  always_comb begin
    if (end_of_pass) begin
      line_end = END_RIGHT;
    end else if (last_lane != $clog2(LANES)'(LANES - 1)) begin
      line_end = END_PARTIAL;
    end else if (left_border) begin
      line_end = END_LEFT;
    end else begin
      line_end = END_NONE;
    end
  end

  always_comb begin
    if (flush) begin
      pass_mode = PASS_FLUSH;
    end else if (first_line) begin
      pass_mode = PASS_FIRST_LINE;
    end else begin
      pass_mode = PASS_NORMAL;
    end
  end

  // shifts at the line ends of passes whose width is not a multiple of 32
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup window_end_cg @(posedge clk iff (rst_n && window_shift && odd_width));
    line_end_cp: coverpoint line_end {
      bins left = {END_LEFT}; bins partial_word = {END_PARTIAL}; bins right = {END_RIGHT};
    }
    pass_mode_cp: coverpoint pass_mode {
      bins normal = {PASS_NORMAL}; bins first_line = {PASS_FIRST_LINE}; bins flush = {PASS_FLUSH};
    }
    end_by_mode: cross line_end_cp, pass_mode_cp;
  endgroup
  /* verilator lint_on UNUSEDSIGNAL */

  window_end_cg window_end = new();

endmodule

bind fbd_window fbd_window_cover #(
    .LANES(LANES)
) u_window_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .adv_accept    (adv_accept),
    .first_advance (first_advance),
    .line_width_low(line_width[4:0]),
    .window_shift  (window_shift),
    .left_border   (advance_q.left_border),
    .end_of_pass   (advance_q.end_of_pass),
    .last_lane     (advance_q.last_lane),
    .first_line    (advance_q.access.first_line),
    .flush         (advance_q.access.flush)
);
