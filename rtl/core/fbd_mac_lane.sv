module fbd_mac_lane
  import fbd_pkg::*;
#(
    parameter int unsigned PRODUCT_BITS = LANE_BITS + COEF_BITS,
    parameter int unsigned SUM_BITS = PRODUCT_BITS + 3
) (
    // stage +1
    input logic [DOT_TERMS_MAX-1:0][LANE_BITS-1:0] operand_1,
    input logic [DOT_TERMS_MAX-1:0][COEF_BITS-1:0] coefficient_1,
    output logic [DOT_TERMS_MAX-1:0][PRODUCT_BITS-1:0] product_1,

    // stage +2
    input logic [DOT_TERMS_MAX-1:0][PRODUCT_BITS-1:0] product_2,
    output logic [SUM_BITS-1:0] sum_2,
    input dot_base_e base_2,
    input logic [BIAS_BITS-1:0] bias_2,
    input logic [ACC_BITS-1:0] accumulator_2,
    input logic bypass_2,
    output logic [ACC_BITS-1:0] base_value_2,

    // stage +3
    input  logic [SUM_BITS-1:0] sum_3,
    input  logic [ACC_BITS-1:0] base_value_3,
    output logic [ACC_BITS-1:0] total_3,

    // stage +4
    input logic [ACC_BITS-1:0] total_4,
    input logic shift_zero_4,
    input logic [SHIFT_BITS-1:0] shift_less_one_4,
    input logic [LANE_BITS-1:0] sat_lo_4,
    input logic [LANE_BITS-1:0] sat_hi_4,
    input logic sat_crossed_4,
    output logic [LANE_BITS-1:0] result_4
);

  localparam int unsigned ROUND_BITS = ACC_BITS + 1;

  // multiply
  always_comb begin
    for (int t = 0; t < DOT_TERMS_MAX; t++) begin
      product_1[t] = PRODUCT_BITS'(signed'(operand_1[t]) * signed'(coefficient_1[t]));
    end
  end

  // reduce
  always_comb begin
    logic signed [SUM_BITS-1:0] sum;
    sum = '0;
    for (int t = 0; t < DOT_TERMS_MAX; t++) begin
      sum = sum + SUM_BITS'(signed'(product_2[t]));
    end
    sum_2 = sum;
  end

  // Select the base one stage early. The bypass from total_3 is kept as the
  // last mux ahead of the +3 register because the sum arrives late.
  always_comb begin
    if (bypass_2) begin
      base_value_2 = total_3;
    end else begin
      unique case (base_2)
        DOT_BASE_BIAS: base_value_2 = ACC_BITS'(signed'(bias_2));
        DOT_BASE_ACC:  base_value_2 = accumulator_2;
        default:       base_value_2 = '0;
      endcase
    end
  end

  // accumulate, wrapping at ACC_BITS
  // The bits above the sum are the base, its increment or its decrement, picked
  // by the sign and the low carry, to keep the bypass loop to SUM_BITS of carry.
  // The increment and decrement are written as logic because synthesis folds
  // adders behind the pick back into one carry chain.
  localparam int unsigned HIGH_BITS = ACC_BITS - SUM_BITS;

  logic [SUM_BITS:0] low_3;
  logic [HIGH_BITS-1:0] base_high_3;
  logic [HIGH_BITS-1:0] base_plus_3;
  logic [HIGH_BITS-1:0] base_minus_3;
  logic [1:0] sign_carry_3;
  logic [HIGH_BITS-1:0] high_3;

  assign low_3 = {1'b0, base_value_3[SUM_BITS-1:0]} + {1'b0, sum_3};
  assign base_high_3 = base_value_3[ACC_BITS-1:SUM_BITS];

  always_comb begin
    logic ones_below;
    logic zeros_below;
    ones_below  = 1'b1;
    zeros_below = 1'b1;
    for (int i = 0; i < HIGH_BITS; i++) begin
      base_plus_3[i] = base_high_3[i] ^ ones_below;
      base_minus_3[i] = base_high_3[i] ^ zeros_below;
      ones_below = ones_below & base_high_3[i];
      zeros_below = zeros_below & !base_high_3[i];
    end
  end

  assign sign_carry_3 = {sum_3[SUM_BITS-1], low_3[SUM_BITS]};

  always_comb begin
    unique case (sign_carry_3)
      2'b01:   high_3 = base_plus_3;
      2'b10:   high_3 = base_minus_3;
      default: high_3 = base_high_3;
    endcase
  end

  assign total_3 = {high_3, low_3[SUM_BITS-1:0]};

  // Round half up as ((s >>> (shift - 1)) + 1) >>> 1, which equals
  // (s + 2^(shift-1)) >>> shift and needs only an incrementer here.
  logic signed [ACC_BITS-1:0] shifted;
  logic signed [ROUND_BITS-1:0] incremented;
  logic signed [ROUND_BITS-1:0] rounded;
  logic below_lo;
  logic above_hi;

  assign shifted = signed'(total_4) >>> shift_less_one_4;
  assign incremented = ROUND_BITS'(shifted) + ROUND_BITS'(1);
  assign rounded = shift_zero_4 ? ROUND_BITS'(signed'(total_4)) : (incremented >>> 1);

  // clamp, max against sat_lo first and then min against sat_hi
  assign below_lo = rounded < ROUND_BITS'(signed'(sat_lo_4));
  assign above_hi = rounded > ROUND_BITS'(signed'(sat_hi_4));

  always_comb begin
    if (below_lo) begin
      result_4 = sat_crossed_4 ? sat_hi_4 : sat_lo_4;
    end else if (above_hi) begin
      result_4 = sat_hi_4;
    end else begin
      result_4 = rounded[LANE_BITS-1:0];
    end
  end

endmodule
