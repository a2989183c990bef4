module fbd_scalar_regfile
  import fbd_pkg::*;
(
    input logic clk,
    input logic test_mode,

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

  logic [SREG_BITS-1:0] register_value[SREG_COUNT];

  // Port a and port b never name one register in one cycle, the write scoreboard faults that case.
  // The data is selected by port b, because port a's write enable settles late in the issue cycle.
  for (genvar index = 0; index < SREG_COUNT; index++) begin : g_register
    logic                 select_a;
    logic                 select_b;
    logic                 register_write;
    logic [SREG_BITS-1:0] register_wdata;
    logic [SREG_BITS-1:0] register_q;
    logic                 register_clk;

    assign select_a = write_a && write_index_a == SREG_INDEX_BITS'(index);
    assign select_b = write_b && write_index_b == SREG_INDEX_BITS'(index);
    assign register_write = select_a || select_b;
    assign register_wdata = select_b ? write_data_b : write_data_a;

    fbd_clock_gate u_clock_gate_register (
        .clk        (clk),
        .enable     (register_write),
        .test_enable(test_mode),
        .gated_clk  (register_clk)
    );

    always_ff @(posedge register_clk) begin
      if (register_write) begin
        register_q <= register_wdata;
      end
    end

    assign register_value[index] = register_q;
  end

  assign read_data_a = register_value[read_index_a];
  assign read_data_b = register_value[read_index_b];
  assign read_low_c  = register_value[read_index_c][LANE_BITS-1:0];

endmodule
