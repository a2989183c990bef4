module fbd_vrf
  import fbd_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT,
    parameter int unsigned READ_PORTS = 6,
    parameter int unsigned WRITE_PORTS = 3
) (
    input logic clk,
    input logic test_mode,

    input  logic [READ_PORTS-1:0][VREG_INDEX_BITS-1:0] read_address,
    output logic [READ_PORTS-1:0][LANES*LANE_BITS-1:0] read_data,

    // lower port index wins when two ports name one register
    input logic [WRITE_PORTS-1:0]                      write_enable,
    input logic [WRITE_PORTS-1:0][VREG_INDEX_BITS-1:0] write_address,
    input logic [WRITE_PORTS-1:0][LANES*LANE_BITS-1:0] write_data
);

  localparam int unsigned VREG_BITS = LANES * LANE_BITS;

  logic [VREG_BITS-1:0] register_value[VREG_COUNT];

  for (genvar index = 0; index < VREG_COUNT; index++) begin : gen_register
    logic [WRITE_PORTS-1:0] port_hit;
    logic                   register_write;
    logic [  VREG_BITS-1:0] register_wdata;
    logic [  VREG_BITS-1:0] register_q;
    logic                   register_clk;

    always_comb begin
      for (int port = 0; port < WRITE_PORTS; port++) begin
        port_hit[port] = write_enable[port] && (write_address[port] == VREG_INDEX_BITS'(index));
      end
    end

    always_comb begin
      register_wdata = write_data[WRITE_PORTS-1];
      for (int port = WRITE_PORTS - 1; port >= 0; port--) begin
        if (port_hit[port]) begin
          register_wdata = write_data[port];
        end
      end
    end

    assign register_write = |port_hit;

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

  // read ports see the state before this cycle's writes
  for (genvar port = 0; port < READ_PORTS; port++) begin : gen_read
    assign read_data[port] = register_value[read_address[port]];
  end

endmodule
