module fbd_chroma_up
  import fbd_pkg::*;
  import fbd_pixel_pkg::*;
#(
    parameter int LANES    = LANES_DEFAULT,
    parameter int MAX_LINE = MAX_LINE_DEFAULT
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             test_mode,
    input  logic                             scalar_core_stall,
    input  logic                             pixel_up_issue_e,
    input  logic                             pixel_up_line_start_e,
    input  logic                             pixel_up_component_e,
    input  logic       [VREG_INDEX_BITS-1:0] pixel_up_vd_e,
    input  logic       [LANES*LANE_BITS-1:0] vector_pixel_rdata_a,
    input  chroma_up_t                       host_pixel_chroma_up,
    input  logic       [LINE_WIDTH_BITS-1:0] host_pixel_line_width,
    output logic                             up_pixel_write,
    output logic       [VREG_INDEX_BITS-1:0] up_pixel_waddr,
    output logic       [LANES*LANE_BITS-1:0] up_pixel_wdata
);

  localparam int Components = 2;
  localparam int Samples = LANES / 2;
  localparam int CountBits = LINE_WIDTH_BITS + 1;
  localparam int SumBits = CHROMA_SUM_BITS;

  typedef logic signed [LANE_BITS-1:0] sample_t;

  logic                              advance;
  logic                              issue;
  logic                              issue_clk;
  logic                              multiply;
  logic                              product_clk;
  logic        [LINE_WIDTH_BITS-1:0] line_width;

  // line position and filter state per component
  logic        [      CountBits-1:0] remaining_q          [Components];
  logic        [      CountBits-1:0] remaining;
  sample_t     [        Samples-1:0] incoming;
  sample_t     [        Samples-1:0] replicated;
  sample_t                           edge_sample;
  sample_t     [        Samples-1:0] current              [Components];
  sample_t     [        Samples-1:0] previous             [Components];
  sample_t                           tail                 [Components];
  chroma_up_t                        coefficients_q;
  chroma_sum_t                       correction;
  chroma_sum_t                       correction_q;
  sample_t     [        Samples+2:0] line;

  // stages
  logic                              multiply_valid_q;
  logic                              sum_valid_q;
  logic                              multiply_component_q;
  logic        [VREG_INDEX_BITS-1:0] multiply_vd_q;
  logic        [VREG_INDEX_BITS-1:0] sum_vd_q;
  logic        [                3:0] shift_q;
  sample_t     [        Samples-1:0] even_next;
  carry_pair_t [        Samples-1:0] product_next;
  sample_t     [        Samples-1:0] even_q;
  carry_pair_t [        Samples-1:0] product_q;

  assign advance = !scalar_core_stall;
  assign issue   = pixel_up_issue_e && advance;

  // samples of one component, sample j co-sited with pixel 2j
  for (genvar sample = 0; sample < Samples; sample ++) begin : g_incoming
    assign incoming[sample] = vector_pixel_rdata_a[(2*sample+pixel_up_component_e)*LANE_BITS+:LANE_BITS];
  end

  always_comb begin
    if (host_pixel_line_width > LINE_WIDTH_BITS'(MAX_LINE)) begin
      line_width = LINE_WIDTH_BITS'(MAX_LINE);
    end else if (host_pixel_line_width == '0) begin
      line_width = LINE_WIDTH_BITS'(1);
    end else begin
      line_width = host_pixel_line_width;
    end
  end

  assign remaining = pixel_up_line_start_e ? CountBits'(line_width) :
      remaining_q[pixel_up_component_e];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_q <= '{default: '0};
    end else if (issue) begin
      remaining_q[pixel_up_component_e] <= (remaining > CountBits'(LANES)) ?
          remaining - CountBits'(LANES) : '0;
    end
  end

  // right edge: samples at or past the line width repeat the last sample
  always_comb begin
    edge_sample = current[pixel_up_component_e][Samples-1];
    for (int sample = 0; sample < Samples; sample ++) begin
      if (remaining > CountBits'(2 * sample)) begin
        edge_sample = incoming[sample];
      end
    end
  end

  for (genvar sample = 0; sample < Samples; sample ++) begin : g_replicate
    assign replicated[sample] = (remaining > CountBits'(2 * sample)) ? incoming[sample] : edge_sample;
  end

  // filter state, one gated group per component
  for (genvar component = 0; component < Components; component++) begin : g_component
    logic                  component_issue;
    logic                  filter_clk;
    sample_t [Samples-1:0] current_q;
    sample_t [Samples-1:0] previous_q;
    sample_t               tail_q;

    assign component_issue = issue && (pixel_up_component_e == 1'(component));

    fbd_clock_gate u_clock_gate_filter (
        .clk        (clk),
        .enable     (component_issue),
        .test_enable(test_mode),
        .gated_clk  (filter_clk)
    );

    always_ff @(posedge filter_clk) begin
      if (component_issue) begin
        current_q <= replicated;
        if (pixel_up_line_start_e) begin
          previous_q <= {Samples{replicated[0]}};
          tail_q <= replicated[0];
        end else begin
          previous_q <= current_q;
          tail_q <= previous_q[Samples-1];
        end
      end
    end

    assign current[component]  = current_q;
    assign previous[component] = previous_q;
    assign tail[component]     = tail_q;
  end

  // issue group
  fbd_clock_gate u_clock_gate_issue (
      .clk        (clk),
      .enable     (issue),
      .test_enable(test_mode),
      .gated_clk  (issue_clk)
  );

  // The rounding value R and the constants that complete the product rows depend on the
  // coefficients and the shift alone, so they are summed ahead of the issue register. Each
  // coefficient has rows for two samples.
  always_comb begin
    correction = (host_pixel_chroma_up.shift == '0) ? '0 :
        SumBits'(1) << (host_pixel_chroma_up.shift - 4'd1);
    correction += 2 * product_correction(host_pixel_chroma_up.u0, $bits(host_pixel_chroma_up.u0));
    correction += 2 * product_correction(host_pixel_chroma_up.u1, $bits(host_pixel_chroma_up.u1));
  end

  always_ff @(posedge issue_clk) begin
    if (issue) begin
      coefficients_q <= host_pixel_chroma_up;
      correction_q <= correction;
      multiply_component_q <= pixel_up_component_e;
      multiply_vd_q <= pixel_up_vd_e;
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

  // even pixels take the co-sited sample, odd pixels the four-tap interpolation
  assign line = {
    current[multiply_component_q][1:0], previous[multiply_component_q], tail[multiply_component_q]
  };

  for (genvar sample = 0; sample < Samples; sample ++) begin : g_multiply
    chroma_rows_t rows;

    // Each term is written out for both samples rather than for their pre-added pair, so that no
    // carry chain comes ahead of the rows. The products and the correction are one sum of rows,
    // kept in carry-save form.
    assign rows = {
      ((CHROMA_ROWS - 4 * CHROMA_COEF_BITS - 1) * SumBits)'(0),
      correction_q,
      product_rows(
          coefficients_q.u1, $bits(coefficients_q.u1), CHROMA_SAMPLE_BITS'(line[sample+3])
      ),
      product_rows(coefficients_q.u1, $bits(coefficients_q.u1), CHROMA_SAMPLE_BITS'(line[sample])),
      product_rows(
          coefficients_q.u0, $bits(coefficients_q.u0), CHROMA_SAMPLE_BITS'(line[sample+2])
      ),
      product_rows(coefficients_q.u0, $bits(coefficients_q.u0), CHROMA_SAMPLE_BITS'(line[sample+1]))
    };

    assign even_next[sample] = line[sample+1];
    assign product_next[sample] = carry_pair(reduce_rows(rows));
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
      even_q <= even_next;
      product_q <= product_next;
      sum_vd_q <= multiply_vd_q;
      shift_q <= coefficients_q.shift;
    end
  end

  // sum, round, shift and clamp
  for (genvar sample = 0; sample < Samples; sample ++) begin : g_sum
    logic signed [SumBits-1:0] total;
    logic signed [SumBits-1:0] shifted;
    logic                      overflow;

    assign total = prefix_sum(product_q[sample]);
    assign shifted = total >>> shift_q;
    assign overflow = shifted[SumBits-1:LANE_BITS-1] != '0 && shifted[SumBits-1:LANE_BITS-1] != '1;
    assign up_pixel_wdata[2*sample*LANE_BITS+:LANE_BITS] = even_q[sample];

    always_comb begin
      if (overflow && !shifted[SumBits-1]) begin
        up_pixel_wdata[(2*sample+1)*LANE_BITS+:LANE_BITS] = 16'h7fff;
      end else if (overflow) begin
        up_pixel_wdata[(2*sample+1)*LANE_BITS+:LANE_BITS] = 16'h8000;
      end else begin
        up_pixel_wdata[(2*sample+1)*LANE_BITS+:LANE_BITS] = shifted[LANE_BITS-1:0];
      end
    end
  end

  assign up_pixel_write = advance && sum_valid_q;
  assign up_pixel_waddr = sum_vd_q;

endmodule
