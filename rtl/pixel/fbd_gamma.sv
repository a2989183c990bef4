module fbd_gamma
  import fbd_pkg::*;
  import fbd_pixel_pkg::*;
#(
    parameter int LANES = LANES_DEFAULT
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             test_mode,
    input  logic                                             scalar_core_stall,
    input  logic                                             pixel_gamma_issue_e,
    input  logic [GAMMA_TABLE_BITS-1:0]                      pixel_gamma_table_e,
    input  logic [ VREG_INDEX_BITS-1:0]                      pixel_gamma_vd_e,
    input  logic [ LANES*LANE_BITS-1:0]                      vector_pixel_rdata_a,
    input  logic                                             tables_gamma_active_bank,
    output logic                                             gamma_tables_read,
    output logic                                             gamma_tables_read_bank,
    output logic [    GAMMA_COPIES-1:0][GAMMA_ADDR_BITS-1:0] gamma_tables_read_address,
    output logic                                             gamma_tables_capture_bank,
    input  logic [    GAMMA_COPIES-1:0][ GAMMA_ROW_BITS-1:0] tables_gamma_read_data,
    input  logic [    GAMMA_TABLES-1:0][      LANE_BITS-1:0] tables_gamma_zero,
    output logic                                             gamma_pixel_write,
    output logic [ VREG_INDEX_BITS-1:0]                      gamma_pixel_waddr,
    output logic [ LANES*LANE_BITS-1:0]                      gamma_pixel_wdata,
    output logic                                             gamma_pixel_busy
);

  localparam int Halves = LANES / GAMMA_COPIES;
  localparam int Entries = 2;
  localparam int Stages = L_GAMMA - 1;
  localparam int MultiplyStage = 3;
  localparam int AddStage = 4;
  localparam int WriteStage = 5;

  typedef struct packed {
    logic [GAMMA_FRACTION_BITS-1:0] fraction;
    logic                           zero;
  } gamma_point_t;

  typedef struct packed {
    logic signed [LANE_BITS-1:0] term;
    logic                        round;
    logic [LANE_BITS-1:0]        base;
    logic                        zero;
  } gamma_product_t;

  logic                                                                         advance;
  logic                                                                         gamma_issue;

  // issue
  logic           [           LANES-1:0][      LANE_BITS-1:0]                   operand_q;
  logic                                                                         entry_next_q;
  logic                                                                         busy_q;
  logic                                                                         read_bank_q;
  logic           [GAMMA_TABLE_BITS-1:0]                                        read_table_q;
  logic                                                                         read_entry_q;
  logic                                                                         issue_clk;

  // table reads, which run whether or not the core is stalled
  logic           [          Halves-1:0]                                        read_half_q;
  logic           [          Halves-1:0]                                        capture_half_q;
  logic                                                                         capture_entry_q;
  logic                                                                         capture_bank_q;
  gamma_point_t   [    GAMMA_COPIES-1:0]                                        read_point;
  gamma_point_t   [         Entries-1:0][         Halves-1:0][GAMMA_COPIES-1:0] hold_point;
  gamma_row_t     [         Entries-1:0][         Halves-1:0][GAMMA_COPIES-1:0] hold_row;
  logic           [         Entries-1:0][      LANE_BITS-1:0]                   hold_zero;
  logic           [         Entries-1:0][         Halves-1:0]                   point_enable;
  logic           [         Entries-1:0][         Halves-1:0]                   point_clk;
  logic           [         Entries-1:0][         Halves-1:0]                   row_enable;
  logic           [         Entries-1:0][         Halves-1:0]                   row_clk;

  // issue-cycle stages
  logic           [            Stages:1]                                        stage_valid_q;
  logic           [            Stages:1]                                        stage_entry_q;
  logic           [            Stages:1][VREG_INDEX_BITS-1:0]                   stage_vd_q;

  // multiply and add
  logic                                                                         multiply;
  logic                                                                         multiply_half;
  logic           [         Entries-1:0][         Halves-1:0]                   multiply_select;
  logic           [         Entries-1:0][         Halves-1:0]                   multiply_select_q;
  logic                                                                         product_clk;
  logic                                                                         add;
  logic                                                                         result_clk;
  gamma_product_t [    GAMMA_COPIES-1:0]                                        product_next;
  gamma_product_t [    GAMMA_COPIES-1:0]                                        product_q;
  logic           [       LANE_BITS-1:0]                                        zero_value;
  logic           [       LANE_BITS-1:0]                                        zero_value_q;
  logic           [    GAMMA_COPIES-1:0][      LANE_BITS-1:0]                   sum;
  logic           [    GAMMA_COPIES-1:0][      LANE_BITS-1:0]                   result_low_q;

  assign advance = !scalar_core_stall;
  assign gamma_issue = pixel_gamma_issue_e && advance;

  // issue
  fbd_clock_gate u_clock_gate_issue (
      .clk        (clk),
      .enable     (gamma_issue),
      .test_enable(test_mode),
      .gated_clk  (issue_clk)
  );

  always_ff @(posedge issue_clk) begin
    if (gamma_issue) begin
      operand_q <= vector_pixel_rdata_a;
      read_bank_q <= tables_gamma_active_bank;
      read_table_q <= pixel_gamma_table_e;
      read_entry_q <= entry_next_q;
    end
  end

  // the slot stays busy until the next bundle issues
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_next_q <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      if (gamma_issue) begin
        entry_next_q <= !entry_next_q;
      end
      if (advance) begin
        busy_q <= gamma_issue;
      end
    end
  end

  assign gamma_pixel_busy = busy_q;

  // read sequence
  // Both halves are read in the two cycles after issue even while the core is
  // stalled, so a swap never leaves an old-bank read waiting on back-pressure.
  // The two hold entries keep a stalled gamma's rows while the next one reads.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_half_q <= '0;
      capture_half_q <= '0;
    end else begin
      read_half_q <= Halves'({read_half_q, gamma_issue});
      capture_half_q <= read_half_q;
    end
  end

  always_ff @(posedge clk) begin
    if (|read_half_q) begin
      capture_entry_q <= read_entry_q;
      capture_bank_q  <= read_bank_q;
    end
  end

  assign gamma_tables_read = |read_half_q;
  assign gamma_tables_read_bank = read_bank_q;
  assign gamma_tables_capture_bank = capture_bank_q;

  // segment index and fraction
  // Every lane is normalised before the half is picked, to keep the read half
  // select off the leading-one search.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_index
    logic         [         LANE_BITS-1:0] value;
    logic         [                   3:0] position;
    logic         [         LANE_BITS-1:0] normalised;
    logic         [GAMMA_SEGMENT_BITS-1:0] segment;
    gamma_point_t                          point;

    assign value = operand_q[lane];

    always_comb begin
      position = '0;
      for (int bit_index = 0; bit_index < LANE_BITS; bit_index++) begin
        if (value[bit_index]) begin
          position = 4'(bit_index);
        end
      end
    end

    assign normalised = value << (4'd15 - position);
    assign segment = {position, normalised[14:12]};
    assign point = '{fraction: normalised[GAMMA_FRACTION_BITS-1:0], zero: !normalised[15]};
  end

  for (genvar copy = 0; copy < GAMMA_COPIES; copy++) begin : g_read
    logic [GAMMA_SEGMENT_BITS-1:0] segment;

    if (Halves > 1) begin : g_two_halves
      assign segment = read_half_q[Halves-1] ? g_index[copy+GAMMA_COPIES].segment : g_index[copy].segment;
      assign read_point[copy] = read_half_q[Halves-1] ? g_index[copy+GAMMA_COPIES].point : g_index[copy].point;
    end else begin : g_one_half
      assign segment = g_index[copy].segment;
      assign read_point[copy] = g_index[copy].point;
    end

    assign gamma_tables_read_address[copy] = {read_table_q, segment};
  end

  // hold registers, one gated group per entry and half
  for (genvar entry = 0; entry < Entries; entry++) begin : g_hold_entry
    for (genvar half = 0; half < Halves; half++) begin : g_hold_half
      gamma_point_t [GAMMA_COPIES-1:0] point_q;
      gamma_row_t   [GAMMA_COPIES-1:0] row_q;

      assign point_enable[entry][half] = read_half_q[half] && (read_entry_q == 1'(entry));
      assign row_enable[entry][half]   = capture_half_q[half] && (capture_entry_q == 1'(entry));

      fbd_clock_gate u_clock_gate_hold_point (
          .clk        (clk),
          .enable     (point_enable[entry][half]),
          .test_enable(test_mode),
          .gated_clk  (point_clk[entry][half])
      );

      fbd_clock_gate u_clock_gate_hold_row (
          .clk        (clk),
          .enable     (row_enable[entry][half]),
          .test_enable(test_mode),
          .gated_clk  (row_clk[entry][half])
      );

      always_ff @(posedge point_clk[entry][half]) begin
        if (point_enable[entry][half]) begin
          point_q <= read_point;
        end
      end

      always_ff @(posedge row_clk[entry][half]) begin
        if (row_enable[entry][half]) begin
          row_q <= tables_gamma_read_data;
        end
      end

      assign hold_point[entry][half] = point_q;
      assign hold_row[entry][half]   = row_q;

      // the zero value is taken with the first half
      if (half == 0) begin : g_zero
        logic [LANE_BITS-1:0] zero_q;

        always_ff @(posedge point_clk[entry][half]) begin
          if (point_enable[entry][half]) begin
            zero_q <= tables_gamma_zero[read_table_q];
          end
        end

        assign hold_zero[entry] = zero_q;
      end
    end
  end

  // issue-cycle stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else if (advance) begin
      stage_valid_q <= {stage_valid_q[Stages-1:1], gamma_issue};
    end
  end

  always_ff @(posedge clk) begin
    if (gamma_issue) begin
      stage_entry_q[1] <= entry_next_q;
      stage_vd_q[1] <= pixel_gamma_vd_e;
    end
    for (int stage = 1; stage < Stages; stage++) begin
      if (advance && stage_valid_q[stage]) begin
        stage_entry_q[stage+1] <= stage_entry_q[stage];
        stage_vd_q[stage+1] <= stage_vd_q[stage];
      end
    end
  end

  // slope multiply, lanes of the low half first
  assign multiply_half = (Halves > 1) && stage_valid_q[AddStage];
  assign multiply = advance && (stage_valid_q[MultiplyStage] || multiply_half);

  // The hold entry and half of the next multiply are decoded from the stages
  // behind it and registered, to keep the stage valids off the multiplier path.
  for (genvar entry = 0; entry < Entries; entry++) begin : g_select_entry
    for (genvar half = 0; half < Halves; half++) begin : g_select_half
      if (half == 0) begin : g_low
        assign multiply_select[entry][half] = stage_valid_q[MultiplyStage-1] &&
            !((Halves > 1) && stage_valid_q[MultiplyStage]) &&
            (stage_entry_q[MultiplyStage-1] == 1'(entry));
      end else begin : g_high
        assign multiply_select[entry][half] = stage_valid_q[MultiplyStage] &&
            (stage_entry_q[MultiplyStage] == 1'(entry));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      multiply_select_q <= '0;
    end else if (advance) begin
      multiply_select_q <= multiply_select;
    end
  end

  for (genvar copy = 0; copy < GAMMA_COPIES; copy++) begin : g_multiply
    gamma_point_t                                     point;
    gamma_row_t                                       row;
    logic signed  [            GAMMA_FRACTION_BITS:0] fraction;
    logic signed  [LANE_BITS+GAMMA_FRACTION_BITS-1:0] product;

    always_comb begin
      point = '0;
      row   = '0;
      for (int entry = 0; entry < Entries; entry++) begin
        for (int half = 0; half < Halves; half++) begin
          if (multiply_select_q[entry][half]) begin
            point = point | hold_point[entry][half][copy];
            row   = row | hold_row[entry][half][copy];
          end
        end
      end
    end

    assign fraction = {1'b0, point.fraction};

    // the fraction is below 2^12, so the product fits in 28 bits
    assign product = (LANE_BITS + GAMMA_FRACTION_BITS)'(row.slope) *
        (LANE_BITS + GAMMA_FRACTION_BITS)'(fraction);

    assign product_next[copy] = '{
            term: product[LANE_BITS+GAMMA_FRACTION_BITS-1:GAMMA_FRACTION_BITS],
            round: product[GAMMA_FRACTION_BITS-1],
            base: row.base,
            zero: point.zero
        };
  end

  fbd_clock_gate u_clock_gate_product (
      .clk        (clk),
      .enable     (multiply),
      .test_enable(test_mode),
      .gated_clk  (product_clk)
  );

  always_comb begin
    zero_value = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (|multiply_select_q[entry]) begin
        zero_value = zero_value | hold_zero[entry];
      end
    end
  end

  always_ff @(posedge product_clk) begin
    if (multiply) begin
      product_q <= product_next;
      zero_value_q <= zero_value;
    end
  end

  // rounded add and clamp
  for (genvar copy = 0; copy < GAMMA_COPIES; copy++) begin : g_add
    logic signed [LANE_BITS+1:0] total;

    assign total = $signed(
        {2'b00, product_q[copy].base}
    ) + (LANE_BITS + 2)'(product_q[copy].term) + $signed(
        {{(LANE_BITS + 1) {1'b0}}, product_q[copy].round}
    );

    always_comb begin
      if (product_q[copy].zero) begin
        sum[copy] = zero_value_q;
      end else if (total < 0) begin
        sum[copy] = '0;
      end else if (total[LANE_BITS]) begin
        sum[copy] = '1;
      end else begin
        sum[copy] = total[LANE_BITS-1:0];
      end
    end
  end

  assign add = advance && stage_valid_q[AddStage];

  fbd_clock_gate u_clock_gate_result (
      .clk        (clk),
      .enable     (add),
      .test_enable(test_mode),
      .gated_clk  (result_clk)
  );

  always_ff @(posedge result_clk) begin
    if (add) begin
      result_low_q <= sum;
    end
  end

  // write port P
  assign gamma_pixel_write = advance && stage_valid_q[WriteStage];
  assign gamma_pixel_waddr = stage_vd_q[WriteStage];

  if (Halves > 1) begin : g_two_halves
    assign gamma_pixel_wdata = {sum, result_low_q};
  end else begin : g_one_half
    assign gamma_pixel_wdata = result_low_q;
  end

endmodule
