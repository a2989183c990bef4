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

  typedef logic [CHROMA_SUM_BITS-1:0] chroma_sum_t;

  typedef struct packed {
    chroma_sum_t sum;
    chroma_sum_t carry;
  } carry_save_t;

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

  // The chroma sums resolve their carry-save pair with this parallel-prefix adder, because
  // synthesis builds the + operator as a ripple of full adders, which does not fit ahead of the
  // shift, the clamp and the vector register write.
  function automatic chroma_sum_t prefix_add(input carry_save_t operands);
    chroma_sum_t propagate;
    chroma_sum_t group_propagate;
    chroma_sum_t group_generate;

    propagate = operands.sum ^ operands.carry;
    group_propagate = propagate;
    group_generate = operands.sum & operands.carry;

    for (int level = 0; level < $clog2(CHROMA_SUM_BITS); level++) begin
      for (int index = CHROMA_SUM_BITS - 1; index >= (1 << level); index--) begin
        group_generate[index] = group_generate[index]
            | (group_propagate[index] & group_generate[index-(1<<level)]);
        group_propagate[index] = group_propagate[index] & group_propagate[index-(1<<level)];
      end
    end

    return propagate ^ {group_generate[CHROMA_SUM_BITS-2:0], 1'b0};
  endfunction

endpackage
