package fbd_pixel_pkg;

  import fbd_pkg::*;

  // gamma tables
  localparam int unsigned GAMMA_COPIES = 16;
  localparam int unsigned GAMMA_TABLES = 4;
  localparam int unsigned GAMMA_SEGMENTS = 128;
  localparam int unsigned GAMMA_SEGMENT_BITS = $clog2(GAMMA_SEGMENTS);
  localparam int unsigned GAMMA_TABLE_BITS = $clog2(GAMMA_TABLES);
  localparam int unsigned GAMMA_ADDR_BITS = GAMMA_TABLE_BITS + GAMMA_SEGMENT_BITS;
  localparam int unsigned GAMMA_ROW_BITS = 32;
  localparam int unsigned GAMMA_FRACTION_BITS = 12;
  localparam int unsigned GAMMA_HOST_ADDR_BITS = 10;

  // chroma filters
  localparam int unsigned DOWN_TAPS_HALF = 3;
  localparam int unsigned LINE_WIDTH_BITS = 14;
  localparam int unsigned CHROMA_SUM_BITS = LANE_BITS + 12;
  localparam int unsigned CHROMA_COEF_BITS = 8;
  localparam int unsigned CHROMA_SAMPLE_BITS = LANE_BITS + 1;
  localparam int unsigned CHROMA_ROWS = 64;
  localparam int unsigned CHROMA_TREE_LEVELS = 10;

  // rows left before each level of the carry-save tree
  localparam int unsigned CHROMA_TREE_COUNTS[CHROMA_TREE_LEVELS] = '{
      64, 43, 29, 20, 14, 10, 7, 5, 4, 3
  };

  typedef logic [CHROMA_SUM_BITS-1:0] chroma_sum_t;
  typedef chroma_sum_t [CHROMA_COEF_BITS-1:0] product_rows_t;
  typedef chroma_sum_t [CHROMA_ROWS-1:0] chroma_rows_t;

  typedef struct packed {
    chroma_sum_t sum;
    chroma_sum_t carry;
  } carry_save_t;

  // a carry-save pair as the bits where both are set and where one is
  typedef struct packed {
    chroma_sum_t generate_bits;
    chroma_sum_t propagate_bits;
  } carry_pair_t;

  // table row: slope in the high half, base in the low half
  typedef struct packed {
    logic signed [LANE_BITS-1:0] slope;
    logic [LANE_BITS-1:0] base;
  } gamma_row_t;

  // CHROMA_DOWN register
  typedef struct packed {
    logic [2:0] shift;
    logic signed [6:0] c3;
    logic signed [6:0] c2;
    logic signed [6:0] c1;
    logic signed [7:0] c0;
  } chroma_down_t;

  // CHROMA_UP register
  typedef struct packed {
    logic [3:0] shift;
    logic signed [7:0] u1;
    logic signed [7:0] u0;
  } chroma_up_t;

  // 3:2 compressor
  function automatic carry_save_t compress(input chroma_sum_t first, input chroma_sum_t second,
                                           input chroma_sum_t third);
    carry_save_t result;

    result.sum   = first ^ second ^ third;
    result.carry = ((first & second) | (first & third) | (second & third)) << 1;
    return result;
  endfunction

  // One row per coefficient bit of a signed coefficient of the given width times a signed sample.
  // Each row has the sign bit of its sample term inverted instead of being sign extended, and the
  // top row subtracts, so the rows add up to the product less product_correction.
  function automatic product_rows_t product_rows(input logic [CHROMA_COEF_BITS-1:0] coefficient,
                                                 input int coefficient_bits,
                                                 input logic [CHROMA_SAMPLE_BITS-1:0] sample);
    logic [CHROMA_SAMPLE_BITS-1:0] added;
    logic [CHROMA_SAMPLE_BITS-1:0] subtracted;
    product_rows_t                 rows;

    added = {!sample[CHROMA_SAMPLE_BITS-1], sample[CHROMA_SAMPLE_BITS-2:0]};
    subtracted = {sample[CHROMA_SAMPLE_BITS-1], ~sample[CHROMA_SAMPLE_BITS-2:0]};
    rows = '0;
    for (int index = 0; index < CHROMA_COEF_BITS; index++) begin
      if (index < coefficient_bits - 1) begin
        rows[index] = CHROMA_SUM_BITS'(added & {CHROMA_SAMPLE_BITS{coefficient[index]}}) << index;
      end else if (index == coefficient_bits - 1) begin
        rows[index] = CHROMA_SUM_BITS'(subtracted & {CHROMA_SAMPLE_BITS{coefficient[index]}})
            << index;
      end
    end
    return rows;
  endfunction

  // the constant that completes product_rows, which depends on the coefficient alone
  function automatic chroma_sum_t product_correction(
      input logic [CHROMA_COEF_BITS-1:0] coefficient, input int coefficient_bits);
    logic [CHROMA_COEF_BITS-1:0] unsigned_value;

    unsigned_value = coefficient & CHROMA_COEF_BITS'((1 << coefficient_bits) - 1);
    return (CHROMA_SUM_BITS'(coefficient[coefficient_bits-1]) << (coefficient_bits - 1)) -
        (CHROMA_SUM_BITS'(unsigned_value) << (CHROMA_SAMPLE_BITS - 1));
  endfunction

  // Rows reduced to a carry-save pair by levels of 3:2 compressors. Each level takes the rows in
  // groups of three from the bottom and moves the rows left over behind the new pairs.
  function automatic carry_save_t reduce_rows(input chroma_rows_t rows);
    chroma_rows_t level_rows;
    carry_save_t  partial;
    int           groups;

    level_rows = rows;
    for (int level = 0; level < CHROMA_TREE_LEVELS; level++) begin
      groups = CHROMA_TREE_COUNTS[level] / 3;
      for (int group = 0; group < CHROMA_ROWS / 3; group++) begin
        if (group < groups) begin
          partial = compress(level_rows[3*group], level_rows[3*group+1], level_rows[3*group+2]);
          level_rows[2*group] = partial.sum;
          level_rows[2*group+1] = partial.carry;
        end
      end
      for (int index = 0; index < CHROMA_ROWS; index++) begin
        if (index >= 3 * groups && index < CHROMA_TREE_COUNTS[level]) begin
          level_rows[index-groups] = level_rows[index];
        end
      end
    end
    return {level_rows[0], level_rows[1]};
  endfunction

  function automatic carry_pair_t carry_pair(input carry_save_t operands);
    carry_pair_t result;

    result.generate_bits  = operands.sum & operands.carry;
    result.propagate_bits = operands.sum ^ operands.carry;
    return result;
  endfunction

  // The chroma sums are registered as generate and propagate bits and resolved by this
  // parallel-prefix carry network. Synthesis would turn a sum of two registered operands back
  // into a ripple of full adders, which does not fit ahead of the shift, the clamp and the
  // vector register write.
  function automatic chroma_sum_t prefix_sum(input carry_pair_t operands);
    chroma_sum_t group_propagate;
    chroma_sum_t group_generate;

    group_propagate = operands.propagate_bits;
    group_generate  = operands.generate_bits;

    for (int level = 0; level < $clog2(CHROMA_SUM_BITS); level++) begin
      for (int index = CHROMA_SUM_BITS - 1; index >= (1 << level); index--) begin
        group_generate[index] = group_generate[index]
            | (group_propagate[index] & group_generate[index-(1<<level)]);
        group_propagate[index] = group_propagate[index] & group_propagate[index-(1<<level)];
      end
    end

    return operands.propagate_bits ^ {group_generate[CHROMA_SUM_BITS-2:0], 1'b0};
  endfunction

endpackage
