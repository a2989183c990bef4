module fbd_trace_probe
  import fbd_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT
) (
    input logic                       clk,
    input logic                       trace_issue,
    input logic [        PC_BITS-1:0] trace_pc,
    input logic [                1:0] trace_stall,
    input logic                       trace_srf_write_a,
    input logic [SREG_INDEX_BITS-1:0] trace_srf_index_a,
    input logic [      SREG_BITS-1:0] trace_srf_data_a,
    input logic                       trace_srf_write_b,
    input logic [SREG_INDEX_BITS-1:0] trace_srf_index_b,
    input logic [      SREG_BITS-1:0] trace_srf_data_b,
    input logic                       trace_vrf_write_l,
    input logic [VREG_INDEX_BITS-1:0] trace_vrf_index_l,
    input logic [LANES*LANE_BITS-1:0] trace_vrf_data_l,
    input logic                       trace_vrf_write_v,
    input logic [VREG_INDEX_BITS-1:0] trace_vrf_index_v,
    input logic [LANES*LANE_BITS-1:0] trace_vrf_data_v,
    input logic                       trace_vrf_write_p,
    input logic [VREG_INDEX_BITS-1:0] trace_vrf_index_p,
    input logic [LANES*LANE_BITS-1:0] trace_vrf_data_p,
    input logic                       trace_error,
    input logic [                3:0] trace_cause
);

  localparam int unsigned TRACE_VECTOR_BITS = 32 * LANE_BITS;

  import "DPI-C" function void fbd_trace_cycle(
    input bit issue,
    input int pc,
    input int stall,
    input bit error,
    input int cause
  );

  import "DPI-C" function void fbd_trace_scalar_write(
    input int port,
    input int index,
    input int data
  );

  import "DPI-C" function void fbd_trace_vector_write(
    input int port,
    input int index,
    input int lanes,
    input bit [TRACE_VECTOR_BITS-1:0] data
  );

  // port numbers as in the model, 0 to 4 for scalar A, scalar B, vector L, vector V and vector P
  always @(posedge clk) begin
    fbd_trace_cycle(trace_issue, int'(trace_pc), int'(trace_stall), trace_error, int'(trace_cause));
    if (trace_srf_write_a) begin
      fbd_trace_scalar_write(0, int'(trace_srf_index_a), trace_srf_data_a);
    end
    if (trace_srf_write_b) begin
      fbd_trace_scalar_write(1, int'(trace_srf_index_b), trace_srf_data_b);
    end
    if (trace_vrf_write_l) begin
      fbd_trace_vector_write(2, int'(trace_vrf_index_l), LANES,
                             TRACE_VECTOR_BITS'(trace_vrf_data_l));
    end
    if (trace_vrf_write_v) begin
      fbd_trace_vector_write(3, int'(trace_vrf_index_v), LANES,
                             TRACE_VECTOR_BITS'(trace_vrf_data_v));
    end
    if (trace_vrf_write_p) begin
      fbd_trace_vector_write(4, int'(trace_vrf_index_p), LANES,
                             TRACE_VECTOR_BITS'(trace_vrf_data_p));
    end
  end

endmodule

bind fbd_top fbd_trace_probe #(.LANES(LANES)) u_trace_probe (.*);

module fbd_dmem_probe (
    input logic clk,
    input logic host_dmem_core_reset,
    input logic dmem_host_core_idle,
    input logic dmem_host_req_ready
);

  import "DPI-C" function void fbd_dmem_probe_cycle(
    input bit core_reset,
    input bit core_idle,
    input bit host_ready
  );

  always @(posedge clk) begin
    fbd_dmem_probe_cycle(host_dmem_core_reset, dmem_host_core_idle, dmem_host_req_ready);
  end

endmodule

bind fbd_dmem fbd_dmem_probe u_dmem_probe (.*);
