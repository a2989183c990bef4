module fbd_window_row
  import fbd_pkg::*;
#(
    parameter int LANES = LANES_DEFAULT,
    parameter int HALO  = 2
) (
    input  logic                                clk,
    input  logic                                test_mode,
    input  logic                                shift,
    input  logic                                end_of_pass,
    input  logic                                left_border,
    input  logic [                   LANES-1:0] lane_valid,
    input  logic [           $clog2(LANES)-1:0] last_lane,
    input  logic [         LANES*LANE_BITS-1:0] word,
    output logic [(LANES+2*HALO)*LANE_BITS-1:0] cells
);

  localparam int Cells = 2 * LANES + HALO;
  localparam int Kept = LANES + HALO;
  localparam int Presented = LANES + 2 * HALO;

  logic [    Cells-1:0][LANE_BITS-1:0] cells_q;
  logic [    Cells-1:0][LANE_BITS-1:0] cells_next;
  logic [LANE_BITS-1:0]                appended   [LANES];
  logic [LANE_BITS-1:0]                word_last;
  logic                                cells_clk;

  // right border
  assign word_last = word[last_lane*LANE_BITS+:LANE_BITS];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (end_of_pass) begin
        appended[lane] = cells_q[Cells-1];
      end else if (lane_valid[lane]) begin
        appended[lane] = word[lane*LANE_BITS+:LANE_BITS];
      end else begin
        appended[lane] = word_last;
      end
    end
  end

  // shift by one word
  always_comb begin
    for (int position = 0; position < Kept; position++) begin
      cells_next[position] = cells_q[position+LANES];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      cells_next[Kept+lane] = appended[lane];
    end

    // pixel 0 sits at position HALO once shifted
    if (left_border) begin
      for (int position = 0; position < HALO; position++) begin
        cells_next[position] = cells_q[LANES+HALO];
      end
    end
  end

  fbd_clock_gate u_clock_gate_cells (
      .clk        (clk),
      .enable     (shift),
      .test_enable(test_mode),
      .gated_clk  (cells_clk)
  );

  always_ff @(posedge cells_clk) begin
    if (shift) begin
      cells_q <= cells_next;
    end
  end

  for (genvar position = 0; position < Presented; position++) begin : g_presented
    assign cells[position*LANE_BITS+:LANE_BITS] = cells_q[position];
  end

endmodule
