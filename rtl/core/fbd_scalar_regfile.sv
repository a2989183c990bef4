module fbd_scalar_regfile
  import fbd_pkg::*;
(
    input logic clk,

    input logic                       write_a,
    input logic [SREG_INDEX_BITS-1:0] write_index_a,
    input logic [      SREG_BITS-1:0] write_data_a,

    input logic                       write_b,
    input logic [SREG_INDEX_BITS-1:0] write_index_b,
    input logic [      SREG_BITS-1:0] write_data_b,

    input  logic [SREG_INDEX_BITS-1:0] read_index_a,
    input  logic [SREG_INDEX_BITS-1:0] read_index_b,
    input  logic [SREG_INDEX_BITS-1:0] read_index_c,
    output logic [      SREG_BITS-1:0] read_data_a,
    output logic [      SREG_BITS-1:0] read_data_b,
    output logic [      LANE_BITS-1:0] read_low_c
);

  logic [SREG_BITS-1:0] register_q[SREG_COUNT];

  // port a and port b never name one register in one cycle, the write scoreboard faults that case
  for (genvar index = 0; index < SREG_COUNT; index++) begin : g_register
    logic select_a;
    logic select_b;

    assign select_a = write_a && write_index_a == SREG_INDEX_BITS'(index);
    assign select_b = write_b && write_index_b == SREG_INDEX_BITS'(index);

    always_ff @(posedge clk) begin
      if (select_a || select_b) begin
        register_q[index] <= select_a ? write_data_a : write_data_b;
      end
    end
  end

  assign read_data_a = register_q[read_index_a];
  assign read_data_b = register_q[read_index_b];
  assign read_low_c  = register_q[read_index_c][LANE_BITS-1:0];

endmodule
