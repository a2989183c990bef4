module fbd_chroma_down
  import fbd_pkg::*;
  import fbd_pixel_pkg::*;
#(
    parameter int LANES    = LANES_DEFAULT,
    parameter int MAX_LINE = MAX_LINE_DEFAULT
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               test_mode,
    input  logic                               scalar_core_stall,
    input  logic                               pixel_down_issue_e,
    input  logic                               pixel_down_line_start_e,
    input  logic         [VREG_INDEX_BITS-1:0] pixel_down_vd_e,
    input  logic         [LANES*LANE_BITS-1:0] vector_pixel_rdata_a,
    input  logic         [LANES*LANE_BITS-1:0] vector_pixel_rdata_b,
    input  chroma_down_t                       host_pixel_chroma_down,
    input  logic         [LINE_WIDTH_BITS-1:0] host_pixel_line_width,
    output logic                               down_pixel_write,
    output logic         [VREG_INDEX_BITS-1:0] down_pixel_waddr,
    output logic         [LANES*LANE_BITS-1:0] down_pixel_wdata
);

  localparam int Components = 2;
  localparam int Half = DOWN_TAPS_HALF;
  localparam int Outputs = LANES / 2;
  localparam int CountBits = LINE_WIDTH_BITS + 1;
  localparam int SumBits = CHROMA_SUM_BITS;
  localparam int TapBits = $bits(host_pixel_chroma_down.c1);

  typedef logic signed [LANE_BITS-1:0] sample_t;

  logic                                             advance;
  logic                                             issue;
  logic                                             issue_clk;
  logic                                             multiply;
  logic                                             product_clk;

  // line position
  logic         [       CountBits-1:0]              remaining_q;
  logic         [       CountBits-1:0]              remaining;
  logic         [ LINE_WIDTH_BITS-1:0]              line_width;

  // filter state per component: the newest word, the word before it and the
  // last samples of the word before that
  sample_t      [           LANES-1:0]              incoming         [Components];
  sample_t      [           LANES-1:0]              replicated       [Components];
  sample_t      [      Components-1:0][  LANES-1:0] current_q;
  sample_t      [      Components-1:0][  LANES-1:0] previous_q;
  sample_t      [      Components-1:0][   Half-1:0] tail_q;
  chroma_down_t                                     coefficients_q;
  chroma_sum_t                                      correction;
  chroma_sum_t                                      correction_q;
  logic         [CHROMA_COEF_BITS-1:0]              tap_coefficient  [    Half:1];

  // stages
  logic                                             multiply_valid_q;
  logic                                             sum_valid_q;
  logic         [ VREG_INDEX_BITS-1:0]              multiply_vd_q;
  logic         [ VREG_INDEX_BITS-1:0]              sum_vd_q;
  logic         [                 2:0]              shift_q;
  carry_pair_t  [      Components-1:0][Outputs-1:0] product_next;
  carry_pair_t  [      Components-1:0][Outputs-1:0] product_q;

  assign advance = !scalar_core_stall;
  assign issue   = pixel_down_issue_e && advance;

  // valid lanes of the incoming word
  always_comb begin
    if (host_pixel_line_width > LINE_WIDTH_BITS'(MAX_LINE)) begin
      line_width = LINE_WIDTH_BITS'(MAX_LINE);
    end else if (host_pixel_line_width == '0) begin
      line_width = LINE_WIDTH_BITS'(1);
    end else begin
      line_width = host_pixel_line_width;
    end
  end

  assign remaining = pixel_down_line_start_e ? CountBits'(line_width) : remaining_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_q <= '0;
    end else if (issue) begin
      remaining_q <= (remaining > CountBits'(LANES)) ? remaining - CountBits'(LANES) : '0;
    end
  end

  // right edge replication
  for (genvar component = 0; component < Components; component++) begin : g_edge
    sample_t edge_sample;

    assign incoming[component] = (component == 0) ? vector_pixel_rdata_a : vector_pixel_rdata_b;

    always_comb begin
      edge_sample = current_q[component][LANES-1];
      for (int lane = 0; lane < LANES; lane++) begin
        if (remaining == CountBits'(lane + 1)) begin
          edge_sample = incoming[component][lane];
        end
      end
    end

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign replicated[component][lane] = (remaining > CountBits'(lane)) ?
          incoming[component][lane] : edge_sample;
    end

  end

  // issue group
  fbd_clock_gate u_clock_gate_issue (
      .clk        (clk),
      .enable     (issue),
      .test_enable(test_mode),
      .gated_clk  (issue_clk)
  );

  // left edge replication at line start
  always_ff @(posedge issue_clk) begin
    if (issue) begin
      for (int component = 0; component < Components; component++) begin
        current_q[component] <= replicated[component];
        if (pixel_down_line_start_e) begin
          previous_q[component] <= {LANES{replicated[component][0]}};
          tail_q[component] <= {Half{replicated[component][0]}};
        end else begin
          previous_q[component] <= current_q[component];
          tail_q[component] <= previous_q[component][LANES-1-:Half];
        end
      end
    end
  end

  // The rounding value R and the constants that complete the product rows depend on the
  // coefficients and the shift alone, so they are summed ahead of the issue register. Each pair
  // coefficient has rows for both of its samples.
  always_comb begin
    correction = (host_pixel_chroma_down.shift == '0) ? '0 :
        SumBits'(1) << (host_pixel_chroma_down.shift - 3'd1);
    correction += product_correction(
        CHROMA_COEF_BITS'(host_pixel_chroma_down.c0), $bits(host_pixel_chroma_down.c0)
    );
    correction += 2 * product_correction(
        CHROMA_COEF_BITS'(host_pixel_chroma_down.c1), $bits(host_pixel_chroma_down.c1)
    );
    correction += 2 * product_correction(
        CHROMA_COEF_BITS'(host_pixel_chroma_down.c2), $bits(host_pixel_chroma_down.c2)
    );
    correction += 2 * product_correction(
        CHROMA_COEF_BITS'(host_pixel_chroma_down.c3), $bits(host_pixel_chroma_down.c3)
    );
  end

  always_ff @(posedge issue_clk) begin
    if (issue) begin
      coefficients_q <= host_pixel_chroma_down;
      correction_q   <= correction;
      multiply_vd_q  <= pixel_down_vd_e;
    end
  end

  // stage valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      multiply_valid_q <= 1'b0;
      sum_valid_q <= 1'b0;
    end else if (advance) begin
      multiply_valid_q <= issue;
      sum_valid_q <= multiply_valid_q;
    end
  end

  // symmetric taps around the even samples of the previous word
  assign tap_coefficient[1] = CHROMA_COEF_BITS'(coefficients_q.c1);
  assign tap_coefficient[2] = CHROMA_COEF_BITS'(coefficients_q.c2);
  assign tap_coefficient[3] = CHROMA_COEF_BITS'(coefficients_q.c3);

  for (genvar component = 0; component < Components; component++) begin : g_filter
    sample_t [LANES+2*Half-1:0] line;

    assign line = {current_q[component][Half-1:0], previous_q[component], tail_q[component]};

    for (genvar output_index = 0; output_index < Outputs; output_index++) begin : g_output
      localparam int Centre = 2 * output_index + Half;

      product_rows_t centre_rows;
      product_rows_t left_rows   [Half:1];
      product_rows_t right_rows  [Half:1];
      chroma_rows_t  rows;

      // Each tap term is written out for both samples rather than for their pre-added pair, so
      // that no carry chain comes ahead of the rows. The products and the correction are one
      // sum of rows, kept in carry-save form.
      assign centre_rows = product_rows(
          coefficients_q.c0, $bits(coefficients_q.c0), CHROMA_SAMPLE_BITS'(line[Centre])
      );

      for (genvar tap = 1; tap <= Half; tap++) begin : g_tap
        assign left_rows[tap] = product_rows(
            tap_coefficient[tap], TapBits, CHROMA_SAMPLE_BITS'(line[Centre-tap])
        );
        assign right_rows[tap] = product_rows(
            tap_coefficient[tap], TapBits, CHROMA_SAMPLE_BITS'(line[Centre+tap])
        );
      end

      always_comb begin
        rows = '0;
        rows[CHROMA_COEF_BITS-1:0] = centre_rows;
        for (int tap = 1; tap <= Half; tap++) begin
          rows[CHROMA_COEF_BITS+2*TapBits*(tap-1)+:TapBits] = left_rows[tap][TapBits-1:0];
          rows[CHROMA_COEF_BITS+2*TapBits*(tap-1)+TapBits+:TapBits] = right_rows[tap][TapBits-1:0];
        end
        rows[CHROMA_COEF_BITS+2*TapBits*Half] = correction_q;
      end

      assign product_next[component][output_index] = carry_pair(reduce_rows(rows));
    end
  end

  // product group
  assign multiply = advance && multiply_valid_q;

  fbd_clock_gate u_clock_gate_product (
      .clk        (clk),
      .enable     (multiply),
      .test_enable(test_mode),
      .gated_clk  (product_clk)
  );

  always_ff @(posedge product_clk) begin
    if (multiply) begin
      product_q <= product_next;
      sum_vd_q  <= multiply_vd_q;
      shift_q   <= coefficients_q.shift;
    end
  end

  // sum, round, shift and saturate; Cb and Cr of one pixel sit in adjacent lanes
  for (genvar output_index = 0; output_index < Outputs; output_index++) begin : g_sum
    for (genvar component = 0; component < Components; component++) begin : g_component
      logic signed [SumBits-1:0] total;
      logic signed [SumBits-1:0] shifted;
      logic                      overflow;

      assign total = prefix_sum(product_q[component][output_index]);
      assign shifted = total >>> shift_q;
      assign overflow = shifted[SumBits-1:LANE_BITS-1] != '0 &&
          shifted[SumBits-1:LANE_BITS-1] != '1;

      always_comb begin
        if (overflow && !shifted[SumBits-1]) begin
          down_pixel_wdata[(2*output_index+component)*LANE_BITS+:LANE_BITS] = 16'h7fff;
        end else if (overflow) begin
          down_pixel_wdata[(2*output_index+component)*LANE_BITS+:LANE_BITS] = 16'h8000;
        end else begin
          down_pixel_wdata[(2*output_index+component)*LANE_BITS+:LANE_BITS] =
              shifted[LANE_BITS-1:0];
        end
      end
    end
  end

  assign down_pixel_write = advance && sum_valid_q;
  assign down_pixel_waddr = sum_vd_q;

endmodule
