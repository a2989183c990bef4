module fbd_valu
  import fbd_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT
) (
    input vector_op_e op,
    input logic [5:0] amount,
    input logic [LANES-1:0][LANE_BITS-1:0] operand_a,
    input logic [LANES-1:0][LANE_BITS-1:0] operand_b,
    input logic [LANES-1:0][LANE_BITS-1:0] operand_c,
    output logic [LANES-1:0][LANE_BITS-1:0] result
);

  localparam int unsigned VREG_BITS = LANES * LANE_BITS;
  localparam logic [LANE_BITS-1:0] LANE_MAX = {1'b0, {(LANE_BITS - 1) {1'b1}}};
  localparam logic [LANE_BITS-1:0] LANE_MIN = {1'b1, {(LANE_BITS - 1) {1'b0}}};

  logic [2*VREG_BITS-1:0] joined;
  logic [2*VREG_BITS-1:0] slid;
  logic [3:0] shift_amount;

  assign shift_amount = amount[3:0];

  // slide over the concatenation, va in the low lanes
  assign joined = {operand_b, operand_a};
  assign slid = joined >> {amount, 4'b0000};

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic signed [LANE_BITS-1:0] a;
      logic signed [LANE_BITS-1:0] b;
      logic signed [  LANE_BITS:0] wide_sum;

      a = operand_a[i];
      b = operand_b[i];
      wide_sum = (op == VOP_VSUBS) ? ({a[LANE_BITS-1], a} - {b[LANE_BITS-1], b})
                                   : ({a[LANE_BITS-1], a} + {b[LANE_BITS-1], b});

      unique case (op)
        VOP_VADD: result[i] = a + b;
        VOP_VSUB: result[i] = a - b;
        VOP_VMIN: result[i] = (a < b) ? a : b;
        VOP_VMAX: result[i] = (a > b) ? a : b;
        VOP_VAND: result[i] = a & b;
        VOP_VOR: result[i] = a | b;
        VOP_VXOR: result[i] = a ^ b;
        VOP_VSHL: result[i] = a << shift_amount;
        VOP_VSRA: result[i] = a >>> shift_amount;
        VOP_VSRL: result[i] = operand_a[i] >> shift_amount;
        VOP_VSEL: result[i] = (operand_c[i] != '0) ? a : b;
        VOP_VSLIDE: result[i] = slid[i*LANE_BITS+:LANE_BITS];
        VOP_VADDS, VOP_VSUBS: begin
          if (wide_sum[LANE_BITS] != wide_sum[LANE_BITS-1]) begin
            result[i] = wide_sum[LANE_BITS] ? LANE_MIN : LANE_MAX;
          end else begin
            result[i] = wide_sum[LANE_BITS-1:0];
          end
        end
        // vmov, vbcast and vbcasti arrive with their value in operand a
        default: result[i] = a;
      endcase
    end
  end

endmodule
